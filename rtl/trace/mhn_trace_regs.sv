module mhn_trace_regs
  import mhn_pkg::*;
  import mhn_trace_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register window
    input  trace_reg_req_t reg_trc_req,
    output trace_reg_rsp_t trc_reg_rsp,

    // settings and control writes
    output trace_config_t config_q,
    output logic start,
    output logic stop,
    output logic register_trigger,
    output logic marker_request,

    // status
    input logic running,
    input logic triggered,
    input logic frozen,
    input logic overflow,
    input logic [COUNT_W-1:0] record_count,
    input logic [RECORD_INDEX_W-1:0] write_index,
    input logic [RECORD_INDEX_W-1:0] trigger_index,
    input logic pad_written,
    input logic [APB_DATA_W-1:0] drops,
    output logic [TIMESTAMP_W-1:0] stamp,

    // buffer readout
    output logic buffer_read,
    output logic [TRACE_ROW_W_ADDR-1:0] buffer_read_row,
    /* verilator lint_off UNUSEDSIGNAL */
    // the bits that pad each record to whole macro columns are never read
    input logic [ROW_W-1:0] buffer_read_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // snapshot
    input logic snap_valid,
    input logic [LINE_ADDR_W-1:0] snap_line,
    input logic snap_dir_hit,
    input logic [SF_WAY_W-1:0] snap_dir_way,
    input dir_state_e snap_dir_state,
    input logic [CLUSTERS-1:0] snap_dir_presence,
    input logic [SNAP_COUNT_W-1:0] snap_count,
    input logic [HOME_IDS-1:0] snap_match,
    output logic entry_read,
    output logic [SNAP_ROW_W-1:0] entry_read_row,
    input snap_entry_t [1:0] entry_read_data
);

  localparam int unsigned LINE_LO_W = APB_DATA_W - LINE_OFFSET_W;
  localparam int unsigned LINE_HI_W = LINE_ADDR_W - LINE_LO_W;

  // records are stamped from a second counter one behind TRACE_TIME, because
  // the taps arrive a cycle after their handshake
  logic [TIMESTAMP_W-1:0] timestamp_q;
  logic [TIMESTAMP_W-1:0] stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timestamp_q <= '0;
      stamp_q <= '1;
    end else begin
      timestamp_q <= timestamp_q + 1'b1;
      stamp_q <= stamp_q + 1'b1;
    end
  end

  assign stamp = stamp_q;

  // one access at a time, answered two cycles after it is taken or three for
  // a buffer read, and followed by a gap so that a request still held in the
  // cycle after its acknowledge is not taken twice
  typedef enum logic [2:0] {
    WINDOW_IDLE,
    WINDOW_BUFFER,
    WINDOW_ACCESS,
    WINDOW_ACK,
    WINDOW_GAP
  } window_state_e;

  window_state_e state_q;
  logic request_write_q;
  logic [TRC_REG_W-1:0] request_offset_q;
  logic [APB_DATA_W-1:0] request_wdata_q;
  logic [APB_STRB_W-1:0] request_strobe_q;
  trace_reg_rsp_t response_q;
  logic take;
  logic [TRC_REG_W-1:0] offset;
  logic [TRC_REG_W-1:0] request_offset;

  assign take = (state_q == WINDOW_IDLE) && reg_trc_req.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WINDOW_IDLE;
    end else begin
      unique case (state_q)
        WINDOW_IDLE: begin
          if (take) begin
            state_q <= buffer_read ? WINDOW_BUFFER : WINDOW_ACCESS;
          end
        end
        WINDOW_BUFFER: state_q <= WINDOW_ACCESS;
        WINDOW_ACCESS: state_q <= WINDOW_ACK;
        WINDOW_ACK: state_q <= WINDOW_GAP;
        default: state_q <= WINDOW_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      request_write_q  <= reg_trc_req.write;
      request_offset_q <= offset;
      request_wdata_q  <= reg_trc_req.wdata;
      request_strobe_q <= reg_trc_req.strobe;
    end
  end

  // decode
  logic in_read_data;
  logic in_snap_match;
  logic in_snap_entry;
  logic mapped;
  logic writable;

  assign offset = {reg_trc_req.addr[TRC_REG_W-1:2], 2'b00};
  assign request_offset = request_offset_q;
  assign in_read_data = request_offset >= TRC_READ_DATA &&
      request_offset < TRC_READ_DATA + TRC_REG_W'(4 * 5);
  assign in_snap_match = request_offset >= TRC_SNAP_MATCH &&
      request_offset < TRC_SNAP_MATCH + TRC_REG_W'(4 * SNAP_MATCH_WORDS);
  assign in_snap_entry = request_offset >= TRC_SNAP_ENTRY &&
      request_offset < TRC_SNAP_ENTRY + TRC_REG_W'(4 * SNAP_ENTRY_WORDS);

  always_comb begin
    writable = 1'b0;
    mapped   = in_read_data || in_snap_match || in_snap_entry;
    unique case (request_offset)
      TRC_CTRL, TRC_PRE, TRC_POST, TRC_FILTER_ADDR_LO, TRC_FILTER_ADDR_HI, TRC_FILTER_MASK_LO,
          TRC_FILTER_MASK_HI, TRC_FILTER_AGENT, TRC_FILTER_TYPE_LO, TRC_FILTER_TYPE_HI,
          TRC_FILTER_PARTITION, TRC_TRIGGER_CTRL, TRC_TRIGGER_ADDR_LO, TRC_TRIGGER_ADDR_HI,
          TRC_TRIGGER_MASK_LO, TRC_TRIGGER_MASK_HI, TRC_READ_INDEX: begin
        mapped   = 1'b1;
        writable = 1'b1;
      end
      TRC_STATUS, TRC_POSITION, TRC_DROPS, TRC_TIME, TRC_SNAP_STATUS, TRC_SNAP_ADDR_LO,
          TRC_SNAP_ADDR_HI, TRC_SNAP_DIR: begin
        mapped = 1'b1;
      end
      default: ;
    endcase
  end

  // buffer read, issued with the request and registered at the macro, so the
  // data is there in the access cycle
  logic [RECORD_INDEX_W-1:0] read_index_q;
  logic [RECORD_W-1:0] read_record;
  logic read_half_q;
  logic read_held_q;
  logic [RECORD_INDEX_W-1:0] read_distance;

  assign buffer_read = take && !reg_trc_req.write && !running && offset >= TRC_READ_DATA &&
      offset < TRC_READ_DATA + TRC_REG_W'(4 * 5);
  assign buffer_read_row = read_index_q[RECORD_INDEX_W-1:1];

  always_ff @(posedge clk) begin
    if (take) begin
      read_half_q <= read_index_q[0];
      read_held_q <= (read_distance == '0) ?
          (pad_written || record_count == COUNT_W'(TRACE_RECORDS)) :
          (COUNT_W'(read_distance) <= record_count);
    end
  end

  // indices outside the valid records and the pad read as 0, so a buffer
  // never written since reset cannot be read
  assign read_distance = write_index - read_index_q;
  assign read_record = !read_held_q ? '0 : read_half_q ? buffer_read_data[RECORD_SLOT_W+:RECORD_W] :
      buffer_read_data[RECORD_W-1:0];

  // snapshot entries, read from their store like the buffer
  localparam int unsigned TRACKER_IDS = 1 << (TXN_W - 1);

  logic [SNAP_MATCH_WORDS*APB_DATA_W-1:0] match_words;
  logic [7:0] entry_index;
  logic entry_half_q;
  logic entry_present_q;

  assign match_words = {
    {(APB_DATA_W - BI_SLOTS) {1'b0}},
    snap_match[HOME_IDS-1:TRACKERS],
    TRACKER_IDS'(snap_match[TRACKERS-1:0])
  };
  assign entry_index = 8'((offset - TRC_SNAP_ENTRY) >> 2);
  assign entry_read = take && !reg_trc_req.write && offset >= TRC_SNAP_ENTRY &&
      offset < TRC_SNAP_ENTRY + TRC_REG_W'(4 * HOME_IDS);
  assign entry_read_row = SNAP_ROW_W'(entry_index >> 1);

  always_ff @(posedge clk) begin
    if (take) begin
      entry_half_q <= entry_index[0];
      entry_present_q <= entry_index < 8'(snap_count);
    end
  end

  function automatic logic [APB_DATA_W-1:0] entry_word(input snap_entry_t entry);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[7:0] = entry.hid;
    word[12:8] = entry.requester;
    word[19:16] = entry.opcode;
    word[27:20] = entry.txn_id;
    word[28] = entry.active;
    word[29] = entry.looked_up;
    word[30] = entry.granted;
    word[31] = entry.compack_pending;
    return entry.valid ? word : '0;
  endfunction

  // a line as the two words of a byte address
  function automatic logic [2*APB_DATA_W-1:0] line_words(input logic [LINE_ADDR_W-1:0] line);
    return (2 * APB_DATA_W)'({line, {LINE_OFFSET_W{1'b0}}});
  endfunction

  // read data
  logic enable_q;
  logic [APB_DATA_W-1:0] read_value;
  logic [2:0] word_index;

  assign word_index = 3'((request_offset - TRC_READ_DATA) >> 2);

  always_comb begin
    read_value = '0;
    unique case (request_offset)
      TRC_CTRL: read_value[0] = enable_q;
      TRC_STATUS: begin
        read_value[0] = running;
        read_value[1] = triggered;
        read_value[2] = frozen;
        read_value[3] = overflow;
        read_value[4] = snap_valid;
        read_value[28:16] = record_count;
      end
      TRC_POSITION: begin
        read_value[11:0]  = write_index;
        read_value[27:16] = trigger_index;
      end
      TRC_DROPS: read_value = drops;
      TRC_TIME: read_value = timestamp_q;
      TRC_PRE: read_value[COUNT_W-1:0] = config_q.pre_count;
      TRC_POST: read_value[COUNT_W-1:0] = config_q.post_count;
      TRC_FILTER_ADDR_LO: read_value = line_words(config_q.filter_addr) [APB_DATA_W-1:0];
      TRC_FILTER_ADDR_HI: read_value = line_words(config_q.filter_addr) [2*APB_DATA_W-1:APB_DATA_W];
      TRC_FILTER_MASK_LO: read_value = line_words(config_q.filter_mask) [APB_DATA_W-1:0];
      TRC_FILTER_MASK_HI: read_value = line_words(config_q.filter_mask) [2*APB_DATA_W-1:APB_DATA_W];
      TRC_FILTER_AGENT: read_value[AGENT_CODES-1:0] = config_q.filter_agents;
      TRC_FILTER_TYPE_LO: read_value = config_q.filter_types[APB_DATA_W-1:0];
      TRC_FILTER_TYPE_HI: read_value = config_q.filter_types[TRACE_TYPES-1:APB_DATA_W];
      TRC_FILTER_PARTITION: read_value[PARTITIONS-1:0] = config_q.filter_partitions;
      TRC_TRIGGER_CTRL: begin
        read_value[0] = config_q.trigger_match;
        read_value[1] = config_q.trigger_type_enable;
        read_value[2] = config_q.trigger_error_only;
        read_value[13:8] = config_q.trigger_type;
      end
      TRC_TRIGGER_ADDR_LO: read_value = line_words(config_q.trigger_addr) [APB_DATA_W-1:0];
      TRC_TRIGGER_ADDR_HI:
      read_value = line_words(config_q.trigger_addr) [2*APB_DATA_W-1:APB_DATA_W];
      TRC_TRIGGER_MASK_LO: read_value = line_words(config_q.trigger_mask) [APB_DATA_W-1:0];
      TRC_TRIGGER_MASK_HI:
      read_value = line_words(config_q.trigger_mask) [2*APB_DATA_W-1:APB_DATA_W];
      TRC_READ_INDEX: read_value[RECORD_INDEX_W-1:0] = read_index_q;
      TRC_SNAP_STATUS: begin
        read_value[0] = snap_valid;
        read_value[1] = snap_dir_hit;
        read_value[15:8] = 8'(snap_count);
        read_value[23:16] = 8'(snap_count);
      end
      TRC_SNAP_ADDR_LO: read_value = line_words(snap_line) [APB_DATA_W-1:0];
      TRC_SNAP_ADDR_HI: read_value = line_words(snap_line) [2*APB_DATA_W-1:APB_DATA_W];
      TRC_SNAP_DIR: begin
        read_value[SF_WAY_W-1:0] = snap_dir_way;
        read_value[5:4] = snap_dir_state;
        read_value[31:16] = snap_dir_presence;
      end
      default: begin
        if (in_read_data && !running && word_index < 3'(RECORD_WORDS)) begin
          read_value = APB_DATA_W'(read_record >> (word_index * APB_DATA_W));
        end else if (in_snap_match) begin
          read_value = match_words[(request_offset-TRC_SNAP_MATCH)*8+:APB_DATA_W];
        end else if (in_snap_entry && entry_present_q) begin
          read_value = entry_word(entry_read_data[entry_half_q]);
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_q <= '0;
    end else begin
      response_q.ack <= (state_q == WINDOW_ACCESS);
      if (state_q == WINDOW_ACCESS) begin
        response_q.error <= !mapped || (request_write_q && !writable);
        response_q.rdata <= (request_write_q || !mapped) ? '0 : read_value;
      end
    end
  end

  assign trc_reg_rsp = response_q;

  // writes take effect at the end of the acknowledge cycle
  logic apply;
  logic [APB_DATA_W-1:0] write_mask;
  logic [APB_DATA_W-1:0] wdata;

  // a lane without strobe keeps the current bits, which read_value still
  // holds for the request's offset
  always_comb begin
    for (int unsigned lane = 0; lane < APB_STRB_W; lane++) begin
      write_mask[lane*8+:8] = {8{request_strobe_q[lane]}};
    end
  end

  assign apply = (state_q == WINDOW_ACK) && request_write_q && writable;
  assign wdata = (request_wdata_q & write_mask) | (read_value & ~write_mask);
  assign start = apply && request_offset == TRC_CTRL && wdata[0] && !enable_q;
  assign stop  = apply && request_offset == TRC_CTRL && !wdata[0] && enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      read_index_q <= '0;
      marker_request <= 1'b0;
      register_trigger <= 1'b0;
      config_q <= '0;
      config_q.filter_agents <= '1;
      config_q.filter_types <= '1;
      config_q.filter_partitions <= '1;
      config_q.pre_count <= COUNT_W'(PRE_RESET);
      config_q.post_count <= COUNT_W'(POST_RESET);
    end else begin
      marker_request <= apply && request_offset >= TRC_FILTER_ADDR_LO &&
          request_offset <= TRC_FILTER_PARTITION;
      register_trigger <= apply && request_offset == TRC_CTRL && wdata[1];
      if (apply) begin
        unique case (request_offset)
          TRC_CTRL: enable_q <= wdata[0];
          TRC_PRE: config_q.pre_count <= wdata[COUNT_W-1:0];
          TRC_POST: config_q.post_count <= wdata[COUNT_W-1:0];
          TRC_FILTER_ADDR_LO:
          config_q.filter_addr[LINE_LO_W-1:0] <= wdata[APB_DATA_W-1:LINE_OFFSET_W];
          TRC_FILTER_ADDR_HI: config_q.filter_addr[LINE_ADDR_W-1:LINE_LO_W] <= wdata[LINE_HI_W-1:0];
          TRC_FILTER_MASK_LO:
          config_q.filter_mask[LINE_LO_W-1:0] <= wdata[APB_DATA_W-1:LINE_OFFSET_W];
          TRC_FILTER_MASK_HI: config_q.filter_mask[LINE_ADDR_W-1:LINE_LO_W] <= wdata[LINE_HI_W-1:0];
          TRC_FILTER_AGENT: config_q.filter_agents <= wdata[AGENT_CODES-1:0];
          TRC_FILTER_TYPE_LO: config_q.filter_types[APB_DATA_W-1:0] <= wdata;
          TRC_FILTER_TYPE_HI: config_q.filter_types[TRACE_TYPES-1:APB_DATA_W] <= wdata;
          TRC_FILTER_PARTITION: config_q.filter_partitions <= wdata[PARTITIONS-1:0];
          TRC_TRIGGER_CTRL: begin
            config_q.trigger_match <= wdata[0];
            config_q.trigger_type_enable <= wdata[1];
            config_q.trigger_error_only <= wdata[2];
            config_q.trigger_type <= wdata[13:8];
          end
          TRC_TRIGGER_ADDR_LO:
          config_q.trigger_addr[LINE_LO_W-1:0] <= wdata[APB_DATA_W-1:LINE_OFFSET_W];
          TRC_TRIGGER_ADDR_HI:
          config_q.trigger_addr[LINE_ADDR_W-1:LINE_LO_W] <= wdata[LINE_HI_W-1:0];
          TRC_TRIGGER_MASK_LO:
          config_q.trigger_mask[LINE_LO_W-1:0] <= wdata[APB_DATA_W-1:LINE_OFFSET_W];
          TRC_TRIGGER_MASK_HI:
          config_q.trigger_mask[LINE_ADDR_W-1:LINE_LO_W] <= wdata[LINE_HI_W-1:0];
          TRC_READ_INDEX: read_index_q <= wdata[RECORD_INDEX_W-1:0];
          default: ;
        endcase
      end
    end
  end

endmodule
