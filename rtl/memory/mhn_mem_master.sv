module mhn_mem_master
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // requests
    input logic trk_mem_rd_valid,
    input mem_read_req_t trk_mem_rd,
    output logic mem_trk_rd_ready,
    input logic trk_mem_wr_valid,
    input mem_write_req_t trk_mem_wr,
    output logic mem_trk_wr_ready,
    input logic bi_mem_wr_valid,
    input mem_write_req_t bi_mem_wr,
    output logic mem_bi_wr_ready,
    output hid_event_t mem_wr_handed,

    // data buffer
    output db_read_req_t mem_db_rd,
    input logic db_mem_rd_ready,
    input db_read_data_t db_mem_rd_data,
    output db_release_t mem_db_release,
    output logic mem_db_fill_valid,
    output mem_fill_t mem_db_fill,
    input logic db_mem_fill_ready,

    // axi master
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

    // trace and ras
    output trace_tap_t [3:0] mem_trc_tap,
    output ras_event_t mem_reg_ras
);

  assign mem_trk_rd_ready = '0;
  assign mem_trk_wr_ready = '0;
  assign mem_bi_wr_ready = '0;
  assign mem_wr_handed = '0;
  assign mem_db_rd = '0;
  assign mem_db_release = '0;
  assign mem_db_fill_valid = '0;
  assign mem_db_fill = '0;
  assign m_axi_awid = '0;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = '0;
  assign m_axi_awburst = '0;
  assign m_axi_awlock = '0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;
  assign m_axi_awvalid = '0;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arlock = '0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_arvalid = '0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = '0;
  assign m_axi_wvalid = '0;
  assign m_axi_bready = '0;
  assign m_axi_rready = '0;
  assign mem_trc_tap = '0;
  assign mem_reg_ras = '0;

endmodule
