#include "wt_pcie.h"

#include <algorithm>
#include <cstdio>
#include <limits>
#include <memory>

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

void Pcie::h2c_beat(int chan, uint64_t data, int keep, bool last, bool user) {
  std::string where = "H2C" + std::to_string(chan);
  if (open_[chan].empty()) {
    fail(where + " beat with no descriptor open");
    return;
  }
  const Descriptor& d = open_[chan].front();
  uint32_t n = std::min<uint32_t>(8, d.len - h2c_pos_[chan]);
  bool want_last = d.eop && h2c_pos_[chan] + n == d.len;
  if (keep != (1 << n) - 1 || last != want_last || user) {
    fail(where + " beat keep " + hex(keep) + " last " + std::to_string(last) + " at offset " +
         std::to_string(h2c_pos_[chan]));
  }
  for (uint32_t i = 0; i < n; i++) {
    if (static_cast<uint8_t>(data >> (8 * i)) != read8(d.addr + h2c_pos_[chan] + i)) {
      fail(where + " data differs from host memory at " + hex(d.addr + h2c_pos_[chan] + i));
      break;
    }
  }
  h2c_pos_[chan] += n;
  port_bytes[chan] += n;
  if (h2c_pos_[chan] == d.len) {
    open_[chan].pop_front();
    h2c_pos_[chan] = 0;
  }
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
  for (int k = 0; k < kChans; k++) {
    forget(k);
    held_since_[k] = error_at_[k] = stop_at_[k] = -1;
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
  } else if (!r.desc && ((settings.poison_chans >> r.chan) & 1) && roll(1000) < settings.poison_permille) {
    int victim = roll(seq);
    for (Part& p : parts_) {
      if (p.read == id && p.seq == victim) p.poisoned = true;
    }
  }
}

bool Pcie::pick() {
  std::vector<size_t> candidates;
  for (size_t i = 0; i < parts_.size(); i++) {
    const Part& p = parts_[i];
    if (p.at <= cycle_ && p.seq == reads_[p.read].next) {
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
}

// FAULTS

void Pcie::apply_fault(int id, const FaultPlan& f) {
  Read& r = reads_[id];
  r.fault = static_cast<int>(f.kind);
  int victim = roll(r.parts);
  uint64_t offset = stream_offset(r.chan, r.addr);
  if (spoiled_[r.chan] < 0 || static_cast<int64_t>(offset) < spoiled_[r.chan]) {
    spoiled_[r.chan] = static_cast<int64_t>(offset);
  }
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
    bool owned = false;
    for (size_t i = 0; i < open_[chan].size() && i < 2; i++) {
      const Descriptor& d = open_[chan][i];
      if (start >= d.addr && start + 4 * dwords_ <= d.addr + d.len) owned = true;
    }
    if (!owned) fail("MWr at " + hex(start) + " outside the open buffers of C2H" + std::to_string(chan - 4));
    buffer_bytes[chan] += 4 * dwords_;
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
constexpr uint64_t kControlRun = 0x1, kControlAbort = 0x2, kControlIrq = 0x4, kControlWb = 0x8;
constexpr uint16_t kRegTick = 0x1210;
constexpr int kTimeoutCycles = 20 * 250;  // completion timeout, 20 us at TICK 250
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

DmaHost::DmaHost(const std::vector<std::string>& options, uint32_t seed) : pcie(seed), rng_(seed * 7 + 1) {
  for (size_t i = 0; i < options.size(); i++) {
    const std::string& o = options[i];
    auto number = [&]() { return i + 1 < options.size() ? std::stoi(options[++i]) : 0; };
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
    } else if (o == "packets") {
      packet = static_cast<uint32_t>(number());
      packet_budget = uint64_t(number()) * 1024;
    } else if (o == "window") {
      window_start = number();
      window_length = number();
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
  if (pcie.settings.tick < 1) {
    errors.push_back("bad dma tick");
    pcie.settings.tick = 250;
  }
  pcie.settings.timeout_cycles = kTimeoutCycles / pcie.settings.tick * pcie.settings.tick;
  pcie.fail = [this](const std::string& text) { errors.push_back("DMA host: " + text); };
  pcie.on_done = [this](int chan, const Descriptor& d, uint32_t bytes, bool eop, bool user) {
    done(chan, d, bytes, eop, user);
  };
  pcie.on_head = [this](int chan, int head) {
    if (chan == 0 && head == load_tail_) load_done_ = true;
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
  for (int k = 1; k < 4 && fifo_descs > 0; k++) {
    add(start_chan(k, true));
    for (int i = 0; i < fifo_descs; i++) {
      uint32_t len = fifo_len ? fifo_len : 64 + 8 * (rng_() % 500);
      bool eop = (rng_() & 1) != 0;
      if (k == bad_desc_chan && i + 1 == bad_desc_index) len = bad_desc_len;
      pcie.post(k, pcie.alloc(k, len), len, msix && i % 3 != 2, eop);
    }
    // with faults or MSI-X the doorbell waits for the host's event loop, which polls the channels
    if (checks_faults() || msix) {
      doorbells_.push_back({chan_reg(k, 0x10), static_cast<uint64_t>(pcie.tail(k))});
    } else {
      w.push_back({chan_reg(k, 0x10), static_cast<uint64_t>(pcie.tail(k))});
    }
  }
  for (int k = 6; k < 8 && packet > 0; k++) {
    add(start_chan(k, true));
    sent_[k] = checked_[k] = 0;
  }
  add(refill());
  w.push_back({kRegControl, (events ? 1u : 0u) | (captures ? 2u : 0u)});
  started_ = true;
  return w;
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
  for (int k = 6; k < 8 && packet > 0; k++) {
    if (pcie.outstanding(k) >= 32) continue;
    while (pcie.outstanding(k) < 64) pcie.post(k, pcie.alloc(k, packet), packet, msix, false);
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
    if (bytes != packet || !eop || user) {
      errors.push_back("C2H" + std::to_string(chan - 4) + " buffer of " + std::to_string(bytes) + " bytes, EOP " +
                       std::to_string(eop));
    }
    for (uint32_t i = 0; i < bytes; i++) {
      if (pcie.read8(d.addr + i) != stream(chan, checked_[chan] + i)) {
        errors.push_back("C2H" + std::to_string(chan - 4) + " data differs from the stream at byte " +
                         std::to_string(checked_[chan] + i));
        break;
      }
    }
    checked_[chan] += bytes;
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

// Packets of fixed length, one per buffer, in a byte pattern of the channel.
bool DmaHost::c2h_beat(int chan, uint64_t* data, int* keep, bool* last) {
  if (packet == 0 || !started_ || sent_[chan] >= packet_budget) return false;
  uint64_t at = sent_[chan] % packet;
  int n = static_cast<int>(std::min<uint64_t>(8, packet - at));
  *data = 0;
  for (int i = 0; i < n; i++) *data |= uint64_t(stream(chan, sent_[chan] + i)) << (8 * i);
  *keep = (1 << n) - 1;
  *last = at + n == packet;
  return true;
}

void DmaHost::c2h_taken(int chan) {
  uint64_t at = sent_[chan] % packet;
  sent_[chan] += std::min<uint64_t>(8, packet - at);
}

void DmaHost::tick() {
  if (msix) msix_tick();
  int64_t c = pcie.cycle();
  if (window_length == 0 || (c != window_start && c != window_start + window_length)) return;
  uint64_t bytes[kChansHost];
  for (int k = 0; k < kChansHost; k++) {
    bytes[k] = k == 0 ? pcie.read_bytes[0] : k < 4 ? pcie.port_bytes[k] : pcie.buffer_bytes[k];
  }
  if (c == window_start) {
    for (int k = 0; k < kChansHost; k++) window_at_[k] = bytes[k];
    return;
  }
  // bytes per 4 ns host cycle give GB/s
  double rate[kChansHost];
  double h2c = 0;
  double c2h = 0;
  for (int k = 0; k < kChansHost; k++) {
    rate[k] = double(bytes[k] - window_at_[k]) / double(window_length) / 4.0;
    (k < 4 ? h2c : c2h) += rate[k];
  }
  char text[400];
  snprintf(text, sizeof(text),
           "h2c %.2f GB/s (H2C0 %.2f, H2C1 %.2f, H2C2 %.2f, H2C3 %.2f) c2h %.2f GB/s (C2H0 %.2f, C2H1 %.2f, "
           "C2H2 %.2f, C2H3 %.2f)",
           h2c, rate[0], rate[1], rate[2], rate[3], c2h, rate[4], rate[5], rate[6], rate[7]);
  throughput = text;
  h2c_rate = h2c;
  c2h_rate = c2h;
}

std::vector<std::string> DmaHost::final_check() const {
  std::vector<std::string> out = errors;
  for (int k = 1; k < 4 && fifo_descs > 0; k++) {
    std::vector<int> chans = fault_chans();
    bool faulted = std::find(chans.begin(), chans.end(), k) != chans.end();
    if (k != drop_chan && k != poison_chan && !faulted && pcie.outstanding(k) != 0) {
      out.push_back("H2C" + std::to_string(k) + " has " + std::to_string(pcie.outstanding(k)) +
                    " descriptors not delivered");
    }
  }
  if (tables && !load_done_) out.push_back("H2C0 load not written back as done");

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
        if ((value & 3) != 3 || cause != expected_cause(chan)) {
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
  }
  if (msix && (pba_state_ != 2 || !mask_checked_)) return false;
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

}  // namespace wtb
