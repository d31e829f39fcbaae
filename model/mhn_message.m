const
  CLUSTER_COUNT: 3;
  LINE_COUNT: 2;
  RESERVED: 1;
  SHARED: 1;
  TRACKER_COUNT: 4;
  VALUE_COUNT: 3;
  SNOOP_DEPTH: 2;
  RESPONSE_DEPTH: 1;
  COMPLETION_DEPTH: 2;
  DATA_DEPTH: 2;
  DROP_DEPTH: 2;
  CHAIN_DEPTH: 5;
  REQUEST_BUDGET: 3;

  -- a request may be refused while trackers are free (virtual time ahead)
  VT_REFUSAL: true;

  -- request types the clusters issue
  ISSUE_UPGRADE: true;
  ISSUE_CLEAN_EVICT: true;
  ISSUE_ATOMIC: true;

  -- protocol rules that can be switched off to replay their failure
  ANSWER_AT_ONCE: true;
  WB_STAND_IN: true;
  INV_NAMED: true;
  REFUSED_WB_RESEND: true;
  RETRY_BEFORE_CREDIT: true;
  SLOT_AT_HEAD: true;
  EXCLUSIVE_IN_M: true;

type
  cluster_t: scalarset(CLUSTER_COUNT);
  line_t: scalarset(LINE_COUNT);
  tracker_t: 0 .. TRACKER_COUNT - 1;
  value_t: 0 .. VALUE_COUNT - 1;
  count_t: 0 .. TRACKER_COUNT;
  small_t: 0 .. LINE_COUNT;
  wait_total_t: 0 .. CLUSTER_COUNT * LINE_COUNT;
  snoop_index_t: 0 .. SNOOP_DEPTH - 1;
  response_index_t: 0 .. RESPONSE_DEPTH - 1;
  completion_index_t: 0 .. COMPLETION_DEPTH - 1;
  data_index_t: 0 .. DATA_DEPTH - 1;
  drop_index_t: 0 .. DROP_DEPTH - 1;
  chain_index_t: 0 .. CHAIN_DEPTH - 1;
  presence_t: array [cluster_t] of boolean;

  home_id_kind_t: enum { HI_NONE, HI_TRACKER, HI_SLOT, HI_DISCARD };
  home_id_t: record
    kind: home_id_kind_t;
    tracker: tracker_t;
  end;

  -- cluster side
  cache_t: enum { CS_I, CS_S, CS_E, CS_M, CS_W };
  request_t: enum { RQ_NONE, RQ_RS, RQ_RX, RQ_UP, RQ_CE, RQ_AT, RQ_WB };
  cluster_line_t: record
    state: cache_t;
    data: value_t;
    request: request_t;
    refused: boolean;
    inv_seen: home_id_t;
    drop: array [drop_index_t] of home_id_t;
  end;

  -- channels
  req_msg_t: record
    kind: request_t;
    credited: boolean;
  end;
  snp_kind_t: enum { SN_NONE, SN_INV, SN_FWDS, SN_FWDX };
  snp_msg_t: record
    kind: snp_kind_t;
    id: home_id_t;
    target: cluster_t;
  end;
  rsp_in_kind_t: enum { RI_NONE, RI_INVACK, RI_FWD_CLEAN, RI_FWD_DIRTY, RI_FWD_MISS, RI_COMPACK };
  rsp_in_msg_t: record
    kind: rsp_in_kind_t;
    id: home_id_t;
  end;
  dat_in_msg_t: record
    valid: boolean;
    id: home_id_t;
    data: value_t;
  end;
  rsp_out_kind_t: enum { RO_NONE, RO_RETRY, RO_GRANTM, RO_NACK, RO_WBPULL, RO_COMP };
  rsp_out_msg_t: record
    kind: rsp_out_kind_t;
    id: home_id_t;
    inv: home_id_t;
  end;
  dat_out_kind_t: enum { DO_NONE, DO_DATAS, DO_DATAE, DO_ATOMIC };
  dat_out_msg_t: record
    kind: dat_out_kind_t;
    id: home_id_t;
    data: value_t;
  end;
  fwd_data_kind_t: enum { FD_NONE, FD_S, FD_X };
  fwd_data_msg_t: record
    kind: fwd_data_kind_t;
    id: home_id_t;
    data: value_t;
  end;

  -- home side
  phase_t: enum { TP_WAIT, TP_READY, TP_ACTIVE };
  forward_t: enum { FW_NONE, FW_S, FW_X };
  forward_state_t: enum { FS_TODO, FS_PEND, FS_COPY, FS_DONE };
  grant_t: enum { GR_NONE, GR_DATAS, GR_DATAE, GR_GRANTM, GR_ATOMIC };
  tracker_rec_t: record
    busy: boolean;
    owner: cluster_t;
    line: line_t;
    kind: request_t;
    phase: phase_t;
    absorbed: boolean;
    inv_todo: presence_t;
    inv_pend: presence_t;
    inv_data: presence_t;
    data_pend: presence_t;
    forward: forward_t;
    forward_owner: cluster_t;
    forward_state: forward_state_t;
    copy_early: boolean;
    grant: grant_t;
    grant_sent: boolean;
    data_valid: boolean;
    data: value_t;
    compack: boolean;
  end;
  slot_rec_t: record
    valid: boolean;
    line: line_t;
    active: boolean;
    inv_todo: presence_t;
    inv_pend: presence_t;
    inv_data: presence_t;
    data_pend: presence_t;
  end;
  chain_kind_t: enum { CH_NONE, CH_TRACKER, CH_SLOT };
  chain_entry_t: record
    kind: chain_kind_t;
    tracker: tracker_t;
  end;
  entry_t: record
    valid: boolean;
    line: line_t;
    exclusive: boolean;
    presence: presence_t;
  end;

var
  cluster: array [cluster_t] of array [line_t] of cluster_line_t;
  pending_retries: array [cluster_t] of small_t;
  credits: array [cluster_t] of small_t;

  req_ch: array [cluster_t] of array [line_t] of req_msg_t;
  wb_ch: array [cluster_t] of array [line_t] of boolean;
  credit_return_ch: array [cluster_t] of small_t;
  snp_ch: array [cluster_t] of array [line_t] of array [snoop_index_t] of snp_msg_t;
  rsp_in_ch: array [cluster_t] of array [line_t] of array [response_index_t] of rsp_in_msg_t;
  dat_in_ch: array [cluster_t] of array [line_t] of array [data_index_t] of dat_in_msg_t;
  rsp_out_ch: array [cluster_t] of array [line_t] of array [completion_index_t] of rsp_out_msg_t;
  credit_grant_ch: array [cluster_t] of small_t;
  dat_out_ch: array [cluster_t] of array [line_t] of dat_out_msg_t;
  fwd_data_ch: array [cluster_t] of array [line_t] of fwd_data_msg_t;

  filter: entry_t;
  trackers: array [tracker_t] of tracker_rec_t;
  slot: slot_rec_t;
  chain: array [line_t] of array [chain_index_t] of chain_entry_t;
  busy_count: array [cluster_t] of count_t;
  earmark: array [cluster_t] of small_t;
  credit_wait: array [cluster_t] of small_t;

  memory: array [line_t] of value_t;
  latest: array [line_t] of value_t;
  issued: 0 .. REQUEST_BUDGET;

-- identifiers

function tracker_id(t: tracker_t): home_id_t;
var id: home_id_t;
begin
  id.kind := HI_TRACKER;
  id.tracker := t;
  return id;
end;

function slot_id(): home_id_t;
var id: home_id_t;
begin
  id.kind := HI_SLOT;
  undefine id.tracker;
  return id;
end;

function discard_id(): home_id_t;
var id: home_id_t;
begin
  id.kind := HI_DISCARD;
  undefine id.tracker;
  return id;
end;

function no_id(): home_id_t;
var id: home_id_t;
begin
  id.kind := HI_NONE;
  undefine id.tracker;
  return id;
end;

function same_id(a: home_id_t; b: home_id_t): boolean;
begin
  if a.kind != b.kind then
    return false;
  end;
  if a.kind = HI_TRACKER then
    return a.tracker = b.tracker;
  end;
  return true;
end;

-- presence vectors

function none_set(p: presence_t): boolean;
begin
  return forall c: cluster_t do !p[c] end;
end;

function no_presence(): presence_t;
var p: presence_t;
begin
  for c: cluster_t do
    p[c] := false;
  end;
  return p;
end;

function only(o: cluster_t): presence_t;
var p: presence_t;
begin
  for c: cluster_t do
    p[c] := (c = o);
  end;
  return p;
end;

-- cluster helpers

function valid_copy(s: cache_t): boolean;
begin
  return s = CS_S | s = CS_E | s = CS_M;
end;

function exclusive_copy(s: cache_t): boolean;
begin
  return s = CS_E | s = CS_M;
end;

function any_refused(c: cluster_t): boolean;
begin
  return exists l: line_t do cluster[c][l].request != RQ_NONE & cluster[c][l].refused end;
end;

function retry_in_flight(c: cluster_t): boolean;
begin
  return exists l: line_t do
    exists k: completion_index_t do rsp_out_ch[c][l][k].kind = RO_RETRY end
  end;
end;

-- channel insertion

procedure send_snoop(c: cluster_t; l: line_t; kind: snp_kind_t; id: home_id_t; target: cluster_t);
var placed: boolean;
begin
  placed := false;
  for k: snoop_index_t do
    if !placed & snp_ch[c][l][k].kind = SN_NONE then
      snp_ch[c][l][k].kind := kind;
      snp_ch[c][l][k].id := id;
      if kind != SN_INV then
        snp_ch[c][l][k].target := target;
      end;
      placed := true;
    end;
  end;
  assert placed "snoop channel overflow";
end;

procedure send_invalidate(c: cluster_t; l: line_t; id: home_id_t);
var placed: boolean;
begin
  placed := false;
  for k: snoop_index_t do
    if !placed & snp_ch[c][l][k].kind = SN_NONE then
      snp_ch[c][l][k].kind := SN_INV;
      snp_ch[c][l][k].id := id;
      placed := true;
    end;
  end;
  assert placed "snoop channel overflow";
end;

procedure take_snoop(c: cluster_t; l: line_t; k: snoop_index_t);
begin
  for j: snoop_index_t do
    if j >= k & j < SNOOP_DEPTH - 1 then
      snp_ch[c][l][j] := snp_ch[c][l][j + 1];
    end;
  end;
  undefine snp_ch[c][l][SNOOP_DEPTH - 1];
  snp_ch[c][l][SNOOP_DEPTH - 1].kind := SN_NONE;
end;

procedure send_rsp_in(c: cluster_t; l: line_t; kind: rsp_in_kind_t; id: home_id_t);
var placed: boolean;
begin
  placed := false;
  for k: response_index_t do
    if !placed & rsp_in_ch[c][l][k].kind = RI_NONE then
      rsp_in_ch[c][l][k].kind := kind;
      rsp_in_ch[c][l][k].id := id;
      placed := true;
    end;
  end;
  assert placed "response channel overflow";
end;

procedure take_rsp_in(c: cluster_t; l: line_t; k: response_index_t);
begin
  for j: response_index_t do
    if j >= k & j < RESPONSE_DEPTH - 1 then
      rsp_in_ch[c][l][j] := rsp_in_ch[c][l][j + 1];
    end;
  end;
  undefine rsp_in_ch[c][l][RESPONSE_DEPTH - 1];
  rsp_in_ch[c][l][RESPONSE_DEPTH - 1].kind := RI_NONE;
end;

procedure send_dat_in(c: cluster_t; l: line_t; id: home_id_t; data: value_t);
var placed: boolean;
begin
  placed := false;
  for k: data_index_t do
    if !placed & !dat_in_ch[c][l][k].valid then
      dat_in_ch[c][l][k].valid := true;
      dat_in_ch[c][l][k].id := id;
      dat_in_ch[c][l][k].data := data;
      placed := true;
    end;
  end;
  assert placed "data channel overflow";
end;

procedure take_dat_in(c: cluster_t; l: line_t; k: data_index_t);
begin
  for j: data_index_t do
    if j >= k & j < DATA_DEPTH - 1 then
      dat_in_ch[c][l][j] := dat_in_ch[c][l][j + 1];
    end;
  end;
  undefine dat_in_ch[c][l][DATA_DEPTH - 1];
  dat_in_ch[c][l][DATA_DEPTH - 1].valid := false;
end;

procedure send_rsp_out(c: cluster_t; l: line_t; kind: rsp_out_kind_t; id: home_id_t; inv: home_id_t);
var placed: boolean;
begin
  placed := false;
  for k: completion_index_t do
    if !placed & rsp_out_ch[c][l][k].kind = RO_NONE then
      rsp_out_ch[c][l][k].kind := kind;
      if id.kind != HI_NONE then
        rsp_out_ch[c][l][k].id := id;
      end;
      if inv.kind != HI_NONE then
        rsp_out_ch[c][l][k].inv := inv;
      else
        rsp_out_ch[c][l][k].inv.kind := HI_NONE;
      end;
      placed := true;
    end;
  end;
  assert placed "response channel overflow";
end;

procedure take_rsp_out(c: cluster_t; l: line_t; k: completion_index_t);
begin
  for j: completion_index_t do
    if j >= k & j < COMPLETION_DEPTH - 1 then
      rsp_out_ch[c][l][j] := rsp_out_ch[c][l][j + 1];
    end;
  end;
  undefine rsp_out_ch[c][l][COMPLETION_DEPTH - 1];
  rsp_out_ch[c][l][COMPLETION_DEPTH - 1].kind := RO_NONE;
end;

procedure send_dat_out(c: cluster_t; l: line_t; kind: dat_out_kind_t; id: home_id_t; data: value_t);
begin
  assert dat_out_ch[c][l].kind = DO_NONE "data out channel overflow";
  dat_out_ch[c][l].kind := kind;
  if kind != DO_ATOMIC then
    dat_out_ch[c][l].id := id;
  end;
  dat_out_ch[c][l].data := data;
end;

-- admission

function shared_used(): count_t;
var used: count_t;
begin
  used := 0;
  for c: cluster_t do
    if busy_count[c] + earmark[c] > RESERVED then
      used := used + busy_count[c] + earmark[c] - RESERVED;
    end;
  end;
  return used;
end;

function own_reserved_free(c: cluster_t): boolean;
begin
  return busy_count[c] + earmark[c] < RESERVED;
end;

function waiting_credits(): wait_total_t;
var total: wait_total_t;
begin
  total := 0;
  for c: cluster_t do
    total := total + credit_wait[c];
  end;
  return total;
end;

-- a requester with unanswered retries or an unspent credit is refused
function admissible(c: cluster_t): boolean;
begin
  return credit_wait[c] = 0 & earmark[c] = 0 &
         (own_reserved_free(c) | (shared_used() < SHARED & waiting_credits() = 0));
end;

function creditable(c: cluster_t): boolean;
begin
  return own_reserved_free(c) | shared_used() < SHARED;
end;

-- directory and chains

function entry_holds(l: line_t): boolean;
begin
  return filter.valid & filter.line = l;
end;

function chain_length(l: line_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: chain_index_t do
    if chain[l][i].kind != CH_NONE then
      n := n + 1;
    end;
  end;
  return n;
end;

function head_is_tracker(l: line_t): boolean;
begin
  return chain[l][0].kind = CH_TRACKER;
end;

function active_tracker_on(l: line_t): boolean;
begin
  return chain[l][0].kind = CH_TRACKER & trackers[chain[l][0].tracker].phase = TP_ACTIVE;
end;

-- outstanding invalidate to c on l, by the active transaction or the slot
function invalidate_outstanding(c: cluster_t; l: line_t): boolean;
begin
  if active_tracker_on(l) then
    return trackers[chain[l][0].tracker].inv_pend[c];
  end;
  if chain[l][0].kind = CH_SLOT then
    return slot.inv_pend[c];
  end;
  return false;
end;

-- a voluntary writeback from c waiting in the chain of l
function waiting_writeback(c: cluster_t; l: line_t): boolean;
begin
  return exists i: chain_index_t do
    i > 0 & chain[l][i].kind = CH_TRACKER &
    trackers[chain[l][i].tracker].kind = RQ_WB &
    trackers[chain[l][i].tracker].owner = c &
    !trackers[chain[l][i].tracker].absorbed
  end;
end;

procedure absorb_writeback(c: cluster_t; l: line_t);
var done: boolean;
begin
  done := false;
  for i: chain_index_t do
    if !done & i > 0 & chain[l][i].kind = CH_TRACKER then
      if trackers[chain[l][i].tracker].kind = RQ_WB &
         trackers[chain[l][i].tracker].owner = c &
         !trackers[chain[l][i].tracker].absorbed then
        trackers[chain[l][i].tracker].absorbed := true;
        done := true;
      end;
    end;
  end;
end;

procedure pop_head(l: line_t);
begin
  for i: chain_index_t do
    if i < CHAIN_DEPTH - 1 then
      chain[l][i] := chain[l][i + 1];
    end;
  end;
  undefine chain[l][CHAIN_DEPTH - 1];
  chain[l][CHAIN_DEPTH - 1].kind := CH_NONE;
end;

procedure append_chain(l: line_t; t: tracker_t);
var placed: boolean;
begin
  placed := false;
  for i: chain_index_t do
    if !placed & chain[l][i].kind = CH_NONE then
      chain[l][i].kind := CH_TRACKER;
      chain[l][i].tracker := t;
      placed := true;
      if i = 0 then
        trackers[t].phase := TP_READY;
      else
        trackers[t].phase := TP_WAIT;
      end;
    end;
  end;
  assert placed "chain overflow";
end;

procedure insert_chain(l: line_t; position: chain_index_t);
begin
  assert chain[l][CHAIN_DEPTH - 1].kind = CH_NONE "chain overflow";
  for j: chain_index_t do
    if CHAIN_DEPTH - 1 - j > position then
      chain[l][CHAIN_DEPTH - 1 - j] := chain[l][CHAIN_DEPTH - 2 - j];
    end;
  end;
  undefine chain[l][position];
  chain[l][position].kind := CH_SLOT;
end;

-- the victim goes to the slot, which follows the transaction that has
-- looked the line up and precedes every waiter
procedure evict_to_slot(victim: line_t);
var position: chain_index_t;
begin
  assert !slot.valid "slot busy";
  slot.valid := true;
  slot.line := victim;
  slot.inv_todo := filter.presence;
  slot.inv_pend := no_presence();
  if filter.exclusive then
    slot.inv_data := filter.presence;
  else
    slot.inv_data := no_presence();
  end;
  slot.data_pend := no_presence();

  if SLOT_AT_HEAD then
    if active_tracker_on(victim) then
      position := 1;
    else
      position := 0;
    end;
  else
    if active_tracker_on(victim) then
      position := 1;
    else
      position := chain_length(victim);
    end;
  end;
  if position = 0 & chain[victim][0].kind = CH_TRACKER then
    cover "slot placed ahead of a released waiter" true; -- capacity
    trackers[chain[victim][0].tracker].phase := TP_WAIT;
  end;
  if position = 1 & chain_length(victim) > 1 then
    cover "slot placed between active transaction and waiters" true; -- capacity
  end;
  insert_chain(victim, position);
  slot.active := false;
end;

procedure free_tracker(t: tracker_t);
begin
  busy_count[trackers[t].owner] := busy_count[trackers[t].owner] - 1;
  undefine trackers[t];
  trackers[t].busy := false;
end;

procedure write_entry(l: line_t; exclusive: boolean; p: presence_t);
begin
  if none_set(p) then
    undefine filter;
    filter.valid := false;
  else
    filter.valid := true;
    filter.line := l;
    filter.exclusive := exclusive;
    filter.presence := p;
  end;
end;

-- startstate

startstate "reset"
begin
  for c: cluster_t do
    for l: line_t do
      undefine cluster[c][l];
      cluster[c][l].state := CS_I;
      cluster[c][l].request := RQ_NONE;
      for d: drop_index_t do
        cluster[c][l].drop[d].kind := HI_NONE;
      end;
      undefine req_ch[c][l];
      req_ch[c][l].kind := RQ_NONE;
      wb_ch[c][l] := false;
      for k: snoop_index_t do
        undefine snp_ch[c][l][k];
        snp_ch[c][l][k].kind := SN_NONE;
      end;
      for k: response_index_t do
        undefine rsp_in_ch[c][l][k];
        rsp_in_ch[c][l][k].kind := RI_NONE;
      end;
      for k: completion_index_t do
        undefine rsp_out_ch[c][l][k];
        rsp_out_ch[c][l][k].kind := RO_NONE;
      end;
      for k: data_index_t do
        undefine dat_in_ch[c][l][k];
        dat_in_ch[c][l][k].valid := false;
      end;
      undefine dat_out_ch[c][l];
      dat_out_ch[c][l].kind := DO_NONE;
      undefine fwd_data_ch[c][l];
      fwd_data_ch[c][l].kind := FD_NONE;
    end;
    pending_retries[c] := 0;
    credits[c] := 0;
    credit_return_ch[c] := 0;
    credit_grant_ch[c] := 0;
    busy_count[c] := 0;
    earmark[c] := 0;
    credit_wait[c] := 0;
  end;

  undefine filter;
  filter.valid := false;
  for t: tracker_t do
    undefine trackers[t];
    trackers[t].busy := false;
  end;
  undefine slot;
  slot.valid := false;
  for l: line_t do
    for i: chain_index_t do
      undefine chain[l][i];
      chain[l][i].kind := CH_NONE;
    end;
    memory[l] := 0;
    latest[l] := 0;
  end;
  issued := 0;
end;

-- clusters

ruleset c: cluster_t; l: line_t do

  ruleset kind: request_t do
    rule "cluster sends request"
      kind != RQ_NONE &
      issued < REQUEST_BUDGET &
      cluster[c][l].request = RQ_NONE &
      cluster[c][l].state != CS_W &
      req_ch[c][l].kind = RQ_NONE &
      ((pending_retries[c] = 0 & credits[c] = 0) | (credits[c] > 0 & !any_refused(c))) &
      ((kind = RQ_RS & cluster[c][l].state = CS_I) |
       (kind = RQ_RX & cluster[c][l].state = CS_I) |
       (kind = RQ_UP & ISSUE_UPGRADE & cluster[c][l].state = CS_S) |
       (kind = RQ_CE & ISSUE_CLEAN_EVICT & (cluster[c][l].state = CS_S | cluster[c][l].state = CS_E)) |
       (kind = RQ_AT & ISSUE_ATOMIC) |
       (kind = RQ_WB & cluster[c][l].state = CS_M))
    ==>
    begin
      if kind = RQ_CE then
        cluster[c][l].state := CS_I;
        undefine cluster[c][l].data;
      elsif kind = RQ_WB then
        cluster[c][l].state := CS_W;
        cluster[c][l].inv_seen := no_id();
      end;
      issued := issued + 1;
      cluster[c][l].request := kind;
      cluster[c][l].refused := false;
      req_ch[c][l].kind := kind;
      req_ch[c][l].credited := (credits[c] > 0);
      if credits[c] > 0 then
        credits[c] := credits[c] - 1;
      end;
    end;
  end;

  rule "cluster re-sends retried request with its credit"
    cluster[c][l].request != RQ_NONE &
    cluster[c][l].refused &
    credits[c] > 0 &
    req_ch[c][l].kind = RQ_NONE
  ==>
  begin
    cluster[c][l].refused := false;
    req_ch[c][l].kind := cluster[c][l].request;
    req_ch[c][l].credited := true;
    credits[c] := credits[c] - 1;
  end;

  rule "cluster drops clean copy"
    cluster[c][l].request = RQ_NONE &
    (cluster[c][l].state = CS_S | cluster[c][l].state = CS_E)
  ==>
  begin
    cluster[c][l].state := CS_I;
    undefine cluster[c][l].data;
  end;

  rule "cluster stores"
    cluster[c][l].request = RQ_NONE &
    exclusive_copy(cluster[c][l].state) &
    cluster[c][l].data = memory[l]
  ==>
  begin
    cluster[c][l].state := CS_M;
    cluster[c][l].data := (cluster[c][l].data + 1) % VALUE_COUNT;
    latest[l] := cluster[c][l].data;
  end;

  ruleset k: snoop_index_t do
    rule "cluster takes snoop"
      snp_ch[c][l][k].kind != SN_NONE &
      (ANSWER_AT_ONCE | cluster[c][l].request = RQ_NONE | cluster[c][l].request = RQ_WB)
    ==>
    var msg: snp_msg_t;
        dropped: boolean;
    begin
      msg := snp_ch[c][l][k];
      take_snoop(c, l, k);
      alias cl: cluster[c][l] do

      dropped := false;
      if msg.kind = SN_INV then
        for d: drop_index_t do
          if !dropped & same_id(cl.drop[d], msg.id) then
            undefine cl.drop[d];
            cl.drop[d].kind := HI_NONE;
            dropped := true;
            cover "invalidate dropped after its writeback pull" true; -- coherence capacity
          end;
        end;
      end;

      if dropped then
        -- nothing to answer
      elsif msg.kind = SN_INV then
        switch cl.state
        case CS_S, CS_E:
          cl.state := CS_I;
          undefine cl.data;
          send_rsp_in(c, l, RI_INVACK, msg.id);
          if cl.request = RQ_UP then
            cover "upgrade requester invalidated" true; -- coherence
          end;
        case CS_M:
          cl.state := CS_W;
          cl.inv_seen := msg.id;
          assert !wb_ch[c][l] "second forced writeback";
          wb_ch[c][l] := true;
          if cl.request = RQ_AT then
            cover "atomic requester in M answers with writeback" true; -- coherence capacity
          end;
        case CS_W:
          assert cl.inv_seen.kind = HI_NONE "second invalidate while writeback unpulled";
          cl.inv_seen := msg.id;
          if cl.request = RQ_WB & cl.refused & REFUSED_WB_RESEND then
            cover "refused writeback re-sent on invalidate" true; -- capacity
            cl.refused := false;
            wb_ch[c][l] := true;
          end;
        case CS_I:
          send_rsp_in(c, l, RI_INVACK, msg.id);
        end;
      else
        assert cl.state != CS_S "forward to a sharer";
        assert fwd_data_ch[msg.target][l].kind = FD_NONE "forwarded data channel overflow";
        if cl.state = CS_I then
          send_rsp_in(c, l, RI_FWD_MISS, msg.id);
        else
          fwd_data_ch[msg.target][l].id := msg.id;
          fwd_data_ch[msg.target][l].data := cl.data;
          if msg.kind = SN_FWDS then
            fwd_data_ch[msg.target][l].kind := FD_S;
          else
            fwd_data_ch[msg.target][l].kind := FD_X;
          end;
          if cl.state = CS_E then
            send_rsp_in(c, l, RI_FWD_CLEAN, msg.id);
          else
            send_rsp_in(c, l, RI_FWD_DIRTY, msg.id);
            if msg.kind = SN_FWDS then
              send_dat_in(c, l, msg.id, cl.data);
            end;
          end;
          if cl.state = CS_W then
            cover "forward answered from unpulled writeback" true; -- coherence capacity
          elsif msg.kind = SN_FWDS then
            cl.state := CS_S;
          else
            cl.state := CS_I;
            undefine cl.data;
          end;
        end;
      end;
      end;
    end;

  end;

  ruleset k: completion_index_t do
    rule "cluster takes response"
      rsp_out_ch[c][l][k].kind != RO_NONE
    ==>
    var msg: rsp_out_msg_t;
        placed: boolean;
    begin
      msg := rsp_out_ch[c][l][k];
      take_rsp_out(c, l, k);
      alias cl: cluster[c][l] do
      switch msg.kind
      case RO_RETRY:
        assert cl.request != RQ_NONE & !cl.refused "unexpected retry";
        pending_retries[c] := pending_retries[c] + 1;
        if cl.request = RQ_WB & cl.inv_seen.kind != HI_NONE & REFUSED_WB_RESEND then
          cover "writeback refused after its invalidate, re-sent" true; -- capacity
          wb_ch[c][l] := true;
        else
          cl.refused := true;
        end;
      case RO_GRANTM:
        assert cl.request = RQ_UP "unexpected GrantM";
        assert cl.state = CS_S "GrantM without a copy";
        cl.state := CS_M;
        cl.request := RQ_NONE;
        send_rsp_in(c, l, RI_COMPACK, msg.id);
      case RO_NACK:
        assert cl.request = RQ_UP "unexpected Nack";
        assert cl.state = CS_I "Nack while holding a copy";
        cover "upgrade nacked" true; -- coherence
        cl.request := RQ_NONE;
      case RO_COMP:
        assert cl.request = RQ_CE "unexpected Comp";
        cl.request := RQ_NONE;
      case RO_WBPULL:
        assert cl.state = CS_W "WbPull without writeback";
        assert !(cl.request = RQ_WB & cl.refused) "WbPull for refused writeback";
        send_dat_in(c, l, msg.id, cl.data);
        if msg.inv.kind != HI_NONE then
          if cl.inv_seen.kind != HI_NONE then
            assert same_id(cl.inv_seen, msg.inv) "WbPull names another invalidate";
          elsif INV_NAMED then
            placed := false;
            for d: drop_index_t do
              if !placed & cl.drop[d].kind = HI_NONE then
                cl.drop[d] := msg.inv;
                placed := true;
              end;
            end;
            assert placed "drop list overflow";
            cover "WbPull overtakes its invalidate" true; -- coherence capacity
          end;
        elsif INV_NAMED then
          assert cl.inv_seen.kind = HI_NONE "invalidate left unanswered";
        end;
        cl.state := CS_I;
        undefine cl.data;
        undefine cl.inv_seen;
        if cl.request = RQ_WB then
          cl.request := RQ_NONE;
          undefine cl.refused;
        end;
      end;
      end;
    end;
  end;

  rule "cluster takes data"
    dat_out_ch[c][l].kind != DO_NONE
  ==>
  var msg: dat_out_msg_t;
  begin
    msg := dat_out_ch[c][l];
    undefine dat_out_ch[c][l];
    dat_out_ch[c][l].kind := DO_NONE;
    alias cl: cluster[c][l] do
    switch msg.kind
    case DO_DATAS:
      assert cl.request = RQ_RS & cl.state = CS_I "unexpected DataS";
      cl.state := CS_S;
      cl.data := msg.data;
      send_rsp_in(c, l, RI_COMPACK, msg.id);
    case DO_DATAE:
      assert (cl.request = RQ_RS | cl.request = RQ_RX) & cl.state = CS_I "unexpected DataE";
      if cl.request = RQ_RX & EXCLUSIVE_IN_M then
        cl.state := CS_M;
      else
        cl.state := CS_E;
      end;
      cl.data := msg.data;
      send_rsp_in(c, l, RI_COMPACK, msg.id);
    case DO_ATOMIC:
      assert cl.request = RQ_AT "unexpected AtomicData";
      assert cl.state = CS_I "AtomicData while holding a copy";
    end;
    cl.request := RQ_NONE;
    undefine cl.refused;
    end;
  end;

  rule "cluster takes forwarded data"
    fwd_data_ch[c][l].kind != FD_NONE
  ==>
  var msg: fwd_data_msg_t;
  begin
    msg := fwd_data_ch[c][l];
    undefine fwd_data_ch[c][l];
    fwd_data_ch[c][l].kind := FD_NONE;
    alias cl: cluster[c][l] do
    assert cl.state = CS_I "forwarded data while holding a copy";
    if msg.kind = FD_S then
      assert cl.request = RQ_RS "unexpected forwarded shared data";
      cl.state := CS_S;
    else
      assert cl.request = RQ_RX "unexpected forwarded exclusive data";
      if EXCLUSIVE_IN_M then
        cl.state := CS_M;
      else
        cl.state := CS_E;
      end;
      cover "exclusive data forwarded by owner" true; -- coherence capacity
    end;
    cl.data := msg.data;
    cl.request := RQ_NONE;
    undefine cl.refused;
    send_rsp_in(c, l, RI_COMPACK, msg.id);
    end;
  end;
end;

ruleset c: cluster_t do
  rule "cluster returns unused credit"
    credits[c] > 0 & !any_refused(c)
  ==>
  begin
    credits[c] := credits[c] - 1;
    credit_return_ch[c] := credit_return_ch[c] + 1;
  end;

  rule "cluster takes credit grant"
    credit_grant_ch[c] > 0 &
    (!RETRY_BEFORE_CREDIT | !retry_in_flight(c))
  ==>
  begin
    credit_grant_ch[c] := credit_grant_ch[c] - 1;
    assert pending_retries[c] > 0 "credit grant without retry";
    pending_retries[c] := pending_retries[c] - 1;
    credits[c] := credits[c] + 1;
  end;
end;

-- home: snoop dispatch, grant and retirement

procedure dispatch_tracker(t: tracker_t);
var l: line_t;
    o: cluster_t;
begin
  alias tr: trackers[t] do
  l := tr.line;
  for c: cluster_t do
    if tr.inv_todo[c] then
      tr.inv_todo[c] := false;
      if WB_STAND_IN & waiting_writeback(c, l) then
        cover "waiting writeback stands in for invalidate" true; -- coherence
        absorb_writeback(c, l);
        if tr.inv_data[c] then
          tr.data_pend[c] := true;
          send_rsp_out(c, l, RO_WBPULL, tracker_id(t), no_id());
        else
          send_rsp_out(c, l, RO_WBPULL, discard_id(), no_id());
        end;
      else
        tr.inv_pend[c] := true;
        send_invalidate(c, l, tracker_id(t));
      end;
    end;
  end;

  if tr.forward != FW_NONE & tr.forward_state = FS_TODO then
    o := tr.forward_owner;
    if WB_STAND_IN & waiting_writeback(o, l) then
      cover "waiting writeback stands in for forward" true; -- coherence capacity
      absorb_writeback(o, l);
      tr.data_pend[o] := true;
      tr.forward_state := FS_DONE;
      if tr.forward = FW_S then
        tr.grant := GR_DATAS;
      else
        tr.grant := GR_DATAE;
      end;
      send_rsp_out(o, l, RO_WBPULL, tracker_id(t), no_id());
    else
      tr.forward_state := FS_PEND;
      if tr.forward = FW_S then
        send_snoop(o, l, SN_FWDS, tracker_id(t), tr.owner);
      else
        send_snoop(o, l, SN_FWDX, tracker_id(t), tr.owner);
      end;
    end;
  end;
  end;
end;

procedure dispatch_slot();
var l: line_t;
begin
  l := slot.line;
  for c: cluster_t do
    if slot.inv_todo[c] then
      slot.inv_todo[c] := false;
      if WB_STAND_IN & waiting_writeback(c, l) then
        cover "waiting writeback stands in for back-invalidation" true; -- capacity
        absorb_writeback(c, l);
        if slot.inv_data[c] then
          slot.data_pend[c] := true;
          send_rsp_out(c, l, RO_WBPULL, slot_id(), no_id());
        else
          send_rsp_out(c, l, RO_WBPULL, discard_id(), no_id());
        end;
      else
        slot.inv_pend[c] := true;
        send_invalidate(c, l, slot_id());
      end;
    end;
  end;
end;

function acknowledged(t: tracker_t): boolean;
begin
  return none_set(trackers[t].inv_todo) & none_set(trackers[t].inv_pend) &
         none_set(trackers[t].data_pend) &
         (trackers[t].forward = FW_NONE | trackers[t].forward_state = FS_DONE);
end;

function retire_ready(t: tracker_t): boolean;
begin
  return acknowledged(t) &
         (trackers[t].grant = GR_NONE | trackers[t].grant_sent) &
         !trackers[t].compack;
end;

function slot_done(): boolean;
begin
  return none_set(slot.inv_todo) & none_set(slot.inv_pend) & none_set(slot.data_pend);
end;

-- no grant leaves before every acknowledgment of its transaction is in
procedure try_grant(t: tracker_t);
var r: cluster_t;
    l: line_t;
    old: value_t;
begin
  alias tr: trackers[t] do
  if tr.busy & tr.phase = TP_ACTIVE & tr.grant != GR_NONE & !tr.grant_sent & acknowledged(t) then
    r := tr.owner;
    l := tr.line;
    assert tr.data_valid "grant without data";
    tr.grant_sent := true;
    switch tr.grant
    case GR_DATAS:
      send_dat_out(r, l, DO_DATAS, tracker_id(t), tr.data);
    case GR_DATAE:
      send_dat_out(r, l, DO_DATAE, tracker_id(t), tr.data);
    case GR_GRANTM:
      send_rsp_out(r, l, RO_GRANTM, tracker_id(t), no_id());
    case GR_ATOMIC:
      old := tr.data;
      assert old = latest[l] "atomic reads a stale line";
      memory[l] := (old + 1) % VALUE_COUNT;
      latest[l] := memory[l];
      send_dat_out(r, l, DO_ATOMIC, tracker_id(t), old);
    end;
  end;
  end;
end;

-- retire finished heads and release the next entry of the chain
procedure settle_chain(l: line_t);
var done: boolean;
    t: tracker_t;
begin
  done := false;
  for i: chain_index_t do
    if !done then
      if chain[l][0].kind = CH_SLOT then
        if !slot.active then
          slot.active := true;
          dispatch_slot();
        end;
        if slot_done() then
          undefine slot;
          slot.valid := false;
          pop_head(l);
        else
          done := true;
        end;
      elsif chain[l][0].kind = CH_TRACKER then
        t := chain[l][0].tracker;
        if trackers[t].phase = TP_WAIT then
          trackers[t].phase := TP_READY;
        end;
        if trackers[t].phase = TP_READY & trackers[t].absorbed then
          free_tracker(t);
          pop_head(l);
        elsif trackers[t].phase = TP_ACTIVE & retire_ready(t) then
          free_tracker(t);
          pop_head(l);
        else
          done := true;
        end;
      else
        done := true;
      end;
    end;
  end;
end;

-- home: ingress

procedure forced_writeback(c: cluster_t; l: line_t);
var id: home_id_t;
    data_id: home_id_t;
    t: tracker_t;
begin
  if active_tracker_on(l) & trackers[chain[l][0].tracker].inv_pend[c] then
    t := chain[l][0].tracker;
    id := tracker_id(t);
    trackers[t].inv_pend[c] := false;
    if trackers[t].inv_data[c] then
      trackers[t].data_pend[c] := true;
      data_id := id;
    else
      data_id := discard_id();
    end;
  else
    id := slot_id();
    slot.inv_pend[c] := false;
    if slot.inv_data[c] then
      slot.data_pend[c] := true;
      data_id := id;
    else
      data_id := discard_id();
    end;
  end;
  if INV_NAMED then
    send_rsp_out(c, l, RO_WBPULL, data_id, id);
  else
    send_rsp_out(c, l, RO_WBPULL, data_id, no_id());
  end;
  if id.kind = HI_TRACKER then
    try_grant(id.tracker);
  end;
  settle_chain(l);
end;

ruleset c: cluster_t; l: line_t do

  rule "home takes answering writeback"
    wb_ch[c][l]
  ==>
  begin
    assert invalidate_outstanding(c, l) "writeback on the answer path finds no invalidate";
    wb_ch[c][l] := false;
    forced_writeback(c, l);
  end;

  rule "home takes forced writeback request"
    req_ch[c][l].kind = RQ_WB & invalidate_outstanding(c, l)
  ==>
  begin
    if req_ch[c][l].credited then
      cover "credited writeback classified forced" true; -- capacity
      assert earmark[c] > 0 "credited request without credit";
      earmark[c] := earmark[c] - 1;
    end;
    undefine req_ch[c][l];
    req_ch[c][l].kind := RQ_NONE;
    forced_writeback(c, l);
  end;

  rule "home accepts request"
    req_ch[c][l].kind != RQ_NONE &
    !(req_ch[c][l].kind = RQ_WB & invalidate_outstanding(c, l)) &
    (req_ch[c][l].credited | admissible(c))
  ==>
  var t: tracker_t;
      found: boolean;
  begin
    found := false;
    for i: tracker_t do
      if !found & !trackers[i].busy then
        t := i;
        found := true;
      end;
    end;
    assert found "no free tracker";
    if req_ch[c][l].credited then
      assert earmark[c] > 0 "credited request without credit";
      earmark[c] := earmark[c] - 1;
    end;
    busy_count[c] := busy_count[c] + 1;
    trackers[t].busy := true;
    trackers[t].owner := c;
    trackers[t].line := l;
    trackers[t].kind := req_ch[c][l].kind;
    trackers[t].absorbed := false;
    append_chain(l, t);
    undefine req_ch[c][l];
    req_ch[c][l].kind := RQ_NONE;
  end;

  rule "home refuses request"
    req_ch[c][l].kind != RQ_NONE &
    !req_ch[c][l].credited &
    !(req_ch[c][l].kind = RQ_WB & invalidate_outstanding(c, l)) &
    (VT_REFUSAL | !admissible(c))
  ==>
  begin
    undefine req_ch[c][l];
    req_ch[c][l].kind := RQ_NONE;
    credit_wait[c] := credit_wait[c] + 1;
    send_rsp_out(c, l, RO_RETRY, no_id(), no_id());
  end;
end;

ruleset c: cluster_t do
  rule "home grants credit"
    credit_wait[c] > 0 & creditable(c)
  ==>
  begin
    credit_wait[c] := credit_wait[c] - 1;
    earmark[c] := earmark[c] + 1;
    credit_grant_ch[c] := credit_grant_ch[c] + 1;
  end;

  rule "home takes credit return"
    credit_return_ch[c] > 0
  ==>
  begin
    credit_return_ch[c] := credit_return_ch[c] - 1;
    assert earmark[c] > 0 "credit return without credit";
    earmark[c] := earmark[c] - 1;
    cover "unused credit returned" true; -- capacity
  end;
end;

-- home: lookup

function needs_allocation(t: tracker_t): boolean;
begin
  return (trackers[t].kind = RQ_RS | trackers[t].kind = RQ_RX) &
         !entry_holds(trackers[t].line);
end;

ruleset l: line_t do
  rule "home looks up"
    head_is_tracker(l) &
    trackers[chain[l][0].tracker].phase = TP_READY &
    !(needs_allocation(chain[l][0].tracker) & filter.valid & slot.valid)
  ==>
  var t: tracker_t;
      r: cluster_t;
      hit: boolean;
      exclusive: boolean;
      p: presence_t;
      others: presence_t;
      victim: line_t;
      evicted: boolean;
  begin
    t := chain[l][0].tracker;
    r := trackers[t].owner;
    evicted := false;
    alias tr: trackers[t] do

    hit := entry_holds(l);
    if hit then
      exclusive := filter.exclusive;
      p := filter.presence;
    else
      exclusive := false;
      p := no_presence();
    end;
    others := p;
    others[r] := false;

    tr.phase := TP_ACTIVE;
    tr.inv_todo := no_presence();
    tr.inv_pend := no_presence();
    tr.inv_data := no_presence();
    tr.data_pend := no_presence();
    tr.forward := FW_NONE;
    tr.copy_early := false;
    tr.grant := GR_NONE;
    tr.grant_sent := false;
    tr.data_valid := false;
    tr.compack := false;

    switch tr.kind
    case RQ_RS, RQ_RX:
      tr.compack := true;
      if hit & exclusive & !p[r] then
        for o: cluster_t do
          if p[o] then
            tr.forward_owner := o;
          end;
        end;
        tr.forward_state := FS_TODO;
        if tr.kind = RQ_RS then
          tr.forward := FW_S;
          p[r] := true;
          write_entry(l, false, p);
        else
          tr.forward := FW_X;
          write_entry(l, true, only(r));
        end;
      else
        if !hit & filter.valid then
          victim := filter.line;
          evict_to_slot(victim);
          evicted := true;
        end;
        tr.data := memory[l];
        tr.data_valid := true;
        if tr.kind = RQ_RS & hit & !exclusive & !none_set(others) then
          tr.grant := GR_DATAS;
          p[r] := true;
          write_entry(l, false, p);
        else
          tr.grant := GR_DATAE;
          if tr.kind = RQ_RX then
            tr.inv_todo := others;
            if !none_set(others) then
              cover "ReadExclusive invalidates sharers" true; -- coherence capacity
            end;
          end;
          write_entry(l, true, only(r));
        end;
      end;
    case RQ_UP:
      if hit & p[r] then
        tr.compack := true;
        tr.grant := GR_GRANTM;
        tr.data_valid := true;
        tr.data := memory[l];
        tr.inv_todo := others;
        write_entry(l, true, only(r));
      else
        send_rsp_out(r, l, RO_NACK, no_id(), no_id());
      end;
    case RQ_WB:
      if hit & exclusive & p[r] then
        tr.data_pend[r] := true;
        send_rsp_out(r, l, RO_WBPULL, tracker_id(t), no_id());
        write_entry(l, false, no_presence());
      else
        cover "stale writeback" true; -- coherence capacity
        send_rsp_out(r, l, RO_WBPULL, discard_id(), no_id());
        if hit then
          write_entry(l, exclusive, others);
        end;
      end;
    case RQ_CE:
      send_rsp_out(r, l, RO_COMP, no_id(), no_id());
      if hit then
        write_entry(l, exclusive, others);
      end;
    case RQ_AT:
      tr.grant := GR_ATOMIC;
      tr.data := memory[l];
      tr.data_valid := true;
      if hit then
        tr.inv_todo := p;
        if exclusive then
          tr.inv_data := p;
        end;
        if p[r] then
          cover "atomic invalidates its own requester" true; -- coherence capacity
        end;
        write_entry(l, false, no_presence());
      end;
    end;

    if tr.forward = FW_NONE then
      undefine tr.forward_owner;
      undefine tr.forward_state;
    end;
    if !tr.data_valid then
      undefine tr.data;
    end;
    end;

    dispatch_tracker(t);
    try_grant(t);
    settle_chain(l);
    if evicted then
      settle_chain(victim);
    end;
  end;
end;

-- home: responses and data

ruleset c: cluster_t; l: line_t; k: response_index_t do
  rule "home takes response"
    rsp_in_ch[c][l][k].kind != RI_NONE
  ==>
  var msg: rsp_in_msg_t;
      t: tracker_t;
  begin
    msg := rsp_in_ch[c][l][k];
    take_rsp_in(c, l, k);
    assert msg.id.kind = HI_TRACKER | msg.id.kind = HI_SLOT "response with bad id";
    if msg.id.kind = HI_SLOT then
      assert slot.valid & msg.kind = RI_INVACK & slot.inv_pend[c] "unexpected response to slot";
      slot.inv_pend[c] := false;
      settle_chain(slot.line);
    else
      t := msg.id.tracker;
      alias tr: trackers[t] do
      assert tr.busy & tr.phase = TP_ACTIVE "response to idle tracker";
      switch msg.kind
      case RI_INVACK:
        assert tr.inv_pend[c] "unexpected InvAck";
        tr.inv_pend[c] := false;
      case RI_COMPACK:
        assert tr.compack & tr.owner = c "unexpected CompAck";
        tr.compack := false;
      case RI_FWD_CLEAN, RI_FWD_DIRTY, RI_FWD_MISS:
        assert tr.forward != FW_NONE & tr.forward_owner = c & tr.forward_state = FS_PEND
          "unexpected FwdAck";
        if msg.kind = RI_FWD_MISS then
          tr.data := memory[tr.line];
          tr.data_valid := true;
          if tr.forward = FW_S then
            tr.grant := GR_DATAS;
          else
            tr.grant := GR_DATAE;
          end;
          tr.forward_state := FS_DONE;
        elsif msg.kind = RI_FWD_DIRTY & tr.forward = FW_S & !tr.copy_early then
          tr.forward_state := FS_COPY;
        else
          tr.forward_state := FS_DONE;
        end;
      end;
      try_grant(t);
      settle_chain(tr.line);
      end;
    end;
  end;

end;

ruleset c: cluster_t; l: line_t; k: data_index_t do
  rule "home takes data"
    dat_in_ch[c][l][k].valid
  ==>
  var msg: dat_in_msg_t;
      t: tracker_t;
  begin
    msg := dat_in_ch[c][l][k];
    take_dat_in(c, l, k);
    if msg.id.kind = HI_SLOT then
      assert slot.valid & slot.data_pend[c] "unexpected data to slot";
      slot.data_pend[c] := false;
      memory[slot.line] := msg.data;
      settle_chain(slot.line);
    elsif msg.id.kind = HI_TRACKER then
      t := msg.id.tracker;
      alias tr: trackers[t] do
      assert tr.busy & tr.phase = TP_ACTIVE "data to idle tracker";
      if tr.data_pend[c] then
        tr.data_pend[c] := false;
        tr.data := msg.data;
        tr.data_valid := true;
        if tr.kind = RQ_RS | tr.kind = RQ_WB then
          memory[tr.line] := msg.data;
        end;
      elsif tr.forward = FW_S & tr.forward_owner = c & tr.forward_state = FS_PEND & !tr.copy_early then
        tr.copy_early := true;
        memory[tr.line] := msg.data;
      elsif tr.forward = FW_S & tr.forward_owner = c & tr.forward_state = FS_COPY then
        tr.forward_state := FS_DONE;
        memory[tr.line] := msg.data;
      else
        error "unexpected data";
      end;
      try_grant(t);
      settle_chain(tr.line);
      end;
    else
      assert msg.id.kind = HI_DISCARD "data with bad id";
    end;
  end;
end;

-- properties

invariant "single writer or many readers"
  forall l: line_t do
    forall a: cluster_t do
      forall b: cluster_t do
        a = b | !exclusive_copy(cluster[a][l].state) | !valid_copy(cluster[b][l].state)
      end
    end
  end;

invariant "every copy holds the newest store"
  forall l: line_t do
    forall c: cluster_t do
      !valid_copy(cluster[c][l].state) | cluster[c][l].data = latest[l]
    end
  end;

function recorded(c: cluster_t; l: line_t): boolean;
var t: tracker_t;
begin
  if entry_holds(l) & filter.presence[c] then
    return true;
  end;
  if slot.valid & slot.line = l & (slot.inv_todo[c] | slot.inv_pend[c]) then
    return true;
  end;
  if active_tracker_on(l) then
    t := chain[l][0].tracker;
    if trackers[t].inv_todo[c] | trackers[t].inv_pend[c] then
      return true;
    end;
    if trackers[t].forward != FW_NONE & trackers[t].forward_owner = c &
       (trackers[t].forward_state = FS_TODO | trackers[t].forward_state = FS_PEND) then
      return true;
    end;
  end;
  return false;
end;

invariant "every cached copy is recorded"
  forall l: line_t do
    forall c: cluster_t do
      !valid_copy(cluster[c][l].state) | recorded(c, l)
    end
  end;

function trackers_held(c: cluster_t): count_t;
var n: count_t;
begin
  n := 0;
  for t: tracker_t do
    if trackers[t].busy & trackers[t].owner = c then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "tracker accounting"
  (forall c: cluster_t do busy_count[c] = trackers_held(c) end) &
  shared_used() <= SHARED;

invariant "at most one active transaction per line"
  forall l: line_t do
    forall i: chain_index_t do
      i = 0 | chain[l][i].kind != CH_TRACKER | trackers[chain[l][i].tracker].phase = TP_WAIT
    end
  end;

function quiescent(): boolean;
begin
  return forall c: cluster_t do
    forall l: line_t do
      cluster[c][l].request = RQ_NONE
    end
  end;
end;

-- an idle system may stay idle, so only a stuck request is a deadlock
rule "idle"
  quiescent()
==>
begin
end;

liveness "every request completes" quiescent();
