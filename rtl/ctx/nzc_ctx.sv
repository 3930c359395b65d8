module nzc_ctx
  import nzc_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS,
    parameter bit NZC_HAS_EQ = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // engines
    input  logic         [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] engine_ctx_req_valid,
    input  nzc_ctx_req_t [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] engine_ctx_req,
    output logic         [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] ctx_engine_req_ready,
    output logic         [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] ctx_engine_rsp_valid,
    output nzc_ctx_rsp_t [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] ctx_engine_rsp,

    // register port
    input  logic             regs_ctx_req_valid,
    input  nzc_ctx_reg_req_t regs_ctx_req,
    output logic             ctx_regs_req_ready,
    output logic             ctx_regs_rsp_valid,
    output nzc_ctx_reg_rsp_t ctx_regs_rsp,

    // ownership
    input logic                                                sched_all_grant_valid,
    input nzc_grant_t                                          sched_all_grant,
    input logic       [NZC_NUM_ENGINES-1:0]                    engine_sched_release_valid,
    input logic       [NZC_NUM_ENGINES-1:0][NZC_CARRIER_W-1:0] engine_sched_release_carrier,

    // flip, errors and status
    input  logic          [NZC_NUM_CARRIERS-1:0]                    regs_ctx_flip,
    output logic          [NZC_NUM_CARRIERS-1:0]                    ctx_regs_flip_done,
    output logic          [NZC_NUM_CARRIERS-1:0]                    ctx_buf_reset,
    output logic          [NZC_NUM_CARRIERS-1:0][NZC_JOB_SEQ_W-1:0] ctx_buf_reset_seq,
    output logic          [NZC_NUM_CARRIERS-1:0]                    ctx_regs_cfg_error,
    output nzc_ctx_stat_t [NZC_NUM_CARRIERS-1:0]                    ctx_regs_stat,
    input  logic                                                    regs_ctx_clear,
    output logic                                                    ctx_all_ready
);

  localparam int unsigned CARRIERS = NZC_NUM_CARRIERS;
  localparam int unsigned BANKS = NZC_CTX_BANKS;
  localparam int unsigned INC_W = 3;
  localparam int unsigned INDEX_W = CARRIERS > 1 ? $clog2(CARRIERS) : 1;

  // per-bank links
  logic [BANKS-1:0] bank_present;
  logic [BANKS-1:0] bank_init_done;
  logic [BANKS-1:0] bank_reg_start;
  logic [BANKS-1:0] bank_reg_done;
  logic [BANKS-1:0][31:0] bank_reg_rdata;
  logic [BANKS-1:0] bank_reg_err;
  logic [BANKS-1:0] bank_copy_done;
  logic [BANKS-1:0] bank_evt_valid;
  logic [BANKS-1:0][NZC_CARRIER_W-1:0] bank_evt_carrier;
  logic [BANKS-1:0] bank_evt_sbe;
  logic [BANKS-1:0] bank_evt_dbe;
  logic [BANKS-1:0] bank_evt_cfg_error;
  logic [BANKS-1:0] bank_evt_state_error;

  logic [CARRIERS-1:0] select_q;
  logic copy_start_q;
  logic copy_abort;
  logic [NZC_CARRIER_W-1:0] copy_carrier_q;
  logic copy_source;

  // register operation
  logic reg_busy_q;
  logic reg_accept;
  logic reg_bad;
  logic reg_bad_q;
  logic reg_copy;
  logic [NZC_ENGINE_W-1:0] unused_grant_engine;

  assign unused_grant_engine = sched_all_grant.engine;
  assign ctx_regs_req_ready = ctx_all_ready && !reg_busy_q;
  assign reg_accept = regs_ctx_req_valid && ctx_regs_req_ready;
  assign reg_bad = regs_ctx_req.word[4] || regs_ctx_req.bank > NZC_BANK_FRAME ||
      !bank_present[regs_ctx_req.bank];
  assign reg_copy = !select_q[INDEX_W'(regs_ctx_req.carrier)];

  always_comb begin
    bank_reg_start = '0;
    if (reg_accept && !reg_bad) begin
      bank_reg_start[regs_ctx_req.bank] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_busy_q <= 1'b0;
      reg_bad_q  <= 1'b0;
    end else begin
      reg_bad_q <= reg_accept && reg_bad;
      if (reg_accept) begin
        reg_busy_q <= 1'b1;
      end else if (ctx_regs_rsp_valid) begin
        reg_busy_q <= 1'b0;
      end
    end
  end

  always_comb begin
    ctx_regs_rsp_valid = reg_bad_q || (|bank_reg_done);
    ctx_regs_rsp = '{rdata: '0, err: reg_bad_q};
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_reg_done[bank]) begin
        ctx_regs_rsp = '{rdata: bank_reg_rdata[bank], err: bank_reg_err[bank]};
      end
    end
  end

  // banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [NZC_NUM_ENGINES-1:0] engine_valid;
    nzc_ctx_req_t [NZC_NUM_ENGINES-1:0] engine_req;
    logic [NZC_NUM_ENGINES-1:0] engine_ready;
    logic [NZC_NUM_ENGINES-1:0] engine_rsp_valid;
    nzc_ctx_rsp_t [NZC_NUM_ENGINES-1:0] engine_rsp;

    for (genvar engine = 0; engine < NZC_NUM_ENGINES; engine++) begin : g_engine
      assign engine_valid[engine] = engine_ctx_req_valid[engine][bank];
      assign engine_req[engine] = engine_ctx_req[engine][bank];
      assign ctx_engine_req_ready[engine][bank] = engine_ready[engine];
      assign ctx_engine_rsp_valid[engine][bank] = engine_rsp_valid[engine];
      assign ctx_engine_rsp[engine][bank] = engine_rsp[engine];
    end

    if (bank == NZC_BANK_EQ && !NZC_HAS_EQ) begin : g_absent
      assign bank_present[bank] = 1'b0;
      assign engine_ready = '0;
      assign engine_rsp_valid = '0;
      assign engine_rsp = '0;
      assign bank_init_done[bank] = 1'b1;
      assign bank_reg_done[bank] = 1'b0;
      assign bank_reg_rdata[bank] = '0;
      assign bank_reg_err[bank] = 1'b0;
      assign bank_copy_done[bank] = 1'b0;
      assign bank_evt_valid[bank] = 1'b0;
      assign bank_evt_carrier[bank] = '0;
      assign bank_evt_sbe[bank] = 1'b0;
      assign bank_evt_dbe[bank] = 1'b0;
      assign bank_evt_cfg_error[bank] = 1'b0;
      assign bank_evt_state_error[bank] = 1'b0;
      logic unused_engine_port;

      assign unused_engine_port = |{engine_valid, engine_req, bank_reg_start[bank]};
    end else begin : g_present
      assign bank_present[bank] = 1'b1;

      nzc_ctx_bank #(
          .NZC_NUM_CARRIERS(CARRIERS)
      ) u_bank (
          .clk                      (clk),
          .rst_n                    (rst_n),
          .engine_bank_req_valid    (engine_valid),
          .engine_bank_req          (engine_req),
          .bank_engine_req_ready    (engine_ready),
          .bank_engine_rsp_valid    (engine_rsp_valid),
          .bank_engine_rsp          (engine_rsp),
          .ctrl_bank_select         (select_q),
          .ctrl_bank_reg_start      (bank_reg_start[bank]),
          .ctrl_bank_reg_write      (regs_ctx_req.write),
          .ctrl_bank_reg_carrier    (regs_ctx_req.carrier),
          .ctrl_bank_reg_copy       (reg_copy),
          .ctrl_bank_reg_word       (regs_ctx_req.word[3:0]),
          .ctrl_bank_reg_half       (regs_ctx_req.half),
          .ctrl_bank_reg_wdata      (regs_ctx_req.wdata),
          .ctrl_bank_reg_strb       (regs_ctx_req.strb),
          .ctrl_bank_reg_flip       (regs_ctx_flip),
          .bank_ctrl_reg_done       (bank_reg_done[bank]),
          .bank_ctrl_reg_rdata      (bank_reg_rdata[bank]),
          .bank_ctrl_reg_err        (bank_reg_err[bank]),
          .ctrl_bank_copy_start     (copy_start_q),
          .ctrl_bank_copy_abort     (copy_abort),
          .ctrl_bank_copy_carrier   (copy_carrier_q),
          .ctrl_bank_copy_source    (copy_source),
          .bank_ctrl_copy_done      (bank_copy_done[bank]),
          .bank_ctrl_evt_valid      (bank_evt_valid[bank]),
          .bank_ctrl_evt_carrier    (bank_evt_carrier[bank]),
          .bank_ctrl_evt_sbe        (bank_evt_sbe[bank]),
          .bank_ctrl_evt_dbe        (bank_evt_dbe[bank]),
          .bank_ctrl_evt_cfg_error  (bank_evt_cfg_error[bank]),
          .bank_ctrl_evt_state_error(bank_evt_state_error[bank]),
          .bank_ctrl_init_done      (bank_init_done[bank])
      );
    end
  end

  assign ctx_all_ready = &bank_init_done;

  // ownership
  logic [CARRIERS-1:0] owned_q;
  logic [CARRIERS-1:0] grant_hit;
  logic [CARRIERS-1:0] release_hit;

  always_comb begin
    grant_hit   = '0;
    release_hit = '0;
    for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
      grant_hit[carrier] = sched_all_grant_valid &&
          sched_all_grant.carrier == NZC_CARRIER_W'(carrier);
      for (int unsigned engine = 0; engine < NZC_NUM_ENGINES; engine++) begin
        if (engine_sched_release_valid[engine] &&
            engine_sched_release_carrier[engine] == NZC_CARRIER_W'(carrier)) begin
          release_hit[carrier] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q & ~release_hit) | grant_hit;
    end
  end

  // job numbers, counted like the buffer's sequence numbers
  logic [CARRIERS-1:0][NZC_JOB_SEQ_W-1:0] grants_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants_q <= '0;
    end else begin
      for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
        if (grant_hit[carrier]) begin
          grants_q[carrier] <= grants_q[carrier] + NZC_JOB_SEQ_W'(1);
        end
      end
    end
  end

  // flip
  logic [CARRIERS-1:0] flipped_q;
  logic [CARRIERS-1:0] copy_wait_q;
  logic [CARRIERS-1:0] flip_event;

  // a release and a grant of the same carrier in one cycle hand over at that grant
  assign flip_event = regs_ctx_flip & ~flipped_q & ~(owned_q & ~release_hit) &
      {CARRIERS{ctx_all_ready}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q  <= '0;
      flipped_q <= '0;
    end else begin
      select_q  <= select_q ^ flip_event;
      flipped_q <= (flipped_q | flip_event) & regs_ctx_flip;
    end
  end

  // copy-back, one carrier at a time
  logic copy_active_q;
  logic [BANKS-1:0] copy_bank_done_q;
  logic copy_all_done;
  logic [CARRIERS-1:0] copy_ready;
  logic [NZC_CARRIER_W-1:0] copy_pick;

  assign copy_ready = copy_wait_q & regs_ctx_flip;
  assign copy_abort = copy_active_q && !regs_ctx_flip[INDEX_W'(copy_carrier_q)];
  assign copy_all_done = copy_active_q && (&(copy_bank_done_q | bank_copy_done | ~bank_present));
  assign copy_source = select_q[INDEX_W'(copy_carrier_q)];

  always_comb begin
    copy_pick = '0;
    for (int carrier = CARRIERS - 1; carrier >= 0; carrier--) begin
      if (copy_ready[carrier]) begin
        copy_pick = NZC_CARRIER_W'(carrier);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_wait_q <= '0;
      copy_active_q <= 1'b0;
      copy_start_q <= 1'b0;
      copy_carrier_q <= '0;
      copy_bank_done_q <= '0;
      ctx_regs_flip_done <= '0;
    end else begin
      copy_wait_q <= (copy_wait_q | flip_event) & regs_ctx_flip;
      copy_start_q <= 1'b0;
      ctx_regs_flip_done <= '0;
      if (copy_active_q) begin
        copy_bank_done_q <= copy_bank_done_q | bank_copy_done;
        if (copy_abort) begin
          copy_active_q <= 1'b0;
        end else if (copy_all_done) begin
          copy_active_q <= 1'b0;
          copy_wait_q[INDEX_W'(copy_carrier_q)] <= 1'b0;
          ctx_regs_flip_done[INDEX_W'(copy_carrier_q)] <= 1'b1;
        end
      end else if (|copy_ready) begin
        copy_active_q <= 1'b1;
        copy_start_q <= 1'b1;
        copy_carrier_q <= copy_pick;
        copy_bank_done_q <= '0;
      end
    end
  end

  // error events
  logic [BANKS-1:0] evt_valid_q;
  logic [BANKS-1:0][NZC_CARRIER_W-1:0] evt_carrier_q;
  logic [BANKS-1:0] evt_sbe_q;
  logic [BANKS-1:0] evt_dbe_q;
  logic [BANKS-1:0] evt_cfg_error_q;
  logic [BANKS-1:0] evt_state_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_q <= '0;
      evt_cfg_error_q <= '0;
      evt_state_error_q <= '0;
    end else begin
      evt_valid_q <= bank_evt_valid;
      evt_cfg_error_q <= bank_evt_cfg_error;
      evt_state_error_q <= bank_evt_state_error;
    end
  end

  always_ff @(posedge clk) begin
    evt_carrier_q <= bank_evt_carrier;
    evt_sbe_q <= bank_evt_sbe;
    evt_dbe_q <= bank_evt_dbe;
  end

  // per-carrier counts
  for (genvar carrier = 0; carrier < CARRIERS; carrier++) begin : g_stat
    logic [INC_W-1:0] sbe_inc;
    logic [INC_W-1:0] dbe_inc;
    logic cfg_error_hit;
    logic state_error_hit;
    logic [NZC_COUNT_W:0] sbe_sum;
    logic [NZC_COUNT_W:0] dbe_sum;
    logic [NZC_COUNT_W-1:0] sbe_count_q;
    logic [NZC_COUNT_W-1:0] dbe_count_q;
    logic cfg_error_q;

    always_comb begin
      sbe_inc = '0;
      dbe_inc = '0;
      cfg_error_hit = 1'b0;
      state_error_hit = 1'b0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (evt_valid_q[bank] && evt_carrier_q[bank] == NZC_CARRIER_W'(carrier)) begin
          sbe_inc = sbe_inc + INC_W'(evt_sbe_q[bank]);
          dbe_inc = dbe_inc + INC_W'(evt_dbe_q[bank]);
          cfg_error_hit = cfg_error_hit || evt_cfg_error_q[bank];
          state_error_hit = state_error_hit || evt_state_error_q[bank];
        end
      end
    end

    assign sbe_sum = {1'b0, sbe_count_q} + (NZC_COUNT_W + 1)'(sbe_inc);
    assign dbe_sum = {1'b0, dbe_count_q} + (NZC_COUNT_W + 1)'(dbe_inc);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sbe_count_q <= '0;
        dbe_count_q <= '0;
        cfg_error_q <= 1'b0;
      end else if (regs_ctx_clear) begin
        sbe_count_q <= '0;
        dbe_count_q <= '0;
        cfg_error_q <= 1'b0;
      end else begin
        sbe_count_q <= sbe_sum[NZC_COUNT_W] ? '1 : sbe_sum[NZC_COUNT_W-1:0];
        dbe_count_q <= dbe_sum[NZC_COUNT_W] ? '1 : dbe_sum[NZC_COUNT_W-1:0];
        if (cfg_error_hit) begin
          cfg_error_q <= 1'b1;
        end else if (flip_event[carrier]) begin
          cfg_error_q <= 1'b0;
        end
      end
    end

    assign ctx_regs_cfg_error[carrier] = cfg_error_hit;
    // engines read state only while a job owns the carrier, so the error belongs to its last grant
    assign ctx_buf_reset[carrier] = state_error_hit;
    assign ctx_buf_reset_seq[carrier] = grants_q[carrier] - NZC_JOB_SEQ_W'(1);
    assign ctx_regs_stat[carrier] = '{
            sbe_count: sbe_count_q,
            dbe_count: dbe_count_q,
            cfg_error: cfg_error_q
        };
  end

endmodule
