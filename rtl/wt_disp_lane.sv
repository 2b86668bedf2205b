// One lane of the dispatcher: symbol numbering, window starts and table, beat map.
module wt_disp_lane
  import wt_pkg::*;
#(
    parameter type sym_group_t = wt_sym_group_t,
    parameter type win_write_t = wt_win_write_t,
    parameter type beat_map_t = wt_beat_map_t,
    parameter int unsigned STAGE_DEPTH = 16,
    parameter int unsigned W0_WAIT_MAX = 8,
    localparam int unsigned WRITE_PORTS = 3,
    localparam int unsigned GROUP_SYMS = 8,
    localparam int unsigned WINDOWS = 16,
    localparam int unsigned WAIT_W = $clog2(W0_WAIT_MAX + 1)
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which lint reads as a synchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input sym_group_t group,
    input logic       story_image, // image of the lane's latest story record

    // depth-2 lookups
    output logic                       lookup_image,
    output wt_sym_t   [GROUP_SYMS-1:0] lookup_prev,
    output logic      [GROUP_SYMS-1:0] lookup_prev_valid,
    output wt_sym_t   [GROUP_SYMS-1:0] lookup_symbol,
    input  logic      [GROUP_SYMS-1:0] d2_hit,
    input  wt_state_t [GROUP_SYMS-1:0] d2_state,

    // context pick
    output logic                 request,
    output logic                 request_warm,
    output logic                 request_image,
    input  logic                 grant,
    input  logic [ WT_CTX_W-1:0] grant_ctx,
    input  logic [WT_RBUF_W-1:0] grant_rbuf,

    // no-context report and early buffer release
    output logic                     fail,
    output wt_stamp_t                fail_stamp,
    output logic      [        15:0] fail_delay,
    output wt_story_t                fail_story,
    output logic                     warm_only,
    output logic      [WT_CTX_W-1:0] warm_only_ctx,

    output logic headline_active,
    output logic headline_image,

    output win_write_t [WRITE_PORTS-1:0] win_write,
    output beat_map_t beat_map
);

  localparam int unsigned POS_W = WT_POS_W + 1;  // counts to 256
  localparam int unsigned NUM_W = $clog2(GROUP_SYMS + 1);

  typedef enum logic [1:0] {
    WIN_NONE,
    WIN_PENDING,
    WIN_ACTIVE,
    WIN_LOST
  } win_state_e;

  // HEADLINE STATE
  logic tag;
  logic image;
  wt_story_t story_number;
  logic [POS_W-1:0] next_pos;
  wt_sym_t prev_symbol;
  logic ended;
  logic [POS_W-1:0] end_pos;

  // window table, two headlines deep
  win_state_e win_state[2][WINDOWS];
  logic [WT_CTX_W-1:0] win_ctx[2][WINDOWS];
  logic [WT_RBUF_W-1:0] win_rbuf[2][WINDOWS];

  // window 0
  logic w0_pending;
  logic [WAIT_W-1:0] w0_wait;
  wt_stamp_t w0_stamp;
  logic w0_done;  // every symbol and the end mark written

  // GROUP DECODE
  logic start_now;
  logic accept;
  logic [NUM_W-1:0] sym_count;
  logic [POS_W-1:0] base;
  logic [POS_W-1:0] received;
  logic [POS_W-1:0] group_end;
  logic tag_now;
  wt_story_t story_now;
  logic last_now;
  logic has_symbols;
  logic ended_now;
  logic [POS_W-1:0] end_now;
  logic [GROUP_SYMS:0] taken;  // symbols taken by the headline, top bit clear
  logic [GROUP_SYMS-1:0] group_taken;

  assign start_now = group.start;
  assign accept = start_now || headline_active;
  assign base = start_now ? '0 : next_pos;
  assign tag_now = start_now ? !tag : tag;
  assign story_now = start_now ? group.story : story_number;
  assign last_now = accept && group.last;

  // The valid bits are packed from symbol 0 (a_group_packed), so the count is the place of
  // the last one and needs no adder.
  always_comb begin
    sym_count = '0;
    for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
      if (group.valid[i] && ((i == GROUP_SYMS - 1) || !group.valid[(i+1)%GROUP_SYMS])) begin
        sym_count = sym_count | NUM_W'(i + 1);
      end
    end
    if (!accept) begin
      sym_count = '0;
    end
  end

  assign taken = {1'b0, accept ? group.valid : '0};
  assign group_taken = taken[GROUP_SYMS-1:0];
  assign received = base + POS_W'(sym_count);
  assign group_end = received - 1'b1;
  assign ended_now = last_now || (ended && !start_now);
  assign end_now = last_now ? group_end : end_pos;

  // DEPTH-2 LOOKUP
  // The image is chosen from registers alone, because the start flag arrives late and the
  // image selects among every row of the map. A start never comes while a headline is active
  // (a_start_after_end), and the lookups of a group outside a headline are not used.
  assign lookup_image = headline_active ? image : story_image;

  always_comb begin
    for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
      lookup_symbol[i] = group.symbol[i];
      if (i == 0) begin
        lookup_prev[i] = prev_symbol;
        lookup_prev_valid[i] = base != '0;
      end else begin
        lookup_prev[i] = group.symbol[i-1];
        lookup_prev_valid[i] = 1'b1;
      end
    end
  end

  // WINDOW STARTS
  // Window k > 0 starts at position 16k-15, so at most one of them begins in a group.
  logic warm_in_group;
  logic warm_ready;
  logic w0_ready;
  logic w0_abandon;
  logic w0_want;
  logic start_warm;
  logic start_w0;
  logic base_zero;  // plan of the group's windows
  logic [3:0] warm_offset;
  logic [3:0] warm_index;
  logic warm_index_ok;

  assign warm_in_group = (warm_offset < 4'(GROUP_SYMS)) && group_taken[warm_offset[2:0]];

  // A window that begins in the last group never receives its reported positions, so it is
  // not started.
  assign warm_ready = warm_in_group && warm_index_ok && !last_now;

  assign w0_ready = taken[0] && base_zero;
  assign has_symbols = !base_zero || taken[0];
  assign w0_abandon = w0_pending && !warm_ready && (32'(w0_wait) >= W0_WAIT_MAX);
  assign w0_want = (w0_pending || w0_ready) && !w0_abandon;

  assign request = warm_ready || w0_want;
  assign request_warm = warm_ready;
  assign request_image = start_now ? story_image : image;
  assign start_warm = warm_ready && grant;
  assign start_w0 = !warm_ready && w0_want && grant;

  // no-context report
  always_comb begin
    fail = (warm_ready && !grant) || w0_abandon;
    fail_stamp = w0_stamp;
    fail_delay = 16'(w0_wait);
    for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
      if (warm_ready && (warm_offset == 4'(i))) begin
        fail_stamp = group.stamp[i];
        fail_delay = '0;
      end
    end
  end
  assign fail_story = story_now;

  // WARM-UP-ONLY WINDOW
  // A window k > 0 still running when the headline ends before 16k reports nothing.
  logic [4:0] spare_index;

  assign spare_index = 5'(end_now[POS_W-1:4]) + 5'd1;

  always_comb begin
    warm_only = last_now && has_symbols && (end_now[3:0] != '0) &&
        (spare_index < 5'(WINDOWS)) && !start_now &&
        (win_state[tag][spare_index[3:0]] == WIN_ACTIVE);
    warm_only_ctx = win_ctx[tag][spare_index[3:0]];
  end

  // HEADLINE REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headline_active <= 1'b0;
      tag <= 1'b0;
      image <= 1'b0;
      story_number <= '0;
      next_pos <= '0;
      prev_symbol <= '0;
      ended <= 1'b0;
      end_pos <= '0;
      w0_pending <= 1'b0;
      w0_wait <= '0;
      w0_stamp <= '0;
    end else begin
      if (start_now) begin
        headline_active <= !last_now;
        tag <= tag_now;
        image <= story_image;
        story_number <= group.story;
      end else if (last_now) begin
        headline_active <= 1'b0;
      end

      if (accept) begin
        next_pos <= received;
        ended <= ended_now;
        end_pos <= end_now;
      end

      for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
        if (NUM_W'(i) < sym_count) begin
          prev_symbol <= group.symbol[i];
        end
      end

      // cycles since window 0 became ready, saturated at the limit
      w0_pending <= w0_want && !start_w0;
      if (!(w0_want && !start_w0)) begin
        w0_wait <= '0;
      end else if (32'(w0_wait) < W0_WAIT_MAX) begin
        w0_wait <= w0_wait + 1'b1;
      end
      if (w0_ready) begin
        w0_stamp <= group.stamp[0];
      end
    end
  end

  // window table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < 2; t++) begin
        for (int unsigned k = 0; k < WINDOWS; k++) begin
          win_state[t][k] <= WIN_NONE;
          win_ctx[t][k]   <= '0;
          win_rbuf[t][k]  <= '0;
        end
      end
    end else begin
      if (start_now) begin
        for (int unsigned k = 0; k < WINDOWS; k++) begin
          win_state[tag_now][k] <= WIN_NONE;
        end
      end
      if (w0_ready) begin
        win_state[tag_now][0] <= WIN_PENDING;
      end
      if (w0_abandon) begin
        win_state[tag_now][0] <= WIN_LOST;
      end
      if (start_w0) begin
        win_state[tag_now][0] <= WIN_ACTIVE;
        win_ctx[tag_now][0]   <= grant_ctx;
        win_rbuf[tag_now][0]  <= grant_rbuf;
      end
      if (warm_ready) begin
        win_state[tag_now][warm_index] <= grant ? WIN_ACTIVE : WIN_LOST;
        win_ctx[tag_now][warm_index]   <= grant_ctx;
        win_rbuf[tag_now][warm_index]  <= grant_rbuf;
      end
    end
  end

  // window table flags of both tags
  logic [1:0][WINDOWS-1:0] win_known;
  logic [1:0][WINDOWS-1:0] win_pending;
  logic [1:0][WINDOWS-1:0] win_active;
  logic [1:0][WINDOWS-1:0][WT_RBUF_W-1:0] win_rbuf_flat;

  always_comb begin
    for (int unsigned t = 0; t < 2; t++) begin
      for (int unsigned k = 0; k < WINDOWS; k++) begin
        win_known[t][k] = win_state[t][k] != WIN_NONE;
        win_pending[t][k] = win_state[t][k] == WIN_PENDING;
        win_active[t][k] = win_state[t][k] == WIN_ACTIVE;
        win_rbuf_flat[t][k] = win_rbuf[t][k];
      end
    end
  end

  // WINDOW WRITES
  wt_disp_plan #(
      .win_write_t(win_write_t)
  ) u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .symbol(group.symbol),
      .d2_hit(d2_hit),
      .d2_state(d2_state),
      .taken(taken),
      .start_now(start_now),
      .last_now(last_now),
      .has_symbols(has_symbols),
      .base(base),
      .next_pos(next_pos),
      .ended(ended),
      .ended_now(ended_now),
      .end_pos(end_pos),
      .tag(tag),
      .win_active(win_active),
      .win_ctx(win_ctx),
      .base_zero(base_zero),
      .warm_offset(warm_offset),
      .warm_index(warm_index),
      .warm_index_ok(warm_index_ok),
      .warm_ready(warm_ready),
      .w0_want(w0_want),
      .start_warm(start_warm),
      .start_w0(start_w0),
      .grant(grant),
      .grant_ctx(grant_ctx),
      .w0_done(w0_done),
      .win_write(win_write)
  );

  assign headline_image = image;

  // STAMP CHANGES
  // Worked out here for the beat map, which then closes entries without comparing stamps in
  // its chain. The first symbol is compared with the last symbol taken before the group.
  wt_stamp_t last_taken_stamp;
  wt_stamp_t end_stamp;
  logic [GROUP_SYMS-1:0] stamp_new;
  logic end_same;

  always_comb begin
    end_stamp = last_taken_stamp;
    for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
      stamp_new[i] = group.stamp[i] != ((i == 0) ? last_taken_stamp : group.stamp[(i+GROUP_SYMS-1)%GROUP_SYMS]);
      if (NUM_W'(i) < sym_count) begin
        end_stamp = group.stamp[i];
      end
    end
    end_same = end_stamp == group.last_stamp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_taken_stamp <= '0;
    end else begin
      last_taken_stamp <= end_stamp;
    end
  end

  // BEAT MAP
  wt_disp_map #(
      .sym_group_t(sym_group_t),
      .beat_map_t (beat_map_t),
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .group_in(group),
      .sym_count_in(sym_count),
      .taken_in(taken[GROUP_SYMS-1:0]),
      .start_now_in(start_now),
      .last_now_in(last_now),
      .base_in(base),
      .tag_in(tag),
      .tag_now_in(tag_now),
      .story_now_in(story_now),
      .stamp_new_in(stamp_new),
      .end_same_in(end_same),
      .win_known(win_known),
      .win_pending(win_pending),
      .win_active(win_active),
      .win_rbuf(win_rbuf_flat),
      .beat_map(beat_map)
  );

  // ASSERTIONS
  a_group_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((group.valid + 8'd1) & group.valid) == '0)
  else $error("wt_disp_lane: symbol group not packed from symbol 0");

  a_group_in_headline :
  assert property (@(posedge clk) disable iff (!rst_n) (group.valid != '0) || group.last |-> accept)
  else $error("wt_disp_lane: symbols outside a headline");

  a_positions :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(received) <= 2 ** WT_POS_W)
  else $error("wt_disp_lane: headline longer than 256 symbols");

  a_start_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) start_now |-> !headline_active)
  else $error("wt_disp_lane: headline start before the previous headline ended");

  a_lookup_image :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> lookup_image == request_image)
  else $error("wt_disp_lane: depth-2 lookup on another image than the headline's");

  a_w0_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_now |-> !w0_pending && (w0_done || (win_state[tag][0] != WIN_ACTIVE)))
  else $error("wt_disp_lane: window 0 of the previous headline still open at a start");

endmodule
