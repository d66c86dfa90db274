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
               ^  | BlockAckReq         +---------+   (deficit round robin)
   completions |  v                       ^     | MPDU stream (64)
              radio 0..2 ---- batch request     v
```

## Features

- 1 to 1,024 stations, 8 TIDs each, 65,536 descriptors in 16,384 blocks of
  four slots, all sizes set at run time through the register port.
- Dynamic-threshold admission per station-TID with tail drop, and a lossless
  class for management and EAPOL frames that is backpressured, never dropped.
- Per radio and AC deficit round robin on airtime, weights 1 to 15, sleep, TWT
  service periods and radio masks.
- A-MPDU batches limited by BlockAck window (64, 256 or 1,024), bytes, MPDU
  count and TXOP airtime, with 12-bit sequence numbers and lifetime expiry.
- BlockAck completion with in-order head insertion of failures, retry limit and
  BlockAckReq requests.
- Rate reciprocal by table seed and one Newton-Raphson step, 24-bit result.
- Counters per station and AC, TIM bitmaps per radio, interrupts.

The external behaviour is specified in `doc/interface.rst` and the
microarchitecture in `doc/design.rst`. `doc/design_review.rst` keeps the review
record, `doc/protocol_model.rst` the protocol models and `doc/mutants.rst` the
mutant table. Software uses `sw/aud_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `.f` file lists per unit and for the top |
| `dv/` | cocotb testbenches, reference model, test list and runner |
| `doc/` | Specification, design and review record |
| `model/` | Protocol models, run by `make model` |
| `syn/` | Timing constraints and layout settings |
| `sw/` | Register header |
| `tools/` | Everything specific to the EDA tools in use (see `tools/README.rst`) |

## Build and test

The test command is `make test`. `make lint` runs the linters on every shipped
build, `make elab` runs the synthesis tool's structural checks, and `make
mutants` runs the mutant table against the tests that must catch each mutant.
`.ci/run` installs what these need and runs all four. `make model` runs the
protocol models, `make synth` synthesizes the full-size design and `make
coverage` runs the tests under Verilator for line and branch coverage. These
three run outside CI.

## Measured results

Only figures that a make target measured are given here. The simulated
figures come from `make test` (entry of `dv/testlist.py` in parentheses), at
the cycle level, and are converted to rates at the 480 MHz target clock.

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Enqueue and dequeue rate, 1,024 stations, buffer 92% to 94% full, 10% loss | 120 M/s each | 120.0 M/s enqueue, 133.6 M/s dequeue | `make test` (`top_target_throughput`) |
| First MPDU after the request, three radios at once | 40 cycles | 27 cycles | `make test` (`top_target_batch`) |
| MPDU rate within batches of 1 to 1,024 MPDUs | 0.8 per cycle | 0.992 per cycle | `make test` (`top_target_batch`) |
| Airtime share, 64 stations, weights 1 to 4, codes 4 to 65,535, 4,000 batches | within 3% | within 3.41% | `make test` (`top_target_fairness`) |
| Reciprocal relative error, all 65,535 codes | 2^-22 | 0.2742 x 2^-22 (code 64,265) | `make test` (`rcp_recip_exhaustive`) |
| Batch airtime error, codes 200 to 65,535 at the top level | 0.05% | 0.0183% | `make test` (`top_target_airtime`) |
| Lane rate with three lanes, a completion walk and enqueue in the buffer | 0.8 per cycle | 1.0 per cycle | `make test` (`buf_unit`) |
| Protocol models, full exploration | no error | 3,141,346 and 1,507,248 states, no error | `make model` |
| Clock at the slow corner, synthesis with a layout estimate | 480 MHz | met, +10 ps at 2,083 ps | `make synth` |
| Cells, registers, area | | 285,475 cells, 65,115 registers, 637,548 um^2 | `make synth` |
| RAM macros | | 104 SRAM (2,048 x 39), 900 register files (128 x 64) | `make synth` |
| Line and branch coverage of the RTL, all tests on Verilator | 90% each | 97.4% of lines, 98.9% of branches | `make coverage` |

## Known issues

Each line gives the issue and its reason. Tests marked as known issues in
`dv/testlist.py` run in `make test` and are reported, but do not fail it.

- The airtime share of `top_target_fairness` is within 3.41% of the weighted
  share, against the required 3%. The test sits at the limit of the parameter
  rule (weight times quantum equal to the largest MPDU airtime), where one MPDU
  is about 3% of a weight-1 station's share over 4,000 batches. A plain deficit
  round robin model with the same settings gives 3.8% to 5.6% over the same
  window.
- The first MPDU comes later than 40 cycles (48 cycles with one candidate
  passed over, 76 with two) when a request must pass over candidates whose head
  frames have all expired (`top_plan_latency`). Each candidate passed over costs
  one open of about 25 cycles, because a lane has one open outstanding.
- A ring is visited at most once every 3 cycles. After a round ends, or when a
  single radio takes a candidate every few cycles, lanes can find no candidate
  for a while (2% of lane cycles in the three-radio unit test).
- The scheduler's backlog join queue and TIM queue cannot push back on the
  buffer's backlog events. Sleeping multi-radio stations whose backlog toggles
  every cycle for long could overflow them, which an assertion reports.
- Completion walks run one at a time, and each radio buffers one completion, so
  a radio's completion input waits until its walk has ended.
- The 1R1W arrays are tiled from 128 x 64 register files (900 macros) and the
  window state alone takes 128 of them. A two-port SRAM or a single-port batch
  record would cut this area.
- Synthesis meets 480 MHz with 10 ps to spare by its layout estimate. No layout
  has been run yet (`make pnr` does not exist), nor an equivalence check, a
  gate-level test or a start from unknown values on the netlist.
- Verilator 5.052 miscompiles non-blocking writes inside rolled loops unless
  its late lifetime pass is turned off, which the testbench build does. The
  scheduler writes some pipelines of flags as such loops, so other Verilator
  builds of it (for example a C++ model outside this flow) need the same
  setting, or those loops rewritten with whole-vector assignments.
- The coverage gate, the formal proofs and the layout are not yet part of CI.
  The elaboration-time functions of the RAM wrappers and the package functions
  show as uncovered, because Verilator counts no coverage for them.
- The BlockAck protocol model leaves out reset and checks deadlock freedom as
  an invariant (every busy flag has an enabled release), and the queue-state
  model has one queue, so free-list sharing between queues is not model
  checked (`doc/protocol_model.rst`).
- The wrap of the 16-bit admission time stamp (67 seconds) is not reached in
  simulation. The sticky expiry mark that guards it is tested with sleeps of
  16 time units.
- Two mutants are waived as equivalent (`doc/mutants.rst`). One is proved with
  an equivalence tool, the other only argued.
