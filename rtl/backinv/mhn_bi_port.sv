module mhn_bi_port
  import mhn_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [ BI_SLOTS-1:0] request,
    input  logic                 ready,
    output logic                 valid,
    output logic [BI_SLOT_W-1:0] slot,
    output logic                 fire
);

  logic held_q;
  logic [BI_SLOT_W-1:0] held_slot_q;
  // the index is enough here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BI_SLOTS-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BI_SLOT_W-1:0] grant_index;
  logic grant_valid;

  mhn_rr_arbiter #(
      .N(BI_SLOTS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (fire && !held_q),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign valid = held_q || grant_valid;
  assign slot  = held_q ? held_slot_q : grant_index;
  assign fire  = valid && ready;

  // a stalled pick is held until the handshake, so the payload stays stable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_slot_q <= '0;
    end else if (valid) begin
      held_q <= !ready;
      held_slot_q <= slot;
    end
  end

endmodule
