`ifndef SYNTHESIS

module mhn_io_chk
  import mhn_pkg::*;
  import mhn_io_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // the ports mirror the unit and not every bit is checked
    input logic clk,
    input logic rst_n,
    input logic sf_init_done,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic s_axi_wlast,
    input logic [IO_ID_W-1:0] s_axi_awid,
    input logic [ADDR_W-1:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic [IO_ID_W-1:0] s_axi_arid,
    input logic [ADDR_W-1:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [IO_ID_W-1:0] s_axi_bid,
    input logic [1:0] s_axi_bresp,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic [IO_ID_W-1:0] s_axi_rid,
    input logic [IO_DATA_W-1:0] s_axi_rdata,
    input logic [1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic io_ing_req_valid,
    input io_req_t io_ing_req,
    input logic ing_io_req_ready,
    input io_admit_t ing_io_admit,
    input io_done_t trk_io_done,
    input db_alloc_req_t io_db_alloc,
    input logic db_io_alloc_ready,
    input db_write_t io_db_wr,
    input logic db_io_wr_ready,
    input db_read_req_t io_db_rd,
    input logic db_io_rd_ready,
    input db_read_data_t db_io_rd_data,
    input db_release_t io_db_release,
    input logic [IO_ENTRIES-1:0] entry_valid_q,
    input io_entry_state_e entry_state_q[IO_ENTRIES],
    input logic [IO_ENTRIES-1:0] entry_write_q,
    input logic [IO_ENTRIES-1:0] entry_empty_q,
    input logic [IO_ENTRY_W:0] refused_count,
    input logic refused_space,
    input logic refusal,
    input logic [IO_ENTRY_W:0] credits_q,
    input logic write_order_space,
    input logic alloc_fire,
    input logic aw_split_ready,
    input logic present_load,
    input logic present_credited,
    input logic [IO_ENTRY_W-1:0] present_entry,
    input logic gather_beat_fire,
    input logic gather_last_beat,
    input logic gather_segment_last,
    input logic read_request_load,
    input logic read_flight_ready,
    input logic read_flight_valid,
    input logic read_stream_ready,
    input logic b_queue_in_ready,
    input logic b_burst_done,
    input logic line_commit,
    input logic [IO_BURST_W-1:0] line_commit_slot,
    input logic [IO_BURSTS-1:0] slot_valid_q,
    input logic [IO_LINE_COUNT_W-1:0] slot_lines_q[IO_BURSTS],
    input logic ar_split_ready,
    input logic [IO_ENTRY_W-1:0] free_entry,
    input logic [IO_ID_W-1:0] entry_id_q[IO_ENTRIES],
    input logic [IO_ENTRIES-1:0] entry_first_q,
    input io_segment_t entry_segment_q[IO_ENTRIES],
    input logic issue_fire,
    input logic [IO_ENTRY_W-1:0] issue_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned READ_SEQ_W = 8;
  localparam int unsigned OPEN_READS_W = 8;

  logic [IO_ENTRY_W-1:0] admit_entry;
  logic [IO_ENTRY_W-1:0] done_entry;
  logic [  IO_ENTRY_W:0] held_entries;

  assign admit_entry  = ing_io_admit.io_tag[IO_ENTRY_W-1:0];
  assign done_entry   = trk_io_done.io_tag[IO_ENTRY_W-1:0];
  assign held_entries = ($bits(held_entries))'($countones(entry_valid_q));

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

  // axi handshakes, master side
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen}
  ));

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen}
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid);

  wlast_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    gather_beat_fire |-> s_axi_wlast == (gather_last_beat && gather_segment_last));

  // axi handshakes, slave side
  not_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !sf_init_done |-> !s_axi_awready && !s_axi_arready && !s_axi_wready);

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  // line requests and admission
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    io_ing_req_valid && !ing_io_req_ready |=> io_ing_req_valid && $stable(
      io_ing_req
  ));

  request_opcode :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    io_ing_req_valid |-> io_ing_req.opcode == REQ_READ_ONCE || io_ing_req.opcode == REQ_WRITE_UNIQUE);

  admit_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ing_io_admit.valid |-> entry_valid_q[admit_entry] && entry_state_q[admit_entry] == ENTRY_OFFERED);

  done_accepted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    trk_io_done.valid |-> entry_valid_q[done_entry] && entry_state_q[done_entry] == ENTRY_ACCEPTED);

  credited_from_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    present_load && present_credited |->
      entry_state_q[present_entry] == ENTRY_REFUSED);

  uncredited_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    present_load && !present_credited |->
      entry_state_q[present_entry] == ENTRY_READY && !entry_empty_q[present_entry]);

  credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) credits_q <= refused_count);

  refused_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) refusal |-> refused_space);

  // data buffer ports and the line budget
  alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    io_db_alloc.valid && !db_io_alloc_ready |=> io_db_alloc.valid);

  alloc_by_discard :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    io_db_alloc.valid |-> io_db_alloc.hid == HID_DISCARD && !io_db_alloc.bind_line);

  lines_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) alloc_fire |-> held_entries < ($bits(
      held_entries
  ))'(IO_DB_LINES));

  write_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    io_db_wr.valid && !db_io_wr_ready |=> io_db_wr.valid && $stable(
      io_db_wr
  ));

  write_has_bytes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) io_db_wr.valid |-> io_db_wr.mask != '0);

  write_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) aw_split_ready |-> write_order_space);

  read_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    io_db_rd.valid && !db_io_rd_ready |=> io_db_rd.valid && $stable(
      io_db_rd.line
  ));

  read_slots_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_request_load |-> read_flight_ready);

  read_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    db_io_rd_data.valid |-> read_flight_valid && read_stream_ready);

  // burst slots
  b_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) b_burst_done |-> b_queue_in_ready);

  commit_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    line_commit |-> slot_valid_q[line_commit_slot] && slot_lines_q[line_commit_slot] != '0);

  // read order. each read line gets a number in reservation order, which is
  // ar order, and the lines of one burst get consecutive numbers.
  logic [READ_SEQ_W-1:0] read_seq_next_q;
  logic [READ_SEQ_W-1:0] read_seq_q[IO_ENTRIES];
  logic [READ_SEQ_W-1:0] issued_seq_q;
  logic issued_open_q;
  logic issue_oldest_of_id;
  logic issue_keeps_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seq_next_q <= '0;
      issued_seq_q <= '0;
      issued_open_q <= 1'b0;
    end else begin
      if (ar_split_ready) begin
        read_seq_next_q <= read_seq_next_q + 1'b1;
      end
      if (issue_fire) begin
        issued_seq_q  <= read_seq_q[issue_entry];
        issued_open_q <= !entry_segment_q[issue_entry].last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_split_ready) begin
      read_seq_q[free_entry] <= read_seq_next_q;
    end
  end

  // at most 16 reads are pending, so a signed difference orders two numbers
  always_comb begin
    issue_oldest_of_id = 1'b1;
    for (int unsigned entry = 0; entry < IO_ENTRIES; entry++) begin
      logic other_pending;
      logic older;
      other_pending = entry_valid_q[entry] && !entry_write_q[entry] &&
          (entry_state_q[entry] != ENTRY_READING) && (IO_ENTRY_W'(entry) != issue_entry);
      older = $signed(read_seq_q[entry] - read_seq_q[issue_entry]) < 0;
      if (other_pending && older && (entry_id_q[entry] == entry_id_q[issue_entry])) begin
        issue_oldest_of_id = 1'b0;
      end
    end
  end

  assign issue_keeps_burst = issued_open_q ?
      (!entry_first_q[issue_entry] && (read_seq_q[issue_entry] == issued_seq_q + 1'b1)) :
      entry_first_q[issue_entry];

  read_order_per_id :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    issue_fire |-> issue_oldest_of_id);

  read_burst_together :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    issue_fire |-> issue_keeps_burst);

  issue_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    issue_fire |-> entry_valid_q[issue_entry] && !entry_write_q[issue_entry] &&
      entry_state_q[issue_entry] == ENTRY_DONE);

  // r beats against the reads open on their arid
  logic [OPEN_READS_W-1:0] reads_open_q[2**IO_ID_W];
  logic r_beat;
  logic read_opened;
  logic read_closed;
  logic r_open_q;
  logic [IO_ID_W-1:0] r_open_id_q;

  assign r_beat = s_axi_rvalid && s_axi_rready;
  assign read_opened = s_axi_arvalid && s_axi_arready;
  assign read_closed = r_beat && s_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < 2 ** IO_ID_W; id++) begin
        reads_open_q[id] <= '0;
      end
      r_open_q <= 1'b0;
      r_open_id_q <= '0;
    end else begin
      if (read_opened && !(read_closed && s_axi_rid == s_axi_arid)) begin
        reads_open_q[s_axi_arid] <= reads_open_q[s_axi_arid] + 1'b1;
      end
      if (read_closed && !(read_opened && s_axi_rid == s_axi_arid)) begin
        reads_open_q[s_axi_rid] <= reads_open_q[s_axi_rid] - 1'b1;
      end
      if (r_beat) begin
        r_open_q <= !s_axi_rlast;
        r_open_id_q <= s_axi_rid;
      end
    end
  end

  r_beat_has_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    r_beat |-> reads_open_q[s_axi_rid] != '0);

  r_burst_not_interleaved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    r_beat && r_open_q |-> s_axi_rid == r_open_id_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mhn_io_slave mhn_io_chk u_io_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sf_init_done(sf_init_done),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_awid(s_axi_awid),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_arid(s_axi_arid),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .io_ing_req_valid(io_ing_req_valid),
    .io_ing_req(io_ing_req),
    .ing_io_req_ready(ing_io_req_ready),
    .ing_io_admit(ing_io_admit),
    .trk_io_done(trk_io_done),
    .io_db_alloc(io_db_alloc),
    .db_io_alloc_ready(db_io_alloc_ready),
    .io_db_wr(io_db_wr),
    .db_io_wr_ready(db_io_wr_ready),
    .io_db_rd(io_db_rd),
    .db_io_rd_ready(db_io_rd_ready),
    .db_io_rd_data(db_io_rd_data),
    .io_db_release(io_db_release),
    .entry_valid_q(entry_valid_q),
    .entry_state_q(entry_state_q),
    .entry_write_q(entry_write_q),
    .entry_empty_q(entry_empty_q),
    .refused_count(refused_count),
    .refused_space(refused_space),
    .refusal(refusal),
    .credits_q(credits_q),
    .write_order_space(write_order_space),
    .alloc_fire(alloc_fire),
    .aw_split_ready(aw_split_ready),
    .present_load(present_load),
    .present_credited(present_credited),
    .present_entry(present_entry),
    .gather_beat_fire(u_gather.beat_fire),
    .gather_last_beat(u_gather.last_beat),
    .gather_segment_last(write_order.segment.last),
    .read_request_load(u_rdata.request_load),
    .read_flight_ready(u_rdata.flight_ready),
    .read_flight_valid(u_rdata.flight_valid),
    .read_stream_ready(u_rdata.stream_ready),
    .b_queue_in_ready(u_bresp.queue_in_ready),
    .b_burst_done(u_bresp.burst_done),
    .line_commit(line_commit),
    .line_commit_slot(line_commit_slot),
    .slot_valid_q(u_bresp.slot_valid_q),
    .slot_lines_q(u_bresp.slot_lines_q),
    .ar_split_ready(ar_split_ready),
    .free_entry(free_entry),
    .entry_id_q(entry_id_q),
    .entry_first_q(entry_first_q),
    .entry_segment_q(entry_segment_q),
    .issue_fire(issue_fire),
    .issue_entry(issue_entry)
);

`endif
