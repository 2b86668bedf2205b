#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

namespace wtb {

class Pcie;

// FIFO port struct, fields from the top bit down: valid, data, keep, last, user
struct FifoLayout {
  int bytes = 32;               // data bytes a beat
  int user() const { return 0; }
  int last() const { return 1; }
  int keep() const { return 2; }
  int data() const { return 2 + bytes; }
  int valid() const { return 2 + 9 * bytes; }
  int words() const { return (valid() + 32) / 32; }
  // the widest beat whose struct fits the given number of 32-bit words
  static FifoLayout of_words(int words);
};

struct FifoBeat {
  std::vector<uint8_t> data;
  uint64_t keep = 0;
  bool last = false;
  bool user = false;
  bool same(const FifoBeat& other) const;
};

bool read_beat(const uint32_t* port, const FifoLayout& layout, FifoBeat* beat);
void write_beat(uint32_t* port, const FifoLayout& layout, const FifoBeat* beat);
uint64_t keep_ones(int n);

// Cycles in which a port holds back: a share at random, and one long stretch in every period
struct StallPattern {
  int low_percent = 0;
  int64_t every = 0;            // host cycles, no stretch when 0
  int64_t length = 0;
  int64_t offset = 0;           // the first stretch starts at this cycle
  bool in_stretch(int64_t cycle) const;
};

// Beats and bytes that crossed one port
struct PortCount {
  uint64_t bytes = 0;
  uint64_t beats = 0;
  uint64_t waits = 0;           // cycles with a beat presented and not taken
  int64_t first = -1;           // host cycles of the first and last beat taken
  int64_t last = -1;
  void taken(int64_t cycle, int n);
};

// AXI4-Stream hold rule on one port: a beat presented and not taken stays, unchanged, into the
// next cycle. Only a host reset, which calls reset, may drop it.
class HoldCheck {
 public:
  std::string sample(bool valid, bool ready, const FifoBeat& beat);   // the broken rule, or empty
  void reset() { held_ = false; }
  bool held() const { return held_; }
  bool fresh() const { return fresh_; }   // the beat sampled last was not held from the cycle before

 private:
  bool held_ = false;
  bool fresh_ = false;
  FifoBeat beat_;
};

// Idle cycles a continuity check found on one port, with the first few described
struct IdleCount {
  uint64_t cycles = 0;
  uint64_t windows = 0;         // stretches in which the port must move a beat every cycle
  uint64_t beats = 0;           // beats taken inside them
  uint64_t boundaries = 0;      // descriptor or packet ends crossed inside them
  uint64_t crossings = 0;       // beats whose bytes span a 4 KB host boundary inside them
  std::vector<std::string> first;   // the first idle cycle of each of the first windows with one
  std::vector<uint64_t> counts;     // and the idle cycles of those windows
  uint64_t last_window = 0;
  uint64_t listed_window = 0;   // window of the last one described
  void idle(const std::string& text);
  std::string report() const;
};

// H2C port sink: takes beats by its stall pattern and checks every byte against the channel's
// open descriptors in host memory. Past a failed read only the closing beat may come.
class H2cSink {
 public:
  H2cSink(Pcie* pcie, int chan, const FifoLayout& layout, uint32_t seed);

  StallPattern pattern;
  bool low_until_halt = false;  // ready low until the channel is read as halted
  bool low_from_fault = false;  // ready low from the failed read's issue until the halt is read
  bool low_until_restart = false;   // and on until the channel runs again
  PortCount count;
  std::function<void(const std::string&)> fail = [](const std::string&) {};
  // stream byte from which the channel's reads fail, -1 when none does
  std::function<int64_t()> fail_point = [] { return int64_t(-1); };

  bool drive(int64_t cycle, bool allowed);   // ready for the coming cycle
  void sample(const uint32_t* port, int64_t cycle);
  void reset();
  void halted(int64_t cycle);   // the host read STATUS as halted
  // the host cleared the halted channel and set RUN with new descriptors from stream byte from
  void restarted(int64_t cycle, uint64_t from);
  uint32_t position() const { return pos_; }
  std::vector<std::string> final_check() const;

  // halt figures
  bool packet_open() const { return new_stream_at_ < 0 ? packet_open_ : halt_open_; }
  bool closed() const { return new_stream_at_ < 0 ? closed_ : halt_closed_; }
  int presented_at_fault() const { return presented_at_fault_; }   // -1 no fault, else 0 or 1
  uint64_t stream_taken() const { return new_stream_at_ < 0 ? stream_taken_ : halt_taken_; }

  // restart figures
  bool restarted() const { return restart_at_ >= 0; }
  int64_t new_stream_at() const { return new_stream_at_; }   // host cycle of the first new beat
  uint64_t new_bytes() const { return new_bytes_; }
  int64_t closing_at() const { return closing_at_; }

  // Continuity: ready stays low until the channel has read nothing for quiet cycles, then the
  // beats whose bytes all arrived must cross the port one a cycle, and ready goes low again.
  int64_t continuity_quiet = 0; // host cycles, off when 0
  uint64_t continuity_window = 0;   // stream bytes owed one beat a cycle once ready rises, beyond those read
  IdleCount idle;

  // Stream: from the first beat taken to the last byte of the posted stream, every cycle with
  // ready high and no beat is idle.
  bool stream_count = false;
  IdleCount stream_idle;
  int64_t stream_from = -1;     // host cycles of the first and last beat of the stream
  int64_t stream_to = -1;
  uint64_t held_min = 0;        // fewest bytes held when ready rose, with more of the stream to come
  uint64_t held_max = 0;

 private:
  enum class Phase { kFill, kWindow, kDone };
  void check(const FifoBeat& beat, int64_t cycle);
  void closing(const FifoBeat& beat);
  void new_stream(int64_t cycle);
  void continuity(bool valid, int64_t cycle);
  uint64_t beats_held(uint64_t end) const;
  std::string where() const { return "H2C" + std::to_string(chan_); }

  Pcie* pcie_;
  int chan_;
  FifoLayout layout_;
  std::mt19937 rng_;
  bool ready_ = false;
  uint32_t pos_ = 0;            // bytes of the front descriptor already seen
  HoldCheck hold_;
  bool packet_open_ = false;    // the latest beat taken had no last
  bool closed_ = false;         // the closing beat was taken
  bool past_fail_ = false;      // reported once
  int64_t halted_at_ = -1;
  bool fault_noted_ = false;
  int presented_at_fault_ = -1;
  uint64_t stream_taken_ = 0;   // stream bytes of the data beats taken
  bool holds_at_halt() const { return low_until_halt || low_from_fault; }
  int64_t presented_at_ = -1;   // host cycle the beat on the port was first presented
  int64_t restart_at_ = -1;
  uint64_t restart_from_ = ~uint64_t(0);   // stream offset of the first descriptor after the restart
  int64_t new_stream_at_ = -1;
  uint64_t new_bytes_ = 0;
  int64_t closing_due_ = -1;    // the cycle the closing beat must be presented in
  int64_t closing_at_ = -1;
  bool after_halt_taken_ = false;   // a beat was taken since the halt was read
  bool halt_open_ = false;      // the old stream's figures when the new one starts
  bool halt_closed_ = false;
  uint64_t halt_taken_ = 0;
  bool ended_ = false;          // the beat taken last ended its descriptor
  bool crossed_ = false;        // or spanned a 4 KB host boundary
  Phase phase_ = Phase::kFill;
  uint64_t need_ = 0;           // beats still owed in the window
  int64_t window_from_ = 0;
};

// C2H port source: packets of the channel's byte stream with legal keep, or one illegal keep
class C2hSource {
 public:
  C2hSource(int chan, const FifoLayout& layout, uint32_t seed);

  StallPattern pattern;
  uint32_t min_length = 4096;
  uint32_t max_length = 4096;
  int short_percent = 0;        // packets of 1 to 64 bytes instead
  uint64_t budget = 0;          // the source stops at the first packet end at or past it
  int64_t bad_packet = -1;      // packet whose first beat carries an illegal keep
  PortCount count;
  std::function<void(const std::string&)> fail = [](const std::string&) {};

  // Continuity: bursts of whole packets of at least burst_bytes, each after gap idle cycles, the
  // first gap counted from the source's start. The channel's FIFO is then empty, so the first
  // FIFO-size bytes of a burst must be taken one beat a cycle.
  uint64_t burst_bytes = 0;     // off when 0
  int64_t gap = 0;
  uint32_t fifo_bytes = 2048;
  IdleCount idle;

  // Stream: the source presents nothing before start_at and until may_start allows it, then
  // every cycle with a beat presented and ready low is idle.
  bool stream_count = false;
  int64_t start_at = 0;
  std::function<bool()> may_start = [] { return true; };
  IdleCount stream_idle;

  bool drive(int64_t cycle, FifoBeat* beat);   // the beat to present, false for none
  void sample(const uint32_t* port, bool ready, int64_t cycle);   // the port as driven
  void reset();

  uint8_t stream(uint64_t i) const {
    return static_cast<uint8_t>((i * 131 + chan_ * 17 + (i >> 9) + (i >> 17) * 7) & 0xff);
  }
  uint64_t packet_end_after(uint64_t at);     // first packet end past stream byte at
  uint64_t taken() const { return taken_; }   // stream bytes taken with legal keep
  bool done() const { return stopped_ && !presenting_; }
  bool bad_taken() const { return bad_taken_; }
  uint64_t bad_at() const { return bad_at_; }
  int64_t bad_cycle() const { return bad_cycle_; }
  uint64_t ready_after_bad() const { return ready_after_bad_; }   // cycles with ready high since

 private:
  void plan_until(uint64_t at);

  int chan_;
  FifoLayout layout_;
  std::mt19937 rng_;
  std::deque<uint64_t> ends_;   // planned packet ends in the stream
  uint64_t planned_ = 0;
  int64_t packets_planned_ = 0;
  int64_t bad_end_ = -1;        // end of the packet with the illegal keep
  uint64_t sent_ = 0;           // stream offset of the next beat
  bool presenting_ = false;
  FifoBeat beat_;
  int beat_bytes_ = 0;
  bool beat_bad_ = false;
  bool stopped_ = false;
  bool bad_taken_ = false;
  uint64_t bad_at_ = 0;
  int64_t bad_cycle_ = -1;
  uint64_t ready_after_bad_ = 0;
  uint64_t taken_ = 0;
  HoldCheck hold_;
  uint64_t burst_sent_ = 0;
  int64_t pause_until_ = -1;
  uint64_t bursts_ = 0;
  uint64_t owed_ = 0;           // beats of the burst's window still to be taken
  int64_t window_from_ = 0;
};

}  // namespace wtb
