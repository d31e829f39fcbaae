module mhn_slice
  import mhn_pkg::*;
(
    // clock, reset and straps
    input logic clk,
    input logic rst_n,
    input logic [1:0] strap_slice_id,
    output logic irq,

    // req
    input logic req_valid,
    output logic req_ready,
    input logic [3:0] req_opcode,
    input logic [CLUSTER_W-1:0] req_src,
    input logic [TXN_W-1:0] req_txn_id,
    input logic [ADDR_W-1:0] req_addr,
    input logic req_credited,
    input logic [3:0] req_amo_op,
    input logic req_amo_size,
    input logic [OPERAND_W-1:0] req_operand,

    // snp
    output logic snp_valid,
    input logic snp_ready,
    output logic [1:0] snp_opcode,
    output logic [CLUSTERS-1:0] snp_targets,
    output logic [TXN_W-1:0] snp_txn_id,
    output logic [ADDR_W-1:0] snp_addr,
    output logic snp_fwd_home,
    output logic [CLUSTER_W-1:0] snp_fwd_cluster,
    output logic [TXN_W-1:0] snp_fwd_txn_id,

    // rsp in, two lanes
    output logic rsp_in_ready,
    input logic rsp_in0_valid,
    input logic [2:0] rsp_in0_opcode,
    input logic [CLUSTER_W-1:0] rsp_in0_src,
    input logic [TXN_W-1:0] rsp_in0_txn_id,
    input logic rsp_in1_valid,
    input logic [2:0] rsp_in1_opcode,
    input logic [CLUSTER_W-1:0] rsp_in1_src,
    input logic [TXN_W-1:0] rsp_in1_txn_id,

    // dat in
    input logic dat_in_valid,
    output logic dat_in_ready,
    input logic [CLUSTER_W-1:0] dat_in_src,
    input logic [TXN_W-1:0] dat_in_txn_id,
    input logic [DATA_W-1:0] dat_in_data,

    // rsp out
    output logic rsp_out_valid,
    input logic rsp_out_ready,
    output logic [2:0] rsp_out_opcode,
    output logic [CLUSTER_W-1:0] rsp_out_dst,
    output logic [TXN_W-1:0] rsp_out_txn_id,
    output logic [TXN_W-1:0] rsp_out_home_txn_id,
    output logic rsp_out_inv_valid,
    output logic [TXN_W-1:0] rsp_out_inv_txn_id,

    // dat out
    output logic dat_out_valid,
    input logic dat_out_ready,
    output logic [1:0] dat_out_opcode,
    output logic [CLUSTER_W-1:0] dat_out_dst,
    output logic [TXN_W-1:0] dat_out_txn_id,
    output logic [TXN_W-1:0] dat_out_home_txn_id,
    output logic [DATA_W-1:0] dat_out_data,
    output logic dat_out_error,

    // memory axi4 master
    output logic [MEM_ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [MEM_ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [DATA_W-1:0] m_axi_wdata,
    output logic [MASK_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [MEM_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [MEM_ID_W-1:0] m_axi_rid,
    input logic [DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    // i/o axi4 slave
    input logic [IO_ID_W-1:0] s_axi_awid,
    input logic [ADDR_W-1:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic [2:0] s_axi_awsize,
    input logic [1:0] s_axi_awburst,
    input logic s_axi_awlock,
    input logic [3:0] s_axi_awcache,
    input logic [2:0] s_axi_awprot,
    input logic s_axi_awvalid,
    output logic s_axi_awready,
    input logic [IO_ID_W-1:0] s_axi_arid,
    input logic [ADDR_W-1:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    input logic s_axi_arlock,
    input logic [3:0] s_axi_arcache,
    input logic [2:0] s_axi_arprot,
    input logic s_axi_arvalid,
    output logic s_axi_arready,
    input logic [IO_DATA_W-1:0] s_axi_wdata,
    input logic [IO_STRB_W-1:0] s_axi_wstrb,
    input logic s_axi_wlast,
    input logic s_axi_wvalid,
    output logic s_axi_wready,
    output logic [IO_ID_W-1:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    output logic s_axi_bvalid,
    input logic s_axi_bready,
    output logic [IO_ID_W-1:0] s_axi_rid,
    output logic [IO_DATA_W-1:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,
    output logic s_axi_rvalid,
    input logic s_axi_rready,

    // apb4
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr
);

  logic rst_sync_n;
  req_msg_t req_msg;
  logic io_ing_req_valid;
  io_req_t io_ing_req;
  logic ing_io_req_ready;
  io_admit_t ing_io_admit;
  logic ing_io_credit;
  logic sf_init_done;
  admit_cfg_t reg_ing_cfg;
  cam_search_t ing_trk_search_i1;
  cam_result_t trk_ing_cam_i2;
  alloc_req_t ing_trk_alloc_i2;
  tracker_free_t trk_ing_free;
  inv_query_t ing_snp_inv_query_i2;
  logic snp_ing_inv_pending_i2;
  logic snp_ing_inv_data_i2;
  inv_query_t ing_snp_forced_wb_i2;
  logic trk_ing_rsp_valid;
  rsp_out_msg_t trk_ing_rsp;
  logic ing_trk_rsp_ready;
  logic ing_trk_rsp_left;
  /* verilator lint_off UNUSEDSIGNAL */
  // the sending tracker is used by the trace inside ingress, not on the port
  rsp_out_msg_t rsp_out_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  trace_tap_t ing_trc_tap_req;
  trace_tap_t ing_trc_tap_rsp_out;
  trace_req_error_t ing_trc_req_error;
  trace_query_t ing_trc_query_rsp_out;
  ras_event_t ing_reg_ras;
  logic trk_sf_lookup_valid;
  lookup_req_t trk_sf_lookup;
  logic sf_trk_lookup_ready;
  lookup_result_t sf_trk_result;
  slot_create_t bi_trk_slot_create;
  slot_event_t trk_bi_slot_start;
  slot_event_t bi_trk_slot_done;
  logic trk_snp_req_valid;
  snoop_req_t trk_snp_req;
  logic snp_trk_req_ready;
  wb_pull_search_t snp_trk_pull;
  logic trk_snp_pull_taken;
  logic [CLUSTERS-1:0] trk_snp_pulled;
  ack_status_t [TRACKERS-1:0] snp_trk_status;
  hid_event_t [1:0] snp_trk_compack;
  logic [1:0][CLUSTER_W-1:0] snp_trk_compack_src;
  hid_event_t trk_snp_expect_data;
  db_alloc_req_t trk_db_alloc;
  logic db_trk_alloc_ready;
  logic [DB_LINE_W-1:0] db_trk_alloc_line;
  db_release_t trk_db_release;
  logic trk_db_datout_valid;
  dat_out_cmd_t trk_db_datout;
  logic db_trk_datout_ready;
  hid_event_t db_trk_sent;
  db_fill_t db_trk_fill;
  logic trk_mem_rd_valid;
  mem_read_req_t trk_mem_rd;
  logic mem_trk_rd_ready;
  logic trk_mem_wr_valid;
  mem_write_req_t trk_mem_wr;
  logic mem_trk_wr_ready;
  hid_event_t mem_wr_handed;
  mem_io_b_t mem_io_b;
  logic trk_alu_req_valid;
  alu_req_t trk_alu_req;
  logic alu_trk_req_ready;
  alu_done_t alu_trk_done;
  io_done_t trk_io_done;
  trace_tap_t trk_trc_tap_accept;
  trace_tap_t trk_trc_tap_bi_accept;
  line_req_t trc_trk_snap_req;
  snap_stream_t trk_trc_snap;
  ras_event_t [RSP_IN_LANES-1:0] trk_reg_ras;
  way_masks_t reg_sf_way_masks;
  evict_t sf_bi_evict;
  logic [BI_SLOTS-1:0] bi_sf_slot_valid;
  logic [BI_SLOTS-1:0][LINE_ADDR_W-1:0] bi_sf_slot_line;
  logic bi_sf_free_valid;
  logic [BI_SLOT_W-1:0] bi_sf_free_slot;
  line_req_t trc_sf_debug_req;
  sf_debug_rsp_t sf_trc_debug_rsp;
  ras_event_t sf_reg_ras;
  logic bi_snp_req_valid;
  snoop_req_t bi_snp_req;
  logic snp_bi_req_ready;
  ack_status_t [BI_SLOTS-1:0] snp_bi_status;
  db_alloc_req_t bi_db_alloc;
  logic db_bi_alloc_ready;
  logic [DB_LINE_W-1:0] db_bi_alloc_line;
  db_release_t bi_db_release;
  logic bi_mem_wr_valid;
  mem_write_req_t bi_mem_wr;
  logic mem_bi_wr_ready;
  snp_msg_t snp_msg;
  rsp_in_msg_t [1:0] rsp_in_msg;
  hid_event_t db_snp_dat_in;
  trace_tap_t snp_trc_tap_snp;
  trace_tap_t [1:0] snp_trc_tap_rsp_in;
  ras_event_t [RSP_IN_LANES-1:0] snp_reg_ras;
  db_alloc_req_t io_db_alloc;
  logic db_io_alloc_ready;
  logic [DB_LINE_W-1:0] db_io_alloc_line;
  db_release_t io_db_release;
  db_release_t mem_db_release;
  dat_in_msg_t dat_in_msg;
  logic mem_db_fill_valid;
  mem_fill_t mem_db_fill;
  logic db_mem_fill_ready;
  dat_out_msg_t dat_out_msg;
  db_read_req_t mem_db_rd;
  logic db_mem_rd_ready;
  db_read_data_t db_mem_rd_data;
  db_read_req_t alu_db_rd;
  logic db_alu_rd_ready;
  db_read_data_t db_alu_rd_data;
  db_read_req_t io_db_rd;
  logic db_io_rd_ready;
  db_read_data_t db_io_rd_data;
  db_write_t alu_db_wr;
  logic db_alu_wr_ready;
  db_write_t io_db_wr;
  logic db_io_wr_ready;
  trace_tap_t db_trc_tap_dat_in;
  trace_tap_t db_trc_tap_dat_out;
  trace_query_t db_trc_query_dat_out;
  ras_event_t db_reg_ras;
  trace_tap_t [3:0] mem_trc_tap;
  logic [TXN_W-1:0] mem_trc_wr_hid;
  trace_note_t trc_mem_wr_note;
  ras_event_t mem_reg_ras;
  trace_tap_t io_trc_tap_req;
  trace_tap_t io_trc_tap_rsp;
  trace_tap_t io_trc_tap_b;
  trace_reg_req_t reg_trc_req;
  trace_reg_rsp_t trc_reg_rsp;
  logic [TRACE_IRQ_W-1:0] trc_reg_irq;
  trace_tap_t [TAPS-1:0] trace_taps;
  trace_query_t [QUERIES-1:0] trace_queries;
  ras_event_t [RAS_SOURCES-1:0] ras_events;

  // reset
  mhn_reset_sync u_reset_sync (
      .clk(clk),
      .rst_async_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // cluster channels to messages
  assign req_msg = '{
          opcode: req_op_e'(req_opcode),
          requester: {1'b0, req_src},
          txn_id: req_txn_id,
          addr: req_addr,
          credited: req_credited,
          amo_op: amo_op_e'(req_amo_op),
          amo_size: req_amo_size,
          operand: req_operand
      };

  assign rsp_in_msg[0] = '{
          valid: rsp_in0_valid,
          opcode: rsp_in_op_e'(rsp_in0_opcode),
          src: rsp_in0_src,
          hid: rsp_in0_txn_id
      };
  assign rsp_in_msg[1] = '{
          valid: rsp_in1_valid,
          opcode: rsp_in_op_e'(rsp_in1_opcode),
          src: rsp_in1_src,
          hid: rsp_in1_txn_id
      };

  assign dat_in_msg = '{src: dat_in_src, hid: dat_in_txn_id, data: dat_in_data};

  assign snp_opcode = snp_msg.opcode;
  assign snp_targets = snp_msg.targets;
  assign snp_txn_id = snp_msg.hid;
  assign snp_addr = {snp_msg.line_addr, LINE_OFFSET_W'(0)};
  assign snp_fwd_home = snp_msg.fwd_home;
  assign snp_fwd_cluster = snp_msg.fwd_cluster;
  assign snp_fwd_txn_id = snp_msg.fwd_txn_id;

  assign rsp_out_opcode = rsp_out_msg.opcode;
  assign rsp_out_dst = rsp_out_msg.dst;
  assign rsp_out_txn_id = rsp_out_msg.txn_id;
  assign rsp_out_home_txn_id = rsp_out_msg.hid;
  assign rsp_out_inv_valid = rsp_out_msg.inv_valid;
  assign rsp_out_inv_txn_id = rsp_out_msg.inv_hid;

  assign dat_out_opcode = dat_out_msg.opcode;
  assign dat_out_dst = dat_out_msg.dst;
  assign dat_out_txn_id = dat_out_msg.txn_id;
  assign dat_out_home_txn_id = dat_out_msg.hid;
  assign dat_out_data = dat_out_msg.data;
  assign dat_out_error = dat_out_msg.error;

  // trace taps
  assign trace_taps[TAP_REQ] = ing_trc_tap_req;
  assign trace_taps[TAP_RSP_IN0] = snp_trc_tap_rsp_in[0];
  assign trace_taps[TAP_RSP_IN1] = snp_trc_tap_rsp_in[1];
  assign trace_taps[TAP_DAT_IN] = db_trc_tap_dat_in;
  assign trace_taps[TAP_IO_REQ] = io_trc_tap_req;
  assign trace_taps[TAP_SNP] = snp_trc_tap_snp;
  assign trace_taps[TAP_RSP_OUT] = ing_trc_tap_rsp_out;
  assign trace_taps[TAP_DAT_OUT] = db_trc_tap_dat_out;
  assign trace_taps[TAP_IO_RSP] = io_trc_tap_rsp;
  assign trace_taps[TAP_ACCEPT] = trk_trc_tap_accept;
  assign trace_taps[TAP_BI_ACCEPT] = trk_trc_tap_bi_accept;
  assign trace_taps[TAP_MEM_AR] = mem_trc_tap[0];
  assign trace_taps[TAP_MEM_AW] = mem_trc_tap[1];
  assign trace_taps[TAP_MEM_R] = mem_trc_tap[2];
  assign trace_taps[TAP_MEM_B] = mem_trc_tap[3];
  assign trace_taps[TAP_IO_B] = io_trc_tap_b;

  // home txn_ids in their handshake cycle, for the lines of the records
  assign trace_queries[QUERY_RSP_IN0] = '{valid: rsp_in_msg[0].valid, hid: rsp_in_msg[0].hid};
  assign trace_queries[QUERY_RSP_IN1] = '{valid: rsp_in_msg[1].valid, hid: rsp_in_msg[1].hid};
  assign trace_queries[QUERY_DAT_IN] = '{valid: dat_in_valid, hid: dat_in_txn_id};
  assign trace_queries[QUERY_RSP_OUT] = ing_trc_query_rsp_out;
  assign trace_queries[QUERY_DAT_OUT] = db_trc_query_dat_out;

  // error sources
  assign ras_events[RAS_SRC_INGRESS] = ing_reg_ras;
  assign ras_events[RAS_SRC_FILTER] = sf_reg_ras;
  assign ras_events[RAS_SRC_SNOOP] = snp_reg_ras[0];
  assign ras_events[RAS_SRC_SNOOP_LANE1] = snp_reg_ras[1];
  assign ras_events[RAS_SRC_DATA] = db_reg_ras;
  assign ras_events[RAS_SRC_MEMORY] = mem_reg_ras;
  assign ras_events[RAS_SRC_TRACKER] = trk_reg_ras[0];
  assign ras_events[RAS_SRC_TRACKER_LANE1] = trk_reg_ras[1];

  mhn_ingress u_ingress (
      .clk(clk),
      .rst_n(rst_sync_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_msg(req_msg),
      .io_ing_req_valid(io_ing_req_valid),
      .io_ing_req(io_ing_req),
      .ing_io_req_ready(ing_io_req_ready),
      .ing_io_admit(ing_io_admit),
      .ing_io_credit(ing_io_credit),
      .sf_init_done(sf_init_done),
      .reg_ing_cfg(reg_ing_cfg),
      .ing_trk_search_i1(ing_trk_search_i1),
      .trk_ing_cam_i2(trk_ing_cam_i2),
      .ing_trk_alloc_i2(ing_trk_alloc_i2),
      .trk_ing_free(trk_ing_free),
      .ing_snp_inv_query_i2(ing_snp_inv_query_i2),
      .snp_ing_inv_pending_i2(snp_ing_inv_pending_i2),
      .snp_ing_inv_data_i2(snp_ing_inv_data_i2),
      .ing_snp_forced_wb_i2(ing_snp_forced_wb_i2),
      .trk_ing_rsp_valid(trk_ing_rsp_valid),
      .trk_ing_rsp(trk_ing_rsp),
      .ing_trk_rsp_ready(ing_trk_rsp_ready),
      .ing_trk_rsp_left(ing_trk_rsp_left),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_ready(rsp_out_ready),
      .rsp_out_msg(rsp_out_msg),
      .ing_trc_tap_req(ing_trc_tap_req),
      .ing_trc_req_error(ing_trc_req_error),
      .ing_trc_tap_rsp_out(ing_trc_tap_rsp_out),
      .ing_trc_query_rsp_out(ing_trc_query_rsp_out),
      .ing_reg_ras(ing_reg_ras)
  );

  mhn_tracker_table u_tracker_table (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ing_trk_search_i1(ing_trk_search_i1),
      .trk_ing_cam_i2(trk_ing_cam_i2),
      .ing_trk_alloc_i2(ing_trk_alloc_i2),
      .trk_ing_free(trk_ing_free),
      .trk_sf_lookup_valid(trk_sf_lookup_valid),
      .trk_sf_lookup(trk_sf_lookup),
      .sf_trk_lookup_ready(sf_trk_lookup_ready),
      .sf_trk_result(sf_trk_result),
      .bi_trk_slot_create(bi_trk_slot_create),
      .trk_bi_slot_start(trk_bi_slot_start),
      .bi_trk_slot_done(bi_trk_slot_done),
      .trk_snp_req_valid(trk_snp_req_valid),
      .trk_snp_req(trk_snp_req),
      .snp_trk_req_ready(snp_trk_req_ready),
      .snp_trk_pull(snp_trk_pull),
      .trk_snp_pull_taken(trk_snp_pull_taken),
      .trk_snp_pulled(trk_snp_pulled),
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
      .trk_trc_tap_accept(trk_trc_tap_accept),
      .trk_trc_tap_bi_accept(trk_trc_tap_bi_accept),
      .trc_trk_snap_req(trc_trk_snap_req),
      .trk_trc_snap(trk_trc_snap),
      .trk_reg_ras(trk_reg_ras)
  );

  mhn_sf_pipeline u_sf_pipeline (
      .clk(clk),
      .rst_n(rst_sync_n),
      .trk_sf_lookup_valid(trk_sf_lookup_valid),
      .trk_sf_lookup(trk_sf_lookup),
      .sf_trk_lookup_ready(sf_trk_lookup_ready),
      .sf_trk_result(sf_trk_result),
      .reg_sf_way_masks(reg_sf_way_masks),
      .sf_init_done(sf_init_done),
      .sf_bi_evict(sf_bi_evict),
      .bi_sf_slot_valid(bi_sf_slot_valid),
      .bi_sf_slot_line(bi_sf_slot_line),
      .bi_sf_free_valid(bi_sf_free_valid),
      .bi_sf_free_slot(bi_sf_free_slot),
      .trc_sf_debug_req(trc_sf_debug_req),
      .sf_trc_debug_rsp(sf_trc_debug_rsp),
      .sf_reg_ras(sf_reg_ras)
  );

  mhn_bi_engine u_bi_engine (
      .clk(clk),
      .rst_n(rst_sync_n),
      .sf_bi_evict(sf_bi_evict),
      .bi_sf_slot_valid(bi_sf_slot_valid),
      .bi_sf_slot_line(bi_sf_slot_line),
      .bi_sf_free_valid(bi_sf_free_valid),
      .bi_sf_free_slot(bi_sf_free_slot),
      .bi_trk_slot_create(bi_trk_slot_create),
      .trk_bi_slot_start(trk_bi_slot_start),
      .bi_trk_slot_done(bi_trk_slot_done),
      .bi_snp_req_valid(bi_snp_req_valid),
      .bi_snp_req(bi_snp_req),
      .snp_bi_req_ready(snp_bi_req_ready),
      .snp_bi_status(snp_bi_status),
      .bi_db_alloc(bi_db_alloc),
      .db_bi_alloc_ready(db_bi_alloc_ready),
      .db_bi_alloc_line(db_bi_alloc_line),
      .bi_db_release(bi_db_release),
      .bi_mem_wr_valid(bi_mem_wr_valid),
      .bi_mem_wr(bi_mem_wr),
      .mem_bi_wr_ready(mem_bi_wr_ready),
      .mem_wr_handed(mem_wr_handed)
  );

  mhn_snoop u_snoop (
      .clk(clk),
      .rst_n(rst_sync_n),
      .trk_snp_req_valid(trk_snp_req_valid),
      .trk_snp_req(trk_snp_req),
      .snp_trk_req_ready(snp_trk_req_ready),
      .bi_snp_req_valid(bi_snp_req_valid),
      .bi_snp_req(bi_snp_req),
      .snp_bi_req_ready(snp_bi_req_ready),
      .snp_trk_pull(snp_trk_pull),
      .trk_snp_pull_taken(trk_snp_pull_taken),
      .trk_snp_pulled(trk_snp_pulled),
      .snp_valid(snp_valid),
      .snp_ready(snp_ready),
      .snp_msg(snp_msg),
      .rsp_in_ready(rsp_in_ready),
      .rsp_in_msg(rsp_in_msg),
      .snp_trk_status(snp_trk_status),
      .snp_bi_status(snp_bi_status),
      .snp_trk_compack(snp_trk_compack),
      .snp_trk_compack_src(snp_trk_compack_src),
      .trk_snp_expect_data(trk_snp_expect_data),
      .db_snp_dat_in(db_snp_dat_in),
      .ing_snp_inv_query_i2(ing_snp_inv_query_i2),
      .snp_ing_inv_pending_i2(snp_ing_inv_pending_i2),
      .snp_ing_inv_data_i2(snp_ing_inv_data_i2),
      .ing_snp_forced_wb_i2(ing_snp_forced_wb_i2),
      .snp_trc_tap_snp(snp_trc_tap_snp),
      .snp_trc_tap_rsp_in(snp_trc_tap_rsp_in),
      .snp_reg_ras(snp_reg_ras)
  );

  mhn_data_buffer u_data_buffer (
      .clk(clk),
      .rst_n(rst_sync_n),
      .trk_db_alloc(trk_db_alloc),
      .db_trk_alloc_ready(db_trk_alloc_ready),
      .db_trk_alloc_line(db_trk_alloc_line),
      .bi_db_alloc(bi_db_alloc),
      .db_bi_alloc_ready(db_bi_alloc_ready),
      .db_bi_alloc_line(db_bi_alloc_line),
      .io_db_alloc(io_db_alloc),
      .db_io_alloc_ready(db_io_alloc_ready),
      .db_io_alloc_line(db_io_alloc_line),
      .trk_db_release(trk_db_release),
      .bi_db_release(bi_db_release),
      .io_db_release(io_db_release),
      .mem_db_release(mem_db_release),
      .dat_in_valid(dat_in_valid),
      .dat_in_ready(dat_in_ready),
      .dat_in_msg(dat_in_msg),
      .db_snp_dat_in(db_snp_dat_in),
      .mem_db_fill_valid(mem_db_fill_valid),
      .mem_db_fill(mem_db_fill),
      .db_mem_fill_ready(db_mem_fill_ready),
      .db_trk_fill(db_trk_fill),
      .trk_db_datout_valid(trk_db_datout_valid),
      .trk_db_datout(trk_db_datout),
      .db_trk_datout_ready(db_trk_datout_ready),
      .db_trk_sent(db_trk_sent),
      .dat_out_valid(dat_out_valid),
      .dat_out_ready(dat_out_ready),
      .dat_out_msg(dat_out_msg),
      .mem_db_rd(mem_db_rd),
      .db_mem_rd_ready(db_mem_rd_ready),
      .db_mem_rd_data(db_mem_rd_data),
      .alu_db_rd(alu_db_rd),
      .db_alu_rd_ready(db_alu_rd_ready),
      .db_alu_rd_data(db_alu_rd_data),
      .io_db_rd(io_db_rd),
      .db_io_rd_ready(db_io_rd_ready),
      .db_io_rd_data(db_io_rd_data),
      .alu_db_wr(alu_db_wr),
      .db_alu_wr_ready(db_alu_wr_ready),
      .io_db_wr(io_db_wr),
      .db_io_wr_ready(db_io_wr_ready),
      .db_trc_tap_dat_in(db_trc_tap_dat_in),
      .db_trc_tap_dat_out(db_trc_tap_dat_out),
      .db_trc_query_dat_out(db_trc_query_dat_out),
      .db_reg_ras(db_reg_ras)
  );

  mhn_mem_master u_mem_master (
      .clk(clk),
      .rst_n(rst_sync_n),
      .trk_mem_rd_valid(trk_mem_rd_valid),
      .trk_mem_rd(trk_mem_rd),
      .mem_trk_rd_ready(mem_trk_rd_ready),
      .trk_mem_wr_valid(trk_mem_wr_valid),
      .trk_mem_wr(trk_mem_wr),
      .mem_trk_wr_ready(mem_trk_wr_ready),
      .bi_mem_wr_valid(bi_mem_wr_valid),
      .bi_mem_wr(bi_mem_wr),
      .mem_bi_wr_ready(mem_bi_wr_ready),
      .mem_wr_handed(mem_wr_handed),
      .mem_io_b(mem_io_b),
      .mem_db_rd(mem_db_rd),
      .db_mem_rd_ready(db_mem_rd_ready),
      .db_mem_rd_data(db_mem_rd_data),
      .mem_db_release(mem_db_release),
      .mem_db_fill_valid(mem_db_fill_valid),
      .mem_db_fill(mem_db_fill),
      .db_mem_fill_ready(db_mem_fill_ready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .mem_trc_tap(mem_trc_tap),
      .mem_trc_wr_hid(mem_trc_wr_hid),
      .trc_mem_wr_note(trc_mem_wr_note),
      .mem_reg_ras(mem_reg_ras)
  );

  mhn_io_slave u_io_slave (
      .clk(clk),
      .rst_n(rst_sync_n),
      .sf_init_done(sf_init_done),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .io_ing_req_valid(io_ing_req_valid),
      .io_ing_req(io_ing_req),
      .ing_io_req_ready(ing_io_req_ready),
      .ing_io_admit(ing_io_admit),
      .ing_io_credit(ing_io_credit),
      .trk_io_done(trk_io_done),
      .mem_io_b(mem_io_b),
      .io_db_alloc(io_db_alloc),
      .db_io_alloc_ready(db_io_alloc_ready),
      .db_io_alloc_line(db_io_alloc_line),
      .io_db_wr(io_db_wr),
      .db_io_wr_ready(db_io_wr_ready),
      .io_db_rd(io_db_rd),
      .db_io_rd_ready(db_io_rd_ready),
      .db_io_rd_data(db_io_rd_data),
      .io_db_release(io_db_release),
      .io_trc_tap_req(io_trc_tap_req),
      .io_trc_tap_rsp(io_trc_tap_rsp),
      .io_trc_tap_b(io_trc_tap_b)
  );

  mhn_atomic_alu u_atomic_alu (
      .clk(clk),
      .rst_n(rst_sync_n),
      .trk_alu_req_valid(trk_alu_req_valid),
      .trk_alu_req(trk_alu_req),
      .alu_trk_req_ready(alu_trk_req_ready),
      .alu_trk_done(alu_trk_done),
      .alu_db_rd(alu_db_rd),
      .db_alu_rd_ready(db_alu_rd_ready),
      .db_alu_rd_data(db_alu_rd_data),
      .alu_db_wr(alu_db_wr),
      .db_alu_wr_ready(db_alu_wr_ready)
  );

  mhn_trace u_trace (
      .clk(clk),
      .rst_n(rst_sync_n),
      .trc_taps(trace_taps),
      .ing_trc_req_error(ing_trc_req_error),
      .trc_queries(trace_queries),
      .sf_trc_result(sf_trk_result),
      .sf_trc_evict(sf_bi_evict),
      .reg_trc_partitions(reg_ing_cfg.partition),
      .mem_trc_wr_hid(mem_trc_wr_hid),
      .trc_mem_wr_note(trc_mem_wr_note),
      .reg_trc_req(reg_trc_req),
      .trc_reg_rsp(trc_reg_rsp),
      .trc_reg_irq(trc_reg_irq),
      .trc_sf_debug_req(trc_sf_debug_req),
      .sf_trc_debug_rsp(sf_trc_debug_rsp),
      .trc_trk_snap_req(trc_trk_snap_req),
      .trk_trc_snap(trk_trc_snap)
  );

  mhn_regs u_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .strap_slice_id(strap_slice_id),
      .sf_init_done(sf_init_done),
      .reg_ing_cfg(reg_ing_cfg),
      .reg_sf_way_masks(reg_sf_way_masks),
      .ras_events(ras_events),
      .reg_trc_req(reg_trc_req),
      .trc_reg_rsp(trc_reg_rsp),
      .trc_reg_irq(trc_reg_irq),
      .irq(irq)
  );

endmodule
