-- ============================================================================
-- mqv_staging.m : discharge staging pipeline, one group, cycle by cycle
-- ============================================================================

-- One group of core A serves OM B over two links. Link 1 is the static link
-- of the group. In a discharge slot T both links carry the group's cells,
-- picked in slot T - S_PREP. A static pick in slot p departs in slot
-- p + STATIC_LAT. Both are scaled down from 6 and 4, keeping the two slots by
-- which static cells can overtake a staged one.
-- Picks are stamped with pair_seq in pick order, because the buffer manager
-- delivers the cells of one group in request order. The resequencer of B
-- runs the loss timer of the specification on the arriving cells.

-- ============================================================================
-- Sizes
-- ============================================================================

const
  PHASES     : 4;
  S_PREP     : 4;     -- staging lead in slots
  STATIC_LAT : 2;     -- static pick to departure in slots
  NUM_LINKS  : 2;
  TXS_DEPTH  : 2;     -- static queue, outstanding picks included
  TXD_DEPTH  : 3;     -- discharge queue per link
  SEQ_MOD    : 32;    -- ghost pair_seq space
  WIN        : 16;    -- offsets tracked at the resequencer
  LAT_STATIC : 1;     -- link latency in cycles
  SKEW       : 6;     -- extra latency of link 0 in cycles
  LAT_DIS    : 7;     -- LAT_STATIC + SKEW
  LOSS_TO    : 4;     -- slots, the smallest that passes
  MAX_RUN    : 3;     -- discharge slots in a row
  STATIC     : 1;

-- ============================================================================
-- Types
-- ============================================================================

type
  phase_t  : 0..PHASES-1;
  link_t   : 0..NUM_LINKS-1;
  seq_t    : 0..SEQ_MOD-1;
  due_t    : 0..S_PREP;
  -- ST static, DIS discharge heard in time, LATE discharge not yet heard,
  -- HEARD discharge heard after T - S_PREP (idle fill)
  dec_t    : enum { ST, DIS, LATE, HEARD };

  entry_t : record
    seq : seq_t;
    due : due_t;      -- slots to departure, 0 due now or overdue
  end;

  win_t : array [0..WIN-1] of boolean;

  flight_t : record
    seq : seq_t;
    left : 0..LAT_DIS;   -- cycles to arrival
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  phase     : phase_t;
  tbl       : array [0..S_PREP] of dec_t;    -- entry i is slot now + i
  picked_st : boolean;                       -- static pick made this slot
  picked_dis: 0..NUM_LINKS;                  -- discharge picks made this slot
  dis_stop  : boolean;                       -- VOQ drained for this discharge
  next_seq  : seq_t;

  sq        : array [0..TXS_DEPTH-1] of entry_t;
  sq_n      : 0..TXS_DEPTH;
  dq        : array [link_t] of array [0..TXD_DEPTH-1] of entry_t;
  dq_n      : array [link_t] of 0..TXD_DEPTH;

  fl        : array [link_t] of array [0..1] of flight_t;
  fl_n      : array [link_t] of 0..2;

  -- departure order, ghost
  d_head    : seq_t;
  d_done    : win_t;
  d_timer   : 0..S_PREP;

  -- resequencer of B
  r_win     : win_t;
  r_timer   : 0..LOSS_TO;

-- ============================================================================
-- Helpers
-- ============================================================================

function is_dis(d : dec_t) : boolean;
begin
  return d != ST;
end;

-- discharge slots in a row at the far end of the table
function dis_run() : 0..S_PREP+1;
var n : 0..S_PREP+1;
begin
  n := 0;
  for i := S_PREP to 0 by -1 do
    if n = S_PREP - i & is_dis(tbl[i]) then n := n + 1; endif;
  endfor;
  return n;
end;

function known_dis(d : dec_t) : boolean;
begin
  return d = DIS | d = HEARD;
end;

procedure pop_static();
begin
  for i := 0 to TXS_DEPTH - 1 do
    if i + 1 < sq_n then sq[i] := sq[i + 1]; else undefine sq[i]; endif;
  endfor;
  sq_n := sq_n - 1;
end;

procedure pop_dis(l : link_t);
begin
  for i := 0 to TXD_DEPTH - 1 do
    if i + 1 < dq_n[l] then dq[l][i] := dq[l][i + 1]; else undefine dq[l][i]; endif;
  endfor;
  dq_n[l] := dq_n[l] - 1;
end;

-- Sequence numbers are held relative to the resequencer head, so that
-- states that differ only by a shift of pair_seq are one state.
procedure rebase(k : seq_t);
begin
  for i : 0..TXS_DEPTH-1 do
    if i < sq_n then sq[i].seq := (sq[i].seq + SEQ_MOD - k) % SEQ_MOD; endif;
  endfor;
  for l : link_t do
    for i : 0..TXD_DEPTH-1 do
      if i < dq_n[l] then
        dq[l][i].seq := (dq[l][i].seq + SEQ_MOD - k) % SEQ_MOD;
      endif;
    endfor;
    for i : 0..1 do
      if i < fl_n[l] then
        fl[l][i].seq := (fl[l][i].seq + SEQ_MOD - k) % SEQ_MOD;
      endif;
    endfor;
  endfor;
  next_seq := (next_seq + SEQ_MOD - k) % SEQ_MOD;
  d_head := (d_head + SEQ_MOD - k) % SEQ_MOD;
end;

procedure send(l : link_t; s : seq_t);
var o : 0..SEQ_MOD-1;
begin
  assert fl_n[l] < 2 "link flight list overflow";
  fl[l][fl_n[l]].seq := s;
  if l = STATIC then
    fl[l][fl_n[l]].left := LAT_STATIC;
  else
    fl[l][fl_n[l]].left := LAT_DIS;
  endif;
  fl_n[l] := fl_n[l] + 1;

  o := (s - d_head + SEQ_MOD) % SEQ_MOD;
  assert o < WIN "departure beyond the tracked window";
  assert !d_done[o] "cell departed twice";
  d_done[o] := true;
  while d_done[0] do
    for i := 0 to WIN - 2 do d_done[i] := d_done[i + 1]; endfor;
    d_done[WIN - 1] := false;
    d_head := (d_head + 1) % SEQ_MOD;
    d_timer := 0;
  endwhile;
end;

procedure arrive(s : seq_t);
var k : seq_t;
begin
  assert s < WIN "cell outside the window or behind the head";
  assert !r_win[s] "duplicate arrival";
  r_win[s] := true;
  k := 0;
  while r_win[0] do
    for i := 0 to WIN - 2 do r_win[i] := r_win[i + 1]; endfor;
    r_win[WIN - 1] := false;
    k := k + 1;
    r_timer := 0;
  endwhile;
  if k > 0 then rebase(k); endif;
end;

function any_later(w : win_t) : boolean;
begin
  for i : 0..WIN-1 do
    if w[i] then return true; endif;
  endfor;
  return false;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate "reset"
  phase := 0;
  for i : 0..S_PREP do tbl[i] := ST; endfor;
  picked_st := false;
  picked_dis := 0;
  dis_stop := false;
  next_seq := 0;
  undefine sq;
  sq_n := 0;
  undefine dq;
  undefine fl;
  for l : link_t do
    dq_n[l] := 0;
    fl_n[l] := 0;
  endfor;
  d_head := 0;
  for i : 0..WIN-1 do d_done[i] := false; r_win[i] := false; endfor;
  d_timer := 0;
  r_timer := 0;
endstartstate;

-- ============================================================================
-- One cycle
-- ============================================================================

-- pick 0 none, 1 static, 2 discharge, 3 end of the discharge picks (VOQ
-- drained); fresh is the decision heard for slot now + S_PREP at the next
-- slot start; learn hears a late decision in this cycle.
ruleset pick : 0..3; fresh : dec_t; learn : 0..S_PREP do
  rule "cycle"
    -- one pick per cycle; a static pick skips a known discharge slot
    (pick != 1 | (!picked_st & !known_dis(tbl[STATIC_LAT]) &
                  sq_n < TXS_DEPTH)) &
    (pick != 2 | (tbl[S_PREP] = DIS & !dis_stop & picked_dis < NUM_LINKS)) &
    (pick != 3 | (tbl[S_PREP] = DIS & !dis_stop & picked_dis < NUM_LINKS)) &
    -- a static pick or an idle cycle leaves room for the discharge picks
    (pick >= 2 | tbl[S_PREP] != DIS | dis_stop |
     PHASES - 1 - phase >= NUM_LINKS - picked_dis) &
    -- a late decision is heard before its slot starts
    (learn = 0 | tbl[learn] = LATE) &
    (phase != PHASES - 1 | tbl[1] != LATE | learn = 1) &
    -- decisions enter the table at slot starts only, at most MAX_RUN in a row
    (phase = PHASES - 1 | fresh = ST) &
    fresh != HEARD &
    (fresh = ST | dis_run() < MAX_RUN)
  ==>
  var
    nxt : 0..PHASES-1;
    l   : 0..NUM_LINKS-1;
  begin
    -- hear a late decision
    if learn != 0 then tbl[learn] := HEARD; endif;

    -- group picks, stamped in pick order
    if pick = 1 then
      sq[sq_n].seq := next_seq;
      sq[sq_n].due := STATIC_LAT;
      sq_n := sq_n + 1;
      next_seq := (next_seq + 1) % SEQ_MOD;
      picked_st := true;
    elsif pick = 2 then
      l := picked_dis;
      assert dq_n[l] < TXD_DEPTH "discharge queue overflow";
      dq[l][dq_n[l]].seq := next_seq;
      dq[l][dq_n[l]].due := S_PREP;
      dq_n[l] := dq_n[l] + 1;
      next_seq := (next_seq + 1) % SEQ_MOD;
      picked_dis := picked_dis + 1;
    elsif pick = 3 then
      dis_stop := true;
    endif;

    -- links, arrivals at the resequencer at any phase
    for k : link_t do
      for j : 0..1 do
        if j < fl_n[k] then fl[k][j].left := fl[k][j].left - 1; endif;
      endfor;
      while fl_n[k] > 0 & fl[k][0].left = 0 do
        arrive(fl[k][0].seq);
        if fl_n[k] = 2 then
          fl[k][0] := fl[k][1];
        else
          undefine fl[k][0];
        endif;
        undefine fl[k][1];
        fl_n[k] := fl_n[k] - 1;
      endwhile;
    endfor;

    nxt := (phase + 1) % PHASES;
    if nxt = 0 then
      -- slot start: loss timers first, so that a skip wins over an arrival
      if !r_win[0] & any_later(r_win) then
        assert r_timer + 1 < LOSS_TO "fault-free cell skipped by the loss timeout";
        r_timer := r_timer + 1;
      else
        r_timer := 0;
      endif;
      if any_later(d_done) then
        assert d_timer < S_PREP "static cells overtook a staged cell by more than S_PREP";
        d_timer := d_timer + 1;
      else
        d_timer := 0;
      endif;

      -- every discharge pick for a slot is made in its staging slot
      assert tbl[S_PREP] != DIS | dis_stop | picked_dis = NUM_LINKS
        "discharge picks not finished in the staging slot";

      -- next slot
      for i := 0 to S_PREP - 1 do tbl[i] := tbl[i + 1]; endfor;
      tbl[S_PREP] := fresh;
      picked_st := false;
      picked_dis := 0;
      dis_stop := false;
      for i := 0 to TXS_DEPTH - 1 do
        if i < sq_n then
          if sq[i].due > 0 then sq[i].due := sq[i].due - 1; endif;
        endif;
      endfor;
      for k : link_t do
        for i := 0 to TXD_DEPTH - 1 do
          if i < dq_n[k] then
            assert dq[k][i].due > 0 "staged cell missed its discharge slot";
            dq[k][i].due := dq[k][i].due - 1;
          endif;
        endfor;
      endfor;

      -- departures: beat 0 of the slot now starting
      if tbl[0] = DIS then
        for k : link_t do
          if dq_n[k] > 0 then
            if dq[k][0].due = 0 then
              send(k, dq[k][0].seq);
              pop_dis(k);
            endif;
          endif;
        endfor;
      elsif tbl[0] = ST then
        if sq_n > 0 then
          if sq[0].due = 0 then
            send(STATIC, sq[0].seq);
            pop_static();
          endif;
        endif;
      endif;
    endif;
    phase := nxt;
  endrule;
endruleset;
