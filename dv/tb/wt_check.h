#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "wt_case.h"
#include "wt_model.h"

namespace wtb {

// One line cycle of the order port as the order-entry model saw it
struct PortBeat {
  bool valid = false;
  bool accepted = false;
  uint64_t data = 0;
  uint8_t keep = 0;
  bool last = false;
  bool user = false;
};

// An order as it appeared on the stream, from its first presented beat to its tlast beat
struct SeenOrder {
  int64_t first_present = 0;
  int64_t first_accept = -1;
  std::vector<uint8_t> bytes;
  bool cut = false;             // ended with tuser
  bool error_beat = false;      // the all-zero error beat after a line reset
};

std::vector<SeenOrder> parse_stream(const std::vector<PortBeat>& beats);

// Template layout of every generated case: trigger time at 0, story ID at 8, rule at 16, client
// order ID at 17
struct OrderFields {
  bool valid = false;
  uint64_t trigger_tod = 0;
  uint64_t story_id = 0;
  int rule = -1;
  uint64_t order_id = 0;
};
OrderFields order_fields(const std::vector<uint8_t>& bytes);

// One epoch of the line domain: from leaving a line reset to the next reset or the end
struct Epoch {
  int64_t base_period = 0;          // absolute line period of line cycle 0
  int64_t end_cycle = 0;            // first line cycle not compared
  std::vector<PortBeat> port;       // by line cycle
  wtm::ModelInput input;
  wtm::ModelOutput expected;
};

struct Report {
  std::vector<std::string> failures;              // first examples of every category
  std::map<std::string, int> categories;          // failures counted by the words before the first digit
  std::vector<std::string> notes;
  int first_orders = 0;
  int exact_n = 0;
  int late = 0;
  int64_t max_delay = 0;
  int late_tready = 0;              // late first orders with ord_tready low in their wait
  std::map<int64_t, int> delays;    // late first orders by delay
  int64_t latency_min = -1;         // first orders, trigger beat to first beat accepted
  int64_t latency_max = -1;
  int further_orders = 0;
  int orders_seen = 0;
  int events_read = 0;
  int events_matched = 0;
  void fail(const std::string& text) {
    std::string key = text.substr(0, text.find_first_of("0123456789"));
    if (++categories[key] <= 4) failures.push_back(text);
  }
  std::string figures() const;     // first-order figures of the RESULT line
  int count() const {
    int n = 0;
    for (const auto& c : categories) n += c.second;
    return n;
  }
};

// Compares the stream of one epoch with the model cycle by cycle and runs the invariant checks
// that read the DUT's own order bytes
void check_stream(const Epoch& epoch, const TimeSource& time, const std::vector<bool>& ready, Report* report);

// Events read from the event window, with the line epoch and host epoch of their reading
struct ReadEvent {
  std::array<uint64_t, 7> words{};
  int host_epoch = 0;
};

// Expected events of every epoch are matched against the read ones. optional(epoch, cycle)
// tells whether an expected event may be lost without a count (crossings flushed by a reset).
struct EventCheck {
  std::vector<ReadEvent> read;
  std::vector<uint64_t> dropped_final;  // EVENTS_DROPPED of the final line epoch
  int line_reset_events = 0;            // LINE_RESET records expected
  bool line_reset_optional = false;     // a host reset may have flushed them
};
void check_events(const std::vector<Epoch>& epochs, const EventCheck& check,
                  const std::function<bool(int, int64_t)>& optional, uint64_t events_dropped, Report* report);

std::string hex64(uint64_t value);

// RX PORTS

// AXI4-Stream rules at one rx port, checked in every cycle: a beat presented without tready is
// presented again in the next cycle, unchanged, until it transfers
class RxPortMonitor {
 public:
  explicit RxPortMonitor(int line = 0) : line_(line) {}
  void sample(int64_t period, bool valid, bool ready, const wtm::RxBeat& beat, Report* report);
  int64_t transfers = 0;
  int64_t held_beats = 0;       // beats presented in a cycle without tready
  int64_t wait_cycles = 0;      // cycles a presented beat waited

 private:
  int line_;
  bool waiting_ = false;
  wtm::RxBeat beat_{};
};

// Frames of one line that the receiver counts in an epoch: every frame whose tlast transfers
// after the first tlast of the epoch, in a cycle before before_cycle (with tuser set for FCS_BAD)
int64_t frames_counted(const Epoch& epoch, int line, int64_t before_cycle, bool fcs_bad);
std::vector<int64_t> counted_tlasts(const Epoch& epoch, int line, bool fcs_bad);   // line cycles, in order

// BAR0 REGISTERS

// Every register of the register header, one read each, and what a reset leaves in it
struct RegisterSlot {
  uint16_t addr = 0;
  int dwords = 2;
  std::string name;
  uint64_t reset = 0;
  enum Domain { kHost, kLine, kCounter, kEvent } domain = kHost;
  bool writable = false;        // takes another value before a reset, see other_value
};
std::vector<RegisterSlot> register_slots();
uint64_t register_id_value();
// A legal value other than the reset value, which starts no DMA channel and no MSI-X message
uint64_t other_value(const RegisterSlot& slot);

}  // namespace wtb
