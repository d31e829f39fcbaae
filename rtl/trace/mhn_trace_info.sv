module mhn_trace_info
  import mhn_pkg::*;
  import mhn_trace_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // writes: acceptance, lookup result, filter eviction
    input logic accept_valid,
    input logic [TXN_W-1:0] accept_hid,
    input logic [LINE_ADDR_W-1:0] accept_line,
    input logic [PARTITION_W-1:0] accept_partition,
    /* verilator lint_off UNUSEDSIGNAL */
    // the outcome's slot and the victim's presence are not traced
    input lookup_result_t sf_trc_result,
    input evict_t sf_trc_evict,
    /* verilator lint_on UNUSEDSIGNAL */

    // line lookups, asked in the handshake cycle and answered in the next
    input trace_query_t [QUERIES-1:0] queries,
    output logic [QUERIES-1:0][LINE_ADDR_W-1:0] query_lines,

    // partition and states, read in the cycle they are asked
    input logic [TAPS-1:0][TXN_W-1:0] keys,
    output trace_info_t [TAPS-1:0] infos,
    input logic [TXN_W-1:0] note_hid,
    output trace_note_t note
);

  localparam int unsigned INDEX_W = $clog2(HOME_IDS);

  typedef struct packed {
    logic               known;
    logic               slot;
    logic [INDEX_W-1:0] index;
  } info_index_t;

  function automatic info_index_t info_index(input logic [TXN_W-1:0] hid);
    info_index_t result;
    result = '0;
    if (hid_is_slot(hid) && hid[TXN_W-2:BI_SLOT_W] == '0) begin
      result.known = 1'b1;
      result.slot  = 1'b1;
      result.index = INDEX_W'(TRACKERS) + INDEX_W'(hid[BI_SLOT_W-1:0]);
    end else if (32'(hid) < TRACKERS) begin
      result.known = 1'b1;
      result.index = INDEX_W'(hid);
    end
    return result;
  endfunction

  // partition and states per home txn_id
  trace_info_t [HOME_IDS-1:0] info_q;
  info_index_t accept_index;
  /* verilator lint_off UNUSEDSIGNAL */
  info_index_t result_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign accept_index = info_index(accept_hid);
  assign result_index = info_index(sf_trc_result.hid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q <= '0;
    end else begin
      if (accept_valid && accept_index.known) begin
        info_q[accept_index.index] <= '{
            given: 1'b1,
            partition: accept_partition,
            state_before: DIR_I,
            state_after: DIR_I
        };
      end
      if (sf_trc_result.valid && sf_trc_result.outcome == LOOKUP_DONE && result_index.known) begin
        info_q[result_index.index].state_before <= sf_trc_result.decision.state_before;
        info_q[result_index.index].state_after  <= sf_trc_result.decision.state_after;
      end
      if (sf_trc_evict.valid) begin
        info_q[TRACKERS+32'(sf_trc_evict.slot)] <= '{
            given: 1'b1,
            partition: sf_trc_evict.partition,
            state_before: sf_trc_evict.state,
            state_after: DIR_I
        };
      end
    end
  end

  always_comb begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      info_index_t key_index;
      /* verilator lint_on UNUSEDSIGNAL */
      key_index  = info_index(keys[tap]);
      infos[tap] = key_index.known ? info_q[key_index.index] : '0;
    end
  end

  // note of a memory write as it is handed over
  trace_info_t note_info;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    info_index_t note_index;
    /* verilator lint_on UNUSEDSIGNAL */
    note_index = info_index(note_hid);
    note_info = note_index.known ? info_q[note_index.index] : '0;
    note = '0;
    if (note_info.given) begin
      note.partition = note_info.partition;
      note.state_before = note_info.state_before;
      note.state_after = note_info.state_after;
    end
  end

  // slot lines, written at the eviction
  logic [BI_SLOTS-1:0][LINE_ADDR_W-1:0] slot_line_q;

  always_ff @(posedge clk) begin
    if (sf_trc_evict.valid) begin
      slot_line_q[sf_trc_evict.slot] <= sf_trc_evict.line_addr;
    end
  end

  // tracker lines, one copy per query
  for (genvar query = 0; query < QUERIES; query++) begin : g_query
    info_index_t query_index;
    /* verilator lint_off UNUSEDSIGNAL */
    info_index_t query_index_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LINE_ADDR_W-1:0] tracker_line;
    logic [LINE_ADDR_W-1:0] slot_line_read_q;

    assign query_index = info_index(queries[query].hid);

    // The reduced build would keep each copy in flops, five identical
    // tables, so the copies are placed in macros in every build.
    mhn_ram_1r1w #(
        .WIDTH (LINE_ADDR_W),
        .DEPTH (TRACKERS),
        .MACROS(1'b1)
    ) u_lines (
        .clk(clk),
        .read_enable(queries[query].valid && query_index.known && !query_index.slot),
        .read_addr(TRACKER_W'(queries[query].hid)),
        .read_data(tracker_line),
        .write_enable(accept_valid && accept_index.known && !accept_index.slot),
        .write_addr(TRACKER_W'(accept_hid)),
        .write_data(accept_line)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        query_index_q <= '0;
      end else if (queries[query].valid) begin
        query_index_q <= query_index;
      end
    end

    always_ff @(posedge clk) begin
      if (queries[query].valid && query_index.slot) begin
        slot_line_read_q <= slot_line_q[queries[query].hid[BI_SLOT_W-1:0]];
      end
    end

    assign query_lines[query] = !query_index_q.known ? '0 :
        query_index_q.slot ? slot_line_read_q : tracker_line;
  end

endmodule
