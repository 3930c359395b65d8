module tb_secded;

  import "DPI-C" function byte unsigned nzc_hsiao_check(longint unsigned data);
  import "DPI-C" function byte unsigned nzc_hsiao_syndrome(int index);

  localparam int unsigned CODE_W = 72;
  localparam int unsigned RANDOM_WORDS = 64;

  logic [63:0] enc_data;
  logic [71:0] enc_code;
  logic [71:0] dec_code;
  logic [63:0] dec_data;
  logic dec_sbe;
  logic dec_dbe;
  logic [7:0] dec_syndrome;

  string run_name = "secded";
  int errors;
  int checks;
  logic [63:0] words[$];

  nzc_secded_enc u_enc (
    .enc_data(enc_data),
    .enc_code(enc_code)
  );

  nzc_secded_dec u_dec (
    .dec_code    (dec_code),
    .dec_data    (dec_data),
    .dec_sbe     (dec_sbe),
    .dec_dbe     (dec_dbe),
    .dec_syndrome(dec_syndrome)
  );

  task automatic fail(input string what);
    if (errors < 10) begin
      $display("error: %s", what);
    end
    errors++;
  endtask

  task automatic check_word(input logic [63:0] data);
    logic [71:0] code;
    logic [ 7:0] expected_syndrome;

    // encoder against the reference
    enc_data = data;
    #1;
    code = {8'(nzc_hsiao_check(data)), data};
    checks++;
    if (enc_code !== code) begin
      fail($sformatf("encode %h gives %h, reference %h", data, enc_code, code));
    end

    // clean word
    dec_code = code;
    #1;
    checks++;
    if (dec_data !== data || dec_sbe !== 1'b0 || dec_dbe !== 1'b0 || dec_syndrome !== 8'h00) begin
      fail($sformatf("clean %h decodes to %h sbe %b dbe %b", code, dec_data, dec_sbe, dec_dbe));
    end

    // every single-bit error
    for (int first = 0; first < CODE_W; first++) begin
      dec_code = code ^ (72'd1 << first);
      expected_syndrome = 8'(nzc_hsiao_syndrome(first));
      #1;
      checks++;
      if (dec_data !== data || dec_sbe !== 1'b1 || dec_dbe !== 1'b0 ||
          dec_syndrome !== expected_syndrome) begin
        fail($sformatf(
             "single %0d on %h: data %h sbe %b dbe %b syndrome %h expected %h",
             first,
             data,
             dec_data,
             dec_sbe,
             dec_dbe,
             dec_syndrome,
             expected_syndrome
             ));
      end
    end

    // every double-bit error
    for (int first = 0; first < CODE_W; first++) begin
      for (int second = first + 1; second < CODE_W; second++) begin
        dec_code = code ^ (72'd1 << first) ^ (72'd1 << second);
        expected_syndrome = 8'(nzc_hsiao_syndrome(first)) ^ 8'(nzc_hsiao_syndrome(second));
        #1;
        checks++;
        if (dec_sbe !== 1'b0 || dec_dbe !== 1'b1 || dec_syndrome !== expected_syndrome) begin
          fail($sformatf(
               "double %0d %0d on %h: sbe %b dbe %b syndrome %h expected %h",
               first,
               second,
               data,
               dec_sbe,
               dec_dbe,
               dec_syndrome,
               expected_syndrome
               ));
        end
      end
    end
  endtask

  initial begin
    int seed;
    errors = 0;
    checks = 0;
    seed   = 1;
    void'($value$plusargs("run=%s", run_name));
    void'($value$plusargs("seed=%d", seed));
    words.push_back('0);
    words.push_back('1);
    for (int index = 0; index < RANDOM_WORDS; index++) begin
      words.push_back({$urandom(seed + 2 * index), $urandom(seed + 2 * index + 1)});
    end
    foreach (words[index]) begin
      check_word(words[index]);
    end
    $display("secded: %0d words, %0d checks", words.size(), checks);
    if (errors == 0) begin
      $display("NZC_RESULT PASS %s", run_name);
    end else begin
      $display("NZC_RESULT FAIL %s %0d mismatches", run_name, errors);
    end
    $finish;
  end

  // watchdog
  initial begin
    #10s;
    $display("NZC_RESULT FAIL %s watchdog", run_name);
    $finish;
  end

endmodule
