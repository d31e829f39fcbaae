package mhn_mem_pkg;

  import mhn_pkg::*;

  // reads queue in order behind each ID, deep enough for every tracker to wait
  // on a fill at once. two per ID is the floor, which avoids a zero-width slot
  // pointer in the reduced build.
  localparam int unsigned READS_PER_ID = (TRACKERS / MEM_IDS > 2) ? TRACKERS / MEM_IDS : 2;
  localparam int unsigned READ_SLOT_W = $clog2(READS_PER_ID);
  localparam int unsigned READ_COUNT_W = $clog2(READS_PER_ID + 1);

  localparam int unsigned READ_HOLD_ENTRIES = 8;
  localparam int unsigned HOLD_INDEX_W = $clog2(READ_HOLD_ENTRIES);
  localparam int unsigned WRITE_DATA_DEPTH = 2;
  localparam int unsigned WRITE_DATA_COUNT_W = $clog2(WRITE_DATA_DEPTH + 1);
  localparam int unsigned FILL_QUEUE_DEPTH = 3;
  localparam int unsigned MEM_RAS_DEPTH = 4;
  localparam int unsigned MEM_RAS_COUNT_W = $clog2(MEM_RAS_DEPTH + 1);

  // every transfer is one beat of a whole line
  localparam logic [7:0] AXI_LEN_ONE = 8'd0;
  localparam logic [2:0] AXI_SIZE_LINE = 3'd6;
  localparam logic [3:0] AXI_CACHE_NORMAL = 4'b0010;

  // tap slots and trace message types
  localparam int unsigned MEM_TAP_AR = 0;
  localparam int unsigned MEM_TAP_AW = 1;
  localparam int unsigned MEM_TAP_R = 2;
  localparam int unsigned MEM_TAP_B = 3;
  localparam logic [TRACE_TYPE_W-1:0] TRACE_TYPE_MEM_AR = 6'h2C;
  localparam logic [TRACE_TYPE_W-1:0] TRACE_TYPE_MEM_R = 6'h2D;
  localparam logic [TRACE_TYPE_W-1:0] TRACE_TYPE_MEM_AW = 6'h2E;
  localparam logic [TRACE_TYPE_W-1:0] TRACE_TYPE_MEM_B = 6'h2F;

  // memory error info: response, and the channel in bit 4
  localparam int unsigned RAS_CHANNEL_BIT = 4;

  // what a read remembers until its R. a direct read keeps only the fields
  // of its dat out command that the hid and the line do not give.
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [TXN_W-1:0]       hid;
    logic                   line_valid;
    logic [DB_LINE_W-1:0]   db_line;
    logic                   direct;
    dat_out_op_e            direct_opcode;
    logic [CLUSTER_W-1:0]   direct_dst;
    logic [TXN_W-1:0]       direct_txn_id;
    logic                   poisoned;
  } read_context_t;

  // what a write remembers until its B
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [TXN_W-1:0]       hid;
    logic [DB_LINE_W-1:0]   db_line;
    logic                   partial;
    logic                   release_line;
    logic                   io_write;
    logic [IO_TAG_W-1:0]    io_tag;
    trace_note_t            note;
  } write_context_t;

  typedef struct packed {
    logic [MEM_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [TXN_W-1:0]       hid;
    logic [DATA_W-1:0]      data;
    logic [MASK_W-1:0]      strb;
    logic [HASH_W-1:0]      hash;
    trace_note_t            note;
  } write_data_t;

  function automatic logic [DATA_W-1:0] strobe_data(input logic [DATA_W-1:0] data,
                                                    input logic [MASK_W-1:0] strb);
    logic [DATA_W-1:0] result;
    for (int unsigned byte_index = 0; byte_index < MASK_W; byte_index++) begin
      result[byte_index*8+:8] = strb[byte_index] ? data[byte_index*8+:8] : 8'h00;
    end
    return result;
  endfunction

endpackage
