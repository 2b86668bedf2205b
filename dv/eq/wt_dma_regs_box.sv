// Pins of the registers of the DMA unit as a box.
module wt_dma_regs_box
  import wt_pkg::*;
#(
    localparam int unsigned CHANS   = WT_DMA_CHANS,
    localparam int unsigned VECTORS = WT_DMA_VECTORS,
    localparam int unsigned ENTRY_W = $clog2(VECTORS)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  wt_reg_req_t                       reg_req,
    output wt_reg_rsp_t                       reg_rsp,
    output logic          [  CHANS-1:0][63:0] ring_base,
    output logic          [  CHANS-1:0][ 3:0] ring_size,
    output logic          [  CHANS-1:0][15:0] tail,
    output logic          [  CHANS-1:0]       run,
    output logic          [  CHANS-1:0]       irq_enable,
    output logic          [  CHANS-1:0]       wb_en,
    output logic          [  CHANS-1:0][63:0] wb_addr,
    output logic          [  CHANS-1:0][15:0] irq_count,
    output logic          [  CHANS-1:0][15:0] irq_time,
    output logic          [  CHANS-1:0]       abort_cmd,
    output logic          [  CHANS-1:0]       clear_cmd,
    output logic          [  CHANS-1:0]       head_we,
    output logic          [       15:0]       head_wdata,
    input  logic          [  CHANS-1:0][15:0] head,
    input  logic          [  CHANS-1:0][ 1:0] state,
    input  wt_dma_cause_e [  CHANS-1:0]       cause,
    input  logic          [  CHANS-1:0][ 5:0] tags,
    output wt_dma_cfg_t                       cfg,
    output logic                              err_enable,
    output logic          [       15:0]       err_count,
    output logic          [       15:0]       err_time,
    input  wt_dma_stat_t                      stat,
    output logic                              table_write,
    output logic          [ENTRY_W-1:0]       table_entry,
    output logic                              table_word,
    output logic          [        7:0]       table_be,
    output logic          [       63:0]       table_wdata,
    input  logic          [       63:0]       table_rdata,
    input  logic          [VECTORS-1:0]       pba
);
endmodule
