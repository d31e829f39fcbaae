package mhn_io_pkg;

  import mhn_pkg::*;

  localparam int unsigned IO_ENTRIES = IO_DB_LINES;
  localparam int unsigned IO_ENTRY_W = $clog2(IO_ENTRIES);
  localparam int unsigned IO_BURSTS = 8;
  localparam int unsigned IO_BURST_W = $clog2(IO_BURSTS);
  localparam int unsigned IO_BEATS_W = 9;
  localparam int unsigned IO_LANE_W = $clog2(IO_STRB_W);
  localparam int unsigned IO_CHUNKS = LINE_BYTES / IO_STRB_W;
  localparam int unsigned IO_CHUNK_W = $clog2(IO_CHUNKS);
  localparam int unsigned IO_LINE_COUNT_W = 7;

  // trace message types of the i/o port
  localparam logic [TRACE_TYPE_W-1:0] TRC_IO_READ_ONCE = 6'h1C;
  localparam logic [TRACE_TYPE_W-1:0] TRC_IO_WRITE_UNIQUE = 6'h1D;
  localparam logic [TRACE_TYPE_W-1:0] TRC_IO_READ_DATA = 6'h1E;
  localparam logic [TRACE_TYPE_W-1:0] TRC_IO_WRITE_RESPONSE = 6'h1F;
  localparam logic [TRACE_TYPE_W-1:0] TRC_IO_REFUSAL = 6'h33;
  localparam logic [TRACE_TYPE_W-1:0] TRC_IO_CREDIT = 6'h34;

  // line entry life
  typedef enum logic [2:0] {
    ENTRY_GATHER,
    ENTRY_READY,
    ENTRY_OFFERED,
    ENTRY_REFUSED,
    ENTRY_ACCEPTED,
    ENTRY_DONE,
    ENTRY_READING
  } io_entry_state_e;

  typedef struct packed {
    logic [IO_ID_W-1:0] id;
    logic [ADDR_W-1:0]  addr;
    logic [7:0]         len;
    logic [2:0]         size;
    logic [1:0]         burst;
  } io_command_t;

  // the beats of one burst that fall in one line, in beat order
  typedef struct packed {
    logic [LINE_OFFSET_W-1:0] start;
    logic [IO_BEATS_W-1:0]    beats;
    logic [2:0]               size;
    logic                     fixed;
    logic [LINE_OFFSET_W-1:0] wrap_mask;
    logic                     last;
  } io_segment_t;

  typedef struct packed {
    logic [IO_ID_W-1:0]     id;
    logic [LINE_ADDR_W-1:0] line_addr;
    io_segment_t            segment;
    logic                   first;
  } io_split_t;

  // next beat address within a line
  function automatic logic [LINE_OFFSET_W-1:0] beat_next(input logic [LINE_OFFSET_W-1:0] offset,
                                                         input logic [2:0] size, input logic fixed,
                                                         input logic [LINE_OFFSET_W-1:0] wrap_mask);
    logic [LINE_OFFSET_W-1:0] size_mask;
    logic [LINE_OFFSET_W-1:0] stepped;
    size_mask = LINE_OFFSET_W'((1 << size) - 1);
    stepped   = (offset & ~size_mask) + (LINE_OFFSET_W'(1) << size);
    return fixed ? offset : ((offset & ~wrap_mask) | (stepped & wrap_mask));
  endfunction

  // byte lanes a beat addresses, from its address up to the end of its
  // size-aligned container
  function automatic logic [IO_STRB_W-1:0] beat_lanes(input logic [IO_LANE_W-1:0] first_lane,
                                                      input logic [2:0] size);
    logic [  IO_LANE_W:0] aligned_lane;
    logic [IO_STRB_W-1:0] lanes;
    aligned_lane = {1'b0, first_lane & ~IO_LANE_W'((1 << size) - 1)};
    for (int unsigned lane = 0; lane < IO_STRB_W; lane++) begin
      lanes[lane] = (IO_LANE_W'(lane) >= first_lane) &&
          ((IO_LANE_W + 1)'(lane) < aligned_lane + ((IO_LANE_W + 1)'(1) << size));
    end
    return lanes;
  endfunction

endpackage
