// ============================================================================
// mqv_ebm_pkg.sv : egress buffer internal types
// ============================================================================

package mqv_ebm_pkg;

  import mqv_pkg::*;

  // ==========================================================================
  // Sizes fixed by the transfer structs
  // ==========================================================================

  localparam int unsigned CellAddrBits = 12;
  localparam int unsigned PktCellBits = 6;
  localparam int unsigned StampBits = 13;
  localparam int unsigned ChunkBytes = 16;
  localparam int unsigned CellChunks = PayloadBytes / ChunkBytes;

  typedef logic [CellAddrBits-1:0] ebm_addr_t;
  typedef logic [PktCellBits-1:0] pkt_cells_t;
  typedef logic [StampBits-1:0] stamp_t;

  // ==========================================================================
  // Packet records
  // ==========================================================================

  // What the host master needs to send a packet besides its cells
  typedef struct packed {
    pkt_cells_t cells;
    cell_len_t  last_len;
    core_id_t   src;
  } ebm_meta_t;

  // Link entry of a cell. meta is meaningful only where next starts a packet
  typedef struct packed {
    ebm_addr_t next;
    ebm_meta_t meta;
  } ebm_link_t;

  // First cell of a complete packet and its record
  typedef struct packed {
    ebm_addr_t head;
    ebm_meta_t meta;
  } ebm_pkt_t;

  // Packet completed by reassembly, bound for a port and class queue
  typedef struct packed {
    port_id_t  port;
    cls_t      cls;
    ebm_addr_t tail;
    ebm_pkt_t  pkt;
  } ebm_done_t;

  // Link RAM write
  typedef struct packed {
    ebm_addr_t addr;
    ebm_link_t data;
  } ebm_link_wr_t;

  // Chain of dropped cells to be returned to the free lists
  typedef struct packed {
    port_id_t   port;
    ebm_addr_t  head;
    pkt_cells_t cells;
  } ebm_drop_t;

endpackage
