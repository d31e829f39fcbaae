module mhn_mem_poison
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // read check
    input  logic [LINE_ADDR_W-1:0] lookup_line,
    output logic                   lookup_hit,

    // write results
    input  logic                   result_valid,
    input  logic [LINE_ADDR_W-1:0] result_line,
    input  logic                   result_error,
    input  logic                   result_full_line,
    output logic                   result_lost
);

  localparam int unsigned ENTRY_W = $clog2(POISON_ENTRIES);

  logic [POISON_ENTRIES-1:0] valid_q;
  logic [POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] line_q;
  logic [POISON_ENTRIES-1:0] lookup_match;
  logic [POISON_ENTRIES-1:0] result_match;
  logic free_found;
  logic [ENTRY_W-1:0] free_entry;
  logic insert;
  logic remove;

  always_comb begin
    for (int entry = 0; entry < POISON_ENTRIES; entry++) begin
      lookup_match[entry] = valid_q[entry] && (line_q[entry] == lookup_line);
      result_match[entry] = valid_q[entry] && (line_q[entry] == result_line);
    end
  end

  always_comb begin
    free_found = 1'b0;
    free_entry = '0;
    for (int entry = POISON_ENTRIES - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        free_found = 1'b1;
        free_entry = ENTRY_W'(entry);
      end
    end
  end

  // a failed write enters the table once, a full-line success removes it
  assign insert = result_valid && result_error && (result_match == '0) && free_found;
  assign remove = result_valid && !result_error && result_full_line;
  assign result_lost = result_valid && result_error && (result_match == '0) && !free_found;
  assign lookup_hit = (lookup_match != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int entry = 0; entry < POISON_ENTRIES; entry++) begin
        if (remove && result_match[entry]) begin
          valid_q[entry] <= 1'b0;
        end else if (insert && (free_entry == ENTRY_W'(entry))) begin
          valid_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert) begin
      line_q[free_entry] <= result_line;
    end
  end

endmodule
