module mhn_trk_cam
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ingress search and allocation
    input logic search_valid,
    input logic [LINE_ADDR_W-1:0] search_line,
    input logic [REQUESTER_W-1:0] search_requester,
    output cam_result_t result_i2,
    input logic alloc_valid,
    input logic [LINE_ADDR_W-1:0] alloc_line,
    input req_op_e alloc_opcode,
    input logic [REQUESTER_W-1:0] alloc_requester,
    output logic alloc_joins_chain,
    output logic alloc_linked_i2,
    input logic [TRACKERS-1:0][REQUESTER_W-1:0] tracker_requester,
    input logic [TRACKERS-1:0] tracker_unanswered,

    // removal from the head of a chain
    input logic remove_valid,
    input logic [ENTRY_W-1:0] remove_entry,
    output logic release_valid,
    output logic [ENTRY_W-1:0] release_entry,

    // back-invalidation slots
    input slot_create_t slot_create,
    input logic [TRACKERS-1:0] looked_up,
    output logic demote_valid,
    output logic [ENTRY_W-1:0] demote_entry,
    output slot_event_t slot_start,
    output logic insert_valid,
    output logic [LINE_ADDR_W-1:0] insert_line,
    output logic [PARTITION_W-1:0] insert_partition,
    output logic [BI_SLOT_W-1:0] insert_slot,
    output logic [TXN_W-1:0] insert_follows,

    // waiting writebacks
    input wb_pull_search_t pull,
    input logic [TRACKERS-1:0] pull_eligible,
    output logic pull_taken,
    output logic [TRACKERS-1:0] pull_mark,
    output logic alloc_pulled,
    output logic [CLUSTERS-1:0] pulled_clusters,
    output hid_event_t owner_pulled,

    // snapshot search
    input line_req_t snap_req,
    output logic snap_done,
    output logic [ENTRIES-1:0] snap_match,

    // chain state
    output logic [ENTRIES-1:0] entry_valid,
    output logic [ENTRIES-1:0] head,
    output logic [TRACKERS-1:0] head_next,
    output logic [ENTRIES-1:0] next_valid,
    output logic [ENTRIES-1:0][ENTRY_W-1:0] next,
    output logic [ENTRIES-1:0][LINE_ADDR_W-1:0] lines
);

  function automatic logic [ENTRY_W-1:0] encode(input logic [ENTRIES-1:0] vector);
    return entry_index(vector);
  endfunction

  // entry storage
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] head_q;
  logic [ENTRIES-1:0] tail_q;
  logic [ENTRIES-1:0] next_valid_q;
  logic [ENTRIES-1:0][ENTRY_W-1:0] next_q;
  logic [ENTRIES-1:0][LINE_ADDR_W-1:0] line_q;
  logic [ENTRIES-1:0] valid_pre;
  logic [ENTRIES-1:0] head_pre;
  logic [ENTRIES-1:0] tail_pre;
  logic [ENTRIES-1:0] next_valid_pre;
  logic [ENTRIES-1:0][ENTRY_W-1:0] next_pre;
  logic [ENTRIES-1:0] valid_d;
  logic [ENTRIES-1:0] head_d;
  logic [ENTRIES-1:0] tail_d;
  logic [ENTRIES-1:0] next_valid_d;
  logic [ENTRIES-1:0][ENTRY_W-1:0] next_d;

  assign entry_valid = valid_q;
  assign head = head_q;
  assign head_next = head_d[TRACKERS-1:0];
  assign next_valid = next_valid_q;
  assign next = next_q;
  assign lines = line_q;

  logic [ENTRY_W-1:0] alloc_entry;

  // i1 search, with the slot creation of this cycle forwarded
  logic [ENTRIES-1:0] search_match;
  logic [TRACKERS-1:0] search_duplicate;
  logic alloc_same_search;
  logic alloc_duplicate;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      search_match[e] = valid_q[e] && (line_q[e] == search_line);
    end
    if (slot_create.valid && (slot_create.line_addr == search_line)) begin
      search_match[slot_entry(slot_create.slot)] = 1'b1;
    end
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      search_duplicate[t] = search_match[t] && tracker_unanswered[t] &&
          (tracker_requester[t] == search_requester);
    end
  end

  assign alloc_same_search = (alloc_line == search_line);
  assign alloc_duplicate = alloc_same_search && (alloc_opcode != REQ_WRITE_BACK) &&
      (alloc_requester == search_requester);

  // the i2 result is registered from the chain flags as they will be after
  // this cycle's removal, insertion and allocation, so the request in i2
  // sees the tail of its line as it stands in that cycle. both outcomes of
  // the allocation are prepared and alloc_valid, which comes late from the
  // admission decision, only selects between them.
  logic [ENTRIES-1:0] head_i1;
  logic [ENTRIES-1:0] tail_i1;
  logic [TRACKERS-1:0] free_next;
  logic [TRACKERS-1:0] free_after_alloc;
  logic [TRACKER_W-1:0] free_next_index;
  logic [TRACKER_W-1:0] free_after_alloc_index;
  logic hit_i1;
  logic hit_q;
  logic [ENTRY_W-1:0] head_entry_q;
  logic [ENTRY_W-1:0] tail_entry_q;
  logic duplicate_q;
  logic free_valid_q;
  logic [TRACKER_W-1:0] free_index_q;

  assign head_i1 = search_match & valid_pre & head_pre;
  assign tail_i1 = search_match & valid_pre & tail_pre;
  assign hit_i1 = (head_i1 != '0);
  assign free_next = ~valid_pre[TRACKERS-1:0];
  assign free_after_alloc = free_next & ~(TRACKERS'(1) << free_index_q);

  function automatic logic [TRACKER_W-1:0] lowest(input logic [TRACKERS-1:0] vector);
    return tracker_index(lowest_tracker(vector));
  endfunction

  assign free_next_index = lowest(free_next);
  assign free_after_alloc_index = lowest(free_after_alloc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= 1'b0;
      head_entry_q <= '0;
      tail_entry_q <= '0;
      duplicate_q <= 1'b0;
      free_valid_q <= 1'b1;
      free_index_q <= '0;
    end else begin
      if (alloc_valid && alloc_same_search) begin
        hit_q <= search_valid;
        head_entry_q <= hit_i1 ? encode(head_i1) : alloc_entry;
        tail_entry_q <= alloc_entry;
      end else begin
        hit_q <= search_valid && hit_i1;
        head_entry_q <= encode(head_i1);
        tail_entry_q <= encode(tail_i1);
      end
      duplicate_q <= search_valid && (search_requester != REQUESTER_W'(IO_REQUESTER)) &&
          (((search_duplicate & valid_pre[TRACKERS-1:0]) != '0) ||
           (alloc_valid && alloc_duplicate));
      free_valid_q <= alloc_valid ? (free_after_alloc != '0) : (free_next != '0);
      free_index_q <= alloc_valid ? free_after_alloc_index : free_next_index;
    end
  end

  assign alloc_entry = ENTRY_W'(free_index_q);

  assign result_i2 = '{
          hit: hit_q,
          head_hid: entry_hid(head_entry_q),
          tail_hid: entry_hid(tail_entry_q),
          duplicate: duplicate_q,
          free_valid: free_valid_q,
          free_index: free_index_q
      };

  // slot search, shared with the snapshot and rule 5 searches
  // a slot create takes the port first and a snapshot next. the rule 5
  // search takes a free cycle and otherwise holds the snoop unit for a cycle,
  // so the snapshot and the slot insertion keep their timing.
  logic snap_pending_q;
  logic [LINE_ADDR_W-1:0] snap_line_q;
  logic [LINE_ADDR_W-1:0] snap_line;
  logic [LINE_ADDR_W-1:0] port_line;
  logic [ENTRIES-1:0] stored_match;
  logic [ENTRIES-1:0] port_match;
  logic snap_wanted;
  logic snap_search;
  logic pull_search;

  assign snap_wanted = snap_req.valid || snap_pending_q;
  assign snap_search = snap_wanted && !slot_create.valid;
  assign pull_search = pull.valid && !slot_create.valid && !snap_wanted;
  assign snap_line   = snap_req.valid ? snap_req.line_addr : snap_line_q;

  always_comb begin
    if (slot_create.valid) begin
      port_line = slot_create.line_addr;
    end else if (snap_wanted) begin
      port_line = snap_line;
    end else begin
      port_line = pull.line_addr;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      stored_match[e] = valid_q[e] && (line_q[e] == port_line);
    end
    port_match = stored_match;
    if (slot_create.valid && alloc_valid && (alloc_line == port_line)) begin
      port_match[alloc_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_pending_q <= 1'b0;
      snap_line_q <= '0;
      snap_done <= 1'b0;
      snap_match <= '0;
    end else begin
      if (snap_req.valid && slot_create.valid) begin
        snap_pending_q <= 1'b1;
        snap_line_q <= snap_req.line_addr;
      end else if (snap_search) begin
        snap_pending_q <= 1'b0;
      end
      snap_done <= snap_search;
      if (snap_search) begin
        snap_match <= port_match;
      end
    end
  end

  // slot insertion one cycle after creation
  logic insert_q;
  logic [BI_SLOT_W-1:0] insert_slot_q;
  logic [LINE_ADDR_W-1:0] insert_line_q;
  logic [PARTITION_W-1:0] insert_partition_q;
  logic [ENTRIES-1:0] insert_match_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_q <= 1'b0;
      insert_slot_q <= '0;
      insert_line_q <= '0;
      insert_partition_q <= '0;
      insert_match_q <= '0;
    end else begin
      insert_q <= slot_create.valid;
      if (slot_create.valid) begin
        insert_slot_q <= slot_create.slot;
        insert_line_q <= slot_create.line_addr;
        insert_partition_q <= slot_create.partition;
        insert_match_q <= port_match;
      end
    end
  end

  logic [ENTRIES-1:0] insert_head_vec;
  logic [ENTRIES-1:0] looked_vec;
  logic insert_empty;
  logic insert_after;
  logic insert_head_tail;
  logic [ENTRY_W-1:0] insert_head_entry;
  logic [ENTRY_W-1:0] insert_entry;
  logic insert_slot_tail;
  logic insert_slot_next_valid;
  logic [ENTRY_W-1:0] insert_slot_next;

  // a slot at the head of a chain counts as looked up
  assign looked_vec = {{BI_SLOTS{1'b1}}, looked_up};
  assign insert_head_vec = insert_match_q & valid_q & head_q;
  assign insert_empty = (insert_head_vec == '0);
  assign insert_after = !insert_empty && ((insert_head_vec & looked_vec) != '0);
  assign insert_head_tail = (insert_head_vec & tail_q) != '0;
  assign insert_head_entry = encode(insert_head_vec);
  assign insert_entry = slot_entry(insert_slot_q);
  assign insert_slot_tail = insert_empty || (insert_after && insert_head_tail);
  assign insert_slot_next_valid = insert_after ? next_valid_q[insert_head_entry] : !insert_empty;
  assign insert_slot_next = insert_after ? next_q[insert_head_entry] : insert_head_entry;

  assign insert_valid = insert_q;
  assign insert_line = insert_line_q;
  assign insert_partition = insert_partition_q;
  assign insert_slot = insert_slot_q;
  assign insert_follows = insert_after ? entry_hid(insert_head_entry) : HID_DISCARD;
  assign demote_valid = insert_q && !insert_empty && !insert_after;
  assign demote_entry = insert_head_entry;

  // allocation link: behind the tail, behind a slot inserted in this cycle,
  // or at the head when the tail leaves in this cycle. the link is found
  // without the late alloc_valid, and its terms are kept as wires so that
  // synthesis leaves alloc_valid last.
  logic alloc_to_slot;
  logic alloc_to_tail;
  (* keep *)
  logic alloc_behind_slot;
  (* keep *)
  logic alloc_behind_tail;

  assign alloc_behind_slot = insert_q && (alloc_line == insert_line_q) && insert_slot_tail;
  assign alloc_behind_tail = hit_q && !(remove_valid && (remove_entry == tail_entry_q));
  assign alloc_joins_chain = alloc_behind_slot || alloc_behind_tail;
  assign alloc_to_slot = alloc_valid && alloc_behind_slot;
  assign alloc_to_tail = alloc_valid && !alloc_behind_slot && alloc_behind_tail;
  assign alloc_linked_i2 = alloc_valid && alloc_joins_chain;

  // successor of the removed entry
  assign release_valid = remove_valid && next_valid_q[remove_entry];
  assign release_entry = next_q[remove_entry];

  // chain update, first without the allocation of this cycle
  always_comb begin
    valid_pre = valid_q;
    head_pre = head_q;
    tail_pre = tail_q;
    next_valid_pre = next_valid_q;
    next_pre = next_q;

    if (remove_valid) begin
      valid_pre[remove_entry] = 1'b0;
      head_pre[remove_entry] = 1'b0;
      tail_pre[remove_entry] = 1'b0;
      next_valid_pre[remove_entry] = 1'b0;
    end
    if (release_valid) begin
      head_pre[release_entry] = 1'b1;
    end

    if (insert_q) begin
      if (insert_after) begin
        next_valid_pre[insert_head_entry] = 1'b1;
        next_pre[insert_head_entry] = insert_entry;
        if (insert_head_tail) begin
          tail_pre[insert_head_entry] = 1'b0;
        end
      end else if (!insert_empty) begin
        head_pre[insert_head_entry] = 1'b0;
      end
      head_pre[insert_entry] = !insert_after;
      tail_pre[insert_entry] = insert_slot_tail;
      next_valid_pre[insert_entry] = insert_slot_next_valid;
      next_pre[insert_entry] = insert_slot_next;
    end

    if (slot_create.valid) begin
      valid_pre[slot_entry(slot_create.slot)] = 1'b1;
      head_pre[slot_entry(slot_create.slot)] = 1'b0;
      tail_pre[slot_entry(slot_create.slot)] = 1'b0;
      next_valid_pre[slot_entry(slot_create.slot)] = 1'b0;
    end
  end

  always_comb begin
    valid_d = valid_pre;
    head_d = head_pre;
    tail_d = tail_pre;
    next_valid_d = next_valid_pre;
    next_d = next_pre;

    if (alloc_to_slot) begin
      tail_d[insert_entry] = 1'b0;
      next_valid_d[insert_entry] = 1'b1;
      next_d[insert_entry] = alloc_entry;
    end
    if (alloc_to_tail) begin
      next_valid_d[tail_entry_q] = 1'b1;
      next_d[tail_entry_q] = alloc_entry;
      tail_d[tail_entry_q] = 1'b0;
    end
    if (alloc_valid) begin
      valid_d[alloc_entry] = 1'b1;
      head_d[alloc_entry] = !alloc_linked_i2;
      tail_d[alloc_entry] = 1'b1;
      next_valid_d[alloc_entry] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      next_valid_q <= '0;
      next_q <= '0;
    end else begin
      valid_q <= valid_d;
      head_q <= head_d;
      tail_q <= tail_d;
      next_valid_q <= next_valid_d;
      next_q <= next_d;
    end
  end

  // trackers take their line only at allocation and slots only at creation
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (alloc_valid && (free_index_q == TRACKER_W'(t))) begin
        line_q[t] <= alloc_line;
      end
    end
    for (int unsigned s = 0; s < BI_SLOTS; s++) begin
      if (slot_create.valid && (slot_create.slot == BI_SLOT_W'(s))) begin
        line_q[TRACKERS+s] <= slot_create.line_addr;
      end
    end
  end

  // slot start when a slot reaches the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_start <= '0;
    end else begin
      slot_start.valid <= (insert_q && !insert_after) ||
          (release_valid && (release_entry >= ENTRY_W'(TRACKERS)));
      slot_start.slot <= (insert_q && !insert_after) ? insert_slot_q :
          BI_SLOT_W'(release_entry - ENTRY_W'(TRACKERS));
    end
  end

  // rule 5 search on the port match, including a writeback linked in i2 in
  // this cycle. the search never shares a cycle with a slot create, so it
  // takes the match without the allocation, and alloc_valid comes in last.
  logic [TRACKERS-1:0] pull_match;
  logic [CLUSTERS-1:0] pull_found;
  logic owner_found;
  (* keep *) logic alloc_pull_match;

  assign pull_taken = pull_search;
  assign alloc_pull_match = pull_search && alloc_joins_chain &&
      (alloc_opcode == REQ_WRITE_BACK) &&
      (alloc_requester != REQUESTER_W'(IO_REQUESTER)) && (alloc_line == pull.line_addr) &&
      pull.targets[alloc_requester[CLUSTER_W-1:0]];

  always_comb begin
    pull_found  = '0;
    owner_found = 1'b0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      pull_match[t] = pull_search && pull_eligible[t] && !head_q[t] &&
          !(release_valid && (release_entry == ENTRY_W'(t))) && stored_match[t] &&
          pull.targets[tracker_requester[t][CLUSTER_W-1:0]];
      if (pull_match[t]) begin
        pull_found[tracker_requester[t][CLUSTER_W-1:0]] = 1'b1;
        if (pull.data_valid && (tracker_requester[t][CLUSTER_W-1:0] == pull.data_cluster)) begin
          owner_found = 1'b1;
        end
      end
    end
    alloc_pulled = alloc_valid && alloc_pull_match;
    if (alloc_pulled) begin
      pull_found[alloc_requester[CLUSTER_W-1:0]] = 1'b1;
      if (pull.data_valid && (alloc_requester[CLUSTER_W-1:0] == pull.data_cluster)) begin
        owner_found = 1'b1;
      end
    end
  end

  assign pull_mark = pull_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulled_clusters <= '0;
      owner_pulled <= '0;
    end else begin
      pulled_clusters <= pull_found;
      owner_pulled.valid <= owner_found;
      owner_pulled.hid <= pull.owner_hid;
    end
  end

endmodule
