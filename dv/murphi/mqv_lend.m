-- ============================================================================
-- mqv_lend.m : egress space and loans of one output port
-- ============================================================================

-- Flows of several sources share one host port of an output module. Each
-- input module appends whole packets and requests their cells, the port
-- grants against its share and lends its held-back packet to one open flow,
-- cells arrive in flow order and reassembly sends complete packets to the
-- host. Requests, grants and cells are messages with any delay, and the
-- rules of the port fire at any time between them. The fabric may lose a
-- cell, which a later cell of the flow or a skip declares lost.

-- ============================================================================
-- Sizes
-- ============================================================================

const
  FLOWS     : 2;      -- flows of the port
  PKT_MAX   : 3;      -- cells of the longest packet
  SHARE     : 1;      -- M, ordinary cells of the port
  LEND      : 3;      -- held-back packet, PKT_MAX cells
  BACKLOG   : 1;      -- packets queued per flow at its input module
  LOSS_MAX  : 1;      -- cells the fabric may lose in a run

  -- Rule switches, each set to the design value. Flipping one shows the
  -- counterexample that the rule prevents.
  LENDING       : true;   -- the port lends its held-back packet
  LENT_FIRST    : true;   -- every decrease comes off the lent part first
  KEEP_DUE      : true;   -- the owner is kept until its lent grants are used;
                          -- its counterexample needs more flows than these
  TAIL_KEEPS    : true;   -- a skipped lost tail leaves the open state as it is
  TIMEOUT_CLOSES: true;   -- a reassembly timeout drop closes the open state

  FLY_MAX   : SHARE + LEND;
  REQ_MAX   : BACKLOG * PKT_MAX;

-- ============================================================================
-- Types
-- ============================================================================

type
  flow_t   : 0..FLOWS-1;
  cells_t  : 0..SHARE+LEND;
  lent_t   : 0..LEND;
  len_t    : 0..PKT_MAX;
  req_t    : 0..REQ_MAX;
  slot_t   : 0..FLY_MAX-1;
  cell_t   : enum { NONE, SOP, MID, EOP, SOLO };

-- ============================================================================
-- State
-- ============================================================================

var
  -- input modules
  im_pkt   : array [flow_t] of array [0..BACKLOG-1] of len_t;  -- lengths, 0 free
  im_pos   : array [flow_t] of 0..PKT_MAX-1;  -- cells of the head packet sent
  im_bal   : array [flow_t] of cells_t;       -- grants held
  im_unreq : array [flow_t] of req_t;         -- cells not yet requested

  -- messages
  req_fly  : array [flow_t] of req_t;         -- cells of the request on its way
  gnt_fly  : array [flow_t] of cells_t;       -- grants on their way
  cell_fly : array [flow_t] of array [slot_t] of cell_t;  -- oldest first

  -- fabric
  lost     : array [flow_t] of 0..LOSS_MAX;   -- lost cells not yet declared
  losses   : 0..LOSS_MAX;
  stopped  : boolean;                         -- no more packets appended

  -- output port
  room     : array [flow_t] of req_t;         -- R - G
  res      : array [flow_t] of cells_t;       -- F, grants whose cell is not in
  open     : array [flow_t] of boolean;       -- open state of the scheduler
  stored   : array [flow_t] of 0..PKT_MAX;    -- cells of the open packet
  skipped  : array [flow_t] of boolean;       -- skip seen since the last cell
  host     : cells_t;                         -- cells of complete packets
  used     : cells_t;                         -- U_p
  lent     : lent_t;                          -- L_p
  owner_ok : boolean;
  owner    : flow_t;
  due      : cells_t;                         -- owner grants to its last loan unused
  lend_ptr : flow_t;
  ord_ptr  : flow_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function candidate(x : flow_t) : boolean;
begin
  return room[x] > 0;
end;

function lendable() : boolean;
begin
  return exists x : flow_t do open[x] & candidate(x) endexists;
end;

-- first flow from ptr that is a candidate and, if need_open, open
function first_from(ptr : flow_t; need_open : boolean) : 0..FLOWS;
var x : flow_t;
begin
  for k : 0..FLOWS-1 do
    x := (ptr + k) % FLOWS;
    if candidate(x) & (open[x] | !need_open) then return x; endif;
  endfor;
  return FLOWS;
end;

function cells_held() : 0..FLOWS*(SHARE+LEND+PKT_MAX)+SHARE+LEND;
var n : 0..FLOWS*(SHARE+LEND+PKT_MAX)+SHARE+LEND;
begin
  n := host;
  for x : flow_t do n := n + res[x] + stored[x]; endfor;
  return n;
end;

function idle() : boolean;
begin
  for x : flow_t do
    if im_pkt[x][0] != 0 | gnt_fly[x] != 0 | req_fly[x] != 0 | im_bal[x] != 0 then
      return false;
    endif;
  endfor;
  return used = 0 & host = 0;
end;

function still() : boolean;
begin
  for x : flow_t do
    if gnt_fly[x] != 0 | req_fly[x] != 0 | im_bal[x] != 0 | im_unreq[x] != 0
       | cell_fly[x][0] != NONE then
      return false;
    endif;
  endfor;
  return host = 0;
end;

-- A decrease of U_p of n cells. The design takes it from L_p first. The
-- other order takes it from O_p first while no flow can borrow.
procedure decrease(n : cells_t);
var from_lent : lent_t;
begin
  assert used >= n "decrease below the cells charged";
  if LENT_FIRST | lendable() then
    if n < lent then from_lent := n; else from_lent := lent; endif;
  else
    if n > used - lent then from_lent := n - (used - lent); else from_lent := 0; endif;
  endif;
  lent := lent - from_lent;
  used := used - n;
end;

-- Lost cells of x declared, by a later cell or by a skip
procedure declare(x : flow_t);
begin
  res[x] := res[x] - lost[x];
  if owner_ok then
    if owner = x then
      if due > lost[x] then due := due - lost[x]; else due := 0; endif;
    endif;
  endif;
  decrease(lost[x]);
  lost[x] := 0;
end;

-- Reassembly drops the open packet of x and frees its cells
procedure drop(x : flow_t);
begin
  decrease(stored[x]);
  stored[x] := 0;
end;

procedure grant(x : flow_t; loan : boolean);
begin
  room[x] := room[x] - 1;
  gnt_fly[x] := gnt_fly[x] + 1;
  res[x] := res[x] + 1;
  used := used + 1;
  if loan then lent := lent + 1; endif;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate "reset"
  for x : flow_t do
    for k : 0..BACKLOG-1 do im_pkt[x][k] := 0; endfor;
    im_pos[x] := 0;
    im_bal[x] := 0;
    im_unreq[x] := 0;
    req_fly[x] := 0;
    gnt_fly[x] := 0;
    for k : slot_t do cell_fly[x][k] := NONE; endfor;
    room[x] := 0;
    res[x] := 0;
    open[x] := false;
    stored[x] := 0;
    skipped[x] := false;
    lost[x] := 0;
  endfor;
  losses := 0;
  stopped := false;
  host := 0;
  used := 0;
  lent := 0;
  owner_ok := false;
  undefine owner;
  due := 0;
  lend_ptr := 0;
  ord_ptr := 0;
endstartstate;

-- ============================================================================
-- Input modules
-- ============================================================================

ruleset x : flow_t; n : 1..PKT_MAX do
  rule "append packet"
    !stopped & im_pkt[x][BACKLOG-1] = 0
  ==>
    var placed : boolean;
    begin
      placed := false;
      for k : 0..BACKLOG-1 do
        if !placed & im_pkt[x][k] = 0 then
          im_pkt[x][k] := n;
          im_unreq[x] := im_unreq[x] + n;
          placed := true;
        endif;
      endfor;
  endrule;
endruleset;

ruleset x : flow_t do
  -- One request on its way per flow, carrying every cell not yet asked
  rule "send request"
    im_unreq[x] > 0 & req_fly[x] = 0
  ==>
    req_fly[x] := im_unreq[x];
    im_unreq[x] := 0;
  endrule;

  rule "grant arrives"
    gnt_fly[x] > 0
  ==>
    gnt_fly[x] := gnt_fly[x] - 1;
    im_bal[x] := im_bal[x] + 1;
  endrule;

  rule "send cell"
    im_bal[x] > 0 & cell_fly[x][FLY_MAX-1] = NONE
  ==>
    var
      kind : cell_t;
      placed : boolean;
    begin
      assert im_pkt[x][0] != 0 "grant held with no cell appended";
      if im_pkt[x][0] = 1 then
        kind := SOLO;
      elsif im_pos[x] = 0 then
        kind := SOP;
      elsif im_pos[x] = im_pkt[x][0] - 1 then
        kind := EOP;
      else
        kind := MID;
      endif;
      placed := false;
      for k : slot_t do
        if !placed & cell_fly[x][k] = NONE then
          cell_fly[x][k] := kind;
          placed := true;
        endif;
      endfor;
      im_bal[x] := im_bal[x] - 1;
      if im_pos[x] = im_pkt[x][0] - 1 then
        for j : 0..BACKLOG-1 do
          if j < BACKLOG-1 then im_pkt[x][j] := im_pkt[x][j + 1]; endif;
        endfor;
        im_pkt[x][BACKLOG-1] := 0;
        im_pos[x] := 0;
      else
        im_pos[x] := im_pos[x] + 1;
      endif;
  endrule;

-- ============================================================================
-- Output port
-- ============================================================================

  rule "request arrives"
    req_fly[x] > 0
  ==>
    assert room[x] + req_fly[x] <= REQ_MAX "request beyond the cells appended";
    room[x] := room[x] + req_fly[x];
    req_fly[x] := 0;
  endrule;

  -- Reassembly takes the cells of a flow in order. Without a loss, a cell
  -- that its packet state does not expect is an error. A cell after a lost
  -- one is a gap to reassembly, and to the scheduler unless a skip has
  -- already declared the loss.
  rule "cell arrives"
    cell_fly[x][0] != NONE
  ==>
    var
      kind : cell_t;
      gap  : boolean;
    begin
      kind := cell_fly[x][0];
      assert res[x] > 0 "cell arrived without a reservation";
      res[x] := res[x] - 1;
      if owner_ok then
        if owner = x & due > 0 then due := due - 1; endif;
      endif;
      gap := lost[x] > 0;
      if gap then declare(x); endif;

      -- scheduler
      if kind = SOP then
        open[x] := true;
      elsif kind = SOLO then
        open[x] := false;
      else
        open[x] := open[x] & !gap & kind != EOP;
      endif;

      -- reassembly
      if gap | skipped[x] then
        drop(x);
        skipped[x] := false;
      endif;
      switch kind
        case SOP:
          assert stored[x] = 0 "sop inside an open packet";
          stored[x] := 1;
        case MID:
          assert stored[x] > 0 | losses > 0 "cell outside a packet";
          if stored[x] > 0 then stored[x] := stored[x] + 1; else decrease(1); endif;
        case EOP:
          assert stored[x] > 0 | losses > 0 "eop outside a packet";
          if stored[x] > 0 then
            host := host + stored[x] + 1;
            stored[x] := 0;
          else
            decrease(1);
          endif;
        case SOLO:
          assert stored[x] = 0 "single-cell packet inside an open packet";
          host := host + 1;
      endswitch;
      for k : 0..FLY_MAX-2 do cell_fly[x][k] := cell_fly[x][k + 1]; endfor;
      cell_fly[x][FLY_MAX-1] := NONE;
  endrule;

  rule "fabric loses a cell"
    cell_fly[x][0] != NONE & losses < LOSS_MAX
  ==>
    lost[x] := lost[x] + 1;
    losses := losses + 1;
    for k : 0..FLY_MAX-2 do cell_fly[x][k] := cell_fly[x][k + 1]; endfor;
    cell_fly[x][FLY_MAX-1] := NONE;
  endrule;

  -- The skip up to a report's P, whether or not later cells are in flight.
  -- The report resolves with the lost cells as its tail.
  rule "skip lost tail"
    lost[x] > 0
  ==>
    declare(x);
    skipped[x] := true;
    if !TAIL_KEEPS then open[x] := false; endif;
  endrule;

  -- The reassembly timeout of a packet whose source skipped cells since its
  -- last cell
  rule "reassembly timeout"
    stored[x] > 0 & skipped[x]
  ==>
    drop(x);
    skipped[x] := false;
    if TIMEOUT_CLOSES then open[x] := false; endif;
  endrule;
endruleset;

-- The sources stop appending for a while and resume at rest, so that a
-- port whose sources send nothing more must still drain
rule "sources stop appending"
  !stopped
==>
  stopped := true;
endrule;

rule "sources resume at rest"
  stopped & idle()
==>
  stopped := false;
endrule;

rule "host takes a cell"
  host > 0
==>
  host := host - 1;
  decrease(1);
endrule;

-- One grant of the port. A second grant in the same slot is another
-- firing. The owner stays while its flow is open or its due, the grants up
-- to its last loan not yet used, is above 0.
rule "port grants"
  exists x : flow_t do candidate(x) endexists
==>
  var
    pick : 0..FLOWS;
    keep : boolean;
  begin
    if used - lent + 1 <= SHARE then
      pick := first_from(ord_ptr, false);
      ord_ptr := (pick + 1) % FLOWS;
      grant(pick, false);
    elsif LENDING then
      keep := false;
      if owner_ok then
        if KEEP_DUE then
          keep := open[owner] | due > 0;
        else
          keep := open[owner] & candidate(owner);
        endif;
      endif;
      if !keep then
        pick := first_from(lend_ptr, true);
        owner_ok := pick < FLOWS;
        due := 0;
        if owner_ok then
          owner := pick;
          lend_ptr := (pick + 1) % FLOWS;
        else
          undefine owner;
        endif;
      endif;
      if owner_ok then
        if candidate(owner) & lent + 1 <= LEND then
          assert open[owner] | due > 0 "loan to a flow neither open nor due";
          grant(owner, true);
          due := res[owner];
        endif;
      endif;
    endif;
endrule;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "ordinary part within the share"
  used - lent <= SHARE;

invariant "lent part within the held-back packet"
  lent <= LEND & lent <= used;

invariant "charge equals the cells in flight and stored"
  used = cells_held();

-- With nothing in flight and no complete packet waiting, an open packet
-- must still find room for an ordinary or a lent grant
invariant "an open packet at rest can be granted"
  still() & exists x : flow_t do stored[x] > 0 endexists
  ->
  used - lent + 1 <= SHARE | lent + 1 <= LEND;

-- A packet that reassembly holds can take a loan until it completes or
-- is dropped
invariant "a stored packet keeps its flow open"
  forall x : flow_t do stored[x] > 0 -> open[x] endforall;

liveness "every packet completes and drains"
  idle();
