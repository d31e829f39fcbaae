module mhn_trk_search
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ingress
    /* verilator lint_off UNUSEDSIGNAL */
    // shared buses: the search keeps the fields it needs
    input  cam_search_t ing_trk_search_i1,
    input  alloc_req_t  ing_trk_alloc_i2,
    /* verilator lint_on UNUSEDSIGNAL */
    output cam_result_t trk_ing_cam_i2,

    // filter pipeline
    output logic trk_sf_lookup_valid,
    output lookup_req_t trk_sf_lookup,
    input logic sf_trk_lookup_ready,

    // back-invalidation slots
    input  slot_create_t bi_trk_slot_create,
    output slot_event_t  trk_bi_slot_start,

    // snoop dispatcher
    input wb_pull_search_t snp_trk_pull,
    output logic trk_snp_pull_taken,
    output logic [CLUSTERS-1:0] trk_snp_pulled,

    // trace
    output trace_tap_t trk_trc_tap_accept,
    output trace_tap_t trk_trc_tap_bi_accept,
    input line_req_t trc_trk_snap_req,
    output snap_stream_t trk_trc_snap,

    // tracker state
    input chain_view_t [TRACKERS-1:0] view,
    input logic remove_valid,
    input logic [ENTRY_W-1:0] remove_entry,

    // chain and lookup events to the trackers
    output logic [TRACKER_W-1:0] alloc_index,
    output logic alloc_linked,
    output logic alloc_pulled,
    output logic [TRACKERS-1:0] head,
    output logic [TRACKERS-1:0] head_next,
    output logic release_valid,
    output logic [ENTRY_W-1:0] release_entry,
    output logic demote_valid,
    output logic [ENTRY_W-1:0] demote_entry,
    output logic [TRACKERS-1:0] pull_mark,
    output hid_event_t owner_pulled,
    output logic [TRACKERS-1:0] issue,
    output logic [TRACKERS-1:0] wake_grant
);

  localparam logic [TRACE_TYPE_W-1:0] TRACE_TRACKER_ACCEPT = 6'h30;
  localparam logic [TRACE_TYPE_W-1:0] TRACE_SLOT_ACCEPT = 6'h31;

  // cam and chains
  logic [TRACKERS-1:0][REQUESTER_W-1:0] tracker_requester;
  logic [TRACKERS-1:0] tracker_unanswered;
  logic [TRACKERS-1:0] looked_up;
  logic [TRACKERS-1:0] pull_eligible;
  logic alloc_joins_chain;
  logic insert_valid;
  logic [LINE_ADDR_W-1:0] insert_line;
  logic [PARTITION_W-1:0] insert_partition;
  logic [BI_SLOT_W-1:0] insert_slot;
  logic [TXN_W-1:0] insert_follows;
  logic snap_done;
  logic [ENTRIES-1:0] snap_match;
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_head;
  logic [TRACKERS-1:0] entry_head_next;
  logic [ENTRIES-1:0] next_valid;
  logic [ENTRIES-1:0][ENTRY_W-1:0] next;
  logic [ENTRIES-1:0][LINE_ADDR_W-1:0] lines;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      tracker_requester[t] = view[t].requester;
      tracker_unanswered[t] = view[t].unanswered;
      looked_up[t] = (view[t].lk_state == LK_ACTIVE);
      pull_eligible[t] = view[t].pull_eligible;
    end
  end

  mhn_trk_cam u_cam (
      .clk(clk),
      .rst_n(rst_n),
      .search_valid(ing_trk_search_i1.valid),
      .search_line(ing_trk_search_i1.line_addr),
      .search_requester(ing_trk_search_i1.requester),
      .result_i2(trk_ing_cam_i2),
      .alloc_valid(ing_trk_alloc_i2.valid),
      .alloc_line(ing_trk_alloc_i2.addr[ADDR_W-1:LINE_OFFSET_W]),
      .alloc_opcode(ing_trk_alloc_i2.opcode),
      .alloc_requester(ing_trk_alloc_i2.requester),
      .alloc_joins_chain(alloc_joins_chain),
      .alloc_linked_i2(alloc_linked),
      .tracker_requester(tracker_requester),
      .tracker_unanswered(tracker_unanswered),
      .remove_valid(remove_valid),
      .remove_entry(remove_entry),
      .release_valid(release_valid),
      .release_entry(release_entry),
      .slot_create(bi_trk_slot_create),
      .looked_up(looked_up),
      .demote_valid(demote_valid),
      .demote_entry(demote_entry),
      .slot_start(trk_bi_slot_start),
      .insert_valid(insert_valid),
      .insert_line(insert_line),
      .insert_partition(insert_partition),
      .insert_slot(insert_slot),
      .insert_follows(insert_follows),
      .pull(snp_trk_pull),
      .pull_eligible(pull_eligible),
      .pull_taken(trk_snp_pull_taken),
      .pull_mark(pull_mark),
      .alloc_pulled(alloc_pulled),
      .pulled_clusters(trk_snp_pulled),
      .owner_pulled(owner_pulled),
      .snap_req(trc_trk_snap_req),
      .snap_done(snap_done),
      .snap_match(snap_match),
      .entry_valid(entry_valid),
      .head(entry_head),
      .head_next(entry_head_next),
      .next_valid(next_valid),
      .next(next),
      .lines(lines)
  );

  // allocation into the free tracker named in i2
  assign alloc_index = trk_ing_cam_i2.free_index;
  assign head = entry_head[TRACKERS-1:0];
  assign head_next = entry_head_next;

  // lookup arbiter
  logic [TRACKERS-1:0] wake_request;
  logic [TRACKERS-1:0] lookup_ready;
  logic release_tracker;
  logic [TRACKER_W-1:0] release_index;
  logic release_push;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      wake_request[t] = view[t].valid && (view[t].lk_state == LK_WAKE);
      lookup_ready[t] = view[t].valid && (view[t].lk_state == LK_READY);
    end
  end

  assign release_tracker = release_valid && (release_entry < ENTRY_W'(TRACKERS));
  assign release_index = release_entry[TRACKER_W-1:0];
  assign release_push = release_tracker && (view[release_index].lk_state == LK_WAIT) &&
      !view[release_index].pulled;

  mhn_trk_lookup_arb u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_joins_chain(alloc_joins_chain),
      .alloc_index(alloc_index),
      .release_push(release_push),
      .release_index(release_index),
      .wake_request(wake_request),
      .wake_grant(wake_grant),
      .ready(lookup_ready),
      .alloc_valid(ing_trk_alloc_i2.valid),
      .alloc_line(ing_trk_alloc_i2.addr[ADDR_W-1:LINE_OFFSET_W]),
      .alloc_requester(ing_trk_alloc_i2.requester),
      .alloc_partition(ing_trk_alloc_i2.partition),
      .alloc_opcode(ing_trk_alloc_i2.opcode),
      .issue(issue),
      .lookup_valid(trk_sf_lookup_valid),
      .lookup(trk_sf_lookup),
      .lookup_ready(sf_trk_lookup_ready)
  );

  // snapshot of the entries that hold a line, for the trace
  mhn_trk_snapshot u_snapshot (
      .clk(clk),
      .rst_n(rst_n),
      .search_done(snap_done),
      .search_match(snap_match),
      .head(entry_head),
      .view(view),
      .snap(trk_trc_snap)
  );

  // accept taps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_trc_tap_accept <= '0;
      trk_trc_tap_bi_accept <= '0;
    end else begin
      trk_trc_tap_accept <= '0;
      if (ing_trk_alloc_i2.valid) begin
        trk_trc_tap_accept.valid <= 1'b1;
        trk_trc_tap_accept.line_addr <= ing_trk_alloc_i2.addr[ADDR_W-1:LINE_OFFSET_W];
        trk_trc_tap_accept.msg_type <= TRACE_TRACKER_ACCEPT;
        trk_trc_tap_accept.point <= POINT_ACCEPT;
        trk_trc_tap_accept.src <= AGENT_W'(ing_trk_alloc_i2.requester);
        trk_trc_tap_accept.dst <= AGENT_HOME;
        trk_trc_tap_accept.txn_id <= TXN_W'(alloc_index);
        trk_trc_tap_accept.partition <= ing_trk_alloc_i2.partition;
        trk_trc_tap_accept.hid <= TXN_W'(alloc_index);
      end
      trk_trc_tap_bi_accept <= '0;
      if (insert_valid) begin
        trk_trc_tap_bi_accept.valid <= 1'b1;
        trk_trc_tap_bi_accept.line_addr <= insert_line;
        trk_trc_tap_bi_accept.msg_type <= TRACE_SLOT_ACCEPT;
        trk_trc_tap_bi_accept.point <= POINT_ACCEPT;
        trk_trc_tap_bi_accept.src <= AGENT_HOME;
        trk_trc_tap_bi_accept.dst <= AGENT_HOME;
        trk_trc_tap_bi_accept.txn_id <= insert_follows;
        trk_trc_tap_bi_accept.partition <= insert_partition;
        trk_trc_tap_bi_accept.state_after <= DIR_I;
        trk_trc_tap_bi_accept.hid <= slot_hid(insert_slot);
      end
    end
  end

endmodule
