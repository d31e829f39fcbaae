module mhn_io_gather
  import mhn_pkg::*;
  import mhn_io_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // write segments in aw order
    input logic segment_valid,
    output logic segment_ready,
    input logic [IO_ENTRY_W-1:0] segment_entry,
    /* verilator lint_off UNUSEDSIGNAL */
    // whether the segment ends the burst does not matter to W
    input io_segment_t segment,
    /* verilator lint_on UNUSEDSIGNAL */

    // w channel
    input logic [IO_DATA_W-1:0] s_axi_wdata,
    input logic [IO_STRB_W-1:0] s_axi_wstrb,
    input logic s_axi_wvalid,
    output logic s_axi_wready,

    // gathered lines
    output logic line_valid,
    input logic line_ready,
    output logic [IO_ENTRY_W-1:0] line_entry,
    output logic [DATA_W-1:0] line_data,
    output logic [MASK_W-1:0] line_mask
);

  localparam int unsigned LINE_QUEUE_DEPTH = 2;

  typedef struct packed {
    logic [IO_ENTRY_W-1:0] entry;
    logic [DATA_W-1:0]     data;
    logic [MASK_W-1:0]     mask;
  } gathered_t;

  logic [DATA_W-1:0] image_q;
  logic [MASK_W-1:0] mask_q;
  logic [LINE_OFFSET_W-1:0] offset_q;
  logic [IO_BEATS_W-1:0] count_q;

  // beat placement
  logic [LINE_OFFSET_W-1:0] offset;
  logic [IO_STRB_W-1:0] lanes;
  logic [IO_CHUNK_W-1:0] chunk;
  logic last_beat;
  logic beat_fire;
  logic [DATA_W-1:0] image_next;
  logic [MASK_W-1:0] mask_next;
  logic queue_ready;

  assign offset = (count_q == '0) ? segment.start : offset_q;
  assign lanes = beat_lanes(offset[IO_LANE_W-1:0], segment.size) & s_axi_wstrb;
  assign chunk = offset[LINE_OFFSET_W-1:IO_LANE_W];
  assign last_beat = (count_q + 1'b1 == segment.beats);
  assign s_axi_wready = enable && segment_valid && (!last_beat || queue_ready);
  assign beat_fire = s_axi_wvalid && s_axi_wready;
  assign segment_ready = beat_fire && last_beat;

  // a later beat overwrites the bytes of an earlier one, as a fixed burst needs
  always_comb begin
    image_next = image_q;
    mask_next  = (count_q == '0) ? '0 : mask_q;
    for (int unsigned lane = 0; lane < IO_STRB_W; lane++) begin
      if (lanes[lane]) begin
        image_next[(chunk*IO_STRB_W+lane)*8+:8] = s_axi_wdata[lane*8+:8];
        mask_next[chunk*IO_STRB_W+lane] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (beat_fire) begin
      count_q <= last_beat ? '0 : count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      image_q  <= image_next;
      mask_q   <= mask_next;
      offset_q <= beat_next(offset, segment.size, segment.fixed, segment.wrap_mask);
    end
  end

  // finished lines
  gathered_t queue_in;
  gathered_t queue_out;
  /* verilator lint_off UNUSEDSIGNAL */
  // the ready is enough, occupancy is not needed
  logic [$clog2(LINE_QUEUE_DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_in = '{entry: segment_entry, data: image_next, mask: mask_next};

  mhn_fifo #(
      .WIDTH($bits(gathered_t)),
      .DEPTH(LINE_QUEUE_DEPTH)
  ) u_line_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_fire && last_beat),
      .in_ready(queue_ready),
      .in_data(queue_in),
      .out_valid(line_valid),
      .out_ready(line_ready),
      .out_data(queue_out),
      .count(queue_count)
  );

  assign line_entry = queue_out.entry;
  assign line_data  = queue_out.data;
  assign line_mask  = queue_out.mask;

endmodule
