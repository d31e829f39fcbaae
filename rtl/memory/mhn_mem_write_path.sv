module mhn_mem_write_path
  import mhn_pkg::*;
  import mhn_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // write picked for its data read
    input  logic                 pick_valid,
    input  logic [ MEM_ID_W-1:0] pick_id,
    input  logic [DB_LINE_W-1:0] pick_db_line,
    output logic                 pick_accept,

    // data buffer read
    output db_read_req_t  mem_db_rd,
    input  logic          db_mem_rd_ready,
    // a line flagged with an error is never handed for writing
    /* verilator lint_off UNUSEDSIGNAL */
    input  db_read_data_t db_mem_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // id of the returning data and what it remembers
    output logic        [   MEM_ID_W-1:0] return_id,
    input  logic        [LINE_ADDR_W-1:0] return_line,
    input  logic        [      TXN_W-1:0] return_hid,
    input  logic        [  DB_LINE_W-1:0] return_db_line,
    input  logic                          return_partial,
    input  logic                          return_release,
    input  trace_note_t                   return_note,

    // hand-off
    output hid_event_t  mem_wr_handed,
    output db_release_t mem_db_release,

    // aw and w
    output logic                         aw_valid,
    input  logic                         aw_ready,
    output logic       [   MEM_ID_W-1:0] aw_id,
    output logic       [LINE_ADDR_W-1:0] aw_line,
    output logic                         w_valid,
    input  logic                         w_ready,
    output logic       [     DATA_W-1:0] w_data,
    output logic       [     MASK_W-1:0] w_strb,
    output trace_tap_t                   tap_aw
);

  localparam int unsigned TAG_COUNT_W = $clog2(WRITE_DATA_DEPTH + 1);

  logic read_valid_q;
  logic [DB_LINE_W-1:0] read_line_q;
  logic [MEM_ID_W-1:0] read_id_q;
  logic read_fire;
  logic [WRITE_DATA_COUNT_W+1:0] data_claimed;

  // the tag queue never overflows because reads are issued against data room
  /* verilator lint_off UNUSEDSIGNAL */
  logic tag_in_ready;
  logic tag_out_valid;
  logic data_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAG_COUNT_W-1:0] tag_count;

  logic [MASK_W-1:0] return_strb;
  write_data_t return_entry;
  logic data_valid;
  write_data_t data_head;
  logic [WRITE_DATA_COUNT_W-1:0] data_count;
  logic aw_sent_q;
  logic w_sent_q;
  logic aw_fire;
  logic w_fire;
  logic data_pop;

  hid_event_t handed_q;
  db_release_t release_q;
  trace_tap_t tap_aw_q;

  // buffer read, one request held until the buffer takes it
  assign data_claimed = (WRITE_DATA_COUNT_W + 2)'(data_count) + (WRITE_DATA_COUNT_W + 2)'(tag_count) +
      (WRITE_DATA_COUNT_W + 2)'(read_valid_q);
  assign read_fire = read_valid_q && db_mem_rd_ready;
  assign pick_accept = pick_valid && (!read_valid_q || db_mem_rd_ready) &&
      (data_claimed < (WRITE_DATA_COUNT_W + 2)'(WRITE_DATA_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (pick_accept) begin
      read_valid_q <= 1'b1;
    end else if (read_fire) begin
      read_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_accept) begin
      read_line_q <= pick_db_line;
      read_id_q   <= pick_id;
    end
  end

  assign mem_db_rd.valid = read_valid_q;
  assign mem_db_rd.line  = read_line_q;

  // ids of reads the buffer has taken, in order
  mhn_fifo #(
      .WIDTH(MEM_ID_W),
      .DEPTH(WRITE_DATA_DEPTH)
  ) u_tag_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_fire),
      .in_ready (tag_in_ready),
      .in_data  (read_id_q),
      .out_valid(tag_out_valid),
      .out_ready(db_mem_rd_data.valid),
      .out_data (return_id),
      .count    (tag_count)
  );

  // returned data and its write
  assign return_strb = return_partial ? db_mem_rd_data.mask : '1;

  always_comb begin
    return_entry.id = return_id;
    return_entry.line_addr = return_line;
    return_entry.hid = return_hid;
    return_entry.note = return_note;
    return_entry.data = db_mem_rd_data.data;
    return_entry.strb = return_strb;
    return_entry.hash = line_hash(strobe_data(db_mem_rd_data.data, return_strb));
  end

  mhn_fifo #(
      .WIDTH($bits(write_data_t)),
      .DEPTH(WRITE_DATA_DEPTH)
  ) u_data_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (db_mem_rd_data.valid),
      .in_ready (data_in_ready),
      .in_data  (return_entry),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      .count    (data_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_q  <= '0;
      release_q <= '0;
    end else begin
      handed_q.valid  <= db_mem_rd_data.valid;
      handed_q.hid    <= return_hid;
      release_q.valid <= db_mem_rd_data.valid && return_release;
      release_q.line  <= return_db_line;
    end
  end

  assign mem_wr_handed = handed_q;
  assign mem_db_release = release_q;

  // aw and w move independently from the queue head
  assign aw_valid = data_valid && !aw_sent_q;
  assign w_valid = data_valid && !w_sent_q;
  assign aw_fire = aw_valid && aw_ready;
  assign w_fire = w_valid && w_ready;
  assign data_pop = data_valid && (aw_sent_q || aw_fire) && (w_sent_q || w_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else if (data_pop) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_sent_q <= 1'b1;
      end
      if (w_fire) begin
        w_sent_q <= 1'b1;
      end
    end
  end

  assign aw_id   = data_head.id;
  assign aw_line = data_head.line_addr;
  assign w_data  = data_head.data;
  assign w_strb  = data_head.strb;

  // aw tap, one cycle after the handshake, hashing the written bytes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_aw_q <= '0;
    end else begin
      tap_aw_q.valid <= aw_fire;
      if (aw_fire) begin
        tap_aw_q.line_addr <= data_head.line_addr;
        tap_aw_q.msg_type <= TRACE_TYPE_MEM_AW;
        tap_aw_q.point <= POINT_MEMORY;
        tap_aw_q.src <= AGENT_HOME;
        tap_aw_q.dst <= AGENT_MEMORY;
        tap_aw_q.txn_id <= data_head.hid;
        tap_aw_q.partition <= data_head.note.partition;
        tap_aw_q.error <= 1'b0;
        tap_aw_q.state_before <= data_head.note.state_before;
        tap_aw_q.state_after <= data_head.note.state_after;
        tap_aw_q.hash <= data_head.hash;
        tap_aw_q.targets <= '0;
        tap_aw_q.hid <= '0;
      end
    end
  end

  assign tap_aw = tap_aw_q;

endmodule
