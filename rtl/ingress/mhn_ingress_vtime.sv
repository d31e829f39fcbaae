module mhn_ingress_vtime
  import mhn_pkg::*;
  import mhn_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ALLOWANCE_W-1:0] reg_ing_allowance,
    input acceptance_t acceptance_i2,

    output logic [REQUESTERS-1:0] vt_ahead
);

  logic [REQUESTERS-1:0][VT_W-1:0] vt_q;
  logic [VT_W-1:0] vt_sys_q;
  logic [REQUESTERS-1:0] ahead_q;
  logic [ALLOWANCE_W:0] threshold_q;

  logic [REQUESTERS-1:0][VT_W-1:0] lead_sys;
  logic [REQUESTERS-1:0][VT_W-1:0] above_threshold;
  logic [REQUESTERS-1:0][VT_W-1:0] over_sys;
  logic [REQUESTERS-1:0][VT_W-1:0] over_accepted;
  logic [REQUESTERS-1:0] lagging;
  logic [VT_W-1:0] accepted_vt;
  logic accepted_leads;
  logic [VT_W-1:0] start;
  logic [VT_W-1:0] accepted_next;
  logic [REQUESTERS-1:0] ahead_idle;
  logic [REQUESTERS-1:0] ahead_accepted;
  logic [REQUESTERS-1:0][VT_W-1:0] vt_next;

  // The burst allowance plus one is registered, so a lead is tested with one
  // subtraction after the time it is taken against.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q <= (ALLOWANCE_W + 1)'(ALLOWANCE_RESET) + 1'b1;
    end else begin
      threshold_q <= (ALLOWANCE_W + 1)'(reg_ing_allowance) + 1'b1;
    end
  end

  // Leads stay within the largest step ahead and 2^22 plus a step behind,
  // so every difference below is exact in 24 bits and its sign is the test.
  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      lead_sys[r] = vt_q[r] - vt_sys_q;
      lagging[r] = lead_sys[r][VT_W-1] && !lead_sys[r][VT_W-2];
      above_threshold[r] = vt_q[r] - VT_W'(threshold_q);
      over_sys[r] = above_threshold[r] - vt_sys_q;
    end
  end

  assign accepted_vt = vt_q[acceptance_i2.requester];
  assign accepted_leads = !lead_sys[acceptance_i2.requester][VT_W-1];
  assign start = accepted_leads ? accepted_vt : vt_sys_q;
  assign accepted_next = accepted_leads ? accepted_vt + VT_W'(acceptance_i2.step)
                                        : vt_sys_q + VT_W'(acceptance_i2.step);

  // ahead flags for the next cycle, with and without an acceptance in this one
  // An acceptance moves vt_sys to its start, so the accepted requester then
  // leads by its step, and every other lead is taken against its start.
  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      over_accepted[r] = above_threshold[r] - accepted_vt;
      ahead_idle[r] = !over_sys[r][VT_W-1];
      if (REQUESTER_W'(r) == acceptance_i2.requester) begin
        ahead_accepted[r] = (ALLOWANCE_W + 1)'(acceptance_i2.step) >= threshold_q;
      end else begin
        ahead_accepted[r] = accepted_leads ? !over_accepted[r][VT_W-1] : ahead_idle[r];
      end
    end
  end

  // step on acceptance, lag clamp otherwise
  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (acceptance_i2.valid && REQUESTER_W'(r) == acceptance_i2.requester) begin
        vt_next[r] = accepted_next;
      end else if (lagging[r]) begin
        vt_next[r] = vt_sys_q - VT_LAG_LIMIT;
      end else begin
        vt_next[r] = vt_q[r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vt_q <= '0;
      vt_sys_q <= '0;
      ahead_q <= '0;
    end else begin
      vt_q <= vt_next;
      if (acceptance_i2.valid) begin
        vt_sys_q <= start;
      end
      ahead_q <= acceptance_i2.valid ? ahead_accepted : ahead_idle;
    end
  end

  assign vt_ahead = ahead_q;

endmodule
