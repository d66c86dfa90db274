=========================================
Aoudad-RX Interface Specification
=========================================

1. Function
===========

Aoudad-RX is the receive reorder engine of a three-radio Wi-Fi 7 access point.
Each radio MAC hands over one receive record per MPDU it has received and
written to host memory, and one per BlockAckReq. The engine keeps the
recipient's BlockAck scoreboard of each radio and answers the MAC's query at
the end of a PPDU, reorders the MPDUs of every station-TID that has a BlockAck
agreement, reassembles fragmented MSDUs, drops duplicates, and hands every
descriptor back to the host exactly once with a status. It never touches
frame bytes.

The engine serves up to 1,024 stations with 8 TIDs each (8,192 sessions).
Agreements have a window of 64, 256, 512 or 1,024 and are set at run time.
Frames held for reordering occupy 32,768 descriptor slots and 4,096 reorder
pages of 64 sequence numbers, shared by all sessions. Each radio keeps 64
scoreboard contexts, and 64 defragmentation contexts are shared by all
stations.

The block has one clock (``i_clk``) and one synchronous active-low reset
(``i_rst_n``). All sequence numbers are 12-bit and compared modulo 4,096 by the
half-space rule: ``b`` is after ``a`` when ``(b - a) mod 4096`` is between 1 and
2,047, and before it when that distance is 2,048 or more.

2. Ports
========

The ports are listed in the table below. Every stream port follows the
AXI4-Stream handshake: a transfer takes place in a cycle in which valid and
ready are both high, and the sender holds valid and data until then.

.. list-table:: Ports
   :header-rows: 1
   :widths: 22 8 10 60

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
   * - ``i_rx_tvalid[r]``, ``o_rx_tready[r]``
     - in, out
     - 3 x 1
     - Receive input handshake of radio ``r``
   * - ``i_rx_tdata[r]``
     - in
     - 3 x 128
     - Receive record (section 3.1)
   * - ``i_qry_valid[r]``, ``o_qry_ready[r]``
     - in, out
     - 3 x 1
     - BlockAck query handshake of radio ``r``
   * - ``i_qry_data[r]``
     - in
     - 3 x 15
     - BlockAck query (section 3.3)
   * - ``o_ans_tvalid[r]``, ``i_ans_tready[r]``
     - out, in
     - 3 x 1
     - BlockAck answer handshake of radio ``r``
   * - ``o_ans_tdata[r]``, ``o_ans_tlast[r]``
     - out
     - 3 x 64, 3 x 1
     - BlockAck answer beats (section 3.4), last on the final bitmap beat
   * - ``o_dlv_tvalid``, ``i_dlv_tready``
     - out, in
     - 1
     - Delivery handshake
   * - ``o_dlv_tdata``
     - out
     - 128
     - Delivery record (section 3.2)
   * - ``o_dlv_tlast``
     - out
     - 1
     - Last descriptor of an MSDU (equal to the record's ``LAST`` field)
   * - ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr[11:0]``,
       ``i_pwdata[31:0]``, ``i_pstrb[3:0]``, ``i_pprot[2:0]``
     - in
     -
     - APB4 requester signals
   * - ``o_pready``, ``o_prdata[31:0]``, ``o_pslverr``
     - out
     -
     - APB4 completer signals
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, active high

3. Record formats
=================

Fields are given by bit position. Reserved input bits are ignored, and
reserved output bits are zero.

3.1 Receive record
------------------

A radio hands over one 128-bit record per MPDU, in the order in which it
received them, and one per BlockAckReq, between the MPDUs around it. The
fields are listed in the table below.

.. list-table:: Receive record
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Meaning
   * - 11:0
     - ``SN``
     - Sequence number. For a BlockAckReq, its starting sequence number.
   * - 15:12
     - ``FN``
     - Fragment number
   * - 25:16
     - ``STA``
     - Station
   * - 28:26
     - ``TID``
     - TID of a QoS data frame or a BlockAckReq
   * - 29
     - ``QOS``
     - QoS data frame
   * - 30
     - ``MGMT``
     - Management frame
   * - 31
     - ``MORE``
     - More Fragments bit of the frame
   * - 32
     - ``RETRY``
     - Retry bit of the frame
   * - 34:33
     - ``KIND``
     - 0 MPDU, 1 BlockAckReq, 2 and 3 reserved
   * - 48:35
     - ``LEN``
     - MPDU length in bytes
   * - 87:49
     - reserved
     -
   * - 127:88
     - ``ADDR``
     - Buffer address in host memory

A frame with ``QOS`` clear (non-QoS data or management) belongs to the
station's non-QoS class, and its ``TID`` field is carried but not used. A
frame is a fragment when ``MORE`` is set or ``FN`` is not zero. Only ``STA``,
``TID`` and ``SN`` of a BlockAckReq are used.

3.2 Delivery record
-------------------

Every record that is not a BlockAckReq leaves the delivery port exactly
once, as one 128-bit record. A record of a reserved ``KIND`` is handled as an
invalid MPDU record. BlockAckReq records never leave. The fields are listed in the table
below. ``SN``, ``FN``, ``STA``, ``TID``, ``QOS``, ``MGMT``, ``MORE``,
``RETRY``, ``LEN`` and ``ADDR`` are those of the receive record.

.. list-table:: Delivery record
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Meaning
   * - 32:0
     - as input
     - ``SN``, ``FN``, ``STA``, ``TID``, ``QOS``, ``MGMT``, ``MORE``, ``RETRY``
   * - 33
     - ``FIRST``
     - First descriptor of its MSDU
   * - 34
     - ``LAST``
     - Last descriptor of its MSDU
   * - 48:35
     - ``LEN``
     - MPDU length in bytes
   * - 51:49
     - ``STATUS``
     - Outcome (table below)
   * - 53:52
     - ``RADIO``
     - Radio whose input handed the record over
   * - 65:54
     - ``SKIP``
     - Sequence numbers skipped ahead of this MSDU (section 6.3)
   * - 87:66
     - reserved
     -
   * - 127:88
     - ``ADDR``
     - Buffer address in host memory

A descriptor that is not a fragment has ``FIRST`` and ``LAST`` set. The
fragments of one MSDU leave back to back, in fragment order, from the one with
``FIRST`` to the one with ``LAST``, all with the same status. The status codes
are listed in the table below.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Outcome
   * - 0
     - ``DELIVERED``
     - Frame for the host
   * - 1
     - ``DUPLICATE``
     - Repeated frame, in a reorder window or in the duplicate cache
   * - 2
     - ``OLD``
     - Frame before its session's window
   * - 3
     - ``NO_SPACE``
     - No slot or page to hold it (section 5.3)
   * - 4
     - ``DEFRAG_ERROR``
     - Fragment discarded (section 7)
   * - 5
     - ``FLUSHED``
     - Held or collected when its station was deleted
   * - 6
     - ``INVALID``
     - Malformed record, or station disabled or out of range (section 5.1)

3.3 BlockAck query
------------------

A query names a session and the bitmap size of the BlockAck that the MAC
will send. The fields are listed in the table below.

.. list-table:: BlockAck query
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - ``STA``
     - Station
   * - 12:10
     - ``TID``
     - TID
   * - 14:13
     - ``SIZE``
     - Bitmap size: 0 for 64 bits, 1 for 256, 2 for 512, 3 for 1,024

3.4 BlockAck answer
-------------------

An answer is one header beat followed by ``SIZE / 64`` bitmap beats. Bit
``i`` of bitmap beat ``k`` (counted from 0 after the header) stands for
sequence number ``SSN + 64k + i``. The header fields are listed in the table
below.

.. list-table:: Answer header beat
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - ``STA``
     - Station of the query
   * - 12:10
     - ``TID``
     - TID of the query
   * - 14:13
     - ``SIZE``
     - Size code of the query
   * - 27:16
     - ``SSN``
     - Starting sequence number, the context's window start
   * - 29:28
     - ``STATUS``
     - 0 ``OK``, 1 ``NO_CONTEXT``
   * - 63:30
     - reserved
     -

4. Reset and initialization
===========================

While ``i_rst_n`` is low, and afterwards until the tables are cleared, no
port accepts a transfer: ``o_rx_tready`` and ``o_qry_ready`` are low,
``o_dlv_tvalid`` and ``o_ans_tvalid`` are low, and ``o_pready`` is low during
reset. After reset the engine clears its session state, agreement tables,
duplicate cache and counters with an address sweep, which ends within 9,300
cycles of the first cycle with ``i_rst_n`` high. ``STATUS.INIT_DONE`` then
reads 1 and the receive and query ports accept transfers. The register port
accepts accesses from the first cycle after reset. During the sweep a write of
``CMD`` or ``CNT_SEL`` is refused with ``PSLVERR``.

A reset discards every descriptor held, queued or collected. Their buffers
are reclaimed by software, because none of them leaves the delivery port.
Registers return to their reset values.

5. Input
========

5.1 Validation
--------------

A record is invalid, and a record that is not a BlockAckReq leaves at once
with status ``INVALID``, when any of these hold:

- ``KIND`` is 2 or 3;
- ``STA`` is not below ``NUM_STA``, or the station's bit of ``STA_EN`` is
  clear;
- an MPDU has ``LEN`` of 0 or above 11,454;
- an MPDU has both ``QOS`` and ``MGMT`` set.

An invalid BlockAckReq has no effect. Every invalid record increments
``INVALID_COUNT`` and sets ``IRQ_STATUS.INVALID``. A write of ``NUM_STA`` or
``STA_EN`` applies to records handed over from the third cycle after the
write's completion. Records handed over in the cycle of the completion and
the two cycles after it may be checked against either value.

5.2 Arbitration and order
-------------------------

Records of one radio are processed in the order in which they were handed
over. Records of different radios are merged one per cycle by a round-robin
arbiter, and the order between radios is free. A radio whose record is not
taken sees ``o_rx_tready`` low. Each radio's input buffers a few records, so
several radios can hand over a record in the same cycle, but the input
sustains one record per cycle in total, and one radio alone can hand over one
record per cycle. A radio's input also pauses while its scoreboard answers a
query (section 8.2).

5.3 Reservation and no space
----------------------------

A record that may be held for reordering or collected as a fragment reserves
one slot and one page at its handshake. These records are the MPDUs of a
session with an agreement and every fragment. A record gets its reservation
while the free slots and the free pages, less those reserved by records still
being processed, cover it with one slot to spare. Records being processed
never hold more than 48 reservations, so a reservation is refused only when
fewer than 49 slots or 48 pages are free. Slots are in use while they hold a frame that is held, a
fragment that is collected, or a descriptor that is queued for the delivery
port. Pages are in use while they hold a held frame. A page holds the held
frames of one session whose sequence numbers share bits 9 to 6, so the two
ends of a window of 1,024 that does not start on a multiple of 64 share one
page.

A record without its reservation is handled as follows:

- an MPDU that would be held leaves with status ``NO_SPACE``, and its
  scoreboard bit is left clear so that the originator sends it again;
- an MPDU at its window start, before the window, or a duplicate is handled
  as usual, because it needs no slot;
- a fragment leaves at once with status ``NO_SPACE`` once it has passed the
  duplicate cache (section 5.4), and its defragmentation context is left
  unchanged.

Every ``NO_SPACE`` descriptor sets ``IRQ_STATUS.NO_SPACE``.

5.4 Duplicate cache
-------------------

Valid MPDU records of the non-QoS class, and QoS data MPDUs of a session
without an agreement, are checked against a duplicate cache with one entry
per station and TID and one per station for the non-QoS class. A record with
``RETRY`` set whose ``SN`` and ``FN`` equal those of its entry leaves at once
with status ``DUPLICATE``. Every other such record writes its ``SN`` and
``FN`` into the entry. An entry cleared by reset or a station delete matches
no record. Fragments are checked before they are collected, and
before a fragment without its reservation is refused. The entries are cleared
after reset and by a station delete.

6. Sessions and reordering
==========================

A session is a station and TID. It has an agreement after an agreement add
command and until an agreement delete or station delete command (section 9).
MPDUs of a session without an agreement, and of the non-QoS class, leave at
once with status ``DELIVERED`` (after the duplicate cache and, for fragments,
defragmentation). This section covers sessions with an agreement. A complete
MSDU made of fragments (section 7) is handled as one MPDU with its ``SN``.

6.1 Window decisions
--------------------

Each session has a window start ``s`` and size ``W``. An MPDU with sequence
number ``n`` is handled by the distance ``d = (n - s) mod 4096``:

- ``d`` of 2,048 or more: the frame leaves with status ``OLD``.
- ``d = 0``: the frame leaves with status ``DELIVERED``, ``s`` becomes
  ``s + 1``, and the run of held frames from the new ``s`` is released
  (section 6.2).
- ``0 < d < W``: if a frame with sequence number ``n`` is held, the new one
  leaves with status ``DUPLICATE``. Otherwise the frame is held, or leaves
  with status ``NO_SPACE`` if it has no reservation.
- ``W <= d < 2048``: the window moves so that ``n`` is its last position. The
  new start is ``s' = n - W + 1``. Every held frame before ``s'`` is released
  in sequence order, the missing sequence numbers are skipped, and the run of
  held frames from ``s'`` is released. The frame is then handled again by the
  rule above with the window start that results. Held frames at or after
  ``s'`` stay held.

6.2 Release
-----------

Releasing the run from ``s`` delivers the held frames at ``s``, ``s + 1`` and so
on, up to the first sequence number not held, which becomes the new window
start. Released frames leave with status ``DELIVERED``, in sequence order.

6.3 Skip count
--------------

The ``SKIP`` field of the first descriptor of each MSDU that leaves with
status ``DELIVERED`` or ``FLUSHED`` under an agreement is ``(n - e) mod 4096``.
Here ``n`` is its sequence number and ``e`` is the sequence number after the
previous MSDU that left the same agreement with one of these statuses, or the
agreement's starting sequence number for the first. ``SKIP`` is 0 on every
other descriptor. Each ``SKIP`` value is added to the session's
``CNT_SKIPPED`` counter.

6.4 BlockAckReq
---------------

A BlockAckReq with starting sequence number ``n`` for a session with an
agreement moves the window start to ``n`` when ``n`` is after ``s``. Every held
frame before ``n`` is released in sequence order, the missing sequence numbers
are skipped, and the run from ``n`` is released. A BlockAckReq with ``n``
equal to or before ``s`` changes nothing. A BlockAckReq for a session without
an agreement has no effect and increments ``BAR_IGNORED_COUNT``.

6.5 Reorder timeout
-------------------

Each held frame keeps the value of ``TIME`` at which it was held, and an
MSDU made of fragments the value at which its last fragment was collected.
The
session's first held frame is the held frame with the lowest distance from
``s``. When ``(TIME - t) mod 65536`` reaches ``REO_TIMEOUT[TID]`` for that
frame's time ``t``, the window start moves to its sequence number, the missing
sequence numbers before it are skipped, and the run from it is released. A
``REO_TIMEOUT`` of 0 turns the timeout off for that TID. A new ``REO_TIMEOUT``
applies at once to the frames already held.

The timeout is applied by a sweep over the sessions that hold frames. A gap
is skipped no earlier than ``REO_TIMEOUT`` ticks after the handshake of the
first frame held behind it, and, while the host takes every delivery beat, no
later than ``REO_TIMEOUT + 1`` ticks plus ``4 x H + 64`` cycles after that
handshake, where ``H`` is the largest number of sessions holding frames
between that handshake and the skip. After a gap is skipped, the next gap's
timeout follows the first frame held behind that gap, with the time at which
that frame was held, and the same bound applies to it from its own
handshake.

6.6 Delivery order
------------------

Descriptors of one session, including those that leave with an error status,
leave the delivery port in the order in which the session's records were
processed, and every release comes out in sequence order. A record is
processed when the session pipeline takes it, which a stalled delivery port
can delay beyond its handshake, so a reorder timeout that fires meanwhile is
applied ahead of it. The order between
descriptors of different sessions is free. Invalid records, and fragments
that leave a defragmentation context on their own or as a discarded context
(status ``DUPLICATE``, ``DEFRAG_ERROR`` or ``FLUSHED`` in section 7), leave in
an order that is free with respect to every other descriptor. A complete
MSDU made of fragments keeps its place among the records of its session. It
is processed in the place of its last fragment, after the session's records
processed before that fragment and ahead of those processed after it.

7. Fragments
============

Fragments are collected per station and TID, and per station for the
non-QoS class, in up to 64 defragmentation contexts. A context holds the
fragments received so far, the sequence number, the last fragment number and
the ``TIME`` at which fragment 0 arrived. Each fragment that arrives with its
reservation is handled as follows, in this order:

1. If the key has a context whose age ``(TIME - t0) mod 65536`` has reached a
   nonzero ``DEFRAG_TIMEOUT``, that context is discarded first.
2. A fragment with ``RETRY`` set, the open context's ``SN`` and the context's
   last ``FN`` leaves with status ``DUPLICATE``, and the context stays open.
   This holds for a repeated fragment 0 as well.
3. A fragment with ``FN = 0`` discards the key's open context, if any, and
   opens a new one. When all 64 contexts are in use after that discard, the
   fragment is discarded.
4. A fragment with ``FN > 0`` and no open context is discarded.
5. A fragment with the context's ``SN`` and the next ``FN`` is added to the
   context. If ``MORE`` is clear, the MSDU is complete and is handled as one
   MPDU (section 6), and the context is freed.
6. Any other fragment discards the context and is discarded.

A discarded context's fragments leave as one MSDU with status
``DEFRAG_ERROR``, from the first collected (``FIRST``) to the last
(``LAST``). A discarded fragment leaves alone with the same status. Each
discard sets ``IRQ_STATUS.DEFRAG_ERROR``. A context also expires when no
fragment arrives: while the host takes every delivery beat, it is discarded
within 512 cycles after its age reaches ``DEFRAG_TIMEOUT``. A new
``DEFRAG_TIMEOUT`` applies at once to the contexts already open. A station delete
discards the station's contexts with status ``FLUSHED``.

A complete MSDU leaves with the status that section 6 gives its sequence
number, on every fragment. Fragments do not mark the scoreboard, because the
MAC acknowledges each fragment with an Ack frame.

8. Scoreboards and BlockAck answers
===================================

8.1 Scoreboard rules
--------------------

Each radio keeps 64 scoreboard contexts. A context belongs to one session and
holds a window start ``ws``, the session's window size ``W`` and a bitmap of
the sequence numbers from ``ws`` to ``ws + W - 1``. It is updated at the
radio's input handshake by every valid record of a session with an agreement
that is a BlockAckReq, or an MPDU that is not a fragment and got its
reservation. With ``d = (n - ws) mod 4096``:

- an MPDU with ``d < W`` sets its bit;
- an MPDU with ``W <= d < 2048`` moves ``ws`` to ``n - W + 1`` and sets its bit;
- an MPDU with ``d >= 2048`` changes nothing;
- a BlockAckReq with ``0 < d < 2048`` moves ``ws`` to ``n``;
- a BlockAckReq with ``d = 0`` or ``d >= 2048`` changes nothing.

A move keeps the bits of sequence numbers that stay in the window and clears
the others. A session without a context gets one on its first such record:
a free context of the radio if there is one, otherwise the least recently used
context that no query is reading. A query reads its context from its handshake until its bitmap has
been read, at most ``16 + SIZE / 64`` cycles after the handshake. Every update and every query of a context counts as a use. An
MPDU starts the new context at ``ws = n - W + 1`` with only its bit set, and
a BlockAckReq at ``ws = n`` with no bit set. An agreement delete and a
station delete free the contexts of their sessions on every radio.

8.2 Queries
-----------

A query is answered from its radio's scoreboard as it stands after every
record that the radio handed over in or before the cycle of the query's
handshake. The answer's ``SSN`` is ``ws``, and bit ``k`` of the bitmap is set
when ``k < W`` and ``ws + k`` is recorded. A query for a session without a
context gets status ``NO_CONTEXT``, ``SSN`` 0 and a bitmap of zeros of the
size asked. Queries of one radio are answered in order, one at a time: a
radio's next query is accepted once the last beat of the previous answer has
left. The header beat is valid within 64 cycles of the query's handshake, and
the bitmap beats follow one per cycle while ``i_ans_tready`` is high, whatever
the delivery port and the other radios do. While a scoreboard reads the
bitmap for an answer, its radio's input takes no record. This pause lasts
at most ``12 + SIZE / 64`` cycles and ends at most ``16 + SIZE / 64`` cycles
after the query's handshake.

9. Commands
===========

Agreements and station deletes are commands, written to ``CMD_ARG`` and
then ``CMD``. One command runs at a time. ``STATUS.CMD_BUSY`` is set by the
write of ``CMD`` and cleared when the command has finished, which also sets
``IRQ_STATUS.CMD_DONE``. A write of ``CMD`` is refused with ``PSLVERR``, and has
no effect, while a command is busy, during the reset sweep, with ``OP`` 0, or
when ``OP`` is an agreement add for a session that has an agreement. The
commands are listed in the table below.

.. list-table:: Commands
   :header-rows: 1
   :widths: 8 18 74

   * - ``OP``
     - Command
     - Effect
   * - 1
     - Agreement add
     - The session ``(STA, TID)`` gets an agreement with window start ``SSN``
       and window size ``WIN``. Its held count and page map are cleared.
   * - 2
     - Agreement delete
     - Every held frame of the session is released in sequence order with
       status ``DELIVERED``, skipping the missing sequence numbers, its pages
       are freed, its scoreboard contexts are freed and the agreement ends.
       A session without an agreement is left as it is.
   * - 3
     - Station delete
     - The station's bit of ``STA_EN`` is cleared at the write. Each of its
       agreements is deleted as above, with status ``FLUSHED``, its
       defragmentation contexts are discarded with status ``FLUSHED``, and
       its duplicate cache entries are cleared.

A command is ordered with the records of every radio. Each record handed
over in or before the cycle in which the write of ``CMD`` completes is
processed before the command, and every later record after it. From the
cycle after the write until the command has been ordered, every
``o_rx_tready`` is low. A command is busy until its last release has been
queued for the delivery port, so a delete can stay busy while the host
backpressures the delivery port.

10. Registers
=============

The register port is APB4 with 32-bit data. An access completes with one
wait state or more, and reads have no side effects. Writes with ``PSTRB``
other than 0xF, and accesses to addresses not listed, are refused with
``PSLVERR``. ``PPROT`` is ignored. Writes to read-only registers are ignored.
The registers are listed in the table below.

.. list-table:: Registers
   :header-rows: 1
   :widths: 9 20 8 12 51

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``VERSION``
     - RO
     - 0x0000_0001
     - Major version in 31:16, minor in 15:0
   * - 0x004
     - ``STATUS``
     - RO
     - 0
     - 0 ``INIT_DONE``, 1 ``CMD_BUSY``
   * - 0x008
     - ``NUM_STA``
     - RW
     - 0
     - 10:0 number of enabled stations, 0 to 1,024. Larger values are refused
       with ``PSLVERR``.
   * - 0x00C
     - ``TICK_DIV``
     - RW
     - 480
     - 15:0 cycles per tick of ``TIME``, 1 or more. 0 is refused with
       ``PSLVERR``.
   * - 0x010
     - ``TIME``
     - RO
     - 0
     - 15:0 tick count, incremented every ``TICK_DIV`` cycles
   * - 0x014
     - ``DEFRAG_TIMEOUT``
     - RW
     - 10,000
     - 15:0 defragmentation timeout in ticks, 0 for none, below 32,768
   * - 0x018
     - ``SLOTS_USED``
     - RO
     - 0
     - 16:0 slots in use
   * - 0x01C
     - ``PAGES_USED``
     - RO
     - 0
     - 12:0 pages in use
   * - 0x020
     - ``SLOTS_PEAK``
     - RO, write clears
     - 0
     - 16:0 highest ``SLOTS_USED`` since reset or the last write
   * - 0x024
     - ``PAGES_PEAK``
     - RO, write clears
     - 0
     - 12:0 highest ``PAGES_USED`` since reset or the last write
   * - 0x028
     - ``INVALID_COUNT``
     - RO
     - 0
     - Invalid records, wrapping at 2^32
   * - 0x02C
     - ``BAR_IGNORED_COUNT``
     - RO
     - 0
     - BlockAckReqs without an agreement, wrapping at 2^32
   * - 0x030
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 ``INVALID``, 1 ``CMD_DONE``, 2 ``NO_SPACE``, 3 ``DEFRAG_ERROR``
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Enable of each ``IRQ_STATUS`` bit
   * - 0x040 + 4t
     - ``REO_TIMEOUT[t]``
     - RW
     - 1,000
     - 15:0 reorder timeout of TID ``t`` in ticks, 0 for none, below 32,768
   * - 0x060
     - ``CMD_ARG``
     - RW
     - 0
     - 9:0 ``STA``, 14:12 ``TID``, 17:16 ``WIN`` (size code as in 3.3),
       31:20 ``SSN``
   * - 0x064
     - ``CMD``
     - WO
     -
     - 1:0 ``OP`` (section 9). Reads return 0.
   * - 0x070
     - ``CNT_SEL``
     - RW
     - 0
     - 9:0 ``STA``, 19:16 ``TIDX`` (0 to 7 a TID, 8 the non-QoS class)
   * - 0x074 to 0x08C
     - ``CNT_*``
     - RO
     - 0
     - Counters of the selected row, in this order: ``RECEIVED``,
       ``DELIVERED``, ``DUPLICATE``, ``OLD``, ``SKIPPED``, ``NO_SPACE``,
       ``DEFRAG_ERROR``
   * - 0x400 + 4i
     - ``STA_EN[i]``
     - RW
     - 0
     - Bit ``j`` enables station ``32i + j``, for ``i`` from 0 to 31

Values above the limits given are refused with ``PSLVERR``. ``o_irq`` is high
while any bit of ``IRQ_STATUS`` is set with its enable, and follows a write of
``IRQ_STATUS`` or ``IRQ_ENABLE`` within 4 cycles.

11. Counters
============

Counters are kept per station for each TID and for the non-QoS class, 32
bits wide and wrapping. ``RECEIVED`` counts every valid MPDU record, each
fragment included. ``DELIVERED``, ``DUPLICATE``, ``OLD``, ``NO_SPACE`` and
``DEFRAG_ERROR`` count the descriptors that leave with that status, and
``SKIPPED`` adds their ``SKIP`` fields, those of ``FLUSHED`` descriptors
included. The row is that of the descriptor's station, and its TID for QoS
data or the non-QoS class otherwise. ``FLUSHED`` descriptors are not counted
otherwise. The counters are cleared by the reset sweep only.

A write of ``CNT_SEL`` takes a copy of the row, which the ``CNT_*`` registers
then read, and completes once the copy is taken. The copy contains every
event whose handshake was at least 16 cycles before the write's completion,
and none whose handshake was after it. The handshake of a ``RECEIVED`` event
is that of the record on its radio's receive port, and the handshake of
every other counter's event is that of the descriptor on the delivery port.
Whether a record counts in ``RECEIVED`` is decided at its handshake by the
checks of section 5.1, the same checks that decide its ``INVALID`` status, so
a write of ``NUM_STA`` or ``STA_EN`` has the same effect on both.

The write completes within 8 cycles when no record was handed over and no
descriptor left the delivery port from 16 cycles before its access phase.
Under more traffic it can wait longer. Events are counted one per cycle for
the records and one per cycle for the descriptors, a copy takes one of those
cycles, and the copy waits while 16 or more record events, or 8 descriptor
events, remain to be counted. A write with ``TIDX`` above 8 or ``STA`` not
below 1,024 is refused with ``PSLVERR``.

12. Performance
===============

The bounds below hold with every port active. The measured values and the
tests that measure them are given in the README.

.. list-table:: Performance bounds
   :header-rows: 1
   :widths: 40 60

   * - Quantity
     - Bound
   * - Record rate
     - One record per cycle in total, one per cycle from one radio alone,
       less the session pipeline cycles taken as follows. The timeout sweep
       takes one cycle in four while a session whose TID has a nonzero
       ``REO_TIMEOUT`` holds frames. Each applied timeout takes one cycle, and
       two more (a find and a time operation) when frames stay held behind
       its run. A window move, BlockAckReq or delete that crosses a page
       other than that of the record that moves the window, a timeout skip
       whose run leaves its page, and the run behind an MPDU at its window
       start that goes on into another page, can run in the step engine. Each takes
       up to 20 cycles, plus one cycle for each record of its own session
       handed over while it runs. Any other window move takes no cycle beyond
       its own record.
   * - Delivery rate
     - One descriptor per cycle, one per three cycles within an MSDU made of
       fragments
   * - BlockAck answer
     - Header within 64 cycles of the query, then one beat per cycle
   * - In-order latency
     - An MPDU at its window start, or of a session without an agreement,
       that is not a fragment, leaves within B cycles of its handshake when
       no release of its session is queued and the host takes every beat,
       whatever other sessions release. B is 32 cycles, plus one cycle for
       each descriptor that leaves at once and leaves the delivery port
       before it, handed over before it or, on another radio, after it,
       that has not left the delivery port when it is handed over, three
       cycles for each such descriptor that belongs to an MSDU made of
       fragments, and three cycles for each reorder timeout applied from 24
       cycles before its handshake until it leaves. When a session whose TID
       has a nonzero ``REO_TIMEOUT`` holds frames at any time between its
       handshake and its departure, the bound is 4B/3 rounded down, plus
       one cycle.
   * - Reorder timeout
     - Section 6.5
   * - Reset sweep
     - 9,300 cycles

13. Order where requests meet
=============================

The table below lists the cases where two requests meet on one session, slot,
page or context, with their outcome.

.. list-table:: Meeting requests
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Records of two radios for one session in the same cycle
     - Order free between the radios (section 5.2). Each radio's
       scoreboard sees its own records at its handshake.
   * - MPDU and BlockAckReq of one radio for one session
     - Processed in the radio's order
   * - A record and a command
     - Ordered by the command write's completion (section 9)
   * - A frame that moves the window onto positions of frames it releases
     - Releases first, then the frame (section 6.1)
   * - A hold on a page whose last frame is released in the same cycle
     - Processed in pipeline order; the page is freed only when its mask
       is empty after both
   * - A query and a record of the same radio in one cycle
     - The record is included in the answer
   * - Timeout expiry and a record that fills the gap
     - Whichever is processed first; the other finds the window moved
   * - Fragment arriving after its context's age reached ``DEFRAG_TIMEOUT``
     - The context is discarded first (section 7, step 1)
   * - Agreement add while a delete of the session is busy
     - Refused with ``PSLVERR``, because one command runs at a time
   * - A query and an agreement delete or station delete of its session
     - A query accepted while the command is busy may be answered from the
       context or with ``NO_CONTEXT``. Later queries get ``NO_CONTEXT``.
