module mhn_sf_pipeline
  import mhn_pkg::*;
  import mhn_sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // lookups
    input logic trk_sf_lookup_valid,
    input lookup_req_t trk_sf_lookup,
    output logic sf_trk_lookup_ready,
    output lookup_result_t sf_trk_result,

    // configuration and status
    input way_masks_t reg_sf_way_masks,
    output logic sf_init_done,

    // back-invalidation
    output evict_t sf_bi_evict,
    input logic [BI_SLOTS-1:0] bi_sf_slot_valid,
    input logic [BI_SLOTS-1:0][LINE_ADDR_W-1:0] bi_sf_slot_line,
    input logic bi_sf_free_valid,
    input logic [BI_SLOT_W-1:0] bi_sf_free_slot,

    // debug read
    input line_req_t trc_sf_debug_req,
    output sf_debug_rsp_t sf_trc_debug_rsp,

    // ras
    output ras_event_t sf_reg_ras
);

  // init walk
  logic init_done_q;
  logic [SF_ROW_ADDR_W-1:0] init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_done_q <= (init_row_q == SF_ROW_ADDR_W'(SF_BANK_ROWS - 1));
      init_row_q  <= init_row_q + 1'b1;
    end
  end

  assign sf_init_done = init_done_q;

  // way masks, one cycle behind the register block
  localparam way_masks_t WAY_MASKS_RESET = '1;

  way_masks_t way_masks_q;
  logic way_masks_load;

  assign way_masks_load = reg_sf_way_masks != way_masks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_masks_q <= WAY_MASKS_RESET;
    end else if (way_masks_load) begin
      way_masks_q <= reg_sf_way_masks;
    end
  end

  // debug read request, held until S0 takes it
  logic debug_pending_q;
  logic [LINE_ADDR_W-1:0] debug_line_q;
  logic s0_debug_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debug_pending_q <= 1'b0;
      debug_line_q <= '0;
    end else if (trc_sf_debug_req.valid) begin
      debug_pending_q <= 1'b1;
      debug_line_q <= trc_sf_debug_req.line_addr;
    end else if (s0_debug_issue) begin
      debug_pending_q <= 1'b0;
    end
  end

  // stage registers
  sf_op_t s1_op_q;
  sf_op_t s2_op_q;
  sf_op_t s3_op_q;
  logic s3_row_write_q;
  sf_row_errors_t s3_errors_q;

  // S0 arbitration
  // only the op in S3 can add a write queue entry in this cycle, and only when
  // this cycle's S0 op takes its bank, so one free entry is enough. every op in
  // S1 to S3 may still add a ras record, so room is kept for all of them.
  logic [1:0] inflight_s0;
  logic wq_room_s0;
  logic ras_room_s0;
  logic issue_open_s0;
  logic s0_lookup_issue;
  sf_op_t s0_op;
  logic [SF_WQ_COUNT_W-1:0] wq_count;
  logic [SF_RAS_COUNT_W-1:0] ras_count;

  assign inflight_s0 = 2'(s1_op_q.valid) + 2'(s2_op_q.valid) + 2'(s3_op_q.valid);
  assign wq_room_s0 = (32'(wq_count) < SF_WQ_DEPTH);
  assign ras_room_s0 = (32'(ras_count) + 32'(inflight_s0)) < SF_RAS_DEPTH;
  assign issue_open_s0 = init_done_q && wq_room_s0 && ras_room_s0;

  // a debug read goes ahead of lookups, which wait one cycle
  assign sf_trk_lookup_ready = issue_open_s0 && !debug_pending_q;
  assign s0_debug_issue = issue_open_s0 && debug_pending_q;
  assign s0_lookup_issue = trk_sf_lookup_valid && sf_trk_lookup_ready;

  always_comb begin
    s0_op = '0;
    s0_op.valid = s0_debug_issue || s0_lookup_issue;
    s0_op.debug = s0_debug_issue;
    if (s0_debug_issue) begin
      s0_op.req.line_addr = debug_line_q;
    end else begin
      s0_op.req = trk_sf_lookup;
    end
  end

  // S0 row source, newest first: an op in S1 (taken from S3 when this op is
  // in S2), an op in S2 (taken from S3 in S1), the op in S3 or the write
  // queue (captured now), else the bank. an op in S3 that writes nothing left
  // the row as the queue or the bank holds it, so the row is read there. a
  // write queue entry that is found drains in the same cycle.
  logic [SF_SET_W-1:0] s0_set;
  logic s0_match_s1;
  logic s0_match_s2;
  logic s0_match_s3;
  logic s0_wq_hit;
  sf_row_t s0_wq_row;
  sf_row_t s3_row_encoded;
  logic s0_capture;
  logic s0_read;

  assign s0_set = line_set(s0_op.req.line_addr);
  assign s0_match_s1 = s1_op_q.valid && (line_set(s1_op_q.req.line_addr) == s0_set);
  assign s0_match_s2 = s2_op_q.valid && (line_set(s2_op_q.req.line_addr) == s0_set);
  assign s0_match_s3 = s3_op_q.valid && s3_row_write_q && (line_set(
      s3_op_q.req.line_addr
  ) == s0_set);
  assign s0_capture = !s0_match_s1 && !s0_match_s2 && (s0_match_s3 || s0_wq_hit);
  assign s0_read = s0_op.valid && !s0_match_s1 && !s0_match_s2 && !s0_match_s3 && !s0_wq_hit;

  logic s1_from_s3_q;
  logic s1_from_s3_at_s2_q;
  logic s1_from_ram_q;
  sf_row_t s1_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_op_q <= '0;
      s1_from_s3_q <= 1'b0;
      s1_from_s3_at_s2_q <= 1'b0;
      s1_from_ram_q <= 1'b0;
    end else begin
      s1_op_q <= s0_op;
      s1_from_s3_q <= s0_op.valid && !s0_match_s1 && s0_match_s2;
      s1_from_s3_at_s2_q <= s0_op.valid && s0_match_s1;
      s1_from_ram_q <= s0_read;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_op.valid && s0_capture) begin
      s1_row_q <= s0_match_s3 ? s3_row_encoded : s0_wq_row;
    end
  end

  // banks and write queue
  sf_row_t [SF_BANKS-1:0] bank_rows;
  logic [SF_BANKS-1:0] bank_read_s0;
  logic write_valid;
  logic [SF_BANK_W-1:0] write_bank;
  logic [SF_ROW_ADDR_W-1:0] write_row_addr;
  sf_row_t write_row;

  assign bank_read_s0 = s0_read ? (SF_BANKS'(1) << set_bank(s0_set)) : '0;

  mhn_sf_banks u_banks (
      .clk           (clk),
      .init_valid    (!init_done_q),
      .init_row_addr (init_row_q),
      .read_valid    (s0_read),
      .read_bank     (set_bank(s0_set)),
      .read_row_addr (set_row(s0_set)),
      .read_row      (bank_rows),
      .write_valid   (write_valid),
      .write_bank    (write_bank),
      .write_row_addr(write_row_addr),
      .write_row     (write_row)
  );

  mhn_sf_write_queue u_write_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .s3_write_valid(s3_row_write_q),
      .s3_write_set  (line_set(s3_op_q.req.line_addr)),
      .s3_write_row  (s3_row_encoded),
      .search_valid  (s0_op.valid),
      .search_set    (s0_set),
      .search_hit    (s0_wq_hit),
      .search_row    (s0_wq_row),
      .bank_busy     (bank_read_s0),
      .write_valid   (write_valid),
      .write_bank    (write_bank),
      .write_row_addr(write_row_addr),
      .write_row     (write_row),
      .count         (wq_count)
  );

  // S1 decode and correction
  sf_row_t s1_row_encoded;
  sf_plain_row_t s1_row_decoded;
  sf_row_errors_t s1_errors_decoded;
  sf_plain_row_t s3_row_q;

  assign s1_row_encoded = s1_from_ram_q ? bank_rows[set_bank(
      line_set(s1_op_q.req.line_addr)
  )] : s1_row_q;

  mhn_sf_row_decode u_row_decode (
      .row   (s1_row_encoded),
      .plain (s1_row_decoded),
      .errors(s1_errors_decoded)
  );

  logic s2_from_s3_q;
  sf_plain_row_t s2_row_q;
  sf_row_errors_t s2_errors_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_op_q <= '0;
      s2_from_s3_q <= 1'b0;
    end else begin
      s2_op_q <= s1_op_q;
      s2_from_s3_q <= s1_from_s3_at_s2_q;
    end
  end

  // a row taken from an op that wrote it back is clean. a row taken from an op
  // that wrote nothing (a debug read) still has its errors in the bank, so
  // they are taken along and logged again.
  always_ff @(posedge clk) begin
    if (s1_op_q.valid) begin
      s2_row_q <= s1_from_s3_q ? s3_row_q : s1_row_decoded;
      if (s1_from_s3_q) begin
        s2_errors_q <= s3_row_write_q ? '0 : s3_errors_q;
      end else if (s1_from_s3_at_s2_q) begin
        s2_errors_q <= '0;
      end else begin
        s2_errors_q <= s1_errors_decoded;
      end
    end
  end

  // S2 match, decision and next row
  sf_plain_row_t s2_row;
  sf_row_errors_t s2_errors;
  logic s2_row_had_error;
  lookup_outcome_e s2_outcome;
  logic [BI_SLOT_W-1:0] s2_outcome_slot;
  dir_decision_t s2_decision;
  sf_plain_row_t s2_row_next;
  logic s2_row_write;
  evict_t s2_evict;
  logic s2_hit;
  logic [SF_WAY_W-1:0] s2_hit_way;
  sf_entry_t s2_hit_entry;
  sf_evict_mark_t s3_evict_q;

  assign s2_row = s2_from_s3_q ? s3_row_q : s2_row_q;
  assign s2_errors = (s2_from_s3_q && !s3_row_write_q) ? s3_errors_q : s2_errors_q;
  assign s2_row_had_error = |{s2_errors.corrected, s2_errors.uncorrected};

  mhn_sf_update u_update (
      .op            (s2_op_q),
      .row           (s2_row),
      .row_had_error (s2_row_had_error),
      .way_mask      (way_masks_q[s2_op_q.req.partition]),
      .slot_valid    (bi_sf_slot_valid),
      .slot_line     (bi_sf_slot_line),
      .free_valid    (bi_sf_free_valid),
      .free_slot     (bi_sf_free_slot),
      .previous_evict(s3_evict_q),
      .outcome       (s2_outcome),
      .outcome_slot  (s2_outcome_slot),
      .decision      (s2_decision),
      .row_next      (s2_row_next),
      .row_write     (s2_row_write),
      .evict         (s2_evict),
      .hit           (s2_hit),
      .hit_way       (s2_hit_way),
      .hit_entry     (s2_hit_entry)
  );

  assign sf_bi_evict = s2_evict;

  // S3 registers
  lookup_outcome_e s3_outcome_q;
  logic [BI_SLOT_W-1:0] s3_outcome_slot_q;
  dir_decision_t s3_decision_q;
  logic s3_hit_q;
  logic [SF_WAY_W-1:0] s3_hit_way_q;
  sf_entry_t s3_hit_entry_q;
  logic s3_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_op_q <= '0;
      s3_row_write_q <= 1'b0;
      s3_evict_q <= '0;
      s3_error_q <= 1'b0;
    end else begin
      s3_op_q <= s2_op_q;
      s3_row_write_q <= s2_op_q.valid && s2_row_write;
      s3_evict_q.valid <= s2_evict.valid;
      s3_evict_q.line_addr <= s2_evict.line_addr;
      s3_evict_q.slot <= s2_evict.slot;
      s3_error_q <= s2_op_q.valid && s2_row_had_error;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_op_q.valid) begin
      s3_outcome_q <= s2_outcome;
      s3_outcome_slot_q <= s2_outcome_slot;
      s3_decision_q <= s2_decision;
      s3_row_q <= s2_row_next;
      s3_hit_q <= s2_hit;
      s3_hit_way_q <= s2_hit_way;
      s3_hit_entry_q <= s2_hit_entry;
      s3_errors_q <= s2_errors;
    end
  end

  // S3 encode, row write and results
  mhn_sf_row_encode u_row_encode (
      .plain(s3_row_q),
      .row  (s3_row_encoded)
  );

  always_comb begin
    sf_trk_result = '0;
    sf_trk_result.valid = s3_op_q.valid && !s3_op_q.debug;
    sf_trk_result.hid = s3_op_q.req.hid;
    sf_trk_result.outcome = s3_outcome_q;
    sf_trk_result.slot = s3_outcome_slot_q;
    sf_trk_result.decision = s3_decision_q;
  end

  always_comb begin
    sf_trc_debug_rsp = '0;
    sf_trc_debug_rsp.valid = s3_op_q.valid && s3_op_q.debug;
    sf_trc_debug_rsp.hit = s3_hit_q;
    sf_trc_debug_rsp.way = s3_hit_way_q;
    sf_trc_debug_rsp.entry = s3_hit_entry_q;
  end

  // error log
  sf_ras_record_t ras_record;
  logic ras_push_ready;

  assign ras_record.set = line_set(s3_op_q.req.line_addr);
  assign ras_record.errors = s3_errors_q;

  mhn_sf_ras u_ras (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (s3_error_q),
      .push_record(ras_record),
      .push_ready (ras_push_ready),
      .count      (ras_count),
      .sf_reg_ras (sf_reg_ras)
  );

endmodule
