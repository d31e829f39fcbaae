module mhn_snoop_acks
  import mhn_pkg::*;
  import mhn_snoop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // dispatcher
    input logic accept_valid,
    input logic [TXN_W-1:0] accept_hid,
    input snoop_commit_t commit,

    // rsp in lanes taken this cycle
    input rsp_in_msg_t [1:0] rsp_in_msg,

    // acknowledgment status
    output ack_status_t [TRACKERS-1:0] snp_trk_status,
    output ack_status_t [BI_SLOTS-1:0] snp_bi_status,
    output hid_event_t [1:0] snp_trk_compack,
    output logic [1:0][CLUSTER_W-1:0] snp_trk_compack_src,
    input hid_event_t trk_snp_expect_data,
    input hid_event_t db_snp_dat_in,

    // writeback classification
    input inv_query_t ing_snp_inv_query_i2,
    output logic snp_ing_inv_pending_i2,
    output logic snp_ing_inv_data_i2,
    input inv_query_t ing_snp_forced_wb_i2,

    // trace and ras
    output trace_tap_t [1:0] snp_trc_tap_rsp_in,
    output ras_event_t [RSP_IN_LANES-1:0] snp_reg_ras
);

  ack_entry_t [ACK_ENTRIES-1:0] entry_q;

  ack_index_t accept_index;
  ack_index_t commit_index;
  ack_index_t forced_index;
  ack_index_t expect_index;
  ack_index_t dat_in_index;
  ack_index_t query_index;

  logic [1:0] lane_valid_q;
  rsp_in_op_e [1:0] lane_opcode_q;
  logic [1:0][CLUSTER_W-1:0] lane_src_q;
  logic [1:0][TXN_W-1:0] lane_hid_q;
  ack_index_t [1:0] lane_index;
  ack_entry_t [1:0] lane_entry;
  logic [1:0] lane_is_ack;
  logic [1:0] lane_kind_ok;
  logic [1:0] lane_bit_set;
  logic [1:0] lane_ack;
  logic [1:0] lane_fwd_data;
  logic [1:0] lane_compack;
  logic [1:0] lane_error;

  logic [CLUSTERS-1:0] query_entry_pending;
  ack_kind_e query_entry_kind;
  logic query_commit_hit;
  logic query_cleared;
  logic query_pending;
  logic query_owner_valid;

  ras_event_t [RSP_IN_LANES-1:0] lane_ras;

  // home id decode
  assign accept_index = ack_index(accept_hid);
  assign commit_index = ack_index(commit.hid);
  assign forced_index = ack_index(ing_snp_forced_wb_i2.hid);
  assign expect_index = ack_index(trk_snp_expect_data.hid);
  assign dat_in_index = ack_index(db_snp_dat_in.hid);
  assign query_index  = ack_index(ing_snp_inv_query_i2.hid);

  // rsp in lanes are registered before they touch the table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= {rsp_in_msg[1].valid, rsp_in_msg[0].valid};
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    always_ff @(posedge clk) begin
      if (rsp_in_msg[lane].valid) begin
        lane_opcode_q[lane] <= rsp_in_msg[lane].opcode;
        lane_src_q[lane] <= rsp_in_msg[lane].src;
        lane_hid_q[lane] <= rsp_in_msg[lane].hid;
      end
    end
  end

  // lane checks against the table at the start of the cycle
  // lane 1 is handled as if lane 0 came first, so a second answer for the
  // same bit in one beat finds it already cleared
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_index[lane] = ack_index(lane_hid_q[lane]);
      lane_entry[lane] = entry_q[lane_index[lane].index];
      lane_is_ack[lane] = (lane_opcode_q[lane] == RSPI_INV_ACK) ||
          (lane_opcode_q[lane] == RSPI_FWD_ACK_CLEAN) ||
          (lane_opcode_q[lane] == RSPI_FWD_ACK_DIRTY) || (lane_opcode_q[lane] == RSPI_FWD_ACK_MISS);
      lane_kind_ok[lane] = (lane_opcode_q[lane] == RSPI_INV_ACK) ==
          (lane_entry[lane].kind == ACK_INVALIDATE);
      lane_bit_set[lane] = lane_index[lane].known && lane_entry[lane].pending[lane_src_q[lane]];
    end

    lane_ack[0] = lane_valid_q[0] && lane_is_ack[0] && lane_kind_ok[0] && lane_bit_set[0];
    lane_ack[1] = lane_valid_q[1] && lane_is_ack[1] && lane_kind_ok[1] && lane_bit_set[1] &&
        !(lane_ack[0] && (lane_index[0].index == lane_index[1].index) &&
          (lane_src_q[0] == lane_src_q[1]));

    for (int lane = 0; lane < 2; lane++) begin
      lane_fwd_data[lane] = lane_ack[lane] &&
          (((lane_opcode_q[lane] == RSPI_FWD_ACK_DIRTY) &&
            ((lane_entry[lane].kind == ACK_FWD_SHARED) || (lane_entry[lane].kind == ACK_FWD_HOME))) ||
           ((lane_opcode_q[lane] == RSPI_FWD_ACK_CLEAN) && (lane_entry[lane].kind == ACK_FWD_HOME)));
      lane_compack[lane] = lane_valid_q[lane] && (lane_opcode_q[lane] == RSPI_COMP_ACK) &&
          lane_index[lane].known && (32'(lane_index[lane].index) < TRACKERS);
      lane_error[lane] = lane_valid_q[lane] && !lane_ack[lane] && !lane_compack[lane];
    end
  end

  // acknowledgment table
  for (genvar index = 0; index < ACK_ENTRIES; index++) begin : g_entry
    localparam logic [ACK_INDEX_W-1:0] INDEX = ACK_INDEX_W'(index);

    ack_entry_t base;
    ack_entry_t entry_next;
    logic [CLUSTERS-1:0] clear;
    logic forced_hit;
    logic dat_in_hit;
    logic data_set;
    logic fwd_data_set;

    always_comb begin
      base = entry_q[index];

      // a new request resets the flags until its search has answered
      if (accept_valid && accept_index.known && (accept_index.index == INDEX)) begin
        base = '0;
        base.in_flight = 1'b1;
      end
      if (commit.valid && commit_index.known && (commit_index.index == INDEX)) begin
        base = '0;
        base.pending = commit.pending;
        base.snooped = 1'b1;
        base.data_pending = commit.data_pending;
        base.kind = commit.kind;
        base.owner_valid = commit.owner_valid;
      end

      forced_hit = ing_snp_forced_wb_i2.valid && forced_index.known &&
          (forced_index.index == INDEX);
      dat_in_hit = db_snp_dat_in.valid && dat_in_index.known && (dat_in_index.index == INDEX);

      clear = '0;
      fwd_data_set = 1'b0;
      entry_next = base;
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_ack[lane] && (lane_index[lane].index == INDEX)) begin
          clear[lane_src_q[lane]] = 1'b1;
          if (lane_opcode_q[lane] == RSPI_FWD_ACK_MISS) begin
            entry_next.fwd_miss = 1'b1;
          end
          if (lane_opcode_q[lane] == RSPI_FWD_ACK_DIRTY) begin
            entry_next.fwd_dirty = 1'b1;
          end
          fwd_data_set = fwd_data_set || lane_fwd_data[lane];
        end
      end
      if (forced_hit) begin
        clear[ing_snp_forced_wb_i2.cluster] = 1'b1;
      end
      entry_next.pending = base.pending & ~clear;

      // the home copy of forwarded data may overtake its FwdAck, so a FwdAck
      // expects data only if none has arrived for this snoop
      data_set = (trk_snp_expect_data.valid && expect_index.known &&
                  (expect_index.index == INDEX)) ||
          (forced_hit && base.owner_valid) ||
          (fwd_data_set && !base.data_from_cluster && !dat_in_hit);
      entry_next.data_pending = (base.data_pending && !dat_in_hit) || data_set;
      entry_next.data_from_cluster = base.data_from_cluster || dat_in_hit;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[index] <= '0;
      end else begin
        entry_q[index] <= entry_next;
      end
    end
  end

  // status levels
  for (genvar index = 0; index < ACK_ENTRIES; index++) begin : g_status
    ack_status_t status;

    assign status.snooped = entry_q[index].snooped;
    assign status.acks_done = !entry_q[index].in_flight && (entry_q[index].pending == '0);
    assign status.data_pending = entry_q[index].data_pending;
    assign status.fwd_miss = entry_q[index].fwd_miss;
    assign status.fwd_dirty = entry_q[index].fwd_dirty;
    assign status.data_from_cluster = entry_q[index].data_from_cluster;

    if (index < TRACKERS) begin : g_tracker
      assign snp_trk_status[index] = status;
    end else begin : g_slot
      assign snp_bi_status[index-TRACKERS] = status;
    end
  end

  // compack events
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      snp_trk_compack[lane].valid = lane_compack[lane];
      snp_trk_compack[lane].hid   = lane_hid_q[lane];
      snp_trk_compack_src[lane]   = lane_src_q[lane];
    end
  end

  // writeback classification, with this cycle's clears and commit applied
  assign query_entry_pending = entry_q[query_index.index].pending;
  assign query_entry_kind = entry_q[query_index.index].kind;
  assign query_commit_hit = commit.valid && commit_index.known &&
      (commit_index.index == query_index.index);

  always_comb begin
    query_cleared = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_ack[lane] && (lane_index[lane].index == query_index.index) &&
          (lane_src_q[lane] == ing_snp_inv_query_i2.cluster)) begin
        query_cleared = 1'b1;
      end
    end

    if (query_commit_hit) begin
      query_pending = commit.pending[ing_snp_inv_query_i2.cluster] &&
          (commit.kind == ACK_INVALIDATE);
      query_owner_valid = commit.owner_valid;
    end else begin
      query_pending = query_entry_pending[ing_snp_inv_query_i2.cluster] &&
          (query_entry_kind == ACK_INVALIDATE) && !query_cleared;
      query_owner_valid = entry_q[query_index.index].owner_valid;
    end
  end

  assign snp_ing_inv_pending_i2 = ing_snp_inv_query_i2.valid && query_index.known && query_pending;
  assign snp_ing_inv_data_i2 = snp_ing_inv_pending_i2 && query_owner_valid;

  // rsp in taps, one cycle after the port
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      snp_trc_tap_rsp_in[lane] = '0;
      snp_trc_tap_rsp_in[lane].valid = lane_valid_q[lane];
      snp_trc_tap_rsp_in[lane].msg_type = TRACE_TYPE_RSP_IN + TRACE_TYPE_W'(lane_opcode_q[lane]);
      snp_trc_tap_rsp_in[lane].point = POINT_IN;
      snp_trc_tap_rsp_in[lane].src = AGENT_W'(lane_src_q[lane]);
      snp_trc_tap_rsp_in[lane].dst = AGENT_HOME;
      snp_trc_tap_rsp_in[lane].txn_id = lane_hid_q[lane];
      snp_trc_tap_rsp_in[lane].error = lane_error[lane];
    end
  end

  // protocol errors, lane 0 first
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_ras[lane] = '0;
      lane_ras[lane].valid = lane_error[lane];
      lane_ras[lane].kind = RAS_PROTOCOL;
      lane_ras[lane].info[2:0] = (lane_opcode_q[lane] > RSPI_COMP_ACK) ?
          PROTO_UNKNOWN_OPCODE : PROTO_UNEXPECTED_RSP;
      lane_ras[lane].info[5:4] = PROTO_CHANNEL_RSP_IN;
      lane_ras[lane].info[11:8] = lane_src_q[lane];
      lane_ras[lane].info[15:12] = 4'(lane_opcode_q[lane]);
      lane_ras[lane].info[23:16] = lane_hid_q[lane];
    end
  end

  // each lane has its own event, so both are counted in the cycle they arrive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_reg_ras <= '0;
    end else begin
      snp_reg_ras <= lane_ras;
    end
  end

endmodule
