Walleye-T2T interface specification
===================================

Walleye-T2T takes two 25GBASE-R news lines, keeps the first copy of every
message, scans each headline against up to 256 keywords and sends pre-armed
orders on one 64-bit order stream. An order triggered by a keyword leaves
exactly 80 line cycles after the beat that carried the keyword's last byte.
The host reaches the block through the transaction interfaces of a PCIe Gen4
x4 endpoint controller.

This document gives what is seen at the ports and registers of ``wt_top``. A
verifier who never opens the RTL should be able to write the transaction-level
reference model from it. Where two requests can meet on one address or
resource, the outcome is given in the section "Where requests meet". Record
layouts, table addresses, the bucket hash, the default symbol map, the BAR0
base addresses and the counter numbering are shared with the RTL through the
package ``wt_pkg``, and the layouts below are those of the package.

Conventions
-----------

- A packed struct is listed with its first field at the most significant
  bits. Bit ranges are given as ``high:low``.
- Byte ``i`` of a 64-bit AXI4-Stream beat is ``tdata[8i+7:8i]`` and is
  qualified by ``tkeep[i]``. Byte 0 is the first byte on the wire.
- Multi-byte fields of frames and of the message header are big-endian.
  Records in host memory are little-endian 64-bit words.
- "Cycle ``t``" is the clock period in which a registered output is visible.
  A beat is accepted in cycle ``t`` when ``tvalid`` and ``tready`` are both
  high in that cycle.
- The line cycle counter is 16 bits wide. It is 0 in the first cycle after
  the line domain leaves reset and counts every ``clk_line`` cycle. The
  stamp of a beat is the counter value in the cycle the beat is accepted at
  its rx port. The model counts cycles without wrapping, and every
  comparison of stamps in this document is made on the unwrapped count.
- "The ToD of cycle ``t``" is the value of ``tod`` sampled by the clock edge
  that ends cycle ``t``, which is the edge that accepts a beat of cycle
  ``t``.
- ``N`` is 80. Sizes are those of the full configuration (``WT_CFG_FULL``):
  2 lines, 4 feeds, 1,024 states, 256 keywords, 256 rules, 256 templates of
  128 bytes, 16 filter entries and a 32-entry order queue.

Clocks, resets and ports
------------------------

The line domain runs on ``clk_line`` at 390.625 MHz and holds the whole line
path. The host domain runs on ``clk_host`` at 250 MHz and holds the PCIe
side, the BAR0 registers and the DMA engine. Each domain has its own
active-low asynchronous reset. The reset is asserted at once and released
through a two-stage synchronizer, so a domain leaves reset at the second
rising edge of its clock after its reset pin rises. No port accepts a
transfer while the logic behind it is in reset.

The halves of the clock crossings that belong to one domain are reset by
that domain's reset and otherwise change only on that domain's clock. When
either domain goes down, both sides hold their halves in reset. Each side
then waits, 8 host cycles on the host side and 16 line cycles on the line
side, clears the pointers and toggles that the other side samples, and
signals that it is ready. A side releases its halves when it sees the other
side ready. Until a side has cleared them, the pointers, toggles and words
that the other side samples do not change, so the other side never sees
them move between its clock edges. This holds while every host clock period
holds one or two line clock edges, as the two clock rates give. The
crossings are up again 10 host cycles after a host reset ends, and 17 line
cycles and then 2 to 3 host cycles after a line reset ends.

Top-level ports
~~~~~~~~~~~~~~~

Widths of struct ports are the packed widths of the ``wt_pkg`` types.

.. list-table::
   :header-rows: 1
   :widths: 16 6 18 8 52

   * - port
     - dir
     - width or type
     - domain
     - function and reset behaviour
   * - ``clk_line``
     - in
     - 1
     - line
     - Line clock, 390.625 MHz.
   * - ``rst_line_n``
     - in
     - 1
     - async
     - Line reset, active low.
   * - ``clk_host``
     - in
     - 1
     - host
     - Host clock, 250 MHz.
   * - ``rst_host_n``
     - in
     - 1
     - async
     - Host reset, active low.
   * - ``rx0_tdata``, ``rx1_tdata``
     - in
     - 64
     - line
     - Receive data from the MAC of line 0 and line 1.
   * - ``rx0_tkeep``, ``rx1_tkeep``
     - in
     - 8
     - line
     - Byte enables.
   * - ``rx0_tvalid``, ``rx1_tvalid``
     - in
     - 1
     - line
     - Beat valid.
   * - ``rx0_tlast``, ``rx1_tlast``
     - in
     - 1
     - line
     - Last beat of a frame.
   * - ``rx0_tuser``, ``rx1_tuser``
     - in
     - 1
     - line
     - FCS bad, valid with ``tlast``, ignored on other beats.
   * - ``rx0_tready``, ``rx1_tready``
     - out
     - 1
     - line
     - Register output. Low in reset and in the first cycle after it, high
       otherwise.
   * - ``ord_tdata``
     - out
     - 64
     - line
     - Order stream data to the order-entry engine.
   * - ``ord_tkeep``
     - out
     - 8
     - line
     - Byte enables, all ones except on an order's last beat. A cut beat
       keeps its own data and ``tkeep``.
   * - ``ord_tvalid``
     - out
     - 1
     - line
     - Beat valid. Low in reset.
   * - ``ord_tlast``
     - out
     - 1
     - line
     - Last beat of an order or of a cut order.
   * - ``ord_tuser``
     - out
     - 1
     - line
     - Error flag, set only on the last beat of a cut order and on the
       error beat after a line reset.
   * - ``ord_tready``
     - in
     - 1
     - line
     - Order stream ready. It should stay high (see "Order scheduling").
   * - ``tod``
     - in
     - 64
     - line
     - Time of day, seconds in bits 63:32 and nanoseconds in bits 31:0,
       synchronous to ``clk_line``.
   * - ``kill``
     - in
     - 1
     - async
     - Kill switch, active high, synchronized inside. It must stay high
       for at least two ``clk_line`` periods.
   * - ``cq``
     - in
     - ``wt_req_beat_t`` (381)
     - host
     - Completer requests from the host (BAR0 reads and writes).
   * - ``cq_ready``
     - out
     - 1
     - host
     - Low in host reset and while a request cannot be taken.
   * - ``cc``
     - out
     - ``wt_cpl_beat_t`` (342)
     - host
     - Completions of BAR0 reads. ``cc.valid`` is low in host reset.
   * - ``cc_ready``
     - in
     - 1
     - host
     - Completion ready.
   * - ``rq``
     - out
     - ``wt_req_beat_t`` (381)
     - host
     - Requester requests (DMA reads and writes, MSI-X writes).
       ``rq.valid`` is low in host reset.
   * - ``rq_ready``
     - in
     - 1
     - host
     - Request ready.
   * - ``rc``
     - in
     - ``wt_cpl_beat_t`` (342)
     - host
     - Completions for our reads.
   * - ``rc_ready``
     - out
     - 1
     - host
     - Completion ready, low in host reset.
   * - ``credit``
     - in
     - ``wt_credit_t`` (28)
     - host
     - Flow-control credits available at the controller, registered on
       entry (see "Credits and link").
   * - ``link``
     - in
     - ``wt_link_t`` (26)
     - host
     - Link and configuration sideband, registered on entry, so a change
       acts one host cycle later.
   * - ``h2c1``, ``h2c2``, ``h2c3``
     - out
     - ``wt_fifo_t`` (291)
     - host
     - Host-to-card FIFO data ports of channels H2C1 to H2C3, 32 bytes a
       beat. ``valid`` is low in host reset. A beat holds until it is
       taken, also when the channel halts, and a halt inside a packet
       ends it with a closing beat (see "Port hold rule").
   * - ``h2c1_ready``, ``h2c2_ready``, ``h2c3_ready``
     - in
     - 1
     - host
     - Ready of the H2C ports.
   * - ``c2h2``, ``c2h3``
     - in
     - ``wt_fifo_t`` (291)
     - host
     - Card-to-host FIFO data ports of channels C2H2 and C2H3, 32 bytes a
       beat. The source must hold a beat until it is taken, whatever the
       channel's state.
   * - ``c2h2_ready``, ``c2h3_ready``
     - out
     - 1
     - host
     - Ready of the C2H ports, low in host reset. High while the channel
       runs and its port FIFO has room, whether or not a buffer is open,
       and low from a beat with a bad keep until the halt.

Line 0 is lane A and line 1 is lane B throughout. A handshake on a struct
port uses the struct's ``valid`` field with the matching ``_ready`` port,
and a beat transfers in a cycle where both are high. A source holds a beat
stable until it is accepted.

Line input
----------

Frames
~~~~~~

The MAC presents each frame from the destination address to the end of the
payload. The preamble and the FCS are not on the stream, and the MAC gives
its FCS verdict on ``tuser`` with ``tlast``. Every beat but the last has
``tkeep`` all ones, and the last beat has 1 to 8 ones from bit 0 up. Other
``tkeep`` patterns are outside this specification, and assertions flag them
in simulation.
A 25GBASE-R MAC at 390.625 MHz delivers a frame's beats on consecutive
cycles, and we rely on it: ``tvalid`` stays high from a frame's first beat to
its last. The fixed latency holds only under this rule, because a symbol that
ends a beat waits for the next beat to show whether continuation bytes
follow. Gaps between frames are free.

Every input of an rx port goes into a register before any logic, and
``tready`` is the output of a register that the reset clears. A beat is
accepted in the cycle its ``tvalid`` and ``tready`` are both high. The
receiver takes every beat the port register holds, so it never refuses an
accepted beat and has no backpressure. Its stamp is the cycle in which it was
accepted at the port. A beat presented while ``tready`` is low (in reset or
in the first cycle after it) is not accepted, and the MAC holds it as
AXI4-Stream requires. The receiver discards through the next ``tlast`` after
a reset in any case.

A frame carries one message in one UDP datagram:

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - part
     - bytes
     - content
   * - Ethernet II header
     - 14 or 18
     - destination, source, then either the EtherType or the TPID 0x8100,
       a 2-byte tag and the EtherType
   * - IPv4 header
     - IHL x 4
     - options are skipped
   * - UDP header
     - 8
     - source port, destination port, length, checksum
   * - message
     - UDP length - 8
     - 32-byte message header, then the rest of the message

The UDP checksum is not checked, because the payload is passed on before the
datagram ends. The IPv4 total length and the destination MAC address are
not checked either. Bytes after the UDP payload (Ethernet padding) are
ignored.

Frame checks
~~~~~~~~~~~~

Each frame is checked as below. A frame that fails a check is dropped and
counts once, in one drop counter of its line. A frame that fails a filter
check (1, 3 or 5) counts in ``DROP_FILTER`` even if it also fails a header
check, whatever their order. A frame that ends before the 32nd byte of its
message header is a runt. It counts in ``DROP_RUNT`` unless a check failed
on fields completed in a beat before its last beat, and then that failure
is counted as above. A frame with IHL below 5 has no UDP header, so it
counts in ``DROP_HEADER`` unless step 1 or 3 fails, and it is no runt
once its IHL byte has arrived. A frame that ends before the last byte of
its UDP header is not filtered. The fields of step 4 are complete with the
last byte of the IPv4 header.

.. list-table::
   :header-rows: 1
   :widths: 6 64 30

   * - step
     - check
     - on failure
   * - 1
     - EtherType, after at most one 802.1Q tag, is 0x0800
     - dropped, ``DROP_FILTER``
   * - 2
     - IPv4 version is 4 and IHL is at least 5
     - dropped, ``DROP_HEADER``
   * - 3
     - IPv4 protocol is 17 (UDP)
     - dropped, ``DROP_FILTER``
   * - 4
     - IPv4 header checksum is good, and the MF flag and the fragment
       offset are zero
     - dropped, ``DROP_HEADER``
   * - 5
     - a filter entry matches (see "Multicast filter")
     - dropped, ``DROP_FILTER``
   * - 6
     - UDP length is at least 40
     - dropped, ``DROP_HEADER``
   * - 7
     - message header checks (see "Message header")
     - dropped, ``DROP_HEADER``
   * - any
     - frame ends before the 32nd byte of the message header
     - dropped, ``DROP_RUNT``

A frame that passes every check is a message. Its header goes to sequence
arbitration (see "Sequence arbitration"). Every frame whose ``tlast`` is
accepted counts in ``RX_FRAMES`` of its line, and every frame with ``tuser``
set at ``tlast`` counts in ``FCS_BAD`` of its line, whatever else happens to
it. Frames discarded after a line reset (see "Errors and resets") count in
neither.

A frame whose ``tlast`` beat is accepted in cycle ``t`` is counted in cycle
``t+4``. The receiver presents the count to the register block in cycle
``t+2``, and the counter holds it from cycle ``t+4`` on, so a counter read
sampled on the line side in that cycle or later returns it. A dropped frame
is in its drop counter from cycle ``t+4`` at the latest. The time a BAR0
read takes to reach the line side and to return is not part of these
figures.

Multicast filter
~~~~~~~~~~~~~~~~

The filter has 16 entries of type ``wt_filter_t``. Entry ``i`` matches a
frame on line ``l`` when ``valid`` is set, ``lines[l]`` is set, ``group``
equals the IPv4 destination address and ``udp_port`` equals the UDP
destination port. When several entries match, the lowest index wins. The
entry gives the frame's feed.

.. list-table:: ``wt_filter_t`` (53 bits)
   :header-rows: 1
   :widths: 20 15 65

   * - field
     - bits
     - meaning
   * - ``valid``
     - 52
     - entry in use
   * - ``lines``
     - 51:50
     - bit 0 enables line 0, bit 1 enables line 1
   * - ``feed``
     - 49:48
     - feed number 0 to 3
   * - ``udp_port``
     - 47:32
     - UDP destination port
   * - ``group``
     - 31:0
     - IPv4 destination address, first octet in bits 31:24

The filter in use is the active settings copy. It changes only at a commit
with the settings flag (see "Commits"). The filter step of a frame uses the
active copy of cycle ``s + 1``, where ``s`` is the stamp of the beat that
carries the last byte of the UDP header, and its outcome does not change
later in the frame.

Message header
~~~~~~~~~~~~~~

The message header is the first 32 bytes of the UDP payload. Offsets are
from the start of the message.

.. list-table::
   :header-rows: 1
   :widths: 10 8 22 60

   * - offset
     - bytes
     - field
     - rule
   * - 0
     - 1
     - version
     - must equal 1
   * - 1
     - 1
     - feed
     - must equal the feed of the matching filter entry (all 8 bits
       compared)
   * - 2
     - 1
     - category
     - bits 5:0 are the category, bits 7:6 are ignored
   * - 3
     - 1
     - flags
     - ignored
   * - 4
     - 8
     - sequence
     - 64-bit message sequence number of the feed
   * - 12
     - 8
     - story ID
     - 64-bit story ID, patched into orders
   * - 20
     - 2
     - headline offset
     - from the start of the message, at least 32
   * - 22
     - 2
     - headline length
     - 1 to 256 bytes
   * - 24
     - 8
     - send time
     - ignored

The headline must lie within the UDP payload, so headline offset plus
headline length must not exceed UDP length - 8. A header that breaks any of
these rules drops the frame with ``DROP_HEADER``. The headline is the bytes
at message offsets headline offset to headline offset + headline length - 1.
The bytes of the message after the header and outside the headline are not
scanned.

Truncated frames
~~~~~~~~~~~~~~~~

A message whose frame ends before the headline's last byte is truncated. If
its header won arbitration, its story ends at the frame's last beat, a
``TRUNC`` event and counter are produced, rules are tested on the bytes
received, and at-end rules are not tested. A frame that ends after its
message header but before the headline's first byte is truncated with no
headline bytes, so it fires nothing. The sequence state follows the FCS
verdict as for any other frame.

Sequence arbitration
--------------------

Both lines carry the same feeds. Per feed we keep the first copy of every
sequence number and drop the other copies at their headers. A header is
decided in the cycle its last byte (message byte 31) is at the arbiter,
which is a fixed 2 cycles after the beat was accepted at the rx port. We
call the stamp of that beat the header's stamp, so a header is decided in
cycle stamp + 2.

Window
~~~~~~

Each feed has a base ``B``, a next-expected sequence ``E`` and a window of
64 entries for the sequences ``B`` to ``B+63``. Each entry is in one of four
states:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - state
     - meaning
   * - missing
     - no copy of the sequence holds the entry
   * - in progress
     - a copy won and its frame has not ended yet
   * - received
     - a copy won and its frame ended with a good FCS
   * - closed
     - a copy won, its FCS failed, and one of its orders was already
       complete, so the sequence must not fire again

After a line reset every feed is unsynchronized, has no window, and all its
provisional entries are free. The first header of a feed that wins
synchronizes it with ``B = S``, ``E = S+1`` and ``S`` in progress. The feed
stays synchronized until the next line reset.

``E`` follows the highest sequence taken into the window. When a header wins
into the window or a provisional entry is placed (see "Placement") with a
sequence ``S >= E``, the window advances:

- if ``S > E``, the sequences ``E`` to ``S-1`` are reported by one ``GAP``
  event (see "Gap reports"),
- ``E`` becomes ``S+1``,
- if ``E - B`` is then above 48, ``B`` becomes ``E - 48``.

So ``E`` is never more than 48 above ``B``, and at least 16 entries at or
above ``E`` stay in the window. An entry keeps its state while it stays in
the window. An entry that enters the window is missing, and one that leaves
it is forgotten, so a missing sequence that leaves the window is not
reported again. For example, after a first header of 100 (``B`` = 100,
``E`` = 101), a header of 163 wins and reports 101 to 162 in one ``GAP``
event, ``E`` becomes 164 and ``B`` 116. A header of 180 then goes
provisional, and one of 115 is stale.

Provisional entries
~~~~~~~~~~~~~~~~~~~

Each line has one provisional entry per feed, eight in all. An entry holds
a story whose header won outside the window until the story's sequence is
placed into the window or given up. It has a sequence, the story number of
its header and a state:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - state
     - meaning
   * - free
     - holds nothing
   * - in progress
     - the frame has not ended, or its FCS was bad and the order unit's
       answer has not been taken yet
   * - good
     - the frame ended with a good FCS and the entry waits for placement
   * - closed
     - the FCS failed and one of the story's orders was already complete

An entry in progress or good is busy. A header whose outcome below is
"provisional" wins if its line's entry of its feed is free or closed, and
the entry becomes (``S``, in progress) with the header's story number. A
closed entry is replaced this way. If the entry is busy, the header is
dropped and counted in ``STALE``.

A closed entry keeps its sequence from winning again until it is replaced
or the window covers its sequence. In the second case the sequence becomes
closed in the window and the entry is freed.

Header outcomes
~~~~~~~~~~~~~~~

A header with sequence ``S`` of feed ``f`` on line ``l`` is judged on the
state at the start of its decision cycle. The rows are tried in order.

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - condition
     - outcome
   * - lane B, and lane A's header of the same cycle has feed ``f`` and
       sequence ``S`` and wins
     - dropped, ``DUPLICATE``
   * - feed ``f`` is unsynchronized, and the header is on lane A or is the
       only one of feed ``f`` in its cycle
     - wins, first header of the feed (see "Window")
   * - feed ``f`` is unsynchronized, and the header is on lane B while lane
       A has a header of feed ``f`` in the same cycle
     - provisional
   * - the first header of feed ``f`` was decided in the previous cycle, and
       ``S`` is its sequence
     - dropped, ``DUPLICATE``
   * - the first header of feed ``f`` was decided in the previous cycle, any
       other ``S``
     - provisional
   * - a provisional entry of feed ``f``, on either line and in any state
       but free, holds ``S``
     - dropped, ``DUPLICATE``
   * - ``B <= S <= B+63``, entry missing
     - wins, entry in progress, and the window advances if ``S >= E``
   * - ``B <= S <= B+63``, entry in progress, received or closed
     - dropped, ``DUPLICATE``
   * - ``S >= B+64``
     - provisional
   * - ``S < B``
     - dropped, ``STALE``

A header that wins starts a story and counts in ``STORIES``. A story is a
window story when its header wins as the first header of its feed or into
the window, and a provisional story when it wins into a provisional entry.
Note that a duplicate whose header arrives while the winner is in progress
is dropped, even if the winner later fails its FCS.

FCS verdicts
~~~~~~~~~~~~

Let ``t`` be the stamp of the last beat of a winning story's frame. The
arbiter applies its FCS verdict in cycle ``t+3``, the cycle the verdict
reaches the order unit. The order unit answers every verdict in cycle
``t+4``, and for a bad FCS the answer is revert or close. It answers close
exactly when at least one order of the story is complete (see "FCS
retraction"). The arbiter takes the answer in cycle ``t+5`` and ignores the
answer to a good verdict. A truncated frame is treated by its FCS verdict
alone.

.. list-table::
   :header-rows: 1
   :widths: 19 27 27 27

   * - story
     - FCS good, cycle ``t+3``
     - FCS bad, revert, cycle ``t+5``
     - FCS bad, close, cycle ``t+5``
   * - window story
     - entry received
     - entry missing, ``REVERT`` event and counter
     - entry closed
   * - provisional story
     - entry good, placed later
     - entry freed, no event
     - entry closed

The verdict of a window story whose sequence has left the window changes no
entry, but its revert still gives the ``REVERT`` event and counter. A
``REVERT`` event is the gap report of the reverted sequence, so that a gap
fill from the other line can recover the story. A revert of a provisional
story gives no event, because the window reports its sequence in the
``GAP`` run that takes ``E`` past it, before or after the revert.

Placement
~~~~~~~~~

Good entries are placed into the window one at a time. In every cycle
without a placement, the arbiter examines the entry with the lowest feed
number, line 0 before line 1, among those good at the start of the cycle.
It places the examined entry in the next cycle if no header of that feed,
whatever its outcome, is decided in the examining cycle or in the next.
Otherwise the next cycle examines again. A placement therefore comes in
cycle ``t+5`` at the earliest, and placements are at least two cycles
apart.

Placing the entry of sequence ``S`` frees it and acts on the window of its
feed:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - sequence
     - effect
   * - ``S < B``
     - none
   * - ``B <= S < E``
     - ``S`` becomes received
   * - ``S >= E``
     - the window advances, and ``S`` becomes received

A sequence that was still above the window is thus placed with one ``GAP``
event for ``E`` to ``S-1`` and leaves ``B`` at ``S-47``. A busy entry of the
other line stays provisional even when its sequence is now inside the
window, and it is placed in its own turn.

Gap reports
~~~~~~~~~~~

Each window advance with ``S > E`` gives one ``GAP`` event, which counts
once in ``GAP``. Two headers of one feed that win into the window in one
cycle advance it in ascending order of sequence, each with its own run.
``GAP`` and ``REVERT`` events carry these fields, and their other fields are
zero:

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - field
     - ``GAP``
     - ``REVERT``
   * - ``lane``
     - line of the winning header or of the placed entry
     - line of the story
   * - ``feed``
     - feed
     - feed
   * - ``story``
     - story number of the winning header or of the placed entry
     - story number
   * - ``seq``
     - ``E``, the first sequence of the run
     - the reverted sequence
   * - ``story_id``
     - number of sequences in the run, ``S - E``
     - 1
   * - ``cycle``
     - decision cycle of the header (stamp + 2), or placement cycle
     - ``t+5``

Ordering of decisions
~~~~~~~~~~~~~~~~~~~~~

- Every header decided in cycle ``c`` is judged on the state at the start of
  cycle ``c``. Whatever changes in cycle ``c`` (header wins, verdicts,
  answers, placements) is seen by the headers decided in cycle ``c+1`` and
  later. So a revert or close is seen by every header with stamp ``t+4`` or
  later and by no header with an earlier stamp, and a placement in cycle
  ``p`` by every header with stamp ``p-1`` or later.
- Two headers decided in one cycle do not see each other's outcome, except
  through the rows for a lane A winner of the same sequence and for the
  first header of a feed. Two copies of one sequence can therefore never
  both win when they arrive in the same or adjacent cycles.
- The story number is a single 8-bit counter for both lanes, 0 after a line
  reset, incremented for each winning header, lane A first within a cycle.
  Story numbers wrap after 256 stories.

Known limits
~~~~~~~~~~~~

- A ``GAP`` run covers every sequence from ``E`` to ``S-1``. That
  includes a sequence held by a provisional entry, and one closed in the
  window after its provisional entry closed, although a copy of it has won.
  Later copies of it are still dropped as duplicates.
- A header above the window whose line's entry of its feed is busy is
  dropped as ``STALE``, although it may be the only copy of its sequence.
- A closed entry replaced while its sequence is still above the window no
  longer protects that sequence, so a later copy can win and fire again.

Symbol maps
-----------

Each feed has a map of 256 entries of type ``wt_map_entry_t``, indexed by
the byte value. A headline is mapped byte by byte into a stream of 6-bit
symbols. Eight bytes a cycle are mapped, so the mapping never limits the
line rate.

.. list-table:: ``wt_map_entry_t`` (8 bits)
   :header-rows: 1
   :widths: 20 15 65

   * - field
     - bits
     - meaning
   * - ``action``
     - 7:6
     - ``wt_map_act_e`` below
   * - ``symbol``
     - 5:0
     - symbol emitted by ``EMIT`` and ``BLANK``

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - action
     - code
     - effect
   * - ``EMIT``
     - 0
     - emits the entry's symbol
   * - ``DROP``
     - 1
     - emits nothing
   * - ``BLANK``
     - 2
     - emits the entry's symbol unless the last symbol emitted in this
       headline came from a ``BLANK`` entry, so a run of blanks keeps its
       first
   * - ``CONT``
     - 3
     - emits nothing, and the byte belongs to the symbol that the byte just
       before it emitted or extended. After any other byte (a dropped
       byte, a collapsed blank or a dropped continuation byte) and as the
       headline's first byte it is dropped.

Dropped bytes and continuation bytes do not end a run of blanks, and a
leading blank of a headline is emitted. Each symbol carries the stamp of the
beat that holds the last byte belonging to it, which is its own byte or its
last continuation byte. A continuation byte can lie in a later beat than
the symbol's own byte, and the symbol then takes the later stamp. Positions
number the symbols of a headline from 0. A headline has at most 256 symbols.

Default map
~~~~~~~~~~~

After a line reset every map of both copies holds the default map
(``wt_default_map`` in the package):

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - bytes
     - action
     - symbol
   * - 0x61 to 0x7A (a to z)
     - ``EMIT``
     - 1 to 26
   * - 0x41 to 0x5A (A to Z)
     - ``EMIT``
     - 1 to 26
   * - 0x30 to 0x39 (digits)
     - ``EMIT``
     - 27 to 36
   * - 0x20, 0x09, 0x0A, 0x0D
     - ``BLANK``
     - 0
   * - other bytes below 0x20, and 0x7F
     - ``DROP``
     - 63
   * - 0x21 to 0x2F
     - ``EMIT``
     - 37 to 51 (byte - 0x21 + 37)
   * - 0x3A to 0x40
     - ``EMIT``
     - 52 to 58 (byte - 0x3A + 52)
   * - 0x5B to 0x60
     - ``EMIT``
     - 59 + (byte bits 1:0), so 0x5C and 0x60 give 59, 0x5D gives 60,
       0x5E gives 61, 0x5B and 0x5F give 62
   * - 0x7B to 0x7E
     - ``EMIT``
     - 63
   * - 0x80 to 0xBF (UTF-8 continuation)
     - ``CONT``
     - 63
   * - 0xC0 to 0xFF
     - ``EMIT``
     - 63

Maps have an active and a shadow copy. All four feed maps share one version
bit. A story uses the map copy latched at its header.

Automaton image
---------------

An image is a complete transition function over up to 1,024 states. Each
state stands for a string of symbols that is a prefix of some keyword, and
its depth is the length of that string. State 0 is the root (the empty
string). For a state ``s`` and a symbol ``x``, the next state is the state
of the longest suffix of ``s`` followed by ``x`` that is a keyword prefix.
Keywords are 1 to 16 symbols long and have IDs 0 to 255. The image is
stored in four tables, each in an active and a shadow copy that share the
image version bit.

- **Root row.** 64 entries of 10 bits. Entry ``x`` is the next state of the
  root on symbol ``x``, either a depth-1 state or 0.
- **Depth-2 map.** For each symbol ``p``, a 64-bit mask ``mask[p]`` and a
  10-bit base ``base[p]``. Bit ``x`` of ``mask[p]`` is set when the
  two-symbol string ``p x`` is a keyword prefix, and that state is
  numbered ``base[p] + popcount(mask[p] & ((1 << x) - 1))`` (a 10-bit
  sum, modulo 1,024). The image builder numbers depth-2 states this way.
- **Buckets.** Two banks of 512 buckets of 4 ways. Each way is a
  ``wt_way_t`` and holds one stored transition ``(state, symbol) -> next``.
  The buckets hold exactly the transitions whose next state has depth three
  or more. A transition into bank ``b`` must sit in bucket
  ``hash_b(state, symbol)`` of that bank.
- **Output lists.** For each state, up to four keyword IDs (``wt_out_list_t``).
  The list of a state holds every keyword that is a suffix of the state's
  string, its own keyword included.

.. list-table:: ``wt_way_t`` (27 bits)
   :header-rows: 1
   :widths: 20 15 65

   * - field
     - bits
     - meaning
   * - ``valid``
     - 26
     - way in use
   * - ``state``
     - 25:16
     - from state
   * - ``symbol``
     - 15:10
     - symbol
   * - ``next``
     - 9:0
     - next state

``wt_out_list_t`` is four ``wt_out_t`` of 9 bits (``valid`` in bit 8,
``id`` in bits 7:0), with entry 3 in bits 35:27, entry 2 in 26:18, entry 1
in 17:9 and entry 0 in 8:0.

Bucket hash
~~~~~~~~~~~

Each bank has its own H3 hash. The key is the 16-bit value
``{state[9:0], symbol[5:0]}`` (state in bits 15:6). Bit ``i`` (0 to 8) of
the bucket number in bank ``b`` is the parity of ``key & mask_b[i]``.
``mask_b[i]`` is the 16-bit function ``xorshift16`` applied ``i+1`` times
to the seed of bank ``b``. The seeds are 0x5A17 for bank 0 and 0xC3E1 for
bank 1. All arithmetic is on 16 bits:

.. code-block:: c

   uint16_t xorshift16(uint16_t x)
   {
       x ^= (uint16_t)(x << 7);
       x ^= (uint16_t)(x >> 9);
       x ^= (uint16_t)(x << 8);
       return x;
   }

The masks this gives, for checking a model:

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 10 10 10 10 10 10 10

   * - bank
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - 0
     - 0xEEBF
     - 0xD667
     - 0x7095
     - 0x3208
     - 0x2513
     - 0x69C5
     - 0x8B00
     - 0x0E05
     - 0x8F83
   * - 1
     - 0x4B78
     - 0xF403
     - 0x0CF9
     - 0x3141
     - 0x1889
     - 0x7B27
     - 0x3BD3
     - 0xE83A
     - 0xB540

For example (state 5, symbol 3) hashes to bucket 502 in bank 0 and 184 in
bank 1, and (state 1023, symbol 63) to 133 and 26.

Step rule
~~~~~~~~~

One step takes the current state ``s``, the symbol ``x`` and the previous
symbol ``p`` of the headline. The next state is:

1. the ``next`` of a valid way with ``state = s`` and ``symbol = x`` in
   bucket ``hash_0(s, x)`` of bank 0 or bucket ``hash_1(s, x)`` of bank 1
   (if the image holds more than one such way, bank 0 before bank 1 and the
   lower way first);
2. else, when this is not the first step of the window and bit ``x`` of
   ``mask[p]`` is set, ``base[p] + popcount(mask[p] & ((1 << x) - 1))``;
3. else root row entry ``x``.

Every step takes the same time, hit or miss.

Acceptance limits
~~~~~~~~~~~~~~~~~

The image builder accepts a keyword set only if all of these hold, and
rejects it otherwise:

- at most 1,024 states, the root included;
- at most 4 keywords in the output list of any state;
- at most 4,096 stored transitions (transitions into states of depth three
  or more);
- a placement of the stored transitions into the two banks exists in which
  no bucket holds more than 4.

The last two are separate limits, because a set with many keywords ending
in one pair of symbols can fail placement below 4,096.

Windows
~~~~~~~

The symbols of a headline are scanned in windows of 16 reported positions.
Window 0 covers positions 0 to 15 and starts at position 0 from the root,
with no warm-up. Window ``k > 0`` starts from the root at position
``16k-15``, steps through position ``16k+15`` (or the headline's last
symbol) and reports positions ``16k`` to ``16k+15``. The first 15 steps of
window ``k > 0`` are its warm-up. Because a keyword is at most 16 symbols,
each reported position reaches the same output list as one automaton run
over the whole headline would.

The result of a position is the output list of the state entered at that
position. A headline is scanned wholly by the image latched at its header.

Release and seen vector
-----------------------

Results are released per lane at a fixed time. For every headline beat with
stamp ``s`` that is the stamp of at least one symbol, or that is the
headline's last beat, there is one release in cycle ``s + 73``. It carries:

- the released set, the union of the valid IDs in the results of the
  positions whose symbol stamp is ``s``;
- the seen vector, the union of the released sets of the story up to and
  including this release (256 bits, restarted at the story's first
  release);
- whether the beat is the headline's last beat, and whether the headline
  was truncated.

The results of beat ``s`` are read in cycle ``s + 71``. A position whose
result has not been written by then is a late hit. It adds nothing to the
released set and produces a ``LATE_HIT`` event and counter.

A window ``k > 0`` that finds no free scan context in the cycle it is ready
is dropped. Window 0 waits up to 8 cycles for a context and is then dropped
the same way. A dropped window produces a ``NO_CONTEXT`` event and counter,
and its positions add nothing to any released set. The latency budget rules
out late hits and dropped windows, so they mark a design fault.

Rules
-----

There are 256 rules of type ``wt_rule_t``, in an active and a shadow bank.
A story is evaluated under the rule bank latched at its header.

.. list-table:: ``wt_rule_t`` (129 bits)
   :header-rows: 1
   :widths: 22 15 63

   * - field
     - bits
     - meaning
   * - ``enable``
     - 128
     - rule in use
   * - ``at_end``
     - 127
     - 1 tests the rule once at headline end, 0 on match
   * - ``rearm``
     - 126
     - 1 re-arming, 0 one-shot
   * - ``required[3]`` to ``required[0]``
     - 125:90
     - four ``wt_kw_ref_t`` of 9 bits (``valid`` in the top bit, ``id``
       below), ``required[3]`` in 125:117 down to ``required[0]`` in 98:90
   * - ``excluded[1]``, ``excluded[0]``
     - 89:72
     - two ``wt_kw_ref_t``, ``excluded[1]`` in 89:81, ``excluded[0]`` in
       80:72
   * - ``category_mask``
     - 71:8
     - bit ``c`` enables category ``c``
   * - ``template_index``
     - 7:0
     - template of the rule's order

A rule is written as three 64-bit words (``WT_TBL_RULE``). Word ``w`` holds
bits ``64w+63`` to ``64w`` of the struct, with bits 191:129 zero. So word 0
holds ``category_mask[55:0]`` in bits 63:8 and ``template_index`` in bits
7:0, word 1 holds ``at_end`` (bit 63), ``rearm`` (62), the required IDs
(61:26), the excluded IDs (25:8) and ``category_mask[63:56]`` (7:0), and
word 2 holds ``enable`` in bit 0.

Fire semantics
~~~~~~~~~~~~~~

Let ``R`` be the released set and ``V`` the seen vector of a release of a
story with category ``c``. Rule ``j`` fires at that release when all of
these hold:

- ``enable`` is set and rules are enabled (a commit has been applied since
  the last line reset);
- ``category_mask[c]`` is set;
- the rule is armed, or it is re-arming;
- the pair (story, rule ``j``) has not fired before;
- no valid excluded ID is in ``V`` (``V`` includes this release);
- for an on-match rule: it has at least one valid required ID, every valid
  required ID is in ``V``, and at least one valid required ID is in ``R``;
- for an at-end rule: this is the release of the headline's last beat, the
  headline is not truncated, and every valid required ID is in ``V``.

An on-match rule with no valid required ID never fires, and an at-end rule
with none fires on category alone. The trigger beat of a fire is the beat
of the release, which for an on-match rule is the beat that holds the last
byte of the keyword that completed it (continuation bytes included).

Armed flags
~~~~~~~~~~~

Each rule number has one armed flag, shared by both lanes and both banks.

- A one-shot rule clears its flag when it fires. A re-arming rule never
  changes its flag.
- The flags are cleared by a line reset. A write of 1 to a bit of the
  ARM register sets that flag.
- A one-shot rule whose order is retracted for a bad FCS is re-armed
  automatically (see "FCS retraction").
- When lane A and lane B could fire the same one-shot rule in the same
  cycle, lane A fires and lane B does not. A fire in cycle ``f`` is seen as
  a clear by every fire from cycle ``f+1`` on. The cycle of a fire here is
  the cycle its fire record reaches the order unit's port (``T + 76``).
- A set (an ARM write or an automatic re-arm) in cycle ``f`` is seen, like
  a clear, by every fire from cycle ``f+1`` on. A set that meets a clear in
  the same cycle leaves the flag set.

The fires of one release of one lane form one fire record, and each fired
rule gives one order, in ascending rule number. ``FIRES`` counts fire
records. The caps and the kill switch are not part of the rule test. They
act in the order unit when an order would start.

Templates and orders
--------------------

There are 256 templates of up to 128 bytes, each with a descriptor of type
``wt_tmpl_desc_t``, in an active and a shadow version that share one
version bit. Template data is written as 16 words per template, and byte
``8w+i`` of the template is bits ``63-8i`` to ``56-8i`` of word ``w``
(byte 0 in bits 63:56).

.. list-table:: ``wt_tmpl_desc_t`` (32 bits)
   :header-rows: 1
   :widths: 24 12 64

   * - field
     - bits
     - meaning
   * - ``length``
     - 31:24
     - order length in bytes
   * - ``order_id_en``
     - 23
     - patch the client order ID
   * - ``order_id_offset``
     - 22:16
     - its byte offset
   * - ``story_id_en``
     - 15
     - patch the story ID
   * - ``story_id_offset``
     - 14:8
     - its byte offset
   * - ``trigger_en``
     - 7
     - patch the trigger time
   * - ``trigger_offset``
     - 6:0
     - its byte offset

A length of 0 is sent as 1 byte and a length above 128 as 128 bytes, and
``length`` below means the length sent. The host should keep every enabled
field inside the order (offset + 8 at most the length). Patched bytes that
fall past the length are not sent.

An order is the template's first ``length`` bytes with these fields
written over them, each 8 bytes big-endian (most significant byte at the
offset):

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - value
   * - client order ID
     - a 64-bit counter that restarts from the active ORDER_ID value after
       a line reset and whenever a settings commit changes that value, and
       is incremented by one for every order that starts (a replay keeps
       the ID of its first start)
   * - story ID
     - the story ID of the message header
   * - trigger time
     - the keyword-end stamp, the ToD of the trigger beat's cycle

When fields overlap, the client order ID is written over the story ID,
which is written over the trigger time.

An order is sent as ``ceil(length/8)`` beats. Byte ``8b+i``
of the order is byte ``i`` of beat ``b`` (``ord_tdata[8i+7:8i]``). The last
beat has ``tlast`` and ``(length-1) mod 8 + 1`` ones in ``tkeep`` from bit
0, the others have ``tkeep`` all ones, and ``tuser`` is 0 on every beat of
an order that is not cut.

The template version of a story is latched at its header, together with the
image, map and rule versions. Every order of the story, replays included,
uses that template version and the template index from that rule bank. The
version stays in use for the story and its orders as given in "Versions in
use".

Order scheduling
----------------

Orders and due cycles
~~~~~~~~~~~~~~~~~~~~~

A fire record with trigger beat stamp ``T`` reaches the order unit's port in
cycle ``T + 76`` and is registered there, so the order unit takes it in cycle
``r = T + 77``. Each of its orders is due in cycle ``d = T + 80``. The first
order of a story is the order of the lowest-numbered rule in the story's
first fire record. Every other order is a further order, and a cut order
waiting to be sent again is the replay.

A first order keeps its role when it is not created or is dropped, and
no other order of the story takes its place.

The order unit decides two cycles ahead of the port. In cycle ``i`` it
issues at most one beat into a 4-beat output buffer, and a beat issued in
cycle ``i`` can be presented from cycle ``i + 2``, which we call its slot.
With ``ord_tready`` high every beat is presented in its slot, so the rules
below, which are stated in slots, are then rules of the port. "Stream
stalls" gives what a low ``ord_tready`` changes.

An order is picked for slot ``c`` in cycle ``c - 2`` and issues its first
beat then. It starts in the cycle its first beat is presented. The stream is
free for slot ``c`` when every order picked earlier has issued its last beat,
or its cut beat, before cycle ``c - 2``.

Queue
~~~~~

The order queue holds orders that wait to be picked, in 8 entries for first
orders and 24 for further orders. An order takes an entry from its creation
until it is picked or dropped. The orders being sent and the replay take no
entry. Each part of the queue is a FIFO in creation order.

- A first order is created in cycle ``r`` if fewer than 8 first orders wait
  at the start of that cycle, lane A's first order of the same cycle
  counting for lane B. Otherwise it is logged as ``QUEUE_FULL`` in cycle
  ``r``.
- The other orders of a fire record are created by the expander of its
  lane, one order per cycle in rule order. The expander works off one
  record at a time, and up to 4 more records wait for it. A record reaches
  the expander in cycle ``r + 1``. In every cycle the expander takes up the
  record it is working off, else the oldest waiting record, else the record
  that reaches it in that cycle, and creates the next order of that record.
- A further order is created if fewer than 24 further orders wait at the
  start of the cycle, lane A's order of the same cycle counting for lane B.
  Otherwise it is logged as ``QUEUE_FULL`` in that cycle.
- A record that reaches the expander and is not taken up waits if fewer
  than 4 records wait after the take-up of that cycle. Otherwise the orders
  it leaves to the expander are dropped together, with one ``QUEUE_FULL``
  record (naming its lowest such rule) and one count, in cycle ``r + 1``.
- A record of a story whose FCS verdict is bad goes through the expander in
  the same way, and each of its orders is logged as ``RETRACTED`` instead of
  created (see "FCS retraction").

Start rules
~~~~~~~~~~~

For every slot ``c`` that is free, and in whose cycle ``c - 2`` the output
buffer has room (see "Stream stalls"), one order is picked in cycle
``c - 2``, in this priority:

1. the first order with the earliest due cycle among those with
   ``d <= c``, lane A before lane B for equal due cycles;
2. the replay;
3. the oldest further order with ``d <= c``, among the further orders
   created in cycle ``c - 2`` or earlier.

Neither a replay nor a further order is picked for slot ``c`` when a first
order that waits in cycle ``c - 2`` is due in slot ``c + 1``. The pick sees
the fire records, verdicts and kill state of cycle ``c - 2`` and earlier.

The picked order is then checked, in this order, for a bad verdict of its
story (``RETRACTED``), for age (``QUEUE_FULL``, see "Story age"), against
the kill switch (``KILLED``), the per-story cap (``CAP_STORY``) and the
per-second cap (``CAP_SECOND``). A replay is checked only for a bad verdict,
age and the kill switch. If a check fails, the order is dropped and logged
in cycle ``c``, and the next pick is made for slot ``c + 1``. An order being
sent goes on as if no order had been picked. Otherwise the picked order's
first beat is issued for slot ``c``.

It follows that a first order whose stream is free leaves exactly at its
due cycle, and that further orders of one fire leave back to back in rule
order, each no earlier than its due cycle, whenever the stream is free.

Cut and replay
~~~~~~~~~~~~~~

When a first order starts in slot ``c`` (it is picked and passes its
checks) while a further order that is not a replay has beats left to issue,
that further order is cut:

- its latest issued beat, the one in slot ``c - 1``, is its last, with
  ``tlast`` and ``tuser`` set and its own data and ``tkeep`` all ones;
- the cut order becomes the replay and is sent again whole, with the same
  template version and the same client order ID;
- a ``CUT`` event is logged and counted when the cut beat is accepted.

A first order and the replay are never cut for a first order. A first order
that is due while another first order or the replay is being sent waits
and is late. A further order is therefore cut at most once, and there is at
most one replay. Even while first orders come closer than one order length
apart, every further order therefore leaves, or is dropped with a record
within the bound of "Story age", and first orders whose stream is free stay
exact.

Late orders
~~~~~~~~~~~

An order whose first beat is accepted in cycle ``a`` has a delay of
``a - d`` (for a replay, ``d`` of its order). With a delay above zero an
order is logged as ``ORDER_LATE`` with the delay and counts in
``ORDERS_LATE``, otherwise it is logged as ``ORDER``. ``ORDERS`` counts
every order that starts, replays included. Every start of a replay is logged
as ``ORDER_LATE`` and does not count in ``ORDERS_LATE`` again.

Story age
~~~~~~~~~

Story numbers are 8 bits, so the order unit bounds how long an order can
keep one. A story's number reaches the order unit in cycle stamp + 3 of its
header. Let ``n`` in cycle ``x`` be the newest story number that reached the
order unit before ``x`` (lane B's when both lanes' numbers arrive in one
cycle), so a header with stamp ``h`` sets ``n`` from cycle ``h + 4``. An
order or fire record of story ``s`` is stale in every cycle in which
``(n - s) mod 256`` is 96 or more. After a line reset ``n`` is 0.

- A stale order that waits, in the queue or as the replay, is dropped when it
  is picked, and in every cycle in which no order is picked from its part of
  the queue a stale order at the head of that part is dropped. The replay is
  dropped in the first cycle after its cut in which it is stale. Each is
  logged as ``QUEUE_FULL`` in the cycle it is dropped (for a pick, slot
  ``c``).
- A stale fire record in an expander, or one that arrives stale, is dropped
  whole when the expander would take it up, with one ``QUEUE_FULL`` record
  naming its next rule, and a stale first order is not created.
- A verdict does not act on a stale order, and a stale order does not count
  for a per-story cap. An order being sent when it becomes stale goes on.

A stale order waits at most until the orders ahead of it in its part of the
queue have left, and they are stale too within 96 more stories, so every
waiting order is started or dropped before its story number comes round
again, at most 24 cycles after the orders ahead of it are stale. A story
number is never shared by two stories inside the order unit while every
headline is released before 256 newer stories have reached the order unit.
The rule unit and the order unit keep a story's rule bank and fields by its
lane and number, so a later headline, which needs a headline offset of
thousands of bytes, has its orders retracted and capped together with those
of the newer story of its number.

Caps
~~~~

- The per-story cap (``story_cap``) limits the orders of one story that
  start. The count covers every order of the story, whatever the lane, and
  lives until the story's number is used again. A replay does not count
  again.
- The per-second cap (``second_cap``) limits orders that start in one
  second of the ToD. The count restarts when the seconds field of ``tod``
  changes: if ``tod[63:32]`` of cycle ``t`` differs from that of cycle
  ``t-1``, orders picked for slot ``t+3`` or later count in the new
  second.
- A cap of 0 lets no order start. Both caps are active settings and change
  only at a commit with the settings flag. Both are 0 after a line reset.

Kill
~~~~

The kill state is sticky. It is set by the ``kill`` pin and by a KILL
register write, and cleared only by a KILL register write while the pin is
low. Let ``k`` be the first cycle at whose closing edge the synchronizer
captures the pin high. Then:

- kill is active from cycle ``k+3`` (visible in the KILL register);
- every order picked for slot ``k+4`` or later while it stays active is
  dropped and logged as ``KILLED`` in its slot;
- an order that has issued a beat and whose own last beat has not been
  presented by cycle ``k+3`` issues no more beats. Its latest issued beat is
  its last, with ``tlast`` and ``tuser``, and it is logged as ``KILLED`` when
  that beat is accepted. It is not replayed. With ``ord_tready`` high the
  cut beat is the one in slot ``k+4``.

A KILL register set acts the same way with ``k+2`` replaced by the cycle
the set reaches the line domain.

FCS retraction
~~~~~~~~~~~~~~

The FCS verdict of a story whose frame's last beat has stamp ``t`` reaches
the order unit in cycle ``v = t + 3``. With a good FCS the story's orders
go on. With a bad FCS:

- an order of the story is complete when its own last beat (not a cut
  beat) was presented in cycle ``v`` or earlier. If any order of the story
  is complete, the decision is close, else revert. Each complete order is
  logged as ``UNRETRACTABLE`` in cycle ``v`` and counts once;
- an order of the story that has issued a beat and is not complete issues
  no more beats, and its latest issued beat is its last, with ``tlast`` and
  ``tuser``. With ``ord_tready`` high that is its beat in slot ``v+1``, or
  its first beat when it was picked in cycle ``v-1`` or ``v-2``. It is
  logged as ``RETRACTED`` when that beat is accepted and is not replayed;
- the story's queued orders and its replay are dropped when they are picked,
  each logged as ``RETRACTED`` in its slot. An order already cut (for a first
  order or by the kill switch) keeps its cut and its record;
- the orders of the story's fire records in an expander, and of every fire
  record of the story that arrives after ``v``, are logged as ``RETRACTED``
  by the expander, one order per cycle, with cycle ``v`` or, for a later
  fire, its arrival cycle ``r``;
- if the rule of a retracted order is one-shot, its armed flag is set again
  for every fire record that reaches the order unit's port in cycle
  ``x + 3`` or later (a set in cycle ``x + 2``), where ``x`` is ``v`` for
  orders that existed at ``v`` and ``r`` for a fire record taken after
  ``v``. A fire record that reaches the port in cycle ``x + 2`` still finds
  the rule disarmed. For a fire record taken after ``v`` the first such
  cycle is ``T + 80`` of that record, four cycles after it reached the
  port.

The order unit keeps the fields of up to 8 complete orders per lane for the
story whose frame is still arriving. ``UNRETRACTABLE`` records of further
complete orders are counted and dropped as if the event queue were full.

Each order carries its 8-bit story number. A verdict acts only on the
orders of its own story, because a story number is never shared by two
stories inside the order unit (see "Story age").

When several causes cut one order on the same beat, one event is logged,
``RETRACTED`` before ``KILLED`` before ``CUT``. Only an order logged as
``CUT`` is replayed.

Stream stalls
~~~~~~~~~~~~~

``ord_tready`` should stay high. When it is low, the presented beat is held
and no beat is lost, and a held beat is never changed. The output buffer
presents beats in issue order, each in its slot or, when older beats still
wait, as soon as they have been accepted.

The output buffer has room in cycle ``i`` when fewer than 4 beats issued
before ``i`` have not been accepted before ``i``. A beat, of a new order or
of the order being sent, is issued only in a cycle with room. With
``ord_tready`` high there is always room. The line-reset beat (see "Line
reset") counts as an issued beat.

All scheduling rules act at issue, so with ``ord_tready`` low:

- a pick waits for a cycle with room, so picks and slots shift by the
  cycles without room, and an order picked for slot ``c`` may start later;
- every order whose first beat is accepted after its due cycle is late, with
  the delay of "Late orders";
- a cut (for a first order, a kill or a bad verdict) marks the order's
  latest issued beat as its last, which can be a beat behind the held one.
  If that is the order's first beat, the order is sent as that one beat
  with ``tlast`` and ``tuser``;
- no order is dropped because of a stall. Orders that wait are dropped only
  by the rules above, and a long stall can make them stale (see "Story
  age").

Line reset
~~~~~~~~~~

``ord_tvalid`` is low during a line reset and in the first cycle after it,
because the port is a register cleared by the reset. In the second cycle
after it, the order unit presents one beat with ``tdata`` zero, ``tkeep`` all ones,
``tlast`` and ``tuser`` set, held until accepted. It closes any order the
reset cut, as an error downstream. Orders follow only after it.

Timing summary
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - step
     - cycle
   * - trigger beat accepted at the rx port
     - ``T``
   * - header decided (for the header beat)
     - stamp + 2
   * - release of the beat
     - ``T + 73``
   * - fire record at the order unit's port
     - ``T + 76``
   * - fire record taken from the port register
     - ``T + 77``
   * - first beat of the order, stream free
     - ``T + 80``
   * - verdict at the order unit, last frame beat at ``t``
     - ``t + 3``
   * - revert or close seen by headers
     - stamp ``t + 4`` and later

The receiver parses and decides on its port register, so a beat leaves it
two cycles after it was accepted at the port and the port register takes no
cycle of the budget. The order unit registers the fire at its port and takes
4 cycles from the fire record to the first beat, one of them for that
register. The latency budget totals 79 of the 80 cycles (design review, row
DR-10).

Time and stamps
---------------

Every event and order carries stamps that are exact to the line cycle. The
time unit keeps the ToD of the last 128 cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - stamp
     - value
   * - frame start
     - ToD of the cycle the frame's first beat was accepted
   * - keyword end
     - ToD of the trigger beat's cycle (for an at-end rule, the headline's
       last beat), patched into orders as the trigger time
   * - fire
     - ToD of the cycle the order's first beat was accepted

Events
------

Every unit that logs produces at most one record a cycle and queues records
internally (16 in the order unit, 4 in each unit that logs ``LATE_HIT`` or
``NO_CONTEXT``). The host domain keeps a 2-record queue per logging unit,
served round robin, and the records then wait in a 256-record event FIFO
that the host reads through BAR0 (see "Event window") or receives on
channel C2H0 (see "Host layout"). A record that finds
a queue or the crossing full, or that is produced while the host domain is
in reset, is dropped whole and counted in ``EVENTS_DROPPED``. Counters
count an event when it is produced, so a dropped record still counts. The
line path never waits for the log. The order of records in the FIFO is not
specified, and the ``cycle`` field of each record places it. Each record of
kind ``GAP``, ``REVERT``, ``TRUNC``, ``QUEUE_FULL``, ``LATE_HIT``,
``NO_CONTEXT`` or ``LINE_RESET`` counts one event for MSI-X vector 8 when it
is written into the event FIFO, so a dropped record is not counted there.

.. list-table:: ``wt_event_t`` (384 bits)
   :header-rows: 1
   :widths: 16 14 70

   * - field
     - bits
     - meaning
   * - ``kind``
     - 383:379
     - ``wt_event_e``
   * - ``lane``
     - 378
     - lane (line) of the story, or of the header or frame
   * - ``feed``
     - 377:376
     - feed
   * - ``story``
     - 375:368
     - story number
   * - ``rule``
     - 367:360
     - rule of the order
   * - ``tmpl``
     - 359:352
     - template of the order
   * - ``delay``
     - 351:336
     - by kind (below)
   * - ``cycle``
     - 335:320
     - line cycle of the event, by kind (below)
   * - ``seq``
     - 319:256
     - sequence
   * - ``story_id``
     - 255:192
     - story ID
   * - ``tod_frame``
     - 191:128
     - frame-start stamp
   * - ``tod_trigger``
     - 127:64
     - keyword-end stamp
   * - ``tod_fire``
     - 63:0
     - fire stamp

Fields a kind does not use are zero. Order events carry ``lane``, ``feed``,
``story``, ``rule``, ``tmpl``, ``seq``, ``story_id``, ``tod_frame`` and
``tod_trigger`` of their order, and only ``ORDER`` and ``ORDER_LATE`` carry
``tod_fire``. The ``delay`` of an order event is its ``cycle`` minus the
order's due cycle, modulo 2^16, and 0 when that difference is 2^15 or more
(the event comes before the due cycle). For ``ORDER`` and ``ORDER_LATE`` it
is the order's delay (see "Late orders").

.. list-table::
   :header-rows: 1
   :widths: 20 6 44 30

   * - kind
     - code
     - produced
     - ``cycle`` and special fields
   * - ``ORDER``
     - 0
     - order first beat accepted with a delay of 0
     - acceptance cycle, ``tod_fire``
   * - ``ORDER_LATE``
     - 1
     - order or replay first beat accepted with a delay above 0
     - acceptance cycle, ``tod_fire``
   * - ``CUT``
     - 2
     - further order cut for a first order
     - acceptance cycle of the cut beat
   * - ``CAP_STORY``
     - 3
     - order dropped by the per-story cap
     - slot of the pick
   * - ``CAP_SECOND``
     - 4
     - order dropped by the per-second cap
     - slot of the pick
   * - ``KILLED``
     - 5
     - order dropped or cut by the kill switch
     - slot of the pick or acceptance cycle of the cut beat
   * - ``QUEUE_FULL``
     - 6
     - order not created, orders of a fire record dropped at the
       expander, or a stale order dropped (see "Story age")
     - cycle the order would have been created, the cycle the record
       reached the expander, or the cycle or slot of the drop
   * - ``RETRACTED``
     - 7
     - order cut or dropped for a bad FCS
     - ``v``, the fire's arrival cycle, the slot of the pick or the
       acceptance cycle of the cut beat
   * - ``UNRETRACTABLE``
     - 8
     - complete order of a story with a bad FCS
     - ``v``
   * - ``GAP``
     - 9
     - run of sequences passed by a window advance
     - see "Gap reports"
   * - ``REVERT``
     - 10
     - window story reverted after a bad FCS
     - see "Gap reports"
   * - ``TRUNC``
     - 11
     - winning story's frame ended before its headline
     - stamp of the frame's last beat, with ``lane``, ``feed``,
       ``story``, ``seq``, ``story_id`` and ``tod_frame`` of the story
   * - ``LATE_HIT``
     - 12
     - result not written when read for its release
     - release cycle
   * - ``NO_CONTEXT``
     - 13
     - window dropped for want of a scan context
     - stamp of the window's first symbol, ``feed``, ``seq``,
       ``story_id`` and ``tod_frame`` of its story
   * - ``LINE_RESET``
     - 14
     - the host domain saw the line domain leave reset (at power-up only
       when the host domain left reset first)
     - 0

Host layout
~~~~~~~~~~~

An event record is 64 bytes in host memory and in the event window, as
eight little-endian 64-bit words:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - word
     - content
   * - 0
     - bits 383:320 of the record: ``kind`` 63:59, ``lane`` 58, ``feed``
       57:56, ``story`` 55:48, ``rule`` 47:40, ``tmpl`` 39:32, ``delay``
       31:16, ``cycle`` 15:0
   * - 1
     - ``seq``
   * - 2
     - ``story_id``
   * - 3
     - ``tod_frame``
   * - 4
     - ``tod_trigger``
   * - 5
     - ``tod_fire``
   * - 6
     - record number, counting records written to the event FIFO since
       the last host reset, from 0
   * - 7
     - zero

While CONTROL.EVENT_DMA is set, the event FIFO drains into channel C2H0.
The oldest record is taken from the FIFO whole and sent as eight beats,
words 0 to 7 in order, with ``keep`` all ones, ``last`` on word 7 and
``user`` clear. The record is taken only in a cycle in which C2H0 is
ready for a beat, so records wait in the FIFO while C2H0 takes no beat,
and the host sets EVENT_DMA while the channel runs. The event window then
reads zero and pops nothing, and EVENT_STATUS still gives the records
waiting. After EVENT_DMA is cleared the records left in the FIFO are read
through the window. A record that C2H0 has taken is presented until the
channel has taken its eight beats, even if EVENT_DMA is cleared meanwhile.
If the channel stops in the cycle after the record was taken, before its
first beat, the record is no longer counted in EVENT_STATUS nor read
through the window, and it is the first record that C2H0 writes when it
runs again, whether or not EVENT_DMA is still set.

Headline capture
~~~~~~~~~~~~~~~~

While CONTROL.CAPTURE is set, channel C2H1 carries a capture record for
every winning story. The capture unit taps the story start, the headline
bytes and the FCS verdict of each lane where the arbiter hands them to the
normalizers, one register stage later. It never stalls or delays the line
path. A record is a 32-byte header followed by the headline bytes in
arrival order, padded with zeros to a multiple of 32 bytes. The header is
four little-endian 64-bit words:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - word
     - content
   * - 0
     - bits 8:0 headline length, bits 13:9 record length in 32-byte units
       (header included), bit 16 lane, bits 18:17 feed, bit 19 truncated,
       bit 20 FCS bad, bits 29:24 category, bits 47:40 story number, other
       bits zero
   * - 1
     - sequence
   * - 2
     - story ID
   * - 3
     - frame-start stamp

The header is written when the story's frame ends, so it carries the FCS
verdict. For a truncated headline only the received bytes are stored and
the length field gives their number, and a story truncated before its
headline gives a record of the header alone. On C2H1 a record is record
length times 4 beats of 8 bytes, byte 0 in bits 7:0, with ``keep`` all
ones, ``user`` clear and ``last`` on the final beat. Records of the two
lanes are sent whole, the lanes taking turns, and the records of one lane
leave in the order of its stories.

Each lane has its own crossing to the host domain, a 128-word (1 KB) data
FIFO and a 4-record header FIFO. When a story wins, its lane reserves room
for the whole record from the headline length of the message header. The
record is dropped whole and counted in ``CAPTURE_DROPPED`` when the FIFOs
of its lane have less room, or when the previous record of the lane is
still being written. CAPTURE is synchronized to the line clock and is
looked at only when a story wins. While it is clear no record is made and
nothing is counted.

C2H1 moves at most 8 bytes per host cycle (2 GB/s). Two lines of
back-to-back 256-byte headlines produce more than that, so the FIFOs take
bursts and the rest of the records are dropped and counted.

A reset of either domain flushes both FIFOs of every lane, and records in
progress in the line domain are lost. While the host domain is in reset
every winning story counts in ``CAPTURE_DROPPED``, whether or not CAPTURE
was set. A record that C2H1 had started when the crossing was reset is
finished with zero words up to its length, and its last beat has ``user``
set, so the channel never loses track of record boundaries.

Tables and commits
------------------

Every line table is double-buffered. Table-write records from the loader
always write the shadow copy, and a commit record makes shadow copies
active. There are four version bits (``wt_ver_t``):

.. list-table:: ``wt_ver_t`` (4 bits)
   :header-rows: 1
   :widths: 20 10 70

   * - field
     - bit
     - tables
   * - ``image``
     - 3
     - root row, depth-2 map, buckets, output lists
   * - ``map``
     - 2
     - the four symbol maps
   * - ``rules``
     - 1
     - rule bank
   * - ``tmpl``
     - 0
     - template descriptors and data

Version bit value ``v`` names the active copy, and the shadow copy is
``1-v``. A story latches all four bits at its header.

Table-write records
~~~~~~~~~~~~~~~~~~~

.. list-table:: ``wt_twr_t`` (85 bits)
   :header-rows: 1
   :widths: 20 15 65

   * - field
     - bits
     - meaning
   * - ``valid``
     - 84
     - record present
   * - ``table_id``
     - 83:80
     - ``wt_table_e``
   * - ``addr``
     - 79:64
     - address in the table
   * - ``data``
     - 63:0
     - data, right-aligned

.. list-table::
   :header-rows: 1
   :widths: 16 6 38 40

   * - table
     - id
     - address
     - data
   * - ``MAP``
     - 0
     - feed x 32 + word (0 to 127)
     - eight ``wt_map_entry_t``, entry for byte value ``8 x word + i`` in
       bits ``8i+7`` to ``8i``
   * - ``ROOT``
     - 1
     - symbol (0 to 63)
     - next state in bits 9:0
   * - ``D2``
     - 2
     - symbol x 2 (mask) or symbol x 2 + 1 (base)
     - 64-bit mask, or base in bits 9:0
   * - ``BUCKET``
     - 3
     - bank x 2048 + bucket x 4 + way (bucket 0 to 511)
     - ``wt_way_t`` in bits 26:0
   * - ``OUTPUT``
     - 4
     - state (0 to 1023)
     - ``wt_out_list_t`` in bits 35:0
   * - ``RULE``
     - 5
     - rule x 4 + word (word 0 to 2)
     - rule word (see "Rules")
   * - ``TDESC``
     - 6
     - template (0 to 255)
     - ``wt_tmpl_desc_t`` in bits 31:0
   * - ``TDATA``
     - 7
     - template x 16 + word
     - template word, byte 0 in bits 63:56
   * - ``COMMIT``
     - 15
     - ignored
     - ``wt_commit_t`` in bits 4:0

Data bits above a table's width are ignored. A record with an address
outside its table, or with table id 8 to 14, is ignored. Records are
applied in the order they were issued, from both sources together.

The 16-byte record in host memory (channel H2C0) is two little-endian
64-bit words. Word 0 is ``data``. Word 1 has ``addr`` in bits 15:0,
``table_id`` in bits 19:16, zeros in bits 62:20, and bit 63 set for a
record. A record with bit 63 clear is padding and is skipped.

Commits
~~~~~~~

.. list-table:: ``wt_commit_t`` (5 bits)
   :header-rows: 1
   :widths: 20 10 70

   * - field
     - bit
     - meaning
   * - ``settings``
     - 4
     - apply the settings registers (filter, caps, order ID base)
   * - ``flip.image``
     - 3
     - flip the image version
   * - ``flip.map``
     - 2
     - flip the map version
   * - ``flip.rules``
     - 1
     - flip the rule version
   * - ``flip.tmpl``
     - 0
     - flip the template version

A commit record travels in the table-write stream, so it is applied only
after every record issued before it has been written. When it is applied,
in one line cycle:

- each version bit with its flip bit set is inverted;
- with ``settings`` set, the settings captured when the record was issued
  (the 16 FILTER registers, CAPS and ORDER_ID) become active, and the
  client order ID counter restarts from ORDER_ID if its value changed;
- rules are enabled (they are disabled by a line reset);
- COMMIT_COUNT is incremented.

Stories whose header is decided in that cycle or later use the new
versions. A commit with no bits set only enables rules and counts.

A commit is applied only after two line cycles in which no table write was
applied, and table writes behind it wait until 8 line cycles after it. The
captured settings travel as 18 records (FILTER 0 to 15, ORDER_ID and CAPS)
through the record FIFO just ahead of the commit record, and ``cq_ready``
is low for about 19 host cycles while they are sent.

At most one commit is pending at a time. A commit is pending from its
issue until COMMIT_COUNT has counted it or a line reset has discarded it.
A COMMIT register write while a commit is pending is ignored and sets
COMMIT_OVERRUN in STATUS. A commit record from H2C0 while a commit is
pending waits, and H2C0 waits behind it.

Versions in use
~~~~~~~~~~~~~~~

A version of a table is in use while any work in flight uses it: for
images, maps and rule banks, a story from its header until its last
release has been evaluated; for templates, a story from its header until
127 line cycles after its verdict reaches the order unit, and each of its
orders until it has been sent whole, dropped or cut without a replay. A
table-write record aimed at a shadow copy in use waits until the copy is
free, and every later record waits behind it. The loader therefore never
changes a copy that a story or an order reads.

After a line reset both image copies are cleared, which takes 1,024 line
cycles. Meanwhile both count as in use, so writes to the image tables (and
every record behind them) wait, and stories see an empty image.

After a line reset both template copies are cleared as well, which takes
1,024 line cycles. Meanwhile both count as in use, so template descriptor
and data writes (and every record behind them) wait, and orders read the
templates as zero.

Loader
~~~~~~

Records come from channel H2C0 and from the BAR0 table window. They are
merged in the host domain in the order they were accepted and cross to the
line domain through a 64-record FIFO. A BAR0 record is accepted in the cycle
its write executes, and an H2C0 record when it leaves the two-beat holding
register behind the channel. H2C0 waits while a BAR0 write executes, so at
most one record enters the stream in a cycle. H2C0 also waits while the FIFO
has fewer than two free places. ``cq_ready`` is low, for every request,
while the FIFO has fewer than two free places.

H2C0 beats are paired in arrival order into 16-byte records. A beat with
``last`` ends its pair. Padding records (bit 63 clear) are skipped and
never counted. Records with table id 8 to 14 are ignored. A commit record
from H2C0 acts as a COMMIT write of data bits 4:0, except that it waits
while a commit is pending instead of setting COMMIT_OVERRUN, and it leaves
the COMMIT register as it is. With the settings bit it captures the
settings registers as they stand, and ``cq_ready`` is low from its issue
until the captured settings are sent.

After any reset the loader discards every table-write and commit record,
from both sources, until the host writes RESUME in the LOADER register.
Every H2C0 record with bit 63 set counts as discarded, whatever its table
id.
The host stops and drains H2C0, writes RESUME, and then reloads every
shadow table before committing, because records in flight at the reset are
lost. Discarded records are counted in the LOADER register.

BAR0 registers
--------------

Accesses
~~~~~~~~

BAR0 is 16 KB. A CQ request addresses register offset ``addr[13:0]``. Only
these are supported:

- a memory read or write of one dword with ``first_be`` 0xF and
  ``last_be`` 0, at a 4-byte aligned offset;
- a memory read or write of two dwords with ``first_be`` 0xF and
  ``last_be`` 0xF, at an 8-byte aligned offset;
- ``bar`` 0 and ``poisoned`` clear.

A read of anything else completes with status UR and no data. A write of
anything else is discarded and sets BAD_ACCESS in STATUS. Requests of other
kinds are discarded. Reads of unmapped offsets return zero and writes to
them are ignored. A 4-byte access touches only its half of a 64-bit
register, except where a register says otherwise. 8-byte reads return both
halves from one moment. 4-byte reads of the two halves are not atomic.

Requests are served in arrival order and completions leave in the same
order. Supported accesses to 0x1000 to 0x2FFF are passed to the DMA unit,
which answers within 4 host cycles, and ``cq_ready`` is low from the request
until its answer. Unsupported requests in that range are answered here as
above. A read completes with one CC beat: ``sop`` and ``eop`` set,
``dw_keep`` with one or two ones, the data in dword 0 (bits 31:0, low half
for an 8-byte read) and dword 1, status SC, ``byte_count`` 4 or 8,
``lower_addr`` = ``addr[6:0]``, ``dwords`` 1 or 2, ``requester_id`` and
``tag`` of the request, ``completer_id`` from ``link.requester_id`` (sampled
one host cycle earlier). A UR
completion has ``dwords`` 0, ``dw_keep`` 0 and ``byte_count`` of the
request's dwords times 4.

Registers of the line domain (ACTIVE, COMMIT_COUNT, ARM reads, KILL reads,
counters) are read through the clock crossing. A read returns a value the
line domain held at some cycle between the request's arrival and its
completion. Such a read holds ``cq_ready`` low for about 10 host cycles.
While the line domain is in reset they read their line reset values, and
writes that act in the line domain (ARM, KILL) are discarded. A read while
the crossings come up after a reset, with the line domain out of reset,
waits for them, and an ARM or KILL write then waits and is applied.

Register map
~~~~~~~~~~~~

Reset "host" means the value after a host reset. Values marked "line" follow
the line domain and are set by a line reset.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 16 50

   * - offset
     - name
     - access
     - reset
     - content
   * - 0x0000
     - ID
     - RO
     - 0x5754325401000000
     - bits 63:32 block ID (``WT2T`` in ASCII), bits 31:24 major and
       bits 23:16 minor version (1.0), bits 15:0 zero
   * - 0x0008
     - CONTROL
     - RW
     - 0 (host)
     - bit 0 EVENT_DMA, bit 1 CAPTURE
   * - 0x0010
     - STATUS
     - RO, W1C
     - see below
     - status bits
   * - 0x0018
     - COMMIT
     - RW
     - 0 (host)
     - bits 4:0 ``wt_commit_t``, a write issues a commit
   * - 0x0020
     - COMMIT_COUNT
     - RO
     - 0 (line)
     - bits 31:0 commits applied since the line reset
   * - 0x0028
     - ACTIVE
     - RO
     - 0 (line)
     - bits 3:0 active ``wt_ver_t``
   * - 0x0030
     - ORDER_ID
     - RW
     - 0 (host)
     - 64-bit client order ID base
   * - 0x0038
     - CAPS
     - RW
     - 0 (host)
     - bits 7:0 ``story_cap``, bits 31:16 ``second_cap``
   * - 0x0040
     - KILL
     - RW
     - see below
     - kill set, clear and state
   * - 0x0048
     - LOADER
     - RW
     - see below
     - loader discard and resume
   * - 0x0080 to 0x0098
     - ARM[0..3]
     - RW
     - 0 (line)
     - armed flags, rule ``64w+i`` in bit ``i`` of ARM[w]
   * - 0x0100 to 0x0178
     - FILTER[0..15]
     - RW
     - 0 (host)
     - ``wt_filter_t`` in bits 52:0 of FILTER[i] at 0x0100 + 8i
   * - 0x0200 to 0x03F8
     - COUNTER[0..63]
     - RO
     - 0
     - 64-bit counter ``i`` at 0x0200 + 8i (``wt_counter_e``)
   * - 0x0400
     - TW_ADDR
     - RW
     - 0 (host)
     - bits 15:0 address, bits 19:16 table id
   * - 0x0408
     - TW_DATA
     - WO
     - none
     - table-write data, reads zero
   * - 0x0500
     - EVENT_STATUS
     - RO
     - 0 (host)
     - bits 8:0 records waiting in the event FIFO (0 to 256)
   * - 0x0508 to 0x0538
     - EVENT_DATA[0..6]
     - RO
     - 0
     - words 0 to 6 of the oldest event record
   * - 0x1000 to 0x10F8
     - H2C channel registers
     - RW
     - see "DMA registers"
     - channels H2C0 to H2C3, 0x40 bytes each
   * - 0x1100 to 0x11F8
     - C2H channel registers
     - RW
     - see "DMA registers"
     - channels C2H0 to C2H3, 0x40 bytes each
   * - 0x1200 to 0x1240
     - DMA global registers
     - RW
     - see "DMA registers"
     - timeout, quarantine, tick, quota, error vector
   * - 0x2000 to 0x208F
     - MSI-X table
     - RW
     - see "MSI-X"
     - 9 entries of 16 bytes
   * - 0x2800
     - MSI-X PBA
     - RO
     - 0
     - bits 8:0 pending vectors

Bits not listed read as zero and ignore writes.

STATUS
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 12 56

   * - bit
     - name
     - access
     - meaning
   * - 0
     - LINE_READY
     - RO
     - the line domain is out of reset
   * - 1
     - RULES_ENABLED
     - RO
     - a commit has been applied since the last line reset
   * - 2
     - COMMIT_PENDING
     - RO
     - a commit has been issued and not yet applied
   * - 3
     - COMMIT_OVERRUN
     - W1C
     - a COMMIT write was ignored because a commit was pending
   * - 4
     - BAD_ACCESS
     - W1C
     - an unsupported BAR0 write was discarded

A W1C bit that is set by hardware in the cycle the host clears it stays
set. Bits 0 and 1 follow the line domain and keep its state across a host
reset. The other bits are 0 after a host reset, and bit 2 is cleared by a
line reset.

CONTROL
~~~~~~~

``EVENT_DMA`` sends event records to the C2H0 ring instead of the event
window (see "Host layout"), and ``CAPTURE`` enables headline capture on
C2H1 (see "Headline capture"). A 4-byte write to the upper half changes
nothing.

COMMIT
~~~~~~

A write (of either size, as the bits lie in the low half) issues a commit
record with bits 4:0 of the written value, unless the loader is
discarding or a commit is pending. A read returns the last value written.

KILL
~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 12 62

   * - bit
     - name
     - access
     - meaning
   * - 0
     - SET / ACTIVE
     - W1, RO
     - a write of 1 sets the kill state, a read gives the line domain's
       kill state
   * - 1
     - CLEAR
     - W1
     - a write of 1 clears the kill state unless the pin is high, reads 0
   * - 2
     - PIN
     - RO
     - the ``kill`` pin level, synchronized to the host clock

A write with both bits 0 and 1 set clears and then sets, so kill stays
active. The kill state is cleared by a line reset only.

LOADER
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 12 62

   * - bits
     - name
     - access
     - meaning
   * - 0
     - DISCARD
     - RO
     - the loader discards records, set by any reset of either domain
   * - 1
     - RESUME
     - W1
     - a write of 1 clears DISCARD and the count, reads 0
   * - 63:32
     - DISCARDED
     - RO
     - records discarded since DISCARD was last set

DISCARD is 1 after a host reset and is set again when the line domain
enters reset. If a line reset and a RESUME write meet, DISCARD ends set.

ARM
~~~

A write of 1 to a bit sets that rule's armed flag, and a write of 0 leaves
it. A read gives the armed flags. A 4-byte write arms the 32 rules of its
half.

Table window
~~~~~~~~~~~~

TW_ADDR names the table and address of the next table write. A write to
TW_DATA issues one table-write record with that table id, address and
data, then increments the address by one (wrapping at 16 bits). An 8-byte
write at 0x0408 issues at once. A 4-byte write at 0x0408 stores bits 31:0
in a holding register, and a 4-byte write at 0x040C supplies bits 63:32
and issues the record with the held low half.

With table id 15 the write acts as a COMMIT register write of data bits
4:0. With table id 8 to 14 it issues nothing, and the address still
increments.

Event window
~~~~~~~~~~~~

EVENT_DATA[i] at 0x0508 + 8i is word ``i`` of the oldest record in the
event FIFO (see "Host layout"). A read that covers bits 63:32 of
EVENT_DATA[6] (an 8-byte read at 0x0538 or a 4-byte read at 0x053C) pops
the record, after returning its data. Reads of an empty FIFO return zero
and pop nothing. The host reads EVENT_STATUS, then for each waiting record
reads words 0 to 5 and last word 6. While EVENT_DMA is set the window reads
zero and pops nothing.

Counters
~~~~~~~~

Counters are 64 bits, read only and never wrap in practice. Counters 0 to
29 are kept in the line domain and cleared by a line reset. Counter 30 is
kept in the host domain and cleared by a host reset. Counters 31 to 63
read as zero. A read and an increment in the same cycle give either the
old or the new value, never a torn one.

.. list-table::
   :header-rows: 1
   :widths: 6 24 70

   * - index
     - name
     - counts
   * - 0, 1
     - ``RX_FRAMES0``, ``RX_FRAMES1``
     - frames received on line 0, line 1
   * - 2, 3
     - ``DROP_FILTER0``, ``DROP_FILTER1``
     - frames dropped by frame check 1, 3 or 5
   * - 4, 5
     - ``DROP_HEADER0``, ``DROP_HEADER1``
     - frames dropped by frame check 2, 4, 6 or 7
   * - 6, 7
     - ``DROP_RUNT0``, ``DROP_RUNT1``
     - runt frames
   * - 8, 9
     - ``FCS_BAD0``, ``FCS_BAD1``
     - frames with the FCS bad
   * - 10
     - ``DUPLICATE``
     - headers dropped as duplicates
   * - 11
     - ``STALE``
     - headers dropped below the window or for a busy provisional entry
   * - 12
     - ``GAP``
     - ``GAP`` events
   * - 13
     - ``REVERT``
     - ``REVERT`` events
   * - 14
     - ``STORIES``
     - winning headers
   * - 15
     - ``TRUNC``
     - truncated winning stories
   * - 16
     - ``FIRES``
     - fire records
   * - 17
     - ``ORDERS``
     - orders started, replays included
   * - 18
     - ``ORDERS_LATE``
     - late orders, replays excluded
   * - 19
     - ``CUT``
     - cuts for first orders
   * - 20
     - ``CAP_STORY``
     - orders dropped by the per-story cap
   * - 21
     - ``CAP_SECOND``
     - orders dropped by the per-second cap
   * - 22
     - ``KILLED``
     - orders dropped or cut by kill
   * - 23
     - ``QUEUE_FULL``
     - orders not created, fire records dropped at the expander, and
       stale orders dropped
   * - 24
     - ``RETRACTED``
     - orders cut or dropped for a bad FCS
   * - 25
     - ``UNRETRACTABLE``
     - complete orders of stories with a bad FCS
   * - 26
     - ``LATE_HIT``
     - late hits
   * - 27
     - ``NO_CONTEXT``
     - windows dropped for want of a context
   * - 28
     - ``EVENTS_DROPPED``
     - event records dropped
   * - 29
     - ``CAPTURE_DROPPED``
     - capture records dropped
   * - 30
     - ``TRESET``
     - line resets seen by the host domain

PCIe transaction interfaces
---------------------------

Each interface carries 256-bit beats. The TLP header travels as a struct
beside the first data beat (``sop``), so a 256-byte write is 8 beats and a
read request or a completion without data is one beat. Payload dword ``k``
of a beat is ``data[32k+31:32k]`` and is qualified by ``dw_keep[k]``. The
payload starts at dword 0 of the first beat whatever the address, and
bytes within a dword are in address order from bit 0.

.. list-table:: ``wt_req_beat_t`` (381 bits) and ``wt_cpl_beat_t`` (342 bits)
   :header-rows: 1
   :widths: 16 22 22 40

   * - field
     - bits, request
     - bits, completion
     - meaning
   * - ``valid``
     - 380
     - 341
     - beat present
   * - ``sop``
     - 379
     - 340
     - first beat of a TLP, ``hdr`` valid
   * - ``eop``
     - 378
     - 339
     - last beat of a TLP
   * - ``dw_keep``
     - 377:370
     - 338:331
     - valid payload dwords
   * - ``data``
     - 369:114
     - 330:75
     - payload
   * - ``hdr``
     - 113:0
     - 74:0
     - ``wt_req_hdr_t`` or ``wt_cpl_hdr_t``

.. list-table:: ``wt_req_hdr_t`` (114 bits)
   :header-rows: 1
   :widths: 18 14 68

   * - field
     - bits
     - meaning
   * - ``kind``
     - 113:111
     - ``wt_tlp_kind_e``: 0 MRd, 1 MWr, 2 Cpl, 3 CplD, 4 Msg
   * - ``addr``
     - 110:47
     - byte address
   * - ``dwords``
     - 46:36
     - payload length in dwords (requested length for a read)
   * - ``first_be``
     - 35:32
     - byte enables of the first dword
   * - ``last_be``
     - 31:28
     - byte enables of the last dword, 0 for one dword
   * - ``requester_id``
     - 27:12
     - requester ID
   * - ``tag``
     - 11:4
     - tag
   * - ``bar``
     - 3:1
     - BAR hit (CQ only)
   * - ``poisoned``
     - 0
     - poisoned

.. list-table:: ``wt_cpl_hdr_t`` (75 bits)
   :header-rows: 1
   :widths: 18 14 68

   * - field
     - bits
     - meaning
   * - ``status``
     - 74:72
     - ``wt_cpl_status_e``: 0 SC, 1 UR, 4 CA
   * - ``byte_count``
     - 71:59
     - bytes left in the request, this completion included
   * - ``lower_addr``
     - 58:52
     - low address bits of the first byte
   * - ``dwords``
     - 51:41
     - payload length in dwords
   * - ``requester_id``
     - 40:25
     - requester ID
   * - ``completer_id``
     - 24:9
     - completer ID
   * - ``tag``
     - 8:1
     - tag
   * - ``poisoned``
     - 0
     - poisoned

Credits and link
~~~~~~~~~~~~~~~~

.. list-table:: ``wt_credit_t`` (28 bits)
   :header-rows: 1
   :widths: 20 14 66

   * - field
     - bits
     - meaning
   * - ``posted_hdr``
     - 27:20
     - posted header credits available
   * - ``posted_data``
     - 19:8
     - posted data credits available, in 16-byte units
   * - ``nonposted_hdr``
     - 7:0
     - non-posted header credits available

The credit counts are the controller's current levels. The controller
lowers them in the cycle after it accepts a TLP on RQ, so a TLP must be
covered by the levels less what was sent in the previous cycle (one
header credit, and ``ceil(bytes/16)`` data credits for a write).

The requester works from levels two cycles old. ``credit`` is registered
on entry, and the requester registers it once more less the TLPs sent in
the three cycles before, which those levels may not show yet. A TLP is
picked only while at most one TLP waits on RQ, and only if what is left
covers it and twice the waiting TLP. The rule above then holds whether
the controller's levels fall one or two cycles after a TLP.

Every field of ``link`` is registered on entry as well, so a change acts
one host cycle after it reaches the port. A request picked before a fall
of ``link_up`` or ``bus_master`` took effect is still presented on RQ, up
to two cycles after the fall. A change of ``max_read`` or ``max_payload``
applies to reads and writes formed from the second host cycle after it
reaches the port. A channel holds the read it has formed until its grant,
so after a change of ``max_read`` each channel can still present up to two
reads of the earlier size. A C2H channel sets the size of a data write from
the beats that fill it and keeps it while the write waits in its queue, so
after a fall of ``max_payload`` it can still present the writes it has
queued and the one it was filling at the earlier size.

.. list-table:: ``wt_link_t`` (26 bits)
   :header-rows: 1
   :widths: 20 14 66

   * - field
     - bits
     - meaning
   * - ``link_up``
     - 25
     - link up, no request is issued while low
   * - ``requester_id``
     - 24:9
     - our requester and completer ID
   * - ``max_payload``
     - 8:6
     - max payload, 128 << value bytes
   * - ``max_read``
     - 5:3
     - max read request, 128 << value bytes
   * - ``bus_master``
     - 2
     - bus master enable, no request is issued while low
   * - ``msix_enable``
     - 1
     - MSI-X enable
   * - ``msix_mask``
     - 0
     - MSI-X function mask

.. list-table:: ``wt_stream_t`` (75 bits)
   :header-rows: 1
   :widths: 20 14 66

   * - field
     - bits
     - meaning
   * - ``valid``
     - 74
     - beat present
   * - ``data``
     - 73:10
     - data, byte 0 in bits 7:0 of the field
   * - ``keep``
     - 9:2
     - byte enables
   * - ``last``
     - 1
     - last beat of a packet
   * - ``user``
     - 0
     - user flag

.. list-table:: ``wt_fifo_t`` (291 bits)
   :header-rows: 1
   :widths: 20 14 66

   * - field
     - bits
     - meaning
   * - ``valid``
     - 290
     - beat present
   * - ``data``
     - 289:34
     - data, byte 0 in bits 7:0 of the field
   * - ``keep``
     - 33:2
     - byte enables, bit ``i`` for byte ``i``
   * - ``last``
     - 1
     - last beat of a packet
   * - ``user``
     - 0
     - user flag

DMA channels
------------

Four host-to-card (H2C) and four card-to-host (C2H) channels run at once.
H2C0 feeds the table loader, C2H0 carries the event log and C2H1 the
headline capture. H2C1 to H2C3 and C2H2 to C2H3 are the FIFO data ports.
Each FIFO port moves one 32-byte beat a cycle (8 GB/s at 250 MHz), with no
gap at a descriptor, buffer or 4 KB boundary and whatever the host address.

Descriptor rings
~~~~~~~~~~~~~~~~

Each channel has a ring of ``2^RING_SIZE`` descriptors of 16 bytes at
RING_BASE. The host fills descriptors and writes their index plus one
(modulo the ring size) to TAIL. We consume descriptors from HEAD up to
TAIL and advance HEAD. The ring is empty when HEAD equals TAIL, so the host
keeps one descriptor unused.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - bytes
     - content (little-endian)
   * - 0 to 7
     - buffer address
   * - 8 to 11
     - buffer length in bytes, 1 to 2^24
   * - 12 to 15
     - flags: bit 0 IRQ (count this descriptor for the channel's
       interrupt), bit 1 EOP (H2C: end of packet), other bits zero

- **H2C.** The buffer is read in address order and sent on the channel's
  port. On H2C1 to H2C3 byte ``k`` of the buffer is byte lane ``k % 32`` of
  beat ``k / 32`` of the descriptor, whatever the host address. Each
  descriptor starts a new beat. Every beat has ``keep`` all ones except the
  last beat of a descriptor, whose ``keep`` has the low
  ``(length - 1) % 32 + 1`` bits set. Bytes outside ``keep`` are zero. The
  last beat of a descriptor with EOP has ``last`` set, and ``user`` is 0.
  H2C0 feeds the table loader 8 bytes a beat by the same rule with 8 in
  place of 32. Its buffer holds 16-byte table-write records, so its length
  must be a multiple of 16.
- **C2H.** Data fills buffers in order. A buffer ends when it is full, when
  the port presents ``last`` (C2H2, C2H3), or when the next record does not
  fit (C2H0, C2H1, whose records never span buffers). We then write back
  bytes 8 to 15 of the descriptor: bits 31:0 bytes written, bit 32 DONE,
  bit 33 EOP (ended by ``last``), bit 34 USER (``user`` seen on the last
  beat), other bits zero.
- **C2H buffers.** A C2H buffer may start at any byte address. A C2H0 or
  C2H1 buffer length must be a multiple of 8 bytes, and a C2H2 or C2H3
  buffer length a multiple of 32 bytes, so that no port beat is split
  between two buffers. A C2H0 or C2H1 buffer that cannot hold the record
  that starts in it is a descriptor error.
- **C2H beats.** The ``keep`` of a beat on C2H2 or C2H3 is contiguous from
  bit 0. A beat without ``last`` has all 32 bits set, and a beat with
  ``last`` has 1 to 32. A beat with any other ``keep`` (zero, a hole, or
  fewer than 32 bytes without ``last``) is a port keep error. It is taken
  and discarded, and the port takes no further beat. The beats taken
  before it fill buffers as usual. Once the bad beat has reached the buffer
  step, the channel first issues every write queued ahead of it, so the
  buffers ended before it are written back with their head write-backs. It
  then halts with cause 8 as for a descriptor error. Its tags
  drain first, then STATUS and the interrupt report it. The data of the
  open buffer and the beats still held are discarded. Writes
  of that buffer already issued may have reached host memory, but its
  status is never written back and HEAD does not pass it. Packets (by
  ``last``) may have any byte length. The 8-byte record beats of C2H0 and
  C2H1 come from inside the block and keep the same rule with 8 in place
  of 32.
- **Quiet log.** A C2H0 or C2H1 buffer that holds data also ends when no
  record is half taken and no beat has arrived for the time threshold of
  the channel's IRQ register, or for 1 us when that threshold is 0, so
  records reach the host while the log is quiet. The time is counted on
  the tick of TICK host cycles, so the buffer can end up to 1 us early.
- **Done.** An H2C descriptor is done when its last beat is presented on
  the port, and a C2H descriptor when its status write-back is issued. HEAD
  then advances by one.
- **Head write-back.** With WB_EN set, after each descriptor is done we
  write 8 bytes at WB_ADDR: HEAD in bits 15:0, zeros above. It follows the
  descriptor's data and write-back, which are posted writes in order. On
  H2C, descriptors that are done while a head write-back waits for its
  grant are covered by the next one, which carries the HEAD of its issue.

Requests
~~~~~~~~

- Requests come from channel data, descriptor fetches, status write-backs
  and MSI-X. A source is masked unless it has the credits, a free tag, room
  reserved in the reorder buffer and its channel FIFO (reads) or its data
  (writes), and is under its channel's tag quota. Unmasked descriptor
  fetches are picked first. Otherwise reads and writes take turns while
  both wait, and each kind has its own round robin, so the channels of one
  direction share the tags and RQ evenly. A C2H channel presents its next
  write in the cycle of the last beat of the one before, so writes of one
  channel follow each other on RQ without an idle cycle.
- H2C1 to H2C3 reserve up to 16 KB of read data and H2C0 4 KB, and C2H
  channels hold 2 KB of data packed for their writes, in up to 16 queued
  writes on C2H2 and C2H3 and 8 on C2H0 and C2H1. C2H2 and C2H3 also
  hold 64 port beats (2 KB) that wait for a buffer. One H2C channel alone
  is then limited by its tag quota, 8 KB in flight at the reset value of
  QUOTA.
- A read is at most the smaller of 512 bytes and ``128 << max_read``. A
  write is at most ``128 << max_payload``. Neither crosses a 4 KB boundary.
  Channels split buffer reads at aligned blocks of the read size and C2H
  data writes at aligned blocks of the smaller of 512 bytes and
  ``128 << max_payload``.
- The tag is 8 bits: a 3-bit generation in bits 7:5 and a 5-bit index in
  bits 4:0. The index names the tag's 512-byte slot of the 16 KB reorder
  buffer. Each issue of an index advances its generation by one.

Prefetch and read-ahead
~~~~~~~~~~~~~~~~~~~~~~~

Each channel fetches descriptors ahead into a queue of its own, 16 deep on
the FIFO ports (H2C1 to H2C3, C2H2, C2H3) and 8 deep on H2C0, C2H0 and
C2H1. A fetch reads up to four descriptors, never past TAIL or a 64-byte
boundary of the ring, and is issued as soon as the queue has room for them
beside the descriptors of fetches still in flight. Several fetches of one
channel can therefore be in flight. An H2C channel also reads ahead the data
of up to 16 descriptors, as far as its FIFO has room.

The FIFO queues are sized for the read latency of the requirements, 1 us.
We count 300 host cycles from the issue of a fetch to its descriptors in
the queue (250 for the host, the rest for the request and completion
paths). A port at one beat a cycle uses a descriptor of B bytes in B/32
host cycles, and a full queue issues its next fetch while 12 descriptors
are held or in flight. The queue never runs dry when 12 × B/32 ≥ 300, that
is for descriptors and buffers of at least 800 bytes. A queue of 8 would
need 2,400 bytes, and a 1 KB stream needs a depth of at least 14.

A port can still fall behind for reasons other than its descriptors. The
figures below hold for a port alone, with RQ taking every request at once,
every read answered after 1 us and the descriptors posted before the
stream starts.

- **C2H2, C2H3.** Every buffer costs RQ a status write-back beat beside its
  data, one more beat when it starts inside a 32-byte word, and a
  descriptor read every four buffers (a head write-back too with WB_EN).
  At one beat a cycle the port FIFO and the data held for the writes take
  up this excess, and ready stays high in every cycle of a stream of up to
  16 KB into buffers of 800 bytes or more at any address, and of up to
  24 KB into buffers of 1 KB or more without WB_EN, with packets of 4 KB
  or more. Over a longer stream without WB_EN the port takes about
  0.9 beats a cycle into 1 KB buffers and 0.97 into 4 KB buffers.
- **H2C1 to H2C3.** Once ready rises on a channel that has read ahead as
  far as it can, the port presents a beat in every cycle for at least
  16 KB when its descriptors hold 800 bytes or more, and for at least
  24 KB when QUOTA is 32. The read-ahead of 16 such descriptors lasts 400
  host cycles, longer than the 300 a refill takes. The engine delivers the
  reads of one channel one after the other, with one idle cycle between
  two reads, so over a longer stream a port alone carries at most 15 beats
  in 16 cycles with 512-byte reads (7.5 GB/s), and its tag quota can hold
  it lower (see above).

Completions
~~~~~~~~~~~

- A completion whose tag index is not live, or whose generation is not the
  live one, is dropped and counted in CPL_DROPPED.
- Completions of one tag arrive in address order and are written into the
  tag's slot at ``lower_addr`` and ``byte_count``. A tag retires when its
  byte count is complete.
- Poisoned data, status UR or CA, a length that does not fit the request, or
  a timeout retire the tag with an error and halt its channel with that
  cause.
- Each channel delivers its tags' data in issue order, so a slow channel
  never blocks another.
- A tag times out TIMEOUT microseconds after its issue (on the tick from
  TICK). A timed-out index is quarantined, not issued, for QUARANTINE
  timeout periods. A late completion of a timed-out tag is dropped unless
  its index has been issued eight more times since the timeout, so it can
  be taken as data of a later request only if it arrives more than one
  quarantine period after the timeout and after eight reissues of its
  index. That is the residual limit of the tag scheme.

Abort and error
~~~~~~~~~~~~~~~

A channel in abort or error issues nothing more. Every tag it owns retires
by completion or timeout, and their data is discarded. Only then does the
channel report its state in STATUS and raise its interrupt. Other channels
run on. A completion of an aborting channel's live tag retires the tag as
usual and its data is discarded.

Port hold rule
~~~~~~~~~~~~~~

Every H2C port keeps the AXI4-Stream rule in every state: a beat presented
with ``valid`` high holds, with ``data``, ``keep``, ``last`` and ``user``
unchanged, until the port takes it. Only a host reset withdraws it. The
rule covers H2C1 to H2C3 and the 8-byte record stream of H2C0 to the table
loader.

A channel stops in the first cycle its STATUS shows a cause (1 to 7), as it
enters draining and before its tags have drained. From then on:

- the beat on the port holds until it is taken, across the drain, the
  halt, CLEAR and a cleared RUN;
- the data the channel holds that was not yet presented is discarded, and
  no byte of a read that failed reaches the port, because the realigner
  only sees the data of tags that retired without error;
- if the packet on the port is then open (the latest beat taken had no
  ``last``), the port presents one closing beat, in the cycle after the
  held beat is taken, or in the cycle after the stop when no beat was
  held. It has ``data`` zero, ``keep`` all ones, and ``last`` and ``user``
  set, the same error mark as the order port's error beat, and holds
  until it is taken;
- nothing else follows on the port until the channel is cleared and runs
  again. Its next beat is then the first beat of a descriptor.

``user`` is set on no other H2C beat. The table loader drops the closing
beat of H2C0: its ``last`` ends its pair, which is then either the beat
alone or a padding record. A channel whose RUN is cleared does not stop.
It sends its descriptor to the end and goes idle once the port has given
its last beat.

The C2H ports are sinks, and their sources must keep the same rule: a
beat presented holds until ``c2h2_ready`` or ``c2h3_ready`` takes it,
whatever the channel's state. The record streams of C2H0 and C2H1 keep it
inside the block.

A running C2H2 or C2H3 channel keeps its ready high in every cycle in
which its port FIFO of 64 beats has room, whatever its descriptors. The
FIFO holds the beats until buffers are open, so a burst that starts on an
empty FIFO is taken at one beat a cycle for at least 2 KB even when no
descriptor has been fetched. The FIFO passes one beat a cycle on to the
buffer step while the open buffer and the data held for the writes have
room. Ready is low in host reset, outside the running state, while RUN is
cleared, and from a beat with a bad keep until the halt, which can come in
a later run (see "DMA registers").

DMA registers
~~~~~~~~~~~~~

H2C channel ``c`` is at 0x1000 + 0x40c and C2H channel ``c`` at
0x1100 + 0x40c. All reset by a host reset.

.. list-table::
   :header-rows: 1
   :widths: 8 14 10 10 58

   * - offset
     - name
     - access
     - reset
     - content
   * - +0x00
     - RING_BASE
     - RW
     - 0
     - ring address, bits 5:0 read as zero
   * - +0x08
     - RING_SIZE
     - RW
     - 4
     - bits 3:0, log2 of the descriptor count, 4 to 15 (values below 4
       are stored as 4)
   * - +0x10
     - TAIL
     - RW
     - 0
     - bits 15:0, host producer index, a write is the doorbell
   * - +0x18
     - HEAD
     - RW when idle, RO otherwise
     - 0
     - bits 15:0, our consumer index
   * - +0x20
     - CONTROL
     - RW
     - 0
     - bit 0 RUN, bit 1 ABORT (W1, reads 0), bit 2 IRQ_EN, bit 3 WB_EN,
       bit 4 CLEAR (W1, reads 0)
   * - +0x28
     - STATUS
     - RO
     - 0
     - bits 1:0 state (0 idle, 1 running, 2 draining, 3 halted), bits 11:8
       cause, bits 21:16 tags in flight
   * - +0x30
     - WB_ADDR
     - RW
     - 0
     - head write-back address, bits 2:0 read as zero
   * - +0x38
     - IRQ
     - RW
     - 1
     - bits 15:0 count threshold (0 acts as 1), bits 31:16 time threshold
       in microseconds (0 disables it)

RUN is a level, so an idle channel with RUN set starts running. Clearing
RUN stops fetching descriptors, and descriptors fetched but not started are
fetched again at the next run. An H2C channel finishes the descriptor it is
reading. Tags in flight complete as usual and the channel goes idle when
drained. ABORT discards (above) and ends in halted with cause 1, also from
idle.

A C2H channel whose RUN is cleared takes no further beat once the current
record has ended (C2H0, C2H1), or at once (C2H2, C2H3). The beats it holds
ahead of the buffers (the port FIFO of C2H2 or C2H3, the gathered record
beats of C2H0 or C2H1) go on into the buffers already fetched, those whose
descriptor reads are still in flight included, and a buffer that then
holds data is written back as done without EOP. Held beats that none of
these buffers can take stay held, whatever they carry, and fill the first
buffers of the next run. A C2H2 or C2H3 beat with a bad keep is no
exception. If it reaches the buffer step during the drain, the channel
halts with cause 8 as usual. If it stays held, the channel goes idle, its
ready stays low, and the next run writes the beats ahead of it and then
halts with cause 8.

The drain ends in bounded time whatever the beats held. The channel is
idle, and STATUS shows it, from the host cycle after the last of these:

- its descriptor reads have completed,
- its last write beat (data, status or head write-back) has left the
  channel for RQ,
- no held beat can go into an open or fetched buffer.

When a channel stops for an error or ABORT, the data it holds is discarded,
and its H2C port keeps the beat it presents and closes an open packet (see
"Port hold rule"). A C2H0 or C2H1 record that was taken in part is dropped
up to its ``last`` beat when the channel runs again. CLEAR returns a halted
channel to idle with cause 0, and the channel runs again at once if RUN is
still set. STATUS keeps the first cause. The causes are 0 none, 1 abort, 2
timeout, 3 poisoned, 4 UR, 5 CA, 6 malformed completion, 7 descriptor error
(length 0 or above 2^24, an H2C0 length that is not a multiple of 16, and
the other rules of "Descriptor rings") and 8 port keep error (a C2H2 or
C2H3 beat that breaks the keep rule of "Descriptor rings").

A descriptor error stops the channel when it takes the descriptor up, an
H2C channel to read its buffer and a C2H channel to fill it. A C2H0 or C2H1
buffer too small for its record stops it when that record reaches it. An
H2C channel can then still hold data of earlier descriptors. That data is
discarded, HEAD stays at the oldest descriptor not done, and those
descriptors are sent again after CLEAR.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 10 54

   * - offset
     - name
     - access
     - reset
     - content
   * - 0x1200
     - TIMEOUT
     - RW
     - 50
     - bits 15:0, completion timeout in microseconds
   * - 0x1208
     - QUARANTINE
     - RW
     - 4
     - bits 7:0, quarantine in timeout periods
   * - 0x1210
     - TICK
     - RW
     - 250
     - bits 9:0, host cycles per microsecond
   * - 0x1218
     - QUOTA
     - RW
     - 16
     - bits 5:0, tags per channel, 1 to 32
   * - 0x1220
     - ERR_IRQ
     - RW
     - 1
     - as IRQ, for vector 8, plus bit 32 enable
   * - 0x1228
     - TAGS
     - RO
     - 0
     - bits 5:0 live tags, bits 13:8 quarantined indexes
   * - 0x1230
     - CPL_DROPPED
     - RO
     - 0
     - bits 31:0, completions dropped (stale or unexpected)
   * - 0x1238
     - TIMEOUTS
     - RO
     - 0
     - bits 31:0, tag timeouts
   * - 0x1240
     - POISONED
     - RO
     - 0
     - bits 31:0, poisoned, UR or CA completions

MSI-X
~~~~~

There are 9 vectors: 0 to 3 for H2C0 to H2C3, 4 to 7 for C2H0 to C2H3, and
8 for errors and gaps. The table is at 0x2000 with one 16-byte entry per
vector and the PBA at 0x2800, in the standard MSI-X layout:

.. list-table::
   :header-rows: 1
   :widths: 12 22 12 54

   * - offset
     - field
     - reset
     - content
   * - +0x0
     - message address low
     - 0
     - bits 1:0 read as zero
   * - +0x4
     - message address high
     - 0
     -
   * - +0x8
     - message data
     - 0
     -
   * - +0xC
     - vector control
     - 1
     - bit 0 mask

The controller's MSI-X capability must point the table at BAR0 offset
0x2000 and the PBA at 0x2800.

A channel counts an event for each done descriptor with IRQ set and for
entering halted. Vector 8 counts event records of kinds ``GAP``,
``REVERT``, ``TRUNC``, ``QUEUE_FULL``, ``LATE_HIT``, ``NO_CONTEXT`` and
``LINE_RESET``, one host cycle after the record is written into the
host-domain event FIFO. A record dropped at a full event FIFO (counted in
``EVENTS_DROPPED``) is not counted, and records written before ERR_IRQ is
set, a power-up ``LINE_RESET`` record among them, are. A vector with its
channel's IRQ_EN set (ERR_IRQ bit 32 for vector 8) becomes pending when
its count reaches the count threshold, or when the oldest counted event is
older than the time threshold. A pending vector is sent as a one-dword
memory write of the message data to the message address when
``msix_enable`` is set, ``msix_mask`` is clear and the entry is not
masked, and the send clears the count. Until then its PBA bit is set.

A message never overtakes the writes it signals, because writes go on RQ in
grant order and an event is counted only after they are granted. The event
of a done descriptor is counted once its status write-back (C2H) and, with
WB_EN, the head write-back that carries its HEAD have been granted, and the
event of a halt when STATUS shows halted. Events of descriptors done before
a halt whose head write-back was not issued are counted at the halt.

Events are counted whether or not the vector is enabled, up to 65535. The
age of the oldest counted event advances on a tick every TICK host cycles,
and the time threshold is met when the age reaches it, so a message can come
up to one microsecond early. A pending vector stays pending until it is
sent, and an event in the cycle of the send is counted for the next
message. Vectors that are ready together are sent lowest first.

A message is committed in the host cycle in which its vector is picked
while ``msix_enable`` is set, ``msix_mask`` is clear and the entry is not
masked, as sampled at that clock edge. A committed message is presented on
RQ whatever the masks do afterwards, and the MSI-X unit holds one message
at a time, so after a mask is set at most one message sop appears on RQ,
under any RQ backpressure, and none after it until the mask is clear again.

DMA tag protocol
----------------

Every read request that wt_dma places on RQ carries an 8-bit TLP tag made of a
3-bit generation and a 5-bit index. The index also names the 512-byte slot of
the 16 KB reorder buffer that receives the read's data, so 32 reads can be in
flight. Each index has one entry in the tag table (flops), and the generation
counts the issues of that index modulo 8.

.. list-table:: Tag table entry
   :header-rows: 1

   * - field
     - meaning
   * - state
     - free, live or quarantined
   * - held
     - the owner channel's drain queue still lists the index
   * - generation
     - 3 bits, advanced by one at every issue of the index
   * - owner
     - channel that issued the read
   * - byte count
     - bytes still expected
   * - error
     - poisoned data seen, kept until the index is drained
   * - timer
     - completion timeout, counted on the 1 us tick from the issue
   * - quarantine timer
     - ticks left before a quarantined index becomes free

Tag states
~~~~~~~~~~

An index can be issued when it is free and not held. Issue sets it live and
held, advances its generation, records the owner and the byte count and loads
the timer. A live tag retires exactly once, either by a completion or by its
timeout. After the retire the index stays held until its channel drains the
slot, so a new read never writes into a slot whose data has not left.

* **Live.** The read is outstanding and completions for it are accepted.
* **Free and held.** The read retired by its last completion or by UR/CA. The
  slot waits for the in-order drain of its channel.
* **Quarantined.** The read retired by a timeout or by a malformed completion.
  More completions for it may still arrive. The index cannot be issued until
  the quarantine timer has run out and the channel has drained the entry.
* **Free.** Not held and not quarantined, so the requester can use it.

Completions
~~~~~~~~~~~

Completions of one read arrive in address order and may be split. Completions
of different reads arrive in any order. We compare the tag of each completion
with the entry of its index.

.. list-table:: What a completion does
   :header-rows: 1

   * - entry state
     - completion
     - action
   * - free, held or quarantined
     - any
     - dropped, counted as tag not live
   * - live, other generation
     - any
     - dropped, counted as stale generation
   * - live, same generation
     - successful, consistent length
     - data written into the slot, byte count reduced, retire without error
       when it reaches zero
   * - live, same generation
     - poisoned
     - data written and later discarded, byte count reduced, error set and
       channel put into error, retire with error when the count reaches zero
   * - live, same generation
     - UR or CA
     - retire with error at once, channel into error, index not quarantined
   * - live, same generation
     - malformed (does not fit the byte count or address, or other status)
     - retire with error at once, channel into error, index quarantined for
       one timeout period plus the quarantine period

A completion with status SC fits its entry when ``byte_count`` equals the
bytes still expected, ``lower_addr`` equals the low seven bits of the address
of the next expected byte, and ``dwords`` is at least 1 and no more than the
dwords from the one holding ``lower_addr`` to the end of the read. It carries
the rest of the read when ``dwords`` reaches that end, and otherwise
``4 * dwords - lower_addr[1:0]`` bytes. Any other completion of a live tag
with the same generation is malformed, and so is a status other than SC, UR
and CA. CPL_DROPPED counts dropped completions, not reads, and POISONED counts
poisoned, UR and CA completions of a live tag with the same generation. The
channel goes into error in the cycle of the completion or timeout that causes
it, so a poisoned part stops the channel before its tag retires.

A poisoned completion does not retire its tag early. Its header is sound, so
the remaining parts of the read are still expected and are counted normally.
UR and CA end the request at the completer, so nothing more arrives for it
and the index needs no quarantine. A malformed completion leaves the number of
parts still on their way unknown, which is why its index is quarantined like a
timeout. The quarantine is counted from the malformed completion and lasts the
full timeout plus the quarantine, because the read may have been issued just
before it.

Timeout and quarantine
~~~~~~~~~~~~~~~~~~~~~~

The timer of a live tag is loaded with the programmed timeout T at the issue
and counts down on the 1 us tick, so the tag expires between T-1 and T us
after the issue. When it expires the tag retires with error, its channel goes
into error and the index is quarantined for Q ticks, where Q is QUARANTINE
times TIMEOUT. Q is four timeout periods by default. The quarantine ends at
the Q-th tick after the timeout, and at the first tick when Q is 0. The
quarantine does not delay the channel's status.

**Residual limit.** The first issue after the quarantine uses the next
generation. The timed-out generation comes back only after seven more issues
of the same index, and those can follow each other as fast as the host
answers. So a late completion can match a reissued tag only if both of these
hold:

* it arrives after the quarantine of its index ended, which is the (T+Q)-th
  tick after its request was issued, so more than T+Q-1 us after the request
  (5T-1 us at the default Q = 4T), and
* seven further requests on the same index have been issued and retired, and
  an eighth has been issued, before it arrives.

A completion that arrives within T+Q-1 us of its request is always dropped
(tag not live, or stale generation). The architecture plan (section Host path)
gives eight quarantine periods as the limit, but that only holds if each of
the seven intermediate requests also timed out. When they complete normally, one
quarantine period plus seven round trips is all that separates the late
completion from a match. The message model shows the match at its boundary
(case M5 below).

Abort and error drain
~~~~~~~~~~~~~~~~~~~~~

Each channel keeps a drain queue of its indexes in issue order and a count of
its live tags. The drain looks at the head of the queue once per cycle. When
the head's tag is no longer live the entry is popped and the index is
released (held cleared). A running channel without error delivers the slot's
data to its FIFO. In every other case the data is discarded. A slow read of
one channel never blocks another channel, because each channel drains only its
own queue.

When a channel is aborted by its register, or goes into error because one of
its tags retired with error, it issues nothing more. Its live tags still
retire by completion or timeout, and the drain discards their data in issue
order. Only when the queue is empty and the live count is zero does the channel
report its status and raise its interrupt. STATUS keeps the first cause, so a
channel that is aborted and then times out reports cause 1 (abort). Other
channels run on.

Completion pipeline hazards
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The completion path reads the tag entry in stage 1 and writes it back in
stage 2, one cycle later. The timeout logic, the quarantine timers, the drain
and the requester also write the tag table. We fixed these rules for the RTL:

* The stage 2 write (state, byte count, error) is forwarded to a stage 1 read
  of the same index in the same cycle.
* The timeout defers to a completion of the same index in stage 1 or stage 2.
  An expired timer holds at zero, and the timeout is written in the first
  cycle in which neither stage holds that index. If stage 2 retires the tag
  first, the timeout never fires. The deferral is bounded, because the host
  can send only the completions of reads it received. The compare is on the
  index only, so it needs no stage 1 result.
* The entry is written by the first beat of a completion, and its data beats
  follow on later cycles. A slot that a completion is still writing is not
  ready for the drain, even when that completion retired its tag or the tag
  timed out meanwhile, so a slot is never read or released before the last
  beat of a completion has landed.
* Abort writes only the channel table (abort flag, issue stop). It never
  writes the tag table, so it cannot race a completion on a tag entry.
* The live count of a channel takes one increment for an issue and one
  decrement for every retire of that cycle (a stage 2 retire and any number of
  timeouts) as a single sum. A priority between them loses updates.
* The requester takes only an index that is free and not held, as seen in
  the registers. A drain that releases an index and an issue to it are
  therefore at least one cycle apart.
* The quarantine timer, the drain and the tick write only entries that are not
  live, and stage 1 treats those entries as not live, so stage 2 never writes
  them.

Models
~~~~~~

Both models are in model/ and are written for rumur. They check, with ghost
state that the hardware does not have:

* every tag retires exactly once, by completion or timeout,
* no completion data lands in a slot owned by another channel or another
  request, and no tag is reissued while a completion of its earlier use is in
  flight,
* an aborting or failing channel reports status only after all its tags
  retired,
* each channel delivers its data in issue order and only complete reads,
* no deadlock (rumur's stuttering deadlock detection).

The message model (wt_dma_tags.m) checks the protocol with atomic steps: two
channels, two indexes, a 2-bit generation, reads of two split completions,
runs of two reads per channel with a quota of two tags, a timeout of one tick
and a quarantine of two ticks. The host answers each read within two ticks,
with any completion type for any part, in any order between reads. It also
checks, as a rumur liveness property, that from every reachable state all
channels can return to idle with every index free.

The pipeline model (wt_dma_cpl_pipe.m) fires one rule per clock edge and
holds the tag table, the channel table, the drain queues, both stage
registers and the reorder slots. It checks the same properties, and in
addition that each channel's live count equals its live tags after every edge.

.. list-table:: What the models leave out
   :header-rows: 1

   * - model
     - left out
   * - both
     - byte counts other than two equal parts, data realignment, PCIe credits,
       arbiter fairness, descriptor fetch, write-back and MSI-X, counter
       values
   * - message
     - A completion that meets a reissued tag without a generation wrap. The
       host answers within the timeout plus the quarantine, so the
       stale-generation branch is unreachable in this size. Raising the
       host's limit by one tick reaches the wrap at once (M5), because
       reissues take no time in the model.
   * - pipeline
     - A 1-bit generation (the wrap is the message model's job). UR/CA, whose
       retire is the same write as a last part with error. At most one input
       per cycle (a completion, the tick, or an issue or abort command). The
       stages, the timeout and the drain still act in every cycle. The
       requester always takes the lowest free index. No liveness property,
       because it took longer than the run budget.

Runs
~~~~

We ran both models with the commands of ``make model``. The machine was shared
with other jobs while we measured (load average 38 to 54 on 8 cores), and the
message model took 155 s in an earlier run on a quiet machine with the same
state count.

.. list-table:: Model runs
   :header-rows: 1

   * - model
     - states
     - rules fired
     - wall time
     - result
   * - wt_dma_tags.m
     - 7,458,992
     - 59,564,640
     - 134 s to 281 s
     - no error, liveness holds
   * - wt_dma_cpl_pipe.m
     - 4,428,141
     - 24,406,073
     - 148 s
     - no error

Directed cases for the DMA testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each case below is a counterexample that rumur found in our first drafts of
the rules. The M cases come from the message model and the P cases from the
pipeline model.

.. list-table:: Directed cases for the DMA testbench
   :header-rows: 1

   * - case
     - stimulus
     - expected outcome
   * - M1 slot reuse before drain
     - Channel 1 reads on index 0, both parts complete, and channel 1 (or
       another channel) wants a new read before the first read's data has
       drained.
     - Index 0 is not issued again until its slot has drained. The new read
       takes another index or waits.
   * - M2 poisoned first part
     - A read split into two parts gets a poisoned first part, then index 0
       is made to cycle through eight more reads before the second part is
       sent.
     - The tag stays live after the poisoned part and retires with error on
       the second part. The index is not reused in between and the channel
       reports error.
   * - M3 malformed part with more parts in flight
     - The first part of a read has a malformed length, then the index is
       reused eight times before the remaining part is sent.
     - Retire with error and quarantine at once. The remaining part is
       dropped as not live and counted, and no other read's slot changes.
   * - M4 malformed right after issue
     - A malformed completion arrives just after the read is issued, the
       remaining part is held back until just before T+Q after the issue,
       and reads on the index are issued as fast as possible after the
       quarantine.
     - The quarantine lasts T+Q from the malformed completion. The held-back
       part is dropped and no reissued read receives it.
   * - M5 residual limit
     - A read times out. Its completion is delivered (a) inside the
       quarantine, (b) after the quarantine and one reissue of the index, and
       (c) after the quarantine, seven quick reads on the index and the issue
       of an eighth.
     - (a) dropped as not live, (b) dropped as stale generation, both
       counted with no data changed. (c) matches the eighth request on the
       index, which is the documented residual limit.
   * - P1 back-to-back parts of one read
     - Both parts of one read arrive on consecutive cycles, and also a part
       followed by UR/CA for the same tag on the next cycle.
     - Stage 1 sees the byte count that stage 2 writes in the same cycle.
       The read retires once, with the right status.
   * - P2 timeout against the last part
     - The timer expires on the tick while the last part of the read is in
       stage 1 or stage 2.
     - The timeout waits. The read retires once by its completion without a
       timeout error.
   * - P3 timeout and issue in one cycle
     - A tag of a channel times out in the same cycle as the requester issues
       for that channel, and a stage 2 retire and a timeout of two tags of one
       channel fall in the same cycle.
     - The channel's live count stays equal to its live tags. An aborted
       channel reports exactly when its last tag retires.

Errors and resets
-----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - condition
     - outcome
   * - non-IPv4, non-UDP or unmatched frame
     - dropped at its header, ``DROP_FILTER``
   * - bad IPv4 header, checksum or length, fragment, bad message header
     - dropped at its header, ``DROP_HEADER``
   * - frame ends before the message header does
     - dropped, ``DROP_RUNT``
   * - frame ends before the headline does
     - story ends there, ``TRUNC`` event and counter, at-end rules not
       tested
   * - FCS bad
     - sequence verdict (see "FCS verdicts") and order retraction (see
       "FCS retraction")
   * - duplicate or stale sequence
     - dropped at its header, ``DUPLICATE`` or ``STALE``
   * - event or capture path full
     - records dropped whole, ``EVENTS_DROPPED`` or ``CAPTURE_DROPPED``
   * - late hit, no context in time
     - event and counter, cannot happen within the latency budget
   * - order queue or expander full
     - order or fire record dropped, ``QUEUE_FULL``
   * - order late by a collision or ``tready``
     - sent late, ``ORDER_LATE`` with the delay
   * - unsupported BAR0 access
     - UR completion for a read, discarded write and BAD_ACCESS
   * - table-write or commit record, from BAR0 or H2C0, while LOADER.DISCARD
       is set
     - record discarded and counted in LOADER
   * - capture record cut by a crossing reset while on C2H1
     - finished with zero words, ``user`` set on its last beat
   * - completion error or timeout
     - tag retired with an error, channel drained and halted

Line reset alone
~~~~~~~~~~~~~~~~

- Every line unit returns to reset: maps of both copies to the default map,
  images, rules and templates of both copies to zero, version bits to 0,
  active settings to zero (no filter entry valid, both caps 0, order ID 0),
  armed flags to zero, kill inactive, every feed unsynchronized, the order
  queue empty, counters 0 to 29 and the line cycle counter to zero.
- Rules stay disabled until a commit is applied, so nothing fires before.
- ``rx0_tready``, ``rx1_tready`` and ``ord_tvalid`` are low in reset, and
  ``rx0_tready`` and ``rx1_tready`` also in the first cycle after it.
- After the reset each rx port discards beats up to and including the next
  ``tlast``, because the first beat it sees may be mid-frame. The order
  port presents the error beat (see "Order scheduling") before any order.
- Both halves of every crossing are flushed, so table records, a pending
  commit, event records and capture records in flight are lost. A capture
  record that C2H1 had started is finished with zero words and ``user`` on
  its last beat.
- The host domain runs on. It sets LOADER.DISCARD and clears
  COMMIT_PENDING 2 to 3 host cycles after the line reset is asserted, and
  keeps them so while the line domain is in reset. It counts ``TRESET`` and
  logs a ``LINE_RESET`` event 2 line cycles and then 2 to 3 host cycles
  after the line domain leaves reset.

Host reset alone
~~~~~~~~~~~~~~~~

- The DMA engine, the BAR0 registers of the host domain, the event FIFO
  and the crossings return to reset. LOADER.DISCARD is set and CONTROL is
  cleared, so events go to the event window and capture is off.
- ``cq_ready``, ``rc_ready`` and the C2H readies are low, and ``cc``,
  ``rq`` and the H2C ports present no beat, during the reset. Requests
  issued before the reset get no completions here (the controller drops
  them).
- The line path keeps firing under its active settings, versions, armed
  flags and kill state. The line domain sees the host reset 2 to 3 line
  cycles after it is asserted. Until then it may still apply records and
  ARM or KILL commands that crossed before the reset, each of them whole,
  so a commit issued before the reset may be applied and counted in
  COMMIT_COUNT although the host reset has cleared COMMIT_PENDING. Event
  and capture records produced meanwhile are dropped and counted in the
  line domain, from the third line cycle after the host reset is asserted.
  A record handed to the crossing before then is lost with it and not
  counted. Shadow tables keep what reached
  them, which may be part of a load, so the host reloads them before its
  next commit.
- Event and capture records that C2H0 and C2H1 have taken from the event
  FIFO and the capture path but not yet written to host memory are lost
  and not counted. Records already written stay in host memory, and the
  host reads the ring's HEAD write-back to find them.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - meeting
     - outcome
   * - two headers of one sequence in one cycle
     - if lane A's wins, lane B's is dropped as ``DUPLICATE``
   * - two headers of one sequence in adjacent cycles
     - if the earlier wins, the later is dropped as ``DUPLICATE``
   * - other headers of one feed in one cycle
     - each is judged on the state at the start of the cycle (see
       "Ordering of decisions")
   * - the first header of a feed and another header of it in the same or
       the next cycle
     - the other is a duplicate of the same sequence or held provisionally
       (see "Header outcomes")
   * - a header and the verdict of the same sequence
     - a revert or close acts for headers with stamp ``t+4`` or later
   * - headers of one feed on both lines, both above the window
     - each takes its own line's provisional entry of the feed, and each is
       placed after its own good verdict
   * - a placement and a header of the same feed
     - the placement waits for cycles without a header of the feed (see
       "Placement")
   * - both lanes fire one one-shot rule in one cycle
     - lane A fires, lane B does not
   * - a fire clears an armed flag while an ARM write or an automatic
       re-arm sets it
     - the fire fires and the flag ends set
   * - ARM read against a fire
     - the read gives the flags before or after the fire
   * - two fire records in one cycle
     - lane A's orders are created first
   * - two first orders due in one cycle
     - lane A's leaves, lane B's follows and is late
   * - a first order due while a further order is being sent
     - the further order is cut in slot ``d-1`` and replayed once
   * - a first order due while another first order or the replay is
       being sent
     - it waits and is late
   * - further orders of both lanes created in one cycle
     - lane A's takes the entry first, and lane B's finds the queue full
       when only one entry is free
   * - a verdict and a fire of one story in one cycle
     - the verdict acts first, the fire gives no order if the FCS is bad
   * - an FCS cut and a kill cut on one beat
     - one cut beat, logged ``RETRACTED`` with the re-arm
   * - a kill cut and a cut for a first order on one beat
     - one cut beat, logged ``KILLED``, no replay
   * - a verdict for a story number held by an older story's queued orders
     - cannot happen, the older orders are stale and dropped first (see
       "Story age")
   * - a table write to a shadow copy in use
     - waits until the copy is free, later records wait behind it
   * - a commit behind queued table writes
     - applied after every earlier write has landed
   * - a commit while a story or order uses either copy
     - free, each story and order keeps its latched versions
   * - a COMMIT write while a commit is pending
     - ignored, COMMIT_OVERRUN set
   * - any CQ request while the record FIFO has fewer than two free places
     - ``cq_ready`` stays low until it has two
   * - records arriving from H2C0 and the BAR0 window together
     - applied in the order the host domain accepted them, the BAR0 write
       first when both are ready in one cycle
   * - an H2C0 commit record while a commit is pending
     - waits, and H2C0 waits behind it, with no COMMIT_OVERRUN
   * - an event window read and C2H0 on the same record
     - with EVENT_DMA set only C2H0 takes records and the window reads zero
   * - a winning story while its lane's previous capture record is still
       written
     - the new record is dropped and counted in ``CAPTURE_DROPPED``
   * - a crossing reset while C2H1 sends a capture record
     - the record is finished with zero words, ``user`` on its last beat
   * - a settings commit against FILTER, CAPS or ORDER_ID writes after it
     - the commit applies the values captured at its issue
   * - a KILL set and clear in one write
     - kill stays active
   * - KILL writes that wait together to cross to the line domain
     - the latest set or clear wins
   * - ARM writes that wait together to cross to the line domain
     - merged, every rule written with 1 is armed
   * - a KILL clear while the pin is high
     - kill stays active
   * - a counter read against an increment
     - old or new value, never torn
   * - COMMIT_COUNT or ACTIVE read against a commit
     - the value before or after the commit
   * - an event pop and a push in one cycle
     - both take place, a push into a full FIFO with a pop is kept
   * - a W1C write against a hardware set of the same bit
     - the bit stays set
   * - RESUME against a line reset
     - DISCARD ends set
   * - two completions of one tag
     - handled one after the other in arrival order
   * - a completion in the cycle its tag times out
     - the completion wins: the timeout waits while either completion stage
       holds the index and never fires if the completion retires the tag. A
       completion that reaches stage 1 after the timeout was written is
       dropped as not live
   * - a completion for a tag of an aborting channel
     - retires the tag, the data is discarded
   * - a late completion for a quarantined or reissued index
     - dropped by its generation, within the residual limit
   * - a TAIL doorbell against a HEAD advance
     - free, both indexes are read as they stand
   * - ABORT or a completion error while a channel drains after RUN was
       cleared
     - the channel ends in halted with that cause
   * - an MSI-X event in the cycle its vector is sent
     - counted for the next message
