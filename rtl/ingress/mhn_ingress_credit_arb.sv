module mhn_ingress_credit_arb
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

    output requester_event_t arb_choice,

    // events that start a wait
    input requester_event_t pool_grant,
    input logic pool_grant_rewait,
    input requester_event_t ing_new_wait_i2
);

  localparam int unsigned CLASS_COUNT_W = WEIGHT_W;
  localparam int unsigned PAIRS = REQUESTERS * (REQUESTERS - 1) / 2;

  // bit of the pair i < j in the wait order
  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return i * REQUESTERS - i * (i + 1) / 2 + j - i - 1;
  endfunction

  logic req_idle_q;
  logic [QOS_W-1:0] turn_q;
  logic [CLASS_COUNT_W-1:0] turn_grants_q;
  // only the pairs i < j are stored, because the order of j and i is the
  // inverse. older[i][j]: requester i has waited longer than requester j.
  logic [PAIRS-1:0] first_older_q;
  logic [REQUESTERS-1:0][REQUESTERS-1:0] older;

  logic [REQUESTERS-1:0] candidate;
  logic [REQUESTERS-1:0] oldest;
  logic [QOS_CLASSES-1:0][REQUESTERS-1:0] class_member;
  logic [QOS_CLASSES-1:0] class_has_candidate;
  logic keep_turn;
  logic io_first;
  logic [QOS_W-1:0] chosen_class;
  logic [REQUESTERS-1:0] chosen;

  logic [REQUESTERS-1:0] youngest;
  logic [REQUESTERS-1:0] rewait;

  // candidates at the start of the cycle
  assign candidate = pool_waiting & pool_available & (~vt_ahead | {REQUESTERS{req_idle_q}});

  always_comb begin
    for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
      for (int unsigned r = 0; r < REQUESTERS; r++) begin
        class_member[c][r] = reg_ing_class[r] == QOS_W'(c);
      end
      class_has_candidate[c] = |(candidate & class_member[c]);
    end
  end

  // longest waiter of each class, found for every class at once
  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      logic beaten;
      beaten = 1'b0;
      for (int unsigned j = 0; j < REQUESTERS; j++) begin
        if (reg_ing_class[j] == reg_ing_class[r]) begin
          beaten |= candidate[j] && older[j][r];
        end
      end
      oldest[r] = candidate[r] && !beaten;
    end
  end

  // weighted round-robin over the classes
  assign keep_turn = class_has_candidate[turn_q] && turn_grants_q < effective_weight(
      reg_ing_weight[turn_q]
  );

  always_comb begin
    chosen_class = turn_q;
    if (!keep_turn) begin
      for (int unsigned offset = QOS_CLASSES; offset > 0; offset--) begin
        if (class_has_candidate[QOS_W'(turn_q+QOS_W'(offset))]) begin
          chosen_class = QOS_W'(turn_q + QOS_W'(offset));
        end
      end
    end
  end

  // the i/o port is granted ahead of the classes, so that a refused line
  // request waits only for a tracker. it holds at most IO_DB_LINES of them.
  assign io_first = candidate[IO_REQUESTER];
  assign chosen = io_first ? REQUESTERS'(1) << IO_REQUESTER : oldest & class_member[chosen_class];
  assign arb_choice.valid = |chosen;

  always_comb begin
    arb_choice.requester = '0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (chosen[r]) begin
        arb_choice.requester = REQUESTER_W'(r);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_idle_q <= 1'b0;
    end else begin
      req_idle_q <= !req_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
      turn_grants_q <= '0;
    end else if (pool_grant.valid && !io_first) begin
      turn_q <= chosen_class;
      turn_grants_q <= keep_turn ? turn_grants_q + 1'b1 : CLASS_COUNT_W'(1);
    end
  end

  // wait order
  // a requester granted with retries left and a newly refused one start
  // their waits in the same cycle, and the granted one counts as older
  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      rewait[r] = pool_grant.valid && pool_grant_rewait && pool_grant.requester == REQUESTER_W'(r);
      youngest[r] = rewait[r] || (ing_new_wait_i2.valid && ing_new_wait_i2.requester == REQUESTER_W'(r));
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      for (int unsigned j = 0; j < REQUESTERS; j++) begin
        if (i < j) begin
          older[i][j] = first_older_q[pair_index(i, j)];
        end else if (i > j) begin
          older[i][j] = !first_older_q[pair_index(j, i)];
        end else begin
          older[i][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_older_q <= '1;
    end else if (|youngest) begin
      for (int unsigned i = 0; i < REQUESTERS; i++) begin
        for (int unsigned j = i + 1; j < REQUESTERS; j++) begin
          if (youngest[i] && youngest[j]) begin
            first_older_q[pair_index(i, j)] <= rewait[i];
          end else if (youngest[i] || youngest[j]) begin
            first_older_q[pair_index(i, j)] <= youngest[j];
          end
        end
      end
    end
  end

endmodule
