// Equalizer: releases every beat's keyword set at a fixed offset from its stamp.
module wt_eq
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type beat_map_t = wt_beat_map_t,
    parameter type res_read_t = wt_res_read_t,
    parameter type res_data_t = wt_res_data_t,
    parameter type release_t = wt_release_t,
    parameter type event_req_t = wt_event_req_t,
    localparam int unsigned READ_PORTS = 2
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which lint reads as a synchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input beat_map_t [WT_LANES-1:0]                 beat_map,
    input res_data_t [WT_LANES-1:0][READ_PORTS-1:0] res_data,
    input wt_stamp_t                                cycle,

    output res_read_t [    WT_LANES-1:0][READ_PORTS-1:0] res_read,
    output release_t  [    WT_LANES-1:0]                 release_beat,
    output logic      [2**WT_RBUF_W-1:0]                 rbuf_free,

    output event_req_t                        event_out,
    output logic       [WT_COUNTERS-1:0][1:0] count
);

  // An entry waits from its push, at least 9 cycles after its stamp, to its pop 71 cycles
  // after it, and a lane has one entry per stamp, so 64 entries cover every case.
  localparam int unsigned FIFO_DEPTH = 64;
  localparam int unsigned FIFO_W = $clog2(FIFO_DEPTH);
  localparam int unsigned READ_LEAD = 3;  // pop, read, merge
  localparam wt_stamp_t POP_AFTER = wt_stamp_t'(WT_REL_AT - READ_LEAD);
  localparam wt_stamp_t HALF_RANGE = 16'h8000;
  localparam int unsigned BUFFERS = CFG.engines * CFG.result_buffers;
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned EVENT_W = $clog2(EVENT_DEPTH);
  localparam int unsigned FREES = WT_LANES * READ_PORTS;

  typedef struct packed {
    wt_stamp_t pop_cycle;
    beat_map_t map;
  } entry_t;

  logic      [WT_LANES-1:0]                late;
  logic      [WT_LANES-1:0]                merge_valid;
  logic      [WT_LANES-1:0][         15:0] late_delay;
  wt_story_t [WT_LANES-1:0]                late_story;
  logic      [WT_LANES-1:0]                overdue;
  logic      [WT_LANES-1:0]                fifo_full;
  logic      [WT_LANES-1:0]                release_overdue;
  logic      [   FREES-1:0]                free_valid;
  logic      [   FREES-1:0][WT_RBUF_W-1:0] free_rbuf;

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane

    // BEAT MAP FIFO
    entry_t fifo[FIFO_DEPTH];
    logic [FIFO_W-1:0] fifo_write;
    logic [FIFO_W-1:0] fifo_read;
    logic [FIFO_W:0] fifo_count;
    entry_t head;
    logic head_valid;
    wt_stamp_t wait_diff;
    logic due;
    logic pop;
    logic push;

    assign push = beat_map[lane].valid && !fifo_full[lane];
    assign fifo_full[lane] = 32'(fifo_count) == FIFO_DEPTH;
    assign head = fifo[fifo_read];
    assign head_valid = fifo_count != '0;
    assign wait_diff = cycle - head.pop_cycle;
    assign due = head_valid && (wait_diff == '0);
    assign overdue[lane] = head_valid && (wait_diff != '0) && (wait_diff < HALF_RANGE);
    assign pop = due || overdue[lane];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fifo_write <= '0;
        fifo_read  <= '0;
        fifo_count <= '0;
        for (int unsigned e = 0; e < FIFO_DEPTH; e++) begin
          fifo[e] <= '0;
        end
      end else begin
        if (push) begin
          fifo[fifo_write] <= '{pop_cycle: beat_map[lane].stamp + POP_AFTER, map: beat_map[lane]};
        end
        fifo_write <= fifo_write + FIFO_W'(push);
        fifo_read  <= fifo_read + FIFO_W'(pop);
        fifo_count <= fifo_count + (FIFO_W + 1)'(push) - (FIFO_W + 1)'(pop);
      end
    end

    // READ STAGE
    beat_map_t read_map;
    logic read_overdue;
    wt_stamp_t read_delay;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_map <= '0;
        read_overdue <= 1'b0;
        read_delay <= '0;
      end else begin
        read_map <= head.map;
        read_map.valid <= pop;
        read_overdue <= overdue[lane];
        read_delay <= wait_diff;
      end
    end

    for (genvar p = 0; p < READ_PORTS; p++) begin : g_read
      always_comb begin
        res_read[lane][p] = '0;
        res_read[lane][p].valid = read_map.valid && read_map.part[p].valid;
        res_read[lane][p].rbuf = read_map.part[p].rbuf;
        res_read[lane][p].positions = read_map.part[p].positions;
      end
    end

    // DATA STAGE
    beat_map_t data_map;
    logic data_overdue;
    wt_stamp_t data_delay;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_map <= '0;
        data_overdue <= 1'b0;
        data_delay <= '0;
      end else begin
        data_map <= read_map;
        data_overdue <= read_overdue;
        data_delay <= read_delay;
      end
    end

    // MERGE
    wt_kw_set_t released;
    wt_kw_set_t seen;
    wt_kw_set_t seen_next;
    logic missing;

    always_comb begin
      released = '0;
      missing  = 1'b0;
      for (int unsigned p = 0; p < READ_PORTS; p++) begin
        for (int unsigned q = 0; q < WT_WIN_SYMS; q++) begin
          if (data_map.part[p].valid && data_map.part[p].positions[q]) begin
            if (res_data[lane][p].written[q]) begin
              for (int unsigned o = 0; o < WT_OUTS; o++) begin
                if (res_data[lane][p].outs[q][o].valid) begin
                  released[res_data[lane][p].outs[q][o].id] = 1'b1;
                end
              end
            end else begin
              missing = 1'b1;
            end
          end
        end
      end
      seen_next = data_map.start ? released : (seen | released);
    end

    assign merge_valid[lane] = data_map.valid;
    assign late[lane] = data_map.valid && (missing || data_overdue);
    assign late_delay[lane] = data_overdue ? data_delay : '0;
    assign late_story[lane] = data_map.story;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen <= '0;
        release_beat[lane] <= '0;
        release_overdue[lane] <= 1'b0;
      end else begin
        if (data_map.valid) begin
          seen <= seen_next;
        end
        release_beat[lane] <= '0;
        release_beat[lane].valid <= data_map.valid;
        release_beat[lane].story <= data_map.story;
        release_beat[lane].start <= data_map.start;
        release_beat[lane].last <= data_map.last;
        release_beat[lane].trunc <= data_map.trunc;
        release_beat[lane].stamp <= data_map.stamp;
        release_beat[lane].released <= released;
        release_beat[lane].seen <= seen_next;
        release_overdue[lane] <= data_map.valid && data_overdue;
      end
    end

    // buffers whose window has its last position in this release
    for (genvar p = 0; p < READ_PORTS; p++) begin : g_free
      assign free_valid[lane*READ_PORTS+p] = data_map.valid && data_map.part[p].valid &&
          data_map.part[p].free;
      assign free_rbuf[lane*READ_PORTS+p] = data_map.part[p].rbuf;
    end
  end

  // BUFFER FREES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_free <= '0;
    end else begin
      rbuf_free <= '0;
      for (int unsigned f = 0; f < FREES; f++) begin
        if (free_valid[f]) begin
          rbuf_free[free_rbuf[f]] <= 1'b1;
        end
      end
    end
  end

  // EVENTS
  wt_event_t event_queue[EVENT_DEPTH];
  logic [EVENT_W-1:0] event_write;
  logic [EVENT_W-1:0] event_read;
  logic [EVENT_W:0] event_count;
  logic [EVENT_W:0] event_space;
  logic event_pop;
  logic [1:0] event_push;
  logic [1:0] event_kept;
  logic [1:0] event_dropped;
  wt_event_t [WT_LANES-1:0] event_new;

  always_comb begin
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      event_new[lane] = '0;
      event_new[lane].kind = WT_EV_LATE_HIT;
      event_new[lane].lane = 1'(lane);
      event_new[lane].story = late_story[lane];
      event_new[lane].delay = late_delay[lane];
      event_new[lane].cycle = cycle + 1'b1;
    end
    event_push = 2'(late[0]) + 2'(late[1]);
    event_space = (EVENT_W + 1)'(EVENT_DEPTH) - event_count + (EVENT_W + 1)'(event_pop);
    event_kept = ((EVENT_W + 1)'(event_push) > event_space) ? 2'(event_space) : event_push;
    event_dropped = event_push - event_kept;
  end

  assign event_pop = event_count != '0;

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
        event_queue[event_write] <= late[0] ? event_new[0] : event_new[1];
      end
      if (event_kept == 2'd2) begin
        event_queue[event_write+1'b1] <= event_new[1];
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
      event_out.valid <= event_pop;
      event_out.event_rec <= event_queue[event_read];
    end
  end

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= '0;
      count[WT_CNT_LATE_HIT] <= 2'(late[0]) + 2'(late[1]);
      count[WT_CNT_EVENTS_DROPPED] <= event_dropped;
    end
  end

  // ASSERTIONS
  // Stamps wrap at 16 bits, so the order check only compares with a push made less than a
  // quarter of the range ago. A line can be idle for any time between two headlines.
  localparam wt_stamp_t RECENT_LIMIT = 16'h4000;

  wt_stamp_t [WT_LANES-1:0] pushed_stamp;
  wt_stamp_t [WT_LANES-1:0] pushed_age;
  logic [WT_LANES-1:0] pushed_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_stamp <= '0;
      pushed_age   <= '0;
      pushed_any   <= '0;
    end else begin
      for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
        if (beat_map[lane].valid) begin
          pushed_stamp[lane] <= beat_map[lane].stamp;
          pushed_age[lane]   <= '0;
          pushed_any[lane]   <= 1'b1;
        end else if (pushed_age[lane] != RECENT_LIMIT) begin
          pushed_age[lane] <= pushed_age[lane] + 1'b1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane_checks
    a_fifo_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) beat_map[lane].valid |-> !fifo_full[lane])
    else $error("wt_eq: beat map FIFO overflow");

    a_stamp_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_map[lane].valid && pushed_any[lane] && (pushed_age[lane] != RECENT_LIMIT) |->
        (wt_stamp_t'(beat_map[lane].stamp - pushed_stamp[lane]) - 1'b1) < (HALF_RANGE - 1'b1))
    else $error("wt_eq: beat map entries out of stamp order");

    a_release_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_beat[lane].valid && !release_overdue[lane] |->
        wt_stamp_t'(cycle - release_beat[lane].stamp) == wt_stamp_t'(WT_REL_AT))
    else $error("wt_eq: release not at stamp + WT_REL_AT");

    a_not_overdue :
    assert property (@(posedge clk) disable iff (!rst_n) !overdue[lane])
    else $error("wt_eq: beat map entry arrived after its release cycle");

    a_no_late_hit :
    assert property (@(posedge clk) disable iff (!rst_n) !late[lane])
    else $error("wt_eq: late hit");

    a_read_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        res_read[lane][0].valid || res_read[lane][1].valid |=> merge_valid[lane])
    else $error("wt_eq: result read without its merge stage");
  end

  for (genvar a = 0; a < FREES; a++) begin : g_free_checks
    a_free_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[a] |-> 32'(free_rbuf[a]) < BUFFERS)
    else $error("wt_eq: free of a buffer outside the array");

    for (genvar b = a + 1; b < FREES; b++) begin : g_pair
      a_free_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          free_valid[a] && free_valid[b] |-> free_rbuf[a] != free_rbuf[b])
      else $error("wt_eq: one buffer freed twice in a cycle");
    end
  end

  a_event_queue :
  assert property (@(posedge clk) disable iff (!rst_n) event_dropped == '0)
  else $error("wt_eq: event queue overflow");

endmodule
