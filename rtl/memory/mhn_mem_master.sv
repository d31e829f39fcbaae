module mhn_mem_master
  import mhn_pkg::*;
  import mhn_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // requests
    input logic trk_mem_rd_valid,
    // a direct read's command names the read's own hid and line, so only
    // its opcode, destination and txn_id are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_read_req_t trk_mem_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic mem_trk_rd_ready,
    input logic trk_mem_wr_valid,
    input mem_write_req_t trk_mem_wr,
    output logic mem_trk_wr_ready,
    input logic bi_mem_wr_valid,
    input mem_write_req_t bi_mem_wr,
    output logic mem_bi_wr_ready,
    output hid_event_t mem_wr_handed,
    output mem_io_b_t mem_io_b,

    // data buffer
    output db_read_req_t mem_db_rd,
    input logic db_mem_rd_ready,
    input db_read_data_t db_mem_rd_data,
    output db_release_t mem_db_release,
    output logic mem_db_fill_valid,
    output mem_fill_t mem_db_fill,
    input logic db_mem_fill_ready,

    // axi master
    output logic [MEM_ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [MEM_ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [DATA_W-1:0] m_axi_wdata,
    output logic [MASK_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [MEM_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [MEM_ID_W-1:0] m_axi_rid,
    input logic [DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    // every read is one beat
    /* verilator lint_off UNUSEDSIGNAL */
    input logic m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    // trace and ras
    output trace_tap_t [3:0] mem_trc_tap,
    output logic [TXN_W-1:0] mem_trc_wr_hid,
    input trace_note_t trc_mem_wr_note,
    output ras_event_t mem_reg_ras
);

  localparam int unsigned RAS_PTR_W = $clog2(MEM_RAS_DEPTH);

  // write table, one write per id
  logic [MEM_IDS-1:0] write_busy_q;
  logic [MEM_IDS-1:0] write_wait_q;
  logic [MEM_IDS-1:0][MEM_ID_W-1:0] write_wait_id_q;
  logic [MEM_IDS-1:0] write_successor_q;
  logic [MEM_IDS-1:0] write_picked_q;
  logic [MEM_IDS-1:0] write_full_q;
  write_context_t [MEM_IDS-1:0] write_context_q;
  logic write_free_found;
  logic [MEM_ID_W-1:0] write_free_id;

  // write acceptance
  logic [1:0] write_request;
  logic [1:0] write_grant;
  logic write_grant_index;
  logic write_grant_valid;
  mem_write_req_t write_req;
  logic write_accept;
  logic [MEM_ID_W-1:0] write_id;
  logic [MEM_IDS-1:0] tail_candidate;
  logic write_tail_found;
  logic [MEM_ID_W-1:0] write_tail;
  write_context_t write_context;

  // read acceptance and issue
  logic read_tail_found;
  logic [MEM_ID_W-1:0] read_tail;
  logic read_wait;
  logic [MEM_ID_W-1:0] read_wait_id;
  read_context_t read_req;
  logic issue_valid;
  logic issue_ready;
  logic issue;
  read_context_t issue_req;
  logic [MEM_ID_W-1:0] issue_id;
  logic issue_poisoned;
  read_context_t issue_context;
  logic read_alloc_ready;
  logic ar_valid_q;
  logic [MEM_ID_W-1:0] ar_id_q;
  logic [LINE_ADDR_W-1:0] ar_line_q;
  logic [TXN_W-1:0] ar_hid_q;
  logic ar_fire;

  // write data
  logic [MEM_IDS-1:0] pick_request;
  // the index alone names the picked id
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MEM_IDS-1:0] pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MEM_ID_W-1:0] pick_id;
  logic pick_valid;
  logic pick_accept;
  logic [MEM_ID_W-1:0] return_id;
  logic [LINE_ADDR_W-1:0] aw_line;
  trace_tap_t tap_aw;

  // responses
  logic b_valid_q;
  logic [MEM_ID_W-1:0] b_id_q;
  logic [1:0] b_resp_q;
  logic b_fire;
  logic b_error;
  logic [LINE_ADDR_W-1:0] b_line;
  logic [TXN_W-1:0] b_hid;
  logic poison_lost;
  logic r_fire;
  logic r1_valid_q;
  logic [DATA_W-1:0] r1_data_q;
  logic [1:0] r1_resp_q;
  logic r_expected;
  read_context_t r_context;
  logic r_error;
  logic [LINE_ADDR_W-1:0] r_line;
  logic [TXN_W-1:0] r_hid;
  mem_fill_t fill;
  // r is taken against the fill count, so the queue's ready is only checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic fill_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(FILL_QUEUE_DEPTH+1)-1:0] fill_count;

  // ras
  ras_event_t [MEM_RAS_DEPTH-1:0] ras_slot_q;
  logic [RAS_PTR_W-1:0] ras_head_q;
  logic [RAS_PTR_W-1:0] ras_tail_q;
  logic [MEM_RAS_COUNT_W-1:0] ras_count_q;
  logic ras_room;
  ras_event_t read_ras;
  ras_event_t write_ras;
  ras_event_t ras_q;

  trace_tap_t tap_ar_q;
  trace_tap_t tap_r;
  trace_tap_t tap_b;

  // free write id
  always_comb begin
    write_free_found = 1'b0;
    write_free_id = '0;
    for (int id = MEM_IDS - 1; id >= 0; id--) begin
      if (!write_busy_q[id]) begin
        write_free_found = 1'b1;
        write_free_id = MEM_ID_W'(id);
      end
    end
  end

  // youngest write to a line, the one a newer access must wait for
  // a write whose B arrives in this cycle is already done
  always_comb begin
    write_tail_found = 1'b0;
    write_tail = '0;
    read_tail_found = 1'b0;
    read_tail = '0;
    for (int id = 0; id < MEM_IDS; id++) begin
      tail_candidate[id] = write_busy_q[id] && !write_successor_q[id] &&
          !(b_fire && (b_id_q == MEM_ID_W'(id)));
      if (tail_candidate[id] && (write_context_q[id].line_addr == write_req.line_addr)) begin
        write_tail_found = 1'b1;
        write_tail = MEM_ID_W'(id);
      end
      if (tail_candidate[id] && (write_context_q[id].line_addr == trk_mem_rd.line_addr)) begin
        read_tail_found = 1'b1;
        read_tail = MEM_ID_W'(id);
      end
    end
  end

  // writes from trackers and slots
  assign write_request = {bi_mem_wr_valid, trk_mem_wr_valid};

  mhn_rr_arbiter #(
      .N(2)
  ) u_write_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (write_request),
      .advance    (write_accept),
      .grant      (write_grant),
      .grant_index(write_grant_index),
      .grant_valid(write_grant_valid)
  );

  assign write_req = write_grant_index ? bi_mem_wr : trk_mem_wr;
  assign write_accept = write_grant_valid && write_free_found;
  assign write_id = write_free_id;
  assign mem_trk_wr_ready = write_accept && write_grant[0];
  assign mem_bi_wr_ready = write_accept && write_grant[1];

  always_comb begin
    write_context.line_addr = write_req.line_addr;
    write_context.hid = write_req.hid;
    write_context.db_line = write_req.line;
    write_context.partial = write_req.partial;
    write_context.release_line = write_req.release_line;
    write_context.io_write = write_req.io_write;
    write_context.io_tag = write_req.io_tag;
    write_context.note = trc_mem_wr_note;
  end

  // the trace notes the writer's partition and states, as the writer may
  // retire before its AW and B
  assign mem_trc_wr_hid = write_req.hid;

  // reads wait in the hold table for the youngest write to their line
  always_comb begin
    read_req.line_addr = trk_mem_rd.line_addr;
    read_req.hid = trk_mem_rd.hid;
    read_req.line_valid = trk_mem_rd.line_valid;
    read_req.db_line = trk_mem_rd.line;
    read_req.direct = trk_mem_rd.direct;
    read_req.direct_opcode = trk_mem_rd.direct_cmd.opcode;
    read_req.direct_dst = trk_mem_rd.direct_cmd.dst;
    read_req.direct_txn_id = trk_mem_rd.direct_cmd.txn_id;
    read_req.poisoned = 1'b0;
    if (write_accept && (write_req.line_addr == trk_mem_rd.line_addr)) begin
      read_wait = 1'b1;
      read_wait_id = write_id;
    end else begin
      read_wait = read_tail_found;
      read_wait_id = read_tail;
    end
  end

  mhn_mem_read_hold u_read_hold (
      .clk           (clk),
      .rst_n         (rst_n),
      .accept_valid  (trk_mem_rd_valid),
      .accept_req    (read_req),
      .accept_wait   (read_wait),
      .accept_wait_id(read_wait_id),
      .accept_ready  (mem_trk_rd_ready),
      .b_valid       (b_fire),
      .b_id          (b_id_q),
      .issue_ready   (issue_ready),
      .issue_valid   (issue_valid),
      .issue_req     (issue_req)
  );

  // ar, checked against the poison table as it issues
  assign issue_ready = read_alloc_ready && (!ar_valid_q || m_axi_arready);
  assign issue = issue_valid && issue_ready;
  assign ar_fire = ar_valid_q && m_axi_arready;

  mhn_mem_poison u_poison (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_line     (issue_req.line_addr),
      .lookup_hit      (issue_poisoned),
      .result_valid    (b_fire),
      .result_line     (b_line),
      .result_error    (b_error),
      .result_full_line(write_full_q[b_id_q]),
      .result_lost     (poison_lost)
  );

  always_comb begin
    issue_context = issue_req;
    issue_context.poisoned = issue_poisoned;
  end

  mhn_mem_read_contexts u_read_contexts (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_ready     (read_alloc_ready),
      .alloc_id        (issue_id),
      .alloc           (issue),
      .alloc_context   (issue_context),
      .response        (r_fire),
      .response_id     (m_axi_rid),
      .response_known  (r_expected),
      .response_context(r_context)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ar_id_q   <= issue_id;
      ar_line_q <= issue_req.line_addr;
      ar_hid_q  <= issue_req.hid;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = ar_id_q;
  assign m_axi_araddr = {ar_line_q, LINE_OFFSET_W'(0)};
  assign m_axi_arlen = AXI_LEN_ONE;
  assign m_axi_arsize = AXI_SIZE_LINE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = AXI_CACHE_NORMAL;
  assign m_axi_arprot = '0;

  // writes whose line is free of older writes read their data
  always_comb begin
    for (int id = 0; id < MEM_IDS; id++) begin
      pick_request[id] = write_busy_q[id] && !write_wait_q[id] && !write_picked_q[id];
    end
  end

  mhn_rr_arbiter #(
      .N(MEM_IDS)
  ) u_pick_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pick_request),
      .advance    (pick_accept),
      .grant      (pick_grant),
      .grant_index(pick_id),
      .grant_valid(pick_valid)
  );

  mhn_mem_write_path u_write_path (
      .clk            (clk),
      .rst_n          (rst_n),
      .pick_valid     (pick_valid),
      .pick_id        (pick_id),
      .pick_db_line   (write_context_q[pick_id].db_line),
      .pick_accept    (pick_accept),
      .mem_db_rd      (mem_db_rd),
      .db_mem_rd_ready(db_mem_rd_ready),
      .db_mem_rd_data (db_mem_rd_data),
      .return_id      (return_id),
      .return_line    (write_context_q[return_id].line_addr),
      .return_hid     (write_context_q[return_id].hid),
      .return_db_line (write_context_q[return_id].db_line),
      .return_partial (write_context_q[return_id].partial),
      .return_release (write_context_q[return_id].release_line),
      .return_note    (write_context_q[return_id].note),
      .mem_wr_handed  (mem_wr_handed),
      .mem_db_release (mem_db_release),
      .aw_valid       (m_axi_awvalid),
      .aw_ready       (m_axi_awready),
      .aw_id          (m_axi_awid),
      .aw_line        (aw_line),
      .w_valid        (m_axi_wvalid),
      .w_ready        (m_axi_wready),
      .w_data         (m_axi_wdata),
      .w_strb         (m_axi_wstrb),
      .tap_aw         (tap_aw)
  );

  assign m_axi_awaddr  = {aw_line, LINE_OFFSET_W'(0)};
  assign m_axi_awlen   = AXI_LEN_ONE;
  assign m_axi_awsize  = AXI_SIZE_LINE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE_NORMAL;
  assign m_axi_awprot  = '0;
  assign m_axi_wlast   = 1'b1;

  // b is taken in every cycle out of reset
  assign m_axi_bready  = rst_n;
  // B is registered before the per-id tables, because the fanout of bvalid
  // into them does not meet the clock at full size. a write therefore
  // completes in the cycle after its B.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id_q   <= m_axi_bid;
      b_resp_q <= m_axi_bresp;
    end
  end

  // a response whose id has nothing outstanding, left over from before a
  // reset, is dropped
  assign b_fire  = b_valid_q && write_busy_q[b_id_q];
  assign b_line  = write_context_q[b_id_q].line_addr;
  assign b_hid   = write_context_q[b_id_q].hid;
  assign b_error = b_resp_q[1];

  // b of an i/o write
  always_comb begin
    mem_io_b = '0;
    mem_io_b.valid = b_fire && write_context_q[b_id_q].io_write;
    mem_io_b.io_tag = write_context_q[b_id_q].io_tag;
    mem_io_b.error = b_error;
  end

  // r waits in reset and while the fill queue or the error log is full.
  // the beat is registered while its context is read from the ram, so the
  // fill queue keeps a place for it.
  assign m_axi_rready = rst_n && ras_room &&
      ((32'(fill_count) + 32'(r1_valid_q)) < FILL_QUEUE_DEPTH);
  assign r_fire = m_axi_rvalid && m_axi_rready && r_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= r_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      r1_data_q <= m_axi_rdata;
      r1_resp_q <= m_axi_rresp;
    end
  end

  assign r_line  = r_context.line_addr;
  assign r_hid   = r_context.hid;
  assign r_error = r1_resp_q[1];

  always_comb begin
    fill = '0;
    fill.hid = r_hid;
    fill.line_valid = r_context.line_valid;
    fill.line = r_context.db_line;
    fill.data = r1_data_q;
    fill.error = r_error || r_context.poisoned;
    fill.direct = r_context.direct;
    if (r_context.direct) begin
      fill.direct_cmd.opcode = r_context.direct_opcode;
      fill.direct_cmd.dst = r_context.direct_dst;
      fill.direct_cmd.txn_id = r_context.direct_txn_id;
      fill.direct_cmd.hid = r_hid;
      fill.direct_cmd.source = DATSRC_LINE;
      fill.direct_cmd.line = r_context.db_line;
      fill.direct_cmd.release_line = 1'b1;
    end
  end

  mhn_fifo #(
      .WIDTH($bits(mem_fill_t)),
      .DEPTH(FILL_QUEUE_DEPTH)
  ) u_fill_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r1_valid_q),
      .in_ready (fill_in_ready),
      .in_data  (fill),
      .out_valid(mem_db_fill_valid),
      .out_ready(db_mem_fill_ready),
      .out_data (mem_db_fill),
      .count    (fill_count)
  );

  // write table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_busy_q <= '0;
      write_wait_q <= '0;
      write_successor_q <= '0;
      write_picked_q <= '0;
    end else begin
      for (int id = 0; id < MEM_IDS; id++) begin
        if (b_fire && (b_id_q == MEM_ID_W'(id))) begin
          write_busy_q[id] <= 1'b0;
        end
        if (b_fire && (write_wait_id_q[id] == b_id_q)) begin
          write_wait_q[id] <= 1'b0;
        end
        if (write_accept && write_tail_found && (write_tail == MEM_ID_W'(id))) begin
          write_successor_q[id] <= 1'b1;
        end
        if (pick_accept && (pick_id == MEM_ID_W'(id))) begin
          write_picked_q[id] <= 1'b1;
        end

        if (write_accept && (write_id == MEM_ID_W'(id))) begin
          write_busy_q[id] <= 1'b1;
          write_wait_q[id] <= write_tail_found;
          write_successor_q[id] <= 1'b0;
          write_picked_q[id] <= 1'b0;
        end
      end
    end
  end

  // a partial write whose strobes cover the line counts as a full one, so it
  // can take the line out of the poison table
  always_ff @(posedge clk) begin
    if (write_accept) begin
      write_context_q[write_id] <= write_context;
      write_wait_id_q[write_id] <= write_tail;
    end
    if (db_mem_rd_data.valid) begin
      write_full_q[return_id] <= !write_context_q[return_id].partial || (db_mem_rd_data.mask == '1);
    end
  end

  // memory errors, one event out per cycle
  // R is held back while the log queue could not take both an R and a B
  // event, because B is never held. the R event comes a cycle after its
  // beat, which a queue of four still holds.
  always_comb begin
    read_ras = '0;
    read_ras.valid = r1_valid_q && r_error;
    read_ras.kind = RAS_MEM_READ;
    read_ras.line_addr = r_line;
    read_ras.info[1:0] = r1_resp_q;

    write_ras = '0;
    write_ras.valid = b_fire && b_error;
    write_ras.kind = poison_lost ? RAS_POISON_FULL : RAS_MEM_WRITE;
    write_ras.line_addr = b_line;
    write_ras.info[1:0] = b_resp_q;
    write_ras.info[RAS_CHANNEL_BIT] = 1'b1;
  end

  assign ras_room = (ras_count_q <= MEM_RAS_COUNT_W'(MEM_RAS_DEPTH - 2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_head_q <= '0;
      ras_tail_q <= '0;
      ras_count_q <= '0;
      ras_q <= '0;
    end else begin
      ras_tail_q <= ras_tail_q + RAS_PTR_W'(read_ras.valid) + RAS_PTR_W'(write_ras.valid);
      if (ras_count_q != '0) begin
        ras_head_q <= ras_head_q + 1'b1;
      end
      ras_count_q <= ras_count_q + MEM_RAS_COUNT_W'(read_ras.valid) +
          MEM_RAS_COUNT_W'(write_ras.valid) - MEM_RAS_COUNT_W'(ras_count_q != '0);
      ras_q <= (ras_count_q != '0) ? ras_slot_q[ras_head_q] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_ras.valid) begin
      ras_slot_q[ras_tail_q] <= read_ras;
    end
    if (write_ras.valid) begin
      ras_slot_q[ras_tail_q+RAS_PTR_W'(read_ras.valid)] <= write_ras;
    end
  end

  assign mem_reg_ras = ras_q;

  // taps, one cycle after the handshake. the r record is built from the
  // registered beat and the context that the ram returns in that cycle.
  always_comb begin
    tap_r = '0;
    tap_r.valid = r1_valid_q;
    tap_r.line_addr = r_line;
    tap_r.msg_type = TRACE_TYPE_MEM_R;
    tap_r.point = POINT_MEMORY;
    tap_r.src = AGENT_MEMORY;
    tap_r.dst = AGENT_HOME;
    tap_r.txn_id = r_hid;
    tap_r.error = r_error;
    tap_r.state_before = DIR_I;
    tap_r.state_after = DIR_I;
    tap_r.hash = line_hash(r1_data_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_ar_q <= '0;
    end else begin
      tap_ar_q.valid <= ar_fire;
      if (ar_fire) begin
        tap_ar_q.line_addr <= ar_line_q;
        tap_ar_q.msg_type <= TRACE_TYPE_MEM_AR;
        tap_ar_q.point <= POINT_MEMORY;
        tap_ar_q.src <= AGENT_HOME;
        tap_ar_q.dst <= AGENT_MEMORY;
        tap_ar_q.txn_id <= ar_hid_q;
        tap_ar_q.partition <= '0;
        tap_ar_q.error <= 1'b0;
        tap_ar_q.state_before <= DIR_I;
        tap_ar_q.state_after <= DIR_I;
        tap_ar_q.hash <= '0;
        tap_ar_q.targets <= '0;
        tap_ar_q.hid <= '0;
      end
    end
  end

  always_comb begin
    tap_b = '0;
    tap_b.valid = b_fire;
    tap_b.line_addr = b_line;
    tap_b.msg_type = TRACE_TYPE_MEM_B;
    tap_b.point = POINT_MEMORY;
    tap_b.src = AGENT_MEMORY;
    tap_b.dst = AGENT_HOME;
    tap_b.txn_id = b_hid;
    tap_b.partition = write_context_q[b_id_q].note.partition;
    tap_b.error = b_error;
    tap_b.state_before = write_context_q[b_id_q].note.state_before;
    tap_b.state_after = write_context_q[b_id_q].note.state_after;
  end

  always_comb begin
    mem_trc_tap[MEM_TAP_AR] = tap_ar_q;
    mem_trc_tap[MEM_TAP_AW] = tap_aw;
    mem_trc_tap[MEM_TAP_R]  = tap_r;
    mem_trc_tap[MEM_TAP_B]  = tap_b;
  end

endmodule
