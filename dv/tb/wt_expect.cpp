#include "wt_expect.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <sstream>

namespace wtb {

namespace {

struct StoryOrders {
  int complete = 0;
  int cut = 0;
  std::vector<int> tags;              // byte 25 of every order that reached it
  std::vector<int> rules;             // of complete orders, in stream order
  std::vector<uint64_t> order_ids;    // of complete orders, in stream order
  int64_t first_latency = -1;         // of the earliest order, in line cycles
  std::map<int, std::vector<SeenOrder>> by_rule;  // every order, cut ones included
  std::vector<std::pair<int64_t, bool>> starts;    // line period of each first beat, replay or not
};

// Template bytes outside the patched fields (trigger time, story ID, client order ID)
bool template_bytes_match(const SeenOrder& order, size_t length, const std::vector<uint8_t>& data, std::string* why) {
  if (order.cut ? order.bytes.size() > length : order.bytes.size() != length) {
    *why = std::to_string(order.bytes.size()) + " bytes" + (order.cut ? " cut" : "");
    return false;
  }
  for (size_t i = 0; i < order.bytes.size(); i++) {
    bool patched = i < 16 || (i >= 17 && i < 25);
    if (!patched && (i >= data.size() || order.bytes[i] != data[i])) {
      char text[64];
      snprintf(text, sizeof(text), "byte %zu is %02x", i, order.bytes[i]);
      *why = text;
      return false;
    }
  }
  return true;
}

}  // namespace

int64_t commit_bound(const Case& c, size_t k) {
  for (const std::string& text : c.expects) {
    std::istringstream in(text);
    std::string what;
    size_t load = 0;
    int64_t cycles = -1;
    in >> what >> load >> cycles;
    if (what == "commit_within" && load == k) return cycles;
    if (what == "commit_after_verdict" && load == k) {
      int64_t from = 0;
      in >> from >> cycles;
      return cycles;
    }
  }
  return -1;
}

int64_t fit_register_kill(Epoch* epoch, int64_t from, int64_t span) {
  for (int64_t arrival = from; arrival < from + span; arrival++) {
    epoch->input.kill_cycle = arrival - 3;
    wtm::ModelOutput out = wtm::run_model(epoch->input);
    size_t end = std::min(out.stream.size(), epoch->port.size());
    end = std::min<size_t>(end, static_cast<size_t>(std::max<int64_t>(epoch->end_cycle, 0)));
    bool same = true;
    for (size_t c = 0; c < end && same; c++) {
      const wtm::OrdBeat& want = out.stream[c];
      const PortBeat& seen = epoch->port[c];
      same = want.valid == seen.valid;
      if (same && want.valid) {
        uint64_t mask = 0;
        for (int i = 0; i < 8; i++) {
          if ((want.keep >> i) & 1) mask |= uint64_t(0xFF) << (8 * i);
        }
        same = want.keep == seen.keep && want.last == seen.last && want.user == seen.user &&
               (want.data & mask) == (seen.data & mask);
      }
    }
    if (same) {
      epoch->expected = out;
      return arrival;
    }
  }
  epoch->input.kill_cycle = -1;
  return -1;
}

ApplyCounts count_apply(const std::vector<Epoch>& epochs) {
  ApplyCounts counts;
  for (const Epoch& e : epochs) {
    auto config_of = [&e](int version) -> const wtm::Config& {
      return version == 0 ? e.input.config : e.input.changes[version - 1].config;
    };
    for (const wtm::ConfigChange& change : e.input.changes) {
      if (change.applied < 0) continue;
      counts.commits++;
      for (const wtm::StoryInfo& st : e.expected.stories) {
        int64_t offset = st.header_stamp + 2 - change.applied;
        if (offset >= -1 && offset <= 1) counts.headers[offset + 1][st.lane]++;
      }
    }
    for (const wtm::ArmWrite& write : e.input.arm_writes) {
      if (write.applied < 0) continue;
      counts.arm_writes++;
      int64_t first = write.applied + 1;
      for (const wtm::StoryInfo& st : e.expected.stories) {
        const wtm::Config& config = config_of(st.version);
        std::set<int64_t> cycles;
        for (const auto& hit : st.hit_list) {
          int64_t offset = hit[2] + wtm::kFireAt - first;
          if (offset < -1 || offset > 1) continue;
          for (int j = 0; j < wtm::kRules; j++) {
            const wtm::Rule& rule = config.rules[j];
            if (!((write.words[j / 64] >> (j % 64)) & 1) || !rule.enable || rule.at_end || rule.rearm) continue;
            if (!((rule.category_mask >> st.category) & 1)) continue;
            bool required = false;
            for (const wtm::KeywordRef& ref : rule.required) required |= ref.valid && ref.id == hit[1];
            if (required) cycles.insert(offset);
          }
        }
        for (int64_t offset : cycles) counts.fires[offset + 1]++;
      }
    }
  }
  return counts;
}

void check_expectations(const Case& c, const std::vector<Epoch>& epochs, int64_t kill_period,
                        const std::array<uint64_t, 32>& counters, const TimeSource& time, int reloads,
                        Report* report) {
  if (c.expects.empty()) return;

  // orders of the DUT by story ID, and the last beat after the kill
  std::map<uint64_t, StoryOrders> stories;
  int64_t last_beat = -1;
  bool kill_hit = false;
  std::vector<std::pair<int64_t, int64_t>> commits;  // windows in line periods, in commit order
  std::vector<int64_t> applied;                         // line periods, -1 when never applied
  for (const Epoch& e : epochs) {
    for (const wtm::ConfigChange& change : e.input.changes) {
      commits.push_back({e.base_period + change.from, e.base_period + change.to});
      applied.push_back(change.applied < 0 ? -1 : e.base_period + change.applied);
    }
    for (const SeenOrder& o : parse_stream(e.port)) {
      if (o.error_beat || o.first_accept < 0) continue;
      OrderFields f = order_fields(o.bytes);
      if (!f.valid) continue;
      StoryOrders& s = stories[f.story_id];
      // an order that follows a cut one of the same story and rule is its replay
      bool replay = false;
      for (const SeenOrder& before : s.by_rule[f.rule]) replay |= before.cut;
      s.starts.push_back({e.base_period + o.first_accept, replay});
      s.by_rule[f.rule].push_back(o);
      if (o.bytes.size() > 25) s.tags.push_back(o.bytes[25]);
      if (o.cut) {
        s.cut++;
      } else {
        s.complete++;
        s.rules.push_back(f.rule);
        s.order_ids.push_back(f.order_id);
      }
      int64_t trigger = time.period_of(f.trigger_tod);
      int64_t latency = trigger < 0 ? -1 : e.base_period + o.first_accept - trigger;
      if (s.first_latency < 0 || (latency >= 0 && latency < s.first_latency)) s.first_latency = latency;
      int64_t end = e.base_period + o.first_present + static_cast<int64_t>((o.bytes.size() + 7) / 8);
      if (kill_period >= 0 && o.cut && e.base_period + o.first_present <= kill_period + 4 && end > kill_period) {
        kill_hit = true;
      }
    }
    if (kill_period >= 0) {
      for (size_t cycle = 0; cycle < e.port.size(); cycle++) {
        int64_t p = e.base_period + static_cast<int64_t>(cycle);
        if (e.port[cycle].valid && p >= kill_period) last_beat = p;
      }
    }
  }

  int met = 0;
  int checked = 0;
  int64_t kill_stop = -1;
  const ApplyCounts apply = count_apply(epochs);
  if (apply.commits > 0) {
    printf("RESULT %s headers at the apply cycle of %d commits: before %d+%d, at %d+%d, after %d+%d (line 0+1)\n",
           c.name.c_str(), apply.commits, apply.headers[0][0], apply.headers[0][1], apply.headers[1][0],
           apply.headers[1][1], apply.headers[2][0], apply.headers[2][1]);
  }
  if (apply.arm_writes > 0) {
    printf("RESULT %s releases of armed rules around the first fire cycle of %d ARM writes: before %d, at %d, "
           "after %d\n",
           c.name.c_str(), apply.arm_writes, apply.fires[0], apply.fires[1], apply.fires[2]);
  }
  std::vector<uint64_t> ordered;
  for (const std::string& text : c.expects) {
    std::istringstream in(text);
    std::string what;
    in >> what;
    checked++;
    bool ok = true;
    std::string seen;
    std::string text_short;           // for lines too long to print whole
    if (what == "version") {
      uint64_t sid = 0;
      std::string tag;
      in >> sid >> tag;
      int want = static_cast<int>(std::stoul(tag, nullptr, 16));
      const StoryOrders s = stories.count(sid) ? stories[sid] : StoryOrders();
      ok = !s.tags.empty();
      seen = "tags";
      for (int t : s.tags) {
        ok &= t == want;
        char text[8];
        snprintf(text, sizeof(text), " %02x", t);
        seen += text;
      }
      if (s.tags.empty()) seen = "no order";
    } else if (what == "order" || what == "cut" || what == "none" || what == "rules") {
      uint64_t sid = 0;
      in >> sid;
      const StoryOrders s = stories.count(sid) ? stories[sid] : StoryOrders();
      seen = std::to_string(s.complete) + " complete, " + std::to_string(s.cut) + " cut";
      if (what == "order") {
        int count = 1;
        in >> count;
        ok = s.complete == count;
        ordered.push_back(sid);
      } else if (what == "cut") {
        ok = s.complete == 0 && s.cut > 0;
      } else if (what == "none") {
        ok = s.complete == 0 && s.cut == 0;
      } else {
        std::vector<int> want;
        int rule;
        while (in >> rule) want.push_back(rule);
        ok = s.rules == want;
        seen = "rules";
        for (int r : s.rules) seen += " " + std::to_string(r);
      }
    } else if (what == "bytes") {
      int rule = 0;
      size_t length = 0;
      std::string hex;
      in >> rule >> length >> hex;
      std::vector<uint8_t> data;
      for (size_t i = 0; i + 1 < hex.size(); i += 2) data.push_back(static_cast<uint8_t>(std::stoul(hex.substr(i, 2), nullptr, 16)));
      uint64_t sid = 0;
      int sids = 0;
      int orders = 0;
      int missing = 0;
      int differ = 0;
      std::string first;
      while (in >> sid) {
        sids++;
        const auto it = stories.find(sid);
        const std::vector<SeenOrder> none;
        const std::vector<SeenOrder>& list =
            it != stories.end() && it->second.by_rule.count(rule) ? it->second.by_rule.at(rule) : none;
        if (list.empty()) {
          if (first.empty()) first = "story ID " + std::to_string(sid) + " has none";
          missing++;
        }
        for (const SeenOrder& o : list) {
          orders++;
          std::string why;
          if (!template_bytes_match(o, length, data, &why)) {
            if (first.empty() || differ == 0) {
              first = "story ID " + std::to_string(sid) + " order at line cycle " + std::to_string(o.first_accept) + " " + why;
            }
            differ++;
          }
        }
      }
      ok = missing == 0 && differ == 0;
      seen = std::to_string(orders) + " orders of " + std::to_string(sids) + " stories, " + std::to_string(missing) +
             " stories without one, " + std::to_string(differ) + " orders differ" + (first.empty() ? "" : ", first: " + first);
      text_short = "bytes " + std::to_string(rule) + " " + std::to_string(length) + " (" + std::to_string(sids) + " stories)";
    } else if (what == "order_ids") {
      uint64_t sid = 0;
      in >> sid;
      std::vector<uint64_t> want;
      std::string hex;
      while (in >> hex) want.push_back(std::stoull(hex, nullptr, 16));
      const StoryOrders s = stories.count(sid) ? stories[sid] : StoryOrders();
      ok = s.order_ids == want;
      seen = "client order IDs";
      for (uint64_t id : s.order_ids) seen += " " + hex64(id);
    } else if (what == "started") {
      size_t k = 0;
      std::string edge;
      int least = 0;
      int most = 0;
      int replays_least = 0;
      in >> k >> edge >> least >> most >> replays_least;
      int64_t at = k >= 1 && k <= commits.size() ? (edge == "from" ? commits[k - 1].first : commits[k - 1].second) : -1;
      int orders = 0;
      int replays = 0;
      int sids = 0;
      uint64_t sid = 0;
      while (in >> sid) {
        sids++;
        if (!stories.count(sid)) continue;
        for (const auto& start : stories[sid].starts) {
          if (start.first <= at) continue;
          orders++;
          replays += start.second;
        }
      }
      ok = at >= 0 && orders >= least && orders <= most && replays >= replays_least;
      seen = at < 0 ? "no commit " + std::to_string(k)
                    : std::to_string(orders) + " orders, " + std::to_string(replays) + " replays after line period " +
                          std::to_string(at);
      text_short = "started " + std::to_string(k) + " " + edge + " " + std::to_string(least) + " " +
                   std::to_string(most) + " " + std::to_string(replays_least) + " (" + std::to_string(sids) + " stories)";
      printf("RESULT %s orders of %d stories started after the %s of commit %zu: %d, replays %d\n", c.name.c_str(), sids,
             edge == "from" ? "issue" : "window", k, orders, replays);
    } else if (what == "late") {
      int64_t late = 0;
      for (uint64_t sid : ordered) {
        if (stories.count(sid) && stories[sid].first_latency != wtm::kN) {
          late++;
          if (late <= 4) {
            report->fail("use case: story ID " + std::to_string(sid) + " first order " +
                         std::to_string(stories[sid].first_latency) + " cycles after its trigger");
          }
        }
      }
      seen = std::to_string(late) + " late";
      ok = late == 0;
    } else if (what == "counter") {
      int index = 0;
      uint64_t value = 0;
      in >> index >> value;
      ok = index >= 0 && index < 32 && counters[index] == value;
      seen = std::to_string(index >= 0 && index < 32 ? counters[index] : 0);
    } else if (what == "commit_within") {
      size_t k = 0;
      int64_t cycles = 0;
      in >> k >> cycles;
      if (k < 1 || k > commits.size()) {
        ok = false;
        seen = "commit " + std::to_string(k) + " never issued";
      } else if (applied[k - 1] < 0) {
        ok = false;
        seen = "never applied, issued in line period " + std::to_string(commits[k - 1].first);
      } else {
        int64_t took = applied[k - 1] - commits[k - 1].first;
        ok = took <= cycles;
        seen = "applied " + std::to_string(took) + " line cycles after its issue";
      }
    } else if (what == "commit_after_verdict") {
      size_t k = 0;
      uint64_t sid = 0;
      int64_t from = 0;
      int64_t to = 0;
      in >> k >> sid >> from >> to;
      int64_t verdict = -1;
      for (const Epoch& e : epochs) {
        for (const wtm::StoryInfo& st : e.expected.stories) {
          if (st.story_id == sid && st.last_stamp >= 0) verdict = e.base_period + st.last_stamp + wtm::kVerdictAt;
        }
      }
      if (verdict < 0) {
        ok = false;
        seen = "no story with that ID and a verdict";
      } else if (k < 1 || k > commits.size()) {
        ok = false;
        seen = "commit " + std::to_string(k) + " never issued";
      } else if (applied[k - 1] < 0) {
        ok = false;
        seen = "never applied, issued " + std::to_string(commits[k - 1].first - verdict) + " line cycles after the verdict";
      } else {
        int64_t after = applied[k - 1] - verdict;
        ok = after >= from && after <= to;
        printf("RESULT %s commit %zu issued %lld and applied %lld line cycles after the verdict of story ID %llu\n",
               c.name.c_str(), k, static_cast<long long>(commits[k - 1].first - verdict), static_cast<long long>(after),
               static_cast<unsigned long long>(sid));
        seen = "issued " + std::to_string(commits[k - 1].first - verdict) + " and applied " + std::to_string(after) +
               " line cycles after the verdict";
      }
    } else if (what == "reloads") {
      int want = 0;
      in >> want;
      ok = reloads == want;
      seen = std::to_string(reloads);
    } else if (what == "kill_stop") {
      int64_t limit = 0;
      in >> limit;
      kill_stop = last_beat < 0 ? 0 : last_beat - kill_period;
      ok = kill_period >= 0 && kill_stop <= limit && kill_hit;
      seen = "last beat " + std::to_string(kill_stop) + " cycles after the kill cycle" +
             (kill_hit ? "" : ", no order was stopped");
    } else if (what == "apply_headers") {
      int lines[2] = {0, 0};
      ok = true;
      for (int k = 0; k < 3; k++) {
        ok &= apply.headers[k][0] + apply.headers[k][1] > 0;
        lines[0] += apply.headers[k][0];
        lines[1] += apply.headers[k][1];
      }
      ok &= lines[0] > 0 && lines[1] > 0;
      seen = "before " + std::to_string(apply.headers[0][0] + apply.headers[0][1]) + ", at " +
             std::to_string(apply.headers[1][0] + apply.headers[1][1]) + ", after " +
             std::to_string(apply.headers[2][0] + apply.headers[2][1]) + ", line 0 " + std::to_string(lines[0]) +
             ", line 1 " + std::to_string(lines[1]);
    } else if (what == "apply_fires") {
      ok = apply.fires[0] > 0 && apply.fires[1] > 0 && apply.fires[2] > 0;
      seen = "before " + std::to_string(apply.fires[0]) + ", at " + std::to_string(apply.fires[1]) + ", after " +
             std::to_string(apply.fires[2]);
    } else {
      ok = false;
      seen = "unknown expectation";
    }
    if (ok) {
      met++;
    } else {
      report->fail("use case expectation not met: " + (text_short.empty() ? text : text_short) + " (seen " + seen + ")");
    }
  }
  printf("RESULT %s expectations=%d met=%d", c.name.c_str(), checked, met);
  if (kill_stop >= 0) printf(" kill_to_stop=%lld", static_cast<long long>(kill_stop));
  printf("\n");
}

}  // namespace wtb
