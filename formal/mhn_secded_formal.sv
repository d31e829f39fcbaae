module mhn_secded_formal
  import mhn_secded_pkg::*;
#(
    parameter  int unsigned DATA_W = 48,
    localparam int unsigned CODE_W = DATA_W + SECDED_CHECK_W
) (
    input logic [DATA_W-1:0] data,
    input logic [CODE_W-1:0] error
);

  logic [SECDED_CHECK_W-1:0] check;
  logic [CODE_W-1:0] received;
  logic [CODE_W-1:0] error_rest;
  logic [DATA_W-1:0] data_corrected;
  logic [SECDED_CHECK_W-1:0] syndrome;
  logic corrected;
  logic uncorrected;

  mhn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data),
      .check(check)
  );

  assign received = {check, data} ^ error;

  mhn_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data          (received[DATA_W-1:0]),
      .check         (received[CODE_W-1:DATA_W]),
      .data_corrected(data_corrected),
      .syndrome      (syndrome),
      .corrected     (corrected),
      .uncorrected   (uncorrected)
  );

  // at most two flipped bits anywhere in the codeword
  assign error_rest = error & (error - 1'b1);

  always_comb begin
    assume ((error_rest & (error_rest - 1'b1)) == '0);
  end

  // clean word passes, single error corrected, double error flagged
  always_comb begin
    if (error == '0) begin
      assert (syndrome == '0);
      assert (!corrected && !uncorrected);
      assert (data_corrected == data);
    end
    if (error != '0 && error_rest == '0) begin
      assert (corrected && !uncorrected);
      assert (data_corrected == data);
    end
    if (error_rest != '0) begin
      assert (uncorrected && !corrected);
    end
  end

endmodule
