package mhn_snoop_pkg;

  import mhn_pkg::*;

  // one acknowledgment entry per home id, trackers first, then the slots
  localparam int unsigned ACK_ENTRIES = HOME_IDS;
  localparam int unsigned ACK_INDEX_W = $clog2(ACK_ENTRIES);
  localparam int unsigned SNP_QUEUE_DEPTH = 4;

  // rsp in channel code in the protocol error info
  localparam logic [1:0] PROTO_CHANNEL_RSP_IN = 2'd1;

  // trace message types
  localparam logic [TRACE_TYPE_W-1:0] TRACE_TYPE_SNP = 6'h10;
  localparam logic [TRACE_TYPE_W-1:0] TRACE_TYPE_RSP_IN = 6'h14;

  typedef struct packed {
    logic                   known;
    logic [ACK_INDEX_W-1:0] index;
  } ack_index_t;

  // what an acknowledgment of the snoop means, from its opcode and fwd_home
  typedef enum logic [1:0] {
    ACK_INVALIDATE    = 2'd0,
    ACK_FWD_EXCLUSIVE = 2'd1,
    ACK_FWD_SHARED    = 2'd2,
    ACK_FWD_HOME      = 2'd3
  } ack_kind_e;

  // the owner itself is not kept, because an owner is the only target of
  // its snoop, so any pending bit of an owner-valid snoop is the owner's
  typedef struct packed {
    logic [CLUSTERS-1:0] pending;
    logic                in_flight;
    logic                snooped;
    logic                data_pending;
    logic                fwd_miss;
    logic                fwd_dirty;
    logic                data_from_cluster;
    ack_kind_e           kind;
    logic                owner_valid;
  } ack_entry_t;

  // snoop state written once the rule 5 search has answered
  typedef struct packed {
    logic                   valid;
    logic [TXN_W-1:0]       hid;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [CLUSTERS-1:0]    pending;
    ack_kind_e              kind;
    logic                   owner_valid;
    logic                   data_pending;
  } snoop_commit_t;

  function automatic ack_index_t ack_index(input logic [TXN_W-1:0] hid);
    ack_index_t result;
    result = '0;
    if (hid[TXN_W-1]) begin
      if (hid[TXN_W-2:BI_SLOT_W] == '0) begin
        result.known = 1'b1;
        result.index = ACK_INDEX_W'(TRACKERS) + ACK_INDEX_W'(hid[BI_SLOT_W-1:0]);
      end
    end else if (32'(hid) < TRACKERS) begin
      result.known = 1'b1;
      result.index = ACK_INDEX_W'(hid);
    end
    return result;
  endfunction

endpackage
