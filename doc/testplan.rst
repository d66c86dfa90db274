.. ============================================================================
.. testplan.rst  Features, cases and their tests and cover points
.. ============================================================================

=====================================
Aoudad-TM Test Plan
=====================================

1. Verification environment
===========================

Every unit has its own cocotb testbench with a reference model, and the top
level is tested through the ports of ``aud_top`` from ``dv/top``. Expected
values come from the models in ``dv/model`` and ``dv/unit``. The tests are
the entries of ``dv/testlist.py``, named below with the cocotb test in
parentheses where one entry runs several.

An entry may carry a known issue: a reason (``known_issue``) and a pattern
(``known_failure``) of the one failure message it waives. The mark waives a
run only when every failed check's message, as ``results.xml`` records it,
matches the pattern. Each such test checks its waived figure last, after its
checks of ownership, order, statuses, TWT, expiry and the model, so those
have passed before it. A time-out, a simulator error, missing results, a
build error, an RTL assertion charged to the test (``tools/sim`` adds it as a
failure of its own) or any other failed check fails ``make test``, as does a
mark without a pattern.

Functional coverage is measured by the cover points of ``dv/cover``, which
are bound into the design by ``dv/top/tb_aud_top.f`` and so run in every
top-level test. ``make coverage`` counts their hits in the coverage data of
the line-coverage simulator and fails when a point is not hit (see
``doc/coverage.rst``). The points watch the ports wherever a port shows the
event. Register writes are decoded at the APB port into a copy of the staged
and committed station entries, so that a point can tell the window size,
sleep state, radio mask and service period of a station.

2. Cover points
===============

2.1 Points at the ports
-----------------------

The points below are decided from the ports of ``aud_top`` alone, in
``dv/cover/aud_cover.sv``.

=========================  ===================================================
Point                      Event
=========================  ===================================================
``c_empty_no_station``     Empty batch with reason ``NO_STATION``
``c_empty_txop_short``     Empty batch with reason ``TXOP_SHORT``
``c_empty_disabled``       Empty batch with reason ``DISABLED``
``c_status_ok``            Completion record with status ``OK``
``c_status_dropped``       Completion record with status ``DROPPED``
``c_status_invalid``       Completion record with status ``INVALID``
``c_status_expired``       Completion record with status ``EXPIRED``
``c_status_retry_limit``   Completion record with status ``RETRY_LIMIT``
``c_status_flushed``       Completion record with status ``FLUSHED``
``c_batch_one``            Batch of exactly one MPDU
``c_batch_1024``           Batch of 1,024 MPDUs
``c_win_64_wrap``          Batch whose sequence numbers wrap from 4,095 to 0,
                           on a queue with a window of 64
``c_win_256_wrap``         The same with a window of 256
``c_win_1024_wrap``        The same with a window of 1,024
``c_retry_limit_bar``      ``RETRY_LIMIT`` record and a BlockAckReq request
                           for the same station and TID within 1,024 cycles
``c_ba_zero_beats``        Matching completion with no bitmap beat
``c_ba_16_beats``          Matching completion with 16 bitmap beats
``c_delete_busy``          Accepted delete of a station with a batch in flight
                           and more frames held than the batches in flight
                           carry
``c_rate_in_flight``       Rate update for a station and radio between the
                           last MPDU of a batch and its completion
``c_sleep_failures``       Matching completion of a sleeping station with
                           fewer acknowledgements than MPDUs in the batch
``c_mask_in_flight``       Commit that changes the radio mask of a station
                           with a batch in flight
``c_commit_race``          Batch with MPDUs for a station whose commit came
                           less than 16 cycles before the request handshake,
                           or after it
``c_apb_first_cycle``      APB access (``i_psel`` high) in the first cycle
                           after reset
=========================  ===================================================

2.2 Points that use internal signals
------------------------------------

The points below need a signal that no port shows, as given in the last
column.

=========================  ==========================  =====================================
Point                      Event                       Internal signal and reason
=========================  ==========================  =====================================
``c_err_beats``            Protocol error of a         ``evt_proto_err`` of ``aud_top``,
                           completion whose beat       because the error shows at the
                           count disagrees with its    ports only as an interrupt status
                           header                      bit read over APB
``c_err_tag``              Protocol error of a         Same as above
                           completion that matches
                           no batch in flight
``c_err_start_sn``         Protocol error of a         Same as above
                           well-formed, matching
                           completion (start
                           sequence number past the
                           batch)
``c_mgmt_headroom``        Management or EAPOL frame   ``free_blocks`` of ``aud_top``,
                           taken while the free        because ``FREE_BLOCKS`` is seen
                           blocks are at or below      only when the testbench reads it
                           ``HEADROOM``
``c_mgmt_full``            Management or EAPOL frame   Same as above
                           held at the ingress with
                           no free block
``c_twt_start``            Service period of the last  ``now_us`` of ``aud_top``, because
                           station given one starts    ``NOW_US`` is seen only when read
                           while it holds frames
``c_twt_end``              That period ends while      Same as above
                           the station holds frames
``c_stop_window``          Batch with MPDUs stopped    Decision stage of each lane in
                           by the window               ``aud_agg_stream`` (bound from
                                                       ``dv/cover/aud_cover_stream.sv``),
                                                       because the limit that ended a
                                                       batch depends on queue contents,
                                                       deficit and rate
``c_stop_bytes_limit``     Stopped by the station      Same as above
                           byte limit
``c_stop_mpdus``           Stopped by the station      Same as above
                           MPDU limit
``c_stop_budget``          Stopped by the byte budget  Same as above
                           of the TXOP and deficit
``c_stop_expired``         Stopped by an expired       Same as above
                           frame after the first MPDU
``c_stop_end``             Stopped at the last frame   Same as above
                           of the queue
=========================  ==========================  =====================================

3. Features
===========

The features of the interface specification are listed below with the tests
that check them and their cover points.

=============================  ==============================================  ==========================
Feature (section)              Tests                                           Cover points
=============================  ==============================================  ==========================
Validation (4.1)               ``ing_unit`` (``validation``), ``top_random``   ``c_status_invalid``
                               (``random_errors``)
TID to AC (4.2)                ``ing_unit``, ``top_random``
Tail drop (4.3)                ``ing_unit`` (``threshold``),                   ``c_status_dropped``
                               ``top_target_throughput``, ``top_registers``
                               (``counters_against_model``)
Lossless class (4.3)           ``ing_unit`` (``lossless_class``),              ``c_mgmt_headroom``,
                               ``top_corners`` (``mgmt_burst_full_buffer``)    ``c_mgmt_full``
Queue order (5.1)              ``top_random``, ``bat_unit`` (``sn_wrap``),     ``c_win_64_wrap``,
                               ``top_corners`` (``sn_wrap``)                   ``c_win_256_wrap``,
                                                                               ``c_win_1024_wrap``
Batch building (5.2)           ``agg_unit`` (``test_directed``,                ``c_stop_*``,
                               ``test_random``), ``top_target_batch``,         ``c_batch_one``,
                               ``top_review`` (``dr07_cut_in_retries``)        ``c_batch_1024``
Empty batches (3.3, 5.2)       ``top_review`` (``dr09_empty_reasons``),        ``c_empty_*``
                               ``agg_unit`` (``test_directed``)
Lifetime, aging sweep (5.3)    ``agg_unit`` (``test_sweep``), ``top_review``   ``c_status_expired``,
                               (``dr08_expiry_in_flight``),                    ``c_stop_expired``,
                               ``top_plan_cases``
                               (``eapol_ahead_of_expired_data``),
                               ``agg_unit`` (``test_sweep_skip_storm``,
                               ``test_sweep_post_turns``,
                               ``test_sweep_pass_posted``),
                               ``top_stress_directed``
                               (``marked_heads_against_expired_queue``)
Batch tag (5.4)                ``top_plan_cases``
                               (``cx_repeat_after_empty_batches``),
                               ``top_reset`` (``reset_mid_traffic``)
Frame results (6.2)            ``bat_unit`` (``complete_and_window``),         ``c_status_ok``,
                               ``top_random``, ``top_completion_rate``         ``c_ba_zero_beats``,
                                                                               ``c_ba_16_beats``
Window start (6.3)             ``bat_unit`` (``retries_cut_then_loss``),
                               ``top_review`` (``dr07_cut_in_retries``)
BlockAckReq (6.4)              ``bat_unit`` (``retry_limit_and_bar``),         ``c_retry_limit_bar``,
                               ``bat_bar_waiting``, ``top_plan_cases``         ``c_status_retry_limit``
                               (``expired_retry_bar_lane``,
                               ``expired_retry_bar_sweep``),
                               ``top_stress_directed``
                               (``retry_limit_raised_at_completion``,
                               ``retry_limit_raised_with_requests_waiting``),
                               ``top_stress_bar_after_delete``,
                               ``top_defect_bar_deferred``
Airtime correction (6.5)       ``rcp_unit`` (``airtime_accuracy``),            ``c_rate_in_flight``
                               ``top_target_airtime``, ``top_corners``
                               (``rate_update_in_flight``)
Rings, deficits (7.1, 7.2)     ``atf_unit``, ``atf_mutants``,
                               ``top_sched_deficit_loss``,
                               ``top_fair_deploy_burst``
Fairness (7.3)                 ``atf_fairness``, ``top_plan_cases_fairness``,
                               ``top_target_fairness``,
                               ``top_sched_out_at_close``,
                               ``top_fair_deploy_paced``
Candidate order (7.4)          ``top_plan_cases`` (``shared_stage_*``),
                               ``top_target_batch``, ``top_stress_held_walk``
Station commits (8.1)          ``csr_regs``                                    ``c_commit_race``
                               (``test_ac_and_station_commits``),
                               ``top_registers`` (``commit_mid_batch``)
Sleep (8.2)                    ``top_corners`` (``sleep_with_failures``),      ``c_sleep_failures``
                               ``atf_unit`` (``test_sleep_delete``,
                               ``commit_withdraws_candidate``)
TWT (8.3)                      ``atf_unit`` (``test_twt``), ``atf_mutants``    ``c_twt_start``,
                               (``twt_candidate_held``)                        ``c_twt_end``
Radio mask (8.4)               ``atf_unit`` (``test_mask_change``),            ``c_mask_in_flight``
                               ``top_review`` (``dr12_mask_change``)
Rate update (8.5)              ``rcp_unit`` (``rate_updates``),                ``c_rate_in_flight``
                               ``top_corners`` (``rate_update_in_flight``)
Delete (8.6)                   ``top_corners``                                 ``c_status_flushed``,
                               (``delete_queued_and_in_flight``),              ``c_delete_busy``
                               ``bat_unit`` (``delete_in_flight``),
                               ``ing_unit`` (``delete_drain``),
                               ``top_stress_delete_traffic``
Reciprocal (9.1)               ``rcp_recip_exhaustive``
Airtime estimate (9.2)         ``rcp_unit`` (``airtime_accuracy``),
                               ``top_target_airtime``
Register access (10.1, 10.2)   ``top_registers``                               ``c_apb_first_cycle``
                               (``apb_errors_no_side_effect``),
                               ``top_smoke`` (``register_rules``),
                               ``csr_regs``
Counters (10.5)                ``top_registers``
                               (``counters_against_model``),
                               ``csr_regs`` (``test_counters``)
TIM (10.6)                     ``top_registers`` (``tim_against_model``),
                               ``top_sched_events_toggle``
Time base (10.7)               ``csr_regs`` (``test_tim_irq_timebase``)
Reset (12)                     ``top_reset``, every ``*_random_init`` entry    ``c_apb_first_cycle``
Throughput and latency (13)    ``top_target_throughput``,                      ``c_batch_one``,
                               ``top_target_batch``, ``top_plan_latency``      ``c_batch_1024``
=============================  ==============================================  ==========================

4. Corner cases
===============

The corner cases below are those that the specification names or that sit
at a limit of a field or a table.

==============================================  ======================================  =======================
Case                                            Tests                                   Cover points
==============================================  ======================================  =======================
SN wrap under a window of 1,024 with loss       ``top_corners`` (``sn_wrap``),          ``c_win_1024_wrap``
                                                ``bat_unit`` (``sn_wrap``)
SN wrap under windows of 64 and 256             Not yet tested at the top level         ``c_win_64_wrap``,
                                                                                        ``c_win_256_wrap``
Batches of 1 and of 1,024 MPDUs                 ``top_target_batch``                    ``c_batch_one``,
                                                                                        ``c_batch_1024``
Completion with no bitmap beat and with 16      ``bat_unit``                            ``c_ba_zero_beats``,
                                                (``complete_and_window``),              ``c_ba_16_beats``
                                                ``top_random``
Retry limit followed by a BlockAckReq           ``bat_unit``                            ``c_retry_limit_bar``
                                                (``retry_limit_and_bar``),
                                                ``top_plan_cases``
                                                (``bad_start_sn_retry_limit``)
Management frame in headroom, held when full    ``top_corners``                         ``c_mgmt_headroom``,
                                                (``mgmt_burst_full_buffer``)            ``c_mgmt_full``
Rate update between estimate and completion     ``top_corners``                         ``c_rate_in_flight``
                                                (``rate_update_in_flight``)
Sleep with failures put back                    ``top_corners``                         ``c_sleep_failures``
                                                (``sleep_with_failures``)
Service period start and end                    ``atf_unit`` (``test_twt``)             ``c_twt_start``,
                                                                                        ``c_twt_end``
Radio mask change with a batch in flight        ``top_review`` (``dr12_mask_change``)   ``c_mask_in_flight``
Station commit racing a batch open              ``top_registers``                       ``c_commit_race``
                                                (``commit_mid_batch``)
Delete with frames queued and in flight         ``top_corners``                         ``c_delete_busy``
                                                (``delete_queued_and_in_flight``)
Delete while the host sends to the station      ``top_stress_delete_traffic``
APB access in the first cycle after reset       ``top_reset`` (``access_first_cycle``)  ``c_apb_first_cycle``
Repeated completion after 255 empty batches     ``top_plan_cases``
                                                (``cx_repeat_after_empty_batches``)
Two enqueues to an empty queue 2 cycles apart   ``top_plan_cases``
                                                (``cx_enqueue_two_behind``)
Enqueue close to the relink of a drained queue  ``top_plan_cases``
                                                (``cx_relink_race``)
Completion 20,000 cycles ahead of its record    ``bat_unit`` (``record_held_back``),
                                                ``bat_mutants``
                                                (``record_trails_completion``)
Failed completion behind a walk held by egress  ``top_stress_held_walk``
Overlapped completions, then a bounded drain    ``top_stress_eager_drain_seed1``,
                                                ``top_stress_eager_drain_seed2``,
                                                ``top_stress_eager_drain_seed3``
Two lanes skipping marked heads close together  ``agg_unit``
                                                (``test_sweep_skip_pair``)
Forced sweep visit whose open is refused        ``agg_unit``
                                                (``test_sweep_skip_refused``)
==============================================  ======================================  =======================

5. Error cases
==============

The error cases below are answered by a status, an interrupt bit or a
refused register access.

==============================================  ======================================  =======================
Case                                            Tests                                   Cover points
==============================================  ======================================  =======================
Beat count that disagrees with the header       ``bat_unit`` (``protocol_errors``),     ``c_err_beats``
                                                ``top_review``
                                                (``dr13_bad_completions``)
Stale, repeated or wrong-tag completion         ``bat_unit`` (``protocol_errors``),     ``c_err_tag``
                                                ``top_review``
                                                (``dr13_bad_completions``),
                                                ``top_random`` (``random_errors``)
Start sequence number past the batch            ``top_plan_cases`` (``bad_start_sn``)   ``c_err_start_sn``
Invalid descriptor                              ``ing_unit`` (``validation``),          ``c_status_invalid``
                                                ``top_random`` (``random_errors``)
Rate update with a code below 4 or radio 3      ``rcp_unit`` (``rate_updates``)
Refused register access or command              ``top_registers``
                                                (``apb_errors_no_side_effect``),
                                                ``csr_regs``
                                                (``test_reset_values_and_errors``)
Enable or second delete while a delete runs     ``top_registers``
                                                (``apb_errors_no_side_effect``)
==============================================  ======================================  =======================

6. Review findings
==================

The findings of ``doc/design_review.rst`` are listed below with the tests
that cover them and the cover points that show the case was reached.

=======  ==============================================  ===================================
ID       Tests                                           Cover points
=======  ==============================================  ===================================
DR-01    ``rcp_recip_exhaustive``
DR-02    ``top_target_throughput``, ``buf_unit``
         (``test_random``)
DR-03    ``buf_unit`` (``test_rate``),
         ``top_target_batch``
DR-04    ``buf_unit`` (``test_rate``),
         ``top_target_batch``
DR-05    ``top_target_batch``, ``top_plan_cases``        ``c_delete_busy``
         (``shared_stage_*``), ``top_corners``
         (``delete_queued_and_in_flight``)
DR-06    ``top_corners``                                 ``c_delete_busy``, ``c_status_flushed``
         (``delete_queued_and_in_flight``),
         ``ing_unit`` (``delete_drain``)
DR-07    ``bat_unit`` (``retries_cut_then_loss``),       ``c_stop_mpdus``
         ``top_review`` (``dr07_cut_in_retries``)
DR-08    ``top_review`` (``dr08_expiry_in_flight``)      ``c_stop_expired``
DR-09    ``top_review`` (``dr09_empty_reasons``)         ``c_empty_*``
DR-10    ``atf_unit`` (``same_cycle_updates``)
DR-11    ``top_corners`` (``mgmt_burst_full_buffer``),   ``c_mgmt_full``
         ``top_review`` (``dr11_no_pinned_blocks``),
         ``buf_full``
DR-12    ``top_review`` (``dr12_mask_change``),          ``c_mask_in_flight``
         ``atf_unit`` (``test_mask_change``)
DR-13    ``bat_unit`` (``protocol_errors``),             ``c_err_beats``, ``c_err_tag``,
         ``top_review`` (``dr13_bad_completions``),      ``c_ba_zero_beats``
         ``top_plan_cases``
         (``cx_repeat_after_empty_batches``)
DR-14    Ownership check in every top-level test
DR-15    Deficit bound assertion in ``aud_atf``
DR-16    ``atf_unit`` (``test_twt``)                     ``c_twt_start``, ``c_twt_end``
DR-17    ``top_target_fairness``
DR-18    ``rcp_unit`` (``airtime_accuracy``),
         ``top_target_airtime``
DR-19    ``top_plan_cases`` (``shared_stage_*``)
DR-20    ``atf_fairness``, ``top_plan_cases_fairness``,
         ``top_target_fairness``
DR-21    ``top_plan_cases``                              ``c_retry_limit_bar``
         (``expired_retry_bar_lane``,
         ``expired_retry_bar_sweep``)
DR-22    ``bat_unit`` (``protocol_errors``),             ``c_err_start_sn``
         ``top_plan_cases`` (``bad_start_sn``)
DR-23    ``top_plan_cases``                              ``c_status_expired``
         (``eapol_ahead_of_expired_data``),
         ``agg_unit`` (``test_sweep``)
DR-24    ``top_plan_latency``, ``top_target_batch``
RV-01    ``top_sched_rv01``, ``atf_unit``
         (``last_of_round_credit``), ``atf_fairness``
RV-02    ``top_sched_rv02``, ``atf_unit``
         (``two_radio_take``)
RV-03    ``top_plan_latency`` (``twt_group_end``,        ``c_twt_end``
         ``heads_256_one_tick``,
         ``tick_before_request``)
RV-04    ``top_sched_rv04``, ``buf_unit``
         (``test_enqueue_behind_batch``)
RV-05    ``top_sched_rv05``, ``atf_unit``
         (``take_swap_busy_race``)
RV-06    ``top_plan_latency``
         (``expired_head_latency``)
RV-07    Specification text
=======  ==============================================  ===================================

7. Points left out
==================

One reason has no cover point, because no request can reach it. The first
frame of a batch is the queue's first retry, whose sequence number is the
window start, or with no retry its next new frame, whose number is
``next_sn`` and equal to the window start. Its offset from the window start
is therefore 0 and always inside the window, so ``WINDOW`` is never the reason
of an empty batch. The lane keeps the check, and the reason code stays
defined.

8. Rules at their limits
========================

The rules below are checked by ``dv/top/test_top_spec.py`` against the figures
of the interface specification, one test list entry per group. Every test of
the file also checks the stream rules at every port in every cycle: ``valid``
and data held until the transfer, ``o_egr_tlast`` high on every record,
reserved fields zero in records and batch headers, ``sn`` zero when
``sn_valid`` is clear, ``o_req_ready`` low from a request to the last beat
of its batch, and ``o_pready`` high in every APB access phase outside reset.

=============================  ==============  ==================================================
Entry                          Sections        Rules and expected values
=============================  ==============  ==================================================
``top_spec_streams``           2.1, 3, 5.2     Stream rules under random stalls on every
                                               stream, with drops, invalid descriptors, loss
                                               and BlockAckReq requests
``top_spec_limits``            5.2, 6.3        Batches of exactly 1, 64, 256 and 1,024 MPDUs
                                               at the MPDU limit and each window size, the
                                               byte limit at equality and 1 byte below it,
                                               ``TXOP_SHORT`` for a head frame over the byte
                                               limit, a retry at the window start holding back
                                               every newer frame of a window of 64
``top_spec_budget``            3.7, 5.2, 8.5   ``B1`` at equality and 1 byte below at codes 4,
                                               24 (reset value) and 65,535, ``TXOP_LIMIT``
                                               below the request, updates with code 3 and
                                               radio 3 changing no rate, an update for a
                                               station above ``NUM_STA`` stored
``top_spec_counters``          4.3, 8.6,       Enqueued and dropped counts 32 cycles after the
                               10.5            handshake, airtime past 2^32 in ``CNT_AIR_HI``,
                                               counts kept by a delete, invalid descriptors
                                               counted nowhere, ``CLEAR``
``top_spec_counter_race``      10.5, 11        ``SNAPSHOT`` and ``CLEAR`` at 0 to 40 cycles
                                               after an admission, increment kept
``top_spec_retry``             3.2, 6.2, 6.4   Retry limit 1 (``RETRY_LIMIT`` with retry 1 and
                                               a BlockAckReq request) and 15 (``RETRY_LIMIT``
                                               with 15, ``OK`` with 14)
``top_spec_bar``               6.4             Two requests held per radio while
                                               ``i_bar_ready`` is low, the third issued once the
                                               radio has room (section 6.4 as mended), none
                                               after its queue's next completion
``top_spec_delete``            6.3, 8.6        Descriptors 4 cycles or more after the delete
                                               ``INVALID``, earlier ones ``FLUSHED``,
                                               ``NO_STATION`` 16 cycles after it, SNs and window
                                               start from 0 after re-enable
``top_spec_stations``          4.1, 10.6       ``NUM_STA`` of 1, the entry of a station above
                                               ``NUM_STA`` kept, station 1,023 in TIM word 31 of
                                               radio 2
``top_spec_validation``        4.1             Lengths 1 and 11,454 against 0 and 11,455, every
                                               class, a station at ``NUM_STA``, a disabled
                                               station
``top_spec_registers``         10.2 to 10.4    Plain, AC and staging registers at full width
                                               and at 1, station commits at the edges of the
                                               refusal rules
``top_spec_timebase``          10.2, 10.7      ``NOW_US`` at ``TICK_DIV`` 1,023 and 1 with the
                                               count kept, ``IRQ_STATUS`` cleared bit by bit and
                                               ``o_irq``
``top_spec_blocks``            4.3             At most ceil(n / 4) + 3 blocks for a queue of n
                                               after losses of every second, third or fourth
                                               frame, and none once the queue is empty
``top_spec_sweep``             5.3, 8.2, 10.6  Frames of a sleeping station ``EXPIRED``
                                               within one missed pass and one pass per 64
                                               frames (16 x ``NUM_STA`` + 64 + 2 per frame
                                               each), its TIM bit cleared within the settle
                                               bound of the last record
``top_spec_sweep_traffic``     5.3, 8.2, 10.6  The same while another station is served on
                                               the same radio
``top_spec_tail_drop``         4.3             Exactly 9 and 19 of a burst of 40 admitted
                                               with ``F - H`` of 576 to 639 at ``ALPHA`` -8 and
                                               -7, the rest ``DROPPED`` and counted
``top_spec_bounds``            8.1, 8.5, 8.6   Requests exactly 16 cycles after a station
                                               commit, an AC commit and a delete, and 64
                                               cycles after a rate update, see the new values
``top_spec_enable``            8.1             Descriptors 16 cycles or more after an enable
                                               commit valid, after a disable ``INVALID``
``top_spec_linking``           5.2, 7.4, 7.6   A request 64 + 4 x ``NUM_STA`` + 64 + 8 cycles
                                               after an enqueue (``NUM_STA`` 16 and 1,024), and
                                               4 x ``NUM_STA`` + 64 + 8 after a radio added to
                                               the mask or a wake, gets a batch
``top_spec_linking_load``      7.6, 10.6       The same for an enqueue that follows 1,000
                                               enqueues to sleeping stations, with their 1,000
                                               TIM bits set
``top_spec_ingress``           2.1, 3.1        Descriptors in frames of 4 beats with
                                               ``i_ing_tlast`` low inside, and with every
                                               reserved bit set, each admitted and sent
``top_spec_egress_hold``       4.1, 4.3        With ``i_egr_tready`` low, ``INVALID`` and
                                               ``DROPPED`` records fill the egress side until
                                               a descriptor waits 200 cycles. With as many
                                               waiting, a management and an EAPOL descriptor
                                               are each taken within 2 cycles of the offer
                                               (one to decide, one of the two-cycle pace) and
                                               a further invalid one is held. With ``INVALID``
                                               records of management and EAPOL descriptors
                                               waiting, a hold is allowed. After each release
                                               the ingress takes its next descriptor within 16
                                               cycles, a chosen allowance, because the
                                               specification gives none. Every record comes
                                               back once with its expected status, and the
                                               lossless frames are sent on request
``top_spec_egress_admit``      4.1, 4.3        With ``i_egr_tready`` low, ``INVALID`` and
                                               ``DROPPED`` fill records alternate with
                                               management, EAPOL and admitted data
                                               descriptors at ``F`` far above 0. Each
                                               management and EAPOL descriptor is taken
                                               within 2 cycles. The wait of admitted data is
                                               reported and not judged
``top_spec_egress_counters``   4.3, 10.5       Counter snapshots and clears race the
                                               increments of descriptors taken while the port
                                               is held. Each snapshot holds every event more
                                               than 32 cycles before it, and after the drain
                                               every counter is exact
``top_spec_egress_reset``      4.3, 12         A reset with records waiting at the held port.
                                               A management descriptor offered from the first
                                               cycle after it is taken only after the sweep,
                                               within 12,288 cycles, and comes back
                                               ``INVALID``. No record from before the reset
                                               leaves
``top_spec_egress_mgmt_wait``  4.1, 4.3        ``NUM_STA`` 16, station 1 enabled on radio 0
                                               with weight 1 and rate code 4,000. In trial
                                               k (1 to 11) the port is held, k ``INVALID``
                                               data descriptors of station 15 are offered
                                               back to back and a management descriptor of
                                               station 1 follows in the next cycle. The port
                                               is released 300 cycles after the last first
                                               offer and every record drained. The
                                               management descriptor must be taken within 2
                                               cycles of its offer in every trial, the bound
                                               of ``top_spec_egress_hold``, because it is
                                               valid, a block is free and the enqueue path
                                               is empty. An ``INVALID`` descriptor may be
                                               held
``top_spec_twt``               7.6, 8.3        No batch before a start in the future, first
                                               batch within 8 x ``NUM_STA`` + 64 cycles of each
                                               start, none from the lead end to the next start,
                                               none for a period under ``LEAD_US``, a start 20
                                               intervals back across the 32-bit wrap
=============================  ==============  ==================================================

The specification gives no bound from an ``IRQ_ENABLE`` or ``IRQ_STATUS``
write to ``o_irq``. The block takes 3 cycles, and the test samples ``o_irq`` 8
cycles after the access.

9. Throughput target
====================

``top_target_throughput`` measures target (a) with radios paced against the
dequeue count: the buffer filled to 90%, one descriptor offered every four
cycles for 40,000 cycles over the 1,024 stations, the three radios asking
while the MPDUs dequeued lag 0.28 per cycle. It requires, in the window:

* as many descriptors taken as offered (one per four cycles of the window)
  less 4, and as many MPDUs dequeued less 4. The allowance of 4 covers the
  edges of the window: the one-in-four offer pattern can lose one slot at
  each edge, and the window length is not a multiple of four. Every taken
  descriptor of the window admitted (none ``DROPPED``).
* every one of the 1,024 stations served by a batch. The MPDU limit is 8 per
  batch for this: the window dequeues about 11,000 MPDUs, which at the
  former limit of 32 fill only about 350 batches, too few to reach every
  station once; at 8 they fill about 1,400, more than one pass of the rings.
* the buffer 85% to 95% full throughout. The fill steps halve the blocks
  still to fill, so that the fill stops within about 64 descriptors of 90%
  (steps of 0.9 of them overshot to 94%, and the window then reached 95.2%).

``top_target_throughput_eager`` measures the same target with radios that ask
whenever they may, which the paced radios hide: a completion path slower
than the batches is not seen while the radios wait for the dequeue count.
Settings, fixed before its first run:

* all 1,024 stations enabled on radios 0 to 2, weight 1, MPDU limit 32,
  byte limit 2^20, window 256; rate code 20,000 on every radio; ``QUANTUM``
  65,535 on every AC. The rate and quantum make a batch's budget large, so
  batches end at the MPDU limit or the queue's end and the scheduler never
  holds a station back for credit.
* the buffer filled to 90% (by ``FREE_BLOCKS``) with descriptors of 40 to 400
  bytes over random station-TIDs, with the radios off. Short frames make many
  MPDUs per cycle of airtime, so the MPDU rate, not the airtime, is measured.
* for 40,000 cycles the host offers one descriptor every four cycles, of 40 to
  400 bytes, to TID 0 or 3 of a random station, so that every offered
  descriptor can leave on the AC the radios ask for; each radio requests AC 1
  with TXOP 64,000 whenever ``o_req_ready`` is high, and returns each
  completion 0 to 40 cycles after the batch's last beat with 10% of the MPDUs
  lost. A radio may return a completion as soon as the batch's last beat has
  left (section 6.1), so this is the rate the completion path must sustain.
* required, each less the allowance of 4 above: 0.25 per cycle admitted (taken
  and not ``DROPPED``), 0.25 per cycle of MPDUs dequeued, and 0.25 per cycle
  of MPDUs whose completion was taken. The longest run of ``o_ba_tready`` low
  with a completion offered is reported.
* the figures are checked before the drain, so that on a design that fails
  them the test ends without draining a slow completion path; the drain and
  the ownership checks follow once they pass.

``top_target_throughput_eager_acs`` runs the same case with two changes. The
host offers to any TID of a random station, and each request names an AC
drawn at random. Batches then come from all four ACs, so the rings of every
AC and both TIDs of each AC are exercised while the completion path is
loaded. The settings, the required figures and the allowance are otherwise
those above.

10. Defect cases
================

``dv/top/test_top_defects.py`` holds one directed case per defect found in
the 1.0 RTL, one entry each. Each fails on 1.0 and passes once the RTL
follows the specification.

======================================  ==========  ===================================================
Entry                                   Sections    Checks and expected values
======================================  ==========  ===================================================
``top_defect_lossless_mgmt``            5.3, 7.4    ``NUM_STA`` 4, ``TICK_DIV`` 1, ``LIFETIME`` 1 on
                                                    AC 1; one 3,000-byte management frame of
                                                    station 1 (rate code 24), 3,600 cycles old; 20
                                                    requests with TXOP 900 (``B1`` 12 bytes), 150
                                                    cycles apart: every answer ``TXOP_SHORT``
``top_defect_lossless_eapol``           5.3, 7.4    The same with an EAPOL head and 40 overdue data
                                                    frames behind it; every answer ``TXOP_SHORT``,
                                                    the data frames ``EXPIRED``
``top_defect_lossless_tick480``         5.3, 7.4    The management case at the reset ``TICK_DIV`` of
                                                    480, the frame over two time units old, 10
                                                    requests, every answer ``TXOP_SHORT``
``top_defect_full_data``                4.3         ``HEADROOM`` 0, ``ALPHA`` 7, 64 stations, 100-byte
                                                    data over 512 station-TIDs, 4,000 past the buffer
                                                    size, no requests: ``o_ing_tready`` never low more
                                                    than 64 cycles with a descriptor offered (one per
                                                    cycle is the rate of admission; 1.0 holds over
                                                    50,000), the last 2,000 ``DROPPED``
``top_defect_full_invalid``             4.1, 4.3    Management frames until ``FREE_BLOCKS`` is 0, then
                                                    an invalid and a data descriptor, each taken
                                                    within 64 cycles and returned ``INVALID`` and
                                                    ``DROPPED``
``top_defect_eager_completions``        6.1         16 stations per radio, MPDU limit 8, 6 frames of
                                                    200 bytes kept on TIDs 0 and 3; three radios ask
                                                    back to back for 12,000 cycles and return each
                                                    completion 0 to 40 cycles after the batch: each
                                                    completion offered in the window taken within
                                                    500 cycles of being offered, judged 500 cycles
                                                    after the window (a batch of at most 6 MPDUs
                                                    takes well under 100 cycles of the completion
                                                    path, three radios' completions queued ahead of
                                                    it about 300), then the radios run again for the
                                                    drain
``top_defect_eager_completions_1024``   6.1         All 1,024 stations on radios 0 to 2, MPDU limit 8,
                                                    6 frames of 200 bytes kept on TIDs 0 and 3; three
                                                    radios ask for AC 1 back to back for 12,000 cycles
                                                    and return each completion at once with every MPDU
                                                    acknowledged: completions taken in the window at
                                                    least the batches whose last beat came in it, less
                                                    3 (each radio may hold the completion of its last
                                                    batch at the window's end, and any other waiting
                                                    completion is a backlog that grows). The radios
                                                    then run on for the drain
``top_defect_bar_deferred``             6.4         ``RETRY_LIMIT`` 1 on AC 1, three stations of radio 0
                                                    each with one frame reaching the limit (no bitmap
                                                    beats) while ``i_bar_ready[0]`` is low; then high
                                                    for 100,000 cycles: three requests, each with
                                                    window start 1 (every pending request is issued
                                                    once the radio has room, as mended)
``top_defect_reset_apb``                12          After ``INIT_DONE``, reset held while writes of
                                                    ``TICK_DIV``, ``NUM_STA`` and ``CTRL`` each stay in
                                                    the access phase for 4 cycles: every valid and
                                                    ready output of ``aud_top``, ``o_pready`` included,
                                                    low in every reset cycle; the registers at their
                                                    reset values after; a transfer on every port in
                                                    the first cycle after the reset
======================================  ==========  ===================================================

11. Settle bound during aging waves
===================================

``dv/top/test_top_settle_aging.py`` checks the settle bound of section 7.6
while the aging sweep marks the head frames of many queues as withheld, one
data frame on every TID of all stations but the top 16, on radio 0. Probe
stations sit on rings that hold no other station: twelve on radio 1, three
per AC, each given one management frame on an empty queue in turn, and one
on radio 2 with management frames queued, put to sleep and woken in turn.
Every request of radios 1 and 2 from 64 + 4 x ``NUM_STA`` + 64 + 8 cycles
after an enqueue, or 4 x ``NUM_STA`` + 64 + 8 cycles after a wake commit,
must give the probe station a batch. A request 4 x ``NUM_STA`` + 64 + 8
cycles after a sleep commit must give none, and the sleeper's TIM bit must
follow each commit within 4 x ``NUM_STA`` + 64 cycles. Requests and TIM
reads come every 1/16 of the bound, so the test prints the largest delay
from each event to the first answer that shows it. In the waves whose heads
are withheld before they expire, radio 0 asks once on every AC
16 x ``NUM_STA`` + 4 x ``NUM_STA`` + 64 + 8 cycles after the wave begins,
when every head has been marked in one aging pass and settled, and each
answer must be ``NO_STATION``. Every frame of a wave must come back
``EXPIRED``.

The settings of the two entries, fixed before their first run, are listed
below.

=======================  ==================================================================
Entry                    Settings and reasons
=======================  ==================================================================
``top_settle_aging``     ``NUM_STA`` 1,024, 1,008 wave stations (8,064 head frames),
                         ``LIFETIME`` 1 on every AC, ``TICK_DIV`` 352. The lead of 64 us
                         is then 22,528 cycles, more than an aging pass with no queue
                         opened (16,384) plus the settle bound (4,160), so every head is
                         marked withheld in one pass before it expires. One wave, because
                         the wait of about one time unit before it sets the run time.
``top_settle_aging_64``  ``NUM_STA`` 64, 48 wave stations (384 head frames), ``TICK_DIV``
                         24 (lead 1,536 cycles against 1,024 plus 320). Six waves: heads
                         withheld by time with ``LIFETIME`` 1, by a commit of ``LIFETIME``
                         1 on every AC 2 us into the lead, and by such a commit 64 us
                         after the heads have expired, each twice.
=======================  ==================================================================

Each wave is admitted within one time unit. Between waves no data frame is
held, and ``TICK_DIV`` is 1 until the end of a time unit is near, to keep
the run short.

12. Close of a lane's batch
===========================

``dv/top/test_top_close_hold.py`` measures how long a lane's previous batch
holds its station (section 7.4). Radio 0 serves one station on ring
(0, BE), with TIDs 0 and 3 each kept at 96 frames. After a measured batch
radio 0 asks again 1 to 8 cycles after the last beat and then back to back,
and the figure of the batch is the largest delay from the last beat to an
answer of ``NO_STATION``. A batch is measured only when its other TID was
servable before the request. Radios 1 and 2, host traffic, completions 0
to 40 cycles after each batch with 10% loss, lifetimes on BK and VI and
station commits run meanwhile, so each load goes beyond the conditions of
section 7.4. A ``NO_STATION`` answer later than 359 cycles plus the settle
bound after the last beat, or after the station became servable, fails the
test. The settings and their reasons are written in the test module, one
load per entry: ``top_close_hold_light``, ``top_close_hold_heavy`` (1,024
stations each) and ``top_close_hold_sta64``.

13. Takes that meet other events
================================

``dv/top/test_top_take_race.py`` places candidate takes in the same cycle as
other requests and events, and in the cycles around them. Seven stations
serve ring BE with 400-byte frames at code 2000 and ``NUM_STA`` 16: stations 1
and 4 on radios 0 and 1, stations 2 and 3 on all three, and one station of
its own on each radio. Each round fires its requests and events at set
offsets from lists that have settled, that is more than the settle bound,
the close bound and the completion slack of the model after the last
completion. The model checks every batch, the deficit ledger runs strict,
and each test drains and checks that every descriptor came back once.

A ``NO_STATION`` answer fails the test when a station-TID was servable on the
ring at the request, leaving out station-TIDs taken by another radio in an
earlier cycle, stations whose commit had landed and the station of the
lane's previous batch. The first MPDU is held to 40 cycles only when the
ring had two settled stations and at most one open can fail, counting each
other radio that asks within 40 cycles and each event within the settle
bound. Both figures are checked last.

The groups of the test list are listed below, with seeds 1 to 3 each.

==============================  ==================================================================
Entry                           Stimulus
==============================  ==================================================================
``top_take_race_radios``        Every combination of two and three radios with offsets of 0 to 3
                                cycles, in random order
``top_take_race_single``        One shared station awake at a time, so it is alone on its rings,
                                with each radio first answered ``NO_STATION`` while it sleeps.
                                Known issue, see the README
``top_take_race_queue``         One to three frames of a shared station enqueued from -6 to +6
                                cycles, the shared queues kept at one or two frames so that a
                                batch takes the last frame
``top_take_race_commit``        Sleep, radio mask and disable commits of a shared station ending
                                from -24 to +8 cycles, restored after the round
``top_take_race_completion``    The previous round's batches completed from -8 to +8 cycles
==============================  ==================================================================


14. Opens that meet a completion
================================

``dv/top/test_top_open_race.py`` places a batch request of radio B in the
cycles around the completion of the same queue's batch on radio A, so that
B's lane opens a queue that the completion has just released. One
multi-link station is alone on the rings, and B's request lands on every
cycle from 8 before to 8 after the completion's acceptance and from 27 to
51 after it, where B can first get the station. Beside the model, a checker
of the ports fails a frame that is in two batches at once or sent after its
acknowledgement, a retry out of sequence order or behind a new frame, a
sequence number skipped or repeated, and a header ``ssn`` that differs from
its first MPDU. The groups of the test list are given below.

==============================  ==================================================================
Entry                           Stimulus
==============================  ==================================================================
``top_open_race_mask3``         Radio mask 0b011, completions with some, none or every MPDU lost
                                and with no bitmap beats
``top_open_race_mask7``         The same with radio mask 0b111
``top_open_race_retry_limit``   ``RETRY_LIMIT`` 2 and 3, so completions return ``RETRY_LIMIT``
                                frames during the race
``top_open_race_enqueue``       Descriptors of the queue enqueued around the race
``top_open_race_held``          Egress and BlockAckReq ports held for 200 cycles at random
``top_open_race_lifetime``      One microsecond per cycle and a lifetime of one time unit, so
                                frames expire during the race
``top_open_race_two_tids``      Both TIDs of the AC backlogged, so the station stays servable on
                                B while one queue is in flight
``top_open_race_rival``         Radio A asks again at once, so two lanes wait for the freed queue
``top_open_race_random_seed*``  Twelve stations on three radios, 10% to 50% loss, completions 0
                                to 24 cycles after their batch, seeds 1 to 6
==============================  ==================================================================
