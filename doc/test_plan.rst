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
top-level test in the build folder, so it runs after ``make top-tests`` and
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
