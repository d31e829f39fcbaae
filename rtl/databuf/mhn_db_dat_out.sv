module mhn_db_dat_out
  import mhn_pkg::*;
  import mhn_db_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tracker commands
    input logic trk_db_datout_valid,
    input dat_out_cmd_t trk_db_datout,
    output logic db_trk_datout_ready,
    output hid_event_t db_trk_sent,

    // direct fills
    input logic direct_push,
    input direct_cmd_t direct_cmd,
    input logic bypass_valid,
    input out_entry_t bypass_entry,
    output logic dat_out_idle,

    // ram read
    output logic read_request,
    output logic [DB_LINE_W-1:0] read_line,
    input logic read_grant,
    input logic [DATA_W-1:0] ram_read_data,
    input logic read_error,

    // dat out port
    output logic dat_out_valid,
    input logic dat_out_ready,
    output dat_out_msg_t dat_out_msg,

    // release after send, trace
    output db_release_t  release_line,
    output trace_tap_t   db_trc_tap_dat_out,
    output trace_query_t db_trc_query_dat_out
);

  logic direct_valid;
  logic direct_pop;
  direct_cmd_t direct_head;
  dat_out_cmd_t direct_command;
  // neither queue can be full when pushed
  /* verilator lint_off UNUSEDSIGNAL */
  logic direct_in_ready;
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [1:0] source_request;
  logic [1:0] source_grant;
  logic source_grant_index;
  logic source_grant_valid;
  dat_out_cmd_t command_o1;
  logic out_room;
  logic needs_read;
  logic fire_o1;
  logic [OUT_COUNT_W:0] out_claimed;

  logic o2_valid_q;
  dat_out_cmd_t o2_command_q;
  logic o2_from_read;
  out_entry_t o2_entry;

  logic out_push;
  out_entry_t out_push_entry;
  logic [OUT_COUNT_W-1:0] out_count;
  out_entry_t out_head;
  logic dat_out_fire;

  hid_event_t sent_q;
  db_release_t release_q;
  trace_tap_t tap_q;

  // direct fill commands, each for a line that already holds its data
  mhn_fifo #(
      .WIDTH($bits(direct_cmd_t)),
      .DEPTH(DIRECT_QUEUE_DEPTH)
  ) u_direct_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (direct_push),
      .in_ready (direct_in_ready),
      .in_data  (direct_cmd),
      .out_valid(direct_valid),
      .out_ready(direct_pop),
      .out_data (direct_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    direct_command = '0;
    direct_command.opcode = direct_head.opcode;
    direct_command.dst = direct_head.dst;
    direct_command.txn_id = direct_head.txn_id;
    direct_command.hid = direct_head.hid;
    direct_command.source = DATSRC_LINE;
    direct_command.line = direct_head.line;
    direct_command.error = direct_head.error;
    direct_command.release_line = direct_head.release_line;
  end

  // o1: pick a command, read its line
  assign source_request = {direct_valid, trk_db_datout_valid};
  assign out_claimed = (OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(o2_valid_q);
  assign out_room = out_claimed < (OUT_COUNT_W + 1)'(OUT_QUEUE_DEPTH);

  mhn_rr_arbiter #(
      .N(2)
  ) u_source_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (fire_o1),
      .grant      (source_grant),
      .grant_index(source_grant_index),
      .grant_valid(source_grant_valid)
  );

  assign command_o1 = source_grant_index ? direct_command : trk_db_datout;
  assign needs_read = (command_o1.source == DATSRC_LINE);
  assign read_request = source_grant_valid && out_room && needs_read;
  assign read_line = command_o1.line;
  assign fire_o1 = source_grant_valid && out_room && (!needs_read || read_grant);
  assign db_trk_datout_ready = fire_o1 && source_grant[0];
  assign direct_pop = fire_o1 && source_grant[1];

  // idle for a bypass only when nothing older can still reach the port, so a
  // bypassed fill never overtakes a queued command
  assign dat_out_idle = (out_count == '0) && !o2_valid_q && !trk_db_datout_valid && !direct_valid;

  // o2: data from the ram or the immediate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o2_valid_q <= 1'b0;
    end else begin
      o2_valid_q <= fire_o1;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_o1) begin
      o2_command_q <= command_o1;
    end
  end

  assign o2_from_read = (o2_command_q.source == DATSRC_LINE);

  always_comb begin
    o2_entry = '0;
    o2_entry.msg.opcode = o2_command_q.opcode;
    o2_entry.msg.dst = o2_command_q.dst;
    o2_entry.msg.txn_id = o2_command_q.txn_id;
    o2_entry.msg.hid = (o2_command_q.opcode == DATO_ATOMIC_DATA) ? HID_DISCARD : o2_command_q.hid;
    o2_entry.msg.data = o2_from_read ? ram_read_data : DATA_W'(o2_command_q.immediate);
    o2_entry.msg.error = o2_command_q.error || (o2_from_read && read_error);
    o2_entry.sent_hid = o2_command_q.hid;
    o2_entry.release_line = o2_command_q.release_line;
    o2_entry.line = o2_command_q.line;
  end

  assign out_push = o2_valid_q || bypass_valid;
  assign out_push_entry = o2_valid_q ? o2_entry : bypass_entry;

  // dat out port
  mhn_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_QUEUE_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_push_entry),
      .out_valid(dat_out_valid),
      .out_ready(dat_out_ready),
      .out_data (out_head),
      .count    (out_count)
  );

  assign dat_out_msg  = out_head.msg;
  assign dat_out_fire = dat_out_valid && dat_out_ready;

  // sent, release and tap, one cycle after the handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
      release_q <= '0;
      tap_q <= '0;
    end else begin
      sent_q.valid <= dat_out_fire;
      sent_q.hid <= out_head.sent_hid;
      release_q.valid <= dat_out_fire && out_head.release_line;
      release_q.line <= out_head.line;
      tap_q.valid <= dat_out_fire;
      if (dat_out_fire) begin
        tap_q.line_addr <= '0;
        tap_q.partition <= '0;
        tap_q.state_before <= DIR_I;
        tap_q.state_after <= DIR_I;
        tap_q.msg_type <= TRACE_TYPE_DAT_OUT + TRACE_TYPE_W'(out_head.msg.opcode);
        tap_q.point <= POINT_OUT;
        tap_q.src <= AGENT_HOME;
        tap_q.dst <= AGENT_W'(out_head.msg.dst);
        tap_q.txn_id <= out_head.msg.txn_id;
        tap_q.error <= out_head.msg.error;
        tap_q.hash <= line_hash(out_head.msg.data);
        tap_q.hid <= out_head.sent_hid;
        tap_q.targets <= '0;
      end
    end
  end

  assign db_trk_sent = sent_q;
  assign release_line = release_q;
  assign db_trc_tap_dat_out = tap_q;
  assign db_trc_query_dat_out.valid = dat_out_fire;
  assign db_trc_query_dat_out.hid = out_head.sent_hid;

endmodule
