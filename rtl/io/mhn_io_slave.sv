module mhn_io_slave
  import mhn_pkg::*;
  import mhn_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // status
    input logic sf_init_done,

    // axi slave
    input logic [IO_ID_W-1:0] s_axi_awid,
    input logic [ADDR_W-1:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic [2:0] s_axi_awsize,
    input logic [1:0] s_axi_awburst,
    /* verilator lint_off UNUSEDSIGNAL */
    // lock, cache and prot are ignored, an exclusive access is done as a
    // normal one
    input logic s_axi_awlock,
    input logic [3:0] s_axi_awcache,
    input logic [2:0] s_axi_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic s_axi_awvalid,
    output logic s_axi_awready,
    input logic [IO_ID_W-1:0] s_axi_arid,
    input logic [ADDR_W-1:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic s_axi_arlock,
    input logic [3:0] s_axi_arcache,
    input logic [2:0] s_axi_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic s_axi_arvalid,
    output logic s_axi_arready,
    input logic [IO_DATA_W-1:0] s_axi_wdata,
    input logic [IO_STRB_W-1:0] s_axi_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // beat counts come from AW, WLAST is only checked by the bound checker
    input logic s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic s_axi_wvalid,
    output logic s_axi_wready,
    output logic [IO_ID_W-1:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    output logic s_axi_bvalid,
    input logic s_axi_bready,
    output logic [IO_ID_W-1:0] s_axi_rid,
    output logic [IO_DATA_W-1:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,
    output logic s_axi_rvalid,
    input logic s_axi_rready,

    // line requests
    output logic io_ing_req_valid,
    output io_req_t io_ing_req,
    input logic ing_io_req_ready,
    input io_admit_t ing_io_admit,
    input logic ing_io_credit,
    input io_done_t trk_io_done,
    input mem_io_b_t mem_io_b,

    // data buffer
    output db_alloc_req_t io_db_alloc,
    input logic db_io_alloc_ready,
    input logic [DB_LINE_W-1:0] db_io_alloc_line,
    output db_write_t io_db_wr,
    input logic db_io_wr_ready,
    output db_read_req_t io_db_rd,
    input logic db_io_rd_ready,
    input db_read_data_t db_io_rd_data,
    output db_release_t io_db_release,

    // trace
    output trace_tap_t io_trc_tap_req,
    output trace_tap_t io_trc_tap_rsp,
    output trace_tap_t io_trc_tap_b
);

  localparam int unsigned COMMAND_DEPTH = 2;
  localparam int unsigned ORDER_W = IO_ENTRY_W + 1;
  localparam int unsigned CREDIT_W = IO_ENTRY_W + 1;

  typedef struct packed {
    logic [IO_ENTRY_W-1:0] entry;
    io_segment_t           segment;
  } write_order_t;

  // address channels
  io_command_t ar_command;
  io_command_t aw_command;
  io_command_t ar_queued;
  io_command_t aw_queued;
  logic ar_queue_ready;
  logic aw_queue_ready;
  logic ar_queued_valid;
  logic aw_queued_valid;
  logic ar_queued_ready;
  logic aw_queued_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // command queue occupancy is not needed beyond the ready
  logic [$clog2(COMMAND_DEPTH+1)-1:0] ar_queue_count;
  logic [$clog2(COMMAND_DEPTH+1)-1:0] aw_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ar_command = '{
          id: s_axi_arid,
          addr: s_axi_araddr,
          len: s_axi_arlen,
          size: s_axi_arsize,
          burst: s_axi_arburst
      };
  assign aw_command = '{
          id: s_axi_awid,
          addr: s_axi_awaddr,
          len: s_axi_awlen,
          size: s_axi_awsize,
          burst: s_axi_awburst
      };
  assign s_axi_arready = sf_init_done && ar_queue_ready;
  assign s_axi_awready = sf_init_done && aw_queue_ready;

  mhn_fifo #(
      .WIDTH($bits(io_command_t)),
      .DEPTH(COMMAND_DEPTH)
  ) u_ar_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s_axi_arvalid && sf_init_done),
      .in_ready(ar_queue_ready),
      .in_data(ar_command),
      .out_valid(ar_queued_valid),
      .out_ready(ar_queued_ready),
      .out_data(ar_queued),
      .count(ar_queue_count)
  );

  mhn_fifo #(
      .WIDTH($bits(io_command_t)),
      .DEPTH(COMMAND_DEPTH)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s_axi_awvalid && sf_init_done),
      .in_ready(aw_queue_ready),
      .in_data(aw_command),
      .out_valid(aw_queued_valid),
      .out_ready(aw_queued_ready),
      .out_data(aw_queued),
      .count(aw_queue_count)
  );

  // bursts into line segments
  logic ar_split_valid;
  logic ar_split_ready;
  io_split_t ar_split;
  logic aw_split_valid;
  logic aw_split_ready;
  io_split_t aw_split;

  mhn_io_splitter u_ar_splitter (
      .clk(clk),
      .rst_n(rst_n),
      .command_valid(ar_queued_valid),
      .command_ready(ar_queued_ready),
      .command(ar_queued),
      .split_valid(ar_split_valid),
      .split_ready(ar_split_ready),
      .split(ar_split)
  );

  mhn_io_splitter u_aw_splitter (
      .clk(clk),
      .rst_n(rst_n),
      .command_valid(aw_queued_valid),
      .command_ready(aw_queued_ready),
      .command(aw_queued),
      .split_valid(aw_split_valid),
      .split_ready(aw_split_ready),
      .split(aw_split)
  );

  // entry table
  logic [IO_ENTRIES-1:0] entry_valid_q;
  io_entry_state_e entry_state_q[IO_ENTRIES];
  logic [IO_ENTRIES-1:0] entry_write_q;
  logic [IO_ENTRIES-1:0] entry_empty_q;
  logic [IO_ENTRIES-1:0] entry_error_q;
  logic [IO_ENTRIES-1:0] entry_written_q;
  logic [IO_ID_W-1:0] entry_id_q[IO_ENTRIES];
  logic [LINE_ADDR_W-1:0] entry_line_q[IO_ENTRIES];
  logic [DB_LINE_W-1:0] entry_db_line_q[IO_ENTRIES];
  io_segment_t entry_segment_q[IO_ENTRIES];
  logic [IO_BURST_W-1:0] entry_slot_q[IO_ENTRIES];
  logic [HASH_W-1:0] entry_hash_q[IO_ENTRIES];
  logic [IO_ENTRIES-1:0] entry_first_q;
  logic [IO_ENTRIES-1:0] entry_ahead_q[IO_ENTRIES];

  // line reservation, one segment per cycle in each channel's order
  logic free_found;
  logic [IO_ENTRY_W-1:0] free_entry;
  logic burst_slot_free;
  logic [IO_BURST_W-1:0] burst_start_slot;
  logic [IO_BURST_W-1:0] aw_slot_q;
  logic ar_can_alloc;
  logic aw_can_alloc;
  logic alloc_write;
  logic alloc_fire;
  logic prefer_aw_q;
  logic [IO_ID_W-1:0] alloc_id;
  logic [LINE_ADDR_W-1:0] alloc_line_addr;
  io_segment_t alloc_segment;
  logic [IO_BURST_W-1:0] alloc_slot;
  logic alloc_first;

  always_comb begin
    free_found = 1'b0;
    free_entry = '0;
    for (int entry = IO_ENTRIES - 1; entry >= 0; entry--) begin
      if (!entry_valid_q[entry]) begin
        free_found = 1'b1;
        free_entry = IO_ENTRY_W'(entry);
      end
    end
  end

  assign ar_can_alloc = ar_split_valid;
  assign aw_can_alloc = aw_split_valid && (!aw_split.first || burst_slot_free);
  assign alloc_write = aw_can_alloc && (!ar_can_alloc || prefer_aw_q);
  assign alloc_id = alloc_write ? aw_split.id : ar_split.id;
  assign alloc_line_addr = alloc_write ? aw_split.line_addr : ar_split.line_addr;
  assign alloc_segment = alloc_write ? aw_split.segment : ar_split.segment;
  assign alloc_slot = aw_split.first ? burst_start_slot : aw_slot_q;
  assign alloc_first = alloc_write ? aw_split.first : ar_split.first;

  assign io_db_alloc.valid = (ar_can_alloc || aw_can_alloc) && free_found;
  assign io_db_alloc.hid = HID_DISCARD;
  assign io_db_alloc.bind_line = 1'b0;
  assign io_db_alloc.line = '0;
  assign alloc_fire = io_db_alloc.valid && db_io_alloc_ready;
  assign ar_split_ready = alloc_fire && !alloc_write;
  assign aw_split_ready = alloc_fire && alloc_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_aw_q <= 1'b0;
      aw_slot_q   <= '0;
    end else begin
      if (alloc_fire) begin
        prefer_aw_q <= !alloc_write;
      end
      if (aw_split_ready && aw_split.first) begin
        aw_slot_q <= burst_start_slot;
      end
    end
  end

  // reads presented in ar order. only the lines between present and tail are
  // kept, and each of them holds an entry, so the ring never overflows.
  logic [IO_ENTRY_W-1:0] read_order_q[IO_ENTRIES];
  logic [ORDER_W-1:0] read_tail_q;
  logic [ORDER_W-1:0] read_present_q;
  logic read_candidate;
  logic [IO_ENTRY_W-1:0] read_present_entry;

  assign read_candidate = (read_present_q != read_tail_q);
  assign read_present_entry = read_order_q[read_present_q[IO_ENTRY_W-1:0]];

  // writes in aw order for the w channel
  write_order_t write_order_in;
  write_order_t write_order;
  logic write_order_valid;
  logic write_order_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // one slot per entry, so the queue has room for every reservation
  logic write_order_space;
  logic [IO_ENTRY_W:0] write_order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_order_in = '{entry: free_entry, segment: aw_split.segment};

  mhn_fifo #(
      .WIDTH($bits(write_order_t)),
      .DEPTH(IO_ENTRIES)
  ) u_write_order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_split_ready),
      .in_ready(write_order_space),
      .in_data(write_order_in),
      .out_valid(write_order_valid),
      .out_ready(write_order_ready),
      .out_data(write_order),
      .count(write_order_count)
  );

  // w beats into lines
  logic line_valid;
  logic line_ready;
  logic [IO_ENTRY_W-1:0] line_entry;
  logic [DATA_W-1:0] line_data;
  logic [MASK_W-1:0] line_mask;
  logic line_empty;
  logic line_pop;
  logic [DATA_W-1:0] line_written_bits;

  mhn_io_gather u_gather (
      .clk(clk),
      .rst_n(rst_n),
      .enable(sf_init_done),
      .segment_valid(write_order_valid),
      .segment_ready(write_order_ready),
      .segment_entry(write_order.entry),
      .segment(write_order.segment),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .line_valid(line_valid),
      .line_ready(line_ready),
      .line_entry(line_entry),
      .line_data(line_data),
      .line_mask(line_mask)
  );

  // a line with no strobed byte is not written and makes no request
  assign line_empty = (line_mask == '0);
  assign io_db_wr.valid = line_valid && !line_empty;
  assign io_db_wr.line = entry_db_line_q[line_entry];
  assign io_db_wr.data = line_data;
  assign io_db_wr.mask = line_mask;
  assign io_db_wr.error = 1'b0;
  assign line_ready = line_empty || db_io_wr_ready;
  assign line_pop = line_valid && line_ready;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < MASK_W; byte_index++) begin
      line_written_bits[byte_index*8+:8] = line_mask[byte_index] ? line_data[byte_index*8+:8] : 8'h00;
    end
  end

  // write lines that may go, once the earlier bursts of their id committed
  logic [ IO_BURSTS-1:0] burst_waiting;
  logic [IO_ENTRIES-1:0] write_eligible;
  logic [IO_ENTRIES-1:0] empty_eligible;

  always_comb begin
    for (int unsigned entry = 0; entry < IO_ENTRIES; entry++) begin
      logic ready_to_go;
      ready_to_go = entry_valid_q[entry] && entry_write_q[entry] &&
          (entry_state_q[entry] == ENTRY_READY) && !burst_waiting[entry_slot_q[entry]];
      write_eligible[entry] = ready_to_go && !entry_empty_q[entry];
      empty_eligible[entry] = ready_to_go && entry_empty_q[entry];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the winner is taken by index
  logic [IO_ENTRIES-1:0] write_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IO_ENTRY_W-1:0] write_pick;
  logic write_candidate;
  logic present_load;
  logic present_write;
  logic present_credited;
  logic [IO_ENTRY_W-1:0] present_entry;

  mhn_rr_arbiter #(
      .N(IO_ENTRIES)
  ) u_write_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(write_eligible),
      .advance(present_load && present_write && !present_credited),
      .grant(write_grant),
      .grant_index(write_pick),
      .grant_valid(write_candidate)
  );

  // refused lines wait for a credit each
  logic refusal;
  logic [IO_ENTRY_W-1:0] admit_entry;
  logic refused_valid;
  logic [IO_ENTRY_W-1:0] refused_entry;
  logic [CREDIT_W-1:0] credits_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // every entry fits, so the queue never refuses a push
  logic refused_space;
  logic [IO_ENTRY_W:0] refused_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign admit_entry = ing_io_admit.io_tag[IO_ENTRY_W-1:0];
  assign refusal = ing_io_admit.valid && !ing_io_admit.accepted;

  mhn_fifo #(
      .WIDTH(IO_ENTRY_W),
      .DEPTH(IO_ENTRIES)
  ) u_refused_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(refusal),
      .in_ready(refused_space),
      .in_data(admit_entry),
      .out_valid(refused_valid),
      .out_ready(present_load && present_credited),
      .out_data(refused_entry),
      .count(refused_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= '0;
    end else if (ing_io_credit != (present_load && present_credited)) begin
      credits_q <= ing_io_credit ? credits_q + 1'b1 : credits_q - 1'b1;
    end
  end

  // line request register. after a refusal nothing new is offered until
  // every refused line has been re-sent with its credit.
  logic present_valid_q;
  io_req_t present_q;
  logic [HASH_W-1:0] present_hash_q;
  logic present_space;
  logic hold_new;
  logic prefer_write_q;
  logic present_fire;

  assign present_space = !present_valid_q || ing_io_req_ready;
  assign hold_new = refused_valid || refusal;
  assign present_credited = refused_valid && (credits_q != '0);

  always_comb begin
    present_write = 1'b0;
    present_entry = refused_entry;
    if (!present_credited) begin
      present_write = write_candidate && (!read_candidate || prefer_write_q);
      present_entry = present_write ? write_pick : read_present_entry;
    end else begin
      present_write = entry_write_q[refused_entry];
    end
  end

  assign present_load = present_space &&
      (present_credited || (!hold_new && (read_candidate || write_candidate)));
  assign present_fire = present_valid_q && ing_io_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_valid_q <= 1'b0;
      prefer_write_q  <= 1'b0;
      read_present_q  <= '0;
    end else begin
      if (present_space) begin
        present_valid_q <= present_load;
      end
      if (present_load && !present_credited) begin
        prefer_write_q <= !present_write;
        if (!present_write) begin
          read_present_q <= read_present_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (present_load) begin
      present_q.opcode <= present_write ? REQ_WRITE_UNIQUE : REQ_READ_ONCE;
      present_q.line_addr <= entry_line_q[present_entry];
      present_q.io_tag <= IO_TAG_W'(present_entry);
      present_q.axi_id <= entry_id_q[present_entry];
      present_q.db_line <= entry_db_line_q[present_entry];
      present_q.credited <= present_credited;
      present_hash_q <= present_write ? entry_hash_q[present_entry] : '0;
    end
  end

  assign io_ing_req_valid = present_valid_q;
  assign io_ing_req = present_q;

  // read data to r. a line may go once every earlier read of its arid has
  // gone, and while a burst is open only its own next line may go, so the
  // beats of one burst stay together.
  logic [IO_ENTRIES-1:0] read_pending;
  logic [IO_ENTRIES-1:0] read_same_id;
  logic [IO_ENTRIES-1:0] read_ahead;
  logic [IO_ENTRIES-1:0] read_eligible;
  logic read_burst_open_q;
  logic issue_valid;
  logic issue_ready;
  logic issue_fire;
  logic [IO_ENTRY_W-1:0] issue_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // the winner is taken by index
  logic [IO_ENTRIES-1:0] issue_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_returned;
  logic [IO_ENTRY_W-1:0] read_returned_entry;
  logic [DB_LINE_W-1:0] read_returned_db_line;
  trace_tap_t data_tap;

  always_comb begin
    for (int unsigned entry = 0; entry < IO_ENTRIES; entry++) begin
      read_pending[entry] = entry_valid_q[entry] && !entry_write_q[entry] &&
          (entry_state_q[entry] != ENTRY_READING);
      read_same_id[entry] = (entry_id_q[entry] == ar_split.id);
      read_eligible[entry] = read_pending[entry] && (entry_state_q[entry] == ENTRY_DONE) &&
          (entry_ahead_q[entry] == '0) && (entry_first_q[entry] != read_burst_open_q);
    end
  end

  // a new read waits for the pending reads of its arid, less one going now
  assign read_ahead = read_pending & read_same_id & ~(issue_fire ? issue_grant : '0);

  mhn_rr_arbiter #(
      .N(IO_ENTRIES)
  ) u_read_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(read_eligible),
      .advance(issue_fire),
      .grant(issue_grant),
      .grant_index(issue_entry),
      .grant_valid(issue_valid)
  );

  assign issue_fire = issue_valid && issue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_burst_open_q <= 1'b0;
      for (int entry = 0; entry < IO_ENTRIES; entry++) begin
        entry_ahead_q[entry] <= '0;
      end
    end else begin
      if (issue_fire) begin
        read_burst_open_q <= !entry_segment_q[issue_entry].last;
      end
      for (int entry = 0; entry < IO_ENTRIES; entry++) begin
        if (alloc_fire && free_entry == IO_ENTRY_W'(entry)) begin
          entry_ahead_q[entry] <= alloc_write ? '0 : read_ahead;
        end else if (issue_fire) begin
          entry_ahead_q[entry] <= entry_ahead_q[entry] & ~issue_grant;
        end
      end
    end
  end

  mhn_io_rdata u_rdata (
      .clk(clk),
      .rst_n(rst_n),
      .issue_valid(issue_valid),
      .issue_ready(issue_ready),
      .issue_entry(issue_entry),
      .issue_db_line(entry_db_line_q[issue_entry]),
      .issue_id(entry_id_q[issue_entry]),
      .issue_line_addr(entry_line_q[issue_entry]),
      .issue_segment(entry_segment_q[issue_entry]),
      .issue_error(entry_error_q[issue_entry]),
      .io_db_rd(io_db_rd),
      .db_io_rd_ready(db_io_rd_ready),
      .db_io_rd_data(db_io_rd_data),
      .read_returned(read_returned),
      .read_returned_entry(read_returned_entry),
      .read_returned_db_line(read_returned_db_line),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .tap_busy(refusal),
      .data_tap(data_tap)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tail_q <= '0;
    end else if (ar_split_ready) begin
      read_tail_q <= read_tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_split_ready) begin
      read_order_q[read_tail_q[IO_ENTRY_W-1:0]] <= free_entry;
    end
  end

  // commits: a done for a write line, or an empty line whose turn came.
  // an empty line waits for a cycle free of other commits, releases and
  // memory B, and counts as both committed and written.
  logic done_write;
  logic [IO_ENTRY_W-1:0] done_entry;
  logic empty_commit;
  logic [IO_ENTRY_W-1:0] empty_entry;
  logic line_commit;
  logic [IO_BURST_W-1:0] line_commit_slot;
  logic [IO_ENTRY_W-1:0] written_entry;
  logic line_written;
  logic [IO_BURST_W-1:0] line_written_slot;

  assign done_entry = trk_io_done.io_tag[IO_ENTRY_W-1:0];
  assign done_write = trk_io_done.valid && entry_write_q[done_entry];
  assign written_entry = mem_io_b.io_tag[IO_ENTRY_W-1:0];

  always_comb begin
    empty_entry = '0;
    for (int entry = IO_ENTRIES - 1; entry >= 0; entry--) begin
      if (empty_eligible[entry]) begin
        empty_entry = IO_ENTRY_W'(entry);
      end
    end
  end

  assign empty_commit = (empty_eligible != '0) && !trk_io_done.valid && !read_returned &&
      !mem_io_b.valid;
  assign line_commit = done_write || empty_commit;
  assign line_commit_slot = done_write ? entry_slot_q[done_entry] : entry_slot_q[empty_entry];
  assign line_written = mem_io_b.valid || empty_commit;
  assign line_written_slot = mem_io_b.valid ? entry_slot_q[written_entry] : entry_slot_q[empty_entry];

  mhn_io_bresp u_bresp (
      .clk(clk),
      .rst_n(rst_n),
      .burst_start(aw_split_ready && aw_split.first),
      .burst_start_id(aw_split.id),
      .burst_start_line(aw_split.line_addr),
      .burst_slot_free(burst_slot_free),
      .burst_start_slot(burst_start_slot),
      .line_created(aw_split_ready),
      .line_created_slot(alloc_slot),
      .line_created_last(aw_split.segment.last),
      .line_commit(line_commit),
      .line_commit_slot(line_commit_slot),
      .line_commit_error(done_write && trk_io_done.error),
      .line_written(line_written),
      .line_written_slot(line_written_slot),
      .line_written_error(mem_io_b.valid && mem_io_b.error),
      .burst_waiting(burst_waiting),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .ing_io_credit(ing_io_credit),
      .refusal(refusal),
      .io_trc_tap_b(io_trc_tap_b)
  );

  // line releases, at most one per cycle, in the cycle the entry frees
  assign io_db_release.valid = read_returned || empty_commit;
  assign io_db_release.line  = read_returned ? read_returned_db_line : entry_db_line_q[empty_entry];

  // entry control state. a write line keeps its entry until it has both
  // committed and had its memory B, which come in either order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q   <= '0;
      entry_write_q   <= '0;
      entry_empty_q   <= '0;
      entry_error_q   <= '0;
      entry_written_q <= '0;
      for (int entry = 0; entry < IO_ENTRIES; entry++) begin
        entry_state_q[entry] <= ENTRY_GATHER;
      end
    end else begin
      for (int entry = 0; entry < IO_ENTRIES; entry++) begin
        if (alloc_fire && free_entry == IO_ENTRY_W'(entry)) begin
          entry_valid_q[entry]   <= 1'b1;
          entry_write_q[entry]   <= alloc_write;
          entry_empty_q[entry]   <= 1'b0;
          entry_error_q[entry]   <= 1'b0;
          entry_written_q[entry] <= 1'b0;
          entry_state_q[entry]   <= alloc_write ? ENTRY_GATHER : ENTRY_READY;
        end
        if (line_pop && line_entry == IO_ENTRY_W'(entry)) begin
          entry_state_q[entry] <= ENTRY_READY;
          entry_empty_q[entry] <= line_empty;
        end
        if (present_load && present_entry == IO_ENTRY_W'(entry)) begin
          entry_state_q[entry] <= ENTRY_OFFERED;
        end
        if (ing_io_admit.valid && admit_entry == IO_ENTRY_W'(entry)) begin
          entry_state_q[entry] <= ing_io_admit.accepted ? ENTRY_ACCEPTED : ENTRY_REFUSED;
        end
        if (trk_io_done.valid && done_entry == IO_ENTRY_W'(entry)) begin
          entry_state_q[entry] <= ENTRY_DONE;
          entry_error_q[entry] <= trk_io_done.error;
          if (entry_write_q[entry] && entry_written_q[entry]) begin
            entry_valid_q[entry] <= 1'b0;
          end
        end
        if (mem_io_b.valid && written_entry == IO_ENTRY_W'(entry)) begin
          entry_written_q[entry] <= 1'b1;
          if ((entry_state_q[entry] == ENTRY_DONE) ||
              (trk_io_done.valid && done_entry == IO_ENTRY_W'(entry))) begin
            entry_valid_q[entry] <= 1'b0;
          end
        end
        if (issue_fire && issue_entry == IO_ENTRY_W'(entry)) begin
          entry_state_q[entry] <= ENTRY_READING;
        end
        if (read_returned && read_returned_entry == IO_ENTRY_W'(entry)) begin
          entry_valid_q[entry] <= 1'b0;
        end
        if (empty_commit && empty_entry == IO_ENTRY_W'(entry)) begin
          entry_valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  // entry data
  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      entry_id_q[free_entry] <= alloc_id;
      entry_line_q[free_entry] <= alloc_line_addr;
      entry_db_line_q[free_entry] <= db_io_alloc_line;
      entry_segment_q[free_entry] <= alloc_segment;
      entry_slot_q[free_entry] <= alloc_slot;
      entry_first_q[free_entry] <= alloc_first;
    end
    if (line_pop) begin
      entry_hash_q[line_entry] <= line_hash(line_written_bits);
    end
  end

  // request and response records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_trc_tap_req <= '0;
      io_trc_tap_rsp <= '0;
    end else begin
      io_trc_tap_req <= '0;
      io_trc_tap_req.valid <= present_fire;
      io_trc_tap_req.line_addr <= present_q.line_addr;
      io_trc_tap_req.msg_type <=
          (present_q.opcode == REQ_WRITE_UNIQUE) ? TRC_IO_WRITE_UNIQUE : TRC_IO_READ_ONCE;
      io_trc_tap_req.point <= POINT_IN;
      io_trc_tap_req.src <= AGENT_IO;
      io_trc_tap_req.dst <= AGENT_HOME;
      io_trc_tap_req.txn_id <= present_q.axi_id;
      io_trc_tap_req.hash <= present_hash_q;

      io_trc_tap_rsp <= data_tap;
      if (refusal) begin
        io_trc_tap_rsp <= '0;
        io_trc_tap_rsp.valid <= 1'b1;
        io_trc_tap_rsp.line_addr <= entry_line_q[admit_entry];
        io_trc_tap_rsp.msg_type <= TRC_IO_REFUSAL;
        io_trc_tap_rsp.point <= POINT_OUT;
        io_trc_tap_rsp.src <= AGENT_HOME;
        io_trc_tap_rsp.dst <= AGENT_IO;
        io_trc_tap_rsp.txn_id <= entry_id_q[admit_entry];
      end
    end
  end

endmodule
