module mhn_ingress_vtime
  import mhn_pkg::*;
  import mhn_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ALLOWANCE_W-1:0] reg_ing_allowance,
    input logic [REQUESTERS-1:0][QOS_W-1:0] reg_ing_class,
    input logic [QOS_CLASSES-1:0][WEIGHT_W-1:0] reg_ing_weight,

    input requester_event_t ing_vt_entry_i0,
    input logic [REQUESTERS-1:0] pool_unanswered,
    input logic [REQUESTERS-1:0] grant_unsent,
    input logic [REQUESTERS-1:0] pool_cap_held,
    input requester_event_t acceptance_i2,

    output logic [REQUESTERS-1:0] vt_ahead
);

  localparam int unsigned MIN_DEPTH = $clog2(REQUESTERS);
  localparam int unsigned MIN_LEAVES = 1 << MIN_DEPTH;

  logic [REQUESTERS-1:0][VT_W-1:0] vt_q;
  logic [VT_W-1:0] vt_sys_q;
  logic [REQUESTERS-1:0] ahead_q;
  logic [ALLOWANCE_W:0] threshold_q;
  logic [REQUESTERS-1:0][ACTIVE_COUNT_W-1:0] active_count_q;
  logic min_valid_q;
  logic [VT_W-1:0] min_vt_q;

  logic [REQUESTERS-1:0] active;
  logic [REQUESTERS-1:0][VT_STEP_W-1:0] step;
  logic [REQUESTERS-1:0][VT_W-1:0] lead_sys;
  logic [REQUESTERS-1:0] lagging;
  logic [REQUESTERS-1:0][VT_W-1:0] vt_idle;
  logic [REQUESTERS-1:0][VT_W-1:0] vt_accepted;
  logic [REQUESTERS-1:0][VT_W-1:0] over_own;
  logic [REQUESTERS-1:0][VT_W-1:0] over_idle;
  logic [REQUESTERS-1:0][VT_W-1:0] over_accepted;
  logic [QOS_CLASSES-1:0][VT_STEP_W-1:0] class_step;
  logic [VT_W-1:0] bound;
  logic [VT_W-1:0] over_sys;
  logic [VT_W-1:0] over_lag;
  logic [REQUESTERS-1:0] ahead_idle;
  logic [REQUESTERS-1:0] ahead_accepted;
  logic [REQUESTERS-1:0] accepted_here;
  logic [VT_W-1:0] min_lead_sys;
  logic sys_advance;
  logic [VT_W-1:0] vt_sys_next;

  // the burst allowance plus one is registered, so a lead is tested with one
  // subtraction after the time it is taken against
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q <= (ALLOWANCE_W + 1)'(ALLOWANCE_RESET) + 1'b1;
    end else begin
      threshold_q <= (ALLOWANCE_W + 1)'(reg_ing_allowance) + 1'b1;
    end
  end

  // activity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_count_q <= '0;
    end else begin
      for (int unsigned r = 0; r < REQUESTERS; r++) begin
        if (ing_vt_entry_i0.valid && ing_vt_entry_i0.requester == REQUESTER_W'(r)) begin
          active_count_q[r] <= ACTIVE_COUNT_W'(ACTIVE_CYCLES);
        end else if (active_count_q[r] != '0) begin
          active_count_q[r] <= active_count_q[r] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
      class_step[c] = vt_step(reg_ing_weight[c]);
    end
  end

  // leads stay well inside half the range of 24 bits, so every difference
  // below is exact and its sign is the comparison
  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      active[r] = (active_count_q[r] != '0 || pool_unanswered[r] || grant_unsent[r])
          && !pool_cap_held[r] && r != IO_REQUESTER;
      step[r] = class_step[reg_ing_class[r]];
      lead_sys[r] = vt_q[r] - vt_sys_q;
      lagging[r] = lead_sys[r][VT_W-1] && !lead_sys[r][VT_W-2];
    end
  end

  // slowest active requester, as a tree of signed leads
  for (genvar level = 0; level <= MIN_DEPTH; level++) begin : g_level
    localparam int unsigned NODES = MIN_LEAVES >> level;
    logic [NODES-1:0] valid;
    // the root keeps its time and drops its lead
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NODES-1:0][VT_W-1:0] lead;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NODES-1:0][VT_W-1:0] vt;

    if (level == 0) begin : g_leaf
      for (genvar i = 0; i < NODES; i++) begin : g_node
        if (i < REQUESTERS) begin : g_requester
          assign valid[i] = active[i];
          assign lead[i] = lead_sys[i];
          assign vt[i] = vt_q[i];
        end else begin : g_pad
          assign valid[i] = 1'b0;
          assign lead[i] = '0;
          assign vt[i] = '0;
        end
      end
    end else begin : g_pair
      for (genvar i = 0; i < NODES; i++) begin : g_node
        logic lower_valid;
        logic upper_valid;
        logic signed [VT_W-1:0] lower_lead;
        logic signed [VT_W-1:0] upper_lead;
        logic take_upper;
        assign lower_valid = g_level[level-1].valid[2*i];
        assign upper_valid = g_level[level-1].valid[2*i+1];
        assign lower_lead = g_level[level-1].lead[2*i];
        assign upper_lead = g_level[level-1].lead[2*i+1];
        assign take_upper = upper_valid && (!lower_valid || upper_lead < lower_lead);
        assign valid[i] = lower_valid || upper_valid;
        assign lead[i] = take_upper ? upper_lead : lower_lead;
        assign vt[i] = take_upper ? g_level[level-1].vt[2*i+1] : g_level[level-1].vt[2*i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_valid_q <= 1'b0;
      min_vt_q <= '0;
    end else begin
      min_valid_q <= g_level[MIN_DEPTH].valid[0];
      min_vt_q <= g_level[MIN_DEPTH].vt[0];
    end
  end

  // vt_sys follows the minimum registered in the cycle before, never back
  assign min_lead_sys = min_vt_q - vt_sys_q;
  assign sys_advance = min_valid_q && !min_lead_sys[VT_W-1];
  assign vt_sys_next = sys_advance ? min_vt_q : vt_sys_q;

  // next time and ahead flag, for an acceptance and for none
  // each candidate time is taken against one shared bound, and the step is
  // added after the subtraction, which is exact modulo 2^24
  assign bound = sys_advance ? min_vt_q + VT_W'(threshold_q) : vt_sys_q + VT_W'(threshold_q);
  assign over_sys = vt_sys_q - bound;
  assign over_lag = vt_sys_q - VT_LAG_LIMIT - bound;

  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      over_own[r] = vt_q[r] - bound;

      // a requester held by its cap follows vt_sys, so it banks nothing while kept out
      if (pool_cap_held[r] && lead_sys[r][VT_W-1]) begin
        vt_idle[r]   = vt_sys_q;
        over_idle[r] = over_sys;
      end else if (lagging[r]) begin
        vt_idle[r]   = vt_sys_q - VT_LAG_LIMIT;
        over_idle[r] = over_lag;
      end else begin
        vt_idle[r]   = vt_q[r];
        over_idle[r] = over_own[r];
      end
      vt_accepted[r] = (lead_sys[r][VT_W-1] ? vt_sys_q : vt_q[r]) + VT_W'(step[r]);
      over_accepted[r] = (lead_sys[r][VT_W-1] ? over_sys : over_own[r]) + VT_W'(step[r]);
      ahead_idle[r] = !over_idle[r][VT_W-1];
      ahead_accepted[r] = !over_accepted[r][VT_W-1];
      accepted_here[r] = acceptance_i2.valid && acceptance_i2.requester == REQUESTER_W'(r);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vt_q <= '0;
      vt_sys_q <= '0;
      ahead_q <= '0;
    end else begin
      for (int unsigned r = 0; r < REQUESTERS; r++) begin
        vt_q[r] <= accepted_here[r] ? vt_accepted[r] : vt_idle[r];
        ahead_q[r] <= accepted_here[r] ? ahead_accepted[r] : ahead_idle[r];
      end
      // the i/o port is paced by its data buffer lines, not by virtual time,
      // so it is never ahead and its time only follows vt_sys
      vt_q[IO_REQUESTER] <= vt_sys_q;
      ahead_q[IO_REQUESTER] <= 1'b0;
      if (sys_advance) begin
        vt_sys_q <= vt_sys_next;
      end
    end
  end

  assign vt_ahead = ahead_q;

endmodule
