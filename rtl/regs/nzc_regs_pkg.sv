package nzc_regs_pkg;

  typedef enum logic [2:0] {
    NZC_REG_NONE = 3'd0,
    NZC_REG_RO   = 3'd1,
    NZC_REG_RW   = 3'd2,
    NZC_REG_WO   = 3'd3,
    NZC_REG_W1C  = 3'd4,
    NZC_REG_SH   = 3'd5,
    NZC_REG_CMD  = 3'd6
  } nzc_reg_kind_e;

  // global register word index (byte offset / 4)
  localparam logic [9:0] NZC_G_ID = 10'h000;
  localparam logic [9:0] NZC_G_VERSION = 10'h001;
  localparam logic [9:0] NZC_G_BUILD = 10'h002;
  localparam logic [9:0] NZC_G_IRQ_RAW = 10'h004;
  localparam logic [9:0] NZC_G_IRQ_ENABLE = 10'h005;
  localparam logic [9:0] NZC_G_IRQ_STATUS = 10'h006;
  localparam logic [9:0] NZC_G_INGEST_CFG = 10'h008;
  localparam logic [9:0] NZC_G_INGEST_DC = 10'h009;
  localparam logic [9:0] NZC_G_INGEST_POWER = 10'h00a;
  localparam logic [9:0] NZC_G_INGEST_OVR_COUNT = 10'h00b;
  localparam logic [9:0] NZC_G_INGEST_GAP_COUNT = 10'h00c;
  localparam logic [9:0] NZC_G_SCHED_CFG = 10'h010;
  localparam logic [9:0] NZC_G_SCHED_WAIT_BOUND = 10'h011;
  localparam logic [9:0] NZC_G_SCHED_BUSY0 = 10'h012;
  localparam logic [9:0] NZC_G_SCHED_BUSY1 = 10'h013;
  localparam logic [9:0] NZC_G_SCHED_WINDOW_COUNT = 10'h014;
  localparam logic [9:0] NZC_G_SCHED_LONGEST_WAIT = 10'h015;
  localparam logic [9:0] NZC_G_SCHED_LATE_GRANTS = 10'h016;
  localparam logic [9:0] NZC_G_SCHED_LONG_JOBS = 10'h017;
  localparam logic [9:0] NZC_G_TIMESTAMP_CAPTURE = 10'h018;
  localparam logic [9:0] NZC_G_TIMESTAMP_LO = 10'h019;
  localparam logic [9:0] NZC_G_TIMESTAMP_HI = 10'h01a;
  localparam logic [9:0] NZC_G_AXI_CFG = 10'h01c;
  localparam logic [9:0] NZC_G_CLEAR = 10'h01d;
  localparam logic [9:0] NZC_G_SAT = 10'h020;

  // carrier register word index within the window
  localparam logic [7:0] NZC_C_TUNER_FREQ = 8'h00;
  localparam logic [7:0] NZC_C_TUNER_CTRL = 8'h01;
  localparam logic [7:0] NZC_C_TUNER_LOS = 8'h02;
  localparam logic [7:0] NZC_C_BUF_STEP = 8'h03;
  localparam logic [7:0] NZC_C_DMA_BASE_LO = 8'h04;
  localparam logic [7:0] NZC_C_DMA_BASE_HI = 8'h05;
  localparam logic [7:0] NZC_C_DMA_RING = 8'h06;
  localparam logic [7:0] NZC_C_DMA_RD_IDX = 8'h07;
  localparam logic [7:0] NZC_C_CMD = 8'h08;
  localparam logic [7:0] NZC_C_STATUS = 8'h09;
  localparam logic [7:0] NZC_C_SNR = 8'h0a;
  localparam logic [7:0] NZC_C_TUNER_POWER = 8'h0b;
  localparam logic [7:0] NZC_C_BUF_DROPPED = 8'h10;
  localparam logic [7:0] NZC_C_BUF_HIGH_WATER = 8'h11;
  localparam logic [7:0] NZC_C_DMA_DROPPED = 8'h12;
  localparam logic [7:0] NZC_C_CTX_SBE = 8'h13;
  localparam logic [7:0] NZC_C_CTX_DBE = 8'h14;
  localparam logic [7:0] NZC_C_JOBS = 8'h15;
  localparam logic [7:0] NZC_C_IRQ_RAW = 8'h18;
  localparam logic [7:0] NZC_C_IRQ_ENABLE = 8'h19;
  localparam logic [7:0] NZC_C_IRQ_STATUS = 8'h1a;
  localparam logic [7:0] NZC_C_TUNER_LOS_COEF = 8'h20;
  localparam int unsigned NZC_C_TUNER_LOS_COEF_WORDS = 6;

  // carrier interrupt causes
  localparam int unsigned NZC_IRQ_FRAME = 0;
  localparam int unsigned NZC_IRQ_LOS = 1;
  localparam int unsigned NZC_IRQ_SLIP = 2;
  localparam int unsigned NZC_IRQ_TIMING_UNLOCK = 3;
  localparam int unsigned NZC_IRQ_FRAME_LOSS = 4;
  localparam int unsigned NZC_IRQ_EQ_RESET = 5;
  localparam int unsigned NZC_IRQ_CTX_ERROR = 6;
  localparam int unsigned NZC_IRQ_DMA_ERROR = 7;
  localparam int unsigned NZC_IRQ_OVERFLOW = 8;
  localparam int unsigned NZC_IRQ_CAUSES = 9;

  // modulation field checked by START, RETUNE and UPDATE
  localparam logic [2:0] NZC_MOD_BANK = 3'd0;
  localparam logic [3:0] NZC_MOD_WORD = 4'd0;
  localparam logic NZC_MOD_HALF = 1'b0;

  function automatic nzc_reg_kind_e nzc_global_kind(input logic [9:0] index);
    case (index)
      NZC_G_ID, NZC_G_VERSION, NZC_G_BUILD, NZC_G_IRQ_STATUS, NZC_G_INGEST_DC,
          NZC_G_INGEST_POWER, NZC_G_INGEST_OVR_COUNT, NZC_G_INGEST_GAP_COUNT,
          NZC_G_SCHED_BUSY0, NZC_G_SCHED_BUSY1, NZC_G_SCHED_WINDOW_COUNT,
          NZC_G_SCHED_LONGEST_WAIT, NZC_G_SCHED_LATE_GRANTS, NZC_G_SCHED_LONG_JOBS,
          NZC_G_TIMESTAMP_LO, NZC_G_TIMESTAMP_HI:
      return NZC_REG_RO;
      NZC_G_IRQ_ENABLE, NZC_G_INGEST_CFG, NZC_G_SCHED_CFG, NZC_G_SCHED_WAIT_BOUND, NZC_G_AXI_CFG:
      return NZC_REG_RW;
      NZC_G_IRQ_RAW: return NZC_REG_W1C;
      NZC_G_TIMESTAMP_CAPTURE, NZC_G_CLEAR: return NZC_REG_WO;
      default: begin
        if (index >= NZC_G_SAT && index < NZC_G_SAT + 10'd7) begin
          return NZC_REG_RO;
        end
        return NZC_REG_NONE;
      end
    endcase
  endfunction

  function automatic nzc_reg_kind_e nzc_carrier_kind(input logic [7:0] index);
    case (index)
      NZC_C_TUNER_FREQ, NZC_C_TUNER_CTRL, NZC_C_TUNER_LOS, NZC_C_BUF_STEP, NZC_C_DMA_BASE_LO,
          NZC_C_DMA_BASE_HI, NZC_C_DMA_RING:
      return NZC_REG_SH;
      NZC_C_DMA_RD_IDX, NZC_C_IRQ_ENABLE: return NZC_REG_RW;
      NZC_C_CMD: return NZC_REG_CMD;
      NZC_C_IRQ_RAW: return NZC_REG_W1C;
      NZC_C_STATUS, NZC_C_SNR, NZC_C_TUNER_POWER, NZC_C_BUF_DROPPED, NZC_C_BUF_HIGH_WATER,
          NZC_C_DMA_DROPPED, NZC_C_CTX_SBE, NZC_C_CTX_DBE, NZC_C_JOBS, NZC_C_IRQ_STATUS:
      return NZC_REG_RO;
      default: begin
        if (index >= NZC_C_TUNER_LOS_COEF &&
            index < NZC_C_TUNER_LOS_COEF + 8'(NZC_C_TUNER_LOS_COEF_WORDS)) begin
          return NZC_REG_SH;
        end
        return NZC_REG_NONE;
      end
    endcase
  endfunction

endpackage
