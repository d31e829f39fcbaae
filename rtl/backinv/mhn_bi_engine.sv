module mhn_bi_engine
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // evictions
    input evict_t sf_bi_evict,
    output logic [BI_SLOTS-1:0] bi_sf_slot_valid,
    output logic [BI_SLOTS-1:0][LINE_ADDR_W-1:0] bi_sf_slot_line,
    output logic bi_sf_free_valid,
    output logic [BI_SLOT_W-1:0] bi_sf_free_slot,

    // chain linkage
    output slot_create_t bi_trk_slot_create,
    input  slot_event_t  trk_bi_slot_start,
    output slot_event_t  bi_trk_slot_done,

    // snoops
    output logic bi_snp_req_valid,
    output snoop_req_t bi_snp_req,
    input logic snp_bi_req_ready,
    input ack_status_t [BI_SLOTS-1:0] snp_bi_status,

    // data buffer
    output db_alloc_req_t bi_db_alloc,
    input logic db_bi_alloc_ready,
    input logic [DB_LINE_W-1:0] db_bi_alloc_line,
    output db_release_t bi_db_release,

    // memory writes
    output logic bi_mem_wr_valid,
    output mem_write_req_t bi_mem_wr,
    input logic mem_bi_wr_ready,
    input hid_event_t mem_wr_handed
);

  typedef enum logic [2:0] {
    SLOT_FREE       = 3'd0,
    SLOT_WAIT_START = 3'd1,
    SLOT_RESERVE    = 3'd2,
    SLOT_SNOOP      = 3'd3,
    SLOT_WAIT_ACKS  = 3'd4,
    SLOT_MEM_WRITE  = 3'd5,
    SLOT_RELEASE    = 3'd6,
    SLOT_FINISH     = 3'd7
  } slot_state_e;

  slot_state_e [BI_SLOTS-1:0] state_q;
  logic [BI_SLOTS-1:0] written_q;
  logic [BI_SLOTS-1:0][LINE_ADDR_W-1:0] line_q;
  dir_state_e [BI_SLOTS-1:0] victim_state_q;
  logic [BI_SLOTS-1:0][CLUSTERS-1:0] presence_q;
  logic [BI_SLOTS-1:0][DB_LINE_W-1:0] db_line_q;
  slot_create_t create_q;

  // per-port requests
  logic [BI_SLOTS-1:0] want_reserve;
  logic [BI_SLOTS-1:0] want_snoop;
  logic [BI_SLOTS-1:0] want_write;
  logic [BI_SLOTS-1:0] want_release;
  logic [BI_SLOTS-1:0] want_done;
  logic [BI_SLOTS-1:0] acks_settled;

  for (genvar slot = 0; slot < BI_SLOTS; slot++) begin : g_want
    assign want_reserve[slot] = (state_q[slot] == SLOT_RESERVE);
    assign want_snoop[slot] = (state_q[slot] == SLOT_SNOOP);
    assign want_write[slot] = (state_q[slot] == SLOT_MEM_WRITE) && !written_q[slot];
    assign want_release[slot] = (state_q[slot] == SLOT_RELEASE);
    assign want_done[slot] = (state_q[slot] == SLOT_FINISH);
    assign acks_settled[slot] = snp_bi_status[slot].snooped && snp_bi_status[slot].acks_done &&
        !snp_bi_status[slot].data_pending;
  end

  // data line reservation for an E victim
  logic reserve_valid;
  logic [BI_SLOT_W-1:0] reserve_slot;
  logic reserve_fire;

  mhn_bi_port u_reserve_port (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(want_reserve),
      .ready  (db_bi_alloc_ready),
      .valid  (reserve_valid),
      .slot   (reserve_slot),
      .fire   (reserve_fire)
  );

  always_comb begin
    bi_db_alloc = '0;
    bi_db_alloc.valid = reserve_valid;
    bi_db_alloc.hid = slot_hid(reserve_slot);
  end

  // invalidate every recorded holder
  logic snoop_fire;
  logic [BI_SLOT_W-1:0] snoop_slot;

  mhn_bi_port u_snoop_port (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(want_snoop),
      .ready  (snp_bi_req_ready),
      .valid  (bi_snp_req_valid),
      .slot   (snoop_slot),
      .fire   (snoop_fire)
  );

  always_comb begin
    bi_snp_req = '0;
    bi_snp_req.hid = slot_hid(snoop_slot);
    bi_snp_req.opcode = SNP_INVALIDATE;
    bi_snp_req.targets = presence_q[snoop_slot];
    bi_snp_req.line_addr = line_q[snoop_slot];
    bi_snp_req.owner_valid = (victim_state_q[snoop_slot] == DIR_E);
    for (int unsigned cluster = 0; cluster < CLUSTERS; cluster++) begin
      if (presence_q[snoop_slot][cluster]) begin
        bi_snp_req.owner = CLUSTER_W'(cluster);
      end
    end
  end

  // data from the owner goes to memory
  logic write_fire;
  logic [BI_SLOT_W-1:0] write_slot;

  mhn_bi_port u_write_port (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(want_write),
      .ready  (mem_bi_wr_ready),
      .valid  (bi_mem_wr_valid),
      .slot   (write_slot),
      .fire   (write_fire)
  );

  always_comb begin
    bi_mem_wr = '0;
    bi_mem_wr.hid = slot_hid(write_slot);
    bi_mem_wr.line_addr = line_q[write_slot];
    bi_mem_wr.line = db_line_q[write_slot];
    bi_mem_wr.release_line = 1'b1;
  end

  // an unused reservation is released, one per cycle
  logic [BI_SLOTS-1:0] release_grant;
  logic [BI_SLOT_W-1:0] release_slot;
  logic release_valid;

  mhn_rr_arbiter #(
      .N(BI_SLOTS)
  ) u_release_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (want_release),
      .advance    (1'b1),
      .grant      (release_grant),
      .grant_index(release_slot),
      .grant_valid(release_valid)
  );

  assign bi_db_release.valid = release_valid;
  assign bi_db_release.line  = db_line_q[release_slot];

  // completion, one per cycle
  logic [BI_SLOTS-1:0] done_grant;
  logic [BI_SLOT_W-1:0] done_slot;
  logic done_valid;

  mhn_rr_arbiter #(
      .N(BI_SLOTS)
  ) u_done_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (want_done),
      .advance    (1'b1),
      .grant      (done_grant),
      .grant_index(done_slot),
      .grant_valid(done_valid)
  );

  assign bi_trk_slot_done.valid = done_valid;
  assign bi_trk_slot_done.slot  = done_slot;

  // slot state machines
  for (genvar slot = 0; slot < BI_SLOTS; slot++) begin : g_slot
    localparam logic [BI_SLOT_W-1:0] SLOT = BI_SLOT_W'(slot);

    logic filled;
    logic started;
    logic handed;
    slot_state_e state_next;
    logic written_next;

    assign filled  = sf_bi_evict.valid && (sf_bi_evict.slot == SLOT);
    assign started = trk_bi_slot_start.valid && (trk_bi_slot_start.slot == SLOT);
    assign handed  = mem_wr_handed.valid && (mem_wr_handed.hid == slot_hid(SLOT));

    always_comb begin
      state_next   = state_q[slot];
      written_next = written_q[slot];
      unique case (state_q[slot])
        SLOT_FREE: begin
          if (filled) begin
            state_next = SLOT_WAIT_START;
          end
        end
        SLOT_WAIT_START: begin
          if (started) begin
            state_next = (victim_state_q[slot] == DIR_E) ? SLOT_RESERVE : SLOT_SNOOP;
          end
        end
        SLOT_RESERVE: begin
          if (reserve_fire && (reserve_slot == SLOT)) begin
            state_next = SLOT_SNOOP;
          end
        end
        SLOT_SNOOP: begin
          if (snoop_fire && (snoop_slot == SLOT)) begin
            state_next = SLOT_WAIT_ACKS;
          end
        end
        // the snoop unit drops the flags of a new request in the cycle after
        // the handshake, so they are never read stale here
        SLOT_WAIT_ACKS: begin
          if (acks_settled[slot]) begin
            if (victim_state_q[slot] != DIR_E) begin
              state_next = SLOT_FINISH;
            end else if (snp_bi_status[slot].data_from_cluster) begin
              state_next   = SLOT_MEM_WRITE;
              written_next = 1'b0;
            end else begin
              state_next = SLOT_RELEASE;
            end
          end
        end
        SLOT_MEM_WRITE: begin
          if (write_fire && (write_slot == SLOT)) begin
            written_next = 1'b1;
          end
          if (handed) begin
            state_next = SLOT_FINISH;
          end
        end
        SLOT_RELEASE: begin
          if (release_grant[slot]) begin
            state_next = SLOT_FINISH;
          end
        end
        SLOT_FINISH: begin
          if (done_grant[slot]) begin
            state_next = SLOT_FREE;
          end
        end
        default: begin
          state_next = SLOT_FREE;
        end
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[slot]   <= SLOT_FREE;
        written_q[slot] <= 1'b0;
      end else begin
        state_q[slot]   <= state_next;
        written_q[slot] <= written_next;
      end
    end

    // victim and reservation, data only
    always_ff @(posedge clk) begin
      if (filled && (state_q[slot] == SLOT_FREE)) begin
        line_q[slot] <= sf_bi_evict.line_addr;
        victim_state_q[slot] <= sf_bi_evict.state;
        presence_q[slot] <= sf_bi_evict.presence;
      end
      if (reserve_fire && (reserve_slot == SLOT)) begin
        db_line_q[slot] <= db_bi_alloc_line;
      end
    end

    assign bi_sf_slot_valid[slot] = (state_q[slot] != SLOT_FREE);
    assign bi_sf_slot_line[slot]  = line_q[slot];
  end

  // first free slot
  always_comb begin
    bi_sf_free_valid = 1'b0;
    bi_sf_free_slot  = '0;
    for (int slot = BI_SLOTS - 1; slot >= 0; slot--) begin
      if (state_q[slot] == SLOT_FREE) begin
        bi_sf_free_valid = 1'b1;
        bi_sf_free_slot  = BI_SLOT_W'(slot);
      end
    end
  end

  // creation reaches the tracker table in the cycle after the eviction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      create_q <= '0;
    end else begin
      create_q.valid <= sf_bi_evict.valid;
      if (sf_bi_evict.valid) begin
        create_q.slot <= sf_bi_evict.slot;
        create_q.line_addr <= sf_bi_evict.line_addr;
        create_q.partition <= sf_bi_evict.partition;
      end
    end
  end

  assign bi_trk_slot_create = create_q;

endmodule
