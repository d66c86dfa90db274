=====================================
Aoudad-RX Microarchitecture
=====================================

1. Overview
===========

Aoudad-RX is divided into seven units that share one clock and one synchronous
active-low reset. Every unit is reached from ``aud_rx_top`` through the ports
listed in ``rtl/aud_rx_top.sv``, and every record that crosses a unit boundary
is a packed struct of ``aud_rx_pkg``. The block uses only the FIFO and RAM
wrappers of Aoudad-TM (``aud_fifo``, ``aud_ram_sp``, ``aud_ram_1r1w``). The
units are listed in the table below.

.. list-table:: Units
   :header-rows: 1
   :widths: 14 50 36

   * - Unit
     - Function
     - State owned
   * - aud_rx_in
     - Three receive front ends (decode, checks, agreement lookup, slot and
       page reservation), round-robin arbitration of the radios and the
       register commands, duplicate cache, routing to the session pipeline
       and the fragment unit
     - Agreement copies (one per radio, one after the arbiter), duplicate
       cache, reservation counts
   * - aud_rx_score
     - Scoreboards of the three radios, query and answer ports
     - Context tags, window starts, bitmap words and their valid flags,
       replacement order
   * - aud_rx_frag
     - Defragmentation contexts, chaining, order and duplicate checks,
       timeout, discard
     - Context tags and state
   * - aud_rx_store
     - Descriptor store, arrival times, fragment links, free-slot list, page
       masks, banked page slots, free-page list
     - Store RAMs, both free lists
   * - aud_rx_reo
     - Session pipeline: window decisions, holds, release and skip steps,
       BlockAckReq, timeout sweep, agreement and station commands
     - Session state and page maps, timeout sweep FIFO
   * - aud_rx_out
     - Direct FIFO, release queue, fragment discard queue, ordering per
       session, store reads, slot frees, delivery port
     - Queues
   * - aud_rx_csr
     - Register port, station table, time base, timeouts, commands,
       counters, interrupts
     - Registers, counter RAMs, agreement table

2. Unit interfaces
==================

Every valid/ready pair in the block follows the AXI4-Stream rule: valid does
not wait for ready, and data is held while valid is asserted and ready is
not. A pulse port has no ready and is taken in its cycle. The RAM wrappers
return read data ``RAM_LAT`` (2) cycles after the read, and a read in the
cycle of a write to the same address returns the old data.

2.1 Records and commands
------------------------

``aud_rx_in`` passes one record per cycle, in arbitration order, to either
``aud_rx_reo`` (``rec_t`` on ``reo_rec``) or ``aud_rx_frag`` (``frag_rec``).
Fragments that reserved a slot and a page go to the fragment unit. Every other
record goes to the session pipeline, including records that leave at once
(``pass`` set with status ``ST_INVALID``, ``ST_DUPLICATE`` from the duplicate
cache, or ``ST_NO_SPACE`` for a fragment without a reservation). A register
command (``is_cmd``) passes the arbiter as a fourth requester. In the cycle it
wins, it is applied to the agreement copies of ``aud_rx_in``, broadcast to the
scoreboards on ``sb_cmd``, and queued to the session pipeline. A station
delete is queued to the fragment unit as well. The session pipeline pulses
``reo_cmd_done`` when the last step of a command has been issued, and the
fragment unit pulses ``frag_cmd_done`` when every context of the station has
been discarded. The register unit waits for both on a station delete and for
the first alone on an agreement command.

2.2 Reservations
----------------

A record that may need a slot (an MPDU of a session that the radio's
agreement copy shows with an agreement, and every fragment) reserves one slot
and one page at its handshake when ``free_slots`` minus the slots reserved
exceeds the reservations of that cycle by more than one and ``free_pages``
minus the pages reserved exceeds them. The spare slot is needed because the
store offers slots on two ports, one for the session pipeline and one for the
fragment unit. The last free slot can sit in the offer of the port that the
reserving unit does not take from, and a hold that waits at the decide stage
for an offer that never comes would stop the pipeline, its timeout checks
included. The record then carries ``resv``. The unit that disposes of a record
pulses the matching ``*_resv_rel`` once for each reservation. A unit that
takes a slot or page from the store releases the reservation in the cycle of
the take or later, never earlier, so that the free count never drops below
the reserved count. The session pipeline releases it one cycle after the
take, which keeps the release off its decision path. The fragment unit releases the slot reservation of each
fragment it stores, and the page reservation of every fragment except a last
fragment that completes an MSDU. That page reservation travels with the
completed MSDU (``grp_t.resv``) and is released by the session pipeline.

2.3 Store ports
---------------

The store offers a free slot to the session pipeline and one to the fragment
unit (``*_slot_valid``, ``*_slot``), and a free page to the session pipeline.
A take consumes the offer in its cycle, and the next offer follows within two
cycles. Slot and page frees are pulses. The session pipeline's descriptor
write is always taken, and the fragment unit's write is taken only in a cycle
without one from the session pipeline (``frag_dw_ready``). Link writes come
from the fragment unit alone and set the next slot of a fragment. Page masks
and banked page slots are plain RAM ports driven by the session pipeline, so
the forwarding between its operations is its own. The output unit reads a
descriptor and its next link by slot.

2.4 Delivery entries
--------------------

The session pipeline pushes direct entries (``dir_t``) and release entries
(``rel_t``) in the order of its operations. A direct entry is either a
descriptor carried whole or a stored MSDU named by its first slot. A release
entry carries the positions of one page that one step releases, in sequence
order, with their slot numbers and the sequence number that follows the last
descriptor delivered for the session (``expect_sn``), from which the output
unit derives each skip count. The fragment unit pushes discarded chains
(``disc_t``) with their fragment count. A chain of a completed MSDU ends at the
descriptor with ``more`` clear.

2.5 Reset sweeps
----------------

``aud_rx_in`` (agreement copies, duplicate cache), ``aud_rx_reo`` (session
state) and ``aud_rx_csr`` (counters, agreement table) clear their tables
after reset and raise ``o_init_done``. The top level gives the AND of the
three to every unit as ``i_init_done``. Until then ``aud_rx_in`` holds every
``o_rx_tready`` low, ``aud_rx_score`` holds ``o_qry_ready`` low and
``aud_rx_csr`` refuses commands and counter selections.

3. Descriptor store
===================

``aud_rx_store`` holds the descriptors, arrival times and fragment links of
the 32,768 slots, the masks and slot numbers of the 4,096 reorder pages, and
the free lists of both. Every array sits behind ``aud_ram_1r1w``, so a read
returns its word two cycles after the request, a read issued in the cycle
after a write sees the new word, and a read in the cycle of a write to the
same address returns the old word. No port forwards. Nothing is cleared after
reset, because a slot or page is always written before it is read.

3.1 Arrays
----------

The arrays of the unit are listed below. In the ASAP7 build they map to 3,392
register-file macros of 128 x 64, of which the page slots take 2,048.

.. list-table:: Store arrays
   :header-rows: 1
   :widths: 18 22 30 30

   * - Array
     - Size
     - Written by
     - Read by
   * - Descriptors
     - 32,768 x 89
     - Session pipeline, or the fragment unit in a cycle without a session
       pipeline write
     - Output unit, together with the link
   * - Arrival times
     - 32,768 x 16
     - With the descriptor
     - Session pipeline
   * - Links
     - 32,768 x 15
     - Fragment unit
     - Output unit
   * - Page masks
     - 4,096 x 64
     - Session pipeline
     - Session pipeline
   * - Page slots
     - 64 banks of 4,096 x 15
     - Session pipeline, one position per write
     - Session pipeline, all 64 positions per read
   * - Recycled slots
     - 32,768 x 15
     - Slot frees
     - Free-slot list
   * - Recycled pages
     - 4,096 x 12
     - Page frees
     - Free-page list

3.2 Free lists
--------------

Each list hands out never-used entries from a fresh counter first and
recycled entries after that. A free is a pulse and is always taken. It goes
to a four-entry flop cache while the cache and the refills in flight leave
room, and otherwise to the recycled FIFO in RAM, which refills the cache.
The cache takes a free and a refill landing from the RAM in the same cycle.
A free therefore reaches the RAM only when the cache and the refills in
flight already account for four entries, and the cache is never empty while
the RAM holds an entry. This keeps the four-cycle round trip through the RAM
out of the offer latency.

Each offer port holds one prefetched entry in a register. A take consumes it
in its cycle, and the register is refilled at the clock edge that ends that
cycle when an entry is free. One register is refilled per cycle, and when
both slot ports wait, the port not filled last goes first. The offer rates are
listed below.

.. list-table:: Offer rates
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Offer
   * - One slot port, or the page port, taking in every cycle
     - Offered again in the next cycle, one take per cycle
   * - Both slot ports taking in every cycle
     - One take per cycle in total, each port offered again within two
       cycles
   * - Entry freed in cycle t while no other entry is free
     - Offered from cycle t + 2

``o_free_slots`` and ``o_free_pages`` start at 32,768 and 4,096. Each take
decrements and each free increments the count at the clock edge that ends its
cycle, and an entry held in an offer register counts as free.

3.3 Checks
----------

Assertions check that no port takes without an offer, that the two slot
offers differ and are not in use, that no entry is freed while free (by a
simulation-only ownership map), that each count equals the fresh, cached,
recycled, in-flight and offered entries, that a free never finds the
recycled FIFO full, that the cache is not empty while the recycled FIFO holds
an entry, and that a port is refilled within two cycles while a free entry
that is not offered waits anywhere in the list.

4. Input
========

``aud_rx_in`` has one front end per radio, the reservation counts, a
round-robin arbiter over the three radios and the register command, and a
stage after the arbiter with the duplicate cache and the two output queues.
Each front end keeps its own copy of the agreements, a single-port RAM of
1,024 words of 24 bits that holds a valid bit and a window code for each TID
of a station. The duplicate cache is a 1R1W RAM of 1,024 words of 153 bits,
one per station, with nine entries of a valid bit, a sequence number and a
fragment number (TIDX 0 to 7 for QoS data, 8 for the non-QoS class).

4.1 Front ends
--------------

A record is checked in its handshake cycle (interface specification, section
5.1) against the ``i_sta_en`` and ``i_num_sta`` of that cycle, and the same
cycle reads the station's word of the agreement copy. Two cycles later the
agreement, the reservation and the scoreboard update are decided, the record
enters a four-entry queue towards the arbiter and the update enters a
four-entry queue towards ``aud_rx_score``. A session has an agreement for a
BlockAckReq, or for an MPDU with ``QOS`` set, whose TID entry is valid.
``o_rx_tready[r]`` is high when all of the following hold:

- every unit has finished its reset sweep (``i_init_done``);
- no command waits (``i_cmd_valid`` low);
- fewer than four records of the radio are between the handshake and the
  arbiter;
- ``i_sb_upd_ready[r]`` is high and at most one update of the radio waits;
- the reservations held plus the records not yet decided are at most 45.

The update queue rule keeps every update of a record on ``o_sb_upd`` three
cycles after its handshake, or behind at most two others, and never more than
three updates of a radio in flight. The scoreboard orders queries on this
bound (7.2). The timing of a record is listed in the table below.

.. list-table:: Record timing
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycles after the handshake
   * - Agreement, reservation and update decided
     - 2
   * - Update offered on ``o_sb_upd``
     - 3, later only behind updates that wait
   * - ``o_rcv_valid[r]`` of a valid MPDU
     - 1
   * - Earliest arbitration
     - 3
   * - ``o_bar_ignored``, ``o_rec_invalid``
     - 1 after arbitration
   * - ``o_reo_valid`` or ``o_frag_valid``
     - 3 after arbitration, so 6 at the earliest

One radio alone hands over one record per cycle. With all three radios
active each front end absorbs up to four records, and the arbiter passes one
per cycle.

4.2 Reservations
----------------

Two counts hold the slots and the pages reserved and not yet released. A
record that needs a reservation (section 2.2) asks for it two cycles after its
handshake, and the requests of one cycle are granted in radio order while
``i_free_slots`` and ``i_free_pages``, less the counts, cover the requests
granted before, with one slot to spare (section 2.2). Each ``*_resv_rel`` pulse takes one from its count, and all
four may arrive in one cycle. Because a record is taken only while the larger
count plus the records not yet decided is at most 45, the records being
processed never hold more than 48 reservations, and a request is refused only
when fewer than 49 slots or 48 pages are free.

4.3 Arbiter and commands
------------------------

The arbiter grants one requester per cycle, round robin over radios 0 to 2
and the command. A record waits at the head of its radio's queue until each
output it may take has room for it and for the records in flight. The outputs
are listed in the table below.

.. list-table:: Outputs of each record
   :header-rows: 1
   :widths: 50 25 25

   * - Record
     - May take
     - Status
   * - Invalid MPDU
     - ``reo``
     - ``ST_INVALID``
   * - Invalid BlockAckReq
     - none, dropped
     -
   * - Duplicate found in the cache
     - ``reo``
     - ``ST_DUPLICATE``
   * - Fragment without a reservation
     - ``reo``
     - ``ST_NO_SPACE``
   * - Fragment with its reservation, session with an agreement
     - ``frag``
     -
   * - Fragment with its reservation, no agreement
     - ``frag``, or ``reo`` if a duplicate
     -
   * - Other MPDU, valid BlockAckReq, agreement command
     - ``reo``
     -
   * - Station delete
     - ``reo`` and ``frag``
     -

Each output has its own four-entry queue, so a stalled fragment unit holds
only the radios whose next record is a fragment, and a stalled session
pipeline holds every radio except at a fragment of a session with an
agreement. Records keep their radio's order in each output. The fields
``resv`` and ``agr`` of ``rec_t`` are those decided in the front end, and a
record that leaves with a status keeps ``resv`` for the session pipeline to
release.

The command wins only when the front ends hold no record and no update, so it
follows every record handed over before ``i_cmd_valid`` rose and every update
of those records. It also waits until no fragment is on its way to the
fragment unit and ``i_frag_idle`` is high, so that the MSDUs completed by
earlier fragments enter the session pipeline ahead of it. As it wins, the station's word is read from the copies and
the command enters the stage after the arbiter. One cycle later
``o_sb_cmd_valid`` pulses, and two cycles later every copy is written and
``o_cmd_ready`` completes the handshake. The first record after the command
is then handed over three cycles after the win at the earliest, and its lookup
sees the new agreement. For the same reason the agreement that a record finds
in its radio's copy is the one in force when it passes the arbiter, and no
copy after the arbiter is kept.

4.4 Order behind last fragments
-------------------------------

A complete MSDU reaches the session pipeline through the fragment unit, which
takes longer than the direct path. Every record is therefore stamped as it
enters its output queue with the number of last fragments (``MORE`` clear)
sent to the fragment queue before it, in the field ``lasts`` of ``rec_t``,
and a completed MSDU carries the stamp of its last fragment in ``grp_t``. A
record for the session pipeline is offered on ``o_reo_valid`` only when
``i_frag_last_done`` has counted at least its stamp as settled. The fragment
unit settles a last fragment when its MSDU is taken on the group port, or
when the fragment leaves on its own, and it settles them in the order in
which they arrive (8.1). A record that is offered while a group waits is
therefore older than the group, which an assertion of ``aud_rx_top`` checks,
and the session pipeline takes the older of the two by their stamps (5.1).

The counts are 6 bits wide and the gate tests the sign of their difference.
Last fragments that leave on their own keep settling while the head record
waits for the session pipeline, so fragments are held at the arbiter once 16
last fragments have been sent after the head record. This keeps every
difference below 32.

4.5 Duplicate cache
-------------------

The station's word is read as a record wins and checked two cycles later. A
valid MPDU of a session without an agreement is a duplicate when ``RETRY`` is
set and its entry holds its ``SN`` and ``FN``. Every other such MPDU writes its
``SN`` and ``FN``, and a station delete writes the word with zeros. The RAM
misses the two writes that follow a read, so these are kept and the record
takes the later one when its station matches. A fragment without a
reservation is checked like any other MPDU and writes its entry.

4.6 Reset sweep
---------------

After reset the unit writes zeros to the 1,024 words of the three copies and
of the duplicate cache, and raises ``o_init_done`` 1,024 cycles after the
first cycle with ``i_rst_n`` high.

4.7 Latency under load
----------------------

The in-order bound of section 12 of the interface specification follows
from the queue depths of this unit and of the operation buffer (5.1), and
from the pipeline slots that the specification's record rate row lets the
sweep and the applied timeouts take. Without load, an MPDU is granted by
the arbiter 3 cycles after its handshake, handed to the session pipeline 3
cycles later, issued at stage A one cycle after that and decided 4 cycles
after issue. Its descriptor leaves the delivery port 4 cycles after the
decide stage, which gives 15 cycles in all.

Each record that is issued ahead of the MPDU after its handshake delays it
by at most one cycle, because the pipeline issues one operation per cycle.
While the MPDU waits, the cycles in which nothing is issued are those in
which the records ahead of it are still on their fixed path, and these are
already covered by the 15 cycles. The records that can be issued ahead of
it are listed in the table below.

.. list-table:: Records issued ahead of an MPDU
   :header-rows: 1
   :widths: 70 30

   * - Place at the handshake
     - Records
   * - Own front end (at most four records between the handshake and the
       arbiter, the MPDU included)
     - 3
   * - The two other front ends, each passed by the round-robin arbiter at
       most once for each own record ahead and once more
     - 8
   * - Session pipeline queue, with the two stages after the arbiter
     - 4
   * - Operation buffer, not yet issued (a record is granted while fewer
       than seven entries are taken, and four are issued and not decided
       while one operation is issued in every cycle)
     - 2
   * - Total
     - 17

This gives 15 + 17 = 32 cycles, to which the at-once descriptors ahead at
the delivery port add their own cycles. Records ahead that leave at once
are counted both as pipeline slots and at the port.

Every pipeline slot taken by another operation while the MPDU waits adds
one more cycle. A follow-up of the write stage takes the next free buffer
entry, so it can be issued ahead of the MPDU even when it is pushed in the
cycle in which the MPDU is granted. An applied timeout takes three slots,
its skip or the time operation that skips, then a find and a time
operation. A skip decided shortly before the handshake can still issue its
two follow-ups after it. Each follow-up is pushed one cycle after its
operation is decided, waits for at most seven entries ahead of it and is
decided four cycles after issue, so both are issued within 24 cycles of
the skip. With B the bound so counted, the wait W then satisfies
W <= B + S, where S is the number of sweep checks issued during the wait.
A due check is granted at most once in ``CHECK_GAP`` = 4 cycles, and a
check that is not due is granted only in a cycle in which no record or
group waits, so it is issued before the MPDU could be. S is therefore at
most W/4 rounded up. The largest W for which W minus W/4 rounded up stays
within B is 4B/3 rounded down, plus one. With B = 32 this is 43 cycles.

Window moves in the step engine, the issue pauses for its page reads and
the copies of parked operations are not part of this count, and section
5.10 gives their cost. Nor are the eight operations of a station delete
that passed the arbiter just before the handshake, or the extra passes of
the other radios while a fragment ahead in the own front end waits for
room in the fragment queue.

5. Session pipeline
===================

``aud_rx_reo`` decides every record, completed group and command against
the state of its session. All decisions go through one read-modify-write
pipeline over the session state RAM, which takes one operation per cycle and
forwards the state between back-to-back operations of a session. An
operation whose work spans several page blocks (a window move, a run that
leaves its block, a BlockAckReq, a timeout skip, a delete or the search for
the next held frame) is handed to a step engine at the decide stage, and its
session is locked until the engine is done. The engine steps in the cycles
that no other operation needs, and the operations of other sessions that
finish in one cycle are decided between its steps. An operation that needs
the engine while it is taken is parked in a queue of its own, together with
the later operations of its session, and the pipeline goes on with the
operations behind it. A frame at its window start is decided at once even
then, and only the rest of its run waits for the engine.

5.1 Operations
--------------

Every operation is placed in an 8-entry operation buffer before it is
issued. The buffer keeps an operation from its issue until it is decided,
handed to the engine or parked, so that a cancelled operation can be issued
again. The operations are listed below.

.. list-table:: Operations
   :header-rows: 1
   :widths: 16 34 50

   * - Operation
     - Source
     - Effect
   * - MPDU
     - ``i_rec``, neither BlockAckReq nor command
     - Window decision of section 6.1 of the specification, or a direct
       entry for a pass record, a non-QoS frame or a session without
       agreement
   * - Group
     - ``i_grp``
     - As an MPDU, with the group's first slot in place of a new slot
   * - BlockAckReq
     - ``i_rec`` with ``is_bar``
     - Move to the starting sequence number when it is after the start
   * - Add
     - ``CMD_AGR_ADD``
     - Session written fresh
   * - Delete
     - ``CMD_AGR_DEL``, or one of the eight of ``CMD_STA_DEL``
     - Move to ``s + W`` with status delivered or flushed, then the
       agreement ends
   * - Check
     - Timeout sweep
     - Queue a skip when the first held frame has waited the timeout
   * - Skip
     - Follow-up of a check or a time operation, or the rest of the run of
       a frame at its window start (5.5)
     - Release of the run from the first held frame, or from the start for
       the rest of a run
   * - Find
     - Follow-up of a release or a find
     - First held frame on the page of the block named in the state, or the
       next block to search
   * - Time
     - Follow-up of a find
     - Arrival time of the frame found, read from the store by slot, and its
       skip when it has waited the timeout already

The arbiter grants one source per cycle while the buffer has two free
entries, so that the follow-up of the operation leaving the decide stage
always finds room. The operations in the engine and queued for it count as
entries, because their follow-ups come when they are done. A due sweep check
goes first, then a copy of a parked operation (5.6), then a record or a
group by their order stamps (section 4.4). A record or a group is granted
only while the buffer entries and the parked operations together are fewer
than the 64 entries of the park queue, because every one of them may park. A
station delete stays at the head of
``i_rec`` for eight cycles and puts one delete per TID into the buffer, with
no group between them.

A record and a group are ordered by the stamp ``lasts`` that each carries
(section 4.4). The group is granted when its stamp is below the record's, and
the record otherwise, which gives a tie to the record. The input unit keeps
the two stamps within 32 of each other, and the sign of their 6-bit
difference decides. Each stream waits only for the entries of the other that
were handed over before it.

5.2 Stages
----------

Each stage takes one cycle. The RAM reads are issued at A and C and return
two cycles later. The stages are listed below, with the cycle counted from
the input handshake.

.. list-table:: Stages
   :header-rows: 1
   :widths: 10 10 80

   * - Stage
     - Cycle
     - Work
   * - A
     - 1
     - Issue from the buffer, session state read, time read of a time
       operation
   * - B
     - 2
     - Wait for the RAM
   * - C
     - 3
     - State forwarded from the three steps that the read missed, page
       mask and page slot read of the map entry of the block of the
       operation's sequence number
   * - D
     - 4
     - State forwarded from the step at the write stage
   * - E
     - 5
     - State forwarded again, page data forwarded, decision, slot and page
       takes, reservation releases, step engine
   * - F
     - 6
     - State, mask and page slot writes, descriptor write, page free,
       pushes to the delivery queues, the sweep FIFO and the buffer

A direct entry is offered on ``o_dir`` 7 cycles after the input handshake
when nothing waits ahead of it.

5.3 Session state
-----------------

The state of the 8,192 sessions is kept in one ``aud_ram_1r1w`` of 282 bits
per session. Its fields are listed below.

.. list-table:: Session state
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Content
   * - ``agr``
     - 1
     - Agreement
   * - ``win``
     - 2
     - Window size code
   * - ``start``
     - 12
     - Window start ``s``
   * - ``last_out``
     - 12
     - Sequence number after the last MSDU delivered or flushed under the
       agreement
   * - ``first``
     - 2
     - First held frame: none, search, time pending or known
   * - ``first_sn``
     - 12
     - Sequence number of the first held frame
   * - ``first_time``
     - 16
     - Its arrival time
   * - ``sweep``
     - 1
     - Session in the sweep FIFO
   * - ``mapped``
     - 16
     - Map entries in use
   * - ``front``
     - 16
     - Map entries whose page holds position 0 of its block
   * - ``page``
     - 16 x 12
     - Page of each map entry

A session holds frames exactly when one of its map entries is in use,
because a page is freed in the step that empties it. No held count is kept.
The ``front`` bit of an entry is written with every mask write and unmap of
that entry, so a run can tell from the state whether it goes on into the
next block. After reset an address sweep writes every session to zero in
8,192 cycles and then raises ``o_init_done``. An add writes its session
whole, apart from the sweep flag, which stays with the FIFO entry.

5.4 Forwarding
--------------

A state read issued at A misses the writes of the steps decided in the five
cycles before the operation reaches E. Stage C takes the youngest of the
three steps decided before it by session number, and D and E each take the
step at the write stage. Page data read at C misses the writes of the three
steps decided before E. Those three steps are kept with their page writes
and forwarded at E by session and map entry. The map entry is the key, not
the page number, because the page read at C can be the wrong one when a
step just before took or freed the entry's page. A page slot write is
forwarded at its position only. The step engine's own reads are forwarded by
the same rule.

5.5 Window decisions
--------------------

A frame under an agreement is decided by ``d = (n - s) mod 4096`` as the
specification's section 6.1 states. A frame at ``s`` leaves as a direct
entry with ``skip = n - last_out``, and the run behind it is released in the
same cycle when it starts in the frame's own block. The run goes on into the
next block only when that block's ``front`` bit is set, and otherwise the
frame is done in its first cycle. A frame inside the window is held when its
reservation is present and its position is free. The hold takes the offered
slot, and the offered page when the map entry is not in use. The record's
reservations are released at the write stage, one cycle after the take, so
the slot and page count as taken and reserved for that cycle, which can only
delay another reservation. Releasing them in the cycle of the take put the
whole decision on the path to the input unit's counters, which missed the
clock in synthesis. The descriptor is written with the current ``TIME`` (a
group's descriptor is written again with it, so its time is that of the
hold), the page slot is written and the mask bit set. A hold before the
first held frame, or the first hold of a session, becomes the first held
frame (5.7). A frame after the window starts a move to ``n - W + 1``. Once
the move and its run are done the frame is decided again. It then lands
inside the window, or is delivered when the run reached it.

A move whose blocks from ``s`` to ``n - W + 1`` span fewer than 16 blocks,
and whose only mapped entry among them is the frame's own, is decided in the
frame's first cycle on the page read at C. The step on that page releases
what the move passes, the start moves to ``n - W + 1``, and the frame is
held on the same page, which stays mapped even when the release empties it.
A window move by one position therefore takes one pipeline slot like a
hold. The move goes to the engine instead when a held frame lies at the new
start or at the frame's own position, when the hold finds no slot or page on
offer, or when the frame has no reservation and the move crosses its page,
because its direct entry could then pass a release. These conditions are
taken from the page as read, so that the choice does not wait for the step.

A move whose new start lies before the first held frame releases nothing,
and it is decided in the same way whatever mapped pages it crosses, provided
that the first held frame is known (5.7) and the frame's block lies fewer
than 16 blocks after the start block. A session whose start walks through
lost positions, one frame at a time, therefore never takes the engine. Its
frames would otherwise park one behind the other, and the parked operations
of other sessions would wait behind the whole chain.

A BlockAckReq whose target lies at or before the first held frame, with
that frame known, releases nothing before the target, so it is decided in
its first cycle in the same way. The start moves to the target, and when
the first held frame is at the target its run is released on the target's
page read at C, as a skip does. Only a run that goes on into the next block
takes the engine. Without this, a BlockAckReq that crosses mapped pages
without releasing would take the engine, and the in-order frames of its own
session would park behind it and wait for the engine work of other
sessions.

When the run of a frame at ``s`` goes on into the next block and the engine
cannot be started for it, because the engine is taken or other operations
are parked, the frame is still decided in its first cycle. Its direct entry
and the release in its own block are pushed, and the start moves to the next
block. Only the rest of the run waits, as a skip with the ``run`` flag set
and the new start as its sequence number. It is queued for the engine where
the frame itself could have been queued, and parked otherwise. The rest
releases the run from the start when the start is still its sequence number,
and does nothing otherwise. Its session stays locked or parked until it is
done, so the session's later operations come after the run. A copy is split
in this way only when its rest can be queued, because a parked rest would go
behind the session's later entries. When the rest is parked, the find that
the frame's own release needs is pushed with the frame, because the rest may
find its run released already. A queued rest always releases and pushes the
find itself. While the rest waits, the start position is held, because an
add, the only operation that could leave the start there with nothing held,
waits behind the rest like every command. A find takes it as the first held
frame, and a skip or time operation that releases the run from it leaves the
rest nothing to do.

A hold waits when the store has no slot or page on offer, and an operation
that can push a delivery entry waits while a delivery queue has no room. A
waiting operation is handed to the engine when the engine is free, which
reads the frame's page again and retries the decision when it arrives. While
the engine works on another session, the waiting operation is cancelled with
the operations behind it and issued again at once.
Find, time and add operations never wait, because a time operation's
arrival time is read only once and the others push no delivery entry. A
time operation whose skip finds no room leaves the skip to a follow-up
(5.7). Checks and skips wait for room like the operations that push
delivery entries.

5.6 Block steps
---------------

A step releases from one 64-aligned block of sequence numbers. Its page is
the one mapped at the block's map entry. Toward a target ``t``, a step on
block ``b`` releases the held positions from the start (or from the block's
first position when the start lies before the block) up to ``t``, or to the
block's end when ``t`` lies in a later block. When ``t`` lies in ``b`` the run
of held positions from ``t`` is released as well. A step releases nothing
else. Positions of the same page that belong to the top of the window
(``b + 16``) are therefore kept, which is the fix of RX-05.

Each step that releases pushes one release entry with the mask of the
positions released, all 64 page slots as read and forwarded, and
``expect_sn`` equal to ``last_out`` before the step. It then sets
``last_out`` to the sequence number after the last position released. The
step that empties a page frees and unmaps it (RX-01).

After a step the engine goes on with the next block. A run that fills its
block continues into the next block when that block's ``front`` bit is set.
A move goes on with the next mapped block no later than the target's block,
found by a find-first-set over the 16 map entries, and when there is none
the start moves to the target. A move therefore visits at most 17 blocks.

The engine reads its pages ahead of its steps. Each cycle it reads the block
that its next step needs, or, when that read is already under way, the block
after the last one read in the order above (the next mapped block toward the
target, then the mapped blocks that a run would fill into). A step whose block arrives as predicted takes one cycle. A
step that needs another block, such as the moved frame's own block, reads it
and waits three cycles. A read of a page that a step changed after the read
was issued is corrected by the forwarding of 5.4.

The engine shares the page read port and the decide stage with the
operations of the pipeline. It reads only in a cycle with no operation at C,
so its step and an operation never reach the decide stage together. After
``ENG_WAIT`` (4) cycles in which an operation at C refused its read, issue
pauses for one cycle. While every cycle brings an operation, the engine
therefore reads one block in every 6 cycles and issue loses one cycle in 6.
An idle pipeline leaves every cycle to the engine.

The engine holds one operation and queues one more, each with a copy of its
session state. Their sessions are locked. An operation that needs the engine
when it holds one and has one queued, or when other operations are parked
already, is parked in the park queue (``aud_rx_reo_park``), a FIFO of 64
operations in an ``aud_ram_1r1w`` with a session tag per entry. A session with an entry in the queue is parked, and
its later frames, BlockAckReqs and commands park behind that entry, so that
a session's operations are decided in order. An operation of the decide
stage is handled as listed below, in order of precedence.

.. list-table:: Operations at the decide stage
   :header-rows: 1
   :widths: 45 55

   * - Operation
     - Outcome
   * - Frame, BlockAckReq or command of a locked or parked session, or a
       command while the engine works or anything is parked, other than a
       copy
     - Parked
   * - Copy of a locked session
     - Refused
   * - Check of a locked session
     - Its skip queued when its first held frame looks overdue, and
       otherwise its session pushed back to the sweep FIFO, with no state
       written
   * - Find, time operation or skip of a locked session
     - Put back at the tail of the buffer
   * - Any other operation decided in one cycle
     - Decided at once
   * - Copy or operation with nothing parked that needs the engine, engine
       free
     - Starts the engine
   * - Frame at its window start whose run goes on into the next block,
       other than a copy while an operation is queued
     - Decided at once, the rest of its run queued for the engine where
       the frame could be queued and parked otherwise (5.5)
   * - Copy or operation with nothing parked that needs the engine, nothing
       queued for it
     - Queued with its state, session locked
   * - Any other copy that needs the engine
     - Refused
   * - Operation that waits for room, engine free, session not parked
     - Starts the engine, which retries it
   * - Any other operation that waits for room, not a copy
     - Cancelled with the operations behind it and issued again (a check
       goes back to the sweep, a skip to the tail of the buffer)
   * - Any other operation that needs the engine
     - Parked

Parked operations leave the buffer and are issued again as copies, oldest
first. The parked entries are read ahead into a 3-entry queue, and a copy is
granted by the arbiter while nothing is queued for the engine and the
oldest copy is not of the engine's session. Each entry carries a mark set
at parking when the operation would need the engine with room in the
delivery queues and a slot and page on offer. A frame decided at parking is
marked when its decision needed the engine. A frame that waited for room
or for a slot or page is not decided, so it is marked only when the
one-cycle rules of 5.5, taken on the page read for it, would hand it to the
engine (a frame at the window start with a run behind it, or a move that
its first cycle cannot decide). BlockAckReqs, commands and skips are always
marked. A marked copy is issued once the copies before it are decided, and
nothing follows it until it is decided itself, because it most likely
takes the engine. Other copies follow each other in every cycle, so the
operations parked during delivery backpressure are issued again at one per
cycle once the queues have room. A copy reads its
state again at A and is decided like a new operation, ignoring the session
marker. It is placed when it is decided, starts the engine or is queued,
and only then does its entry leave the queue. A copy that finds the engine
taken is refused: its entry stays at the head, the reads ahead start again
from it, and the copies issued after it are dropped when they reach the
decide stage. Copies reach the decide stage in the order they were issued,
so an entry is never placed before an older one. A parked entry keeps the
``TIME`` at which it parked, and a frame held from a copy takes that time as
its own, so that its reorder timeout still counts from close to its
handshake.

The session marker is looked up at D for the operation that reaches the
decide stage in the next cycle, against the tags and the operation parked in
the current cycle, so the decision reads one register. A parked operation is
written into the queue one cycle after the decision. Checks, finds and time
operations never park, and a skip parks only to wait for the engine. They
decide only on the state they read and are ignored once the frame or block
that they name has changed, so they may change places with the frames of a
parked session. A skip put back keeps its session's place in the sweep. A
check is not put back, because the sweep would then fill the buffer with
checks of locked sessions. Commands park while the engine works or anything
is parked, so that a command ends after the deletes before it.

When the engine is done, the queued operation starts like a wait. Its page
is read, and its first decision is taken when the page arrives, on the state
kept at queuing. No other operation can change that state, because the
session is locked. Page reads of the engine that are still in flight when an
operation ends are dropped, because they carry the blocks and pages of the
ended operation's session, and the next operation reads its own blocks.

The step figures are listed below.

.. list-table:: Step figures
   :header-rows: 1
   :widths: 60 40

   * - Quantity
     - Figure
   * - Cycles per block step when the block was read ahead
     - 1
   * - Cycles per block step after a restart of the reads
     - 3
   * - Cycles per block step while every cycle brings an operation
     - 6
   * - Blocks visited by one move
     - 17 at most
   * - Cycles from the engine's last step to the next operation's decision
     - 5
   * - Release entries per step
     - 1 at most

5.7 First held frame and timeout
--------------------------------

Any release passes the first held frame, because that frame is the lowest
held. The step that releases sets the state to search with its own block and
position 1, or to none when no page stays mapped, and the operation queues a
find when it ends. A find reads at C the page of the map entry of the block
that the state names and ends in one cycle (``aud_rx_reo_first``). The
start's entry holds the start's block from the start on and, in a window of
1,024, the top of the window below the start. When the find reads that entry,
its lowest position from the start is the first held frame. Otherwise the
nearest other mapped block from the start's block on is searched next, named
with position 0, and after it the top of the window. A block found ahead of
the start in this way holds the first held frame, so a find on it takes the
lowest position of its page. A find on any other entry searches the map
from the start's block again. A frame found is recorded as time pending with
a time operation queued, which reads its arrival time from the store by its
slot and makes it known. A hold before a block found ahead of the start
becomes the first held frame at once, and a hold during any other search is
left to the find. A find or time operation is ignored when the state no
longer names its block or frame.

A session is pushed into the sweep FIFO (``aud_ram_1r1w``, 8,192 entries)
by its first hold, and the sweep flag keeps it there once. The sweep offers
one session every 3 cycles. A check for a TID with a timeout is granted at
least every 4 cycles and ahead of records when due, and a check for a TID
without one is granted only in a cycle that no record or group wants, and
otherwise goes back to the tail. A check whose first held frame is known and
has waited ``REO_TIMEOUT`` queues a skip to that frame, and otherwise pushes
its session back while it holds frames and clears the flag when it holds
none. The skip takes over the session's place in the sweep (``last`` set)
and pushes it back or clears the flag when it ends. It reads the page of its
frame at C and, when the state still names that frame as known and overdue,
moves the start to it and releases the run in one cycle. Only a run that
fills its block and goes on into a next block whose ``front`` bit is set
continues in the engine.

A time operation whose frame has waited ``REO_TIMEOUT`` already when its
time arrives releases the run from it in the same cycle, on the page read
for it, so the gaps of a session that are all overdue are skipped one after
another without waiting for the sweep. When that run would go on into the
next block, or a delivery queue has no room, it queues a skip instead.

5.8 Commands
------------

An add writes the session with the agreement, window, start and
``last_out`` of the command, no map entry and no first held frame. A delete
moves to ``s + W``, which releases every held frame in order with status
delivered, or flushed for a station delete, frees every page and ends the
agreement. A delete of a session without an agreement changes nothing.
``o_cmd_done`` is pulsed once after the last operation of the command, when
every release entry queued up to then has been taken by the output unit, or
at once when none is queued.

5.9 Delivery queues
-------------------

Direct entries go to a 4-entry queue and release entries to a 3-entry queue.
Each entry keeps a mask of the entries of its own session that were in the
other queue when it was pushed (a direct entry pushed with a release of its
session is the older), and a bit clears when its entry is taken. A head is
offered only when its mask is clear, so the output unit receives each
session's entries in decision order, while entries of other sessions pass a
waiting release for as long as it waits. Age tags of a fixed width would
wrap under such passing. The decide stage acts only when both queues
have room for the entries of this cycle and of the write stage. Three release
entries let the engine push one release in every cycle while the output unit
takes one in every cycle.

5.10 Performance
----------------

The figures below were measured by the unit tests with the output unit
ready in every cycle.

.. list-table:: Measured figures
   :header-rows: 1
   :widths: 60 20 20

   * - Quantity
     - Figure
     - Test
   * - Input handshake to ``o_dir_valid``
     - 7 cycles
     - ``rx_reo_window``
   * - Holds, frames at the start, duplicates and old frames
     - 1,199 records in 1,199 cycles
     - ``rx_reo_window``
   * - Reset sweep at 128 sessions
     - 128 cycles
     - ``rx_reo_commands``
   * - Frame at its window start while another session's frame moves a
       window of 1,024 across 17 blocks, handshake to ``o_dir_valid``
     - 9 cycles
     - ``rx_reo_window``
   * - Frames after the window that move it by one position, each held on
       its own page
     - 480 records in 480 cycles
     - ``rx_reo_rates``
   * - Frame at its window start behind four such moves of a window of 1,024,
       handshake to ``o_dir_valid``
     - 7 cycles
     - ``rx_reo_rates``
   * - Records while 32 sessions hold frames with a timeout set
     - 0.75 per cycle
     - ``rx_reo_rates``
   * - Pipeline slots per applied timeout beside the checks, two gaps per
       session
     - 1.5
     - ``rx_reo_rates``
   * - Frames at their window start behind BlockAckReqs of 12 other
       sessions that each move a window of 1,024 across 6 pages, handshake
       to ``o_dir_valid``
     - 9 cycles
     - ``rx_reo_rates``
   * - Record input cycles lost per window move in the engine that releases
       1, 10 or 30 frames and is followed by as many frames of its session,
       with a record offered in every cycle
     - 3.6, 12.6, 32.6
     - ``rx_reo_rates``
   * - Frames that move their window by one position past lost positions,
       with a frame held further on the start's page, 8 sessions
     - 320 frames in 320 cycles
     - ``rx_reo_rates``
   * - Frames at their window start whose next position lies on another
       mapped page, with a later frame or a run held there, while
       BlockAckReqs of other sessions hold the engine with or without
       operations queued and parked, input handshake to ``o_dir_valid``
     - 7 cycles
     - ``rx_reo_rates``

In the full-size synthesis of the receive engine at the slow corner, the
unit's latest path runs from the state at the write stage through the
forwarding and the decision to the follow-up register, and meets the
2,083 ps clock by an estimated 48.7 ps. This estimate moved by tens of
picoseconds between runs on nearby RTL.

A check of a TID with a timeout takes one pipeline slot, so while sessions
of such TIDs hold frames the sweep takes up to one cycle in four from the
records. An applied timeout takes one more slot, its skip or the time
operation that skips a chained gap, and a find and a time operation for the
next held frame when frames remain behind it. A move that crosses no mapped
page but the frame's own takes one slot.

While every cycle brings an operation, each page read of the engine takes
one issue cycle, because issue pauses after ``ENG_WAIT`` refused reads, and
each parked operation takes one more pipeline slot for its copy. A window
move that runs in the engine therefore takes one record cycle per page that
it reads, one for its own copy when it had to park, and one for each
operation of its session that parks behind it. A move reads at most the 16
mapped pages of its session and the frame's own page, and up to two reads
ahead are dropped when it ends, so it takes at most 20 record cycles with its
copy, plus one for each record of its session handed over while it runs. In the ``rx_reo_rates`` case
the reads came to 2.7 cycles per move and every other lost cycle was a copy.
In-order frames of other sessions wait only for these pauses and copies,
never for a move. In the receive engine's latency target, with host ready
and other sessions releasing and moving windows of 1,024, in-order MPDUs
left at most 22 cycles after their input handshake.

5.11 Checks
-----------

Assertions check that inputs and delivery entries hold under backpressure,
that a slot or page is taken only when offered, that a release clears only
held positions, that a page is freed only with an empty mask, that the start
never moves back, that a move's target is after the start, that a page read
missed by no forwarding is the one mapped, that each ``front`` bit matches
its page and is set only for an entry in use, that the moved frame lands in
the window, that the buffer, queues and sweep FIFO never overflow, that a
flush or retire names an issued operation, and that the two delivery queue
heads never wait for each other. Beside the engine they check that no
operation of a locked session is decided, that an engine step and an
operation never meet at the decide stage, that an operation decided beside
the engine ends in its cycle and is not a command, that each operation at
the decide stage has exactly one outcome, that the queued operation belongs
to another session, that a frame split from its run is decided in its cycle
with the rest queued or parked, that the rest of a run finds its start held,
and that the engine never reads beside an operation at C. For the park queue
they check that only frames, BlockAckReqs, commands and skips park, that the
engine is taken past parked operations only by a copy or a wait of an
unparked session, that the queue never overflows, that a copy is placed only
as the oldest entry, and that a dropped copy is never refused. For the first
held frame they check that a frame moved in its first cycle lands in the
window, that a skip releases its frame, that a find finds a held position on
its block, and that a release leaves a first held frame exactly when a page
stays mapped.

6. Delivery
===========

``aud_rx_out`` turns direct entries, release entries and discarded fragment
chains into one beat per descriptor on the delivery port, reads stored
descriptors from the store and frees their slots. Its queues are listed
below. Each input is ready while its queue is not full, and a reset empties
every queue.

.. list-table:: Delivery queues
   :header-rows: 1
   :widths: 20 10 70

   * - Queue
     - Depth
     - Content
   * - Direct FIFO
     - 8
     - Direct entries with the count of release entries pushed before them
   * - Park queue
     - 4
     - Direct entries held back by a release of their own session
   * - Release queue
     - 4
     - Release entries with their tickets, every entry visible
   * - Discard FIFO
     - 4
     - Discarded chains
   * - Beat buffer
     - 5
     - Beats ahead of the delivery port, two pushes per cycle

6.1 Order
---------

Each release entry takes a ticket at its push, and each direct entry records
the number of release entries pushed before it. A direct entry pushed in the
same cycle as a release entry counts as the older of the two. The order rules
are these:

- A direct entry leaves only when no older release entry with the same
  ``sess`` is queued or being read. The ``agr`` flag is not compared, so that
  frames after an agreement delete stay behind the release that flushed it.
- A release entry starts only when every older direct entry has left, so a
  direct entry that waits never lets a later release of its session pass.
  Every wait is for an older entry, so the rules cannot deadlock.
- Release entries, discard chains and the direct entries of one session each
  leave in push order, and the beats of one MSDU are never interleaved with
  other beats.

A direct entry at the head of the direct FIFO that must wait moves to the park
queue, and so does every later direct entry of a parked session, so that
direct entries of other sessions pass it. The park queue is served first.
While it is full, a waiting head stays in the direct FIFO.

6.2 Store reads
---------------

A direct entry with ``stored`` clear bypasses the store and enters the beat
buffer in the cycle after its handshake. It waits while an MSDU is open at the
buffer input and while a stored direct entry is being read.

One store read is issued per cycle. A fragment chain in progress has the read
port. Otherwise reads cancelled behind a chain go first, then stored direct
entries, release positions and discard chains take turns, one MSDU per turn.
The release queue head offers one position per cycle, lowest mask bit first.
Reads keep at most four beats buffered or in flight and yield to a bypassing
direct entry, but a read that has lost three cycles in a row goes first.

Each descriptor returns with its link two cycles after the read. When the
MSDU continues (``more`` set on a direct or release MSDU, or fewer than
``count`` descriptors read on a discard chain), the reads issued in the two
cycles behind it are cancelled and kept for replay, and the next fragment is
read at the returned link. A chain therefore reads one descriptor every three
cycles. Each slot is freed by a pulse on ``o_slot_free`` three cycles after
its read. A cancelled read frees nothing and is issued again.

6.3 Beat fields
---------------

The fields that do not come from the descriptor are set as listed below.
Reserved bits are zero.

.. list-table:: Beat fields
   :header-rows: 1
   :widths: 20 20 20 40

   * - Source
     - ``first``
     - ``last``
     - ``skip``
   * - Direct, not stored
     - 1
     - 1
     - From the entry
   * - Direct, stored
     - First descriptor
     - Descriptor with ``more`` clear
     - From the entry on the first beat, 0 on the others
   * - Release
     - First descriptor of each position
     - Descriptor with ``more`` clear
     - (``seq`` - expected) mod 4,096 on the first beat of each MSDU, 0 on
       the others. Expected starts at ``expect_sn`` and becomes ``seq`` + 1
       after each MSDU
   * - Discard
     - First descriptor
     - Descriptor number ``count``
     - 0

The status of every beat comes from its entry.

6.4 Timing
----------

The figures below hold with the host ready in every cycle.

.. list-table:: Delivery timing
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Figure
   * - Direct entry, not stored, unit idle
     - ``o_dlv_tvalid`` 2 cycles after the handshake cycle
   * - Direct entry, not stored, while another session releases 64
       positions
     - At most 5 cycles measured
   * - Release positions without fragments
     - One beat per cycle
   * - Fragment chain
     - One beat every 3 cycles
   * - Store read to slot free
     - 3 cycles

6.5 Checks
----------

Assertions check that a beat stays unchanged under backpressure, that the
park queue, beat buffer and replay entries never overflow, that live tickets
span less than half the ticket space, that MSDUs are not interleaved, that a
chain has at most 16 descriptors, that every free names a read that has
returned, and both order rules.

7. Scoreboards
==============

``aud_rx_score`` holds one scoreboard per radio. A scoreboard has 64 contexts
in flops and their bitmaps in a 1R1W RAM of 2,048 words of 64 bits, 32 words
per context. Word ``j`` of a context holds the sequence numbers whose bits
10 to 6 equal ``j``. A window of at most 1,024 covers at most 17 words, so
while a word is in the window it belongs to one 64-aligned block. The fields
of a context are listed in the table below.

.. list-table:: Context fields
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Content
   * - ``valid``
     - 1
     - The context belongs to a session
   * - ``sta``, ``tid``
     - 10, 3
     - Session
   * - ``win``
     - 2
     - Window size code of the agreement
   * - ``ws``
     - 12
     - Window start
   * - ``last``
     - 12
     - Last position of the window, ``ws + W - 1``
   * - ``mask``
     - 32
     - One bit per bitmap word that holds valid bits
   * - ``rank``
     - 6
     - Place in the LRU order, 0 for the most recent
   * - ``late``
     - 1
     - Freed by a command while a query waits for its lookup (7.2)

7.1 Updates
-----------

An update taken on ``i_upd`` is registered and then takes three steps. The
lookup step compares the session with the 64 tags, takes a free context or
the one of rank 63 on a miss, and updates the ranks. The window step applies
the rules of the interface specification (section 8.1) to ``ws`` and
``last``. A move clears the ``mask`` bits of the blocks that enter the window,
from the block after the old last position to the block of the new one, or
all 32 when these blocks number 32. The RAM is therefore never cleared. The
bit step then sets the bit of the sequence number. A bit in a word whose
``mask`` bit is clear writes the word with that bit alone and sets the
``mask`` bit. Any other bit is a read-modify-write of the word, and the two
writes that the read misses are kept and matched by address.

A valid word holds only bits from the start of its block to the last position
of the window, so only bits before ``ws`` can be stale, and the answer shifts
them out. The ranks are a permutation of 0 to 63 over all contexts, free ones
included. A use of a context (every update, and every query that finds one)
gives it rank 0 and moves each context of lower rank down by one. A free
context is taken first, and otherwise the context of rank 63 is the least
recently used.

A command pulse (``i_cmd_valid``) frees the contexts of its session
(agreement delete) or of its station (station delete) on every radio in its
cycle. An agreement add changes nothing. Because the input unit sends the
pulse only after the updates of every older record were taken, the command
follows them.

7.2 Queries
-----------

A query is taken when the radio's scoreboard is idle and its answer queue is
empty. The steps of a query are listed in the table below, with ``B`` equal to
``SIZE / 64``.

.. list-table:: Query steps
   :header-rows: 1
   :widths: 18 34 48

   * - Step
     - Cycles
     - Update port
   * - Drain
     - 3
     - Open
   * - Flush
     - 1, or up to 6 when an update was taken in the drain
     - Closed
   * - Lookup
     - 3
     - Closed
   * - Read
     - ``B + 1``
     - Closed
   * - Beats
     - 2 more, then the answer is complete
     - Open

The drain takes exactly the updates of the records handed over up to and in
the cycle of the query, because an update of a later record reaches the port
three cycles after its handshake at the earliest, and an update of an earlier
one at most three cycles after the query. The flush waits until those
updates are in the RAM. The lookup finds the context, counts the query as a
use and takes ``ws``, ``win`` and ``mask``. Read ``s`` reads word ``s`` of the
window from the word of ``ws``, up to ``min(SIZE, W) / 64``, and bitmap beat
``s - 1`` is formed from words ``s - 1`` and ``s`` shifted right by bits 5 to 0
of ``ws``. A word with its ``mask`` bit clear reads as zero, and beats from
``W / 64`` on are zero. A query for a session without a context reads nothing
and sends the header with ``ANS_NO_CONTEXT`` and ``SSN`` 0, then ``B`` zero
beats.

The header and the beats wait in a 17-entry queue, and the header is offered
only once the whole answer is queued, so the beats follow it without a gap.
The header is valid ``11 + B`` cycles after the query's handshake, and at most
``16 + B`` cycles after it when updates were taken in the drain. The radio's
input is closed meanwhile through ``i_sb_upd_ready``, for ``5 + B`` cycles
when no update is in flight. A context that a query reads is never chosen as
a victim, because no update is taken while the query reads.

A command can reach the scoreboard during the drain or the flush of a query
that was handed over in or before the cycle of the command's write, and the
command is then ordered after the query. A context that such a command frees
keeps its tags, window and bitmap and is marked ``late``, and the lookup finds
``late`` contexts as well as valid ones. The marks are cleared in the lookup
cycle, so later queries get ``ANS_NO_CONTEXT``. No update can take a ``late``
context, because the drain ends before an update of a record younger than the
command reaches the port.

8. Defragmentation
==================

``aud_rx_frag`` collects fragments in 64 contexts (``N_FCTX``) held in flops.
A context is found by its key, the station and the TIDX (the TID of a QoS
data frame, 8 for the non-QoS class), which is compared with every tag in one
cycle. Each context holds the sequence number, the last fragment number, the
first and last slot of its chain and the ``TIME`` of fragment 0. The length of
the chain is the last fragment number plus one. The descriptor of fragment 0
is kept in a 64-entry RAM, indexed by context, for the group record.

8.1 Pipeline
------------

A record passes a two-entry input FIFO and two stages at one record per
cycle. At the head of the FIFO a fragment takes the slot offered by the store
and releases its slot reservation in the same cycle. Stage 1 writes the
descriptor into the slot with the current ``TIME`` and compares the key with
the tags. A station delete compares the station alone. Stage 2 reads the
matching context and applies the steps of the interface specification
(section 7). Its outcomes are listed in the table below.

.. list-table:: Outcomes of stage 2
   :header-rows: 1
   :widths: 34 36 30

   * - Case
     - Context
     - Output
   * - FN above 0 with an expired context, or one that is neither a retry
       duplicate nor the next fragment
     - Freed, and the fragment is handled again in the next cycle
     - Chain with ``DEFRAG_ERROR``
   * - FN 0 with a context, expired or not
     - Opened again in place with this fragment
     - Old chain with ``DEFRAG_ERROR``
   * - FN 0 without a context
     - Opened in the first free context
     - Fragment alone with ``DEFRAG_ERROR`` when none is free
   * - FN above 0 without a context
     - None
     - Fragment alone with ``DEFRAG_ERROR``
   * - Retry with the SN and last FN of the context
     - Unchanged
     - Fragment alone with ``DUPLICATE``
   * - Next fragment with ``MORE`` set
     - Linked, last FN and last slot updated
     - None
   * - Next fragment with ``MORE`` clear
     - Linked and freed
     - Group record (8.2)
   * - Station delete
     - Each context of the station freed, one per cycle
     - Chain with ``FLUSHED`` for each, then ``o_cmd_done``

A last fragment that leaves alone, as a duplicate or with ``DEFRAG_ERROR``,
waits in stage 2 while a completed MSDU has not yet been taken on the group
port. Last fragments are therefore settled in the order in which they arrive,
which the order gate of the input unit relies on (4.4). ``o_last_done`` counts
the last fragments settled in each cycle, up to two.

Stage 2 pushes at most one discard per cycle, which is why a fragment that
discards both the context and itself takes two cycles. A discard names the
first slot of its chain and the number of fragments in it, and the output unit
reads the chain along the links. The page reservation of a fragment is
released one cycle after its last step, except for a fragment that completes
an MSDU, whose reservation travels in the group record. Link writes and
``o_cmd_done`` also follow their step by one cycle. A station delete reports
done only after every MSDU completed before it has left on the group port.

The tag compare of stage 1 cannot see the update that the record leaving
stage 2 makes at the same edge. When both records have the same key, or for
a station delete the same station, stage 2 adds the context that the earlier
record left for that key (``key_ctx_r``). A record that waits in stage 2
folds that context into its own match vector.

8.2 Group records
-----------------

When the last fragment is linked, the descriptor of fragment 0 is read from
the context RAM and the completion waits in a four-entry FIFO. The first slot
is then written to the store again with the ``TIME`` of completion, because
the session pipeline reads that time as the arrival of a held MSDU. After the
write ``grp_t`` is offered with ``resv`` set and with the stamp ``lasts`` of
the last fragment. Stage 2 stalls while four completions are in flight.

Stage 1 and these second writes share the descriptor write port, and the
second writes go first. A write that is offered and not taken is held
unchanged until ``i_dw_ready`` takes it.

8.3 Timeout sweep
-----------------

A pointer visits one context per cycle beside stage 2. A context whose age
``(TIME - t0) mod 65536`` has reached a nonzero ``DEFRAG_TIMEOUT`` is
discarded with ``DEFRAG_ERROR`` in a cycle in which stage 2 pushes no discard
and does not hold that context. After three such refusals stage 2 pauses for
one cycle. A pass over the 64 contexts takes at most 256 cycles while the
discard port is served, within the 512 cycles of the specification.

9. Registers and counters
=========================

``aud_rx_csr`` holds the register file, the time base, the commands, the
agreement table and the interrupts. ``aud_rx_csr_cnt`` holds the counters.

9.1 Register access
-------------------

An access is decoded in its first cycle of the access phase and ``PREADY`` is
raised in the next, so an access has one wait state. ``PSLVERR`` and the read
data are registered at the decode. A write takes effect at the edge that
completes it, and the configuration outputs (``o_sta_en``, ``o_num_sta`` and
the timeouts) change in the cycle after the completion. ``o_pready`` is gated
with ``i_rst_n`` so that it is low in every reset cycle. The accesses with
more wait states are listed in the table below.

.. list-table:: Accesses with more wait states
   :header-rows: 1
   :widths: 22 14 64

   * - Access
     - Wait states
     - Cause
   * - Write of ``CMD``
     - Up to 3
     - Waits for the agreement flags of the ``CMD_ARG`` station, which are
       read from RAM after each ``CMD_ARG`` write
   * - Write of ``CNT_SEL``
     - 5 or more
     - Completes when the row copy has been taken (9.4)

9.2 Commands
------------

At the edge that completes an accepted write of ``CMD``, ``CMD_BUSY`` is set,
a station delete clears the station's ``STA_EN`` bit and the agreement table
is updated. ``o_cmd_valid`` rises in the next cycle with the command
registered from ``CMD_ARG`` and ``OP``, and is held until ``i_cmd_ready``. An
agreement command ends with ``i_reo_cmd_done``. A station delete ends when
``i_reo_cmd_done`` and ``i_frag_cmd_done`` have both been seen, in either
order. The end clears ``CMD_BUSY`` and sets ``IRQ_STATUS.CMD_DONE``.

The agreement table holds one flag per session, as 1,024 words of eight
flags in a single-port RAM. An agreement add sets the flag, an agreement
delete clears it, and a station delete clears the word of the station. The
word of the ``CMD_ARG`` station is kept in a register, fetched after each
``CMD_ARG`` write and updated by each command, so that an add on a session
with an agreement is refused without a RAM read in the access. A reduced
build also refuses a command whose ``CMD_ARG`` station is not below
``N_STA``.

9.3 Time base
-------------

A prescaler counts cycles and advances ``TIME`` when its count reaches
``TICK_DIV``. A write of ``TICK_DIV`` at or below the current count ends the
tick at once. ``o_now`` is ``TIME``.

9.4 Counters
------------

The counters are kept in two 1R1W RAMs with one row per station and TIDX, at
row ``9 x STA + TIDX`` (9,216 rows). One RAM holds ``RECEIVED`` (32 bits) and
the other the six delivery counters (192 bits) in the order of the ``CNT_*``
registers. Their sources are listed in the table below.

.. list-table:: Counter sources
   :header-rows: 1
   :widths: 36 64

   * - Counter
     - Event
   * - ``RECEIVED``
     - Pulse of ``i_rcv_valid[r]`` from the front end of each radio, one
       cycle after the handshake, row of ``i_rcv_sta[r]`` and
       ``i_rcv_tidx[r]``
   * - ``DELIVERED``, ``DUPLICATE``, ``OLD``, ``NO_SPACE``,
       ``DEFRAG_ERROR``
     - Delivery beat with that status, row of its station and of its TID for
       QoS data or 8 otherwise
   * - ``SKIPPED``
     - ``SKIP`` field of a ``DELIVERED`` or ``FLUSHED`` beat
   * - None
     - ``INVALID`` beats, and ``FLUSHED`` beats apart from their ``SKIP``

Each RAM is a read-modify-write pipeline. The row is read at issue, the sum
is formed two cycles later and written back, and the two writes before it are
forwarded, with their row matches registered one stage early. Events are
registered and wait in a queue per RAM, one event leaving per cycle. The
delivery beats wait in an eight-entry FIFO. The received events of the
three radios enter a 32-entry queue, up to three in a cycle in radio order.
Because the front ends hold at most 12 records and the arbiter passes one
per cycle, this queue gains at most 13 entries after a copy is issued or
after it was last empty.

A write of ``CNT_SEL`` issues a copy of the row into both pipelines in the
same cycle, and the events due in that cycle stay queued. The copy holds
every event issued before it. In the issue cycle the received queue's
entries are matched against the row, the matches are counted in the next
cycle, and the count is added to the copy of ``RECEIVED``, because those
events are written after the copy. The ``CNT_*`` registers read the copy. A
received event is thus in the copy when its record's handshake was at least
3 cycles before the issue, which is 7 cycles before the write completes. A
delivery beat enters its FIFO behind at most 7 others, and copies are issued
at least 7 cycles apart, so a beat is in the copy when it left at least 11
cycles before the issue, 15 before the write completes.

A copy is issued only while fewer than 16 received events and fewer than 8
delivery beats are queued. While the events fill every cycle, each copy
leaves one more entry queued, and a copy then waits for cycles without an
event until the queue has drained below its limit.

9.5 Reset sweep
---------------

After reset both counter RAMs are cleared one row per cycle, which takes
9,216 cycles, and the agreement table is cleared in the first 1,024 of them.
``o_init_done`` then rises.

9.6 Interrupts and occupancy
----------------------------

The bits of ``IRQ_STATUS`` and their sources are listed in the table below. A
bit is cleared by writing 1, and a source in the same cycle as the clear
wins. ``o_irq`` is registered from ``IRQ_STATUS`` and ``IRQ_ENABLE`` and
follows a write of either within two cycles.

.. list-table:: Interrupt sources
   :header-rows: 1
   :widths: 10 24 66

   * - Bit
     - Name
     - Source
   * - 0
     - ``INVALID``
     - ``i_rec_invalid``
   * - 1
     - ``CMD_DONE``
     - End of a command (9.2)
   * - 2
     - ``NO_SPACE``
     - Delivery beat with status ``NO_SPACE``
   * - 3
     - ``DEFRAG_ERROR``
     - Delivery beat with status ``DEFRAG_ERROR``

``SLOTS_USED`` and ``PAGES_USED`` are registered from the free counts of the
store, and each peak follows them one cycle later. A write of a peak register
sets it to the current value.
