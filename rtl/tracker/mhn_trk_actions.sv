module mhn_trk_actions
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // trackers
    input entry_view_t [TRACKERS-1:0] view,
    input logic alloc_valid,
    input logic [TRACKER_W-1:0] alloc_index,
    input logic [LINE_ADDR_W-1:0] alloc_line,
    input logic [CLUSTER_W-1:0] alloc_cluster,
    input logic [TXN_W-1:0] alloc_txn_id,
    input logic alloc_io_write,
    input logic [IO_TAG_W-1:0] alloc_io_tag,
    input logic decision_write,
    input logic [TRACKER_W-1:0] decision_index,
    input logic [CLUSTERS-1:0] decision_targets,
    input logic decision_exclusive,
    input logic [CLUSTERS-1:0] decision_presence,
    input logic alu_allowed,
    output logic [TRACKERS-1:0] line_pick,
    output logic [TRACKERS-1:0] snoop_pick,
    output logic [TRACKERS-1:0] read_pick,
    output logic [TRACKERS-1:0] data_pick,
    output logic [TRACKERS-1:0] rsp_pick,
    output logic [TRACKERS-1:0] write_pick,
    output logic [TRACKERS-1:0] alu_pick,
    output logic [TRACKERS-1:0] io_pick,
    output logic [TRACKERS-1:0] release_pick,
    output logic [TRACKERS-1:0] line_sent,
    output logic [TRACKERS-1:0] snoop_sent,
    output logic [TRACKERS-1:0] read_sent,
    output logic [TRACKERS-1:0] data_sent,
    output logic [TRACKERS-1:0] rsp_sent,
    output logic [TRACKERS-1:0] write_sent,
    output logic [TRACKERS-1:0] io_sent,
    output logic [TRACKERS-1:0] release_sent,

    // data buffer
    output db_alloc_req_t trk_db_alloc,
    input logic db_trk_alloc_ready,
    output db_release_t trk_db_release,
    output logic data_out_valid,
    output dat_out_cmd_t data_out,
    input logic data_out_ready,

    // snoop dispatcher
    output logic trk_snp_req_valid,
    output snoop_req_t trk_snp_req,
    input logic snp_trk_req_ready,
    output hid_event_t trk_snp_expect_data,

    // memory master
    output logic trk_mem_rd_valid,
    output mem_read_req_t trk_mem_rd,
    input logic mem_trk_rd_ready,
    output logic trk_mem_wr_valid,
    output mem_write_req_t trk_mem_wr,
    input logic mem_trk_wr_ready,

    // alu requests, without the operand
    output logic alu_load_valid,
    output logic [TRACKER_W-1:0] alu_load_index,
    output logic alu_out_valid,
    output alu_req_t alu_out,
    input logic alu_out_ready,

    // rsp out and i/o completions
    output logic trk_ing_rsp_valid,
    output rsp_out_msg_t trk_ing_rsp,
    input logic ing_trk_rsp_ready,
    input logic ing_trk_rsp_left,
    output io_done_t trk_io_done
);

  // messages taken by ingress: its completion queue and output register
  localparam int unsigned RSP_IN_FLIGHT = 4;

  function automatic logic [TRACKERS-1:0] index_decode(input logic valid,
                                                       input logic [TRACKER_W-1:0] index);
    logic [TRACKERS-1:0] hits;
    hits = '0;
    hits[index] = valid;
    return hits;
  endfunction

  // each arbiter that sends a line address reads it from its own copy of the
  // request fields, written at allocation. the copies are macros, because a
  // 42-bit mux over every tracker per arbiter costs far more than a RAM read
  // in the load stage, and the fields that a command takes from the request
  // fill the rest of the macro word.
  localparam int unsigned LINE_PORTS = 3;
  localparam int unsigned LINE_SNOOP = 0;
  localparam int unsigned LINE_READ = 1;
  localparam int unsigned LINE_WRITE = 2;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [CLUSTER_W-1:0]   cluster;
    logic [TXN_W-1:0]       txn_id;
    logic                   io_write;
    logic [IO_TAG_W-1:0]    io_tag;
  } request_copy_t;

  request_copy_t alloc_copy;
  logic [LINE_PORTS-1:0] line_load_valid;
  logic [LINE_PORTS-1:0][TRACKER_W-1:0] line_load_index;
  request_copy_t [LINE_PORTS-1:0] line_read;

  assign alloc_copy = '{
          line_addr: alloc_line,
          cluster: alloc_cluster,
          txn_id: alloc_txn_id,
          io_write: alloc_io_write,
          io_tag: alloc_io_tag
      };

  for (genvar port = 0; port < LINE_PORTS; port++) begin : g_lines
    mhn_ram_1r1w #(
        .WIDTH ($bits(request_copy_t)),
        .DEPTH (TRACKERS),
        .MACROS(1'b1)
    ) u_lines (
        .clk(clk),
        .read_enable(line_load_valid[port]),
        .read_addr(line_load_index[port]),
        .read_data(line_read[port]),
        .write_enable(alloc_valid),
        .write_addr(alloc_index),
        .write_data(alloc_copy)
    );
  end

  // the snoop targets and the E owner are kept from the lookup result in a
  // RAM that the snoop arbiter reads with its request copy
  typedef struct packed {
    logic [CLUSTERS-1:0]  targets;
    logic [CLUSTER_W-1:0] owner;
  } snoop_decision_t;

  snoop_decision_t decision_in;
  snoop_decision_t decision_read;

  // the owner of an E entry is its only presence bit
  always_comb begin
    decision_in = '0;
    decision_in.targets = decision_targets;
    if (decision_exclusive) begin
      for (int unsigned c = 0; c < CLUSTERS; c++) begin
        if (decision_presence[c]) begin
          decision_in.owner = decision_in.owner | CLUSTER_W'(c);
        end
      end
    end
  end

  mhn_ram_1r1w #(
      .WIDTH ($bits(snoop_decision_t)),
      .DEPTH (TRACKERS),
      .MACROS(1'b1)
  ) u_decisions (
      .clk(clk),
      .read_enable(line_load_valid[LINE_SNOOP]),
      .read_addr(line_load_index[LINE_SNOOP]),
      .read_data(decision_read),
      .write_enable(decision_write),
      .write_addr(decision_index),
      .write_data(decision_in)
  );

  // action arbiters
  typedef struct packed {
    logic                 bind_line;
    logic [DB_LINE_W-1:0] line;
  } line_payload_t;

  typedef struct packed {
    logic [DB_LINE_W-1:0]     line;
    amo_op_e                  op;
    logic                     size;
    logic [LINE_OFFSET_W-1:0] offset;
  } alu_payload_t;

  typedef struct packed {
    logic [IO_TAG_W-1:0] io_tag;
    logic                error;
  } io_payload_t;

  // only what differs between trackers and is not in the request copies goes
  // through the payload muxes. the home id is the winner's index, and the
  // data command of a direct read is rebuilt from the read payload.
  typedef struct packed {
    snp_op_e opcode;
    logic    fwd_home;
    logic    owner_valid;
  } snoop_payload_t;

  typedef struct packed {
    dat_out_op_e          opcode;
    logic [CLUSTER_W-1:0] dst;
    logic [TXN_W-1:0]     txn_id;
    logic [DB_LINE_W-1:0] line;
    logic                 error;
    logic                 release_line;
  } data_payload_t;

  typedef struct packed {
    logic                 line_valid;
    logic [DB_LINE_W-1:0] line;
    logic                 direct;
    dat_out_op_e          data_op;
  } read_payload_t;

  typedef struct packed {
    logic [DB_LINE_W-1:0] line;
    logic                 partial;
    logic                 release_line;
  } write_payload_t;

  line_payload_t [TRACKERS-1:0] line_payload;
  snoop_payload_t [TRACKERS-1:0] snoop_payload;
  read_payload_t [TRACKERS-1:0] read_payload;
  data_payload_t [TRACKERS-1:0] data_payload;
  rsp_out_msg_t [TRACKERS-1:0] rsp_payload;
  write_payload_t [TRACKERS-1:0] write_payload;
  alu_payload_t [TRACKERS-1:0] alu_payload;
  io_payload_t [TRACKERS-1:0] io_payload;
  logic [TRACKERS-1:0][DB_LINE_W-1:0] release_payload;

  logic [TRACKERS-1:0] line_request;
  logic [TRACKERS-1:0] snoop_request;
  logic [TRACKERS-1:0] read_request;
  logic [TRACKERS-1:0] data_request;
  logic [TRACKERS-1:0] rsp_request;
  logic [TRACKERS-1:0] write_request;
  logic [TRACKERS-1:0] alu_request;
  logic [TRACKERS-1:0] io_request;
  logic [TRACKERS-1:0] release_request;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      line_request[t] = view[t].req_line;
      snoop_request[t] = view[t].req_snoop;
      read_request[t] = view[t].req_read;
      data_request[t] = view[t].req_data;
      rsp_request[t] = view[t].req_rsp;
      write_request[t] = view[t].req_write;
      alu_request[t] = view[t].req_alu && alu_allowed;
      io_request[t] = view[t].req_io;
      release_request[t] = view[t].req_release;

      line_payload[t].bind_line = view[t].bind_line;
      line_payload[t].line = view[t].bind_target;

      snoop_payload[t].opcode = view[t].snoop_op;
      snoop_payload[t].fwd_home = (view[t].snoop_op != SNP_INVALIDATE) && view[t].fwd_home;
      snoop_payload[t].owner_valid = view[t].owner_valid;

      data_payload[t].opcode = view[t].data_op;
      data_payload[t].dst = view[t].requester[CLUSTER_W-1:0];
      data_payload[t].txn_id = view[t].txn_id;
      data_payload[t].line = view[t].line;
      data_payload[t].error = view[t].data_error;
      data_payload[t].release_line = view[t].data_release;

      read_payload[t].line_valid = view[t].line_valid;
      read_payload[t].line = view[t].line;
      read_payload[t].direct = view[t].read_direct;
      read_payload[t].data_op = view[t].data_op;

      rsp_payload[t] = '0;
      rsp_payload[t].opcode = view[t].rsp_op;
      rsp_payload[t].dst = view[t].requester[CLUSTER_W-1:0];
      rsp_payload[t].txn_id = view[t].txn_id;
      rsp_payload[t].hid = view[t].rsp_hid;

      write_payload[t].line = view[t].line;
      write_payload[t].partial = view[t].write_partial;
      write_payload[t].release_line = view[t].write_release;

      alu_payload[t].line = view[t].line;
      alu_payload[t].op = view[t].amo_op;
      alu_payload[t].size = view[t].amo_size;
      alu_payload[t].offset = view[t].offset;

      io_payload[t].io_tag = view[t].io_tag;
      io_payload[t].error = view[t].io_error;

      release_payload[t] = view[t].line;
    end
  end

  logic line_out_valid;
  logic snoop_out_valid;
  logic read_out_valid;
  logic rsp_out_valid;
  logic write_out_valid;
  logic io_out_valid;
  logic release_out_valid;
  line_payload_t line_out;
  snoop_payload_t snoop_out;
  read_payload_t read_out;
  data_payload_t data_payload_out;
  write_payload_t write_out;
  alu_payload_t alu_payload_out;
  io_payload_t io_out;
  logic [DB_LINE_W-1:0] release_out;
  logic [TRACKER_W-1:0] line_out_index;
  logic [TRACKER_W-1:0] snoop_out_index;
  logic [TRACKER_W-1:0] read_out_index;
  logic [TRACKER_W-1:0] data_out_index;
  logic [TRACKER_W-1:0] rsp_out_index;
  rsp_out_msg_t rsp_selected;
  logic [TRACKER_W-1:0] write_out_index;
  logic [TRACKER_W-1:0] alu_out_index;
  logic [TRACKER_W-1:0] io_out_index;
  logic [TRACKER_W-1:0] release_out_index;

  // only the alu arbiter uses its load stage, for the operand store read
  /* verilator lint_off PINCONNECTEMPTY */
  mhn_trk_action_arb #(
      .N(TRACKERS),
      .WIDTH($bits(line_payload_t))
  ) u_line_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(line_request),
      .payload(line_payload),
      .pick(line_pick),
      .load_valid(),
      .load_index(),
      .out_valid(line_out_valid),
      .out_payload(line_out),
      .out_index(line_out_index),
      .out_ready(db_trk_alloc_ready)
  );

  mhn_trk_action_arb #(
      .N(TRACKERS),
      .WIDTH($bits(snoop_payload_t))
  ) u_snoop_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(snoop_request),
      .payload(snoop_payload),
      .pick(snoop_pick),
      .load_valid(line_load_valid[LINE_SNOOP]),
      .load_index(line_load_index[LINE_SNOOP]),
      .out_valid(snoop_out_valid),
      .out_payload(snoop_out),
      .out_index(snoop_out_index),
      .out_ready(snp_trk_req_ready)
  );

  mhn_trk_action_arb #(
      .N(TRACKERS),
      .WIDTH($bits(read_payload_t))
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(read_request),
      .payload(read_payload),
      .pick(read_pick),
      .load_valid(line_load_valid[LINE_READ]),
      .load_index(line_load_index[LINE_READ]),
      .out_valid(read_out_valid),
      .out_payload(read_out),
      .out_index(read_out_index),
      .out_ready(mem_trk_rd_ready)
  );

  mhn_trk_action_arb #(
      .N(TRACKERS),
      .WIDTH($bits(data_payload_t))
  ) u_data_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(data_request),
      .payload(data_payload),
      .pick(data_pick),
      .load_valid(),
      .load_index(),
      .out_valid(data_out_valid),
      .out_payload(data_payload_out),
      .out_index(data_out_index),
      .out_ready(data_out_ready)
  );

  mhn_trk_action_arb #(
      .N(TRACKERS),
      .WIDTH($bits(rsp_out_msg_t))
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(rsp_request),
      .payload(rsp_payload),
      .pick(rsp_pick),
      .load_valid(),
      .load_index(),
      .out_valid(rsp_out_valid),
      .out_payload(rsp_selected),
      .out_index(rsp_out_index),
      .out_ready(ing_trk_rsp_ready)
  );

  mhn_trk_action_arb #(
      .N(TRACKERS),
      .WIDTH($bits(write_payload_t))
  ) u_write_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(write_request),
      .payload(write_payload),
      .pick(write_pick),
      .load_valid(line_load_valid[LINE_WRITE]),
      .load_index(line_load_index[LINE_WRITE]),
      .out_valid(write_out_valid),
      .out_payload(write_out),
      .out_index(write_out_index),
      .out_ready(mem_trk_wr_ready)
  );

  mhn_trk_action_arb #(
      .N(TRACKERS),
      .WIDTH($bits(alu_payload_t))
  ) u_alu_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(alu_request),
      .payload(alu_payload),
      .pick(alu_pick),
      .load_valid(alu_load_valid),
      .load_index(alu_load_index),
      .out_valid(alu_out_valid),
      .out_payload(alu_payload_out),
      .out_index(alu_out_index),
      .out_ready(alu_out_ready)
  );

  mhn_trk_action_arb #(
      .N(TRACKERS),
      .WIDTH($bits(io_payload_t))
  ) u_io_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(io_request),
      .payload(io_payload),
      .pick(io_pick),
      .load_valid(),
      .load_index(),
      .out_valid(io_out_valid),
      .out_payload(io_out),
      .out_index(io_out_index),
      .out_ready(1'b1)
  );

  mhn_trk_action_arb #(
      .N(TRACKERS),
      .WIDTH(DB_LINE_W)
  ) u_release_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(release_request),
      .payload(release_payload),
      .pick(release_pick),
      .load_valid(),
      .load_index(),
      .out_valid(release_out_valid),
      .out_payload(release_out),
      .out_index(release_out_index),
      .out_ready(1'b1)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // unit outputs
  always_comb begin
    trk_snp_req = '0;
    trk_snp_req.hid = TXN_W'(snoop_out_index);
    trk_snp_req.opcode = snoop_out.opcode;
    trk_snp_req.targets = decision_read.targets;
    trk_snp_req.line_addr = line_read[LINE_SNOOP].line_addr;
    trk_snp_req.fwd_home = snoop_out.fwd_home;
    if ((snoop_out.opcode != SNP_INVALIDATE) && !snoop_out.fwd_home) begin
      trk_snp_req.fwd_cluster = line_read[LINE_SNOOP].cluster;
      trk_snp_req.fwd_txn_id  = line_read[LINE_SNOOP].txn_id;
    end
    trk_snp_req.owner_valid = snoop_out.owner_valid;
    trk_snp_req.owner = decision_read.owner;

    data_out = '0;
    data_out.opcode = data_payload_out.opcode;
    data_out.dst = data_payload_out.dst;
    data_out.txn_id = data_payload_out.txn_id;
    data_out.hid = TXN_W'(data_out_index);
    data_out.source = DATSRC_LINE;
    data_out.line = data_payload_out.line;
    data_out.error = data_payload_out.error;
    data_out.release_line = data_payload_out.release_line;

    trk_mem_wr = '0;
    trk_mem_wr.io_write = line_read[LINE_WRITE].io_write;
    trk_mem_wr.io_tag = line_read[LINE_WRITE].io_tag;
    trk_mem_wr.hid = TXN_W'(write_out_index);
    trk_mem_wr.line_addr = line_read[LINE_WRITE].line_addr;
    trk_mem_wr.line = write_out.line;
    trk_mem_wr.partial = write_out.partial;
    trk_mem_wr.release_line = write_out.release_line;

    trk_mem_rd = '0;
    trk_mem_rd.hid = TXN_W'(read_out_index);
    trk_mem_rd.line_addr = line_read[LINE_READ].line_addr;
    trk_mem_rd.line_valid = read_out.line_valid;
    trk_mem_rd.line = read_out.line;
    trk_mem_rd.direct = read_out.direct;
    if (read_out.direct) begin
      trk_mem_rd.direct_cmd.opcode = read_out.data_op;
      trk_mem_rd.direct_cmd.dst = line_read[LINE_READ].cluster;
      trk_mem_rd.direct_cmd.txn_id = line_read[LINE_READ].txn_id;
      trk_mem_rd.direct_cmd.hid = TXN_W'(read_out_index);
      trk_mem_rd.direct_cmd.source = DATSRC_LINE;
      trk_mem_rd.direct_cmd.line = read_out.line;
      trk_mem_rd.direct_cmd.release_line = 1'b1;
    end

    trk_db_alloc = '0;
    trk_db_alloc.valid = line_out_valid;
    trk_db_alloc.hid = TXN_W'(line_out_index);
    trk_db_alloc.bind_line = line_out.bind_line;
    trk_db_alloc.line = line_out.line;

    trk_io_done = '0;
    trk_io_done.valid = io_out_valid;
    trk_io_done.io_tag = io_out.io_tag;
    trk_io_done.error = io_out.error;

    trk_db_release = '0;
    trk_db_release.valid = release_out_valid;
    trk_db_release.line = release_out;

    // the data of a writeback that names its own home id is expected by the ack collector
    trk_snp_expect_data = '0;
    trk_snp_expect_data.valid = rsp_out_valid && ing_trk_rsp_ready &&
        (trk_ing_rsp.opcode == RSPO_WB_PULL) && (trk_ing_rsp.hid == TXN_W'(rsp_out_index));
    trk_snp_expect_data.hid = trk_ing_rsp.hid;
  end

  assign trk_snp_req_valid = snoop_out_valid;
  assign trk_mem_rd_valid  = read_out_valid;
  assign trk_mem_wr_valid  = write_out_valid;
  assign trk_ing_rsp_valid = rsp_out_valid;

  // the trace takes the record's line from the sending tracker
  always_comb begin
    trk_ing_rsp = rsp_selected;
    trk_ing_rsp.sender = TXN_W'(rsp_out_index);
  end

  always_comb begin
    alu_out = '0;
    alu_out.hid = TXN_W'(alu_out_index);
    alu_out.line = alu_payload_out.line;
    alu_out.op = alu_payload_out.op;
    alu_out.size = alu_payload_out.size;
    alu_out.offset = alu_payload_out.offset;
  end

  // handshakes back to the trackers

  assign line_sent  = index_decode(line_out_valid && db_trk_alloc_ready, line_out_index);
  assign snoop_sent = index_decode(snoop_out_valid && snp_trk_req_ready, snoop_out_index);
  assign read_sent  = index_decode(read_out_valid && mem_trk_rd_ready, read_out_index);
  assign data_sent  = index_decode(data_out_valid && data_out_ready, data_out_index);

  // a response counts as sent when it leaves RSP out, not when ingress takes
  // it, because a Comp or Nack that retires its tracker early lets the next
  // transaction on the line overtake it. ingress keeps the order of the
  // tracker's messages, so their indices wait here in the same order.
  logic rsp_left_valid;
  logic [TRACKER_W-1:0] rsp_left_index;

  mhn_fifo #(
      .WIDTH(TRACKER_W),
      .DEPTH(RSP_IN_FLIGHT)
  ) u_rsp_in_flight (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_out_valid && ing_trk_rsp_ready),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data(rsp_out_index),
      .out_valid(rsp_left_valid),
      .out_ready(ing_trk_rsp_left),
      .out_data(rsp_left_index),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rsp_sent = index_decode(rsp_left_valid && ing_trk_rsp_left, rsp_left_index);
  assign write_sent = index_decode(write_out_valid && mem_trk_wr_ready, write_out_index);
  assign io_sent = index_decode(io_out_valid, io_out_index);
  assign release_sent = index_decode(release_out_valid, release_out_index);

endmodule
