# Walleye-T2T

Walleye-T2T is a dual-line 25 Gb/s news-headline trigger for a trading ASIC. It parses two
Ethernet/IPv4/UDP feed lines, keeps the first copy of each message, scans every headline with an
Aho-Corasick automaton held in on-chip SRAM, evaluates 256 trigger rules and sends pre-armed orders on a
64-bit AXI4-Stream exactly 80 line cycles after the beat that completed a keyword, or flags a first
order late with its delay where another order's beats or a low `ord_tready` hold it. A PCIe transaction
interface carries the BAR0 registers and a DMA engine with four host-to-card and four card-to-host
descriptor-ring channels, which load the tables and write the event log and the headline capture to
host memory.

```
 rx0 --> wt_rx --+                   +--> lane A --> wt_norm --+
                 +--> wt_arb (A/B) --+                         +--> wt_disp --> wt_scan (32 engines, 16 copies)
 rx1 --> wt_rx --+   seq per feed    +--> lane B --> wt_norm --+        |              |
                                                               beat map |              | result buffers
                                                                        v              v
 tod --> wt_time (stamps, ToD history)                        wt_eq (release at trigger + 73, seen vectors)
                                                                        |
 kill --------------------------------------------------------> wt_rule (2 evaluators) --> wt_ord --> order stream
 ...................................... clock crossing ..............................................
 CQ/CC <--> wt_csr (BAR0, shadow and commit, table loader, event FIFO, headline capture)
                 |  DMA registers, H2C0 records, C2H0 events, C2H1 captures
 RQ/RC <--> wt_dma (requester, 32 tags, 16 KB reorder buffer, 4 H2C + 4 C2H rings, MSI-X)
                 |
                 +--> h2c1..h2c3, c2h2..c2h3 FIFO ports
```

The line path runs at 390.625 MHz (`clk_line`) and the host side at 250 MHz (`clk_host`). The
specification of everything seen at the ports and registers is `doc/interface.rst`; the design review
table is `doc/design_review.rst`; the register header for software is `sw/wt_regs.h`.

## Features

- Two 64-bit AXI4-Stream receive ports, Ethernet II with one optional 802.1Q tag, IPv4 and UDP, a
  16-entry multicast filter giving the feed, cut-through with the FCS verdict carried to the frame end.
- A/B arbitration per feed on a 64-entry sequence window, first copy wins, gaps reported, gap fills
  scanned like any other story, truncated frames logged.
- Per-feed symbol maps (case folding, blank collapse, UTF-8 continuation bytes).
- Aho-Corasick scan in 16-symbol windows with a 15-symbol warm-up over 32 engines and 16 table copies
  (depth-2 map, two hashed bucket banks, output lists of four keywords a state), active and shadow
  images.
- 256 rules (four required and two excluded keywords, category mask, on match or at headline end,
  one-shot or re-arming), 256 double-buffered 128-byte templates, per-story and per-second caps, kill.
- Order scheduling with exact first orders, a cut further order replayed once, and a stated bound
  (story age) after which a waiting order is dropped with a record.
- BAR0 registers with shadow and commit, a table loader fed by the BAR0 window or H2C0 with commit
  records in the write stream, an event FIFO sent on C2H0 or read through BAR0, and a capture of every
  winning headline sent on C2H1.
- DMA engine: round-robin requester over the sources that have credits, a tag, reorder-buffer room and
  quota; 512-byte reads on 32 tags with generations and quarantine; completions split, reordered and
  realigned in a 16 KB reorder buffer and drained per channel in issue order; completion timeout;
  poisoned, UR, CA and malformed completions; abort that drains its own tags before reporting; MSI-X
  with coalescing by count and time.
- FIFO data ports H2C1 to H2C3 and C2H2 to C2H3 as 256-bit AXI4-Stream ports, one 32-byte beat a
  cycle, with buffers at any byte address realigned at full rate and an illegal C2H keep halting its
  channel with a cause of its own. Every port keeps the AXI4-Stream hold rule in every state, a
  halted H2C channel closes its open packet with one error beat, and C2H2 and C2H3 take beats into
  a 64-beat port FIFO whatever their descriptors.
- Registered ports: every rx input and the host sideband enter registers before any logic, every
  output of the order unit leaves a register, and no combinational path runs from an input port
  to an output port.

## Layout

| folder | content |
|---|---|
| `rtl/` | SystemVerilog RTL, `wt_top.f` lists the shipped build |
| `dv/unit/` | unit testbenches |
| `dv/scan/` | scan-core testbench with its image builder |
| `dv/model/`, `dv/tb/` | reference model and top-level harness with the MAC, order-entry, time-source and PCIe controller models |
| `dv/macros/` | simulation models of the RAM macros behind the wrappers |
| `dv/tests/cases/` | test inputs the project writes itself, with their generator |
| `dv/mutants/` | planted-fault table and its scripts |
| `dv/coverage/`, `dv/formal/` | coverage settings and report, formal properties |
| `dv/gate/` | gate-level wrappers and probes, and the port recorder and replay bench of the X-start runs |
| `dv/eq/` | the part tables of the units checked by their parts, and the generator of their stand-ins |
| `model/` | Murphi models of the DMA tag protocol |
| `doc/` | specification, design review and test plan with its cover points |
| `syn/` | constraints, the layout settings and hooks, and the script that reads the layout reports |
| `sw/` | register header |
| `tools/` | the flow's tool settings and scripts, with their versions (see `tools/README.rst`) |

## Use

The test command is `make ci`, which runs `lint`, `elab`, `coverage` (every test of `test`, built and
run once with coverage on), `top-cover`, `formal`, `formal-sim` and `mutants`. `.ci/run` installs the
packages that the tests need beyond the flow's tools (the zlib headers and Scapy) and runs it. The test inputs are Scapy-built pcap files with zlib's CRC-32 as
FCS, committed with their generator.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets and out-of-range reads, and fails on any combinational path from an input port to an output port of the design, of a unit, or of the scan array's slice and result buffers; the scan array's feed, whose window write alignment joins `win_write` to `spread` through logic alone, and the rule unit's group and fire module are checked only inside their units |
| `make test` | unit tests, scan-core tests and top-level tests, fixed seeds, random initial state, assertions on |
| `make coverage` | `make test` with line and branch coverage, merged and reported per file and unit; fails under 90 % or on a failing test |
| `make top-cover` | the cover points of `doc/test_plan.rst` against the COVER lines of the top-level test logs; fails when a planned point is hit by no passing test |
| `make formal` | formal proofs of `dv/formal` at small sizes, `formal-m16` among them |
| `make formal-sim` | the unit testbenches with the formal properties bound, under the simulator |
| `make mutants` | planted faults of `dv/mutants/mutants.tsv` against their tests |
| `make scan-test-macro`, `make top-macro-uc1_directed` | the scan-core tests and one top-level test on the RAM wrappers' macro branch (outside CI) |
| `make top-test TOP_SIM=simulator` | the top-level tests built with the simulator of `tools/` instead of Verilator (outside CI) |
| `make synth`, `make synth TOP=unit` | full-size or per-unit synthesis at the ASAP7 slow corner with a timing report |
| `make eqcheck`, `make eqcheck TOP=unit` | each unit's netlist proved equal to its RTL by the equivalence checker (outside CI) |
| `make gate-sim`, `make gate-sim TOP=unit` | each unit testbench on its unit's netlist, from X, with the flip-flops that hold x after reset listed (outside CI) |
| `make gate-routed`, `make gate-routed TOP=unit` | each unit testbench on the routed netlists of its unit's layouts, with their tap, fill and decap cells, from X, with the flip-flops that hold x after reset listed (outside CI) |
| `make gate-xstart TEST=uc1_directed` | the port record of `make xstart` replayed into the full-size netlist from X under the four-state simulator; `GATE_TOP_NETLIST` names the netlist, by default that of `make synth` (outside CI) |
| `make gate-top TEST=uc1_directed` | a top-level test in its harness around the full-size netlist, in two states, compared with its RTL run (outside CI) |
| `make xstart` | uc1_directed, uc5_dma and uc5_unaligned replayed into the RTL from X, every output checked against the two-state run and against X (outside CI) |
| `make pnr TOP=unit`, `make pnr-report` | synthesis of one unit under the layout constraints (for wt_ord and wt_dma, the join of the netlists of their proved parts), placement and routing by the stock OpenROAD flow through detailed route and GDS, and the table of every unit's layout (outside CI); `PNR_RUN` and `PNR_PARAMETERS` lay a unit out with other parameters |
| `make eqcheck-routed TOP=unit` | the routed netlist of a finished layout proved equal to the unit's RTL by the equivalence checker, for wt_ord and wt_dma through the pass by their parts (outside CI) |
| `make model` | Murphi models of the DMA tag protocol (outside CI) |

## Measured results

Figures below were measured by the make target named with them. Targets of the requirements are
given beside them and are not changed by the results. A first order is exact when it leaves exactly
N = 80 line cycles after its trigger beat. A first order that meets another order's beats or a low
`ord_tready` is flagged late with the delay the specification gives, and each test's RESULT line
counts the two apart.

| figure | result | target | measured by |
|---|---|---|---|
| CI run, `.ci/run` on a clean clone, eight cores | passes in 47 min 1 s on a machine that also ran a layout of the whole design, a gate-level replay of the full-size netlist and equivalence checks: lint, elab with the port-path check, coverage of every test (20 unit tests, the scan-core runs and 57 top-level tests, all passing), 99 cover points, formal proofs, bound properties under the simulator, and 45 planted faults (42 killed, 2 waived, 1 proved equivalent) | lint, test and elab aim at ten minutes | `make ci` |
| unit tests | 20 unit tests (12 testbenches, the DMA unit's in several modes) pass on seed 1 with random initial state and assertions on | all pass | `make test` |
| scan array, full and reduced size | every position of 8,521 windows at full size and 6,831 at reduced size checked against brute-force search (139,276 and 77,714 hits) | all hits | `make test` (scan-test) |
| result of position 15 of a dense full window | 62 to 63 cycles after the window write of its last symbol | 64 (2 + 1 + 59 + 2) | `make test` (scan-test) |
| contexts and result buffers in use, back-to-back 256-byte headlines on both lanes | 51 of 64 contexts, 60 of 128 buffers | 64 and 128 | `make test` (scan-test) |
| release of a beat's keywords | exactly at its stamp + 73 in every unit-test release (the order unit registers its fire port and takes 4 cycles) | stamp + 73 | `make test` (unit_wt_dispeq) |
| use case 1, ten top-level tests (directed, two random, errors, line reset, host reset, `ord_tready` low 8 % of cycles, replays, story-number wrap, truncation) | all pass; 3,222 first orders, 2,377 exact, 845 flagged late (685 by collisions, 160 by a low `ord_tready`); latency 80 to 98 cycles, and up to 467 only behind a 5,000-cycle `ord_tready` stall | every first order exact or flagged | `make test` (top-uc1_*) |
| use case 1 with concurrent DMA | the traffic of uc1_random with every DMA path running: the same 711 exact and 109 flagged first orders as without DMA | no variation | `make test` (top-uc5_dma) |
| use case 2, both lines at line rate with copies, gaps, a gap fill, FCS errors and truncation | passes: 65 stated targets met, 64 first orders all exact, no headline late, no sequence fired twice | no headline dropped or late | `make test` (top-uc2_lines) |
| rx ports under random line resets, both lines at line rate, MACs that see `tready` a cycle late and hold a refused beat | passes: 15,916 and 15,964 beats transferred, 6 and 2 beats held over a low `tready`, 6 line resets (3 in mid-frame), RX_FRAMES and FCS_BAD exact at every read before a reset; 908 first orders, 803 exact, 105 flagged by collisions | no beat lost, AXI4-Stream handshake at both ports in every test | `make test` (top-uc2_rx_ready) |
| line 0 idle for 32,800 line cycles, over half the range of the 16-bit stamp, while line 1 carries stories | passes: 374 first orders, 348 exact, 26 flagged by collisions | every first order exact or flagged as the model gives | `make test` (top-uc2_line_idle) |
| RX_FRAMES0 taken across 2^32 by 32 testbench deposits of 2^32 - 20 into its low half, read through BAR0 whole and in halves before, during and after each carry, and the low half of both frame counters read by the probe in every line cycle | passes: 631 reads (523 of them exact, the rest within the counts due between request and completion), 3 whole reads in the carry cycle, final count 137,438,953,493 equal to the model plus the deposits; 83,496 line cycles sampled with 1,795 changes, none off the count due 4 cycles after `tlast` (with the harness's count cycle moved one cycle either way, 1,763 are off) | exact on both halves across the carry, a frame counted in cycle t+4 of its `tlast` | `make test` (top-uc2_counter_carry) |
| every register of `sw/wt_regs.h` after power-up, after a line reset alone and after a host reset alone, every writable register set to another value before each reset | passes: 214 registers, 600 reads compared, none differs from its reset value in the header, the other domain's registers keep their written values | reset values as specified | `make test` (top-rst_values) |
| use case 3, rules, caps and kill pin | passes: 23 stated targets met; last order beat 4 cycles after the kill cycle | within a fixed number of cycles (k + 4) | `make test` (top-uc3_rules) |
| use case 3, kill by the KILL register | passes: 5 stated targets met, every order cut or dropped | as specified | `make test` (top-uc3_kill_reg) |
| use case 4, the same tables reloaded and committed twice during traffic, a line reset in a third load | passes: 225 first orders all exact, 2 commits | every story under one image | `make test` (top-uc4_reload) |
| use case 4, image, map, rule bank and templates committed while 256-byte headlines straddle the commit on both lines at line rate, back again, a settings-only commit, a commit behind writes that wait for copies in use, replays across a commit | passes: 120 stated targets met (template version of all 112 stories read from their orders, rules of 8 straddling stories), 5 commits applied 7 to 37 line cycles after their issue and 142 behind waiting writes, stream identical to the model | every story scanned wholly by one image, no order mixing two template versions | `make test` (top-uc4_image) |
| use case 4, template 200 reloaded with new data and length while older stories' orders are queued, sent and replayed, then rewritten into the copy those orders still read, with ARM writes and a re-arm by retraction | passes: 50 stated targets met; commits applied 7 and 135 line cycles after their issue; after the first commit 25 old orders started (6 replays), after the second was issued 6 (1 replay), after it was counted none; every order byte-exact to its story's template version; 39 first orders, 13 exact, 26 flagged (5 by collisions, 21 by a low `ord_tready`), latency 80 to 96 | no order mixes two template versions or uses one newer than its story | `make test` (top-uc4_template) |
| use case 4, map reload and settings commits during traffic (filter entry off, caps of 2 per story and 40 per second, new order ID base) | passes: 44 stated targets met; the client order ID restarts at the first commit only; 24 first orders all exact, 6 CAP_STORY, 8 CAP_SECOND | every story under one map and one set of settings | `make test` (top-uc4_map) |
| use case 4, headers decided in the cycle before, of and after the apply cycle of an image, a map, a rule-bank and a template commit on both lines, and an ARM write among releases of the one-shot rule it arms | passes: headers before, at and after an apply cycle 4, 2 and 2 (4 on each line); releases of the armed rule in the fire cycle before, of and after the first one that sees the ARM write 1, 2 and 2; commits applied 7 line cycles after their issue; stream identical to the model | every story under the tables active in its header's decision cycle | `make test` (top-uc4_apply) |
| use case 4, settings commits of a new ORDER_ID with a first order picked in the cycle before, of and after the apply cycle | passes: 3 stated targets met, the order picked before the apply cycle carries the old base and the others the new one; 3 first orders all exact | the client order ID restarts at the commit's apply cycle | `make test` (top-uc4_apply_settings) |
| use case 4, frames whose filter step (the cycle after the beat that ends the UDP header) falls in the cycle before, of and after the apply cycle of settings commits that turn a filter entry off and on | passes: DROP_FILTER 0 and 2 on lines 0 and 1, as the model gives | every frame filtered with the settings active in its filter step | `make test` (top-uc4_apply_filter) |
| use case 5, tables over H2C0, events over C2H0, captures over C2H1, H2C1 timing out, H2C2 poisoned, H2C3 whole, completions split, reordered and delayed | passes: 348 reads, 1,147 completions, 4 reads dropped to time out, channels halted with causes 2 and 3, the others uncorrupted | every tag retired once, no completion in another channel's buffer | `make test` (top-uc5_dma) |
| use case 5, host reset in mid-traffic from two random initial states | passes | first access after the reset served | `make test` (top-uc5_host_reset, top-uc5_host_reset2) |
| use cases 4 and 5, the loads and commits of uc4_image and uc4_template over H2C0 with completions reordered, split and delayed | both pass: 120 and 46 stated targets met, commits applied 1,199 to 2,248 and 1,227 to 1,820 line cycles after their issue | as over BAR0 | `make test` (top-uc5_image, top-uc5_template) |
| use case 5, captures of truncated headlines and bad FCS verdicts over C2H1 | passes | capture records carry the truncated and FCS bad bits | `make test` (top-uc5_capture) |
| use case 5, UR on a read of H2C1 and CA on one of H2C2, on the traffic of uc1_directed with every DMA path running | passes: halted with causes 4 and 5, each read as draining with tags in flight first and halted only once none of its reads could be live; POISONED 2, CPL_DROPPED 0, TIMEOUTS 0 as the host model counts; one halt message per channel; no byte taken on H2C1, which had no packet open, and 1,024 bytes on H2C2 before the failed read, then its closing beat; every other channel byte-exact; 31 exact and 2 flagged first orders, the model's figures for the same traffic without faults | halted only after the channel's own tags drained, every tag retired once, no completion in another channel's buffer, no byte of a failed read on a port | `make test` (top-uc5_fault_ur) |
| use case 5, a completion with a wrong byte count on H2C1 and one with a wrong lower address on H2C2, the rest of each read still sent | passes: both halted with cause 6 after draining; no byte taken on either port, no packet open and no closing beat; the parts sent after the faults dropped; 31 exact and 2 flagged first orders | as above | `make test` (top-uc5_fault_malformed) |
| use case 5, a poisoned part on H2C1 and a read of H2C2 timing out, both ports holding ready low from the start until 100 cycles after the halt | passes: halted with causes 3 and 2; POISONED 1, TIMEOUTS 1; a beat on each port at the fault, held unchanged through the halt and taken, then the closing beat; 31 exact and 2 flagged first orders | a presented beat held until taken | `make test` (top-uc5_fault_poison) |
| use case 5, late completions: H2C1's missing parts 10 us after the timeout, H2C2's once the tag index was issued again | passes: both halted with cause 2; 2 parts inside the quarantine and 2 after the reissue, all dropped and counted in CPL_DROPPED (4), TIMEOUTS 2; 584 and 5,800 bytes taken, then the closing beat, no late byte on any port; 31 exact and 2 flagged first orders | late completions dropped and counted | `make test` (top-uc5_fault_late) |
| use case 5, CONTROL.ABORT on H2C1 while its reads are held, and a descriptor of length 0 on H2C2 | passes: H2C1 read as draining until the held reads completed, then halted with cause 1, with no packet open and no closing beat; H2C2 halted with cause 7 after 2,480 bytes and its closing beat; no byte of the held reads or of the bad descriptor on either port; 31 exact and 2 flagged first orders | as above | `make test` (top-uc5_fault_abort) |
| use case 5, MSI-X with count thresholds of 1 to 4, a 20-tick time threshold at TICK 100, an entry mask and the function mask | passes: 69 messages (0, 1, 5, 3, 15, 31, 3, 8 and 3 on vectors 0 to 8), each on RQ after the head write-backs of its count threshold of events; 24 of thresholds above 1; 3 by the time threshold, none early or late; the masked vector pending in the PBA and sent on unmask; C2H3 held by the function mask and sent when it cleared, at most one message after the mask rose; 3 messages on vector 8 for 5 error and gap records; PBA clear at the end | every message after the writes it signals, none while masked | `make test` (top-uc5_msix) |
| DMA throughput at the transaction interface, 1 us read latency, 512-byte reads, MPS 256, completions split at 256 bytes, both directions at once | H2C 8.00 GB/s, C2H 7.46 GB/s | 6.80 GB/s each | `make test` (unit_wt_dma_perf) |
| one FIFO port alone at the unit's transaction interface, 1 us read latency: C2H2 24 KB into 1 KB buffers and 16 KB into 800-byte buffers with WB_EN, H2C1 from 800-byte descriptors at QUOTA 16 and 32 | no cycle of ready low under a presented beat on C2H2 (768 beats in 768 cycles, 512 in 512) and no idle cycle on H2C1 (525 beats in 525 cycles, 800 in 800); alone C2H2 7.93 GB/s and H2C1 7.04 GB/s | a beat in every cycle for 16 KB (24 KB at QUOTA 32 or into 1 KB buffers), 6.80 GB/s | `make test` (unit_wt_dma_stream_*, unit_wt_dma_perf_c2h2, unit_wt_dma_perf_h2c1) |
| DMA throughput at the top-level ports, every channel of each direction at once with the traffic of uc1_random, over 20,000 host cycles from 2,000 after the first FIFO port beat | H2C 7.94 GB/s (H2C0 0.68, H2C1 2.51, H2C2 2.43, H2C3 2.32), C2H 7.27 GB/s (C2H0 1.22, C2H1 0.63, C2H2 2.71, C2H3 2.71), RQ busy in every cycle | 6.80 GB/s each, each FIFO port at least 90 % of the mean of its direction | `make test` (top-uc5_throughput) |
| DMA throughput of one FIFO port alone at the top level, over the same window | H2C1 7.04 GB/s; C2H2 7.55 GB/s with RQ busy in 98.6 % of the cycles | 6.80 GB/s | `make test` (top-uc5_throughput_h2c1, top-uc5_throughput_c2h2) |
| DMA throughput while each H2C port in turn holds ready low for 8,000 host cycles | the other two H2C ports carry 6.67 to 7.88 GB/s during the stretches, no channel halts | other channels unaffected | `make test` (top-uc5_ready_low) |
| FIFO ports at unaligned host addresses with odd lengths, on the traffic of uc1_random with completions reordered, split and delayed: H2C1 to H2C3 48 buffers each of 1 to 3,000 bytes at any byte address, C2H2 and C2H3 packets of 1 to 5,000 bytes into buffers at any byte address of up to 2 KB, 30 % of buffers and packets 1 to 64 bytes, ready and valid held low at random | passes: every H2C byte and every C2H buffer written back byte-exact against the host model, every channel running with cause 0 at the end | byte-exact at any length and alignment | `make test` (top-uc5_unaligned) |
| a C2H2 beat with an illegal keep | passes: C2H2 halted with cause 8 (port keep error) after its tags drained, C2H3 and the H2C ports byte-exact and running | stated outcome, no corruption | `make test` (top-uc5_keep_error) |
| FIFO ports idle while their FIFO must hold a beat or have room: H2C ports released after their FIFO filled, across 288 descriptor ends and 174 beats over a 4 KB boundary with descriptors back to back; C2H ports in 59 bursts into an empty FIFO, buffers of 32 to 2,048 bytes at any address | passes: idle cycles H2C1 0, H2C2 0, H2C3 0, C2H2 0, C2H3 0 | none | `make test` (top-uc5_continuity) |
| H2C1 to H2C3 halted by each cause 1 to 7 over three tests, with ready held low over some halts, then CLEAR with RUN low, HEAD moved past the old descriptors, 8 new descriptors and RUN | all three pass: STATUS 0x0 after every CLEAR, the closing beat in the cycle after the held beat, each new stream whole from the first byte of its first descriptor (8,976 to 14,160 bytes a channel), no byte of a failed read, one halt message per channel, every channel running with cause 0 at the end; 31 exact and 2 flagged first orders | next beat after a run the first of a descriptor, no byte of a failed read | `make test` (top-uc5_h2c_restart, top-uc5_h2c_restart_timeout, top-uc5_h2c_restart_descriptor) |
| RUN cleared on C2H2 with no buffer posted while two 512-byte packets and a beat with an illegal keep wait in its port FIFO, then buffers posted and RUN set | both pass: STATUS idle with cause 0 15 host cycles after the write (the test allows 20) and idle 50 cycles later, ready low, nothing written for C2H2 while RUN was low; after RUN both packets written (1,024 bytes) and written back, then halted with cause 8, no byte past the illegal keep | idle in bounded time, then both packets (1,024 bytes) written back and halted with cause 8 | `make test` (top-uc5_c2h_runclear, top-uc5_c2h_runclear_ahead) |
| C2H2 and then C2H3 alone, packets of 4 KB: 96 KB in bursts of 24 KB into 1 KB buffers without WB_EN, and 64 KB in bursts of 16 KB into 800-byte buffers with and without WB_EN, all at any byte address | all three pass with no cycle of ready low under a presented beat on either port (2.04, 1.48 and 1.48 GB/s over the span of the bursts, which includes the gaps between them); with WB_EN 65,536 bytes a port into 136 buffers, 54 of 272 buffers crossing 4 KB | no such cycle | `make test` (top-uc5_c2h_stream, top-uc5_c2h_stream_800_nowb, top-uc5_c2h_stream_800) |
| H2C1, H2C2 and H2C3 in turn, 96 descriptors of 800 bytes each at any byte address, ready raised after every full read-ahead, with QUOTA at 16 and at 32 | both pass: no idle cycle on any port over 15 windows of at least 16 KB and 12 of at least 24 KB (7,200 beats each run), 12,224 to 12,832 bytes held when ready rose | a beat in every cycle for 16 KB, 24 KB with QUOTA at 32 | `make test` (top-uc5_h2c_stream, top-uc5_h2c_stream_quota) |
| use case 6, random traffic across a forward ToD step of 1.5 s, per-second cap | passes: 299 first orders, 256 exact and 43 flagged by collisions | stamps exact to the line cycle | `make test` (top-uc6_stamps) |
| use case 6, stamps across a second boundary and a ToD step | passes: 162 first orders all exact, 181 event records with every stamp exact | stamps exact to the line cycle | `make test` (top-uc6_exact) |
| resets in mid-traffic | line reset 6 beats into an order and host reset: all targets met, 92 first orders all exact | every first order exact | `make test` (top-rst_line_order, top-rst_host_traffic) |
| planted faults, 45 rows (27 of the first draw, whose M02, M07 and M09 left with their lines; 5 of the rows drawn from the DMA engine, since M31 and M34 left with their lines; 4 written by hand at the commit boundary; 6 drawn from the widened DMA channels; M48 and M50 drawn in place of M02 and M07; M49 written by hand to withdraw a held H2C beat on halt), all marked as deliberate test bugs | 42 killed, M16 proved equivalent (`make formal-m16`), M14 and M20 waived (listed below); M38 to M41 are killed by top-uc4_apply, M49 by top-uc5_fault_poison, M42 to M47 by unit_wt_dma, M48 by unit_wt_rx and M50 by unit_wt_ord | all killed or shown equivalent, at most two waived | `make mutants` |
| full-size synthesis, ASAP7 RVT SS, whole design | 2,956,168 cells, 388,908 registers, 977,354 um2, 26 min on 4 threads beside a layout, with a peak of 15.9 GB; clk_host met with 136 ps to spare on ideal clocks; clk_line met with 3 ps to spare in the synthesis layout estimate and -7.0 ps on ideal clocks (total negative slack -9.7 ps, two endpoints), in the order unit's expander from its registered fire vector (`fire_q`) through a chain of some 25 AND gates into `split_q` | 2.56 ns and 4 ns met on every register path | `make synth` |
| synthesis by unit, worst setup slack on ideal clocks / in the synthesis layout estimate, clk_line at 2.56 ns and clk_host at 4 ns for wt_dma | wt_rx +650 / +594 ps with every port input registered and the UDP header position kept in registers; wt_arb 56,545 cells +41 / +17 ps with its window compares looked up from the base registers; wt_rule 1,128,008 cells +757 / +80 ps, its rule group (66,587 cells) +537 / +44 ps and fire module +1,184 / +32 ps; wt_ord 388,476 cells +88 / +6 ps with the two-stage order pick, the registered fire port, every output registered, the expanders' vector select set a cycle ahead and the due tests of log depth; wt_dma 229,605 cells +200 / +246 ps (4 ns) with `link` and `credit` registered, the C2H port FIFO and the 16-deep C2H2 and C2H3 write queues; measured before these changes and not repeated: wt_norm +543 / +251 ps, wt_eq +62 / +64 ps, wt_time +1,550 / +126 ps, wt_disp +26 / +4 ps, wt_csr +347 / +281 ps with clk_host +1,083 / +1,129 ps | met | `make synth TOP=unit` |
| line-clock units at 2.3 ns or 2.0 ns, the same figures, to show their margin (synthesis trades spare time for area, so a unit can show more slack at a shorter period) | wt_rx +147 / +93 ps at 2.0 ns; wt_rule's group +285 / +12 ps and fire module +713 / +183 ps at 2.0 ns; wt_arb +75 / +10 ps (and +0.4 / +11 ps at 2.0 ns); before this release's changes and not repeated: wt_norm +410 / +118 ps, wt_eq -30 / +47 ps, wt_time +1,368 / +49 ps, wt_disp -49 / +5 ps; wt_ord and wt_dma not run | none, margin only | `make synth TOP=unit` with a copy of `syn/wt_unit.sdc` at 2,300 or 2,000 ps |
| order unit's template RAM inputs | 64 fakeregfile_128x64 for the later template words, fed by four registered copies of the inputs (16 macros each), and two word-0 copies of 4 macros; every macro input has at least 766 ps of slack on ideal clocks | 2.56 ns met | `make synth TOP=wt_ord` |
| RAM macros after least-area tiling | whole design 1,766 macros, 546,039 um2 (1,024 fakeram7_256x32, 682 fakeregfile_128x64, 8 fakeregfile_64x64, 52 fakeregfile_32x46) | least area | `make synth` |
| RAM wrappers' macro branch on the macro models | unit_wt_ram_macro (with a one-row two-clock RAM) and uc1_directed pass with the order unit's registered template read; uc1_directed gives the same 31 exact and 2 flagged first orders as on the behavioural RAMs; scan-test-macro passed before the one-row change of the wrappers and has not been run since | runs | `make test` (unit_wt_ram_macro), `make scan-test-macro`, `make top-macro-uc1_directed` |
| elaboration with the chip rules | no latch, loop, undriven or multiply driven net, no out-of-range read | none | `make elab` |
| line and branch coverage of the RTL over the unit, scan-core and top-level tests (every test passing) | 99.4 % of lines (5,894 of 5,931), 98.2 % of branches (1,882 of 1,917); every unit at least 98.2 % and 95.4 % (the order unit); assertion code and 4 excluded constant functions left out | 90 % | `make coverage` |
| formal proofs at small sizes | crossing FIFO order and gray pointers, one-shot rule exclusivity, the dispatcher's event queue keeping every no-context record (any context pick, headlines of a lane at least 9 idle cycles apart), the DMA tag protocol at 4 tags (no tag retired twice, every tag retired once its timeout has run out, no index reissued while held or quarantined, completion data only in a slot its channel holds, each channel drained in issue order; 132 s on one core): unbounded; release timing: 9 cycles; sequence wins on the split arbiter with bad FCS, revert and close: 9 cycles (147 s on one core); all pass, 7 min 9 s one file after another | proved | `make formal` |
| formal properties bound into the unit testbenches under the simulator | tb_wt_csr, tb_wt_rule, tb_wt_dispeq, tb_wt_arb and tb_wt_dma_engine pass | every bound property holds | `make formal-sim` |
| test plan cover points | 99 points: 97 hit by passing top-level tests, 2 listed as not reached with reasons, none missed | every point hit or excluded with a reason | `make top-cover` |
| equivalence of each unit's netlist with its RTL (unit synthesis at the slow corner, RAM macros compared at their pins, every reset input named and held for two clock edges) | equivalent on the present RTL: wt_rx 4 s and its line-1 run 5 s, wt_time 3 s, wt_norm 78 s, wt_csr 75 s (control rule off), wt_rule_group 78 s and wt_rule_fire 6 s (the rule unit is only their wiring), wt_arb 78 s, wt_disp 422 s (3.9 GB), wt_eq 212 s, the whole scan array 946 s (706,452 cells, 1,536 RAM macros compared at their pins, 6.8 GB) with a memory budget of 8 GB (`EQ_RSS_GB=8`); by their parts, each part's netlist against its RTL and the rest of the unit with the parts as boxes: wt_dma 624 s in 12 runs (the engine 438 s, 1.6 GB, the largest) and wt_ord 665 s in 4 runs (the queue 276 s, the stream 238 s and 3.6 GB), all equivalent; the flat netlist of these two units is not proved against their RTL (whole-unit runs gave no answer: wt_dma at its 1,800 s budget on a loaded machine, wt_ord at 3,000 s and 10 GB) | every unit equivalent | `make eqcheck` |
| unit testbenches on their units' netlists, four states from X, ASAP7 RVT cell models and the RAM macro models | pass: tb_wt_rx (two netlists, lines 0 and 1) 2 s, tb_wt_rule 39 s, tb_wt_arb 10 s, tb_wt_ord 38 s (388,476 cells), tb_wt_dma 104 s (229,605 cells); passed before this release's changes and not repeated: tb_wt_norm, tb_wt_dispeq, tb_wt_time, tb_wt_csr | every unit testbench passes | `make gate-sim` |
| flip-flops holding x eight clock cycles after the first reset release, in the same gate-level runs | none in wt_rx, wt_arb, wt_rule and wt_ord; earlier runs: none in wt_norm, wt_disp, wt_eq and wt_time; wt_csr 10,217 bits in 13 registers, all FIFO, queue, ring or RAM model entries, RAM read registers, or data fields of output and stage registers whose valid is low; wt_dma 35,890 bits in 57 registers, all queue, FIFO or ring entries (C2H write queues, ring stores, port FIFO windows, the H2C output skid) or data fields under a low valid (H2C stage data, the drain's output data, the narrowing buffer), none a control register | no control register | `make gate-sim` |
| unit testbenches on the routed netlists of their layouts, with the tap, fill and decap cells, four states from X | pass: tb_wt_time 3 s, tb_wt_rx 1 s (line-0 and line-1 layouts), tb_wt_arb 10 s, tb_wt_csr 16 s (layout at the testbench's 3 count and 3 event sources), tb_wt_dma 138 s; no flip-flop at x in wt_time, wt_rx and wt_arb, in wt_csr and wt_dma the same bits as on their synthesized netlists (10,217 and 35,890); the other units not run | every unit testbench passes | `make gate-routed` |
| uc1_directed, uc5_dma and uc5_unaligned replayed into wt_top from X, only the resets applied, outputs checked before every rising edge after reset release | all pass: 35,120, 85,968 and 96,162 edges checked, no output different from the two-state run, no control output unknown; the data fields of `cc` are unknown while `cc.valid` is low at 13,364, 57 and 57 edges | no x at an output after reset | `make xstart` |
| the port record of uc1_directed replayed into the full-size netlist of `make synth` from X, four states, ASAP7 RVT cell models and the RAM macro models | passes: 35,120 edges checked after reset release, no output different from the RTL run, the data fields of `cc` unknown while `cc.valid` is low at 13,364 edges; 22 min 17 s with a peak of 4.6 GB | no x at an output after reset | `make gate-xstart TEST=uc1_directed` |
| Murphi model of the DMA tags | 7,458,992 states, no error, liveness holds | no error | `make model` |
| Murphi model of the completion pipeline | 4,428,141 states, no error | no error | `make model` |

### Layout

Each unit is synthesized with the constraints of `syn/wt_pnr.sdc`, or for wt_ord and wt_dma
joined from the netlists of their proved parts, and placed and routed on ASAP7 by the stock
OpenROAD flow with `syn/config.mk`, through detailed route, extraction and the GDS
merge (`make pnr TOP=unit`, in `build/pnr/unit`). The line clock is 2,560 ps and the host clock
4,000 ps. A line port leaves 30 % of the period to the neighbour on an input and 70 % on an output,
a host port 40 % on either side, and every minimum delay is 0. The port delays are given on
virtual clocks that follow the clock tree. Timing is read on the extracted layout at the slow
corner (WC: SS, 0.63 V, 100 C) and the fast corner (BC: FF, 0.77 V, 25 C). `make pnr-report`
reads the flow's reports into the table below, with a row for every unit of the layout list. It
fails on a report, section or line it cannot read, and returns 2 when a unit misses setup or hold
at a corner, keeps a DRC or antenna violation, leaves a supply pin off the power grid or has no
finished layout.

The scan array is laid out as its repeated slice, `wt_scan_slice` (one table copy and the two
engines that read it), at full size as copy 0, its feed, `wt_scan_feed` (window write alignment,
table write registers and status), and its result buffers (`wt_scan_result`). The window write
path runs through the feed's logic into the slices' registers, so the constraints give it one
line period split 30/20/50 between the dispatcher, the feed and the slice (the feed's `spread`
outputs keep half a period after them and the slice's `spread` inputs half a period before). The rule unit is laid out as its rule group, `wt_rule_group` (16 rules with
both lanes' keyword lookups, one circuit for all 16 groups), and its fire module,
`wt_rule_fire`.

The M4 spacing faults that the register unit, the DMA unit and the scan slice kept beside their
macros came from `fakeregfile_128x64`. Its LEF leaves the first 100 nm of M4 at each pin edge
unobstructed, and its M4 supply stripes start 24 nm behind its 24 nm pins, where M4's wide-metal
spacing is 72 nm. The router dropped vias from M5 onto those pins, and the via's M4 enclosure and
area patch reached past the pin toward the stripe. In the scan slice 3,206 of 3,210 faults lay at
its 32 `fakeregfile_128x64` and none at its 64 `fakeram7_256x32`, whose obstruction covers the
pins. The macro pins lie on the M4 tracks, so placement off the grid was ruled out.
`syn/pnr_macros.tcl` blocks V4 over every macro pin after the power grid is built, so each pin is
entered by a straight M4 wire, and removes the blockages before the final DEF. Every unit with
macros now routes with no violation, and the power grid check of `syn/pnr_corners.tcl` finds no
unconnected supply pin.

Table of `make pnr-report`:

| unit | WC setup WNS / TNS (ps) | WC hold WNS / TNS (ps) | BC setup WNS / TNS (ps) | BC hold WNS / TNS (ps) | core (um2) | utilization | cells | macros | DRC | antenna | power grid | targets |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| wt_time | +257.7 / 0.0 | +39.7 / 0.0 | +488.6 / 0.0 | +12.1 / 0.0 | 1,242 | 56.9 % | 1,459 | 2 | 0 | 0 | connected | met |
| wt_rx | +548.5 / 0.0 | +39.7 / 0.0 | +688.4 / 0.0 | +10.7 / 0.0 | 1,376 | 62.6 % | 6,503 | 0 | 0 | 0 | connected | met |
| wt_arb | +369.5 / 0.0 | +38.9 / 0.0 | +617.9 / 0.0 | +16.4 / 0.0 | 16,552 | 57.5 % | 71,790 | 0 | 0 | 0 | connected | met |
| wt_norm | +360.4 / 0.0 | +30.9 / 0.0 | +618.9 / 0.0 | +18.1 / 0.0 | 23,313 | 53.9 % | 82,097 | 0 | 0 | 0 | connected | met |
| wt_csr | +155.5 / 0.0 | +62.6 / 0.0 | +546.0 / 0.0 | +14.1 / 0.0 | 40,853 | 49.8 % | 113,664 | 20 | 0 | 0 | connected | met |
| wt_eq | +165.9 / 0.0 | +30.3 / 0.0 | +541.5 / 0.0 | +23.9 / 0.0 | 31,698 | 57.8 % | 146,495 | 0 | 0 | 0 | connected | met |
| wt_dma | +1045.4 / 0.0 | +49.6 / 0.0 | +1539.1 / 0.0 | +19.6 / 0.0 | 163,500 | 43.9 % | 301,406 | 160 | 0 | 0 | connected | met |
| wt_disp | +15.1 / 0.0 | +46.8 / 0.0 | +481.8 / 0.0 | +21.7 / 0.0 | 50,293 | 60.3 % | 235,844 | 0 | 0 | 0 | connected | met |
| wt_ord | +37.5 / 0.0 | +49.2 / 0.0 | +497.3 / 0.0 | -53.9 / -20222.3 | 204,091 | 44.3 % | 499,174 | 72 | 0 | 0 | connected | missed |
| wt_scan_slice | +36.8 / 0.0 | +40.7 / 0.0 | +390.7 / 0.0 | +20.6 / 0.0 | 116,509 | 32.1 % | 53,472 | 96 | 0 | 0 | connected | met |
| wt_scan_result | +26.8 / 0.0 | +36.6 / 0.0 | +491.5 / 0.0 | +12.7 / 0.0 | 113,051 | 58.0 % | 490,025 | 0 | 0 | 0 | connected | met |
| wt_scan_feed | +125.7 / 0.0 | +18.1 / 0.0 | +311.4 / 0.0 | +10.1 / 0.0 | 4,714 | 16.0 % | 8,298 | 0 | 0 | 0 | connected | met |
| wt_rule_group | +401.8 / 0.0 | +37.9 / 0.0 | +631.0 / 0.0 | +9.4 / 0.0 | 18,481 | 54.9 % | 77,444 | 0 | 0 | 0 | connected | met |
| wt_rule_fire | +328.5 / 0.0 | +27.8 / 0.0 | +586.3 / 0.0 | +16.1 / 0.0 | 5,299 | 56.0 % | 26,944 | 0 | 0 | 0 | connected | met |

| unit | WC setup slack (ps) | worst path from | to |
|---|---|---|---|
| wt_time | +257.7 | g_port[0].bypass$_DFF_PN0_ | hist_tod[11] (output port clocked by clk_line_ports) |
| wt_rx | +548.5 | count[4]$_DFF_PN0_ | count[4] (output port clocked by clk_line_ports) |
| wt_arb | +369.5 | trunc_event[1][324]$_DFF_PN0_ | lane_beat[104] (output port clocked by clk_line_ports) |
| wt_norm | +360.4 | sym[171]$_DFF_PN0_ | sym[171] (output port clocked by clk_line_ports) |
| wt_csr | +155.5 | u_line.settings[271]$_DFFE_PN0P_ | settings[271] (output port clocked by clk_line_ports) |
| wt_eq | +165.9 | release_beat[1051]$_DFF_PN0_ | release_beat[1051] (output port clocked by clk_line_ports) |
| wt_dma | +1045.4 | reg_req[87] (input port clocked by clk_host_ports) | u_msix.masked[4]$_DFFE_PN1P_ |
| wt_disp | +15.1 | g_lane[1].u_lane.u_plan.win_write[355]$_DFF_PN0_ | win_write[847] (output port clocked by clk_line_ports) |
| wt_ord | +37.5 | event_out[40]$_DFF_PN0_ | event_out[40] (output port clocked by clk_line_ports) |
| wt_scan_slice | +36.8 | u_copy.g_list_image[0].g_list_engine[1].u_ram.g_macro.g_read_row.read_row[1]$_DFFE_PN0P_ | result_outs[39] (output port clocked by clk_line_ports) |
| wt_scan_result | +26.8 | res_data[2182]$_DFFE_PN0P_ | res_data[2182] (output port clocked by clk_line_ports) |
| wt_scan_feed | +125.7 | win_write[646] (input port clocked by clk_line_ports) | spread[2051] (output port clocked by clk_line_ports) |
| wt_rule_group | +401.8 | oneshot[18]$_DFF_PN0_ | oneshot[18] (output port clocked by clk_line_ports) |
| wt_rule_fire | +328.5 | twr_q[64]$_DFF_PN0_ | write_valid[15] (output port clocked by clk_line_ports) |

Cells count every logic cell after repair, without fill and tap cells, and utilization is their
area with the macros over the core area. The wt_dma row is its present form, with the 16-deep C2H2 and
C2H3 write queues and the C2H halt behind queued writes. wt_rule_fire has 5,175 ports, so it is laid out at
a utilization setting of 30 % with pins on M4 to M7, and `syn/pnr_hold.tcl` repairs its hold again after the
clock tree with a larger buffer share, because its inputs go straight to 4,466 registers.

Run times and peak memory of the finished layouts, on 3 cores of a shared machine: wt_time and
wt_rx 2 minutes (0.4 GB), wt_rule_fire 2 minutes (0.5 GB), wt_scan_feed 2 minutes (0.4 GB),
wt_csr 9 minutes (1.7 GB), wt_rule_group 10 minutes (2.2 GB), wt_scan_slice 8 minutes (1.9 GB).
wt_arb (8 minutes, 1.2 GB), wt_norm, wt_eq, wt_dma (26 minutes, 4.7 GB) and wt_disp (53 minutes)
were laid out on 2 cores beside other jobs. wt_scan_result took 1 hour 2 minutes on 4 cores with a peak of 7.9 GB, and wt_ord 54 minutes on
3 cores with a peak of 8.1 GB, each beside a full-size synthesis. The feed has 4,830 port bits, so its die is sized by its pins with a utilization setting of 12 %, with
pins on M4 to M7.

The routed netlists are proved equal to their RTL by `make eqcheck-routed TOP=unit`: wt_time 5 s,
wt_rx 4 s and its line-1 layout 5 s, wt_arb 110 s, wt_norm 84 s, wt_eq 531 s, wt_csr 108 s (control rule off, two clocks),
wt_disp 1,202 s (3.4 GB), wt_scan_slice 28 s, wt_scan_result 590 s, wt_scan_feed 20 s, wt_rule_group 62 s and
wt_rule_fire 7 s pass. The units checked by their parts are proved register by register against
the flat netlist of their layout's own synthesis: the routed wt_dma passes in 37 s and the routed
wt_ord in 69 s. No check links that flat netlist to the RTL, so these two layouts now read the
join of the netlists that `make eqcheck` proves (Tool settings, The layout of a unit checked by
its parts), and neither has been laid out again since. The routed tb_wt_dma run (`make gate-routed TOP=wt_dma`) passes in 138 s with the
same 35,890 bits at x as on the synthesized netlist.

## Known issues

Each line gives the issue and its reason. The release section names those that hold the release.

- Across a host reset the top-level harness accepts the loss of event records from the last 1,000
  line periods before it when events go over C2H0 (300 otherwise), because records that C2H0 has
  taken but not written are lost uncounted, as the specification states.
- Window 0 is dropped with a NO_CONTEXT event after waiting 8 cycles for a context. Within the
  context budget this cannot happen.
- Timing at the slow corner is not closed on ideal clocks for the line clock. Full-size synthesis
  (`make synth`) meets clk_host (+136 ps) and meets clk_line in the layout estimate
  (+3 ps), but misses clk_line by 7.0 ps on ideal clocks, on two endpoints of the order unit's
  expander (`split_q[534]` and `split_q[533]`). Their path runs from the registered fire vector
  (`fire_q`) through a chain of some 25 AND gates, which the whole-design run builds where a
  tree would serve, and `make synth TOP=wt_ord` meets it (+88 ps). Writing that search as an
  explicit tree of log depth is the fix, and has not been done. The earlier worst
  paths were removed by structure: the receivers' port registers (-180 ps), the registered `link`
  and `credit` sidebands (-187 ps), the arbiter's window lookups (-134.6 ps), the order unit's vector
  select and due tests (-85.5 ps) and the receiver's UDP header position and split checksum add
  (-313 ps). Every unit meets alone in `make synth TOP=unit`. A form of the arbiter's window with
  every lookup decoded from registers gained 30 ps on its own loop alone, but the full-size run
  with it missed clk_line by 48.2 ps in the arbiter's event queue, so it was not kept.
- The whole scan array needs a memory budget of 8 GB in `make eqcheck TOP=wt_scan EQ_RSS_GB=8`,
  where it passes in 946 s. At the default budget of 6 GB it gives no answer (192 s, 5.7 GB), so a
  plain `make eqcheck` fails on it.
- wt_ord and wt_dma are proved equivalent by their parts (`make eqcheck TOP=wt_ord`, `TOP=wt_dma`):
  each part's netlist against its RTL, and the unit's RTL against its netlist with the parts kept
  as boxes, whose stand-ins are written from the parts' ports. The flat netlists of `make synth`
  are not proved against their RTL, and the whole-unit checks gave no answer within their budgets
  (wt_ord 3,000 s with 10 GB). The layout reads the join of the proved part netlists instead, and
  `make eqcheck-routed` proves the routed netlist equal to that join register by register, which
  closes the chain from the RTL. No layout of a joined netlist has been run yet. That every part takes the unit's own
  clock and reset, and that the boxes close no loop, was read in the RTL and is checked by no
  tool. `tools/README.rst` says what a pass proves. wt_rule is now
  checked as its rule group (one synthesis and one check stand for all 16 groups, which are the
  same circuit) and its fire module, both equivalent; `wt_rule.sv` only wires them, and the
  whole-unit check has not been run again.
- The equivalence check of wt_csr runs with the control rule off, because the unit has two clocks,
  so glitches on clocks and clears and the crossings between them are not checked by it. Units
  whose RTL holds x (reads that can pass an array's end, constant x, and the read data of the RAM
  wrappers' macro branch) are proved with an x of the RTL free to take any value.
- tb_wt_dma_chan cannot drive a netlist, because it replaces the DMA engine inside wt_dma with a
  behavioural model. The wt_dma netlist runs tb_wt_dma only. The scan array's testbench is a C++
  harness around a two-state model and has no gate-level run.
- The full-size wt_top netlist has not run a top-level test in its harness. The build of the
  harness around it (`make gate-top`) did not finish on this machine. One build was ended by the
  kernel at 9.3 GB and one was stopped at 12.2 GB, and scaled from the wt_dma netlist it would need
  some 24 GB. The port record of uc1_directed replayed into the netlist of `make synth` from X
  (`make gate-xstart`) passes: 35,120 edges checked after reset release, no output different from
  the RTL run, in 22 min 17 s with a peak of 4.6 GB (the replay 688 s).
- The replay of `make xstart` compares ports at rising edges only. Flip-flops are checked for x at
  the gate level only, per unit, at one moment eight clock cycles after the first reset release, and
  not on wt_scan or on the whole design. The data fields of `cc` are not reset and stay unknown
  until the first completion.
- The routed netlist of every finished layout is proved equal to the RTL that its layout's
  synthesis read (`make eqcheck-routed`), and those of wt_dma and wt_ord register by register
  against the flat netlist of that synthesis, which no check links to the RTL. Each unit's
  last layout is the one in the table, and the layouts were not repeated for this check. Only the routed netlists of wt_time, wt_rx
  (both lines), wt_arb, wt_csr (at the testbench's parameters) and wt_dma have run their unit
  testbenches (`make gate-routed`).
- The CI run takes longer than the ten minutes that lint, test and elab aim at. It ran for 47
  minutes on a loaded machine of eight cores, and the step times were not measured apart. The
  coverage step runs every test once with coverage on, and the planted-fault step builds the
  unit testbenches and the top-level harness again for each of its 45 rows. Sharing the builds
  between rows, or running the planted faults outside `make ci`, would shorten it.
- The H2C stream cases require a beat in every cycle only for the 16 KB (24 KB with QUOTA at 32)
  that follow a full read-ahead, the figure the specification gives. A longer stream is measured
  only as throughput (uc5_throughput_h2c1).
- The use-case-4 cases other than uc4_apply, uc4_apply_settings and uc4_apply_filter keep gaps
  without headers around their commits. The three apply cases aim their headers with fixed delays
  from a commit's due cycle to its apply cycle over BAR0 (21 line cycles, 51 for a settings
  commit). If that delay changes, the cases fail their own expectations rather than pass without
  reaching the apply cycle.
- The DMA tag proof shows the safety half of "every tag retired exactly once": no tag retires twice
  and every tag retires once its timeout has run out and no completion of it is in the pipeline.
  That a timeout is not deferred forever by completions is not proved.
- The release-timing and sequence-win proofs are bounded (9 cycles each). Two attempts at an
  unbounded proof of each stayed undecided (`abc pdr`, and k-induction: with per-entry lemmas over
  the equalizer's two 64-entry queues, and without lemmas for the arbiter). `dv/formal/README.rst`
  gives the depths and run times.
- The DMA tag proof traces a slot write to the completion head that matched a live tag, so a late
  completion of an index whose generation has come round again counts as the new read's data.
  That is the residual limit of the tag scheme, and the proof does not cover it.
- Two cover points of the test plan are reached by no top-level test and are excluded from the
  check with their reasons in `doc/test_plan.rst`: LATE_HIT and NO_CONTEXT, which the latency budget
  rules out.
- The top-level MSI-X checks cannot see the DUT's event counts. A message must follow at least its
  count threshold of events per message so far, but a message that covers more events than the
  threshold is accepted. Vector 8 is checked only to be sent at least once and no more often than
  the error and gap records read, because the harness sees a record only when C2H0 writes it, after
  the event FIFO has counted it.
- Layout (`make pnr TOP=unit`). wt_time, wt_rx, wt_arb, wt_norm, wt_disp, wt_eq, wt_csr, wt_dma,
  wt_scan_slice, wt_scan_result, wt_scan_feed, wt_rule_group and wt_rule_fire meet setup and hold
  at both corners with no DRC or antenna violation and every supply pin on the grid.
  - wt_ord misses hold at the fast corner (BC) by 53.9 ps, on 789 paths from its output
    registers to its output ports (total -20,222 ps), and meets setup at both corners and hold at
    WC with no DRC or antenna violation. Its clock tree reaches the registers in some 320 ps at
    BC and 600 ps at WC, and the port clock takes one latency for both corners (571 ps in the BC
    check), so an output launched from an early leaf must be padded by some 250 ps. Hold repair
    found the rows around those ends packed and undid its padding to keep setup. Two layouts were
    finished: at placement density 0.60 (-62.6 ps, total -30,751 ps) and at 0.50 (-53.9 ps). A
    timing mode per corner, which gives the port clock the fast tree's latency at BC, or laying out
    the order unit by its parts so that each tree is shallower, are the next steps. The routed
    netlist is proved equal to the netlist of its synthesis (`make eqcheck-routed`, 69 s).
  - The rule unit is laid out as its group and its fire module, and the scan array as its slice,
    its feed and its result buffers. The joined units have not been laid out.
  - The whole design has not been laid out to the end. `make pnr TOP=wt_top` ran from the
    netlist of `make synth` (2,955,843 instances on a die of 1,577 um square at 40 % utilization,
    placed without the timing and routability loops) with nothing else running on this machine
    of 8 cores and 23 GB. The floorplan took 3 min 37 s with a peak of 21.9 GB, most of it in the
    setup repair of the unbuffered netlist, macro placement 5 min 8 s (11.2 GB), and tap cells and
    the power grid 1 min 37 s (6.5 GB). Each stage's database takes some 2 GB of disk, and the run
    stopped once when the disk filled and was continued from the power grid. Global placement
    reached an overflow of 0.14 after 180 iterations at 16.4 GB, and the run was stopped there
    after 38 minutes of flow time, short of the two hours, to end the release's runs. The clock
    tree, hold repair and routing of 389,000 registers were not reached, so it is not known
    whether they fit. An earlier run beside the CI run was ended by the kernel out of memory in
    the floorplan at 19.1 GB.
  - The rows of the table were each written by `make pnr-report` from the unit's last layout in
    this release. The build folders of the earlier layouts are not kept, so one call does not
    give them all.
  - The port delays follow the clock tree through a setting of the router (see `tools/README.rst`).
    Under another OpenROAD the virtual clocks keep no latency, and hold repair pads every input
    against the full tree latency. The port clock has one latency for both corners, so at the fast
    corner an output register on an early leaf of a deep tree is checked against the slow corner's
    latency.
- The rule groups take stage one's registers as a broadcast: the bank-select bit of each lane
  reaches every stored rule bit of the 16 groups, about 31,000 loads. A group laid out alone sees
  the 30/70 port budget, so the joined unit has not been laid out. The whole-unit synthesis meets
  (+757 ps on ideal clocks, +80 ps in the estimate); if a joined layout misses, a copy of those
  registers per group is the fix.
- Some branches stay uncovered in the order unit, the DMA channels, requester and MSI-X unit, the
  event FIFO, the capture, the release unit, the rule unit, the scan array's result buffers and
  the dispatcher's plan. `dv/coverage/README.rst` lists them by file and line.
- Planted faults that survive their test (`MUTANT_KNOWN` and `MUTANT_EQUIVALENT` of the Makefile):
  - M14 (dispatcher, delayed buffer free) is waived. It only changes which free result buffer a
    window gets in the first cycles after a reset, and any free buffer is correct. The unit test
    accepts every legal choice and still passes with full-rate loads from the first cycle the lanes
    allow after a reset. The equivalence tool finds it not equivalent, because the buffer number of a
    context load differs 10 cycles after reset.
  - M20 (scan array, window write range) is waived. It widens the range only to entries eight or
    more places past a write's first offset, whose symbol index lies outside the write's eight
    symbols. Both simulators read that element as an invalid symbol, so no stimulus can show it.
    Synthesis may give that read any value, so it is not shown equivalent.
  - M16 (dispatcher event queue, two records in a cycle with one free place) survives its test and
    is proved equivalent. `make formal-m16` proves, on the unit and on a copy with the row applied,
    that every no-context record is queued and at most four are held, for any context pick and
    headlines of a lane at least 9 idle cycles apart, as the frame layout gives. With 8 idle cycles
    the branch it changes is reachable.

## Release

Release 1.0 is held. The ID register keeps its version, and the block is not released while any
of these targets of the requirements is missed:

- Timing at the slow corner on ideal clocks: `make synth` misses clk_line by 7.0 ps in the order
  unit's expander, the best figure after three structural changes in this release. clk_host, the line clock in the layout estimate and every unit alone meet.
- Layout (`make pnr TOP=unit`): wt_ord misses hold at the fast corner by 53.9 ps on its output
  ports, the better of two finished layouts. Every other unit and part meets setup and hold at
  both corners with no DRC or antenna violation.
- Equivalence: wt_ord and wt_dma are proved by their parts, and their flat netlists have not
  been proved against their RTL. Their layouts now read the joined part netlists, and no layout of
  those has been run to close the chain to the routed netlist. Every other unit's netlist is proved equivalent on the present
  RTL.

The use-case tests pass at the top level with exact or flagged first orders and the throughput
figures above, and `top-rst_values` reads every register's reset value against `sw/wt_regs.h`.
Two limits do not hold the release: the whole design has not been laid out to the end on this
machine (see Known issues), and the undecided unbounded proofs are stated with their bounded
depths.
