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

// H2C port sink: takes beats by its stall pattern and checks every byte against the channel's
// open descriptors in host memory
class H2cSink {
 public:
  H2cSink(Pcie* pcie, int chan, const FifoLayout& layout, uint32_t seed);

  StallPattern pattern;
  bool may_withdraw = false;    // the channel is expected to halt, which withdraws its beat
  PortCount count;
  std::function<void(const std::string&)> fail = [](const std::string&) {};

  bool drive(int64_t cycle, bool allowed);   // ready for the coming cycle
  void sample(const uint32_t* port, int64_t cycle);
  void reset();
  uint32_t position() const { return pos_; }

 private:
  void check(const FifoBeat& beat);

  Pcie* pcie_;
  int chan_;
  FifoLayout layout_;
  std::mt19937 rng_;
  bool ready_ = false;
  uint32_t pos_ = 0;            // bytes of the front descriptor already seen
  bool held_ = false;           // a beat was presented and not taken
  FifoBeat held_beat_;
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

  bool drive(int64_t cycle, FifoBeat* beat);   // the beat to present, false for none
  void sample(bool valid, bool ready, int64_t cycle);
  void reset();

  uint8_t stream(uint64_t i) const {
    return static_cast<uint8_t>((i * 131 + chan_ * 17 + (i >> 9) + (i >> 17) * 7) & 0xff);
  }
  uint64_t packet_end_after(uint64_t at);     // first packet end past stream byte at
  uint64_t taken() const { return taken_; }   // stream bytes taken with legal keep
  bool done() const { return stopped_ && !presenting_; }
  bool bad_taken() const { return bad_taken_; }
  uint64_t bad_at() const { return bad_at_; }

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
  uint64_t taken_ = 0;
};

}  // namespace wtb
