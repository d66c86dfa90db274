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
     - ``make model`` (queue-state model), ``atf_unit``
       (``test_join_leave_race``)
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
     - ``atf_unit`` (``test_twt``)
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
