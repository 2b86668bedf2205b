#include "wt_model.h"

#include <algorithm>
#include <bitset>
#include <deque>
#include <cstdio>
#include <map>
#include <set>

namespace wtm {

// MAPS AND ENCODINGS

uint8_t default_map_entry(uint8_t code) {
  auto entry = [](int action, int symbol) { return static_cast<uint8_t>((action << 6) | symbol); };
  if (code >= 0x61 && code <= 0x7A) return entry(kEmit, code - 0x60);
  if (code >= 0x41 && code <= 0x5A) return entry(kEmit, code - 0x40);
  if (code >= 0x30 && code <= 0x39) return entry(kEmit, code - 0x30 + 27);
  if (code == 0x20 || code == 0x09 || code == 0x0A || code == 0x0D) return entry(kBlank, 0);
  if (code >= 0x80 && code <= 0xBF) return entry(kCont, 63);
  if (code < 0x20 || code == 0x7F) return entry(kDrop, 63);
  if (code >= 0x21 && code <= 0x2F) return entry(kEmit, code - 0x21 + 37);
  if (code >= 0x3A && code <= 0x40) return entry(kEmit, code - 0x3A + 52);
  if (code >= 0x5B && code <= 0x60) return entry(kEmit, 59 + (code & 3));
  return entry(kEmit, 63);
}

Config::Config() {
  for (auto& feed_map : map) {
    for (int code = 0; code < 256; code++) feed_map[code] = default_map_entry(static_cast<uint8_t>(code));
  }
  keywords.assign(kKeywords, Symbols());
}

uint64_t encode_filter(const Filter& filter) {
  return (uint64_t(filter.valid) << 52) | (uint64_t(filter.lines & 3) << 50) |
         (uint64_t(filter.feed & 3) << 48) | (uint64_t(filter.udp_port) << 32) | filter.group;
}

uint64_t encode_caps(uint8_t story_cap, uint16_t second_cap) {
  return uint64_t(story_cap) | (uint64_t(second_cap) << 16);
}

static void put_bits(std::array<uint64_t, 3>& words, int low, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    if ((value >> i) & 1) words[(low + i) / 64] |= uint64_t(1) << ((low + i) % 64);
  }
}

std::array<uint64_t, 3> encode_rule(const Rule& rule) {
  std::array<uint64_t, 3> words{};
  put_bits(words, 128, 1, rule.enable);
  put_bits(words, 127, 1, rule.at_end);
  put_bits(words, 126, 1, rule.rearm);
  for (int k = 0; k < 4; k++) {
    uint64_t ref = (uint64_t(rule.required[k].valid) << 8) | rule.required[k].id;
    put_bits(words, 90 + 9 * k, 9, ref);
  }
  for (int k = 0; k < 2; k++) {
    uint64_t ref = (uint64_t(rule.excluded[k].valid) << 8) | rule.excluded[k].id;
    put_bits(words, 72 + 9 * k, 9, ref);
  }
  put_bits(words, 8, 64, rule.category_mask);
  put_bits(words, 0, 8, rule.template_index);
  return words;
}

uint32_t encode_tdesc(const TemplateDesc& desc) {
  return (uint32_t(desc.length) << 24) | (uint32_t(desc.order_id_en) << 23) |
         (uint32_t(desc.order_id_offset & 0x7F) << 16) | (uint32_t(desc.story_id_en) << 15) |
         (uint32_t(desc.story_id_offset & 0x7F) << 8) | (uint32_t(desc.trigger_en) << 7) |
         (desc.trigger_offset & 0x7F);
}

std::vector<TableRecord> config_records(const Config& config, const Image& image) {
  std::vector<TableRecord> records;
  for (int feed = 0; feed < 4; feed++) {
    for (int word = 0; word < 32; word++) {
      uint64_t data = 0;
      bool differs = false;
      for (int i = 0; i < 8; i++) {
        uint8_t entry = config.map[feed][8 * word + i];
        data |= uint64_t(entry) << (8 * i);
        differs |= entry != default_map_entry(static_cast<uint8_t>(8 * word + i));
      }
      if (differs) records.push_back({kTableMap, static_cast<uint16_t>(feed * 32 + word), data});
    }
  }
  for (const TableRecord& record : image_records(image)) records.push_back(record);
  for (int r = 0; r < kRules; r++) {
    std::array<uint64_t, 3> words = encode_rule(config.rules[r]);
    if (!words[0] && !words[1] && !words[2]) continue;
    for (int w = 0; w < 3; w++) records.push_back({kTableRule, static_cast<uint16_t>(r * 4 + w), words[w]});
  }
  for (int t = 0; t < kTemplates; t++) {
    const Template& tmpl = config.templates[t];
    uint32_t desc = encode_tdesc(tmpl.desc);
    if (desc) records.push_back({kTableTdesc, static_cast<uint16_t>(t), desc});
    for (int w = 0; w < 16; w++) {
      uint64_t data = 0;
      for (int i = 0; i < 8; i++) data |= uint64_t(tmpl.data[8 * w + i]) << (56 - 8 * i);
      if (data) records.push_back({kTableTdata, static_cast<uint16_t>(t * 16 + w), data});
    }
  }
  return records;
}

Folded fold(const std::array<uint8_t, 256>& map, const std::vector<uint8_t>& bytes) {
  Folded folded;
  bool last_blank = false;  // the last emitted symbol came from a BLANK entry
  bool attach = false;      // the byte just before emitted or extended a symbol
  for (size_t i = 0; i < bytes.size(); i++) {
    uint8_t entry = map[bytes[i]];
    int action = entry >> 6;
    uint8_t symbol = entry & 0x3F;
    if (action == kEmit) {
      folded.symbols.push_back(symbol);
      folded.last_byte.push_back(static_cast<int>(i));
      last_blank = false;
      attach = true;
    } else if (action == kBlank) {
      attach = !last_blank;
      if (!last_blank) {
        folded.symbols.push_back(symbol);
        folded.last_byte.push_back(static_cast<int>(i));
      }
      last_blank = true;
    } else if (action == kCont) {
      if (attach) folded.last_byte.back() = static_cast<int>(i);
    } else {
      attach = false;
    }
  }
  return folded;
}

// EVENTS

const char* event_name(int kind) {
  static const char* names[] = {"ORDER", "ORDER_LATE", "CUT", "CAP_STORY", "CAP_SECOND",
                                "KILLED", "QUEUE_FULL", "RETRACTED", "UNRETRACTABLE", "GAP",
                                "REVERT", "TRUNC", "LATE_HIT", "NO_CONTEXT", "LINE_RESET"};
  return kind >= 0 && kind < 15 ? names[kind] : "UNKNOWN";
}

const char* counter_name(int index) {
  static const char* names[] = {
      "RX_FRAMES0", "RX_FRAMES1", "DROP_FILTER0", "DROP_FILTER1", "DROP_HEADER0", "DROP_HEADER1",
      "DROP_RUNT0", "DROP_RUNT1", "FCS_BAD0", "FCS_BAD1", "DUPLICATE", "STALE", "GAP", "REVERT",
      "STORIES", "TRUNC", "FIRES", "ORDERS", "ORDERS_LATE", "CUT", "CAP_STORY", "CAP_SECOND",
      "KILLED", "QUEUE_FULL", "RETRACTED", "UNRETRACTABLE", "LATE_HIT", "NO_CONTEXT",
      "EVENTS_DROPPED", "CAPTURE_DROPPED", "TRESET", "COUNTER31"};
  return index >= 0 && index < 32 ? names[index] : "COUNTER";
}

uint32_t specified_fields(int kind) {
  switch (kind) {
    case kEvTrunc:
      return kFCycle;
    default:
      return kFAll;
  }
}

std::array<uint64_t, 6> Event::words() const {
  std::array<uint64_t, 6> w{};
  w[0] = (uint64_t(kind & 0x1F) << 59) | (uint64_t(lane & 1) << 58) | (uint64_t(feed & 3) << 56) |
         (uint64_t(story) << 48) | (uint64_t(rule) << 40) | (uint64_t(tmpl) << 32) |
         (uint64_t(delay) << 16) | (uint64_t(cycle) & 0xFFFF);
  w[1] = seq;
  w[2] = story_id;
  w[3] = tod_frame;
  w[4] = tod_trigger;
  w[5] = tod_fire;
  return w;
}

std::string Event::text() const {
  char buffer[320];
  snprintf(buffer, sizeof(buffer),
           "%s cycle=%lld lane=%d feed=%d story=%d rule=%d tmpl=%d delay=%d seq=%llu "
           "story_id=0x%llx tod_frame=0x%llx tod_trigger=0x%llx tod_fire=0x%llx",
           event_name(kind), static_cast<long long>(cycle), lane, feed, story, rule, tmpl, delay,
           static_cast<unsigned long long>(seq), static_cast<unsigned long long>(story_id),
           static_cast<unsigned long long>(tod_frame), static_cast<unsigned long long>(tod_trigger),
           static_cast<unsigned long long>(tod_fire));
  return buffer;
}

// MODEL STATE

namespace {

constexpr int kStaleStories = 96;  // story age at which orders and fire records are stale
constexpr int kStorySeenAt = 2;    // cycles from a header's decision until its number counts

using KeywordSet = std::bitset<kKeywords>;

enum Drop { kPass = 0, kDropFilter, kDropHeader, kDropRunt, kPending };

struct Frame {
  int line = 0;
  bool complete = false;
  bool fcs_bad = false;
  int64_t first_cycle = 0;
  int64_t last_cycle = -1;
  std::vector<uint8_t> bytes;
  std::vector<int64_t> cycle;
};

struct Release {
  int64_t stamp = 0;
  KeywordSet released;
  bool last = false;
};

struct Story {
  StoryInfo info;
  uint64_t tod_frame = 0;
  std::vector<Release> releases;
  KeywordSet seen;
  std::set<int> fired;
  bool had_record = false;
  bool provisional = false;  // won into a provisional entry, else a window story
  int verdict = 0;           // 0 awaiting, 1 good, 2 bad
  int started = 0;           // orders started, for the per-story cap
  std::vector<int> orders;
};

struct Header {
  int frame = 0;
  uint8_t feed = 0;
  uint8_t category = 0;
  uint64_t seq = 0;
  uint64_t story_id = 0;
  size_t headline_start = 0;
  size_t headline_end = 0;
};

struct FireRecord {
  int lane = 0;
  int story = 0;
  int64_t trigger = 0;
  std::vector<int> rules;
};

enum EndKind { kEndNone, kEndNatural, kEndCutFirst, kEndCutKill, kEndCutRetract };

struct Order {
  OrderInfo info;
  bool waiting = false;      // holds a queue entry
  bool replay = false;       // cut and waiting to be sent again
  bool started = false;      // picked and issued at least once
  int issued = 0;            // beats issued in the current send
  bool issuing = false;      // beats left to issue in the current send
  int64_t complete_cycle = -1;
  int64_t created_cycle = -1;
  uint64_t order_id = 0;
  int beats = 0;
};

// A beat in the output buffer
struct IssuedBeat {
  int order = -1;            // -1 for the line-reset beat
  int index = 0;
  int64_t slot = 0;
  bool presented = false;
  bool first = false;        // first beat of a send
  int end = kEndNone;        // set on the last beat of a send
  OrdBeat beat;
};

// Fire record orders left to a lane's expander
struct Expansion {
  FireRecord record;
  size_t next = 0;           // index into record.rules
  bool retract = false;      // its story's verdict was bad: orders are logged RETRACTED
  int64_t retract_cycle = 0; // cycle field of those records
};

enum SeqState { kMissing = 0, kInProgress, kReceived, kClosed };
enum ProvState { kFree = 0, kProvInProgress, kProvGood, kProvClosed };

struct Provisional {
  int state = kFree;
  uint64_t seq = 0;
  int story = -1;
};

struct FeedWindow {
  bool synced = false;
  uint64_t base = 0;
  uint64_t expected = 0;
  std::map<uint64_t, int> entries;   // states other than missing
  int64_t first_cycle = -10;         // decision cycle of the first header
  uint64_t first_seq = 0;
  std::array<Provisional, 2> prov;   // by line
};

uint16_t be16(const std::vector<uint8_t>& b, size_t at) { return static_cast<uint16_t>((b[at] << 8) | b[at + 1]); }
uint32_t be32(const std::vector<uint8_t>& b, size_t at) { return (uint32_t(be16(b, at)) << 16) | be16(b, at + 2); }
uint64_t be64(const std::vector<uint8_t>& b, size_t at) { return (uint64_t(be32(b, at)) << 32) | be32(b, at + 4); }

class Model {
 public:
  explicit Model(const ModelInput& input) : in_(input), cfg_(input.config) {}
  ModelOutput run();

 private:
  const ModelInput& in_;
  const Config& cfg_;
  ModelOutput out_;
  Settings zero_settings_;

  // configurations of the epoch: the first commit's, then one per later commit
  std::vector<const Config*> configs_;
  std::vector<const Image*> images_;
  std::vector<Trie> tries_;
  std::vector<bool> arm_applied_;
  uint64_t active_order_id_base_ = 0;
  const Config& story_cfg(int serial) const { return *configs_[stories_[serial].info.version]; }
  int version_at(int64_t decided) const;
  const Settings* settings_at(int64_t cycle) const;

  std::vector<Frame> frames_;
  std::vector<Story> stories_;
  std::vector<Order> orders_;
  std::vector<int> first_queue_;    // waiting first orders, by creation
  std::vector<int> further_queue_;  // waiting further orders, by creation
  std::map<int64_t, std::vector<std::pair<int, Header>>> headers_;   // decision cycle -> (lane, header)
  std::map<int64_t, std::vector<std::pair<int, int>>> releases_;     // cycle -> (story, release)
  std::map<int64_t, std::vector<int>> verdicts_;                     // order unit cycle v -> story
  std::map<int64_t, std::vector<std::pair<int, bool>>> answers_;     // cycle t+5 -> (story, close)
  std::map<int64_t, std::vector<FireRecord>> arrivals_;              // cycle -> fire records
  std::map<int64_t, std::vector<int>> arm_sets_;                     // fire cycle -> rules
  std::array<std::deque<Expansion>, 2> expander_;    // front is the record being worked off
  std::array<std::map<int64_t, std::vector<Expansion>>, 2> expander_arrivals_;
  std::map<int64_t, uint8_t> story_seen_;             // cycle -> newest story number
  int newest_story_ = 0;

  // arbitration
  std::array<FeedWindow, 4> feeds_;
  uint8_t story_number_ = 0;
  int64_t placement_at_ = -1;
  int placement_feed_ = 0;
  int placement_line_ = 0;

  // rules
  std::array<bool, kRules> armed_{};
  bool rules_enabled_ = false;

  // order unit
  std::deque<IssuedBeat> buffer_;
  int current_ = -1;                 // order with beats left to issue
  int replay_ = -1;
  uint64_t next_order_id_ = 0;
  std::map<uint64_t, int> second_count_;
  bool kill_applied_ = false;

  void error(const std::string& text) {
    if (out_.errors.size() < 50) out_.errors.push_back(text);
  }
  void count(int index, uint64_t amount = 1) { out_.counters[index] += amount; }
  void log(const Event& event) {
    if (event.cycle < in_.end_cycle) out_.events.push_back(event);
  }

  void assemble_frames();
  void parse_frame(int index);
  int create_story(int lane, const Header& header, int64_t decided, bool provisional);
  void scan_story(Story& story, const Frame& frame, const Header& header);

  // arbitration
  void decide_headers(int64_t cycle);
  void advance(FeedWindow& w, uint8_t feed, uint64_t seq, int line, int story, int64_t cycle);
  void cover_closed(FeedWindow& w);
  void place(int64_t cycle);
  void good_verdict(int serial);
  void bad_answer(int serial, bool close, int64_t cycle);
  bool header_of_feed(int64_t cycle, int feed) const;

  void evaluate(int story_index, int release_index, int64_t cycle);

  // order unit
  Event order_event(int kind, const Order& order, int64_t cycle) const;
  void rearm_later(const Order& order, int64_t cycle);
  OrdBeat beat_of(const Order& order, int index) const;
  void build_bytes(Order& order);
  void drop(Order& o, int kind, int64_t cycle);
  bool stale(int story) const;
  void end_send(int order, int kind);
  void issue(int order, int64_t cycle);
  void new_order(Order& o, const FireRecord& record, size_t k, bool first);
  std::vector<bool> order_step(int64_t cycle, const std::vector<int>& verdict_stories);
  void fire_records(int64_t cycle);
  void expanders(int64_t cycle);
  void pick(int64_t cycle);
};

// FRAMES

void Model::assemble_frames() {
  for (int line = 0; line < 2; line++) {
    bool discarding = true;  // beats up to the first tlast after a line reset are discarded
    Frame frame;
    bool open = false;
    for (const RxBeat& beat : in_.rx[line]) {
      if (discarding) {
        if (beat.last) discarding = false;
        continue;
      }
      if (!open) {
        frame = Frame();
        frame.line = line;
        frame.first_cycle = beat.cycle;
        open = true;
      }
      for (int i = 0; i < 8; i++) {
        if (!((beat.keep >> i) & 1)) continue;
        frame.bytes.push_back(static_cast<uint8_t>(beat.data >> (8 * i)));
        frame.cycle.push_back(beat.cycle);
      }
      if (beat.last) {
        frame.complete = true;
        frame.fcs_bad = beat.user;
        frame.last_cycle = beat.cycle;
        frames_.push_back(frame);
        open = false;
      }
    }
    if (open) frames_.push_back(frame);
  }
}

// Every check whose fields have arrived is made. A filter failure outranks a header failure.
// A frame that ends inside its message header counts a failure only when the failed fields
// were complete in a beat before its last beat. A frame with IHL below 5 has no UDP header and
// is a header drop unless step 1 or 3 failed, and one that ends inside its UDP header is not
// filtered.
void Model::parse_frame(int index) {
  const Frame& frame = frames_[index];
  const std::vector<uint8_t>& b = frame.bytes;
  size_t n = b.size();
  int line = frame.line;
  if (frame.complete) {
    count(kCntRxFrames0 + line);
    if (frame.fcs_bad) count(kCntFcsBad0 + line);
  }
  int64_t filter_fail = -1;   // cycle of the beat that completed a failed filter check
  int64_t header_fail = -1;
  auto fail = [&](bool filter, size_t last_byte) {
    int64_t cycle = frame.cycle[last_byte];
    int64_t& slot = filter ? filter_fail : header_fail;
    if (slot < 0 || cycle < slot) slot = cycle;
  };
  Header header;
  header.frame = index;
  size_t complete_at = 0;     // bytes the message header needs
  bool no_udp = false;        // IHL below 5
  do {
    if (n < 14) break;
    size_t l3 = 14;
    uint16_t ether_type = be16(b, 12);
    size_t type_byte = 13;
    if (ether_type == 0x8100) {
      if (n < 18) break;
      ether_type = be16(b, 16);
      l3 = 18;
      type_byte = 17;
    }
    if (ether_type != 0x0800) {
      fail(true, type_byte);
      break;
    }
    if (n < l3 + 1) break;
    int ihl = b[l3] & 0xF;
    if ((b[l3] >> 4) != 4 || ihl < 5) fail(false, l3);
    if (n >= l3 + 10 && b[l3 + 9] != 17) fail(true, l3 + 9);
    if (ihl < 5) {
      no_udp = true;
      break;
    }
    if (n < l3 + 10) break;
    size_t ip_bytes = size_t(ihl) * 4;
    if (n < l3 + ip_bytes) break;
    uint32_t sum = 0;
    for (size_t i = 0; i < ip_bytes; i += 2) sum += be16(b, l3 + i);
    while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
    bool more_fragments = (b[l3 + 6] & 0x20) != 0;
    int fragment_offset = ((b[l3 + 6] & 0x1F) << 8) | b[l3 + 7];
    if (sum != 0xFFFF || more_fragments || fragment_offset) fail(false, l3 + ip_bytes - 1);
    size_t l4 = l3 + ip_bytes;
    if (n < l4 + 6) break;
    uint16_t udp_length = be16(b, l4 + 4);
    if (udp_length < 40) fail(false, l4 + 5);
    if (n < l4 + 8) break;
    // The filter step takes the copy of the cycle after the beat that ends the UDP header.
    const Settings* settings = settings_at(frame.cycle[l4 + 7] + 1);
    uint32_t group = be32(b, l3 + 16);
    uint16_t port = be16(b, l4 + 2);
    int match = -1;
    for (int i = 0; i < kFilters && match < 0; i++) {
      const Filter& f = settings->filter[i];
      if (f.valid && ((f.lines >> line) & 1) && f.group == group && f.udp_port == port) match = i;
    }
    if (match < 0) {
      fail(true, l4 + 3);
    } else {
      header.feed = settings->filter[match].feed;
    }
    size_t msg = l4 + 8;
    complete_at = msg + 32;
    if (n < msg + 1) break;
    if (b[msg] != 1) fail(false, msg);
    if (n < msg + 2) break;
    if (match >= 0 && b[msg + 1] != header.feed) fail(false, msg + 1);
    if (n < msg + 22) break;
    uint16_t offset = be16(b, msg + 20);
    if (offset < 32) fail(false, msg + 21);
    if (n < msg + 24) break;
    uint16_t length = be16(b, msg + 22);
    if (length < 1 || length > 256 || uint32_t(offset) + length > uint32_t(udp_length) - 8) fail(false, msg + 23);
    if (n < msg + 32) break;
    header.category = b[msg + 2] & 0x3F;
    header.seq = be64(b, msg + 4);
    header.story_id = be64(b, msg + 12);
    header.headline_start = msg + offset;
    header.headline_end = msg + offset + length;
    if (filter_fail < 0 && header_fail < 0) headers_[frame.cycle[msg + 31] + 2].push_back({line, header});
  } while (false);

  bool whole = complete_at && n >= complete_at;
  int outcome = kPass;
  if (no_udp && frame.complete) {
    outcome = filter_fail >= 0 ? kDropFilter : kDropHeader;
  } else if (whole) {
    outcome = filter_fail >= 0 ? kDropFilter : header_fail >= 0 ? kDropHeader : kPass;
  } else if (!frame.complete) {
    outcome = filter_fail >= 0 ? kDropFilter : header_fail >= 0 ? kDropHeader : kPending;
  } else {
    bool filter_early = filter_fail >= 0 && filter_fail < frame.last_cycle;
    bool header_early = header_fail >= 0 && header_fail < frame.last_cycle;
    outcome = filter_early ? kDropFilter : header_early ? kDropHeader : kDropRunt;
  }
  if (outcome == kDropFilter) count(kCntDropFilter0 + line);
  if (outcome == kDropHeader) count(kCntDropHeader0 + line);
  if (outcome == kDropRunt) count(kCntDropRunt0 + line);
}

// SCAN

void Model::scan_story(Story& story, const Frame& frame, const Header& header) {
  size_t n = frame.bytes.size();
  size_t stop = std::min(header.headline_end, n);
  std::vector<uint8_t> headline;
  std::vector<int64_t> stamps;
  for (size_t i = header.headline_start; i < stop; i++) {
    headline.push_back(frame.bytes[i]);
    stamps.push_back(frame.cycle[i]);
  }
  const Config& config = *configs_[story.info.version];
  const Trie& trie = tries_[story.info.version];
  Folded folded = fold(config.map[header.feed], headline);
  const Symbols& text = folded.symbols;
  story.info.symbols = static_cast<int>(text.size());

  // own automaton, brute force and the image's windowed scan must agree at every position
  std::vector<std::vector<uint8_t>> windows = scan_windows(*images_[story.info.version], text);
  std::map<int64_t, KeywordSet> by_stamp;
  int node = 0;
  for (size_t pos = 0; pos < text.size(); pos++) {
    node = trie.step(node, text[pos]);
    std::vector<uint8_t> automaton = trie.outputs[node];
    std::vector<uint8_t> brute;
    for (size_t id = 0; id < config.keywords.size(); id++) {
      const Symbols& word = config.keywords[id];
      if (word.empty() || word.size() > pos + 1) continue;
      if (std::equal(word.begin(), word.end(), text.begin() + (pos + 1 - word.size()))) {
        brute.push_back(static_cast<uint8_t>(id));
      }
    }
    if (automaton != brute || windows[pos] != brute) {
      error("story " + std::to_string(story.info.serial) + " position " + std::to_string(pos) +
            ": automaton, brute force and image scan disagree");
    }
    out_.positions_checked++;
    int64_t stamp = stamps[folded.last_byte[pos]];
    KeywordSet& set = by_stamp[stamp];
    for (uint8_t id : brute) {
      set.set(id);
      story.info.hit_list.push_back({static_cast<int64_t>(pos), id, stamp});
    }
  }

  // releases: every beat with a symbol, and the headline's last beat
  int64_t last_stamp = -1;
  if (n >= header.headline_end) {
    last_stamp = frame.cycle[header.headline_end - 1];
  } else if (frame.complete) {
    last_stamp = frame.last_cycle;
    story.info.trunc = true;
  }
  if (last_stamp >= 0 && !by_stamp.count(last_stamp)) by_stamp[last_stamp] = KeywordSet();
  for (auto& item : by_stamp) {
    Release release;
    release.stamp = item.first;
    release.released = item.second;
    release.last = item.first == last_stamp;
    int hits = static_cast<int>(item.second.count());
    story.info.hits += hits;
    story.info.max_release_hits = std::max(story.info.max_release_hits, hits);
    story.releases.push_back(release);
  }
}

int Model::create_story(int lane, const Header& header, int64_t decided, bool provisional) {
  const Frame& frame = frames_[header.frame];
  Story story;
  story.info.serial = static_cast<int>(stories_.size());
  story.info.number = story_number_++;
  story_seen_[decided + kStorySeenAt] = story.info.number;  // lane B's wins within a cycle
  story.info.lane = lane;
  story.info.feed = header.feed;
  story.info.category = header.category;
  story.info.seq = header.seq;
  story.info.story_id = header.story_id;
  story.info.header_stamp = decided - 2;
  story.info.version = version_at(decided);
  story.info.last_stamp = frame.complete ? frame.last_cycle : -1;
  story.info.fcs_bad = frame.fcs_bad;
  story.provisional = provisional;
  story.info.provisional = provisional;
  story.tod_frame = in_.tod(frame.first_cycle);
  scan_story(story, frame, header);
  count(kCntStories);
  int serial = story.info.serial;
  for (size_t r = 0; r < story.releases.size(); r++) {
    releases_[story.releases[r].stamp + kReleaseAt].push_back({serial, static_cast<int>(r)});
  }
  if (frame.complete) {
    verdicts_[frame.last_cycle + kVerdictAt].push_back(serial);
    if (story.info.trunc) {
      count(kCntTrunc);
      Event event;
      event.kind = kEvTrunc;
      event.lane = static_cast<uint8_t>(lane);
      event.feed = header.feed;
      event.story = story.info.number;
      event.seq = header.seq;
      event.story_id = header.story_id;
      event.tod_frame = story.tod_frame;
      event.cycle = frame.last_cycle;
      event.specified = specified_fields(kEvTrunc);
      log(event);
    }
  }
  stories_.push_back(story);
  return serial;
}

// ARBITRATION

bool Model::header_of_feed(int64_t cycle, int feed) const {
  auto it = headers_.find(cycle);
  if (it == headers_.end()) return false;
  for (const auto& item : it->second) {
    if (item.second.feed == feed) return true;
  }
  return false;
}

void Model::cover_closed(FeedWindow& w) {
  for (Provisional& p : w.prov) {
    if (p.state != kProvClosed || p.seq > w.base + 63) continue;
    if (p.seq >= w.base) w.entries[p.seq] = kClosed;
    p.state = kFree;
  }
}

void Model::advance(FeedWindow& w, uint8_t feed, uint64_t seq, int line, int story, int64_t cycle) {
  if (seq > w.expected) {
    Event event;
    event.kind = kEvGap;
    event.lane = static_cast<uint8_t>(line);
    event.feed = feed;
    event.story = stories_[story].info.number;
    event.seq = w.expected;
    event.story_id = seq - w.expected;
    event.cycle = cycle;
    log(event);
    count(kCntGap);
  }
  w.expected = seq + 1;
  if (w.expected - w.base > 48) w.base = w.expected - 48;
  while (!w.entries.empty() && w.entries.begin()->first < w.base) w.entries.erase(w.entries.begin());
}

// Headers decided in one cycle are judged on the state at its start
void Model::decide_headers(int64_t c) {
  auto it = headers_.find(c);
  if (it == headers_.end()) return;
  std::vector<std::pair<int, Header>> list = it->second;
  std::stable_sort(list.begin(), list.end(), [](const auto& a, const auto& b) { return a.first < b.first; });
  enum Outcome { kDuplicate, kStale, kFirst, kWindow, kProvisionalWin };
  std::vector<int> outcome(list.size());
  for (size_t i = 0; i < list.size(); i++) {
    int lane = list[i].first;
    const Header& h = list[i].second;
    FeedWindow& w = feeds_[h.feed];
    bool lane_a_same_feed = lane == 1 && i > 0 && list[0].first == 0 && list[0].second.feed == h.feed;
    int result;
    if (lane_a_same_feed && list[0].second.seq == h.seq && outcome[0] != kDuplicate && outcome[0] != kStale) {
      result = kDuplicate;
    } else if (!w.synced && !lane_a_same_feed) {
      result = kFirst;
    } else if (!w.synced) {
      result = kProvisionalWin;
    } else if (w.first_cycle == c - 1 && h.seq == w.first_seq) {
      result = kDuplicate;
    } else if (w.first_cycle == c - 1) {
      result = kProvisionalWin;
    } else {
      bool held = false;
      for (const Provisional& p : w.prov) held |= p.state != kFree && p.seq == h.seq;
      if (held) {
        result = kDuplicate;
      } else if (h.seq >= w.base && h.seq <= w.base + 63) {
        auto e = w.entries.find(h.seq);
        result = e == w.entries.end() || e->second == kMissing ? kWindow : kDuplicate;
      } else if (h.seq > w.base + 63) {
        result = kProvisionalWin;
      } else {
        result = kStale;
      }
    }
    if (result == kProvisionalWin) {
      int state = w.prov[lane].state;
      if (state == kProvInProgress || state == kProvGood) result = kStale;
    }
    outcome[i] = result;
  }

  // effects, lane A first; two window wins of one feed advance in ascending order
  std::vector<std::pair<uint64_t, size_t>> advances;
  std::vector<int> serials(list.size(), -1);
  for (size_t i = 0; i < list.size(); i++) {
    int lane = list[i].first;
    const Header& h = list[i].second;
    FeedWindow& w = feeds_[h.feed];
    switch (outcome[i]) {
      case kDuplicate:
        count(kCntDuplicate);
        break;
      case kStale:
        count(kCntStale);
        break;
      case kFirst:
        serials[i] = create_story(lane, h, c, false);
        w.synced = true;
        w.base = h.seq;
        w.expected = h.seq + 1;
        w.entries.clear();
        w.entries[h.seq] = kInProgress;
        w.first_cycle = c;
        w.first_seq = h.seq;
        break;
      case kWindow:
        serials[i] = create_story(lane, h, c, false);
        w.entries[h.seq] = kInProgress;
        if (h.seq >= w.expected) advances.push_back({h.seq, i});
        break;
      case kProvisionalWin:
        serials[i] = create_story(lane, h, c, true);
        w.prov[lane].state = kProvInProgress;
        w.prov[lane].seq = h.seq;
        w.prov[lane].story = serials[i];
        break;
    }
  }
  std::sort(advances.begin(), advances.end());
  for (auto& item : advances) {
    const Header& h = list[item.second].second;
    FeedWindow& w = feeds_[h.feed];
    if (item.first >= w.expected) advance(w, h.feed, item.first, list[item.second].first, serials[item.second], c);
    cover_closed(w);
  }
}

void Model::place(int64_t c) {
  if (placement_at_ == c) {
    FeedWindow& w = feeds_[placement_feed_];
    Provisional& p = w.prov[placement_line_];
    placement_at_ = -1;
    if (p.state != kProvGood) {
      error("placed entry is not good");
      return;
    }
    uint64_t seq = p.seq;
    int story = p.story;
    p.state = kFree;
    if (seq < w.base) return;
    if (seq >= w.expected) advance(w, static_cast<uint8_t>(placement_feed_), seq, placement_line_, story, c);
    if (seq >= w.base) w.entries[seq] = kReceived;
    cover_closed(w);
    return;
  }
  for (int f = 0; f < 4; f++) {
    for (int l = 0; l < 2; l++) {
      if (feeds_[f].prov[l].state != kProvGood) continue;
      if (!header_of_feed(c, f) && !header_of_feed(c + 1, f)) {
        placement_at_ = c + 1;
        placement_feed_ = f;
        placement_line_ = l;
      }
      return;
    }
  }
}

void Model::good_verdict(int serial) {
  Story& story = stories_[serial];
  FeedWindow& w = feeds_[story.info.feed];
  uint64_t s = story.info.seq;
  if (story.provisional) {
    Provisional& p = w.prov[story.info.lane];
    if (p.story == serial && p.state == kProvInProgress) p.state = kProvGood;
  } else if (s >= w.base && s <= w.base + 63) {
    w.entries[s] = kReceived;
  }
}

void Model::bad_answer(int serial, bool close, int64_t c) {
  Story& story = stories_[serial];
  FeedWindow& w = feeds_[story.info.feed];
  uint64_t s = story.info.seq;
  if (story.provisional) {
    Provisional& p = w.prov[story.info.lane];
    if (p.story != serial || p.state != kProvInProgress) return;
    if (close) {
      p.state = kProvClosed;
      cover_closed(w);
    } else {
      p.state = kFree;
    }
    return;
  }
  bool inside = s >= w.base && s <= w.base + 63;
  if (close) {
    if (inside) w.entries[s] = kClosed;
    return;
  }
  if (inside) w.entries.erase(s);
  count(kCntRevert);
  Event event;
  event.kind = kEvRevert;
  event.lane = static_cast<uint8_t>(story.info.lane);
  event.feed = story.info.feed;
  event.story = story.info.number;
  event.seq = s;
  event.story_id = 1;
  event.cycle = c;
  log(event);
}

// VERSIONS

// Commits are applied in issue order, one at a time
int Model::version_at(int64_t decided) const {
  int version = 0;
  for (size_t k = 0; k < in_.changes.size(); k++) {
    const ConfigChange& change = in_.changes[k];
    if (change.applied >= 0 && decided >= change.applied) version = static_cast<int>(k) + 1;
  }
  return version;
}

const Settings* Model::settings_at(int64_t cycle) const {
  const Settings* settings = cycle >= in_.config_applied ? &cfg_.settings : &zero_settings_;
  for (const ConfigChange& change : in_.changes) {
    if (change.settings && change.applied >= 0 && cycle >= change.applied) settings = &change.config.settings;
  }
  return settings;
}

// RULES

void Model::evaluate(int serial, int release_index, int64_t cycle) {
  Story& story = stories_[serial];
  const Release& release = story.releases[release_index];
  int64_t fire_cycle = cycle + (kFireAt - kReleaseAt);
  story.seen |= release.released;
  const KeywordSet& seen = story.seen;
  std::vector<int> fired;
  const Config& config = story_cfg(serial);
  if (rules_enabled_) {
    for (int j = 0; j < kRules; j++) {
      const Rule& rule = config.rules[j];
      if (!rule.enable) continue;
      if (!((rule.category_mask >> story.info.category) & 1)) continue;
      if (!rule.rearm && !armed_[j]) continue;
      if (story.fired.count(j)) continue;
      bool excluded = false;
      for (const KeywordRef& ref : rule.excluded) excluded |= ref.valid && seen.test(ref.id);
      if (excluded) continue;
      bool any_required = false;
      bool all_seen = true;
      bool any_released = false;
      for (const KeywordRef& ref : rule.required) {
        if (!ref.valid) continue;
        any_required = true;
        all_seen &= seen.test(ref.id);
        any_released |= release.released.test(ref.id);
      }
      bool fires = rule.at_end ? (release.last && !story.info.trunc && all_seen)
                               : (any_required && all_seen && any_released);
      if (fires) fired.push_back(j);
    }
  }
  for (int j : fired) {
    story.fired.insert(j);
    if (config.rules[j].rearm) continue;
    armed_[j] = false;
  }
  if (!fired.empty()) {
    count(kCntFires);
    arrivals_[fire_cycle].push_back({story.info.lane, serial, release.stamp, fired});
  }
}

// ORDER UNIT

Event Model::order_event(int kind, const Order& order, int64_t cycle) const {
  const Story& story = stories_[order.info.story];
  Event event;
  event.kind = static_cast<uint8_t>(kind);
  event.lane = static_cast<uint8_t>(story.info.lane);
  event.feed = story.info.feed;
  event.story = story.info.number;
  event.rule = static_cast<uint8_t>(order.info.rule);
  event.tmpl = static_cast<uint8_t>(order.info.tmpl);
  // cycle minus due cycle modulo 2^16, zero when that is 2^15 or more
  int64_t delay = (cycle - order.info.due) & 0xFFFF;
  event.delay = static_cast<uint16_t>(delay >= 0x8000 ? 0 : delay);
  event.cycle = cycle;
  event.seq = story.info.seq;
  event.story_id = story.info.story_id;
  event.tod_frame = story.tod_frame;
  event.tod_trigger = in_.tod(order.info.trigger);
  if (kind == kEvOrder || kind == kEvOrderLate) event.tod_fire = in_.tod(cycle);
  return event;
}

void Model::rearm_later(const Order& order, int64_t cycle) {
  if (!story_cfg(order.info.story).rules[order.info.rule].rearm) arm_sets_[cycle + 3].push_back(order.info.rule);
}

void Model::build_bytes(Order& order) {
  const Story& story = stories_[order.info.story];
  const Template& tmpl = story_cfg(order.info.story).templates[order.info.tmpl];
  int length = std::max(1, std::min<int>(tmpl.desc.length, kTemplateBytes));
  std::vector<uint8_t> bytes(tmpl.data.begin(), tmpl.data.begin() + length);
  auto patch = [&](bool enable, int offset, uint64_t value) {
    if (!enable) return;
    for (int i = 0; i < 8; i++) {
      if (offset + i < length) bytes[offset + i] = static_cast<uint8_t>(value >> (56 - 8 * i));
    }
  };
  // the client order ID is written over the story ID, which is written over the trigger time
  patch(tmpl.desc.trigger_en, tmpl.desc.trigger_offset, in_.tod(order.info.trigger));
  patch(tmpl.desc.story_id_en, tmpl.desc.story_id_offset, story.info.story_id);
  patch(tmpl.desc.order_id_en, tmpl.desc.order_id_offset, order.order_id);
  order.info.bytes = bytes;
  order.beats = (length + 7) / 8;
}

OrdBeat Model::beat_of(const Order& order, int index) const {
  OrdBeat beat;
  beat.valid = true;
  int length = static_cast<int>(order.info.bytes.size());
  for (int i = 0; i < 8; i++) {
    int at = 8 * index + i;
    if (at < length) {
      beat.data |= uint64_t(order.info.bytes[at]) << (8 * i);
      beat.keep |= static_cast<uint8_t>(1u << i);
    }
  }
  beat.last = index == order.beats - 1;
  return beat;
}

void Model::new_order(Order& o, const FireRecord& record, size_t k, bool first) {
  o.info.serial = static_cast<int>(orders_.size());
  o.info.story = record.story;
  o.info.lane = record.lane;
  o.info.rule = record.rules[k];
  o.info.tmpl = story_cfg(record.story).rules[record.rules[k]].template_index;
  o.info.first = first;
  o.info.trigger = record.trigger;
  o.info.due = record.trigger + kN;
  o.info.story_id = stories_[record.story].info.story_id;
}

void Model::drop(Order& o, int kind, int64_t cycle) {
  o.waiting = false;
  o.replay = false;
  static const std::map<int, std::pair<const char*, int>> fates = {
      {kEvRetracted, {"retracted", kCntRetracted}}, {kEvQueueFull, {"queue_full", kCntQueueFull}},
      {kEvKilled, {"killed", kCntKilled}},          {kEvCapStory, {"cap_story", kCntCapStory}},
      {kEvCapSecond, {"cap_second", kCntCapSecond}}};
  o.info.fate = fates.at(kind).first;
  count(fates.at(kind).second);
  log(order_event(kind, o, cycle));
}

bool Model::stale(int story) const {
  return ((newest_story_ - stories_[story].info.number) & 0xFF) >= kStaleStories;
}

// The order issues no more beats and its latest issued beat ends it. A beat already cut keeps
// its cut and its record.
void Model::end_send(int order, int kind) {
  Order& o = orders_[order];
  for (auto it = buffer_.rbegin(); it != buffer_.rend(); ++it) {
    if (it->order != order) continue;
    if (it->end != kEndNone && it->end != kEndNatural) return;
    it->end = kind;
    it->beat.last = true;
    it->beat.user = true;
    if (kind == kEndCutFirst) it->beat.keep = 0xFF;
    break;
  }
  if (current_ == order) current_ = -1;
  o.issuing = false;
}

void Model::issue(int order, int64_t c) {
  Order& o = orders_[order];
  IssuedBeat b;
  b.order = order;
  b.index = o.issued;
  b.slot = c + 2;
  b.first = o.issued == 0;
  b.beat = beat_of(o, o.issued);
  o.issued++;
  if (b.beat.last) {
    b.end = kEndNatural;
    o.issuing = false;
    current_ = -1;
  } else {
    o.issuing = true;
    current_ = order;
  }
  buffer_.push_back(b);
}

// First orders at arrival; the other orders go to the lane's expander one cycle later
void Model::fire_records(int64_t c) {
  auto it = arrivals_.find(c);
  if (it == arrivals_.end()) return;
  int first_waiting = static_cast<int>(first_queue_.size());
  for (const FireRecord& record : it->second) {
    Story& story = stories_[record.story];
    bool first_record = !story.had_record;
    story.had_record = true;
    Expansion x;
    x.record = record;
    if (story.verdict == 2) {
      x.retract = true;
      x.retract_cycle = c;
      for (int rule : record.rules) {
        if (!story_cfg(record.story).rules[rule].rearm) arm_sets_[c + 3].push_back(rule);
      }
      expander_arrivals_[record.lane][c + 1].push_back(x);
      continue;
    }
    if (first_record) {
      Order o;
      new_order(o, record, 0, true);
      story.orders.push_back(o.info.serial);
      orders_.push_back(o);
      Order& created = orders_.back();
      if (stale(record.story) || first_waiting >= 8) {
        drop(created, kEvQueueFull, c);
      } else {
        created.waiting = true;
        created.info.created = true;
        created.created_cycle = c;
        first_queue_.push_back(created.info.serial);
        first_waiting++;
      }
      x.next = 1;
    }
    if (x.next < record.rules.size()) expander_arrivals_[record.lane][c + 1].push_back(x);
  }
}

void Model::expanders(int64_t c) {
  int further_waiting = static_cast<int>(further_queue_.size());
  for (int lane = 0; lane < 2; lane++) {
    std::deque<Expansion>& queue = expander_[lane];
    std::vector<Expansion> arriving;
    auto a = expander_arrivals_[lane].find(c);
    if (a != expander_arrivals_[lane].end()) {
      arriving = a->second;
      expander_arrivals_[lane].erase(a);
    }
    size_t take_arriving = arriving.size();
    if (queue.empty() && !arriving.empty()) {
      queue.push_back(arriving[0]);
      take_arriving = 0;
    }
    for (size_t k = 0; k < arriving.size(); k++) {
      if (k == take_arriving) continue;
      if (queue.size() - 1 < 4) {
        queue.push_back(arriving[k]);
        continue;
      }
      Order o;
      new_order(o, arriving[k].record, arriving[k].next, false);
      stories_[o.info.story].orders.push_back(o.info.serial);
      orders_.push_back(o);
      drop(orders_.back(), kEvQueueFull, c);
    }
    if (queue.empty()) continue;

    Expansion& x = queue.front();
    Story& story = stories_[x.record.story];
    Order o;
    new_order(o, x.record, x.next, false);
    story.orders.push_back(o.info.serial);
    orders_.push_back(o);
    Order& created = orders_.back();
    bool whole = false;
    if (stale(x.record.story)) {
      drop(created, kEvQueueFull, c);
      whole = true;
    } else if (x.retract) {
      drop(created, kEvRetracted, x.retract_cycle);  // its re-arm was set at the verdict or arrival
    } else if (further_waiting >= kFurtherLimit) {
      drop(created, kEvQueueFull, c);
    } else {
      created.waiting = true;
      created.info.created = true;
      created.created_cycle = c;
      further_queue_.push_back(created.info.serial);
      further_waiting++;
    }
    if (whole || ++x.next >= x.record.rules.size()) queue.pop_front();
  }
}

void Model::pick(int64_t c) {
  int64_t slot = c + 2;
  bool room = buffer_.size() < 4;
  bool free = current_ < 0;
  bool cuttable = current_ >= 0 && !orders_[current_].info.first && orders_[current_].info.starts == 1;
  int chosen = -1;
  bool from_first = false;
  bool from_further = false;
  if (room && (free || cuttable)) {
    for (int index : first_queue_) {
      const Order& o = orders_[index];
      if (o.info.due > slot) continue;
      if (chosen < 0 || o.info.due < orders_[chosen].info.due ||
          (o.info.due == orders_[chosen].info.due && o.info.lane < orders_[chosen].info.lane)) {
        chosen = index;
      }
    }
    from_first = chosen >= 0;
  }
  if (chosen < 0 && room && free) {
    bool blocked = false;
    for (int index : first_queue_) blocked |= orders_[index].info.due == slot + 1;
    if (!blocked && replay_ >= 0) {
      chosen = replay_;
    } else if (!blocked) {
      for (int index : further_queue_) {
        const Order& o = orders_[index];
        if (o.info.due <= slot && o.created_cycle <= c) {
          chosen = index;
          from_further = true;
          break;
        }
      }
    }
  }

  if (chosen >= 0) {
    Order& o = orders_[chosen];
    Story& story = stories_[o.info.story];
    bool replay = chosen == replay_;
    if (from_first) first_queue_.erase(std::find(first_queue_.begin(), first_queue_.end(), chosen));
    if (from_further) further_queue_.erase(std::find(further_queue_.begin(), further_queue_.end(), chosen));
    if (replay) replay_ = -1;
    uint64_t second = in_.tod(slot - 3) >> 32;
    const Settings& settings = *settings_at(c);
    bool is_stale = stale(o.info.story);
    int dropped = -1;
    if (!is_stale && story.verdict == 2) {
      dropped = kEvRetracted;
    } else if (is_stale) {
      dropped = kEvQueueFull;
    } else if (in_.kill_cycle >= 0 && slot >= in_.kill_cycle + 4) {
      dropped = kEvKilled;
    } else if (!replay && story.started >= settings.story_cap) {
      dropped = kEvCapStory;
    } else if (!replay && second_count_[second] >= settings.second_cap) {
      dropped = kEvCapSecond;
    }
    if (dropped >= 0) {
      drop(o, dropped, slot);
      if (current_ >= 0 && room) issue(current_, c);  // the order being sent goes on
    } else {
      if (from_first && current_ >= 0) {
        int cut = current_;
        end_send(cut, kEndCutFirst);
        orders_[cut].replay = true;
        replay_ = cut;
      }
      if (!replay) {
        o.order_id = next_order_id_++;
        build_bytes(o);
        story.started++;
        second_count_[second]++;
      }
      o.waiting = false;
      o.replay = false;
      o.started = true;
      o.info.starts++;
      o.issued = 0;
      count(kCntOrders);
      issue(chosen, c);
    }
  } else if (current_ >= 0 && room) {
    issue(current_, c);
  }

  // stale heads leave in cycles without a pick from their part
  if (!from_first && !first_queue_.empty() && stale(orders_[first_queue_.front()].info.story)) {
    drop(orders_[first_queue_.front()], kEvQueueFull, c);
    first_queue_.erase(first_queue_.begin());
  }
  if (!from_further && !further_queue_.empty() && stale(orders_[further_queue_.front()].info.story)) {
    drop(orders_[further_queue_.front()], kEvQueueFull, c);
    further_queue_.erase(further_queue_.begin());
  }
}

// Returns, per story of the verdict list, whether a bad FCS closes its sequence
std::vector<bool> Model::order_step(int64_t c, const std::vector<int>& verdict_stories) {
  // port
  OrdBeat pres;
  IssuedBeat* head = buffer_.empty() || buffer_.front().slot > c ? nullptr : &buffer_.front();
  if (head) {
    head->presented = true;
    pres = head->beat;
    if (head->order >= 0 && head->end == kEndNatural) orders_[head->order].complete_cycle = c;
  }

  // newest story number
  while (!story_seen_.empty() && story_seen_.begin()->first <= c) {
    newest_story_ = story_seen_.begin()->second;
    story_seen_.erase(story_seen_.begin());
  }

  // verdicts
  std::vector<bool> decisions;
  for (int serial : verdict_stories) {
    Story& story = stories_[serial];
    if (!story.info.fcs_bad) {
      story.verdict = 1;
      decisions.push_back(false);
      continue;
    }
    story.verdict = 2;
    bool any_complete = false;
    int logged = 0;
    for (int index : story.orders) {
      Order& o = orders_[index];
      if (o.complete_cycle >= 0 && o.complete_cycle <= c) {
        any_complete = true;
        count(kCntUnretractable);
        // fields of 8 complete orders per lane are kept, the records of more are dropped
        if (logged++ < 8) {
          log(order_event(kEvUnretractable, o, c));
        } else {
          count(kCntEventsDropped);
        }
      }
    }
    decisions.push_back(any_complete);
    for (int index : story.orders) {
      Order& o = orders_[index];
      if (stale(serial)) break;
      bool sending = o.issuing;
      bool complete = o.complete_cycle >= 0 && o.complete_cycle <= c;
      bool unsent_end = false;
      for (const IssuedBeat& b : buffer_) unsent_end |= b.order == index && b.end == kEndNatural && !complete;
      if (sending || unsent_end) {
        end_send(index, kEndCutRetract);
        rearm_later(o, c);
      } else if (o.waiting || o.replay) {
        rearm_later(o, c);  // dropped when picked
      }
    }
    for (auto& queue : expander_) {
      for (Expansion& x : queue) {
        if (x.record.story != serial || x.retract) continue;
        x.retract = true;
        x.retract_cycle = c;
        for (size_t k = x.next; k < x.record.rules.size(); k++) {
          if (!story_cfg(x.record.story).rules[x.record.rules[k]].rearm) arm_sets_[c + 3].push_back(x.record.rules[k]);
        }
      }
    }
    for (auto& lane : expander_arrivals_) {
      for (auto& item : lane) {
        for (Expansion& x : item.second) {
          if (x.record.story != serial || x.retract) continue;
          x.retract = true;
          x.retract_cycle = c;
          for (size_t k = x.next; k < x.record.rules.size(); k++) {
            if (!story_cfg(x.record.story).rules[x.record.rules[k]].rearm) arm_sets_[c + 3].push_back(x.record.rules[k]);
          }
        }
      }
    }
  }

  // kill: the orders whose own last beat has not been presented by k+3 stop
  if (in_.kill_cycle >= 0 && c >= in_.kill_cycle + 3 && !kill_applied_) {
    kill_applied_ = true;
    std::set<int> stopping;
    for (const IssuedBeat& b : buffer_) {
      if (b.order >= 0 && !(b.end == kEndNatural && b.presented)) stopping.insert(b.order);
    }
    if (current_ >= 0) stopping.insert(current_);
    for (int index : stopping) end_send(index, kEndCutKill);
  }

  // the replay is dropped when it becomes stale
  if (replay_ >= 0 && stale(orders_[replay_].info.story)) {
    drop(orders_[replay_], kEvQueueFull, c);
    replay_ = -1;
  }

  fire_records(c);
  expanders(c);
  pick(c);

  // acceptance
  bool accepted = head && in_.ord_ready(c);
  if (accepted) {
    IssuedBeat b = buffer_.front();
    buffer_.pop_front();
    if (b.order >= 0) {
      Order& o = orders_[b.order];
      if (b.first) {
        bool replay = o.info.starts > 1;
        int64_t delay = c - o.info.due;
        if (!replay) {
          o.info.start_accept = c;
          o.info.delay = delay;
          if (delay > 0) count(kCntOrdersLate);
        }
        log(order_event(replay || delay > 0 ? kEvOrderLate : kEvOrder, o, c));
      }
      if (b.end == kEndNatural) {
        o.info.fate = "sent";
      } else if (b.end == kEndCutFirst) {
        o.info.fate = "replay";
        count(kCntCut);
        log(order_event(kEvCut, o, c));
      } else if (b.end == kEndCutKill) {
        o.info.fate = "killed";
        count(kCntKilled);
        log(order_event(kEvKilled, o, c));
      } else if (b.end == kEndCutRetract) {
        o.info.fate = "retracted";
        count(kCntRetracted);
        log(order_event(kEvRetracted, o, c));
      }
    }
  }
  if (c < static_cast<int64_t>(out_.stream.size())) out_.stream[c] = pres;
  return decisions;
}

// MAIN LOOP

ModelOutput Model::run() {
  configs_.push_back(&cfg_);
  images_.push_back(&in_.image);
  for (const ConfigChange& change : in_.changes) {
    configs_.push_back(&change.config);
    images_.push_back(&change.image);
  }
  tries_.resize(configs_.size());
  for (size_t k = 0; k < configs_.size(); k++) tries_[k].build(configs_[k]->keywords);
  arm_applied_.assign(in_.arm_writes.size(), false);
  next_order_id_ = cfg_.settings.order_id_base;
  active_order_id_base_ = next_order_id_;
  for (int j = 0; j < kRules; j++) armed_[j] = (cfg_.arm[j / 64] >> (j % 64)) & 1;
  out_.stream.assign(std::max<int64_t>(in_.end_cycle, 0), OrdBeat());

  // line-reset beat, presented from the second cycle out of reset
  IssuedBeat reset_beat;
  reset_beat.slot = 1;
  reset_beat.end = kEndNatural;
  reset_beat.beat.valid = true;
  reset_beat.beat.keep = 0xFF;
  reset_beat.beat.last = true;
  reset_beat.beat.user = true;
  buffer_.push_back(reset_beat);
  assemble_frames();
  for (size_t i = 0; i < frames_.size(); i++) parse_frame(static_cast<int>(i));

  for (int64_t c = 0; c < in_.end_cycle; c++) {
    // the enable is seen by fires after its apply cycle, as a set of an armed flag is
    rules_enabled_ = c + (kRuleOutAt - kReleaseAt) > in_.config_applied;

    // a settings commit restarts the client order ID when ORDER_ID changes
    for (const ConfigChange& change : in_.changes) {
      if (!change.settings || change.applied != c) continue;
      if (change.config.settings.order_id_base != active_order_id_base_) {
        active_order_id_base_ = change.config.settings.order_id_base;
        next_order_id_ = active_order_id_base_;
      }
    }

    // order unit, with the verdicts that reach it in this cycle; its answers reach the arbiter
    // two cycles later
    std::vector<int> verdict_stories;
    auto v = verdicts_.find(c);
    if (v != verdicts_.end()) verdict_stories = v->second;
    std::sort(verdict_stories.begin(), verdict_stories.end(),
              [&](int a, int b) { return stories_[a].info.lane < stories_[b].info.lane; });
    std::vector<bool> close = order_step(c, verdict_stories);
    for (size_t i = 0; i < verdict_stories.size(); i++) {
      if (stories_[verdict_stories[i]].info.fcs_bad) answers_[c + 2].push_back({verdict_stories[i], close[i]});
    }

    // arbiter: placement, headers on the state at the start of the cycle, then verdicts
    place(c);
    decide_headers(c);
    for (int serial : verdict_stories) {
      if (!stories_[serial].info.fcs_bad) good_verdict(serial);
    }
    auto a = answers_.find(c);
    if (a != answers_.end()) {
      for (auto& item : a->second) bad_answer(item.first, item.second, c);
    }

    // releases of both lanes, lane A first
    auto sets = arm_sets_.find(c + (kRuleOutAt - kReleaseAt));
    if (sets != arm_sets_.end()) {
      for (int j : sets->second) armed_[j] = true;
    }
    for (size_t k = 0; k < in_.arm_writes.size(); k++) {
      const ArmWrite& write = in_.arm_writes[k];
      if (arm_applied_[k] || write.applied < 0 || c + (kRuleOutAt - kReleaseAt) <= write.applied) continue;
      arm_applied_[k] = true;
      for (int j = 0; j < kRules; j++) armed_[j] = armed_[j] || ((write.words[j / 64] >> (j % 64)) & 1);
    }
    auto r = releases_.find(c);
    if (r != releases_.end()) {
      std::vector<std::pair<int, int>> list = r->second;
      std::stable_sort(list.begin(), list.end(), [&](const auto& x, const auto& y) {
        return stories_[x.first].info.lane < stories_[y.first].info.lane;
      });
      int cycle_hits = 0;
      for (auto& item : list) {
        int hits = static_cast<int>(stories_[item.first].releases[item.second].released.count());
        out_.max_hits_per_beat = std::max(out_.max_hits_per_beat, hits);
        cycle_hits += hits;
        evaluate(item.first, item.second, c);
      }
      out_.max_hits_per_cycle = std::max(out_.max_hits_per_cycle, cycle_hits);
    }
  }

  for (const Story& story : stories_) out_.stories.push_back(story.info);
  for (const Order& order : orders_) out_.orders.push_back(order.info);
  return out_;
}

}  // namespace

ModelOutput run_model(const ModelInput& input) {
  Model model(input);
  return model.run();
}

}  // namespace wtm
