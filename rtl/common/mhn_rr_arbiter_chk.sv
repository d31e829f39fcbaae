`ifndef SYNTHESIS

module mhn_rr_arbiter_chk #(
    parameter  int unsigned N       = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned PASS_W  = $clog2(N + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      N-1:0] request,
    input logic               advance,
    input logic [      N-1:0] grant,
    input logic [INDEX_W-1:0] grant_index,
    input logic               grant_valid
);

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

  // grants taken by others while a requester kept asking
  logic [N-1:0][PASS_W-1:0] passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!request[i] || (advance && grant[i])) begin
          passed_q[i] <= '0;
        end else if (advance && grant_valid && passed_q[i] != PASS_W'(N)) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end

  // one-hot grant to a requester, never a requester passed over N times
  a_arb_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    grant_valid == (request != '0));

  a_arb_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(grant));

  a_arb_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (grant & ~request) == '0);

  a_arb_index :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    grant_valid |-> grant[grant_index]);

  for (genvar i = 0; i < N; i++) begin : g_requester
    a_arb_passed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      passed_q[i] <= PASS_W'(N - 1));
  end

endmodule

bind mhn_rr_arbiter mhn_rr_arbiter_chk #(.N(N)) u_rr_arbiter_chk (.*);

`endif
