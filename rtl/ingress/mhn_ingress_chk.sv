module mhn_ingress_chk
  import mhn_pkg::*;
  import mhn_ingress_pkg::*;
(
    // the checker looks at a few fields of each struct
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready,
    input req_msg_t req_msg,
    input logic io_ing_req_valid,
    input io_req_t io_ing_req,
    input logic ing_io_req_ready,
    input io_admit_t ing_io_admit,
    input logic sf_init_done,
    input ingress_cfg_t cfg_q,
    input cam_result_t trk_ing_cam_i2,
    input alloc_req_t ing_trk_alloc_i2,
    input inv_query_t ing_snp_inv_query_i2,
    input inv_query_t ing_snp_forced_wb_i2,
    input logic trk_ing_rsp_valid,
    input rsp_out_msg_t trk_ing_rsp,
    input logic ing_trk_rsp_ready,
    input logic rsp_out_valid,
    input logic rsp_out_ready,
    input rsp_out_msg_t rsp_out_msg,
    input logic io_turn_q,
    input logic i2_valid_q,
    input logic allocate_i2,
    input logic refuse_i2,
    input logic forced_i2,
    input logic unknown_i2,
    input logic credit_error_i2,
    input logic usable_i2,
    input msg_class_t i2_class_q,
    input ingress_msg_t i2_msg_q,
    input logic take_reserved_i2,
    input logic take_shared_i2,
    input logic credited_take_i2,
    input logic [REQUESTERS-1:0] vt_ahead,
    input admit_event_t admit_i2,
    input requester_event_t pool_grant
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned COUNT_W = 16;

  default clocking @(posedge clk);
  endclocking

  // the checks wait for a first reset, because state before it is random
  /* verilator lint_off SYNCASYNCNET */
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  default disable iff (!rst_n || !reset_seen);

  // cover points
  logic cover_refused;
  logic cover_write_back;
  logic [REQUESTER_W-1:0] cover_requester;

  assign cover_refused = refuse_i2 && !mhn_ingress.pool_holdoff_i2 && !vt_ahead[cover_requester];
  assign cover_write_back = !i2_msg_q.from_io && (i2_msg_q.opcode == REQ_WRITE_BACK);
  assign cover_requester = i2_msg_q.requester;

  // refusal reasons in the order of the admission rules
  c_refuse_waiting :
  cover property (refuse_i2 && mhn_ingress.pool_holdoff_i2);
  c_refuse_ahead :
  cover property (refuse_i2 && !mhn_ingress.pool_holdoff_i2 && vt_ahead[cover_requester]);
  c_refuse_no_tracker :
  cover property (cover_refused && !mhn_ingress.pool_shared_free_i2
                  && !mhn_ingress.pool_cap_held[cover_requester]);
  c_refuse_at_cap :
  cover property (cover_refused && mhn_ingress.pool_cap_held[cover_requester]);
  c_refuse_eligible_waiter :
  cover property (cover_refused && mhn_ingress.pool_shared_free_i2 && !mhn_ingress.pool_shared_spare_i2);
  c_refuse_io :
  cover property (refuse_i2 && i2_msg_q.from_io);
  c_cap_held :
  cover property (mhn_ingress.pool_cap_held != '0);

  // credit grants per qos class, and to the i/o port
  c_credit_grant_class0 :
  cover property (pool_grant.valid && pool_grant.requester < REQUESTER_W'(CLUSTERS)
                  && cfg_q.qos_class[pool_grant.requester] == QOS_W'(0));
  c_credit_grant_class1 :
  cover property (pool_grant.valid && pool_grant.requester < REQUESTER_W'(CLUSTERS)
                  && cfg_q.qos_class[pool_grant.requester] == QOS_W'(1));
  c_credit_grant_class2 :
  cover property (pool_grant.valid && pool_grant.requester < REQUESTER_W'(CLUSTERS)
                  && cfg_q.qos_class[pool_grant.requester] == QOS_W'(2));
  c_credit_grant_class3 :
  cover property (pool_grant.valid && pool_grant.requester < REQUESTER_W'(CLUSTERS)
                  && cfg_q.qos_class[pool_grant.requester] == QOS_W'(3));
  c_credit_grant_io :
  cover property (pool_grant.valid && pool_grant.requester == REQUESTER_W'(IO_REQUESTER));
  c_credited_take :
  cover property (credited_take_i2);
  c_credit_return :
  cover property (i2_valid_q && i2_class_q.credit_return && !credit_error_i2);

  // writebacks
  c_wb_voluntary :
  cover property (allocate_i2 && cover_write_back);
  c_wb_refused :
  cover property (refuse_i2 && cover_write_back);
  c_wb_forced :
  cover property (forced_i2);
  c_wb_forced_data :
  cover property (forced_i2 && mhn_ingress.snp_ing_inv_data_i2);
  c_wb_forced_credited :
  cover property (forced_i2 && i2_msg_q.credited);

  // a writeback sent before its source saw the invalidate looks the same at
  // the home as the invalidate's answer, so the crossing is the classification
  c_corner_wb_crossing_invalidate :
  cover property (forced_i2);

  // handshakes
  a_req_stable :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_msg));
  a_io_req_stable :
  assert property (io_ing_req_valid && !ing_io_req_ready |=> io_ing_req_valid && $stable(
      io_ing_req
  ));
  a_trk_rsp_stable :
  assert property (trk_ing_rsp_valid && !ing_trk_rsp_ready |=> trk_ing_rsp_valid && $stable(
      trk_ing_rsp
  ));
  a_rsp_out_stable :
  assert property (rsp_out_valid && !rsp_out_ready |=> rsp_out_valid && $stable(rsp_out_msg));
  a_not_ready_before_init :
  assert property (!sf_init_done |-> !req_ready && !ing_io_req_ready);
  a_one_entry :
  assert property (!(req_valid && req_ready && io_ing_req_valid && ing_io_req_ready));
  a_io_turn_one_cycle :
  assert property (io_turn_q |=> !io_turn_q);

  // queues never overflow
  a_retry_queue_room :
  assert property (refuse_i2 && !i2_msg_q.from_io |-> u_rsp.retry_in_ready);
  a_forced_queue_room :
  assert property (forced_i2 |-> u_rsp.forced_in_ready);
  a_grant_count_no_wrap :
  assert property (pool_grant.valid && pool_grant.requester != REQUESTER_W'(IO_REQUESTER)
                   |-> u_rsp.grant_count_q[pool_grant.requester[CLUSTER_W-1:0]] != '1);

  // one outcome per message in i2
  a_one_outcome :
  assert property (i2_valid_q |-> $onehot(
      {
        allocate_i2,
        refuse_i2,
        forced_i2,
        unknown_i2 || credit_error_i2,
        usable_i2 && i2_class_q.credit_return
      }
  ));
  a_alloc_has_tracker :
  assert property (ing_trk_alloc_i2.valid |-> trk_ing_cam_i2.free_valid);
  a_forced_is_queried :
  assert property (ing_snp_forced_wb_i2.valid |-> ing_snp_inv_query_i2.valid);
  a_admit_only_io :
  assert property (ing_io_admit.valid |-> i2_msg_q.from_io);
  a_uncredited_not_ahead :
  assert property (take_reserved_i2 || take_shared_i2 |-> !vt_ahead[i2_msg_q.requester]);
  a_credited_has_credit :
  assert property (credited_take_i2 |-> u_pool.credit_held[i2_msg_q.requester]);

  // tracker pools
  // the small build fills the width of the count, so there the limit is the width
  if (SHARED_TRACKERS < (1 << SHARED_W) - 1) begin : g_shared_limit
    a_shared_total_limit :
    assert property (u_pool.shared_used_q <= SHARED_W'(SHARED_TRACKERS));
  end
  // the free flags are registered from the counts and the caps of the cycle before
  logic settled_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  a_pool_free_flag :
  assert property (u_pool.pool_free_q == (u_pool.shared_used_q < SHARED_W'(SHARED_TRACKERS)));
  for (genvar p = 0; p < PARTITIONS; p++) begin : g_partition
    a_partition_free_flag :
    assert property (u_pool.partition_free_q[p]
                     == (CAP_W'(u_pool.partition_used_q[p]) < cfg_q.cap[p]));
  end
  a_one_grant :
  assert property ($onehot0(u_credit_arb.chosen));
  a_grant_waiting :
  assert property (pool_grant.valid |-> u_pool.wait_ready_q[pool_grant.requester] != '0);
  a_grant_available :
  assert property (pool_grant.valid |-> u_pool.pool_available[pool_grant.requester]);

  logic [SHARED_W+PARTITION_W-1:0] partition_sum;
  always_comb begin
    partition_sum = '0;
    for (int unsigned p = 0; p < PARTITIONS; p++) begin
      partition_sum += (SHARED_W + PARTITION_W)'(u_pool.partition_used_q[p]);
    end
  end

  a_partition_sum :
  assert property (partition_sum == (SHARED_W + PARTITION_W)'(u_pool.shared_used_q));

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_requester
    logic [VT_W-1:0] lead;
    logic [VT_W-1:0] over;
    assign lead = u_vtime.vt_q[r] - u_vtime.vt_sys_q;
    assign over = lead - VT_W'($past(u_vtime.threshold_q));

    a_reserved_limit :
    assert property ((RESERVED_W + 1)'(u_pool.held_reserved_q[r])
                     + (RESERVED_W + 1)'(u_pool.credit_reserved_q[r])
                     <= (RESERVED_W + 1)'(RESERVED_PER_REQUESTER));
    a_wait_order :
    assert property (u_pool.wait_ready_q[r] <= u_pool.wait_total_q[r]);
    a_wait_no_wrap :
    assert property (u_pool.wait_total_q[r] != '1);
    a_lead_no_wrap :
    assert property (settled_q |-> lead[VT_W-1] || !lead[VT_W-2]);
    a_ahead_exact :
    assert property (settled_q |-> vt_ahead[r] == (r != IO_REQUESTER && !over[VT_W-1]));
    if (r != IO_REQUESTER) begin : g_cluster
      a_active_after_entry :
      assert property (u_vtime.ing_vt_entry_i0.valid
                       && u_vtime.ing_vt_entry_i0.requester == REQUESTER_W'(r)
                       |=> (u_vtime.active[r] || u_pool.pool_cap_held[r]) [* ACTIVE_CYCLES]);
    end
  end

  // system virtual time
  logic [VT_W-1:0] sys_move;
  logic [VT_W-1:0] sys_behind_minimum;
  assign sys_move = u_vtime.vt_sys_q - $past(u_vtime.vt_sys_q);
  assign sys_behind_minimum = u_vtime.vt_sys_q - $past(u_vtime.min_vt_q);

  a_vt_sys_forward :
  assert property (settled_q |-> !sys_move[VT_W-1]);
  a_vt_sys_holds_idle :
  assert property (!u_vtime.min_valid_q |=> $stable(u_vtime.vt_sys_q));
  a_vt_sys_catches_minimum :
  assert property (settled_q && $past(u_vtime.min_valid_q) |-> !sys_behind_minimum[VT_W-1]);

  // a cluster's Retry leaves rsp out before its CreditGrant
  logic [CLUSTERS-1:0][COUNT_W-1:0] retries_sent_q;
  logic [CLUSTERS-1:0][COUNT_W-1:0] grants_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retries_sent_q <= '0;
      grants_sent_q  <= '0;
    end else if (rsp_out_valid && rsp_out_ready) begin
      if (rsp_out_msg.opcode == RSPO_RETRY) begin
        retries_sent_q[rsp_out_msg.dst] <= retries_sent_q[rsp_out_msg.dst] + 1'b1;
      end
      if (rsp_out_msg.opcode == RSPO_CREDIT_GRANT) begin
        grants_sent_q[rsp_out_msg.dst] <= grants_sent_q[rsp_out_msg.dst] + 1'b1;
      end
    end
  end

  a_retry_before_grant :
  assert property (rsp_out_valid && rsp_out_ready && rsp_out_msg.opcode == RSPO_CREDIT_GRANT
                   |-> grants_sent_q[rsp_out_msg.dst] < retries_sent_q[rsp_out_msg.dst]);

  // coverage
  c_refusal :
  cover property (refuse_i2);
  c_shared_take :
  cover property (take_shared_i2);
  c_forced :
  cover property (forced_i2);
  c_grant :
  cover property (pool_grant.valid);
  c_io_turn :
  cover property (io_turn_q);

  // no refusal for want of a tracker while a shared one stays idle
  // a shared tracker is idle when it is neither held nor earmarked, counting
  // the grant of this cycle, and the refused requester's partition has room
  // under its cap as registered for this cycle. a refusal because the
  // tracker table has no free entry is left out, as the pool counts cannot
  // show room then unless the table is driven alone, as in the unit tests.
  localparam int unsigned ROOM_W = CAP_W + 2;

  logic tracker_refusal_i2;
  logic grant_takes_shared;
  logic [ROOM_W-1:0] pool_room_left;
  logic [ROOM_W-1:0] partition_room_left;
  logic [31:0] idle_refusals_q;

  assign tracker_refusal_i2 = refuse_i2 && !u_pool.pool_holdoff_i2 && !vt_ahead[i2_msg_q.requester]
      && trk_ing_cam_i2.free_valid;
  assign grant_takes_shared = pool_grant.valid && u_pool.grant_shared;
  assign pool_room_left = ROOM_W'(SHARED_TRACKERS) - ROOM_W'(u_pool.shared_used_q)
      - ROOM_W'(grant_takes_shared);
  assign partition_room_left = ROOM_W'(cfg_q.cap[admit_i2.partition])
      - ROOM_W'(u_pool.partition_used_q[admit_i2.partition])
      - ROOM_W'(grant_takes_shared && u_pool.grant_partition == admit_i2.partition);

  logic idle_refusal;
  assign idle_refusal = tracker_refusal_i2 && !pool_room_left[ROOM_W-1] && pool_room_left != '0
      && !partition_room_left[ROOM_W-1] && partition_room_left != '0;

  a_no_idle_shared_refusal :
  assert property (settled_q |-> !idle_refusal);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_refusals_q <= '0;
    end else if (reset_seen && settled_q && idle_refusal) begin
      idle_refusals_q <= idle_refusals_q + 1'b1;
    end
  end

  final begin
    $display("mhn_ingress_chk: %0d refusals for want of a tracker with a shared tracker idle",
             idle_refusals_q);
  end


  // credit arbiter, wait order and tracker pools, as proved by make formal
  localparam int unsigned USE_W = CAP_W + 2;
  localparam int unsigned TOTAL_W = $clog2(TRACKERS + REQUESTERS * (1 << SHARED_W)) + 1;

  logic arb_idle_q;
  logic [REQUESTERS-1:0] arb_candidate;
  logic [QOS_CLASSES-1:0] arb_class_has;
  logic [QOS_W-1:0] arb_class;
  logic [QOS_W-1:0] arb_turn_q;
  logic [WEIGHT_W-1:0] arb_turn_grants_q;
  logic arb_keep_turn;
  logic [QOS_W-1:0] arb_next_class;
  logic arb_older_fault;
  logic arb_io_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_idle_q <= 1'b0;
      arb_turn_q <= '0;
      arb_turn_grants_q <= '0;
    end else begin
      arb_idle_q <= !req_valid;
      if (pool_grant.valid && !arb_io_first) begin
        arb_turn_q <= arb_class;
        arb_turn_grants_q <= arb_keep_turn ? arb_turn_grants_q + 1'b1 : WEIGHT_W'(1);
      end
    end
  end

  assign arb_candidate = u_pool.pool_waiting & u_pool.pool_available
      & (arb_idle_q ? '1 : ~vt_ahead);
  assign arb_class = cfg_q.qos_class[u_credit_arb.arb_choice.requester];

  // the i/o port goes ahead of the classes and leaves the turn alone
  assign arb_io_first = arb_candidate[IO_REQUESTER];
  assign arb_keep_turn = arb_class_has[arb_turn_q] && arb_turn_grants_q < effective_weight(
      cfg_q.weight[arb_turn_q]
  );

  always_comb begin
    arb_class_has = '0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      arb_class_has[cfg_q.qos_class[r]] |= arb_candidate[r] && r != IO_REQUESTER;
    end
    arb_next_class = arb_turn_q;
    for (int offset = QOS_CLASSES; offset >= 1; offset--) begin
      if (arb_class_has[QOS_W'(arb_turn_q+QOS_W'(offset))]) begin
        arb_next_class = QOS_W'(arb_turn_q + QOS_W'(offset));
      end
    end
    arb_older_fault = 1'b0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (arb_candidate[r] && cfg_q.qos_class[r] == arb_class && r != IO_REQUESTER
          && REQUESTER_W'(r) != u_credit_arb.arb_choice.requester) begin
        arb_older_fault |= !u_credit_arb.older[u_credit_arb.arb_choice.requester][r];
      end
    end
  end

  a_arb_work_conserving :
  assert property (u_credit_arb.arb_choice.valid == (arb_candidate != '0));
  a_arb_candidate :
  assert property (u_credit_arb.arb_choice.valid |-> arb_candidate[u_credit_arb.arb_choice.requester]);
  a_arb_io_first :
  assert property (arb_io_first
                   |-> u_credit_arb.arb_choice.requester == REQUESTER_W'(IO_REQUESTER));
  a_arb_class_turn :
  assert property (u_credit_arb.arb_choice.valid && !arb_io_first
                   |-> arb_class == (arb_keep_turn ? arb_turn_q : arb_next_class));
  a_arb_turn_count :
  assert property (u_credit_arb.turn_q == arb_turn_q
                   && u_credit_arb.turn_grants_q == arb_turn_grants_q);
  a_arb_longest_waiter :
  assert property (u_credit_arb.arb_choice.valid && !arb_io_first |-> !arb_older_fault);

  // the wait order is transitive exactly when it has no cycle of three. a
  // new wait goes behind every other, and a requester granted with Retries
  // left goes ahead of one refused in the same cycle.
  logic [REQUESTERS-1:0][REQUESTERS-1:0] age_older_q;
  logic [REQUESTERS-1:0] age_regrant_q;
  logic [REQUESTERS-1:0] age_new_q;
  logic [REQUESTERS-1:0] age_starts;
  logic age_order_fault;
  logic age_update_fault;

  always_ff @(posedge clk) begin
    age_older_q   <= u_credit_arb.older;
    age_regrant_q <= u_credit_arb.rewait;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      age_new_q[r] <= u_credit_arb.ing_new_wait_i2.valid
          && u_credit_arb.ing_new_wait_i2.requester == REQUESTER_W'(r);
    end
  end

  assign age_starts = age_regrant_q | age_new_q;

  always_comb begin
    age_order_fault  = 1'b0;
    age_update_fault = 1'b0;
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      age_order_fault |= u_credit_arb.older[i][i];
      for (int unsigned j = i + 1; j < REQUESTERS; j++) begin
        age_order_fault |= u_credit_arb.older[i][j] == u_credit_arb.older[j][i];
        for (int unsigned k = j + 1; k < REQUESTERS; k++) begin
          age_order_fault |= u_credit_arb.older[i][j] && u_credit_arb.older[j][k]
              && u_credit_arb.older[k][i];
          age_order_fault |= u_credit_arb.older[i][k] && u_credit_arb.older[k][j]
              && u_credit_arb.older[j][i];
        end
      end
      for (int unsigned j = 0; j < REQUESTERS; j++) begin
        if (i != j) begin
          if (!age_starts[i] && !age_starts[j]) begin
            age_update_fault |= u_credit_arb.older[i][j] != age_older_q[i][j];
          end
          if (!age_starts[i] && age_starts[j]) begin
            age_update_fault |= !u_credit_arb.older[i][j];
          end
          if (age_regrant_q[i] && age_new_q[j] && !age_regrant_q[j]) begin
            age_update_fault |= !u_credit_arb.older[i][j];
          end
        end
      end
    end
  end

  a_age_total_order :
  assert property (!age_order_fault);
  a_age_update :
  assert property (settled_q |-> !age_update_fault);

  // shared use never grows past the pool, and a partition takes a shared
  // tracker only to end the cycle within its registered cap. a cap written
  // below the use leaves the use above it until trackers are freed.
  logic [USE_W-1:0] pool_shared_next;
  logic [PARTITIONS-1:0][USE_W-1:0] pool_partition_next;
  logic [PARTITIONS-1:0] pool_partition_grows;

  assign pool_shared_next = USE_W'(u_pool.shared_used_q) + USE_W'(u_pool.shared_increment)
      - USE_W'(u_pool.shared_decrement);

  always_comb begin
    for (int unsigned p = 0; p < PARTITIONS; p++) begin
      pool_partition_next[p] = USE_W'(u_pool.partition_used_q[p])
          + USE_W'(u_pool.partition_increment[p]) - USE_W'(u_pool.partition_decrement[p]);
      pool_partition_grows[p] = (admit_i2.valid && admit_i2.take_shared
                                 && admit_i2.partition == PARTITION_W'(p))
          || (pool_grant.valid && u_pool.grant_shared
              && u_pool.grant_partition == PARTITION_W'(p));
    end
  end

  a_shared_within_pool :
  assert property (pool_shared_next <= USE_W'(SHARED_TRACKERS));
  for (genvar p = 0; p < PARTITIONS; p++) begin : g_partition_cap
    a_shared_within_cap :
    assert property (pool_partition_grows[p] |-> pool_partition_next[p] <= USE_W'(cfg_q.cap[p]));
    a_shared_above_cap_shrinks :
    assert property (USE_W'(u_pool.partition_used_q[p]) > USE_W'(cfg_q.cap[p])
                     |-> pool_partition_next[p] <= USE_W'(u_pool.partition_used_q[p]));
    a_shared_no_underflow :
    assert property (pool_partition_next[p] <= USE_W'(u_pool.partition_used_q[p])
                     + USE_W'(u_pool.partition_increment[p]));
  end

  // trackers and credits as the table and the grants show them. a reserved
  // tracker is never lent, and every count returns to zero with them.
  logic [TRACKERS-1:0] pool_busy_q;
  logic [ TOTAL_W-1:0] pool_credits_q;
  logic [ TOTAL_W-1:0] pool_busy_total;
  logic [ TOTAL_W-1:0] pool_reserved_unused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_busy_q <= '0;
      pool_credits_q <= '0;
    end else begin
      if (u_pool.trk_ing_free.valid) begin
        pool_busy_q[u_pool.trk_ing_free.index] <= 1'b0;
      end
      if (ing_trk_alloc_i2.valid) begin
        pool_busy_q[trk_ing_cam_i2.free_index] <= 1'b1;
      end
      pool_credits_q <= pool_credits_q + TOTAL_W'(pool_grant.valid)
          - TOTAL_W'(admit_i2.valid && (admit_i2.spend_credit || admit_i2.return_credit));
    end
  end

  always_comb begin
    pool_busy_total = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      pool_busy_total += TOTAL_W'(pool_busy_q[t]);
    end
    pool_reserved_unused = '0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      pool_reserved_unused += TOTAL_W'(RESERVED_PER_REQUESTER)
          - TOTAL_W'(u_pool.held_reserved_q[r]) - TOTAL_W'(u_pool.credit_reserved_q[r]);
    end
  end

  a_reserved_never_lent :
  assert property (TOTAL_W'(TRACKERS) - pool_busy_total - pool_credits_q >= pool_reserved_unused
                   && pool_busy_total + pool_credits_q <= TOTAL_W'(TRACKERS));
  a_alloc_free_tracker :
  assert property (ing_trk_alloc_i2.valid |-> !pool_busy_q[trk_ing_cam_i2.free_index]);
  a_counts_reset_when_free :
  assert property (pool_busy_q == '0 && pool_credits_q == '0
                   |-> u_pool.held_reserved_q == '0 && u_pool.held_shared_q == '0
                   && u_pool.credit_reserved_q == '0 && u_pool.credit_shared_q == '0
                   && u_pool.partition_used_q == '0 && u_pool.shared_used_q == '0
                   && u_pool.pool_free_q);

  // a partition counts its shared trackers by the partition each recorded at
  // allocation, and its unspent shared credits by the partition of the grant
  logic [PARTITIONS-1:0][TOTAL_W-1:0] pool_partition_total;

  always_comb begin
    pool_partition_total = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (pool_busy_q[t] && u_pool.tracker_shared_q[t]) begin
        pool_partition_total[u_pool.tracker_partition_q[t]] += TOTAL_W'(1);
      end
    end
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      pool_partition_total[u_pool.credit_partition_q[r]] += TOTAL_W'(u_pool.credit_shared_q[r]);
    end
  end

  for (genvar p = 0; p < PARTITIONS; p++) begin : g_partition_count
    a_partition_count_exact :
    assert property (pool_partition_total[p] == TOTAL_W'(u_pool.partition_used_q[p]));
  end

endmodule


`ifndef SYNTHESIS
bind mhn_ingress mhn_ingress_chk u_ingress_chk (.*);
`endif
