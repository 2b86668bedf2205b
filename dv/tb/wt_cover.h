#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "wt_case.h"
#include "wt_check.h"
#include "wt_pcie.h"

namespace wtb {

// A reload of the tables during traffic, in absolute line periods
struct ReloadSpan {
  int64_t start = -1;           // first table write queued
  int64_t commit_issued = -1;   // COMMIT write queued, after every table write completed
  int64_t commit_seen = -1;     // COMMIT_COUNT read back with the commit counted, -1 when never
  int64_t commit_applied = -1;  // apply cycle, -1 when never
};

// What the harness saw in one run, read after the model has run on every epoch
struct CoverInput {
  const Case* test = nullptr;
  const std::vector<Epoch>* epochs = nullptr;
  const std::vector<ReadEvent>* events = nullptr;
  const std::array<uint64_t, 32>* counters = nullptr;
  const Report* report = nullptr;
  const DmaHost* dma = nullptr;                               // null without use case 5
  const std::vector<std::string>* access_log = nullptr;
  const std::vector<std::pair<int64_t, int64_t>>* host_resets = nullptr;  // line periods, -1 while open
  const std::vector<ReloadSpan>* reloads = nullptr;
  const TimeSource* time = nullptr;
};

// Counts the cover points of the test plan and prints "COVER <point> <count>" for each point hit
void print_cover(const CoverInput& in);

}  // namespace wtb
