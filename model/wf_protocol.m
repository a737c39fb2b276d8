-- Wainfleet-HN MESI directory protocol, SF variant, at three agents and two lines

const
  AGENT_COUNT: 3;
  LINE_COUNT: 2;
  IO_AGENT: 2;

  -- The shipped values below are the fixed design. Each one, set to false,
  -- puts back a fault found in the plan so that its counterexample can be shown.
  FWD_SHARED_WAITS_OWNER: true;
  MARK_SPECULATIVE_ON_EVICT: true;

  -- One uncorrectable error in the directory entry, at any point
  INJECT_DIRECTORY_ERROR: true;

type
  agent_t: 0..AGENT_COUNT-1;
  line_t: 0..LINE_COUNT-1;
  count_t: 0..AGENT_COUNT;
  -- one more than the agents, because a requester's next request can link
  -- while its CompAck for the chain head is still in flight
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
  reply_t: enum {NO_REPLY, REPLY_COMP_DATA, REPLY_UPG_ACK, REPLY_UPG_FAIL, REPLY_VIC_ACK, REPLY_COMP};
  dir_state_t: enum {DIR_I, DIR_S, DIR_E};

  -- One agent's view of one line. fresh is true when the copy equals the
  -- last value written to the line. It also holds the data of a pending read.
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

  -- The chain head's transaction after its commit point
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
  io_order: array[line_t] of line_t;
  io_count: count_t;

  -- ghost, for coverage only
  error_mid_transaction: boolean;

-- helpers

function is_read_op(op: op_t): boolean;
begin
  return op = READ_SHARED | op = READ_UNIQUE | op = ATOMIC | op = IO_READ;
end;

function is_io_write(op: op_t): boolean;
begin
  return op = IO_WRITE | op = IO_WRITE_PARTIAL;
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
  snp[a][l].requester := requester;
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
  if home[l].tr.spec then
    home[l].tr.spec_fresh := false;
  endif;
  if home[l].tr.data then
    home[l].tr.data_fresh := false;
  endif;
  if home[l].tr.pulled & !isundefined(home[l].tr.pull_fresh) then
    home[l].tr.pull_fresh := false;
  endif;
end;

-- transaction and directory housekeeping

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

-- Line data from memory: the speculative read if it is still usable,
-- otherwise a read issued at the commit point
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

-- SF back-invalidation of the line held in the directory entry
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

-- Every I/O write issued before this one is already linked
function io_predecessors_linked(l: line_t): boolean;
begin
  for i: line_t do
    if i < io_count then
      if io_order[i] = l then
        return true;
      endif;
      if req[IO_AGENT][io_order[i]] != NO_OP then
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

-- A lookup proceeds unless its line is being evicted or it needs the
-- entry while the entry's line is busy
function can_decide(l: line_t): boolean;
var op: op_t;
begin
  if home[l].chain_len = 0 | home[l].tr.active then
    return false;
  endif;
  if eviction.valid & eviction.line = l then
    return false;
  endif;
  op := home[l].chain[0].op;
  if !dir_hit(l) & needs_entry(op) & dir.valid then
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

    -- holders unknown: invalidate everyone, grant after the last response
    if broadcast then
      for a: agent_t do
        send_snoop(a, l, INV_WB, r);
        t.resp_owed[a] := true;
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
      else
        if st = DIR_E then
          if owner = r then error "Upgrade from the recorded owner"; endif;
        endif;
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
      t.comp_ack_owed := true;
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

-- Requester side completion of a grant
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

function quiescent(): boolean;
begin
  return forall l: line_t do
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
         endforall & !eviction.valid;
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
  undefine io_order;
  io_count := 0;
  error_mid_transaction := false;
endstartstate;

-- caching agents

ruleset a: agent_t; l: line_t do

  rule "agent issues ReadShared"
    agents[a][l].state = CACHE_I & agents[a][l].op = NO_OP
  ==>
  begin
    assert agents[a][l].vb = VB_NONE & req[a][l] = NO_OP "request while one is outstanding";
    req[a][l] := READ_SHARED;
    agents[a][l].op := READ_SHARED;
    agents[a][l].acks := 0;
  endrule;

  rule "agent issues ReadUnique"
    agents[a][l].state = CACHE_I & agents[a][l].op = NO_OP
  ==>
  begin
    req[a][l] := READ_UNIQUE;
    agents[a][l].op := READ_UNIQUE;
    agents[a][l].acks := 0;
  endrule;

  rule "agent issues Upgrade"
    agents[a][l].state = CACHE_S & agents[a][l].op = NO_OP
  ==>
  begin
    req[a][l] := UPGRADE;
    agents[a][l].op := UPGRADE;
    agents[a][l].acks := 0;
  endrule;

  rule "agent evicts"
    agents[a][l].state != CACHE_I & agents[a][l].op = NO_OP
  ==>
  begin
    alias g: agents[a][l] do
      if g.state = CACHE_M then
        req[a][l] := VICTIM_DIRTY;
        g.op := VICTIM_DIRTY;
        g.vb := VB_DIRTY;
      else
        req[a][l] := VICTIM_CLEAN;
        g.op := VICTIM_CLEAN;
        g.vb := VB_CLEAN;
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

  -- snoops
  rule "agent takes a snoop"
    snp[a][l].op != NO_SNP
  ==>
  var dirty: boolean;
      fresh: boolean;
      from_vb: boolean;
      r: agent_t;
  begin
    alias g: agents[a][l]; s: snp[a][l] do
      r := s.requester;
      from_vb := false;
      if holds(a, l) then
        dirty := g.state = CACHE_M;
        fresh := g.fresh;
      elsif in_vb(a, l) then
        dirty := g.vb = VB_DIRTY;
        fresh := g.vb_fresh;
        from_vb := true;
      elsif s.op = INV_WB & degraded then
        dirty := false;
      else
        error "snoop to an agent without the line";
      endif;

      switch s.op
      case FWD_SHARED:
        if !from_vb & g.state = CACHE_S then error "FwdShared to a sharer"; endif;
        assert fresh "forward serves a stale copy";
        send_data(r, l, CACHE_S, 0, fresh);
        send_snp_resp(a, l, dirty, fresh);
        if from_vb then
          g.vb := VB_CLEAN;
        else
          g.state := CACHE_S;
        endif;

      case FWD_UNIQUE:
        if !from_vb & g.state = CACHE_S then error "FwdUnique to a sharer"; endif;
        assert fresh "forward serves a stale copy";
        if dirty then
          send_data(r, l, CACHE_M, 0, fresh);
        else
          send_data(r, l, CACHE_E, 0, fresh);
        endif;
        send_snp_resp(a, l, false, false);
        if from_vb then
          g.vb := VB_GONE;
          undefine g.vb_fresh;
        else
          g.state := CACHE_I;
          undefine g.fresh;
        endif;

      case FWD_ONCE:
        if !from_vb & g.state = CACHE_S then error "FwdOnce to a sharer"; endif;
        assert fresh "forward serves a stale copy";
        send_data(r, l, CACHE_I, 0, fresh);
        send_snp_resp(a, l, false, false);

      case INV:
        if (!from_vb & g.state != CACHE_S) | (from_vb & g.vb != VB_CLEAN) then
          error "Inv to an owner";
        endif;
        assert !inv_ack[a][l].valid "second InvAck in flight";
        inv_ack[a][l].valid := true;
        inv_ack[a][l].target := r;
        if from_vb then
          g.vb := VB_GONE;
          undefine g.vb_fresh;
        else
          g.state := CACHE_I;
          undefine g.fresh;
        endif;

      case INV_WB:
        if dirty then
          send_snp_resp(a, l, true, fresh);
        else
          send_snp_resp(a, l, false, false);
        endif;
        if from_vb then
          g.vb := VB_GONE;
          undefine g.vb_fresh;
        elsif holds(a, l) then
          g.state := CACHE_I;
          undefine g.fresh;
        endif;

      else
        error "unknown snoop";
      endswitch;

      s.op := NO_SNP;
      undefine s.requester;
    endalias;
  endrule;

  -- data responses (COMP_DATA from the home, FWD_DATA from an owner)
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

      case ATOMIC:
        if m.grant != CACHE_I then error "atomic result with a state"; endif;
        if g.state != CACHE_I then error "atomic result while holding the line"; endif;
        clear_data_msg(m);
        assert !comp_ack[a][l] "second CompAck in flight";
        comp_ack[a][l] := true;
        g.op := NO_OP;
        undefine g.acks;

      case IO_READ:
        if m.grant != CACHE_I then error "IoRead data with a state"; endif;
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
    alias g: agents[r][l] do
      if g.op != READ_UNIQUE & g.op != UPGRADE then
        error "InvAck to an agent that waits for none";
      endif;
      g.acks := g.acks - 1;
      try_finish(r, l);
    endalias;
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
        g.acks := g.acks + m.acks;
        try_finish(a, l);

      case UPG_FAIL:
        if g.op != UPGRADE then error "unexpected UpgFail"; endif;
        if g.state != CACHE_I then error "UpgFail while still shared"; endif;
        -- reissue as ReadUnique
        g.op := READ_UNIQUE;
        g.acks := 0;
        assert req[a][l] = NO_OP "request slot busy";
        req[a][l] := READ_UNIQUE;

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
        if g.op = VICTIM_DIRTY then
          if g.vb != VB_DIRTY then error "pull of a victim that is no longer dirty"; endif;
          wr_data[a][l].valid := true;
          wr_data[a][l].fresh := g.vb_fresh;
        elsif g.op = ATOMIC | is_io_write(g.op) then
          wr_data[a][l].valid := true;
        else
          error "unexpected DataPull";
        endif;

      else
        error "unknown home response";
      endswitch;
      m.op := NO_RSP;
      undefine m.acks;
    endalias;
  endrule;

endruleset;

-- the I/O and atomics agent

ruleset l: line_t do

  rule "agent issues an atomic"
    agents[IO_AGENT][l].op = NO_OP
  ==>
  begin
    req[IO_AGENT][l] := ATOMIC;
    agents[IO_AGENT][l].op := ATOMIC;
  endrule;

  rule "agent issues IoRead"
    agents[IO_AGENT][l].op = NO_OP & agents[IO_AGENT][l].state = CACHE_I
  ==>
  begin
    req[IO_AGENT][l] := IO_READ;
    agents[IO_AGENT][l].op := IO_READ;
  endrule;

  ruleset partial: boolean do
    rule "agent issues IoWrite"
      agents[IO_AGENT][l].op = NO_OP & agents[IO_AGENT][l].state = CACHE_I
    ==>
    begin
      if partial then
        req[IO_AGENT][l] := IO_WRITE_PARTIAL;
        agents[IO_AGENT][l].op := IO_WRITE_PARTIAL;
      else
        req[IO_AGENT][l] := IO_WRITE;
        agents[IO_AGENT][l].op := IO_WRITE;
      endif;
      io_order[io_count] := l;
      io_count := io_count + 1;
    endrule;
  endruleset;

endruleset;

-- home

ruleset a: agent_t; l: line_t do

  -- An I/O write is linked into its chain only after its predecessor
  rule "home links a request"
    req[a][l] != NO_OP &
    (!is_io_write(req[a][l]) | io_predecessors_linked(l))
  ==>
  begin
    alias h: home[l] do
      assert h.chain_len <= AGENT_COUNT "chain overflow";
      h.chain[h.chain_len].agent := a;
      h.chain[h.chain_len].op := req[a][l];
      if h.chain_len = 0 & is_read_op(req[a][l]) then
        h.tr.spec := true;
        h.tr.spec_fresh := mem_fresh[l];
      endif;
      h.chain_len := h.chain_len + 1;
      req[a][l] := NO_OP;
    endalias;
  endrule;

  rule "home takes a snoop response"
    snp_resp[a][l].op != NO_SNP_RESP
  ==>
  var data: boolean;
      fresh: boolean;
      op: op_t;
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
        eviction.valid := false;
        undefine eviction.line;
        undefine eviction.owed;
      endif;

    elsif home[l].tr.active & home[l].tr.resp_owed[a] then
      alias t: home[l].tr do
        t.resp_owed[a] := false;
        op := home[l].chain[0].op;
        if data then
          if t.broadcast then
            t.data := true;
            t.data_fresh := fresh;
            t.mem_after_resp := false;
            mem_fresh[l] := fresh;
          else
            switch op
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
      -- the unfixed plan writes a late FwdShared writeback whenever it lands
      if data then
        mem_fresh[l] := fresh;
      endif;

    else
      error "unexpected snoop response";
    endif;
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
  endrule;

endruleset;

ruleset l: line_t do

  rule "home decides"
    can_decide(l)
  ==>
  begin
    decide(l);
  endrule;

  rule "home reads memory after the last response"
    home[l].tr.active & home[l].tr.mem_after_resp & resp_all_in(l)
  ==>
  begin
    home[l].tr.mem_after_resp := false;
    home[l].tr.data := true;
    home[l].tr.data_fresh := mem_fresh[l];
  endrule;

  rule "home writes pulled victim data"
    home[l].tr.active & home[l].tr.write_owed & home[l].tr.pulled &
    (home[l].chain[0].op = VICTIM_DIRTY)
  ==>
  begin
    mem_fresh[l] := home[l].tr.pull_fresh;
    home[l].tr.write_owed := false;
  endrule;

  rule "home executes an atomic"
    home[l].tr.active & home[l].tr.write_owed & home[l].tr.pulled &
    home[l].chain[0].op = ATOMIC & resp_all_in(l) & home[l].tr.data
  ==>
  begin
    assert home[l].tr.data_fresh "atomic operates on a stale line";
    mark_all_stale(l);
    mem_fresh[l] := true;
    home[l].tr.write_owed := false;
  endrule;

  rule "home writes I/O data"
    home[l].tr.active & home[l].tr.write_owed & home[l].tr.pulled &
    is_io_write(home[l].chain[0].op) & resp_all_in(l) &
    io_count > 0 & io_order[0] = l
  ==>
  begin
    if home[l].chain[0].op = IO_WRITE_PARTIAL then
      if home[l].tr.data then
        assert home[l].tr.data_fresh "partial write merges over a stale owner copy";
      else
        assert mem_fresh[l] "partial write merges over stale memory";
      endif;
    endif;
    mark_all_stale(l);
    mem_fresh[l] := true;
    home[l].tr.write_owed := false;
    for i: line_t do
      if i + 1 < io_count then
        io_order[i] := io_order[i + 1];
      endif;
    endfor;
    undefine io_order[io_count - 1];
    io_count := io_count - 1;
  endrule;

  rule "home sends its reply"
    home[l].tr.active & home[l].tr.reply != NO_REPLY &
    (!home[l].tr.hold_reply | resp_all_in(l)) &
    !home[l].tr.write_owed & !home[l].tr.pull_owed &
    (home[l].tr.reply != REPLY_COMP_DATA | home[l].tr.data)
  ==>
  var r: agent_t;
  begin
    r := home[l].chain[0].agent;
    alias t: home[l].tr do
      switch t.reply
      case REPLY_COMP_DATA:
        if home[l].chain[0].op = IO_READ then
          assert t.data_fresh "IoRead returns stale data";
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
    endalias;
  endrule;

  rule "home completes the chain head"
    home[l].tr.active & home[l].tr.reply = NO_REPLY & !home[l].tr.comp_ack_owed &
    resp_all_in(l) & !home[l].tr.pull_owed & !home[l].tr.write_owed &
    !home[l].tr.mem_after_resp
  ==>
  begin
    pop_chain(l);
  endrule;

endruleset;

-- fault injection

rule "uncorrectable error in the directory entry"
  INJECT_DIRECTORY_ERROR & !degraded & dir.valid
==>
begin
  error_mid_transaction := home[dir.line].tr.active;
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
      (agents[a][l].state != CACHE_I -> agents[a][l].fresh) &
      ((agents[a][l].vb = VB_CLEAN | agents[a][l].vb = VB_DIRTY) -> agents[a][l].vb_fresh)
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

-- corner cases that must be reachable

cover "victim crosses a forward"
  exists a: agent_t do exists l: line_t do
    (snp[a][l].op = FWD_SHARED | snp[a][l].op = FWD_UNIQUE | snp[a][l].op = FWD_ONCE) &
    agents[a][l].vb != VB_NONE
  endexists endexists;

cover "upgrade loses to an invalidate"
  exists a: agent_t do exists l: line_t do
    home_rsp[a][l].op = UPG_FAIL
  endexists endexists;

cover "back-invalidation meets a request for the victim line"
  eviction.valid & home[eviction.line].chain_len > 0;

cover "atomic to a line modified elsewhere"
  exists a: agent_t do exists l: line_t do
    snp_resp[a][l].op = SNP_RESP_DATA & a != IO_AGENT &
    home[l].tr.active & home[l].chain[0].op = ATOMIC
  endexists endexists;

cover "uncorrectable error in the middle of a transaction"
  error_mid_transaction;

cover "CompAck overtakes the FwdShared writeback"
  exists a: agent_t do exists l: line_t do
    snp_resp[a][l].op = SNP_RESP_DATA &
    home[l].tr.active & home[l].chain[0].op = READ_SHARED & !home[l].tr.comp_ack_owed
  endexists endexists;

cover "I/O writes to both lines outstanding"
  io_count = 2;
