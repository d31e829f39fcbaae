module mhn_sf_write
  import mhn_pkg::*;
  import mhn_sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // S1 op and S2 row and errors from the read side
    input sf_op_t s1_op_q,
    input logic s1_from_s3_at_s2_q,
    input sf_plain_row_t s2_row_q,
    input sf_row_errors_t s2_errors_q,

    // later stages and error log room to the read side
    output sf_op_t s2_op_q,
    output sf_op_t s3_op_q,
    output logic s3_row_write_q,
    output sf_plain_row_t s3_row_q,
    output sf_row_errors_t s3_errors_q,
    output logic [SF_RAS_COUNT_W-1:0] ras_count,

    // results
    output lookup_result_t sf_trk_result,
    output sf_debug_rsp_t  sf_trc_debug_rsp,

    // configuration
    input way_masks_t reg_sf_way_masks,

    // back-invalidation
    output evict_t sf_bi_evict,
    input logic [BI_SLOTS-1:0] bi_sf_slot_valid,
    input logic [BI_SLOTS-1:0][LINE_ADDR_W-1:0] bi_sf_slot_line,
    input logic bi_sf_free_valid,
    input logic [BI_SLOT_W-1:0] bi_sf_free_slot,

    // ras
    output ras_event_t sf_reg_ras
);

  // way masks, one cycle behind the register block
  localparam way_masks_t WAY_MASKS_RESET = '1;

  way_masks_t way_masks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_masks_q <= WAY_MASKS_RESET;
    end else begin
      way_masks_q <= reg_sf_way_masks;
    end
  end

  // S2 op registers
  logic s2_from_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_op_q <= '0;
      s2_from_s3_q <= 1'b0;
    end else begin
      s2_op_q <= s1_op_q;
      s2_from_s3_q <= s1_from_s3_at_s2_q;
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

  // S3 results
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
