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

  localparam int unsigned SNAP_W = $clog2(TRACE_SNAP_ENTRIES);
  localparam logic [3:0] SNAP_OPCODE_SLOT = 4'd10;

  // The lowest matching home id is taken one per cycle, and the whole set
  // is shown in one cycle at the end, so a reader never sees part of it.
  logic walking_q;
  logic [ENTRIES-1:0] remaining_q;
  logic [SNAP_W-1:0] position_q;
  snap_entry_t [TRACE_SNAP_ENTRIES-1:0] staged_q;
  logic [ENTRIES-1:0] first;
  logic [ENTRY_W-1:0] first_entry;
  logic last;
  snap_entry_t record;

  assign first = remaining_q & (~remaining_q + 1'b1);

  always_comb begin
    first_entry = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (first[e]) begin
        first_entry = ENTRY_W'(e);
      end
    end
  end

  assign last = ((remaining_q & ~first) == '0) || (position_q == SNAP_W'(TRACE_SNAP_ENTRIES - 1));

  always_comb begin
    record = '0;
    record.valid = entry_valid[first_entry];
    record.hid = entry_hid(first_entry);
    record.active = head[first_entry];
    if (first_entry >= ENTRY_W'(TRACKERS)) begin
      record.requester = AGENT_HOME;
      record.opcode = req_op_e'(SNAP_OPCODE_SLOT);
      record.txn_id = HID_DISCARD;
    end else begin
      record.requester = view[first_entry[TRACKER_W-1:0]].requester;
      record.opcode = view[first_entry[TRACKER_W-1:0]].opcode;
      record.txn_id = view[first_entry[TRACKER_W-1:0]].txn_id;
      record.looked_up = (view[first_entry[TRACKER_W-1:0]].lk_state == LK_ACTIVE);
      record.granted = view[first_entry[TRACKER_W-1:0]].granted;
      record.compack_pending = view[first_entry[TRACKER_W-1:0]].compack_pending;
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
        remaining_q <= remaining_q & ~first;
        position_q <= position_q + 1'b1;
        staged_q[position_q] <= record;
        if (last) begin
          walking_q <= 1'b0;
          snap <= staged_q;
          snap[position_q] <= record;
        end
      end
    end
  end

endmodule
