// Lane normalizer that maps headline bytes to packed symbols through the per-feed maps.
module wt_norm
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type lane_beat_t = wt_lane_beat_t,
    parameter type story_rec_t = wt_story_rec_t,
    parameter type twr_t = wt_twr_t,
    parameter type sym_group_t = wt_sym_group_t
) (
    input  logic       clk,
    // Assertions sample rst_n for their disable condition only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  lane_beat_t lane_beat,
    // Shared records: this unit reads only the story's feed, number and map version.
    /* verilator lint_off UNUSEDSIGNAL */
    input  story_rec_t story,
    input  twr_t       twr,
    input  wt_ver_t    ver,
    /* verilator lint_on UNUSEDSIGNAL */
    output sym_group_t sym,
    output wt_busy_t   busy
);

  localparam int unsigned FEEDS = CFG.feeds;
  localparam int unsigned VERSIONS = 2;
  localparam int unsigned CODES = 256;
  localparam int unsigned LANES = WT_BEAT_BYTES;
  localparam int unsigned ENTRY_W = $bits(wt_map_entry_t);
  localparam int unsigned WORDS = CODES / LANES;  // map words per feed
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned COUNT_W = $clog2(LANES + 1);
  localparam int unsigned SLOT_W = $clog2(LANES);
  localparam int unsigned MAP_ADDR_W = WT_FEED_W + WORD_W;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SLOT_W-1:0] slot_t;

  if (FEEDS > (1 << WT_FEED_W)) begin : g_feeds_check
    $error("wt_norm: more feeds than the feed field holds");
  end

  // MAPS
  // Active and shadow copy per feed, indexed by the map version bit.
  wt_map_entry_t map[FEEDS][VERSIONS][CODES];
  logic map_write;
  wt_feed_t write_feed;
  logic [WORD_W-1:0] write_word;
  logic write_version;

  assign map_write = twr.valid && (twr.table_id == WT_TBL_MAP)
      && (twr.addr[15:MAP_ADDR_W] == '0) && (32'(twr.addr[MAP_ADDR_W-1:WORD_W]) < FEEDS);
  assign write_feed = twr.addr[MAP_ADDR_W-1:WORD_W];
  assign write_word = twr.addr[WORD_W-1:0];
  assign write_version = !ver.map;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int feed = 0; feed < FEEDS; feed++) begin
        for (int version = 0; version < VERSIONS; version++) begin
          for (int code = 0; code < CODES; code++) begin
            map[feed][version][code] <= wt_default_map(8'(code));
          end
        end
      end
    end else if (map_write) begin
      for (int lane = 0; lane < LANES; lane++) begin
        map[write_feed][write_version][{write_word, 3'(lane)}] <= twr.data[ENTRY_W*lane+:ENTRY_W];
      end
    end
  end

  // STORY SELECT
  // The story record may come before the first headline beat or with it.
  logic pending_valid;
  wt_feed_t pending_feed;
  logic pending_version;
  wt_story_t pending_story;
  logic active;
  wt_feed_t current_feed;
  logic current_version;
  logic beat_start;
  wt_feed_t lookup_feed;
  logic lookup_version;

  assign beat_start = lane_beat.valid && lane_beat.start;
  assign lookup_feed = !beat_start ? current_feed : (story.valid ? story.feed : pending_feed);
  assign lookup_version = !beat_start ? current_version
      : (story.valid ? story.ver.map : pending_version);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
      pending_feed <= '0;
      pending_version <= 1'b0;
      pending_story <= '0;
      active <= 1'b0;
      current_feed <= '0;
      current_version <= 1'b0;
    end else begin
      if (story.valid && !beat_start) begin
        pending_valid <= 1'b1;
        pending_feed <= story.feed;
        pending_version <= story.ver.map;
        pending_story <= story.story;
      end else if (beat_start) begin
        pending_valid <= 1'b0;
      end
      if (beat_start) begin
        current_feed <= lookup_feed;
        current_version <= lookup_version;
      end
      if (lane_beat.valid) begin
        active <= !lane_beat.last;
      end
    end
  end

  // Registered, so a story record shows one cycle late. The loader waits 8 cycles after a
  // commit before it writes, which covers that cycle.
  wt_busy_t busy_d;

  always_comb begin
    busy_d = '0;
    for (int version = 0; version < VERSIONS; version++) begin
      busy_d.map[version] = (pending_valid && (pending_version == 1'(version)))
          || (active && (current_version == 1'(version)))
          || (story.valid && (story.ver.map == 1'(version)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      busy <= busy_d;
    end
  end

  // STAGE 1 LOOKUP
  logic r1_valid;
  logic r1_start;
  logic r1_last;
  logic r1_trunc;
  wt_story_t r1_story;
  wt_stamp_t r1_stamp;
  logic [LANES-1:0] r1_keep;
  wt_map_entry_t [LANES-1:0] r1_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r1_start <= 1'b0;
      r1_last  <= 1'b0;
      r1_trunc <= 1'b0;
      r1_story <= '0;
      r1_stamp <= '0;
      r1_keep  <= '0;
      r1_entry <= '0;
    end else begin
      r1_valid <= lane_beat.valid;
      r1_start <= lane_beat.start;
      r1_last  <= lane_beat.last;
      r1_trunc <= lane_beat.trunc;
      r1_story <= lane_beat.story;
      r1_stamp <= lane_beat.stamp;
      r1_keep  <= lane_beat.valid ? lane_beat.keep : '0;
      for (int lane = 0; lane < LANES; lane++) begin
        r1_entry[lane] <= map[lookup_feed][lookup_version][lane_beat.data[8*lane+:8]];
      end
    end
  end

  // STAGE 2 CLASSIFY AND PACK
  // A continuation byte extends the symbol of the byte just before it. Any other byte that
  // emits nothing ends the chain, so a stray continuation byte is only dropped.
  logic                blank_state;  // last emitted symbol was a blank
  logic                open_state;  // previous beat ended inside a symbol
  logic    [LANES-1:0] emit;
  logic    [LANES-1:0] chain;
  logic                blank_end;
  logic                open_end;
  count_t  [LANES-1:0] rank;
  count_t              emit_count;
  wt_sym_t [LANES-1:0] packed_symbol;

  always_comb begin
    logic   blank;
    logic   open;
    count_t total;
    blank = r1_start ? 1'b0 : blank_state;
    open  = r1_start ? 1'b0 : open_state;
    total = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      emit[lane] = r1_keep[lane] && ((r1_entry[lane].action == WT_ACT_EMIT)
          || ((r1_entry[lane].action == WT_ACT_BLANK) && !blank));
      chain[lane] = r1_keep[lane] && (r1_entry[lane].action == WT_ACT_CONT) && open;
      rank[lane] = total;
      total = total + count_t'(emit[lane]);
      if (r1_keep[lane]) begin
        if (r1_entry[lane].action == WT_ACT_EMIT) begin
          blank = 1'b0;
        end else if (r1_entry[lane].action == WT_ACT_BLANK) begin
          blank = 1'b1;
        end
        open = emit[lane] || chain[lane];
      end
    end
    blank_end  = blank;
    open_end   = open;
    emit_count = total;
  end

  always_comb begin
    packed_symbol = '0;
    for (int slot = 0; slot < LANES; slot++) begin
      for (int lane = slot; lane < LANES; lane++) begin
        if (emit[lane] && (rank[lane] == count_t'(slot))) begin
          packed_symbol[slot] = r1_entry[lane].symbol;
        end
      end
    end
  end

  logic                  r2_valid;
  logic                  r2_start;
  logic                  r2_last;
  logic                  r2_trunc;
  wt_story_t             r2_story;
  wt_stamp_t             r2_stamp;
  count_t                r2_count;
  wt_sym_t   [LANES-1:0] r2_symbol;
  logic                  r2_lead;  // beat opens with bytes of the held symbol
  logic                  r2_open;  // beat ends inside a symbol

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_state <= 1'b0;
      open_state <= 1'b0;
      r2_valid <= 1'b0;
      r2_start <= 1'b0;
      r2_last <= 1'b0;
      r2_trunc <= 1'b0;
      r2_story <= '0;
      r2_stamp <= '0;
      r2_count <= '0;
      r2_symbol <= '0;
      r2_lead <= 1'b0;
      r2_open <= 1'b0;
    end else begin
      if (r1_valid) begin
        blank_state <= blank_end;
        open_state  <= open_end;
      end
      r2_valid  <= r1_valid;
      r2_start  <= r1_start;
      r2_last   <= r1_last;
      r2_trunc  <= r1_trunc;
      r2_story  <= r1_story;
      r2_stamp  <= r1_stamp;
      r2_count  <= emit_count;
      r2_symbol <= packed_symbol;
      r2_lead   <= chain[0];
      r2_open   <= open_end;
    end
  end

  // STAGE 3 HOLD AND GROUP
  // A symbol still open at the end of a beat waits for the next beat. If that beat has not
  // arrived, the symbol is released in the idle cycle after it shows no continuation.
  logic hold_valid;
  wt_sym_t hold_symbol;
  wt_stamp_t hold_stamp;
  wt_story_t hold_story;
  logic next_continues;
  logic tail_open;
  logic tail_is_hold;
  logic defer;
  logic hold_out;
  logic drop_tail;
  logic idle_release;
  wt_stamp_t hold_out_stamp;
  count_t kept_count;
  count_t group_count;
  sym_group_t group;

  assign next_continues = r1_valid && !r1_start && r1_keep[0]
      && (r1_entry[0].action == WT_ACT_CONT);
  assign tail_open = r2_valid && r2_open && !r2_last;
  assign tail_is_hold = hold_valid && (r2_count == '0) && r2_open;
  assign defer = tail_open && (!r1_valid || next_continues);
  assign hold_out = r2_valid && hold_valid && !(tail_is_hold && defer);
  assign drop_tail = defer && !tail_is_hold && (r2_count != '0);
  assign idle_release = !r2_valid && hold_valid && r1_valid && !next_continues;
  assign hold_out_stamp = r2_lead ? r2_stamp : hold_stamp;
  assign kept_count = r2_count - count_t'(drop_tail);
  assign group_count = kept_count + count_t'(hold_out);

  always_comb begin
    group = '0;
    if (r2_valid) begin
      for (int slot = 0; slot < LANES; slot++) begin
        group.valid[slot] = (count_t'(slot) < group_count);
        group.stamp[slot] = r2_stamp;
        if (hold_out) begin
          group.symbol[slot] = (slot == 0) ? hold_symbol : r2_symbol[(slot+LANES-1)%LANES];
        end else begin
          group.symbol[slot] = r2_symbol[slot];
        end
      end
      if (hold_out) begin
        group.stamp[0] = hold_out_stamp;
      end
      group.start = r2_start;
      group.last = r2_last;
      group.trunc = r2_trunc && r2_last;
      group.last_stamp = r2_stamp;
      group.story = r2_story;
    end else if (idle_release) begin
      group.valid[0] = 1'b1;
      group.symbol[0] = hold_symbol;
      group.stamp[0] = hold_stamp;
      group.story = hold_story;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_symbol <= '0;
      hold_stamp <= '0;
      hold_story <= '0;
      sym <= '0;
    end else begin
      sym <= group;
      if (r2_valid) begin
        hold_valid <= defer;
        if (defer) begin
          hold_stamp <= r2_stamp;
          hold_story <= r2_story;
          if (!tail_is_hold) begin
            hold_symbol <= r2_symbol[slot_t'(r2_count-1'b1)];
          end
        end
      end else if (idle_release) begin
        hold_valid <= 1'b0;
      end
    end
  end

  // ASSERTIONS
  a_valid_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (sym.valid & (sym.valid + 1'b1)) == '0)
  else $error("wt_norm: symbol valid bits not packed from 0");

  a_start_has_story :
  assert property (@(posedge clk) disable iff (!rst_n) beat_start |-> story.valid || pending_valid)
  else $error("wt_norm: headline start without a story record");

  a_start_story_number :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_start |-> lane_beat.story == (story.valid ? story.story : pending_story))
  else $error("wt_norm: headline start of another story than the record");

  a_beat_in_story :
  assert property (@(posedge clk) disable iff (!rst_n) lane_beat.valid && !lane_beat.start |-> active)
  else $error("wt_norm: headline beat outside a story");

  a_inner_beats_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_beat.valid && !lane_beat.start && !lane_beat.last |-> lane_beat.keep == '1)
  else $error("wt_norm: partial beat inside a headline");

  a_hold_continues :
  assert property (@(posedge clk) disable iff (!rst_n) r2_valid && hold_valid |-> r2_lead)
  else $error("wt_norm: held symbol not continued by the next beat");

  a_hold_fits :
  assert property (@(posedge clk) disable iff (!rst_n) hold_out |-> r2_count < count_t'(LANES))
  else $error("wt_norm: held symbol and eight new symbols in one group");

  a_no_hold_past_last :
  assert property (@(posedge clk) disable iff (!rst_n) r2_valid && r2_last |=> !hold_valid)
  else $error("wt_norm: symbol held past the headline end");

endmodule
