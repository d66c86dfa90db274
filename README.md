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

The external behaviour is specified in `doc/interface.rst`, the
microarchitecture in `doc/design.rst`, and the review record in
`doc/design_review.rst`. Software uses `sw/aud_regs.h`.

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
build and `make elab` runs the synthesis tool's structural checks. `.ci/run`
installs what these need and runs all three. `make model` runs the protocol
models and `make synth` synthesizes the full-size design.

## Measured results

Only figures that a make target measured are given here.

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |

## Known issues

