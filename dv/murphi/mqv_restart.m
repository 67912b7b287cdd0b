-- ============================================================================
-- mqv_restart.m : link sleep, control wake and RESTART between two cores
-- ============================================================================

-- Core A sends data to core B, and B returns grants only. A has a static
-- link and a slower discharge link toward B, B has a static link toward A.
-- Either static TX link can sleep. Time advances by whole slots in rule
-- "slot end", and a pick leaves two slots after it is made.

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
  BUF        : 2;     -- egress cells that B can reserve for A
  WAIT_MAX   : 2;     -- cells waiting in A's VOQ
  LOSS_TO    : 2;     -- loss timeout in slots, exceeds the skew
  LAT_MAX    : 2;     -- discharge link latency, the static links take 1
  QUIET_REG  : 5;     -- QUIET register
  RX_PIPE    : 1;     -- slots from a cell's arrival to its resequencer check
  GEN_MOD    : 4;     -- ghost incarnation of A's pair sequence
  CTRL_WAIT  : 1;
  SLEEP_IDLE : 1;
  KEEP_SLOTS : 1;     -- a sleeping link sends a SLEEP cell after this many slots
  SILENT_MAX : 3;     -- a sleeping receiver goes down after this much silence
  STATIC     : 1;
  DISCHARGE  : 0;

  -- Fault and rule switches, each set to the design value. Flipping a rule
  -- switch shows the counterexample that the rule prevents.
  FAULT_LOSS     : true;   -- CRC loss of any cell on a static link
  FAULT_OUTAGE   : true;   -- A's static link to B goes down and up
  FAULT_RESET    : true;   -- either core resets
  CTRL_WAKE      : true;   -- control wake of both sides (case S1)
  RX_SLEEP       : true;   -- silence after SLEEP is not a fault
  RESTART_ON_UP  : true;   -- per-peer restart on link up (case S2)
  KEEPALIVE      : true;   -- sleeping links renew the sleep, receivers time it
  QUIET_FLOOR    : true;   -- quiet period at least twice the latency (R5)

  -- The quiet period is the largest of the register, twice the latency plus
  -- the RX pipeline, and the RX sleep limit plus one, fixed at reset here.
  LAT_FLOOR   : 2 * LAT_MAX + RX_PIPE;
  QUIET_SPAN  : (QUIET_REG > LAT_FLOOR) ? QUIET_REG : LAT_FLOOR;
  QUIET_LIMIT : (QUIET_SPAN > SILENT_MAX + 1) ? QUIET_SPAN : SILENT_MAX + 1;
  QUIET       : QUIET_FLOOR ? QUIET_LIMIT : QUIET_REG;

-- ============================================================================
-- Types
-- ============================================================================

type
  link_t   : 0..1;
  gseq_t   : 0..GHOST_MOD-1;
  cnt_t    : 0..CNT_MOD-1;
  gen_t    : 0..GEN_MOD-1;
  quiet_t  : 0..QUIET;
  age_t    : 0..LAT_MAX-1;
  kind_t   : enum { NONE, IDLE, DATA, SLEEP, RST };
  tx_t     : enum { AWAKE, ASLEEP, WAKING };

  -- A to B: request count on every kind but RST, sequence on DATA
  cell_ab_t : record
    kind : kind_t;
    gseq : gseq_t;
    req  : cnt_t;
    gen  : gen_t;       -- ghost
  end;

  -- B to A: grant count on every kind but RST
  cell_ba_t : record
    kind : kind_t;
    gnt  : cnt_t;
  end;

  line_ab_t : array [age_t] of cell_ab_t;

-- ============================================================================
-- State
-- ============================================================================

var
  -- input module A, toward B
  a_wait     : 0..WAIT_MAX;
  a_pipe     : array [0..1] of boolean;   -- picks leaving next slot and the one after
  a_s        : gseq_t;
  a_bal      : 0..BUF;
  a_quiet    : quiet_t;
  a_rst_tx   : quiet_t;
  a_gen      : gen_t;                     -- ghost
  a_req_sent : cnt_t;
  a_mark     : boolean;
  a_k        : 0..CTRL_WAIT;
  a_wake     : boolean;
  a_gapp     : boolean;                   -- grant applied in this slot
  a_tx       : tx_t;
  a_idle     : 0..SLEEP_IDLE;
  a_asleep   : 0..KEEP_SLOTS;
  a_rx_sleep : boolean;

  -- output module B, for source A
  b_h        : gseq_t;
  b_win      : array [0..WIN-1] of boolean;
  b_timer    : 0..LOSS_TO;
  b_r        : cnt_t;
  b_g        : cnt_t;
  b_res      : 0..BUF;
  b_quiet    : quiet_t;
  b_rst_tx   : quiet_t;
  b_sync     : gen_t;                     -- ghost, A's incarnation that B expects
  b_g_sent   : cnt_t;
  b_mark     : boolean;
  b_k        : 0..CTRL_WAIT;
  b_wake     : boolean;
  b_tx       : tx_t;
  b_idle     : 0..SLEEP_IDLE;
  b_rx_sleep : boolean;
  b_rx_down  : boolean;
  b_silent   : 0..SILENT_MAX;

  -- fabric
  ab         : array [link_t] of line_ab_t;
  ba         : cell_ba_t;
  outage     : boolean;
  fault_seen : boolean;                   -- ghost, any loss, outage or reset so far

-- ============================================================================
-- Helpers
-- ============================================================================

function lat(l : link_t) : 1..LAT_MAX;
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
  return (new_val + CNT_MOD - held) % CNT_MOD;
end;

function taken(new_val : cnt_t; held : cnt_t) : boolean;
var d : 0..CNT_MOD-1;
begin
  d := ahead(new_val, held);
  return d >= 1 & d <= CNT_AHEAD;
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

function picked() : 0..2;
var n : 0..2;
begin
  n := 0;
  for i : 0..1 do
    if a_pipe[i] then n := n + 1; endif;
  endfor;
  return n;
end;

-- Q = min(E, G + W) mod CNT_MOD; cells in the pipe are already picked
function a_request() : cnt_t;
begin
  return (cnt_of(a_s) + picked() + min2(a_wait, a_bal + REQ_WIN)) % CNT_MOD;
end;

function a_blocked() : boolean;
begin
  return a_quiet = 0 & a_wait > 0 & a_bal = 0;
end;

function b_grant_pending() : boolean;
begin
  return b_g != b_g_sent | b_mark;
end;

function a_req_pending() : boolean;
begin
  return a_request() != a_req_sent | a_mark;
end;

-- original of this ghost sequence still on a link
function in_flight(g : gseq_t; gen : gen_t) : boolean;
begin
  for l : link_t do
    for i : age_t do
      if ab[l][i].kind = DATA then
        if ab[l][i].gseq = g & ab[l][i].gen = gen then return true; endif;
      endif;
    endfor;
  endfor;
  return false;
end;

function lines_empty() : boolean;
begin
  for l : link_t do
    for i : age_t do
      if ab[l][i].kind != NONE then return false; endif;
    endfor;
  endfor;
  return ba.kind = NONE;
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

-- Present entries are released in order, missing ones before the last
-- present one are counted lost, and the head returns to 0.
procedure b_flush();
begin
  for i : 0..WIN-1 do b_win[i] := false; endfor;
  b_h := 0;
  b_timer := 0;
end;

procedure b_restart();
begin
  b_res := 0;
  b_flush();
  b_r := 0;
  b_g := 0;
  b_g_sent := 0;
  b_mark := false;
  b_k := 0;
  b_wake := false;
  b_quiet := QUIET;
  undefine b_sync;
end;

procedure b_data(c : cell_ab_t);
var
  off : 0..SEQ_MOD-1;
  idx : 0..WIN-1;
begin
  off := (seq_of(c.gseq) + SEQ_MOD - seq_of(b_h)) % SEQ_MOD;
  idx := seq_of(c.gseq) % WIN;
  if off < WIN then
    assert !b_win[idx] "duplicate cell accepted";
    assert c.gen = b_sync "cell of an earlier incarnation after the quiet period";
    assert c.gseq = (b_h + off) % GHOST_MOD "cell accepted one lap off";
    assert b_res > 0 "cell arrived without a reservation";
    b_res := b_res - 1;
    b_win[idx] := true;
  elsif off < OOW_END then
    error "cell out of window";
  else
    error "cell late, skipped while in flight";
  endif;
end;

procedure b_receive(l : link_t; c : cell_ab_t);
begin
  -- any good cell ends the receiver's sleep; a cell on a down link only
  -- brings it up
  if l = STATIC then
    b_rx_sleep := false;
    b_silent := 0;
    if b_rx_down then
      b_rx_down := false;
      if RESTART_ON_UP then
        b_restart();
        b_rst_tx := QUIET;
      endif;
      return;
    endif;
  endif;

  switch c.kind
  case RST:
    assert l = STATIC "RESTART on a discharge link";
    b_restart();
  case SLEEP:
    assert l = STATIC "SLEEP on a discharge link";
    if RX_SLEEP then b_rx_sleep := true; endif;
    if b_quiet = 0 then
      if taken(c.req, b_r) then b_r := c.req;
      elsif c.req = b_r then b_mark := true;
      endif;
    endif;
  case IDLE, DATA:
    if b_quiet = 0 then
      if l = STATIC then
        if taken(c.req, b_r) then b_r := c.req;
        elsif c.req = b_r then b_mark := true;
        endif;
      endif;
      if c.kind = DATA then b_data(c); endif;
    endif;
  else
    error "unexpected cell at B";
  endswitch;
end;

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

procedure a_restart();
begin
  a_s := 0;
  a_bal := 0;
  if a_quiet = 0 then a_gen := (a_gen + 1) % GEN_MOD; endif;
  a_quiet := QUIET;
  -- picked cells toward the peer are dropped and counted at TX
  a_pipe[0] := false;
  a_pipe[1] := false;
  a_mark := true;
  a_k := 0;
  a_wake := false;
end;

procedure a_receive(c : cell_ba_t);
var d : 0..CNT_MOD-1;
begin
  a_rx_sleep := false;
  switch c.kind
  case RST:
    a_restart();
  case IDLE, SLEEP:
    if c.kind = SLEEP & RX_SLEEP then a_rx_sleep := true; endif;
    if a_quiet = 0 & taken(c.gnt, (cnt_of(a_s) + picked() + a_bal) % CNT_MOD) then
      d := ahead(c.gnt, (cnt_of(a_s) + picked() + a_bal) % CNT_MOD);
      assert a_bal + d <= BUF "balance beyond the egress reservations";
      a_bal := a_bal + d;
      a_gapp := true;
    endif;
  else
    error "unexpected cell at A";
  endswitch;
end;

-- ============================================================================
-- TX links
-- ============================================================================

-- Cell of A's static link for the next slot. A link that sends its message
-- reports it, which ends a control wake.
procedure a_send(var c : cell_ab_t);
begin
  undefine c;
  if a_rst_tx > 0 then
    c.kind := RST;
    return;
  endif;
  if a_pipe[0] then
    assert a_tx = AWAKE "picked cell meets a sleeping link";
    c.kind := DATA;
    c.gseq := a_s;
    c.gen := a_gen;
    a_s := (a_s + 1) % GHOST_MOD;
    a_pipe[0] := false;
    a_idle := 0;
  elsif a_tx != AWAKE then
    c.kind := NONE;
    return;
  elsif a_idle = SLEEP_IDLE & !a_pipe[1] then
    c.kind := SLEEP;
    a_tx := ASLEEP;
  else
    c.kind := IDLE;
    if a_idle < SLEEP_IDLE then a_idle := a_idle + 1; endif;
  endif;
  c.req := a_request();
  a_req_sent := c.req;
  a_mark := false;
  a_wake := false;
end;

procedure b_send(var c : cell_ba_t);
begin
  undefine c;
  if b_rst_tx > 0 then
    c.kind := RST;
    return;
  endif;
  if b_tx != AWAKE then
    c.kind := NONE;
    return;
  endif;
  if b_idle = SLEEP_IDLE then
    c.kind := SLEEP;
    b_tx := ASLEEP;
  else
    c.kind := IDLE;
    if b_idle < SLEEP_IDLE then b_idle := b_idle + 1; endif;
  endif;
  c.gnt := b_g;
  b_g_sent := b_g;
  b_mark := false;
  b_wake := false;
end;

-- ============================================================================
-- Start
-- ============================================================================

procedure a_reset();
begin
  a_restart();
  a_rst_tx := QUIET;
  a_req_sent := 0;
  a_mark := false;
  a_gapp := false;
  a_tx := AWAKE;
  a_idle := 0;
  a_asleep := 0;
  a_rx_sleep := false;
end;

procedure b_reset();
begin
  b_restart();
  b_rst_tx := QUIET;
  b_tx := AWAKE;
  b_idle := 0;
  b_rx_sleep := false;
  b_rx_down := outage;
  b_silent := 0;
end;

startstate "reset"
  a_wait := 0;
  a_pipe[0] := false;
  a_pipe[1] := false;
  a_s := 0;
  a_bal := 0;
  a_quiet := 0;
  a_rst_tx := 0;
  a_gen := 0;
  a_req_sent := 0;
  a_mark := false;
  a_k := 0;
  a_wake := false;
  a_gapp := false;
  a_tx := AWAKE;
  a_idle := 0;
  a_asleep := 0;
  a_rx_sleep := false;
  b_flush();
  b_r := 0;
  b_g := 0;
  b_res := 0;
  b_quiet := 0;
  b_rst_tx := 0;
  b_sync := 0;
  b_g_sent := 0;
  b_mark := false;
  b_k := 0;
  b_wake := false;
  b_tx := AWAKE;
  b_idle := 0;
  b_rx_sleep := false;
  b_rx_down := false;
  b_silent := 0;
  for l : link_t do
    for i : age_t do clear_ab(ab[l][i]); endfor;
  endfor;
  clear_ba(ba);
  outage := false;
  fault_seen := false;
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
  (b_r + CNT_MOD - b_g) % CNT_MOD >= 1 &
  (b_r + CNT_MOD - b_g) % CNT_MOD <= CNT_AHEAD &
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
    ab[l][lat(l) - 1].kind != NONE & !(l = STATIC & outage)
  ==>
    b_receive(l, ab[l][lat(l) - 1]);
    clear_ab(ab[l][lat(l) - 1]);
  endrule;
endruleset;

-- Cells sent into a down link are lost in the fabric
rule "outage drops A to B"
  ab[STATIC][0].kind != NONE & outage
==>
  clear_ab(ab[STATIC][0]);
endrule;

rule "lose A to B"
  FAULT_LOSS & ab[STATIC][0].kind != NONE & ab[STATIC][0].kind != RST & !outage
==>
  clear_ab(ab[STATIC][0]);
  fault_seen := true;
endrule;

rule "deliver B to A"
  ba.kind != NONE
==>
  a_receive(ba);
  clear_ba(ba);
endrule;

rule "lose B to A"
  FAULT_LOSS & ba.kind != NONE & ba.kind != RST
==>
  clear_ba(ba);
  fault_seen := true;
endrule;

-- The PHY of a sleeping link powers down, and an outage takes it down. A
-- receiver that is not asleep then sees the link go down.
-- The PHY of a sleeping link powers down. A receiver that is not asleep
-- then sees the link go down, which only a lost SLEEP cell allows.
rule "B sees the PHY down"
  !b_rx_down & !b_rx_sleep & a_tx = ASLEEP & ab[STATIC][0].kind = NONE
==>
  b_rx_down := true;
endrule;

-- A sleeping receiver ignores the PHY, so it sees an outage only as
-- silence
rule "outage starts"
  FAULT_OUTAGE & !outage
==>
  outage := true;
  fault_seen := true;
  if !b_rx_sleep then b_rx_down := true; endif;
endrule;

rule "outage ends"
  outage
==>
  outage := false;
endrule;

-- A resets only with an empty VOQ, so that a reset cannot drain the VOQ
-- for the liveness property
rule "A resets"
  FAULT_RESET & a_rst_tx = 0 & a_wait = 0
==>
  a_reset();
  fault_seen := true;
endrule;

rule "B resets"
  FAULT_RESET & b_rst_tx = 0
==>
  b_reset();
  fault_seen := true;
endrule;

-- ============================================================================
-- Slot end: timers, control wakes, link states, cells of the next slot
-- ============================================================================

-- kind 0 is a static slot, kind 1 a discharge slot toward B in which A
-- also sends a staged cell on its slower discharge link, ahead of the static
-- cell in pair_seq. A discharge wakes every link in time, so it only happens
-- with A's static link awake.
ruleset kind : 0..1 do
  rule "slot end"
    ab[STATIC][0].kind = NONE & ab[DISCHARGE][LAT_MAX - 1].kind = NONE &
    ba.kind = NONE &
    (kind = 0 | (a_tx = AWAKE & a_rst_tx = 0 & a_quiet = 0 &
                 a_wait > 0 & a_bal > 0))
  ==>
    -- staged cell of a discharge slot
    ab[DISCHARGE][1] := ab[DISCHARGE][0];
    clear_ab(ab[DISCHARGE][0]);
    if kind = 1 then
      ab[DISCHARGE][0].kind := DATA;
      ab[DISCHARGE][0].gseq := a_s;
      ab[DISCHARGE][0].gen := a_gen;
      ab[DISCHARGE][0].req := 0;
      a_s := (a_s + 1) % GHOST_MOD;
      a_wait := a_wait - 1;
      a_bal := a_bal - 1;
    endif;

    -- timers
    b_loss_tick();
    if b_quiet > 0 then
      b_quiet := b_quiet - 1;
      if b_quiet = 0 then b_sync := a_gen; endif;
    endif;
    if b_rst_tx > 0 then b_rst_tx := b_rst_tx - 1; endif;
    if a_quiet > 0 then a_quiet := a_quiet - 1; endif;
    if a_rst_tx > 0 then a_rst_tx := a_rst_tx - 1; endif;

    -- IM side control wake
    if CTRL_WAKE & a_blocked() & !a_gapp then
      a_k := a_k + 1;
      if a_k = CTRL_WAIT then
        a_mark := true;
        a_wake := true;
        a_k := 0;
      endif;
    else
      a_k := 0;
    endif;
    a_gapp := false;

    -- OM side control wake
    if CTRL_WAKE & b_grant_pending() & b_tx != AWAKE then
      b_k := b_k + 1;
      if b_k = CTRL_WAIT then
        b_wake := true;
        b_k := 0;
      endif;
    else
      b_k := 0;
    endif;

    -- pick for the slot after next
    a_pipe[0] := a_pipe[1];
    a_pipe[1] := false;
    if a_quiet = 0 & a_rst_tx = 0 & a_wait > 0 & a_bal > 0 then
      a_pipe[1] := true;
      a_wait := a_wait - 1;
      a_bal := a_bal - 1;
    endif;

    -- silence at a sleeping receiver
    if b_rx_sleep & !b_rx_down then
      if b_silent = SILENT_MAX then
        if KEEPALIVE then b_rx_down := true; endif;
      else
        b_silent := b_silent + 1;
      endif;
    endif;

    -- Wakes take one slot. A wake for the keep-alive or for messages alone
    -- sends SLEEP at once, and that cell carries the messages.
    if a_tx = WAKING then
      a_tx := AWAKE;
      if !a_pipe[1] then
        a_idle := SLEEP_IDLE;
      else
        a_idle := 0;
      endif;
      a_asleep := 0;
    elsif a_tx = ASLEEP & (a_pipe[1] | a_wake) then
      a_tx := WAKING;
    elsif a_tx = ASLEEP & a_asleep = KEEP_SLOTS - 1 & KEEPALIVE then
      a_tx := WAKING;
      a_asleep := KEEP_SLOTS;
    elsif a_tx = ASLEEP & a_asleep < KEEP_SLOTS - 1 then
      a_asleep := a_asleep + 1;
    endif;
    if b_tx = WAKING then
      b_tx := AWAKE;
      b_idle := SLEEP_IDLE;
    elsif b_tx = ASLEEP & b_wake then
      b_tx := WAKING;
    endif;
    if a_rst_tx > 0 then
      a_tx := AWAKE;
      a_idle := 0;
      a_asleep := 0;
    endif;
    if b_rst_tx > 0 then
      b_tx := AWAKE;
      b_idle := 0;
    endif;

    -- cells of the next slot
    a_send(ab[STATIC][0]);
    b_send(ba);
  endrule;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "egress space never overbooked"
  b_res + stored() <= BUF;

-- While B's receiver is down or the link is cut, B has not yet seen A's
-- restarts and the ghost incarnation can alias.
invariant "reservations never leak"
  !(a_quiet = 0 & b_quiet = 0 & b_sync = a_gen & a_rst_tx = 0 & b_rst_tx = 0 &
    !b_rx_down & !outage) |
  b_res + stored() = (b_g + 2 * CNT_MOD - cnt_of(a_s) - picked()) % CNT_MOD
                     + (a_s + picked() + GHOST_MOD - b_h) % GHOST_MOD;

invariant "window spans only sent cells"
  !(a_quiet = 0 & b_quiet = 0 & b_sync = a_gen & !b_rx_down & !outage) |
  (a_s + GHOST_MOD - b_h) % GHOST_MOD <= WIN;

invariant "silence after SLEEP is not a fault"
  !b_rx_down | fault_seen;

invariant "sleeping link holds no picked cell due"
  a_tx = AWAKE | !a_pipe[0] | a_rst_tx > 0;

liveness "everything drains"
  a_wait = 0 & !a_pipe[0] & !a_pipe[1] & a_quiet = 0 & b_quiet = 0 &
  stored() = 0 & lines_empty();
