module nzc_mf_m14_miter
  import nzc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic engine_mf_fetch_valid,
    input nzc_job_t engine_mf_fetch_job,
    input logic engine_mf_start,
    input logic buf_mf_rd_valid,
    input logic [NZC_BUF_DATA_W-1:0] buf_mf_rd_data,
    input logic ctx_mf_req_ready,
    input logic ctx_mf_rsp_valid,
    input nzc_ctx_rsp_t ctx_mf_rsp,
    input logic [11:0] timing_mf_index
);

  logic started_q = 1'b0;

  logic gold_engine_fetch_done;
  nzc_mod_e gold_timing_modulation;
  logic gold_timing_ctx_lost;
  logic gold_buf_rd_valid;
  nzc_buf_rd_t gold_buf_rd;
  logic gold_ctx_req_valid;
  nzc_ctx_req_t gold_ctx_req;
  nzc_cplx_t [3:0] gold_timing_window;
  logic [11:0] gold_timing_count;
  logic gold_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] gold_engine_saved_carrier;
  logic [NZC_SAT_W-1:0] gold_regs_sat;
  logic mutant_engine_fetch_done;
  nzc_mod_e mutant_timing_modulation;
  logic mutant_timing_ctx_lost;
  logic mutant_buf_rd_valid;
  nzc_buf_rd_t mutant_buf_rd;
  logic mutant_ctx_req_valid;
  nzc_ctx_req_t mutant_ctx_req;
  nzc_cplx_t [3:0] mutant_timing_window;
  logic [11:0] mutant_timing_count;
  logic mutant_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] mutant_engine_saved_carrier;
  logic [NZC_SAT_W-1:0] mutant_regs_sat;

  nzc_mf u_gold (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .engine_mf_fetch_valid  (engine_mf_fetch_valid),
      .engine_mf_fetch_job    (engine_mf_fetch_job),
      .engine_mf_start        (engine_mf_start),
      .buf_mf_rd_valid        (buf_mf_rd_valid),
      .buf_mf_rd_data         (buf_mf_rd_data),
      .ctx_mf_req_ready       (ctx_mf_req_ready),
      .ctx_mf_rsp_valid       (ctx_mf_rsp_valid),
      .ctx_mf_rsp             (ctx_mf_rsp),
      .timing_mf_index        (timing_mf_index),
      .mf_engine_fetch_done   (gold_engine_fetch_done),
      .mf_timing_modulation   (gold_timing_modulation),
      .mf_timing_ctx_lost     (gold_timing_ctx_lost),
      .mf_buf_rd_valid        (gold_buf_rd_valid),
      .mf_buf_rd              (gold_buf_rd),
      .mf_ctx_req_valid       (gold_ctx_req_valid),
      .mf_ctx_req             (gold_ctx_req),
      .mf_timing_window       (gold_timing_window),
      .mf_timing_count        (gold_timing_count),
      .mf_engine_saved_valid  (gold_engine_saved_valid),
      .mf_engine_saved_carrier(gold_engine_saved_carrier),
      .mf_regs_sat            (gold_regs_sat)
  );

  nzc_mf_mutant u_mutant (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .engine_mf_fetch_valid  (engine_mf_fetch_valid),
      .engine_mf_fetch_job    (engine_mf_fetch_job),
      .engine_mf_start        (engine_mf_start),
      .buf_mf_rd_valid        (buf_mf_rd_valid),
      .buf_mf_rd_data         (buf_mf_rd_data),
      .ctx_mf_req_ready       (ctx_mf_req_ready),
      .ctx_mf_rsp_valid       (ctx_mf_rsp_valid),
      .ctx_mf_rsp             (ctx_mf_rsp),
      .timing_mf_index        (timing_mf_index),
      .mf_engine_fetch_done   (mutant_engine_fetch_done),
      .mf_timing_modulation   (mutant_timing_modulation),
      .mf_timing_ctx_lost     (mutant_timing_ctx_lost),
      .mf_buf_rd_valid        (mutant_buf_rd_valid),
      .mf_buf_rd              (mutant_buf_rd),
      .mf_ctx_req_valid       (mutant_ctx_req_valid),
      .mf_ctx_req             (mutant_ctx_req),
      .mf_timing_window       (mutant_timing_window),
      .mf_timing_count        (mutant_timing_count),
      .mf_engine_saved_valid  (mutant_engine_saved_valid),
      .mf_engine_saved_carrier(mutant_engine_saved_carrier),
      .mf_regs_sat            (mutant_regs_sat)
  );

  // both copies start in reset, with the registers that reset does not set alike
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
      assume (u_gold.u_fir.tag_q == u_mutant.u_fir.tag_q);
      assume (u_gold.u_fir.line_q == u_mutant.u_fir.line_q);
      assume (u_gold.u_fir.pre_q == u_mutant.u_fir.pre_q);
      assume (u_gold.u_fir.prod_q == u_mutant.u_fir.prod_q);
      assume (u_gold.u_fir.sum1_q == u_mutant.u_fir.sum1_q);
      assume (u_gold.u_fir.sum2_q == u_mutant.u_fir.sum2_q);
      assume (u_gold.u_fir.sum3_q == u_mutant.u_fir.sum3_q);
      assume (u_gold.u_fir.sum4_q == u_mutant.u_fir.sum4_q);
      assume (u_gold.u_fir.sum5_q == u_mutant.u_fir.sum5_q);
      assume (u_gold.u_fir.fir_mf_sample == u_mutant.u_fir.fir_mf_sample);
      assume (u_gold.u_fir.fir_mf_sat == u_mutant.u_fir.fir_mf_sat);
      assume (u_gold.u_agc.m9_index_q == u_mutant.u_agc.m9_index_q);
      assume (u_gold.u_agc.m9_prod_q == u_mutant.u_agc.m9_prod_q);
      assume (u_gold.u_agc.m9_msat_q == u_mutant.u_agc.m9_msat_q);
      assume (u_gold.u_agc.q1_index_q == u_mutant.u_agc.q1_index_q);
      assume (u_gold.u_agc.q1_square_q == u_mutant.u_agc.q1_square_q);
      assume (u_gold.u_agc.q2_index_q == u_mutant.u_agc.q2_index_q);
      assume (u_gold.u_agc.q2_power0_q == u_mutant.u_agc.q2_power0_q);
      assume (u_gold.u_agc.q2_power1_q == u_mutant.u_agc.q2_power1_q);
      assume (u_gold.u_agc.q2_pair_q == u_mutant.u_agc.q2_pair_q);
      assume (u_gold.u_agc.block_acc_q == u_mutant.u_agc.block_acc_q);
      assume (u_gold.u_agc.q3_mean_q == u_mutant.u_agc.q3_mean_q);
      assume (u_gold.u_agc.q3_end_q == u_mutant.u_agc.q3_end_q);
      assume (u_gold.u_agc.q4_up_q == u_mutant.u_agc.q4_up_q);
      assume (u_gold.u_agc.q4_down_q == u_mutant.u_agc.q4_down_q);
      assume (u_gold.u_agc.q4_double_q == u_mutant.u_agc.q4_double_q);
      assume (u_gold.u_agc.q4_halve_q == u_mutant.u_agc.q4_halve_q);
      assume (u_gold.u_agc.q4_step_q == u_mutant.u_agc.q4_step_q);
      assume (u_gold.u_agc.q4_end_q == u_mutant.u_agc.q4_end_q);
      assume (u_gold.u_agc.agc_enable_q == u_mutant.u_agc.agc_enable_q);
      assume (u_gold.u_agc.agc_hold_q == u_mutant.u_agc.agc_hold_q);
      assume (u_gold.u_agc.agc_coarse_q == u_mutant.u_agc.agc_coarse_q);
      assume (u_gold.u_agc.agc_step_shift_q == u_mutant.u_agc.agc_step_shift_q);
      assume (u_gold.u_agc.agc_hi_q == u_mutant.u_agc.agc_hi_q);
      assume (u_gold.u_agc.agc_lo_q == u_mutant.u_agc.agc_lo_q);
      assume (u_gold.u_agc.agc_quarter_q == u_mutant.u_agc.agc_quarter_q);
      assume (u_gold.u_agc.agc_four_q == u_mutant.u_agc.agc_four_q);
    end
  end

  // products as free values: each copy's product holds outside run cycles, and two products are equal
  // when their operands were equal, which keeps the solver away from multiplier equivalence
  localparam int unsigned COEFS = 21;

  logic run_prev_q;
  logic [1:0][1:0][COEFS-1:0] fir_equal_prev_q;
  logic [1:0][1:0] agc_equal_prev_q;
  logic [1:0][1:0] square_equal_prev_q;

  always_ff @(posedge clk) begin
    run_prev_q <= u_gold.run_q;
    for (int lane = 0; lane < 2; lane++) begin
      for (int rail = 0; rail < 2; rail++) begin
        for (int j = 0; j < COEFS; j++) begin
          fir_equal_prev_q[lane][rail][j] <= u_gold.run_q ?
              u_gold.u_fir.pre_q[lane][rail][j] == u_mutant.u_fir.pre_q[lane][rail][j] :
              u_gold.u_fir.prod_q[lane][rail][j] == u_mutant.u_fir.prod_q[lane][rail][j];
        end
        agc_equal_prev_q[lane][rail] <= u_gold.run_q ?
            u_gold.u_agc.lane_gain[lane] == u_mutant.u_agc.lane_gain[lane] &&
            (rail == 0 ? u_gold.u_agc.mf_agc_sample[lane].re == u_mutant.u_agc.mf_agc_sample[lane].re :
                         u_gold.u_agc.mf_agc_sample[lane].im == u_mutant.u_agc.mf_agc_sample[lane].im) :
            u_gold.u_agc.m9_prod_q[lane][rail] == u_mutant.u_agc.m9_prod_q[lane][rail];
        square_equal_prev_q[lane][rail] <= rail == 0 ?
            u_gold.u_agc.write_sample[lane].re == u_mutant.u_agc.write_sample[lane].re :
            u_gold.u_agc.write_sample[lane].im == u_mutant.u_agc.write_sample[lane].im;
      end
    end
  end

  always_comb begin
    if (started_q) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int rail = 0; rail < 2; rail++) begin
          for (int j = 0; j < COEFS; j++) begin
            if (fir_equal_prev_q[lane][rail][j]) begin
              assume (u_gold.u_fir.prod_q[lane][rail][j] == u_mutant.u_fir.prod_q[lane][rail][j]);
            end
          end
          if (agc_equal_prev_q[lane][rail]) begin
            assume (u_gold.u_agc.m9_prod_q[lane][rail] == u_mutant.u_agc.m9_prod_q[lane][rail]);
          end
          if (square_equal_prev_q[lane][rail]) begin
            assume (u_gold.u_agc.q1_square_q[lane][rail] == u_mutant.u_agc.q1_square_q[lane][rail]);
          end
        end
      end
    end
  end

  // the filter and gain inputs come from logic outside the fan-out of pre_q, so both copies see the same
  // ones; a push comes only in a run cycle
  always_comb begin
    assume (u_gold.run_q == u_mutant.run_q);
    assume (u_gold.push == u_mutant.push);
    assume (u_gold.stage_pair == u_mutant.stage_pair);
    assume (u_gold.pair_index_q == u_mutant.pair_index_q);
    assume (u_gold.coef_q == u_mutant.coef_q);
    assume (u_gold.agc_copy == u_mutant.agc_copy);
    assume (u_gold.next_agc_enable_q == u_mutant.next_agc_enable_q);
    assume (u_gold.next_los_q == u_mutant.next_los_q);
    assume (u_gold.next_coarse_q == u_mutant.next_coarse_q);
    assume (u_gold.next_agc_step_shift_q == u_mutant.next_agc_step_shift_q);
    assume (u_gold.next_agc_target_q == u_mutant.next_agc_target_q);
    assume (u_gold.next_tol_q == u_mutant.next_tol_q);
    assume (u_gold.next_gain_q == u_mutant.next_gain_q);
    assume (!u_gold.push || u_gold.run_q);
  end

  // the gain stage outputs, the only place where the filter output leaves, defined while valid
  always_comb begin
    if (started_q) begin
      assert (u_gold.write_en == u_mutant.write_en);
      assert (u_gold.write_index == u_mutant.write_index);
      assert (u_gold.gain_q == u_mutant.gain_q);
      assert (u_gold.write_sat == u_mutant.write_sat);
      assert (!u_gold.write_en || u_gold.write_lane0 == u_mutant.write_lane0);
      assert (!u_gold.write_en || u_gold.write_sample == u_mutant.write_sample);
    end
  end

  // lemmas: control alike, and every stage alike while it holds a valid sample
  always_comb begin
    if (started_q) begin
      assert (u_gold.u_fir.valid_q == u_mutant.u_fir.valid_q);
      assert (u_gold.u_fir.tag_q == u_mutant.u_fir.tag_q);
      assert (u_gold.u_fir.line_q == u_mutant.u_fir.line_q);
      assert (!u_gold.u_fir.valid_q[0] || u_gold.u_fir.pre_q == u_mutant.u_fir.pre_q);
      assert (!u_gold.u_fir.valid_q[1] || u_gold.u_fir.prod_q == u_mutant.u_fir.prod_q);
      assert (!u_gold.u_fir.valid_q[2] || u_gold.u_fir.sum1_q == u_mutant.u_fir.sum1_q);
      assert (!u_gold.u_fir.valid_q[3] || u_gold.u_fir.sum2_q == u_mutant.u_fir.sum2_q);
      assert (!u_gold.u_fir.valid_q[4] || u_gold.u_fir.sum3_q == u_mutant.u_fir.sum3_q);
      assert (!u_gold.u_fir.valid_q[5] || u_gold.u_fir.sum4_q == u_mutant.u_fir.sum4_q);
      assert (!u_gold.u_fir.valid_q[6] || u_gold.u_fir.sum5_q == u_mutant.u_fir.sum5_q);
      assert (!u_gold.u_fir.valid_q[7] || u_gold.u_fir.fir_mf_sample == u_mutant.u_fir.fir_mf_sample);
      assert (!u_gold.u_fir.valid_q[7] || u_gold.u_fir.fir_mf_sat == u_mutant.u_fir.fir_mf_sat);

      assert (u_gold.u_agc.m9_valid_q == u_mutant.u_agc.m9_valid_q);
      assert (u_gold.u_agc.m9_index_q == u_mutant.u_agc.m9_index_q);
      assert (!u_gold.u_agc.m9_valid_q || u_gold.u_agc.m9_prod_q == u_mutant.u_agc.m9_prod_q);
      assert (!u_gold.u_agc.m9_valid_q || u_gold.u_agc.m9_msat_q == u_mutant.u_agc.m9_msat_q);
      assert (u_gold.u_agc.q1_valid_q == u_mutant.u_agc.q1_valid_q);
      assert (u_gold.u_agc.q1_index_q == u_mutant.u_agc.q1_index_q);
      for (int lane = 0; lane < 2; lane++) begin
        assert (!u_gold.u_agc.q1_valid_q[lane] ||
                u_gold.u_agc.q1_square_q[lane] == u_mutant.u_agc.q1_square_q[lane]);
      end
      assert (u_gold.u_agc.q2_valid_q == u_mutant.u_agc.q2_valid_q);
      assert (u_gold.u_agc.q2_end_q == u_mutant.u_agc.q2_end_q);
      assert (u_gold.u_agc.q2_index_q == u_mutant.u_agc.q2_index_q);
      assert (u_gold.u_agc.q2_power0_q == u_mutant.u_agc.q2_power0_q);
      assert (u_gold.u_agc.q2_power1_q == u_mutant.u_agc.q2_power1_q);
      assert (u_gold.u_agc.q2_pair_q == u_mutant.u_agc.q2_pair_q);
      assert (u_gold.u_agc.block_acc_q == u_mutant.u_agc.block_acc_q);
      assert (u_gold.u_agc.q3_done_q == u_mutant.u_agc.q3_done_q);
      assert (u_gold.u_agc.q3_mean_q == u_mutant.u_agc.q3_mean_q);
      assert (u_gold.u_agc.q3_end_q == u_mutant.u_agc.q3_end_q);
      assert (u_gold.u_agc.q4_done_q == u_mutant.u_agc.q4_done_q);
      assert (u_gold.u_agc.q4_up_q == u_mutant.u_agc.q4_up_q);
      assert (u_gold.u_agc.q4_down_q == u_mutant.u_agc.q4_down_q);
      assert (u_gold.u_agc.q4_double_q == u_mutant.u_agc.q4_double_q);
      assert (u_gold.u_agc.q4_halve_q == u_mutant.u_agc.q4_halve_q);
      assert (u_gold.u_agc.q4_step_q == u_mutant.u_agc.q4_step_q);
      assert (u_gold.u_agc.q4_end_q == u_mutant.u_agc.q4_end_q);
      assert (u_gold.u_agc.gain_q == u_mutant.u_agc.gain_q);
      assert (u_gold.u_agc.gain_apply_q == u_mutant.u_agc.gain_apply_q);
      assert (u_gold.u_agc.switch_pending_q == u_mutant.u_agc.switch_pending_q);
      assert (u_gold.u_agc.switch_at_q == u_mutant.u_agc.switch_at_q);
      assert (u_gold.u_agc.agc_enable_q == u_mutant.u_agc.agc_enable_q);
      assert (u_gold.u_agc.agc_hold_q == u_mutant.u_agc.agc_hold_q);
      assert (u_gold.u_agc.agc_coarse_q == u_mutant.u_agc.agc_coarse_q);
      assert (u_gold.u_agc.agc_step_shift_q == u_mutant.u_agc.agc_step_shift_q);
      assert (u_gold.u_agc.agc_hi_q == u_mutant.u_agc.agc_hi_q);
      assert (u_gold.u_agc.agc_lo_q == u_mutant.u_agc.agc_lo_q);
      assert (u_gold.u_agc.agc_quarter_q == u_mutant.u_agc.agc_quarter_q);
      assert (u_gold.u_agc.agc_four_q == u_mutant.u_agc.agc_four_q);
    end
  end

endmodule
