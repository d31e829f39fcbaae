module mhn_io_rdata
  import mhn_pkg::*;
  import mhn_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // lines whose data is ready, in ar order
    input logic issue_valid,
    output logic issue_ready,
    input logic [IO_ENTRY_W-1:0] issue_entry,
    input logic [DB_LINE_W-1:0] issue_db_line,
    input logic [IO_ID_W-1:0] issue_id,
    input logic [LINE_ADDR_W-1:0] issue_line_addr,
    input io_segment_t issue_segment,
    input logic issue_error,

    // data buffer
    output db_read_req_t io_db_rd,
    input logic db_io_rd_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // every byte of a line read for the port is valid, so the mask is unused
    input db_read_data_t db_io_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic read_returned,
    output logic [IO_ENTRY_W-1:0] read_returned_entry,
    output logic [DB_LINE_W-1:0] read_returned_db_line,

    // r channel
    output logic [IO_ID_W-1:0] s_axi_rid,
    output logic [IO_DATA_W-1:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,
    output logic s_axi_rvalid,
    input logic s_axi_rready,

    // one trace record per line, held back while the tap is taken
    input logic tap_busy,
    output trace_tap_t data_tap
);

  // lines read and not yet sent are bounded by the stream queue, because
  // read data cannot be stalled
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);

  typedef struct packed {
    logic [IO_ENTRY_W-1:0]  entry;
    logic [DB_LINE_W-1:0]   db_line;
    logic [IO_ID_W-1:0]     id;
    logic [LINE_ADDR_W-1:0] line_addr;
    io_segment_t            segment;
    logic                   error;
  } read_context_t;

  typedef struct packed {
    read_context_t     info;
    logic [DATA_W-1:0] data;
  } stream_line_t;

  // read request
  logic request_valid_q;
  logic [DB_LINE_W-1:0] request_line_q;
  logic [SLOT_COUNT_W-1:0] flight_count;
  logic [SLOT_COUNT_W-1:0] stream_count;
  logic slot_free;
  logic request_load;

  assign slot_free = (flight_count + stream_count) < SLOT_COUNT_W'(SLOTS);
  assign issue_ready = slot_free && (!request_valid_q || db_io_rd_ready);
  assign request_load = issue_valid && issue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (!request_valid_q || db_io_rd_ready) begin
      request_valid_q <= request_load;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      request_line_q <= issue_db_line;
    end
  end

  assign io_db_rd.valid = request_valid_q;
  assign io_db_rd.line  = request_line_q;

  // contexts of reads in flight, in issue order
  read_context_t issue_context;
  read_context_t flight_context;
  /* verilator lint_off UNUSEDSIGNAL */
  // slot credits keep both queues from overflowing, the bound checker
  // asserts it
  logic flight_valid;
  logic flight_ready;
  logic stream_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue_context = '{
          entry: issue_entry,
          db_line: issue_db_line,
          id: issue_id,
          line_addr: issue_line_addr,
          segment: issue_segment,
          error: issue_error
      };

  mhn_fifo #(
      .WIDTH($bits(read_context_t)),
      .DEPTH(SLOTS)
  ) u_flight_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(request_load),
      .in_ready(flight_ready),
      .in_data(issue_context),
      .out_valid(flight_valid),
      .out_ready(db_io_rd_data.valid),
      .out_data(flight_context),
      .count(flight_count)
  );

  assign read_returned = db_io_rd_data.valid;
  assign read_returned_entry = flight_context.entry;
  assign read_returned_db_line = flight_context.db_line;

  // lines waiting for the r channel
  stream_line_t stream_in;
  stream_line_t head;
  logic head_valid;
  logic head_pop;

  always_comb begin
    stream_in.info = flight_context;
    stream_in.info.error = flight_context.error || db_io_rd_data.error;
    stream_in.data = db_io_rd_data.data;
  end

  mhn_fifo #(
      .WIDTH($bits(stream_line_t)),
      .DEPTH(SLOTS)
  ) u_stream_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(db_io_rd_data.valid),
      .in_ready(stream_ready),
      .in_data(stream_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head),
      .count(stream_count)
  );

  // beats of the head line
  logic [IO_BEATS_W-1:0] sent_q;
  logic [LINE_OFFSET_W-1:0] offset_q;
  logic [LINE_OFFSET_W-1:0] offset;
  logic started;
  logic last_of_line;
  logic beat_load;
  logic [IO_CHUNK_W-1:0] chunk;

  assign started = (sent_q != '0);
  assign offset = started ? offset_q : head.info.segment.start;
  assign chunk = offset[LINE_OFFSET_W-1:IO_LANE_W];
  assign last_of_line = (sent_q + 1'b1 == head.info.segment.beats);
  assign beat_load = head_valid && (!s_axi_rvalid || s_axi_rready) && (started || !tap_busy);
  assign head_pop = beat_load && last_of_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (beat_load) begin
      sent_q <= last_of_line ? '0 : sent_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      offset_q <= beat_next(offset, head.info.segment.size, head.info.segment.fixed,
                            head.info.segment.wrap_mask);
    end
  end

  // r register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_rvalid <= 1'b0;
    end else if (!s_axi_rvalid || s_axi_rready) begin
      s_axi_rvalid <= beat_load;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      s_axi_rid   <= head.info.id;
      s_axi_rdata <= head.data[chunk*IO_DATA_W+:IO_DATA_W];
      s_axi_rresp <= head.info.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      s_axi_rlast <= head.info.segment.last && last_of_line;
    end
  end

  // line record, made with the first beat
  always_comb begin
    data_tap = '0;
    data_tap.valid = beat_load && !started;
    data_tap.line_addr = head.info.line_addr;
    data_tap.msg_type = TRC_IO_READ_DATA;
    data_tap.point = POINT_OUT;
    data_tap.src = AGENT_HOME;
    data_tap.dst = AGENT_IO;
    data_tap.txn_id = head.info.id;
    data_tap.error = head.info.error;
    data_tap.hash = line_hash(head.data);
  end

endmodule
