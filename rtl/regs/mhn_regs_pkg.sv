package mhn_regs_pkg;

  import mhn_pkg::*;

  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;

  typedef logic [APB_ADDR_W-1:0] reg_offset_t;

  // status and interrupts
  localparam reg_offset_t REG_STATUS = 16'h0000;
  localparam reg_offset_t REG_BUILD = 16'h0004;
  localparam reg_offset_t REG_IRQ_STATUS = 16'h0008;
  localparam reg_offset_t REG_IRQ_ENABLE = 16'h000C;
  localparam reg_offset_t REG_ID = 16'h0014;
  localparam reg_offset_t REG_BUFFERS = 16'h0018;

  // admission and partitions
  localparam reg_offset_t REG_REQUESTER_CFG = 16'h0100;
  localparam reg_offset_t REG_CLASS_WEIGHT = 16'h0180;
  localparam reg_offset_t REG_BURST_ALLOWANCE = 16'h0184;
  localparam reg_offset_t REG_WAY_MASK = 16'h0200;
  localparam reg_offset_t REG_SHARED_CAP = 16'h0220;

  // ras log
  localparam reg_offset_t REG_SF_CE_STATUS = 16'h0400;
  localparam reg_offset_t REG_SF_CE_LOCATION = 16'h0404;
  localparam reg_offset_t REG_SF_UE_STATUS = 16'h0410;
  localparam reg_offset_t REG_SF_UE_LOCATION = 16'h0414;
  localparam reg_offset_t REG_MEM_STATUS = 16'h0420;
  localparam reg_offset_t REG_MEM_ADDR_LO = 16'h0424;
  localparam reg_offset_t REG_MEM_ADDR_HI = 16'h0428;
  localparam reg_offset_t REG_MEM_INFO = 16'h042C;
  localparam reg_offset_t REG_PROTO_STATUS = 16'h0430;
  localparam reg_offset_t REG_PROTO_INFO = 16'h0434;
  localparam reg_offset_t REG_PROTO_ADDR_LO = 16'h0438;
  localparam reg_offset_t REG_PROTO_ADDR_HI = 16'h043C;
  localparam reg_offset_t REG_CFG_STATUS = 16'h0440;
  localparam reg_offset_t REG_CFG_INFO = 16'h0444;

  // identification
  localparam logic [15:0] ID_PART_NUMBER = 16'h4D48;
  localparam logic [7:0] ID_VERSION_MAJOR = 8'd0;
  localparam logic [7:0] ID_VERSION_MINOR = 8'd9;

  // trace block, forwarded to the trace unit
  localparam logic [APB_ADDR_W-TRACE_REG_ADDR_W-1:0] TRACE_BLOCK = 4'h1;

  // interrupt status bits
  localparam int unsigned IRQ_BITS = 11;
  localparam int unsigned IRQ_SF_CORRECTED = 0;
  localparam int unsigned IRQ_SF_UNCORRECTED = 1;
  localparam int unsigned IRQ_MEM_READ = 2;
  localparam int unsigned IRQ_MEM_WRITE = 3;
  localparam int unsigned IRQ_POISON_FULL = 4;
  localparam int unsigned IRQ_PROTOCOL = 5;
  localparam int unsigned IRQ_CONFIG = 6;
  localparam int unsigned IRQ_TRACE_TRIGGERED = 8;
  localparam int unsigned IRQ_TRACE_FROZEN = 9;
  localparam int unsigned IRQ_TRACE_OVERFLOW = 10;
  localparam logic [IRQ_BITS-1:0] IRQ_MASK = 11'h77F;

  // ras log status register
  localparam int unsigned LOG_COUNT_W = 16;
  localparam int unsigned LOG_VALID = 0;
  localparam int unsigned LOG_OVERFLOW = 1;
  localparam int unsigned LOG_POISON_LOST = 2;
  localparam int unsigned LOG_COUNT_LSB = 16;

  // log entries, in the layout of their detail registers
  localparam int unsigned SF_SET_FIELD_W = 12;
  localparam int unsigned SF_SYNDROME_W = SF_ECC_W;
  localparam int unsigned PROTO_INFO_W = 24;
  localparam int unsigned CFG_INFO_W = 7;

  typedef struct packed {
    logic [SF_SYNDROME_W-1:0]  syndrome;
    logic [SF_WAY_W-1:0]       way;
    logic [SF_SET_FIELD_W-1:0] set;
  } sf_log_t;

  typedef struct packed {
    logic                   channel;
    logic [1:0]             resp;
    logic [LINE_ADDR_W-1:0] line_addr;
  } mem_log_t;

  typedef struct packed {
    logic [PROTO_INFO_W-1:0] info;
    logic [LINE_ADDR_W-1:0]  line_addr;
  } proto_log_t;

  // ras sources in the order errors of one cycle are logged, then the
  // configuration errors of an APB write
  localparam int unsigned LOG_EVENTS = RAS_SOURCES + 1;
  localparam int unsigned LOG_EVENT_INTERNAL = RAS_SOURCES;

  function automatic int unsigned log_source(input int unsigned slot);
    unique case (slot)
      0: return RAS_SRC_INGRESS;
      1: return RAS_SRC_SNOOP;
      2: return RAS_SRC_TRACKER;
      3: return RAS_SRC_SNOOP_LANE1;
      4: return RAS_SRC_TRACKER_LANE1;
      5: return RAS_SRC_DATA;
      6: return RAS_SRC_FILTER;
      default: return RAS_SRC_MEMORY;
    endcase
  endfunction

endpackage
