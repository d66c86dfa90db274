=========================================
Aoudad-TM Transmit Traffic Manager
=========================================

Interface specification

1. Function
===========

Aoudad-TM holds the transmit descriptors of a three-radio Wi-Fi 7 access point
and decides which frames leave on which radio, in which order and in which
A-MPDU. The host writes one 128-bit descriptor per MSDU. Each descriptor joins
the queue of its station and TID (1,024 stations by 8 TIDs, 8,192 queues) in a
shared buffer of 65,536 descriptor slots. When a radio has won channel access it
requests a batch for one access category (AC) with the TXOP time it has left.
The block picks a station by weighted deficit round robin on airtime, builds the
A-MPDU from one of its queues and streams one 64-bit MPDU descriptor per MPDU.
The radio later returns the BlockAck result. Acknowledged descriptors go back to
the host, and failures are put back at the head of their queue in sequence order
for the next batch. The block never touches frame bytes.

All sizes that a deployment chooses are run-time settings: the number of
enabled stations, the BlockAck window per station-TID, the per-station A-MPDU
limits and airtime weight, the per-AC TXOP limit, quantum, lifetime, retry
limit and admission factor, and the PHY rate of every station on every radio.

The block has one clock (``i_clk``, 480 MHz target) and one synchronous
active-low reset (``i_rst_n``).

2. Ports
========

2.1 Port list
-------------

The ports of ``aud_top`` are listed below. ``[R]`` marks a port that exists
once per radio as a packed array indexed by radio (0 to 2). Stream ports follow
AXI4-Stream rules: a beat transfers on a rising edge where ``valid`` and
``ready`` are both high, and a source holds ``valid`` and its data until the
transfer.

.. list-table:: Ports of aud_top
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_ing_tvalid``, ``o_ing_tready``
     - in, out
     - 1, 1
     - Descriptor ingress handshake
   * - ``i_ing_tdata``
     - in
     - 128
     - Host descriptor (section 3.1)
   * - ``i_ing_tlast``
     - in
     - 1
     - Ignored, every beat is one descriptor
   * - ``o_egr_tvalid``, ``i_egr_tready``
     - out, in
     - 1, 1
     - Completion egress handshake
   * - ``o_egr_tdata``
     - out
     - 128
     - Completion record (section 3.2)
   * - ``o_egr_tlast``
     - out
     - 1
     - High on every beat
   * - ``i_rate_valid``, ``o_rate_ready``
     - in, out
     - 1, 1
     - Rate update handshake
   * - ``i_rate_data``
     - in
     - 28
     - Rate update (section 3.7)
   * - ``i_psel`` ... ``o_pslverr``
     - 
     - 
     - APB4 slave, 12-bit address, 32-bit data (section 10)
   * - ``i_req_valid`` [R], ``o_req_ready`` [R]
     - in, out
     - 3, 3
     - Batch request handshake
   * - ``i_req_data`` [R]
     - in
     - 3 x 20
     - Batch request (section 3.6)
   * - ``o_mpdu_tvalid`` [R], ``i_mpdu_tready`` [R]
     - out, in
     - 3, 3
     - MPDU stream handshake
   * - ``o_mpdu_tdata`` [R]
     - out
     - 3 x 64
     - Batch header or MPDU descriptor (sections 3.3, 3.4)
   * - ``o_mpdu_tlast`` [R]
     - out
     - 3
     - Last beat of a batch
   * - ``i_ba_tvalid`` [R], ``o_ba_tready`` [R]
     - in, out
     - 3, 3
     - Completion input handshake
   * - ``i_ba_tdata`` [R]
     - in
     - 3 x 64
     - Completion header or bitmap beat (section 3.5)
   * - ``i_ba_tlast`` [R]
     - in
     - 3
     - Last beat of a completion
   * - ``o_bar_valid`` [R], ``i_bar_ready`` [R]
     - out, in
     - 3, 3
     - BlockAckReq request handshake
   * - ``o_bar_data`` [R]
     - out
     - 3 x 25
     - BlockAckReq request (section 3.8)
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, active high

The APB4 port consists of ``i_psel``, ``i_penable``, ``i_pwrite``,
``i_paddr[11:0]``, ``i_pwdata[31:0]``, ``i_pstrb[3:0]``, ``i_pprot[2:0]``,
``o_pready``, ``o_prdata[31:0]`` and ``o_pslverr``.

3. Record formats
=================

Bit 0 is the least significant bit of the data bus. Reserved fields are written
as zero by the block and ignored on input.

The layouts below are those of the full-size build (``AUD_N_STA`` = 1,024,
``AUD_N_BLOCK`` = 16,384). The records are the packed structs of the package,
so a build with fewer stations narrows every ``sta`` field to
log2(``AUD_N_STA``) bits and moves every field above it down by the bits
removed. The bus bits above the record then carry no field. Section 10.2
lists the registers that change with the sizes.

3.1 Host descriptor
-------------------

The host descriptor is one ingress beat, laid out as follows.

.. list-table:: Host descriptor
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 35:0
     - ``addr``
     - Buffer address of the MPDU in host memory, returned unchanged
   * - 49:36
     - ``len``
     - MPDU length in bytes, 1 to 11,454
   * - 59:50
     - ``sta``
     - Station, below ``NUM_STA``
   * - 62:60
     - ``tid``
     - TID, 0 to 7
   * - 63
     - reserved
     -
   * - 65:64
     - ``class``
     - 0 data, 1 management, 2 EAPOL, 3 invalid
   * - 95:66
     - reserved
     -
   * - 127:96
     - ``cookie``
     - Host value, returned unchanged

3.2 Completion record
---------------------

Every descriptor that the block accepted comes back exactly once as one
completion record on the egress port, laid out as follows.

.. list-table:: Completion record
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 35:0
     - ``addr``
     - From the descriptor
   * - 49:36
     - ``len``
     - From the descriptor
   * - 59:50
     - ``sta``
     - From the descriptor
   * - 62:60
     - ``tid``
     - From the descriptor
   * - 63
     - reserved
     -
   * - 67:64
     - ``status``
     - Status code (table below)
   * - 79:68
     - ``sn``
     - Sequence number, valid when ``sn_valid`` is set
   * - 80
     - ``sn_valid``
     - The frame was given a sequence number (it was sent at least once)
   * - 84:81
     - ``retry``
     - Number of failed transmissions of the frame
   * - 95:85
     - reserved
     -
   * - 127:96
     - ``cookie``
     - From the descriptor

``sn`` is zero when ``sn_valid`` is clear. ``retry`` saturates at 15. For
``RETRY_LIMIT`` it includes the last failed transmission, and for ``OK`` it
counts the failures before the acknowledged one.

The status codes are listed below.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - Acknowledged by the client
   * - 1
     - ``DROPPED``
     - Refused by admission (section 4.3)
   * - 2
     - ``INVALID``
     - Refused by validation (section 4.1)
   * - 3
     - ``EXPIRED``
     - Lifetime exceeded before the frame was acknowledged
   * - 4
     - ``RETRY_LIMIT``
     - Sent ``RETRY_LIMIT`` times without acknowledgement
   * - 5
     - ``FLUSHED``
     - Released by a station delete

3.3 Batch header
----------------

Every batch starts with one header beat on the MPDU stream, laid out as follows.

.. list-table:: Batch header beat
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - ``sta``
     - Station of the batch, zero for ``NO_STATION`` and ``DISABLED``
   * - 12:10
     - ``tid``
     - TID of the batch
   * - 14:13
     - ``ac``
     - AC of the request
   * - 17:15
     - ``reason``
     - 0 for a batch with MPDUs, otherwise the empty-batch reason
   * - 29:18
     - ``ssn``
     - Sequence number of the first MPDU (window start of an empty batch)
   * - 41:30
     - reserved
     -
   * - 49:42
     - ``tag``
     - Batch tag, echoed by the completion
   * - 63:50
     - reserved
     -

The empty-batch reasons are listed below.

.. list-table:: Empty-batch reasons
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Cause
   * - 1
     - ``NO_STATION``
     - No station servable on the ring of the radio and AC (section 7.4)
   * - 2
     - ``TXOP_SHORT``
     - The head frame of the chosen queue alone exceeds the TXOP budget or the
       station's byte limit
   * - 3
     - reserved
     - Not produced
   * - 4
     - ``WINDOW``
     - Not produced, because the head frame of a queue always lies at its window
       start (section 6.3)
   * - 5
     - ``DISABLED``
     - ``CTRL.ENABLE`` is clear

An empty batch is the header beat alone, with ``tlast`` set. For
``NO_STATION`` and ``DISABLED`` its ``sta``, ``tid`` and ``ssn`` are zero, and for the
other reasons ``ssn`` is the window start when the queue was opened.

3.4 MPDU descriptor
-------------------

Each MPDU of a batch is one beat after the header, laid out as follows.
``tlast`` is set on the last MPDU of the batch.

.. list-table:: MPDU descriptor beat
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 35:0
     - ``addr``
     - From the host descriptor
   * - 49:36
     - ``len``
     - From the host descriptor
   * - 61:50
     - ``sn``
     - Sequence number
   * - 62
     - ``retry``
     - The frame was sent before
   * - 63
     - ``mgmt``
     - Management or EAPOL class

3.5 Completion input
--------------------

A completion is one header beat followed by 0 to 16 bitmap beats, with
``tlast`` on its last beat. The header is laid out as follows.

.. list-table:: Completion header beat
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - ``sta``
     - Station of the batch
   * - 12:10
     - ``tid``
     - TID of the batch
   * - 24:13
     - ``ssn``
     - Start sequence number of the bitmap
   * - 29:25
     - ``beats``
     - Number of bitmap beats, 0 to 16
   * - 37:30
     - ``tag``
     - Tag of the batch header
   * - 63:38
     - ``airtime``
     - Measured airtime of the batch in 1/16 us

Bit ``i`` of bitmap beat ``k`` reports the frame with sequence number
``(ssn + 64k + i) mod 4096``, set when it was acknowledged.

3.6 Batch request
-----------------

A batch request carries the TXOP time left in ``i_req_data[17:0]`` (1/16 us)
and the AC in ``i_req_data[19:18]``. The AC numbers are 0 background, 1 best
effort, 2 video and 3 voice.

3.7 Rate update
---------------

A rate update carries the rate code in ``i_rate_data[15:0]``, the station in
``[25:16]`` and the radio in ``[27:26]``. The rate is code x 0.25 Mb/s. Codes 4
(1 Mb/s) to 65,535 (about 16 Gb/s) are valid. An update with a smaller code or
radio 3 is accepted, changes nothing and sets ``IRQ_STATUS.RATE_ERR``. After reset
every station has code 24 (6 Mb/s) on every radio.

3.8 BlockAckReq request
-----------------------

A BlockAckReq request carries the new window start in ``o_bar_data[11:0]``, the
TID in ``[14:12]`` and the station in ``[24:15]``. The radio sends a BlockAckReq
frame with that start sequence number to the client, when the client is awake.

4. Admission
============

4.1 Validation
--------------

A descriptor is ``INVALID`` when its station is not below ``NUM_STA``, its station
entry is not enabled or is being deleted, its class is 3, or its length is 0 or
above 11,454. An invalid descriptor is returned at once with status ``INVALID``
and sets ``IRQ_STATUS.INVALID``.

4.2 TID to AC
-------------

TIDs map to ACs as in IEEE 802.1D: TIDs 1 and 2 to background, 0 and 3 to best
effort, 4 and 5 to video, 6 and 7 to voice.

4.3 Dynamic threshold
---------------------

Admission counts free blocks of four slots. Let ``F`` be the number of free
blocks, ``H`` the ``HEADROOM`` register, ``Q`` the occupancy of the descriptor's
station-TID (queued, outstanding and retry descriptors not yet returned), and
``a`` the AC's signed ``ALPHA`` exponent.

* A data descriptor is admitted when ``F > H`` and
  ``Q < 4 x (F - H) x 2^a`` (rounded down), and is otherwise returned with status
  ``DROPPED`` (tail drop) and counted in the station's dropped counter.
* A management or EAPOL descriptor forms the lossless class. It is admitted when
  ``F > 0``, whatever ``Q`` and ``H``, and is never dropped. The ingress holds
  a valid lossless descriptor (``o_ing_tready`` low) only while ``F`` is 0 or
  while earlier admitted descriptors wait to be written into the buffer or
  counted. A data descriptor or an invalid one is never held for a block.
* Completion records held at the egress port may hold data and invalid
  descriptors, which return with a record of their own, but never a valid
  lossless one, unless two lossless descriptors made invalid after their
  handshake by a delete or a ``NUM_STA`` write take the last release entries.
  A valid lossless descriptor then waits until the port takes a record.

Admission decides one descriptor per cycle, and the ingress takes at most one
descriptor per cycle. ``F`` is reduced by one for every
admitted descriptor that has not yet been written into the buffer, so an
admitted descriptor always finds a slot. ``F`` can therefore lag the value read
in ``FREE_BLOCKS`` by up to 12 admitted descriptors, and a testbench that predicts
drops near the threshold must allow that range. ``Q`` counts every earlier
admitted descriptor of the station-TID. A returned descriptor leaves ``Q`` at
the end of the walk that returned it, so it may still count in ``Q`` until no
completion record of its station-TID has left the egress port for 64 cycles. A queue of ``n`` descriptors holds at
most ``ceil(n / 4) + 3`` blocks, and an empty queue holds none, and the blocks of the descriptors that a walk returns
are free within 64 cycles of the walk's last completion record. Invalid descriptors
are counted in no counter. An admitted descriptor is
counted in the station's enqueued counter.

5. Queues and batches
=====================

5.1 Queue order
---------------

Each station-TID queue sends its frames in admission order. A frame is given
the queue's next sequence number (``next_sn``, then incremented modulo 4,096)
the first time it is sent, and keeps it. Failed frames return to the head of
their queue in sequence order and are sent again before any newer frame. Each
station-TID has at most one batch in flight over all radios.

5.2 Batch building
------------------

Every batch request is answered by exactly one batch on the same radio. A
radio holds one request at a time, because ``o_req_ready`` stays low from the
request to the last beat of its batch. For a request on radio ``r`` with AC
``a`` and TXOP time left ``X``, the block takes a candidate of ring ``(r, a)``
with the TID it was presented with (section 7.4) and builds the batch from
that queue as follows.

1. ``T1 = min(X, TXOP_LIMIT[a])`` and ``T2 = min(T1, max(D, 0))``, where ``D`` is
   the station's deficit on ``(r, a)`` in 1/16 us, rounded down (its 8 fraction
   bits are dropped). With the radio's
   ``OVERHEADr`` register ``O`` and the station's rate code ``c`` on radio
   ``r``, the byte budgets are ``B1 = floor(max(T1 - O, 0) x c / 512)`` and
   ``B2 = floor(max(T2 - O, 0) x c / 512)``.
2. Frames are taken in queue order: retries first, then frames never sent.
3. Each MPDU costs its length plus a 4-byte delimiter, rounded up to a multiple
   of 4 bytes. Let ``S_k`` be the sum of the costs of the first ``k`` MPDUs.
4. The batch stops before the first frame ``k`` that breaks one of these
   limits: window room (``(sn - ssn) mod 4096`` not below the window size, where
   ``ssn`` is the window start of section 6.3), ``S_k > MAX_BYTES`` of the
   station, ``k > MAX_MPDUS`` of the station, ``S_1 > B1`` for the first MPDU,
   ``S_k > B2`` for every later MPDU. It also stops at the last frame of the
   queue and before an expired frame (section 5.3).
5. If the first frame breaks the byte limit or ``B1``, the batch is empty with
   reason ``TXOP_SHORT``. The first frame is always inside the window, because it
   lies at the window start (section 6.3).

Frames enqueued while a batch is being built may or may not join it. A frame
admitted to an empty queue is visible to the scheduler within 64 cycles of its
ingress handshake. When a candidate is presented on the ring at the request,
the first MPDU beat appears within 40 cycles of the request handshake, one
failed open included, as long as the radio does not backpressure. Later beats
follow at 0.8 MPDU per cycle or faster, counted from the batch's first MPDU beat
to its last. Both are performance targets
(section 13).

5.3 Lifetime
------------

A data frame is expired when the AC's ``LIFETIME`` is not zero and
``(now_tu - ts) mod 2^16 > LIFETIME``, where ``ts`` is the time unit of its
admission and ``now_tu`` is ``NOW_US`` divided by 1,024. Management and EAPOL
frames never expire. A lane judges expiry with the time unit latched at the
request handshake. A lane never sends or releases an expired frame. The head
frame of a presented candidate is not expired, and a batch stops before the
first expired frame it meets, which can only lie behind a management or EAPOL
frame or carry the mark of the aging sweep. A frame that the aging sweep has
marked stays expired when a later commit raises or clears ``LIFETIME``.

Expired frames are returned with status ``EXPIRED`` by a background aging
sweep, or by a completion as section 6.2 describes. The sweep reads the head time stamps of every station-TID in turn
and opens a queue only when it holds something to release or mark. At a queue
without a batch in flight it releases the expired frames at the head, up to
64 per visit, and marks every later data frame that is overdue, so that a frame
behind a management frame is released as expired once it reaches the head,
however long it waited. Queues whose expired head the scheduler has found are
visited ahead of the pass, at most one between two station-TIDs of the pass.
The pass times are given below, and a posted queue counts in the rows that
apply to it.

.. list-table:: Aging sweep pass
   :header-rows: 1
   :widths: 50 50

   * - Part of the pass
     - Cycles
   * - Reading every station-TID, no queue opened
     - 16 x ``NUM_STA`` or fewer
   * - Each posted queue read and not opened
     - 2 or fewer
   * - Each queue opened
     - 64 or fewer
   * - Each frame read (released, marked, or marked at an earlier visit)
     - 2 or fewer

A full pass stays far below 32 seconds, half the wrap of the 16-bit
admission time stamp.

A released frame that already had a sequence number leaves a gap in the
client's reorder window. The block then queues one BlockAckReq (section 6.4).
When the first frames of a queue are expired, the batch header's ``ssn`` may or
may not count them, because the aging sweep can release them at any time.

5.4 Batch tag
-------------

Each radio has an 8-bit batch tag count, zero after reset. The header of a
batch with MPDUs carries the count, which is then incremented modulo 256. An
empty batch carries the count unchanged.

6. Completion
=============

6.1 Matching
------------

The radio must return exactly one completion for every batch with MPDUs, on
the same radio, in any order relative to other batches. It returns none for an
empty batch. A completion matches when its station and TID have a batch in
flight on that radio with the same tag. A completion that does not match, or
whose number of beats disagrees with ``beats``, is drained, sets
``IRQ_STATUS.PROTO_ERRr`` and changes nothing else. The tag check rejects a repeated
or stale completion as long as fewer than 256 batches with MPDUs have been
issued on the radio since the batch it names.

A matching completion whose ``ssn`` lies after the queue's ``next_sn`` (the
sequence number after the last new frame sent, ``(ssn - next_sn) mod 4096`` in 1
to 2,047) also sets ``PROTO_ERRr``, and is then processed as a completion with no
bitmap beats.

A completion may arrive as soon as the last MPDU beat of its batch has been
transferred, which can be before the block has recorded the batch. A completion
that finds no matching batch while the block is building a batch for that radio
is held until that batch is recorded, and is then matched once more. While a
completion is held, ``o_ba_tready`` of its radio stays low. The hold has no fixed
bound, so the radio must keep taking MPDU beats while its completion input is
held. A completion that still finds no match, or that finds none while no batch
is being built for its radio, sets ``PROTO_ERRr`` without waiting.

6.2 Frame results
-----------------

Each frame of the batch takes one result. With no bitmap beats no frame is
acknowledged, and ``ssn`` is used only for the check of section 6.1. Otherwise a frame with sequence number
``s`` is acknowledged when ``(s - ssn) mod 4096`` is below ``64 x beats`` and its
bit is set, or when ``(ssn - s) mod 4096`` lies in 1 to 2,047 (before the
bitmap). Every other frame failed.

* An acknowledged frame is returned with status ``OK``.
* A failed frame has its retry count incremented. When the count reaches the
  AC's ``RETRY_LIMIT`` the frame is returned with status ``RETRY_LIMIT``,
  otherwise it is put back at the head of its queue, ahead of every frame not
  yet sent and in sequence order. The limit applied is the one in force when
  the block processes the completion, which can be some time after it arrived.
* A batch holds no expired frame (section 5.3). A failed frame or an unsent
  retry that has expired since may be returned with status ``EXPIRED`` by this
  completion or later by the aging sweep, and which of the two is free.

6.3 Window start
----------------

The window start ``ssn`` of a station-TID is the sequence number of its oldest
frame that was sent and is still held, which is its first retry. With no retry
it equals ``next_sn``. Both are zero after reset and after a delete.

6.4 BlockAckReq
---------------

When a completion or a lifetime release returns a frame that had a sequence
number without acknowledgement (status ``RETRY_LIMIT`` or ``EXPIRED``), one
BlockAckReq request with the new window start is issued after that
completion or release, on the radio of the queue's last batch. A completion and
a sweep visit each issue at most one.

Each radio holds up to two requests. A request that finds both places taken,
or requests of its radio already waiting, waits for that radio and is issued
once the radio has room, in any order among the requests waiting for it. A
waiting request carries the window start in force when it takes its place on
the radio. A queue has at most one waiting request. When the queue completes
or releases again while its request waits, any request owed then is merged
into the waiting one, which stays on its radio and carries the newer window
start. When the queue is deleted while its request waits, the request is
dropped. A radio should keep ``i_bar_ready`` high, because waiting requests
wait for it without limit.

6.5 Airtime
-----------

When a completion has been processed, its measured airtime is added to the
station's airtime counter for the AC, and the station's deficit on the batch's
radio and AC is corrected by the difference between the estimate charged at
batch close and the measured airtime. A rate update between the estimate and
the completion does not change the correction. Corrections of one station and
ring apply in completion order, but their order against a later close or
credit of that station on the ring is free. Because credits and corrections
saturate (section 7.2), the deficit can then differ from the value that
completion order would give by the amount cut off.

7. Scheduling
=============

7.1 Rings
---------

Each radio and AC has a ring, twelve in all, and a ring links only the
stations that can be served on it now. A station is servable on ring
``(r, a)`` when all of the following hold:

* it is enabled and not being deleted,
* it is awake,
* it is inside its TWT service period, or its ``TWT_DURATION`` is 0 (section
  8.3),
* radio ``r`` is in its ``RADIOS`` mask,
* one of its two TIDs of AC ``a`` is backlogged (it holds a retry or a frame
  not yet sent), has no batch in flight and has a head frame that is not
  withheld (section 7.5).

The head frame of a queue is its first retry, or the oldest frame not yet
sent when it holds no retry. Frames in flight count neither as backlog nor as
head frame.

A ring holds two lists, the current list and the next list, and counts its
rounds. The first two stations of the current list are presented to the lane
of radio ``r`` as candidates. Each candidate carries the TID to open, which
alternates between the two TIDs of AC ``a`` when both qualify, and the
station's deficit. When the current list is empty, no station of the ring is
in the taken state and the next list is not empty, the two lists swap in one
step and the round number advances. The swap waits for a taken station
because one that still has credit goes back to the current list at its close,
and a swap before that would end its round early. A station whose batches are
cut by its window, byte or MPDU limit would then lose most of its share.

7.2 Deficits and rounds
-----------------------

Each station has an entry per ring, which holds its deficit, its credit round
(the round for which it was last credited) and its state (out, current, next
or taken). The deficit is in 1/16 us with 8 fraction bits and starts at zero.
A credit adds ``WEIGHT x QUANTUM[a]``.

A station is placed when it becomes servable and when its batch closes while
it is still servable. With ``R`` the ring's round number, placement follows
the table below.

.. list-table:: Placement rule
   :header-rows: 1
   :widths: 26 20 54

   * - Credit round
     - Deficit
     - Placement
   * - ``R + 1``
     - any
     - Next list, no credit
   * - ``R``
     - above 0
     - Current list, no credit
   * - ``R``
     - 0 or below
     - Next list, one credit, credit round ``R + 1``
   * - Before ``R``
     - any
     - One credit and credit round ``R``, then placed by the two rows above

A station is therefore credited at most once for each round. A station that
leaves the ring and comes back in the same round is not credited again, and
one that comes back after a swap is credited for the new round and is not
skipped for it.

A lane takes a presented candidate, which then leaves the current list and
is held in the taken state on that ring. No event links or unlinks a taken
station. When the lane closes the candidate, the negated airtime estimate of
a batch with MPDUs (section 9.2) is added to the deficit, or nothing for an
empty batch or a dropped candidate. The station then leaves the taken state
and is placed again if it is servable. The correction of a completion
(section 6.5) changes the deficit value only, never the list a station is in.

A station that is evaluated with no backlogged TID of AC ``a`` loses a
positive deficit on the ring, which is set to zero. A negative deficit is
kept, so that the overdraw of its last batch is still repaid. A station that stops being
servable for any other reason (sleep, TWT, a batch in flight, a withheld head
frame, its radio mask, a disable) keeps its deficit and its credit round.

Credits and corrections saturate, so a deficit always lies within
``WEIGHT x QUANTUM[a] + TXOP_LIMIT[a]`` in both directions.

7.3 Fairness rule
-----------------

Each backlogged station gets its weighted share of airtime within plus or minus
3% over 4,000 batches when, for every station, ``WEIGHT x QUANTUM[a]`` is at least
the airtime of its largest MPDU and at most ``TXOP_LIMIT[a]``. Configurations
outside this rule are served, but without the guarantee.

7.4 Requests
------------

A lane takes the first presented candidate of its ring in the cycle after it
accepts a request, and opens the station-TID it was presented with. When the
open fails (another context holds the queue, or the station is being
deleted) or the lane's own recheck of the station fails, the lane drops the
candidate and takes the next presented one. There is no limit on the number
of candidates dropped in one request.

The lane answers ``NO_STATION`` only when, at the request, the ring has no
linked station and no presented candidate. While the ring has a linked
station that is not presented yet, for example just after a swap or a burst
of events, the lane waits for it. A request is therefore answered
``NO_STATION`` only when no station was servable on the ring at the request,
one became servable less than the settle bound (section 7.6) before it, or the
only servable one was still taken by the lane's previous batch, which holds it
until its close, at most 359 cycles after that batch's last beat (for an empty
batch or a dropped candidate, after the last beat of that request's answer)
while every AC's ``LIFETIME`` is 0, no station is asleep, every station is
enabled on one radio and backlogged on one AC, and no commit, descriptor or
completion reaches the block in that time. Outside these conditions the close
has no fixed bound.

Which servable station a radio gets is the scheduler's choice, and a
testbench must not predict it beyond the rules above. Two radios never have
the same station-TID in flight.

7.5 Lead time
-------------

Changes that come with time alone are taken ahead of time, so that they take
effect on the lists before they take effect on the frames. The lead time
``LEAD_US`` is 64 us for both of the changes below.

* A head frame is withheld when it is a data frame, its AC's ``LIFETIME`` is
  not zero, and it will have expired at ``NOW_US + LEAD_US``. The test is that
  of section 5.3 with ``now_tu`` replaced by ``(NOW_US + LEAD_US)`` divided by
  1,024.
* A TWT service period counts as ended ``LEAD_US`` before its end (section
  8.3).

A background TWT sweep visits every station in turn (section 7.6), and the
aging sweep (section 5.3) marks every station whose head frame becomes
withheld. When ``LEAD_US x TICK_DIV`` cycles exceed the aging
sweep pass plus the settle bound, a head frame that expires or a TWT period
that ends has left the lists before it takes effect, so no request meets it.
At the reset value of ``TICK_DIV`` (480) and 1,024 stations this leaves
10,176 cycles of the pass for the queues it opens and the frames it releases
or marks. A presented candidate that fails either test is withdrawn in the
next cycle in any case.

7.6 Settling
------------

Every event that can change whether a station is servable (a queue event, a
batch open or completion, a station commit, a delete, a close, a TWT period
start or end, a head frame that becomes withheld) is taken by one ring update
at a time, which evaluates the station on all twelve rings. The figures that
follow from it are given below.

.. list-table:: Scheduler timing
   :header-rows: 1
   :widths: 56 44

   * - Quantity
     - Cycles
   * - Settle bound, ring membership of a station on all twelve rings after
       an event
     - 4 x ``NUM_STA`` + 64 or fewer
   * - Station linked at the head of an empty current list, until presented
     - 8 or fewer
   * - TWT sweep pass
     - 4 x ``NUM_STA`` or fewer
   * - TWT period start, until the station is servable
     - 8 x ``NUM_STA`` + 64 or fewer

8. Stations
===========

8.1 Station entries
-------------------

A station entry holds enable, the radio mask, sleep, the airtime weight, the
A-MPDU byte and MPDU limits, the BlockAck window per TID and the TWT service
period. It is written through the staging registers and committed one station
at a time (section 10.4). A batch uses the values in force when it was opened.
A commit is used by every batch whose request handshake comes 16 cycles or more
after the commit's APB access, and by the validation of every descriptor whose
ingress handshake comes 16 cycles or more after it. This holds for radio mask
changes too. The one exception is a TWT commit that ends the current service
period of a station that is linked on a ring: it takes effect when the
scheduler evaluates the station again, within the settle bound (section 7.6),
because the recheck at batch open sees only the committed ``TWT_START`` and
refuses only a period that has not started.

8.2 Sleep
---------

A sleeping station is not servable (section 7.1) and leaves every ring within
the settle bound of the commit that puts it to sleep. It keeps its deficits
and credit rounds. Its completions are processed as usual, failures are put
back at its queue heads, and its data frames still expire through the aging
sweep.

8.3 TWT
-------

When ``TWT_DURATION`` is not zero, the station is inside its service period
only while both of these hold:

* ``(NOW_US + LEAD_US - TWT_START) mod 2^32`` is below ``TWT_DURATION``,
* ``(NOW_US - TWT_START) mod 2^32`` is below 2^31 (the start is not in the
  future).

The period therefore counts as ended ``LEAD_US`` (64 us) before its end, so
that the station has left the rings when it ends (section 7.5). A station
whose period is shorter than ``LEAD_US`` is never servable. The TWT sweep
advances ``TWT_START`` by ``TWT_INTERVAL`` once a period has ended, for as
many intervals as have passed, whether or not the station is backlogged. A
start in the future is not advanced. How soon a station becomes servable after
the start of its period is given in section 7.6.

8.4 Radio mask
--------------

A station is scheduled only on the radios of its mask. A commit that adds a
radio links the station on that radio's rings where it is servable, and a
commit that removes one unlinks it there, both within the settle bound. A
station taken by a lane when its radio is removed is not placed again on that
ring at its close. Its deficits on the removed radio are kept.

8.5 Rate
--------

A rate update is used by every batch whose request handshake comes 64 cycles
or more after the update's handshake. An update for a station at or above
``NUM_STA`` is stored like any other.

8.6 Delete
----------

Writing ``STA_CMD`` with ``DELETE`` starts a delete of the station and sets
``STATUS.DEL_BUSY``. From then on its descriptors are ``INVALID`` and it is not
scheduled. It is no longer scheduled for batches whose request handshake comes 16 cycles
or more after the access. A batch in flight completes normally, retry limit and
BlockAckReq included. Then every descriptor of the
station still held is returned with status ``FLUSHED``, its queues, windows and
occupancy are reset, and its deficits and credit rounds are kept.
``DEL_BUSY`` clears and ``IRQ_STATUS.DEL_DONE`` is set when the last ``FLUSHED``
record has been queued for the egress port, so under egress backpressure the
last ``FLUSHED`` records can leave after it. The station stays disabled until a commit enables it again, which is refused while
the delete runs. A descriptor whose ingress handshake comes 4 cycles or more
after the delete's APB access is ``INVALID``. One accepted earlier is handled by
the normal rules and, if admitted, flushed.

9. Arithmetic
=============

9.1 Reciprocal
--------------

The block keeps the reciprocal of every rate code to at least 22 bits:
``|y - 1/c| <= 2^-22 / c`` for every code ``c`` from 1 to 65,535.

9.2 Airtime estimate
--------------------

The estimate of a batch of ``S`` bytes (section 5.2) at rate code ``c`` on radio
``r`` is ``O + 512 x S / c`` in 1/16 us, with ``O`` the radio's ``OVERHEADr``. The
block computes it with 8 fraction bits, within 0.05% of the exact value.

10. Registers
=============

10.1 Access rules
-----------------

Outside reset the APB4 port answers every access with ``o_pready`` high in its
access phase (no wait states). ``o_pready`` is low from the first rising edge
of ``i_clk`` with ``i_rst_n`` low up to and including the first rising edge
with ``i_rst_n`` high, so no access completes at those edges. Registers are 32
bits wide at word-aligned addresses. An access returns ``o_pslverr`` and has no
effect when it addresses no register, is not word-aligned, writes a read-only
register, writes with ``i_pstrb`` other than ``4'b1111``, writes a command that
is refused, or reads a counter or TIM word or writes a command register before
``STATUS.INIT_DONE`` is set. ``i_pprot`` is ignored. Command registers read as
zero. Bits outside a register's fields read as zero and are ignored when
written.

10.2 Register map
-----------------

The registers are listed below.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x41554454
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010001
     - Major version in 31:16, minor in 15:0
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - 0 ``ENABLE``: batches are built. When clear every request gets an empty
       batch with reason ``DISABLED``
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - 0 ``INIT_DONE``, 1 ``DEL_BUSY``
   * - 0x010
     - ``NUM_STA``
     - RW
     - 1024
     - 10:0 number of stations, 1 to 1,024. Descriptors of stations at or above
       it are ``INVALID`` (section 4.1), and lowering it leaves their queued
       frames scheduled
   * - 0x014
     - ``TICK_DIV``
     - RW
     - 480
     - 9:0 clock cycles per microsecond, 1 to 1,023
   * - 0x018
     - ``HEADROOM``
     - RW
     - 64
     - 13:0 blocks reserved for the lossless class
   * - 0x01C
     - ``OVERHEAD0``
     - RW
     - 640
     - 15:0 PPDU overhead of radio 0 in 1/16 us
   * - 0x020
     - ``OVERHEAD1``
     - RW
     - 640
     - Same for radio 1
   * - 0x024
     - ``OVERHEAD2``
     - RW
     - 640
     - Same for radio 2
   * - 0x028
     - ``NOW_US``
     - RO
     - 0
     - Microsecond time base
   * - 0x02C
     - ``FREE_BLOCKS``
     - RO
     - 16384
     - 14:0 free blocks of four descriptor slots
   * - 0x030
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 ``INIT_DONE``, 1 ``DEL_DONE``, 2 ``INVALID``, 3 ``RATE_ERR``, 6:4
       ``PROTO_ERR`` of radios 0 to 2
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits. ``o_irq`` is high while any enabled status bit is set,
       and follows a write of either register within 4 cycles
   * - 0x040
     - ``AC_TXOP``
     - RW
     - 0
     - 17:0 staged TXOP limit in 1/16 us, 1 or more
   * - 0x044
     - ``AC_QUANTUM``
     - RW
     - 0
     - 15:0 staged quantum in 1/16 us, 1 or more
   * - 0x048
     - ``AC_LIFETIME``
     - RW
     - 0
     - 14:0 staged lifetime in time units of 1,024 us, 0 for none
   * - 0x04C
     - ``AC_RETRY``
     - RW
     - 0
     - 3:0 staged retry limit, 1 to 15
   * - 0x050
     - ``AC_ALPHA``
     - RW
     - 0
     - 3:0 staged admission exponent, two's complement -8 to 7
   * - 0x054
     - ``AC_CMD``
     - WO
     -
     - 1:0 AC, 8 ``COMMIT``, 9 ``LOAD``
   * - 0x060
     - ``STA_CFG``
     - RW
     - 0
     - 0 ``ENABLE``, 3:1 ``RADIOS``, 4 ``SLEEP``, 11:8 ``WEIGHT`` (1 to 15)
   * - 0x064
     - ``STA_BYTES``
     - RW
     - 0
     - 23:0 A-MPDU byte limit
   * - 0x068
     - ``STA_MPDUS``
     - RW
     - 0
     - 10:0 A-MPDU MPDU limit, 1 to 1,024
   * - 0x06C
     - ``STA_WIN``
     - RW
     - 0
     - Window code of TID ``t`` in bits ``2t+1:2t``: 0 for 64, 1 for 256, 2 for 1,024
   * - 0x070
     - ``STA_TWT_START``
     - RW
     - 0
     - Service period start in microseconds
   * - 0x074
     - ``STA_TWT_DUR``
     - RW
     - 0
     - Service period length in microseconds, 0 for none
   * - 0x078
     - ``STA_TWT_INT``
     - RW
     - 0
     - Service period interval in microseconds
   * - 0x07C
     - ``STA_CMD``
     - WO
     -
     - 9:0 station, 17:16 operation: 1 ``COMMIT``, 2 ``DELETE``
   * - 0x080
     - ``CNT_CMD``
     - WO
     -
     - 9:0 station, 11:10 AC, 17:16 operation: 1 ``SNAPSHOT``, 2 ``CLEAR``
   * - 0x084
     - ``CNT_ENQ_LO``
     - RO
     - 0
     - Snapshot of the enqueued counter, bits 31:0
   * - 0x088
     - ``CNT_ENQ_HI``
     - RO
     - 0
     - Bits 47:32 in 15:0
   * - 0x08C
     - ``CNT_DROP_LO``
     - RO
     - 0
     - Snapshot of the dropped counter, bits 31:0
   * - 0x090
     - ``CNT_DROP_HI``
     - RO
     - 0
     - Bits 47:32 in 15:0
   * - 0x094
     - ``CNT_AIR_LO``
     - RO
     - 0
     - Snapshot of the airtime counter in 1/16 us, bits 31:0
   * - 0x098
     - ``CNT_AIR_HI``
     - RO
     - 0
     - Bits 47:32 in 15:0
   * - 0x400
     - ``TIM``
     - RO
     - 0
     - TIM bitmaps, 32 words per radio at ``0x400 + 0x80 x r + 4 x w``. Bit ``b``
       of word ``w`` is station ``32w + b``

A write of ``CTRL``, ``HEADROOM`` or ``OVERHEADr`` is used by every request and
admission whose handshake comes 16 cycles or more after its access.

The map above is that of the full-size build. A build with fewer stations or
blocks changes these registers:

* ``NUM_STA`` has log2(``AUD_N_STA``) + 1 bits and resets to ``AUD_N_STA``.
* The station fields of ``STA_CMD`` and ``CNT_CMD`` are the low
  log2(``AUD_N_STA``) bits of 9:0, and the bits of 9:0 above them are ignored.
* ``HEADROOM`` has log2(``AUD_N_BLOCK``) bits and resets to 64 modulo
  ``AUD_N_BLOCK``. ``FREE_BLOCKS`` has one bit more and resets to
  ``AUD_N_BLOCK``.
* ``TIM`` holds ceil(``AUD_N_STA`` / 32) words per radio at the same addresses,
  and reads of the words above them return no defined value.

10.3 AC parameters
------------------

The AC parameters are staged in ``AC_TXOP`` to ``AC_ALPHA`` and copied to the AC
named in ``AC_CMD`` by a write with ``COMMIT`` set. A write with ``LOAD`` set
copies the AC's values in force into the staging registers. A commit with a
TXOP limit, quantum or retry limit of zero is refused, and so is a write with
both ``COMMIT`` and ``LOAD`` set. After reset every AC has
a TXOP limit of 64,000 (4 ms), a quantum of 4,000 (250 us), no lifetime, a retry
limit of 7 and an exponent of 0.

10.4 Station commands
---------------------

A ``STA_CMD`` write with ``COMMIT`` copies the staging registers into the entry
of the named station. It is refused when the station is not below ``NUM_STA``,
the weight is 0, the MPDU limit is 0 or above 1,024, a window code is 3, the TWT
interval is below a nonzero TWT duration, or the entry enables a station whose
delete is running. A write with ``DELETE`` starts a delete (section 8.6). It is
refused while another delete runs. Station entries are write-only. After reset
every station entry is disabled, with an empty radio mask.

10.5 Counters
-------------

Each station and AC has three 48-bit counters: descriptors admitted, descriptors
dropped by admission, and measured airtime in 1/16 us. ``CNT_CMD`` with
``SNAPSHOT`` copies the three counters of a station and AC into the ``CNT_*``
registers, and ``CLEAR`` sets them to zero. An event reaches its counter within
32 cycles. A snapshot or clear in the same cycle as an increment of that counter
does not include it, and the increment is kept. Counters wrap modulo 2^48 and
are not reset by a delete.

10.6 TIM
--------

The TIM bit of station ``s`` for radio ``r`` is set while ``s`` is enabled, has
``r`` in its mask, is asleep and has a backlogged queue. A station being
deleted is disabled. The ring update that evaluates
the station also sets its TIM bits, so they follow changes within the settle
bound (section 7.6), and their value is the result of the last change.

10.7 Time base
--------------

``NOW_US`` is zero after reset and increments every ``TICK_DIV`` clock cycles. A
change of ``TICK_DIV`` changes the rate from then on and keeps the count. The time unit of lifetimes
and admission time stamps is ``NOW_US`` divided by 1,024.

11. Requests that meet
======================

The outcome of requests that meet on one queue, station or resource is listed
below.

.. list-table:: Concurrent requests
   :header-rows: 1
   :widths: 32 68

   * - Requests
     - Outcome
   * - Enqueue and a batch, completion or aging release on one queue
     - All take effect. New frames always follow the frames admitted before
       them, and retries always precede them. Whether a frame admitted during a
       batch build joins that batch is free.
   * - Two radios requesting the same station-TID
     - At most one gets it. The other lane drops the candidate and takes the
       next presented one, or waits (section 7.4).
   * - A take and an event of the same station (a batch opened on another
       radio, a sleep or mask commit, a delete, a TWT end, a head frame
       withheld)
     - The order is free. The take stands, and the lane's open or recheck
       decides whether it gives a batch. The event is applied at the close,
       when the station is placed by the state then in force.
   * - A close and a completion of the same station and ring
     - Both deltas are added to the deficit, in either order.
   * - A list swap and a taken station
     - The taken station is in neither list and is not moved. At its close it
       is placed by the round number then in force (section 7.2).
   * - Enqueue and a batch that takes every unsent frame it saw
     - The new frame becomes the head frame, with its own time stamp and
       class, and the scheduler sees it by a queue event.
   * - AC commit of ``LIFETIME`` and head frames it makes expired
     - Presented candidates are withdrawn in the next cycle, and the aging
       sweep releases the frames in its next pass. Until then plus the settle
       bound, a request can wait longer than the latency target.
   * - Delete and a batch in flight
     - The batch completes normally (acknowledged frames ``OK``), then its
       remaining frames are ``FLUSHED``.
   * - Delete and descriptors in admission
     - As in section 8.6. Each descriptor is returned exactly once.
   * - Station or AC commit and a batch open
     - The batch uses either the old or the new values, all of one or all of
       the other, and the new ones from 16 cycles after the commit.
   * - Rate update and a batch open
     - As in section 8.5. The correction at completion uses the estimate of the
       batch.
   * - Counter snapshot or clear and an increment
     - As in section 10.5.
   * - TIM set and clear
     - Applied in the order in which they occurred.
   * - Completions on several radios at once
     - Each is processed, in any order.
   * - APB access during the reset sweep
     - Plain registers work. Counter, TIM and command accesses are refused.

12. Reset
=========

``i_rst_n`` resets the whole block, which is one clock domain. Every batch in
flight, every queued descriptor and every count is discarded, and the batch
tags restart at zero. The host, the radios and rate control must abandon every
open transfer. A radio returns no completion for a batch issued before the
reset, and the host must treat every descriptor it had written as lost.

From the first rising edge of ``i_clk`` with ``i_rst_n`` low, and while it stays
low, every ``valid`` output and every ``ready`` output is low. After reset the block clears its tables in a sweep of at most 12,288
cycles. Until the sweep ends, ``o_ing_tready``, ``o_req_ready``, ``o_ba_tready`` and
``o_rate_ready`` stay low. The APB port completes accesses from the second rising
edge with ``i_rst_n`` high, as section 10.1 describes. ``STATUS.INIT_DONE`` and ``IRQ_STATUS.INIT_DONE`` are
set when the sweep ends.

13. Performance
===============

The block is designed for the targets below at a 480 MHz clock.

.. list-table:: Performance targets
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Target
   * - Enqueue and MPDU dequeue, concurrently, 1,024 stations, buffer 90% full
     - 120 M/s each (one in four cycles)
   * - First MPDU after the batch request, with a candidate presented
     - 40 cycles or fewer
   * - MPDU rate within a batch of 1 to 1,024 MPDUs, counted from the batch's
       first MPDU beat to its last
     - 0.8 per cycle or more
   * - Airtime share, 64 backlogged stations, weights 1 to 4, 4,000 batches
     - Within plus or minus 3% of the weighted share
   * - Reciprocal relative error, every code
     - 2^-22 or less
   * - Batch airtime error
     - 0.05% or less
