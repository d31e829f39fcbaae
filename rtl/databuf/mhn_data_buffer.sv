module mhn_data_buffer
  import mhn_pkg::*;
  import mhn_db_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // reservations
    input db_alloc_req_t trk_db_alloc,
    output logic db_trk_alloc_ready,
    output logic [DB_LINE_W-1:0] db_trk_alloc_line,
    input db_alloc_req_t bi_db_alloc,
    output logic db_bi_alloc_ready,
    output logic [DB_LINE_W-1:0] db_bi_alloc_line,
    input db_alloc_req_t io_db_alloc,
    output logic db_io_alloc_ready,
    output logic [DB_LINE_W-1:0] db_io_alloc_line,

    // releases
    input db_release_t trk_db_release,
    input db_release_t bi_db_release,
    input db_release_t io_db_release,
    input db_release_t mem_db_release,

    // dat in port
    input logic dat_in_valid,
    output logic dat_in_ready,
    input dat_in_msg_t dat_in_msg,
    output hid_event_t db_snp_dat_in,

    // memory fills
    input logic mem_db_fill_valid,
    input mem_fill_t mem_db_fill,
    output logic db_mem_fill_ready,
    output db_fill_t db_trk_fill,

    // dat out port
    input logic trk_db_datout_valid,
    input dat_out_cmd_t trk_db_datout,
    output logic db_trk_datout_ready,
    output hid_event_t db_trk_sent,
    output logic dat_out_valid,
    input logic dat_out_ready,
    output dat_out_msg_t dat_out_msg,

    // line reads
    input db_read_req_t mem_db_rd,
    output logic db_mem_rd_ready,
    output db_read_data_t db_mem_rd_data,
    input db_read_req_t alu_db_rd,
    output logic db_alu_rd_ready,
    output db_read_data_t db_alu_rd_data,
    input db_read_req_t io_db_rd,
    output logic db_io_rd_ready,
    output db_read_data_t db_io_rd_data,

    // line writes
    input db_write_t alu_db_wr,
    output logic db_alu_wr_ready,
    input db_write_t io_db_wr,
    output logic db_io_wr_ready,

    // trace and ras
    output trace_tap_t   db_trc_tap_dat_in,
    output trace_tap_t   db_trc_tap_dat_out,
    output trace_query_t db_trc_query_dat_out,
    output ras_event_t   db_reg_ras
);

  // line state
  db_alloc_req_t [ALLOC_PORTS-1:0] alloc_req;
  logic [ALLOC_PORTS-1:0] alloc_ready;
  logic [ALLOC_PORTS-1:0][DB_LINE_W-1:0] alloc_line;
  db_release_t [RELEASE_PORTS-1:0] release_req;
  logic fill_alloc_want;
  logic fill_alloc_ok;
  logic [DB_LINE_W-1:0] fill_alloc_line;
  logic fill_alloc_take;
  logic match_found;
  logic [DB_LINE_W-1:0] match_line;
  logic match_landed;
  logic land_valid;
  logic [DB_LINE_W-1:0] land_line;
  line_update_t update;
  // free state is watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DB_LINES-1:0] line_free;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MASK_W-1:0] w1_line_mask;
  logic w1_line_error;
  logic [MASK_W-1:0] read_line_mask;
  logic read_line_error;

  // write pipeline and dat out
  logic dat_out_idle;
  logic bypass_valid;
  logic bypass_error;
  out_entry_t bypass_entry;
  logic direct_push;
  direct_cmd_t direct_cmd;
  logic merge_read;
  logic [DB_LINE_W-1:0] merge_read_line;
  logic ram_write;
  logic [DB_LINE_W-1:0] ram_write_line;
  logic w1_valid;
  logic [DB_LINE_W-1:0] w1_line;
  logic w2_valid;
  logic [DB_LINE_W-1:0] w2_line;
  logic [DATA_W-1:0] w2_data;
  logic [MASK_W-1:0] w2_data_bytes;
  logic dat_out_read_request;
  logic [DB_LINE_W-1:0] dat_out_read_line;
  db_release_t dat_out_release;

  // read port
  logic dat_out_read_grant;
  logic client_read;
  logic [DB_LINE_W-1:0] ram_read_line;
  logic [DATA_W-1:0] ram_read_data;
  // the dat out bit is unused, because dat out keeps its own read timing
  /* verilator lint_off UNUSEDSIGNAL */
  logic [READ_CLIENTS-1:0] read_return;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MASK_W-1:0] read_mask;
  logic read_error;

  // dat in is never back-pressured out of reset
  assign dat_in_ready = rst_n;

  // reservations and releases
  always_comb begin
    alloc_req[ALLOC_TRACKER] = trk_db_alloc;
    alloc_req[ALLOC_SLOT] = bi_db_alloc;
    alloc_req[ALLOC_IO] = io_db_alloc;
    release_req[RELEASE_TRACKER] = trk_db_release;
    release_req[RELEASE_SLOT] = bi_db_release;
    release_req[RELEASE_IO] = io_db_release;
    release_req[RELEASE_MEMORY] = mem_db_release;
    release_req[RELEASE_DAT_OUT] = dat_out_release;
  end

  assign db_trk_alloc_ready = alloc_ready[ALLOC_TRACKER];
  assign db_trk_alloc_line  = alloc_line[ALLOC_TRACKER];
  assign db_bi_alloc_ready  = alloc_ready[ALLOC_SLOT];
  assign db_bi_alloc_line   = alloc_line[ALLOC_SLOT];
  assign db_io_alloc_ready  = alloc_ready[ALLOC_IO];
  assign db_io_alloc_line   = alloc_line[ALLOC_IO];

  mhn_db_lines u_lines (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_req      (alloc_req),
      .alloc_ready    (alloc_ready),
      .alloc_line     (alloc_line),
      .fill_alloc_want(fill_alloc_want),
      .fill_alloc_ok  (fill_alloc_ok),
      .fill_alloc_line(fill_alloc_line),
      .fill_alloc_take(fill_alloc_take),
      .release_req    (release_req),
      .dat_in_valid   (dat_in_valid),
      .dat_in_hid     (dat_in_msg.hid),
      .match_found    (match_found),
      .match_line     (match_line),
      .match_landed   (match_landed),
      .land_valid     (land_valid),
      .land_line      (land_line),
      .update         (update),
      .w1_line        (w1_line),
      .w1_line_mask   (w1_line_mask),
      .w1_line_error  (w1_line_error),
      .ram_read_line  (ram_read_line),
      .read_line_mask (read_line_mask),
      .read_line_error(read_line_error),
      .line_free      (line_free)
  );

  // writes
  mhn_db_write u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .dat_in_valid     (dat_in_valid),
      .dat_in_msg       (dat_in_msg),
      .db_snp_dat_in    (db_snp_dat_in),
      .match_found      (match_found),
      .match_line       (match_line),
      .match_landed     (match_landed),
      .land_valid       (land_valid),
      .land_line        (land_line),
      .mem_db_fill_valid(mem_db_fill_valid),
      .mem_db_fill      (mem_db_fill),
      .db_mem_fill_ready(db_mem_fill_ready),
      .db_trk_fill      (db_trk_fill),
      .fill_alloc_want  (fill_alloc_want),
      .fill_alloc_ok    (fill_alloc_ok),
      .fill_alloc_line  (fill_alloc_line),
      .fill_alloc_take  (fill_alloc_take),
      .dat_out_idle     (dat_out_idle),
      .bypass_valid     (bypass_valid),
      .bypass_error     (bypass_error),
      .direct_push      (direct_push),
      .direct_cmd       (direct_cmd),
      .alu_db_wr        (alu_db_wr),
      .db_alu_wr_ready  (db_alu_wr_ready),
      .io_db_wr         (io_db_wr),
      .db_io_wr_ready   (db_io_wr_ready),
      .w1_line_mask     (w1_line_mask),
      .w1_line_error    (w1_line_error),
      .update           (update),
      .merge_read       (merge_read),
      .merge_read_line  (merge_read_line),
      .ram_write        (ram_write),
      .ram_write_line   (ram_write_line),
      .w1_valid         (w1_valid),
      .w1_line          (w1_line),
      .w2_valid         (w2_valid),
      .w2_line          (w2_line),
      .w2_data          (w2_data),
      .w2_data_bytes    (w2_data_bytes),
      .db_trc_tap_dat_in(db_trc_tap_dat_in),
      .db_reg_ras       (db_reg_ras)
  );

  // read port
  mhn_db_read u_read (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dat_out_read_request(dat_out_read_request),
      .dat_out_read_line   (dat_out_read_line),
      .dat_out_read_grant  (dat_out_read_grant),
      .mem_db_rd           (mem_db_rd),
      .db_mem_rd_ready     (db_mem_rd_ready),
      .alu_db_rd           (alu_db_rd),
      .db_alu_rd_ready     (db_alu_rd_ready),
      .io_db_rd            (io_db_rd),
      .db_io_rd_ready      (db_io_rd_ready),
      .merge_read          (merge_read),
      .merge_read_line     (merge_read_line),
      .w1_valid            (w1_valid),
      .w1_line             (w1_line),
      .w2_valid            (w2_valid),
      .w2_line             (w2_line),
      .w2_data             (w2_data),
      .w2_data_bytes       (w2_data_bytes),
      .ram_write           (ram_write),
      .ram_write_line      (ram_write_line),
      .read_line_mask      (read_line_mask),
      .read_line_error     (read_line_error),
      .client_read         (client_read),
      .ram_read_line       (ram_read_line),
      .ram_read_data       (ram_read_data),
      .read_return         (read_return),
      .read_mask           (read_mask),
      .read_error          (read_error)
  );

  // client read data, one bus with a valid per client
  always_comb begin
    db_mem_rd_data = '{
        valid: read_return[READ_MEMORY],
        data: ram_read_data,
        mask: read_mask,
        error: read_error
    };
    db_alu_rd_data = '{
        valid: read_return[READ_ALU],
        data: ram_read_data,
        mask: read_mask,
        error: read_error
    };
    db_io_rd_data = '{
        valid: read_return[READ_IO],
        data: ram_read_data,
        mask: read_mask,
        error: read_error
    };
  end

  // bypass entry, the fill itself
  always_comb begin
    bypass_entry = '0;
    bypass_entry.msg.opcode = mem_db_fill.direct_cmd.opcode;
    bypass_entry.msg.dst = mem_db_fill.direct_cmd.dst;
    bypass_entry.msg.txn_id = mem_db_fill.direct_cmd.txn_id;
    bypass_entry.msg.hid = mem_db_fill.direct_cmd.hid;
    bypass_entry.msg.data = mem_db_fill.data;
    bypass_entry.msg.error = bypass_error;
    bypass_entry.sent_hid = mem_db_fill.direct_cmd.hid;
  end

  // dat out
  mhn_db_dat_out u_dat_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trk_db_datout_valid (trk_db_datout_valid),
      .trk_db_datout       (trk_db_datout),
      .db_trk_datout_ready (db_trk_datout_ready),
      .db_trk_sent         (db_trk_sent),
      .direct_push         (direct_push),
      .direct_cmd          (direct_cmd),
      .bypass_valid        (bypass_valid),
      .bypass_entry        (bypass_entry),
      .dat_out_idle        (dat_out_idle),
      .read_request        (dat_out_read_request),
      .read_line           (dat_out_read_line),
      .read_grant          (dat_out_read_grant),
      .ram_read_data       (ram_read_data),
      .read_error          (read_error),
      .dat_out_valid       (dat_out_valid),
      .dat_out_ready       (dat_out_ready),
      .dat_out_msg         (dat_out_msg),
      .release_line        (dat_out_release),
      .db_trc_tap_dat_out  (db_trc_tap_dat_out),
      .db_trc_query_dat_out(db_trc_query_dat_out)
  );

endmodule
