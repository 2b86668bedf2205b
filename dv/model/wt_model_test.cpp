#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "wt_model.h"

using namespace wtm;

static int failures = 0;

#define CHECK(cond, ...)                                  \
  do {                                                    \
    if (!(cond)) {                                        \
      failures++;                                         \
      printf("check failed at line %d: ", __LINE__);     \
      printf(__VA_ARGS__);                                \
      printf("\n");                                       \
    }                                                     \
  } while (0)

// FRAMES

struct MessageSpec {
  uint8_t feed = 0;
  uint8_t category = 1;
  uint64_t seq = 1000;
  uint64_t story_id = 0x1111222233334444ull;
  uint16_t headline_offset = 32;
  std::string headline;
  int body = 0;               // bytes after the headline
  uint32_t group = 0xEF010101;
  uint16_t port = 5000;
  bool vlan = false;
  bool bad_ip_checksum = false;
  int truncate_to = -1;       // frame length cut to this many bytes
};

static std::vector<uint8_t> build_frame(const MessageSpec& m) {
  std::vector<uint8_t> msg(m.headline_offset, 0);
  msg[0] = 1;
  msg[1] = m.feed;
  msg[2] = m.category;
  for (int i = 0; i < 8; i++) msg[4 + i] = static_cast<uint8_t>(m.seq >> (56 - 8 * i));
  for (int i = 0; i < 8; i++) msg[12 + i] = static_cast<uint8_t>(m.story_id >> (56 - 8 * i));
  msg[20] = static_cast<uint8_t>(m.headline_offset >> 8);
  msg[21] = static_cast<uint8_t>(m.headline_offset);
  msg[22] = static_cast<uint8_t>(m.headline.size() >> 8);
  msg[23] = static_cast<uint8_t>(m.headline.size());
  for (char ch : m.headline) msg.push_back(static_cast<uint8_t>(ch));
  for (int i = 0; i < m.body; i++) msg.push_back('x');
  std::vector<uint8_t> f = {0x01, 0x00, 0x5e, 0x01, 0x01, 0x01, 0x02, 0, 0, 0, 0, 1};
  if (m.vlan) {
    f.push_back(0x81);
    f.push_back(0x00);
    f.push_back(0x00);
    f.push_back(0x05);
  }
  f.push_back(0x08);
  f.push_back(0x00);
  size_t ip = f.size();
  uint16_t total = static_cast<uint16_t>(20 + 8 + msg.size());
  uint8_t header[20] = {0x45, 0, static_cast<uint8_t>(total >> 8), static_cast<uint8_t>(total), 0, 1, 0, 0, 64, 17, 0, 0,
                        10, 0, 0, 1, static_cast<uint8_t>(m.group >> 24), static_cast<uint8_t>(m.group >> 16),
                        static_cast<uint8_t>(m.group >> 8), static_cast<uint8_t>(m.group)};
  uint32_t sum = 0;
  for (int i = 0; i < 20; i += 2) sum += (header[i] << 8) | header[i + 1];
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  uint16_t checksum = static_cast<uint16_t>(~sum);
  if (m.bad_ip_checksum) checksum ^= 0x0100;
  header[10] = static_cast<uint8_t>(checksum >> 8);
  header[11] = static_cast<uint8_t>(checksum);
  f.insert(f.end(), header, header + 20);
  uint16_t udp_length = static_cast<uint16_t>(8 + msg.size());
  uint8_t udp[8] = {0x13, 0x88, static_cast<uint8_t>(m.port >> 8), static_cast<uint8_t>(m.port),
                    static_cast<uint8_t>(udp_length >> 8), static_cast<uint8_t>(udp_length), 0, 0};
  f.insert(f.end(), udp, udp + 8);
  f.insert(f.end(), msg.begin(), msg.end());
  (void)ip;
  if (m.truncate_to >= 0) f.resize(m.truncate_to);
  return f;
}

// Beats of one frame, one a cycle from start
static void play(std::vector<RxBeat>& beats, const std::vector<uint8_t>& frame, int64_t start, bool fcs_bad = false) {
  size_t count = (frame.size() + 7) / 8;
  for (size_t b = 0; b < count; b++) {
    RxBeat beat{};
    beat.cycle = start + static_cast<int64_t>(b);
    for (int i = 0; i < 8; i++) {
      size_t at = 8 * b + i;
      if (at < frame.size()) {
        beat.data |= uint64_t(frame[at]) << (8 * i);
        beat.keep |= static_cast<uint8_t>(1u << i);
      }
    }
    beat.last = b + 1 == count;
    beat.user = beat.last && fcs_bad;
    beats.push_back(beat);
  }
}

// A short frame that only ends the discard after reset
static void flush(std::vector<RxBeat>& beats, int64_t start) {
  RxBeat beat{start, 0, 0xFF, true, false};
  beats.push_back(beat);
}

static Symbols text_symbols(const std::string& text) {
  std::array<uint8_t, 256> map;
  for (int i = 0; i < 256; i++) map[i] = default_map_entry(static_cast<uint8_t>(i));
  std::vector<uint8_t> bytes(text.begin(), text.end());
  return fold(map, bytes).symbols;
}

static uint64_t test_tod(int64_t cycle) {
  uint64_t ps = 5000000000000ull + static_cast<uint64_t>(cycle + 1000) * 2560ull;
  uint64_t ns = ps / 1000;
  return ((ns / 1000000000ull) << 32) | (ns % 1000000000ull);
}

// Basic configuration: one filter per feed on both lines, rule j requires keyword j
struct Setup {
  ModelInput input;
  Setup() {
    input.config = Config();
    for (int f = 0; f < 4; f++) {
      Filter& filter = input.config.settings.filter[f];
      filter.valid = true;
      filter.lines = 3;
      filter.feed = static_cast<uint8_t>(f);
      filter.udp_port = 5000;
      filter.group = 0xEF010101 + f;
    }
    input.config.settings.story_cap = 255;
    input.config.settings.second_cap = 65535;
    input.config.settings.order_id_base = 0x100;
    input.ord_ready = [](int64_t) { return true; };
    input.tod = test_tod;
    input.end_cycle = 3000;
    input.config_from = -10;
    input.config_to = -5;
    input.config_applied = -8;
    flush(input.rx[0], 0);
    flush(input.rx[1], 0);
  }
  void keyword(int id, const std::string& text, int template_length = 16, bool rearm = true) {
    input.config.keywords[id] = text_symbols(text);
    Rule& rule = input.config.rules[id];
    rule.enable = true;
    rule.rearm = rearm;
    rule.required[0] = {true, static_cast<uint8_t>(id)};
    rule.category_mask = ~0ull;
    rule.template_index = static_cast<uint8_t>(id);
    Template& t = input.config.templates[id];
    t.desc.length = static_cast<uint8_t>(template_length);
    for (int i = 0; i < kTemplateBytes; i++) t.data[i] = static_cast<uint8_t>(id + i);
    if (!rearm) input.config.arm[id / 64] |= uint64_t(1) << (id % 64);
  }
  ModelOutput run() {
    std::string error = build_image(input.config.keywords, &input.image);
    CHECK(error.empty(), "image: %s", error.c_str());
    ModelOutput out = run_model(input);
    for (const std::string& e : out.errors) CHECK(false, "model error: %s", e.c_str());
    return out;
  }
};

// Cycle of the first beat of every order start, in stream order
static std::vector<int64_t> starts(const ModelOutput& out) {
  std::vector<int64_t> cycles;
  // every beat is accepted in the cases that use this
  bool in_order = false;
  for (size_t c = 2; c < out.stream.size(); c++) {
    const OrdBeat& beat = out.stream[c];
    if (beat.valid && !in_order) cycles.push_back(static_cast<int64_t>(c));
    if (beat.valid) in_order = !beat.last;
  }
  return cycles;
}

static int count_kind(const ModelOutput& out, int kind) {
  int n = 0;
  for (const Event& e : out.events) n += e.kind == kind;
  return n;
}

static const Event* find_kind(const ModelOutput& out, int kind, int nth = 0) {
  for (const Event& e : out.events) {
    if (e.kind == kind && nth-- == 0) return &e;
  }
  return nullptr;
}

// Frame layout used below: 14 + 20 + 8 bytes of headers, message at byte 42, headline at
// message offset 32, so headline byte i is frame byte 74 + i, in beat (74 + i) / 8.
static int64_t beat_of_headline_byte(int64_t start, int index) { return start + (74 + index) / 8; }

// SPEC EXAMPLES

static void test_spec_examples() {
  const uint16_t masks[2][9] = {{0xEEBF, 0xD667, 0x7095, 0x3208, 0x2513, 0x69C5, 0x8B00, 0x0E05, 0x8F83},
                                {0x4B78, 0xF403, 0x0CF9, 0x3141, 0x1889, 0x7B27, 0x3BD3, 0xE83A, 0xB540}};
  for (int bank = 0; bank < 2; bank++) {
    for (int i = 0; i < 9; i++) CHECK(hash_mask(bank, i) == masks[bank][i], "mask %d %d", bank, i);
  }
  CHECK(bucket_hash(0, 5, 3) == 502 && bucket_hash(1, 5, 3) == 184, "hash (5,3)");
  CHECK(bucket_hash(0, 1023, 63) == 133 && bucket_hash(1, 1023, 63) == 26, "hash (1023,63)");
  CHECK((default_map_entry(0x5C) & 63) == 59 && (default_map_entry(0x60) & 63) == 59, "map 5c 60");
  CHECK((default_map_entry(0x5D) & 63) == 60 && (default_map_entry(0x5E) & 63) == 61, "map 5d 5e");
  CHECK((default_map_entry(0x5B) & 63) == 62 && (default_map_entry(0x5F) & 63) == 62, "map 5b 5f");
  CHECK(default_map_entry('A') == default_map_entry('a') && (default_map_entry('z') & 63) == 26, "letters");
  CHECK(default_map_entry(0x85) == ((kCont << 6) | 63), "continuation");
  CHECK(default_map_entry(0x7F) >> 6 == kDrop && default_map_entry(0xC3) == 63, "drop and c3");
  CHECK((default_map_entry('0') & 63) == 27 && (default_map_entry('9') & 63) == 36, "digits");
  CHECK((default_map_entry('!') & 63) == 37 && (default_map_entry('/') & 63) == 51, "21 to 2f");
  CHECK((default_map_entry(':') & 63) == 52 && (default_map_entry('@') & 63) == 58, "3a to 40");

  // folding: blank collapse, leading blank, dropped bytes inside a run, continuation
  std::array<uint8_t, 256> map;
  for (int i = 0; i < 256; i++) map[i] = default_map_entry(static_cast<uint8_t>(i));
  std::vector<uint8_t> bytes = {' ', 'a', ' ', 0x01, '\t', 'b', 0xC3, 0xA9, 0x85, 'c'};
  Folded folded = fold(map, bytes);
  Symbols expected = {0, 1, 0, 2, 63, 3};
  CHECK(folded.symbols == expected, "fold symbols");
  CHECK(folded.last_byte.size() == 6 && folded.last_byte[4] == 8 && folded.last_byte[2] == 2, "fold stamps");
  std::vector<uint8_t> leading = {0x85, 'a'};
  CHECK(fold(map, leading).symbols == Symbols({1}), "leading continuation dropped");
  // a continuation byte after a dropped byte, or after a dropped continuation, is dropped
  std::vector<uint8_t> after_drop = {'a', 0x01, 0x85, 'b', 0xC3, 0x01, 0xA9, 0xA9};
  Folded d = fold(map, after_drop);
  CHECK(d.symbols == Symbols({1, 2, 63}) && d.last_byte[0] == 0 && d.last_byte[2] == 4, "continuation after a drop");
  // and one after a collapsed blank, while one after an emitted blank extends it
  std::vector<uint8_t> blanks = {'a', ' ', 0x85, ' ', 0x85};
  Folded e = fold(map, blanks);
  CHECK(e.symbols == Symbols({1, 0}) && e.last_byte[1] == 2, "continuation after blanks");

  // rule encoding: word 2 bit 0 is enable, word 1 bit 63 at_end, category_mask[63:56] in word 1
  Rule rule;
  rule.enable = true;
  rule.at_end = true;
  rule.category_mask = 0xFF00000000000001ull;
  rule.template_index = 0x5A;
  rule.required[0] = {true, 0x12};
  std::array<uint64_t, 3> words = encode_rule(rule);
  CHECK(words[2] == 1, "rule word 2");
  CHECK(words[1] == ((1ull << 63) | (0x112ull << 26) | 0xFF), "rule word 1 %llx", (unsigned long long)words[1]);
  CHECK(words[0] == ((1ull << 8) | 0x5A), "rule word 0");
}

// IMAGE AGAINST BRUTE FORCE

static void test_image_random() {
  std::mt19937 rng(7);
  int built = 0;
  for (int trial = 0; trial < 40; trial++) {
    int alphabet = 3 + trial % 6;
    std::vector<Symbols> keywords(kKeywords);
    int count = 20 + static_cast<int>(rng() % 200);
    for (int k = 0; k < count; k++) {
      int length = 1 + static_cast<int>(rng() % 16);
      if (rng() % 3) length = 2 + static_cast<int>(rng() % 5);
      Symbols word;
      for (int i = 0; i < length; i++) word.push_back(static_cast<uint8_t>(1 + rng() % alphabet));
      keywords[rng() % kKeywords] = word;
    }
    Image image;
    std::string error = build_image(keywords, &image);
    if (!error.empty()) continue;
    built++;
    Trie trie;
    trie.build(keywords);
    for (int t = 0; t < 20; t++) {
      Symbols text;
      int length = 1 + static_cast<int>(rng() % 256);
      for (int i = 0; i < length; i++) text.push_back(static_cast<uint8_t>(rng() % (alphabet + 2)));
      std::vector<std::vector<uint8_t>> windows = scan_windows(image, text);
      int node = 0;
      for (int pos = 0; pos < length; pos++) {
        node = trie.step(node, text[pos]);
        std::vector<uint8_t> brute;
        for (size_t id = 0; id < keywords.size(); id++) {
          const Symbols& w = keywords[id];
          if (w.empty() || static_cast<int>(w.size()) > pos + 1) continue;
          if (std::equal(w.begin(), w.end(), text.begin() + (pos + 1 - w.size()))) brute.push_back(static_cast<uint8_t>(id));
        }
        CHECK(trie.outputs[node] == brute, "trie trial %d pos %d", trial, pos);
        CHECK(windows[pos] == brute, "image trial %d pos %d", trial, pos);
        if (trie.outputs[node] != brute || windows[pos] != brute) return;
      }
    }
  }
  CHECK(built >= 20, "only %d of 40 random keyword sets built", built);
  // limits
  std::vector<Symbols> many(kKeywords);
  many[0] = {1};
  many[1] = {1, 1};
  many[2] = {1, 1, 1};
  many[3] = {1, 1, 1, 1};
  many[4] = {1, 1, 1, 1, 1};
  Image image;
  CHECK(build_image(many, &image).find("outputs") != std::string::npos, "five outputs rejected");
  std::vector<Symbols> big(kKeywords);
  for (int k = 0; k < 256; k++) {
    Symbols w;
    for (int i = 0; i < 16; i++) w.push_back(static_cast<uint8_t>(1 + rng() % 60));
    big[k] = w;
  }
  std::string big_error = build_image(big, &image);
  CHECK(big_error.find("states") != std::string::npos, "too many states rejected: %s", big_error.c_str());
}

// DIRECTED MODEL CASES

// One keyword, one story: the order leaves at T + 80 with the template and its patches
static void test_single_order() {
  Setup s;
  s.keyword(7, "gold", 20);
  TemplateDesc& desc = s.input.config.templates[7].desc;
  desc.order_id_en = true;
  desc.order_id_offset = 0;
  desc.story_id_en = true;
  desc.story_id_offset = 6;   // overlaps the order ID, the order ID wins
  desc.trigger_en = true;
  desc.trigger_offset = 16;   // runs past the 20-byte length
  MessageSpec m;
  m.headline = "the gold price";
  int64_t start = 100;
  play(s.input.rx[0], build_frame(m), start);
  ModelOutput out = s.run();
  // "gold" ends at headline byte 7, frame byte 81, beat 10
  int64_t trigger = start + 10;
  CHECK(beat_of_headline_byte(start, 7) == trigger, "layout");
  std::vector<int64_t> list = starts(out);
  CHECK(list.size() == 1 && list[0] == trigger + 80, "single order start %lld", list.empty() ? -1LL : (long long)list[0]);
  if (list.size() != 1) return;
  // bytes: template 7+i, trigger ToD at 16..19, story ID at 6..13, order ID 0x100 over it at 0..7
  std::vector<uint8_t> expected(20);
  for (int i = 0; i < 20; i++) expected[i] = static_cast<uint8_t>(7 + i);
  uint64_t tod = test_tod(trigger);
  for (int i = 0; i < 4; i++) expected[16 + i] = static_cast<uint8_t>(tod >> (56 - 8 * i));
  for (int i = 0; i < 8; i++) expected[6 + i] = static_cast<uint8_t>(m.story_id >> (56 - 8 * i));
  for (int i = 0; i < 8; i++) expected[i] = static_cast<uint8_t>(0x100ull >> (56 - 8 * i));
  int64_t c = list[0];
  for (int b = 0; b < 3; b++) {
    const OrdBeat& beat = out.stream[c + b];
    uint64_t data = 0;
    int n = std::min(8, 20 - 8 * b);
    for (int i = 0; i < n; i++) data |= uint64_t(expected[8 * b + i]) << (8 * i);
    uint8_t keep = static_cast<uint8_t>((1u << n) - 1);
    CHECK(beat.valid && beat.data == data && beat.keep == keep && beat.last == (b == 2) && !beat.user,
          "order beat %d", b);
  }
  CHECK(!out.stream[c + 3].valid, "three beats only");
  const Event* e = find_kind(out, kEvOrder);
  CHECK(e && e->cycle == trigger + 80 && e->rule == 7 && e->tmpl == 7 && e->delay == 0 &&
            e->tod_fire == test_tod(trigger + 80) && e->tod_trigger == tod && e->tod_frame == test_tod(start) &&
            e->seq == 1000 && e->story == 0,
        "ORDER event");
  // error beat in the second cycle out of reset
  CHECK(!out.stream[0].valid && out.stream[1].valid && out.stream[1].last && out.stream[1].user &&
            out.stream[1].data == 0 && out.stream[1].keep == 0xFF && !out.stream[2].valid,
        "error beat after reset");
  CHECK(out.counters[kCntStories] == 1 && out.counters[kCntFires] == 1 && out.counters[kCntOrders] == 1 &&
            out.counters[kCntRxFrames0] == 1,
        "counters");
}

// Further orders of one fire leave back to back in rule order, first order is the lowest rule
static void test_back_to_back() {
  Setup s;
  s.keyword(3, "oil", 16);
  s.keyword(9, "oil", 24);
  s.keyword(200, "oil", 8);
  for (int r : {3, 9, 200}) {
    s.input.config.templates[r].desc.order_id_en = true;
    s.input.config.templates[r].desc.order_id_offset = 0;
  }
  MessageSpec m;
  m.headline = "oil";
  int64_t start = 200;
  play(s.input.rx[1], build_frame(m), start);
  ModelOutput out = s.run();
  int64_t trigger = beat_of_headline_byte(start, 2);
  std::vector<int64_t> list = starts(out);
  // rule 3: 2 beats at d, rule 9: 3 beats at d+2, rule 200: 1 beat at d+5
  int64_t d = trigger + 80;
  CHECK(list.size() == 3 && list[0] == d && list[1] == d + 2 && list[2] == d + 5, "back to back");
  CHECK(count_kind(out, kEvOrder) == 1 && count_kind(out, kEvOrderLate) == 2, "further orders late");
  const Event* late = find_kind(out, kEvOrderLate, 1);
  CHECK(late && late->rule == 200 && late->delay == 5 && late->lane == 1, "rule 200 delay 5");
  // client order IDs count up from the ORDER_ID base, one per started order
  for (int k = 0; k < 3 && list.size() == 3; k++) {
    uint64_t id = out.stream[list[k]].data;
    uint64_t want = 0;
    for (int i = 0; i < 8; i++) want |= ((0x100ull + k) >> (56 - 8 * i) & 0xFF) << (8 * i);
    CHECK(id == want, "order %d ID %016llx", k, (unsigned long long)id);
  }
}

// Two first orders due in one cycle: lane A leaves, lane B follows and is late
static void test_collision_and_cut() {
  Setup s;
  s.keyword(1, "tin", 32);                       // 4 beats
  s.keyword(2, "zinc", 128);                     // 16 beats
  s.keyword(4, "zinc", 8);
  MessageSpec a;
  a.feed = 0;
  a.group = 0xEF010101;
  a.headline = "tin";
  MessageSpec b = a;
  b.feed = 1;
  b.group = 0xEF010102;
  b.seq = 5000;
  play(s.input.rx[0], build_frame(a), 100);
  play(s.input.rx[1], build_frame(b), 100);
  // zinc story: fire at rule 2 (first, 16 beats) and rule 4 (further); then another story
  // whose first order is due 5 cycles after the further order starts
  MessageSpec z = a;
  z.seq = 1001;
  z.headline = "zinc";
  play(s.input.rx[0], build_frame(z), 400);
  ModelOutput out = s.run();
  int64_t d = beat_of_headline_byte(100, 2) + 80;
  std::vector<int64_t> list = starts(out);
  CHECK(list.size() >= 2 && list[0] == d && list[1] == d + 4, "lane A at d, lane B at d+4");
  const Event* late = find_kind(out, kEvOrderLate);
  CHECK(late && late->lane == 1 && late->delay == 4 && late->rule == 1, "lane B late by 4");
  CHECK(out.counters[kCntOrdersLate] >= 1, "late counted");

  // cut: further order of 3 beats starting at d2 + 16 cut by a first order due at d2 + 17
  Setup t;
  t.keyword(10, "alpha", 128);                   // first, 16 beats
  t.keyword(11, "alpha", 48);                    // further, 6 beats
  t.keyword(12, "beta", 16);                     // first order of a second story
  MessageSpec p;
  p.headline = "alpha";
  play(t.input.rx[0], build_frame(p), 100);
  int64_t d2 = beat_of_headline_byte(100, 4) + 80;
  // second story on line 1, keyword end beat so that its due is d2 + 16 + 2
  MessageSpec q = p;
  q.feed = 1;
  q.group = 0xEF010102;
  q.seq = 7000;
  q.headline = "beta";
  int64_t due_b = d2 + 18;
  int64_t start_q = due_b - 80 - (74 + 3) / 8;
  play(t.input.rx[1], build_frame(q), start_q);
  ModelOutput o2 = t.run();
  std::vector<int64_t> l2 = starts(o2);
  // rule 10 at d2 (16 beats), rule 11 at d2+16, cut at d2+17 (its second beat), beta at d2+18,
  // replay of rule 11 at d2+20 (beta is 2 beats), whole 6 beats
  CHECK(l2.size() == 4 && l2[0] == d2 && l2[1] == d2 + 16 && l2[2] == d2 + 18 && l2[3] == d2 + 20, "cut sequence");
  if (l2.size() == 4) {
    const OrdBeat& cut = o2.stream[d2 + 17];
    CHECK(cut.valid && cut.last && cut.user && cut.keep == 0xFF, "cut beat");
    CHECK(o2.stream[d2 + 25].valid && o2.stream[d2 + 25].last && !o2.stream[d2 + 25].user, "replay ends clean");
    CHECK(o2.stream[d2 + 20].data == o2.stream[d2 + 16].data, "replay keeps order ID and bytes");
  }
  const Event* cut = find_kind(o2, kEvCut);
  CHECK(cut && cut->cycle == d2 + 17 && cut->rule == 11 && cut->delay == 17 - 0, "CUT event");
  CHECK(o2.counters[kCntCut] == 1 && o2.counters[kCntOrders] == 4, "cut counters, replay included");
  CHECK(count_kind(o2, kEvOrderLate) == 2, "further and replay logged late");
}

// Continuation bytes move a symbol's stamp to the later beat; blanks collapse; windows
static void test_stamps_and_windows() {
  Setup s;
  // headline byte 5 is the last of beat 9 (frame byte 79); "cafe" + e-acute spans into beat 10
  s.keyword(20, "caf\xc3\xa9", 8);
  s.keyword(21, "a  b", 8);      // folds to a, blank, b
  MessageSpec m;
  m.headline = "x caf\xc3\xa9 a \t b";
  int64_t start = 100;
  play(s.input.rx[0], build_frame(m), start);
  ModelOutput out = s.run();
  // the e-acute: 0xC3 at headline byte 5 (beat 9), 0xA9 at byte 6 (beat 10)
  int64_t trigger = beat_of_headline_byte(start, 6);
  CHECK(beat_of_headline_byte(start, 5) == start + 9 && trigger == start + 10, "layout");
  const Event* first = find_kind(out, kEvOrder);
  CHECK(first && first->rule == 20 && first->cycle == trigger + 80, "continuation stamp");
  // "a \t b" ends at headline byte 12
  const Event* second = find_kind(out, kEvOrderLate);
  int64_t trigger_b = beat_of_headline_byte(start, 12);
  CHECK(second && second->rule == 21 && second->tod_trigger == test_tod(trigger_b), "blank collapse trigger");

  // window and warm-up boundaries, 16-symbol keyword ending on the last headline byte
  Setup w;
  w.keyword(30, "qrstuvwxyzqrstuv", 8);   // 16 symbols
  w.keyword(31, "kl", 8);
  std::string headline(64, '.');
  headline.replace(15, 2, "kl");             // positions 15, 16
  headline.replace(48, 16, "qrstuvwxyzqrstuv");  // ends on the last byte, position 63
  MessageSpec h;
  h.headline = headline;
  play(w.input.rx[0], build_frame(h), 100);
  ModelOutput o2 = w.run();
  int64_t t31 = beat_of_headline_byte(100, 16);
  int64_t t30 = beat_of_headline_byte(100, 63);
  const Event* e31 = find_kind(o2, kEvOrder, 0);
  const Event* e30 = find_kind(o2, kEvOrder, 1);
  CHECK(e31 && e31->rule == 31 && e31->cycle == t31 + 80, "kl across positions 15/16");
  CHECK(e30 && e30->rule == 30 && e30->cycle == t30 + 80, "16-symbol keyword on the last byte");
}

// Sixteen hits in one beat
static void test_sixteen_hits() {
  Setup s;
  const char* words[] = {"2", "3", "4", "5", "6", "7", "8", "9", "23", "34", "45", "56", "67", "78", "89", "234"};
  for (int k = 0; k < 16; k++) s.keyword(40 + k, words[k], 8);
  MessageSpec m;
  m.headline_offset = 38;      // headline byte 0 at frame byte 80, beat-aligned
  m.headline = "23456789";
  play(s.input.rx[0], build_frame(m), 100);
  MessageSpec n = m;
  n.feed = 2;
  n.group = 0xEF010103;
  play(s.input.rx[1], build_frame(n), 100);
  ModelOutput out = s.run();
  CHECK(out.max_hits_per_beat == 16 && out.max_hits_per_cycle == 32, "hits per beat %d cycle %d",
        out.max_hits_per_beat, out.max_hits_per_cycle);
  // 32 one-beat orders: both first orders at T+77, then each lane's expander creates one
  // further order a cycle from T+78, lane A first. At most 18 further orders wait at once, so
  // all are created, and they start in creation order: A 41, B 41, A 42, B 42 ...
  std::vector<int64_t> list = starts(out);
  int64_t d = 100 + 10 + 80;
  CHECK(list.size() == 32, "32 orders, got %zu", list.size());
  if (list.size() == 32) CHECK(list[0] == d && list[1] == d + 1 && list[31] == d + 31, "order of starts");
  CHECK(count_kind(out, kEvQueueFull) == 0, "no queue full");
  std::vector<std::pair<int, int>> further;
  for (const Event& e : out.events) {
    if ((e.kind == kEvOrderLate || e.kind == kEvOrder) && e.rule != 40) further.push_back({e.lane, e.rule});
  }
  CHECK(further.size() == 30 && further[0] == std::make_pair(0, 41) && further[1] == std::make_pair(1, 41) &&
            further[2] == std::make_pair(0, 42) && further[29] == std::make_pair(1, 55),
        "expanders interleave the lanes");
  const Event* late_first = nullptr;
  for (const Event& e : out.events) {
    if (e.kind == kEvOrderLate && e.lane == 1 && e.rule == 40) late_first = &e;
  }
  CHECK(late_first && late_first->delay == 1, "lane B first order after lane A's first");
}

// FCS verdicts: retraction before completion, unretractable after; revert, close and gaps
static void test_fcs_and_sequences() {
  Setup s;
  s.keyword(5, "corn", 16, false);
  MessageSpec m;
  m.headline = "corn";
  m.body = 0;
  // story 1 (after 999 synchronizes the feed): bad FCS, frame ends right after the headline,
  // before any order: retracted at the fire's arrival, rule re-armed, REVERT
  MessageSpec sync = m;
  sync.seq = 999;
  sync.headline = "none";
  play(s.input.rx[0], build_frame(sync), 20);
  play(s.input.rx[0], build_frame(m), 100);
  ModelOutput out0;
  {
    Setup copy = s;
    // make the frame bad
    copy.input.rx[0].back().user = true;
    out0 = copy.run();
  }
  int64_t last = 100 + (build_frame(m).size() + 7) / 8 - 1;
  int64_t v = last + 3;
  const Event* revert = find_kind(out0, kEvRevert);
  CHECK(count_kind(out0, kEvRevert) == 1 && revert->cycle == v + 2 && revert->story_id == 1 && revert->seq == 1000,
        "REVERT at t+5");
  const Event* r = find_kind(out0, kEvRetracted);
  int64_t trigger = beat_of_headline_byte(100, 3);
  CHECK(r && r->cycle == trigger + 77 && r->rule == 5, "retracted at arrival");
  CHECK(starts(out0).empty(), "no order");
  CHECK(out0.counters[kCntRevert] == 1 && out0.counters[kCntRetracted] == 1, "counters revert");

  // story 2: long body, order complete before the end, bad FCS: unretractable, closed, a later
  // copy on line 1 is a duplicate
  Setup t;
  t.keyword(5, "corn", 16, false);
  MessageSpec l = m;
  l.body = 900;
  std::vector<uint8_t> frame = build_frame(l);
  play(t.input.rx[0], frame, 100, true);
  int64_t end0 = 100 + (frame.size() + 7) / 8 - 1;
  MessageSpec dup = l;
  play(t.input.rx[1], build_frame(dup), end0 + 10);
  // next sequence 1002 on line 0: gap of 1001 reported... but the feed is unsynchronized after
  // the closed provisional entry, so 1002 syncs and 1001 never reports
  ModelOutput out1 = t.run();
  const Event* u = find_kind(out1, kEvUnretractable);
  int64_t due = beat_of_headline_byte(100, 3) + 80;
  CHECK(u && u->cycle == end0 + 3 && u->delay == end0 + 3 - due && u->rule == 5 && count_kind(out1, kEvUnretractable) == 1,
        "UNRETRACTABLE");
  CHECK(out1.counters[kCntDuplicate] == 1 && out1.counters[kCntStories] == 1, "closed provisional protects");
  CHECK(count_kind(out1, kEvOrder) == 1, "order sent");

  // gaps: 1000 synchronizes the feed, 1003 wins into the window and reports 1001 and 1002 in
  // one run at its decision cycle; 1001 fills on line 1
  Setup g;
  g.keyword(6, "rice", 8);
  MessageSpec a;
  a.headline = "rice";
  play(g.input.rx[0], build_frame(a), 100);
  MessageSpec b = a;
  b.seq = 1003;
  std::vector<uint8_t> fb = build_frame(b);
  play(g.input.rx[0], fb, 200);
  int64_t end_b = 200 + (fb.size() + 7) / 8 - 1;
  MessageSpec c = a;
  c.seq = 1001;
  play(g.input.rx[1], build_frame(c), 400);
  MessageSpec d = a;
  d.seq = 1000;
  play(g.input.rx[1], build_frame(d), 600);
  ModelOutput out2 = g.run();
  (void)end_b;
  CHECK(count_kind(out2, kEvGap) == 1 && out2.counters[kCntGap] == 1, "one gap run");
  const Event* gap = find_kind(out2, kEvGap);
  CHECK(gap && gap->cycle == 200 + 9 + 2 && gap->seq == 1001 && gap->story_id == 2 && gap->delay == 0 && gap->story == 1,
        "gap fields");
  CHECK(out2.counters[kCntStories] == 3 && out2.counters[kCntDuplicate] == 1, "fill wins, old copy dropped");
  CHECK(count_kind(out2, kEvOrder) == 3, "three stories fire");
}

// Truncated frame, at-end rule, category, AND/NOT
static void test_rules() {
  Setup s;
  s.keyword(1, "wheat", 8);
  s.keyword(2, "crop", 8);
  s.keyword(3, "fail", 8);
  Rule& and_rule = s.input.config.rules[100];
  and_rule.enable = true;
  and_rule.rearm = true;
  and_rule.required[0] = {true, 1};
  and_rule.required[2] = {true, 2};
  and_rule.excluded[1] = {true, 3};
  and_rule.category_mask = 1ull << 9;
  and_rule.template_index = 100;
  s.input.config.templates[100].desc.length = 8;
  Rule& end_rule = s.input.config.rules[101];
  end_rule.enable = true;
  end_rule.at_end = true;
  end_rule.rearm = true;
  end_rule.category_mask = ~0ull;
  end_rule.template_index = 100;
  s.input.config.rules[1].enable = false;
  s.input.config.rules[2].enable = false;
  s.input.config.rules[3].enable = false;
  MessageSpec m;
  m.category = 9;
  m.headline = "wheat and crop report";
  play(s.input.rx[0], build_frame(m), 100);
  MessageSpec n = m;
  n.seq = 1001;
  n.headline = "fail: wheat crop";
  play(s.input.rx[0], build_frame(n), 200);
  MessageSpec o = m;
  o.seq = 1002;
  o.category = 8;
  o.headline = "wheat crop news";
  play(s.input.rx[0], build_frame(o), 300);
  MessageSpec t = m;
  t.seq = 1003;
  t.headline = "wheat crop truncated headline";
  t.truncate_to = 74 + 12;
  std::vector<uint8_t> ft = build_frame(t);
  play(s.input.rx[0], ft, 400);
  ModelOutput out = s.run();
  // story 0: AND fires at "crop" end (headline byte 13), at-end at byte 20
  int n100 = 0, n101 = 0;
  for (const Event& e : out.events) {
    if (e.kind != kEvOrder && e.kind != kEvOrderLate) continue;
    n100 += e.rule == 100;
    n101 += e.rule == 101;
    if (e.rule == 100 && e.seq == 1000) CHECK(e.tod_trigger == test_tod(beat_of_headline_byte(100, 13)), "AND trigger");
    if (e.rule == 101 && e.seq == 1000) CHECK(e.tod_trigger == test_tod(beat_of_headline_byte(100, 20)), "at-end trigger");
  }
  // AND: story 0 only (story 1 excluded, story 2 wrong category, story 3 truncated but on-match:
  // "wheat crop" ends at byte 9, frame byte 83 < 86 so it fires)
  CHECK(n100 == 2, "AND rule fires %d", n100);
  // at-end: stories 0, 1, 2, not the truncated one
  CHECK(n101 == 3, "at-end fires %d", n101);
  const Event* trunc = find_kind(out, kEvTrunc);
  CHECK(trunc && trunc->cycle == 400 + (86 + 7) / 8 - 1 && out.counters[kCntTrunc] == 1, "TRUNC");
}

// Caps, kill and a stalled stream
static void test_caps_kill_tready() {
  Setup s;
  s.keyword(1, "ab", 8);
  s.keyword(2, "ab", 8);
  s.keyword(3, "ab", 8);
  s.input.config.settings.story_cap = 2;
  MessageSpec m;
  m.headline = "ab";
  play(s.input.rx[0], build_frame(m), 100);
  ModelOutput out = s.run();
  CHECK(out.counters[kCntOrders] == 2 && out.counters[kCntCapStory] == 1, "story cap");
  const Event* cap = find_kind(out, kEvCapStory);
  int64_t d = beat_of_headline_byte(100, 1) + 80;
  CHECK(cap && cap->cycle == d + 2 && cap->rule == 3 && cap->delay == 2, "cap at pick");

  Setup k;
  k.keyword(1, "ab", 64);
  k.keyword(2, "ab", 8);
  play(k.input.rx[0], build_frame(m), 100);
  k.input.kill_cycle = d + 2 - 4;   // first beat at d, cut at d + 2, pick of rule 2 killed
  ModelOutput ok = k.run();
  CHECK(ok.stream[d].valid && !ok.stream[d].last && ok.stream[d + 1].valid && !ok.stream[d + 1].user &&
            ok.stream[d + 2].last && ok.stream[d + 2].user,
        "kill cut at k+4");
  CHECK(ok.counters[kCntKilled] == 2, "killed cut and drop %llu", (unsigned long long)ok.counters[kCntKilled]);

  Setup r;
  r.keyword(1, "ab", 24);
  play(r.input.rx[0], build_frame(m), 100);
  r.input.ord_ready = [d](int64_t c) { return c != d && c != d + 1; };
  ModelOutput orr = r.run();
  CHECK(orr.stream[d] == orr.stream[d + 1] && orr.stream[d + 1] == orr.stream[d + 2] && orr.stream[d + 4].last,
        "held beat");
  const Event* late = find_kind(orr, kEvOrderLate);
  CHECK(late && late->delay == 2 && late->cycle == d + 2, "tready delay");
}

// A held beat at d-1 moves the cut to the next new beat and the first order is late
static void test_held_cut() {
  Setup t;
  t.keyword(10, "alpha", 128);
  t.keyword(11, "alpha", 48);
  t.keyword(12, "beta", 16);
  MessageSpec p;
  p.headline = "alpha";
  play(t.input.rx[0], build_frame(p), 100);
  int64_t d2 = beat_of_headline_byte(100, 4) + 80;
  MessageSpec q = p;
  q.feed = 1;
  q.group = 0xEF010102;
  q.seq = 7000;
  q.headline = "beta";
  int64_t due_b = d2 + 20;
  play(t.input.rx[1], build_frame(q), due_b - 89);
  t.input.ord_ready = [d2](int64_t c) { return c != d2 + 18; };
  ModelOutput out = t.run();
  // rule 11 from d2+16: beat 2 at d2+18 not accepted, held at d2+19, beat 3 cut at d2+20
  CHECK(out.stream[d2 + 19] == out.stream[d2 + 18] && !out.stream[d2 + 19].last, "held beat");
  CHECK(out.stream[d2 + 20].last && out.stream[d2 + 20].user && out.stream[d2 + 20].keep == 0xFF, "cut moved");
  const Event* cut = find_kind(out, kEvCut);
  CHECK(cut && cut->cycle == d2 + 20, "CUT cycle");
  const Event* late = nullptr;
  for (const Event& e : out.events) {
    if (e.kind == kEvOrderLate && e.rule == 12) late = &e;
  }
  CHECK(late && late->cycle == d2 + 21 && late->delay == 1, "first order late by one");
}

// Orders presented from cycle t+3 on count in the second that starts at cycle t
static void test_second_cap() {
  Setup s;
  s.keyword(1, "ab", 8);
  s.input.config.settings.second_cap = 1;
  MessageSpec m;
  m.headline = "ab";
  for (int k = 0; k < 4; k++) {
    MessageSpec n = m;
    n.seq = 1000 + k;
    play(s.input.rx[0], build_frame(n), 100 + 100 * k);
  }
  // dues: 189, 289, 389, 489; the second changes at cycle 387, so 389 is still in the old one
  // and 489 in the new one
  s.input.tod = [](int64_t c) { return (uint64_t(c >= 387 ? 8 : 7) << 32) | uint64_t(c & 0xFFFF); };
  ModelOutput out = s.run();
  CHECK(out.counters[kCntOrders] == 2 && out.counters[kCntCapSecond] == 2, "second cap: orders %llu caps %llu",
        (unsigned long long)out.counters[kCntOrders], (unsigned long long)out.counters[kCntCapSecond]);
  const Event* first_cap = find_kind(out, kEvCapSecond);
  const Event* second_cap = find_kind(out, kEvCapSecond, 1);
  CHECK(first_cap && first_cap->cycle == 289 && second_cap && second_cap->cycle == 389, "cap cycles");
  const Event* sent = find_kind(out, kEvOrder, 1);
  CHECK(sent && sent->cycle == 489, "new second sends");
}

// The specification's window example: 100, then 163, 180 provisional, 115 stale
static void test_window_example() {
  Setup s;
  s.keyword(6, "rice", 8);
  MessageSpec a;
  a.headline = "rice";
  a.seq = 100;
  play(s.input.rx[0], build_frame(a), 100);
  a.seq = 163;
  play(s.input.rx[0], build_frame(a), 200);
  a.seq = 180;
  std::vector<uint8_t> f180 = build_frame(a);
  play(s.input.rx[0], f180, 300);
  a.seq = 115;
  play(s.input.rx[1], build_frame(a), 400);
  ModelOutput out = s.run();
  CHECK(out.counters[kCntStories] == 3 && out.counters[kCntStale] == 1 && out.counters[kCntGap] == 2, "counters");
  const Event* g1 = find_kind(out, kEvGap, 0);
  CHECK(g1 && g1->seq == 101 && g1->story_id == 62 && g1->cycle == 200 + 9 + 2 && g1->story == 1, "run 101 to 162");
  // 180 waits in line 0's entry until its good FCS, then is placed: earliest t+5
  int64_t t = 300 + (f180.size() + 7) / 8 - 1;
  const Event* g2 = find_kind(out, kEvGap, 1);
  CHECK(g2 && g2->seq == 164 && g2->story_id == 16 && g2->cycle == t + 5 && g2->story == 2 && g2->lane == 0,
        "placement run 164 to 179");
}

// A commit of other tables within the epoch: every story keeps the tables latched at its header
static void test_commits() {
  Setup s;
  s.keyword(1, "gold", 16);
  ConfigChange change;
  change.from = 300;
  change.to = 310;
  change.applied = 305;
  change.config = s.input.config;
  Config& next = change.config;
  next.keywords[1].clear();
  next.keywords[2] = text_symbols("silver");
  for (int j : {2, 3}) {
    Rule& rule = next.rules[j];
    rule.enable = true;
    rule.rearm = j == 2;
    rule.required[0] = {true, 2};
    rule.category_mask = ~0ull;
    rule.template_index = 1;
  }
  Template& t = next.templates[1];
  for (int i = 0; i < kTemplateBytes; i++) t.data[i] = static_cast<uint8_t>(0xA0 + i);
  t.desc.order_id_en = true;
  t.desc.order_id_offset = 0;
  change.settings = true;
  next.settings.order_id_base = 0x900;
  CHECK(build_image(next.keywords, &change.image).empty(), "image of the change");
  s.input.changes.push_back(change);
  s.input.arm_writes.push_back({500, 520, {uint64_t(1) << 3, 0, 0, 0}, 510});

  // story 0 decided before the window sees only the old keyword, with the old template
  MessageSpec m;
  m.headline = "gold then silver, a long headline that runs on past the commit";
  play(s.input.rx[0], build_frame(m), 200);
  // stories 1 to 3 after it, the last two after the ARM write
  const char* texts[] = {"gold and silver", "silver again", "silver once more"};
  for (int k = 0; k < 3; k++) {
    MessageSpec n = m;
    n.seq = 1001 + k;
    n.headline = texts[k];
    play(s.input.rx[0], build_frame(n), 400 + 200 * k);
  }
  ModelOutput out = s.run();
  CHECK(out.stories.size() == 4, "stories %zu", out.stories.size());
  if (out.stories.size() != 4) return;
  CHECK(out.stories[0].version == 0 && out.stories[1].version == 1 && out.stories[3].version == 1, "versions");
  std::vector<std::pair<int, int>> fired;  // story, rule
  for (const OrderInfo& o : out.orders) {
    fired.push_back({o.story, o.rule});
    if (o.bytes.size() < 8) continue;
    if (o.story == 0) CHECK(o.bytes[0] == 1 && o.bytes[7] == 8, "old template for story 0");
    uint64_t id = 0;
    for (int i = 0; i < 8; i++) id = (id << 8) | o.bytes[i];
    if (o.story == 1) CHECK(id == 0x900, "order ID restarts at the commit: %llx", static_cast<unsigned long long>(id));
    if (o.story > 0) CHECK(o.bytes[8] == 0xA8, "new template for story %d", o.story);
  }
  std::vector<std::pair<int, int>> want = {{0, 1}, {1, 2}, {2, 2}, {2, 3}, {3, 2}};
  CHECK(fired == want, "fires by story and rule, %zu orders", fired.size());

  // a header decided in the apply cycle takes the new tables, one decided a cycle earlier the old
  for (int64_t shift : {0, 1}) {
    Setup u;
    u.keyword(1, "gold", 16);
    u.input.changes.push_back(s.input.changes[0]);
    play(u.input.rx[0], build_frame(m), 280);
    CHECK(build_image(u.input.config.keywords, &u.input.image).empty(), "image");
    ModelOutput probe = run_model(u.input);
    CHECK(probe.stories.size() == 1, "one story");
    if (probe.stories.size() != 1) return;
    u.input.changes[0].applied = probe.stories[0].header_stamp + 2 + shift;
    ModelOutput edge = run_model(u.input);
    CHECK(edge.errors.empty() && edge.stories.size() == 1 && edge.stories[0].version == (shift == 0 ? 1 : 0),
          "header decided %lld cycles before the apply cycle", static_cast<long long>(shift));
  }
}

int main() {
  test_spec_examples();
  test_image_random();
  test_single_order();
  test_back_to_back();
  test_collision_and_cut();
  test_stamps_and_windows();
  test_sixteen_hits();
  test_fcs_and_sequences();
  test_rules();
  test_caps_kill_tready();
  test_held_cut();
  test_second_cap();
  test_window_example();
  test_commits();
  if (failures) {
    printf("FAIL model_selftest: %d checks failed\n", failures);
    return 1;
  }
  printf("PASS model_selftest\n");
  return 0;
}
