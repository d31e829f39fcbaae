module mhn_trk_snapshot
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // every entry that holds the line, from the cam search
    input logic search_done,
    input logic [ENTRIES-1:0] search_match,

    // chain and tracker state
    input logic [ENTRIES-1:0] entry_valid,
    input logic [ENTRIES-1:0] head,
    input entry_view_t [TRACKERS-1:0] view,

    output snap_entry_t [TRACE_SNAP_ENTRIES-1:0] snap
);

  localparam int unsigned POSITION_W = $clog2(TRACE_SNAP_ENTRIES);
  localparam logic [3:0] SNAP_OPCODE_SLOT = 4'd10;

  function automatic snap_entry_t record(input logic [ENTRY_W-1:0] entry);
    snap_entry_t result;
    result = '0;
    result.valid = entry_valid[entry];
    result.hid = entry_hid(entry);
    result.active = head[entry];
    if (entry >= ENTRY_W'(TRACKERS)) begin
      result.requester = AGENT_HOME;
      result.opcode = req_op_e'(SNAP_OPCODE_SLOT);
      result.txn_id = HID_DISCARD;
    end else begin
      result.requester = view[entry[TRACKER_W-1:0]].requester;
      result.opcode = view[entry[TRACKER_W-1:0]].opcode;
      result.txn_id = view[entry[TRACKER_W-1:0]].txn_id;
      result.looked_up = (view[entry[TRACKER_W-1:0]].lk_state == LK_ACTIVE);
      result.granted = view[entry[TRACKER_W-1:0]].granted;
      result.compack_pending = view[entry[TRACKER_W-1:0]].compack_pending;
    end
    return result;
  endfunction



  // The two lowest matching home ids are taken per cycle, and the whole set
  // is shown in one cycle at the end, so a reader never sees part of it.
  logic walking_q;
  logic [ENTRIES-1:0] remaining_q;
  logic [POSITION_W-1:0] position_q;
  snap_entry_t [TRACE_SNAP_ENTRIES-1:0] staged_q;
  snap_entry_t [TRACE_SNAP_ENTRIES-1:0] staged;
  logic [ENTRIES-1:0] first;
  logic [ENTRIES-1:0] rest;
  logic [ENTRIES-1:0] second;
  logic last;

  assign first  = remaining_q & (~remaining_q + 1'b1);
  assign rest   = remaining_q & ~first;
  assign second = rest & (~rest + 1'b1);
  assign last   = ((rest & ~second) == '0) || (position_q >= POSITION_W'(TRACE_SNAP_ENTRIES - 2));

  always_comb begin
    staged = staged_q;
    staged[position_q] = record(entry_index(first));
    if (rest != '0) begin
      staged[position_q+1'b1] = record(entry_index(second));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      remaining_q <= '0;
      position_q <= '0;
      staged_q <= '0;
      snap <= '0;
    end else begin
      snap <= '0;
      if (search_done) begin
        walking_q <= (search_match != '0);
        remaining_q <= search_match;
        position_q <= '0;
        staged_q <= '0;
      end else if (walking_q) begin
        remaining_q <= rest & ~second;
        position_q <= position_q + POSITION_W'(2);
        staged_q <= staged;
        if (last) begin
          walking_q <= 1'b0;
          snap <= staged;
        end
      end
    end
  end

endmodule
