module mhn_db_read
  import mhn_pkg::*;
  import mhn_db_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // clients
    input logic dat_out_read_request,
    input logic [DB_LINE_W-1:0] dat_out_read_line,
    output logic dat_out_read_grant,
    input db_read_req_t mem_db_rd,
    output logic db_mem_rd_ready,
    input db_read_req_t alu_db_rd,
    output logic db_alu_rd_ready,
    input db_read_req_t io_db_rd,
    output logic db_io_rd_ready,

    // write pipeline
    input logic merge_read,
    input logic [DB_LINE_W-1:0] merge_read_line,
    input logic w1_valid,
    input logic [DB_LINE_W-1:0] w1_line,
    input logic w2_valid,
    input logic [DB_LINE_W-1:0] w2_line,
    input logic [DATA_W-1:0] w2_data,
    input logic [MASK_W-1:0] w2_data_bytes,
    input logic ram_write,
    input logic [DB_LINE_W-1:0] ram_write_line,

    // line state of the line read
    input logic [MASK_W-1:0] read_line_mask,
    input logic read_line_error,

    // read data of every reader
    output logic client_read,
    output logic [DB_LINE_W-1:0] ram_read_line,
    output logic [DATA_W-1:0] ram_read_data,
    output logic [READ_CLIENTS-1:0] read_return,
    output logic [MASK_W-1:0] read_mask,
    output logic read_error
);

  localparam int unsigned CLIENT_INDEX_W = $clog2(READ_CLIENTS);

  logic [READ_CLIENTS-1:0] client_valid;
  logic [READ_CLIENTS-1:0][DB_LINE_W-1:0] client_line;
  logic [READ_CLIENTS-1:0] client_request;
  logic [READ_CLIENTS-1:0] client_grant;
  logic [CLIENT_INDEX_W-1:0] client_grant_index;
  logic client_grant_valid;
  logic ram_read;
  logic [READ_CLIENTS-1:0] read_return_q;
  logic [MASK_W-1:0] read_mask_q;
  logic read_error_q;
  logic [DATA_W-1:0] ram_write_data;

  // the merge read first, then the clients in turn, and a client read of a
  // line that w1 or w2 is about to write waits for it
  always_comb begin
    client_valid[READ_DAT_OUT] = dat_out_read_request;
    client_line[READ_DAT_OUT] = dat_out_read_line;
    client_valid[READ_MEMORY] = mem_db_rd.valid;
    client_line[READ_MEMORY] = mem_db_rd.line;
    client_valid[READ_ALU] = alu_db_rd.valid;
    client_line[READ_ALU] = alu_db_rd.line;
    client_valid[READ_IO] = io_db_rd.valid;
    client_line[READ_IO] = io_db_rd.line;
    for (int client = 0; client < READ_CLIENTS; client++) begin
      client_request[client] = client_valid[client] && !merge_read &&
          !(w1_valid && (w1_line == client_line[client])) &&
          !(w2_valid && (w2_line == client_line[client]));
    end
  end

  mhn_rr_arbiter #(
      .N(READ_CLIENTS)
  ) u_read_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (client_request),
      .advance    (client_read),
      .grant      (client_grant),
      .grant_index(client_grant_index),
      .grant_valid(client_grant_valid)
  );

  assign client_read = client_grant_valid;
  assign ram_read = merge_read || client_read;
  assign ram_read_line = merge_read ? merge_read_line : client_line[client_grant_index];
  assign dat_out_read_grant = client_grant[READ_DAT_OUT];
  assign db_mem_rd_ready = client_grant[READ_MEMORY];
  assign db_alu_rd_ready = client_grant[READ_ALU];
  assign db_io_rd_ready = client_grant[READ_IO];

  // w2 bytes over the word of its merge read
  assign ram_write_data = byte_select(w2_data_bytes, w2_data, ram_read_data);

  mhn_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DB_LINES)
  ) u_ram (
      .clk         (clk),
      .read_enable (ram_read),
      .read_addr   (ram_read_line),
      .read_data   (ram_read_data),
      .write_enable(ram_write),
      .write_addr  (ram_write_line),
      .write_data  (ram_write_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_return_q <= '0;
    end else begin
      read_return_q <= client_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (client_read) begin
      read_mask_q  <= read_line_mask;
      read_error_q <= read_line_error;
    end
  end

  assign read_return = read_return_q;
  assign read_mask   = read_mask_q;
  assign read_error  = read_error_q;

endmodule
