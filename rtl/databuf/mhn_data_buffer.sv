module mhn_data_buffer
  import mhn_pkg::*;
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
    output ras_event_t db_reg_ras
);

  assign db_trk_alloc_ready = '0;
  assign db_trk_alloc_line = '0;
  assign db_bi_alloc_ready = '0;
  assign db_bi_alloc_line = '0;
  assign db_io_alloc_ready = '0;
  assign db_io_alloc_line = '0;
  assign dat_in_ready = '0;
  assign db_snp_dat_in = '0;
  assign db_mem_fill_ready = '0;
  assign db_trk_fill = '0;
  assign db_trk_datout_ready = '0;
  assign db_trk_sent = '0;
  assign dat_out_valid = '0;
  assign dat_out_msg = '0;
  assign db_mem_rd_ready = '0;
  assign db_mem_rd_data = '0;
  assign db_alu_rd_ready = '0;
  assign db_alu_rd_data = '0;
  assign db_io_rd_ready = '0;
  assign db_io_rd_data = '0;
  assign db_alu_wr_ready = '0;
  assign db_io_wr_ready = '0;
  assign db_trc_tap_dat_in = '0;
  assign db_trc_tap_dat_out = '0;
  assign db_reg_ras = '0;

endmodule
