// Stand-in for the registers of the DMA unit, whose pins go to a box.
module wt_dma_regs
  import wt_pkg::*;
#(
    parameter  type         reg_req_t = wt_reg_req_t,
    parameter  type         reg_rsp_t = wt_reg_rsp_t,
    localparam int unsigned CHANS     = WT_DMA_CHANS,
    localparam int unsigned VECTORS   = WT_DMA_VECTORS,
    localparam int unsigned ENTRY_W   = $clog2(VECTORS)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  reg_req_t                          reg_req,
    output reg_rsp_t                          reg_rsp,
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

  // BOXES
  if (type(reg_req_t) != type(wt_reg_req_t) ||
      type(reg_rsp_t) != type(wt_reg_rsp_t)) begin : g_parameters
    $error("wt_dma_regs: no box for these parameters");
  end

  wt_dma_regs_box u_box (
      .clk(clk),
      .rst_n(rst_n),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .tail(tail),
      .run(run),
      .irq_enable(irq_enable),
      .wb_en(wb_en),
      .wb_addr(wb_addr),
      .irq_count(irq_count),
      .irq_time(irq_time),
      .abort_cmd(abort_cmd),
      .clear_cmd(clear_cmd),
      .head_we(head_we),
      .head_wdata(head_wdata),
      .head(head),
      .state(state),
      .cause(cause),
      .tags(tags),
      .cfg(cfg),
      .err_enable(err_enable),
      .err_count(err_count),
      .err_time(err_time),
      .stat(stat),
      .table_write(table_write),
      .table_entry(table_entry),
      .table_word(table_word),
      .table_be(table_be),
      .table_wdata(table_wdata),
      .table_rdata(table_rdata),
      .pba(pba)
  );

endmodule
