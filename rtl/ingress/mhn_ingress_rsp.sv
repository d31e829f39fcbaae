module mhn_ingress_rsp
  import mhn_pkg::*;
  import mhn_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [REQUESTERS-1:0][PARTITION_W-1:0] reg_ing_partition,

    // retries and forced writeback pulls from i2
    input logic ing_retry_push_i2,
    input retry_entry_t ing_retry_entry_i2,
    output logic [RETRY_COUNT_W-1:0] rsp_retry_count,
    input logic ing_forced_push_i2,
    input forced_entry_t ing_forced_entry_i2,
    output logic [FORCED_COUNT_W-1:0] rsp_forced_count,

    // credit grants to clusters
    input requester_event_t pool_grant,

    // tracker completions
    input logic trk_ing_rsp_valid,
    input rsp_out_msg_t trk_ing_rsp,
    output logic ing_trk_rsp_ready,
    output logic ing_trk_rsp_left,

    // rsp out port
    output logic rsp_out_valid,
    input logic rsp_out_ready,
    output rsp_out_msg_t rsp_out_msg,

    output requester_event_t rsp_retry_left,
    output logic [CLUSTERS-1:0] rsp_grant_unsent,
    output trace_tap_t ing_trc_tap_rsp_out,
    output trace_query_t ing_trc_query_rsp_out
);

  localparam int unsigned COMPLETION_SOURCES = 2;
  localparam int unsigned COMPLETION_FORCED = 0;
  localparam int unsigned COMPLETION_TRACKER = 1;

  logic retry_valid;
  logic retry_pop;
  retry_entry_t retry_head;
  logic forced_valid;
  logic forced_pop;
  forced_entry_t forced_head;
  logic [CLUSTERS-1:0][WAIT_W-1:0] grant_count_q;
  logic [CLUSTERS-1:0] grant_pending;
  logic [CLUSTERS-1:0] grant_select;
  logic grant_valid;
  logic grant_pop;
  logic [CLUSTER_W-1:0] grant_head;
  logic tracker_valid;
  logic tracker_pop;
  rsp_out_msg_t tracker_head;

  logic out_valid_q;
  logic out_tracker_q;
  rsp_out_entry_t out_q;
  logic out_load;

  logic [COMPLETION_SOURCES-1:0] completion_request;
  logic [COMPLETION_SOURCES-1:0] completion_grant;
  logic completion_index;
  logic completion_valid;
  logic [RSP_SOURCES-1:0] source_request;
  logic [RSP_SOURCES-1:0] source_grant;
  logic [$clog2(RSP_SOURCES)-1:0] source_index;
  logic source_valid;
  rsp_out_entry_t next_entry;

  logic retry_in_ready;
  logic forced_in_ready;

  // queues
  mhn_fifo #(
      .WIDTH($bits(retry_entry_t)),
      .DEPTH(RETRY_QUEUE_DEPTH)
  ) u_retry_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ing_retry_push_i2),
      .in_ready(retry_in_ready),
      .in_data(ing_retry_entry_i2),
      .out_valid(retry_valid),
      .out_ready(retry_pop),
      .out_data(retry_head),
      .count(rsp_retry_count)
  );

  mhn_fifo #(
      .WIDTH($bits(forced_entry_t)),
      .DEPTH(FORCED_QUEUE_DEPTH)
  ) u_forced_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ing_forced_push_i2),
      .in_ready(forced_in_ready),
      .in_data(ing_forced_entry_i2),
      .out_valid(forced_valid),
      .out_ready(forced_pop),
      .out_data(forced_head),
      .count(rsp_forced_count)
  );

  // credit grants wait as a count per cluster, so a grant never waits for room
  always_comb begin
    for (int unsigned c = 0; c < CLUSTERS; c++) begin
      grant_pending[c] = grant_count_q[c] != '0;
    end
  end

  mhn_rr_arbiter #(
      .N(CLUSTERS)
  ) u_grant_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(grant_pending),
      .advance(grant_pop),
      .grant(grant_select),
      .grant_index(grant_head),
      .grant_valid(grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_count_q <= '0;
    end else begin
      for (int unsigned c = 0; c < CLUSTERS; c++) begin
        logic push;
        logic pop;
        push = pool_grant.valid && pool_grant.requester == REQUESTER_W'(c);
        pop  = grant_pop && grant_select[c];
        if (push != pop) begin
          grant_count_q[c] <= push ? grant_count_q[c] + 1'b1 : grant_count_q[c] - 1'b1;
        end
      end
    end
  end

  mhn_fifo #(
      .WIDTH($bits(rsp_out_msg_t)),
      .DEPTH(COMPLETION_QUEUE_DEPTH)
  ) u_completion_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(trk_ing_rsp_valid),
      .in_ready(ing_trk_rsp_ready),
      .in_data(trk_ing_rsp),
      .out_valid(tracker_valid),
      .out_ready(tracker_pop),
      .out_data(tracker_head),
      // the tracker table sees in_ready only
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // completions: forced pulls merged with the tracker table's messages
  assign out_load = !out_valid_q || rsp_out_ready;
  assign completion_request[COMPLETION_FORCED] = forced_valid;
  assign completion_request[COMPLETION_TRACKER] = tracker_valid;

  mhn_rr_arbiter #(
      .N(COMPLETION_SOURCES)
  ) u_completion_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(completion_request),
      .advance(out_load && source_grant[RSP_SOURCE_COMPLETION]),
      .grant(completion_grant),
      .grant_index(completion_index),
      .grant_valid(completion_valid)
  );

  // round-robin among completions, retries and credit grants
  assign source_request[RSP_SOURCE_COMPLETION] = completion_valid;
  assign source_request[RSP_SOURCE_RETRY] = retry_valid;
  assign source_request[RSP_SOURCE_GRANT] = grant_valid;

  mhn_rr_arbiter #(
      .N(RSP_SOURCES)
  ) u_source_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(source_request),
      .advance(out_load),
      .grant(source_grant),
      .grant_index(source_index),
      .grant_valid(source_valid)
  );

  assign forced_pop = out_load && source_grant[RSP_SOURCE_COMPLETION]
      && completion_grant[COMPLETION_FORCED];
  assign tracker_pop = out_load && source_grant[RSP_SOURCE_COMPLETION]
      && completion_grant[COMPLETION_TRACKER];
  assign retry_pop = out_load && source_grant[RSP_SOURCE_RETRY];
  assign grant_pop = out_load && source_grant[RSP_SOURCE_GRANT];

  always_comb begin
    next_entry = '0;
    unique case (32'(source_index))
      RSP_SOURCE_RETRY: begin
        next_entry.msg.opcode = RSPO_RETRY;
        next_entry.msg.dst = retry_head.dst;
        next_entry.msg.txn_id = retry_head.txn_id;
        next_entry.msg.hid = HID_DISCARD;
        next_entry.msg.sender = HID_DISCARD;
        next_entry.line_addr = retry_head.line_addr;
      end
      RSP_SOURCE_GRANT: begin
        next_entry.msg.opcode = RSPO_CREDIT_GRANT;
        next_entry.msg.dst = grant_head;
        next_entry.msg.hid = HID_DISCARD;
        next_entry.msg.sender = HID_DISCARD;
      end
      default: begin
        if (completion_index == 1'(COMPLETION_FORCED)) begin
          next_entry.msg.opcode = RSPO_WB_PULL;
          next_entry.msg.dst = forced_head.dst;
          next_entry.msg.txn_id = forced_head.txn_id;
          next_entry.msg.hid = forced_head.hid;
          next_entry.msg.inv_valid = 1'b1;
          next_entry.msg.inv_hid = forced_head.inv_hid;
          next_entry.msg.sender = forced_head.inv_hid;
          next_entry.line_addr = forced_head.line_addr;
        end else begin
          next_entry.msg = tracker_head;
        end
      end
    endcase
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_tracker_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q   <= source_valid;
      out_tracker_q <= tracker_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && source_valid) begin
      out_q <= next_entry;
    end
  end

  assign rsp_out_valid = out_valid_q;
  assign rsp_out_msg = out_q.msg;

  // the tracker table counts its messages as sent only here
  assign ing_trk_rsp_left = rsp_out_valid && rsp_out_ready && out_tracker_q;

  assign rsp_retry_left.valid = rsp_out_valid && rsp_out_ready && out_q.msg.opcode == RSPO_RETRY;
  assign rsp_retry_left.requester = {1'b0, out_q.msg.dst};

  // credit grants queued or in the output register, up to the cycle they leave
  always_comb begin
    for (int unsigned c = 0; c < CLUSTERS; c++) begin
      rsp_grant_unsent[c] = grant_pending[c] || (out_valid_q && out_q.msg.opcode == RSPO_CREDIT_GRANT
                                                 && out_q.msg.dst == CLUSTER_W'(c));
    end
  end

  // rsp out tap, one cycle after the handshake
  logic rsp_out_fire;

  assign rsp_out_fire = rsp_out_valid && rsp_out_ready;
  assign ing_trc_query_rsp_out.valid = rsp_out_fire;
  assign ing_trc_query_rsp_out.hid = out_q.msg.sender;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_trc_tap_rsp_out <= '0;
    end else begin
      ing_trc_tap_rsp_out.valid <= rsp_out_fire;
      if (rsp_out_fire) begin
        ing_trc_tap_rsp_out.line_addr <= out_q.line_addr;
        ing_trc_tap_rsp_out.msg_type <= TRACE_TYPE_RSP_OUT + TRACE_TYPE_W'(out_q.msg.opcode);
        ing_trc_tap_rsp_out.point <= POINT_OUT;
        ing_trc_tap_rsp_out.src <= AGENT_HOME;
        ing_trc_tap_rsp_out.dst <= {1'b0, out_q.msg.dst};
        ing_trc_tap_rsp_out.txn_id <= out_q.msg.txn_id;
        ing_trc_tap_rsp_out.partition <= reg_ing_partition[out_q.msg.dst];
        ing_trc_tap_rsp_out.hid <= out_q.msg.sender;
        ing_trc_tap_rsp_out.error <= 1'b0;
        ing_trc_tap_rsp_out.state_before <= DIR_I;
        ing_trc_tap_rsp_out.state_after <= DIR_I;
        ing_trc_tap_rsp_out.hash <= '0;
        ing_trc_tap_rsp_out.targets <= '0;
      end
    end
  end

endmodule
