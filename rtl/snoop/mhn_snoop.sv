module mhn_snoop
  import mhn_pkg::*;
  import mhn_snoop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // snoop requests
    input logic trk_snp_req_valid,
    input snoop_req_t trk_snp_req,
    output logic snp_trk_req_ready,
    input logic bi_snp_req_valid,
    input snoop_req_t bi_snp_req,
    output logic snp_bi_req_ready,

    // waiting writebacks
    output wb_pull_search_t snp_trk_pull,
    input logic trk_snp_pull_taken,
    input logic [CLUSTERS-1:0] trk_snp_pulled,

    // snp port
    output logic snp_valid,
    input logic snp_ready,
    output snp_msg_t snp_msg,

    // rsp in port
    output logic rsp_in_ready,
    input rsp_in_msg_t [1:0] rsp_in_msg,

    // acknowledgment status
    output ack_status_t [TRACKERS-1:0] snp_trk_status,
    output ack_status_t [BI_SLOTS-1:0] snp_bi_status,
    output hid_event_t [1:0] snp_trk_compack,
    output logic [1:0][CLUSTER_W-1:0] snp_trk_compack_src,
    input hid_event_t trk_snp_expect_data,
    input hid_event_t db_snp_dat_in,

    // writeback classification
    input inv_query_t ing_snp_inv_query_i2,
    output logic snp_ing_inv_pending_i2,
    output logic snp_ing_inv_data_i2,
    input inv_query_t ing_snp_forced_wb_i2,

    // trace and ras
    output trace_tap_t snp_trc_tap_snp,
    output trace_tap_t [1:0] snp_trc_tap_rsp_in,
    output ras_event_t [RSP_IN_LANES-1:0] snp_reg_ras
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(SNP_QUEUE_DEPTH + 1);

  logic [1:0] source_request;
  logic [1:0] source_grant;
  logic source_grant_index;
  logic source_grant_valid;
  logic queue_room;
  logic accept_s0;
  snoop_req_t request_s0;

  logic s1_valid_q;
  logic s1_hold;
  snoop_req_t s1_request_q;
  logic s2_valid_q;
  snoop_req_t s2_request_q;

  logic [CLUSTERS-1:0] send_targets_s2;
  snoop_commit_t commit_s2;
  snp_msg_t message_s2;
  logic queue_push;
  // queue_room already guarantees space, which the checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [QUEUE_COUNT_W:0] queue_claimed;

  logic snp_fire;
  logic [CLUSTER_W-1:0] first_target;
  trace_tap_t tap_snp_q;

  // request arbitration, one snoop per cycle
  // a request is taken only when the queue has room for it and for the two
  // snoops still in the search, because S2 never stalls
  assign source_request = {bi_snp_req_valid, trk_snp_req_valid};
  assign queue_claimed = (QUEUE_COUNT_W + 1)'(queue_count) + (QUEUE_COUNT_W + 1)'(s1_valid_q) +
      (QUEUE_COUNT_W + 1)'(s2_valid_q);
  assign queue_room = queue_claimed < (QUEUE_COUNT_W + 1)'(SNP_QUEUE_DEPTH);

  mhn_rr_arbiter #(
      .N(2)
  ) u_source_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (accept_s0),
      .grant      (source_grant),
      .grant_index(source_grant_index),
      .grant_valid(source_grant_valid)
  );

  // S1 holds while the tracker table's search port is taken by a slot
  // create or a snapshot, and S0 then takes nothing
  assign s1_hold = s1_valid_q && !trk_snp_pull_taken;
  assign accept_s0 = source_grant_valid && queue_room && !s1_hold;
  assign snp_trk_req_ready = queue_room && !s1_hold && source_grant[0];
  assign snp_bi_req_ready = queue_room && !s1_hold && source_grant[1];
  assign request_s0 = source_grant_index ? bi_snp_req : trk_snp_req;

  // search stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept_s0 || s1_hold;
      s2_valid_q <= s1_valid_q && trk_snp_pull_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_s0) begin
      s1_request_q <= request_s0;
    end
    if (s1_valid_q && trk_snp_pull_taken) begin
      s2_request_q <= s1_request_q;
    end
  end

  // rule 5 search of the chain, answered in the cycle after it is taken
  always_comb begin
    snp_trk_pull = '0;
    snp_trk_pull.valid = s1_valid_q;
    snp_trk_pull.owner_hid = s1_request_q.hid;
    snp_trk_pull.line_addr = s1_request_q.line_addr;
    snp_trk_pull.targets = s1_request_q.targets;
    snp_trk_pull.data_valid = s1_request_q.owner_valid;
    snp_trk_pull.data_cluster = s1_request_q.owner;
  end

  // pulled clusters are answered by their writebacks
  assign send_targets_s2 = s2_request_q.targets & ~trk_snp_pulled;

  always_comb begin
    commit_s2 = '0;
    commit_s2.valid = s2_valid_q;
    commit_s2.hid = s2_request_q.hid;
    commit_s2.line_addr = s2_request_q.line_addr;
    commit_s2.pending = send_targets_s2;
    case (s2_request_q.opcode)
      SNP_INVALIDATE: commit_s2.kind = ACK_INVALIDATE;
      SNP_FWD_EXCLUSIVE: commit_s2.kind = ACK_FWD_EXCLUSIVE;
      default: commit_s2.kind = s2_request_q.fwd_home ? ACK_FWD_HOME : ACK_FWD_SHARED;
    endcase
    commit_s2.owner_valid  = s2_request_q.owner_valid;
    commit_s2.data_pending = s2_request_q.owner_valid && trk_snp_pulled[s2_request_q.owner];
  end

  always_comb begin
    message_s2 = '0;
    message_s2.opcode = s2_request_q.opcode;
    message_s2.targets = send_targets_s2;
    message_s2.hid = s2_request_q.hid;
    message_s2.line_addr = s2_request_q.line_addr;
    if (s2_request_q.opcode != SNP_INVALIDATE) begin
      message_s2.fwd_home = s2_request_q.fwd_home;
      if (!s2_request_q.fwd_home) begin
        message_s2.fwd_cluster = s2_request_q.fwd_cluster;
        message_s2.fwd_txn_id  = s2_request_q.fwd_txn_id;
      end
    end
  end

  assign queue_push = s2_valid_q && (send_targets_s2 != '0);

  // snp port
  mhn_fifo #(
      .WIDTH($bits(snp_msg_t)),
      .DEPTH(SNP_QUEUE_DEPTH)
  ) u_snp_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_in_ready),
      .in_data  (message_s2),
      .out_valid(snp_valid),
      .out_ready(snp_ready),
      .out_data (snp_msg),
      .count    (queue_count)
  );

  // snp tap, one cycle after the handshake
  // the record carries the lowest target as its destination and the whole
  // target vector in the hash field, which the trace expands per target
  assign snp_fire = snp_valid && snp_ready;

  always_comb begin
    first_target = '0;
    for (int cluster = CLUSTERS - 1; cluster >= 0; cluster--) begin
      if (snp_msg.targets[cluster]) begin
        first_target = CLUSTER_W'(cluster);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_snp_q <= '0;
    end else begin
      tap_snp_q.valid <= snp_fire;
      if (snp_fire) begin
        tap_snp_q.line_addr <= snp_msg.line_addr;
        tap_snp_q.msg_type <= TRACE_TYPE_SNP + TRACE_TYPE_W'(snp_msg.opcode);
        tap_snp_q.point <= POINT_OUT;
        tap_snp_q.src <= AGENT_HOME;
        tap_snp_q.dst <= AGENT_W'(first_target);
        tap_snp_q.txn_id <= snp_msg.hid;
        tap_snp_q.partition <= '0;
        tap_snp_q.error <= 1'b0;
        tap_snp_q.state_before <= DIR_I;
        tap_snp_q.state_after <= DIR_I;
        tap_snp_q.hash <= '0;
        tap_snp_q.targets <= snp_msg.targets;
        tap_snp_q.hid <= '0;
      end
    end
  end

  assign snp_trc_tap_snp = tap_snp_q;

  // rsp in, never back-pressured out of reset
  // the lane registers are held in reset, so the lanes need no qualification
  assign rsp_in_ready = rst_n;

  mhn_snoop_acks u_acks (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .accept_valid          (accept_s0),
      .accept_hid            (request_s0.hid),
      .commit                (commit_s2),
      .rsp_in_msg            (rsp_in_msg),
      .snp_trk_status        (snp_trk_status),
      .snp_bi_status         (snp_bi_status),
      .snp_trk_compack       (snp_trk_compack),
      .snp_trk_compack_src   (snp_trk_compack_src),
      .trk_snp_expect_data   (trk_snp_expect_data),
      .db_snp_dat_in         (db_snp_dat_in),
      .ing_snp_inv_query_i2  (ing_snp_inv_query_i2),
      .snp_ing_inv_pending_i2(snp_ing_inv_pending_i2),
      .snp_ing_inv_data_i2   (snp_ing_inv_data_i2),
      .ing_snp_forced_wb_i2  (ing_snp_forced_wb_i2),
      .snp_trc_tap_rsp_in    (snp_trc_tap_rsp_in),
      .snp_reg_ras           (snp_reg_ras)
  );

endmodule
