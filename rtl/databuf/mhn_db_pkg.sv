package mhn_db_pkg;

  import mhn_pkg::*;

  // lines kept free for memory fills, which must never wait on a reservation
  localparam int unsigned FILL_RESERVE = 4;
  localparam int unsigned FREE_COUNT_W = $clog2(DB_LINES + 1);
  localparam int unsigned LINE_GROUPS = 4;
  localparam int unsigned GROUP_LINES = DB_LINES / LINE_GROUPS;
  localparam int unsigned GROUP_W = $clog2(LINE_GROUPS);

  // reservation ports, in allocation priority after the fill
  localparam int unsigned ALLOC_PORTS = 3;
  localparam int unsigned ALLOC_TRACKER = 0;
  localparam int unsigned ALLOC_SLOT = 1;
  localparam int unsigned ALLOC_IO = 2;

  // release ports
  localparam int unsigned RELEASE_PORTS = 5;
  localparam int unsigned RELEASE_TRACKER = 0;
  localparam int unsigned RELEASE_SLOT = 1;
  localparam int unsigned RELEASE_IO = 2;
  localparam int unsigned RELEASE_MEMORY = 3;
  localparam int unsigned RELEASE_DAT_OUT = 4;

  // read port clients after the merge read
  localparam int unsigned READ_CLIENTS = 4;
  localparam int unsigned READ_DAT_OUT = 0;
  localparam int unsigned READ_MEMORY = 1;
  localparam int unsigned READ_ALU = 2;
  localparam int unsigned READ_IO = 3;

  // write sources after dat in, which always wins
  localparam int unsigned WRITE_SOURCES = 3;
  localparam int unsigned WRITE_FILL = 0;
  localparam int unsigned WRITE_ALU = 1;
  localparam int unsigned WRITE_IO = 2;

  // every direct command holds a line of its own until its DAT out is sent,
  // so a queue of one entry per line never fills
  localparam int unsigned DIRECT_QUEUE_DEPTH = DB_LINES;
  localparam int unsigned OUT_QUEUE_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_QUEUE_DEPTH + 1);

  // dat in channel code in the protocol error info
  localparam logic [1:0] PROTO_CHANNEL_DAT_IN = 2'd2;

  // trace message types
  localparam logic [TRACE_TYPE_W-1:0] TRACE_TYPE_DAT_IN = 6'h13;
  localparam logic [TRACE_TYPE_W-1:0] TRACE_TYPE_DAT_OUT = 6'h28;

  typedef enum logic [1:0] {
    SOURCE_DAT_IN = 2'd0,
    SOURCE_FILL   = 2'd1,
    SOURCE_CLIENT = 2'd2
  } write_source_e;

  // a direct command always sends the word of its line
  typedef struct packed {
    dat_out_op_e          opcode;
    logic [CLUSTER_W-1:0] dst;
    logic [TXN_W-1:0]     txn_id;
    logic [TXN_W-1:0]     hid;
    logic [DB_LINE_W-1:0] line;
    logic                 error;
    logic                 release_line;
  } direct_cmd_t;

  // under: only bytes not yet valid are written, else the mask wins
  typedef struct packed {
    write_source_e        source;
    logic [DB_LINE_W-1:0] line;
    logic [DATA_W-1:0]    data;
    logic [MASK_W-1:0]    mask;
    logic                 under;
    logic                 error;
    logic [TXN_W-1:0]     hid;
    logic                 direct;
    direct_cmd_t          direct_cmd;
  } write_op_t;

  typedef struct packed {
    logic                 valid;
    logic [DB_LINE_W-1:0] line;
    logic [MASK_W-1:0]    mask;
    logic                 error;
  } line_update_t;

  typedef struct packed {
    dat_out_msg_t         msg;
    logic [TXN_W-1:0]     sent_hid;
    logic                 release_line;
    logic [DB_LINE_W-1:0] line;
  } out_entry_t;

  function automatic logic [DATA_W-1:0] byte_select(input logic [MASK_W-1:0] select,
                                                    input logic [DATA_W-1:0] chosen,
                                                    input logic [DATA_W-1:0] other);
    logic [DATA_W-1:0] result;
    for (int unsigned byte_index = 0; byte_index < MASK_W; byte_index++) begin
      result[byte_index*8+:8] = select[byte_index] ? chosen[byte_index*8+:8] :
          other[byte_index*8+:8];
    end
    return result;
  endfunction

endpackage
