module mhn_db_lines
  import mhn_pkg::*;
  import mhn_db_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // reservations and binds
    input db_alloc_req_t [ALLOC_PORTS-1:0] alloc_req,
    output logic [ALLOC_PORTS-1:0] alloc_ready,
    output logic [ALLOC_PORTS-1:0][DB_LINE_W-1:0] alloc_line,

    // allocation for a fill without a reserved line
    input logic fill_alloc_want,
    output logic fill_alloc_ok,
    output logic [DB_LINE_W-1:0] fill_alloc_line,
    input logic fill_alloc_take,

    // releases
    input db_release_t [RELEASE_PORTS-1:0] release_req,

    // dat in lookup by home id
    input logic dat_in_valid,
    input logic [TXN_W-1:0] dat_in_hid,
    output logic match_found,
    output logic [DB_LINE_W-1:0] match_line,
    output logic match_landed,
    input logic land_valid,
    input logic [DB_LINE_W-1:0] land_line,

    // write pipeline
    input line_update_t update,

    // line state of the w1 op and of the read port
    input logic [DB_LINE_W-1:0] w1_line,
    output logic [MASK_W-1:0] w1_line_mask,
    output logic w1_line_error,
    input logic [DB_LINE_W-1:0] ram_read_line,
    output logic [MASK_W-1:0] read_line_mask,
    output logic read_line_error,
    output logic [DB_LINES-1:0] line_free
);

  localparam int unsigned GROUP_LINE_W = $clog2(GROUP_LINES);

  logic [DB_LINES-1:0] free_q;
  logic [DB_LINES-1:0] bound_q;
  logic [DB_LINES-1:0] landed_q;
  logic [DB_LINES-1:0] io_q;
  logic [DB_LINES-1:0][TXN_W-1:0] hid_q;
  logic [DB_LINES-1:0][MASK_W-1:0] mask_q;
  logic [DB_LINES-1:0] error_q;
  logic [FREE_COUNT_W-1:0] free_count_q;
  logic [FREE_COUNT_W-1:0] io_count_q;

  logic [DB_LINES-1:0] free_next;
  logic [DB_LINES-1:0] free_or_released;
  logic [DB_LINES-1:0] io_next;

  logic [LINE_GROUPS-1:0] candidate_valid;
  logic [LINE_GROUPS-1:0][DB_LINE_W-1:0] candidate_line;
  logic [LINE_GROUPS-1:0] candidate_used;
  logic [FREE_COUNT_W-1:0] taken;
  logic [ALLOC_PORTS-1:0] reserve_fire;
  logic [ALLOC_PORTS-1:0] bind_fire;
  logic [DB_LINES-1:0] match;

  // one free line per group, found in parallel
  for (genvar group = 0; group < LINE_GROUPS; group++) begin : g_candidate
    always_comb begin
      candidate_valid[group] = 1'b0;
      candidate_line[group]  = '0;
      for (int offset = GROUP_LINES - 1; offset >= 0; offset--) begin
        if (free_q[group*GROUP_LINES+offset]) begin
          candidate_valid[group] = 1'b1;
          candidate_line[group]  = {GROUP_W'(group), GROUP_LINE_W'(offset)};
        end
      end
    end
  end

  // allocation order fill, slot, tracker, i/o, with FILL_RESERVE lines kept
  // from reservations so that a fill never waits on one
  always_comb begin
    candidate_used = '0;
    taken = '0;
    fill_alloc_ok = 1'b0;
    fill_alloc_line = '0;
    alloc_ready = '0;
    alloc_line = '0;

    if (fill_alloc_want) begin
      for (int group = LINE_GROUPS - 1; group >= 0; group--) begin
        if (candidate_valid[group]) begin
          fill_alloc_ok   = 1'b1;
          fill_alloc_line = candidate_line[group];
        end
      end
      if (fill_alloc_ok) begin
        candidate_used[fill_alloc_line[DB_LINE_W-1-:GROUP_W]] = 1'b1;
        taken = taken + 1'b1;
      end
    end

    for (int rank = 0; rank < ALLOC_PORTS; rank++) begin
      int port;
      logic found;
      logic [DB_LINE_W-1:0] line;
      port  = (rank == 0) ? ALLOC_SLOT : ((rank == 1) ? ALLOC_TRACKER : ALLOC_IO);
      found = 1'b0;
      line  = '0;
      for (int group = LINE_GROUPS - 1; group >= 0; group--) begin
        if (candidate_valid[group] && !candidate_used[group]) begin
          found = 1'b1;
          line  = candidate_line[group];
        end
      end
      if (alloc_req[port].bind_line) begin
        alloc_ready[port] = 1'b1;
        alloc_line[port]  = alloc_req[port].line;
      end else if (alloc_req[port].valid && found &&
                   (free_count_q > FREE_COUNT_W'(FILL_RESERVE) + taken) &&
                   ((port != ALLOC_IO) || (io_count_q < FREE_COUNT_W'(IO_DB_LINES)))) begin
        alloc_ready[port] = 1'b1;
        alloc_line[port] = line;
        candidate_used[line[DB_LINE_W-1-:GROUP_W]] = 1'b1;
        taken = taken + 1'b1;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < ALLOC_PORTS; port++) begin
      reserve_fire[port] = alloc_req[port].valid && !alloc_req[port].bind_line && alloc_ready[port];
      bind_fire[port] = alloc_req[port].valid && alloc_req[port].bind_line;
    end
  end

  // per line state
  for (genvar line = 0; line < DB_LINES; line++) begin : g_line
    localparam logic [DB_LINE_W-1:0] LINE = DB_LINE_W'(line);

    logic released;
    logic fill_hit;
    logic [ALLOC_PORTS-1:0] reserve_hit;
    logic [ALLOC_PORTS-1:0] bind_hit;
    logic hid_reused;

    always_comb begin
      released = 1'b0;
      for (int port = 0; port < RELEASE_PORTS; port++) begin
        if (release_req[port].valid && (release_req[port].line == LINE)) begin
          released = 1'b1;
        end
      end
      fill_hit   = fill_alloc_take && (fill_alloc_line == LINE);
      hid_reused = 1'b0;
      for (int port = 0; port < ALLOC_PORTS; port++) begin
        reserve_hit[port] = reserve_fire[port] && (alloc_line[port] == LINE);
        bind_hit[port] = bind_fire[port] && (alloc_req[port].line == LINE);
        if ((reserve_fire[port] || bind_fire[port]) && (alloc_req[port].hid == hid_q[line])) begin
          hid_reused = 1'b1;
        end
      end
      free_or_released[line] = free_q[line] || released;
      free_next[line] = free_or_released[line] && !fill_hit && (reserve_hit == '0);
      io_next[line] = (io_q[line] && !released) || reserve_hit[ALLOC_IO];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_q[line]   <= 1'b1;
        bound_q[line]  <= 1'b0;
        landed_q[line] <= 1'b0;
        io_q[line]     <= 1'b0;
        mask_q[line]   <= '0;
        error_q[line]  <= 1'b0;
      end else begin
        free_q[line] <= free_next[line];
        io_q[line]   <= io_next[line];

        // a ReadOnce line outlives its tracker until the i/o port reads it,
        // and leaves the dat in match once its home id is bound again
        if (released || fill_hit) begin
          bound_q[line] <= 1'b0;
        end else if (bind_hit != '0) begin
          bound_q[line] <= 1'b1;
        end else if (hid_reused) begin
          bound_q[line] <= 1'b0;
        end
        for (int port = 0; port < ALLOC_PORTS; port++) begin
          if (reserve_hit[port]) begin
            bound_q[line] <= (alloc_req[port].hid != HID_DISCARD);
          end
        end

        if ((reserve_hit != '0) || (bind_hit != '0)) begin
          landed_q[line] <= 1'b0;
        end else if (land_valid && (land_line == LINE)) begin
          landed_q[line] <= 1'b1;
        end

        if (fill_hit || (reserve_hit != '0)) begin
          mask_q[line]  <= '0;
          error_q[line] <= 1'b0;
        end else if (update.valid && (update.line == LINE)) begin
          mask_q[line]  <= update.mask;
          error_q[line] <= update.error;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int port = 0; port < ALLOC_PORTS; port++) begin
        if (reserve_hit[port] || bind_hit[port]) begin
          hid_q[line] <= alloc_req[port].hid;
        end
      end
    end
  end

  // counts for the next cycle's reservations
  // the fill take comes late from the dat in match and is subtracted last to
  // keep it off the count path. this equals the count of free_next because
  // every line taken in a cycle was free in it.
  logic [FREE_COUNT_W-1:0] free_or_released_count;
  logic [FREE_COUNT_W-1:0] reserve_fire_count;

  assign free_or_released_count = FREE_COUNT_W'($countones(free_or_released));
  assign reserve_fire_count = FREE_COUNT_W'($countones(reserve_fire));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= FREE_COUNT_W'(DB_LINES);
      io_count_q   <= '0;
    end else begin
      free_count_q <= free_or_released_count - reserve_fire_count - FREE_COUNT_W'(fill_alloc_take);
      io_count_q   <= FREE_COUNT_W'($countones(io_next));
    end
  end

  // dat in lookup, from a copy of the D1 home id of mhn_db_write so that the
  // search starts at a flop of this module
  logic [TXN_W-1:0] match_hid_q;

  always_ff @(posedge clk) begin
    if (dat_in_valid) begin
      match_hid_q <= dat_in_hid;
    end
  end

  always_comb begin
    match_found  = 1'b0;
    match_line   = '0;
    match_landed = 1'b0;
    for (int line = DB_LINES - 1; line >= 0; line--) begin
      match[line] = !free_q[line] && bound_q[line] && (hid_q[line] == match_hid_q);
      if (match[line]) begin
        match_found  = 1'b1;
        match_line   = DB_LINE_W'(line);
        match_landed = landed_q[line];
      end
    end
  end

  assign line_free = free_q;

  // line state selects
  assign w1_line_mask = mask_q[w1_line];
  assign w1_line_error = error_q[w1_line];
  assign read_line_mask = mask_q[ram_read_line];
  assign read_line_error = error_q[ram_read_line];

endmodule
