// Shared configuration, widths, records and interface structs of Walleye-T2T.
package wt_pkg;

  // Each unit uses a subset of the shared constants.
  /* verilator lint_off UNUSEDPARAM */

  // CONFIGURATION
  typedef struct packed {
    int unsigned lines;           // feed lines, one lane each
    int unsigned feeds;
    int unsigned engines;
    int unsigned copies;          // table copies, two engines each
    int unsigned states;
    int unsigned bank_buckets;    // buckets per hash bank, two banks
    int unsigned ways;
    int unsigned keywords;
    int unsigned rules;
    int unsigned templates;
    int unsigned template_bytes;
    int unsigned filters;
    int unsigned latency;         // N, trigger beat to first order beat
    int unsigned order_queue;
    int unsigned result_buffers;  // per engine
    int unsigned history;         // ToD history entries
  } wt_cfg_t;

  localparam wt_cfg_t WT_CFG_FULL = '{
    lines: 2,
    feeds: 4,
    engines: 32,
    copies: 16,
    states: 1024,
    bank_buckets: 512,
    ways: 4,
    keywords: 256,
    rules: 256,
    templates: 256,
    template_bytes: 128,
    filters: 16,
    latency: 80,
    order_queue: 32,
    result_buffers: 4,
    history: 128
  };

  // Reduced scan array for unit tests and layout trials; every width stays at full size.
  localparam wt_cfg_t WT_CFG_SMALL = '{
    lines: 2,
    feeds: 4,
    engines: 2,
    copies: 1,
    states: 1024,
    bank_buckets: 512,
    ways: 4,
    keywords: 256,
    rules: 256,
    templates: 256,
    template_bytes: 128,
    filters: 16,
    latency: 80,
    order_queue: 32,
    result_buffers: 4,
    history: 128
  };

  // WIDTHS
  localparam int unsigned WT_LANES = 2;
  localparam int unsigned WT_FEEDS = 4;
  localparam int unsigned WT_FEED_W = 2;
  localparam int unsigned WT_STAMP_W = 16;          // line cycle count
  localparam int unsigned WT_TOD_W = 64;            // seconds 63:32, nanoseconds 31:0
  localparam int unsigned WT_BEAT_BYTES = 8;
  localparam int unsigned WT_SYM_W = 6;
  localparam int unsigned WT_SYMS = 64;
  localparam int unsigned WT_STATE_W = 10;
  localparam int unsigned WT_KW_W = 8;
  localparam int unsigned WT_KWS = 256;
  localparam int unsigned WT_RULE_W = 8;
  localparam int unsigned WT_RULES = 256;
  localparam int unsigned WT_TMPL_W = 8;
  localparam int unsigned WT_TMPL_BYTES = 128;
  localparam int unsigned WT_TMPL_WORDS = 16;       // 64-bit words per template
  localparam int unsigned WT_STORY_W = 8;           // story number, wraps
  localparam int unsigned WT_SLOT_W = 4;            // story slot = low bits of the story number
  localparam int unsigned WT_SEQ_W = 64;
  localparam int unsigned WT_SID_W = 64;
  localparam int unsigned WT_CAT_W = 6;
  localparam int unsigned WT_HL_LEN_W = 9;          // 1 to 256 bytes
  localparam int unsigned WT_POS_W = 8;             // symbol position in a headline
  localparam int unsigned WT_WIN_SYMS = 16;         // reported symbols per window
  localparam int unsigned WT_WARM_SYMS = 15;
  localparam int unsigned WT_WIN_BUF = 31;
  localparam int unsigned WT_OUTS = 4;              // keyword IDs per state
  localparam int unsigned WT_BANK_BUCKET_W = 9;
  localparam int unsigned WT_WAYS = 4;
  localparam int unsigned WT_CTX_W = 6;             // engine and phase
  localparam int unsigned WT_RBUF_W = 7;            // engine and result buffer
  localparam int unsigned WT_FILTERS = 16;
  localparam int unsigned WT_MSG_HDR_BYTES = 32;
  localparam int unsigned WT_MSG_VERSION = 1;

  // LATENCY
  // Each figure is from the input sampled at cycle t to the output presented at cycle t + L.
  localparam int unsigned WT_N = 80;
  localparam int unsigned WT_LAT_RX = 2;
  localparam int unsigned WT_LAT_ARB = 1;
  localparam int unsigned WT_LAT_NORM = 3;
  localparam int unsigned WT_LAT_RULE = 3;
  localparam int unsigned WT_LAT_ORD = 4;
  // wt_eq presents the release of the beat stamped s at cycle s + WT_REL_AT
  localparam int unsigned WT_REL_AT = WT_N - WT_LAT_ORD - WT_LAT_RULE;

  typedef logic [WT_STAMP_W-1:0] wt_stamp_t;
  typedef logic [WT_TOD_W-1:0] wt_tod_t;
  typedef logic [WT_SYM_W-1:0] wt_sym_t;
  typedef logic [WT_STATE_W-1:0] wt_state_t;
  typedef logic [WT_KW_W-1:0] wt_kw_t;
  typedef logic [WT_KWS-1:0] wt_kw_set_t;
  typedef logic [WT_RULES-1:0] wt_rule_set_t;
  typedef logic [WT_STORY_W-1:0] wt_story_t;
  typedef logic [WT_FEED_W-1:0] wt_feed_t;
  typedef logic [WT_POS_W-1:0] wt_pos_t;

  // MESSAGE HEADER
  // Byte offsets in the 32-byte message header, all fields big-endian.
  localparam int unsigned WT_MH_VERSION = 0;
  localparam int unsigned WT_MH_FEED = 1;
  localparam int unsigned WT_MH_CATEGORY = 2;
  localparam int unsigned WT_MH_FLAGS = 3;
  localparam int unsigned WT_MH_SEQ = 4;
  localparam int unsigned WT_MH_STORY_ID = 12;
  localparam int unsigned WT_MH_HL_OFFSET = 20;
  localparam int unsigned WT_MH_HL_LENGTH = 22;
  localparam int unsigned WT_MH_SEND_TIME = 24;

  typedef struct packed {
    logic [7:0] version;
    wt_feed_t feed;             // from the filter entry, checked against the header
    logic [WT_CAT_W-1:0] category;
    logic [WT_SEQ_W-1:0] seq;
    logic [WT_SID_W-1:0] story_id;
    logic [15:0] hl_offset;     // from message start, at least 32
    logic [WT_HL_LEN_W-1:0] hl_length;
  } wt_msg_hdr_t;

  // TABLE VERSIONS
  typedef struct packed {
    logic image;
    logic map;
    logic rules;
    logic tmpl;
  } wt_ver_t;

  // SYMBOL MAP
  typedef enum logic [1:0] {
    WT_ACT_EMIT = 2'd0,
    WT_ACT_DROP = 2'd1,
    WT_ACT_BLANK = 2'd2,        // emitted unless the last emitted symbol was a blank
    WT_ACT_CONT = 2'd3          // dropped, belongs to the symbol before it
  } wt_map_act_e;

  typedef struct packed {
    wt_map_act_e action;
    wt_sym_t symbol;
  } wt_map_entry_t;

  localparam wt_sym_t WT_SYM_BLANK = 6'd0;
  localparam wt_sym_t WT_SYM_OTHER = 6'd63;

  // Reset contents of every feed map: ASCII letters folded to 1 to 26, digits 27 to 36,
  // whitespace to the blank, UTF-8 continuation bytes attached to the symbol before them.
  function automatic wt_map_entry_t wt_default_map(input logic [7:0] code);
    wt_map_entry_t entry;
    entry.action = WT_ACT_EMIT;
    entry.symbol = WT_SYM_OTHER;
    if (code >= 8'h61 && code <= 8'h7a) begin
      entry.symbol = wt_sym_t'(code - 8'h60);
    end else if (code >= 8'h41 && code <= 8'h5a) begin
      entry.symbol = wt_sym_t'(code - 8'h40);
    end else if (code >= 8'h30 && code <= 8'h39) begin
      entry.symbol = wt_sym_t'(code - 8'h30 + 8'd27);
    end else if (code == 8'h20 || code == 8'h09 || code == 8'h0a || code == 8'h0d) begin
      entry.action = WT_ACT_BLANK;
      entry.symbol = WT_SYM_BLANK;
    end else if (code >= 8'h80 && code <= 8'hbf) begin
      entry.action = WT_ACT_CONT;
      entry.symbol = WT_SYM_OTHER;
    end else if (code < 8'h20 || code == 8'h7f) begin
      entry.action = WT_ACT_DROP;
    end else if (code >= 8'h21 && code <= 8'h2f) begin
      entry.symbol = wt_sym_t'(code - 8'h21 + 8'd37);
    end else if (code >= 8'h3a && code <= 8'h40) begin
      entry.symbol = wt_sym_t'(code - 8'h3a + 8'd52);
    end else if (code >= 8'h5b && code <= 8'h60) begin
      entry.symbol = wt_sym_t'(code[1:0]) + 6'd59;
    end
    return entry;
  endfunction

  // AUTOMATON IMAGE
  typedef struct packed {
    logic valid;
    wt_state_t state;
    wt_sym_t symbol;
    wt_state_t next;
  } wt_way_t;

  typedef struct packed {
    logic valid;
    wt_kw_t id;
  } wt_out_t;

  typedef wt_out_t [WT_OUTS-1:0] wt_out_list_t;

  // Bucket hash, one H3 function per bank: bucket bit i is the parity of the key under mask i.
  // The masks are a xorshift16 sequence from the bank's seed, computed at elaboration.
  localparam logic [15:0] WT_HASH_SEED[2] = '{16'h5a17, 16'hc3e1};

  function automatic logic [15:0] wt_xorshift16(input logic [15:0] value);
    logic [15:0] x;
    x = value;
    x = x ^ (x << 7);
    x = x ^ (x >> 9);
    x = x ^ (x << 8);
    return x;
  endfunction

  function automatic logic [15:0] wt_hash_mask(input logic bank, input int unsigned bit_index);
    logic [15:0] x;
    x = WT_HASH_SEED[bank];
    for (int unsigned i = 0; i <= bit_index; i++) begin
      x = wt_xorshift16(x);
    end
    return x;
  endfunction

  function automatic logic [WT_BANK_BUCKET_W-1:0] wt_bucket_hash(input logic bank,
                                                                 input wt_state_t state,
                                                                 input wt_sym_t symbol);
    logic [15:0] key;
    logic [WT_BANK_BUCKET_W-1:0] bucket;
    key = {state, symbol};
    for (int unsigned i = 0; i < WT_BANK_BUCKET_W; i++) begin
      bucket[i] = ^(key & wt_hash_mask(bank, i));
    end
    return bucket;
  endfunction

  // RULES
  typedef struct packed {
    logic valid;
    wt_kw_t id;
  } wt_kw_ref_t;

  typedef struct packed {
    logic enable;
    logic at_end;               // tested once at headline end, else on match
    logic rearm;                // re-arming, else one-shot
    wt_kw_ref_t [3:0] required;
    wt_kw_ref_t [1:0] excluded;
    logic [63:0] category_mask;
    logic [WT_TMPL_W-1:0] template_index;
  } wt_rule_t;

  // TEMPLATES
  typedef struct packed {
    logic [7:0] length;         // bytes, 1 to 128
    logic order_id_en;
    logic [6:0] order_id_offset;
    logic story_id_en;
    logic [6:0] story_id_offset;
    logic trigger_en;
    logic [6:0] trigger_offset;
  } wt_tmpl_desc_t;

  // TABLE WRITES
  // Records from the loader to the line units, always aimed at the shadow version.
  typedef enum logic [3:0] {
    WT_TBL_MAP = 4'd0,          // addr = feed * 32 + word, entry 8 * word + i in bits 8i+7:8i
    WT_TBL_ROOT = 4'd1,         // addr = symbol, data = next state
    WT_TBL_D2 = 4'd2,           // addr = symbol * 2 (mask) or symbol * 2 + 1 (base)
    WT_TBL_BUCKET = 4'd3,       // addr = bank * 2048 + bucket * 4 + way, data = wt_way_t
    WT_TBL_OUTPUT = 4'd4,       // addr = state, data = wt_out_list_t
    WT_TBL_RULE = 4'd5,         // addr = rule * 4 + word, words 0 to 2 of wt_rule_t
    WT_TBL_TDESC = 4'd6,        // addr = template, data = wt_tmpl_desc_t
    WT_TBL_TDATA = 4'd7,        // addr = template * 16 + word, byte 0 in bits 63:56
    WT_TBL_COMMIT = 4'd15       // data = commit record
  } wt_table_e;

  typedef struct packed {
    logic valid;
    wt_table_e table_id;
    logic [15:0] addr;
    logic [63:0] data;
  } wt_twr_t;

  // Commit record data: the versions to flip and whether the settings registers are applied.
  typedef struct packed {
    logic settings;
    wt_ver_t flip;
  } wt_commit_t;

  // Each unit reports the versions its work in flight still uses.
  typedef struct packed {
    logic [1:0] image;
    logic [1:0] map;
    logic [1:0] rules;
    logic [1:0] tmpl;
  } wt_busy_t;

  // LINE SETTINGS
  typedef struct packed {
    logic valid;
    logic [1:0] lines;          // line enable mask
    wt_feed_t feed;
    logic [15:0] udp_port;
    logic [31:0] group;
  } wt_filter_t;

  typedef struct packed {
    wt_filter_t [WT_FILTERS-1:0] filter;
    logic [7:0] story_cap;      // orders per story, 0 means none sent
    logic [15:0] second_cap;    // orders per ToD second, 0 means none sent
    logic [63:0] order_id_base;
  } wt_settings_t;

  // LINE PATH RECORDS
  // wt_rx to wt_arb, one per line per cycle
  typedef struct packed {
    logic hdr;                  // message header complete, fields valid
    wt_msg_hdr_t fields;
    wt_tod_t tod_frame;         // ToD at the frame's first beat
    logic hl;                   // beat carries headline bytes
    logic [63:0] data;          // byte 0 in bits 7:0
    logic [7:0] keep;           // headline bytes of this beat
    logic hl_end;               // headline's last byte is in this beat
    logic eof;                  // frame ended, fcs_bad valid
    logic fcs_bad;
    logic trunc;                // frame ended before the headline did
    wt_stamp_t stamp;           // cycle the beat was at the port
  } wt_rx_beat_t;

  // Story start, from wt_arb, for each unit to latch what it needs
  typedef struct packed {
    logic valid;
    logic lane;
    wt_story_t story;
    wt_feed_t feed;
    logic [WT_CAT_W-1:0] category;
    logic [WT_SEQ_W-1:0] seq;
    logic [WT_SID_W-1:0] story_id;
    logic [WT_HL_LEN_W-1:0] hl_length;
    wt_ver_t ver;
    wt_tod_t tod_frame;
  } wt_story_rec_t;

  // wt_arb to wt_norm, headline bytes of winning stories
  typedef struct packed {
    logic valid;
    logic start;                // first headline beat of the story
    logic last;                 // last headline beat, also on a truncated frame
    logic trunc;
    wt_story_t story;
    logic [63:0] data;
    logic [7:0] keep;
    wt_stamp_t stamp;
  } wt_lane_beat_t;

  // End-of-frame verdict of a winning story, and wt_ord's answer
  typedef struct packed {
    logic valid;
    logic lane;
    wt_story_t story;
    logic fcs_bad;
    logic trunc;
  } wt_verdict_t;

  typedef struct packed {
    logic valid;
    wt_story_t story;
    logic close;                // keep the sequence closed, else return it to missing
  } wt_decide_t;

  // wt_norm to wt_disp
  typedef struct packed {
    logic [7:0] valid;          // packed from symbol 0 up
    wt_sym_t [7:0] symbol;
    wt_stamp_t [7:0] stamp;     // beat of each symbol's last byte
    logic start;                // headline starts with this group, or empty group before it
    logic last;                 // headline ends after this group
    logic trunc;
    wt_stamp_t last_stamp;      // headline's last beat, with last
    wt_story_t story;
  } wt_sym_group_t;

  // wt_disp to wt_scan
  typedef struct packed {
    logic valid;
    logic [WT_CTX_W-1:0] ctx;
    logic image;
    logic [1:0] rbuf;           // result buffer of the context's engine
    logic warm;                 // window has the 15-symbol warm-up
  } wt_ctx_load_t;

  typedef struct packed {
    logic valid;
    wt_sym_t symbol;
    logic d2_valid;             // depth-2 result of (previous symbol, symbol)
    wt_state_t d2_state;
    logic last;                 // last symbol of the window
  } wt_win_sym_t;

  // Up to eight symbols at consecutive window offsets from first
  typedef struct packed {
    logic valid;
    logic [WT_CTX_W-1:0] ctx;
    logic [4:0] first;
    wt_win_sym_t [7:0] sym;
  } wt_win_write_t;

  // wt_disp to wt_eq, one per headline beat with symbols and one for the headline's last beat
  typedef struct packed {
    logic valid;
    logic [WT_RBUF_W-1:0] rbuf;
    logic [15:0] positions;     // reported positions of the window that belong to this beat
    logic free;                 // the window's last position is in this beat
  } wt_beat_part_t;

  typedef struct packed {
    logic valid;
    wt_stamp_t stamp;
    wt_story_t story;
    logic start;
    logic last;
    logic trunc;
    wt_beat_part_t [1:0] part;
  } wt_beat_map_t;

  // wt_eq to wt_scan result read, and its answer one cycle later
  typedef struct packed {
    logic valid;
    logic [WT_RBUF_W-1:0] rbuf;
    logic [15:0] positions;
  } wt_res_read_t;

  typedef struct packed {
    logic [15:0] written;
    wt_out_list_t [15:0] outs;
  } wt_res_data_t;

  // wt_eq to wt_rule
  typedef struct packed {
    logic valid;
    wt_story_t story;
    logic start;                // first release of the story, seen restarts
    logic last;                 // headline's last beat
    logic trunc;
    wt_stamp_t stamp;           // trigger beat
    wt_kw_set_t released;
    wt_kw_set_t seen;           // including this release
  } wt_release_t;

  // wt_rule to wt_ord
  typedef struct packed {
    logic valid;
    logic lane;
    wt_story_t story;
    wt_stamp_t stamp;           // trigger beat, the order is due at stamp + N
    wt_rule_set_t rules;        // fired rules, sent in rule order
  } wt_fire_t;

  // EVENTS
  typedef enum logic [4:0] {
    WT_EV_ORDER = 5'd0,         // order sent at N
    WT_EV_ORDER_LATE = 5'd1,    // order sent late, delay given
    WT_EV_CUT = 5'd2,           // further order cut for a first order, replayed
    WT_EV_CAP_STORY = 5'd3,
    WT_EV_CAP_SECOND = 5'd4,
    WT_EV_KILLED = 5'd5,
    WT_EV_QUEUE_FULL = 5'd6,
    WT_EV_RETRACTED = 5'd7,     // cut or dropped for a bad FCS
    WT_EV_UNRETRACTABLE = 5'd8, // complete before a bad FCS
    WT_EV_GAP = 5'd9,
    WT_EV_REVERT = 5'd10,       // sequence back to missing after a bad FCS
    WT_EV_TRUNC = 5'd11,
    WT_EV_LATE_HIT = 5'd12,
    WT_EV_NO_CONTEXT = 5'd13,
    WT_EV_LINE_RESET = 5'd14
  } wt_event_e;

  typedef struct packed {
    wt_event_e kind;
    logic lane;
    wt_feed_t feed;
    wt_story_t story;
    logic [WT_RULE_W-1:0] rule;
    logic [WT_TMPL_W-1:0] tmpl;
    logic [15:0] delay;         // cycles after the due cycle
    wt_stamp_t cycle;           // line cycle of the event
    logic [WT_SEQ_W-1:0] seq;
    logic [WT_SID_W-1:0] story_id;
    wt_tod_t tod_frame;
    wt_tod_t tod_trigger;
    wt_tod_t tod_fire;
  } wt_event_t;

  typedef struct packed {
    logic valid;
    wt_event_t event_rec;
  } wt_event_req_t;

  // PCIE TRANSACTION INTERFACES
  typedef enum logic [2:0] {
    WT_TLP_MRD = 3'd0,
    WT_TLP_MWR = 3'd1,
    WT_TLP_CPL = 3'd2,
    WT_TLP_CPLD = 3'd3,
    WT_TLP_MSG = 3'd4
  } wt_tlp_kind_e;

  typedef enum logic [2:0] {
    WT_CPL_SC = 3'd0,
    WT_CPL_UR = 3'd1,
    WT_CPL_CA = 3'd4
  } wt_cpl_status_e;

  typedef struct packed {
    wt_tlp_kind_e kind;
    logic [63:0] addr;
    logic [10:0] dwords;
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic [15:0] requester_id;
    logic [7:0] tag;
    logic [2:0] bar;
    logic poisoned;
  } wt_req_hdr_t;

  typedef struct packed {
    wt_cpl_status_e status;
    logic [12:0] byte_count;    // bytes left including this completion
    logic [6:0] lower_addr;
    logic [10:0] dwords;
    logic [15:0] requester_id;
    logic [15:0] completer_id;
    logic [7:0] tag;
    logic poisoned;
  } wt_cpl_hdr_t;

  // One 256-bit beat; the header is valid with sop
  typedef struct packed {
    logic valid;
    logic sop;
    logic eop;
    logic [7:0] dw_keep;
    logic [255:0] data;
    wt_req_hdr_t hdr;
  } wt_req_beat_t;

  typedef struct packed {
    logic valid;
    logic sop;
    logic eop;
    logic [7:0] dw_keep;
    logic [255:0] data;
    wt_cpl_hdr_t hdr;
  } wt_cpl_beat_t;

  typedef struct packed {
    logic [7:0] posted_hdr;
    logic [11:0] posted_data;   // 16-byte units
    logic [7:0] nonposted_hdr;
  } wt_credit_t;

  typedef struct packed {
    logic link_up;
    logic [15:0] requester_id;
    logic [2:0] max_payload;    // 128 << value bytes
    logic [2:0] max_read;
    logic bus_master;
    logic msix_enable;
    logic msix_mask;
  } wt_link_t;

  // 64-bit stream beat for the user FIFO ports and the order stream
  typedef struct packed {
    logic valid;
    logic [63:0] data;
    logic [7:0] keep;
    logic last;
    logic user;
  } wt_stream_t;

  // 256-bit beat of the DMA FIFO ports
  typedef struct packed {
    logic valid;
    logic [255:0] data;  // byte 0 in bits 7:0
    logic [31:0] keep;
    logic last;
    logic user;
  } wt_fifo_t;

  // BAR0 MAP
  localparam logic [15:0] WT_REG_ID = 16'h0000;
  localparam logic [15:0] WT_REG_CONTROL = 16'h0008;
  localparam logic [15:0] WT_REG_STATUS = 16'h0010;
  localparam logic [15:0] WT_REG_COMMIT = 16'h0018;
  localparam logic [15:0] WT_REG_COMMIT_COUNT = 16'h0020;
  localparam logic [15:0] WT_REG_ACTIVE = 16'h0028;
  localparam logic [15:0] WT_REG_ORDER_ID = 16'h0030;
  localparam logic [15:0] WT_REG_CAPS = 16'h0038;
  localparam logic [15:0] WT_REG_KILL = 16'h0040;
  localparam logic [15:0] WT_REG_LOADER = 16'h0048;
  localparam logic [15:0] WT_REG_ARM = 16'h0080;        // four words
  localparam logic [15:0] WT_REG_FILTER = 16'h0100;     // sixteen words
  localparam logic [15:0] WT_REG_COUNTER = 16'h0200;    // 64 counters
  localparam logic [15:0] WT_REG_TW_ADDR = 16'h0400;
  localparam logic [15:0] WT_REG_TW_DATA = 16'h0408;
  localparam logic [15:0] WT_REG_DMA = 16'h1000;        // reserved for the DMA channels
  localparam logic [15:0] WT_REG_MSIX = 16'h2000;       // reserved for the MSI-X table and PBA
  localparam logic [63:0] WT_ID_VALUE = 64'h5754_3254_0100_0000;  // "WT2T", release 1.0

  typedef enum logic [5:0] {
    WT_CNT_RX_FRAMES0 = 6'd0,
    WT_CNT_RX_FRAMES1 = 6'd1,
    WT_CNT_DROP_FILTER0 = 6'd2,
    WT_CNT_DROP_FILTER1 = 6'd3,
    WT_CNT_DROP_HEADER0 = 6'd4,     // checksum, fragment, version, feed, lengths
    WT_CNT_DROP_HEADER1 = 6'd5,
    WT_CNT_DROP_RUNT0 = 6'd6,
    WT_CNT_DROP_RUNT1 = 6'd7,
    WT_CNT_FCS_BAD0 = 6'd8,
    WT_CNT_FCS_BAD1 = 6'd9,
    WT_CNT_DUPLICATE = 6'd10,
    WT_CNT_STALE = 6'd11,
    WT_CNT_GAP = 6'd12,
    WT_CNT_REVERT = 6'd13,
    WT_CNT_STORIES = 6'd14,
    WT_CNT_TRUNC = 6'd15,
    WT_CNT_FIRES = 6'd16,
    WT_CNT_ORDERS = 6'd17,
    WT_CNT_ORDERS_LATE = 6'd18,
    WT_CNT_CUT = 6'd19,
    WT_CNT_CAP_STORY = 6'd20,
    WT_CNT_CAP_SECOND = 6'd21,
    WT_CNT_KILLED = 6'd22,
    WT_CNT_QUEUE_FULL = 6'd23,
    WT_CNT_RETRACTED = 6'd24,
    WT_CNT_UNRETRACTABLE = 6'd25,
    WT_CNT_LATE_HIT = 6'd26,
    WT_CNT_NO_CONTEXT = 6'd27,
    WT_CNT_EVENTS_DROPPED = 6'd28,
    WT_CNT_CAPTURE_DROPPED = 6'd29,
    WT_CNT_TRESET = 6'd30
  } wt_counter_e;

  localparam int unsigned WT_COUNTERS = 32;

  // DMA
  localparam int unsigned WT_DMA_CHANS = 8;          // H2C0 to H2C3, then C2H0 to C2H3
  localparam int unsigned WT_DMA_CHAN_W = 3;
  localparam int unsigned WT_DMA_SOURCES = 9;        // write sources: the channels, then MSI-X
  localparam int unsigned WT_DMA_TAGS = 32;
  localparam int unsigned WT_DMA_TAG_W = 5;          // index, also the reorder buffer slot
  localparam int unsigned WT_DMA_GEN_W = 3;
  localparam int unsigned WT_DMA_SLOT_BYTES = 512;
  localparam int unsigned WT_DMA_READ_W = 10;        // read length, 1 to 512 bytes
  localparam int unsigned WT_DMA_VECTORS = 9;
  localparam int unsigned WT_DMA_REG_W = 14;         // BAR0 byte offset

  typedef logic [WT_DMA_CHAN_W-1:0] wt_dma_chan_t;

  typedef enum logic [3:0] {
    WT_DMA_CAUSE_NONE = 4'd0,
    WT_DMA_CAUSE_ABORT = 4'd1,
    WT_DMA_CAUSE_TIMEOUT = 4'd2,
    WT_DMA_CAUSE_POISONED = 4'd3,
    WT_DMA_CAUSE_UR = 4'd4,
    WT_DMA_CAUSE_CA = 4'd5,
    WT_DMA_CAUSE_MALFORMED = 4'd6,
    WT_DMA_CAUSE_DESC = 4'd7,
    WT_DMA_CAUSE_KEEP = 4'd8           // C2H port beat with a bad keep
  } wt_dma_cause_e;

  // BAR0 access from the completer to the DMA register block (0x1000 to 0x2FFF). One access is
  // outstanding at a time, and every access, write or read, is answered by one rsp.valid.
  typedef struct packed {
    logic valid;
    logic write;
    logic [WT_DMA_REG_W-1:0] addr;   // 8-byte aligned
    logic [7:0] be;                  // 8'h0f, 8'hf0 or 8'hff
    logic [63:0] data;
  } wt_reg_req_t;

  typedef struct packed {
    logic valid;
    logic [63:0] data;
  } wt_reg_rsp_t;

  // Read request of a channel to the engine. It never crosses an aligned 512-byte block, and is
  // raised only while the channel has room for its data.
  typedef struct packed {
    logic valid;
    logic [63:0] addr;
    logic [WT_DMA_READ_W-1:0] bytes;
    logic desc;                      // descriptor fetch, not buffer data
  } wt_dma_rd_req_t;

  // Read data from the engine, in each channel's issue order. Beats are aligned to 32-byte
  // address blocks, and keep marks the bytes of the read.
  typedef struct packed {
    logic valid;
    wt_dma_chan_t chan;
    logic desc;
    logic first;
    logic last;
    logic [31:0] keep;
    logic [255:0] data;
  } wt_dma_rd_data_t;

  // Write request of a source. Its payload beats follow in RQ layout on the source's beat port
  // and are taken with pop once the request is granted.
  typedef struct packed {
    logic valid;
    logic [63:0] addr;
    logic [10:0] dwords;
    logic [3:0] first_be;
    logic [3:0] last_be;
  } wt_dma_wr_req_t;

  typedef struct packed {
    logic [7:0] dw_keep;
    logic [255:0] data;
  } wt_dma_wr_beat_t;

  // Engine settings and status in the DMA register block
  typedef struct packed {
    logic [15:0] timeout;            // microseconds
    logic [7:0] quarantine;          // timeout periods
    logic [9:0] tick;                // host cycles per microsecond
    logic [5:0] quota;               // tags per channel
  } wt_dma_cfg_t;

  typedef struct packed {
    logic [5:0] live;
    logic [5:0] quarantined;
    logic [31:0] cpl_dropped;
    logic [31:0] timeouts;
    logic [31:0] poisoned;
  } wt_dma_stat_t;

  // Channel error raised by the engine
  typedef struct packed {
    logic valid;
    wt_dma_cause_e cause;
  } wt_dma_err_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
