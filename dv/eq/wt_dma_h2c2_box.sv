// Pins of H2C channel 2 of the DMA unit as a box.
module wt_dma_h2c2_box
  import wt_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  wt_link_t               link,
    input  logic            [63:0] ring_base,
    input  logic            [ 3:0] ring_size,
    input  logic            [15:0] tail,
    input  logic                   run,
    input  logic                   abort_cmd,
    input  logic                   clear_cmd,
    input  logic                   wb_en,
    input  logic            [63:0] wb_addr,
    input  logic                   head_we,
    input  logic            [15:0] head_wdata,
    output logic            [15:0] head,
    output logic            [ 1:0] state,
    output wt_dma_cause_e          cause,
    output logic            [ 1:0] irq_events,
    output wt_dma_rd_req_t         rd_req,
    input  logic                   rd_grant,
    input  wt_dma_rd_data_t        rd_data,
    output wt_dma_wr_req_t         wr_req,
    input  logic                   wr_grant,
    output wt_dma_wr_beat_t        wr_beat,
    input  logic                   wr_pop,
    output logic                   chan_stop,
    input  wt_dma_err_t            chan_err,
    input  logic                   chan_drained,
    output wt_fifo_t               h2c,
    input  logic                   h2c_ready
);
endmodule
