#include "wt_pcie.h"

#include <algorithm>
#include <cstdio>
#include <limits>
#include <memory>
#include <set>

namespace wtb {

namespace {

uint64_t get(const uint32_t* w, int low, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    if ((w[bit / 32] >> (bit % 32)) & 1) v |= uint64_t(1) << i;
  }
  return v;
}

void put(uint32_t* w, int low, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    uint32_t mask = 1u << (bit % 32);
    if ((v >> i) & 1) {
      w[bit / 32] |= mask;
    } else {
      w[bit / 32] &= ~mask;
    }
  }
}

std::string hex(uint64_t v) {
  char text[24];
  snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(v));
  return text;
}

int ones(int v) { return __builtin_popcount(static_cast<unsigned>(v)); }

// RQ beat (381 bits) and RC beat (342 bits)
constexpr int kRqValid = 380, kRqSop = 379, kRqEop = 378, kRqKeep = 370, kRqData = 114;
constexpr int kRqKind = 111, kRqAddr = 47, kRqDwords = 36, kRqFirstBe = 32, kRqLastBe = 28, kRqRequester = 12,
              kRqTag = 4;
constexpr int kRcWords = 11;
constexpr int kRcValid = 341, kRcSop = 340, kRcEop = 339, kRcKeep = 331, kRcData = 75;
constexpr int kRcStatus = 72, kRcByteCount = 59, kRcLower = 52, kRcDwords = 41, kRcRequester = 25, kRcCompleter = 9,
              kRcTag = 1, kRcPoisoned = 0;
constexpr uint16_t kCompleterId = 0x0100;
constexpr int64_t kNever = std::numeric_limits<int64_t>::max() / 4;
constexpr int kIssueSlack = 20;       // host cycles from an error to the last read it may let out
constexpr int kHoldLimit = 2000;      // host cycles a channel's parts are held at most

}  // namespace

// LAYOUT

int Pcie::region_chan(uint64_t a) {
  if ((a >> 39) == 0x20) return static_cast<int>((a >> 36) & 7);
  return -1;
}

int Pcie::ring_chan(uint64_t a) {
  if ((a >> 32) != 1) return -1;
  uint64_t k = (a - 0x100000000ull) >> 20;
  return k < kChans ? static_cast<int>(k) : -1;
}

// HOST MEMORY

// Bytes never written read as a hash of their address, so buffers need no fill.
uint8_t Pcie::read8(uint64_t a) const {
  auto it = mem_.find(a);
  if (it != mem_.end()) return it->second;
  uint64_t x = (a ^ (a >> 29)) * 0x9e3779b97f4a7c15ull;
  return static_cast<uint8_t>(x >> 56);
}

uint64_t Pcie::read64(uint64_t a) const {
  uint64_t v = 0;
  for (int i = 0; i < 8; i++) v |= uint64_t(read8(a + i)) << (8 * i);
  return v;
}

void Pcie::write64(uint64_t a, uint64_t v) {
  for (int i = 0; i < 8; i++) mem_[a + i] = static_cast<uint8_t>(v >> (8 * i));
}

// RINGS

void Pcie::ring_reset(int chan, int log_size) {
  log_size_[chan] = log_size;
  tail_[chan] = 0;
  open_[chan].clear();
  posted_[chan].clear();
  stream_end_[chan] = 0;
  read_end_[chan] = 0;
}

void Pcie::drop_before(int chan, uint64_t offset) {
  while (!open_[chan].empty() && open_[chan].front().offset < offset) open_[chan].pop_front();
}

uint64_t Pcie::alloc(int chan, uint32_t len) {
  if (next_buffer_[chan] == 0) next_buffer_[chan] = region(chan) + 0x1000;
  uint64_t a = next_buffer_[chan];
  next_buffer_[chan] = (a + len + 4095 + 512 * roll(8)) & ~uint64_t(511);
  return a;
}

void Pcie::post(int chan, uint64_t addr, uint32_t len, bool irq, bool eop) {
  Descriptor d;
  d.addr = addr;
  d.len = len;
  d.irq = irq;
  d.eop = eop;
  d.idx = tail_[chan];
  d.offset = stream_end_[chan];
  stream_end_[chan] += len;
  posted_[chan].push_back(d);
  uint64_t slot = ring_addr(chan) + 16 * uint64_t(tail_[chan]);
  write64(slot, addr);
  write64(slot + 8, (uint64_t(eop) << 33) | (uint64_t(irq) << 32) | len);
  tail_[chan] = (tail_[chan] + 1) % (1 << log_size_[chan]);
  open_[chan].push_back(d);
}

// PORTS

void Pcie::reset() {
  reads_.clear();
  parts_.clear();
  rc_active_ = false;
  rc_valid_ = false;
  in_tlp_ = false;
  for (int& r : index_read_) r = -1;
  returns_.clear();
  ph_ = settings.posted_hdr;
  pd_ = settings.posted_data;
  nph_ = settings.nonposted_hdr;
  sent_ph_ = sent_pd_ = sent_nph_ = 0;
  now_ph_ = now_pd_ = now_nph_ = 0;
  // the streams start again from byte 0 after a host reset
  for (int k = 0; k < kChans; k++) {
    forget(k);
    held_since_[k] = error_at_[k] = stop_at_[k] = spoiled_[k] = -1;
    open_data_[k] = 0;
    data_activity_[k] = 0;
    read_end_[k] = 0;
  }
  timeout_effects_.clear();
}

void Pcie::sample(const uint32_t* rq, bool rq_ready, const uint32_t* rc, bool rc_ready, const uint32_t* link) {
  cycle_++;
  requester_id_ = static_cast<uint16_t>(get(link, 9, 16));
  msix_open_ = get(link, 1, 1) && !get(link, 0, 1);
  if (msix_open_) masked_messages_ = 0;
  now_ph_ = now_pd_ = now_nph_ = 0;

  // faults that take effect at a time: timeouts, and parts held too long
  for (auto it = timeout_effects_.begin(); it != timeout_effects_.end();) {
    if (it->first <= cycle_) {
      if (it->second < 0) {
        hold(-it->second - 1);
      } else {
        error(it->second);
      }
      it = timeout_effects_.erase(it);
    } else {
      ++it;
    }
  }
  for (int k = 0; k < kChans; k++) {
    if (held_since_[k] >= 0 && cycle_ >= held_since_[k] + kHoldLimit) release(k);
  }

  // requests
  if (get(rq, kRqValid, 1) && rq_ready) {
    rq_beats++;
    bool sop = get(rq, kRqSop, 1);
    if (sop) {
      if (in_tlp_) fail("RQ sop inside a TLP");
      if (!get(link, 25, 1) || !get(link, 2, 1)) fail("request with link down or bus master disabled");
      in_tlp_ = true;
      payload_.clear();
      kind_ = static_cast<int>(get(rq, kRqKind, 3));
      addr_ = get(rq, kRqAddr, 64);
      dwords_ = static_cast<int>(get(rq, kRqDwords, 11));
      first_be_ = static_cast<int>(get(rq, kRqFirstBe, 4));
      last_be_ = static_cast<int>(get(rq, kRqLastBe, 4));
      requester_ = static_cast<int>(get(rq, kRqRequester, 16));
      tag_ = static_cast<int>(get(rq, kRqTag, 8));
      int credit_ph = static_cast<int>((credit_seen_ >> 20) & 0xff);
      int credit_pd = static_cast<int>((credit_seen_ >> 8) & 0xfff);
      int credit_nph = static_cast<int>(credit_seen_ & 0xff);
      if (kind_ == 0) {
        now_nph_ = 1;
        if (credit_nph - sent_nph_ < 1) fail("MRd without a non-posted header credit");
      } else {
        now_ph_ = 1;
        now_pd_ = (4 * dwords_ + 15) / 16;
        if (credit_ph - sent_ph_ < 1 || credit_pd - sent_pd_ < now_pd_) fail("MWr without posted credits");
      }
    } else if (!in_tlp_) {
      fail("RQ beat without sop");
    }
    if (in_tlp_) {
      int keep = static_cast<int>(get(rq, kRqKeep, 8));
      int n = ones(keep);
      bool eop = get(rq, kRqEop, 1);
      if (keep != (1 << n) - 1 || (!eop && n != 8)) fail("RQ dw_keep " + hex(keep));
      for (int d = 0; d < n; d++) payload_.push_back(static_cast<uint32_t>(get(rq, kRqData + 32 * d, 32)));
      if (eop) {
        in_tlp_ = false;
        on_request();
      }
    }
  }

  // completions
  rc_taken_ = rc_valid_ && rc_ready;
  if (rc_taken_) {
    if (rc_beat_ == rc_beats_ - 1) {
      delivered(rc_part_);
      rc_active_ = false;
    } else {
      rc_beat_++;
    }
  }
  (void)rc;

  // credits: the level falls in the cycle after the TLP, visible one cycle later
  ph_ -= sent_ph_;
  pd_ -= sent_pd_;
  nph_ -= sent_nph_;
  sent_ph_ = now_ph_;
  sent_pd_ = now_pd_;
  sent_nph_ = now_nph_;
  if (now_ph_ + now_nph_ > 0) {
    returns_.push_back({cycle_ + settings.credit_delay + roll(settings.credit_delay / 2 + 1), now_ph_, now_pd_,
                        now_nph_});
  }
  while (!returns_.empty() && returns_.front().at <= cycle_) {
    ph_ += returns_.front().ph;
    pd_ += returns_.front().pd;
    nph_ += returns_.front().nph;
    returns_.pop_front();
  }
}

void Pcie::drive(uint32_t* rc, bool* rq_ready, uint32_t* credit) {
  // a beat not taken stays on the port unchanged
  if (!rc_valid_ || rc_taken_) {
    if (!rc_active_) rc_active_ = pick();
    bool show = rc_active_ && (rc_beat_ > 0 || roll(100) < settings.rc_valid_percent);
    for (int w = 0; w < kRcWords; w++) rc[w] = 0;
    rc_valid_ = show;
    if (show) {
      const Part& p = rc_part_;
      uint64_t base = p.addr & ~uint64_t(3);
      int dwords = p.status != 0 ? 0 : static_cast<int>(((p.addr + p.len + 3) >> 2) - (p.addr >> 2));
      put(rc, kRcValid, 1, 1);
      put(rc, kRcSop, 1, rc_beat_ == 0);
      put(rc, kRcEop, 1, rc_beat_ == rc_beats_ - 1);
      for (int j = 0; j < 8; j++) {
        int d = 8 * rc_beat_ + j;
        if (d >= dwords) break;
        put(rc, kRcKeep + j, 1, 1);
        uint32_t word = 0;
        for (int i = 0; i < 4; i++) {
          uint8_t b = read8(base + 4 * d + i);
          if (p.poisoned) b ^= 0xff;
          if (p.stray) b ^= 0x5a;
          word |= uint32_t(b) << (8 * i);
        }
        put(rc, kRcData + 32 * j, 32, word);
      }
      if (rc_beat_ == 0) {
        put(rc, kRcStatus, 3, p.status);
        put(rc, kRcByteCount, 13, p.byte_count + p.byte_count_error);
        put(rc, kRcLower, 7, (p.addr + p.lower_error) & 0x7f);
        put(rc, kRcDwords, 11, dwords);
        put(rc, kRcRequester, 16, requester_id_);
        put(rc, kRcCompleter, 16, kCompleterId);
        put(rc, kRcTag, 8, reads_[p.read].tag);
        put(rc, kRcPoisoned, 1, p.poisoned);
      }
    }
  }
  ready_ = roll(100) < settings.rq_ready_percent;
  *rq_ready = ready_;
  credit_seen_ = (uint32_t(ph_ & 0xff) << 20) | (uint32_t(pd_ & 0xfff) << 8) | uint32_t(nph_ & 0xff);
  *credit = credit_seen_;
}

// REQUESTS

void Pcie::on_request() {
  if (requester_ != requester_id_) fail("request with requester ID " + hex(requester_));
  if (kind_ == 0) {
    if (!payload_.empty()) fail("MRd with payload");
    on_read();
  } else if (kind_ == 1) {
    on_write();
  } else {
    fail("RQ TLP of kind " + std::to_string(kind_));
  }
}

bool Pcie::live(int id) const {
  const Read& r = reads_.at(id);
  return !r.done && cycle_ < r.issue + settings.timeout_cycles - 300;
}

void Pcie::on_read() {
  reads++;
  uint64_t start = addr_ & ~uint64_t(3);
  if (first_be_ == 0 || dwords_ == 0) {
    fail("MRd with no bytes");
    return;
  }
  while (!((first_be_ >> (start & 3)) & 1)) start++;
  int bytes = dwords_ == 1 ? ones(first_be_) : ones(first_be_) + 4 * (dwords_ - 2) + ones(last_be_);
  if (bytes > 512) fail("MRd of " + std::to_string(bytes) + " bytes");
  if ((start >> 12) != ((start + bytes - 1) >> 12)) fail("MRd at " + hex(start) + " crosses 4 KB");
  int chan = ring_chan(start);
  bool desc = chan >= 0;
  if (!desc) chan = region_chan(start);
  if (chan < 0 || (!desc && chan >= 4)) {
    fail("MRd at " + hex(start) + " outside every ring and H2C buffer");
    chan = 0;
  }
  if (stop_at_[chan] >= 0 && cycle_ > stop_at_[chan]) {
    fail((chan < 4 ? "H2C" : "C2H") + std::to_string(chan % 4) + " read at " + hex(start) +
         " issued after the channel went into error or abort");
  }
  int index = tag_ & 31;
  int prev = index_read_[index];
  if (prev >= 0) {
    if (live(prev)) fail("tag index " + std::to_string(index) + " reissued while its read is live");
    if (((reads_[prev].tag >> 5) + 1) % 8 != (tag_ >> 5)) fail("tag generation out of order on index " + std::to_string(index));
  }
  Read r;
  r.tag = static_cast<uint8_t>(tag_);
  r.addr = start;
  r.bytes = bytes;
  r.chan = chan;
  r.desc = desc;
  r.issue = cycle_;
  int id = next_read_++;
  reads_[id] = r;
  index_read_[index] = id;
  if (!desc) {
    open_data_[chan]++;
    data_activity_[chan] = cycle_;
    read_end_[chan] = std::max<uint64_t>(read_end_[chan], stream_offset(chan, start) + static_cast<uint64_t>(bytes));
  }

  // late parts waiting for their index to be issued again go now
  for (Part& p : parts_) {
    if (p.stale && (reads_[p.read].tag & 31) == index && p.read != id) {
      p.stale = false;
      p.at = cycle_ + 1;
    }
  }
  plan(id);
}

void Pcie::plan(int id) {
  Read& r = reads_[id];
  int64_t at = cycle_ + settings.latency + (settings.jitter > 0 ? roll(settings.jitter) : 0);
  int offset = 0;
  int seq = 0;
  while (offset < r.bytes) {
    uint64_t a = r.addr + offset;
    int span = settings.split256 ? 256 - static_cast<int>(a & 255)
                                 : 64 - static_cast<int>(a & 63) + 64 * roll(3);
    int len = std::min(span, r.bytes - offset);
    Part p;
    p.read = id;
    p.seq = seq++;
    p.addr = a;
    p.len = len;
    p.byte_count = r.bytes - offset;
    p.at = at;
    parts_.push_back(p);
    offset += len;
  }
  r.parts = seq;
  if (!r.desc) {
    int n = ++data_reads_[r.chan];
    for (FaultPlan& f : faults) {
      if (f.chan != r.chan || f.read != n) continue;
      // the requester takes low indexes first, so a late part waits for a reissue only on one of them
      if (f.kind == Fault::kStale && (r.tag & 31) > 3) {
        f.read++;
        continue;
      }
      apply_fault(id, f);
    }
    if (held(r.chan)) {
      for (Part& p : parts_) {
        if (p.read == id && !p.stray) {
          p.held = true;
          p.at = kNever;
        }
      }
    }
  }
  if (!r.desc && ((settings.drop_chans >> r.chan) & 1) && roll(1000) < settings.drop_permille) {
    int victim = roll(seq);
    for (auto it = parts_.begin(); it != parts_.end();) {
      it = (it->read == id && it->seq >= victim) ? parts_.erase(it) : it + 1;
    }
    dropped_reads++;
    spoil(r.chan, r.addr);
  } else if (!r.desc && ((settings.poison_chans >> r.chan) & 1) && roll(1000) < settings.poison_permille) {
    int victim = roll(seq);
    for (Part& p : parts_) {
      if (p.read == id && p.seq == victim) p.poisoned = true;
    }
    spoil(r.chan, r.addr);
  }
}

void Pcie::spoil(int chan, uint64_t addr) {
  int64_t offset = static_cast<int64_t>(stream_offset(chan, addr));
  if (spoiled_[chan] < 0 || offset < spoiled_[chan]) spoiled_[chan] = offset;
}

// A fault that acts on arrival is answered only once the channel's earlier data reads are over and
// their data has had time to reach the port, so a held port has a beat on it when the fault acts.
bool Pcie::behind_earlier(int id) {
  constexpr int64_t kToPort = 100;
  Read& r = reads_[id];
  bool on_arrival = r.fault >= 0 && r.fault != static_cast<int>(Fault::kTimeout) && r.fault != static_cast<int>(Fault::kLate) &&
                    r.fault != static_cast<int>(Fault::kStale) && r.fault != static_cast<int>(Fault::kAbort);
  if (r.desc || !on_arrival || !((settings.fault_after_chans >> r.chan) & 1)) return false;
  if (r.after < 0) {
    for (auto it = reads_.begin(); it != reads_.end() && it->first < id; ++it) {
      if (it->second.chan == r.chan && !it->second.desc && live(it->first)) return true;
    }
    r.after = cycle_;
  }
  return cycle_ < r.after + kToPort;
}

bool Pcie::pick() {
  std::vector<size_t> candidates;
  for (size_t i = 0; i < parts_.size(); i++) {
    const Part& p = parts_[i];
    if (p.at <= cycle_ && p.seq == reads_[p.read].next && !behind_earlier(p.read)) {
      candidates.push_back(i);
      if (!settings.reorder) break;
    }
  }
  if (candidates.empty()) return false;
  size_t i = candidates[settings.reorder ? roll(static_cast<int>(candidates.size())) : 0];
  rc_part_ = parts_[i];
  parts_.erase(parts_.begin() + i);
  int dwords = static_cast<int>(((rc_part_.addr + rc_part_.len + 3) >> 2) - (rc_part_.addr >> 2));
  rc_beat_ = 0;
  rc_beats_ = rc_part_.status != 0 ? 1 : (dwords + 7) / 8;
  return true;
}

void Pcie::delivered(const Part& p) {
  completions++;
  Read& r = reads_[p.read];
  bool was_done = r.done;
  r.next++;
  bool dropped = p.stray || r.done;
  if (dropped) expect_dropped++;
  if (p.fault >= 0) fault_parts[p.fault]++;
  if (r.fault == static_cast<int>(Fault::kLate) && p.stray) quarantine_parts++;
  if (r.fault == static_cast<int>(Fault::kStale) && p.stray) stale_parts++;
  if (!dropped && (p.poisoned || p.status != 0)) expect_poisoned++;
  if (!dropped && (p.status != 0 || p.byte_count_error != 0 || p.lower_error != 0)) r.done = true;
  if (!dropped && p.fault >= 0) error(r.chan);
  if (cycle_ >= r.issue + settings.timeout_cycles) late_parts++;
  if (p.poisoned) poisoned_parts++;
  r.sent += p.len;
  if (!r.desc) read_bytes[r.chan] += p.len;
  if (r.sent >= r.bytes) r.done = true;
  if (!r.desc) {
    data_activity_[r.chan] = cycle_;
    if (r.done && !was_done) open_data_[r.chan]--;
  }
}

// FAULTS

void Pcie::apply_fault(int id, const FaultPlan& f) {
  Read& r = reads_[id];
  r.fault = static_cast<int>(f.kind);
  int victim = roll(r.parts);
  spoil(r.chan, r.addr);
  bool timeout = f.kind == Fault::kTimeout || f.kind == Fault::kLate || f.kind == Fault::kStale;
  bool ends = f.kind == Fault::kUr || f.kind == Fault::kCa;
  for (auto it = parts_.begin(); it != parts_.end();) {
    Part& p = *it;
    if (p.read != id || p.seq < victim) {
      ++it;
      continue;
    }
    if ((ends && p.seq > victim) || (f.kind == Fault::kTimeout)) {
      it = parts_.erase(it);
      continue;
    }
    if (p.seq == victim && f.kind != Fault::kAbort) p.fault = r.fault;
    switch (f.kind) {
      case Fault::kUr:
        p.status = 1;
        break;
      case Fault::kCa:
        p.status = 4;
        break;
      case Fault::kByteCount:
        if (p.seq == victim) p.byte_count_error = 4;
        p.stray = p.seq > victim;
        break;
      case Fault::kLowerAddr:
        if (p.seq == victim) p.lower_error = 4;
        p.stray = p.seq > victim;
        break;
      case Fault::kPoison:
        p.poisoned = p.seq == victim;
        break;
      case Fault::kLate:
        // inside the quarantine: 10 us after the timeout, well before T + Q
        p.stray = true;
        p.at = r.issue + settings.timeout_cycles + 10 * settings.tick;
        break;
      case Fault::kStale:
        p.stray = true;
        p.stale = true;
        p.at = kNever;
        break;
      default:
        break;
    }
    ++it;
  }
  if (timeout) {
    expect_timeouts++;
    // the hold starts before the earliest expiry (T-1 us), so the drain has tags to wait for
    timeout_effects_.push_back({r.issue + settings.timeout_cycles - settings.tick - 50, -r.chan - 1});
    timeout_effects_.push_back({r.issue + settings.timeout_cycles, r.chan});
  }
  if (f.kind == Fault::kAbort) {
    hold(r.chan);
    for (Part& p : parts_) {
      if (p.read == id) {
        p.held = true;
        p.at = kNever;
      }
    }
    if (on_abort) on_abort(r.chan);
  }
}

// Reads of the channel still waiting are held, so the channel has tags in flight while it drains.
void Pcie::error(int chan) {
  if (error_at_[chan] >= 0) return;
  error_at_[chan] = cycle_;
  if (stop_at_[chan] < 0) stop_at_[chan] = cycle_ + kIssueSlack;
  hold(chan);
}

void Pcie::hold(int chan) {
  if (held_since_[chan] >= 0) return;
  held_since_[chan] = cycle_;
  for (Part& p : parts_) {
    const Read& r = reads_[p.read];
    if (r.chan == chan && !r.desc && !p.stray) {
      p.held = true;
      p.at = kNever;
    }
  }
}

void Pcie::release(int chan) {
  if (held_since_[chan] < 0) return;
  held_since_[chan] = -1;
  for (Part& p : parts_) {
    if (p.held && reads_[p.read].chan == chan) {
      p.held = false;
      p.at = cycle_ + 20 + roll(200);
    }
  }
}

// The faulted read stays spoiled, and the channel's new reads are answered as usual.
void Pcie::restart(int chan) {
  for (auto it = timeout_effects_.begin(); it != timeout_effects_.end();) {
    it = it->second == chan || it->second == -chan - 1 ? timeout_effects_.erase(it) : it + 1;
  }
  release(chan);
  error_at_[chan] = -1;
  stop_at_[chan] = -1;
}

bool Pcie::waiting_reissue() const {
  for (const Part& p : parts_) {
    if (p.stale) return true;
  }
  return false;
}

// A read counts as retired once its last or faulting part was sent, or once its timeout may
// have expired, which the DUT's timer allows from T-1 us after a grant at or before the RQ beat.
int Pcie::open_reads(int chan, int64_t at) const {
  int n = 0;
  for (const auto& item : reads_) {
    const Read& r = item.second;
    if (r.chan == chan && !r.done && at < r.issue + settings.timeout_cycles - settings.tick - 50) n++;
  }
  return n;
}

uint64_t Pcie::stream_offset(int chan, uint64_t addr) const {
  for (const Descriptor& d : posted_[chan]) {
    if (addr >= d.addr && addr < d.addr + d.len) return d.offset + (addr - d.addr);
  }
  return 0;
}

std::vector<std::string> Pcie::read_check() const {
  std::vector<std::string> out;
  for (const auto& item : reads_) {
    const Read& r = item.second;
    if (!r.done && cycle_ < r.issue + settings.timeout_cycles) {
      out.push_back("read of tag " + hex(r.tag) + " at " + hex(r.addr) + " neither completed nor timed out");
    }
  }
  for (const Part& p : parts_) {
    out.push_back("completion part of tag " + hex(reads_.at(p.read).tag) + " never sent" +
                  (p.stale ? ", its index was not issued again" : ""));
  }
  return out;
}

void Pcie::on_write() {
  writes++;
  uint64_t start = addr_ & ~uint64_t(3);
  if (static_cast<int>(payload_.size()) != dwords_ || dwords_ == 0) {
    fail("MWr header and payload lengths differ");
    return;
  }
  if ((start >> 12) != ((start + 4 * dwords_ - 1) >> 12)) fail("MWr at " + hex(start) + " crosses 4 KB");
  for (int v = 0; v < kVectors; v++) {
    if (start == msix_addr(v)) {
      if (dwords_ != 1 || payload_[0] != msix_data(v) || first_be_ != 0xf) {
        fail("MSI-X write of vector " + std::to_string(v));
      }
      // a message committed before the mask rose may still follow, but only one
      if (!msix_open_ && ++masked_messages_ > 1) {
        fail("MSI-X write of vector " + std::to_string(v) + " under the function mask, after another one");
      }
      if (entry_masked_[v]) fail("MSI-X write of vector " + std::to_string(v) + " while its entry is masked");
      msix_messages[v]++;
      if (on_msix) on_msix(v);
      return;
    }
  }
  uint64_t a = start;
  for (int d = 0; d < dwords_; d++) {
    int be = d == 0 ? first_be_ : d == dwords_ - 1 ? last_be_ : 0xf;
    for (int b = 0; b < 4; b++, a++) {
      if ((be >> b) & 1) mem_[a] = static_cast<uint8_t>(payload_[d] >> (8 * b));
    }
  }
  int chan = region_chan(start);
  if (chan >= 4) {
    // the enabled bytes, as C2H buffers may start and end at any byte
    int first_byte = __builtin_ctz(static_cast<unsigned>(first_be_ | 0x10));
    int last_be = dwords_ == 1 ? first_be_ : last_be_;
    uint64_t begin = start + static_cast<uint64_t>(first_byte);
    uint64_t end = start + 4 * static_cast<uint64_t>(dwords_ - 1) + (32 - __builtin_clz(static_cast<unsigned>(last_be | 1)));
    bool owned = false;
    for (const Descriptor& d : open_[chan]) {
      if (begin >= d.addr && end <= d.addr + d.len) owned = true;
    }
    if (!owned || first_be_ == 0 || (dwords_ > 1 && last_be_ == 0)) {
      fail("MWr of " + hex(begin) + " to " + hex(end) + " outside the open buffers of C2H" + std::to_string(chan - 4));
    }
    buffer_bytes[chan] += static_cast<uint64_t>(ones(first_be_) + (dwords_ > 1 ? ones(last_be_) + 4 * (dwords_ - 2) : 0));
    return;
  }
  chan = ring_chan(start);
  if (chan >= 4) {
    uint64_t offset = start - ring_addr(chan);
    int idx = static_cast<int>(offset >> 4);
    if ((offset & 15) != 8 || dwords_ != 2 || open_[chan].empty() || open_[chan].front().idx != idx) {
      fail("C2H" + std::to_string(chan - 4) + " ring write at " + hex(start) + " out of order");
      return;
    }
    Descriptor d = open_[chan].front();
    open_[chan].pop_front();
    uint64_t word = (uint64_t(payload_[1]) << 32) | payload_[0];
    if (!((word >> 32) & 1) || (word >> 35) != 0) fail("C2H write-back " + hex(word));
    if ((word & 0xffffffff) > d.len) fail("C2H write-back of " + hex(word & 0xffffffff) + " bytes");
    if (on_done) on_done(chan, d, static_cast<uint32_t>(word), (word >> 33) & 1, (word >> 34) & 1);
    return;
  }
  for (int k = 0; k < kChans; k++) {
    if (start == wb_addr(k) && dwords_ == 2) {
      if (payload_[1] != 0 || (payload_[0] >> 16) != 0) fail("head write-back " + hex(payload_[0]));
      if (on_head) on_head(k, static_cast<int>(payload_[0] & 0xffff));
      return;
    }
  }
  fail("MWr at " + hex(start) + " outside every buffer, ring slot and write-back address");
}

// USE CASE 5 HOST

namespace {

constexpr uint16_t kRegControl = 0x0008;
constexpr uint16_t kRegDma = 0x1000;
constexpr uint16_t kRegTimeout = 0x1200;
constexpr uint16_t kRegErrIrq = 0x1220;
constexpr uint16_t kRegTags = 0x1228;
constexpr uint16_t kRegCplDropped = 0x1230;
constexpr uint16_t kRegTimeouts = 0x1238;
constexpr uint16_t kRegPoisoned = 0x1240;
constexpr uint16_t kRegMsixTable = 0x2000;
constexpr uint16_t kRegPba = 0x2800;
constexpr uint64_t kControlRun = 0x1, kControlAbort = 0x2, kControlIrq = 0x4, kControlWb = 0x8, kControlClear = 0x10;
constexpr int64_t kRestartLimit = 40000;  // host cycles a restarted channel has for its new stream
constexpr uint16_t kRegTick = 0x1210;
constexpr int kTimeoutCycles = 20 * 250;  // completion timeout, 20 us at TICK 250
constexpr uint16_t kRegQuota = 0x1218;
constexpr int kRingLog = 8;
constexpr uint32_t kRecordBytes = 16;
constexpr uint32_t kLoadBuffer = 4096;

uint16_t chan_reg(int chan, int offset) { return static_cast<uint16_t>(kRegDma + 0x40 * chan + offset); }

std::string chan_name(int chan) { return (chan < 4 ? "H2C" : "C2H") + std::to_string(chan % 4); }

// MSI-X test settings of each channel's IRQ register: count threshold, time threshold in us
constexpr int kIrqCount[8] = {1, 2, 3, 0xffff, 2, 1, 4, 1};
constexpr int kIrqTime[8] = {0, 0, 0, 20, 0, 0, 0, 0};
constexpr int kMaskedVector = 1;      // entry masked until the PBA check
constexpr int kFunctionMaskVector = 7;

}  // namespace

DmaHost::DmaHost(const std::vector<std::string>& options, uint32_t seed, const FifoLayout& port_layout)
    : pcie(seed), layout(port_layout), rng_(seed * 7 + 1) {
  for (int k = 1; k < 4; k++) sinks_.emplace_back(&pcie, k, layout, seed * 11 + k);
  for (int k = 6; k < 8; k++) sources_.emplace_back(k - 4, layout, seed * 13 + k);
  for (size_t i = 0; i < options.size(); i++) {
    const std::string& o = options[i];
    auto number = [&]() { return i + 1 < options.size() ? std::stoi(options[++i]) : 0; };
    auto chans = [&](int first) {
      uint32_t mask = 0;
      if (i + 1 < options.size()) {
        for (char ch : options[++i]) mask |= 1u << (first + ch - '0');
      }
      return mask;
    };
    auto pattern = [&](StallPattern* p) {
      p->low_percent = number();
      p->every = number();
      p->length = number();
      p->offset = number();
    };
    if (o == "tables") {
      tables = true;
    } else if (o == "events") {
      events = true;
    } else if (o == "captures") {
      captures = true;
    } else if (o == "fifo") {
      fifo_descs = number();
    } else if (o == "fifo_len") {
      fifo_len = static_cast<uint32_t>(number());
    } else if (o == "fifo_chans") {
      fifo_chans = chans(0);
    } else if (o == "packets") {
      packet = static_cast<uint32_t>(number());
      packet_budget = uint64_t(number()) * 1024;
    } else if (o == "packet_range") {
      packet_min = static_cast<uint32_t>(number());
      packet_max = static_cast<uint32_t>(number());
    } else if (o == "c2h_chans") {
      c2h_chans = chans(4);
    } else if (o == "c2h_buffer") {
      c2h_buffer = static_cast<uint32_t>(number());
    } else if (o == "unaligned") {
      unaligned = true;
    } else if (o == "short") {
      short_percent = number();
    } else if (o == "ready") {
      int k = number();
      if (k >= 1 && k <= 3) {
        pattern(&sink(k).pattern);
      } else {
        errors.push_back("ready names no H2C FIFO channel");
      }
    } else if (o == "stall") {
      int k = number() + 4;
      if (k >= 6 && k <= 7) {
        pattern(&source(k).pattern);
      } else {
        errors.push_back("stall names no C2H FIFO channel");
      }
    } else if (o == "bad_keep") {
      bad_keep_chan = number() + 4;
      if (bad_keep_chan < 6 || bad_keep_chan > 7) {
        errors.push_back("bad_keep names no C2H FIFO channel");
        bad_keep_chan = -1;
      }
      int packet_index = number();
      if (bad_keep_chan >= 0) source(bad_keep_chan).bad_packet = packet_index;
    } else if (o == "cross_4k") {
      cross_percent = number();
    } else if (o == "hold_to_halt") {
      uint32_t mask = chans(0);
      for (int k = 1; k < 4; k++) sink(k).low_until_halt = (mask >> k) & 1;
      pcie.settings.fault_after_chans |= mask & 0xe;
    } else if (o == "hold_from_fault") {
      uint32_t mask = chans(0);
      for (int k = 1; k < 4; k++) sink(k).low_from_fault = (mask >> k) & 1;
      pcie.settings.fault_after_chans |= mask & 0xe;
    } else if (o == "hold_to_restart") {
      uint32_t mask = chans(0);
      for (int k = 1; k < 4; k++) sink(k).low_until_restart = (mask >> k) & 1;
    } else if (o == "stream") {
      stream_delay = number();
      for (int k = 1; k < 4; k++) sink(k).stream_count = true;
      for (int k = 6; k < 8; k++) {
        source(k).stream_count = true;
        source(k).start_at = kNever;   // set when the channels start
      }
    } else if (o == "serial") {
      serial = true;
    } else if (o == "h2c_delay") {
      h2c_delay = number();
    } else if (o == "starve") {
      starve_chan = number() + 4;
    } else if (o == "run_clear") {
      run_clear_chan = number() + 4;
      run_clear_delay = number();
      run_clear_bound = number();
    } else if (o == "run_clear_ahead") {
      run_clear_ahead = true;
    } else if (o == "restart") {
      restart_chans = chans(0);
    } else if (o == "restart_descs") {
      restart_descs = number();
    } else if (o == "continuity") {
      continuity = true;
      int64_t quiet = number();
      int64_t gap = number();
      uint64_t bytes = static_cast<uint64_t>(number());
      for (int k = 1; k < 4; k++) sink(k).continuity_quiet = quiet;
      for (int k = 6; k < 8; k++) {
        source(k).gap = gap;
        source(k).burst_bytes = bytes;
      }
      if (quiet < 1 || gap < 1 || bytes < 1) errors.push_back("bad dma continuity");
    } else if (o == "h2c_anywhere") {
      h2c_anywhere = true;
    } else if (o == "c2h_no_wb") {
      c2h_no_wb = true;
    } else if (o == "c2h_anywhere") {
      c2h_anywhere = true;
    } else if (o == "h2c_window") {
      uint64_t bytes = static_cast<uint64_t>(number());
      for (int k = 1; k < 4; k++) sink(k).continuity_window = bytes;
    } else if (o == "c2h_window") {
      uint32_t bytes = static_cast<uint32_t>(number());
      for (int k = 6; k < 8; k++) source(k).fifo_bytes = bytes;
    } else if (o == "quota") {
      quota = number();
    } else if (o == "window") {
      window_ramp = number();
      window_length = number();
    } else if (o == "target") {
      std::string name = i + 1 < options.size() ? options[++i] : "";
      static const std::set<std::string> kTargets = {"h2c", "c2h", "h2c1", "h2c2", "h2c3", "c2h2", "c2h3"};
      if (kTargets.count(name)) {
        targets.push_back(name);
      } else {
        errors.push_back("target names no direction or FIFO port: " + name);
      }
    } else if (o == "drop") {
      drop_chan = number();
      pcie.settings.drop_chans = 1u << drop_chan;
      pcie.settings.drop_permille = 300;
    } else if (o == "poison") {
      poison_chan = number();
      pcie.settings.poison_chans = 1u << poison_chan;
      pcie.settings.poison_permille = 300;
    } else if (o == "reorder") {
      pcie.settings.reorder = true;
    } else if (o == "split") {
      pcie.settings.split256 = false;
    } else if (o == "jitter") {
      pcie.settings.jitter = number();
    } else if (o == "fault") {
      FaultPlan f;
      f.chan = number();
      std::string kind = i + 1 < options.size() ? options[++i] : "";
      f.read = number();
      static const std::map<std::string, Fault> kKinds = {
          {"ur", Fault::kUr},           {"ca", Fault::kCa},       {"byte_count", Fault::kByteCount},
          {"lower_addr", Fault::kLowerAddr}, {"poison", Fault::kPoison}, {"timeout", Fault::kTimeout},
          {"late", Fault::kLate},       {"stale", Fault::kStale}, {"abort", Fault::kAbort}};
      auto k = kKinds.find(kind);
      if (k == kKinds.end() || f.chan < 1 || f.chan > 3 || f.read < 1) {
        errors.push_back("bad dma fault " + kind);
      } else {
        f.kind = k->second;
        pcie.faults.push_back(f);
      }
    } else if (o == "bad_descriptor") {
      bad_desc_chan = number();
      bad_desc_index = number();
      bad_desc_len = static_cast<uint32_t>(number());
    } else if (o == "msix") {
      msix = true;
    } else if (o == "tick") {
      pcie.settings.tick = number();
    } else if (o == "backpressure") {
      pcie.settings.rq_ready_percent = 70;
      pcie.settings.rc_valid_percent = 80;
    } else {
      errors.push_back("unknown dma option " + o);
    }
  }
  for (int k = 0; k < kChansHost; k++) {
    std::vector<int> faulted = fault_chans();
    if (restart_on(k) && (k < 1 || k > 3 || std::find(faulted.begin(), faulted.end(), k) == faulted.end())) {
      errors.push_back("restart names H2C" + std::to_string(k) + ", which has no fault");
    }
  }
  if (restart_descs < 1) errors.push_back("bad dma restart_descs");
  if (serial) source(7).may_start = [this] { return !source_on(6) || source(6).done(); };
  if (starve_chan >= 0 && starve_chan != 6 && starve_chan != 7) errors.push_back("starve names no C2H FIFO channel");
  if (run_clear_chan >= 0 && (run_clear_chan != bad_keep_chan || run_clear_chan != starve_chan || run_clear_bound < 1)) {
    errors.push_back("run_clear needs the channel's bad_keep and starve and a bound");
  }
  if (pcie.settings.tick < 1) {
    errors.push_back("bad dma tick");
    pcie.settings.tick = 250;
  }
  pcie.settings.timeout_cycles = kTimeoutCycles / pcie.settings.tick * pcie.settings.tick;
  if (packet_max == 0) packet_min = packet_max = packet;
  uint32_t beat = static_cast<uint32_t>(layout.bytes);
  if (c2h_buffer == 0) c2h_buffer = (packet_max + beat - 1) / beat * beat;
  for (int k = 6; k < 8; k++) {
    source(k).min_length = std::max<uint32_t>(1, packet_min);
    source(k).max_length = std::max(source(k).min_length, packet_max);
    source(k).budget = source_on(k) ? packet_budget : 0;
    source(k).short_percent = short_percent;
  }
  if (window_length > 0 && targets.empty()) targets = {"h2c", "c2h"};
  for (int k = 1; k < 4; k++) {
    sink(k).fail = [this](const std::string& text) { errors.push_back("DMA host: " + text); };
    sink(k).fail_point = [this, k] { return spoiled_from(k); };
  }
  for (C2hSource& s : sources_) s.fail = [this](const std::string& text) { errors.push_back("DMA host: " + text); };
  pcie.fail = [this](const std::string& text) { errors.push_back("DMA host: " + text); };
  pcie.on_done = [this](int chan, const Descriptor& d, uint32_t bytes, bool eop, bool user) {
    done(chan, d, bytes, eop, user);
  };
  pcie.on_head = [this](int chan, int head) {
    if (chan == 0 && head == load_tail_) load_done_ = true;
    if (chan == starve_chan && run_clear_state_ < 2) {
      errors.push_back(chan_name(chan) + " head write-back of " + std::to_string(head) + " with no buffer posted");
    }
    head_seen(chan, head);
  };
  pcie.on_msix = [this](int v) { msix_seen(v); };
  pcie.on_abort = [this](int chan) { abort_pending_.push_back(chan); };
  if (msix) {
    for (int k = 1; k < 8; k++) {
      count_threshold_[k] = kIrqCount[k];
      time_threshold_[k] = kIrqTime[k];
      irq_enabled_[k] = true;
    }
    count_threshold_[8] = 1;
    irq_enabled_[8] = true;
  } else {
    // a faulted channel's only event is its halt
    for (int chan : fault_chans()) {
      count_threshold_[chan] = 1;
      irq_enabled_[chan] = true;
    }
  }
}

std::vector<RegWrite> DmaHost::start_chan(int chan, bool wb) {
  pcie.ring_reset(chan, kRingLog);
  counted_[chan] = 0;
  uint64_t control = kControlRun | (wb ? kControlWb : 0);
  std::vector<RegWrite> w = {{chan_reg(chan, 0x00), Pcie::ring_addr(chan)},
                             {chan_reg(chan, 0x08), kRingLog},
                             {chan_reg(chan, 0x18), 0},
                             {chan_reg(chan, 0x10), 0},
                             {chan_reg(chan, 0x30), Pcie::wb_addr(chan)}};
  if (irq_enabled_[chan]) {
    w.push_back({chan_reg(chan, 0x38), (uint64_t(time_threshold_[chan]) << 16) | uint64_t(count_threshold_[chan])});
    control |= kControlIrq;
  }
  w.push_back({chan_reg(chan, 0x20), control});
  return w;
}

// Channels after power-up or a host reset; the completion timeout is 5,000 host cycles, 20 us at
// the reset TICK.
std::vector<RegWrite> DmaHost::start() {
  uint64_t timeout = static_cast<uint64_t>(pcie.settings.timeout_cycles / pcie.settings.tick);
  std::vector<RegWrite> w = {{kRegTick, static_cast<uint64_t>(pcie.settings.tick)}, {kRegTimeout, timeout}};
  if (quota > 0) w.push_back({kRegQuota, static_cast<uint64_t>(quota)});
  auto add = [&w](const std::vector<RegWrite>& more) { w.insert(w.end(), more.begin(), more.end()); };

  // MSI-X table: every entry unmasked but one, errors and gaps by count
  if (msix || checks_faults()) {
    for (int v = 0; v < kVectorCount; v++) {
      bool masked = msix && v == kMaskedVector;
      pcie.mask_entry(v, masked);
      w.push_back({static_cast<uint16_t>(kRegMsixTable + 16 * v), Pcie::msix_addr(v)});
      uint64_t data = (uint64_t(masked) << 32) | Pcie::msix_data(v);
      w.push_back({static_cast<uint16_t>(kRegMsixTable + 16 * v + 8), data});
    }
  }
  if (msix) {
    w.push_back({kRegErrIrq, (uint64_t(1) << 32) | 1});
    mask_from_ = pcie.cycle() + 3000;
    mask_to_ = mask_from_ + 4000;
  }
  if (tables) add(start_chan(0, true));
  if (events) add(start_chan(4, true));
  if (captures) add(start_chan(5, true));
  for (int k = 1; k < 4; k++) {
    sink(k).reset();
    if (!sink_on(k)) continue;
    add(start_chan(k, true));
    for (int i = 0; i < fifo_descs; i++) {
      uint32_t len = 0;
      uint64_t addr = 0;
      bool eop = false;
      if (unaligned) {
        bool tiny = short_percent > 0 && static_cast<int>(rng_() % 100) < short_percent;
        len = 1 + rng_() % (tiny ? 64 : fifo_len ? fifo_len : 4096);
        addr = place(k, len);
        eop = (rng_() & 1) != 0;
      } else {
        len = fifo_len ? fifo_len : 64 + 8 * (rng_() % 500);
        eop = (rng_() & 1) != 0;
        if (k == bad_desc_chan && i + 1 == bad_desc_index) len = bad_desc_len;
        addr = h2c_anywhere ? place(k, len) : pcie.alloc(k, len);
      }
      pcie.post(k, addr, len, msix && i % 3 != 2, eop);
    }
    // with faults or MSI-X the doorbell waits for the host's event loop, which polls the channels
    if (serial && (serial_chan_ >= 0 || h2c_delay > 0)) {
      serial_doorbells_.push_back({chan_reg(k, 0x10), static_cast<uint64_t>(pcie.tail(k))});
    } else if (checks_faults() || msix) {
      doorbells_.push_back({chan_reg(k, 0x10), static_cast<uint64_t>(pcie.tail(k))});
    } else {
      w.push_back({chan_reg(k, 0x10), static_cast<uint64_t>(pcie.tail(k))});
    }
    if (serial && serial_chan_ < 0 && h2c_delay == 0) serial_chan_ = k;
  }
  for (int k = 6; k < 8; k++) {
    source(k).reset();
    if (stream_delay >= 0) source(k).start_at = pcie.cycle() + stream_delay;
    checked_[k] = written_back_[k] = 0;
    if (source_on(k)) add(start_chan(k, !c2h_no_wb));
  }
  serial_from_ = pcie.cycle() + h2c_delay;
  add(refill());
  w.push_back({kRegControl, (events ? 1u : 0u) | (captures ? 2u : 0u)});
  started_ = true;
  return w;
}

// An unaligned buffer at any byte address, or for the share given across a 4 KB boundary
uint64_t DmaHost::place(int chan, uint32_t len) {
  if (cross_percent > 0 && len > 1 && static_cast<int>(rng_() % 100) < cross_percent) {
    uint64_t base = pcie.alloc(chan, 2 * len + 4096);
    uint64_t boundary = (base + len + 4095) & ~uint64_t(4095);
    return boundary - 1 - rng_() % (len - 1);
  }
  return pcie.alloc(chan, len + 512) + rng_() % 512;
}

// Table records and a commit record in H2C0 buffers, then the doorbell.
std::vector<RegWrite> DmaHost::load(const std::vector<std::array<uint64_t, 3>>& records, uint8_t commit_bits) {
  std::vector<std::array<uint64_t, 3>> all = records;
  all.push_back({15, 0, commit_bits});
  size_t per_buffer = kLoadBuffer / kRecordBytes;
  for (size_t first = 0; first < all.size(); first += per_buffer) {
    size_t n = std::min(per_buffer, all.size() - first);
    uint64_t a = pcie.alloc(0, kLoadBuffer);
    for (size_t i = 0; i < n; i++) {
      const auto& r = all[first + i];
      pcie.write64(a + 16 * i, r[2]);
      pcie.write64(a + 16 * i + 8, (uint64_t(1) << 63) | (r[0] << 16) | (r[1] & 0xffff));
    }
    pcie.post(0, a, static_cast<uint32_t>(n * kRecordBytes), false, first + n == all.size());
  }
  load_tail_ = pcie.tail(0);
  load_done_ = false;
  loads++;
  return {{chan_reg(0, 0x10), static_cast<uint64_t>(pcie.tail(0))}};
}

// Keeps 8 event buffers of 64 records and 8 capture buffers open.
std::vector<RegWrite> DmaHost::refill() {
  std::vector<RegWrite> w;
  if (events && pcie.outstanding(4) < 8) {
    while (pcie.outstanding(4) < 16) pcie.post(4, pcie.alloc(4, 4096), 4096, msix, false);
    w.push_back({chan_reg(4, 0x10), static_cast<uint64_t>(pcie.tail(4))});
  }
  if (captures && pcie.outstanding(5) < 8) {
    while (pcie.outstanding(5) < 16) pcie.post(5, pcie.alloc(5, 512), 512, msix, false);
    w.push_back({chan_reg(5, 0x10), static_cast<uint64_t>(pcie.tail(5))});
  }
  for (int k = 6; k < 8; k++) {
    if (!source_on(k) || pcie.outstanding(k) >= 32) continue;
    if (k == starve_chan && run_clear_state_ < 2) continue;
    while (pcie.outstanding(k) < 64) {
      if (unaligned) {
        uint32_t beat = static_cast<uint32_t>(layout.bytes);
        uint32_t len = beat * (1 + rng_() % std::max<uint32_t>(1, c2h_buffer / beat));
        pcie.post(k, place(k, len), len, msix, false);
      } else if (c2h_anywhere) {
        pcie.post(k, place(k, c2h_buffer), c2h_buffer, msix, false);
      } else {
        pcie.post(k, pcie.alloc(k, c2h_buffer), c2h_buffer, msix, false);
      }
    }
    w.push_back({chan_reg(k, 0x10), static_cast<uint64_t>(pcie.tail(k))});
  }
  // H2C3 keeps reading while a late completion waits for its index to be issued again
  if (pcie.waiting_reissue() && fifo_descs > 0 && pcie.outstanding(3) < 4) {
    while (pcie.outstanding(3) < 8) pcie.post(3, pcie.alloc(3, 2048), 2048, false, false);
    w.push_back({chan_reg(3, 0x10), static_cast<uint64_t>(pcie.tail(3))});
  }
  return w;
}

// RUN cleared on C2H0 and C2H1 writes back their open buffers.
std::vector<RegWrite> DmaHost::close_buffers() {
  std::vector<RegWrite> w;
  if (events) w.push_back({chan_reg(4, 0x20), 0x8});
  if (captures) w.push_back({chan_reg(5, 0x20), 0x8});
  return w;
}

std::vector<DmaHost::Event> DmaHost::take_events() {
  std::vector<Event> out(events_.begin(), events_.end());
  events_.clear();
  return out;
}

// A load that finished before the reset stays done; the tables it wrote stay active. Event
// records already written into the open C2H0 buffer are kept, as the host finds them in memory.
void DmaHost::host_reset() {
  if (events && pcie.outstanding(4) != 0) {
    const Descriptor& d = pcie.open(4).front();
    for (uint32_t at = 0; at + 64 <= d.len; at += 64) {
      bool whole = true;
      for (int i = 0; i < 64; i++) whole = whole && pcie.written(d.addr + at + i);
      if (!whole) break;
      std::array<uint64_t, 7> words{};
      for (int w = 0; w < 7; w++) words[w] = pcie.read64(d.addr + at + 8 * w);
      events_.push_back({words, host_epoch_});
      events_seen++;
    }
  }
  host_epoch_++;
  pcie.reset();
  for (H2cSink& s : sinks_) s.reset();
  for (C2hSource& s : sources_) s.reset();
  started_ = false;
}

void DmaHost::done(int chan, const Descriptor& d, uint32_t bytes, bool eop, bool user) {
  (void)eop;
  if (chan == 4) {
    if (bytes % 64 != 0 || user) errors.push_back("C2H0 buffer of " + std::to_string(bytes) + " bytes");
    for (uint32_t at = 0; at + 64 <= bytes; at += 64) {
      std::array<uint64_t, 7> words{};
      for (int w = 0; w < 7; w++) words[w] = pcie.read64(d.addr + at + 8 * w);
      if (pcie.read64(d.addr + at + 56) != 0) errors.push_back("C2H0 event record with word 7 set");
      events_.push_back({words, host_epoch_});
      events_seen++;
    }
  } else if (chan >= 6) {
    check_packets(chan, d, bytes, eop, user);
  } else if (chan == 5) {
    uint32_t at = 0;
    while (at < bytes) {
      Capture c;
      for (int w = 0; w < 4; w++) c.words[w] = pcie.read64(d.addr + at + 8 * w);
      uint32_t length = c.words[0] & 0x1ff;
      uint32_t units = (c.words[0] >> 9) & 0x1f;
      if (units != (32 + length + 31) / 32 || at + 32 * units > bytes || length > 256) {
        errors.push_back("C2H1 capture header " + hex(c.words[0]) + " in a buffer of " + std::to_string(bytes) +
                         " bytes");
        break;
      }
      for (uint32_t i = 0; i < 32 * units - 32; i++) {
        uint8_t b = pcie.read8(d.addr + at + 32 + i);
        if (i < length) {
          c.headline.push_back(b);
        } else if (b != 0) {
          errors.push_back("C2H1 capture padding not zero");
          break;
        }
      }
      captures_seen.push_back(c);
      at += 32 * units;
    }
  }
}

// A C2H2 or C2H3 buffer holds the stream from where the last one ended, up to its length or
// to the end of a packet, whichever comes first, and EOP tells which.
void DmaHost::check_packets(int chan, const Descriptor& d, uint32_t bytes, bool eop, bool user) {
  C2hSource& s = source(chan);
  std::string where = "C2H" + std::to_string(chan - 4);
  uint64_t at = checked_[chan];
  uint64_t end = s.packet_end_after(at);
  uint64_t want = std::min<uint64_t>(d.len, end - at);
  bool want_eop = at + want == end;
  if (bytes != want || eop != want_eop || user) {
    errors.push_back(where + " buffer of " + std::to_string(d.len) + " bytes at " + hex(d.addr) + " written back with " +
                     std::to_string(bytes) + " bytes, EOP " + std::to_string(eop) + ", USER " + std::to_string(user) +
                     ", expected " + std::to_string(want) + " bytes, EOP " + std::to_string(want_eop) +
                     ", at stream byte " + std::to_string(at));
  }
  if (at + bytes > s.taken()) {
    errors.push_back(where + " buffer written back with stream bytes to " + std::to_string(at + bytes) +
                     ", the port took " + std::to_string(s.taken()));
  }
  for (uint32_t i = 0; i < bytes; i++) {
    if (pcie.read8(d.addr + i) != s.stream(at + i)) {
      errors.push_back(where + " data differs from the stream at byte " + std::to_string(at + i) + " (buffer " +
                       hex(d.addr) + " offset " + std::to_string(i) + ")");
      break;
    }
  }
  checked_[chan] += bytes;
  written_back_[chan] += bytes;
}

bool DmaHost::fifo_idle() {
  if (!serial_doorbells_.empty()) return false;
  std::vector<int> chans = fault_chans();
  for (int k = 1; k < 4; k++) {
    bool faulted = std::find(chans.begin(), chans.end(), k) != chans.end();
    if (sink_on(k) && k != drop_chan && k != poison_chan && !faulted && pcie.outstanding(k) != 0) return false;
    // a restarted channel delivers its new stream, unless it ran out of time
    if (restart_on(k) && (restart_state_[k] != 2 || (pcie.outstanding(k) != 0 && pcie.cycle() < restart_deadline_[k]))) {
      return false;
    }
  }
  for (int k = 6; k < 8; k++) {
    if (!source_on(k)) continue;
    if (!source(k).done()) return false;
    if (k != bad_keep_chan && checked_[k] != source(k).taken()) return false;
  }
  return true;
}

// Bytes of channel k at the block's ports: H2C0 as completion data, H2C1 to H2C3 and C2H2,
// C2H3 as beats taken, C2H0 and C2H1 as record bytes written; 8 and 9 are C2H2 and C2H3 written.
uint64_t DmaHost::window_bytes(int k) const {
  if (k == 0) return pcie.read_bytes[0];
  if (k < 4) return sinks_[k - 1].count.bytes;
  if (k < 6) return pcie.buffer_bytes[k];
  if (k < 8) return sources_[k - 6].count.bytes;
  return pcie.buffer_bytes[k - 2];
}

std::string DmaHost::port_times() const {
  std::string text;
  char item[96];
  for (int k = 1; k < 4; k++) {
    if (!sinks_[k - 1].count.beats) continue;
    snprintf(item, sizeof(item), " H2C%d %lld to %lld", k, static_cast<long long>(sinks_[k - 1].count.first),
             static_cast<long long>(sinks_[k - 1].count.last));
    text += item;
  }
  for (int k = 6; k < 8; k++) {
    if (!sources_[k - 6].count.beats) continue;
    snprintf(item, sizeof(item), " C2H%d %lld to %lld (waited %llu)", k - 4,
             static_cast<long long>(sources_[k - 6].count.first), static_cast<long long>(sources_[k - 6].count.last),
             static_cast<unsigned long long>(sources_[k - 6].count.waits));
    text += item;
  }
  return text;
}

// While an H2C port is held low for a stretch, the other H2C ports with descriptors must move.
void DmaHost::watch_stretches(int64_t cycle) {
  for (int j = 1; j < 4; j++) {
    if (!sink_on(j) || sink(j).pattern.every == 0) continue;
    Stretch& st = stretch_[j];
    uint64_t others = 0;
    bool busy = false;
    for (int k = 1; k < 4; k++) {
      if (k == j || !sink_on(k)) continue;
      others += sink(k).count.bytes;
      busy = busy || (pcie.outstanding(k) > 0 && !sink(k).pattern.in_stretch(cycle));
    }
    bool in = sink(j).pattern.in_stretch(cycle);
    if (in && !st.open) {
      st.open = true;
      st.start = cycle;
      st.others_at = others;
      st.others_busy = busy;
    } else if (!in && st.open) {
      st.open = false;
      st.others_busy = st.others_busy && busy;
      if (st.others_busy && others == st.others_at) {
        errors.push_back("H2C" + std::to_string(j) + " held low from host cycle " + std::to_string(st.start) +
                         " to " + std::to_string(cycle) + " and no other H2C port moved");
      }
      if (st.others_busy) {
        st.cycles += cycle - st.start;
        st.others_bytes += others - st.others_at;
        st.count++;
      }
    }
  }
}

void DmaHost::tick() {
  if (msix) msix_tick();
  int64_t c = pcie.cycle();
  watch_stretches(c);
  if (window_length == 0) return;
  if (window_open_ < 0) {
    int64_t first = -1;
    for (int k = 1; k < 4; k++) {
      if (sink_on(k) && sink(k).count.first >= 0) first = first < 0 ? sink(k).count.first : std::min(first, sink(k).count.first);
    }
    for (int k = 6; k < 8; k++) {
      if (source_on(k) && source(k).count.first >= 0) {
        first = first < 0 ? source(k).count.first : std::min(first, source(k).count.first);
      }
    }
    if (first < 0) return;
    window_open_ = first + window_ramp;
  }
  if (c == window_open_) {
    for (int k = 0; k < kChansHost + 2; k++) window_at_[k] = window_bytes(k);
    window_rq_at_ = pcie.rq_beats;
    return;
  }
  if (c != window_open_ + window_length) return;
  // bytes per 4 ns host cycle give GB/s
  double rate[kChansHost + 2];
  double h2c = 0;
  double c2h = 0;
  for (int k = 0; k < kChansHost + 2; k++) {
    rate[k] = double(window_bytes(k) - window_at_[k]) / double(window_length) / 4.0;
    if (k < kChansHost) (k < 4 ? h2c : c2h) += rate[k];
  }
  char text[600];
  snprintf(text, sizeof(text),
           "window host cycles %lld to %lld (%lld after the first FIFO port beat), h2c %.2f GB/s (H2C0 %.2f, H2C1 "
           "%.2f, H2C2 %.2f, H2C3 %.2f) c2h %.2f GB/s (C2H0 %.2f, C2H1 %.2f, C2H2 %.2f, C2H3 %.2f; C2H2 and C2H3 "
           "written %.2f, %.2f), RQ busy in %.1f %% of the cycles",
           static_cast<long long>(window_open_), static_cast<long long>(c), static_cast<long long>(window_ramp), h2c,
           rate[0], rate[1], rate[2], rate[3], c2h, rate[4], rate[5], rate[6], rate[7], rate[8], rate[9],
           100.0 * double(pcie.rq_beats - window_rq_at_) / double(window_length));
  throughput = text;

  // the FIFO ports of one direction share it evenly: each carries 90 % of their mean or more
  for (int dir = 0; dir < 2; dir++) {
    std::vector<int> ports;
    for (int k = dir == 0 ? 1 : 6; k < (dir == 0 ? 4 : 8); k++) {
      if (dir == 0 ? sink_on(k) : source_on(k)) ports.push_back(k);
    }
    if (ports.size() < 2) continue;
    double mean = 0;
    for (int k : ports) mean += rate[k] / double(ports.size());
    for (int k : ports) {
      if (rate[k] < 0.9 * mean) {
        char item[200];
        snprintf(item, sizeof(item),
                 "%s%d carries %.2f GB/s in the throughput window, below 90 %% of the mean %.2f of its "
                 "direction's FIFO ports",
                 dir == 0 ? "H2C" : "C2H", dir == 0 ? k : k - 4, rate[k], mean);
        errors.push_back(item);
      }
    }
  }
  for (const std::string& t : targets) {
    double r = t == "h2c" ? h2c : t == "c2h" ? c2h : rate[(t[0] == 'c' ? 4 : 0) + (t[3] - '0')];
    rates.push_back({t, r});
  }
}

std::vector<std::string> DmaHost::final_check() const {
  std::vector<std::string> out = errors;
  std::vector<int> chans = fault_chans();
  for (int k = 1; k < 4; k++) {
    bool faulted = std::find(chans.begin(), chans.end(), k) != chans.end();
    if (sink_on(k) && k != drop_chan && k != poison_chan && !faulted && pcie.outstanding(k) != 0) {
      out.push_back("H2C" + std::to_string(k) + " has " + std::to_string(pcie.outstanding(k)) +
                    " descriptors not delivered");
    }
  }
  for (int k = 6; k < 8; k++) {
    if (!source_on(k)) continue;
    const C2hSource& s = sources_[k - 6];
    std::string where = "C2H" + std::to_string(k - 4);
    if (k == bad_keep_chan) {
      if (!s.bad_taken()) out.push_back(where + " never took the beat with the illegal keep");
      if (checked_[k] > s.bad_at()) out.push_back(where + " wrote stream bytes past the beat with the illegal keep");
      if (s.ready_after_bad() > 0) {
        out.push_back(where + " ready high in " + std::to_string(s.ready_after_bad()) +
                      " host cycles after the beat with the illegal keep was taken");
      }
      if (k == run_clear_chan) {
        if (run_clear_state_ < 3) out.push_back(where + " did not halt after it ran again" + (run_clear_state_ == 4 ? ", it never read idle after RUN was cleared" : ""));
        if (run_clear_written_ != 0) {
          out.push_back(where + " wrote back " + std::to_string(run_clear_written_) + " stream bytes with no buffer posted");
        }
        if (run_clear_ahead && run_clear_state_ == 3 && checked_[k] != s.bad_at()) {
          out.push_back(where + " wrote back " + std::to_string(checked_[k]) + " stream bytes after it ran again, the " +
                        std::to_string(s.bad_at()) + " ahead of the illegal keep expected");
        }
      }
      continue;
    }
    if (!s.done() || checked_[k] != s.taken()) {
      out.push_back(where + " took " + std::to_string(s.taken()) + " stream bytes and wrote back " +
                    std::to_string(checked_[k]) + (s.done() ? "" : ", and the source did not finish"));
    }
    if (host_epoch_ == 0 && pcie.buffer_bytes[k] != written_back_[k]) {
      out.push_back(where + " wrote " + std::to_string(pcie.buffer_bytes[k]) + " bytes into buffers and wrote back " +
                    std::to_string(written_back_[k]));
    }
  }
  if (window_length > 0) {
    if (throughput.empty()) out.push_back("the throughput window never closed");
    for (int k = 1; k < 8; k++) {
      const PortCount* count = k < 4 ? (sink_on(k) ? &sinks_[k - 1].count : nullptr)
                                     : (k >= 6 && source_on(k) ? &sources_[k - 6].count : nullptr);
      if (count == nullptr) continue;
      if (count->first < 0 || count->first > window_open_ || count->last < window_open_ + window_length) {
        out.push_back("port of channel " + std::to_string(k) + " not busy over the whole throughput window:" +
                      port_times());
      }
    }
  }
  if (tables && !load_done_) out.push_back("H2C0 load not written back as done");

  // the H2C ports past a failed read, and the continuity of every FIFO port
  for (int k = 1; k < 4; k++) {
    if (!sink_on(k)) continue;
    for (const std::string& e : sinks_[k - 1].final_check()) out.push_back(e);
  }
  for (int k = 6; k < 8; k++) {
    const C2hSource& s = sources_[k - 6];
    if (!continuity || !source_on(k)) continue;
    std::string where = "C2H" + std::to_string(k - 4);
    if (s.idle.windows == 0) out.push_back(where + " continuity: no burst was sent");
    if (s.idle.cycles > 0) {
      out.push_back(where + " continuity: " + std::to_string(s.idle.cycles) + " cycles with ready low on an empty FIFO" +
                    s.idle.report());
    }
  }

  // streams: no idle cycle from the first beat to the last
  if (stream_delay >= 0) {
    for (int k = 1; k < 4; k++) {
      const H2cSink& s = sinks_[k - 1];
      if (!sink_on(k)) continue;
      if (s.stream_to < 0) out.push_back(chan_name(k) + " stream never ended");
      if (s.stream_idle.cycles > 0) {
        out.push_back(chan_name(k) + " stream: " + std::to_string(s.stream_idle.cycles) + " idle cycles with ready high" +
                      s.stream_idle.report());
      }
    }
    for (int k = 6; k < 8; k++) {
      const C2hSource& s = sources_[k - 6];
      if (!source_on(k)) continue;
      if (s.stream_idle.cycles > 0) {
        out.push_back(chan_name(k) + " stream: " + std::to_string(s.stream_idle.cycles) +
                      " cycles with ready low and a beat presented" + s.stream_idle.report());
      }
    }
  }

  // restarted channels: the whole new stream, after the closing beat of the old one
  for (int k = 1; k < 4; k++) {
    if (!restart_on(k)) continue;
    const H2cSink& s = sinks_[k - 1];
    std::string where = chan_name(k);
    if (restart_state_[k] != 2) {
      out.push_back(where + " was never cleared and run again");
      continue;
    }
    if (s.new_stream_at() < 0) out.push_back(where + " presented no beat of its new stream after the restart");
    if (pcie.outstanding(k) != 0 || s.new_bytes() != restart_bytes_[k]) {
      out.push_back(where + " delivered " + std::to_string(s.new_bytes()) + " of the " + std::to_string(restart_bytes_[k]) +
                    " bytes of its new stream, " + std::to_string(pcie.outstanding(k)) + " descriptors open");
    }
    if ((s.low_until_halt || s.low_from_fault) && s.closing_at() < 0) {
      out.push_back(where + " held ready low over its halt with no closing beat, so the case does not test the "
                    "close before the restart");
    }
  }

  // faulted channels: halted, and no data of a spoiled read or descriptor on the port
  if (checks_faults()) {
    for (int chan : fault_chans()) {
      if (!halted_seen_[chan]) out.push_back(chan_name(chan) + " never read as halted");
      int64_t limit = spoiled_from(chan);
      if (limit < 0) {
        out.push_back(chan_name(chan) + ": the planned fault was never applied, the channel made too few reads");
      } else if (pcie.port_bytes[chan] > static_cast<uint64_t>(limit)) {
        out.push_back(chan_name(chan) + " presented " + std::to_string(pcie.port_bytes[chan]) +
                      " bytes, but its stream is spoiled from byte " + std::to_string(limit));
      }
    }
    for (const std::string& e : pcie.read_check()) out.push_back(e);
    for (int chan : fault_chans()) {
      if (!msix && pcie.msix_messages[chan] != 1) {
        out.push_back(chan_name(chan) + " sent " + std::to_string(pcie.msix_messages[chan]) +
                      " MSI-X messages for its one halt");
      }
    }
  }

  // MSI-X: the scripted checks ran, and every vector that met its threshold was sent
  if (msix) {
    if (pba_state_ != 2) out.push_back("MSI-X pending-bit check did not run");
    if (!mask_checked_) out.push_back("MSI-X function mask check did not run");
    for (int v = 1; v < 8; v++) {
      size_t need = time_threshold_[v] > 0 ? 1 : static_cast<size_t>(std::max(1, count_threshold_[v]));
      if (event_at_[v].size() >= need && message_at_[v].empty()) {
        out.push_back("MSI-X vector " + std::to_string(v) + " never sent after " +
                      std::to_string(event_at_[v].size()) + " events");
      }
    }
  }
  return out;
}

// FAULTS

// First byte of the channel's stream that a fault spoils: its faulted read or its bad descriptor
int64_t DmaHost::spoiled_from(int chan) const {
  int64_t limit = pcie.spoiled_offset(chan);
  if (chan == bad_desc_chan && bad_desc_index <= static_cast<int>(pcie.posted(chan).size())) {
    int64_t at = static_cast<int64_t>(pcie.posted(chan)[bad_desc_index - 1].offset);
    limit = limit < 0 ? at : std::min(limit, at);
  }
  return limit;
}

std::vector<int> DmaHost::fault_chans() const {
  std::vector<int> out;
  for (const FaultPlan& f : pcie.faults) {
    if (std::find(out.begin(), out.end(), f.chan) == out.end()) out.push_back(f.chan);
  }
  if (bad_desc_chan >= 0 && std::find(out.begin(), out.end(), bad_desc_chan) == out.end()) {
    out.push_back(bad_desc_chan);
  }
  return out;
}

int DmaHost::expected_cause(int chan) const {
  for (const FaultPlan& f : pcie.faults) {
    if (f.chan != chan) continue;
    switch (f.kind) {
      case Fault::kAbort:
        return 1;
      case Fault::kTimeout:
      case Fault::kLate:
      case Fault::kStale:
        return 2;
      case Fault::kPoison:
        return 3;
      case Fault::kUr:
        return 4;
      case Fault::kCa:
        return 5;
      default:
        return 6;
    }
  }
  return 7;
}

// STATUS of a faulted channel while it drains: halted only once none of its reads can be live
void DmaHost::status_seen(int chan, uint64_t value) {
  int64_t t = pcie.cycle();
  int state = static_cast<int>(value & 3);
  int cause = static_cast<int>((value >> 8) & 0xf);
  int tags = static_cast<int>((value >> 16) & 0x3f);
  std::string where = chan_name(chan) + " STATUS " + hex(value) + " at host cycle " + std::to_string(t);
  if (state == 2 && tags > 0) {
    draining_seen_[chan] = true;
    pcie.release(chan);
  }
  if (pcie.error_at(chan) >= 0 && t > pcie.error_at(chan) + 100 && state < 2) {
    errors.push_back(where + ": still running after its fault");
  }
  if (state != 3) return;
  if (chan >= 1 && chan <= 3) sink(chan).halted(t);
  if (!halted_seen_[chan] && draining_seen_[chan]) halted_after_drain++;
  halted_seen_[chan] = true;
  int open = pcie.open_reads(chan, t);
  if (open > 0) errors.push_back(where + ": halted with " + std::to_string(open) + " of its reads not retired");
  if (tags != 0 || cause != expected_cause(chan)) {
    errors.push_back(where + ": expected halted with cause " + std::to_string(expected_cause(chan)) +
                     " and no tags");
  }
}

std::vector<BarOp> DmaHost::take_ops() {
  std::vector<BarOp> ops;
  for (const RegWrite& d : doorbells_) {
    BarOp w;
    w.kind = BarOp::kWrite;
    w.addr = d.addr;
    w.data = d.data;
    ops.push_back(w);
  }
  doorbells_.clear();
  for (int chan : abort_pending_) {
    BarOp w;
    w.kind = BarOp::kWrite;
    w.addr = chan_reg(chan, 0x20);
    w.data = kControlRun | kControlAbort | kControlWb | (irq_enabled_[chan] ? kControlIrq : 0);
    ops.push_back(w);
    BarOp c;
    c.done = [this, chan](uint64_t) { pcie.error(chan); };
    ops.push_back(c);
  }
  abort_pending_.clear();
  bool serial_next = serial_chan_ < 0 ? pcie.cycle() >= serial_from_ : pcie.outstanding(serial_chan_) == 0;
  if (serial && serial_next && !serial_doorbells_.empty()) {
    BarOp w;
    w.kind = BarOp::kWrite;
    w.addr = serial_doorbells_.front().addr;
    w.data = serial_doorbells_.front().data;
    serial_chan_ = (w.addr - kRegDma) / 0x40;
    serial_doorbells_.pop_front();
    ops.push_back(w);
  }
  if (run_clear_chan >= 0 && started_) {
    std::vector<BarOp> more = run_clear_ops();
    ops.insert(ops.end(), more.begin(), more.end());
  }
  for (int chan : fault_chans()) {
    if (!halted_seen_[chan] || !started_ || !restart_on(chan) || restart_state_[chan] != 0) continue;
    std::vector<BarOp> more = restart_ops(chan);
    ops.insert(ops.end(), more.begin(), more.end());
  }
  for (int chan : fault_chans()) {
    if (halted_seen_[chan] || !started_) continue;
    BarOp r;
    r.kind = BarOp::kRead;
    r.addr = chan_reg(chan, 0x28);
    r.done = [this, chan](uint64_t v) { status_seen(chan, v); };
    ops.push_back(r);
  }

  // a vector pending under its entry mask is sent when the entry is unmasked
  const int v = kMaskedVector;
  if (msix && pba_state_ == 0 && started_ && pcie.outstanding(v) == 0 && counted_[v] == pcie.posted(v).size() &&
      event_at_[v].size() >= static_cast<size_t>(count_threshold_[v])) {
    pba_state_ = 1;
    auto unmasked = std::make_shared<int64_t>(-1);
    BarOp pba;
    pba.kind = BarOp::kRead;
    pba.addr = kRegPba;
    pba.done = [this](uint64_t bits) {
      if (!((bits >> v) & 1) || pcie.msix_messages[v] != 0) {
        errors.push_back("MSI-X vector " + std::to_string(v) + " not pending under its entry mask: PBA " +
                         hex(bits));
      }
    };
    ops.push_back(pba);
    BarOp open;
    open.done = [this, unmasked](uint64_t) {
      pcie.mask_entry(v, false);
      *unmasked = pcie.cycle();
    };
    ops.push_back(open);
    BarOp w;
    w.kind = BarOp::kWrite;
    w.addr = static_cast<uint16_t>(kRegMsixTable + 16 * v + 8);
    w.data = Pcie::msix_data(v);
    ops.push_back(w);
    BarOp wait;
    wait.kind = BarOp::kWait;
    wait.cycles = 1000;
    ops.push_back(wait);
    BarOp sent;
    sent.done = [this, unmasked](uint64_t) {
      if (message_at_[v].empty() || message_at_[v].front() < *unmasked) {
        errors.push_back("MSI-X vector " + std::to_string(v) + " not sent within 1000 cycles of its unmask");
      } else {
        msix_after_unmask++;
      }
    };
    ops.push_back(sent);
    BarOp after;
    after.kind = BarOp::kRead;
    after.addr = kRegPba;
    after.done = [this](uint64_t bits) {
      if ((bits >> v) & 1) {
        errors.push_back("MSI-X vector " + std::to_string(v) + " still pending after its message");
      }
      pba_state_ = 2;
    };
    ops.push_back(after);
  }
  return ops;
}

// RUN cleared on a C2H channel whose illegal keep waits behind beats with no buffer. STATUS must
// read idle with cause 0 within the bound and stay so, and nothing may be written while it has no
// buffer. Buffers are then posted and RUN set, and the channel must write the beats ahead of the
// illegal keep and halt with cause 8.
std::vector<BarOp> DmaHost::run_clear_ops() {
  std::vector<BarOp> ops;
  const int k = run_clear_chan;
  int64_t now = pcie.cycle();
  uint64_t control = kControlWb | (irq_enabled_[k] ? kControlIrq : 0);
  auto status = [this, k, &ops]() {
    BarOp r;
    r.kind = BarOp::kRead;
    r.addr = chan_reg(k, 0x28);
    run_clear_pending_++;
    r.done = [this, k](uint64_t value) {
      int64_t t = pcie.cycle();
      run_clear_pending_--;
      run_clear_reads_++;
      int state = static_cast<int>(value & 3);
      if (run_clear_state_ == 1) {
        if (state == 0 && idle_seen_at_ < 0) idle_seen_at_ = t;
        if (state != 0) draining_seen_at_ = t;
        if (state != 0 && idle_seen_at_ >= 0) {
          errors.push_back(chan_name(k) + " STATUS " + hex(value) + " at host cycle " + std::to_string(t) +
                           ", after it read idle at " + std::to_string(idle_seen_at_));
        }
        if (state == 0 && (value & 0x3f0f00) != 0) {
          errors.push_back(chan_name(k) + " STATUS " + hex(value) + " idle after RUN was cleared, expected cause 0 and no tags");
        }
        if (state != 0 && t > run_clear_at_ + run_clear_bound && run_clear_state_ == 1) {
          errors.push_back(chan_name(k) + " STATUS " + hex(value) + " at host cycle " + std::to_string(t) + ", " +
                           std::to_string(t - run_clear_at_) + " host cycles after RUN was cleared, not idle within " +
                           std::to_string(run_clear_bound));
          run_clear_state_ = 4;
        }
        run_clear_text_ = chan_name(k) + " STATUS " + hex(value) + " at " + std::to_string(t - run_clear_at_) +
                          " host cycles after RUN was cleared";
      } else if (run_clear_state_ == 2 && state == 3) {
        run_clear_state_ = 3;
        if (((value >> 8) & 0xf) != 8) {
          errors.push_back(chan_name(k) + " STATUS " + hex(value) + " after it ran again, expected halted with cause 8");
        }
      }
    };
    ops.push_back(r);
  };

  if (run_clear_state_ == 0) {
    const C2hSource& s = source(k);
    if (!s.bad_taken() || now < s.bad_cycle() + run_clear_delay) return ops;
    BarOp mark;
    mark.done = [this](uint64_t) { run_clear_at_ = pcie.cycle(); };
    ops.push_back(mark);
    BarOp w;
    w.kind = BarOp::kWrite;
    w.addr = chan_reg(k, 0x20);
    w.data = control;
    ops.push_back(w);
    run_clear_state_ = 1;
    for (int i = 0; i < 8; i++) status();
    return ops;
  }
  if (run_clear_state_ == 1 && run_clear_pending_ == 0) {
    if (idle_seen_at_ < 0 || now < run_clear_at_ + run_clear_bound) {
      for (int i = 0; i < 8; i++) status();
      return ops;
    }
    // idle past the bound: buffers for the beats ahead of the illegal keep, then RUN
    run_clear_state_ = 2;
    run_clear_written_ = checked_[k];
    for (const RegWrite& w : refill()) {
      BarOp op;
      op.kind = BarOp::kWrite;
      op.addr = w.addr;
      op.data = w.data;
      ops.push_back(op);
    }
    BarOp w;
    w.kind = BarOp::kWrite;
    w.addr = chan_reg(k, 0x20);
    w.data = control | kControlRun;
    ops.push_back(w);
    return ops;
  }
  if (run_clear_state_ == 2 && run_clear_pending_ == 0) status();
  return ops;
}

// CLEAR with RUN low takes the halted channel to idle with cause 0. HEAD is then moved past the
// descriptors of the failed stream, new ones are posted behind them, and RUN is set again.
std::vector<BarOp> DmaHost::restart_ops(int chan) {
  restart_state_[chan] = 1;
  std::vector<BarOp> ops;
  uint64_t control = kControlWb | (irq_enabled_[chan] ? kControlIrq : 0);
  auto write = [&ops](uint16_t addr, uint64_t data) {
    BarOp w;
    w.kind = BarOp::kWrite;
    w.addr = addr;
    w.data = data;
    ops.push_back(w);
  };
  auto read = [&ops](uint16_t addr, std::function<void(uint64_t)> done) {
    BarOp r;
    r.kind = BarOp::kRead;
    r.addr = addr;
    r.done = std::move(done);
    ops.push_back(r);
  };
  write(chan_reg(chan, 0x20), control | kControlClear);
  read(chan_reg(chan, 0x28), [this, chan](uint64_t value) {
    restart_text_[chan] = chan_name(chan) + " STATUS after CLEAR " + hex(value);
    if ((value & 3) != 0 || ((value >> 8) & 0xf) != 0 || ((value >> 16) & 0x3f) != 0) {
      errors.push_back(chan_name(chan) + " STATUS after CLEAR with RUN low " + hex(value) +
                       ", expected idle with cause 0 and no tags");
    }
  });

  // the new stream follows the old one's descriptors in the ring
  int head = pcie.tail(chan);
  uint64_t from = pcie.stream_end(chan);
  write(chan_reg(chan, 0x18), static_cast<uint64_t>(head));
  read(chan_reg(chan, 0x18), [this, chan, head](uint64_t value) {
    if ((value & 0xffff) != static_cast<uint64_t>(head)) {
      errors.push_back(chan_name(chan) + " HEAD written with " + std::to_string(head) + " while idle reads " + hex(value));
    }
  });
  for (int i = 0; i < restart_descs; i++) {
    uint32_t len = fifo_len ? fifo_len : 64 + 8 * (rng_() % 500);
    bool eop = (rng_() & 1) != 0;
    pcie.post(chan, pcie.alloc(chan, len), len, false, eop);
    restart_bytes_[chan] += len;
  }
  write(chan_reg(chan, 0x10), static_cast<uint64_t>(pcie.tail(chan)));
  BarOp run;
  run.done = [this, chan, from](uint64_t) {
    pcie.restart(chan);
    sink(chan).restarted(pcie.cycle(), from);
    restart_state_[chan] = 2;
    restart_deadline_[chan] = pcie.cycle() + kRestartLimit;
  };
  ops.push_back(run);
  write(chan_reg(chan, 0x20), control | kControlRun);
  return ops;
}

std::vector<BarOp> DmaHost::final_ops() {
  std::vector<BarOp> ops;
  auto read = [&ops](uint16_t addr, std::function<void(uint64_t)> done) {
    BarOp r;
    r.kind = BarOp::kRead;
    r.addr = addr;
    r.done = std::move(done);
    ops.push_back(r);
  };
  if (checks_faults()) {
    for (int chan : fault_chans()) {
      read(chan_reg(chan, 0x28), [this, chan](uint64_t value) {
        log.push_back(chan_name(chan) + " STATUS " + hex(value) + ", " + std::to_string(pcie.port_bytes[chan]) +
                      " bytes on the port of a stream spoiled from byte " + std::to_string(spoiled_from(chan)));
        int cause = static_cast<int>((value >> 8) & 0xf);
        if (restart_on(chan)) {
          if ((value & 0x3f0f03) != 1) {
            errors.push_back(chan_name(chan) + " STATUS at the end " + hex(value) +
                             ", expected running again with cause 0 and no tags");
          }
        } else if ((value & 3) != 3 || cause != expected_cause(chan)) {
          errors.push_back(chan_name(chan) + " STATUS at the end " + hex(value) + ", expected halted with cause " +
                           std::to_string(expected_cause(chan)));
        }
      });
    }
    read(kRegTags, [this](uint64_t value) {
      log.push_back("TAGS " + hex(value));
      if ((value & 0x3f) != 0) errors.push_back("TAGS at the end " + hex(value) + ", live tags left");
    });
    auto counter = [this, &read](uint16_t addr, const char* name, const uint64_t* expected) {
      read(addr, [this, name, expected](uint64_t value) {
        value &= 0xffffffffull;
        log.push_back(std::string(name) + " " + std::to_string(value) + ", host model " + std::to_string(*expected));
        if (value != *expected) {
          errors.push_back(std::string(name) + " reads " + std::to_string(value) + ", the host model expects " +
                           std::to_string(*expected));
        }
      });
    };
    counter(kRegCplDropped, "CPL_DROPPED", &pcie.expect_dropped);
    counter(kRegTimeouts, "TIMEOUTS", &pcie.expect_timeouts);
    counter(kRegPoisoned, "POISONED", &pcie.expect_poisoned);
  }
  if (msix) {
    read(kRegPba, [this](uint64_t bits) {
      log.push_back("PBA " + hex(bits));
      if ((bits & 0x1ff) != 0) errors.push_back("MSI-X vectors still pending at the end: PBA " + hex(bits));
    });
  }
  return ops;
}

bool DmaHost::quiet() const { return pcie.quiet() || pcie.cycle() >= give_up_; }

bool DmaHost::settled() const {
  if (pcie.cycle() >= give_up_) return true;
  if (pcie.waiting_reissue() || !abort_pending_.empty()) return false;
  for (int chan : fault_chans()) {
    if (!halted_seen_[chan]) return false;
    if (restart_on(chan) && restart_state_[chan] != 2) return false;
  }
  if (msix && (pba_state_ != 2 || !mask_checked_)) return false;
  if (run_clear_chan >= 0 && run_clear_state_ < 3) return false;
  return true;
}

// MSI-X

uint32_t DmaHost::link_bits() const {
  if (!checks_faults() && !msix) return 0;
  if (!msix) return 2;
  int64_t c = pcie.cycle();
  return 2u | (c >= mask_from_ && c < mask_to_ ? 1u : 0u);
}

// Events of a channel's vector: descriptors with IRQ set whose HEAD a head write-back carries
void DmaHost::head_seen(int chan, int head) {
  const std::vector<Descriptor>& posted = pcie.posted(chan);
  uint64_t ring = uint64_t(1) << kRingLog;
  while (counted_[chan] % ring != static_cast<uint64_t>(head) && counted_[chan] < posted.size()) {
    if (posted[counted_[chan]].irq) event_at_[chan].push_back(pcie.cycle());
    counted_[chan]++;
  }
  if (counted_[chan] % ring != static_cast<uint64_t>(head)) {
    errors.push_back(chan_name(chan) + " head write-back of " + std::to_string(head) +
                     " beyond the posted descriptors");
  }
}

// Each message covers events already written: at least the count threshold for every message
// so far, or for a time threshold one event at least T-1 us old.
void DmaHost::msix_seen(int v) {
  int64_t t = pcie.cycle();
  message_at_[v].push_back(t);
  size_t k = message_at_[v].size();
  std::string where = "MSI-X message " + std::to_string(k) + " of vector " + std::to_string(v);
  if (!irq_enabled_[v]) {
    errors.push_back(where + " with its channel's IRQ_EN clear");
    return;
  }
  if (!msix) {
    // the halt is counted when STATUS shows halted, after the drain
    int open = pcie.open_reads(v, t);
    if (open > 0) {
      errors.push_back(where + ", the halt of " + chan_name(v) + ", with " + std::to_string(open) +
                       " of its reads not retired");
    }
    halt_messages++;
    return;
  }
  if (v == 8) return;
  size_t events = event_at_[v].size();
  if (time_threshold_[v] == 0) {
    size_t need = k * static_cast<size_t>(std::max(1, count_threshold_[v]));
    if (events < need) {
      errors.push_back(where + " after " + std::to_string(events) + " events written, " + std::to_string(need) +
                       " needed");
    }
    if (count_threshold_[v] > 1) msix_coalesced++;
    return;
  }
  int64_t previous = k >= 2 ? message_at_[v][k - 2] : -1000000;
  int64_t oldest = -1;
  for (int64_t e : event_at_[v]) {
    if (e > previous - 50) {
      oldest = e;
      break;
    }
  }
  if (events < k || oldest < 0) {
    errors.push_back(where + " with no event written since the previous message");
  } else if (t < oldest + int64_t(time_threshold_[v] - 1) * pcie.settings.tick - 50) {
    errors.push_back(where + " at host cycle " + std::to_string(t) + ", before its time threshold from the event at " +
                     std::to_string(oldest));
  } else {
    msix_by_time++;
  }
}

void DmaHost::msix_tick() {
  int64_t c = pcie.cycle();
  for (int v = 1; v < 8; v++) {
    if (time_threshold_[v] == 0 || pcie.msix_masked(v)) continue;
    while (time_checked_[v] < event_at_[v].size()) {
      int64_t e = event_at_[v][time_checked_[v]];
      int64_t deadline = e + int64_t(time_threshold_[v]) * pcie.settings.tick + 600;
      if (e < mask_to_ && deadline > mask_from_) deadline += mask_to_ - mask_from_;
      if (c < deadline) break;
      bool sent = false;
      for (int64_t m : message_at_[v]) sent = sent || m >= e - 50;
      if (!sent) {
        errors.push_back("MSI-X vector " + std::to_string(v) + " not sent by its time threshold after the event at " +
                         std::to_string(e));
      }
      time_checked_[v]++;
    }
  }

  // the function mask held the C2H3 vector, which goes out once the mask is cleared
  if (!mask_checked_ && mask_to_ >= 0 && c == mask_to_ + 600) {
    mask_checked_ = true;
    const int v = kFunctionMaskVector;
    int under = 0;
    for (int64_t e : event_at_[v]) under += e >= mask_from_ + 10 && e < mask_to_;
    bool sent = false;
    for (int64_t m : message_at_[v]) sent = sent || (m >= mask_to_ - 4 && m <= mask_to_ + 600);
    if (under == 0) {
      errors.push_back("no C2H3 event under the function mask, so its check did not run");
    } else if (!sent) {
      errors.push_back("MSI-X vector 7 not sent within 600 cycles of the function unmask");
    } else {
      msix_after_function_unmask++;
    }
  }
}

std::vector<std::string> DmaHost::result_lines() const {
  std::vector<std::string> out;
  char text[400];
  std::string halts;
  for (int k = 1; k < 4; k++) {
    const H2cSink& s = sinks_[k - 1];
    int64_t limit = spoiled_from(k);
    if (!sink_on(k) || limit < 0) continue;
    snprintf(text, sizeof(text), "%sH2C%d failed from stream byte %lld, %llu taken, beat on the port at the fault %s, closing beat %s",
             halts.empty() ? "" : "; ", k, static_cast<long long>(limit),
             static_cast<unsigned long long>(s.stream_taken()),
             s.presented_at_fault() < 0 ? "-" : s.presented_at_fault() ? "yes" : "no",
             s.closed() ? "taken" : s.packet_open() ? "missing" : "none, no packet open");
    halts += text;
  }
  if (!halts.empty()) out.push_back("h2c halts: " + halts);
  std::string restarts;
  for (int k = 1; k < 4; k++) {
    const H2cSink& s = sinks_[k - 1];
    if (!restart_on(k)) continue;
    snprintf(text, sizeof(text), "%sH2C%d cause %d, closing beat at %lld, %s, new stream from host cycle %lld, %llu of %llu bytes",
             restarts.empty() ? "" : "; ", k, expected_cause(k), static_cast<long long>(s.closing_at()),
             restart_text_[k].c_str(), static_cast<long long>(s.new_stream_at()),
             static_cast<unsigned long long>(s.new_bytes()), static_cast<unsigned long long>(restart_bytes_[k]));
    restarts += text;
  }
  if (!restarts.empty()) out.push_back("h2c restarts: " + restarts);
  if (stream_delay >= 0) {
    std::string idle;
    std::string spans;
    for (int k = 1; k < 8; k++) {
      bool on = k < 4 ? sink_on(k) : source_on(k);
      if (!on || (k >= 4 && k < 6)) continue;
      const IdleCount& c = k < 4 ? sinks_[k - 1].stream_idle : sources_[k - 6].stream_idle;
      const PortCount& n = k < 4 ? sinks_[k - 1].count : sources_[k - 6].count;
      idle += " " + chan_name(k) + " " + std::to_string(c.cycles);
      double cycles = double(n.last - n.first + 1);
      snprintf(text, sizeof(text), "%s%s %llu bytes in %zu descriptors posted, host cycles %lld to %lld, %.2f GB/s over that span",
               spans.empty() ? "" : "; ", chan_name(k).c_str(), static_cast<unsigned long long>(n.bytes),
               pcie.posted(k).size(), static_cast<long long>(n.first), static_cast<long long>(n.last),
               n.first >= 0 ? double(n.bytes) / cycles / 4.0 : 0.0);
      spans += text;
    }
    out.push_back("stream idle cycles" + idle + ", target 0");
    out.push_back("stream " + spans);
  }
  if (bad_keep_chan >= 0) {
    const C2hSource& s = sources_[bad_keep_chan - 6];
    snprintf(text, sizeof(text),
             "illegal keep: %s took it after %llu stream bytes, wrote %llu bytes into buffers and wrote back %llu",
             chan_name(bad_keep_chan).c_str(), static_cast<unsigned long long>(s.bad_at()),
             static_cast<unsigned long long>(pcie.buffer_bytes[bad_keep_chan]),
             static_cast<unsigned long long>(checked_[bad_keep_chan]));
    out.push_back(text);
  }
  if (run_clear_chan >= 0) {
    const C2hSource& s = sources_[run_clear_chan - 6];
    snprintf(text, sizeof(text),
             "run clear: illegal keep taken at host cycle %lld after %llu stream bytes, RUN cleared at %lld, idle read "
             "at %lld (last read not idle at %lld), %d STATUS reads, bound %lld; last %s; %llu bytes written back after "
             "RUN was set again",
             static_cast<long long>(s.bad_cycle()), static_cast<unsigned long long>(s.bad_at()),
             static_cast<long long>(run_clear_at_), static_cast<long long>(idle_seen_at_),
             static_cast<long long>(draining_seen_at_), run_clear_reads_, static_cast<long long>(run_clear_bound),
             run_clear_text_.c_str(), static_cast<unsigned long long>(checked_[run_clear_chan]));
    out.push_back(text);
  }
  if (!continuity) return out;
  std::string idle;
  uint64_t windows = 0, beats = 0, ends = 0, crossings = 0, held_min = 0, held_max = 0;
  for (int k = 1; k < 4; k++) {
    if (!sink_on(k)) continue;
    const H2cSink& s = sinks_[k - 1];
    idle += " H2C" + std::to_string(k) + " " + std::to_string(s.idle.cycles);
    windows += s.idle.windows;
    beats += s.idle.beats;
    ends += s.idle.boundaries;
    crossings += s.idle.crossings;
    if (s.held_min > 0) held_min = held_min == 0 ? s.held_min : std::min(held_min, s.held_min);
    held_max = std::max(held_max, s.held_max);
  }
  uint64_t bursts = 0, burst_beats = 0, packet_ends = 0;
  for (int k = 6; k < 8; k++) {
    if (!source_on(k)) continue;
    const C2hSource& s = sources_[k - 6];
    idle += " C2H" + std::to_string(k - 4) + " " + std::to_string(s.idle.cycles);
    bursts += s.idle.windows;
    burst_beats += s.idle.beats;
    packet_ends += s.idle.boundaries;
  }
  out.push_back("continuity idle cycles" + idle + ", target 0");
  int across = 0, posted = 0;
  for (int k = 1; k < 8; k++) {
    if (!(k < 4 ? sink_on(k) : source_on(k))) continue;
    for (const Descriptor& d : pcie.posted(k)) {
      posted++;
      across += d.len > 0 && (d.addr >> 12) != ((d.addr + d.len - 1) >> 12);
    }
  }
  snprintf(text, sizeof(text),
           "continuity H2C %llu windows of %llu beats across %llu descriptor ends and %llu beats spanning 4 KB, "
           "%llu to %llu bytes held when ready rose (FIFO 16384); C2H %llu bursts, %llu beats from an empty FIFO "
           "across %llu packet ends; %d of %d FIFO buffers cross 4 KB",
           static_cast<unsigned long long>(windows), static_cast<unsigned long long>(beats),
           static_cast<unsigned long long>(ends), static_cast<unsigned long long>(crossings),
           static_cast<unsigned long long>(held_min), static_cast<unsigned long long>(held_max),
           static_cast<unsigned long long>(bursts), static_cast<unsigned long long>(burst_beats),
           static_cast<unsigned long long>(packet_ends), across, posted);
  out.push_back(text);
  return out;
}

std::string DmaHost::stretch_figures() const {
  std::string text;
  char item[160];
  for (int j = 1; j < 4; j++) {
    const Stretch& st = stretch_[j];
    if (st.count == 0) continue;
    snprintf(item, sizeof(item), "%sH2C%d low %d times for %lld host cycles, the others %.2f GB/s", text.empty() ? "" : "; ",
             j, st.count, static_cast<long long>(st.cycles), double(st.others_bytes) / double(st.cycles) / 4.0);
    text += item;
  }
  return text;
}

}  // namespace wtb
