-- ============================================================================
-- mqv_fabric.m : pair protocol between two cores over skewed links
-- ============================================================================

-- Core A is the input module and core B the output module of one pair. Data
-- flows from A to B, grants from B to A. Link 1 is the static path of both
-- directions, link 0 carries the pair only in a discharge slot. Each link is
-- a delay line of fixed latency, so order holds on one link and cells of two
-- links reorder by the skew. Time advances by whole slots in rule "slot end".

-- ============================================================================
-- Sizes
-- ============================================================================

const
  SEQ_MOD    : 8;     -- pair_seq space
  WIN        : 4;     -- window cells
  OOW_END    : 6;     -- offsets WIN..OOW_END-1 out of window, the rest late
  GHOST_MOD  : 16;    -- sequence space of the ghost copy, to see aliasing
  CNT_MOD    : 8;     -- request and grant count space
  CNT_AHEAD  : 3;     -- a count is taken when ahead by 1..CNT_AHEAD
  REQ_WIN    : 2;     -- W of Q = min(E, G + W)
  ALLOW      : 1;     -- standing allowance A, REQ_WIN + ALLOW <= CNT_AHEAD
  BUF        : 2;     -- egress cells that B can reserve for A
  WAIT_MAX   : 2;     -- cells waiting in A's VOQ
  LOSS_TO    : 2;     -- loss timeout in slots, must exceed the skew
  QUIET      : 5;     -- quiet period in slots, must exceed twice LAT_MAX
  LAT_MAX    : 2;
  GEN_MOD    : 4;     -- ghost incarnation of A's pair sequence
  STATIC     : 1;
  DISCHARGE  : 0;

  -- Fault and rule switches, each set to the design value. Flipping one
  -- shows the counterexample that the rule prevents.
  FAULT_LOSS     : true;
  FAULT_DUP      : true;
  FAULT_RESET    : true;
  STATIC_ONLY    : true;   -- counts taken only from the static path
  AHEAD_CHECK    : true;   -- counts taken only when ahead by 1..CNT_AHEAD

-- ============================================================================
-- Types
-- ============================================================================

type
  link_t   : 0..1;
  gseq_t   : 0..GHOST_MOD-1;
  cnt_t    : 0..CNT_MOD-1;
  gen_t    : 0..GEN_MOD-1;
  quiet_t  : 0..QUIET;
  lat_t    : 1..LAT_MAX;
  age_t    : 0..LAT_MAX-1;
  kind_t   : enum { NONE, IDLE, DATA, RST };

  -- A to B: request count on IDLE and DATA, sequence on DATA
  cell_ab_t : record
    kind : kind_t;
    gseq : gseq_t;
    req  : cnt_t;
    gen  : gen_t;       -- ghost
    copy : boolean;     -- ghost, made by the duplicate fault
  end;

  -- B to A: grant count on IDLE
  cell_ba_t : record
    kind : kind_t;
    gnt  : cnt_t;
  end;

  line_ab_t : array [age_t] of cell_ab_t;
  line_ba_t : array [age_t] of cell_ba_t;

-- ============================================================================
-- State
-- ============================================================================

var
  -- input module A, toward B
  a_wait   : 0..WAIT_MAX;
  a_s      : gseq_t;          -- picks S; pair_seq and S mod CNT_MOD are a_s mod 8
  a_bal    : 0..BUF;          -- G - S
  a_quiet  : quiet_t;
  a_rst_tx : quiet_t;
  a_gen    : gen_t;           -- ghost

  -- output module B, for source A
  b_h      : gseq_t;          -- head, ghost width
  b_win    : array [0..WIN-1] of boolean;
  b_timer  : 0..LOSS_TO;
  b_r      : cnt_t;
  b_g      : cnt_t;
  b_res    : 0..BUF;          -- reservations in flight
  b_quiet  : quiet_t;
  b_rst_tx : quiet_t;
  b_sync   : gen_t;           -- ghost, A's incarnation that B expects

  -- fabric
  ab       : array [link_t] of line_ab_t;
  ba       : array [link_t] of line_ba_t;
  stray    : cell_ab_t;
  stray_age: 0..LAT_MAX;     -- slots since the original was sent

-- ============================================================================
-- Helpers
-- ============================================================================

-- The discharge link is the slower one in both directions, so a discharge
-- copy trails the static cell of the next slot.
function lat(l : link_t) : lat_t;
begin
  if l = STATIC then return 1; else return LAT_MAX; endif;
end;

function seq_of(g : gseq_t) : 0..SEQ_MOD-1;
begin
  return g % SEQ_MOD;
end;

function cnt_of(g : gseq_t) : cnt_t;
begin
  return g % CNT_MOD;
end;

function ahead(new_val : cnt_t; held : cnt_t) : 0..CNT_MOD-1;
begin
  return (new_val - held + CNT_MOD) % CNT_MOD;
end;

function taken(new_val : cnt_t; held : cnt_t) : boolean;
var d : 0..CNT_MOD-1;
begin
  d := ahead(new_val, held);
  if AHEAD_CHECK then
    return d >= 1 & d <= CNT_AHEAD;
  else
    return d != 0;
  endif;
end;

function stored() : 0..WIN;
var n : 0..WIN;
begin
  n := 0;
  for i : 0..WIN-1 do
    if b_win[i] then n := n + 1; endif;
  endfor;
  return n;
end;

function min2(x : 0..CNT_MOD; y : 0..CNT_MOD) : 0..CNT_MOD;
begin
  if x < y then return x; else return y; endif;
end;

-- Q = min(E, G + W) mod CNT_MOD, with E = S + wait and G = S + bal
function a_request() : cnt_t;
begin
  return (cnt_of(a_s) + min2(a_wait, a_bal + REQ_WIN)) % CNT_MOD;
end;

function a_eligible() : boolean;
begin
  return a_quiet = 0 & a_wait > 0 & a_bal > 0;
end;

-- original of this ghost sequence still on a link
function in_flight(g : gseq_t; gen : gen_t) : boolean;
begin
  for l : link_t do
    for i : age_t do
      if ab[l][i].kind = DATA then
        if ab[l][i].gseq = g & ab[l][i].gen = gen & !ab[l][i].copy then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

function lines_empty() : boolean;
begin
  for l : link_t do
    for i : age_t do
      if ab[l][i].kind != NONE | ba[l][i].kind != NONE then return false; endif;
    endfor;
  endfor;
  return stray.kind = NONE;
end;

procedure clear_ab(var c : cell_ab_t);
begin
  undefine c;
  c.kind := NONE;
end;

procedure clear_ba(var c : cell_ba_t);
begin
  undefine c;
  c.kind := NONE;
end;

-- ============================================================================
-- Output module B
-- ============================================================================

procedure b_clear_window();
begin
  for i : 0..WIN-1 do b_win[i] := false; endfor;
  b_h := 0;
  b_timer := 0;
end;

procedure b_hear_restart();
begin
  -- release reservations in flight, flush window, zero the flow
  b_res := 0;
  b_clear_window();
  b_r := 0;
  b_g := 0;
  b_quiet := QUIET;
  undefine b_sync;
end;

procedure b_data(c : cell_ab_t);
var
  off : 0..SEQ_MOD-1;
  idx : 0..WIN-1;
begin
  off := (seq_of(c.gseq) - seq_of(b_h) + SEQ_MOD) % SEQ_MOD;
  idx := seq_of(c.gseq) % WIN;
  if off < WIN then
    if b_win[idx] then
      assert c.copy "duplicate of a cell that was never copied";
    else
      assert c.gen = b_sync "cell of an earlier incarnation accepted";
      assert c.gseq = (b_h + off) % GHOST_MOD "cell accepted one lap off";
      assert b_res > 0 "cell arrived without a reservation";
      b_res := b_res - 1;
      b_win[idx] := true;
    endif;
  elsif off < OOW_END then
    assert c.copy "original cell out of window";
  else
    assert c.copy "original cell late, skipped while in flight";
  endif;
end;

procedure b_receive(l : link_t; c : cell_ab_t);
begin
  if c.kind = RST then
    b_hear_restart();
  elsif b_quiet = 0 then
    if l = STATIC | !STATIC_ONLY then
      if taken(c.req, b_r) then b_r := c.req; endif;
    endif;
    if c.kind = DATA then b_data(c); endif;
  endif;
end;

-- one slot of the loss timer, with the skip at expiry
procedure b_loss_tick();
var later : boolean;
begin
  later := false;
  for o : 1..WIN-1 do
    if b_win[(seq_of(b_h) + o) % WIN] then later := true; endif;
  endfor;
  if b_quiet = 0 & !b_win[seq_of(b_h) % WIN] & later then
    b_timer := b_timer + 1;
    if b_timer = LOSS_TO then
      while !b_win[seq_of(b_h) % WIN] do
        assert !in_flight(b_h, b_sync) "cell skipped while still in flight";
        assert b_res > 0 "loss declared without a reservation";
        b_res := b_res - 1;
        b_h := (b_h + 1) % GHOST_MOD;
      endwhile;
      b_timer := 0;
    endif;
  else
    b_timer := 0;
  endif;
end;

-- ============================================================================
-- Input module A
-- ============================================================================

-- A sends no DATA while quiet, so only a restart from running starts a new
-- ghost incarnation.
procedure new_gen();
begin
  if a_quiet = 0 then a_gen := (a_gen + 1) % GEN_MOD; endif;
end;

procedure a_hear_restart();
begin
  -- void balances, rebase S and G to zero, restart pair_seq
  a_s := 0;
  a_bal := 0;
  new_gen();
  a_quiet := QUIET;
end;

procedure a_receive(l : link_t; c : cell_ba_t);
var d : 0..CNT_MOD-1;
begin
  if c.kind = RST then
    a_hear_restart();
  elsif a_quiet = 0 & (l = STATIC | !STATIC_ONLY) then
    if taken(c.gnt, (cnt_of(a_s) + a_bal) % CNT_MOD) then
      d := ahead(c.gnt, (cnt_of(a_s) + a_bal) % CNT_MOD);
      assert a_bal + d <= BUF "balance beyond the egress reservations";
      a_bal := a_bal + d;
    endif;
  endif;
end;

procedure a_pick(var c : cell_ab_t);
begin
  c.kind := DATA;
  c.gseq := a_s;
  c.gen := a_gen;
  c.copy := false;
  a_s := (a_s + 1) % GHOST_MOD;
  a_wait := a_wait - 1;
  a_bal := a_bal - 1;
  c.req := a_request();
end;

procedure a_idle(var c : cell_ab_t);
begin
  undefine c;
  c.kind := IDLE;
  c.req := a_request();
end;

procedure a_restart_cell(var c : cell_ab_t);
begin
  undefine c;
  c.kind := RST;
end;

procedure b_grant_cell(var c : cell_ba_t);
begin
  undefine c;
  if b_rst_tx > 0 then
    c.kind := RST;
  else
    c.kind := IDLE;
    c.gnt := b_g;
  endif;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate "reset"
  a_wait := 0;
  a_s := 0;
  a_bal := 0;
  a_quiet := 0;
  a_rst_tx := 0;
  a_gen := 0;
  b_clear_window();
  b_r := 0;
  b_g := 0;
  b_res := 0;
  b_quiet := 0;
  b_rst_tx := 0;
  b_sync := 0;
  for l : link_t do
    for i : age_t do
      clear_ab(ab[l][i]);
      clear_ba(ba[l][i]);
    endfor;
  endfor;
  clear_ab(stray);
  stray_age := 0;
endstartstate;

-- ============================================================================
-- Rules inside a slot
-- ============================================================================

rule "host enqueue"
  a_wait < WAIT_MAX
==>
  a_wait := a_wait + 1;
endrule;

rule "B grants"
  b_quiet = 0 &
  (b_r + ALLOW - b_g + CNT_MOD) % CNT_MOD >= 1 &
  (b_r + ALLOW - b_g + CNT_MOD) % CNT_MOD <= CNT_AHEAD &
  b_res + stored() < BUF
==>
  b_g := (b_g + 1) % CNT_MOD;
  b_res := b_res + 1;
endrule;

rule "B releases head"
  b_quiet = 0 & b_win[seq_of(b_h) % WIN]
==>
  b_win[seq_of(b_h) % WIN] := false;
  b_h := (b_h + 1) % GHOST_MOD;
  b_timer := 0;
endrule;

ruleset l : link_t do
  rule "deliver A to B"
    ab[l][lat(l) - 1].kind != NONE
  ==>
    b_receive(l, ab[l][lat(l) - 1]);
    clear_ab(ab[l][lat(l) - 1]);
  endrule;

  rule "lose A to B"
    FAULT_LOSS &
    (ab[l][lat(l) - 1].kind = DATA | ab[l][lat(l) - 1].kind = IDLE)
  ==>
    clear_ab(ab[l][lat(l) - 1]);
  endrule;

  rule "duplicate A to B"
    FAULT_DUP & stray.kind = NONE & ab[l][lat(l) - 1].kind = DATA
  ==>
    stray := ab[l][lat(l) - 1];
    stray.copy := true;
    stray_age := lat(l);
    b_receive(l, ab[l][lat(l) - 1]);
    clear_ab(ab[l][lat(l) - 1]);
  endrule;

  rule "deliver B to A"
    ba[l][lat(l) - 1].kind != NONE
  ==>
    a_receive(l, ba[l][lat(l) - 1]);
    clear_ba(ba[l][lat(l) - 1]);
  endrule;

  rule "lose B to A"
    FAULT_LOSS & ba[l][lat(l) - 1].kind = IDLE
  ==>
    clear_ba(ba[l][lat(l) - 1]);
  endrule;
endruleset;

-- A copy keeps the latency bound of the fabric and arrives on the static
-- path, the worst case for its request count.
rule "deliver stray copy"
  stray.kind != NONE
==>
  b_receive(STATIC, stray);
  clear_ab(stray);
  stray_age := 0;
endrule;

-- A resets only with an empty VOQ, so that a reset cannot drain the VOQ
-- for the liveness property. Cells in flight are lost as in any reset.
rule "A resets"
  FAULT_RESET & a_rst_tx = 0 & a_wait = 0
==>
  a_s := 0;
  a_bal := 0;
  new_gen();
  a_quiet := QUIET;
  a_rst_tx := QUIET;
endrule;

rule "B resets"
  FAULT_RESET & b_rst_tx = 0
==>
  b_hear_restart();
  b_rst_tx := QUIET;
endrule;

-- ============================================================================
-- Slot end: timers, shift of the delay lines, cells of the next slot
-- ============================================================================

-- kind 0 static slot, 1 discharge slot toward the peer. Every awake link
-- sends a cell in every slot, DATA when A has an eligible cell on the static
-- link, otherwise IDLE. In a discharge slot A sends ca DATA cells, fewer than
-- it could when its VOQ drained after the snapshot, and idle fill.
ruleset kind : 0..1; ca : 0..2 do
  rule "slot end"
    ab[0][lat(0) - 1].kind = NONE & ab[1][lat(1) - 1].kind = NONE &
    ba[0][lat(0) - 1].kind = NONE & ba[1][lat(1) - 1].kind = NONE &
    (stray.kind = NONE | stray_age < LAT_MAX) &
    (kind = 1 | ca = 0) &
    (ca = 0 | (a_eligible() & a_wait >= ca & a_bal >= ca))
  ==>
    -- timers
    b_loss_tick();
    if b_quiet > 0 then
      b_quiet := b_quiet - 1;
      if b_quiet = 0 then b_sync := a_gen; endif;
    endif;
    if b_rst_tx > 0 then b_rst_tx := b_rst_tx - 1; endif;
    if a_quiet > 0 then a_quiet := a_quiet - 1; endif;
    if a_rst_tx > 0 then a_rst_tx := a_rst_tx - 1; endif;
    if stray.kind != NONE then stray_age := stray_age + 1; endif;

    -- shift
    for l : link_t do
      for i := LAT_MAX - 1 to 1 by -1 do
        ab[l][i] := ab[l][i - 1];
        ba[l][i] := ba[l][i - 1];
      endfor;
      clear_ab(ab[l][0]);
      clear_ba(ba[l][0]);
    endfor;

    -- cells of the next slot
    if kind = 0 then
      if a_rst_tx > 0 then
        a_restart_cell(ab[STATIC][0]);
      elsif a_eligible() then
        a_pick(ab[STATIC][0]);
      else
        a_idle(ab[STATIC][0]);
      endif;
      b_grant_cell(ba[STATIC][0]);
    else
      -- discharge: picks in order on links 0 then 1, idle fill
      for l : link_t do
        if a_rst_tx > 0 then
          a_restart_cell(ab[l][0]);
        elsif l < ca then
          a_pick(ab[l][0]);
        else
          a_idle(ab[l][0]);
        endif;
        b_grant_cell(ba[l][0]);
      endfor;
    endif;
  endrule;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "egress space never overbooked"
  b_res + stored() <= BUF;

invariant "grant count within the allowance of the request"
  b_quiet > 0 |
  (b_r + ALLOW - b_g + CNT_MOD) % CNT_MOD <= REQ_WIN + ALLOW;

-- With both sides running in the same incarnation, every reservation in
-- flight is a grant not yet used or a cell sent and not yet resolved.
invariant "reservations never leak"
  !(a_quiet = 0 & b_quiet = 0 & b_sync = a_gen) |
  b_res = (b_g - cnt_of(a_s) + CNT_MOD) % CNT_MOD
          + (a_s - b_h + GHOST_MOD) % GHOST_MOD - stored();

invariant "A never holds more grants than B issued"
  !(a_quiet = 0 & b_quiet = 0 & b_sync = a_gen) |
  (b_g - cnt_of(a_s) - a_bal + 2 * CNT_MOD) % CNT_MOD <= BUF;

invariant "window spans only sent cells"
  !(a_quiet = 0 & b_quiet = 0 & b_sync = a_gen) |
  (a_s - b_h + GHOST_MOD) % GHOST_MOD <= WIN;

liveness "everything drains"
  a_wait = 0 & a_quiet = 0 & b_quiet = 0 & stored() = 0 & lines_empty();
