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
session, or to a pool of free order for invalid records and for fragments
that leave a defragmentation context alone or as a discarded context. A
complete MSDU made of fragments joins its session's queue when its last
fragment is processed.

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
     - Completed write of ``NUM_STA`` or ``STA_EN``
     - Records of the same cycle may be checked against either value
       (section 5.1)
   * - 2
     - Receive handshake
     - Scoreboard updated at the handshake (section 8.1)
   * - 3
     - Query handshake
     - The answer includes records of the same cycle (section 13)
   * - 4
     - Other completed register access
     - A command follows the records of its cycle (section 9)

1.2 Checks
----------

Each delivery beat is compared field by field with the head of its
session's queue when it arrives, including ``FIRST``, ``LAST``, ``SKIP``,
``RADIO``, the reserved bits and ``o_dlv_tlast``. The descriptors of one MSDU
must follow each other with no other descriptor between them. A descriptor
that matches no expected one, or that leaves a second time, fails the test.
``RxEnv.drain`` ends a test only when every record handed over, other than a
BlockAckReq, has left once and the model expects nothing more.

Every answer is compared with the scoreboard of its radio as it stood at the
query's handshake. The header must echo the query, the beat count must be
``1 + SIZE / 64`` with ``o_ans_tlast`` on the last beat, the header must come
within 64 cycles of the handshake and the bitmap beats one per cycle, unless
the test held ``i_ans_tready`` low. A radio must not take a query before the
last beat of its previous answer has left.

The handshake and delivery cycles of every record are kept. An in-order
frame, as defined in section 12 of the specification, must leave within 32
cycles plus its allowance. The allowance is counted when the frame leaves,
over the descriptors that leave at once and left the delivery port after the
frame's handshake and before the frame. Those handed over before the frame
count, and so do those handed over after it on another radio, because the
order between radios is free. One handed over after it on the same radio
never counts. Each adds one cycle, and three cycles when it belongs to an
MSDU made of fragments. Releases of other sessions do not add to the bound. A
frame whose own session has a release queued is not in order, while an
earlier descriptor of its session that leaves at once counts in its
allowance.
``RxEnv.check_latency`` applies the bound to chosen frames, and with
``RxEnv.latency_check`` set it applies to every in-order frame whose host
was ready from its handshake to its delivery.

Every register access is checked by the model. Writes are compared with the
refusals of sections 9, 10 and 11 and reads with the stored value, the reset
value or a range. Counters are read after a write of ``CNT_SEL`` and must
include each event at least 16 cycles older than the write's completion and
none after it. A write of ``CNT_SEL`` must complete within 8 cycles when no
record was taken and no descriptor delivered from 16 cycles before the
access to its end. ``IRQ_STATUS`` must hold every bit whose event came after
the last clear and at least 64 cycles before the read, and no bit without an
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
       frames so far, checked only while the host was ready from the
       handshake on
   * - Defragmentation expiry
     - ``(T + 1) x TICK_DIV + 512``
     - After the handshake of fragment 0
   * - Interrupt status
     - 64
     - Event to a bit that must read 1
   * - Scoreboard read by a query
     - ``10 + SIZE / 64``
     - After the query's handshake. The context may not be replaced in this
       time, and the radio's input may pause only in it.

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
- A record handed over in the cycle in which a write of ``NUM_STA`` or
  ``STA_EN`` completes, or in the two cycles after it, whose outcome the
  write changes.
- A scoreboard context that would be replaced while a query may still be
  reading it, or in the cycle of a query of its session.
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
due ahead of it fails the test. Those descriptors are the ones still due and
every one that has left since the latest time (three cycles each for an
MSDU made of fragments), because releases by other timeouts can be queued
ahead of it and are never held as due. A defragmentation expiry is checked
the same way.

1.5 Readings of the specification
---------------------------------

Where the specification leaves a point open, the model takes the reading in
the table below. Each is listed as a question to the designers.

.. list-table:: Readings of open points
   :header-rows: 1
   :widths: 34 66

   * - Point
     - Reading
   * - ``FIRST`` and ``LAST`` of a descriptor that leaves alone
     - Both set, for an invalid record (a reserved ``KIND`` included), a
       discarded fragment, a ``NO_SPACE`` fragment and a ``DUPLICATE``
       fragment
   * - Scoreboard use by a record that changes nothing
     - An old MPDU or a BlockAckReq at or before ``ws`` counts as a use
   * - ``SKIP`` of the fragments of a context flushed by a station delete
     - 0, because the agreements are deleted before the contexts
   * - Place of a complete MSDU among its session's records (section 6.6)
     - That of its last fragment, where section 7 hands it on as one MPDU
   * - A retried fragment found in the duplicate cache
     - Its ``DUPLICATE`` keeps its session's order, because section 6.6 frees
       only the outcomes of section 7
   * - Descriptors that leave at once (section 12)
     - Every descriptor queued by the processing of a record, its own or,
       for collected fragments, the fragment that completes or discards
       their context (section 7, steps 1, 3 and 6). Frames released from a
       hold, and fragments discarded by a station delete or by the expiry
       sweep, do not leave at once.
   * - Descriptor that leaves in the cycle of an in-order frame's handshake
     - It has left when the frame is handed over, so it does not count.
   * - Descriptors that belong to an MSDU made of fragments (section 12)
     - Every descriptor of a valid record with ``MORE`` set or ``FN`` above
       0. The fragments of a complete MSDU or of a discarded context, a
       discarded fragment and a ``DUPLICATE`` fragment each add three cycles.
   * - Pause of a radio's input during a query (section 8.2)
     - It lies within the read of section 8.1, which ends by ``10 + SIZE /
       64`` cycles after the handshake. A pause of that length that starts
       later is not taken as allowed.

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
       class and under an agreement (held, repeated and old MSDUs), a
       retried fragment 0, a fragment 0 sent twice, a complete MSDU
       followed at once by a record of its session, 64 contexts in use with
       the 65th key refused, expiry, and a fragment after its context's
       timeout
   * - ``rx_top_input``
     - 7
     - ``test_rx_input`` (2)
     - Duplicate cache per station and TID and for the non-QoS class,
       every kind of invalid record, records of reserved kinds leaving as
       ``INVALID``, ``INVALID_COUNT``, ``o_irq`` and a change of
       ``NUM_STA``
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
     - Replacement of the least recently used context, including one whose
       answer is held back after its bitmap was read, every bitmap size
       against every window size, moves, ``NO_CONTEXT`` answers, contexts
       freed by a delete, and the pause of a radio's input while queries of
       every size read its scoreboard
   * - ``rx_top_registers``, ``rx_top_registers_random_init``
     - 11, 12
     - ``test_rx_registers`` (2)
     - Reset values, read-write and read-only registers, limits, partial
       strobes, unlisted addresses, wait states, ``PPROT``, ``TIME``,
       counter rows, counter copies taken while records arrive at half and
       at the full rate, space registers, ``CMD_BUSY`` and each interrupt
       source
   * - ``rx_top_reset``
     - 13
     - ``test_rx_reset`` (2)
     - Reset in mid-traffic with frames held, a host stall and an answer
       waiting, a transfer offered on every port in the first cycle after
       it, refusals during the sweep, and a second reset during the sweep
   * - ``rx_top_counter_copy``
     - 16
     - ``test_rx_counters`` (2)
     - Copies of one station-TID row written at random moments while its
       radio and the two others hand over records, once with the host
       ready in 30% of cycles and once always ready. Each ``RECEIVED``
       read is also compared with the handshakes of the row's records.
   * - ``rx_top_random``, ``rx_top_random_seed2``
     - 14, 15
     - ``test_rx_random``
     - About 3,000 records from 21 senders in 20 bursts, with losses,
       resends, duplicates, old frames, jumps, BlockAckReqs, fragments with
       faults (a missing, a retried or a retried first fragment), invalid
       records of every kind, queries, an agreement replaced every fourth
       burst, senders moved between radios, and host backpressure. Every
       in-order frame is held to the bound of section 12 while the host is
       ready, and the log gives the frame closest to its bound.
   * - ``rx_top_stress_engine``, ``_seed2`` to ``_seed7``
     - 21, 22, 23, 28, 36, 37, 42
     - ``test_rx_stress``
     - 50,000 records from 60 to 120 agreements and about 70 sessions
       without one on three radios, aimed at the step engine: held runs
       that cross page boundaries, window overruns and BlockAckReqs that
       move windows by up to 2,047, reorder timeouts, agreement and
       station deletes with re-adds, fragments, duplicates and old frames,
       while the host stalls or takes 10% to 30% of beats, then every
       beat, in turn (section 2.3)

2.2 Run time
------------

The core set simulates some 400,000 cycles, which take about three and a
half minutes on the event simulator run one test at a time. Nearly half of
that is the reset sweep of 9,300 cycles that starts each of the 21 cocotb
tests. An entry of the step engine stress that runs to its end simulates 135,000
to 155,000 cycles in about 70 seconds. A test in which records are offered or descriptors are due, but no
record is taken and no descriptor delivered for 20,000 cycles with the host
not stalled by the test, fails at once rather than at its watchdog.

2.3 Step engine stress
----------------------

``rx_top_stress_engine`` drives the operations that the session pipeline
hands to its step engine (window moves, BlockAckReqs, released runs that
continue onto the next page, deletes and timeout skips) on many sessions at
once, while delivery backpressure makes them wait and then lets them go.
Every descriptor is checked by the model for its status, ``SKIP`` and place
in its session, every answer against the scoreboards, and ``RxEnv.drain``
then requires that every record has left exactly once. A hang fails on the
check of 20,000 cycles without progress, on ``CMD_BUSY`` or the drain not
ending, or on the watchdog of 2,000,000 cycles. Seeds 21, 22 and 23 were
chosen before the first run. Seeds 28, 36, 37 and 42 (``_seed4`` to
``_seed7``) are kept because they failed on an earlier RTL. The settings are given in the table below.

.. list-table:: Step engine stress setting
   :header-rows: 1
   :widths: 18 40 42

   * - Setting
     - Value
     - Reason
   * - Stations
     - ``NUM_STA`` 200. Stations 1 to 70 carry agreements, 150 to 173 have
       none, and 190 to 199 are never enabled.
     - A share of 0.5% of the records goes to a disabled station and leaves
       as ``INVALID``, in free order among the rest.
   * - Agreements
     - 60 to 120 distinct station-TIDs of stations 1 to 70, with a random
       window of 64, 256, 512 or 1,024 and a random starting sequence
       number. Session ``i`` uses radio ``i mod 3``.
     - At most 40 sessions with agreements per radio, so no scoreboard
       context is ever replaced and every answer is decided by the model.
   * - Sessions without agreements
     - One QoS TID and one non-QoS class on every fourth agreement station,
       one QoS TID on each of stations 150 to 173 and a non-QoS class on
       every other one, on random radios
     - At-once descriptors and fragment contexts between the releases
   * - Turns of a session with an agreement
     - In-order runs of 4 to 48, held blocks sent later positions first and
       then from the window start with the split just past a page boundary
       in 60% of turns, resends of lost frames, overruns of ``W`` to 2,047
       past the window start, BlockAckReqs at or behind the start, 1 to 64
       past it or up to 2,047 past it, chains of 2 to 5 such moves, retried
       copies of recent frames, old frames and MSDUs of 2 to 4 fragments.
       Each overrun and BlockAckReq is followed by up to 6 frames of its own
       session (up to 3 within a chain). Each radio interleaves the turns of
       1, 2 or 4 sessions at random, a width drawn for each host stretch.
     - Releases that cross pages, in-order frames that cross a page
       boundary while later positions are held, and records of a session
       handed over while its own move runs
   * - Loss
     - 10% of every transmission of a session with an agreement, resent in a
       later turn; 8% of first transmissions without one
     - Gaps behind which frames are held on several pages
   * - Fragments
     - ``DEFRAG_TIMEOUT`` 0. A fault drops a middle fragment or repeats one
       with the retry bit, and never drops the last.
     - No context expires, so no fragment can race an expiry (section 1.4),
       and every context is closed by its own MSDU or a station delete.
   * - Timeouts
     - ``TICK_DIV`` 8, ``REO_TIMEOUT`` 64 ticks for TID 6, 160 ticks for
       TID 7 and off for the others
     - Skips every 500 to 1,300 cycles on a quarter of the sessions while
       the others move their windows. TIDs 0 to 5 never skip, so their
       resends never race a timeout.
   * - Timeout sessions
     - In-order frames past every held frame and BlockAckReqs at any time.
       Resends, overruns, copies and old frames only while the host takes
       every beat, fewer than 64 descriptors are due and the race window of
       section 1.4 opens at least 300 cycles later, and the host then stays
       ready for 300 cycles after the last such record. No fragments under
       an agreement.
     - The model decides frames past every held frame and BlockAckReqs
       whichever side of a skip they fall, and no other record may meet a
       skip that may be due. A stalled port can delay the processing of a
       record past the skip (section 6.6 of the specification).
   * - Space
     - Only resends, overruns and BlockAckReqs while the held frames and the
       descriptors due exceed 16,000
     - Every reservation is given, so none is in doubt (section 1.4).
   * - Host
     - Stalled for 300 to 3,000 cycles (40%) or ready in 10% to 30% of
       cycles for 1,000 to 4,000 cycles, then ready in every cycle for 500
       to 2,500 cycles, repeated until the last record
     - Operations wait for the delivery port while windows keep moving,
       and are issued again when it opens. The input takes only a few dozen
       records once the host stalls, so stretches are kept short to give
       many openings.
   * - Commands
     - Every 300 to 1,500 cycles: an agreement delete (50%), the re-add of a
       deleted agreement with a new window and start (30%) or a station
       delete (20%). A station delete stops the station's senders and waits
       until its timeout sessions hold no frames, or until the gate of the
       timeout sessions above is open for it, in which case the host stays
       ready until the delete is done. It then enables the station again and
       adds its agreements back. Each command is waited for with
       ``CMD_BUSY``.
     - Deletes while the step engine and the host are busy. Records of the
       station around the ``STA_EN`` writes and a station delete that meets
       a skip are cases the model does not decide.
   * - Queries
     - One every 30 to 300 cycles on each radio, for a QoS session of the
       radio with a random bitmap size
     - Answers while windows move
   * - End
     - At 50,000 records the traffic stops, the host is ready, every
       agreement is deleted and the engine is drained. Every sender's
       counter row, ``INVALID_COUNT``, ``BAR_IGNORED_COUNT``, ``SLOTS_USED``,
       ``PAGES_USED`` and ``IRQ_STATUS`` are then read.
     - Every held frame leaves.
   * - In-order latency
     - Not checked
     - The aim is correctness. A late frame would stop the run before the
       descriptors after it are checked.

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
     - Two runs and two moves of each window

The test passes when every probe MPDU leaves within 32 cycles of its
handshake and at least a quarter of the probe MPDUs waited while a
background release was being delivered, which shows that the case was
reached. It reports the latest probe, the share that met a release, and the
probes later than the bound of section 12 with the allowance of section
1.2.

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

3.5 In-order latency under the timeout sweep
--------------------------------------------

``rx_latency_sweep_load`` (``test_rx_sweep_latency``) holds every in-order
MPDU to the in-order bound of section 12, with the allowance of section 1.2,
while the reorder timeout sweep serves 48 sessions that hold frames and
applies their timeouts. Its settings are given in the table below.

.. list-table:: Sweep load setting
   :header-rows: 1
   :widths: 18 36 46

   * - Setting
     - Value
     - Reason
   * - Sessions
     - Stations 0 to 47, TID 0, window 1,024 from 0
     - Up to 48 sessions holding frames for the sweep to visit. A window of
       1,024 is never passed, so no window moves.
   * - Time base
     - ``TICK_DIV`` 8, ``REO_TIMEOUT`` 60 ticks for every TID
     - A gap is skipped some 480 to 750 cycles after its first held frame,
       so timeouts are applied throughout the run.
   * - Radios
     - Radio ``r`` offers an MPDU in every cycle, each for a station drawn
       at random from ``r``, ``r + 3``, ..., ``r + 45``
     - The input is offered three records per cycle and takes at most one,
       so every cycle that the sweep or an applied timeout takes from the
       session pipeline shows.
   * - Loss
     - Each sequence number is skipped with probability 0.1 and never sent
     - A gap every ten frames of a session, ended only by its timeout, so
       most sessions hold frames and in-order MPDUs follow each skip
   * - Host
     - Ready in every cycle
     - Setting of the bound
   * - Length
     - 40,000 cycles of offered records, then the run drains
     - Expected to give some 25,000 records and about 50 skipped gaps per
       session, within about three minutes of simulation
   * - Seed
     - 421
     - Fixed before the first run, so that the run repeats

The bound is the in-order row of section 12 with its timeout and sweep
terms. The ports show an applied timeout only through the descriptor that
leaves with a nonzero ``SKIP``, so the test takes the timeout as applied at
some time from ``REO_TIMEOUT - 1`` ticks after that descriptor's handshake to
4 cycles before it left, and counts it for every MPDU whose span (from 24
cycles before its handshake to its departure) meets that interval. This can
only count more timeouts than were applied. Every TID has a timeout, so the
sweep term applies while any frame is held during the MPDU's span. The model
checks every descriptor and the time of every skip (section 6.5) as in the
other tests. The test reports the in-order MPDUs, the one closest to its
bound, the latest, the number past the bound, the gaps skipped and the most
sessions that held frames at once.

``rx_latency_sweep_burst`` (the same module) holds the same row where the
applied timeouts crowd the session pipeline. Stations 0 to 47 each hold
frames 1, 3, 5 and 7 of TID 0 behind lost positions, handed over together
so that their gaps time out together and chain, and then three radios offer
1,200 in-order MPDUs each of stations 48 to 95 in every cycle, the stations
of radio ``r`` being those equal to ``r`` modulo 3. The time base and
windows are those of the load test, and the seed is 425.

3.6 Delivery backpressure
-------------------------

The two tests below, in the module ``rx_top.test_rx_backpressure`` and
selected with ``+case=NAME``, hold the in-order latency and the record rate
of section 12 of the specification to their bounds once the host takes
every beat again after a long period of random delivery backpressure. They
are listed in the table below.

.. list-table:: Delivery backpressure tests
   :header-rows: 1
   :widths: 34 10 56

   * - Entry
     - Seed
     - Checks
   * - ``rx_latency_after_backpressure`` (``+case=latency``)
     - 421
     - Every MPDU handed over after the host began to take every beat
       leaves within 32 cycles plus its allowance (in-order latency row)
   * - ``rx_rate_after_backpressure`` (``+case=rate``)
     - 422
     - The same, and the input takes one record per cycle in total once the
       descriptors due from the backpressure phase could have left (record
       rate and delivery rate rows, section 5.2)

Their settings are given in the table below. The rate test adds the
agreement row, and everything else is common.

.. list-table:: Delivery backpressure setting
   :header-rows: 1
   :widths: 18 36 46

   * - Setting
     - Value
     - Reason
   * - Stations
     - 0 to 7 enabled (``NUM_STA`` 8), ``REO_TIMEOUT`` 0 for every TID
     - No sweep or applied timeout takes a pipeline cycle.
   * - Bulk traffic
     - QoS data of station 4 on radio 0 and of station 5 on radio 2, TID 0,
       no agreement, 100 bytes, sequence numbers from 0 upwards, no retries
     - Every MPDU leaves at once and is in order, and two radios compete
       for the input.
   * - Bursts
     - 80 bursts of 20 MPDUs per radio, offered back to back. The next
       burst starts when every record of the last has been taken and a
       random 0 to 59 idle cycles have passed.
     - Gaps of random length let the queue of waiting descriptors fill and
       drain by different amounts at the switch.
   * - Host
     - Ready in 30% of the cycles, at random, while the first 60 bursts
       and their gaps run. Ready in every cycle from the start of the 61st
       burst to the end.
     - Many descriptors wait when the host returns to full rate, and 20
       bursts then run at it.
   * - Agreement (rate test)
     - Station 1, TID 3, window 256 from 0, on radio 1. Each burst carries
       1 to 5 MPDUs in sequence order from the window start.
     - A session with an agreement in the same bursts, whose frames are all
       at the window start and never held, so that no window move or
       release takes a cycle
   * - Random draws
     - From the test's seed through ``RxEnv.rng``: buffer addresses, the
       host's ready pattern, the gaps and the agreement's burst sizes
     - The run is fixed by the seed.

``T`` is the first cycle in which the host holds ``i_dlv_tready`` high for
good, and ``B`` is the number of descriptors handed over and not yet left at
that point, counted by the model. Only MPDUs handed over after ``T`` are
judged for latency. Their allowance is that of section 1.2, so the
descriptors still waiting from the backpressure phase that leave ahead of
them count in it as at-once descriptors ahead.

The rate test watches ``i_rx_tvalid`` and ``o_rx_tready`` of every radio from
``T + B + 32`` to the last handshake. By then every descriptor due at ``T``
could have left at one per cycle (delivery rate row), the last of them
having at most ``B - 1`` ahead of it and 32 cycles to cross the pipeline. No
timeout, BlockAckReq, command, query or window move beyond the record's own
runs here, so the record rate row takes no cycle and the input must take
one record per cycle in total. A radio whose record is offered while the
other two also offer is then taken once in three cycles by the round-robin
arbiter, and its ready is low for at most two cycles in a row. The test
fails when any radio shows ``o_rx_tready`` low with a record offered for
more than 4 consecutive cycles in that window, which allows two cycles for
the input buffer to pass a freed entry back to the ready, a time the
specification does not give. It also fails when no record is offered in the
window, because the check was then not made. Both tests log ``B``, the
cycles the descriptors due at ``T`` took to leave and the MPDU with the
least margin to its bound, and the rate test the longest ready-low run after ``T``
with its radio and cycle.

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

5. Cover points
===============

The cover points are held in ``dv/cover/aud_rx_cover.sv``, which the
testbench wrapper ``dv/rx_top/tb_aud_rx_top.sv`` instantiates, so they run in
every top-level test. The module watches only the ports of ``aud_rx_top`` and
decodes records, answers and register accesses from the port data by the
formats of the specification. ``make coverage`` fails when a point is not hit
in the merged coverage of the regression.

Two states are seen at the ports only indirectly. A command is taken as busy
from an accepted write of ``CMD`` until a read of ``STATUS`` returns
``CMD_BUSY`` clear, which is how the testbench waits for a command. The reset
sweep is taken as running from reset until a receive or query port is ready
or ``STATUS`` reads ``INIT_DONE`` set.

The points are listed in the table below with the test that is expected to
hit each. Where several tests hit a point, the test named is the one written
for the case.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 48 22

   * - Label
     - Event
     - Test
   * - ``c_rx_st_delivered``
     - Descriptor taken with status ``DELIVERED``
     - ``rx_top_smoke``
   * - ``c_rx_st_duplicate``
     - Descriptor taken with status ``DUPLICATE``
     - ``rx_top_input``
   * - ``c_rx_st_old``
     - Descriptor taken with status ``OLD``
     - ``rx_top_reorder``
   * - ``c_rx_st_no_space``
     - Descriptor taken with status ``NO_SPACE``
     - ``rx_top_no_space``
   * - ``c_rx_st_defrag_error``
     - Descriptor taken with status ``DEFRAG_ERROR``
     - ``rx_top_fragments``
   * - ``c_rx_st_flushed``
     - Descriptor taken with status ``FLUSHED``
     - ``rx_top_commands``
   * - ``c_rx_st_invalid``
     - Descriptor taken with status ``INVALID``
     - ``rx_top_input``
   * - ``c_rx_first_only``
     - Descriptor with ``FIRST`` set and ``LAST`` clear, the start of a
       fragment group
     - ``rx_top_fragments``
   * - ``c_rx_skip``
     - ``DELIVERED`` descriptor with a nonzero ``SKIP``
     - ``rx_top_timeout``
   * - ``c_rx_skip_flushed``
     - ``FLUSHED`` descriptor with a nonzero ``SKIP``
     - ``rx_top_commands``
   * - ``c_rx_release_run``
     - Four ``DELIVERED`` descriptors in a row, each a whole QoS MSDU of one
       session and each one sequence number above the one before. Frames
       that arrive in order give the same pattern, because the ports do not
       tell the two apart.
     - ``rx_top_reorder``
   * - ``c_rx_sn_wrap``
     - ``DELIVERED`` QoS descriptor with ``SN`` 0 whose session's previous
       ``DELIVERED`` descriptor had ``SN`` 4,095
     - ``rx_top_reorder``
   * - ``c_rx_dlv_stall_answer``
     - Last beat of an answer taken after the delivery port has held a beat
       without ``i_dlv_tready`` for 100 cycles or more
     - ``rx_review_rx04``
   * - ``c_rx_ans_size_64``
     - Complete answer with size code 0
     - ``rx_top_scoreboard``
   * - ``c_rx_ans_size_256``
     - Complete answer with size code 1
     - ``rx_top_scoreboard``
   * - ``c_rx_ans_size_512``
     - Complete answer with size code 2
     - ``rx_top_scoreboard``
   * - ``c_rx_ans_size_1024``
     - Complete answer with size code 3
     - ``rx_top_scoreboard``
   * - ``c_rx_ans_no_context``
     - Answer header with status ``NO_CONTEXT``
     - ``rx_top_scoreboard``
   * - ``c_rx_ans_late_bits``
     - Nonzero bitmap beat after the first bitmap beat of an answer
     - ``rx_top_scoreboard``
   * - ``c_rx_kind_mpdu``
     - Record taken with ``KIND`` 0
     - ``rx_top_smoke``
   * - ``c_rx_kind_bar``
     - Record taken with ``KIND`` 1
     - ``rx_top_reorder``
   * - ``c_rx_kind_2``
     - Record taken with the reserved ``KIND`` 2
     - ``rx_top_input``
   * - ``c_rx_kind_3``
     - Record taken with the reserved ``KIND`` 3
     - ``rx_top_input``
   * - ``c_rx_qry_with_record``
     - Query and record of one radio taken in the same cycle
     - ``rx_target_answer``
   * - ``c_rx_three_radios``
     - Records of all three radios taken in the same cycle
     - ``rx_top_traffic``
   * - ``c_rx_first_record``
     - First record taken after a reset
     - ``rx_top_smoke``
   * - ``c_rx_cmd_record_wait``
     - Record offered with ``o_rx_tready`` low within 4 cycles after an
       accepted write of ``CMD``
     - ``rx_top_commands``
   * - ``c_rx_err_cmd_busy``
     - Write of ``CMD`` with a nonzero ``OP`` and full strobes refused while
       a command is busy
     - ``rx_top_commands``
   * - ``c_rx_err_pstrb``
     - Write to a listed register with ``PSTRB`` other than 0xF refused
     - ``rx_top_registers``
   * - ``c_rx_err_unlisted``
     - Access to an unlisted or unaligned address refused
     - ``rx_top_registers``
   * - ``c_rx_err_value``
     - Write with full strobes to a listed register other than ``CMD``
       refused after the sweep, so for a value outside its limits
     - ``rx_top_registers``
   * - ``c_rx_err_sweep``
     - Write of ``CMD`` or ``CNT_SEL`` refused during the reset sweep
     - ``rx_top_reset``
   * - ``c_rx_irq_rise``
     - ``o_irq`` rises
     - ``rx_top_registers``
   * - ``c_rx_reset_dlv_valid``
     - ``i_rst_n`` falls while ``o_dlv_tvalid`` is high
     - ``rx_top_reset``

6. Directed cases of order and bounds
=====================================

The tests below hold the design to one rule each of the specification with
a stimulus aimed at a case that random traffic reaches only rarely. Each
module that holds several cases selects one with ``+case=NAME``. The
reference model checks every descriptor, answer and register read as in the
other tests, and the table below lists what each test checks beyond it.

.. list-table:: Directed cases of order and bounds
   :header-rows: 1
   :widths: 24 44 32

   * - Test
     - Stimulus
     - Checks
   * - ``rx_order_fragments_behind_mpdu``
     - Station 1, TID 1, window 256 starting 2,100 before the frames. On
       radio 1, 60 times an MPDU ``n`` followed at once by the 2 to 5
       fragments of ``n + 1``. Radios 0 and 2 send frames of stations
       without agreements, and the host is ready in 10% of cycles.
     - Every record leaves as ``OLD``, and each MPDU before the fragments
       handed over after it (section 6.6).
   * - ``rx_order_fragments_behind_move``
     - As above with a window of 64, where each MPDU lands 0 to 3 past the
       window's end and the MSDU after it has a sequence number between
       the old and the new window start
     - Every such MSDU leaves as ``OLD``, because the window moved before
       it was completed.
   * - ``rx_latency_own_moves``
     - Window 1,024, no reorder timeout, host always ready. On radio 0,
       16 times four frames 1,024 to 1,027 past the start, each moving the
       window by one and held, then the frame at the new start.
     - Each frame at the start leaves within 32 cycles of its handshake
       plus one per descriptor ahead that leaves at once (section 12).
   * - ``rx_latency_bar_moves``
     - Thirty sessions with windows of 1,024 hold two frames each, then
       BlockAckReqs move each window by 1,024 to 2,047 on radio 0, followed
       by an MPDU at the start of a window of 64. Radios 1 and 2 send
       frames of stations without agreements. Eight rounds.
     - The same bound for the probe and for every in-order frame of the
       other radios
   * - ``rx_latency_timeouts``
     - ``TICK_DIV`` 10. Thirty sessions of TID 1 (20 ticks) hold one frame
       behind a gap, handed over 20 cycles apart, so their timeouts fire
       about every 20 cycles. Meanwhile MPDUs of a window of 1,024 (TID 0,
       no timeout) arrive at its start, every other one behind four frames
       that move the window by one each. Three waves.
     - The same bound for every in-order frame
   * - ``rx_timeout_chain``, ``_seed2``, ``_seed3``
     - ``TICK_DIV`` 8, ``REO_TIMEOUT`` of 5 to 40 ticks by TID, 20
       sessions. Each gets 1 to 3 runs of 1 to 4 frames behind gaps of 1
       or 2 missing sequence numbers that are never sent. Host always
       ready.
     - Every gap, first or later, is skipped within ``REO_TIMEOUT + 1``
       ticks plus ``4 x H + 64`` cycles of the handshake of the first frame
       held behind it, ``H`` being the most sessions holding frames in
       between (section 6.5). The worst lateness is logged.
   * - ``rx_counter_copy``, ``_seed2``, ``_ready``
     - Station 1, TID 3 on radio 1 with losses, resends, repeats, old
       frames, jumps, BlockAckReqs and faulty fragments, while radios 0 and
       2 send frames of other stations. The host is ready in 30% of cycles
       (100% in ``_ready``). ``CNT_SEL`` is written for the row every 20 to
       300 cycles and every counter is read after it.
     - Each counter holds every event whose handshake was 16 cycles or more
       before the write's completion and none after it (section 11).
       ``RECEIVED`` is also counted from the testbench's own handshakes,
       and the oldest record left out is logged.

Later runs of a session in ``rx_timeout_chain`` arrive before its first gap
can time out, because a run that meets a timeout of its session is a case
the model does not decide. A frame past every held frame of its window is
taken as held whether or not due timeouts fire first, because it leaves in
the same place with the same status and ``SKIP`` either way. No frame of
``rx_counter_copy`` is refused for lack of space at the full size, so its
``NO_SPACE`` column is checked at zero only.

7. Window moves in the step engine
==================================

A window move, BlockAckReq or delete that releases frames on pages other than
the frame's own runs in the step engine (section 12 of the specification).
The tests below hold the in-order latency and the record rate to that
section while such moves run. The reference model checks every descriptor as
in the other tests, and each test ends with ``RxEnv.drain``.

7.1 In-order latency behind BlockAckReq rounds
----------------------------------------------

``rx_latency_bar_rounds`` (``test_rx_latency_cases``, ``+case=bar_rounds``)
measures the time from handshake to delivery of MPDUs at their window start
while BlockAckReqs of 30 other sessions release held frames on the other two
radios. Its settings are given in the table below.

.. list-table:: BlockAckReq rounds setting
   :header-rows: 1
   :widths: 18 36 46

   * - Setting
     - Value
     - Reason
   * - Stations
     - 0 to 39 enabled (``NUM_STA`` 40), ``REO_TIMEOUT`` 0 for every TID
     - Every release comes from a BlockAckReq and none from a timeout.
   * - Probe session
     - Station 0, TID 0, window 64 from 0, on radio 0
     - The session never holds a frame, so no release of its own is queued.
   * - Moving sessions
     - Stations 1 to 30, TID 1, window 1,024 from 0. Station ``s`` uses
       radio ``1 + (s mod 2)``.
     - Fifteen sessions on each of the other radios, whose held frames lie
       on several pages
   * - Held frames
     - Three per session and round, at distinct random distances of 1 to
       1,000 from the window start. The input and the delivery port are then
       let drain.
     - Every BlockAckReq of the round finds frames to release, and each round
       starts with the engine idle.
   * - BlockAckReqs
     - One per session and round, 1,024 to 2,047 after the window start, all
       queued at once on radios 1 and 2
     - Every window moves past all its held frames, and the 30 moves come as
       fast as the input takes them.
   * - Probes
     - Twelve MPDUs of station 0 per round in sequence order, started with
       the BlockAckReqs. Their handshakes are four cycles apart while the
       input takes them.
     - Each probe is at its window start while the moves of the round run.
   * - Host
     - Ready in every cycle
     - Setting of the bound
   * - Length
     - Fifteen rounds, 180 probes
     - Each probe position within a round is met fifteen times.

The at-once descriptors ahead of a probe are counted by the test from the
handshake and delivery cycles of its own records. Only the MPDUs of station 0
leave at once in this case, because every other frame is held and leaves by
a release and BlockAckReqs never leave. An earlier probe is counted when it
left in or after the cycle of the probe's handshake. The log gives the
model's backlog beside the count. The test passes when every probe leaves
within 32 cycles of its handshake plus that count.

7.2 Record rate with window moves
---------------------------------

``rx_rate_window_moves`` (``test_rx_rate_cases``) measures the records taken
per cycle while windows of 64 move and release frames held on other pages.
Its settings are given in the table below.

.. list-table:: Window move rate setting
   :header-rows: 1
   :widths: 18 36 46

   * - Setting
     - Value
     - Reason
   * - Background sessions
     - Stations 0 to 44, TID 0, window 1,024 from 0. Radio ``r`` serves the
       stations whose number modulo 3 is ``r`` in turn, with sequence numbers
       from 1 upwards.
     - Every background frame is held behind the missing start, so the
       background takes one hold per record and releases nothing.
   * - Offered rate
     - Every radio offers a record in every cycle
     - The input sustains one record per cycle in total (section 5.2), so a
       shortfall is a cycle lost by the session pipeline.
   * - Moving sessions
     - Stations 45 to 47, TID 0, window 64 from 0, on radios 0 to 2
     - One moving session per radio
   * - Moves
     - Every 300 cycles, one moving session in turn hands over an MPDU 200
       after its window start. The window then starts 137 later, and the
       frames held before that are released.
     - The released frames lie on pages before the moving frame's own.
   * - Held frames
     - Ten frames 1 to 10 after the window start before a session's first
       move, and ten new frames behind each new start. The moving frame stays
       held at the window's end until the next move of its session.
     - Every move finds frames to release. From a session's second move on it
       releases 11, because the previous moving frame is released as well.
   * - Timeouts
     - ``REO_TIMEOUT`` 0 for every TID
     - No sweep and no applied timeout take pipeline cycles.
   * - Host
     - Ready in every cycle
     - Setting of the bound
   * - Measured windows
     - 300 cycles of warm-up, 3,000 cycles without moves, then 3,000 cycles
       with ten moves, the first 100 cycles after the window opens
     - The run without moves gives the full rate of the same traffic, and
       the last move is 200 cycles clear of the window's end.

The variants in the table below change the frames released per move only.
With ``+release=N`` one new frame fewer is held behind each new start, so the
moving frame of the session's previous move makes up the count.

.. list-table:: Window move rate variants
   :header-rows: 1
   :widths: 34 18 22 26

   * - Entry
     - Plusarg
     - Frames released per move
     - Move distance
   * - ``rx_rate_window_moves``
     - ``+held=10``
     - 10, then 11
     - 200
   * - ``rx_rate_window_moves_release10``
     - ``+release=10``
     - 10
     - 200
   * - ``rx_rate_window_moves_release1``
     - ``+release=1``
     - 1
     - 200
   * - ``rx_rate_window_moves_release30``
     - ``+release=30``
     - 30
     - 200
   * - ``rx_rate_window_moves_release0``
     - ``+release=0``
     - 0
     - 64, so the window moves by one

Records are counted at their handshakes. The test prints two lines that start
with ``RATE``, which give the records taken in each window, the frames
released per move, the cycles lost per move (3,000 less the records taken
with moves, divided by ten), the same against the run without moves, and the
fewest and most records lost in each 300-cycle slot. It fails when the run
without moves takes fewer than 3,000 records, which section 12 requires with
no timeout set. It also fails when the loss per move exceeds the 20 cycles
that section 12 gives a move in the step engine (``RX_RATE_LOST_PER_MOVE`` in
``dv/rx_testlist_bounds.py``) plus the frames that the moving session hands
over behind its new start. Those frames are the most of its own records that
can arrive while the move runs, so the check allows the row's whole term.

7.3 In-order latency beside moves of other sessions
---------------------------------------------------

An MPDU at its window start whose next position lies on another page must
leave within the in-order bound of section 12 of the specification while
other sessions' moves run in the step engine. The cases of
``test_rx_engine_wait`` are listed in the table below. Each checks the probes
and every other in-order frame of its run against 32 cycles plus the
allowance of section 1.2.

.. list-table:: Engine wait cases
   :header-rows: 1
   :widths: 24 44 32

   * - Test
     - Stimulus
     - Checks
   * - ``rx_latency_engine_wait``
     - Stations 0 to 39 enabled, ``REO_TIMEOUT`` 0. Station 0, TID 0,
       window 1,024 from 0, holds SN 70 and then takes SNs 0 to 62 at once
       on radio 0. Stations 1 to 30, TID 1, window 1,024 from 0, hold three
       frames each at 1 to 1,000 on radio 1 (odd stations) or 2 (even). Once
       the engine is idle their 30 BlockAckReqs, 1,024 to 2,047 past the
       start, are queued at once, and SN 63 is handed over ten cycles after
       the first of them.
     - SN 63 leaves within the bound.
   * - ``rx_latency_engine_wait_run``
     - As above with SN 64 held as well, so that SN 63 releases a run onto
       the next page
     - SN 63 leaves within the bound, because no release of its session is
       queued at its handshake, and SN 64 follows it.
   * - ``rx_latency_engine_wait_random``
     - Random run with the settings below
     - Every probe leaves within the bound and is taken as in order, and at
       least 200 probes at 63 modulo 64 before frames held on the next page
       are taken as in order.

The settings of ``rx_latency_engine_wait_random`` are given in the table
below. They were fixed before the test first ran.

.. list-table:: Engine wait random setting
   :header-rows: 1
   :widths: 18 36 46

   * - Setting
     - Value
     - Reason
   * - Seed
     - 387, from the test list
     - A seed of its own beside the other latency cases
   * - Stations
     - 1 to 90 enabled (``NUM_STA`` 91), ``REO_TIMEOUT`` 0 for every TID
     - Every release comes from a probe, a BlockAckReq or a window overrun,
       and none from a timeout.
   * - Sessions
     - Station ``s``, TID ``s mod 8``, on radio ``s mod 3``, random starting
       sequence number. Window 1,024 when ``s mod 6`` is 0 to 2, and 64,
       256 and 512 when it is 3, 4 and 5.
     - Forty-five windows of 1,024 and fifteen of each other size, with
       windows of 1,024 on every radio. One radio per session keeps each
       session's processing order that of its handshakes.
   * - Actions
     - 1,200 per radio on its own sessions, 0 to 12 idle cycles after the
       handshake of each action's last record. Probe 25%, page edge 20%,
       move 20%, fill 35%.
     - Moves of other sessions are under way at most probes, and the run is
       expected to stay within three minutes of simulation.
   * - Fill
     - 1 to 6 MPDUs at distinct random distances of 1 to ``W - 1`` from the
       window start, less those already held
     - Frames held across the window's pages, so that moves release frames
       on several pages and run in the step engine
   * - Move
     - Half BlockAckReqs 1 to ``2048 - W`` past the window start, half
       window overruns that move the start by as much (an MPDU ``W - 1``
       past the new start, which stays held)
     - Moves of both kinds
   * - Page edge
     - The start is moved to the next sequence number at 63 modulo 64 plus
       0 to 3 pages of 64, by a move as above. Then 1 to 3 MPDUs are held 2
       to 64 after it (at most ``W - 1``), and the next position is held as
       well in half the edges.
     - The probe's next position lies on the next page, which holds frames,
       and half the probes release a run onto it.
   * - Probes
     - The MPDU at the window start of a session of which every frame but
       those held has left, a page-edge session first
     - No release of the probe's session is queued, so every probe is in
       order.
   * - Loss
     - None. No frame is lost, repeated or resent.
     - Gaps come from fills ahead of the window start. The probes are then
       the only descriptors that leave at once.
   * - Host
     - Ready in every cycle
     - Setting of the bound
   * - End
     - A BlockAckReq one window past each start releases every held frame.
     - Every record leaves before the drain ends.
