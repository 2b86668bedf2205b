// Stand-in for the MSI-X block of the DMA unit, whose pins go to a box.
module wt_dma_msix
  import wt_pkg::*;
#(
    localparam int unsigned VECTORS = WT_DMA_VECTORS,
    localparam int unsigned ENTRY_W = $clog2(VECTORS)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  wt_link_t                            link,
    input  logic            [        9:0]       tick_cycles,
    output logic                                tick,
    input  logic            [VECTORS-1:0][ 1:0] events,
    input  logic            [VECTORS-1:0]       irq_enable,
    input  logic            [VECTORS-1:0][15:0] count_threshold,
    input  logic            [VECTORS-1:0][15:0] time_threshold,
    input  logic                                table_write,
    input  logic            [ENTRY_W-1:0]       table_entry,
    input  logic                                table_word,
    input  logic            [        7:0]       table_be,
    input  logic            [       63:0]       table_wdata,
    output logic            [       63:0]       table_rdata,
    output logic            [VECTORS-1:0]       pba,
    output wt_dma_wr_req_t                      wr_req,
    input  logic                                wr_grant,
    output wt_dma_wr_beat_t                     wr_beat,
    input  logic                                wr_pop
);

  // BOXES
  wt_dma_msix_box u_box (
      .clk(clk),
      .rst_n(rst_n),
      .link(link),
      .tick_cycles(tick_cycles),
      .tick(tick),
      .events(events),
      .irq_enable(irq_enable),
      .count_threshold(count_threshold),
      .time_threshold(time_threshold),
      .table_write(table_write),
      .table_entry(table_entry),
      .table_word(table_word),
      .table_be(table_be),
      .table_wdata(table_wdata),
      .table_rdata(table_rdata),
      .pba(pba),
      .wr_req(wr_req),
      .wr_grant(wr_grant),
      .wr_beat(wr_beat),
      .wr_pop(wr_pop)
  );

endmodule
