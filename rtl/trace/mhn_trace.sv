module mhn_trace
  import mhn_pkg::*;
  import mhn_trace_pkg::*;
  import mhn_trace_stage_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // taps, and what completes their records
    input trace_tap_t [TAPS-1:0] trc_taps,
    input trace_req_error_t ing_trc_req_error,
    input trace_query_t [QUERIES-1:0] trc_queries,
    input lookup_result_t sf_trc_result,
    input evict_t sf_trc_evict,
    input logic [REQUESTERS-1:0][PARTITION_W-1:0] reg_trc_partitions,
    input logic [TXN_W-1:0] mem_trc_wr_hid,
    output trace_note_t trc_mem_wr_note,

    // register window
    input trace_reg_req_t reg_trc_req,
    output trace_reg_rsp_t trc_reg_rsp,
    output logic [TRACE_IRQ_W-1:0] trc_reg_irq,

    // snapshot
    output line_req_t trc_sf_debug_req,
    input sf_debug_rsp_t sf_trc_debug_rsp,
    output line_req_t trc_trk_snap_req,
    input snap_stream_t trk_trc_snap
);

  // registers
  trace_config_t config_q;
  logic [TIMESTAMP_W-1:0] stamp;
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
  logic pad_written;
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
  logic [SNAP_COUNT_W-1:0] snap_count;
  logic [HOME_IDS-1:0] snap_match;
  logic entry_read;
  logic [SNAP_ROW_W-1:0] entry_read_row;
  snap_entry_t [1:0] entry_read_data;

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
      .pad_written(pad_written),
      .drops(drops),
      .stamp(stamp),
      .buffer_read(buffer_read),
      .buffer_read_row(buffer_read_row),
      .buffer_read_data(buffer_read_data),
      .snap_valid(snap_valid),
      .snap_line(snap_line),
      .snap_dir_hit(snap_dir_hit),
      .snap_dir_way(snap_dir_way),
      .snap_dir_state(snap_dir.state),
      .snap_dir_presence(snap_dir.presence),
      .snap_count(snap_count),
      .snap_match(snap_match),
      .entry_read(entry_read),
      .entry_read_row(entry_read_row),
      .entry_read_data(entry_read_data)
  );

  // record completion by home txn_id
  logic [QUERIES-1:0][LINE_ADDR_W-1:0] query_lines;
  logic [TAPS-1:0][TXN_W-1:0] keys;
  trace_info_t [TAPS-1:0] infos;

  // tap home ids, kept out of the capture so they cost it no pins
  always_comb begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      keys[tap] = trc_taps[tap].txn_id;
    end
    keys[TAP_RSP_OUT] = trc_taps[TAP_RSP_OUT].hid;
    keys[TAP_DAT_OUT] = trc_taps[TAP_DAT_OUT].hid;
    keys[TAP_BI_ACCEPT] = trc_taps[TAP_BI_ACCEPT].hid;
    keys[TAP_REQ] = HID_DISCARD;
    keys[TAP_ACCEPT] = HID_DISCARD;
    keys[TAP_IO_REQ] = HID_DISCARD;
    keys[TAP_IO_RSP] = HID_DISCARD;
    keys[TAP_IO_B] = HID_DISCARD;
    keys[TAP_MEM_AW] = HID_DISCARD;
    keys[TAP_MEM_B] = HID_DISCARD;
  end

  mhn_trace_info u_info (
      .clk(clk),
      .rst_n(rst_n),
      .accept_valid(trc_taps[TAP_ACCEPT].valid),
      .accept_hid(trc_taps[TAP_ACCEPT].hid),
      .accept_line(trc_taps[TAP_ACCEPT].line_addr),
      .accept_partition(trc_taps[TAP_ACCEPT].partition),
      .sf_trc_result(sf_trc_result),
      .sf_trc_evict(sf_trc_evict),
      .queries(trc_queries),
      .query_lines(query_lines),
      .keys(keys),
      .infos(infos),
      .note_hid(mem_trc_wr_hid),
      .note(trc_mem_wr_note)
  );

  // capture and staging, split by field
  tap_route_t [TAPS-1:0] tap_routes;
  tap_carry_t [TAPS-1:0] tap_carries;

  always_comb begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      tap_routes[tap]  = tap_route(trc_taps[tap]);
      tap_carries[tap] = tap_carry(trc_taps[tap]);
    end
  end

  logic capture_on;
  logic stage_on;
  logic [APB_DATA_W-1:0] marker_drops;
  logic marker_taken;
  logic marker_error;
  logic flush;
  logic [1:0] pop_count;
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic [RECORD_W-1:0] head_record;
  logic [RECORD_W-1:0] next_record;
  route_t head_route;
  route_t next_route;
  record_carry_t head_carry;
  record_carry_t next_carry;
  logic head_ready;
  logic next_ready;
  logic incoming;
  logic [SOURCE_W:0] write_count;
  logic [SOURCE_W:0] drop_count;
  logic [SOURCES-1:0] valid_s2_q;
  logic [SOURCES-1:0][STAGE_LANE_W-1:0] amounts;
  logic [STAGE_LANES-1:0] lane_write;
  logic [STAGE_LANES-1:0] lane_row;
  logic req_patch;
  logic [STAGE_PTR_W-1:0] req_patch_position;
  logic req_patch_error;
  logic [STAGE_PAIR_W-1:0] head_pair_q;

  mhn_trace_capture u_capture (
      .clk(clk),
      .rst_n(rst_n),
      .tap_routes(tap_routes),
      .ing_trc_req_error(ing_trc_req_error),
      .query_lines(query_lines),
      .infos(infos),
      .reg_trc_partitions(reg_trc_partitions),
      .filter_q(filter_settings(config_q)),
      .capture_on(capture_on),
      .stage_on(stage_on),
      .marker_request(marker_request),
      .marker_drops(marker_drops),
      .marker_taken(marker_taken),
      .marker_error(marker_error),
      .flush(flush),
      .pop_count(pop_count),
      .stage_count(stage_count),
      .head_ready(head_ready),
      .next_ready(next_ready),
      .incoming(incoming),
      .write_count(write_count),
      .drop_count(drop_count),
      .valid_s2_q(valid_s2_q),
      .amounts(amounts),
      .lane_write(lane_write),
      .lane_row(lane_row),
      .req_patch(req_patch),
      .req_patch_position(req_patch_position),
      .req_patch_error(req_patch_error),
      .head_pair_q(head_pair_q),
      .head_route(head_route),
      .next_route(next_route)
  );

  mhn_trace_stage u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .tap_carries(tap_carries),
      .snoop_targets(trc_taps[TAP_SNP].targets),
      .infos(infos),
      .stamp(stamp),
      .valid_s2_q(valid_s2_q),
      .amounts(amounts),
      .marker_error(marker_error),
      .lane_write(lane_write),
      .lane_row(lane_row),
      .req_patch(req_patch),
      .req_patch_position(req_patch_position),
      .req_patch_error(req_patch_error),
      .head_pair_q(head_pair_q),
      .count_q(stage_count),
      .pop_count(pop_count),
      .head_carry(head_carry),
      .next_carry(next_carry)
  );

  assign head_record = record_join(head_route, head_carry);
  assign next_record = record_join(next_route, next_carry);

  // trigger, freeze and the record buffer
  logic trigger_event;
  logic [LINE_ADDR_W-1:0] trigger_line;

  mhn_trace_control u_control (
      .clk(clk),
      .rst_n(rst_n),
      .config_q(config_q),
      .start(start),
      .stop(stop),
      .register_trigger(register_trigger),
      .capture_on(capture_on),
      .stage_on(stage_on),
      .marker_drops(marker_drops),
      .marker_taken(marker_taken),
      .stage_count(stage_count),
      .head_record(head_record),
      .next_record(next_record),
      .head_ready(head_ready),
      .next_ready(next_ready),
      .incoming(incoming),
      .drop_count(drop_count),
      .flush(flush),
      .pop_count(pop_count),
      .buffer_read(buffer_read),
      .buffer_read_row(buffer_read_row),
      .buffer_read_data(buffer_read_data),
      .running(running),
      .triggered(triggered),
      .frozen(frozen),
      .overflow(overflow),
      .record_count(record_count),
      .write_index(write_index),
      .trigger_index(trigger_index),
      .pad_written(pad_written),
      .drops(drops),
      .trigger_event(trigger_event),
      .trigger_line(trigger_line),
      .trc_reg_irq(trc_reg_irq)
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
      .snap_count(snap_count),
      .snap_match(snap_match),
      .entry_read(entry_read),
      .entry_read_row(entry_read_row),
      .entry_read_data(entry_read_data)
  );

endmodule
