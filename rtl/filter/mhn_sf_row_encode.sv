module mhn_sf_row_encode
  import mhn_pkg::*;
  import mhn_sf_pkg::*;
(
    input  sf_plain_row_t plain,
    output sf_row_t       row
);

  assign row.plru = plain.plru;

  for (genvar way = 0; way < SF_WAYS; way++) begin : g_way
    logic [SF_ECC_W-1:0] check;

    mhn_secded_enc #(
        .DATA_W(SF_ENTRY_W)
    ) u_enc (
        .data (plain.entries[way]),
        .check(check)
    );

    assign row.ways[way] = {check, plain.entries[way]};
  end

endmodule
