module mhn_regs
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apb
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // status
    input logic [1:0] strap_slice_id,
    input logic sf_init_done,

    // configuration
    output admit_cfg_t reg_ing_cfg,
    output way_masks_t reg_sf_way_masks,

    // errors and trace
    input ras_event_t [RAS_SOURCES-1:0] ras_events,
    output trace_reg_req_t reg_trc_req,
    input trace_reg_rsp_t trc_reg_rsp,
    input logic [1:0] trc_reg_irq,
    output logic irq
);

  assign apb_prdata = '0;
  assign apb_pready = '0;
  assign apb_pslverr = '0;
  assign reg_ing_cfg = '0;
  assign reg_sf_way_masks = '0;
  assign reg_trc_req = '0;
  assign irq = '0;

endmodule
