# Coalinga-FC2

Coalinga-FC2 is a Fibre Channel Class 3 exchange and sequence engine for one
storage-array target port. It sits between the port MAC and host memory,
matches every received frame to its login, exchange and sequence, places its
payload in host memory at the buffer base plus its relative offset, and sends
outbound sequences segmented at the peer's frame size. The RTL is
Verilog-2005 with the prefix `cfx_`, and the testbench is SystemVerilog with a
C reference model over DPI. The default build holds 4,096 exchanges, 1,024
sequences and 512 logins, and targets 320 MHz on ASAP7.

## Block diagram

```
           +------------+   +-------+   +--------+   +----------+   +-----------+
MAC rx --->| RX ingress |-->| login |-->| lookup |-->| sequence |-->| placement |--+
           | payload buf|   | table |   | tags   |   | tracker  |   | scatter   |  |
           +-----+------+   +---+---+   +--------+   +-+--+--+--+   +-----+-----+  |
                 |              |                      ^  ^  |  ^         ^        v
                 |              | stale  +---------+   |  |  |  | +-------+|   +---------+
                 |              +------->|  login  |---+  |  |  +-| timer ||   |   AXI   |--> host
                 |                       | reclaim |      |  |    | wheel ||   | manager |    memory
                 |                       +---------+      |  v    +-------+|   +---------+
                 |                     start, end, stop +----------+       |     ^     ^
MAC tx <------------------------------------------------| transmit |<------------+     |
                 |                                      | sequencer| reads |           |
                 |                                      +----------+       |           |
                 +--------------------------------------------------------->+           |
           APB --> registers, counters, irq     host queues: command, completion      |
                                                and unsolicited rings <---------------+
```

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, ring formats, frame rules, error cases, targets |
| `doc/architecture.rst` | units, records between them, the parked opening of a sequence, the transmit sequencer, clock gating, observation points |
| `doc/verification.rst` | test plan, cover points, coverage figures and the formal proofs |
| `doc/model.rst` | Murphi models of the sequence rules and the context pipeline |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `sw/cfx_regs.h` | C register header |

## Using it

The test command of this repository, which CI runs, is

    make lint test elab mutants formal

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/cfx_top.f`, waivers in `rtl/lint_waivers.vlt` |
| `make test` | unit and top-level tests, fixed seeds, random initial state, assertions on |
| `make elab` | Yosys `read_slang` of the whole design: no unintended latch, loop, undriven or multiply driven net |
| `make mutants` | deliberate one-line test bugs from `mutants/mutants.tsv`, each run on a copy against its test; a survivor marked equivalent is proved so with eqy |
| `make formal` | SymbiYosys proofs of the FIFO, both free lists, the unsolicited slot allocator, the AXI arbiter, the exchange lookup's write buffer, the timer wheel and its slot choice, and the login map (`dv/formal`) |
| `make coverage` | line and branch coverage of the RTL over every test, the exclusions with their reasons, and the cover points of the test plan, in `build/coverage/report.txt` (outside CI) |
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

The features below are built and run at the top level.

- MAC receive stream with a separate header transfer, classification of
  context, ABTS and firmware frames, D_ID filter and OX_ID FFFFh drop.
- Login table of up to 512 slots: set-associative index with overflow CAM,
  negotiated parameters, staged PDISC parameters that take effect at
  re-login, generations, liveness, per-login open-sequence counters that
  count only sequences of the current login, and the install, stage, re-login
  and remove commands over APB.
- Login reclaim: a login map of the slot of every ESB (16 to a row in its own
  RAM) is walked after a re-login or remove, every exchange of the stale
  login is terminated and reported, and the login command reports done after
  the pass.
- Exchange lookup of up to 4,096 exchanges: hashed tag table of four ways with
  a 16-entry overflow CAM, RX_ID equal to the ESB index, provisional opens
  resolved at the end pass, refused exchanges reported with their header, key
  lookups held behind a frame that may delete their tag until its end pass
  and behind a close or abort ahead of them, and flow control on the
  tracker's commits, deletes and frees.
- Context pipeline with one operation per cycle, full forwarding, a held
  register for the frame between its passes, SEQ_CNT normal and continuously
  increasing modes with wrap, continuously increasing and random relative
  offset, open-sequence limits, and the Process, Discard Sequence and Discard
  Exchange policies with held delivery. A sequence that a frame opens while
  ending another is parked in the ESB, so every received data frame makes at
  most three context accesses.
- Timer wheel: per-sequence E_D_TOV in ticks of a programmable period, 64
  slots of SSB bitmaps in one RAM, two-pass timer checks in the context
  pipeline under RX priority, a frame in its window counted as activity, and
  late arms read again ahead of the due slots, so one timeout bound holds for
  every tick period.
- ABTS and host abort with the highest SEQ_CNT received for BA_ACC, host close
  with the ESB index kept until the close.
- Placement through a per-exchange scatter list with realignment, WSTRB
  masking of fill bytes and bytes past the buffer or the negotiated size,
  bursts split at 16 beats, pages and 4 KB, up to 32 data bursts in flight,
  cut-through for frames that match, completions released only after
  their data's write responses, and write errors reported on the result of
  the sequence whose bytes failed.
- Transmit sequencer: `SEND_SEQUENCE` segments a host buffer at the smaller of
  the peer's receive data field size and the build maximum, with SEQ_ID and
  SEQ_CNT from the exchange, fill bytes, relative offset and the sequence
  initiative; `SEND_FRAME` sends one frame with a firmware header. 16 slots
  interleave sequences frame by frame, a later sequence of an exchange waits
  in order while a single-frame one reads its payload ahead, the login's
  concurrent-sequence limit holds, payload is read ahead over AXI from any
  byte address, and an abort, close or termination stops a sequence at a
  frame boundary.
- Command ring (post buffer, send sequence, send frame, abort, close) read
  up to 64 entries ahead in bursts, completion ring with phase bits, unsolicited ring of 4 KB slots, interrupt,
  drop counters by reason, and the registers `TICK_PERIOD`, `TIMER_NOW`,
  `TIMER_CHECKS`, `TX_FRAMES` and `TX_STATUS`.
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
| Transmit rate at full receive rate, AXI read latency 128 cycles, 2,112-byte frames | 1 transfer per cycle | 1.0000 aligned and unaligned, receive 1.0000 | `make test-top_tx_rate` |
| Transmit rate, same, 256-byte frames | 1 transfer per cycle | 1.0000 aligned and unaligned, receive 1.0000 | `make test-top_tx_rate` |
| Transmit rate of the sequencer alone, read latency 128 cycles, 128, 256 and 2,112-byte single-frame sequences over 64 exchanges, and 128-byte ones over 16 | 1 transfer per cycle | 1.000 aligned and at offset 13; 0.995 and 0.987 for 160 and 200-byte sequences over 16 exchanges (known issue 2) | `make test-tx_rate_small` |
| Transmit rate at the top level, single-frame 128-byte sequences on 16 exchanges, payload reads at 128 cycles | 1 transfer per cycle | 0.8232 aligned, 0.7175 unaligned, 0.8288 on 64 exchanges (known issue 2) | `make test-top_tx_rate_short` |
| Command intake, one 64-byte entry per command, ring reads at 0, 16 and 128 cycles | one entry per 4 cycles | one entry per 3.00 cycles at each latency | `make test-host_queues_rate` |
| Last beat to last W beat, cut-through frames | 40 cycles | at most 36, mean 32.1 | `make test-top_latency` |
| Last beat to last W beat, frames held until their CRC result | 40 cycles | at most 89 (known miss past 30 beats) | `make test-top_latency` |
| Context accesses per received data frame, ten frame classes | at most 3, as the table of section 14 | equal to the table in every class; at most 3 | `make test-top_ctx_access` |
| Unit clock enables after 1,000 idle cycles, after traffic and with a sequence open | all low but the timer tick | all low after 1,064 cycles | `make test-top_idle` |
| 1,023 sequences timing out in one tick under full-rate receive traffic | none lost, receive rate kept | all 1,023 reported, receive rate 0.9969 while they drained | `make test-top_timeout_full_slot` |
| Timeout bound of section 9.3 at `TICK_PERIOD` 1, 2, 3, 63 and 64, last frames at every phase of the wheel | (`E_D_TOV` + 2) x `TICK_PERIOD` + 64 + 8n cycles | every timeout within the bound | `make test-top_timeout_bound`, `make test-timer_bound` |
| Reclaim pass against map updates and terminate requests | the timing table of section 9.5 | within it in every measured pass (275 cycles empty, bound 322) | `make test-top_reclaim_updates`, `make test-reclaim_stream` |
| Tests | | 235 pass, 1 known failure (`top_reclaim_window`) | `make test` |
| Deliberate test bugs (mutants) | 30 drawn, later draws add rows; at most 2 waived | 40 rows, all in CI: 35 killed, 3 survivors proved equivalent (M036, M040, M048), 2 waived with their reasons (M012, M033) | `make mutants` |
| Formal proofs | proved, no bounded-only result | 18 SymbiYosys jobs pass (complete proofs and covers), 58 s in the CI run | `make formal` |
| Line and branch coverage | 90% | 99.70% of lines, 99.21% of branches, every cover point reached, on the RTL before the last changes of this release (known issue 21) | `make coverage` |
| CI run (`.ci/run`: lint, test, elab, mutants, formal) on a clean clone, 8 cores | about 10 minutes | 16 min 35 s, over the aim (known issue 23) | `.ci/run` |
| Murphi sequence rules model | no error | 7,939,248 states, no error (not run again this release) | `make model` |
| Murphi context pipeline model | no error | 5,682,349 states, no error (not run again this release) | `make model` |
| Clock on ASAP7 | 320 MHz | every endpoint meets 3.125 ns before placement; 39 tracker endpoints over the 2.6 ns aim (known issue 2) | `make synth` |

The synthesis figures below come from `make synth` on the default build:
Yosys with ABC mapping each kept module on its own, then OpenSTA at the slow
corner on the netlist before placement, with ideal clocks. Paths from `rst`
are left out, because the reset net has no buffer tree before placement. Other
high-fanout nets are not buffered either, so their delays are pessimistic. The
aim before placement is 2.6 ns of the 3.125 ns period. "Over aim" counts
endpoints whose arrival exceeds 2.6 ns, "failing" those with negative slack.
The run was made before the last three RTL changes of this release (the age
matrix of the transmit command queue, the lead bit of the parked record and
the operand choice of an abort's first pass), which were not synthesized
again.

| Unit | Cells | Area (um2) | Flops | Macros | Worst arrival (ps) | Endpoints | Failing | Over aim |
|---|---|---|---|---|---|---|---|---|
| RX ingress | 9,434 | 6,849 | 1,916 | 2 | 1,142 | 2,448 | 0 | 0 |
| Login table | 88,489 | 15,751 | 10,404 | 14 | 1,706 | 10,986 | 0 | 0 |
| Exchange lookup | 40,640 | 28,787 | 5,032 | 7 | 1,336 | 5,315 | 0 | 0 |
| Sequence tracker | 128,545 | 110,927 | 10,290 | 56 | 2,919 | 19,058 | 0 | 39 |
| Placement engine | 55,038 | 38,186 | 8,869 | 16 | 1,359 | 9,835 | 0 | 0 |
| AXI manager | 8,914 | 1,200 | 1,460 | 0 | 1,091 | 1,460 | 0 | 0 |
| Host queues | 19,886 | 2,792 | 3,711 | 0 | 1,665 | 3,739 | 0 | 0 |
| Registers | 7,203 | 996 | 1,135 | 0 | 1,377 | 1,134 | 0 | 0 |
| Timer wheel and tick | 14,049 | 7,752 | 1,239 | 4 | 1,265 | 2,320 | 0 | 0 |
| Login reclaim | 3,054 | 2,129 | 441 | 5 | 1,278 | 651 | 0 | 0 |
| Transmit sequencer | 194,485 | 33,285 | 24,895 | 4 | 1,679 | 26,454 | 0 | 0 |
| Top and clock gates | 4,069 | 516 | 555 | 0 | 1,560 | 959 | 0 | 0 |
| Whole block | 573,806 | 249,171 | 69,947 | 108 | 2,919 | 84,359 | 0 | 39 |

Area includes the macros: 15 fakeram7_2048x39, 36 fakeram7_256x256, 40
fakeram7_256x32, 7 fakeram7_64x256, 6 fakeram7_128x64 and 4
fakeram7_256x34. Synthesis of the whole block takes about 50 minutes on this
machine, most of it in ABC on the per-login sequence counters and the
transmit sequence contexts.

## Known issues

Each line is a missed target, a failing test, a part not built or a weakness
found by a test, a probe or reading. Failing tests are also listed in
`dv/top/expected_failures.txt` with their reasons.

1. `top_reclaim_window`: a frame of a removed login that is between its passes
   when the reclaim pass terminates its exchange is counted `ABORTING` by the
   block and `NO_LOGIN` by the model. Sections 12.2 and 13 of the
   specification disagree on this meeting, so it is not settled.
2. Timing before placement (`make synth`): every endpoint meets the 3.125 ns
   period at the slow corner, but 39 endpoints of the sequence tracker arrive
   after the 2.6 ns aim, the worst at 2.919 ns (2.844 ns before the parked
   opening and the transmit fields): the decide stage, fed by the operand
   refresh and the forwarding from the write stage, computes the whole end
   pass in one cycle and is not split into pipelined steps. The last three RTL
   changes were not synthesized again. No layout has been made, so wire delay
   and the buffering of high-fanout nets are not in these figures.
3. `make pnr` has not been run, so there is no routed layout, hold figure or
   gate-level test of the synthesized netlist.
4. The transmit fields take the ESB row to 473 bits, which the RAM wrapper
   builds from 32 fakeram7_256x256 macros (the smallest footprint) instead of
   the 24 fakeram7_2048x39 of the 446-bit row. The bank select of that RAM is
   a new long path of the sequence tracker.
5. The transmit sequencer maps to 194,485 cells, 24,895 of them flops
   (`make synth`), most of them the 48 sequence contexts in flops that keep
   the rate of short sequences. 32 contexts reached the same rate in trial
   builds with less margin for slow start and end operations.
6. Single-frame 128-byte sequences reach one transfer per cycle at 128-cycle
   read latency only when they are spread over about 30 exchanges or more
   (0.51 on 16 exchanges, `make test-tx_rate_small` uses 64), because an
   exchange's next sequence starts only after its end was accepted. 256-byte
   frames from unaligned buffers reach 0.9982 at full receive rate
   (`make test-top_tx_rate`).
7. `TX_STATUS` counts the active sequences only, not those retired from a
   slot and waiting for their last frame to leave. An abort followed by a
   termination while a sequence is sending reports only `TERMINATED`. After a
   stop, up to two frames already queued for the MAC are still sent, as the
   specification states.
8. Frames held until their CRC result and longer than about 30 beats miss the
   40-cycle latency target (89 cycles measured), as the specification states.
9. The receive rate with unaligned buffers is 0.8774 transfers per cycle at
   the default build, 0.8525 at the middle build and 0.8709 at the smallest.
10. The upper timeout bound of section 9.3 holds only as stated there: checks
    sent ahead of a sequence from slots that came due before its own count in
    n, and below 64 cycles per tick an arm can miss its slot by one
    revolution. With a full slot and `TICK_PERIOD` below 4, slot takes lag by
    up to 64 ticks.
11. Under Discard Sequence, a discarding sequence that ends by its timeout
    reports nothing further, and section 12.2 then does not report the gap
    before the next flagged frame again, so SEQ_CNTs of sequences lost whole
    after it can go unreported. The rule is ambiguous in the specification and
    not settled.
12. Login reclaim: `TERMINATED` entries of the old login can follow `DONE`, as
    section 9.5 states. A walk waits at a row while updates of that row keep
    being offered, so a continuous stream of updates to one row delays the
    pass with no fixed bound. The pass relies on the sequence tracker offering
    the map update of an exchange that opens as its login goes stale within 8
    cycles (review row C6); no top-level test covers that window.
13. Section 9.5 of the specification releases the open sequences of a stale
    login from its `CONCURRENT_SEQ` count when the login command is accepted,
    as the reference model does, but the block releases each one as its
    termination runs. No test fails on it; a limit that meets a reclaim pass
    can refuse a frame that the specification accepts.
14. The exchange lookup holds a key lookup behind a frame that may delete its
    tag for a fixed 8 cycles after the tracker takes that frame. A longer
    tracker stall can let a new first-sequence frame find the old tag, which
    was seen once in an intermediate wide run (an ABTS followed by a frame 26
    cycles later counted `ABORTING` instead of `NO_EXCHANGE`). The lookup also
    has no flow control on commits and deletes, so the tracker must keep to
    about one update per two cycles.
15. Placement marks write errors per exchange, not per sequence: a write
    error of a sequence that is still open when a later sequence of the same
    exchange completes can be reported on the later one. It was seen in an
    intermediate wide run and no test fails on it now.
16. The highest SEQ_CNT of `ABORTED` can miss the SEQ_CNTs of an open sequence
    that Discard Exchange closes without reading its record, and a kept value
    moved by another event is compared directly with an open sequence that
    wrapped more than half the counter range. No test fails on either.
17. The per-login sequence counter query has no valid signal, so the login
    table is clocked whenever the tracker is. The 512 counters sit in flops
    (about 48,000 cells after mapping).
18. Mutants: M033 of the sequence tracker survives its unit suite and is
    waived (the write-stage register's value in the first cycle after reset
    drives no port and no RAM), and M012 of the exchange lookup is waived (the
    age of a merged write-buffer row only sets when it drains). Both waivers
    rest on reading, not on a proof. M036, M040 and M048 survive and are proved
    equivalent in each run of `make mutants`, by Yosys netlist matching or
    eqy. `cfx_seq_tracker.v` is about 900 lines, most of them declarations and
    port connections.
19. The unit tests of the RAM macro view run with ungated clocks, because the
    ASAP7 clock-gate cell has no simulation model here.
20. The context pipeline model keeps one SSB per exchange, so the case where a
    timeout makes the older sequence the youngest is covered only by the
    tracker unit test. No model checks the SEQ_CNT state of a parked sequence.
21. `make coverage` is not in CI, because it runs every test a second time with
    instrumented models and CI aims at about ten minutes. Its figures in the
    verification document (99.64% of lines, 99.08% of branches, all cover
    points reached) were measured before the parked opening and the transmit
    side joined the RTL. Points reached only from the random initial state
    before reset count too.
22. The formal proofs use the behavioural RAM model at small sizes. The wait
    of the timer wheel from a slot coming due to the read of its row is not
    bounded by a proof, its drain bound is proved only with the check output
    always ready, and the ESB free list's staging is proved under a rate rule
    that the lookup does not enforce.
23. `.ci/run` took 16 min 35 s on a clean clone with 8 cores, over the
    ten-minute aim. Lint and the tests take about 12 minutes of it,
    elaboration and the mutants about 3, and the proofs 1. On a 2-core
    machine it would take over half an hour.
