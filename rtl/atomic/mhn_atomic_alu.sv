module mhn_atomic_alu
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // requests
    input logic trk_alu_req_valid,
    input alu_req_t trk_alu_req,
    output logic alu_trk_req_ready,
    output alu_done_t alu_trk_done,

    // data buffer
    output db_read_req_t alu_db_rd,
    input logic db_alu_rd_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the byte mask of a read is not needed, atomics see whole lines
    input db_read_data_t db_alu_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output db_write_t alu_db_wr,
    input logic db_alu_wr_ready
);

  // operations in flight are counted from the line read to the write, and
  // the result queue holds that many, because read data cannot be stalled
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned CREDITS = 6;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned WORD_W = 64;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned WORDS = DATA_W / WORD_W;
  localparam int unsigned WORD_INDEX_W = $clog2(WORDS);

  typedef struct packed {
    logic [TXN_W-1:0]        hid;
    logic [DB_LINE_W-1:0]    line;
    logic [WORD_INDEX_W-1:0] word_index;
    logic [WORD_BYTES-1:0]   word_bytes;
    logic [WORD_W-1:0]       word;
    logic [WORD_W-1:0]       old_value;
    logic                    error;
  } alu_result_t;

  localparam int unsigned RESULT_W = $bits(alu_result_t);

  // request queue
  logic request_valid;
  logic request_ready;
  alu_req_t request;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy is only read by the bound checker
  logic [$clog2(IN_DEPTH+1)-1:0] request_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mhn_fifo #(
      .WIDTH($bits(alu_req_t)),
      .DEPTH(IN_DEPTH)
  ) u_request_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(trk_alu_req_valid),
      .in_ready(alu_trk_req_ready),
      .in_data(trk_alu_req),
      .out_valid(request_valid),
      .out_ready(request_ready),
      .out_data(request),
      .count(request_count)
  );

  // line read, issued only with a free result credit
  logic [CREDIT_W-1:0] credits_used_q;
  logic credit_free;
  logic read_fire;
  logic retire;

  assign credit_free = (credits_used_q != CREDIT_W'(CREDITS));
  assign alu_db_rd.valid = request_valid && credit_free;
  assign alu_db_rd.line = request.line;
  assign request_ready = db_alu_rd_ready && credit_free;
  assign read_fire = alu_db_rd.valid && db_alu_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_used_q <= '0;
    end else if (read_fire != retire) begin
      credits_used_q <= read_fire ? credits_used_q + 1'b1 : credits_used_q - 1'b1;
    end
  end

  // contexts of reads in flight
  alu_req_t read_context;
  /* verilator lint_off UNUSEDSIGNAL */
  // the credits keep this queue from running empty or full, which the
  // bound checker asserts
  logic context_valid;
  logic context_ready;
  logic [CREDIT_W-1:0] context_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mhn_fifo #(
      .WIDTH($bits(alu_req_t)),
      .DEPTH(CREDITS)
  ) u_context_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_fire),
      .in_ready(context_ready),
      .in_data(request),
      .out_valid(context_valid),
      .out_ready(db_alu_rd_data.valid),
      .out_data(read_context),
      .count(context_count)
  );

  // s1: old word
  logic s1_valid_q;
  alu_req_t s1_context_q;
  logic [WORD_W-1:0] s1_word_q;
  logic s1_error_q;
  logic [WORD_INDEX_W-1:0] read_word_index;

  assign read_word_index = read_context.offset[LINE_OFFSET_W-1:3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= db_alu_rd_data.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (db_alu_rd_data.valid) begin
      s1_context_q <= read_context;
      s1_word_q <= db_alu_rd_data.data[read_word_index*WORD_W+:WORD_W];
      s1_error_q <= db_alu_rd_data.error;
    end
  end

  // s2: operation
  logic [WORD_W-1:0] old_value;
  logic [WORD_W-1:0] operand_value;
  logic [WORD_W-1:0] compare_value;
  logic [WORD_W-1:0] swap_value;
  logic [WORD_W-1:0] sum;
  logic signed_less;
  logic unsigned_less;
  logic [WORD_W-1:0] new_value;
  logic [WORD_W-1:0] new_word;
  logic [WORD_BYTES-1:0] new_word_bytes;
  logic [WORD_INDEX_W-1:0] word_index;
  logic upper_half;

  assign word_index = s1_context_q.offset[LINE_OFFSET_W-1:3];
  assign upper_half = s1_context_q.offset[2];

  // 32-bit forms run zero-extended on the 64-bit datapath. the signed compare
  // takes their sign from bit 31, and only the low half of the result is kept.
  always_comb begin
    if (s1_context_q.size) begin
      old_value = s1_word_q;
      operand_value = s1_context_q.operand[WORD_W-1:0];
      compare_value = s1_context_q.operand[WORD_W-1:0];
      swap_value = s1_context_q.operand[OPERAND_W-1:WORD_W];
    end else begin
      old_value = {{HALF_W{1'b0}}, upper_half ? s1_word_q[WORD_W-1:HALF_W] : s1_word_q[HALF_W-1:0]};
      operand_value = {{HALF_W{1'b0}}, s1_context_q.operand[HALF_W-1:0]};
      compare_value = {{HALF_W{1'b0}}, s1_context_q.operand[HALF_W-1:0]};
      swap_value = {{HALF_W{1'b0}}, s1_context_q.operand[WORD_W+HALF_W-1:WORD_W]};
    end
  end

  always_comb begin
    logic sign_old;
    logic sign_operand;
    sign_old = s1_context_q.size ? old_value[WORD_W-1] : old_value[HALF_W-1];
    sign_operand = s1_context_q.size ? operand_value[WORD_W-1] : operand_value[HALF_W-1];
    sum = old_value + operand_value;
    unsigned_less = old_value < operand_value;
    signed_less = (sign_old != sign_operand) ? sign_old : unsigned_less;
  end

  always_comb begin
    unique case (s1_context_q.op)
      AMO_SWAP: new_value = operand_value;
      AMO_ADD:  new_value = sum;
      AMO_AND:  new_value = old_value & operand_value;
      AMO_OR:   new_value = old_value | operand_value;
      AMO_XOR:  new_value = old_value ^ operand_value;
      AMO_SMIN: new_value = signed_less ? old_value : operand_value;
      AMO_SMAX: new_value = signed_less ? operand_value : old_value;
      AMO_UMIN: new_value = unsigned_less ? old_value : operand_value;
      AMO_UMAX: new_value = unsigned_less ? operand_value : old_value;
      AMO_CAS:  new_value = (old_value == compare_value) ? swap_value : old_value;
      default:  new_value = old_value;
    endcase
  end

  always_comb begin
    new_word = s1_word_q;
    new_word_bytes = '1;
    if (!s1_context_q.size && upper_half) begin
      new_word[WORD_W-1:HALF_W] = new_value[HALF_W-1:0];
      new_word_bytes = {{(WORD_BYTES / 2) {1'b1}}, {(WORD_BYTES / 2) {1'b0}}};
    end else if (!s1_context_q.size) begin
      new_word[HALF_W-1:0] = new_value[HALF_W-1:0];
      new_word_bytes = {{(WORD_BYTES / 2) {1'b0}}, {(WORD_BYTES / 2) {1'b1}}};
    end else begin
      new_word = new_value;
    end
  end

  // result queue
  alu_result_t s2_result;
  alu_result_t result;
  logic result_valid;
  logic result_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // never full by the credits, checked by the bound checker
  logic result_in_ready;
  logic [CREDIT_W-1:0] result_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // an errored line leaves no data behind in the done
  assign s2_result = '{
          hid: s1_context_q.hid,
          line: s1_context_q.line,
          word_index: word_index,
          word_bytes: new_word_bytes,
          word: new_word,
          old_value: s1_error_q ? '0 : old_value,
          error: s1_error_q
      };

  mhn_fifo #(
      .WIDTH(RESULT_W),
      .DEPTH(CREDITS)
  ) u_result_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s1_valid_q),
      .in_ready(result_in_ready),
      .in_data(s2_result),
      .out_valid(result_valid),
      .out_ready(result_ready),
      .out_data(result),
      .count(result_count)
  );

  // word write back, skipped for an errored line
  // the word is repeated across the line and the byte mask selects it, so the
  // data buffer merges it into the line and no line is held here
  logic [MASK_W-1:0] write_mask;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      write_mask[word*WORD_BYTES+:WORD_BYTES] =
          (result.word_index == WORD_INDEX_W'(word)) ? result.word_bytes : '0;
    end
  end

  assign alu_db_wr.valid = result_valid && !result.error;
  assign alu_db_wr.line = result.line;
  assign alu_db_wr.data = {WORDS{result.word}};
  assign alu_db_wr.mask = write_mask;
  assign alu_db_wr.error = 1'b0;
  assign result_ready = result.error || db_alu_wr_ready;
  assign retire = result_valid && result_ready;

  // done, one cycle after the line is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_trk_done <= '0;
    end else begin
      alu_trk_done.valid <= retire;
      if (retire) begin
        alu_trk_done.hid <= result.hid;
        alu_trk_done.old_value <= result.old_value;
        alu_trk_done.error <= result.error;
      end
    end
  end

endmodule
