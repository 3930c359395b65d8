module nzc_secded_dec
  import nzc_secded_pkg::*;
(
    input  logic [ NZC_SECDED_CODE_W-1:0] dec_code,
    output logic [ NZC_SECDED_DATA_W-1:0] dec_data,
    output logic                          dec_sbe,
    output logic                          dec_dbe,
    output logic [NZC_SECDED_CHECK_W-1:0] dec_syndrome
);

  localparam nzc_secded_columns_t COLUMNS = nzc_secded_columns();

  logic [NZC_SECDED_DATA_W-1:0] code_data;
  logic [NZC_SECDED_CHECK_W-1:0] code_check;
  logic [NZC_SECDED_CHECK_W-1:0] syndrome;
  logic [NZC_SECDED_DATA_W-1:0] data_flip;
  logic check_error;

  assign code_data  = dec_code[NZC_SECDED_DATA_W-1:0];
  assign code_check = dec_code[NZC_SECDED_CODE_W-1:NZC_SECDED_DATA_W];
  assign syndrome   = nzc_secded_check(code_data) ^ code_check;

  // data bit in error
  for (genvar bit_index = 0; bit_index < NZC_SECDED_DATA_W; bit_index++) begin : g_flip
    assign data_flip[bit_index] = syndrome == COLUMNS[bit_index];
  end

  // check bit in error
  assign check_error = $countones(syndrome) == 1;

  assign dec_data = code_data ^ data_flip;
  assign dec_sbe = |data_flip || check_error;
  assign dec_dbe = syndrome != '0 && !dec_sbe;
  assign dec_syndrome = syndrome;

endmodule
