-- Wainfleet-HN SF directory pipeline, cycle by cycle, at one bank

const
  SET_COUNT: 2;
  WAY_COUNT: 1;
  LINE_COUNT: 3;
  -- lines below this number map to set 0, the others to set 1
  SET0_LINES: 2;
  QUEUE_DEPTH: 4;
  EVICT_SLOTS: 2;
  -- a hit changes its entry, so that a lost update of a kept line shows
  TRACK_VERSION: true;
  -- cycles a woken parked lookup leaves D0 to waiting heads before it takes D0 anyway
  REPLAY_WAIT: 1;

  -- The shipped values below are the fixed design. DRAIN_VISIBLE_CYCLES 0,
  -- or any of the other four false, puts back a fault.
  DRAIN_VISIBLE_CYCLES: 2;
  D3_FORWARD_TO_BUSY: true;
  D3_FORWARD_TO_EVICT_COMPARE: true;
  WAKE_IN_FLIGHT: true;
  D1_COPY_TAKES_D3: true;

  -- The RTL's way to the same end as drained rows: D1 copies the newest
  -- queued row of its set, or the row D3 queues in that cycle
  D1_COPIES_QUEUED_ROW: false;

type
  set_t: 0..SET_COUNT-1;
  way_t: 0..WAY_COUNT-1;
  line_t: 0..LINE_COUNT-1;
  line_or_none_t: 0..LINE_COUNT;
  queue_idx_t: 0..QUEUE_DEPTH-1;
  queue_count_t: 0..QUEUE_DEPTH;
  drained_idx_t: 0..1;
  age_t: 0..2;
  evict_idx_t: 0..EVICT_SLOTS-1;
  evict_or_none_t: 0..EVICT_SLOTS;
  park_idx_t: 0..LINE_COUNT-1;
  replay_wait_t: 0..REPLAY_WAIT;

  entry_t: record
    valid: boolean;
    line: line_t;
    ver: boolean;
  end;

  row_t: array[way_t] of entry_t;

  -- WAIT_NEW and WAIT_WOKEN heads wait for D0
  line_state_t: enum {IDLE, WAIT_NEW, WAIT_WOKEN, IN_PIPE, PARKED, ACTIVE};

  line_rec_t: record
    state: line_state_t;
    way: way_t;
  end;

  -- The RAM data a lookup read in D0 is the current RAM row unless a drain
  -- to its set has landed since, which ram_stale records.
  d1_t: record
    valid: boolean;
    line: line_t;
    replay: boolean;
    ram_stale: boolean;
    woke: boolean;
  end;

  d2_t: record
    valid: boolean;
    line: line_t;
    replay: boolean;
    ram_stale: boolean;
    copy_valid: boolean;
    copy: row_t;
    busy: array[way_t] of boolean;
    evict_match: boolean;
    woke: boolean;
  end;

  d3_t: record
    valid: boolean;
    line: line_t;
    row: row_t;
    way: way_t;
    evict_line: line_t;
  end;

  queue_entry_t: record
    set: set_t;
    row: row_t;
  end;

  -- A drained row is the RAM row of its set, so only its set and age are kept
  drained_t: record
    valid: boolean;
    set: set_t;
    age: age_t;
  end;

  evict_entry_t: record
    valid: boolean;
    line: line_t;
  end;

  park_state_t: enum {PARK_FREE, PARK_WAIT, PARK_WOKEN, PARK_REPLAY};

  park_entry_t: record
    state: park_state_t;
    line: line_t;
  end;

var
  lines: array[line_t] of line_rec_t;
  d1: d1_t;
  d2: d2_t;
  d3: d3_t;
  ram: array[set_t] of row_t;
  queue: array[queue_idx_t] of queue_entry_t;
  queue_count: queue_count_t;
  drained: array[drained_idx_t] of drained_t;
  evictions: array[evict_idx_t] of evict_entry_t;
  parked: array[park_idx_t] of park_entry_t;
  replay_wait: replay_wait_t;

  -- reference directory, updated at each decision
  ref: array[set_t] of row_t;

-- helpers

function set_of(l: line_t): set_t;
begin
  if l < SET0_LINES then
    return 0;
  endif;
  return 1;
end;

procedure clear_entry(var e: entry_t);
begin
  e.valid := false;
  undefine e.line;
  undefine e.ver;
end;

procedure clear_row(var r: row_t);
begin
  for w: way_t do
    clear_entry(r[w]);
  endfor;
end;

function rows_equal(a: row_t; b: row_t): boolean;
begin
  for w: way_t do
    if a[w].valid != b[w].valid then
      return false;
    endif;
    if a[w].valid then
      if a[w].line != b[w].line | a[w].ver != b[w].ver then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

procedure clear_d1();
begin
  d1.valid := false;
  undefine d1.line;
  undefine d1.replay;
  undefine d1.ram_stale;
  undefine d1.woke;
end;

procedure clear_d2();
begin
  d2.valid := false;
  undefine d2.line;
  undefine d2.replay;
  undefine d2.ram_stale;
  undefine d2.copy_valid;
  undefine d2.copy;
  undefine d2.busy;
  undefine d2.evict_match;
  undefine d2.woke;
end;

procedure clear_d3();
begin
  d3.valid := false;
  undefine d3.line;
  undefine d3.row;
  undefine d3.way;
  undefine d3.evict_line;
end;

function evicting(l: line_t): boolean;
begin
  return exists i: evict_idx_t do evictions[i].valid & evictions[i].line = l endexists;
end;

function evict_count(): evict_or_none_t;
var n: evict_or_none_t;
begin
  n := 0;
  for i: evict_idx_t do
    if evictions[i].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Busy ways of a set as the tracker reports them
function tracker_busy(s: set_t; w: way_t): boolean;
begin
  return exists l: line_t do
           lines[l].state = ACTIVE & set_of(l) = s & !isundefined(lines[l].way) & lines[l].way = w
         endexists;
end;

-- What D3 adds this cycle, for the compares of younger lookups
function d3_busy(s: set_t; w: way_t): boolean;
begin
  return d3.valid & set_of(d3.line) = s & !isundefined(d3.way) & d3.way = w;
end;

function d3_evicts(l: line_t): boolean;
begin
  return d3.valid & !isundefined(d3.evict_line) & d3.evict_line = l;
end;

-- ghost truth for the checks
function committed(l: line_t): boolean;
begin
  return lines[l].state = ACTIVE | (d3.valid & d3.line = l);
end;

function eviction_in_flight(l: line_t): boolean;
begin
  return evicting(l) | d3_evicts(l);
end;

function park_used_in_set(s: set_t): boolean;
begin
  return exists i: park_idx_t do
           parked[i].state != PARK_FREE & set_of(parked[i].line) = s
         endexists;
end;

procedure wake_set(s: set_t);
begin
  for i: park_idx_t do
    if parked[i].state = PARK_WAIT & set_of(parked[i].line) = s then
      parked[i].state := PARK_WOKEN;
    endif;
  endfor;
  if WAKE_IN_FLIGHT then
    if d2.valid & set_of(d2.line) = s then
      d2.woke := true;
    endif;
  endif;
end;

-- Remove a parked slot and keep the rest in age order
procedure park_remove(l: line_t);
var found: boolean;
begin
  found := false;
  for i: park_idx_t do
    if !found & parked[i].state != PARK_FREE & parked[i].line = l then
      found := true;
    endif;
    if found then
      if i < LINE_COUNT - 1 then
        parked[i] := parked[i + 1];
      else
        parked[i].state := PARK_FREE;
        undefine parked[i].line;
      endif;
    endif;
  endfor;
  assert found "replayed lookup has no parked slot";
end;

procedure park_set_state(l: line_t; st: park_state_t);
begin
  for i: park_idx_t do
    if parked[i].state != PARK_FREE & parked[i].line = l then
      parked[i].state := st;
    endif;
  endfor;
end;

procedure park_append(l: line_t; st: park_state_t);
var done: boolean;
begin
  done := false;
  for i: park_idx_t do
    if !done & parked[i].state = PARK_FREE then
      parked[i].state := st;
      parked[i].line := l;
      done := true;
    endif;
  endfor;
  assert done "park list overflow";
end;

-- D2 decision. The lookup either parks or moves to D3 as nd3.
procedure d2_decide(var nd3: d3_t);
var row: row_t;
    s: set_t;
    l: line_t;
    hit: boolean;
    hit_way: way_t;
    free_way: way_t;
    victim_way: way_t;
    busy: array[way_t] of boolean;
    evict_match: boolean;
    park: boolean;
    found_free: boolean;
    found_victim: boolean;
    newest: boolean;
begin
  l := d2.line;
  s := set_of(l);

  -- Newest copy of the set. The plan merges D3, the write queue, drained
  -- rows and the RAM data here. With the D1 copy, D2 merges D3, the copy
  -- taken in D1 and the RAM data only.
  newest := false;
  if d3.valid & set_of(d3.line) = s then
    row := d3.row;
    newest := true;
  endif;
  if !newest & !D1_COPIES_QUEUED_ROW then
    for i: queue_idx_t do
      if i < queue_count & queue[i].set = s then
        row := queue[i].row;
        newest := true;
      endif;
    endfor;
  endif;
  if !newest & D1_COPIES_QUEUED_ROW then
    if d2.copy_valid then
      row := d2.copy;
      newest := true;
    endif;
  endif;
  if !newest then
    row := ram[s];
    if !exists i: drained_idx_t do drained[i].valid & drained[i].set = s endexists then
      assert !d2.ram_stale "D2 merged a stale row";
    endif;
  endif;

  assert rows_equal(row, ref[s]) "D2 merged a row older than the directory";

  -- compares: sampled in D1, plus what D3 holds now
  evict_match := d2.evict_match;
  if D3_FORWARD_TO_EVICT_COMPARE then
    evict_match := evict_match | d3_evicts(l);
  endif;
  for w: way_t do
    busy[w] := d2.busy[w];
    if D3_FORWARD_TO_BUSY then
      busy[w] := busy[w] | d3_busy(s, w);
    endif;
  endfor;

  hit := false;
  found_free := false;
  found_victim := false;
  for w: way_t do
    if row[w].valid then
      if row[w].line = l then
        hit := true;
        hit_way := w;
      endif;
    elsif !found_free then
      found_free := true;
      free_way := w;
    endif;
  endfor;
  for w: way_t do
    if !found_victim & row[w].valid & !busy[w] then
      found_victim := true;
      victim_way := w;
    endif;
  endfor;

  -- park or proceed
  park := evict_match;
  if !park & !hit then
    if !d2.replay & park_used_in_set(s) then
      park := true;
    elsif !found_free & !found_victim then
      park := true;
    elsif !found_free &
          evict_count() + (d3.valid & !isundefined(d3.evict_line) ? 1 : 0) >= EVICT_SLOTS then
      -- no eviction slot left to reserve
      park := true;
    endif;
  endif;

  if park then
    lines[l].state := PARKED;
    if d2.replay then
      park_set_state(l, d2.woke ? PARK_WOKEN : PARK_WAIT);
    else
      park_append(l, d2.woke ? PARK_WOKEN : PARK_WAIT);
    endif;
  else
    assert !eviction_in_flight(l) "lookup misses an eviction in flight";
    if d2.replay then
      park_remove(l);
    endif;
    nd3.valid := true;
    nd3.line := l;
    if hit then
      if TRACK_VERSION then
        row[hit_way].ver := !row[hit_way].ver;
      endif;
      nd3.way := hit_way;
    else
      if found_free then
        nd3.way := free_way;
      else
        assert !committed(row[victim_way].line) "back-invalidation of a line in its own transaction";
        nd3.way := victim_way;
        nd3.evict_line := row[victim_way].line;
      endif;
      row[nd3.way].valid := true;
      row[nd3.way].line := l;
      row[nd3.way].ver := false;
    endif;
    nd3.row := row;
    ref[s] := row;
  endif;
end;

-- The set's row after its queued writes equals the reference
function newest_row_matches(s: set_t): boolean;
var row: row_t;
begin
  row := ram[s];
  for i: queue_idx_t do
    if i < queue_count & queue[i].set = s then
      row := queue[i].row;
    endif;
  endfor;
  if d3.valid & set_of(d3.line) = s then
    row := d3.row;
  endif;
  return rows_equal(row, ref[s]);
end;

function quiet(): boolean;
begin
  return !d1.valid & !d2.valid & !d3.valid &
         forall l: line_t do lines[l].state = IDLE endforall &
         forall i: park_idx_t do parked[i].state = PARK_FREE endforall;
end;

startstate
begin
  for l: line_t do
    lines[l].state := IDLE;
    undefine lines[l].way;
  endfor;
  clear_d1();
  clear_d2();
  clear_d3();
  for s: set_t do
    clear_row(ram[s]);
    clear_row(ref[s]);
  endfor;
  undefine queue;
  queue_count := 0;
  for i: drained_idx_t do
    drained[i].valid := false;
    undefine drained[i].set;
    undefine drained[i].age;
  endfor;
  for i: evict_idx_t do
    evictions[i].valid := false;
    undefine evictions[i].line;
  endfor;
  for i: park_idx_t do
    parked[i].state := PARK_FREE;
    undefine parked[i].line;
  endfor;
  replay_wait := 0;
endstartstate;

-- One clock cycle. The inputs are a new chain head, a transaction completion
-- with or without a successor waiting in its chain, and an eviction
-- completion (the last value of each means none).
ruleset arrive: line_or_none_t; complete: line_or_none_t; successor: boolean; evict_done: evict_or_none_t do
  rule "clock"
    (arrive = LINE_COUNT | lines[arrive].state = IDLE) &
    (complete = LINE_COUNT | lines[complete].state = ACTIVE) &
    (complete != LINE_COUNT | !successor) &
    (evict_done = EVICT_SLOTS | evictions[evict_done].valid)
  ==>
  var read: boolean;
      pick: line_or_none_t;
      pick_replay: boolean;
      replay_ready: boolean;
      next_d1: d1_t;
      next_d2: d2_t;
      next_d3: d3_t;
      s: set_t;
      start_count: queue_count_t;
      inserted: boolean;
  begin
    -- Every stage below reads the registers as they were at the start of the cycle.
    start_count := queue_count;

    -- D0 takes woken heads, then new heads, and a replay in a cycle no head
    -- waits or once it has waited REPLAY_WAIT cycles. It stalls only on a
    -- full queue.
    read := false;
    pick := LINE_COUNT;
    pick_replay := false;
    replay_ready := exists i: park_idx_t do parked[i].state = PARK_WOKEN endexists;
    if start_count < QUEUE_DEPTH then
      if replay_wait < REPLAY_WAIT then
        for l: line_t do
          if pick = LINE_COUNT & lines[l].state = WAIT_WOKEN then
            pick := l;
          endif;
        endfor;
        for l: line_t do
          if pick = LINE_COUNT & lines[l].state = WAIT_NEW then
            pick := l;
          endif;
        endfor;
      endif;
      for i: park_idx_t do
        if pick = LINE_COUNT & parked[i].state = PARK_WOKEN then
          pick := parked[i].line;
          pick_replay := true;
          parked[i].state := PARK_REPLAY;
        endif;
      endfor;
    endif;
    if !replay_ready | pick_replay then
      replay_wait := 0;
    elsif replay_wait < REPLAY_WAIT then
      replay_wait := replay_wait + 1;
    endif;
    undefine next_d1;
    next_d1.valid := false;
    if pick != LINE_COUNT then
      read := true;
      lines[pick].state := IN_PIPE;
      next_d1.valid := true;
      next_d1.line := pick;
      next_d1.replay := pick_replay;
      next_d1.ram_stale := false;
      next_d1.woke := false;
    endif;

    -- D1: busy mask and eviction compare from the tracker and the eviction table
    undefine next_d2;
    next_d2.valid := false;
    if d1.valid then
      s := set_of(d1.line);
      next_d2.valid := true;
      next_d2.line := d1.line;
      next_d2.replay := d1.replay;
      next_d2.ram_stale := d1.ram_stale;
      if D1_COPIES_QUEUED_ROW then
        next_d2.copy_valid := false;
        for i: queue_idx_t do
          if i < queue_count & queue[i].set = s then
            next_d2.copy_valid := true;
            next_d2.copy := queue[i].row;
          endif;
        endfor;
        if D1_COPY_TAKES_D3 & d3.valid & set_of(d3.line) = s then
          next_d2.copy_valid := true;
          next_d2.copy := d3.row;
        endif;
      endif;
      next_d2.woke := d1.woke;
      next_d2.evict_match := evicting(d1.line);
      for w: way_t do
        next_d2.busy[w] := tracker_busy(s, w);
      endfor;
      if D3_FORWARD_TO_EVICT_COMPARE then
        next_d2.evict_match := next_d2.evict_match | d3_evicts(d1.line);
      endif;
      if D3_FORWARD_TO_BUSY then
        for w: way_t do
          next_d2.busy[w] := next_d2.busy[w] | d3_busy(s, w);
        endfor;
      endif;
    endif;

    -- D2: merge and decide
    undefine next_d3;
    next_d3.valid := false;
    if d2.valid then
      d2_decide(next_d3);
    endif;

    -- D3: the transaction enters the tracker, its eviction the eviction table
    if d3.valid then
      lines[d3.line].state := ACTIVE;
      if !isundefined(d3.way) then
        lines[d3.line].way := d3.way;
      endif;
      if !isundefined(d3.evict_line) then
        assert evict_count() < EVICT_SLOTS "eviction table overflow";
        inserted := false;
        for i: evict_idx_t do
          if !inserted & !evictions[i].valid then
            evictions[i].valid := true;
            evictions[i].line := d3.evict_line;
            inserted := true;
          endif;
        endfor;
      endif;
    endif;

    -- drained rows age out
    for i: drained_idx_t do
      if drained[i].valid then
        if drained[i].age + 1 >= DRAIN_VISIBLE_CYCLES then
          drained[i].valid := false;
          undefine drained[i].set;
                undefine drained[i].age;
        else
          drained[i].age := drained[i].age + 1;
        endif;
      endif;
    endfor;

    -- the oldest queued row drains when D0 leaves the bank free
    if !read & start_count > 0 then
      ram[queue[0].set] := queue[0].row;
      if next_d2.valid & set_of(next_d2.line) = queue[0].set then
        next_d2.ram_stale := true;
      endif;
      if DRAIN_VISIBLE_CYCLES > 0 then
        drained[1] := drained[0];
        drained[0].valid := true;
        drained[0].set := queue[0].set;
        drained[0].age := 0;
      endif;
      for i: queue_idx_t do
        if i + 1 < queue_count then
          queue[i] := queue[i + 1];
        endif;
      endfor;
      undefine queue[queue_count - 1];
      queue_count := queue_count - 1;
    endif;

    -- D3 row write joins the queue
    if d3.valid then
      assert queue_count < QUEUE_DEPTH "write queue overflow";
      queue[queue_count].set := set_of(d3.line);
      queue[queue_count].row := d3.row;
      queue_count := queue_count + 1;
    endif;

    d1 := next_d1;
    d2 := next_d2;
    d3 := next_d3;

    -- completions wake the set and the chain successor
    if complete != LINE_COUNT then
      if successor then
        lines[complete].state := WAIT_WOKEN;
      else
        lines[complete].state := IDLE;
      endif;
      undefine lines[complete].way;
      wake_set(set_of(complete));
    endif;
    if evict_done != EVICT_SLOTS then
      s := set_of(evictions[evict_done].line);
      evictions[evict_done].valid := false;
      undefine evictions[evict_done].line;
      wake_set(s);
    endif;

    -- a new request heads an empty chain
    if arrive != LINE_COUNT then
      lines[arrive].state := WAIT_NEW;
    endif;
  endrule;
endruleset;

-- invariants

invariant "RAM, write queue and D3 hold the reference directory"
  forall s: set_t do newest_row_matches(s) endforall;

invariant "no line sits in two ways"
  forall s: set_t do
    forall v: way_t do forall w: way_t do
      (v != w & ref[s][v].valid & ref[s][w].valid) -> ref[s][v].line != ref[s][w].line
    endforall endforall
  endforall;

invariant "a parked lookup has something left to wake it"
  forall i: park_idx_t do
    parked[i].state = PARK_WAIT ->
      exists l: line_t do
        set_of(l) = set_of(parked[i].line) &
        (lines[l].state = ACTIVE | lines[l].state = IN_PIPE |
         lines[l].state = WAIT_NEW | lines[l].state = WAIT_WOKEN | eviction_in_flight(l) |
         (lines[l].state = PARKED & exists j: park_idx_t do
            parked[j].state != PARK_WAIT & parked[j].state != PARK_FREE & parked[j].line = l endexists))
      endexists
  endforall;

liveness "the pipeline drains"
  quiet();

cover "a lookup parks on an eviction"
  exists i: park_idx_t do parked[i].state = PARK_WAIT & eviction_in_flight(parked[i].line) endexists;

cover "a drained row feeds the merge"
  DRAIN_VISIBLE_CYCLES = 0 |
  d2.valid & drained[0].valid & drained[0].set = set_of(d2.line) &
  !(d3.valid & set_of(d3.line) = set_of(d2.line)) &
  !(exists i: queue_idx_t do i < queue_count & queue[i].set = set_of(d2.line) endexists);

cover "the D1 copy feeds the merge"
  !D1_COPIES_QUEUED_ROW |
  (d2.valid & d2.copy_valid & d2.ram_stale &
   !(d3.valid & set_of(d3.line) = set_of(d2.line)) &
   !(exists i: queue_idx_t do i < queue_count & queue[i].set = set_of(d2.line) endexists));

cover "D0 stalls on a full queue"
  queue_count = QUEUE_DEPTH;

cover "a replay waits for D0 behind a head"
  replay_wait = REPLAY_WAIT;

cover "every way of a set busy"
  forall w: way_t do tracker_busy(0, w) endforall;
