module mhn_io_bresp
  import mhn_pkg::*;
  import mhn_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // bursts and their lines
    input logic burst_start,
    input logic [IO_ID_W-1:0] burst_start_id,
    input logic [LINE_ADDR_W-1:0] burst_start_line,
    output logic burst_slot_free,
    output logic [IO_BURST_W-1:0] burst_start_slot,
    input logic line_created,
    input logic [IO_BURST_W-1:0] line_created_slot,
    input logic line_created_last,
    input logic line_commit,
    input logic [IO_BURST_W-1:0] line_commit_slot,
    input logic line_commit_error,
    input logic line_written,
    input logic [IO_BURST_W-1:0] line_written_slot,
    input logic line_written_error,
    output logic [IO_BURSTS-1:0] burst_waiting,

    // b channel
    output logic [IO_ID_W-1:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    output logic s_axi_bvalid,
    input logic s_axi_bready,

    // trace, the credit record of the i/o port shares this tap
    input logic ing_io_credit,
    input logic refusal,
    output trace_tap_t io_trc_tap_b
);

  logic [IO_BURSTS-1:0] slot_valid_q;
  logic [IO_BURSTS-1:0] slot_wait_q;
  logic [IO_BURSTS-1:0] slot_tail_q;
  logic [IO_BURSTS-1:0] slot_complete_q;
  logic [IO_BURSTS-1:0] slot_split_done_q;
  logic [IO_BURSTS-1:0] slot_error_q;
  logic [IO_BURSTS-1:0] slot_b_wait_q;
  logic [IO_BURSTS-1:0] slot_queued_q;
  logic [IO_LINE_COUNT_W-1:0] slot_unwritten_q[IO_BURSTS];
  logic [IO_BURSTS-1:0] slot_successor_valid_q;
  logic [IO_BURST_W-1:0] slot_successor_q[IO_BURSTS];
  logic [IO_LINE_COUNT_W-1:0] slot_lines_q[IO_BURSTS];
  logic [IO_ID_W-1:0] slot_id_q[IO_BURSTS];
  logic [LINE_ADDR_W-1:0] slot_line_q[IO_BURSTS];

  // free slot, lowest first
  always_comb begin
    burst_slot_free  = 1'b0;
    burst_start_slot = '0;
    for (int slot = IO_BURSTS - 1; slot >= 0; slot--) begin
      if (!slot_valid_q[slot]) begin
        burst_slot_free  = 1'b1;
        burst_start_slot = IO_BURST_W'(slot);
      end
    end
  end

  // burst completion, at the commit of its last outstanding line
  logic burst_done;
  logic [IO_BURST_W-1:0] done_slot;

  assign done_slot = line_commit_slot;
  assign burst_done = line_commit && slot_split_done_q[done_slot] &&
      (slot_lines_q[done_slot] == IO_LINE_COUNT_W'(1));

  // same-id predecessor, the youngest burst of that id
  logic predecessor_found;
  logic [IO_BURST_W-1:0] predecessor;
  logic predecessor_open;

  always_comb begin
    predecessor_found = 1'b0;
    predecessor = '0;
    for (int slot = 0; slot < IO_BURSTS; slot++) begin
      if (slot_valid_q[slot] && slot_tail_q[slot] && slot_id_q[slot] == burst_start_id) begin
        predecessor_found = 1'b1;
        predecessor = IO_BURST_W'(slot);
      end
    end
  end

  assign predecessor_open = predecessor_found && !slot_complete_q[predecessor] &&
      !(burst_done && done_slot == predecessor);

  // a burst is queued for B once every line has its memory B and the
  // previous burst of its id is queued, because memory B returns out of order
  logic [IO_BURSTS-1:0] b_eligible;
  logic queue_push;
  logic [IO_BURST_W-1:0] queue_push_slot;
  logic predecessor_unqueued;

  always_comb begin
    for (int slot = 0; slot < IO_BURSTS; slot++) begin
      b_eligible[slot] = slot_valid_q[slot] && slot_complete_q[slot] && !slot_queued_q[slot] &&
          !slot_b_wait_q[slot] && (slot_unwritten_q[slot] == '0);
    end
    queue_push = 1'b0;
    queue_push_slot = '0;
    for (int slot = IO_BURSTS - 1; slot >= 0; slot--) begin
      if (b_eligible[slot]) begin
        queue_push = 1'b1;
        queue_push_slot = IO_BURST_W'(slot);
      end
    end
  end

  assign predecessor_unqueued = predecessor_found && !slot_queued_q[predecessor] &&
      !(queue_push && queue_push_slot == predecessor);

  // b queue in per-id order
  logic queue_out_valid;
  logic [IO_BURST_W-1:0] queue_out_slot;
  logic b_load;
  /* verilator lint_off UNUSEDSIGNAL */
  // a slot is queued at most once, so the queue never fills
  logic queue_in_ready;
  logic [$clog2(IO_BURSTS+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mhn_fifo #(
      .WIDTH(IO_BURST_W),
      .DEPTH(IO_BURSTS)
  ) u_b_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_push),
      .in_ready(queue_in_ready),
      .in_data(queue_push_slot),
      .out_valid(queue_out_valid),
      .out_ready(b_load),
      .out_data(queue_out_slot),
      .count(queue_count)
  );

  // the credit record takes the tap first. a B response also waits out a
  // refusal, whose record on the other tap must follow it in the buffer.
  assign b_load = queue_out_valid && (!s_axi_bvalid || s_axi_bready) && !ing_io_credit && !refusal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_bvalid <= 1'b0;
    end else if (!s_axi_bvalid || s_axi_bready) begin
      s_axi_bvalid <= b_load;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      s_axi_bid   <= slot_id_q[queue_out_slot];
      s_axi_bresp <= slot_error_q[queue_out_slot] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  // slot table
  logic [IO_BURSTS-1:0] slot_created;
  logic [IO_BURSTS-1:0] slot_committed;
  logic [IO_BURSTS-1:0] slot_written;

  always_comb begin
    for (int slot = 0; slot < IO_BURSTS; slot++) begin
      slot_created[slot]   = line_created && line_created_slot == IO_BURST_W'(slot);
      slot_committed[slot] = line_commit && line_commit_slot == IO_BURST_W'(slot);
      slot_written[slot]   = line_written && line_written_slot == IO_BURST_W'(slot);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_wait_q <= '0;
      slot_tail_q <= '0;
      slot_complete_q <= '0;
      slot_split_done_q <= '0;
      slot_error_q <= '0;
      slot_b_wait_q <= '0;
      slot_queued_q <= '0;
      slot_successor_valid_q <= '0;
      for (int slot = 0; slot < IO_BURSTS; slot++) begin
        slot_lines_q[slot] <= '0;
        slot_unwritten_q[slot] <= '0;
        slot_successor_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < IO_BURSTS; slot++) begin
        if (slot_created[slot] != slot_committed[slot]) begin
          slot_lines_q[slot] <= slot_created[slot] ? slot_lines_q[slot] + 1'b1 : slot_lines_q[slot] - 1'b1;
        end
        if (slot_created[slot]) begin
          slot_split_done_q[slot] <= line_created_last;
        end
        if (slot_created[slot] != slot_written[slot]) begin
          slot_unwritten_q[slot] <= slot_created[slot] ?
              slot_unwritten_q[slot] + 1'b1 : slot_unwritten_q[slot] - 1'b1;
        end
        if (slot_committed[slot] || slot_written[slot]) begin
          slot_error_q[slot] <= slot_error_q[slot] | (slot_committed[slot] && line_commit_error) |
              (slot_written[slot] && line_written_error);
        end
      end
      if (burst_done) begin
        slot_complete_q[done_slot] <= 1'b1;
        if (slot_successor_valid_q[done_slot]) begin
          slot_wait_q[slot_successor_q[done_slot]] <= 1'b0;
        end
      end
      if (queue_push) begin
        slot_queued_q[queue_push_slot] <= 1'b1;
        if (slot_successor_valid_q[queue_push_slot]) begin
          slot_b_wait_q[slot_successor_q[queue_push_slot]] <= 1'b0;
        end
      end
      if (b_load) begin
        slot_valid_q[queue_out_slot] <= 1'b0;
      end
      if (burst_start) begin
        slot_valid_q[burst_start_slot] <= 1'b1;
        slot_wait_q[burst_start_slot] <= predecessor_open;
        slot_tail_q[burst_start_slot] <= 1'b1;
        slot_complete_q[burst_start_slot] <= 1'b0;
        slot_error_q[burst_start_slot] <= 1'b0;
        slot_b_wait_q[burst_start_slot] <= predecessor_unqueued;
        slot_queued_q[burst_start_slot] <= 1'b0;
        slot_successor_valid_q[burst_start_slot] <= 1'b0;
        slot_lines_q[burst_start_slot] <= IO_LINE_COUNT_W'(1);
        slot_unwritten_q[burst_start_slot] <= IO_LINE_COUNT_W'(1);
        if (predecessor_found) begin
          slot_tail_q[predecessor] <= 1'b0;
          slot_successor_valid_q[predecessor] <= 1'b1;
          slot_successor_q[predecessor] <= burst_start_slot;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (burst_start) begin
      slot_id_q[burst_start_slot]   <= burst_start_id;
      slot_line_q[burst_start_slot] <= burst_start_line;
    end
  end

  assign burst_waiting = slot_wait_q;

  // b and credit records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_trc_tap_b <= '0;
    end else begin
      io_trc_tap_b <= '0;
      io_trc_tap_b.point <= POINT_OUT;
      io_trc_tap_b.src <= AGENT_HOME;
      io_trc_tap_b.dst <= AGENT_IO;
      if (ing_io_credit) begin
        io_trc_tap_b.valid <= 1'b1;
        io_trc_tap_b.msg_type <= TRC_IO_CREDIT;
      end else if (b_load) begin
        io_trc_tap_b.valid <= 1'b1;
        io_trc_tap_b.msg_type <= TRC_IO_WRITE_RESPONSE;
        io_trc_tap_b.line_addr <= slot_line_q[queue_out_slot];
        io_trc_tap_b.txn_id <= slot_id_q[queue_out_slot];
        io_trc_tap_b.error <= slot_error_q[queue_out_slot];
      end
    end
  end

endmodule
