module mhn_io_splitter
  import mhn_pkg::*;
  import mhn_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // bursts
    input logic command_valid,
    output logic command_ready,
    input io_command_t command,

    // line segments
    output logic split_valid,
    input logic split_ready,
    output io_split_t split
);

  localparam int unsigned REGION_W = 9;

  logic busy_q;
  logic [IO_ID_W-1:0] id_q;
  logic [ADDR_W-1:0] addr_q;
  logic [IO_BEATS_W-1:0] beats_left_q;
  logic [2:0] size_q;
  logic fixed_q;
  logic wrap_q;
  logic [REGION_W-1:0] region_mask_q;
  logic first_q;

  // burst decode
  logic [REGION_W-1:0] region_mask;
  logic [REGION_W-1:0] command_beats;
  logic command_fixed;
  logic command_wrap;

  assign command_fixed = (command.burst == AXI_BURST_FIXED);
  assign command_wrap  = (command.burst == AXI_BURST_WRAP);
  assign command_beats = {1'b0, command.len} + 1'b1;
  assign region_mask   = (command_beats << command.size) - 1'b1;

  // current segment
  logic [LINE_OFFSET_W-1:0] size_mask;
  logic [LINE_OFFSET_W:0] to_line_end;
  logic [IO_BEATS_W-1:0] line_beats;
  logic small_wrap;
  logic [IO_BEATS_W-1:0] segment_beats;
  logic segment_last;
  logic [LINE_ADDR_W-1:0] next_line;
  logic [ADDR_W-1:0] next_addr;
  logic [ADDR_W-1:0] region_base;

  assign size_mask = LINE_OFFSET_W'((1 << size_q) - 1);
  assign to_line_end = (LINE_OFFSET_W + 1)'(LINE_BYTES) - {1'b0, addr_q[LINE_OFFSET_W-1:0] & ~size_mask};
  assign line_beats = IO_BEATS_W'(to_line_end >> size_q);
  assign small_wrap = wrap_q && (region_mask_q < REGION_W'(LINE_BYTES));

  always_comb begin
    if (fixed_q || small_wrap || beats_left_q <= line_beats) begin
      segment_beats = beats_left_q;
    end else begin
      segment_beats = line_beats;
    end
  end

  assign segment_last = (segment_beats == beats_left_q);

  // a wrap region wider than a line is line aligned, so the burst wraps at a
  // line boundary
  assign next_line = addr_q[ADDR_W-1:LINE_OFFSET_W] + 1'b1;
  assign region_base = addr_q & ~ADDR_W'(region_mask_q);

  always_comb begin
    next_addr = {next_line, {LINE_OFFSET_W{1'b0}}};
    if (wrap_q && ((next_addr & ADDR_W'(region_mask_q)) == '0)) begin
      next_addr = region_base;
    end
  end

  assign split_valid = busy_q;
  assign split.id = id_q;
  assign split.line_addr = addr_q[ADDR_W-1:LINE_OFFSET_W];
  assign split.first = first_q;
  assign split.segment.start = addr_q[LINE_OFFSET_W-1:0];
  assign split.segment.beats = segment_beats;
  assign split.segment.size = size_q;
  assign split.segment.fixed = fixed_q;
  assign split.segment.wrap_mask = small_wrap ? region_mask_q[LINE_OFFSET_W-1:0] : '1;
  assign split.segment.last = segment_last;

  assign command_ready = !busy_q || (split_ready && segment_last);

  // burst state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (command_ready) begin
      busy_q <= command_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (command_valid && command_ready) begin
      id_q <= command.id;
      addr_q <= command.addr;
      beats_left_q <= command_beats;
      size_q <= command.size;
      fixed_q <= command_fixed;
      wrap_q <= command_wrap;
      region_mask_q <= region_mask;
      first_q <= 1'b1;
    end else if (split_valid && split_ready) begin
      addr_q <= next_addr;
      beats_left_q <= beats_left_q - segment_beats;
      first_q <= 1'b0;
    end
  end

endmodule
