module nzc_frame_estimate (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        close_step,
    input  logic        sync_force_init,
    input  logic [ 2:0] cfg_est_shift,
    input  logic        load_valid,
    input  logic        load_dbe,
    input  logic [23:0] load_a_est,
    input  logic [31:0] load_p_est,
    input  logic        load_est_valid,
    input  logic        update,
    input  logic        radial_valid,
    input  logic [16:0] radial_value,
    input  logic        power_valid,
    input  logic [23:0] power_value,
    output logic [23:0] a_est_q,
    output logic [31:0] p_est_q,
    output logic        est_valid_q
);

  logic [31:0] sum_a_q;
  logic [31:0] sum_p_q;
  logic [2:0] est_shift_q;
  logic signed [33:0] a_diff;
  logic signed [33:0] p_diff;
  logic [23:0] a_next;
  logic [31:0] p_next;

  // the shift is used after the next job's configuration has landed, so it is kept per job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_shift_q <= '0;
    end else if (close_step) begin
      est_shift_q <= cfg_est_shift;
    end
  end

  always_comb begin
    a_diff = $signed({2'b0, sum_a_q}) - $signed({10'd0, a_est_q});
    p_diff = $signed({2'b0, sum_p_q}) - $signed({2'd0, p_est_q});
    a_next = 24'($signed({10'd0, a_est_q}) + (a_diff >>> est_shift_q));
    p_next = 32'($signed({2'd0, p_est_q}) + (p_diff >>> est_shift_q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_est_q <= '0;
      p_est_q <= '0;
      est_valid_q <= 1'b0;
      sum_a_q <= '0;
      sum_p_q <= '0;
    end else begin
      if (load_valid) begin
        a_est_q <= load_dbe ? '0 : load_a_est;
        p_est_q <= load_dbe ? '0 : load_p_est;
        est_valid_q <= load_dbe ? 1'b0 : load_est_valid;
      end else if (close_step && sync_force_init) begin
        a_est_q <= '0;
        p_est_q <= '0;
        est_valid_q <= 1'b0;
      end else if (update) begin
        if (!est_valid_q) begin
          a_est_q <= sum_a_q[23:0];
          p_est_q <= sum_p_q;
          est_valid_q <= 1'b1;
        end else begin
          a_est_q <= a_next;
          p_est_q <= p_next;
        end
      end
      if (close_step) begin
        sum_a_q <= '0;
        sum_p_q <= '0;
      end else begin
        if (radial_valid) begin
          sum_a_q <= sum_a_q + 32'(radial_value);
        end
        if (power_valid) begin
          sum_p_q <= sum_p_q + 32'(power_value);
        end
      end
    end
  end

endmodule
