`ifndef SYNTHESIS

module mhn_sf_secded_chk
  import mhn_pkg::*;
  import mhn_secded_pkg::*;
  import mhn_sf_pkg::*;
(
    input logic clk,
    input logic rst_n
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

  // every decoder of S1 is checked against its received codeword. a word one
  // flip from a codeword must come out as that codeword, and a word two
  // flips from one has an even nonzero syndrome and must be flagged.
  for (genvar way = 0; way < SF_WAYS; way++) begin : g_way
    logic [SF_ENTRY_W-1:0] data;
    logic [SECDED_CHECK_W-1:0] check;
    logic [SF_ENTRY_W-1:0] data_corrected;
    logic [SECDED_CHECK_W-1:0] syndrome;
    logic corrected;
    logic uncorrected;
    logic [SECDED_CHECK_W-1:0] check_corrected;
    logic [SF_CODE_W-1:0] distance;
    logic [SF_ENTRY_W-1:0] column_hit;

    assign data = u_row_decode.g_way[way].u_dec.data;
    assign check = u_row_decode.g_way[way].u_dec.check;
    assign data_corrected = u_row_decode.g_way[way].u_dec.data_corrected;
    assign syndrome = u_row_decode.g_way[way].u_dec.syndrome;
    assign corrected = u_row_decode.g_way[way].u_dec.corrected;
    assign uncorrected = u_row_decode.g_way[way].u_dec.uncorrected;

    mhn_secded_enc #(
        .DATA_W(SF_ENTRY_W)
    ) u_enc (
        .data (data_corrected),
        .check(check_corrected)
    );

    assign distance = {check_corrected, data_corrected} ^ {check, data};

    for (genvar index = 0; index < SF_ENTRY_W; index++) begin : g_column
      assign column_hit[index] = (syndrome == secded_column(index));
    end

    a_secded_clean :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      syndrome == '0 |-> !corrected && !uncorrected && data_corrected == data);

    a_secded_corrected :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      corrected |-> !uncorrected && $onehot(
        distance
    ));

    a_secded_single :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) column_hit != '0 || $onehot(
        syndrome
    ) |-> corrected);

    a_secded_double :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      syndrome != '0 && !(^syndrome) |-> uncorrected);
  end

endmodule

bind mhn_sf_read mhn_sf_secded_chk u_sf_secded_chk (.*);

`endif
