#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <limits>
#include <map>
#include <set>
#include <functional>
#include <memory>
#include <string>

#include "Vwt_top.h"
#include "Vwt_top__Dpi.h"
#include "verilated.h"
#include "wt_case.h"
#include "wt_check.h"
#include "wt_cover.h"
#include "wt_pcie.h"
#include "wt_expect.h"

using namespace wtb;

namespace {

constexpr uint64_t kLinePs = 2560;
constexpr uint64_t kHostPs = 4000;
constexpr uint64_t kHostPhasePs = 700;   // host edges never meet line edges
constexpr uint64_t kIdValue = 0x5754325401000000ull;
constexpr int64_t kCountVisible = 4;     // a frame is counted from cycle t+4 of its tlast (Frame checks)
constexpr uint16_t kRequester = 0x0100;
constexpr uint16_t kCompleter = 0x0A00;
// FIFO ports as Verilator lays them out, in 32-bit words
constexpr int kFifoWords = static_cast<int>(sizeof(Vwt_top::h2c1) / sizeof(uint32_t));
const FifoLayout kFifo = FifoLayout::of_words(kFifoWords);

// BAR0
constexpr uint16_t kRegId = 0x0000;
constexpr uint16_t kRegControl = 0x0008;
constexpr uint16_t kRegStatus = 0x0010;
constexpr uint16_t kRegCommit = 0x0018;
constexpr uint16_t kRegCommitCount = 0x0020;
constexpr uint16_t kRegActive = 0x0028;
constexpr uint16_t kRegOrderId = 0x0030;
constexpr uint16_t kRegCaps = 0x0038;
constexpr uint16_t kRegKill = 0x0040;
constexpr uint16_t kRegLoader = 0x0048;
constexpr uint16_t kRegArm = 0x0080;
constexpr uint16_t kRegFilter = 0x0100;
constexpr uint16_t kRegCounter = 0x0200;
constexpr uint16_t kRegTwAddr = 0x0400;
constexpr uint16_t kRegTwData = 0x0408;
constexpr uint16_t kRegEventStatus = 0x0500;
constexpr uint16_t kRegEventData = 0x0508;

// BITS OF WIDE PORTS

template <typename W>
void put_bits(W& wide, int low, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

template <typename W>
uint64_t get_bits(const W& wide, int low, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    if ((wide[bit / 32] >> (bit % 32)) & 1) value |= uint64_t(1) << i;
  }
  return value;
}

// PCIE CONTROLLER

struct Completion {
  int status = 0;
  uint64_t data = 0;
};

struct Request {
  int kind = 0;                 // 0 MRd, 1 MWr
  uint16_t addr = 0;
  int dwords = 2;
  uint64_t data = 0;
  uint8_t first_be = 0xF;
  uint8_t last_be = 0xF;
  uint8_t bar = 0;
  uint8_t tag = 0;
  bool expect_completion = true;
  std::function<void(const Completion&)> done;
};

struct Step {
  enum Kind { kRequest, kBarrier, kCall, kWait } kind = kCall;
  Request request;
  std::function<void()> call;
  std::function<bool()> until;
};

class Harness;

class Host {
 public:
  std::deque<Step> program;
  std::deque<Request> queue;      // requests not yet presented
  std::deque<Request> waiting;    // reads accepted, completions pending in order
  bool presenting = false;
  Request current;
  uint8_t next_tag = 0;

  void clear() {
    program.clear();
    queue.clear();
    waiting.clear();
    presenting = false;
  }
  bool idle() const { return queue.empty() && waiting.empty() && !presenting; }
  void front(std::vector<Step> steps) {
    for (auto it = steps.rbegin(); it != steps.rend(); ++it) program.push_front(*it);
  }
};

Step write_step(uint16_t addr, uint64_t data, int dwords = 2) {
  Step s;
  s.kind = Step::kRequest;
  s.request.kind = 1;
  s.request.addr = addr;
  s.request.data = data;
  s.request.dwords = dwords;
  s.request.last_be = dwords == 2 ? 0xF : 0;
  s.request.expect_completion = false;
  return s;
}

Step read_step(uint16_t addr, std::function<void(const Completion&)> done, int dwords = 2) {
  Step s;
  s.kind = Step::kRequest;
  s.request.kind = 0;
  s.request.addr = addr;
  s.request.dwords = dwords;
  s.request.last_be = dwords == 2 ? 0xF : 0;
  s.request.done = std::move(done);
  return s;
}

Step call_step(std::function<void()> call) {
  Step s;
  s.kind = Step::kCall;
  s.call = std::move(call);
  return s;
}

Step wait_step(std::function<bool()> until) {
  Step s;
  s.kind = Step::kWait;
  s.until = std::move(until);
  return s;
}

Step barrier_step() {
  Step s;
  s.kind = Step::kBarrier;
  return s;
}

// counter deposits go through the bound probe, in its scope
svScope probe_scope = nullptr;

// HARNESS

class Harness {
 public:
  Harness(const Case& c, VerilatedContext* context) : case_(c), context_(context) {
    top_ = std::make_unique<Vwt_top>(context_, "top");
    macs_ = {Mac(&case_.frames[0], case_.mac_late), Mac(&case_.frames[1], case_.mac_late)};
    segment_base_.assign(case_.segments, -1);
    pattern_ = std::make_unique<ReadyPattern>(case_.tready_low_percent, case_.tready_seed, case_.tready_stall_at,
                                              case_.tready_stall_cycles);
    time_.step_ps = static_cast<uint64_t>(case_.tod_step_ps);
    if (!case_.dma.empty()) dma_ = std::make_unique<DmaHost>(case_.dma, 5, kFifo);
  }
  int run();
  void commit_applied();
  void arm_applied(const std::array<uint64_t, 4>& words);

 private:
  const Case& case_;
  VerilatedContext* context_;
  std::unique_ptr<Vwt_top> top_;
  std::array<Mac, 2> macs_ = {Mac(nullptr), Mac(nullptr)};
  std::unique_ptr<ReadyPattern> pattern_;
  TimeSource time_;
  wtm::Image image_;
  Report report_;
  Host host_;
  bool trace_ = getenv("WT_TRACE") != nullptr;

  // clocks and resets, periods counted from the first rising edge
  int64_t line_period_ = -1;
  int64_t host_period_ = -1;
  int64_t line_pin_low_until_ = 40;       // the pin rises in this line period
  int64_t host_pin_low_until_ = 10;
  int64_t line_reset_at_ = -1;            // pending mid-traffic resets, in line periods
  int64_t line_reset_length_ = 0;
  int64_t host_reset_at_ = -1;            // line period of the host reset assertion
  int64_t host_reset_length_ = 0;
  int64_t host_ready_from_ = -1;          // first host period out of reset
  int64_t line_ready_from_ = -1;          // first line period out of reset
  bool line_in_reset_ = true;
  bool host_in_reset_ = true;
  std::vector<std::pair<int64_t, int64_t>> host_reset_windows_;  // in line periods
  int host_epoch_ = 0;
  int line_resets_seen_ = 0;              // line resets since the last host reset
  int line_reset_events_ = 0;

  // traffic
  std::vector<int64_t> segment_base_;
  std::vector<Epoch> epochs_;
  std::array<bool, 2> mac_presented_{};
  std::array<wtm::RxBeat, 2> mac_beat_{};
  std::vector<bool> ready_;
  bool ord_ready_driven_ = true;
  int64_t kill_period_ = -1;
  int64_t kill_write_period_ = -1;        // KILL register write issued
  int reloads_done_ = 0;                  // commits of reloads seen by COMMIT_COUNT
  std::vector<ReloadSpan> reload_spans_;
  int64_t last_activity_ = 0;
  int64_t last_progress_ = 0;             // line period of the last accepted request or completion
  std::array<RxPortMonitor, 2> rx_monitors_ = {RxPortMonitor(0), RxPortMonitor(1)};
  std::array<bool, 2> rx_ready_seen_{};   // tready of the last sampled period, for a late MAC
  int resets_mid_frame_ = 0;              // line resets with a frame of either line cut
  int resets_between_frames_ = 0;
  int reset_segment_ = -1;                // segment of the latest line reset
  bool traffic_done_ = false;
  bool finished_ = false;
  bool events_paused_ = false;
  bool bar0_done_ = false;
  int config_epoch_ = -1;
  EventCheck events_;
  std::array<uint64_t, 32> counters_{};
  bool counters_read_ = false;
  std::vector<std::string> access_log_;
  std::unique_ptr<DmaHost> dma_;          // use case 5: PCIe controller and host memory

  // line domain
  void line_sample();
  void line_drive();
  // host domain
  void host_sample();
  void host_drive();
  void host_program();
  void complete(const Completion& completion, const Request& request);

  // scripts
  std::vector<Step> config_script(int segment);
  std::vector<Step> reload_script();

  // loads of other tables within an epoch: what each copy of a table group holds (-1 the reset
  // contents, 0 the case's tables, k load k) and the version bits, image group first
  enum LoadState { kLoadIdle, kLoadWriting, kLoadWritten, kCommitQueued, kCommitIssued, kLoadDone };
  std::vector<wtm::Config> sources_;
  std::vector<wtm::Image> source_images_;
  std::array<std::array<int, 2>, 4> copies_{};
  std::array<int, 4> versions_{};
  wtm::Settings settings_registers_;
  wtm::Settings active_settings_;
  std::vector<int> load_state_;
  std::vector<std::vector<std::array<uint64_t, 3>>> load_records_;  // kept for H2C0 with the commit
  int commits_counted_ = 0;               // commits of loads seen by COMMIT_COUNT

  // apply probe: commits and ARM writes in issue order, each waiting for the line period that
  // applies it
  struct ArmSink {
    std::array<uint64_t, 4> words;
    std::function<void(int64_t)> applied;
  };
  std::deque<std::function<void(int64_t)>> commit_sinks_;
  std::deque<ArmSink> arm_sinks_;
  int unexpected_commits_ = 0;
  void advance_loads();
  std::map<uint32_t, uint64_t> group_words(int source, int group) const;
  std::vector<Step> load_script(int k);
  std::vector<Step> commit_script(int k);
  std::vector<Step> arm_script(int k, int epoch_index);
  std::vector<Step> table_writes(const std::vector<wtm::TableRecord>& records);
  std::vector<Step> poll(uint16_t addr, std::function<bool(uint64_t)> good, const std::string& what,
                         std::function<void()> then);
  void event_loop();
  void final_script();
  void after_line_reset();
  void after_host_reset();
  void bar0_error_script();
  void dma_sample();
  void dma_drive();
  void dma_event_loop();
  std::vector<Step> bar_steps(std::vector<BarOp> ops);
  int dma_idle_polls_ = 0;
  int dma_events_at_ = 0;
  bool fifo_valid(const uint32_t* port) const { return get_bits(port, kFifo.valid(), 1) != 0; }
  void expect(bool ok, const std::string& text) {
    if (!ok) report_.fail(text);
  }
  bool line_ready() const { return !line_in_reset_ && line_period_ >= line_ready_from_; }
  bool host_ready() const { return !host_in_reset_ && host_period_ >= host_ready_from_; }
  Epoch& epoch() { return epochs_.back(); }
  void start_epoch(int64_t base);
  void check_capture_dropped(uint64_t read);
  void finish();

  // frame counters read through BAR0 during traffic, and the counters that take deposits
  struct CounterRead {
    int counter = 0;
    int dwords = 2;
    bool high = false;            // 4-byte read of bits 63:32
    int64_t from = 0;             // line period before the request, and of its completion
    int64_t done = 0;
    uint64_t value = 0;
  };
  struct Deposit {
    int counter = 0;
    int64_t period = 0;           // first line period that holds the deposited value
    uint32_t low = 0;
  };
  std::vector<CounterRead> counter_reads_;
  std::vector<Deposit> deposits_;
  std::array<std::vector<std::pair<int64_t, uint32_t>>, 2> counter_samples_;   // line period, low half
  void check_counter_samples();
  std::vector<Step> counter_read(int counter, int dwords, bool high);
  std::vector<Step> counter_stream(int counter, int64_t until);
  void schedule_counter_steps();
  void check_counter_reads();
  int64_t deposit_offset(int counter, int64_t period, int64_t* deposit_period);

  // every register after each reset, with other values written before it
  enum SweepPhase { kPowerUp, kAfterLineReset, kAfterHostReset };
  std::map<uint16_t, uint64_t> written_;              // other values written and not yet reset
  std::vector<std::pair<int, uint64_t>> host_sweep_counters_;
  uint64_t commit_written_ = 0;
  int sweep_reads_ = 0;
  int sweep_compared_ = 0;
  int sweep_mismatches_ = 0;
  std::vector<Step> register_sweep(SweepPhase phase);
  std::vector<Step> other_values(bool line_reset);
};

// APPLY PROBE
// The probe reports the cycle in which wt_csr_line pops a commit record (commit_go) or pulses
// arm, from the clock edge that ends it, before line_period_ advances. Versions, settings and the
// rule enable are registered on that edge, and the armed flags one edge later, so each is applied
// in the next line period.

void Harness::commit_applied() {
  if (commit_sinks_.empty()) {
    unexpected_commits_++;
    return;
  }
  commit_sinks_.front()(line_period_ + 1);
  commit_sinks_.pop_front();
}

// ARM writes of the configuration script are in place before traffic and wait for no cycle
void Harness::arm_applied(const std::array<uint64_t, 4>& words) {
  for (auto it = arm_sinks_.begin(); it != arm_sinks_.end(); ++it) {
    if (it->words != words) continue;
    it->applied(line_period_ + 1);
    arm_sinks_.erase(it);
    return;
  }
}

// LINE DOMAIN

void Harness::start_epoch(int64_t base) {
  Epoch e;
  e.base_period = base;
  e.input.config = wtm::Config();
  e.input.config.keywords = case_.config.keywords;  // image copies hold zeros until the reload
  e.input.config_from = std::numeric_limits<int64_t>::max() / 4;
  e.input.config_to = e.input.config_from;
  e.input.config_applied = e.input.config_from;
  epochs_.push_back(e);

  // the configuration script loads the case's tables into copy 1 and commits every flip
  for (int g = 0; g < 4; g++) {
    copies_[g] = {-1, 0};
    versions_[g] = 1;
  }
  settings_registers_ = case_.config.settings;
  active_settings_ = case_.config.settings;
}

void Harness::line_sample() {
  int64_t p = line_period_;
  bool ready_now = line_ready();
  if (static_cast<int64_t>(ready_.size()) <= p) ready_.resize(p + 1, true);
  ready_[p] = ord_ready_driven_;

  // rx ports are ready out of reset except in line cycle 0, and a beat transfers when tvalid and
  // tready are both high at the port
  bool rx_ready = ready_now && p > epoch().base_period;
  std::array<bool, 2> tready = {top_->rx0_tready != 0, top_->rx1_tready != 0};
  std::array<bool, 2> tvalid = {top_->rx0_tvalid != 0, top_->rx1_tvalid != 0};
  std::array<wtm::RxBeat, 2> pins{};
  pins[0] = {0, top_->rx0_tdata, top_->rx0_tkeep, top_->rx0_tlast != 0, top_->rx0_tuser != 0};
  pins[1] = {0, top_->rx1_tdata, top_->rx1_tkeep, top_->rx1_tlast != 0, top_->rx1_tuser != 0};
  for (int l = 0; l < 2; l++) {
    if (tready[l] != rx_ready) {
      expect(false, "rx" + std::to_string(l) + "_tready is " + std::to_string(tready[l]) + " in line period " +
                        std::to_string(p) + (ready_now ? ", out of reset" : ", in reset"));
    }
    rx_monitors_[l].sample(p, tvalid[l], tready[l], pins[l], &report_);
    rx_ready_seen_[l] = tready[l];
    if (tvalid[l] && tready[l] && !epochs_.empty()) {
      wtm::RxBeat beat = pins[l];
      beat.cycle = p - epoch().base_period;
      epoch().input.rx[l].push_back(beat);
      if (mac_presented_[l]) macs_[l].advance();
    }
    if (tvalid[l]) last_activity_ = p;
  }

  // with deposits, the low half of both frame counters in every line cycle
  if (!case_.deposits.empty() && probe_scope && !epochs_.empty() && ready_now) {
    svSetScope(probe_scope);
    for (int c = 0; c < 2; c++) counter_samples_[c].push_back({p, wt_tb_counter_low(c)});
  }

  // order port
  if (ready_now) {
    int64_t c = p - epoch().base_period;
    if (static_cast<int64_t>(epoch().port.size()) <= c) epoch().port.resize(c + 1);
    PortBeat& b = epoch().port[c];
    b.valid = top_->ord_tvalid;
    b.data = top_->ord_tdata;
    b.keep = top_->ord_tkeep;
    b.last = top_->ord_tlast;
    b.user = top_->ord_tuser;
    b.accepted = b.valid && ready_[p];
    if (b.valid) last_activity_ = p;
    if (trace_ && b.valid) {
      printf("trace ord period %lld cycle %lld data %016llx keep %02x last %d user %d ready %d\n",
             static_cast<long long>(p), static_cast<long long>(c), static_cast<unsigned long long>(b.data), b.keep,
             b.last, b.user, static_cast<int>(ready_[p]));
    }
  } else if (top_->ord_tvalid) {
    expect(false, "ord_tvalid high in line reset, line period " + std::to_string(p));
  }
}

void Harness::line_drive() {
  int64_t p = line_period_;

  // resets
  if (p == line_pin_low_until_) {
    top_->rst_line_n = 1;
    line_ready_from_ = p + 2;
  }
  if (p == line_ready_from_ && line_in_reset_) {
    line_in_reset_ = false;
    start_epoch(p);
    if (host_ready()) {
      line_resets_seen_++;
      line_reset_events_++;
    }
    if (!epochs_.empty() && epochs_.size() > 1) after_line_reset();
  }
  if (p == line_reset_at_) {
    top_->rst_line_n = 0;
    if (macs_[0].in_frame() || macs_[1].in_frame()) {
      resets_mid_frame_++;
    } else {
      resets_between_frames_++;
    }
    written_.erase(kRegKill);
    for (int w = 0; w < 4; w++) written_.erase(kRegArm + 8 * w);
    if (!line_in_reset_) epoch().end_cycle = p - epoch().base_period;
    line_in_reset_ = true;
    line_pin_low_until_ = p + line_reset_length_;
    line_reset_at_ = -1;
    events_paused_ = true;
    commit_sinks_.clear();
    arm_sinks_.clear();
  }
  if (p == host_reset_at_) {
    top_->rst_host_n = 0;
    for (auto it = written_.begin(); it != written_.end();) {
      bool line_register = it->first == kRegKill || (it->first >= kRegArm && it->first < kRegArm + 32);
      it = line_register ? std::next(it) : written_.erase(it);
    }
    host_in_reset_ = true;
    host_pin_low_until_ = host_period_ + 1 + host_reset_length_;
    host_reset_windows_.push_back({p, -1});
    host_reset_at_ = -1;
    host_.clear();
    host_epoch_++;
    commit_sinks_.clear();
    arm_sinks_.clear();
    if (dma_) dma_->host_reset();
  }
  if (p == kill_period_) top_->kill = 1;

  // scheduled resets of the case, once their segment has started
  for (const CaseReset& r : case_.resets) {
    if (segment_base_[r.segment] < 0 || p + 1 != segment_base_[r.segment] + r.at) continue;
    if (r.line) {
      line_reset_at_ = p + 1;
      line_reset_length_ = r.cycles;
      reset_segment_ = r.segment;
    } else {
      host_reset_at_ = p + 1;
      host_reset_length_ = r.cycles;
    }
  }
  schedule_counter_steps();
  if (case_.tod_step_segment >= 0 && segment_base_[case_.tod_step_segment] >= 0 && time_.step_period < 0) {
    time_.step_period = segment_base_[case_.tod_step_segment] + case_.tod_step_at;
  }
  advance_loads();
  for (const auto& r : case_.reloads) {
    if (segment_base_[r.first] >= 0 && p == segment_base_[r.first] + r.second) host_.front(reload_script());
  }
  if (case_.kill_write_segment >= 0 && segment_base_[case_.kill_write_segment] >= 0 && kill_write_period_ < 0 &&
      p == segment_base_[case_.kill_write_segment] + case_.kill_write_at) {
    kill_write_period_ = p;
    host_.front({write_step(kRegKill, 1)});
  }
  if (case_.kill_segment >= 0 && segment_base_[case_.kill_segment] >= 0 && kill_period_ < 0) {
    kill_period_ = segment_base_[case_.kill_segment] + case_.kill_at;
  }

  // MACs
  for (int l = 0; l < 2; l++) {
    wtm::RxBeat beat{};
    mac_presented_[l] = macs_[l].beat(p, segment_base_, rx_ready_seen_[l], &beat);
    mac_beat_[l] = beat;
  }
  top_->rx0_tvalid = mac_presented_[0];
  top_->rx0_tdata = mac_beat_[0].data;
  top_->rx0_tkeep = mac_beat_[0].keep;
  top_->rx0_tlast = mac_beat_[0].last;
  top_->rx0_tuser = mac_beat_[0].user;
  top_->rx1_tvalid = mac_presented_[1];
  top_->rx1_tdata = mac_beat_[1].data;
  top_->rx1_tkeep = mac_beat_[1].keep;
  top_->rx1_tlast = mac_beat_[1].last;
  top_->rx1_tuser = mac_beat_[1].user;

  ord_ready_driven_ = pattern_->ready(p, segment_base_[0]);
  top_->ord_tready = ord_ready_driven_;
  top_->tod = time_.tod(p);

  if (!traffic_done_ && macs_[0].done() && macs_[1].done() && segment_base_.back() >= 0 &&
      p > last_activity_ + case_.drain) {
    traffic_done_ = true;
  }
}

// HOST DOMAIN

void Harness::complete(const Completion& completion, const Request& request) {
  if (request.done) request.done(completion);
}

void Harness::host_sample() {
  bool ready_now = host_ready();
  // USE CASE 5 HOOK
  if (dma_) {
    if (ready_now) dma_sample();
    if (!ready_now && (get_bits(top_->rq, 380, 1) || fifo_valid(top_->h2c1.data()) || fifo_valid(top_->h2c2.data()) ||
                       fifo_valid(top_->h2c3.data()))) {
      expect(false, "rq or h2c valid in host reset, host period " + std::to_string(host_period_));
    }
  } else {
    // no DMA channel is started by these cases
    expect(get_bits(top_->rq, 380, 1) == 0, "rq.valid high while no DMA channel runs");
    expect(!fifo_valid(top_->h2c1.data()) && !fifo_valid(top_->h2c2.data()) && !fifo_valid(top_->h2c3.data()),
           "h2c valid high while no DMA channel runs");
  }
  if (!ready_now) {
    expect(!top_->rc_ready, "rc_ready high in host reset, host period " + std::to_string(host_period_));
    expect(!top_->c2h2_ready && !top_->c2h3_ready, "c2h ready high in host reset, host period " + std::to_string(host_period_));
  }
  if (!ready_now) {
    expect(!top_->cq_ready, "cq_ready high in host reset, host period " + std::to_string(host_period_));
    expect(get_bits(top_->cc, 341, 1) == 0, "cc.valid high in host reset");
    return;
  }

  // CQ
  if (host_.presenting && top_->cq_ready) {
    last_progress_ = line_period_;
    if (trace_) {
      printf("trace cq host period %lld kind %d addr %04x data %016llx\n", static_cast<long long>(host_period_),
             host_.current.kind, host_.current.addr, static_cast<unsigned long long>(host_.current.data));
    }
    if (host_.current.kind == 0 && host_.current.expect_completion) host_.waiting.push_back(host_.current);
    host_.presenting = false;
  }

  // CC, always ready
  if (get_bits(top_->cc, 341, 1)) {
    Completion completion;
    if (host_.waiting.empty()) {
      expect(false, "completion without a read, host period " + std::to_string(host_period_));
      return;
    }
    Request request = host_.waiting.front();
    host_.waiting.pop_front();
    last_progress_ = line_period_;
    int status = static_cast<int>(get_bits(top_->cc, 72, 3));
    int byte_count = static_cast<int>(get_bits(top_->cc, 59, 13));
    int lower = static_cast<int>(get_bits(top_->cc, 52, 7));
    int dwords = static_cast<int>(get_bits(top_->cc, 41, 11));
    int requester = static_cast<int>(get_bits(top_->cc, 25, 16));
    int completer = static_cast<int>(get_bits(top_->cc, 9, 16));
    int tag = static_cast<int>(get_bits(top_->cc, 1, 8));
    int keep = static_cast<int>(get_bits(top_->cc, 331, 8));
    bool sop = get_bits(top_->cc, 340, 1);
    bool eop = get_bits(top_->cc, 339, 1);
    completion.status = status;
    completion.data = get_bits(top_->cc, 75, 64);
    char where[64];
    snprintf(where, sizeof(where), "completion for read of 0x%04x: ", request.addr);
    bool supported = request.first_be == 0xF && request.bar == 0 &&
                     ((request.dwords == 1 && request.last_be == 0 && request.addr % 4 == 0) ||
                      (request.dwords == 2 && request.last_be == 0xF && request.addr % 8 == 0));
    expect(tag == request.tag && requester == kRequester, std::string(where) + "tag or requester ID");
    expect(completer == kCompleter, std::string(where) + "completer ID");
    expect(sop && eop, std::string(where) + "sop and eop");
    expect(get_bits(top_->cc, 0, 1) == 0, std::string(where) + "poisoned");
    if (supported) {
      expect(status == 0 && dwords == request.dwords && byte_count == 4 * request.dwords &&
                 lower == (request.addr & 0x7F) && keep == (request.dwords == 2 ? 3 : 1),
             std::string(where) + "status " + std::to_string(status) + " dwords " + std::to_string(dwords) +
                 " byte_count " + std::to_string(byte_count) + " lower_addr " + std::to_string(lower) + " dw_keep " +
                 std::to_string(keep));
      if (request.dwords == 1) completion.data &= 0xFFFFFFFFull;
    } else {
      expect(status == 1 && dwords == 0 && keep == 0 && byte_count == 4 * request.dwords,
             std::string(where) + "unsupported read, expected UR, seen status " + std::to_string(status) +
                 " dwords " + std::to_string(dwords) + " dw_keep " + std::to_string(keep) + " byte_count " +
                 std::to_string(byte_count));
    }
    complete(completion, request);
  }
}

void Harness::host_program() {

  if (!host_ready()) return;
  int budget = 16;
  while (!host_.program.empty() && budget-- > 0) {
    Step& s = host_.program.front();
    if (s.kind == Step::kRequest) {
      if (host_.queue.size() >= 4) return;
      Request r = s.request;
      r.tag = host_.next_tag++;
      host_.queue.push_back(r);
      host_.program.pop_front();
    } else if (s.kind == Step::kBarrier) {
      if (!host_.idle()) return;
      host_.program.pop_front();
    } else if (s.kind == Step::kWait) {
      if (!s.until()) return;
      host_.program.pop_front();
    } else {
      std::function<void()> call = s.call;
      host_.program.pop_front();
      call();
    }
  }
}

void Harness::host_drive() {
  int64_t q = host_period_;
  if (q == host_pin_low_until_) {
    top_->rst_host_n = 1;
    host_ready_from_ = q + 2;
  }
  if (q == host_ready_from_ && host_in_reset_) {
    host_in_reset_ = false;
    if (!host_reset_windows_.empty()) host_reset_windows_.back().second = line_period_;
    if (host_epoch_ == 0) {
      // first access in the first host cycle out of reset
      host_.program.push_back(read_step(kRegId, [this](const Completion& c) {
        access_log_.push_back("first access after power-up: ID " + hex64(c.data));
        expect(c.data == kIdValue, "ID read after power-up gave " + hex64(c.data));
      }));
      host_.program.push_back(wait_step([this] { return line_ready(); }));
      if (case_.reset_values_lead >= 0) {
        // the host domain left reset first, so a power-up LINE_RESET record has crossed by then
        host_.program.push_back(call_step([this] {
          int64_t until = host_period_ + 100;
          host_.front({wait_step([this, until] { return host_period_ >= until; })});
        }));
        for (Step& step : register_sweep(kPowerUp)) host_.program.push_back(step);
      }
      std::vector<Step> config = config_script(0);
      for (Step& s : config) host_.program.push_back(s);
      host_.program.push_back(call_step([this] { event_loop(); }));
    } else {
      after_host_reset();
    }
  }
  host_program();

  // present the next request
  if (host_ready() && !host_.presenting && !host_.queue.empty()) {
    host_.current = host_.queue.front();
    host_.queue.pop_front();
    host_.presenting = true;
  }
  auto& cq = top_->cq;
  for (int w = 0; w < 12; w++) cq[w] = 0;
  if (host_.presenting) {
    const Request& r = host_.current;
    put_bits(cq, 380, 1, 1);
    put_bits(cq, 379, 1, 1);
    put_bits(cq, 378, 1, 1);
    put_bits(cq, 370, 8, r.kind == 1 ? (r.dwords == 2 ? 3 : 1) : 0);
    if (r.kind == 1) put_bits(cq, 114, 64, r.dwords == 2 ? r.data : (r.data & 0xFFFFFFFFull));
    put_bits(cq, 111, 3, r.kind);
    put_bits(cq, 47, 64, 0xF0000000ull | r.addr);   // BAR0 at a host address, offset in bits 13:0
    put_bits(cq, 36, 11, r.dwords);
    put_bits(cq, 32, 4, r.first_be);
    put_bits(cq, 28, 4, r.last_be);
    put_bits(cq, 12, 16, kRequester);
    put_bits(cq, 4, 8, r.tag);
    put_bits(cq, 1, 3, r.bar);
  }
  top_->cc_ready = 1;
  if (dma_) dma_drive();
  if (dma_) top_->link = (top_->link & ~3u) | dma_->link_bits();
}

// USE CASE 5 HOOK
// The DMA ports go to the controller model; the H2C ports are checked against host memory.
void Harness::dma_sample() {
  dma_->pcie.sample(top_->rq.data(), top_->rq_ready, top_->rc.data(), top_->rc_ready, &top_->link);
  int64_t cycle = dma_->pcie.cycle();
  const uint32_t* sinks[3] = {top_->h2c1.data(), top_->h2c2.data(), top_->h2c3.data()};
  for (int k = 1; k < 4; k++) dma_->sink(k).sample(sinks[k - 1], cycle);
  const uint32_t* sources[2] = {top_->c2h2.data(), top_->c2h3.data()};
  bool ready[2] = {top_->c2h2_ready != 0, top_->c2h3_ready != 0};
  for (int j = 0; j < 2; j++) dma_->source(6 + j).sample(sources[j], ready[j], cycle);
  dma_->tick();
  for (const std::string& e : dma_->errors) report_.fail(e);
  dma_->errors.clear();
}

void Harness::dma_drive() {
  bool ready = false;
  uint32_t credit = 0;
  if (host_ready()) {
    dma_->pcie.drive(top_->rc.data(), &ready, &credit);
  } else {
    for (int w = 0; w < 11; w++) top_->rc[w] = 0;
  }
  top_->rq_ready = ready;
  top_->credit = credit;

  // FIFO ports for the coming cycle, numbered as the samples are; a C2H beat stays until taken
  int64_t cycle = dma_->pcie.cycle() + 1;
  bool up = host_ready();
  top_->h2c1_ready = dma_->sink(1).drive(cycle, up);
  top_->h2c2_ready = dma_->sink(2).drive(cycle, up);
  top_->h2c3_ready = dma_->sink(3).drive(cycle, up);
  uint32_t* sources[2] = {top_->c2h2.data(), top_->c2h3.data()};
  for (int j = 0; j < 2; j++) {
    FifoBeat beat;
    bool valid = up && dma_->source(6 + j).drive(cycle, &beat);
    write_beat(sources[j], kFifo, valid ? &beat : nullptr);
  }
}

// Event records from C2H0 buffers, buffers kept open, and at the end the capture buffer closed.
void Harness::dma_event_loop() {
  std::vector<Step> s;
  if (!dma_->started()) {
    for (const RegWrite& w : dma_->start()) s.push_back(write_step(w.addr, w.data));
  }
  for (const RegWrite& w : dma_->refill()) s.push_back(write_step(w.addr, w.data));
  for (Step& step : bar_steps(dma_->take_ops())) s.push_back(step);
  for (const DmaHost::Event& e : dma_->take_events()) {
    ReadEvent record;
    record.host_epoch = e.host_epoch;
    for (int w = 0; w < 7; w++) record.words[w] = e.words[w];
    events_.read.push_back(record);
  }
  auto count = std::make_shared<uint64_t>(0);
  s.push_back(read_step(kRegEventStatus, [count](const Completion& c) { *count = c.data & 0x1FF; }));
  s.push_back(barrier_step());
  s.push_back(call_step([this, count] {
    if (events_paused_) return;
    // The event FIFO drains at once into C2H0, so the end waits until no record has come for
    // five polls, longer than a quiet C2H0 buffer stays open.
    bool idle = *count == 0 && dma_->quiet() && dma_->events_seen == dma_events_at_ && dma_->settled() &&
                dma_->fifo_idle();
    dma_events_at_ = dma_->events_seen;
    dma_idle_polls_ = idle ? dma_idle_polls_ + 1 : 0;
    if (traffic_done_ && dma_idle_polls_ >= 5) {
      std::vector<Step> t;
      for (const RegWrite& w : dma_->close_buffers()) t.push_back(write_step(w.addr, w.data));
      // a channel that lost completions or got poisoned data ends halted, with its first cause
      for (int k : {dma_->drop_chan, dma_->poison_chan}) {
        if (k < 1) continue;
        t.push_back(read_step(static_cast<uint16_t>(0x1028 + 0x40 * k), [this, k](const Completion& c) {
          access_log_.push_back("H2C" + std::to_string(k) + " STATUS " + hex64(c.data));
          uint64_t cause = (c.data >> 8) & 0xF;
          expect((c.data & 3) == 3 && (cause == 2 || cause == 3),
                 "H2C" + std::to_string(k) + " not halted by its timeout or poisoned data: STATUS " + hex64(c.data));
        }));
      }
      // every other FIFO channel runs on, one sent an illegal keep halts with cause 8, and the
      // halts of the fault cases are checked where they happen
      std::vector<int> faulted = dma_->fault_chans();
      for (int k : {1, 2, 3, 6, 7}) {
        bool on = k < 4 ? dma_->sink_on(k) : dma_->source_on(k);
        if (!on || k == dma_->drop_chan || k == dma_->poison_chan) continue;
        if (std::find(faulted.begin(), faulted.end(), k) != faulted.end()) continue;
        std::string name = k < 4 ? "H2C" + std::to_string(k) : "C2H" + std::to_string(k - 4);
        t.push_back(read_step(static_cast<uint16_t>(0x1028 + 0x40 * k), [this, k, name](const Completion& c) {
          access_log_.push_back(name + " STATUS " + hex64(c.data));
          uint64_t cause = (c.data >> 8) & 0xF;
          if (k == dma_->bad_keep_chan) {
            expect((c.data & 3) == 3 && cause == 8, name + " not halted by the illegal keep: STATUS " + hex64(c.data));
          } else {
            expect((c.data & 3) != 3 && cause == 0, name + " halted or with a cause: STATUS " + hex64(c.data));
          }
        }));
      }
      t.push_back(wait_step([this, until = host_period_ + 2000] { return host_period_ >= until; }));
      t.push_back(call_step([this] {
        for (const DmaHost::Event& e : dma_->take_events()) {
          ReadEvent record;
          record.host_epoch = e.host_epoch;
          for (int w = 0; w < 7; w++) record.words[w] = e.words[w];
          events_.read.push_back(record);
        }
        std::vector<Step> last = bar_steps(dma_->final_ops());
        last.push_back(barrier_step());
        last.push_back(call_step([this] {
          for (const std::string& line : dma_->log) access_log_.push_back(line);
          final_script();
        }));
        host_.front(last);
      }));
      host_.front(t);
      return;
    }
    int64_t until = host_period_ + 200;
    host_.front({wait_step([this, until] { return host_period_ >= until; }), call_step([this] { event_loop(); })});
  }));
  host_.front(s);
}

// The host model's own accesses: faulted channels, the abort command and the MSI-X checks
std::vector<Step> Harness::bar_steps(std::vector<BarOp> ops) {
  std::vector<Step> s;
  for (BarOp& op : ops) {
    std::function<void(uint64_t)> done = op.done;
    if (op.kind == BarOp::kWrite) {
      s.push_back(write_step(op.addr, op.data));
    } else if (op.kind == BarOp::kRead) {
      s.push_back(read_step(op.addr, [done](const Completion& c) {
        if (done) done(c.data);
      }));
    } else if (op.kind == BarOp::kWait) {
      int64_t cycles = op.cycles;
      s.push_back(call_step([this, cycles] {
        int64_t until = host_period_ + cycles;
        host_.front({wait_step([this, until] { return host_period_ >= until; })});
      }));
    } else {
      s.push_back(barrier_step());
      s.push_back(call_step([done] {
        if (done) done(0);
      }));
    }
  }
  return s;
}

// SCRIPTS

std::vector<Step> Harness::poll(uint16_t addr, std::function<bool(uint64_t)> good, const std::string& what,
                                std::function<void()> then) {
  auto value = std::make_shared<uint64_t>(0);
  auto tries = std::make_shared<int>(0);
  std::vector<Step> steps;
  steps.push_back(read_step(addr, [value](const Completion& c) { *value = c.data; }));
  steps.push_back(barrier_step());
  steps.push_back(call_step([=] {
    if (good(*value)) {
      then();
      return;
    }
    if (++*tries > 2000) {
      report_.fail("timeout polling " + what + ", last value " + hex64(*value));
      finished_ = true;
      return;
    }
    int64_t until = host_period_ + 20;
    std::vector<Step> again = poll(addr, good, what, then);
    again.insert(again.begin(), wait_step([this, until] { return host_period_ >= until; }));
    host_.front(again);
  }));
  return steps;
}

// The same tables again into the shadow copies during traffic, then a commit that flips every
// version and applies the same settings, so the model's single configuration still holds.
std::vector<Step> Harness::reload_script() {
  std::vector<Step> s;
  size_t span = reload_spans_.size();
  reload_spans_.push_back({line_period_});
  std::vector<wtm::TableRecord> records = wtm::config_records(case_.config, image_);
  int last_table = -1;
  int last_addr = -2;
  for (const wtm::TableRecord& r : records) {
    if (r.table != last_table || r.addr != ((last_addr + 1) & 0xFFFF)) {
      s.push_back(write_step(kRegTwAddr, (uint64_t(r.table) << 16) | r.addr));
    }
    s.push_back(write_step(kRegTwData, r.data));
    last_table = r.table;
    last_addr = r.addr;
  }
  auto before = std::make_shared<uint64_t>(0);
  s.push_back(read_step(kRegCommitCount, [before](const Completion& c) { *before = c.data & 0xFFFFFFFF; }));
  s.push_back(barrier_step());
  s.push_back(call_step([this, span] {
    reload_spans_[span].commit_issued = line_period_;
    commit_sinks_.push_back([this, span](int64_t period) { reload_spans_[span].commit_applied = period; });
  }));
  s.push_back(write_step(kRegCommit, 0x1F));
  s.push_back(call_step([this, before, span] {
    auto done = [this, span] {
      reload_spans_[span].commit_seen = line_period_;
      reloads_done_++;
      access_log_.push_back("reload " + std::to_string(reloads_done_) + " committed by line period " +
                            std::to_string(line_period_));
    };
    host_.front(poll(kRegCommitCount, [before](uint64_t v) { return (v & 0xFFFFFFFF) > *before; },
                     "COMMIT_COUNT after a reload", done));
  }));
  return s;
}

// LOADS WITHIN AN EPOCH

std::vector<Step> Harness::table_writes(const std::vector<wtm::TableRecord>& records) {
  std::vector<Step> s;
  int last_table = -1;
  int last_addr = -2;
  for (const wtm::TableRecord& r : records) {
    if (r.table != last_table || r.addr != ((last_addr + 1) & 0xFFFF)) {
      s.push_back(write_step(kRegTwAddr, (uint64_t(r.table) << 16) | r.addr));
    }
    s.push_back(write_step(kRegTwData, r.data));
    last_table = r.table;
    last_addr = r.addr;
  }
  return s;
}

// Table words of one group as a source leaves them, keyed by table id and address. Map words
// are listed only where they differ from the default map.
std::map<uint32_t, uint64_t> Harness::group_words(int source, int group) const {
  static const wtm::Config empty;
  static const wtm::Image empty_image;
  const wtm::Config& config = source < 0 ? empty : sources_[source];
  const wtm::Image& image = source < 0 ? empty_image : source_images_[source];
  std::map<uint32_t, uint64_t> words;
  for (const wtm::TableRecord& r : wtm::config_records(config, image)) {
    int g = r.table == wtm::kTableMap ? 1 : r.table <= wtm::kTableOutput ? 0 : r.table == wtm::kTableRule ? 2 : 3;
    if (g == group) words[(uint32_t(r.table) << 16) | r.addr] = r.data;
  }
  return words;
}

// Starts a load once its cycle has come and the load before it is counted with its ARM writes,
// and issues a commit once its cycle has come and its load is written. A commit is never queued
// behind another load's writes, which would move its apply cycle.
void Harness::advance_loads() {
  if (case_.loads.empty() || !line_ready() || !host_ready() || config_epoch_ < 0) return;
  if (load_state_.empty()) {
    load_state_.assign(case_.loads.size(), kLoadIdle);
    load_records_.resize(case_.loads.size());
  }
  for (size_t k = 0; k < case_.loads.size(); k++) {
    const CaseLoad& l = case_.loads[k];
    int& state = load_state_[k];
    if (state == kLoadIdle) {
      if (k > 0 && load_state_[k - 1] < kLoadDone) return;
      if (segment_base_[l.segment] < 0 || line_period_ < segment_base_[l.segment] + l.at) return;
      state = kLoadWriting;
      host_.front(load_script(static_cast<int>(k)));
      return;
    }
    if (state == kLoadWriting) return;
    if (state == kLoadWritten) {
      if (l.commit_segment < 0 || segment_base_[l.commit_segment] < 0 ||
          line_period_ < segment_base_[l.commit_segment] + l.commit_at) {
        return;
      }
      state = kCommitQueued;
      host_.front(commit_script(static_cast<int>(k)));
      return;
    }
  }
}

// Writes into the shadow copy of each group that the load's commit flips only the words in
// which it differs from the load's tables, then the settings registers that change
std::vector<Step> Harness::load_script(int k) {
  const CaseLoad& l = case_.loads[k];
  int source = k + 1;
  std::vector<wtm::TableRecord> records;
  for (int g = 0; g < 4; g++) {
    if (!((l.commit_bits >> (3 - g)) & 1)) continue;
    int shadow = 1 - versions_[g];
    std::map<uint32_t, uint64_t> have = group_words(copies_[g][shadow], g);
    std::map<uint32_t, uint64_t> want = group_words(source, g);
    auto baseline = [](uint32_t key) {
      if ((key >> 16) != wtm::kTableMap) return uint64_t(0);
      int word = static_cast<int>(key & 0x1F);
      uint64_t data = 0;
      for (int i = 0; i < 8; i++) data |= uint64_t(wtm::default_map_entry(static_cast<uint8_t>(8 * word + i))) << (8 * i);
      return data;
    };
    std::set<uint32_t> keys;
    for (auto& item : have) keys.insert(item.first);
    for (auto& item : want) keys.insert(item.first);
    for (uint32_t key : keys) {
      uint64_t from = have.count(key) ? have[key] : baseline(key);
      uint64_t to = want.count(key) ? want[key] : baseline(key);
      if (from != to) records.push_back({static_cast<uint8_t>(key >> 16), static_cast<uint16_t>(key & 0xFFFF), to});
    }
    copies_[g][shadow] = source;
  }

  // USE CASE 5 HOOK: with tables over H2C0 the records go with the commit record
  std::vector<Step> s;
  if (dma_ && dma_->tables) {
    for (const wtm::TableRecord& r : records) load_records_[k].push_back({uint64_t(r.table), uint64_t(r.addr), r.data});
  } else {
    s = table_writes(records);
  }
  const wtm::Settings& want = l.config.settings;
  for (int i = 0; i < wtm::kFilters; i++) {
    uint64_t value = wtm::encode_filter(want.filter[i]);
    if (value != wtm::encode_filter(settings_registers_.filter[i])) s.push_back(write_step(kRegFilter + 8 * i, value));
  }
  uint64_t caps = wtm::encode_caps(want.story_cap, want.second_cap);
  if (caps != wtm::encode_caps(settings_registers_.story_cap, settings_registers_.second_cap)) {
    s.push_back(write_step(kRegCaps, caps));
  }
  if (want.order_id_base != settings_registers_.order_id_base) s.push_back(write_step(kRegOrderId, want.order_id_base));
  settings_registers_ = want;
  size_t count = records.size();
  s.push_back(call_step([this, k, count] {
    load_state_[k] = kLoadWritten;
    access_log_.push_back("load " + std::to_string(k + 1) + ": " + std::to_string(count) +
                          " table writes issued by line period " + std::to_string(line_period_));
    advance_loads();
  }));
  return s;
}

// The commit is issued just before its write (or the H2C0 doorbell of the records and the commit
// record) is queued, the probe gives its apply cycle, and back-to-back COMMIT_COUNT reads wait
// until it is counted
std::vector<Step> Harness::commit_script(int k) {
  const CaseLoad& l = case_.loads[k];
  int epoch_index = static_cast<int>(epochs_.size()) - 1;
  auto before = std::make_shared<uint64_t>(0);
  auto change_index = std::make_shared<size_t>(0);
  std::vector<Step> s;
  s.push_back(read_step(kRegCommitCount, [before](const Completion& c) { *before = c.data & 0xFFFFFFFF; }));
  s.push_back(barrier_step());
  s.push_back(call_step([this, k, epoch_index, change_index] {
    const CaseLoad& load = case_.loads[k];
    wtm::ConfigChange change;
    change.from = line_period_ - epochs_[epoch_index].base_period;
    change.to = std::numeric_limits<int64_t>::max() / 4;
    for (int g = 0; g < 4; g++) {
      if ((load.commit_bits >> (3 - g)) & 1) versions_[g] ^= 1;
    }
    auto active = [this](int g) -> const wtm::Config& {
      static const wtm::Config empty;
      int source = copies_[g][versions_[g]];
      return source < 0 ? empty : sources_[source];
    };
    int image_source = copies_[0][versions_[0]];
    change.config.keywords = active(0).keywords;
    change.image = image_source < 0 ? wtm::Image() : source_images_[image_source];
    change.config.map = active(1).map;
    change.config.rules = active(2).rules;
    change.config.templates = active(3).templates;
    change.settings = (load.commit_bits >> 4) & 1;
    if (change.settings) active_settings_ = settings_registers_;
    change.config.settings = active_settings_;
    *change_index = epochs_[epoch_index].input.changes.size();
    epochs_[epoch_index].input.changes.push_back(change);
    load_state_[k] = kCommitIssued;
    size_t index = *change_index;
    commit_sinks_.push_back([this, epoch_index, index](int64_t period) {
      epochs_[epoch_index].input.changes[index].applied = period - epochs_[epoch_index].base_period;
    });
  }));
  if (dma_ && dma_->tables) {
    s.push_back(call_step([this, k] {
      std::vector<Step> t;
      for (const RegWrite& w : dma_->load(load_records_[k], case_.loads[k].commit_bits)) {
        t.push_back(write_step(w.addr, w.data));
      }
      host_.front(t);
    }));
  } else {
    s.push_back(write_step(kRegCommit, l.commit_bits));
  }
  auto tries = std::make_shared<int>(0);
  auto poll = std::make_shared<std::function<void()>>();
  *poll = [this, k, epoch_index, before, change_index, tries, poll]() {
    auto value = std::make_shared<uint64_t>(0);
    std::vector<Step> t;
    t.push_back(read_step(kRegCommitCount, [value](const Completion& c) { *value = c.data & 0xFFFFFFFF; }));
    t.push_back(barrier_step());
    t.push_back(call_step([this, k, epoch_index, before, change_index, tries, poll, value] {
      if (*value <= *before) {
        // a commit with a bound in the case is no longer polled well past its bound
        int64_t bound = commit_bound(case_, k + 1);
        const Epoch& e = epochs_[epoch_index];
        if (bound >= 0 && line_period_ - e.base_period > e.input.changes[*change_index].from + bound + 2000) {
          access_log_.push_back("commit " + std::to_string(k + 1) + " not counted by line period " +
                                std::to_string(line_period_) + ", no longer polled");
          return;
        }
        if (++*tries > 20000) {
          report_.fail("commit of load " + std::to_string(k + 1) + " not counted after 20,000 reads");
          return;
        }
        host_.front({call_step(*poll)});
        return;
      }
      Epoch& e = epochs_[epoch_index];
      wtm::ConfigChange& change = e.input.changes[*change_index];
      change.to = line_period_ - e.base_period;
      commits_counted_++;
      access_log_.push_back("commit " + std::to_string(k + 1) + " issued in line cycle " + std::to_string(change.from) +
                            ", applied in " + std::to_string(change.applied) + ", counted by " +
                            std::to_string(change.to));
      printf("RESULT %s commit %d issue_to_apply=%lld issue_to_count=%lld\n", case_.name.c_str(), k + 1,
             static_cast<long long>(change.applied - change.from), static_cast<long long>(change.to - change.from + 1));
      if (case_.loads[k].arm) {
        host_.front(arm_script(k, epoch_index));
      } else {
        load_state_[k] = kLoadDone;
      }
    }));
    host_.front(t);
  };
  s.push_back(call_step(*poll));
  return s;
}

// Each written ARM word is one write with its own apply cycle
std::vector<Step> Harness::arm_script(int k, int epoch_index) {
  const std::array<uint64_t, 4> words = case_.loads[k].arm_words;
  auto first = std::make_shared<size_t>(0);
  std::vector<Step> s;
  s.push_back(call_step([this, epoch_index, first] { *first = epochs_[epoch_index].input.arm_writes.size(); }));
  for (int w = 0; w < 4; w++) {
    if (!words[w]) continue;
    s.push_back(call_step([this, epoch_index, words, w] {
      Epoch& e = epochs_[epoch_index];
      wtm::ArmWrite write;
      write.from = line_period_ - e.base_period;
      write.to = std::numeric_limits<int64_t>::max() / 4;
      write.words[w] = words[w];
      size_t index = e.input.arm_writes.size();
      e.input.arm_writes.push_back(write);
      arm_sinks_.push_back({write.words, [this, epoch_index, index](int64_t period) {
                              epochs_[epoch_index].input.arm_writes[index].applied =
                                  period - epochs_[epoch_index].base_period;
                            }});
    }));
    s.push_back(write_step(kRegArm + 8 * w, words[w]));
  }
  // a fire of a one-shot rule may clear the flag again before any read, so the load ends once
  // the probe has seen every write applied
  auto tries = std::make_shared<int>(0);
  auto wait = std::make_shared<std::function<void()>>();
  *wait = [this, k, epoch_index, first, tries, wait]() {
    Epoch& e = epochs_[epoch_index];
    bool all = true;
    for (size_t i = *first; i < e.input.arm_writes.size(); i++) all &= e.input.arm_writes[i].applied >= 0;
    if (!all) {
      if (++*tries > 1000) {
        report_.fail("ARM write of a load not applied after 20,000 host cycles");
        return;
      }
      int64_t until = host_period_ + 20;
      host_.front({wait_step([this, until] { return host_period_ >= until; }), call_step(*wait)});
      return;
    }
    for (size_t i = *first; i < e.input.arm_writes.size(); i++) {
      wtm::ArmWrite& write = e.input.arm_writes[i];
      write.to = line_period_ - e.base_period;
      access_log_.push_back("ARM write issued in line cycle " + std::to_string(write.from) + ", applied in " +
                            std::to_string(write.applied));
    }
    load_state_[k] = kLoadDone;
  };
  s.push_back(barrier_step());
  s.push_back(call_step(*wait));
  return s;
}

std::vector<Step> Harness::config_script(int segment) {
  std::vector<Step> s;
  auto epoch_ref = std::make_shared<int>(-1);
  s.push_back(call_step([this, epoch_ref] { *epoch_ref = static_cast<int>(epochs_.size()) - 1; }));
  s.push_back(read_step(kRegLoader, [this](const Completion& c) {
    expect((c.data & 1) == 1, "LOADER.DISCARD clear after a reset: " + hex64(c.data));
  }));
  s.push_back(write_step(kRegLoader, 2));
  s.push_back(read_step(kRegLoader, [this](const Completion& c) {
    expect(c.data == 0, "LOADER after RESUME: " + hex64(c.data));
  }));

  // tables, filters, caps and order ID
  std::vector<wtm::TableRecord> records = wtm::config_records(case_.config, image_);
  int last_table = -1;
  int last_addr = -2;
  bool by_dma = dma_ && dma_->tables;
  for (const wtm::TableRecord& r : records) {
    if (by_dma) break;
    if (r.table != last_table || r.addr != ((last_addr + 1) & 0xFFFF)) {
      s.push_back(write_step(kRegTwAddr, (uint64_t(r.table) << 16) | r.addr));
    }
    s.push_back(write_step(kRegTwData, r.data));
    last_table = r.table;
    last_addr = r.addr;
  }
  for (int i = 0; i < wtm::kFilters; i++) {
    s.push_back(write_step(kRegFilter + 8 * i, wtm::encode_filter(case_.config.settings.filter[i])));
  }
  s.push_back(write_step(kRegCaps, wtm::encode_caps(case_.config.settings.story_cap, case_.config.settings.second_cap)));
  s.push_back(write_step(kRegOrderId, case_.config.settings.order_id_base));
  s.push_back(read_step(kRegStatus, [this](const Completion& c) {
    expect((c.data & 0x1F) == 1, "STATUS before the commit: " + hex64(c.data));
  }));
  s.push_back(barrier_step());

  // commit
  s.push_back(call_step([this, epoch_ref] {
    int epoch_index = *epoch_ref;
    epochs_[epoch_index].input.config_from = line_period_ - epochs_[epoch_index].base_period;
    commit_sinks_.push_back([this, epoch_index](int64_t period) {
      epochs_[epoch_index].input.config_applied = period - epochs_[epoch_index].base_period;
    });
  }));
  if (by_dma) {
    // USE CASE 5 HOOK: the records and a commit record go over H2C0
    auto table = std::make_shared<std::vector<std::array<uint64_t, 3>>>();
    for (const wtm::TableRecord& r : records) table->push_back({uint64_t(r.table), uint64_t(r.addr), r.data});
    s.push_back(call_step([this, table] {
      std::vector<Step> t;
      if (!dma_->started()) {
        for (const RegWrite& w : dma_->start()) t.push_back(write_step(w.addr, w.data));
      }
      for (const RegWrite& w : dma_->load(*table)) t.push_back(write_step(w.addr, w.data));
      host_.front(t);
    }));
  } else {
    s.push_back(call_step([this] { commit_written_ = 0x1F; }));
    s.push_back(write_step(kRegCommit, 0x1F));
  }
  auto after_commit = [this, epoch_ref, segment] {
    int epoch_index = *epoch_ref;
    std::vector<Step> t;
    for (int w = 0; w < 4; w++) t.push_back(write_step(kRegArm + 8 * w, case_.config.arm[w]));
    auto arm = std::make_shared<std::array<uint64_t, 4>>();
    t.push_back(read_step(kRegActive, [this](const Completion& c) {
      expect(c.data == 0xF, "ACTIVE after the commit: " + hex64(c.data));
    }));
    t.push_back(read_step(kRegStatus, [this](const Completion& c) {
      expect((c.data & 0x1F) == 3, "STATUS after the commit: " + hex64(c.data));
    }));
    // ARM reads back through the crossing
    auto poll_arm = std::make_shared<std::function<void()>>();
    *poll_arm = [this, arm, epoch_index, segment, poll_arm]() {
      std::vector<Step> u;
      for (int w = 0; w < 4; w++) {
        u.push_back(read_step(kRegArm + 8 * w, [arm, w](const Completion& c) { (*arm)[w] = c.data; }));
      }
      u.push_back(barrier_step());
      u.push_back(call_step([this, arm, epoch_index, segment, poll_arm] {
        for (int w = 0; w < 4; w++) {
          if ((*arm)[w] != case_.config.arm[w]) {
            int64_t until = host_period_ + 20;
            host_.front({wait_step([this, until] { return host_period_ >= until; }), call_step(*poll_arm)});
            return;
          }
        }
        Epoch& e = epochs_[epoch_index];
        e.input.config_to = line_period_ - e.base_period;
        e.input.config = case_.config;
        segment_base_[segment] = line_period_ + 200;
        config_epoch_ = epoch_index;
        access_log_.push_back("configuration of epoch " + std::to_string(epoch_index) + " done at line period " +
                              std::to_string(line_period_) + ", applied in line cycle " +
                              std::to_string(e.input.config_applied) + ", segment " + std::to_string(segment) +
                              " starts in line cycle " + std::to_string(segment_base_[segment] - e.base_period));
      }));
      host_.front(u);
    };
    t.push_back(barrier_step());
    t.push_back(call_step(*poll_arm));
    host_.front(t);
  };
  for (Step& step : poll(kRegCommitCount, [](uint64_t v) { return (v & 0xFFFFFFFF) == 1; }, "COMMIT_COUNT",
                         after_commit)) {
    s.push_back(step);
  }
  return s;
}

void Harness::event_loop() {
  if (finished_) return;
  if (events_paused_) return;
  if (case_.bar0_errors && !bar0_done_) {
    bar0_done_ = true;
    bar0_error_script();
    return;
  }
  if (dma_) {
    dma_event_loop();
    return;
  }
  auto count = std::make_shared<uint64_t>(0);
  std::vector<Step> s;
  s.push_back(read_step(kRegEventStatus, [count](const Completion& c) { *count = c.data & 0x1FF; }));
  s.push_back(barrier_step());
  s.push_back(call_step([this, count] {
    if (events_paused_) return;
    std::vector<Step> t;
    int host_epoch = host_epoch_;
    for (uint64_t r = 0; r < *count; r++) {
      auto record = std::make_shared<ReadEvent>();
      record->host_epoch = host_epoch;
      for (int w = 0; w < 7; w++) {
        t.push_back(read_step(kRegEventData + 8 * w, [this, record, w, host_epoch](const Completion& c) {
          record->words[w] = c.data;
          if (w == 6 && host_epoch == host_epoch_) events_.read.push_back(*record);
        }));
      }
    }
    bool empty = *count == 0;
    t.push_back(barrier_step());
    t.push_back(call_step([this, empty] {
      if (traffic_done_ && empty) {
        final_script();
        return;
      }
      int64_t until = host_period_ + (empty ? 200 : 0);
      host_.front({wait_step([this, until] { return host_period_ >= until; }), call_step([this] { event_loop(); })});
    }));
    host_.front(t);
  }));
  host_.front(s);
}

void Harness::bar0_error_script() {
  std::vector<Step> s;
  Step ur = read_step(kRegId, [](const Completion&) {}, 1);
  ur.request.first_be = 0x3;
  s.push_back(ur);
  Step odd = read_step(0x0004, [](const Completion&) {}, 2);
  s.push_back(odd);
  s.push_back(read_step(0x0004, [this](const Completion& c) {
    expect(c.data == 0x57543254, "4-byte read of ID bits 63:32: " + hex64(c.data));
  }, 1));
  s.push_back(read_step(0x0600, [this](const Completion& c) { expect(c.data == 0, "unmapped offset reads " + hex64(c.data)); }));
  Step bad = write_step(kRegCaps, 0x12345678);
  bad.request.bar = 1;
  s.push_back(bad);
  s.push_back(read_step(kRegCaps, [this](const Completion& c) {
    expect(c.data == wtm::encode_caps(case_.config.settings.story_cap, case_.config.settings.second_cap),
           "CAPS after a discarded write: " + hex64(c.data));
  }));
  s.push_back(read_step(kRegStatus, [this](const Completion& c) {
    expect((c.data & 0x10) != 0, "BAD_ACCESS not set by a write to BAR 1: " + hex64(c.data));
  }));
  s.push_back(write_step(kRegStatus, 0x10));
  s.push_back(read_step(kRegStatus, [this](const Completion& c) {
    expect((c.data & 0x10) == 0, "BAD_ACCESS not cleared by W1C: " + hex64(c.data));
  }));
  s.push_back(barrier_step());
  s.push_back(call_step([this] { event_loop(); }));
  host_.front(s);
}

void Harness::after_line_reset() {
  // first access as soon as the line domain is out of reset, then the reload
  int segment = reset_segment_;
  std::vector<Step> s;
  s.push_back(read_step(kRegCommitCount, [this](const Completion& c) {
    access_log_.push_back("first access after the line reset: COMMIT_COUNT " + hex64(c.data));
    expect(c.data == 0, "COMMIT_COUNT after a line reset: " + hex64(c.data));
  }));
  s.push_back(read_step(kRegActive, [this](const Completion& c) {
    expect(c.data == 0, "ACTIVE after a line reset: " + hex64(c.data));
  }));
  s.push_back(read_step(kRegStatus, [this](const Completion& c) {
    expect((c.data & 0x7) == 1, "STATUS after a line reset: " + hex64(c.data));
  }));
  s.push_back(read_step(kRegCounter + 8 * wtm::kCntTreset, [this](const Completion& c) {
    expect(c.data == static_cast<uint64_t>(line_resets_seen_), "TRESET after a line reset: " + hex64(c.data));
  }));
  s.push_back(barrier_step());
  if (case_.reset_values_lead >= 0) {
    for (Step& step : register_sweep(kAfterLineReset)) s.push_back(step);
    // capture stays off for the traffic that follows
    s.push_back(write_step(kRegControl, 0));
    s.push_back(call_step([this] { written_.erase(kRegControl); }));
  }
  s.push_back(wait_step([this, segment] { return macs_[0].segment_done(segment) && macs_[1].segment_done(segment); }));
  s.push_back(call_step([this, segment] {
    std::vector<Step> config = config_script(segment + 1);
    config.push_back(call_step([this] {
      events_paused_ = false;
    }));
    host_.front(config);
  }));
  // wait for the configuration to finish, then resume the events
  host_.program.clear();
  host_.front(s);
  host_.program.push_back(wait_step([this, segment] {
    return !events_paused_ && segment + 1 < static_cast<int>(segment_base_.size()) && segment_base_[segment + 1] >= 0;
  }));
  host_.program.push_back(call_step([this] { event_loop(); }));
}

void Harness::after_host_reset() {
  line_resets_seen_ = 0;
  std::vector<Step> s;
  s.push_back(read_step(kRegId, [this](const Completion& c) {
    access_log_.push_back("first access after the host reset: ID " + hex64(c.data));
    expect(c.data == kIdValue, "ID read after a host reset gave " + hex64(c.data));
  }));
  if (case_.reset_values_lead >= 0) {
    for (Step& step : register_sweep(kAfterHostReset)) s.push_back(step);
  }
  s.push_back(read_step(kRegLoader, [this](const Completion& c) {
    expect((c.data & 1) == 1, "LOADER.DISCARD after a host reset: " + hex64(c.data));
  }));
  s.push_back(write_step(kRegLoader, 2));
  s.push_back(read_step(kRegStatus, [this](const Completion& c) {
    expect((c.data & 0x1F) == 3, "STATUS after a host reset: " + hex64(c.data));
  }));
  s.push_back(read_step(kRegCommitCount, [this](const Completion& c) {
    expect(c.data == 1, "COMMIT_COUNT after a host reset: " + hex64(c.data));
  }));
  s.push_back(read_step(kRegCounter + 8 * wtm::kCntTreset, [this](const Completion& c) {
    expect(c.data == 0, "TRESET after a host reset: " + hex64(c.data));
  }));
  if (written_.count(kRegKill)) {
    // the kill state set before the reset is cleared again for the end of the test
    s.push_back(write_step(kRegKill, 2));
    s.push_back(call_step([this] { written_.erase(kRegKill); }));
    for (Step& step : poll(kRegKill, [](uint64_t v) { return (v & 1) == 0; }, "KILL after its clear", [] {})) {
      s.push_back(step);
    }
  }
  s.push_back(barrier_step());
  s.push_back(call_step([this] { event_loop(); }));
  host_.front(s);
}

void Harness::final_script() {
  std::vector<Step> s;
  for (int i = 0; i < 32; i++) {
    s.push_back(read_step(kRegCounter + 8 * i, [this, i](const Completion& c) { counters_[i] = c.data; }));
  }
  s.push_back(read_step(kRegStatus, [this](const Completion& c) {
    expect((c.data & 0x1F) == 3, "STATUS at the end: " + hex64(c.data));
  }));
  s.push_back(read_step(kRegKill, [this](const Completion& c) {
    bool killed = case_.kill_segment >= 0 || case_.kill_write_segment >= 0;
    expect((c.data & 1) == (killed ? 1u : 0u), "KILL at the end: " + hex64(c.data));
  }));
  s.push_back(barrier_step());
  s.push_back(call_step([this] {
    counters_read_ = true;
    finished_ = true;
  }));
  host_.front(s);
}

// FRAME COUNTERS DURING TRAFFIC

// One read of a line counter through BAR0, kept with the line periods around it
std::vector<Step> Harness::counter_read(int counter, int dwords, bool high) {
  auto from = std::make_shared<int64_t>(0);
  std::vector<Step> s;
  s.push_back(call_step([this, from] { *from = line_period_; }));
  uint16_t addr = static_cast<uint16_t>(kRegCounter + 8 * counter + (high ? 4 : 0));
  s.push_back(read_step(addr, [this, counter, dwords, high, from](const Completion& c) {
    CounterRead r;
    r.counter = counter;
    r.dwords = dwords;
    r.high = high;
    r.from = *from;
    r.done = line_period_;
    r.value = c.data;
    counter_reads_.push_back(r);
  }, dwords));
  return s;
}

// 8-byte reads one after another until the line period given
std::vector<Step> Harness::counter_stream(int counter, int64_t until) {
  std::vector<Step> s = counter_read(counter, 2, false);
  s.push_back(barrier_step());
  s.push_back(call_step([this, counter, until] {
    if (line_period_ < until) host_.front(counter_stream(counter, until));
  }));
  return s;
}

// Reads of the frame counters before each line reset, deposits with their reads, and other
// register values before each reset
void Harness::schedule_counter_steps() {
  int64_t p = line_period_;
  for (const CaseReset& r : case_.resets) {
    int64_t base = segment_base_[r.segment];
    if (base < 0) continue;
    if (r.line && case_.counter_read_lead > 0 && p == base + r.at - case_.counter_read_lead) {
      std::vector<Step> s;
      for (int counter : {0, 1, 8, 9}) {   // RX_FRAMES0, RX_FRAMES1, FCS_BAD0, FCS_BAD1
        for (Step& step : counter_read(counter, 2, false)) s.push_back(step);
      }
      host_.front(s);
    }
    if (case_.reset_values_lead > 0 && p == base + r.at - case_.reset_values_lead) host_.front(other_values(r.line));
  }
  for (const CaseDeposit& d : case_.deposits) {
    int64_t base = segment_base_[d.segment];
    if (base < 0) continue;
    auto exact = [this, d] {
      std::vector<Step> s;
      for (Step& step : counter_read(d.counter, 2, false)) s.push_back(step);
      for (Step& step : counter_read(d.counter, 1, false)) s.push_back(step);
      for (Step& step : counter_read(d.counter, 1, true)) s.push_back(step);
      return s;
    };
    if (p == base + d.at - 300) host_.front(exact());
    if (p == base + d.at) {
      // between clock edges, so the value is in place for the whole of this period
      svSetScope(probe_scope);
      wt_tb_deposit_counter(d.counter, d.low);
      deposits_.push_back({d.counter, p, d.low});
      host_.front(exact());
    }
    if (p == base + d.at + d.reads_from) host_.front(counter_stream(d.counter, base + d.at + d.reads_to));
    if (p == base + d.at + d.reads_to + 300) host_.front(exact());
  }
}

// What a deposit added to a counter beyond the frames counted: the offset that holds in a period,
// and the period of the deposit it comes from (-1 before any)
int64_t Harness::deposit_offset(int counter, int64_t period, int64_t* deposit_period) {
  int64_t offset = 0;
  *deposit_period = -1;
  for (const Deposit& d : deposits_) {
    if (d.counter != counter || d.period > period) continue;
    const Epoch& ep = epochs_.back();
    int64_t counted = frames_counted(ep, d.counter, d.period - kCountVisible + 1 - ep.base_period, false);
    uint64_t before = static_cast<uint64_t>(counted + offset);
    uint64_t after = (before & ~0xFFFFFFFFull) | d.low;
    offset = static_cast<int64_t>(after) - counted;
    *deposit_period = d.period;
  }
  return offset;
}

// Each read returns a value the counter held between the request and its completion, and a frame
// is in the count from kCountVisible cycles after its tlast transferred, no sooner and no later.
void Harness::check_counter_reads() {
  int exact = 0;
  int at_carry = 0;
  int deposited_reads = 0;
  for (const CounterRead& r : counter_reads_) {
    // the epoch of the read, which must not straddle a line reset
    const Epoch* ep = nullptr;
    for (const Epoch& e : epochs_) {
      if (r.from >= e.base_period && r.done < e.base_period + e.end_cycle) ep = &e;
    }
    std::string what = std::string(wtm::counter_name(r.counter)) + " read in line periods " + std::to_string(r.from) +
                       " to " + std::to_string(r.done);
    if (!ep) {
      report_.fail("counter read across a line reset: " + what);
      continue;
    }
    int line = r.counter == wtm::kCntRxFrames0 || r.counter == wtm::kCntRxFrames0 + 1 ? r.counter - wtm::kCntRxFrames0
                                                                                      : r.counter - wtm::kCntFcsBad0;
    bool fcs = r.counter >= wtm::kCntFcsBad0;
    int64_t from_deposit = -1;
    int64_t done_deposit = -1;
    int64_t offset = deposit_offset(r.counter, r.from, &from_deposit);
    int64_t offset_done = deposit_offset(r.counter, r.done, &done_deposit);
    if (from_deposit != done_deposit) {
      report_.fail("counter read across a deposit: " + what);
      continue;
    }
    if (done_deposit >= 0) deposited_reads++;
    int64_t visible_from = r.from - kCountVisible + 1 - ep->base_period;
    int64_t visible_done = r.done - kCountVisible + 1 - ep->base_period;
    uint64_t low = static_cast<uint64_t>(frames_counted(*ep, line, visible_from, fcs) + offset);
    uint64_t high = static_cast<uint64_t>(frames_counted(*ep, line, visible_done, fcs) + offset_done);
    bool good;
    if (r.dwords == 2) {
      good = r.value >= low && r.value <= high;
      if (good && (r.value & 0xFFFFFFFFull) == 0 && r.value > low && r.value < high) at_carry++;
    } else if (r.high) {
      good = r.value >= (low >> 32) && r.value <= (high >> 32);
    } else {
      good = false;
      for (uint64_t v = low; v <= high && !good; v++) good = (v & 0xFFFFFFFFull) == r.value;
    }
    if (low == high && good) exact++;
    if (!good) {
      report_.fail("counter " + what + (r.dwords == 2 ? "" : r.high ? ", bits 63:32," : ", bits 31:0,") + " gave " +
                   hex64(r.value) + ", frames counted give " + hex64(low) + " to " + hex64(high));
    }
  }
  if (!case_.deposits.empty()) {
    check_counter_samples();
    uint64_t last = 0;
    for (const CounterRead& r : counter_reads_) {
      if (r.dwords == 2) last = r.value;
    }
    printf("RESULT %s deposits=%zu counter_reads=%d exact=%d reads_at_carry=%d last_read=%s\n", case_.name.c_str(),
           deposits_.size(), deposited_reads, exact, at_carry, hex64(last).c_str());
    if (deposits_.size() != case_.deposits.size()) report_.fail("deposits made " + std::to_string(deposits_.size()));
    if (at_carry == 0) report_.fail("no counter read returned the value of the cycle after a carry");
  } else if (!counter_reads_.empty()) {
    printf("RESULT %s frame counter reads=%zu exact=%d\n", case_.name.c_str(), counter_reads_.size(), exact);
  }
}

// The low half of each frame counter in every line cycle of an epoch, as the probe read it,
// against the frames whose count is due by then and the values deposited.
void Harness::check_counter_samples() {
  uint64_t samples = 0;
  uint64_t wrong = 0;
  uint64_t moves = 0;
  for (int c = 0; c < 2; c++) {
    const Epoch* ep = nullptr;
    std::vector<int64_t> tlast;
    uint32_t previous = 0;
    for (const auto& item : counter_samples_[c]) {
      int64_t p = item.first;
      const Epoch* at = nullptr;
      for (size_t e = 0; e < epochs_.size(); e++) {
        const Epoch& x = epochs_[e];
        if (p >= x.base_period && (e + 1 == epochs_.size() || p < x.base_period + x.end_cycle)) at = &x;
      }
      if (!at) continue;
      if (at != ep) {
        ep = at;
        tlast = counted_tlasts(*ep, c, false);
      }
      int64_t deposit = -1;
      int64_t offset = deposit_offset(c, p, &deposit);
      int64_t due = p - kCountVisible - ep->base_period;   // the latest tlast in the count
      int64_t counted = std::upper_bound(tlast.begin(), tlast.end(), due) - tlast.begin();
      uint32_t expected = static_cast<uint32_t>(counted + offset);
      samples++;
      if (item.second != previous) moves++;
      previous = item.second;
      if (item.second != expected) {
        if (wrong < 4) {
          report_.fail(std::string(wtm::counter_name(c)) + " low half " + hex64(item.second) + " in line period " +
                       std::to_string(p) + ", the frames with tlast up to " + std::to_string(kCountVisible) +
                       " cycles earlier give " + hex64(expected));
        }
        wrong++;
      }
    }
  }
  printf("RESULT %s frame counters read by the probe in %llu line cycles, %llu changes, %llu wrong, count due %lld "
         "cycles after tlast\n",
         case_.name.c_str(), static_cast<unsigned long long>(samples), static_cast<unsigned long long>(moves),
         static_cast<unsigned long long>(wrong), static_cast<long long>(kCountVisible));
  if (wrong > 4) report_.fail(std::to_string(wrong) + " line cycles with a frame counter off its due value");
  if (samples == 0) report_.fail("no frame counter sample from the probe");
}

// REGISTER SWEEPS

// Other values in every writable register, then the line-domain ones read back so that the
// reset clears values that have landed
std::vector<Step> Harness::other_values(bool line_reset) {
  std::vector<Step> s;
  for (const RegisterSlot& r : register_slots()) {
    if (!r.writable) continue;
    uint64_t value = other_value(r);
    s.push_back(write_step(r.addr, value, r.dwords));
    s.push_back(call_step([this, r, value] { written_[r.addr] = value; }));
  }
  for (Step& step : poll(kRegKill, [](uint64_t v) { return (v & 1) == 1; }, "KILL after a set", [] {})) s.push_back(step);
  for (int w = 0; w < 4; w++) {
    s.push_back(read_step(kRegArm + 8 * w, [this, w](const Completion& c) {
      expect(c.data == written_[kRegArm + 8 * w], "ARM" + std::to_string(w) + " before a reset: " + hex64(c.data));
    }));
  }
  s.push_back(call_step([this, line_reset] {
    access_log_.push_back(std::string("other values written before the ") + (line_reset ? "line" : "host") +
                          " reset by line period " + std::to_string(line_period_));
  }));
  return s;
}

std::vector<Step> Harness::register_sweep(SweepPhase phase) {
  static const char* const kPhaseNames[] = {"power-up", "the line reset", "the host reset"};
  std::string after = std::string(" after ") + kPhaseNames[phase];
  auto records = std::make_shared<uint64_t>(0);
  std::vector<Step> s;
  for (const RegisterSlot& r : register_slots()) {
    s.push_back(read_step(r.addr, [this, r, phase, after, records](const Completion& c) {
      sweep_reads_++;
      uint64_t value = c.data;
      bool compare = true;
      uint64_t want = r.reset;
      bool host_kept = phase == kAfterLineReset && r.domain == RegisterSlot::kHost;
      bool line_kept = phase == kAfterHostReset && r.domain == RegisterSlot::kLine;
      if (r.addr == kRegStatus) {
        // LINE_READY, and RULES_ENABLED while the commit before a host reset stands
        want = phase == kAfterHostReset ? 3 : 1;
      } else if (r.addr == kRegCommit && phase == kAfterLineReset) {
        want = commit_written_;
      } else if (r.addr == kRegCommitCount && line_kept) {
        want = 1;
      } else if (r.addr == kRegActive && line_kept) {
        want = 0xF;
      } else if ((host_kept || line_kept) && written_.count(r.addr)) {
        want = written_[r.addr];
      } else if (r.domain == RegisterSlot::kCounter) {
        int i = (r.addr - kRegCounter) / 8;
        if (i == wtm::kCntTreset) {
          want = static_cast<uint64_t>(line_resets_seen_);
        } else if (i < wtm::kCntTreset && phase == kAfterHostReset) {
          host_sweep_counters_.push_back({i, value});
          compare = false;
        }
      } else if (r.addr == kRegEventStatus) {
        // the LINE_RESET record of the line reset waits, or none after a host reset
        want = phase == kAfterHostReset ? 0 : 1;
        *records = value;
      } else if (r.domain == RegisterSlot::kEvent) {
        // only the kind of a waiting LINE_RESET record is given for every field
        if (*records > 0 && r.addr == kRegEventData) {
          want = uint64_t(wtm::kEvLineReset) << 59;
          value &= uint64_t(0x1F) << 59;
        } else if (*records > 0) {
          compare = false;
        }
      }
      if (!compare) return;
      sweep_compared_++;
      if (value != want) {
        sweep_mismatches_++;
        report_.fail("register " + r.name + after + " reads " + hex64(value) + ", expected " + hex64(want));
      }
    }, r.dwords));
  }
  s.push_back(barrier_step());
  s.push_back(call_step([this, after] {
    access_log_.push_back("every register read" + after + " by line period " + std::to_string(line_period_));
  }));
  return s;
}

// RUN

// Capture stays off, so only stories that win while the host domain is in reset count. The
// line domain sees that reset through a crossing, so stories near its edges may count or not.
void Harness::check_capture_dropped(uint64_t read) {
  const int64_t margin = 16;
  uint64_t least = 0;
  uint64_t most = 0;
  const Epoch& ep = epochs_.back();
  for (const wtm::StoryInfo& st : ep.expected.stories) {
    int64_t p = ep.base_period + st.header_stamp + 2;
    for (auto& w : host_reset_windows_) {
      int64_t end = w.second < 0 ? line_period_ : w.second;
      least += p >= w.first + margin && p <= end - margin;
      most += p >= w.first - margin && p <= end + margin;
    }
  }
  if (read < least || read > most) {
    report_.fail("counter CAPTURE_DROPPED is " + std::to_string(read) + ", stories won during the host reset " +
                 std::to_string(least) + " to " + std::to_string(most));
  }
}

void Harness::finish() {
  // model of every epoch
  for (size_t e = 0; e < epochs_.size(); e++) {
    Epoch& ep = epochs_[e];
    if (e + 1 == epochs_.size()) ep.end_cycle = line_period_ - ep.base_period;
    int64_t base = ep.base_period;
    ep.input.ord_ready = [this, base](int64_t c) {
      int64_t p = base + c;
      return p >= 0 && p < static_cast<int64_t>(ready_.size()) ? static_cast<bool>(ready_[p]) : true;
    };
    ep.input.tod = [this, base](int64_t c) { return time_.tod(base + c); };
    ep.input.end_cycle = ep.end_cycle;
    ep.input.image = image_;
    if (ep.input.config_from > ep.end_cycle) {
      // no commit in this epoch: the image copies hold zeros
      ep.input.image = wtm::Image();
    }
    if (kill_period_ >= 0 && kill_period_ >= base) ep.input.kill_cycle = kill_period_ - base;
    if (kill_write_period_ >= 0 && kill_write_period_ >= base) {
      // the crossing latency is not specified: take the first arrival the stream agrees with
      int64_t arrival = fit_register_kill(&ep, kill_write_period_ - base, 400);
      if (arrival < 0) {
        report_.fail("no arrival of the KILL register write within 400 cycles fits the stream");
      } else {
        kill_period_ = base + arrival - 3;
        printf("RESULT %s kill_register_to_active=%lld\n", case_.name.c_str(),
               static_cast<long long>(arrival - (kill_write_period_ - base)));
      }
    }
    ep.expected = wtm::run_model(ep.input);
    if (trace_) {
      for (const wtm::StoryInfo& st : ep.expected.stories) {
        printf("trace story %d lane %d feed %d seq %llu id %016llx header %lld symbols %d", st.serial, st.lane, st.feed,
               static_cast<unsigned long long>(st.seq), static_cast<unsigned long long>(st.story_id),
               static_cast<long long>(st.header_stamp), st.symbols);
        for (const auto& h : st.hit_list) printf(" [pos %lld kw %lld stamp %lld]", (long long)h[0], (long long)h[1], (long long)h[2]);
        printf("\n");
      }
      for (const wtm::Event& ev : ep.expected.events) printf("trace model event %s\n", ev.text().c_str());
      for (const ReadEvent& r : events_.read) {
        printf("trace read event %s cycle=%llu lane=%d feed=%d story=%d rule=%d delay=%d seq=%llu\n",
               wtm::event_name(static_cast<int>(r.words[0] >> 59)), static_cast<unsigned long long>(r.words[0] & 0xFFFF),
               static_cast<int>((r.words[0] >> 58) & 1), static_cast<int>((r.words[0] >> 56) & 3),
               static_cast<int>((r.words[0] >> 48) & 0xFF), static_cast<int>((r.words[0] >> 40) & 0xFF),
               static_cast<int>((r.words[0] >> 16) & 0xFFFF), static_cast<unsigned long long>(r.words[1]));
      }
      for (const wtm::OrderInfo& o : ep.expected.orders) {
        printf("trace order story %d rule %d first %d trigger %lld due %lld start %lld fate %s\n", o.story, o.rule,
               o.first, static_cast<long long>(o.trigger), static_cast<long long>(o.due),
               static_cast<long long>(o.start_accept), o.fate.c_str());
      }
    }
    for (const std::string& m : ep.expected.errors) report_.fail("model, epoch " + std::to_string(e) + ": " + m);
    check_stream(ep, time_, ready_, &report_);
  }

  // counters of the final epoch
  const wtm::ModelOutput& last = epochs_.back().expected;
  if (!counters_read_) {
    report_.fail("counters were not read");
  } else {
    printf("counter            read     model\n");
    for (int i = 0; i < 32; i++) {
      uint64_t want = i < 30 ? last.counters[i] : i == 30 ? static_cast<uint64_t>(line_resets_seen_) : 0;
      if (i <= wtm::kCntRxFrames0 + 1 && !deposits_.empty()) {
        int64_t deposit_period = -1;
        want += static_cast<uint64_t>(deposit_offset(i, line_period_, &deposit_period));
      }
      if (counters_[i] || want) {
        printf("  %-14s %8llu  %8llu\n", wtm::counter_name(i), static_cast<unsigned long long>(counters_[i]),
               static_cast<unsigned long long>(want));
      }
      if (i == wtm::kCntEventsDropped) continue;
      if (i == wtm::kCntCaptureDropped) {
        // USE CASE 5 HOOK: with captures running the count is checked with the captures
        if (!(dma_ && dma_->captures)) check_capture_dropped(counters_[i]);
        continue;
      }
      if (counters_[i] != want) {
        report_.fail(std::string("counter ") + wtm::counter_name(i) + " is " + std::to_string(counters_[i]) +
                     ", model " + std::to_string(want));
      }
    }
  }

  // the line domain kept its counters across the host reset
  for (const auto& read : host_sweep_counters_) {
    if (counters_read_ && read.second != counters_[read.first]) {
      report_.fail(std::string("counter ") + wtm::counter_name(read.first) + " after the host reset reads " +
                   std::to_string(read.second) + ", at the end " + std::to_string(counters_[read.first]));
    }
  }
  if (case_.reset_values_lead >= 0) {
    printf("RESULT %s registers=%zu reads=%d compared=%d mismatches=%d\n", case_.name.c_str(),
           register_slots().size(), sweep_reads_, sweep_compared_, sweep_mismatches_);
  }

  // frame counters read during traffic, and the frames each epoch counts by the harness and the model
  check_counter_reads();
  if (!counter_reads_.empty()) {
    for (size_t e = 0; e < epochs_.size(); e++) {
      for (int l = 0; l < 2; l++) {
        for (int counter : {int(wtm::kCntRxFrames0) + l, int(wtm::kCntFcsBad0) + l}) {
          int64_t frames = frames_counted(epochs_[e], l, std::numeric_limits<int64_t>::max(), counter >= wtm::kCntFcsBad0);
          if (static_cast<uint64_t>(frames) != epochs_[e].expected.counters[counter]) {
            report_.fail(std::string("model ") + wtm::counter_name(counter) + " of epoch " + std::to_string(e) + " is " +
                         std::to_string(epochs_[e].expected.counters[counter]) + ", frames transferred give " +
                         std::to_string(frames));
          }
        }
      }
    }
  }
  if (case_.mac_late) {
    printf("RESULT %s rx transfers=%lld,%lld held_beats=%lld,%lld wait_cycles=%lld,%lld line_resets=%d mid_frame=%d "
           "between_frames=%d\n",
           case_.name.c_str(), static_cast<long long>(rx_monitors_[0].transfers),
           static_cast<long long>(rx_monitors_[1].transfers), static_cast<long long>(rx_monitors_[0].held_beats),
           static_cast<long long>(rx_monitors_[1].held_beats), static_cast<long long>(rx_monitors_[0].wait_cycles),
           static_cast<long long>(rx_monitors_[1].wait_cycles), resets_mid_frame_ + resets_between_frames_,
           resets_mid_frame_, resets_between_frames_);
  }

  // events
  events_.line_reset_events = line_reset_events_;
  events_.line_reset_optional = host_epoch_ > 0;
  auto optional = [this](int e, int64_t cycle) {
    const Epoch& ep = epochs_[e];
    if (e + 1 < static_cast<int>(epochs_.size()) && cycle >= ep.end_cycle - 300) return true;
    int64_t p = ep.base_period + cycle;
    // USE CASE 5 HOOK: C2H0 holds up to four records for up to 1 us before it writes them, and a
    // host reset loses what it holds
    int64_t before = dma_ && dma_->events ? 1000 : 300;
    for (auto& w : host_reset_windows_) {
      if (p >= w.first - before && p <= (w.second < 0 ? line_period_ : w.second) + 300) return true;
    }
    return false;
  };
  check_events(epochs_, events_, optional, counters_[wtm::kCntEventsDropped], &report_);

  // USE CASE 5 HOOK: captures against the model's stories, then the host model's own checks
  if (dma_) {
    std::set<std::array<uint64_t, 4>> seen;
    size_t stories = 0;
    for (const Epoch& ep : epochs_) stories += ep.expected.stories.size();
    for (const DmaHost::Capture& c : dma_->captures_seen) {
      std::array<uint64_t, 4> key = {(c.words[0] >> 16) & 1, (c.words[0] >> 17) & 3, c.words[1], c.words[2]};
      bool known = false;
      for (const Epoch& ep : epochs_) {
        for (const wtm::StoryInfo& st : ep.expected.stories) {
          if (uint64_t(st.lane) == key[0] && st.feed == key[1] && st.seq == key[2] && st.story_id == key[3]) known = true;
        }
      }
      if (!known) report_.fail("capture record of no story: seq " + std::to_string(key[2]));
      if (!seen.insert(key).second) report_.fail("two capture records of seq " + std::to_string(key[2]));
    }
    if (host_epoch_ == 0 && epochs_.size() == 1 && dma_->captures &&
        dma_->captures_seen.size() + counters_[wtm::kCntCaptureDropped] != stories) {
      report_.fail("captures " + std::to_string(dma_->captures_seen.size()) + " and CAPTURE_DROPPED " +
                   std::to_string(counters_[wtm::kCntCaptureDropped]) + " for " + std::to_string(stories) + " stories");
    }
    for (const std::string& e : dma_->final_check()) report_.fail(e);
    printf("RESULT %s dma reads=%llu completions=%llu dropped_reads=%llu poisoned_parts=%llu late_parts=%llu "
           "events=%d captures=%zu loads=%d\n",
           case_.name.c_str(), static_cast<unsigned long long>(dma_->pcie.reads),
           static_cast<unsigned long long>(dma_->pcie.completions),
           static_cast<unsigned long long>(dma_->pcie.dropped_reads),
           static_cast<unsigned long long>(dma_->pcie.poisoned_parts),
           static_cast<unsigned long long>(dma_->pcie.late_parts), dma_->events_seen, dma_->captures_seen.size(),
           dma_->loads);
    printf("RESULT %s fifo ports first to last beat in host cycles:%s\n", case_.name.c_str(), dma_->port_times().c_str());
    for (const std::string& line : dma_->result_lines()) printf("RESULT %s %s\n", case_.name.c_str(), line.c_str());
    if (!dma_->stretch_figures().empty()) {
      printf("RESULT %s while held low: %s\n", case_.name.c_str(), dma_->stretch_figures().c_str());
    }
    if (!dma_->throughput.empty()) {
      std::string held;
      for (const auto& r : dma_->rates) held += " " + r.first;
      printf("RESULT %s throughput %s, target 6.80 GB/s for%s\n", case_.name.c_str(), dma_->throughput.c_str(),
             held.c_str());
      for (const auto& r : dma_->rates) {
        if (r.second < 6.8) report_.fail("throughput of " + r.first + " below 6.80 GB/s: " + dma_->throughput);
      }
    }
  }
  check_expectations(case_, epochs_, kill_period_, counters_, time_, reloads_done_, &report_);
  if (unexpected_commits_ > 0) {
    report_.notes.push_back(std::to_string(unexpected_commits_) +
                            " commits applied with none pending in the harness, after a reset");
  }
  if (commits_counted_ != static_cast<int>(case_.loads.size())) {
    report_.fail("commits of loads counted " + std::to_string(commits_counted_) + " of " +
                 std::to_string(case_.loads.size()));
  }

  // sequences never fire twice: one story number per (feed, sequence) among order events, unless
  // the model lets a reverted sequence win again from a gap fill
  std::map<std::pair<int, uint64_t>, std::set<int>> stories;
  for (const ReadEvent& r : events_.read) {
    int kind = static_cast<int>(r.words[0] >> 59);
    if (kind != wtm::kEvOrder && kind != wtm::kEvOrderLate) continue;
    stories[{static_cast<int>((r.words[0] >> 56) & 3), r.words[1]}].insert(static_cast<int>((r.words[0] >> 48) & 0xFF));
  }
  std::map<std::pair<int, uint64_t>, std::set<std::pair<size_t, int>>> allowed;
  for (size_t e = 0; e < epochs_.size(); e++) {
    for (const wtm::Event& ev : epochs_[e].expected.events) {
      if (ev.kind == wtm::kEvOrder || ev.kind == wtm::kEvOrderLate) allowed[{ev.feed, ev.seq}].insert({e, ev.story});
    }
  }
  for (auto& item : stories) {
    size_t limit = std::max<size_t>(1, allowed[item.first].size());
    if (item.second.size() > limit) {
      report_.fail("feed " + std::to_string(item.first.first) + " sequence " + std::to_string(item.first.second) +
                   " fired from " + std::to_string(item.second.size()) + " stories");
    }
  }

  // USE CASE 5 HOOK: host faults and MSI-X
  if (dma_ && dma_->checks_faults()) {
    const Pcie& pcie = dma_->pcie;
    auto n = [](uint64_t v) { return static_cast<unsigned long long>(v); };
    printf("RESULT %s host faults ur=%llu ca=%llu byte_count=%llu lower_addr=%llu poisoned=%llu "
           "late_in_quarantine=%llu late_after_reissue=%llu timeouts=%llu cpl_dropped=%llu poisoned_counted=%llu "
           "halted_after_drain=%d halt_messages=%d\n",
           case_.name.c_str(), n(pcie.fault_parts[0]), n(pcie.fault_parts[1]), n(pcie.fault_parts[2]),
           n(pcie.fault_parts[3]), n(pcie.fault_parts[4]), n(pcie.quarantine_parts), n(pcie.stale_parts),
           n(pcie.expect_timeouts), n(pcie.expect_dropped), n(pcie.expect_poisoned), dma_->halted_after_drain,
           dma_->halt_messages);
  }
  if (dma_ && dma_->msix) {
    const Pcie& pcie = dma_->pcie;
    std::string counts;
    for (int v = 0; v < Pcie::kVectors; v++) counts += (v ? "," : "") + std::to_string(pcie.msix_messages[v]);
    printf("RESULT %s msix messages=%s coalesced=%d by_time=%d after_unmask=%d after_function_unmask=%d\n",
           case_.name.c_str(), counts.c_str(), dma_->msix_coalesced, dma_->msix_by_time, dma_->msix_after_unmask,
           dma_->msix_after_function_unmask);
    // vector 8 counts the records of these kinds that enter the event FIFO, so those read here
    uint64_t records = 0;
    for (const ReadEvent& r : events_.read) {
      int kind = static_cast<int>(r.words[0] >> 59);
      records += kind == wtm::kEvGap || kind == wtm::kEvRevert || kind == wtm::kEvTrunc || kind == wtm::kEvQueueFull ||
                 kind == wtm::kEvLateHit || kind == wtm::kEvNoContext || kind == wtm::kEvLineReset;
    }
    uint64_t sent = pcie.msix_messages[8];
    printf("RESULT %s msix vector 8: %llu messages for %llu error and gap records\n", case_.name.c_str(),
           static_cast<unsigned long long>(sent), static_cast<unsigned long long>(records));
    if ((records > 0 && sent == 0) || sent > records) {
      report_.fail("MSI-X vector 8 sent " + std::to_string(sent) + " times for " + std::to_string(records) +
                   " error and gap records");
    }
  }
  if (case_.fault_free_exact >= 0) {
    printf("RESULT %s first orders exact_n=%d flagged=%d, the same traffic without host faults %d and %d\n",
           case_.name.c_str(), report_.exact_n, report_.late, case_.fault_free_exact, case_.fault_free_flagged);
    if (report_.exact_n != case_.fault_free_exact || report_.late != case_.fault_free_flagged) {
      report_.fail("first orders differ from the same traffic without host faults");
    }
  }
}

int Harness::run() {
  std::string error = wtm::build_image(case_.config.keywords, &image_);
  if (!error.empty()) {
    printf("FAIL %s: image builder rejects the keyword set: %s\n", case_.name.c_str(), error.c_str());
    return 1;
  }
  // a reload writes the case's tables over copies it takes to be cleared or to hold them already
  if (!case_.loads.empty() && !case_.reloads.empty()) {
    printf("FAIL %s: a case cannot have both reload and load lines\n", case_.name.c_str());
    return 1;
  }
  for (const CaseLoad& l : case_.loads) {
    if (l.segment >= case_.segments || l.commit_segment < 0 || l.commit_segment >= case_.segments) {
      printf("FAIL %s: a load or its commit names no segment of the case, or the commit is missing\n",
             case_.name.c_str());
      return 1;
    }
  }
  sources_.push_back(case_.config);
  source_images_.push_back(image_);
  for (size_t k = 0; k < case_.loads.size(); k++) {
    sources_.push_back(case_.loads[k].config);
    source_images_.emplace_back();
    error = wtm::build_image(case_.loads[k].config.keywords, &source_images_.back());
    if (!error.empty()) {
      printf("FAIL %s: image builder rejects the keyword set of load %zu: %s\n", case_.name.c_str(), k + 1,
             error.c_str());
      return 1;
    }
  }
  // The reset pins fall after the first evaluation, so the asynchronous resets see an edge and
  // clear the random initial state before any clock edge.
  top_->rst_line_n = 1;
  top_->rst_host_n = 1;
  top_->clk_line = 0;
  top_->clk_host = 0;
  top_->kill = 0;
  top_->ord_tready = 1;
  top_->cc_ready = 1;
  top_->h2c1_ready = 1;
  top_->h2c2_ready = 1;
  top_->h2c3_ready = 1;
  // no completion and no C2H data: random initial state would otherwise show a valid beat
  write_beat(top_->c2h2.data(), kFifo, nullptr);
  write_beat(top_->c2h3.data(), kFifo, nullptr);
  for (int w = 0; w < 11; w++) top_->rc[w] = 0;   // 342 bits
  top_->rq_ready = 1;
  top_->credit = (uint32_t(32) << 20) | (uint32_t(256) << 8) | 32;
  top_->link = (1u << 25) | (uint32_t(kCompleter) << 9) | (1u << 6) | (2u << 3) | (1u << 2);
  top_->eval();
  context_->time(100);
  top_->rst_line_n = 0;
  top_->rst_host_n = 0;
  top_->eval();

  const int64_t watchdog = 4000000;
  uint64_t next_line = 1000;
  uint64_t next_host = 1000 + kHostPhasePs;
  bool line_high = false;
  bool host_high = false;
  while (!finished_) {
    uint64_t now = std::min(next_line, next_host);
    context_->time(now);
    if (now == next_line) {
      if (!line_high) {
        if (line_period_ >= 0) line_sample();
        top_->clk_line = 1;
        top_->eval();
        line_period_++;
        line_drive();
        top_->eval();
      } else {
        top_->clk_line = 0;
        top_->eval();
      }
      line_high = !line_high;
      next_line += kLinePs / 2;
    } else {
      if (!host_high) {
        if (host_period_ >= 0) host_sample();
        top_->clk_host = 1;
        top_->eval();
        host_period_++;
        host_drive();
        top_->eval();
      } else {
        top_->clk_host = 0;
        top_->eval();
      }
      host_high = !host_high;
      next_host += kHostPs / 2;
    }
    if (context_->gotError() || context_->gotFinish()) {
      report_.fail("simulation stopped by an assertion or $error at line period " + std::to_string(line_period_));
      break;
    }
    if (line_period_ > last_progress_ + 200000) {
      report_.fail("no BAR0 progress for 200,000 line cycles at line period " + std::to_string(line_period_) +
                   (host_.presenting ? ", a request waits for cq_ready" : "") +
                   (host_.waiting.empty() ? "" : ", a read waits for its completion"));
      break;
    }
    if (line_period_ > watchdog) {
      report_.fail("watchdog: still running at line period " + std::to_string(line_period_));
      break;
    }
  }
  top_->final();
  if (!epochs_.empty() && (report_.failures.empty() || counters_read_)) finish();

  printf("line periods %lld, rx beats held %lld and %lld, epochs %zu\n", static_cast<long long>(line_period_),
         static_cast<long long>(rx_monitors_[0].held_beats), static_cast<long long>(rx_monitors_[1].held_beats),
         epochs_.size());
  for (const std::string& a : access_log_) printf("  %s\n", a.c_str());
  static const wtm::ModelOutput none;
  const wtm::ModelOutput& last = epochs_.empty() ? none : epochs_.back().expected;
  printf("stories %zu orders %zu events expected %zu, read %d, matched %d, positions cross-checked %lld, "
         "most keyword hits released in one cycle %d\n",
         last.stories.size(), last.orders.size(), last.events.size(), report_.events_read, report_.events_matched,
         static_cast<long long>(last.positions_checked), last.max_hits_per_cycle);
  for (const std::string& n : report_.notes) printf("NOTE %s\n", n.c_str());
  printf("RESULT %s %s\n", case_.name.c_str(), report_.figures().c_str());
  if (counters_read_) {
    print_cover({&case_, &epochs_, &events_.read, &counters_, &report_, dma_.get(), &access_log_, &host_reset_windows_,
                 &reload_spans_, &time_});
  }
  for (const auto& c : report_.categories) printf("FAILURES %6d x %s\n", c.second, c.first.c_str());
  for (const std::string& f : report_.failures) printf("  %s\n", f.c_str());
  if (!report_.failures.empty()) {
    printf("FAIL %s: %d failures in %zu kinds, first: %s\n", case_.name.c_str(), report_.count(),
           report_.categories.size(), report_.failures[0].c_str());
    return 1;
  }
  printf("PASS %s\n", case_.name.c_str());
  return 0;
}

Harness* probe_harness = nullptr;

}  // namespace

// APPLY PROBE

void wt_tb_commit_applied() {
  if (probe_harness) probe_harness->commit_applied();
}

void wt_tb_probe_scope() { probe_scope = svGetScope(); }

void wt_tb_arm_applied(unsigned long long word0, unsigned long long word1, unsigned long long word2,
                       unsigned long long word3) {
  if (probe_harness) probe_harness->arm_applied({word0, word1, word2, word3});
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->commandArgs(argc, argv);
  std::string path;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+case=", 0) == 0) path = arg.substr(6);
  }
  if (path.empty()) {
    printf("FAIL top: no +case=FILE given\n");
    return 1;
  }
  Case c;
  std::string error;
  if (!load_case(path, &c, &error)) {
    printf("FAIL top: %s\n", error.c_str());
    return 1;
  }
  Harness harness(c, context.get());
  probe_harness = &harness;
  return harness.run();
}
