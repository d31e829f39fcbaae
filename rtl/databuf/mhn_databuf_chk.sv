`ifndef SYNTHESIS

module mhn_databuf_chk
  import mhn_pkg::*;
  import mhn_db_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // the ports mirror the unit and not every bit is checked
    input logic clk,
    input logic rst_n,
    input db_alloc_req_t [ALLOC_PORTS-1:0] alloc_req,
    input logic [ALLOC_PORTS-1:0] alloc_ready,
    input logic [ALLOC_PORTS-1:0][DB_LINE_W-1:0] alloc_line,
    input logic fill_alloc_take,
    input logic [DB_LINE_W-1:0] fill_alloc_line,
    input db_release_t [RELEASE_PORTS-1:0] release_req,
    input logic [DB_LINES-1:0] line_free,
    input logic [DB_LINES-1:0] io_q,
    input logic [FREE_COUNT_W-1:0] free_count_q,
    input logic dat_in_ready,
    input logic mem_db_fill_valid,
    input mem_fill_t mem_db_fill,
    input logic db_mem_fill_ready,
    input logic trk_db_datout_valid,
    input dat_out_cmd_t trk_db_datout,
    input logic db_trk_datout_ready,
    input logic dat_out_valid,
    input logic dat_out_ready,
    input dat_out_msg_t dat_out_msg,
    input db_read_req_t mem_db_rd,
    input logic db_mem_rd_ready,
    input db_read_data_t db_mem_rd_data,
    input db_read_req_t alu_db_rd,
    input logic db_alu_rd_ready,
    input db_read_data_t db_alu_rd_data,
    input db_read_req_t io_db_rd,
    input logic db_io_rd_ready,
    input db_read_data_t db_io_rd_data,
    input db_write_t alu_db_wr,
    input logic db_alu_wr_ready,
    input db_write_t io_db_wr,
    input logic db_io_wr_ready,
    input logic merge_read,
    input logic client_read,
    input logic ram_write,
    input logic [DB_LINE_W-1:0] ram_write_line,
    input logic w1_valid,
    input logic [DB_LINE_W-1:0] w1_line,
    input logic w2_valid,
    input logic [DB_LINE_W-1:0] w2_line,
    input logic [DB_LINE_W-1:0] ram_read_line,
    input logic direct_push,
    input direct_cmd_t direct_cmd,
    input logic direct_in_ready,
    input logic direct_pop,
    input direct_cmd_t direct_head,
    input logic out_push,
    input logic out_in_ready,
    input logic bypass_valid,
    input logic o2_valid_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // the checks wait for a first reset, because state before it is random
  /* verilator lint_off SYNCASYNCNET */
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  logic [ALLOC_PORTS-1:0] reserve_fire;
  logic [DB_LINES-1:0] taken_now;
  logic taken_twice;
  logic [DB_LINES-1:0] direct_queued_q;

  /* verilator lint_off SYNCASYNCNET */

  // handshakes
  dat_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    dat_out_valid && !dat_out_ready |=> dat_out_valid && $stable(
      dat_out_msg
  ));

  fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    mem_db_fill_valid && !db_mem_fill_ready |=> mem_db_fill_valid && $stable(
      mem_db_fill
  ));

  datout_command_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    trk_db_datout_valid && !db_trk_datout_ready |=> trk_db_datout_valid && $stable(
      trk_db_datout
  ));

  memory_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    mem_db_rd.valid && !db_mem_rd_ready |=> mem_db_rd.valid && $stable(
      mem_db_rd.line
  ));

  alu_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    alu_db_rd.valid && !db_alu_rd_ready |=> alu_db_rd.valid && $stable(
      alu_db_rd.line
  ));

  io_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    io_db_rd.valid && !db_io_rd_ready |=> io_db_rd.valid && $stable(
      io_db_rd.line
  ));

  alu_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    alu_db_wr.valid && !db_alu_wr_ready |=> alu_db_wr.valid && $stable(
      alu_db_wr
  ));

  io_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    io_db_wr.valid && !db_io_wr_ready |=> io_db_wr.valid && $stable(
      io_db_wr
  ));

  dat_in_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) dat_in_ready);

  // read data one cycle after the read is taken
  memory_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    mem_db_rd.valid && db_mem_rd_ready |=> db_mem_rd_data.valid);

  alu_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    alu_db_rd.valid && db_alu_rd_ready |=> db_alu_rd_data.valid);

  io_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    io_db_rd.valid && db_io_rd_ready |=> db_io_rd_data.valid);

  // one read and one write of the ram per cycle, never of a stale word
  merge_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(merge_read && client_read));

  client_read_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    client_read |-> !(w1_valid && (w1_line == ram_read_line)) &&
      !(w2_valid && (w2_line == ram_read_line)));

  write_to_held_line :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ram_write |-> !line_free[ram_write_line]);

  // no line allocated twice, released while free, or bound while free
  always_comb begin
    taken_now   = '0;
    taken_twice = 1'b0;
    for (int port = 0; port < ALLOC_PORTS; port++) begin
      reserve_fire[port] = alloc_req[port].valid && !alloc_req[port].bind_line && alloc_ready[port];
      if (reserve_fire[port]) begin
        taken_twice = taken_twice || taken_now[alloc_line[port]];
        taken_now[alloc_line[port]] = 1'b1;
      end
    end
    if (fill_alloc_take) begin
      taken_twice = taken_twice || taken_now[fill_alloc_line];
      taken_now[fill_alloc_line] = 1'b1;
    end
  end

  allocated_lines_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !taken_twice);

  allocated_line_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ((taken_now & ~line_free) == '0));

  for (genvar port = 0; port < ALLOC_PORTS; port++) begin : g_alloc
    bound_line_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      alloc_req[port].valid && alloc_req[port].bind_line |-> !line_free[alloc_req[port].line]);
  end

  for (genvar port = 0; port < RELEASE_PORTS; port++) begin : g_release
    released_line_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_req[port].valid |-> !line_free[release_req[port].line]);
  end

  // free-line count
  free_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) free_count_q == FREE_COUNT_W'($countones(
      line_free
  )));

  io_line_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(
      io_q
  ) <= IO_DB_LINES);

  // lines with a command in the direct queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_queued_q <= '0;
    end else begin
      if (direct_pop) begin
        direct_queued_q[direct_head.line] <= 1'b0;
      end
      if (direct_push) begin
        direct_queued_q[direct_cmd.line] <= 1'b1;
      end
    end
  end

  // queues, where the direct queue has a place for every line
  direct_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) direct_push |-> direct_in_ready);

  direct_line_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    direct_push |-> !line_free[direct_cmd.line]);

  direct_line_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    direct_push |-> !direct_queued_q[direct_cmd.line]);

  out_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_push |-> out_in_ready);

  bypass_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(bypass_valid && o2_valid_q));

  /* verilator lint_on SYNCASYNCNET */

  // cover points
  c_db_full :
  cover property (@(posedge clk) disable iff (!rst_n) line_free == '0);
  c_db_alloc_refused_full :
  cover property (@(posedge clk) disable iff (!rst_n) (line_free == '0) && (alloc_req[0].valid || alloc_req[1].valid));
  c_db_merge :
  cover property (@(posedge clk) disable iff (!rst_n) merge_read);

  // forced writeback data merged under the bytes of a partial i/o write
  c_corner_io_partial_write_m :
  cover property (@(posedge clk) disable iff (!rst_n)
    merge_read && mhn_data_buffer.u_write.w1_op_q.under && io_q[w1_line]);

endmodule

bind mhn_data_buffer mhn_databuf_chk u_databuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_req(alloc_req),
    .alloc_ready(alloc_ready),
    .alloc_line(alloc_line),
    .fill_alloc_take(fill_alloc_take),
    .fill_alloc_line(fill_alloc_line),
    .release_req(release_req),
    .line_free(line_free),
    .io_q(u_lines.io_q),
    .free_count_q(u_lines.free_count_q),
    .dat_in_ready(dat_in_ready),
    .mem_db_fill_valid(mem_db_fill_valid),
    .mem_db_fill(mem_db_fill),
    .db_mem_fill_ready(db_mem_fill_ready),
    .trk_db_datout_valid(trk_db_datout_valid),
    .trk_db_datout(trk_db_datout),
    .db_trk_datout_ready(db_trk_datout_ready),
    .dat_out_valid(dat_out_valid),
    .dat_out_ready(dat_out_ready),
    .dat_out_msg(dat_out_msg),
    .mem_db_rd(mem_db_rd),
    .db_mem_rd_ready(db_mem_rd_ready),
    .db_mem_rd_data(db_mem_rd_data),
    .alu_db_rd(alu_db_rd),
    .db_alu_rd_ready(db_alu_rd_ready),
    .db_alu_rd_data(db_alu_rd_data),
    .io_db_rd(io_db_rd),
    .db_io_rd_ready(db_io_rd_ready),
    .db_io_rd_data(db_io_rd_data),
    .alu_db_wr(alu_db_wr),
    .db_alu_wr_ready(db_alu_wr_ready),
    .io_db_wr(io_db_wr),
    .db_io_wr_ready(db_io_wr_ready),
    .merge_read(merge_read),
    .client_read(client_read),
    .ram_write(ram_write),
    .ram_write_line(ram_write_line),
    .w1_valid(w1_valid),
    .w1_line(w1_line),
    .w2_valid(w2_valid),
    .w2_line(w2_line),
    .ram_read_line(ram_read_line),
    .direct_push(u_dat_out.direct_push),
    .direct_cmd(u_dat_out.direct_cmd),
    .direct_in_ready(u_dat_out.direct_in_ready),
    .direct_pop(u_dat_out.direct_pop),
    .direct_head(u_dat_out.direct_head),
    .out_push(u_dat_out.out_push),
    .out_in_ready(u_dat_out.out_in_ready),
    .bypass_valid(u_dat_out.bypass_valid),
    .o2_valid_q(u_dat_out.o2_valid_q)
);

`endif
