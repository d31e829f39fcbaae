module mhn_io_slave
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // status
    input logic sf_init_done,

    // axi slave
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

    // line requests
    output logic io_ing_req_valid,
    output io_req_t io_ing_req,
    input logic ing_io_req_ready,
    input io_admit_t ing_io_admit,
    input logic ing_io_credit,
    input io_done_t trk_io_done,

    // data buffer
    output db_alloc_req_t io_db_alloc,
    input logic db_io_alloc_ready,
    input logic [DB_LINE_W-1:0] db_io_alloc_line,
    output db_write_t io_db_wr,
    input logic db_io_wr_ready,
    output db_read_req_t io_db_rd,
    input logic db_io_rd_ready,
    input db_read_data_t db_io_rd_data,
    output db_release_t io_db_release,

    // trace
    output trace_tap_t io_trc_tap_req,
    output trace_tap_t io_trc_tap_rsp,
    output trace_tap_t io_trc_tap_b
);

  assign s_axi_awready = '0;
  assign s_axi_arready = '0;
  assign s_axi_wready = '0;
  assign s_axi_bid = '0;
  assign s_axi_bresp = '0;
  assign s_axi_bvalid = '0;
  assign s_axi_rid = '0;
  assign s_axi_rdata = '0;
  assign s_axi_rresp = '0;
  assign s_axi_rlast = '0;
  assign s_axi_rvalid = '0;
  assign io_ing_req_valid = '0;
  assign io_ing_req = '0;
  assign io_db_alloc = '0;
  assign io_db_wr = '0;
  assign io_db_rd = '0;
  assign io_db_release = '0;
  assign io_trc_tap_req = '0;
  assign io_trc_tap_rsp = '0;
  assign io_trc_tap_b = '0;

endmodule
