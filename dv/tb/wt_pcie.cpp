#include "wt_pcie.h"

#include <cstdio>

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
  for (int k = 0; k < kChans; k++) forget(k);
}

void Pcie::sample(const uint32_t* rq, bool rq_ready, const uint32_t* rc, bool rc_ready, const uint32_t* link) {
  cycle_++;
  requester_id_ = static_cast<uint16_t>(get(link, 9, 16));
  msix_open_ = get(link, 1, 1) && !get(link, 0, 1);
  now_ph_ = now_pd_ = now_nph_ = 0;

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
      int dwords = static_cast<int>(((p.addr + p.len + 3) >> 2) - (p.addr >> 2));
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
          word |= uint32_t(b) << (8 * i);
        }
        put(rc, kRcData + 32 * j, 32, word);
      }
      if (rc_beat_ == 0) {
        put(rc, kRcStatus, 3, 0);
        put(rc, kRcByteCount, 13, p.byte_count);
        put(rc, kRcLower, 7, p.addr & 0x7f);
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
  rc_beats_ = (dwords + 7) / 8;
  return true;
}

void Pcie::delivered(const Part& p) {
  completions++;
  Read& r = reads_[p.read];
  r.next++;
  if (cycle_ >= r.issue + settings.timeout_cycles) late_parts++;
  if (p.poisoned) poisoned_parts++;
  r.sent += p.len;
  if (!r.desc) read_bytes[r.chan] += p.len;
  if (r.sent >= r.bytes) r.done = true;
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
      if (dwords_ != 1 || payload_[0] != msix_data(v)) fail("MSI-X write of vector " + std::to_string(v));
      if (!msix_open_) fail("MSI-X write under the function mask");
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
constexpr int kRingLog = 8;
constexpr uint32_t kRecordBytes = 16;
constexpr uint32_t kLoadBuffer = 4096;

uint16_t chan_reg(int chan, int offset) { return static_cast<uint16_t>(kRegDma + 0x40 * chan + offset); }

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
    } else if (o == "backpressure") {
      pcie.settings.rq_ready_percent = 70;
      pcie.settings.rc_valid_percent = 80;
    } else {
      errors.push_back("unknown dma option " + o);
    }
  }
  pcie.settings.timeout_cycles = 20 * 250;
  pcie.fail = [this](const std::string& text) { errors.push_back("DMA host: " + text); };
  pcie.on_done = [this](int chan, const Descriptor& d, uint32_t bytes, bool eop, bool user) {
    done(chan, d, bytes, eop, user);
  };
  pcie.on_head = [this](int chan, int head) {
    if (chan == 0 && head == load_tail_) load_done_ = true;
  };
}

std::vector<RegWrite> DmaHost::start_chan(int chan, bool wb) {
  pcie.ring_reset(chan, kRingLog);
  return {{chan_reg(chan, 0x00), Pcie::ring_addr(chan)},
          {chan_reg(chan, 0x08), kRingLog},
          {chan_reg(chan, 0x18), 0},
          {chan_reg(chan, 0x10), 0},
          {chan_reg(chan, 0x30), Pcie::wb_addr(chan)},
          {chan_reg(chan, 0x20), wb ? 0x9u : 0x1u}};
}

// Channels after power-up or a host reset; the completion timeout is 20 us.
std::vector<RegWrite> DmaHost::start() {
  std::vector<RegWrite> w = {{kRegTimeout, 20}};
  auto add = [&w](const std::vector<RegWrite>& more) { w.insert(w.end(), more.begin(), more.end()); };
  if (tables) add(start_chan(0, true));
  if (events) add(start_chan(4, true));
  if (captures) add(start_chan(5, true));
  for (int k = 1; k < 4 && fifo_descs > 0; k++) {
    add(start_chan(k, true));
    for (int i = 0; i < fifo_descs; i++) {
      uint32_t len = fifo_len ? fifo_len : 64 + 8 * (rng_() % 500);
      pcie.post(k, pcie.alloc(k, len), len, false, (rng_() & 1) != 0);
    }
    w.push_back({chan_reg(k, 0x10), static_cast<uint64_t>(pcie.tail(k))});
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
    while (pcie.outstanding(4) < 16) pcie.post(4, pcie.alloc(4, 4096), 4096, false, false);
    w.push_back({chan_reg(4, 0x10), static_cast<uint64_t>(pcie.tail(4))});
  }
  if (captures && pcie.outstanding(5) < 8) {
    while (pcie.outstanding(5) < 16) pcie.post(5, pcie.alloc(5, 512), 512, false, false);
    w.push_back({chan_reg(5, 0x10), static_cast<uint64_t>(pcie.tail(5))});
  }
  for (int k = 6; k < 8 && packet > 0; k++) {
    if (pcie.outstanding(k) >= 32) continue;
    while (pcie.outstanding(k) < 64) pcie.post(k, pcie.alloc(k, packet), packet, false, false);
    w.push_back({chan_reg(k, 0x10), static_cast<uint64_t>(pcie.tail(k))});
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
    if (k != drop_chan && k != poison_chan && pcie.outstanding(k) != 0) {
      out.push_back("H2C" + std::to_string(k) + " has " + std::to_string(pcie.outstanding(k)) +
                    " descriptors not delivered");
    }
  }
  if (tables && !load_done_) out.push_back("H2C0 load not written back as done");
  return out;
}

}  // namespace wtb
