.. ============================================================================
.. rx_testplan.rst  Aoudad-RX verification plan and tests
.. ============================================================================

=====================
Aoudad-RX Test Plan
=====================

1. Model and checkers
=====================

1.1 Reference model
-------------------

The top-level tests are checked against one transaction-level model of the
engine, ``dv/rx_model/model.py``, written from the interface specification
alone. The record layouts of section 3 are packed and unpacked by
``dv/rx_model/records.py``. The model keeps the agreements and their held
frames, the page and slot counts, the duplicate cache, the defragmentation
contexts, the scoreboard contexts of each radio with their order of last
use, the counters and the interrupt events. For every record it computes
the descriptors that must leave and appends them to the queue of their
session, or to a pool of free order for invalid records and discarded
fragments.

The environment, ``dv/rx_tb/env.py`` (class ``RxEnv``), drives the three
receive inputs and the delivery and answer ports with ``cocotbext-axi``
and the register port with its own APB requester. The testbench wrapper
``dv/rx_top/tb_aud_rx_top.sv`` stamps every handshake with a free-running
cycle count, so that each event reaches the model with the cycle in which
it took place. Events are applied in the order given in the table below.

.. list-table:: Order of events within one cycle
   :header-rows: 1
   :widths: 8 30 62

   * - Order
     - Event
     - Rule of the specification
   * - 1
     - Receive handshake
     - Scoreboard updated at the handshake (section 8.1)
   * - 2
     - Query handshake
     - The answer includes records of the same cycle (section 13)
   * - 3
     - Completed register access
     - A command follows the records of its cycle (section 9)
   * - 4
     - Last answer beat
     - The context is no longer under a query

1.2 Checks
----------

Each delivery beat is compared field by field with the head of its
session's queue when it arrives, including ``FIRST``, ``LAST``, ``SKIP``,
``RADIO``, the reserved bits and ``o_dlv_tlast``. The descriptors of one MSDU
must follow each other with no other descriptor between them. A descriptor
that matches no expected one, or that leaves a second time, fails the test.
``RxEnv.drain`` ends a test only when every MPDU record handed over has left
once and the model expects nothing more.

Every answer is compared with the scoreboard of its radio as it stood at the
query's handshake. The header must echo the query, the beat count must be
``1 + SIZE / 64`` with ``o_ans_tlast`` on the last beat, the header must come
within 64 cycles of the handshake and the bitmap beats one per cycle, unless
the test held ``i_ans_tready`` low. The handshake and delivery cycles of
every record are kept, and ``RxEnv.check_latency`` holds chosen in-order
frames to the bound of 32 cycles.

Every register access is checked by the model. Writes are compared with the
refusals of sections 9, 10 and 11 and reads with the stored value, the reset
value or a range. Counters are read after a write of ``CNT_SEL`` and must
include each event at least 16 cycles older than the write's completion and
none after it. ``IRQ_STATUS`` must hold every bit whose event came after the
last clear and at least 64 cycles before the read, and no bit without an
event.

1.3 Timing allowances
---------------------

The specification fixes the outcome but not the exact cycle of some
actions. The model allows for them with the values in the table below.

.. list-table:: Timing allowances of the model
   :header-rows: 1
   :widths: 30 14 56

   * - Allowance
     - Cycles
     - Use
   * - Handshake to processing
     - 64
     - Width of the race window before a timeout or an expiry
   * - Slot release after delivery
     - 64
     - Upper bound of the slots in use, for ``NO_SPACE`` and ``SLOTS_USED``
   * - Refused reservation shown
     - 256 plus one per descriptor due
     - A held frame whose reservation was in doubt is taken as held once no
       ``NO_SPACE`` descriptor has come in this time
   * - Reorder timeout, earliest
     - ``(T - 1) x TICK_DIV + 1``
     - After the handshake of the first frame held behind the gap
   * - Reorder timeout, latest
     - ``(T + 1) x TICK_DIV + 4H + 64``
     - As in section 6.5, with ``H`` the highest number of sessions holding
       frames so far, checked only while the host was ready
   * - Defragmentation expiry
     - ``(T + 1) x TICK_DIV + 512``
     - After the handshake of fragment 0
   * - Interrupt status
     - 64
     - Event to a bit that must read 1

1.4 Cases left to the tests
---------------------------

Some cases have more than one correct outcome, and the model does not follow
both. When a test makes one of them, the model raises ``RaceError`` rather
than a design failure. The tests keep clear of these cases as follows.

- A record of a session whose reorder timeout may fire, between the earliest
  time less 64 cycles and the latest time. Tests wait for the skip, or send
  well before it. The random test sends in bursts shorter than the shortest
  timeout and waits for every timeout between bursts.
- A fragment whose context may have expired, by the same rule.
- A record handed over in the two cycles after a write of ``NUM_STA`` or
  ``STA_EN`` that the write changes the outcome of.
- A record of a session on another radio than its previous record, within
  256 cycles of it or with a host stall between them, because the order
  between radios is free (section 5.2). ``RxEnv.drain`` and a settled
  engine mark every earlier record as processed, and tests move a session
  to another radio only after such a point or after 256 cycles.
- A reservation that may be refused, because fewer than 48 slots or pages
  may be free. The model treats such a frame as held, accepts a ``NO_SPACE``
  descriptor for it while it is at the head of its session, and refuses any
  other request of that session until the doubt is settled. Scoreboard
  updates of such frames wait until then, and an answer meanwhile may show
  the frame or not.

A skip by timeout is not predicted. It is applied when a held frame leaves
without a request that releases it, and then only if the earliest time has
passed. A timeout still not seen after its latest time and the descriptors
due ahead of it fails the test.

1.5 Readings of the specification
---------------------------------

Where the specification leaves a point open, the model takes the reading in
the table below. Each is listed as a question to the designers.

.. list-table:: Readings of open points
   :header-rows: 1
   :widths: 34 66

   * - Point
     - Reading
   * - Records of ``KIND`` 2 or 3
     - Counted as invalid, but they are not MPDU records and do not leave
   * - ``FIRST`` and ``LAST`` of a descriptor that leaves alone
     - Both set, for an invalid record, a discarded fragment, a ``NO_SPACE``
       fragment and a ``DUPLICATE`` fragment
   * - A duplicate cache entry after reset or a station delete
     - Empty, so that a first frame with ``RETRY`` set is delivered
   * - A ``NO_SPACE`` fragment without an agreement
     - It still writes its duplicate cache entry (section 5.4)
   * - Scoreboard use by a record that changes nothing
     - An old MPDU or a BlockAckReq at or before ``ws`` counts as a use
   * - ``SKIP`` of the fragments of a context flushed by a station delete
     - 0, because the agreements are deleted before the contexts
   * - ``SKIPPED`` of ``FLUSHED`` descriptors
     - Either counted (section 6.3) or not (section 11)
   * - Order of a flushed context against the session's held frames
     - Free, as for discarded fragments
   * - A context under a query
     - From the query handshake to the last answer beat
   * - Records of two radios handed over in one cycle
     - Allowed (section 13), although section 5.2 gives one record per
       cycle in total

2. Core tests
=============

2.1 Test list
-------------

The core tests are the modules ``dv/rx_top/test_rx_*.py`` listed below, one
test list entry each, with fixed seeds. Every test checks all its
descriptors, answers and register reads through the model and ends with
``RxEnv.drain``. The entries marked for a random initial state run the
wrapper in two states from random values.

.. list-table:: Core test list entries
   :header-rows: 1
   :widths: 26 8 22 44

   * - Entry
     - Seed
     - Module (cocotb tests)
     - Cases
   * - ``rx_top_smoke``, ``rx_top_smoke_random_init``
     - 1, 2
     - ``test_rx_smoke``
     - A few frames of each kind, a BlockAckReq, fragments, an invalid
       record and two queries
   * - ``rx_top_reorder``
     - 3
     - ``test_rx_reorder`` (3)
     - Runs in order at one record per cycle, shuffled blocks, a run of
       600 released at one descriptor per cycle, one session on each radio
       in turn, window moves, duplicates and old frames at every window
       size from starts that wrap past 4,095, BlockAckReqs that move the
       window and that change nothing
   * - ``rx_top_timeout``
     - 4
     - ``test_rx_timeout``
     - Two gaps of one session skipped one after the other, a second TID
       with another timeout, a gap filled before its timeout, a TID with
       the timeout off, and 35 sessions timing out together
   * - ``rx_top_commands``
     - 5
     - ``test_rx_commands`` (2)
     - Agreement add and delete while the session's frames arrive on three
       radios, refused commands (``OP`` 0, add of an existing agreement,
       add during a long delete), a station delete with held frames, open
       contexts and cache entries
   * - ``rx_top_fragments``
     - 6
     - ``test_rx_fragments`` (2)
     - Rules 2 to 6 of section 7 without an agreement, for the non-QoS
       class and under an agreement (held, repeated and old MSDUs), 64
       contexts in use with the 65th key refused, expiry, and a fragment
       after its context's timeout
   * - ``rx_top_input``
     - 7
     - ``test_rx_input`` (2)
     - Duplicate cache per station and TID and for the non-QoS class,
       every kind of invalid record, ``INVALID_COUNT``, ``o_irq`` and a
       change of ``NUM_STA``
   * - ``rx_top_no_space``
     - 8
     - ``test_rx_no_space``
     - 260 sessions hold 4,160 frames on distinct pages, refused frames
       leave their scoreboard bit clear, then the store is emptied and the
       refused frames are sent again
   * - ``rx_top_traffic``
     - 9
     - ``test_rx_traffic`` (2)
     - Random host backpressure and a stall of 3,000 cycles with traffic on
       every radio, then three radios at the full rate with round-robin
       shares and queries answered during a host stall
   * - ``rx_top_scoreboard``
     - 10
     - ``test_rx_scoreboard`` (2)
     - Replacement of the least recently used context, a context under a
       waiting answer passed over, every bitmap size against every window
       size, moves, ``NO_CONTEXT`` answers and contexts freed by a delete
   * - ``rx_top_registers``, ``rx_top_registers_random_init``
     - 11, 12
     - ``test_rx_registers`` (2)
     - Reset values, read-write and read-only registers, limits, partial
       strobes, unlisted addresses, wait states, ``PPROT``, ``TIME``,
       counter rows, space registers, ``CMD_BUSY`` and each interrupt source
   * - ``rx_top_reset``
     - 13
     - ``test_rx_reset`` (2)
     - Reset in mid-traffic with frames held, a host stall and an answer
       waiting, a transfer offered on every port in the first cycle after
       it, refusals during the sweep, and a second reset during the sweep
   * - ``rx_top_random``, ``rx_top_random_seed2``
     - 14, 15
     - ``test_rx_random``
     - About 3,000 records from 21 senders in 20 bursts, with losses,
       resends, duplicates, old frames, jumps, BlockAckReqs, fragments with
       faults, invalid records, queries, an agreement replaced every fourth
       burst, senders moved between radios, and host backpressure

2.2 Run time
------------

The core set simulates some 400,000 cycles, which take about three and a
half minutes on the event simulator run one test at a time. Nearly half of
that is the reset sweep of 9,300 cycles that starts each of the 21 cocotb
tests. A test that stops taking records and delivering descriptors for
20,000 cycles, with the host not stalled by the test, fails at once rather
than at its watchdog.

3. Targets
==========

The four performance bounds of the specification (section 12) are measured
by the module ``rx_top.test_rx_targets``, one test list entry per target,
selected with ``+target=NAME``. Each test prints one line that starts with
``TARGET`` and holds the figure, the setting in brief and the required
value, and fails when the figure misses it. The reference model checks every
descriptor and answer in these tests as in all others.

The settings below were fixed before each test first ran and are not tuned
to its figure. Where a test counts the frames that the window rules hold, the
count is kept by the radio models from the records as handed over, by
sections 6.1, 6.2 and 6.4 of the specification without timeouts.

3.1 Throughput
--------------

``rx_target_throughput`` measures the records taken and the descriptors
delivered per cycle while the three radios together offer one MPDU every
four cycles (120 M per second at 480 MHz). Its settings are given in the
table below.

.. list-table:: Throughput setting
   :header-rows: 1
   :widths: 18 36 46

   * - Setting
     - Value
     - Reason
   * - Sessions
     - Stations 0 to 1,023, one session each, TID equal to the station
       number modulo 8
     - Every station entry, duplicate cache row and counter row is in use,
       and every TID's timeout register governs some sessions.
   * - Agreements
     - Window 256, random starting sequence number
     - The A-MPDU is then limited by its 64 MPDUs and not by the transmit
       window, so that an A-MPDU after a loss still carries 64 frames.
   * - Radios
     - Radio ``r`` serves the stations whose number modulo 3 is ``r``. Of
       these, 64 receive in turn, and each stays for a visit of 64 to 512
       new MSDUs before the next waiting session takes its place.
     - Visits of random length keep the sessions' turns out of step, which
       a common start would otherwise keep for the whole run.
   * - Loss
     - 10% of first transmissions, resent in the session's next A-MPDU and
       not lost again. No duplicates and no BlockAckReqs.
     - Setting of the target
   * - Queries
     - One at the end of every PPDU, with the agreement's bitmap size
     - The originator advances only past acknowledged frames.
   * - Host
     - Ready in every cycle
     - Setting of the target
   * - Time base
     - ``TICK_DIV`` 480, ``REO_TIMEOUT`` 1,000 ticks (reset values)
     - A frame waits at most about one turn (some 50,000 cycles), far
       below the timeout of 480,000 cycles, so no gap is skipped by time.
   * - Offered rate
     - 1/12 record per cycle on each radio, with any shortfall made up at
       the full rate
     - 0.25 record per cycle in total
   * - Warm-up
     - Full rate until every radio has sent 64 PPDUs, then 5,000 cycles
       at the offered rate
     - Every session of the first active sets then holds frames, and the
       descriptors queued at the full rate have left before the window
       opens.
   * - Measured window
     - 60,000 cycles
     - About one turn of every active set

Records are counted at their handshakes in the window. Descriptors are
counted at theirs, and the change in the frames held by the window rules
over the window is added to them. That number falls by some thousands after
the warm-up, as the sessions' turns fall out of step, and would otherwise
count as delivery that the engine did not have to make.

The test passes when both the records taken and the descriptors delivered
in the window reach 0.2475 per cycle (99% of one in four, because a release
can be partly delivered at the window end), and no descriptor leaves with
``NO_SPACE`` and ``IRQ_STATUS.NO_SPACE`` stays clear over the whole run. It
reports ``SLOTS_PEAK``, ``PAGES_PEAK`` and the peak of the frames held by the
window rules.

3.2 BlockAck answer
-------------------

``rx_target_answer`` measures the time from each query's handshake to its
header beat and the spacing of the bitmap beats while every radio receives
at the full rate and the delivery port stalls for 10,000 cycles. The
settings are given in the table below.

.. list-table:: Answer setting
   :header-rows: 1
   :widths: 18 36 46

   * - Setting
     - Value
     - Reason
   * - Sessions
     - 16 per radio (stations ``16r`` to ``16r + 15``), TID equal to the
       station number modulo 8, window code equal to the station number
       modulo 4
     - Four sessions of every window size on every radio, within the 64
       scoreboard contexts
   * - Radios
     - Records enter a receive FIFO of 256 at one per cycle of air time,
       and the query follows the end of the PPDU whether or not the engine
       has taken them. Frames that find the FIFO full are lost.
     - A MAC answers a SIFS after the PPDU, so a query does not wait for
       the input.
   * - Traffic
     - A-MPDUs of up to 64, 10% loss on every transmission, 2% duplicates,
       a BlockAckReq before 2% of the PPDUs, retry limit 7 followed by a
       BlockAckReq
     - Ordinary traffic with every record kind
   * - Query size
     - Each session's queries take the four bitmap sizes in turn
     - Every bitmap size with every window size
   * - Answer port
     - ``i_ans_tready`` high in every cycle
     - The bound on the beats holds while it is high.
   * - Host
     - Ready with probability 0.8 for 4,000 cycles, stalled for 10,000
       cycles, then ready with probability 0.8 until the end
     - Setting of the target

The test passes when every header beat comes within 64 cycles of its
query's handshake, every bitmap beat comes one cycle after the beat before
it, and every pair of window size and bitmap size is answered on every radio
during the stall. It reports the latest header and the number of answers.

3.3 In-order latency
--------------------

``rx_target_latency`` measures the time from handshake to delivery of MPDUs
at their session's window start while other sessions release runs and move
windows of 1,024. The settings are given in the table below.

.. list-table:: Latency setting
   :header-rows: 1
   :widths: 18 36 46

   * - Setting
     - Value
     - Reason
   * - Background
     - Radios 0 and 1, four sessions each (stations 0 to 7, TID 0),
       window 1,024, at the full rate
     - Releases of up to 1,023 frames from several sessions at once
   * - Background cycle
     - Every frame from the window start plus 1 to the window end that is
       not held is handed over in order, so that 1,023 frames wait behind
       the missing start. The window is then released, alternately by the
       missing frame (a run of 1,023) and by a frame 1,024 to 2,046 after
       the start (a window move that releases every frame).
     - Runs and moves of windows of 1,024
   * - Probes
     - Radio 2, stations 8 to 23. Stations 8 to 15 have agreements of 64,
       16 to 19 send QoS data without an agreement and 20 to 23 send
       non-QoS data. One MPDU at a time with 8 to 24 idle cycles after its
       handshake, sessions in turn, none lost.
     - Each probe frame is at its window start or without an agreement,
       and its session never holds frames, so no release of its own is
       queued.
   * - Host
     - Ready in every cycle
     - Setting of the bound
   * - Length
     - Until every background session has released its window four times

The test passes when every probe MPDU leaves within 32 cycles of its
handshake and at least a quarter of the probe MPDUs waited while a
background release was being delivered, which shows that the case was
reached. It reports the latest probe and the share that met a release.

3.4 Reorder timeout
-------------------

``rx_target_timeout`` measures when gaps at the window start are skipped,
against the bound of section 6.5, with many sessions holding frames. A skip
is seen as the delivery of the first frame held behind the gap. The settings
are given in the table below.

.. list-table:: Timeout setting
   :header-rows: 1
   :widths: 18 36 46

   * - Setting
     - Value
     - Reason
   * - Time base
     - ``TICK_DIV`` 16, ``REO_TIMEOUT[t]`` of ``150 + 25t`` ticks
     - A short tick keeps the bound's one tick of slack below the sweep's
       term ``4 x H``, which is the part under test. Every TID has its own
       timeout.
   * - Sessions
     - 192 (stations 0 to 191), TID equal to the station number modulo 8,
       window code equal to the station number modulo 4, spread over the
       three radios
     - ``H`` up to 192, an allowance of about 850 cycles
   * - Frames
     - The window start is missing and one to three frames are held behind
       it. The first frames are handed over at random over 4,000 cycles.
       One session in four later receives a second group behind a second
       missing frame, 30% to 90% of its timeout after the first.
     - Expiries spread over time while most sessions hold frames, and
       second gaps timed from their own first frame
   * - Host
     - Ready in every cycle
     - Setting of the bound

The tick at each handshake is taken from reads of ``TIME`` that bracket a
tick boundary, so a cycle is known to within the cycles between those reads,
and that uncertainty is allowed on both sides. ``H`` is the number of
sessions holding frames when the gap's time is reached, counted from
handshakes and deliveries. The test passes when every skip comes no earlier
than the cycle at which ``TIME`` reaches the hold time plus ``REO_TIMEOUT``,
and no later than the cycle at which it reaches one tick more, plus ``4 x H +
64`` cycles. It reports the latest skip as a share of its allowance.

4. Review findings
==================

The findings of the design review of the receive engine's plan are tested
by the module ``rx_top.test_rx_review``, one entry per finding, selected
with ``+review=NAME``. The table below lists the stimulus of each and what
it checks beyond the reference model.

.. list-table:: Review finding tests
   :header-rows: 1
   :widths: 9 17 42 32

   * - ID
     - Test
     - Stimulus
     - Checks
   * - RX-01
     - ``rx_review_rx01``
     - Window of 1,024 holding frames with gaps between them. While the
       host backpressures, frames 1,024 after a held frame move the window
       so that they land on the position of a frame just released. In
       other sessions, two releases empty one page, by frames and by
       BlockAckReqs, at every offset within 64. Then 253 sessions hold 16
       frames 64 apart, 4,048 pages.
     - Every descriptor leaves once with its own address. ``PAGES_USED``
       and ``SLOTS_USED`` are 0 when nothing is held and equal to the
       pages and frames held otherwise, and no ``NO_SPACE`` at 4,048 pages.
   * - RX-02
     - ``rx_review_rx02``
     - Throughput traffic of section 3.1 over a shorter window, then 32
       sessions with windows of 1,024 holding 1,022 frames each (32,704
       slots)
     - No ``NO_SPACE``. ``SLOTS_PEAK`` and ``PAGES_PEAK`` at least the peak
       held by the window rules and its fewest pages, and below the 48
       reservations of the sizes.
   * - RX-03
     - ``rx_review_rx03``
     - Windows of 1,024 released by a run and by a move while MPDUs of
       other sessions arrive at their window start in the cycles after the
       release is triggered
     - Each such MPDU leaves within 32 cycles of its handshake.
   * - RX-04
     - ``rx_review_rx04``
     - Traffic on all three radios for 2,000 cycles, then the delivery port
       stalled for 10,000 cycles while the radios keep receiving into full
       receive FIFOs. Every 1,250 cycles, queries start together on the
       three radios for every window size and bitmap size, and for a
       session without a context.
     - Every header within 64 cycles, bitmap beats one per cycle, and an
       answer with a context for every session and size during the stall
   * - RX-05
     - ``rx_review_rx05``
     - Windows of 1,024, 512 and 256 holding frames at the window start
       plus 1 to 6 and near the top, moved by a frame on the position of a
       released frame, at several window starts including one that wraps
       at 4,096
     - Exactly the frames before the new start leave, and the frame near
       the top stays until its own release.
   * - RX-06
     - ``rx_review_rx06``
     - Fragments 0, 1, a retried copy of 1 and 2 under an agreement, at the
       window start and ahead of it, a retried copy of fragment 0, and a
       copy of fragment 1 without the retry bit
     - The retried copy leaves as ``DUPLICATE`` and the MSDU once, as
       ``DELIVERED``. The copy without the retry bit discards the context.
   * - RX-07
     - ``rx_review_rx07``
     - Reset with frames held, fragments collected and descriptors queued.
       An APB read and a receive record in the first cycle after reset,
       then the held session's missing frame before any agreement, the
       next fragment of the old context, a retried copy of a frame in the
       duplicate cache and a query.
     - The read answers, the record waits for the sweep. The frame leaves
       at once as ``DELIVERED``, the fragment as ``DEFRAG_ERROR``, the copy
       as ``DELIVERED``, the query ``NO_CONTEXT``, and nothing from before
       the reset leaves.
   * - RX-08
     - ``rx_review_rx08``
     - Sessions whose window start is missing with a frame held behind it,
       and a second gap opened 0.5 or 0.9 of the timeout later, with and
       without the retry of the second missing frame
     - The first gap is skipped at its timeout, the retry is delivered as
       ``DELIVERED``, and without it the second gap is skipped by its own
       frame's time.
