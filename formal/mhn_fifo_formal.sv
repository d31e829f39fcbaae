module mhn_fifo_formal #(
    parameter  int unsigned WIDTH   = 2,
    parameter  int unsigned DEPTH   = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  mhn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // reset in the first cycle
  mhn_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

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
    end else begin
      logic [DEPTH-1:0][WIDTH-1:0] next;
      next = expected_q;
      if (pop) begin
        for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
          next[i] = next[i+1];
        end
      end
      if (push) begin
        next[COUNT_W'(expected_count_q-COUNT_W'(pop))] = in_data;
      end
      expected_q <= next;
      expected_count_q <= expected_count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // no overflow or underflow, exact count, order kept
  always_comb begin
    if (rst_n) begin
      assert (expected_count_q <= COUNT_W'(DEPTH));
      assert (in_ready == (expected_count_q != COUNT_W'(DEPTH)));
      assert (out_valid == (expected_count_q != '0));
      assert (count == expected_count_q);
      if (out_valid) begin
        assert (out_data == expected_q[0]);
      end
    end
  end

endmodule
