module mhn_sf_row_decode
  import mhn_pkg::*;
  import mhn_sf_pkg::*;
(
    input  sf_row_t        row,
    output sf_plain_row_t  plain,
    output sf_row_errors_t errors
);

  assign plain.plru = row.plru;

  for (genvar way = 0; way < SF_WAYS; way++) begin : g_way
    logic [SF_ENTRY_W-1:0] corrected_entry;

    mhn_secded_dec #(
        .DATA_W(SF_ENTRY_W)
    ) u_dec (
        .data          (row.ways[way][SF_ENTRY_W-1:0]),
        .check         (row.ways[way][SF_CODE_W-1:SF_ENTRY_W]),
        .data_corrected(corrected_entry),
        .syndrome      (errors.syndrome[way]),
        .corrected     (errors.corrected[way]),
        .uncorrected   (errors.uncorrected[way])
    );

    // an uncorrectable way is dropped by clearing its state alone, because
    // nothing reads the tag or presence of an invalid way
    always_comb begin
      plain.entries[way] = corrected_entry;
      if (errors.uncorrected[way]) begin
        plain.entries[way].state = DIR_I;
      end
    end
  end

endmodule
