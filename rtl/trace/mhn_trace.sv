module mhn_trace
  import mhn_pkg::*;
  import mhn_trace_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // taps
    input trace_tap_t [TAPS-1:0] trc_taps,

    // register window
    input trace_reg_req_t reg_trc_req,
    output trace_reg_rsp_t trc_reg_rsp,
    output logic [TRACE_IRQ_W-1:0] trc_reg_irq,

    // snapshot
    output line_req_t trc_sf_debug_req,
    input sf_debug_rsp_t sf_trc_debug_rsp,
    output line_req_t trc_trk_snap_req,
    input snap_entry_t [TRACE_SNAP_ENTRIES-1:0] trk_trc_snap
);

  // timestamp, free running from reset
  logic [TIMESTAMP_W-1:0] timestamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timestamp_q <= '0;
    end else begin
      timestamp_q <= timestamp_q + 1'b1;
    end
  end

  // registers
  trace_config_t config_q;
  logic start;
  logic stop;
  logic register_trigger;
  logic marker_request;
  logic running;
  logic triggered;
  logic frozen;
  logic overflow;
  logic [COUNT_W-1:0] record_count;
  logic [RECORD_INDEX_W-1:0] write_index;
  logic [RECORD_INDEX_W-1:0] trigger_index;
  logic [APB_DATA_W-1:0] drops;
  logic buffer_read;
  logic [TRACE_ROW_W_ADDR-1:0] buffer_read_row;
  logic [ROW_W-1:0] buffer_read_data;
  logic snap_valid;
  logic [LINE_ADDR_W-1:0] snap_line;
  logic snap_dir_hit;
  logic [SF_WAY_W-1:0] snap_dir_way;
  /* verilator lint_off UNUSEDSIGNAL */
  // the tag of the snapshot entry is known from the line
  sf_entry_t snap_dir;
  /* verilator lint_on UNUSEDSIGNAL */
  snap_entry_t [TRACE_SNAP_ENTRIES-1:0] snap_entries;

  mhn_trace_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .reg_trc_req(reg_trc_req),
      .trc_reg_rsp(trc_reg_rsp),
      .config_q(config_q),
      .start(start),
      .stop(stop),
      .register_trigger(register_trigger),
      .marker_request(marker_request),
      .running(running),
      .triggered(triggered),
      .frozen(frozen),
      .overflow(overflow),
      .record_count(record_count),
      .write_index(write_index),
      .trigger_index(trigger_index),
      .drops(drops),
      .timestamp(timestamp_q),
      .buffer_read(buffer_read),
      .buffer_read_row(buffer_read_row),
      .buffer_read_data(buffer_read_data),
      .snap_valid(snap_valid),
      .snap_line(snap_line),
      .snap_dir_hit(snap_dir_hit),
      .snap_dir_way(snap_dir_way),
      .snap_dir_state(snap_dir.state),
      .snap_dir_presence(snap_dir.presence),
      .snap_entries(snap_entries)
  );

  // capture and staging
  logic capture_on;
  logic stage_on;
  logic trigger_armed;
  logic [APB_DATA_W-1:0] marker_drops;
  logic marker_taken;
  logic flush;
  logic [1:0] pop_count;
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic [RECORD_W-1:0] head_record;
  logic [RECORD_W-1:0] next_record;
  logic incoming;
  logic [SOURCE_W:0] write_count;
  logic [SOURCE_W:0] drop_count;
  logic match_trigger;
  logic [SOURCE_W:0] match_offset;
  logic [LINE_ADDR_W-1:0] match_line;

  mhn_trace_capture u_capture (
      .clk(clk),
      .rst_n(rst_n),
      .trc_taps(trc_taps),
      .config_q(config_q),
      .timestamp(timestamp_q),
      .capture_on(capture_on),
      .stage_on(stage_on),
      .marker_request(marker_request),
      .marker_drops(marker_drops),
      .marker_taken(marker_taken),
      .trigger_armed(trigger_armed),
      .flush(flush),
      .pop_count(pop_count),
      .stage_count(stage_count),
      .head_record(head_record),
      .next_record(next_record),
      .incoming(incoming),
      .write_count(write_count),
      .drop_count(drop_count),
      .match_trigger(match_trigger),
      .match_offset(match_offset),
      .match_line(match_line)
  );

  // trigger, freeze and buffer writes
  logic buffer_write;
  logic [TRACE_ROW_W_ADDR-1:0] buffer_row;
  logic [ROW_W-1:0] buffer_data;
  logic trigger_event;
  logic [LINE_ADDR_W-1:0] trigger_line;
  logic freeze_event;
  logic drop_event;

  mhn_trace_control u_control (
      .clk(clk),
      .rst_n(rst_n),
      .pre_count(config_q.pre_count),
      .post_count(config_q.post_count),
      .trigger_addr(config_q.trigger_addr),
      .start(start),
      .stop(stop),
      .register_trigger(register_trigger),
      .capture_on(capture_on),
      .stage_on(stage_on),
      .trigger_armed(trigger_armed),
      .marker_drops(marker_drops),
      .marker_taken(marker_taken),
      .stage_count(stage_count),
      .head_record(head_record),
      .next_record(next_record),
      .incoming(incoming),
      .write_count(write_count),
      .drop_count(drop_count),
      .match_trigger(match_trigger),
      .match_offset(match_offset),
      .match_line(match_line),
      .flush(flush),
      .pop_count(pop_count),
      .buffer_write(buffer_write),
      .buffer_row(buffer_row),
      .buffer_data(buffer_data),
      .running(running),
      .triggered(triggered),
      .frozen(frozen),
      .overflow(overflow),
      .record_count(record_count),
      .write_index(write_index),
      .trigger_index(trigger_index),
      .drops(drops),
      .trigger_event(trigger_event),
      .trigger_line(trigger_line),
      .freeze_event(freeze_event),
      .drop_event(drop_event)
  );

  // record buffer, written while capture runs and read while it does not
  mhn_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(TRACE_ROWS)
  ) u_buffer (
      .clk(clk),
      .enable(buffer_write || buffer_read),
      .write(buffer_write),
      .addr(buffer_write ? buffer_row : buffer_read_row),
      .wdata(buffer_data),
      .rdata(buffer_read_data)
  );

  // snapshot
  mhn_trace_snapshot u_snapshot (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .trigger_event(trigger_event),
      .trigger_line(trigger_line),
      .trc_sf_debug_req(trc_sf_debug_req),
      .sf_trc_debug_rsp(sf_trc_debug_rsp),
      .trc_trk_snap_req(trc_trk_snap_req),
      .trk_trc_snap(trk_trc_snap),
      .snap_valid(snap_valid),
      .snap_line(snap_line),
      .snap_dir_hit(snap_dir_hit),
      .snap_dir_way(snap_dir_way),
      .snap_dir(snap_dir),
      .snap_entries(snap_entries)
  );

  // interrupt events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trc_reg_irq <= '0;
    end else begin
      trc_reg_irq[TRACE_IRQ_TRIGGERED] <= trigger_event;
      trc_reg_irq[TRACE_IRQ_FROZEN] <= freeze_event;
      trc_reg_irq[TRACE_IRQ_OVERFLOW] <= drop_event;
    end
  end

endmodule
