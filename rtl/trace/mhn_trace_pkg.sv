package mhn_trace_pkg;

  import mhn_pkg::*;

  // optional record fields, both present unless the build removes them
`ifdef MHN_TRACE_NO_STATE
  localparam bit TRACE_STATE_FIELDS = 1'b0;
`else
  localparam bit TRACE_STATE_FIELDS = 1'b1;
`endif
`ifdef MHN_TRACE_NO_HASH
  localparam bit TRACE_HASH_FIELD = 1'b0;
`else
  localparam bit TRACE_HASH_FIELD = 1'b1;
`endif

  // record layout, least significant field first
  localparam int unsigned REC_LINE_LSB = 0;
  localparam int unsigned REC_TYPE_LSB = 42;
  localparam int unsigned REC_POINT_LSB = 48;
  localparam int unsigned REC_SRC_LSB = 50;
  localparam int unsigned REC_DST_LSB = 55;
  localparam int unsigned REC_TXN_LSB = 60;
  localparam int unsigned REC_PARTITION_LSB = 68;
  localparam int unsigned REC_ERROR_LSB = 71;
  localparam int unsigned REC_TIME_LSB = 72;
  localparam int unsigned REC_TARGETS_LSB = 104;
  localparam int unsigned REC_STATE_LSB = 120;
  localparam int unsigned REC_BASE_W = 120;
  localparam int unsigned REC_STATE_W = TRACE_STATE_FIELDS ? 4 : 0;
  localparam int unsigned REC_HASH_LSB = REC_BASE_W + REC_STATE_W;
  localparam int unsigned REC_HASH_W = TRACE_HASH_FIELD ? HASH_W : 0;
  localparam int unsigned RECORD_W = REC_BASE_W + REC_STATE_W + REC_HASH_W;

  // staged record, with a snoop's targets in the hash bits and only the low
  // timestamp bits, because every record but a lone head leaves staging
  // within about 40 cycles
  localparam int unsigned PAYLOAD_W = TRACE_HASH_FIELD ? HASH_W : CLUSTERS;
  localparam int unsigned STAMP_LOW_W = 8;
  localparam int unsigned STAGE_STATE_LSB = REC_TIME_LSB + STAMP_LOW_W;
  localparam int unsigned STAGE_PAYLOAD_LSB = STAGE_STATE_LSB + REC_STATE_W;
  localparam int unsigned STAGE_SNOOP_BIT = STAGE_PAYLOAD_LSB + PAYLOAD_W;
  localparam int unsigned STAGE_RECORD_W = STAGE_SNOOP_BIT + 1;

  // each record is padded to whole 2048x39 macro columns, two to a row
  localparam int unsigned MACRO_W = 39;
  localparam int unsigned RECORD_SLOT_W = ((RECORD_W + MACRO_W - 1) / MACRO_W) * MACRO_W;
  localparam int unsigned ROW_W = 2 * RECORD_SLOT_W;
  localparam int unsigned RECORD_WORDS = (RECORD_W + APB_DATA_W - 1) / APB_DATA_W;
  localparam int unsigned RECORD_INDEX_W = $clog2(TRACE_RECORDS);
  localparam int unsigned POSITION_W = 16;
  localparam int unsigned COUNT_W = 13;

  // record sources of one timestamp in buffer order, the marker first
  localparam int unsigned ORDERED_TAPS = TAPS;
  localparam int unsigned SOURCES = ORDERED_TAPS + 1;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned SOURCE_MARKER = 0;

  typedef logic [3:0] tap_index_t;
  localparam tap_index_t TAP_ORDER[ORDERED_TAPS] = '{
      tap_index_t'(TAP_REQ),
      tap_index_t'(TAP_RSP_IN0),
      tap_index_t'(TAP_RSP_IN1),
      tap_index_t'(TAP_DAT_IN),
      tap_index_t'(TAP_IO_REQ),
      tap_index_t'(TAP_ACCEPT),
      tap_index_t'(TAP_BI_ACCEPT),
      tap_index_t'(TAP_SNP),
      tap_index_t'(TAP_RSP_OUT),
      tap_index_t'(TAP_DAT_OUT),
      tap_index_t'(TAP_IO_RSP),
      tap_index_t'(TAP_IO_B),
      tap_index_t'(TAP_MEM_AR),
      tap_index_t'(TAP_MEM_AW),
      tap_index_t'(TAP_MEM_R),
      tap_index_t'(TAP_MEM_B)
  };

  // staging fifo: 32 lanes of two rows, written through one rotating network
  localparam int unsigned STAGE_LANES = 32;
  localparam int unsigned STAGE_LANE_W = $clog2(STAGE_LANES);
  localparam int unsigned STAGE_DEPTH = 2 * STAGE_LANES;
  localparam int unsigned STAGE_PTR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned STAGE_COUNT_W = STAGE_PTR_W + 1;
  localparam int unsigned STAGE_PAIR_W = STAGE_PTR_W - 1;

  // the REQ error flag arrives this many cycles after the REQ record is staged
  localparam int unsigned REQ_ERROR_DELAY = 2;

  // per home txn_id: the transaction's partition and states, which stay I
  // until its lookup result
  typedef struct packed {
    logic                   given;
    logic [PARTITION_W-1:0] partition;
    dir_state_e             state_before;
    dir_state_e             state_after;
  } trace_info_t;

  // message types the trace makes itself
  localparam logic [TRACE_TYPE_W-1:0] TRC_MARKER = 6'h32;
  localparam logic [TRACE_TYPE_W-1:0] TRC_PAD = 6'h3F;
  localparam int unsigned AGENT_CODES = 19;
  localparam int unsigned TRACE_TYPES = 1 << TRACE_TYPE_W;

  // register window offsets
  localparam int unsigned TRC_REG_W = TRACE_REG_ADDR_W;
  localparam logic [TRC_REG_W-1:0] TRC_CTRL = 12'h000;
  localparam logic [TRC_REG_W-1:0] TRC_STATUS = 12'h004;
  localparam logic [TRC_REG_W-1:0] TRC_POSITION = 12'h008;
  localparam logic [TRC_REG_W-1:0] TRC_DROPS = 12'h00C;
  localparam logic [TRC_REG_W-1:0] TRC_TIME = 12'h010;
  localparam logic [TRC_REG_W-1:0] TRC_PRE = 12'h014;
  localparam logic [TRC_REG_W-1:0] TRC_POST = 12'h018;
  localparam logic [TRC_REG_W-1:0] TRC_FILTER_ADDR_LO = 12'h020;
  localparam logic [TRC_REG_W-1:0] TRC_FILTER_ADDR_HI = 12'h024;
  localparam logic [TRC_REG_W-1:0] TRC_FILTER_MASK_LO = 12'h028;
  localparam logic [TRC_REG_W-1:0] TRC_FILTER_MASK_HI = 12'h02C;
  localparam logic [TRC_REG_W-1:0] TRC_FILTER_AGENT = 12'h030;
  localparam logic [TRC_REG_W-1:0] TRC_FILTER_TYPE_LO = 12'h034;
  localparam logic [TRC_REG_W-1:0] TRC_FILTER_TYPE_HI = 12'h038;
  localparam logic [TRC_REG_W-1:0] TRC_FILTER_PARTITION = 12'h03C;
  localparam logic [TRC_REG_W-1:0] TRC_TRIGGER_CTRL = 12'h040;
  localparam logic [TRC_REG_W-1:0] TRC_TRIGGER_ADDR_LO = 12'h044;
  localparam logic [TRC_REG_W-1:0] TRC_TRIGGER_ADDR_HI = 12'h048;
  localparam logic [TRC_REG_W-1:0] TRC_TRIGGER_MASK_LO = 12'h04C;
  localparam logic [TRC_REG_W-1:0] TRC_TRIGGER_MASK_HI = 12'h050;
  localparam logic [TRC_REG_W-1:0] TRC_READ_INDEX = 12'h060;
  localparam logic [TRC_REG_W-1:0] TRC_READ_DATA = 12'h070;
  localparam logic [TRC_REG_W-1:0] TRC_SNAP_STATUS = 12'h100;
  localparam logic [TRC_REG_W-1:0] TRC_SNAP_ADDR_LO = 12'h104;
  localparam logic [TRC_REG_W-1:0] TRC_SNAP_ADDR_HI = 12'h108;
  localparam logic [TRC_REG_W-1:0] TRC_SNAP_DIR = 12'h10C;
  localparam logic [TRC_REG_W-1:0] TRC_SNAP_MATCH = 12'h110;
  localparam logic [TRC_REG_W-1:0] TRC_SNAP_ENTRY = 12'h140;
  localparam int unsigned SNAP_MATCH_WORDS = 5;
  localparam int unsigned SNAP_ENTRY_WORDS = 136;
  localparam int unsigned SNAP_COUNT_W = $clog2(HOME_IDS + 1);
  localparam int unsigned SNAP_ROWS = (HOME_IDS + 1) / 2;
  localparam int unsigned SNAP_ROW_W = $clog2(SNAP_ROWS);
  localparam int unsigned SNAP_INDEX_W = $clog2(HOME_IDS);
  localparam logic [APB_DATA_W-1:0] PRE_RESET = 32'd2048;
  localparam logic [APB_DATA_W-1:0] POST_RESET = 32'd2048;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0]  filter_addr;
    logic [LINE_ADDR_W-1:0]  filter_mask;
    logic [AGENT_CODES-1:0]  filter_agents;
    logic [TRACE_TYPES-1:0]  filter_types;
    logic [PARTITIONS-1:0]   filter_partitions;
    logic                    trigger_match;
    logic                    trigger_type_enable;
    logic                    trigger_error_only;
    logic [TRACE_TYPE_W-1:0] trigger_type;
    logic [LINE_ADDR_W-1:0]  trigger_addr;
    logic [LINE_ADDR_W-1:0]  trigger_mask;
    logic [COUNT_W-1:0]      pre_count;
    logic [COUNT_W-1:0]      post_count;
  } trace_config_t;

  // record fields as kept between the taps and the staging fifo, without the
  // timestamp, which every record of one cycle shares
  typedef struct packed {
    logic [LINE_ADDR_W-1:0]  line_addr;
    logic [TRACE_TYPE_W-1:0] msg_type;
    trace_point_e            point;
    logic [AGENT_W-1:0]      src;
    logic [AGENT_W-1:0]      dst;
    logic [TXN_W-1:0]        txn_id;
    logic [PARTITION_W-1:0]  partition;
    logic                    error;
    logic [CLUSTERS-1:0]     targets;
    dir_state_e              state_before;
    dir_state_e              state_after;
    logic [HASH_W-1:0]       hash;
  } trace_fields_t;

  // record fields as staged, after the filters
  typedef struct packed {
    logic [LINE_ADDR_W-1:0]  line_addr;
    logic [TRACE_TYPE_W-1:0] msg_type;
    trace_point_e            point;
    logic [AGENT_W-1:0]      src;
    logic [AGENT_W-1:0]      dst;
    logic [TXN_W-1:0]        txn_id;
    logic [PARTITION_W-1:0]  partition;
    logic                    error;
    dir_state_e              state_before;
    dir_state_e              state_after;
    logic                    snoop;
    logic [PAYLOAD_W-1:0]    payload;
  } stage_fields_t;

  function automatic logic [SNAP_INDEX_W-1:0] snap_match_index(input logic [TXN_W-1:0] hid);
    return hid_is_slot(hid) ? SNAP_INDEX_W'(TRACKERS) + SNAP_INDEX_W'(hid[BI_SLOT_W-1:0]) :
        SNAP_INDEX_W'(hid);
  endfunction

  // helpers take whole structures and each reads only some fields
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic trace_fields_t tap_fields(input trace_tap_t tap);
    return
    '{
        line_addr: tap.line_addr,
        msg_type: tap.msg_type,
        point: tap.point,
        src: tap.src,
        dst: tap.dst,
        txn_id: tap.txn_id,
        partition: tap.partition,
        error: tap.error,
        targets: tap.targets,
        state_before: tap.state_before,
        state_after: tap.state_after,
        hash: tap.hash
    }
    ;
  endfunction

  function automatic logic [RECORD_W-1:0] record_pack(input trace_fields_t fields,
                                                      input logic [TIMESTAMP_W-1:0] timestamp);
    logic [REC_BASE_W+4+HASH_W-1:0] record;
    record = '0;
    record[REC_LINE_LSB+:LINE_ADDR_W] = fields.line_addr;
    record[REC_TYPE_LSB+:TRACE_TYPE_W] = fields.msg_type;
    record[REC_POINT_LSB+:2] = fields.point;
    record[REC_SRC_LSB+:AGENT_W] = fields.src;
    record[REC_DST_LSB+:AGENT_W] = fields.dst;
    record[REC_TXN_LSB+:TXN_W] = fields.txn_id;
    record[REC_PARTITION_LSB+:PARTITION_W] = fields.partition;
    record[REC_ERROR_LSB] = fields.error;
    record[REC_TIME_LSB+:TIMESTAMP_W] = timestamp;
    record[REC_TARGETS_LSB+:CLUSTERS] = fields.targets;
    if (TRACE_STATE_FIELDS) begin
      record[REC_STATE_LSB+:4] = {fields.state_after, fields.state_before};
    end
    if (TRACE_HASH_FIELD) begin
      record[REC_HASH_LSB+:HASH_W] = fields.hash;
    end
    return record[RECORD_W-1:0];
  endfunction

  function automatic stage_fields_t stage_fields(input trace_fields_t fields, input logic snoop);
    logic [PAYLOAD_W-1:0] payload;
    if (snoop) begin
      payload = PAYLOAD_W'(fields.targets);
    end else if (TRACE_HASH_FIELD) begin
      payload = PAYLOAD_W'(fields.hash);
    end else begin
      payload = '0;
    end
    return
    '{
        line_addr: fields.line_addr,
        msg_type: fields.msg_type,
        point: fields.point,
        src: fields.src,
        dst: fields.dst,
        txn_id: fields.txn_id,
        partition: fields.partition,
        error: fields.error,
        state_before: fields.state_before,
        state_after: fields.state_after,
        snoop: snoop,
        payload: payload
    }
    ;
  endfunction

  function automatic logic [STAGE_RECORD_W-1:0] stage_pack(input stage_fields_t fields,
                                                           input logic [STAMP_LOW_W-1:0] stamp_low);
    trace_fields_t record_fields;
    logic [RECORD_W-1:0] record;
    record_fields = '{
        line_addr: fields.line_addr,
        msg_type: fields.msg_type,
        point: fields.point,
        src: fields.src,
        dst: fields.dst,
        txn_id: fields.txn_id,
        partition: fields.partition,
        error: fields.error,
        targets: '0,
        state_before: DIR_I,
        state_after: DIR_I,
        hash: '0
    };
    record = record_pack(record_fields, '0);
    if (TRACE_STATE_FIELDS) begin
      return STAGE_RECORD_W'({
        fields.snoop,
        fields.payload,
        fields.state_after,
        fields.state_before,
        stamp_low,
        record[REC_TIME_LSB-1:0]
      });
    end
    return STAGE_RECORD_W'({fields.snoop, fields.payload, stamp_low, record[REC_TIME_LSB-1:0]});
  endfunction

  function automatic logic [RECORD_W-1:0] stage_unpack(input logic [STAGE_RECORD_W-1:0] staged,
                                                       input logic [TIMESTAMP_W-1:0] timestamp);
    logic [REC_BASE_W+4+HASH_W-1:0] record;
    logic [PAYLOAD_W-1:0] payload;
    logic snoop;
    payload = staged[STAGE_PAYLOAD_LSB+:PAYLOAD_W];
    snoop = staged[STAGE_SNOOP_BIT];
    record = '0;
    record[REC_TIME_LSB-1:0] = staged[REC_TIME_LSB-1:0];
    record[REC_TIME_LSB+:TIMESTAMP_W] = timestamp;
    if (snoop) begin
      record[REC_TARGETS_LSB+:CLUSTERS] = payload[CLUSTERS-1:0];
    end
    if (TRACE_STATE_FIELDS) begin
      record[REC_STATE_LSB+:4] = staged[STAGE_STATE_LSB+:4];
    end
    if (TRACE_HASH_FIELD && !snoop) begin
      record[REC_HASH_LSB+:HASH_W] = HASH_W'(payload);
    end
    return record[RECORD_W-1:0];
  endfunction

  // a staged record's full timestamp from its low bits and a later one
  function automatic logic [TIMESTAMP_W-1:0] stamp_expand(input logic [STAMP_LOW_W-1:0] stamp_low,
                                                          input logic [TIMESTAMP_W-1:0] now);
    logic [STAMP_LOW_W-1:0] age;
    age = now[STAMP_LOW_W-1:0] - stamp_low;
    return now - TIMESTAMP_W'(age);
  endfunction

  function automatic logic [RECORD_W-1:0] pad_record();
    logic [RECORD_W-1:0] record;
    record = '0;
    record[REC_TYPE_LSB+:TRACE_TYPE_W] = TRC_PAD;
    return record;
  endfunction

  // filters, where a snoop's targets count as destinations
  function automatic logic filter_pass(input trace_fields_t fields, input trace_config_t config_q);
    logic [LINE_ADDR_W-1:0] difference;
    logic [AGENT_CODES-1:0] agents;
    difference = (fields.line_addr ^ config_q.filter_addr) & config_q.filter_mask;
    agents = '0;
    if (fields.src < AGENT_W'(AGENT_CODES)) begin
      agents[fields.src] = 1'b1;
    end
    if (fields.dst < AGENT_W'(AGENT_CODES)) begin
      agents[fields.dst] = 1'b1;
    end
    agents[CLUSTERS-1:0] = agents[CLUSTERS-1:0] | fields.targets;
    return (difference == '0) && config_q.filter_types[fields.msg_type] &&
        config_q.filter_partitions[fields.partition] && ((agents & config_q.filter_agents) != '0);
  endfunction

  // trigger condition on a record as written into the buffer
  function automatic logic trigger_match(input logic [RECORD_W-1:0] record,
                                         input trace_config_t config_q);
    logic [LINE_ADDR_W-1:0] difference;
    difference = (record[REC_LINE_LSB+:LINE_ADDR_W] ^ config_q.trigger_addr) &
        config_q.trigger_mask;
    return config_q.trigger_match && (difference == '0) &&
        (!config_q.trigger_type_enable ||
         record[REC_TYPE_LSB+:TRACE_TYPE_W] == config_q.trigger_type) &&
        (!config_q.trigger_error_only || record[REC_ERROR_LSB]);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
