module nzc_tb_load_cover
  import nzc_pkg::*;
  import nzc_tb_pkg::*;
#(
    parameter int unsigned NUM = NZC_MAX_CARRIERS
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [NUM-1:0]                 buf_sched_ready,
    input logic [NUM-1:0][NZC_AGE_W-1:0]  buf_sched_age
);

  logic [NUM-1:0] ready_q;
  logic [NUM-1:0] rising;
  logic same_cycle;
  logic same_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= '0;
    else ready_q <= buf_sched_ready;
  end

  assign rising = buf_sched_ready & ~ready_q;

  // the data age is the timestamp of the job's last threshold sample, so equal ages of two jobs
  // offered in the same cycle mean both buffers reached their threshold in the same cycle
  always_comb begin
    same_age = 1'b0;
    for (int a = 0; a < int'(NUM); a++) begin
      for (int b = a + 1; b < int'(NUM); b++) begin
        if (rising[a] && rising[b] && buf_sched_age[a] == buf_sched_age[b]) same_age = 1'b1;
      end
    end
  end

  assign same_cycle = $countones(rising) >= 2;

  cover_ready_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) same_cycle);

  cover_threshold_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) same_age);

  // counted here as well, because the run's verdict needs the count in the log
  always @(posedge clk) begin
    if (rst_n === 1'b1 && same_cycle) nzc_tb_report::count("ready_same_cycle");
    if (rst_n === 1'b1 && same_age) begin
      nzc_tb_report::count("threshold_same_cycle");
      nzc_tb_report::note($sformatf("cover: threshold reached in the same cycle by carriers %b", rising));
    end
  end

endmodule
