module mhn_ingress_credit_arb_formal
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

  // the pool passes the choice on or holds it back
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

  // reset in the first cycle
  mhn_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always_comb begin
    assume (ing_new_wait_i2.requester < REQUESTER_W'(REQUESTERS));
  end

  // candidates
  logic req_idle_q;
  logic [REQUESTERS-1:0] eligible;
  logic [REQUESTERS-1:0] candidate;
  logic [QOS_CLASSES-1:0] class_has_candidate;
  logic [QOS_W-1:0] granted_class;
  logic io_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_idle_q <= 1'b0;
    end else begin
      req_idle_q <= !req_valid;
    end
  end

  assign eligible = pool_waiting & pool_available & ~vt_ahead;
  assign candidate = req_idle_q ? (pool_waiting & pool_available) : eligible;
  assign granted_class = reg_ing_class[arb_choice.requester];

  // the i/o port goes ahead of the classes and leaves the turn alone
  assign io_first = candidate[IO_REQUESTER];

  always_comb begin
    class_has_candidate = '0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      class_has_candidate[reg_ing_class[r]] |= candidate[r] && r != IO_REQUESTER;
    end
  end

  // turn and grants in the turn
  logic [QOS_W-1:0] turn_q;
  logic [WEIGHT_W-1:0] turn_grants_q;
  logic keep_turn;
  logic [QOS_W-1:0] next_class;

  assign keep_turn = class_has_candidate[turn_q] && turn_grants_q < effective_weight(
      reg_ing_weight[turn_q]
  );

  always_comb begin
    next_class = turn_q;
    for (int offset = QOS_CLASSES; offset >= 1; offset--) begin
      if (class_has_candidate[QOS_W'(turn_q+QOS_W'(offset))]) begin
        next_class = QOS_W'(turn_q + QOS_W'(offset));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
      turn_grants_q <= '0;
    end else if (pool_grant.valid && !io_first) begin
      turn_q <= granted_class;
      turn_grants_q <= keep_turn ? turn_grants_q + 1'b1 : WEIGHT_W'(1);
    end
  end

  // one grant to a candidate of the class whose turn it is, the longest waiter
  logic older_fault;
  logic order_fault;

  always_comb begin
    older_fault = 1'b0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (candidate[r] && reg_ing_class[r] == granted_class && r != IO_REQUESTER
          && REQUESTER_W'(r) != arb_choice.requester) begin
        older_fault |= !u_credit_arb.older[arb_choice.requester][r];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert ((u_credit_arb.chosen & (u_credit_arb.chosen - 1'b1)) == '0);
      assert (arb_choice.valid == (candidate != '0));
      if (arb_choice.valid) begin
        assert (arb_choice.requester < REQUESTER_W'(REQUESTERS));
        assert (candidate[arb_choice.requester]);
        if (io_first) begin
          assert (arb_choice.requester == REQUESTER_W'(IO_REQUESTER));
        end else begin
          assert (granted_class == (keep_turn ? turn_q : next_class));
          assert (!older_fault);
        end
      end
      assert (u_credit_arb.turn_q == turn_q);
      assert (u_credit_arb.turn_grants_q == turn_grants_q);
    end
  end

  // the oldest candidate exists only while the wait order has no cycle, so
  // the proof carries that invariant of the age proof along
  always_comb begin
    order_fault = 1'b0;
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      for (int unsigned j = i + 1; j < REQUESTERS; j++) begin
        for (int unsigned k = j + 1; k < REQUESTERS; k++) begin
          order_fault |= u_credit_arb.older[i][j] && u_credit_arb.older[j][k]
              && u_credit_arb.older[k][i];
          order_fault |= u_credit_arb.older[i][k] && u_credit_arb.older[k][j]
              && u_credit_arb.older[j][i];
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!order_fault);
    end
  end

endmodule
