// Order records passed between the blocks of the order unit.
package wt_ord_pkg;
  import wt_pkg::*;

  // SIZES
  localparam int unsigned WT_ORD_FIRST_SHARE = 8;  // queue entries kept for first orders
  localparam int unsigned WT_ORD_VECTORS = 4;  // fire vectors waiting per lane
  localparam int unsigned WT_ORD_RECORDS = 4;  // orders with beats in flight, one per buffered beat
  localparam int unsigned WT_ORD_OUT_DEPTH = 4;  // output beat buffer
  localparam int unsigned WT_ORD_EVENTS = 16;  // event buffer
  localparam int unsigned WT_ORD_HOLD = 127;  // cycles a story stays in use after its verdict
  localparam int unsigned WT_ORD_STALE = 96;  // story age at which an order is dropped
  localparam int unsigned WT_ORD_DONE = 8;  // complete orders kept per lane for a bad verdict
  localparam int unsigned WT_ORD_WORD_W = $clog2(WT_TMPL_WORDS);
  localparam int unsigned WT_ORD_RECORD_W = $clog2(WT_ORD_RECORDS);

  // RECORDS
  // Story fields an order needs after the story slot has been reused
  typedef struct packed {
    wt_story_t story;
    logic lane;
    wt_feed_t feed;
    logic [WT_SEQ_W-1:0] seq;
    logic [WT_SID_W-1:0] story_id;
    wt_tod_t tod_frame;
    logic bank;  // rule bank
    logic tver;  // template version
  } wt_ord_story_t;

  // The trigger ToD of a fire comes back two cycles after it, so an order made from the held
  // fire carries tod_pending for one cycle and takes hist_tod of its lane then.
  typedef struct packed {
    wt_ord_story_t story;
    wt_tod_t tod_trigger;
    logic tod_pending;
    wt_stamp_t stamp;
    logic [WT_RULE_W-1:0] rule;
    logic [WT_TMPL_W-1:0] tmpl;
    logic oneshot;
    logic first;
    logic retracted;
  } wt_ord_entry_t;

  typedef enum logic {
    WT_VEC_ENQUEUE = 1'b0,
    WT_VEC_RETRACT = 1'b1
  } wt_ord_vec_e;

  // A fire's rules still to be turned into queue entries or log records
  typedef struct packed {
    wt_ord_vec_e mode;
    wt_stamp_t at;  // cycle of the retraction, logged with each retracted rule
    wt_rule_set_t rules;
    wt_ord_story_t story;
    wt_tod_t tod_trigger;
    logic tod_pending;
    wt_stamp_t stamp;
  } wt_ord_vec_t;

  typedef enum logic [1:0] {
    WT_TAKE_NONE = 2'd0,
    WT_TAKE_HEAD = 2'd1,
    WT_TAKE_BYPASS_A = 2'd2,
    WT_TAKE_BYPASS_B = 2'd3
  } wt_ord_take_e;

  typedef enum logic [1:0] {
    WT_WIN_NONE,
    WT_WIN_FIRST,
    WT_WIN_REPLAY,
    WT_WIN_FURTHER
  } wt_ord_winner_e;

  // Beat count and last-beat keep of an order, worked out from its descriptor
  typedef struct packed {
    logic [WT_ORD_WORD_W:0] words;  // 1 to 16
    logic [7:0] last_keep;
    wt_tmpl_desc_t desc;
  } wt_ord_shape_t;

  // Client order ID as value + step + carry * 2^32. The counter adds a start in the next
  // cycle and carries into its upper half a cycle later still, and the patch adds up the
  // whole ID, so that no wide adder sits behind the start decision or in the counter.
  typedef struct packed {
    logic [63:0] value;
    logic step;
    logic carry;
  } wt_ord_id_t;

  // Order that starts, as the start decision hands it to the stream
  typedef struct packed {
    wt_ord_entry_t entry;
    wt_ord_id_t order_id;
    wt_ord_shape_t shape;
    logic first;
    logic replay;
    wt_stamp_t due_cycle;
  } wt_ord_start_t;

  // Fields of an order in flight that its beats are patched with
  typedef struct packed {
    wt_tmpl_desc_t desc;
    logic [7:0] last_keep;
    wt_tod_t tod_trigger;
    logic [WT_SID_W-1:0] story_id;
    logic [63:0] order_id;
  } wt_ord_patch_t;

  // Beat of the output buffer
  typedef struct packed {
    logic [63:0] data;
    logic [7:0] keep;
    logic last;
    logic user;
    logic owned;  // belongs to an order
    logic [WT_ORD_RECORD_W-1:0] record;
    logic first;
    logic newest;  // latest issued beat of its order
  } wt_ord_beat_t;

  // Lowest rule of a set with its template and one-shot mode, and the rules after it
  typedef struct packed {
    logic [WT_RULE_W-1:0] rule;
    logic [WT_TMPL_W-1:0] tmpl;
    logic oneshot;
    wt_rule_set_t rest;
  } wt_ord_split_t;

  // Rule found by the search tree, with its map entries in both banks
  typedef struct packed {
    logic [WT_RULE_W-1:0] rule;
    logic [1:0][WT_TMPL_W-1:0] tmpl;  // by bank
    logic [1:0] oneshot;  // by bank
  } wt_ord_pick_t;

  // HELPERS
  // Plain forms of the rule searches, which the assertions compare the search tree with
  // Lowest set rule as a one-hot vector, from a prefix OR
  function automatic wt_rule_set_t wt_ord_first(input wt_rule_set_t rules);
    wt_rule_set_t below;  // some rule under this one is set
    below = rules << 1;
    for (int unsigned shift = 1; shift < WT_RULES; shift = shift << 1) begin
      below = below | (below << shift);
    end
    return rules & ~below;
  endfunction

  function automatic logic [WT_RULE_W-1:0] wt_ord_index(input wt_rule_set_t onehot);
    logic [WT_RULE_W-1:0] index;
    index = '0;
    for (int unsigned r = 0; r < WT_RULES; r++) begin
      if (onehot[r]) begin
        index = index | WT_RULE_W'(r);
      end
    end
    return index;
  endfunction

  // Entry of a per-rule table at a one-hot rule, as an AND-OR and not a decoded index
  function automatic logic [WT_TMPL_W-1:0] wt_ord_pick_tmpl(
      input wt_rule_set_t onehot, input logic [WT_RULES-1:0][WT_TMPL_W-1:0] table_row);
    logic [WT_TMPL_W-1:0] value;
    value = '0;
    for (int unsigned r = 0; r < WT_RULES; r++) begin
      value = value | (table_row[r] & {WT_TMPL_W{onehot[r]}});
    end
    return value;
  endfunction

  // The halves are added apart, with the wrap of the lower half found by a compare.
  // Both banks are looked up and the bank only selects, because it comes late from the story
  // slot of a fire.
  function automatic wt_ord_split_t wt_ord_split(
      input wt_rule_set_t rules, input logic bank,
      input logic [1:0][WT_RULES-1:0][WT_TMPL_W-1:0] tmpl_map,
      input logic [1:0][WT_RULES-1:0] oneshot_map);
    wt_ord_split_t split;
    wt_rule_set_t first_rule;  // one-hot
    logic [1:0][WT_TMPL_W-1:0] tmpl;
    logic [1:0] oneshot;
    first_rule = wt_ord_first(rules);
    for (int unsigned b = 0; b < 2; b++) begin
      tmpl[b] = wt_ord_pick_tmpl(first_rule, tmpl_map[b]);
      oneshot[b] = (first_rule & oneshot_map[b]) != '0;
    end
    split.rule = wt_ord_index(first_rule);
    split.tmpl = tmpl[bank];
    split.oneshot = oneshot[bank];
    split.rest = rules & ~first_rule;
    return split;
  endfunction

  function automatic wt_ord_split_t wt_ord_split_of(input wt_ord_pick_t pick,
                                                    input wt_rule_set_t rest, input logic bank);
    return '{rule: pick.rule, tmpl: pick.tmpl[bank], oneshot: pick.oneshot[bank], rest: rest};
  endfunction

  function automatic logic [63:0] wt_ord_id_value(input wt_ord_id_t id);
    logic wrap;
    wrap = id.step && (id.value[31:0] == '1);
    return {id.value[63:32] + 32'(id.carry) + 32'(wrap), id.value[31:0] + 32'(id.step)};
  endfunction

  function automatic wt_ord_shape_t wt_ord_shape(input wt_tmpl_desc_t desc);
    wt_ord_shape_t shape;
    logic [7:0] length;
    length = desc.length;
    if (length == '0) begin
      length = 8'd1;
    end else if (32'(length) > WT_TMPL_BYTES) begin
      length = 8'(WT_TMPL_BYTES);
    end
    shape.words = (WT_ORD_WORD_W + 1)'((length + 8'd7) >> 3);
    shape.last_keep = 8'hff >> (4'd8 - 4'(length - {shape.words - 1'b1, 3'b000}));
    shape.desc = desc;
    return shape;
  endfunction

  function automatic wt_ord_entry_t wt_ord_resolve(input wt_ord_entry_t entry,
                                                   input wt_tod_t [WT_LANES-1:0] tod);
    wt_ord_entry_t resolved;
    resolved = entry;
    if (entry.tod_pending) begin
      resolved.tod_trigger = tod[entry.story.lane];
      resolved.tod_pending = 1'b0;
    end
    return resolved;
  endfunction

  function automatic wt_ord_vec_t wt_ord_resolve_vec(input wt_ord_vec_t vec,
                                                     input wt_tod_t [WT_LANES-1:0] tod);
    wt_ord_vec_t resolved;
    resolved = vec;
    if (vec.tod_pending) begin
      resolved.tod_trigger = tod[vec.story.lane];
      resolved.tod_pending = 1'b0;
    end
    return resolved;
  endfunction

  // Difference a - b - offset of log depth, as a + ~b + (1 - offset). One carry-save step
  // takes the constant, and a prefix tree of pairs adds the two rows that are left. It is
  // written out because the whole design's synthesis builds a plain difference from the time
  // base as a ripple of full adders.
  function automatic wt_stamp_t wt_ord_diff(input wt_stamp_t a, input wt_stamp_t b,
                                            input wt_stamp_t offset);
    wt_stamp_t constant;
    wt_stamp_t sum;
    wt_stamp_t carry;
    wt_stamp_t generated;  // carry out of the bits up to this one
    wt_stamp_t passed;  // carry in passed through them
    constant = wt_stamp_t'(1) - offset;
    sum = a ^ ~b ^ constant;
    carry = ((a & ~b) | (a & constant) | (~b & constant)) << 1;
    generated = sum & carry;
    passed = sum ^ carry;
    for (int span = 1; span < WT_STAMP_W; span = span * 2) begin
      for (int i = WT_STAMP_W - 1; i >= span; i--) begin
        generated[i] = generated[i] | (passed[i] & generated[i-span]);
        passed[i] = passed[i] & passed[i-span];
      end
    end
    return sum ^ carry ^ (generated << 1);
  endfunction

  // Story age from the newest story number, stale at WT_ORD_STALE and more
  function automatic logic wt_ord_stale(input wt_story_t number, input wt_story_t newest);
    wt_story_t age;
    age = wt_story_t'(wt_ord_diff(wt_stamp_t'(newest), wt_stamp_t'(number), '0));
    return 32'(age) >= WT_ORD_STALE;
  endfunction

  // Event cycle minus the due cycle, zero when the event comes first
  function automatic logic [15:0] wt_ord_delay(input wt_stamp_t cycle, input wt_stamp_t stamp);
    wt_stamp_t difference;
    difference = wt_ord_diff(cycle, stamp, wt_stamp_t'(WT_N));
    return difference[WT_STAMP_W-1] ? '0 : 16'(difference);
  endfunction

  // Order record; only order starts carry a fire stamp
  function automatic wt_event_t wt_ord_event(input wt_event_e kind, input wt_ord_entry_t entry,
                                             input wt_stamp_t cycle, input wt_tod_t tod_fire);
    wt_event_t record;
    record.kind = kind;
    record.lane = entry.story.lane;
    record.feed = entry.story.feed;
    record.story = entry.story.story;
    record.rule = entry.rule;
    record.tmpl = entry.tmpl;
    record.delay = wt_ord_delay(cycle, entry.stamp);
    record.cycle = cycle;
    record.seq = entry.story.seq;
    record.story_id = entry.story.story_id;
    record.tod_frame = entry.story.tod_frame;
    record.tod_trigger = entry.tod_trigger;
    record.tod_fire = (kind == WT_EV_ORDER || kind == WT_EV_ORDER_LATE) ? tod_fire : '0;
    return record;
  endfunction

endpackage
