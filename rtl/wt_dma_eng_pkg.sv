// Records passed between the blocks of the DMA engine.
package wt_dma_eng_pkg;
  import wt_pkg::*;

  // SIZES
  localparam int unsigned WT_DMA_OFFSET_W = 9;  // byte offset in a slot
  localparam int unsigned WT_DMA_LANES = 8;  // dword lanes of the reorder buffer
  localparam int unsigned WT_DMA_LANE_W = 3;
  localparam int unsigned WT_DMA_BLOCK_W = 4;  // 32-byte blocks of a slot
  localparam int unsigned WT_DMA_RAM_ADDR_W = WT_DMA_TAG_W + WT_DMA_BLOCK_W;
  localparam int unsigned WT_DMA_RAM_DEPTH = WT_DMA_TAGS << WT_DMA_BLOCK_W;
  localparam int unsigned WT_DMA_TIMER_W = 25;  // ticks, up to (QUARANTINE + 1) * TIMEOUT
  localparam int unsigned WT_DMA_COUNT_W = 6;  // tags of one channel, 0 to 32
  localparam int unsigned WT_DMA_BEAT_W = 8;  // beats of one write, up to 128
  localparam int unsigned WT_DMA_SRC_ALL = WT_DMA_CHANS + WT_DMA_SOURCES;  // reads, then writes

  typedef logic [WT_DMA_TAG_W-1:0] wt_dma_index_t;
  typedef logic [WT_DMA_GEN_W-1:0] wt_dma_gen_t;
  typedef logic [WT_DMA_OFFSET_W-1:0] wt_dma_offset_t;
  typedef logic [WT_DMA_READ_W-1:0] wt_dma_bytes_t;
  typedef logic [WT_DMA_TIMER_W-1:0] wt_dma_timer_t;
  typedef logic [WT_DMA_COUNT_W-1:0] wt_dma_count_t;
  typedef logic [WT_DMA_RAM_ADDR_W-1:0] wt_dma_ram_addr_t;

  // TAG TABLE
  typedef enum logic [1:0] {
    WT_TAG_FREE = 2'd0,
    WT_TAG_LIVE = 2'd1,
    WT_TAG_QUAR = 2'd2
  } wt_dma_tag_state_e;

  typedef struct packed {
    wt_dma_tag_state_e state;
    logic held;  // still listed in the owner's drain queue
    wt_dma_gen_t gen;
    wt_dma_chan_t owner;
    wt_dma_bytes_t remain;  // bytes still expected
    wt_dma_offset_t next;  // slot offset of the next expected byte
    logic err;
    wt_dma_timer_t timer;  // timeout while live, quarantine while quarantined
  } wt_dma_tag_t;

  // Stage 2 write of one entry
  typedef struct packed {
    logic valid;
    wt_dma_index_t index;
    wt_dma_chan_t owner;
    wt_dma_tag_state_e state;
    wt_dma_bytes_t remain;
    wt_dma_offset_t next;
    logic err;
  } wt_dma_tag_upd_t;

  // Read issued on RQ
  typedef struct packed {
    logic valid;
    wt_dma_index_t index;
    wt_dma_chan_t chan;
    wt_dma_bytes_t bytes;
    wt_dma_offset_t offset;
    wt_dma_offset_t last;  // slot offset of the last byte
    logic desc;
  } wt_dma_issue_t;

endpackage
