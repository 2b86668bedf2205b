// Dispatcher: cuts both lanes' headlines into windows and hands them to free scan contexts.
module wt_disp
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type sym_group_t = wt_sym_group_t,
    parameter type story_rec_t = wt_story_rec_t,
    parameter type twr_t = wt_twr_t,
    parameter type ctx_load_t = wt_ctx_load_t,
    parameter type win_write_t = wt_win_write_t,
    parameter type beat_map_t = wt_beat_map_t,
    parameter type event_req_t = wt_event_req_t,
    localparam int unsigned WRITE_PORTS = 3
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which lint reads as a synchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input sym_group_t [WT_LANES-1:0] sym,
    input story_rec_t [WT_LANES-1:0] story,

    input twr_t    twr,
    // only the image version applies here
    /* verilator lint_off UNUSEDSIGNAL */
    input wt_ver_t ver,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [2**WT_RBUF_W-1:0] rbuf_free,
    input logic [ 2**WT_CTX_W-1:0] ctx_free,

    output ctx_load_t  [WT_LANES-1:0]                  ctx_load,
    output win_write_t [WT_LANES-1:0][WRITE_PORTS-1:0] win_write,
    output beat_map_t  [WT_LANES-1:0]                  beat_map,

    output wt_busy_t                          busy,
    output event_req_t                        event_out,
    output logic       [WT_COUNTERS-1:0][1:0] count
);

  localparam int unsigned CONTEXTS = 2 * CFG.engines;
  localparam int unsigned BUFFERS = CFG.engines * CFG.result_buffers;
  localparam int unsigned BUFFER_W = 2;
  localparam int unsigned GROUP_SYMS = 8;
  localparam int unsigned FREE_DELAY = 4;  // scan result write trails its context free
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned EVENT_W = $clog2(EVENT_DEPTH);

  if ((CFG.result_buffers != 2 ** BUFFER_W) || (CONTEXTS > 2 ** WT_CTX_W) ||
      (CFG.lines != WT_LANES)) begin : g_config_error
    $error("wt_disp: configuration needs four result buffers per engine and two lanes");
  end

  // STORY RECORDS
  logic      [WT_LANES-1:0]               story_pending;
  logic      [WT_LANES-1:0]               story_image;
  wt_story_t [WT_LANES-1:0]               story_number;
  wt_feed_t  [WT_LANES-1:0]               story_feed;
  logic      [WT_LANES-1:0][WT_SEQ_W-1:0] story_seq;
  logic      [WT_LANES-1:0][WT_SID_W-1:0] story_sid;
  wt_tod_t   [WT_LANES-1:0]               story_tod;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      story_pending <= '0;
      story_image <= '0;
      story_number <= '0;
      story_feed <= '0;
      story_seq <= '0;
      story_sid <= '0;
      story_tod <= '0;
    end else begin
      for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
        if (sym[lane].start) begin
          story_pending[lane] <= 1'b0;
        end
        if (story[lane].valid) begin
          story_pending[lane] <= 1'b1;
          story_image[lane] <= story[lane].ver.image;
          story_number[lane] <= story[lane].story;
          story_feed[lane] <= story[lane].feed;
          story_seq[lane] <= story[lane].seq;
          story_sid[lane] <= story[lane].story_id;
          story_tod[lane] <= story[lane].tod_frame;
        end
      end
    end
  end

  // DEPTH-2 MAP
  logic      [WT_LANES-1:0]                 lookup_image;
  wt_sym_t   [WT_LANES-1:0][GROUP_SYMS-1:0] lookup_prev;
  logic      [WT_LANES-1:0][GROUP_SYMS-1:0] lookup_prev_valid;
  wt_sym_t   [WT_LANES-1:0][GROUP_SYMS-1:0] lookup_symbol;
  logic      [WT_LANES-1:0][GROUP_SYMS-1:0] d2_hit;
  wt_state_t [WT_LANES-1:0][GROUP_SYMS-1:0] d2_state;

  wt_disp_d2 #(
      .twr_t(twr_t)
  ) u_d2 (
      .clk(clk),
      .rst_n(rst_n),
      .twr(twr),
      .shadow_image(!ver.image),
      .image(lookup_image),
      .prev(lookup_prev),
      .prev_valid(lookup_prev_valid),
      .symbol(lookup_symbol),
      .hit(d2_hit),
      .state(d2_state)
  );

  // LANES
  logic      [WT_LANES-1:0]                request;
  logic      [WT_LANES-1:0]                request_warm;
  logic      [WT_LANES-1:0]                request_image;
  logic      [WT_LANES-1:0]                grant;
  logic      [WT_LANES-1:0][ WT_CTX_W-1:0] grant_ctx;
  logic      [WT_LANES-1:0][WT_RBUF_W-1:0] grant_rbuf;
  logic      [WT_LANES-1:0]                fail;
  wt_stamp_t [WT_LANES-1:0]                fail_stamp;
  logic      [WT_LANES-1:0][         15:0] fail_delay;
  wt_story_t [WT_LANES-1:0]                fail_story;
  logic      [WT_LANES-1:0]                warm_only;
  logic      [WT_LANES-1:0][ WT_CTX_W-1:0] warm_only_ctx;
  logic      [WT_LANES-1:0]                headline_active;
  logic      [WT_LANES-1:0]                headline_image;

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane
    wt_disp_lane #(
        .sym_group_t(sym_group_t),
        .win_write_t(win_write_t),
        .beat_map_t (beat_map_t)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .group(sym[lane]),
        .story_image(story_image[lane]),
        .lookup_image(lookup_image[lane]),
        .lookup_prev(lookup_prev[lane]),
        .lookup_prev_valid(lookup_prev_valid[lane]),
        .lookup_symbol(lookup_symbol[lane]),
        .d2_hit(d2_hit[lane]),
        .d2_state(d2_state[lane]),
        .request(request[lane]),
        .request_warm(request_warm[lane]),
        .request_image(request_image[lane]),
        .grant(grant[lane]),
        .grant_ctx(grant_ctx[lane]),
        .grant_rbuf(grant_rbuf[lane]),
        .fail(fail[lane]),
        .fail_stamp(fail_stamp[lane]),
        .fail_delay(fail_delay[lane]),
        .fail_story(fail_story[lane]),
        .warm_only(warm_only[lane]),
        .warm_only_ctx(warm_only_ctx[lane]),
        .headline_active(headline_active[lane]),
        .headline_image(headline_image[lane]),
        .win_write(win_write[lane]),
        .beat_map(beat_map[lane])
    );
  end

  // CONTEXT PICK
  // Lane A takes the lowest eligible context and lane B the highest, so they differ whenever
  // two windows fit. The pick is ranked one cycle ahead for each of the four grant outcomes
  // from the busy flags as they will be, and the grant only chooses among the ranked picks at
  // the clock edge. The grant then settles from registers, and the pick is the same as a pick
  // from the busy flags of its own cycle (a_pick_ranked).
  typedef struct packed {
    logic found;
    logic single;  // one window fits
    logic [WT_CTX_W-1:0] low_ctx;
    logic [WT_CTX_W-1:0] high_ctx;
    logic [BUFFER_W-1:0] low_buffer;
    logic [BUFFER_W-1:0] high_buffer;
  } pick_t;

  // The contexts are ranked in groups of eight, and every engine's lowest and highest free
  // buffer is found beside them, so the pick is a tree of small steps.
  localparam int unsigned GROUP_CONTEXTS = (CONTEXTS >= 8) ? 8 : CONTEXTS;
  localparam int unsigned GROUPS = CONTEXTS / GROUP_CONTEXTS;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned MEMBER_W = $clog2(GROUP_CONTEXTS);
  localparam int unsigned ENGINE_W = WT_CTX_W - 1;

  // more than one flag set, found by a tree of pairs
  function automatic logic several(input logic [CFG.engines-1:0] flags);
    logic [CFG.engines-1:0] any;
    logic [CFG.engines-1:0] many;
    any  = flags;
    many = '0;
    for (int unsigned step = 1; step < CFG.engines; step = step * 2) begin
      for (int unsigned e = 0; e + step < CFG.engines; e = e + 2 * step) begin
        many[e] = many[e] || many[e+step] || (any[e] && any[e+step]);
        any[e]  = any[e] || any[e+step];
      end
    end
    return many[0];
  endfunction

  function automatic pick_t pick_of(input logic [CONTEXTS-1:0] context_taken,
                                    input logic [BUFFERS-1:0] buffer_taken);
    logic [CFG.engines-1:0] engine_open;
    logic [CFG.engines-1:0][BUFFER_W-1:0] engine_low;
    logic [CFG.engines-1:0][BUFFER_W-1:0] engine_high;
    logic [CONTEXTS-1:0] eligible;
    logic [GROUPS-1:0] group_any;
    logic [GROUPS-1:0][MEMBER_W-1:0] group_low;
    logic [GROUPS-1:0][MEMBER_W-1:0] group_high;
    logic [GROUPS-1:0][BUFFER_W-1:0] group_low_buffer;
    logic [GROUPS-1:0][BUFFER_W-1:0] group_high_buffer;
    logic [CFG.engines-1:0] engine_eligible;
    logic [CFG.engines-1:0] engine_fits_one;
    logic [ENGINE_W-1:0] low_engine;
    logic [ENGINE_W-1:0] high_engine;
    logic [GROUP_W-1:0] low_group;
    logic [GROUP_W-1:0] high_group;
    logic low_set;
    logic high_set;
    pick_t result;

    // free buffers of each engine
    for (int unsigned e = 0; e < CFG.engines; e++) begin
      engine_open[e] = !(&buffer_taken[e*CFG.result_buffers+:CFG.result_buffers]);
      engine_low[e] = '0;
      engine_high[e] = '0;
      low_set = 1'b0;
      high_set = 1'b0;
      for (int unsigned b = 0; b < CFG.result_buffers; b++) begin
        if (!buffer_taken[e*CFG.result_buffers+b] && !low_set) begin
          low_set = 1'b1;
          engine_low[e] = BUFFER_W'(b);
        end
        if (!buffer_taken[e*CFG.result_buffers+CFG.result_buffers-1-b] && !high_set) begin
          high_set = 1'b1;
          engine_high[e] = BUFFER_W'(CFG.result_buffers - 1 - b);
        end
      end
    end
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      eligible[c] = !context_taken[c] && engine_open[c/2];
    end

    // lowest and highest eligible context of each group
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_any[g] = |eligible[g*GROUP_CONTEXTS+:GROUP_CONTEXTS];
      group_low[g] = '0;
      group_high[g] = '0;
      low_set = 1'b0;
      high_set = 1'b0;
      for (int unsigned m = 0; m < GROUP_CONTEXTS; m++) begin
        if (eligible[g*GROUP_CONTEXTS+m] && !low_set) begin
          low_set = 1'b1;
          group_low[g] = MEMBER_W'(m);
        end
        if (eligible[g*GROUP_CONTEXTS+GROUP_CONTEXTS-1-m] && !high_set) begin
          high_set = 1'b1;
          group_high[g] = MEMBER_W'(GROUP_CONTEXTS - 1 - m);
        end
      end
      low_engine = ENGINE_W'((g * GROUP_CONTEXTS + 32'(group_low[g])) >> 1);
      high_engine = ENGINE_W'((g * GROUP_CONTEXTS + 32'(group_high[g])) >> 1);
      group_low_buffer[g] = engine_low[low_engine];
      group_high_buffer[g] = engine_high[high_engine];
    end

    // lowest and highest group with one
    low_group = '0;
    high_group = '0;
    low_set = 1'b0;
    high_set = 1'b0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (group_any[g] && !low_set) begin
        low_set   = 1'b1;
        low_group = GROUP_W'(g);
      end
      if (group_any[GROUPS-1-g] && !high_set) begin
        high_set   = 1'b1;
        high_group = GROUP_W'(GROUPS - 1 - g);
      end
    end

    result = '0;
    result.found = |group_any;
    result.low_ctx = WT_CTX_W'(low_group * GROUP_CONTEXTS + group_low[low_group]);
    result.high_ctx = WT_CTX_W'(high_group * GROUP_CONTEXTS + group_high[high_group]);
    result.low_buffer = group_low_buffer[low_group];
    result.high_buffer = group_high_buffer[high_group];

    // One window fits when the two picks share the context or the engine's last free buffer,
    // that is when one engine alone has an eligible context and it holds one such context or
    // one free buffer. It is found beside the pick, not from it.
    for (int unsigned e = 0; e < CFG.engines; e++) begin
      engine_eligible[e] = eligible[2*e] || eligible[2*e+1];
      engine_fits_one[e] = !(eligible[2*e] && eligible[2*e+1]) || (engine_low[e] == engine_high[e]);
    end
    result.single = !result.found ||
        (!several(engine_eligible) && ((engine_eligible & engine_fits_one) != '0));
    return result;
  endfunction

  localparam pick_t PICK_IDLE = pick_of('0, '0);

  logic [CONTEXTS-1:0] context_busy;
  logic [BUFFERS-1:0] buffer_busy;
  logic [FREE_DELAY-1:0][BUFFERS-1:0] free_delay;
  logic [CONTEXTS-1:0] context_kept;
  logic [BUFFERS-1:0] buffer_kept;
  pick_t pick;
  pick_t [2**WT_LANES-1:0] pick_ahead;
  logic b_first;

  // busy flags after this cycle's frees
  assign context_kept = context_busy & ~ctx_free[CONTEXTS-1:0];
  assign buffer_kept  = buffer_busy & ~rbuf_free[BUFFERS-1:0] & ~free_delay[FREE_DELAY-1];

  always_comb begin
    for (int unsigned outcome = 0; outcome < 2 ** WT_LANES; outcome++) begin
      logic [CONTEXTS-1:0] context_taken;
      logic [ BUFFERS-1:0] buffer_taken;
      context_taken = context_kept;
      buffer_taken  = buffer_kept;
      if (outcome[0]) begin
        context_taken[pick.low_ctx] = 1'b1;
        buffer_taken[{pick.low_ctx[WT_CTX_W-1:1], pick.low_buffer}] = 1'b1;
      end
      if (outcome[1]) begin
        context_taken[pick.high_ctx] = 1'b1;
        buffer_taken[{pick.high_ctx[WT_CTX_W-1:1], pick.high_buffer}] = 1'b1;
      end
      pick_ahead[outcome] = pick_of(context_taken, buffer_taken);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick <= PICK_IDLE;
    end else begin
      pick <= pick_ahead[grant];
    end
  end

  // a window k > 0 beats window 0 of the other lane for a single place
  assign b_first = request_warm[1] && !request_warm[0];

  always_comb begin
    grant = '0;
    if (pick.found) begin
      if (request[0] && request[1] && pick.single) begin
        grant[0] = !b_first;
        grant[1] = b_first;
      end else begin
        grant = request;
      end
    end
    grant_ctx[0]  = pick.low_ctx;
    grant_rbuf[0] = {pick.low_ctx[WT_CTX_W-1:1], pick.low_buffer};
    grant_ctx[1]  = pick.high_ctx;
    grant_rbuf[1] = {pick.high_ctx[WT_CTX_W-1:1], pick.high_buffer};
  end

  // CONTEXT AND BUFFER TRACKING
  logic [CONTEXTS-1:0] context_load;
  logic [BUFFERS-1:0] buffer_load;
  logic [CONTEXTS-1:0] context_warm_only;
  logic [CONTEXTS-1:0][BUFFER_W-1:0] context_buffer;
  logic [BUFFERS-1:0] early_free;

  always_comb begin
    context_load = '0;
    buffer_load  = '0;
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      if (grant[lane]) begin
        context_load[grant_ctx[lane]] = 1'b1;
        buffer_load[grant_rbuf[lane]] = 1'b1;
      end
    end
    early_free = '0;
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      if (ctx_free[c] && context_warm_only[c]) begin
        early_free[{c[WT_CTX_W-1:1], context_buffer[c]}] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_busy <= '0;
      buffer_busy <= '0;
      context_warm_only <= '0;
      context_buffer <= '0;
      free_delay <= '0;
    end else begin
      context_busy <= context_kept | context_load;
      buffer_busy  <= buffer_kept | buffer_load;
      for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
        if (warm_only[lane]) begin
          context_warm_only[warm_only_ctx[lane]] <= 1'b1;
        end
        if (grant[lane]) begin
          context_warm_only[grant_ctx[lane]] <= 1'b0;
          context_buffer[grant_ctx[lane]] <= grant_rbuf[lane][BUFFER_W-1:0];
        end
      end
      free_delay <= {free_delay[FREE_DELAY-2:0], early_free};
    end
  end

  // CONTEXT LOADS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_load <= '0;
    end else begin
      for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
        ctx_load[lane] <= '0;
        ctx_load[lane].valid <= grant[lane];
        ctx_load[lane].ctx <= grant_ctx[lane];
        ctx_load[lane].image <= request_image[lane];
        ctx_load[lane].rbuf <= grant_rbuf[lane][BUFFER_W-1:0];
        ctx_load[lane].warm <= request_warm[lane];
      end
    end
  end

  // EVENTS
  wt_event_t event_queue[EVENT_DEPTH];
  logic [EVENT_W-1:0] event_write;
  logic [EVENT_W-1:0] event_read;
  logic [EVENT_W:0] event_count;
  logic [1:0] event_push;
  logic [1:0] event_kept;
  logic [1:0] event_dropped;
  logic [EVENT_W:0] event_space;
  logic event_pop;
  wt_event_t [WT_LANES-1:0] event_new;
  logic [WT_LANES-1:0] fail_q;
  wt_event_t [WT_LANES-1:0] event_new_q;

  always_comb begin
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      event_new[lane] = '0;
      event_new[lane].kind = WT_EV_NO_CONTEXT;
      event_new[lane].lane = 1'(lane);
      event_new[lane].feed = story_feed[lane];
      event_new[lane].story = fail_story[lane];
      event_new[lane].delay = fail_delay[lane];
      event_new[lane].cycle = fail_stamp[lane];
      event_new[lane].seq = story_seq[lane];
      event_new[lane].story_id = story_sid[lane];
      event_new[lane].tod_frame = story_tod[lane];
    end
    event_push = 2'(fail_q[0]) + 2'(fail_q[1]);
    event_space = (EVENT_W + 1)'(EVENT_DEPTH) - event_count + (EVENT_W + 1)'(event_pop);
    event_kept = ((EVENT_W + 1)'(event_push) > event_space) ? 2'(event_space) : event_push;
    event_dropped = event_push - event_kept;
  end

  assign event_pop = event_count != '0;

  // The no-context records are registered before the queue, because a failed pick settles
  // late in the cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q <= '0;
      event_new_q <= '0;
    end else begin
      fail_q <= fail;
      event_new_q <= event_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_write <= '0;
      event_read  <= '0;
      event_count <= '0;
      for (int unsigned e = 0; e < EVENT_DEPTH; e++) begin
        event_queue[e] <= '0;
      end
    end else begin
      if (event_kept != '0) begin
        event_queue[event_write] <= fail_q[0] ? event_new_q[0] : event_new_q[1];
      end
      if (event_kept == 2'd2) begin
        event_queue[event_write+1'b1] <= event_new_q[1];
      end
      event_write <= event_write + EVENT_W'(event_kept);
      event_read  <= event_read + EVENT_W'(event_pop);
      event_count <= event_count + (EVENT_W + 1)'(event_kept) - (EVENT_W + 1)'(event_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_out <= '0;
    end else begin
      event_out.valid <= event_count != '0;
      event_out.event_rec <= event_queue[event_read];
    end
  end

  // COUNTERS AND VERSIONS IN USE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= '0;
      count[WT_CNT_NO_CONTEXT] <= 2'(fail_q[0]) + 2'(fail_q[1]);
      count[WT_CNT_EVENTS_DROPPED] <= event_dropped;
    end
  end

  always_comb begin
    busy = '0;
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      if (story_pending[lane]) begin
        busy.image[story_image[lane]] = 1'b1;
      end
      if (headline_active[lane]) begin
        busy.image[headline_image[lane]] = 1'b1;
      end
    end
  end

  // ASSERTIONS
  a_distinct_contexts :
  assert property (@(posedge clk) disable iff (!rst_n)
      &grant |-> (grant_ctx[0] != grant_ctx[1]) && (grant_rbuf[0] != grant_rbuf[1]))
  else $error("wt_disp: both lanes picked one context or buffer");

  a_pick_ranked :
  assert property (@(posedge clk) disable iff (!rst_n) pick == pick_of(context_busy, buffer_busy))
  else $error("wt_disp: pick ranked ahead differs from the pick of the busy flags");

  a_pick_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick.found |-> !context_busy[pick.low_ctx] && !context_busy[pick.high_ctx] &&
      !buffer_busy[{pick.low_ctx[WT_CTX_W-1:1], pick.low_buffer}] &&
      !buffer_busy[{pick.high_ctx[WT_CTX_W-1:1], pick.high_buffer}])
  else $error("wt_disp: pick holds a busy context or buffer");

  a_pick_lanes_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick.found && !pick.single |-> (pick.low_ctx != pick.high_ctx) &&
      (grant_rbuf[0] != grant_rbuf[1]))
  else $error("wt_disp: two windows fit on one context or buffer");

  a_grant_once :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 &(context_busy | ~$past(context_load)))
  else $error("wt_disp: granted context not held busy");

  a_warm_window_context :
  assert property (@(posedge clk) disable iff (!rst_n)~|fail)
  else $error("wt_disp: a window found no context in time");

  a_ctx_free_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_free == (ctx_free & (2 ** WT_CTX_W)'(context_busy)))
  else $error("wt_disp: context freed that was not loaded");

  a_rbuf_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbuf_free == (rbuf_free & (2 ** WT_RBUF_W)'(buffer_busy & ~free_delay[FREE_DELAY-1])))
  else $error("wt_disp: result buffer freed twice or never loaded");

  a_event_queue :
  assert property (@(posedge clk) disable iff (!rst_n) event_dropped == '0)
  else $error("wt_disp: event queue overflow");

  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (event_count <= (EVENT_W + 1)'(EVENT_DEPTH)) && ((EVENT_W + 1)'(event_push) <= event_space))
  else $error("wt_disp: more no-context records than free event queue places");

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_checks
    a_grant_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[lane] |-> !context_busy[grant_ctx[lane]] && !buffer_busy[grant_rbuf[lane]])
    else $error("wt_disp: window loaded on a busy context or buffer");

    a_story_before_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        sym[lane].start |-> story_pending[lane] && (sym[lane].story == story_number[lane]))
    else $error("wt_disp: headline start without its story record");

    for (genvar port = 0; port < WRITE_PORTS; port++) begin : g_port
      a_write_loaded :
      assert property (@(posedge clk) disable iff (!rst_n)
          win_write[lane][port].valid |-> context_busy[win_write[lane][port].ctx])
      else $error("wt_disp: window write to an idle context");
    end
  end

endmodule
