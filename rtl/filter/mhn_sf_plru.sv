module mhn_sf_plru
  import mhn_pkg::*;
(
    input  logic [SF_PLRU_W-1:0] plru,
    input  logic [  SF_WAYS-1:0] allowed,
    input  logic                 touch_valid,
    input  logic [ SF_WAY_W-1:0] touch_way,
    output logic [ SF_WAY_W-1:0] victim_way,
    output logic [SF_PLRU_W-1:0] plru_next
);

  localparam int unsigned NODES = 2 * SF_WAYS - 1;

  // node n has children 2n + 1 (lower ways) and 2n + 2, inner nodes first,
  // then one leaf per way
  logic [NODES-1:0] subtree_allowed;

  assign subtree_allowed[NODES-1:SF_PLRU_W] = allowed;

  for (genvar node = 0; node < SF_PLRU_W; node++) begin : g_subtree
    assign subtree_allowed[node] = subtree_allowed[2*node+1] | subtree_allowed[2*node+2];
  end

  // victim walk
  // a node bit of 0 goes to the lower half, and only halves that hold a way
  // of the partition mask are entered, so a partition never picks a victim
  // outside its ways
  always_comb begin
    int unsigned node;
    logic lower_ok;
    logic upper_ok;
    logic go_upper;
    node = 0;
    for (int unsigned level = 0; level < SF_WAY_W; level++) begin
      lower_ok = subtree_allowed[2*node+1];
      upper_ok = subtree_allowed[2*node+2];
      go_upper = (lower_ok && upper_ok) ? plru[node] : upper_ok;
      node = 2 * node + 1 + int'(go_upper);
    end
    victim_way = SF_WAY_W'(node - SF_PLRU_W);
  end

  // touch
  // every node on the path turns away from the touched way, whatever the mask
  always_comb begin
    int unsigned node;
    logic in_upper;
    plru_next = plru;
    node = 0;
    for (int unsigned level = 0; level < SF_WAY_W; level++) begin
      in_upper = touch_way[SF_WAY_W-1-level];
      if (touch_valid) begin
        plru_next[node] = !in_upper;
      end
      node = 2 * node + 1 + int'(in_upper);
    end
  end

endmodule
