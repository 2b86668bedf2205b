// Gate-level stand-in for wt_rx that instantiates the netlist synthesized for its line.
module wt_rx
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter int unsigned LINE = 0
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic        [                63:0]        rx_tdata,
    input  logic        [                 7:0]        rx_tkeep,
    input  logic                                      rx_tvalid,
    input  logic                                      rx_tlast,
    input  logic                                      rx_tuser,
    output logic                                      rx_tready,
    input  wt_stamp_t                                 cycle,
    input  wt_tod_t                                   tod_sampled,
    input  wt_filter_t  [     CFG.filters-1:0]        filter,
    output wt_rx_beat_t                               beat,
    output logic        [     WT_COUNTERS-1:0][1:0]   count
);

  // NETLIST OF THE LINE
  if (LINE == 0) begin : g_line0
    wt_rx__line0 u_netlist (
        .clk(clk),
        .rst_n(rst_n),
        .rx_tdata(rx_tdata),
        .rx_tkeep(rx_tkeep),
        .rx_tvalid(rx_tvalid),
        .rx_tlast(rx_tlast),
        .rx_tuser(rx_tuser),
        .rx_tready(rx_tready),
        .cycle(cycle),
        .tod_sampled(tod_sampled),
        .filter(filter),
        .beat(beat),
        .count(count)
    );
  end else begin : g_line1
    wt_rx__line1 u_netlist (
        .clk(clk),
        .rst_n(rst_n),
        .rx_tdata(rx_tdata),
        .rx_tkeep(rx_tkeep),
        .rx_tvalid(rx_tvalid),
        .rx_tlast(rx_tlast),
        .rx_tuser(rx_tuser),
        .rx_tready(rx_tready),
        .cycle(cycle),
        .tod_sampled(tod_sampled),
        .filter(filter),
        .beat(beat),
        .count(count)
    );
  end

  // ASSERTIONS
  // Both netlists are synthesized at the full configuration, for lines 0 and 1 only.
  initial begin
    if (CFG != WT_CFG_FULL || LINE > 1) begin
      $fatal(1, "wt_rx netlists exist for WT_CFG_FULL and lines 0 and 1 only");
    end
  end

endmodule
