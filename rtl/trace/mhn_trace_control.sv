module mhn_trace_control
  import mhn_pkg::*;
  import mhn_trace_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // settings and register writes, in the cycle they are applied
    input trace_config_t config_q,
    input logic start,
    input logic stop,
    input logic register_trigger,

    // capture
    output logic capture_on,
    output logic stage_on,
    output logic [APB_DATA_W-1:0] marker_drops,
    input logic marker_taken,
    input logic [STAGE_COUNT_W-1:0] stage_count,
    input logic [RECORD_W-1:0] head_record,
    input logic [RECORD_W-1:0] next_record,
    input logic head_ready,
    input logic next_ready,
    input logic incoming,
    input logic [SOURCE_W:0] drop_count,
    output logic flush,
    output logic [1:0] pop_count,

    // buffer reads from the register window
    input logic buffer_read,
    input logic [TRACE_ROW_W_ADDR-1:0] buffer_read_row,
    output logic [ROW_W-1:0] buffer_read_data,

    // status
    output logic running,
    output logic triggered,
    output logic frozen,
    output logic overflow,
    output logic [COUNT_W-1:0] record_count,
    output logic [RECORD_INDEX_W-1:0] write_index,
    output logic [RECORD_INDEX_W-1:0] trigger_index,
    output logic pad_written,
    output logic [APB_DATA_W-1:0] drops,

    // snapshot and interrupt events
    output logic trigger_event,
    output logic [LINE_ADDR_W-1:0] trigger_line,
    output logic [TRACE_IRQ_W-1:0] trc_reg_irq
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
  logic [POSITION_W-1:0] written_q;
  logic [RECORD_INDEX_W-1:0] trigger_position_q;
  logic [POSITION_W-1:0] post_end_q;
  logic [COUNT_W-1:0] record_count_q;
  logic [COUNT_W-1:0] pre_written_q;
  logic [APB_DATA_W-1:0] drops_q;
  logic [APB_DATA_W-1:0] marker_drops_q;
  logic pad_written_q;
  logic buffer_write;
  logic [TRACE_ROW_W_ADDR-1:0] buffer_row;
  logic [ROW_W-1:0] buffer_data;

  assign capture_on = (state_q == TRACE_CAPTURE);
  assign stage_on = (state_q == TRACE_CAPTURE) || (state_q == TRACE_STOP);
  assign marker_drops = marker_drops_q;

  // trigger candidates among the two records at the head
  logic armed;
  logic head_armed;
  logic next_armed;
  logic head_match;
  logic next_match;

  assign armed = capture_on && !triggered_q;
  assign head_armed = pre_written_q >= config_q.pre_count;
  assign next_armed = (pre_written_q + 1'b1 >= config_q.pre_count) || (pre_written_q == '1);
  assign head_match = armed && head_ready && next_ready && head_armed && trigger_match(
      head_record, config_q
  );
  assign next_match = armed && head_ready && next_ready && next_armed && trigger_match(
      next_record, config_q
  ) && !head_match;

  // the drain, in pairs, with a pad where capture ends on an odd record
  logic [POSITION_W-1:0] remaining;
  logic [POSITION_W-1:0] match_position;
  logic [POSITION_W-1:0] match_left;
  logic register_now;
  logic trigger_now;
  logic stop_last;
  logic write_pair;
  logic write_single;
  logic [1:0] written_now;
  logic freeze_now;
  logic stop_done;

  assign remaining = post_end_q - written_q;
  assign match_position = written_q + POSITION_W'(next_match);
  assign match_left = POSITION_W'(config_q.post_count) + POSITION_W'(next_match);
  assign register_now = register_trigger && armed && !head_match && !next_match;
  assign trigger_now = head_match || next_match || register_now;
  assign stop_last = (state_q == TRACE_STOP) && head_ready && stage_count == STAGE_COUNT_W'(1) &&
      !incoming;

  always_comb begin
    write_pair   = 1'b0;
    write_single = 1'b0;
    if (!stage_on) begin
      write_pair = 1'b0;
    end else if (head_match || next_match) begin
      write_pair   = match_left >= POSITION_W'(2);
      write_single = match_left == POSITION_W'(1);
    end else if (triggered_q) begin
      write_pair   = head_ready && next_ready && remaining >= POSITION_W'(2);
      write_single = (head_ready && remaining == POSITION_W'(1)) || stop_last;
    end else begin
      write_pair   = head_ready && next_ready;
      write_single = stop_last;
    end
  end

  assign written_now = write_pair ? 2'd2 : (write_single ? 2'd1 : 2'd0);

  // a match freezes once its post count is written, and a register trigger
  // with a post count of 0 at once, after the records written with it
  always_comb begin
    if (!stage_on) begin
      freeze_now = 1'b0;
    end else if (head_match || next_match) begin
      freeze_now = match_left <= POSITION_W'(written_now);
    end else if (register_now) begin
      freeze_now = config_q.post_count == '0;
    end else if (triggered_q) begin
      freeze_now = remaining <= POSITION_W'(written_now);
    end else begin
      freeze_now = 1'b0;
    end
  end

  assign stop_done = (state_q == TRACE_STOP) && !incoming && (stage_count == '0 || stop_last);
  assign trigger_line = next_match ? next_record[REC_LINE_LSB+:LINE_ADDR_W] :
      head_match ? head_record[REC_LINE_LSB+:LINE_ADDR_W] : config_q.trigger_addr;

  // position of the trigger and end of the post count
  logic [POSITION_W-1:0] trigger_position;
  logic [POSITION_W-1:0] post_end;

  assign trigger_position = (head_match || next_match) ? match_position :
      written_q + POSITION_W'(written_now);
  assign post_end = trigger_position + POSITION_W'(config_q.post_count);

  assign pop_count = written_now;
  assign flush = start || freeze_now;

  assign buffer_write = write_pair || write_single;
  assign buffer_row = written_q[RECORD_INDEX_W-1:1];
  assign buffer_data = {
    RECORD_SLOT_W'(write_single ? pad_record() : next_record), RECORD_SLOT_W'(head_record)
  };

  // record counts
  logic [COUNT_W-1:0] record_count_next;

  // the pad sits at the write index, over the oldest record of a full buffer
  always_comb begin
    record_count_next = record_count_q + COUNT_W'(written_now);
    if (record_count_next > COUNT_W'(TRACE_RECORDS)) begin
      record_count_next = COUNT_W'(TRACE_RECORDS);
    end
    if (write_single && record_count_next == COUNT_W'(TRACE_RECORDS)) begin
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
      written_q <= '0;
      trigger_position_q <= '0;
      post_end_q <= '0;
      record_count_q <= '0;
      pre_written_q <= '0;
      drops_q <= '0;
      marker_drops_q <= '0;
      pad_written_q <= 1'b0;
    end else if (start) begin
      state_q <= TRACE_CAPTURE;
      triggered_q <= 1'b0;
      frozen_q <= 1'b0;
      overflow_q <= 1'b0;
      written_q <= '0;
      trigger_position_q <= '0;
      post_end_q <= '0;
      record_count_q <= '0;
      pre_written_q <= '0;
      drops_q <= '0;
      marker_drops_q <= '0;
      pad_written_q <= 1'b0;
    end else begin
      if (write_single) begin
        pad_written_q <= 1'b1;
      end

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
        post_end_q <= post_end;
      end

      // positions and counts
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
  assign pad_written = pad_written_q;
  assign drops = drops_q;

  assign trigger_event = trigger_now;

  // record buffer pins, all from flops, so a row lands the cycle after its
  // drain and a read, taken only once capture has stopped, never meets it
  logic buffer_enable_q;
  logic buffer_write_q;
  logic [TRACE_ROW_W_ADDR-1:0] buffer_row_q;
  logic [ROW_W-1:0] buffer_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_enable_q <= 1'b0;
      buffer_write_q  <= 1'b0;
    end else begin
      buffer_enable_q <= buffer_write || buffer_read;
      buffer_write_q  <= buffer_write;
    end
  end

  // row and data follow the drain in every cycle of capture, to keep the
  // write decision off their enables
  always_ff @(posedge clk) begin
    if (stage_on || buffer_read) begin
      buffer_row_q <= stage_on ? buffer_row : buffer_read_row;
    end
    if (stage_on) begin
      buffer_data_q <= buffer_data;
    end
  end

  mhn_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(TRACE_ROWS)
  ) u_buffer (
      .clk(clk),
      .enable(buffer_enable_q),
      .write(buffer_write_q),
      .addr(buffer_row_q),
      .wdata(buffer_data_q),
      .rdata(buffer_read_data)
  );

  // interrupt events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trc_reg_irq <= '0;
    end else begin
      trc_reg_irq[TRACE_IRQ_TRIGGERED] <= trigger_now;
      trc_reg_irq[TRACE_IRQ_FROZEN] <= freeze_now;
      trc_reg_irq[TRACE_IRQ_OVERFLOW] <= (drop_count != '0);
    end
  end

endmodule
