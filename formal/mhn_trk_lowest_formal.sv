module mhn_trk_lowest_formal
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic [TRACKERS-1:0] tracker_request,
    input logic [ ENTRIES-1:0] entry_request
);

  logic [ TRACKERS-1:0] tracker_grant;
  logic [TRACKER_W-1:0] tracker_grant_index;
  logic [  ENTRIES-1:0] entry_grant;
  logic [  ENTRY_W-1:0] entry_grant_index;

  assign tracker_grant = lowest_tracker(tracker_request);
  assign tracker_grant_index = tracker_index(tracker_grant);
  assign entry_grant = lowest_entry(entry_request);
  assign entry_grant_index = entry_index(entry_grant);

  // one-hot grant to the lowest requester, and its index
  always_comb begin
    assert ((tracker_grant != '0) == (tracker_request != '0));
    assert ((tracker_grant & (tracker_grant - 1'b1)) == '0);
    assert ((tracker_grant & ~tracker_request) == '0);
    assert ((tracker_request & (tracker_grant - 1'b1)) == '0);
    if (tracker_grant != '0) begin
      assert (tracker_grant[tracker_grant_index]);
    end

    assert ((entry_grant != '0) == (entry_request != '0));
    assert ((entry_grant & (entry_grant - 1'b1)) == '0);
    assert ((entry_grant & ~entry_request) == '0);
    assert ((entry_request & (entry_grant - 1'b1)) == '0);
    if (entry_grant != '0) begin
      assert (entry_grant[entry_grant_index]);
    end
  end

endmodule
