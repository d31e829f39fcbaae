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

  logic [REQUESTERS-1:0][VT_W-1:0] lead_sys;
  logic [REQUESTERS-1:0][VT_W-1:0] lead_accepted;
  logic [REQUESTERS-1:0] lagging;
  logic [VT_W-1:0] accepted_vt;
  logic accepted_leads;
  logic [VT_W-1:0] start;
  logic [REQUESTERS-1:0] ahead_idle;
  logic [REQUESTERS-1:0] ahead_accepted;
  logic [REQUESTERS-1:0][VT_W-1:0] vt_next;

  // signed lead compared with the burst allowance
  function automatic logic lead_exceeds(input logic [VT_W-1:0] lead,
                                        input logic [ALLOWANCE_W-1:0] allowance);
    return !lead[VT_W-1] && (lead[VT_LEAD_W-1:0] > VT_LEAD_W'(allowance));
  endfunction

  assign accepted_vt = vt_q[acceptance_i2.requester];
  assign accepted_leads = !lead_sys[acceptance_i2.requester][VT_W-1];
  assign start = accepted_leads ? accepted_vt : vt_sys_q;

  // leads for the next cycle, with and without an acceptance in this one
  // An acceptance moves vt_sys to its start, so the other leads are taken
  // against the accepted requester's time when that time led.
  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      lead_sys[r] = vt_q[r] - vt_sys_q;
      lagging[r]  = lead_sys[r][VT_W-1] && !lead_sys[r][VT_W-2];
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      lead_accepted[r] = vt_q[r] - accepted_vt;
      ahead_idle[r] = !lagging[r] && lead_exceeds(lead_sys[r], reg_ing_allowance);
      if (REQUESTER_W'(r) == acceptance_i2.requester) begin
        ahead_accepted[r] = lead_exceeds(VT_W'(acceptance_i2.step), reg_ing_allowance);
      end else begin
        ahead_accepted[r] = !lagging[r] &&
            lead_exceeds(accepted_leads ? lead_accepted[r] : lead_sys[r], reg_ing_allowance);
      end
    end
  end

  // step on acceptance, lag clamp otherwise
  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (acceptance_i2.valid && REQUESTER_W'(r) == acceptance_i2.requester) begin
        vt_next[r] = start + VT_W'(acceptance_i2.step);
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
