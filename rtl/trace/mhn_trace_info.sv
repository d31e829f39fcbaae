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

  // tables indexed by the low home id bits only, because an index computed
  // over all home ids turns every read into a wide shifter
  function automatic logic names_tracker(input logic [TXN_W-1:0] hid);
    return 32'(hid) < TRACKERS;
  endfunction

  function automatic logic names_slot(input logic [TXN_W-1:0] hid);
    return hid_is_slot(hid) && hid[TXN_W-2:BI_SLOT_W] == '0;
  endfunction

  // partition and states per home txn_id
  trace_info_t [TRACKERS-1:0] tracker_info_q;
  trace_info_t [BI_SLOTS-1:0] slot_info_q;
  logic [TRACKER_W-1:0] accept_tracker;
  logic [BI_SLOT_W-1:0] accept_slot;
  logic [TRACKER_W-1:0] result_tracker;
  logic [BI_SLOT_W-1:0] result_slot;
  logic result_done;

  assign accept_tracker = accept_hid[TRACKER_W-1:0];
  assign accept_slot = accept_hid[BI_SLOT_W-1:0];
  assign result_tracker = sf_trc_result.hid[TRACKER_W-1:0];
  assign result_slot = sf_trc_result.hid[BI_SLOT_W-1:0];
  assign result_done = sf_trc_result.valid && sf_trc_result.outcome == LOOKUP_DONE;

  // each entry compares its own index, because a write through a computed
  // index into the packed table would shift the whole table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_info_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < TRACKERS; entry++) begin
        if (accept_valid && names_tracker(accept_hid) && accept_tracker == TRACKER_W'(entry)) begin
          tracker_info_q[entry] <= '{
              given: 1'b1,
              partition: accept_partition,
              state_before: DIR_I,
              state_after: DIR_I
          };
        end
        if (result_done && names_tracker(
                sf_trc_result.hid
            ) && result_tracker == TRACKER_W'(entry)) begin
          tracker_info_q[entry].state_before <= sf_trc_result.decision.state_before;
          tracker_info_q[entry].state_after  <= sf_trc_result.decision.state_after;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_info_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < BI_SLOTS; entry++) begin
        if (accept_valid && names_slot(accept_hid) && accept_slot == BI_SLOT_W'(entry)) begin
          slot_info_q[entry] <= '{
              given: 1'b1,
              partition: accept_partition,
              state_before: DIR_I,
              state_after: DIR_I
          };
        end
        if (result_done && names_slot(sf_trc_result.hid) && result_slot == BI_SLOT_W'(entry)) begin
          slot_info_q[entry].state_before <= sf_trc_result.decision.state_before;
          slot_info_q[entry].state_after  <= sf_trc_result.decision.state_after;
        end
        if (sf_trc_evict.valid && sf_trc_evict.slot == BI_SLOT_W'(entry)) begin
          slot_info_q[entry] <= '{
              given: 1'b1,
              partition: sf_trc_evict.partition,
              state_before: sf_trc_evict.state,
              state_after: DIR_I
          };
        end
      end
    end
  end

  function automatic trace_info_t info_read(input trace_info_t [TRACKERS-1:0] trackers,
                                            input trace_info_t [BI_SLOTS-1:0] slots,
                                            input logic [TXN_W-1:0] hid);
    if (names_tracker(hid)) begin
      return trackers[hid[TRACKER_W-1:0]];
    end
    if (names_slot(hid)) begin
      return slots[hid[BI_SLOT_W-1:0]];
    end
    return '0;
  endfunction

  always_comb begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      infos[tap] = info_read(tracker_info_q, slot_info_q, keys[tap]);
    end
  end

  // note of a memory write as it is handed over
  trace_info_t note_info;

  always_comb begin
    note_info = info_read(tracker_info_q, slot_info_q, note_hid);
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
    logic query_tracker;
    logic query_slot;
    logic query_tracker_q;
    logic query_slot_q;
    logic [LINE_ADDR_W-1:0] tracker_line;
    logic [LINE_ADDR_W-1:0] slot_line_read_q;

    assign query_tracker = names_tracker(queries[query].hid);
    assign query_slot = names_slot(queries[query].hid);

    // macros in every build, because the reduced build's copies in flops
    // would cost a table and five read selects
    mhn_ram_1r1w #(
        .WIDTH (LINE_ADDR_W),
        .DEPTH (TRACKERS),
        .MACROS(1'b1)
    ) u_lines (
        .clk(clk),
        .read_enable(queries[query].valid && query_tracker),
        .read_addr(queries[query].hid[TRACKER_W-1:0]),
        .read_data(tracker_line),
        .write_enable(accept_valid && names_tracker(accept_hid)),
        .write_addr(accept_tracker),
        .write_data(accept_line)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        query_tracker_q <= 1'b0;
        query_slot_q <= 1'b0;
      end else if (queries[query].valid) begin
        query_tracker_q <= query_tracker;
        query_slot_q <= query_slot;
      end
    end

    always_ff @(posedge clk) begin
      if (queries[query].valid && query_slot) begin
        slot_line_read_q <= slot_line_q[queries[query].hid[BI_SLOT_W-1:0]];
      end
    end

    assign query_lines[query] = query_slot_q ? slot_line_read_q :
        query_tracker_q ? tracker_line : '0;
  end

endmodule
