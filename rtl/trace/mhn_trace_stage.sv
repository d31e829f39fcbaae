module mhn_trace_stage
  import mhn_pkg::*;
  import mhn_trace_pkg::*;
  import mhn_trace_stage_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // carried fields of the taps, registered one cycle after their handshake,
    // and what completes them
    input tap_carry_t [TAPS-1:0] tap_carries,
    input logic [CLUSTERS-1:0] snoop_targets,
    input trace_info_t [TAPS-1:0] infos,
    input logic [TIMESTAMP_W-1:0] stamp,

    // placement from mhn_trace_capture
    input logic [SOURCES-1:0] valid_s2_q,
    input logic [SOURCES-1:0][STAGE_LANE_W-1:0] amounts,
    input logic marker_error,
    input logic [STAGE_LANES-1:0] lane_write,
    input logic [STAGE_LANES-1:0] lane_row,

    // error flag of a waiting REQ record
    input logic req_patch,
    input logic [STAGE_PTR_W-1:0] req_patch_position,
    input logic req_patch_error,

    // head pair
    input logic [STAGE_PAIR_W-1:0] head_pair_q,
    input logic [STAGE_COUNT_W-1:0] count_q,
    input logic [1:0] pop_count,
    output record_carry_t head_carry,
    output record_carry_t next_carry
);

  // s1: complete each tap's carried fields
  carry_t [TAPS-1:0] carry_s1;

  always_comb begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      carry_s1[tap] = '{
          snoop: 1'b0,
          payload: TRACE_HASH_FIELD ? PAYLOAD_W'(tap_carries[tap].hash) : '0,
          state_after: tap_carries[tap].state_after,
          state_before: tap_carries[tap].state_before,
          error: tap_carries[tap].error,
          txn_id: tap_carries[tap].txn_id,
          point: tap_carries[tap].point
      };
      if (infos[tap].given) begin
        carry_s1[tap].state_before = infos[tap].state_before;
        carry_s1[tap].state_after  = infos[tap].state_after;
      end
    end

    // a snoop carries no data, so its targets travel in the hash bits
    carry_s1[TAP_SNP].snoop   = 1'b1;
    carry_s1[TAP_SNP].payload = PAYLOAD_W'(snoop_targets);
  end

  // s2 registers, in buffer order, with the stamp every record of the cycle
  // shares
  carry_t [SOURCES-1:0] carry_s2_q;
  logic [TIMESTAMP_W-1:0] time_s2_q;

  always_ff @(posedge clk) begin
    carry_s2_q[SOURCE_MARKER] <= '0;
    for (int unsigned order = 0; order < ORDERED_TAPS; order++) begin
      carry_s2_q[order+1] <= carry_s1[TAP_ORDER[order]];
    end
    time_s2_q <= stamp;
  end

  // s2: the marker's own fields
  carry_t [SOURCES-1:0] carry_s2;

  always_comb begin
    carry_s2 = carry_s2_q;
    carry_s2[SOURCE_MARKER].point = POINT_ACCEPT;
    carry_s2[SOURCE_MARKER].error = marker_error;
  end

  // the rotate network of mhn_trace_capture, over the carried fields
  typedef struct packed {
    logic                    valid;
    logic [STAGE_LANE_W-1:0] amount;
    carry_t                  fields;
  } lane_t;

  typedef lane_t [STAGE_LANES-1:0] lanes_t;

  function automatic lanes_t rotate_level(input lanes_t lanes, input int unsigned level);
    lanes_t result;
    for (int unsigned lane = 0; lane < STAGE_LANES; lane++) begin
      lane_t from;
      from = lanes[(lane+STAGE_LANES-(1<<level))%STAGE_LANES];
      if (from.valid && from.amount[level]) begin
        result[lane] = from;
      end else begin
        result[lane] = lanes[lane];
        result[lane].valid = lanes[lane].valid && !lanes[lane].amount[level];
      end
    end
    return result;
  endfunction

  lanes_t lanes_entry;
  lanes_t lanes_level1;
  lanes_t lanes_level2;
  lanes_t lanes_level3;
  lanes_t lanes_level4;
  lanes_t lanes_placed;

  always_comb begin
    lanes_entry = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      lanes_entry[source].valid  = valid_s2_q[source];
      lanes_entry[source].fields = carry_s2[source];
      lanes_entry[source].amount = amounts[source];
    end
    lanes_level1 = rotate_level(lanes_entry, 0);
    lanes_level2 = rotate_level(lanes_level1, 1);
    lanes_level3 = rotate_level(lanes_level2, 2);
    lanes_level4 = rotate_level(lanes_level3, 3);
    lanes_placed = rotate_level(lanes_level4, 4);
  end

  // packed, so synthesis keeps the staging rows in flops rather than
  // inferring a memory the layout flow would refuse
  carry_entry_t [1:0][STAGE_LANES-1:0] stage_q;

  // each entry compares its own row and lane, because a write through a
  // computed position would shift the whole array
  always_ff @(posedge clk) begin
    for (int unsigned row = 0; row < 2; row++) begin
      for (int unsigned lane = 0; lane < STAGE_LANES; lane++) begin
        if (lane_write[lane] && lane_row[lane] == row[0]) begin
          stage_q[row][lane] <= '{
              fields: lanes_placed[lane].fields,
              stamp_low: time_s2_q[STAMP_LOW_W-1:0]
          };
        end
        if (req_patch && req_patch_position == {row[0], STAGE_LANE_W'(lane)}) begin
          stage_q[row][lane].fields.error <= req_patch_error;
        end
      end
    end
  end

  // record bits of a staged entry outside its route fields
  function automatic record_carry_t carry_unpack(input carry_t fields,
                                                 input logic [TIMESTAMP_W-1:0] timestamp);
    logic [REC_BASE_W+4+HASH_W-1:REC_ERROR_LSB] upper;
    upper = '0;
    upper[REC_ERROR_LSB] = fields.error;
    upper[REC_TIME_LSB+:TIMESTAMP_W] = timestamp;
    if (fields.snoop) begin
      upper[REC_TARGETS_LSB+:CLUSTERS] = fields.payload[CLUSTERS-1:0];
    end
    if (TRACE_STATE_FIELDS) begin
      upper[REC_STATE_LSB+:4] = {fields.state_after, fields.state_before};
    end
    if (TRACE_HASH_FIELD && !fields.snoop) begin
      upper[REC_HASH_LSB+:HASH_W] = HASH_W'(fields.payload);
    end
    return '{upper: upper[RECORD_W-1:REC_ERROR_LSB], txn_id: fields.txn_id, point: fields.point};
  endfunction

  // head pair, read with one mux
  carry_entry_t [1:0] head_pair;
  logic [TIMESTAMP_W-1:0] head_stamp_q;
  logic [TIMESTAMP_W-1:0] next_stamp;

  assign head_pair = {
    stage_q[head_pair_q[STAGE_PAIR_W-1]][{head_pair_q[STAGE_LANE_W-2:0], 1'b1}],
    stage_q[head_pair_q[STAGE_PAIR_W-1]][{head_pair_q[STAGE_LANE_W-2:0], 1'b0}]
  };
  assign head_carry = carry_unpack(head_pair[0].fields, head_stamp_q);
  assign next_carry = carry_unpack(head_pair[1].fields, next_stamp);

  // timestamps rebuilt from their low bits, except the head's, which can
  // wait alone without bound and so keeps its full stamp from when it became
  // the head
  logic [STAGE_PAIR_W-1:0] after_pair;
  logic [ STAMP_LOW_W-1:0] after_stamp_low;

  assign after_pair = head_pair_q + 1'b1;
  assign after_stamp_low = stage_q[after_pair[STAGE_PAIR_W-1]][{
    after_pair[STAGE_LANE_W-2:0], 1'b0
  }].stamp_low;
  assign next_stamp = stamp_expand(head_pair[1].stamp_low, time_s2_q);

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
