module mhn_tracker_table
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ingress
    input cam_search_t ing_trk_search_i1,
    output cam_result_t trk_ing_cam_i2,
    input alloc_req_t ing_trk_alloc_i2,
    output tracker_free_t trk_ing_free,

    // filter pipeline
    output logic trk_sf_lookup_valid,
    output lookup_req_t trk_sf_lookup,
    input logic sf_trk_lookup_ready,
    input lookup_result_t sf_trk_result,

    // back-invalidation slots
    input  slot_create_t bi_trk_slot_create,
    output slot_event_t  trk_bi_slot_start,
    input  slot_event_t  bi_trk_slot_done,

    // snoop dispatcher
    output logic trk_snp_req_valid,
    output snoop_req_t trk_snp_req,
    input logic snp_trk_req_ready,
    input wb_pull_search_t snp_trk_pull,
    output logic [CLUSTERS-1:0] trk_snp_pulled,
    input ack_status_t [TRACKERS-1:0] snp_trk_status,
    input hid_event_t [1:0] snp_trk_compack,
    output hid_event_t trk_snp_expect_data,

    // data buffer
    output db_alloc_req_t trk_db_alloc,
    input logic db_trk_alloc_ready,
    input logic [DB_LINE_W-1:0] db_trk_alloc_line,
    output db_release_t trk_db_release,
    output logic trk_db_datout_valid,
    output dat_out_cmd_t trk_db_datout,
    input logic db_trk_datout_ready,
    input hid_event_t db_trk_sent,
    input db_fill_t db_trk_fill,

    // memory master
    output logic trk_mem_rd_valid,
    output mem_read_req_t trk_mem_rd,
    input logic mem_trk_rd_ready,
    output logic trk_mem_wr_valid,
    output mem_write_req_t trk_mem_wr,
    input logic mem_trk_wr_ready,
    input hid_event_t mem_wr_handed,

    // atomics
    output logic trk_alu_req_valid,
    output alu_req_t trk_alu_req,
    input logic alu_trk_req_ready,
    input alu_done_t alu_trk_done,

    // i/o completions
    output io_done_t trk_io_done,

    // rsp out
    output logic trk_ing_rsp_valid,
    output rsp_out_msg_t trk_ing_rsp,
    input logic ing_trk_rsp_ready,

    // trace
    output trace_tap_t trk_trc_tap_accept,
    output trace_tap_t trk_trc_tap_bi_accept,
    input line_req_t trc_trk_snap_req,
    output snap_entry_t [TRACE_SNAP_ENTRIES-1:0] trk_trc_snap,

    // ras
    output ras_event_t trk_reg_ras
);

  assign trk_ing_cam_i2 = '0;
  assign trk_ing_free = '0;
  assign trk_sf_lookup_valid = '0;
  assign trk_sf_lookup = '0;
  assign trk_bi_slot_start = '0;
  assign trk_snp_req_valid = '0;
  assign trk_snp_req = '0;
  assign trk_snp_pulled = '0;
  assign trk_snp_expect_data = '0;
  assign trk_db_alloc = '0;
  assign trk_db_release = '0;
  assign trk_db_datout_valid = '0;
  assign trk_db_datout = '0;
  assign trk_mem_rd_valid = '0;
  assign trk_mem_rd = '0;
  assign trk_mem_wr_valid = '0;
  assign trk_mem_wr = '0;
  assign trk_alu_req_valid = '0;
  assign trk_alu_req = '0;
  assign trk_io_done = '0;
  assign trk_ing_rsp_valid = '0;
  assign trk_ing_rsp = '0;
  assign trk_trc_tap_accept = '0;
  assign trk_trc_tap_bi_accept = '0;
  assign trk_trc_snap = '0;
  assign trk_reg_ras = '0;

endmodule
