module mhn_mem_read_hold
  import mhn_pkg::*;
  import mhn_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // new reads, with the write they must wait for
    input  logic                         accept_valid,
    input  read_context_t                accept_req,
    input  logic                         accept_wait,
    input  logic          [MEM_ID_W-1:0] accept_wait_id,
    output logic                         accept_ready,

    // write responses
    input logic                b_valid,
    input logic [MEM_ID_W-1:0] b_id,

    // issue to ar
    input  logic          issue_ready,
    output logic          issue_valid,
    output read_context_t issue_req
);

  logic [READ_HOLD_ENTRIES-1:0] valid_q;
  logic [READ_HOLD_ENTRIES-1:0] wait_q;
  logic [READ_HOLD_ENTRIES-1:0][MEM_ID_W-1:0] wait_id_q;
  read_context_t [READ_HOLD_ENTRIES-1:0] req_q;

  logic free_found;
  logic [HOLD_INDEX_W-1:0] free_entry;
  logic accept;
  logic [READ_HOLD_ENTRIES-1:0] issue_request;
  logic [READ_HOLD_ENTRIES-1:0] issue_grant;
  logic [HOLD_INDEX_W-1:0] issue_index;
  logic issue_any;
  logic issue;

  always_comb begin
    free_found = 1'b0;
    free_entry = '0;
    for (int entry = READ_HOLD_ENTRIES - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        free_found = 1'b1;
        free_entry = HOLD_INDEX_W'(entry);
      end
    end
  end

  assign accept_ready = free_found;
  assign accept = accept_valid && free_found;

  // reads that wait for a write do not hold back the others
  assign issue_request = valid_q & ~wait_q;

  mhn_rr_arbiter #(
      .N(READ_HOLD_ENTRIES)
  ) u_issue_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (issue_request),
      .advance    (issue),
      .grant      (issue_grant),
      .grant_index(issue_index),
      .grant_valid(issue_any)
  );

  assign issue_valid = issue_any;
  assign issue_req = req_q[issue_index];
  assign issue = issue_any && issue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      wait_q  <= '0;
    end else begin
      for (int entry = 0; entry < READ_HOLD_ENTRIES; entry++) begin
        if (accept && (free_entry == HOLD_INDEX_W'(entry))) begin
          valid_q[entry] <= 1'b1;
          wait_q[entry]  <= accept_wait;
        end else begin
          if (issue && issue_grant[entry]) begin
            valid_q[entry] <= 1'b0;
          end
          if (b_valid && (wait_id_q[entry] == b_id)) begin
            wait_q[entry] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      req_q[free_entry] <= accept_req;
      wait_id_q[free_entry] <= accept_wait_id;
    end
  end

endmodule
