// Gate-level stand-in for wt_csr around the netlist synthesized with the testbench's parameters.
`define WT_CSR_NETLIST
module wt_csr
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter int unsigned COUNT_SOURCES = 3,
    parameter int unsigned EVENT_SOURCES = 3,
    parameter int unsigned BAR0_ADDR_W = 14
) (
    // HOST CLOCK
    input  logic         clk_host,
    input  logic         rst_host_n,
    input  wt_req_beat_t cq,
    output logic         cq_ready,
    output wt_cpl_beat_t cc,
    input  logic         cc_ready,
    input  wt_link_t     link,

    // DMA UNIT
    output wt_reg_req_t reg_req,
    input  wt_reg_rsp_t reg_rsp,
    input  wt_stream_t  h2c_table,
    output logic        h2c_table_ready,
    output wt_stream_t  c2h_event,
    input  logic        c2h_event_ready,
    output wt_stream_t  c2h_capture,
    input  logic        c2h_capture_ready,
    output logic        err_event,

    // LINE CLOCK
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    output wt_twr_t                                                 twr,
    output wt_ver_t                                                 ver,
    output wt_settings_t                                            settings,
    output logic          [     WT_RULES-1:0]                       arm,
    output logic                                                    kill_set,
    output logic                                                    kill_clear,
    output logic                                                    rule_enable,
    input  wt_busy_t                                                busy,
    input  logic          [COUNT_SOURCES-1:0][WT_COUNTERS-1:0][1:0] count,
    input  wt_event_req_t [EVENT_SOURCES-1:0]                       events,
    input  logic          [     WT_RULES-1:0]                       armed,
    input  logic                                                    kill_active,
    input  logic                                                    kill_pin,
    input  wt_story_rec_t [     WT_LANES-1:0]                       story,
    input  wt_lane_beat_t [     WT_LANES-1:0]                       lane_beat,
    input  wt_verdict_t   [     WT_LANES-1:0]                       verdict
);

  // NETLIST
  wt_csr__netlist u_netlist (
      .clk_host(clk_host),
      .rst_host_n(rst_host_n),
      .cq(cq),
      .cq_ready(cq_ready),
      .cc(cc),
      .cc_ready(cc_ready),
      .link(link),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .h2c_table(h2c_table),
      .h2c_table_ready(h2c_table_ready),
      .c2h_event(c2h_event),
      .c2h_event_ready(c2h_event_ready),
      .c2h_capture(c2h_capture),
      .c2h_capture_ready(c2h_capture_ready),
      .err_event(err_event),
      .clk(clk),
      .rst_n(rst_n),
      .twr(twr),
      .ver(ver),
      .settings(settings),
      .arm(arm),
      .kill_set(kill_set),
      .kill_clear(kill_clear),
      .rule_enable(rule_enable),
      .busy(busy),
      .count(count),
      .events(events),
      .armed(armed),
      .kill_active(kill_active),
      .kill_pin(kill_pin),
      .story(story),
      .lane_beat(lane_beat),
      .verdict(verdict)
  );

  // PROBED REGISTER
  // The testbench times a line reset against a host read in flight. The register keeps its
  // polarity in the netlist, and the cell gives its complement.
  if (1) begin : u_host
    logic read_sent;
    assign read_sent = !u_netlist.\u_host.read_sent$_DFFE_PN0P_ .QN;
  end

  // ASSERTIONS
  initial begin
    if (CFG != WT_CFG_FULL || COUNT_SOURCES != 3 || EVENT_SOURCES != 3 || BAR0_ADDR_W != 14) begin
      $fatal(1, "the wt_csr netlist is synthesized for WT_CFG_FULL, 3 count and 3 event sources");
    end
  end

endmodule
