#include "wt_check.h"

#include <algorithm>
#include <cstdio>
#include <set>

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
    if (!f.valid) continue;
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

}  // namespace wtb
