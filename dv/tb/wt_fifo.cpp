#include "wt_fifo.h"

#include <algorithm>
#include <cstdio>

#include "wt_pcie.h"

namespace wtb {

namespace {

bool bit(const uint32_t* w, int at) { return (w[at / 32] >> (at % 32)) & 1; }

void set_bit(uint32_t* w, int at, bool v) {
  uint32_t mask = 1u << (at % 32);
  if (v) {
    w[at / 32] |= mask;
  } else {
    w[at / 32] &= ~mask;
  }
}

std::string hex(uint64_t v) {
  char text[24];
  snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(v));
  return text;
}

}  // namespace

// PORT LAYOUT

FifoLayout FifoLayout::of_words(int words) {
  FifoLayout l;
  l.bytes = 1;
  while (9 * (2 * l.bytes) + 3 <= 32 * words) l.bytes *= 2;
  return l;
}

uint64_t keep_ones(int n) { return n >= 64 ? ~uint64_t(0) : (uint64_t(1) << n) - 1; }

bool FifoBeat::same(const FifoBeat& other) const {
  return data == other.data && keep == other.keep && last == other.last && user == other.user;
}

bool read_beat(const uint32_t* port, const FifoLayout& layout, FifoBeat* beat) {
  beat->data.assign(layout.bytes, 0);
  beat->keep = 0;
  for (int i = 0; i < layout.bytes; i++) {
    uint8_t b = 0;
    for (int j = 0; j < 8; j++) b |= static_cast<uint8_t>(bit(port, layout.data() + 8 * i + j)) << j;
    beat->data[i] = b;
    if (bit(port, layout.keep() + i)) beat->keep |= uint64_t(1) << i;
  }
  beat->last = bit(port, layout.last());
  beat->user = bit(port, layout.user());
  return bit(port, layout.valid());
}

void write_beat(uint32_t* port, const FifoLayout& layout, const FifoBeat* beat) {
  for (int w = 0; w < layout.words(); w++) port[w] = 0;
  if (beat == nullptr) return;
  for (int i = 0; i < layout.bytes; i++) {
    for (int j = 0; j < 8; j++) set_bit(port, layout.data() + 8 * i + j, (beat->data[i] >> j) & 1);
    set_bit(port, layout.keep() + i, (beat->keep >> i) & 1);
  }
  set_bit(port, layout.last(), beat->last);
  set_bit(port, layout.user(), beat->user);
  set_bit(port, layout.valid(), true);
}

bool StallPattern::in_stretch(int64_t cycle) const {
  if (every <= 0 || cycle < offset) return false;
  return (cycle - offset) % every < length;
}

void PortCount::taken(int64_t cycle, int n) {
  bytes += static_cast<uint64_t>(n);
  beats++;
  if (first < 0) first = cycle;
  last = cycle;
}

std::string HoldCheck::sample(bool valid, bool ready, const FifoBeat& beat) {
  std::string broken;
  if (held_ && !valid) {
    broken = "beat withdrawn before it was taken";
  } else if (held_ && !beat.same(beat_)) {
    broken = "beat changed before it was taken";
  }
  fresh_ = valid && !held_;
  held_ = valid && !ready;
  if (held_) beat_ = beat;
  return broken;
}

void IdleCount::idle(const std::string& text) {
  cycles++;
  if (!counts.empty() && listed_window == windows) {
    counts.back()++;
  } else if (first.size() < 4 && (counts.empty() || last_window != windows)) {
    first.push_back(text);
    counts.push_back(1);
    listed_window = windows;
  }
  last_window = windows;
}

std::string IdleCount::report() const {
  std::string text;
  for (size_t i = 0; i < first.size(); i++) {
    text += "; " + first[i] + ", " + std::to_string(counts[i]) + " idle cycles in that window";
  }
  return text;
}

// H2C SINK

namespace {

constexpr int64_t kHaltReadyDelay = 100;   // host cycles ready stays low after the halt is read

}  // namespace

H2cSink::H2cSink(Pcie* pcie, int chan, const FifoLayout& layout, uint32_t seed)
    : pcie_(pcie), chan_(chan), layout_(layout), rng_(seed) {}

bool H2cSink::drive(int64_t cycle, bool allowed) {
  bool low = pattern.in_stretch(cycle) || (pattern.low_percent > 0 && static_cast<int>(rng_() % 100) < pattern.low_percent);
  int64_t rises = low_until_restart ? restart_at_ : halted_at_;
  bool holding = rises < 0 || cycle < rises + kHaltReadyDelay;
  if (low_until_halt && holding) low = true;
  if (low_from_fault && fail_point() >= 0 && holding) low = true;
  if (continuity_quiet > 0 && phase_ == Phase::kFill) low = true;
  ready_ = allowed && !low;
  return ready_;
}

void H2cSink::reset() {
  pos_ = 0;
  hold_.reset();
  ready_ = false;
  packet_open_ = false;
  closed_ = false;
  past_fail_ = false;
  halted_at_ = -1;
  fault_noted_ = false;
  presented_at_fault_ = -1;
  stream_taken_ = 0;
  phase_ = Phase::kFill;
  need_ = 0;
  presented_at_ = -1;
  restart_at_ = -1;
  restart_from_ = ~uint64_t(0);
  new_stream_at_ = -1;
  new_bytes_ = 0;
  closing_due_ = -1;
  closing_at_ = -1;
  after_halt_taken_ = false;
}

void H2cSink::halted(int64_t cycle) {
  if (halted_at_ < 0) halted_at_ = cycle;
}

void H2cSink::restarted(int64_t cycle, uint64_t from) {
  restart_at_ = cycle;
  restart_from_ = from;
}

// The first beat presented after the restart starts the new stream: the descriptors left from
// before it are gone, and the packet open at the halt must have been closed.
void H2cSink::new_stream(int64_t cycle) {
  new_stream_at_ = cycle;
  halt_open_ = packet_open_;
  halt_closed_ = closed_;
  halt_taken_ = stream_taken_;
  if (packet_open_ && !closed_) {
    fail(where() + " first beat after the restart at host cycle " + std::to_string(cycle) +
         ", but the packet open at the halt was never closed");
  }
  closed_ = false;
  packet_open_ = false;
  pos_ = 0;
  pcie_->drop_before(chan_, restart_from_);
}

void H2cSink::sample(const uint32_t* port, int64_t cycle) {
  FifoBeat b;
  bool valid = read_beat(port, layout_, &b);
  std::string broken = hold_.sample(valid, ready_, b);
  if (!broken.empty()) fail(where() + " " + broken + ", host cycle " + std::to_string(cycle));
  if (valid && hold_.fresh()) presented_at_ = cycle;
  if (closing_due_ >= 0 && cycle >= closing_due_) {
    if (!valid || !b.user) {
      fail(where() + " no closing beat at host cycle " + std::to_string(cycle) +
           ", the cycle after the beat held at the halt was taken with its packet open");
    }
    closing_due_ = -1;
  }
  // a timeout can take effect from 1 us before the host model's deadline, when it holds the parts
  if (!fault_noted_ && (pcie_->error_at(chan_) >= 0 || pcie_->held(chan_))) {
    fault_noted_ = true;
    presented_at_fault_ = valid ? 1 : 0;
  }

  // after the halt only the closing beat may be presented anew
  if (valid && hold_.fresh() && halted_at_ >= 0 && restart_at_ < 0 && !b.user) {
    fail(where() + " beat presented at host cycle " + std::to_string(cycle) + ", after the channel was read as halted at " +
         std::to_string(halted_at_));
  }
  bool taken = valid && ready_;
  if (valid && !ready_) count.waits++;
  ended_ = false;
  crossed_ = false;
  if (taken) {
    count.taken(cycle, __builtin_popcountll(b.keep));
    if (restart_at_ >= 0 && new_stream_at_ < 0 && !b.user && presented_at_ >= restart_at_) new_stream(cycle);
    // with ready low over the halt, the held beat is the first taken after it
    if (holds_at_halt() && halted_at_ >= 0 && !after_halt_taken_) {
      after_halt_taken_ = true;
      if (!b.user && !b.last && presented_at_ < halted_at_) closing_due_ = cycle + 1;
    }
    if (b.user) closing_at_ = cycle;
    if (closed_) {
      fail(where() + " beat taken at host cycle " + std::to_string(cycle) + " after the closing beat");
    } else if (b.user) {
      closing(b);
    } else {
      check(b, cycle);
    }
  }
  if (continuity_quiet > 0) continuity(valid, cycle);
  if (stream_count && stream_from >= 0 && stream_to < 0) {
    if (ready_ && !valid) {
      stream_idle.idle(where() + " idle at host cycle " + std::to_string(cycle) + " with ready high, at stream byte " +
                       std::to_string(stream_taken_) + " of " + std::to_string(pcie_->stream_end(chan_)));
    }
    if (taken) stream_idle.windows++;   // each run of idle cycles is reported apart
    if (stream_taken_ >= pcie_->stream_end(chan_)) stream_to = cycle;
  }
  if (stream_count && stream_from < 0 && taken) stream_from = cycle;
}

// Byte k of a descriptor is on beat k / bytes in lane k % bytes. Only the descriptor's last
// beat may be short, its lanes outside keep are zero, and only the last beat of a descriptor
// with EOP has last. No byte at or past the first failed read may come.
void H2cSink::check(const FifoBeat& b, int64_t cycle) {
  if (pcie_->open(chan_).empty()) {
    fail(where() + " beat with no descriptor open");
    return;
  }
  const Descriptor& d = pcie_->open(chan_).front();
  uint32_t n = std::min<uint32_t>(static_cast<uint32_t>(layout_.bytes), d.len - pos_);
  bool want_last = d.eop && pos_ + n == d.len;
  if (b.keep != keep_ones(static_cast<int>(n)) || b.last != want_last || b.user) {
    fail(where() + " beat keep " + hex(b.keep) + " last " + std::to_string(b.last) + " user " +
         std::to_string(b.user) + " at offset " + std::to_string(pos_) + " of a descriptor of " +
         std::to_string(d.len) + " bytes at " + hex(d.addr) + ", expected keep " + hex(keep_ones(static_cast<int>(n))) +
         " last " + std::to_string(want_last));
  }
  for (uint32_t i = 0; i < n; i++) {
    if (b.data[i] != pcie_->read8(d.addr + pos_ + i)) {
      fail(where() + " data differs from host memory at " + hex(d.addr + pos_ + i) + " (lane " + std::to_string(i) +
           "): " + hex(b.data[i]) + " for " + hex(pcie_->read8(d.addr + pos_ + i)));
      break;
    }
  }
  for (int i = static_cast<int>(n); i < layout_.bytes; i++) {
    if (b.data[i] != 0) {
      fail(where() + " lane " + std::to_string(i) + " outside keep is " + hex(b.data[i]) + " at offset " +
           std::to_string(pos_) + " of a descriptor of " + std::to_string(d.len) + " bytes");
      break;
    }
  }
  uint64_t start = d.offset + pos_;
  int64_t limit = fail_point();
  bool old_stream = start < restart_from_;
  if (limit >= 0 && old_stream && start + n > static_cast<uint64_t>(limit) && !past_fail_) {
    past_fail_ = true;
    fail(where() + " beat of stream bytes " + std::to_string(start) + " to " + std::to_string(start + n - 1) +
         " taken at host cycle " + std::to_string(cycle) + ", but the read of stream byte " + std::to_string(limit) +
         " on failed");
  }
  crossed_ = ((d.addr + pos_) >> 12) != ((d.addr + pos_ + n - 1) >> 12);
  packet_open_ = !b.last;
  stream_taken_ = start + n;
  pos_ += n;
  if (old_stream) {
    pcie_->port_bytes[chan_] += n;
  } else {
    new_bytes_ += n;
  }
  if (pos_ == d.len) {
    ended_ = true;
    pcie_->retire(chan_);
    pos_ = 0;
  }
}

// After a failed read the port may close an open packet with one beat of zeros, keep all ones,
// last and user.
void H2cSink::closing(const FifoBeat& b) {
  bool zero = std::all_of(b.data.begin(), b.data.end(), [](uint8_t v) { return v == 0; });
  if (!zero || b.keep != keep_ones(layout_.bytes) || !b.last) {
    fail(where() + " beat with user set that is not a closing beat: keep " + hex(b.keep) + " last " +
         std::to_string(b.last) + (zero ? "" : ", data not zero"));
  } else if (fail_point() < 0) {
    fail(where() + " closing beat, but none of the channel's reads failed");
  } else if (!packet_open_) {
    fail(where() + " closing beat, but no packet was open: " +
         (count.beats == 1 ? std::string("no beat came before it") : std::string("the beat before it had last")));
  }
  closed_ = true;
  packet_open_ = false;
}

// Beats from the port's position whose bytes all lie below stream byte end
uint64_t H2cSink::beats_held(uint64_t end) const {
  uint64_t n = 0;
  uint32_t at = pos_;
  for (const Descriptor& d : pcie_->open(chan_)) {
    while (at < d.len) {
      uint32_t k = std::min<uint32_t>(static_cast<uint32_t>(layout_.bytes), d.len - at);
      if (d.offset + at + k > end) return n;
      n++;
      at += k;
    }
    at = 0;
  }
  return n;
}

void H2cSink::continuity(bool valid, int64_t cycle) {
  if (phase_ == Phase::kWindow && ready_) {
    if (valid) {
      need_--;
      idle.beats++;
      if (ended_) idle.boundaries++;
      if (crossed_) idle.crossings++;
    } else {
      std::string text = where() + " idle at host cycle " + std::to_string(cycle) + " with ready high, in the window from " +
                         std::to_string(window_from_) + " with " + std::to_string(need_) + " beats held, at stream byte " +
                         std::to_string(stream_taken_);
      if (!pcie_->open(chan_).empty()) {
        const Descriptor& d = pcie_->open(chan_).front();
        text += " (offset " + std::to_string(pos_) + " of descriptor " + std::to_string(d.idx) + ", " +
                std::to_string(d.len) + " bytes at " + hex(d.addr) + ")";
      }
      idle.idle(text);
    }
    if (need_ == 0) phase_ = Phase::kFill;
  }
  if (phase_ != Phase::kDone && pcie_->outstanding(chan_) == 0 && !pcie_->posted(chan_).empty()) {
    phase_ = Phase::kDone;
    return;
  }

  // ready rises once the channel has read nothing for the quiet time: every byte it read is then
  // held in its FIFO, and none has been taken
  if (phase_ != Phase::kFill || !valid || pcie_->open(chan_).empty()) return;
  if (pcie_->open_data_reads(chan_) > 0 || cycle - pcie_->data_activity(chan_) < continuity_quiet) return;
  uint64_t end = pcie_->read_end(chan_);
  const Descriptor& d = pcie_->open(chan_).front();
  need_ = beats_held(end);
  if (continuity_window > 0) {
    uint64_t window_end = std::min<uint64_t>(pcie_->stream_end(chan_), d.offset + pos_ + continuity_window);
    need_ = std::max(need_, beats_held(window_end));
  }
  if (need_ == 0) return;
  uint64_t held = end - (d.offset + pos_);
  if (end < pcie_->stream_end(chan_)) {
    held_min = held_min == 0 ? held : std::min(held_min, held);
    held_max = std::max(held_max, held);
  }
  phase_ = Phase::kWindow;
  window_from_ = cycle + 1;
  idle.windows++;
}

std::vector<std::string> H2cSink::final_check() const {
  std::vector<std::string> out;
  int64_t limit = fail_point();
  if (limit >= 0 && new_stream_at_ < 0 && packet_open_ && !closed_) {
    out.push_back(where() + " reads failed from stream byte " + std::to_string(limit) +
                  " while its packet was open (the latest beat taken, up to stream byte " + std::to_string(stream_taken_) +
                  ", had no last), and no closing beat came");
  }
  if (holds_at_halt() && presented_at_fault_ != 1) {
    out.push_back(where() + " kept ready low for its fault, but " +
                  std::string(presented_at_fault_ < 0 ? "the fault never took effect"
                                                      : "no beat was on the port when it took effect") +
                  ", so the hold rule at the halt was not exercised");
  }
  if (continuity_quiet > 0) {
    if (idle.windows == 0) out.push_back(where() + " continuity: ready never rose on a full FIFO");
    if (idle.cycles > 0) {
      out.push_back(where() + " continuity: " + std::to_string(idle.cycles) + " idle cycles with ready high" +
                    idle.report());
    }
  }
  return out;
}

// C2H SOURCE

C2hSource::C2hSource(int chan, const FifoLayout& layout, uint32_t seed) : chan_(chan), layout_(layout), rng_(seed) {}

// The stream starts again from byte 0, as after a host reset nothing of it is owed.
void C2hSource::reset() {
  ends_.clear();
  planned_ = 0;
  packets_planned_ = 0;
  bad_end_ = -1;
  sent_ = 0;
  presenting_ = false;
  beat_bad_ = false;
  stopped_ = false;
  bad_taken_ = false;
  bad_cycle_ = -1;
  ready_after_bad_ = 0;
  taken_ = 0;
  hold_.reset();
  burst_sent_ = 0;
  pause_until_ = -1;
  bursts_ = 0;
  owed_ = 0;
}

void C2hSource::plan_until(uint64_t at) {
  while (planned_ <= at) {
    uint32_t span = max_length - min_length + 1;
    bool tiny = short_percent > 0 && static_cast<int>(rng_() % 100) < short_percent;
    planned_ += tiny ? 1 + rng_() % 64 : min_length + (span > 1 ? rng_() % span : 0);
    ends_.push_back(planned_);
    if (packets_planned_ == bad_packet) bad_end_ = static_cast<int64_t>(planned_);
    packets_planned_++;
  }
}

uint64_t C2hSource::packet_end_after(uint64_t at) {
  plan_until(at);
  return *std::upper_bound(ends_.begin(), ends_.end(), at);
}

// A beat stays on the port until it is taken. An illegal keep goes on the first beat of the
// chosen packet: a hole in a full beat, or a short beat without last.
bool C2hSource::drive(int64_t cycle, FifoBeat* beat) {
  if (presenting_) {
    *beat = beat_;
    return true;
  }
  if (stopped_) return false;
  if (cycle < start_at || !may_start()) return false;
  bool low = pattern.in_stretch(cycle) || (pattern.low_percent > 0 && static_cast<int>(rng_() % 100) < pattern.low_percent);
  if (low) return false;
  // the first burst also waits for the gap, so the channel has its buffers when it starts
  if (burst_bytes > 0 && pause_until_ < 0) pause_until_ = cycle + gap;
  if (burst_bytes > 0 && cycle < pause_until_) return false;
  bool packet_start = sent_ == 0 || std::binary_search(ends_.begin(), ends_.end(), sent_);
  if (packet_start && sent_ >= budget) {
    stopped_ = true;
    return false;
  }
  if (burst_bytes > 0 && burst_sent_ == 0 && owed_ == 0) {
    // a new burst on an empty FIFO
    bursts_++;
    owed_ = fifo_bytes / static_cast<uint32_t>(layout_.bytes);
    window_from_ = cycle;
    idle.windows++;
  }
  uint64_t end = packet_end_after(sent_);
  int n = static_cast<int>(std::min<uint64_t>(static_cast<uint64_t>(layout_.bytes), end - sent_));
  beat_.data.assign(layout_.bytes, 0);
  for (int i = 0; i < n; i++) beat_.data[i] = stream(sent_ + i);
  beat_.keep = keep_ones(n);
  beat_.last = sent_ + static_cast<uint64_t>(n) == end;
  beat_.user = false;
  beat_bad_ = packet_start && static_cast<int64_t>(end) == bad_end_;
  if (beat_bad_) {
    if (!beat_.last) {
      beat_.keep = keep_ones(layout_.bytes) & ~uint64_t(8);
    } else if (n == 1) {
      beat_.keep = 2;
    } else {
      beat_.keep = keep_ones(n) & ~uint64_t(1);
    }
  }
  beat_bytes_ = n;
  presenting_ = true;
  *beat = beat_;
  return true;
}

void C2hSource::sample(const uint32_t* port, bool ready, int64_t cycle) {
  FifoBeat seen;
  bool valid = read_beat(port, layout_, &seen);
  std::string where = "C2H" + std::to_string(chan_);
  std::string broken = hold_.sample(valid, ready, seen);
  if (!broken.empty()) fail(where + " source " + broken + ", host cycle " + std::to_string(cycle));
  // the port takes no beat after an illegal keep
  if (bad_taken_ && ready) ready_after_bad_++;
  if (!presenting_ || !valid) return;
  bool window = owed_ > 0;
  if (window && !ready) {
    idle.idle(where + " idle at host cycle " + std::to_string(cycle) + " with a beat presented and ready low, burst " +
              std::to_string(bursts_) + " from host cycle " + std::to_string(window_from_) + ", " +
              std::to_string(owed_) + " beats of the empty FIFO left, at stream byte " + std::to_string(sent_));
  }
  if (!ready) {
    count.waits++;
    if (stream_count) {
      stream_idle.idle(where + " ready low at host cycle " + std::to_string(cycle) + " with a beat presented, at stream byte " +
                       std::to_string(sent_));
    }
    return;
  }
  if (stream_count) stream_idle.windows++;
  if (window) {
    owed_--;
    idle.beats++;
    if (beat_.last) idle.boundaries++;
  }
  count.taken(cycle, __builtin_popcountll(beat_.keep));
  if (beat_bad_) {
    bad_taken_ = true;
    bad_at_ = sent_;
    bad_cycle_ = cycle;
    stopped_ = true;
  } else {
    taken_ = sent_ + static_cast<uint64_t>(beat_bytes_);
  }
  sent_ += static_cast<uint64_t>(beat_bytes_);
  presenting_ = false;

  // a burst ends at the first packet end past its length, then the FIFO drains for the gap
  if (burst_bytes > 0) {
    burst_sent_ += static_cast<uint64_t>(beat_bytes_);
    if (beat_.last && burst_sent_ >= burst_bytes) {
      burst_sent_ = 0;
      owed_ = 0;
      pause_until_ = cycle + gap;
    }
  }
}

}  // namespace wtb
