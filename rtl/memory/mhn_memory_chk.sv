`ifndef SYNTHESIS

module mhn_memory_chk
  import mhn_pkg::*;
  import mhn_mem_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // the ports mirror the unit and not every bit is checked
    input logic clk,
    input logic rst_n,
    input logic trk_mem_rd_valid,
    input mem_read_req_t trk_mem_rd,
    input logic mem_trk_rd_ready,
    input logic trk_mem_wr_valid,
    input mem_write_req_t trk_mem_wr,
    input logic mem_trk_wr_ready,
    input logic bi_mem_wr_valid,
    input mem_write_req_t bi_mem_wr,
    input logic mem_bi_wr_ready,
    input db_read_req_t mem_db_rd,
    input logic db_mem_rd_ready,
    input logic mem_db_fill_valid,
    input mem_fill_t mem_db_fill,
    input logic db_mem_fill_ready,
    input logic [MEM_ID_W-1:0] m_axi_awid,
    input logic [ADDR_W-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [MEM_ID_W-1:0] m_axi_arid,
    input logic [ADDR_W-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [DATA_W-1:0] m_axi_wdata,
    input logic [MASK_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [MEM_ID_W-1:0] m_axi_bid,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [MEM_ID_W-1:0] m_axi_rid,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [MEM_IDS-1:0] write_busy_q,
    input logic write_accept,
    input logic [MEM_ID_W-1:0] write_id,
    input logic issue,
    input logic [MEM_ID_W-1:0] issue_id,
    input logic [MEM_IDS-1:0][READ_COUNT_W-1:0] read_count_q,
    input logic [TXN_W-1:0] ar_hid_q,
    input logic [TXN_W-1:0] r_hid,
    input logic [LINE_ADDR_W-1:0] r_line,
    input logic fill_in_ready,
    input logic r1_valid_q,
    input logic [MEM_RAS_COUNT_W-1:0] ras_count_q,
    input logic [POISON_ENTRIES-1:0] poison_valid,
    input logic [POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line
    /* verilator lint_on UNUSEDSIGNAL */
);

  // the checks wait for a clock edge with reset low, because state before it
  // is random. an initial value is fine in a checker.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic off;

  logic ar_fire;
  logic aw_fire;
  logic r_fire;
  logic b_fire;
  logic [LINE_ADDR_W-1:0] ar_line;
  logic [LINE_ADDR_W-1:0] aw_line;

  // what the port has seen: reads per id in ar order, and the line of each write
  logic [MEM_IDS-1:0][READ_COUNT_W-1:0] read_out_q;
  logic [MEM_IDS-1:0][READ_SLOT_W-1:0] read_head_q;
  logic [MEM_IDS-1:0][READ_SLOT_W-1:0] read_tail_q;
  logic [MEM_IDS-1:0][READS_PER_ID-1:0][TXN_W-1:0] read_hid_q;
  logic [MEM_IDS-1:0][READS_PER_ID-1:0][LINE_ADDR_W-1:0] read_line_q;
  logic [TXN_W-1:0] r_expected_hid;
  logic [LINE_ADDR_W-1:0] r_expected_line;
  logic r_fire_q;
  logic [TXN_W-1:0] r_expected_hid_q;
  logic [LINE_ADDR_W-1:0] r_expected_line_q;
  logic [MEM_IDS-1:0] write_out_q;
  logic [MEM_IDS-1:0][LINE_ADDR_W-1:0] write_line_q;
  logic [MEM_IDS-1:0] write_same_line;

  always_ff @(posedge clk) begin
    armed_q <= armed_q || !rst_n;
  end

  assign off = !rst_n || !armed_q;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign ar_line = m_axi_araddr[ADDR_W-1:LINE_OFFSET_W];
  assign aw_line = m_axi_awaddr[ADDR_W-1:LINE_OFFSET_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_out_q  <= '0;
      read_head_q <= '0;
      read_tail_q <= '0;
      write_out_q <= '0;
    end else begin
      for (int id = 0; id < MEM_IDS; id++) begin
        read_out_q[id] <= read_out_q[id] + READ_COUNT_W'(ar_fire && (m_axi_arid == MEM_ID_W'(id))) -
            READ_COUNT_W'(r_fire && (m_axi_rid == MEM_ID_W'(id)));
        if (r_fire && (m_axi_rid == MEM_ID_W'(id))) begin
          read_head_q[id] <= next_slot(read_head_q[id]);
        end
        if (ar_fire && (m_axi_arid == MEM_ID_W'(id))) begin
          read_tail_q[id] <= next_slot(read_tail_q[id]);
        end
        if (b_fire && (m_axi_bid == MEM_ID_W'(id))) begin
          write_out_q[id] <= 1'b0;
        end
        if (aw_fire && (m_axi_awid == MEM_ID_W'(id))) begin
          write_out_q[id] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      read_hid_q[m_axi_arid][read_tail_q[m_axi_arid]]  <= ar_hid_q;
      read_line_q[m_axi_arid][read_tail_q[m_axi_arid]] <= ar_line;
    end
    if (aw_fire) begin
      write_line_q[m_axi_awid] <= aw_line;
    end
  end

  assign r_expected_hid  = read_hid_q[m_axi_rid][read_head_q[m_axi_rid]];
  assign r_expected_line = read_line_q[m_axi_rid][read_head_q[m_axi_rid]];

  // the master names an r's read in the cycle after it
  always_ff @(posedge clk) begin
    r_fire_q <= r_fire && !off;
    r_expected_hid_q <= r_expected_hid;
    r_expected_line_q <= r_expected_line;
  end

  always_comb begin
    for (int id = 0; id < MEM_IDS; id++) begin
      write_same_line[id] = write_out_q[id] && !(b_fire && (m_axi_bid == MEM_ID_W'(id)));
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  // axi handshakes
  ar_stable :
  assert property (@(posedge clk) disable iff (off)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));

  aw_stable :
  assert property (@(posedge clk) disable iff (off)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ));

  w_stable :
  assert property (@(posedge clk) disable iff (off)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ));

  one_beat_bursts :
  assert property (@(posedge clk) disable iff (off)
    (m_axi_arlen == 8'd0) && (m_axi_awlen == 8'd0) && (m_axi_arsize == 3'd6) &&
      (m_axi_awsize == 3'd6) && (m_axi_arburst == AXI_BURST_INCR) &&
      (m_axi_awburst == AXI_BURST_INCR) && m_axi_wlast);

  line_aligned :
  assert property (@(posedge clk) disable iff (off)
    (m_axi_araddr[LINE_OFFSET_W-1:0] == '0) && (m_axi_awaddr[LINE_OFFSET_W-1:0] == '0));

  b_always_ready :
  assert property (@(posedge clk) disable iff (off) m_axi_bready);

  fill_stable :
  assert property (@(posedge clk) disable iff (off)
    mem_db_fill_valid && !db_mem_fill_ready |=> mem_db_fill_valid && $stable(
      mem_db_fill
  ));

  buffer_read_stable :
  assert property (@(posedge clk) disable iff (off)
    mem_db_rd.valid && !db_mem_rd_ready |=> mem_db_rd.valid && $stable(
      mem_db_rd.line
  ));

  read_request_stable :
  assert property (@(posedge clk) disable iff (off)
    trk_mem_rd_valid && !mem_trk_rd_ready |=> trk_mem_rd_valid && $stable(
      trk_mem_rd
  ));

  write_request_stable :
  assert property (@(posedge clk) disable iff (off)
    trk_mem_wr_valid && !mem_trk_wr_ready |=> trk_mem_wr_valid && $stable(
      trk_mem_wr
  ));

  slot_write_request_stable :
  assert property (@(posedge clk) disable iff (off)
    bi_mem_wr_valid && !mem_bi_wr_ready |=> bi_mem_wr_valid && $stable(
      bi_mem_wr
  ));

  // a write id is never reused while in flight, a read id holds a bounded queue
  write_id_free :
  assert property (@(posedge clk) disable iff (off) write_accept |-> !write_busy_q[write_id]);

  read_id_room :
  assert property (@(posedge clk) disable iff (off)
    issue |-> (read_count_q[issue_id] != READ_COUNT_W'(READS_PER_ID)));

  ar_id_room :
  assert property (@(posedge clk) disable iff (off)
    ar_fire |-> (read_out_q[m_axi_arid] != READ_COUNT_W'(READS_PER_ID)));

  aw_id_idle :
  assert property (@(posedge clk) disable iff (off) aw_fire |-> !write_out_q[m_axi_awid]);

  // no read of a line with a write outstanding, one write per line
  read_after_write_held :
  assert property (@(posedge clk) disable iff (off) ar_fire |-> !(|(write_same_line & line_match(
      ar_line
  ))));

  write_after_write_held :
  assert property (@(posedge clk) disable iff (off) aw_fire |-> !(|(write_same_line & line_match(
      aw_line
  ))));

  // responses name ids in flight, and r goes to the oldest read of its id
  r_for_read :
  assert property (@(posedge clk) disable iff (off) r_fire |-> (read_out_q[m_axi_rid] != '0));

  r_in_id_order :
  assert property (@(posedge clk) disable iff (off)
    r_fire_q |-> r1_valid_q && (r_hid == r_expected_hid_q) && (r_line == r_expected_line_q));

  b_for_write :
  assert property (@(posedge clk) disable iff (off) b_fire |-> write_out_q[m_axi_bid]);

  fill_queue_no_overflow :
  assert property (@(posedge clk) disable iff (off) r1_valid_q |-> fill_in_ready);

  ras_queue_bounded :
  assert property (@(posedge clk) disable iff (off) 32'(ras_count_q) <= MEM_RAS_DEPTH);

  // each line at most once in the poison table
  for (genvar first = 0; first < POISON_ENTRIES; first++) begin : g_poison
    for (genvar second = first + 1; second < POISON_ENTRIES; second++) begin : g_pair
      poison_unique :
      assert property (@(posedge clk) disable iff (off)
        !(poison_valid[first] && poison_valid[second] &&
          (poison_line[first] == poison_line[second])));
    end
  end

  /* verilator lint_on SYNCASYNCNET */

  function automatic logic [READ_SLOT_W-1:0] next_slot(input logic [READ_SLOT_W-1:0] slot);
    return (slot == READ_SLOT_W'(READS_PER_ID - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [MEM_IDS-1:0] line_match(input logic [LINE_ADDR_W-1:0] line);
    logic [MEM_IDS-1:0] match;
    for (int id = 0; id < MEM_IDS; id++) begin
      match[id] = (write_line_q[id] == line);
    end
    return match;
  endfunction

  // cover points
  logic [MEM_IDS-1:0] cover_read_busy;
  logic [MEM_IDS-1:0] cover_read_full;

  always_comb begin
    for (int id = 0; id < MEM_IDS; id++) begin
      cover_read_busy[id] = read_count_q[id] != '0;
      cover_read_full[id] = read_count_q[id] == READ_COUNT_W'(READS_PER_ID);
    end
  end

  c_mem_ids_all_in_use :
  cover property (@(posedge clk) disable iff (off) &(cover_read_busy | write_busy_q));
  c_mem_read_ids_all_in_use :
  cover property (@(posedge clk) disable iff (off) &cover_read_busy);
  c_mem_read_ids_full :
  cover property (@(posedge clk) disable iff (off) &cover_read_full);
  c_mem_write_ids_all_in_use :
  cover property (@(posedge clk) disable iff (off) &write_busy_q);
  c_mem_read_behind_write :
  cover property (@(posedge clk) disable iff (off)
    trk_mem_rd_valid && mem_trk_rd_ready && mhn_mem_master.read_wait);
  c_mem_read_behind_write_same_cycle :
  cover property (@(posedge clk) disable iff (off)
    trk_mem_rd_valid && mem_trk_rd_ready && write_accept
      && (mhn_mem_master.write_req.line_addr == trk_mem_rd.line_addr));
  c_mem_poison_hit :
  cover property (@(posedge clk) disable iff (off) issue && mhn_mem_master.issue_poisoned);

endmodule

bind mhn_mem_master mhn_memory_chk u_memory_chk (
    .clk(clk),
    .rst_n(rst_n),
    .trk_mem_rd_valid(trk_mem_rd_valid),
    .trk_mem_rd(trk_mem_rd),
    .mem_trk_rd_ready(mem_trk_rd_ready),
    .trk_mem_wr_valid(trk_mem_wr_valid),
    .trk_mem_wr(trk_mem_wr),
    .mem_trk_wr_ready(mem_trk_wr_ready),
    .bi_mem_wr_valid(bi_mem_wr_valid),
    .bi_mem_wr(bi_mem_wr),
    .mem_bi_wr_ready(mem_bi_wr_ready),
    .mem_db_rd(mem_db_rd),
    .db_mem_rd_ready(db_mem_rd_ready),
    .mem_db_fill_valid(mem_db_fill_valid),
    .mem_db_fill(mem_db_fill),
    .db_mem_fill_ready(db_mem_fill_ready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .write_busy_q(write_busy_q),
    .write_accept(write_accept),
    .write_id(write_id),
    .issue(issue),
    .issue_id(issue_id),
    .read_count_q(u_read_contexts.count_q),
    .ar_hid_q(ar_hid_q),
    .r_hid(r_hid),
    .r_line(r_line),
    .fill_in_ready(fill_in_ready),
    .r1_valid_q(r1_valid_q),
    .ras_count_q(ras_count_q),
    .poison_valid(u_poison.valid_q),
    .poison_line(u_poison.line_q)
);

`endif
