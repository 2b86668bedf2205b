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

// H2C SINK

H2cSink::H2cSink(Pcie* pcie, int chan, const FifoLayout& layout, uint32_t seed)
    : pcie_(pcie), chan_(chan), layout_(layout), rng_(seed) {}

bool H2cSink::drive(int64_t cycle, bool allowed) {
  bool low = pattern.in_stretch(cycle) || (pattern.low_percent > 0 && static_cast<int>(rng_() % 100) < pattern.low_percent);
  ready_ = allowed && !low;
  return ready_;
}

void H2cSink::reset() {
  pos_ = 0;
  held_ = false;
  ready_ = false;
}

void H2cSink::sample(const uint32_t* port, int64_t cycle) {
  FifoBeat b;
  bool valid = read_beat(port, layout_, &b);
  std::string where = "H2C" + std::to_string(chan_);
  if (held_ && !may_withdraw) {
    if (!valid) {
      fail(where + " beat withdrawn before it was taken, host cycle " + std::to_string(cycle));
    } else if (!b.same(held_beat_)) {
      fail(where + " beat changed before it was taken, host cycle " + std::to_string(cycle));
    }
  }
  held_ = false;
  if (!valid) return;
  if (!ready_) {
    held_ = true;
    held_beat_ = b;
    count.waits++;
    return;
  }
  count.taken(cycle, __builtin_popcountll(b.keep));
  check(b);
}

// Byte k of a descriptor is on beat k / bytes in lane k % bytes. Only the descriptor's last
// beat may be short, its lanes outside keep are zero, and only the last beat of a descriptor
// with EOP has last.
void H2cSink::check(const FifoBeat& b) {
  std::string where = "H2C" + std::to_string(chan_);
  if (pcie_->open(chan_).empty()) {
    fail(where + " beat with no descriptor open");
    return;
  }
  const Descriptor& d = pcie_->open(chan_).front();
  uint32_t n = std::min<uint32_t>(static_cast<uint32_t>(layout_.bytes), d.len - pos_);
  bool want_last = d.eop && pos_ + n == d.len;
  if (b.keep != keep_ones(static_cast<int>(n)) || b.last != want_last || b.user) {
    fail(where + " beat keep " + hex(b.keep) + " last " + std::to_string(b.last) + " user " +
         std::to_string(b.user) + " at offset " + std::to_string(pos_) + " of a descriptor of " +
         std::to_string(d.len) + " bytes at " + hex(d.addr) + ", expected keep " + hex(keep_ones(static_cast<int>(n))) +
         " last " + std::to_string(want_last));
  }
  for (uint32_t i = 0; i < n; i++) {
    if (b.data[i] != pcie_->read8(d.addr + pos_ + i)) {
      fail(where + " data differs from host memory at " + hex(d.addr + pos_ + i) + " (lane " + std::to_string(i) +
           "): " + hex(b.data[i]) + " for " + hex(pcie_->read8(d.addr + pos_ + i)));
      break;
    }
  }
  for (int i = static_cast<int>(n); i < layout_.bytes; i++) {
    if (b.data[i] != 0) {
      fail(where + " lane " + std::to_string(i) + " outside keep is " + hex(b.data[i]) + " at offset " +
           std::to_string(pos_) + " of a descriptor of " + std::to_string(d.len) + " bytes");
      break;
    }
  }
  pos_ += n;
  pcie_->port_bytes[chan_] += n;
  if (pos_ == d.len) {
    pcie_->retire(chan_);
    pos_ = 0;
  }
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
  taken_ = 0;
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
  bool low = pattern.in_stretch(cycle) || (pattern.low_percent > 0 && static_cast<int>(rng_() % 100) < pattern.low_percent);
  if (low) return false;
  bool packet_start = sent_ == 0 || std::binary_search(ends_.begin(), ends_.end(), sent_);
  if (packet_start && sent_ >= budget) {
    stopped_ = true;
    return false;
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

void C2hSource::sample(bool valid, bool ready, int64_t cycle) {
  if (!presenting_ || !valid) return;
  if (!ready) {
    count.waits++;
    return;
  }
  count.taken(cycle, __builtin_popcountll(beat_.keep));
  if (beat_bad_) {
    bad_taken_ = true;
    bad_at_ = sent_;
    stopped_ = true;
  } else {
    taken_ = sent_ + static_cast<uint64_t>(beat_bytes_);
  }
  sent_ += static_cast<uint64_t>(beat_bytes_);
  presenting_ = false;
}

}  // namespace wtb
