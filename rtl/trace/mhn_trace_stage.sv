module mhn_trace_stage
  import mhn_pkg::*;
  import mhn_trace_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // lane writes from the placement network
    input logic [STAGE_LANES-1:0] lane_write,
    input logic [STAGE_LANES-1:0] lane_row,
    input logic [STAGE_LANES-1:0][STAGE_RECORD_W-1:0] lane_records,

    // error flag of a waiting REQ record
    input logic req_patch,
    input logic [STAGE_PTR_W-1:0] req_patch_position,
    input logic req_patch_error,

    // head pair
    input logic [STAGE_PAIR_W-1:0] head_pair_q,
    input logic [STAGE_COUNT_W-1:0] count_q,
    input logic [1:0] pop_count,
    input logic [TIMESTAMP_W-1:0] time_s2_q,
    output logic [RECORD_W-1:0] head_record,
    output logic [RECORD_W-1:0] next_record
);

  // packed, so synthesis keeps the staging rows in flops rather than
  // inferring a memory the layout flow would refuse
  logic [1:0][STAGE_LANES-1:0][STAGE_RECORD_W-1:0] stage_q;

  // each entry compares its own row and lane, because a write through a
  // computed position would shift the whole array
  always_ff @(posedge clk) begin
    for (int unsigned row = 0; row < 2; row++) begin
      for (int unsigned lane = 0; lane < STAGE_LANES; lane++) begin
        if (lane_write[lane] && lane_row[lane] == row[0]) begin
          stage_q[row][lane] <= lane_records[lane];
        end
        if (req_patch && req_patch_position == {row[0], STAGE_LANE_W'(lane)}) begin
          stage_q[row][lane][REC_ERROR_LSB] <= req_patch_error;
        end
      end
    end
  end

  // head pair, read with one mux
  logic [1:0][STAGE_RECORD_W-1:0] head_pair;
  logic [TIMESTAMP_W-1:0] head_stamp_q;
  logic [TIMESTAMP_W-1:0] next_stamp;

  assign head_pair = {
    stage_q[head_pair_q[STAGE_PAIR_W-1]][{head_pair_q[STAGE_LANE_W-2:0], 1'b1}],
    stage_q[head_pair_q[STAGE_PAIR_W-1]][{head_pair_q[STAGE_LANE_W-2:0], 1'b0}]
  };
  assign head_record = stage_unpack(head_pair[0], head_stamp_q);
  assign next_record = stage_unpack(head_pair[1], next_stamp);

  // timestamps rebuilt from their low bits, except the head's, which can
  // wait alone without bound and so keeps its full stamp from when it became
  // the head
  logic [STAGE_PAIR_W-1:0] after_pair;
  logic [ STAMP_LOW_W-1:0] after_stamp_low;

  assign after_pair = head_pair_q + 1'b1;
  assign after_stamp_low = stage_q[after_pair[STAGE_PAIR_W-1]][{
    after_pair[STAGE_LANE_W-2:0], 1'b0
  }][REC_TIME_LSB+:STAMP_LOW_W];
  assign next_stamp = stamp_expand(head_pair[1][REC_TIME_LSB+:STAMP_LOW_W], time_s2_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_stamp_q <= '0;
    end else if (count_q == STAGE_COUNT_W'(pop_count)) begin
      head_stamp_q <= time_s2_q;
    end else if (pop_count == 2'd2) begin
      head_stamp_q <= stamp_expand(after_stamp_low, time_s2_q);
    end
  end

endmodule
