`ifndef SYNTHESIS

module mhn_slice_reset_chk
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,
    input logic sf_init_done,
    input logic irq,

    // cluster channels
    input logic req_ready,
    input logic snp_valid,
    input logic rsp_in_ready,
    input logic dat_in_ready,
    input logic rsp_out_valid,
    input logic dat_out_valid,

    // memory
    input logic m_axi_awvalid,
    input logic m_axi_arvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic m_axi_rready,

    // i/o
    input logic s_axi_awready,
    input logic s_axi_arready,
    input logic s_axi_wready,
    input logic s_axi_bvalid,
    input logic s_axi_rvalid,

    // apb
    input logic apb_pready
);

  localparam int unsigned INIT_CYCLES = SF_SETS / SF_INIT_ROWS_PER_CYCLE;
  localparam int unsigned INIT_COUNT_W = $clog2(INIT_CYCLES + 2);

  // the checks wait for a first reset, because state before it is random
  /* verilator lint_off SYNCASYNCNET */
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // cycles since the slice left reset, held once the walk has ended
  logic [INIT_COUNT_W-1:0] init_count_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      init_count_q <= '0;
    end else if (!sf_init_done && (init_count_q != '1)) begin
      init_count_q <= init_count_q + 1'b1;
    end
  end

  // nothing moves while rst_n is low
  cluster_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
    !rst_n |-> !req_ready && !rsp_in_ready && !dat_in_ready && !snp_valid && !rsp_out_valid &&
      !dat_out_valid);

  memory_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
    !rst_n |-> !m_axi_awvalid && !m_axi_arvalid && !m_axi_wvalid && !m_axi_bready && !m_axi_rready);

  io_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
    !rst_n |-> !s_axi_awready && !s_axi_arready && !s_axi_wready && !s_axi_bvalid && !s_axi_rvalid);

  apb_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !apb_pready && !irq);

  // REQ and the i/o port wait for the init walk
  no_request_before_init :
  assert property (@(posedge clk) disable iff (!reset_seen)
    !sf_init_done |-> !req_ready && !s_axi_awready && !s_axi_arready && !s_axi_wready);

  // from cycle 0 the inbound response channels are always ready
  responses_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
    rst_sync_n |-> rsp_in_ready && dat_in_ready && m_axi_bready);

  // the walk ends in cycle SF_SETS / 4 and REQ is ready in that cycle
  init_walk_length :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_sync_n) $rose(
      sf_init_done
  ) |-> (init_count_q == INIT_COUNT_W'(INIT_CYCLES)) && req_ready);
  /* verilator lint_on SYNCASYNCNET */

  // cover points
  logic cover_first_cycle;
  logic cover_first_ready;
  logic cover_reset_q;
  logic cover_init_done_q;

  always_ff @(posedge clk) begin
    cover_reset_q <= rst_sync_n;
    cover_init_done_q <= sf_init_done;
  end

  assign cover_first_cycle = rst_sync_n && !cover_reset_q;
  assign cover_first_ready = sf_init_done && !cover_init_done_q;

  c_first_cycle_apb :
  cover property (@(posedge clk) disable iff (!reset_seen) cover_first_cycle && mhn_slice.apb_psel);
  c_first_cycle_rsp_in :
  cover property (@(posedge clk) disable iff (!reset_seen) cover_first_cycle && mhn_slice.rsp_in0_valid);
  c_first_cycle_dat_in :
  cover property (@(posedge clk) disable iff (!reset_seen) cover_first_cycle && mhn_slice.dat_in_valid);
  c_first_ready_req :
  cover property (@(posedge clk) disable iff (!reset_seen) cover_first_ready && mhn_slice.req_valid);
  c_first_ready_io :
  cover property (@(posedge clk) disable iff (!reset_seen)
    cover_first_ready && (mhn_slice.s_axi_arvalid || mhn_slice.s_axi_awvalid));

endmodule

bind mhn_slice mhn_slice_reset_chk u_slice_reset_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rst_sync_n(rst_sync_n),
    .sf_init_done(sf_init_done),
    .irq(irq),
    .req_ready(req_ready),
    .snp_valid(snp_valid),
    .rsp_in_ready(rsp_in_ready),
    .dat_in_ready(dat_in_ready),
    .rsp_out_valid(rsp_out_valid),
    .dat_out_valid(dat_out_valid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_rready(m_axi_rready),
    .s_axi_awready(s_axi_awready),
    .s_axi_arready(s_axi_arready),
    .s_axi_wready(s_axi_wready),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_rvalid(s_axi_rvalid),
    .apb_pready(apb_pready)
);

`endif
