Design review
=============

The architecture was checked before design work against concrete cases:
operations that meet on the same state, full queues, errors and resets in
mid-operation, and recomputed budgets. Each row below is a fault that was
shown with a failing case, and the plan and the interface specification
carry every fix. Rows DR-1 to DR-13 come from the first pass over the plan,
rows RC-1 to RC-6 from a second pass over the plan and the requirements,
row PT-1 from the top-level throughput test, and rows TC-1 to TC-12 from
the timing reports of synthesis and layout and a review of the FIFO ports
against AXI4-Stream.
The last column names the test or run that shows the case.

.. list-table::
   :header-rows: 1
   :widths: 6 32 8 40 14

   * - ID
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - DR-1
     - Depth-2 states such as "Ex" are reached from every state ending in
       E. Sixteen keywords "EA" to "EP" plus 240 keywords ending in E need
       about 4,600 stored transitions against 4,096 ways, and one hash
       with 4-way buckets overflows near 1,500. Keeping only goto edges
       misses "BC" in "ABC" for the set {AB, BC}.
     - critical
     - A depth-2 map per image (successor mask and base per first symbol)
       gives every transition into depth two. Buckets keep only
       transitions into depth three or more, in two banks of 512 with
       separate seeded hashes read together. The builder rejects a set
       over the stored-transition limit or one it cannot place
       (interface specification, Automaton image).
     - scan testbench, directed {AB, BC}, E-set and rejection cases (make scan-test)
   * - DR-2
     - Both engines of a table copy read every cycle, but one single-port
       macro per image serves only one of them. Steps stretch to four
       cycles and orders leave about 60 cycles late.
     - critical
     - Each copy has one single-port macro set per engine for each image
       and bank, written together. Writes go only to the image nobody
       reads.
     - scan testbench, both engines of every copy stepping, constant step time asserted (make scan-test)
   * - DR-3
     - Short headlines about 13 cycles apart let a context start a new
       window while its previous window's results still wait for release.
       The new written flags hide the late hit, and a keyword fires on the
       wrong story.
     - critical
     - Each engine owns four result buffers. A window needs a free context
       and a free buffer of the same engine, and a buffer is freed only
       after its last position has been released.
     - scan testbench burst and buffer-reuse assertion; dispatcher and equalizer test, short-headline bursts (make scan-test, unit_wt_dispeq)
   * - DR-4
     - With stories every 18 cycles that fire two 16-beat orders each, or
       two feeds on two lines every 22 cycles, every further order is cut
       by the next first order and the queue grows without bound.
     - critical
     - The queue is bounded at 32 orders and drops on overflow with a
       record, and the sustained stream budget is stated. A cut further
       order is replayed once and the replay is never cut, so a first
       order that falls due during a replay waits and is flagged late. An
       order whose story is 96 or more stories behind the newest is
       dropped with a record, so every order leaves or is dropped within a
       stated bound (interface specification, Cut and replay, Story age).
     - order unit test, sustained first orders every 18 and 9 cycles (unit_wt_ord); top level uc1_replay and uc1_wrap (make test)
   * - DR-5
     - Two first orders due less than one order length apart (a keyword at
       the end of one story and at the start of the next, or in the same
       cycle on both lines) cannot both leave at N on one 64-bit stream.
     - conflict in the requirements
     - None is possible on one stream. The later order follows at once,
       is flagged late with its delay and is counted. The acceptance test
       reports exact-N orders and collisions apart. A second order port or
       shorter templates would settle it, and that choice is left to the
       customer.
     - order unit test, collisions in one cycle and 13 cycles apart (unit_wt_ord); top level, exact-N and flagged first orders counted apart in every use-case-1 test (make test)
   * - DR-6
     - An order whose last beat went out before the bad-FCS verdict is
       complete, yet the sequence was returned to missing and a later copy
       fired again. The duplicate dropped at its header had no way back.
     - critical
     - The order unit decides at the verdict (complete means last beat
       presented) and tells the arbiter to revert or close. A revert is
       reported like a gap, so a gap fill can recover the story. A standby
       scan of the duplicate was not adopted, because it doubles the scan
       load and the requirements drop duplicates at the header.
     - arbitration test, bad FCS with revert and close then later copies (unit_wt_arb); order unit test at all four points (unit_wt_ord)
   * - DR-7
     - A commit sent by handshake overtakes table writes still in the FIFO
       and activates a half-loaded image. A template write to the version
       being streamed changes the later beats of an order.
     - high
     - The commit is a record in the table-write stream, applied after
       every earlier write, with a count the host can read. Every
       double-buffered table holds writes to a version in use.
     - register test, commit behind held writes (unit_wt_csr)
   * - DR-8
     - At 13 M reads a second a freed tag index is reissued every 2.4 us,
       so after eight reuses (about 19 us) a late completion matches a
       live tag of another channel.
     - high
     - A timed-out index is quarantined for four timeout periods by
       default, and the remaining limit is stated (interface
       specification, DMA channels).
     - DMA unit test, late completions inside the quarantine and after reissue, directed case M5 (unit_wt_dma, unit_wt_dma_engine); top level, late completions in quarantine and after the index is reissued (top-uc5_fault_late); the Murphi message model (make model) runs outside CI
   * - DR-9
     - A line reset in mid-order leaves the order packet open, and the
       order-entry engine joins it to the next order. After the reset the
       receiver may take a mid-frame beat for a header.
     - high
     - After a line reset the order port presents one beat with tlast and
       the error flag before any order, and each rx port discards through
       the next tlast.
     - receive test, reset before each beat of a frame (unit_wt_rx); order unit test, reset mid-order (unit_wt_ord)
   * - DR-10
     - Windows 0 and 1 of a headline become ready on the same beat, so up
       to four windows start on two lanes in one cycle and window 1 waits
       past its budget. The scan row is 59 cycles, not 58.
     - high
     - One window starts per lane per cycle, window 1 before window 0,
       which has about 28 cycles of slack. The budget totals 79 of 80.
       The order unit's fire port register takes one of the two spare
       cycles, so the release moves to stamp + 73. The rx port register
       takes none, because the receiver decides on that register and a
       beat leaves it two cycles after the port.
     - dispatcher and equalizer test, both lanes starting headlines in one cycle (unit_wt_dispeq); receive test, every beat two cycles after the port (unit_wt_rx)
   * - DR-11
     - A keyword ending in a two-byte character split across beats was
       stamped with the beat of the lead byte, one cycle early.
     - medium
     - A symbol's stamp is the beat of its last byte, continuation bytes
       included.
     - normalizer test, split two-byte character (unit_wt_norm)
   * - DR-12
     - If the armed flags are read early in the rule pipeline, both lanes
       can fire one one-shot rule one or two cycles apart.
     - medium
     - The flags are read and cleared for both lanes in one stage, lane A
       first.
     - rule test, one one-shot rule on both lanes 0, 1 and 2 cycles apart (unit_wt_rule); formal proof (make formal)
   * - DR-13
     - 85% of 8 GB/s in each direction at once is close to the raw rate of
       a Gen4 x4 link.
     - note
     - No change. The target is measured at the transaction interface with
       the controller model and at the FIFO ports of the block (row PT-1).
     - DMA unit test at the transaction interface (unit_wt_dma_perf); top level with every channel and with one port alone (top-uc5_throughput, top-uc5_throughput_h2c1, top-uc5_throughput_c2h2)
   * - RC-1
     - A bit error turns sequence 1,001 into 1,001 + 2^40. The IP checksum
       does not cover it, the window jumps there, and every good message
       that follows on both lines is dropped as stale until a line reset.
     - critical
     - A header at or above the top of the window, which lies at least 16
       above the next-expected sequence, wins into a provisional entry of
       its line and feed, and the window moves only when its frame ends
       with a good FCS. A bad FCS frees the entry, or keeps just that
       number closed if an order completed (interface specification,
       Sequence arbitration).
     - arbitration test, corrupted sequence with bad FCS then good copies (unit_wt_arb)
   * - RC-2
     - A story latches the old rule bank, a commit of new rules and a new
       template lands before its order is due, and the order goes out with
       the new template, selling where the headline said buy.
     - high
     - The template version is latched at the header with the image, map
       and rule versions, and stories in flight and queued orders count
       as users of it.
     - order unit test, template version latched at story start (unit_wt_ord)
   * - RC-3
     - With 64-byte headlines, story 1's cut further order is replayed
       just as story 3's first order falls due. A replay could not be cut,
       so story 3 left 12 cycles late although its first order was 20
       cycles after story 2's. A full queue of further orders could also
       drop a first order.
     - high
     - Eight of the 32 queue entries are kept for first orders. Letting a
       due first order cut a replay was tried and withdrawn, because it
       let a further order be cut without bound (DR-4). A first order that
       meets a replay is flagged late with its delay, as in DR-5.
     - order unit test, first order meeting a protected replay (unit_wt_ord); uc1_replay (make test)
   * - RC-4
     - A copy with a bad FCS fires a one-shot rule, its order is dropped
       and the sequence reverts, but the rule stays disarmed, so the good
       copy from the other line, 300 cycles behind, sends nothing.
     - high
     - A one-shot rule whose order is cut or dropped for a bad FCS is
       re-armed within three cycles of the retraction, before any gap fill
       of that sequence can fire.
     - rule test, re-arm pulse (unit_wt_rule); order unit test, retraction re-arms (unit_wt_ord)
   * - RC-5
     - With 16-byte headlines the 4-bit story slot wraps in 228 cycles
       while a story's 20 orders are still queued. A bad FCS on the story
       that reuses the slot drops the earlier story's good orders, and the
       per-story cap count is shared the same way.
     - high
     - Each queued order carries its 8-bit story number and whether its
       verdict has arrived, and a verdict acts only on orders of its story
       that still await one. The cap count lives until the story's last
       order has left. The 8-bit number would alias the same way after 256
       stories, so an order or fire record 96 or more stories behind the
       newest is dropped with a record before its number comes round.
     - order unit test, verdict after slot reuse and story age under a long stall (unit_wt_ord); uc1_wrap (make test)
   * - RC-6
     - A line reset during a table load flushes the crossing. The host goes
       on streaming, and the commit queued before the reset activates an
       image whose lost bucket entries still hold an older image.
     - critical
     - After any reset the loader discards table and commit records until
       the host writes RESUME, which it does after stopping and draining
       its table channel.
     - register test, line reset halfway through a load (unit_wt_csr)
   * - PT-1
     - The FIFO data ports h2c1 to h2c3, c2h2 and c2h3 were 64 bits wide
       at 250 MHz, which carries 2 GB/s a port. With every channel running
       the top level measured H2C 7.33 and C2H 4.90 GB/s, so the use case 5
       target of 6.80 GB/s could not be met at the ports although the
       engine reached it at its transaction interface.
     - high
     - The FIFO ports are 256-bit ``wt_fifo_t`` ports, one beat a cycle.
       H2C channels realign read data into buffer order as it enters a
       two-bank FIFO, and C2H channels pack port beats into host-address
       order at any buffer address, both at one beat a cycle with no gap
       at a descriptor, buffer or 4 KB boundary. H2C1 to H2C3 hold 16 KB
       of read data, enough for one channel alone at 1 us read latency,
       and descriptor fetches are picked ahead of other requests so the
       deeper FIFOs cannot starve another ring (interface specification,
       DMA channels).
     - DMA unit test, all channels and H2C1 or C2H2 alone with unaligned buffers (unit_wt_dma_perf, unit_wt_dma_perf_h2c1, unit_wt_dma_perf_c2h2); top level, every channel, one port alone, unaligned buffers and odd lengths (top-uc5_throughput, top-uc5_throughput_h2c1, top-uc5_throughput_c2h2, top-uc5_unaligned)
   * - TC-1
     - The receivers added checksum bytes straight from ``rx0_tdata`` and
       ``rx1_tdata`` after the port's input delay. The full-size synthesis
       missed the line clock by 180 ps on that part.
     - high
     - Every input of an rx port goes into a register before any logic.
       The receiver parses and decides on that register, so a beat still
       leaves it two cycles after the port and no cycle of the latency
       budget is used (interface specification, Frames).
     - receive test, port register and filter copy cycle (unit_wt_rx); every top-level test with its RESULT lines unchanged (make test); make synth
   * - TC-2
     - ``rx_tready`` was ``ready && rst_n``, a combinational path from the
       reset port to an output port. The layout missed setup and hold on
       it, and no layout setting can close such a path.
     - high
     - ``rx_tready`` is the output of a register that the reset clears.
       ``make elab`` fails on any combinational path from an input port to
       an output port of the design or of a unit.
     - make elab (port-path check); top level, MACs that see ``tready`` a cycle late under random line resets (top-uc2_rx_ready)
   * - TC-3
     - The ``link`` sideband reached the DMA tag entries and the
       ``credit`` input the C2H write-request load in one host cycle
       (full-size synthesis -187 ps).
     - high
     - ``link`` and ``credit`` enter registers at the DMA unit's
       boundary. The requester subtracts the requests of the cycles that
       the registered credits cannot show yet, so it never overruns the
       controller's credits (interface specification, Credits and link).
     - DMA unit and engine tests, credits seen late and returned one at a time (unit_wt_dma, unit_wt_dma_engine); make synth TOP=wt_dma
   * - TC-4
     - The order unit took verdicts, fire vectors and queue heads through
       its order pick to the order records in one cycle, over nets of high
       fan-out, and missed the line clock by 222 ps alone.
     - high
     - The fire vectors and queue heads are registered before the pick,
       each candidate's outcome is worked out a cycle ahead, heads of high
       fan-out are kept in copies, and the late verdicts act only on the
       final select. Every output keeps its cycle.
     - order unit test (unit_wt_ord); top level, every use-case test with its RESULT lines unchanged (make test); make synth TOP=wt_ord
   * - TC-5
     - A halting channel withdrew the beat presented on its H2C port,
       which AXI4-Stream forbids, and a packet cut by the halt stayed open
       downstream.
     - high
     - A presented beat holds until it is taken in every state. An open
       packet is closed by one beat with ``last`` and ``user`` set, and no
       byte of a failed read reaches the port (interface specification,
       Port hold rule).
     - the top-level H2C sink in every test, with ready held low across the halt in top-uc5_fault_poison; planted fault M49; DMA unit tests (unit_wt_dma, unit_wt_dma_chan)
   * - TC-6
     - The order unit drove ``ord_tdata`` from its output buffer through a
       three-level select on the read index, and ``busy`` through an OR over
       the fire vectors of its expanders. The unit's clock tree spreads from
       309 ps to 560 ps while the port clock has one latency, and its layout
       missed setup by 70 ps and hold by 79 ps on paths that end at its
       output ports.
     - high
     - Every output of the order unit is the output of a register. The
       presented beat is a register loaded with the next head of the output
       buffer and held unchanged while ``ord_tready`` is low. The queue and
       the stream work out ``busy`` for the next cycle from the state they
       load, and the unit registers it. Every output keeps its cycle.
     - order unit test with the port beat, valid and busy assertions (unit_wt_ord); top level, uc1_directed, uc1_random, uc1_tready, uc1_errors, uc3_rules, uc3_kill_reg, uc4_template and uc4_apply_settings with their RESULT lines unchanged; make elab (one start point for each output bit of wt_ord); make synth TOP=wt_ord; make gate-sim TOP=wt_ord; make pnr TOP=wt_ord, which meets setup at both corners and misses hold at the fast corner on the output ports
   * - TC-7
     - The full-size synthesis missed the line clock by 85.5 ps on ideal
       clocks, in the order unit alone. An expander selected its next fire
       vector over a net of fan-out 242 and then searched the vector's
       rules for the lowest one in a chain of about 12 gates, and the due
       test of the start decision subtracted each candidate's stamp from
       the time base in a ripple of about 12 full adders.
     - high
     - The next vector is selected by registers set a cycle ahead, and
       each waiting vector keeps its lowest rule, found by the intake, so
       no search follows the select. The rule after the current one is
       searched, and its map entries read, in groups of 16 rules. The
       stream takes the cycle count from a register of its own, and the
       due test, the delays, the story ages and the first-soon tests use a
       difference of log depth. Every output keeps its cycle.
     - order unit test with assertions that compare each select, kept rule, split and difference with its plain form (unit_wt_ord); top level, uc1_directed, uc1_random, uc1_tready, uc1_errors, uc3_rules, uc3_kill_reg, uc4_template and uc4_apply_settings with their RESULT lines unchanged; make synth TOP=wt_ord; make synth
   * - TC-8
     - The full-size synthesis then missed the line clock by 313 ps on
       ideal clocks in the receivers. The VLAN flag drove some 80 loads,
       and through it the UDP header position fed the checksum's pair
       masks and a four-word ripple add, and the two adds of the headline
       bounds, in one cycle.
     - high
     - The UDP header position and its two offsets are registers written
       from the next values of the VLAN flag and the IHL, and an
       assertion compares them with the sum in every cycle. The pair masks
       of the checksum are registered and the four words added a cycle
       later, so the header checksum is complete one cycle before the beat
       that decides the header. Every output keeps its cycle.
     - receive test with the position assertion (unit_wt_rx); top level, uc1_directed, uc1_errors, uc2_lines, uc2_rx_ready and uc2_counter_carry; the former RTL proved equal to the new netlist at both lines; make synth TOP=wt_rx; make synth
   * - TC-9
     - The full-size synthesis then missed the line clock by 7.0 ps on
       ideal clocks at the expander's split register. The intake searched
       the fire vector for its lowest rule and then searched what was left
       for the next one, and the whole-design run built the two prefix ORs
       over 256 rules as a chain of some 25 AND gates, where the unit run
       alone built a tree.
     - high
     - The lowest and second lowest rules, their map entries and the
       rules left are found by a tree written out in the RTL, in groups of
       8 rules joined pair by pair over five levels, and every level is a
       named signal with the keep attribute, so synthesis cannot fold the
       levels into a chain. The
       second lowest comes out of the same tree, so no search follows
       another. Every output keeps its cycle.
     - formal proof of the tree against the plain searches for every rule set, bank and map (make formal-wt_ord_lowest); order unit test with assertions that compare the tree with the plain forms (unit_wt_ord); top level, the ten uc1 tests, uc3_rules, uc4_template and uc4_apply_settings with their RESULT lines unchanged; make synth TOP=wt_ord; make synth
   * - TC-10
     - The full-size synthesis then missed the host clock by 7.4 ps on
       ideal clocks at the C2H3 write request. A completion's length
       checks in stage 2 (an add, a shift and two compares on the header)
       decide its error, the error blocks its channel in the requester in
       the same cycle, and the requester's pick reaches every channel as
       its grant, which loaded the request's 84 bits. The C2H status
       address also ran a carry from the job's index through all 64 bits.
     - high
     - Stage 1 does the header arithmetic of a completion part and
       registers it, so stage 2 keeps only the compares with the tag
       entry. The free-tag flag is a register written from the next tag
       table. Every channel loads the address, length and byte enables of
       its next read or write from its own registers in each cycle in
       which it presents no request, so the grant no longer reaches
       them. The status slot's upper 44 address bits
       are selected by the carry of a 20-bit add. An error still blocks
       its channel in its own cycle, and every output keeps its cycle.
     - DMA unit tests with their logs unchanged (unit_wt_dma*); top level, the uc5 tests with their logs unchanged; formal-wt_dma_eng; make synth TOP=wt_dma; make synth; make eqcheck TOP=wt_dma; make pnr TOP=wt_dma; make eqcheck-routed TOP=wt_dma
   * - TC-11
     - A second full-size run of that RTL, with only the ID value
       changed, then missed the line clock by 45.6 ps on ideal clocks at
       the dispatcher's depth-2 partial counts. The refresh after a
       table write selected the written row and base out of 128 by its
       refresh registers, which synthesis merged with the rule unit's
       copy of the table write bus, and counted and added in the same
       cycle, behind select nets of fan-out 18 to 67.
     - high
     - The written row and its base are taken into registers with the
       table write, from the written word and the stored row, so the
       refresh counts and adds from registers of its own and no row
       select comes before the counts. The partial counts are written in
       the same cycle as before, and an assertion compares the taken row
       with the stored one.
     - dispatcher and equalizer test with the new assertion (unit_wt_dispeq); formal-wt_disp and formal-m16; planted fault M18; top level, every test of make ci; make synth; make eqcheck TOP=wt_disp; make pnr TOP=wt_disp
   * - TC-12
     - The next full-size run then missed the line clock by 41.3 ps on
       ideal clocks in the arbiter's event queue. The room for the
       cycle's events was the depth less the fill, the events were taken
       one by one against it, and each slot was the head plus the fill
       plus the events taken ahead. Two adds and a serial count came
       before write enables of fan-out 106 to 121.
     - high
     - The tail (head plus fill) and the free space are registers. An
       event is taken when fewer valid events than the room stand ahead
       of it, and goes to the tail plus that count, so neither the slots
       nor the compares wait on the fill or on earlier compares. The
       count of events ahead is as wide as the larger of the source
       count and the room, so it cannot wrap at any size. An assertion
       compares the tail and the free space with the fill in every
       cycle, and every output keeps its cycle.
     - arbiter test with the new assertion (unit_wt_arb); formal-wt_arb; top level, every test of make ci; make synth; make eqcheck TOP=wt_arb; make pnr TOP=wt_arb
