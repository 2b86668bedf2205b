#include <cstdio>

#include "wt_case.h"
#include "wt_check.h"

using namespace wtb;

int main(int argc, char** argv) {
  if (argc < 2) {
    printf("usage: %s CASE_FILE\n", argv[0]);
    return 2;
  }
  Case c;
  std::string error;
  if (!load_case(argv[1], &c, &error)) {
    printf("FAIL dryrun: %s\n", error.c_str());
    return 1;
  }
  TimeSource time;
  Epoch epoch;
  epoch.input.config = c.config;
  error = wtm::build_image(c.config.keywords, &epoch.input.image);
  if (!error.empty()) {
    printf("FAIL dryrun %s: image: %s\n", c.name.c_str(), error.c_str());
    return 1;
  }
  std::vector<int64_t> base(c.segments, -1);
  base[0] = 200;
  std::array<Mac, 2> macs = {Mac(&c.frames[0]), Mac(&c.frames[1])};
  int64_t period = 0;
  int64_t quiet = 0;
  for (; quiet < c.drain; period++) {
    bool busy = false;
    for (int l = 0; l < 2; l++) {
      wtm::RxBeat beat;
      if (macs[l].beat(period, base, true, &beat)) {
        epoch.input.rx[l].push_back(beat);
        busy = true;
      }
      macs[l].advance();
    }
    for (int s = 1; s < c.segments; s++) {
      if (base[s] < 0 && base[s - 1] >= 0 && macs[0].segment_done(s - 1) && macs[1].segment_done(s - 1)) {
        base[s] = period + 1000;
      }
    }
    bool more = !macs[0].done() || !macs[1].done();
    quiet = busy || more ? 0 : quiet + 1;
  }
  ReadyPattern pattern(c.tready_low_percent, c.tready_seed, c.tready_stall_at, c.tready_stall_cycles);
  std::vector<bool> ready(period);
  for (int64_t p = 0; p < period; p++) ready[p] = pattern.ready(p, base[0]);
  epoch.input.ord_ready = [&](int64_t cycle) { return static_cast<bool>(ready[cycle]); };
  epoch.input.tod = [&](int64_t cycle) { return time.tod(cycle); };
  epoch.input.end_cycle = period;
  epoch.input.config_from = 100;
  epoch.input.config_to = 150;
  epoch.input.config_applied = 120;
  if (c.kill_segment >= 0) epoch.input.kill_cycle = base[c.kill_segment] + c.kill_at;
  // loads with every group flipped, applied a little after the commit cycle and armed later
  for (const CaseLoad& l : c.loads) {
    if (l.commit_segment < 0 || base[l.commit_segment] < 0) continue;
    wtm::ConfigChange change;
    change.from = base[l.commit_segment] + l.commit_at + 10;
    change.to = change.from + 60;
    change.applied = change.from + 20;
    change.config = l.config;
    change.settings = (l.commit_bits >> 4) & 1;
    if ((l.commit_bits & 0xF) != 0xF) printf("NOTE dryrun flips every group of a commit with bits %x\n", l.commit_bits);
    error = wtm::build_image(l.config.keywords, &change.image);
    if (!error.empty()) {
      printf("FAIL dryrun %s: image of a load: %s\n", c.name.c_str(), error.c_str());
      return 1;
    }
    epoch.input.changes.push_back(change);
    if (l.arm) epoch.input.arm_writes.push_back({change.to + 5, change.to + 60, l.arm_words, change.to + 20});
  }
  epoch.expected = wtm::run_model(epoch.input);
  epoch.end_cycle = period;
  for (const wtm::OrdBeat& b : epoch.expected.stream) {
    PortBeat p;
    p.valid = b.valid;
    p.data = b.data;
    p.keep = b.keep;
    p.last = b.last;
    p.user = b.user;
    epoch.port.push_back(p);
  }
  for (int64_t p = 0; p < static_cast<int64_t>(epoch.port.size()); p++) epoch.port[p].accepted = epoch.port[p].valid && ready[p];
  Report report;
  check_stream(epoch, time, ready, &report);
  for (const std::string& e : epoch.expected.errors) report.fail("model: " + e);

  const wtm::ModelOutput& out = epoch.expected;
  printf("cycles %lld stories %zu orders %zu events %zu positions %lld max hits per beat %d per cycle %d\n",
         static_cast<long long>(period), out.stories.size(), out.orders.size(), out.events.size(),
         static_cast<long long>(out.positions_checked), out.max_hits_per_beat, out.max_hits_per_cycle);
  for (int i = 0; i < 30; i++) {
    if (out.counters[i]) printf("  %-16s %llu\n", wtm::counter_name(i), static_cast<unsigned long long>(out.counters[i]));
  }
  std::map<std::string, int> fates;
  for (const wtm::OrderInfo& o : out.orders) fates[o.fate]++;
  for (auto& f : fates) printf("  fate %-12s %d\n", f.first.c_str(), f.second);
  printf("RESULT %s model %s\n", c.name.c_str(), report.figures().c_str());
  for (const std::string& f : report.failures) printf("  %s\n", f.c_str());
  if (!report.failures.empty()) {
    printf("FAIL dryrun %s: %d failures\n", c.name.c_str(), report.count());
    return 1;
  }
  printf("PASS dryrun %s\n", c.name.c_str());
  return 0;
}
