module mhn_trace_control
  import mhn_pkg::*;
  import mhn_trace_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register writes, in the cycle they are applied
    input logic [COUNT_W-1:0] pre_count,
    input logic [COUNT_W-1:0] post_count,
    input logic [LINE_ADDR_W-1:0] trigger_addr,
    input logic start,
    input logic stop,
    input logic register_trigger,

    // capture
    output logic capture_on,
    output logic stage_on,
    output logic trigger_armed,
    output logic [APB_DATA_W-1:0] marker_drops,
    input logic marker_taken,
    input logic [STAGE_COUNT_W-1:0] stage_count,
    input logic [RECORD_W-1:0] head_record,
    input logic [RECORD_W-1:0] next_record,
    input logic incoming,
    input logic [SOURCE_W:0] write_count,
    input logic [SOURCE_W:0] drop_count,
    input logic match_trigger,
    input logic [SOURCE_W:0] match_offset,
    input logic [LINE_ADDR_W-1:0] match_line,
    output logic flush,
    output logic [1:0] pop_count,

    // buffer writes
    output logic buffer_write,
    output logic [TRACE_ROW_W_ADDR-1:0] buffer_row,
    output logic [ROW_W-1:0] buffer_data,

    // status
    output logic running,
    output logic triggered,
    output logic frozen,
    output logic overflow,
    output logic [COUNT_W-1:0] record_count,
    output logic [RECORD_INDEX_W-1:0] write_index,
    output logic [RECORD_INDEX_W-1:0] trigger_index,
    output logic [APB_DATA_W-1:0] drops,

    // events
    output logic trigger_event,
    output logic [LINE_ADDR_W-1:0] trigger_line,
    output logic freeze_event,
    output logic drop_event
);

  typedef enum logic [1:0] {
    TRACE_IDLE,
    TRACE_CAPTURE,
    TRACE_STOP,
    TRACE_FROZEN
  } trace_state_e;

  trace_state_e state_q;
  logic triggered_q;
  logic frozen_q;
  logic overflow_q;
  logic [POSITION_W-1:0] captured_q;
  logic [POSITION_W-1:0] written_q;
  logic [RECORD_INDEX_W-1:0] trigger_position_q;
  logic [POSITION_W-1:0] post_end_q;
  logic [COUNT_W-1:0] record_count_q;
  logic [COUNT_W-1:0] pre_written_q;
  logic [APB_DATA_W-1:0] drops_q;
  logic [APB_DATA_W-1:0] marker_drops_q;

  assign capture_on = (state_q == TRACE_CAPTURE);
  assign stage_on = (state_q == TRACE_CAPTURE) || (state_q == TRACE_STOP);
  assign trigger_armed = capture_on && !triggered_q && (pre_written_q >= pre_count);
  assign marker_drops = marker_drops_q;

  // trigger, from a record or a register write
  logic trigger_now;
  logic [POSITION_W-1:0] trigger_position;

  assign trigger_now = match_trigger || (register_trigger && capture_on && !triggered_q);
  assign trigger_position = captured_q + POSITION_W'(match_trigger ? match_offset : write_count);
  assign trigger_line = match_trigger ? match_line : trigger_addr;

  // drain, in pairs, with a pad at the end of a capture
  logic [POSITION_W-1:0] remaining;
  logic two_left;
  logic one_left;
  logic write_pair;
  logic write_post_last;
  logic write_stop_last;
  logic write_pad;
  logic stop_done;
  logic freeze_now;

  assign remaining = post_end_q - written_q;
  assign two_left = !triggered_q || remaining >= POSITION_W'(2);
  assign one_left = triggered_q && remaining == POSITION_W'(1);
  assign write_pair = stage_on && stage_count >= STAGE_COUNT_W'(2) && two_left;
  assign write_post_last = stage_on && stage_count != '0 && one_left;
  assign write_stop_last = (state_q == TRACE_STOP) && stage_count == STAGE_COUNT_W'(1) &&
      !incoming && !one_left;
  assign write_pad = write_post_last || write_stop_last;
  assign stop_done = (state_q == TRACE_STOP) && !incoming && (stage_count == '0 || write_stop_last);
  assign freeze_now = stage_on && ((triggered_q && remaining == '0) ||
      (write_pair && triggered_q && remaining == POSITION_W'(2)) || write_post_last ||
      (trigger_now && post_count == '0));

  assign pop_count = write_pair ? 2'd2 : (write_pad ? 2'd1 : 2'd0);
  assign flush = start || freeze_now;

  assign buffer_write = write_pair || write_pad;
  assign buffer_row = written_q[RECORD_INDEX_W-1:1];
  assign buffer_data = {
    RECORD_SLOT_W'(write_pad ? pad_record() : next_record), RECORD_SLOT_W'(head_record)
  };

  // record counts
  logic [1:0] written_now;
  logic [COUNT_W-1:0] record_count_next;

  assign written_now = write_pair ? 2'd2 : (write_pad ? 2'd1 : 2'd0);

  // the pad sits at the write index, over the oldest record of a full buffer
  always_comb begin
    record_count_next = record_count_q + COUNT_W'(written_now);
    if (record_count_next > COUNT_W'(TRACE_RECORDS)) begin
      record_count_next = COUNT_W'(TRACE_RECORDS);
    end
    if (write_pad && record_count_next == COUNT_W'(TRACE_RECORDS)) begin
      record_count_next = COUNT_W'(TRACE_RECORDS - 1);
    end
  end

  function automatic logic [APB_DATA_W-1:0] add_saturated(input logic [APB_DATA_W-1:0] value,
                                                          input logic [SOURCE_W:0] amount);
    logic [APB_DATA_W:0] sum;
    sum = {1'b0, value} + (APB_DATA_W + 1)'(amount);
    return sum[APB_DATA_W] ? '1 : sum[APB_DATA_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TRACE_IDLE;
      triggered_q <= 1'b0;
      frozen_q <= 1'b0;
      overflow_q <= 1'b0;
      captured_q <= '0;
      written_q <= '0;
      trigger_position_q <= '0;
      post_end_q <= '0;
      record_count_q <= '0;
      pre_written_q <= '0;
      drops_q <= '0;
      marker_drops_q <= '0;
    end else if (start) begin
      state_q <= TRACE_CAPTURE;
      triggered_q <= 1'b0;
      frozen_q <= 1'b0;
      overflow_q <= 1'b0;
      captured_q <= '0;
      written_q <= '0;
      trigger_position_q <= '0;
      post_end_q <= '0;
      record_count_q <= '0;
      pre_written_q <= '0;
      drops_q <= '0;
      marker_drops_q <= '0;
    end else begin
      // state
      if (freeze_now) begin
        state_q  <= TRACE_FROZEN;
        frozen_q <= 1'b1;
      end else if (stop && state_q == TRACE_CAPTURE) begin
        state_q <= TRACE_STOP;
      end else if (stop && state_q == TRACE_FROZEN) begin
        state_q <= TRACE_IDLE;
      end else if (stop_done) begin
        state_q <= TRACE_IDLE;
      end

      if (trigger_now) begin
        triggered_q <= 1'b1;
        trigger_position_q <= trigger_position[RECORD_INDEX_W-1:0];
        post_end_q <= trigger_position + POSITION_W'(post_count);
      end

      // positions and counts
      if (stage_on) begin
        captured_q <= captured_q + POSITION_W'(write_count);
      end
      written_q <= written_q + POSITION_W'(written_now);
      record_count_q <= record_count_next;
      if (pre_written_q + COUNT_W'(written_now) >= pre_written_q) begin
        pre_written_q <= pre_written_q + COUNT_W'(written_now);
      end else begin
        pre_written_q <= '1;
      end

      // drops, in total and since the last marker
      if (drop_count != '0) begin
        overflow_q <= 1'b1;
        drops_q <= add_saturated(drops_q, drop_count);
      end
      if (marker_taken) begin
        marker_drops_q <= add_saturated('0, drop_count);
      end else begin
        marker_drops_q <= add_saturated(marker_drops_q, drop_count);
      end
    end
  end

  assign running = stage_on;
  assign triggered = triggered_q;
  assign frozen = frozen_q;
  assign overflow = overflow_q;
  assign record_count = record_count_q;
  assign write_index = written_q[RECORD_INDEX_W-1:0];
  assign trigger_index = trigger_position_q;
  assign drops = drops_q;

  assign trigger_event = trigger_now;
  assign freeze_event = freeze_now;
  assign drop_event = (drop_count != '0);

endmodule
