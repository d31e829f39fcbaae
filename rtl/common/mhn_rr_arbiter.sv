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
  logic [N-1:0] masked_seen;
  logic [N-1:0] plain_seen;
  logic masked_any;

  // each request looks for an earlier one through a prefix OR, which is
  // log2(N) gates deep where an increment ripples through every bit
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] vector);
    logic [N-1:0] result;
    result = vector;
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // requests at or above the pointer win first
  assign masked_request = request & mask_q;
  assign masked_seen = prefix_or(masked_request);
  assign plain_seen = prefix_or(request);
  assign masked_any = masked_seen[N-1];
  assign grant = masked_any ? (masked_request & ~(masked_seen << 1)) :
      (request & ~(plain_seen << 1));
  assign grant_valid = plain_seen[N-1];

  // grant index
  always_comb begin
    grant_index = '0;
    for (int unsigned b = 0; b < INDEX_W; b++) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (((i >> b) & 1) != 0) begin
          grant_index[b] = grant_index[b] | grant[i];
        end
      end
    end
  end

  // pointer moves past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && grant_valid) begin
      mask_q <= masked_any ? (masked_seen << 1) : (plain_seen << 1);
    end
  end

endmodule
