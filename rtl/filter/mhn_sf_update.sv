module mhn_sf_update
  import mhn_pkg::*;
  import mhn_sf_pkg::*;
(
    input sf_op_t                      op,
    input sf_plain_row_t               row,
    input logic                        row_had_error,
    input logic          [SF_WAYS-1:0] way_mask,

    // back-invalidation slots and the eviction made one cycle earlier
    input logic           [ BI_SLOTS-1:0]                  slot_valid,
    input logic           [ BI_SLOTS-1:0][LINE_ADDR_W-1:0] slot_line,
    input logic                                            free_valid,
    input logic           [BI_SLOT_W-1:0]                  free_slot,
    input sf_evict_mark_t                                  previous_evict,

    output lookup_outcome_e                 outcome,
    output logic            [BI_SLOT_W-1:0] outcome_slot,
    output dir_decision_t                   decision,
    output sf_plain_row_t                   row_next,
    output logic                            row_write,
    output evict_t                          evict,
    output logic                            hit,
    output logic            [ SF_WAY_W-1:0] hit_way,
    output sf_entry_t                       hit_entry
);

  logic [SF_TAG_W-1:0] tag;
  logic [SF_SET_W-1:0] set;
  logic [SF_WAYS-1:0] allowed;
  logic [SF_WAYS-1:0] way_valid;
  logic [SF_WAYS-1:0] way_hit;
  logic [SF_WAYS-1:0] invalid_allowed;
  logic [SF_WAY_W-1:0] invalid_way;
  logic [SF_WAY_W-1:0] plru_victim;
  logic [SF_WAY_W-1:0] victim_way;
  logic victim_valid;
  logic [BI_SLOTS-1:0] slot_match;
  logic [BI_SLOT_W-1:0] slot_match_index;
  logic previous_match;
  logic behind_slot;
  logic allocate;
  logic needs_slot;
  logic done;
  logic [SF_WAY_W-1:0] target_way;
  logic target_found;
  logic [SF_PLRU_W-1:0] plru_next;
  dir_decision_t table_decision;

  assign tag = line_tag(op.req.line_addr);
  assign set = line_set(op.req.line_addr);

  // an empty mask allows every way
  assign allowed = (way_mask == '0) ? '1 : way_mask;

  // tag match
  for (genvar way = 0; way < SF_WAYS; way++) begin : g_way
    assign way_valid[way] = (row.entries[way].state == DIR_S) || (row.entries[way].state == DIR_E);
    assign way_hit[way]   = way_valid[way] && (row.entries[way].tag == tag);
  end

  assign hit = (way_hit != '0);

  always_comb begin
    hit_way   = '0;
    hit_entry = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      if (way_hit[way]) begin
        hit_way = SF_WAY_W'(way);
      end
      hit_entry |= way_hit[way] ? row.entries[way] : '0;
    end
  end

  // victim, an invalid allowed way first
  assign invalid_allowed = allowed & ~way_valid;

  always_comb begin
    invalid_way = '0;
    for (int unsigned way = SF_WAYS; way > 0; way--) begin
      if (invalid_allowed[way-1]) begin
        invalid_way = SF_WAY_W'(way - 1);
      end
    end
  end

  assign victim_valid = (invalid_allowed == '0);
  assign victim_way   = victim_valid ? plru_victim : invalid_way;

  // back-invalidation slot check
  for (genvar slot = 0; slot < BI_SLOTS; slot++) begin : g_slot
    assign slot_match[slot] = slot_valid[slot] && (slot_line[slot] == op.req.line_addr);
  end

  always_comb begin
    slot_match_index = previous_evict.slot;
    for (int unsigned slot = 0; slot < BI_SLOTS; slot++) begin
      if (slot_match[slot]) begin
        slot_match_index = BI_SLOT_W'(slot);
      end
    end
  end

  assign previous_match = previous_evict.valid && (previous_evict.line_addr == op.req.line_addr);
  assign behind_slot = !op.debug && ((slot_match != '0) || previous_match);

  // directory decision
  mhn_sf_decide u_decide (
      .opcode        (op.req.opcode),
      .requester     (op.req.requester),
      .hit           (hit),
      .state         (hit_entry.state),
      .entry_presence(hit_entry.presence),
      .decision      (table_decision),
      .allocate      (allocate)
  );

  assign needs_slot = allocate && victim_valid;

  always_comb begin
    outcome = LOOKUP_DONE;
    outcome_slot = '0;
    if (behind_slot) begin
      outcome = LOOKUP_BEHIND_SLOT;
      outcome_slot = slot_match_index;
    end else if (needs_slot && !free_valid) begin
      outcome = LOOKUP_REPLAY_NO_SLOT;
    end
  end

  assign done = op.valid && !op.debug && (outcome == LOOKUP_DONE);
  assign decision = done ? table_decision : '0;

  // the way that holds the line afterwards
  assign target_way = hit ? hit_way : victim_way;
  assign target_found = hit || allocate;

  mhn_sf_plru u_plru (
      .plru       (row.plru),
      .allowed    (allowed),
      .touch_valid(target_found),
      .touch_way  (target_way),
      .victim_way (plru_victim),
      .plru_next  (plru_next)
  );

  // next row
  always_comb begin
    row_next = row;
    if (done) begin
      row_next.plru = plru_next;
      if (hit || allocate) begin
        row_next.entries[target_way] = '0;
        if (table_decision.state_after != DIR_I) begin
          row_next.entries[target_way].tag = tag;
          row_next.entries[target_way].state = table_decision.state_after;
          row_next.entries[target_way].presence = table_decision.presence_after;
        end
      end
    end
  end

  // a lookup that changes nothing still writes back a row it corrected, and a
  // debug read writes nothing
  assign row_write = done || (op.valid && !op.debug && row_had_error);

  // eviction into the free slot
  always_comb begin
    evict = '0;
    evict.valid = done && needs_slot;
    evict.slot = free_slot;
    evict.line_addr = {row.entries[victim_way].tag, set};
    evict.state = row.entries[victim_way].state;
    evict.presence = row.entries[victim_way].presence;
    evict.partition = op.req.partition;
  end

endmodule
