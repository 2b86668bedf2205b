// Headline capture: every winning story's headline, crossed to the host clock for channel C2H1.
module wt_csr_capture
  import wt_pkg::*;
#(
    parameter type story_rec_t = wt_story_rec_t,
    parameter type lane_beat_t = wt_lane_beat_t,
    parameter type verdict_t = wt_verdict_t,
    parameter type stream_t = wt_stream_t,
    parameter int unsigned DATA_DEPTH = 128,  // 64-bit words per lane
    parameter int unsigned HEADER_DEPTH = 4,  // records per lane
    parameter int unsigned SYNC_STAGES = 2
) (
    // LINE CLOCK
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      cross_line_rst_n,  // low while the crossings are down
    input  logic                      line_clear,        // clear the line crossing outputs
    input  logic                      host_up,
    input  logic                      enable,            // CONTROL.CAPTURE, host clock
    input  story_rec_t [WT_LANES-1:0] story,
    input  lane_beat_t [WT_LANES-1:0] lane_beat,
    input  verdict_t   [WT_LANES-1:0] verdict,
    output logic       [         1:0] drops,             // records dropped in this cycle

    // HOST CLOCK
    input  logic    clk_host,
    input  logic    rst_host_n,
    input  logic    cross_host_rst_n,
    input  logic    host_clear,
    output stream_t c2h,
    input  logic    c2h_ready
);

  localparam int unsigned DATA_LEVEL_W = $clog2(DATA_DEPTH) + 1;
  localparam int unsigned HEADER_LEVEL_W = $clog2(HEADER_DEPTH) + 1;

  typedef struct packed {
    logic [WT_HL_LEN_W-1:0] length;        // headline bytes stored
    logic [4:0]             record_units;  // record length in 32-byte units
    logic                   lane;
    wt_feed_t               feed;
    logic                   truncated;
    logic                   fcs_bad;
    logic [WT_CAT_W-1:0]    category;
    wt_story_t              story;
    logic [WT_SEQ_W-1:0]    seq;
    logic [WT_SID_W-1:0]    story_id;
    wt_tod_t                tod_frame;
  } header_t;

  // ENABLE
  logic enable_line;

  wt_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_enable_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(enable),
      .q(enable_line)
  );

  // LANES AND CROSSINGS
  logic [WT_LANES-1:0] header_valid;
  header_t [WT_LANES-1:0] header_out;
  logic [WT_LANES-1:0] header_pop;
  logic [WT_LANES-1:0] data_valid;
  logic [WT_LANES-1:0][63:0] data_out;
  logic [WT_LANES-1:0] data_pop;
  logic [WT_LANES-1:0] lane_drop;

  for (genvar l = 0; l < WT_LANES; l++) begin : g_lane
    logic data_push;
    logic [63:0] data_word;
    logic [DATA_LEVEL_W-1:0] data_free;
    logic header_push;
    header_t header_in;
    logic [HEADER_LEVEL_W-1:0] header_free;

    wt_csr_capture_lane #(
        .story_rec_t(story_rec_t),
        .lane_beat_t(lane_beat_t),
        .verdict_t(verdict_t),
        .header_t(header_t),
        .DATA_LEVEL_W(DATA_LEVEL_W),
        .HEADER_LEVEL_W(HEADER_LEVEL_W)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .cross_rst_n(cross_line_rst_n),
        .enable(enable_line),
        .host_up(host_up),
        .story(story[l]),
        .beat(lane_beat[l]),
        .verdict(verdict[l]),
        .data_push(data_push),
        .data_word(data_word),
        .data_free(data_free),
        .header_push(header_push),
        .header(header_in),
        .header_free(header_free),
        .drop(lane_drop[l])
    );

    wt_cdc_fifo #(
        .data_t(logic [63:0]),
        .DEPTH(DATA_DEPTH),
        .SYNC_STAGES(SYNC_STAGES)
    ) u_data_fifo (
        .wclk(clk),
        .wrst_n(cross_line_rst_n),
        .wclear(line_clear),
        .push(data_push),
        .wdata(data_word),
        .wfree(data_free),
        .rclk(clk_host),
        .rrst_n(cross_host_rst_n),
        .rclear(host_clear),
        .rvalid(data_valid[l]),
        .rdata(data_out[l]),
        .pop(data_pop[l])
    );

    wt_cdc_fifo #(
        .data_t(header_t),
        .DEPTH(HEADER_DEPTH),
        .SYNC_STAGES(SYNC_STAGES)
    ) u_header_fifo (
        .wclk(clk),
        .wrst_n(cross_line_rst_n),
        .wclear(line_clear),
        .push(header_push),
        .wdata(header_in),
        .wfree(header_free),
        .rclk(clk_host),
        .rrst_n(cross_host_rst_n),
        .rclear(host_clear),
        .rvalid(header_valid[l]),
        .rdata(header_out[l]),
        .pop(header_pop[l])
    );
  end

  assign drops = 2'(lane_drop[0]) + 2'(lane_drop[1]);

  // HOST SIDE
  wt_csr_capture_host #(
      .header_t(header_t),
      .stream_t(stream_t)
  ) u_host (
      .clk_host(clk_host),
      .rst_host_n(rst_host_n),
      .cross_rst_n(cross_host_rst_n),
      .header_valid(header_valid),
      .header(header_out),
      .header_pop(header_pop),
      .data_valid(data_valid),
      .data(data_out),
      .data_pop(data_pop),
      .c2h(c2h),
      .c2h_ready(c2h_ready)
  );

  // ASSERTIONS
  if (WT_LANES != 2) begin : g_lane_check
    $error("wt_csr_capture: the drop count is sized for two lanes");
  end

  if (DATA_DEPTH < 32) begin : g_depth_check
    $error("wt_csr_capture: a lane FIFO must hold one 256-byte headline");
  end

  a_drop_only_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) host_up && !enable_line |-> lane_drop == '0)
  else $error("wt_csr_capture: record dropped while capture is off");

endmodule
