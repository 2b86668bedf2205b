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
  uint32_t fault_after_chans = 0;  // a faulted read of these channels waits for their earlier data reads
  int tick = 250;               // TICK, host cycles of the DMA unit's microsecond
};

struct Descriptor {
  uint64_t addr = 0;
  uint32_t len = 0;
  bool irq = false;
  bool eop = false;
  int idx = 0;
  uint64_t offset = 0;          // channel stream bytes ahead of this descriptor
};

// A host fault on one data read of an H2C channel
enum class Fault { kUr, kCa, kByteCount, kLowerAddr, kPoison, kTimeout, kLate, kStale, kAbort };

struct FaultPlan {
  int chan = 1;
  Fault kind = Fault::kUr;
  int read = 1;                 // the channel's n-th data read, from 1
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
  std::function<void(int)> on_abort;    // the faulted read of an abort plan was issued

  // HOST LAYOUT
  static uint64_t ring_addr(int chan) { return 0x100000000ull + uint64_t(chan) * 0x100000; }
  static uint64_t wb_addr(int chan) { return 0x200000000ull + uint64_t(chan) * 0x100; }
  static uint64_t msix_addr(int v) { return 0x3fee00000ull + uint64_t(v) * 16; }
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
  const std::vector<Descriptor>& posted(int chan) const { return posted_[chan]; }
  void forget(int chan) { open_[chan].clear(); }
  void retire(int chan) { open_[chan].pop_front(); }
  void drop_before(int chan, uint64_t offset);   // open descriptors of the stream ahead of offset

  // PORTS, as Verilator lays out wide ports in 32-bit words
  void sample(const uint32_t* rq, bool rq_ready, const uint32_t* rc, bool rc_ready, const uint32_t* link);
  void drive(uint32_t* rc, bool* rq_ready, uint32_t* credit);
  void reset();

  bool quiet() const { return parts_.empty() && !rc_active_; }
  int64_t cycle() const { return cycle_; }

  // FAULTS
  std::vector<FaultPlan> faults;
  void error(int chan);         // the channel is in error from now on
  void hold(int chan);          // parts of the channel's data reads wait for release
  void release(int chan);
  void restart(int chan);       // the halted channel was cleared and runs again
  bool held(int chan) const { return held_since_[chan] >= 0; }
  int64_t error_at(int chan) const { return error_at_[chan]; }
  bool waiting_reissue() const;
  // reads of the channel that may still be live in the DUT at cycle at
  int open_reads(int chan, int64_t at) const;
  // stream offset of the first data read the faults, drops or poisoned parts spoil, -1 when none
  int64_t spoiled_offset(int chan) const { return spoiled_[chan]; }
  // data reads of the channel not yet complete, the cycle of its latest data read or completion,
  // and the stream byte its data reads have reached
  int open_data_reads(int chan) const { return open_data_[chan]; }
  int64_t data_activity(int chan) const { return data_activity_[chan]; }
  uint64_t read_end(int chan) const { return read_end_[chan]; }
  uint64_t stream_end(int chan) const { return stream_end_[chan]; }
  uint64_t port_bytes[kChans] = {};      // bytes presented on each H2C port
  uint64_t stream_offset(int chan, uint64_t addr) const;
  std::vector<std::string> read_check() const;
  uint64_t expect_dropped = 0;  // completions the DUT must drop and count
  uint64_t expect_timeouts = 0;
  uint64_t expect_poisoned = 0;
  uint64_t fault_parts[9] = {}; // completions sent with each fault kind
  uint64_t stale_parts = 0;     // late parts sent after their index was issued again
  uint64_t quarantine_parts = 0;  // late parts sent inside the quarantine
  bool msix_masked(int v) const { return entry_masked_[v]; }
  void mask_entry(int v, bool masked) { entry_masked_[v] = masked; }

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
    int fault = -1;             // Fault of this read, -1 when none
    int64_t after = -1;         // first cycle its earlier data reads were all over
  };
  struct Part {
    int read = -1;
    int seq = 0;
    uint64_t addr = 0;
    int len = 0;
    int byte_count = 0;
    bool poisoned = false;
    int64_t at = 0;
    int status = 0;             // 1 UR, 4 CA, no data
    int byte_count_error = 0;   // added to byte_count
    int lower_error = 0;        // added to lower_addr
    bool stray = false;         // must be dropped, data scrambled
    bool stale = false;         // waits until its index is issued again
    bool held = false;
    int fault = -1;             // the fault this part carries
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
  bool behind_earlier(int id);
  void apply_fault(int id, const FaultPlan& f);
  int roll(int n) { return static_cast<int>(rng_() % static_cast<uint32_t>(n)); }

  std::mt19937 rng_;
  std::unordered_map<uint64_t, uint8_t> mem_;
  int64_t cycle_ = 0;

  // rings
  int log_size_[kChans] = {};
  int tail_[kChans] = {};
  std::deque<Descriptor> open_[kChans];
  uint64_t next_buffer_[kChans] = {};
  uint64_t stream_end_[kChans] = {};
  std::vector<Descriptor> posted_[kChans];

  // faults
  int data_reads_[kChans] = {};
  int64_t held_since_[kChans] = {-1, -1, -1, -1, -1, -1, -1, -1};
  int64_t error_at_[kChans] = {-1, -1, -1, -1, -1, -1, -1, -1};
  int64_t stop_at_[kChans] = {-1, -1, -1, -1, -1, -1, -1, -1};
  int64_t spoiled_[kChans] = {-1, -1, -1, -1, -1, -1, -1, -1};
  void spoil(int chan, uint64_t addr);
  int open_data_[kChans] = {};
  int64_t data_activity_[kChans] = {};
  uint64_t read_end_[kChans] = {};
  std::vector<std::pair<int64_t, int>> timeout_effects_;  // cycle, channel into error or -1 - channel held
  bool entry_masked_[kVectors] = {true, true, true, true, true, true, true, true, true};
  int masked_messages_ = 0;     // messages since msix_enable fell or msix_mask rose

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

// A BAR0 access or a step of the host's own script; done gets the read data
struct BarOp {
  enum Kind { kWrite, kRead, kCall, kWait } kind = kCall;
  uint16_t addr = 0;
  uint64_t data = 0;
  int64_t cycles = 0;           // kWait, host cycles
  std::function<void(uint64_t)> done;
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
  bool c2h_anywhere = false;    // C2H2 and C2H3 buffers of c2h_buffer bytes at any byte address
  bool c2h_no_wb = false;       // C2H2 and C2H3 run without WB_EN
  bool h2c_anywhere = false;    // FIFO descriptors of fifo_len bytes at any byte address
  int bad_keep_chan = -1;       // C2H channel that is sent an illegal keep
  int cross_percent = 0;        // share of unaligned buffers placed across a 4 KB boundary
  bool continuity = false;      // FIFO ports checked for idle cycles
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
  std::vector<std::string> result_lines() const;   // halt and continuity figures

  // FAULTS AND MSI-X
  int bad_desc_chan = -1;       // H2C channel with a descriptor error
  int bad_desc_index = 0;       // its n-th descriptor, from 1
  uint32_t bad_desc_len = 0;
  bool msix = false;
  int64_t stream_delay = -1;    // stream counts on every FIFO port, C2H sources from this many cycles after start
  bool serial = false;          // one H2C channel after the other, and C2H3 after C2H2
  int64_t h2c_delay = 0;        // host cycles from the start to the first H2C doorbell, with serial
  int starve_chan = -1;         // C2H channel given no buffer until it runs again after run_clear
  int run_clear_chan = -1;      // C2H channel whose RUN is cleared after its illegal keep was taken
  int64_t run_clear_delay = 0;  // host cycles from the illegal keep to the RUN write
  int64_t run_clear_bound = 0;  // host cycles from the RUN write by which STATUS must read idle
  bool run_clear_ahead = false; // the next run must write back every byte ahead of the illegal keep
  uint32_t restart_chans = 0;   // faulted H2C channels cleared and run again once halted
  int restart_descs = 8;        // new descriptors of each restart
  std::vector<std::string> log; // STATUS and counter reads for the run's log
  std::vector<BarOp> take_ops();  // each pass of the host's event loop
  std::vector<BarOp> final_ops(); // once the run is idle
  bool settled() const;
  bool quiet() const;           // no completion to send, or the run gave up waiting
  uint32_t link_bits() const;   // msix_enable and msix_mask
  bool checks_faults() const { return !pcie.faults.empty() || bad_desc_chan >= 0; }
  std::vector<int> fault_chans() const;
  int expected_cause(int chan) const;
  int64_t spoiled_from(int chan) const;

  // cover counts
  int halted_after_drain = 0;   // STATUS read as draining with tags, then halted
  int msix_coalesced = 0;       // messages of a count threshold above 1
  int msix_by_time = 0;
  int msix_after_unmask = 0;    // pending under the entry mask, sent on unmask
  int msix_after_function_unmask = 0;
  int halt_messages = 0;        // MSI-X messages of a faulted channel's halt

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
  void status_seen(int chan, uint64_t value);
  void head_seen(int chan, int head);
  void msix_seen(int v);
  void msix_tick();

  // faults
  std::vector<int> abort_pending_;
  std::vector<RegWrite> doorbells_;
  int64_t give_up_ = 250000;    // host cycles, the run ends even if a fault never showed
  bool halted_seen_[kChansHost] = {};
  bool draining_seen_[kChansHost] = {};
  // RUN cleared on a C2H channel: 0 waiting, 1 polling STATUS, 2 idle and run again, 3 halted, 4 gave up
  std::vector<BarOp> run_clear_ops();
  std::deque<RegWrite> serial_doorbells_;
  int serial_chan_ = -1;        // the H2C channel whose stream runs
  int64_t serial_from_ = 0;     // host cycle of the first doorbell
  int run_clear_state_ = 0;
  int64_t run_clear_at_ = -1;   // host cycle of the RUN write
  int64_t idle_seen_at_ = -1;   // first STATUS read that showed idle, and the last that did not
  int64_t draining_seen_at_ = -1;
  int run_clear_reads_ = 0;
  int run_clear_pending_ = 0;
  uint64_t run_clear_written_ = 0;   // stream bytes written back when RUN was set again
  std::string run_clear_text_;
  bool restart_on(int chan) const { return (restart_chans >> chan) & 1; }
  std::vector<BarOp> restart_ops(int chan);
  int restart_state_[kChansHost] = {};          // 0 halted or running, 1 clearing, 2 running again
  int64_t restart_deadline_[kChansHost] = {};
  uint64_t restart_bytes_[kChansHost] = {};
  std::string restart_text_[kChansHost];

  // MSI-X: count and time thresholds, events seen on RQ, messages
  static constexpr int kVectorCount = 9;
  int count_threshold_[kVectorCount] = {};
  int time_threshold_[kVectorCount] = {};
  bool irq_enabled_[kVectorCount] = {};
  uint64_t counted_[kChansHost] = {};          // descriptors covered by head write-backs
  std::vector<int64_t> event_at_[kVectorCount];
  std::vector<int64_t> message_at_[kVectorCount];
  size_t time_checked_[kVectorCount] = {};     // events whose deadline was checked
  int64_t mask_from_ = -1;      // function mask window, host cycles
  int64_t mask_to_ = -1;
  bool mask_checked_ = false;
  int pba_state_ = 0;           // 0 waiting, 1 running, 2 done

  void check_packets(int chan, const Descriptor& d, uint32_t bytes, bool eop, bool user);
  uint64_t place(int chan, uint32_t len);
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
