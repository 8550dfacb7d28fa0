Verification
============

The block is verified against one transaction-level C reference model
(``dv/model``), linked into SystemVerilog testbenches over DPI-C. The model
and the tests were written from ``doc/interface.rst``, not from the RTL. The
model computes the BFS spanning tree, the up*/down* tables, port directions
and drain flags, the adaptive candidate sets and the escape decision of every
hop, and its scoreboard checks exactly-once delivery, escape hops under each
hop's epoch and that flits of two packets never interleave on a channel.

Benches
-------

==============  ===================================================================
Bench           Contents
==============  ===================================================================
agr_link_tb     One link layer against an independent link protocol model, through
                a PHY channel with latency, bit errors and cuts
agr_tb_single   One router with six emulated neighbours at the wraparound position
                of a 4x4x4 torus, host on the node port, tables from the model
agr_tb_pair     Two routers joined by their X links, hosts on both sides
agr_drain_tb    The drain unit alone, with a drain channel source that keeps the
                credit of output 7, a reinjection sink with random demand and a
                node memory model with random readiness on all five AXI channels,
                response delays and injected write and read errors
==============  ===================================================================

Every test is selected by ``+test=NAME``, starts every register of the design
from a random two-state value, runs with assertions on, and ends with a cycle
watchdog. ``dv/tests/cases/regression.list`` lists every test with its seed.
A test that fails against the design stays in the list marked ``known``, and
the README gives the reason.

The drain unit bench checks against a scoreboard written from the drain unit
chapter of ``doc/interface.rst``. Every drained packet that is not poisoned
must be reinjected exactly once, intact and head first, unless its ring slot
returned a read error. Discarded and poisoned packets are never reinjected.
Ring writes must go to consecutive slots, advancing only on OKAY, and reads
must follow the writes slot by slot and never touch a slot before its good
write. Poison drops, write errors and read errors must be logged with the
right header and info and counted. Its tests are listed below.

====================  ===========================================================
Test                  Contents
====================  ===========================================================
random                900 packets (15% discarded, 10% poisoned), random ring size
                      and high-water mark, demand switched off and on in phases
errors                as random, with 10% of write and read bursts failing
reset                 as errors, with five resets in mid-traffic, each followed by
                      a drained flit in the first cycle after reset
capacity              96 KB held without a spill with the mark at the top, the
                      staging filled to the last credit, discarded packets passing
                      without credit, drained flits waiting, then a spill below
                      the mark
spill_backpressure    spill while ``AWREADY`` and ``WREADY`` are held low for 50
                      to 400 cycles at a time and the drain channel runs at one
                      flit per cycle, which it must keep without a credit stall
rates                 drain writes at one flit per cycle beside a spill, then
                      beside reinjection, each stream measured over 2,000 cycles
                      and required to reach 0.95 flit per cycle
short_packets         612 single-flit packets, which fill the 512-entry descriptor
                      queue far below the mark and must spill
write_error           a write error, the packet and any burst in flight kept and
                      reinjected from the buffer, the next spill to the same slot
read_error            a read-back error, that packet lost and counted, the others
                      reinjected and the ring pointers equal at the end
====================  ===========================================================

``agr_tb_single drain_ring`` checks at the router level that drained escape
packets land in the buffer, spill to the ring below the mark, that the ring
registers and ``DRAIN_STATUS`` read back as expected, and that a write error
keeps the packets and raises the interrupt cause. Reinjection is not tested at
the router level, because the injection unit does not yet take reinjected
packets.

The C model has a self-test of its own (``make model-test``, part of
``make test``) built on cases worked by hand, among them the ternary 2-cube
example of "Performance Evaluation of Dynamic Network Reconfiguration using
Detour-UD Routing", section 2.2.

Network bench
-------------

``agr_tb_net`` joins up to 32 routers into a torus (4x4x2 by default) with a
host on every node, a PHY channel on every link direction and a model of the
fabric manager. ``agr_tb_net_ternary`` is the same bench built with nine
routers for the 3x3x1 ternary 2-cube of the reference paper, so that no idle
router is simulated. The bench builds its routers with a ``TableDepth`` of 512
entries instead of 4,096, so that a table write takes 256 pairs and a
reconfiguration takes about 600 cycles of register traffic. Node identifiers of
both tori stay below 512. The torus is chosen with ``+torus=XxYxZ``, and the 3x3x1 bench names its
nodes xy as the reference paper does.

Every link direction has its own PHY channel with a latency of 3 cycles, a
programmed bit-error rate, and a cut by loss of signal of one direction or
both. A node fault cuts all twelve directions of the node's six links. A
monitor on every transmit interface reports each new data flit to the C model,
which checks that flits of two packets never interleave on a channel and that
every escape hop follows up* then down* under the table version of the epoch
in its header. The monitor also keeps the last heads of every channel, so a
``CUT`` entry of the event log is tied to the packet it names, and every
poisoned tail is tied to the packet whose worm it closes. The model requires
each poisoned fragment to belong to a logged cut.

Each host offers uniform random traffic at ``+rate`` flits per node and cycle
(in thousandths) with lengths of 1 to 9 flits and the packet identifier in the
payload. Its sink always takes frames but holds ``TREADY`` low in about one
cycle in twenty. A watchdog fails the test on any packet older than the
manager's delay plus 3,000 cycles.

The manager model polls the interrupt status and event log of every node over
APB. A ``LINK_DOWN``, ``NOTICE`` or ``WINDOW_OPEN`` entry starts its delay
(``+delay``, 2,000 cycles by default). It then builds the next BFS spanning
tree and up*/down* tables in the model (root node 0, ties by node identifier),
writes and reads back the shadow bank of every node, and commits the epoch at
every node only after all of them are ready. Epochs are committed in order up
to the newest one named by a notice, and every node has committed one epoch
before the next is written. Drain flags and parity read back from the table
must equal the model's bit for bit. At the end the ``DRAINED`` counters of all
nodes must equal the ``DRAIN`` entries of the logs and the model's count.

=========================  ==================================================
Test                       Checks
=========================  ==================================================
``uniform``                no faults, exactly-once delivery, zero-load latency
                           of 5 cycles at every hop before and after traffic
``link_fault``             a link cut both ways under load in the protocol
                           given by ``+protocol``, exactly-once delivery, and
                           in ud-sel/fa-sel the accepted throughput of every
                           500-cycle window across the fault within 10% of
                           the offered 0.2 flit/node/cycle
``ternary_example``        channel 00-10 fails, then 10-20 while node 20 holds
                           its sink, so packets from 11 to 20 enter escape.
                           One of them must be drained at node 10, and no
                           packet from 22 to 00 may be drained
``second_fault``           a second link fault while the first window is
                           open, epochs committed in order up to the newest
                           notice, every node on that epoch at the end
``node_fault``             a node fails while one of its worms is half sent,
                           at least one ``CUT`` is logged, and only packets
                           for, from or through the failed node may be lost
``bit_errors``             one word in 10,000 corrupted on every link under
                           load, exactly-once delivery, zero-load latency of 5
                           cycles once the errors stop
``protocol_window``        ``link_fault`` with the injection rule of the
                           window checked at every node, from its first notice
                           to its commit (static: no head leaves, and packets
                           are drained; ud-sel/throttle: new packets within
                           the token bucket of 2 tokens and 100 cycles)
``flood``                  ten link faults at different places under
                           0.25 flit/node/cycle, every node must see a notice
                           of each within 8 cycles per hop of the diameter,
                           counted from the cycle loss of signal reaches the
                           first end
=========================  ==================================================

Model checking
--------------

``make model`` runs two rumur models outside CI. The link replay model covers
go-back-N with corrupted data and idle words in both directions, cumulative
acknowledgments, one replay request per error episode, the acknowledgment
time-out, cumulative credit counters and retry-store entries freed at tail
acknowledgment. To finish within five minutes it keeps one word in flight each
way, two channels, 2-flit packets and a 5-entry store, and leaves out link
down, training, reset, the skid and the store's read pipeline. The flood model
covers notices keyed by epoch, origin node and origin port, acknowledgments,
resends, one-way and two-way cuts and two faults with one epoch on a 4-node
ring and a 2-node pair, in five scopes. It leaves out retraining, commits and
time-out values. Each counterexample the models found is a directed test
(``agr_link_tb model_timeout_ack`` and ``model_cases``) or, for the flood, a
rule in the reconfiguration chapter of the interface specification.

Mutants
-------

Thirty one-line faults are planned across the eleven units, apportioned by
size and half of them in control logic. They are deliberate test bugs, applied
only to copies of the tree by ``dv/mutants/run.sh``. ``dv/mutants/draw.sh``
draws each unit's lines with ``shuf`` from a fixed byte stream and picks each
fault from a fixed list of operators. The table ``dv/mutants/mutants.tsv``
holds the old and new text and the test that must catch each fault, and
``make mutants`` runs them.

==========================  =====  ===========================================
Unit                        Share  State
==========================  =====  ===========================================
Link layer                  5      drawn, all caught
Input unit                  3      drawn, all caught
Route compute               2      drawn, all caught
Table manager               2      drawn, all caught
Allocators                  3      drawn, all caught
Crossbar and output units   2      drawn, all caught (one row replaced after
                                   its line was rewritten)
CSR block                   2      drawn, all caught
Injection                   2      drawn, all caught
Ejection and drain          3      drawn, all caught
Deadlock detector           2      to be drawn when the unit is built
Reconfiguration controller  4      drawn, all caught
==========================  =====  ===========================================

Not yet run
-----------

Line and branch coverage (Verilator), formal proofs (SymbiYosys) and the
layout flow have not been set up. The testbenches build in Verilator, but no
coverage figure has been measured.
