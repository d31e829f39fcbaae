module mhn_secded_enc
  import mhn_secded_pkg::*;
#(
    parameter int unsigned DATA_W = 48
) (
    input  logic [        DATA_W-1:0] data,
    output logic [SECDED_CHECK_W-1:0] check
);

  if (DATA_W > SECDED_MAX_DATA_W) begin : g_too_wide
    $error("mhn_secded_enc: seven check bits cover at most 57 data bits");
  end

  function automatic logic [SECDED_CHECK_W-1:0][DATA_W-1:0] row_masks();
    logic [SECDED_CHECK_W-1:0][DATA_W-1:0] masks;
    logic [SECDED_CHECK_W-1:0] column;
    masks = '0;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      column = secded_column(index);
      for (int unsigned check_bit = 0; check_bit < SECDED_CHECK_W; check_bit++) begin
        masks[check_bit][index] = column[check_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [SECDED_CHECK_W-1:0][DATA_W-1:0] ROW_MASKS = row_masks();

  for (genvar check_bit = 0; check_bit < SECDED_CHECK_W; check_bit++) begin : g_check
    assign check[check_bit] = ^(data & ROW_MASKS[check_bit]);
  end

endmodule
