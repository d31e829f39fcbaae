module mhn_trace_capture
  import mhn_pkg::*;
  import mhn_trace_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // taps and settings
    input trace_tap_t [TAPS-1:0] trc_taps,
    input trace_config_t config_q,
    input logic [TIMESTAMP_W-1:0] timestamp,
    input logic capture_on,
    input logic stage_on,
    input logic marker_request,
    input logic [APB_DATA_W-1:0] marker_drops,
    output logic marker_taken,
    input logic trigger_armed,

    // staging fifo
    input logic flush,
    input logic [1:0] pop_count,
    output logic [STAGE_COUNT_W-1:0] stage_count,
    output logic [RECORD_W-1:0] head_record,
    output logic [RECORD_W-1:0] next_record,
    output logic incoming,

    // per-cycle results
    output logic [SOURCE_W:0] write_count,
    output logic [SOURCE_W:0] drop_count,
    output logic match_trigger,
    output logic [SOURCE_W:0] match_offset,
    output logic [LINE_ADDR_W-1:0] match_line
);

  // t0: filters and trigger match, registered with the cycle's timestamp
  logic [TAPS-1:0] t0_pass;
  logic [TAPS-1:0] t0_trigger;
  logic [CLUSTERS-1:0] t0_targets;
  trace_fields_t [TAPS-1:0] t0_fields;

  always_comb begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      t0_fields[tap] = tap_fields(trc_taps[tap]);
      t0_pass[tap] = capture_on && trc_taps[tap].valid &&
          filter_pass_common(t0_fields[tap], config_q) &&
          (agent_pass(t0_fields[tap].src, config_q) || agent_pass(t0_fields[tap].dst, config_q));
      t0_trigger[tap] = trigger_match(t0_fields[tap], config_q);
    end

    // A snoop makes one record per target. The snoop tap carries its
    // target vector in the hash field, since a snoop has no payload.
    t0_targets = '0;
    for (int unsigned target = 0; target < CLUSTERS; target++) begin
      t0_targets[target] = capture_on && trc_taps[TAP_SNP].valid &&
          trc_taps[TAP_SNP].hash[target] && filter_pass_common(t0_fields[TAP_SNP], config_q) &&
          (agent_pass(t0_fields[TAP_SNP].src, config_q) || agent_pass(AGENT_W'(target), config_q));
    end
    t0_pass[TAP_SNP] = 1'b0;
  end

  logic [TAPS-1:0] t1_pass_q;
  logic [TAPS-1:0] t1_trigger_q;
  logic [CLUSTERS-1:0] t1_targets_q;
  trace_fields_t [TAPS-1:0] t1_fields_q;
  logic [TIMESTAMP_W-1:0] t1_time_q;
  logic t1_marker_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_pass_q <= '0;
      t1_targets_q <= '0;
      t1_marker_q <= 1'b0;
    end else begin
      t1_pass_q <= t0_pass;
      t1_targets_q <= t0_targets;
      t1_marker_q <= marker_request && capture_on;
    end
  end

  always_ff @(posedge clk) begin
    t1_trigger_q <= t0_trigger;
    t1_fields_q <= t0_fields;
    t1_time_q <= timestamp;
  end

  assign marker_taken = t1_marker_q && stage_on;
  assign incoming = (t1_pass_q != '0) || (t1_targets_q != '0) || t1_marker_q;

  // t1: the cycle's records in buffer order
  localparam int unsigned RECORDS = ORDERED_TAPS + 2;
  localparam int unsigned RECORD_SNP = RECORDS - 1;

  trace_fields_t marker_fields;
  trace_fields_t snp_fields;
  logic [RECORDS-1:0][RECORD_W-1:0] records;
  logic [SOURCES-1:0] source_valid;
  logic [SOURCES-1:0] source_trigger;
  logic [SOURCES-1:0][SOURCE_W-1:0] source_record;

  always_comb begin
    marker_fields = '0;
    marker_fields.line_addr = LINE_ADDR_W'(marker_drops);
    marker_fields.msg_type = TRC_MARKER;
    marker_fields.point = POINT_ACCEPT;
    marker_fields.src = AGENT_HOME;
    marker_fields.dst = AGENT_HOME;
    marker_fields.error = (marker_drops != '0);

    snp_fields = t1_fields_q[TAP_SNP];
    snp_fields.dst = '0;
    snp_fields.hash = '0;

    records[0] = record_pack(marker_fields, t1_time_q);
    for (int unsigned order = 0; order < ORDERED_TAPS; order++) begin
      records[order+1] = record_pack(t1_fields_q[TAP_ORDER[order]], t1_time_q);
    end
    records[RECORD_SNP] = record_pack(snp_fields, t1_time_q);

    source_valid = '0;
    source_trigger = '0;
    source_record = '0;
    source_valid[SOURCE_MARKER] = t1_marker_q;
    source_trigger[SOURCE_MARKER] = trigger_match(marker_fields, config_q);
    for (int unsigned order = 0; order < ORDERED_TAPS; order++) begin
      int unsigned source;
      source = (order < ORDER_BEFORE_SNP) ? order + 1 : order + 1 + CLUSTERS;
      source_valid[source] = t1_pass_q[TAP_ORDER[order]];
      source_trigger[source] = t1_trigger_q[TAP_ORDER[order]];
      source_record[source] = SOURCE_W'(order + 1);
    end
    for (int unsigned target = 0; target < CLUSTERS; target++) begin
      source_valid[SOURCE_SNP_FIRST+target]   = t1_targets_q[target];
      source_trigger[SOURCE_SNP_FIRST+target] = t1_trigger_q[TAP_SNP];
      source_record[SOURCE_SNP_FIRST+target]  = SOURCE_W'(RECORD_SNP);
    end
  end

  // positions, the count of valid sources ahead of each
  logic [SOURCES-1:0][SOURCE_W:0] source_offset;
  logic [SOURCE_W:0] source_total;
  logic [STAGE_COUNT_W-1:0] count_q;
  logic [STAGE_COUNT_W-1:0] room;
  logic [SOURCE_W:0] limit;

  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      source_offset[source] = (SOURCE_W + 1)
          '($countones(source_valid & ((SOURCES)'(1) << source) - 1'b1));
    end
    source_total = (SOURCE_W + 1)'($countones(source_valid));
  end

  // One slot stays free for a marker, which is never dropped. Markers come
  // several cycles apart, and the drain frees two slots a cycle in between.
  assign room = STAGE_COUNT_W'(STAGE_DEPTH) - count_q;

  always_comb begin
    if (t1_marker_q) begin
      limit = (room > STAGE_COUNT_W'(SOURCES)) ? (SOURCE_W + 1)'(SOURCES) : (SOURCE_W + 1)'(room);
    end else if (room == '0) begin
      limit = '0;
    end else begin
      limit = (room > STAGE_COUNT_W'(SOURCES)) ? (SOURCE_W + 1)'(SOURCES) :
          (SOURCE_W + 1)'(room - 1'b1);
    end
  end

  assign write_count = stage_on ? ((source_total < limit) ? source_total : limit) : '0;
  assign drop_count  = stage_on ? source_total - write_count : '0;

  // first matching record triggers, written or not
  logic match_found;
  logic [SOURCE_W-1:0] match_source;

  always_comb begin
    match_found  = 1'b0;
    match_source = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (source_valid[source] && source_trigger[source]) begin
        match_found  = 1'b1;
        match_source = SOURCE_W'(source);
      end
    end
  end

  assign match_trigger = stage_on && trigger_armed && match_found;
  assign match_offset = (source_offset[match_source] < write_count) ? source_offset[match_source] :
      write_count;
  assign match_line = (match_source == SOURCE_W'(SOURCE_MARKER)) ? marker_fields.line_addr :
      (match_source >= SOURCE_W'(SOURCE_SNP_FIRST) &&
       match_source < SOURCE_W'(SOURCE_SNP_FIRST + CLUSTERS)) ? snp_fields.line_addr :
      records[source_record[match_source]][REC_LINE_LSB+:LINE_ADDR_W];

  // staging banks, each written by at most one record a cycle
  logic [STAGE_PTR_W-1:0] tail_q;
  logic [STAGE_PTR_W-1:0] head_q;
  // packed, so synthesis keeps the staging rows in flops rather than
  // inferring a memory the layout flow would refuse
  logic [1:0][STAGE_BANKS-1:0][RECORD_W-1:0] stage_q;
  logic [STAGE_BANKS-1:0] bank_write;
  logic [STAGE_BANKS-1:0] bank_row;
  logic [STAGE_BANKS-1:0][RECORD_W-1:0] bank_data;

  always_comb begin
    for (int unsigned bank = 0; bank < STAGE_BANKS; bank++) begin
      logic [STAGE_BANK_W-1:0] offset;
      logic [STAGE_PTR_W-1:0] position;
      logic [RECORDS-1:0] record_hit;
      logic snp_hit;
      logic [CLUSTER_W-1:0] snp_target;
      offset = STAGE_BANK_W'(bank) - tail_q[STAGE_BANK_W-1:0];
      position = tail_q + STAGE_PTR_W'(offset);
      bank_write[bank] = ({1'b0, offset} < write_count);
      bank_row[bank] = position[STAGE_PTR_W-1];

      record_hit = '0;
      snp_hit = 1'b0;
      snp_target = '0;
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (source_valid[source] && source_offset[source] == (SOURCE_W + 1)'(offset)) begin
          if (source >= SOURCE_SNP_FIRST && source < SOURCE_SNP_FIRST + CLUSTERS) begin
            snp_hit = 1'b1;
            snp_target = CLUSTER_W'(source - SOURCE_SNP_FIRST);
          end else begin
            record_hit[source_record[source]] = 1'b1;
          end
        end
      end

      bank_data[bank] = '0;
      for (int unsigned record = 0; record < RECORD_SNP; record++) begin
        if (record_hit[record]) begin
          bank_data[bank] = bank_data[bank] | records[record];
        end
      end
      if (snp_hit) begin
        bank_data[bank] = records[RECORD_SNP];
        bank_data[bank][REC_DST_LSB+:AGENT_W] = AGENT_W'(snp_target);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < STAGE_BANKS; bank++) begin
      if (bank_write[bank]) begin
        stage_q[bank_row[bank]][bank] <= bank_data[bank];
      end
    end
  end

  // pointers
  logic [STAGE_PTR_W-1:0] next_head;

  assign next_head   = head_q + 1'b1;
  assign head_record = stage_q[head_q[STAGE_PTR_W-1]][head_q[STAGE_BANK_W-1:0]];
  assign next_record = stage_q[next_head[STAGE_PTR_W-1]][next_head[STAGE_BANK_W-1:0]];
  assign stage_count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q  <= '0;
      head_q  <= '0;
      count_q <= '0;
    end else if (flush) begin
      tail_q  <= '0;
      head_q  <= '0;
      count_q <= '0;
    end else begin
      tail_q  <= tail_q + STAGE_PTR_W'(write_count);
      head_q  <= head_q + STAGE_PTR_W'(pop_count);
      count_q <= count_q + STAGE_COUNT_W'(write_count) - STAGE_COUNT_W'(pop_count);
    end
  end

endmodule
