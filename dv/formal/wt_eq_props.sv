// Release timing and buffer free properties of the equalizer.
`ifdef WT_FORMAL_TAPS

// FORMAL TAPS
// Read with the unit, whose own implications the proof front end cannot take.
module wt_eq_taps
  import wt_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  wt_beat_map_t [    WT_LANES-1:0] beat_map,
    input  wt_stamp_t                       cycle,
    output wt_release_t  [    WT_LANES-1:0] release_beat,
    output logic         [2**WT_RBUF_W-1:0] rbuf_free
);

  // Results and reported positions steer only the released sets and the late-hit events,
  // never a release cycle or a free, so the proof ties them to zero.
  wt_beat_map_t [WT_LANES-1:0] beat_in;

  always_comb begin
    beat_in = beat_map;
    for (int lane = 0; lane < WT_LANES; lane++) begin
      for (int p = 0; p < 2; p++) begin
        beat_in[lane].part[p].positions = '0;
      end
    end
  end

  wt_eq #(
      .CFG(WT_CFG_FULL)
  ) u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .beat_map(beat_in),
      .res_data('0),
      .cycle(cycle),
      .res_read(),
      .release_beat(release_beat),
      .rbuf_free(rbuf_free),
      .event_out(),
      .count()
  );

endmodule

`else

// A beat map pushed with stamp s is expected as a release, and its frees as rbuf_free pulses,
// in cycle s + WT_REL_AT. A history vector per lane marks the pushed stamps by their age
// (bit k: the stamp of cycle - k), so every release and free can be traced to its push. A
// tagged push per lane and per followed buffer must come out at its due cycle.
module wt_eq_props
  import wt_pkg::*;
#(
    parameter int unsigned TRACKERS = 2 ** WT_RBUF_W  // result buffers followed
) (
    input logic                            clk,
    input logic                            rst_n,
    input wt_stamp_t                       cycle,
    input wt_beat_map_t [    WT_LANES-1:0] beat_map,
    input wt_release_t  [    WT_LANES-1:0] release_beat,
    input logic         [2**WT_RBUF_W-1:0] rbuf_free,
    input logic         [   WT_RBUF_W-1:0] track_base,    // buffer of tracker 0
    input logic         [    WT_LANES-1:0] tag_pick       // follow this push
);

  localparam int unsigned AGE_MIN = 8;  // earliest push after the stamp
  localparam int unsigned AGE_MAX = WT_REL_AT - 4;  // latest push that still pops in time
  localparam int unsigned AGES = WT_REL_AT + 1;

  typedef logic [AGES-1:0] ages_t;

  function automatic ages_t age_bit(input wt_stamp_t now, input wt_stamp_t stamp);
    return ages_t'(1) << wt_stamp_t'(now - stamp);
  endfunction

  function automatic logic frees(input wt_beat_map_t map, input logic [WT_RBUF_W-1:0] buffer);
    logic result;
    result = 1'b0;
    for (int p = 0; p < 2; p++) begin
      result = result || (map.part[p].valid && map.part[p].free && map.part[p].rbuf == buffer);
    end
    return result;
  endfunction

  logic [WT_LANES-1:0] push;

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_push
    assign push[lane] = beat_map[lane].valid &&
        wt_stamp_t'(cycle - beat_map[lane].stamp) >= wt_stamp_t'(AGE_MIN) &&
        wt_stamp_t'(cycle - beat_map[lane].stamp) <= wt_stamp_t'(AGE_MAX);
  end

  // a beat map that frees one buffer from both its parts
  logic [WT_LANES-1:0] both_parts;

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_both
    assign both_parts[lane] = beat_map[lane].part[0].valid && beat_map[lane].part[0].free &&
        beat_map[lane].part[1].valid && beat_map[lane].part[1].free &&
        beat_map[lane].part[0].rbuf == beat_map[lane].part[1].rbuf;
  end

  // RELEASES
  ages_t [WT_LANES-1:0] pushed;
  logic [WT_LANES-1:0] tag_out;
  wt_beat_map_t [WT_LANES-1:0] tag_map;
  logic [WT_LANES-1:0] tag_due;

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_release
    assign tag_due[lane] = tag_out[lane] &&
        wt_stamp_t'(cycle - tag_map[lane].stamp) == wt_stamp_t'(WT_REL_AT);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pushed[lane]  <= '0;
        tag_out[lane] <= 1'b0;
        tag_map[lane] <= '0;
      end else begin
        pushed[lane] <= (pushed[lane] | (push[lane] ? age_bit(
            cycle, beat_map[lane].stamp
        ) : '0)) << 1;
        if (tag_due[lane]) begin
          tag_out[lane] <= 1'b0;
        end else if (!tag_out[lane] && tag_pick[lane] && push[lane]) begin
          tag_out[lane] <= 1'b1;
          tag_map[lane] <= beat_map[lane];
        end
      end
    end
  end

  // BUFFER FREES
  // Tracker i follows buffer track_base + i, with the ages of its pending frees and one
  // tagged free.
  logic [TRACKERS-1:0] free_asked;
  logic [TRACKERS-1:0] free_twice;
  logic [TRACKERS-1:0] free_seen;
  logic [TRACKERS-1:0] free_tag_due;

  for (genvar i = 0; i < TRACKERS; i++) begin : g_buffer
    logic [WT_RBUF_W-1:0] buffer;
    ages_t pending;
    ages_t request;
    logic tag_out;
    wt_stamp_t tag_stamp;

    assign buffer = track_base + WT_RBUF_W'(i);

    always_comb begin
      request = '0;
      free_twice[i] = 1'b0;
      for (int lane = 0; lane < WT_LANES; lane++) begin
        if (push[lane] && frees(beat_map[lane], buffer)) begin
          free_twice[i] = free_twice[i] || both_parts[lane] ||
              ((request | pending) & age_bit(cycle, beat_map[lane].stamp)) != '0;
          request = request | age_bit(cycle, beat_map[lane].stamp);
        end
      end
    end

    assign free_tag_due[i] = tag_out && wt_stamp_t'(cycle - tag_stamp) == wt_stamp_t'(WT_REL_AT);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending   <= '0;
        tag_out   <= 1'b0;
        tag_stamp <= '0;
      end else begin
        pending <= (pending | request) << 1;
        if (free_tag_due[i]) begin
          tag_out <= 1'b0;
        end else if (!tag_out && request != '0) begin
          tag_out <= 1'b1;
          tag_stamp <= (push[0] && frees(
              beat_map[0], buffer
          )) ? beat_map[0].stamp : beat_map[1].stamp;
        end
      end
    end

    assign free_asked[i] = pending[WT_REL_AT];
    assign free_seen[i]  = rbuf_free[buffer];
  end

  // ASSERTIONS
  // Each property is one expression under its clock, so the proof and the simulator
  // read the same text.
  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane_checks
    a_push_window :
    assert property (@(posedge clk) disable iff (!rst_n) !beat_map[lane].valid || push[lane])
    else $error("wt_eq_props: beat map outside its push window");

    a_release_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        !release_beat[lane].valid ||
        wt_stamp_t'(cycle - release_beat[lane].stamp) == wt_stamp_t'(WT_REL_AT))
    else $error("wt_eq_props: release not at stamp + WT_REL_AT");

    a_release_asked :
    assert property (@(posedge clk) disable iff (!rst_n)
        !release_beat[lane].valid || pushed[lane][WT_REL_AT])
    else $error("wt_eq_props: release of a beat map never pushed");

    a_release_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        !tag_due[lane] || (release_beat[lane].valid &&
        release_beat[lane].stamp == tag_map[lane].stamp &&
        release_beat[lane].story == tag_map[lane].story &&
        release_beat[lane].start == tag_map[lane].start &&
        release_beat[lane].last == tag_map[lane].last &&
        release_beat[lane].trunc == tag_map[lane].trunc))
    else $error("wt_eq_props: beat map lost or released with another beat's fields");
  end

  a_free_asked :
  assert property (@(posedge clk) disable iff (!rst_n) (free_seen & ~free_asked) == '0)
  else $error("wt_eq_props: buffer freed out of its release cycle or unasked");

  a_free_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (free_tag_due & ~free_seen) == '0)
  else $error("wt_eq_props: buffer free lost");

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) free_twice == '0)
  else $error("wt_eq_props: two frees of one buffer due in one cycle");

endmodule

`ifdef WT_FORMAL

// FORMAL HARNESS
module wt_eq_formal
  import wt_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input wt_beat_map_t [ WT_LANES-1:0] beat_map,
    input wt_stamp_t                    cycle,
    input logic         [WT_RBUF_W-1:0] track_base,
    input logic         [ WT_LANES-1:0] tag_pick
);

  wt_release_t [WT_LANES-1:0] release_beat;
  logic [2**WT_RBUF_W-1:0] rbuf_free;

  wt_eq_taps u_taps (
      .clk(clk),
      .rst_n(rst_n),
      .beat_map(beat_map),
      .cycle(cycle),
      .release_beat(release_beat),
      .rbuf_free(rbuf_free)
  );

  wt_eq_props #(
      .TRACKERS(1)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .beat_map(beat_map),
      .release_beat(release_beat),
      .rbuf_free(rbuf_free),
      .track_base(track_base),
      .tag_pick(tag_pick)
  );

  // ENVIRONMENT
  // Every run starts in reset. The line cycle counts up, each lane pushes its beat maps in
  // stamp order inside the push window, and the tracked buffer stays the same. Stamp order
  // is asked only against a push that can still be in flight, because the 16-bit stamps wrap.
  localparam wt_stamp_t RECENT = 16'd256;
  logic started = 1'b0;
  wt_stamp_t cycle_last;
  logic [WT_RBUF_W-1:0] track_last;
  logic [WT_LANES-1:0] pushed_any;
  wt_stamp_t [WT_LANES-1:0] pushed_stamp;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    cycle_last <= cycle;
    track_last <= track_base;
  end

  logic [WT_LANES-1:0][8:0] idle;  // cycles since the last push, saturated past RECENT

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_any <= '0;
      pushed_stamp <= '0;
      idle <= '0;
    end else begin
      for (int lane = 0; lane < WT_LANES; lane++) begin
        if (beat_map[lane].valid) begin
          pushed_any[lane] <= 1'b1;
          pushed_stamp[lane] <= beat_map[lane].stamp;
          idle[lane] <= 9'd1;
        end else if (idle[lane] <= 9'(RECENT)) begin
          idle[lane] <= idle[lane] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (cycle == wt_stamp_t'(cycle_last + 1'b1));
      assume (track_base == track_last);
    end
    assume (u_props.free_twice == '0);
    for (int lane = 0; lane < WT_LANES; lane++) begin
      assume (!beat_map[lane].valid || u_props.push[lane]);
    end
    for (int lane = 0; lane < WT_LANES; lane++) begin
      if (beat_map[lane].valid) begin
        if (pushed_any[lane] && idle[lane] <= 9'(RECENT)) begin
          assume (wt_stamp_t'(beat_map[lane].stamp - pushed_stamp[lane]) != '0);
          assume (wt_stamp_t'(beat_map[lane].stamp - pushed_stamp[lane]) < 16'h8000);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && u_props.tag_due[0] && u_props.tag_due[1]);
    cover (rst_n && u_props.free_tag_due[0] && rbuf_free != '0);
  end

endmodule

`else

// SIMULATION BINDING
bind wt_eq wt_eq_props u_props (
    .clk(clk),
    .rst_n(rst_n),
    .cycle(cycle),
    .beat_map(beat_map),
    .release_beat(release_beat),
    .rbuf_free(rbuf_free),
    .track_base('0),
    .tag_pick('1)
);

`endif

`endif
