// BAR0 registers, shadow-and-commit table loader and the crossings between host and line clocks.
module wt_csr
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type req_beat_t = wt_req_beat_t,
    parameter type cpl_beat_t = wt_cpl_beat_t,
    parameter type twr_t = wt_twr_t,
    parameter type event_req_t = wt_event_req_t,
    parameter type event_t = wt_event_t,
    parameter type reg_req_t = wt_reg_req_t,
    parameter type reg_rsp_t = wt_reg_rsp_t,
    parameter type stream_t = wt_stream_t,
    parameter type story_rec_t = wt_story_rec_t,
    parameter type lane_beat_t = wt_lane_beat_t,
    parameter type verdict_t = wt_verdict_t,
    parameter int unsigned COUNT_SOURCES = 8,
    parameter int unsigned EVENT_SOURCES = 4,
    parameter int unsigned BAR0_ADDR_W = 14
) (
    // HOST CLOCK
    input  logic      clk_host,
    input  logic      rst_host_n,
    input  req_beat_t cq,
    output logic      cq_ready,
    output cpl_beat_t cc,
    input  logic      cc_ready,
    input  wt_link_t  link,

    // DMA UNIT
    output reg_req_t reg_req,
    input  reg_rsp_t reg_rsp,
    input  stream_t  h2c_table,          // H2C0
    output logic     h2c_table_ready,
    output stream_t  c2h_event,          // C2H0
    input  logic     c2h_event_ready,
    output stream_t  c2h_capture,        // C2H1
    input  logic     c2h_capture_ready,
    output logic     err_event,

    // LINE CLOCK
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    output twr_t                                                   twr,
    output wt_ver_t                                                ver,
    output wt_settings_t                                           settings,
    output logic         [     WT_RULES-1:0]                       arm,
    output logic                                                   kill_set,
    output logic                                                   kill_clear,
    output logic                                                   rule_enable,
    input  wt_busy_t                                               busy,
    input  logic         [COUNT_SOURCES-1:0][WT_COUNTERS-1:0][1:0] count,
    input  event_req_t   [EVENT_SOURCES-1:0]                       events,
    input  logic         [     WT_RULES-1:0]                       armed,
    input  logic                                                   kill_active,
    input  logic                                                   kill_pin,     // asynchronous
    input  story_rec_t   [     WT_LANES-1:0]                       story,
    input  lane_beat_t   [     WT_LANES-1:0]                       lane_beat,
    input  verdict_t     [     WT_LANES-1:0]                       verdict
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned REC_DEPTH = 64;
  localparam int unsigned CROSS_EVENT_DEPTH = 8;
  localparam int unsigned EVENT_DEPTH = 256;
  localparam int unsigned CPL_DEPTH = 4;
  localparam int unsigned REC_LEVEL_W = $clog2(REC_DEPTH) + 1;
  localparam int unsigned EVENT_LEVEL_W = $clog2(CROSS_EVENT_DEPTH) + 1;

  // Loader record: a table write, a commit (table COMMIT) or a settings word under its BAR0 offset
  typedef struct packed {
    logic setting;
    wt_table_e table_id;
    logic [15:0] addr;
    logic [63:0] data;
  } rec_t;

  typedef struct packed {
    logic kill_set;
    logic kill_clear;
    logic [WT_RULES-1:0] arm;
  } cmd_t;

  // RESET CROSSINGS
  // Each domain's halves of the crossings are reset by that domain's reset or, through the
  // handshake, on its own clock when the other domain goes down.
  logic cross_host_rst_n;
  logic cross_line_rst_n;
  logic host_clear;
  logic line_clear;
  logic line_up;
  logic host_up;

  wt_csr_reset #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_reset (
      .clk_host(clk_host),
      .rst_host_n(rst_host_n),
      .host_rst_n(cross_host_rst_n),
      .host_clear(host_clear),
      .line_up(line_up),
      .clk(clk),
      .rst_n(rst_n),
      .line_rst_n(cross_line_rst_n),
      .line_clear(line_clear),
      .host_up(host_up)
  );

  // LINE LEVELS TO THE HOST
  logic applied_toggle;
  logic applied_toggle_host;
  logic rules_enabled_host;
  logic kill_pin_host;

  wt_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_applied_sync (
      .clk(clk_host),
      .rst_n(cross_host_rst_n),
      .d(applied_toggle),
      .q(applied_toggle_host)
  );

  wt_sync #(
      .WIDTH(2),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(2'b00)
  ) u_level_sync (
      .clk(clk_host),
      .rst_n(rst_host_n),
      .d({rule_enable, kill_pin}),
      .q({rules_enabled_host, kill_pin_host})
  );

  // HOST SIDE
  logic rec_push;
  rec_t rec_wdata;
  logic [REC_LEVEL_W-1:0] rec_free;
  logic cmd_src_valid;
  logic cmd_src_ready;
  cmd_t cmd_src_data;
  logic read_src_valid;
  logic read_src_ready;
  logic [15:0] read_src_offset;
  logic reply_dst_valid;
  logic [63:0] reply_dst_data;
  logic event_rvalid;
  event_t event_rdata;
  logic event_take;
  logic capture;

  wt_csr_host #(
      .req_beat_t(req_beat_t),
      .cpl_beat_t(cpl_beat_t),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .stream_t(stream_t),
      .event_t(event_t),
      .rec_t(rec_t),
      .cmd_t(cmd_t),
      .BAR0_ADDR_W(BAR0_ADDR_W),
      .CPL_DEPTH(CPL_DEPTH),
      .REC_LEVEL_W(REC_LEVEL_W),
      .EVENT_DEPTH(EVENT_DEPTH)
  ) u_host (
      .clk_host(clk_host),
      .rst_host_n(rst_host_n),
      .cross_rst_n(cross_host_rst_n),
      .line_up(line_up),
      .cq(cq),
      .cq_ready(cq_ready),
      .cc(cc),
      .cc_ready(cc_ready),
      .link(link),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .h2c(h2c_table),
      .h2c_ready(h2c_table_ready),
      .c2h(c2h_event),
      .c2h_ready(c2h_event_ready),
      .err_event(err_event),
      .capture(capture),
      .rec_push(rec_push),
      .rec_data(rec_wdata),
      .rec_free(rec_free),
      .cmd_valid(cmd_src_valid),
      .cmd_data(cmd_src_data),
      .cmd_ready(cmd_src_ready),
      .read_valid(read_src_valid),
      .read_offset(read_src_offset),
      .read_ready(read_src_ready),
      .reply_valid(reply_dst_valid),
      .reply_data(reply_dst_data),
      .event_valid(event_rvalid),
      .event_data(event_rdata),
      .event_take(event_take),
      .applied_toggle(applied_toggle_host),
      .rules_enabled(rules_enabled_host),
      .kill_pin(kill_pin_host)
  );

  // CROSSINGS
  logic rec_rvalid;
  rec_t rec_rdata;
  logic rec_pop;
  logic cmd_dst_valid;
  cmd_t cmd_dst_data;
  logic read_dst_valid;
  logic [15:0] read_dst_offset;
  logic reply_src_valid;
  logic reply_src_ready;
  logic [63:0] reply_src_data;
  logic event_push;
  event_t event_wdata;
  logic [EVENT_LEVEL_W-1:0] event_free;

  wt_cdc_fifo #(
      .data_t(rec_t),
      .DEPTH(REC_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_rec_fifo (
      .wclk(clk_host),
      .wrst_n(cross_host_rst_n),
      .wclear(host_clear),
      .push(rec_push),
      .wdata(rec_wdata),
      .wfree(rec_free),
      .rclk(clk),
      .rrst_n(cross_line_rst_n),
      .rclear(line_clear),
      .rvalid(rec_rvalid),
      .rdata(rec_rdata),
      .pop(rec_pop)
  );

  wt_cdc_handshake #(
      .data_t(cmd_t),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_cmd (
      .src_clk  (clk_host),
      .src_rst_n(cross_host_rst_n),
      .src_clear(host_clear),
      .src_valid(cmd_src_valid),
      .src_ready(cmd_src_ready),
      .src_data (cmd_src_data),
      .dst_clk  (clk),
      .dst_rst_n(cross_line_rst_n),
      .dst_clear(line_clear),
      .dst_valid(cmd_dst_valid),
      .dst_data (cmd_dst_data)
  );

  wt_cdc_handshake #(
      .data_t(logic [15:0]),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_read (
      .src_clk  (clk_host),
      .src_rst_n(cross_host_rst_n),
      .src_clear(host_clear),
      .src_valid(read_src_valid),
      .src_ready(read_src_ready),
      .src_data (read_src_offset),
      .dst_clk  (clk),
      .dst_rst_n(cross_line_rst_n),
      .dst_clear(line_clear),
      .dst_valid(read_dst_valid),
      .dst_data (read_dst_offset)
  );

  wt_cdc_handshake #(
      .data_t(logic [63:0]),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_reply (
      .src_clk  (clk),
      .src_rst_n(cross_line_rst_n),
      .src_clear(line_clear),
      .src_valid(reply_src_valid),
      .src_ready(reply_src_ready),
      .src_data (reply_src_data),
      .dst_clk  (clk_host),
      .dst_rst_n(cross_host_rst_n),
      .dst_clear(host_clear),
      .dst_valid(reply_dst_valid),
      .dst_data (reply_dst_data)
  );

  wt_cdc_fifo #(
      .data_t(event_t),
      .DEPTH(CROSS_EVENT_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_event_fifo (
      .wclk(clk),
      .wrst_n(cross_line_rst_n),
      .wclear(line_clear),
      .push(event_push),
      .wdata(event_wdata),
      .wfree(event_free),
      .rclk(clk_host),
      .rrst_n(cross_host_rst_n),
      .rclear(host_clear),
      .rvalid(event_rvalid),
      .rdata(event_rdata),
      .pop(event_take)
  );

  // HEADLINE CAPTURE
  logic [1:0] capture_drops;

  wt_csr_capture #(
      .story_rec_t(story_rec_t),
      .lane_beat_t(lane_beat_t),
      .verdict_t(verdict_t),
      .stream_t(stream_t),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_capture (
      .clk(clk),
      .rst_n(rst_n),
      .cross_line_rst_n(cross_line_rst_n),
      .line_clear(line_clear),
      .host_up(host_up),
      .enable(capture),
      .story(story),
      .lane_beat(lane_beat),
      .verdict(verdict),
      .drops(capture_drops),
      .clk_host(clk_host),
      .rst_host_n(rst_host_n),
      .cross_host_rst_n(cross_host_rst_n),
      .host_clear(host_clear),
      .c2h(c2h_capture),
      .c2h_ready(c2h_capture_ready)
  );

  // LINE SIDE
  wt_csr_line #(
      .twr_t(twr_t),
      .event_req_t(event_req_t),
      .event_t(event_t),
      .rec_t(rec_t),
      .cmd_t(cmd_t),
      .COUNT_SOURCES(COUNT_SOURCES),
      .EVENT_SOURCES(EVENT_SOURCES),
      .EVENT_LEVEL_W(EVENT_LEVEL_W)
  ) u_line (
      .clk(clk),
      .rst_n(rst_n),
      .cross_rst_n(cross_line_rst_n),
      .cross_clear(line_clear),
      .host_up(host_up),
      .rec_valid(rec_rvalid),
      .rec_data(rec_rdata),
      .rec_pop(rec_pop),
      .cmd_valid(cmd_dst_valid),
      .cmd_data(cmd_dst_data),
      .read_valid(read_dst_valid),
      .read_offset(read_dst_offset),
      .reply_valid(reply_src_valid),
      .reply_data(reply_src_data),
      .reply_ready(reply_src_ready),
      .applied_toggle(applied_toggle),
      .event_push(event_push),
      .event_data(event_wdata),
      .event_free(event_free),
      .busy(busy),
      .count(count),
      .capture_drops(capture_drops),
      .events(events),
      .armed(armed),
      .kill_active(kill_active),
      .twr(twr),
      .ver(ver),
      .settings(settings),
      .arm(arm),
      .kill_set(kill_set),
      .kill_clear(kill_clear),
      .rule_enable(rule_enable)
  );

  // ASSERTIONS
  if (CFG.rules != WT_RULES || CFG.filters != WT_FILTERS) begin : g_cfg_check
    $error("wt_csr: rule and filter counts are fixed by the register map");
  end

  a_host_cross_reset :
  assert property (@(posedge clk_host) !rst_host_n |-> !cross_host_rst_n)
  else $error("wt_csr: host side of the crossings out of reset in a host reset");

  a_line_cross_reset :
  assert property (@(posedge clk) !rst_n |-> !cross_line_rst_n)
  else $error("wt_csr: line side of the crossings out of reset in a line reset");

  a_no_capture_in_host_reset :
  assert property (@(posedge clk_host) !rst_host_n ##1 !rst_host_n |-> !c2h_capture.valid &&
                   !c2h_event.valid)
  else $error("wt_csr: C2H record beat in host reset");

endmodule
