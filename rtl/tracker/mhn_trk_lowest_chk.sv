`ifndef SYNTHESIS

module mhn_trk_lowest_chk #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic [N-1:0] grant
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

  // one-hot grant to the lowest requester
  a_lowest_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (grant != '0) == (request != '0));

  a_lowest_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(grant));

  a_lowest_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (grant & ~request) == '0);

  a_lowest_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (request & (grant - 1'b1)) == '0);

endmodule

bind mhn_trk_cam mhn_trk_lowest_chk #(
    .N(mhn_pkg::TRACKERS)
) u_free_lowest_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(free_next),
    .grant  ((free_next != '0) ? (mhn_pkg::TRACKERS'(1) << free_next_index) : '0)
);

bind mhn_trk_snapshot mhn_trk_lowest_chk #(
    .N(mhn_trk_pkg::ENTRIES)
) u_first_lowest_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(remaining_q),
    .grant  (first)
);

bind mhn_trk_snapshot mhn_trk_lowest_chk #(
    .N(mhn_trk_pkg::ENTRIES)
) u_second_lowest_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(rest),
    .grant  (second)
);

`endif
