#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <array>
#include <string>
#include <unordered_map>
#include <vector>

#include "wt_fifo.h"

namespace wtb {

// Requester side of the PCIe controller with host memory: RQ, RC and the credits
struct PcieSettings {
  int latency = 250;            // host cycles, 1 us
  int jitter = 0;
  bool split256 = true;         // else cuts at random 64-byte boundaries
  bool reorder = false;         // completions of different reads in any order
  int rq_ready_percent = 100;
  int rc_valid_percent = 100;
  uint32_t poison_chans = 0;    // data reads of these channels may get a poisoned part
  uint32_t drop_chans = 0;      // or lose their later parts, so they time out
  int poison_permille = 0;
  int drop_permille = 0;
  int credit_delay = 40;
  int posted_hdr = 32;
  int posted_data = 512;        // 16-byte units
  int nonposted_hdr = 32;
  int timeout_cycles = 50 * 250;
};

struct Descriptor {
  uint64_t addr = 0;
  uint32_t len = 0;
  bool irq = false;
  bool eop = false;
  int idx = 0;
};

class Pcie {
 public:
  static constexpr int kChans = 8;
  static constexpr int kVectors = 9;

  explicit Pcie(uint32_t seed) : rng_(seed) { reset(); }

  PcieSettings settings;
  std::function<void(const std::string&)> fail = [](const std::string&) {};
  // a C2H descriptor written back: channel, descriptor, bytes, EOP, USER
  std::function<void(int, const Descriptor&, uint32_t, bool, bool)> on_done;
  std::function<void(int, int)> on_head;
  std::function<void(int)> on_msix;

  // HOST LAYOUT
  static uint64_t ring_addr(int chan) { return 0x100000000ull + uint64_t(chan) * 0x100000; }
  static uint64_t wb_addr(int chan) { return 0x200000000ull + uint64_t(chan) * 0x100; }
  static uint64_t msix_addr(int v) { return 0xfee00000ull + uint64_t(v) * 16; }
  static uint32_t msix_data(int v) { return 0xc0de0000u + v; }
  static uint64_t region(int chan) { return 0x100000000000ull + (uint64_t(chan) << 36); }
  static int region_chan(uint64_t a);
  static int ring_chan(uint64_t a);

  // HOST MEMORY
  uint8_t read8(uint64_t a) const;
  void write8(uint64_t a, uint8_t v) { mem_[a] = v; }
  uint64_t read64(uint64_t a) const;
  void write64(uint64_t a, uint64_t v);
  bool written(uint64_t a) const { return mem_.count(a) != 0; }

  // RINGS
  void ring_reset(int chan, int log_size);
  uint64_t alloc(int chan, uint32_t len);
  void post(int chan, uint64_t addr, uint32_t len, bool irq, bool eop);
  int tail(int chan) const { return tail_[chan]; }
  int outstanding(int chan) const { return static_cast<int>(open_[chan].size()); }
  const std::deque<Descriptor>& open(int chan) const { return open_[chan]; }
  void forget(int chan) { open_[chan].clear(); }
  void retire(int chan) { open_[chan].pop_front(); }

  // PORTS, as Verilator lays out wide ports in 32-bit words
  void sample(const uint32_t* rq, bool rq_ready, const uint32_t* rc, bool rc_ready, const uint32_t* link);
  void drive(uint32_t* rc, bool* rq_ready, uint32_t* credit);
  void reset();

  bool quiet() const { return parts_.empty() && !rc_active_; }
  int64_t cycle() const { return cycle_; }

  // COUNTS
  uint64_t reads = 0;
  uint64_t rq_beats = 0;        // beats taken on RQ
  uint64_t writes = 0;
  uint64_t completions = 0;
  uint64_t dropped_reads = 0;
  uint64_t poisoned_parts = 0;
  uint64_t late_parts = 0;      // parts sent after their read's timeout
  uint64_t buffer_bytes[kChans] = {};    // C2H data bytes written into buffers
  uint64_t read_bytes[kChans] = {};      // completion bytes of data reads
  uint64_t msix_messages[kVectors] = {};

 private:
  struct Read {
    uint8_t tag = 0;
    uint64_t addr = 0;
    int bytes = 0;
    int chan = 0;
    bool desc = false;
    int64_t issue = 0;
    int parts = 0;
    int next = 0;
    int sent = 0;
    bool done = false;
  };
  struct Part {
    int read = -1;
    int seq = 0;
    uint64_t addr = 0;
    int len = 0;
    int byte_count = 0;
    bool poisoned = false;
    int64_t at = 0;
  };
  struct Credit {
    int64_t at;
    int ph;
    int pd;
    int nph;
  };

  void on_request();
  void on_read();
  void on_write();
  void plan(int id);
  bool pick();
  void delivered(const Part& p);
  bool live(int id) const;
  int roll(int n) { return static_cast<int>(rng_() % static_cast<uint32_t>(n)); }

  std::mt19937 rng_;
  std::unordered_map<uint64_t, uint8_t> mem_;
  int64_t cycle_ = 0;

  // rings
  int log_size_[kChans] = {};
  int tail_[kChans] = {};
  std::deque<Descriptor> open_[kChans];
  uint64_t next_buffer_[kChans] = {};

  // requests
  bool in_tlp_ = false;
  uint64_t hdr_[2] = {};
  std::vector<uint32_t> payload_;
  int kind_ = 0;
  uint64_t addr_ = 0;
  int dwords_ = 0;
  int first_be_ = 0;
  int last_be_ = 0;
  int tag_ = 0;
  int requester_ = 0;
  uint16_t requester_id_ = 0;
  bool msix_open_ = true;

  // reads and completions
  std::map<int, Read> reads_;
  int next_read_ = 0;
  int index_read_[32];
  std::deque<Part> parts_;
  bool rc_active_ = false;
  Part rc_part_;
  int rc_beat_ = 0;
  int rc_beats_ = 0;
  bool rc_valid_ = false;
  bool rc_taken_ = false;

  // credits
  std::deque<Credit> returns_;
  int ph_ = 0;
  int pd_ = 0;
  int nph_ = 0;
  int sent_ph_ = 0;
  int sent_pd_ = 0;
  int sent_nph_ = 0;
  int now_ph_ = 0;
  int now_pd_ = 0;
  int now_nph_ = 0;
  uint32_t credit_seen_ = 0;
  bool ready_ = true;
};

struct RegWrite {
  uint16_t addr;
  uint64_t data;
};

// Use case 5 on the host side: tables over H2C0, event records over C2H0, captures over C2H1
// and FIFO traffic on H2C1 to H2C3, with completions that misbehave on chosen channels
class DmaHost {
 public:
  static constexpr int kChansHost = 8;
  DmaHost(const std::vector<std::string>& options, uint32_t seed, const FifoLayout& layout);

  Pcie pcie;
  bool tables = false;
  bool events = false;
  bool captures = false;
  int drop_chan = -1;           // H2C channel whose reads lose parts and time out
  int poison_chan = -1;         // H2C channel whose reads get poisoned parts
  int fifo_descs = 0;           // descriptors on each FIFO H2C channel
  uint32_t fifo_len = 0;        // their length, random when 0
  uint32_t fifo_chans = 0xE;    // H2C channels with descriptors
  int short_percent = 0;        // share of FIFO descriptors and packets of 1 to 64 bytes
  uint32_t packet = 0;          // C2H2 and C2H3 packet length, no source when 0
  uint32_t packet_min = 0;      // or lengths at random in this range
  uint32_t packet_max = 0;
  uint64_t packet_budget = 0;   // bytes each source sends
  uint32_t c2h_chans = 0xC0;    // C2H channels with a source
  uint32_t c2h_buffer = 0;      // C2H2 and C2H3 buffer length, a multiple of a beat, the longest packet when 0
  bool unaligned = false;       // buffers at any byte address, lengths at random
  int bad_keep_chan = -1;       // C2H channel that is sent an illegal keep
  int quota = 0;                // QUOTA register, left at its reset value when 0
  int64_t window_ramp = 0;      // throughput window from the first FIFO port beat, none when 0
  int64_t window_length = 0;
  std::vector<std::string> targets;   // h2c, c2h or one FIFO port, held to the throughput target
  std::string throughput;       // figures of the window
  std::vector<std::pair<std::string, double>> rates;   // GB/s in the window of each target
  std::vector<std::string> errors;

  // FIFO ports: H2C1 to H2C3 sinks and C2H2, C2H3 sources, by channel number 0 to 7
  FifoLayout layout;
  H2cSink& sink(int chan) { return sinks_[chan - 1]; }
  C2hSource& source(int chan) { return sources_[chan - 6]; }
  bool sink_on(int chan) const { return fifo_descs > 0 && ((fifo_chans >> chan) & 1); }
  bool source_on(int chan) const { return packet_budget > 0 && ((c2h_chans >> chan) & 1); }
  bool fifo_idle();             // every FIFO port has done its work
  void tick();

  std::vector<RegWrite> start();
  // table-write records (table, address, data) and a commit record with these bits
  std::vector<RegWrite> load(const std::vector<std::array<uint64_t, 3>>& records, uint8_t commit_bits = 0x1F);
  std::vector<RegWrite> refill();
  std::vector<RegWrite> close_buffers();
  struct Event {
    std::array<uint64_t, 7> words;
    int host_epoch;             // host resets before the record was written
  };
  std::vector<Event> take_events();
  void host_reset();
  bool started() const { return started_; }
  bool load_done() const { return load_done_; }
  std::vector<std::string> final_check() const;
  std::string stretch_figures() const;   // what the other H2C ports carried while one was held low
  std::string port_times() const;

  struct Capture {
    uint64_t words[4];
    std::vector<uint8_t> headline;
  };
  std::vector<Capture> captures_seen;
  int events_seen = 0;
  int loads = 0;

 private:
  void done(int chan, const Descriptor& d, uint32_t bytes, bool eop, bool user);
  std::vector<RegWrite> start_chan(int chan, bool wb);
  void check_packets(int chan, const Descriptor& d, uint32_t bytes, bool eop, bool user);
  void watch_stretches(int64_t cycle);

  bool started_ = false;
  bool load_done_ = false;
  int load_tail_ = -1;          // H2C0 head that ends the load
  std::deque<Event> events_;
  int host_epoch_ = 0;
  uint64_t checked_[kChansHost] = {};   // stream bytes found in written-back buffers
  uint64_t written_back_[kChansHost] = {};
  std::vector<H2cSink> sinks_;
  std::vector<C2hSource> sources_;
  int64_t window_open_ = -1;
  uint64_t window_at_[kChansHost + 2] = {};   // channel bytes when the window opens, then C2H2 and C2H3 written
  uint64_t window_rq_at_ = 0;
  uint64_t window_bytes(int k) const;
  struct Stretch {
    bool open = false;
    int64_t start = 0;
    uint64_t others_at = 0;
    bool others_busy = false;
    int64_t cycles = 0;
    uint64_t others_bytes = 0;
    int count = 0;
  };
  Stretch stretch_[4];
  std::mt19937 rng_;
};

}  // namespace wtb
