# agadir-rtr

agadir-rtr is the router and network interface of one node of a 3D-torus
fabric: six 256-bit torus ports with five virtual channels each, an
AXI4-Stream host interface, a 256-bit AXI4 manager for the drain ring and an
APB4 register block, on one 400 MHz clock in ASAP7. It routes fully
adaptively, recovers from deadlock over an up*/down* escape channel and
reconfigures around link and node faults without stopping traffic, with the
reconfiguration protocol (static, ud-sel, ud-sel/throttle or ud-sel/fa-sel)
chosen at run time.

This is release 1.2.0. It follows release 1.1, which added the link map and
table computation in hardware to release 1.0, and removes the two faults that
release 1.1 shipped with: a new notice that finds the controller's record full is now deferred
through the link map and forwarded later, so two full records can no longer
refuse each other for ever, and no epoch is active or pending after reset
until the first table is begun and committed, so a first epoch of 129 to 255
no longer opens a window that no commit closes. It also adds automatic
protocol selection, in which each node chooses its own protocol for a window
from its load and the severity of the faults it has heard of, and it keeps the
last packet's worth of every torus input's shared slots for the escape and
control channels, so the pod drains quickly on the escape channel after a storm
of link faults. Its `VERSION` register reads 0x00010200. It contains the RTL of every unit below, the C reference
model, the unit, single-router, pair, controller, network and gate-level
benches, the proofs and model-checking models, the mutant table, the layout
flow and the register header. Every figure below names the make target that
measured it. The router has not been laid out whole, and the targets that
were missed and the steps that were not run are listed under known issues.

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
- Input unit: 48-flit buffer shared by five channels (2 reserved each, and
  the last 9 of the 38 shared slots open only to the escape and control
  channels by the sender's rule), linked-list queues, lookahead table read, per-head route store, wormhole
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
  origin, each notice sent to the ports that can take it while the others stay
  queued, the far-end rule (one epoch per link fault), resend on time-out,
  8-bit epoch numbers, window state and the `WINDOW` register with a
  flood-busy bit that tells software when this node's flood is over. Record
  entries are freed once every port has acknowledged, so no limit is set on
  the notices of one epoch, and a resend that misses the record is looked up
  in the link map. A new notice that finds the record full waits in a
  four-entry deferral queue for its map writes, which mark it owed, and an
  owed path forwards it as entries free, taking the lowest owed row from a
  pipelined two-level priority encoder over a 4,096-bit vector. A table begin
  raises the pending epoch without opening a window, so a later fault never
  takes an epoch another node has committed. After reset no epoch is active
  or pending, and until its first commit a node injects nothing, holds the
  user flits it receives unrouted and opens no window.
- Protocol selector: with `PROTOCOL.AUTO` set, each node chooses its own
  protocol for a window from its load class and the severity of the faults it
  has heard of, through a nine-cell policy register whose reset value never
  chooses static. Load is the count of user flits that left the node at its
  interfaces (first transmissions on the six PHY transmit interfaces and
  beats accepted on the AXI4-Stream output) in the last interval of 2^K
  cycles, classed against two thresholds. Severity counts the distinct new
  notices recorded since the window opened against two thresholds, and rises
  for a port of this node declared down or a second pending epoch. The choice
  is made when the window opens and at every rise of severity, applies two
  cycles later to the input units, the deadlock detectors and the injection
  input, and is logged. The settings are latched when a window opens, and
  `SELECT_STATUS` gives the last load count, the load class, the severity and
  the protocol in force. With `AUTO` clear nothing changes.
- Link map: the fault state of the pod, one row per node with a 30-bit field
  per port. Its link part (down, pending, 8-bit epoch) is merged by every
  notice naming the port, and its origin part (origin bit, the notice's own
  epoch, fault kind, sequence number and forward-owed bit) is written by the
  origin's notice. The controller writes, looks up, reads whole rows and
  clears owed bits, with forwarding between back-to-back operations on one
  row, and the map is swept after reset and at every commit and read and
  written over APB.
- Table manager: seven copies of two 4,096-entry banks, shadow-bank writes
  over APB or from the table compute unit, hardware drain flags and an atomic
  commit.
- Table compute unit: chosen by the `TABLE_SOURCE` register, it copies the
  link map for an epoch (live links, CRC-32 signature, root), runs three
  breadth-first passes over the torus (levels from the root, then this node's
  up-phase and down-phase states with the model's tie rule) and writes this
  node's up directions and every entry pair, bit for bit equal to the
  reference model. A late notice of the epoch restarts it, and starts that
  cannot be taken are refused and logged.
- Speculative separable VC and switch allocation in one stage with the
  specified priority classes, adaptive port choice by downstream credits and
  an 8x8 crossbar that multicasts control flits. Escape heads in their turn
  keep a round-robin order of their own at every output, so escape entries
  granted from one input cannot starve an escape head of another.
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
make lint         # Verilator -Wall and slang on the router build
make elab         # synthesis lint: no latch, loop, undriven or multiply driven net
make test         # C model self-test, then every line of dv/tests/cases/regression.list
make mutants      # one-line faults of dv/mutants/mutants.tsv, each on a copy of the tree
make coverage     # line and branch coverage in Verilator, with the cover points
make formal       # SymbiYosys proofs of dv/formal
make model        # rumur models of the link replay and the flood (outside CI)
make synth        # full-size synthesis at the ASAP7 slow corner, then the unit port budgets (outside CI)
make gatesim      # tests of the netlist of make synth from unknown register values (outside CI)
make pnr          # layout and equivalence check of every unit (outside CI), UNIT=... for one
make regress-net  # random network test on SEEDS seeds from FIRST_SEED and the lines of
                  # dv/tests/cases/regress_net.list (outside CI)
```

CI runs `.ci/run`, which installs its packages and runs `make lint`,
`make elab`, `make test`, `make mutants`, `make coverage` and `make formal`.
The tools that run each step, and their versions, are listed in
`tools/README.rst`. `make test` gives the wall and processor time of each
line and sums them per bench in `build/test/times.txt`. `make model` also needs the distribution's `rumur`
package, and `make synth`, `make gatesim` and `make pnr` take the ASAP7
platform of OpenROAD-flow-scripts from `FLOW_HOME` (`/opt/orfs/flow` unless
set).

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Zero-load latency, receive to next transmit interface | 5 cycles, 3 in the router | 5 cycles | `make test` (agr_tb_single zero_load, agr_tb_net uniform on 4x4x2 and 3x3x1) |
| Body flits behind the head | one per cycle | one per cycle | `make test` (agr_tb_single zero_load) |
| Zero-load latency after bit errors at 1 flit in 10,000 stop | 5 cycles | 5 cycles | `make test` (agr_tb_single bit_errors, agr_tb_net bit_errors) |
| Escape entry after the later of time-out and a free escape channel with credit | 4 cycles at time-outs 32 and 64 | worst 1 at both time-outs over 72 packets each, a head that waited behind another on the same channel counted from that head's crossing. With the commit on or one cycle before the expiry cycle, 3 at the injection input and 4 at a torus input. After a commit while the head waits for a full escape channel, 1 at both inputs | `make test` (agr_tb_single escape_entry, swap_on_timeout, inject_swap_on_timeout, escape_wait_commit) |
| Flood time on the 4x4x2 torus at 0.25 flit/node/cycle, 10 faults | 40 cycles | worst 32 cycles in both table sources | `make test` (agr_tb_net flood 1, and flood 2 `+source=hardware`) |
| Notice forward, receive to transmit interface | 5 cycles | 5 cycles on every port, also beside a port without credit. 6 for a notice whose port lost its last credit after the choice, and for those behind it | `make test` (agr_tb_single notice_forward, agr_tb_ctrl forward, credit_hold) |
| Accepted throughput in every 500-cycle window across a link fault, ud-sel/fa-sel at 0.2 flit/node/cycle | within 10% of offered | worst window 97.5% (ud-sel 97.1%) | `make test` (agr_tb_net link_fault 4 and 2) |
| Accepted throughput in every 500-cycle window across a link fault, automatic setting at 0.2 flit/node/cycle | reported beside ud-sel/fa-sel | worst window 63.2%, with ud-sel at the 15 nodes of load class 0, throttle at 15 nodes of classes 1 and 2 and fa-sel at the two ends of the cut link, every choice equal to the model's (known issues) | `make test` (agr_tb_net link_fault 9 `+protocol=automatic`) |
| Random network runs on the 4x4x2 torus (faults, protocol or the automatic setting, time-out, load, backpressure, bit errors and the table source drawn per seed) | every seed passes, at least 40 seeds | seeds 1 and 5 pass in `make test`, both drawing the automatic setting. `make regress-net` ran on this tree: all 45 distinct lines passed, seeds 101 to 140 and seed 2 (18 of these 41 in the hardware source and 3 in the automatic setting), the static and throttle link-fault lines of the hardware source, use case 3 (`second_fault 3 +protocol=automatic`) and use case 4 with the root failing (`node_fault 4 +protocol=automatic +source=hardware +victim=0`), in 15.6 minutes of wall time and 104 processor minutes on eight cores, three lines at a time | `make test` (agr_tb_net random), `make regress-net` |
| Distinct notices of one epoch flooded to every node, committed and delivered exactly once | no limit | 36 notices of one epoch (38 ahead of the active epoch) after a block failure on the 4x4x2 torus, and 40 at one router. With 40 links failing at once, 80 notices of two epochs flood the 4x4x2 torus with 520 and 610 deferrals at full records, the floods end 5,532 and 5,560 cycles after the failure, and all 17,068 and 14,763 packets are delivered exactly once within the bench's age bound | `make test` (agr_tb_net many_notices, agr_tb_ctrl record_free, agr_tb_net storm 1, and storm 2 `+source=hardware`) |
| Table computation in hardware, bank ready after the later of start and sweep end | 16 N + 512 cycles (1,024 at 4x4x2, 66,048 at 16x16x16) | 161 cycles at 4x4x2 in the unit bench and 174 to 177 in the network (worst of each test's commits), at most 282 at 4x4x4 (one router), 14,866 at 16x16x16 without faults and 14,986 with 200 faults and node 0 failed | `make test` (agr_tb_compute cycles, full_size, agr_tb_single compute_tables, agr_tb_net link_fault 5) |
| Tables computed in hardware equal to the model's | bit for bit, every entry, direction, signature and node count | equal in every test: tori from 1x1x1 to 16x16x16 with sizes 1 and 2, link and node faults, node 0 failed or isolated, partitions, pending fields, restarts, and every node of the 4x4x2 and 3x3x1 networks | `make test` (agr_tb_traverse, agr_tb_compute, agr_tb_single compute_tables, agr_tb_net with `+source=hardware`) |
| Accepted throughput across a link fault in the hardware table source, 0.2 flit/node/cycle | within 10% of offered | worst window 97.5% (fa-sel) and 96.0% (ud-sel) | `make test` (agr_tb_net link_fault 5 and 6 `+source=hardware`) |
| Link map sweep | not set | reset sweep 4,096 cycles at full size, commit sweep of the 4x4x2 torus within 2N + 3 = 67 cycles | `make test` (agr_tb_single map_reset, agr_tb_ctrl map_notices) |
| Load count of the protocol selector | equal to the count at the interfaces | equal to the bench's own count of first user-flit transmissions and accepted ejection beats in every interval read, with 103 and 105 replayed flits and the ejection held for 3,846 and 3,649 cycles, and with counts exactly on each threshold | `make test` (agr_tb_single select_load_count 1 and 2, select_threshold, select_reset_interval) |
| Protocol switch after a severity rise | from two cycles after the rise | static in force 3 cycles after the raising notice is on the receive interface, no frame taken after it. Every rise into ud-sel/fa-sel, static and throttle acts as specified | `make test` (agr_tb_single select_rise 1 to 3) |
| Neighbouring nodes in different protocols in one window, automatic setting | choices equal to the model's, drain counts equal to the model's | use case 1 around a hot spot: 31 of 32 nodes checked exactly (one opened too close to an interval's end for an exact count) with 34 links between nodes in different protocols, and 32 of 32 with 33 such links in the hardware source. Every packet delivered exactly once, and every node's drain entries by reason agree with the model under its own protocol in force (5 window drains at one fa-sel node in the hardware source, none elsewhere) | `make test` (agr_tb_net select_hot_spot 1 and 2) |
| Use case 4, a node fault in the automatic setting | every invariant, choices equal to the model's | every packet that did not pass the failed node delivered exactly once and all 31 windows equal to the model's, in the software source (node 101 failing) and the hardware source (node 0 failing, the root) | `make test` (agr_tb_net node_fault 3 `+protocol=automatic`), `make regress-net` (node_fault 4 `+protocol=automatic +source=hardware +victim=0`) |
| Drain buffer held without a spill | 96 KB | 98,304 B | `make test` (agr_drain_tb capacity) |
| Drain write rate beside a spill, and beside reinjection | one flit per cycle | 1.000 and 1.000 on output 7 of the router over 450 cycles, also with gaps in the read stream (memory ready and `RVALID` in 40% of cycles, or reinjection held by the neighbours' buffers), and with no read. In the unit bench 1.000 in each case, with the spill's `WREADY` high 70% of the time and reinjection's ready 60% | `make test` (agr_tb_single drain_write_rate 1 to 5, agr_drain_tb rates, read_gaps) |
| Clock at the ASAP7 slow corner, full size | 400 MHz, no negative slack | missed: worst slack -32.5 ps, total -125.6 ps over 12 endpoints, 659,854 cells, on this release, with every laid-out unit kept whole and its ports as written (the port budgets are read at its pins). The worst paths run from a link transmitter's ready flag through the switch allocator into the controller's record and an input unit's channel state, and one lies inside the controller (its pending epoch into its send ports, -24.4 ps). The slack is by ideal clocks and fan-out wires before repair, and the synthesis tool's estimate of the layout, with wires, clock tree and port buffers, meets the clock with 69 ps to spare (known issues). The same RTL synthesized flat, by `make synth` at commit e88e1b5 before the units were kept whole, meets the clock with +44.4 ps, total 0, 638,119 cells | `make synth` |
| Layout of every unit at WC and BC | every net routed, no DRC violation, no negative setup or hold slack | 13 of 13 units on this release, at full size and on the port budgets of its `make synth`: every net routed, no DRC violation, and setup and hold met at both corners, worst setup +17.9 ps (WC, input unit), worst hold +9.9 ps (WC, table compute unit) | `make pnr` |
| Routed netlist equal to its RTL | every unit | 13 of 13 units proved equal on this release, macros compared at their pins | `make pnr` |
| Full-size netlist from unknown register values | one top-level test passes, every control output known after reset | 7 of 7 pass on the netlist of this release (reset check, agr_tb_pair lengths, latency, random, reset_traffic, drain_reinject, and compute_traffic, which builds and commits the tables in the hardware source at both routers and carries traffic both ways) | `make gatesim` |
| Line and branch coverage, every unit | 90% | 99.3% of lines and 98.0% of branches, every unit at 95.2% or more | `make coverage` |
| Cover points of the test plan | every point hit | 95 of 95, among them both first-commit points at epoch 129 or above, every policy cell, every severity cause, a rise and a switch into static in mid-window, a window before the first interval and an output whose adaptive channels have used their part of the shared slots | `make coverage` |
| Formal proofs | every proof passes | 19 of 19 jobs pass on this tree, the longest in 348 s on a machine shared with other runs, among them `agr_output_unit_credit` with the escape share, `agr_proto_select` (within a window severity never falls, the protocol changes only on a rise and the load class is held, by induction with intervals of at most 16 cycles), `agr_defer` and the record jobs after the controller's timing change. The drain jobs are bounded at 16 and 20 cycles, the link map job at 12 and the traversal engine and its queue at 20 and 14, every other job is unbounded | `make formal` |
| Model checking of the link replay and of the flood and acknowledgment protocol | no error, each model under five minutes | one `make model` on release 1.2.0 on six cores (the models did not change since), 20 minutes in all: the replay model 1,775,930 states in 42 s, and the flood model's scopes `one_fault` (791,971 states, 118 s), `two_nodes` (1,189,306, 120 s), `record_full` (2,316,237, 143 s), `record_full_cycle` (351,257, 21 s), `lost_acknowledgment` (50,308, 4 s) and `start_without_window` (17,049, 1 s) pass, and its ten known-bad rules fail as they must | `make model` (`dv/murphi/run_flood.sh`) |
| Mutants | every fault caught, at most two waived | 49 rows: 45 caught, 2 proved equal to the design (row 42 by an equivalence check of the queue, row 44 by a miter of the deferral unit), 2 waived as before (rows 32 and 33). Rows 22 and 29 left the table because their lines are gone, the ejection unit's per-cycle clear of its log entry (the entry now comes from the shared event queue) and the drain buffer's single written-tail flag (the skid now writes up to two tails) | `make mutants` |

The synthesis slack is by ideal clocks and fan-out wires before repair, and it
moved by up to 160 ps between earlier trees that differed little, one of them
in a single constant. The synthesis tool's estimate of the layout (wires, clock
tree and port buffers) met the clock on each of those trees and on this
release, with 55 to 75 ps to spare.

### Layout, unit by unit

The router is about 660,000 cells, so it is laid out unit by unit from one
configuration (`syn/config.mk`), the constraints that `make synth` reads
(`syn/agr_router.sdc`) and the port budgets that `make synth` then takes from
the synthesized router, which give each side of a path between units its
share of the period. Every unit is laid out at full size, the link layer and
the input unit for port 0. Slacks are in picoseconds and area in square
micrometres. Every row was measured by `make pnr UNIT=<unit>` on the RTL of
this release, two layouts at a time. The drain unit, the ejection unit, the
link map, the protocol selector and the reset synchronizer were laid out with
a first form of the budget step whose budget files for these five units are
identical to those of the final one, and the other eight with the final one.
The method and the port budgets are in `doc/verification.rst`.

| Unit | Synthesis cells | Layout cells | Area | Macros | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|
| agr_link | 25,802 | 30,014 | 7,319 | 2 | 152.8 | 43.6 | 238.3 | 17.5 | 0 | 0 | pass |
| agr_input_unit | 20,009 | 23,425 | 4,374 | 5 | 17.9 | 50.7 | 74.8 | 16.2 | 0 | 0 | pass |
| agr_switch | 28,506 | 36,426 | 4,359 | 0 | 57.1 | 37.0 | 389.7 | 19.6 | 0 | 0 | pass |
| agr_inject | 22,278 | 25,950 | 4,587 | 4 | 45.2 | 41.0 | 100.4 | 17.7 | 0 | 0 | pass |
| agr_eject | 4,312 | 5,716 | 2,010 | 5 | 824.0 | 49.4 | 925.2 | 18.2 | 0 | 0 | pass |
| agr_reconfig | 81,716 | 94,369 | 12,484 | 0 | 50.0 | 41.7 | 191.3 | 19.6 | 0 | 0 | pass |
| agr_drain | 46,028 | 77,798 | 44,072 | 17 | 106.0 | 84.8 | 270.9 | 43.8 | 0 | 0 | pass |
| agr_link_map | 3,431 | 4,987 | 34,502 | 10 | 246.8 | 37.9 | 306.7 | 17.7 | 0 | 0 | pass |
| agr_table_mgr | 1,476 | 3,673 | 47,778 | 14 | 53.0 | 66.4 | 180.7 | 41.2 | 0 | 0 | pass |
| agr_csr | 23,092 | 31,509 | 4,947 | 2 | 148.8 | 52.7 | 241.3 | 18.9 | 0 | 0 | pass |
| agr_reset_sync | 5 | 11 | 1 | 0 | 1807.7 | 74.3 | 1885.8 | 23.7 | 0 | 0 | pass |
| agr_table_compute | 153,751 | 169,106 | 53,810 | 10 | 104.0 | 9.9 | 337.2 | 11.4 | 0 | 0 | pass |
| agr_proto_select | 1,035 | 1,325 | 177 | 0 | 33.7 | 26.7 | 87.0 | 19.4 | 0 | 0 | pass |

## Known issues

Tests that fail against this release stay in the regression list marked
`known`, and do not fail `make test`. Proofs that fail on a known fault of the
design are listed in `dv/formal/known.txt`, and do not fail `make formal`.

No line of the regression lists is marked `known`, and no proof is listed in
`dv/formal/known.txt`. These items of this release fall short of their target
or were not run on it:

- CI takes 47 minutes on eight cores against the half hour it is meant to take (46.7 minutes and 270 processor minutes for `.ci/run` of this tree in a clean clone with an empty `HOME`, with other runs on the machine for its first half), and would not pass on two cores within CI's two hours (see the CI item below). This target is missed after more than two attempts.
- `make synth` misses 400 MHz by 32.5 ps (total -125.6 ps) by ideal clocks and fan-out wires, on paths from a link transmitter's ready flag through the switch allocator into the controller's record and an input unit's channel state, and on one path inside the controller. The synthesis tool's estimate of the layout meets the clock with 69 ps, and the same RTL synthesized flat meets it with 44.4 ps (Measured results). The port budgets split these paths between the units, and every unit layout meets its budgets (Layout, unit by unit). No RTL change was tried on these paths, which lie in the switch allocator and the controller and did not change in this tree.
- The accepted throughput across a link fault at 0.2 flit/node/cycle in the automatic setting is well below that of the manual ud-sel and fa-sel windows (worst 500-cycle window 63.2% of offered, against 97.5% for fa-sel), because the reset policy chooses throttle at the nodes of load classes 1 and 2, whose token bucket then holds back injection. No target is set for the automatic setting (`agr_tb_net link_fault 9 +protocol=automatic`).
- The per-node drain check of the network bench fixes one count exactly, no window drain at a node that ran only ud-sel or throttle. For static parts it requires every adaptive head seen at a torus input to be drained, except heads in the last 64 cycles of a part and escape heads, and for the other drains it checks the rule rather than a number. No run of the automatic setting chose static, so that rule has run only in manual static windows.

Other weaknesses found by tests, review and the benches:

- The table compute unit is about 150,000 cells, nearly all of them the traversal engine's visit bits (three flops per node) and their neighbour reads, well over the 40,000-cell guide for a layout unit, and it was laid out whole. Its ten 2048x39 macros include four label RAMs that use 3 bits of 39.
- The compute unit reads only the row of the node it expands, so a map whose two ends of a link disagree gives tables that the model does not define. The controller always writes both ends, and the manager must write both ends over `MAP_DATA`. A `MAP_DATA` write while `COMPUTE_STATUS.READY` is set is accepted and does not restart the unit.
- In the hardware source the unit writes only the pairs that hold a node of the programmed torus, and the others keep what the bank held before, which is undefined after reset. No destination outside the torus is routed.
- A new notice writes two map fields, so it restarts a computation twice and logs two restart events. A restart in the cycle of a refused start is counted but only the refusal is logged.
- A `TABLE_DATA` read of a ready bank waits for a cycle in which one of the seven table copies has no route read, which heavy traffic can delay without a bound.
- The traversal engine's proofs are bounded: 20 cycles on a 3x2x1 torus, which covers the first pass and the start of the second, and 14 cycles for its queue. Unbounded proofs of the queue did not finish in 15 minutes.
- A node that has not yet committed its first table holds the user flits that its neighbours send it in its input buffers, unrouted, so their channels towards it stall until its commit, and a link of it whose input holds such flits cannot finish training before then. A declaration it makes in that time waits for the far end's notice or the commit, so a node cut off from every neighbour announces nothing until it commits.
- The neighbour across a torus port, written as a function in both the controller's map side and the traversal engine, became one package function with the same logic. Mutant row 25, whose line was in the controller's generate block for this node's neighbours, left the table when that block took the function.

- A new notice that finds the record full is deferred through the link map and forwarded later by the owed path, so two full records no longer refuse each other for ever. While a node defers, every first copy that misses its record is looked up in the map, which adds the lookup's 6 cycles to that hop and can refuse copies for a busy lookup slot. When two notices of one origin port with different epochs are both deferred before the owed path reads the row, only the later one is forwarded from that node.
- Each torus port has one lookup slot, so when a resend time-out queues many notices again on one port, one is looked up and the others are refused until the next time-out. In `agr_tb_net many_notices` (36 notices of one epoch after a block failure) the flood ended about 3,600 cycles after the failure, with 876 resends refused for a busy slot and 114 for a full record. No target bounds this time.
- The map takes no operation during a sweep, so no record entry is freed and `FLOOD_BUSY` stays set through a commit sweep, which takes 8,192 cycles at full size. The deferral queue drains only by map writes, so more than 36 new notices in that time (32 record entries and 4 deferral places) are refused and resent.
- The event log loses entries in a notice storm (9 in `agr_tb_net many_notices` seed 1 on this tree, 13 before the two-slot holding registers, and 76 on seed 2 on release 1.2.0, which was not run again). On seed 2 one `DRAIN` entry was lost on release 1.2.0, so the test's check that the drain counts equal the model's falls back to counters no lower than the log, and only seed 1 is in `make test`.
- A table begin raises the pending epoch two cycles after its access phase and the controller registers it, so a fault declared within four cycles of a `BEGIN` still takes the epoch before the raise.
- The link map's proof is bounded at 12 cycles with 2 rows. A reset in the middle of a commit sweep, a commit during a commit sweep, and a register write meeting a notice write to the same field in the same cycle are not tested.

- A software `FAULT_DECLARE` puts the origin's notice on the transmit interface 6 cycles after the register write, against the 4 cycles the design has after a link goes down, because the write passes the register block and the record first. The flood figure above counts from loss of signal.
- A control flit whose port lost its last credit after the choice reaches its other ports one cycle late, and the flits behind it too.
- A port's queue of owed acknowledgments holds 4. When it is full an acknowledgment is dropped, and the sender resends the notice after `RESEND_TIMEOUT`.
- A new record entry is written one cycle after its grant. A notice that arrives in the cycle after entries of a full record are freed is deferred. In the cycle of a far-end declaration a control flit can still be granted towards that port, and it is not sent because the link is already down.
- The manager must commit an epoch only after a round of `WINDOW` reads finds the flood-busy bit clear at every node. The router accepts a commit while it is set.
- After a ring write error the kept packet holds back the buffer space of younger packets until it has been reinjected. A read-back always fetches nine beats.
- An input can hold seven log entries (four queued departures, one on its port and two in its holding register) and the ejection unit as many poison drops, so a unit that reports faster than one entry per round of the log (19 cycles) loses entries although the log is not full, for example an input that discards a two-flit packet every second cycle while two other sources report. No test reaches such a loss with the log not full. The drain unit keeps one waiting event per kind, and a second of a kind replaces the first and is counted as lost.
- An input logs its cuts only when none of its departure entries waits, so a run of departures delays them, and `TIME` is the cycle an entry reached its holding register, not the cycle it fell due. An event that waits in the controller's or the protocol selector's queue behind a full log sets its interrupt bit only when it is handed over.
- The event log takes one entry per cycle round robin over its sources, so entries of different sources are not in arrival order. The time stamp in `EVENT_DATA3` orders them.
- The `agr_tb_net escape_commit` age bound is the sink hold plus 5 cycles per flit sent to the held sink, because the specification bounds no network rate under a held sink.
- The age bounds of `agr_tb_net flood` and `commit_sweep` grow by the time from the first fault of a chain to the last, because drained packets wait for the chain's last commit. `commit_sweep` failed its fixed bound once the bench's seed changed, and passes with the grown one.
- `agr_tb_net drain_twice` drains one packet twice, but its second path has no down hop, so an up hop after a down hop across a second drain is checked only by the model's self-test.
- The network bench reads each router's drain and reinjection channels, and the single-router bench several internal signals, by hierarchical reference. The gate-level build leaves those probes out, so `agr_tb_pair cut_epoch` is not run at gate level, and the fragments that leave on outputs 6 and 7 are not counted there.
- The gate-level runs carry no timing. Their one drain test, `agr_tb_pair drain_reinject`, drains one or two packets per node in the static protocol, and AXI errors, a full drain buffer or ring and drains in the ud-sel/fa-sel protocols are not run at gate level. The register block has no reinjection counter, so that test counts reinjections from the ejected frames and the injection port's flit counter.
- The record checker and the record proofs take the epoch compare from the package, as the controller does, so they do not check that compare on their own. The controller bench's reference and the C model state it independently, and mutant row 26 in that function is caught by `agr_tb_single record_full`.
- The static-window check of `agr_tb_net_ternary protocol_window` assumes that a granted head is on the transmit interface 3 cycles later, which a replay on that link would delay. That test runs without bit errors.
- Benches that draw their own seed from `$urandom` run a different scenario for one seed in the simulator and in Verilator. The two also order the processes of one clock edge differently, which moves some steps of a bench by a cycle or two. This hid two timing faults of the single-router bench from the simulator, PHY monitors resynchronized before a router reset instead of after it and a link status read before the neighbour's ready word had reached the router.
- The drain proofs are bounded at 16 and 20 cycles, and the flood model's two 4-node scopes with two faults run without commits to stay under five minutes. Mutant rows 32 and 33 are equivalent to the design and waived, and an equivalence proof of them with eqy did not finish.
- A unit layout times its ports from the clock at one of its own registers, as if every neighbouring register had that latency, so skew between the trees of two units is covered only by the clock uncertainty (50 ps for setup, 20 ps for hold). The port budgets come from the synthesized router timed without wires, with 50 ps for each unit border, and a unit of several instances takes the worst of them. The drain unit, the table manager and the ejection unit use their own hold margins (`syn/config.mk`). The router has not been laid out whole, so the wires between units and the whole clock tree are untimed, and no DRC or LVS deck beyond the router's own check exists for the platform.
- The equivalence check lets a netlist take any value where the RTL gives an unknown one (a read past the end of the 48-entry input buffer lists, RAM read data in a cycle without a read), and compares registers loosely rather than one to one.
- The network benches build their routers with a 512-entry table (`TableDepth`) to keep run time down. The full-size build is linted, tested in the other benches and synthesized. They are left out of `make coverage`, which they would make far longer, and they do not build in Verilator. Verilator now converts their bench code, but the C++ of the 9-router build (`agr_tb_net_ternary`, 3.4 GB to convert) does not compile: an output argument bound to an element of a dynamic array (`commit_in_order`) and an associative array counted inside a forked process (`check_maps`) come out as writes to read-only locations, and the other files were not compiled after those errors. The 32-router conversion was stopped twice by the machine running out of memory, at 5.8 GB and 6.8 GB beside other work.
- CI time. `.ci/run` on release 1.2.0 (commit 8eaaab6) in a clean clone with an empty `HOME` on eight cores, with nothing else running, passed in 47 minutes: `make test` 23 minutes (321 passed, 0 failed, 0 known), `make mutants` 1, `make coverage` 19 and `make formal` 2.5. The machine spent about 305 processor minutes on it, 180 of them in `make test` and 146 of those in the 36 lines of the 32-router network bench, so two cores would need about two and a half hours at that rate. A run restricted to two cores of the same machine was stopped after 46 minutes in `make test`, with 286 of its 321 lines done (29 of the 36 lines of the 32-router bench) in 79 processor minutes. A 32-router line took about 105 s of processor time there against about 245 s on eight cores, where each line's second simulator thread competes with the other lines, so `make test` would take a little over an hour on two cores, and the whole run, by that estimate, somewhat over two hours. Most of a 32-router line's time is the router's assertions, and the tests run with assertions on. `agr_tb_net link_fault 2` took 121 s of processor time with them and 23 s in a run told to drop them, made only to find their cost. In `agr_tb_net uniform 1` (112 s, 18 s without any assertion) scratch copies that kept the assertions of only one unit, or dropped those of one group of units, took 79 to 138 s, so no small set of assertions holds the cost. Building each bench once for all its lines is not possible, because the simulator keeps no build of a design that has DPI-C code or a two-state part, and every bench has both. Network lines run two at a time beside the other lines and three once those are done, because one needs 4 to 7 GB. Earlier measurements are in `doc/verification.rst` (Continuous integration).
