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
    output trace_tap_t db_trc_tap_dat_in,
    output trace_tap_t db_trc_tap_dat_out,
    output trace_query_t db_trc_query_dat_out,
    output ras_event_t db_reg_ras
);

  localparam int unsigned CLIENT_INDEX_W = $clog2(READ_CLIENTS);

  // line state
  db_alloc_req_t [ALLOC_PORTS-1:0] alloc_req;
  logic [ALLOC_PORTS-1:0] alloc_ready;
  logic [ALLOC_PORTS-1:0][DB_LINE_W-1:0] alloc_line;
  db_release_t [RELEASE_PORTS-1:0] release_req;
  logic fill_alloc_want;
  logic fill_alloc_ok;
  logic [DB_LINE_W-1:0] fill_alloc_line;
  logic fill_alloc_take;
  logic [TXN_W-1:0] match_hid;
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
  logic [DB_LINES-1:0][MASK_W-1:0] line_mask;
  logic [DB_LINES-1:0] line_error;

  // write pipeline and dat out
  logic dat_out_idle;
  logic [DIRECT_COUNT_W-1:0] direct_count;
  logic bypass_valid;
  out_entry_t bypass_entry;
  logic direct_push;
  dat_out_cmd_t direct_cmd;
  logic merge_read;
  logic [DB_LINE_W-1:0] merge_read_line;
  logic ram_write;
  logic [DB_LINE_W-1:0] ram_write_line;
  logic [DATA_W-1:0] ram_write_data;
  logic w1_valid;
  logic [DB_LINE_W-1:0] w1_line;
  logic w2_valid;
  logic [DB_LINE_W-1:0] w2_line;
  logic dat_out_read_request;
  logic [DB_LINE_W-1:0] dat_out_read_line;
  db_release_t dat_out_release;

  // read port
  logic [READ_CLIENTS-1:0] client_valid;
  logic [READ_CLIENTS-1:0][DB_LINE_W-1:0] client_line;
  logic [READ_CLIENTS-1:0] client_request;
  logic [READ_CLIENTS-1:0] client_grant;
  logic [CLIENT_INDEX_W-1:0] client_grant_index;
  logic client_grant_valid;
  logic client_read;
  logic ram_read;
  logic [DB_LINE_W-1:0] ram_read_line;
  logic [DATA_W-1:0] ram_read_data;
  logic [READ_CLIENTS-1:0] read_return_q;
  logic [MASK_W-1:0] read_mask_q;
  logic read_error_q;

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
      .match_hid      (match_hid),
      .match_found    (match_found),
      .match_line     (match_line),
      .match_landed   (match_landed),
      .land_valid     (land_valid),
      .land_line      (land_line),
      .update         (update),
      .line_free      (line_free),
      .line_mask      (line_mask),
      .line_error     (line_error)
  );

  // writes
  mhn_db_write u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .dat_in_valid     (dat_in_valid),
      .dat_in_msg       (dat_in_msg),
      .db_snp_dat_in    (db_snp_dat_in),
      .match_hid        (match_hid),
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
      .direct_count     (direct_count),
      .bypass_valid     (bypass_valid),
      .bypass_entry     (bypass_entry),
      .direct_push      (direct_push),
      .direct_cmd       (direct_cmd),
      .alu_db_wr        (alu_db_wr),
      .db_alu_wr_ready  (db_alu_wr_ready),
      .io_db_wr         (io_db_wr),
      .db_io_wr_ready   (db_io_wr_ready),
      .line_mask        (line_mask),
      .line_error       (line_error),
      .update           (update),
      .merge_read       (merge_read),
      .merge_read_line  (merge_read_line),
      .ram_read_data    (ram_read_data),
      .ram_write        (ram_write),
      .ram_write_line   (ram_write_line),
      .ram_write_data   (ram_write_data),
      .w1_valid         (w1_valid),
      .w1_line          (w1_line),
      .w2_valid         (w2_valid),
      .w2_line          (w2_line),
      .db_trc_tap_dat_in(db_trc_tap_dat_in),
      .db_reg_ras       (db_reg_ras)
  );

  // read port: the merge read first, then the clients in turn
  // A client read of a line that w1 or w2 is about to write waits, so it
  // never sees the ram's old word.
  always_comb begin
    client_valid[READ_DAT_OUT] = dat_out_read_request;
    client_line[READ_DAT_OUT] = dat_out_read_line;
    client_valid[READ_MEMORY] = mem_db_rd.valid;
    client_line[READ_MEMORY] = mem_db_rd.line;
    client_valid[READ_ALU] = alu_db_rd.valid;
    client_line[READ_ALU] = alu_db_rd.line;
    client_valid[READ_IO] = io_db_rd.valid;
    client_line[READ_IO] = io_db_rd.line;
    for (int client = 0; client < READ_CLIENTS; client++) begin
      client_request[client] = client_valid[client] && !merge_read &&
          !(w1_valid && (w1_line == client_line[client])) &&
          !(w2_valid && (w2_line == client_line[client]));
    end
  end

  mhn_rr_arbiter #(
      .N(READ_CLIENTS)
  ) u_read_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (client_request),
      .advance    (client_read),
      .grant      (client_grant),
      .grant_index(client_grant_index),
      .grant_valid(client_grant_valid)
  );

  assign client_read = client_grant_valid;
  assign ram_read = merge_read || client_read;
  assign ram_read_line = merge_read ? merge_read_line : client_line[client_grant_index];
  assign db_mem_rd_ready = client_grant[READ_MEMORY];
  assign db_alu_rd_ready = client_grant[READ_ALU];
  assign db_io_rd_ready = client_grant[READ_IO];

  mhn_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DB_LINES)
  ) u_ram (
      .clk         (clk),
      .read_enable (ram_read),
      .read_addr   (ram_read_line),
      .read_data   (ram_read_data),
      .write_enable(ram_write),
      .write_addr  (ram_write_line),
      .write_data  (ram_write_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_return_q <= '0;
    end else begin
      read_return_q <= client_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (client_read) begin
      read_mask_q  <= line_mask[ram_read_line];
      read_error_q <= line_error[ram_read_line];
    end
  end

  always_comb begin
    db_mem_rd_data = '{
        valid: read_return_q[READ_MEMORY],
        data: ram_read_data,
        mask: read_mask_q,
        error: read_error_q
    };
    db_alu_rd_data = '{
        valid: read_return_q[READ_ALU],
        data: ram_read_data,
        mask: read_mask_q,
        error: read_error_q
    };
    db_io_rd_data = '{
        valid: read_return_q[READ_IO],
        data: ram_read_data,
        mask: read_mask_q,
        error: read_error_q
    };
  end

  // dat out
  mhn_db_dat_out u_dat_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .trk_db_datout_valid(trk_db_datout_valid),
      .trk_db_datout      (trk_db_datout),
      .db_trk_datout_ready(db_trk_datout_ready),
      .db_trk_sent        (db_trk_sent),
      .direct_push        (direct_push),
      .direct_cmd         (direct_cmd),
      .direct_count       (direct_count),
      .bypass_valid       (bypass_valid),
      .bypass_entry       (bypass_entry),
      .dat_out_idle       (dat_out_idle),
      .read_request       (dat_out_read_request),
      .read_line          (dat_out_read_line),
      .read_grant         (client_grant[READ_DAT_OUT]),
      .ram_read_data      (ram_read_data),
      .read_error         (read_error_q),
      .dat_out_valid      (dat_out_valid),
      .dat_out_ready      (dat_out_ready),
      .dat_out_msg        (dat_out_msg),
      .release_line       (dat_out_release),
      .db_trc_tap_dat_out (db_trc_tap_dat_out),
      .db_trc_query_dat_out(db_trc_query_dat_out)
  );

endmodule
