module mhn_atomic_alu
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // requests
    input logic trk_alu_req_valid,
    input alu_req_t trk_alu_req,
    output logic alu_trk_req_ready,
    output alu_done_t alu_trk_done,

    // data buffer
    output db_read_req_t alu_db_rd,
    input logic db_alu_rd_ready,
    input db_read_data_t db_alu_rd_data,
    output db_write_t alu_db_wr,
    input logic db_alu_wr_ready
);

  assign alu_trk_req_ready = '0;
  assign alu_trk_done = '0;
  assign alu_db_rd = '0;
  assign alu_db_wr = '0;

endmodule
