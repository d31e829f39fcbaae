module mhn_trk_progress
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ingress
    input alloc_req_t ing_trk_alloc_i2,
    output tracker_free_t trk_ing_free,

    // filter pipeline
    /* verilator lint_off UNUSEDSIGNAL */
    // shared buses: the trackers keep the fields they need
    input lookup_result_t sf_trk_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // back-invalidation slots
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_create_t bi_trk_slot_create,
    /* verilator lint_on UNUSEDSIGNAL */
    input slot_event_t  bi_trk_slot_done,

    // snoop dispatcher
    output logic trk_snp_req_valid,
    output snoop_req_t trk_snp_req,
    input logic snp_trk_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wb_pull_search_t snp_trk_pull,
    /* verilator lint_on UNUSEDSIGNAL */
    input ack_status_t [TRACKERS-1:0] snp_trk_status,
    input hid_event_t [1:0] snp_trk_compack,
    input logic [1:0][CLUSTER_W-1:0] snp_trk_compack_src,
    output hid_event_t trk_snp_expect_data,

    // data buffer
    output db_alloc_req_t trk_db_alloc,
    input logic db_trk_alloc_ready,
    input logic [DB_LINE_W-1:0] db_trk_alloc_line,
    output db_release_t trk_db_release,
    output logic trk_db_datout_valid,
    output dat_out_cmd_t trk_db_datout,
    input logic db_trk_datout_ready,
    input hid_event_t db_trk_sent,
    input db_fill_t db_trk_fill,

    // memory master
    output logic trk_mem_rd_valid,
    output mem_read_req_t trk_mem_rd,
    input logic mem_trk_rd_ready,
    output logic trk_mem_wr_valid,
    output mem_write_req_t trk_mem_wr,
    input logic mem_trk_wr_ready,
    input hid_event_t mem_wr_handed,

    // atomics
    output logic trk_alu_req_valid,
    output alu_req_t trk_alu_req,
    input logic alu_trk_req_ready,
    input alu_done_t alu_trk_done,

    // i/o completions
    output io_done_t trk_io_done,

    // rsp out
    output logic trk_ing_rsp_valid,
    output rsp_out_msg_t trk_ing_rsp,
    input logic ing_trk_rsp_ready,
    input logic ing_trk_rsp_left,

    // ras
    output ras_event_t [RSP_IN_LANES-1:0] trk_reg_ras,

    // chain and lookup events from the search
    input logic [TRACKER_W-1:0] alloc_index,
    input logic alloc_linked,
    input logic alloc_pulled,
    input logic [TRACKERS-1:0] head,
    input logic [TRACKERS-1:0] head_next,
    input logic release_valid,
    input logic [ENTRY_W-1:0] release_entry,
    input logic demote_valid,
    input logic [ENTRY_W-1:0] demote_entry,
    input logic [TRACKERS-1:0] pull_mark,
    input hid_event_t owner_pulled,
    input logic [TRACKERS-1:0] issue,
    input logic [TRACKERS-1:0] wake_grant,

    // tracker state
    output chain_view_t [TRACKERS-1:0] chain_view,
    output logic remove_valid,
    output logic [ENTRY_W-1:0] remove_entry
);

  localparam logic [1:0] PROTO_CHANNEL_RSP_IN = 2'd1;

  function automatic logic [TRACKERS-1:0] hid_decode(input hid_event_t event_in);
    logic [TRACKERS-1:0] hits;
    hits = '0;
    if (event_in.valid && (event_in.hid < TXN_W'(TRACKERS))) begin
      hits[event_in.hid[TRACKER_W-1:0]] = 1'b1;
    end
    return hits;
  endfunction

  function automatic logic [TRACKERS-1:0] entry_decode(input logic valid,
                                                       input logic [ENTRY_W-1:0] entry);
    logic [TRACKERS-1:0] hits;
    hits = '0;
    if (valid && (entry < ENTRY_W'(TRACKERS))) begin
      hits[entry[TRACKER_W-1:0]] = 1'b1;
    end
    return hits;
  endfunction

  function automatic logic [TRACKERS-1:0] index_decode(input logic valid,
                                                       input logic [TRACKER_W-1:0] index);
    logic [TRACKERS-1:0] hits;
    hits = '0;
    hits[index] = valid;
    return hits;
  endfunction

  entry_view_t [TRACKERS-1:0] view;
  logic [TRACKERS-1:0][REQUESTER_W-1:0] tracker_requester;
  logic [TRACKERS-1:0][PARTITION_W-1:0] tracker_partition;
  logic [TRACKERS-1:0][CLUSTER_W-1:0] tracker_cluster;
  logic [TRACKERS-1:0][TXN_W-1:0] tracker_txn_id;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      tracker_requester[t] = view[t].requester;
      tracker_partition[t] = view[t].partition;
      tracker_cluster[t] = view[t].requester[CLUSTER_W-1:0];
      tracker_txn_id[t] = view[t].txn_id;
      chain_view[t] = '{
          valid: view[t].valid,
          lk_state: view[t].lk_state,
          pulled: view[t].pulled,
          pull_eligible: view[t].pull_eligible,
          granted: view[t].granted,
          compack_pending: view[t].compack_pending,
          unanswered: view[t].unanswered,
          opcode: view[t].opcode,
          requester: view[t].requester,
          txn_id: view[t].txn_id
      };
    end
  end

  // allocation and chain events per tracker
  logic [TRACKERS-1:0] alloc_hit;
  logic [TRACKERS-1:0] release_hit;
  logic [TRACKERS-1:0] demote_hit;
  logic [TRACKERS-1:0] remove_hit;

  assign alloc_hit   = index_decode(ing_trk_alloc_i2.valid, alloc_index);
  assign release_hit = entry_decode(release_valid, release_entry);
  assign demote_hit  = entry_decode(demote_valid, demote_entry);
  assign remove_hit  = entry_decode(remove_valid, remove_entry);

  // retirement and slot removal
  logic [TRACKERS-1:0] retire_request;
  logic [TRACKERS-1:0] retire_pick;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      retire_request[t] = view[t].req_retire;
    end
  end

  mhn_trk_retire u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .retire_request(retire_request),
      .retire_pick(retire_pick),
      .requester(tracker_requester),
      .partition(tracker_partition),
      .slot_done(bi_trk_slot_done),
      .slot_create_valid(bi_trk_slot_create.valid),
      .remove_valid(remove_valid),
      .remove_entry(remove_entry),
      .free(trk_ing_free)
  );

  // action arbiters
  logic result_done;
  logic alu_allowed;
  logic [TRACKERS-1:0] line_pick;
  logic [TRACKERS-1:0] snoop_pick;
  logic [TRACKERS-1:0] read_pick;
  logic [TRACKERS-1:0] data_pick;
  logic [TRACKERS-1:0] rsp_pick;
  logic [TRACKERS-1:0] write_pick;
  logic [TRACKERS-1:0] alu_pick;
  logic [TRACKERS-1:0] io_pick;
  logic [TRACKERS-1:0] release_pick;
  logic [TRACKERS-1:0] line_sent;
  logic [TRACKERS-1:0] snoop_sent;
  logic [TRACKERS-1:0] read_sent;
  logic [TRACKERS-1:0] data_arb_sent;
  logic [TRACKERS-1:0] data_sent;
  logic [TRACKERS-1:0] rsp_sent;
  logic [TRACKERS-1:0] write_sent;
  logic [TRACKERS-1:0] io_sent;
  logic [TRACKERS-1:0] release_sent;
  logic data_out_valid;
  dat_out_cmd_t data_out;
  logic data_out_ready;
  logic alu_load_valid;
  logic [TRACKER_W-1:0] alu_load_index;
  logic alu_out_valid;
  alu_req_t alu_out;
  logic alu_out_ready;

  assign result_done = sf_trk_result.valid && (sf_trk_result.outcome == LOOKUP_DONE) &&
      (sf_trk_result.hid < TXN_W'(TRACKERS));

  mhn_trk_actions u_actions (
      .clk(clk),
      .rst_n(rst_n),
      .view(view),
      .alloc_valid(ing_trk_alloc_i2.valid),
      .alloc_index(alloc_index),
      .alloc_line(ing_trk_alloc_i2.addr[ADDR_W-1:LINE_OFFSET_W]),
      .alloc_cluster(ing_trk_alloc_i2.requester[CLUSTER_W-1:0]),
      .alloc_txn_id(ing_trk_alloc_i2.txn_id),
      .alloc_io_write(ing_trk_alloc_i2.opcode == REQ_WRITE_UNIQUE),
      .alloc_io_tag(ing_trk_alloc_i2.io_tag),
      .decision_write(result_done),
      .decision_index(sf_trk_result.hid[TRACKER_W-1:0]),
      .decision_targets(sf_trk_result.decision.snoop_targets),
      .decision_exclusive(sf_trk_result.decision.state_before == DIR_E),
      .decision_presence(sf_trk_result.decision.presence_before),
      .alu_allowed(alu_allowed),
      .line_pick(line_pick),
      .snoop_pick(snoop_pick),
      .read_pick(read_pick),
      .data_pick(data_pick),
      .rsp_pick(rsp_pick),
      .write_pick(write_pick),
      .alu_pick(alu_pick),
      .io_pick(io_pick),
      .release_pick(release_pick),
      .line_sent(line_sent),
      .snoop_sent(snoop_sent),
      .read_sent(read_sent),
      .data_sent(data_arb_sent),
      .rsp_sent(rsp_sent),
      .write_sent(write_sent),
      .io_sent(io_sent),
      .release_sent(release_sent),
      .trk_db_alloc(trk_db_alloc),
      .db_trk_alloc_ready(db_trk_alloc_ready),
      .trk_db_release(trk_db_release),
      .data_out_valid(data_out_valid),
      .data_out(data_out),
      .data_out_ready(data_out_ready),
      .trk_snp_req_valid(trk_snp_req_valid),
      .trk_snp_req(trk_snp_req),
      .snp_trk_req_ready(snp_trk_req_ready),
      .trk_snp_expect_data(trk_snp_expect_data),
      .trk_mem_rd_valid(trk_mem_rd_valid),
      .trk_mem_rd(trk_mem_rd),
      .mem_trk_rd_ready(mem_trk_rd_ready),
      .trk_mem_wr_valid(trk_mem_wr_valid),
      .trk_mem_wr(trk_mem_wr),
      .mem_trk_wr_ready(mem_trk_wr_ready),
      .alu_load_valid(alu_load_valid),
      .alu_load_index(alu_load_index),
      .alu_out_valid(alu_out_valid),
      .alu_out(alu_out),
      .alu_out_ready(alu_out_ready),
      .trk_ing_rsp_valid(trk_ing_rsp_valid),
      .trk_ing_rsp(trk_ing_rsp),
      .ing_trk_rsp_ready(ing_trk_rsp_ready),
      .ing_trk_rsp_left(ing_trk_rsp_left),
      .trk_io_done(trk_io_done)
  );

  // atomics and the dat out merge
  logic atomic_sent;
  logic [TRACKER_W-1:0] atomic_sent_index;

  mhn_trk_atomic u_atomic (
      .clk(clk),
      .rst_n(rst_n),
      .operand_write(ing_trk_alloc_i2.valid && (ing_trk_alloc_i2.opcode == REQ_ATOMIC)),
      .operand_index(alloc_index),
      .operand(ing_trk_alloc_i2.operand),
      .alu_allowed(alu_allowed),
      .alu_pick(alu_pick != '0),
      .alu_load_valid(alu_load_valid),
      .alu_load_index(alu_load_index),
      .alu_out_valid(alu_out_valid),
      .alu_out(alu_out),
      .alu_out_ready(alu_out_ready),
      .trk_alu_req_valid(trk_alu_req_valid),
      .trk_alu_req(trk_alu_req),
      .alu_trk_req_ready(alu_trk_req_ready),
      .alu_trk_done(alu_trk_done),
      .destination(tracker_cluster),
      .txn_id(tracker_txn_id),
      .data_out_valid(data_out_valid),
      .data_out(data_out),
      .data_out_ready(data_out_ready),
      .atomic_sent(atomic_sent),
      .atomic_sent_index(atomic_sent_index),
      .trk_db_datout_valid(trk_db_datout_valid),
      .trk_db_datout(trk_db_datout),
      .db_trk_datout_ready(db_trk_datout_ready)
  );

  assign data_sent = data_arb_sent | index_decode(atomic_sent, atomic_sent_index);

  // event decode
  logic [TRACKERS-1:0] result_hit;
  logic [TRACKERS-1:0] fill_hit;
  logic [TRACKERS-1:0] dat_sent_hit;
  logic [TRACKERS-1:0] handed_hit;
  logic [TRACKERS-1:0] alu_done_hit;
  logic [TRACKERS-1:0] compack_hit;
  logic [TRACKERS-1:0] owner_pulled_hit;
  hid_event_t result_event;
  hid_event_t fill_event;
  hid_event_t alu_event;

  assign result_event = '{valid: sf_trk_result.valid, hid: sf_trk_result.hid};
  assign fill_event = '{valid: db_trk_fill.valid, hid: db_trk_fill.hid};
  assign alu_event = '{valid: alu_trk_done.valid, hid: alu_trk_done.hid};
  assign result_hit = hid_decode(result_event);
  assign fill_hit = hid_decode(fill_event);
  assign dat_sent_hit = hid_decode(db_trk_sent);
  assign handed_hit = hid_decode(mem_wr_handed);
  assign alu_done_hit = hid_decode(alu_event);
  assign compack_hit = hid_decode(snp_trk_compack[0]) | hid_decode(snp_trk_compack[1]);
  assign owner_pulled_hit = hid_decode(owner_pulled);

  // trackers
  for (genvar t = 0; t < TRACKERS; t++) begin : g_entry
    mhn_trk_entry #(
        .HID(TXN_W'(t))
    ) u_entry (
        .clk(clk),
        .rst_n(rst_n),
        .alloc(alloc_hit[t]),
        .alloc_req(ing_trk_alloc_i2),
        .alloc_linked(alloc_linked),
        .alloc_pulled(alloc_pulled),
        .pull_hid(snp_trk_pull.owner_hid),
        .pull_data_valid(snp_trk_pull.data_valid),
        .pull_data_cluster(snp_trk_pull.data_cluster),
        .head(head[t]),
        .head_next(head_next[t]),
        .release_event(release_hit[t]),
        .demote(demote_hit[t]),
        .pull_mark(pull_mark[t]),
        .owner_pulled(owner_pulled_hit[t]),
        .issue(issue[t]),
        .wake_grant(wake_grant[t]),
        .result_hit(result_hit[t]),
        .result_outcome(sf_trk_result.outcome),
        .result_decision(sf_trk_result.decision),
        .slot_done_any(bi_trk_slot_done.valid),
        .status(snp_trk_status[t]),
        .compack_hit(compack_hit[t]),
        .pick_line(line_pick[t]),
        .sent_line(line_sent[t]),
        .reserved_line(db_trk_alloc_line),
        .pick_snoop(snoop_pick[t]),
        .sent_snoop(snoop_sent[t]),
        .pick_read(read_pick[t]),
        .sent_read(read_sent[t]),
        .sent_read_direct(trk_mem_rd.direct),
        .pick_data(data_pick[t]),
        .sent_data(data_sent[t]),
        .pick_rsp(rsp_pick[t]),
        .sent_rsp(rsp_sent[t]),
        .pick_write(write_pick[t]),
        .sent_write(write_sent[t]),
        .pick_alu(alu_pick[t]),
        .pick_io(io_pick[t]),
        .sent_io(io_sent[t]),
        .pick_release(release_pick[t]),
        .sent_release(release_sent[t]),
        .pick_retire(retire_pick[t]),
        .remove(remove_hit[t]),
        .fill_hit(fill_hit[t]),
        .fill_line(db_trk_fill.line),
        .fill_error(db_trk_fill.error),
        .dat_sent_hit(dat_sent_hit[t]),
        .handed_hit(handed_hit[t]),
        .alu_done_hit(alu_done_hit[t]),
        .alu_error(alu_trk_done.error),
        .view(view[t])
    );
  end

  // a CompAck for a tracker that waits for none is a protocol error. each
  // lane has its own event, so both are counted in the cycle they arrive.
  localparam int unsigned PROTO_INFO_BITS = 24;

  logic [RSP_IN_LANES-1:0] compack_unexpected;
  logic [RSP_IN_LANES-1:0][PROTO_INFO_BITS-1:0] ras_info;

  always_comb begin
    for (int unsigned lane = 0; lane < RSP_IN_LANES; lane++) begin
      compack_unexpected[lane] = snp_trk_compack[lane].valid &&
          ((snp_trk_compack[lane].hid >= TXN_W'(TRACKERS)) ||
           !view[snp_trk_compack[lane].hid[TRACKER_W-1:0]].compack_expected);
      ras_info[lane] = {
        snp_trk_compack[lane].hid,
        4'(RSPI_COMP_ACK),
        snp_trk_compack_src[lane],
        2'd0,
        PROTO_CHANNEL_RSP_IN,
        1'b0,
        PROTO_UNEXPECTED_RSP
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_reg_ras <= '0;
    end else begin
      for (int unsigned lane = 0; lane < RSP_IN_LANES; lane++) begin
        trk_reg_ras[lane] <= '0;
        if (compack_unexpected[lane]) begin
          trk_reg_ras[lane].valid <= 1'b1;
          trk_reg_ras[lane].kind  <= RAS_PROTOCOL;
          trk_reg_ras[lane].info  <= $bits(trk_reg_ras[lane].info)'(ras_info[lane]);
        end
      end
    end
  end

endmodule
