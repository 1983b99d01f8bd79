# Coalinga-FC2

Coalinga-FC2 is a Fibre Channel Class 3 exchange and sequence engine for one
storage-array target port. It sits between the port MAC and host memory,
matches every received frame to its login, exchange and sequence, and places
its payload in host memory at the buffer base plus its relative offset. The
RTL is Verilog-2005 with the prefix `cfx_`, and the testbench is SystemVerilog
with a C reference model over DPI. The default build holds 4,096 exchanges,
1,024 sequences and 512 logins, and targets 320 MHz on ASAP7.

## Block diagram

```
           +------------+   +-------+   +--------+   +----------+   +-----------+
MAC rx --->| RX ingress |-->| login |-->| lookup |-->| sequence |-->| placement |--+
           | payload buf|   | table |   | tags   |   | tracker  |   | scatter   |  |
           +-----+------+   +---+---+   +--------+   +--+----+--+   +-----+-----+  |
                 |              |                       ^    ^            |        v
                 |              | stale   +---------+   |    |  +-------+ |   +---------+
                 |              +-------->|  login  |---+    +--| timer | |   |   AXI   |--> host
                 |                        | reclaim |terminate  | wheel | |   | manager |    memory
                 |                        +---------+     checks+-------+ |   +---------+
                 +------------------------------------------------------->+        ^
           APB --> registers, counters, irq     host queues: command, completion   |
                                                and unsolicited rings <------------+
```

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, ring formats, frame rules, error cases, targets |
| `doc/architecture.rst` | units, records between them, clock gating, observation points |
| `doc/model.rst` | Murphi models of the sequence rules and the context pipeline |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `sw/cfx_regs.h` | C register header |

## Using it

The test command of this repository, which CI runs, is

    make lint test elab mutants

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/cfx_top.f`, waivers in `rtl/lint_waivers.vlt` |
| `make test` | unit and top-level tests, fixed seeds, random initial state, assertions on |
| `make elab` | Yosys `read_slang` of the whole design: no unintended latch, loop, undriven or multiply driven net |
| `make mutants` | deliberate one-line faults from `mutants/mutants.tsv`, each run on a copy against its test |
| `make model` | the Murphi models (outside CI, needs the Debian package `rumur`) |
| `make synth` | full-size synthesis on ASAP7 (outside CI), then `scripts/synth_report.py`: cells, area, flops and macros per unit and the setup endpoints at the slow corner, in `build/synth/report.txt` |
| `make pnr` | the OpenROAD flow to a routed layout from `syn/config.mk` (outside CI, not run yet) |
| `make wide-long` | the wide random test with 512 logins and about 3,900 exchanges for six rounds (outside CI) |

Tests listed in `dv/top/expected_failures.txt` and
`dv/unit/expected_failures.txt` are known failures, each with its reason.
`make test` reports them as XFAIL and does not fail on them. `make synth`
needs `FLOW_HOME` to point at the OpenROAD flow scripts. It maps module by
module (`SYNTH_HIERARCHICAL`), because ABC does not finish on the flattened
netlist of the whole block.

## Features

The features below are built and run at the top level. Section 17 of the
interface specification lists what is not built yet.

- MAC receive stream with a separate header transfer, classification of
  context, ABTS and firmware frames, D_ID filter and OX_ID FFFFh drop.
- Login table of up to 512 slots: set-associative index with overflow CAM,
  negotiated parameters, staged PDISC parameters that take effect at
  re-login, generations, liveness, per-login open-sequence counters, and the
  install, stage, re-login and remove commands over APB.
- Login reclaim: a login map of the slot of every ESB (16 to a row in its own
  RAM) is walked after a re-login or remove, every exchange of the stale
  login is terminated and reported, and the login command reports done after
  the pass.
- Exchange lookup of up to 4,096 exchanges: hashed tag table of four ways with
  a 16-entry overflow CAM, RX_ID equal to the ESB index, provisional opens
  resolved at the end pass, refused exchanges reported with their header.
- Context pipeline with one operation per cycle, full forwarding, a held
  register for the frame between its passes, SEQ_CNT normal and continuously
  increasing modes with wrap, continuously increasing and random relative
  offset, open-sequence limits, and the Process, Discard Sequence and Discard
  Exchange policies with held delivery.
- Timer wheel: per-sequence E_D_TOV in ticks of a programmable period, 64
  slots of SSB bitmaps in one RAM, two-pass timer checks in the context
  pipeline under RX priority, and a frame in its window counted as activity.
- ABTS and host abort, host close with the ESB index kept until the close.
- Placement through a per-exchange scatter list with realignment, WSTRB
  masking of fill bytes and bytes past the buffer or the negotiated size,
  bursts split at 16 beats, pages and 4 KB, up to 32 data bursts in flight,
  cut-through for frames that match, and completions released only after
  their data's write responses.
- Command ring (post buffer, abort, close), completion ring with phase bits,
  unsolicited ring of 4 KB slots, interrupt, drop counters by reason, and the
  tick registers `TICK_PERIOD`, `TIMER_NOW` and `TIMER_CHECKS`.
- One AXI4 manager port with fixed IDs per requester, and an APB register
  port with a C register header (`sw/cfx_regs.h`).
- A clock gate per unit, enabled by the unit's busy flag or an input valid.
  The tick prescaler is the only logic on the ungated clock.

## Measured results

The figures below were measured in simulation with Verilator on the default
build (4,096 exchanges, 512 logins, 2,112-byte payloads) unless a row says
otherwise. Targets are those of the interface specification, section 15.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Receive rate, 128-byte frames across 4,096 exchanges, aligned buffers, write-response latency 100 cycles | 1 transfer per cycle | 1.0000 (81,920 of 81,920 transfers) | `make test-top_rate` |
| Receive rate, same traffic, unaligned buffers | reported | 0.8774 | `make test-top_rate` |
| Receive rate, 1,024 exchanges, 64 logins, 1,024-byte payloads | 1 transfer per cycle | 1.0000 aligned, 0.8525 unaligned | `make test-top_mid_rate` |
| Receive rate, 256 exchanges, 16 logins, 256-byte payloads | 1 transfer per cycle | 1.0000 aligned, 0.8709 unaligned | `make test-top_min_rate` |
| Last beat to last W beat, cut-through frames | 40 cycles | at most 36, mean 32.1 | `make test-top_latency` |
| Last beat to last W beat, frames held until their CRC result | 40 cycles | at most 89 (known miss past 30 beats) | `make test-top_latency` |
| Context accesses per received data frame, six frame classes | at most 3, as the table of section 14 | equal to the table; one further class makes 4 (known issue 2) | `make test-top_ctx_access` |
| Unit clock enables after 1,000 idle cycles, after traffic and with a sequence open | all low but the timer tick | all low after 1,064 cycles | `make test-top_idle` |
| 1,023 sequences timing out in one tick under full-rate receive traffic | none lost, receive rate kept | all 1,023 reported, receive rate 0.9997 while they drained | `make test-top_timeout_full_slot` |
| Tests | | @TESTS@ | `make test` |
| Deliberate faults (mutants) | 30 drawn, later draws add rows | @MUTANTS@ | `make mutants` |
| CI run (`.ci/run`: lint, test, elab, mutants) on a clean clone, 8 cores | about 10 minutes | @CI@ | `.ci/run` |
| Murphi sequence rules model | no error | 7,986,936 states, no error | `make model` |
| Murphi context pipeline model | no error | 4,521,214 states, no error | `make model` |
| Clock on ASAP7 | 320 MHz | not met before placement, see the synthesis table and known issue 3 | `make synth` |

The synthesis figures below come from `make synth` on the default build:
Yosys with ABC mapping each kept module on its own, then OpenSTA at the slow
corner on the netlist before placement, with ideal clocks. Paths from `rst`
are left out, because the reset net has no buffer tree before placement, and
so are high-fanout nets that placement would buffer, which are not. The aim
before placement is 2.6 ns of the 3.125 ns period. "Over aim" counts
endpoints whose arrival exceeds 2.6 ns, "failing" those with negative slack.

| Unit | Cells | Area (um2) | Flops | Macros | Worst arrival (ps) | Endpoints | Failing | Over aim |
|---|---|---|---|---|---|---|---|---|
| RX ingress | 9,465 | 6,866 | 1,916 | 2 | 1,138 | 2,448 | 0 | 0 |
| Login table | 88,488 | 15,752 | 10,404 | 14 | 1,575 | 10,986 | 0 | 0 |
| Exchange lookup | 41,261 | 28,818 | 5,032 | 7 | 1,316 | 5,315 | 0 | 0 |
| Sequence tracker | 107,837 | 101,468 | 9,990 | 48 | 2,844 | 12,070 | 0 | 24 |
| Placement engine | 55,143 | 38,187 | 8,869 | 16 | 1,394 | 9,835 | 0 | 0 |
| AXI manager | 9,205 | 1,202 | 1,460 | 0 | 1,091 | 1,460 | 0 | 0 |
| Host queues | 13,156 | 1,776 | 2,215 | 0 | 1,483 | 2,243 | 0 | 0 |
| Registers | 6,957 | 962 | 1,102 | 0 | 1,244 | 1,101 | 0 | 0 |
| Timer wheel and tick | 14,049 | 7,752 | 1,239 | 4 | 1,265 | 2,320 | 0 | 0 |
| Login reclaim | 3,004 | 2,126 | 441 | 5 | 1,238 | 651 | 0 | 0 |
| Top and clock gates | 963 | 101 | 53 | 0 | 1,386 | 10 | 0 | 0 |
| Whole block | 349,528 | 205,009 | 42,721 | 96 | 2,844 | 48,921 | 0 | 24 |

Area includes the macros: 39 fakeram7_2048x39, 40 fakeram7_256x32, 6
fakeram7_128x64, 5 fakeram7_64x256, 4 fakeram7_256x34 and 2 fakeram7_256x256.
Synthesis of the whole block takes about 25 minutes on this machine, most of
it in ABC on the per-login sequence counters. The placement engine, which
mapped to 136,160 cells before its storage moved into RAMs, now maps to about
55,000.

## Known issues

Each line is a missed target, a failing test, a part not built or a weakness
found by a test, a probe or reading. Failing tests are also listed in
`dv/top/expected_failures.txt` with their reasons.

@KNOWN@
