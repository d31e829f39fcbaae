module mhn_sf_pipeline
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // lookups
    input logic trk_sf_lookup_valid,
    input lookup_req_t trk_sf_lookup,
    output logic sf_trk_lookup_ready,
    output lookup_result_t sf_trk_result,

    // configuration and status
    input way_masks_t reg_sf_way_masks,
    output logic sf_init_done,

    // back-invalidation
    output evict_t sf_bi_evict,
    input logic [BI_SLOTS-1:0] bi_sf_slot_valid,
    input logic [BI_SLOTS-1:0][LINE_ADDR_W-1:0] bi_sf_slot_line,
    input logic bi_sf_free_valid,
    input logic [BI_SLOT_W-1:0] bi_sf_free_slot,

    // debug read
    input line_req_t trc_sf_debug_req,
    output sf_debug_rsp_t sf_trc_debug_rsp,

    // ras
    output ras_event_t sf_reg_ras
);

  assign sf_trk_lookup_ready = '0;
  assign sf_trk_result = '0;
  assign sf_init_done = '0;
  assign sf_bi_evict = '0;
  assign sf_trc_debug_rsp = '0;
  assign sf_reg_ras = '0;

endmodule
