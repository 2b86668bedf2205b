#include "wt_cover.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>

#include "wt_expect.h"

namespace wtb {

namespace {

// Fields of an event record as read from the event window or C2H0
struct Record {
  int kind;
  int lane;
  int feed;
  int story;
  uint64_t seq;
  uint64_t tod_trigger;
  uint64_t tod_fire;
};

Record decode(const ReadEvent& r) {
  Record d;
  d.kind = static_cast<int>(r.words[0] >> 59);
  d.lane = static_cast<int>((r.words[0] >> 58) & 1);
  d.feed = static_cast<int>((r.words[0] >> 56) & 3);
  d.story = static_cast<int>((r.words[0] >> 48) & 0xFF);
  d.seq = r.words[1];
  d.tod_trigger = r.words[4];
  d.tod_fire = r.words[5];
  return d;
}

// Tables a story latched at its header: the epoch's first configuration or a later commit's
const wtm::Config& config_of(const Epoch& epoch, int version) {
  if (version > 0 && version <= static_cast<int>(epoch.input.changes.size())) {
    return epoch.input.changes[version - 1].config;
  }
  return epoch.input.config;
}

int beats_of(const wtm::OrderInfo& o) { return static_cast<int>((o.bytes.size() + 7) / 8); }

// Newest story number at the order unit before cycle x, from the model's stories of one epoch
int newest_story(const std::vector<wtm::StoryInfo>& stories, int64_t x) {
  int n = 0;
  for (const wtm::StoryInfo& s : stories) {
    if (s.header_stamp + 3 < x) n = s.number;
  }
  return n;
}

}  // namespace

void print_cover(const CoverInput& in) {
  std::map<std::string, int64_t> hits;
  auto add = [&hits](const std::string& point, int64_t count) {
    if (count > 0) hits[point] += count;
  };
  const Case& test = *in.test;
  const std::vector<Epoch>& epochs = *in.epochs;
  const std::array<uint64_t, 32>& counters = *in.counters;
  const Report& report = *in.report;

  // USE CASE 1: FIRST ORDERS ON THE PORT
  add("uc1.first_exact", report.exact_n);
  add("uc1.first_late_collision", report.late - report.late_tready);
  add("uc1.first_late_tready", report.late_tready);
  if (in.dma) add("uc1.first_exact_with_dma", report.exact_n);
  add("uc1.further_order", report.further_orders);

  // READ EVENT RECORDS
  std::map<int, int64_t> by_kind;
  std::vector<Record> order_records;
  for (const ReadEvent& r : *in.events) {
    Record d = decode(r);
    by_kind[d.kind]++;
    if (d.kind == wtm::kEvOrder || d.kind == wtm::kEvOrderLate) order_records.push_back(d);
  }

  // MODEL FACTS OF EVERY EPOCH
  for (size_t e = 0; e < epochs.size(); e++) {
    const Epoch& ep = epochs[e];
    const wtm::ModelOutput& out = ep.expected;
    const int64_t base = ep.base_period;

    // keyword positions
    for (const wtm::StoryInfo& st : out.stories) {
      const wtm::Config& config = config_of(ep, st.version);
      bool overlap = false;
      for (size_t i = 0; i < st.hit_list.size(); i++) {
        int64_t pos = st.hit_list[i][0];
        size_t id = static_cast<size_t>(st.hit_list[i][1]);
        int64_t length = id < config.keywords.size() ? static_cast<int64_t>(config.keywords[id].size()) : 0;
        if (length == 0) continue;
        add("uc1.keyword_16_symbols", length == 16);
        add("uc1.keyword_on_last_symbol", !st.trunc && pos == st.symbols - 1);
        int64_t begin = pos - length + 1;
        add("uc1.keyword_across_window", begin >= 0 && begin / 16 != pos / 16);
        for (size_t j = 0; j < i; j++) {
          size_t other = static_cast<size_t>(st.hit_list[j][1]);
          if (other == id || other >= config.keywords.size()) continue;
          int64_t other_begin = st.hit_list[j][0] - static_cast<int64_t>(config.keywords[other].size()) + 1;
          if (other_begin <= pos && begin <= st.hit_list[j][0]) overlap = true;
        }
      }
      add("uc1.overlapping_keywords", overlap);
      add("uc2.provisional_story", st.provisional);
    }
    add("uc1.hits_16_one_cycle", out.max_hits_per_cycle >= 16);

    // both lines accepting in one cycle
    std::set<int64_t> line0;
    for (const wtm::RxBeat& b : ep.input.rx[0]) line0.insert(b.cycle);
    int64_t both = 0;
    for (const wtm::RxBeat& b : ep.input.rx[1]) both += line0.count(b.cycle);
    add("uc1.both_lines_one_cycle", both);

    // first orders due together, back-to-back orders of one fire, replays
    std::map<int64_t, int> first_due;
    for (const wtm::OrderInfo& o : out.orders) {
      if (o.first && o.created) first_due[o.due]++;
    }
    for (const auto& d : first_due) add("uc1.two_first_due_one_cycle", d.second >= 2);
    std::vector<const wtm::OrderInfo*> started;
    for (const wtm::OrderInfo& o : out.orders) {
      if (o.start_accept >= 0) started.push_back(&o);
    }
    std::sort(started.begin(), started.end(),
              [](const wtm::OrderInfo* a, const wtm::OrderInfo* b) { return a->start_accept < b->start_accept; });
    for (size_t i = 1; i < started.size(); i++) {
      const wtm::OrderInfo* a = started[i - 1];
      const wtm::OrderInfo* b = started[i];
      add("uc1.further_back_to_back", a->story == b->story && a->trigger == b->trigger && a->rule < b->rule &&
                                          a->fate == "sent" && b->start_accept == a->start_accept + beats_of(*a));
    }
    for (const wtm::OrderInfo& o : out.orders) {
      add("uc3.replay_sent", o.starts >= 2 && o.fate == "sent");
      add("uc2.retracted_on_stream", o.fate == "retracted" && o.start_accept >= 0);
      add("uc2.retracted_dropped", o.fate == "retracted" && o.start_accept < 0);
      add("uc3.kill_cut_on_stream", o.fate == "killed" && o.start_accept >= 0);
    }

    // rules of the orders that started
    std::map<int, std::set<int>> stories_of_rule;
    std::map<int, std::vector<const wtm::OrderInfo*>> orders_of_rule;
    std::map<int, bool> rearming;
    auto rule_of = [&ep, &out](const wtm::OrderInfo& o) -> const wtm::Rule& {
      int version = o.story >= 0 && o.story < static_cast<int>(out.stories.size()) ? out.stories[o.story].version : 0;
      return config_of(ep, version).rules[o.rule];
    };
    for (const wtm::OrderInfo& o : out.orders) {
      orders_of_rule[o.rule].push_back(&o);
      rearming[o.rule] = rule_of(o).rearm;
    }
    for (const wtm::OrderInfo& o : out.orders) {
      if (o.start_accept < 0) continue;
      const wtm::Rule& rule = rule_of(o);
      int required = 0;
      int excluded = 0;
      for (const wtm::KeywordRef& k : rule.required) required += k.valid;
      for (const wtm::KeywordRef& k : rule.excluded) excluded += k.valid;
      add("uc3.rule_and", !rule.at_end && required >= 2);
      add("uc3.rule_not", excluded > 0);
      add("uc3.rule_at_end", rule.at_end && required > 0);
      add("uc3.rule_at_end_category_only", rule.at_end && required == 0);
      stories_of_rule[o.rule].insert(o.story);
    }
    for (const auto& r : stories_of_rule) {
      add("uc3.rearming_rule_again", rearming[r.first] && r.second.size() >= 2);
      add("uc3.one_shot_rule_again", !rearming[r.first] && r.second.size() >= 2);
    }
    for (const auto& r : orders_of_rule) {
      if (rearming[r.first]) continue;
      bool retracted = false;
      for (const wtm::OrderInfo* o : r.second) {
        if (retracted && o->start_accept >= 0) {
          add("uc3.one_shot_rearmed_by_retraction", 1);
          break;
        }
        retracted = retracted || o->fate == "retracted";
      }
    }

    // queue full against story age
    for (const wtm::Event& ev : out.events) {
      if (ev.kind != wtm::kEvQueueFull) continue;
      int age = (newest_story(out.stories, ev.cycle) - ev.story) & 0xFF;
      add(age >= 96 ? "uc3.story_age_drop" : "uc3.queue_full", 1);
    }

    // gap fills: stories whose sequence an earlier GAP or REVERT record of the other lane reported
    for (const wtm::StoryInfo& st : out.stories) {
      bool filled = false;
      for (const wtm::Event& ev : out.events) {
        if (ev.kind != wtm::kEvGap && ev.kind != wtm::kEvRevert) continue;
        uint64_t count = ev.kind == wtm::kEvGap ? ev.story_id : 1;
        if (ev.feed == st.feed && ev.lane != st.lane && st.seq >= ev.seq && st.seq < ev.seq + count &&
            ev.cycle < st.header_stamp + 2) {
          filled = true;
        }
      }
      if (!filled) continue;
      add("uc2.gap_fill_other_line", 1);
      bool mid = false;
      for (const wtm::StoryInfo& other : out.stories) {
        if (other.lane != st.lane && other.header_stamp < st.header_stamp && other.last_stamp > st.header_stamp) {
          mid = true;
        }
      }
      add("uc2.gap_fill_mid_story", mid);
    }

    // commits during traffic at their apply cycles in absolute line periods: reloads of the same
    // tables, and the model's changes of tables within the epoch
    std::vector<std::pair<int64_t, int64_t>> windows;
    for (const ReloadSpan& r : *in.reloads) {
      if (r.commit_issued < base || (e + 1 < epochs.size() && r.commit_issued >= base + ep.end_cycle)) continue;
      if (r.commit_seen >= 0 && r.commit_applied >= 0) windows.push_back({r.commit_applied, r.commit_applied});
    }
    for (const wtm::ConfigChange& change : ep.input.changes) {
      if (change.to >= ep.end_cycle || change.applied < 0) continue;
      windows.push_back({base + change.applied, base + change.applied});
      add("uc4.load_committed", 1);
    }
    for (const auto& w : windows) {
      for (const wtm::StoryInfo& st : out.stories) {
        add("uc4.commit_story_in_flight", st.last_stamp >= 0 && base + st.header_stamp + 2 < w.first &&
                                              base + st.last_stamp + wtm::kReleaseAt > w.second);
      }
      for (const wtm::OrderInfo& o : out.orders) {
        add("uc4.commit_order_queued", o.created && base + o.trigger + wtm::kFireAt < w.first &&
                                           o.start_accept >= 0 && base + o.start_accept > w.second);
      }
    }

    // line resets: what the reset cut
    if (e + 1 < epochs.size()) {
      bool mid_frame = false;
      for (int l = 0; l < 2; l++) {
        if (!ep.input.rx[l].empty() && !ep.input.rx[l].back().last) mid_frame = true;
      }
      add("rst.line_reset_mid_frame", mid_frame);
      int64_t last_valid = -1;
      for (int64_t c = 0; c < ep.end_cycle && c < static_cast<int64_t>(ep.port.size()); c++) {
        if (ep.port[c].valid) last_valid = c;
      }
      add("rst.line_reset_mid_order", last_valid >= 0 && !ep.port[last_valid].last);
      for (const ReloadSpan& r : *in.reloads) {
        int64_t reset = base + ep.end_cycle;
        add("uc4.line_reset_during_load", r.start >= 0 && r.start < reset && (r.commit_seen < 0 || r.commit_seen > reset));
      }
    }
    if (e > 0) {
      for (const PortBeat& b : ep.port) {
        if (!b.valid) continue;
        add("rst.error_beat", b.data == 0 && b.keep == 0xFF && b.last && b.user);
        break;
      }
      for (int l = 0; l < 2; l++) {
        add("rst.rx_beat_first_ready_cycle", !ep.input.rx[l].empty() && ep.input.rx[l].front().cycle == 1);
      }
    }

    // host resets while the line path sends orders
    for (const auto& w : *in.host_resets) {
      for (const wtm::OrderInfo& o : out.orders) {
        int64_t p = base + o.start_accept;
        add("rst.host_reset_orders", o.start_accept >= 0 && p >= w.first && (w.second < 0 || p <= w.second));
      }
    }
  }

  // USE CASE 2 AND 3: COUNTERS AND RECORDS
  add("uc2.duplicate", static_cast<int64_t>(counters[wtm::kCntDuplicate]));
  add("uc2.stale", static_cast<int64_t>(counters[wtm::kCntStale]));
  add("uc2.drop_filter", static_cast<int64_t>(counters[2] + counters[3]));
  add("uc2.drop_header", static_cast<int64_t>(counters[4] + counters[5]));
  add("uc2.drop_runt", static_cast<int64_t>(counters[6] + counters[7]));
  add("uc2.fcs_bad", static_cast<int64_t>(counters[8] + counters[9]));
  add("uc2.gap", by_kind[wtm::kEvGap]);
  add("uc2.revert", by_kind[wtm::kEvRevert]);
  add("uc2.trunc", by_kind[wtm::kEvTrunc]);
  add("uc2.unretractable", by_kind[wtm::kEvUnretractable]);
  add("uc3.cut", by_kind[wtm::kEvCut]);
  add("uc3.cap_story", by_kind[wtm::kEvCapStory]);
  add("uc3.cap_second", by_kind[wtm::kEvCapSecond]);
  add("uc3.kill_pin", test.kill_segment >= 0 ? by_kind[wtm::kEvKilled] : 0);
  add("uc3.kill_register", test.kill_write_segment >= 0 ? by_kind[wtm::kEvKilled] : 0);
  add("err.late_hit", by_kind[wtm::kEvLateHit]);
  add("err.no_context", by_kind[wtm::kEvNoContext]);
  add("err.events_dropped", static_cast<int64_t>(counters[wtm::kCntEventsDropped]));
  add("err.bar0_unsupported", test.bar0_errors);
  // the host domain leaves reset first, so it also sees the line domain leave its power-up reset
  if (epochs.size() > 1) {
    add("rst.line_reset_record", by_kind[wtm::kEvLineReset]);
    add("rst.treset", static_cast<int64_t>(counters[wtm::kCntTreset]));
  }

  // USE CASE 4: RELOADS AND THE APPLY BOUNDARY
  for (const ReloadSpan& r : *in.reloads) add("uc4.reload_committed", r.commit_seen >= 0);
  const ApplyCounts apply = count_apply(epochs);
  add("uc4.header_before_apply", apply.headers[0][0] + apply.headers[0][1]);
  add("uc4.header_at_apply", apply.headers[1][0] + apply.headers[1][1]);
  add("uc4.header_after_apply", apply.headers[2][0] + apply.headers[2][1]);
  add("uc4.arm_release_at_apply", apply.fires[1]);

  // USE CASE 6: STAMPS
  add("uc6.records_matched", report.events_matched);
  std::sort(order_records.begin(), order_records.end(),
            [](const Record& a, const Record& b) { return a.tod_fire < b.tod_fire; });
  for (size_t i = 0; i < order_records.size(); i++) {
    const Record& r = order_records[i];
    add("uc6.order_across_second", (r.tod_trigger >> 32) != (r.tod_fire >> 32));
    add("uc6.second_boundary", i > 0 && (order_records[i - 1].tod_fire >> 32) != (r.tod_fire >> 32));
    add("uc6.tod_step", in.time->step_period >= 0 && r.tod_fire >= in.time->tod(in.time->step_period));
  }

  // RESETS: FIRST ACCESSES
  for (const std::string& a : *in.access_log) {
    add("rst.first_access_power_up", a.rfind("first access after power-up", 0) == 0);
    add("rst.first_access_line_reset", a.rfind("first access after the line reset", 0) == 0);
    add("rst.first_access_host_reset", a.rfind("first access after the host reset", 0) == 0);
  }

  // USE CASE 5: HOST PATH
  if (in.dma) {
    const DmaHost& dma = *in.dma;
    add("uc5.table_load_h2c0", dma.tables && dma.load_done() ? dma.loads : 0);
    add("uc5.event_record_c2h0", dma.events_seen);
    for (const DmaHost::Capture& c : dma.captures_seen) {
      add("uc5.capture_record", 1);
      add("uc5.capture_truncated", (c.words[0] >> 19) & 1);
      add("uc5.capture_fcs_bad", (c.words[0] >> 20) & 1);
    }
    if (dma.captures) add("uc5.capture_dropped", static_cast<int64_t>(counters[wtm::kCntCaptureDropped]));
    add("uc5.late_completion", static_cast<int64_t>(dma.pcie.late_parts));
    add("uc5.throughput_window", !dma.throughput.empty());
    add("uc5.host_reset_with_dma", static_cast<int64_t>(in.host_resets->size()));
    for (int v = 0; v < Pcie::kVectors; v++) add("uc5.msix_message", static_cast<int64_t>(dma.pcie.msix_messages[v]));
    add("uc5.msix_coalesced", dma.msix_coalesced);
    add("uc5.msix_time_threshold", dma.msix_by_time);
    add("uc5.msix_entry_unmask", dma.msix_after_unmask);
    add("uc5.msix_function_unmask", dma.msix_after_function_unmask);
    add("uc5.late_in_quarantine", static_cast<int64_t>(dma.pcie.quarantine_parts));
    add("uc5.late_after_reissue", static_cast<int64_t>(dma.pcie.stale_parts));
    add("uc5.malformed_byte_count", static_cast<int64_t>(dma.pcie.fault_parts[static_cast<int>(Fault::kByteCount)]));
    add("uc5.malformed_lower_addr", static_cast<int64_t>(dma.pcie.fault_parts[static_cast<int>(Fault::kLowerAddr)]));
    add("uc5.dma_halt_after_drain", dma.halted_after_drain);
    add("uc5.msix_halt", dma.halt_messages);

    // halted channels as their STATUS read back: state 3 and the cause in bits 11:8
    static const char* const kCause[8] = {nullptr,          "uc5.dma_abort", "uc5.dma_timeout", "uc5.dma_poisoned",
                                          "uc5.dma_ur",     "uc5.dma_ca",    "uc5.dma_malformed",
                                          "uc5.dma_descriptor_error"};
    for (const std::string& a : *in.access_log) {
      size_t at = a.find(" STATUS ");
      if (a.rfind("H2C", 0) != 0 || at == std::string::npos) continue;
      uint64_t status = std::strtoull(a.c_str() + at + 8, nullptr, 16);
      uint64_t cause = (status >> 8) & 0xF;
      if ((status & 3) == 3 && cause < 8 && kCause[cause]) add(kCause[cause], 1);
    }

    // C2H FIFO channels halted by an illegal keep on their port
    for (const std::string& a : *in.access_log) {
      size_t at = a.find(" STATUS ");
      if (a.rfind("C2H", 0) != 0 || at == std::string::npos) continue;
      uint64_t status = std::strtoull(a.c_str() + at + 8, nullptr, 16);
      add("uc5.dma_port_keep", (status & 3) == 3 && ((status >> 8) & 0xF) == 8);
    }
  }

  for (const auto& h : hits) printf("COVER %s %lld\n", h.first.c_str(), static_cast<long long>(h.second));
}

}  // namespace wtb
