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
    input logic [ENTRIES-1:0] head,
    input chain_view_t [TRACKERS-1:0] view,

    output snap_stream_t snap
);

  localparam logic [3:0] SNAP_OPCODE_SLOT = 4'd10;

  function automatic snap_entry_t record(input logic [ENTRY_W-1:0] entry);
    snap_entry_t result;
    result = '0;
    result.valid = 1'b1;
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

  // the two lowest matching home ids are passed on per cycle, as they stand
  // in that cycle, and done marks the last pair
  logic walking_q;
  logic [ENTRIES-1:0] remaining_q;
  logic [ENTRIES-1:0] first;
  logic [ENTRIES-1:0] rest;
  logic [ENTRIES-1:0] second;

  assign first  = lowest_entry(remaining_q);
  assign rest   = remaining_q & ~first;
  assign second = lowest_entry(rest);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      remaining_q <= '0;
      snap <= '0;
    end else begin
      snap <= '0;
      if (search_done) begin
        walking_q   <= 1'b1;
        remaining_q <= search_match;
      end else if (walking_q) begin
        remaining_q <= rest & ~second;
        if (first != '0) begin
          snap.entries[0] <= record(entry_index(first));
        end
        if (second != '0) begin
          snap.entries[1] <= record(entry_index(second));
        end
        if ((rest & ~second) == '0) begin
          walking_q <= 1'b0;
          snap.done <= 1'b1;
        end
      end
    end
  end

endmodule
