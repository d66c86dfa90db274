# Aoudad-TM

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

## Features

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
`doc/coverage.rst` the coverage gate and `doc/mutants.rst` the mutant table.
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
| `make elab` | Structural check of the whole design by the synthesis tool (no latch, loop, undriven or multiply driven net) |
| `make mutants` | The mutant table, each row against its test |
| `make coverage` | All tests on Verilator, failing below 90% of lines or branches or on any cover point of the test plan not hit |
| `make formal` | SymbiYosys proofs at 4 stations and 16 blocks |

`make model` runs the protocol models, `make synth` synthesizes the full-size
design, `make pnr` lays out every unit at reduced size and proves each routed
netlist equal to its RTL, `make gate` runs the gate-level smoke test, and
`make soak` runs four stress seeds of 100,000 descriptors each. These run
outside CI. The tools that run each step are listed in `tools/README.rst`.

## Measured results

Only figures that a make target measured on the current RTL are given here.
The simulated figures come from `make test` (entry of `dv/testlist.py` in
parentheses), at the cycle level, and are converted to rates at the 480 MHz
target clock.

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Enqueue and dequeue rate, 1,024 stations, buffer 92% to 94% full, 10% loss | 120 M/s each | 120.0 M/s enqueue, 134.6 M/s dequeue | `make test` (`top_target_throughput`) |
| First MPDU after the request, three radios at once, and MPDU rate within batches of 1 to 1,024 MPDUs | 40 cycles, 0.8 per cycle | 24 cycles, 0.992 per cycle | `make test` (`top_target_batch`) |
| First MPDU after every request, scheduler cases | 40 cycles | up to 81 cycles (known issue) | `make test` (`top_sched_*`, `top_plan_latency`) |
| Airtime share, 64 stations, weights 1 to 4, deployment frame lengths, 4,000 batches | within 3% | one station off by 127% (known issue) | `make test` (`top_target_fairness_deploy`) |
| Airtime share, limit case of the fairness rule | within 3% | one station off by 3.14% (known issue) | `make test` (`top_target_fairness`) |
| Completions of one-MPDU batches returned at once, one radio | 25 cycles each | 16 cycles each (also 16 on three radios) | `make test` (`top_completion_rate`) |
| Reciprocal relative error, all 65,535 codes | 2^-22 | 0.2742 x 2^-22 (code 64,265) | `make test` (`rcp_recip_exhaustive`) |
| Batch airtime error, codes 200 to 65,535 at the top level | 0.05% | 0.0183% | `make test` (`top_target_airtime`) |
| Lane rate with three lanes, a completion walk and enqueue in the buffer | 0.8 per cycle | 1.0 per cycle | `make test` (`buf_unit`) |
| First MPDU in the builder's unit test, no failed open and one | 40 cycles | 20 and 33 cycles | `make test` (`agg_unit`) |
| Line and branch coverage of the RTL, all tests on Verilator | 90% each, every cover point hit | 99.5% of lines, 99.2% of branches, all 36 cover points hit | `make coverage` |
| Proofs at 4 stations and 16 blocks | | 4 jobs by k-induction, 1 bounded to depth 14, all pass | `make formal` |
| Protocol models | no error | three models explored in full, no error (ring-update model: 1,262,295 states) | `make model` |
| Clock at the slow corner, full size, synthesis with a layout estimate | 480 MHz | met, +3 ps at 2,083 ps | `make synth` |
| Cells, registers, area, full size | | 370,849 cells, 78,733 registers, 688,736 um^2 | `make synth` |
| RAM macros, full size | | 104 SRAM (2,048 x 39), 1,044 register files (128 x 64) | `make synth` |
| Gate-level smoke test of the synthesized top at 64 stations and 1,024 blocks, started from unknown values | every control output known after reset | passes | `make gate` |
| Unit layouts at 64 stations and 1,024 blocks | every net routed, no DRC, no negative slack at WC and BC | all 7 units pass, worst setup +66.7 ps (aud_buf, WC), worst hold +14.2 ps (aud_buf, BC), each routed netlist proved equal to its RTL | `make pnr` |

## Known issues

Each line gives the issue and its reason. Tests marked as known issues in
`dv/testlist.py` run in `make test` and are reported, but do not fail it.

- The scheduler was rewritten on rings of servable stations in this release,
  and its top-level fairness tests fail (`top_sched_rv01`,
  `top_sched_out_at_close`, `top_target_fairness`, `top_target_fairness_deploy`,
  `top_plan_cases_fairness`, which passed on the previous scheduler). A station
  that closes a batch with credit left goes back to the current list only if
  it is servable then. When its other TID still waits for a completion it
  leaves the lists, and the lists swap without it, because the swap waits
  only for taken stations. It comes back with one new credit. A station that
  needs several batches per round therefore misses rounds when its
  completions take about a round to return (up to about 2,000 cycles in
  `top_target_fairness`), and its deficit saturates at
  `WEIGHT x QUANTUM + TXOP_LIMIT` when rounds are short against that time
  (`top_sched_out_at_close`, 58%). The RTL follows the specification here, so
  the swap rule must be settled first. The scheduler's unit tests pass and do
  not reach this case.
- A station out of the lists keeps its deficit when it is evaluated without
  backlog, for example at the placement after a close that sent its last
  frames. Only a linked station loses it, at unlink, while the specification
  (section 7.2) zeroes it at every such evaluation. With the zeroing added,
  the completion's correction leaves a deficit just above zero, the station
  is served without a credit, and `bad_start_sn_retry_limit` and
  `cx_block_relinks` (`top_plan_cases`) get batches of one frame. The rule is
  left as it is until this is settled.
- The first MPDU comes up to 81 cycles after the request (`top_sched_scale`,
  `top_sched_rv02`, `top_sched_rv05`, `top_plan_latency`). Most late requests
  follow the take of the ring's last station by the same radio. The lists do
  not swap while that station is taken, so the next candidate appears only
  after its close has placed it again (14 cycles on average). The rest follow
  an open that fails because another radio holds the station-TID, whose busy
  event withdraws the candidate about 12 cycles late.
- `top_sched_events` and two cases of `top_plan_latency` see `NO_STATION`
  while the model counts stations as servable. Not yet traced.
- `dr09_empty_reasons` (`top_review`, which passed on the previous
  scheduler) ends with one frame of its station still queued. The test clears
  `LIFETIME` while the frames it set to expire may still be queued, and its
  drain runs no radio, so the test may expect more than the specification
  gives. Not yet confirmed.
- A lane that skips a head the aging sweep marked expired forces a sweep
  visit of its queue, which releases it whatever the `LIFETIME`. A skip that
  meets another forced visit still waiting is dropped and relies on the lane
  skipping again when the station is next presented.
- `make soak` on 2026-12-20 found a hang in seeds 3 and 4, since fixed. Lanes
  that skipped heads the aging sweep had marked before `LIFETIME` was cleared
  forced one sweep visit after another, and each forced visit read on through
  every marked frame of its queue. Posted queues and the pass then got no
  peek, so a queue withheld for an expired head was never released. A forced
  peek now never follows another one, and the read ends at a marked frame
  past the released prefix (`agg_unit`, `test_sweep_skip_storm`). Seed 3
  then hung on station 610, whose expired head was posted but never peeked,
  because posted queues were taken lowest first and lower ones were posted
  again after every visit. They are now taken in turn
  (`test_sweep_post_turns`). Seed 1 stopped on a BlockAckReq that the
  specification allows and the model did not (`top_stress_directed`). With
  the first of these fixes, seeds 1 and 4 pass (150,595 and 166,130
  descriptors, 1,599,486 and 1,779,503 cycles). With both, seed 3 stops at
  cycle 491,436 of its first phase on `NO_STATION` while station 233 TID 7 is
  servable, the scheduler issue above. Seed 2 was not rerun.
- The continuous integration script took 38 minutes on a shared, loaded
  8-core machine (`doc/coverage.rst`), over the half-hour aim. The coverage
  step, which runs every test again on Verilator, takes about half of it.
- A completion whose batch record is stored more than about 96 cycles after
  the completion arrives is drained as a protocol error, which leaves the
  queue busy. Buffer arbitration keeps commits well inside that bound in
  every test, but no bound is guaranteed.
- Completion walks run one at a time, so under back-to-back batches on three
  radios completions wait in the radios' streams for thousands of cycles.
- The empty-batch reason `WINDOW` cannot occur, because the first frame of a
  batch is always at the window start. Its cover point is left out
  (`doc/testplan.rst`).
- The 1R1W arrays are tiled from 128 x 64 register files (1,044 macros at
  full size). The scheduler's next and previous station RAMs use 10 of 64
  bits, so a two-port SRAM or packed links would cut this area.
- The `atf` proof is bounded at depth 14 and reaches no presented candidate,
  so takes and closes are not exercised by it (`doc/formal.rst`). The
  ring-update protocol model has 2 stations, one ring and one queue state per
  station, and leaves out the completion correction
  (`doc/protocol_model.rst`).
- The wrap of the 16-bit admission time stamp (67 seconds) is not reached in
  simulation.
- The layout runs unit by unit at 64 stations and 1,024 blocks, not as one
  block at full size, because the full block is far past 40,000 cells
  (`syn/README.rst`).
- One mutant is waived on an argument and two are proved equivalent
  (`doc/mutants.rst`).
