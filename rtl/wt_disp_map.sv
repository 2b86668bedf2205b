// Beat map of one dispatcher lane: symbol stamps collected into entries, queued until their
// windows have started.
module wt_disp_map
  import wt_pkg::*;
#(
    parameter type sym_group_t = wt_sym_group_t,
    parameter type beat_map_t = wt_beat_map_t,
    parameter int unsigned STAGE_DEPTH = 16,
    localparam int unsigned GROUP_SYMS = 8,
    localparam int unsigned WINDOWS = 16,
    localparam int unsigned POS_W = WT_POS_W + 1,  // counts to 256
    localparam int unsigned NUM_W = $clog2(GROUP_SYMS + 1)
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which lint reads as a synchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input sym_group_t                  group_in,
    input logic       [     NUM_W-1:0] sym_count_in,  // symbols of the group taken by the headline
    input logic       [GROUP_SYMS-1:0] taken_in,      // the same symbols as bits
    input logic                        start_now_in,
    input logic                        last_now_in,
    input logic       [     POS_W-1:0] base_in,       // position of the group's first symbol
    input logic                        tag_in,        // headline tag before this group
    input logic                        tag_now_in,
    input wt_story_t                   story_now_in,
    input logic       [GROUP_SYMS-1:0] stamp_new_in,  // stamp differs from the symbol before it
    input logic                        end_same_in,   // last stamp is the stamp of the last symbol

    // window table of both tags
    input logic [1:0][WINDOWS-1:0]                win_known,
    input logic [1:0][WINDOWS-1:0]                win_pending,
    input logic [1:0][WINDOWS-1:0]                win_active,
    input logic [1:0][WINDOWS-1:0][WT_RBUF_W-1:0] win_rbuf,

    output beat_map_t beat_map
);

  localparam int unsigned STAGE_W = $clog2(STAGE_DEPTH);
  localparam int unsigned MAX_PUSH = 4;
  localparam int unsigned PUSH_W = $clog2(MAX_PUSH + 1);
  localparam int unsigned ENTRY_COUNT_W = 5;  // symbols of one stamp, at most 16

  // INPUT STAGE
  // The lane's decode of a group is registered here, because closing entries takes a chain
  // over the eight stamps. The beat map is read long after its entries close, so the cycle is
  // free.
  sym_group_t                  group;
  logic       [     NUM_W-1:0] sym_count;
  logic       [GROUP_SYMS-1:0] taken;
  logic                        start_now;
  logic                        last_now;
  logic       [     POS_W-1:0] base;
  logic                        tag;
  logic                        tag_now;
  wt_story_t                   story_now;
  logic       [GROUP_SYMS-1:0] stamp_new;
  logic                        end_same;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group <= '0;
      sym_count <= '0;
      taken <= '0;
      start_now <= 1'b0;
      last_now <= 1'b0;
      base <= '0;
      tag <= 1'b0;
      tag_now <= 1'b0;
      story_now <= '0;
      stamp_new <= '0;
      end_same <= 1'b0;
    end else begin
      group <= group_in;
      sym_count <= sym_count_in;
      taken <= taken_in;
      start_now <= start_now_in;
      last_now <= last_now_in;
      base <= base_in;
      tag <= tag_in;
      tag_now <= tag_now_in;
      story_now <= story_now_in;
      stamp_new <= stamp_new_in;
      end_same <= end_same_in;
    end
  end

  typedef struct packed {
    wt_stamp_t stamp;
    wt_story_t story;
    logic tag;
    logic start;
    logic last;
    logic trunc;
    logic has_end;
    wt_pos_t first;
    logic [ENTRY_COUNT_W-1:0] count;
  } stage_entry_t;


  function automatic logic [WT_WIN_SYMS-1:0] position_range(input logic [3:0] low,
                                                            input logic [3:0] high);
    logic [WT_WIN_SYMS-1:0] bits;
    for (int unsigned b = 0; b < WT_WIN_SYMS; b++) begin
      bits[b] = (4'(b) >= low) && (4'(b) <= high);
    end
    return bits;
  endfunction

  logic first_pending;
  logic open_valid;
  stage_entry_t open_entry;

  // BEAT MAP ENTRIES
  // An entry closes when a later stamp arrives or the headline ends, because symbols of
  // one stamp can be split over two groups. The entries closed by a group are found side by
  // side rather than by a walk over its symbols: a symbol that opens an entry closes the one
  // before it, and the rank of each closing entry gives its place in the stage queue.
  localparam int unsigned CANDIDATES = GROUP_SYMS + 2;  // a close at each symbol, end, end mark
  localparam int unsigned RANK_W = $clog2(CANDIDATES + 1);
  localparam int unsigned END = GROUP_SYMS;
  localparam int unsigned END_MARK = GROUP_SYMS + 1;

  logic continued;  // the open entry runs on into this group
  logic start_flag;
  logic [GROUP_SYMS-1:0] opens;
  stage_entry_t [GROUP_SYMS:0] running;  // entry open before each symbol, and after the group
  logic [GROUP_SYMS:0] running_valid;
  stage_entry_t [CANDIDATES-1:0] candidate;
  logic [CANDIDATES-1:0] candidate_valid;
  logic [CANDIDATES-1:0][RANK_W-1:0] candidate_rank;
  logic [RANK_W-1:0] push_total;
  stage_entry_t [MAX_PUSH-1:0] push_entry;
  logic [PUSH_W-1:0] push_count;
  logic push_overflow;
  logic open_valid_next;
  stage_entry_t open_next;

  assign continued  = open_valid && !start_now;
  assign start_flag = start_now || first_pending;

  always_comb begin
    for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
      opens[i] = taken[i] && (stamp_new[i] || ((i == 0) && !continued));
    end
  end

  // open entry, else the entry of the latest symbol before i that opened one
  always_comb begin
    for (int unsigned i = 0; i <= GROUP_SYMS; i++) begin
      logic later;
      logic [NUM_W-1:0] upto;
      upto = (i == END) ? sym_count : NUM_W'(i);
      running[i] = '0;
      later = 1'b0;
      for (int j = int'(i) - 1; j >= 0; j--) begin
        if (opens[j] && !later) begin
          running[i].stamp = group.stamp[j];
          running[i].story = story_now;
          running[i].tag   = tag_now;
          running[i].first = wt_pos_t'(base + POS_W'(j));
          running[i].count = ENTRY_COUNT_W'(upto - NUM_W'(j));
        end
        later = later || opens[j];
      end
      if (!later) begin
        running[i] = open_entry;
        running[i].count = open_entry.count + ENTRY_COUNT_W'(upto);
      end
      running_valid[i] = continued || later;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
      candidate_valid[i] = opens[i] && running_valid[i];
      candidate[i] = running[i];
    end

    candidate_valid[END] = last_now && running_valid[END];
    candidate[END] = running[END];
    candidate[END].has_end = 1'b1;
    if (end_same) begin
      candidate[END].last  = 1'b1;
      candidate[END].trunc = group.trunc;
    end

    candidate_valid[END_MARK] = last_now && (!running_valid[END] || !end_same);
    candidate[END_MARK] = '0;
    candidate[END_MARK].stamp = group.last_stamp;
    candidate[END_MARK].story = story_now;
    candidate[END_MARK].tag = tag_now;
    candidate[END_MARK].last = 1'b1;
    candidate[END_MARK].trunc = group.trunc;

    // Each rank is a count of its own, not a running sum, to keep the chain short. The first
    // entry closed after a start carries the start.
    for (int unsigned c = 0; c < CANDIDATES; c++) begin
      candidate_rank[c]  = RANK_W'($countones(candidate_valid & CANDIDATES'((1 << c) - 1)));
      candidate[c].start = start_flag && (candidate_rank[c] == '0);
    end
    push_total = RANK_W'($countones(candidate_valid));

    push_entry = '0;
    for (int unsigned k = 0; k < MAX_PUSH; k++) begin
      for (int unsigned c = 0; c < CANDIDATES; c++) begin
        if (candidate_valid[c] && (candidate_rank[c] == RANK_W'(k))) begin
          push_entry[k] = push_entry[k] | candidate[c];
        end
      end
    end
    push_overflow = push_total > RANK_W'(MAX_PUSH);
    push_count = push_overflow ? PUSH_W'(MAX_PUSH) : PUSH_W'(push_total);

    open_valid_next = running_valid[END] && !last_now;
    open_next = running[END];
  end

  // stamps of one headline never decrease, compared modulo the stamp width
  logic stamp_backward;

  always_comb begin
    wt_stamp_t previous;
    logic previous_valid;
    previous = open_entry.stamp;
    previous_valid = open_valid && !start_now;
    stamp_backward = 1'b0;
    for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
      if (NUM_W'(i) < sym_count) begin
        stamp_backward = stamp_backward || (previous_valid && wt_stamp_t'(group.stamp[i] - previous) >= 16'h8000);
        previous = group.stamp[i];
        previous_valid = 1'b1;
      end
    end
    if (last_now && previous_valid) begin
      stamp_backward = stamp_backward || (wt_stamp_t'(group.last_stamp - previous) >= 16'h8000);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_entry <= '0;
      first_pending <= 1'b0;
    end else begin
      open_valid <= open_valid_next;
      open_entry <= open_next;
      if (start_now) begin
        first_pending <= 1'b1;
      end
      if (push_count != '0) begin
        first_pending <= 1'b0;
      end
    end
  end

  // STAGE QUEUE
  stage_entry_t stage[STAGE_DEPTH];
  logic [STAGE_W-1:0] stage_write;
  logic [STAGE_W-1:0] stage_read;
  logic [STAGE_W:0] stage_count;
  stage_entry_t head;
  logic head_valid;
  logic [WT_POS_W-1:0] head_last;
  logic [3:0] head_window_a;
  logic [3:0] head_window_b;
  logic head_known_a;
  logic head_known_b;
  logic head_active_a;
  logic head_active_b;
  logic head_ready;
  logic stage_pop;

  assign head = stage[stage_read];
  assign head_valid = stage_count != '0;
  assign head_last = head.first + WT_POS_W'(head.count) - 1'b1;
  assign head_window_a = head.first[WT_POS_W-1:4];
  assign head_window_b = head_last[WT_POS_W-1:4];
  assign head_known_a = win_known[head.tag][head_window_a];
  assign head_known_b = win_known[head.tag][head_window_b];
  assign head_active_a = win_active[head.tag][head_window_a];
  assign head_active_b = win_active[head.tag][head_window_b];
  assign head_ready = (head.count == '0) ||
      (!win_pending[head.tag][head_window_a] && !win_pending[head.tag][head_window_b]);
  assign stage_pop = head_valid && head_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_write <= '0;
      stage_read  <= '0;
      stage_count <= '0;
      for (int unsigned e = 0; e < STAGE_DEPTH; e++) begin
        stage[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < MAX_PUSH; e++) begin
        if (PUSH_W'(e) < push_count) begin
          stage[stage_write+STAGE_W'(e)] <= push_entry[e];
        end
      end
      stage_write <= stage_write + STAGE_W'(push_count);
      stage_read  <= stage_read + STAGE_W'(stage_pop);
      stage_count <= stage_count + (STAGE_W + 1)'(push_count) - (STAGE_W + 1)'(stage_pop);
    end
  end

  // BEAT MAP OUTPUT
  beat_map_t map_next;

  always_comb begin
    logic split;
    map_next = '0;
    split = head_window_a != head_window_b;
    map_next.valid = stage_pop;
    map_next.stamp = head.stamp;
    map_next.story = head.story;
    map_next.start = head.start;
    map_next.last = head.last;
    map_next.trunc = head.trunc;
    if (head.count != '0) begin
      map_next.part[0].valid = head_active_a;
      map_next.part[0].rbuf = win_rbuf[head.tag][head_window_a];
      map_next.part[0].positions = position_range(head.first[3:0], split ? 4'd15 : head_last[3:0]);
      map_next.part[0].free = split || (head_last[3:0] == 4'd15) || head.has_end;
      map_next.part[1].valid = split && head_active_b;
      map_next.part[1].rbuf = win_rbuf[head.tag][head_window_b];
      map_next.part[1].positions = position_range(4'd0, head_last[3:0]);
      map_next.part[1].free = (head_last[3:0] == 4'd15) || head.has_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_map <= '0;
    end else begin
      beat_map <= map_next;
    end
  end

  // ASSERTIONS
  a_stamp_order :
  assert property (@(posedge clk) disable iff (!rst_n) !stamp_backward)
  else $error("wt_disp_map: symbol stamps go backward within a headline");

  a_stage_older_headline :
  assert property (@(posedge clk) disable iff (!rst_n) start_now && head_valid |-> head.tag == tag)
  else $error("wt_disp_map: beat map entries of two headlines back still queued");

  a_push_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !push_overflow)
  else $error("wt_disp_map: more than four beat map entries closed in one group");

  a_stage_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(stage_count) + 32'(push_count) - 32'(stage_pop) <= STAGE_DEPTH)
  else $error("wt_disp_map: beat map stage queue overflow");

  a_entry_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> 32'(head.count) <= WT_WIN_SYMS)
  else $error("wt_disp_map: one stamp spans more than 16 positions");

  a_entry_windows_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && (head.count != '0) |-> head_known_a && head_known_b)
  else $error("wt_disp_map: beat map entry names a window that never became ready");

endmodule
