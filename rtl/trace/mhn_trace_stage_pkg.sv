package mhn_trace_stage_pkg;

  import mhn_pkg::*;
  import mhn_trace_pkg::*;

  // tap fields split between capture and staging, the route fields that the
  // filters read and the carried fields that only travel to the record
  typedef struct packed {
    logic                    valid;
    logic [LINE_ADDR_W-1:0]  line_addr;
    logic [TRACE_TYPE_W-1:0] msg_type;
    logic [AGENT_W-1:0]      src;
    logic [AGENT_W-1:0]      dst;
    logic [PARTITION_W-1:0]  partition;
    logic [CLUSTERS-1:0]     targets;
  } tap_route_t;

  typedef struct packed {
    trace_point_e      point;
    logic [TXN_W-1:0]  txn_id;
    logic              error;
    dir_state_e        state_before;
    dir_state_e        state_after;
    logic [HASH_W-1:0] hash;
  } tap_carry_t;

  // filter settings, the part of the configuration that capture reads
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] filter_addr;
    logic [LINE_ADDR_W-1:0] filter_mask;
    logic [AGENT_CODES-1:0] filter_agents;
    logic [TRACE_TYPES-1:0] filter_types;
    logic [PARTITIONS-1:0]  filter_partitions;
  } trace_filter_t;

  // route fields, in record order from the partition down, as staged and as
  // they leave the head pair
  typedef struct packed {
    logic [PARTITION_W-1:0]  partition;
    logic [AGENT_W-1:0]      dst;
    logic [AGENT_W-1:0]      src;
    logic [TRACE_TYPE_W-1:0] msg_type;
    logic [LINE_ADDR_W-1:0]  line_addr;
  } route_t;

  // carried fields as staged, without the timestamp bits
  typedef struct packed {
    logic                 snoop;
    logic [PAYLOAD_W-1:0] payload;
    dir_state_e           state_after;
    dir_state_e           state_before;
    logic                 error;
    logic [TXN_W-1:0]     txn_id;
    trace_point_e         point;
  } carry_t;

  typedef struct packed {
    carry_t                 fields;
    logic [STAMP_LOW_W-1:0] stamp_low;
  } carry_entry_t;

  // record bits outside the route fields, as the head pair leaves staging
  typedef struct packed {
    logic [RECORD_W-1:REC_ERROR_LSB] upper;
    logic [TXN_W-1:0]                txn_id;
    trace_point_e                    point;
  } record_carry_t;

  // helpers take whole structures and each reads only some fields
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic [RECORD_W-1:0] record_join(input route_t route,
                                                      input record_carry_t carry);
    return {
      carry.upper,
      route.partition,
      carry.txn_id,
      route.dst,
      route.src,
      carry.point,
      route.msg_type,
      route.line_addr
    };
  endfunction

  function automatic tap_route_t tap_route(input trace_tap_t tap);
    return
    '{
        valid: tap.valid,
        line_addr: tap.line_addr,
        msg_type: tap.msg_type,
        src: tap.src,
        dst: tap.dst,
        partition: tap.partition,
        targets: tap.targets
    }
    ;
  endfunction

  function automatic tap_carry_t tap_carry(input trace_tap_t tap);
    return
    '{
        point: tap.point,
        txn_id: tap.txn_id,
        error: tap.error,
        state_before: tap.state_before,
        state_after: tap.state_after,
        hash: tap.hash
    }
    ;
  endfunction

  function automatic trace_filter_t filter_settings(input trace_config_t config_q);
    return
    '{
        filter_addr: config_q.filter_addr,
        filter_mask: config_q.filter_mask,
        filter_agents: config_q.filter_agents,
        filter_types: config_q.filter_types,
        filter_partitions: config_q.filter_partitions
    }
    ;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
