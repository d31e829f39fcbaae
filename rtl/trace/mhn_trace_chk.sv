`ifndef SYNTHESIS

module mhn_trace_chk
  import mhn_pkg::*;
  import mhn_trace_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // the ports mirror the unit and not every bit is checked
    input logic clk,
    input logic rst_n,
    input trace_reg_req_t reg_trc_req,
    input trace_reg_rsp_t trc_reg_rsp,
    input line_req_t trc_sf_debug_req,
    input sf_debug_rsp_t sf_trc_debug_rsp,
    input line_req_t trc_trk_snap_req,
    input logic window_idle,
    input logic [STAGE_COUNT_W-1:0] stage_count,
    input logic [STAGE_PTR_W-1:0] stage_head,
    input logic [STAGE_PTR_W-1:0] stage_tail,
    input logic [SOURCE_W:0] write_count,
    input logic [SOURCE_W:0] drop_count,
    input logic [SOURCE_W:0] limit,
    input logic marker_taken,
    input logic [1:0] pop_count,
    input logic flush,
    input logic stage_on,
    input logic running,
    input logic triggered,
    input logic frozen,
    input logic [COUNT_W-1:0] record_count,
    input logic buffer_write,
    input logic [ROW_W-1:0] buffer_data,
    input logic buffer_read,
    input logic snap_waiting,
    input logic [TIMESTAMP_W-1:0] timestamp_q,
    input trace_tap_t [TAPS-1:0] trc_taps,
    input trace_req_error_t ing_trc_req_error,
    input snap_stream_t trk_trc_snap,
    input logic head_pending,
    input logic next_pending
    /* verilator lint_on UNUSEDSIGNAL */
);

  // checks wait for a reset seen at a clock edge, because state before it is
  // random, and these flops sample rst_n as data on purpose
  /* verilator lint_off SYNCASYNCNET */
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // register window
  ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) trc_reg_rsp.ack |=> !trc_reg_rsp.ack);

  ack_for_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) trc_reg_rsp.ack |-> !window_idle);

  // staging fifo
  stage_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stage_count <= STAGE_COUNT_W'(STAGE_DEPTH));

  stage_pointers :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    STAGE_PTR_W'(stage_tail - stage_head) == STAGE_PTR_W'(stage_count));

  stage_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !flush |-> stage_count + STAGE_COUNT_W'(write_count) - STAGE_COUNT_W'(pop_count)
        <= STAGE_COUNT_W'(STAGE_DEPTH));

  single_pop_empties :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pop_count == 2'd1 |-> flush || (stage_count == STAGE_COUNT_W'(1) && write_count == '0));

  stage_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) STAGE_COUNT_W'(pop_count) <= stage_count);

  writes_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_count <= limit);

  marker_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) marker_taken |-> write_count != '0);

  staging_only_while_running :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !stage_on |-> write_count == '0 && drop_count == '0 && pop_count == '0);

  // buffer writes in timestamp order
  logic [TIMESTAMP_W-1:0] last_stamp_q;
  logic [TIMESTAMP_W-1:0] first_stamp;
  logic [TIMESTAMP_W-1:0] second_stamp;
  logic second_pad;

  assign first_stamp  = buffer_data[REC_TIME_LSB+:TIMESTAMP_W];
  assign second_stamp = buffer_data[RECORD_SLOT_W+REC_TIME_LSB+:TIMESTAMP_W];
  assign second_pad   = buffer_data[RECORD_SLOT_W+REC_TYPE_LSB+:TRACE_TYPE_W] == TRC_PAD;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_stamp_q <= '0;
    end else if (buffer_write) begin
      last_stamp_q <= second_pad ? first_stamp : second_stamp;
    end
  end

  buffer_time_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    buffer_write |-> first_stamp >= last_stamp_q && first_stamp < timestamp_q &&
        (second_pad || (second_stamp >= first_stamp && second_stamp < timestamp_q)));

  // buffer port
  buffer_one_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(buffer_write && buffer_read));

  buffer_read_stopped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) buffer_read |-> !running);

  // status
  frozen_after_trigger :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) frozen |-> triggered);

  frozen_not_running :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) frozen |-> !running);

  count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) record_count <= COUNT_W'(TRACE_RECORDS));

  time_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 1'b1 |=> timestamp_q == $past(
      timestamp_q
  ) + 1'b1);

  // a REQ record's error flag comes three cycles after the record
  logic [2:0] req_seen_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_seen_q <= '0;
    end else begin
      req_seen_q <= {req_seen_q[1:0], trc_taps[TAP_REQ].valid};
    end
  end

  req_error_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ing_trc_req_error.valid == req_seen_q[2]);

  drain_waits_for_error :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pop_count != '0 |-> !head_pending && (pop_count == 2'd1 || !next_pending));

  // snapshot ports
  snap_stream_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    trk_trc_snap.done |-> snap_waiting);

  debug_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    trc_sf_debug_req.valid |=> !trc_sf_debug_req.valid);

  snap_requests_together :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    trc_sf_debug_req.valid == trc_trk_snap_req.valid);

  debug_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sf_trc_debug_rsp.valid |-> snap_waiting);

  /* verilator lint_on SYNCASYNCNET */

  // cover points
  trace_config_t cover_config;
  trace_config_t cover_open_address;
  trace_config_t cover_open_agent;
  trace_config_t cover_open_type;
  trace_config_t cover_open_partition;
  logic [TAPS-1:0] cover_rejected;
  logic [3:0] cover_filter_hit;

  // each filter opened up alone, to tell which one rejected a record
  always_comb begin
    cover_config = mhn_trace.config_q;
    cover_open_address = cover_config;
    cover_open_address.filter_mask = '0;
    cover_open_agent = cover_config;
    cover_open_agent.filter_agents = '1;
    cover_open_type = cover_config;
    cover_open_type.filter_types = '1;
    cover_open_partition = cover_config;
    cover_open_partition.filter_partitions = '1;
    cover_filter_hit = '0;
    for (int tap = 0; tap < TAPS; tap++) begin
      cover_rejected[tap] = mhn_trace.u_capture.capture_on && trc_taps[tap].valid &&
          !mhn_trace.u_capture.tap_pass_s1[tap];
      if (cover_rejected[tap]) begin
        cover_filter_hit[0] |= filter_pass(
            mhn_trace.u_capture.tap_fields_s1[tap], cover_open_address
        );
        cover_filter_hit[1] |= filter_pass(
            mhn_trace.u_capture.tap_fields_s1[tap], cover_open_agent
        );
        cover_filter_hit[2] |= filter_pass(mhn_trace.u_capture.tap_fields_s1[tap], cover_open_type);
        cover_filter_hit[3] |= filter_pass(
            mhn_trace.u_capture.tap_fields_s1[tap], cover_open_partition
        );
      end
    end
  end

  c_trace_filter_address :
  cover property (@(posedge clk) disable iff (!rst_n) cover_filter_hit[0]);
  c_trace_filter_agent :
  cover property (@(posedge clk) disable iff (!rst_n) cover_filter_hit[1]);
  c_trace_filter_type :
  cover property (@(posedge clk) disable iff (!rst_n) cover_filter_hit[2]);
  c_trace_filter_partition :
  cover property (@(posedge clk) disable iff (!rst_n) cover_filter_hit[3]);
  c_trace_trigger_match :
  cover property (@(posedge clk) disable iff (!rst_n)
    mhn_trace.u_control.head_match || mhn_trace.u_control.next_match);
  c_trace_trigger_register :
  cover property (@(posedge clk) disable iff (!rst_n) mhn_trace.u_control.register_now);
  c_trace_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) mhn_trace.u_control.freeze_now);
  c_trace_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) drop_count != '0);
  c_trace_snapshot :
  cover property (@(posedge clk) disable iff (!rst_n) mhn_trace.snap_valid);
  // records dropped in the cycle a filter write takes effect
  c_corner_overflow_filter_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    (drop_count != '0) && ({cover_config.filter_addr, cover_config.filter_mask, cover_config.filter_agents,
                            cover_config.filter_types, cover_config.filter_partitions}
                           != $past(
      {cover_config.filter_addr, cover_config.filter_mask, cover_config.filter_agents,
                                     cover_config.filter_types, cover_config.filter_partitions}
  )));
  c_trace_snapshot_pending :
  cover property (@(posedge clk) disable iff (!rst_n) mhn_trace.snap_valid && (mhn_trace.snap_count != '0));

endmodule

bind mhn_trace mhn_trace_chk u_trace_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_trc_req(reg_trc_req),
    .trc_reg_rsp(trc_reg_rsp),
    .trc_sf_debug_req(trc_sf_debug_req),
    .sf_trc_debug_rsp(sf_trc_debug_rsp),
    .trc_trk_snap_req(trc_trk_snap_req),
    .window_idle(u_regs.state_q == u_regs.WINDOW_IDLE),
    .stage_count(stage_count),
    .stage_head(u_capture.head_q),
    .stage_tail(u_capture.tail_q),
    .write_count(write_count),
    .drop_count(drop_count),
    .limit(u_capture.limit),
    .marker_taken(marker_taken),
    .pop_count(pop_count),
    .flush(flush),
    .stage_on(stage_on),
    .running(running),
    .triggered(triggered),
    .frozen(frozen),
    .record_count(record_count),
    .buffer_write(u_control.buffer_write_q),
    .buffer_data(u_control.buffer_data_q),
    .buffer_read(buffer_read),
    .snap_waiting(u_snapshot.state_q == u_snapshot.SNAP_WAIT),
    .timestamp_q(u_regs.timestamp_q),
    .trc_taps(trc_taps),
    .ing_trc_req_error(ing_trc_req_error),
    .trk_trc_snap(trk_trc_snap),
    .head_pending(u_capture.pending_q[u_capture.head_q]),
    .next_pending(u_capture.pending_q[u_capture.head_q+1'b1])
);

`endif
