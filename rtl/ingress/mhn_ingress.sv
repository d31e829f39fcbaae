module mhn_ingress
  import mhn_pkg::*;
  import mhn_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // req port
    input logic req_valid,
    output logic req_ready,
    input req_msg_t req_msg,

    // i/o line requests
    input logic io_ing_req_valid,
    input io_req_t io_ing_req,
    output logic ing_io_req_ready,
    output io_admit_t ing_io_admit,
    output logic ing_io_credit,

    // configuration
    input logic sf_init_done,
    input admit_cfg_t reg_ing_cfg,

    // tracker table
    output cam_search_t ing_trk_search_i1,
    /* verilator lint_off UNUSEDSIGNAL */
    // the chain tail is used by the tracker table alone
    input cam_result_t trk_ing_cam_i2,
    /* verilator lint_on UNUSEDSIGNAL */
    output alloc_req_t ing_trk_alloc_i2,
    input tracker_free_t trk_ing_free,

    // writeback classification
    output inv_query_t ing_snp_inv_query_i2,
    input logic snp_ing_inv_pending_i2,
    input logic snp_ing_inv_data_i2,
    output inv_query_t ing_snp_forced_wb_i2,

    // rsp out
    input logic trk_ing_rsp_valid,
    input rsp_out_msg_t trk_ing_rsp,
    output logic ing_trk_rsp_ready,
    output logic ing_trk_rsp_left,
    output logic rsp_out_valid,
    input logic rsp_out_ready,
    output rsp_out_msg_t rsp_out_msg,

    // trace and ras
    output trace_tap_t ing_trc_tap_req,
    output trace_req_error_t ing_trc_req_error,
    output trace_tap_t ing_trc_tap_rsp_out,
    output trace_query_t ing_trc_query_rsp_out,
    output ras_event_t ing_reg_ras
);

  // configuration registered at entry
  ingress_cfg_t cfg_next;
  ingress_cfg_t cfg_q;

  // pipeline registers
  logic i0_valid_q;
  ingress_msg_t i0_msg_q;
  logic i1_valid_q;
  ingress_msg_t i1_msg_q;
  msg_class_t i1_class_q;
  logic i2_valid_q;
  ingress_msg_t i2_msg_q;
  msg_class_t i2_class_q;

  // i0 entry
  logic io_turn_q;
  logic req_fire;
  logic req_request;
  logic io_fire;
  logic queues_ready;
  logic [STAGE_COUNT_W-1:0] req_in_flight;
  logic [STAGE_COUNT_W-1:0] write_backs_in_flight;
  logic [RETRY_COUNT_W-1:0] rsp_retry_count;
  logic [FORCED_COUNT_W-1:0] rsp_forced_count;
  ingress_msg_t entry_msg;
  msg_class_t i0_class;

  // i2 decision
  logic [PARTITION_W-1:0] partition_i2;
  logic pool_reserved_free_i2;
  logic pool_shared_free_i2;
  logic pool_holdoff_i2;
  logic pool_has_credit_i2;
  logic pool_first_wait_i2;
  logic pool_shared_spare_i2;
  logic [REQUESTERS-1:0] vt_ahead;
  logic unknown_i2;
  logic credit_error_i2;
  logic usable_i2;
  logic request_i2;
  logic query_i2;
  logic forced_i2;
  logic uncredited_i2;
  logic admissible_i2;
  logic take_reserved_i2;
  logic shared_open_i2;
  logic take_shared_i2;
  logic credited_take_i2;
  logic refuse_i2;
  logic allocate_i2;
  logic return_credit_i2;
  logic duplicate_i2;
  admit_event_t admit_i2;
  requester_event_t acceptance_i2;
  requester_event_t entry_i0;
  requester_event_t new_wait_i2;
  retry_entry_t retry_entry_i2;
  forced_entry_t forced_entry_i2;

  // credits
  requester_event_t arb_choice;
  requester_event_t pool_grant;
  logic pool_grant_rewait;
  logic [REQUESTERS-1:0] pool_waiting;
  logic [REQUESTERS-1:0] pool_unanswered;
  logic [REQUESTERS-1:0] pool_available;
  logic [REQUESTERS-1:0] pool_cap_held;
  requester_event_t rsp_retry_left;
  logic [CLUSTERS-1:0] rsp_grant_unsent;
  logic [REQUESTERS-1:0] grant_unsent;
  logic io_credit_q;

  // ras
  logic [PROTO_INFO_W-1:0] proto_info_i2;
  proto_error_e proto_kind_i2;
  ras_event_t ras_q;

  // the admission registers are taken in through one flop stage, so a write
  // reaches admission one cycle after the register changes. the burst
  // allowance has its own stage in the virtual time threshold.
  assign cfg_next.partition = reg_ing_cfg.partition;
  assign cfg_next.qos_class = reg_ing_cfg.qos_class;
  assign cfg_next.weight = reg_ing_cfg.weight;
  assign cfg_next.cap = reg_ing_cfg.cap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= INGRESS_CFG_RESET;
    end else begin
      cfg_q <= cfg_next;
    end
  end

  // messages that may still need a queue entry
  always_comb begin
    req_in_flight = '0;
    write_backs_in_flight = '0;
    if (i0_valid_q && !i0_msg_q.from_io) req_in_flight += 1'b1;
    if (i1_valid_q && !i1_msg_q.from_io) req_in_flight += 1'b1;
    if (i2_valid_q && !i2_msg_q.from_io) req_in_flight += 1'b1;
    if (i0_valid_q && i0_msg_q.opcode == REQ_WRITE_BACK) write_backs_in_flight += 1'b1;
    if (i1_valid_q && i1_class_q.write_back) write_backs_in_flight += 1'b1;
    if (i2_valid_q && i2_class_q.write_back) write_backs_in_flight += 1'b1;
  end

  // every REQ message still in i0 to i2 may need a Retry or a forced pull,
  // so the queues keep a slot for each of them and for the next one
  assign queues_ready = RETRY_COUNT_W'(rsp_retry_count) + RETRY_COUNT_W'(req_in_flight)
      < RETRY_COUNT_W'(RETRY_QUEUE_DEPTH)
      && FORCED_COUNT_W'(rsp_forced_count) + FORCED_COUNT_W'(write_backs_in_flight)
      < FORCED_COUNT_W'(FORCED_QUEUE_DEPTH);

  // REQ has the port unless an i/o request waited behind it in the last cycle
  assign req_ready = sf_init_done && queues_ready && !io_turn_q;
  assign ing_io_req_ready = sf_init_done && (io_turn_q || !(req_valid && req_ready));
  assign req_fire = req_valid && req_ready;
  assign io_fire = io_ing_req_valid && ing_io_req_ready;

  always_comb begin
    entry_msg = '0;
    if (req_fire) begin
      entry_msg.opcode = req_msg.opcode;
      entry_msg.requester = req_msg.requester;
      entry_msg.txn_id = req_msg.txn_id;
      entry_msg.addr = req_msg.addr;
      entry_msg.credited = req_msg.credited;
      entry_msg.amo_op = req_msg.amo_op;
      entry_msg.amo_size = req_msg.amo_size;
      entry_msg.operand = req_msg.operand;
    end else begin
      entry_msg.from_io = 1'b1;
      entry_msg.opcode = io_ing_req.opcode;
      entry_msg.requester = REQUESTER_W'(IO_REQUESTER);
      entry_msg.txn_id = io_ing_req.axi_id;
      entry_msg.addr = {io_ing_req.line_addr, LINE_OFFSET_W'(0)};
      entry_msg.credited = io_ing_req.credited;
      entry_msg.io_tag = io_ing_req.io_tag;
      entry_msg.db_line = io_ing_req.db_line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_turn_q  <= 1'b0;
      i0_valid_q <= 1'b0;
      i1_valid_q <= 1'b0;
      i2_valid_q <= 1'b0;
    end else begin
      io_turn_q  <= io_ing_req_valid && !io_fire && req_fire;
      i0_valid_q <= req_fire || io_fire;
      i1_valid_q <= i0_valid_q;
      i2_valid_q <= i1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire || io_fire) begin
      i0_msg_q <= entry_msg;
    end
    if (i0_valid_q) begin
      i1_msg_q   <= i0_msg_q;
      i1_class_q <= i0_class;
    end
    if (i1_valid_q) begin
      i2_msg_q   <= i1_msg_q;
      i2_class_q <= i1_class_q;
    end
  end

  // a request makes its requester active for virtual time, whatever its
  // outcome. a CreditReturn or an unknown opcode does not, so a requester
  // whose messages are all dropped holds back no one.
  assign req_request = req_msg.opcode inside {REQ_READ_SHARED, REQ_READ_EXCLUSIVE, REQ_UPGRADE,
                                              REQ_WRITE_BACK, REQ_CLEAN_EVICT}
      || (req_msg.opcode == REQ_ATOMIC && req_msg.amo_op <= AMO_CAS);
  assign entry_i0.valid = (req_fire && req_request) || io_fire;
  assign entry_i0.requester = entry_msg.requester;

  // i0 decode
  always_comb begin
    i0_class = '0;
    if (i0_msg_q.from_io) begin
      i0_class.known = i0_msg_q.opcode inside {REQ_READ_ONCE, REQ_WRITE_UNIQUE};
    end else begin
      i0_class.known = i0_msg_q.opcode inside {REQ_READ_SHARED, REQ_READ_EXCLUSIVE, REQ_UPGRADE,
                                               REQ_WRITE_BACK, REQ_CLEAN_EVICT, REQ_CREDIT_RETURN}
          || (i0_msg_q.opcode == REQ_ATOMIC && i0_msg_q.amo_op <= AMO_CAS);
    end
    i0_class.write_back = !i0_msg_q.from_io && i0_msg_q.opcode == REQ_WRITE_BACK;
    i0_class.credit_return = !i0_msg_q.from_io && i0_msg_q.opcode == REQ_CREDIT_RETURN;
  end

  // i1 hazard search
  assign ing_trk_search_i1.valid = i1_valid_q && i1_class_q.known && !i1_class_q.credit_return;
  assign ing_trk_search_i1.line_addr = i1_msg_q.addr[ADDR_W-1:LINE_OFFSET_W];
  assign ing_trk_search_i1.requester = i1_msg_q.requester;
  assign ing_trk_search_i1.opcode = i1_msg_q.opcode;

  // i2 configuration of the requester
  assign partition_i2 = cfg_q.partition[i2_msg_q.requester];

  // i2 message class
  assign unknown_i2 = i2_valid_q && !i2_class_q.known;
  assign credit_error_i2 = i2_valid_q && i2_class_q.known
      && (i2_msg_q.credited ? !pool_has_credit_i2 : i2_class_q.credit_return);
  assign usable_i2 = i2_valid_q && i2_class_q.known && !credit_error_i2;
  assign request_i2 = usable_i2 && !i2_class_q.credit_return;

  // writeback against an outstanding invalidate
  assign query_i2 = usable_i2 && i2_class_q.write_back && trk_ing_cam_i2.hit;
  assign forced_i2 = query_i2 && snp_ing_inv_pending_i2;

  assign ing_snp_inv_query_i2.valid = query_i2;
  assign ing_snp_inv_query_i2.hid = trk_ing_cam_i2.head_hid;
  assign ing_snp_inv_query_i2.cluster = i2_msg_q.requester[CLUSTER_W-1:0];

  always_comb begin
    ing_snp_forced_wb_i2 = ing_snp_inv_query_i2;
    ing_snp_forced_wb_i2.valid = forced_i2;
  end

  // admission of an uncredited request
  assign uncredited_i2 = request_i2 && !i2_msg_q.credited && !forced_i2;
  assign admissible_i2 = !pool_holdoff_i2 && !vt_ahead[i2_msg_q.requester]
      && trk_ing_cam_i2.free_valid;
  assign take_reserved_i2 = uncredited_i2 && admissible_i2 && pool_reserved_free_i2;
  // a cluster leaves the last shared tracker to the grant of the cycle. the
  // i/o port would be granted ahead of any cluster, so it takes it.
  assign shared_open_i2 = uncredited_i2 && admissible_i2 && !pool_reserved_free_i2
      && pool_shared_free_i2;
  assign take_shared_i2 = shared_open_i2 && (i2_msg_q.from_io || pool_shared_spare_i2);
  assign refuse_i2 = uncredited_i2 && !take_reserved_i2 && !take_shared_i2;
  assign credited_take_i2 = request_i2 && i2_msg_q.credited && !forced_i2;
  assign allocate_i2 = take_reserved_i2 || take_shared_i2 || credited_take_i2;

  // a credit is given back by CreditReturn, a forced writeback or a dropped opcode
  assign return_credit_i2 = i2_valid_q && i2_msg_q.credited && pool_has_credit_i2
      && (!i2_class_q.known || i2_class_q.credit_return || forced_i2);

  assign duplicate_i2 = request_i2 && !i2_msg_q.from_io && !forced_i2 && trk_ing_cam_i2.duplicate;

  assign admit_i2.valid = i2_valid_q;
  assign admit_i2.requester = i2_msg_q.requester;
  assign admit_i2.partition = partition_i2;
  assign admit_i2.take_reserved = take_reserved_i2;
  assign admit_i2.take_shared = take_shared_i2;
  assign admit_i2.io_shared = shared_open_i2 && i2_msg_q.from_io;
  assign admit_i2.spend_credit = credited_take_i2;
  assign admit_i2.return_credit = return_credit_i2;
  assign admit_i2.refuse = refuse_i2;

  assign acceptance_i2.valid = allocate_i2;
  assign acceptance_i2.requester = i2_msg_q.requester;

  assign new_wait_i2.valid = refuse_i2 && pool_first_wait_i2;
  assign new_wait_i2.requester = i2_msg_q.requester;

  // allocation
  always_comb begin
    ing_trk_alloc_i2 = '0;
    ing_trk_alloc_i2.valid = allocate_i2;
    ing_trk_alloc_i2.opcode = i2_msg_q.opcode;
    ing_trk_alloc_i2.requester = i2_msg_q.requester;
    ing_trk_alloc_i2.partition = partition_i2;
    ing_trk_alloc_i2.txn_id = i2_msg_q.txn_id;
    ing_trk_alloc_i2.addr = i2_msg_q.addr;
    ing_trk_alloc_i2.amo_op = i2_msg_q.amo_op;
    ing_trk_alloc_i2.amo_size = i2_msg_q.amo_size;
    ing_trk_alloc_i2.operand = i2_msg_q.operand;
    ing_trk_alloc_i2.io_tag = i2_msg_q.io_tag;
    ing_trk_alloc_i2.db_valid = i2_msg_q.from_io;
    ing_trk_alloc_i2.db_line = i2_msg_q.db_line;
  end

  assign ing_io_admit.valid = i2_msg_q.from_io && (allocate_i2 || refuse_i2);
  assign ing_io_admit.accepted = allocate_i2;
  assign ing_io_admit.io_tag = i2_msg_q.io_tag;

  // responses made in i2
  assign retry_entry_i2.dst = i2_msg_q.requester[CLUSTER_W-1:0];
  assign retry_entry_i2.txn_id = i2_msg_q.txn_id;
  assign retry_entry_i2.line_addr = i2_msg_q.addr[ADDR_W-1:LINE_OFFSET_W];

  assign forced_entry_i2.dst = i2_msg_q.requester[CLUSTER_W-1:0];
  assign forced_entry_i2.txn_id = i2_msg_q.txn_id;
  assign forced_entry_i2.hid = snp_ing_inv_data_i2 ? trk_ing_cam_i2.head_hid : HID_DISCARD;
  assign forced_entry_i2.inv_hid = trk_ing_cam_i2.head_hid;
  assign forced_entry_i2.line_addr = i2_msg_q.addr[ADDR_W-1:LINE_OFFSET_W];

  // admission state
  mhn_ingress_pool u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_partition(cfg_q.partition),
      .cfg_cap(cfg_q.cap),
      .reg_ing_cap(reg_ing_cfg.cap),
      .pool_requester_i2(i2_msg_q.requester),
      .pool_partition_i2(partition_i2),
      .pool_reserved_free_i2(pool_reserved_free_i2),
      .pool_shared_free_i2(pool_shared_free_i2),
      .pool_holdoff_i2(pool_holdoff_i2),
      .pool_has_credit_i2(pool_has_credit_i2),
      .pool_first_wait_i2(pool_first_wait_i2),
      .pool_shared_spare_i2(pool_shared_spare_i2),
      .admit_i2(admit_i2),
      .pool_alloc_index_i2(trk_ing_cam_i2.free_index),
      .arb_choice(arb_choice),
      .pool_grant(pool_grant),
      .pool_grant_rewait(pool_grant_rewait),
      .pool_waiting(pool_waiting),
      .pool_unanswered(pool_unanswered),
      .pool_available(pool_available),
      .pool_cap_held(pool_cap_held),
      .trk_ing_free(trk_ing_free),
      .rsp_retry_left(rsp_retry_left)
  );

  mhn_ingress_vtime u_vtime (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ing_allowance(reg_ing_cfg.allowance),
      .reg_ing_class(cfg_q.qos_class),
      .reg_ing_weight(cfg_q.weight),
      .ing_vt_entry_i0(entry_i0),
      .pool_unanswered(pool_unanswered),
      .grant_unsent(grant_unsent),
      .pool_cap_held(pool_cap_held),
      .acceptance_i2(acceptance_i2),
      .vt_ahead(vt_ahead)
  );

  mhn_ingress_credit_arb u_credit_arb (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ing_class(cfg_q.qos_class),
      .reg_ing_weight(cfg_q.weight),
      .req_valid(req_valid),
      .pool_waiting(pool_waiting),
      .pool_available(pool_available),
      .vt_ahead(vt_ahead),
      .arb_choice(arb_choice),
      .pool_grant(pool_grant),
      .pool_grant_rewait(pool_grant_rewait),
      .ing_new_wait_i2(new_wait_i2)
  );

  mhn_ingress_rsp u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ing_partition(reg_ing_cfg.partition),
      .ing_retry_push_i2(refuse_i2 && !i2_msg_q.from_io),
      .ing_retry_entry_i2(retry_entry_i2),
      .rsp_retry_count(rsp_retry_count),
      .ing_forced_push_i2(forced_i2),
      .ing_forced_entry_i2(forced_entry_i2),
      .rsp_forced_count(rsp_forced_count),
      .pool_grant(pool_grant),
      .trk_ing_rsp_valid(trk_ing_rsp_valid),
      .trk_ing_rsp(trk_ing_rsp),
      .ing_trk_rsp_ready(ing_trk_rsp_ready),
      .ing_trk_rsp_left(ing_trk_rsp_left),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_ready(rsp_out_ready),
      .rsp_out_msg(rsp_out_msg),
      .rsp_retry_left(rsp_retry_left),
      .rsp_grant_unsent(rsp_grant_unsent),
      .ing_trc_tap_rsp_out(ing_trc_tap_rsp_out),
      .ing_trc_query_rsp_out(ing_trc_query_rsp_out)
  );

  // the i/o credit is registered because the grant is decided late in the cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_credit_q <= 1'b0;
    end else begin
      io_credit_q <= pool_grant.valid && pool_grant.requester == REQUESTER_W'(IO_REQUESTER);
    end
  end

  assign ing_io_credit = io_credit_q;

  // a granted requester stays active until its credit has been sent
  assign grant_unsent  = {io_credit_q, rsp_grant_unsent};

  // REQ tap, registered at the handshake
  // the record carries the partition register of the handshake cycle, as the
  // trace's other taps do, rather than the copy that admission uses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_trc_tap_req <= '0;
    end else begin
      ing_trc_tap_req.valid <= req_fire;
      if (req_fire) begin
        ing_trc_tap_req.line_addr <= req_msg.addr[ADDR_W-1:LINE_OFFSET_W];
        ing_trc_tap_req.msg_type <= TRACE_TYPE_W'(req_msg.opcode);
        ing_trc_tap_req.point <= POINT_IN;
        ing_trc_tap_req.src <= AGENT_W'(req_msg.requester);
        ing_trc_tap_req.dst <= AGENT_HOME;
        ing_trc_tap_req.txn_id <= req_msg.txn_id;
        ing_trc_tap_req.partition <= reg_ing_cfg.partition[req_msg.requester];
        ing_trc_tap_req.hash <= (req_msg.opcode == REQ_ATOMIC) ? line_hash(
            DATA_W'(req_msg.operand)
        ) : '0;
        ing_trc_tap_req.hid <= HID_DISCARD;
        ing_trc_tap_req.error <= 1'b0;
        ing_trc_tap_req.state_before <= DIR_I;
        ing_trc_tap_req.state_after <= DIR_I;
        ing_trc_tap_req.targets <= '0;
      end
    end
  end

  // the record's error flag follows from i2, and the trace puts it into the
  // record, which is already staged by then
  logic req_error_i2;
  logic ras_valid_i2;

  assign req_error_i2 = unknown_i2 || credit_error_i2 || duplicate_i2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_trc_req_error <= '0;
    end else begin
      ing_trc_req_error.valid <= i2_valid_q && !i2_msg_q.from_io;
      ing_trc_req_error.error <= req_error_i2;
    end
  end

  // protocol errors
  always_comb begin
    if (unknown_i2) begin
      proto_kind_i2 = PROTO_UNKNOWN_OPCODE;
    end else if (credit_error_i2) begin
      proto_kind_i2 = PROTO_NO_CREDIT;
    end else begin
      proto_kind_i2 = PROTO_DUPLICATE;
    end
  end

  assign proto_info_i2 = {
    i2_msg_q.txn_id,
    i2_msg_q.opcode,
    i2_msg_q.requester[CLUSTER_W-1:0],
    2'b00,
    PROTO_CHANNEL_REQ,
    1'b0,
    proto_kind_i2
  };

  assign ras_valid_i2 = i2_valid_q && !i2_msg_q.from_io && req_error_i2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_q <= '0;
    end else begin
      ras_q.valid <= ras_valid_i2;
      if (ras_valid_i2) begin
        ras_q.kind <= RAS_PROTOCOL;
        ras_q.line_addr <= i2_msg_q.addr[ADDR_W-1:LINE_OFFSET_W];
        ras_q.info <= RAS_INFO_W'(proto_info_i2);
      end
    end
  end

  assign ing_reg_ras = ras_q;

endmodule
