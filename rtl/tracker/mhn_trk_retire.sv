module mhn_trk_retire
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // trackers ready to retire
    input logic [TRACKERS-1:0] retire_request,
    output logic [TRACKERS-1:0] retire_pick,
    input logic [TRACKERS-1:0][REQUESTER_W-1:0] requester,
    input logic [TRACKERS-1:0][PARTITION_W-1:0] partition,

    // slot events
    input slot_event_t slot_done,
    input logic slot_create_valid,

    // removal from the chains, one per cycle
    output logic remove_valid,
    output logic [ENTRY_W-1:0] remove_entry,
    output tracker_free_t free
);

  logic [TRACKERS-1:0] grant;
  logic [TRACKER_W-1:0] grant_index;
  logic grant_valid;
  logic pick_allowed;
  logic retire_q;
  logic [TRACKER_W-1:0] retire_index_q;
  logic create_q;
  slot_event_t done_q;

  // a slot removal takes the cycle after its done pulse, and a slot
  // insertion the cycle after its create pulse, so no tracker is picked in
  // either pulse cycle. Nor in the insertion cycle, because a slot placed
  // ahead of a pulled WriteBack at the head clears the WriteBack's head flag
  // only at the end of that cycle.
  assign pick_allowed = !slot_done.valid && !slot_create_valid && !create_q;
  assign retire_pick  = grant & {TRACKERS{pick_allowed}};

  mhn_rr_arbiter #(
      .N(TRACKERS)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(retire_request),
      .advance(pick_allowed),
      .grant(grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= 1'b0;
      retire_index_q <= '0;
      create_q <= 1'b0;
      done_q <= '0;
    end else begin
      retire_q <= grant_valid && pick_allowed;
      retire_index_q <= grant_index;
      create_q <= slot_create_valid;
      done_q <= slot_done;
    end
  end

  assign remove_valid = retire_q || done_q.valid;
  assign remove_entry = done_q.valid ? slot_entry(done_q.slot) : ENTRY_W'(retire_index_q);

  always_comb begin
    free = '0;
    free.valid = retire_q;
    free.requester = requester[retire_index_q];
    free.partition = partition[retire_index_q];
    free.index = retire_index_q;
  end

endmodule
