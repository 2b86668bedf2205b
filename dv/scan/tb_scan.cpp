#include <algorithm>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_scan.h"
#include "verilated.h"
#ifdef WT_SCAN_TRACE
#include "verilated_fst_c.h"
#endif
#include "wt_brute.h"
#include "wt_image.h"

#ifdef WT_SCAN_FULL
constexpr int kEngines = 32;
constexpr const char* kName = "tb_scan_full";
#else
constexpr int kEngines = 2;
constexpr const char* kName = "tb_scan_small";
#endif

constexpr int kLanes = 2;
constexpr int kWritePorts = 3;
constexpr int kReaders = 4;
constexpr int kWriteSyms = 8;
constexpr int kContexts = 2 * kEngines;
constexpr int kCopies = kEngines / 2;
constexpr int kBuffers = 4;
constexpr int kWinBuf = 31;
constexpr int kWinSyms = 16;
constexpr int kWarm = 15;
constexpr int kSweepCycles = 1024;
constexpr int kStepToResult = 4;   // step issue to result visible
constexpr int kStepToFree = 2;     // final step issue to ctx_free visible
constexpr int kScanShare = 63;     // last symbol write to result, our part of the budget

// Symbols of the default map: letters 1 to 26.
static std::vector<uint8_t> word(const char* text) {
  std::vector<uint8_t> out;
  for (const char* p = text; *p; ++p) {
    const char c = *p;
    if (c >= 'A' && c <= 'Z') {
      out.push_back(static_cast<uint8_t>(c - 'A' + 1));
    } else if (c >= 'a' && c <= 'z') {
      out.push_back(static_cast<uint8_t>(c - 'a' + 1));
    } else if (c >= '0' && c <= '9') {
      out.push_back(static_cast<uint8_t>(c - '0' + 27));
    } else {
      out.push_back(0);
    }
  }
  return out;
}

struct ImageSet {
  std::vector<wt::Keyword> keywords;
  wt::Image image;
};
using ImageRef = std::shared_ptr<const ImageSet>;

static ImageRef make_set(const std::vector<wt::Keyword>& keywords) {
  auto set = std::make_shared<ImageSet>();
  set->keywords = keywords;
  std::string error;
  if (!wt::build_image(keywords, &set->image, &error)) {
    std::printf("FAIL %s: image builder rejected a test set: %s\n", kName, error.c_str());
    std::exit(1);
  }
  return set;
}

struct Headline;

struct Window {
  Headline* headline = nullptr;
  int lane = 0;
  int k = 0;
  int start = 0;
  int count = 0;
  bool warm = false;
  bool last_flag = false;        // last marked on the final offset
  long ready = -1;               // first symbol arrived
  int ctx = -1;
  int buffer = -1;
  long load = -1;
  int written = 0;
  std::vector<long> write_at;
  std::vector<long> issue_at;
  long free_at = -1;
  bool freed = false;
  bool released = false;
  long release_after = 0;

  int positions() const { return warm ? count - kWarm : count; }
  int offset_of(int pos) const { return warm ? pos + kWarm : pos; }
  long result_at(int pos) const {
    const int off = offset_of(pos);
    return off < static_cast<int>(issue_at.size()) ? issue_at[off] + kStepToResult : -1;
  }
  int rbuf() const { return (ctx / 2) * kBuffers + buffer; }
};

struct Headline {
  int lane = 0;
  std::vector<uint8_t> text;
  std::vector<long> arrive;
  ImageRef set;
  int image = 0;
  bool latched = false;
  std::vector<std::vector<uint8_t>> expect;
  std::vector<std::vector<uint8_t>> observed;
  std::vector<bool> seen;
  std::vector<std::unique_ptr<Window>> windows;
  int released = 0;
  bool done() const { return latched && released == static_cast<int>(windows.size()); }
};

struct Read {
  Window* window = nullptr;
  long at = -1;
  bool final = false;
  bool probe = false;  // buffer read right after reset, nothing may be written
};

struct Stats {
  long windows = 0;
  long hits = 0;
  long positions = 0;
  long reads = 0;
  long exact_reads = 0;
  int peak_contexts = 0;
  int peak_buffers = 0;
  long latency_first = 0;   // first symbol write to position 15 result, full windows
  long latency_last = 0;    // last symbol write to position 15 result
  long window_waits = 0;    // windows after window 0 started later than their ready cycle
  long window0_waits = 0;
  long images_loaded = 0;
  long commits_in_flight = 0;  // commits with headlines of the old image still scanning
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed) : context_(context), rng_(seed) {
    dut_ = std::make_unique<Vtb_scan>(context_);
#ifdef WT_SCAN_TRACE
    context_->traceEverOn(true);
    trace_ = std::make_unique<VerilatedFstC>();
    dut_->trace(trace_.get(), 99);
    trace_->open("tb_scan.fst");
#endif
    clear_inputs();
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }

  // SETTINGS
  bool lowest_context = true;    // priority encoder pick, else random
  double write_skip = 0.0;       // chance to hold a pending window write for a cycle
  int write_max = kWriteSyms;    // symbols per window write
  long hold = 0;                 // buffer held until last arrival + hold (release time)
  bool check_waits = false;      // windows after window 0 must start when ready
  bool random_reads = true;
  bool skip_buffer_check = false;  // lets a load reuse a held buffer (negative test)
  bool probe_reads = false;        // read buffers 0 to 3 once, expecting nothing written
  long hold_starts = 0;            // no window starts before this cycle
  Headline* poll_headline = nullptr;  // window 1 of this headline is read every cycle
  long poll_seen = -1;                // first read that saw its position 15 written

  Stats stats;
  std::string failure;
  long now = 0;

  bool failed() const { return !failure.empty(); }

  void fail(const std::string& why) {
    if (failure.empty()) failure = why + " (cycle " + std::to_string(now) + ")";
  }

  // RESET
  void reset(int cycles) {
    in_reset_ = true;
    for (int i = 0; i < cycles; ++i) cycle();
    in_reset_ = false;
    release_ = now;
    for (auto& c : contexts_) c = nullptr;
    for (auto& e : buffers_) e.fill(nullptr);
    for (auto& lane : lanes_) lane.clear();
    for (auto& r : reads_) r = Read();
    load_queue_.clear();
    pending_set_.reset();
    ver_image_ = 0;
    commit_next_ = false;
    slots_[0] = slots_[1] = empty_set();
    sweep_end_ = release_ + kSweepCycles;
  }

  static ImageRef empty_set() {
    static ImageRef set = make_set({});
    return set;
  }

  // Loads a set into the shadow image and commits it once every write is out.
  void load_set(ImageRef set, bool junk, bool sparse = false) {
    pending_set_ = set;
    load_queue_.clear();
    auto writes = wt::image_writes(set->image, true, sparse);
    std::uniform_int_distribution<int> coin(0, 15);
    for (const auto& w : writes) {
      load_queue_.push_back(w);
      if (junk && coin(rng_) == 0) load_queue_.push_back(junk_record());
    }
    ++stats.images_loaded;
  }

  bool loading() const { return pending_set_ != nullptr; }
  ImageRef active_set() const { return slots_[ver_image_]; }

  // Queues a headline on a lane; symbols arrive from first_cycle on, per beat sizes given.
  Headline* add_headline(int lane, const std::vector<uint8_t>& text, long first_cycle,
                         const std::vector<int>& beats) {
    auto h = std::make_unique<Headline>();
    h->lane = lane;
    h->text = text;
    long t = first_cycle;
    size_t i = 0;
    size_t b = 0;
    while (i < text.size()) {
      const int n = beats.empty() ? kWriteSyms : beats[b % beats.size()];
      ++b;
      for (int j = 0; j < n && i < text.size(); ++j) h->arrive.push_back(t), ++i;
      ++t;
    }
    Headline* raw = h.get();
    lanes_[lane].push_back(std::move(h));
    return raw;
  }

  long lane_end(int lane) const {
    if (lanes_[lane].empty()) return now;
    return std::max(now, lanes_[lane].back()->arrive.back() + 1);
  }

  bool idle() const {
    for (const auto& lane : lanes_) {
      if (!lane.empty()) return false;
    }
    return !loading();
  }

  void run_until_idle(long limit, const char* what) {
    const long end = now + limit;
    while (!idle() && !failed()) {
      if (now >= end) {
        fail(std::string("watchdog: ") + what + " did not finish");
        return;
      }
      cycle();
    }
  }

  void run(long cycles) {
    for (long i = 0; i < cycles && !failed(); ++i) cycle();
  }

  std::vector<std::unique_ptr<Headline>> finished;

  // ONE CYCLE
  void cycle() {
    if (!in_reset_) observe();
    drive();
    dut_->clk = 0;
    dut_->eval();  // settle the inputs ahead of the edge
#ifdef WT_SCAN_TRACE
    trace_->dump(static_cast<uint64_t>(2 * now));
#endif
    dut_->clk = 1;
    dut_->eval();
#ifdef WT_SCAN_TRACE
    trace_->dump(static_cast<uint64_t>(2 * now + 1));
    trace_->flush();
#endif
    ++now;
    if (context_->errorCount() > 0) fail("assertion failed in the design");
  }

  Vtb_scan* dut() { return dut_.get(); }


 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_scan> dut_;
#ifdef WT_SCAN_TRACE
  std::unique_ptr<VerilatedFstC> trace_;
#endif
  std::mt19937 rng_;
  bool in_reset_ = false;
  long release_ = 0;
  long sweep_end_ = 0;
  Window* contexts_[kContexts] = {};
  std::array<Window*, kBuffers> buffers_[kEngines] = {};
  std::deque<std::unique_ptr<Headline>> lanes_[kLanes];
  Read reads_[kReaders];
  std::deque<wt::TableWrite> load_queue_;
  ImageRef pending_set_;
  ImageRef slots_[2] = {empty_set(), empty_set()};
  int ver_image_ = 0;
  bool commit_next_ = false;

  int turn(long t, int ctx) const {
    return static_cast<int>(((t - release_) & 1) != (ctx & 1));
  }

  wt::TableWrite junk_record() {
    std::uniform_int_distribution<int> pick(0, 6);
    std::uniform_int_distribution<uint32_t> any16(0, 0xffff);
    const uint64_t data = (static_cast<uint64_t>(rng_()) << 32) | rng_();
    switch (pick(rng_)) {
      case 0:
        return {wt::kTblRoot, static_cast<uint16_t>(64 + any16(rng_) % (65536 - 64)), data};
      case 1:
        return {wt::kTblBucket, static_cast<uint16_t>(4096 + any16(rng_) % (65536 - 4096)), data};
      case 2:
        return {wt::kTblOutput, static_cast<uint16_t>(1024 + any16(rng_) % (65536 - 1024)), data};
      case 3:
        return {wt::kTblMap, static_cast<uint16_t>(any16(rng_)), data};
      case 4:
        return {wt::kTblRule, static_cast<uint16_t>(any16(rng_)), data};
      case 5:
        return {wt::kTblTdata, static_cast<uint16_t>(any16(rng_)), data};
      default:
        return {wt::kTblD2, static_cast<uint16_t>(any16(rng_) % 128), data};
    }
  }

  void clear_inputs() {
    auto* d = dut_.get();
    for (int l = 0; l < kLanes; ++l) {
      d->load_valid[l] = 0;
      d->load_ctx[l] = static_cast<uint8_t>(rng_() & 63);
      d->load_image[l] = rng_() & 1;
      d->load_rbuf[l] = rng_() & 3;
      d->load_warm[l] = rng_() & 1;
    }
    for (int w = 0; w < kLanes * kWritePorts; ++w) {
      d->write_valid[w] = 0;
      d->write_ctx[w] = static_cast<uint8_t>(rng_() & 63);
      d->write_first[w] = static_cast<uint8_t>(rng_() & 31);
      d->write_sym_valid[w] = static_cast<uint8_t>(rng_());
      d->write_d2_valid[w] = static_cast<uint8_t>(rng_());
      d->write_last[w] = static_cast<uint8_t>(rng_());
      for (int s = 0; s < kWriteSyms; ++s) {
        d->write_symbol[w][s] = static_cast<uint8_t>(rng_() & 63);
        d->write_d2_state[w][s] = static_cast<uint16_t>(rng_() & 1023);
      }
    }
    d->twr_valid = 0;
    d->twr_table = static_cast<uint8_t>(rng_() & 15);
    d->twr_addr = static_cast<uint16_t>(rng_());
    d->twr_data = (static_cast<uint64_t>(rng_()) << 32) | rng_();
    for (int r = 0; r < kReaders; ++r) {
      d->read_valid[r] = 0;
      d->read_rbuf[r] = static_cast<uint8_t>(rng_() & 127);
      d->read_positions[r] = static_cast<uint16_t>(rng_());
    }
  }

  // OBSERVE
  void observe() {
    auto* d = dut_.get();

    // context free pulses, exact cycle
    uint64_t expected = 0;
    for (int c = 0; c < kContexts; ++c) {
      if (contexts_[c] && contexts_[c]->free_at == now) expected |= uint64_t{1} << c;
    }
    const uint64_t seen = d->ctx_free;
    if (seen != expected) {
      char text[160];
      std::snprintf(text, sizeof text, "ctx_free %016llx, expected %016llx",
                    static_cast<unsigned long long>(seen), static_cast<unsigned long long>(expected));
      fail(text);
      return;
    }
    for (int c = 0; c < kContexts; ++c) {
      if ((seen >> c) & 1) {
        contexts_[c]->freed = true;
        contexts_[c] = nullptr;
      }
    }

    // result reads presented last cycle
    for (int r = 0; r < kReaders; ++r) {
      Read read = reads_[r];
      reads_[r] = Read();
      if (read.probe) {
        if (d->data_written[r] != 0) fail("buffer reads as written after reset");
        continue;
      }
      if (!read.window) continue;
      check_read(read, d->data_written[r], r);
      if (poll_headline && read.window->headline == poll_headline && read.window->k == 1 &&
          poll_seen < 0 && ((d->data_written[r] >> (kWinSyms - 1)) & 1)) {
        poll_seen = read.at;
      }
      if (read.final && !failed()) release(read.window);
    }

    // busy covers every running context
    const int busy_image = (d->busy_bits >> 6) & 3;
    if (d->busy_bits & 0x3f) fail("busy reports a table other than the image");
    for (int c = 0; c < kContexts; ++c) {
      Window* w = contexts_[c];
      if (w && w->load < now && !((busy_image >> w->headline->image) & 1)) {
        fail("busy misses image " + std::to_string(w->headline->image) + " of context " +
             std::to_string(c));
      }
    }
    if (now < sweep_end_ && busy_image != 3) fail("busy low during the reset sweep");

    // peaks
    int contexts = 0;
    for (auto* c : contexts_) contexts += c != nullptr;
    int held = 0;
    for (auto& e : buffers_) {
      for (auto* b : e) held += b != nullptr;
    }
    stats.peak_contexts = std::max(stats.peak_contexts, contexts);
    stats.peak_buffers = std::max(stats.peak_buffers, held);
    busy_image_ = busy_image;
  }

  int busy_image_ = 3;

  void check_read(const Read& read, uint16_t written, int port) {
    Window* w = read.window;
    Headline* h = w->headline;
    ++stats.reads;
    for (int pos = 0; pos < kWinSyms; ++pos) {
      const long t = pos < w->positions() ? w->result_at(pos) : -1;
      const bool expect_written = t >= 0 && t <= read.at;
      const bool is_written = (written >> pos) & 1;
      if (expect_written != is_written) {
        fail("rbuf " + std::to_string(w->rbuf()) + " position " + std::to_string(pos) +
             (is_written ? " written early" : " not written") + " (read at " +
             std::to_string(read.at) + ", result due " + std::to_string(t) + ")");
        return;
      }
      if (!is_written) continue;
      const uint64_t list = dut_->data_outs[port][pos];
      std::vector<uint8_t> ids;
      for (int j = 0; j < wt::kOuts; ++j) {
        const uint64_t entry = (list >> (9 * j)) & 0x1ff;
        if (entry & 0x100) ids.push_back(static_cast<uint8_t>(entry & 0xff));
      }
      std::sort(ids.begin(), ids.end());
      const int index = w->start + w->offset_of(pos);
      if (ids != h->expect[index]) {
        std::string text = "symbol " + std::to_string(index) + " of a headline: ids {";
        for (auto id : ids) text += std::to_string(id) + " ";
        text += "} expected {";
        for (auto id : h->expect[index]) text += std::to_string(id) + " ";
        fail(text + "}");
        return;
      }
      if (!h->seen[index]) {
        h->seen[index] = true;
        h->observed[index] = ids;
        ++stats.positions;
        stats.hits += static_cast<long>(ids.size());
      }
    }
  }

  void release(Window* w) {
    w->released = true;
    buffers_[w->ctx / 2][w->buffer] = nullptr;
    Headline* h = w->headline;
    ++h->released;
    for (int pos = 0; pos < w->positions(); ++pos) {
      if (!h->seen[w->start + w->offset_of(pos)]) fail("released window missed a position");
    }
    if (w->count == kWinBuf) {
      const long t15 = w->result_at(kWinSyms - 1);
      stats.latency_first = std::max(stats.latency_first, t15 - w->write_at[0]);
      stats.latency_last = std::max(stats.latency_last, t15 - w->write_at[kWinBuf - 1]);
      if (t15 - w->write_at[kWinBuf - 1] > kScanShare) fail("position 15 result past the budget");
    }
    auto& lane = lanes_[h->lane];
    while (!lane.empty() && lane.front()->done()) {
      finished.push_back(std::move(lane.front()));
      lane.pop_front();
    }
  }

  // DRIVE
  void drive() {
    clear_inputs();
    auto* d = dut_.get();
    d->rst_n = !in_reset_;
    d->ver_image = ver_image_;
    if (in_reset_) return;

    if (commit_next_) {
      commit_next_ = false;
      ver_image_ ^= 1;
      d->ver_image = ver_image_;
      bool in_flight = false;
      for (auto& lane : lanes_) {
        for (auto& h : lane) in_flight = in_flight || (h->latched && !h->done());
      }
      stats.commits_in_flight += in_flight;
      slots_[ver_image_] = pending_set_;
      pending_set_.reset();
    }

    latch_headlines();
    int taken_ctx = -1;
    int taken_rbuf = -1;
    for (int lane = 0; lane < kLanes; ++lane) start_window(lane, &taken_ctx, &taken_rbuf);
    for (int lane = 0; lane < kLanes; ++lane) write_windows(lane);
    schedule_reads();
    drive_loader();
  }

  void latch_headlines() {
    for (auto& lane : lanes_) {
      for (auto& h : lane) {
        if (h->latched || h->arrive.front() > now) continue;
        h->latched = true;
        h->image = ver_image_;
        h->set = slots_[ver_image_];
        h->expect = wt::brute_hits(h->set->keywords, h->text);
        h->observed.assign(h->text.size(), {});
        h->seen.assign(h->text.size(), false);
        const int n = static_cast<int>(h->text.size());
        const int windows = (n + kWinSyms - 1) / kWinSyms;
        std::uniform_int_distribution<int> coin(0, 1);
        for (int k = 0; k < windows; ++k) {
          auto w = std::make_unique<Window>();
          w->headline = h.get();
          w->lane = h->lane;
          w->k = k;
          w->warm = k > 0;
          w->start = k == 0 ? 0 : kWinSyms * k - kWarm;
          const int last = std::min(k == 0 ? kWinSyms - 1 : kWinSyms * k + kWinSyms - 1, n - 1);
          w->count = last - w->start + 1;
          w->last_flag = (last == n - 1) || coin(rng_);
          w->ready = h->arrive[w->start];
          w->release_after = h->arrive[last] + hold;
          h->windows.push_back(std::move(w));
        }
        stats.windows += windows;
      }
    }
  }

  void start_window(int lane, int* taken_ctx, int* taken_rbuf) {
    // ready windows in order, window 1 of a headline ahead of its window 0
    std::vector<Window*> ready;
    for (auto& h : lanes_[lane]) {
      if (!h->latched) continue;
      for (auto& w : h->windows) {
        if (w->ctx < 0 && w->ready <= now) ready.push_back(w.get());
      }
    }
    if (ready.empty() || now < hold_starts) return;
    std::stable_sort(ready.begin(), ready.end(), [](const Window* a, const Window* b) {
      if (a->headline != b->headline) return false;
      auto rank = [](const Window* w) { return w->k == 0 ? 1 : (w->k == 1 ? 0 : w->k); };
      return rank(a) < rank(b);
    });
    Window* w = ready.front();

    std::vector<std::pair<int, int>> eligible;
    for (int c = 0; c < kContexts; ++c) {
      if (contexts_[c] || c == *taken_ctx) continue;
      const int e = c / 2;
      for (int b = 0; b < kBuffers; ++b) {
        if ((buffers_[e][b] && !skip_buffer_check) || e * kBuffers + b == *taken_rbuf) continue;
        eligible.push_back({c, b});
        break;
      }
    }
    if (eligible.empty()) return;
    auto pick = eligible.front();
    if (!lowest_context) {
      std::uniform_int_distribution<size_t> any(0, eligible.size() - 1);
      pick = eligible[any(rng_)];
    }
    load_window(lane, w, pick.first, pick.second);
    *taken_ctx = pick.first;
    *taken_rbuf = (pick.first / 2) * kBuffers + pick.second;
  }

 public:
  void load_window(int lane, Window* w, int ctx, int buffer) {
    auto* d = dut_.get();
    w->ctx = ctx;
    w->buffer = buffer;
    w->load = now;
    contexts_[ctx] = w;
    buffers_[ctx / 2][buffer] = w;
    d->load_valid[lane] = 1;
    d->load_ctx[lane] = static_cast<uint8_t>(ctx);
    d->load_image[lane] = w->headline->image;
    d->load_rbuf[lane] = static_cast<uint8_t>(buffer);
    d->load_warm[lane] = w->warm;
    if (w->k > 0 && w->load > w->ready) ++stats.window_waits;
    if (w->k == 0 && w->load > w->ready) ++stats.window0_waits;
    if (check_waits && w->k > 0 && w->load > w->ready) fail("window after window 0 waited");
  }

 private:
  void write_windows(int lane) {
    auto* d = dut_.get();
    std::vector<Window*> loaded;
    for (auto& h : lanes_[lane]) {
      for (auto& w : h->windows) {
        if (w->ctx >= 0 && w->written < w->count) loaded.push_back(w.get());
      }
    }
    std::stable_sort(loaded.begin(), loaded.end(),
                     [](const Window* a, const Window* b) { return a->load < b->load; });
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    int port = 0;
    for (Window* w : loaded) {
      if (port == kWritePorts) break;
      Headline* h = w->headline;
      if (h->arrive[w->start + w->written] > now) continue;
      if (write_skip > 0 && chance(rng_) < write_skip) continue;
      const int writer = lane * kWritePorts + port++;
      d->write_valid[writer] = 1;
      d->write_ctx[writer] = static_cast<uint8_t>(w->ctx);
      d->write_first[writer] = static_cast<uint8_t>(w->written);
      d->write_sym_valid[writer] = 0;
      d->write_d2_valid[writer] = static_cast<uint8_t>(rng_());
      d->write_last[writer] = static_cast<uint8_t>(rng_());
      uint8_t d2_valid = 0;
      uint8_t last = 0;
      for (int s = 0; s < write_max && w->written < w->count; ++s) {
        const int off = w->written;
        const int index = w->start + off;
        if (h->arrive[index] > now) break;
        const uint8_t sym = h->text[index];
        uint16_t d2_state = static_cast<uint16_t>(rng_() & 1023);
        bool d2 = false;
        if (index > 0) d2 = h->set->image.d2(h->text[index - 1], sym, &d2_state);
        // the first step of a window ignores the depth-2 result, so it may carry any value
        if (off == 0 && (rng_() & 1)) d2 = (rng_() & 3) != 0;
        d->write_symbol[writer][s] = sym;
        d->write_d2_state[writer][s] = d2_state;
        d->write_sym_valid[writer] |= static_cast<uint8_t>(1u << s);
        if (d2) d2_valid |= static_cast<uint8_t>(1u << s);
        if (off == w->count - 1 && w->last_flag) last |= static_cast<uint8_t>(1u << s);
        w->write_at.push_back(now);
        step_model(w, off);
        ++w->written;
      }
      // fields of symbols not written are left random; fields of written ones are exact
      const uint8_t mask = d->write_sym_valid[writer];
      d->write_d2_valid[writer] = static_cast<uint8_t>((d->write_d2_valid[writer] & ~mask) | d2_valid);
      d->write_last[writer] = static_cast<uint8_t>((d->write_last[writer] & ~mask) | last);
    }
  }

  // Issue cycle of each step: the context's own phase, after the symbol is in its buffer and
  // two cycles after its previous step.
  void step_model(Window* w, int off) {
    long t = std::max(w->load + 1, w->write_at[off] + 1);
    if (off > 0) t = std::max(t, w->issue_at[off - 1] + 2);
    t += turn(t, w->ctx);
    w->issue_at.push_back(t);
    const int final_offset = w->count - 1;
    if (off == final_offset) w->free_at = t + kStepToFree;
  }

  void schedule_reads() {
    auto* d = dut_.get();
    std::vector<Window*> active;
    for (auto& lane : lanes_) {
      for (auto& h : lane) {
        for (auto& w : h->windows) {
          // a read in the load cycle would still see the previous window's flags
          if (w->ctx >= 0 && !w->released && w->load < now) active.push_back(w.get());
        }
      }
    }
    int port = 0;
    auto issue = [&](Window* w, bool final) {
      reads_[port] = {w, now, final};
      d->read_valid[port] = 1;
      d->read_rbuf[port] = static_cast<uint8_t>(w->rbuf());
      d->read_positions[port] = static_cast<uint16_t>((1u << w->positions()) - 1);
      ++port;
    };
    std::vector<Window*> chosen;
    if (probe_reads) {
      probe_reads = false;
      for (; port < kReaders; ++port) {
        reads_[port] = {nullptr, now, false, true};
        d->read_valid[port] = 1;
        d->read_rbuf[port] = static_cast<uint8_t>(port % (kEngines * kBuffers));
      }
      return;
    }
    if (poll_headline && poll_headline->windows.size() > 1) {
      Window* w = poll_headline->windows[1].get();
      if (w->ctx >= 0 && !w->released && w->load < now) {
        issue(w, false);
        chosen.push_back(w);
      }
    }
    for (Window* w : active) {
      if (port == kReaders) break;
      if (static_cast<int>(w->issue_at.size()) < w->count) continue;
      const long due = w->result_at(w->positions() - 1);
      if (now >= due && now >= w->release_after) {
        issue(w, true);
        chosen.push_back(w);
      }
    }
    for (Window* w : active) {
      if (port == kReaders) break;
      if (static_cast<int>(w->issue_at.size()) < w->count) continue;
      if (now == w->result_at(w->positions() - 1) - 1) {
        issue(w, false);
        ++stats.exact_reads;
        chosen.push_back(w);
      }
    }
    if (!random_reads || active.empty()) return;
    std::uniform_int_distribution<size_t> any(0, active.size() - 1);
    while (port < kReaders) {
      Window* w = active[any(rng_)];
      if (std::find(chosen.begin(), chosen.end(), w) != chosen.end() && chosen.size() < active.size()) {
        continue;
      }
      issue(w, false);
      chosen.push_back(w);
    }
  }

  void drive_loader() {
    if (load_queue_.empty()) return;
    auto* d = dut_.get();
    const int shadow = ver_image_ ^ 1;
    if ((busy_image_ >> shadow) & 1) return;
    for (auto& lane : lanes_) {
      for (auto& h : lane) {
        if (h->latched && h->image == shadow) return;
      }
    }
    const wt::TableWrite w = load_queue_.front();
    load_queue_.pop_front();
    d->twr_valid = 1;
    d->twr_table = w.table;
    d->twr_addr = w.addr;
    d->twr_data = w.data;
    if (load_queue_.empty()) commit_next_ = true;
  }
};

// KEYWORD SETS
static std::vector<wt::Keyword> directed_keywords() {
  const char* words[] = {"AB",    "BC",   "HE",   "SHE",    "HERS",          "HIS",
                         "ABCDEFGHIJKLMNOP",  "NOP",  "ABCD",   "X",       "QRSTUVWXYZ",
                         "ZQ",    "KLMNO", "OPQ",  "MNOPQRS", "TAIL", "WW"};
  std::vector<wt::Keyword> out;
  uint8_t id = 0;
  for (const char* w : words) out.push_back({word(w), id++});
  return out;
}

// Random set with shared prefixes and suffixes over a small alphabet, trimmed to the limits.
static std::vector<wt::Keyword> random_keywords(std::mt19937& rng, int target, int alphabet,
                                                int max_len) {
  std::uniform_int_distribution<int> sym(1, alphabet);
  std::uniform_int_distribution<int> len(1, max_len);
  std::uniform_int_distribution<int> kind(0, 4);
  std::vector<wt::Keyword> set;
  std::set<std::vector<uint8_t>> seen;
  int id = 0;
  int attempts = 0;
  while (static_cast<int>(set.size()) < target && attempts < target * 20) {
    ++attempts;
    std::vector<uint8_t> w;
    const int k = kind(rng);
    if (k <= 1 || set.empty()) {
      const int n = len(rng);
      for (int i = 0; i < n; ++i) w.push_back(static_cast<uint8_t>(sym(rng)));
    } else {
      const auto& base = set[rng() % set.size()].symbols;
      if (k == 2) {  // shared prefix
        const int keep = 1 + static_cast<int>(rng() % base.size());
        w.assign(base.begin(), base.begin() + keep);
        const int extra = static_cast<int>(rng() % 6);
        for (int i = 0; i < extra; ++i) w.push_back(static_cast<uint8_t>(sym(rng)));
      } else if (k == 3) {  // shared suffix
        const int keep = 1 + static_cast<int>(rng() % base.size());
        const int extra = static_cast<int>(rng() % 6);
        for (int i = 0; i < extra; ++i) w.push_back(static_cast<uint8_t>(sym(rng)));
        w.insert(w.end(), base.end() - keep, base.end());
      } else {  // overlap: suffix of one is the prefix of the next
        const int keep = 1 + static_cast<int>(rng() % base.size());
        w.assign(base.end() - keep, base.end());
        const int extra = 1 + static_cast<int>(rng() % 6);
        for (int i = 0; i < extra; ++i) w.push_back(static_cast<uint8_t>(sym(rng)));
      }
    }
    if (w.size() > static_cast<size_t>(max_len)) w.resize(max_len);
    if (w.empty() || seen.count(w)) continue;
    set.push_back({w, static_cast<uint8_t>(id)});
    wt::Image image;
    std::string error;
    if (!wt::build_image(set, &image, &error, 1, false)) {
      set.pop_back();
      continue;
    }
    seen.insert(w);
    ++id;
  }
  return set;
}

// Text of random symbols with keywords planted, some across window boundaries.
static std::vector<uint8_t> random_text(std::mt19937& rng, const std::vector<wt::Keyword>& set,
                                        int length, int alphabet) {
  std::uniform_int_distribution<int> sym(1, alphabet);
  std::vector<uint8_t> text(length);
  for (auto& s : text) s = static_cast<uint8_t>(sym(rng));
  if (set.empty()) return text;
  const int plants = 1 + length / 12;
  for (int i = 0; i < plants; ++i) {
    const auto& kw = set[rng() % set.size()].symbols;
    if (static_cast<int>(kw.size()) > length) continue;
    int end;
    const int choice = static_cast<int>(rng() % 4);
    if (choice == 0) {
      end = length - 1;  // on the last symbol
    } else if (choice == 1) {
      const int boundary = 15 + 16 * static_cast<int>(rng() % (length / 16 + 1));
      end = std::min(length - 1, boundary + static_cast<int>(rng() % 3));
    } else {
      end = static_cast<int>(kw.size()) - 1 + static_cast<int>(rng() % (length - kw.size() + 1));
    }
    if (end < static_cast<int>(kw.size()) - 1) continue;
    std::copy(kw.begin(), kw.end(), text.begin() + (end + 1 - kw.size()));
  }
  return text;
}

// TESTS
static void expect_ids(Bench& bench, const Headline* h, int index, std::vector<uint8_t> ids,
                       const char* what) {
  std::sort(ids.begin(), ids.end());
  if (!h->seen[index] || h->observed[index] != ids) {
    std::string text = std::string("directed: ") + what + ", symbol " + std::to_string(index) +
                       (h->seen[index] ? " has ids {" : " never read {");
    for (auto id : h->observed[index]) text += " " + std::to_string(id);
    bench.fail(text + " }");
  }
}

static Headline* find_finished(Bench& bench, const std::vector<uint8_t>& text) {
  for (auto& h : bench.finished) {
    if (h->text == text) return h.get();
  }
  return nullptr;
}

static void load_and_wait(Bench& bench, ImageRef set, bool junk, bool sparse = false) {
  bench.load_set(set, junk, sparse);
  bench.run_until_idle(20000, "image load");
}

// Adds ways that repeat stored keys with a wrong next state behind the right one, in a later way
// of the same bucket or in bank 1, which the step rule must never take.
static ImageRef with_duplicates(ImageRef set, int* added) {
  auto copy = std::make_shared<ImageSet>(*set);
  wt::Image& image = copy->image;
  *added = 0;
  for (int bank = 0; bank < wt::kBanks; ++bank) {
    for (int b = 0; b < wt::kBankBuckets; ++b) {
      for (int w = 0; w < wt::kWays; ++w) {
        const wt::Way way = set->image.buckets[bank][b][w];
        if (!way.valid) continue;
        wt::Way wrong = way;
        wrong.next = static_cast<uint16_t>((way.next + 1) % image.states);
        for (int later = w + 1; later < wt::kWays; ++later) {
          if (!image.buckets[bank][b][later].valid) {
            image.buckets[bank][b][later] = wrong;
            ++*added;
            break;
          }
        }
        if (bank == 0) {
          auto& other = image.buckets[1][wt::bucket_hash(1, way.state, way.symbol)];
          for (auto& slot : other) {
            if (!slot.valid) {
              slot = wrong;
              ++*added;
              break;
            }
          }
        }
      }
    }
  }
  return copy;
}

static void test_directed(Bench& bench) {
  bench.reset(3);

  // a headline and buffer reads in the first cycle after reset, during the table sweep
  bench.add_headline(0, word("ABCDEFGHIJKLMNOPQRSTUVWXYZ"), bench.now, {});
  bench.probe_reads = true;
  bench.run_until_idle(2000, "headline after reset");

  int duplicates = 0;
  auto set = with_duplicates(make_set(directed_keywords()), &duplicates);
  std::printf("info: directed image carries %d duplicate ways with a wrong next state\n",
              duplicates);
  load_and_wait(bench, set, true);
  std::vector<std::vector<uint8_t>> texts = {
      word("ABC"),
      word("USHERS"),
      word("HISHERSHE"),
      word("QQQQQQQQQQABCDEFGHIJKLMNOP"),           // 16 symbols across windows 0 and 1
      word("QQQQQQQQQQQQQQAB"),                     // ends at position 15
      word("QQQQQQQQQQQQQQQAB"),                    // ends at position 16
      word("QQQQQQQQQQQQQQQQQQQQQQQQQQQQQQAB"),     // ends at position 31
      word("QQQQQQQQQQQQQQQQQQQQQQQQQQQQMNOPQRSQQQQ"),  // starts in window 2 warm-up
      word("XXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXX"),  // a hit at every position
  };
  std::vector<uint8_t> long_text;
  for (int i = 0; i < 252; ++i) long_text.push_back(static_cast<uint8_t>(1 + (i * 7) % 26));
  for (uint8_t s : word("TAIL")) long_text.push_back(s);
  texts.push_back(long_text);
  long t = bench.now + 1;
  for (size_t i = 0; i < texts.size(); ++i) {
    const int lane = static_cast<int>(i % 2);
    t = std::max(t, bench.lane_end(lane) + 12);
    bench.add_headline(lane, texts[i], t, {});
  }
  bench.run_until_idle(20000, "directed headlines");
  if (bench.failed()) return;
  const Headline* abc = find_finished(bench, word("ABC"));
  if (!abc) return bench.fail("directed: ABC not scanned");
  expect_ids(bench, abc, 1, {0}, "AB in ABC");
  expect_ids(bench, abc, 2, {1}, "BC in ABC");
  const Headline* ushers = find_finished(bench, word("USHERS"));
  if (!ushers) return bench.fail("directed: USHERS not scanned");
  expect_ids(bench, ushers, 3, {2, 3}, "SHE and HE in USHERS");
  expect_ids(bench, ushers, 5, {4}, "HERS in USHERS");
  const Headline* sixteen = find_finished(bench, word("QQQQQQQQQQABCDEFGHIJKLMNOP"));
  if (!sixteen) return bench.fail("directed: 16-symbol keyword not scanned");
  expect_ids(bench, sixteen, 25, {6, 7}, "16-symbol keyword and its suffix");
  const Headline* tail = find_finished(bench, long_text);
  if (!tail) return bench.fail("directed: 256-symbol headline not scanned");
  expect_ids(bench, tail, 255, {15}, "keyword on the last symbol");
  const Headline* xs = find_finished(bench, word("XXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXXX"));
  if (!xs) return bench.fail("directed: X run not scanned");
  for (int i = 0; i < 48; ++i) expect_ids(bench, xs, i, {9}, "X at every position");
}

static void test_eset(Bench& bench, std::mt19937& rng) {
  bench.reset(3);
  std::vector<wt::Keyword> set;
  std::set<std::vector<uint8_t>> seen;
  const uint8_t e = 5;
  for (int i = 0; i < 16; ++i) {
    std::vector<uint8_t> w = {e, static_cast<uint8_t>(1 + i)};
    set.push_back({w, static_cast<uint8_t>(i)});
    seen.insert(w);
  }
  std::uniform_int_distribution<int> sym(1, 26);
  std::uniform_int_distribution<int> len(2, 8);
  while (set.size() < 256) {
    std::vector<uint8_t> w;
    const int n = len(rng);
    for (int i = 0; i < n - 1; ++i) w.push_back(static_cast<uint8_t>(sym(rng)));
    w.push_back(e);
    if (seen.count(w)) continue;
    set.push_back({w, static_cast<uint8_t>(set.size())});
    wt::Image image;
    std::string error;
    if (!wt::build_image(set, &image, &error, 1, false)) {
      set.pop_back();
      continue;
    }
    seen.insert(w);
  }
  auto image_set = make_set(set);
  std::printf("info: E-set %zu keywords, %d states, %d stored transitions (banks %d/%d)\n",
              set.size(), image_set->image.states, image_set->image.stored,
              image_set->image.bank_load[0], image_set->image.bank_load[1]);
  int depth2 = 0;
  for (int st = 1; st < image_set->image.states; ++st) {
    for (int c = 0; c < wt::kSyms; ++c) depth2 += image_set->image.depth[image_set->image.delta[st][c]] == 2;
  }
  std::printf("info: E-set transitions into depth-2 states, taken from the depth-2 map: %d\n", depth2);
  load_and_wait(bench, image_set, false);
  std::uniform_int_distribution<int> length(1, 256);
  std::uniform_int_distribution<int> pick(0, 3);
  for (int i = 0; i < 24 && !bench.failed(); ++i) {
    const int lane = i % 2;
    const int n = length(rng);
    std::vector<uint8_t> text = random_text(rng, set, n, 26);
    for (auto& s : text) {
      if (pick(rng) == 0) s = e;
    }
    bench.add_headline(lane, text, bench.lane_end(lane) + 12, {});
  }
  bench.run_until_idle(40000, "E-set headlines");
}

static void test_reject() {
  auto expect_reject = [](const std::vector<wt::Keyword>& set, const char* reason,
                          const char* what) -> std::string {
    wt::Image image;
    std::string error;
    if (wt::build_image(set, &image, &error)) return std::string("builder accepted ") + what;
    if (error.find(reason) == std::string::npos) {
      return std::string("builder rejected ") + what + " for: " + error;
    }
    std::printf("info: rejected %s: %s\n", what, error.c_str());
    return "";
  };
  std::mt19937 rng(7);
  std::string problem;

  std::vector<wt::Keyword> many;
  for (int i = 0; i < 257; ++i) many.push_back({{static_cast<uint8_t>(1 + i % 60), 2}, static_cast<uint8_t>(i)});
  problem += expect_reject(many, "more than 256 keywords", "257 keywords");

  problem += expect_reject({{std::vector<uint8_t>(17, 3), 0}}, "has 17 symbols", "a 17-symbol keyword");

  std::vector<wt::Keyword> deep;
  for (int i = 0; i < 70; ++i) {
    std::vector<uint8_t> w;
    w.push_back(static_cast<uint8_t>(i % 63 + 1));
    for (int j = 1; j < 16; ++j) w.push_back(static_cast<uint8_t>(rng() % 63 + 1));
    deep.push_back({w, static_cast<uint8_t>(i)});
  }
  problem += expect_reject(deep, "more than 1024 states", "1,100 states");

  problem += expect_reject({{word("A"), 0}, {word("BA"), 1}, {word("CBA"), 2}, {word("DCBA"), 3},
                            {word("EDCBA"), 4}},
                           "5 outputs", "five outputs on one state");

  // many keywords ending in one pair: every state ending in EE has a deep transition per symbol
  std::vector<wt::Keyword> pair;
  for (int c = 1; c <= 48; ++c) pair.push_back({{5, 5, static_cast<uint8_t>(c)}, static_cast<uint8_t>(pair.size())});
  std::set<std::vector<uint8_t>> seen;
  while (pair.size() < 248) {
    std::vector<uint8_t> w = {static_cast<uint8_t>(rng() % 26 + 27), static_cast<uint8_t>(rng() % 26 + 27), 5, 5};
    if (seen.insert(w).second) pair.push_back({w, static_cast<uint8_t>(pair.size())});
  }
  problem += expect_reject(pair, "bucket overflow", "the EE pair set");

  // exactly 1,024 states is accepted
  std::vector<wt::Keyword> full;
  for (int i = 0; i < 64; ++i) {
    std::vector<uint8_t> w;
    w.push_back(static_cast<uint8_t>(i));
    const int n = i == 63 ? 15 : 16;
    for (int j = 1; j < n; ++j) w.push_back(static_cast<uint8_t>(rng() % 64));
    full.push_back({w, static_cast<uint8_t>(i)});
  }
  wt::Image image;
  std::string error;
  if (!wt::build_image(full, &image, &error)) {
    problem += "builder rejected a 1,024-state set: " + error;
  } else if (image.states != 1024) {
    problem += "1,024-state set has " + std::to_string(image.states) + " states";
  } else {
    std::printf("info: 1,024-state set accepted, %d stored transitions\n", image.stored);
  }
  if (!problem.empty()) {
    std::printf("FAIL %s: %s\n", kName, problem.c_str());
    std::exit(1);
  }
}

// Polls one buffer every cycle and measures the result of position 15 of a full window.
static void test_latency(Bench& bench) {
  for (int parity = 0; parity < 2 && !bench.failed(); ++parity) {
    bench.reset(3);
    std::vector<wt::Keyword> set = {{word("QRSTUVWXYZABCDEF"), 0}, {word("ZZ"), 1}};
    load_and_wait(bench, make_set(set), false);
    bench.run(parity + 4);
    std::vector<uint8_t> text(32, 26);
    const auto kw = word("QRSTUVWXYZABCDEF");
    std::copy(kw.begin(), kw.end(), text.begin() + 16);  // ends at 31, window 1 position 15
    Headline* h = bench.add_headline(0, text, bench.now, {});
    bench.random_reads = false;
    bench.poll_headline = h;
    bench.poll_seen = -1;
    bench.run_until_idle(400, "latency headline");
    bench.poll_headline = nullptr;
    bench.random_reads = true;
    if (bench.failed()) return;
    const Window* w = h->windows[1].get();
    const long visible = bench.poll_seen;
    if (visible < 0) return bench.fail("latency: position 15 never seen written");
    const long first_write = w->write_at[0];
    const long last_write = w->write_at[kWinBuf - 1];
    std::printf("info: latency, context %d: load at %ld, first step at %ld; position 15 result "
                "visible %ld cycles after the first symbol write, %ld after the last symbol "
                "write\n",
                w->ctx, w->load, w->issue_at[0], visible - first_write, visible - last_write);
    if (visible != w->result_at(15)) bench.fail("latency: measured cycle differs from the step model");
    if (visible - last_write > kScanShare) bench.fail("latency: over the scan share of the budget");
  }
}

// Both lanes with headlines of random length and arrival, images loaded and committed under
// traffic, and a reset in mid-traffic.
static void test_random(Bench& bench, std::mt19937& rng, int rounds, int headlines,
                        bool with_reset) {
  bench.reset(5);
  bench.lowest_context = false;
  bench.write_skip = 0.05;
  auto set = make_set(random_keywords(rng, 256, 8, 16));
  load_and_wait(bench, set, true);
  std::uniform_int_distribution<int> length(1, 256);
  std::uniform_int_distribution<int> beat(1, 8);
  std::uniform_int_distribution<int> gap(0, 30);
  ImageRef plant = set;
  auto add = [&](int lane) {
    std::vector<int> beats;
    const int dense = static_cast<int>(rng() % 2);
    for (int b = 0; b < 40; ++b) beats.push_back(dense ? 8 : beat(rng));
    if (!dense && rng() % 3 == 0) beats[rng() % beats.size()] = 0;  // idle beat
    bench.add_headline(lane, random_text(rng, plant->keywords, length(rng), 8),
                       bench.lane_end(lane) + 12 + gap(rng), beats);
  };
  const long commits_before = bench.stats.commits_in_flight;
  for (int round = 0; round < rounds && !bench.failed(); ++round) {
    auto next = make_set(random_keywords(rng, 40 + static_cast<int>(rng() % 217),
                                         4 + static_cast<int>(rng() % 20), 16));
    for (int i = 0; i < headlines / 3; ++i) add(static_cast<int>(rng() % 2));
    bench.run(200);
    bench.load_set(next, true);
    const long end = bench.now + 60000;
    while (bench.loading() && !bench.failed()) {
      if (bench.now > end) return bench.fail("watchdog: image load under traffic");
      for (int lane = 0; lane < kLanes; ++lane) {
        if (bench.lane_end(lane) < bench.now + 40) add(lane);
      }
      bench.cycle();
    }
    plant = next;
    for (int i = 0; i < headlines / 3; ++i) add(static_cast<int>(rng() % 2));
    if (with_reset && round == rounds - 1) {
      bench.run(300 + static_cast<long>(rng() % 200));
      if (bench.failed()) return;
      bench.reset(3);
      // first cycle after reset: a window starts and buffers are read
      bench.add_headline(0, random_text(rng, set->keywords, 40, 8), bench.now, {});
      bench.probe_reads = true;
      bench.run_until_idle(5000, "headline after reset");
      // the shadow image is empty after reset, so only its used entries are written
      load_and_wait(bench, next, true, true);
      for (int i = 0; i < headlines / 3; ++i) add(static_cast<int>(rng() % 2));
    }
    bench.run_until_idle(400000, "random headlines");
  }
  if (!bench.failed() && bench.stats.commits_in_flight == commits_before) {
    bench.fail("no commit happened with headlines of the old image in flight");
  }
  bench.lowest_context = true;
  bench.write_skip = 0.0;
}

// Back-to-back 256-symbol headlines on both lanes at eight symbols a cycle.
static void test_linerate(Bench& bench, std::mt19937& rng, int headlines) {
  bench.reset(3);
  auto set = make_set(random_keywords(rng, 256, 12, 16));
  load_and_wait(bench, set, false);
  bench.hold = 68;
  bench.check_waits = kEngines == 32;
  const long start = bench.now + 2;
  for (int lane = 0; lane < kLanes; ++lane) {
    long t = start;
    for (int i = 0; i < headlines; ++i) {
      Headline* h = bench.add_headline(lane, random_text(rng, set->keywords, 256, 12), t, {});
      t = h->arrive.back() + 1 + 12;
    }
  }
  bench.stats.peak_contexts = 0;
  bench.stats.peak_buffers = 0;
  bench.run_until_idle(headlines * kLanes * 16 * 70 / kContexts + 2000, "line-rate headlines");
  std::printf("info: line rate, %d headlines of 256 symbols a lane: peak %d contexts, %d result "
              "buffers\n",
              headlines, bench.stats.peak_contexts, bench.stats.peak_buffers);
  bench.hold = 0;
  bench.check_waits = false;
}

// Short headlines in bursts on both lanes, then a flood that fills every context.
static void test_burst(Bench& bench, std::mt19937& rng, int headlines) {
  bench.reset(3);
  auto set = make_set(random_keywords(rng, 200, 6, 8));
  load_and_wait(bench, set, false);
  bench.hold = 68;
  std::uniform_int_distribution<int> length(1, 13);
  for (int lane = 0; lane < kLanes; ++lane) {
    long t = bench.now + 1;
    for (int i = 0; i < headlines; ++i) {
      Headline* h = bench.add_headline(lane, random_text(rng, set->keywords, length(rng), 6), t, {});
      t = h->arrive.back() + 1 + 12;
    }
  }
  bench.stats.peak_contexts = 0;
  bench.stats.peak_buffers = 0;
  bench.run_until_idle(headlines * 40 + 4000, "short-headline burst");
  std::printf("info: short headlines, %d a lane: peak %d contexts, %d result buffers\n", headlines,
              bench.stats.peak_contexts, bench.stats.peak_buffers);
  bench.hold = 0;
  bench.write_max = 4;
  bench.write_skip = 0.2;
  for (int lane = 0; lane < kLanes; ++lane) {
    long t = bench.now + 1;
    for (int i = 0; i < kContexts; ++i) {
      Headline* h = bench.add_headline(lane, random_text(rng, set->keywords, 64, 6), t, {});
      t = h->arrive.back() + 1;
    }
  }
  bench.run_until_idle(kContexts * 200 + 4000, "context flood");
  bench.write_max = kWriteSyms;
  bench.write_skip = 0.0;
  if (!bench.failed() && bench.stats.peak_contexts != kContexts) {
    bench.fail("flood did not fill every context");
  }

  // every context loaded with a fully arrived window, so every engine steps in the same cycles
  const long start = bench.now + 1;
  for (int lane = 0; lane < kLanes; ++lane) {
    long t = start;
    for (int i = 0; i < kContexts / 2 / 15 + 1; ++i) {
      Headline* h = bench.add_headline(lane, random_text(rng, set->keywords, 256, 6), t, {});
      t = h->arrive.back() + 1;
    }
  }
  bench.hold_starts = bench.lane_end(0);
  bench.run_until_idle(4000, "all engines stepping");
  bench.hold_starts = 0;
}

// Loads a second window on a buffer that is still held, which the design must flag.
static void test_dr3(Bench& bench, std::mt19937& rng) {
  bench.reset(3);
  auto set = make_set(random_keywords(rng, 50, 6, 8));
  load_and_wait(bench, set, false);
  bench.skip_buffer_check = true;
  bench.random_reads = false;
  bench.hold = 1000;
  bench.add_headline(0, random_text(rng, set->keywords, 16, 6), bench.now + 1, {});
  bench.add_headline(1, random_text(rng, set->keywords, 16, 6), bench.now + 11, {});
  for (int i = 0; i < 200; ++i) bench.cycle();
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1000000);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? static_cast<uint32_t>(std::strtoul(seed_arg + 6, nullptr, 10)) : 1;
  const char* test_arg = context->commandArgsPlusMatch("test=");
  const std::string test = (test_arg && *test_arg) ? std::string(test_arg + 6) : "all";
  const auto begin = std::chrono::steady_clock::now();

  std::mt19937 rng(seed);
  Bench bench(context.get(), seed);
  const bool all = test == "all";
  const std::string name = std::string(kName) + (all ? "" : " " + test);

  if (test == "dr3") {
    test_dr3(bench, rng);
    if (context->errorCount() > 0) {
      std::printf("PASS %s: the design flagged the reused buffer\n", name.c_str());
      return 0;
    }
    std::printf("FAIL %s: no assertion on a reused buffer\n", name.c_str());
    return 1;
  }

  if (all || test == "reject") test_reject();
  if ((all || test == "directed") && !bench.failed()) test_directed(bench);
  if ((all || test == "eset") && !bench.failed()) test_eset(bench, rng);
  if ((all || test == "latency") && !bench.failed()) test_latency(bench);
  if ((all || test == "linerate") && !bench.failed()) test_linerate(bench, rng, kEngines == 32 ? 24 : 6);
  if ((all || test == "burst") && !bench.failed()) test_burst(bench, rng, kEngines == 32 ? 60 : 20);
  if ((all || test == "random") && !bench.failed()) {
    test_random(bench, rng, 3, kEngines == 32 ? 60 : 30, true);
  }

  const auto& s = bench.stats;
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  auto* d = bench.dut();
  uint32_t pair_min = ~0u;
  uint32_t run_min = ~0u;
  for (int k = 0; k < kCopies; ++k) {
    pair_min = std::min<uint32_t>(pair_min, d->pair_steps[k]);
    run_min = std::min<uint32_t>(run_min, d->pair_run[k]);
  }
  std::printf("info: %ld windows, %ld positions checked, %ld hits, %ld reads (%ld at the cycle "
              "before the last result), %ld images loaded, %ld commits with the old image in "
              "flight\n",
              s.windows, s.positions, s.hits, s.reads, s.exact_reads, s.images_loaded,
              s.commits_in_flight);
  std::printf("info: peak %d of %d contexts, %d of %d result buffers; windows after window 0 "
              "that waited: %ld, window 0 waits: %ld\n",
              s.peak_contexts, kContexts, s.peak_buffers, kEngines * kBuffers, s.window_waits,
              s.window0_waits);
  std::printf("info: full windows, position 15 result after first symbol write <= %ld, after "
              "last symbol write <= %ld cycles\n",
              s.latency_first, s.latency_last);
  std::printf("info: copies with both engines stepping: fewest cycles %u, shortest longest run "
              "%u; cycles with every engine stepping %u\n",
              pair_min, run_min, d->all_steps);
  std::printf("info: %ld cycles in %.1f s (%.0f cycles/s)\n", bench.now, seconds,
              bench.now / seconds);
  if (!bench.failed() && s.hits == 0 && test != "reject") bench.fail("no hits were checked");
  if (!bench.failed() && (all || test == "burst") && (pair_min == 0 || d->all_steps == 0)) {
    bench.fail("no cycle with both engines of every copy, or with every engine, stepping");
  }
  if (bench.failed()) {
    std::printf("FAIL %s: %s\n", name.c_str(), bench.failure.c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
