package thr_ecc_pkg;

  parameter int unsigned MAX_COLUMN_BITS = 64 * 8;

  // hsiao columns of a secded code, weight 3 first, then 5 and 7
  function automatic logic [MAX_COLUMN_BITS-1:0] secded_columns(input int unsigned data_w,
                                                                 input int unsigned check_w);
    logic [MAX_COLUMN_BITS-1:0] columns;
    int unsigned found;
    columns = '0;
    found   = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if (unsigned'($countones(value)) == weight && found < data_w) begin
          for (int unsigned bit_index = 0; bit_index < check_w; bit_index++) begin
            columns[found*check_w+bit_index] = value[bit_index];
          end
          found++;
        end
      end
    end
    return columns;
  endfunction

endpackage
