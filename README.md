# agadir-rtr

agadir-rtr is the router and network interface of one node of a 3D-torus
fabric: six 256-bit torus ports with five virtual channels each, an
AXI4-Stream host interface, a 256-bit AXI4 manager for the drain ring and an
APB4 register block, on one 400 MHz clock in ASAP7. It routes fully
adaptively, recovers from deadlock over an up*/down* escape channel and is
built to reconfigure around link and node faults without stopping traffic.

```
            PHY X+ X- Y+ Y- Z+ Z-                            APB4   irq
                  |  (x6)                                      |      |
        +---------v---------+                           +------v------+
        | link layer        |  CRC-32, go-back-N replay, | CSR block   |
        | retry store       |  credits, training         | event log   |
        +---------+---------+                           +------+------+
                  |                                            | config, tables
        +---------v---------+   +---------------+       +------v------+
        | input unit        |-->| route compute |<------| table       |
        | 48-flit VC buffer |   +---------------+       | manager     |
        +---------+---------+                           +-------------+
                  |
        +---------v--------------------------------------------------+
        | VC and switch allocators, 8x8 crossbar, output units       |
        +----+-------------------------+-------------------+---------+
             | torus outputs (x6)      | port 6            | port 7
             v                         v                   v
        link layer, PHY          ejection unit        drain (discard
                                 AXI4-Stream out      in this release)
  AXI4-Stream in --> injection unit (packetizer, own table copy) --> port 6 input
```

## Features in this release

- Link layer per torus port: PHY word framing, per-flit CRC-32, sequence
  numbers, 128-entry retry store with go-back-N replay on request or
  acknowledgment time-out, cumulative credit counters, heartbeat, link-down
  detection and software retrain.
- Input unit: 48-flit buffer shared by five channels (2 reserved each),
  linked-list queues, lookahead table read, per-head route store, wormhole
  state, poisoned tails for worms cut by a link failure.
- Route compute: minimal and bounded non-minimal adaptive candidates with
  dateline wraparound, live-port masking, misroute limit, escape port and
  drain, restamp and discard rules by table epoch.
- Table manager: seven copies of two 4,096-entry banks, shadow-bank writes
  over APB, hardware drain flags, epoch sequencing and an atomic commit;
  escape heads waiting at a commit are routed again under the new table.
- Speculative separable VC and switch allocation in one stage with the
  specified priority classes, adaptive port choice by downstream credits,
  an 8x8 crossbar, and the send rule with shared and reserved buffer space.
- Injection packetizer with range check and epoch stamp, ejection with
  whole-packet poison discard.
- APB4 register block with the C header `sw/include/agr_regs.h`, event log,
  counters and interrupt.

The port-level specification is `doc/interface.rst`, the design is described in
`doc/architecture.rst`, the review of the plan is in `doc/design_review.rst`,
and the benches, models and mutants are described in `doc/verification.rst`.

## Building and testing

```
make lint     # Verilator -Wall and slang on the router build
make elab     # synthesis lint: no latch, loop, undriven or multiply driven net
make test     # C model self-test, then every line of dv/tests/cases/regression.list
make model    # rumur models of the link replay and the flood (outside CI)
make synth    # full-size synthesis at the ASAP7 slow corner
```

CI runs `.ci/run`, which installs its packages and runs `make lint`,
`make elab`, `make test` and `make mutants` (one-line faults from
`dv/mutants/mutants.tsv`, each applied to a copy of the tree and run against
the test that must catch it). The tools that run each step, and their
versions, are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Zero-load latency, receive to next transmit interface | 5 cycles, 3 in the router | 5 cycles | `make test` (agr_tb_single zero_load, agr_tb_pair latency) |
| Body flits behind the head | one per cycle | one per cycle | `make test` (agr_tb_single zero_load) |
| Zero-load latency after bit errors at 1 flit in 10,000 stop | 5 cycles | 5 cycles | `make test` (agr_tb_single bit_errors) |
| Clock at the ASAP7 slow corner | 400 MHz | met, worst slack +90 ps, 263,857 cells | `make synth` |

The slack is from synthesis with estimated wires and ideal clocks. Across
synthesis runs during timing closure it moved between -108 ps and +105 ps with
small RTL changes, even with changes away from the worst path (from the link
transmitter's ready through allocation into the input unit's channel state),
so the margin is thin. Layout (`make pnr`) has not been run.
The escape-entry, flood-time and throughput targets need units that are not
built yet and have not been measured.

## Known issues

Tests that fail against this release stay in the regression list marked
`known`, and do not fail `make test`:

| Test | Reason |
|---|---|
| `agr_tb_pair reset_traffic 1`, `reset_traffic 2` | After a neighbour's reset under traffic, the retry store still holds flits the reset node lost. Training waits for an empty store, which only loop-back recovery (not built) can empty, so the link never comes back. |
| `agr_tb_pair retrain 1` | The same for a software retrain of a link that carries traffic. |
| `agr_tb_pair link_cut 1 +busy +recovery` | Expects intact delivery across a cut under load, which needs loop-back recovery. |

Not built in this release, with their top-level ports held inactive:

| Unit or feature | Effect |
|---|---|
| Deadlock detector (blocked timers, escape entry, fa-sel drainage) | No packet enters the escape channel by itself. An adaptive head whose every candidate port is down waits until a link returns. |
| Reconfiguration controller (fault notices, flood and acknowledgment, windows, protocol modes, commit sequencing) | Control flits are consumed at the input. Software declares faults and commits tables itself. |
| Loop-back recovery of the retry store after a link fault | Packets caught in a cut link are lost, their fragments are discarded as poisoned and logged. |
| Drain buffer, ring spill and reinjection | Drained and discarded packets leave through output 7 and are dropped there, counted and logged. `ring_req_o` is idle. |
| Token-bucket throttle | The throttle register has no effect. |
| Coverage, formal and layout targets (`make coverage`, `make formal`, `make pnr`) | Not set up. The tests build in Verilator, but line and branch coverage has not been measured. |

Other weaknesses found by tests and review:

- After a commit, an escape head waiting to be routed again reads its table
  entry only in cycles without a new head on the same input, so back-to-back
  single-flit packets on that input can delay it without bound.
- Table entry parity is written and read back but not checked on routing reads.
- A held packet is sent without downstream credit on any port that is not
  live. A port also stops being live when software sets its dimension's size
  to one while the link is up, and flits sent then can overrun the neighbour's
  buffer.
- `rtl/input/agr_input_unit.sv` still holds about 700 lines of logic, over
  the team's limit of about 600 for one module. A deeper split that moved the
  grant handling and header rewrite out cost 12 ps of slack at the slow corner
  and waits for a fix of the grant path.
- The event log takes one entry per cycle round robin over its sources, so
  entries of different sources are not in arrival order. The time stamp in
  `EVENT_DATA3` orders them.
- The testbench matches poisoned fragments to logged cuts by source and
  destination only.
- The escape-channel turn between escape heads and new escape entries is
  tested at the top level only through escape heads, because no escape entry
  is made until the deadlock detector exists.
- The control channel's queueing of several packets, and the crossbar's
  multicast of one control flit to several ports, are untested at the top
  level, because no control flit is kept until the reconfiguration controller
  exists.
