=====================================
Aoudad-RX Protocol Models
=====================================

The window and release rules of Aoudad-RX are checked in Murphi with rumur
before the session pipeline RTL is written. ``make model`` builds and checks
them with the models of Aoudad-TM, and ``make model MODELS=rx_session`` checks
the session model alone. A model passes when it explores its whole state space
with no error within the time limit of the runner.

1. Session model
================

1.1 Contents
------------

``model/rx_session.m`` is a message model of one session with a BlockAck
agreement. Each rule is one operation of the session pipeline, applied whole,
or one step of the output unit or the host. The state is made up of the
following tables:

- the session state (agreement flag, window start, held count, position of the
  first held frame and the slot its arrival time was read from, page map)
- the descriptor store, where a slot holds the session and sequence number of
  a held frame
- the page pool, where each page has a mask and the slot number of each held
  position
- the direct FIFO and the release queue, kept as one list in push order
- the output register, which holds the descriptor on the host port

The map index is bit 1 of the sequence number, as bits 9 to 6 are at full
size. The window is as large as the span of the map, as a window of 1,024 is
at full size, so a window that is not aligned to a page has both of its ends in
one page. Fields that hold no value (free slots and pages, a released slot's
sequence number, the session state after a delete, empty queue places) are
undefined so that they do not split states.

The other sessions are an environment. They take and free pages, take slots,
release them into the release queue and push direct entries, at any time. They
compete for the pools and the queues but have no window of their own.

1.2 Size
--------

The model size is given in the following table.

========================  ===========================================
Parameter                 Value
========================  ===========================================
Sessions with a window    1, and the other sessions as an environment
Sequence space            16 (half space 8)
Window                    4
Positions per page        2
Page map entries          2
Pages                     3
Slots                     4
Direct FIFO               1 entry
Release queue             4 entries, one per slot, so it cannot fill
========================  ===========================================

1.3 Rules
---------

The events of the model and their effects are listed in the following table.
Sequence numbers are compared by the half-space rule at modulo 16.

.. list-table:: Events
   :header-rows: 1
   :widths: 22 78

   * - Event
     - Effect
   * - MPDU at the start
     - Pushes a direct entry, advances the start and releases the run of held
       frames that follows.
   * - MPDU inside the window
     - Dropped as duplicate when its position is held, otherwise held. A hold
       takes a page when its range is unmapped and a slot, and is dropped as
       no space when either pool is empty. A hold before the first held frame
       replaces it.
   * - MPDU after the window
     - Moves the start so that the frame is the last position of the window.
       Release steps take every held frame before the new start, then the run
       from the new start, and the first held frame is found. The frame is
       then decided again against the new window, so it is delivered directly
       when the run has reached it and held otherwise.
   * - BlockAckReq
     - With a start after the window start, releases the held frames before
       it, moves the start there and releases the run that follows.
   * - Reorder timeout
     - Fires at any time while frames are held. Moves the start to the first
       held frame, releases the run from there and finds the next first held
       frame.
   * - Agreement delete
     - Releases every held frame in sequence order and frees every page.
   * - Agreement add
     - Only without an agreement. Sets the start, clears the page map and the
       held count, and leaves both queues alone.
   * - Output takes entry
     - Takes the first slot of a release entry, or a direct entry, into the
       output register.
   * - Host takes descriptor
     - Empties the output register at any time and frees its slot.

A release step covers one page and one kind of selection (frames before a new
start, or a run). It clears the bits it selects and pushes one release entry
that carries their slot numbers in sequence order. A step that selects nothing
pushes no entry. The step that empties a mask unmaps and frees the page in the
same operation. Positions are selected by the sequence number recovered from
the window start.

An entry can leave the queues when it is at the head of its own FIFO and no
entry of its session pushed before it is still in the other FIFO. A frame at
the start or after the window waits for room in the direct FIFO, which is the
only stall.

1.4 Properties
--------------

The properties checked in every state are listed in the following table.

.. list-table:: Properties
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Check
   * - Slot ownership
     - Every slot is free, held at exactly one page position, named once by
       one queued release entry, in the output register, or held by another
       session.
   * - Page ownership
     - Every page is free, taken by another session, or mapped by exactly one
       map entry. A mapped page holds at least one frame.
   * - Held count
     - The held count equals the number of mask bits set in the mapped pages.
   * - Window
     - Every held frame belongs to the session and lies 1 to 3 after the
       window start, at the map entry and position of its sequence number.
   * - Order
     - The frames an operation releases or delivers follow each other in
       sequence order, within the half space after the start the operation
       began with and before the start it ends with. No entry leaves the
       queues ahead of an earlier entry of its session.
   * - Data
     - A descriptor delivered from a slot was held and released by its own
       session. A frame is dropped as duplicate only when a frame with its
       sequence number is held.
   * - First held frame
     - While frames are held, the tracked position is the lowest held position
       after the window start, and its arrival time was read from the slot at
       that position.
   * - Progress
     - While frames are held, the timeout releases at least one. While entries
       are queued, the output unit has one it can take. The checker also
       reports a state with no enabled rule.
   * - Drain
     - From every state a state with nothing held or queued can be reached
       (``DRAIN_CHECK`` only).

1.5 Variants
------------

The constants in the following table select variants of the model. All of them
are true in ``make model`` except ``DRAIN_CHECK``. Each false value stands for
a design that the model rejects (section 3).

=========================  =====================================================
Constant                   Effect of false
=========================  =====================================================
``RELEASE_BEFORE_HOLD``    a frame after the window is decided against the page
                           state before the release steps
``ORDER_BOTH_QUEUES``      a release entry does not wait for direct entries of
                           its session pushed before it
``FIND_ACROSS_PAGES``      after a run or skip, the next held frame is looked
                           for only in the page of the new start
``ENTRY_SLOTS``            a release entry names page positions, and the output
                           unit reads their slot numbers when it takes them
``ADD_NEEDS_DELETE``       an add is taken while the agreement exists
``OTHERS``                 no other sessions
``DRAIN_CHECK``            no drain property (true adds it)
=========================  =====================================================

1.6 What it leaves out
----------------------

- A second session with a window of its own. With two such sessions in place
  of the environment, the run had explored 2.0 million states with no error
  after 675 s, with about 620,000 more in the checker's queues, when it was
  stopped. The environment of 1.1 stands for the other sessions.
- Old frames and BlockAckReqs at or before the start. They change no state, so
  they are not generated.
- Frames without an agreement, fragments and the duplicate cache. Frames
  dropped as old, duplicate or no space leave through the direct FIFO with
  their status in the RTL, but the model drops them at once, because they
  carry no slot and are not delivered.
- Skip counts and the sequence number each entry carries for them.
- Arrival times and timeout values. The timeout fires at any time while frames
  are held, and the arrival time is represented by the slot it was read from.
- Reservations at the input handshake. The model decides no space at the
  decision. A frame that the RTL drops for lack of a reservation moves the
  window as a BlockAckReq to the same new start does.
- Cycles, pipeline stages and forwarding, which the session pipeline model
  holds, and a delete that is not yet finished, since a delete is one step.
- Reset and the address sweeps. The start state is the state after the sweeps.
  A station delete acts on each TID as an agreement delete.
- A frame held at the top of a new window in the page of the new start. With
  pages of 2 the part of that page at the start end holds only the start
  itself, which is not held at rest, so the case is not reached. With
  ``PAGE_POS`` 4 the map has one entry of 4 positions, and that model reaches
  the case and passes (1.7).

1.7 Results
-----------

The result below was measured by ``make model`` with two checker threads
(``MODEL_THREADS=2``) on a machine shared with other jobs.

============  ======  ========  ============  ========
Model         Result  States    Rules fired   Time
============  ======  ========  ============  ========
rx_session    pass    293,724   4,952,120     61 s
============  ======  ========  ============  ========

The variants in the following table were run by hand with the same build and
two threads. A failing run stops at its first error, and the count of states
before it changes a little from run to run.

===============================  ================================  ========  ========
Constants changed                Result                            States    Time
===============================  ================================  ========  ========
``RELEASE_BEFORE_HOLD`` false    duplicate drop of a frame never   71        under 1 s
                                 held
``ORDER_BOTH_QUEUES`` false      entry overtakes an earlier entry  321       under 1 s
                                 of its session
``FIND_ACROSS_PAGES`` false      first held frame tracked fails    349       under 1 s
``ENTRY_SLOTS`` false            slot ownership fails              70        under 1 s
``ADD_NEEDS_DELETE`` false       slot ownership fails              72        under 1 s
``DRAIN_CHECK`` true             pass                              293,724   143 s
``PAGE_POS`` 4                   pass                              312,156   78 s
===============================  ================================  ========  ========

2. Session pipeline model
=========================

``model/rx_pipe.m`` is a cycle model of the session pipeline of
``aud_rx_reo`` for one session. It holds every table of the pipeline: the
session state (start, ``last_out``, map with its front bits, first held
frame), the page masks,
the banked page slots, the free pages and free slots of the store, and the
slot contents as a checker record. One rule is one clock cycle. In it the
output unit takes or stalls, the RAM reads see the tables as they stand
before the cycle's writes, the decide stage acts, the write stage writes the
step decided in the cycle before, the history shifts and the environment may
hand over one record.

The model has the pipeline's own structure. Operations wait in a 3-entry
operation buffer and are issued to stage A, where the state is read. Stage C
forwards the state from the three steps the read missed and reads the page
of the map entry of the operation's sequence number, D and E forward from
the write stage, and E forwards page data from the last three steps by map
entry. The decide stage makes the window decisions, holds, direct
deliveries, the release run of a frame at the start, moves that cross no
mapped page but the frame's own with the hold after them, finds, and skips
whose run stays in its block. Everything else runs in its step engine, one
block per step with a page read two cycles ahead: moves, runs into the next
block, the moved frame's second decision, and waits for room. An engine
start cancels the stages behind it and sends the buffer's issue point back,
so those operations are read again. Find, time and skip operations are
pushed into the buffer as follow-ups. Direct and release entries go to
queues of one entry each with their order, and the output unit takes the
older entry unless it stalls.

2.1 Size
--------

The model is built at the size below, at which holds, moves and releases
meet on one page. The map is indexed by the block of the sequence number
modulo 2, as the design indexes bits 9 to 6, so the window is as large as
the map, as a window of 1,024 is.

.. list-table:: Pipeline model size
   :header-rows: 1
   :widths: 60 40

   * - Parameter
     - Value
   * - Sessions
     - 1
   * - Sequence space
     - 16
   * - Window
     - 4
   * - Positions per page, map entries
     - 2, 2
   * - Pages, slots
     - 3, 4
   * - Operation buffer
     - 3
   * - Direct and release queue entries
     - 1 each
   * - Records sent
     - 4 at most
   * - Agreement start
     - 1 (unaligned) or 14 (aligned, one block before the wrap)

The environment sends MPDUs one before the start, at the start, inside the
window and up to two past it, BlockAckReqs two and five after the start,
timeout expiries, a delete and an add. A skip starts only when the
deliveries are within one of the start, as 2.3 explains.

2.2 Properties
--------------

The invariants below are checked in every state, on the tables as the write
stage will leave them. The cycle rule also asserts that a release clears
only held positions, that a page read which no forwarding covers is the one
mapped, that no page is freed twice, that a hold finds its position free and
that no queue or buffer overflows.

.. list-table:: Pipeline model properties
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Check
   * - Slot ownership
     - Every slot is free, held at one mapped position, or named by one
       release entry queued or being written
   * - Page ownership
     - Every page is free, being freed, or mapped at one map entry
   * - Data
     - A held position's slot holds the frame of the sequence number that
       the position stands for, and every slot named by a release entry
       holds the frame of its position (RX-01)
   * - Order
     - Each delivery lies after the one before it, its skip count is the
       distance from it, and a release entry's ``expect_sn`` is the
       sequence number after it
   * - Window
     - Held frames lie inside the window, and a mapped page holds a frame
   * - Front bits
     - The front bit of each map entry is set exactly when its page holds
       position 0, so a run goes on into the next block only when it has
       a frame to release there
   * - First held frame
     - A known or pending first frame is held and is the lowest held,
       nothing is held when none is known, and a search has a held frame
       to find, in the block it names when a find left it ahead of the
       start. A find on such a block finds a frame there
   * - Deadlock
     - Every state but the drained end has a successor other than itself

2.3 Results
-----------

The model explores its whole state space with no error. The run figures are
given below.

.. list-table:: Pipeline model run
   :header-rows: 1
   :widths: 60 40

   * - Quantity
     - Value
   * - States
     - 1,835,013
   * - Rules fired
     - 3,738,313
   * - Time with two checker threads
     - 104 s

The runs found the cases below. None is a fault of the pipeline, and each
is a test of the unit testbench.

.. list-table:: Pipeline model counterexamples
   :header-rows: 1
   :widths: 55 45

   * - Case
     - Outcome and test
   * - Two BlockAckReqs skip more than half the sequence space with no
       delivery between
     - The next delivery's skip count is the distance modulo the sequence
       space, as the specification's section 6.3 defines it
       (``test_skip_modulo`` of ``rx_reo_timeout``)
   * - A BlockAckReq skip and then a timeout skip reach half the space
     - As above (``test_skip_bar_then_timeout`` of ``rx_reo_timeout``)
   * - The drained end of the traffic has no successor but itself
     - A rule for the drained end, so that only a pipeline that stops with
       work left reads as a deadlock

The first two cases show that the order of deliveries can only be judged by
the half-space rule while the skips between two deliveries stay below half
the space, so the model starts a skip only when the deliveries are within
one of the start, and accepts a delivery up to 12 after the one before.

The model also fixed these choices of the design:

- page data is forwarded by session and map entry, because the page read at
  C is the wrong one when a step just before took or freed the entry's page;
- any release passes the first held frame, so a release sets the search
  without comparing sequence numbers, and names its own block, which a
  find reads only when it is the start's block;
- the moved frame is decided again after the moves, in its own step, so
  that its direct entry follows the release entries of the move;
- a wait keeps the decide stage and reads the frame's page again, rather
  than keeping the page data it had.

2.4 What it leaves out
----------------------

- Arrival times and the sweep. A timeout expiry is a record of the
  environment that queues a skip when the first held frame is known, and a
  time operation makes a pending frame known and skips to it when the
  environment chooses that it is overdue.
- Groups, pass records, frames outside an agreement and reservations, which
  use no session state or follow the MPDU path.
- More than one session, station deletes and window sizes below the map's
  span.
- The aligned start 0 and frames far past the window. A run with three
  start points and those frames was stopped at the five-minute limit after
  about two million states with no error.
- A drain-to-idle liveness property. Its pass proved about 400 states per
  second and was stopped, so hangs are caught as deadlocks only.
- The one-cycle decisions of a frame past the window or a BlockAckReq
  that stops short of, or at, a known first held frame (section 5.5 of the
  design document). In the model such moves take the step engine.
- The reads ahead of the engine. The model reads the next block in the
  cycle of each step, where the RTL reads along the predicted blocks and
  decides a step when its block arrives. In both, a read misses the writes of
  at most the three steps before its use, which the same forwarding covers.

3. Findings
===========

3.1 Decisions
-------------

The findings of the session model and the decisions taken for the
specification are listed in the following table. A counterexample is named by
the variant of 1.5 that produces it.

.. list-table:: Findings
   :header-rows: 1
   :widths: 32 48 20

   * - Finding
     - Decision
     - Test
   * - A frame after the window has the position of a held frame that its move
       releases. Decided before the steps, it is dropped as a duplicate
       (counterexample, ``RELEASE_BEFORE_HOLD``).
     - The release steps of a move complete before the frame is decided, and
       it is decided against the new window.
     - ``rx_top_model`` (``move_same_position``)
   * - The run of a move can reach the frame that moved the window.
     - The frame is then at the start and is delivered through the direct
       FIFO, behind the release entries of the move. It takes no slot.
     - ``rx_top_model`` (``move_joins_run``)
   * - A frame at the start pushes a direct entry and then a release entry for
       the run. The release entry can leave first (counterexample,
       ``ORDER_BOTH_QUEUES``).
     - An entry of either queue waits for every entry of its session pushed
       before it into the other queue.
     - ``rx_top_model`` (``direct_then_run``)
   * - After a run stops at a gap, the next held frame can be in a later page
       (counterexample, ``FIND_ACROSS_PAGES``).
     - Because a mapped page is never empty, the next mapped entry of the page
       map after the gap, in window order, names the page of the next held
       frame. One find-first-set on the map and one mask read find it, and its
       arrival time is read from its slot.
     - ``rx_top_model`` (``first_next_page``)
   * - A frame held by a move is compared with the first held frame before
       the move. That frame may have been released, and the new frame then
       replaces the true first. Found by an earlier version of the model.
     - The move finds the next held frame before the moving frame is held, and
       the hold compares against it.
     - ``rx_top_model`` (``move_first_stale``)
   * - A release entry that names page positions reads the slot of a frame
       held later at the same position (counterexample, ``ENTRY_SLOTS``).
     - Release entries carry slot numbers, read in the release step.
     - ``rx_top_model`` (``release_slot_reuse``)
   * - An add that clears the page map of a session with an agreement loses its
       held slots and pages (counterexample, ``ADD_NEEDS_DELETE``).
     - An add to a session that has an agreement is refused. An add while a
       delete is in progress is refused as well.
     - ``rx_top_model`` (``add_over_agreement``)
   * - A frame held at the top of the new window can lie in the page of the
       new start, below the start's position.
     - Every release step selects positions by the sequence number recovered
       from the window start, never by position.
     - ``rx_top_model`` (``move_keep_top``)
   * - A move can cross several pages, and one page can be visited by a step
       of each kind.
     - One step per page and kind. A step that selects nothing pushes no
       entry. The step that empties a mask unmaps and frees the page, so a
       page visited twice is freed once, by the second step.
     - ``rx_top_model`` (``move_pages``)
   * - The frame that moved the window can find no free slot, while the
       frames its move released still wait in the release queue.
     - The window moves and the frame leaves with status no space.
     - ``rx_top_model`` (``move_no_space``)
   * - An add can follow a delete whose release entries are still queued.
     - The add does not touch the queues. The entries of the old agreement
       leave first with their slots, and the sequence number that the skip
       count of the first new delivery starts from is the start of the add.
     - ``rx_top_model`` (``add_after_delete_queued``)
   * - Two deliveries that follow each other can lie more than half the
       sequence space apart, when BlockAckReqs move the start with nothing
       delivered between. Found by the first order check of the model.
     - The session keeps the sequence number after its last delivered or
       released frame, which the release entry carries. The skip count is
       the distance from it modulo 4,096.
     - ``rx_top_model`` (``skip_wrap``)
   * - A sequence number exactly half the space after the start.
     - It is before the start, so the frame is old and a BlockAckReq with it
       changes nothing.
     - ``rx_top_model`` (``half_space_edge``)

3.2 Directed tests
------------------

The tests in the following table carry the findings to the top level. A
window start is given as SSN, and a delivery as its sequence number with its
skip count in parentheses when that count is not zero. Frames not named in the
expected deliveries are still held.

.. list-table:: Directed tests
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Stimulus
     - Expected deliveries
   * - ``rx_top_model`` (``move_same_position``)
     - Window 1,024, SSN 1. MPDU 2, MPDU 1026, BlockAckReq 1026.
     - 2 (1) at MPDU 1026, then 1026 (1023). No duplicate.
   * - ``rx_top_model`` (``move_joins_run``)
     - Window 64, SSN 0. MPDUs 1 to 63, then MPDU 64.
     - 1 (1), 2 to 63, then 64 from the direct FIFO. Nothing held and no page
       in use.
   * - ``rx_top_model`` (``direct_then_run``)
     - Window 64, SSN 1, host port stalled. MPDU 2, MPDU 1, then the host
       resumes. Repeat with release entries of another session queued ahead.
     - 1, 2.
   * - ``rx_top_model`` (``first_next_page``)
     - Window 1,024, SSN 61. MPDU 62, MPDU 200, MPDU 61.
     - 61, 62 at once. 200 (137) within one sweep pass after 200 has waited
       its timeout.
   * - ``rx_top_model`` (``move_first_stale``)
     - Window 64, SSN 7. MPDU 8, MPDU 10, then MPDU 71 some time later.
     - 8 (1) at MPDU 71. 10 (1) at the timeout of 10, then 71 (60) at the
       timeout of 71.
   * - ``rx_top_model`` (``release_slot_reuse``)
     - Window 1,024, SSN 3, host port stalled. MPDU 4, MPDU 1028,
       BlockAckReq 1028, then the host resumes.
     - 4 (1), 1028 (1023), each once. Free slot and page counts back at their
       reset values.
   * - ``rx_top_model`` (``add_over_agreement``)
     - Window 64, add with SSN 1. MPDU 2, a second add with SSN 0 and no
       delete, BlockAckReq 3, delete.
     - The second add is refused. 2 (1). Free slot and page counts back at
       their reset values.
   * - ``rx_top_model`` (``move_keep_top``)
     - Window 1,024, SSN 10. MPDU 20, MPDU 1030, MPDU 1050, BlockAckReq 1030,
       BlockAckReq 1050.
     - 20 (10) at MPDU 1050, 1030 (1009), 1050 (19).
   * - ``rx_top_model`` (``move_pages``)
     - Window 1,024, SSN 0. MPDUs 100, 101, 300, 700, MPDU 1124, then
       BlockAckReq 2000.
     - 100 (100), 101 at MPDU 1124, then 300 (198), 700 (399), 1124 (423).
       No page in use at the end, and each page freed once.
   * - ``rx_top_model`` (``move_no_space``)
     - Build with 4 slots, window 64, SSN 0, host port stalled. MPDUs 1, 2, 3,
       5, then MPDU 70. The host resumes, then MPDU 7.
     - 1 (1), 2, 3, 5 (1), 70 with status no space, 7 (1).
   * - ``rx_top_model`` (``add_after_delete_queued``)
     - Window 64, SSN 0, host port stalled. MPDU 2, MPDU 3, delete, add with
       SSN 100, MPDU 100, then the host resumes.
     - 2 (2), 3, then 100. Free slot and page counts back at their reset
       values.
   * - ``rx_top_model`` (``skip_wrap``)
     - Window 64, SSN 0. MPDU 0, BlockAckReqs 2000, 4000 and 1904, then
       MPDU 1904.
     - 0, then 1904 (1903), which is 5,999 modulo 4,096.
   * - ``rx_top_model`` (``half_space_edge``)
     - Window 64, SSN 0. MPDU 2048, MPDU 2047, BlockAckReq 2047.
     - 2048 with status old, then 2047 (2047).
