module nzc_regs
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
  import nzc_regs_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS,
    parameter bit NZC_HAS_EQ = 1'b1,
    parameter bit NZC_HAS_OQPSK = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // apb
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [NZC_APB_ADDR_W-1:0] paddr,
    input  logic [              31:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic                      pready,
    output logic [              31:0] prdata,
    output logic                      pslverr,
    output logic                      irq,

    output logic regs_all_clear,

    // ingest
    output nzc_ingest_cfg_t                  regs_ingest_cfg,
    input  nzc_ingest_stat_t                 ingest_regs_stat,
    input  logic                             ingest_regs_gap,
    input  logic             [NZC_SAT_W-1:0] ingest_regs_sat,
    input  logic             [ NZC_TS_W-1:0] ingest_all_timestamp,

    // tuners
    output nzc_tuner_cfg_t  [NZC_NUM_CARRIERS-1:0]                regs_tuner_cfg,
    output logic            [NZC_NUM_CARRIERS-1:0]                regs_tuner_epoch,
    input  nzc_tuner_stat_t [NZC_NUM_CARRIERS-1:0]                tuner_regs_stat,
    input  logic            [NZC_NUM_CARRIERS-1:0][NZC_SAT_W-1:0] tuner_regs_sat,

    // buffer
    output nzc_buf_cfg_t  [NZC_NUM_CARRIERS-1:0] regs_buf_cfg,
    output logic          [NZC_NUM_CARRIERS-1:0] regs_buf_epoch,
    input  nzc_buf_stat_t [NZC_NUM_CARRIERS-1:0] buf_regs_stat,
    input  logic          [NZC_NUM_CARRIERS-1:0] buf_regs_overflow,

    // scheduler
    output nzc_sched_cfg_t                                          regs_sched_cfg,
    input  nzc_sched_stat_t                                         sched_regs_stat,
    input  logic            [NZC_NUM_CARRIERS-1:0][NZC_COUNT_W-1:0] sched_regs_jobs,
    input  logic                                                    sched_regs_overrun,

    // context store
    output logic                                    regs_ctx_req_valid,
    output nzc_ctx_reg_req_t                        regs_ctx_req,
    input  logic                                    ctx_regs_req_ready,
    input  logic                                    ctx_regs_rsp_valid,
    input  nzc_ctx_reg_rsp_t                        ctx_regs_rsp,
    output logic             [NZC_NUM_CARRIERS-1:0] regs_ctx_flip,
    input  logic             [NZC_NUM_CARRIERS-1:0] ctx_regs_flip_done,
    input  logic             [NZC_NUM_CARRIERS-1:0] ctx_regs_cfg_error,
    input  nzc_ctx_stat_t    [NZC_NUM_CARRIERS-1:0] ctx_regs_stat,
    input  logic                                    ctx_all_ready,

    // engines
    input logic [NZC_NUM_ENGINES-1:0] engine_regs_status_valid,
    input nzc_eng_status_t [NZC_NUM_ENGINES-1:0] engine_regs_status,
    input logic [NZC_NUM_ENGINES-1:0][NZC_SAT_SOURCES-1:0][NZC_SAT_W-1:0] engine_regs_sat,

    // dma
    output nzc_ring_cfg_t [NZC_NUM_CARRIERS-1:0]                     regs_dma_ring,
    output logic          [NZC_NUM_CARRIERS-1:0][NZC_RING_IDX_W-1:0] regs_dma_rd_idx,
    output logic          [NZC_NUM_CARRIERS-1:0]                     regs_dma_start,
    output logic          [NZC_NUM_CARRIERS-1:0]                     regs_dma_restart,
    output nzc_axi_cfg_t                                             regs_dma_axi_cfg,
    input  nzc_dma_stat_t [NZC_NUM_CARRIERS-1:0]                     dma_regs_stat,
    input  logic          [NZC_NUM_CARRIERS-1:0]                     dma_regs_error,
    input  logic          [NZC_NUM_CARRIERS-1:0]                     dma_regs_frame
);

  localparam int unsigned CARRIERS = NZC_NUM_CARRIERS;
  localparam int unsigned INDEX_W = CARRIERS > 1 ? $clog2(CARRIERS) : 1;
  localparam int unsigned SAT_SUM_W = NZC_SAT_W + $clog2(NZC_MAX_CARRIERS + NZC_NUM_ENGINES + 1);
  localparam logic [31:0] INGEST_RESET = 32'h7fff_1081;
  localparam logic [31:0] INGEST_MASK = 32'hffff_1ff1;
  localparam logic [31:0] WAIT_BOUND_RESET = 32'd5184;
  localparam logic [6:0] AXI_RESET = 7'h03;
  localparam logic [31:0] BUILD_WORD = {
    18'd0, 2'(NZC_NUM_ENGINES), 2'd0, NZC_HAS_OQPSK, NZC_HAS_EQ, 3'd0, 5'(NZC_NUM_CARRIERS)
  };

  typedef enum logic [1:0] {
    CTX_IDLE = 2'd0,
    CTX_REQ  = 2'd1,
    CTX_WAIT = 2'd2,
    CTX_DONE = 2'd3
  } ctx_state_e;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] value;
    value = old;
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      if (strb[byte_index]) begin
        value[byte_index*8+:8] = data[byte_index*8+:8];
      end
    end
    return value;
  endfunction

  // address decode, from the first cycle of an access
  logic [4:0] window;
  logic [4:0] decode_carrier;
  logic decode_global;
  logic decode_carrier_hit;
  logic decode_ctx;
  logic [NZC_CTX_BANK_W-1:0] decode_bank;
  nzc_reg_kind_e decode_kind;
  logic decode_error;

  assign window = paddr[15:11];
  assign decode_global = paddr[15:12] == 4'd0;
  assign decode_carrier = window - 5'd2;
  assign decode_carrier_hit = !decode_global && decode_carrier < 5'(CARRIERS);
  assign decode_ctx = decode_carrier_hit && paddr[10];
  assign decode_bank = paddr[9:7];

  always_comb begin
    decode_kind = NZC_REG_NONE;
    if (decode_global) begin
      decode_kind = nzc_global_kind(paddr[11:2]);
    end else if (decode_carrier_hit && !paddr[10]) begin
      decode_kind = nzc_carrier_kind(paddr[9:2]);
    end
  end

  always_comb begin
    if (decode_ctx) begin
      decode_error = decode_bank > 3'(NZC_BANK_FRAME) ||
          (decode_bank == 3'(NZC_BANK_EQ) && !NZC_HAS_EQ);
    end else begin
      decode_error = decode_kind == NZC_REG_NONE || (pwrite && decode_kind == NZC_REG_RO);
    end
  end

  // read data of flop registers, sampled in the first cycle of the access
  logic [31:0] global_rdata;
  logic [CARRIERS-1:0][31:0] carrier_rdata;
  logic [31:0] decode_rdata;

  always_comb begin
    decode_rdata = '0;
    if (!pwrite) begin
      if (decode_global) begin
        decode_rdata = global_rdata;
      end else if (decode_carrier_hit) begin
        decode_rdata = carrier_rdata[INDEX_W'(decode_carrier)];
      end
    end
  end

  // access state
  logic setup_valid_q;
  logic access_write_q;
  logic access_global_q;
  logic access_ctx_q;
  logic [INDEX_W-1:0] access_carrier_q;
  logic [9:0] access_index_q;
  logic [NZC_CTX_BANK_W-1:0] access_bank_q;
  logic [3:0] access_word_q;
  logic access_half_q;
  logic [31:0] access_wdata_q;
  logic [3:0] access_strb_q;
  logic access_error_q;
  logic [31:0] access_rdata_q;
  ctx_state_e ctx_state_q;
  logic [31:0] ctx_rdata_q;
  logic ctx_err_q;
  logic capture;
  logic access;
  logic access_refuse;
  logic access_done;
  logic host_write;
  logic response_q;
  logic response_error_q;
  logic [31:0] response_rdata_q;
  logic commit_write_q;
  logic [CARRIERS-1:0] carrier_refuse;
  logic [CARRIERS-1:0] carrier_pending;

  assign capture = psel && !setup_valid_q;
  assign access  = psel && penable && setup_valid_q;

  always_comb begin
    access_refuse = 1'b0;
    if (access_ctx_q) begin
      access_refuse = access_write_q && carrier_pending[access_carrier_q];
    end else if (!access_global_q) begin
      access_refuse = access_write_q && carrier_refuse[access_carrier_q];
    end
  end

  // the response is decided in the first ready access cycle and driven from flops in the next
  always_comb begin
    if (access_ctx_q && !access_error_q && !access_refuse) begin
      access_done = access && !response_q && ctx_state_q == CTX_DONE;
    end else begin
      access_done = access && !response_q;
    end
  end

  // a flop write lands in the cycle in which the transfer completes
  assign host_write = response_q && commit_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid_q <= 1'b0;
      access_write_q <= 1'b0;
      access_global_q <= 1'b0;
      access_ctx_q <= 1'b0;
      access_carrier_q <= '0;
      access_index_q <= '0;
      access_error_q <= 1'b0;
    end else if (capture) begin
      setup_valid_q <= 1'b1;
      access_write_q <= pwrite;
      access_global_q <= decode_global;
      access_ctx_q <= decode_ctx;
      access_carrier_q <= INDEX_W'(decode_carrier);
      access_index_q <= decode_global ? paddr[11:2] : {2'd0, paddr[9:2]};
      access_error_q <= decode_error;
    end else if (response_q) begin
      setup_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      access_bank_q  <= decode_bank;
      access_word_q  <= paddr[6:3];
      access_half_q  <= paddr[2];
      access_wdata_q <= pwdata;
      access_strb_q  <= pstrb;
      access_rdata_q <= decode_rdata;
    end
  end

  // context store access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state_q <= CTX_IDLE;
      ctx_err_q   <= 1'b0;
    end else begin
      case (ctx_state_q)
        CTX_IDLE: begin
          if (access && !response_q && access_ctx_q && !access_error_q && !access_refuse) begin
            ctx_state_q <= CTX_REQ;
          end
        end
        CTX_REQ: begin
          if (ctx_regs_req_ready) begin
            ctx_state_q <= CTX_WAIT;
          end
        end
        CTX_WAIT: begin
          if (ctx_regs_rsp_valid) begin
            ctx_state_q <= CTX_DONE;
            ctx_err_q   <= ctx_regs_rsp.err;
          end
        end
        default: begin
          ctx_state_q <= CTX_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_state_q == CTX_WAIT && ctx_regs_rsp_valid) begin
      ctx_rdata_q <= ctx_regs_rsp.rdata;
    end
  end

  assign regs_ctx_req_valid = ctx_state_q == CTX_REQ;
  assign regs_ctx_req = '{
          write: access_write_q,
          carrier: NZC_CARRIER_W'(access_carrier_q),
          bank: nzc_bank_e'(access_bank_q),
          word: {1'b0, access_word_q},
          half: access_half_q,
          wdata: access_wdata_q,
          strb: access_strb_q
      };

  // modulation code written to the shadow
  logic mod_write;
  // only the modulation field of the written half is checked
  /* verilator lint_off UNUSEDSIGNAL */
  nzc_mf_cfg_job_t mod_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mod_word = nzc_mf_cfg_job_t'({32'd0, access_wdata_q});

  assign mod_write = regs_ctx_req_valid && ctx_regs_req_ready && access_write_q &&
      access_bank_q == NZC_MOD_BANK && access_word_q == NZC_MOD_WORD &&
      access_half_q == NZC_MOD_HALF && access_strb_q[0];

  // apb response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_q <= 1'b0;
      response_error_q <= 1'b0;
      response_rdata_q <= '0;
      commit_write_q <= 1'b0;
    end else begin
      response_q <= access_done;
      response_error_q <= access_done &&
          (access_error_q || access_refuse || (access_ctx_q && ctx_err_q));
      commit_write_q <= access_done && access_write_q && !access_ctx_q && !access_error_q &&
          !access_refuse;
      response_rdata_q <= '0;
      if (access_done && !access_write_q && !access_error_q) begin
        response_rdata_q <= access_ctx_q ? ctx_rdata_q : access_rdata_q;
      end
    end
  end

  // gated with the reset so that no transfer completes in reset, even before the flops are cleared
  assign pready  = response_q && rst_n;
  assign pslverr = response_error_q && rst_n;
  assign prdata  = response_rdata_q;

  // global registers
  logic global_write;
  logic [1:0] irq_raw_q;
  logic [1:0] irq_enable_q;
  logic [31:0] ingest_cfg_q;
  logic [3:0] sched_window_q;
  logic [31:0] wait_bound_q;
  logic [6:0] axi_cfg_q;
  logic [NZC_TS_W-1:0] timestamp_q;
  logic clear_q;
  logic [1:0] irq_set;
  logic [1:0] irq_clear;
  logic [CARRIERS-1:0] carrier_irq;
  logic [NZC_SAT_SOURCES-1:0][NZC_COUNT_W-1:0] sat_count_q;
  logic clear_write;

  assign global_write = host_write && access_global_q;

  // the clear flop is loaded with the response, so the units clear at the end of the cycle in which
  // the write completes and a read in the next transfer sees 0
  assign clear_write = access_done && access_write_q && access_global_q && !access_error_q &&
      access_index_q == NZC_G_CLEAR && access_strb_q[0] && access_wdata_q[0];

  always_comb begin
    irq_set   = {sched_regs_overrun, ingest_regs_gap};
    irq_clear = '0;
    if (global_write && access_index_q == NZC_G_IRQ_RAW) begin
      irq_clear = 2'(merge('0, access_wdata_q, access_strb_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_raw_q <= '0;
      irq_enable_q <= '0;
      ingest_cfg_q <= INGEST_RESET;
      sched_window_q <= '0;
      wait_bound_q <= WAIT_BOUND_RESET;
      axi_cfg_q <= AXI_RESET;
      timestamp_q <= '0;
      clear_q <= 1'b0;
    end else begin
      irq_raw_q <= (irq_raw_q & ~irq_clear) | irq_set;
      clear_q   <= clear_write;
      if (global_write) begin
        case (access_index_q)
          NZC_G_IRQ_ENABLE: begin
            irq_enable_q <= 2'(merge(32'(irq_enable_q), access_wdata_q, access_strb_q));
          end
          NZC_G_INGEST_CFG: begin
            ingest_cfg_q <= merge(ingest_cfg_q, access_wdata_q, access_strb_q) & INGEST_MASK;
          end
          NZC_G_SCHED_CFG: begin
            sched_window_q <= 4'(merge(32'(sched_window_q), access_wdata_q, access_strb_q));
          end
          NZC_G_SCHED_WAIT_BOUND: begin
            wait_bound_q <= merge(wait_bound_q, access_wdata_q, access_strb_q);
          end
          NZC_G_AXI_CFG: begin
            axi_cfg_q <= 7'(merge(32'(axi_cfg_q), access_wdata_q, access_strb_q));
          end
          NZC_G_TIMESTAMP_CAPTURE: timestamp_q <= ingest_all_timestamp;
          default: begin
          end
        endcase
      end
    end
  end

  assign regs_all_clear = clear_q;
  assign regs_ingest_cfg = '{
          dc_enable: ingest_cfg_q[0],
          dc_shift: ingest_cfg_q[7:4],
          power_window_log2: ingest_cfg_q[12:8],
          ovr_level: ingest_cfg_q[31:16]
      };
  assign regs_sched_cfg = '{window_log2: sched_window_q, wait_bound: wait_bound_q};
  assign regs_dma_axi_cfg = '{awcache: axi_cfg_q[3:0], awprot: axi_cfg_q[6:4]};

  // saturation counters, one per source
  logic [NZC_SAT_SOURCES-1:0][SAT_SUM_W-1:0] sat_sum;
  logic [NZC_SAT_SOURCES-1:0][SAT_SUM_W-1:0] sat_sum_s1;

  always_comb begin
    for (int unsigned source = 0; source < NZC_SAT_SOURCES; source++) begin
      sat_sum[source] = '0;
      for (int unsigned engine = 0; engine < NZC_NUM_ENGINES; engine++) begin
        sat_sum[source] = sat_sum[source] + SAT_SUM_W'(engine_regs_sat[engine][source]);
      end
    end
    sat_sum[NZC_SAT_INGEST] = sat_sum[NZC_SAT_INGEST] + SAT_SUM_W'(ingest_regs_sat);
    for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
      sat_sum[NZC_SAT_TUNER] = sat_sum[NZC_SAT_TUNER] + SAT_SUM_W'(tuner_regs_sat[carrier]);
    end
  end

  logic [NZC_SAT_SOURCES-1:0][NZC_COUNT_W:0] sat_total;

  always_comb begin
    for (int unsigned source = 0; source < NZC_SAT_SOURCES; source++) begin
      sat_total[source] = {1'b0, sat_count_q[source]} + (NZC_COUNT_W + 1)'(sat_sum_s1[source]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_sum_s1  <= '0;
      sat_count_q <= '0;
    end else begin
      sat_sum_s1 <= sat_sum;
      for (int unsigned source = 0; source < NZC_SAT_SOURCES; source++) begin
        if (clear_q) begin
          sat_count_q[source] <= '0;
        end else if (sat_total[source][NZC_COUNT_W]) begin
          sat_count_q[source] <= '1;
        end else begin
          sat_count_q[source] <= sat_total[source][NZC_COUNT_W-1:0];
        end
      end
    end
  end

  always_comb begin
    global_rdata = '0;
    case (paddr[11:2])
      NZC_G_ID: global_rdata = NZC_ID;
      NZC_G_VERSION: global_rdata = NZC_VERSION;
      NZC_G_BUILD: global_rdata = BUILD_WORD;
      NZC_G_IRQ_RAW: global_rdata = 32'(irq_raw_q);
      NZC_G_IRQ_ENABLE: global_rdata = 32'(irq_enable_q);
      NZC_G_IRQ_STATUS: begin
        global_rdata = {14'd0, irq_raw_q & irq_enable_q, 16'(carrier_irq)};
      end
      NZC_G_INGEST_CFG: global_rdata = ingest_cfg_q;
      NZC_G_INGEST_DC: global_rdata = ingest_regs_stat.dc;
      NZC_G_INGEST_POWER: global_rdata = ingest_regs_stat.power;
      NZC_G_INGEST_OVR_COUNT: global_rdata = ingest_regs_stat.ovr_count;
      NZC_G_INGEST_GAP_COUNT: global_rdata = ingest_regs_stat.gap_count;
      NZC_G_SCHED_CFG: global_rdata = 32'(sched_window_q);
      NZC_G_SCHED_WAIT_BOUND: global_rdata = wait_bound_q;
      NZC_G_SCHED_BUSY0: global_rdata = sched_regs_stat.busy[0];
      NZC_G_SCHED_BUSY1: global_rdata = sched_regs_stat.busy[1];
      NZC_G_SCHED_WINDOW_COUNT: global_rdata = sched_regs_stat.window_count;
      NZC_G_SCHED_LONGEST_WAIT: global_rdata = sched_regs_stat.longest_wait;
      NZC_G_SCHED_LATE_GRANTS: global_rdata = sched_regs_stat.late_grants;
      NZC_G_SCHED_LONG_JOBS: global_rdata = sched_regs_stat.long_jobs;
      NZC_G_TIMESTAMP_LO: global_rdata = timestamp_q[31:0];
      NZC_G_TIMESTAMP_HI: global_rdata = timestamp_q[63:32];
      NZC_G_AXI_CFG: global_rdata = 32'(axi_cfg_q);
      default: begin
        if (paddr[11:2] >= NZC_G_SAT && paddr[11:2] < NZC_G_SAT + 10'(NZC_SAT_SOURCES)) begin
          global_rdata = sat_count_q[3'(paddr[11:2]-NZC_G_SAT)];
        end
      end
    endcase
  end

  // carriers
  logic [CARRIERS-1:0] carrier_write;
  logic [CARRIERS-1:0] carrier_mod_valid;

  always_comb begin
    carrier_write = '0;
    carrier_mod_valid = '0;
    if (host_write && !access_global_q) begin
      carrier_write[access_carrier_q] = 1'b1;
    end
    if (mod_write) begin
      carrier_mod_valid[access_carrier_q] = 1'b1;
    end
  end

  for (genvar carrier = 0; carrier < CARRIERS; carrier++) begin : g_carrier
    logic status_valid;
    nzc_eng_status_t status;

    // engine 1 wins if both report the same carrier in one cycle
    always_comb begin
      status_valid = 1'b0;
      status = engine_regs_status[0];
      for (int unsigned engine = 0; engine < NZC_NUM_ENGINES; engine++) begin
        if (engine_regs_status_valid[engine] &&
            engine_regs_status[engine].carrier == NZC_CARRIER_W'(carrier)) begin
          status_valid = 1'b1;
          status = engine_regs_status[engine];
        end
      end
    end

    nzc_regs_carrier #(
        .NZC_HAS_OQPSK(NZC_HAS_OQPSK)
    ) u_carrier (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .host_carrier_write      (carrier_write[carrier]),
        .host_carrier_wr_index   (access_index_q[7:0]),
        .host_carrier_wdata      (access_wdata_q),
        .host_carrier_strb       (access_strb_q),
        .host_carrier_rd_index   (paddr[9:2]),
        .carrier_host_rdata      (carrier_rdata[carrier]),
        .carrier_host_refuse     (carrier_refuse[carrier]),
        .carrier_host_pending    (carrier_pending[carrier]),
        .host_carrier_mod_valid  (carrier_mod_valid[carrier]),
        .host_carrier_mod        (mod_word.modulation),
        .regs_tuner_cfg          (regs_tuner_cfg[carrier]),
        .regs_tuner_epoch        (regs_tuner_epoch[carrier]),
        .tuner_regs_stat         (tuner_regs_stat[carrier]),
        .regs_buf_cfg            (regs_buf_cfg[carrier]),
        .regs_buf_epoch          (regs_buf_epoch[carrier]),
        .buf_regs_stat           (buf_regs_stat[carrier]),
        .buf_regs_overflow       (buf_regs_overflow[carrier]),
        .sched_regs_jobs         (sched_regs_jobs[carrier]),
        .regs_ctx_flip           (regs_ctx_flip[carrier]),
        .ctx_regs_flip_done      (ctx_regs_flip_done[carrier]),
        .ctx_regs_cfg_error      (ctx_regs_cfg_error[carrier]),
        .ctx_regs_stat           (ctx_regs_stat[carrier]),
        .engine_regs_status_valid(status_valid),
        .engine_regs_status      (status),
        .regs_dma_ring           (regs_dma_ring[carrier]),
        .regs_dma_rd_idx         (regs_dma_rd_idx[carrier]),
        .regs_dma_start          (regs_dma_start[carrier]),
        .regs_dma_restart        (regs_dma_restart[carrier]),
        .dma_regs_stat           (dma_regs_stat[carrier]),
        .dma_regs_error          (dma_regs_error[carrier]),
        .dma_regs_frame          (dma_regs_frame[carrier]),
        .carrier_host_irq        (carrier_irq[carrier])
    );
  end

  // interrupt
  logic irq_q;
  logic [4:0] unused_pprot_paddr;
  logic unused_ready;

  // protection and byte address bits are ignored
  assign unused_pprot_paddr = {pprot, paddr[1:0]};
  assign unused_ready = ctx_all_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_raw_q & irq_enable_q) || |carrier_irq;
    end
  end

  assign irq = irq_q;

endmodule
