`ifndef SYNTHESIS

module mhn_snoop_chk
  import mhn_pkg::*;
  import mhn_snoop_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // the ports mirror the unit and not every bit is checked
    input logic clk,
    input logic rst_n,
    input logic trk_snp_req_valid,
    input snoop_req_t trk_snp_req,
    input logic snp_trk_req_ready,
    input logic bi_snp_req_valid,
    input snoop_req_t bi_snp_req,
    input logic snp_bi_req_ready,
    input wb_pull_search_t snp_trk_pull,
    input logic trk_snp_pull_taken,
    input logic snp_valid,
    input logic snp_ready,
    input snp_msg_t snp_msg,
    input logic rsp_in_ready,
    input hid_event_t [1:0] snp_trk_compack,
    input inv_query_t ing_snp_forced_wb_i2,
    input logic snp_ing_inv_pending_i2,
    input ras_event_t [RSP_IN_LANES-1:0] snp_reg_ras,
    input logic accept_s0,
    input snoop_req_t request_s0,
    input logic s1_valid_q,
    input logic s2_valid_q,
    input snoop_commit_t commit_s2,
    input logic queue_push,
    input logic queue_in_ready,
    input logic acks_accept_valid,
    input logic [TXN_W-1:0] acks_accept_hid,
    input snoop_commit_t acks_commit,
    input inv_query_t acks_forced,
    input ack_entry_t [ACK_ENTRIES-1:0] entry_q,
    input logic [1:0] lane_ack,
    input ack_index_t [1:0] lane_index,
    input logic [1:0][CLUSTER_W-1:0] lane_src_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // the checks wait for a first reset, because state before it is random
  /* verilator lint_off SYNCASYNCNET */
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  logic [TXN_W-1:0] pull_hid_q;
  logic [CLUSTERS-1:0] pull_targets_q;
  ack_index_t accept_index;
  ack_index_t commit_index;
  ack_index_t forced_index;

  // the table is seen through the ack collector's own ports, so that every
  // property on it samples signals of one scope
  assign accept_index = ack_index(acks_accept_hid);
  assign commit_index = ack_index(acks_commit.hid);
  assign forced_index = ack_index(acks_forced.hid);

  // previous-cycle copies, kept here rather than taken with $past so that
  // every operand of a property is sampled at the same point
  always_ff @(posedge clk) begin
    pull_hid_q <= snp_trk_pull.owner_hid;
    pull_targets_q <= snp_trk_pull.targets;
  end

  /* verilator lint_off SYNCASYNCNET */

  // handshakes
  snp_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    snp_valid && !snp_ready |=> snp_valid && $stable(
      snp_msg
  ));

  trk_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    trk_snp_req_valid && !snp_trk_req_ready |=> trk_snp_req_valid && $stable(
      trk_snp_req
  ));

  bi_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    bi_snp_req_valid && !snp_bi_req_ready |=> bi_snp_req_valid && $stable(
      bi_snp_req
  ));

  one_request_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !(snp_trk_req_ready && trk_snp_req_valid && snp_bi_req_ready && bi_snp_req_valid));

  rsp_in_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rsp_in_ready);

  // snp messages
  snp_has_target :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) snp_valid |-> (snp_msg.targets != '0));

  forward_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    snp_valid && (snp_msg.opcode != SNP_INVALIDATE) |-> $onehot(
      snp_msg.targets
  ));

  snp_opcode_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    snp_valid |-> (snp_msg.opcode != snp_op_e'(2'd3)));

  snp_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_push |-> queue_in_ready);

  // the acknowledgment table keeps no owner and folds fwd_home into the kind
  owner_only_target :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    accept_s0 && request_s0.owner_valid |->
      ((request_s0.targets & ~(CLUSTERS'(1) << request_s0.owner)) == '0));

  fwd_home_shared_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    accept_s0 && request_s0.fwd_home && (request_s0.opcode != SNP_INVALIDATE) |->
      (request_s0.opcode == SNP_FWD_SHARED));

  // rule 5 search: one pull per snoop, answered before the commit
  pull_once_per_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) snp_trk_pull.valid == s1_valid_q);

  pull_follows_accept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) accept_s0 |=> snp_trk_pull.valid);

  commit_follows_pull :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    snp_trk_pull.valid && trk_snp_pull_taken |=> commit_s2.valid && (commit_s2.hid == pull_hid_q));

  pull_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    snp_trk_pull.valid && !trk_snp_pull_taken |=>
      snp_trk_pull.valid && (snp_trk_pull.owner_hid == pull_hid_q) && !commit_s2.valid);

  commit_within_targets :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    commit_s2.valid |-> ((commit_s2.pending & ~pull_targets_q) == '0));

  // a hid is snooped again only after its last snoop has been answered
  snoop_not_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    acks_accept_valid && accept_index.known |->
      !entry_q[accept_index.index].in_flight && (entry_q[accept_index.index].pending == '0));

  // a forced writeback answers an invalidate still pending
  forced_was_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ing_snp_forced_wb_i2.valid |-> ack_index(
      ing_snp_forced_wb_i2.hid
  ).known && snp_ing_inv_pending_i2);

  two_lanes_one_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !(lane_ack[0] && lane_ack[1] && (lane_index[0].index == lane_index[1].index) &&
      (lane_src_q[0] == lane_src_q[1])));

  lane_forced_one_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !(lane_ack[0] && acks_forced.valid && forced_index.known && (lane_index[0].index == forced_index.index) &&
      (lane_src_q[0] == acks_forced.cluster)) &&
    !(lane_ack[1] && acks_forced.valid && forced_index.known && (lane_index[1].index == forced_index.index) &&
      (lane_src_q[1] == acks_forced.cluster)));

  compack_for_tracker :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    snp_trk_compack[0].valid || snp_trk_compack[1].valid |->
      (!snp_trk_compack[0].valid || (32'(snp_trk_compack[0].hid) < TRACKERS)) &&
      (!snp_trk_compack[1].valid || (32'(snp_trk_compack[1].hid) < TRACKERS)));

  ras_protocol_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (!snp_reg_ras[0].valid || (snp_reg_ras[0].kind == RAS_PROTOCOL))
    && (!snp_reg_ras[1].valid || (snp_reg_ras[1].kind == RAS_PROTOCOL)));

  // pending bits are set only by the commit of a snoop, and none while the
  // search is still running
  for (genvar index = 0; index < ACK_ENTRIES; index++) begin : g_entry
    logic commit_hit;
    logic commit_hit_q;
    logic [CLUSTERS-1:0] pending_q;

    assign commit_hit = acks_commit.valid && commit_index.known &&
        (commit_index.index == ACK_INDEX_W'(index));

    always_ff @(posedge clk) begin
      commit_hit_q <= commit_hit;
      pending_q <= entry_q[index].pending;
    end

    pending_set_by_commit :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ((entry_q[index].pending & ~pending_q) != '0) |-> commit_hit_q);

    no_pending_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      entry_q[index].in_flight |-> (entry_q[index].pending == '0));

    forward_single_pending :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (entry_q[index].kind != ACK_INVALIDATE) |-> $onehot0(
        entry_q[index].pending
    ));
  end

  /* verilator lint_on SYNCASYNCNET */

  // cover points
  logic [1:0] cover_lane_fire;

  assign cover_lane_fire = {
    rsp_in_ready && mhn_snoop.rsp_in_msg[1].valid, rsp_in_ready && mhn_snoop.rsp_in_msg[0].valid
  };

  c_fwd_hit_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
    (cover_lane_fire[0] && mhn_snoop.rsp_in_msg[0].opcode == RSPI_FWD_ACK_CLEAN)
      || (cover_lane_fire[1] && mhn_snoop.rsp_in_msg[1].opcode == RSPI_FWD_ACK_CLEAN));
  c_fwd_hit_dirty :
  cover property (@(posedge clk) disable iff (!rst_n)
    (cover_lane_fire[0] && mhn_snoop.rsp_in_msg[0].opcode == RSPI_FWD_ACK_DIRTY)
      || (cover_lane_fire[1] && mhn_snoop.rsp_in_msg[1].opcode == RSPI_FWD_ACK_DIRTY));
  c_fwd_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
    (cover_lane_fire[0] && mhn_snoop.rsp_in_msg[0].opcode == RSPI_FWD_ACK_MISS)
      || (cover_lane_fire[1] && mhn_snoop.rsp_in_msg[1].opcode == RSPI_FWD_ACK_MISS));
  c_fwd_home :
  cover property (@(posedge clk) disable iff (!rst_n) snp_valid && snp_ready && snp_msg.fwd_home);
  c_snoop_two_acks :
  cover property (@(posedge clk) disable iff (!rst_n) lane_ack == 2'b11);

endmodule

bind mhn_snoop mhn_snoop_chk u_snoop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .trk_snp_req_valid(trk_snp_req_valid),
    .trk_snp_req(trk_snp_req),
    .snp_trk_req_ready(snp_trk_req_ready),
    .bi_snp_req_valid(bi_snp_req_valid),
    .bi_snp_req(bi_snp_req),
    .snp_bi_req_ready(snp_bi_req_ready),
    .snp_trk_pull(snp_trk_pull),
    .trk_snp_pull_taken(trk_snp_pull_taken),
    .snp_valid(snp_valid),
    .snp_ready(snp_ready),
    .snp_msg(snp_msg),
    .rsp_in_ready(rsp_in_ready),
    .snp_trk_compack(snp_trk_compack),
    .ing_snp_forced_wb_i2(ing_snp_forced_wb_i2),
    .snp_ing_inv_pending_i2(snp_ing_inv_pending_i2),
    .snp_reg_ras(snp_reg_ras),
    .accept_s0(accept_s0),
    .request_s0(request_s0),
    .s1_valid_q(s1_valid_q),
    .s2_valid_q(s2_valid_q),
    .commit_s2(commit_s2),
    .queue_push(queue_push),
    .queue_in_ready(queue_in_ready),
    .acks_accept_valid(u_acks.accept_valid),
    .acks_accept_hid(u_acks.accept_hid),
    .acks_commit(u_acks.commit),
    .acks_forced(u_acks.ing_snp_forced_wb_i2),
    .entry_q(u_acks.entry_q),
    .lane_ack(u_acks.lane_ack),
    .lane_index(u_acks.lane_index),
    .lane_src_q(u_acks.lane_src_q)
);

`endif
