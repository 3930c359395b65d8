package nzc_dma_pkg;

  import nzc_pkg::*;

  // sizes
  localparam int unsigned NZC_DMA_FIFO_DEPTH = 1024;
  localparam int unsigned NZC_DMA_TRACK_DEPTH = 16;
  localparam int unsigned NZC_DMA_BEAT_BYTES = NZC_AXI_DATA_W / 8;
  localparam int unsigned NZC_DMA_BEAT_IDX_W = 4;
  localparam int unsigned NZC_DMA_BLOCK_BEATS = 16;
  localparam int unsigned NZC_DMA_BLOCK_IDX_W = NZC_STRIDE_W;
  localparam int unsigned NZC_DMA_OFF_W = NZC_STRIDE_W + 8;
  localparam int unsigned NZC_DMA_PAYLOAD_OFFSET = NZC_RECORD_BYTES;
  localparam int unsigned NZC_DMA_FIRST_BEAT = NZC_RECORD_BYTES / NZC_DMA_BEAT_BYTES;

  typedef enum logic [1:0] {
    NZC_DMA_FRAME_NONE = 2'd0,
    NZC_DMA_FRAME_SLOT = 2'd1,
    NZC_DMA_FRAME_DROP = 2'd2
  } nzc_dma_frame_e;

  // burst descriptor from the allocator
  typedef struct packed {
    logic [NZC_CARRIER_W-1:0] carrier;
    logic [NZC_RING_IDX_W-1:0] slot;
    logic [NZC_DMA_BLOCK_IDX_W-1:0] block;
    logic [NZC_DMA_BEAT_IDX_W-1:0] first_beat;
    logic [NZC_DMA_BEAT_IDX_W-1:0] last_beat;
    logic [NZC_AXI_STRB_W-1:0] last_strb;
    logic bsel;
    logic record;
  } nzc_dma_desc_t;

  // record as written, beat 1 above beat 0
  typedef struct packed {
    logic [31:0] zero;
    logic [15:0] noise_var;
    logic [15:0] snr;
    logic [63:0] timestamp;
    logic [31:0] dropped;
    logic [31:0] llr_count;
    logic [15:0] flags;
    logic [7:0]  modulation;
    logic [7:0]  carrier;
    logic [31:0] frame_seq;
  } nzc_dma_record_t;

endpackage
