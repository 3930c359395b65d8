module tb_fifo;

  localparam int unsigned LANES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic clk;
  // the lanes sample the reset at the falling edge to check ready and valid in reset
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET
  int unsigned push_percent;
  int unsigned pop_percent;
  logic measure;
  int lane_errors[LANES];
  int lane_full[LANES];
  int lane_empty[LANES];
  int lane_measured_cycles[LANES];
  int lane_measured_pops[LANES];
  int lane_pops[LANES];
  string run_name = "fifo";
  int unsigned phase_cycles = 2000;

  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  // two flop sizes and two ram sizes, one of each with a depth that is not a power of two
  tb_fifo_lane #(
    .WIDTH(32),
    .DEPTH(4)
  ) u_flop (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_percent   (push_percent),
    .pop_percent    (pop_percent),
    .measure        (measure),
    .errors         (lane_errors[0]),
    .full_cycles    (lane_full[0]),
    .empty_cycles   (lane_empty[0]),
    .measured_cycles(lane_measured_cycles[0]),
    .measured_pops  (lane_measured_pops[0]),
    .pops           (lane_pops[0])
  );

  tb_fifo_lane #(
    .WIDTH(8),
    .DEPTH(5)
  ) u_flop_odd (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_percent   (push_percent),
    .pop_percent    (pop_percent),
    .measure        (measure),
    .errors         (lane_errors[1]),
    .full_cycles    (lane_full[1]),
    .empty_cycles   (lane_empty[1]),
    .measured_cycles(lane_measured_cycles[1]),
    .measured_pops  (lane_measured_pops[1]),
    .pops           (lane_pops[1])
  );

  tb_fifo_lane #(
    .WIDTH(72),
    .DEPTH(256)
  ) u_ram (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_percent   (push_percent),
    .pop_percent    (pop_percent),
    .measure        (measure),
    .errors         (lane_errors[2]),
    .full_cycles    (lane_full[2]),
    .empty_cycles   (lane_empty[2]),
    .measured_cycles(lane_measured_cycles[2]),
    .measured_pops  (lane_measured_pops[2]),
    .pops           (lane_pops[2])
  );

  tb_fifo_lane #(
    .WIDTH(64),
    .DEPTH(100)
  ) u_ram_odd (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_percent   (push_percent),
    .pop_percent    (pop_percent),
    .measure        (measure),
    .errors         (lane_errors[3]),
    .full_cycles    (lane_full[3]),
    .empty_cycles   (lane_empty[3]),
    .measured_cycles(lane_measured_cycles[3]),
    .measured_pops  (lane_measured_pops[3]),
    .pops           (lane_pops[3])
  );

  task automatic phase(input int unsigned push, input int unsigned pop, input int unsigned cycles);
    @(posedge clk);
    push_percent = push;
    pop_percent  = pop;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int failures;
    void'($value$plusargs("run=%s", run_name));
    void'($value$plusargs("phase_cycles=%d", phase_cycles));
    push_percent = 50;
    pop_percent = 50;
    measure = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(posedge clk) rst_n <= 1'b1;

    // random, fill to full, stream, drain to empty
    phase(50, 50, phase_cycles);
    phase(90, 10, phase_cycles);
    phase(100, 100, 8);
    measure = 1'b1;
    phase(100, 100, phase_cycles);
    measure = 1'b0;
    phase(10, 90, phase_cycles);

    // reset in mid-traffic, then a push in the first cycle after it
    phase(70, 40, phase_cycles / 4);
    @(posedge clk) rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    @(posedge clk) rst_n <= 1'b1;
    phase(100, 30, phase_cycles / 4);
    phase(40, 60, phase_cycles);
    phase(0, 100, 600);

    failures = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      $display(
          "lane %0d: %0d pops, %0d full and %0d empty cycles, %0d pops in %0d streaming cycles",
          lane, lane_pops[lane], lane_full[lane], lane_empty[lane], lane_measured_pops[lane],
          lane_measured_cycles[lane]);
      failures += lane_errors[lane];
      if (lane_full[lane] == 0 || lane_empty[lane] == 0) begin
        $display("error: lane %0d never reached full and empty", lane);
        failures++;
      end
      if (lane_measured_pops[lane] < lane_measured_cycles[lane]) begin
        $display("error: lane %0d lost throughput while streaming", lane);
        failures++;
      end
    end
    if (failures == 0) begin
      $display("NZC_RESULT PASS %s", run_name);
    end else begin
      $display("NZC_RESULT FAIL %s %0d errors", run_name, failures);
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
