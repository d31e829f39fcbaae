module mhn_trk_snapshot
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // head of the line's chain from the cam search
    input logic search_done,
    input logic search_found,
    input logic [ENTRY_W-1:0] search_head,

    // chain and tracker state
    input logic [ENTRIES-1:0] entry_valid,
    input logic [ENTRIES-1:0] head,
    input logic [ENTRIES-1:0] next_valid,
    input logic [ENTRIES-1:0][ENTRY_W-1:0] next,
    input entry_view_t [TRACKERS-1:0] view,

    output snap_entry_t [TRACE_SNAP_ENTRIES-1:0] snap
);

  localparam int unsigned SNAP_W = $clog2(TRACE_SNAP_ENTRIES);
  localparam logic [3:0] SNAP_OPCODE_SLOT = 4'd10;

  logic walking_q;
  logic [ENTRY_W-1:0] entry_q;
  logic [SNAP_W-1:0] position_q;
  snap_entry_t record;
  logic is_slot;

  // the chain is walked from its head in accept order, one entry per cycle
  assign is_slot = (entry_q >= ENTRY_W'(TRACKERS));

  always_comb begin
    record = '0;
    record.valid = entry_valid[entry_q];
    record.hid = entry_hid(entry_q);
    record.active = head[entry_q];
    if (is_slot) begin
      record.requester = AGENT_HOME;
      record.opcode = req_op_e'(SNAP_OPCODE_SLOT);
      record.txn_id = HID_DISCARD;
    end else begin
      record.requester = view[entry_q[TRACKER_W-1:0]].requester;
      record.opcode = view[entry_q[TRACKER_W-1:0]].opcode;
      record.txn_id = view[entry_q[TRACKER_W-1:0]].txn_id;
      record.looked_up = (view[entry_q[TRACKER_W-1:0]].lk_state == LK_ACTIVE);
      record.granted = view[entry_q[TRACKER_W-1:0]].granted;
      record.compack_pending = view[entry_q[TRACKER_W-1:0]].compack_pending;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      entry_q <= '0;
      position_q <= '0;
      snap <= '0;
    end else if (search_done) begin
      walking_q <= search_found;
      entry_q <= search_head;
      position_q <= '0;
      snap <= '0;
    end else if (walking_q) begin
      snap[position_q] <= record;
      entry_q <= next[entry_q];
      position_q <= position_q + 1'b1;
      if (!next_valid[entry_q] || !entry_valid[entry_q] ||
          (position_q == SNAP_W'(TRACE_SNAP_ENTRIES - 1))) begin
        walking_q <= 1'b0;
      end
    end
  end

endmodule
