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
and one page at its handshake when ``free_slots`` minus the slots reserved and
``free_pages`` minus the pages reserved both exceed the reservations of that
cycle. The record then carries ``resv``. The unit that disposes of a record
pulses the matching ``*_resv_rel`` once for each reservation. A unit that
takes a slot or page from the store releases the reservation in the same
cycle as the take, so that the free count and the reserved count change on
the same edge. The fragment unit releases the slot reservation of each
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
