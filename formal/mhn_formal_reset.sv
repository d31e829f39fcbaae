module mhn_formal_reset (
    input logic clk,
    input logic rst_n
);

  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

endmodule
