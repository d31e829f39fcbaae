module mhn_secded_dec
  import mhn_secded_pkg::*;
#(
    parameter int unsigned DATA_W = 48
) (
    input  logic [        DATA_W-1:0] data,
    input  logic [SECDED_CHECK_W-1:0] check,
    output logic [        DATA_W-1:0] data_corrected,
    output logic [SECDED_CHECK_W-1:0] syndrome,
    output logic                      corrected,
    output logic                      uncorrected
);

  logic [SECDED_CHECK_W-1:0] check_computed;
  logic [DATA_W-1:0] flip;
  logic syndrome_odd;
  logic check_bit_error;

  mhn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data),
      .check(check_computed)
  );

  assign syndrome = check_computed ^ check;
  assign syndrome_odd = ^syndrome;
  assign check_bit_error = ($countones(syndrome) == 1);

  for (genvar index = 0; index < DATA_W; index++) begin : g_flip
    assign flip[index] = (syndrome == secded_column(index));
  end

  // an odd syndrome that names no bit comes from three or more flips
  assign data_corrected = data ^ flip;
  assign corrected = syndrome_odd && ((flip != '0) || check_bit_error);
  assign uncorrected = (syndrome != '0) && !corrected;

endmodule
