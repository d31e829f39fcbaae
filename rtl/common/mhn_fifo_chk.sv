`ifndef SYNTHESIS

module mhn_fifo_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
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

  // reference queue, oldest entry at index 0
  logic [DEPTH-1:0][WIDTH-1:0] expected_q;
  logic [COUNT_W-1:0] expected_count_q;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
      expected_count_q <= '0;
    end else if (push || pop) begin
      logic [DEPTH-1:0][WIDTH-1:0] next;
      next = expected_q;
      if (pop) begin
        for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
          next[i] = next[i+1];
        end
      end
      if (push) begin
        next[expected_count_q-COUNT_W'(pop)] = in_data;
      end
      expected_q <= next;
      expected_count_q <= expected_count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // no overflow or underflow, exact count, order kept
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_ready == (expected_count_q != COUNT_W'(DEPTH)));

  a_fifo_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid == (expected_count_q != '0));

  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count == expected_count_q);

  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid |-> out_data == expected_q[0]);

endmodule

bind mhn_fifo mhn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (.*);

`endif
