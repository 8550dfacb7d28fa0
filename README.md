# agadir-rtr

agadir-rtr is the router and network interface of one node of a 3D-torus
fabric: six 256-bit torus ports with five virtual channels each, an
AXI4-Stream host interface, a 256-bit AXI4 manager for the drain ring and an
APB4 register block, on one 400 MHz clock in ASAP7. It routes fully
adaptively, recovers from deadlock over an up*/down* escape channel and
reconfigures around link and node faults without stopping traffic, with the
reconfiguration protocol (static, ud-sel, ud-sel/throttle or ud-sel/fa-sel)
chosen at run time.

```
            PHY X+ X- Y+ Y- Z+ Z-                            APB4   irq
                  |  (x6)                                      |      |
        +---------v---------+                           +------v------+
        | link layer        |  CRC-32, go-back-N replay, | CSR block   |
        | retry store       |  credits, loop-back        | event log   |
        +---------+---------+  recovery                 +------+------+
                  |                                            | config, tables
        +---------v---------+   +---------------+       +------v------+
        | input unit        |-->| route compute |<------| table       |
        | 48-flit VC buffer |   +---------------+       | manager     |
        | blocked timers    |                           +------^------+
        +----+----------+---+                                  | epochs
             |          | control flits  +-----------------+   |
             |          +--------------->| reconfiguration |---+
             |                           | controller      |  window, link
             |                           +--------+--------+  declarations
             |                                    | notices, acks (input 7)
        +----v------------------------------------v------------------+
        | VC and switch allocators, 8x8 crossbar, output units       |
        +----+-------------------------+-------------------+---------+
             | torus outputs (x6)      | port 6            | port 7
             v                         v                   v
        link layer, PHY          ejection unit        drain unit, 96 KB
                                 AXI4-Stream out      buffer, AXI4 ring spill
                                                           |
  AXI4-Stream in --> injection unit (packetizer, throttle, |
                     reinjection arbiter, own table copy) <+ drained packets
                     --> port 6 input
```

## Features

- Link layer per torus port: PHY word framing, per-flit CRC-32, sequence
  numbers, 128-entry retry store with go-back-N replay, cumulative credit
  counters, heartbeat, link-down detection and software retrain. After a
  fault the retry store frees what the far end accepted and loops every other
  stored packet back whole into the port's own input, or discards the packets
  already sent when the far end's notice does not come (node fault).
- Input unit: 48-flit buffer shared by five channels (2 reserved each),
  linked-list queues, lookahead table read, per-head route store, wormhole
  state, poisoned tails for worms cut by a link failure, and a blocked timer
  per adaptive channel.
- Route compute: minimal and bounded non-minimal adaptive candidates with
  dateline wraparound, live-port masking, misroute limit, escape port, table
  parity check and the drain, restamp and discard rules by table epoch.
- Deadlock detector: a timed-out adaptive head enters the escape channel on
  the active table's up*/down* port within 4 cycles, and inside a window the
  latched protocol decides (drain, wait for commit, or drain every older
  packet in static mode).
- Reconfiguration controller: fault declaration by link or software, fault
  notices flooded and acknowledged hop by hop with deduplication by epoch and
  origin, the far-end rule (one epoch per link fault), resend on time-out,
  8-bit epoch numbers, window state and the WINDOW register.
- Table manager: seven copies of two 4,096-entry banks, shadow-bank writes
  over APB, hardware drain flags and an atomic commit.
- Speculative separable VC and switch allocation in one stage with the
  specified priority classes, adaptive port choice by downstream credits and
  an 8x8 crossbar that multicasts control flits.
- Injection: packetizer with range check and epoch stamp, blocked timer and
  escape entry of its own, token-bucket throttle and static-mode stop inside a
  window, and a reinjection arbiter that alternates new and drained packets
  after commit.
- Drain unit: 96 KB buffer in two interleaved banks, spill of whole packets to
  a ring in node memory over AXI4 with error handling, and the reinjection
  feed. Ejection discards poisoned packets whole.
- APB4 register block with the C header `sw/include/agr_regs.h`, event log,
  counters and interrupt.

The port-level specification is `doc/interface.rst`, the design is described in
`doc/architecture.rst`, the review of the plan is in `doc/design_review.rst`,
and the benches, models, proofs, coverage and mutants are described in
`doc/verification.rst`.

## Building and testing

```
make lint      # Verilator -Wall and slang on the router build
make elab      # synthesis lint: no latch, loop, undriven or multiply driven net
make test      # C model self-test, then every line of dv/tests/cases/regression.list
make mutants   # one-line faults of dv/mutants/mutants.tsv, each on a copy of the tree
make coverage  # line and branch coverage in Verilator, with the cover points
make formal    # SymbiYosys proofs of dv/formal
make model     # rumur models of the link replay and the flood (outside CI)
make synth     # full-size synthesis at the ASAP7 slow corner (outside CI)
```

CI runs `.ci/run`, which installs its packages and runs `make lint`,
`make elab`, `make test`, `make mutants`, `make coverage` and `make formal`.
The tools that run each step, and their versions, are listed in
`tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Zero-load latency, receive to next transmit interface | 5 cycles, 3 in the router | 5 cycles | `make test` (agr_tb_single zero_load, agr_tb_net uniform on 4x4x2 and 3x3x1) |
| Body flits behind the head | one per cycle | one per cycle | `make test` (agr_tb_single zero_load) |
| Zero-load latency after bit errors at 1 flit in 10,000 stop | 5 cycles | 5 cycles | `make test` (agr_tb_single bit_errors, agr_tb_net bit_errors) |
| Escape entry after the later of time-out and a free escape channel with credit | 4 cycles at time-outs 32 and 64 | worst 3 (time-out 32) and 2 (time-out 64) over 72 packets each. With the commit on or one cycle before the expiry cycle, 3 at the injection input and 4 at a torus input | `make test` (agr_tb_single escape_entry, swap_on_timeout, inject_swap_on_timeout) |
| Flood time on the 4x4x2 torus at 0.25 flit/node/cycle, 10 faults | 40 cycles | worst 32 cycles | `make test` (agr_tb_net flood) |
| Notice forward, receive to transmit interface | 5 cycles | 5 cycles on every port | `make test` (agr_tb_single notice_forward, agr_tb_ctrl forward) |
| Accepted throughput in every 500-cycle window across a link fault, ud-sel/fa-sel at 0.2 flit/node/cycle | within 10% of offered | worst window 97.5% (ud-sel 97.0%) | `make test` (agr_tb_net link_fault 4 and 2) |
| Drain buffer held without a spill | 96 KB | 98,304 B | `make test` (agr_drain_tb capacity) |
| Drain write rate beside a spill, and beside reinjection | one flit per cycle | 0.997 and 1.000 | `make test` (agr_drain_tb rates) |
| Clock at the ASAP7 slow corner | 400 MHz, no negative slack | met: worst slack +15.4 ps, total 0, 408,249 cells. The synthesis tool's layout estimate meets the clock with 42 ps to spare | `make synth` |
| Line and branch coverage, every unit | 90% | 99.1% of lines and 97.7% of branches, every unit at 95.1% or more | `make coverage` |
| Cover points of the test plan | every point hit | 5 of 5 | `make coverage` |
| Formal proofs | every proof passes | 5 of 5 (one bounded at 14 cycles) | `make formal` |

The synthesis slacks are by ideal clocks and fan-out wires before repair. The
worst paths end in the controller's record. The margin is thin and moves with
unrelated edits: trees of this release measured between -103 ps and +68 ps on
the way, on paths from the active table bank, the output credits and the
throttle. The table state is therefore registered once per table copy, and
the active epoch once more for the controller. Layout (`make pnr`), equivalence checking
and gate-level simulation have not been run.

## Known issues

Tests that fail against this release stay in the regression list marked
`known`, and do not fail `make test`. No test is marked `known` at present.

Other weaknesses found by tests, review and the benches:

- A software `FAULT_DECLARE` puts the origin's notice on the transmit interface 6 cycles after the register write, against the 4 cycles the design has after a link goes down, because the write passes the register block and the record first. The flood figure above counts from loss of signal.
- A chosen control flit waits until every port it names has channel-0 credit, so a port whose far end stops returning credit holds other control traffic until that link is declared down.
- A port's queue of owed acknowledgments holds 4. When it is full an acknowledgment is dropped, and the sender resends the notice after `RESEND_TIMEOUT`.
- A new record entry is written one cycle after its grant. A notice that arrives in the cycle after a commit frees a full record is refused, and its sender resends it. In the cycle of a far-end declaration a control flit can still be granted towards that port, and it is not sent because the link is already down.
- The manager must commit an epoch only after the flood of its notices and the far-end declarations they cause are over (found by the flood model). The manager model of the network bench follows this rule, and the router does not check it.
- After a ring write error the kept packet holds back the buffer space of younger packets until it has been reinjected. A read-back always fetches nine beats.
- The event log takes one entry per cycle round robin over its sources, so entries of different sources are not in arrival order. The time stamp in `EVENT_DATA3` orders them.
- A commit while a timed-out head waits for a busy escape channel (the head makes no request in the swap cycle and is read again) is covered by assertions only, not by a directed test.
- In `agr_tb_net escape_commit` the escape heads that wait across the commit are all restamped on this seed, so the drain-flag path at a commit is shown on the 4x4x2 torus only by `agr_tb_net old_epoch` and `agr_tb_single escape_swap`. With a burst of 40 packets per source to the two held sinks instead of 24, a packet outlived the watchdog's age limit after the sinks resumed, which was not investigated further.
- The network monitor starts a packet's up*/down* path again when it first sees the reinjected bit, so a packet drained twice would be refused by the hop check (a false failure, never a missed one).
- The static-window check of `agr_tb_net_ternary protocol_window` assumes that a granted head is on the transmit interface 3 cycles later, which a replay on that link would delay. That test runs without bit errors.
- Benches that draw their own seed from `$urandom` run a different scenario for one seed in the simulator and in Verilator.
- The retry store proof is bounded at 14 cycles, and the flood model's two 4-node scopes with two faults run without commits to stay under five minutes.
- The single-router and pair benches match poisoned fragments to logged cuts by source and destination. The network bench matches them by packet identity.
- The network benches build their routers with a 512-entry table (`TableDepth`) to keep run time down. The full-size build is linted, tested in the other benches and synthesized. They build and run in Verilator (`agr_tb_net_ternary uniform 1` was built at `-O0` in 16 minutes and passed), but are left out of `make coverage`, which they would make far longer.
- `make test` runs the network benches three at a time, because one needs up to 5 GB. The whole of `.ci/run` took 27 minutes on eight cores in a clean clone, and was not timed on two cores.
