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
| use case 1, first orders at N | every first order leaves exactly N = 80 line cycles after the beat carrying its keyword's last byte | missed: 3,249 first orders over the 13 uc1 tests, 2,412 exact, 837 late (690 by a collision with another first order or a replay on the one order stream, 147 by a low `ord_tready`) | `make test` (top-uc1_*) |
| use case 2, survive the lines | no headline dropped or late | met in uc2_lines, both lines at line rate with copies, gaps and FCS errors, no sequence fired twice, and in uc1_story_age and uc1_fcs_header_beat, a headline released after 16 and 95 newer stories and bad FCS verdicts in their story's start cycle | `make test` (top-uc2_lines, top-uc1_story_age, top-uc1_fcs_header_beat) |
| use case 3, kill | last order beat within a fixed number of cycles of the kill (kill cycle + 4) | 4 cycles after the kill cycle | `make test` (top-uc3_rules) |
| use case 4, reconfigure | every story under one image, no order mixing two template versions | met in the nine uc4 tests and the two over H2C0 | `make test` (top-uc4_*, top-uc5_image, top-uc5_template) |
| use case 5, host path faults | a timed-out channel is aborted without corrupting any other channel | met in every fault, restart and keep-error test | `make test` (top-uc5_fault_*, top-uc5_h2c_restart*) |
| DMA throughput, 1 us read latency | 85 % of 8 GB/s (6.80 GB/s) each direction | H2C 7.94 GB/s, C2H 7.27 GB/s, every channel at once | `make test` (top-uc5_throughput) |
| use case 6, timestamps | stamps exact to the line cycle | met, every stamp exact | `make test` (top-uc6_exact, top-uc6_stamps) |
| line and branch coverage | 90 % | 99.4 % of lines, 98.4 % of branches | `make coverage` |
| planted faults | every fault killed or proved equivalent, at most two waived with a reason | met: of 45 rows 42 killed, M16 proved equivalent, M14 and M20 waived | `make mutants`, `make formal-m16` |
| formal proofs | proved at small sizes, a bounded proof with its depth | all pass, the crossing reset handshake among them, two of them bounded at 9 cycles | `make formal` |
| test plan cover points | every point hit or excluded with a reason | 99 points, 97 hit, 2 excluded | `make top-cover` |
| full-size synthesis, clk_line | 2,560 ps met at the slow corner | missed on ideal clocks by 280.7 ps (TNS -14,769 ps, 172 endpoints, 165 of them in dispatcher lane 1 behind the unbuffered `next_pos[8]`, whose twin in lane 0 meets by 90.7 ps); met by 16.2 ps in the layout estimate (known issues) | `make synth` |
| full-size synthesis, clk_host | 4,000 ps met at the slow corner | met: +293.4 ps on ideal clocks (`u_dma.u_engine.u_cpl.s2_data_q[5]` to the C2H1 capture FIFO window) | `make synth` |
| layout of every unit and part | setup and hold met at WC and BC, no DRC or antenna violation | met by the 14 rows of the layout table, laid out on the present RTL under the sign-off constraints (clock uncertainty, port loads and slews, host budgets of one period, bounded crossings) | `make pnr TOP=unit`, `make pnr-report` |
| equivalence, netlist against RTL | every unit equivalent | met: `make eqcheck` passed every unit and both testbench runs in 42 min 35 s on 3 checker threads beside other runs, wt_ord, wt_dma and wt_rule by their parts | `make eqcheck` |
| equivalence, routed netlist against RTL | every unit equivalent | met by every layout of the table, wt_ord and wt_dma through the netlists joined from their proved parts, and by the testbench layouts of wt_rx (line 1) and wt_csr | `make eqcheck-routed TOP=unit` |
| gate-level unit tests | every unit testbench passes on its netlist | met: every unit testbench passes on its synthesized netlist, and on its routed netlist where the unit is laid out whole, with no control register at x eight cycles after reset release but the crossing outputs of wt_csr, which the reset handshake clears later while it still holds their halves in reset (test plan, Gate level) | `make gate-sim` |
| full-size netlist, one top-level test from X | passes one top-level test and leaves reset with every control output known | partly met: uc1_directed's port record replayed into the netlist of `make synth` from X, 35,295 edges checked after reset release, no output different from the RTL run, no control output unknown; the harness itself is not built around the netlist (known issues) | `make gate-xstart` |
| CI run time | about half an hour | met: `.ci/run` on a clean clone with an empty HOME passes in 29 min 1 s on a machine of eight cores with no other large job, the steps side by side: lint 156 s, elab 59 s, coverage with the cover points 1,738 s, formal 1,191 s, formal-sim 29 s, mutants 1,673 s, and its build folder takes 2.9 GB | `make ci` |

## Layout

Each unit is synthesized under `syn/wt_pnr.sdc` and laid out by the stock OpenROAD flow with
`syn/config.mk` and its hooks, and timing is read on the extracted layout at the slow corner (WC:
SS, 0.63 V, 100 C) and the fast corner (BC: FF, 0.77 V, 25 C). The constraints give each clock a
setup uncertainty of the peak-to-peak period jitter of its PLL and 30 ps for the variation that the
corner libraries and the extraction leave out, 50 ps on clk_line (20 ps of jitter) and 60 ps on
clk_host (30 ps), and a hold uncertainty of 20 ps. An output port drives 5 fF, the port buffer of
the neighbour (BUFx2) and some 25 um of wire, and 0.5 fF for hold. An input port has a slew of
50 ps, that of such a buffer driving 5 fF at the slow corner, and 10 ps for hold. A port leaves
30 % of its clock period to the neighbour on an input and 70 % on an output, on the host clock as
on the line clock, so two units that meet at a port share one period. In wt_csr every path from
one clock domain to the other is bounded by 2,560 ps, the shorter of the two periods, without
clock latency, and has no hold check. Such a path ends at the first flop of a synchronizer or at a
register that takes a word held since its toggle or pointer was launched, at least two far-clock
periods later, and the bits of a Gray pointer then reach their synchronizer within one source
period of each other. Each corner is timed in a timing mode of its own, so the port clocks follow
the clock tree of the corner being timed. Hold is repaired with a margin of 10 ps (15 ps on wt_csr
and 25 ps on wt_ord, as the test plan gives), and again after the clock tree with up to
60 % of the cells as buffers, because every port path needs padding. The full-size synthesis
constraints carry the same uncertainties, loads, slews and crossing bounds, with 40 % of each
period outside the design on either side of a port.

wt_ord and wt_dma are laid out from the netlist joined from their proved parts, so that
`make eqcheck-routed` can carry the proof by parts to the routed netlist. The scan array is laid
out as its slice, feed and result buffers and the rule unit as its group and fire module. The
rows below were laid out under these constraints on the present RTL, and `make eqcheck-routed`
proves each of their routed netlists equal to its unit's RTL. The test plan's Results section
gives run details. Table of `make pnr-report`:

| unit | WC setup WNS / TNS (ps) | WC hold WNS / TNS (ps) | BC setup WNS / TNS (ps) | BC hold WNS / TNS (ps) | core (um2) | utilization | cells | macros | DRC | antenna | power grid | targets |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| wt_time | +293.1 / 0.0 | +57.5 / 0.0 | +449.9 / 0.0 | +14.1 / 0.0 | 1,242 | 57.8 % | 1,591 | 2 | 0 | 0 | connected | met |
| wt_rx | +542.9 / 0.0 | +35.9 / 0.0 | +637.5 / 0.0 | +10.2 / 0.0 | 1,360 | 61.8 % | 6,418 | 0 | 0 | 0 | connected | met |
| wt_arb | +400.0 / 0.0 | +43.4 / 0.0 | +567.1 / 0.0 | +9.8 / 0.0 | 17,682 | 55.0 % | 71,050 | 0 | 0 | 0 | connected | met |
| wt_norm | +508.9 / 0.0 | +44.0 / 0.0 | +620.1 / 0.0 | +9.3 / 0.0 | 23,321 | 53.7 % | 81,516 | 0 | 0 | 0 | connected | met |
| wt_csr | +199.6 / 0.0 | +32.5 / 0.0 | +623.2 / 0.0 | +6.1 / 0.0 | 40,930 | 45.0 % | 93,880 | 20 | 0 | 0 | connected | met |
| wt_eq | +219.6 / 0.0 | +43.7 / 0.0 | +569.1 / 0.0 | +10.1 / 0.0 | 31,698 | 54.1 % | 130,871 | 0 | 0 | 0 | connected | met |
| wt_dma | +424.7 / 0.0 | +36.6 / 0.0 | +789.5 / 0.0 | +6.9 / 0.0 | 164,528 | 42.3 % | 282,368 | 160 | 0 | 0 | connected | met |
| wt_disp | +117.5 / 0.0 | +29.1 / 0.0 | +505.7 / 0.0 | +5.3 / 0.0 | 50,536 | 58.1 % | 222,506 | 0 | 0 | 0 | connected | met |
| wt_ord | +255.1 / 0.0 | +52.2 / 0.0 | +472.5 / 0.0 | +9.0 / 0.0 | 219,749 | 43.8 % | 510,254 | 84 | 0 | 0 | connected | met |
| wt_scan_slice | +107.1 / 0.0 | +47.0 / 0.0 | +314.7 / 0.0 | +10.0 / 0.0 | 116,527 | 32.0 % | 50,725 | 96 | 0 | 0 | connected | met |
| wt_scan_result | +323.8 / 0.0 | +69.8 / 0.0 | +533.5 / 0.0 | +21.7 / 0.0 | 113,088 | 55.6 % | 458,380 | 0 | 0 | 0 | connected | met |
| wt_scan_feed | +60.0 / 0.0 | +54.4 / 0.0 | +248.3 / 0.0 | +15.1 / 0.0 | 4,725 | 16.2 % | 8,290 | 0 | 0 | 0 | connected | met |
| wt_rule_group | +488.6 / 0.0 | +67.7 / 0.0 | +612.5 / 0.0 | +20.4 / 0.0 | 18,628 | 55.0 % | 80,068 | 0 | 0 | 0 | connected | met |
| wt_rule_fire | +153.3 / 0.0 | +41.2 / 0.0 | +445.8 / 0.0 | +9.0 / 0.0 | 13,554 | 37.5 % | 37,022 | 0 | 0 | 0 | connected | met |

| unit | WC setup slack (ps) | worst path from | to |
|---|---|---|---|
| wt_time | +293.1 | g_port[1].bypass$_DFF_PN0_ | hist_tod[108] (output port clocked by clk_line_ports) |
| wt_rx | +542.9 | beat[155]$_DFFE_PN0P_ | beat[155] (output port clocked by clk_line_ports) |
| wt_arb | +400.0 | rx_beat[253] (input port clocked by clk_line_ports) | u_seq.u_window.base_lo[10]$_DFFE_PN0P_ |
| wt_norm | +508.9 | sym[19]$_DFF_PN0_ | sym[19] (output port clocked by clk_line_ports) |
| wt_csr | +199.6 | u_rec_fifo.u_read_ptr_sync.chain[13]$_DFF_PN0_ | cq_ready (output port clocked by clk_host_ports) |
| wt_eq | +219.6 | res_data[1760] (input port clocked by clk_line_ports) | g_lane[1].seen[233]$_DFFE_PN0P_ |
| wt_dma | +424.7 | g_c2h[3].g_fifo.u_c2h.g_wt_dma_c2h3.u_box/u_fill.g_port.u_port_fifo.window_count[1]$_DFF_PN0_ | c2h_ready[3] (output port clocked by clk_host_ports) |
| wt_ord | +255.1 | verdict[2] (input port clocked by clk_line_ports) | u_stream.g_wt_ord_stream.u_box/u_start.second_count[15]$_DFF_PN0_ |
| wt_disp | +117.5 | sym[180] (input port clocked by clk_line_ports) | g_lane[0].u_lane.u_plan.win_write[353]$_DFF_PN0_ |
| wt_scan_slice | +107.1 | u_copy.list_clean[0]$_DFF_PN0_ | result_outs[44] (output port clocked by clk_line_ports) |
| wt_scan_result | +323.8 | res_data[1866]$_DFFE_PN0P_ | res_data[1866] (output port clocked by clk_line_ports) |
| wt_scan_feed | +60.0 | win_write[810] (input port clocked by clk_line_ports) | spread[2888] (output port clocked by clk_line_ports) |
| wt_rule_group | +488.6 | beat_released[421] (input port clocked by clk_line_ports) | candidate[26]$_DFF_PN0_ |
| wt_rule_fire | +153.3 | slots[2711]$_DFFE_PN0P_ | busy[3] (output port clocked by clk_line_ports) |

| unit | WC line to host slack (ps, endpoints) | WC host to line slack (ps, endpoints) | BC line to host slack (ps, endpoints) | BC host to line slack (ps, endpoints) |
|---|---|---|---|---|
| wt_csr | +2273.2 (938) | +605.3 (308) | +2425.6 (938) | +998.0 (308) |

## Known issues

The Release section names the limits that do not hold release 1.0.

- First orders due less than one order length (16 beats) apart cannot all leave at N on one 64-bit
  order stream, a conflict in the requirements recorded in the design review, row DR-5. The later
  order leaves at once, flagged late. Of 3,249 first orders in the uc1 tests 837 were late, 690 by
  such a collision and 147 by a low `ord_tready` (`make test`), so use case 1's target is missed.
- C2H2 and C2H3 fetch descriptors up to four at a time into a 16-deep queue (8 deep on C2H0 and
  C2H1), which runs dry on long streams into buffers under 800 bytes at 1 us read latency, so the
  port drops ready. Alone over 256 KB, C2H2 takes 3.59 GB/s into 256-byte buffers and 6.59 GB/s
  into 512-byte buffers against 6.80 GB/s, and 7.28 GB/s into 1 KB buffers (`make test`,
  unit_wt_dma_perf_c2h2_small*).
- The full-size synthesis misses the line clock on ideal clocks by 280.7 ps (`make synth`, test
  plan, Synthesis). 165 of its 172 failing endpoints are window write registers of dispatcher lane
  1, behind the headline position register `next_pos[8]`, an x1 flip-flop left to drive 28 loads
  at a slew of 453 ps. Lane 0, the same RTL, meets by 90.7 ps, and the layout estimate, which sizes
  and buffers, meets the design by 16.2 ps, so the miss lies in the unsized netlist. The others are
  the arbiter's window base (-2.4 ps) and the receivers' checksum sums (-6.6 ps). Ideal-clock
  slacks of nearly the same RTL have moved by more than 100 ps from run to run, and under the unit
  constraints wt_arb and the scan array miss by 39.1 and 40.4 ps on ideal clocks while wt_disp
  meets by 123.6 ps (`make synth TOP=unit`, test plan, Synthesis). Every unit's layout meets,
  wt_disp by 117.5 ps at WC. Working the lane's plan out a cycle ahead, from the next value of the
  position, would remove the path by structure.
- wt_ord, wt_dma and wt_rule are proved by their parts, as whole-unit checks of the present units
  gave no answer in budget, and `make synth`'s flat netlists of them are not proved. That each part
  takes the unit's clock and reset and that the boxes close no loop was read in the RTL and is
  checked by no tool.
- wt_csr is checked with the control rule off because it has two clocks, so clock glitches and the
  crossings are not checked by equivalence. Units whose RTL holds x are proved with that x free.
- The reset handshake of the crossings waits a fixed number of cycles on each side, which is safe
  while every host clock period holds one or two line clock edges. Its proof
  (`make formal`, formal-wt_cdc_reset) assumes that ratio and samples cleanly, so it models no
  metastability.
- After a line reset the loader's copy of the versions in use reads free for its first two line
  cycles, before the template and image clears report busy. No record can reach a table then,
  because the loader discards every record until the host writes RESUME, so only that discard
  holds the writes in those cycles.
- The whole design has not been laid out to the end (`make pnr TOP=wt_top`). In this machine's 23 GB
  one run ran out of memory and one was stopped in global placement, before the clock tree.
- The rule unit and the scan array are laid out only by their parts. The rule groups share a
  bank-select broadcast, which a joined layout may need copied per group.
- The port delays follow the clock tree through a setting of the router (Tool settings). Under
  another OpenROAD the virtual clocks keep no latency and hold repair pads every input.
- The full-size netlist has run no top-level test, because `make gate-top` needs more memory than
  this machine has to build it. `make gate-xstart` replays uc1_directed into it instead.
- tb_wt_dma_chan replaces the DMA engine by a model and the scan array's testbench is C++, so
  neither runs on a netlist. The rule unit is laid out only by its parts, so tb_wt_rule runs on
  its synthesized netlist alone. The crossing-halves check of tb_wt_csr reads flops by their RTL
  names, so it runs only on the RTL.
- `make xstart` compares ports at rising edges only. Flip-flops are checked for x per unit at one
  moment, not on wt_scan or the whole design, and the data fields of `cc` are not reset.
- The release-timing and sequence-win proofs are bounded at 9 cycles, because the unbounded attempts
  stayed undecided (Formal proofs notes).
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
  cycle (28 line cycles, 57 for settings), so a change of that delay fails their own expectations.
- Some branches are reached by no test, and the Coverage notes list them by file and line.
- M14 and M20 are waived, because M14 only changes which free buffer a window gets after a reset
  and simulators read M20's widened range as an invalid symbol. M16 is proved equivalent
  (`make formal-m16`).

## Release

This is release 1.0, and the ID register reads 1.0 (`0x5754_3254_0100_0000`, major version 1 in
bits 31:24 and minor version 0 in bits 23:16).

Release 1.0 contains every unit of the Features list at the sizes of the requirements, the
specification, the register header, and the tests, proofs and planted faults of `make ci`.

It is released with these limits:

- The whole design has not been laid out to the end in this machine's memory.
- The full-size synthesis misses the line clock on ideal clocks by 280.7 ps in one dispatcher
  lane, while its layout estimate and every unit's layout meet.
- The release-timing and sequence-win proofs are bounded at 9 cycles.
- First orders due less than one order length apart cannot all leave at N on one order stream, a
  conflict in the requirements (design review, row DR-5). Of 3,249 first orders in the uc1 tests 690
  were late by a collision, so use case 1's target is missed on that count.

The other known issues above stay open. None of them is a known data corruption or hang.

## Tools

The Tool settings notes in `tools/` give the versions of the installed tools of the flow and which
runs each step.
