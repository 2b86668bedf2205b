#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "wt_model.h"

namespace wtb {

struct CaseFrame {
  int line = 0;
  int segment = 0;
  int64_t start = 0;            // segment-relative line cycle, the frame starts no earlier
  std::vector<uint8_t> bytes;   // destination address to the end of the payload
  bool fcs_bad = false;         // FCS of the pcap record does not match
};

struct CaseReset {
  bool line = true;             // line domain, else host domain
  int segment = 0;
  int64_t at = 0;               // segment-relative line cycle of the assertion
  int64_t cycles = 0;           // in the domain's own clock
};

// Other tables loaded during traffic and committed within the same line epoch
struct CaseLoad {
  int segment = 0;
  int64_t at = 0;                     // segment-relative line cycle of the first table write
  wtm::Config config;                 // the tables and settings registers the load leaves
  bool arm = false;                   // ARM words written once the commit is counted
  std::array<uint64_t, 4> arm_words{};
  int commit_segment = -1;
  int64_t commit_at = 0;              // COMMIT write, no earlier than the load's last table write
  uint8_t commit_bits = 0;            // wt_commit_t
};

// A value deposited into the low half of a line counter from the testbench, then read through
// BAR0: exact before and after, and back to back while the counter runs over the carry
struct CaseDeposit {
  int counter = 0;              // counter index, RX_FRAMES0 or RX_FRAMES1
  int segment = 0;
  int64_t at = 0;               // segment-relative line cycle of the deposit
  uint32_t low = 0;
  int64_t reads_from = 0;       // back-to-back reads from at + reads_from to at + reads_to
  int64_t reads_to = 0;
};

struct Case {
  std::string name;
  wtm::Config config;
  std::array<std::vector<CaseFrame>, 2> frames;
  std::vector<CaseReset> resets;
  int segments = 1;
  int kill_segment = -1;
  int64_t kill_at = -1;
  int tready_low_percent = 0;
  uint32_t tready_seed = 1;
  int64_t tready_stall_at = -1;     // segment 0 line cycle of a long ord_tready stall
  int64_t tready_stall_cycles = 0;
  int64_t drain = 3000;
  bool bar0_errors = false;
  std::vector<std::string> dma;   // use case 5 options, empty without DMA
  int fault_free_exact = -1;      // first orders of the same traffic without host faults, by the model
  int fault_free_flagged = -1;
  std::vector<std::string> expects;   // use-case targets, see wt_expect.h
  std::vector<std::pair<int, int64_t>> reloads;  // segment and cycle of a reload of the same tables
  std::vector<CaseLoad> loads;        // in commit order
  int kill_write_segment = -1;        // KILL register write, segment-relative line cycle
  int64_t kill_write_at = -1;
  int tod_step_segment = -1;          // the ToD jumps forward from this segment-relative cycle
  int64_t tod_step_at = 0;
  int64_t tod_step_ps = 0;
  bool mac_late = false;              // the MACs react to tready one cycle late
  int64_t counter_read_lead = -1;     // frame counters read this many cycles before each line reset
  std::vector<CaseDeposit> deposits;
  int64_t reset_values_lead = -1;     // every register read after each reset, other values written before
};

bool load_case(const std::string& path, Case* result, std::string* error);

// Plays one line's frames: one beat a cycle, starting each frame at its segment base plus its
// start cycle, or when the previous frame ends. A beat that is not taken is presented again
// unchanged. A late MAC starts a beat only after a cycle in which it saw tready high, as one that
// registers tready does, so it presents a beat in the cycle tready falls and holds it.
class Mac {
 public:
  explicit Mac(const std::vector<CaseFrame>* frames, bool late = false) : frames_(frames), late_(late) {}
  // Beat presented in an absolute line period, given the base period of each started segment and
  // tready of the period before
  bool beat(int64_t period, const std::vector<int64_t>& segment_base, bool ready_before, wtm::RxBeat* out);
  void advance();               // the presented beat was transferred
  bool in_frame() const { return beat_ > 0; }   // a frame started and not ended
  bool segment_done(int segment) const;
  bool done() const { return next_ >= frames_->size(); }
  size_t frame_index() const { return next_; }

 private:
  const std::vector<CaseFrame>* frames_;
  bool late_ = false;
  size_t next_ = 0;
  int beat_ = -1;               // beat of frame next_ being presented, -1 before its start
  bool presented_ = false;
};

// ord_tready pattern, the same for every run of a case
class ReadyPattern {
 public:
  ReadyPattern(int low_percent, uint32_t seed, int64_t stall_at = -1, int64_t stall_cycles = 0)
      : low_(low_percent), seed_(seed), stall_at_(stall_at), stall_cycles_(stall_cycles) {}
  // segment_base is the line period of segment 0's cycle 0, -1 before it starts
  bool ready(int64_t period, int64_t segment_base) const;

 private:
  int low_;
  uint32_t seed_;
  int64_t stall_at_;
  int64_t stall_cycles_;
};

// Time source: seconds and nanoseconds advancing by the line period, near a second boundary
struct TimeSource {
  uint64_t start_seconds = 1700000000ull;
  uint64_t start_fraction_ps = 999948800000ull;  // a second ends at period 20,000, inside the traffic
  int64_t step_period = -1;                        // forward ToD step from this period on
  uint64_t step_ps = 0;
  uint64_t tod(int64_t period) const;
  int64_t period_of(uint64_t tod) const;   // inverse of tod, -1 when no period gives it
};

}  // namespace wtb
