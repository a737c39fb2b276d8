-- Wainfleet-HN MESI directory protocol with an SF directory of one entry

const
  AGENT_COUNT: 3;
  LINE_COUNT: 2;

  -- The last IO_AGENTS agents also act as I/O agents. With IO_AGENTS_CACHE
  -- they cache lines too, otherwise they only send I/O requests.
  IO_AGENTS: 0;
  IO_AGENTS_CACHE: true;
  IO_READS: true;
  IO_PARTIAL_WRITES: true;
  -- The last agent issues atomics (it must be a caching agent)
  ATOMICS: false;
  -- One uncorrectable error in the directory entry, at any point
  INJECT_DIRECTORY_ERROR: false;

  -- State-space bounds. A caching agent has one request outstanding at a
  -- time (I/O writes may overlap), at most MAX_REQUESTS are outstanding in
  -- all, and requests other than I/O writes link into their chain as they
  -- are sent. I/O writes cross the unordered REQ network, where their order
  -- matters.
  ONE_REQUEST_PER_AGENT: true;
  MAX_REQUESTS: 2;
  DELAY_ALL_REQUESTS: false;

  -- The shipped values below are the fixed design. Each one set to false
  -- puts back a fault, so that its counterexample can be shown.
  FWD_SHARED_WAITS_OWNER: true;
  HOLD_READS_BEHIND_EVICTION: true;
  MARK_SPECULATIVE_ON_EVICT: true;
  VICTIM_CLEAN_AFTER_PULL: true;
  LINK_IO_IN_SEQUENCE: true;

  -- A non-conforming owner may send Upgrade from E, so that the check on
  -- the home's answer to it can be seen to fire
  OWNER_SENDS_UPGRADE: false;

  -- Keep the directory state each transaction found, for the coverage
  -- invariants on messages. It adds states, so only the runs that check
  -- them keep it.
  TRACK_FOUND_STATE: false;

type
  agent_t: 0..AGENT_COUNT-1;
  line_t: scalarset(LINE_COUNT);
  io_slot_t: 0..LINE_COUNT-1;
  count_t: 0..AGENT_COUNT;
  io_count_t: 0..LINE_COUNT;
  request_count_t: 0..AGENT_COUNT*LINE_COUNT;
  -- a requester's next request can link while its CompAck is in flight
  chain_len_t: 0..AGENT_COUNT+1;
  chain_pos_t: 0..AGENT_COUNT;
  ack_owed_t: -2..2;

  cache_t: enum {CACHE_I, CACHE_S, CACHE_E, CACHE_M};
  victim_buffer_t: enum {VB_NONE, VB_CLEAN, VB_DIRTY, VB_GONE};
  op_t: enum {NO_OP, READ_SHARED, READ_UNIQUE, UPGRADE, VICTIM_CLEAN, VICTIM_DIRTY,
              ATOMIC, IO_READ, IO_WRITE, IO_WRITE_PARTIAL};
  snp_op_t: enum {NO_SNP, FWD_SHARED, FWD_UNIQUE, FWD_ONCE, INV, INV_WB};
  home_rsp_t: enum {NO_RSP, UPG_ACK, UPG_FAIL, VIC_ACK, COMP, DATA_PULL};
  snp_resp_t: enum {NO_SNP_RESP, SNP_RESP, SNP_RESP_DATA};
  reply_t: enum {NO_REPLY, REPLY_COMP_DATA, REPLY_UPG_ACK, REPLY_UPG_FAIL, REPLY_VIC_ACK,
                 REPLY_COMP};
  dir_state_t: enum {DIR_I, DIR_S, DIR_E};

  -- One agent's view of one line. A fresh copy equals the last value
  -- written to the line. fresh also holds the data of a pending read.
  agent_line_t: record
    state: cache_t;
    fresh: boolean;
    vb: victim_buffer_t;
    vb_fresh: boolean;
    op: op_t;
    have_grant: boolean;
    grant: cache_t;
    acks: ack_owed_t;
  end;

  snoop_msg_t: record
    op: snp_op_t;
    requester: agent_t;
  end;

  home_rsp_msg_t: record
    op: home_rsp_t;
    acks: count_t;
  end;

  data_msg_t: record
    valid: boolean;
    grant: cache_t;
    acks: count_t;
    fresh: boolean;
  end;

  snp_resp_msg_t: record
    op: snp_resp_t;
    fresh: boolean;
  end;

  -- fresh is defined for Victim data only
  wr_data_msg_t: record
    valid: boolean;
    fresh: boolean;
  end;

  inv_ack_msg_t: record
    valid: boolean;
    target: agent_t;
  end;

  chain_entry_t: record
    agent: agent_t;
    op: op_t;
  end;

  -- The chain head's transaction after its commit point. spec is the
  -- speculative read, and spec_fresh stays undefined while that read is held
  -- behind an eviction's write.
  transaction_t: record
    active: boolean;
    spec: boolean;
    spec_fresh: boolean;
    resp_owed: array[agent_t] of boolean;
    data: boolean;
    data_fresh: boolean;
    mem_after_resp: boolean;
    pull_owed: boolean;
    pulled: boolean;
    pull_fresh: boolean;
    write_owed: boolean;
    reply: reply_t;
    grant: cache_t;
    acks: count_t;
    hold_reply: boolean;
    broadcast: boolean;
    comp_ack_owed: boolean;
    upgrade_from_owner: boolean;
    found: dir_state_t;
  end;

  line_home_t: record
    chain: array[chain_pos_t] of chain_entry_t;
    chain_len: chain_len_t;
    tr: transaction_t;
  end;

  dir_entry_t: record
    valid: boolean;
    line: line_t;
    state: dir_state_t;
    vec: array[agent_t] of boolean;
  end;

  eviction_t: record
    valid: boolean;
    line: line_t;
    owed: array[agent_t] of boolean;
  end;

var
  agents: array[agent_t] of array[line_t] of agent_line_t;

  -- network, one slot per source, destination and line
  req: array[agent_t] of array[line_t] of op_t;
  snp: array[agent_t] of array[line_t] of snoop_msg_t;
  home_rsp: array[agent_t] of array[line_t] of home_rsp_msg_t;
  data_to_agent: array[agent_t] of array[line_t] of data_msg_t;
  comp_ack: array[agent_t] of array[line_t] of boolean;
  snp_resp: array[agent_t] of array[line_t] of snp_resp_msg_t;
  wr_data: array[agent_t] of array[line_t] of wr_data_msg_t;
  inv_ack: array[agent_t] of array[line_t] of inv_ack_msg_t;

  -- home
  home: array[line_t] of line_home_t;
  dir: dir_entry_t;
  degraded: boolean;
  eviction: eviction_t;
  mem_fresh: array[line_t] of boolean;
  -- each I/O agent's outstanding writes in io_seq order
  io_order: array[agent_t] of array[io_slot_t] of line_t;
  io_count: array[agent_t] of io_count_t;

-- helpers

function is_io_agent(a: agent_t): boolean;
begin
  return a >= AGENT_COUNT - IO_AGENTS;
end;

function caches(a: agent_t): boolean;
begin
  return !is_io_agent(a) | IO_AGENTS_CACHE;
end;

function caching_agents(): count_t;
var n: count_t;
begin
  n := 0;
  for a: agent_t do
    if caches(a) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function is_read_op(op: op_t): boolean;
begin
  return op = READ_SHARED | op = READ_UNIQUE | op = ATOMIC | op = IO_READ;
end;

function is_io_write(op: op_t): boolean;
begin
  return op = IO_WRITE | op = IO_WRITE_PARTIAL;
end;

function requests_outstanding(): request_count_t;
var n: request_count_t;
begin
  n := 0;
  for a: agent_t do
    for l: line_t do
      if agents[a][l].op != NO_OP then
        n := n + 1;
      endif;
    endfor;
  endfor;
  return n;
end;

-- An agent may send a new request for line l
function may_request(a: agent_t; l: line_t; io_write: boolean): boolean;
begin
  if agents[a][l].op != NO_OP | requests_outstanding() >= MAX_REQUESTS then
    return false;
  endif;
  if !ONE_REQUEST_PER_AGENT then
    return true;
  endif;
  return forall m: line_t do
           agents[a][m].op = NO_OP | (io_write & is_io_write(agents[a][m].op))
         endforall;
end;

function dir_hit(l: line_t): boolean;
begin
  return dir.valid & dir.line = l;
end;

function resp_all_in(l: line_t): boolean;
begin
  return forall a: agent_t do !home[l].tr.resp_owed[a] endforall;
end;

function holds(a: agent_t; l: line_t): boolean;
begin
  return agents[a][l].state != CACHE_I;
end;

function in_vb(a: agent_t; l: line_t): boolean;
begin
  return agents[a][l].vb = VB_CLEAN | agents[a][l].vb = VB_DIRTY;
end;

-- network sends

procedure send_snoop(a: agent_t; l: line_t; op: snp_op_t; requester: agent_t);
begin
  assert snp[a][l].op = NO_SNP "second snoop to one agent and line";
  snp[a][l].op := op;
  if op != INV_WB then
    snp[a][l].requester := requester;
  endif;
end;

procedure send_home_rsp(a: agent_t; l: line_t; op: home_rsp_t; acks: count_t);
begin
  assert home_rsp[a][l].op = NO_RSP "second home response to one agent and line";
  home_rsp[a][l].op := op;
  if op = UPG_ACK then
    home_rsp[a][l].acks := acks;
  endif;
end;

procedure send_data(a: agent_t; l: line_t; grant: cache_t; acks: count_t; fresh: boolean);
begin
  assert !data_to_agent[a][l].valid "second data response to one agent and line";
  data_to_agent[a][l].valid := true;
  data_to_agent[a][l].grant := grant;
  data_to_agent[a][l].acks := acks;
  data_to_agent[a][l].fresh := fresh;
end;

procedure send_snp_resp(a: agent_t; l: line_t; dirty: boolean; fresh: boolean);
begin
  assert snp_resp[a][l].op = NO_SNP_RESP "second snoop response from one agent and line";
  if dirty then
    snp_resp[a][l].op := SNP_RESP_DATA;
    snp_resp[a][l].fresh := fresh;
  else
    snp_resp[a][l].op := SNP_RESP;
  endif;
end;

procedure clear_data_msg(var m: data_msg_t);
begin
  m.valid := false;
  undefine m.grant;
  undefine m.acks;
  undefine m.fresh;
end;

-- A store makes every other copy of the line stale
procedure mark_all_stale(l: line_t);
begin
  mem_fresh[l] := false;
  for a: agent_t do
    if !isundefined(agents[a][l].fresh) then
      agents[a][l].fresh := false;
    endif;
    if in_vb(a, l) then
      agents[a][l].vb_fresh := false;
    endif;
    if data_to_agent[a][l].valid then
      data_to_agent[a][l].fresh := false;
    endif;
    if snp_resp[a][l].op = SNP_RESP_DATA then
      snp_resp[a][l].fresh := false;
    endif;
    if wr_data[a][l].valid & !isundefined(wr_data[a][l].fresh) then
      wr_data[a][l].fresh := false;
    endif;
  endfor;
  if home[l].tr.spec & !isundefined(home[l].tr.spec_fresh) then
    home[l].tr.spec_fresh := false;
  endif;
  if home[l].tr.data then
    home[l].tr.data_fresh := false;
  endif;
  if home[l].tr.pulled & !isundefined(home[l].tr.pull_fresh) then
    home[l].tr.pull_fresh := false;
  endif;
end;

-- home housekeeping

procedure clear_transaction(var t: transaction_t);
begin
  t.active := false;
  t.spec := false;
  undefine t.spec_fresh;
  for a: agent_t do
    t.resp_owed[a] := false;
  endfor;
  t.data := false;
  undefine t.data_fresh;
  t.mem_after_resp := false;
  t.pull_owed := false;
  t.pulled := false;
  undefine t.pull_fresh;
  t.write_owed := false;
  t.reply := NO_REPLY;
  undefine t.grant;
  undefine t.acks;
  t.hold_reply := false;
  t.broadcast := false;
  t.comp_ack_owed := false;
  t.upgrade_from_owner := false;
  undefine t.found;
end;

procedure free_dir_entry();
begin
  dir.valid := false;
  undefine dir.line;
  undefine dir.state;
  undefine dir.vec;
end;

procedure set_dir_entry(l: line_t; s: dir_state_t);
begin
  dir.valid := true;
  dir.line := l;
  dir.state := s;
  for a: agent_t do
    dir.vec[a] := false;
  endfor;
end;

procedure drop_spec(l: line_t);
begin
  home[l].tr.spec := false;
  undefine home[l].tr.spec_fresh;
end;

-- Line data from memory: the speculative read if still usable, otherwise
-- a read issued from the commit point
procedure use_memory(l: line_t);
begin
  home[l].tr.data := true;
  if home[l].tr.spec then
    home[l].tr.data_fresh := home[l].tr.spec_fresh;
  else
    home[l].tr.data_fresh := mem_fresh[l];
  endif;
  drop_spec(l);
end;

-- SF back-invalidation of the line in the directory entry
procedure evict_entry();
var v: line_t;
begin
  v := dir.line;
  assert !eviction.valid "second eviction in flight";
  eviction.valid := true;
  eviction.line := v;
  for a: agent_t do
    eviction.owed[a] := dir.vec[a];
    if dir.vec[a] then
      send_snoop(a, v, INV_WB, a);
    endif;
  endfor;
  if MARK_SPECULATIVE_ON_EVICT then
    drop_spec(v);
  endif;
  free_dir_entry();
end;

-- A request joins the tail of its line's chain. A new chain head of a
-- read sends a speculative read, held behind an eviction's write.
procedure link_request(a: agent_t; l: line_t; op: op_t);
begin
  alias h: home[l] do
    assert h.chain_len <= AGENT_COUNT "chain overflow";
    h.chain[h.chain_len].agent := a;
    h.chain[h.chain_len].op := op;
    if h.chain_len = 0 & is_read_op(op) then
      h.tr.spec := true;
      if !(HOLD_READS_BEHIND_EVICTION & eviction.valid & eviction.line = l) then
        h.tr.spec_fresh := mem_fresh[l];
      endif;
    endif;
    h.chain_len := h.chain_len + 1;
  endalias;
end;

procedure send_request(a: agent_t; l: line_t; op: op_t);
begin
  assert req[a][l] = NO_OP "request slot busy";
  agents[a][l].op := op;
  if DELAY_ALL_REQUESTS | is_io_write(op) then
    req[a][l] := op;
  else
    link_request(a, l, op);
  endif;
end;

-- Every earlier I/O write of the agent has been linked
function io_predecessors_linked(a: agent_t; l: line_t): boolean;
begin
  if !LINK_IO_IN_SEQUENCE then
    return true;
  endif;
  for i: io_slot_t do
    if i < io_count[a] then
      if io_order[a][i] = l then
        return true;
      endif;
      if req[a][io_order[a][i]] != NO_OP then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function needs_entry(op: op_t): boolean;
begin
  return op = READ_SHARED | op = READ_UNIQUE;
end;

-- A lookup proceeds unless its line is being evicted, or it needs the
-- entry while the entry's line is busy
function can_decide(l: line_t): boolean;
begin
  if home[l].chain_len = 0 | home[l].tr.active then
    return false;
  endif;
  if eviction.valid & eviction.line = l then
    return false;
  endif;
  if !dir_hit(l) & needs_entry(home[l].chain[0].op) & dir.valid then
    return !home[dir.line].tr.active & !eviction.valid;
  endif;
  return true;
end;

-- Commit point: the decision table
procedure decide(l: line_t);
var r: agent_t;
    op: op_t;
    st: dir_state_t;
    owner: agent_t;
    n: count_t;
    broadcast: boolean;
begin
  r := home[l].chain[0].agent;
  op := home[l].chain[0].op;
  broadcast := !dir_hit(l) & degraded;

  if !dir_hit(l) & needs_entry(op) & dir.valid then
    evict_entry();
  endif;

  if dir_hit(l) then
    st := dir.state;
  else
    st := DIR_I;
  endif;
  if st = DIR_E then
    for a: agent_t do
      if dir.vec[a] then
        owner := a;
      endif;
    endfor;
  endif;

  alias t: home[l].tr do
    t.active := true;
    t.broadcast := broadcast;
    if TRACK_FOUND_STATE then
      t.found := st;
    endif;

    -- holders unknown: invalidate everyone, grant after the last answer
    if broadcast then
      for a: agent_t do
        if caches(a) then
          send_snoop(a, l, INV_WB, r);
          t.resp_owed[a] := true;
        endif;
      endfor;
      t.hold_reply := true;
      drop_spec(l);
      if op != UPGRADE & op != VICTIM_CLEAN & op != VICTIM_DIRTY & !is_io_write(op) then
        t.mem_after_resp := true;
      endif;
    endif;

    switch op
    case READ_SHARED:
      if st = DIR_I then
        if !broadcast then use_memory(l); endif;
        t.reply := REPLY_COMP_DATA;
        t.grant := CACHE_E;
        t.acks := 0;
        t.comp_ack_owed := true;
        set_dir_entry(l, DIR_E);
        dir.vec[r] := true;
      elsif st = DIR_S then
        use_memory(l);
        t.reply := REPLY_COMP_DATA;
        t.grant := CACHE_S;
        t.acks := 0;
        t.comp_ack_owed := true;
        dir.vec[r] := true;
      else
        if owner = r then error "ReadShared from the recorded owner"; endif;
        drop_spec(l);
        send_snoop(owner, l, FWD_SHARED, r);
        if FWD_SHARED_WAITS_OWNER then
          t.resp_owed[owner] := true;
        endif;
        t.comp_ack_owed := true;
        dir.state := DIR_S;
        dir.vec[r] := true;
      endif;

    case READ_UNIQUE:
      if st = DIR_I then
        if !broadcast then use_memory(l); endif;
        t.reply := REPLY_COMP_DATA;
        t.grant := CACHE_E;
        t.acks := 0;
        t.comp_ack_owed := true;
        set_dir_entry(l, DIR_E);
        dir.vec[r] := true;
      elsif st = DIR_S then
        n := 0;
        for a: agent_t do
          if dir.vec[a] & a != r then
            send_snoop(a, l, INV, r);
            n := n + 1;
          endif;
        endfor;
        use_memory(l);
        t.reply := REPLY_COMP_DATA;
        t.grant := CACHE_E;
        t.acks := n;
        t.comp_ack_owed := true;
        set_dir_entry(l, DIR_E);
        dir.vec[r] := true;
      else
        if owner = r then error "ReadUnique from the recorded owner"; endif;
        drop_spec(l);
        send_snoop(owner, l, FWD_UNIQUE, r);
        t.resp_owed[owner] := true;
        t.comp_ack_owed := true;
        set_dir_entry(l, DIR_E);
        dir.vec[r] := true;
      endif;

    case UPGRADE:
      if st = DIR_S & dir.vec[r] then
        n := 0;
        for a: agent_t do
          if dir.vec[a] & a != r then
            send_snoop(a, l, INV, r);
            n := n + 1;
          endif;
        endfor;
        t.reply := REPLY_UPG_ACK;
        t.acks := n;
        t.comp_ack_owed := true;
        set_dir_entry(l, DIR_E);
        dir.vec[r] := true;
      elsif st = DIR_E & owner = r then
        -- protocol error, acknowledged with no InvAcks and the entry kept
        t.reply := REPLY_UPG_ACK;
        t.acks := 0;
        t.comp_ack_owed := true;
        t.upgrade_from_owner := true;
      else
        t.reply := REPLY_UPG_FAIL;
      endif;

    case VICTIM_CLEAN, VICTIM_DIRTY:
      if st = DIR_E & owner = r then
        if op = VICTIM_DIRTY then
          send_home_rsp(r, l, DATA_PULL, 0);
          t.pull_owed := true;
          t.write_owed := true;
        endif;
        free_dir_entry();
      elsif st = DIR_S & dir.vec[r] then
        dir.vec[r] := false;
        if forall a: agent_t do !dir.vec[a] endforall then
          free_dir_entry();
        endif;
      endif;
      t.reply := REPLY_VIC_ACK;

    case ATOMIC:
      if st = DIR_I then
        if !broadcast then use_memory(l); endif;
      elsif st = DIR_S then
        for a: agent_t do
          if dir.vec[a] then
            send_snoop(a, l, INV_WB, r);
            t.resp_owed[a] := true;
          endif;
        endfor;
        use_memory(l);
      else
        send_snoop(owner, l, INV_WB, r);
        t.resp_owed[owner] := true;
        drop_spec(l);
        t.mem_after_resp := true;
      endif;
      t.hold_reply := true;
      send_home_rsp(r, l, DATA_PULL, 0);
      t.pull_owed := true;
      t.write_owed := true;
      t.reply := REPLY_COMP_DATA;
      t.grant := CACHE_I;
      t.acks := 0;
      if dir_hit(l) then free_dir_entry(); endif;

    case IO_READ:
      if st = DIR_E then
        drop_spec(l);
        send_snoop(owner, l, FWD_ONCE, r);
        t.resp_owed[owner] := true;
      else
        if !broadcast then use_memory(l); endif;
        t.reply := REPLY_COMP_DATA;
        t.grant := CACHE_I;
        t.acks := 0;
      endif;

    case IO_WRITE, IO_WRITE_PARTIAL:
      if st != DIR_I then
        for a: agent_t do
          if dir.vec[a] then
            send_snoop(a, l, INV_WB, r);
            t.resp_owed[a] := true;
          endif;
        endfor;
      endif;
      send_home_rsp(r, l, DATA_PULL, 0);
      t.pull_owed := true;
      t.write_owed := true;
      t.reply := REPLY_COMP;
      if dir_hit(l) then free_dir_entry(); endif;

    else
      error "unknown request at the chain head";
    endswitch;
  endalias;
end;

procedure pop_chain(l: line_t);
begin
  alias h: home[l] do
    for i: chain_pos_t do
      if i + 1 < h.chain_len then
        h.chain[i] := h.chain[i + 1];
      endif;
    endfor;
    undefine h.chain[h.chain_len - 1];
    h.chain_len := h.chain_len - 1;
    clear_transaction(h.tr);
  endalias;
end;

procedure pop_io_order(a: agent_t);
begin
  for i: io_slot_t do
    if i + 1 < io_count[a] then
      io_order[a][i] := io_order[a][i + 1];
    endif;
  endfor;
  undefine io_order[a][io_count[a] - 1];
  io_count[a] := io_count[a] - 1;
end;

-- Home steps that follow from an event without waiting for another one
procedure advance(l: line_t);
var r: agent_t;
    op: op_t;
begin
  alias t: home[l].tr do
    if t.active then
      r := home[l].chain[0].agent;
      op := home[l].chain[0].op;

      -- memory read after the last answer
      if t.mem_after_resp & resp_all_in(l) then
        t.mem_after_resp := false;
        t.data := true;
        t.data_fresh := mem_fresh[l];
      endif;

      -- pulled Victim data held by the memory interface
      if op = VICTIM_DIRTY & t.write_owed & t.pulled then
        mem_fresh[l] := t.pull_fresh;
        t.write_owed := false;
      endif;

      -- atomic
      if op = ATOMIC & t.write_owed & t.pulled & resp_all_in(l) & t.data then
        assert t.data_fresh "atomic operates on a stale line";
        mark_all_stale(l);
        mem_fresh[l] := true;
        t.write_owed := false;
      endif;

      -- I/O write, in its agent's io_seq order
      if is_io_write(op) & t.write_owed & t.pulled & resp_all_in(l) then
        if io_order[r][0] = l then
          if op = IO_WRITE_PARTIAL then
            if t.data then
              assert t.data_fresh "partial write merges over a stale owner copy";
            else
              assert mem_fresh[l] "partial write merges over stale memory";
            endif;
          endif;
          mark_all_stale(l);
          mem_fresh[l] := true;
          t.write_owed := false;
          pop_io_order(r);
        endif;
      endif;

      -- answer to the requester
      if t.reply != NO_REPLY & (!t.hold_reply | resp_all_in(l)) &
         !t.write_owed & !t.pull_owed & (t.reply != REPLY_COMP_DATA | t.data) then
        switch t.reply
        case REPLY_COMP_DATA:
          if op != ATOMIC then
            assert t.data_fresh "read returns stale data";
          endif;
          send_data(r, l, t.grant, t.acks, t.data_fresh);
        case REPLY_UPG_ACK:
          send_home_rsp(r, l, UPG_ACK, t.acks);
        case REPLY_UPG_FAIL:
          send_home_rsp(r, l, UPG_FAIL, 0);
        case REPLY_VIC_ACK:
          send_home_rsp(r, l, VIC_ACK, 0);
        case REPLY_COMP:
          send_home_rsp(r, l, COMP, 0);
        endswitch;
        t.reply := NO_REPLY;
        undefine t.grant;
        undefine t.acks;
      endif;

      -- completion wakes the next chain entry
      if t.reply = NO_REPLY & !t.comp_ack_owed & resp_all_in(l) & !t.pull_owed &
         !t.write_owed & !t.mem_after_resp then
        pop_chain(l);
      endif;
    endif;
  endalias;
end;

-- Two passes, because an I/O write can release its successor on the other line
procedure advance_all();
begin
  for l: line_t do advance(l); endfor;
  for l: line_t do advance(l); endfor;
end;

-- requester side

procedure try_finish(a: agent_t; l: line_t);
begin
  alias g: agents[a][l] do
    if g.have_grant & g.acks = 0 then
      switch g.op
      case READ_SHARED, READ_UNIQUE:
        g.state := g.grant;
      case UPGRADE:
        g.state := CACHE_E;
      else
        error "grant for a request that takes none";
      endswitch;
      assert !comp_ack[a][l] "second CompAck in flight";
      comp_ack[a][l] := true;
      g.op := NO_OP;
      g.have_grant := false;
      undefine g.grant;
      undefine g.acks;
    endif;
  endalias;
end;

function quiescent(): boolean;
begin
  return !eviction.valid &
         forall l: line_t do
           home[l].chain_len = 0 &
           forall a: agent_t do
             agents[a][l].op = NO_OP &
             req[a][l] = NO_OP &
             snp[a][l].op = NO_SNP &
             home_rsp[a][l].op = NO_RSP &
             !data_to_agent[a][l].valid &
             !comp_ack[a][l] &
             snp_resp[a][l].op = NO_SNP_RESP &
             !wr_data[a][l].valid &
             !inv_ack[a][l].valid
           endforall
         endforall;
end;

startstate
begin
  for a: agent_t do
    for l: line_t do
      agents[a][l].state := CACHE_I;
      undefine agents[a][l].fresh;
      agents[a][l].vb := VB_NONE;
      undefine agents[a][l].vb_fresh;
      agents[a][l].op := NO_OP;
      agents[a][l].have_grant := false;
      undefine agents[a][l].grant;
      undefine agents[a][l].acks;
      req[a][l] := NO_OP;
      snp[a][l].op := NO_SNP;
      undefine snp[a][l].requester;
      home_rsp[a][l].op := NO_RSP;
      undefine home_rsp[a][l].acks;
      clear_data_msg(data_to_agent[a][l]);
      comp_ack[a][l] := false;
      snp_resp[a][l].op := NO_SNP_RESP;
      undefine snp_resp[a][l].fresh;
      wr_data[a][l].valid := false;
      undefine wr_data[a][l].fresh;
      inv_ack[a][l].valid := false;
      undefine inv_ack[a][l].target;
    endfor;
    undefine io_order[a];
    io_count[a] := 0;
  endfor;
  for l: line_t do
    undefine home[l].chain;
    home[l].chain_len := 0;
    clear_transaction(home[l].tr);
    mem_fresh[l] := true;
  endfor;
  free_dir_entry();
  degraded := false;
  eviction.valid := false;
  undefine eviction.line;
  undefine eviction.owed;
endstartstate;

-- agents

ruleset a: agent_t; l: line_t do

  rule "agent sends ReadShared"
    caches(a) & agents[a][l].state = CACHE_I & may_request(a, l, false)
  ==>
  begin
    agents[a][l].acks := 0;
    send_request(a, l, READ_SHARED);
  endrule;

  rule "agent sends ReadUnique"
    caches(a) & agents[a][l].state = CACHE_I & may_request(a, l, false)
  ==>
  begin
    agents[a][l].acks := 0;
    send_request(a, l, READ_UNIQUE);
  endrule;

  rule "agent sends Upgrade"
    (agents[a][l].state = CACHE_S | (OWNER_SENDS_UPGRADE & agents[a][l].state = CACHE_E)) &
    may_request(a, l, false)
  ==>
  begin
    agents[a][l].acks := 0;
    send_request(a, l, UPGRADE);
  endrule;

  rule "agent evicts"
    agents[a][l].state != CACHE_I & may_request(a, l, false)
  ==>
  begin
    alias g: agents[a][l] do
      if g.state = CACHE_M then
        g.vb := VB_DIRTY;
        send_request(a, l, VICTIM_DIRTY);
      else
        g.vb := VB_CLEAN;
        send_request(a, l, VICTIM_CLEAN);
      endif;
      g.vb_fresh := g.fresh;
      g.state := CACHE_I;
      undefine g.fresh;
    endalias;
  endrule;

  rule "agent stores"
    agents[a][l].state = CACHE_E | agents[a][l].state = CACHE_M
  ==>
  begin
    mark_all_stale(l);
    agents[a][l].state := CACHE_M;
    agents[a][l].fresh := true;
  endrule;

  rule "agent sends an atomic"
    ATOMICS & a = AGENT_COUNT - 1 & caches(a) & may_request(a, l, false)
  ==>
  begin
    send_request(a, l, ATOMIC);
  endrule;

  rule "agent sends IoRead"
    IO_READS & is_io_agent(a) & agents[a][l].state = CACHE_I & may_request(a, l, false)
  ==>
  begin
    send_request(a, l, IO_READ);
  endrule;

  ruleset partial: boolean do
    rule "agent sends IoWrite"
      (IO_PARTIAL_WRITES | !partial) & is_io_agent(a) & agents[a][l].state = CACHE_I & may_request(a, l, true)
    ==>
    begin
      if partial then
        send_request(a, l, IO_WRITE_PARTIAL);
      else
        send_request(a, l, IO_WRITE);
      endif;
      io_order[a][io_count[a]] := l;
      io_count[a] := io_count[a] + 1;
    endrule;
  endruleset;

  rule "agent takes a snoop"
    snp[a][l].op != NO_SNP
  ==>
  var dirty: boolean;
      fresh: boolean;
      from_vb: boolean;
      r: agent_t;
  begin
    alias g: agents[a][l]; s: snp[a][l] do
      if g.have_grant then error "snoop between a grant and its CompAck"; endif;
      from_vb := false;
      dirty := false;
      if holds(a, l) then
        dirty := g.state = CACHE_M;
        fresh := g.fresh;
      elsif in_vb(a, l) then
        dirty := g.vb = VB_DIRTY;
        fresh := g.vb_fresh;
        from_vb := true;
      elsif s.op != INV_WB | !degraded then
        error "snoop to an agent without the line";
      endif;

      switch s.op
      case FWD_SHARED, FWD_UNIQUE, FWD_ONCE:
        r := s.requester;
        if !from_vb & g.state = CACHE_S then error "forward to a sharer"; endif;
        assert fresh "forward serves a stale copy";
        if s.op = FWD_SHARED then
          send_data(r, l, CACHE_S, 0, fresh);
          -- the unfixed plan had no answer from a clean owner
          if FWD_SHARED_WAITS_OWNER | dirty then
            send_snp_resp(a, l, dirty, fresh);
          endif;
          if from_vb then
            g.vb := VB_CLEAN;
          else
            g.state := CACHE_S;
          endif;
        elsif s.op = FWD_UNIQUE then
          send_data(r, l, (dirty ? CACHE_M : CACHE_E), 0, fresh);
          send_snp_resp(a, l, false, false);
          if from_vb then
            g.vb := VB_GONE;
            undefine g.vb_fresh;
          else
            g.state := CACHE_I;
            undefine g.fresh;
          endif;
        else
          send_data(r, l, CACHE_I, 0, fresh);
          send_snp_resp(a, l, false, false);
        endif;

      case INV:
        if (!from_vb & g.state != CACHE_S) | (from_vb & g.vb != VB_CLEAN) then
          error "Inv to an owner";
        endif;
        assert !inv_ack[a][l].valid "second InvAck in flight";
        inv_ack[a][l].valid := true;
        inv_ack[a][l].target := s.requester;
        if from_vb then
          g.vb := VB_GONE;
          undefine g.vb_fresh;
        else
          g.state := CACHE_I;
          undefine g.fresh;
        endif;

      case INV_WB:
        send_snp_resp(a, l, dirty, (dirty ? fresh : false));
        if from_vb then
          g.vb := VB_GONE;
          undefine g.vb_fresh;
        elsif holds(a, l) then
          g.state := CACHE_I;
          undefine g.fresh;
        endif;
      endswitch;

      s.op := NO_SNP;
      undefine s.requester;
    endalias;
  endrule;

  -- COMP_DATA from the home or FWD_DATA from an owner
  rule "agent takes data"
    data_to_agent[a][l].valid
  ==>
  begin
    alias g: agents[a][l]; m: data_to_agent[a][l] do
      switch g.op
      case READ_SHARED, READ_UNIQUE:
        if g.have_grant then error "second data response"; endif;
        if g.op = READ_SHARED & m.grant != CACHE_S & m.grant != CACHE_E then
          error "ReadShared granted a wrong state";
        endif;
        if g.op = READ_UNIQUE & m.grant != CACHE_E & m.grant != CACHE_M then
          error "ReadUnique granted a wrong state";
        endif;
        g.have_grant := true;
        g.grant := m.grant;
        g.fresh := m.fresh;
        g.acks := g.acks + m.acks;
        clear_data_msg(m);
        try_finish(a, l);

      case ATOMIC, IO_READ:
        if m.grant != CACHE_I then error "atomic or IoRead data with a state"; endif;
        if g.state != CACHE_I then error "state I data while holding the line"; endif;
        clear_data_msg(m);
        g.op := NO_OP;

      else
        error "data response without a request";
      endswitch;
    endalias;
  endrule;

  rule "agent takes InvAck"
    inv_ack[a][l].valid
  ==>
  var r: agent_t;
  begin
    r := inv_ack[a][l].target;
    inv_ack[a][l].valid := false;
    undefine inv_ack[a][l].target;
    if agents[r][l].op != READ_UNIQUE & agents[r][l].op != UPGRADE then
      error "InvAck to an agent that waits for none";
    endif;
    agents[r][l].acks := agents[r][l].acks - 1;
    try_finish(r, l);
  endrule;

  rule "agent takes a home response"
    home_rsp[a][l].op != NO_RSP
  ==>
  begin
    alias g: agents[a][l]; m: home_rsp[a][l] do
      switch m.op
      case UPG_ACK:
        if g.op != UPGRADE | g.have_grant then error "unexpected UpgAck"; endif;
        if g.state != CACHE_S then error "UpgAck to an agent that lost the line"; endif;
        g.have_grant := true;
        g.grant := CACHE_E;
        g.acks := g.acks + m.acks;
        try_finish(a, l);

      case UPG_FAIL:
        if g.op != UPGRADE then error "unexpected UpgFail"; endif;
        if g.state != CACHE_I then error "UpgFail while still shared"; endif;
        g.op := NO_OP;
        g.acks := 0;
        send_request(a, l, READ_UNIQUE);

      case VIC_ACK:
        if g.op != VICTIM_CLEAN & g.op != VICTIM_DIRTY then error "unexpected VicAck"; endif;
        g.vb := VB_NONE;
        undefine g.vb_fresh;
        g.op := NO_OP;

      case COMP:
        if !is_io_write(g.op) then error "unexpected Comp"; endif;
        g.op := NO_OP;

      case DATA_PULL:
        assert !wr_data[a][l].valid "second WrData in flight";
        wr_data[a][l].valid := true;
        if g.op = VICTIM_DIRTY then
          if g.vb != VB_DIRTY then error "pull of a victim that is no longer dirty"; endif;
          wr_data[a][l].fresh := g.vb_fresh;
          if VICTIM_CLEAN_AFTER_PULL then
            g.vb := VB_CLEAN;
          endif;
        elsif g.op != ATOMIC & !is_io_write(g.op) then
          error "unexpected DataPull";
        endif;
      endswitch;
      m.op := NO_RSP;
      undefine m.acks;
    endalias;
  endrule;

endruleset;

-- home

ruleset a: agent_t; l: line_t do

  rule "home links an I/O write"
    req[a][l] != NO_OP & io_predecessors_linked(a, l)
  ==>
  begin
    link_request(a, l, req[a][l]);
    req[a][l] := NO_OP;
  endrule;

  rule "home takes a snoop response"
    snp_resp[a][l].op != NO_SNP_RESP
  ==>
  var data: boolean;
      fresh: boolean;
  begin
    data := snp_resp[a][l].op = SNP_RESP_DATA;
    if data then
      fresh := snp_resp[a][l].fresh;
    endif;
    snp_resp[a][l].op := NO_SNP_RESP;
    undefine snp_resp[a][l].fresh;

    if eviction.valid & eviction.line = l & eviction.owed[a] then
      eviction.owed[a] := false;
      if data then
        mem_fresh[l] := fresh;
      endif;
      if forall b: agent_t do !eviction.owed[b] endforall then
        -- the placeholder frees a held speculative read
        if home[l].tr.spec & isundefined(home[l].tr.spec_fresh) then
          home[l].tr.spec_fresh := mem_fresh[l];
        endif;
        eviction.valid := false;
        undefine eviction.line;
        undefine eviction.owed;
      endif;

    elsif home[l].tr.active & home[l].tr.resp_owed[a] then
      alias t: home[l].tr do
        t.resp_owed[a] := false;
        if data then
          if t.broadcast then
            t.data := true;
            t.data_fresh := fresh;
            t.mem_after_resp := false;
            mem_fresh[l] := fresh;
          else
            switch home[l].chain[0].op
            case READ_SHARED:
              mem_fresh[l] := fresh;
            case ATOMIC, IO_WRITE_PARTIAL:
              t.data := true;
              t.data_fresh := fresh;
              t.mem_after_resp := false;
            case IO_WRITE:
            else
              error "dirty data on a snoop response that takes none";
            endswitch;
          endif;
        endif;
      endalias;

    elsif !FWD_SHARED_WAITS_OWNER then
      -- without the fix a late FwdShared writeback is written when it lands
      if data then
        mem_fresh[l] := fresh;
      endif;

    else
      error "unexpected snoop response";
    endif;
    advance_all();
  endrule;

  rule "home takes WrData"
    wr_data[a][l].valid
  ==>
  begin
    alias t: home[l].tr do
      if !(t.active & t.pull_owed & home[l].chain[0].agent = a) then
        error "unexpected WrData";
      endif;
      t.pull_owed := false;
      t.pulled := true;
      if !isundefined(wr_data[a][l].fresh) then
        t.pull_fresh := wr_data[a][l].fresh;
      endif;
      wr_data[a][l].valid := false;
      undefine wr_data[a][l].fresh;
    endalias;
    advance_all();
  endrule;

  rule "home takes CompAck"
    comp_ack[a][l]
  ==>
  begin
    alias t: home[l].tr do
      if !(t.active & t.comp_ack_owed) then
        error "unexpected CompAck";
      endif;
      if home[l].chain[0].agent != a then
        error "CompAck not from the requester";
      endif;
      t.comp_ack_owed := false;
      comp_ack[a][l] := false;
    endalias;
    advance_all();
  endrule;

endruleset;

ruleset l: line_t do
  rule "home decides"
    can_decide(l)
  ==>
  begin
    decide(l);
    advance_all();
  endrule;
endruleset;

rule "uncorrectable error in the directory entry"
  INJECT_DIRECTORY_ERROR & !degraded & dir.valid
==>
begin
  free_dir_entry();
  degraded := true;
endrule;

-- invariants

invariant "one writer or many readers"
  forall l: line_t do
    forall a: agent_t do
      (agents[a][l].state = CACHE_E | agents[a][l].state = CACHE_M) ->
        forall b: agent_t do b != a -> agents[b][l].state = CACHE_I endforall
    endforall
  endforall;

invariant "the directory covers every holder"
  forall l: line_t do
    forall a: agent_t do
      agents[a][l].state != CACHE_I ->
        ((dir_hit(l) & dir.vec[a]) |
         (eviction.valid & eviction.line = l & eviction.owed[a]) |
         snp[a][l].op = INV | snp[a][l].op = INV_WB | snp[a][l].op = FWD_UNIQUE |
         (degraded & !dir_hit(l)))
    endforall
  endforall;

invariant "every copy holds the last value written"
  forall l: line_t do
    forall a: agent_t do
      agents[a][l].state != CACHE_I -> agents[a][l].fresh
    endforall
  endforall;

invariant "memory is current when no dirty copy exists"
  forall l: line_t do
    (forall a: agent_t do
       agents[a][l].state != CACHE_M & agents[a][l].vb != VB_DIRTY &
       !(agents[a][l].have_grant & agents[a][l].grant = CACHE_M) &
       snp_resp[a][l].op != SNP_RESP_DATA &
       !(data_to_agent[a][l].valid & data_to_agent[a][l].grant = CACHE_M) &
       !(wr_data[a][l].valid & !isundefined(wr_data[a][l].fresh))
     endforall &
     !(home[l].tr.active & (home[l].tr.write_owed | home[l].tr.data))) ->
      mem_fresh[l]
  endforall;

liveness "every request completes"
  quiescent();

-- Combinations of the coverage plan that the protocol never produces. A
-- commit samples its directory lookup (hit or miss) and the state it found,
-- and a message samples the state its transaction found. An eviction is not
-- a transaction here, and the testbench samples its messages as found in I.

ruleset l: line_t do
  rule "never: a commit hits an entry in state I"
    can_decide(l) & dir_hit(l) & dir.state = DIR_I
  ==>
  begin
    error "a commit hits an entry in state I";
  endrule;
endruleset;

invariant "a valid entry names its holders"
  dir.valid ->
    ((dir.state = DIR_S & exists a: agent_t do dir.vec[a] endexists) |
     (dir.state = DIR_E &
      exists a: agent_t do dir.vec[a] &
        forall b: agent_t do b != a -> !dir.vec[b] endforall
      endexists));

invariant "a forward comes only from a commit that found E"
  TRACK_FOUND_STATE ->
  forall a: agent_t do forall l: line_t do
    (snp[a][l].op = FWD_SHARED | snp[a][l].op = FWD_UNIQUE | snp[a][l].op = FWD_ONCE) ->
      (home[l].tr.active & home[l].tr.found = DIR_E)
  endforall endforall;

invariant "an Inv comes only from a commit that found S"
  TRACK_FOUND_STATE ->
  forall a: agent_t do forall l: line_t do
    snp[a][l].op = INV -> (home[l].tr.active & home[l].tr.found = DIR_S)
  endforall endforall;

invariant "an UpgAck comes only from a commit that found S"
  TRACK_FOUND_STATE ->
  forall a: agent_t do forall l: line_t do
    home_rsp[a][l].op = UPG_ACK -> (home[l].tr.active & home[l].tr.found = DIR_S)
  endforall endforall;

invariant "no UpgAck answers an Upgrade from the recorded owner"
  forall a: agent_t do forall l: line_t do
    !(home_rsp[a][l].op = UPG_ACK & home[l].tr.active & home[l].tr.upgrade_from_owner)
  endforall endforall;

invariant "a transaction that found S gets no dirty snoop response"
  TRACK_FOUND_STATE ->
  forall a: agent_t do forall l: line_t do
    (snp_resp[a][l].op = SNP_RESP_DATA & home[l].tr.active & home[l].tr.resp_owed[a]) ->
      home[l].tr.found != DIR_S
  endforall endforall;

-- corner cases that must be reachable

cover "victim crosses a forward"
  (caching_agents() < 2 & !IO_READS) |
  exists a: agent_t do exists l: line_t do
    (snp[a][l].op = FWD_SHARED | snp[a][l].op = FWD_UNIQUE | snp[a][l].op = FWD_ONCE) &
    agents[a][l].vb != VB_NONE
  endexists endexists;

cover "upgrade loses to an invalidate"
  caching_agents() < 2 |
  exists a: agent_t do exists l: line_t do
    home_rsp[a][l].op = UPG_FAIL
  endexists endexists;

cover "CompAck overtakes the FwdShared writeback"
  caching_agents() < 2 |
  exists a: agent_t do exists l: line_t do
    snp_resp[a][l].op = SNP_RESP_DATA &
    home[l].tr.active & home[l].chain[0].op = READ_SHARED & !home[l].tr.comp_ack_owed
  endexists endexists;

cover "back-invalidation meets a request for the victim line"
  LINE_COUNT = 1 | (eviction.valid & home[eviction.line].chain_len > 0);

cover "atomic to a line modified elsewhere"
  !ATOMICS |
  exists a: agent_t do exists l: line_t do
    snp_resp[a][l].op = SNP_RESP_DATA & a != AGENT_COUNT - 1 &
    home[l].tr.active & home[l].chain[0].op = ATOMIC
  endexists endexists;

-- a transaction that installs an entry has lost it before completing
cover "uncorrectable error in the middle of a transaction"
  !INJECT_DIRECTORY_ERROR |
  exists l: line_t do
    degraded & home[l].tr.active & !home[l].tr.broadcast & !dir_hit(l) &
    home[l].tr.comp_ack_owed &
    (home[l].chain[0].op = READ_SHARED | home[l].chain[0].op = READ_UNIQUE |
     home[l].chain[0].op = UPGRADE)
  endexists;

cover "an I/O write waits for its predecessor"
  IO_AGENTS = 0 | LINE_COUNT = 1 |
  exists a: agent_t do exists l: line_t do
    req[a][l] != NO_OP & !io_predecessors_linked(a, l)
  endexists endexists;
