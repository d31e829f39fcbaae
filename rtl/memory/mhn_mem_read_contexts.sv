module mhn_mem_read_contexts
  import mhn_pkg::*;
  import mhn_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // id for the next read
    output logic                         alloc_ready,
    output logic          [MEM_ID_W-1:0] alloc_id,
    input  logic                         alloc,
    input  read_context_t                alloc_context,

    // r, with the context of a response in the cycle after it
    input  logic                         response,
    input  logic          [MEM_ID_W-1:0] response_id,
    output logic                         response_known,
    output read_context_t                response_context
);

  logic [MEM_IDS-1:0][READ_COUNT_W-1:0] count_q;
  logic [MEM_IDS-1:0][ READ_SLOT_W-1:0] head_q;
  logic [MEM_IDS-1:0][ READ_SLOT_W-1:0] tail_q;
  localparam int unsigned CONTEXTS = MEM_IDS * READS_PER_ID;
  localparam int unsigned CONTEXT_W = MEM_ID_W + READ_SLOT_W;


  logic [MEM_IDS-1:0] room;
  logic [MEM_IDS-1:0] alloc_hit;
  logic [MEM_IDS-1:0] response_hit;
  // the index alone names the chosen id
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MEM_IDS-1:0] alloc_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [READ_SLOT_W-1:0] next_slot(input logic [READ_SLOT_W-1:0] slot);
    return (slot == READ_SLOT_W'(READS_PER_ID - 1)) ? '0 : slot + 1'b1;
  endfunction

  // ids with room, taken in turn to spread reads over the ids
  always_comb begin
    for (int id = 0; id < MEM_IDS; id++) begin
      room[id] = (count_q[id] != READ_COUNT_W'(READS_PER_ID));
      alloc_hit[id] = alloc && (alloc_id == MEM_ID_W'(id));
      response_hit[id] = response && (response_id == MEM_ID_W'(id));
    end
  end

  mhn_rr_arbiter #(
      .N(MEM_IDS)
  ) u_alloc_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (room),
      .advance    (alloc),
      .grant      (alloc_grant),
      .grant_index(alloc_id),
      .grant_valid(alloc_ready)
  );

  // r returns in issue order per id, so the head names its context
  assign response_known = (count_q[response_id] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      for (int id = 0; id < MEM_IDS; id++) begin
        if (alloc_hit[id]) begin
          tail_q[id] <= next_slot(tail_q[id]);
        end
        if (response_hit[id]) begin
          head_q[id] <= next_slot(head_q[id]);
        end
        if (alloc_hit[id] != response_hit[id]) begin
          count_q[id] <= alloc_hit[id] ? count_q[id] + 1'b1 : count_q[id] - 1'b1;
        end
      end
    end
  end

  // the contexts sit in a ram. the head of an id is never the slot written
  // in the same cycle, because an id with a response is not empty and one
  // that takes a read is not full.
  mhn_ram_1r1w #(
      .WIDTH($bits(read_context_t)),
      .DEPTH(CONTEXTS)
  ) u_context_ram (
      .clk         (clk),
      .read_enable (response),
      .read_addr   (CONTEXT_W'({response_id, head_q[response_id]})),
      .read_data   (response_context),
      .write_enable(alloc),
      .write_addr  (CONTEXT_W'({alloc_id, tail_q[alloc_id]})),
      .write_data  (alloc_context)
  );

endmodule
