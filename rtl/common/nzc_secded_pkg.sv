package nzc_secded_pkg;

  localparam int unsigned NZC_SECDED_DATA_W = 64;
  localparam int unsigned NZC_SECDED_CHECK_W = 8;
  localparam int unsigned NZC_SECDED_CODE_W = NZC_SECDED_DATA_W + NZC_SECDED_CHECK_W;

  typedef logic [NZC_SECDED_DATA_W-1:0][NZC_SECDED_CHECK_W-1:0] nzc_secded_columns_t;

  // hsiao columns: the 56 weight-3 bytes in ascending order, then 8'h1f
  // rotated left by 0 to 7, so every check bit covers 26 data bits
  function automatic nzc_secded_columns_t nzc_secded_columns();
    nzc_secded_columns_t columns;
    int unsigned index;
    logic [NZC_SECDED_CHECK_W-1:0] value;
    index = 0;
    for (int unsigned candidate = 0; candidate < 256; candidate++) begin
      value = NZC_SECDED_CHECK_W'(candidate);
      if ($countones(value) == 3) begin
        columns[index] = value;
        index++;
      end
    end
    value = 8'h1f;
    for (int unsigned rotation = 0; rotation < 8; rotation++) begin
      columns[index] = value;
      value = {value[NZC_SECDED_CHECK_W-2:0], value[NZC_SECDED_CHECK_W-1]};
      index++;
    end
    return columns;
  endfunction

  function automatic logic [NZC_SECDED_CHECK_W-1:0] nzc_secded_check(
      input logic [NZC_SECDED_DATA_W-1:0] data);
    nzc_secded_columns_t columns;
    logic [NZC_SECDED_CHECK_W-1:0] check;
    columns = nzc_secded_columns();
    check   = '0;
    for (int unsigned bit_index = 0; bit_index < NZC_SECDED_DATA_W; bit_index++) begin
      check ^= data[bit_index] ? columns[bit_index] : '0;
    end
    return check;
  endfunction

endpackage
