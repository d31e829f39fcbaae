package mhn_pkg;

  // build sizes
`ifdef MHN_SMALL
  localparam int unsigned SF_SETS = 256;
  localparam int unsigned TRACKERS = 32;
  localparam int unsigned RESERVED_PER_REQUESTER = 1;
`else
  localparam int unsigned SF_SETS = 4096;
  localparam int unsigned TRACKERS = 128;
  localparam int unsigned RESERVED_PER_REQUESTER = 2;
`endif

  // addresses
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned LINE_BYTES = 64;

  // agents
  localparam int unsigned CLUSTERS = 16;
  localparam int unsigned CLUSTER_W = 4;
  localparam int unsigned REQUESTERS = 17;
  localparam int unsigned REQUESTER_W = 5;
  localparam int unsigned IO_REQUESTER = 16;
  localparam int unsigned PARTITIONS = 8;
  localparam int unsigned PARTITION_W = 3;
  localparam int unsigned QOS_CLASSES = 4;
  localparam int unsigned QOS_W = 2;
  localparam int unsigned WEIGHT_W = 4;

  // trace agent codes beyond the requesters
  localparam int unsigned AGENT_W = 5;
  localparam logic [AGENT_W-1:0] AGENT_IO = 5'd16;
  localparam logic [AGENT_W-1:0] AGENT_HOME = 5'd17;
  localparam logic [AGENT_W-1:0] AGENT_MEMORY = 5'd18;

  // transaction ids
  localparam int unsigned TXN_W = 8;
  localparam int unsigned TRACKER_W = $clog2(TRACKERS);
  localparam int unsigned BI_SLOTS = 8;
  localparam int unsigned BI_SLOT_W = 3;
  localparam int unsigned HOME_IDS = TRACKERS + BI_SLOTS;
  localparam logic [TXN_W-1:0] HID_SLOT_BASE = 8'h80;
  localparam logic [TXN_W-1:0] HID_DISCARD = 8'hFF;

  // snoop filter
  localparam int unsigned SF_WAYS = 16;
  localparam int unsigned SF_WAY_W = 4;
  localparam int unsigned SF_SET_W = $clog2(SF_SETS);
  localparam int unsigned SF_TAG_W = LINE_ADDR_W - SF_SET_W;
  localparam int unsigned SF_BANKS = 4;
  localparam int unsigned SF_BANK_W = 2;
  localparam int unsigned SF_BANK_ROWS = SF_SETS / SF_BANKS;
  localparam int unsigned SF_STATE_W = 2;
  localparam int unsigned SF_ENTRY_W = SF_TAG_W + SF_STATE_W + CLUSTERS;
  localparam int unsigned SF_ECC_W = 7;
  localparam int unsigned SF_PLRU_W = SF_WAYS - 1;
  localparam int unsigned SF_ROW_W = SF_WAYS * (SF_ENTRY_W + SF_ECC_W) + SF_PLRU_W;
  localparam int unsigned SF_INIT_ROWS_PER_CYCLE = SF_BANKS;

  // data
  localparam int unsigned DATA_W = 512;
  localparam int unsigned MASK_W = DATA_W / 8;
  localparam int unsigned DB_LINES = 64;
  localparam int unsigned DB_LINE_W = 6;
  localparam int unsigned IO_DB_LINES = 16;
  localparam int unsigned OPERAND_W = 128;
  localparam int unsigned HASH_W = 32;

  // memory and i/o ports
  localparam int unsigned MEM_ID_W = 5;
  localparam int unsigned MEM_IDS = 32;
  localparam int unsigned IO_ID_W = 8;
  localparam int unsigned IO_DATA_W = 128;
  localparam int unsigned IO_STRB_W = IO_DATA_W / 8;
  localparam int unsigned IO_TAG_W = 5;
  localparam int unsigned POISON_ENTRIES = 8;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  // admission
  localparam int unsigned VT_W = 24;
  localparam int unsigned ALLOWANCE_W = 16;
  localparam int unsigned VT_STEP_W = 13;
  localparam logic [ALLOWANCE_W-1:0] ALLOWANCE_RESET = 16'd65535;
  localparam logic [VT_W-1:0] VT_LAG_LIMIT = 24'h40_0000;
  localparam int unsigned SHARED_TRACKERS = TRACKERS - REQUESTERS * RESERVED_PER_REQUESTER;
  localparam int unsigned CAP_W = 8;
  localparam int unsigned RETRY_QUEUE_DEPTH = 16;

  // trace
  localparam int unsigned TRACE_RECORDS = 4096;
  localparam int unsigned TRACE_ROWS = TRACE_RECORDS / 2;
  localparam int unsigned TRACE_ROW_W_ADDR = $clog2(TRACE_ROWS);
  localparam int unsigned TIMESTAMP_W = 32;
  localparam int unsigned TRACE_SNAP_ENTRIES = HOME_IDS;

  // apb
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned TRACE_REG_ADDR_W = 12;

  // request opcodes, 0 to 6 on REQ, the rest internal to the i/o path
  typedef enum logic [3:0] {
    REQ_READ_SHARED    = 4'd0,
    REQ_READ_EXCLUSIVE = 4'd1,
    REQ_UPGRADE        = 4'd2,
    REQ_WRITE_BACK     = 4'd3,
    REQ_CLEAN_EVICT    = 4'd4,
    REQ_ATOMIC         = 4'd5,
    REQ_CREDIT_RETURN  = 4'd6,
    REQ_READ_ONCE      = 4'd8,
    REQ_WRITE_UNIQUE   = 4'd9
  } req_op_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_AND  = 4'd2,
    AMO_OR   = 4'd3,
    AMO_XOR  = 4'd4,
    AMO_SMIN = 4'd5,
    AMO_SMAX = 4'd6,
    AMO_UMIN = 4'd7,
    AMO_UMAX = 4'd8,
    AMO_CAS  = 4'd9
  } amo_op_e;

  typedef enum logic [1:0] {
    SNP_INVALIDATE    = 2'd0,
    SNP_FWD_SHARED    = 2'd1,
    SNP_FWD_EXCLUSIVE = 2'd2
  } snp_op_e;

  typedef enum logic [2:0] {
    RSPI_INV_ACK       = 3'd0,
    RSPI_FWD_ACK_CLEAN = 3'd1,
    RSPI_FWD_ACK_DIRTY = 3'd2,
    RSPI_FWD_ACK_MISS  = 3'd3,
    RSPI_COMP_ACK      = 3'd4
  } rsp_in_op_e;

  typedef enum logic [2:0] {
    RSPO_RETRY        = 3'd0,
    RSPO_CREDIT_GRANT = 3'd1,
    RSPO_GRANT_M      = 3'd2,
    RSPO_NACK         = 3'd3,
    RSPO_WB_PULL      = 3'd4,
    RSPO_COMP         = 3'd5
  } rsp_out_op_e;

  typedef enum logic [1:0] {
    DATO_DATA_S      = 2'd0,
    DATO_DATA_E      = 2'd1,
    DATO_ATOMIC_DATA = 2'd2
  } dat_out_op_e;

  typedef enum logic [SF_STATE_W-1:0] {
    DIR_I = 2'd0,
    DIR_S = 2'd1,
    DIR_E = 2'd2
  } dir_state_e;

  // cluster channel messages
  typedef struct packed {
    req_op_e                opcode;
    logic [REQUESTER_W-1:0] requester;
    logic [TXN_W-1:0]       txn_id;
    logic [ADDR_W-1:0]      addr;
    logic                   credited;
    amo_op_e                amo_op;
    logic                   amo_size;
    logic [OPERAND_W-1:0]   operand;
  } req_msg_t;

  typedef struct packed {
    snp_op_e                opcode;
    logic [CLUSTERS-1:0]    targets;
    logic [TXN_W-1:0]       hid;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic                   fwd_home;
    logic [CLUSTER_W-1:0]   fwd_cluster;
    logic [TXN_W-1:0]       fwd_txn_id;
  } snp_msg_t;

  typedef struct packed {
    logic                 valid;
    rsp_in_op_e           opcode;
    logic [CLUSTER_W-1:0] src;
    logic [TXN_W-1:0]     hid;
  } rsp_in_msg_t;

  typedef struct packed {
    logic [CLUSTER_W-1:0] src;
    logic [TXN_W-1:0]     hid;
    logic [DATA_W-1:0]    data;
  } dat_in_msg_t;

  typedef struct packed {
    rsp_out_op_e          opcode;
    logic [CLUSTER_W-1:0] dst;
    logic [TXN_W-1:0]     txn_id;
    logic [TXN_W-1:0]     hid;
    logic                 inv_valid;
    logic [TXN_W-1:0]     inv_hid;
    logic [TXN_W-1:0]     sender;
  } rsp_out_msg_t;

  typedef struct packed {
    dat_out_op_e          opcode;
    logic [CLUSTER_W-1:0] dst;
    logic [TXN_W-1:0]     txn_id;
    logic [TXN_W-1:0]     hid;
    logic [DATA_W-1:0]    data;
    logic                 error;
  } dat_out_msg_t;

  // filter entry and row
  typedef struct packed {
    logic [SF_TAG_W-1:0] tag;
    dir_state_e          state;
    logic [CLUSTERS-1:0] presence;
  } sf_entry_t;

  typedef struct packed {
    logic [SF_PLRU_W-1:0]                        plru;
    logic [SF_WAYS-1:0][SF_ECC_W+SF_ENTRY_W-1:0] ways;
  } sf_row_t;

  // ingress to tracker table
  typedef struct packed {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [REQUESTER_W-1:0] requester;
    req_op_e                opcode;
  } cam_search_t;

  typedef struct packed {
    logic                 hit;
    logic [TXN_W-1:0]     head_hid;
    logic [TXN_W-1:0]     tail_hid;
    logic                 duplicate;
    logic                 free_valid;
    logic [TRACKER_W-1:0] free_index;
  } cam_result_t;

  typedef struct packed {
    logic                   valid;
    req_op_e                opcode;
    logic [REQUESTER_W-1:0] requester;
    logic [PARTITION_W-1:0] partition;
    logic [TXN_W-1:0]       txn_id;
    logic [ADDR_W-1:0]      addr;
    amo_op_e                amo_op;
    logic                   amo_size;
    logic [OPERAND_W-1:0]   operand;
    logic [IO_TAG_W-1:0]    io_tag;
    logic                   db_valid;
    logic [DB_LINE_W-1:0]   db_line;
  } alloc_req_t;

  typedef struct packed {
    logic                   valid;
    logic [REQUESTER_W-1:0] requester;
    logic [PARTITION_W-1:0] partition;
    logic [TRACKER_W-1:0]   index;
  } tracker_free_t;

  // writeback classification against outstanding invalidates
  typedef struct packed {
    logic                 valid;
    logic [TXN_W-1:0]     hid;
    logic [CLUSTER_W-1:0] cluster;
  } inv_query_t;

  // i/o admission result
  typedef struct packed {
    logic                valid;
    logic                accepted;
    logic [IO_TAG_W-1:0] io_tag;
  } io_admit_t;

  // directory decision, made in S2 and kept by the tracker
  typedef enum logic [3:0] {
    GRANT_NONE        = 4'd0,
    GRANT_DATA_S      = 4'd1,
    GRANT_DATA_E      = 4'd2,
    GRANT_GRANT_M     = 4'd3,
    GRANT_NACK        = 4'd4,
    GRANT_COMP        = 4'd5,
    GRANT_WB_PULL     = 4'd6,
    GRANT_ATOMIC_DATA = 4'd7,
    GRANT_IO_READ     = 4'd8,
    GRANT_IO_WRITE    = 4'd9
  } grant_e;

  typedef struct packed {
    logic                snoop_valid;
    snp_op_e             snoop_op;
    logic [CLUSTERS-1:0] snoop_targets;
    logic                fwd_home;
    logic                need_db_line;
    logic                mem_read;
    logic                mem_read_on_miss;
    logic                wb_data_to_mem;
    grant_e              grant;
    dir_state_e          state_before;
    dir_state_e          state_after;
    logic [CLUSTERS-1:0] presence_before;
    logic [CLUSTERS-1:0] presence_after;
  } dir_decision_t;

  // tracker table to filter pipeline
  typedef struct packed {
    logic [TXN_W-1:0]       hid;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [REQUESTER_W-1:0] requester;
    logic [PARTITION_W-1:0] partition;
    req_op_e                opcode;
  } lookup_req_t;

  typedef enum logic [1:0] {
    LOOKUP_DONE           = 2'd0,
    LOOKUP_BEHIND_SLOT    = 2'd1,
    LOOKUP_REPLAY_NO_SLOT = 2'd2
  } lookup_outcome_e;

  typedef struct packed {
    logic                 valid;
    logic [TXN_W-1:0]     hid;
    lookup_outcome_e      outcome;
    logic [BI_SLOT_W-1:0] slot;
    dir_decision_t        decision;
  } lookup_result_t;

  // filter pipeline to back-invalidation engine
  typedef struct packed {
    logic                   valid;
    logic [BI_SLOT_W-1:0]   slot;
    logic [LINE_ADDR_W-1:0] line_addr;
    dir_state_e             state;
    logic [CLUSTERS-1:0]    presence;
    logic [PARTITION_W-1:0] partition;
  } evict_t;

  // slot creation and progress
  typedef struct packed {
    logic                   valid;
    logic [BI_SLOT_W-1:0]   slot;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [PARTITION_W-1:0] partition;
  } slot_create_t;

  typedef struct packed {
    logic                 valid;
    logic [BI_SLOT_W-1:0] slot;
  } slot_event_t;

  // snoop requests from trackers and slots
  typedef struct packed {
    logic [TXN_W-1:0]       hid;
    snp_op_e                opcode;
    logic [CLUSTERS-1:0]    targets;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic                   fwd_home;
    logic [CLUSTER_W-1:0]   fwd_cluster;
    logic [TXN_W-1:0]       fwd_txn_id;
    logic                   owner_valid;
    logic [CLUSTER_W-1:0]   owner;
  } snoop_req_t;

  // rule 5 search and pull of waiting writebacks
  typedef struct packed {
    logic                   valid;
    logic [TXN_W-1:0]       owner_hid;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [CLUSTERS-1:0]    targets;
    logic                   data_valid;
    logic [CLUSTER_W-1:0]   data_cluster;
  } wb_pull_search_t;

  // acknowledgment state per home id
  typedef struct packed {
    logic snooped;
    logic acks_done;
    logic data_pending;
    logic fwd_miss;
    logic fwd_dirty;
    logic data_from_cluster;
  } ack_status_t;

  typedef struct packed {
    logic             valid;
    logic [TXN_W-1:0] hid;
  } hid_event_t;

  // data buffer
  // bind names a line the i/o slave reserved earlier instead of taking a free one
  typedef struct packed {
    logic                 valid;
    logic [TXN_W-1:0]     hid;
    logic                 bind_line;
    logic [DB_LINE_W-1:0] line;
  } db_alloc_req_t;

  typedef struct packed {
    logic                 valid;
    logic [TXN_W-1:0]     hid;
    logic [DB_LINE_W-1:0] line;
    logic                 error;
  } db_fill_t;

  typedef struct packed {
    logic                 valid;
    logic [DB_LINE_W-1:0] line;
  } db_release_t;

  typedef enum logic [1:0] {
    DATSRC_LINE      = 2'd0,
    DATSRC_IMMEDIATE = 2'd1
  } dat_source_e;

  typedef struct packed {
    dat_out_op_e          opcode;
    logic [CLUSTER_W-1:0] dst;
    logic [TXN_W-1:0]     txn_id;
    logic [TXN_W-1:0]     hid;
    dat_source_e          source;
    logic [DB_LINE_W-1:0] line;
    logic [63:0]          immediate;
    logic                 error;
    logic                 release_line;
  } dat_out_cmd_t;

  typedef struct packed {
    logic                 valid;
    logic [DB_LINE_W-1:0] line;
  } db_read_req_t;

  typedef struct packed {
    logic              valid;
    logic [DATA_W-1:0] data;
    logic [MASK_W-1:0] mask;
    logic              error;
  } db_read_data_t;

  typedef struct packed {
    logic                 valid;
    logic [DB_LINE_W-1:0] line;
    logic [DATA_W-1:0]    data;
    logic [MASK_W-1:0]    mask;
    logic                 error;
  } db_write_t;

  // memory master
  typedef struct packed {
    logic [TXN_W-1:0]       hid;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic                   line_valid;
    logic [DB_LINE_W-1:0]   line;
    logic                   direct;
    dat_out_cmd_t           direct_cmd;
  } mem_read_req_t;

  // write request
  typedef struct packed {
    logic                   io_write;
    logic [IO_TAG_W-1:0]    io_tag;
    logic [TXN_W-1:0]       hid;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [DB_LINE_W-1:0]   line;
    logic                   partial;
    logic                   release_line;
  } mem_write_req_t;

  // memory B of a WriteUnique line, back to the i/o slave
  typedef struct packed {
    logic                valid;
    logic [IO_TAG_W-1:0] io_tag;
    logic                error;
  } mem_io_b_t;

  typedef struct packed {
    logic [TXN_W-1:0]     hid;
    logic                 line_valid;
    logic [DB_LINE_W-1:0] line;
    logic [DATA_W-1:0]    data;
    logic                 error;
    logic                 direct;
    dat_out_cmd_t         direct_cmd;
  } mem_fill_t;

  // atomics
  typedef struct packed {
    logic [TXN_W-1:0]         hid;
    logic [DB_LINE_W-1:0]     line;
    amo_op_e                  op;
    logic                     size;
    logic [LINE_OFFSET_W-1:0] offset;
    logic [OPERAND_W-1:0]     operand;
  } alu_req_t;

  typedef struct packed {
    logic             valid;
    logic [TXN_W-1:0] hid;
    logic [63:0]      old_value;
    logic             error;
  } alu_done_t;

  // i/o line requests
  typedef struct packed {
    req_op_e                opcode;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [IO_TAG_W-1:0]    io_tag;
    logic [IO_ID_W-1:0]     axi_id;
    logic [DB_LINE_W-1:0]   db_line;
    logic                   credited;
  } io_req_t;

  typedef struct packed {
    logic                valid;
    logic [IO_TAG_W-1:0] io_tag;
    logic                error;
  } io_done_t;

  // trace taps
  typedef enum logic [1:0] {
    POINT_IN     = 2'd0,
    POINT_OUT    = 2'd1,
    POINT_ACCEPT = 2'd2,
    POINT_MEMORY = 2'd3
  } trace_point_e;

  localparam int unsigned TRACE_TYPE_W = 6;

  typedef struct packed {
    logic                    valid;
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
    logic [HASH_W-1:0]       hash;
    logic [CLUSTERS-1:0]     targets;
    logic [TXN_W-1:0]        hid;
  } trace_tap_t;

  // home txn_id of a message in its handshake cycle, for the trace's line lookup
  typedef struct packed {
    logic             valid;
    logic [TXN_W-1:0] hid;
  } trace_query_t;

  localparam int unsigned QUERY_RSP_IN0 = 0;
  localparam int unsigned QUERY_RSP_IN1 = 1;
  localparam int unsigned QUERY_DAT_IN = 2;
  localparam int unsigned QUERY_RSP_OUT = 3;
  localparam int unsigned QUERY_DAT_OUT = 4;
  localparam int unsigned QUERIES = 5;

  // partition and states of a transaction, kept with its memory write
  typedef struct packed {
    logic [PARTITION_W-1:0] partition;
    dir_state_e             state_before;
    dir_state_e             state_after;
  } trace_note_t;

  // error flag of a REQ record, known three cycles after the handshake
  typedef struct packed {
    logic valid;
    logic error;
  } trace_req_error_t;

  // tap numbering, one slot per capture source
  localparam int unsigned TAP_REQ = 0;
  localparam int unsigned TAP_RSP_IN0 = 1;
  localparam int unsigned TAP_RSP_IN1 = 2;
  localparam int unsigned TAP_DAT_IN = 3;
  localparam int unsigned TAP_IO_REQ = 4;
  localparam int unsigned TAP_SNP = 5;
  localparam int unsigned TAP_RSP_OUT = 6;
  localparam int unsigned TAP_DAT_OUT = 7;
  localparam int unsigned TAP_IO_RSP = 8;
  localparam int unsigned TAP_ACCEPT = 9;
  localparam int unsigned TAP_BI_ACCEPT = 10;
  localparam int unsigned TAP_MEM_AR = 11;
  localparam int unsigned TAP_MEM_AW = 12;
  localparam int unsigned TAP_MEM_R = 13;
  localparam int unsigned TAP_MEM_B = 14;
  localparam int unsigned TAP_IO_B = 15;
  localparam int unsigned TAPS = 16;

  // trace snapshot
  typedef struct packed {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] line_addr;
  } line_req_t;

  typedef struct packed {
    logic                   valid;
    logic [TXN_W-1:0]       hid;
    logic [REQUESTER_W-1:0] requester;
    req_op_e                opcode;
    logic [TXN_W-1:0]       txn_id;
    logic                   active;
    logic                   looked_up;
    logic                   granted;
    logic                   compack_pending;
  } snap_entry_t;

  // entries of a snapshot search, two per cycle, with done on the last pair
  typedef struct packed {
    logic              done;
    snap_entry_t [1:0] entries;
  } snap_stream_t;

  typedef struct packed {
    logic                valid;
    logic                hit;
    logic [SF_WAY_W-1:0] way;
    sf_entry_t           entry;
  } sf_debug_rsp_t;

  // register configuration
  typedef struct packed {
    logic [REQUESTERS-1:0][PARTITION_W-1:0] partition;
    logic [REQUESTERS-1:0][QOS_W-1:0]       qos_class;
    logic [QOS_CLASSES-1:0][WEIGHT_W-1:0]   weight;
    logic [ALLOWANCE_W-1:0]                 allowance;
    logic [PARTITIONS-1:0][CAP_W-1:0]       cap;
  } admit_cfg_t;

  typedef logic [PARTITIONS-1:0][SF_WAYS-1:0] way_masks_t;

  // trace interrupt events
  localparam int unsigned TRACE_IRQ_W = 3;
  localparam int unsigned TRACE_IRQ_TRIGGERED = 0;
  localparam int unsigned TRACE_IRQ_FROZEN = 1;
  localparam int unsigned TRACE_IRQ_OVERFLOW = 2;

  // trace register window, forwarded from the apb block
  typedef struct packed {
    logic                        valid;
    logic                        write;
    logic [TRACE_REG_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0]       wdata;
    logic [APB_STRB_W-1:0]       strobe;
  } trace_reg_req_t;

  typedef struct packed {
    logic                  ack;
    logic [APB_DATA_W-1:0] rdata;
    logic                  error;
  } trace_reg_rsp_t;

  // ras events
  typedef enum logic [2:0] {
    RAS_SF_CORRECTED   = 3'd0,
    RAS_SF_UNCORRECTED = 3'd1,
    RAS_MEM_READ       = 3'd2,
    RAS_MEM_WRITE      = 3'd3,
    RAS_POISON_FULL    = 3'd4,
    RAS_PROTOCOL       = 3'd5,
    RAS_CONFIG         = 3'd6
  } ras_kind_e;

  typedef enum logic [2:0] {
    PROTO_UNEXPECTED_RSP  = 3'd0,
    PROTO_UNEXPECTED_DATA = 3'd1,
    PROTO_DUPLICATE       = 3'd2,
    PROTO_NO_CREDIT       = 3'd3,
    PROTO_UNKNOWN_OPCODE  = 3'd4
  } proto_error_e;

  typedef enum logic [1:0] {
    CFG_EMPTY_WAY_MASK = 2'd0,
    CFG_ZERO_WEIGHT    = 2'd1
  } config_error_e;

  localparam int unsigned RAS_INFO_W = 24;

  // info by kind: set, way and syndrome, or line and response, or source,
  // opcode and error code, or the configuration error and its index
  typedef struct packed {
    logic                   valid;
    ras_kind_e              kind;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [RAS_INFO_W-1:0]  info;
  } ras_event_t;

  // the snoop unit and the tracker table report each rsp in lane separately
  localparam int unsigned RSP_IN_LANES = 2;
  localparam int unsigned RAS_SOURCES = 8;
  localparam int unsigned RAS_SRC_INGRESS = 0;
  localparam int unsigned RAS_SRC_FILTER = 1;
  localparam int unsigned RAS_SRC_SNOOP = 2;
  localparam int unsigned RAS_SRC_DATA = 3;
  localparam int unsigned RAS_SRC_MEMORY = 4;
  localparam int unsigned RAS_SRC_TRACKER = 5;
  localparam int unsigned RAS_SRC_SNOOP_LANE1 = 6;
  localparam int unsigned RAS_SRC_TRACKER_LANE1 = 7;

  // helpers
  function automatic logic [TXN_W-1:0] slot_hid(input logic [BI_SLOT_W-1:0] slot);
    return HID_SLOT_BASE | TXN_W'(slot);
  endfunction

  function automatic logic hid_is_slot(input logic [TXN_W-1:0] hid);
    return hid[TXN_W-1] && hid != HID_DISCARD;
  endfunction

  function automatic logic [HASH_W-1:0] line_hash(input logic [DATA_W-1:0] data);
    logic [HASH_W-1:0] folded;
    folded = '0;
    for (int unsigned word = 0; word < DATA_W / HASH_W; word++) begin
      folded ^= data[word*HASH_W+:HASH_W];
    end
    return folded;
  endfunction

endpackage
