module mhn_regs_chk
  import mhn_pkg::*;
  import mhn_regs_pkg::*;
(
    // the checker looks at a few fields of each struct
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input trace_reg_req_t reg_trc_req,
    input trace_reg_rsp_t trc_reg_rsp,
    input logic pending_q,
    input logic trace_q,
    input logic [IRQ_BITS-1:0] irq_status_q,
    input logic [IRQ_BITS-1:0] irq_enable_q,
    input logic irq,
    input logic sf_ce_valid,
    input logic [LOG_COUNT_W-1:0] sf_ce_count,
    input logic mem_valid,
    input logic [LOG_COUNT_W-1:0] mem_count,
    input logic proto_valid,
    input logic [LOG_COUNT_W-1:0] proto_count,
    input logic cfg_valid,
    input logic [LOG_COUNT_W-1:0] cfg_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  // the checks wait for a first reset, because state before it is random
  /* verilator lint_off SYNCASYNCNET */
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  default disable iff (!rst_n || !reset_seen);

  // apb master rules
  a_setup_then_access :
  assert property (apb_psel && !apb_penable |=> apb_psel && apb_penable);
  a_access_held :
  assert property (apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  // apb slave rules
  a_ready_in_access :
  assert property (apb_pready |-> apb_psel && apb_penable);
  a_no_wait_outside_trace :
  assert property (apb_psel && apb_penable && pending_q && !trace_q |-> apb_pready);
  a_read_error_zero :
  assert property (apb_pready && apb_pslverr && !apb_pwrite |-> apb_prdata == '0);

  // trace window
  a_trace_request_pulse :
  assert property (reg_trc_req.valid |=> !reg_trc_req.valid);
  a_trace_request_in_block :
  assert property (reg_trc_req.valid |-> apb_psel && apb_penable && trace_q);
  a_trace_ack_expected :
  assert property (trc_reg_rsp.ack |-> apb_psel && apb_penable && trace_q);

  // interrupt
  a_irq :
  assert property (irq == $past(|(irq_status_q & irq_enable_q)));
  a_irq_reserved_bits :
  assert property ((irq_status_q & ~IRQ_MASK) == '0 && (irq_enable_q & ~IRQ_MASK) == '0);

  // a log part counts only while it holds an error
  a_sf_ce_count :
  assert property (sf_ce_valid == (sf_ce_count != '0));
  a_mem_count :
  assert property (mem_valid == (mem_count != '0));
  a_proto_count :
  assert property (proto_valid == (proto_count != '0));
  a_cfg_count :
  assert property (cfg_valid == (cfg_count != '0));

  c_trace_access :
  cover property (reg_trc_req.valid);
  c_apb_error :
  cover property (apb_pready && apb_pslverr);

  // cover points
  c_ras_overflow_sf_corrected :
  cover property ($rose(mhn_regs.sf_ce_overflow));
  c_ras_overflow_sf_uncorrectable :
  cover property ($rose(mhn_regs.sf_ue_overflow));
  c_ras_overflow_memory :
  cover property ($rose(mhn_regs.mem_overflow));
  c_ras_overflow_protocol :
  cover property ($rose(mhn_regs.proto_overflow));
  c_ras_overflow_config :
  cover property ($rose(mhn_regs.cfg_overflow));
  c_irq :
  cover property ($rose(irq));

endmodule

`ifndef SYNTHESIS
bind mhn_regs mhn_regs_chk u_regs_chk (.*);
`endif
