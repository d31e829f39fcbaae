module mhn_trk_atomic
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // operand store write at allocation
    input logic operand_write,
    input logic [TRACKER_W-1:0] operand_index,
    input logic [OPERAND_W-1:0] operand,

    // alu requests from the alu arbiter
    output logic alu_allowed,
    input logic alu_pick,
    input logic alu_load_valid,
    input logic [TRACKER_W-1:0] alu_load_index,
    input logic alu_out_valid,
    input alu_req_t alu_out,
    output logic alu_out_ready,
    output logic trk_alu_req_valid,
    output alu_req_t trk_alu_req,
    input logic alu_trk_req_ready,
    input alu_done_t alu_trk_done,

    // requester of each tracker, for atomic data
    input logic [TRACKERS-1:0][CLUSTER_W-1:0] destination,
    input logic [TRACKERS-1:0][TXN_W-1:0] txn_id,

    // dat out commands, from the data arbiter and from the alu results
    input logic data_out_valid,
    input dat_out_cmd_t data_out,
    output logic data_out_ready,
    output logic atomic_sent,
    output logic [TRACKER_W-1:0] atomic_sent_index,
    output logic trk_db_datout_valid,
    output dat_out_cmd_t trk_db_datout,
    input logic db_trk_datout_ready
);

  typedef struct packed {
    logic [TRACKER_W-1:0] index;
    logic [63:0]          old_value;
    logic                 error;
  } atomic_result_t;

  // operand store
  logic [OPERAND_W-1:0] operand_read;
  logic [OPERAND_W-1:0] operand_hold_q;
  logic operand_first_q;

  mhn_ram_1r1w #(
      .WIDTH(OPERAND_W),
      .DEPTH(TRACKERS)
  ) u_operands (
      .clk(clk),
      .read_enable(alu_load_valid),
      .read_addr(alu_load_index),
      .read_data(operand_read),
      .write_enable(operand_write),
      .write_addr(operand_index),
      .write_data(operand)
  );

  // the operand arrives in the first cycle of the request and is held after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_first_q <= 1'b0;
    end else begin
      operand_first_q <= alu_load_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (operand_first_q) begin
      operand_hold_q <= operand_read;
    end
  end

  always_comb begin
    trk_alu_req = alu_out;
    trk_alu_req.operand = operand_first_q ? operand_read : operand_hold_q;
  end

  assign trk_alu_req_valid = alu_out_valid;
  assign alu_out_ready = alu_trk_req_ready;

  // every atomic picked for the alu holds a result slot until its
  // AtomicData command leaves, because alu_trk_done has no back-pressure
  logic [AMO_COUNT_W-1:0] tokens_q;
  logic result_push;
  logic result_ready;
  logic result_valid;
  logic result_pop;
  atomic_result_t result_in;
  atomic_result_t result_head;
  logic [AMO_COUNT_W-1:0] result_count;

  assign alu_allowed = (tokens_q < AMO_COUNT_W'(AMO_QUEUE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else if (alu_pick != result_pop) begin
      tokens_q <= alu_pick ? tokens_q + 1'b1 : tokens_q - 1'b1;
    end
  end

  assign result_push = alu_trk_done.valid;
  assign result_in.index = alu_trk_done.hid[TRACKER_W-1:0];
  assign result_in.old_value = alu_trk_done.old_value;
  assign result_in.error = alu_trk_done.error;

  mhn_fifo #(
      .WIDTH($bits(atomic_result_t)),
      .DEPTH(AMO_QUEUE_DEPTH)
  ) u_results (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(result_push),
      .in_ready(result_ready),
      .in_data(result_in),
      .out_valid(result_valid),
      .out_ready(result_pop),
      .out_data(result_head),
      .count(result_count)
  );

  // dat out merge, held on one source until the command moves
  dat_out_cmd_t atomic_cmd;
  logic lock_q;
  logic lock_atomic_q;
  logic take_atomic;
  logic prefer_atomic_q;

  always_comb begin
    atomic_cmd = '0;
    atomic_cmd.opcode = DATO_ATOMIC_DATA;
    atomic_cmd.dst = destination[result_head.index];
    atomic_cmd.txn_id = txn_id[result_head.index];
    atomic_cmd.hid = TXN_W'(result_head.index);
    atomic_cmd.source = DATSRC_IMMEDIATE;
    atomic_cmd.immediate = result_head.old_value;
    atomic_cmd.error = result_head.error;
  end

  always_comb begin
    if (lock_q) begin
      take_atomic = lock_atomic_q;
    end else if (result_valid && data_out_valid) begin
      take_atomic = prefer_atomic_q;
    end else begin
      take_atomic = result_valid;
    end
  end

  assign trk_db_datout_valid = take_atomic ? result_valid : data_out_valid;
  assign trk_db_datout = take_atomic ? atomic_cmd : data_out;
  assign data_out_ready = !take_atomic && db_trk_datout_ready;
  assign result_pop = take_atomic && result_valid && db_trk_datout_ready;
  assign atomic_sent = result_pop;
  assign atomic_sent_index = result_head.index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      lock_atomic_q <= 1'b0;
      prefer_atomic_q <= 1'b0;
    end else begin
      lock_q <= trk_db_datout_valid && !db_trk_datout_ready;
      lock_atomic_q <= take_atomic;
      if (trk_db_datout_valid && db_trk_datout_ready) begin
        prefer_atomic_q <= !take_atomic;
      end
    end
  end

endmodule
