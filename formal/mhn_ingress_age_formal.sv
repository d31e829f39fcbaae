module mhn_ingress_age_formal
  import mhn_pkg::*;
  import mhn_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [REQUESTERS-1:0][QOS_W-1:0] reg_ing_class,
    input logic [QOS_CLASSES-1:0][WEIGHT_W-1:0] reg_ing_weight,
    input logic req_valid,
    input logic [REQUESTERS-1:0] pool_waiting,
    input logic [REQUESTERS-1:0] pool_available,
    input logic [REQUESTERS-1:0] vt_ahead,
    input logic grant_held,
    input logic pool_grant_rewait,
    input requester_event_t ing_new_wait_i2
);

  requester_event_t arb_choice;
  requester_event_t pool_grant;
  logic [REQUESTERS-1:0][REQUESTERS-1:0] older;

  assign pool_grant.valid = arb_choice.valid && !grant_held;
  assign pool_grant.requester = arb_choice.requester;

  mhn_ingress_credit_arb u_credit_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_ing_class    (reg_ing_class),
      .reg_ing_weight   (reg_ing_weight),
      .req_valid        (req_valid),
      .pool_waiting     (pool_waiting),
      .pool_available   (pool_available),
      .vt_ahead         (vt_ahead),
      .arb_choice       (arb_choice),
      .pool_grant       (pool_grant),
      .pool_grant_rewait(pool_grant_rewait),
      .ing_new_wait_i2  (ing_new_wait_i2)
  );

  assign older = u_credit_arb.older;

  // reset in the first cycle
  mhn_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // requesters that start a wait, and the order before the cycle
  logic [REQUESTERS-1:0] regrant_q;
  logic [REQUESTERS-1:0] new_wait_q;
  logic [REQUESTERS-1:0][REQUESTERS-1:0] older_q;
  logic started_q;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      regrant_q[r] <= pool_grant.valid && pool_grant_rewait
          && pool_grant.requester == REQUESTER_W'(r);
      new_wait_q[r] <= ing_new_wait_i2.valid && ing_new_wait_i2.requester == REQUESTER_W'(r);
    end
    older_q   <= older;
    started_q <= rst_n;
  end

  // strict total order over every requester
  // only cycles of three are searched, because a tournament without one is
  // transitive
  logic order_fault;
  logic update_fault;

  always_comb begin
    order_fault = 1'b0;
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      order_fault |= older[i][i];
      for (int unsigned j = i + 1; j < REQUESTERS; j++) begin
        order_fault |= older[i][j] == older[j][i];
        for (int unsigned k = j + 1; k < REQUESTERS; k++) begin
          order_fault |= older[i][j] && older[j][k] && older[k][i];
          order_fault |= older[i][k] && older[k][j] && older[j][i];
        end
      end
    end
  end

  // a new wait goes behind every other, a granted requester ahead of a
  // refused one, and every other pair keeps its order
  always_comb begin
    update_fault = 1'b0;
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      for (int unsigned j = 0; j < REQUESTERS; j++) begin
        if (i != j) begin
          if (!(regrant_q[i] || new_wait_q[i]) && !(regrant_q[j] || new_wait_q[j])) begin
            update_fault |= older[i][j] != older_q[i][j];
          end
          if (!(regrant_q[i] || new_wait_q[i]) && (regrant_q[j] || new_wait_q[j])) begin
            update_fault |= !older[i][j];
          end
          if (regrant_q[i] && new_wait_q[j] && !regrant_q[j]) begin
            update_fault |= !older[i][j];
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!order_fault);
      if (started_q) begin
        assert (!update_fault);
      end
    end
  end

endmodule
