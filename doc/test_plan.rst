Test plan
=========

Walleye-T2T is tested at two levels. Unit testbenches check the hardest
units alone, and the top-level tests run ``wt_top`` in the C++ harness
against the transaction-level reference model, cycle by cycle on the order
port and record by record on the event log. For each use case of the
requirements and for the resets we list the scenarios that must be seen, the
top-level test meant to reach each one, and the cover point that shows it
was reached.

How points are counted
----------------------

The harness counts the points of a run after the model has run on every
line epoch, and prints one line per point it hit, ``COVER <point> <count>``,
before the test's PASS or FAIL line. A point is counted from what the harness
observed wherever the ports show it:

- order bytes on the port (latency from the trigger time patched at byte 0)
- event records read from the event window or from the C2H0 ring
- counters read over BAR0 at the end of the run
- captures, halted-channel status and table loads seen by the host model

Where a point is a model fact, for example that two first orders were due in
one cycle, it is counted from the model's own orders, stories and events of
the epoch. In a passing test the model's order stream, event records and
counters equal the DUT's, so these facts hold for the DUT wherever the ports
show them. Keyword hits are the exception: the model checks them against
brute-force search, and the DUT shows them only through the orders and
records they cause. The last column of each table names the source.

``make top-cover`` reads the logs of the top-level tests, prints the table of
points with their counts and the tests that hit them, and fails when a point
of this plan is hit by no passing test. Points listed under "Points not
reached" are reported as excluded, with their reason, and do not fail it.
Logs of failing tests are not counted. The target needs the logs of every
top-level test in the build folder, so it runs after ``make top-test`` and
fails when a log is missing.

Use case 1, fire at fixed latency
---------------------------------

A first order must leave exactly N = 80 line cycles after the beat that
carries its keyword's last byte, whatever the position of the keyword, the
length of the headline, the number of hits and the load on both lines and on
the host path. We need the directed keyword positions of the requirements,
both lines at line rate, and the two ways a first order can be flagged late.
Further orders of one fire record leave back to back in rule order.

.. list-table::
   :header-rows: 1
   :widths: 28 40 18 14

   * - point
     - scenario
     - test
     - counted from
   * - ``uc1.first_exact``
     - a first order starts exactly N cycles after its trigger beat
     - every test, uc1_random
     - order port
   * - ``uc1.first_late_collision``
     - a first order is flagged late because another first order or the
       replay holds the stream
     - uc1_directed, uc1_replay
     - order port
   * - ``uc1.first_late_tready``
     - a first order is flagged late because ``ord_tready`` was low
     - uc1_tready, uc1_wrap
     - order port
   * - ``uc1.two_first_due_one_cycle``
     - two first orders of the two lanes are due in one cycle
     - uc1_directed
     - model
   * - ``uc1.further_order``
     - a further order of a story starts
     - uc1_replay, uc3_rules
     - order port
   * - ``uc1.further_back_to_back``
     - two orders of one fire record start back to back in rule order
     - uc3_kill_reg, uc1_replay
     - model
   * - ``uc1.keyword_16_symbols``
     - a 16-symbol keyword hits
     - uc1_directed
     - model
   * - ``uc1.keyword_on_last_symbol``
     - a keyword ends on the last symbol of a whole headline
     - uc1_directed
     - model
   * - ``uc1.keyword_across_window``
     - a keyword starts in one 16-symbol window and ends in the next, so
       only the warm-up of the later window finds it
     - uc1_directed
     - model
   * - ``uc1.overlapping_keywords``
     - two different keywords overlap in one headline
     - uc1_directed, uc1_random
     - model
   * - ``uc1.hits_16_one_cycle``
     - 16 keyword hits are released in one cycle
     - uc1_directed
     - model
   * - ``uc1.both_lines_one_cycle``
     - both rx ports accept a beat in the same cycle
     - uc1_random, uc2_lines
     - rx ports
   * - ``uc1.first_exact_with_dma``
     - a first order leaves exactly at N while the DMA channels run
     - uc5_dma
     - order port

Use case 2, survive the lines
-----------------------------

Both lines carry the same feeds. The first copy of each sequence wins, later
copies are dropped at their headers, gaps are reported and a gap fill from
the other line is scanned like any other story. A bad FCS after an order
started cuts it on the stream with ``tuser``, and a bad FCS after an order is
complete logs it as unretractable. Frames that fail a check are counted and
dropped.

The harness checks the AXI4-Stream rule at both rx ports in every test: a
beat transfers only with ``tvalid`` and ``tready`` high, and the MAC holds a
refused beat unchanged. uc2_rx_ready drives both lines at line rate with
MACs that see ``tready`` a cycle late and resets each line at random cycles,
in mid-frame and between frames, so beats wait at the port while ``tready``
is low. It checks RX_FRAMES and FCS_BAD against the frames transferred
before each reset. uc2_line_idle leaves line 0 idle for 32,800 line cycles,
more than half the range of the 16-bit stamp, while line 1 carries stories.
uc2_counter_carry loads a value just below 2^32 into the low half of
RX_FRAMES0 from the testbench 32 times and reads the counter through BAR0,
whole and in halves, across the carry. A frame is counted in the fourth
line cycle after its ``tlast`` transferred, so every BAR0 read of a frame
counter must return a value between the counts due in the cycle of its
request and in the cycle of its completion. Because that window spans about
16 line cycles, the probe also reads the low half of both RX_FRAMES counters
in every line cycle of uc2_counter_carry, and each value must be exactly the
count due in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 40 18 14

   * - point
     - scenario
     - test
     - counted from
   * - ``uc2.duplicate``
     - a header is dropped as a duplicate
     - uc2_lines, uc1_random
     - counter
   * - ``uc2.stale``
     - a header is dropped as stale
     - uc1_errors
     - counter
   * - ``uc2.gap``
     - a ``GAP`` record reports a run of missing sequences
     - uc2_lines, uc1_errors
     - event record
   * - ``uc2.gap_fill_other_line``
     - a story wins whose sequence the other lane reported in a ``GAP`` or
       ``REVERT`` record
     - uc2_lines, uc1_errors
     - model
   * - ``uc2.gap_fill_mid_story``
     - such a gap fill arrives while a story of the other lane is still
       being received
     - uc2_lines
     - model
   * - ``uc2.provisional_story``
     - a header above the window, or one that meets the first header of
       its feed, wins into a provisional entry
     - uc1_errors
     - model
   * - ``uc2.fcs_bad``
     - a frame ends with a bad FCS
     - uc1_errors, uc2_lines
     - counter
   * - ``uc2.revert``
     - a window story with a bad FCS and no complete order is reverted
     - uc1_errors
     - event record
   * - ``uc2.retracted_on_stream``
     - an order is cut by a bad FCS while on the stream
     - uc1_errors, uc2_lines
     - model
   * - ``uc2.retracted_dropped``
     - a queued order of a story with a bad FCS is dropped as ``RETRACTED``
     - uc1_replay, uc1_wrap
     - model
   * - ``uc2.unretractable``
     - a complete order of a story with a bad FCS is logged
       ``UNRETRACTABLE``
     - uc1_errors, uc2_lines
     - event record
   * - ``uc2.trunc``
     - a winning story's frame ends before its headline does
     - uc1_trunc, uc1_errors
     - event record
   * - ``uc2.drop_filter``
     - a frame is dropped by the EtherType, protocol or multicast filter
     - uc1_errors
     - counter
   * - ``uc2.drop_header``
     - a frame is dropped by an IPv4, UDP length or message header check
     - uc1_errors
     - counter
   * - ``uc2.drop_runt``
     - a frame ends inside its message header
     - uc1_errors
     - counter

Use case 3, rules and throttles
-------------------------------

Rules combine required and excluded keywords with a category mask, fire on
match or at headline end, and are one-shot or re-arming. Orders are bounded
by the per-story and per-second caps, by the 32-entry queue and its expanders,
by story age and by the kill switch from the pin or the KILL register.

.. list-table::
   :header-rows: 1
   :widths: 28 40 18 14

   * - point
     - scenario
     - test
     - counted from
   * - ``uc3.rule_and``
     - an on-match rule with two or more required keywords starts an order
     - uc3_rules
     - model
   * - ``uc3.rule_not``
     - a rule with an excluded keyword starts an order
     - uc3_rules
     - model
   * - ``uc3.rule_at_end``
     - an at-end rule with required keywords starts an order
     - uc3_rules, uc1_trunc
     - model
   * - ``uc3.rule_at_end_category_only``
     - an at-end rule with no required keyword fires on category alone
     - uc3_rules
     - model
   * - ``uc3.rearming_rule_again``
     - a re-arming rule starts orders for two stories
     - uc3_rules
     - model
   * - ``uc3.one_shot_rule_again``
     - a one-shot rule starts orders for two stories, armed again in between
     - uc4_image, uc5_image
     - model
   * - ``uc3.one_shot_rearmed_by_retraction``
     - a one-shot rule fires again after its order was retracted
     - uc3_rules
     - model
   * - ``uc3.cut``
     - a further order is cut for a first order (``CUT``)
     - uc1_replay
     - event record
   * - ``uc3.replay_sent``
     - a cut order is sent again whole as the replay
     - uc1_replay
     - model
   * - ``uc3.queue_full``
     - an order or fire record is dropped as ``QUEUE_FULL`` because the
       queue or an expander is full
     - uc1_replay
     - model
   * - ``uc3.story_age_drop``
     - an order is dropped as ``QUEUE_FULL`` because its story is 96 or
       more stories old
     - uc1_wrap
     - model
   * - ``uc3.cap_story``
     - an order is dropped by the per-story cap
     - uc3_rules
     - event record
   * - ``uc3.cap_second``
     - an order is dropped by the per-second cap
     - uc6_stamps
     - event record
   * - ``uc3.kill_pin``
     - an order is dropped or cut after the ``kill`` pin rises
     - uc3_rules
     - event record
   * - ``uc3.kill_register``
     - an order is dropped or cut after a KILL register write
     - uc3_kill_reg
     - event record
   * - ``uc3.kill_cut_on_stream``
     - the kill switch cuts an order on the stream
     - uc3_rules, uc3_kill_reg
     - model

Use case 4, reconfigure without a gap
-------------------------------------

Table loads and commits land during traffic. Every story is scanned wholly
by the image latched at its header, and every order of a story, replays
included, uses the story's template version. We count commits that land
while stories and orders of the old versions are still in flight.

A probe bound into the line-side loader tells the harness the cycle in
which each commit and each ARM write is applied, and the model applies them
in exactly that cycle. A story counts as in flight when its header was
decided before the apply cycle and its last release comes after it, and an
order counts as queued when it was created before the apply cycle and
started after it. The header points count the model's stories whose header
was decided in the cycle before, of or after an apply cycle. The ARM point
counts releases of a one-shot rule's keyword, after the rule was cleared, in
the first fire cycle that sees the ARM write that sets it again.

.. list-table::
   :header-rows: 1
   :widths: 28 40 18 14

   * - point
     - scenario
     - test
     - counted from
   * - ``uc4.reload_committed``
     - a reload of the tables is committed during traffic
     - uc4_reload
     - BAR0 read
   * - ``uc4.load_committed``
     - a load of other tables is committed during traffic
     - uc4_image, uc4_map, uc4_template
     - model, BAR0 read
   * - ``uc4.commit_story_in_flight``
     - a commit lands while a story decided before it still has releases
       to come
     - uc4_image
     - model, BAR0 read
   * - ``uc4.commit_order_queued``
     - a commit lands while an order created before it has not started
     - uc4_template, uc5_template
     - model, BAR0 read
   * - ``uc4.line_reset_during_load``
     - a line reset comes in the middle of a table load
     - uc4_reload
     - harness
   * - ``uc4.header_before_apply``
     - a header is decided in the cycle before a commit's apply cycle
     - uc4_apply
     - model, probe
   * - ``uc4.header_at_apply``
     - a header is decided in a commit's apply cycle
     - uc4_apply
     - model, probe
   * - ``uc4.header_after_apply``
     - a header is decided in the cycle after a commit's apply cycle
     - uc4_apply
     - model, probe
   * - ``uc4.arm_release_at_apply``
     - a release of an ARM-armed rule's keyword comes in the first fire
       cycle that sees the ARM write
     - uc4_apply
     - model, probe

Use case 5, host path
---------------------

Tables load over H2C0, event records leave over C2H0 and headline captures
over C2H1 while the host model reorders, splits, delays and poisons
completions and lets reads time out. A channel halted by a completion error
must not disturb any other channel, and each direction must sustain 85 % of
8 GB/s at 1 us read latency.

The fault cases (uc5_fault_*) run the traffic of uc1_directed with every
channel busy and spoil one data read of H2C1 and one of H2C2 each. The host
model holds the channel's other reads back once the fault has acted, until
STATUS reads as draining, so the drain is seen with tags in flight. Every
test checks that:

- the channel reads as halted with its cause only when none of its reads
  can still be live (each was answered whole, ended by its fault, or is old
  enough to have timed out), with no tags in flight, and issues no read
  later than 20 host cycles after the completion, timeout or ABORT write
  that stopped it;
- the port of the channel never presents a byte of the spoiled read or
  descriptor or beyond it, and every other channel's port data and host
  buffers are byte-exact;
- every read was completed or timed out, no part was sent twice, and TAGS
  shows no live tag at the end;
- CPL_DROPPED, TIMEOUTS and POISONED equal the host model's counts;
- the channel's MSI-X vector, with a count threshold of 1 and no other
  event, is sent exactly once, when none of its reads can still be live;
- the first orders equal the model's figures for the same traffic without
  host faults (``fault_free`` of the case).

The H2C sink of every test checks the port hold rule on H2C1 to H2C3: a
presented beat stays unchanged until it is taken, no byte at or past the
failed read is taken, and an open packet of a stopped channel is closed by
exactly one beat with ``data`` zero, ``keep`` all ones, ``last`` and
``user``, after which nothing is taken. uc5_fault_poison holds ready low on
both spoiled ports until the channels read as halted. On a port held this
way, the host model answers a read whose fault acts on arrival (poisoned
data, UR, CA, a wrong byte count or lower address) only 100 host cycles
after the channel's earlier data reads have completed or timed out. The
H2C channels read ahead 16 descriptors, so without this delay the faulted
completion could arrive first, the channel would stop with nothing on the
port and the hold rule at the halt would go untested. The sink fails the
test when no beat was on the port as the fault acted. The C2H sources of
the harness are held to the same rule.

The restart cases (uc5_h2c_restart, uc5_h2c_restart_timeout and
uc5_h2c_restart_descriptor) halt all three H2C FIFO channels, one cause
each, so that between them every cause from 1 to 7 is seen. Once a channel
reads as halted, the host writes CLEAR with RUN low, moves HEAD past the old
descriptors, posts new ones and sets RUN again. Each test checks that:

- STATUS reads idle with cause 0 and no tags after CLEAR, and HEAD reads
  back the value written while the channel is idle;
- where ready was held low over the halt, the held beat is taken first and
  the closing beat is on the port in the next cycle, including a port whose
  ready stays low until after RUN is set again;
- the first beat presented after RUN is the first beat of the first new
  descriptor, it comes only after the closing beat of an open packet, and
  every byte of the new stream follows in order with no byte of the failed
  read;
- the channel reads as running with cause 0 and no tags at the end, and
  its MSI-X vector was sent once, for the halt.

uc5_c2h_runclear clears RUN on C2H2 while its port FIFO holds beats that
no fetched buffer can take, with a beat of illegal keep behind them. The
channel has no descriptor, so nothing it holds can go anywhere. STATUS
must read idle with cause 0 and no tags within the bound of the case and
then stay idle, ready must stay low from the illegal keep on, and nothing
may be written for the channel (no data, status or head write-back). The
host then posts buffers and sets RUN, and the channel must write back the
stream up to the illegal keep and halt with cause 8, with no byte past it
written back. A channel that stays draining fails the test at the bound, so
the run ends on its own. uc5_c2h_runclear_ahead runs the same case and also
requires every byte ahead of the illegal keep to be written back before the
halt, as the specification's section "DMA registers" states for the run
after the drain.

uc5_continuity counts idle port cycles that the FIFO sizes rule out. An H2C
port's ready is held low until its FIFO must be full, and then the port must
give a beat in every cycle for the bytes it holds, across descriptor, buffer
and 4 KB boundaries with descriptors back to back. A C2H port must keep
ready high for the first FIFO-size bytes of a burst into an empty FIFO.

The stream cases hold the FIFO ports to the figures that the specification
gives for a port alone, over the whole stream, with each port run after the
other. uc5_c2h_stream sends 96 KB a port in bursts of 24 KB into 1 KB
buffers at any address without WB_EN, and uc5_c2h_stream_800 sends 64 KB a
port in bursts of 16 KB into 800-byte buffers with WB_EN
(uc5_c2h_stream_800_nowb without it). Every cycle in which the source
presents a beat and ready is low fails the test.
uc5_h2c_stream reads 96 descriptors of 800 bytes at any address on each
H2C port, and each time the channel has read ahead as far as it can, ready
rises and the next 16 KB must be taken one beat a cycle, the bytes read
after ready rose included. uc5_h2c_stream_quota does the same with QUOTA at
32 and windows of 24 KB, once the table load and the records are done.

uc5_msix programs the MSI-X table over BAR0 and checks every message's
address and data against it. Each message must follow on RQ the head
write-backs of at least its count threshold of events since the earlier
messages of its vector. For a time threshold it must follow an event by at
least the threshold less one tick (TICK is 100 host cycles in this case),
and every such event must be followed by a message. A vector
masked in its entry must show in the PBA and be sent on unmask. After the
function mask of the link rises, at most one message, committed before it,
may still leave until the mask clears. Vector 8 is sent at least once and no
more often than the error and gap records read.

.. list-table::
   :header-rows: 1
   :widths: 28 40 18 14

   * - point
     - scenario
     - test
     - counted from
   * - ``uc5.table_load_h2c0``
     - a table load and its commit record arrive over H2C0
     - uc5_dma
     - host model
   * - ``uc5.event_record_c2h0``
     - event records are written to host memory over C2H0
     - uc5_dma
     - host model
   * - ``uc5.capture_record``
     - a capture record is written over C2H1
     - uc5_dma
     - host model
   * - ``uc5.capture_truncated``
     - a capture record of a truncated headline
     - uc5_capture
     - host model
   * - ``uc5.capture_fcs_bad``
     - a capture record with the FCS bad bit
     - uc5_capture
     - host model
   * - ``uc5.capture_dropped``
     - capture records are dropped and counted with capture on
     - uc5_dma
     - counter
   * - ``uc5.dma_timeout``
     - a channel halts with cause timeout
     - uc5_dma, uc5_host_reset
     - channel STATUS
   * - ``uc5.dma_poisoned``
     - a channel halts with cause poisoned
     - uc5_dma, uc5_fault_poison
     - channel STATUS
   * - ``uc5.late_completion``
     - a completion part arrives after its read timed out
     - uc5_fault_late
     - host model
   * - ``uc5.late_in_quarantine``
     - a late part arrives inside the quarantine of its tag index and is
       dropped
     - uc5_fault_late
     - host model, counter
   * - ``uc5.late_after_reissue``
     - a late part arrives after its tag index was issued again and is
       dropped
     - uc5_fault_late
     - host model, counter
   * - ``uc5.host_reset_with_dma``
     - a host reset while the channels run
     - uc5_host_reset, uc5_host_reset2
     - host model
   * - ``uc5.throughput_window``
     - the FIFO ports stay busy over the measured throughput window
     - uc5_throughput, uc5_throughput_h2c1, uc5_throughput_c2h2
     - host model
   * - ``uc5.dma_ur``
     - a channel halts with cause UR
     - uc5_fault_ur
     - channel STATUS
   * - ``uc5.dma_ca``
     - a channel halts with cause CA
     - uc5_fault_ur
     - channel STATUS
   * - ``uc5.dma_malformed``
     - a channel halts with cause malformed completion
     - uc5_fault_malformed
     - channel STATUS
   * - ``uc5.malformed_byte_count``
     - a completion's byte count does not fit its read
     - uc5_fault_malformed
     - host model
   * - ``uc5.malformed_lower_addr``
     - a completion's lower address does not fit its read
     - uc5_fault_malformed
     - host model
   * - ``uc5.dma_halt_after_drain``
     - a channel in error or abort reads as draining with tags in flight,
       then as halted
     - uc5_fault_ur, uc5_fault_abort
     - channel STATUS
   * - ``uc5.dma_abort``
     - a channel halts with cause abort
     - uc5_fault_abort
     - channel STATUS
   * - ``uc5.dma_descriptor_error``
     - a channel halts with cause descriptor error
     - uc5_fault_abort
     - channel STATUS
   * - ``uc5.dma_port_keep``
     - a C2H FIFO channel halts with cause port keep error
     - uc5_keep_error
     - channel STATUS
   * - ``uc5.msix_message``
     - an MSI-X message is written
     - uc5_msix
     - host model
   * - ``uc5.msix_coalesced``
     - one MSI-X message covers more than one counted event
     - uc5_msix
     - host model
   * - ``uc5.msix_time_threshold``
     - a vector is sent by its time threshold
     - uc5_msix
     - host model
   * - ``uc5.msix_entry_unmask``
     - a vector pending under its entry mask shows in the PBA and is sent
       when the entry is unmasked
     - uc5_msix
     - host model, PBA
   * - ``uc5.msix_function_unmask``
     - a vector held by the function mask is sent when the mask clears
     - uc5_msix
     - host model
   * - ``uc5.msix_halt``
     - a channel's halt is signalled by its MSI-X vector
     - uc5_fault_ur
     - host model

Use case 6, timestamps
----------------------

Every event record carries stamps exact to the line cycle. The harness time
source puts a second boundary inside the traffic, and some cases step the
ToD forward.

.. list-table::
   :header-rows: 1
   :widths: 28 40 18 14

   * - point
     - scenario
     - test
     - counted from
   * - ``uc6.records_matched``
     - an event record matches the model's record, stamps included
     - every test
     - event record
   * - ``uc6.second_boundary``
     - orders start on both sides of a second boundary
     - uc6_exact, uc1_random
     - event record
   * - ``uc6.order_across_second``
     - an order is triggered in one second and starts in the next
     - uc6_exact
     - event record
   * - ``uc6.tod_step``
     - an order starts after a forward ToD step
     - uc6_stamps, uc6_exact
     - event record

Resets
------

Each domain is reset alone in mid-traffic, and the first access after each
reset is checked. rst_values reads every register of the register header
after power-up, after a line reset alone and after a host reset alone,
with every writable register set to another value before each reset, and
compares each with its reset value in the header. A line reset cuts what is on the order port, which then
shows the error beat before any order. A host reset leaves the line path
firing.

.. list-table::
   :header-rows: 1
   :widths: 28 40 18 14

   * - point
     - scenario
     - test
     - counted from
   * - ``rst.first_access_power_up``
     - a BAR0 read in the first host cycle out of reset
     - every test
     - BAR0 read
   * - ``rst.first_access_line_reset``
     - a BAR0 read of a line register as soon as the line domain is out of
       reset
     - uc1_line_reset, rst_line_order
     - BAR0 read
   * - ``rst.first_access_host_reset``
     - a BAR0 read in the first host cycle after a host reset
     - uc1_host_reset, rst_host_traffic
     - BAR0 read
   * - ``rst.line_reset_mid_frame``
     - a line reset while a frame is on an rx port
     - uc1_line_reset
     - rx ports
   * - ``rst.line_reset_mid_order``
     - a line reset while an order is on the order port
     - rst_line_order
     - order port
   * - ``rst.error_beat``
     - the error beat is the first beat after a line reset
     - rst_line_order, uc1_line_reset
     - order port
   * - ``rst.rx_beat_first_ready_cycle``
     - an rx beat is accepted in the first cycle ``tready`` is high after a
       line reset
     - rst_line_order
     - rx ports
   * - ``rst.line_reset_record``
     - a ``LINE_RESET`` record is read in a run with a line reset in
       mid-traffic
     - uc1_line_reset
     - event record
   * - ``rst.treset``
     - ``TRESET`` counts line resets in a run with a line reset in
       mid-traffic
     - uc1_line_reset
     - counter
   * - ``rst.host_reset_orders``
     - orders start while the host domain is in reset
     - rst_host_traffic, uc1_host_reset
     - model

Errors and the event path
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 40 18 14

   * - point
     - scenario
     - test
     - counted from
   * - ``err.bar0_unsupported``
     - unsupported BAR0 reads complete with UR and a bad write sets
       BAD_ACCESS
     - uc1_errors
     - BAR0 read
   * - ``err.events_dropped``
     - event records are dropped and counted
     - uc1_host_reset
     - counter
   * - ``err.late_hit``
     - a ``LATE_HIT`` record
     - none
     - event record
   * - ``err.no_context``
     - a ``NO_CONTEXT`` record
     - none
     - event record

Scenarios without a cover point
-------------------------------

The specification makes these cases distinct, and the harness does not count
them yet. They are checked where a test happens to reach them, but nothing
shows that one did:

- the placement of a provisional entry into the window, and a header
  dropped as ``STALE`` for a busy provisional entry
- a table write aimed at a shadow copy in use, which must wait
- a COMMIT write while a commit is pending (COMMIT_OVERRUN), and an H2C0
  commit record that waits behind a pending commit
- a capture record cut by a crossing reset while on C2H1
- a KILL clear while the pin is high, and ARM writes that meet a fire
- a cut for a first order and a kill cut on one beat, and an FCS cut and a
  kill cut on one beat

Points not reached
------------------

These points are in the plan but no top-level test reaches them yet. The
cover check reports them as excluded instead of failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - point
     - reason
   * - ``err.late_hit``
     - The latency budget rules out late hits, so a record marks a design
       fault. A test would need a design weakened to miss its budget.
   * - ``err.no_context``
     - The latency budget rules out dropped windows, so a record marks a
       design fault, as for ``err.late_hit``.

Results
-------

Every figure below was measured by the make target named in its row, on the present RTL unless the
row says otherwise. The README's results table sets the figures that decide the
release against the targets of the requirements. Runs outside
CI mostly shared the machine with other jobs, so their run times are long and vary.

Tests and checks
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - case
     - result
     - make target
   * - CI run, ``.ci/run`` on a clean clone with an empty HOME, on a machine of eight cores and 23
       GB with no other large job
     - passes in 29 min 1 s: lint (156 s), elab with the port-path check (59 s), coverage of every
       test with the scan-core runs and 63 top-level tests all passing, and the cover points (1,738
       s), formal proofs (1,191 s), bound properties under the simulator (29 s) and planted faults
       (1,673 s), the last four side by side. The build folder takes 2.9 GB
     - ``make ci``
   * - unit tests
     - 28 unit tests (12 testbenches, the DMA unit's and the dispatcher's in several modes) pass on
       seed 1 with random initial state and assertions on
     - ``make test``
   * - top-level tests
     - 63 top-level tests pass
     - ``make top-test``
   * - elaboration with the chip rules
     - no latch, loop, undriven or multiply driven net, no out-of-range read. About 6 s on the full
       file list, and the port-path check about 30 s on wt_top and a few seconds a unit
     - ``make elab``
   * - line and branch coverage over the unit, scan-core and top-level tests
     - 6,343 of 6,383 lines and 2,095 of 2,130 branches, every unit at least 98.3 % and 95.8 %
       (the order unit), with assertion code and 4 excluded constant functions left out
     - ``make coverage``
   * - formal proofs at small sizes
     - all pass, 1,191 s for the step in CI beside the coverage and planted-fault steps. Unbounded: crossing
       FIFO order and gray pointers, the crossing reset handshake, one-shot rule exclusivity, the dispatcher's event queue keeping
       every no-context record (any context pick, headlines of a lane at least 9 idle cycles apart),
       and the DMA tag protocol at 4 tags (no tag retired twice, every tag retired once its timeout
       has run out, no index reissued while held or quarantined, completion data only in a slot its
       channel holds, each channel drained in issue order, 132 s on one core). Bounded: release
       timing, and sequence wins on the split arbiter with bad FCS, revert and close (147 s on one
       core). The order unit's search tree, which has no state, is proved equal to the plain
       searches for every rule set, bank and map in 37 s
     - ``make formal``
   * - formal properties bound into the unit testbenches under the simulator
     - tb_wt_csr, tb_wt_rule, tb_wt_dispeq, tb_wt_arb and tb_wt_dma_engine pass
     - ``make formal-sim``
   * - planted faults, all marked as deliberate test bugs
     - 42 of 45 rows killed, M16 proved equivalent, M14 and M20 waived. The rows are 27 of the first draw (M02, M07 and M09
       left with their lines), 5 drawn from the DMA engine (M31 and M34 left with their lines),
       4 written by hand at the commit boundary, 6 drawn from the widened DMA channels, M48 and M50
       drawn in place of M02 and M07, and M49 written by hand to withdraw a held H2C beat on halt.
       M38 to M41 are killed by top-uc4_apply, M49 by top-uc5_fault_poison, M42 to M47 by
       unit_wt_dma, M48 by unit_wt_rx and M50 by unit_wt_ord
     - ``make mutants``
   * - M16 on the dispatcher and on a copy with the row applied
     - every no-context record is queued and at most four are held, for any context pick and
       headlines of a lane at least 9 idle cycles apart. With 8 idle cycles the changed branch is
       reachable
     - ``make formal-m16``
   * - Murphi model of the DMA tags
     - 7,458,992 states, no error, liveness holds
     - ``make model``
   * - Murphi model of the completion pipeline
     - 4,428,141 states, no error
     - ``make model``

Scan core and units
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - case
     - result
     - make target
   * - scan array, full and reduced size
     - every position of 8,521 windows at full size and 6,831 at reduced size checked against
       brute-force search (139,276 and 77,714 hits)
     - ``make test`` (scan-test)
   * - result of position 15 of a dense full window (budget 64 = 2 + 1 + 59 + 2)
     - 62 to 63 cycles after the window write of its last symbol
     - ``make test`` (scan-test)
   * - contexts and result buffers in use, back-to-back 256-byte headlines on both lanes
     - 51 of 64 contexts, 60 of 128 buffers
     - ``make test`` (scan-test)
   * - release of a beat's keywords
     - exactly at its stamp + 73 in every unit-test release (the order unit registers its fire port
       and takes 4 cycles)
     - ``make test`` (unit_wt_dispeq)
   * - RAM wrappers' macro branch on the macro models
     - unit_wt_ram_macro (with a one-row two-clock RAM) and uc1_directed pass, and uc1_directed
       gives the same 31 exact and 2 late first orders as on the behavioural RAMs (176 s with its
       build). The scan-core tests pass at both sizes on the macro models, with the same windows,
       positions and hits as on the behavioural RAMs (67 s)
     - ``make test`` (unit_wt_ram_macro), ``make scan-test-macro``, ``make top-macro-uc1_directed``
   * - depth-2 table-write records at addresses past the table that would alias onto symbols 0 and
       63 (128 and 129, 0xFFFE and 0xFFFF), then headlines that put those symbols ahead of every
       other symbol
     - passes. No row changes, and every depth-2 lookup equals the model (at least 1,000 symbols and
       200 depth-2 hits are required)
     - ``make test`` (unit_wt_dispeq_d2_range)
   * - order unit, a bad and a good FCS verdict in their story's start cycle, with and without a
       later fire
     - passes. The bad verdict retracts both orders of the later fire, none is sent and the one-shot
       rule is armed again. The story's template and rule versions read as in use exactly through
       WT_ORD_HOLD + 1 cycles after a verdict without fire, and are free once the orders are sent
     - ``make test`` (unit_wt_ord, test_start_verdict)
   * - order unit, a story that fires after 90 and again after 200 newer stories on the other lane
     - passes. The first fire gives one order and the second one ``QUEUE_FULL`` record, both with
       the story's own ID, sequence and frame ToD
     - ``make test`` (unit_wt_ord, test_old_story)
   * - order unit, template 7 of 128 bytes given only its descriptor after a line reset
     - passes. Its order is 16 beats, all zero
     - ``make test`` (unit_wt_ord, test_template_clear)
   * - rule unit, an on-match and an at-end rule of a story whose last releases come after 16, 95
       and 255 newer stories started and ended on the other lane
     - passes. Each rule fires once in every round
     - ``make test`` (unit_wt_rule, test_newer_stories)
   * - receiver, 20 directed frames on both lines that fail several checks or end early: filter
       misses with header failures, runts whose failed fields are complete before or in their last
       beat, frames that end inside their UDP header, IHL below 5 and tagged frames
     - passes. Each frame is counted in the drop counter that the specification's rules give on each
       line (a filter failure ahead of a header failure, and at an early end only the checks whose
       fields lie in beats before the last), and the testbench's parser agrees
     - ``make test`` (unit_wt_rx)
   * - C2H0 with IRQ_EN, WB_EN and a count threshold of 1 into 192-byte buffers, IRQ set on every
       other one, RUN cleared while records arrive and set again, eight rounds
     - passes. Exactly one vector 4 message for each write-back of an IRQ descriptor, none for
       events already signalled before a stop
     - ``make test`` (unit_wt_dma_irq_stop)
   * - max_read falling from 512 to 128 bytes while H2C1 and H2C2 stream 4 KB descriptors, and
       max_payload falling from 512 to 128 bytes while C2H2 and C2H3 stream 4 KB packets
     - both pass. Requests take the new size within two cycles of the first edge that samples the
       change, apart from at most two reads formed before it and the 2,048 bytes a C2H channel holds
       packed. More than 8 requests of 512 bytes before the change and more than 100 of 128 bytes
       after it
     - ``make test`` (unit_wt_dma_read_size, unit_wt_dma_write_size)
   * - event records with EVENT_DMA set while C2H0 takes no beat: the power-up ``LINE_RESET``
       record, and a ``GAP`` record after C2H0 stops between two records
     - passes, 4,489 checks. The records stay in the FIFO until C2H0 takes a beat, and the window
       reads the ``LINE_RESET`` record once EVENT_DMA is cleared
     - ``make test`` (unit_wt_csr_event_wait)

Top-level tests
~~~~~~~~~~~~~~~

A first order is exact when it leaves exactly N = 80 line cycles after its trigger beat, and late
otherwise. Each test's RESULT line counts late orders by cause: a collision with another first order
or a replay on the order stream, or a low ``ord_tready``.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - case
     - result
     - make target
   * - use case 1, ten tests (directed, two random, errors, line reset, host reset, ``ord_tready``
       low 8 % of cycles, replays, story-number wrap, truncation)
     - all pass. Latency 80 to 98 cycles, and up to 467 only behind a 5,000-cycle ``ord_tready``
       stall
     - ``make test`` (top-uc1_*)
   * - use case 1 with every DMA path running, on the traffic of uc1_random
     - the same 711 exact and 109 late first orders as without DMA
     - ``make test`` (top-uc5_dma)
   * - use case 1, 78-byte frames whose header ends in their last beat, with a bad FCS, so the
       verdict reaches the order unit in the story's start cycle: on line 0, on line 1 and on both
       in one cycle, each followed by the good copy on the other line as the gap fill, and one frame
       that ends a beat after its header
     - passes. Both orders of every bad copy are logged ``RETRACTED`` at the fire and never sent.
       The 8-byte templates patch only the trigger time, so their orders are compared with the model
       cycle by cycle
     - ``make test`` (top-uc1_fcs_header_beat)
   * - use case 1, 1,500-byte frames on line 0 whose headline starts at message offset 1,400 while
       15 and 16 newer stories of another feed win on line 1, and a 9,000-byte frame with 95 newer
       stories
     - passes. Every story fires at N
     - ``make test`` (top-uc1_story_age)
   * - drop counters of frames that fail several checks: every filter miss (group, port and line)
       with each header failure, runts of 38 to 60 bytes whose failed fields are complete before or
       in their last beat, frames that end inside their UDP header, and IHL 4 with and without a bad
       protocol, each alone on its line
     - passes. Each line's drop counters equal the stated values and the model's
     - ``make test`` (top-uc1_drop_counters)
   * - use case 2, both lines at line rate with copies, gaps, a gap fill, FCS errors and truncation
     - passes, 65 stated targets met, 64 first orders all exact
     - ``make test`` (top-uc2_lines)
   * - rx ports under random line resets, both lines at line rate, MACs that see ``tready`` a cycle
       late and hold a refused beat
     - passes. 15,916 and 15,964 beats transferred, 6 and 2 beats held over a low ``tready``, 6 line
       resets (3 in mid-frame), RX_FRAMES and FCS_BAD exact at every read before a reset. 908 first
       orders, 803 exact, 105 late by collisions
     - ``make test`` (top-uc2_rx_ready)
   * - line 0 idle for 32,800 line cycles, over half the range of the 16-bit stamp, while line 1
       carries stories
     - passes. 374 first orders, 348 exact, 26 late by collisions
     - ``make test`` (top-uc2_line_idle)
   * - RX_FRAMES0 taken across 2^32 by 32 testbench deposits of 2^32 - 20 into its low half, read
       through BAR0 whole and in halves before, during and after each carry, and the low half of
       both frame counters read by the probe in every line cycle
     - passes. 631 reads (523 of them exact, the rest within the counts due between request and
       completion), 3 whole reads in the carry cycle, final count 137,438,953,493 equal to the model
       plus the deposits. 83,496 line cycles sampled with 1,795 changes, none off the count due
       4 cycles after ``tlast`` (with the harness's count cycle moved one cycle either way, 1,763
       are off)
     - ``make test`` (top-uc2_counter_carry)
   * - every register of ``sw/wt_regs.h`` after power-up, after a line reset alone and after a host
       reset alone, every writable register set to another value before each reset
     - passes. 214 registers, 600 reads compared, none differs from its reset value in the header,
       and the other domain's registers keep their written values
     - ``make test`` (top-rst_values)
   * - resets in mid-traffic, a line reset 6 beats into an order and a host reset
     - all targets met, 92 first orders all exact
     - ``make test`` (top-rst_line_order, top-rst_host_traffic)
   * - template 7 of 128 bytes written by its descriptor alone after power-up and after a line
       reset, into each copy in turn, after both copies held data before the reset
     - passes. Every order is 128 zero bytes
     - ``make test`` (top-rst_template_clear)
   * - use case 3, rules, caps and kill pin
     - passes, 23 stated targets met
     - ``make test`` (top-uc3_rules)
   * - use case 3, kill by the KILL register
     - passes, 5 stated targets met, every order cut or dropped
     - ``make test`` (top-uc3_kill_reg)
   * - use case 4, the same tables reloaded and committed twice during traffic, a line reset in a
       third load
     - passes. 225 first orders all exact, 2 commits
     - ``make test`` (top-uc4_reload)
   * - use case 4, image, map, rule bank and templates committed while 256-byte headlines straddle
       the commit on both lines at line rate, back again, a settings-only commit, a commit behind
       writes that wait for copies in use, replays across a commit
     - passes. 120 stated targets met (template version of all 112 stories read from their orders,
       rules of 8 straddling stories), 5 commits applied 8 to 38 line cycles after their issue and
       132 behind waiting writes, stream identical to the model
     - ``make test`` (top-uc4_image)
   * - use case 4, template 200 reloaded with new data and length while older stories' orders are
       queued, sent and replayed, then rewritten into the copy those orders still read, with ARM
       writes and a re-arm by retraction
     - passes. 50 stated targets met, commits applied 9 and 134 line cycles after their issue. After
       the first commit 25 old orders started (6 replays), after the second was issued 6 (1 replay),
       after it was counted none. Every order byte-exact to its story's template version. 39 first
       orders, 13 exact, 26 late (5 by collisions, 21 by a low ``ord_tready``), latency 80 to 96
     - ``make test`` (top-uc4_template)
   * - use case 4, on a quiet line, a template descriptor (or rule word) written into the copy that
       a finished story used, then into the copy of a story flipped to the shadow just after its
       header, each followed by a commit
     - both pass. The first commit lands within 300 line cycles of its issue, the second 127 to 300
       line cycles after the story's verdict (70 to 300 for the rule bank)
     - ``make test`` (top-uc4_free_template, top-uc4_free_rules)
   * - use case 4, map reload and settings commits during traffic (filter entry off, caps of 2 per
       story and 40 per second, new order ID base)
     - passes. 44 stated targets met, the client order ID restarts at the first commit only, 24
       first orders all exact, 6 CAP_STORY, 8 CAP_SECOND
     - ``make test`` (top-uc4_map)
   * - use case 4, headers decided in the cycle before, of and after the apply cycle of an image, a
       map, a rule-bank and a template commit on both lines, and an ARM write among releases of the
       one-shot rule it arms
     - passes. Headers before, at and after an apply cycle 4, 2 and 2 (4 on each line), releases of
       the armed rule in the fire cycle before, of and after the first one that sees the ARM write
       1, 2 and 2, commits applied 9 line cycles after their issue, stream identical to the model
     - ``make test`` (top-uc4_apply)
   * - use case 4, settings commits of a new ORDER_ID with a first order picked in the cycle before,
       of and after the apply cycle
     - passes. 3 stated targets met, the order picked before the apply cycle carries the old base
       and the others the new one, 3 first orders all exact
     - ``make test`` (top-uc4_apply_settings)
   * - use case 4, frames whose filter step (the cycle after the beat that ends the UDP header)
       falls in the cycle before, of and after the apply cycle of settings commits that turn a
       filter entry off and on
     - passes. DROP_FILTER 0 and 2 on lines 0 and 1, as the model gives
     - ``make test`` (top-uc4_apply_filter)
   * - use cases 4 and 5, the loads and commits of uc4_image and uc4_template over H2C0 with
       completions reordered, split and delayed
     - both pass. 120 and 46 stated targets met, commits applied 940 to 2,201 and 1,459 to 1,939
       line cycles after their issue
     - ``make test`` (top-uc5_image, top-uc5_template)
   * - use case 6, random traffic across a forward ToD step of 1.5 s, per-second cap
     - passes. 299 first orders, 256 exact and 43 late by collisions
     - ``make test`` (top-uc6_stamps)
   * - use case 6, stamps across a second boundary and a ToD step
     - passes. 162 first orders all exact, 181 event records
     - ``make test`` (top-uc6_exact)

Host path
~~~~~~~~~

The fault and restart cases run on the traffic of uc1_directed with every DMA path running, and each
gives 31 exact and 2 late first orders, the model's figures for the same traffic without faults.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - case
     - result
     - make target
   * - use case 5, tables over H2C0, events over C2H0, captures over C2H1, H2C1 timing out, H2C2
       poisoned, H2C3 whole, completions split, reordered and delayed
     - passes. 348 reads, 1,147 completions, 4 reads dropped to time out, channels halted with
       causes 2 and 3, the others uncorrupted
     - ``make test`` (top-uc5_dma)
   * - use case 5, host reset in mid-traffic from two random initial states
     - both pass, the first access after the reset served
     - ``make test`` (top-uc5_host_reset, top-uc5_host_reset2)
   * - use case 5, captures of truncated headlines and bad FCS verdicts over C2H1
     - passes, capture records carry the truncated and FCS bad bits
     - ``make test`` (top-uc5_capture)
   * - UR on a read of H2C1 and CA on one of H2C2
     - passes. Halted with causes 4 and 5, each read as draining with tags in flight first and
       halted only once none of its reads could be live. POISONED 2, CPL_DROPPED 0, TIMEOUTS 0 as
       the host model counts, one halt message per channel. No byte taken on H2C1, which had no
       packet open, and 1,024 bytes on H2C2 before the failed read, then its closing beat. Every
       other channel byte-exact
     - ``make test`` (top-uc5_fault_ur)
   * - a completion with a wrong byte count on H2C1 and one with a wrong lower address on H2C2, the
       rest of each read still sent
     - passes. Both halted with cause 6 after draining, no byte taken on either port, no packet open
       and no closing beat, the parts sent after the faults dropped
     - ``make test`` (top-uc5_fault_malformed)
   * - a poisoned part on H2C1 and a read of H2C2 timing out, both ports holding ready low from the
       start until 100 cycles after the halt
     - passes. Halted with causes 3 and 2, POISONED 1, TIMEOUTS 1, a beat on each port at the fault,
       held unchanged through the halt and taken, then the closing beat
     - ``make test`` (top-uc5_fault_poison)
   * - late completions, H2C1's missing parts 10 us after the timeout, H2C2's once the tag index was
       issued again
     - passes. Both halted with cause 2. 2 parts inside the quarantine and 2 after the reissue, all
       dropped and counted in CPL_DROPPED (4), TIMEOUTS 2. 584 and 5,800 bytes taken, then the
       closing beat, no late byte on any port
     - ``make test`` (top-uc5_fault_late)
   * - CONTROL.ABORT on H2C1 while its reads are held, and a descriptor of length 0 on H2C2
     - passes. H2C1 read as draining until the held reads completed, then halted with cause 1, with
       no packet open and no closing beat. H2C2 halted with cause 7 after 2,480 bytes and its
       closing beat. No byte of the held reads or of the bad descriptor on either port
     - ``make test`` (top-uc5_fault_abort)
   * - H2C1 to H2C3 halted by each cause 1 to 7 over three tests, with ready held low over some
       halts, then CLEAR with RUN low, HEAD moved past the old descriptors, 8 new descriptors and
       RUN
     - all three pass. STATUS 0x0 after every CLEAR, the closing beat in the cycle after the held
       beat, each new stream whole from the first byte of its first descriptor (8,976 to
       14,160 bytes a channel), no byte of a failed read, one halt message per channel, every
       channel running with cause 0 at the end
     - ``make test`` (top-uc5_h2c_restart, top-uc5_h2c_restart_timeout,
       top-uc5_h2c_restart_descriptor)
   * - a C2H2 beat with an illegal keep
     - passes. C2H2 halted with cause 8 (port keep error) after its tags drained, C2H3 and the H2C
       ports byte-exact and running
     - ``make test`` (top-uc5_keep_error)
   * - RUN cleared on C2H2 with no buffer posted while two 512-byte packets and a beat with an
       illegal keep wait in its port FIFO, then buffers posted and RUN set
     - both pass. STATUS idle with cause 0 15 host cycles after the write (the test allows 20) and
       idle 50 cycles later, ready low, nothing written for C2H2 while RUN was low. After RUN both
       packets written (1,024 bytes) and written back, then halted with cause 8, no byte past the
       illegal keep
     - ``make test`` (top-uc5_c2h_runclear, top-uc5_c2h_runclear_ahead)
   * - MSI-X with count thresholds of 1 to 4, a 20-tick time threshold at TICK 100, an entry mask
       and the function mask
     - passes. 69 messages (0, 1, 5, 3, 15, 31, 3, 8 and 3 on vectors 0 to 8), each on RQ after the
       head write-backs of its count threshold of events, 24 of thresholds above 1, 3 by the time
       threshold, none early or late. The masked vector pending in the PBA and sent on unmask, C2H3
       held by the function mask and sent when it cleared, at most one message after the mask rose.
       3 messages on vector 8 for 5 error and gap records, PBA clear at the end
     - ``make test`` (top-uc5_msix)
   * - FIFO ports at unaligned host addresses with odd lengths, on the traffic of uc1_random with
       completions reordered, split and delayed. H2C1 to H2C3 48 buffers each of 1 to 3,000 bytes at
       any byte address, C2H2 and C2H3 packets of 1 to 5,000 bytes into buffers at any byte address
       of up to 2 KB, 30 % of buffers and packets 1 to 64 bytes, ready and valid held low at random
     - passes. Every H2C byte and every C2H buffer written back byte-exact against the host model,
       every channel running with cause 0 at the end
     - ``make test`` (top-uc5_unaligned)

DMA throughput
~~~~~~~~~~~~~~

Throughput is measured at 1 us read latency with 512-byte reads, MPS 256 and completions split at
256 bytes.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - case
     - result
     - make target
   * - both directions at once at the DMA unit's transaction interface
     - H2C 7.98 GB/s, C2H 7.46 GB/s
     - ``make test`` (unit_wt_dma_perf)
   * - one FIFO port alone at the unit's transaction interface. C2H2 24 KB into 1 KB buffers and
       16 KB into 800-byte buffers with WB_EN, H2C1 from 800-byte descriptors at QUOTA 16 and 32
     - no cycle of ready low under a presented beat on C2H2 (768 beats in 768 cycles, 512 in 512)
       and no idle cycle on H2C1 (525 beats in 525 cycles, 800 in 800). Alone C2H2 7.93 GB/s and
       H2C1 7.04 GB/s
     - ``make test`` (unit_wt_dma_stream_*, unit_wt_dma_perf_c2h2, unit_wt_dma_perf_h2c1)
   * - C2H2 alone at the unit's transaction interface, 256 KB in 4 KB packets into buffers at
       random byte offsets without WB_EN, over the cycles from the first beat taken to the last
     - 3.59 GB/s into 256-byte buffers (ready low under a presented beat in 10,054 of 18,246
       cycles), 6.59 GB/s into 512-byte buffers (1,756 of 9,948) and 7.28 GB/s into 1 KB buffers
       (811 of 9,003), every byte and write-back exact. The rate is measured, not checked
     - ``make test`` (unit_wt_dma_perf_c2h2_small, _small_512, _small_1k)
   * - every channel of each direction at once at the top-level ports with the traffic of
       uc1_random, over 20,000 host cycles from 2,000 after the first FIFO port beat
     - H2C0 0.68, H2C1 2.51, H2C2 2.43, H2C3 2.32 GB/s, C2H0 1.22, C2H1 0.63, C2H2 2.71,
       C2H3 2.71 GB/s, RQ busy in every cycle
     - ``make test`` (top-uc5_throughput)
   * - one FIFO port alone at the top level, over the same window
     - H2C1 7.04 GB/s, C2H2 7.55 GB/s with RQ busy in 98.6 % of the cycles
     - ``make test`` (top-uc5_throughput_h2c1, top-uc5_throughput_c2h2)
   * - each H2C port in turn holding ready low for 8,000 host cycles
     - the other two H2C ports carry 6.67 to 7.88 GB/s during the stretches, no channel halts
     - ``make test`` (top-uc5_ready_low)
   * - FIFO ports idle while their FIFO must hold a beat or have room. H2C ports released after
       their FIFO filled, across 288 descriptor ends and 174 beats over a 4 KB boundary with
       descriptors back to back. C2H ports in 59 bursts into an empty FIFO, buffers of 32 to
       2,048 bytes at any address
     - passes with no idle cycle on H2C1, H2C2, H2C3, C2H2 or C2H3
     - ``make test`` (top-uc5_continuity)
   * - C2H2 and then C2H3 alone, packets of 4 KB. 96 KB in bursts of 24 KB into 1 KB buffers without
       WB_EN, and 64 KB in bursts of 16 KB into 800-byte buffers with and without WB_EN, all at any
       byte address
     - all three pass with no cycle of ready low under a presented beat on either port (2.04, 1.48
       and 1.48 GB/s over the span of the bursts, which includes the gaps between them). With WB_EN
       65,536 bytes a port into 136 buffers, 54 of 272 buffers crossing 4 KB
     - ``make test`` (top-uc5_c2h_stream, top-uc5_c2h_stream_800_nowb, top-uc5_c2h_stream_800)
   * - H2C1, H2C2 and H2C3 in turn, 96 descriptors of 800 bytes each at any byte address, ready
       raised after every full read-ahead, with QUOTA at 16 and at 32
     - both pass. No idle cycle on any port over 15 windows of at least 16 KB and 12 of at least
       24 KB (7,200 beats each run), 12,224 to 12,832 bytes held when ready rose
     - ``make test`` (top-uc5_h2c_stream, top-uc5_h2c_stream_quota)

Synthesis
~~~~~~~~~

``make synth`` synthesizes the whole design at the ASAP7 slow corner (RVT, SS), with the buffer
trees of data nets to 16 or more register and macro pins built in synthesis, under the constraints
of ``syn/wt_top.sdc`` with the clock uncertainties, port loads and slews of the layouts. The run of
the present RTL took 1,431 s of wall clock on 8 threads (3,398 s of processor time) with a peak of
21.2 GB, beside the gate-level runs for its first minutes. It gave 2,952,847 cells, 392,405 of them
registers, and 982,839 um2, with 1,802 RAM macros of 551,319 um2 (1,024 fakeram7_256x32, 694
fakeregfile_128x64, 76 fakeregfile_32x46 and 8 fakeregfile_64x64).

- On ideal clocks the line clock misses by 280.7 ps, with a total of -14,769 ps over 172
  endpoints. 165 of them are window write registers of dispatcher lane 1
  (``u_disp.g_lane[1].u_lane.u_plan.win_write``), all behind the headline position register
  ``next_pos[8]``, an x1 flip-flop that drives 28 loads at a slew of 453 ps through an inverter
  that drives 29 more. Lane 0, the same RTL, meets by 90.7 ps. The other endpoints are five bits
  of the arbiter's window base (worst -2.4 ps) and the checksum sums of both receivers (worst
  -6.6 ps).
- The host clock meets with 293.4 ps to spare. Its worst path runs from the completion data
  ``u_dma.u_engine.u_cpl.s2_data_q[5]`` to the C2H1 capture FIFO window
  ``u_dma.g_c2h[1].g_capture.u_c2h.u_fifo.window[486]``.
- The layout estimate, which sizes the cells and buffers those nets, meets the line clock with
  16.2 ps to spare, on a path from the normalizer's ``sym`` to the window write register
  ``win_write[412]`` of the same lane.

The layouts of wt_disp, wt_arb and wt_rx under the layout constraints meet WC setup by 117.5, 400.0
and 542.9 ps.

Each earlier full-size run is listed below with the change that followed it. Every worst path
except the unbuffered one was removed by structure.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - full-size run
     - change
   * - -180 ps on the line clock in the checksum part of wt_rx, fed from the rx data ports, and
       -187 ps on the host clock from the ``link`` sideband to the tag entries of the DMA engine.
       2,895,317 cells, 870 s on 8 threads, 21.1 GB
     - registered receiver ports, and registered ``link`` and ``credit`` sidebands
   * - -134.6 ps in the arbiter's window (``base_hi_next`` from ``u_rx0.beat[255]``), 29 min 20 s on
       6 threads, 14.9 GB
     - the arbiter's window compares looked up from the base registers
   * - -85.5 ps in the order unit's expander and stream start
     - the expanders' vector select set a cycle ahead and due tests of log depth
   * - -313.0 ps in the receivers (``part_sum`` from the ``vlan`` register, 39 and 39 loads, through
       a ripple add), 26 min 12 s on 4 threads, 13.1 GB
     - the UDP header position kept in registers and a split checksum add
   * - -48.2 ps in ``u_arb.u_events`` with every lookup of the arbiter's window decoded from
       registers, which gained 30 ps on its own loop alone, 25 min 38 s, 14.0 GB
     - not kept
   * - -7.0 ps in the order unit's expander (``split_q`` from ``fire_q`` through a chain of some
       25 AND gates), 2,956,168 cells
     - the lowest and second lowest rules found by a tree written out in the RTL
   * - -66.2 ps on the line clock in the order unit's event buffer and stream records and the
       dispatcher's depth-2 map, behind nets of fan-out 128 to 319 that the run timed unbuffered,
       2,936,848 cells, 741 s, 14.8 GB
     - buffer trees of nets to 16 or more pins built in synthesis
   * - -7.4 ps on the host clock at the C2H3 write request ``u_dma.g_c2h[3].g_fifo.u_c2h.wr_req[78]``
       from the completion data ``u_dma.u_engine.u_cpl.s2_data_q[53]``, through the length checks
       of completion stage 2, the channel block, the requester's pick and the grant, 2,941,467
       cells, 781 s, 14.9 GB
     - the length checks a stage early, the free-tag flag registered and the request fields
       loaded from each channel's own registers (design review, row TC-10)
   * - both clocks met on the RTL with that change, the line clock by 82.5 ps and the host clock by
       364.1 ps, and +12.3 ps in the layout estimate, with 2,942,082 cells in 582 s and 16.9 GB
     - only the ID of release 1.0, after which the next run missed
   * - -45.6 ps on the line clock at the dispatcher's depth-2 partial counts
       (``u_disp.u_d2.span_base`` from the refresh registers, which synthesis merged with
       ``u_rule.u_fire.twr_q``), with the host clock met by 140.5 ps and 2,939,383 cells in 625 s
       and 14.4 GB
     - the written row and base taken with the table write (design review, row TC-11)
   * - -41.3 ps on the line clock in the arbiter's event queue (``u_arb.u_events.queue`` from
       ``fill``), with the host clock met by 270.5 ps and 2,940,781 cells in 482 s and 15.4 GB
     - the event queue's tail and free space in registers (design review, row TC-12)
   * - both clocks met on the RTL of release 1.0 under constraints without clock uncertainty, the line
       clock by 100.5 ps (``u_ord.u_queue.u_intake.held_vec[561]`` to ``u_ord.u_stream.records[32]``)
       and the host clock by 147.0 ps, and +6.3 ps in the layout estimate, with 2,942,257 cells in
       525 s and 15.0 GB
     - the repairs of release 1.0 and the sign-off constraints, which the present run has

Each unit is synthesized alone by ``make synth TOP=unit`` with ``syn/wt_unit.sdc`` (line clock 2,560
ps), or with its own constraints where it has a host clock of 4,000 ps (wt_csr, wt_dma). The rows
come from the unit syntheses of ``make eqcheck`` and ``make gate-sim`` on the present RTL, which use
the same constraints. The slacks are the worst setup slack on ideal clocks of the register paths and
of the port paths, and the worst slack of the layout estimate. Synthesis spends the spare time of a
met clock on area, so a small estimate slack does not show a path near the period. The runs with a
line period of 2,300 ps (``SYNTH_UNIT_SDC`` and ``SYNTH_RUN``), which show the margin, were not
repeated on the present RTL. Alone under these constraints wt_arb and the scan array miss on ideal
clocks, by 39.1 and 40.4 ps, on paths that their layouts meet.

.. list-table::
   :header-rows: 1
   :widths: 16 26 12 12 34

   * - unit
     - ideal, registers / ports
     - estimate
     - cells
     - worst register path
   * - wt_time
     - +1,483.6 / +23.0 ps
     - +59 ps
     - 412
     - port ``tod[46]`` to ``second_tick``
   * - wt_rx
     - +141.5 / +579.7 ps
     - +186 ps
     - 4,435
     - ``udp_start[2]`` to ``checksum_sum[20]``
   * - wt_arb
     - -39.1 / +181.0 ps
     - +2 ps
     - 60,035
     - ``u_seq.u_window.base_lo[13]`` to ``base_lo[18]``, the sequence window's base add
   * - wt_norm
     - +457.1 / +473.0 ps
     - +162 ps
     - 71,833
     - port ``twr[77]`` to ``map[1][1][207][0]``
   * - wt_disp
     - +123.6 / +391.1 ps
     - +14 ps
     - 173,838
     - ``u_plan.w0_next[0]`` of lane 0 to ``u_plan.win_write[203]``
   * - wt_eq
     - +58.2 / +516.7 ps
     - +29 ps
     - 115,968
     - port ``res_data[1170]`` to ``seen[108]``
   * - wt_rule_group
     - +406.3 / +585.7 ps
     - +53 ps
     - 68,504
     - port ``beat_bank[0]`` to ``candidate[8]``
   * - wt_rule_fire
     - +953.5 / +156.8 ps
     - +52 ps
     - 24,665
     - port ``enable`` to ``fire[563]``
   * - wt_scan
     - -40.4 / +556.1 ps
     - +11 ps
     - 703,302
     - port ``win_write[480]`` to an engine's window register of copy 1
   * - wt_csr
     - +414.8 / +525.0 ps, host clock +983.1 / +91.0 ps
     - +21 ps
     - 69,318
     - ``u_line.applied[31]``
   * - wt_ord
     - +90.7 / +400.7 ps
     - +3 ps
     - 393,174
     - port ``verdict[2]`` to ``u_stream.u_start.second_count[14]``
   * - wt_dma
     - host clock +102.3 / +414.6 ps
     - +84 ps
     - 229,187
     - ``u_fill.in_rptr`` of C2H3 to its ``beat_addr[63]``

The latest path of the rule group runs from the lane's bank select through the keyword reads to a
candidate register, and that of the fire module from its enable input to a fire register. The order
unit's template RAM is eight banks of 1,024 words on fakeregfile_128x64 macros, so both copies can
be cleared in 1,024 line cycles after a line reset.

Equivalence
~~~~~~~~~~~

``make eqcheck TOP=unit`` proves the netlist of each unit's synthesis at the slow corner against its
RTL, with the RAM macros compared at their pins and every reset input named and held for two clock
edges. Every row was checked on the present RTL by one plain ``make eqcheck``, which passed every
unit, its part runs and the testbench runs in 2,555 s of wall clock on 3 checker threads, syntheses
included, beside a layout and other checks. The times are the checker's wall time and the memory
its peak.

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - unit
     - cells / registers
     - result
   * - wt_rx
     - 4,435 / 872
     - pass, 4 s, 0.3 GB. The line-1 run (4,441 / 872) passed in 4 s
   * - wt_time
     - 412 / 84
     - pass, 1 s, 0.2 GB
   * - wt_arb
     - 60,035 / 9,768
     - pass, 50 s, 2.2 GB
   * - wt_norm
     - 71,833 / 16,708
     - pass, 38 s, 2.1 GB
   * - wt_disp
     - 173,838 / 22,147
     - pass, 165 s, 4.1 GB
   * - wt_eq
     - 115,968 / 14,136
     - pass, 114 s, 3.1 GB
   * - wt_csr
     - 69,318 / 20,594
     - pass, 37 s, 2.1 GB, with both resets named and the control rule off. The testbench's run
       (65,243 / 19,793) passed in 36 s
   * - wt_scan_feed
     - 6,214 / 65
     - pass, 6 s, 0.6 GB
   * - wt_rule, by its parts
     - group 68,504 / 3,936, fire module 24,665 / 6,681
     - pass: the rule group 34 s (2.6 GB), one run for the 16 identical groups, the fire
       module 8 s (0.7 GB), and the unit's wiring with both as boxes 2 s
   * - wt_scan
     - 703,302 / 121,720
     - pass, 670 s, the whole unit with 1,536 macros compared at their pins, at the memory budget
       of 8 GB that the Makefile gives it (peak 7.0 GB). No answer at the default 6 GB in an
       earlier run (192 s, 5.7 GB)
   * - wt_dma, by its parts
     - see below
     - pass, 421 s of checker time for the parts
   * - wt_ord, by its parts
     - see below
     - pass, 418 s of checker time for the parts

The C2H2 and C2H3 runs of wt_dma have the 16-deep write queue that the unit gives them, and the C2H
runs hold the channel's buffer filling module (``wt_dma_c2h_fill``) inside them.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 20 20

   * - part run
     - cells
     - registers
     - result
     - peak memory
   * - wt_dma_boxed
     - 121
     - 54
     - pass, 1 s
     - 260 MB
   * - wt_dma_regs
     - 6,404
     - 1,570
     - pass, 3 s
     - 313 MB
   * - wt_dma_msix
     - 6,031
     - 1,259
     - pass, 3 s
     - 321 MB
   * - wt_dma_engine
     - 27,179
     - 4,770
     - pass, 299 s
     - 1,728 MB
   * - wt_dma_h2c0
     - 20,728
     - 4,520
     - pass, 11 s
     - 866 MB
   * - wt_dma_h2c1
     - 22,923
     - 4,902
     - pass, 13 s
     - 938 MB
   * - wt_dma_h2c2
     - 22,861
     - 4,902
     - pass, 12 s
     - 905 MB
   * - wt_dma_h2c3
     - 22,872
     - 4,902
     - pass, 12 s
     - 949 MB
   * - wt_dma_c2h0
     - 21,000
     - 4,220
     - pass, 12 s
     - 934 MB
   * - wt_dma_c2h1
     - 21,044
     - 4,220
     - pass, 16 s
     - 902 MB
   * - wt_dma_c2h2
     - 31,816
     - 6,792
     - pass, 19 s
     - 1,285 MB
   * - wt_dma_c2h3
     - 31,771
     - 6,792
     - pass, 20 s
     - 1,268 MB
   * - wt_ord_boxed
     - 75,481
     - 12,925
     - pass, 56 s
     - 1,873 MB
   * - wt_ord_queue
     - 161,203
     - 25,947
     - pass, 85 s
     - 3,275 MB
   * - wt_ord_stream
     - 138,863
     - 22,283
     - pass, 229 s
     - 3,727 MB
   * - wt_ord_unret
     - 35,631
     - 10,192
     - pass, 48 s
     - 1,264 MB

The whole units were checked before they were checked by their parts:

- wt_dma passed in 229 s on 2 threads at 197,793 cells and 40,410 registers, with the 256-bit
  FIFO ports. With the registered host sideband (198,688 cells, 40,890 registers) and the reset
  named it passed once in 337 s, gave no answer at its 1,800 s budget in a second run under a load
  of about 15, and a third run with a budget of 3,600 s was stopped without a verdict after
  1,250 s. At 208,249 cells and 43,062 registers it gave no answer at the 1,800 s budget under a
  load of about 30, after 853 s of processor time and 4.7 GB.
- wt_ord gave no answer at the 1,800 s budget with 6 GB (348,423 cells, 67,451 registers), and in
  another run at 3,000 s with 10 GB.
- wt_rule (1,076,355 cells) gave no answer before its split into rule groups, with the memory
  budget of 9 GB spent after 2,237 s (6 GB after 243 s).

``make eqcheck-routed TOP=unit`` proves the routed netlist of each finished layout equal to its RTL,
and every routed netlist of the present layouts passes: wt_scan_result in 204 s, wt_disp 201 s,
wt_eq 149 s, wt_arb 63 s, wt_rule_group 49 s, wt_csr 34 s and its testbench's layout 36 s (control
rule off, two clocks), wt_norm 33 s, wt_scan_slice 20 s, wt_rule_fire 13 s, wt_scan_feed 7 s, wt_rx
and its line-1 layout 4 s each, and wt_time under 1 s.

wt_ord and wt_dma are laid out from the netlist joined from their part runs, and for them the target
passes only if the parts pass and are current, the netlist joined again equals the one laid out, and
the routed netlist is proved equal to it register by register. On the present layouts the routed
wt_ord passed in 44 s and the routed wt_dma in 14 s. Flat copies of the joined netlists of release
1.0 written by the router passed this check in 20 s (wt_ord, 71,827 registers paired, 297,941
compare points) and 9 s (wt_dma, 48,902 registers, 144,925 compare points), and a copy with one
AND2x2 replaced by an OR2x2 failed on each. A check of the flat netlist of the layout's own
synthesis against the joined netlist cannot pair registers one to one, since it has 1,910 registers
fewer, and was stopped without a verdict after 583 s.

Gate level
~~~~~~~~~~

``make gate-sim`` runs each unit testbench on its unit's netlist in four states from X, with the
ASAP7 RVT cell models and the RAM macro models. The flip-flop bits at x are those of a dump eight
clock cycles after the first reset release. Every row ran on the netlist of the present RTL, with
the whole target taking 569 s beside other runs, unit syntheses included.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - testbench
     - result
     - flip-flop bits at x
   * - tb_wt_rx, lines 0 and 1
     - pass, 1 s
     - none
   * - tb_wt_arb
     - pass, 8 s
     - none
   * - tb_wt_rule
     - pass, 22 s
     - none
   * - tb_wt_ord
     - pass, 30 s
     - 3,840 bits in 9 registers, each bit a copy of the 192-bit story fields read from a row of
       the intake's story RAM that no story has written yet, in staged events, held and queued
       entries, the expanders' work vectors, the stream records and the replay register. The valid
       flags of the staged events, the held entries and the queue slots are low.
   * - tb_wt_dma
     - pass, 73 s
     - 36,206 bits in 60 registers, all queue, FIFO or ring entries (C2H write queues, ring stores,
       port FIFO windows, the H2C output skid and descriptor information queue, the C2H fill input
       skid) or data fields under a low valid (H2C stage data, the drain's output data, the
       narrowing buffer, the C2H write requests' address and length, which follow the empty write
       queue until the first job), none a control register
   * - tb_wt_norm
     - pass, 5 s
     - none
   * - tb_wt_dispeq on the wt_disp and wt_eq netlists
     - pass, 12 s
     - none
   * - tb_wt_time
     - pass, 1 s
     - none
   * - tb_wt_csr
     - pass, 10 s on the testbench's run
     - 10,586 bits in 30 registers. 10,553 are FIFO, queue or RAM model entries, RAM read
       registers, FIFO output holds, event, command and reply holds, or data bits of the capture
       stream whose valid is reset and known. The other 33 are the crossing outputs that have no
       reset (the Gray pointers of five FIFOs and the request and acknowledge toggles of three
       handshakes). At the dump both sides of the reset handshake are still down with their
       halves in reset, and the line side clears those outputs 16 line cycles after its reset
       release.

``make gate-routed`` runs the same testbenches on the routed netlists of the layouts, with their
tap, fill and decap cells. On the present layouts tb_wt_time, tb_wt_rx (line 0 and line 1),
tb_wt_arb, tb_wt_norm, tb_wt_dispeq and tb_wt_csr pass with the flip-flop bits at x of their
synthesized netlists, tb_wt_dma passes in 104 s with the same 36,206 bits at x, and tb_wt_ord
passes in 66 s with 4,224 bits at x, the story field copies above in the registers of the netlist
joined from the part runs, two staged events more than in the flat netlist. tb_wt_csr runs on a
layout at the testbench's 3 count and 3 event sources. The rule unit and the scan array are laid
out only by their parts, so no routed netlist of the whole rule unit exists for tb_wt_rule, and the
scan array's testbench is C++. One XOR2x2 replaced by XNOR2x2 in copies of the routed wt_time and
line-1 wt_rx netlists of an earlier layout made tb_wt_time fail with 68,980 errors and tb_wt_rx
with 30,291.

``make xstart`` replays uc1_directed, uc5_dma and uc5_unaligned into wt_top (RTL) from X with only
the resets applied, and checks the outputs before every rising edge after reset release. On the
present RTL all pass with 35,295, 84,131 and 94,309 edges checked, no output different from the
two-state run and no control output unknown, in 320 s for the three with their builds. The data
fields of ``cc`` are unknown while ``cc.valid`` is low at 13,364, 85 and 85 edges. The bench
fails on a record line that it cannot read.

``make gate-xstart TEST=uc1_directed`` replays the same port record into the full-size netlist of
``make synth`` from X, in four states with the ASAP7 RVT cell models and the RAM macro models. On
the netlist of the present RTL it checks the same 35,295 edges with the same 13,364 unknown ``cc``
data fields as the RTL replay, and passes in 713 s (894 s with the record and its build).
Flip-flops left at x were not listed, because a dump of the whole netlist was not made.

``make gate-top`` has not finished its build of the harness around the full-size netlist, because
the simulator needs more memory than the shared machine leaves it while it compiles the design:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - run
     - how it ended
   * - 1, with 13 GB available at the start
     - ended by the kernel after 1 min 46 s at 9.3 GB, when other jobs had taken the rest
   * - 2, with 16 GB available at the start
     - stopped after 137 s at 12.2 GB, past the limit of 10 GB set for it
   * - the same step on the wt_dma netlist (198,000 cells)
     - 93 s and 1.6 GB with 3 jobs or 1, and an archive of 896 MB
   * - Verilator on the wt_dma netlist
     - still verilating after 12 minutes at 2.8 GB, stopped
   * - the simulator's fallback build under a virtual memory limit, on the wt_dma netlist
     - out of memory at 1.5 and 2.0 GB, crashed at 3.0 GB without writing its image

Scaled by the cell count from wt_dma, the full netlist would need some 24 GB and a 13 GB archive.

Layout
~~~~~~

Each unit is synthesized with the constraints of ``syn/wt_pnr.sdc`` and placed and routed on ASAP7
by the stock OpenROAD flow with ``syn/config.mk``, through detailed route, extraction and the GDS
merge (``make pnr TOP=unit``). A port leaves 30 % of its period (2,560 ps on the
line clock, 4,000 ps on the host clock) to the neighbour on an input and 70 % on an output, and
every minimum delay is 0. The clocks have a setup uncertainty of 50 ps (line) and 60 ps (host) and
a hold uncertainty of 20 ps, the outputs a load of 5 fF (0.5 fF for hold) and the inputs a slew of
50 ps (10 ps for hold). Paths between the two clocks of wt_csr are bounded by 2,560 ps without
clock latency and have no hold check. Each corner is timed in a mode of its own, and the port delays
are given on virtual clocks that follow the clock tree of that corner. Without that, hold repair on
wt_time padded every input against a tree latency of some 170 ps and still left 84 endpoints
failing, and under one mode for both corners the scan slice missed WC setup by 3.4 ps and BC hold
by 96.3 ps on its outputs. ``make pnr-report`` reads the flow's reports into the table of
``README.md``. It fails on a report, section or line it cannot read, and on a unit on two clocks
without a bounded path in each direction between them at each corner, and returns 2 when a unit
misses setup or hold at a corner, keeps a DRC or antenna violation, leaves a supply pin off the
power grid or has no finished layout. The rows of the README's table with figures come from
layouts of the present RTL under these constraints.

The scan array is laid out as its repeated slice, ``wt_scan_slice`` (one table copy and the two
engines that read it), at full size as copy 0, its feed, ``wt_scan_feed`` (window write alignment,
table write registers and status), and its result buffers (``wt_scan_result``). The window write
path runs through the feed's logic into the slices' registers, so the constraints give it one line
period split 30/20/50 between the dispatcher, the feed and the slice. The feed's ``spread`` outputs
keep half a period after them and the slice's ``spread`` inputs half a period before. The rule unit
is laid out as its rule group, ``wt_rule_group`` (16 rules with both lanes' keyword lookups, one
circuit for all 16 groups), and its fire module, ``wt_rule_fire``.

Cells count every logic cell after repair, without fill and tap cells, and utilization is their area
with the macros over the core area. The wt_dma row has the 16-deep C2H2 and C2H3 write queues and
the C2H halt behind queued writes. wt_rule_fire of release 1.0, with 16 story slots a lane where it
now has 2 x 256, has 5,175 ports, so it is laid out at a utilization setting of 30 % with pins on M4
to M7, and its inputs go straight to 4,466 registers. ``syn/pnr_hold.tcl`` repairs hold again after the
clock tree with up to 60 % of the cells as buffers in every unit, because every port path needs
padding under the hold uncertainty. The feed has 4,830 port bits, so its die
is sized by its pins with a utilization setting of 12 %, with pins on M4 to M7.

The M4 spacing faults that the register unit, the DMA unit and the scan slice kept beside their
macros came from ``fakeregfile_128x64``. Its LEF leaves the first 100 nm of M4 at each pin edge
unobstructed, and its M4 supply stripes start 24 nm behind its 24 nm pins, where M4's wide-metal
spacing is 72 nm. The router dropped vias from M5 onto those pins, and the via's M4 enclosure and
area patch reached past the pin toward the stripe. In the scan slice 3,206 of 3,210 faults lay at
its 32 ``fakeregfile_128x64`` and none at its 64 ``fakeram7_256x32``, whose obstruction covers the
pins. The macro pins lie on the M4 tracks, so placement off the grid was ruled out.
``syn/pnr_macros.tcl`` blocks V4 over every macro pin after the power grid is built, so each pin is
entered by a straight M4 wire, and removes the blockages before the final DEF. Every unit with
macros now routes with no violation, and the power grid check of ``syn/pnr_corners.tcl`` finds no
unconnected supply pin.

The wall time of ``make pnr``, synthesis included, and the largest peak memory of a stage, on 3
cores with up to two other layouts or checks beside it on a machine of 8 cores: wt_scan_result 1,177
s (7.9 GB), wt_disp 700 s (4.1 GB), wt_eq 214 s (2.4 GB), wt_csr 156 s (1.8 GB), wt_arb 177 s (1.2
GB), wt_norm 131 s (1.5 GB), wt_rule_group 161 s (2.3 GB), wt_scan_slice 134 s (1.9 GB),
wt_scan_feed and wt_rule_fire 39 s, wt_rx 36 s and wt_time 31 s (0.4 to 0.5 GB). wt_dma took 475 s
on 3 cores (4.9 GB) with the synthesis of its 12 parts. The present layout of wt_ord took 3,850 s
of flow time from its joined netlist on 3 cores, at the lowest priority beside the CI run and the
equivalence and gate-level runs, with a peak of 11.2 GB in detailed route. A
layout of wt_scan_result takes some 12 GB of disk until its stage databases are removed.

Hold is repaired with a margin of 10 ps over the hold uncertainty, 15 ps on wt_csr and 25 ps on
wt_ord. Repaired with 10 ps, wt_ord missed hold at BC by 2.3 ps after extraction on one path, from
the input ``fire[557]`` through four buffers straight to the read address of a story RAM macro of
the intake, whose clock arrives some 56 ps after the port clock at BC. With 25 ps it meets hold at
BC by 9.0 ps, on the same kind of path, and setup at WC by 255.1 ps, with 510,254 cells.

The constraints of release 1.0 gave the port delays one latency per virtual clock, the slow tree's,
across both corners. Under them the flat netlist of wt_ord, whose clock tree reached its registers in some 330 ps at BC against a port
latency of 577 ps, missed hold at the fast corner on 789 output ports in three layouts: at placement
density 0.60 (-62.6 ps, total -30,751 ps), at 0.50 (-53.9 ps, total -20,222 ps), and at 0.50 with a
further repair on the routed layout, which undid every round and left -53.9 ps. Hold repair found
the rows around those ends packed and undid its padding to keep setup. The joined netlist got a
shallower tree (275 ps early to 477 ps late at the port clock) and met hold at BC by 13.3 ps.

``make pnr TOP=wt_top`` ran from the netlist of ``make synth`` (2,955,843 instances on a die of
1,577 um square at 40 % utilization, placed without the timing and routability loops) with nothing
else running on the machine. The floorplan took 3 min 37 s with a peak of 21.9 GB, most of it in the
setup repair of the unbuffered netlist, macro placement 5 min 8 s (11.2 GB), and tap cells and the
power grid 1 min 37 s (6.5 GB). Each stage's database takes some 2 GB of disk, and the run stopped
once when the disk filled and was continued from the power grid. Global placement reached an
overflow of 0.14 after 180 iterations at 16.4 GB, and the run was stopped there after 38 minutes of
flow time, short of the two hours, to end the release's runs. The clock tree, hold repair and
routing of 389,000 registers were not reached, so it is not known whether they fit. An earlier run
beside the CI run was ended by the kernel out of memory in the floorplan at 19.1 GB.

The rule groups take stage one's registers as a broadcast. The bank-select bit of each lane reaches
every stored rule bit of the 16 groups, about 31,000 loads. A group laid out alone sees the 30/70
port budget, so the joined unit has not been laid out. If a joined layout misses, a copy of those
registers per group is the fix.
