`ifndef SYNTHESIS

module mhn_tracker_table_chk
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // the ports mirror the unit and not every bit is checked
    input logic clk,
    input logic rst_n,

    // unit ports
    input cam_search_t ing_trk_search_i1,
    input cam_result_t trk_ing_cam_i2,
    input alloc_req_t ing_trk_alloc_i2,
    input tracker_free_t trk_ing_free,
    input logic trk_sf_lookup_valid,
    input lookup_req_t trk_sf_lookup,
    input logic sf_trk_lookup_ready,
    input lookup_result_t sf_trk_result,
    input slot_create_t bi_trk_slot_create,
    input slot_event_t trk_bi_slot_start,
    input slot_event_t bi_trk_slot_done,
    input logic trk_snp_req_valid,
    input snoop_req_t trk_snp_req,
    input logic snp_trk_req_ready,
    input ack_status_t [TRACKERS-1:0] snp_trk_status,
    input db_alloc_req_t trk_db_alloc,
    input logic db_trk_alloc_ready,
    input logic trk_db_datout_valid,
    input dat_out_cmd_t trk_db_datout,
    input logic db_trk_datout_ready,
    input logic trk_mem_rd_valid,
    input mem_read_req_t trk_mem_rd,
    input logic mem_trk_rd_ready,
    input logic trk_mem_wr_valid,
    input mem_write_req_t trk_mem_wr,
    input logic mem_trk_wr_ready,
    input logic trk_alu_req_valid,
    input alu_req_t trk_alu_req,
    input logic alu_trk_req_ready,
    input io_done_t trk_io_done,
    input logic trk_ing_rsp_valid,
    input rsp_out_msg_t trk_ing_rsp,
    input logic ing_trk_rsp_ready,
    input logic ing_trk_rsp_left,

    // internal state
    input entry_view_t [TRACKERS-1:0] view,
    input logic [ENTRIES-1:0] entry_valid,
    input logic [ENTRIES-1:0] head,
    input logic [ENTRIES-1:0] next_valid,
    input logic [ENTRIES-1:0][ENTRY_W-1:0] next,
    input logic [ENTRIES-1:0][LINE_ADDR_W-1:0] lines,
    input logic [ENTRIES-1:0] tail,
    input logic [ENTRIES-1:0] insert_match,
    input logic [LINE_ADDR_W-1:0] insert_line,
    input logic remove_valid,
    input logic [ENTRY_W-1:0] remove_entry,
    input logic retire_q,
    input logic [TRACKER_W-1:0] retire_index_q,
    input logic slot_done_q,
    input logic retire_create_q,
    input logic insert_q,
    input logic [BI_SLOT_W-1:0] insert_slot_q,
    input logic [TRACKER_W:0] order_count,
    input logic [TRACKERS-1:0][TRACKER_W-1:0] order,
    input logic [TRACKER_W-1:0] order_head,
    input logic [TRACKER_W-1:0] order_tail,
    input logic [TRACKERS-1:0] order_queued,
    input logic [TRACKERS-1:0] issue,
    input logic atomic_result_push,
    input logic atomic_result_ready,
    input logic [AMO_COUNT_W-1:0] atomic_result_count,
    input logic atomic_sent,
    input logic [TRACKER_W-1:0] atomic_sent_index,
    input logic [TRACKER_W-1:0] io_out_index,
    input logic [TRACKER_W-1:0] rsp_out_index,
    input logic rsp_in_flight_ready,
    input logic rsp_in_flight_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  // the checks wait for a clock edge with reset low, because the synchronized
  // reset can reach the unit after the first edge. an initial value is fine
  // in a checker.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic off;

  // sampled on the clock on purpose, it sees the same net as the async resets
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk) begin
    armed_q <= armed_q || !rst_n;
  end
  /* verilator lint_on SYNCASYNCNET */

  assign off = !rst_n || !armed_q;

  // shadow of the allocated trackers
  logic [ TRACKERS-1:0] allocated_q;
  logic [TRACKER_W-1:0] alloc_index;

  assign alloc_index = trk_ing_cam_i2.free_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else begin
      if (trk_ing_free.valid) begin
        allocated_q[retire_index_q] <= 1'b0;
      end
      if (ing_trk_alloc_i2.valid) begin
        allocated_q[alloc_index] <= 1'b1;
      end
    end
  end

  // line of the previous i1 search
  logic search_valid_q;
  logic [LINE_ADDR_W-1:0] search_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid_q <= 1'b0;
      search_line_q  <= '0;
    end else begin
      search_valid_q <= ing_trk_search_i1.valid;
      search_line_q  <= ing_trk_search_i1.line_addr;
    end
  end

  // a new head shares its line with no other head
  logic [ENTRIES-1:0] head_q;
  logic head_clash;
  logic chain_broken;
  logic orphan;
  logic [ENTRIES-1:0] linked;
  logic linked_twice;
  logic [TRACKERS-1:0] active_off_head;
  logic [TRACKERS-1:0] waiting_at_head;
  logic [TRACKERS-1:0] pulled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else begin
      head_q <= head;
    end
  end

  always_comb begin
    head_clash = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (head[e] && !head_q[e]) begin
        for (int unsigned o = 0; o < ENTRIES; o++) begin
          if ((o != e) && head[o] && entry_valid[o] && (lines[o] == lines[e])) begin
            head_clash = 1'b1;
          end
        end
      end
    end
  end

  // links only between valid entries, and every waiter has a predecessor
  always_comb begin
    chain_broken = 1'b0;
    linked = '0;
    linked_twice = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (entry_valid[e] && next_valid[e]) begin
        linked_twice = linked_twice || linked[next[e]];
        linked[next[e]] = 1'b1;
        if (!entry_valid[next[e]] || (lines[next[e]] != lines[e]) || head[next[e]]) begin
          chain_broken = 1'b1;
        end
      end
      if (!entry_valid[e] && (next_valid[e] || head[e])) begin
        chain_broken = 1'b1;
      end
    end
    orphan = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      // a slot is valid without a link for the cycle between create and insert
      if (entry_valid[e] && !head[e] && !linked[e] && !(insert_q && (ENTRY_W'(e) == slot_entry(
              insert_slot_q
          )))) begin
        orphan = 1'b1;
      end
    end
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      active_off_head[t] = view[t].valid && (view[t].lk_state == LK_ACTIVE) && !head[t];
      pulled[t] = view[t].pulled;
      waiting_at_head[t] = view[t].valid && (view[t].lk_state == LK_WAIT) && head[t] &&
          !view[t].pulled;
    end
  end

  // accept stamps of the trackers
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned WAIT_W = TRACKER_W + 1;

  logic [STAMP_W-1:0] accept_count_q;
  logic [TRACKERS-1:0][STAMP_W-1:0] accept_stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_count_q <= '0;
      accept_stamp_q <= '0;
    end else if (ing_trk_alloc_i2.valid) begin
      accept_count_q <= accept_count_q + 1'b1;
      accept_stamp_q[alloc_index] <= accept_count_q;
    end
  end

  // the trackers of a line follow one another in accept order: a head is
  // the oldest, a link skips no tracker and the last tracker is the youngest
  logic [TRACKERS-1:0] follower_valid;
  logic [TRACKERS-1:0][TRACKER_W-1:0] follower;
  logic [TRACKERS-1:0] older_seen;
  logic [TRACKERS-1:0] younger_seen;
  logic [TRACKERS-1:0] skipped;
  logic line_order_wrong;
  logic slot_line_shared;
  logic slot_after_slot;

  always_comb begin
    logic [ENTRY_W-1:0] second;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      second = next[next[t]];
      follower_valid[t] = 1'b0;
      follower[t] = '0;
      if (next_valid[t] && (next[t] < ENTRY_W'(TRACKERS))) begin
        follower_valid[t] = 1'b1;
        follower[t] = next[t][TRACKER_W-1:0];
      end else if (next_valid[t] && next_valid[next[t]] && (second < ENTRY_W'(TRACKERS))) begin
        follower_valid[t] = 1'b1;
        follower[t] = second[TRACKER_W-1:0];
      end
    end

    for (int unsigned t = 0; t < TRACKERS; t++) begin
      older_seen[t] = 1'b0;
      younger_seen[t] = 1'b0;
      skipped[t] = 1'b0;
      for (int unsigned u = 0; u < TRACKERS; u++) begin
        if (entry_valid[t] && entry_valid[u] && (lines[u] == lines[t])) begin
          older_seen[t] = older_seen[t] || (accept_stamp_q[u] < accept_stamp_q[t]);
          younger_seen[t] = younger_seen[t] || (accept_stamp_q[u] > accept_stamp_q[t]);
          skipped[t] = skipped[t] || (follower_valid[t] &&
              (accept_stamp_q[u] > accept_stamp_q[t]) &&
              (accept_stamp_q[u] < accept_stamp_q[follower[t]]));
        end
      end
    end

    line_order_wrong = 1'b0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (entry_valid[t] && ((head[t] && older_seen[t]) || skipped[t] ||
                             (!follower_valid[t] && younger_seen[t]))) begin
        line_order_wrong = 1'b1;
      end
    end
    for (int unsigned s = 0; s < BI_SLOTS; s++) begin
      if (entry_valid[TRACKERS+s] && head[TRACKERS+s]) begin
        if (next_valid[TRACKERS+s]) begin
          if (older_seen[next[TRACKERS+s][TRACKER_W-1:0]]) begin
            line_order_wrong = 1'b1;
          end
        end else begin
          for (int unsigned t = 0; t < TRACKERS; t++) begin
            if (entry_valid[t] && (lines[t] == lines[TRACKERS+s])) begin
              line_order_wrong = 1'b1;
            end
          end
        end
      end
    end

    slot_after_slot = 1'b0;
    for (int unsigned e = TRACKERS; e < ENTRIES; e++) begin
      if (entry_valid[e] && next_valid[e] && (next[e] >= ENTRY_W'(TRACKERS))) begin
        slot_after_slot = 1'b1;
      end
    end

    slot_line_shared = 1'b0;
    for (int unsigned s = 0; s < BI_SLOTS; s++) begin
      for (int unsigned o = s + 1; o < BI_SLOTS; o++) begin
        if (entry_valid[TRACKERS+s] && entry_valid[TRACKERS+o] &&
            (lines[TRACKERS+s] == lines[TRACKERS+o])) begin
          slot_line_shared = 1'b1;
        end
      end
    end
  end

  // every valid entry reached once from one head
  logic [ENTRIES-1:0][ENTRY_W:0] visits;
  logic chain_reach_wrong;

  always_comb begin
    logic [ENTRY_W-1:0] node;
    logic alive;
    int unsigned steps;
    visits = '0;
    for (int unsigned h = 0; h < ENTRIES; h++) begin
      node  = ENTRY_W'(h);
      alive = head[h];
      steps = 0;
      while (alive && (steps <= ENTRIES)) begin
        visits[node] = visits[node] + 1'b1;
        alive = next_valid[node] && (visits[node] == 1);
        node = next[node];
        steps = steps + 1;
      end
    end
    chain_reach_wrong = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (!(insert_q && (ENTRY_W'(e) == slot_entry(
              insert_slot_q
          ))) && (visits[e] != (ENTRY_W + 1)'(entry_valid[e]))) begin
        chain_reach_wrong = 1'b1;
      end
    end
  end

  // accept order along the chains, a slot only behind a looked-up head
  logic order_broken;
  logic slot_misplaced;
  logic release_out_of_order;
  logic [ENTRY_W-1:0] released;

  assign released = next[remove_entry];

  always_comb begin
    order_broken   = 1'b0;
    slot_misplaced = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (entry_valid[e] && next_valid[e]) begin
        if (next[e] < ENTRY_W'(TRACKERS)) begin
          if ((e < TRACKERS) && (accept_stamp_q[e] >= accept_stamp_q[next[e]])) begin
            order_broken = 1'b1;
          end
        end else if (!head[e]) begin
          slot_misplaced = 1'b1;
        end else if (e < TRACKERS) begin
          if (view[e].lk_state != LK_ACTIVE) begin
            slot_misplaced = 1'b1;
          end else if (next_valid[next[e]] && (next[next[e]] < ENTRY_W'(TRACKERS)) &&
                       (accept_stamp_q[e] >= accept_stamp_q[next[next[e]]])) begin
            order_broken = 1'b1;
          end
        end
      end
    end
    release_out_of_order = 1'b0;
    if (remove_valid && next_valid[remove_entry] && (released < ENTRY_W'(TRACKERS))) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (entry_valid[t] && (ENTRY_W'(t) != remove_entry) && (ENTRY_W'(t) != released) &&
            (lines[t] == lines[released]) && (accept_stamp_q[t] < accept_stamp_q[released])) begin
          release_out_of_order = 1'b1;
        end
      end
    end
  end

  // trackers past their lookup, and started slots
  logic [TRACKERS-1:0] past_lookup;
  logic [BI_SLOTS-1:0] slot_started_q;
  logic two_past_lookup;
  logic active_under_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_started_q <= '0;
    end else begin
      if (bi_trk_slot_done.valid) begin
        slot_started_q[bi_trk_slot_done.slot] <= 1'b0;
      end
      if (trk_bi_slot_start.valid) begin
        slot_started_q[trk_bi_slot_start.slot] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      past_lookup[t] = view[t].valid &&
          ((view[t].lk_state == LK_LOOKUP) || (view[t].lk_state == LK_ACTIVE));
    end
    two_past_lookup = 1'b0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (past_lookup[t]) begin
        for (int unsigned u = t + 1; u < TRACKERS; u++) begin
          if (past_lookup[u] && (lines[u] == lines[t])) begin
            two_past_lookup = 1'b1;
          end
        end
      end
    end
    active_under_slot = 1'b0;
    for (int unsigned s = 0; s < BI_SLOTS; s++) begin
      if (slot_started_q[s]) begin
        for (int unsigned t = 0; t < TRACKERS; t++) begin
          if (view[t].valid && (view[t].lk_state == LK_ACTIVE) &&
              (lines[t] == lines[TRACKERS+s])) begin
            active_under_slot = 1'b1;
          end
        end
      end
    end
  end

  // free lookup output cycles that a ready tracker has waited
  logic lookup_out_free;
  logic [TRACKERS-1:0][WAIT_W-1:0] ready_wait_q;

  logic ready_overdue;

  assign lookup_out_free = !trk_sf_lookup_valid || sf_trk_lookup_ready;

  always_comb begin
    ready_overdue = 1'b0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (ready_wait_q[t] >= WAIT_W'(TRACKERS)) begin
        ready_overdue = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_wait_q <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (!view[t].valid || (view[t].lk_state != LK_READY) || issue[t]) begin
          ready_wait_q[t] <= '0;
        end else if (lookup_out_free && (ready_wait_q[t] != '1)) begin
          ready_wait_q[t] <= ready_wait_q[t] + 1'b1;
        end
      end
    end
  end

  // state the chain properties rest on
  logic unlinked_valid;
  logic [ENTRY_W-1:0] unlinked_entry;
  logic tail_flag_wrong;
  logic [TRACKERS-1:0] lowest_free;
  logic free_offer_wrong;
  logic [ENTRY_W-1:0] i2_tail_entry;
  logic i2_tail_in_range;
  logic i2_view_wrong;
  logic insert_match_wrong;
  logic slot_head_wrong;
  logic retire_wrong;
  logic [TRACKERS-1:0] lookup_state_wrong;
  logic [TRACKERS-1:0] lookup_off_head;
  logic [TRACKERS-1:0][TRACKER_W-1:0] order_place;
  logic [TRACKERS-1:0] order_member;
  logic order_repeat;
  logic [TRACKERS-1:0] ready_late;

  assign unlinked_valid = insert_q;
  assign unlinked_entry = slot_entry(insert_slot_q);
  assign lowest_free = lowest_tracker(~entry_valid[TRACKERS-1:0]);
  assign i2_tail_in_range = (trk_ing_cam_i2.tail_hid < TXN_W'(TRACKERS)) ||
      ((trk_ing_cam_i2.tail_hid >= HID_SLOT_BASE) &&
       (trk_ing_cam_i2.tail_hid < HID_SLOT_BASE + TXN_W'(BI_SLOTS)));
  assign i2_tail_entry = (trk_ing_cam_i2.tail_hid >= HID_SLOT_BASE) ? slot_entry(
      trk_ing_cam_i2.tail_hid[BI_SLOT_W-1:0]
  ) : ENTRY_W'(trk_ing_cam_i2.tail_hid[TRACKER_W-1:0]);

  always_comb begin
    // tail flags end the chains, and a slot being inserted has no flags
    tail_flag_wrong = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (unlinked_valid && (ENTRY_W'(e) == unlinked_entry)) begin
        if (!entry_valid[e] || head[e] || tail[e] || next_valid[e]) begin
          tail_flag_wrong = 1'b1;
        end
      end else if (tail[e] != (entry_valid[e] && !next_valid[e])) begin
        tail_flag_wrong = 1'b1;
      end
    end

    // free tracker offered to i2
    free_offer_wrong = (trk_ing_cam_i2.free_valid != (lowest_free != '0)) ||
        (trk_ing_cam_i2.free_valid && (lowest_free != (TRACKERS'(1) << trk_ing_cam_i2.free_index)));

    // the i2 tail is the current tail of the searched line, and a miss
    // leaves nothing on the line but a slot being inserted
    i2_view_wrong = 1'b0;
    if (trk_ing_cam_i2.hit) begin
      if (!search_valid_q || !i2_tail_in_range || !entry_valid[i2_tail_entry] ||
          !tail[i2_tail_entry] || (lines[i2_tail_entry] != search_line_q)) begin
        i2_view_wrong = 1'b1;
      end
    end else if (search_valid_q) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (entry_valid[e] && (lines[e] == search_line_q) &&
            !(unlinked_valid && (ENTRY_W'(e) == unlinked_entry))) begin
          i2_view_wrong = 1'b1;
        end
      end
    end

    // the match stored at a slot creation is exactly its line
    insert_match_wrong = 1'b0;
    if (insert_q) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (ENTRY_W'(e) == unlinked_entry) begin
          if (insert_match[e] || (lines[e] != insert_line)) begin
            insert_match_wrong = 1'b1;
          end
        end else if (entry_valid[e] && (insert_match[e] != (lines[e] == insert_line))) begin
          insert_match_wrong = 1'b1;
        end
      end
    end

    // a started slot is a head, and a linked slot at the head has started,
    // starts now or leaves now
    slot_head_wrong = 1'b0;
    for (int unsigned s = 0; s < BI_SLOTS; s++) begin
      if (slot_started_q[s] && !(entry_valid[TRACKERS+s] && head[TRACKERS+s])) begin
        slot_head_wrong = 1'b1;
      end
      if (entry_valid[TRACKERS+s] && head[TRACKERS+s] && !slot_started_q[s] &&
          !(trk_bi_slot_start.valid && (trk_bi_slot_start.slot == BI_SLOT_W'(s))) &&
          !(remove_valid && (remove_entry == slot_entry(
              BI_SLOT_W'(s)
          )))) begin
        slot_head_wrong = 1'b1;
      end
    end

    // a picked tracker leaves from the head in the state it was picked in
    retire_wrong = retire_q && (!head[ENTRY_W'(retire_index_q)] ||
                                (view[retire_index_q].pulled ?
                                     (view[retire_index_q].lk_state != LK_WAIT) :
                                     (view[retire_index_q].lk_state != LK_ACTIVE)));

    // lookup order as a set, with the place of each tracker
    order_member = '0;
    order_place = '0;
    order_repeat = 1'b0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if ((TRACKER_W + 1)'(i) < order_count) begin
        if (order_member[order[order_head+TRACKER_W'(i)]]) begin
          order_repeat = 1'b1;
        end
        order_member[order[order_head+TRACKER_W'(i)]] = 1'b1;
        order_place[order[order_head+TRACKER_W'(i)]]  = TRACKER_W'(i);
      end
    end

    // lookup states against the chains
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      lookup_off_head[t] = 1'b1;
      for (int unsigned s = 0; s < BI_SLOTS; s++) begin
        if (entry_valid[TRACKERS+s] && head[TRACKERS+s] && next_valid[TRACKERS+s] &&
            (next[TRACKERS+s] == ENTRY_W'(t))) begin
          lookup_off_head[t] = 1'b0;
        end
      end
      lookup_state_wrong[t] = (view[t].valid != entry_valid[t]) || (view[t].lk_state > LK_ACTIVE);
      ready_late[t] = 1'b0;
      if (view[t].valid) begin
        unique case (view[t].lk_state)
          LK_WAKE, LK_REPLAY, LK_ACTIVE: lookup_state_wrong[t] = lookup_state_wrong[t] || !head[t];
          LK_READY: begin
            lookup_state_wrong[t] = lookup_state_wrong[t] || !head[t] || !order_member[t];
            ready_late[t] = (int'(order_place[t]) + int'(ready_wait_q[t]) >= TRACKERS);
          end
          LK_LOOKUP: begin
            lookup_state_wrong[t] = lookup_state_wrong[t] || (!head[t] && lookup_off_head[t]);
          end
          default: begin
          end
        endcase
      end
    end
  end

  // grants and the status of the granting tracker
  logic data_grant;
  logic direct_grant;
  logic rsp_grant;
  logic [TRACKER_W-1:0] data_grant_index;
  logic [TRACKER_W-1:0] direct_grant_index;

  assign data_grant = trk_db_datout_valid && db_trk_datout_ready &&
      (trk_db_datout.source == DATSRC_LINE) && (trk_db_datout.opcode != DATO_ATOMIC_DATA);
  assign data_grant_index = trk_db_datout.hid[TRACKER_W-1:0];
  assign direct_grant = trk_mem_rd_valid && mem_trk_rd_ready && trk_mem_rd.direct;
  assign direct_grant_index = trk_mem_rd.hid[TRACKER_W-1:0];
  assign rsp_grant = trk_ing_rsp_valid && ing_trk_rsp_ready && (trk_ing_rsp.opcode == RSPO_GRANT_M);

  /* verilator lint_off UNUSEDSIGNAL */
  // only the two settling flags matter here
  function automatic logic settled(input ack_status_t status);
    return status.acks_done && !status.data_pending;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the unit's flops see rst_n as an asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */

  // handshakes
  lookup_held :
  assert property (@(posedge clk) disable iff (off)
    trk_sf_lookup_valid && !sf_trk_lookup_ready |=> trk_sf_lookup_valid && $stable(
      trk_sf_lookup
  ));

  snoop_held :
  assert property (@(posedge clk) disable iff (off)
    trk_snp_req_valid && !snp_trk_req_ready |=> trk_snp_req_valid && $stable(
      trk_snp_req
  ));

  line_held :
  assert property (@(posedge clk) disable iff (off)
    trk_db_alloc.valid && !db_trk_alloc_ready |=> trk_db_alloc.valid && $stable(
      trk_db_alloc
  ));

  data_held :
  assert property (@(posedge clk) disable iff (off)
    trk_db_datout_valid && !db_trk_datout_ready |=> trk_db_datout_valid && $stable(
      trk_db_datout
  ));

  read_held :
  assert property (@(posedge clk) disable iff (off)
    trk_mem_rd_valid && !mem_trk_rd_ready |=> trk_mem_rd_valid && $stable(
      trk_mem_rd
  ));

  write_held :
  assert property (@(posedge clk) disable iff (off)
    trk_mem_wr_valid && !mem_trk_wr_ready |=> trk_mem_wr_valid && $stable(
      trk_mem_wr
  ));

  alu_held :
  assert property (@(posedge clk) disable iff (off)
    trk_alu_req_valid && !alu_trk_req_ready |=> trk_alu_req_valid && $stable(
      trk_alu_req
  ));

  rsp_held :
  assert property (@(posedge clk) disable iff (off)
    trk_ing_rsp_valid && !ing_trk_rsp_ready |=> trk_ing_rsp_valid && $stable(
      trk_ing_rsp
  ));

  // queues
  rsp_in_flight_never_full :
  assert property (@(posedge clk) disable iff (off)
    trk_ing_rsp_valid && ing_trk_rsp_ready |-> rsp_in_flight_ready);

  rsp_left_was_taken :
  assert property (@(posedge clk) disable iff (off) ing_trk_rsp_left |-> rsp_in_flight_valid);

  lookup_order_bounded :
  assert property (@(posedge clk) disable iff (off) order_count <= (TRACKER_W + 1)'(TRACKERS));

  atomic_results_never_full :
  assert property (@(posedge clk) disable iff (off) atomic_result_push |-> atomic_result_ready);

  atomic_results_bounded :
  assert property (@(posedge clk) disable iff (off)
    atomic_result_count <= AMO_COUNT_W'(AMO_QUEUE_DEPTH));

  // ingress pipeline alignment
  alloc_follows_search :
  assert property (@(posedge clk) disable iff (off)
    ing_trk_alloc_i2.valid |-> search_valid_q &&
        (search_line_q == ing_trk_alloc_i2.addr[ADDR_W-1:LINE_OFFSET_W]));

  alloc_into_free :
  assert property (@(posedge clk) disable iff (off)
    ing_trk_alloc_i2.valid |-> trk_ing_cam_i2.free_valid && !allocated_q[alloc_index] &&
        !entry_valid[ENTRY_W'(alloc_index)]);

  // one active transaction per line
  one_head_per_line :
  assert property (@(posedge clk) disable iff (off) !head_clash);

  active_is_head :
  assert property (@(posedge clk) disable iff (off) active_off_head == '0);

  done_only_for_head :
  assert property (@(posedge clk) disable iff (off)
    sf_trk_result.valid && (sf_trk_result.outcome == LOOKUP_DONE) |->
        (sf_trk_result.hid < TXN_W'(TRACKERS)) && head[ENTRY_W'(sf_trk_result.hid[TRACKER_W-1:0])] &&
        (view[sf_trk_result.hid[TRACKER_W-1:0]].lk_state == LK_LOOKUP));

  result_for_lookup :
  assert property (@(posedge clk) disable iff (off)
    sf_trk_result.valid |-> (view[sf_trk_result.hid[TRACKER_W-1:0]].lk_state == LK_LOOKUP));

  // chains
  chain_links_valid :
  assert property (@(posedge clk) disable iff (off) !chain_broken);

  no_orphan_waiter :
  assert property (@(posedge clk) disable iff (off) !orphan);

  released_waiter_moves :
  assert property (@(posedge clk) disable iff (off) waiting_at_head == '0);

  pulled_never_looks_up :
  assert property (@(posedge clk) disable iff (off) (issue & pulled) == '0);

  each_entry_reached_once :
  assert property (@(posedge clk) disable iff (off) !chain_reach_wrong);

  one_predecessor :
  assert property (@(posedge clk) disable iff (off) !linked_twice);

  chain_in_accept_order :
  assert property (@(posedge clk) disable iff (off) !order_broken);

  slot_behind_looked_up_head :
  assert property (@(posedge clk) disable iff (off) !slot_misplaced);

  release_oldest_of_line :
  assert property (@(posedge clk) disable iff (off) !release_out_of_order);

  one_past_lookup_per_line :
  assert property (@(posedge clk) disable iff (off) !two_past_lookup);

  no_active_under_started_slot :
  assert property (@(posedge clk) disable iff (off) !active_under_slot);

  slot_starts_once :
  assert property (@(posedge clk) disable iff (off)
    trk_bi_slot_start.valid |-> !slot_started_q[trk_bi_slot_start.slot]);

  ready_issued_in_bound :
  assert property (@(posedge clk) disable iff (off) !ready_overdue);

  // invariants under the chain properties
  line_in_accept_order :
  assert property (@(posedge clk) disable iff (off) !line_order_wrong);

  one_slot_per_line :
  assert property (@(posedge clk) disable iff (off) !slot_line_shared);

  slot_followed_by_tracker :
  assert property (@(posedge clk) disable iff (off) !slot_after_slot);

  insert_not_started :
  assert property (@(posedge clk) disable iff (off)
    insert_q |-> !slot_started_q[insert_slot_q] &&
        !(trk_bi_slot_start.valid && (trk_bi_slot_start.slot == insert_slot_q)));

  tail_flags_end_chains :
  assert property (@(posedge clk) disable iff (off) !tail_flag_wrong);

  free_offer_lowest :
  assert property (@(posedge clk) disable iff (off) !free_offer_wrong);

  i2_sees_current_tail :
  assert property (@(posedge clk) disable iff (off) !i2_view_wrong);

  insert_match_exact :
  assert property (@(posedge clk) disable iff (off) !insert_match_wrong);

  insert_follows_create :
  assert property (@(posedge clk) disable iff (off) insert_q == retire_create_q);

  slot_head_started :
  assert property (@(posedge clk) disable iff (off) !slot_head_wrong);

  retire_from_head :
  assert property (@(posedge clk) disable iff (off) !retire_wrong);

  lookup_state_on_chain :
  assert property (@(posedge clk) disable iff (off) lookup_state_wrong == '0);

  lookup_output_in_lookup :
  assert property (@(posedge clk) disable iff (off)
    trk_sf_lookup_valid |-> (trk_sf_lookup.hid < TXN_W'(TRACKERS)) &&
        view[trk_sf_lookup.hid[TRACKER_W-1:0]].valid &&
        (view[trk_sf_lookup.hid[TRACKER_W-1:0]].lk_state == LK_LOOKUP));

  lookup_order_consistent :
  assert property (@(posedge clk) disable iff (off)
    !order_repeat && (order_member == order_queued) &&
        (order_tail == order_head + order_count[TRACKER_W-1:0]));

  ready_place_in_bound :
  assert property (@(posedge clk) disable iff (off) ready_late == '0);

  one_removal :
  assert property (@(posedge clk) disable iff (off) !(retire_q && slot_done_q));

  no_retire_at_insert :
  assert property (@(posedge clk) disable iff (off) !(retire_q && insert_q));

  removal_from_head :
  assert property (@(posedge clk) disable iff (off)
    remove_valid |-> entry_valid[remove_entry] && head[remove_entry]);

  slot_start_at_head :
  assert property (@(posedge clk) disable iff (off) trk_bi_slot_start.valid |-> head[slot_entry(
      trk_bi_slot_start.slot
  )] && entry_valid[slot_entry(
      trk_bi_slot_start.slot
  )]);

  slot_created_free :
  assert property (@(posedge clk) disable iff (off)
    bi_trk_slot_create.valid |-> !entry_valid[slot_entry(
      bi_trk_slot_create.slot
  )]);

  // no grant before every acknowledgment
  data_after_acks :
  assert property (@(posedge clk) disable iff (off) data_grant |-> settled(
      snp_trk_status[data_grant_index]
  ));

  direct_after_acks :
  assert property (@(posedge clk) disable iff (off) direct_grant |-> settled(
      snp_trk_status[direct_grant_index]
  ));

  grant_m_after_acks :
  assert property (@(posedge clk) disable iff (off) rsp_grant |-> settled(
      snp_trk_status[rsp_out_index]
  ));

  atomic_after_acks :
  assert property (@(posedge clk) disable iff (off) atomic_sent |-> settled(
      snp_trk_status[atomic_sent_index]
  ));

  io_after_acks :
  assert property (@(posedge clk) disable iff (off) trk_io_done.valid |-> settled(
      snp_trk_status[io_out_index]
  ));

  // each allocation retires once
  free_once :
  assert property (@(posedge clk) disable iff (off)
    trk_ing_free.valid |-> allocated_q[retire_index_q] && entry_valid[ENTRY_W'(retire_index_q)]);

  free_matches_request :
  assert property (@(posedge clk) disable iff (off)
    trk_ing_free.valid |-> (trk_ing_free.requester == view[retire_index_q].requester) &&
        (trk_ing_free.partition == view[retire_index_q].partition));

  shadow_matches :
  assert property (@(posedge clk) disable iff (off) allocated_q == entry_valid[TRACKERS-1:0]);

  /* verilator lint_on SYNCASYNCNET */

  // cover points
  logic [TRACKERS-1:0] cover_cluster_data;
  logic [TRACKERS-1:0] cover_cluster_data_q;
  logic cover_evict_pending;
  logic cover_atomic_owner_data;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_cover_status
    assign cover_cluster_data[t] = snp_trk_status[t].data_from_cluster;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_cluster_data_q <= '0;
    end else begin
      cover_cluster_data_q <= cover_cluster_data;
    end
  end

  always_comb begin
    cover_evict_pending = 1'b0;
    cover_atomic_owner_data = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (bi_trk_slot_create.valid && entry_valid[t] && (lines[t] == bi_trk_slot_create.line_addr)) begin
        cover_evict_pending = 1'b1;
      end
      if (view[t].valid && (view[t].opcode == REQ_ATOMIC) && view[t].owner_valid &&
          cover_cluster_data[t] && !cover_cluster_data_q[t]) begin
        cover_atomic_owner_data = 1'b1;
      end
    end
  end

  c_wb_stands_in :
  cover property (@(posedge clk) disable iff (!rst_n) mhn_tracker_table.u_search.u_cam.pull_found != '0);
  c_wb_stands_in_owner :
  cover property (@(posedge clk) disable iff (!rst_n) mhn_tracker_table.u_search.u_cam.owner_found);

  // a filter eviction picks a line with a transaction in the table
  c_corner_evict_pending :
  cover property (@(posedge clk) disable iff (!rst_n) cover_evict_pending);

  // the owner's modified line reaches an atomic
  c_corner_atomic_on_m :
  cover property (@(posedge clk) disable iff (!rst_n) cover_atomic_owner_data);

endmodule

bind mhn_tracker_table mhn_tracker_table_chk u_tracker_table_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ing_trk_search_i1(ing_trk_search_i1),
    .trk_ing_cam_i2(trk_ing_cam_i2),
    .ing_trk_alloc_i2(ing_trk_alloc_i2),
    .trk_ing_free(trk_ing_free),
    .trk_sf_lookup_valid(trk_sf_lookup_valid),
    .trk_sf_lookup(trk_sf_lookup),
    .sf_trk_lookup_ready(sf_trk_lookup_ready),
    .sf_trk_result(sf_trk_result),
    .bi_trk_slot_create(bi_trk_slot_create),
    .trk_bi_slot_start(trk_bi_slot_start),
    .bi_trk_slot_done(bi_trk_slot_done),
    .trk_snp_req_valid(trk_snp_req_valid),
    .trk_snp_req(trk_snp_req),
    .snp_trk_req_ready(snp_trk_req_ready),
    .snp_trk_status(snp_trk_status),
    .trk_db_alloc(trk_db_alloc),
    .db_trk_alloc_ready(db_trk_alloc_ready),
    .trk_db_datout_valid(trk_db_datout_valid),
    .trk_db_datout(trk_db_datout),
    .db_trk_datout_ready(db_trk_datout_ready),
    .trk_mem_rd_valid(trk_mem_rd_valid),
    .trk_mem_rd(trk_mem_rd),
    .mem_trk_rd_ready(mem_trk_rd_ready),
    .trk_mem_wr_valid(trk_mem_wr_valid),
    .trk_mem_wr(trk_mem_wr),
    .mem_trk_wr_ready(mem_trk_wr_ready),
    .trk_alu_req_valid(trk_alu_req_valid),
    .trk_alu_req(trk_alu_req),
    .alu_trk_req_ready(alu_trk_req_ready),
    .trk_io_done(trk_io_done),
    .trk_ing_rsp_valid(trk_ing_rsp_valid),
    .trk_ing_rsp(trk_ing_rsp),
    .ing_trk_rsp_ready(ing_trk_rsp_ready),
    .ing_trk_rsp_left(ing_trk_rsp_left),
    .view(u_progress.view),
    .entry_valid(u_search.entry_valid),
    .head(u_search.entry_head),
    .next_valid(u_search.next_valid),
    .next(u_search.next),
    .lines(u_search.lines),
    .tail(u_search.u_cam.tail_q),
    .insert_match(u_search.u_cam.insert_match_q),
    .insert_line(u_search.u_cam.insert_line_q),
    .remove_valid(remove_valid),
    .remove_entry(remove_entry),
    .retire_q(u_progress.u_retire.retire_q),
    .retire_index_q(u_progress.u_retire.retire_index_q),
    .slot_done_q(u_progress.u_retire.done_q.valid),
    .retire_create_q(u_progress.u_retire.create_q),
    .insert_q(u_search.u_cam.insert_q),
    .insert_slot_q(u_search.u_cam.insert_slot_q),
    .order_count(u_search.u_lookup.count_q),
    .order(u_search.u_lookup.order_q),
    .order_head(u_search.u_lookup.head_q),
    .order_tail(u_search.u_lookup.tail_q),
    .order_queued(u_search.u_lookup.queued_q),
    .issue(issue),
    .atomic_result_push(u_progress.u_atomic.result_push),
    .atomic_result_ready(u_progress.u_atomic.result_ready),
    .atomic_result_count(u_progress.u_atomic.result_count),
    .atomic_sent(u_progress.atomic_sent),
    .atomic_sent_index(u_progress.atomic_sent_index),
    .io_out_index(u_progress.u_actions.io_out_index),
    .rsp_out_index(u_progress.u_actions.rsp_out_index),
    .rsp_in_flight_ready(u_progress.u_actions.u_rsp_in_flight.in_ready),
    .rsp_in_flight_valid(u_progress.u_actions.rsp_left_valid)
);

`endif
