module mhn_sf_write_queue
  import mhn_pkg::*;
  import mhn_sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // rows written by S3
    input logic                   s3_write_valid,
    input logic    [SF_SET_W-1:0] s3_write_set,
    input sf_row_t                s3_write_row,

    // S0 search
    input  logic                   search_valid,
    input  logic    [SF_SET_W-1:0] search_set,
    output logic                   search_hit,
    output sf_row_t                search_row,

    // one bank write per cycle, into a bank not read this cycle
    input  logic    [     SF_BANKS-1:0] bank_busy,
    output logic                        write_valid,
    output logic    [    SF_BANK_W-1:0] write_bank,
    output logic    [SF_ROW_ADDR_W-1:0] write_row_addr,
    output sf_row_t                     write_row,

    output logic [SF_WQ_COUNT_W-1:0] count
);

  logic [SF_WQ_DEPTH-1:0] valid_q;
  logic [SF_WQ_DEPTH-1:0][SF_SET_W-1:0] set_q;
  sf_row_t [SF_WQ_DEPTH-1:0] row_q;

  logic [SF_WQ_DEPTH-1:0] search_match;
  logic [SF_WQ_DEPTH-1:0] s3_match;
  logic [SF_WQ_DEPTH-1:0] candidates;
  logic [SF_WQ_DEPTH-1:0] push_pick;
  logic [SF_WQ_DEPTH-1:0] drained;
  logic [SF_WQ_DEPTH-1:0] replaced;
  logic search_drain;
  logic direct;
  logic push;
  logic [SF_SET_W-1:0] drain_set;
  sf_row_t drain_row;

  function automatic logic [SF_WQ_DEPTH-1:0] lowest(input logic [SF_WQ_DEPTH-1:0] vector);
    return vector & (~vector + 1'b1);
  endfunction

  // search
  for (genvar entry = 0; entry < SF_WQ_DEPTH; entry++) begin : g_match
    assign search_match[entry] = valid_q[entry] && (set_q[entry] == search_set);
    assign s3_match[entry] = valid_q[entry] && (set_q[entry] == s3_write_set);
    assign candidates[entry] = valid_q[entry] && !bank_busy[set_bank(set_q[entry])];
  end

  assign search_hit = (search_match != '0);
  assign search_drain = search_valid && search_hit;

  // write port order: the entry that S0 found, then the S3 row when its bank
  // is free, then the lowest entry whose bank is free
  assign direct = s3_write_valid && !search_drain && !bank_busy[set_bank(s3_write_set)];
  assign push = s3_write_valid && !direct;

  // a found entry is drained, so its row comes out of the one read mux. its
  // bank is free because the lookup skips the read.
  always_comb begin
    if (search_drain) begin
      drained = search_match;
    end else if (direct) begin
      drained = '0;
    end else begin
      drained = lowest(candidates);
    end
  end

  // at most one entry per set, because a push merges into the entry of its set
  always_comb begin
    drain_set = '0;
    drain_row = '0;
    for (int unsigned entry = 0; entry < SF_WQ_DEPTH; entry++) begin
      drain_set |= drained[entry] ? set_q[entry] : '0;
      drain_row |= drained[entry] ? row_q[entry] : '0;
    end
  end

  assign search_row = drain_row;

  // the queue is empty during the init walk, so the write row is all zero
  // there, which is what the walk writes
  assign write_valid = direct || (drained != '0);
  assign write_bank = set_bank(direct ? s3_write_set : drain_set);
  assign write_row_addr = set_row(direct ? s3_write_set : drain_set);
  assign write_row = direct ? s3_write_row : drain_row;

  // a push merges into its set, else takes the lowest free entry. an entry
  // that drains in the same cycle stays valid with the newer row. a direct
  // write drops the older row of its set.
  assign push_pick = (s3_match != '0) ? s3_match : lowest(~valid_q);
  assign replaced = direct ? s3_match : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (s3_write_valid || (drained != '0)) begin
      valid_q <= (valid_q & ~drained & ~replaced) | (push ? push_pick : '0);
    end
  end

  for (genvar entry = 0; entry < SF_WQ_DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push && push_pick[entry]) begin
        set_q[entry] <= s3_write_set;
        row_q[entry] <= s3_write_row;
      end
    end
  end

  assign count = SF_WQ_COUNT_W'($countones(valid_q));

endmodule
