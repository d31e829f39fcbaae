module mhn_db_write
  import mhn_pkg::*;
  import mhn_db_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // dat in port
    input logic dat_in_valid,
    input dat_in_msg_t dat_in_msg,
    output hid_event_t db_snp_dat_in,

    // dat in lookup
    input logic match_found,
    input logic [DB_LINE_W-1:0] match_line,
    input logic match_landed,
    output logic land_valid,
    output logic [DB_LINE_W-1:0] land_line,

    // memory fills
    input logic mem_db_fill_valid,
    input mem_fill_t mem_db_fill,
    output logic db_mem_fill_ready,
    output db_fill_t db_trk_fill,
    output logic fill_alloc_want,
    input logic fill_alloc_ok,
    input logic [DB_LINE_W-1:0] fill_alloc_line,
    output logic fill_alloc_take,

    // direct fills to dat out
    input logic dat_out_idle,
    output logic bypass_valid,
    output logic bypass_error,
    output logic direct_push,
    output direct_cmd_t direct_cmd,

    // client writes
    input db_write_t alu_db_wr,
    output logic db_alu_wr_ready,
    input db_write_t io_db_wr,
    output logic db_io_wr_ready,

    // line state
    input logic [MASK_W-1:0] w1_line_mask,
    input logic w1_line_error,
    output line_update_t update,

    // ram
    output logic merge_read,
    output logic [DB_LINE_W-1:0] merge_read_line,
    output logic ram_write,
    output logic [DB_LINE_W-1:0] ram_write_line,

    // lines with a write in flight
    output logic w1_valid,
    output logic [DB_LINE_W-1:0] w1_line,
    output logic w2_valid,
    output logic [DB_LINE_W-1:0] w2_line,
    output logic [DATA_W-1:0] w2_data,
    output logic [MASK_W-1:0] w2_data_bytes,

    // trace and ras
    output trace_tap_t db_trc_tap_dat_in,
    output ras_event_t db_reg_ras
);

  // dat in stage
  logic d1_valid_q;
  dat_in_msg_t d1_msg_q;
  logic d1_discard;
  logic d1_write;
  logic d1_error;

  // fill decision
  logic fill_bypass;
  logic [WRITE_SOURCES-1:0] source_request;
  logic [WRITE_SOURCES-1:0] source_grant;
  logic [$clog2(WRITE_SOURCES)-1:0] source_grant_index;
  logic source_grant_valid;
  logic source_accept;
  write_op_t fill_op;
  write_op_t client_op;
  write_op_t op_w0;
  logic load_w0;

  // w1
  logic w1_valid_q;
  write_op_t w1_op_q;
  logic [MASK_W-1:0] w1_mask_valid;
  logic w1_error_valid;
  logic [MASK_W-1:0] w1_write_bytes;
  logic [MASK_W-1:0] w1_keep_bytes;
  logic w1_forward;
  logic [MASK_W-1:0] w1_data_bytes;
  logic [DATA_W-1:0] w1_data;

  // w2, whose mask and error fields are replaced by the merged ones
  logic w2_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  write_op_t w2_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic w2_write_q;
  logic [MASK_W-1:0] w2_data_bytes_q;
  logic [MASK_W-1:0] w2_mask_q;
  logic w2_error_q;
  logic w2_write;

  db_fill_t fill_event_q;
  hid_event_t dat_in_event_q;
  ras_event_t ras_q;

  // dat in, taken in every cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= dat_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_in_valid) begin
      d1_msg_q <= dat_in_msg;
    end
  end

  assign d1_discard = (d1_msg_q.hid == HID_DISCARD);
  assign d1_write = d1_valid_q && !d1_discard && match_found && !match_landed;
  assign d1_error = d1_valid_q && !d1_discard && !d1_write;
  assign land_valid = d1_write;
  assign land_line = match_line;

  // fills, where a direct fill without a line goes straight to dat out when
  // the port is idle
  assign fill_bypass = mem_db_fill_valid && mem_db_fill.direct && !mem_db_fill.line_valid &&
      dat_out_idle && !(w1_valid_q && w1_op_q.direct) && !(w2_valid_q && w2_op_q.direct);
  // asked for even when the fill may bypass, to keep the dat out port off the
  // reservation ports
  assign fill_alloc_want = mem_db_fill_valid && !mem_db_fill.line_valid;

  always_comb begin
    fill_op = '0;
    fill_op.source = SOURCE_FILL;
    fill_op.line = mem_db_fill.line_valid ? mem_db_fill.line : fill_alloc_line;
    fill_op.data = mem_db_fill.data;
    fill_op.mask = '1;
    fill_op.under = 1'b1;
    fill_op.error = mem_db_fill.error;
    fill_op.hid = mem_db_fill.hid;
    fill_op.direct = mem_db_fill.direct;
    fill_op.direct_cmd.opcode = mem_db_fill.direct_cmd.opcode;
    fill_op.direct_cmd.dst = mem_db_fill.direct_cmd.dst;
    fill_op.direct_cmd.txn_id = mem_db_fill.direct_cmd.txn_id;
    fill_op.direct_cmd.hid = mem_db_fill.direct_cmd.hid;
    fill_op.direct_cmd.line = fill_op.line;
    fill_op.direct_cmd.error = mem_db_fill.direct_cmd.error || mem_db_fill.error;
    fill_op.direct_cmd.release_line = !mem_db_fill.line_valid || mem_db_fill.direct_cmd.release_line;
  end

  // write slot arbitration, dat in first
  always_comb begin
    source_request = '0;
    source_request[WRITE_FILL] = mem_db_fill_valid && !fill_bypass &&
        (mem_db_fill.line_valid || fill_alloc_ok);
    source_request[WRITE_ALU] = alu_db_wr.valid;
    source_request[WRITE_IO] = io_db_wr.valid;
  end

  mhn_rr_arbiter #(
      .N(WRITE_SOURCES)
  ) u_source_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (source_accept),
      .grant      (source_grant),
      .grant_index(source_grant_index),
      .grant_valid(source_grant_valid)
  );

  assign source_accept = source_grant_valid && !d1_write;
  assign db_mem_fill_ready = fill_bypass || (source_accept && source_grant[WRITE_FILL]);
  assign db_alu_wr_ready = source_accept && source_grant[WRITE_ALU];
  assign db_io_wr_ready = source_accept && source_grant[WRITE_IO];
  assign fill_alloc_take = source_accept && source_grant[WRITE_FILL] && !mem_db_fill.line_valid;

  always_comb begin
    client_op = '0;
    client_op.source = SOURCE_CLIENT;
    if (32'(source_grant_index) == WRITE_IO) begin
      client_op.line  = io_db_wr.line;
      client_op.data  = io_db_wr.data;
      client_op.mask  = io_db_wr.mask;
      client_op.error = io_db_wr.error;
    end else begin
      client_op.line  = alu_db_wr.line;
      client_op.data  = alu_db_wr.data;
      client_op.mask  = alu_db_wr.mask;
      client_op.error = alu_db_wr.error;
    end
  end

  always_comb begin
    op_w0 = '0;
    if (d1_write) begin
      op_w0.source = SOURCE_DAT_IN;
      op_w0.line = match_line;
      op_w0.data = d1_msg_q.data;
      op_w0.mask = '1;
      op_w0.under = 1'b1;
      op_w0.hid = d1_msg_q.hid;
    end else if (source_grant[WRITE_FILL]) begin
      op_w0 = fill_op;
    end else begin
      op_w0 = client_op;
    end
  end

  assign load_w0 = d1_write || source_accept;

  // the rest of the bypass entry is the fill itself
  assign bypass_valid = fill_bypass;
  assign bypass_error = mem_db_fill.direct_cmd.error || mem_db_fill.error;

  // w1: byte mask with the w2 update forwarded, merge read when needed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q <= 1'b0;
    end else begin
      w1_valid_q <= load_w0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_w0) begin
      w1_op_q <= op_w0;
    end
  end

  always_comb begin
    if (w2_valid_q && (w2_op_q.line == w1_op_q.line)) begin
      w1_mask_valid  = w2_mask_q;
      w1_error_valid = w2_error_q;
    end else begin
      w1_mask_valid  = w1_line_mask;
      w1_error_valid = w1_line_error;
    end
    w1_write_bytes = w1_op_q.under ? (w1_op_q.mask & ~w1_mask_valid) : w1_op_q.mask;
    w1_keep_bytes  = w1_mask_valid & ~w1_write_bytes;
  end

  // the ram returns the old word when w2 writes the line that w1 reads, so
  // w1 takes those bytes from w2
  assign w1_forward = w2_write && (w2_op_q.line == w1_op_q.line);
  assign w1_data_bytes = w1_forward ? (w1_write_bytes | w2_data_bytes_q) : w1_write_bytes;
  assign w1_data = byte_select(w1_write_bytes, w1_op_q.data, w2_op_q.data);

  assign merge_read = w1_valid_q && (w1_write_bytes != '0) && (w1_keep_bytes != '0);
  assign merge_read_line = w1_op_q.line;
  assign w1_valid = w1_valid_q;
  assign w1_line = w1_op_q.line;

  // w2: merge and write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w2_valid_q <= 1'b0;
    end else begin
      w2_valid_q <= w1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (w1_valid_q) begin
      w2_op_q <= w1_op_q;
      w2_op_q.data <= w1_data;
      w2_write_q <= w1_write_bytes != '0;
      w2_data_bytes_q <= w1_data_bytes;
      w2_mask_q <= w1_mask_valid | w1_op_q.mask;
      w2_error_q <= w1_error_valid || w1_op_q.error;
    end
  end

  // the merge with the ram word is done next to the ram
  assign w2_write = w2_valid_q && w2_write_q;

  assign ram_write = w2_write;
  assign ram_write_line = w2_op_q.line;
  assign w2_valid = w2_valid_q;
  assign w2_line = w2_op_q.line;
  assign w2_data = w2_op_q.data;
  assign w2_data_bytes = w2_data_bytes_q;

  always_comb begin
    update = '0;
    update.valid = w2_valid_q;
    update.line = w2_op_q.line;
    update.mask = w2_mask_q;
    update.error = w2_error_q;
  end

  assign direct_push = w2_valid_q && (w2_op_q.source == SOURCE_FILL) && w2_op_q.direct;
  assign direct_cmd  = w2_op_q.direct_cmd;

  // completion events, visible once the ram holds the line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_event_q   <= '0;
      dat_in_event_q <= '0;
    end else begin
      fill_event_q.valid <= w2_valid_q && (w2_op_q.source == SOURCE_FILL) && !w2_op_q.direct;
      fill_event_q.hid <= w2_op_q.hid;
      fill_event_q.line <= w2_op_q.line;
      fill_event_q.error <= w2_error_q;
      dat_in_event_q.valid <= w2_valid_q && (w2_op_q.source == SOURCE_DAT_IN);
      dat_in_event_q.hid <= w2_op_q.hid;
    end
  end

  assign db_trk_fill   = fill_event_q;
  assign db_snp_dat_in = dat_in_event_q;

  // dat in tap, one cycle after the port
  always_comb begin
    db_trc_tap_dat_in = '0;
    db_trc_tap_dat_in.valid = d1_valid_q;
    db_trc_tap_dat_in.msg_type = TRACE_TYPE_DAT_IN;
    db_trc_tap_dat_in.point = POINT_IN;
    db_trc_tap_dat_in.src = AGENT_W'(d1_msg_q.src);
    db_trc_tap_dat_in.dst = AGENT_HOME;
    db_trc_tap_dat_in.txn_id = d1_msg_q.hid;
    db_trc_tap_dat_in.error = d1_error;
    db_trc_tap_dat_in.hash = line_hash(d1_msg_q.data);
  end

  // unexpected data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_q <= '0;
    end else begin
      ras_q <= '0;
      ras_q.valid <= d1_error;
      ras_q.kind <= RAS_PROTOCOL;
      ras_q.info[2:0] <= PROTO_UNEXPECTED_DATA;
      ras_q.info[5:4] <= PROTO_CHANNEL_DAT_IN;
      ras_q.info[11:8] <= d1_msg_q.src;
      ras_q.info[23:16] <= d1_msg_q.hid;
    end
  end

  assign db_reg_ras = ras_q;

endmodule
