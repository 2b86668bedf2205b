// Walleye-T2T top level: two feed lines in, one order stream out, BAR0 and DMA on PCIe.
module wt_top
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL
) (
    // CLOCKS AND RESETS
    input logic clk_line,
    input logic rst_line_n,
    input logic clk_host,
    input logic rst_host_n,

    // LINE 0
    input  logic [63:0] rx0_tdata,
    input  logic [ 7:0] rx0_tkeep,
    input  logic        rx0_tvalid,
    input  logic        rx0_tlast,
    input  logic        rx0_tuser,
    output logic        rx0_tready,

    // LINE 1
    input  logic [63:0] rx1_tdata,
    input  logic [ 7:0] rx1_tkeep,
    input  logic        rx1_tvalid,
    input  logic        rx1_tlast,
    input  logic        rx1_tuser,
    output logic        rx1_tready,

    // ORDER STREAM
    output logic [63:0] ord_tdata,
    output logic [ 7:0] ord_tkeep,
    output logic        ord_tvalid,
    output logic        ord_tlast,
    output logic        ord_tuser,
    input  logic        ord_tready,

    // TIME AND KILL
    input wt_tod_t tod,
    input logic    kill,

    // PCIE TRANSACTION INTERFACES
    input  wt_req_beat_t cq,
    output logic         cq_ready,
    output wt_cpl_beat_t cc,
    input  logic         cc_ready,
    output wt_req_beat_t rq,
    input  logic         rq_ready,
    input  wt_cpl_beat_t rc,
    output logic         rc_ready,
    input  wt_credit_t   credit,
    input  wt_link_t     link,

    // DMA FIFO PORTS
    output wt_fifo_t h2c1,
    input  logic     h2c1_ready,
    output wt_fifo_t h2c2,
    input  logic     h2c2_ready,
    output wt_fifo_t h2c3,
    input  logic     h2c3_ready,
    input  wt_fifo_t c2h2,
    output logic     c2h2_ready,
    input  wt_fifo_t c2h3,
    output logic     c2h3_ready
);

  localparam int unsigned EventSources = 4;
  localparam int unsigned CountSources = 7;

  // RESETS
  logic line_rst_n;
  logic host_rst_n;

  wt_rst_sync u_line_rst_sync (
      .clk(clk_line),
      .rst_n(rst_line_n),
      .rst_sync_n(line_rst_n)
  );

  wt_rst_sync u_host_rst_sync (
      .clk(clk_host),
      .rst_n(rst_host_n),
      .rst_sync_n(host_rst_n)
  );

  // SHARED LINE SIGNALS
  wt_stamp_t cycle;
  wt_tod_t tod_sampled;
  logic second_tick;
  wt_stamp_t [1:0] hist_stamp;
  wt_tod_t [1:0] hist_tod;
  wt_twr_t twr;
  wt_ver_t ver;
  wt_settings_t settings;
  logic [WT_RULES-1:0] arm;
  logic [WT_RULES-1:0] rearm;
  logic [WT_RULES-1:0] armed;
  logic rule_enable;
  logic kill_set;
  logic kill_clear;
  logic kill_active;

  wt_busy_t busy_norm_a;
  wt_busy_t busy_norm_b;
  wt_busy_t busy_disp;
  wt_busy_t busy_scan;
  wt_busy_t busy_rule;
  wt_busy_t busy_ord;
  wt_busy_t busy;

  logic [CountSources-1:0][WT_COUNTERS-1:0][1:0] count;
  wt_event_req_t [EventSources-1:0] events;

  assign busy = busy_norm_a | busy_norm_b | busy_disp | busy_scan | busy_rule | busy_ord;

  // TIME
  wt_time #(
      .CFG(CFG)
  ) u_time (
      .clk(clk_line),
      .rst_n(line_rst_n),
      .tod(tod),
      .cycle(cycle),
      .tod_sampled(tod_sampled),
      .second_tick(second_tick),
      .hist_stamp(hist_stamp),
      .hist_tod(hist_tod)
  );

  // RECEIVE
  wt_rx_beat_t [1:0] rx_beat;

  wt_rx #(
      .CFG (CFG),
      .LINE(0)
  ) u_rx0 (
      .clk(clk_line),
      .rst_n(line_rst_n),
      .rx_tdata(rx0_tdata),
      .rx_tkeep(rx0_tkeep),
      .rx_tvalid(rx0_tvalid),
      .rx_tlast(rx0_tlast),
      .rx_tuser(rx0_tuser),
      .rx_tready(rx0_tready),
      .cycle(cycle),
      .tod_sampled(tod_sampled),
      .filter(settings.filter),
      .beat(rx_beat[0]),
      .count(count[0])
  );

  wt_rx #(
      .CFG (CFG),
      .LINE(1)
  ) u_rx1 (
      .clk(clk_line),
      .rst_n(line_rst_n),
      .rx_tdata(rx1_tdata),
      .rx_tkeep(rx1_tkeep),
      .rx_tvalid(rx1_tvalid),
      .rx_tlast(rx1_tlast),
      .rx_tuser(rx1_tuser),
      .rx_tready(rx1_tready),
      .cycle(cycle),
      .tod_sampled(tod_sampled),
      .filter(settings.filter),
      .beat(rx_beat[1]),
      .count(count[1])
  );

  // ARBITRATION
  wt_story_rec_t [1:0] story;
  wt_lane_beat_t [1:0] lane_beat;
  wt_verdict_t [1:0] verdict;
  wt_decide_t [1:0] decide;

  wt_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk(clk_line),
      .rst_n(line_rst_n),
      .rx_beat(rx_beat),
      .cycle(cycle),
      .ver(ver),
      .story(story),
      .lane_beat(lane_beat),
      .verdict(verdict),
      .decide(decide),
      .event_out(events[0]),
      .count(count[2])
  );

  // NORMALIZERS
  wt_sym_group_t [1:0] sym;

  wt_norm #(
      .CFG(CFG)
  ) u_norm_a (
      .clk(clk_line),
      .rst_n(line_rst_n),
      .lane_beat(lane_beat[0]),
      .story(story[0]),
      .twr(twr),
      .ver(ver),
      .sym(sym[0]),
      .busy(busy_norm_a)
  );

  wt_norm #(
      .CFG(CFG)
  ) u_norm_b (
      .clk(clk_line),
      .rst_n(line_rst_n),
      .lane_beat(lane_beat[1]),
      .story(story[1]),
      .twr(twr),
      .ver(ver),
      .sym(sym[1]),
      .busy(busy_norm_b)
  );

  // SCAN CORE
  wt_ctx_load_t [1:0] ctx_load;
  wt_win_write_t [1:0][2:0] win_write;
  wt_beat_map_t [1:0] beat_map;
  wt_res_read_t [1:0][1:0] res_read;
  wt_res_data_t [1:0][1:0] res_data;
  wt_release_t [1:0] release_beat;
  logic [127:0] rbuf_free;
  logic [63:0] ctx_free;

  wt_disp #(
      .CFG(CFG)
  ) u_disp (
      .clk(clk_line),
      .rst_n(line_rst_n),
      .sym(sym),
      .story(story),
      .twr(twr),
      .ver(ver),
      .rbuf_free(rbuf_free),
      .ctx_free(ctx_free),
      .ctx_load(ctx_load),
      .win_write(win_write),
      .beat_map(beat_map),
      .busy(busy_disp),
      .event_out(events[1]),
      .count(count[3])
  );

  wt_scan #(
      .CFG(CFG)
  ) u_scan (
      .clk(clk_line),
      .rst_n(line_rst_n),
      .ctx_load(ctx_load),
      .win_write(win_write),
      .twr(twr),
      .ver(ver),
      .res_read(res_read),
      .ctx_free(ctx_free),
      .res_data(res_data),
      .busy(busy_scan)
  );

  wt_eq #(
      .CFG(CFG)
  ) u_eq (
      .clk(clk_line),
      .rst_n(line_rst_n),
      .beat_map(beat_map),
      .res_data(res_data),
      .cycle(cycle),
      .res_read(res_read),
      .release_beat(release_beat),
      .rbuf_free(rbuf_free),
      .event_out(events[2]),
      .count(count[4])
  );

  // RULES
  wt_fire_t [1:0] fire;

  wt_rule #(
      .CFG(CFG)
  ) u_rule (
      .clk(clk_line),
      .rst_n(line_rst_n),
      .release_beat(release_beat),
      .story(story),
      .twr(twr),
      .ver(ver),
      .arm(arm),
      .rearm(rearm),
      .enable(rule_enable),
      .fire(fire),
      .armed(armed),
      .busy(busy_rule),
      .count(count[5])
  );

  // ORDERS
  wt_ord #(
      .CFG(CFG)
  ) u_ord (
      .clk(clk_line),
      .rst_n(line_rst_n),
      .fire(fire),
      .story(story),
      .verdict(verdict),
      .twr(twr),
      .ver(ver),
      .settings(settings),
      .kill_pin(kill),
      .kill_set(kill_set),
      .kill_clear(kill_clear),
      .second_tick(second_tick),
      .cycle(cycle),
      .tod_sampled(tod_sampled),
      .hist_stamp(hist_stamp),
      .hist_tod(hist_tod),
      .ord_tdata(ord_tdata),
      .ord_tkeep(ord_tkeep),
      .ord_tvalid(ord_tvalid),
      .ord_tlast(ord_tlast),
      .ord_tuser(ord_tuser),
      .ord_tready(ord_tready),
      .decide(decide),
      .rearm(rearm),
      .kill_active(kill_active),
      .event_out(events[3]),
      .busy(busy_ord),
      .count(count[6])
  );

  // REGISTERS AND CROSSING
  wt_reg_req_t reg_req;
  wt_reg_rsp_t reg_rsp;
  wt_stream_t h2c_table;
  logic h2c_table_ready;
  wt_stream_t c2h_event;
  logic c2h_event_ready;
  wt_stream_t c2h_capture;
  logic c2h_capture_ready;
  logic err_event;

  wt_csr #(
      .CFG(CFG),
      .COUNT_SOURCES(CountSources),
      .EVENT_SOURCES(EventSources)
  ) u_csr (
      .clk_host(clk_host),
      .rst_host_n(host_rst_n),
      .clk(clk_line),
      .rst_n(line_rst_n),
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
      .kill_pin(kill),
      .story(story),
      .lane_beat(lane_beat),
      .verdict(verdict)
  );

  // DMA
  wt_fifo_t [3:1] dma_h2c;
  logic [3:1] dma_h2c_ready;
  wt_fifo_t [3:2] dma_c2h;
  logic [3:2] dma_c2h_ready;

  assign dma_c2h[2] = c2h2;
  assign dma_c2h[3] = c2h3;
  assign c2h2_ready = dma_c2h_ready[2];
  assign c2h3_ready = dma_c2h_ready[3];
  assign h2c1 = dma_h2c[1];
  assign h2c2 = dma_h2c[2];
  assign h2c3 = dma_h2c[3];
  assign dma_h2c_ready[1] = h2c1_ready;
  assign dma_h2c_ready[2] = h2c2_ready;
  assign dma_h2c_ready[3] = h2c3_ready;

  wt_dma #(
      .CFG(CFG)
  ) u_dma (
      .clk(clk_host),
      .rst_n(host_rst_n),
      .rq(rq),
      .rq_ready(rq_ready),
      .rc(rc),
      .rc_ready(rc_ready),
      .credit(credit),
      .link(link),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .h2c_table(h2c_table),
      .h2c_table_ready(h2c_table_ready),
      .h2c(dma_h2c),
      .h2c_ready(dma_h2c_ready),
      .c2h_event(c2h_event),
      .c2h_event_ready(c2h_event_ready),
      .c2h_capture(c2h_capture),
      .c2h_capture_ready(c2h_capture_ready),
      .c2h(dma_c2h),
      .c2h_ready(dma_c2h_ready),
      .err_event(err_event)
  );

  // ASSERTIONS
  // Each check waits one edge into the reset, because a simulation from random state may start
  // with the reset already low and no edge to clear the flops.
  a_host_ports_in_reset :
  assert property (@(posedge clk_host) !host_rst_n ##1 !host_rst_n |-> !cq_ready && !cc.valid && !rq.valid &&
                   !h2c1.valid && !h2c2.valid && !h2c3.valid && !c2h2_ready && !c2h3_ready)
  else $error("wt_top: a host port is active in host reset");

  a_line_ports_in_reset :
  assert property (@(posedge clk_line) !line_rst_n ##1 !line_rst_n |-> !rx0_tready && !rx1_tready && !ord_tvalid)
  else $error("wt_top: a line port is active in line reset");

endmodule
