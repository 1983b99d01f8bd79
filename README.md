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
| `make synth` | full-size synthesis on ASAP7 (outside CI), then `scripts/synth_report.py`: cells, area, flops and macros per unit and the setup endpoints at the slow corner, in `build/synth/report.txt`; `SYNTH_TOP=<unit>` synthesizes one unit alone into `build/synth_<unit>/report.txt` |
| `make pnr` | lays out each unit named in `PNR_UNITS` (default `cfx_regs`) of the default build with the OpenROAD flow from `syn/config.mk` and `syn/constraint.sdc`, fails on an unrouted net, a router DRC violation or negative setup or hold slack at WC or BC (`syn/pnr_check.tcl`), then runs `make gate-test` and `make gate-reset` (outside CI) |
| `make gate-test` | the top-level smoke test with the routed netlist of every unit in `PNR_UNITS` in place of its RTL (`top_gate_smoke`) |
| `make gate-reset` | the synthesized block of `make synth` in Icarus from an unknown state: every handshake output and `irq` must be known after reset |
| `make wide-long` | the wide random test with 512 logins and about 3,900 exchanges for six rounds (outside CI) |

Tests listed in `dv/top/expected_failures.txt` and
`dv/unit/expected_failures.txt` are known failures. Each line names one
expected failing message and its reason, as `<test> "<message>" <reason>`.
`make test` reports such a test as XFAIL only when every failing line of its
log holds one of its messages, every message appears, its closing error count
equals the errors it printed, and it hit no watchdog or time-out
(`scripts/test_summary.py`). Any other failure of a listed test fails the run.
The block is far past 40,000 cells, and its transmit sequencer alone maps to
225,738 cells at every build size, so `make pnr` lays out units one at a
time. This release lays out the register unit `cfx_regs` (7,218 cells),
because a layout of about 30,000 cells takes an hour on this machine. `make synth`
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
  and behind a close, an abort or a last-sequence transmit end ahead of them,
  and flow control on the tracker's commits, deletes and frees.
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
  every tick period. Checks are offered only while the placement's event
  queue has room, so a burst of timeouts never stalls received frames.
- ABTS and host abort with the highest SEQ_CNT received for BA_ACC, host close
  with the ESB index kept until the close.
- Placement through a per-exchange scatter list with realignment, WSTRB
  masking of fill bytes and bytes past the buffer or the negotiated size,
  bursts split at 16 beats, pages and 4 KB, up to 32 data bursts in flight,
  cut-through for frames that match, completions released only after
  their data's write responses, and write errors reported on the result of
  the sequence whose bytes failed. A cut-through frame in its window when a
  close, abort or termination of its exchange arrives writes no byte after
  the entry that hands the buffer back, and that entry does not wait for
  payload the MAC still holds.
- Transmit sequencer: `SEND_SEQUENCE` segments a host buffer at the smaller of
  the peer's receive data field size and the build maximum, with SEQ_ID and
  SEQ_CNT from the exchange, fill bytes, relative offset and the sequence
  initiative; `SEND_FRAME` sends one frame with a firmware header. 16 slots
  interleave sequences frame by frame, a later sequence of an exchange waits
  in order while a single-frame one reads its payload ahead, the login's
  concurrent-sequence limit holds, payload is read ahead over AXI from any
  byte address, and an abort, ABTS, close or termination stops a sequence at
  a frame boundary, also one that has given its slot back and holds only
  frames read ahead.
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
| Transmit rate, six three-frame 256-byte sequences on each of 16 exchanges, read latency 128 cycles | 1 transfer per cycle | 0.9914 aligned, 0.9846 at offset 13; 0.9918 and 0.9846 beside full-rate receive traffic (known issue 4) | `make test-top_tx_rate_256` |
| Transmit rate of the sequencer alone, read latency 128 cycles, 128, 256 and 2,112-byte single-frame sequences over 64 exchanges, and 128-byte ones over 16 | 1 transfer per cycle | 1.000 aligned and at offset 13; 0.995 and 0.987 for 160 and 200-byte sequences over 16 exchanges (known issue 1) | `make test-tx_rate_small` |
| Transmit rate at the top level, single-frame 128-byte sequences on 16 exchanges, payload reads at 128 cycles | 1 transfer per cycle | 0.8232 aligned, 0.7175 unaligned, 0.8288 on 64 exchanges (known issue 1) | `make test-top_tx_rate_short` |
| Command intake, one 64-byte entry per command, ring reads at 0, 16 and 128 cycles | one entry per 4 cycles | one entry per 3.00 cycles at each latency | `make test-host_queues_rate` |
| Last beat to last W beat, cut-through frames | 40 cycles | at most 36, mean 31.1 | `make test-top_latency` |
| Last beat to last W beat, two-frame sequences of 548 to 576 and 644 to 672 bytes, write-response latency 2 to 128 cycles | 40 cycles | at most 33 | `make test-top_latency_sizes` |
| Last beat to last W beat, cut-through frames behind a frame held until its verdict | 40 cycles | 86 to 88 (known issue 3) | `make test-top_latency_held_first` |
| Last beat to last W beat, frames held until their CRC result | 40 cycles | at most 89 (known issue 9) | `make test-top_latency` |
| Context accesses per received data frame, ten frame classes | at most 3, as the table of section 14 | equal to the table in every class; at most 3 | `make test-top_ctx_access` |
| Unit clock enables after 1,000 idle cycles, after traffic and with a sequence open | all low but the timer tick | all low after 1,064 cycles | `make test-top_idle` |
| 1,023 sequences timing out in one tick under full-rate receive traffic | none lost, receive rate kept | all 1,023 reported, receive rate 0.9983 while they drained | `make test-top_timeout_full_slot` |
| Receive rate, back-to-back 128-byte frames while 1,020 sequences time out | 1 transfer per cycle | 1.0000, every timeout within the bound | `make test-top_rate_timeouts` |
| Strobed W beats into a buffer after the close, abort or termination entry that hands it back, stop swept over a cut-through frame at full rate and with the payload held | none | none (33 held and 51 full-rate cases) | `make test-top_quiesce` |
| Frames begun after an abort, ABTS, close or re-login reaches a transmit sequence, 47 stop points each | at most 2 | at most 1 | `make test-top_tx_stop` |
| Timeout bound of section 9.3 at `TICK_PERIOD` 1, 2, 3, 63 and 64, last frames at every phase of the wheel | (`E_D_TOV` + 2) x `TICK_PERIOD` + 64 + 8n cycles | every timeout within the bound | `make test-top_timeout_bound`, `make test-timer_bound` |
| Reclaim pass against map updates and terminate requests | the timing table of section 9.5 | within it in every measured pass (275 cycles empty, bound 322) | `make test-top_reclaim_updates`, `make test-reclaim_stream` |
| Tests | | 295 pass, 5 known failures (`top_tx_rate_short`, `top_tx_rate_256`, `top_latency_held_first`, `place_held_ahead`, `tx_start_contexts`) | `make test` |
| Deliberate test bugs (mutants) | 30 drawn, later draws add rows; at most 2 waived | 40 rows, all in CI: 35 killed, 3 survivors proved equivalent (M036, M040, M048), 2 waived with their reasons (M012, M033) | `make mutants` |
| Formal proofs | proved, no bounded-only result | 21 SymbiYosys jobs pass (complete proofs and covers), 146 s in the CI run | `make formal` |
| Line and branch coverage | 90% | 99.70% of lines, 99.21% of branches, every cover point reached, measured on the RTL of an earlier release (known issue 22) | `make coverage` |
| CI run (`.ci/run`: lint, test, elab, mutants, formal) on a clean clone, 8 cores | about 10 minutes | 37 min 59 s with two synthesis runs on the same machine for its first 10 minutes, over the aim (known issue 26) | `.ci/run` |
| Murphi sequence rules model | no error | 7,939,248 states, no error (not run again this release) | `make model` |
| Murphi context pipeline model | no error | 5,682,349 states, no error (not run again this release) | `make model` |
| Clock on ASAP7 | 320 MHz | previous release, whole block: one tracker endpoint fails by 30 ps before placement (3,155 ps), 87 over the 2.6 ns aim. This release, units alone: the tracker meets the period (2,898 ps between flops, 375 endpoints over the aim), placement and lookup meet the aim (known issue 5) | `make synth`, `make synth SYNTH_TOP=<unit>` |

The synthesis figures below come from `make synth` on the default build:
Yosys with ABC mapping each kept module on its own, then OpenSTA at the slow
corner on the netlist before placement, with ideal clocks. Paths from `rst`
are left out, because the reset net has no buffer tree before placement. Other
high-fanout nets are not buffered either, so their delays are pessimistic. The
aim before placement is 2.6 ns of the 3.125 ns period. "Over aim" counts
endpoints whose arrival exceeds 2.6 ns, "failing" those with negative slack.
The run below was made on the RTL of the previous release. The rows of
other endpoints are endpoints that the report script could not assign to a
unit.

| Unit | Cells | Area (um2) | Flops | Macros | Worst arrival (ps) | Endpoints | Failing | Over aim |
|---|---|---|---|---|---|---|---|---|
| RX ingress | 9,433 | 6,852 | 1,916 | 2 | 1,144 | 2,448 | 0 | 0 |
| Login table | 100,742 | 16,868 | 10,404 | 14 | 2,116 | 10,986 | 0 | 0 |
| Exchange lookup | 40,141 | 28,741 | 5,018 | 7 | 1,386 | 5,301 | 0 | 0 |
| Sequence tracker | 135,525 | 115,659 | 10,425 | 40 | 3,155 | 19,097 | 1 | 87 |
| Placement engine | 54,957 | 41,209 | 8,946 | 16 | 1,463 | 9,899 | 0 | 0 |
| AXI manager | 9,205 | 1,202 | 1,460 | 0 | 1,091 | 1,460 | 0 | 0 |
| Host queues | 9,087 | 2,726 | 1,683 | 19 | 1,708 | 2,376 | 0 | 0 |
| Registers | 7,112 | 987 | 1,135 | 0 | 1,520 | 1,134 | 0 | 0 |
| Timer wheel | 14,955 | 7,858 | 1,368 | 4 | 1,338 | 2,424 | 0 | 0 |
| Timer tick | 0 | 0 | 0 | 0 | 617 | 25 | 0 | 0 |
| Login reclaim | 9,798 | 2,810 | 402 | 5 | 1,400 | 824 | 0 | 0 |
| Transmit sequencer | 225,738 | 36,667 | 27,182 | 4 | 1,942 | 28,240 | 0 | 0 |
| Top and clock gates | 1,678 | 244 | 268 | 0 | 1,583 | 11 | 0 | 0 |
| Top-level ports | 0 | 0 | 0 | 0 | 1,086 | 947 | 0 | 0 |
| Other endpoints (_2772_) | 0 | 0 | 0 | 0 | 432 | 1 | 0 | 0 |
| Other endpoints (_2771_) | 0 | 0 | 0 | 0 | 1,359 | 1 | 0 | 0 |
| Other endpoints (_2770_) | 0 | 0 | 0 | 0 | 1,394 | 1 | 0 | 0 |
| Whole block | 618,371 | 261,824 | 70,207 | 111 | 3,155 | 85,175 | 1 | 87 |

Area includes the macros: 16 fakeram7_2048x39, 40 fakeram7_256x256, 20
fakeram7_256x32, 19 fakeram7_64x28, 7 fakeram7_64x256, 5 fakeram7_128x64 and
4 fakeram7_256x34, counted in the netlist (the report's list of macros leaves
out the fakeram7_64x28 of the host queues). Synthesis of the whole block took
76 minutes on this machine while other work ran, most of it in ABC on the
per-login sequence counters and the transmit sequence contexts.

The sequence tracker, placement engine and exchange lookup of this release
were synthesized and timed alone, each as the top of the same flow with the
block's constraints (`make synth SYNTH_TOP=<unit>`). Their figures are listed
below, with the ports of each unit counted among its endpoints.

| Unit alone | Cells | Area (um2) | Flops | Macros | Worst (ps) | Endpoints | Failing | Over aim |
|---|---|---|---|---|---|---|---|---|
| Sequence tracker (`cfx_seq_tracker`) | 135,953 | 115,916 | 10,452 | 40 | 3,125 (input port), 2,898 between flops | 19,760 | 0 | 375 |
| Placement engine (`cfx_place`) | 56,624 | 41,458 | 9,255 | 16 | 2,054 | 11,271 | 0 | 0 |
| Exchange lookup (`cfx_xlookup`) | 39,654 | 28,696 | 5,021 | 7 | 1,702 | 5,642 | 0 | 0 |

## Known issues

Each line is a missed target, a failing test, a part not built or a weakness
found by a test, a probe, a review or reading. Failing tests are also listed
in `dv/top/expected_failures.txt` and `dv/unit/expected_failures.txt` with
their reasons.

1. `top_tx_rate_short`: single-frame 128-byte transmit sequences on 16
   exchanges with 128-cycle payload reads reach 0.8232 transfers per cycle at
   the top level (0.7175 unaligned, 0.8288 on 64 exchanges), against one. The
   sequencer alone reaches 1.000 (`make test-tx_rate_small`), so the limit is
   the round trip of an exchange's end and next start through the context
   pipeline. One exchange alone is bounded by that round trip (0.33 in a unit
   run), and 160 and 200-byte sequences reach 0.995 and 0.987 in the sequencer
   alone, because their last row fills the buffer port.
2. `tx_start_contexts`: when all 48 places of the transmit sequencer are in
   use, a command that has read its frame ahead can start ahead of older
   waiting commands of other exchanges, which breaks the ring order of section
   11.1. Waiting for a free place instead could deadlock, because the places
   are freed only behind the frame read ahead. The transmit model checks ring
   order only at the 48-place bound, and no longer checks the 16 slots or
   round-robin interleaving.
3. `top_latency_held_first`, `place_held_ahead`: cut-through frames that
   follow a frame held until its verdict take 86 to 88 cycles from their last
   beat to their last W beat at the top level (81 to 83 in the unit test),
   against 40. The planner writes frames in their order, so they wait behind
   the held frame's 66 W beats. Meeting the target needs the planner to write
   cut-through frames ahead of a held one and to release completions out of
   order, which is not built.
4. `top_tx_rate_256`: six three-frame 256-byte sequences on each of 16
   exchanges with 128-cycle reads reach 0.9914 transfers per cycle aligned
   (0.9918 beside full-rate receive traffic) and 0.9846 with the payload at
   byte offset 13, against one. Every lost cycle falls at the start, where the
   first sequences of all exchanges end together and each exchange's next
   sequence waits about 180 cycles for its start and its first read, while the
   32-frame queue of fetch records stays full. At offset 13 each frame also
   reads again the beat it shares with the previous frame. Reading a later
   multi-frame sequence ahead of the end of the active one would close the gap
   and is not built. The sequencer alone reaches 1.0000 on the same load
   (`make test-tx_rate_sequences`), and why its testbench does not show the
   start-up gap was not traced.
5. Timing before placement: the whole block of this release was not timed.
   `make synth` on the default block of the previous release's RTL missed the
   3.125 ns period at the slow corner at one tracker endpoint by 30 ps (3,155
   ps, the write stage's delete index through the operand refresh and the
   decide stage's end pass to the held ESB register), with 87 tracker
   endpoints after the 2.6 ns aim. The units changed in this release were
   synthesized and timed alone (`make synth SYNTH_TOP=<unit>`, table below),
   so their ports carry the block's port delays and paths between units are
   not timed as in the block. Every endpoint of the sequence tracker meets the
   period, its worst register-to-register path takes 2,898 ps, its worst path
   at all is the `m_plop_ready` input (781 ps input delay) to the ESB RAM's
   bank register, which meets by 0.4 ps, and 375 of its 19,760 endpoints are
   after the aim. The transmit sequencer was not synthesized again; its new
   stop compare was mapped alone to about 1,600 cells with one compare between
   flops. The decide stage still computes the whole end pass in one cycle;
   splitting it is the fix and was not made. No layout of these units has been
   made, so wire delay and the buffering of high-fanout nets are not in these
   figures.
6. `make pnr` fails. The only unit laid out, `cfx_regs`, meets every criterion
   (0 unrouted nets, 0 router DRC violations, worst setup slack 1,548.90 ps at
   WC and 1,950.60 ps at BC, worst hold slack 35.48 ps at WC and 29.70 ps at
   BC), and `top_gate_smoke` passes with its routed netlist. No other unit has
   been laid out. The reset check from X (`make gate-reset`) has not run,
   because it needs the netlist of the whole block. A `make synth` of the
   whole block on this release's RTL, and one of the transmit sequencer alone,
   were started and stopped unfinished after one hour and half an hour, to
   free the machine for the CI run.
7. The transmit fields and the unread-record fields take the ESB row to 475
   bits, which the RAM wrapper builds from 32 fakeram7_256x256 macros instead
   of the 24 fakeram7_2048x39 of a 446-bit row. The SSB row grew from 150 to
   166 bits for the highest SEQ_CNT anchor. The command entry buffer adds 19
   fakeram7_64x28 macros to the host queues.
8. The transmit sequencer maps to 225,738 cells, 27,182 of them flops (`make
   synth`), most of them the 48 sequence contexts in flops.
9. Frames held until their CRC result and longer than about 30 beats miss the
   40-cycle latency target (89 cycles measured), as the specification states.
10. The receive rate with unaligned buffers is 0.8774 transfers per cycle at
    the default build, 0.8525 at the middle build and 0.8709 at the smallest.
11. The timeout bound of section 9.3 assumes that sequences open no faster
    than back-to-back 128-byte frames arrive. The reference model still adds
    one revolution below 64 cycles per tick, so only `top_timeout_bound` and
    the timer unit tests check the bound exactly.
12. Section 9.5 bounds a reclaim pass by its map updates and terminate
    requests, but not the time the context pipeline holds a terminate request:
    1,504 requests took 5,532 cycles with no other traffic.
13. A termination by the login reclaim pass deletes a tag from an operation
    that no key lookup waits behind. A frame of the re-logged slot that is not
    a first-sequence frame can then be counted `NO_LOGIN` where the pipeline
    order gives `NO_EXCHANGE`. A first-sequence frame opens a new exchange
    either way. No test covers it. Header passes also wait a few cycles at
    every exchange that a transmitted last sequence ends, longer while a frame
    of that exchange is between its passes, and the receive rate under such
    transmit traffic was not measured.
14. When Discard Exchange closes an open sequence without reading its record,
    the exchange keeps that record's index, and an abort reads it to count the
    sequence's SEQ_CNTs in `ABORTED`. The record returns to the free list at
    the discard, so if another exchange takes it before the abort, its
    SEQ_CNTs are missing from the highest SEQ_CNT. The free list is first in,
    first out, so this needs about as many new sequences as there were free
    records. No test covers it. `make wide-long` was not run on this release;
    its last run (seed 12) ended with two `ABORTED` entries whose highest
    SEQ_CNT was below the model's, which were not traced.
15. In normal mode a flagged first frame with a SEQ_CNT above 0 is reported
    `LOSS` reason 6 (`FIRST_MISSING`) by the design and reason 1 (`GAP`) by
    the reference model. The specification names neither for this case, and no
    test reaches it.
16. Placement stops only a cut-through frame when a close, abort or
    termination of its exchange arrives. A held frame or a ring frame in that
    window relies on the context pipeline dropping it at its end pass. The
    stop reaches the planner one cycle late after a load, so one more burst of
    the stopped frame can be issued, and the entry waits for its response.
    Timer checks are offered while 32 entries of the placement's event queue
    are free, on the argument, not proved, that a check writes at most four
    entries. Entries of received frames alone can still fill the queue and
    stall frames, and with a completion ring that drains slower than about one
    entry in 8 cycles the per-check figure of the timeout bound in section 9.3
    is not guaranteed. `place_rows_race` passes with its worst frame at
    exactly 40 cycles.
17. Placement keeps the write-error marks of at most two sequences per
    exchange. A third marked SEQ_ID can come only from a frame written
    cut-through that is dropped for a bad CRC after a write of it failed. It
    sets an overflow bit, and every later result of the exchange then carries
    `WRITE_ERROR` until an abort, termination or close. Marks change in record
    order, so a result waiting for a full completion ring holds back the
    responses of later frames in the 256-entry burst table.
18. The 512 per-login sequence counters sit in flops (about 48,000 cells after
    mapping).
19. Mutants: M033 of the sequence tracker survives its unit suite and is
    waived (the write-stage register's value in the first cycle after reset
    drives no port and no RAM), and M012 of the exchange lookup is waived (the
    age of a merged write-buffer row only sets when it drains). Both waivers
    rest on reading, not on a proof. M036, M040 and M048 survive and are
    proved equivalent in each run of `make mutants`. Several rows sit on lines
    that moved, and the runner finds them by their text.
20. The unit tests of the RAM macro view run with ungated clocks, because the
    ASAP7 clock-gate cell has no simulation model here. The command fetch
    checker is bound in the host unit test only.
21. The context pipeline model keeps one SSB per exchange, and no model checks
    the SEQ_CNT state of a parked sequence. The Murphi models were not run
    again after the rule changes of this and the previous release (drop
    precedence at the end pass, the timeout of a discarding sequence, the
    held delivery of a sequence that opens and ends in one frame, the
    initiative of a rejected end frame), which they do not contain.
22. `make coverage` is not in CI, because it runs every test a second time
    with instrumented models. Its figures (99.70% of lines, 99.21% of
    branches, every cover point reached) were measured on the RTL of an
    earlier release, and that run failed on a missing exclusion and a cover
    point missing from the plan, both added since without a new run. It was
    not run on this release.
23. The formal proofs use the behavioural RAM model at small sizes. The wait
    of the timer wheel from a slot coming due to the read of its row is not
    bounded by a proof, its drain bound is proved only with the check output
    always ready, and its slot choice only with the lag under one revolution.
24. The top-level AXI memory model fails a whole burst when an error range
    touches it, while the engine fails only the command entry whose beats have
    the error. The scoreboard does not handle an abort that reaches the model
    after a transmit sequence's last frame left but before the block ended the
    sequence, followed by a termination; no test hits it.
25. Review rows A1 and A7 (design review record, section 4): a delete and an
    open of another set may meet on the last free CAM entry with either
    outcome, as the specification now allows, and no test forces it; a
    transmit load that mixes exchanges that read ahead with one long sequence
    is estimated to idle the MAC at every single-frame sequence.
26. `.ci/run` took 37 min 59 s on a clean clone with 8 cores, over the
    ten-minute aim. Lint took under a minute, the tests about 19 minutes, of
    which the first 10 shared the machine with two synthesis runs, elaboration
    4, the mutants about 12 and the proofs 2.5. The run was not measured on an
    idle machine.
