#include "wt_expect.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <sstream>

namespace wtb {

namespace {

struct StoryOrders {
  int complete = 0;
  int cut = 0;
  std::vector<int> tags;              // byte 25 of every order that reached it
  std::vector<int> rules;             // of complete orders, in stream order
  int64_t first_latency = -1;         // of the earliest order, in line cycles
};

}  // namespace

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

void check_expectations(const Case& c, const std::vector<Epoch>& epochs, int64_t kill_period,
                        const std::array<uint64_t, 32>& counters, const TimeSource& time, int reloads,
                        Report* report) {
  if (c.expects.empty()) return;

  // orders of the DUT by story ID, and the last beat after the kill
  std::map<uint64_t, StoryOrders> stories;
  int64_t last_beat = -1;
  bool kill_hit = false;
  for (const Epoch& e : epochs) {
    for (const SeenOrder& o : parse_stream(e.port)) {
      if (o.error_beat || o.first_accept < 0) continue;
      OrderFields f = order_fields(o.bytes);
      if (!f.valid) continue;
      StoryOrders& s = stories[f.story_id];
      if (o.bytes.size() > 25) s.tags.push_back(o.bytes[25]);
      if (o.cut) {
        s.cut++;
      } else {
        s.complete++;
        s.rules.push_back(f.rule);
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
  std::vector<uint64_t> ordered;
  for (const std::string& text : c.expects) {
    std::istringstream in(text);
    std::string what;
    in >> what;
    checked++;
    bool ok = true;
    std::string seen;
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
    } else {
      ok = false;
      seen = "unknown expectation";
    }
    if (ok) {
      met++;
    } else {
      report->fail("use case expectation not met: " + text + " (seen " + seen + ")");
    }
  }
  printf("RESULT %s expectations=%d met=%d", c.name.c_str(), checked, met);
  if (kill_stop >= 0) printf(" kill_to_stop=%lld", static_cast<long long>(kill_stop));
  printf("\n");
}

}  // namespace wtb
