module mhn_trace_snapshot
  import mhn_pkg::*;
  import mhn_trace_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic trigger_event,
    input logic [LINE_ADDR_W-1:0] trigger_line,

    // filter debug read and tracker search
    output line_req_t trc_sf_debug_req,
    input sf_debug_rsp_t sf_trc_debug_rsp,
    output line_req_t trc_trk_snap_req,
    input snap_entry_t [TRACE_SNAP_ENTRIES-1:0] trk_trc_snap,

    // snapshot registers
    output logic snap_valid,
    output logic [LINE_ADDR_W-1:0] snap_line,
    output logic snap_dir_hit,
    output logic [SF_WAY_W-1:0] snap_dir_way,
    output sf_entry_t snap_dir,
    output snap_entry_t [TRACE_SNAP_ENTRIES-1:0] snap_entries
);

  typedef enum logic [1:0] {
    SNAP_IDLE,
    SNAP_WAIT
  } snap_state_e;

  snap_state_e state_q;
  logic pending_q;
  logic stale_q;
  logic entries_taken_q;
  logic [LINE_ADDR_W-1:0] pending_line_q;
  logic issue;
  logic entries_seen;

  // One debug read is in flight at a time. A trigger that finds one busy
  // waits for it, and a capture start marks the read in flight as stale.
  assign issue = (state_q == SNAP_IDLE) && (pending_q || trigger_event);

  always_comb begin
    entries_seen = 1'b0;
    for (int unsigned entry = 0; entry < TRACE_SNAP_ENTRIES; entry++) begin
      entries_seen = entries_seen | trk_trc_snap[entry].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SNAP_IDLE;
      pending_q <= 1'b0;
      stale_q <= 1'b0;
      entries_taken_q <= 1'b0;
      snap_valid <= 1'b0;
      trc_sf_debug_req <= '0;
      trc_trk_snap_req <= '0;
    end else begin
      trc_sf_debug_req.valid <= issue;
      trc_trk_snap_req.valid <= issue;
      if (issue) begin
        trc_sf_debug_req.line_addr <= pending_q ? pending_line_q : trigger_line;
        trc_trk_snap_req.line_addr <= pending_q ? pending_line_q : trigger_line;
      end

      if (start) begin
        snap_valid <= 1'b0;
        pending_q  <= 1'b0;
      end else if (trigger_event && !issue) begin
        pending_q <= 1'b1;
      end else if (issue) begin
        pending_q <= 1'b0;
      end

      if (start && state_q == SNAP_WAIT) begin
        stale_q <= 1'b1;
      end

      unique case (state_q)
        SNAP_IDLE: begin
          if (issue) begin
            state_q <= SNAP_WAIT;
            stale_q <= 1'b0;
            entries_taken_q <= 1'b0;
          end
        end
        SNAP_WAIT: begin
          if (entries_seen && !entries_taken_q) begin
            entries_taken_q <= 1'b1;
          end
          if (sf_trc_debug_rsp.valid) begin
            state_q <= SNAP_IDLE;
            if (!stale_q && !start) begin
              snap_valid <= 1'b1;
            end
          end
        end
        default: state_q <= SNAP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (trigger_event && !issue) begin
      pending_line_q <= trigger_line;
    end
  end

  // snapshot registers, which read as 0 after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_line <= '0;
      snap_entries <= '0;
      snap_dir_hit <= 1'b0;
      snap_dir_way <= '0;
      snap_dir <= '0;
    end else if (issue) begin
      snap_line <= pending_q ? pending_line_q : trigger_line;
      snap_entries <= '0;
    end else begin
      if (state_q == SNAP_WAIT && entries_seen && !entries_taken_q) begin
        snap_entries <= trk_trc_snap;
      end
      if (state_q == SNAP_WAIT && sf_trc_debug_rsp.valid) begin
        snap_dir_hit <= sf_trc_debug_rsp.hit;
        snap_dir_way <= sf_trc_debug_rsp.hit ? sf_trc_debug_rsp.way : '0;
        snap_dir <= sf_trc_debug_rsp.hit ? sf_trc_debug_rsp.entry : '0;
      end
    end
  end

endmodule
