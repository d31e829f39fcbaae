package mhn_secded_pkg;

  localparam int unsigned SECDED_CHECK_W = 7;
  localparam int unsigned SECDED_MAX_DATA_W = 57;

  // Hsiao code: data bit j gets the j-th odd-weight column of at least three
  // ones, weight 3 before weight 5 before weight 7, and in numeric order
  // within a weight. check bit i is the unit column 1 << i.
  function automatic logic [SECDED_CHECK_W-1:0] secded_column(input int unsigned index);
    int unsigned seen;
    seen = 0;
    for (int unsigned weight = 3; weight <= SECDED_CHECK_W; weight += 2) begin
      for (int unsigned value = 0; value < (1 << SECDED_CHECK_W); value++) begin
        if ($countones(value) == weight) begin
          if (seen == index) begin
            return SECDED_CHECK_W'(value);
          end
          seen++;
        end
      end
    end
    return '0;
  endfunction

endpackage
