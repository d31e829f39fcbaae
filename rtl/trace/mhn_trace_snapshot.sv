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
    input snap_stream_t trk_trc_snap,

    // snapshot registers
    output logic snap_valid,
    output logic [LINE_ADDR_W-1:0] snap_line,
    output logic snap_dir_hit,
    output logic [SF_WAY_W-1:0] snap_dir_way,
    output sf_entry_t snap_dir,
    output logic [SNAP_COUNT_W-1:0] snap_count,
    output logic [HOME_IDS-1:0] snap_match,

    // entry reads from the register window
    input logic entry_read,
    input logic [SNAP_ROW_W-1:0] entry_read_row,
    output snap_entry_t [1:0] entry_read_data
);

  typedef enum logic [1:0] {
    SNAP_IDLE,
    SNAP_WAIT
  } snap_state_e;

  snap_state_e state_q;
  logic pending_q;
  logic stale_q;
  logic dir_done_q;
  logic entries_done_q;
  logic [LINE_ADDR_W-1:0] pending_line_q;
  logic [SNAP_ROW_W-1:0] row_q;
  logic issue;
  logic complete;

  // one snapshot at a time, with a start marking the one in flight stale
  assign issue = (state_q == SNAP_IDLE) && (pending_q || trigger_event);
  assign complete = (state_q == SNAP_WAIT) && (dir_done_q || sf_trc_debug_rsp.valid) &&
      (entries_done_q || trk_trc_snap.done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SNAP_IDLE;
      pending_q <= 1'b0;
      stale_q <= 1'b0;
      dir_done_q <= 1'b0;
      entries_done_q <= 1'b0;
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
            dir_done_q <= 1'b0;
            entries_done_q <= 1'b0;
          end
        end
        SNAP_WAIT: begin
          if (sf_trc_debug_rsp.valid) begin
            dir_done_q <= 1'b1;
          end
          if (trk_trc_snap.done) begin
            entries_done_q <= 1'b1;
          end
          if (complete) begin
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

  // directory entry and match vector, which read as 0 after reset
  logic [1:0] stream_valid;
  logic stream_write;

  assign stream_valid = {trk_trc_snap.entries[1].valid, trk_trc_snap.entries[0].valid};
  assign stream_write = (state_q == SNAP_WAIT) && (stream_valid != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_line <= '0;
      snap_dir_hit <= 1'b0;
      snap_dir_way <= '0;
      snap_dir <= '0;
      snap_count <= '0;
      snap_match <= '0;
      row_q <= '0;
    end else if (issue) begin
      snap_line <= pending_q ? pending_line_q : trigger_line;
      snap_count <= '0;
      snap_match <= '0;
      row_q <= '0;
    end else if (state_q == SNAP_WAIT) begin
      if (sf_trc_debug_rsp.valid) begin
        snap_dir_hit <= sf_trc_debug_rsp.hit;
        snap_dir_way <= sf_trc_debug_rsp.hit ? sf_trc_debug_rsp.way : '0;
        snap_dir <= sf_trc_debug_rsp.hit ? sf_trc_debug_rsp.entry : '0;
      end
      if (stream_write) begin
        row_q <= row_q + 1'b1;
        snap_count <= snap_count + SNAP_COUNT_W'(stream_valid[0]) + SNAP_COUNT_W'(stream_valid[1]);
        for (int unsigned half = 0; half < 2; half++) begin
          if (stream_valid[half]) begin
            snap_match[snap_match_index(trk_trc_snap.entries[half].hid)] <= 1'b1;
          end
        end
      end
    end
  end

  // entries two to a row in taking order, in a macro although the array is
  // under the flop limit, because its enables and read mux cost far more
  mhn_ram_1r1w #(
      .WIDTH (2 * $bits(snap_entry_t)),
      .DEPTH (SNAP_ROWS),
      .MACROS(1'b1)
  ) u_entries (
      .clk(clk),
      .read_enable(entry_read),
      .read_addr(entry_read_row),
      .read_data(entry_read_data),
      .write_enable(stream_write),
      .write_addr(row_q),
      .write_data(trk_trc_snap.entries)
  );

endmodule
