#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "wt_case.h"
#include "wt_check.h"

namespace wtb {

// Targets a case states with its expect lines, checked on the DUT's own stream and counters
// without the reference model:
//   order SID [COUNT]   COUNT complete orders (default 1) carry story ID SID
//   cut SID             no complete order of SID, and at least one ended with tuser
//   none SID            no order of SID at all
//   rules SID R...      the complete orders of SID carry these rules, in this order
//   order_ids SID ID... the complete orders of SID carry these client order IDs (hex), in this order
//   version SID TAG     every order of SID carries TAG (hex) in byte 25, the template version's
//                       own mark, and there is at least one
//   bytes RULE LENGTH HEX SID...
//                       every order of RULE of these SIDs, replays and cut orders included, carries
//                       the template bytes HEX outside the patched fields (bytes 0 to 15 and 17 to
//                       24), a complete one LENGTH bytes and a cut one a prefix, and each SID has one
//   started K EDGE LEAST MOST REPLAYS SID...
//                       LEAST to MOST orders of these SIDs have their first beat accepted after
//                       the start (EDGE from) or the end (to) of commit K's window, REPLAYS or more
//                       of them replays (orders that follow a cut order of the same story and rule)
//   late 0              the first order of every SID of an order line leaves exactly N
//                       line cycles after its trigger beat
//   counter INDEX VALUE a counter reads VALUE at the end
//   reloads N           N reloads of the same tables were committed during traffic
//   commit_within K CYCLES
//                       the commit of load K is applied at most CYCLES line cycles after it is
//                       issued
//   commit_after_verdict K SID FROM TO
//                       the commit of load K is applied FROM to TO line cycles after the FCS
//                       verdict of story ID SID reaches the order unit (its last beat's stamp + 3)
//   kill_stop CYCLES    no beat is presented later than CYCLES after the kill cycle, and the
//                       kill stopped an order that was due or on the stream
//   apply_headers       the model's stories of all commits together have headers decided in the
//                       cycle before, of and after a commit's apply cycle, and both lines have one
//   apply_fires         releases that may fire a rule an ARM write sets fall in the fire cycle
//                       before, of and after the first fire cycle that sees the write
// Prints the case's RESULT line of these figures.
// Runs the model of an epoch with a KILL register set reaching the line domain in each cycle from
// `from` on and keeps the first whose stream matches the DUT's. Returns that cycle, or -1.
int64_t fit_register_kill(Epoch* epoch, int64_t from, int64_t span);

// Headers and ARM-armed fires at the apply boundary, counted on the model's stories. Offsets
// run -1, 0 and +1 from a commit's apply cycle, and from the first fire cycle that sees an ARM
// write (the cycle after the armed flags take it).
struct ApplyCounts {
  std::array<std::array<int, 2>, 3> headers{};  // by offset and line
  std::array<int, 3> fires{};
  int commits = 0;
  int arm_writes = 0;
};

ApplyCounts count_apply(const std::vector<Epoch>& epochs);

void check_expectations(const Case& c, const std::vector<Epoch>& epochs, int64_t kill_period,
                        const std::array<uint64_t, 32>& counters, const TimeSource& time, int reloads,
                        Report* report);

// The latest apply cycle a commit_within or commit_after_verdict line gives load K (from 1), in
// line cycles after its issue or its story's verdict, or -1 when the case gives none
int64_t commit_bound(const Case& c, size_t k);

}  // namespace wtb
