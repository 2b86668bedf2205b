#include "wt_case.h"

#include <zlib.h>

#include <cstdio>
#include <fstream>
#include <set>
#include <sstream>

namespace wtb {

// PCAP

static bool read_pcap(const std::string& path, std::vector<std::vector<uint8_t>>* records, std::string* error) {
  std::ifstream in(path, std::ios::binary);
  if (!in) {
    *error = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  if (data.size() < 24 || data[0] != 0xD4 || data[1] != 0xC3 || data[2] != 0xB2 || data[3] != 0xA1) {
    *error = path + " is not a little-endian pcap file";
    return false;
  }
  auto le32 = [&](size_t at) {
    return uint32_t(data[at]) | (uint32_t(data[at + 1]) << 8) | (uint32_t(data[at + 2]) << 16) |
           (uint32_t(data[at + 3]) << 24);
  };
  size_t at = 24;
  while (at + 16 <= data.size()) {
    uint32_t length = le32(at + 8);
    at += 16;
    if (at + length > data.size()) {
      *error = path + " ends inside a record";
      return false;
    }
    records->emplace_back(data.begin() + at, data.begin() + at + length);
    at += length;
  }
  return true;
}

// CASE FILE

static std::vector<uint8_t> from_hex(const std::string& text) {
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i + 1 < text.size(); i += 2) bytes.push_back(static_cast<uint8_t>(std::stoul(text.substr(i, 2), nullptr, 16)));
  return bytes;
}

bool load_case(const std::string& path, Case* c, std::string* error) {
  std::ifstream in(path);
  if (!in) {
    *error = "cannot open " + path;
    return false;
  }
  std::string folder = path.substr(0, path.find_last_of('/') + 1);
  std::array<std::vector<std::vector<uint8_t>>, 2> pcap;
  std::string text;
  int number = 0;
  while (std::getline(in, text)) {
    number++;
    if (text.empty() || text[0] == '#') continue;
    std::istringstream line(text);
    std::string word;
    line >> word;
    auto fail = [&](const std::string& why) {
      *error = path + ":" + std::to_string(number) + ": " + why;
      return false;
    };
    // a load's own lines change its copy of the tables
    wtm::Config* target = &c->config;
    CaseLoad* load = nullptr;
    if (word.rfind("load_", 0) == 0) {
      size_t k = 0;
      line >> k;
      if (k < 1 || k > c->loads.size()) return fail("load " + std::to_string(k) + " is not open");
      load = &c->loads[k - 1];
      target = &load->config;
      word = word.substr(5);
      static const std::set<std::string> changes = {"keyword", "map",      "rule", "template", "filter",
                                                    "filter_off", "caps", "order_id", "arm"};
      if (!changes.count(word)) return fail("a load cannot change " + word);
    }
    if (word == "case") {
      line >> c->name;
    } else if (word == "pcap") {
      int l;
      std::string file;
      line >> l >> file;
      if (!read_pcap(folder + file, &pcap[l & 1], error)) return false;
    } else if (word == "keyword") {
      int id;
      std::string list;
      line >> id >> list;
      wtm::Symbols symbols;
      if (list == "none") list.clear();
      std::istringstream items(list);
      std::string item;
      while (std::getline(items, item, ',')) symbols.push_back(static_cast<uint8_t>(std::stoi(item)));
      target->keywords.at(id) = symbols;
    } else if (word == "map") {
      int feed;
      std::string hex;
      line >> feed >> hex;
      std::vector<uint8_t> entries = from_hex(hex);
      if (entries.size() != 256) return fail("map needs 256 entries");
      for (int i = 0; i < 256; i++) target->map.at(feed)[i] = entries[i];
    } else if (word == "rule") {
      int id, enable, at_end, rearm;
      int refs[6];
      std::string mask;
      int tmpl;
      line >> id >> enable >> at_end >> rearm;
      for (int& r : refs) line >> r;
      line >> mask >> tmpl;
      wtm::Rule& rule = target->rules.at(id);
      rule.enable = enable;
      rule.at_end = at_end;
      rule.rearm = rearm;
      for (int k = 0; k < 4; k++) rule.required[k] = {refs[k] >= 0, static_cast<uint8_t>(refs[k] & 0xFF)};
      for (int k = 0; k < 2; k++) rule.excluded[k] = {refs[4 + k] >= 0, static_cast<uint8_t>(refs[4 + k] & 0xFF)};
      rule.category_mask = std::stoull(mask, nullptr, 16);
      rule.template_index = static_cast<uint8_t>(tmpl);
    } else if (word == "template") {
      int id, length, order_id, story_id, trigger;
      std::string hex;
      line >> id >> length >> order_id >> story_id >> trigger >> hex;
      wtm::Template& t = target->templates.at(id);
      t = wtm::Template();
      t.desc.length = static_cast<uint8_t>(length);
      t.desc.order_id_en = order_id >= 0;
      t.desc.order_id_offset = static_cast<uint8_t>(order_id & 0x7F);
      t.desc.story_id_en = story_id >= 0;
      t.desc.story_id_offset = static_cast<uint8_t>(story_id & 0x7F);
      t.desc.trigger_en = trigger >= 0;
      t.desc.trigger_offset = static_cast<uint8_t>(trigger & 0x7F);
      std::vector<uint8_t> bytes = from_hex(hex);
      for (size_t i = 0; i < bytes.size() && i < 128; i++) t.data[i] = bytes[i];
    } else if (word == "filter") {
      int i, lines, feed, port;
      std::string group;
      line >> i >> lines >> feed >> port >> group;
      wtm::Filter& f = target->settings.filter.at(i);
      f.valid = true;
      f.lines = static_cast<uint8_t>(lines);
      f.feed = static_cast<uint8_t>(feed);
      f.udp_port = static_cast<uint16_t>(port);
      f.group = static_cast<uint32_t>(std::stoul(group, nullptr, 16));
    } else if (word == "caps") {
      int story, second;
      line >> story >> second;
      target->settings.story_cap = static_cast<uint8_t>(story);
      target->settings.second_cap = static_cast<uint16_t>(second);
    } else if (word == "order_id") {
      std::string hex;
      line >> hex;
      target->settings.order_id_base = std::stoull(hex, nullptr, 16);
    } else if (word == "filter_off" && load) {
      int i;
      line >> i;
      load->config.settings.filter.at(i) = wtm::Filter();
    } else if (word == "arm" && load) {
      load->arm = true;
      for (auto& w : load->arm_words) {
        std::string hex;
        line >> hex;
        w = std::stoull(hex, nullptr, 16);
      }
    } else if (word == "arm") {
      for (auto& w : c->config.arm) {
        std::string hex;
        line >> hex;
        w = std::stoull(hex, nullptr, 16);
      }
    } else if (word == "frame") {
      CaseFrame f;
      size_t index;
      line >> f.line >> f.segment >> f.start >> index;
      if (index >= pcap[f.line & 1].size()) return fail("frame index past the pcap file");
      const std::vector<uint8_t>& raw = pcap[f.line & 1][index];
      if (raw.size() < 5) return fail("record too short");
      f.bytes.assign(raw.begin(), raw.end() - 4);
      uint32_t fcs = uint32_t(raw[raw.size() - 4]) | (uint32_t(raw[raw.size() - 3]) << 8) |
                     (uint32_t(raw[raw.size() - 2]) << 16) | (uint32_t(raw[raw.size() - 1]) << 24);
      uint32_t crc = static_cast<uint32_t>(crc32(0L, f.bytes.data(), static_cast<uInt>(f.bytes.size())));
      f.fcs_bad = crc != fcs;
      c->segments = std::max(c->segments, f.segment + 1);
      c->frames[f.line & 1].push_back(f);
    } else if (word == "reset") {
      CaseReset r;
      std::string domain;
      line >> domain >> r.segment >> r.at >> r.cycles;
      r.line = domain == "line";
      c->resets.push_back(r);
    } else if (word == "kill") {
      line >> c->kill_segment >> c->kill_at;
    } else if (word == "tready") {
      std::string mode;
      line >> mode;
      if (mode == "stall") {
        line >> c->tready_stall_at >> c->tready_stall_cycles;
      } else {
        line >> c->tready_low_percent >> c->tready_seed;
      }
    } else if (word == "drain") {
      line >> c->drain;
    } else if (word == "fault_free") {
      line >> c->fault_free_exact >> c->fault_free_flagged;
    } else if (word == "bar0_errors") {
      c->bar0_errors = true;
    } else if (word == "dma") {
      std::string option;
      while (line >> option) c->dma.push_back(option);
    } else if (word == "include") {
      // another case's directives, before this file's own; its name is overridden
      std::string file;
      line >> file;
      std::string name = c->name;
      if (!load_case(folder + file, c, error)) return false;
      if (!name.empty()) c->name = name;
    } else if (word == "expect") {
      std::string rest;
      std::getline(line, rest);
      c->expects.push_back(rest);
    } else if (word == "reload") {
      std::pair<int, int64_t> r;
      line >> r.first >> r.second;
      c->reloads.push_back(r);
    } else if (word == "load" && !load) {
      size_t k = 0;
      CaseLoad next;
      line >> k >> next.segment >> next.at;
      if (k != c->loads.size() + 1) return fail("loads must be numbered 1, 2 and so on");
      next.config = c->loads.empty() ? c->config : c->loads.back().config;
      c->loads.push_back(next);
    } else if (word == "commit") {
      size_t k = 0;
      std::string bits;
      line >> k;
      if (k < 1 || k > c->loads.size()) return fail("commit of a load that is not open");
      CaseLoad& l = c->loads[k - 1];
      line >> l.commit_segment >> l.commit_at >> bits;
      l.commit_bits = static_cast<uint8_t>(std::stoul(bits, nullptr, 16) & 0x1F);
    } else if (word == "kill_write") {
      line >> c->kill_write_segment >> c->kill_write_at;
    } else if (word == "tod_step") {
      line >> c->tod_step_segment >> c->tod_step_at >> c->tod_step_ps;
    } else if (word == "mac") {
      std::string mode;
      line >> mode;
      if (mode != "late") return fail("unknown MAC mode " + mode);
      c->mac_late = true;
    } else if (word == "counter_reads") {
      line >> c->counter_read_lead;
    } else if (word == "deposit") {
      CaseDeposit d;
      std::string low;
      line >> d.counter >> d.segment >> d.at >> low >> d.reads_from >> d.reads_to;
      if (d.counter < 0 || d.counter > 1) return fail("deposits go into RX_FRAMES0 or RX_FRAMES1 only");
      d.low = static_cast<uint32_t>(std::stoul(low, nullptr, 16));
      c->deposits.push_back(d);
    } else if (word == "reset_values") {
      line >> c->reset_values_lead;
    } else {
      return fail("unknown directive " + word);
    }
  }
  return true;
}

// MAC

bool Mac::beat(int64_t period, const std::vector<int64_t>& segment_base, bool ready_before, wtm::RxBeat* out) {
  bool held = presented_;
  presented_ = false;
  if (done()) return false;
  if (late_ && !held && !ready_before) return false;
  const CaseFrame& f = (*frames_)[next_];
  if (beat_ < 0) {
    int64_t base = f.segment < static_cast<int>(segment_base.size()) ? segment_base[f.segment] : -1;
    if (base < 0 || period < base + f.start) return false;
    beat_ = 0;
  }
  size_t count = (f.bytes.size() + 7) / 8;
  wtm::RxBeat b{};
  b.cycle = period;
  for (int i = 0; i < 8; i++) {
    size_t at = 8 * static_cast<size_t>(beat_) + i;
    if (at < f.bytes.size()) {
      b.data |= uint64_t(f.bytes[at]) << (8 * i);
      b.keep |= static_cast<uint8_t>(1u << i);
    }
  }
  b.last = static_cast<size_t>(beat_) + 1 == count;
  b.user = b.last && f.fcs_bad;
  *out = b;
  presented_ = true;
  return true;
}

void Mac::advance() {
  if (!presented_) return;
  const CaseFrame& f = (*frames_)[next_];
  beat_++;
  if (static_cast<size_t>(beat_) * 8 >= f.bytes.size()) {
    next_++;
    beat_ = -1;
  }
  presented_ = false;
}

bool Mac::segment_done(int segment) const {
  return done() || (*frames_)[next_].segment > segment;
}

// PATTERNS AND TIME

bool ReadyPattern::ready(int64_t period, int64_t segment_base) const {
  if (stall_at_ >= 0 && segment_base >= 0 && period >= segment_base + stall_at_ &&
      period < segment_base + stall_at_ + stall_cycles_) {
    return false;
  }
  if (low_ <= 0) return true;
  uint64_t x = static_cast<uint64_t>(period) * 0x9E3779B97F4A7C15ull + seed_;
  x ^= x >> 31;
  x *= 0xBF58476D1CE4E5B9ull;
  x ^= x >> 29;
  return static_cast<int>(x % 100) >= low_;
}

uint64_t TimeSource::tod(int64_t period) const {
  uint64_t ps = start_fraction_ps + static_cast<uint64_t>(period) * 2560ull;
  if (step_period >= 0 && period >= step_period) ps += step_ps;
  uint64_t seconds = start_seconds + ps / 1000000000000ull;
  uint64_t ns = (ps % 1000000000000ull) / 1000ull;
  return (seconds << 32) | ns;
}

int64_t TimeSource::period_of(uint64_t value) const {
  uint64_t seconds = value >> 32;
  uint64_t ns = value & 0xFFFFFFFFull;
  if (seconds < start_seconds || ns >= 1000000000ull) return -1;
  uint64_t ps = (seconds - start_seconds) * 1000000000000ull + ns * 1000ull;
  // before the step, then after it
  for (uint64_t shift : {uint64_t(0), step_ps}) {
    if (shift && step_period < 0) break;
    if (ps < shift || ps - shift + 2560 < start_fraction_ps) continue;
    int64_t guess = static_cast<int64_t>((ps - shift + 2559 - start_fraction_ps) / 2560);
    for (int64_t p = guess - 1; p <= guess + 1; p++) {
      if (p >= 0 && tod(p) == value) return p;
    }
  }
  return -1;
}

}  // namespace wtb
