module mhn_trk_lookup_arb
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // trackers that become ready
    input logic alloc_joins_chain,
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

  // alloc_valid comes late from the admission decision, so the next count,
  // tail, order and queued flags are prepared with and without the
  // allocation, and alloc_valid only selects at the flop inputs. the prepared
  // values are kept as wires, since the gate mapper takes every input as
  // arriving at once and would otherwise fold alloc_valid in early.
  logic [1:0] push;
  logic [1:0][TRACKER_W-1:0] push_index;
  logic [1:0][TRACKER_W-1:0] push_slot;
  logic [1:0] push_count;
  (* keep *) logic alloc_enters;
  logic alloc_push;
  (* keep *) logic [TRACKER_W-1:0] alloc_slot;

  assign push[0] = release_push && !still_queued(release_index);
  assign push[1] = wake_valid && !still_queued(wake_index);
  assign push_index[0] = release_index;
  assign push_index[1] = wake_index;
  assign push_slot[0] = tail_q;
  assign push_slot[1] = advance(tail_q, {1'b0, push[0]});
  assign push_count = {1'b0, push[0]} + {1'b0, push[1]};
  assign alloc_enters = !alloc_joins_chain && !still_queued(alloc_index);
  assign alloc_push = alloc_valid && alloc_enters;
  assign alloc_slot = advance(tail_q, push_count);

  logic [TRACKER_W-1:0] tail_next;
  (* keep *) logic [TRACKER_W-1:0] tail_next_alloc;
  (* keep *) logic [COUNT_W-1:0] count_next;
  (* keep *) logic [COUNT_W-1:0] count_next_alloc;
  (* keep *) logic [TRACKERS-1:0] queued_next;
  (* keep *) logic [TRACKERS-1:0] queued_alloc;
  (* keep *) logic [TRACKERS-1:0] order_write;
  (* keep *) logic [TRACKERS-1:0] order_write_alloc;
  logic [TRACKERS-1:0][TRACKER_W-1:0] order_next;

  assign tail_next = alloc_slot;
  assign tail_next_alloc = advance(tail_q, push_count + 2'd1);
  assign count_next = count_q + COUNT_W'(push_count) - COUNT_W'(pop);
  assign count_next_alloc = count_q + COUNT_W'(push_count) + COUNT_W'(1) - COUNT_W'(pop);

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      queued_next[t] = queued_q[t];
      if (pop && (pop_index == TRACKER_W'(t))) begin
        queued_next[t] = 1'b0;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (push[k] && (push_index[k] == TRACKER_W'(t))) begin
          queued_next[t] = 1'b1;
        end
      end
      queued_alloc[t] = alloc_enters && (alloc_index == TRACKER_W'(t));

      // the three writes of a cycle go to different slots
      order_write[t]  = 1'b0;
      order_next[t]   = alloc_index;
      for (int unsigned k = 0; k < 2; k++) begin
        if (push[k] && (push_slot[k] == TRACKER_W'(t))) begin
          order_write[t] = 1'b1;
          order_next[t]  = push_index[k];
        end
      end
      order_write_alloc[t] = alloc_enters && (alloc_slot == TRACKER_W'(t));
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
      tail_q   <= alloc_push ? tail_next_alloc : tail_next;
      count_q  <= alloc_push ? count_next_alloc : count_next;
      queued_q <= queued_next | ({TRACKERS{alloc_valid}} & queued_alloc);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (order_write[t] || (alloc_valid && order_write_alloc[t])) begin
        order_q[t] <= order_next[t];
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
