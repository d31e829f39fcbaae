const
  TRACKER_COUNT: 3;
  LINE_COUNT: 2;
  QUEUE_DEPTH: 2;
  ARRIVAL_BUDGET: 4;

  -- design rules that can be switched off to replay their failure
  FORWARD_ALLOCATION: true;
  FORWARD_RETIREMENT: true;
  FORWARD_CLASSIFICATION: true;
  FORWARD_DISPATCH: true;
  FORWARD_SLOT: true;
  S2_SEES_RETIREMENT: true;
  BYPASS_DECISION: true;
  CAPTURE_DRAIN: true;
  SLOT_AT_HEAD: true;

type
  tracker_t: 0 .. TRACKER_COUNT - 1;
  -- trackers, then the back-invalidation slot, then none
  entry_t: 0 .. TRACKER_COUNT + 1;
  line_t: 0 .. LINE_COUNT - 1;
  rank_t: 0 .. TRACKER_COUNT - 1;
  count_t: 0 .. TRACKER_COUNT;
  queue_index_t: 0 .. QUEUE_DEPTH - 1;
  queue_count_t: 0 .. QUEUE_DEPTH;

  -- a read allocates on a miss, a writeback frees its own entry on a hit
  kind_t: enum { K_READ, K_WB };

  phase_t: enum { P_WAIT, P_READY, P_SLOT_WAIT, P_PIPE, P_ACTIVE };

  row_t: record
    way_valid: boolean;
    way_line: line_t;
    newest: boolean;
  end;

  tracker_rec_t: record
    valid: boolean;
    line: line_t;
    kind: kind_t;
    phase: phase_t;
    next: entry_t;
    rank: rank_t;
    absorbed: boolean;
  end;
  table_t: array [tracker_t] of tracker_rec_t;

  slot_rec_t: record
    valid: boolean;
    line: line_t;
    active: boolean;
    next: entry_t;
  end;

  ingress_rec_t: record
    valid: boolean;
    line: line_t;
    kind: kind_t;
    tail: entry_t;
    forced: boolean;
  end;

  stage_rec_t: record
    valid: boolean;
    tracker: tracker_t;
    read: boolean;
    row: row_t;
    wrote: boolean;
  end;

var
  trackers: table_t;
  slot: slot_rec_t;

  i0: ingress_rec_t;
  i1: ingress_rec_t;
  i2: ingress_rec_t;
  allocated_previous: entry_t;
  retired_previous: entry_t;
  slot_previous: boolean;

  s1: stage_rec_t;
  s2: stage_rec_t;
  s3: stage_rec_t;
  queue: array [queue_index_t] of row_t;
  queue_count: queue_count_t;
  ram: row_t;
  drained: row_t;
  drained_valid: boolean;

  -- outstanding invalidate to the writeback cluster, and its writeback in flight
  inv_out: array [line_t] of boolean;
  wb_out: array [line_t] of boolean;
  arrivals: 0 .. ARRIVAL_BUDGET;

  -- the tables as they stood at the start of the cycle, empty between cycles
  start: table_t;
  start_slot: slot_rec_t;

-- entries

function slot_entry(): entry_t;
begin
  return TRACKER_COUNT;
end;

function no_entry(): entry_t;
begin
  return TRACKER_COUNT + 1;
end;

function valid_in(e: entry_t; at_start: boolean): boolean;
begin
  if e = no_entry() then
    return false;
  elsif at_start then
    if e = slot_entry() then
      return start_slot.valid;
    else
      return start[e].valid;
    end;
  elsif e = slot_entry() then
    return slot.valid;
  else
    return trackers[e].valid;
  end;
end;

function line_in(e: entry_t; at_start: boolean): line_t;
begin
  if at_start then
    if e = slot_entry() then
      return start_slot.line;
    else
      return start[e].line;
    end;
  elsif e = slot_entry() then
    return slot.line;
  else
    return trackers[e].line;
  end;
end;

function next_in(e: entry_t; at_start: boolean): entry_t;
begin
  if at_start then
    if e = slot_entry() then
      return start_slot.next;
    else
      return start[e].next;
    end;
  elsif e = slot_entry() then
    return slot.next;
  else
    return trackers[e].next;
  end;
end;

function entry_valid(e: entry_t): boolean;
begin
  return valid_in(e, false);
end;

procedure set_next(e: entry_t; n: entry_t);
begin
  if e = slot_entry() then
    slot.next := n;
  else
    trackers[e].next := n;
  end;
end;

-- the hazard CAM returns the tail of the line, the entry without successor
function cam_tail(l: line_t; at_start: boolean): entry_t;
var tail: entry_t;
begin
  tail := no_entry();
  for e: entry_t do
    if valid_in(e, at_start) then
      if line_in(e, at_start) = l & next_in(e, at_start) = no_entry() then
        tail := e;
      end;
    end;
  end;
  return tail;
end;

function predecessor(e: entry_t): entry_t;
var p: entry_t;
begin
  p := no_entry();
  for q: entry_t do
    if entry_valid(q) then
      if next_in(q, false) = e then
        p := q;
      end;
    end;
  end;
  return p;
end;

function head_except(l: line_t; x: entry_t): entry_t;
var h: entry_t;
begin
  h := no_entry();
  for e: entry_t do
    if entry_valid(e) & e != x then
      if line_in(e, false) = l & predecessor(e) = no_entry() then
        h := e;
      end;
    end;
  end;
  return h;
end;

function active_tracker(l: line_t): entry_t;
var a: entry_t;
begin
  a := no_entry();
  for t: tracker_t do
    if trackers[t].valid then
      if trackers[t].line = l & trackers[t].phase = P_ACTIVE then
        a := t;
      end;
    end;
  end;
  return a;
end;

function active_on(l: line_t): boolean;
begin
  return (slot.valid & slot.line = l & slot.active) | active_tracker(l) != no_entry();
end;

function free_tracker(): entry_t;
var f: entry_t;
begin
  f := no_entry();
  for t: tracker_t do
    if !trackers[t].valid & f = no_entry() then
      f := t;
    end;
  end;
  return f;
end;

function tracker_count(): count_t;
var n: count_t;
begin
  n := 0;
  for t: tracker_t do
    if trackers[t].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

-- a voluntary writeback waiting in the chain of the line
function waiting_writeback(l: line_t; at_start: boolean): entry_t;
var w: entry_t;
begin
  w := no_entry();
  for t: tracker_t do
    if at_start then
      if start[t].valid then
        if start[t].line = l & start[t].kind = K_WB & !start[t].absorbed &
           start[t].phase != P_ACTIVE then
          w := t;
        end;
      end;
    elsif trackers[t].valid then
      if trackers[t].line = l & trackers[t].kind = K_WB & !trackers[t].absorbed &
         trackers[t].phase != P_ACTIVE then
        w := t;
      end;
    end;
  end;
  return w;
end;

function in_lookup(t: tracker_t): boolean;
begin
  return (s1.valid & s1.tracker = t) | (s2.valid & s2.tracker = t) | (s3.valid & s3.tracker = t);
end;

procedure release(e: entry_t);
begin
  if e = slot_entry() then
    slot.active := true;
  elsif e != no_entry() then
    if trackers[e].phase != P_PIPE then
      trackers[e].phase := P_READY;
    end;
  end;
end;

procedure free_entry(e: entry_t);
var r: rank_t;
begin
  if e = slot_entry() then
    undefine slot;
    slot.valid := false;
    for t: tracker_t do
      if trackers[t].valid then
        if trackers[t].phase = P_SLOT_WAIT then
          trackers[t].phase := P_READY;
        end;
      end;
    end;
  else
    r := trackers[e].rank;
    undefine trackers[e];
    trackers[e].valid := false;
    for t: tracker_t do
      if trackers[t].valid then
        if trackers[t].rank > r then
          trackers[t].rank := trackers[t].rank - 1;
        end;
      end;
    end;
  end;
end;

-- a newly written row makes every other copy stale
procedure stale_everywhere();
begin
  ram.newest := false;
  for q: queue_index_t do
    if q < queue_count then
      queue[q].newest := false;
    end;
  end;
  if s1.valid & s1.read then
    s1.row.newest := false;
  end;
  if s3.valid & s3.wrote then
    s3.row.newest := false;
  end;
  if drained_valid then
    drained.newest := false;
  end;
end;

startstate "reset"
begin
  for t: tracker_t do
    undefine trackers[t];
    trackers[t].valid := false;
  end;
  undefine slot;
  slot.valid := false;
  undefine i0;
  i0.valid := false;
  undefine i1;
  i1.valid := false;
  undefine i2;
  i2.valid := false;
  allocated_previous := no_entry();
  retired_previous := no_entry();
  slot_previous := false;
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.valid := false;
  undefine s3;
  s3.valid := false;
  for q: queue_index_t do
    undefine queue[q];
  end;
  queue_count := 0;
  ram.way_valid := false;
  undefine ram.way_line;
  ram.newest := true;
  undefine drained;
  drained_valid := false;
  for l: line_t do
    inv_out[l] := false;
    wb_out[l] := false;
  end;
  arrivals := 0;
  undefine start;
  undefine start_slot;
end;

-- one clock cycle, in which the ruleset picks an arrival, a retirement, an
-- invalidate event and whether S0 reads the bank for a set of other lines
ruleset arrive: boolean; arrival_line: line_t; arrival_kind: kind_t;
        retire: entry_t; event: 0 .. 2; event_line: line_t; other_read: boolean do
rule "cycle"
  (!other_read | (s3.valid & s3.wrote)) &
  (arrive & arrivals < ARRIVAL_BUDGET | !arrive & arrival_line = 0 & arrival_kind = K_READ) &
  !(arrive & arrival_kind = K_WB & wb_out[arrival_line]) &
  (retire = no_entry() |
   (retire = slot_entry() & slot.valid & slot.active & !inv_out[slot.line]) |
   (retire < TRACKER_COUNT & trackers[retire].valid &
    ((trackers[retire].phase = P_ACTIVE & !in_lookup(retire) & !inv_out[trackers[retire].line]) |
     (trackers[retire].phase = P_READY & trackers[retire].absorbed)))) &
  ((event = 0 & event_line = 0) |
   (event = 1 & active_on(event_line) & !inv_out[event_line]) |
   (event = 2 & inv_out[event_line] & !wb_out[event_line]))
==>
var
  start_inv: array [line_t] of boolean;
  tail: entry_t;
  forced: boolean;
  t: entry_t;
  n: entry_t;
  h: entry_t;
  a: entry_t;
  pick: entry_t;
  read: boolean;
  row: row_t;
  next_row: row_t;
  decided: boolean;
  wrote: boolean;
  evict: boolean;
  victim: line_t;
  allocated: entry_t;
  slot_made: boolean;
  slot_took_over: boolean;
  n_s1: stage_rec_t;
  n_s2: stage_rec_t;
  n_s3: stage_rec_t;
  found: boolean;
  bank_read: boolean;
  direct: boolean;
  drain: boolean;
begin
  start := trackers;
  start_slot := slot;
  start_inv := inv_out;
  allocated := no_entry();
  slot_made := false;
  slot_took_over := false;

  -- I2: forwarding, classification, accept and link
  if i2.valid then
    tail := i2.tail;
    if FORWARD_ALLOCATION & allocated_previous != no_entry() then
      if valid_in(allocated_previous, true) then
        if start[allocated_previous].line = i2.line then
          if tail != allocated_previous then
            cover "allocation forwarded into I2" true; -- pipeline
          end;
          tail := allocated_previous;
        end;
      end;
    end;
    if FORWARD_SLOT & slot_previous & start_slot.valid then
      if start_slot.line = i2.line & start_slot.next = no_entry() then
        if tail != slot_entry() then
          cover "slot insertion forwarded into I2" true; -- pipeline
        end;
        tail := slot_entry();
      end;
    end;
    if FORWARD_RETIREMENT & tail != no_entry() & (tail = retired_previous | tail = retire) then
      cover "tail retirement forwarded into I2" true; -- pipeline
      tail := no_entry();
    end;

    forced := false;
    if i2.kind = K_WB then
      if FORWARD_CLASSIFICATION then
        forced := start_inv[i2.line] & !(event = 2 & event_line = i2.line);
        if forced != i2.forced then
          cover "writeback reclassified in I2" true; -- pipeline
        end;
      else
        forced := i2.forced;
      end;
    end;

    if forced then
      assert start_inv[i2.line] & !(event = 2 & event_line = i2.line) "writeback answers no invalidate";
      inv_out[i2.line] := false;
      wb_out[i2.line] := false;
    else
      t := free_tracker();
      if t = no_entry() then
        cover "retry" true; -- pipeline
        if i2.kind = K_WB then
          wb_out[i2.line] := false;
        end;
      else
        assert tail = no_entry() | entry_valid(tail) "request linked behind a retired entry";
        trackers[t].valid := true;
        trackers[t].line := i2.line;
        trackers[t].kind := i2.kind;
        trackers[t].next := no_entry();
        trackers[t].rank := tracker_count() - 1;
        trackers[t].absorbed := false;
        if tail = no_entry() then
          trackers[t].phase := P_READY;
        else
          trackers[t].phase := P_WAIT;
          set_next(tail, t);
        end;
        allocated := t;
      end;
    end;
  end;

  -- invalidate dispatch searches the chain for a writeback of the cluster
  if event = 1 then
    t := waiting_writeback(event_line, true);
    if t != no_entry() then
      trackers[t].absorbed := true;
      wb_out[event_line] := false;
      cover "dispatch finds writeback in chain" true; -- pipeline
    elsif FORWARD_DISPATCH & allocated != no_entry() &
          trackers[allocated].kind = K_WB & trackers[allocated].line = event_line then
      trackers[allocated].absorbed := true;
      wb_out[event_line] := false;
      cover "dispatch finds writeback being linked" true; -- pipeline
    else
      inv_out[event_line] := true;
    end;
  elsif event = 2 then
    inv_out[event_line] := false;
  end;

  -- I1: hazard CAM and writeback classification on the table as it stood
  undefine i2;
  i2.valid := false;
  if i1.valid then
    i2 := i1;
    i2.tail := cam_tail(i1.line, true);
    if i1.kind = K_WB then
      i2.forced := start_inv[i1.line];
    end;
  end;

  -- I0
  undefine i1;
  i1.valid := false;
  if i0.valid then
    i1 := i0;
  end;
  undefine i0;
  i0.valid := false;
  if arrive then
    arrivals := arrivals + 1;
    i0.valid := true;
    i0.line := arrival_line;
    i0.kind := arrival_kind;
    if arrival_kind = K_WB then
      wb_out[arrival_line] := true;
    end;
  end;

  -- S2: decision and next row
  undefine n_s3;
  n_s3.valid := false;
  decided := false;
  wrote := false;
  if s2.valid then
    t := s2.tracker;
    row := s2.row;
    next_row := row;
    evict := false;
    alias tr: trackers[t] do
    if tr.absorbed then
      cover "stood-in writeback skips its lookup" true; -- pipeline
      if predecessor(t) = no_entry() then
        tr.phase := P_READY;
      else
        tr.phase := P_WAIT;
      end;
    elsif start_slot.valid & start_slot.line = tr.line then
      cover "lookup replayed behind slot" true; -- pipeline
      tr.phase := P_WAIT;
      if predecessor(t) = no_entry() then
        -- a head that missed the slot is linked behind the tail
        n := cam_tail(tr.line, false);
        assert n != no_entry() & n != t "replayed lookup has no chain";
        if S2_SEES_RETIREMENT & n = retire then
          tr.phase := P_READY;
        else
          set_next(n, t);
        end;
      end;
    else
      assert row.newest "lookup reads a stale row";
      assert active_tracker(tr.line) = no_entry() "second active transaction on a line";
      decided := true;
      switch tr.kind
      case K_READ:
        if !row.way_valid then
          next_row.way_valid := true;
          next_row.way_line := tr.line;
        elsif row.way_line != tr.line then
          if start_slot.valid | slot_made then
            decided := false;
            tr.phase := P_SLOT_WAIT;
          else
            evict := true;
            victim := row.way_line;
            next_row.way_line := tr.line;
          end;
        end;
      case K_WB:
        wb_out[tr.line] := false;
        if row.way_valid & row.way_line = tr.line then
          next_row.way_valid := false;
          undefine next_row.way_line;
        end;
      end;
      if decided then
        tr.phase := P_ACTIVE;
        wrote := true;
      end;
    end;
    end;

    -- the victim goes to the slot, after a transaction that has looked
    -- the line up, otherwise ahead of every waiter
    if evict then
      slot_made := true;
      cover "victim evicted to slot" true; -- pipeline
      a := active_tracker(victim);
      h := head_except(victim, retire);
      n := cam_tail(victim, false);
      slot.valid := true;
      slot.line := victim;
      if S2_SEES_RETIREMENT & retire < TRACKER_COUNT & trackers[retire].line = victim then
        -- the head retires in this cycle, so the slot takes its place
        cover "slot replaces head retiring in the same cycle" true; -- pipeline
        slot.next := trackers[retire].next;
        if slot.next = no_entry() & h != no_entry() then
          slot.next := h;
          if trackers[h].phase != P_PIPE then
            trackers[h].phase := P_WAIT;
          end;
        end;
        slot.active := true;
        slot_took_over := true;
      elsif a != no_entry() then
        cover "slot placed behind active transaction" true; -- pipeline
        slot.next := trackers[a].next;
        trackers[a].next := slot_entry();
        slot.active := false;
      elsif SLOT_AT_HEAD | h = no_entry() then
        slot.next := h;
        slot.active := true;
        if h != no_entry() & h != slot_entry() then
          cover "slot placed ahead of released waiter" true; -- pipeline
          if trackers[h].phase = P_PIPE then
            cover "slot overtakes lookup in pipeline" true; -- pipeline
          else
            trackers[h].phase := P_WAIT;
          end;
        end;
      else
        slot.next := no_entry();
        slot.active := false;
        set_next(n, slot_entry());
      end;
    end;

    if wrote then
      stale_everywhere();
      next_row.newest := true;
    end;
    n_s3.valid := true;
    n_s3.tracker := t;
    n_s3.wrote := wrote;
    if wrote then
      n_s3.row := next_row;
    end;
    undefine n_s3.read;
  end;

  -- S1: row from the later stages, the write queue or the RAM, newest first
  undefine n_s2;
  n_s2.valid := false;
  if s1.valid then
    n_s2.valid := true;
    n_s2.tracker := s1.tracker;
    undefine n_s2.read;
    undefine n_s2.wrote;
    if BYPASS_DECISION & wrote then
      n_s2.row := next_row;
    elsif s3.valid & s3.wrote then
      n_s2.row := s3.row;
    elsif queue_count > 0 then
      n_s2.row := queue[queue_count - 1];
    elsif CAPTURE_DRAIN & drained_valid then
      n_s2.row := drained;
    elsif s1.read then
      n_s2.row := s1.row;
    else
      error "no source for the row";
    end;
  end;

  -- S0: oldest ready tracker, read skipped when a later copy exists
  undefine n_s1;
  n_s1.valid := false;
  read := false;
  pick := no_entry();
  if queue_count < QUEUE_DEPTH then
    for c: tracker_t do
      if start[c].valid then
        if start[c].phase = P_READY & !start[c].absorbed & trackers[c].phase = P_READY then
          if pick = no_entry() then
            pick := c;
          elsif start[c].rank < start[pick].rank then
            pick := c;
          end;
        end;
      end;
    end;
  end;
  if pick != no_entry() then
    trackers[pick].phase := P_PIPE;
    read := !(queue_count > 0 | s1.valid | s2.valid | (s3.valid & s3.wrote));
    n_s1.valid := true;
    n_s1.tracker := pick;
    n_s1.read := read;
    if read then
      n_s1.row := ram;
    end;
    undefine n_s1.wrote;
  end;

  -- S3 row straight into the bank when S0 neither reads the bank nor finds
  -- the set queued, else into the queue, where one row per set is kept. A
  -- found row drains in the same cycle, and any other queued row drains
  -- when the bank is not read and S3 does not write it directly. S0 reads
  -- the bank for a set of other lines only in a cycle in which S3 writes
  -- and S0 issues no lookup here.
  found := pick != no_entry() & queue_count > 0;
  bank_read := read | (pick = no_entry() & other_read);
  direct := s3.valid & s3.wrote & !found & !bank_read;
  drain := found | (!direct & !bank_read & queue_count > 0);
  if s3.valid & s3.wrote & !found & bank_read then
    cover "S3 row queued behind a bank read" true; -- pipeline
  end;
  undefine drained;
  drained_valid := false;
  if drain then
    drained := queue[0];
    drained_valid := true;
    ram := queue[0];
    for q: queue_index_t do
      if q < QUEUE_DEPTH - 1 then
        queue[q] := queue[q + 1];
      end;
    end;
    undefine queue[QUEUE_DEPTH - 1];
    queue_count := queue_count - 1;
  end;
  if direct then
    if queue_count > 0 then
      cover "direct write drops the queued row" true; -- pipeline
    end;
    ram := s3.row;
    drained := s3.row;
    drained_valid := true;
    for q: queue_index_t do
      undefine queue[q];
    end;
    queue_count := 0;
  elsif s3.valid & s3.wrote then
    if queue_count > 0 then
      queue[queue_count - 1] := s3.row;
    else
      assert queue_count < QUEUE_DEPTH "write queue overflow";
      queue[queue_count] := s3.row;
      queue_count := queue_count + 1;
    end;
  end;
  if !CAPTURE_DRAIN then
    undefine drained;
    drained_valid := false;
  end;

  s1 := n_s1;
  s2 := n_s2;
  s3 := n_s3;

  -- retirement releases the next entry of the chain
  if retire != no_entry() then
    n := next_in(retire, true);
    free_entry(retire);
    if !slot_took_over then
      release(n);
    end;
  end;

  allocated_previous := allocated;
  retired_previous := retire;
  slot_previous := slot_made;
  undefine start;
  undefine start_slot;
end;
end;

-- properties

invariant "at most one active transaction per line"
  forall l: line_t do
    forall t: tracker_t do
      !(trackers[t].valid & trackers[t].line = l & trackers[t].phase = P_ACTIVE) |
      ((forall u: tracker_t do
          u = t | !(trackers[u].valid & trackers[u].line = l & trackers[u].phase = P_ACTIVE)
        end) &
       !(slot.valid & slot.line = l & slot.active))
    end
  end;

invariant "no orphaned waiter"
  (forall t: tracker_t do
     !(trackers[t].valid & trackers[t].phase = P_WAIT) | predecessor(t) != no_entry()
   end) &
  (!(slot.valid & !slot.active) | predecessor(slot_entry()) != no_entry());

invariant "chain links stay on one line"
  forall e: entry_t do
    !entry_valid(e) | next_in(e, false) = no_entry() |
    (entry_valid(next_in(e, false)) &
     line_in(next_in(e, false), false) = line_in(e, false))
  end;

function chain_ordered(e: entry_t): boolean;
var n: entry_t;
begin
  if e = slot_entry() | e = no_entry() then
    return true;
  end;
  n := trackers[e].next;
  if n = slot_entry() then
    n := slot.next;
  end;
  return n = no_entry() | n = slot_entry() | trackers[n].rank > trackers[e].rank;
end;

invariant "chains in accept order"
  forall t: tracker_t do
    !trackers[t].valid | chain_ordered(t)
  end;

invariant "no writeback waits behind its own invalidate"
  forall l: line_t do
    !inv_out[l] | waiting_writeback(l, false) = no_entry()
  end;

function all_active(): boolean;
begin
  return forall t: tracker_t do
    !trackers[t].valid | trackers[t].phase = P_ACTIVE
  end;
end;

liveness "every waiter becomes active" all_active();
