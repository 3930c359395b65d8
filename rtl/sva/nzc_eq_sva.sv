module nzc_eq_sva
  import nzc_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             timing_eq_valid,
    input nzc_stage_t                       timing_eq_sample,
    input nzc_token_t                       timing_eq_token,
    input logic                             eq_carrier_valid,
    input nzc_stage_t                       eq_carrier_sample,
    input logic                             carrier_eq_err_valid,
    input nzc_eq_err_t                      carrier_eq_err,
    input logic                             eq_ctx_req_valid,
    input nzc_ctx_req_t                     eq_ctx_req,
    input logic                             ctx_eq_req_ready,
    input logic                             eq_engine_saved_valid,
    input logic         [NZC_CARRIER_W-1:0] eq_engine_saved_carrier,
    input logic         [NZC_CARRIER_W-1:0] active_carrier,
    input logic                             busy,
    input logic                             load_pending,
    input logic                             capture_fire,
    input logic                             power_valid,
    input logic         [             23:0] power,
    input logic         [             31:0] power_sum_q,
    input logic         [             34:0] energy,
    input logic                             level_add,
    input logic         [             25:0] level_power_q,
    input logic         [             31:0] level_sum_q,
    input logic                             slot_valid,
    input logic                             slot_update,
    input logic                             slot_late,
    input logic                             late_valid_q
);

  localparam int unsigned LATENCY = NZC_EQ_LATENCY;
  localparam int unsigned ERR_DELAY = NZC_EQ_ERR_DELAY;
  localparam longint unsigned ENERGY_MAX = 64'd22 << 30;

  logic [4:0] armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else if (armed_q != 5'd31) begin
      armed_q <= armed_q + 1'b1;
    end
  end

  // stream: ten cycles, control bits kept
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    eq_carrier_valid == $past(
      timing_eq_valid, LATENCY
  ));
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    eq_carrier_valid |-> {eq_carrier_sample.tok, eq_carrier_sample.last, eq_carrier_sample.sym,
                          eq_carrier_sample.evt.carrier_drop} == $past(
      {timing_eq_sample.tok, timing_eq_sample.last, timing_eq_sample.sym,
       timing_eq_sample.evt.carrier_drop},
      LATENCY
  ));
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    eq_carrier_valid && eq_carrier_sample.tok |-> eq_carrier_sample.data == '0
        && !eq_carrier_sample.evt.eq_div && !eq_carrier_sample.evt.eq_acq);

  // 512 samples after an ordinary token, none after a close token
  logic [9:0] samples_q;
  logic [9:0] expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples_q  <= '0;
      expected_q <= '0;
    end else if (timing_eq_valid && timing_eq_sample.tok) begin
      samples_q  <= '0;
      expected_q <= timing_eq_token.job.flags.close ? 10'd0 : 10'(NZC_JOB_OUTPUTS);
    end else if (timing_eq_valid) begin
      samples_q <= samples_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    timing_eq_valid && !timing_eq_sample.tok |-> samples_q < expected_q);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    timing_eq_valid && timing_eq_sample.tok |-> samples_q == expected_q);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    timing_eq_valid && !timing_eq_sample.tok |-> timing_eq_sample.last
        == (samples_q == 10'(NZC_JOB_OUTPUTS - 1)));

  // no sample before the job's context is active
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    timing_eq_valid && !timing_eq_sample.tok |-> busy && !load_pending);

  // an error only for the sample that left twelve cycles earlier, of the carrier held
  logic [ERR_DELAY-1:0] left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q <= '0;
    end else begin
      left_q <= {left_q[ERR_DELAY-2:0], eq_carrier_valid && !eq_carrier_sample.tok};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    carrier_eq_err_valid |-> left_q[ERR_DELAY-1]);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    carrier_eq_err_valid |-> carrier_eq_err.carrier == active_carrier);

  // context requests held until accepted, writes to the state words only
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    eq_ctx_req_valid && !ctx_eq_req_ready |=> eq_ctx_req_valid && $stable(
      eq_ctx_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    eq_ctx_req_valid && eq_ctx_req.write |-> eq_ctx_req.region == NZC_CTX_STATE
        && eq_ctx_req.word < 13);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    eq_ctx_req_valid && !eq_ctx_req.write && eq_ctx_req.region == NZC_CTX_CFG |-> eq_ctx_req.word < 3);

  // a saved report only for a carrier whose job ended here and has not been reported
  logic [NZC_MAX_CARRIERS-1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      if (eq_engine_saved_valid) begin
        owed_q[eq_engine_saved_carrier] <= 1'b0;
      end
      if (capture_fire && busy) begin
        owed_q[active_carrier] <= 1'b1;
      end
      if (timing_eq_valid && timing_eq_sample.tok && timing_eq_token.job.flags.close) begin
        owed_q[timing_eq_token.job.carrier] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    eq_engine_saved_valid |-> owed_q[eq_engine_saved_carrier]);

  // no wrap of the error power and the tap energy
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    power_valid |-> 33'(power_sum_q) + 33'(power) < 33'h1_0000_0000);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    64'(energy) <= ENERGY_MAX);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    level_add |-> 33'(level_sum_q) + 33'(level_power_q) < 33'h1_0000_0000);

  // an update holds the shared multipliers for two cycles
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31) slot_valid |=> !slot_valid);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 5'd31)
    late_valid_q |-> !(slot_update && !slot_late));

endmodule

bind nzc_eq nzc_eq_sva u_nzc_eq_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .timing_eq_valid        (timing_eq_valid),
    .timing_eq_sample       (timing_eq_sample),
    .timing_eq_token        (timing_eq_token),
    .eq_carrier_valid       (eq_carrier_valid),
    .eq_carrier_sample      (eq_carrier_sample),
    .carrier_eq_err_valid   (carrier_eq_err_valid),
    .carrier_eq_err         (carrier_eq_err),
    .eq_ctx_req_valid       (eq_ctx_req_valid),
    .eq_ctx_req             (eq_ctx_req),
    .ctx_eq_req_ready       (ctx_eq_req_ready),
    .eq_engine_saved_valid  (eq_engine_saved_valid),
    .eq_engine_saved_carrier(eq_engine_saved_carrier),
    .active_carrier         (active_carrier),
    .busy                   (u_ctx.busy_q),
    .load_pending           (u_ctx.load_pending_q),
    .capture_fire           (capture_fire),
    .power_valid            (power_valid),
    .power                  (power),
    .power_sum_q            (power_sum_q),
    .energy                 (energy),
    .level_add              (level_valid_q[2] && !level_first_q[2]),
    .level_power_q          (level_power_q),
    .level_sum_q            (level_sum_q),
    .slot_valid             (slot_valid),
    .slot_update            (slot_update),
    .slot_late              (slot_late),
    .late_valid_q           (late_valid_q)
);
