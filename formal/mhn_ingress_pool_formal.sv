module mhn_ingress_pool_formal
  import mhn_pkg::*;
  import mhn_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [REQUESTERS-1:0][PARTITION_W-1:0] reg_ing_partition,
    input logic [PARTITIONS-1:0][CAP_W-1:0] reg_ing_cap,
    input admit_event_t admit_i2,
    input requester_event_t arb_choice,
    input logic free_valid,
    input logic [TRACKER_W-1:0] free_index,
    input requester_event_t rsp_retry_left
);

  localparam int unsigned CREDIT_W = SHARED_W + 1;

  logic pool_reserved_free_i2;
  logic pool_shared_free_i2;
  logic pool_holdoff_i2;
  logic pool_has_credit_i2;
  logic pool_first_wait_i2;
  logic pool_shared_spare_i2;
  logic [TRACKER_W-1:0] pool_alloc_index_i2;
  requester_event_t pool_grant;
  logic pool_grant_rewait;
  logic [REQUESTERS-1:0] pool_waiting;
  logic [REQUESTERS-1:0] pool_unanswered;
  logic [REQUESTERS-1:0] pool_available;
  logic [REQUESTERS-1:0] pool_cap_held;
  tracker_free_t trk_ing_free;

  mhn_ingress_pool u_pool (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_ing_partition    (reg_ing_partition),
      .reg_ing_cap          (reg_ing_cap),
      .pool_requester_i2    (admit_i2.requester),
      .pool_partition_i2    (admit_i2.partition),
      .pool_reserved_free_i2(pool_reserved_free_i2),
      .pool_shared_free_i2  (pool_shared_free_i2),
      .pool_holdoff_i2      (pool_holdoff_i2),
      .pool_has_credit_i2   (pool_has_credit_i2),
      .pool_first_wait_i2   (pool_first_wait_i2),
      .pool_shared_spare_i2 (pool_shared_spare_i2),
      .admit_i2             (admit_i2),
      .pool_alloc_index_i2  (pool_alloc_index_i2),
      .arb_choice           (arb_choice),
      .pool_grant           (pool_grant),
      .pool_grant_rewait    (pool_grant_rewait),
      .pool_waiting         (pool_waiting),
      .pool_unanswered      (pool_unanswered),
      .pool_available       (pool_available),
      .pool_cap_held        (pool_cap_held),
      .trk_ing_free         (trk_ing_free),
      .rsp_retry_left       (rsp_retry_left)
  );

  // reset in the first cycle, configuration held after it
  logic first_q = 1'b1;
  logic settled_q;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  always @(posedge clk) begin
    if (!first_q) begin
      assume (reg_ing_partition == $past(reg_ing_partition));
      assume (reg_ing_cap == $past(reg_ing_cap));
    end
  end

  // tracker table: busy trackers with their requester and partition
  logic [TRACKERS-1:0] busy_q;
  logic [TRACKERS-1:0][REQUESTER_W-1:0] owner_q;
  logic [TRACKERS-1:0][PARTITION_W-1:0] owner_partition_q;
  logic [REQUESTERS-1:0][CREDIT_W-1:0] credits_q;
  logic allocate;
  logic free_exists;

  assign allocate = admit_i2.valid
      && (admit_i2.take_reserved || admit_i2.take_shared || admit_i2.spend_credit);
  assign free_exists = (busy_q != '1);

  // the table offers its lowest free tracker
  always_comb begin
    pool_alloc_index_i2 = '0;
    for (int t = TRACKERS - 1; t >= 0; t--) begin
      if (!busy_q[t]) begin
        pool_alloc_index_i2 = TRACKER_W'(t);
      end
    end
  end

  assign trk_ing_free.valid = free_valid;
  assign trk_ing_free.requester = owner_q[free_index];
  assign trk_ing_free.partition = owner_partition_q[free_index];
  assign trk_ing_free.index = free_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      owner_q <= '0;
      owner_partition_q <= '0;
      credits_q <= '0;
    end else begin
      if (free_valid) begin
        busy_q[free_index] <= 1'b0;
      end
      if (allocate) begin
        busy_q[pool_alloc_index_i2] <= 1'b1;
        owner_q[pool_alloc_index_i2] <= admit_i2.requester;
        owner_partition_q[pool_alloc_index_i2] <= admit_i2.partition;
      end
      for (int unsigned r = 0; r < REQUESTERS; r++) begin
        credits_q[r] <= credits_q[r]
            + CREDIT_W'(pool_grant.valid && pool_grant.requester == REQUESTER_W'(r))
            - CREDIT_W'(admit_i2.valid && admit_i2.requester == REQUESTER_W'(r)
                        && (admit_i2.spend_credit || admit_i2.return_credit));
      end
    end
  end

  // admission and the credit arbiter follow their own rules
  always_comb begin
    assume (admit_i2.requester < REQUESTER_W'(REQUESTERS));
    assume (admit_i2.partition == reg_ing_partition[admit_i2.requester]);
    assume ($countones(
        {
          admit_i2.take_reserved,
          admit_i2.take_shared,
          admit_i2.spend_credit,
          admit_i2.return_credit,
          admit_i2.refuse
        }
    ) <= 1);
    if (admit_i2.take_reserved || admit_i2.take_shared || admit_i2.spend_credit
        || admit_i2.return_credit || admit_i2.refuse) begin
      assume (admit_i2.valid);
    end
    if (admit_i2.take_reserved) begin
      assume (!pool_holdoff_i2 && pool_reserved_free_i2 && free_exists);
    end
    if (admit_i2.take_shared) begin
      assume (!pool_holdoff_i2 && !pool_reserved_free_i2 && pool_shared_free_i2 && free_exists);
    end

    // only the i/o port takes the shared tracker that the grant of the cycle needs
    assume (admit_i2.io_shared == (admit_i2.take_shared
                                   && admit_i2.requester == REQUESTER_W'(IO_REQUESTER)));
    if (admit_i2.take_shared && admit_i2.requester != REQUESTER_W'(IO_REQUESTER)) begin
      assume (pool_shared_spare_i2);
    end
    if (admit_i2.spend_credit || admit_i2.return_credit) begin
      assume (pool_has_credit_i2);
    end
    if (admit_i2.refuse) begin
      assume (u_pool.wait_total_q[admit_i2.requester] != '1);
    end
    if (arb_choice.valid) begin
      assume (arb_choice.requester < REQUESTER_W'(REQUESTERS));
      assume (pool_waiting[arb_choice.requester] && pool_available[arb_choice.requester]);
    end
    if (free_valid) begin
      assume (busy_q[free_index]);
    end
    if (rsp_retry_left.valid) begin
      assume (rsp_retry_left.requester < REQUESTER_W'(CLUSTERS));
      assume (u_pool.wait_ready_q[rsp_retry_left.requester]
              < u_pool.wait_total_q[rsp_retry_left.requester]);
    end
  end

  // shared use never past the pool or a cap, reserved trackers never lent
  localparam int unsigned USE_W = CAP_W + 2;

  logic [USE_W-1:0] shared_next;
  logic table_full;
  logic reserved_unused;
  logic credit_outstanding;

  assign shared_next = USE_W'(u_pool.shared_used_q) + USE_W'(u_pool.shared_increment)
      - USE_W'(u_pool.shared_decrement);
  assign table_full = (busy_q == '1);

  always_comb begin
    reserved_unused = 1'b0;
    credit_outstanding = 1'b0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      reserved_unused |= u_pool.reserved_free[r];
      credit_outstanding |= credits_q[r] != '0;
    end
  end

  always_comb begin
    if (rst_n && !first_q) begin
      assert (shared_next <= USE_W'(SHARED_TRACKERS));
      for (int unsigned p = 0; p < PARTITIONS; p++) begin
        assert (CAP_W'(u_pool.partition_used_q[p]) <= reg_ing_cap[p]);
      end
      for (int unsigned r = 0; r < REQUESTERS; r++) begin
        assert ((RESERVED_W + 1)'(u_pool.held_reserved_q[r])
                + (RESERVED_W + 1)'(u_pool.credit_reserved_q[r])
                <= (RESERVED_W + 1)'(RESERVED_PER_REQUESTER));
        assert (CREDIT_W'(u_pool.credit_reserved_q[r]) + CREDIT_W'(u_pool.credit_shared_q[r])
                == credits_q[r]);
      end
      if (allocate) begin
        assert (free_exists);
      end
      if (table_full) begin
        assert (!reserved_unused && !credit_outstanding);
      end
    end
  end

  // free flags as registered from the counts
  always_comb begin
    if (rst_n && !first_q) begin
      assert (u_pool.pool_free_q == (u_pool.shared_used_q < SHARED_W'(SHARED_TRACKERS)));
      if (settled_q) begin
        for (int unsigned p = 0; p < PARTITIONS; p++) begin
          assert (u_pool.partition_free_q[p]
                  == (CAP_W'(u_pool.partition_used_q[p]) < reg_ing_cap[p]));
        end
      end
    end
  end

  // the flags are settled from the second cycle after reset, when nothing is held yet
  always_comb begin
    if (rst_n && !first_q && !settled_q) begin
      assert (busy_q == '0 && !credit_outstanding);
      assert (u_pool.shared_used_q == '0 && u_pool.partition_used_q == '0);
      assert (u_pool.pool_free_q && u_pool.partition_free_q == '1);
    end
  end

  // every count back to its reset value once every tracker and credit is free
  always_comb begin
    if (rst_n && !first_q && busy_q == '0 && !credit_outstanding) begin
      assert (u_pool.held_reserved_q == '0);
      assert (u_pool.held_shared_q == '0);
      assert (u_pool.credit_reserved_q == '0);
      assert (u_pool.credit_shared_q == '0);
      assert (u_pool.partition_used_q == '0);
      assert (u_pool.shared_used_q == '0);
      assert (u_pool.pool_free_q);
    end
  end

endmodule
