module nzc_dma_ring_fv
  import nzc_pkg::*;
  import nzc_dma_pkg::*;
(
    input logic clk,

    // free stimulus
    input logic               in_valid,
    input nzc_eng_out_t       in_entry,
    input logic               in_carrier,
    input logic         [1:0] start_request,
    input logic         [1:0] restart_request,
    input logic         [1:0] rd_step,
    input logic               desc_ready,
    input logic               rec_ready,
    input logic               release_valid,
    input logic               release_carrier,
    input logic               release_bsel,
    input logic               bvalid,
    input logic               bid,
    input logic         [1:0] bresp
);

  localparam int unsigned CARRIERS = 2;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned TRACK_DEPTH = 4;
  localparam int unsigned STAGE_ADDR_W = 1 + 1 + NZC_DMA_BEAT_IDX_W;

  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  nzc_ring_cfg_t [CARRIERS-1:0] ring;
  logic [CARRIERS-1:0][NZC_RING_IDX_W-1:0] track_alloc_wr_idx;
  logic [CARRIERS-1:0] track_alloc_idle;
  logic [CARRIERS-1:0][NZC_RING_IDX_W-1:0] rd_q;
  logic [CARRIERS-1:0] start_pulse;

  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier
    assign ring[c] = '{base: '0, slots: NZC_RING_IDX_W'(SLOTS), stride: NZC_STRIDE_W'(1)};

    // software: reads committed slots, starts only an idle ring and rewinds its read index
    assign start_pulse[c] = start_request[c] && rd_q[c] == track_alloc_wr_idx[c] &&
        u_alloc.state_q[c].alloc == track_alloc_wr_idx[c] &&
        !(in_valid && in_carrier == 1'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_q[c] <= '0;
      end else if (start_pulse[c]) begin
        rd_q[c] <= '0;
      end else if (rd_step[c] && rd_q[c] != track_alloc_wr_idx[c] &&
                   !u_alloc.start_pending_q[c]) begin
        rd_q[c] <= rd_q[c] == NZC_RING_IDX_W'(SLOTS - 1) ? '0 : rd_q[c] + 1'b1;
      end
    end
  end

  // the engine sends a frame's record before the frame after next starts
  nzc_eng_out_t entry;
  nzc_out_llr_t entry_llr;
  logic entry_valid;

  always_comb begin
    entry = in_entry;
    entry.carrier = NZC_CARRIER_W'(in_carrier);
  end

  assign entry_llr = nzc_out_llr_t'(entry.data);
  // a started carrier sends its first frame after its old writes have drained
  assign entry_valid = in_valid && !(entry.kind == NZC_OUT_LLR && entry_llr.frame_start &&
      (u_alloc.state_q[in_carrier].wait_state != NZC_DMA_FRAME_NONE ||
       (u_alloc.start_pending_q[in_carrier] && !track_alloc_idle[in_carrier])));

  logic alloc_order_ready;
  logic [CARRIERS-1:0] track_alloc_halted;
  logic [CARRIERS-1:0] track_alloc_full;
  logic alloc_track_apply_valid;
  logic alloc_track_apply_carrier;
  logic alloc_track_apply_start;
  logic alloc_axi_beat_valid;
  logic [STAGE_ADDR_W-1:0] alloc_axi_beat_addr;
  logic [NZC_AXI_DATA_W-1:0] alloc_axi_beat_data;
  logic alloc_axi_desc_valid;
  nzc_dma_desc_t alloc_axi_desc;
  logic alloc_axi_rec_valid;
  nzc_dma_record_t alloc_axi_rec;
  logic [CARRIERS-1:0][NZC_COUNT_W-1:0] alloc_regs_dropped;
  logic bready;
  logic [CARRIERS-1:0] track_regs_error;
  logic [CARRIERS-1:0] track_regs_frame;

  nzc_dma_alloc #(
      .NZC_NUM_CARRIERS(CARRIERS)
  ) u_alloc (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .order_alloc_valid        (entry_valid),
      .order_alloc_entry        (entry),
      .alloc_order_ready        (alloc_order_ready),
      .regs_dma_ring            (ring),
      .regs_dma_rd_idx          (rd_q),
      .regs_dma_start           (start_pulse),
      .regs_dma_restart         (restart_request),
      .regs_dma_clear           (1'b0),
      .track_alloc_halted       (track_alloc_halted),
      .track_alloc_wr_idx       (track_alloc_wr_idx),
      .track_alloc_idle         (track_alloc_idle),
      .track_alloc_full         (track_alloc_full),
      .alloc_track_apply_valid  (alloc_track_apply_valid),
      .alloc_track_apply_carrier(alloc_track_apply_carrier),
      .alloc_track_apply_start  (alloc_track_apply_start),
      .alloc_axi_beat_valid     (alloc_axi_beat_valid),
      .alloc_axi_beat_addr      (alloc_axi_beat_addr),
      .alloc_axi_beat_data      (alloc_axi_beat_data),
      .alloc_axi_desc_valid     (alloc_axi_desc_valid),
      .axi_alloc_desc_ready     (desc_ready),
      .alloc_axi_desc           (alloc_axi_desc),
      .alloc_axi_rec_valid      (alloc_axi_rec_valid),
      .axi_alloc_rec_ready      (rec_ready),
      .alloc_axi_rec            (alloc_axi_rec),
      .axi_alloc_release_valid  (release_valid),
      .axi_alloc_release_carrier(release_carrier),
      .axi_alloc_release_bsel   (release_bsel),
      .alloc_regs_dropped       (alloc_regs_dropped)
  );

  nzc_dma_track #(
      .NZC_NUM_CARRIERS(CARRIERS),
      .TRACK_DEPTH     (TRACK_DEPTH)
  ) u_track (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .alloc_track_push_valid   (alloc_axi_desc_valid),
      .alloc_track_push_carrier (alloc_axi_desc.carrier),
      .alloc_track_push_record  (alloc_axi_desc.record),
      .alloc_track_apply_valid  (alloc_track_apply_valid),
      .alloc_track_apply_carrier(alloc_track_apply_carrier),
      .alloc_track_apply_start  (alloc_track_apply_start),
      .regs_dma_ring            (ring),
      .m_axi_bid                (NZC_AXI_ID_W'(bid)),
      .m_axi_bresp              (bresp),
      .m_axi_bvalid             (bvalid),
      .m_axi_bready             (bready),
      .track_alloc_halted       (track_alloc_halted),
      .track_alloc_wr_idx       (track_alloc_wr_idx),
      .track_alloc_idle         (track_alloc_idle),
      .track_alloc_full         (track_alloc_full),
      .track_regs_error         (track_regs_error),
      .track_regs_frame         (track_regs_frame)
  );

  nzc_dma_ring_sva #(
      .NZC_NUM_CARRIERS(CARRIERS),
      .COUNT_W         ($clog2(TRACK_DEPTH + 1))
  ) u_ring_sva (
      .clk          (clk),
      .rst_n        (rst_n),
      .ring         (ring),
      .rd_idx       (rd_q),
      .alloc_idx    (u_alloc.alloc_idx),
      .wr_idx       (track_alloc_wr_idx),
      .records      (u_track.records_q),
      .commit       (u_track.commit_vec),
      .slot_taken   (u_alloc.slot_taken),
      .slot_carrier (u_alloc.carrier),
      .apply_valid  (alloc_track_apply_valid),
      .apply_carrier(alloc_track_apply_carrier),
      .rec_valid    (alloc_axi_desc_valid && alloc_axi_desc.record),
      .rec_carrier  (alloc_axi_desc.carrier),
      .rec_slot     (alloc_axi_desc.slot)
  );

  // helper invariants that make the ring properties inductive
  for (genvar c = 0; c < CARRIERS; c++) begin : g_helper
    localparam int unsigned IDX_W = NZC_RING_IDX_W;
    logic [2:0] window_records;
    logic [2:0] slot_frames;
    logic [IDX_W+1:0] wait_expected;
    logic [IDX_W+1:0] cur_expected;
    logic wait_slot;
    logic cur_slot;

    always_comb begin
      window_records = '0;
      for (int i = 0; i < TRACK_DEPTH; i++) begin
        if (3'(i) < 3'(u_track.count_q[c]) && u_track.kind_q[c][2'(u_track.head_q[c]+2'(i))]) begin
          window_records = window_records + 1'b1;
        end
      end
    end

    assign wait_slot = u_alloc.state_q[c].wait_state == NZC_DMA_FRAME_SLOT;
    assign cur_slot = u_alloc.state_q[c].cur_state == NZC_DMA_FRAME_SLOT;
    assign slot_frames = 3'(wait_slot) + 3'(cur_slot);
    assign wait_expected = ((IDX_W + 2)'(track_alloc_wr_idx[c]) +
        (IDX_W + 2)'(u_track.records_q[c])) % (IDX_W + 2)'(SLOTS);
    assign cur_expected = ((IDX_W + 2)'(track_alloc_wr_idx[c]) +
        (IDX_W + 2)'(u_track.records_q[c]) + (IDX_W + 2)'(wait_slot)) % (IDX_W + 2)'(SLOTS);

    always_comb begin
      if (rst_n) begin
        assert (u_alloc.state_q[c].alloc < IDX_W'(SLOTS));
        assert (track_alloc_wr_idx[c] < IDX_W'(SLOTS));
        assert (rd_q[c] < IDX_W'(SLOTS));
        assert (u_track.count_q[c] <= 3'(TRACK_DEPTH));
        assert (u_track.records_q[c] == window_records);
        assert (u_ring_sva.g_carrier[c].inflight_q < (IDX_W + 1)'(SLOTS));
        assert ((IDX_W + 1)'(u_track.records_q[c]) + (IDX_W + 1)'(slot_frames) <=
                u_ring_sva.g_carrier[c].inflight_q);
        assert (2'(u_alloc.state_q[c].cur_state) != 2'd3);
        assert (2'(u_alloc.state_q[c].wait_state) != 2'd3);
        if (u_alloc.restart_pending_q[c]) begin
          assert (track_alloc_halted[c]);
        end
        if (u_alloc.start_pending_q[c]) begin
          assert (u_ring_sva.g_carrier[c].inflight_q == '0 && rd_q[c] == '0);
        end
        if (!track_alloc_halted[c]) begin
          assert ((IDX_W + 1)'(u_track.records_q[c]) + (IDX_W + 1)'(slot_frames) ==
                  u_ring_sva.g_carrier[c].inflight_q);
          if (wait_slot) begin
            assert ((IDX_W + 2)'(u_alloc.state_q[c].wait_slot) == wait_expected);
          end
          if (cur_slot) begin
            assert ((IDX_W + 2)'(u_alloc.state_q[c].cur_slot) == cur_expected);
          end
        end
      end
    end
  end

  // reachability of the interesting states
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (track_alloc_wr_idx[0] == NZC_RING_IDX_W'(3) && track_regs_frame[0]);
      cover (alloc_track_apply_valid && !alloc_track_apply_start);
      cover (track_regs_frame[0] && track_alloc_wr_idx[0] == '0);
      cover (u_alloc.fire && u_alloc.drop && !track_alloc_halted[0] && !u_alloc.carrier);
      cover (alloc_track_apply_valid && alloc_track_apply_start && track_alloc_wr_idx[1] != '0);
    end
  end

endmodule
