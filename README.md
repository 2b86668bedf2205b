# Walleye-T2T

Walleye-T2T is a dual-line 25 Gb/s news-headline trigger for a trading ASIC in ASAP7. It parses two
Ethernet/IPv4/UDP feed lines, keeps the first copy of each message, scans every headline with an
Aho-Corasick automaton held in on-chip SRAM, evaluates 256 trigger rules and sends pre-armed orders
on a 64-bit AXI4-Stream. A first order is due exactly N = 80 line cycles after the beat that carries
its keyword's last byte, and one that leaves later is flagged with its delay. A PCIe transaction
interface carries the BAR0 registers and a DMA engine with four host-to-card and four card-to-host
descriptor-ring channels, which load the tables and write the event log and the headline capture to
host memory. The line path runs at 390.625 MHz (`clk_line`) and the host side at 250 MHz
(`clk_host`).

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

The specification is `doc/interface.rst`, the design review `doc/design_review.rst`, the test plan
with its results `doc/test_plan.rst`, and the register header for software `sw/wt_regs.h`.

## Features

- Two 64-bit AXI4-Stream receive ports (Ethernet II with one optional 802.1Q tag, IPv4, UDP) with a
  16-entry multicast filter, cut-through, and the FCS verdict carried to the frame end.
- A/B arbitration per feed on a 64-entry sequence window with gap reports, and per-feed symbol maps.
- Aho-Corasick scan in 16-symbol windows over 32 engines and 16 table copies, with shadow images.
- 256 rules of up to four required and two excluded keywords with a category mask, fired on match or
  at headline end, one-shot or re-arming.
- 256 double-buffered 128-byte order templates, per-story and per-second caps, and a kill pin and
  register. A cut further order is replayed once, and a story-age bound drops a waiting order.
- BAR0 registers with shadow and commit, table loads over BAR0 or H2C0, event records over C2H0 or
  BAR0, and a capture of every winning headline over C2H1.
- DMA engine with 512-byte reads on 32 tags, a 16 KB reorder buffer, timeout and error handling,
  abort, and MSI-X with coalescing. Five 256-bit AXI4-Stream FIFO ports take buffers at any address.
- Registered ports, and no combinational path from an input port to an output port.

## Repository layout

| folder | content |
|---|---|
| `rtl/` | SystemVerilog RTL, `rtl/wt_top.f` lists the shipped build |
| `dv/` | testbenches, reference model and harness, test inputs, planted faults, coverage, formal, gate-level and equivalence files |
| `model/` | Murphi models of the DMA tag protocol |
| `doc/` | specification, design review, test plan |
| `syn/` | constraints, layout settings and hooks, layout report script |
| `sw/` | register header |
| `tools/` | settings and scripts of the installed tools of the flow |

## Running

The test command is `make ci`. `.ci/run` installs the packages that the tests need beyond the flow's
tools (the zlib headers and Scapy) and calls it. The test inputs are Scapy-built pcap files with
zlib's CRC-32 as FCS, committed with their generator.

| target | what it does |
|---|---|
| `make ci` | lint, elab, coverage, top-cover, formal, formal-sim and mutants side by side, with the wall time of each step |
| `make lint`, `make elab` | Verilator and slang lint, and elaboration with the chip rules and the port-to-port path check |
| `make test`, `make coverage` | unit, scan-core and top-level tests, and the same with line and branch coverage |
| `make top-cover` | cover points of the test plan against the top-level test logs |
| `make formal`, `make formal-sim` | formal proofs at small sizes, and the properties bound into unit testbenches |
| `make mutants` | planted faults of `dv/mutants/mutants.tsv` against their tests |
| `make synth [TOP=unit]`, `make eqcheck [TOP=unit]` | synthesis at the ASAP7 slow corner, and netlists proved equal to the RTL (outside CI) |
| `make gate-sim`, `make xstart`, `make gate-xstart` | unit testbenches on netlists, and top-level port records replayed from X (outside CI) |
| `make pnr TOP=unit`, `make pnr-report` | layout of one unit (wt_ord and wt_dma from the netlist joined from their proved parts), and the table of every unit's layout (outside CI) |
| `make eqcheck-routed TOP=unit`, `make gate-routed` | equivalence and unit testbenches on the routed netlists (outside CI) |
| `make model` | Murphi models of the DMA tag protocol (outside CI) |

## Results

Each figure was measured by the make target named beside it, against the requirements' target. The
test plan's Results section gives every test, unit and run in detail.

| figure | target | measured | make target |
|---|---|---|---|
| use case 1, first orders at N | every first order leaves exactly N = 80 line cycles after the beat carrying its keyword's last byte | missed: 3,222 first orders over the ten uc1 tests, 2,377 exact, 845 late (685 by a collision with another first order or a replay on the one order stream, 160 by a low `ord_tready`) | `make test` (top-uc1_*) |
| use case 2, survive the lines | no headline dropped or late | met in uc2_lines, both lines at line rate with copies, gaps and FCS errors, no sequence fired twice | `make test` (top-uc2_lines) |
| use case 3, kill | last order beat within a fixed number of cycles of the kill (kill cycle + 4) | 4 cycles after the kill cycle | `make test` (top-uc3_rules) |
| use case 4, reconfigure | every story under one image, no order mixing two template versions | met in the seven uc4 tests and the two over H2C0 | `make test` (top-uc4_*, top-uc5_image, top-uc5_template) |
| use case 5, host path faults | a timed-out channel is aborted without corrupting any other channel | met in every fault, restart and keep-error test | `make test` (top-uc5_fault_*, top-uc5_h2c_restart*) |
| DMA throughput, 1 us read latency | 85 % of 8 GB/s (6.80 GB/s) each direction | H2C 7.94 GB/s, C2H 7.27 GB/s, every channel at once | `make test` (top-uc5_throughput) |
| use case 6, timestamps | stamps exact to the line cycle | met, every stamp exact | `make test` (top-uc6_exact, top-uc6_stamps) |
| line and branch coverage | 90 % | 99.4 % of lines, 98.2 % of branches | `make coverage` |
| planted faults | every fault killed or proved equivalent, at most two waived with a reason | met: of 45 rows 42 killed, M16 proved equivalent, M14 and M20 waived | `make mutants`, `make formal-m16` |
| formal proofs | proved at small sizes, a bounded proof with its depth | all pass, two of them bounded at 9 cycles | `make formal` |
| test plan cover points | every point hit or excluded with a reason | 99 points, 97 hit, 2 excluded | `make top-cover` |
| full-size synthesis, clk_line | 2,560 ps met at the slow corner | met: +100.5 ps on ideal clocks (`u_ord.u_queue.u_intake.held_vec[561]` to `u_ord.u_stream.records[32]`), +6.3 ps in the layout estimate (dispatcher lane, `grant` to `u_plan.win_write[181]`) | `make synth` |
| full-size synthesis, clk_host | 4,000 ps met at the slow corner | met: +147.0 ps on ideal clocks (`u_dma.u_engine.u_cpl.s2_valid_q` to `u_dma.u_engine.u_tags.free_any_q`), +9.5 ps in the layout estimate (C2H fill module, `in_rptr` to `push_a`) | `make synth` |
| layout of every unit and part | setup and hold met at WC and BC, no DRC or antenna violation | met by all 14 rows of the layout table, each laid out on the present RTL of its unit | `make pnr TOP=unit`, `make pnr-report` |
| equivalence, netlist against RTL | every unit equivalent | met: a plain `make eqcheck` passes every unit on the present RTL in 23 min 18 s on 3 checker threads, wt_ord, wt_dma and wt_rule by their parts | `make eqcheck` |
| equivalence, routed netlist against RTL | every unit equivalent | met by every layout of the table, wt_ord and wt_dma through the netlist joined from their proved parts | `make eqcheck-routed TOP=unit` |
| gate-level unit tests | every unit testbench passes on its netlist | met on the present RTL, no control register at x | `make gate-sim` |
| full-size netlist, one top-level test from X | passes one top-level test and leaves reset with every control output known | uc1_directed's port record replayed into the netlist of `make synth` of the present RTL: 35,120 edges checked after reset release, no output different from the RTL run, no control output unknown; the harness itself is not built around the netlist (known issues) | `make gate-xstart` |
| CI run time | about half an hour | met: `.ci/run` on a clean clone with an empty HOME passes in 17 min 20 s on an idle machine of eight cores, the steps side by side: lint 45 s, elab 13 s, coverage with the cover points 793 s, formal 263 s, formal-sim 7 s, mutants 1,039 s | `make ci` |

## Layout

Each unit is synthesized under `syn/wt_pnr.sdc` and laid out by the stock OpenROAD flow with
`syn/config.mk` and its hooks, and timing is read on the extracted layout at the slow corner (WC:
SS, 0.63 V, 100 C) and the fast corner (BC: FF, 0.77 V, 25 C). wt_ord and wt_dma are laid out from
the netlist joined from their proved parts, so that `make eqcheck-routed` can carry the proof by
parts to the routed netlist. The scan array is laid out as its slice, feed and result buffers and
the rule unit as its group and fire module. Every row was laid out under these constraints on the
present RTL of its unit, and `make eqcheck-routed` proves every routed netlist equal to its unit's
RTL. wt_arb, wt_norm, wt_csr, wt_eq, wt_dma and wt_disp were laid out on the RTL of release 1.0.
The other eight rows were laid out before the package's ID value changed, which only the register
unit reads. The test plan's Results section gives the port budgets and run details. Table of `make pnr-report`:

| unit | WC setup WNS / TNS (ps) | WC hold WNS / TNS (ps) | BC setup WNS / TNS (ps) | BC hold WNS / TNS (ps) | core (um2) | utilization | cells | macros | DRC | antenna | power grid | targets |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| wt_time | +257.7 / 0.0 | +39.7 / 0.0 | +488.6 / 0.0 | +12.1 / 0.0 | 1,242 | 56.9 % | 1,459 | 2 | 0 | 0 | connected | met |
| wt_rx | +548.5 / 0.0 | +39.7 / 0.0 | +688.4 / 0.0 | +10.7 / 0.0 | 1,376 | 62.6 % | 6,503 | 0 | 0 | 0 | connected | met |
| wt_arb | +364.4 / 0.0 | +36.0 / 0.0 | +619.1 / 0.0 | +12.7 / 0.0 | 16,552 | 57.4 % | 71,291 | 0 | 0 | 0 | connected | met |
| wt_norm | +360.4 / 0.0 | +30.9 / 0.0 | +618.9 / 0.0 | +18.1 / 0.0 | 23,313 | 53.9 % | 82,097 | 0 | 0 | 0 | connected | met |
| wt_csr | +258.8 / 0.0 | +46.6 / 0.0 | +578.6 / 0.0 | +11.9 / 0.0 | 40,853 | 47.9 % | 110,634 | 20 | 0 | 0 | connected | met |
| wt_eq | +165.9 / 0.0 | +30.3 / 0.0 | +541.5 / 0.0 | +23.9 / 0.0 | 31,698 | 57.8 % | 146,495 | 0 | 0 | 0 | connected | met |
| wt_dma | +982.1 / 0.0 | +47.0 / 0.0 | +1508.7 / 0.0 | +18.1 / 0.0 | 164,309 | 43.8 % | 306,332 | 160 | 0 | 0 | connected | met |
| wt_disp | +129.5 / 0.0 | +51.4 / 0.0 | +521.0 / 0.0 | +22.3 / 0.0 | 50,160 | 60.3 % | 229,452 | 0 | 0 | 0 | connected | met |
| wt_ord | +24.2 / 0.0 | +34.7 / 0.0 | +493.4 / 0.0 | +13.3 / 0.0 | 213,516 | 43.8 % | 516,100 | 72 | 0 | 0 | connected | met |
| wt_scan_slice | +36.8 / 0.0 | +40.7 / 0.0 | +390.7 / 0.0 | +20.6 / 0.0 | 116,509 | 32.1 % | 53,472 | 96 | 0 | 0 | connected | met |
| wt_scan_result | +26.8 / 0.0 | +36.6 / 0.0 | +491.5 / 0.0 | +12.7 / 0.0 | 113,051 | 58.0 % | 490,025 | 0 | 0 | 0 | connected | met |
| wt_scan_feed | +125.7 / 0.0 | +18.1 / 0.0 | +311.4 / 0.0 | +10.1 / 0.0 | 4,714 | 16.0 % | 8,298 | 0 | 0 | 0 | connected | met |
| wt_rule_group | +401.8 / 0.0 | +37.9 / 0.0 | +631.0 / 0.0 | +9.4 / 0.0 | 18,481 | 54.9 % | 77,444 | 0 | 0 | 0 | connected | met |
| wt_rule_fire | +328.5 / 0.0 | +27.8 / 0.0 | +586.3 / 0.0 | +16.1 / 0.0 | 5,299 | 56.0 % | 26,944 | 0 | 0 | 0 | connected | met |

| unit | WC setup slack (ps) | worst path from | to |
|---|---|---|---|
| wt_time | +257.7 | g_port[0].bypass$_DFF_PN0_ | hist_tod[11] (output port clocked by clk_line_ports) |
| wt_rx | +548.5 | count[4]$_DFF_PN0_ | count[4] (output port clocked by clk_line_ports) |
| wt_arb | +364.4 | story[354]$_DFF_PN0_ | story[354] (output port clocked by clk_line_ports) |
| wt_norm | +360.4 | sym[171]$_DFF_PN0_ | sym[171] (output port clocked by clk_line_ports) |
| wt_csr | +258.8 | u_line.arm[142]$_DFF_PN0_ | arm[142] (output port clocked by clk_line_ports) |
| wt_eq | +165.9 | release_beat[1051]$_DFF_PN0_ | release_beat[1051] (output port clocked by clk_line_ports) |
| wt_dma | +982.1 | rq_ready (input port clocked by clk_host_ports) | u_engine.g_wt_dma_engine.u_box/u_req.data_left_q[9]$_DFF_PN0_ |
| wt_disp | +129.5 | story_image[1]$_DFFE_PN0P_ | busy[7] (output port clocked by clk_line_ports) |
| wt_ord | +24.2 | event_out[277]$_DFF_PN0_ | event_out[277] (output port clocked by clk_line_ports) |
| wt_scan_slice | +36.8 | u_copy.g_list_image[0].g_list_engine[1].u_ram.g_macro.g_read_row.read_row[1]$_DFFE_PN0P_ | result_outs[39] (output port clocked by clk_line_ports) |
| wt_scan_result | +26.8 | res_data[2182]$_DFFE_PN0P_ | res_data[2182] (output port clocked by clk_line_ports) |
| wt_scan_feed | +125.7 | win_write[646] (input port clocked by clk_line_ports) | spread[2051] (output port clocked by clk_line_ports) |
| wt_rule_group | +401.8 | oneshot[18]$_DFF_PN0_ | oneshot[18] (output port clocked by clk_line_ports) |
| wt_rule_fire | +328.5 | twr_q[64]$_DFF_PN0_ | write_valid[15] (output port clocked by clk_line_ports) |

## Known issues

The Release section names the limits that do not hold release 1.0.

- First orders due less than one order length (16 beats) apart cannot all leave at N on one 64-bit
  order stream, a conflict in the requirements recorded in the design review, row DR-5. The later
  order leaves at once, flagged late. Of 3,222 first orders in the uc1 tests 845 were late, 685 by
  such a collision and 160 by a low `ord_tready` (`make test`), so use case 1's target is missed.
- C2H2 and C2H3 fetch descriptors up to four at a time into a 16-deep queue (8 deep on C2H0 and
  C2H1), which runs dry on long streams into buffers under 800 bytes at 1 us read latency, so the
  port drops ready. Alone over 256 KB, C2H2 takes 3.59 GB/s into 256-byte buffers and 6.59 GB/s
  into 512-byte buffers against 6.80 GB/s, and 7.28 GB/s into 1 KB buffers, the same figures on
  the present RTL as before the C2H write requests were built from the channel's own registers
  (`make test`, unit_wt_dma_perf_c2h2_small*).
- Full-size synthesis of nearly the same RTL moves the line clock's slack on ideal clocks by more
  than 100 ps from run to run. The RTL before the ID of release 1.0 met it by 82.5 ps, the next
  two runs missed it by 45.6 and 41.3 ps at paths that the RTL then removed, and the present run
  meets it by 100.5 ps (`make synth`, test plan, Synthesis). The layout estimate leaves 6.3 ps, so
  a later change may bring a path of high fan-out near the period again. Alone under the unit
  constraints, wt_arb and wt_disp now miss 2,560 ps on ideal clocks by 40.9 and 28.9 ps, on the
  sequence window's base add and on the dispatcher plan's full-adder chain from `sym`, which the
  last changes did not touch and which met by 40.9 and 26.1 ps in the runs before. Their estimates
  meet by 5 and 3 ps and their layouts by 364.4 and 129.5 ps (`make synth TOP=unit`).
- The port delays follow one latency per virtual clock, the slow tree's, at both corners. Units with
  deep clock trees need hold padding at the fast corner on output paths that lack setup slack for
  it at the slow corner. The flat netlist of wt_ord missed fast-corner hold by 53.9 ps on 789 output
  ports in three layouts (densities 0.60 and 0.50, and a further repair after route). The joined
  netlist, with a shallower tree (477 ps late against 577 ps), meets it by 13.3 ps. A timing mode
  for each corner, which the router suggests (`tools/README.rst`), would model this exactly, and
  needs every unit laid out again.
- wt_ord, wt_dma and wt_rule are proved by their parts, as whole-unit checks gave no answer in
  budget, and `make synth`'s flat netlists of them are not proved. That each part takes the unit's
  clock and reset and that the boxes close no loop was read in the RTL and is checked by no tool.
- wt_csr is checked with the control rule off because it has two clocks, so clock glitches and the
  crossings are not checked. Units whose RTL holds x are proved with that x free.
- The whole design has not been laid out to the end (`make pnr TOP=wt_top`). In this machine's 23 GB
  one run ran out of memory and one was stopped in global placement, before the clock tree.
- The rule unit and the scan array are laid out only by their parts. The rule groups share a
  bank-select broadcast, which a joined layout may need copied per group.
- The port delays follow the clock tree through a setting of the router (`tools/README.rst`). Under
  another OpenROAD the virtual clocks keep no latency and hold repair pads every input.
- The full-size netlist has run no top-level test, because `make gate-top` needs more memory than
  this machine has to build it. `make gate-xstart` replays uc1_directed into it instead.
- tb_wt_dma_chan replaces the DMA engine by a model and the scan array's testbench is C++, so
  neither runs on a netlist. `make gate-routed` ran on the present layouts of wt_arb, wt_norm,
  wt_csr, wt_disp and wt_eq, wt_dma and wt_ord, on earlier layouts of wt_time and wt_rx, and not on
  the rule unit.
- `make xstart` compares ports at rising edges only. Flip-flops are checked for x per unit at one
  moment, not on wt_scan or the whole design, and the data fields of `cc` are not reset.
- The release-timing and sequence-win proofs are bounded at 9 cycles, because the unbounded attempts
  stayed undecided (`dv/formal/README.rst`).
- The DMA tag proof omits that a timeout is never deferred forever by completions, and a late part
  whose tag generation has come round, which is the residual limit of the tag scheme.
- LATE_HIT and NO_CONTEXT are reached by no test and excluded in the test plan, because the latency
  budget rules them out. Window 0 is dropped with NO_CONTEXT after waiting 8 cycles for a context.
- Across a host reset the harness accepts the loss of event records of the last 1,000 line periods
  (300 without C2H0), because records taken but not written by C2H0 are lost, as specified.
- The top-level MSI-X checks cannot see the DUT's event counts, so a message covering more events
  than its threshold is accepted, and vector 8 is only bounded by the error and gap records read.
- The H2C stream cases require a beat in every cycle only for the 16 KB (24 KB at QUOTA 32) that the
  specification gives, so a longer stream is measured only as throughput.
- The uc4 apply cases aim their headers with fixed delays from a commit's due cycle to its apply
  cycle (27 line cycles, 55 for settings), so a change of that delay fails their own expectations.
- The planted-fault step sets the length of `make ci`, because it builds the testbenches again for
  each of its 45 rows. Sharing those builds between rows would shorten it.
- Some branches are reached by no test, and `dv/coverage/README.rst` lists them by file and line.
- M14 and M20 are waived, because M14 only changes which free buffer a window gets after a reset
  and simulators read M20's widened range as an invalid symbol. M16 is proved equivalent
  (`make formal-m16`).

## Release

This is release 1.0, and the ID register reads 1.0 (`0x5754_3254_0100_0000`, major version 1 in
bits 31:24 and minor version 0 in bits 23:16).

Release 1.0 contains every unit of the Features list at the sizes of the requirements, the
specification, the register header, and the tests, proofs and planted faults of `make ci`. Its
runs outside CI meet their targets. Full-size synthesis meets both clocks on ideal clocks and in
the layout estimate, every unit or part is laid out under one set of constraints and meets setup
and hold at WC and BC with no DRC or antenna violation, every unit is proved from its RTL to its
netlist and to its routed netlist, and the full-size netlist replays uc1_directed from X with every
control output known.

These limits do not hold it:

- The whole design has not been laid out to the end in this machine's memory.
- The release-timing and sequence-win proofs are bounded at 9 cycles.
- First orders due less than one order length apart cannot all leave at N on one order stream, a
  conflict in the requirements (design review, row DR-5). Of 3,222 first orders in the uc1 tests 685
  were late by a collision, so use case 1's target is missed on that count.

The other known issues above stay open in 1.0. None of them is a known data corruption or hang.

## Tools

`tools/README.rst` gives the versions of the installed tools of the flow and which runs each step.
