`ifndef SYNTHESIS

module mhn_atomic_chk
  import mhn_pkg::*;
#(
    parameter int unsigned CREDITS  = 6,
    parameter int unsigned CREDIT_W = 3
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // the ports mirror the unit and not every bit is checked
    input logic clk,
    input logic rst_n,
    input logic trk_alu_req_valid,
    input alu_req_t trk_alu_req,
    input logic alu_trk_req_ready,
    input alu_done_t alu_trk_done,
    input db_read_req_t alu_db_rd,
    input logic db_alu_rd_ready,
    input db_read_data_t db_alu_rd_data,
    input db_write_t alu_db_wr,
    input logic db_alu_wr_ready,
    input logic [CREDIT_W-1:0] credits_used_q,
    input logic read_fire,
    input logic context_valid,
    input logic context_ready,
    input logic [CREDIT_W-1:0] context_count,
    input logic s1_valid_q,
    input logic result_in_ready,
    input logic [CREDIT_W-1:0] result_count,
    input logic [1:0] request_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [DB_LINE_W-1:0] request_line;
  logic [DB_LINES-1:0] line_busy_q;
  logic [TXN_W-1:0] done_hid;
  logic request_fire;

  assign request_fire = trk_alu_req_valid && alu_trk_req_ready;
  assign request_line = trk_alu_req.line;
  assign done_hid = alu_trk_done.hid;

  // lines with an operation in flight, keyed by hid through the line
  logic [DB_LINE_W-1:0] hid_line_q[256];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_busy_q <= '0;
    end else begin
      if (alu_trk_done.valid) begin
        line_busy_q[hid_line_q[done_hid]] <= 1'b0;
      end
      if (request_fire) begin
        line_busy_q[request_line] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_fire) begin
      hid_line_q[trk_alu_req.hid] <= request_line;
    end
  end

  // the checks wait for a first reset, because state before it is random.
  // the unit's flops see rst_n as an asynchronous reset, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // request handshake
  req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    trk_alu_req_valid && !alu_trk_req_ready |=> trk_alu_req_valid && $stable(
      trk_alu_req
  ));

  req_known_op :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    trk_alu_req_valid |-> trk_alu_req.op <= AMO_CAS);

  req_line_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) request_fire |-> !line_busy_q[request_line]);

  // data buffer handshakes
  read_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    alu_db_rd.valid && !db_alu_rd_ready |=> alu_db_rd.valid && $stable(
      alu_db_rd.line
  ));

  write_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    alu_db_wr.valid && !db_alu_wr_ready |=> alu_db_wr.valid && $stable(
      alu_db_wr
  ));

  // an aligned 32- or 64-bit word of the line
  function automatic logic word_write_mask(input logic [MASK_W-1:0] mask);
    logic found;
    found = 1'b0;
    for (int word = 0; word < MASK_W / 8; word++) begin
      if (mask == (MASK_W'(8'hFF) << (8 * word)) || mask == (MASK_W'(8'h0F) << (8 * word)) ||
          mask == (MASK_W'(8'hF0) << (8 * word))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  write_one_word :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    alu_db_wr.valid |-> word_write_mask(
      alu_db_wr.mask
  ) && !alu_db_wr.error);

  // queues and credits
  context_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_fire |-> context_ready);

  data_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) db_alu_rd_data.valid |-> context_valid);

  result_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s1_valid_q |-> result_in_ready);

  credits_add_up :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    credits_used_q == context_count + CREDIT_W'(s1_valid_q) + result_count);

  credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) credits_used_q <= CREDIT_W'(CREDITS));

  request_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) request_count <= 2'd2);

  done_for_busy_line :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    alu_trk_done.valid |-> line_busy_q[hid_line_q[done_hid]]);

  /* verilator lint_on SYNCASYNCNET */

  // cover points, each operation at each size
  c_atomic_swap_32 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_SWAP && trk_alu_req.size == 1'b0);
  c_atomic_swap_64 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_SWAP && trk_alu_req.size == 1'b1);
  c_atomic_add_32 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_ADD && trk_alu_req.size == 1'b0);
  c_atomic_add_64 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_ADD && trk_alu_req.size == 1'b1);
  c_atomic_and_32 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_AND && trk_alu_req.size == 1'b0);
  c_atomic_and_64 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_AND && trk_alu_req.size == 1'b1);
  c_atomic_or_32 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_OR && trk_alu_req.size == 1'b0);
  c_atomic_or_64 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_OR && trk_alu_req.size == 1'b1);
  c_atomic_xor_32 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_XOR && trk_alu_req.size == 1'b0);
  c_atomic_xor_64 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_XOR && trk_alu_req.size == 1'b1);
  c_atomic_smin_32 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_SMIN && trk_alu_req.size == 1'b0);
  c_atomic_smin_64 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_SMIN && trk_alu_req.size == 1'b1);
  c_atomic_smax_32 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_SMAX && trk_alu_req.size == 1'b0);
  c_atomic_smax_64 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_SMAX && trk_alu_req.size == 1'b1);
  c_atomic_umin_32 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_UMIN && trk_alu_req.size == 1'b0);
  c_atomic_umin_64 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_UMIN && trk_alu_req.size == 1'b1);
  c_atomic_umax_32 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_UMAX && trk_alu_req.size == 1'b0);
  c_atomic_umax_64 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_UMAX && trk_alu_req.size == 1'b1);
  c_atomic_cas_32 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_CAS && trk_alu_req.size == 1'b0);
  c_atomic_cas_64 :
  cover property (@(posedge clk) disable iff (!rst_n) request_fire && trk_alu_req.op == AMO_CAS && trk_alu_req.size == 1'b1);

endmodule

bind mhn_atomic_alu mhn_atomic_chk #(
    .CREDITS (CREDITS),
    .CREDIT_W(CREDIT_W)
) u_atomic_chk (
    .clk(clk),
    .rst_n(rst_n),
    .trk_alu_req_valid(trk_alu_req_valid),
    .trk_alu_req(trk_alu_req),
    .alu_trk_req_ready(alu_trk_req_ready),
    .alu_trk_done(alu_trk_done),
    .alu_db_rd(alu_db_rd),
    .db_alu_rd_ready(db_alu_rd_ready),
    .db_alu_rd_data(db_alu_rd_data),
    .alu_db_wr(alu_db_wr),
    .db_alu_wr_ready(db_alu_wr_ready),
    .credits_used_q(credits_used_q),
    .read_fire(read_fire),
    .context_valid(context_valid),
    .context_ready(context_ready),
    .context_count(context_count),
    .s1_valid_q(s1_valid_q),
    .result_in_ready(result_in_ready),
    .result_count(result_count),
    .request_count(request_count)
);

`endif
