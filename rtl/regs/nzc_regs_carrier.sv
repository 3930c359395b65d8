module nzc_regs_carrier
  import nzc_pkg::*;
  import nzc_regs_pkg::*;
#(
    parameter bit NZC_HAS_OQPSK = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // host access
    input  logic        host_carrier_write,
    input  logic [ 7:0] host_carrier_wr_index,
    input  logic [31:0] host_carrier_wdata,
    input  logic [ 3:0] host_carrier_strb,
    input  logic [ 7:0] host_carrier_rd_index,
    output logic [31:0] carrier_host_rdata,
    output logic        carrier_host_refuse,
    output logic        carrier_host_pending,
    input  logic        host_carrier_mod_valid,
    input  logic [ 2:0] host_carrier_mod,

    // tuner and buffer
    output nzc_tuner_cfg_t                    regs_tuner_cfg,
    output logic                              regs_tuner_epoch,
    input  nzc_tuner_stat_t                   tuner_regs_stat,
    output nzc_buf_cfg_t                      regs_buf_cfg,
    output logic                              regs_buf_epoch,
    input  nzc_buf_stat_t                     buf_regs_stat,
    input  logic                              buf_regs_overflow,
    input  logic            [NZC_COUNT_W-1:0] sched_regs_jobs,

    // context store
    output logic          regs_ctx_flip,
    input  logic          ctx_regs_flip_done,
    input  logic          ctx_regs_cfg_error,
    input  nzc_ctx_stat_t ctx_regs_stat,

    // engine status of this carrier
    input logic            engine_regs_status_valid,
    input nzc_eng_status_t engine_regs_status,

    // dma
    output nzc_ring_cfg_t                      regs_dma_ring,
    output logic          [NZC_RING_IDX_W-1:0] regs_dma_rd_idx,
    output logic                               regs_dma_start,
    output logic                               regs_dma_restart,
    input  nzc_dma_stat_t                      dma_regs_stat,
    input  logic                               dma_regs_error,
    input  logic                               dma_regs_frame,

    output logic carrier_host_irq
);

  localparam logic [NZC_STEP_W-1:0] STEP_MIN = 32'h4000_0000;
  localparam logic [NZC_STEP_W-1:0] STEP_MAX = 32'h8000_0000;
  localparam logic [NZC_HB_W-1:0] HB_RESET = 4'd1;
  localparam logic [3:0] LOS_WINDOW_RESET = 4'd7;
  localparam int unsigned LOS_COEF_WORDS = NZC_LOS_COEFS / 2;
  // the reset filter passes the output unchanged: centre 1.0 in Q2.14, every other tap zero
  localparam logic [NZC_LOS_COEFS-1:0][NZC_LOS_COEF_W-1:0] LOS_COEF_RESET = {
    16'h4000, {(NZC_LOS_COEFS - 1) {16'h0000}}
  };
  localparam int unsigned BASE_LOW_W = 8;

  typedef struct packed {
    logic [NZC_NCO_W-1:0] freq;
    logic [NZC_HB_W-1:0] hb_count;
    logic [3:0] gain_shift;
    logic [3:0] los_window_log2;
    logic [NZC_LOS_LEVEL_W-1:0] los_assert;
    logic [NZC_LOS_LEVEL_W-1:0] los_release;
    logic [NZC_LOS_COEFS-1:0][NZC_LOS_COEF_W-1:0] los_coef;
    logic [NZC_STEP_W-1:0] step;
    logic [NZC_AXI_ADDR_W-1:BASE_LOW_W] base;
    logic [NZC_RING_IDX_W-1:0] slots;
    logic [NZC_STRIDE_W-1:0] stride;
  } shadow_t;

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

  shadow_t shadow_q;
  nzc_tuner_cfg_t tuner_q;
  nzc_buf_cfg_t buf_q;
  nzc_ring_cfg_t ring_q;
  logic [NZC_RING_IDX_W-1:0] rd_idx_q;
  logic pending_q;
  logic flip_q;
  logic error_q;
  logic [2:0] mod_q;
  logic tuner_epoch_q;
  logic dma_start_q;
  logic dma_restart_q;
  nzc_lock_t lock_q;
  logic [15:0] snr_q;
  logic los_q;
  logic [NZC_IRQ_CAUSES-1:0] irq_raw_q;
  logic [NZC_IRQ_CAUSES-1:0] irq_enable_q;

  // command checks
  nzc_cmd_e command;
  logic hb_ok;
  logic step_ok;
  logic ring_ok;
  logic mod_ok;
  logic command_ok;

  assign command = host_carrier_strb[0] ? nzc_cmd_e'(host_carrier_wdata[2:0]) : NZC_CMD_NONE;
  assign hb_ok   = shadow_q.hb_count != '0 && shadow_q.hb_count <= NZC_HB_W'(NZC_HB_MAX);
  assign step_ok = shadow_q.step >= STEP_MIN && shadow_q.step <= STEP_MAX;
  assign ring_ok = shadow_q.slots >= NZC_RING_IDX_W'(2) && shadow_q.stride != '0;
  assign mod_ok  = mod_q <= 3'(NZC_MOD_8PSK) && (NZC_HAS_OQPSK || mod_q != 3'(NZC_MOD_OQPSK));

  always_comb begin
    case (command)
      NZC_CMD_START: command_ok = hb_ok && step_ok && ring_ok && mod_ok;
      NZC_CMD_RETUNE: command_ok = hb_ok && step_ok && mod_ok;
      NZC_CMD_UPDATE: command_ok = mod_ok;
      NZC_CMD_STOP, NZC_CMD_DMA_RESTART: command_ok = 1'b1;
      default: command_ok = 1'b0;
    endcase
  end

  always_comb begin
    case (nzc_carrier_kind(
        host_carrier_wr_index
    ))
      NZC_REG_SH: carrier_host_refuse = pending_q;
      NZC_REG_CMD: carrier_host_refuse = pending_q || !command_ok;
      default: carrier_host_refuse = 1'b0;
    endcase
  end

  // shadow set and software read index
  logic write_en;

  assign write_en = host_carrier_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '{
          freq: '0,
          hb_count: HB_RESET,
          gain_shift: '0,
          los_window_log2: LOS_WINDOW_RESET,
          los_assert: '0,
          los_release: '0,
          los_coef: LOS_COEF_RESET,
          step: STEP_MIN,
          base: '0,
          slots: '0,
          stride: '0
      };
      rd_idx_q <= '0;
      irq_enable_q <= '0;
      mod_q <= 3'(NZC_MOD_BPSK);
    end else begin
      if (write_en) begin
        case (host_carrier_wr_index)
          NZC_C_TUNER_FREQ: begin
            shadow_q.freq <= merge(shadow_q.freq, host_carrier_wdata, host_carrier_strb);
          end
          NZC_C_TUNER_CTRL: begin
            {shadow_q.los_window_log2, shadow_q.gain_shift, shadow_q.hb_count} <= 12'(merge(
                {
                  20'd0, shadow_q.los_window_log2, shadow_q.gain_shift, shadow_q.hb_count
                },
                host_carrier_wdata,
                host_carrier_strb
            ));
          end
          NZC_C_TUNER_LOS: begin
            {shadow_q.los_release, shadow_q.los_assert} <= merge(
                {shadow_q.los_release, shadow_q.los_assert}, host_carrier_wdata, host_carrier_strb);
          end
          NZC_C_BUF_STEP: begin
            shadow_q.step <= merge(shadow_q.step, host_carrier_wdata, host_carrier_strb);
          end
          NZC_C_DMA_BASE_LO: begin
            shadow_q.base[31:BASE_LOW_W] <=
                24'(merge({shadow_q.base[31:BASE_LOW_W], 8'd0}, host_carrier_wdata,
                          host_carrier_strb) >> BASE_LOW_W);
          end
          NZC_C_DMA_BASE_HI: begin
            shadow_q.base[NZC_AXI_ADDR_W-1:32] <=
                8'(merge({24'd0, shadow_q.base[NZC_AXI_ADDR_W-1:32]}, host_carrier_wdata,
                         host_carrier_strb));
          end
          NZC_C_DMA_RING: begin
            {shadow_q.stride, shadow_q.slots} <= 28'(merge({4'd0, shadow_q.stride, shadow_q.slots},
                                                           host_carrier_wdata, host_carrier_strb));
          end
          NZC_C_DMA_RD_IDX: begin
            rd_idx_q <= 16'(merge({16'd0, rd_idx_q}, host_carrier_wdata, host_carrier_strb));
          end
          NZC_C_IRQ_ENABLE: begin
            irq_enable_q <=
                NZC_IRQ_CAUSES'(merge(32'(irq_enable_q), host_carrier_wdata, host_carrier_strb));
          end
          default: begin
            for (int unsigned word = 0; word < LOS_COEF_WORDS; word++) begin
              if (host_carrier_wr_index == NZC_C_TUNER_LOS_COEF + 8'(word)) begin
                shadow_q.los_coef[2*word+:2] <=
                    merge(shadow_q.los_coef[2*word+:2], host_carrier_wdata, host_carrier_strb);
              end
            end
          end
        endcase
      end
      if (host_carrier_mod_valid) begin
        mod_q <= host_carrier_mod;
      end
    end
  end

  // commands
  logic command_en;

  assign command_en = write_en && host_carrier_wr_index == NZC_C_CMD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tuner_q <= '{
          enable: 1'b0,
          freq: '0,
          hb_count: HB_RESET,
          gain_shift: '0,
          los_window_log2: LOS_WINDOW_RESET,
          los_assert: '0,
          los_release: '0,
          los_coef: LOS_COEF_RESET
      };
      buf_q <= '{enable: 1'b0, hb_count: HB_RESET, step: STEP_MIN};
      ring_q <= '0;
      pending_q <= 1'b0;
      flip_q <= 1'b0;
      error_q <= 1'b0;
      tuner_epoch_q <= 1'b0;
      dma_start_q <= 1'b0;
      dma_restart_q <= 1'b0;
    end else begin
      tuner_epoch_q <= 1'b0;
      dma_start_q   <= 1'b0;
      dma_restart_q <= 1'b0;

      if (command_en) begin
        case (command)
          NZC_CMD_START, NZC_CMD_RETUNE: begin
            tuner_q.freq <= shadow_q.freq;
            tuner_q.hb_count <= shadow_q.hb_count;
            tuner_q.gain_shift <= shadow_q.gain_shift;
            tuner_q.los_window_log2 <= shadow_q.los_window_log2;
            tuner_q.los_assert <= shadow_q.los_assert;
            tuner_q.los_release <= shadow_q.los_release;
            tuner_q.los_coef <= shadow_q.los_coef;
            buf_q.hb_count <= shadow_q.hb_count;
            buf_q.step <= shadow_q.step;
            tuner_epoch_q <= 1'b1;
            pending_q <= 1'b1;
            flip_q <= 1'b1;
            if (command == NZC_CMD_START) begin
              tuner_q.enable <= 1'b1;
              buf_q.enable <= 1'b1;
              ring_q <= '{
                  base: {shadow_q.base, 8'd0},
                  slots: shadow_q.slots,
                  stride: shadow_q.stride
              };
              dma_start_q <= 1'b1;
              error_q <= 1'b0;
            end
          end
          NZC_CMD_UPDATE: begin
            pending_q <= 1'b1;
            flip_q <= 1'b1;
          end
          NZC_CMD_STOP: begin
            tuner_q.enable <= 1'b0;
            buf_q.enable   <= 1'b0;
          end
          NZC_CMD_DMA_RESTART: begin
            dma_restart_q <= 1'b1;
          end
          default: begin
          end
        endcase
      end

      if (ctx_regs_flip_done) begin
        pending_q <= 1'b0;
        flip_q <= 1'b0;
      end

      // a configuration error stops the carrier and cancels its command
      if (ctx_regs_cfg_error) begin
        tuner_q.enable <= 1'b0;
        buf_q.enable <= 1'b0;
        pending_q <= 1'b0;
        flip_q <= 1'b0;
        error_q <= 1'b1;
      end
    end
  end

  assign regs_tuner_cfg = tuner_q;
  assign regs_tuner_epoch = tuner_epoch_q;
  assign regs_buf_cfg = buf_q;
  assign regs_buf_epoch = tuner_epoch_q;
  assign regs_ctx_flip = flip_q;
  assign regs_dma_ring = ring_q;
  assign regs_dma_rd_idx = rd_idx_q;
  assign regs_dma_start = dma_start_q;
  assign regs_dma_restart = dma_restart_q;
  assign carrier_host_pending = pending_q;

  // status and interrupt causes
  logic [NZC_IRQ_CAUSES-1:0] irq_set;
  logic [NZC_IRQ_CAUSES-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[NZC_IRQ_FRAME] = dma_regs_frame;
    irq_set[NZC_IRQ_LOS] = tuner_regs_stat.los != los_q;
    irq_set[NZC_IRQ_SLIP] = engine_regs_status_valid && engine_regs_status.evt.slip;
    irq_set[NZC_IRQ_TIMING_UNLOCK] = engine_regs_status_valid &&
        engine_regs_status.evt.timing_unlock;
    irq_set[NZC_IRQ_FRAME_LOSS] = engine_regs_status_valid && engine_regs_status.evt.frame_loss;
    irq_set[NZC_IRQ_EQ_RESET] = engine_regs_status_valid && engine_regs_status.evt.eq_reset;
    irq_set[NZC_IRQ_CTX_ERROR] = ctx_regs_cfg_error ||
        (engine_regs_status_valid && engine_regs_status.evt.ctx_error);
    irq_set[NZC_IRQ_DMA_ERROR] = dma_regs_error;
    irq_set[NZC_IRQ_OVERFLOW] = buf_regs_overflow;
    irq_clear = '0;
    if (write_en && host_carrier_wr_index == NZC_C_IRQ_RAW) begin
      irq_clear = NZC_IRQ_CAUSES'(merge('0, host_carrier_wdata, host_carrier_strb));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_raw_q <= '0;
      lock_q <= '0;
      snr_q <= '0;
      los_q <= 1'b0;
    end else begin
      irq_raw_q <= (irq_raw_q & ~irq_clear) | irq_set;
      los_q <= tuner_regs_stat.los;
      if (engine_regs_status_valid) begin
        lock_q <= engine_regs_status.lock;
        snr_q  <= engine_regs_status.snr;
      end
    end
  end

  assign carrier_host_irq = |(irq_raw_q & irq_enable_q);

  // read back
  logic [NZC_CARRIER_W:0] unused_status;

  assign unused_status = {ctx_regs_stat.cfg_error, engine_regs_status.carrier};

  always_comb begin
    carrier_host_rdata = '0;
    case (host_carrier_rd_index)
      NZC_C_TUNER_FREQ: carrier_host_rdata = shadow_q.freq;
      NZC_C_TUNER_CTRL: begin
        carrier_host_rdata = 32'({
          shadow_q.los_window_log2, shadow_q.gain_shift, shadow_q.hb_count
        });
      end
      NZC_C_TUNER_LOS: carrier_host_rdata = {shadow_q.los_release, shadow_q.los_assert};
      NZC_C_BUF_STEP: carrier_host_rdata = shadow_q.step;
      NZC_C_DMA_BASE_LO: carrier_host_rdata = {shadow_q.base[31:BASE_LOW_W], 8'd0};
      NZC_C_DMA_BASE_HI: carrier_host_rdata = 32'(shadow_q.base[NZC_AXI_ADDR_W-1:32]);
      NZC_C_DMA_RING: carrier_host_rdata = 32'({shadow_q.stride, shadow_q.slots});
      NZC_C_DMA_RD_IDX: carrier_host_rdata = 32'(rd_idx_q);
      NZC_C_STATUS: begin
        carrier_host_rdata = {
          dma_regs_stat.wr_idx,
          8'd0,
          error_q,
          dma_regs_stat.halted,
          lock_q.frame_lock,
          lock_q.carrier_lock,
          lock_q.timing_lock,
          tuner_regs_stat.los,
          pending_q,
          tuner_q.enable
        };
      end
      NZC_C_SNR: carrier_host_rdata = 32'(snr_q);
      NZC_C_TUNER_POWER: carrier_host_rdata = 32'(tuner_regs_stat.power);
      NZC_C_BUF_DROPPED: carrier_host_rdata = buf_regs_stat.dropped_jobs;
      NZC_C_BUF_HIGH_WATER: carrier_host_rdata = 32'(buf_regs_stat.high_water);
      NZC_C_DMA_DROPPED: carrier_host_rdata = dma_regs_stat.dropped_frames;
      NZC_C_CTX_SBE: carrier_host_rdata = ctx_regs_stat.sbe_count;
      NZC_C_CTX_DBE: carrier_host_rdata = ctx_regs_stat.dbe_count;
      NZC_C_JOBS: carrier_host_rdata = sched_regs_jobs;
      NZC_C_IRQ_RAW: carrier_host_rdata = 32'(irq_raw_q);
      NZC_C_IRQ_ENABLE: carrier_host_rdata = 32'(irq_enable_q);
      NZC_C_IRQ_STATUS: carrier_host_rdata = 32'(irq_raw_q & irq_enable_q);
      default: begin
        for (int unsigned word = 0; word < LOS_COEF_WORDS; word++) begin
          if (host_carrier_rd_index == NZC_C_TUNER_LOS_COEF + 8'(word)) begin
            carrier_host_rdata = shadow_q.los_coef[2*word+:2];
          end
        end
      end
    endcase
  end

endmodule
