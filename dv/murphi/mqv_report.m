-- ============================================================================
-- mqv_report.m : sequence report releasing the charge of lost cells
-- ============================================================================

-- One source and one output module of a pair, with two VOQs of the pair at
-- two ports. The moduli are scaled down from the design: pair_seq 512 to 8,
-- the stamp count and the expected count 128 to 8, flow_seq 64 to 4. Pair
-- positions and stamp counts are kept at ghost width 16, and the design
-- fields are their low bits. Requests and grants are heard at once, so G is
-- one count for the VOQ and its flow. The output module may hear RESTART
-- from the source, and a release queue item may be a skip notice toward
-- reassembly.

-- ============================================================================
-- Sizes
-- ============================================================================

const
  FLOWS      : 2;
  SEQ_MOD    : 8;     -- pair_seq space
  HALF_SEQ   : 4;     -- offsets from here on mean the head has passed P
  COUNT_MOD  : 8;     -- N, e and the report count
  FSEQ_MOD   : 4;     -- flow_seq
  GHOST_MOD  : 16;    -- ghost pair position and stamp count
  WIN        : 2;     -- window entries, also the cells reserved for the pair
  BACKLOG    : 1;     -- cells waiting in a VOQ
  REQ_WIN    : 1;     -- W
  ALLOW      : 1;     -- A
  QUEUE      : 1;     -- releases on their way from the window
  REPORTS    : 1;     -- reports on their way
  SKEW_CELLS : 1;     -- cells that can overtake a report, at most HALF_SEQ
  LOST_MAX   : 4;     -- lost cells of a flow still charged, below COUNT_MOD

  -- Rule switches, each set to the design value. Flipping one shows the
  -- counterexample that the rule prevents.
  WAIT_DRAIN    : true;   -- resolve only with D, no release on its way
  DROP_PASSED   : true;   -- drop a report whose P the head has passed
  WIDE_COUNT    : true;   -- e and s one bit wider than flow_seq
  READ_TOGETHER : true;   -- P and N read in one cycle
  END_SKIP      : true;   -- skip missing entries up to the resequencer's P
  AFTER_SKEW    : true;   -- end skip only after the cells below P have landed
  STOP_AT_P     : true;   -- end skip stops at P
  AFTER_QUIET   : true;   -- reports taken from the end of the quiet period and flush
  QUIET_BOUND   : true;   -- quiet period outlasts the earlier epoch in the fabric
  END_NOTICE    : true;   -- an end skip sends reassembly a notice

  LOST_WIN   : WIN - 1;   -- lost entries in the window at once
  SPARE_MAX  : BACKLOG + ALLOW;
  CHARGE_MAX : SPARE_MAX + WIN + LOST_MAX;
  UNUSED_MAX : SPARE_MAX + WIN + QUEUE + LOST_MAX;

-- ============================================================================
-- Types
-- ============================================================================

type
  flow_t   : scalarset(FLOWS);
  ghost_t  : 0..GHOST_MOD-1;
  count_t  : 0..COUNT_MOD-1;
  slot_t   : 0..WIN-1;
  span_t   : 0..WIN;
  charge_t : 0..CHARGE_MAX;
  status_t : enum { FREE, FLIGHT, LOST, PRESENT };

  entry_t : record
    status : status_t;
    flow   : flow_t;
    count  : ghost_t;     -- N_v at the stamp, flow_seq is its low bits
  end;

  release_t : record
    notice : boolean;     -- skip notice, no cell
    after  : boolean;     -- left the window after the last skip
    flow   : flow_t;
    count  : ghost_t;
  end;

  report_t : record
    valid : boolean;
    flow  : flow_t;
    count : ghost_t;      -- s is its low bits
    pos   : ghost_t;      -- P is its low bits
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- input module
  im_wait  : array [flow_t] of 0..BACKLOG;    -- E - S
  im_count : array [flow_t] of ghost_t;       -- N_v
  im_pos   : ghost_t;                         -- P
  im_latch : report_t;                        -- N read ahead of P
  gnt      : array [flow_t] of count_t;       -- G

  -- fabric and resequencer
  win      : array [slot_t] of entry_t;       -- positions H to P - 1
  head     : ghost_t;                         -- H
  queue    : array [0..QUEUE-1] of release_t;
  queue_n  : 0..QUEUE;
  fly      : array [0..REPORTS-1] of report_t;
  tail     : ghost_t;                         -- P of the last report taken
  tail_ok  : boolean;                         -- P at most WIN ahead of H
  stopped  : boolean;                         -- the source sends no more DATA
  quiet    : boolean;                         -- quiet period or flush toward the source
  waiting  : boolean;                         -- no report of the source taken
  stale    : boolean;                         -- cells or reports of the earlier epoch in the fabric
  notice   : boolean;                         -- skip notice waiting for the release queue
  behind   : boolean;                         -- reassembly has not seen the last skip
  inflight : 0..FLOWS*COUNT_MOD+WIN;          -- F_x

  -- egress credit scheduler
  expect   : array [flow_t] of count_t;       -- e_f
  charge   : array [flow_t] of charge_t;      -- K(x, p)
  unused   : array [flow_t] of 0..UNUSED_MAX;
  held     : report_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function count_mod() : 1..COUNT_MOD;
begin
  if WIDE_COUNT then return COUNT_MOD; else return FSEQ_MOD; endif;
end;

function pair_seq(g : ghost_t) : 0..SEQ_MOD-1;
begin
  return g % SEQ_MOD;
end;

-- G - S, the grants of the VOQ not yet used
function spare(f : flow_t) : 0..COUNT_MOD-1;
begin
  return (gnt[f] - im_count[f] % COUNT_MOD + COUNT_MOD) % COUNT_MOD;
end;

function span() : 0..GHOST_MOD-1;
begin
  return (im_pos - head + GHOST_MOD) % GHOST_MOD;
end;

function entries(f : flow_t; s : status_t) : span_t;
var n : span_t;
begin
  n := 0;
  for i : slot_t do
    if win[i].status = s then
      if win[i].flow = f then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function lost_entries() : span_t;
var n : span_t;
begin
  n := 0;
  for i : slot_t do
    if win[i].status = LOST then n := n + 1; endif;
  endfor;
  return n;
end;

-- a cell of f stamped before count still to be released or skipped
function on_its_way(f : flow_t; count : ghost_t) : boolean;
begin
  for o : slot_t do
    if win[o].status != FREE then
      if win[o].flow = f & (count - win[o].count + GHOST_MOD) % GHOST_MOD < GHOST_MOD / 2
         & win[o].count != count then
        return true;
      endif;
    endif;
  endfor;
  for i := 0 to QUEUE - 1 do
    if i < queue_n then
      if !queue[i].notice then
        if queue[i].flow = f & (count - queue[i].count + GHOST_MOD) % GHOST_MOD < GHOST_MOD / 2
           & queue[i].count != count then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

-- D_f = R_f + A - G_f, with R_f = min(E, G + W) heard at once
function room(f : flow_t) : boolean;
var ahead : -SPARE_MAX..REQ_WIN;
begin
  ahead := im_wait[f] - spare(f);
  if ahead > REQ_WIN then ahead := REQ_WIN; endif;
  return ahead + ALLOW >= 1;
end;

-- cells reserved for the pair: grants not used and window positions
function reserved() : 0..FLOWS*COUNT_MOD+GHOST_MOD;
var n : 0..FLOWS*COUNT_MOD+GHOST_MOD;
begin
  n := span();
  for f : flow_t do n := n + spare(f); endfor;
  return n;
end;

-- LOST entries from the head up to the first present one, 0 if none
function skip_run() : span_t;
var
  n    : span_t;
  slot : slot_t;
begin
  n := 0;
  for o := 0 to WIN - 1 do
    if o < span() then
      slot := (head + o) % WIN;
      if win[slot].status = PRESENT then
        return n;
      elsif win[slot].status = LOST & n = o then
        n := n + 1;
      else
        return 0;
      endif;
    endif;
  endfor;
  return 0;
end;

-- The scheduler looks at its report every cycle, so it drops a report that
-- the head has passed before the head moves again. A report on its way
-- arrives within the skew, so the head passes its P by at most SKEW_CELLS
-- before the report is taken or lost. Beyond HALF_SEQ the drop test aliases.
function head_may_move(step : span_t) : boolean;
var passed : ghost_t;
begin
  if held.valid then
    if (pair_seq(held.pos) - pair_seq(head) + SEQ_MOD) % SEQ_MOD >= HALF_SEQ then
      return false;
    endif;
  endif;
  for i := 0 to REPORTS - 1 do
    if fly[i].valid then
      passed := (head + step - fly[i].pos + GHOST_MOD) % GHOST_MOD;
      if passed > SKEW_CELLS & passed < GHOST_MOD - WIN then return false; endif;
    endif;
  endfor;
  return true;
end;

-- offset of the resequencer's P from the head, on the design's pair_seq
function tail_ahead() : 0..SEQ_MOD-1;
begin
  if !tail_ok then return 0; endif;
  return (pair_seq(tail) - pair_seq(head) + SEQ_MOD) % SEQ_MOD;
end;

-- The resequencer keeps P only while it lies 1 to WIN beyond the head, so a
-- P that the head has passed never aliases after the pair_seq wraps.
procedure check_tail();
begin
  if tail_ok then
    if tail_ahead() = 0 | tail_ahead() > WIN then
      tail_ok := false;
      undefine tail;
    endif;
  endif;
end;

-- entries the end skip covers
function end_run() : span_t;
var n : 0..SEQ_MOD;
begin
  n := tail_ahead();
  if n = WIN then n := WIN - 1; endif;
  if !STOP_AT_P then n := n + 1; endif;
  assert n <= span() "skip passes positions not yet stamped";
  return n;
end;

-- grants not used and stamped cells neither accepted nor skipped
function unskipped() : 0..FLOWS*COUNT_MOD+WIN;
var n : 0..FLOWS*COUNT_MOD+WIN;
begin
  n := 0;
  for f : flow_t do n := n + spare(f) + entries(f, FLIGHT) + entries(f, LOST); endfor;
  return n;
end;

procedure clear_report(var r : report_t);
begin
  undefine r;
  r.valid := false;
end;

procedure clear_entry(var e : entry_t);
begin
  undefine e;
  e.status := FREE;
end;

function report_key(r : report_t) : 0..GHOST_MOD*GHOST_MOD;
begin
  return r.count * GHOST_MOD + r.pos;
end;

-- Reports on their way form a set, so they are kept packed and sorted.
procedure sort_reports();
var r : report_t;
begin
  for k : 0..REPORTS-1 do
    for i : 0..REPORTS-1 do
      if i + 1 < REPORTS then
        if !fly[i].valid & fly[i + 1].valid then
          fly[i] := fly[i + 1];
          clear_report(fly[i + 1]);
        elsif fly[i].valid & fly[i + 1].valid then
          if report_key(fly[i]) > report_key(fly[i + 1]) then
            r := fly[i];
            fly[i] := fly[i + 1];
            fly[i + 1] := r;
          endif;
        endif;
      endif;
    endfor;
  endfor;
end;

procedure send_report(f : flow_t; count : ghost_t; pos : ghost_t);
begin
  fly[REPORTS - 1].valid := true;
  fly[REPORTS - 1].flow := f;
  fly[REPORTS - 1].count := count;
  fly[REPORTS - 1].pos := pos;
  sort_reports();
end;

-- Only differences of pair positions and of the counts of one flow are
-- ever compared, so the rules that move H or N_v rebase the positions on H
-- and the counts of each flow on its N_v. Every state is then held once
-- rather than once for each lap of the counters.
procedure rebase();
var
  old  : array [slot_t] of entry_t;
  base : ghost_t;
begin
  base := head;
  old := win;
  for o : slot_t do win[o] := old[(base + o) % WIN]; endfor;
  im_pos := (im_pos - base + GHOST_MOD) % GHOST_MOD;
  for i := 0 to REPORTS - 1 do
    if fly[i].valid then fly[i].pos := (fly[i].pos - base + GHOST_MOD) % GHOST_MOD; endif;
  endfor;
  if held.valid then held.pos := (held.pos - base + GHOST_MOD) % GHOST_MOD; endif;
  if tail_ok then tail := (tail - base + GHOST_MOD) % GHOST_MOD; endif;
  head := 0;

  for f : flow_t do
    base := im_count[f];
    gnt[f] := (gnt[f] - base % COUNT_MOD + COUNT_MOD) % COUNT_MOD;
    expect[f] := (expect[f] - base % count_mod() + count_mod()) % count_mod();
    for o : slot_t do
      if win[o].status != FREE then
        if win[o].flow = f then
          win[o].count := (win[o].count - base + GHOST_MOD) % GHOST_MOD;
        endif;
      endif;
    endfor;
    for i := 0 to QUEUE - 1 do
      if i < queue_n then
        if !queue[i].notice then
          if queue[i].flow = f then
            queue[i].count := (queue[i].count - base + GHOST_MOD) % GHOST_MOD;
          endif;
        endif;
      endif;
    endfor;
    for i := 0 to REPORTS - 1 do
      if fly[i].valid then
        if fly[i].flow = f then
          fly[i].count := (fly[i].count - base + GHOST_MOD) % GHOST_MOD;
        endif;
      endif;
    endfor;
    if held.valid then
      if held.flow = f then held.count := (held.count - base + GHOST_MOD) % GHOST_MOD; endif;
    endif;
    if im_latch.valid then
      if im_latch.flow = f then
        im_latch.count := (im_latch.count - base + GHOST_MOD) % GHOST_MOD;
      endif;
    endif;
    im_count[f] := 0;
  endfor;
  sort_reports();
end;

-- releases of cells or loss notices on their way, skip notices left out
function cells_queued() : 0..QUEUE;
var n : 0..QUEUE;
begin
  n := 0;
  for i := 0 to QUEUE - 1 do
    if i < queue_n then
      if !queue[i].notice then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

procedure use_grants(f : flow_t; n : 0..UNUSED_MAX);
begin
  if unused[f] > n then unused[f] := unused[f] - n; else unused[f] := 0; endif;
end;

-- Reassembly learns of a skip from the next item that leaves the window
procedure note_skip();
begin
  behind := true;
  for i := 0 to QUEUE - 1 do
    if i < queue_n then queue[i].after := false; endif;
  endfor;
end;

-- reports are taken by both units under one rule
function report_open() : boolean;
begin
  return !quiet & !waiting;
end;

-- ============================================================================
-- Scheduler
-- ============================================================================

procedure take_release();
var
  f   : flow_t;
  gap : 0..FSEQ_MOD-1;
begin
  if queue[0].after then behind := false; endif;
  if !queue[0].notice then
    f := queue[0].flow;
    gap := (queue[0].count % FSEQ_MOD - expect[f] % FSEQ_MOD + FSEQ_MOD) % FSEQ_MOD;
    assert gap <= charge[f] "gap beyond the charge";
    charge[f] := charge[f] - gap;
    expect[f] := (expect[f] + gap + 1) % count_mod();
    use_grants(f, gap + 1);
  endif;

  for i : 0..QUEUE-1 do
    if i + 1 < QUEUE then queue[i] := queue[i + 1]; endif;
  endfor;
  undefine queue[QUEUE - 1];
  queue_n := queue_n - 1;

  -- the flag matters only while reassembly is behind
  if !behind then
    for i := 0 to QUEUE - 1 do
      if i < queue_n then queue[i].after := true; endif;
    endfor;
  endif;
end;

procedure resolve();
var
  f : flow_t;
  n : count_t;
begin
  f := held.flow;
  assert !on_its_way(f, held.count) "report counts a cell on its way as lost";

  n := (held.count % count_mod() - expect[f] + count_mod()) % count_mod();
  assert n <= charge[f] "report releases more than the charge";
  charge[f] := charge[f] - n;
  use_grants(f, n);
  expect[f] := held.count % count_mod();

  if head = held.pos then
    assert charge[f] = spare(f) + entries(f, FLIGHT) + entries(f, LOST)
      "report leaves the cells lost below P charged";
  endif;

  -- With nothing stamped since P and nothing on its way, every lost cell of
  -- the flow must be released, and only its unused grants stay charged.
  if held.pos = im_pos & head = im_pos & cells_queued() = 0 then
    assert charge[f] = spare(f) & unused[f] = spare(f)
      "lost cells still charged after a report of the present P";
  endif;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate "reset"
  for f : flow_t do
    im_wait[f] := 0;
    im_count[f] := 0;
    gnt[f] := 0;
    expect[f] := 0;
    charge[f] := 0;
    unused[f] := 0;
  endfor;
  im_pos := 0;
  clear_report(im_latch);
  for i : slot_t do clear_entry(win[i]); endfor;
  head := 0;
  undefine queue;
  queue_n := 0;
  for i := 0 to REPORTS - 1 do clear_report(fly[i]); endfor;
  clear_report(held);
  undefine tail;
  tail_ok := false;
  stopped := false;
  inflight := 0;
  quiet := false;
  waiting := false;
  stale := false;
  notice := false;
  behind := false;
endstartstate;

-- ============================================================================
-- Input module
-- ============================================================================

ruleset f : flow_t do
  rule "host appends"
    im_wait[f] < BACKLOG & !stopped
  ==>
    im_wait[f] := im_wait[f] + 1;
  endrule;

  rule "scheduler grants"
    room(f) & reserved() < WIN & !quiet
  ==>
    gnt[f] := (gnt[f] + 1) % COUNT_MOD;
    charge[f] := charge[f] + 1;
    unused[f] := unused[f] + 1;
    inflight := inflight + 1;
  endrule;

  rule "input module stamps"
    im_wait[f] > 0 & spare(f) > 0
  ==>
    assert span() < WIN "stamp beyond the window";
    win[im_pos % WIN].status := FLIGHT;
    win[im_pos % WIN].flow := f;
    win[im_pos % WIN].count := im_count[f];
    im_pos := (im_pos + 1) % GHOST_MOD;
    im_count[f] := (im_count[f] + 1) % GHOST_MOD;
    im_wait[f] := im_wait[f] - 1;
    rebase();
    check_tail();
  endrule;

  rule "input module reports"
    READ_TOGETHER & !fly[REPORTS - 1].valid
  ==>
    send_report(f, im_count[f], im_pos);
  endrule;

  rule "input module reads N"
    !READ_TOGETHER & !im_latch.valid
  ==>
    im_latch.valid := true;
    im_latch.flow := f;
    im_latch.count := im_count[f];
  endrule;
endruleset;

-- The pair carries IDLE cells alone from here on, so nothing follows a
-- lost tail.
rule "source stops"
  !stopped
==>
  stopped := true;
  for f : flow_t do im_wait[f] := 0; endfor;
endrule;

rule "input module reads P"
  !READ_TOGETHER & im_latch.valid & !fly[REPORTS - 1].valid
==>
  send_report(im_latch.flow, im_latch.count, im_pos);
  clear_report(im_latch);
endrule;

-- ============================================================================
-- Fabric
-- ============================================================================

ruleset i : slot_t do
  rule "fabric delivers a cell"
    win[i].status = FLIGHT
  ==>
    assert charge[win[i].flow] > 0 "cell accepted without a charge";
    charge[win[i].flow] := charge[win[i].flow] - 1;
    inflight := inflight - 1;
    win[i].status := PRESENT;
    if !AFTER_QUIET then waiting := false; endif;
  endrule;

  rule "fabric loses a cell"
    win[i].status = FLIGHT &
    lost_entries() < LOST_WIN &
    charge[win[i].flow] < spare(win[i].flow) + entries(win[i].flow, FLIGHT) + LOST_MAX
  ==>
    win[i].status := LOST;
  endrule;
endruleset;

ruleset i : 0..REPORTS-1 do
  rule "report arrives"
    fly[i].valid
  ==>
    if report_open() then
      if !held.valid then held := fly[i]; endif;
      tail := fly[i].pos;
      tail_ok := true;
      check_tail();
    endif;
    clear_report(fly[i]);
    sort_reports();
  endrule;

  rule "fabric loses a report"
    fly[i].valid
  ==>
    clear_report(fly[i]);
    sort_reports();
  endrule;
endruleset;

-- ============================================================================
-- Resequencer
-- ============================================================================

rule "resequencer releases the head"
  span() > 0 & win[head % WIN].status = PRESENT & queue_n < QUEUE & head_may_move(1)
==>
  queue[queue_n].notice := false;
  queue[queue_n].after := true;
  queue[queue_n].flow := win[head % WIN].flow;
  queue[queue_n].count := win[head % WIN].count;
  queue_n := queue_n + 1;
  clear_entry(win[head % WIN]);
  head := (head + 1) % GHOST_MOD;
  rebase();
  check_tail();
endrule;

-- The loss timeout exceeds the skew, so only cells lost in the fabric are
-- skipped.
rule "resequencer skips"
  skip_run() > 0 & head_may_move(skip_run())
==>
  var run : span_t;
  begin
    run := skip_run();
    for o := 0 to WIN - 1 do
      if o < run then clear_entry(win[(head + o) % WIN]); endif;
    endfor;
    head := (head + run) % GHOST_MOD;
    inflight := inflight - run;
    note_skip();
    rebase();
    check_tail();
endrule;

-- With no entry present, the missing entries before the resequencer's P are
-- skipped, at most WIN - 1 at once as the window index allows. The timeout
-- exceeds the staging time and the skew, so every cell below P has landed
-- or been lost by then.
rule "resequencer skips to the report"
  END_SKIP & tail_ahead() > 0 & span() > 0 &
  (forall o : slot_t do win[o].status != PRESENT endforall) &
  (!AFTER_SKEW | forall o : slot_t do
     (o >= tail_ahead() | win[(head + o) % WIN].status != FLIGHT) endforall) &
  head_may_move(end_run())
==>
  var run : span_t;
  begin
    run := end_run();
    for o := 0 to WIN - 1 do
      if o < run then
        assert win[(head + o) % WIN].status = LOST "cell declared lost while it can still arrive";
        clear_entry(win[(head + o) % WIN]);
      endif;
    endfor;
    head := (head + run) % GHOST_MOD;
    inflight := inflight - run;
    note_skip();
    if END_NOTICE then notice := true; endif;
    rebase();
    check_tail();
endrule;

-- The notice takes a place in the release queue, behind every release
-- before the skip.
rule "resequencer sends the skip notice"
  notice & queue_n < QUEUE
==>
  undefine queue[queue_n];
  queue[queue_n].notice := true;
  queue[queue_n].after := true;
  queue_n := queue_n + 1;
  notice := false;
endrule;

-- ============================================================================
-- Restart
-- ============================================================================

-- The output module hears RESTART from the source. Both ends restart
-- pair_seq and the stamp counts, the reservations and charges of the source
-- are released, and its window is flushed. The flush is taken as done at
-- once, its releases being ignored by the scheduler. Cells and reports of the
-- earlier epoch that are still in the fabric are dropped if they arrive in
-- the quiet period. A source that has stopped is not restarted, so that a
-- restart never stands in for the release that the liveness properties
-- look for.
rule "output module hears RESTART"
  !stopped
==>
  for o : slot_t do
    if win[o].status = FLIGHT then stale := true; endif;
    clear_entry(win[o]);
  endfor;
  for i := 0 to REPORTS - 1 do
    if fly[i].valid then stale := true; endif;
    clear_report(fly[i]);
  endfor;
  undefine queue;
  queue_n := 0;
  clear_report(held);
  clear_report(im_latch);
  undefine tail;
  tail_ok := false;
  head := 0;
  im_pos := 0;
  for f : flow_t do
    im_count[f] := 0;
    gnt[f] := 0;
    expect[f] := 0;
    charge[f] := 0;
    unused[f] := 0;
  endfor;
  inflight := 0;
  notice := false;
  behind := false;
  quiet := true;
  waiting := true;
endrule;

-- The quiet period lasts past the flight of every cell and report sent
-- before the restart.
rule "earlier epoch leaves the fabric"
  stale
==>
  stale := false;
endrule;

rule "quiet period ends"
  quiet & (!stale | !QUIET_BOUND)
==>
  quiet := false;
  if AFTER_QUIET then waiting := false; endif;
endrule;

-- Without the bound, a report of the earlier epoch can come after the quiet
-- period, naming any flow, count and P.
ruleset f : flow_t; c : count_t; d : 1..WIN do
  rule "report of the earlier epoch arrives"
    stale & !quiet & report_open()
  ==>
    if !held.valid then
      held.valid := true;
      held.flow := f;
      held.count := (im_count[f] + c) % GHOST_MOD;
      held.pos := (head + d) % GHOST_MOD;
    endif;
    tail := (head + d) % GHOST_MOD;
    tail_ok := true;
    check_tail();
  endrule;
endruleset;


-- ============================================================================
-- Scheduler rules
-- ============================================================================

rule "scheduler takes a release"
  queue_n > 0
==>
  take_release();
endrule;

rule "scheduler looks at the report"
  held.valid &
  ((pair_seq(held.pos) = pair_seq(head) & (cells_queued() = 0 | !WAIT_DRAIN)) |
   (pair_seq(held.pos) - pair_seq(head) + SEQ_MOD) % SEQ_MOD >= HALF_SEQ)
==>
  if pair_seq(held.pos) = pair_seq(head) | !DROP_PASSED then
    resolve();
  endif;
  clear_report(held);
endrule;

rule "scheduler drops the report"
  held.valid
==>
  clear_report(held);
endrule;

rule "source settles"
  span() = 0 & cells_queued() = 0 &
  (forall f : flow_t do spare(f) = 0 endforall) &
  (exists f : flow_t do charge[f] > 0 endexists)
==>
  for f : flow_t do
    charge[f] := 0;
    unused[f] := 0;
    expect[f] := gnt[f] % count_mod();
  endfor;
endrule;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "F_x counts the unused grants and the cells neither accepted nor skipped"
  inflight = unskipped();

invariant "charge covers the cells granted and not lost"
  forall f : flow_t do
    charge[f] >= spare(f) + entries(f, FLIGHT)
  endforall;

liveness "every lost cell can be released"
  forall f : flow_t do
    charge[f] = spare(f) + entries(f, FLIGHT)
  endforall;

liveness "reassembly sees every skip"
  !behind;
