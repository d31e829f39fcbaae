`ifdef MHN_CHAIN_WALK
`define MHN_CHAIN_CHECK(expr) assume (expr)
`else
`define MHN_CHAIN_CHECK(expr) assert (expr)
`endif

module mhn_trk_chain_formal
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
#(
    parameter int unsigned USED = 6,
    parameter int unsigned SLOTS = 2,
    parameter int unsigned LINES = 3,
    localparam int unsigned USED_W = $clog2(USED),
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned LINE_W = (LINES > 1) ? $clog2(LINES) : 1,
    localparam int unsigned NODES = USED + SLOTS,
    localparam int unsigned NODE_W = $clog2(NODES),
    localparam int unsigned VISIT_W = $clog2(NODES * NODES + 1),
    localparam int unsigned WAIT_W = $clog2(USED) + 1
) (
    input logic clk,
    input logic rst_n,

    // ingress
    input logic search_valid,
    input logic [LINE_W-1:0] search_line,
    input logic [REQUESTER_W-1:0] search_requester,
    input req_op_e search_opcode,
    input logic admit,

    // filter pipeline
    input logic lookup_ready,
    input logic result_valid,
    input logic [USED_W-1:0] result_index,
    input lookup_outcome_e result_outcome,

    // back-invalidation slots
    input logic create_valid,
    input logic [SLOT_W-1:0] create_slot,
    input logic [LINE_W-1:0] create_line,
    input logic done_valid,
    input logic [SLOT_W-1:0] done_slot,

    // rule 5 search and snapshot
    input logic pull_valid,
    input logic [LINE_W-1:0] pull_line,
    input logic [CLUSTERS-1:0] pull_targets,
    input logic pull_data_valid,
    input logic [CLUSTER_W-1:0] pull_data_cluster,
    input logic snap_valid,
    input logic [LINE_W-1:0] snap_line,

    // trackers ready to retire
    input logic [USED-1:0] retire_ready
);

  function automatic logic [LINE_ADDR_W-1:0] line_of(input logic [LINE_W-1:0] which);
    return LINE_ADDR_W'(which);
  endfunction

  // nodes are the trackers in use, then the slots in use
  function automatic logic [ENTRY_W-1:0] node_entry(input logic [NODE_W-1:0] node);
    if (node < NODE_W'(USED)) begin
      return ENTRY_W'(node);
    end
    return slot_entry(BI_SLOT_W'(node - NODE_W'(USED)));
  endfunction

  function automatic logic [NODE_W-1:0] entry_node(input logic [ENTRY_W-1:0] entry);
    if (entry >= ENTRY_W'(TRACKERS)) begin
      return NODE_W'(entry - ENTRY_W'(TRACKERS) + ENTRY_W'(USED));
    end
    return NODE_W'(entry);
  endfunction

  function automatic logic entry_used(input logic [ENTRY_W-1:0] entry);
    return (entry < ENTRY_W'(USED)) ||
        ((entry >= ENTRY_W'(TRACKERS)) && (entry < ENTRY_W'(TRACKERS + SLOTS)));
  endfunction

  // reset in the first cycle
  mhn_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // only the line numbers in use
  always_comb begin
    assume (search_line < LINES);
    assume (create_line < LINES);
    assume (pull_line < LINES);
    assume (snap_line < LINES);
    assume (result_index < USED);
    assume (create_slot < SLOTS);
    assume (done_slot < SLOTS);
  end

  // i1 search and i2 allocation
  cam_search_t search;
  cam_result_t result_i2;
  alloc_req_t alloc;
  logic search_valid_q;
  logic [LINE_W-1:0] search_line_q;
  logic [REQUESTER_W-1:0] search_requester_q;
  req_op_e search_opcode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid_q <= 1'b0;
      search_line_q <= '0;
      search_requester_q <= '0;
      search_opcode_q <= REQ_READ_SHARED;
    end else begin
      search_valid_q <= search_valid;
      search_line_q <= search_line;
      search_requester_q <= search_requester;
      search_opcode_q <= search_opcode;
    end
  end

  assign search = '{
          valid: search_valid,
          line_addr: line_of(search_line),
          requester: search_requester,
          opcode: search_opcode
      };

  always_comb begin
    alloc = '0;
    alloc.valid = admit && search_valid_q && result_i2.free_valid &&
        (result_i2.free_index < TRACKER_W'(USED));
    alloc.addr = {line_of(search_line_q), LINE_OFFSET_W'(0)};
    alloc.requester = search_requester_q;
    alloc.opcode = search_opcode_q;
  end

  always_comb begin
    assume (search_requester < REQUESTER_W'(REQUESTERS));
    assume ((search_opcode != REQ_CREDIT_RETURN) && (search_opcode <= REQ_WRITE_UNIQUE) &&
            (search_opcode != 4'd7));
    assume ((search_requester == REQUESTER_W'(IO_REQUESTER)) ==
            ((search_opcode == REQ_READ_ONCE) || (search_opcode == REQ_WRITE_UNIQUE)));
  end

  // back-invalidation slots: created when free on a line no other slot
  // holds, done after their start
  slot_create_t slot_create;
  slot_event_t slot_start;
  slot_event_t slot_done;
  logic [SLOTS-1:0] create_hit;
  logic [SLOTS-1:0] done_hit;
  logic [SLOTS-1:0] start_hit;
  logic [SLOTS-1:0] slot_live_q;
  logic [SLOTS-1:0] slot_started_q;
  logic [SLOTS-1:0] slot_freed_q;
  logic [SLOTS-1:0][LINE_W-1:0] slot_line_q;
  logic [SLOTS-1:0][1:0] slot_starts_q;

  assign slot_create = '{
          valid: create_valid,
          slot: BI_SLOT_W'(create_slot),
          line_addr: line_of(create_line),
          partition: '0
      };
  assign slot_done = '{valid: done_valid, slot: BI_SLOT_W'(done_slot)};

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      create_hit[s] = create_valid && (create_slot == SLOT_W'(s));
      done_hit[s]   = done_valid && (done_slot == SLOT_W'(s));
      start_hit[s]  = slot_start.valid && (slot_start.slot == BI_SLOT_W'(s));
    end
  end

  always_comb begin
    if (create_valid) begin
      assume (!slot_live_q[create_slot] && !slot_freed_q[create_slot]);
      for (int unsigned s = 0; s < SLOTS; s++) begin
        assume (!((slot_live_q[s] || slot_freed_q[s]) && (slot_line_q[s] == create_line)));
      end
    end
    if (done_valid) begin
      assume (slot_live_q[done_slot] && slot_started_q[done_slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_live_q <= '0;
      slot_started_q <= '0;
      slot_freed_q <= '0;
      slot_line_q <= '0;
      slot_starts_q <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        slot_freed_q[s] <= done_hit[s];
        if (create_hit[s]) begin
          slot_live_q[s] <= 1'b1;
          slot_line_q[s] <= create_line;
          slot_started_q[s] <= 1'b0;
          slot_starts_q[s] <= '0;
        end else if (done_hit[s]) begin
          slot_live_q[s] <= 1'b0;
        end
        if (start_hit[s]) begin
          slot_started_q[s] <= 1'b1;
          if (slot_starts_q[s] != 2'd3) begin
            slot_starts_q[s] <= slot_starts_q[s] + 1'b1;
          end
        end
      end
    end
  end

  // units under proof
  entry_view_t [TRACKERS-1:0] view;
  logic [TRACKERS-1:0][REQUESTER_W-1:0] tracker_requester;
  logic [TRACKERS-1:0] tracker_unanswered;
  logic [TRACKERS-1:0] looked_up;
  logic [TRACKERS-1:0] pull_eligible;
  logic alloc_joins_chain;
  logic alloc_linked;
  logic remove_valid;
  logic [ENTRY_W-1:0] remove_entry;
  logic release_valid;
  logic [ENTRY_W-1:0] release_entry;
  logic demote_valid;
  logic [ENTRY_W-1:0] demote_entry;
  logic insert_valid;
  logic [LINE_ADDR_W-1:0] insert_line;
  logic [PARTITION_W-1:0] insert_partition;
  logic [BI_SLOT_W-1:0] insert_slot;
  logic [TXN_W-1:0] insert_follows;
  logic pull_taken;
  logic [TRACKERS-1:0] pull_mark;
  logic alloc_pulled;
  logic [CLUSTERS-1:0] pulled_clusters;
  hid_event_t owner_pulled;
  logic snap_done;
  logic [ENTRIES-1:0] snap_match;
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] head;
  logic [TRACKERS-1:0] head_next;
  logic [ENTRIES-1:0] next_valid;
  logic [ENTRIES-1:0][ENTRY_W-1:0] next;
  logic [ENTRIES-1:0][LINE_ADDR_W-1:0] lines;
  wb_pull_search_t pull;
  line_req_t snap_req;

  assign pull = '{
          valid: pull_valid,
          owner_hid: '0,
          line_addr: line_of(pull_line),
          targets: pull_targets,
          data_valid: pull_data_valid,
          data_cluster: pull_data_cluster
      };
  assign snap_req = '{valid: snap_valid, line_addr: line_of(snap_line)};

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
      .search_valid(search.valid),
      .search_line(search.line_addr),
      .search_requester(search.requester),
      .result_i2(result_i2),
      .alloc_valid(alloc.valid),
      .alloc_line(alloc.addr[ADDR_W-1:LINE_OFFSET_W]),
      .alloc_opcode(alloc.opcode),
      .alloc_requester(alloc.requester),
      .alloc_joins_chain(alloc_joins_chain),
      .alloc_linked_i2(alloc_linked),
      .tracker_requester(tracker_requester),
      .tracker_unanswered(tracker_unanswered),
      .remove_valid(remove_valid),
      .remove_entry(remove_entry),
      .release_valid(release_valid),
      .release_entry(release_entry),
      .slot_create(slot_create),
      .looked_up(looked_up),
      .demote_valid(demote_valid),
      .demote_entry(demote_entry),
      .slot_start(slot_start),
      .insert_valid(insert_valid),
      .insert_line(insert_line),
      .insert_partition(insert_partition),
      .insert_slot(insert_slot),
      .insert_follows(insert_follows),
      .pull(pull),
      .pull_eligible(pull_eligible),
      .pull_taken(pull_taken),
      .pull_mark(pull_mark),
      .alloc_pulled(alloc_pulled),
      .pulled_clusters(pulled_clusters),
      .owner_pulled(owner_pulled),
      .snap_req(snap_req),
      .snap_done(snap_done),
      .snap_match(snap_match),
      .entry_valid(entry_valid),
      .head(head),
      .head_next(head_next),
      .next_valid(next_valid),
      .next(next),
      .lines(lines)
  );

  // lookup order
  logic [TRACKERS-1:0] wake_request;
  logic [TRACKERS-1:0] wake_grant;
  logic [TRACKERS-1:0] lookup_ready_set;
  logic [TRACKERS-1:0] issue;
  logic lookup_valid;
  lookup_req_t lookup;
  logic release_tracker;
  logic [TRACKER_W-1:0] release_index;
  logic release_push;

  assign release_tracker = release_valid && (release_entry < ENTRY_W'(TRACKERS));
  assign release_index = release_entry[TRACKER_W-1:0];
  assign release_push = release_tracker && (view[release_index].lk_state == LK_WAIT) &&
      !view[release_index].pulled;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      wake_request[t] = view[t].valid && (view[t].lk_state == LK_WAKE);
      lookup_ready_set[t] = view[t].valid && (view[t].lk_state == LK_READY);
    end
  end

  mhn_trk_lookup_arb u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_joins_chain(alloc_joins_chain),
      .alloc_index(result_i2.free_index),
      .release_push(release_push),
      .release_index(release_index),
      .wake_request(wake_request),
      .wake_grant(wake_grant),
      .ready(lookup_ready_set),
      .alloc_valid(alloc.valid),
      .alloc_line(alloc.addr[ADDR_W-1:LINE_OFFSET_W]),
      .alloc_requester(alloc.requester),
      .alloc_partition(alloc.partition),
      .alloc_opcode(alloc.opcode),
      .issue(issue),
      .lookup_valid(lookup_valid),
      .lookup(lookup),
      .lookup_ready(lookup_ready)
  );

  // retirement and slot removal
  logic [TRACKERS-1:0] retire_request;
  logic [TRACKERS-1:0] retire_pick;
  logic [TRACKERS-1:0][PARTITION_W-1:0] tracker_partition;
  tracker_free_t free;
  logic [USED-1:0] picked_q;

  always_comb begin
    retire_request = '0;
    tracker_partition = '0;
    for (int unsigned t = 0; t < USED; t++) begin
      retire_request[t] = retire_ready[t] && view[t].valid && !picked_q[t] &&
          (view[t].pulled ? (head[t] && (view[t].lk_state == LK_WAIT)) :
                            (view[t].lk_state == LK_ACTIVE));
    end
  end

  mhn_trk_retire u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .retire_request(retire_request),
      .retire_pick(retire_pick),
      .requester(tracker_requester),
      .partition(tracker_partition),
      .slot_done(slot_done),
      .slot_create_valid(create_valid),
      .remove_valid(remove_valid),
      .remove_entry(remove_entry),
      .free(free)
  );

  // trackers
  logic [USED-1:0] alloc_hit;
  logic [USED-1:0] result_hit;
  lookup_result_t result;

  assign result = '{
          valid: result_valid,
          hid: TXN_W'(result_index),
          outcome: result_outcome,
          slot: '0,
          decision: '0
      };

  for (genvar t = 0; t < TRACKERS; t++) begin : g_entry
    if (t < USED) begin : g_used
      assign alloc_hit[t]  = alloc.valid && (result_i2.free_index == TRACKER_W'(t));
      assign result_hit[t] = result_valid && (result_index == USED_W'(t));

      mhn_trk_entry #(
          .HID(TXN_W'(t))
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .alloc(alloc_hit[t]),
          .alloc_req(alloc),
          .alloc_linked(alloc_linked),
          .alloc_pulled(alloc_pulled),
          .pull_hid(pull.owner_hid),
          .pull_data_valid(pull.data_valid),
          .pull_data_cluster(pull.data_cluster),
          .head(head[t]),
          .head_next(head_next[t]),
          .release_event(release_tracker && (release_index == TRACKER_W'(t))),
          .demote(demote_valid && (demote_entry == ENTRY_W'(t))),
          .pull_mark(pull_mark[t]),
          .owner_pulled(owner_pulled.valid && (owner_pulled.hid == TXN_W'(t))),
          .issue(issue[t]),
          .wake_grant(wake_grant[t]),
          .result_hit(result_hit[t]),
          .result_outcome(result.outcome),
          .result_decision(result.decision),
          .slot_done_any(slot_done.valid),
          .status('0),
          .compack_hit(1'b0),
          .pick_line(1'b0),
          .sent_line(1'b0),
          .reserved_line('0),
          .pick_snoop(1'b0),
          .sent_snoop(1'b0),
          .pick_read(1'b0),
          .sent_read(1'b0),
          .sent_read_direct(1'b0),
          .pick_data(1'b0),
          .sent_data(1'b0),
          .pick_rsp(1'b0),
          .sent_rsp(1'b0),
          .pick_write(1'b0),
          .sent_write(1'b0),
          .pick_alu(1'b0),
          .pick_io(1'b0),
          .sent_io(1'b0),
          .pick_release(1'b0),
          .sent_release(1'b0),
          .pick_retire(retire_pick[t]),
          .remove(remove_valid && (remove_entry == ENTRY_W'(t))),
          .fill_hit(1'b0),
          .fill_line('0),
          .fill_error(1'b0),
          .dat_sent_hit(1'b0),
          .handed_hit(1'b0),
          .alu_done_hit(1'b0),
          .alu_error(1'b0),
          .view(view[t])
      );
    end else begin : g_unused
      assign view[t] = '0;
    end
  end

  // pipeline: one result per taken lookup, done only with no slot on the line
  logic [USED-1:0] taken_q;
  logic [USED-1:0][LINE_W-1:0] tracker_line;

  always_comb begin
    for (int unsigned t = 0; t < USED; t++) begin
      tracker_line[t] = lines[t][LINE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q  <= '0;
      picked_q <= '0;
    end else begin
      for (int unsigned t = 0; t < USED; t++) begin
        if (alloc_hit[t] || result_hit[t]) begin
          taken_q[t] <= 1'b0;
        end else if (lookup_valid && lookup_ready && (lookup.hid == TXN_W'(t))) begin
          taken_q[t] <= 1'b1;
        end
        if (alloc_hit[t]) begin
          picked_q[t] <= 1'b0;
        end else if (retire_pick[t]) begin
          picked_q[t] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (result_valid) begin
      assume (taken_q[result_index] && (view[result_index].lk_state == LK_LOOKUP));
      if (result_outcome == LOOKUP_DONE) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          assume (!(slot_live_q[s] && (slot_line_q[s] == tracker_line[result_index])));
        end
        assume (!(create_valid && (create_line == tracker_line[result_index])));
      end
    end
    assume (result_outcome != 2'd3);
  end

  // accept order of the trackers
  logic [USED-1:0][USED-1:0] older_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int unsigned a = 0; a < USED; a++) begin
        if (alloc_hit[a]) begin
          for (int unsigned o = 0; o < USED; o++) begin
            older_q[o][a] <= (o != a);
            older_q[a][o] <= 1'b0;
          end
        end
      end
    end
  end

  // chain state of the trackers and slots in use
  logic [NODES-1:0] node_valid;
  logic [NODES-1:0] node_head;
  logic [NODES-1:0] node_tail;
  logic [NODES-1:0] node_next_valid;
  logic [NODES-1:0] node_next_used;
  logic [NODES-1:0][NODE_W-1:0] node_next;
  logic [NODES-1:0][LINE_W-1:0] node_line;
  logic [NODES-1:0] node_line_known;

  always_comb begin
    for (int unsigned n = 0; n < NODES; n++) begin
      node_valid[n] = entry_valid[node_entry(NODE_W'(n))];
      node_head[n] = head[node_entry(NODE_W'(n))];
      node_tail[n] = u_cam.tail_q[node_entry(NODE_W'(n))];
      node_next_valid[n] = next_valid[node_entry(NODE_W'(n))];
      node_next_used[n] = entry_used(next[node_entry(NODE_W'(n))]);
      node_next[n] = entry_node(next[node_entry(NODE_W'(n))]);
      node_line[n] = lines[node_entry(NODE_W'(n))][LINE_W-1:0];
      node_line_known[n] = (lines[node_entry(NODE_W'(n))][LINE_ADDR_W-1:LINE_W] == '0) &&
          (node_line[n] < LINES);
    end
  end

  // walk every chain from its head: step k of the walk from head h reaches
  // the nodes of at[k][h], following the links as a matrix
  logic [NODES-1:0][NODES-1:0] link;
  logic [NODES:0][NODES-1:0][NODES-1:0] at;
  logic [NODES-1:0][VISIT_W-1:0] visits;
  logic [NODES-1:0][NODE_W-1:0] position;
  logic walk_too_long;

  always_comb begin
    for (int unsigned n = 0; n < NODES; n++) begin
      for (int unsigned m = 0; m < NODES; m++) begin
        link[n][m] = node_next_valid[n] && (node_next[n] == NODE_W'(m));
      end
    end
    at = '0;
    for (int unsigned h = 0; h < NODES; h++) begin
      at[0][h][h] = node_head[h];
    end
    for (int unsigned k = 0; k < NODES; k++) begin
      for (int unsigned h = 0; h < NODES; h++) begin
        for (int unsigned n = 0; n < NODES; n++) begin
          for (int unsigned m = 0; m < NODES; m++) begin
            at[k+1][h][m] = at[k+1][h][m] || (at[k][h][n] && link[n][m]);
          end
        end
      end
    end
    visits = '0;
    position = '0;
    walk_too_long = 1'b0;
    for (int unsigned k = 0; k < NODES; k++) begin
      for (int unsigned h = 0; h < NODES; h++) begin
        for (int unsigned n = 0; n < NODES; n++) begin
          if (at[k][h][n]) begin
            visits[n]   = visits[n] + 1'b1;
            position[n] = NODE_W'(k);
          end
        end
      end
    end
    for (int unsigned h = 0; h < NODES; h++) begin
      walk_too_long = walk_too_long || (at[NODES][h] != '0);
    end
  end

  // slots in the cycle between create and insertion, and removal events
  logic [ NODES-1:0] unlinked;
  logic [NODE_W-1:0] release_node;
  logic [NODE_W-1:0] remove_node;

  always_comb begin
    unlinked = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      unlinked[USED+s] = insert_valid && (insert_slot == BI_SLOT_W'(s));
    end
  end

  assign release_node = entry_node(release_entry);
  assign remove_node  = entry_node(remove_entry);

  // accept order within a line: the trackers between two others, the
  // oldest and youngest of each line, and the links into each node
  logic [USED-1:0][USED-1:0] line_older;
  logic [USED-1:0][USED-1:0] between;
  logic [USED-1:0] oldest;
  logic [USED-1:0] youngest;
  logic [NODES-1:0] linked;
  logic [NODES-1:0] linked_twice;

  always_comb begin
    for (int unsigned a = 0; a < USED; a++) begin
      for (int unsigned b = 0; b < USED; b++) begin
        line_older[a][b] = node_valid[a] && node_valid[b] && (node_line[a] == node_line[b]) &&
            older_q[a][b];
      end
    end
    for (int unsigned a = 0; a < USED; a++) begin
      oldest[a]   = 1'b1;
      youngest[a] = 1'b1;
      for (int unsigned c = 0; c < USED; c++) begin
        between[a][c] = 1'b0;
        for (int unsigned b = 0; b < USED; b++) begin
          between[a][c] = between[a][c] || (line_older[a][b] && line_older[b][c]);
        end
        oldest[a]   = oldest[a] && !line_older[c][a];
        youngest[a] = youngest[a] && !line_older[a][c];
      end
    end
    linked = '0;
    linked_twice = '0;
    for (int unsigned m = 0; m < NODES; m++) begin
      if (node_valid[m] && node_next_valid[m]) begin
        linked_twice[node_next[m]] = linked_twice[node_next[m]] || linked[node_next[m]];
        linked[node_next[m]] = 1'b1;
      end
    end
  end

  // ready trackers waiting on a free lookup output
  logic out_free;
  logic [USED-1:0][WAIT_W-1:0] ready_wait_q;

  assign out_free = !lookup_valid || lookup_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_wait_q <= '0;
    end else begin
      for (int unsigned t = 0; t < USED; t++) begin
        if (!lookup_ready_set[t] || issue[t]) begin
          ready_wait_q[t] <= '0;
        end else if (out_free && (ready_wait_q[t] != '1)) begin
          ready_wait_q[t] <= ready_wait_q[t] + 1'b1;
        end
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // only the trackers and slots in use, on the lines in use
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (!entry_used(ENTRY_W'(e))) begin
          `MHN_CHAIN_CHECK(!entry_valid[e] && !head[e] && !next_valid[e]);
        end
      end
      for (int unsigned n = 0; n < NODES; n++) begin
        if (node_valid[n]) begin
          `MHN_CHAIN_CHECK(node_line_known[n]);
        end
      end

      // every entry but a head has exactly one predecessor, and the trackers
      // of a line follow one another in accept order
      for (int unsigned n = 0; n < NODES; n++) begin
        `MHN_CHAIN_CHECK(!linked_twice[n]);
        if (node_valid[n] && !unlinked[n]) begin
          `MHN_CHAIN_CHECK(linked[n] == !node_head[n]);
        end else begin
          `MHN_CHAIN_CHECK(!linked[n]);
        end
      end
      for (int unsigned t = 0; t < USED; t++) begin
        if (node_valid[t]) begin
          if (node_head[t]) begin
            `MHN_CHAIN_CHECK(oldest[t]);
          end
          if (!node_next_valid[t]) begin
            `MHN_CHAIN_CHECK(youngest[t]);
          end else if (node_next[t] < NODE_W'(USED)) begin
            `MHN_CHAIN_CHECK(!between[t][node_next[t][USED_W-1:0]]);
          end else if (node_next_valid[node_next[t]]) begin
            `MHN_CHAIN_CHECK(!between[t][node_next[node_next[t]][USED_W-1:0]]);
          end else begin
            `MHN_CHAIN_CHECK(youngest[t]);
          end
        end
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (node_valid[USED+s] && node_head[USED+s]) begin
          if (node_next_valid[USED+s]) begin
            `MHN_CHAIN_CHECK(oldest[node_next[USED+s][USED_W-1:0]]);
          end else begin
            for (int unsigned t = 0; t < USED; t++) begin
              `MHN_CHAIN_CHECK(!(node_valid[t] && (node_line[t] == node_line[USED+s])));
            end
          end
        end
      end
      for (int unsigned n = 0; n < NODES; n++) begin
        if (node_head[n] || node_next_valid[n]) begin
          `MHN_CHAIN_CHECK(node_valid[n]);
        end
        if (node_valid[n] && node_next_valid[n]) begin
          `MHN_CHAIN_CHECK(node_next_used[n]);
          `MHN_CHAIN_CHECK(node_line[node_next[n]] == node_line[n]);
        end
      end
      for (int unsigned a = 0; a < NODES; a++) begin
        for (int unsigned b = a + 1; b < NODES; b++) begin
          `MHN_CHAIN_CHECK(
              !(node_valid[a] && node_valid[b] && node_head[a] && node_head[b] &&
                    (node_line[a] == node_line[b])));
        end
      end

      // trackers linked in accept order, a slot only behind a looked-up head
      for (int unsigned n = 0; n < NODES; n++) begin
        if (node_valid[n] && node_next_valid[n] && (node_next[n] >= NODE_W'(USED))) begin
          `MHN_CHAIN_CHECK(n < USED);
        end
      end
      for (int unsigned t = 0; t < USED; t++) begin
        if (node_valid[t] && node_next_valid[t]) begin
          if (node_next[t] < NODE_W'(USED)) begin
            `MHN_CHAIN_CHECK(older_q[t][node_next[t][USED_W-1:0]]);
          end else begin
            `MHN_CHAIN_CHECK(node_head[t] && (view[t].lk_state == LK_ACTIVE));
            if (node_next_valid[node_next[t]] && (node_next[node_next[t]] < NODE_W'(USED))) begin
              `MHN_CHAIN_CHECK(older_q[t][node_next[node_next[t]][USED_W-1:0]]);
            end
          end
        end
      end

      // removal from the head only
      if (remove_valid) begin
        `MHN_CHAIN_CHECK(entry_used(remove_entry
                         ) && node_valid[remove_node] && node_head[remove_node]);
      end

      // a released tracker is the oldest of its line
      if (release_tracker) begin
        `MHN_CHAIN_CHECK(release_node < NODE_W'(USED));
        for (int unsigned t = 0; t < USED; t++) begin
          if (node_valid[t] && (NODE_W'(t) != remove_node) &&
              (node_line[t] == node_line[release_node])) begin
            `MHN_CHAIN_CHECK(!older_q[t][release_node[USED_W-1:0]]);
          end
        end
      end

      // at most one tracker of a line past its lookup, and only at the head
      for (int unsigned t = 0; t < USED; t++) begin
        if (view[t].valid && (view[t].lk_state == LK_ACTIVE)) begin
          `MHN_CHAIN_CHECK(node_head[t]);
          for (int unsigned s = 0; s < SLOTS; s++) begin
            `MHN_CHAIN_CHECK(
                !(slot_started_q[s] && slot_live_q[s] && (slot_line_q[s] == node_line[t])));
          end
        end
        for (int unsigned u = t + 1; u < USED; u++) begin
          if (view[t].valid && view[u].valid && (node_line[t] == node_line[u])) begin
            `MHN_CHAIN_CHECK(
                !(((view[t].lk_state == LK_LOOKUP) || (view[t].lk_state == LK_ACTIVE)) &&
                      ((view[u].lk_state == LK_LOOKUP) || (view[u].lk_state == LK_ACTIVE))));
          end
        end
      end

      // a slot starts once, at the head
      for (int unsigned s = 0; s < SLOTS; s++) begin
        `MHN_CHAIN_CHECK(slot_starts_q[s] <= 2'd1);
      end
      if (slot_start.valid) begin
        `MHN_CHAIN_CHECK(slot_start.slot < BI_SLOT_W'(SLOTS));
        `MHN_CHAIN_CHECK(node_head[USED+slot_start.slot] && node_valid[USED+slot_start.slot]);
      end

      // a ready tracker is issued within USED free output cycles
      for (int unsigned t = 0; t < USED; t++) begin
        `MHN_CHAIN_CHECK(ready_wait_q[t] < WAIT_W'(USED));
      end
    end
  end

  // unit state that the properties rest on
  logic [ENTRIES-1:0] tail;
  logic [ENTRIES-1:0] insert_match;
  logic [TRACKERS-1:0][TRACKER_W-1:0] order;
  logic [TRACKER_W-1:0] order_head;
  logic [TRACKER_W-1:0] order_tail;
  logic [TRACKER_W:0] order_count;
  logic [TRACKERS-1:0] queued;
  logic retiring;
  logic [TRACKER_W-1:0] retiring_index;
  logic slot_removing;
  logic [BI_SLOT_W-1:0] slot_removing_index;
  logic retire_saw_create;

  assign tail = u_cam.tail_q;
  assign insert_match = u_cam.insert_match_q;
  assign order = u_lookup.order_q;
  assign order_head = u_lookup.head_q;
  assign order_tail = u_lookup.tail_q;
  assign order_count = u_lookup.count_q;
  assign queued = u_lookup.queued_q;
  assign retiring = u_retire.retire_q;
  assign retiring_index = u_retire.retire_index_q;
  assign slot_removing = u_retire.done_q.valid;
  assign slot_removing_index = u_retire.done_q.slot;
  assign retire_saw_create = u_retire.create_q;

  // place of each tracker in the lookup order
  logic [USED-1:0] order_holds;
  logic [USED-1:0][TRACKER_W-1:0] order_place;

  always_comb begin
    order_holds = '0;
    order_place = '0;
    for (int unsigned i = 0; i < USED; i++) begin
      for (int unsigned t = 0; t < USED; t++) begin
        if (((TRACKER_W + 1)'(i) < order_count) &&
            (order[order_head+TRACKER_W'(i)] == TRACKER_W'(t))) begin
          order_holds[t] = 1'b1;
          order_place[t] = TRACKER_W'(i);
        end
      end
    end
  end

  // tail of the i2 result and the free tracker it offers
  logic tail_known;
  logic [NODE_W-1:0] tail_node;
  logic [TRACKER_W-1:0] lowest_free;

  assign tail_known = (result_i2.tail_hid < TXN_W'(USED)) ||
      ((result_i2.tail_hid >= HID_SLOT_BASE) && (result_i2.tail_hid < HID_SLOT_BASE + TXN_W'(SLOTS)));
  assign tail_node = (result_i2.tail_hid >= HID_SLOT_BASE) ?
      NODE_W'(result_i2.tail_hid - HID_SLOT_BASE + TXN_W'(USED)) : NODE_W'(result_i2.tail_hid);
  assign lowest_free = tracker_index(lowest_tracker(~entry_valid[TRACKERS-1:0]));

  // invariants that make the properties inductive
  always_comb begin
    if (rst_n) begin
      // tracker flags and chain flags agree
      for (int unsigned t = 0; t < USED; t++) begin
        `MHN_CHAIN_CHECK(view[t].valid == entry_valid[t]);
        `MHN_CHAIN_CHECK(view[t].lk_state <= LK_ACTIVE);
      end
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (!entry_used(ENTRY_W'(e))) begin
          `MHN_CHAIN_CHECK(!tail[e]);
        end
      end

      // line numbers held by the harness
      `MHN_CHAIN_CHECK(search_line_q < LINES);
      for (int unsigned s = 0; s < SLOTS; s++) begin
        `MHN_CHAIN_CHECK(slot_line_q[s] < LINES);
      end

      // a tail flag marks the end of each chain
      for (int unsigned n = 0; n < NODES; n++) begin
        if (unlinked[n]) begin
          `MHN_CHAIN_CHECK(!node_head[n] && !node_tail[n] && !node_next_valid[n]);
        end else if (node_valid[n]) begin
          `MHN_CHAIN_CHECK(node_tail[n] == !node_next_valid[n]);
        end else begin
          `MHN_CHAIN_CHECK(!node_tail[n]);
        end
      end

      // i2 result against the chains
      `MHN_CHAIN_CHECK(result_i2.free_valid && (result_i2.free_index == lowest_free));
      if (result_i2.hit) begin
        `MHN_CHAIN_CHECK(search_valid_q && tail_known);
        `MHN_CHAIN_CHECK(node_valid[tail_node] && node_tail[tail_node]);
        `MHN_CHAIN_CHECK(node_line[tail_node] == search_line_q);
      end else if (search_valid_q) begin
        for (int unsigned n = 0; n < NODES; n++) begin
          if (!unlinked[n]) begin
            `MHN_CHAIN_CHECK(!(node_valid[n] && (node_line[n] == search_line_q)));
          end
        end
      end

      // slots from creation to removal, one per line
      `MHN_CHAIN_CHECK(insert_valid == retire_saw_create);
      `MHN_CHAIN_CHECK(!(slot_removing && (slot_freed_q == '0)));
      for (int unsigned s = 0; s < SLOTS; s++) begin
        `MHN_CHAIN_CHECK(node_valid[USED+s] == (slot_live_q[s] || slot_freed_q[s]));
        `MHN_CHAIN_CHECK(!(slot_live_q[s] && slot_freed_q[s]));
        if (slot_live_q[s] || slot_freed_q[s]) begin
          `MHN_CHAIN_CHECK(node_line[USED+s] == slot_line_q[s]);
        end
        if (slot_freed_q[s]) begin
          `MHN_CHAIN_CHECK(slot_removing && (slot_removing_index == BI_SLOT_W'(s)));
          `MHN_CHAIN_CHECK(slot_started_q[s] && node_head[USED+s]);
        end
        if (start_hit[s]) begin
          `MHN_CHAIN_CHECK(slot_live_q[s] && !slot_started_q[s] && (slot_starts_q[s] == '0));
        end
        if (slot_live_q[s] && !unlinked[USED+s]) begin
          `MHN_CHAIN_CHECK(node_head[USED+s] == (start_hit[s] || slot_started_q[s]));
          `MHN_CHAIN_CHECK((slot_starts_q[s] == 2'd1) == slot_started_q[s]);
        end
        for (int unsigned o = s + 1; o < SLOTS; o++) begin
          `MHN_CHAIN_CHECK(
              !(node_valid[USED+s] && node_valid[USED+o] &&
                    (node_line[USED+s] == node_line[USED+o])));
        end
      end
      if (insert_valid) begin
        `MHN_CHAIN_CHECK(insert_slot < BI_SLOT_W'(SLOTS));
        `MHN_CHAIN_CHECK(
            slot_live_q[insert_slot] && !slot_started_q[insert_slot] &&
                !start_hit[insert_slot] && (slot_starts_q[insert_slot] == '0));
        `MHN_CHAIN_CHECK(insert_line == line_of(slot_line_q[insert_slot]));
        for (int unsigned n = 0; n < NODES; n++) begin
          if (unlinked[n]) begin
            `MHN_CHAIN_CHECK(!insert_match[node_entry(NODE_W'(n))]);
          end else if (node_valid[n]) begin
            `MHN_CHAIN_CHECK(insert_match[node_entry(NODE_W'(n)
                             )] == (node_line[n] == slot_line_q[insert_slot]));
          end
        end
      end

      // a removal in flight
      `MHN_CHAIN_CHECK(!(retiring && slot_removing));
      `MHN_CHAIN_CHECK(!(retiring && insert_valid));
      for (int unsigned t = 0; t < USED; t++) begin
        if (node_valid[t]) begin
          `MHN_CHAIN_CHECK(picked_q[t] == (retiring && (retiring_index == TRACKER_W'(t))));
        end
      end
      if (retiring) begin
        `MHN_CHAIN_CHECK(retiring_index < TRACKER_W'(USED));
        `MHN_CHAIN_CHECK(node_valid[retiring_index] && node_head[retiring_index]);
        `MHN_CHAIN_CHECK(
            view[retiring_index].pulled ? (view[retiring_index].lk_state == LK_WAIT) :
                                              (view[retiring_index].lk_state == LK_ACTIVE));
      end

      // lookup states against the chains
      for (int unsigned t = 0; t < USED; t++) begin
        if (node_valid[t]) begin
          if ((view[t].lk_state == LK_WAIT) && node_head[t]) begin
            `MHN_CHAIN_CHECK(view[t].pulled);
          end
          if ((view[t].lk_state == LK_WAKE) || (view[t].lk_state == LK_READY) ||
              (view[t].lk_state == LK_REPLAY) || (view[t].lk_state == LK_ACTIVE)) begin
            `MHN_CHAIN_CHECK(node_head[t]);
          end
          if (view[t].lk_state == LK_READY) begin
            `MHN_CHAIN_CHECK(order_holds[t]);
          end
          if (view[t].lk_state == LK_LOOKUP) begin
            logic behind_slot;
            behind_slot = 1'b0;
            for (int unsigned s = 0; s < SLOTS; s++) begin
              if (node_head[USED+s] && node_next_valid[USED+s] &&
                  (node_next[USED+s] == NODE_W'(t))) begin
                behind_slot = 1'b1;
              end
            end
            `MHN_CHAIN_CHECK(node_head[t] || behind_slot);
            `MHN_CHAIN_CHECK(taken_q[t] != (lookup_valid && (lookup.hid == TXN_W'(t))));
          end
        end
        if (taken_q[t]) begin
          `MHN_CHAIN_CHECK(node_valid[t] && (view[t].lk_state == LK_LOOKUP));
        end
      end
      if (lookup_valid) begin
        `MHN_CHAIN_CHECK(lookup.hid < TXN_W'(USED));
        `MHN_CHAIN_CHECK(node_valid[lookup.hid[USED_W-1:0]]);
        `MHN_CHAIN_CHECK(view[lookup.hid[USED_W-1:0]].lk_state == LK_LOOKUP);
      end

      // lookup order holds distinct trackers in use, each flagged
      `MHN_CHAIN_CHECK(order_count <= (TRACKER_W + 1)'(USED));
      `MHN_CHAIN_CHECK(order_tail == order_head + order_count[TRACKER_W-1:0]);
      for (int unsigned i = 0; i < USED; i++) begin
        if ((TRACKER_W + 1)'(i) < order_count) begin
          `MHN_CHAIN_CHECK(order[order_head+TRACKER_W'(i)] < TRACKER_W'(USED));
          for (int unsigned j = i + 1; j < USED; j++) begin
            if ((TRACKER_W + 1)'(j) < order_count) begin
              `MHN_CHAIN_CHECK(order[order_head+TRACKER_W'(i)] != order[order_head+TRACKER_W'(j)]);
            end
          end
        end
      end
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (t < USED) begin
          `MHN_CHAIN_CHECK(queued[t] == order_holds[t]);
        end else begin
          `MHN_CHAIN_CHECK(!queued[t]);
        end
      end

      // a ready tracker's wait and its place in the order stay below the bound
      for (int unsigned t = 0; t < USED; t++) begin
        if (node_valid[t] && (view[t].lk_state == LK_READY)) begin
          `MHN_CHAIN_CHECK(
              (WAIT_W + 1)'(order_place[t]) + (WAIT_W + 1)'(ready_wait_q[t]) < (WAIT_W + 1)'(USED));
        end
      end

      // accept order is a strict total order over the valid trackers
      for (int unsigned a = 0; a < USED; a++) begin
        `MHN_CHAIN_CHECK(!older_q[a][a]);
        for (int unsigned b = 0; b < USED; b++) begin
          if ((a != b) && node_valid[a] && node_valid[b]) begin
            `MHN_CHAIN_CHECK(older_q[a][b] != older_q[b][a]);
            for (int unsigned c = 0; c < USED; c++) begin
              if (node_valid[c] && older_q[a][b] && older_q[b][c]) begin
                `MHN_CHAIN_CHECK(older_q[a][c]);
              end
            end
          end
        end
      end
    end
  end

  // the chain walk, proved from the invariants above
`ifdef MHN_CHAIN_WALK
  always_comb begin
    if (rst_n) begin
      // each valid entry reached from exactly one head, exactly once
      assert (!walk_too_long);
      for (int unsigned n = 0; n < NODES; n++) begin
        if (unlinked[n]) begin
          assert (visits[n] == '0);
        end else begin
          assert (visits[n] == VISIT_W'(node_valid[n]));
        end
      end

      // accept order is chain order on each line
      for (int unsigned a = 0; a < USED; a++) begin
        for (int unsigned b = 0; b < USED; b++) begin
          if ((a != b) && node_valid[a] && node_valid[b] && (node_line[a] == node_line[b])) begin
            assert (older_q[a][b] == (position[a] < position[b]));
          end
        end
      end
    end
  end
`endif

  // reach of the bound
  logic [NODES-1:0] node_on_line_0;

  always_comb begin
    for (int unsigned n = 0; n < NODES; n++) begin
      node_on_line_0[n] = node_valid[n] && (node_line[n] == '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (node_valid == '1);
      cover (node_on_line_0[USED-1:0] == '1);
      cover (node_on_line_0[USED:0] == '1);
      cover (node_valid[0] && node_next_valid[0] && (node_next[0] == NODE_W'(USED)) &&
             node_next_valid[USED]);
      cover ((slot_started_q == '1) && (slot_live_q == '1));
      cover (release_tracker && release_push);
      cover (ready_wait_q[0] == WAIT_W'(1));
    end
  end

endmodule
