module mhn_sf_write_queue
  import mhn_pkg::*;
  import mhn_sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // rows from S3
    input logic                   push_valid,
    input logic    [SF_SET_W-1:0] push_set,
    input sf_row_t                push_row,

    // S0 search
    input  logic    [SF_SET_W-1:0] search_set,
    output logic                   search_hit,
    output sf_row_t                search_row,

    // one drain per cycle into a bank not read this cycle
    input  logic    [     SF_BANKS-1:0] bank_busy,
    output logic                        drain_valid,
    output logic    [    SF_BANK_W-1:0] drain_bank,
    output logic    [SF_ROW_ADDR_W-1:0] drain_row_addr,
    output sf_row_t                     drain_row,

    output logic [SF_WQ_COUNT_W-1:0] count
);

  logic [SF_WQ_DEPTH-1:0] valid_q;
  logic [SF_WQ_DEPTH-1:0][SF_SET_W-1:0] set_q;
  sf_row_t [SF_WQ_DEPTH-1:0] row_q;

  logic [SF_WQ_DEPTH-1:0] search_match;
  logic [SF_WQ_DEPTH-1:0] push_match;
  logic [SF_WQ_DEPTH-1:0] push_free;
  logic [SF_WQ_DEPTH-1:0] push_pick;
  logic [SF_WQ_DEPTH-1:0] drained;

  function automatic logic [SF_WQ_DEPTH-1:0] lowest(input logic [SF_WQ_DEPTH-1:0] vector);
    return vector & (~vector + 1'b1);
  endfunction

  // search
  for (genvar entry = 0; entry < SF_WQ_DEPTH; entry++) begin : g_match
    assign search_match[entry] = valid_q[entry] && (set_q[entry] == search_set);
    assign push_match[entry]   = valid_q[entry] && (set_q[entry] == push_set);
  end

  // at most one entry per set, because a push merges into the entry of its set
  always_comb begin
    search_row = '0;
    for (int unsigned entry = 0; entry < SF_WQ_DEPTH; entry++) begin
      search_row |= search_match[entry] ? row_q[entry] : '0;
    end
  end

  assign search_hit = (search_match != '0);

  // drain the lowest entry whose bank is idle
  always_comb begin
    logic [SF_WQ_DEPTH-1:0] candidates;
    for (int unsigned entry = 0; entry < SF_WQ_DEPTH; entry++) begin
      candidates[entry] = valid_q[entry] && !bank_busy[set_bank(set_q[entry])];
    end
    drained = lowest(candidates);
    drain_valid = (drained != '0);
    drain_bank = '0;
    drain_row_addr = '0;
    drain_row = '0;
    for (int unsigned entry = 0; entry < SF_WQ_DEPTH; entry++) begin
      drain_bank |= drained[entry] ? set_bank(set_q[entry]) : '0;
      drain_row_addr |= drained[entry] ? set_row(set_q[entry]) : '0;
      drain_row |= drained[entry] ? row_q[entry] : '0;
    end
  end

  // push merges into its set, else takes the lowest free entry; an entry that
  // drains in the same cycle stays valid with the newer row
  assign push_free = lowest(~valid_q);
  assign push_pick = (push_match != '0) ? push_match : push_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (push_valid || (drained != '0)) begin
      valid_q <= (valid_q & ~drained) | (push_valid ? push_pick : '0);
    end
  end

  for (genvar entry = 0; entry < SF_WQ_DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push_valid && push_pick[entry]) begin
        set_q[entry] <= push_set;
        row_q[entry] <= push_row;
      end
    end
  end

  assign count = SF_WQ_COUNT_W'($countones(valid_q));

endmodule
