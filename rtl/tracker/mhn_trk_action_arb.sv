module mhn_trk_action_arb #(
    parameter  int unsigned N       = 128,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    // requesters
    input logic [N-1:0] request,
    input logic [N-1:0][WIDTH-1:0] payload,
    output logic [N-1:0] pick,

    // stage into the output register
    output logic load_valid,
    output logic [INDEX_W-1:0] load_index,

    // output
    output logic out_valid,
    output logic [WIDTH-1:0] out_payload,
    output logic [INDEX_W-1:0] out_index,
    input logic out_ready
);

  logic [N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic grant_valid;
  logic stage_valid_q;
  logic [INDEX_W-1:0] stage_index_q;
  logic stage_free;
  logic out_valid_q;
  logic out_free;

  // the winner is held one cycle before its payload is read, so the
  // arbiter and the payload mux sit in different cycles
  assign out_free = !out_valid_q || out_ready;
  assign load_valid = stage_valid_q && out_free;
  assign load_index = stage_index_q;
  assign stage_free = !stage_valid_q || load_valid;
  assign pick = grant & {N{stage_free}};

  mhn_rr_arbiter #(
      .N(N)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .advance(stage_free),
      .grant(grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // pick stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_index_q <= '0;
    end else if (stage_free) begin
      stage_valid_q <= grant_valid;
      stage_index_q <= grant_index;
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_index   <= '0;
    end else if (out_free) begin
      out_valid_q <= stage_valid_q;
      out_index   <= stage_index_q;
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid) begin
      out_payload <= payload[stage_index_q];
    end
  end

  assign out_valid = out_valid_q;

endmodule
