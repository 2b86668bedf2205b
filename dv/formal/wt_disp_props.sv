// Event queue room and no-context record properties of the dispatcher.
`ifdef WT_FORMAL_TAPS

// FORMAL TAPS
// Read with the unit, whose own implications the proof front end cannot take. The unit runs
// with two engines and every width at full size. The proof script cuts the grant of each lane
// to a free input, so the properties hold for every pick of contexts and buffers, and the
// pick with its busy flags drops out of the model.
module wt_disp_taps
  import wt_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  wt_sym_group_t [WT_LANES-1:0]      sym,
    input  wt_story_rec_t [WT_LANES-1:0]      story,
    output logic          [         1:0]      event_push,
    output logic          [         1:0]      event_kept,
    output logic          [         2:0]      event_space,
    output logic          [         2:0]      event_count,
    output logic          [WT_LANES-1:0]      headline_active,
    output logic          [WT_LANES-1:0][8:0] received
);

  wt_disp #(
      .CFG(WT_CFG_SMALL)
  ) u_disp (
      .clk(clk),
      .rst_n(rst_n),
      .sym(sym),
      .story(story),
      .twr('0),
      .ver('0),
      .rbuf_free('0),
      .ctx_free('0),
      .ctx_load(),
      .win_write(),
      .beat_map(),
      .busy(),
      .event_out(),
      .count()
  );

  assign event_push  = u_disp.event_push;
  assign event_kept  = u_disp.event_kept;
  assign event_space = u_disp.event_space;
  assign event_count = u_disp.event_count;

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane
    assign headline_active[lane] = u_disp.g_lane[lane].u_lane.headline_active;
    assign received[lane] = u_disp.g_lane[lane].u_lane.received;
  end

endmodule

`else

// The no-context records of both lanes go into a 4-record queue that pops one a cycle. Each
// lane drops at most one window every two cycles, and a window 0 given up after its wait can
// add one more. The queue keeps up because a lane's next headline starts at least GAP idle
// cycles after the last group of the one before. A frame carries one message, and at least
// 74 bytes of headers come before its headline, so there are 9 beats without headline bytes
// between two headlines of one line even with no gap between the frames.
module wt_disp_props
  import wt_pkg::*;
#(
    parameter int unsigned GAP = 9
) (
    input logic                clk,
    input logic                rst_n,
    input logic [WT_LANES-1:0] sym_start,
    input logic [WT_LANES-1:0] sym_last,
    input logic [         1:0] event_push,
    input logic [         1:0] event_kept,
    input logic [         2:0] event_space,
    input logic [         2:0] event_count
);

  // HEADLINE GAP
  logic [WT_LANES-1:0][3:0] gap_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_left <= '0;
    end else begin
      for (int lane = 0; lane < WT_LANES; lane++) begin
        if (sym_last[lane]) begin
          gap_left[lane] <= 4'(GAP);
        end else if (gap_left[lane] != '0) begin
          gap_left[lane] <= gap_left[lane] - 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
  // Each property is one expression under its clock, so the proof and the simulator
  // read the same text. The gap is the premise of the proof, checked here in simulation.
  a_headline_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sym_start & {gap_left[1] != '0, gap_left[0] != '0}) == '0)
  else $error("wt_disp_props: headline started within the gap after the previous one");

  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_push <= event_space)
  else $error("wt_disp_props: more no-context records than free queue places");

  a_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) event_kept == event_push)
  else $error("wt_disp_props: a no-context record was not queued");

  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_n) event_count <= 3'd4)
  else $error("wt_disp_props: event queue holds more than four records");

endmodule

`ifdef WT_FORMAL

// FORMAL HARNESS
module wt_disp_formal
  import wt_pkg::*;
#(
    parameter int unsigned GAP = 9
) (
    input logic                         clk,
    input logic                         rst_n,
    input wt_sym_group_t [WT_LANES-1:0] sym,
    input wt_story_rec_t [WT_LANES-1:0] story
);

  logic [WT_LANES-1:0] sym_start;
  logic [WT_LANES-1:0] sym_last;
  logic [1:0] event_push;
  logic [1:0] event_kept;
  logic [2:0] event_space;
  logic [2:0] event_count;
  logic [WT_LANES-1:0] headline_active;
  logic [WT_LANES-1:0][8:0] received;

  wt_disp_taps u_taps (
      .clk(clk),
      .rst_n(rst_n),
      .sym(sym),
      .story(story),
      .event_push(event_push),
      .event_kept(event_kept),
      .event_space(event_space),
      .event_count(event_count),
      .headline_active(headline_active),
      .received(received)
  );

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_sym
    assign sym_start[lane] = sym[lane].start;
    assign sym_last[lane]  = sym[lane].last;
  end

  wt_disp_props #(
      .GAP(GAP)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .sym_start(sym_start),
      .sym_last(sym_last),
      .event_push(event_push),
      .event_kept(event_kept),
      .event_space(event_space),
      .event_count(event_count)
  );

  // ENVIRONMENT
  // Every run starts in reset. The lane inputs keep the rules the lanes assert on them, and
  // headlines keep the gap.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume ((sym_start & {u_props.gap_left[1] != '0, u_props.gap_left[0] != '0}) == '0);
    end
  end

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane
    always_comb begin
      if (rst_n) begin
        assume (((sym[lane].valid + 8'd1) & sym[lane].valid) == '0);
        assume (!((sym[lane].valid != '0) || sym[lane].last) || sym[lane].start ||
            headline_active[lane]);
        assume (!sym[lane].start || !headline_active[lane]);
        assume (received[lane] <= 9'd256);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && (event_push == 2'd2) && (event_count == 3'd3));
    cover (rst_n && (event_count == 3'd4));
  end

endmodule

`else

// SIMULATION BINDING
bind wt_disp wt_disp_props u_props (
    .clk(clk),
    .rst_n(rst_n),
    .sym_start({sym[1].start, sym[0].start}),
    .sym_last({sym[1].last, sym[0].last}),
    .event_push(event_push),
    .event_kept(event_kept),
    .event_space(event_space),
    .event_count(event_count)
);

`endif

`endif
