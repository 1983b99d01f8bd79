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
| `make pnr` | lays out each unit named in `PNR_UNITS` (default `cfx_regs cfx_axi_manager`) of the default build with the OpenROAD flow from `syn/config.mk` and `syn/constraint.sdc`, fails on an unrouted net, a router DRC violation or negative setup or hold slack at WC or BC (`syn/pnr_check.tcl`), then runs `make gate-test` and `make gate-reset` (outside CI) |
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
269,618 cells at the default size, so `make pnr` lays out units one at a
time. By default it lays out the register unit `cfx_regs` (7,218 cells) and
the AXI manager `cfx_axi_manager` (9,205 cells), because a layout of about
30,000 cells takes an hour on this machine. `make synth`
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
  and behind a close or an abort ahead of them, header passes of the tag set
  or RX_ID of a last-sequence transmit end held behind it, and flow control
  on the tracker's commits, deletes and frees.
- Context pipeline with one operation per cycle, full forwarding, a held
  register for the frame between its passes, SEQ_CNT normal and continuously
  increasing modes with wrap, continuously increasing and random relative
  offset, open-sequence limits, and the Process, Discard Sequence and Discard
  Exchange policies with held delivery. A sequence that a frame opens while
  ending another is parked in the ESB, so a received data frame makes at most
  three context accesses, except the frame of known issue 30.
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
  bursts split at 16 beats, pages and 4 KB, and up to 32 data bursts in
  flight. A frame that matches, and whose possible range meets no byte the
  exchange accepted before, is written cut-through, also ahead of an older
  frame held until its verdict, of a second held frame queued behind it and
  of a held frame of another sequence of its exchange whose bytes it does
  not meet. A held frame keeps only its own payload rows and takes the write
  cycles that leave the cut-through path empty, or the write channel once
  three quarters of the payload rows or of the receive order are in use or
  14 frames have completed behind it. Completions are released only after
  their data's write responses, and write errors are reported on the result
  of the sequence whose bytes failed. A cut-through frame in its window when
  a close, abort or termination of its exchange arrives writes no byte after
  the entry that hands the buffer back, and that entry does not wait for
  payload the MAC still holds.
- Transmit sequencer: `SEND_SEQUENCE` segments a host buffer at the smaller of
  the peer's receive data field size and the build maximum, with SEQ_ID and
  SEQ_CNT from the exchange, fill bytes, relative offset and the sequence
  initiative; `SEND_FRAME` sends one frame with a firmware header. 16 slots
  interleave sequences frame by frame, a later sequence of an exchange waits
  in order while a single-frame one reads its payload ahead, the login's
  concurrent-sequence limit holds, payload is read ahead over AXI from any
  byte address, a burst of frames starts once a frame of the build's
  maximum payload and a margin are read ahead of the MAC or nothing more is
  to be read, and an abort, ABTS, close or termination stops a sequence at
  a frame boundary, also one that has given its slot back and holds only
  frames read ahead.
- Command ring (post buffer, send sequence, send frame, abort, close) read
  up to 64 entries ahead in bursts, less the transmit commands the
  sequencer holds, completion ring with phase bits, unsolicited ring of 4 KB slots, interrupt,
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
| Transmit rate, six three-frame 256-byte sequences on each of 16 exchanges, read latency 128 cycles, from the 17th frame | 1 transfer per cycle | 1.0000 aligned and at offset 13 on the default and the smallest build, also from the end of the 11th frame with write responses at 100 cycles and receive traffic on 32 other exchanges (receive 1.0000) | `make test-top_tx_rate_256`, `make test-top_min_tx_rate_256` |
| Transmit rate, multi-frame sequences of 512 bytes (16, 32 and 64 exchanges), of 256 to 2,112 bytes (20 exchanges) and of 2,112 bytes, read latency 2 and 128 cycles | 1 transfer per cycle | 1.0000 from the 17th frame and over the middle half of the frames in every case; five logins of `RX_SIZE` 256 to 2,112 with four exchanges each, four draws aligned and at offset 13, from the end of the 11th frame 1.0000; the sequencer alone with the same sizes, reads at 128 or 2 to 128 cycles, 1.000 (known issue 3) | `make test-top_tx_rate_512`, `-top_tx_rate_mixed`, `-top_tx_rate_exchanges`, `-top_tx_rate_2112`, `-top_tx_rate_sizes`, `-tx_rate_mixed` |
| Transmit rate of the sequencer alone, read latency 128 cycles, 128, 256 and 2,112-byte single-frame sequences over 64 exchanges, and 128-byte ones over 16 | 1 transfer per cycle | 1.000 aligned and at offset 13; 0.994 and 0.988 for 160 and 200-byte sequences over 16 exchanges (known issue 1) | `make test-tx_rate_small` |
| Transmit rate at the top level, single-frame 128-byte sequences on 16 exchanges, payload reads at 128 cycles | 1 transfer per cycle | 0.8559 aligned, 0.7259 unaligned, 0.8570 on 64 exchanges; over a long run the read channel bounds this load at 0.83 (known issue 1) | `make test-top_tx_rate_short` |
| Receive rate, 512-byte frames on 32 exchanges (256-byte on the smallest build) while 160 other exchanges each end with a 128-byte `SEND_SEQUENCE` with `LAST_SEQ`, commands posted back to back or 6 cycles apart | 1 transfer per cycle | 1.0000 on both builds while the transmit sequences run and over the whole traffic | `make test-top_rx_rate_tx_last`, `-top_min_rx_rate_tx_last`, `-top_rx_rate_last_seq`, `-top_min_rx_rate_last_seq` |
| Command intake, one 64-byte entry per command, ring reads at 0, 16 and 128 cycles | one entry per 4 cycles | one entry per 3.00 cycles at each latency | `make test-host_queues_rate` |
| Last beat to last W beat, cut-through frames | 40 cycles | at most 37, mean 32.1 | `make test-top_latency` |
| Last beat to last W beat, two-frame sequences of 548 to 576 and 644 to 672 bytes, write-response latency 2 to 128 cycles | 40 cycles | at most 34 | `make test-top_latency_sizes` |
| Last beat to last W beat, cut-through frames behind a frame held until its verdict | 40 cycles | 31 to 33 | `make test-top_latency_held_first` |
| Last beat to last W beat, frames 2 to 4 of a sequence whose first frame is held past the next offset: 2,088 or 1,528 bytes 4,096 bytes past it with every pattern of 0 to 3 idle cycles and random rounds of other sequences; 1,528 to 2,112 bytes from offset 4,100 with the held offset modulo 32 from 0 to 28, every pattern of 0 to 3 idle cycles and write responses 20 to 128 cycles | 40 cycles | at most 37 in every case (9,216 sweep rounds); the held frame itself 202 to 664 | `make test-top_order_latency_held_own`, `make test-top_latency_held_far`, `make test-top_order_latency_sweep`, `make test-top_order_latency_sweep_sizes` |
| Last beat to last W beat, cut-through frames behind a held frame of another exchange, after a SEQ_CNT gap, or of 1,024 bytes | 40 cycles | at most 40 (behind a held ring frame 31 to 40); behind two held frames in a row at most 39; behind three held frames of 2,112 or of 256 bytes at most 33, behind a 2,112-byte held frame and two of 256 bytes up to 81 (known issue 32) | `make test-top_order_latency_held_other`, `make test-top_order_latency_held_two`, `make test-top_order_latency_held_three` |
| Last beat to last W beat, cut-through frames in streams of 160 and 240 back-to-back frames with held frames among them | 40 cycles | with a held frame before every eight 2,112-byte frames at most 35, held frames up to 1,236; behind one held frame up to 92 and 94 (55 of 240 over 40), 90 behind a held frame of their own exchange's other sequence, 86 and 113 with frames of 1,000 to 2,112 bytes, receive rate 1.0000 in every case (known issue 4) | `make test-top_order_latency_stream`, `make test-top_order_latency_many`, `make test-top_order_stream_held` |
| Last beat to last W beat, frames held until their CRC result | 40 cycles | up to 320 bytes at most 38; 384 to 960 bytes 44 to 82, 2,112 bytes 156 (known issue 9) | `make test-top_latency_held_short`, `make test-top_latency` |
| Context accesses per received data frame, ten frame classes | at most 3, as the table of section 14 | equal to the table in every class; at most 3; a middle frame that clears its sequence's mark in the record of accepted bytes makes 4 (known issue 30) | `make test-top_ctx_access`, `make test-top_fence_below_first` |
| Unit clock enables after 1,000 idle cycles, after traffic and with a sequence open | all low but the timer tick | all low after 1,064 cycles | `make test-top_idle` |
| 1,023 sequences timing out in one tick under full-rate receive traffic | none lost, receive rate kept | all 1,023 reported, receive rate 0.9983 while they drained | `make test-top_timeout_full_slot` |
| Receive rate, back-to-back 128-byte frames while 1,020 sequences time out | 1 transfer per cycle | 1.0000, every timeout within the bound | `make test-top_rate_timeouts` |
| Strobed W beats into a buffer after the close, abort or termination entry that hands it back, stop swept over a cut-through frame at full rate and with the payload held | none | none (33 held and 51 full-rate cases) | `make test-top_quiesce` |
| Frames begun after an abort, ABTS, close or re-login reaches a transmit sequence, 47 stop points each | at most 2 | at most 1 | `make test-top_tx_stop` |
| Timeout bound of section 9.3 at `TICK_PERIOD` 1, 2, 3, 63 and 64, last frames at every phase of the wheel | (`E_D_TOV` + 2) x `TICK_PERIOD` + 64 + 8n cycles | every timeout within the bound | `make test-top_timeout_bound`, `make test-timer_bound` |
| Reclaim pass against map updates and terminate requests | the timing table of section 9.5 | within it in every measured pass (275 cycles empty, bound 322) | `make test-top_reclaim_updates`, `make test-reclaim_stream` |
| Tests | | 372 pass, 8 known failures (`top_tx_rate_short`, `top_order_latency_stream`, `top_order_latency_many`, `top_order_latency_held_three`, `top_latency_held_short`, `top_fence_below_first`, `place_held_hazards`, `tx_start_contexts`) | `make test` |
| Deliberate test bugs (mutants) | 30 drawn, later draws add rows; at most 2 waived | 40 rows, all in CI: 35 killed, 3 survivors proved equivalent (M036, M040, M048), 2 waived with their reasons (M012, M033) | `make mutants` |
| Formal proofs | proved, no bounded-only result | 21 SymbiYosys jobs pass (complete proofs and covers) | `make formal` |
| Line and branch coverage | 90% | 99.67% of lines, 99.32% of branches, every cover point reached, measured before the last two tracker changes; the target failed on plan rows since added and on `reclaim_small` (known issues 21 and 34) | `make coverage` |
| CI run (`.ci/run`: lint, test, elab, mutants, formal) on a clean clone, 8 cores | about 10 minutes | 40 min 48 s (214 min of user CPU) with a whole-block synthesis on the same machine, over the aim (known issue 25) | `.ci/run` |
| Murphi sequence rules model | no error, under five minutes | 17,817,870 states, no error, 85 s | `make model` |
| Murphi context pipeline model | no error, under five minutes | 8,426,635 states, no error, 57 s | `make model` |
| Layout of the block on ASAP7 | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | `cfx_regs` and `cfx_axi_manager` only: routed, 0 DRC, setup slack 1,430.55 ps or more, hold slack 29.70 ps or more; the other units not laid out (known issue 6) | `make pnr` |
| Clock on ASAP7 | 320 MHz | every endpoint meets 3.125 ns before placement, worst 2,741 ps in the tracker, 236 endpoints over the 2.6 ns aim (known issue 5) | `make synth` |

The synthesis figures below come from `make synth` on the default build:
Yosys with ABC mapping each kept module on its own, then OpenSTA at the slow
corner on the netlist before placement, with ideal clocks. Paths from `rst`
are left out, because the reset net has no buffer tree before placement. Other
high-fanout nets are not buffered either, so their delays are pessimistic. The
aim before placement is 2.6 ns of the 3.125 ns period. "Over aim" counts
endpoints whose arrival exceeds 2.6 ns, "failing" those with negative slack.
The whole-block run below is of the released RTL.

| Unit | Cells | Area (um2) | Flops | Macros | Worst arrival (ps) | Endpoints | Failing | Over aim |
|---|---|---|---|---|---|---|---|---|
| RX ingress | 87,727 | 17,029 | 13,723 | 2 | 1,347 | 14,255 | 0 | 0 |
| Login table | 100,914 | 16,865 | 10,426 | 14 | 2,003 | 11,008 | 0 | 0 |
| Exchange lookup | 41,908 | 28,954 | 5,137 | 7 | 1,303 | 5,420 | 0 | 0 |
| Sequence tracker | 136,122 | 128,678 | 11,465 | 38 | 2,741 | 14,049 | 0 | 234 |
| Placement engine | 66,924 | 43,255 | 10,888 | 17 | 2,639 | 11,881 | 0 | 2 |
| AXI manager | 9,205 | 1,202 | 1,460 | 0 | 1,170 | 1,460 | 0 | 0 |
| Host queues | 9,167 | 2,736 | 1,690 | 19 | 1,361 | 2,355 | 0 | 0 |
| Registers | 7,167 | 995 | 1,135 | 0 | 1,438 | 1,134 | 0 | 0 |
| Timer wheel | 14,947 | 7,866 | 1,368 | 4 | 1,313 | 2,424 | 0 | 0 |
| Login reclaim | 9,370 | 2,754 | 402 | 5 | 900 | 612 | 0 | 0 |
| Transmit sequencer | 269,618 | 42,561 | 34,635 | 4 | 1,872 | 35,693 | 0 | 0 |
| Top and clock gates | 1,772 | 255 | 284 | 0 | 1,621 | 295 | 0 | 0 |
| Top-level ports | 0 | 0 | 0 | 0 | 1,301 | 947 | 0 | 0 |
| Whole block | 754,841 | 293,150 | 92,613 | 110 | 2,741 | 101,533 | 0 | 236 |

Area includes the macros: 46 fakeram7_2048x39, 8 fakeram7_256x256, 21
fakeram7_256x32, 19 fakeram7_64x28, 7 fakeram7_64x256, 5 fakeram7_128x64 and
4 fakeram7_256x34. The worst path runs in the tracker's event stage, from the
delete index register through the operand compares to the event record
register. The RX ingress holds the row map of the receive order in flops
(known issue 31). Synthesis of the whole block took 2 h 25 min on this
machine while a CI run and other work ran, and its netlist passes `make
gate-reset`. The transmit fetch's 64-entry frame record queue
(4,352 bits) stays in flops, so `syn/config.mk` accepts flop arrays up to
8,192 bits.

## Known issues

Each line is a missed target, a failing test, a part not built or a weakness
found by a test, a probe, a review or reading. Failing tests are also listed
in `dv/top/expected_failures.txt` and `dv/unit/expected_failures.txt` with
their reasons.

1. `top_tx_rate_short`: single-frame 128-byte transmit sequences on 16
   exchanges with 128-cycle payload reads reach 0.8559 transfers per cycle
   (0.7259 unaligned, 0.8570 on 64 exchanges), against one. Each such
   sequence needs 4 payload beats and a 2-beat command entry on the one AXI
   read channel for its 5 transfers, so over a long run no transmit design
   passes 0.83 on this load. The window of the test gains from entries read
   before it. Unaligned two-frame 512-byte sequences exceed the read
   channel the same way. Meeting the target needs the command entries off the
   payload's read channel. The sequencer alone, with commands handed over
   directly, reaches 1.000 (`make test-tx_rate_small`); there 160 and
   200-byte sequences reach 0.994 and 0.988, because their last row fills the
   buffer port.
2. `tx_start_contexts`: when all 48 places of the transmit sequencer are in
   use, a command that has read its frame ahead can start ahead of older
   waiting commands of other exchanges, which breaks the ring order of section
   11.1. Waiting for a free place instead could deadlock, because the places
   are freed only behind the frame read ahead. The transmit model checks ring
   order only at the 48-place bound, and it checks neither the 16 slots nor
   the round-robin interleaving.
3. First frame of a transmit burst: once the frame record queue of the
   transmit sequencer has run empty, the next frame waits for the lead of
   the Coalinga-FC2 Microarchitecture (section 3.12.5), so that every later
   frame, of any size, is complete when its turn comes. That section gives
   the delay this adds to the first frame, which no test measures. The wait
   is armed again after any cycle with no frame record queued, so a
   one-frame response that follows a stream of other exchanges waits the
   same way while their reads are in flight (design review record, row
   A14). No transmit latency is specified, and from the end of the 11th
   frame the rate meets its target with frames of 256 to 2,112 bytes
   (`top_tx_rate_sizes`, `top_tx_rate_mixed`, `tx_rate_mixed`).
4. Latency behind a held frame in long loads: a held frame in a stream of
   back-to-back frames takes the write channel once 14 cut-through frames
   have completed behind it, as section 15 of the Interface Specification
   gives, and the cut-through frames that follow wait: up to 92 cycles in
   the 240-frame stream of `top_order_latency_stream`, whose held frame takes
   1,031 cycles, and in `top_order_latency_many` 94 (55 of 240 frames over
   40), 90 with the held frame in the other sequence of their own exchange,
   86 with unaligned frames of 1,000 to 2,112 bytes behind one held frame,
   and 113 (129 of 160) with such frames and a held frame before every
   eighth. Back-to-back frames of about 2 KB leave about one free write cycle
   per frame, so a 2,112-byte held frame would need about 66 of them.
   Meeting the target there needs a receive order of about 2,300 slots, a
   row map of that size in a RAM macro, and a planner that lets that many
   frames complete behind a held frame. With a held frame before every eight
   2,112-byte frames the streams meet it (32 to 35 cycles, held frames up to
   1,236 cycles, `top_order_latency_stream` and `top_order_stream_held`). A
   cut-through frame whose write range meets that of a held frame of
   another sequence of its own exchange waits for it (section 10.2) and can
   miss the target too.
5. Timing before placement only: every endpoint of the block meets the
   3.125 ns period at the slow corner (`make synth`), but 234 tracker
   endpoints and 2 placement endpoints arrive after the 2.6 ns aim, the worst
   at 2,741 ps in the tracker's event stage, from the delete index register
   through the operand compares. The tracker's decide stage computes the
   whole end pass in one cycle, with the record of accepted bytes on its
   accept decision (design review record, rows A13 and A15); splitting it is
   the fix and was not made. The 1,024:1 row map read on the payload read
   address (row A12) stays within the aim. No layout of these units has been
   made, so wire delay and the buffering of high-fanout nets are not in these
   figures.
6. `make pnr` lays out `cfx_regs` and `cfx_axi_manager` only, and the other
   units have not been laid out, so the release criterion of a laid-out
   block is not met. Both layouts, rerun on this release (their RTL is
   unchanged), are routed with 0 unrouted nets and 0 router DRC violations.
   Worst setup slack is 1,548.90 ps at WC and 1,950.60 ps at BC for
   `cfx_regs`, 1,430.55 ps and 1,583.16 ps for `cfx_axi_manager`, and worst
   hold slack 35.48 and 29.70 ps, and 66.21 and 33.33 ps. `top_gate_smoke`
   passes with both routed netlists in the RTL of this release (`make
   gate-test`). `make pnr` was run as its parts: the two layouts and their
   checks with the gate-level test, then `make gate-test` again on the final
   RTL and `make gate-reset` on the netlist of the whole-block synthesis.
7. The transmit fields, the unread records and the record of accepted bytes
   widen the ESB row, and the highest-SEQ_CNT anchor, the marks of the next
   SEQ_CNT and the span of accepted bytes widen the SSB row (Coalinga-FC2
   Microarchitecture, section 3.4). The RAM wrapper builds the ESB RAM from
   fakeram7_2048x39 macros, of which the block uses 46 (`make synth`). The
   command entry buffer of the host queues takes 19 fakeram7_64x28 macros.
8. The transmit sequencer maps to 269,618 cells, 34,635 of them flops (`make
   synth`), most of them the 48 sequence contexts and the 64-entry frame
   queues in flops.
9. Frames held until their CRC result and longer than 320 bytes miss the
   40-cycle latency target, as the specification states: 44 to 82 cycles for
   384 to 960 bytes in runs of held frames (`top_latency_held_short`), and
   156 cycles with 2,112-byte frames (`top_latency`). While the next
   frame of such a run waits for its verdict, the held frame is written in
   two-beat bursts, each into an empty write path. Frames of up to 320 bytes
   meet it (at most 38 cycles).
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
    either way. No test covers it.
14. A discarded exchange keeps the SSBs of sequences that Discard Exchange
    closed unread until its abort, close or termination (section 8.1), so a
    host that neither aborts nor closes a discarded exchange holds up to two
    SSBs for it.
15. Placement stops only a cut-through frame when a close, abort or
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
16. Placement keeps the write-error marks of at most two sequences per
    exchange. A third marked SEQ_ID can come only from a frame written
    cut-through that is dropped for a bad CRC after a write of it failed. It
    sets an overflow bit, and every later result of the exchange then carries
    `WRITE_ERROR` until an abort, termination or close. Marks change in record
    order, so a result waiting for a full completion ring holds back the
    responses of later frames in the 256-entry burst table.
17. The 512 per-login sequence counters sit in flops (about 48,000 cells after
    mapping).
18. Mutants: M033 of the sequence tracker survives its unit suite and is
    waived (the write-stage register's value in the first cycle after reset
    drives no port and no RAM), and M012 of the exchange lookup is waived (the
    age of a merged write-buffer row only sets when it drains). Both waivers
    rest on reading, not on a proof. M036, M040 and M048 survive and are
    proved equivalent in each run of `make mutants`. The line drawn for M015
    is gone from the placement engine, and its row mutates the line in its
    place, which loads the row a burst restarts from. A mutant stops at the
    first test of its target that fails.
19. The unit tests of the RAM macro view run with ungated clocks, because the
    ASAP7 clock-gate cell has no simulation model here. The command fetch
    checker is bound in the host unit test only.
20. The context pipeline model keeps one SSB per exchange, the sequence rules
    model lets only the first sequence have three frames and keeps no record
    of a parked sequence, so no model checks the SEQ_CNT state of a parked
    sequence. The sequence rules model writes a `LIMIT` entry for an
    unflagged frame refused at the limit under Discard Exchange in normal
    mode, where the specification (sections 9.2 and 12.2), the reference model
    and the design write none. Neither model contains transmit sequences or
    the marks of the next SEQ_CNT (Coalinga-FC2 Protocol and Pipeline
    Models, section 3), so the next SEQ_CNT that a transmit end sets
    (section 11.2) and the later received frames that meet it are checked
    only in simulation.
21. `make coverage` is not in CI, because it runs every test a second time
    with instrumented models. Its figures (99.67% of lines, 99.32% of
    branches, every cover point reached) were measured on this release
    before the last two changes of the sequence tracker (verification plan,
    section 2.3). That run failed on five cover points missing from the plan,
    a cover property without a label and `reclaim_small` (known issue 34).
    The plan rows and the label were added afterwards without a new run.
22. The formal proofs use the behavioural RAM model at small sizes. The wait
    of the timer wheel from a slot coming due to the read of its row is not
    bounded by a proof, its drain bound is proved only with the check output
    always ready, and its slot choice only with the lag under one revolution.
23. The top-level AXI memory model fails a whole burst when an error range
    touches it, while the engine fails only the command entry whose beats have
    the error. The scoreboard does not handle an abort that reaches the model
    after a transmit sequence's last frame left but before the block ended the
    sequence, followed by a termination; no test hits it.
24. Review rows A1 and A7 (design review record, section 4): a delete and an
    open of another set may meet on the last free CAM entry with either
    outcome, as section 7.2 of the specification allows, and no test forces
    it; a transmit load that mixes exchanges that read ahead with one long
    sequence is estimated to idle the MAC at every single-frame sequence.
25. `.ci/run` took 40 min 48 s on a clean clone with 8 cores, over the
    ten-minute aim, while a whole-block synthesis ran on the same machine.
    `top_timeout_tick_max` alone takes about 300 CPU seconds against its
    600 s wall-clock limit, so a run on a heavily loaded machine can fail on
    that limit. Every check runs in one job pool; the builds of the Verilator
    models take about 3,700 CPU seconds of the run. The run was not measured
    on an idle machine.
26. Where a transmit start and a stop meet at the end of the sequence before
    (section 13 leaves the order to the pipeline), the transmit reference
    model follows the order the block shows. A close in that window is not
    tested.
27. A last-sequence transmit end waits at the tracker while a header pass
    that could meet it is in flight, and header passes of its exchange's tag
    set or RX_ID wait behind it. With 160 single-frame 128-byte last
    sequences posted back to back beside full-rate receive traffic, the last
    transmit frame leaves 1,119 cycles after the first command on the default
    build and 1,204 on the smallest (`top_rx_rate_tx_last`); the waits cost
    at least two cycles per such end.
28. Found by reading, no test: at exactly 32,768 past the highest SEQ_CNT,
    the "ahead of" rule of the specification and the wrapped compare of the
    design and the model give different answers. The reference model does
    not check the first SEQ_CNT that a refused sequence opened behind the
    expected value reports (section 8.3).
29. The two older full-receive-rate phases of `top_tx_rate_256` send
    2,048-byte frames to a login whose `RX_SIZE` is 256, so the model and the
    block refuse every receive frame and those phases do not load the write
    channel. The phases with receive traffic on 32 other exchanges carry
    accepted frames.
30. The record of accepted bytes (section 10.2) keeps a low span and one
    island, so it can cover bytes that were never accepted, and a matching
    frame whose possible range meets such bytes is held and misses the
    latency target. With normal SEQ_CNT, where two sequences of an exchange
    can be open, a middle frame of a sequence marked as lying above the
    island whose offset lies below the island clears the mark and writes the
    ESB, so it makes four context accesses, one over the target.
    `top_fence_below_first` shows it: the 8-byte frame that sequence 1
    places at offset 1,088, below its first frame at 32,768, with no
    relative offset or at its Parameter after a SEQ_CNT gap, makes four
    accesses in all four cases, and the rejected cut-through frame of the
    other sequence that follows is held and writes none of those bytes.
31. The row map of the receive order is a 1,024 by 8-bit register file in
    flops (about 11,600 flops with the free list and the range queues,
    counted from their widths), read in the cycle of the fetch through a
    1,024:1 multiplexer. A RAM macro with the row looked up a cycle early
    would be smaller. The ingress does not check the release walk before it
    takes a slot again. The bound that keeps the walk ahead (Coalinga-FC2
    Microarchitecture, section 3.1) rests on the 14-frame waiting limit and
    is not enforced in the RTL (design review record, row A12).
32. The planner queues one held frame beside the held slot, so three held
    frames in a row ahead of cut-through frames still hold those frames back
    until the first held frame completes planning
    (`top_order_latency_held_three`). Three held frames of 2,112 bytes, or
    of 256 bytes, ahead of or between cut-through frames of 2,112 and 1,024
    bytes keep every cut-through frame within 33 cycles. A 2,112-byte held
    frame followed by two of 256 bytes has not completed planning when the
    third arrives, and the cut-through frames then take up to 73 cycles
    (16 of 16 over 40) with the held frames ahead of them, 73 (12 of 16)
    with them in a row between, and 81 (10 of 16) with one after each of
    the first three cut-through frames.
33. `place_held_hazards`: its buffer-full case expects the payload buffer to
    fill behind a held frame at full W rate, but the held frame takes the
    write channel once three quarters of the buffer are in use (Interface
    Specification, section 15), so the buffer does not fill and the check
    that the held frame is written from a full buffer is not reached in that
    unit test. The top-level phase of `top_order_stream_held` with WREADY at
    half rate runs the full-buffer load and checks its data and completions,
    but not that the buffer fills.
34. `reclaim_small` failed in the instrumented build of `make coverage`: a
    reclaim pass reset in mid-pass took 41 cycles against the unit
    testbench's bound of 40. The plain build of the same seed draws a
    different stimulus and passes. The case was not investigated.
35. Found by planting one-line faults by hand in the units of the last
    changes (not rows of the mutant table, whose rows are drawn by
    `scripts/mutants_draw.py`): with the `!held_needs` term dropped from the
    planner's take of a verdict by the held-slot queue, every placement unit
    test still passes, because the placement testbench always delivers a
    frame's verdict before the next frame's record. The term is therefore
    not tested. Ten other such faults in the record of accepted bytes, the
    next SEQ_CNT marks, the row map and row return, the transmit lead and the
    burst path count were caught by the unit tests.
