module mhn_ingress_pool_formal
  import mhn_pkg::*;
  import mhn_ingress_pkg::*;
#(
    parameter int unsigned REQUESTER_COUNT = 3,
    parameter int unsigned TRACKER_COUNT   = 6,
    parameter int unsigned RESERVED_COUNT  = 1,
    parameter int unsigned PARTITION_COUNT = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [REQUESTER_COUNT-1:0][PARTITION_W-1:0] reg_ing_partition,
    input logic [PARTITION_COUNT-1:0][CAP_W-1:0] reg_ing_cap,
    input admit_event_t admit_i2,
    input requester_event_t arb_choice,
    input logic free_valid,
    input logic [TRACKER_W-1:0] free_index,
    input requester_event_t rsp_retry_left
);

  localparam int unsigned IO_INDEX = REQUESTER_COUNT - 1;
  localparam int unsigned SHARED_COUNT = TRACKER_COUNT - REQUESTER_COUNT * RESERVED_COUNT;
  localparam int unsigned COUNT_W = $clog2((REQUESTER_COUNT + 1) * TRACKER_COUNT + 1);
  localparam int unsigned USE_W = CAP_W + 2;

  logic pool_reserved_free_i2;
  logic pool_shared_free_i2;
  logic pool_holdoff_i2;
  logic pool_has_credit_i2;
  logic pool_first_wait_i2;
  logic pool_shared_spare_i2;
  logic [TRACKER_W-1:0] pool_alloc_index_i2;
  requester_event_t pool_grant;
  logic pool_grant_rewait;
  logic [REQUESTER_COUNT-1:0] pool_waiting;
  logic [REQUESTER_COUNT-1:0] pool_unanswered;
  logic [REQUESTER_COUNT-1:0] pool_available;
  logic [REQUESTER_COUNT-1:0] pool_cap_held;
  tracker_free_t trk_ing_free;

  // configuration flops as in mhn_ingress, written in any cycle
  logic [REQUESTER_COUNT-1:0][PARTITION_W-1:0] cfg_partition_q;
  logic [PARTITION_COUNT-1:0][CAP_W-1:0] cfg_cap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_partition_q <= '0;
      cfg_cap_q <= {PARTITION_COUNT{CAP_W'(SHARED_COUNT)}};
    end else begin
      cfg_partition_q <= reg_ing_partition;
      cfg_cap_q <= reg_ing_cap;
    end
  end

  mhn_ingress_pool #(
      .REQUESTER_COUNT(REQUESTER_COUNT),
      .IO_INDEX       (IO_INDEX),
      .TRACKER_COUNT  (TRACKER_COUNT),
      .RESERVED_COUNT (RESERVED_COUNT),
      .PARTITION_COUNT(PARTITION_COUNT)
  ) u_pool (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_partition        (cfg_partition_q),
      .cfg_cap              (cfg_cap_q),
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

  // reset in the first cycle
  mhn_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // reference trackers and credits: each busy tracker with its owner and the
  // pool and partition it was taken from, and each requester's unspent
  // credits by pool
  logic [TRACKER_COUNT-1:0] busy_q;
  logic [TRACKER_COUNT-1:0][REQUESTER_W-1:0] owner_q;
  logic [TRACKER_COUNT-1:0] shared_q;
  logic [TRACKER_COUNT-1:0][PARTITION_W-1:0] home_q;
  logic [REQUESTER_COUNT-1:0][COUNT_W-1:0] credit_reserved_q;
  logic [REQUESTER_COUNT-1:0][COUNT_W-1:0] credit_shared_q;
  logic [REQUESTER_COUNT-1:0][PARTITION_W-1:0] credit_home_q;

  logic allocate;
  logic free_exists;
  logic spend_shared;
  logic grant_shared;
  logic [PARTITION_W-1:0] grant_partition;
  logic [REQUESTER_COUNT-1:0][COUNT_W-1:0] reserved_use;
  logic [PARTITION_COUNT-1:0][COUNT_W-1:0] partition_use;
  logic [COUNT_W-1:0] shared_use;
  logic [COUNT_W-1:0] busy_count;
  logic [COUNT_W-1:0] credit_count;

  assign allocate = admit_i2.valid
      && (admit_i2.take_reserved || admit_i2.take_shared || admit_i2.spend_credit);
  assign free_exists = busy_q != '1;
  assign spend_shared = credit_shared_q[admit_i2.requester] != '0;
  assign grant_partition = cfg_partition_q[pool_grant.requester];
  assign grant_shared = reserved_use[pool_grant.requester] >= COUNT_W'(RESERVED_COUNT);

  // the table offers its lowest free tracker
  always_comb begin
    pool_alloc_index_i2 = '0;
    for (int t = TRACKER_COUNT - 1; t >= 0; t--) begin
      if (!busy_q[t]) begin
        pool_alloc_index_i2 = TRACKER_W'(t);
      end
    end
  end

  assign trk_ing_free.valid = free_valid;
  assign trk_ing_free.requester = owner_q[free_index];
  assign trk_ing_free.partition = home_q[free_index];
  assign trk_ing_free.index = free_index;

  always_comb begin
    reserved_use = '0;
    partition_use = '0;
    shared_use = '0;
    busy_count = '0;
    credit_count = '0;
    for (int unsigned t = 0; t < TRACKER_COUNT; t++) begin
      if (busy_q[t]) begin
        busy_count += COUNT_W'(1);
        if (shared_q[t]) begin
          partition_use[home_q[t]] += COUNT_W'(1);
          shared_use += COUNT_W'(1);
        end else begin
          reserved_use[owner_q[t]] += COUNT_W'(1);
        end
      end
    end
    for (int unsigned r = 0; r < REQUESTER_COUNT; r++) begin
      reserved_use[r] += credit_reserved_q[r];
      partition_use[credit_home_q[r]] += credit_shared_q[r];
      shared_use += credit_shared_q[r];
      credit_count += credit_reserved_q[r] + credit_shared_q[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      owner_q <= '0;
      shared_q <= '0;
      home_q <= '0;
      credit_reserved_q <= '0;
      credit_shared_q <= '0;
      credit_home_q <= '0;
    end else begin
      if (free_valid) begin
        busy_q[free_index] <= 1'b0;
      end
      if (allocate) begin
        busy_q[pool_alloc_index_i2] <= 1'b1;
        owner_q[pool_alloc_index_i2] <= admit_i2.requester;
        shared_q[pool_alloc_index_i2] <= admit_i2.take_shared
            || (admit_i2.spend_credit && spend_shared);
        home_q[pool_alloc_index_i2] <= admit_i2.take_shared ?
            admit_i2.partition : credit_home_q[admit_i2.requester];
      end
      for (int unsigned r = 0; r < REQUESTER_COUNT; r++) begin
        logic grant_here;
        logic spend_here;
        grant_here = pool_grant.valid && pool_grant.requester == REQUESTER_W'(r);
        spend_here = admit_i2.valid && admit_i2.requester == REQUESTER_W'(r)
            && (admit_i2.spend_credit || admit_i2.return_credit);
        credit_reserved_q[r] <= credit_reserved_q[r] + COUNT_W'(grant_here && !grant_shared)
            - COUNT_W'(spend_here && !spend_shared);
        credit_shared_q[r] <= credit_shared_q[r] + COUNT_W'(grant_here && grant_shared)
            - COUNT_W'(spend_here && spend_shared);
        if (grant_here && grant_shared) begin
          credit_home_q[r] <= grant_partition;
        end
      end
    end
  end

  // admission and the credit arbiter follow their own rules
  always_comb begin
    assume (admit_i2.requester < REQUESTER_W'(REQUESTER_COUNT));
    assume (admit_i2.partition == cfg_partition_q[admit_i2.requester]);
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
                                   && admit_i2.requester == REQUESTER_W'(IO_INDEX)));
    if (admit_i2.take_shared && admit_i2.requester != REQUESTER_W'(IO_INDEX)) begin
      assume (pool_shared_spare_i2);
    end
    if (admit_i2.spend_credit || admit_i2.return_credit) begin
      assume (pool_has_credit_i2);
    end
    if (admit_i2.refuse) begin
      assume (u_pool.wait_total_q[admit_i2.requester] != '1);
    end
    if (arb_choice.valid) begin
      assume (arb_choice.requester < REQUESTER_W'(REQUESTER_COUNT));
      assume (pool_waiting[arb_choice.requester] && pool_available[arb_choice.requester]);
    end
    if (free_valid) begin
      assume (free_index < TRACKER_W'(TRACKER_COUNT));
      assume (busy_q[free_index]);
    end
    if (rsp_retry_left.valid) begin
      assume (rsp_retry_left.requester < REQUESTER_W'(IO_INDEX));
      assume (u_pool.wait_ready_q[rsp_retry_left.requester]
              < u_pool.wait_total_q[rsp_retry_left.requester]);
    end
    for (int unsigned r = 0; r < REQUESTER_COUNT; r++) begin
      assume (reg_ing_partition[r] < PARTITION_W'(PARTITION_COUNT));
    end

    // a cap above the pool acts as one of the pool plus one
    for (int unsigned p = 0; p < PARTITION_COUNT; p++) begin
      assume (reg_ing_cap[p] <= CAP_W'(SHARED_COUNT + 1));
    end
  end

  // properties
  logic [USE_W-1:0] shared_next;
  logic [PARTITION_COUNT-1:0][USE_W-1:0] partition_next;
  logic [PARTITION_COUNT-1:0] partition_grows;

  assign shared_next = USE_W'(u_pool.shared_used_q) + USE_W'(u_pool.shared_increment)
      - USE_W'(u_pool.shared_decrement);

  always_comb begin
    for (int unsigned p = 0; p < PARTITION_COUNT; p++) begin
      partition_next[p] = USE_W'(u_pool.partition_used_q[p]) + USE_W'(u_pool.partition_increment[p])
          - USE_W'(u_pool.partition_decrement[p]);
      partition_grows[p] = u_pool.partition_increment[p] != '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      // no partition takes a shared tracker past its cap, and one above it only shrinks
      for (int unsigned p = 0; p < PARTITION_COUNT; p++) begin
        if (partition_grows[p]) begin
          assert (partition_next[p] <= USE_W'(cfg_cap_q[p]));
        end
        if (USE_W'(u_pool.partition_used_q[p]) > USE_W'(cfg_cap_q[p])) begin
          assert (partition_next[p] <= USE_W'(u_pool.partition_used_q[p]));
        end
      end

      // the pool never over-committed, and reserved trackers never lent
      assert (shared_next <= USE_W'(SHARED_COUNT));
      assert (busy_count + credit_count <= COUNT_W'(TRACKER_COUNT));
      for (int unsigned r = 0; r < REQUESTER_COUNT; r++) begin
        assert (reserved_use[r] <= COUNT_W'(RESERVED_COUNT));
        assert (credit_reserved_q[r] <= COUNT_W'(RESERVED_COUNT));
        assert (credit_shared_q[r] <= COUNT_W'(SHARED_COUNT));
      end
      assert (shared_use <= COUNT_W'(SHARED_COUNT));

      // a credited request always has its tracker
      if (admit_i2.spend_credit) begin
        assert (free_exists);
      end

      // a requester's shared credits are all counted in one partition
      if (pool_grant.valid && grant_shared && credit_shared_q[pool_grant.requester] != '0) begin
        assert (credit_home_q[pool_grant.requester] == grant_partition);
      end

      // the pool's counts and flags match the table and credits
      for (int unsigned p = 0; p < PARTITION_COUNT; p++) begin
        assert (COUNT_W'(u_pool.partition_used_q[p]) == partition_use[p]);
        assert (u_pool.partition_free_q[p] == (CAP_W'(u_pool.partition_used_q[p]) < cfg_cap_q[p]));
      end
      assert (COUNT_W'(u_pool.shared_used_q) == shared_use);
      assert (u_pool.pool_free_q == (COUNT_W'(u_pool.shared_used_q) < COUNT_W'(SHARED_COUNT)));
      for (int unsigned t = 0; t < TRACKER_COUNT; t++) begin
        if (busy_q[t]) begin
          assert (owner_q[t] < REQUESTER_W'(REQUESTER_COUNT));
          assert (u_pool.tracker_shared_q[t] == shared_q[t]);
          if (shared_q[t]) begin
            assert (home_q[t] < PARTITION_W'(PARTITION_COUNT));
            assert (u_pool.tracker_partition_q[t] == home_q[t]);
          end
        end
      end
      for (int unsigned p = 0; p < PARTITION_COUNT; p++) begin
        assert (u_pool.partition_spare_q[p]
                == (USE_W'(u_pool.partition_used_q[p]) + USE_W'(1) < USE_W'(cfg_cap_q[p])));
        assert (u_pool.cap_below_pool_q[p] == (USE_W'(cfg_cap_q[p]) < USE_W'(SHARED_COUNT)));
      end
      assert (u_pool.pool_spare_q == (COUNT_W'(u_pool.shared_used_q) + COUNT_W'(1)
                                      < COUNT_W'(SHARED_COUNT)));
      for (int unsigned r = 0; r < REQUESTER_COUNT; r++) begin
        assert (u_pool.wait_ready_q[r] <= u_pool.wait_total_q[r]);
        assert (COUNT_W'(u_pool.held_reserved_q[r]) + COUNT_W'(u_pool.credit_reserved_q[r])
                == reserved_use[r]);
        assert (COUNT_W'(u_pool.credit_reserved_q[r]) == credit_reserved_q[r]);
        assert (COUNT_W'(u_pool.credit_shared_q[r]) == credit_shared_q[r]);
        if (credit_shared_q[r] != '0) begin
          assert (credit_home_q[r] < PARTITION_W'(PARTITION_COUNT));
          assert (u_pool.credit_partition_q[r] == credit_home_q[r]);
        end
        assert (u_pool.reserved_free[r] == (reserved_use[r] < COUNT_W'(RESERVED_COUNT)));
      end
    end
  end

endmodule
