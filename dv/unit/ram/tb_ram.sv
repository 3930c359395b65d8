module tb_ram;

  localparam int unsigned LANES = 6;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic [LANES-1:0] lane_done;
  int lane_errors[LANES];
  string run_name = "ram";

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // flops, the sample buffer, the context bank and a size that pads both ways
  tb_ram_1p_lane #(
    .DEPTH(64),
    .WIDTH(48)
  ) u_flop (
    .clk   (clk),
    .done  (lane_done[0]),
    .errors(lane_errors[0])
  );

  tb_ram_1p_lane #(
    .DEPTH(512),
    .WIDTH(256)
  ) u_sbuf (
    .clk   (clk),
    .done  (lane_done[1]),
    .errors(lane_errors[1])
  );

  tb_ram_1p_lane #(
    .DEPTH(1024),
    .WIDTH(72)
  ) u_ctx (
    .clk   (clk),
    .done  (lane_done[2]),
    .errors(lane_errors[2])
  );

  tb_ram_1p_lane #(
    .DEPTH(300),
    .WIDTH(100)
  ) u_odd (
    .clk   (clk),
    .done  (lane_done[3]),
    .errors(lane_errors[3])
  );

  tb_ram_2p_lane #(
    .DEPTH(32),
    .WIDTH(64)
  ) u_2p_flop (
    .clk   (clk),
    .done  (lane_done[4]),
    .errors(lane_errors[4])
  );

  tb_ram_2p_lane #(
    .DEPTH(256),
    .WIDTH(72)
  ) u_2p_macro (
    .clk   (clk),
    .done  (lane_done[5]),
    .errors(lane_errors[5])
  );

  // bits flipped in the macro models show on the next read
  task automatic flip_tests();
    logic [255:0] sbuf_word;
    logic [ 71:0] ctx_word;
    logic [ 99:0] odd_word;

    sbuf_word = {8{$urandom()}};
    u_sbuf.write_word(300, sbuf_word);
    u_sbuf.idle();
    u_sbuf.u_dut.g_macro.g_row[1].g_col[0].g_tile.u_macro.mem[44][200] =
        ~u_sbuf.u_dut.g_macro.g_row[1].g_col[0].g_tile.u_macro.mem[44][200];
    sbuf_word[200] = ~sbuf_word[200];
    u_sbuf.expect_word(300, sbuf_word);
    u_sbuf.read_word(300);
    u_sbuf.idle();

    ctx_word = 72'({$urandom(), $urandom(), $urandom()});
    u_ctx.write_word(777, ctx_word);
    u_ctx.idle();
    u_ctx.u_dut.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[777][31] =
        ~u_ctx.u_dut.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[777][31];
    u_ctx.u_dut.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[777][5] =
        ~u_ctx.u_dut.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[777][5];
    ctx_word[70] = ~ctx_word[70];
    ctx_word[5] = ~ctx_word[5];
    u_ctx.expect_word(777, ctx_word);
    u_ctx.read_word(777);
    u_ctx.idle();

    odd_word = 100'({$urandom(), $urandom(), $urandom(), $urandom()});
    u_odd.write_word(299, odd_word);
    u_odd.idle();
    u_odd.u_dut.g_macro.g_row[1].g_col[0].g_tile.u_macro.mem[43][99] =
        ~u_odd.u_dut.g_macro.g_row[1].g_col[0].g_tile.u_macro.mem[43][99];
    odd_word[99] = ~odd_word[99];
    u_odd.expect_word(299, odd_word);
    u_odd.read_word(299);
    u_odd.idle();
  endtask

  initial begin
    int total;
    void'($value$plusargs("run=%s", run_name));
    wait (&lane_done);
    flip_tests();
    total = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total += lane_errors[lane];
    end
    $display("ram: %0d flop reads, %0d sbuf reads, %0d ctx reads checked", u_flop.reads_checked,
             u_sbuf.reads_checked, u_ctx.reads_checked);
    if (total == 0) begin
      $display("NZC_RESULT PASS %s", run_name);
    end else begin
      $display("NZC_RESULT FAIL %s %0d mismatches", run_name, total);
    end
    $finish;
  end

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("NZC_RESULT FAIL %s watchdog", run_name);
    $finish;
  end

endmodule
