module mhn_bi_engine
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // evictions
    input evict_t sf_bi_evict,
    output logic [BI_SLOTS-1:0] bi_sf_slot_valid,
    output logic [BI_SLOTS-1:0][LINE_ADDR_W-1:0] bi_sf_slot_line,
    output logic bi_sf_free_valid,
    output logic [BI_SLOT_W-1:0] bi_sf_free_slot,

    // chain linkage
    output slot_create_t bi_trk_slot_create,
    input  slot_event_t  trk_bi_slot_start,
    output slot_event_t  bi_trk_slot_done,

    // snoops
    output logic bi_snp_req_valid,
    output snoop_req_t bi_snp_req,
    input logic snp_bi_req_ready,
    input ack_status_t [BI_SLOTS-1:0] snp_bi_status,

    // data buffer
    output db_alloc_req_t bi_db_alloc,
    input logic db_bi_alloc_ready,
    input logic [DB_LINE_W-1:0] db_bi_alloc_line,
    output db_release_t bi_db_release,

    // memory writes
    output logic bi_mem_wr_valid,
    output mem_write_req_t bi_mem_wr,
    input logic mem_bi_wr_ready,
    input hid_event_t mem_wr_handed
);

  assign bi_sf_slot_valid = '0;
  assign bi_sf_slot_line = '0;
  assign bi_sf_free_valid = '0;
  assign bi_sf_free_slot = '0;
  assign bi_trk_slot_create = '0;
  assign bi_trk_slot_done = '0;
  assign bi_snp_req_valid = '0;
  assign bi_snp_req = '0;
  assign bi_db_alloc = '0;
  assign bi_db_release = '0;
  assign bi_mem_wr_valid = '0;
  assign bi_mem_wr = '0;

endmodule
