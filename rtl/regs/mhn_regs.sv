module mhn_regs
  import mhn_pkg::*;
  import mhn_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apb
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection is ignored
    input logic [2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // status
    input logic [1:0] strap_slice_id,
    input logic sf_init_done,

    // configuration
    output admit_cfg_t reg_ing_cfg,
    output way_masks_t reg_sf_way_masks,

    // errors and trace
    input ras_event_t [RAS_SOURCES-1:0] ras_events,
    output trace_reg_req_t reg_trc_req,
    input trace_reg_rsp_t trc_reg_rsp,
    input logic [TRACE_IRQ_W-1:0] trc_reg_irq,
    output logic irq
);

  localparam int unsigned LANES = APB_DATA_W / 8;
  localparam int unsigned LINE_LOW_W = APB_DATA_W - LINE_OFFSET_W;
  localparam int unsigned TRACKER_FIELD_W = 8;
  localparam int unsigned SET_BITS_FIELD_W = 4;
  localparam int unsigned RESERVED_FIELD_W = 2;
  localparam int unsigned SHARED_FIELD_W = 8;
  localparam int unsigned BUFFER_BITS_FIELD_W = 4;
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = 4'd1;
  localparam logic [SF_WAYS-1:0] WAY_MASK_RESET = '1;
`ifdef MHN_TRACE_NO_STATE
  localparam logic TRACE_HAS_STATE = 1'b0;
`else
  localparam logic TRACE_HAS_STATE = 1'b1;
`endif
`ifdef MHN_TRACE_NO_HASH
  localparam logic TRACE_HAS_HASH = 1'b0;
`else
  localparam logic TRACE_HAS_HASH = 1'b1;
`endif

  // apb phases
  logic setup;
  logic access;
  logic pending_q;
  logic trace_q;
  logic [APB_DATA_W-1:0] read_data_q;
  logic error_q;
  logic write_done;
  logic [APB_DATA_W-1:0] write_mask;
  logic [APB_DATA_W-1:0] write_ones;

  // decode
  logic [WORD_ADDR_W-1:0] word;
  logic [REQUESTER_W-1:0] requester_index;
  logic in_trace_block;
  logic mapped;
  logic read_only;
  logic [APB_DATA_W-1:0] read_data;

  // registers
  logic [REQUESTERS-1:0][PARTITION_W-1:0] partition_q;
  logic [REQUESTERS-1:0][QOS_W-1:0] class_q;
  logic [QOS_CLASSES-1:0][WEIGHT_W-1:0] weight_q;
  logic [ALLOWANCE_W-1:0] allowance_q;
  logic [PARTITIONS-1:0][SF_WAYS-1:0] way_mask_q;
  logic [PARTITIONS-1:0][CAP_W-1:0] cap_q;
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic poison_lost_q;
  logic irq_q;
  trace_reg_req_t trace_req_q;

  // ras log
  logic [LOG_EVENTS-1:0] sf_ce_event;
  logic [LOG_EVENTS-1:0] sf_ue_event;
  logic [LOG_EVENTS-1:0] mem_event;
  logic [LOG_EVENTS-1:0] proto_event;
  logic [LOG_EVENTS-1:0] cfg_event;
  logic [LOG_EVENTS-1:0][$bits(sf_log_t)-1:0] sf_detail;
  logic [LOG_EVENTS-1:0][$bits(mem_log_t)-1:0] mem_detail;
  logic [LOG_EVENTS-1:0][$bits(proto_log_t)-1:0] proto_detail;
  logic [LOG_EVENTS-1:0][CFG_INFO_W-1:0] cfg_detail;
  logic poison_full_event;
  logic [LOG_EVENTS-1:0] mem_read_event;
  logic [IRQ_BITS-1:0] irq_set;

  logic sf_ce_valid;
  logic sf_ce_overflow;
  logic [LOG_COUNT_W-1:0] sf_ce_count;
  sf_log_t sf_ce_first;
  logic sf_ue_valid;
  logic sf_ue_overflow;
  logic [LOG_COUNT_W-1:0] sf_ue_count;
  sf_log_t sf_ue_first;
  logic mem_valid;
  logic mem_overflow;
  logic [LOG_COUNT_W-1:0] mem_count;
  mem_log_t mem_first;
  logic proto_valid;
  logic proto_overflow;
  logic [LOG_COUNT_W-1:0] proto_count;
  proto_log_t proto_first;
  logic cfg_valid;
  logic cfg_overflow;
  logic [LOG_COUNT_W-1:0] cfg_count;
  logic [CFG_INFO_W-1:0] cfg_first;

  // configuration errors made by a write
  logic weight_write;
  logic way_mask_write;
  logic [PARTITION_W-1:0] way_mask_index;
  logic [QOS_CLASSES-1:0][WEIGHT_W-1:0] weight_written;
  logic [SF_WAYS-1:0] way_mask_written;
  logic cfg_write_event;
  logic [CFG_INFO_W-1:0] cfg_write_detail;

  function automatic logic [APB_DATA_W-1:0] log_status(input logic valid, input logic overflow,
                                                       input logic poison_lost,
                                                       input logic [LOG_COUNT_W-1:0] count);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    value[LOG_VALID] = valid;
    value[LOG_OVERFLOW] = overflow;
    value[LOG_POISON_LOST] = poison_lost;
    value[LOG_COUNT_LSB+:LOG_COUNT_W] = count;
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] sf_location(input sf_log_t entry);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    value[SF_SET_FIELD_W-1:0] = entry.set;
    value[16+:SF_WAY_W] = entry.way;
    value[24+:SF_SYNDROME_W] = entry.syndrome;
    return value;
  endfunction

  // byte address bits 31:6 and 47:32 of a line
  function automatic logic [APB_DATA_W-1:0] address_low(input logic [LINE_LOW_W-1:0] line_low);
    return {line_low, LINE_OFFSET_W'(0)};
  endfunction

  function automatic logic [APB_DATA_W-1:0] address_high(
      input logic [LINE_ADDR_W-LINE_LOW_W-1:0] line_high);
    return APB_DATA_W'(line_high);
  endfunction

  // apb access: read data and error are taken in the setup phase, a write
  // lands at the end of the access phase
  assign setup = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable && pending_q;
  assign word = apb_paddr[APB_ADDR_W-1:2];
  assign requester_index = REQUESTER_W'(word - REG_REQUESTER_CFG[APB_ADDR_W-1:2]);
  assign in_trace_block = apb_paddr[APB_ADDR_W-1:TRACE_REG_ADDR_W] == TRACE_BLOCK;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      write_mask[lane*8+:8] = {8{apb_pstrb[lane]}};
    end
  end

  assign write_done = access && !trace_q && apb_pwrite && !error_q;
  assign write_ones = apb_pwdata & write_mask;

  // decode and read mux
  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    read_data = '0;
    unique case (word)
      REG_STATUS[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data[1:0] = strap_slice_id;
        read_data[8] = sf_init_done;
      end
      REG_BUILD[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data[TRACKER_FIELD_W-1:0] = TRACKER_FIELD_W'(TRACKERS);
        read_data[8+:SET_BITS_FIELD_W] = SET_BITS_FIELD_W'(SF_SET_W);
        read_data[12+:RESERVED_FIELD_W] = RESERVED_FIELD_W'(RESERVED_PER_REQUESTER);
        read_data[15:14] = strap_slice_id;
        read_data[16] = TRACE_HAS_STATE;
        read_data[17] = TRACE_HAS_HASH;
        read_data[24+:SHARED_FIELD_W] = SHARED_FIELD_W'(SHARED_TRACKERS);
      end
      REG_ID[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data = {ID_PART_NUMBER, ID_VERSION_MAJOR, ID_VERSION_MINOR};
      end
      REG_BUFFERS[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data[BUFFER_BITS_FIELD_W-1:0] = BUFFER_BITS_FIELD_W'($clog2(DB_LINES));
        read_data[4+:BUFFER_BITS_FIELD_W] = BUFFER_BITS_FIELD_W'($clog2(TRACE_RECORDS));
      end
      REG_IRQ_STATUS[APB_ADDR_W-1:2]: read_data[IRQ_BITS-1:0] = irq_status_q;
      REG_IRQ_ENABLE[APB_ADDR_W-1:2]: read_data[IRQ_BITS-1:0] = irq_enable_q;
      REG_CLASS_WEIGHT[APB_ADDR_W-1:2]: read_data[QOS_CLASSES*WEIGHT_W-1:0] = weight_q;
      REG_BURST_ALLOWANCE[APB_ADDR_W-1:2]: read_data[ALLOWANCE_W-1:0] = allowance_q;
      REG_SF_CE_STATUS[APB_ADDR_W-1:2]:
      read_data = log_status(sf_ce_valid, sf_ce_overflow, 1'b0, sf_ce_count);
      REG_SF_CE_LOCATION[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data = sf_location(sf_ce_first);
      end
      REG_SF_UE_STATUS[APB_ADDR_W-1:2]:
      read_data = log_status(sf_ue_valid, sf_ue_overflow, 1'b0, sf_ue_count);
      REG_SF_UE_LOCATION[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data = sf_location(sf_ue_first);
      end
      REG_MEM_STATUS[APB_ADDR_W-1:2]:
      read_data = log_status(mem_valid, mem_overflow, poison_lost_q, mem_count);
      REG_MEM_ADDR_LO[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data = address_low(mem_first.line_addr[LINE_LOW_W-1:0]);
      end
      REG_MEM_ADDR_HI[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data = address_high(mem_first.line_addr[LINE_ADDR_W-1:LINE_LOW_W]);
      end
      REG_MEM_INFO[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data[1:0] = mem_first.resp;
        read_data[4] = mem_first.channel;
      end
      REG_PROTO_STATUS[APB_ADDR_W-1:2]:
      read_data = log_status(proto_valid, proto_overflow, 1'b0, proto_count);
      REG_PROTO_INFO[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data[PROTO_INFO_W-1:0] = proto_first.info;
      end
      REG_PROTO_ADDR_LO[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data = address_low(proto_first.line_addr[LINE_LOW_W-1:0]);
      end
      REG_PROTO_ADDR_HI[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data = address_high(proto_first.line_addr[LINE_ADDR_W-1:LINE_LOW_W]);
      end
      REG_CFG_STATUS[APB_ADDR_W-1:2]:
      read_data = log_status(cfg_valid, cfg_overflow, 1'b0, cfg_count);
      REG_CFG_INFO[APB_ADDR_W-1:2]: begin
        read_only = 1'b1;
        read_data[CFG_INFO_W-1:0] = cfg_first;
      end
      default: begin
        if (word >= REG_REQUESTER_CFG[APB_ADDR_W-1:2]
            && word < REG_REQUESTER_CFG[APB_ADDR_W-1:2] + WORD_ADDR_W'(REQUESTERS)) begin
          read_data[PARTITION_W-1:0] = partition_q[requester_index];
          read_data[4+:QOS_W] = class_q[requester_index];
        end else if (word >= REG_WAY_MASK[APB_ADDR_W-1:2]
                     && word < REG_WAY_MASK[APB_ADDR_W-1:2] + WORD_ADDR_W'(PARTITIONS)) begin
          read_data[SF_WAYS-1:0] = way_mask_q[word[PARTITION_W-1:0]];
        end else if (word >= REG_SHARED_CAP[APB_ADDR_W-1:2]
                     && word < REG_SHARED_CAP[APB_ADDR_W-1:2] + WORD_ADDR_W'(PARTITIONS)) begin
          read_data[CAP_W-1:0] = cap_q[word[PARTITION_W-1:0]];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      trace_q <= 1'b0;
      error_q <= 1'b0;
      read_data_q <= '0;
    end else if (setup) begin
      pending_q <= 1'b1;
      trace_q <= in_trace_block;
      error_q <= !in_trace_block && (!mapped || (apb_pwrite && read_only));
      read_data_q <= (mapped && !apb_pwrite) ? read_data : '0;
    end else if (apb_pready) begin
      pending_q <= 1'b0;
    end
  end

  assign apb_pready  = access && (!trace_q || trc_reg_rsp.ack);
  assign apb_prdata  = trace_q ? trc_reg_rsp.rdata : read_data_q;
  assign apb_pslverr = trace_q ? trc_reg_rsp.error : error_q;

  // trace window, one request per access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_req_q <= '0;
    end else begin
      trace_req_q.valid <= setup && in_trace_block;
      if (setup && in_trace_block) begin
        trace_req_q.write  <= apb_pwrite;
        trace_req_q.addr   <= apb_paddr[TRACE_REG_ADDR_W-1:0];
        trace_req_q.wdata  <= apb_pwdata;
        trace_req_q.strobe <= apb_pstrb;
      end
    end
  end

  assign reg_trc_req = trace_req_q;

  // configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partition_q <= '0;
      class_q <= '0;
      weight_q <= {QOS_CLASSES{WEIGHT_RESET}};
      allowance_q <= ALLOWANCE_RESET;
      way_mask_q <= {PARTITIONS{WAY_MASK_RESET}};
      cap_q <= {PARTITIONS{CAP_W'(SHARED_TRACKERS)}};
      irq_enable_q <= '0;
    end else if (write_done) begin
      for (int unsigned r = 0; r < REQUESTERS; r++) begin
        if (word == REG_REQUESTER_CFG[APB_ADDR_W-1:2] + WORD_ADDR_W'(r)) begin
          if (apb_pstrb[0]) begin
            partition_q[r] <= apb_pwdata[PARTITION_W-1:0];
            class_q[r] <= apb_pwdata[4+:QOS_W];
          end
        end
      end
      for (int unsigned p = 0; p < PARTITIONS; p++) begin
        if (word == REG_WAY_MASK[APB_ADDR_W-1:2] + WORD_ADDR_W'(p)) begin
          way_mask_q[p] <= way_mask_written;
        end
        if (word == REG_SHARED_CAP[APB_ADDR_W-1:2] + WORD_ADDR_W'(p) && apb_pstrb[0]) begin
          cap_q[p] <= apb_pwdata[CAP_W-1:0];
        end
      end
      if (word == REG_CLASS_WEIGHT[APB_ADDR_W-1:2]) begin
        weight_q <= weight_written;
      end
      if (word == REG_BURST_ALLOWANCE[APB_ADDR_W-1:2]) begin
        allowance_q <= (allowance_q & ~write_mask[ALLOWANCE_W-1:0]) | write_ones[ALLOWANCE_W-1:0];
      end
      if (word == REG_IRQ_ENABLE[APB_ADDR_W-1:2]) begin
        irq_enable_q <= ((irq_enable_q & ~write_mask[IRQ_BITS-1:0]) | write_ones[IRQ_BITS-1:0])
            & IRQ_MASK;
      end
    end
  end

  assign reg_ing_cfg.partition = partition_q;
  assign reg_ing_cfg.qos_class = class_q;
  assign reg_ing_cfg.weight = weight_q;
  assign reg_ing_cfg.allowance = allowance_q;
  assign reg_ing_cfg.cap = cap_q;
  assign reg_sf_way_masks = way_mask_q;

  // a write that leaves a weight or a way mask at 0 logs a configuration error
  assign weight_write = write_done && word == REG_CLASS_WEIGHT[APB_ADDR_W-1:2];
  assign weight_written = (weight_q & ~write_mask[QOS_CLASSES*WEIGHT_W-1:0])
      | write_ones[QOS_CLASSES*WEIGHT_W-1:0];
  assign way_mask_index = word[PARTITION_W-1:0];
  assign way_mask_write = write_done && word >= REG_WAY_MASK[APB_ADDR_W-1:2]
      && word < REG_WAY_MASK[APB_ADDR_W-1:2] + WORD_ADDR_W'(PARTITIONS);
  assign way_mask_written = (way_mask_q[way_mask_index] & ~write_mask[SF_WAYS-1:0])
      | write_ones[SF_WAYS-1:0];

  always_comb begin
    cfg_write_event  = 1'b0;
    cfg_write_detail = '0;
    if (way_mask_write && way_mask_written == '0) begin
      cfg_write_event = 1'b1;
      cfg_write_detail[1:0] = CFG_EMPTY_WAY_MASK;
      cfg_write_detail[4+:PARTITION_W] = way_mask_index;
    end
    if (weight_write) begin
      for (int c = QOS_CLASSES - 1; c >= 0; c--) begin
        if (weight_written[c] == '0) begin
          cfg_write_event = 1'b1;
          cfg_write_detail[1:0] = CFG_ZERO_WEIGHT;
          cfg_write_detail[4+:PARTITION_W] = PARTITION_W'(c);
        end
      end
    end
  end

  // ras events sorted into the log parts
  // filter events carry the set in the low line address bits and the way and
  // syndrome in info. protocol and configuration events carry the low bits
  // of PROTO_INFO and CFG_INFO in info.
  always_comb begin
    sf_ce_event = '0;
    sf_ue_event = '0;
    mem_event = '0;
    proto_event = '0;
    cfg_event = '0;
    sf_detail = '0;
    mem_detail = '0;
    proto_detail = '0;
    cfg_detail = '0;
    poison_full_event = 1'b0;
    mem_read_event = '0;
    for (int unsigned slot = 0; slot < RAS_SOURCES; slot++) begin
      ras_event_t ras;
      sf_log_t sf_entry;
      mem_log_t mem_entry;
      proto_log_t proto_entry;
      ras = ras_events[log_source(slot)];
      sf_entry.set = SF_SET_FIELD_W'(ras.line_addr[SF_SET_W-1:0]);
      sf_entry.way = ras.info[SF_WAY_W-1:0];
      sf_entry.syndrome = ras.info[SF_WAY_W+:SF_SYNDROME_W];
      mem_entry.line_addr = ras.line_addr;
      mem_entry.resp = ras.info[1:0];
      mem_entry.channel = ras.kind != RAS_MEM_READ;
      proto_entry.line_addr = ras.line_addr;
      proto_entry.info = PROTO_INFO_W'(ras.info);
      sf_detail[slot] = sf_entry;
      mem_detail[slot] = mem_entry;
      proto_detail[slot] = proto_entry;
      cfg_detail[slot] = ras.info[CFG_INFO_W-1:0];
      sf_ce_event[slot] = ras.valid && ras.kind == RAS_SF_CORRECTED;
      sf_ue_event[slot] = ras.valid && ras.kind == RAS_SF_UNCORRECTED;
      mem_event[slot] = ras.valid && ras.kind inside {RAS_MEM_READ, RAS_MEM_WRITE, RAS_POISON_FULL};
      mem_read_event[slot] = ras.valid && ras.kind == RAS_MEM_READ;
      proto_event[slot] = ras.valid && ras.kind == RAS_PROTOCOL;
      cfg_event[slot] = ras.valid && ras.kind == RAS_CONFIG;
      poison_full_event |= ras.valid && ras.kind == RAS_POISON_FULL;
    end
    cfg_event[LOG_EVENT_INTERNAL]  = cfg_write_event;
    cfg_detail[LOG_EVENT_INTERNAL] = cfg_write_detail;
  end

  mhn_regs_log #(
      .DETAIL_W($bits(sf_log_t))
  ) u_sf_ce_log (
      .clk(clk),
      .rst_n(rst_n),
      .log_event(sf_ce_event),
      .log_detail(sf_detail),
      .reg_clear_valid(clear_bit(REG_SF_CE_STATUS, 5'(LOG_VALID))),
      .reg_clear_overflow(clear_bit(REG_SF_CE_STATUS, 5'(LOG_OVERFLOW))),
      .log_valid(sf_ce_valid),
      .log_overflow(sf_ce_overflow),
      .log_count(sf_ce_count),
      .log_first(sf_ce_first)
  );

  mhn_regs_log #(
      .DETAIL_W($bits(sf_log_t))
  ) u_sf_ue_log (
      .clk(clk),
      .rst_n(rst_n),
      .log_event(sf_ue_event),
      .log_detail(sf_detail),
      .reg_clear_valid(clear_bit(REG_SF_UE_STATUS, 5'(LOG_VALID))),
      .reg_clear_overflow(clear_bit(REG_SF_UE_STATUS, 5'(LOG_OVERFLOW))),
      .log_valid(sf_ue_valid),
      .log_overflow(sf_ue_overflow),
      .log_count(sf_ue_count),
      .log_first(sf_ue_first)
  );

  mhn_regs_log #(
      .DETAIL_W($bits(mem_log_t))
  ) u_mem_log (
      .clk(clk),
      .rst_n(rst_n),
      .log_event(mem_event),
      .log_detail(mem_detail),
      .reg_clear_valid(clear_bit(REG_MEM_STATUS, 5'(LOG_VALID))),
      .reg_clear_overflow(clear_bit(REG_MEM_STATUS, 5'(LOG_OVERFLOW))),
      .log_valid(mem_valid),
      .log_overflow(mem_overflow),
      .log_count(mem_count),
      .log_first(mem_first)
  );

  mhn_regs_log #(
      .DETAIL_W($bits(proto_log_t))
  ) u_proto_log (
      .clk(clk),
      .rst_n(rst_n),
      .log_event(proto_event),
      .log_detail(proto_detail),
      .reg_clear_valid(clear_bit(REG_PROTO_STATUS, 5'(LOG_VALID))),
      .reg_clear_overflow(clear_bit(REG_PROTO_STATUS, 5'(LOG_OVERFLOW))),
      .log_valid(proto_valid),
      .log_overflow(proto_overflow),
      .log_count(proto_count),
      .log_first(proto_first)
  );

  mhn_regs_log #(
      .DETAIL_W(CFG_INFO_W)
  ) u_cfg_log (
      .clk(clk),
      .rst_n(rst_n),
      .log_event(cfg_event),
      .log_detail(cfg_detail),
      .reg_clear_valid(clear_bit(REG_CFG_STATUS, 5'(LOG_VALID))),
      .reg_clear_overflow(clear_bit(REG_CFG_STATUS, 5'(LOG_OVERFLOW))),
      .log_valid(cfg_valid),
      .log_overflow(cfg_overflow),
      .log_count(cfg_count),
      .log_first(cfg_first)
  );

  function automatic logic clear_bit(input reg_offset_t offset, input logic [4:0] bit_index);
    return write_done && {word, 2'b00} == offset && write_ones[bit_index];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_lost_q <= 1'b0;
    end else if (poison_full_event || clear_bit(REG_MEM_STATUS, 5'(LOG_POISON_LOST))) begin
      poison_lost_q <= poison_full_event;
    end
  end

  // interrupt status, set by every event of its class
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_SF_CORRECTED] = |sf_ce_event;
    irq_set[IRQ_SF_UNCORRECTED] = |sf_ue_event;
    irq_set[IRQ_MEM_READ] = |mem_read_event;
    irq_set[IRQ_MEM_WRITE] = |(mem_event & ~mem_read_event);
    irq_set[IRQ_POISON_FULL] = poison_full_event;
    irq_set[IRQ_PROTOCOL] = |proto_event;
    irq_set[IRQ_CONFIG] = |cfg_event;
    irq_set[IRQ_TRACE_TRIGGERED] = trc_reg_irq[TRACE_IRQ_TRIGGERED];
    irq_set[IRQ_TRACE_FROZEN] = trc_reg_irq[TRACE_IRQ_FROZEN];
    irq_set[IRQ_TRACE_OVERFLOW] = trc_reg_irq[TRACE_IRQ_OVERFLOW];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_set | (irq_status_q
          & ~((write_done && word == REG_IRQ_STATUS[APB_ADDR_W-1:2]) ? write_ones[IRQ_BITS-1:0] : '0));
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

endmodule
