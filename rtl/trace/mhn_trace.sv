module mhn_trace
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // taps
    input trace_tap_t [TAPS-1:0] trc_taps,

    // register window
    input trace_reg_req_t reg_trc_req,
    output trace_reg_rsp_t trc_reg_rsp,
    output logic [1:0] trc_reg_irq,

    // snapshot
    output line_req_t trc_sf_debug_req,
    input sf_debug_rsp_t sf_trc_debug_rsp,
    output line_req_t trc_trk_snap_req,
    input snap_entry_t [TRACE_SNAP_ENTRIES-1:0] trk_trc_snap
);

  assign trc_reg_rsp = '0;
  assign trc_reg_irq = '0;
  assign trc_sf_debug_req = '0;
  assign trc_trk_snap_req = '0;

endmodule
