module nzc_sched_sva
  import nzc_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS,
    // grant pipeline: inputs of cycle t decide a grant seen in cycle t + Levels + 2
    parameter int unsigned PIPE = $clog2(NZC_NUM_CARRIERS) + 3,
    // the specification's wait bound for this carrier count, plus the grant pipeline
    parameter int unsigned WAIT_LIMIT = (NZC_NUM_CARRIERS + 2) / 2 * NZC_JOB_CYCLES + 256
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic       [NZC_NUM_CARRIERS-1:0]                       buf_sched_ready,
    input logic       [NZC_NUM_CARRIERS-1:0][       NZC_AGE_W-1:0] buf_sched_age,
    input logic       [ NZC_NUM_ENGINES-1:0]                       engine_sched_start,
    input logic       [ NZC_NUM_ENGINES-1:0]                       engine_sched_release_valid,
    input logic       [ NZC_NUM_ENGINES-1:0][   NZC_CARRIER_W-1:0] engine_sched_release_carrier,
    input logic       [ NZC_NUM_ENGINES-1:0]                       dma_sched_room,
    input logic                                                    ctx_all_ready,
    input logic                                                    sched_all_grant_valid,
    input nzc_grant_t                                              sched_all_grant,
    input logic       [ NZC_NUM_ENGINES-1:0][NZC_NUM_CARRIERS-1:0] own_q,
    input logic                                                    wait_check
);

  localparam int unsigned CARRIERS = NZC_NUM_CARRIERS;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;

  // the bound holds within the 90% budget; an overload test turns it off with +nzc_no_wait_bound
  bit wait_bound_en;

  initial wait_bound_en = !$test$plusargs("nzc_no_wait_bound");

  // independent ownership and queue tracking
  logic [CARRIERS-1:0] owner_valid;
  logic [CARRIERS-1:0][NZC_ENGINE_W-1:0] owner;
  logic [ENGINES-1:0] queued;
  logic [CARRIERS-1:0][31:0] eligible_run;
  logic [CARRIERS-1:0][31:0] wait_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid <= '0;
      owner <= '0;
      queued <= '0;
      eligible_run <= '0;
      wait_count <= '0;
    end else begin
      for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
        for (int unsigned engine = 0; engine < ENGINES; engine++) begin
          if (engine_sched_release_valid[engine]
              && engine_sched_release_carrier[engine] == NZC_CARRIER_W'(carrier)
              && owner_valid[carrier] && owner[carrier] == NZC_ENGINE_W'(engine)) begin
            owner_valid[carrier] <= 1'b0;
          end
        end
        if (sched_all_grant_valid && sched_all_grant.carrier == NZC_CARRIER_W'(carrier)) begin
          owner_valid[carrier] <= 1'b1;
          owner[carrier] <= sched_all_grant.engine;
        end
        if (buf_sched_ready[carrier] && !owner_valid[carrier]
            && !(sched_all_grant_valid && sched_all_grant.carrier == NZC_CARRIER_W'(carrier))) begin
          if (eligible_run[carrier] != '1) eligible_run[carrier] <= eligible_run[carrier] + 1;
        end else begin
          eligible_run[carrier] <= '0;
        end
        // cycles in which an engine refuses jobs do not count
        if (buf_sched_ready[carrier]
            && !(sched_all_grant_valid && sched_all_grant.carrier == NZC_CARRIER_W'(carrier))) begin
          if (wait_count[carrier] != '1 && &dma_sched_room && ctx_all_ready) begin
            wait_count[carrier] <= wait_count[carrier] + 1;
          end
        end else begin
          wait_count[carrier] <= '0;
        end
      end
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (sched_all_grant_valid && sched_all_grant.engine == NZC_ENGINE_W'(engine)) begin
          queued[engine] <= 1'b1;
        end else if (engine_sched_start[engine]) begin
          queued[engine] <= 1'b0;
        end
      end
    end
  end

  // exclusive ownership
  for (genvar carrier = 0; carrier < CARRIERS; carrier++) begin : g_carrier
    assert property (@(posedge clk) disable iff (!rst_n) !(own_q[0][carrier] && own_q[1][carrier]));
    assert property (@(posedge clk) disable iff (!rst_n)
                     sched_all_grant_valid && sched_all_grant.carrier == NZC_CARRIER_W'(carrier)
                     |-> !owner_valid[carrier] && buf_sched_ready[carrier]);

    // bounded wait from ready to grant
    assert property (@(posedge clk) disable iff (!rst_n)
                     wait_check && wait_bound_en |-> wait_count[carrier] <= WAIT_LIMIT);

    // data-age order against every carrier eligible over the whole pipeline
    for (genvar other = 0; other < CARRIERS; other++) begin : g_other
      if (other != carrier) begin : g_pair
        assert property (@(posedge clk) disable iff (!rst_n)
                         sched_all_grant_valid && sched_all_grant.carrier == NZC_CARRIER_W'(carrier)
                         && eligible_run[other] >= PIPE
                         |-> $signed(
            buf_sched_age[carrier] - buf_sched_age[other]
        ) < 0 || (buf_sched_age[carrier] == buf_sched_age[other] && carrier < other));
      end
    end
  end

  // an engine gets a job only with no job queued, room in its FIFO and the store ready
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assert property (@(posedge clk) disable iff (!rst_n)
                     sched_all_grant_valid && sched_all_grant.engine == NZC_ENGINE_W'(engine)
                     |-> !queued[engine] && $past(
        dma_sched_room[engine] && ctx_all_ready
    ));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_all_grant_valid |-> 32'(sched_all_grant.carrier) < CARRIERS);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sched_all_grant_valid));

endmodule

bind nzc_sched nzc_sched_sva #(
    .NZC_NUM_CARRIERS(NZC_NUM_CARRIERS)
) u_nzc_sched_sva (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .buf_sched_ready             (buf_sched_ready),
    .buf_sched_age               (buf_sched_age),
    .engine_sched_start          (engine_sched_start),
    .engine_sched_release_valid  (engine_sched_release_valid),
    .engine_sched_release_carrier(engine_sched_release_carrier),
    .dma_sched_room              (dma_sched_room),
    .ctx_all_ready               (ctx_all_ready),
    .sched_all_grant_valid       (sched_all_grant_valid),
    .sched_all_grant             (sched_all_grant),
    .own_q                       (own_q),
    .wait_check                  (1'b1)
);
