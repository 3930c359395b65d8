module nzc_dma_alloc
  import nzc_pkg::*;
  import nzc_dma_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS,
    localparam int unsigned CARRIER_IDX_W = NZC_NUM_CARRIERS > 1 ? $clog2(NZC_NUM_CARRIERS) : 1,
    localparam int unsigned STAGE_ADDR_W = CARRIER_IDX_W + 1 + NZC_DMA_BEAT_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // entries in job order
    input  logic         order_alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  nzc_eng_out_t order_alloc_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         alloc_order_ready,

    // ring configuration and commands
    input nzc_ring_cfg_t [NZC_NUM_CARRIERS-1:0]                     regs_dma_ring,
    input logic          [NZC_NUM_CARRIERS-1:0][NZC_RING_IDX_W-1:0] regs_dma_rd_idx,
    input logic          [NZC_NUM_CARRIERS-1:0]                     regs_dma_start,
    input logic          [NZC_NUM_CARRIERS-1:0]                     regs_dma_restart,
    input logic                                                     regs_dma_clear,

    // response tracker
    input  logic [NZC_NUM_CARRIERS-1:0]                     track_alloc_halted,
    input  logic [NZC_NUM_CARRIERS-1:0][NZC_RING_IDX_W-1:0] track_alloc_wr_idx,
    input  logic [NZC_NUM_CARRIERS-1:0]                     track_alloc_idle,
    input  logic [NZC_NUM_CARRIERS-1:0]                     track_alloc_full,
    output logic                                            alloc_track_apply_valid,
    output logic [   CARRIER_IDX_W-1:0]                     alloc_track_apply_carrier,
    output logic                                            alloc_track_apply_start,

    // staging ram write
    output logic                      alloc_axi_beat_valid,
    output logic [  STAGE_ADDR_W-1:0] alloc_axi_beat_addr,
    output logic [NZC_AXI_DATA_W-1:0] alloc_axi_beat_data,

    // bursts and records
    output logic                                alloc_axi_desc_valid,
    input  logic                                axi_alloc_desc_ready,
    output nzc_dma_desc_t                       alloc_axi_desc,
    output logic                                alloc_axi_rec_valid,
    input  logic                                axi_alloc_rec_ready,
    output nzc_dma_record_t                     alloc_axi_rec,
    input  logic                                axi_alloc_release_valid,
    input  logic            [CARRIER_IDX_W-1:0] axi_alloc_release_carrier,
    input  logic                                axi_alloc_release_bsel,

    // status
    output logic [NZC_NUM_CARRIERS-1:0][NZC_COUNT_W-1:0] alloc_regs_dropped
);

  localparam int unsigned CARRIERS = NZC_NUM_CARRIERS;
  localparam int unsigned OFF_W = NZC_DMA_OFF_W;
  localparam int unsigned BEAT_W = NZC_DMA_BEAT_IDX_W;
  localparam int unsigned DATA_W = NZC_AXI_DATA_W;
  localparam int unsigned STRB_W = NZC_AXI_STRB_W;
  localparam logic [OFF_W-1:0] PAYLOAD_OFFSET = OFF_W'(NZC_DMA_PAYLOAD_OFFSET);
  localparam logic [BEAT_W-1:0] FIRST_BEAT = BEAT_W'(NZC_DMA_FIRST_BEAT);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(NZC_DMA_BLOCK_BEATS - 1);
  localparam logic [NZC_COUNT_W-1:0] COUNT_MAX = '1;

  // per-carrier frame and ring state
  typedef struct packed {
    nzc_dma_frame_e cur_state;
    nzc_dma_frame_e wait_state;
    logic [NZC_RING_IDX_W-1:0] cur_slot;
    logic [NZC_RING_IDX_W-1:0] wait_slot;
    logic [OFF_W-1:0] off;
    logic bsel;
    logic [NZC_RING_IDX_W-1:0] alloc;
  } carrier_state_t;

  carrier_state_t [CARRIERS-1:0] state_q;
  logic [CARRIERS-1:0][DATA_W-1:0] part_q;
  logic [CARRIERS-1:0][1:0] busy_q;
  logic [CARRIERS-1:0] start_pending_q;
  logic [CARRIERS-1:0] restart_pending_q;
  logic [CARRIERS-1:0][NZC_COUNT_W-1:0] rec_dropped_q;
  logic [CARRIERS-1:0][NZC_COUNT_W-1:0] stat_dropped_q;
  nzc_out_rec_lo_t rec_lo_q;

  // entry decode, job seq and padding are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CARRIER_IDX_W-1:0] carrier;
  nzc_out_llr_t entry_llr;
  nzc_out_rec_hi_t entry_hi;
  carrier_state_t state;
  nzc_ring_cfg_t ring;
  /* verilator lint_on UNUSEDSIGNAL */
  logic halted;
  nzc_dma_frame_e cur_eff;
  nzc_dma_frame_e wait_eff;
  logic [OFF_W-1:0] slot_end;

  assign carrier = CARRIER_IDX_W'(order_alloc_entry.carrier);
  assign entry_llr = nzc_out_llr_t'(order_alloc_entry.data);
  assign entry_hi = nzc_out_rec_hi_t'(order_alloc_entry.data);
  assign state = state_q[carrier];
  assign ring = regs_dma_ring[carrier];
  assign halted = track_alloc_halted[carrier];
  assign cur_eff = halted && state.cur_state == NZC_DMA_FRAME_SLOT ?
      NZC_DMA_FRAME_DROP : state.cur_state;
  assign wait_eff = halted && state.wait_state == NZC_DMA_FRAME_SLOT ?
      NZC_DMA_FRAME_DROP : state.wait_state;
  assign slot_end = {ring.stride, 8'h00};

  // entry processing
  carrier_state_t state_next;
  logic [DATA_W-1:0] part_next;
  logic beat_write;
  logic [BEAT_W-1:0] beat_idx;
  logic [DATA_W-1:0] beat_data;
  logic beat_bsel;
  logic desc_valid;
  nzc_dma_desc_t desc;
  logic rec_valid;
  nzc_dma_record_t rec;
  logic apply;
  logic apply_start;
  logic drop;
  logic rec_clear;
  logic lo_hold;

  logic [OFF_W-1:0] place_off;
  logic [DATA_W-1:0] place_part;
  logic place_bsel;
  logic [OFF_W-1:0] room;
  logic [1:0] place_count;
  logic [2*DATA_W-1:0] window;
  logic [BEAT_W:0] place_end;
  logic [NZC_RING_IDX_W-1:0] alloc_base;
  logic [NZC_RING_IDX_W-1:0] alloc_step;
  logic full;
  logic place;

  always_comb begin
    state_next = state;
    part_next = part_q[carrier];
    beat_write = 1'b0;
    beat_idx = state.off[BEAT_W+3:4];
    beat_data = part_q[carrier];
    beat_bsel = state.bsel;
    desc_valid = 1'b0;
    desc = '0;
    desc.carrier = NZC_CARRIER_W'(carrier);
    desc.bsel = state.bsel;
    rec_valid = 1'b0;
    rec = '0;
    apply = 1'b0;
    apply_start = 1'b0;
    drop = 1'b0;
    rec_clear = 1'b0;
    lo_hold = 1'b0;
    place = 1'b0;
    place_off = state.off;
    place_part = part_q[carrier];
    place_bsel = state.bsel;
    alloc_base = state.alloc;
    alloc_step = '0;
    full = 1'b0;

    case (order_alloc_entry.kind)
      NZC_OUT_LLR: begin
        if (entry_llr.frame_start) begin
          apply = (start_pending_q[carrier] || restart_pending_q[carrier]) &&
              track_alloc_idle[carrier];
          apply_start = start_pending_q[carrier];

          // end of the current frame
          if (apply) begin
            state_next.wait_state = state.cur_state == NZC_DMA_FRAME_NONE ?
                NZC_DMA_FRAME_NONE : NZC_DMA_FRAME_DROP;
            if (apply_start) begin
              alloc_base = '0;
              rec_clear  = 1'b1;
            end else begin
              alloc_base = track_alloc_wr_idx[carrier];
            end
          end else begin
            state_next.wait_state = cur_eff;
            state_next.wait_slot  = state.cur_slot;
            if (cur_eff == NZC_DMA_FRAME_SLOT) begin
              beat_write = state.off[3:0] != '0;
              desc_valid = state.off[7:0] != '0;
              desc.slot = state.cur_slot;
              desc.block = state.off[OFF_W-1:8];
              desc.first_beat = state.off[OFF_W-1:8] == '0 ? FIRST_BEAT : '0;
              desc.last_beat = state.off[3:0] == '0 ? beat_idx - 1'b1 : beat_idx;
              desc.last_strb = state.off[3:0] == '0 ? '1 : STRB_W'((32'd1 << state.off[3:0]) - 1);
              place_bsel = desc_valid ? !state.bsel : state.bsel;
            end
          end

          // new frame
          alloc_step = alloc_base + 1'b1 == ring.slots ? '0 : alloc_base + 1'b1;
          full = alloc_step == regs_dma_rd_idx[carrier];
          if ((halted && !apply) || full) begin
            state_next.cur_state = NZC_DMA_FRAME_DROP;
            drop = 1'b1;
          end else begin
            state_next.cur_state = NZC_DMA_FRAME_SLOT;
            state_next.cur_slot = alloc_base;
            place = 1'b1;
          end
          state_next.alloc = state_next.cur_state == NZC_DMA_FRAME_SLOT ? alloc_step : alloc_base;
          state_next.bsel = place_bsel;
          place_off = PAYLOAD_OFFSET;
          place_part = '0;
        end else begin
          place = cur_eff == NZC_DMA_FRAME_SLOT;
        end
      end

      NZC_OUT_REC_LO: begin
        lo_hold = 1'b1;
        if (state.wait_state == NZC_DMA_FRAME_NONE && cur_eff == NZC_DMA_FRAME_SLOT) begin
          beat_write = state.off[3:0] != '0;
          desc_valid = state.off[7:0] != '0;
          desc.slot = state.cur_slot;
          desc.block = state.off[OFF_W-1:8];
          desc.first_beat = state.off[OFF_W-1:8] == '0 ? FIRST_BEAT : '0;
          desc.last_beat = state.off[3:0] == '0 ? beat_idx - 1'b1 : beat_idx;
          desc.last_strb = state.off[3:0] == '0 ? '1 : STRB_W'((32'd1 << state.off[3:0]) - 1);
          state_next.bsel = desc_valid ? !state.bsel : state.bsel;
          state_next.off = '0;
        end
      end

      NZC_OUT_REC_HI: begin
        if (state.wait_state != NZC_DMA_FRAME_NONE) begin
          rec_valid = wait_eff == NZC_DMA_FRAME_SLOT;
          desc.slot = state.wait_slot;
          state_next.wait_state = NZC_DMA_FRAME_NONE;
        end else begin
          rec_valid = cur_eff == NZC_DMA_FRAME_SLOT;
          desc.slot = state.cur_slot;
          state_next.cur_state = NZC_DMA_FRAME_NONE;
        end
        desc_valid = rec_valid;
        desc.record = 1'b1;
        desc.last_beat = BEAT_W'(1);
        desc.last_strb = '1;
        rec_clear = rec_valid;
        rec.frame_seq = rec_lo_q.frame_seq;
        rec.carrier = 8'(order_alloc_entry.carrier);
        rec.modulation = entry_hi.modulation;
        rec.flags = rec_lo_q.flags;
        rec.llr_count = entry_hi.llr_count;
        rec.dropped = rec_dropped_q[carrier];
        rec.timestamp = rec_lo_q.timestamp;
        rec.snr = entry_hi.snr;
        rec.noise_var = entry_hi.noise_var;
      end

      default: begin
      end
    endcase

    // llr placement, clipped at the slot end
    room = slot_end - place_off;
    place_count = room < OFF_W'(entry_llr.count) ? room[1:0] : entry_llr.count;
    window = {{DATA_W{1'b0}}, place_part};
    for (int unsigned llr = 0; llr < NZC_LLR_MAX; llr++) begin
      if (llr < place_count) begin
        window[(32'(place_off[3:0])+llr)*8+:8] = {
          {(8 - NZC_LLR_W) {entry_llr.llr[llr][NZC_LLR_W-1]}}, entry_llr.llr[llr]
        };
      end
    end
    place_end = {1'b0, place_off[3:0]} + (BEAT_W + 1)'(place_count);
    if (place) begin
      state_next.off = place_off + OFF_W'(place_count);
      state_next.bsel = place_bsel;
      part_next = place_end[BEAT_W] ? window[2*DATA_W-1:DATA_W] : window[DATA_W-1:0];
      if (place_end[BEAT_W]) begin
        beat_write = 1'b1;
        beat_idx   = place_off[BEAT_W+3:4];
        beat_data  = window[DATA_W-1:0];
        beat_bsel  = place_bsel;
        if (place_off[BEAT_W+3:4] == LAST_BEAT) begin
          desc_valid = 1'b1;
          desc.slot = state_next.cur_slot;
          desc.block = place_off[OFF_W-1:8];
          desc.first_beat = place_off[OFF_W-1:8] == '0 ? FIRST_BEAT : '0;
          desc.last_beat = LAST_BEAT;
          desc.last_strb = '1;
          desc.bsel = place_bsel;
          state_next.bsel = !place_bsel;
        end
      end
    end
  end

  // stalls
  logic stall;
  logic fire;

  assign stall = (beat_write && busy_q[carrier][beat_bsel]) ||
      (desc_valid && (!axi_alloc_desc_ready || track_alloc_full[carrier])) ||
      (rec_valid && !axi_alloc_rec_ready);
  logic slot_taken;
  logic [CARRIERS-1:0][NZC_RING_IDX_W-1:0] alloc_idx;

  for (genvar c = 0; c < CARRIERS; c++) begin : g_alloc_idx
    assign alloc_idx[c] = state_q[c].alloc;
  end

  assign alloc_order_ready = !stall;
  assign fire = order_alloc_valid && !stall;
  assign slot_taken = fire && place && order_alloc_entry.kind == NZC_OUT_LLR &&
      entry_llr.frame_start;

  assign alloc_axi_beat_valid = fire && beat_write;
  assign alloc_axi_beat_addr = {carrier, beat_bsel, beat_idx};
  assign alloc_axi_beat_data = beat_data;
  assign alloc_axi_desc_valid = fire && desc_valid;
  assign alloc_axi_desc = desc;
  assign alloc_axi_rec_valid = fire && rec_valid;
  assign alloc_axi_rec = rec;
  assign alloc_track_apply_valid = fire && apply;
  assign alloc_track_apply_carrier = carrier;
  assign alloc_track_apply_start = apply_start;

  // state update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (fire) begin
      state_q[carrier] <= state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (fire && place) begin
      part_q[carrier] <= part_next;
    end
  end

  always_ff @(posedge clk) begin
    if (fire && lo_hold) begin
      rec_lo_q <= nzc_out_rec_lo_t'(order_alloc_entry.data);
    end
  end

  // block buffers handed to the axi engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      if (axi_alloc_release_valid) begin
        busy_q[axi_alloc_release_carrier][axi_alloc_release_bsel] <= 1'b0;
      end
      if (fire && desc_valid && !desc.record) begin
        busy_q[carrier][desc.bsel] <= 1'b1;
      end
    end
  end

  // commands
  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier
    logic apply_here;
    logic drop_here;

    assign apply_here = fire && apply && carrier == CARRIER_IDX_W'(c);
    assign drop_here  = fire && drop && carrier == CARRIER_IDX_W'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_pending_q[c]   <= 1'b0;
        restart_pending_q[c] <= 1'b0;
      end else begin
        if (regs_dma_start[c]) begin
          start_pending_q[c] <= 1'b1;
        end else if (apply_here) begin
          start_pending_q[c] <= 1'b0;
        end
        if (apply_here) begin
          restart_pending_q[c] <= 1'b0;
        end else if (regs_dma_restart[c] && track_alloc_halted[c]) begin
          restart_pending_q[c] <= 1'b1;
        end
      end
    end

    // dropped frames
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rec_dropped_q[c] <= '0;
      end else if (fire && carrier == CARRIER_IDX_W'(c) && (rec_clear || drop)) begin
        if (drop) begin
          rec_dropped_q[c] <= rec_clear ? NZC_COUNT_W'(1) :
              rec_dropped_q[c] == COUNT_MAX ? COUNT_MAX : rec_dropped_q[c] + 1'b1;
        end else begin
          rec_dropped_q[c] <= '0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stat_dropped_q[c] <= '0;
      end else if (regs_dma_clear) begin
        stat_dropped_q[c] <= '0;
      end else if (drop_here && stat_dropped_q[c] != COUNT_MAX) begin
        stat_dropped_q[c] <= stat_dropped_q[c] + 1'b1;
      end
    end
  end

  assign alloc_regs_dropped = stat_dropped_q;

endmodule
