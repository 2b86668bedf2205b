#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "wt_automaton.h"

namespace wtm {

constexpr int kN = 80;
constexpr int kReleaseAt = 73;
constexpr int kRuleOutAt = 76;  // fire record at the order unit's port
constexpr int kFireAt = 77;     // fire taken from the order unit's port register
constexpr int kVerdictAt = 3;
constexpr int kRules = 256;
constexpr int kTemplates = 256;
constexpr int kTemplateBytes = 128;
constexpr int kFilters = 16;
constexpr int kQueue = 32;
constexpr int kFurtherLimit = 24;
constexpr int kExpiry = 1024;

// TABLES AND SETTINGS

struct KeywordRef {
  bool valid = false;
  uint8_t id = 0;
};

struct Rule {
  bool enable = false;
  bool at_end = false;
  bool rearm = false;
  KeywordRef required[4];
  KeywordRef excluded[2];
  uint64_t category_mask = 0;
  uint8_t template_index = 0;
};

struct TemplateDesc {
  uint8_t length = 0;
  bool order_id_en = false;
  uint8_t order_id_offset = 0;
  bool story_id_en = false;
  uint8_t story_id_offset = 0;
  bool trigger_en = false;
  uint8_t trigger_offset = 0;
};

struct Template {
  TemplateDesc desc;
  std::array<uint8_t, kTemplateBytes> data{};
};

struct Filter {
  bool valid = false;
  uint8_t lines = 0;
  uint8_t feed = 0;
  uint16_t udp_port = 0;
  uint32_t group = 0;
};

struct Settings {
  std::array<Filter, kFilters> filter{};
  uint8_t story_cap = 0;
  uint16_t second_cap = 0;
  uint64_t order_id_base = 0;
};

// Map actions
enum MapAction : uint8_t { kEmit = 0, kDrop = 1, kBlank = 2, kCont = 3 };

uint8_t default_map_entry(uint8_t code);

struct Config {
  std::array<std::array<uint8_t, 256>, 4> map;  // wt_map_entry_t per feed and byte
  std::vector<Symbols> keywords;                 // by keyword id, empty when unused
  std::array<Rule, kRules> rules{};
  std::array<Template, kTemplates> templates{};
  Settings settings;
  std::array<uint64_t, 4> arm{};                  // ARM words written before traffic
  Config();
};

// Register and record encodings
uint64_t encode_filter(const Filter& filter);
uint64_t encode_caps(uint8_t story_cap, uint16_t second_cap);
std::array<uint64_t, 3> encode_rule(const Rule& rule);
uint32_t encode_tdesc(const TemplateDesc& desc);
// Table-write records of a whole configuration over zeroed shadow copies (maps only where
// they differ from the default map, which both copies hold after a line reset)
std::vector<TableRecord> config_records(const Config& config, const Image& image);

// Folds a byte string with one feed's map into symbols with the index of the byte that
// completes each symbol
struct Folded {
  Symbols symbols;
  std::vector<int> last_byte;
};
Folded fold(const std::array<uint8_t, 256>& map, const std::vector<uint8_t>& bytes);

// MODEL INPUT

struct RxBeat {
  int64_t cycle;  // line cycle of the epoch in which the beat was accepted
  uint64_t data;
  uint8_t keep;
  bool last;
  bool user;
};

// A commit of other tables within the epoch. Headers decided in cycle applied or later use it.
struct ConfigChange {
  int64_t from = 0;         // issued, as the harness measures it
  int64_t to = 0;           // counted by COMMIT_COUNT
  int64_t applied = -1;     // apply cycle, -1 when never applied
  Config config;            // tables of the active copies after it
  Image image;              // image built from config.keywords
  bool settings = false;    // config.settings become active
};

// An ARM register write. The armed flags hold its set from cycle applied, so fires from the
// next cycle on see it, as they see a clear.
struct ArmWrite {
  int64_t from = 0;         // issued
  int64_t to = 0;           // seen applied by the harness
  std::array<uint64_t, 4> words{};
  int64_t applied = -1;     // -1 when never applied
};

struct ModelInput {
  Config config;
  Image image;                                  // image built from config.keywords
  std::array<std::vector<RxBeat>, 2> rx;        // accepted beats of both lines
  std::function<bool(int64_t)> ord_ready;       // ord_tready per line cycle
  std::function<uint64_t(int64_t)> tod;         // ToD of a line cycle
  int64_t kill_cycle = -1;                      // k of the kill pin, -1 when never
  int64_t end_cycle = 0;                        // cycles 0 to end_cycle - 1 are produced
  // The configuration's commit is issued in config_from and applied in config_applied, which
  // lies past end_cycle when it never is, and its ARM writes are read back by config_to. Frames
  // filtered before it see zero settings.
  int64_t config_from = 0;
  int64_t config_to = 0;
  int64_t config_applied = 0;
  std::vector<ConfigChange> changes;            // later commits, in issue order
  std::vector<ArmWrite> arm_writes;
};

// MODEL OUTPUT

struct OrdBeat {
  bool valid = false;
  uint64_t data = 0;
  uint8_t keep = 0;
  bool last = false;
  bool user = false;
  bool operator==(const OrdBeat& other) const {
    return valid == other.valid &&
           (!valid || (data == other.data && keep == other.keep && last == other.last &&
                       user == other.user));
  }
};

enum EventKind : uint8_t {
  kEvOrder = 0,
  kEvOrderLate = 1,
  kEvCut = 2,
  kEvCapStory = 3,
  kEvCapSecond = 4,
  kEvKilled = 5,
  kEvQueueFull = 6,
  kEvRetracted = 7,
  kEvUnretractable = 8,
  kEvGap = 9,
  kEvRevert = 10,
  kEvTrunc = 11,
  kEvLateHit = 12,
  kEvNoContext = 13,
  kEvLineReset = 14,
};

const char* event_name(int kind);

// Field bits of an event, for the fields a kind is specified to carry
enum EventField : uint32_t {
  kFLane = 1u << 0,
  kFFeed = 1u << 1,
  kFStory = 1u << 2,
  kFRule = 1u << 3,
  kFTmpl = 1u << 4,
  kFDelay = 1u << 5,
  kFCycle = 1u << 6,
  kFSeq = 1u << 7,
  kFStoryId = 1u << 8,
  kFTodFrame = 1u << 9,
  kFTodTrigger = 1u << 10,
  kFTodFire = 1u << 11,
  kFAll = 0xFFF,
};

struct Event {
  uint8_t kind = 0;
  uint8_t lane = 0;
  uint8_t feed = 0;
  uint8_t story = 0;
  uint8_t rule = 0;
  uint8_t tmpl = 0;
  uint16_t delay = 0;
  int64_t cycle = 0;  // unwrapped line cycle
  uint64_t seq = 0;
  uint64_t story_id = 0;
  uint64_t tod_frame = 0;
  uint64_t tod_trigger = 0;
  uint64_t tod_fire = 0;
  uint32_t specified = kFAll;  // fields the specification gives for this kind
  std::array<uint64_t, 6> words() const;  // host layout words 0 to 5
  std::string text() const;
};

// Fields the specification names for each kind
uint32_t specified_fields(int kind);

struct OrderInfo {
  int serial = 0;           // creation order
  int story = 0;            // story serial
  int lane = 0;
  int rule = 0;
  int tmpl = 0;
  bool first = false;
  int64_t trigger = 0;      // trigger beat stamp T
  int64_t due = 0;
  bool created = false;
  int64_t start_accept = -1;  // acceptance of the first beat of its first start
  int64_t delay = -1;
  int starts = 0;
  std::string fate;         // sent, queue_full, cap_story, cap_second, killed, retracted, cut, ...
  uint64_t story_id = 0;
  std::vector<uint8_t> bytes;
};

struct StoryInfo {
  int serial = 0;
  uint8_t number = 0;
  int lane = 0;
  uint8_t feed = 0;
  uint8_t category = 0;
  uint64_t seq = 0;
  uint64_t story_id = 0;
  int64_t header_stamp = 0;
  int64_t last_stamp = -1;
  int version = 0;          // configuration latched at the header: 0, or 1 + index of its change
  bool fcs_bad = false;
  bool trunc = false;
  bool provisional = false;    // won into a provisional entry
  int symbols = 0;
  int hits = 0;
  int max_release_hits = 0;
  std::vector<std::array<int64_t, 3>> hit_list;  // symbol position, keyword, stamp
};

// Counter indexes (wt_counter_e)
enum Counter {
  kCntRxFrames0 = 0,
  kCntDropFilter0 = 2,
  kCntDropHeader0 = 4,
  kCntDropRunt0 = 6,
  kCntFcsBad0 = 8,
  kCntDuplicate = 10,
  kCntStale = 11,
  kCntGap = 12,
  kCntRevert = 13,
  kCntStories = 14,
  kCntTrunc = 15,
  kCntFires = 16,
  kCntOrders = 17,
  kCntOrdersLate = 18,
  kCntCut = 19,
  kCntCapStory = 20,
  kCntCapSecond = 21,
  kCntKilled = 22,
  kCntQueueFull = 23,
  kCntRetracted = 24,
  kCntUnretractable = 25,
  kCntLateHit = 26,
  kCntNoContext = 27,
  kCntEventsDropped = 28,
  kCntCaptureDropped = 29,
  kCntTreset = 30,
};

const char* counter_name(int index);

struct ModelOutput {
  std::vector<OrdBeat> stream;   // presented order beat of every line cycle
  std::vector<Event> events;
  std::array<uint64_t, 32> counters{};
  std::vector<OrderInfo> orders;
  std::vector<StoryInfo> stories;
  std::vector<std::string> errors;  // cross-check failures and unpredictable inputs
  int64_t positions_checked = 0;
  int max_hits_per_beat = 0;        // keyword IDs released for one beat of one lane
  int max_hits_per_cycle = 0;       // both lanes together
};

ModelOutput run_model(const ModelInput& input);

}  // namespace wtm
