=====================================
Aoudad-TM Design Review Record
=====================================

1. Scope
========

The architecture was reviewed before design work against the requirements
alone. Each reader worked concrete cases through it, and every fault below
comes with the case that shows it. The plan was changed as the fix column
says, and the last column names the test entry of ``dv/testlist.py`` (with the
cocotb test in parentheses) or the run that covers the case. A test listed in
the README's known issues does not yet cover its case.

2. First review
===============

The findings of the first review are listed below.

.. list-table:: First review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Seed interpolated on 4 bits. Codes 32,768 to 32,831 share one seed
       about 2^-10 off, and one Newton-Raphson step leaves about 3.9 x 2^-22
     - serious
     - Interpolation on all 10 bits below the segment index, minimax base and
       slope per segment
     - ``rcp_recip_exhaustive``
   * - DR-02
     - Failures left in place among released slots pin about 16 dead slots per
       station at 10% loss, so 90% fill is unreachable
     - serious
     - The completion walk compacts failures and unsent retries at a write
       cursor from the queue front and frees the blocks behind it. The gap is
       at most six slots in two blocks
     - ``top_target_throughput``, ``buf_unit`` (``test_random``)
   * - DR-03
     - Sparse retry blocks make a lane chase one link per MPDU, about 0.58 MPDU
       per cycle
     - serious
     - Compaction keeps retries dense, one link read per four MPDUs
     - ``buf_unit`` (``test_rate``), ``top_target_batch``
   * - DR-04
     - Three lanes, a walk and enqueue need 1.16 bank accesses per cycle
     - serious
     - No write per acknowledgement. Slot banks and links split by block parity
     - ``buf_unit`` (``test_rate``), ``top_target_batch``
   * - DR-05
     - A multi-link station staged on three rings loses two open races. A
       deleted station still staged is opened during its flush
     - serious
     - Two candidates per ring, distinct across rings of an AC, offset ring
       starts, busy test-and-set at open, delete fails the open, flush takes
       busy by test-and-set
     - ``top_target_batch``, ``top_plan_cases`` (``shared_stage_*``),
       ``top_corners`` (``delete_queued_and_in_flight``)
   * - DR-06
     - Delete while a descriptor is still in admission. It reaches the queue
       after the flush and is lost
     - serious
     - The flush starts only when admission reports no descriptor of the
       station in flight
     - ``top_corners`` (``delete_queued_and_in_flight``), ``ing_unit``
       (``delete_drain``)
   * - DR-07
     - Batch cut inside the retries. The completion sets the window start past
       queued retries and the queue stalls
     - serious
     - The walk also covers unsent retries, and the window start is the first
       retry left
     - ``bat_unit`` (``retries_cut_then_loss``), ``top_review``
       (``dr07_cut_in_retries``)
   * - DR-08
     - The walk cannot tell which slots a lane skipped as expired and numbers
       the rest wrongly
     - serious
     - Expired frames are skipped only ahead of the first MPDU, and the batch
       record counts them
     - ``top_review`` (``dr08_expiry_in_flight``)
   * - DR-09
     - An empty batch leaves busy set because no completion comes
     - serious
     - Every batch without MPDU is completed locally at once
     - ``top_review`` (``dr09_empty_reasons``)
   * - DR-10
     - A ring join races a lazy leave and the station is never scheduled again
     - serious
     - One ring-update pipeline, the leave rechecks backlog in its write cycle
     - ``make model`` (``ring_update``), ``atf_unit``
       (``same_cycle_updates``)
   * - DR-11
     - With the buffer full of a sleeping station's frames, EAPOL for an awake
       station waits for ever, and drained queues pin their tail blocks
     - serious
     - Aging sweep with a pass far shorter than half the time-stamp wrap, and
       the empty-queue reset frees every block
     - ``top_corners`` (``mgmt_burst_full_buffer``), ``top_review``
       (``dr11_no_pinned_blocks``), ``buf_full``
   * - DR-12
     - A radio mask change leaves the station on the old ring only
     - serious
     - The commit posts joins for backlogged ACs, the walker unlinks stations
       whose mask lost the ring's radio
     - ``top_review`` (``dr12_mask_change``), ``atf_unit``
       (``test_mask_change``)
   * - DR-13
     - A stale, duplicated or post-reset completion acknowledges frames never
       delivered
     - serious
     - Batch tag echoed and checked, zero bitmap beats acknowledge nothing, a
       start SN past the batch is an error
     - ``bat_unit`` (``protocol_errors``), ``top_review``
       (``dr13_bad_completions``), ``top_plan_cases``
       (``cx_repeat_after_empty_batches``)
   * - DR-14
     - Dead slots were in none of the ownership states
     - minor
     - Dead-in-gap state, admission counts free blocks
     - ownership check in every top-level test
   * - DR-15
     - Correction or credit pushes a deficit past its bound
     - minor
     - Credit only for backlogged stations without a batch in flight, both
       updates saturate
     - deficit bound assertion in ``aud_atf``
   * - DR-16
     - TWT start advanced only at walker visits
     - minor
     - Background sweep over all stations
     - ``atf_unit`` (``twt_end``)
   * - DR-17
     - One-MPDU overdraft breaks fairness when an MPDU outlasts weight x quantum
     - minor
     - The specification states the parameter rule (section 7.3)
     - ``top_target_fairness``
   * - DR-18
     - Airtime rounded to 1/16 us misses 0.05% on short batches
     - minor
     - Eight further fraction bits in airtime and deficits
     - ``rcp_unit`` (``airtime_accuracy``), ``top_target_airtime``

3. Second review
================

A second reading of the plan raised the cases below. Each was settled in the
specification before the units were written.

.. list-table:: Second review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-19
     - A station staged for a radio that stops requesting is never offered to
       its other radios of the same AC
     - serious
     - A ring may stage a station held by another ring of its AC once it has
       passed every station without finding another eligible one. The open's
       test-and-set decides
     - ``top_plan_cases`` (``shared_stage_*``)
   * - DR-20
     - Per-visit credit lets a slow station take a whole quantum per round
       while a fast one cannot spend its credit, so 3% fairness fails
     - serious
     - Deficit round robin in rounds. Stations with credit are served again
       without new credit, and credit is added once per round
     - ``atf_fairness``, ``top_plan_cases_fairness``,
       ``top_target_fairness``
   * - DR-21
     - An expired retry leaves a hole in the client's reorder window and no
       BlockAckReq is sent
     - serious
     - A release without acknowledgement of a frame that had a sequence number
       queues one BlockAckReq with the new window start
     - ``top_plan_cases`` (``expired_retry_bar_lane``,
       ``expired_retry_bar_sweep``)
   * - DR-22
     - A matching completion with a bad start SN leaves busy set for ever
     - serious
     - Processed as a completion without bitmap, with the error status set
     - ``bat_unit`` (``protocol_errors``), ``top_plan_cases``
       (``bad_start_sn``)
   * - DR-23
     - A management frame at the head stops expiry of the data behind it,
       which looks fresh after the time stamp wraps
     - serious
     - The aging sweep marks overdue data frames anywhere in the queue with a
       sticky bit
     - ``top_plan_cases`` (``eapol_ahead_of_expired_data``),
       ``agg_unit`` (``test_sweep``)
   * - DR-24
     - Skipping up to 64 expired frames ahead of the first MPDU breaks the
       40-cycle start
     - serious
     - A lane skips expired frames only among the first four. If all are
       expired it releases them and tries its next candidate, and the sweep
       releases longer expired runs
     - ``top_plan_latency`` (known issue), ``top_target_batch``

4. Review of the scheduling revision
====================================

The ring walker, which passed over stations that could not be served, was
replaced by rings that link only servable stations. The revised plan was
reviewed once more against the requirements and the whole plan, and the
findings below were settled before the new scheduler was written. Where a
row differs from an earlier one, the later row holds. DR-05, DR-08, DR-10,
DR-12, DR-19 and DR-24 are superseded in this way.

.. list-table:: Scheduling revision findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV-01
     - A weight-4 station whose batches are cut by its window is the last of
       its round. Taking it empties the current list and the lists swap, and
       it comes back with a positive deficit into a round that never credits
       it. It gets 14% of airtime against a 57% share
     - serious
     - Each ring counts rounds and each station records the round of its last
       credit. A station credited for an earlier round is credited for the
       current one before it is placed
     - ``top_sched_rv01``, ``atf_unit`` (``last_of_round_credit``), ``atf_fairness``
   * - RV-02
     - A two-radio station in the next list of ring (0, BE) is taken by radio
       1, leaves ring 0 while busy, and after its completion is placed in the
       current list with new credit. Each radio-1 batch gives it another
       round of radio-0 credit
     - serious
     - The credit round decides the list. A station credited for the next
       round returns to the next list without credit
     - ``top_sched_rv02``, ``atf_unit`` (``two_radio_take``)
   * - RV-03
     - A broadcast TWT group at the front of a ring ends its period at once.
       Presented candidates are withdrawn two at a time and the rest only
       when the TWT sweep reaches them, so a station behind them waits a
       sweep pass. Many heads expiring on one tick do the same
     - serious
     - The TWT sweep and the aging sweep mark stations pending a lead time
       (64 us) before a period end or a head expiry, and a presented
       candidate that fails its check is unlinked at once. The list RAMs are
       split by ring
     - ``top_plan_latency`` (``twt_group_end``, ``heads_256_one_tick``, ``tick_before_request``), ``atf_unit`` (``head_expiry``, ``twt_end``)
   * - RV-04
     - A queue holds one data frame. A lane opens it, an enqueue writes a
       management frame behind it, and the lane takes the data frame. The
       commit moves the send pointer to a frame it never read and keeps the
       old time stamp, so the queue is withheld for good once that stamp
       passes the lifetime
     - serious
     - The head time stamps are exact after every operation. The buffer
       records the stamp of the frame that an open batch will leave at the
       send pointer
     - ``top_sched_rv04``, ``buf_unit`` (``test_enqueue_behind_batch``)
   * - RV-05
     - A taken station had no state of its own. A swap after the take and a
       busy event then unlink it with stale links, cutting off the new
       current list, or batch close links it a second time
     - serious
     - A taken state per ring, which the ring-update pipeline neither links
       nor unlinks. Batch close clears it and marks the station pending, so
       one pipeline makes every link
     - ``top_sched_rv05``, ``atf_unit`` (``take_swap_busy_race``), ``make model`` (``ring_update``)
   * - RV-06
     - The presented TID was chosen with the expiry test, but the lane chose
       again by backlog and busy alone and could open a TID whose head had
       expired
     - minor
     - The lane opens the station-TID it was presented
     - ``top_plan_latency`` (``expired_head_latency``), ``agg_unit``
   * - RV-07
     - Plan text from before the revision still described joins posted by a
       mask commit, the walker unlinking stations, the reason for expired
       heads and an expired prefix in a lane's batch record
     - minor
     - Text brought in line. Lanes release no expired frame, so that reason
       and that count go
     - Specification text, ``doc/interface.rst`` sections 5 and 7

5. Review of the receive engine plan
====================================

The plan of Aoudad-RX was reviewed before its design work by two readers, one
on ordinary operation and budgets and one on limits, errors and mode changes.
Findings that both made are merged. Their findings are listed below, with the
test entry of ``dv/rx_testlist.py`` or ``dv/rx_testlist_targets.py`` that
covers each.

.. list-table:: Receive engine plan findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RX-01
     - A release entry named page positions and the output unit read their
       slot numbers later. At a window of 1,024 a frame that moves the window
       lands on a just-released position and overwrites its slot number, so
       one descriptor is lost and another leaves twice. Two entries on one
       page both see an empty mask and free the page twice.
     - serious
     - The release step reads the slot numbers it releases and carries them
       in the entry, and the step that empties a page unmaps and frees it
     - ``rx_review_rx01``
   * - RX-02
     - With 10% loss and A-MPDUs of 64, about three quarters of the frames
       after the first loss wait for the session's next A-MPDU. With 1,024
       sessions taking turns about 50,000 frames are held against 16,384
       slots, and two thirds are dropped for lack of space.
     - serious
     - 32,768 slots and 4,096 pages, and a throughput target whose setting
       states that 64 sessions receive at once on each radio
     - ``rx_target_throughput``, ``rx_review_rx02``
   * - RX-03
     - Direct deliveries queued behind release entries of other sessions in
       one output queue, so an in-order frame waited behind a 63-frame
       release or about 1,000 cycles behind a window move at 1,024
     - serious
     - Separate direct and release queues, and a direct entry waits only for
       release entries of its own session
     - ``rx_target_latency``, ``rx_review_rx03``
   * - RX-04
     - A BlockAck query entered the session pipeline behind the MPDUs of its
       PPDU. With the delivery port stalled the pipeline stops, and no answer
       comes within SIFS.
     - serious
     - Per-radio scoreboards with partial state, updated at the input
       handshake, answer queries on their own port
     - ``rx_target_answer``, ``rx_review_rx04``
   * - RX-05
     - A window move released every held position below the new start. In
       the modulo-1,024 page map a frame held at the top of the new window
       has a lower position and was released with the old ones, and the
       moving frame takes the position of a frame the move releases.
     - serious
     - Positions are selected by the sequence number recovered from the
       window start, and the release steps complete before the moving frame
       is held
     - ``rx_review_rx05``
   * - RX-06
     - Under an agreement the Ack of fragment 1 is lost and the originator
       sends it again. The copy broke the order check, so the context and all
       its fragments were discarded and the MSDU never entered the window.
     - serious
     - A fragment with retry set that repeats the context's last sequence
       and fragment number leaves as a duplicate, and the context stays open
     - ``rx_review_rx06``
   * - RX-07
     - A reset in mid-traffic restarted the free lists but left stale
       agreements, held counts and pages in the session state, page maps,
       station table and duplicate cache, so the first MPDU after reset
       released descriptors that the host had already reclaimed
     - serious
     - Every unit clears its tables with an address sweep after reset while
       every port holds ready low, and an agreement add clears the page map
       and held count
     - ``rx_review_rx07``
   * - RX-08
     - One reorder time per session. With one gap at time 0 and another at
       0.9 T, skipping the first either skips the second 0.1 T after it
       opened, so its retry is dropped as old, or makes older frames wait
       almost 2 T.
     - serious
     - Each held frame keeps its arrival time, and the timeout follows the
       first frame held behind the gap at the window start
     - ``rx_review_rx08``
