module mhn_rr_arbiter_formal #(
    parameter  int unsigned N       = 3,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned PASS_W  = $clog2(N + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance
);

  logic [N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic grant_valid;

  mhn_rr_arbiter #(
      .N(N)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // reset in the first cycle
  mhn_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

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
  always_comb begin
    if (rst_n) begin
      assert (grant_valid == (request != '0));
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~request) == '0);
      if (grant_valid) begin
        assert (grant[grant_index]);
      end
      for (int unsigned i = 0; i < N; i++) begin
        assert (passed_q[i] <= PASS_W'(N - 1));
      end
    end
  end

endmodule
