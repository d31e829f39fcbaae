package mhn_trk_pkg;

  import mhn_pkg::*;

  // chain entries: trackers first, then back-invalidation slots
  localparam int unsigned ENTRIES = TRACKERS + BI_SLOTS;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  // atomics in flight between the alu and dat out
  localparam int unsigned AMO_QUEUE_DEPTH = 4;
  localparam int unsigned AMO_COUNT_W = $clog2(AMO_QUEUE_DEPTH + 1);

  typedef enum logic [2:0] {
    LK_WAIT   = 3'd0,
    LK_WAKE   = 3'd1,
    LK_READY  = 3'd2,
    LK_LOOKUP = 3'd3,
    LK_REPLAY = 3'd4,
    LK_ACTIVE = 3'd5
  } lookup_state_e;

  // what each tracker shows to the arbiters, the chains and the snapshot
  typedef struct packed {
    logic                     valid;
    lookup_state_e            lk_state;
    logic                     pulled;
    logic                     pull_eligible;
    logic                     granted;
    logic                     compack_pending;
    logic                     compack_expected;
    logic                     unanswered;
    // action requests
    logic                     req_line;
    logic                     req_snoop;
    logic                     req_read;
    logic                     req_data;
    logic                     req_rsp;
    logic                     req_write;
    logic                     req_alu;
    logic                     req_io;
    logic                     req_release;
    logic                     req_retire;
    // request
    req_op_e                  opcode;
    logic [REQUESTER_W-1:0]   requester;
    logic [PARTITION_W-1:0]   partition;
    logic [TXN_W-1:0]         txn_id;
    logic [LINE_OFFSET_W-1:0] offset;
    amo_op_e                  amo_op;
    logic                     amo_size;
    logic [IO_TAG_W-1:0]      io_tag;
    // payload pieces
    logic                     bind_line;
    logic [DB_LINE_W-1:0]     bind_target;
    snp_op_e                  snoop_op;
    logic                     fwd_home;
    logic                     owner_valid;
    logic                     line_valid;
    logic [DB_LINE_W-1:0]     line;
    logic                     read_direct;
    dat_out_op_e              data_op;
    logic                     data_error;
    logic                     data_release;
    rsp_out_op_e              rsp_op;
    logic [TXN_W-1:0]         rsp_hid;
    logic                     write_partial;
    logic                     write_release;
    logic                     io_error;
  } entry_view_t;

  // the fields of a tracker that the chains, the lookup order and the
  // snapshot read, which is all that crosses to the search part
  typedef struct packed {
    logic                   valid;
    lookup_state_e          lk_state;
    logic                   pulled;
    logic                   pull_eligible;
    logic                   granted;
    logic                   compack_pending;
    logic                   unanswered;
    req_op_e                opcode;
    logic [REQUESTER_W-1:0] requester;
    logic [TXN_W-1:0]       txn_id;
  } chain_view_t;

  // one-hot to index
  function automatic logic [TRACKER_W-1:0] tracker_index(input logic [TRACKERS-1:0] onehot);
    logic [TRACKER_W-1:0] index;
    index = '0;
    for (int unsigned b = 0; b < TRACKER_W; b++) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (((t >> b) & 1) != 0) begin
          index[b] = index[b] | onehot[t];
        end
      end
    end
    return index;
  endfunction

  function automatic logic [ENTRY_W-1:0] entry_index(input logic [ENTRIES-1:0] onehot);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int unsigned b = 0; b < ENTRY_W; b++) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (((e >> b) & 1) != 0) begin
          index[b] = index[b] | onehot[e];
        end
      end
    end
    return index;
  endfunction

  // lowest set bit, found through a prefix OR rather than an increment
  function automatic logic [TRACKERS-1:0] lowest_tracker(input logic [TRACKERS-1:0] vector);
    logic [TRACKERS-1:0] seen;
    seen = vector;
    for (int unsigned shift = 1; shift < TRACKERS; shift = shift * 2) begin
      seen = seen | (seen << shift);
    end
    return vector & ~(seen << 1);
  endfunction

  function automatic logic [ENTRIES-1:0] lowest_entry(input logic [ENTRIES-1:0] vector);
    logic [ENTRIES-1:0] seen;
    seen = vector;
    for (int unsigned shift = 1; shift < ENTRIES; shift = shift * 2) begin
      seen = seen | (seen << shift);
    end
    return vector & ~(seen << 1);
  endfunction

  function automatic logic [TXN_W-1:0] entry_hid(input logic [ENTRY_W-1:0] entry);
    if (entry < ENTRY_W'(TRACKERS)) begin
      return TXN_W'(entry);
    end
    return HID_SLOT_BASE | TXN_W'(entry - ENTRY_W'(TRACKERS));
  endfunction

  function automatic logic [ENTRY_W-1:0] slot_entry(input logic [BI_SLOT_W-1:0] slot);
    return ENTRY_W'(TRACKERS) + ENTRY_W'(slot);
  endfunction

endpackage
