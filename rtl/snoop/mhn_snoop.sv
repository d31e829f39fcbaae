module mhn_snoop
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // snoop requests
    input logic trk_snp_req_valid,
    input snoop_req_t trk_snp_req,
    output logic snp_trk_req_ready,
    input logic bi_snp_req_valid,
    input snoop_req_t bi_snp_req,
    output logic snp_bi_req_ready,

    // waiting writebacks
    output wb_pull_search_t snp_trk_pull,
    input logic [CLUSTERS-1:0] trk_snp_pulled,

    // snp port
    output logic snp_valid,
    input logic snp_ready,
    output snp_msg_t snp_msg,

    // rsp in port
    output logic rsp_in_ready,
    input rsp_in_msg_t [1:0] rsp_in_msg,

    // acknowledgment status
    output ack_status_t [TRACKERS-1:0] snp_trk_status,
    output ack_status_t [BI_SLOTS-1:0] snp_bi_status,
    output hid_event_t [1:0] snp_trk_compack,
    input hid_event_t trk_snp_expect_data,
    input hid_event_t db_snp_dat_in,

    // writeback classification
    input inv_query_t ing_snp_inv_query_i2,
    output logic snp_ing_inv_pending_i2,
    output logic snp_ing_inv_data_i2,
    input inv_query_t ing_snp_forced_wb_i2,

    // trace and ras
    output trace_tap_t snp_trc_tap_snp,
    output trace_tap_t [1:0] snp_trc_tap_rsp_in,
    output ras_event_t snp_reg_ras
);

  assign snp_trk_req_ready = '0;
  assign snp_bi_req_ready = '0;
  assign snp_trk_pull = '0;
  assign snp_valid = '0;
  assign snp_msg = '0;
  assign rsp_in_ready = '0;
  assign snp_trk_status = '0;
  assign snp_bi_status = '0;
  assign snp_trk_compack = '0;
  assign snp_ing_inv_pending_i2 = '0;
  assign snp_ing_inv_data_i2 = '0;
  assign snp_trc_tap_snp = '0;
  assign snp_trc_tap_rsp_in = '0;
  assign snp_reg_ras = '0;

endmodule
