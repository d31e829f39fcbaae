module mhn_trk_lookup_arb
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // trackers that become ready
    input logic alloc_push,
    input logic [TRACKER_W-1:0] alloc_index,
    input logic release_push,
    input logic [TRACKER_W-1:0] release_index,
    input logic [TRACKERS-1:0] wake_request,
    output logic [TRACKERS-1:0] wake_grant,

    // issue to the filter pipeline
    input logic [TRACKERS-1:0] ready,
    input logic alloc_valid,
    input logic [LINE_ADDR_W-1:0] alloc_line,
    input logic [REQUESTER_W-1:0] alloc_requester,
    input logic [PARTITION_W-1:0] alloc_partition,
    input req_op_e alloc_opcode,
    output logic [TRACKERS-1:0] issue,
    output logic lookup_valid,
    output lookup_req_t lookup,
    input logic lookup_ready
);

  localparam int unsigned COUNT_W = TRACKER_W + 1;

  // pointers wrap by overflow, which needs a power-of-two tracker count
  if ((1 << TRACKER_W) != TRACKERS) begin : g_bad_size
    $error("mhn_trk_lookup_arb needs a power-of-two TRACKERS");
  end

  function automatic logic [TRACKER_W-1:0] advance(input logic [TRACKER_W-1:0] pointer,
                                                   input logic [1:0] step);
    return pointer + TRACKER_W'(step);
  endfunction

  // ready order, one entry per tracker index at most
  logic [TRACKERS-1:0][TRACKER_W-1:0] order_q;
  logic [TRACKER_W-1:0] head_q;
  logic [TRACKER_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic [TRACKERS-1:0] queued_q;

  logic out_free;
  logic pop;
  logic [TRACKER_W-1:0] pop_index;
  logic pop_ready;

  assign out_free = !lookup_valid || lookup_ready;
  assign pop = out_free && (count_q != '0);
  assign pop_index = order_q[head_q];
  assign pop_ready = pop && ready[pop_index];

  always_comb begin
    issue = '0;
    issue[pop_index] = pop_ready;
  end

  // wake-ups after a replay or a slot, one per cycle
  logic [TRACKER_W-1:0] wake_index;
  logic wake_valid;

  mhn_rr_arbiter #(
      .N(TRACKERS)
  ) u_wake (
      .clk(clk),
      .rst_n(rst_n),
      .request(wake_request),
      .advance(1'b1),
      .grant(wake_grant),
      .grant_index(wake_index),
      .grant_valid(wake_valid)
  );

  // an index still queued from an earlier turn keeps its place
  function automatic logic still_queued(input logic [TRACKER_W-1:0] index);
    return queued_q[index] && !(pop && (pop_index == index));
  endfunction

  logic [2:0] push;
  logic [2:0][TRACKER_W-1:0] push_index;
  logic [2:0][TRACKER_W-1:0] push_slot;
  logic [1:0] push_count;

  assign push[0] = release_push && !still_queued(release_index);
  assign push[1] = wake_valid && !still_queued(wake_index);
  assign push[2] = alloc_push && !still_queued(alloc_index);
  assign push_index[0] = release_index;
  assign push_index[1] = wake_index;
  assign push_index[2] = alloc_index;

  always_comb begin
    push_count = '0;
    for (int unsigned k = 0; k < 3; k++) begin
      push_slot[k] = advance(tail_q, push_count);
      if (push[k]) begin
        push_count = push_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      queued_q <= '0;
    end else begin
      if (pop) begin
        head_q <= advance(head_q, 2'd1);
      end
      tail_q  <= advance(tail_q, push_count);
      count_q <= count_q + COUNT_W'(push_count) - COUNT_W'(pop);
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (pop && (pop_index == TRACKER_W'(t))) begin
          queued_q[t] <= 1'b0;
        end
        for (int unsigned k = 0; k < 3; k++) begin
          if (push[k] && (push_index[k] == TRACKER_W'(t))) begin
            queued_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < 3; k++) begin
      if (push[k]) begin
        order_q[push_slot[k]] <= push_index[k];
      end
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
    end else if (out_free) begin
      lookup_valid <= pop_ready;
    end
  end

  // the request is read from a copy of the tracker requests, written at
  // allocation, in place of a mux over every tracker
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [REQUESTER_W-1:0] requester;
    logic [PARTITION_W-1:0] partition;
    req_op_e                opcode;
  } request_copy_t;

  request_copy_t alloc_copy;
  request_copy_t read_copy;
  logic [TXN_W-1:0] lookup_hid_q;

  assign alloc_copy = '{
          line_addr: alloc_line,
          requester: alloc_requester,
          partition: alloc_partition,
          opcode: alloc_opcode
      };

  mhn_ram_1r1w #(
      .WIDTH ($bits(request_copy_t)),
      .DEPTH (TRACKERS),
      .MACROS(1'b1)
  ) u_requests (
      .clk(clk),
      .read_enable(pop_ready),
      .read_addr(pop_index),
      .read_data(read_copy),
      .write_enable(alloc_valid),
      .write_addr(alloc_index),
      .write_data(alloc_copy)
  );

  always_ff @(posedge clk) begin
    if (pop_ready) begin
      lookup_hid_q <= TXN_W'(pop_index);
    end
  end

  assign lookup = '{
          hid: lookup_hid_q,
          line_addr: read_copy.line_addr,
          requester: read_copy.requester,
          partition: read_copy.partition,
          opcode: read_copy.opcode
      };

endmodule
