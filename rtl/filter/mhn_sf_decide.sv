module mhn_sf_decide
  import mhn_pkg::*;
(
    input  req_op_e                         opcode,
    input  logic          [REQUESTER_W-1:0] requester,
    input  logic                            hit,
    input  dir_state_e                      state,
    input  logic          [   CLUSTERS-1:0] entry_presence,
    output dir_decision_t                   decision,
    output logic                            allocate
);

  logic [CLUSTERS-1:0] requester_bit;
  logic [CLUSTERS-1:0] presence;
  logic [CLUSTERS-1:0] others;
  logic held_shared;
  logic held_exclusive;
  logic owned_by_requester;
  logic requester_recorded;

  // the i/o port has no presence bit
  assign requester_bit = (requester < REQUESTER_W'(CLUSTERS)) ?
      CLUSTERS'(1) << requester[CLUSTER_W-1:0] : '0;

  assign presence = hit ? entry_presence : '0;
  assign held_shared = hit && (state == DIR_S);
  assign held_exclusive = hit && (state == DIR_E);
  assign owned_by_requester = held_exclusive && (presence == requester_bit);
  assign requester_recorded = (presence & requester_bit) != '0;
  assign others = presence & ~requester_bit;

  always_comb begin
    decision = '0;
    decision.state_before = hit ? state : DIR_I;
    decision.presence_before = presence;
    decision.state_after = decision.state_before;
    decision.presence_after = presence;
    allocate = 1'b0;

    unique case (opcode)
      REQ_READ_SHARED: begin
        if (held_exclusive && !owned_by_requester) begin
          decision.snoop_valid = 1'b1;
          decision.snoop_op = SNP_FWD_SHARED;
          decision.snoop_targets = presence;
          decision.need_db_line = 1'b1;
          decision.mem_read_on_miss = 1'b1;
          decision.wb_data_to_mem = 1'b1;
          decision.grant = GRANT_DATA_S;
          decision.state_after = DIR_S;
          decision.presence_after = presence | requester_bit;
        end else if (held_shared && others != '0) begin
          decision.mem_read = 1'b1;
          decision.grant = GRANT_DATA_S;
          decision.state_after = DIR_S;
          decision.presence_after = presence | requester_bit;
        end else begin
          allocate = !hit;
          decision.mem_read = 1'b1;
          decision.grant = GRANT_DATA_E;
          decision.state_after = DIR_E;
          decision.presence_after = requester_bit;
        end
      end

      // the line is installed in M, so the home records E
      REQ_READ_EXCLUSIVE: begin
        allocate = !hit;
        decision.grant = GRANT_DATA_E;
        decision.state_after = DIR_E;
        decision.presence_after = requester_bit;
        if (held_exclusive && !owned_by_requester) begin
          decision.snoop_valid = 1'b1;
          decision.snoop_op = SNP_FWD_EXCLUSIVE;
          decision.snoop_targets = presence;
          decision.mem_read_on_miss = 1'b1;
        end else begin
          decision.snoop_valid = held_shared && (others != '0);
          decision.snoop_op = SNP_INVALIDATE;
          decision.snoop_targets = held_shared ? others : '0;
          decision.mem_read = 1'b1;
        end
      end

      REQ_UPGRADE: begin
        if (requester_recorded) begin
          decision.snoop_valid = (others != '0);
          decision.snoop_op = SNP_INVALIDATE;
          decision.snoop_targets = others;
          decision.grant = GRANT_GRANT_M;
          decision.state_after = DIR_E;
          decision.presence_after = requester_bit;
        end else begin
          decision.grant = GRANT_NACK;
        end
      end

      REQ_WRITE_BACK: begin
        decision.grant = GRANT_WB_PULL;
        if (owned_by_requester) begin
          decision.need_db_line = 1'b1;
          decision.wb_data_to_mem = 1'b1;
          decision.state_after = DIR_I;
          decision.presence_after = '0;
        end else begin
          decision.presence_after = others;
          decision.state_after = (others == '0) ? DIR_I : decision.state_before;
        end
      end

      REQ_CLEAN_EVICT: begin
        decision.grant = GRANT_COMP;
        decision.presence_after = others;
        decision.state_after = (others == '0) ? DIR_I : decision.state_before;
      end

      REQ_ATOMIC: begin
        decision.snoop_valid = (presence != '0);
        decision.snoop_op = SNP_INVALIDATE;
        decision.snoop_targets = presence;
        decision.need_db_line = held_exclusive;
        decision.mem_read = !held_exclusive;
        decision.mem_read_on_miss = held_exclusive;
        decision.wb_data_to_mem = 1'b1;
        decision.grant = GRANT_ATOMIC_DATA;
        decision.state_after = DIR_I;
        decision.presence_after = '0;
      end

      REQ_READ_ONCE: begin
        decision.grant = GRANT_IO_READ;
        if (held_exclusive) begin
          decision.snoop_valid = 1'b1;
          decision.snoop_op = SNP_FWD_SHARED;
          decision.snoop_targets = presence;
          decision.fwd_home = 1'b1;
          decision.need_db_line = 1'b1;
          decision.mem_read_on_miss = 1'b1;
          decision.wb_data_to_mem = 1'b1;
          decision.state_after = DIR_S;
        end else begin
          decision.mem_read = 1'b1;
        end
      end

      REQ_WRITE_UNIQUE: begin
        decision.snoop_valid = (presence != '0);
        decision.snoop_op = SNP_INVALIDATE;
        decision.snoop_targets = presence;
        decision.need_db_line = held_exclusive;
        decision.wb_data_to_mem = 1'b1;
        decision.grant = GRANT_IO_WRITE;
        decision.state_after = DIR_I;
        decision.presence_after = '0;
      end

      default: begin
      end
    endcase
  end

endmodule
