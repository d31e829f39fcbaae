module mhn_ingress_pool
  import mhn_pkg::*;
  import mhn_ingress_pkg::*;
#(
    parameter int unsigned REQUESTER_COUNT = REQUESTERS,
    parameter int unsigned IO_INDEX = IO_REQUESTER,
    parameter int unsigned TRACKER_COUNT = TRACKERS,
    parameter int unsigned RESERVED_COUNT = RESERVED_PER_REQUESTER,
    parameter int unsigned PARTITION_COUNT = PARTITIONS
) (
    input logic clk,
    input logic rst_n,

    // registered configuration, and the register that the cap flops take next
    input logic [REQUESTER_COUNT-1:0][PARTITION_W-1:0] cfg_partition,
    input logic [PARTITION_COUNT-1:0][CAP_W-1:0] cfg_cap,
    input logic [PARTITION_COUNT-1:0][CAP_W-1:0] reg_ing_cap,

    // checks for the message in i2
    input logic [REQUESTER_W-1:0] pool_requester_i2,
    input logic [PARTITION_W-1:0] pool_partition_i2,
    output logic pool_reserved_free_i2,
    output logic pool_shared_free_i2,
    output logic pool_holdoff_i2,
    output logic pool_has_credit_i2,
    output logic pool_first_wait_i2,
    output logic pool_shared_spare_i2,
    input admit_event_t admit_i2,
    input logic [TRACKER_W-1:0] pool_alloc_index_i2,

    // credit grant
    input requester_event_t arb_choice,
    output requester_event_t pool_grant,
    output logic pool_grant_rewait,
    output logic [REQUESTER_COUNT-1:0] pool_waiting,
    output logic [REQUESTER_COUNT-1:0] pool_unanswered,
    output logic [REQUESTER_COUNT-1:0] pool_available,
    output logic [REQUESTER_COUNT-1:0] pool_cap_held,

    // tracker frees and retries that left rsp out
    /* verilator lint_off UNUSEDSIGNAL */
    // a freed tracker returns to the partition recorded here, not to the
    // transaction's partition that the table reports
    input tracker_free_t trk_ing_free,
    /* verilator lint_on UNUSEDSIGNAL */
    input requester_event_t rsp_retry_left
);

  localparam int unsigned SHARED_COUNT = TRACKER_COUNT - REQUESTER_COUNT * RESERVED_COUNT;
  localparam int unsigned HELD_RESERVED_W = $clog2(RESERVED_COUNT + 1);
  localparam int unsigned HELD_SHARED_W = $clog2(SHARED_COUNT + 1);
  localparam int unsigned RESERVED_SUM_W = HELD_RESERVED_W + 1;
  localparam int unsigned CHANGE_W = 2;
  localparam int unsigned ROOM_W = CAP_W + 2;

  // trackers held and credits unspent, by the pool they came from
  logic [REQUESTER_COUNT-1:0][HELD_RESERVED_W-1:0] held_reserved_q;
  logic [REQUESTER_COUNT-1:0][HELD_SHARED_W-1:0] held_shared_q;
  logic [REQUESTER_COUNT-1:0][HELD_RESERVED_W-1:0] credit_reserved_q;
  logic [REQUESTER_COUNT-1:0][HELD_SHARED_W-1:0] credit_shared_q;
  logic [REQUESTER_COUNT-1:0][PARTITION_W-1:0] credit_partition_q;
  logic [PARTITION_COUNT-1:0][HELD_SHARED_W-1:0] partition_used_q;
  logic [HELD_SHARED_W-1:0] shared_used_q;

  // pool and partition of each allocated tracker
  logic [TRACKER_COUNT-1:0] tracker_shared_q;
  logic [TRACKER_COUNT-1:0][PARTITION_W-1:0] tracker_partition_q;
  logic allocate_i2;
  logic allocate_shared_i2;

  // unanswered retries, and those that have left rsp out
  logic [REQUESTER_COUNT-1:0][WAIT_W-1:0] wait_total_q;
  logic [REQUESTER_COUNT-1:0][WAIT_W-1:0] wait_ready_q;

  logic [REQUESTER_COUNT-1:0] reserved_free;
  logic [REQUESTER_COUNT-1:0] credit_held;
  logic [REQUESTER_COUNT-1:0] credit_from_shared;

  // shared trackers left, as flags registered for the start of the cycle
  logic [PARTITION_COUNT-1:0] partition_free_q;
  logic [PARTITION_COUNT-1:0] partition_spare_q;
  logic [PARTITION_COUNT-1:0] cap_below_pool_q;
  logic pool_free_q;
  logic pool_spare_q;
  logic [PARTITION_COUNT-1:0] partition_free_next;
  logic [PARTITION_COUNT-1:0] partition_spare_next;
  logic pool_free_next;
  logic pool_spare_next;
  logic [PARTITION_COUNT-1:0][ROOM_W-1:0] partition_room;
  logic [ROOM_W-1:0] shared_room;
  logic [PARTITION_COUNT-1:0][CHANGE_W-1:0] partition_increment;
  logic [PARTITION_COUNT-1:0][CHANGE_W-1:0] partition_decrement;
  logic [CHANGE_W-1:0] shared_increment;
  logic [CHANGE_W-1:0] shared_decrement;

  logic [REQUESTER_COUNT-1:0][PARTITION_W-1:0] requester_partition;
  logic [PARTITION_W-1:0] grant_partition;
  logic grant_shared;
  logic choice_shared;
  logic grant_conflict;
  logic credit_shared_i2;
  logic [PARTITION_W-1:0] credit_partition_i2;
  logic free_shared;
  logic [PARTITION_W-1:0] free_partition;

  assign requester_partition = cfg_partition;

  // availability at the start of the cycle
  // a shared credit is only granted in the partition of the shared credits
  // the requester already holds, so one partition per requester is enough
  always_comb begin
    for (int unsigned r = 0; r < REQUESTER_COUNT; r++) begin
      reserved_free[r] = RESERVED_SUM_W'(held_reserved_q[r]) + RESERVED_SUM_W'(credit_reserved_q[r])
          < RESERVED_SUM_W'(RESERVED_COUNT);
      credit_from_shared[r] = credit_shared_q[r] != '0;
      credit_held[r] = credit_from_shared[r] || credit_reserved_q[r] != '0;
      pool_waiting[r] = wait_ready_q[r] != '0;
      pool_unanswered[r] = wait_total_q[r] != '0;
      pool_available[r] = reserved_free[r] || (pool_free_q && partition_free_q[requester_partition[r]]
          && (!credit_from_shared[r] || credit_partition_q[r] == requester_partition[r]));
      pool_cap_held[r] = !reserved_free[r] && !partition_free_q[requester_partition[r]]
          && cap_below_pool_q[requester_partition[r]];
    end
  end

  // i2 checks
  assign pool_reserved_free_i2 = reserved_free[pool_requester_i2];
  assign pool_shared_free_i2 = pool_free_q && partition_free_q[pool_partition_i2];
  assign pool_holdoff_i2 = wait_total_q[pool_requester_i2] != '0 || credit_held[pool_requester_i2];
  assign pool_has_credit_i2 = credit_held[pool_requester_i2];
  assign pool_first_wait_i2 = wait_total_q[pool_requester_i2] == '0;

  // a shared tracker is left for the message in i2 after the grant of the cycle
  assign choice_shared = arb_choice.valid && grant_shared;
  assign pool_shared_spare_i2 = !choice_shared
      || (pool_spare_q && (partition_spare_q[pool_partition_i2] || grant_partition != pool_partition_i2));

  assign credit_shared_i2 = credit_from_shared[admit_i2.requester];
  assign credit_partition_i2 = credit_partition_q[admit_i2.requester];

  // grant, which yields the last shared tracker to an i/o line request only
  assign grant_partition = requester_partition[arb_choice.requester];
  assign grant_shared = !reserved_free[arb_choice.requester];
  assign grant_conflict = grant_shared && admit_i2.valid && admit_i2.io_shared
      && (shared_used_q == HELD_SHARED_W'(SHARED_COUNT - 1)
          || (admit_i2.partition == grant_partition
              && CAP_W'(partition_used_q[grant_partition]) + 1'b1 >= cfg_cap[grant_partition]));

  assign pool_grant.valid = arb_choice.valid && !grant_conflict;
  assign pool_grant.requester = arb_choice.requester;
  assign pool_grant_rewait = wait_total_q[arb_choice.requester] > WAIT_W'(1)
      || (admit_i2.valid && admit_i2.refuse && admit_i2.requester == arb_choice.requester);

  // pool recorded at allocation
  // a tracker taken on a shared credit stays in the credit's partition,
  // which the requester may have left since the grant
  assign allocate_i2 = admit_i2.valid
      && (admit_i2.take_reserved || admit_i2.take_shared || admit_i2.spend_credit);
  assign allocate_shared_i2 = admit_i2.take_shared || (admit_i2.spend_credit && credit_shared_i2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_shared_q <= '0;
      tracker_partition_q <= '0;
    end else if (allocate_i2) begin
      tracker_shared_q[pool_alloc_index_i2] <= allocate_shared_i2;
      tracker_partition_q[pool_alloc_index_i2] <= admit_i2.take_shared ?
          admit_i2.partition : credit_partition_i2;
    end
  end

  assign free_shared = tracker_shared_q[trk_ing_free.index];
  assign free_partition = tracker_partition_q[trk_ing_free.index];

  // per-requester counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_reserved_q <= '0;
      held_shared_q <= '0;
      credit_reserved_q <= '0;
      credit_shared_q <= '0;
      credit_partition_q <= '0;
      wait_total_q <= '0;
      wait_ready_q <= '0;
    end else begin
      for (int unsigned r = 0; r < REQUESTER_COUNT; r++) begin
        logic admit_here;
        logic grant_here;
        logic free_here;
        logic refuse_here;
        logic retry_left_here;
        logic spend_shared;
        logic spend_reserved;
        logic return_shared;
        logic return_reserved;
        logic hold_reserved;
        logic hold_shared;
        logic release_reserved;
        logic release_shared;
        logic grant_reserved_here;
        logic grant_shared_here;
        logic refuse_io_here;
        admit_here = admit_i2.valid && admit_i2.requester == REQUESTER_W'(r);
        grant_here = pool_grant.valid && pool_grant.requester == REQUESTER_W'(r);
        free_here = trk_ing_free.valid && trk_ing_free.requester == REQUESTER_W'(r);
        refuse_here = admit_here && admit_i2.refuse;
        retry_left_here = rsp_retry_left.valid && rsp_retry_left.requester == REQUESTER_W'(r);
        spend_shared = admit_here && admit_i2.spend_credit && credit_from_shared[r];
        spend_reserved = admit_here && admit_i2.spend_credit && !credit_from_shared[r];
        return_shared = admit_here && admit_i2.return_credit && credit_from_shared[r];
        return_reserved = admit_here && admit_i2.return_credit && !credit_from_shared[r];
        hold_reserved = (admit_here && admit_i2.take_reserved) || spend_reserved;
        hold_shared = (admit_here && admit_i2.take_shared) || spend_shared;
        release_reserved = free_here && !free_shared;
        release_shared = free_here && free_shared;
        grant_reserved_here = grant_here && !grant_shared;
        grant_shared_here = grant_here && grant_shared;
        refuse_io_here = refuse_here && r == IO_INDEX;

        if (hold_reserved || release_reserved) begin
          held_reserved_q[r] <= held_reserved_q[r] + HELD_RESERVED_W'(hold_reserved)
              - HELD_RESERVED_W'(release_reserved);
        end
        if (hold_shared || release_shared) begin
          held_shared_q[r] <= held_shared_q[r] + HELD_SHARED_W'(hold_shared)
              - HELD_SHARED_W'(release_shared);
        end
        if (grant_reserved_here || spend_reserved || return_reserved) begin
          credit_reserved_q[r] <= credit_reserved_q[r] + HELD_RESERVED_W'(grant_reserved_here)
              - HELD_RESERVED_W'(spend_reserved || return_reserved);
        end
        if (grant_shared_here || spend_shared || return_shared) begin
          credit_shared_q[r] <= credit_shared_q[r] + HELD_SHARED_W'(grant_shared_here)
              - HELD_SHARED_W'(spend_shared || return_shared);
        end
        if (grant_shared_here) begin
          credit_partition_q[r] <= grant_partition;
        end
        if (refuse_here || grant_here) begin
          wait_total_q[r] <= wait_total_q[r] + WAIT_W'(refuse_here) - WAIT_W'(grant_here);
        end
        if (retry_left_here || refuse_io_here || grant_here) begin
          wait_ready_q[r] <= wait_ready_q[r] + WAIT_W'(retry_left_here) + WAIT_W'(refuse_io_here)
              - WAIT_W'(grant_here);
        end
      end
    end
  end

  // per-partition and total shared counts
  // a spent credit hands its count to the tracker, so only a return, a grant,
  // a shared take and a free move them
  always_comb begin
    logic return_shared;
    logic grant_takes_shared;
    logic free_takes_shared;
    return_shared = admit_i2.valid && admit_i2.return_credit && credit_shared_i2;
    grant_takes_shared = pool_grant.valid && grant_shared;
    free_takes_shared = trk_ing_free.valid && free_shared;

    for (int unsigned p = 0; p < PARTITION_COUNT; p++) begin
      partition_increment[p] = CHANGE_W'(admit_i2.valid && admit_i2.take_shared
                                         && admit_i2.partition == PARTITION_W'(p))
          + CHANGE_W'(grant_takes_shared && grant_partition == PARTITION_W'(p));
      partition_decrement[p] = CHANGE_W'(return_shared && credit_partition_i2 == PARTITION_W'(p))
          + CHANGE_W'(free_takes_shared && free_partition == PARTITION_W'(p));
    end
    shared_increment = CHANGE_W'(admit_i2.valid && admit_i2.take_shared) + CHANGE_W'(grant_takes_shared);
    shared_decrement = CHANGE_W'(return_shared) + CHANGE_W'(free_takes_shared);
  end

  // the free flags for the next cycle are compared from the room left now,
  // so the late admission and grant only add a small change to it. the room
  // is taken against the cap of the next cycle, so the flags always match
  // the registered caps.
  always_comb begin
    for (int unsigned p = 0; p < PARTITION_COUNT; p++) begin
      partition_room[p] = ROOM_W'(reg_ing_cap[p]) - ROOM_W'(partition_used_q[p]);
      partition_free_next[p] = $signed(partition_room[p] + ROOM_W'(partition_decrement[p])) >
          $signed(ROOM_W'(partition_increment[p]));
      partition_spare_next[p] = $signed(partition_room[p] + ROOM_W'(partition_decrement[p])) >
          $signed(ROOM_W'(partition_increment[p]) + ROOM_W'(1));
    end
    shared_room = ROOM_W'(SHARED_COUNT) - ROOM_W'(shared_used_q);
    pool_free_next = $signed(shared_room + ROOM_W'(shared_decrement)) >
        $signed(ROOM_W'(shared_increment));
    pool_spare_next = $signed(shared_room + ROOM_W'(shared_decrement)) >
        $signed(ROOM_W'(shared_increment) + ROOM_W'(1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partition_used_q <= '0;
      shared_used_q <= '0;
      partition_free_q <= '1;
      partition_spare_q <= '1;
      cap_below_pool_q <= '0;
      pool_free_q <= 1'b1;
      pool_spare_q <= 1'b1;
    end else begin
      for (int unsigned p = 0; p < PARTITION_COUNT; p++) begin
        if (partition_increment[p] != partition_decrement[p]) begin
          partition_used_q[p] <= partition_used_q[p] + HELD_SHARED_W'(partition_increment[p])
              - HELD_SHARED_W'(partition_decrement[p]);
        end
      end
      if (shared_increment != shared_decrement) begin
        shared_used_q <= shared_used_q + HELD_SHARED_W'(shared_increment)
            - HELD_SHARED_W'(shared_decrement);
      end
      partition_free_q <= partition_free_next;
      partition_spare_q <= partition_spare_next;
      pool_free_q <= pool_free_next;
      pool_spare_q <= pool_spare_next;
      for (int unsigned p = 0; p < PARTITION_COUNT; p++) begin
        cap_below_pool_q[p] <= ROOM_W'(reg_ing_cap[p]) < ROOM_W'(SHARED_COUNT);
      end
    end
  end

endmodule
