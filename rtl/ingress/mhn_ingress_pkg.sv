package mhn_ingress_pkg;

  import mhn_pkg::*;

  // counter widths
  localparam int unsigned RESERVED_W = $clog2(RESERVED_PER_REQUESTER + 1);
  localparam int unsigned SHARED_W = $clog2(SHARED_TRACKERS + 1);
  localparam int unsigned WAIT_W = TXN_W + 1;
  localparam int unsigned STAGE_COUNT_W = 2;

  // a requester stays active this many cycles after its last message
  localparam int unsigned ACTIVE_CYCLES = 32;
  localparam int unsigned ACTIVE_COUNT_W = $clog2(ACTIVE_CYCLES + 1);

  // queues on rsp out
  localparam int unsigned FORCED_QUEUE_DEPTH = 8;
  localparam int unsigned COMPLETION_QUEUE_DEPTH = 2;
  localparam int unsigned RETRY_COUNT_W = $clog2(RETRY_QUEUE_DEPTH + 1);
  localparam int unsigned FORCED_COUNT_W = $clog2(FORCED_QUEUE_DEPTH + 1);

  localparam int unsigned RSP_SOURCES = 3;
  localparam int unsigned RSP_SOURCE_COMPLETION = 0;
  localparam int unsigned RSP_SOURCE_RETRY = 1;
  localparam int unsigned RSP_SOURCE_GRANT = 2;

  localparam logic [TRACE_TYPE_W-1:0] TRACE_TYPE_RSP_OUT = 6'h20;

  // admission registers as ingress keeps them, the burst allowance aside
  typedef struct packed {
    logic [REQUESTERS-1:0][PARTITION_W-1:0] partition;
    logic [REQUESTERS-1:0][QOS_W-1:0]       qos_class;
    logic [QOS_CLASSES-1:0][WEIGHT_W-1:0]   weight;
    logic [PARTITIONS-1:0][CAP_W-1:0]       cap;
  } ingress_cfg_t;

  localparam ingress_cfg_t INGRESS_CFG_RESET = '{
      partition: '0,
      qos_class: '0,
      weight: {QOS_CLASSES{WEIGHT_W'(1)}},
      cap: {PARTITIONS{CAP_W'(SHARED_TRACKERS)}}
  };

  // protocol error record, laid out as the PROTO_INFO register
  localparam int unsigned PROTO_INFO_W = 24;

  localparam logic [1:0] PROTO_CHANNEL_REQ = 2'd0;


  // one message from REQ or from the i/o slave
  typedef struct packed {
    logic                   from_io;
    req_op_e                opcode;
    logic [REQUESTER_W-1:0] requester;
    logic [TXN_W-1:0]       txn_id;
    logic [ADDR_W-1:0]      addr;
    logic                   credited;
    amo_op_e                amo_op;
    logic                   amo_size;
    logic [OPERAND_W-1:0]   operand;
    logic [IO_TAG_W-1:0]    io_tag;
    logic [DB_LINE_W-1:0]   db_line;
  } ingress_msg_t;

  typedef struct packed {
    logic known;
    logic write_back;
    logic credit_return;
  } msg_class_t;

  // admission outcome of the message in i2, as seen by the tracker pools
  typedef struct packed {
    logic                   valid;
    logic [REQUESTER_W-1:0] requester;
    logic [PARTITION_W-1:0] partition;
    logic                   take_reserved;
    logic                   take_shared;
    logic                   io_shared;
    logic                   spend_credit;
    logic                   return_credit;
    logic                   refuse;
  } admit_event_t;

  typedef struct packed {
    logic                   valid;
    logic [REQUESTER_W-1:0] requester;
  } requester_event_t;

  typedef struct packed {
    logic [CLUSTER_W-1:0]   dst;
    logic [TXN_W-1:0]       txn_id;
    logic [LINE_ADDR_W-1:0] line_addr;
  } retry_entry_t;

  typedef struct packed {
    logic [CLUSTER_W-1:0]   dst;
    logic [TXN_W-1:0]       txn_id;
    logic [TXN_W-1:0]       hid;
    logic [TXN_W-1:0]       inv_hid;
    logic [LINE_ADDR_W-1:0] line_addr;
  } forced_entry_t;

  // message on rsp out with the line it is traced against
  typedef struct packed {
    rsp_out_msg_t           msg;
    logic [LINE_ADDR_W-1:0] line_addr;
  } rsp_out_entry_t;

  function automatic logic [VT_STEP_W-1:0] vt_step(input logic [WEIGHT_W-1:0] weight);
    unique case (weight)
      4'd0, 4'd1: return VT_STEP_W'(4096);
      4'd2: return VT_STEP_W'(2048);
      4'd3: return VT_STEP_W'(1365);
      4'd4: return VT_STEP_W'(1024);
      4'd5: return VT_STEP_W'(819);
      4'd6: return VT_STEP_W'(682);
      4'd7: return VT_STEP_W'(585);
      4'd8: return VT_STEP_W'(512);
      4'd9: return VT_STEP_W'(455);
      4'd10: return VT_STEP_W'(409);
      4'd11: return VT_STEP_W'(372);
      4'd12: return VT_STEP_W'(341);
      4'd13: return VT_STEP_W'(315);
      4'd14: return VT_STEP_W'(292);
      default: return VT_STEP_W'(273);
    endcase
  endfunction

  function automatic logic [WEIGHT_W-1:0] effective_weight(input logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? WEIGHT_W'(1) : weight;
  endfunction

endpackage
