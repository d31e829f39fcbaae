module mhn_rr_arbiter #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] request,
    input  logic               advance,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] grant_index,
    output logic               grant_valid
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // requests at or above the pointer win first
  assign masked_request = request & mask_q;
  assign masked_grant = masked_request & (~masked_request + 1'b1);
  assign plain_grant = request & (~request + 1'b1);
  assign grant = (masked_request != '0) ? masked_grant : plain_grant;
  assign grant_valid = (request != '0);

  always_comb begin
    grant_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_index = INDEX_W'(i);
      end
    end
  end

  // pointer moves past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && grant_valid) begin
      mask_q <= ~((grant << 1) - 1'b1) & ~grant;
    end
  end

endmodule
