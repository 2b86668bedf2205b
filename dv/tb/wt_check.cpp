#include "wt_check.h"

#include <algorithm>
#include <cstdio>
#include <set>

#include "../../sw/wt_regs.h"

namespace wtb {

std::string hex64(uint64_t value) {
  char buffer[24];
  snprintf(buffer, sizeof(buffer), "0x%016llx", static_cast<unsigned long long>(value));
  return buffer;
}

static std::string beat_text(bool valid, uint64_t data, uint8_t keep, bool last, bool user) {
  if (!valid) return "no beat";
  char buffer[96];
  snprintf(buffer, sizeof(buffer), "data=%016llx keep=%02x last=%d user=%d", static_cast<unsigned long long>(data),
           keep, last, user);
  return buffer;
}

std::string Report::figures() const {
  std::string text = "first_orders=" + std::to_string(first_orders) + " exact_n=" + std::to_string(exact_n) +
                     " flagged=" + std::to_string(late) + " (collision " + std::to_string(late - late_tready) +
                     ", tready " + std::to_string(late_tready) + ") delays=";
  bool any = false;
  for (const auto& d : delays) {
    text += (any ? "," : "") + std::to_string(d.first) + "x" + std::to_string(d.second);
    any = true;
  }
  if (!any) text += "none";
  text += " latency=" + std::to_string(latency_min) + ".." + std::to_string(latency_max) +
          " further=" + std::to_string(further_orders);
  return text;
}

// STREAM

std::vector<SeenOrder> parse_stream(const std::vector<PortBeat>& beats) {
  std::vector<SeenOrder> orders;
  SeenOrder current;
  bool open = false;
  for (size_t c = 0; c < beats.size(); c++) {
    const PortBeat& b = beats[c];
    if (!b.valid) continue;
    if (!open) {
      current = SeenOrder();
      current.first_present = static_cast<int64_t>(c);
      open = true;
    }
    if (!b.accepted) continue;
    if (current.first_accept < 0) current.first_accept = static_cast<int64_t>(c);
    for (int i = 0; i < 8; i++) {
      if ((b.keep >> i) & 1) current.bytes.push_back(static_cast<uint8_t>(b.data >> (8 * i)));
    }
    if (b.last) {
      current.cut = b.user;
      current.error_beat = current.first_present == 1 && current.bytes.size() == 8 && b.user && b.data == 0;
      orders.push_back(current);
      open = false;
    }
  }
  // an order still open when the epoch ends was cut by a line reset
  if (open && current.first_accept >= 0) {
    current.cut = true;
    orders.push_back(current);
  }
  return orders;
}

OrderFields order_fields(const std::vector<uint8_t>& bytes) {
  OrderFields f;
  auto be = [&](size_t at) {
    uint64_t value = 0;
    for (int i = 0; i < 8; i++) value = (value << 8) | bytes[at + i];
    return value;
  };
  if (bytes.size() >= 8) f.trigger_tod = be(0);
  if (bytes.size() >= 25) {
    f.valid = true;
    f.story_id = be(8);
    f.rule = bytes[16];
    f.order_id = be(17);
  }
  return f;
}

// The model's order that starts at this line cycle when it is too short for the story ID and
// rule or its template does not place the trigger time at byte 0, else null
static const wtm::OrderInfo* plain_order(const Epoch& epoch, int64_t accept) {
  for (const wtm::OrderInfo& o : epoch.expected.orders) {
    if (o.start_accept != accept) continue;
    int version = epoch.expected.stories[o.story].version;
    const wtm::Config& config = version == 0 ? epoch.input.config : epoch.input.changes[version - 1].config;
    const wtm::TemplateDesc& desc = config.templates[o.tmpl].desc;
    return desc.trigger_en && desc.trigger_offset == 0 && o.bytes.size() >= 25 ? nullptr : &o;
  }
  return nullptr;
}

void check_stream(const Epoch& epoch, const TimeSource& time, const std::vector<bool>& ready, Report* report) {
  const wtm::ModelOutput& model = epoch.expected;
  int64_t end = std::min<int64_t>(epoch.end_cycle, static_cast<int64_t>(model.stream.size()));
  end = std::min<int64_t>(end, static_cast<int64_t>(epoch.port.size()));

  // cycle by cycle against the model
  int mismatches = 0;
  for (int64_t c = 0; c < end; c++) {
    const wtm::OrdBeat& want = model.stream[c];
    const PortBeat& seen = epoch.port[c];
    bool same = want.valid == seen.valid;
    if (same && want.valid) {
      uint64_t mask = 0;
      for (int i = 0; i < 8; i++) {
        if ((want.keep >> i) & 1) mask |= uint64_t(0xFF) << (8 * i);
      }
      same = want.keep == seen.keep && want.last == seen.last && want.user == seen.user &&
             (want.data & mask) == (seen.data & mask);
    }
    if (!same && ++mismatches <= 8) {
      report->fail("order port, line cycle " + std::to_string(c) + " (period " + std::to_string(epoch.base_period + c) +
                   "): expected " + beat_text(want.valid, want.data, want.keep, want.last, want.user) + ", seen " +
                   beat_text(seen.valid, seen.data, seen.keep, seen.last, seen.user));
    }
  }
  if (mismatches > 8) report->fail("order port: " + std::to_string(mismatches) + " mismatching cycles in all");

  // invariants on the DUT's own bytes
  std::set<int64_t> dropped_at;  // slots of picked orders that were dropped
  for (const wtm::Event& e : model.events) {
    if (e.kind == wtm::kEvCapStory || e.kind == wtm::kEvCapSecond || e.kind == wtm::kEvKilled ||
        e.kind == wtm::kEvRetracted || e.kind == wtm::kEvQueueFull) {
      dropped_at.insert(e.cycle);
    }
  }
  std::map<int, int> rule_complete;  // complete orders of each rule
  std::map<std::pair<uint64_t, int>, std::vector<const wtm::OrderInfo*>> by_key;
  for (const wtm::OrderInfo& o : model.orders) by_key[{o.story_id, o.rule}].push_back(&o);
  std::map<std::pair<uint64_t, int>, int> complete;
  std::set<const wtm::OrderInfo*> seen_first;
  for (const SeenOrder& o : parse_stream(epoch.port)) {
    if (o.error_beat || o.first_accept < 0 || o.first_accept >= end) continue;
    report->orders_seen++;
    OrderFields f = order_fields(o.bytes);
    if (o.bytes.size() < 8) continue;
    // An order without the story ID and rule or the trigger time at byte 0 is checked cycle by
    // cycle only, and a first one counts with the model's delay.
    if (const wtm::OrderInfo* plain = plain_order(epoch, o.first_accept)) {
      if (plain->first && seen_first.insert(plain).second) {
        int64_t latency = wtm::kN + plain->delay;
        report->first_orders++;
        if (report->latency_min < 0 || latency < report->latency_min) report->latency_min = latency;
        report->latency_max = std::max(report->latency_max, latency);
        if (plain->delay == 0) {
          report->exact_n++;
        } else {
          report->late++;
          report->delays[plain->delay]++;
          report->max_delay = std::max(report->max_delay, plain->delay);
        }
      }
      continue;
    }
    int64_t trigger_period = time.period_of(f.trigger_tod);
    if (trigger_period < 0) {
      report->fail("trigger time not a line cycle, order at line cycle " + std::to_string(o.first_accept) + ": " +
                   hex64(f.trigger_tod));
      continue;
    }
    int64_t latency = o.first_accept - (trigger_period - epoch.base_period);
    if (latency < wtm::kN) {
      report->fail("order before N: order at line cycle " + std::to_string(o.first_accept) + " left " +
                   std::to_string(latency) + " cycles after its trigger beat");
    }
    if (!f.valid) {
      // An order cut by a line reset before its story ID and rule is known by its first beat,
      // which the cycle-by-cycle comparison has placed where the model starts its order.
      if (!o.cut || o.first_accept + 4 < end) continue;
      for (const wtm::OrderInfo& m : model.orders) {
        if (m.first && m.start_accept == o.first_accept && seen_first.insert(&m).second) {
          report->first_orders++;
          int64_t delay = latency - wtm::kN;
          if (delay != m.delay) {
            report->fail("first order latency differs from the model: order cut by a line reset at line cycle " +
                         std::to_string(o.first_accept) + " measured " + std::to_string(latency) + ", model " +
                         std::to_string(wtm::kN + m.delay));
          }
          if (report->latency_min < 0 || latency < report->latency_min) report->latency_min = latency;
          report->latency_max = std::max(report->latency_max, latency);
          if (delay == 0) {
            report->exact_n++;
          } else {
            report->late++;
            report->delays[delay]++;
            report->max_delay = std::max(report->max_delay, delay);
          }
        }
      }
      continue;
    }
    auto key = std::make_pair(f.story_id, f.rule);
    if (!o.cut) {
      complete[key]++;
      rule_complete[f.rule]++;
    }
    auto it = by_key.find(key);
    if (it == by_key.end()) {
      report->fail("order without a fire in the model: line cycle " + std::to_string(o.first_accept) + ", story ID " +
                   hex64(f.story_id) + ", rule " + std::to_string(f.rule));
      continue;
    }
    const wtm::OrderInfo* first = nullptr;
    for (const wtm::OrderInfo* m : it->second) {
      if (m->first && m->start_accept == o.first_accept) first = m;
    }
    if (!first) {
      report->further_orders++;
      continue;
    }
    if (!seen_first.insert(first).second) continue;
    report->first_orders++;
    int64_t delay = latency - wtm::kN;
    if (delay != first->delay) {
      report->fail("first order latency differs from the model: story ID " + hex64(f.story_id) + " rule " +
                   std::to_string(f.rule) + " measured " + std::to_string(latency) + ", model " +
                   std::to_string(wtm::kN + first->delay));
    }
    if (report->latency_min < 0 || latency < report->latency_min) report->latency_min = latency;
    report->latency_max = std::max(report->latency_max, latency);
    if (delay == 0) {
      report->exact_n++;
    } else {
      report->late++;
      report->delays[delay]++;
      report->max_delay = std::max(report->max_delay, delay);

      // a first order waits only behind another order's beats or a low ord_tready
      for (int64_t c = first->due; c < o.first_present && c < end; c++) {
        if (!epoch.port[c].valid && !dropped_at.count(c)) {
          report->fail("first order waited on an idle stream: story ID " + hex64(f.story_id) + " rule " +
                       std::to_string(f.rule) + " due at line cycle " + std::to_string(first->due) +
                       ", stream idle at " + std::to_string(c));
          break;
        }
      }
      bool stalled = false;
      for (int64_t c = first->due - 16; c < o.first_accept; c++) {
        int64_t p = epoch.base_period + c;
        if (p >= 0 && p < static_cast<int64_t>(ready.size()) && !ready[p]) stalled = true;
      }
      report->late_tready += stalled;
    }
  }
  for (const wtm::OrderInfo& m : model.orders) {
    if (m.first && m.start_accept >= 0 && m.start_accept < end && !seen_first.count(&m)) {
      report->fail("first order not seen: story ID " + hex64(m.story_id) + " rule " + std::to_string(m.rule) +
                   " expected at line cycle " + std::to_string(m.start_accept));
    }
  }
  // a one-shot rule completes at most once per arming: the ARM writes and each automatic re-arm.
  // A rule that re-arms in any rule bank of the epoch is left out.
  for (const auto& item : rule_complete) {
    bool rearm = epoch.input.config.rules[item.first].rearm;
    for (const wtm::ConfigChange& change : epoch.input.changes) rearm |= change.config.rules[item.first].rearm;
    if (rearm) continue;
    int armings = static_cast<int>((epoch.input.config.arm[item.first / 64] >> (item.first % 64)) & 1);
    for (const wtm::ArmWrite& write : epoch.input.arm_writes) {
      armings += static_cast<int>((write.words[item.first / 64] >> (item.first % 64)) & 1);
    }
    for (const wtm::Event& e : model.events) armings += e.kind == wtm::kEvRetracted && e.rule == item.first;
    if (item.second > armings) {
      report->fail("one-shot rule fired more often than armed: rule " + std::to_string(item.first) + " completed " +
                   std::to_string(item.second) + " orders, armed " + std::to_string(armings) + " times");
    }
  }

  // each (story, rule) at most once, unless the model has two stories of one story ID
  for (auto& item : complete) {
    int allowed = 0;
    for (const wtm::OrderInfo* m : by_key[item.first]) allowed += m->fate == "sent";
    if (item.second > 1 && item.second > allowed) {
      report->fail("story and rule fired twice: story ID " + hex64(item.first.first) + " rule " +
                   std::to_string(item.first.second) + " completed " + std::to_string(item.second) + " orders");
    }
  }
}

// EVENTS

static uint64_t word0_mask(uint32_t fields) {
  uint64_t mask = uint64_t(0x1F) << 59;
  if (fields & wtm::kFLane) mask |= uint64_t(1) << 58;
  if (fields & wtm::kFFeed) mask |= uint64_t(3) << 56;
  if (fields & wtm::kFStory) mask |= uint64_t(0xFF) << 48;
  if (fields & wtm::kFRule) mask |= uint64_t(0xFF) << 40;
  if (fields & wtm::kFTmpl) mask |= uint64_t(0xFF) << 32;
  if (fields & wtm::kFDelay) mask |= uint64_t(0xFFFF) << 16;
  if (fields & wtm::kFCycle) mask |= 0xFFFF;
  return mask;
}

void check_events(const std::vector<Epoch>& epochs, const EventCheck& check,
                  const std::function<bool(int, int64_t)>& optional, uint64_t events_dropped, Report* report) {
  struct Expected {
    wtm::Event event;
    std::array<uint64_t, 6> words;
    int epoch;
    bool matched = false;
  };
  std::vector<Expected> expected;
  for (size_t e = 0; e < epochs.size(); e++) {
    for (const wtm::Event& ev : epochs[e].expected.events) {
      if (ev.cycle >= epochs[e].end_cycle) continue;
      expected.push_back({ev, ev.words(), static_cast<int>(e)});
    }
  }
  for (int i = 0; i < check.line_reset_events; i++) {
    wtm::Event ev;
    ev.kind = wtm::kEvLineReset;
    expected.push_back({ev, ev.words(), check.line_reset_optional ? -2 : -1});
  }
  std::multimap<std::pair<int, int>, size_t> index;  // (kind, cycle mod 2^16)
  for (size_t i = 0; i < expected.size(); i++) {
    index.insert({{expected[i].event.kind, static_cast<int>(expected[i].words[0] & 0xFFFF)}, i});
  }

  // record numbers run from 0 in each host epoch
  std::map<int, uint64_t> next_number;
  int notes = 0;
  for (const ReadEvent& r : check.read) {
    report->events_read++;
    uint64_t& number = next_number[r.host_epoch];
    if (r.words[6] != number) {
      report->fail("event record number " + std::to_string(r.words[6]) + ", expected " + std::to_string(number) +
                   " (host epoch " + std::to_string(r.host_epoch) + ")");
    }
    number = r.words[6] + 1;
    int kind = static_cast<int>(r.words[0] >> 59);
    auto range = index.equal_range({kind, static_cast<int>(r.words[0] & 0xFFFF)});
    size_t best = expected.size();
    bool exact = false;
    for (auto it = range.first; it != range.second; ++it) {
      Expected& x = expected[it->second];
      if (x.matched) continue;
      uint32_t fields = x.event.specified;
      uint64_t mask = word0_mask(fields);
      bool ok = (x.words[0] & mask) == (r.words[0] & mask);
      const uint32_t word_fields[5] = {wtm::kFSeq, wtm::kFStoryId, wtm::kFTodFrame, wtm::kFTodTrigger, wtm::kFTodFire};
      for (int w = 1; w < 6; w++) {
        if (fields & word_fields[w - 1]) ok &= x.words[w] == r.words[w];
      }
      if (!ok) continue;
      bool all = x.words[0] == r.words[0];
      for (int w = 1; w < 6; w++) all &= x.words[w] == r.words[w];
      if (best == expected.size() || (all && !exact)) {
        best = it->second;
        exact = all;
      }
    }
    if (best == expected.size()) {
      char text[200];
      snprintf(text, sizeof(text), "event read but not expected: %s cycle=%llu words %016llx %016llx %016llx",
               wtm::event_name(kind), static_cast<unsigned long long>(r.words[0] & 0xFFFF),
               static_cast<unsigned long long>(r.words[0]), static_cast<unsigned long long>(r.words[1]),
               static_cast<unsigned long long>(r.words[2]));
      report->fail(text);
      continue;
    }
    expected[best].matched = true;
    report->events_matched++;
    if (!exact && notes++ < 5) {
      report->notes.push_back(std::string("fields the specification leaves open differ for ") +
                              wtm::event_name(kind) + ": model " + hex64(expected[best].words[0]) + " " +
                              hex64(expected[best].words[1]) + ", read " + hex64(r.words[0]) + " " + hex64(r.words[1]));
    }
  }

  // every expected event of the final epoch was read or counted as dropped
  int final_epoch = static_cast<int>(epochs.size()) - 1;
  uint64_t missing = 0;
  uint64_t missing_optional = 0;
  uint64_t missing_earlier = 0;
  std::vector<std::string> examples;
  for (const Expected& x : expected) {
    if (x.matched) continue;
    bool counted = x.epoch == final_epoch || x.epoch < 0;
    if (!counted) {
      missing_earlier++;
    } else if (x.epoch == -2 || (x.epoch >= 0 && optional(x.epoch, x.event.cycle))) {
      missing_optional++;
    } else {
      missing++;
      if (examples.size() < 3) examples.push_back(x.event.text());
    }
  }
  if (events_dropped < missing || events_dropped > missing + missing_optional) {
    std::string text = "events: " + std::to_string(missing) + " expected events not read (" +
                       std::to_string(missing_optional) + " more may be lost at a reset), EVENTS_DROPPED is " +
                       std::to_string(events_dropped);
    for (const std::string& e : examples) text += "; missing " + e;
    report->fail(text);
  }
  if (missing_earlier) {
    report->notes.push_back(std::to_string(missing_earlier) +
                            " events of an epoch ended by a line reset were not read (its EVENTS_DROPPED was cleared)");
  }
}

// RX PORTS

void RxPortMonitor::sample(int64_t period, bool valid, bool ready, const wtm::RxBeat& beat, Report* report) {
  std::string where = " at rx port " + std::to_string(line_) + " in line period " + std::to_string(period);
  if (waiting_) {
    if (!valid) {
      report->fail("held beat withdrawn" + where);
    } else if (beat.data != beat_.data || beat.keep != beat_.keep || beat.last != beat_.last || beat.user != beat_.user) {
      report->fail("held beat changed" + where);
    }
  }
  if (valid && ready) transfers++;
  if (valid && !ready) {
    if (!waiting_) held_beats++;
    wait_cycles++;
  }
  waiting_ = valid && !ready;
  beat_ = beat;
}

std::vector<int64_t> counted_tlasts(const Epoch& epoch, int line, bool fcs_bad) {
  std::vector<int64_t> out;
  bool discarding = true;
  for (const wtm::RxBeat& beat : epoch.input.rx[line]) {
    if (!beat.last) continue;
    if (discarding) {
      discarding = false;
      continue;
    }
    if (!fcs_bad || beat.user) out.push_back(beat.cycle);
  }
  return out;
}

int64_t frames_counted(const Epoch& epoch, int line, int64_t before_cycle, bool fcs_bad) {
  std::vector<int64_t> tlast = counted_tlasts(epoch, line, fcs_bad);
  return std::lower_bound(tlast.begin(), tlast.end(), before_cycle) - tlast.begin();
}

// BAR0 REGISTERS

uint64_t register_id_value() { return WT_ID_VALUE; }

std::vector<RegisterSlot> register_slots() {
  std::vector<RegisterSlot> slots;
  auto add = [&](uint16_t addr, const std::string& name, uint64_t reset, RegisterSlot::Domain domain, bool writable,
                 int dwords = 2) {
    RegisterSlot r;
    r.addr = addr;
    r.dwords = dwords;
    r.name = name;
    r.reset = reset;
    r.domain = domain;
    r.writable = writable;
    slots.push_back(r);
  };
  using R = RegisterSlot;

  // global registers
  add(WT_REG_ID, "ID", WT_ID_VALUE, R::kHost, false);
  add(WT_REG_CONTROL, "CONTROL", WT_CONTROL_RESET, R::kHost, true);
  add(WT_REG_STATUS, "STATUS", WT_STATUS_RESET, R::kHost, false);
  add(WT_REG_COMMIT, "COMMIT", WT_COMMIT_RESET, R::kHost, false);
  add(WT_REG_COMMIT_COUNT, "COMMIT_COUNT", WT_COMMIT_COUNT_RESET, R::kLine, false);
  add(WT_REG_ACTIVE, "ACTIVE", WT_ACTIVE_RESET, R::kLine, false);
  add(WT_REG_ORDER_ID, "ORDER_ID", WT_ORDER_ID_RESET, R::kHost, true);
  add(WT_REG_CAPS, "CAPS", WT_CAPS_RESET, R::kHost, true);
  add(WT_REG_KILL, "KILL", WT_KILL_RESET, R::kLine, true);
  add(WT_REG_LOADER, "LOADER", WT_LOADER_RESET, R::kHost, false);
  for (unsigned w = 0; w < WT_ARM_WORDS; w++) add(WT_REG_ARM(w), "ARM" + std::to_string(w), WT_ARM_RESET, R::kLine, true);
  for (unsigned i = 0; i < WT_FILTERS; i++) {
    add(WT_REG_FILTER(i), "FILTER" + std::to_string(i), WT_FILTER_RESET, R::kHost, true);
  }
  for (unsigned i = 0; i < WT_COUNTER_SLOTS; i++) {
    add(WT_REG_COUNTER(i), "COUNTER" + std::to_string(i), WT_COUNTER_RESET, R::kCounter, false);
  }
  add(WT_REG_TW_ADDR, "TW_ADDR", WT_TW_ADDR_RESET, R::kHost, true);
  add(WT_REG_TW_DATA, "TW_DATA", WT_TW_DATA_READ, R::kHost, false);
  add(WT_REG_EVENT_STATUS, "EVENT_STATUS", WT_EVENT_STATUS_RESET, R::kEvent, false);
  // the low half of word 6 alone, because a read of its high half pops the record
  for (unsigned i = 0; i < 7; i++) {
    add(WT_REG_EVENT_DATA(i), "EVENT_DATA" + std::to_string(i), WT_EVENT_DATA_RESET, R::kEvent, false, i < 6 ? 2 : 1);
  }

  // DMA channels and global registers
  static const char* const kChannelNames[] = {"RING_BASE", "RING_SIZE", "TAIL", "HEAD", "CONTROL", "STATUS", "WB_ADDR",
                                              "IRQ"};
  static const uint64_t kChannelResets[] = {WT_DMA_RING_BASE_RESET, WT_DMA_RING_SIZE_RESET, WT_DMA_TAIL_RESET,
                                            WT_DMA_HEAD_RESET,      WT_DMA_CONTROL_RESET,   WT_DMA_STATUS_RESET,
                                            WT_DMA_WB_ADDR_RESET,   WT_DMA_IRQ_RESET};
  for (unsigned k = 0; k < 8; k++) {
    uint16_t base = static_cast<uint16_t>(k < 4 ? WT_DMA_H2C(k) : WT_DMA_C2H(k - 4));
    std::string channel = (k < 4 ? "H2C" : "C2H") + std::to_string(k % 4) + ".";
    for (unsigned r = 0; r < 8; r++) {
      add(static_cast<uint16_t>(base + 8 * r), channel + kChannelNames[r], kChannelResets[r], R::kHost,
          8 * r != WT_DMA_STATUS);
    }
  }
  add(WT_REG_DMA_TIMEOUT, "TIMEOUT", WT_DMA_TIMEOUT_RESET, R::kHost, true);
  add(WT_REG_DMA_QUARANTINE, "QUARANTINE", WT_DMA_QUARANTINE_RESET, R::kHost, true);
  add(WT_REG_DMA_TICK, "TICK", WT_DMA_TICK_RESET, R::kHost, true);
  add(WT_REG_DMA_QUOTA, "QUOTA", WT_DMA_QUOTA_RESET, R::kHost, true);
  add(WT_REG_DMA_ERR_IRQ, "ERR_IRQ", WT_DMA_ERR_IRQ_RESET, R::kHost, true);
  add(WT_REG_DMA_TAGS, "TAGS", WT_DMA_TAGS_RESET, R::kHost, false);
  add(WT_REG_DMA_CPL_DROPPED, "CPL_DROPPED", WT_DMA_CPL_DROPPED_RESET, R::kHost, false);
  add(WT_REG_DMA_TIMEOUTS, "TIMEOUTS", WT_DMA_TIMEOUTS_RESET, R::kHost, false);
  add(WT_REG_DMA_POISONED, "POISONED", WT_DMA_POISONED_RESET, R::kHost, false);

  // MSI-X table by dword, then the PBA
  for (unsigned v = 0; v < WT_MSIX_VECTORS; v++) {
    std::string entry = "MSIX" + std::to_string(v) + ".";
    add(static_cast<uint16_t>(WT_MSIX_ENTRY(v) + WT_MSIX_ADDR_LO), entry + "ADDR_LO", WT_MSIX_ADDR_LO_RESET, R::kHost,
        true, 1);
    add(static_cast<uint16_t>(WT_MSIX_ENTRY(v) + WT_MSIX_ADDR_HI), entry + "ADDR_HI", WT_MSIX_ADDR_HI_RESET, R::kHost,
        true, 1);
    add(static_cast<uint16_t>(WT_MSIX_ENTRY(v) + WT_MSIX_DATA), entry + "DATA", WT_MSIX_DATA_RESET, R::kHost, true, 1);
    add(static_cast<uint16_t>(WT_MSIX_ENTRY(v) + WT_MSIX_CONTROL), entry + "CONTROL", WT_MSIX_CONTROL_RESET, R::kHost,
        false, 1);
  }
  add(WT_REG_MSIX_PBA, "MSIX_PBA", WT_MSIX_PBA_RESET, R::kHost, false);
  return slots;
}

uint64_t other_value(const RegisterSlot& slot) {
  uint16_t a = slot.addr;
  if (a == WT_REG_CONTROL) return WT_CONTROL_CAPTURE;
  if (a == WT_REG_ORDER_ID) return 0x0123456789ABCDEFull;
  if (a == WT_REG_CAPS) return (300ull << WT_CAPS_SECOND_SHIFT) | 7;
  if (a == WT_REG_KILL) return WT_KILL_SET;
  if (a >= WT_REG_ARM(0) && a < WT_REG_ARM(WT_ARM_WORDS)) return 0x8000000000000001ull | (uint64_t(a) << 20);
  if (a >= WT_REG_FILTER(0) && a < WT_REG_FILTER(WT_FILTERS)) {
    // valid on no line, so it matches no frame
    uint64_t i = (a - WT_REG_FILTER(0)) / 8;
    return WT_FILTER_VALID | (2ull << WT_FILTER_FEED_SHIFT) | ((0x1200 + i) << WT_FILTER_PORT_SHIFT) | (0xEF100000 + i);
  }
  if (a == WT_REG_TW_ADDR) return (3ull << WT_TW_TABLE_SHIFT) | 0x0123;
  if (a >= WT_REG_DMA && a < WT_REG_DMA_TIMEOUT) {
    uint64_t k = (a - WT_REG_DMA) / 0x40;
    switch (a % 0x40) {
      case WT_DMA_RING_BASE: return 0x120000 + 0x1000 * k;
      case WT_DMA_RING_SIZE: return 5 + k;
      case WT_DMA_TAIL: return 9 + k;
      case WT_DMA_HEAD: return 3 + k;
      case WT_DMA_CONTROL: return WT_DMA_CONTROL_IRQ_EN | WT_DMA_CONTROL_WB_EN;   // RUN stays clear
      case WT_DMA_WB_ADDR: return 0x5600 + 0x100 * k;
      case WT_DMA_IRQ: return (0x10ull << WT_DMA_IRQ_TIME_SHIFT) | (3 + k);
      default: return slot.reset;
    }
  }
  if (a == WT_REG_DMA_TIMEOUT) return 77;
  if (a == WT_REG_DMA_QUARANTINE) return 9;
  if (a == WT_REG_DMA_TICK) return 123;
  if (a == WT_REG_DMA_QUOTA) return 5;
  if (a == WT_REG_DMA_ERR_IRQ) return (0x20ull << WT_DMA_IRQ_TIME_SHIFT) | 4;   // vector 8 stays disabled
  if (a >= WT_REG_MSIX && a < WT_REG_MSIX + 16 * WT_MSIX_VECTORS) {
    uint64_t v = (a - WT_REG_MSIX) / 16;
    switch (a % 16) {
      case WT_MSIX_ADDR_LO: return 0xFEE00000 + 16 * v;
      case WT_MSIX_ADDR_HI: return 1 + v;
      case WT_MSIX_DATA: return 0x40 + v;
      default: return slot.reset;
    }
  }
  return slot.reset;
}

}  // namespace wtb
