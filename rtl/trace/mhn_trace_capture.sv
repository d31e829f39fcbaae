module mhn_trace_capture
  import mhn_pkg::*;
  import mhn_trace_pkg::*;
  import mhn_trace_stage_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // route fields of the taps, registered one cycle after their handshake,
    // and what completes them
    input tap_route_t [TAPS-1:0] tap_routes,
    input trace_req_error_t ing_trc_req_error,
    input logic [QUERIES-1:0][LINE_ADDR_W-1:0] query_lines,
    input trace_info_t [TAPS-1:0] infos,
    input logic [REQUESTERS-1:0][PARTITION_W-1:0] reg_trc_partitions,

    // settings
    input trace_filter_t filter_q,
    input logic capture_on,
    input logic stage_on,
    input logic marker_request,
    input logic [APB_DATA_W-1:0] marker_drops,
    output logic marker_taken,
    output logic marker_error,

    // staging fifo
    input logic flush,
    input logic [1:0] pop_count,
    output logic [STAGE_COUNT_W-1:0] stage_count,
    output logic head_ready,
    output logic next_ready,
    output logic incoming,

    // per-cycle results
    output logic [SOURCE_W:0] write_count,
    output logic [SOURCE_W:0] drop_count,

    // placement of the carried fields in mhn_trace_stage
    output logic [SOURCES-1:0] valid_s2_q,
    output logic [SOURCES-1:0][STAGE_LANE_W-1:0] amounts,
    output logic [STAGE_LANES-1:0] lane_write,
    output logic [STAGE_LANES-1:0] lane_row,
    output logic req_patch,
    output logic [STAGE_PTR_W-1:0] req_patch_position,
    output logic req_patch_error,
    output logic [STAGE_PAIR_W-1:0] head_pair_q,

    // route fields of the head pair
    output route_t head_route,
    output route_t next_route
);

  // partition registers delayed like the taps, for the value of the
  // handshake cycle
  logic [REQUESTERS-1:0][PARTITION_W-1:0] partitions_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partitions_q <= '0;
    end else begin
      partitions_q <= reg_trc_partitions;
    end
  end

  // the filters take the whole configuration, of which only the filter
  // settings come in
  trace_config_t filter_config;

  always_comb begin
    filter_config = '0;
    filter_config.filter_addr = filter_q.filter_addr;
    filter_config.filter_mask = filter_q.filter_mask;
    filter_config.filter_agents = filter_q.filter_agents;
    filter_config.filter_types = filter_q.filter_types;
    filter_config.filter_partitions = filter_q.filter_partitions;
  end

  // s1: complete each tap's route fields and filter them
  trace_fields_t [TAPS-1:0] tap_fields_s1;
  logic [TAPS-1:0] tap_pass_s1;

  always_comb begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      tap_fields_s1[tap] = '0;
      tap_fields_s1[tap].line_addr = tap_routes[tap].line_addr;
      tap_fields_s1[tap].msg_type = tap_routes[tap].msg_type;
      tap_fields_s1[tap].src = tap_routes[tap].src;
      tap_fields_s1[tap].dst = tap_routes[tap].dst;
      tap_fields_s1[tap].partition = tap_routes[tap].partition;
      tap_fields_s1[tap].targets = tap_routes[tap].targets;
      if (infos[tap].given) begin
        tap_fields_s1[tap].partition = infos[tap].partition;
      end
    end

    // records that name a transaction take its line, the others their own
    // or none
    for (int unsigned query = 0; query < QUERIES; query++) begin
      int unsigned tap;
      unique case (query)
        QUERY_RSP_IN0: tap = TAP_RSP_IN0;
        QUERY_RSP_IN1: tap = TAP_RSP_IN1;
        QUERY_DAT_IN:  tap = TAP_DAT_IN;
        QUERY_RSP_OUT: tap = TAP_RSP_OUT;
        default:       tap = TAP_DAT_OUT;
      endcase
      if (infos[tap].given) begin
        tap_fields_s1[tap].line_addr = query_lines[query];
      end else if (query != QUERY_RSP_OUT) begin
        tap_fields_s1[tap].line_addr = '0;
      end
    end

    // partition registers for records that name no transaction
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (!infos[TAP_RSP_IN0+lane].given) begin
        tap_fields_s1[TAP_RSP_IN0+lane].partition =
            partitions_q[CLUSTER_W'(tap_routes[TAP_RSP_IN0+lane].src)];
      end
    end
    if (!infos[TAP_DAT_IN].given) begin
      tap_fields_s1[TAP_DAT_IN].partition = partitions_q[CLUSTER_W'(tap_routes[TAP_DAT_IN].src)];
    end
    if (!infos[TAP_DAT_OUT].given) begin
      tap_fields_s1[TAP_DAT_OUT].partition = partitions_q[CLUSTER_W'(tap_routes[TAP_DAT_OUT].dst)];
    end
    tap_fields_s1[TAP_IO_REQ].partition = partitions_q[IO_REQUESTER];
    tap_fields_s1[TAP_IO_RSP].partition = partitions_q[IO_REQUESTER];
    tap_fields_s1[TAP_IO_B].partition   = partitions_q[IO_REQUESTER];

    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      tap_pass_s1[tap] = capture_on && tap_routes[tap].valid &&
          filter_pass(tap_fields_s1[tap], filter_config);
    end
  end

  // positions, the count of valid sources ahead of each, summed in log steps
  typedef logic [SOURCES-1:0][SOURCE_W:0] counts_t;

  function automatic counts_t prefix_step(input counts_t counts, input int unsigned step);
    counts_t result;
    result = counts;
    for (int unsigned source = 1 << step; source < SOURCES; source++) begin
      result[source] = counts[source] + counts[source-(1<<step)];
    end
    return result;
  endfunction

  logic [SOURCES-1:0] valid_s1;
  counts_t valid_counts;
  counts_t prefix_sums;
  logic [SOURCES-1:0][SOURCE_W:0] offset_s1;

  always_comb begin
    valid_s1[SOURCE_MARKER] = marker_request && capture_on;
    for (int unsigned order = 0; order < ORDERED_TAPS; order++) begin
      valid_s1[order+1] = tap_pass_s1[TAP_ORDER[order]];
    end
    for (int unsigned source = 0; source < SOURCES; source++) begin
      valid_counts[source] = (SOURCE_W + 1)'(valid_s1[source]);
    end
    prefix_sums = prefix_step(
        prefix_step(prefix_step(prefix_step(prefix_step(valid_counts, 0), 1), 2), 3), 4);
    for (int unsigned source = 0; source < SOURCES; source++) begin
      offset_s1[source] = prefix_sums[source] - valid_counts[source];
    end
  end

  // s2 registers, in buffer order
  logic [SOURCES-1:0][SOURCE_W:0] offset;
  logic [SOURCE_W:0] total;
  route_t [SOURCES-1:0] fields_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= '0;
      total <= '0;
    end else begin
      valid_s2_q <= valid_s1;
      total <= prefix_sums[SOURCES-1];
    end
  end

  always_ff @(posedge clk) begin
    offset <= offset_s1;
  end

  always_ff @(posedge clk) begin
    fields_s2_q[SOURCE_MARKER] <= '0;
    for (int unsigned order = 0; order < ORDERED_TAPS; order++) begin
      fields_s2_q[order+1] <= '{
          line_addr: tap_fields_s1[TAP_ORDER[order]].line_addr,
          msg_type: tap_fields_s1[TAP_ORDER[order]].msg_type,
          src: tap_fields_s1[TAP_ORDER[order]].src,
          dst: tap_fields_s1[TAP_ORDER[order]].dst,
          partition: tap_fields_s1[TAP_ORDER[order]].partition
      };
    end
  end

  assign marker_taken = valid_s2_q[SOURCE_MARKER] && stage_on;
  assign incoming = (valid_s2_q != '0);

  // s2: the marker takes the drop count as it stands before this cycle
  route_t [SOURCES-1:0] fields_s2;

  assign marker_error = (marker_drops != '0);

  always_comb begin
    fields_s2 = fields_s2_q;
    fields_s2[SOURCE_MARKER].line_addr = LINE_ADDR_W'(marker_drops);
    fields_s2[SOURCE_MARKER].msg_type = TRC_MARKER;
    fields_s2[SOURCE_MARKER].src = AGENT_HOME;
    fields_s2[SOURCE_MARKER].dst = AGENT_HOME;
  end

  // one entry stays free for a marker, and filter writes come at least four
  // cycles apart, so the drain has freed it again before the next marker
  logic [STAGE_PTR_W-1:0] tail_q;
  logic [STAGE_PTR_W-1:0] head_q;
  logic [STAGE_COUNT_W-1:0] count_q;
  logic [STAGE_COUNT_W-1:0] room;
  logic [SOURCE_W:0] limit;

  assign room = STAGE_COUNT_W'(STAGE_DEPTH) - count_q;

  always_comb begin
    if (valid_s2_q[SOURCE_MARKER]) begin
      limit = (room > STAGE_COUNT_W'(SOURCES)) ? (SOURCE_W + 1)'(SOURCES) : (SOURCE_W + 1)'(room);
    end else if (room == '0) begin
      limit = '0;
    end else begin
      limit = (room > STAGE_COUNT_W'(SOURCES)) ? (SOURCE_W + 1)'(SOURCES) :
          (SOURCE_W + 1)'(room - 1'b1);
    end
  end

  assign write_count = stage_on ? ((total < limit) ? total : limit) : '0;
  assign drop_count  = stage_on ? total - write_count : '0;

  // each source moves to lane tail + offset through five rotate levels, low
  // bit first, and records that keep their order never meet in a level;
  // mhn_trace_stage moves the carried fields by the same amounts
  typedef struct packed {
    logic                    valid;
    logic [STAGE_LANE_W-1:0] amount;
    route_t                  fields;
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
      lanes_entry[source].fields = fields_s2[source];
      lanes_entry[source].amount = amounts[source];
    end
    lanes_level1 = rotate_level(lanes_entry, 0);
    lanes_level2 = rotate_level(lanes_level1, 1);
    lanes_level3 = rotate_level(lanes_level2, 2);
    lanes_level4 = rotate_level(lanes_level3, 3);
    lanes_placed = rotate_level(lanes_level4, 4);
  end

  // rotate amounts, shared with mhn_trace_stage
  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      amounts[source] = STAGE_LANE_W'(tail_q) + STAGE_LANE_W'(offset[source]) -
          STAGE_LANE_W'(source);
    end
  end

  // lane writes
  logic [STAGE_DEPTH-1:0] pending_q;

  always_comb begin
    for (int unsigned lane = 0; lane < STAGE_LANES; lane++) begin
      logic [STAGE_LANE_W-1:0] distance;
      logic [ STAGE_PTR_W-1:0] position;
      distance = STAGE_LANE_W'(lane) - STAGE_LANE_W'(tail_q);
      position = tail_q + STAGE_PTR_W'(distance);
      lane_write[lane] = ({1'b0, distance} < (STAGE_LANE_W + 1)'(write_count));
      lane_row[lane] = position[STAGE_PTR_W-1];
    end
  end

  // route fields of the staged records, with the head pair read through one
  // mux; each entry compares its own row and lane, because a write through a
  // computed position would shift the whole array
  route_t [1:0][STAGE_LANES-1:0] stage_q;

  always_ff @(posedge clk) begin
    for (int unsigned row = 0; row < 2; row++) begin
      for (int unsigned lane = 0; lane < STAGE_LANES; lane++) begin
        if (lane_write[lane] && lane_row[lane] == row[0]) begin
          stage_q[row][lane] <= lanes_placed[lane].fields;
        end
      end
    end
  end

  assign head_route = stage_q[head_pair_q[STAGE_PAIR_W-1]][{head_pair_q[STAGE_LANE_W-2:0], 1'b0}];
  assign next_route = stage_q[head_pair_q[STAGE_PAIR_W-1]][{head_pair_q[STAGE_LANE_W-2:0], 1'b1}];

  // REQ records wait in staging for their error flag
  localparam int unsigned SOURCE_REQ = 1;

  logic req_staged;
  logic [STAGE_PTR_W-1:0] req_position;
  logic [REQ_ERROR_DELAY-1:0] req_wait_q;
  logic [REQ_ERROR_DELAY-1:0][STAGE_PTR_W-1:0] req_wait_position_q;

  assign req_staged = valid_s2_q[SOURCE_REQ] && (offset[SOURCE_REQ] < write_count);
  assign req_position = tail_q + STAGE_PTR_W'(offset[SOURCE_REQ]);
  assign req_patch = req_wait_q[REQ_ERROR_DELAY-1] && ing_trc_req_error.valid;
  assign req_patch_position = req_wait_position_q[REQ_ERROR_DELAY-1];
  assign req_patch_error = ing_trc_req_error.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q <= '0;
      pending_q  <= '0;
    end else if (flush) begin
      req_wait_q <= '0;
      pending_q  <= '0;
    end else begin
      req_wait_q <= {req_wait_q[REQ_ERROR_DELAY-2:0], req_staged};
      if (req_patch) begin
        pending_q[req_patch_position] <= 1'b0;
      end
      if (req_staged) begin
        pending_q[req_position] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    req_wait_position_q <= {req_wait_position_q[REQ_ERROR_DELAY-2:0], req_position};
  end

  // head kept as a pair index, with a single pop clearing the pointers like
  // a flush because it ends capture on an empty fifo
  logic [1:0] head_pending;

  assign head_q = {head_pair_q, 1'b0};
  assign head_pending = pending_q[head_q+:2];
  assign head_ready = (count_q != '0) && !head_pending[0];
  assign next_ready = (count_q >= STAGE_COUNT_W'(2)) && !head_pending[1];
  assign stage_count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
      head_pair_q <= '0;
      count_q <= '0;
    end else if (flush || pop_count == 2'd1) begin
      tail_q <= '0;
      head_pair_q <= '0;
      count_q <= '0;
    end else begin
      tail_q <= tail_q + STAGE_PTR_W'(write_count);
      head_pair_q <= head_pair_q + STAGE_PAIR_W'(pop_count[1]);
      count_q <= count_q + STAGE_COUNT_W'(write_count) - STAGE_COUNT_W'(pop_count);
    end
  end

endmodule
