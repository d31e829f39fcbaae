`ifndef SYNTHESIS

module mhn_bi_engine_chk
  import mhn_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // the ports mirror the unit and not every bit is checked
    input logic clk,
    input logic rst_n,

    // unit ports
    input evict_t sf_bi_evict,
    input logic [BI_SLOTS-1:0] bi_sf_slot_valid,
    input logic [BI_SLOTS-1:0][LINE_ADDR_W-1:0] bi_sf_slot_line,
    input logic bi_sf_free_valid,
    input logic [BI_SLOT_W-1:0] bi_sf_free_slot,
    input slot_create_t bi_trk_slot_create,
    input slot_event_t trk_bi_slot_start,
    input slot_event_t bi_trk_slot_done,
    input logic bi_snp_req_valid,
    input snoop_req_t bi_snp_req,
    input logic snp_bi_req_ready,
    input db_alloc_req_t bi_db_alloc,
    input logic db_bi_alloc_ready,
    input db_release_t bi_db_release,
    input logic bi_mem_wr_valid,
    input mem_write_req_t bi_mem_wr,
    input logic mem_bi_wr_ready,
    input hid_event_t mem_wr_handed,

    // internal state
    input logic [BI_SLOTS-1:0][2:0] state,
    input logic [BI_SLOTS-1:0] written
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [2:0] WAIT_START = 3'd1;
  localparam logic [2:0] MEM_WRITE = 3'd5;

  // the checks wait for a first reset, because state before it is random.
  // the unit's flops see rst_n as an asynchronous reset, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // valid/ready ports hold their payload
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    bi_snp_req_valid && !snp_bi_req_ready |=> bi_snp_req_valid && $stable(
      bi_snp_req
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    bi_db_alloc.valid && !db_bi_alloc_ready |=> bi_db_alloc.valid && $stable(
      bi_db_alloc
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    bi_mem_wr_valid && !mem_bi_wr_ready |=> bi_mem_wr_valid && $stable(
      bi_mem_wr
  ));

  // a slot is filled only while free, and announced in the next cycle
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sf_bi_evict.valid |-> !bi_sf_slot_valid[sf_bi_evict.slot]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sf_bi_evict.valid |=> bi_trk_slot_create.valid && (bi_trk_slot_create.slot == $past(
      sf_bi_evict.slot
  )) && bi_sf_slot_valid[bi_trk_slot_create.slot]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bi_trk_slot_create.valid |-> $past(
      sf_bi_evict.valid
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    bi_sf_free_valid |-> !bi_sf_slot_valid[bi_sf_free_slot]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (bi_sf_slot_valid != '1) |-> bi_sf_free_valid);

  // start only for a slot that waits for it
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    trk_bi_slot_start.valid |-> (state[trk_bi_slot_start.slot] == WAIT_START));

  // completion frees the slot
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    bi_trk_slot_done.valid |-> bi_sf_slot_valid[bi_trk_slot_done.slot] ##1
      !bi_sf_slot_valid[$past(
      bi_trk_slot_done.slot
  )]);

  // requests carry slot ids
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bi_snp_req_valid |-> hid_is_slot(
      bi_snp_req.hid
  ) && (bi_snp_req.opcode == SNP_INVALIDATE));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bi_mem_wr_valid |-> hid_is_slot(
      bi_mem_wr.hid
  ) && bi_mem_wr.release_line && !bi_mem_wr.partial);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bi_db_alloc.valid |-> hid_is_slot(
      bi_db_alloc.hid
  ));

  // a write is handed over only for a slot whose write was taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_wr_handed.valid && hid_is_slot(
      mem_wr_handed.hid
  ) |-> (state[mem_wr_handed.hid[BI_SLOT_W-1:0]] == MEM_WRITE) &&
      (written[mem_wr_handed.hid[BI_SLOT_W-1:0]] ||
       (bi_mem_wr_valid && mem_bi_wr_ready && (bi_mem_wr.hid == mem_wr_handed.hid))));

  // one slot per line
  logic line_twice;

  always_comb begin
    line_twice = 1'b0;
    for (int unsigned first = 0; first < BI_SLOTS; first++) begin
      for (int unsigned second = first + 1; second < BI_SLOTS; second++) begin
        if (bi_sf_slot_valid[first] && bi_sf_slot_valid[second] &&
            (bi_sf_slot_line[first] == bi_sf_slot_line[second])) begin
          line_twice = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !line_twice);

  // cover points
  c_bi_slots_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &bi_sf_slot_valid);
  c_bi_evict_when_full :
  cover property (@(posedge clk) disable iff (!rst_n) sf_bi_evict.valid && ((bi_sf_slot_valid | (BI_SLOTS'(1) << sf_bi_evict.slot)) == '1));
  c_bi_memory_write :
  cover property (@(posedge clk) disable iff (!rst_n) bi_mem_wr_valid && mem_bi_wr_ready);

endmodule

bind mhn_bi_engine mhn_bi_engine_chk u_bi_engine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sf_bi_evict(sf_bi_evict),
    .bi_sf_slot_valid(bi_sf_slot_valid),
    .bi_sf_slot_line(bi_sf_slot_line),
    .bi_sf_free_valid(bi_sf_free_valid),
    .bi_sf_free_slot(bi_sf_free_slot),
    .bi_trk_slot_create(bi_trk_slot_create),
    .trk_bi_slot_start(trk_bi_slot_start),
    .bi_trk_slot_done(bi_trk_slot_done),
    .bi_snp_req_valid(bi_snp_req_valid),
    .bi_snp_req(bi_snp_req),
    .snp_bi_req_ready(snp_bi_req_ready),
    .bi_db_alloc(bi_db_alloc),
    .db_bi_alloc_ready(db_bi_alloc_ready),
    .bi_db_release(bi_db_release),
    .bi_mem_wr_valid(bi_mem_wr_valid),
    .bi_mem_wr(bi_mem_wr),
    .mem_bi_wr_ready(mem_bi_wr_ready),
    .mem_wr_handed(mem_wr_handed),
    .state(state_q),
    .written(written_q)
);

`endif
