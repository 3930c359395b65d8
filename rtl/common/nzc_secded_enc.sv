module nzc_secded_enc
  import nzc_secded_pkg::*;
(
    input  logic [NZC_SECDED_DATA_W-1:0] enc_data,
    output logic [NZC_SECDED_CODE_W-1:0] enc_code
);

  assign enc_code = {nzc_secded_check(enc_data), enc_data};

endmodule
