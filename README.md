# Walleye-T2T

Walleye-T2T is a dual-line 25 Gb/s news-headline trigger for a trading ASIC. It parses two
Ethernet/IPv4/UDP feed lines, keeps the first copy of each message, scans every headline with an
Aho-Corasick automaton held in on-chip SRAM, evaluates 256 trigger rules and sends pre-armed orders on a
64-bit AXI4-Stream exactly 80 line cycles after the beat that completed a keyword. BAR0 registers on a
PCIe transaction interface load the tables and read the counters and the event log.

```
 rx0 --> wt_rx --+                   +--> lane A --> wt_norm --+
                 +--> wt_arb (A/B) --+                         +--> wt_disp --> wt_scan (32 engines, 16 copies)
 rx1 --> wt_rx --+   seq per feed    +--> lane B --> wt_norm --+        |              |
                                                               beat map |              | result buffers
                                                                        v              v
 tod --> wt_time (stamps, ToD history)                        wt_eq (release at trigger + 74, seen vectors)
                                                                        |
 kill --------------------------------------------------------> wt_rule (2 evaluators) --> wt_ord --> order stream
 ...................................... clock crossing ..............................................
 CQ/CC <--> wt_csr (BAR0, shadow and commit, table loader, event FIFO)
```

The line path runs at 390.625 MHz (`clk_line`) and the host side at 250 MHz (`clk_host`). The
specification of everything seen at the ports and registers is `doc/interface.rst`; the design review
table is `doc/design_review.rst`; the register header for software is `sw/wt_regs.h`.

## Features

- Two 64-bit AXI4-Stream receive ports, Ethernet II with one optional 802.1Q tag, IPv4 and UDP, a
  16-entry multicast filter giving the feed, cut-through with the FCS verdict carried to the frame end.
- A/B arbitration per feed on a 64-entry sequence window, first copy wins, gaps reported, gap fills
  scanned like any other story.
- Per-feed symbol maps (case folding, blank collapse, UTF-8 continuation bytes).
- Aho-Corasick scan in 16-symbol windows with a 15-symbol warm-up over 32 engines and 16 table copies
  (depth-2 map, two hashed bucket banks, output lists of four keywords a state), active and shadow
  images.
- 256 rules (four required and two excluded keywords, category mask, on match or at headline end,
  one-shot or re-arming), 256 double-buffered 128-byte templates, per-story and per-second caps, kill.
- BAR0 registers with shadow and commit, a table loader with commit records in the write stream, an
  event FIFO readable through BAR0.

## Layout

| folder | content |
|---|---|
| `rtl/` | SystemVerilog RTL, `wt_top.f` lists the shipped build |
| `dv/unit/` | unit testbenches |
| `dv/scan/` | scan-core testbench with its image builder |
| `dv/model/`, `dv/tb/` | reference model and top-level harness |
| `dv/tests/cases/` | test inputs the project writes itself, with their generator |
| `dv/mutants/` | planted-fault table and its scripts |
| `model/` | Murphi models of the DMA tag protocol |
| `doc/` | specification, design review, DMA tag protocol notes |
| `syn/` | constraints |
| `sw/` | register header |
| `tools/` | the flow's tool settings and scripts, with their versions (see `tools/README.rst`) |

## Use

The test command is `make ci`, which runs `lint`, `elab` and `test`. `.ci/run` installs the packages the
tests use and runs it.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | unit tests and top-level tests, fixed seeds, assertions on |
| `make synth` | full-size synthesis at the ASAP7 slow corner with a timing report |
| `make model` | Murphi models of the DMA tag protocol (outside CI) |
| `make mutants` | planted faults of `dv/mutants/mutants.tsv` against their tests |

## Measured results

Figures below were measured by the make target named with them. Targets of the requirements are
given beside them and are not changed by the results.

| figure | result | target | measured by |
|---|---|---|---|
| unit tests | 8 unit testbenches pass on seed 1 with random initial state and assertions on | all pass | `make test` |
| scan array, full and reduced size | every position of 8,521 windows checked against brute-force search (139,276 hits) | all hits | `make scan-test` |
| result of position 15 of a dense full window | 62 to 63 cycles after the window write of its last symbol | 64 (2 + 1 + 59 + 2) | `make scan-test` |
| symbol arrival at the dispatcher to its window write | 1 cycle (window 0: 2 cycles when windows 0 and 1 start together) | 2 | `make test` (unit_wt_dispeq) |
| contexts and result buffers in use, back-to-back 256-byte headlines on both lanes | 51 to 52 of 64 contexts, 58 to 60 of 128 buffers | 64 and 128 | `make scan-test`, `make test` |
| release of a beat's keywords | exactly at its stamp + 74 in every unit-test release | stamp + 74 | `make test` (unit_wt_dispeq) |
| first orders at N = 80 in the order unit alone | every first order not flagged late leaves at trigger + 80 | exactly 80 | `make test` (unit_wt_ord) |
| top-level use case 1, ten tests | all pass; 3,222 first orders, 2,387 at exactly N = 80, 835 flagged late with the delay the specification gives (687 by collisions, 148 by a low `ord_tready`), latency 80 to 97 cycles except after a 5,000-cycle `ord_tready` stall (up to 467) | every first order at 80 or flagged | `make top-test` (RESULT line of each test) |
| use case 2, both lines at line rate with copies, gaps, a gap fill, FCS errors and truncation | passes: all 65 stated targets met, 64 first orders each exactly 80 cycles after its trigger beat, no headline late, no sequence fired twice | no headline dropped or late | `make test` (top-uc2_lines) |
| use case 3, rules, caps and kill pin | passes: all 23 stated targets met; last order beat 4 cycles after the kill cycle | kill cycle + 4 | `make test` (top-uc3_rules) |
| use case 3, kill by the KILL register | fails, see known issues; KILL write to kill active in 11 line cycles (fitted to the stream), every order cut or dropped | not specified | `make test` (top-uc3_kill_reg) |
| use case 4, the same tables reloaded and committed twice during traffic, a line reset in a third load | passes: 225 first orders at exactly 80, 2 commits | every first order at 80 | `make test` (top-uc4_reload) |
| use case 6, random traffic across a forward ToD step of 1.5 s, per-second cap | passes: 299 first orders, 256 at exactly 80 and 43 flagged late by collision | stamps exact to the line cycle | `make test` (top-uc6_stamps) |
| use case 6, stamps across a second boundary and a forward ToD step of 1.5 s | passes: 162 first orders at exactly 80 with trigger times of their own line cycle, 181 event records with every stamp exact | stamps exact to the line cycle | `make test` (top-uc6_exact) |
| host reset in mid-traffic | passes: 80 first orders, each exactly at 80, across the reset | every first order at 80 | `make test` (top-rst_host_traffic) |
| line reset in mid-order | passes: all 13 stated targets met, the order cut by the reset, 12 first orders at exactly 80 | every first order at 80 | `make test` (top-rst_line_order) |
| full-size synthesis, ASAP7 RVT SS | 2,525,427 cells, 920,914 um2 (552,000 um2 of RAM macros); clk_line worst slack -646 ps on ideal clocks before repair, met in the synthesis layout estimate; clk_host +777 ps | 2.56 ns and 4 ns met | `make synth` |
| elaboration with the chip rules | no latch, loop, undriven or multiply driven net | none | `make elab` |
| line and branch coverage of the RTL, unit and scan tests only | 99.0 % of lines, 97.2 % of branches | 90 % | `make coverage` |
| formal proofs at small sizes | crossing FIFO order and gray pointers, one-shot rule exclusivity: unbounded; release timing: 9 cycles; sequence wins: 8 cycles, good FCS only | proved | `make formal` |
| planted faults killed, first 30 rows (every unit's tests pass) | 27 killed, 3 survive (M14 and M20 waived, M16 open, listed below); M06, M14, M16, M22 and M30 rerun alone with the runner of `dv/mutants/`, the rows drawn later not counted here | all killed or shown equivalent, at most two waived | `make mutants` |
| Murphi model of the DMA tags | 7,458,992 states, no error, liveness holds | no error | `make model` |
| Murphi model of the completion pipeline | 4,428,141 states, no error | no error | `make model` |

## Known issues

Each line gives the issue and its reason. The block is not ready for release while any of them
stands.

- The DMA engine (wt_dma) is not built. RQ stays idle, RC completions are taken and dropped, the
  H2C1 to H2C3 and C2H2 to C2H3 ports are idle, the DMA channel and MSI-X registers read zero, and
  use case 5 is not met. Tables load only through the BAR0 table window, and the event log is read
  through the BAR0 event window instead of C2H0. The headline capture (C2H1) is not built.
- uc3_kill_reg fails and is kept in the suite (`TOP_KNOWN_FAIL`). After the KILL register cut,
  the order unit logs the KILLED drops of the queued orders one cycle after the pick cycles of
  the reference model (delay 21 instead of 20). Which side the specification backs is not
  settled yet.
- Use case 4 is checked only with reloads of the same tables (uc4_reload). The reference model
  takes one configuration per line epoch, so that every story is scanned wholly by one image and
  no order mixes two template versions is not checked at the top level.
- Window 0 is dropped with a NO_CONTEXT event after waiting 8 cycles for a context. Within the
  context budget this cannot happen.
- Timing at the slow corner is not closed. The full-design `make synth` figure above predates
  the rework of the order unit. After it, `make synth TOP=wt_ord` meets on every register path by
  the synthesis layout estimate, but its template RAM read address is one net to 64 macro pins,
  which the ideal-clock report times unbuffered at -531 ps. The arbitration header path misses by
  30 ps on ideal clocks, the normalizer's `busy` output and the order unit's `hist_stamp` are
  combinational paths from inputs, and the dispatcher keeps 12 ps in a trial layout. `make pnr`
  is not written and no layout, equivalence check or gate-level run has been made.
- The release-timing and sequence-win proofs are bounded (9 and 8 cycles), and the sequence proof
  drives no bad FCS, revert or close.
- Coverage and formal proofs are not part of CI yet, and coverage does not include the top-level
  tests, which fail. The test plan has no cover points yet.
- Planted faults that survive their test (`MUTANT_KNOWN` of the Makefile):
  - M14 (dispatcher, delayed buffer free) is waived. It only changes which free result buffer a
    window gets in the first cycles after a reset, and any free buffer is correct. The unit test
    accepts every legal choice and still passes with full-rate loads from the first cycle the
    lanes allow after a reset. It is not shown equivalent.
  - M20 (scan array, window write range) is waived. It widens the range only to entries eight or
    more places past a write's first offset, whose symbol index lies outside the write's eight
    symbols. Both simulators read that element as an invalid symbol, so no stimulus can show it.
    Synthesis may give that read any value, so it is not shown equivalent.
  - M16 (dispatcher event queue, two records in a cycle with one free place) is open. The branch
    it changes is not reached: with every window of full-rate headlines on both lanes dropped,
    the highest NO_CONTEXT rate the lanes can give, the 4-record queue drops nothing
    (unit_wt_dispeq, NO_CONTEXT burst). It is neither killed nor shown equivalent.
- The RAM wrappers' macro branch is parsed but not simulated.
