`ifndef SYNTHESIS

module mhn_sf_pipeline_chk
  import mhn_pkg::*;
  import mhn_sf_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // the ports mirror the unit and not every bit is checked
    input logic clk,
    input logic rst_n,

    // unit ports
    input logic trk_sf_lookup_valid,
    input lookup_req_t trk_sf_lookup,
    input logic sf_trk_lookup_ready,
    input lookup_result_t sf_trk_result,
    input logic sf_init_done,
    input evict_t sf_bi_evict,
    input logic [BI_SLOTS-1:0] bi_sf_slot_valid,
    input logic [BI_SLOTS-1:0][LINE_ADDR_W-1:0] bi_sf_slot_line,
    input logic bi_sf_free_valid,
    input logic [BI_SLOT_W-1:0] bi_sf_free_slot,
    input line_req_t trc_sf_debug_req,
    input sf_debug_rsp_t sf_trc_debug_rsp,
    input ras_event_t sf_reg_ras,

    // internal state
    input logic s0_lookup_issue,
    input logic s0_debug_issue,
    input logic [SF_BANKS-1:0] bank_read_s0,
    input logic write_valid,
    input logic [SF_BANK_W-1:0] write_bank,
    input sf_row_t write_row,
    input logic wq_push,
    input logic [SF_WQ_COUNT_W-1:0] wq_count,
    input logic [SF_WQ_DEPTH-1:0] wq_valid,
    input logic [SF_WQ_DEPTH-1:0][SF_SET_W-1:0] wq_set,
    input logic [SF_WQ_DEPTH-1:0] wq_push_pick,
    input logic s3_error_q,
    input logic ras_push_ready,
    input logic [SF_WAYS-1:0] s2_way_hit,
    input sf_op_t s2_op_q,
    input sf_op_t s3_op_q,
    input lookup_outcome_e s3_outcome_q,
    input sf_row_errors_t s3_errors_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // the checks wait for a first reset, because state before it is random.
  // the unit's flops see rst_n as an asynchronous reset, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // lookup port
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    trk_sf_lookup_valid && !sf_trk_lookup_ready |=> trk_sf_lookup_valid && $stable(
      trk_sf_lookup
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !sf_init_done |-> !sf_trk_lookup_ready);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sf_init_done |=> sf_init_done);

  // every lookup answers from S3, three cycles after S0
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s0_lookup_issue |-> ##3 sf_trk_result.valid && (sf_trk_result.hid == $past(
      trk_sf_lookup.hid, 3
  )));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s0_debug_issue |-> ##3 sf_trc_debug_rsp.valid && !sf_trk_result.valid);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sf_trk_result.valid |-> s3_op_q.valid && !s3_op_q.debug);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(s0_lookup_issue && s0_debug_issue));

  // banks are single-port
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_valid |-> !bank_read_s0[write_bank]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(bank_read_s0));

  // write queue never overflows and holds a set once
  logic wq_duplicate;

  always_comb begin
    wq_duplicate = 1'b0;
    for (int unsigned first = 0; first < SF_WQ_DEPTH; first++) begin
      for (int unsigned second = first + 1; second < SF_WQ_DEPTH; second++) begin
        if (wq_valid[first] && wq_valid[second] && (wq_set[first] == wq_set[second])) begin
          wq_duplicate = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wq_push |-> $onehot(
      wq_push_pick
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !wq_duplicate);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(wq_count) <= SF_WQ_DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !sf_init_done |-> (wq_valid == '0));

  // the init walk writes empty rows
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !sf_init_done |-> (write_row == '0));

  // error records never overflow their queue
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s3_error_q |-> ras_push_ready);

  // one tag per set
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s2_op_q.valid |-> $onehot0(
      s2_way_hit
  ));

  // evictions only into the offered free slot
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sf_bi_evict.valid |-> bi_sf_free_valid && (sf_bi_evict.slot == bi_sf_free_slot) &&
      !bi_sf_slot_valid[sf_bi_evict.slot]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sf_bi_evict.valid |-> (sf_bi_evict.state == DIR_S) || (sf_bi_evict.state == DIR_E));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sf_bi_evict.valid |-> s2_op_q.valid && !s2_op_q.debug);

  // a result with a snoop never targets its requester, except to take the line away
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sf_trk_result.valid && (sf_trk_result.outcome == LOOKUP_DONE) &&
      sf_trk_result.decision.snoop_valid && (s3_op_q.req.requester < REQUESTER_W'(CLUSTERS)) &&
      (s3_op_q.req.opcode != REQ_ATOMIC) |->
      !sf_trk_result.decision.snoop_targets[s3_op_q.req.requester[CLUSTER_W-1:0]]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sf_trk_result.valid && sf_trk_result.decision.snoop_valid |->
      (sf_trk_result.decision.snoop_targets != '0));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sf_trk_result.valid |-> sf_trk_result.outcome != 2'd3);

  // ras events carry a filter kind
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sf_reg_ras.valid |-> (sf_reg_ras.kind == RAS_SF_CORRECTED) ||
      (sf_reg_ras.kind == RAS_SF_UNCORRECTED));

  // cover points
  /* verilator lint_off UNUSEDSIGNAL */
  lookup_req_t cover_request;
  dir_decision_t cover_decision;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cover_done;
  logic [CLUSTERS-1:0] cover_requester_bit;
  logic cover_io;
  logic cover_i;
  logic cover_s;
  logic cover_e_own;
  logic cover_e_other;
  logic cover_s_others;
  logic cover_s_has_requester;
  logic [SF_BANK_W-1:0] cover_error_bank;

  assign cover_request = s3_op_q.req;
  assign cover_decision = sf_trk_result.decision;
  assign cover_done = sf_trk_result.valid && (sf_trk_result.outcome == LOOKUP_DONE);
  assign cover_io = cover_request.requester >= REQUESTER_W'(CLUSTERS);
  assign cover_requester_bit = cover_io ? '0 : CLUSTERS'(1) << cover_request.requester[CLUSTER_W-1:0];
  assign cover_i = cover_decision.state_before == DIR_I;
  assign cover_s = cover_decision.state_before == DIR_S;
  assign cover_e_own = (cover_decision.state_before == DIR_E)
      && (cover_decision.presence_before == cover_requester_bit);
  assign cover_e_other = (cover_decision.state_before == DIR_E) && !cover_e_own;
  assign cover_s_others = cover_s && ((cover_decision.presence_before & ~cover_requester_bit) != '0);
  assign cover_s_has_requester = cover_s && ((cover_decision.presence_before & cover_requester_bit) != '0);
  assign cover_error_bank = set_bank(line_set(s3_op_q.req.line_addr));

  // decision table, one point per row
  c_decide_read_shared_i :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_READ_SHARED && cover_i);
  c_decide_read_shared_e_own :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_READ_SHARED && cover_e_own);
  c_decide_read_shared_s_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_READ_SHARED && cover_s && !cover_s_others);
  c_decide_read_shared_s_others :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_READ_SHARED && cover_s_others);
  c_decide_read_shared_e_other :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_READ_SHARED && cover_e_other);
  c_decide_read_exclusive_i :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_READ_EXCLUSIVE && cover_i);
  c_decide_read_exclusive_e_own :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_READ_EXCLUSIVE && cover_e_own);
  c_decide_read_exclusive_s :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_READ_EXCLUSIVE && cover_s);
  c_decide_read_exclusive_e_other :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_READ_EXCLUSIVE && cover_e_other);
  c_decide_upgrade_s :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_UPGRADE && cover_s_has_requester);
  c_decide_upgrade_e_own :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_UPGRADE && cover_e_own);
  c_decide_upgrade_nack :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_UPGRADE && cover_decision.grant == GRANT_NACK);
  c_decide_write_back_e_own :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_WRITE_BACK && cover_e_own);
  c_decide_write_back_other :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_WRITE_BACK && !cover_e_own);
  c_decide_clean_evict :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_CLEAN_EVICT);
  c_decide_atomic_i :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_ATOMIC && cover_i);
  c_decide_atomic_s :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_ATOMIC && cover_s);
  c_decide_atomic_e :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_ATOMIC && (cover_decision.state_before == DIR_E));
  c_decide_read_once_i_s :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_READ_ONCE && (cover_i || cover_s));
  c_decide_read_once_e :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_READ_ONCE && (cover_decision.state_before == DIR_E));
  c_decide_write_unique_i_s :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_WRITE_UNIQUE && (cover_i || cover_s));
  c_decide_write_unique_e :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_done && cover_request.opcode == REQ_WRITE_UNIQUE && (cover_decision.state_before == DIR_E));

  // lookup outcomes
  c_lookup_behind_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    sf_trk_result.valid && sf_trk_result.outcome == LOOKUP_BEHIND_SLOT);
  c_lookup_replay_no_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    sf_trk_result.valid && sf_trk_result.outcome == LOOKUP_REPLAY_NO_SLOT);
  c_filter_eviction :
  cover property (@(posedge clk) disable iff (!rst_n) sf_bi_evict.valid);

  // secded, per bank
  c_secded_corrected_bank0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    s3_error_q && (cover_error_bank == SF_BANK_W'(0)) && (s3_errors_q.corrected != '0));
  c_secded_uncorrectable_bank0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    s3_error_q && (cover_error_bank == SF_BANK_W'(0)) && (s3_errors_q.uncorrected != '0));
  c_secded_corrected_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    s3_error_q && (cover_error_bank == SF_BANK_W'(1)) && (s3_errors_q.corrected != '0));
  c_secded_uncorrectable_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    s3_error_q && (cover_error_bank == SF_BANK_W'(1)) && (s3_errors_q.uncorrected != '0));
  c_secded_corrected_bank2 :
  cover property (@(posedge clk) disable iff (!rst_n)
    s3_error_q && (cover_error_bank == SF_BANK_W'(2)) && (s3_errors_q.corrected != '0));
  c_secded_uncorrectable_bank2 :
  cover property (@(posedge clk) disable iff (!rst_n)
    s3_error_q && (cover_error_bank == SF_BANK_W'(2)) && (s3_errors_q.uncorrected != '0));
  c_secded_corrected_bank3 :
  cover property (@(posedge clk) disable iff (!rst_n)
    s3_error_q && (cover_error_bank == SF_BANK_W'(3)) && (s3_errors_q.corrected != '0));
  c_secded_uncorrectable_bank3 :
  cover property (@(posedge clk) disable iff (!rst_n)
    s3_error_q && (cover_error_bank == SF_BANK_W'(3)) && (s3_errors_q.uncorrected != '0));

endmodule

bind mhn_sf_pipeline mhn_sf_pipeline_chk u_sf_pipeline_chk (
    .clk(clk),
    .rst_n(rst_n),
    .trk_sf_lookup_valid(trk_sf_lookup_valid),
    .trk_sf_lookup(trk_sf_lookup),
    .sf_trk_lookup_ready(sf_trk_lookup_ready),
    .sf_trk_result(sf_trk_result),
    .sf_init_done(sf_init_done),
    .sf_bi_evict(sf_bi_evict),
    .bi_sf_slot_valid(bi_sf_slot_valid),
    .bi_sf_slot_line(bi_sf_slot_line),
    .bi_sf_free_valid(bi_sf_free_valid),
    .bi_sf_free_slot(bi_sf_free_slot),
    .trc_sf_debug_req(trc_sf_debug_req),
    .sf_trc_debug_rsp(sf_trc_debug_rsp),
    .sf_reg_ras(sf_reg_ras),
    .s0_lookup_issue(u_read.s0_lookup_issue),
    .s0_debug_issue(u_read.s0_debug_issue),
    .bank_read_s0(u_read.bank_read_s0),
    .write_valid(u_read.write_valid),
    .write_bank(u_read.write_bank),
    .write_row(u_read.write_row),
    .wq_push(u_read.u_write_queue.push),
    .wq_count(u_read.wq_count),
    .wq_valid(u_read.u_write_queue.valid_q),
    .wq_set(u_read.u_write_queue.set_q),
    .wq_push_pick(u_read.u_write_queue.push_pick),
    .s3_error_q(u_write.s3_error_q),
    .ras_push_ready(u_write.ras_push_ready),
    .s2_way_hit(u_write.u_update.way_hit),
    .s2_op_q(s2_op_q),
    .s3_op_q(s3_op_q),
    .s3_outcome_q(u_write.s3_outcome_q),
    .s3_errors_q(u_write.s3_errors_q)
);

`endif
