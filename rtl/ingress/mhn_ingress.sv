module mhn_ingress
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // req port
    input logic req_valid,
    output logic req_ready,
    input req_msg_t req_msg,

    // i/o line requests
    input logic io_ing_req_valid,
    input io_req_t io_ing_req,
    output logic ing_io_req_ready,
    output io_admit_t ing_io_admit,
    output logic ing_io_credit,

    // configuration
    input logic sf_init_done,
    input admit_cfg_t reg_ing_cfg,

    // tracker table
    output cam_search_t ing_trk_search_i1,
    input cam_result_t trk_ing_cam_i2,
    output alloc_req_t ing_trk_alloc_i2,
    input tracker_free_t trk_ing_free,

    // writeback classification
    output inv_query_t ing_snp_inv_query_i2,
    input logic snp_ing_inv_pending_i2,
    input logic snp_ing_inv_data_i2,
    output inv_query_t ing_snp_forced_wb_i2,

    // rsp out
    input logic trk_ing_rsp_valid,
    input rsp_out_msg_t trk_ing_rsp,
    output logic ing_trk_rsp_ready,
    output logic rsp_out_valid,
    input logic rsp_out_ready,
    output rsp_out_msg_t rsp_out_msg,

    // trace and ras
    output trace_tap_t ing_trc_tap_req,
    output trace_tap_t ing_trc_tap_rsp_out,
    output ras_event_t ing_reg_ras
);

  assign req_ready = '0;
  assign ing_io_req_ready = '0;
  assign ing_io_admit = '0;
  assign ing_io_credit = '0;
  assign ing_trk_search_i1 = '0;
  assign ing_trk_alloc_i2 = '0;
  assign ing_snp_inv_query_i2 = '0;
  assign ing_snp_forced_wb_i2 = '0;
  assign ing_trk_rsp_ready = '0;
  assign rsp_out_valid = '0;
  assign rsp_out_msg = '0;
  assign ing_trc_tap_req = '0;
  assign ing_trc_tap_rsp_out = '0;
  assign ing_reg_ras = '0;

endmodule
