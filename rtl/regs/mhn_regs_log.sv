module mhn_regs_log
  import mhn_regs_pkg::*;
#(
    parameter int unsigned EVENTS   = LOG_EVENTS,
    parameter int unsigned DETAIL_W = 8
) (
    input logic clk,
    input logic rst_n,

    // errors of this cycle, the first in slot order keeps its details
    input logic [EVENTS-1:0] log_event,
    input logic [EVENTS-1:0][DETAIL_W-1:0] log_detail,

    // software clears, W1C
    input logic reg_clear_valid,
    input logic reg_clear_overflow,

    output logic log_valid,
    output logic log_overflow,
    output logic [LOG_COUNT_W-1:0] log_count,
    output logic [DETAIL_W-1:0] log_first
);

  localparam int unsigned EVENT_COUNT_W = $clog2(EVENTS + 1);

  logic valid_q;
  logic overflow_q;
  logic [LOG_COUNT_W-1:0] count_q;
  logic [DETAIL_W-1:0] first_q;

  logic any_event;
  logic [EVENT_COUNT_W-1:0] event_count;
  logic [DETAIL_W-1:0] first_detail;
  logic valid_kept;
  logic [LOG_COUNT_W:0] count_sum;

  always_comb begin
    event_count  = '0;
    first_detail = '0;
    for (int i = EVENTS - 1; i >= 0; i--) begin
      if (log_event[i]) begin
        event_count += 1'b1;
        first_detail = log_detail[i];
      end
    end
  end

  // a clear and an error in one cycle leave the new error logged
  assign any_event = |log_event;
  assign valid_kept = valid_q && !reg_clear_valid;
  assign count_sum = (LOG_COUNT_W + 1)'(reg_clear_valid ? '0 : count_q) + (LOG_COUNT_W + 1)'(event_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      overflow_q <= 1'b0;
      count_q <= '0;
    end else begin
      if (any_event || reg_clear_valid) begin
        valid_q <= any_event;
        count_q <= count_sum[LOG_COUNT_W] ? '1 : count_sum[LOG_COUNT_W-1:0];
      end
      if ((any_event && (valid_kept || event_count > EVENT_COUNT_W'(1))) || reg_clear_overflow) begin
        overflow_q <= any_event && (valid_kept || event_count > EVENT_COUNT_W'(1));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
    end else if (any_event && !valid_kept) begin
      first_q <= first_detail;
    end
  end

  assign log_valid = valid_q;
  assign log_overflow = overflow_q;
  assign log_count = count_q;
  assign log_first = first_q;

endmodule
