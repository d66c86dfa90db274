# Aoudad

This repository holds two blocks of a three-radio Wi-Fi 7 access point, each
with its own top level, package, register map, specification and tests:
Aoudad-TM, the transmit traffic manager (version 1.1), and Aoudad-RX, the
receive reorder engine, which is still in development and is described in its
own section below. The two share only the FIFO and RAM wrappers
(`aud_fifo`, `aud_ram_sp`, `aud_ram_1r1w`), and each builds and tests without
the other.

Aoudad-TM is a transmit traffic manager for a three-radio Wi-Fi 7 access point,
written in SystemVerilog. It holds 65,536 host descriptors in 8,192 station-TID
queues, schedules airtime per radio and access category by weighted deficit
round robin, builds each A-MPDU batch when a radio asks for one, and tracks
BlockAck completions. Frame bytes stay in host memory.

```
              host                                   rate control
   descriptors |  ^ completions                           |
   (AXI4-S 128)v  | (AXI4-S 128)     APB4                 v
          +---------+   +---------+   +---------+   +---------+
          | aud_ing |-->| aud_buf |<--| aud_csr |   | aud_rcp |
          +---------+   +---------+   +---------+   +---------+
               ^           ^   ^          |              ^
               |           |   |   config, counters, TIM |
          +---------+      |   |                         |
          | aud_bat |------+   +-------- +---------+ ----+
          +---------+                   | aud_agg |<---- aud_atf
               ^  | BlockAckReq         +---------+   (rings of servable
   completions |  v                       ^     |      stations)
               |                          |     | MPDU stream (64)
              radio 0..2 ---- batch request     v
```

## Aoudad-TM features

- 1 to 1,024 stations, 8 TIDs each, 65,536 descriptors in 16,384 blocks of
  four slots, all sizes set at run time through the register port.
- Dynamic-threshold admission per station-TID with tail drop, and a lossless
  class for management and EAPOL frames that is backpressured, never dropped.
- Per radio and AC deficit round robin on airtime, weights 1 to 15, over rings
  that link only stations servable now (awake, inside their TWT service period,
  radio in the mask, a backlogged TID without a batch in flight and with an
  unexpired head frame), so every scheduling step takes constant time.
- A-MPDU batches limited by BlockAck window (64, 256 or 1,024), bytes, MPDU
  count and TXOP airtime, with 12-bit sequence numbers and lifetime expiry.
- BlockAck completion with in-order head insertion of failures, retry limit and
  BlockAckReq requests.
- Rate reciprocal by table seed and one Newton-Raphson step, 24-bit result.
- Counters per station and AC, TIM bitmaps per radio, interrupts.

The external behaviour is specified in `doc/interface.rst` and the
microarchitecture in `doc/design.rst`. `doc/design_review.rst` keeps the review
record, `doc/protocol_model.rst` the protocol models, `doc/formal.rst` the
proofs, `doc/testplan.rst` the test plan and its cover points,
`doc/coverage.rst` the coverage gate, `doc/mutants.rst` the mutant table and
`doc/release.rst` the checks run for this release.
The layout flow is described in `syn/README.rst`. Software uses
`sw/aud_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `.f` file lists per unit and for the top |
| `dv/` | cocotb testbenches, reference model, test list and runner |
| `doc/` | Specification, design and review record |
| `model/` | Protocol models, run by `make model` |
| `formal/` | Proof jobs at reduced sizes, run by `make formal` |
| `syn/` | Timing constraints, layout settings and the layout report check |
| `sw/` | Register header |
| `tools/` | Everything specific to the EDA tools in use (see `tools/README.rst`) |

## Build and test

The test command is `make test`. `.ci/run` installs what the checks need and
runs six targets, listed below, side by side with one make job per core. The
test runner, the mutant runner and the proof script take their slots from
make's jobserver, so the targets share the cores, and each target still
reports and fails on its own. Within a target the costliest jobs start first,
by the times of the last run in the build folder or else by
`dv/test_times.json`.

| Target | Check |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every file list, as simulated and with RAM macros |
| `make test` | Unit and top-level tests on the simulator, including the target measurements |
| `make elab` | Structural check of each block's top level by the synthesis tool (no latch, loop, undriven or multiply driven net) |
| `make mutants` | The mutant table, each row against its test |
| `make coverage` | The tests on Verilator, less the long ones of `COVERAGE_SKIP` whose lines, branches and cover points the others reach (`doc/coverage.rst`), failing below 90% of lines or branches of either block or on any cover point of the test plans not hit |
| `make formal` | SymbiYosys proofs, Aoudad-TM at 4 stations and 16 blocks, Aoudad-RX's store free lists, fragment unit, session pipeline with the store (ownership and order) and timeout sweep at reduced sizes (`doc/formal.rst`, section 6) |

The release checks below run outside CI. The tools that run each step are
listed in `tools/README.rst`, and `doc/release.rst` records what was run for
this release and what was not.

| Target | Check | Time on the shared 8-core machine |
| --- | --- | --- |
| `make synth` | Full-size synthesis of both tops at the slow corner with a layout estimate | about 5 minutes for Aoudad-TM, 8 for Aoudad-RX |
| `make budgets` | Port delays of each unit from the timing of the whole block at the layout size, written to `syn/ports/` | 15 to 45 minutes |
| `make pnr` | Synthesis, layout and equivalence for each unit at 64 stations and 1,024 blocks, with the port delays of `make budgets` | 25 to 60 minutes, 10 to 35 of them for `aud_atf` |
| `make drc-aud_<unit>` | The platform's KLayout DRC deck on the routed GDS of one unit | 19 minutes for `aud_csr`, an estimated 2.5 hours or more for `aud_atf` |
| `make gate` | Netlist from unknown values at the layout size, and `top_smoke` on the full-size netlist | 50 to 115 minutes, plus synthesis |
| `make soak` | Four long stress seeds, about 200,000 descriptors each | about 13 minutes per seed, four at once |
| `make model` | The five protocol models, three of Aoudad-TM and two of Aoudad-RX | about 7 minutes |

## Release

The present release is version 1.1 (`VERSION` reads 0x0001_0001), cut from
this tree. It holds the RTL of release 1.0 (0x0001_0000) with the mends listed
in `doc/release.rst`, section 1.2, and was laid out and checked as recorded
there. A release is cut from a commit on which `.ci/run` and the release
checks above pass, `make budgets` first and its port delays committed:

```
.ci/run
make budgets
make synth pnr gate soak model
```

## Measured results

Figures are those a make target measured on the RTL of this tree.
The simulated figures come from `make test` (entry of `dv/testlist.py` in
parentheses), at the cycle level, and are converted to rates at the 480 MHz
target clock.

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Enqueue and dequeue rate, 1,024 stations all served in the window, buffer 91% to 94% full, 10% loss | 120 M/s each | 120.0 M/s enqueue (every offered descriptor), 134.3 M/s dequeue | `make test` (`top_target_throughput`) |
| The same with radios that ask whenever they may and return completions 0 to 40 cycles after the batch | 120 M/s admitted, dequeued and completed | 120.0 M/s admitted, 234.7 M/s dequeued, 134.6 M/s completed (120.0, 292.9 and 139.7 M/s when each request names a random AC, `top_target_throughput_eager_acs`). `o_ba_tready` is low up to 83 cycles with a completion offered (known issue) | `make test` (`top_target_throughput_eager`) |
| Three stress seeds of nine phases, up to 64 stations on radios that ask whenever they may, completions 0 to 40 cycles after the last beat, 10% to 50% loss, each phase drained | every drain within the bound of the test, no descriptor lost or duplicated | every drain within its bound, the longest 7,000 cycles against a bound of 88,876 | `make test` (`top_stress_eager_drain_seed1` to `_seed3`) |
| First MPDU after the request, three radios at once, and MPDU rate within batches of 1 to 1,024 MPDUs | 40 cycles, 0.8 per cycle | 24 cycles, 0.992 per cycle | `make test` (`top_target_batch`) |
| First MPDU after every request, scheduler cases | 40 cycles | up to 92 cycles (known issue) | `make test` (`top_sched_*`, `top_plan_latency`) |
| Airtime share, 64 stations, weights 1 to 4, deployment frame lengths, 4,000 batches | within 3% | one station off by 15.5% (known issue) | `make test` (`top_target_fairness_deploy`) |
| Airtime share, 8 stations at deployment frame lengths, each request held back by the airtime of the last batch | within 3% | every station within 1.74% | `make test` (`top_fair_deploy_paced`) |
| Airtime share, limit case of the fairness rule | within 3% | every station within 2.96% (3.57% over the 32 whole rounds in the window) | `make test` (`top_target_fairness`) |
| Completions of one-MPDU batches returned at once, one radio | 25 cycles each | 16 cycles each (also 16 on three radios) | `make test` (`top_completion_rate`) |
| Reciprocal relative error, all 65,535 codes | 2^-22 | 0.2742 x 2^-22 (code 64,265) | `make test` (`rcp_recip_exhaustive`) |
| Batch airtime error, codes 200 to 65,535 at the top level | 0.05% | 0.0183% | `make test` (`top_target_airtime`) |
| Lane rate with three lanes, a completion walk and enqueue in the buffer | 0.8 per cycle | 1.0 per cycle | `make test` (`buf_unit`) |
| Enqueue rate in the buffer beside a peek in every cycle, alone and beside three lanes opening, committing and walking | 0.95 and 0.25 per cycle | 1.000 and 0.636 per cycle | `make test` (`buf_unit`) |
| First MPDU in the builder's unit test, no failed open and one | 40 cycles | 20 and 33 cycles | `make test` (`agg_unit`) |
| Line and branch coverage of the RTL, the tests of `make coverage` on Verilator | 90% each, every cover point hit | 99.5% of lines, 99.1% of branches, every cover point hit | `make coverage` |
| Proofs at 4 stations and 16 blocks | | 4 jobs by k-induction, 1 bounded to depth 14, all pass | `make formal` |
| Protocol models | no error | all five models, three of Aoudad-TM, explored in full with no error (ring-update model: 558,904 states). The ring-update model leaves out the late take (known issues) | `make model` |
| Clock at the slow corner, full size, synthesis with a layout estimate, reset timed | 480 MHz | met, +14 ps at 2,083 ps | `make synth` |
| Cells, registers, area, full size | | 458,384 cells, 94,366 registers, 753,555 um^2 | `make synth` |
| RAM macros, full size | | 104 SRAM (2,048 x 39), 1,236 register files (128 x 64) | `make synth` |
| Unit layouts at 64 stations and 1,024 blocks | every net routed, no DRC, no negative slack at WC and BC | all 7 units pass, worst setup slack +45.4 ps at WC (`aud_agg`) and +299.3 ps at BC (`aud_bat`), worst hold slack +2.1 ps at BC (`aud_buf`). Every net routed, no router DRC violation or wiring fault, each routed netlist proved equal to its RTL | `make pnr` |
| Synthesized netlists from unknown values | every control output known after reset, `top_smoke` passes | both pass, `top_smoke` with the simulated times of the RTL run | `make gate` |
| Stress seeds of about 200,000 descriptors each, every mode change interleaved | no hang, no descriptor lost or duplicated | all 4 seeds pass (210,966 to 221,484 descriptors returned) | `make soak` |

The unit layouts of `make pnr` at 64 stations and 1,024 blocks give the
figures below (slack in ps, area of cells and macros in um^2, cells after
routing without fill, decap and tap cells). `syn/README.rst` gives the
synthesis figures of each unit and the port constraints.

| Unit | Cells | Area | Macros | Setup WC | Hold WC | Setup BC | Hold BC | Router DRC | Unrouted nets | Wiring faults | Routed netlist |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| aud_ing | 17,540 | 3,277 | 4 | +343.8 | +111.9 | +493.5 | +24.9 | 0 | 0 | 0 | equal to RTL |
| aud_buf | 115,359 | 47,948 | 100 | +240.6 | +67.1 | +355.3 | +2.1 | 0 | 0 | 0 | equal to RTL |
| aud_rcp | 61,255 | 7,821 | 0 | +302.2 | +94.9 | +583.2 | +27.9 | 0 | 0 | 0 | equal to RTL |
| aud_atf | 501,394 | 62,521 | 4 | +135.5 | +87.3 | +307.1 | +27.9 | 0 | 0 | 0 | equal to RTL |
| aud_agg | 59,062 | 7,721 | 2 | +45.4 | +101.5 | +374.2 | +29.5 | 0 | 0 | 0 | equal to RTL |
| aud_bat | 70,560 | 12,370 | 12 | +79.4 | +104.5 | +299.3 | +26.8 | 0 | 0 | 0 | equal to RTL |
| aud_csr | 10,822 | 2,996 | 6 | +241.0 | +105.3 | +494.3 | +21.6 | 0 | 0 | 0 | equal to RTL |

## Known issues

Each line gives the issue and its reason. Tests marked as known issues in
`dv/testlist.py` run in `make test` and are reported. A mark waives only the
failure it names: the test's `known_failure` pattern must match the message
of every failed check, and each test runs that figure check last. Any other
failed check, an RTL assertion, a time-out, a simulator error, missing
results or a build error still fails `make test`, as does a mark without a
pattern.

- The first MPDU comes later than 40 cycles after some requests that find
  no candidate presented, because the lane then waits for one (section 7.4 of
  `doc/interface.rst`). In `top_plan_latency` (`twt_group_end`, 85 cycles)
  32 stations whose TWT period ends together leave the front of ring (0, BE)
  one job at a time. In `top_sched_scale` (up to 92 cycles, 3 requests) a
  wave of sleep commits reaches the front of ring (0, BE). Most of these
  requests wait for the front to be cleared, and a few drop one to three
  sleepers that reached the front after their commit. In `top_sched_rv02`
  (41 cycles) and `request_after_swap` (42 cycles) the
  current list is empty and the swap waits for the close of the lane's
  previous batch, which waits for that batch's airtime. The 40-cycle target
  applies when a candidate is presented at the request (sections 5.2 and 13),
  while these tests judge every request. The cases met 40 cycles on the RTL
  before the completion path change of release 1.1 (worst 38 to 40).
  Completions now return sooner, so more stations are linked when a request
  comes, and requests that were answered `NO_STATION` (498 of 1,256 in
  `twt_group_end` before that change, 8 of 958 after it) wait for a station.
- Requests of `busy_by_other_radio` in `top_plan_latency` (up to 43 cycles)
  miss 40 cycles with a candidate presented. Both radios take the
  same station-TID in the same cycle. The radio whose lane still waits for the
  record of its previous batch before its window open loses the open, and
  with no second candidate its ring waits for the zero close of the dropped
  candidate to swap its lists. Issuing a close in its cycle of arrival, and in
  the slot of a scan for the same station, brought this case to 40 cycles and
  `request_after_swap` to 37, left `top_sched_rv02` at 43, and moved
  `top_target_fairness` from 2.58% to 3.08% over its window (2.98% over whole
  rounds), so it was reverted. The window figure of that test follows the
  timing of the swaps at round ends.
- Fairness with deployment frame lengths misses the 3%: one station is off
  by 15.5% in `top_target_fairness_deploy` (station 262) and by 5.7% in
  `top_fair_deploy_burst` (station 7). The cause below was traced on the RTL
  of release 1.0, where the figures were 119% and 93%, and not again on this
  tree, where the burst case loses no credit. The testbench radio asks for its next batch as
  soon as the last beat of a batch is through, and the queues are topped up
  every 100 cycles. A one-MPDU batch of a slow station then lasts tens of
  cycles, while a fast station's batch of hundreds of MPDUs waits for its
  completion, so the lists swap while fast stations have no servable TID.
  They miss rounds, get one credit when they return and lose a positive
  deficit when evaluated without backlog, as sections 7.1 and 7.2 of
  `doc/interface.rst` allow. In the target's window the ring completed 125
  rounds while stations were credited 24 to 51 times, and the credits counted
  per station predict the measured shares (correlation 0.99). The scheduler
  followed the placement rules on every ring update checked. With each
  request held back by the airtime of the last batch, every station is within
  1.74% (`top_fair_deploy_paced`). The limit case of the fairness rule
  (`top_target_fairness`, 2.96% over its window) meets the 3%, but its figure
  moves with the timing of the swaps at round ends and of the completions,
  and over the 32 whole rounds in the window it is 3.57%.
- A station whose batches are cut by its window, byte or MPDU limit needs
  several batches per round, but each of its TIDs waits for its completion
  before it can be opened again. While both wait, it is not servable, and
  the other stations take its share, so `top_sched_rv01` (station 1 off by
  +40%) and `top_sched_out_at_close` (completions held 300 to 400 cycles,
  station 1 off by +230%) fail. Holding the round for such a station would stall the lane
  for the completion time and break the 40-cycle bound.
- A lane that loses a station-TID to another radio's request in the same cycle
  answers `NO_STATION` when the station was the only one servable on its ring,
  although section 7.4 of `doc/interface.rst` allows `NO_STATION` only when
  the ring had no linked station and no presented candidate at the request,
  and section 11 has the lane wait. It does so even when the station's other
  TID of the AC stayed servable on that ring, and also when the other radio's
  request came a cycle earlier and opened the other TID. Each radio had been
  answered `NO_STATION` with the station asleep before it was woken, so no
  lane's previous batch held it (`top_take_race_single_*`, every seed). With a
  second station linked on each ring the loser takes it, and no such answer
  was seen (`top_take_race_radios_*`). The lane also answers `NO_STATION`
  when its ring runs out of linked stations at any point while it waits for a
  candidate, not only at the request. In the drain of
  `top_defect_eager_completions_1024` full close queues held the takes of all
  three lanes and released them one per cycle. Radio 2 had asked 8 cycles
  before radio 1, was released last, found both station-TIDs presented on
  its ring taken by radios 0 and 1 and answered `NO_STATION`, with four
  stations linked at its request.
- A TWT commit that ends the current period of a linked station takes effect
  within the settle bound, not 16 cycles after the commit
  (`doc/interface.rst`, section 8.1), because the builder's recheck holds only
  the committed `TWT_START`.
- A completion that misses while its radio's lane holds an open is held, with
  ready low, until that open ends. The hold has no fixed bound, so a radio
  must keep taking MPDU beats while its completion input is held.
- Completion walks run one at a time, at 16 cycles for a one-MPDU batch
  (`top_completion_rate`). That keeps up with one radio, and with three eager
  radios over every station the completions reach 134.6 M/s
  (`top_target_throughput_eager`), but not with three radios that ask
  whenever they may over few stations with short batches. With 16 stations
  per radio and six frames kept queued, 604 of 647 completions are not taken
  within 500 cycles of being offered, and the longest waits 1,942 cycles
  (`top_defect_eager_completions`). With 1,024 stations, an MPDU limit of 8
  and completions returned at once, 562 completions are taken for 958
  batches in 12,000 cycles (`top_defect_eager_completions_1024`). These
  figures come from `make test`. Overlapped walks were tried twice and taken
  back (`doc/release.rst`, section 1.2).
- A station delete holds the completion walks of every radio until its last
  `FLUSHED` record has been queued for the egress port. Under egress
  backpressure a delete in soak seed 1 on the RTL of release 1.0 took 111,000
  cycles, and completions of radio 1 were
  held up to 67,000 cycles, with their queues not servable meanwhile. No bound
  of the specification applies, and `top_stress_delete_traffic` checks that a
  delete under steady traffic ends (5,186 cycles).
- An aging sweep visit releases at most 64 frames. While the queue holds an
  unmarked data frame, the visit reads on to the first new data frame that is
  not overdue, so overdue frames marked behind the released ones are read
  again at every visit until they reach the head, and a queue of many overdue
  frames behind a management frame lengthens every pass that opens it
  (`doc/interface.rst`, section 5.3 counts each frame read). Runs of marked
  frames between management frames need a visit per run, and each such visit
  reads the runs behind its own too. When every data frame of the queue is
  marked, a visit reads only the run it releases and the frame behind it
  (`doc/design.rst`, section 2.8).
- A lane sends its reader open in the cycle its window open is taken, before
  `aud_bat` has decided the open, so the reader of an open that fails still
  opens its queue in `aud_buf` and is ended by a commit of zero. Each such read
  takes two grants of the queue-state pipeline and clears the queue's record
  of data enqueued during a sweep's read (next item). Window opens taken in
  the same cycle are issued one per cycle ahead of every other operation of
  the window pipeline, so walk ends, flush takes, BlockAckReq pops, lookups
  and records wait one cycle for each open ahead of them.
- The floor of the aging sweep at a lossless head takes its record of data
  enqueued during a visit from the queue's own flag, which every reader open
  clears. When a lane's reader open reaches a queue that the sweep holds, a
  sweep commit can mark the floor empty while a frame enqueued during its read
  is unmarked. An empty floor stays when a lane takes frames, and a visit that
  finds it stops at the first frame it does not release. The marks behind that
  head then wait until a later data frame gives the floor a time stamp older
  than `LIFETIME`, or until the unmarked frame reaches the head and is
  released there (`doc/design.rst`, section 2.8). This was found by reading
  the code, and no test shows it.
- `make gate` runs `top_smoke` on the full-size netlist at about 6 cycles
  per second, so the target takes 50 to 75 minutes. The RTL assertions and
  cover points do not exist in a netlist, so a fault inside the block is seen
  there only where it reaches a port (`syn/README.rst`, section 5).
- The 1R1W arrays are tiled from 128 x 64 register files
  (1,236 macros at full size), the copy of the
  queue state's peek fields (8,192 x 86 bits) among them. The scheduler's
  next and previous station RAMs use 10 of 64 bits, so a two-port SRAM or
  packed links would cut this area. The forced visit flags of the aging sweep
  add about 8,200 registers.
- The `atf` proof is bounded at depth 14 and reaches no presented candidate,
  so takes and closes are not exercised by it (`doc/formal.rst`). The
  ring-update protocol model has 2 stations, one ring and one queue state per
  station. Its default run leaves out the completion correction and a second
  ring, and no run holds the late take of a take that meets its own station
  in stage 5 (`doc/design.rst`, section 5.2). With corrections the full run
  passes in 979 s, and with two rings it found no error in 14 million states
  before it was stopped
  (`doc/protocol_model.rst`).
- The wrap of the 16-bit admission time stamp (67 seconds) is not reached in
  simulation.
- The layout runs unit by unit at 64 stations and 1,024 blocks, not as one
  block at full size, because the full block is far past 40,000 cells
  (`syn/README.rst`). The full size is timed by the synthesis estimate
  only, with a slack of +14 ps
  on this RTL. Estimates of earlier RTL ranged from +48 ps to -78 ps, and one
  of an RTL with an earlier version of the admission mend missed by 22 ps on
  paths the mend did not touch (`make synth`).
- One mutant is waived on an argument and two are proved equivalent
  (`doc/mutants.rst`).
- The platform's KLayout DRC deck runs in `make drc-aud_<unit>`, not in
  `make pnr`. On `aud_csr` it leaves 796 markers of M4.S.5, M5.S.5, M4.S.3
  and M4.S.4 between the router's wire ends and via pads, by rules of the
  PDK's design manual that the router's LEF does not carry, besides eight
  rules listed as artefacts of the deck on library cells and vias
  (`syn/README.rst`, section 3.2). The deck has not been run on the other
  six units, because it needs an estimated 2.5 hours or more on `aud_atf`,
  and its latch-up rule is left out (over 26 minutes on `aud_csr` alone).
  It was not run on the layouts of the present RTL.
- The unit port delays of `make budgets` come from the timing of the whole
  block at the layout size with ideal clocks. Each unit's maximum delays
  count from copies of the clock that take the mean insertion delay of the
  unit's own tree, and the minimum delays stay at 5% of the period, not
  derived from the whole block (`syn/README.rst`, section 2.1).
- The aging sweep keeps a floor per queue, the time stamp below which every
  data frame is marked, so that it opens a queue with a management or EAPOL
  head only when a frame behind it may need a mark. A floor left while
  `LIFETIME` was 0 is not renewed, so once `LIFETIME` is set again, marks
  behind such a head can wait up to one wrap of the time stamp (about 67
  seconds). Data enqueued during a sweep's read can cause one open with
  nothing to mark (`doc/design.rst`, section 2.8), and so can a pass that
  finds a lossless head with no floor and only young frames behind it.
- A forced visit of the aging sweep, which a lane's skip of a marked head
  asks for, opens its queue whenever the queue is backlogged, because the
  queue state holds no mark to check. It opens a queue with nothing to
  release or mark when the head changed after the skip: a second lane's skip
  of the same head whose visit is delayed past the first visit's release, an
  empty snapshot skipped while a frame is enqueued, an overdue head skipped
  before `LIFETIME` is raised, or a marked head flushed by a delete. Each
  such open commits nothing and sends one empty record, and keeps that
  station-TID off the rings until then. A mend needs the mark of both heads
  in the queue state and in the sweep's commit.
- The aging sweep cases of the two items above were found by reading the code. A unit
  test of the skip race did not reproduce it in three runs, and no test
  shows the others.
- `aud_atf.sv` and `aud_atf_ring.sv` hold about 750 lines of logic each,
  past the 600 at which the house style splits a module.
- A station taken by a lane's batch is closed within 359 cycles of the
  batch's last beat only under the conditions of section 7.4 of
  `doc/interface.rst` (every `LIFETIME` 0, no station asleep, each station
  on one radio and one AC, no commit, descriptor or completion meanwhile).
  Outside them the close has no fixed bound, because a job waits while the
  scheduler's TIM or expired-head queue is nearly full, a close is passed
  over after a job of its own station, and a take can wait for a refill of
  its ring (`doc/design.rst`, section 5.3, found by reading). The close hold
  tests check the 359 cycles under loads beyond those conditions and measure
  at most 25, 51 and 37 cycles from the last beat to the last `NO_STATION`
  (`top_close_hold_light`, `_heavy` and `_sta64`, `make test`).
- The reference model treats a delete as a completion walk owed from its
  start until its last `FLUSHED` record has left the egress port, because
  the block's one walk engine runs the delete's flush walks at the pace of
  the egress port. A station-TID whose completion is accepted during a
  delete is therefore not judged servable until then, so a late
  `NO_STATION` for it is not caught in that time.

## Aoudad-RX

Aoudad-RX is the receive reorder engine of the same access point, a separate
block with its own top level (`aud_rx_top`), package (`aud_rx_pkg`) and
register map. Each radio MAC hands over one 128-bit record per received MPDU
and per BlockAckReq. The engine keeps each radio's BlockAck scoreboard and
answers the MAC's query at the end of a PPDU, reorders the MPDUs of every
station-TID with an agreement, reassembles fragmented MSDUs, drops duplicates,
and hands every descriptor to the host exactly once with a status. Frame bytes
stay in host memory. The block is in development: the targets and checks it
does not yet meet are listed below.

```
   radio 0..2 records (AXI4-S 128)          radio 0..2 query / answer
        |                                         |   ^
        v                                         v   | (64-bit beats)
   +-----------+   scoreboard updates       +--------------+
   | aud_rx_in |--------------------------->| aud_rx_score |
   +-----------+   at each handshake        +--------------+
     |      | fragments
     |      v
     |   +-------------+  complete MSDUs
     |   | aud_rx_frag |-----------+
     |   +-------------+           |
     v          | discards         v
   +------------+   slots, pages, masks   +--------------+
   | aud_rx_reo |<----------------------->| aud_rx_store |
   +------------+                         +--------------+
     | direct and release entries           ^ reads, frees
     v                                      |
   +------------+---------------------------+
   | aud_rx_out |---> host delivery (AXI4-S 128)
   +------------+
   APB4 ---> aud_rx_csr: agreements, stations, timeouts, counters, interrupts
```

### Aoudad-RX features

- 1,024 stations with 8 TIDs each, BlockAck agreements with windows of 64,
  256, 512 or 1,024 added and deleted at run time, and every size a package
  parameter for reduced builds.
- 32,768 descriptor slots and 4,096 reorder pages of 64 sequence numbers
  shared by all sessions, with slot and page reservations at the input so
  that an MPDU dropped for lack of space is reported missing to its sender.
  A fragment refused for lack of space has already been acknowledged by the
  MAC with an Ack frame, so it is lost with its MSDU, and only the host
  learns of it, by the status `NO_SPACE`.
- Per-radio scoreboards of 64 contexts with exact least-recently-used
  replacement, updated at the input handshake and answered on their own
  ports, so BlockAck answers never wait for the host.
- Window moves, BlockAckReq and a per-TID reorder timeout that follows the
  first frame held behind the gap, with each held frame's own arrival time,
  and the count of sequence numbers skipped ahead of each delivered MSDU.
- 64 defragmentation contexts with order, retry and timeout checks, and a
  duplicate cache for traffic without an agreement.
- Counters per station and TID, interrupts, and the register header
  `sw/aud_rx_regs.h`.

The ports and registers are specified in `doc/rx_interface.rst` and the
microarchitecture in `doc/rx_design.rst`. `doc/rx_protocol_model.rst`
describes the two protocol models, `doc/rx_testplan.rst` the tests and cover
points, and section 5 of `doc/design_review.rst` the review of the plan.

### Aoudad-RX measured results

The simulated figures come from `make test` (entry of `dv/rx_testlist.py` or
`dv/rx_testlist_targets.py` in parentheses), at the cycle level, and are
converted to rates at the 480 MHz target clock. The settings of each target
test and their reasons are in `doc/rx_testplan.rst`, section 3.

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| MPDUs in and out, 1,024 sessions, 64 receiving on each radio in turn, 10% loss | 120 M/s each, no drop for lack of space | 120.0 M/s in, 119.8 M/s out, no drop, at most 9,374 frames held on 346 pages | `make test` (`rx_target_throughput`) |
| BlockAck answer, three radios at full rate, delivery port stalled for 10,000 cycles | header within 64 cycles, one beat per cycle | header within 32 cycles (29 while stalled), one beat per cycle in every answer | `make test` (`rx_target_answer`) |
| In-order MPDU while other sessions release and move windows of 1,024 | 32 cycles | at most 22 cycles, 2,569 MPDUs (18 cycles behind two moves in `rx_review_rx03`) | `make test` (`rx_target_latency`) |
| In-order MPDU at its window start whose next position lies on a page holding later frames, or starting a run onto it, while BlockAckReqs of 30 other sessions move windows of 1,024 | 32 cycles plus the at-once descriptors ahead | 17 cycles with none ahead in both cases | `make test` (`rx_latency_engine_wait`, `rx_latency_engine_wait_run`) |
| In-order MPDU after 60 bursts with the host ready in 30% of cycles, then ready in every cycle | 32 cycles plus the at-once descriptors ahead, and one record per cycle once the descriptors due could have left | 15 cycles with none ahead; the 72 and 87 descriptors due left in 71 and 87 cycles, and no radio's ready was then low for more than 2 cycles with a record offered | `make test` (`rx_latency_after_backpressure`, `rx_rate_after_backpressure`) |
| In-order MPDU, three radios offering in every cycle to 48 sessions with `REO_TIMEOUT` 60 and 10% loss, and while the gaps of 48 sessions time out together | the in-order row of section 12 with its timeout and sweep terms | 10,901 MPDUs, closest 29 cycles against 51, latest 53 against 105; 3,600 MPDUs, latest 274 cycles against 718 | `make test` (`rx_latency_sweep_load`, `rx_latency_sweep_burst`) |
| Parked operations issued again after delivery backpressure, unit bench | one per cycle | 51 to 64 copies in 63 to 74 cycles, frames handed over after the release at most 11 cycles beyond the frames ahead | `make test` (`rx_reo_park`) |
| In-order MPDU behind four window moves of its own session, and while reorder timeouts of other sessions fire about every 20 cycles | 32 cycles plus the at-once descriptors ahead | 15 cycles with none ahead, and 19 cycles with 2 ahead | `make test` (`rx_latency_own_moves`, `rx_latency_timeouts`) |
| In-order MPDU behind BlockAckReqs that move 30 windows of 1,024, and beside 15 rounds of BlockAckReqs that release the frames of 30 such windows | 32 cycles plus the at-once descriptors ahead | 25 cycles with 3 ahead, and 20 cycles with 3 ahead over 180 MPDUs | `make test` (`rx_latency_bar_moves`, `rx_latency_bar_rounds`) |
| Records taken while windows of 64 move every 300 cycles, each releasing 1, 10 or 30 frames and holding one fewer behind the new start, every radio offering a record each cycle | up to 20 cycles per move in the step engine, plus one per record of its own session handed over meanwhile | 1.9, 11.6 and 31.6 cycles per move (0.994, 0.961 and 0.895 records per cycle), none for a move that releases nothing | `make test` (`rx_rate_window_moves_*`) |
| Gap skipped after its reorder timeout, up to 175 sessions holding frames | within one tick plus one sweep pass | 11 to 675 cycles after the timeout, at most 88% of the bound | `make test` (`rx_target_timeout`) |
| Chained gaps of 20 sessions, each skipped within `REO_TIMEOUT + 1` ticks plus 4H + 64 cycles of its first frame's handshake | every gap | every gap, at least 40 cycles inside its bound | `make test` (`rx_timeout_chain`, `_seed2`, `_seed3`) |
| Protocol models | no error | session model 293,724 states, pipeline model 1,835,013 states, no error | `make model` |
| Line and branch coverage of the receive RTL, its tests on Verilator | 90% each, every cover point hit | 99.9% of lines, 99.5% of branches, all 34 cover points hit | `make coverage` |
| Clock at the slow corner, full size, synthesis with a layout estimate, reset timed | 480 MHz | met, +49 ps at 2,083 ps | `make synth` |
| Cells, registers, area, full size | | 379,712 cells, 87,157 registers, 1,201,478 um^2 | `make synth` |
| RAM macros, full size | | 4,136 register files (128 x 64), 5 (64 x 64), 16 SRAM (256 x 32) | `make synth` |

### Aoudad-RX known issues

Each line gives the issue and its reason. Tests marked as known issues in
`dv/rx_testlist*.py` run in `make test` and are reported. As for Aoudad-TM, a
mark waives only the failure whose message its `known_failure` pattern
matches; any other failure, time-out or simulator error fails `make test`.

- A write of `CNT_SEL` waits while 16 or more record events or 8 descriptor
  events remain to be counted (section 11 of `doc/rx_interface.rst`). While
  three radios keep the input full and the host takes every beat, the
  counters never catch up and the write holds the register port until the
  traffic ends. In `rx_top_counter_copy` (`make test`) such writes took up
  to 1,404 cycles.
- While sessions hold frames with a reorder timeout set, the timeout sweep
  takes one pipeline slot in four, so the record rate is then 0.75 per cycle
  (`rx_reo_rates`). Each applied timeout takes one more slot, its skip or
  the time operation that skips a chained gap, and a find and a time
  operation for the next held frame when frames remain behind it, 1.5 slots
  per applied timeout with two gaps per session. With two timeouts applied
  every 19 cycles the unit took 0.68 records per cycle. Fragments mixed with
  held frames from one radio were seen taken at 112 records in 123 cycles,
  below the one record per cycle that the specification gives for one radio
  alone.
- An operation that needs the step engine while the engine holds one and
  has one queued waits in the park queue, a FIFO of 64 operations, and
  parked operations of different sessions leave in order. An MPDU at its
  window start no longer waits there itself, and neither does a
  BlockAckReq that releases nothing before its target, but an MPDU whose own
  session has an engine operation parked or queued ahead of it waits with
  that operation. When window moves of other sessions keep the engine busy,
  the park queue fills and the session pipeline takes no record, so in-order
  MPDUs already taken by the input wait in the input queues.
  `rx_latency_engine_wait_random` (`make test`, about 1,400 window moves and
  BlockAckReqs of 90 sessions in 28,000 cycles) fails the in-order bound for
  50 to 68 of about 900 probes, the worst 564 cycles after its handshake.
- `rx_top_stress_engine_seed7` (`make test`) skipped a gap of session 30/6
  later than section 6.5 of `doc/rx_interface.rst` allows on the RTL before
  the park mark and delivery queue changes of this tree, also with the
  delivery queue change alone, and passes on this RTL. The cause was not
  traced, so a late skip may remain under other timing.
- The in-order row of section 12 of `doc/rx_interface.rst` is derived in
  section 4.7 of `doc/rx_design.rst` without the step engine's page reads
  and the copies of parked operations, the eight operations of a station
  delete just ahead, and the extra passes of other radios while a fragment
  ahead waits for room in the fragment queue. Each can add cycles beyond the
  bound. The first is shown by `rx_latency_engine_wait_random`, the others
  by no test.
- A find that searches more than one block queues another find, so an
  applied timeout can take more pipeline slots than the find and time
  operation that the record rate row of section 12 lists. This was found by
  reading the code, and no test measures it.
- While the host backpressures, a frame that waits for room takes the step
  engine, and the copies of its session behind it are refused and issued
  again, about 100 refusals in one round of `rx_reo_park`. This costs
  pipeline cycles only while the host is slow.
- The step engine reads ahead the next mapped page of a run even when that
  page does not hold position 0 of its block, and the read is then dropped.
- `rx_small_s512_p32` requires the run to reach `FLUSHED` descriptors, but
  its station deletes fall on stations drawn at random, so a change of
  timing can leave that check unmet while every descriptor matches the
  model. It was seen on an intermediate RTL of this tree and passes on this
  one.
- Each record of a session handed over while that session's own move runs
  in the step engine is parked behind it and issued again as a copy, so it
  takes one more pipeline slot. A window move that releases ten frames and
  is followed by nine frames of its session takes 11.6 record cycles
  (`rx_rate_window_moves_release10`), and one followed by 29 frames takes
  31.6 (`_release30`), within the row of section 12 of
  `doc/rx_interface.rst` (20 cycles per move plus one per such record).
- The descriptors of an MSDU made of fragments leave the delivery port at
  one per three cycles, because the delivery unit follows the next-slot links
  and each link must return from the store before the next read
  (`rx_top_random`, `make test`). Section 12 of `doc/rx_interface.rst` gives
  that rate and counts three cycles of in-order latency for each such
  descriptor ahead.
- `SKIP` and `CNT_SKIPPED` count modulo 4,096, so skips that add up to 4,096
  or more between two deliveries of a session are undercounted.
- The banked page slots take 2,048 of the 4,136 register-file macros (64
  banks of 4,096 x 15 bits, tiled from 128 x 64 register files), and the
  delivery unit's release queue holds about 38,000 register bits. Area is
  not a target, but a wider RAM for the page slots would cut it.
- The free-slot and free-page lists repeat the structure of the Aoudad-TM
  free-block list, because the two blocks share only the FIFO and RAM
  wrappers.
- The proofs of the fragment unit (depth 8) and of slot and page ownership
  and session order across the session pipeline and the store (depth 17, of
  which the reset sweep takes 9 cycles) are bounded. The held-frame timeout
  bound is proved only in part: the sweep's grant bound by k-induction, the
  rest in the simulator (`rx_formal_reo`, `rx_formal_reo_seed2`,
  `doc/formal.rst`, section 6.5).
- The receive engine's 30 mutants have four waivers where the campaign
  allows two (`doc/mutants.rst`, section 7). All four are equivalent, and
  three of them are proved so by the equivalence checker. Row 56 rests on an
  argument, because the checker gave no answer from reset.
- `INVALID_COUNT` and `BAR_IGNORED_COUNT` are counted after the input
  arbiter, not at the radio's handshake, so under delivery backpressure
  their events can reach the counters later than the record events.
  Section 11 of `doc/rx_interface.rst` gives them no bound. This was found by
  reading the code.
- `aud_rx_reo_step.sv` holds about 930 lines of logic, past the 600 at which
  the house style splits a module.
- Layout, netlist checks and a release of this block have not been run.
