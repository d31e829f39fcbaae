module mhn_tracker_table
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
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
    output logic trk_snp_pull_taken,
    output logic [CLUSTERS-1:0] trk_snp_pulled,
    input ack_status_t [TRACKERS-1:0] snp_trk_status,
    input hid_event_t [1:0] snp_trk_compack,
    input logic [1:0][CLUSTER_W-1:0] snp_trk_compack_src,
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
    input logic ing_trk_rsp_left,

    // trace
    output trace_tap_t trk_trc_tap_accept,
    output trace_tap_t trk_trc_tap_bi_accept,
    input line_req_t trc_trk_snap_req,
    output snap_stream_t trk_trc_snap,

    // ras
    output ras_event_t [RSP_IN_LANES-1:0] trk_reg_ras
);

  chain_view_t [TRACKERS-1:0] chain_view;
  logic remove_valid;
  logic [ENTRY_W-1:0] remove_entry;
  logic [TRACKER_W-1:0] alloc_index;
  logic alloc_linked;
  logic alloc_pulled;
  logic [TRACKERS-1:0] head;
  logic [TRACKERS-1:0] head_next;
  logic release_valid;
  logic [ENTRY_W-1:0] release_entry;
  logic demote_valid;
  logic [ENTRY_W-1:0] demote_entry;
  logic [TRACKERS-1:0] pull_mark;
  hid_event_t owner_pulled;
  logic [TRACKERS-1:0] issue;
  logic [TRACKERS-1:0] wake_grant;

  mhn_trk_search u_search (
      .clk(clk),
      .rst_n(rst_n),
      .ing_trk_search_i1(ing_trk_search_i1),
      .trk_ing_cam_i2(trk_ing_cam_i2),
      .ing_trk_alloc_i2(ing_trk_alloc_i2),
      .trk_sf_lookup_valid(trk_sf_lookup_valid),
      .trk_sf_lookup(trk_sf_lookup),
      .sf_trk_lookup_ready(sf_trk_lookup_ready),
      .bi_trk_slot_create(bi_trk_slot_create),
      .trk_bi_slot_start(trk_bi_slot_start),
      .snp_trk_pull(snp_trk_pull),
      .trk_snp_pull_taken(trk_snp_pull_taken),
      .trk_snp_pulled(trk_snp_pulled),
      .trk_trc_tap_accept(trk_trc_tap_accept),
      .trk_trc_tap_bi_accept(trk_trc_tap_bi_accept),
      .trc_trk_snap_req(trc_trk_snap_req),
      .trk_trc_snap(trk_trc_snap),
      .view(chain_view),
      .remove_valid(remove_valid),
      .remove_entry(remove_entry),
      .alloc_index(alloc_index),
      .alloc_linked(alloc_linked),
      .alloc_pulled(alloc_pulled),
      .head(head),
      .head_next(head_next),
      .release_valid(release_valid),
      .release_entry(release_entry),
      .demote_valid(demote_valid),
      .demote_entry(demote_entry),
      .pull_mark(pull_mark),
      .owner_pulled(owner_pulled),
      .issue(issue),
      .wake_grant(wake_grant)
  );

  mhn_trk_progress u_progress (
      .clk(clk),
      .rst_n(rst_n),
      .ing_trk_alloc_i2(ing_trk_alloc_i2),
      .trk_ing_free(trk_ing_free),
      .sf_trk_result(sf_trk_result),
      .bi_trk_slot_create(bi_trk_slot_create),
      .bi_trk_slot_done(bi_trk_slot_done),
      .trk_snp_req_valid(trk_snp_req_valid),
      .trk_snp_req(trk_snp_req),
      .snp_trk_req_ready(snp_trk_req_ready),
      .snp_trk_pull(snp_trk_pull),
      .snp_trk_status(snp_trk_status),
      .snp_trk_compack(snp_trk_compack),
      .snp_trk_compack_src(snp_trk_compack_src),
      .trk_snp_expect_data(trk_snp_expect_data),
      .trk_db_alloc(trk_db_alloc),
      .db_trk_alloc_ready(db_trk_alloc_ready),
      .db_trk_alloc_line(db_trk_alloc_line),
      .trk_db_release(trk_db_release),
      .trk_db_datout_valid(trk_db_datout_valid),
      .trk_db_datout(trk_db_datout),
      .db_trk_datout_ready(db_trk_datout_ready),
      .db_trk_sent(db_trk_sent),
      .db_trk_fill(db_trk_fill),
      .trk_mem_rd_valid(trk_mem_rd_valid),
      .trk_mem_rd(trk_mem_rd),
      .mem_trk_rd_ready(mem_trk_rd_ready),
      .trk_mem_wr_valid(trk_mem_wr_valid),
      .trk_mem_wr(trk_mem_wr),
      .mem_trk_wr_ready(mem_trk_wr_ready),
      .mem_wr_handed(mem_wr_handed),
      .trk_alu_req_valid(trk_alu_req_valid),
      .trk_alu_req(trk_alu_req),
      .alu_trk_req_ready(alu_trk_req_ready),
      .alu_trk_done(alu_trk_done),
      .trk_io_done(trk_io_done),
      .trk_ing_rsp_valid(trk_ing_rsp_valid),
      .trk_ing_rsp(trk_ing_rsp),
      .ing_trk_rsp_ready(ing_trk_rsp_ready),
      .ing_trk_rsp_left(ing_trk_rsp_left),
      .trk_reg_ras(trk_reg_ras),
      .alloc_index(alloc_index),
      .alloc_linked(alloc_linked),
      .alloc_pulled(alloc_pulled),
      .head(head),
      .head_next(head_next),
      .release_valid(release_valid),
      .release_entry(release_entry),
      .demote_valid(demote_valid),
      .demote_entry(demote_entry),
      .pull_mark(pull_mark),
      .owner_pulled(owner_pulled),
      .issue(issue),
      .wake_grant(wake_grant),
      .chain_view(chain_view),
      .remove_valid(remove_valid),
      .remove_entry(remove_entry)
  );

endmodule
