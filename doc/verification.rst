Verification
============

The block is verified against one transaction-level C reference model
(``dv/model``), linked into SystemVerilog testbenches over DPI-C. The model
and the tests were written from ``doc/interface.rst``, not from the RTL. The
model computes the BFS spanning tree, the up*/down* tables, port directions
and drain flags, the adaptive candidate sets and the escape decision of every
hop, and its scoreboard checks exactly-once delivery, escape hops under each
hop's epoch and that flits of two packets never interleave on a channel. A
link whose sender leaves the up state ends every packet open on it, as the
specification's poisoned tails do, so the interleaving check starts afresh
there.

Benches
-------

==============  ===================================================================
Bench           Contents
==============  ===================================================================
agr_link_tb     One link layer against an independent link protocol model, through
                a PHY channel with latency, bit errors and cuts, and a recovery
                model that predicts the looped-back flits and log entries from
                the flits given to the link and those sent on its PHY
agr_tb_single   One router with six emulated neighbours at the wraparound position
                of a 4x4x4 torus, host on the node port, tables from the model
agr_tb_pair     Two routers joined by their X links, hosts on both sides
agr_drain_tb    The drain unit alone, with a drain channel source that keeps the
                credit of output 7, a reinjection sink with random demand and a
                node memory model with random readiness on all five AXI channels,
                response delays and injected write and read errors
agr_tb_ctrl     One router with six emulated neighbours that speak the link protocol
                and answer notices, checked against a reference of the controller
==============  ===================================================================

Every test is selected by ``+test=NAME``, starts every register of the design
from a random two-state value drawn from the seed of its line, runs with
assertions on, and ends with a cycle watchdog. Every assertion that holds
only in a reachable state is disabled while the synchronized reset is
asserted, because the state before the first reset is arbitrary.
``dv/tests/cases/regression.list`` lists every test with its seed. A test that
fails against the design stays in the list marked ``known``, and the README
gives the reason.

``make test`` runs ``JOBS`` lines at a time (every core unless set). The
network lines are the longest and start first, the 32-router lines ahead of
the 9-router ones. As many of them run at once as the memory holds at
``NET_GB`` (7 GB) each, with 1 GB kept for every other line that runs beside
them. On eight cores and 23 GiB that is two network lines beside six others,
and three once the others are done. Every line simulates on one thread. A
network line may take 2,400 s
(``NET_TIMEOUT``) and any other line 900 s (``TEST_TIMEOUT``) before it counts
as failed, and a failing simulation stops at its twentieth error. Each result
gives the wall and processor seconds of its line, and ``build/test/times.txt``
sums them per bench.

Every router bench (``agr_tb_single``, ``agr_tb_pair``, ``agr_tb_ctrl``,
``agr_tb_net`` and ``agr_tb_net_ternary``) builds each router through one node
harness. The module ``agr_tb_node`` holds the router, its bus interfaces and
the router's side of every torus link. The class ``agr_tb_node_env`` holds the
node's reset and host (with its table programmer), a PHY monitor on every port
the bench attaches, which passes each new flit to the bench's flit listeners,
and the PHY channel or tie of each port. A port faces an emulated neighbour,
with a channel in each direction, or a port of another node, with a channel
for its own transmit words, or it is tied off with loss of signal. The pair
bench joins its routers with channels of its own. The network benches attach
no PHY monitor and keep their own link monitor, which also follows the flood
and the escape hops.

In the single-router and pair benches a cut tracker follows the open packet on
every output channel of each router, the torus outputs through the PHY
monitors and outputs 6 and 7 through probes in the harness, and gives every
poisoned tail to the model by packet identifier. At the end of a test the
``CUT`` entries of every event log are tied to the newest head with the logged
routing word that crossed the cut channel before the entry's time, the received
head for an input's entry and the sent head for a discarded stored packet. The
model requires every poisoned fragment to belong to a cut packet, and the
tracker requires every worm closed at an input to leave its router as exactly
one poisoned fragment.

The drain unit bench checks against a scoreboard written from the drain unit
chapter of ``doc/interface.rst``. Every drained packet that is not poisoned
must be reinjected exactly once, intact and head first, unless its ring slot
returned a read error. Discarded and poisoned packets are never reinjected.
Ring writes must go to consecutive slots, advancing only on OKAY, and reads
must follow the writes slot by slot and never touch a slot before its good
write. Poison drops, write errors and read errors must be logged with the
right header and info and counted. Every test starts with no ring slots and
requires the unit's ``DRAIN_STATUS`` value to be 0 after reset. Its tests are
listed below.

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
read_gaps             drain writes at one flit per cycle beside a spill whose
                      ``WREADY`` is high 70% of the time, then beside reinjection
                      whose ready is high 60% of the time, so the read stream
                      stops and starts. The write rate over 2,500 cycles must
                      reach 0.995 flit per cycle, and all 760 packets must come
                      back once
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
keeps the packets and raises the interrupt cause. Packets drained in a window
are reinjected after the commit. ``agr_tb_single window_timeout`` (fa-sel) and
``window_static`` expect each of them to leave the injection input once more,
under the committed epoch, with misroute, escape and phase cleared and the
reinjected bit set, and to be delivered exactly once.

``agr_tb_single drain_event_lost`` forces the drain unit's event strobes,
because no traffic lines events up to the cycle. A spill event is replaced
while it waits behind a no-credit event, and then 70 poison drops arrive back
to back at a log that fills. Every event must be either logged or counted in
``EVENT_LOST``.

``agr_tb_single drain_write_rate`` sends 40 escape packets of 9 flits back to
back into each of inputs 0 to 3, with a header epoch two ahead of the active
one, so every packet is drained on arrival and output 7 is the bottleneck.
``FLIT_OUT`` of port 7 is read 150 and 600 cycles after the packets are given
to the neighbours, and the count between the two access phases must equal the
cycles between them (one flit per cycle, printed as ``MEASURED
drain_write_rate``). The drain buffer writes them beside the reads of a spill
to a 64-slot ring (``+beside=spill``, a window opened by ``FAULT_DECLARE`` of
port 5 and the high-water mark at 0), beside reinjection
(``+beside=reinject``, no window and the mark at 2,048), or with no read at
all (``+beside=none``). The node memory takes every beat at once and answers
two cycles after the last one. With ``+gaps`` the read stream is broken up by
a memory that raises each ready and ``RVALID`` in 40% of cycles (spill) or by
neighbour buffers held for 10 to 40 cycles at a time (reinjection). After the
commit that closes the window, every packet must leave the router once as a
reinjected packet, from the buffer or read back from the ring, with
``DRAINED`` at 160, ``RING_LOST`` at 0, the ring pointers equal, as many ring
reads as writes, and ``DRAIN_STATUS`` empty.

``agr_tb_single cut_log`` gives the neighbour on port ``+port`` three packets
of 9 flits on channels 2, 3 and 4, one for this node and two for neighbours
with a single minimal port, at about one flit in four cycles. Only the first 2
to 7 flits of each are sent, and the link is then cut in both directions with
loss of signal. The log must hold exactly three ``CUT`` entries of source 6 +
p, one per channel, with the header epoch and the routing word as received,
and besides them one ``LINK_DOWN`` with cause loss of signal, one
``POISON_DROP`` of the ejected packet, the port's declaration ``NOTICE`` and
``WINDOW_OPEN``. ``EVENT_LOST`` must not change, ``POISON_DROP`` must count
one packet, and both other packets must reach their neighbours as poisoned
fragments.

``agr_tb_single cut_word`` fills the log to 64 entries with refused commits
and sends two single-flit packets for a node outside the torus into input
``+port``, whose ``UNREACHABLE`` entries then occupy both slots of the input's
holding register. A packet for the neighbour on that port crosses the router
from another input at one flit in twelve cycles, and while it is open on the
port the neighbour starts two worms of 9 flits on the packet's channel and one
other adaptive channel, of which it sends 2 to 4 flits. The link is cut in
both directions with loss of signal and ``RECOVERY_TIMEOUT`` at 0, and the far
end's notice then arrives through another port, so the stored packet is
looped back into the input on a cut channel while both cuts still wait there.
``FLIT_IN`` of the port must grow by the packet's length. The log is then
read, and it must hold the 64 refusals, both discards ahead of the input's two
``CUT`` entries, one ``CUT`` per channel with the routing word and epoch of its
own worm's head, one ``LINK_DOWN`` and one ``CUT`` of the link for the
looped-back packet (``INFO`` bit 3 set, the word as sent). The input's entry
for the loop-back channel must be stamped later than the link's, which shows
that the looped-back head left the store before that cut was logged.
``EVENT_LOST`` must not change, and the looped-back packet must leave the
router once.

``agr_tb_single irq_waiting`` enables only the ``UNREACHABLE`` interrupt,
fills the log to 64 entries with refused commits and does not pop. Two drained
packets into input ``+port`` fill its holding register, and ``irq_o`` must
stay low. A packet for a node outside the torus is then discarded, and its
entry waits in the input. ``irq_o`` must rise within three cycles of the head
leaving towards output 7 (a probe on the drain channel), with
``IRQ_STATUS`` bit 8 set and ``EVENT_COUNT`` still 64. Five more discards
follow, four of which fill the input's queue, so the last must be counted in
``EVENT_LOST`` and set ``IRQ_STATUS.LOST``. Once the log is read, the input
must have logged the two drains and the first five discards in the order they
fell due, each with its port, channel, epoch and routing word, and the waiting
discard must be stamped no earlier than the first read.

``agr_tb_single link_event_pair`` cuts every link but the one of port
``+spare`` with loss of signal in one cycle. Beforehand, every other
neighbour sends one worm of 9 flits on each adaptive channel to the neighbour
opposite, at about one flit in three cycles, the host sends a packet to every
neighbour on a cut port, and the far end's notice of one cut link is sent
through the spare ``+lead`` cycles before the cut (0 by default).
``RECOVERY_TIMEOUT`` is ``+timeout`` (1 by default). With ``+whole`` only the
host's packets are sent. The log is read throughout, so it always has room.
Every cut link must log one ``LINK_DOWN`` and a ``CUT`` of every packet left
open on its transmitter, a discard for a link without the notice, with its
``CUT`` entries at least 18 cycles apart. Every worm whose tail was still at
its neighbour must be logged once as ``CUT`` by its input. ``EVENT_LOST`` must
stay 0, and every link's first ``CUT`` must follow its ``LINK_DOWN`` by at
least 18 cycles. Worms whose output link was cut too end in that link's
retry store, so the cut tracker accepts a discard by the link in place of a
poisoned fragment.

``agr_tb_pair tables`` and ``reset_traffic`` read the configuration and drain
ring registers against their reset values after reset. ``RING_WRITE_PTR``,
``RING_READ_PTR`` and ``DRAIN_STATUS`` must read zero with ``RING_SIZE`` at 0.

``agr_tb_single drain_full_inject`` fills the drain buffer (3,072 flits) with
a two-slot ring full behind it, then puts an unreachable packet and a packet
that times out with its only port full at the injection input. The unreachable
packets must pass output 7 without drain credit, the timed-out packet must
never be drained and must leave once its port frees or after the commit, and
every drained packet must be reinjected and leave once.
``inject_swap_on_timeout`` lands a commit on the expiry cycle of a blocked
timer, and one cycle before it, at the injection input (time-outs 32 and 64)
and at a torus input (``+torus_head``), and requires the new table's escape
port within the escape-entry bound. ``escape_wait_commit`` commits a new table
while a timed-out head waits for a full channel 1 of its escape port, at the
injection input and, with ``+torus_head``, at a torus input. The channel the
head needs frees 40 cycles after the commit. When the new table keeps the
port, the head must leave on it with the new epoch. When the port moves, it
must leave on the new port while the old one stays full. In both cases it must
cross within 4 cycles of that channel becoming available and leave the router
once. When the new table makes the destination unreachable, the head must be
discarded and logged once as ``UNREACHABLE``.

``escape_swap_grant`` sends 40 single-flit escape packets back to back into one
input while the next table is committed, so that one head is routed in the
commit cycle and first offered in the swap cycle. The head received two cycles
before the swap must show that case, and the head before it must leave at zero
load. Every head first offered in the swap cycle or later must leave by the new
table, on its escape port with the new epoch (seed 1, where a lost link moves
the port) or drained by its flag and then reinjected (seed 2, ``+drain``, where
the loss of node 0 sets the flag). Every earlier head must leave on the old
port with the old epoch. Both lines fail on the input unit as it was before
the fix, with the escape head granted on its old route in the swap cycle.

``buffer_full`` fills one torus input to the send rule's limit (46 data flits)
and ``control_priority`` forwards a notice while every output streams body
flits. ``agr_tb_pair retrain`` retrains
the far end of each link on its ``LINK_DOWN`` entry, as the manager must.
``eject_backpressure`` requires that exactly ``EjectDepth`` flits enter the
ejection buffer while ``TREADY`` is held low.

``escape_share`` holds the far end of x+ and first sends five 9-flit escape
packets, of which exactly 40 flits must leave. With the buffer emptied, the
adaptive fill of ``fill_port`` takes 29 shared slots, and a single-flit head
on channel 3 must then wait while two more escape packets send exactly 11 flits
(38 shared slots in use). A slot freed on channel 1 must go to the next escape
flit within the 15-cycle credit loop while the head keeps waiting, and a slot
freed on channel 3 must go to the head within the same loop, with no escape
flit beside it. ``send_rule``, ``buffer_full`` and ``agr_tb_ctrl credit_hold``
fill the adaptive part of a far buffer first and the rest with escape packets
where they need the whole shared part in use.

``escape_entry`` counts each entry from the later of the head's time-out and
the start of the run of cycles in which channel 1 of its escape port is
available, or from the crossing of an earlier head onto that channel within
the run. A single-flit packet takes and frees the channel within one cycle, so
the run does not show it. Before this rule a head that waited behind such a
packet was counted from the run's start, which gave 3 cycles in the simulator
and 5 in the Verilator build of seed 1.

``port_ranking`` holds the far ends of the two minimal ports of a destination
two hops away (z+ and z- on the 4x4x4 torus) and fills them with 12 escape
flits on one and 8 escape flits and a 2-flit adaptive packet on the other. It
computes each port's free adaptive credits from the far buffers by the
specification's formula (25 and 27) and requires a single-flit adaptive head
to that destination to leave on the port with more. A count of shared slots
that also took in each channel's reserved two would favour the other port.

``commit_busy_escape`` lets an adaptive head time out while channel 1 of its
escape port has no credit, then commits the next table. The head must still be
waiting in the swap cycle and must leave on channel 1 of the escape port that
the model gives under the new table. ``escape_fault_window`` cuts the link of an
escape route and, with the window of that fault open, sends an escape packet
along it. The packet must be drained and counted once and never sent.

``agr_tb_pair loop_cut`` has both nodes send 9-flit packets, holds the sink of
node 0 and then cuts only the wire of link B from node 0 to node 1. Worms from
node 1 are then cut in node 0's X- input with their flits held there, while
node 0 loops back the packets it had sent on the wire. The test builds this
case from its port monitors and takes no timing from the random stream. It
waits until node 1's X+ transmitter has sent nothing for 40 cycles with a
packet open on some channel v, so that the worm it feeds into node 0's X-
input cannot move while the sink is held. It then waits until node 0's X-
transmitter has a packet open on the same channel whose head left at least 8
cycles before, so that every earlier packet has reached node 1 and this one is
the first to be looped back, and cuts the wire in that cycle. When node 1
falls silent with no packet open on X+, or node 0 opens none on v within 400
cycles, the sink is released for a few cycles and held again, at most 20
times, and a case that is never built fails the test. While it waits, each
host keeps at least four packets queued. The test requires that a looped-back
head meets a channel whose poisoned tail is still owed, and that every packet
is delivered exactly once after the sink resumes. Seeds 2 and 4 build the case
at the first attempt and pass in the simulator and in the Verilator build of
``dv/coverage/run.sh``, which draws other random values for the same seed.
Both lines fail on a copy of the design without the link's hold of a
looped-back head, with a 13-beat frame ejected at node 0 and a packet
delivered more than once.

The C model has a self-test of its own (``make model-test``, part of
``make test``) built on cases worked by hand, among them the ternary 2-cube
example of "Performance Evaluation of Dynamic Network Reconfiguration using
Detour-UD Routing", section 2.2.
The same target builds and runs ``dv/model/agr_regs_test.c``, which includes
the register header ``sw/include/agr_regs.h`` and compares every offset, field,
reset value and code in it with values typed from the interface
specification, so a header that drifts from the register map fails
``make test``.

``agr_tb_single map_reset`` resets the router twice in the middle of the
4,096-row reset sweep of the link map. In the first cycle after each reset a
``MAP_DATA`` read and then a write get ``PSLVERR`` and ``MAP_STATUS`` reads 1.
The sweep ends 4,099 to 4,101 cycles after the reset is released (checked
against ``TableDepth`` + 16 only), the fields written before the reset read
zero, and a notice received during the sweep is forwarded in 5 cycles and
reaches the map afterwards. The protocol-window tests (``throttle``,
``static_stop``, ``reinject``) open their window with the far end's notice of
the next epoch, because the table of that epoch is begun before the fault and
a software declaration would now take the epoch after it.

``agr_tb_single first_epoch`` resets the router while packets of the
neighbours and the host are inside it and reads ``TABLE_STATUS`` in the first
cycle after reset (one wait state, no active table). Before any table exists
it offers 24 packets from the neighbours and 6 from the host, and a notice of
a distant link, which must be forwarded on the five other ports with no window
opened and no pending epoch set. The first table takes ``+first_epoch`` (127,
128, 129 and 255 in the regression) over APB, or from the compute unit with
``+source=hardware``. ``WINDOW`` must show the pending epoch after the first
begin or start with no window open, and before the commit no user flit may
leave on a torus port, no beat may be ejected and no first beat may be taken
at injection. After the commit no window opens, every held packet is
delivered once, and the traffic of ``all_ports`` follows.

The router goes on sending the packets it holds until the reset is asserted,
so the bench forgets its record of the traffic before the reset but
resynchronizes the PHY monitors only after it. ``+forget_lead`` puts that many
cycles between the two (0 unless set, 1 in lines 9 and 10), so that the
monitors see the router send bodies of forgotten packets in every simulator.
With no lead this depends on the order in which the simulator runs the test
process and the monitors at that clock edge.

After a reset the emulated neighbours wait 40 cycles before they train again,
so they reach the up state before the router, which goes up only once their
ready word has crossed the channel. Every wait for the links therefore reads
``LINK_STATUS`` of a port until it is up, for at most 12 cycles (four channel
latencies) after the last neighbour came up.

``record_full`` sends 33 notices to a record of 32 entries that no neighbour
acknowledges. The 33rd is deferred (``INFO`` 6, ``DEFERRED`` reads 1) and
acknowledged, its origin field holds it with ``OWED`` set, and the commit
clears ``OWED`` and ``PENDING`` without the notice ever being forwarded.

The protocol selector is checked against the C model's selection function
(``agr_model_load_class``, ``agr_model_severity``, ``agr_model_policy`` and
the window functions, which hold the load class of the opening and let the
severity only rise). The bench counts the load itself, as
``agr_tb_load_counter``: every first transmission of a user flit that a PHY
monitor passes on, and every beat taken on the ejection stream, each in the
cycle it was on its interface. It follows the intervals from the first cycle
after reset and the changes of ``K`` from the writes it sees on the bus, and
never reads a count from the router for an expected value. The window's
notices, local declarations and second epoch are those the bench delivered.
Each logged choice (``WINDOW_OPEN`` from source 18) must match the model in
order, with its port, epoch, protocol, load class and severity, and
``SELECT_STATUS`` and ``WINDOW.PROTOCOL`` must show the last one.

=========================  =============================================================
Test                       Contents
=========================  =============================================================
``select_cells``           one window per load class (``+row``), opened at severity 0
                           and raised to 1 and 2 by distinct notices, under a policy
                           whose cells differ along rows and columns
``select_causes``          a port of this node lost (``+cause=port_down``), the far
                           end's notice of one of its links, whose declaration raises
                           the severity after the opening (``far_end``), and a second
                           pending epoch (``second_epoch``)
``select_load_count``      80 reads of ``SELECT_STATUS`` under random traffic, with the
                           ejection stream held back and replays on every port, each
                           against the bench's count of the interval that ended two
                           cycles before the read
``select_threshold``       bursts of exactly one below and exactly on each threshold,
                           each inside one interval, and a window after each
``select_rise``            a ud-sel window switched by a rise into fa-sel (heads that
                           time out after it are drained), static (waiting heads are
                           drained and no frame is taken from the cycle after the
                           switch) or throttle (frames held to the bucket)
``select_load_held``       the load falls to zero inside a window, and a rise keeps the
                           class of the opening while the next window takes the new one
``select_first_interval``  ``K`` of 16 written in the first cycle after reset, and a
                           window under load before the first interval completes
``select_change_k``        intervals ended by writes of ``K``, out of range included
``select_latched``         thresholds, policy and the manual setting written inside a
                           window act from the next window on
``select_reset``           reset inside a switched window, ``SELECT_STATUS`` read in the
                           first cycle after reset, reset values and a window after it
``select_reset_interval``  ``K`` kept at its reset value: over two resets with zero
                           thresholds, ``SELECT_STATUS`` read from three cycles before
                           to two cycles after the first interval's last cycle L and
                           at L + 4, and later the counts of the two intervals on
                           either side of an interval end with flits leaving in both
                           of its cycles
``select_boundary``        windows opened zero to four cycles after the last cycle of an
                           interval with a burst above the high threshold, which follows
                           an empty one, timed from the measured delay of a notice
``select_two_rises``       two notices back to back on one port, so two rises logged one
                           cycle apart
``select_write_edge``      policy writes whose access phase falls from four cycles
                           before to one cycle after the opening, which apply to that
                           window only from two cycles before, and the next window
``select_commit_edge``     a second notice of the window's epoch counted from two
                           cycles before to one cycle after the access phase of the
                           closing commit, the window's last cycle, which raises the
                           severity only before it, and a next window whose count
                           starts from zero
=========================  =============================================================

The load test can tell where flits are counted. With the bench's own count of
transmitted flits moved two cycles earlier, as a count taken ahead of the
transmit interface would place them, 35 of the 81 reads of
``select_load_count 1`` failed.

``agr_tb_net select_hot_spot`` runs use case 1 in the automatic setting, on
intervals of 512 cycles, with the nodes around one node sending at twice the
rate of the others. The load
thresholds are set from the bench's counts of one interval, at a third and two
thirds of the nodes, so that every class occurs. Each node's first and last
choice must be the model's, from its count in the last interval that ended
three cycles before its window opened and from the distinct notices of the
fault delivered to it, at least one pair of neighbours must run different
protocols, and each node's drains must keep the rules of `Drains by node`_
under the choices it logged. Every logged choice must be the policy's
cell for its class and severity, with one class in a window and the severity
rising at each later choice. A node whose window opens within six cycles of an interval's end is
checked for its severity and its policy lookup only, because the bench takes
the opening from the controller's window and not from the log.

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
in its header. A probe on the drain channel (channel 0 of output 7) and on the
reinjection channel of every node records each drain and each reinjection by
packet identifier. Every reinjection starts the packet's up*/down* path again
in the model, so a packet drained more than once is followed through each of
its paths, and a head that carries the reinjected bit for a packet that was
never reinjected fails the test. The monitor also keeps the last heads of every channel, so a
``CUT`` entry of the event log is tied to the packet it names, and every
poisoned tail is tied to the packet whose worm it closes. The model requires
each poisoned fragment to belong to a logged cut.

Each host offers uniform random traffic at ``+rate`` flits per node and cycle
(in thousandths) with lengths of 1 to 9 flits and the packet identifier in the
payload. Its sink always takes frames but holds ``TREADY`` low in about one
cycle in twenty. A watchdog fails the test on any packet older than the
manager's delay plus 3,000 cycles. When a fault is declared before the manager
has committed the previous one, the windows chain and drained packets wait for
the last commit, so the ``flood`` test adds the time from the first fault of
the chain to the latest.

A test that holds a sink needs a bound of its own, because nothing for that
node moves during the hold and the backlog then drains at the sink. In
``escape_commit`` the bound is the hold plus max_stall + 1 cycles (the
sink's slowest rate, one beat in five) for every flit sent to the sink, the
larger over the two sinks, since the specification bounds no network rate under such a back-up. With 40
packets per source (``make test``, ``agr_tb_net escape_commit 2 +burst=40``)
the bounds are 9,328 and 9,038 cycles, and the oldest packets for node 002 and
node 111 were 3,341 and 2,924 cycles old when delivered, above the window
bound of 3,064. The oldest one for 002 arrived at node 003, a neighbour of the
sink, on an adaptive channel and waited there 3,222 cycles before it left on
the escape channel, 2,210 of them after the sink resumed, while the sink took
its other 1,320 packets. Every packet was delivered and every other check passed.

The manager model polls the interrupt status and event log of every node over
APB. A ``LINK_DOWN``, ``NOTICE`` or ``WINDOW_OPEN`` entry starts its delay
(``+delay``, 2,000 cycles by default). It then builds the next BFS spanning
tree and up*/down* tables in the model (root node 0, or the lowest-numbered
node with a live link when node 0 has none, ties by node identifier),
writes and reads back the shadow bank of every node, and commits the epoch at
every node only after all of them are ready and a round of ``WINDOW`` reads,
issued to every node at once, finds ``FLOOD_BUSY`` clear at all of them. It
makes one more round of ``WINDOW`` reads after its last ``BEGIN`` and before
its first commit, also when it commits node by node, and it finishes every map
update at every node before its next ``BEGIN``, waiting for
``MAP_STATUS.SWEEP`` to clear before each ``MAP_DATA`` access. The C model
keeps a link map of its own with the notice-write rule of the specification,
register writes of whole fields, the owed clear and the commit sweep, with its
own self-test. The bench compares the link part and the origin bit of each
field with it. Epochs are committed in order up to the newest one named by a
notice, and every node has committed one epoch
before the next is written. Drain flags and parity read back from the table
must equal the model's bit for bit. At the end the ``DRAINED`` counters of all
nodes must equal the ``DRAIN`` entries of the logs and the model's count.

With ``+source=hardware`` the manager uses the table compute unit instead
(``+source=software`` is the default, and the random test draws the source
from its seed on a generator of its own, so its other draws do not change).
It sets ``TABLE_SOURCE`` at every node after reset and builds epoch 0 the same
way. For each epoch e it waits for a round of ``WINDOW`` reads with
``FLOOD_BUSY`` clear everywhere, writes ``COMPUTE_START`` at every live node,
checks the start's refusal against the model's, and polls ``COMPUTE_STATUS``
every 16 cycles until ``READY``. One more round then reads ``WINDOW`` and
``COMPUTE_STATUS`` at every node. When it finds a flood under way or a unit
no longer ready, the manager waits for the floods again and starts every node
again, up to eight passes. A start refused while the unit still computes e
after a restart is counted and waited out like an accepted one, and any other
refusal must be the model's. The model's link map then takes every distinct
notice seen on the links whose epoch is ahead of the last commit, with the
fault kind and sequence number it carried, in the order the notices were first
seen, and the model's tables, signature and node count of e are built from
that map. Every node's ``COMPUTE_SIGNATURE`` must equal the model's and every other node's,
``COMPUTE_NODES`` the model's, and ``COMPUTE_CYCLES`` at most 16 N + 512.
Every pair of the torus is read back from the ready bank and compared with the
model, drain flags and parity included, with ``TABLE_DIRS`` and
``TABLE_STATUS``, before the epoch is committed everywhere. ``+victim=N``
chooses the failed node of ``node_fault``.

.. list-table:: Network tests in the hardware table source
   :header-rows: 1

   * - Line
     - Result
   * - ``link_fault 5 +protocol=fasel +source=hardware``
     - worst 500-cycle window 97.5% of offered, compute 174 cycles
   * - ``link_fault 6 +protocol=udsel +source=hardware``
     - worst window 96.0%
   * - ``link_fault 7 +protocol=static +source=hardware`` (``make regress-net``)
     - 19 drains equal in counters, log and model
   * - ``link_fault 8 +protocol=throttle +source=hardware`` (``make regress-net``)
     - no drain, worst window 24.1% under the throttle
   * - ``second_fault 2 +source=hardware``
     - two epochs chained, 12 drains equal in counters, log and model
   * - ``node_fault 2 +source=hardware +victim=0``
     - node 0 fails, the root moves and epoch 2 reaches 31 nodes, compute 177
       cycles
   * - ``node_fault 4 +protocol=automatic +source=hardware +victim=0``
       (``make regress-net``)
     - 31 windows exact, load classes 1 and 2 in 29 and 2, fa-sel at every live
       node at the end, compute 174 cycles. Under the earlier age bound of
       4,000 cycles it failed at cycle 7,936 on a packet held in the store of
       a link to node 0 until the recovery time-out
   * - ``map_window 2 +source=hardware``
     - map writes in an open window, equal signatures at every node
   * - ``agr_tb_net_ternary ternary_example 2 +protocol=udsel +timeout=32 +source=hardware``
     - the ternary example, compute 81 cycles (budget 656)
   * - ``flood 2 +rate=250 +source=hardware``
     - ten faults, worst flood time 32 cycles (target 40), compute 177
       cycles over six commits
   * - ``random 1``
     - draws the hardware source and the automatic setting

=========================  ==================================================
Test                       Checks
=========================  ==================================================
``uniform``                no faults, exactly-once delivery, zero-load latency
                           of 5 cycles at every hop before and after traffic
``link_fault``             a link cut both ways under load in the protocol
                           given by ``+protocol``, exactly-once delivery, and
                           in ud-sel/fa-sel the accepted throughput of every
                           500-cycle window across the fault within 10% of
                           the offered 0.2 flit/node/cycle. With
                           ``+protocol=automatic`` the settings are those of
                           ``second_fault`` but for the load thresholds,
                           which are set at a third and two thirds of the
                           nodes' counts of one interval, so that every
                           class occurs under uniform traffic. Every choice
                           is checked against the model, each node's choices
                           are printed, and the throughput is measured
                           without a target. ``link_fault 9
                           +protocol=automatic`` (``make test``) checks 32
                           windows exactly, chosen as ud-sel at 15 nodes of
                           class 0, throttle at 15 nodes of class 1 and 2,
                           and fa-sel at the two ends of the link. Its worst
                           window is 63.2% of offered, because the throttle
                           holds injection at those 15 nodes
``ternary_example``        channel 00-10 fails, then 10-20 while node 20 holds
                           its sink, so packets from 11 to 20 enter escape.
                           One of them must be drained at node 10, and no
                           packet from 22 to 00 may be drained
``second_fault``           a second link fault while the first window is
                           open, epochs committed in order up to the newest
                           notice, every node on that epoch at the end. With
                           ``+protocol=automatic`` every node runs the
                           automatic setting (K of 9, load thresholds of 250
                           and 450 flits, reset severity thresholds and
                           policy), the second fault's epoch raises every
                           node that hears of it to severity 2 in mid-window,
                           and every choice is checked against the model as
                           in ``random``. ``second_fault 3
                           +protocol=automatic`` (``make regress-net``)
                           checks 31 windows exactly and one that opens at an
                           interval's end, all in load class 1
``node_fault``             a node fails while one of its worms is half sent,
                           at least one ``CUT`` is logged, and only packets
                           for, from or through the failed node may be lost.
                           The packet age bound is at least the links'
                           reset ``RECOVERY_TIMEOUT`` of 4,096 cycles plus
                           1,000, because a packet whose head never left the
                           store of a link to the failed node is looped back
                           only at the time-out.
                           With ``+protocol=automatic`` the settings and the
                           checks of every choice are those of
                           ``second_fault``, and the node fails two intervals
                           later. ``node_fault 3 +protocol=automatic``
                           (``make test``) fails node 101 and checks 31
                           windows exactly, all in load class 1. Every live
                           node ends its window in fa-sel, 26 of them after
                           starting in throttle
``bit_errors``             one word in 10,000 corrupted on every link under
                           load, exactly-once delivery, zero-load latency of 5
                           cycles once the errors stop
``protocol_window``        ``link_fault`` with the injection rule of the
                           window checked at every node. Static: from the
                           node's own window output, no frame is started
                           while injection is stopped, no head from a torus
                           input leaves that was granted while the window
                           rule applied, and packets are drained.
                           Ud-sel/throttle: from the first notice to the
                           commit, new packets within the token bucket of 2
                           tokens and 100 cycles
``flood``                  ten link faults at different places under
                           0.25 flit/node/cycle, every node must see a notice
                           of each within 8 cycles per hop of the diameter,
                           counted from the cycle loss of signal reaches the
                           first end
``old_epoch``              the manager leaves link 000-001 out of the next
                           tables without a fault, so no window opens, and
                           commits the new epoch node by node, 16 cycles
                           apart, while every sink takes one beat in five
                           (time-out 8, misroute limit 0). Escape and
                           adaptive heads of the old epoch must reach nodes
                           that have committed, every head routed after its
                           node's swap leaves with the new epoch, and every
                           escape head is drained or restamped and routed as
                           the epoch rules give with the model's tables
``escape_commit``          the same table change committed at every node at
                           once while nodes 002 and 111 stop sinking and
                           every other node sends each of them 24
                           single-flit packets (time-out 8, misroute limit
                           0). The sinks stop before the tables are written
                           and take again 300 cycles after the commit.
                           Escape heads must wait on the escape channel
                           at two or more nodes across the commit, each is
                           drained or restamped and routed under the new
                           table, and every packet is delivered within the
                           watchdog's age limit. ``+burst`` sets the packets
                           per source (``make test`` runs 24 and 40)
``no_skip``                three link faults while windows are open, the
                           third merged into the pending epoch. A ``BEGIN``
                           of the skipped epoch at every node, and at one
                           node beside the ready table, is refused and
                           logged with both banks unchanged, and
                           ``TABLE_EPOCH`` of every node, read every 50
                           cycles, never steps by more than one
``commit_sweep``           faults open e+1 and e+2, and e+1 is committed at
                           every node but 022. Then 021 (at e+1) loses
                           signal from 022, which hears nothing more from
                           021. Node 022, still at e, must take the notice of
                           e+3 as new, declare its end by the far-end rule
                           with that epoch and loop back its stored packets,
                           and the epochs go on to e+3. The age bound grows
                           by the time from the first fault to the third,
                           because drained packets wait for the last commit
``sink_hold``              node 002 stops sinking for 750 cycles while every
                           other node sends it 20 single-flit packets, with
                           no fault or table change (time-out 8, misroute
                           limit 0). Every packet must be delivered within
                           the watchdog's age limit once the sink resumes
``commit_drain``           the table change of ``escape_commit`` is written
                           first, then node 002 stops sinking, node 001 sends
                           it 24 single-flit packets and every other node 24
                           more. The commit is made once two escape packets
                           for 002 have waited at 001 for 50 cycles. Node 001
                           hangs below 002 in the new tree, so its entry for
                           002 carries the drain flag. Every escape head that
                           reached 001 before the commit and was drained there
                           after it must be drained as the model's epoch rules
                           give (drain flag), logged, reinjected at 001, leave
                           001 with the new epoch and the reinjected bit, and
                           be delivered to 002 once. At least one such chain
                           is required
``drain_twice``            node 122, the farthest from the root, stops
                           sinking and every other node sends it 24
                           single-flit packets (ud-sel, time-out 8, misroute
                           limit 0). The first escape packet seen waiting 60
                           cycles at another node has the link of its escape
                           port cut, so it is drained there. The sink then
                           resumes until the network is quiet, stops again,
                           and the neighbours of 122 fill its inputs before
                           the commit. Once the reinjected packet waits on
                           the escape channel again (after a down hop if one
                           comes within 600 cycles), the link of its next
                           escape port is cut. The packet must be drained at
                           both nodes, reinjected twice, pass the model's hop
                           check on each of its three paths and be delivered
                           once
``random``                 a random protocol, time-out (32 or 64), offered
                           load (0.1 to 0.25 flit/node/cycle) and sink
                           backpressure per node (ready 50% to 100% of
                           cycles, stalls of 1 to 12 cycles), one corrupted
                           word in 10,000 on every link, a first fault (a
                           link both ways, one direction of a link, or a
                           node) and a second link fault once drained packets
                           are reinjected after the first commit. The
                           watchdog's bound grows by the time between the two
                           declarations, because a packet drained in both
                           windows waits for the second commit. One seed in
                           five draws the automatic setting instead of the
                           manual protocol, with random settings, and then
                           every choice of every live node in every window
                           must be the model's
``many_notices``           two link cuts put the pending epoch two ahead, then
                           a 2x2x2 block of nodes (x and y 1 to 2) loses every
                           link in the cycle that nine more links are cut at
                           both ends, so every declaration joins the pending
                           epoch: 36 distinct notices of one epoch, 38 ahead
                           of the active epoch. The monitors must see exactly
                           the expected keys, a round of ``WINDOW`` reads must
                           find ``FLOOD_BUSY`` clear at every live node within
                           6,000 cycles, and the map fields holding a fault
                           must equal the model's map before each commit and
                           the whole map after the last commit sweep. Only
                           packets for, from or through the block may be lost
``begin_no_window``        link 000-010 is written down in every map and left
                           out of the tables, the next epoch e is begun at
                           every node with no window open (``WINDOW`` closed,
                           pending e), e is committed node by node, z = 0
                           first, and link 111-112 is cut between the halves.
                           Both ends must announce e + 1, every ``NOTICE`` of
                           the fault must carry e + 1, every node must read the
                           window open with pending e + 1, the next tables are
                           read back against the model and the maps must equal
                           the model's
``map_window``             a link is cut, repaired by its own epoch and
                           retrained. A second cut opens a window, and inside
                           it the retrained link's fields are cleared and a
                           third link is written down in every map. The maps
                           must equal the model's in the window and after the
                           next commit
``rejoin``                 the pod is brought up with a first epoch of 129
                           (``+first_epoch``) and node 111 (``+victim``) is
                           reset under load. Its neighbours see its links
                           leave the up state and announce them with the
                           next epoch, the neighbour across the ring of two
                           also for its second port, whose declaration is
                           recorded before the first has raised the pending
                           epoch. The pod commits that epoch without 111,
                           which must read no window and no active table.
                           The manager then writes 111's registers, copies
                           the pod's map into it, retrains both ends of its
                           links and clears their fields at every node. Link 111 port 2
                           (``+cut_port``) is cut from 111 towards its
                           neighbour before 111's first commit, so only the
                           neighbour declares and 111 announces by the
                           far-end rule with the neighbour's epoch. The keys
                           seen must be exactly the expected ones, 111 must
                           read no window before its first commit, and its
                           first table is the pod's next epoch. The maps of
                           every node must then equal the model's, all 30
                           bits, and every packet not lost in the reset is
                           delivered once, with traffic to and from 111
``storm``                  40 links (``+links``) fail in one cycle, each node
                           keeping three live links and the pod connected.
                           Each node's first two declarations take the next
                           epoch and its third the one after, so 80 notices
                           of two epochs flood the pod and fill the records
                           of many nodes. The keys seen must be exactly the
                           expected ones, ``DEFERRED`` must be above zero at two nodes
                           or more, a round of ``WINDOW`` reads must find the
                           floods over within 10,000 cycles, and the maps
                           must equal the model's before each commit and after
                           the last. ``MEASURED storm_flood_over`` gives the
                           cycles from the cut to that round, per table
                           source
``compute_restart``        hardware source only. A link known to be bad is
                           written into every map and the manager starts the
                           next epoch e with no window open, node by node 8
                           cycles apart (``+gap``). Before the last node's
                           start it loses signal from its X+ neighbour, so its
                           notice takes e and restarts the computations
                           already started, while the neighbour, which has
                           begun e, sees the link leave the up state and
                           announces e + 1. A unit that the manager sees
                           restarted while it waits for ``READY`` is started
                           again and must refuse while it computes. At least
                           one restart and one refused start must be seen,
                           each refusal logged, e and e + 1 are committed,
                           and the signatures, tables and maps must equal the
                           model's
=========================  ==================================================

The tests of the first epoch after reset, deferral and the 30-bit map field
were run on the merged design of this release through ``dv/run_tests.sh``, one
network bench at a time, on a shared machine whose load average stayed between
35 and 100, so their wall times depend mostly on that load.

.. list-table:: First runs of the tests of the first epoch, deferral and the map field
   :header-rows: 1

   * - Line
     - Result
     - Wall time, peak memory
   * - ``agr_tb_single first_epoch`` 1 to 8
     - pass, no window at any first commit and nothing sent, ejected or
       injected before it
     - 223 s for the eight and ``record_full``, two at a time, 0.9 GB
   * - ``agr_tb_net compute_restart 1``
     - pass, 62 restart entries, 17 starts refused and 17 logged, three passes
       of starts for e and e + 1, worst ``COMPUTE_CYCLES`` 179
     - 278 s, 6.2 GB
   * - ``agr_tb_net storm 1``
     - pass with the escape share of the send rule (design review case G6).
       The floods end 5,532 cycles after 40 links failed, with 520
       deferrals at 32 nodes, 80 keys as expected, and maps equal to the
       model's before and after both commits (cycles 10,676 and 11,994). All
       17,068 packets are delivered exactly once within the age bound of
       33,064 cycles, 4,794 drain events match the model, and the model
       agrees. Before the share, the last packets arrived about 38,000 cycles
       after the last commit (see `Drain after the storm`_)
     - 951 s on a loaded machine
   * - ``agr_tb_net storm 2 +source=hardware``
     - pass with the escape share. The floods end 5,560 cycles after 40 links
       failed, with 610 deferrals at 32 nodes, the worst ``COMPUTE_CYCLES``
       is 180 against 1,024, and the maps equal the model's. All 14,763
       packets are delivered exactly once within the age bound, with 2,706
       drain events equal to the model's. Before the share, the pod emptied
       about 23,000 cycles after its last commit
     - 392 s
   * - ``agr_tb_net rejoin 1``
     - pass. Both ports of 011 towards 111 are announced with epoch 130, so
       the pod commits one epoch without 111. Every check passes and 8,011 of
       8,017 packets are delivered, the other 6 lost in the reset. Five
       recovery discards at the neighbours of 111 each match a head sent
       before the link went down (packets 467 and 476 at 110 port 0, 481 at
       101 port 2), all among the 6 lost, although up to 69 later heads
       followed on the retrained links
     - 307 s

In ``make test`` (seed 1) ``commit_drain`` follows four escape heads that
reached 001 with epoch 0 in the down phase. Node 001 reported the commit in
cycle 2,222, and the four were drained there one every three cycles from cycle
2,223, each reinjected 7 cycles after its drain, and left 001 with epoch 1 and
the reinjected bit before they were delivered. ``drain_twice`` drains packet 60 at node 112 and, after the first
commit, at node 113, and the packet is delivered after its second
reinjection. Its second path had no down hop before the second drain, so the
case of an up hop after a down hop across a second drain is covered by the
model's self-test and not by this seed. The five network tests added to
``make test`` took 603 seconds of simulation in all, one at a time on a shared
machine, which is about 3.4 minutes at three benches at a time. Seed 116 of
the random test adds 125 to 153 seconds more. ``many_notices`` simulates about
11,500 cycles, ``begin_no_window`` about 6,000 and ``map_window`` about 5,700,
which took 9 to 15, 6 to 10 and 3.5 to 9.5 minutes of wall time on a heavily
loaded machine. Seed 1 of ``many_notices`` saw 36 distinct notices in epoch 2,
and the flood ended 3,577 cycles after the block failed, with 5,316 resent
copies, 876 resends refused for a busy lookup slot and 114 for a full record.
Its drains were 267 by the counters, 267 logged and 267 in the model.

Drains by node
~~~~~~~~~~~~~~

Every ``DRAIN`` entry of a torus input gives one of three reasons in ``INFO``:
the window's protocol (bit 4), the epoch rules (bit 3 alone) or an escape port
that is not live (neither bit). At the end of ``select_hot_spot``, ``random``,
``link_fault`` and ``protocol_window`` the bench hands the model
(``agr_model_drain_*`` in ``dv/model/agr_model.c``) the protocol in force over
each part of each window of every live node, the adaptive heads it saw at the
node's torus inputs and the node's entries. The model counts the entries by
reason and returns the least number of window drains the specification
requires, or flags the entry or head that breaks a rule. A manual window is one
part with the latched protocol. In the automatic setting a window's first part
begins at the opening with the opening's choice, and every rise the selector
logs begins a new part with its choice. The bench ties the log's ``TIME`` to
its own cycles at each node's first opening, and in the manual setting counts
it from the first cycle after the node's reset.

The rules are these:

* A drain by the window's protocol is allowed from the first cycle of a static
  or ud-sel/fa-sel part until 8 cycles after that part ends. The rule itself
  starts a cycle later, and the cycle allowed early covers a log time that is
  one cycle off the bench's count. In ``random 1 +protocol=automatic`` every
  node's opening was logged one cycle later than the count from reset gives,
  and in ``select_hot_spot 1`` in the cycle it gives. The 8 cycles at the end
  cover the time an entry takes to reach the log, which the specification does
  not give. A
  node that ran only ud-sel or ud-sel/throttle must log none, which is the only
  count of the three that the specification fixes exactly.
* Drains by the epoch rules and for a dead escape port are allowed in every
  protocol and outside windows. They are counted and not bounded, because how
  many escape heads the commit or the fault finds depends on timing.
* Time-out drains in a ud-sel/fa-sel part are allowed and not counted, because
  which heads time out depends on the load.
* An adaptive head that is at a node's torus input in any cycle from the one
  after a static part begins to 64 cycles before that part ends must go to the
  node's drain channel. Its arrival is the neighbour's transmission plus the
  link latency, it bids two cycles later, and it is gone when the probe on the
  drain channel sees it there or 3 cycles before its next transmission from
  the node. Such heads give the node's least count of window drains, which its
  entries must reach.

The static check leaves out escape heads, whose epoch may already be the
pending one, and heads that arrive in the last 64 cycles of a part, which can
wait behind a worm that holds its channel until the window closes and are then
not drained. In the random test links replay after bit errors, so a head's
transmission is taken as up to 64 cycles after its grant, and a head sent on
within 67 cycles of the switch into static is not caught there. A node whose
log lost entries is held to the rules but not to its least count. The totals
are printed as ``MEASURED node_drains_port``.

.. list-table:: Drains by node on the lines run with the check
   :header-rows: 1

   * - Line
     - Window parts
     - Drains (dead port, epoch, window)
     - Result
   * - ``agr_tb_net select_hot_spot 1``
     - one window a node, no rise
     - 0, 0, 0
     - pass
   * - ``agr_tb_net select_hot_spot 2 +source=hardware``
     - one window a node, no rise
     - 0, 0, 5 (all at node 013, in ud-sel/fa-sel)
     - pass
   * - ``agr_tb_net random 1 +protocol=automatic``
     - two windows a node with different choices at all 32 nodes, no static
     - 0, 0, 0
     - pass
   * - ``agr_tb_net link_fault 4 +protocol=fasel``
     - one ud-sel/fa-sel window a node
     - 0, 0, 0
     - pass
   * - ``agr_tb_net link_fault 1 +protocol=static``
     - one static window a node
     - 0, 0, 17 at 12 nodes, 17 heads owed
     - pass
   * - ``agr_tb_net_ternary protocol_window 1 +protocol=static``
     - one static window a node
     - 0, 0, 2, 2 heads owed
     - pass

The random line forces the automatic setting, so its draws differ from those
of ``agr_tb_net random 1`` in ``make test`` (policy 0x39749, 144 permille, two
link faults, hardware source). None of the automatic lines ran static, so the
check of waiting heads ran only on the manual static lines, where every window
drain at a node was a head the bench found owed.

Drain after the storm
~~~~~~~~~~~~~~~~~~~~~

The slow drain of ``agr_tb_net storm 1`` was measured with temporary probes in
the network bench, which are not kept. They read the allocator requests, output
channel state and input channels of every router at cycles 20,000 and 21,000,
about 6,000 cycles after traffic stopped, and counted the grants in between.

.. list-table:: Pod state in the 1,000 cycles from cycle 20,000
   :header-rows: 1

   * - Quantity
     - Seen
   * - flits in the torus inputs
     - 4,270, then 4,158 (2,661 on channel 2, 891 on channel 1)
   * - flits ejected and injected in the pod
     - 1,809 and 1,683
   * - flits sent on channel 1 by the root (000)
     - 483, over its live ports 0, 2 and 4
   * - credit count at the sending end less the flits at the receiving end
     - 0 to 6 on every live link and channel, the flits in flight
   * - escape channels held by a packet
     - 43, of which 33 without credit and 12 of those limited to the 2
       reserved flits because the far input's shared part was full
   * - requests not granted in the 1,000 cycles
     - 44, none of them eligible at the end

From every request the wait was followed to the output channel or credit it
needs and from there to the input that holds that channel or fills that buffer.
No chain closes a cycle. Every chain ends at a flit that can be sent or at an
ejection channel held by a packet whose later flits are still upstream. A
typical chain starts at 023 input 0 channel 2, which waits for credit into 123
input 4. There an escape entry waits for channel 1 of 123 output 0, held by
123 input 1, which waits for credit into 120 input 1. That escape head waits
for channel 1 of 120 output 3, held by 120 input 0, which waits for credit
into 110 input 2, then 113 input 0, then 103 input 2, where a head waits for
the ejection channel of 103.

Nearly every waiting head is an escape entry or an escape head, and the entries
of one node mostly share its up port. In a second run, 115 heads had waited
more than 1,000 cycles at cycle 18,000, the longest 5,666 cycles, which is
since the last commit. None of them had been eligible and refused in more than
46 of those cycles, so the switch allocator does not hold them back. Of the
5,207 packets drained in the window, 976 were reinjected in the 2,000 cycles
after the commit and 118 to 344 in each later 2,000 cycles.

After the storm the pod therefore runs almost all traffic on channel 1, whose
up*/down* routes with 40 links down cross the few live links of the root, and
many held escape channels send at most two flits per credit loop. It delivered
about 1.8 flits per cycle at cycle 20,000, while the hosts had offered 6.4 flits
per cycle (``+rate`` 200 at 32 nodes) until traffic stopped, so the packets
accepted and drained during the window wait well past the bound. With the
blocked time-out raised from 64 to 512 cycles (``+timeout=512``) the line as
listed still stopped on its bound, at cycle 35,264, so a later escape entry
alone did not clear it. The send rule now keeps the last 9 shared slots of every
torus input from the adaptive channels (design review case G6), so an escape
channel behind a shared part full of adaptive flits has 11 slots for its credit
loop, and both storm lines pass within their bound.

After escape heads were given their own order at the switch outputs,
``agr_tb_net node_fault 1``, ``link_fault 4 +protocol=fasel`` and ``uniform 1``
were run and pass (154 s, 87 s and 68 s), with the ``agr_switch`` proof and
the single-router tests of the escape turn and escape entry.

Random network regression
~~~~~~~~~~~~~~~~~~~~~~~~~

``agr_tb_net random`` draws everything from its seed: the protocol, the
time-out, the offered load, the sink backpressure of every node, the kind and
place of the first fault and of the second, and the cycles between them. The
manager's delay is 300 cycles. The first fault is a link cut both ways, one
direction of a link or a node, and the second is a link cut both ways or one
way, declared once the first drained packet has been reinjected after the
last commit of the first fault (or 400 cycles after it when nothing was
drained). A link is cut only where both ends keep three live links. Every run
is checked by the model's scoreboard (exactly-once delivery, escape hops under
the epoch of each hop, no interleaving on a channel), by the table read-back
(drain flags and parity bit for bit), by the drain counters against the log
and the model, and by the watchdog. For a node fault, packets for, from or
through the failed node are excused as in ``node_fault``. A packet still
queued at the failed node's source was never expected by the scoreboard and
is not excused.

The protocol setting is drawn on a generator of its own, so a seed that draws
a manual protocol runs exactly as before. One seed in five draws the automatic
setting, and its manual draw is then written at reset and replaced by
``PROTOCOL.AUTO`` once the bench is up. The settings are drawn on the same
generator and written at every node before traffic starts:

.. list-table:: Settings drawn for the automatic setting
   :header-rows: 1

   * - Setting
     - Draw
   * - ``LOAD_INTERVAL``
     - K from 8 to 10
   * - ``SEVERITY_THRESHOLD``
     - ``MODERATE`` from 1 to 4, ``SEVERE`` from ``MODERATE`` to 7
   * - ``PROTOCOL_POLICY``
     - any 18-bit value, so static can be chosen
   * - ``LOAD_MEDIUM``
     - from E/2 to 3E/2, where E = rate x 2^K x 3.5 / 1000 estimates the
       flits that leave a node in one interval
   * - ``LOAD_HIGH``
     - from ``LOAD_MEDIUM`` + 1 to ``LOAD_MEDIUM`` + E

``THROTTLE`` is set as for the manual throttle protocol, and the first fault
comes two intervals later than in a manual run, so that the first window takes
its class from an interval full of traffic. At the end every window of every
live node is checked against the model with the machinery of
``select_hot_spot``. The logged choices are split into windows at each opening
(``PORT`` 0), and their number must equal the number of windows the bench saw
in the controller's window output. A notice delivered from another node counts
in the window whose active epoch it is ahead of, at the opening when it reached
the node more than two cycles before the window opened and at a rise
otherwise. The pending epochs are those of these notices and of the node's own
declarations. The bench sees a node's own declaration only as its notice on
the links, after the controller recorded it. A declaration whose notice left
two or more cycles before the opening counts in it, and one whose notice left
more than 64 cycles after the opening does not, because the notice leaves on
the first free live port. In between, the opening is checked against the
model's choices with and without the declaration. A notice that reaches the node within six cycles of its
window's close is checked both ways for the last choice in the same way. A
window that opens within six cycles of an interval's end is checked for the
severity of its last choice only. The policy, class and rise checks of every
choice and the check of drains by the window's protocol are those of
``select_hot_spot``. The log gives a
line for every window checked in part and the counts as
``MEASURED select_windows_exact``. A failed node's log is not read, so its
choices are not checked.

The two seeds of ``make test`` both draw the automatic setting, so the manual
protocols of the random test run only in ``make regress-net``:

.. list-table:: Random seeds of make test in the automatic setting
   :header-rows: 1

   * - Seed
     - Draw
     - Result
   * - 1
     - 2^9 cycles, load 257 and 489 flits, severity 4 and 5, policy
       0x3B78E, 233 permille, hardware source, a link cut one way and then
       both ways
     - 63 windows exact, 1 checked with and without the declaration, classes
       0, 1 and 2 in 4, 36 and 24 windows, no drain by the window's protocol
   * - 5
     - 2^8 cycles, load 112 and 222 flits, severity 3 and 7, policy 0x0158C,
       200 permille, software source, a node fault and then a link cut one
       way
     - 60 windows exact, 2 at an interval's end checked for severity only,
       classes in 6, 52 and 2 windows, 384 drains by the window's protocol

``make test`` runs seed 1, which draws the hardware table source and the
automatic setting, and seed 5, the first seed from 3 on that draws the
automatic setting. Seeds 2
and 116 were moved from ``make test`` to ``make regress-net`` to shorten CI,
which runs them from ``dv/tests/cases/regress_net.list`` beside its own
range. The same list holds ``link_fault 7`` and ``link_fault 8``, the static
and throttle protocols in the hardware table source, because ``link_fault 1``
and ``3`` keep those protocols in CI and ``link_fault 5`` and ``6`` the
hardware source. It also holds ``second_fault 3 +protocol=automatic``, use
case 3 in the automatic setting, and ``node_fault 4 +protocol=automatic
+source=hardware +victim=0``, use case 4 in the automatic setting with node 0
failing in the hardware source. ``make regress-net`` with its defaults (seeds 101 to 140, two network lines
at a time) passed all 45 of its distinct lines on the RTL and network bench of
release 1.2.0 (commit 29c31d2), in 20.5 minutes of wall time and 120
processor minutes on eight cores. Of the 41 random seeds, 18 drew the hardware
source and 3 the automatic setting. Seed 116 is both in the list and in the
range, and that run took it twice. The target now runs each line once. The
table below was made before the random test drew the automatic setting.
The table below gives the earlier runs of release 1.0. ``make regress-net SEEDS=N FIRST_SEED=S`` writes a list of the
listed seeds and N seeds from S (default 40 from 101) into ``build/regress-net`` and runs it two
benches at a time (``NET_JOBS``).

On this tree ``make regress-net NET_JOBS=3`` ran its 45 distinct lines (seeds
101 to 140, seed 2 and the four listed lines) and all passed in 15.6 minutes.

The table lists the runs of the random test on release 1.0. They ran on
its RTL before the controller's event queue and the register block's table
access path became modules of their own. The synthesized controller is the
same netlist with the moved names prefixed. A reading of the old and new
register block finds its outputs unchanged, because its responses are still
gated by the access phase, but no proof of that was completed. Seeds 101 to 178 were run, and all 78 passed. Seeds 1 and 2
ran in ``make test`` at the time and are not in the table.

The runs were made two benches at a time on the shared build machine (8 cores
and 23 GiB), with a limit of 1,800 seconds per run (``TEST_TIMEOUT``). Other
jobs kept the load average between about 12 and 98 during the runs, so the
run times, from 1.2 to 16.1 minutes, depend mostly on that load. Seeds 101
to 109 ran under ``make regress-net SEEDS=44 FIRST_SEED=101 NET_JOBS=2``,
which was then stopped so that seeds 134 to 137 could go next. The other seeds
ran through ``dv/run_tests.sh`` with ``NET_JOBS=2`` on lists of the lines that
``make regress-net`` writes and with the same simulator options.

The rate is in thousandths of a flit per node and cycle. The packets are those
the scoreboard expected, including for a node fault the 0 to 6 packets excused
for the failed node. The reinjections are those seen between the last commit
of the first fault and the second fault, and where there were none the second
fault came 400 cycles after that commit. The drained count covers the whole
run, and the time is the wall-clock time of the run in minutes and seconds.

====  ========  ========  ====  ================  =======  =======  ============  ======  =====
Seed  Protocol  Time-out  Rate  Faults            Packets  Drained  Reinjections  Result  Time
====  ========  ========  ====  ================  =======  =======  ============  ======  =====
101   fa-sel    32        126   node, link        3503     5        0             pass    7:17
102   fa-sel    64        221   link, one way     4056     23       3             pass    3:02
103   fa-sel    64        186   one way, link     3330     8        2             pass    8:03
104   ud-sel    32        193   one way, one way  4107     0        0             pass    7:03
105   ud-sel    32        130   link, one way     3055     0        0             pass    8:06
106   throttle  32        134   node, one way     3586     0        0             pass    16:03
107   fa-sel    32        231   one way, link     4523     14       4             pass    11:29
108   static    64        125   one way, one way  2431     186      2             pass    6:21
109   ud-sel    64        141   node, one way     3586     0        0             pass    8:11
110   static    64        152   link, one way     3000     229      1             pass    3:08
111   ud-sel    32        200   node, one way     5185     0        0             pass    6:19
112   static    64        166   one way, link     3475     203      5             pass    5:00
113   static    32        196   node, link        4590     207      7             pass    5:41
114   fa-sel    32        162   link, link        3413     0        0             pass    4:39
115   fa-sel    32        214   link, one way     4299     9        1             pass    3:00
116   throttle  32        202   node, one way     5391     0        0             pass    5:27
117   static    64        166   link, one way     3399     225      8             pass    3:08
118   ud-sel    64        230   one way, link     5120     0        0             pass    2:43
119   fa-sel    64        126   node, link        3563     2        0             pass    3:42
120   ud-sel    64        164   link, one way     3921     0        0             pass    2:48
121   fa-sel    64        216   link, one way     4418     22       4             pass    2:48
122   ud-sel    64        114   one way, link     2533     0        0             pass    2:37
123   fa-sel    64        135   link, one way     3071     1        0             pass    2:23
124   throttle  32        118   link, one way     2742     0        0             pass    2:41
125   ud-sel    64        241   one way, one way  5198     0        0             pass    3:40
126   throttle  64        123   one way, link     2827     0        0             pass    2:55
127   fa-sel    32        148   link, one way     3213     8        0             pass    1:58
128   throttle  32        241   one way, link     5503     0        0             pass    2:18
129   throttle  64        135   link, link        3060     0        0             pass    2:29
130   ud-sel    32        240   link, link        5913     0        0             pass    2:49
131   static    64        166   link, link        3080     186      4             pass    1:49
132   ud-sel    64        121   node, one way     3383     0        0             pass    3:18
133   static    64        130   node, one way     3269     208      1             pass    3:13
134   fa-sel    64        116   link, link        2217     14       2             pass    2:49
135   ud-sel    32        134   one way, link     3010     0        0             pass    3:11
136   fa-sel    64        178   link, one way     3246     4        2             pass    2:36
137   static    32        180   link, one way     3529     190      1             pass    2:59
138   static    64        177   one way, link     3250     169      1             pass    2:18
139   static    32        217   node, link        5042     178      9             pass    3:32
140   fa-sel    64        207   one way, one way  4486     0        0             pass    2:18
141   ud-sel    64        194   node, link        5250     0        0             pass    3:25
142   ud-sel    32        244   one way, one way  5556     0        0             pass    2:47
143   ud-sel    32        218   node, one way     5649     0        0             pass    3:20
144   fa-sel    32        201   node, link        5738     8        0             pass    3:30
145   ud-sel    64        172   one way, one way  3900     0        0             pass    2:04
146   fa-sel    32        152   link, link        3450     1        0             pass    1:54
147   ud-sel    32        141   node, link        3790     0        0             pass    3:24
148   throttle  64        168   node, one way     4319     0        0             pass    3:24
149   fa-sel    64        118   link, link        2786     2        0             pass    2:12
150   ud-sel    32        153   node, one way     4247     0        0             pass    3:29
151   ud-sel    64        150   one way, one way  3451     0        0             pass    2:24
152   static    32        120   one way, one way  2341     195      2             pass    1:30
153   throttle  64        231   one way, one way  5004     0        0             pass    1:26
154   ud-sel    64        180   one way, link     3971     0        0             pass    1:19
155   throttle  64        186   node, link        5287     0        0             pass    3:03
156   static    32        156   node, link        3878     183      2             pass    3:02
157   fa-sel    64        124   link, one way     2358     19       2             pass    1:41
158   static    32        103   node, link        2452     175      1             pass    2:06
159   ud-sel    64        156   link, one way     3509     0        0             pass    1:32
160   static    32        106   one way, one way  1969     181      1             pass    1:25
161   throttle  64        104   node, link        2835     0        0             pass    2:11
162   ud-sel    32        168   link, one way     3934     0        0             pass    1:36
163   throttle  32        146   one way, one way  3126     0        0             pass    1:48
164   static    32        105   link, one way     2234     197      1             pass    1:42
165   static    64        106   one way, one way  2031     183      2             pass    1:13
166   ud-sel    32        111   link, one way     2513     0        0             pass    1:22
167   static    64        200   one way, one way  3804     166      1             pass    1:43
168   fa-sel    32        163   link, one way     3105     16       5             pass    1:38
169   fa-sel    32        137   node, link        3710     2        0             pass    3:17
170   throttle  64        156   one way, one way  3712     0        0             pass    2:22
171   static    64        112   one way, one way  2140     213      2             pass    2:03
172   ud-sel    64        161   one way, link     3316     0        0             pass    2:16
173   throttle  64        202   node, link        5367     0        0             pass    3:31
174   ud-sel    32        126   link, one way     2744     0        0             pass    2:18
175   static    32        141   one way, link     2638     203      7             pass    2:04
176   ud-sel    32        214   one way, one way  4549     0        0             pass    2:23
177   fa-sel    32        235   link, one way     5438     12       0             pass    2:55
178   fa-sel    32        212   one way, one way  4041     24       3             pass    2:07
====  ========  ========  ====  ================  =======  =======  ============  ======  =====

Seed 116 (throttle, time-out 32, 202 thousandths) failed on an earlier tree,
before the fix of case D4 of the design review.
Node 102 fails in cycle 1,233, and in cycle 3,603 the direction from node 123
to node 133 (port 2 of node 123) is cut. In that cycle packet 3122 (120 to 033)
leaves node 123 on port 2 and never reaches 133, while packet 2523 (133 to
120, 8 flits) is arriving at node 123 on channel 2 of port 2 and leaving it on
channel 2 of port 0. The specification has node 123 close the worm of 2523
with a poisoned tail and loop 3122 back whole into the input of port 2, so that
each is delivered once. Instead the head of 3122 leaves node 123 on channel 2
of port 0 in cycle 3,776 inside the open worm of 2523, which the model reports
as interleaving. The input unit of node 123 port 2 asserts that a poisoned
tail is pending on channel 2 without an open worm from about cycle 3,779 on,
node 120 ejects a 13-beat frame with the header of 2523 in cycle 3,818, so
2523 is delivered twice, and 3122 is never delivered. With the fix the link
holds the looped-back head of 3122 until the poisoned tail of 2523 has left,
and the seed passes on this tree, with 5,387 of 5,391 packets delivered and 4
excused for the failed node.

Model checking
--------------

``make model`` runs two rumur models outside CI. The link replay model covers
go-back-N with corrupted data and idle words in both directions, cumulative
acknowledgments, one replay request per error episode, the acknowledgment
time-out, cumulative credit counters and retry-store entries freed at tail
acknowledgment. To finish within five minutes it keeps one word in flight each
way, two channels, 2-flit packets and a 5-entry store, and leaves out link
down, training, reset, the skid and the store's read pipeline. The flood model is
described below. Each counterexample the models found is a directed test
(``agr_link_tb model_timeout_ack`` and ``model_cases``, and the controller
tests named below) or a rule in the reconfiguration chapter of the interface
specification.

Flood model
~~~~~~~~~~~

The flood model (``dv/murphi/agr_flood.m``) holds routers on a ring of four
nodes with two torus ports each, or two nodes joined by two links as in a
dimension of size 2, with a channel-0 buffer of two slots per input. Notices
are keyed by epoch, origin node and origin port. Every router keeps its active
and pending epochs, the merge of a fault that would put the pending epoch three
ahead, the far-end rule, a record of notices whose entries are freed once no
port has them queued or expected and their map writes are done, a deferral
queue, the owed-row marks, a link map, the resend bit and one lookup slot per
port. A map field has a link part (down, pending and the older epoch) and an
origin part (origin bit, the notice's own epoch and the owed bit), and the
origin part is written only by the notice whose origin it names. An owed
acknowledgment can be lost, as if its queue were full, up to a budget per
scope. The manager starts an epoch once every node's flood-busy bit is clear,
raises the pending epoch at every node, reads every node again and commits node
by node, and in some scopes it also starts an epoch that no notice names. Epoch
numbers are compared modulo 256.

A new notice is recorded when the record has a free entry. Otherwise it is
deferred when the deferral queue has room, and refused when it has none. A
deferred notice is acknowledged, raises the pending epoch and applies the
far-end rule at once, and its map write sets the owed bit in its origin part
and marks its origin's row. While a deferral is queued, a row is marked or an
owed clear is pending, every record miss is looked up, first copies included,
and the flood-busy bit is set. Each of these is a step of its own that can lag
behind every other step:

* the two map writes of a recorded entry;
* the write of one queued deferral, taken from the queue in any order;
* the read of a lookup, taken only when the deferral queue is empty;
* the decision of a lookup against the record;
* the owed path's read of the lowest marked row, which records each owed field
  it finds while an entry is free, for every live port and with the resend bit
  set;
* the owed clear, which clears the recorded owed bits in the row as it then
  stands, and the row's mark when the row holds no owed bit after it.

The model has no time, so two timing rules of the router are given as an order
of steps. The router frees no entry in the two cycles after a declaration,
while the declared link can still deliver, and the model holds every entry of
a node while the buffer of a declared port is not empty. Map operations
complete in order and a lookup decides in the cycle after its read returns, so
in the model no map write of a notice completes while a lookup of that notice
has read the map without finding it and has not decided.

The model checks that every notice reaches both ends of every live link and
that their maps agree when the flood is over (pending bits compared where both
ends have the same active epoch), that no entry is freed before its map writes
are done and that the map then holds the fault, that no node takes a notice as
new twice, that a looked-up notice is found only at a node that took it, that
every deferred notice is recorded again by the owed path, from a field holding
its own epoch, before the node's flood-busy bit clears, that no node commits an
epoch while a notice of it or older can still reach it or is still owed there,
that no fault is announced with an epoch a node has committed, that active
epochs of two nodes are at most one apart and a pending epoch at most three
ahead of its own active epoch, that no state with work left is stuck, and that
the end of the flood stays reachable once the last fault has happened.
``dv/murphi/run_flood.sh`` runs the scopes below, each stopped after five
minutes. The passing scopes run on every hardware thread unless ``THREADS`` is
set. The known-bad scopes run on one thread, so that the search is breadth
first and finds the shortest counterexample on any machine. The script fails
unless every scope gives its expected result.

============================  ==========================================================  =========  =====  ================
Scope                         Faults and rules                                            States     Time   Result
============================  ==========================================================  =========  =====  ================
one_fault                     ring of four, one fault of every kind, one-way cuts and     791,971    164 s  pass
                              wire loss
two_nodes                     pair, two faults of every kind including one outside the    1,189,306  166 s  pass
                              pair, one-way cuts and wire loss
record_full                   pair, a record of 2 entries, two faults including one       2,316,237  194 s  pass
                              outside
record_full_cycle             pair, a record of 1 entry, two faults including one         351,257    38 s   pass
                              outside, so both records fill and notices are deferred
lost_acknowledgment           pair, two link faults, one acknowledgment lost              50,308     13 s   pass
start_without_window          pair, an epoch started with no window, then a fault,        17,049     6 s    pass
                              epochs up to 3
declared_port_copy            pair, entries freed while a declared port can still         13,092     1 s    fails as it must
                              deliver
origin_lost_in_merge          pair, two faults, one lost acknowledgment, the origin part  1,105,381  157 s  fails as it must
                              cleared when an older epoch takes the link part
start_without_raise           as start_without_window without the raise                   723        0 s    fails as it must
free_before_map_write         pair, one fault, one lost acknowledgment, entries freed     727        0 s    fails as it must
                              before their map writes
commit_sweep_two_bit          pair, three faults, 2-bit epoch compare                     2,342,293  221 s  fails as it must
first_copy_unchecked          first copies not looked up while a deferral is outstanding  4,205      0 s    fails as it must
stale_owed_clear              the owed clear writes back the owed bits of the row it      174,151    13 s   fails as it must
                              read
far_end_origin_write          the far end's write overwrites the origin part's epoch and  25,562     2 s    fails as it must
                              owed bit
lookup_before_deferral_write  a lookup reads the map ahead of queued deferral writes      12,648     1 s    fails as it must
owed_forward_first_copy       owed forwards sent with the resend bit clear                81,066     8 s    fails as it must
============================  ==========================================================  =========  =====  ================

The figures are from ``make model`` with three threads (``THREADS=3``) on the
shared machine at load averages between 14 and 50, the known-bad scopes on one
thread. In that run ``one_fault`` and ``record_full`` reached the five-minute
limit, so ``make model`` failed. Both were run again on their own from the same
model, at a load average near 14, for the figures above. ``one_fault`` had
finished its search and was proving liveness when it was stopped, and passed
once more in 241 s at a load average near 40. ``record_full`` was stopped
twice more, at load averages near 35 and 45, and passed in 223 s at a load
average near 35. Cut down to one link fault (``LATER_LINK`` 0), it passes with
1,319,642 states in 207 s at a load average near 35. Both scopes are therefore
under five minutes only on a machine that is not loaded much beyond its eight
threads. On release 1.2.0 one whole ``make model`` passed on six cores in 20
minutes, beside a CI run on the other two, with ``one_fault`` in 118 s,
``two_nodes`` in 120 s and ``record_full`` in 143 s, and the ten known-bad
scopes failed as they must.

In every known-bad scope but the first five the record holds one entry, as in
``record_full_cycle``. Their counterexamples are these:

* ``first_copy_unchecked`` (design review case 22). Both nodes record a fault
  outside the pair and so fill their records. Node 1 defers node 0's notice,
  which arrived on port 1, and takes the copy from port 0 as new again.
* ``stale_owed_clear`` (case 23). Both ends of the cut link record their own
  notice. Node 1 defers node 0's notice into row 0 and the owed path reads the
  row and records it. Before the owed clear, node 0's notice of a fault outside
  the pair, of the next epoch, is deferred into row 0 as well. The clear writes
  back the row as it was read, so the new owed bit and the row's mark are lost
  and node 1's flood-busy bit clears with that notice never forwarded.
* ``far_end_origin_write`` (case 24). Node 1 defers node 0's notice of the cut
  link, and then writes its own notice of the same link, whose far-end write
  clears the owed bit in node 0's field. The owed path finds no owed bit and
  clears the mark, and the deferred notice is never forwarded.
* ``lookup_before_deferral_write``. Node 1 defers node 0's notice of a fault
  outside the pair. The copy from the other link is looked up before the
  deferral is written, is found unseen and is taken as new again.
* ``owed_forward_first_copy``. Node 0 defers node 1's notice of the cut link,
  which node 1 then frees on the acknowledgment. The owed path sends it with
  the resend bit clear, and node 1 takes its own notice as a first copy that
  misses the record.

The findings and the rules taken are in the interface specification. Each
counterexample of a finding has a directed test: ``agr_tb_ctrl declared_copy``
for a copy on a declared port, ``agr_tb_ctrl origin_kept`` for the origin bit,
``agr_tb_ctrl resend_freed`` for a resend after the entry was freed, and
``agr_tb_ctrl begin_raise`` with ``agr_tb_net begin_no_window`` for a fault
after a start. The deferral cases have the controller tests that the design
review lists for cases 22 to 24.

With a 2-bit epoch compare node 0 commits epoch 1 and announces epoch 3 while
node 1, still at epoch 0, reads 3 as one behind. This is the epoch alias of the
design review, whose directed test is ``agr_tb_ctrl epoch_alias``.

The model leaves out retraining and register writes of the map (so no field is
stale), the reset sweep, the time a commit sweep takes, the same-cycle arrival
rules and the lower-port tie, time-out values and the flood-time target, the
event log's info codes and the deferral counters, the multicast through input
7, the notice fields other than the key, ``far_notice`` and ``last_seq``, the
kind and sequence number of the origin part, the owed-row vector's priority
encoder (the lowest marked row is found at once), and the table computation.
Because arrivals are single steps and a record miss is looked up while a
deferral is queued, the deferral queue of the pair scopes never holds more than
one notice, and a queue of two entries gives the same states as one of one
entry. A full queue and the refusal it causes are therefore not reached, and
six notices arriving together at a full record are left to the controller
bench. The stale clear of ``stale_owed_clear`` writes back only the owed bits
of the row it read, not the whole row. The four-node ring with two faults or
with a full record, the ring with a lost acknowledgment or a start without a
window, and the scopes without acknowledgments of the earlier model exceed five
minutes or no longer describe the design, and are not run. Two rules of the
earlier model (notices held in channel 0 until every port could take them, and
keys of the epoch alone) are no longer in the model, so their findings in the
specification cannot be reproduced by it.

A lookup decides against the record alone, as the architecture gives it. A
resend that is looked up while the first copy of the same notice arrives on
another port and is deferred is then taken as new twice. The passing scopes do
not reach this order, and it was reached only with an earlier form of the
model that looked up a copy on a declared port. It is a directed controller
test, and the rule proposed for it (the decision also compares the key with the
deferral queue) is not in the model.

Controller bench
----------------

``agr_tb_ctrl`` places the router at (1, 2, 1) of a 4x4x4 torus, brings up all
six links with emulated neighbours at a PHY latency of 3 cycles, and sends and
collects control flits on channel 0. A neighbour acknowledges every notice it
receives unless the test turns that off. The reference
(``agr_tb_ctrl_reference``) is written from the reconfiguration chapter. It
keeps the record of keys, the active and pending epochs, the window and its
latched protocol, the acknowledgments owed and the notices queued per port, and
the last send of every notice per port, and it checks every control flit the
router sends against them. It also keeps a link map with the link part's merge
rule, the origin part of every recorded or deferred notice, the commit sweep of
the programmed torus and register writes, frees an entry once no live port has
it queued or expected, looks up in its map the resends that miss and every miss
while the node defers, and checks the resend bit of every control flit and the
fault kind and sequence number of every forwarded notice. At a full record it
defers a new notice into a deferral queue of 4, sets ``OWED`` and marks the
row, and refuses it when the queue is full. Its owed path takes the lowest
marked row as it stands at the start of a turn, records the owed fields of that
read, lowest port first, as entries free, queues them for every live port and
expects ``resend`` 1 on every copy, passes over fields whose epoch is no longer
ahead, and clears only the fields of its read at the end of the turn. It takes map writes as done at once, so
every test starts after the first commit sweep and ``FLOOD_BUSY`` is checked
only while no sweep runs. A deferred notice is taken to leave the deferral
queue 40 cycles after it entered, so the deferral tests space their notices 60
cycles apart unless they send them in one cycle. Acknowledgments beyond the
fourth owed on a port may or may not be sent by its count, and only
``resend_freed`` checks the drop exactly. Most tests also compare the window with the
``WINDOW`` register and with the controller's ``window`` output, and every
test ends by checking that nothing owed or queued on a live port was left
unsent.

===================  ================================================================
Test                 Case
===================  ================================================================
forward              a new notice is acknowledged on its arrival port and sent once
                     on every other port, 5 cycles after the receive interface
duplicate            the same notice again, on the same port and on another, is only
                     acknowledged. Later copies carry ``resend`` and are
                     acknowledged after the map lookup once the entry is freed
same_cycle           two copies in one cycle, the lower port's copy taken as new
two_origins          notices whose keys differ in the origin, the origin port or the
                     epoch alone are all flooded
old_epoch            notices of the active epoch and one behind are only acknowledged
record_full          one neighbour withholds its acknowledgments so that 32 entries
                     stay expected, and a 33rd notice is deferred, acknowledged, not
                     forwarded, counted in ``DEFERRED`` and logged with ``INFO`` 6.
                     Once the acknowledgments arrive the owed path forwards it once
                     on every live port, its arrival port included, as a resend
resend               a neighbour that does not acknowledge gets the notice again
                     after ``RESEND_TIMEOUT``, the others never, and resends stop at
                     its acknowledgment
ack_declare          an acknowledgment reaches the receive interface from two
                     cycles before to two cycles after its port is declared, and
                     is discarded
declare              ``FAULT_DECLARE`` gives a notice of epoch pending + 1 with fault
                     3 on every other port, 6 cycles after the strobe
link_down            loss of signal gives a notice with fault 0 and the link's last
                     sequence number, 4 cycles after the link goes down
merge                a third declaration joins epoch 2 and logs ``MERGE``
far_end              a notice naming the far end of a live link declares that port
                     with the notice's epoch and passes ``last_seq`` to the link
window               the window opens with the latched protocol, stays open at the
                     commit of the older of two epochs and closes at the newer, and
                     an overtaken far-end notice is only acknowledged
channel_zero         every other channel of an input is full and the neighbour sends
                     notices back to back, which arrive at the rate of the two
                     reserved slots and are all acknowledged
epoch_alias          with epochs 1 and 2 pending at active epoch 0, a neighbour's
                     notice of epoch 3 for the link between them is taken as new and
                     declares the link
credit_hold          one neighbour returns no credit and its shared slots are full. A
                     burst of four notices and then spaced ones reach the other ports
                     in 5 cycles (6 for the flit that lost the held port's last
                     credit and those behind it), and the held port gets its
                     queued notices oldest first and then its owed acknowledgments
                     once credit returns, with ``FLOOD_BUSY`` set until then
flood_busy           ``FLOOD_BUSY`` rises with an unacknowledged notice and falls at
                     the last acknowledgment, and a commit while it is set is
                     accepted and clears it
record_free          40 distinct notices of one epoch, 3 cycles apart from all six
                     neighbours, acknowledged as they are forwarded, are each
                     forwarded and acknowledged once, none is refused, ``FLOOD_BUSY``
                     falls and the map equals the reference's
resend_freed         six notices in a row from one neighbour leave two
                     acknowledgments lost in its full queue. Once the others
                     acknowledge, the entries are freed, and a resend of a lost one,
                     on its port or another, is found in the map, acknowledged and
                     not forwarded again
resend_new           a resend never seen, one for the far end of a recorded link, and
                     one older and one newer than its field's notice epoch are taken
                     as new (forwarded with ``resend`` 0, acknowledged, ``INFO`` 1),
                     and a resend of the notice its field holds is found
resend_slot          two resends on one port during a commit sweep: the first waits
                     in the lookup slot and is taken after the sweep, the second is
                     refused with ``INFO`` 4 and taken when sent again, and a new
                     notice beside them is forwarded in 5 cycles and reaches the map
                     after the sweep
origin_kept          the origin's field holds the far end's older epoch without the
                     origin bit, the origin's own notice sets the bit and keeps the
                     epoch, and its resend after the entry was freed is found and not
                     forwarded again
declared_copy        a neighbour's first copy reaches the receive interface 0 to 4
                     cycles after a ``FAULT_DECLARE`` of its port (accepted by the
                     link up to one cycle after the strobe) and finds the entry held,
                     so the notice is logged new once and never forwarded twice
map_notices          the map of the programmed torus and four rows outside it after
                     reset, after notices of two epochs on one field in both orders,
                     both ends of a link in one and in two epochs, a declaration, the
                     commits of epochs 1 and 2 (each sweep within 2N + 3 cycles) and
                     a notice on a committed field
map_apb              ``MAP_ADDR`` and ``MAP_DATA`` written and read back, ``PSLVERR``
                     for ports 6 and 7 and during a sweep, the sweep's edge epochs
                     0, 1, 2, 129, 130, 200 and 255, reads beside six notices' writes
                     within 8 cycles, and writes in an open window
begin_raise          a ``BEGIN`` with no window open reads ``OPEN`` 0 and the raised
                     ``PENDING_EPOCH``, a refused ``BEGIN`` changes nothing, and a
                     declaration then takes the next epoch and opens the window
defer_two_full       the router's record waits for a silent neighbour and a peer's
                     for its other ports, each holding 32 notices the other lacks.
                     The peer, modelled by the bench with the same rules, defers the
                     router's notices and the router the peer's. Once both records
                     free, every notice is recorded once at both, the router's
                     forwards of the peer's notices carry ``resend`` 1, the peer's
                     resends are found in the map, and ``FLOOD_BUSY`` falls
defer_two_ports      at a full record the same new notice comes from two ports 0, 1,
                     2, 3, 5, 8, 13 and 40 cycles apart. The second copy is looked up,
                     found and only acknowledged, and the owed path floods the
                     notice once
defer_queue_full     six new notices in one cycle at a full record: ports 0 to 3 are
                     deferred and acknowledged, ports 4 and 5 refused with ``INFO``
                     3. Their resends are looked up and deferred, and all six are
                     forwarded once
defer_owed_row       a row owes two notices and one entry frees, so the owed path
                     forwards the lower one and reads the row again for the other.
                     A third notice is deferred into the row 12, 8, 6, 5, 1 and 0
                     cycles before and 2 cycles after the acknowledgment that frees
                     the next entry. The bench watches the controller's map
                     operations and requires at least one of these deferral writes
                     between the owed path's row read and its owed clear. The third
                     notice's ``OWED`` bit survives the clear and it is forwarded
                     with the next entry. Leads of 2 to 4 cycles are left out,
                     because the third notice then competes with the owed path for
                     the freed entry in cycles the reference does not model
defer_two_epochs     the two ends of one link announce it with epochs 1 and 2 at a
                     full record, in both orders. The link parts keep epoch 1, each
                     origin part keeps its own notice, and each is forwarded with its
                     own epoch, fault kind and sequence number
defer_far_end        a neighbour's notice of their shared link arrives only as a
                     forward of another node, as a resend with the record open and as
                     a first copy at a full record. The port is declared with the
                     notice's epoch and ``far_notice`` carries its sequence number
                     once, also when the owed path forwards the deferred notice later.
                     The declaration at a full record waits for an entry
defer_commit         a commit of epoch 1 while notices of epochs 1 and 2 are owed,
                     one of epoch 1 sent beside the commit. Those of epoch 1 are
                     never forwarded and lose ``OWED``, those of epoch 2 survive the
                     sweep and are forwarded
defer_reset          a reset while four rows are owed. Nothing is sent after it,
                     ``DEFERRED`` reads 0 and the map is clear
defer_lookup_order   at a full record with nothing owed, a resend waits in its
                     lookup slot while a first copy of the same notice from another
                     port is deferred two cycles later. The lookup finds it held,
                     both copies are acknowledged once, and only the owed path
                     forwards it, also when an entry frees one cycle after the
                     first copy
defer_all_declared   every port is declared with one ``FAULT_DECLARE`` while a
                     deferred notice is owed and the record is full. Nothing is
                     sent after the declaration, the six declarations and the owed
                     notice are recorded and freed at once, ``OWED`` clears and
                     ``FLOOD_BUSY`` falls
===================  ================================================================

Every test also checks that each port sends its queued notices in the order
they arrived and its acknowledgments in the order they were owed. Notices of the
owed path are left out of the arrival order, because it records them by row.

.. list-table:: Controller figures (``make test``)
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - received notice to forwarded notice on an idle path
     - 5 cycles
     - 5 cycles
   * - ``FAULT_DECLARE`` strobe to notice on the transmit interface
     - 6 cycles
     - 6 cycles
   * - link down to notice on the transmit interface
     - 4 cycles
     - 4 cycles
   * - resend interval at ``RESEND_TIMEOUT`` = 100
     - 100 cycles and the sending delay
     - 102 cycles
   * - 12 notices on an input whose other channels are full
     - two per credit loop of 15 cycles
     - 12 in 52 cycles
   * - received notice to forwarded notice beside a port without credit
     - 5 cycles, 6 behind a flit that lost a port
     - 5 cycles, and 6 for the third and fourth notice of a burst

Table compute unit
------------------

Three benches test the table compute unit below the router, and every result
is compared bit for bit with the reference model. The model builds the tables
of epoch e from its own link map (``agr_model_build_map``), with the rule of
`Link state used` in ``doc/interface.rst``, the root rule (node 0, or the
lowest-numbered node with a live link, or node 0 when none has one) and the
reverse search per destination that also serves the software source
(``agr_model_build``). ``agr_model_map_signature`` and ``agr_model_map_nodes``
give the signature and the node count. The model's self-test checks the
signature against the standard CRC check value, a root that moves, an isolated
live node 0, a partition, pending fields of e, of older epochs and of e + 1,
the epoch wrap at 256 and dimensions of size 1 and 2, and compares every map
build with ``agr_model_build`` on the same links and with an independent
forward search.

=====================  ==============================================================
Bench                  Contents
=====================  ==============================================================
agr_tb_traverse        The traversal engine alone, fed symmetric live masks of random
                       link and node faults on tori from 1x1x1 to 16x16x16, with every
                       pair, the up directions and the node count compared with the
                       model, aborts and resets in mid-run, and the engine's share of
                       the budget checked
agr_tb_compute         The unit on a real link map, fed controller map writes with
                       origin and far end and register field writes, with a bench
                       model of the table manager. After every finish it compares the
                       up directions, every pair of the torus, the signature and the
                       node count with the model, and checks the write order, drain
                       and parity left to the table manager, events, restarts,
                       refusals and the cycles against 16 N + 512
agr_tb_compute_ctrl    The unit's control on a real link map and table manager,
                       against the bench's own reference map: live masks, root,
                       signature, one write of every pair, refusals, restarts in the
                       copy, while ready and three in a row, notices in and after the
                       commit's cycle, a start during a commit sweep, notice storms
                       and a reset in mid-computation with a start in the first cycle
                       after it
=====================  ==============================================================

The single-router bench runs the unit inside the router through its registers.
``compute_tables`` starts two epochs in the hardware source, checks
``COMPUTE_NODES``, ``COMPUTE_SIGNATURE``, ``COMPUTE_CYCLES``, the up
directions and the bank states, and reads back every pair of the ready bank,
drain flags included, against the model (seed 2 fails node 0 so that the root
moves, seed 3 makes this node's neighbour fail, and the second epoch is
started during the commit sweep of the first). ``compute_refused`` takes
every cause of a refused start and its event, ``compute_pslverr`` every new
bus error, ``compute_restart`` restarts by late notices during the
computation and after ``READY`` and a commit during a restart,
``compute_reset`` a reset in mid-computation followed by a register access in
the first cycle after reset and a new start, whose epoch (0, 100 and 200 in
its three seeds) is the first after reset and opens no window at its commit, and ``source_window`` the table
source in an open window.

.. list-table:: Compute time, ``COMPUTE_CYCLES`` or the engine alone
   :header-rows: 1

   * - Torus
     - Case
     - Cycles
     - Budget
     - Test
   * - 4x4x2
     - worst of fault-free, faults and node 0 failed
     - 161
     - 1,024
     - ``agr_tb_compute cycles``, ``small``, ``notice_busy``
   * - 4x4x4
     - single router, three runs
     - 282
     - 1,536
     - ``agr_tb_single compute_tables``
   * - 16x16x16
     - fault-free
     - 14,866 (copy 4,100)
     - 66,048
     - ``agr_tb_compute full_size``
   * - 16x16x16
     - 200 random faults, node 0 failed
     - 14,986
     - 66,048
     - ``agr_tb_compute full_size``
   * - 16x16x16
     - engine alone, fault-free and 10 % of links down
     - 8,871 and 8,717
     - 59,904 (the budget less the copy and the pair writes)
     - ``agr_tb_traverse full``

Mutants
-------

Thirty one-line faults were planned across the eleven units of the first
release, apportioned by size and half of them in control logic, and the link
map added two. They are deliberate test bugs, applied
only to copies of the tree by ``dv/mutants/run.sh``. ``dv/mutants/draw.sh``
draws each unit's lines with ``shuf`` from a fixed byte stream and picks each
fault from a fixed list of operators. The table ``dv/mutants/mutants.tsv``
holds the old and new text and the test that must catch each fault, and
``make mutants`` runs them ``JOBS`` at a time (every core unless set), each in
its own copy of the tree, with the rows that are proofs started first because
they take the longest.

A row is killed when its test fails with an error of the testbench or of an
assertion in the log, the cycle watchdog included. A mutant that does not
build, a run that reaches the wall-clock limit and a run that ends without
such an error (a crash of the simulator) are reported as ``BUILD-ERROR``,
``TIME-OUT`` and ``NO-VERDICT``, and each fails ``make mutants``. Every row
compiles its own bench, because the simulator keeps no build of a design with
C code or a two-state part (every bench has both) and compiles each row of a
batch again when it holds C code.

When the table access path moved into ``agr_csr_table``, rows 18 and 19 kept
their text in ``rtl/csr/agr_csr.sv`` at new lines. Row 19 sets the default of the
read data multiplexer to all ones, and its test had caught it through the
``TABLE_STATUS`` read of the reset check. That word is now built whole in the
new module, so the reset check of ``agr_tb_pair`` also reads ``WINDOW``,
whose unused bits still fall to the default, and the row is caught again.

Rows 24 and 30 left the table when the per-port send of control flits and the
blocked timer's registered grant rewrote their lines. Their replacements, rows
32 and 33, were drawn with ``DRAW_ROUND=2`` for the same units, and both faults
are equivalent to the design, so they are the two waived rows. Row 32 turns
``<`` into ``<=`` in a select of the smaller of two counts, which gives the same
value when the counts are equal. Row 33 sets at reset a flag whose only effect
is to force a count and an expiry flag to zero, and the same reset already
clears both. An equivalence proof with eqy was tried for each and did not
finish: row 33's partitions fail without the reset state, and the 40,736
partitions of the controller for row 32 were not done after four minutes.

The link map's rows were drawn with ``draw.sh map 1 1``, one control and one
data line. Row 34 set the reset value of the register that holds the epoch of a
commit sweep to all ones. That register is read only while a sweep runs, and
every sweep loads it first, so no test could catch the fault, and a miter of
the map and its mutant at two rows, started from one state, was proved equal
by abc pdr. The reset was then removed from the register as redundant, so the
row's line is gone and the row left the table, and row 36 was drawn in its
place with ``DRAW_ROUND=2``. Rows 35 and 36 are caught by
``agr_tb_ctrl map_notices``. The controller rework moved the lines of rows 25
to 27, which ``run.sh`` finds by their text, and the map's row port moved
rows 35 and 36, whose lines were updated. Row 25 changed the plus neighbour
in the controller's generate block for the neighbours of its own node. That
block now calls the package function ``torus_neighbour``, so the row's line is
gone and the row left the table. No replacement has been drawn for it.

The split map field and the owed clear added rows 47 and 48 with
``DRAW_ROUND=3 draw.sh map 1 1``. Row 47 set the reset value of the register
that holds a commit's epoch to all ones. That register is read only when a
sweep starts, which needs the pending flag that every load of the register
sets, so the row survived ``agr_tb_ctrl defer_owed_row``. A miter of the map
and its mutant at two rows, as for row 44, was not proved by abc pdr in 50
minutes. The reset was then removed from the register as redundant, as for
row 34, so the row's line is gone and the row left the table, and row 53 was
drawn in its place with ``DRAW_ROUND=4 draw.sh map 1 0``. Row 48 (the default
of the issue stage's next value) and row 53 (the reset of the issue stage)
are caught by ``agr_tb_ctrl defer_owed_row``, row 53 by the compute unit's
assertion on outstanding requests.

The table compute unit's rows were drawn with ``draw.sh table``, one control
and one data line a round. Rounds 1, 3 and 4 drew from the traversal engine and
its queue with ``agr_tb_traverse random`` as the test, and round 2 from the
control with ``agr_tb_compute small``. Only the data lines of rounds 3 and 4
were kept. Row 37 (round 1), rows 39 and 40 (round 2) and row 41 (round 4, a
forwarding flag of the engine set at all times) are caught by their tests.

Row 42 (round 1) raises the bound of the loop that writes the queue's tail
buffer one past its last entry. The extra pass can only write an entry that
does not exist, so no test can catch it. Its test column names the module
``agr_table_queue`` instead, and ``run.sh`` reads the queue and its mutant at
their default size (a tail of 32 states and six pushes) from the router's file
list, flattens both, pairs their registers by name and proves every pair equal
(``equiv_make``, ``equiv_simple`` and ``equiv_induct``). The check takes about
a minute and a half and is reported as proved equal, which is neither a kill
nor a waiver. The references that the synthesis tool writes for the equivalence
check from the unit and from its mutant are also identical.

Row 43 (round 3) weakens the room that the engine reserves in the tail buffer
before it issues a state. The reserve is six pushes for each state in flight,
and the mutant reserves twelve fewer whenever the second pipeline stage holds a
state, or none when the first stage is empty. With the router's tail of 32 states the
reserve never decides an issue in any engine or unit test, the 16x16x16 runs
included, so the row survived ``agr_tb_traverse random``. The tail depth is
now a parameter of the engine (``QueueTailDepth``, 32 in the router), and
``agr_tb_traverse_tail`` runs the same bench with a tail of eight states, which
is less than the 18 pushes of three states in flight, so the reserve holds back
most issues. Under the mutant the engine pushes into a full tail late in
``agr_tb_traverse_tail random 1``, a line of the regression, and the queue's
assertion on tail room fails the run. The results of that run still matched the model, so the row is
caught by the assertion and not by the comparison.

The deferral unit's rows were drawn with ``draw.sh defer 1 1``, one control
and one data line of ``agr_reconfig_defer``, both for ``agr_tb_single
record_full``, and both survived it. Row 44 sets the reset value of the owed
path's fields still to take to all ones. The owed path loads them from its row
read before it reads them, so no test can catch it (``agr_tb_ctrl
defer_reset`` and ``defer_owed_row`` were tried). Its test column names the
harness ``agr_defer_equal_formal`` instead: ``run.sh`` renames the mutated
module, and abc pdr proves the outputs of the unit and its mutant equal in
every cycle after the first reset, both started from one state, with two new
notices a cycle, three lookups, a record of two entries, a deferral queue of
two and a map of four rows. The proof takes about a minute and is reported as
proved equal, which is neither a kill nor a waiver. The same harness fails on
row 45's mutant, as it must. Row 45 sets the default of a
deferral write to all ones, so the far end's write also writes that field's
origin part with ``OWED`` 1. ``record_full`` reads no map field, and the row's
test became ``agr_tb_ctrl defer_two_epochs``, which compares the map with its
reference after deferrals and catches it.

The first epoch after reset added row 46, drawn with ``draw.sh reconfig``, in
which the controller's pending-epoch report subtracts the lead from the active
epoch. It survived ``agr_tb_single compute_reset 3 +first_epoch=200``, whose
``WINDOW`` reads never see a pending epoch ahead of the active one, and its test
became ``agr_tb_ctrl begin_raise``, which reads ``WINDOW`` after a raise and
catches it (``window`` and ``merge`` catch it as well). The report is now
chosen among the registered epochs rather than added to the active one, for
timing, so the row's line is gone and the row left the table.

The protocol selector's rows 49 to 52 were drawn with ``DRAW_ROUND=3
draw.sh select 2 2`` over ``agr_proto_select`` and ``agr_csr_select``. All
four lines fell in ``agr_proto_select``. The two control rows change the
interval phase counter and the two data rows the choice queue's push and the
interval's flit sum. Each row's test is the selection test that checks what
the line drives: ``select_load_count`` compares every interval's count with
the bench's own count at the interfaces, and ``select_rise`` checks the
logged choices. Rows 49, 51 and 52 are caught. Row 50 resets the interval
phase to all ones, which makes the first interval after reset one cycle longer
and moves every later interval end by one cycle. It survives
``select_load_count``, ``select_reset``, ``select_first_interval`` and
``select_boundary``, because each of them changes K before it measures and a
change of K restarts the phase. Its test became ``select_reset_interval``,
which keeps the reset K and catches it three ways: the read in cycle L + 2 of
the first interval finds ``MEASURED`` still clear, and both counts around the
later interval end are off by the flits of one cycle. No user flit can leave
the node before the first commit, which needs 2,048 ``TABLE_DATA`` writes or
a computation that waits for the map's reset sweep, and so comes after the
first four intervals of 1,024 cycles. The first
interval's count is therefore always zero, and its end is seen through the
load class, which is 2 under zero thresholds once the interval is measured.

Rows 54 to 59 were drawn over the lines of two changes of release 1.2.0 with
the draw script's line range (``DRAW_LINES``): ``DRAW_ROUND=3 draw.sh xbar 1
1`` over the output unit's send rule and port ranking (lines 80 to 137), and
over the controller's timing change ``DRAW_ROUND=3 draw.sh reconfig 0 1``
(record grants, lines 173 to 205), ``DRAW_ROUND=4 draw.sh reconfig 1 0``
(free count, lines 380 to 392) and ``DRAW_ROUND=5 draw.sh reconfig 1 1``
(pending-epoch report, lines 56 to 92). All six were committed before their
run. Rows 57 to 59 are caught by ``agr_tb_ctrl record_free`` and
``begin_raise``. Three survived the tests they were drawn with. Row 54 lets a
channel that has just sent into its last reserved slot send again, which
``escape_share`` never asks for, and ``agr_tb_single backpressure`` catches
it through the output unit's assertion on the adaptive share. Row 56 grants
one record entry more than are free, which ``record_free`` never reaches at a
full record, and ``agr_tb_ctrl record_full`` catches it through the record
checker. Row 55 counts each channel's reserved slots as shared in the port
ranking, which changes only the choice between offered ports. No test checked
that choice, and the new ``agr_tb_single port_ranking`` catches it.

==========================  =====  ===========================================
Unit                        Share  State
==========================  =====  ===========================================
Link layer                  5      drawn, all caught
Input unit                  3      drawn, all caught
Route compute               2      drawn, all caught
Table manager               2      drawn, all caught
Allocators                  3      drawn, all caught
Crossbar and output units   4      drawn, all caught (one row replaced after
                                   its line was rewritten, two rows over the
                                   escape share)
CSR block                   2      drawn, all caught
Injection                   2      drawn, all caught
Ejection and drain          3      drawn, all caught
Deadlock detector           2      drawn, one caught, one waived (row
                                   replaced after its line was rewritten)
Reconfiguration controller  9      drawn, seven caught (four over the timing
                                   change), one waived (row replaced after its
                                   line was rewritten), one left after its
                                   line was removed
Link map                    4      drawn, all caught (two rows replaced after
                                   their lines were removed)
Table compute unit          6      drawn, five caught, one proved equal
                                   (two control lines not kept, see above)
Deferral unit               2      drawn, one caught, one proved equal
Protocol selector           4      drawn, all caught
==========================  =====  ===========================================

Formal proofs
-------------

``make formal`` runs every SymbiYosys job of ``dv/formal`` through Yosys with
``read_slang``, each against one module or a small group of modules at a small
size, and fails unless every job ends in PASS. Half as many jobs as there
are cores run at a time (``FORMAL_JOBS``), because an unbounded job runs its
base case and induction side by side, and the seven longest jobs start first
(``FORMAL_FIRST``). Each job is stopped after 1,200 s, and a job that is stopped or
ends undecided counts as failed. Each job prints its result and wall time, and
leaves its log in ``build/formal``.

A harness drives the modules through their named ports, models what the rest
of the router guarantees as assumptions, and states the properties. The
arbiter, input buffer, output unit and retry store harnesses state them as
immediate assertions and read the RTL with ``SYNTHESIS`` defined, so the
concurrent assertions of the modules stay out of the proof. The allocators,
crossbar, table manager, input unit, drain unit and record keep concurrent
assertions outside that guard, which ``read_slang`` refuses, so their jobs read
the RTL with ``--ignore-assertions`` (and ``--ignore-timing``, for the
default clocking blocks of the table manager and drain unit). Their harnesses compute each property as
a named flag (``ok_*``) and the environment as ``env_ok``, and the job script
turns them into an assertion and an assumption with ``add -assert`` and ``add
-assume``, both enabled once the harness has left reset. Where an induction
needs them, a harness also states invariants on registers inside the module.

Sizes come from the configuration struct. Where a module has no parameter for
a size, the proof runs at the size of the package (eight ports, five channels,
six torus ports and 8-bit sequence numbers).

.. list-table:: Formal jobs
   :header-rows: 1
   :widths: 18 20 44 18

   * - Job
     - Modules and size
     - Properties
     - Kind
   * - ``agr_input_buffer_owner``
     - ``agr_input_buffer``, 6 slots, 5 channels
     - A slot handed out by the free list is never in use. Free slots, slots
       in use and the slot being released add up to the depth.
     - k-induction, unbounded, smtbmc yices
   * - ``agr_input_buffer_order``
     - ``agr_input_buffer``, 4 slots, 5 channels
     - Every channel reads back its flits in arrival order with their own
       data, through the buffer's links and RAM, and ``second_next_o`` gives
       the slot behind the front.
     - k-induction, unbounded, smtbmc yices
   * - ``agr_retry_store``
     - ``agr_retry_store``, 4 entries in two banks
     - A push takes an entry not in use. The unacknowledged window maps to
       distinct entries in use. A resent flit carries the sequence number,
       channel and type it was pushed with.
     - k-induction, unbounded, smtbmc bitwuzla, depth 3
   * - ``agr_output_unit_credit``
     - ``agr_output_unit`` (torus), 12-flit buffer, 2 reserved per channel
     - Each channel counter equals the flits held downstream, so it never goes
       below zero. The downstream buffer and its shared pool never overflow.
     - k-induction, unbounded, smtbmc yices
   * - ``agr_arbiter``
     - ``agr_prio_arbiter`` with ``agr_rr_arbiter``, 8 requesters, 5 classes
     - At most one grant, to the first class with a request and only to a
       requester of it. A held request waits at most 7 cycles in which its
       class is served.
     - k-induction, unbounded, smtbmc yices
   * - ``agr_switch``
     - ``agr_switch`` with ``agr_vc_alloc``, ``agr_sw_alloc``, ``agr_xbar``
       and eight output units, 8 ports, 5 channels
     - Each output sends for at most one input and each input is granted at
       most one channel, which requested and was eligible. An input with an
       eligible control flit (channel 0 of a torus input, or input 7) chooses
       it, an output that a control flit asks for sends only a control flit,
       and some control flit is granted in every cycle that one is eligible.
       An escape entry chosen at its input is refused at an output for the
       escape turn only in the first cycle an escape head asks for that
       output, so never in two cycles running. The crossbar gives each output
       the flit of the input it granted a cycle earlier, on the granted
       channel.
     - k-induction, unbounded, smtbmc yices, depth 2
   * - ``agr_table_swap``
     - ``agr_table_mgr`` with 4 entries per bank and ``agr_input_unit`` with a
       12-flit buffer, 2 reserved per channel
     - The bank roles change only in the cycle after an accepted commit of the
       ready bank with the named epoch, and then on the same cycle in every
       table copy. Only one bank is active. A route is read from the active
       bank, or from the ready bank only for an escape packet of that bank's
       own epoch. From a head's grant until its tail leaves, the packet keeps
       the bank, epoch, output port and output channel of its head. An
       arriving control flit goes to the controller in its cycle and is never
       written into the buffer.
     - k-induction, unbounded, smtbmc yices, depth 2
   * - ``agr_table_swap_grant``
     - as ``agr_table_swap``
     - An escape head that holds no output channel is not granted in the cycle
       of a swap, because its route still comes from the old bank.
     - k-induction, unbounded, smtbmc yices, depth 10
   * - ``agr_drain_order``
     - ``agr_drain``, 8-flit buffer in two banks, 4 packets, 4-flit staging
       queue, ring of no slots
     - Packets of one to four flits are tagged with their number among the
       good packets and the flit index, and a bad packet has a poisoned tail.
       Every reinjected flit is the next flit of the next good packet in
       capture order, head first and tail last, on channel 0 and not
       poisoned, so no packet leaves in part, twice, out of order or before it
       was sent, and no poisoned packet leaves.
     - bounded, 16 cycles, smtbmc bitwuzla
   * - ``agr_drain_spill``
     - as ``agr_drain_order``, ring of one slot, writes answered in order with
       any response, no read-back
     - A spilled packet's window slot is freed only in the cycle after an
       OKAY write response, and the buffer count falls only after a started
       packet was freed or a poisoned one dropped.
     - bounded, 20 cycles, abc bmc3
   * - ``agr_record``
     - ``agr_reconfig`` with ``agr_reconfig_record``,
       ``agr_reconfig_send``, ``agr_reconfig_events`` and
       ``agr_reconfig_defer``, 4 record entries, 16 map rows, 6 torus ports.
       The environment offers no new notice to a full record, so the
       deferral unit stays empty (with it the induction did not finish in 30
       minutes, and ``agr_defer`` proves the unit on its own)
     - A key (epoch, origin, origin port) is held at most once over the held,
       staged and deferred notices. The record never holds more than its entries, and
       a staged notice goes to exactly one free entry. Every arriving control
       flit is taken in its cycle: a new notice is recorded unless the
       record is full (held and staged entries, entries dropped a cycle
       earlier and new notices of lower ports), no other notice is recorded,
       and a notice that is not refused owes an acknowledgment on an
       undeclared port whose queue has room. A notice is taken for a port
       only when no older recorded notice is queued for it, and an
       acknowledgment or a notice of this cycle only when no recorded notice
       is queued for its port. ``FLOOD_BUSY`` is set in the cycle after a
       held or staged notice is queued, in allocation or expected on a live
       port that is not declared.
     - k-induction, unbounded, smtbmc bitwuzla, depth 1
   * - ``agr_record_pending``
     - as ``agr_record``
     - A held entry stays, with its key, until its epoch is no longer ahead
       of the active one. A port stays pending on a recorded notice (queued,
       in allocation, or sent and expected) until that port acknowledges it
       or is declared, through the stage and into its entry, and a new
       notice is pending on every port it was queued for.
     - k-induction, unbounded, smtbmc bitwuzla, depth 1
   * - ``agr_record_busy``
     - as ``agr_record``
     - ``FLOOD_BUSY`` is clear in the cycle after one in which no held or
       staged notice is queued, in allocation or expected on a live port that
       is not declared, and no declaration waits to be recorded (a link or
       software declaration, or one waiting for a free entry).
     - k-induction, unbounded, smtbmc bitwuzla, depth 1
   * - ``agr_record_map``
     - as ``agr_record``, with ``agr_reconfig_map`` and
       ``agr_reconfig_epoch``, 4 record entries, 4 operations in flight, the
       map's handshake left free
     - No entry is freed before the map has completed both of its writes,
       each checked against the harness's own copy of every operation the map
       took, and the operations in flight match the controller's tags, so no
       recorded notice is lost on its way to the map and no lookup is lost.
       The environment gives a done pulse only for an operation taken, and a
       lookup of the node's own notice finds the origin bit and its epoch.
     - k-induction, unbounded, smtbmc bitwuzla, depth 1
   * - ``agr_defer``
     - ``agr_reconfig_defer``, 2 new notices a cycle, 2 record entries, 4
       deferral places, 4 map rows, a map model in the harness that takes the
       unit's operations, 2 at a time, and completes them in order
     - No deferred notice is lost: a watched notice stays in the deferral
       queue, in an owed field of the map or in the owed path until the owed
       path records it or finds it in the record, and the unit's busy output,
       part of ``FLOOD_BUSY``, is set all that time. The owed-row vector
       marks exactly the rows with an owed field, besides the row the owed
       path works on. The queue takes no notice it has no place for, never
       writes over a held notice, and refuses one only when it is full. The
       environment keeps the active epoch at 0 with notices of epochs 1 to 3,
       so the drop of a notice that falls behind is left to the simulation,
       and defers no notice into an origin field that already holds an owed
       notice. The harness asserts the invariants the induction needs: the
       queue is a ring from its head, the writes in flight are its next
       halves in order, and the owed path's fields match the map model.
     - k-induction, unbounded, smtbmc bitwuzla, depth 2 (8 s, yices did not
       finish in 10 minutes)
   * - ``agr_proto_select``
     - ``agr_proto_select``, intervals of at most 16 cycles
     - Within a window the severity never falls, the protocol in force changes
       only in a cycle whose severity is above that of the cycle before, and
       the load class taken before the opening is held. The settings, load,
       notices, declarations, second-epoch flag and window are free, except
       that the controller's own protocol is held while a window stays open.
     - k-induction, unbounded, smtbmc yices, depth 6
   * - ``agr_link_map``
     - ``agr_link_map``, 2 rows, against a reference map in the harness
     - Controller operations complete in order three cycles after they are
       taken, a lookup and a row read return the reference field and row, a
       notice write follows the merge rule of the link part, writes the
       origin part only with ``origin`` set and returns the field before it,
       an owed clear clears exactly the ``OWED`` bits of its ports and returns
       the row written, a register write replaces the field, the reset sweep
       clears every row and a commit sweep clears the pending bits of the
       committed epoch and older in every row of the programmed torus, and no
       operation is taken during a sweep. Operations of every kind may follow
       each other on one row in consecutive cycles.
     - bounded, 12 cycles, smtbmc bitwuzla (once the field had its origin
       part, abc bmc3 did not finish step 11 and smtbmc yices step 10 within
       six minutes), covering the reset sweep, one commit sweep and a lookup
       after it

Environment
~~~~~~~~~~~~~~~~~~

Each harness assumes what the rest of the router guarantees. The input buffer
is written only while ``free_count_o`` is above zero and read at most once per
cycle, only from a slot in use. The retry store is pushed only when it has
found a free entry and never during a resend, receives whole packets on each
channel, and is never cleared or scanned for recovery. The output unit sends
only where ``send_ok_o`` allows, gets credits back only for flits held
downstream, and sees a link come up only in a cycle with a credit reset. The
arbiter masks move past the winner of each class in every cycle, as the switch
allocator moves them when the grant stands, and a request is held until it is
granted.

The switch sees any requests, flits and link state, except that a new request
is a head and a control channel (channel 0 of a torus input, or input 7)
carries single-flit packets that never hold an output channel. Every input
sends its flit in the cycle after its grant. The table job takes one manager
request at a time, writes and reads back only the writing bank, and grants the
input only channels that request. Its arriving flits, lookahead reads, window
and link state are free. The drain jobs send flits only against the credits
that the unit returns, and the node memory answers writes in order and never
answers a read. The record jobs drive the whole controller. Their arriving
flits, link state, declarations, credits and active epoch are free, and the
configuration is fixed. The switch grants input 7 only when every port of its
request has a channel-0 credit. A notice that names the node itself as origin
and is ahead of the active epoch arrives only while the node holds it, because
only the node records such a notice first.

Slot order and ownership are the hardest part for the solvers, because a proof
must know that the free list holds every free slot exactly once. Both input
buffer jobs state this as an invariant on the free list, and the order job also
states the links, tail and stored data of every queue, so both close by
induction. The retry store job states the same kind of invariant on its
entries, described below. The record jobs state, as invariants, the free
count, that the ranked free entries are the lowest entries neither held nor being dropped,
that staged notices hold their ranks in slot order, and that the ages kept by
the harness, by write cycle and then by new-notice slot (arrival port, then
the declaration), equal the record's own. With these the record job closes at
depth 1. The three record jobs also state how the controller's request
register stands against the record. A notice in allocation carries the epoch
of its flit in the register that the commit compares, and has the key of a held
or staged notice unless it was taken from an entry dropped in the cycle it was
chosen, whose key is then held no more. An acknowledgment in allocation names
at most one port, and the held entries are in a strict order of age. With these
the pending and busy jobs close at depth 1 as well. With smtbmc yices the induction step of the
record job had not finished after 5 min, so the record jobs use bitwuzla.

Depths and engines
~~~~~~~~~~~~~~~~~~

The retry store job was bounded at 14 cycles until its harness stated the
invariants below, and now closes by k-induction at depth 3. From the walk
pointer to the next sequence number every number maps to a distinct entry in
use, and that entry holds the flit pushed with that number, with the side bits
of its number. The walked fronts of every channel and the entry being walked
are in use, apart from those entries and from each other, and with the numbers
from the walk to the next push they account for every entry in use. The free
entry offered for the next push is not in use, and the walk never passes the
first unacknowledged number. With smtbmc yices the induction step had not
finished after 10 min, and abc pdr without the invariants had not converged
after 15 min, so the job uses bitwuzla. The map from sequence numbers to
entries keeps 128 rows in the proof, because the sequence number width is a
package constant (``SeqWidth`` = 8) and not a field of the configuration
struct.

The switch job, one of the two longest, uses bitwuzla too, which took 114 s
of processor time where yices took 144 s on the same machine. For the record
job yices was stopped after more than 190 s against 137 s for bitwuzla.

The drain jobs are bounded because the tagged data path (staging queue, buffer
banks and reinjection queue, each 256 bits wide) makes every step of the
unrolling expensive. A packet is ready once its tail is in the buffer, and its
head reaches the reinjection port about seven cycles after that, so 16 cycles
check the first packets to leave, including a poisoned packet dropped before
them and packets of up to four flits. They do not check a full buffer, the wrap of the buffer addresses or a
packet that waits for the window. The spill job reaches a freed spill slot at
step 8, so its 20 cycles cover at least one spill, its response and the
freeing of its slot. The
order of packets that come back from the ring, the read-back and a write error
followed by reinjection from the buffer are left to ``agr_drain_tb``.

The two jobs of the table compute unit are bounded. ``agr_table_queue``
drives the traversal queue alone with up to three pushes a cycle, 2-bit
states, a tail buffer of 4, a head buffer of 8 and 8 RAM words, and proves
to 14 cycles that states leave in the order they were pushed, that no buffer
or RAM word overflows and that nothing is lost. ``agr_table_traverse`` runs
the engine on a 3x2x1 torus with a 32-entry table, any live masks (the RAM
contents are left free) and any root, and proves to 20 cycles that each state
is pushed at most once per pass, that every push keeps the queue's rules, and
that ``done`` follows ``busy`` with the queue empty. Twenty cycles cover the
first pass and the start of the second. Each property is also an assertion
of the module, checked in every simulation. Unbounded runs of the queue job
had not finished after 15 minutes.

Results
~~~~~~~

Every job passed. The times below are wall times from one run of ``make
formal`` (four jobs at a time) on this tree, on eight cores shared with a
regression run and unit layouts at a load average of 20 to 30.

=========================  ===========  ========
Job                        Result       Time (s)
=========================  ===========  ========
agr_arbiter                PASS         25
agr_defer                  PASS         16
agr_drain_order            PASS         136
agr_drain_spill            PASS         19
agr_input_buffer_order     PASS         170
agr_input_buffer_owner     PASS         47
agr_link_map               PASS         348
agr_output_unit_credit     PASS         3
agr_proto_select           PASS         2
agr_record                 PASS         235
agr_record_busy            PASS         228
agr_record_map             PASS         308
agr_record_pending         PASS         178
agr_retry_store            PASS         81
agr_switch                 PASS         175
agr_table_queue            PASS         115
agr_table_swap             PASS         20
agr_table_swap_grant       PASS         25
agr_table_traverse         PASS         101
=========================  ===========  ========

Each job ends at 1,200 s, which counts as a failure. The limit was 600 s
until the record proofs took the deferral unit's invariants and the link map
proof its wider field. Under a load average near 40, with a CI run and layout
beside it, the record and switch jobs reached 600 s, and alone they took 117 s
and about 130 s, so a run on an overloaded machine can still fail on time
alone.

Simulation checkers
~~~~~~~~~~~~~~~~~~~

The properties of the newer jobs are written again as concurrent assertions
in checkers under ``dv/checkers``. ``agr_binds.sv`` binds each into its module
and ``agr_checkers.f`` lists them. The file lists of ``agr_tb_single``,
``agr_tb_ctrl``, ``agr_drain_tb`` and ``agr_link_tb`` include it, so the
checkers run in every test of those benches in the simulator and in Verilator
(the link bench instantiates none of the bound modules). The pair and network
benches do not include them. The checkers use ``|->``, ``|=>``, ``##1``,
``$past`` and ``$stable`` only.

=========================  =====================  ======================================
Checker                    Bound into             Assertions
=========================  =====================  ======================================
agr_sw_alloc_checker       agr_sw_alloc           One sender per output and one channel
                                                  per input, a grant only to a picked
                                                  eligible channel, control first at
                                                  inputs and outputs and one control
                                                  grant whenever one is eligible, and
                                                  the escape-turn refusal only in the
                                                  first cycle a head asks.
agr_xbar_checker           agr_xbar               Each output carries the selected
                                                  input's flit a cycle after the
                                                  select, on the selected channel.
agr_table_mgr_checker      agr_table_mgr          One active bank, a swap exactly in
                                                  the cycle after an accepted commit,
                                                  and every copy equal to the state.
agr_input_route_checker    agr_input_route        A route is read from the active bank,
                                                  or from the ready bank for an escape
                                                  packet of its epoch.
agr_input_swap_checker     agr_input_unit         A packet keeps the bank, epoch, port
                                                  and channel of its head's grant until
                                                  its tail, and no escape head without
                                                  a channel is granted in a swap cycle.
agr_input_control_checker  agr_input_unit         An arriving control flit goes to the
                                                  controller in its cycle, not into the
                                                  buffer.
agr_drain_checker          agr_drain              Reinjected packets are whole, head
                                                  first, of a legal length, on channel 0
                                                  and not poisoned. A spilled slot is
                                                  freed only after an OKAY response,
                                                  and the buffer count falls only after
                                                  a free or a poisoned drop.
agr_record_checker         agr_reconfig           Keys held once over held and staged
                                                  entries, at most ``RecordDepth``
                                                  entries, a new entry in exactly one
                                                  free entry, ports pending until
                                                  acknowledged or declared through the
                                                  stage, allocation and entry, every
                                                  arriving notice recorded, refused
                                                  only when full, or acknowledged, each
                                                  port's notices oldest first and ahead
                                                  of its acknowledgments, and
                                                  ``FLOOD_BUSY`` set exactly when a
                                                  notice is pending on a live,
                                                  undeclared port or a declaration
                                                  waits. The notice in allocation
                                                  has its epoch register and a held
                                                  key unless its entry was dropped,
                                                  an acknowledgment names one port,
                                                  and the held entries are strictly
                                                  ordered by age. No entry is freed
                                                  before the map has completed both
                                                  of its writes, checked against the
                                                  checker's own copy of every
                                                  operation the map took, and the
                                                  lookup's allocation slot records
                                                  only a resend decided new.
=========================  =====================  ======================================

The record checker was run in the simulator on every ``agr_tb_ctrl`` line of
the regression list and on the ``agr_tb_single`` tests ``notice_forward``,
``record_full``, ``window_timeout`` and ``window_static``, 31 tests four at a
time, and every one passed, as did the other 45 lines of ``agr_tb_single``.
The front end of Verilator accepts it in the
controller bench, which was not built for coverage here. After the request
invariants were added it was run again on the 30 ``agr_tb_ctrl`` lines and the
``agr_tb_single`` notice, window, record, fault and reset lines, four at a
time, and every one passed. The controller tests ``live_leave`` and
``commit_refused`` take a port out of the live set, and take a commit, while a
notice is in allocation for that port. Before the controller was fixed the
first failed in the checker and in the bench, the second in the bench.

The tagged order and the no-loss check of ``agr_drain_order`` need tagged
data, which the drain bench does not send. In simulation the drain bench's
scoreboard checks them. The older jobs have their concurrent counterparts in
the modules' own assertion sections:

================  ========================================================
Module            Assertions
================  ========================================================
agr_input_buffer  A write never takes a slot in use, a read only takes a
                  slot in use, and the free count plus the slots in use is
                  the depth (against a shadow map of slots in use).
agr_retry_store   A push takes an entry not in use, a walk or resend reads
                  only entries in use, and no free touches an entry that
                  is not in use.
agr_output_unit   A channel counter never exceeds the buffer, returned
                  credits never exceed the counter, and the shared pool
                  never exceeds its size.
agr_sw_alloc      A held control request comes first within 8 cycles, and
                  each input and output arbiter grants at most one.
agr_rr_arbiter,   At most one grant, and only to a requester (immediate
agr_prio_arbiter  assertions).
================  ========================================================

Proofs to repeat after design changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The record jobs and ``agr_record_checker`` read the record's registers
(``valid_q``, ``notice_q``, ``queued_q``, ``expected_q``, ``older_q``,
``retire``, ``retired_q``, ``free_count_q``, ``free_slot_q``, the stage
registers, ``rank_slot_q`` and ``rank_written_q``), the request registers of
``agr_reconfig_send`` (with ``req_epoch_q`` and ``req_gone_q``) and its
acknowledgment queue counts, and the
controller's declared ports. A change to the slot search, the request
register or the way a flit in allocation hands its ports back needs the
pending rule and the rank invariants stated again. The switch and
table jobs read ``send_input_o``, ``input_pick``, ``input_target``,
``input_class``, the turn registers and the input unit's channel state. If
allocation or the table read is pipelined, the grant-to-crossbar delay of the
switch harness (one cycle) and the swap-cycle rule, which is stated for the
cycle in which the inputs see the new bank, must be checked again. The other
properties are stated at the ports or on the bank state and stay valid.


Coverage
--------

``make coverage`` builds each bench of ``dv/tests/cases/regression.list`` in
Verilator with line and branch coverage and cover properties
(``--coverage-line --coverage-user``), one bench at a time for every four
``JOBS``, runs every line of the list with its
seed and plusargs, ``JOBS`` at a time, merges the data with ``verilator_coverage``, and reports
line and branch coverage per unit. A unit is a folder of ``rtl``, and the
report takes its files from ``rtl/agr_router.f``, so new units and benches are
picked up without a change. Every register starts from zero, unlike in
``make test``. In Verilator the asynchronous reset can see no falling edge at
time zero, so with random values the first clock edge can come before the reset
takes effect, and the PHY monitors of ``agr_tb_single`` stop on the random word sent
in that cycle. Regression lines are left out by ``dv/coverage/subset.txt``
(lines ``skip BENCH TEST``). It leaves out the network benches, whose builds of
9 and 32 routers would take longer than the whole target and which run the
same RTL as the other benches. Neither builds in Verilator. The C++ of the
9-router bench fails to compile on an output argument bound to an element of
a dynamic array (``commit_in_order``) and on an associative array counted in a
forked process (``check_maps``), and the conversion of the 32-router bench was
stopped at 6.8 GB when the machine ran out of memory.

The figures are Verilator's. A line counts as covered when a statement block,
case item or branch that contains it ran, and a branch is each arm of an ``if``
or of a conditional operator. The target is 90% of lines and of branches in
every unit, with every cover point of the test plan hit. ``make coverage``
passes ``--enforce`` and ``--enforce-points`` to ``dv/coverage/report.py``,
which fails when the whole or a unit misses the line or branch target, when a
cover point is not hit over the tests that ``make coverage`` runs, when the
merged data or the test plan cannot be read, when a row of the plan lacks its
name, unit, event or test, and when the data holds no cover property at all. A
test that fails under Verilator is reported, its data is kept, and it fails
the target unless its line of the regression list is marked ``known``. Until
release 1.2.0 such a failure was only reported, and ``agr_tb_single
escape_entry 1`` failed in Verilator on a measurement fault of the bench
(described with the test) while CI passed. The C++ of
the benches is compiled without optimization (``COVERAGE_OPT`` sets another
level), which takes less than half the processor time of ``-O1``.

Cover properties are counted in Verilator only. The simulator of ``make test``
reports nothing when a cover property is hit and writes no coverage data, so
the network benches, which run only there, add no hits to the count.

``make coverage`` of this tree, over the regression lines of eight benches
(the network lines left out), passed inside ``.ci/run`` in a clean clone, with
every one of the 95 cover points hit and no test failing under Verilator. The
figures per unit were:

========  ===============  ======  ===============  ========
Unit      Lines            Line %  Branches         Branch %
========  ===============  ======  ===============  ========
alloc     246 of 247       99.6    46 of 48         95.8
common    40 of 40         100.0   16 of 16         100.0
csr       539 of 549       98.2    111 of 112       99.1
deadlock  25 of 25         100.0   8 of 8           100.0
drain     451 of 451       100.0   182 of 182       100.0
eject     90 of 90         100.0   26 of 26         100.0
inject    267 of 280       95.4    120 of 126       95.2
input     456 of 456       100.0   124 of 126       98.4
link      674 of 675       99.9    195 of 202       96.5
map       182 of 182       100.0   57 of 58         98.3
reconfig  1,221 of 1,228   99.4    308 of 316       97.5
route     71 of 74         95.9    21 of 22         95.5
table     616 of 616       100.0   206 of 208       99.0
top       10 of 10         100.0   0 of 0           n/a
xbar      138 of 138       100.0   54 of 54         100.0
All       5,026 of 5,061   99.3    1,474 of 1,504   98.0
========  ===============  ======  ===============  ========

The package has no coverage points. ``make coverage`` writes every point not
hit to ``build/coverage/missed.txt``.

Exclusions are listed in ``dv/coverage/exclusions.tsv`` by file, source text
and kind, each with its reason, and the report counts the points each one
removes.

==============================  ======  ===============================================
Rule                            Points  Reason
==============================  ======  ===============================================
Assertion sections of ``rtl``   50      Checker logic between ```ifndef SYNTHESIS`` and
                                        ```endif`` only feeds assertions and cover
                                        properties and is not built into the design.
``agr_crc32.sv``, functions     6       The CRC matrix functions run only at
                                        elaboration, to compute localparams.
``agr_link.sv``, default of     1       The next-state case decodes all four values of
the next-state case                     its 2-bit enum. The default arm is kept so that
                                        an unknown state has a known result.
``agr_retry_store.sv``,         1       The same for the flit type case.
default of the flit type case
``agr_input_unit.sv``, default  1       The same for the channel state case.
of the channel state case
==============================  ======  ===============================================

The test plan is the list of cover points in ``dv/coverage/cover_points.tsv``,
one named cover property for each corner case of the requirements and for each
event that a case of ``doc/design_review.rst`` names, with its unit, its event
and a test that hits it. Each property is written at the end of the module that
sees the event, in its assertion section, and is counted from the coverage
data, since ``get_coverage()`` gives 0 in Verilator. The points of the
controller are written on the refusal of a new notice, the merge and the
far-end declaration, which do not depend on how the record sends its notices.
The corner cases of the requirements are covered as follows.

===============================================  ==================================
Corner case                                      Cover points
===============================================  ==================================
The epoch swap lands on the cycle a deadlock     ``cover_swap_on_expiry`` (torus
timer expires                                    input), ``cover_inject_swap_on_expiry``
                                                 (injection input)
An old-epoch packet arrives after commit         ``cover_old_epoch_arrival``
The drain buffer spills while the AXI write      ``cover_spill_aw_stall``,
channel is backpressured                         ``cover_spill_w_stall``
An escape packet is blocked directly by a fault  ``cover_escape_fault_window``
during a window
The misroute limit is reached at a dateline      ``cover_misroute_dateline``
===============================================  ==================================

Every point is hit by a test of the five benches that ``make coverage`` builds,
so no network test was added to it. Two single-router tests were added for the
plan: ``commit_busy_escape`` and ``escape_fault_window``, described with the
other single-router tests above. The hits below are from ``make coverage`` over
the whole regression list, the network lines left out.

============================  ========  ========================================  ========================================  ======
Cover point                   Unit      Event                                     Test that hits it                         Hits
============================  ========  ========================================  ========================================  ======
cover_buffer_full             input     An input buffer with every data slot in   ``agr_tb_single buffer_full``             1121
                                        use
cover_queued_head             input     A head queued behind the tail of another  ``agr_tb_single queued_routes``           9653
                                        packet on its channel reaching the front
cover_eject_wait              input     A head routed to eject waiting longer     ``agr_tb_single eject_backpressure``      39884
                                        than the blocked time-out
cover_candidate_down          input     A waiting adaptive head with a candidate  ``agr_tb_single cut_waiting``             3898
                                        port whose link is down
cover_escape_port_down        input     A routed escape head whose port is down   ``agr_tb_single cut_waiting``             2
cover_swap_on_expiry          input     The table swap on the cycle a torus       ``agr_tb_single swap_on_timeout``         7
                                        input's blocked timer expires
cover_entry_reread            input     A timed-out head routed before the last   ``agr_tb_single swap_on_timeout``         1
                                        swap read again before it enters escape
cover_commit_busy_escape      input     A commit while a timed-out head waits     ``agr_tb_single commit_busy_escape``      2
                                        for a busy escape channel
cover_escape_reroute          input     An escape head without an output channel  ``agr_tb_single escape_swap``             5
                                        routed again at a swap
cover_window_drain            input     A timed-out adaptive head drained in a    ``agr_tb_single window_timeout``          5
                                        window
cover_static_drain            input     A head drained by the static-window rule  ``agr_tb_single window_static``           70
cover_escape_fault_window     input     An escape head whose port was taken by a  ``agr_tb_single escape_fault_window``     2
                                        fault, in the window of that fault
cover_worm_cut                input     A worm still open when its link goes      ``agr_tb_pair link_cut``                  3
                                        down, closed with a poisoned tail
cover_old_epoch_arrival       input     An escape head of the epoch before the    ``agr_tb_single drain_full_inject``       13
                                        active one arriving after a commit
cover_misroute_dateline       input     A head at the misroute limit whose        ``agr_tb_single misroute_dateline``       153
                                        minimal port is a wraparound link
cover_read_deferred           input     An arriving head's table read deferred    ``agr_tb_single escape_reread``           14
                                        by the read of a buffered head
cover_inject_swap_on_expiry   inject    The table swap on the cycle the           ``agr_tb_single inject_swap_on_timeout``  2
                                        injection input's blocked timer expires
cover_inject_escape_entry     inject    An injected head entering escape          ``agr_tb_single inject_escape``           13
cover_inject_discard          inject    An unreachable injected head passing      ``agr_tb_single drain_full_inject``       1
                                        output 7
cover_static_stop             inject    A new frame held at the injection         ``agr_tb_single static_stop``             702
                                        interface in a static window
cover_bucket_empty            inject    An empty token bucket in a throttled      ``agr_tb_single throttle``                3262
                                        window
cover_reinject_alternate      inject    A drained packet routed while new         ``agr_tb_single reinject``                8
                                        packets wait, after a new one
cover_new_over_drained        inject    A new packet routed while a drained       ``agr_tb_single reinject``                7
                                        packet waits
cover_high_water              drain     The drain buffer at its high-water mark   ``agr_drain_tb random``                   38
cover_drain_buffer_full       drain     Every flit of the drain buffer in use     ``agr_drain_tb capacity``                 3951
cover_discard_no_credit       drain     A discarded flit passing output 7 while   ``agr_drain_tb capacity``                 58
                                        the drain channel has no credit
cover_bank_conflict           drain     A drain write waiting in the skid for a   ``agr_drain_tb rates``                    1063
                                        read of its bank
cover_spill_aw_stall          drain     A spill with AWVALID high and AWREADY     ``agr_drain_tb spill_backpressure``       2152
                                        low
cover_spill_w_stall           drain     A spill with WVALID high and WREADY low   ``agr_drain_tb spill_backpressure``       2763
cover_ring_wrap               drain     A ring read that wraps to slot 0          ``agr_drain_tb random``                   8
cover_ring_full               drain     Every ring slot holding a packet          ``agr_tb_single drain_full_inject``       54439
cover_ring_write_error        drain     A spill write response other than OKAY    ``agr_drain_tb write_error``              7
cover_ring_read_error         drain     A read-back beat with a response other    ``agr_drain_tb read_error``               2
                                        than OKAY
cover_event_lost              csr       An event lost at the event log            ``agr_tb_single drain_event_lost``        295
cover_begin_refused           table     A table begin of a skipped epoch refused  ``agr_tb_pair table_refusals``            3
cover_replay_restart          link      A replay started while another is still   ``agr_link_tb replay_idle``               66
                                        being sent
cover_store_held              link      A flit arriving while the retry store     ``agr_link_tb store_full``                140
                                        holds back a channel
cover_down_on_head            link      A link going down in the cycle a head     ``agr_link_tb recover_notice``            6
                                        reaches its transmit side
cover_retrain_input_busy      link      A retrain held while the receiving input  ``agr_link_tb retrain_busy``              1029
                                        still holds flits
cover_loop_input_full         link      A loop-back waiting for a free slot of    ``agr_link_tb recover_full_input``        709
                                        the port's input
cover_timeout_discard         link      A stored packet discarded at the          ``agr_link_tb recover_timeout``           23
                                        recovery time-out
cover_recover_replay          link      A recovery waiting for a replay to        ``agr_link_tb recover_notice``            66
                                        finish
cover_shared_full             xbar      An output with the shared credit pool     ``agr_tb_single send_rule``               105562
                                        used up
cover_adaptive_full           xbar      An output whose adaptive channels have    ``agr_tb_single escape_share``            not run
                                        used their part of the shared pool
cover_credit_reset_held       xbar      A credit reset while flits are counted    ``agr_tb_pair reset_traffic``             7
                                        downstream
cover_turn_entry              alloc     The escape turn of an output given to an  ``agr_tb_single escape_turn_input``       2
                                        entry while an escape head waits
cover_turn_head               alloc     The escape turn of an output given to an  ``agr_tb_single escape_turn_entry``       6
                                        escape head
cover_entry_over_held         alloc     An escape entry granted at an input that  ``agr_tb_single escape_entry``            90
                                        also has a held flit eligible
cover_record_refused          reconfig  A new notice refused by a full record     ``agr_tb_ctrl record_full``               3
cover_epoch_merge             reconfig  A declaration merged into the pending     ``agr_tb_ctrl merge``                     7
                                        epoch three ahead
cover_far_end_declare         reconfig  A port declared by the far-end rule       ``agr_tb_ctrl far_end``                   7
cover_both_ends_declared      reconfig  A new notice from the far end of a port   ``agr_tb_pair cut_epoch``                 9
                                        that this node declared itself, with the
                                        epoch of its own notice
cover_notice_three_ahead      reconfig  A new notice three epochs ahead of the    ``agr_tb_ctrl epoch_alias``               2
                                        active epoch
cover_notice_joins_epoch      reconfig  A new notice of another origin joining    ``agr_tb_ctrl record_full``               138
                                        the pending epoch
cover_notice_twins            reconfig  Two copies of one notice arriving in one  ``agr_tb_ctrl same_cycle``                2
                                        cycle
cover_full_record_freed       reconfig  An entry of a full record freed by the    ``agr_tb_ctrl record_full``               2
                                        acknowledgments of its ports
cover_lookup_seen             reconfig  A resend that missed the record found in  ``agr_tb_ctrl resend_freed``              18
                                        the link map and acknowledged
cover_lookup_new              reconfig  A resend that missed the record and the   ``agr_tb_ctrl resend_new``                9
                                        link map, recorded as new
cover_lookup_refused          reconfig  A resend refused because its port's       ``agr_tb_ctrl resend_slot``               2
                                        lookup slot was occupied
cover_pending_raised          reconfig  A table begin raising the pending epoch   ``agr_tb_ctrl begin_raise``               44
                                        with no window open
cover_op_waits_sweep          map       A controller operation waiting for a      ``agr_tb_ctrl resend_slot``               1146
                                        commit sweep
cover_apb_beside_op           map       A register field access issued ahead of   ``agr_tb_ctrl map_apb``                   4
                                        a waiting controller operation
cover_commit_sweep_done       map       The last row of a commit sweep written    ``agr_tb_pair tables``                    184
cover_start_refused_busy      table     A start refused because a computation     ``agr_tb_compute refused``                5
                                        runs
cover_start_refused_epoch     table     A start refused for its epoch             ``agr_tb_compute refused``                10
cover_restart_in_copy         table     A late notice restarting a computation    ``agr_tb_compute_ctrl restart``           31
                                        while it copies the map
cover_restart_while_ready     table     A late notice restarting a computation    ``agr_tb_compute commit_restart``         27
                                        whose bank is ready
cover_root_moved              table     A computation rooted at a node other      ``agr_tb_compute isolated_root``          15
                                        than node 0
cover_unreached_source        table     This node outside the tree of the root,   ``agr_tb_compute isolated_root``          38
                                        so two passes are skipped
cover_longest_run             table     A computation of the whole 16x16x16       ``agr_tb_compute full_size``              4
                                        torus
cover_ram_used                table     The traversal queue spilling into its     ``agr_tb_compute commit_restart``         30589
                                        RAM
cover_read_beside_op          map       A row read of the compute unit waiting    ``agr_tb_compute notice_busy``            16
                                        beside a controller operation
============================  ========  ========================================  ========================================  ======

The hits of the table compute unit's points are those of the ``.ci/run`` of
this release, and the other rows give the run of the link map tree.

``cover_both_ends_declared`` counts a new notice from the far end of a port
that the node has already declared itself, carrying the epoch of the node's own
notice. That is what each end sees when both ends declare in one cycle
(``agr_tb_pair cut_epoch``), and also when the far end declares a few cycles
later, before the first notice reaches it. The point was narrowed to this form
after the full run, so its hits in the table are from ``dv/coverage/run.sh``
over four pair tests (``cut_epoch`` with both seeds, ``fault_declare`` and
``retrain``). ``cover_eject_wait`` counts the
cycles of a waiting head in a register of the assertion section.
``cover_escape_port_down`` counts a routed escape head in the cycle its port is
down, whether the allocator or the input drains it, because the allocator
drains it in that same cycle whenever output 7 is free.

Control flits are taken by the controller on arrival and never occupy a buffer
slot, so an input buffer holds at most 46 data flits and its full point counts
every data slot in use. A point for a control request waiting behind another
input was dropped, because only the controller issues control requests.

Gate-level simulation
---------------------

``make gatesim`` runs the lines of ``dv/gate/gate.list`` against the netlist
that ``make synth`` writes (``build/synth/agr_router.v``). It is the full-size
router at its default parameters in 659,854 standard cells, 110,189 of them
registers, and 104 RAM macros, with every laid-out unit kept as a module. ``agr_tb_pair`` builds its
routers at the default parameters, so its tests run on that netlist
unchanged. The target runs outside CI, one simulation at a time, after
``make synth``.

The cells run on the PDK's RVT cell models without timing. The RAM macros
(``fakeram7_2048x39``, ``fakeram7_64x256``, ``fakeram7_256x256`` and
``fakeregfile_64x64``) run on behavioural models in
``dv/gate/agr_gate_macros.sv``, with the pins of the macros' LEF and Liberty
views. A read gives its data in the next cycle, and the output is unknown
after every cycle without a read, as the RAM wrappers promise. A write with an
unknown enable or address makes every entry it could reach unknown, and a
register file read of the entry written at the same edge is unknown.

Every register and every RAM entry starts unknown, unlike in ``make test``.
The run fails when the netlist is missing or older than a file of ``rtl`` or
the constraints ``syn/agr_router.sdc``, or when a cell model is missing, and a
macro without a model stops the build.

``dv/gate/agr_gate_x_check.sv`` is bound into every router of a gate-level
build. From the third rising edge after the first reset begins to the end of
the run, half a cycle after every rising edge, it requires a known value on
each of the control outputs below.

============================  ==================================================
Output                        Checked
============================  ==================================================
``phy_tx_o`` valid            every cycle, on each of the six ports
``phy_tx_o`` control word     while the word is valid, with the returned
                              credits, acknowledgment, sequence number,
                              training state and CRC
``inject_rsp_o.tready``       every cycle
``eject_req_o.tvalid``        every cycle, with ``tlast`` and ``tdest`` while
                              it is high
``ring_req_o`` handshakes     ``aw_valid``, ``w_valid``, ``b_ready``,
                              ``ar_valid`` and ``r_ready`` every cycle, the
                              address channels and ``w.last`` while their
                              valid is high
``apb_rsp_o.pready``          every cycle
``apb_rsp_o.pslverr``         every cycle
``irq_o``                     every cycle
============================  ==================================================

=================  ============================================================
Bench              Tests and contents
=================  ============================================================
agr_gate_reset_tb  ``reset_known``. Idle inputs. The clock runs 4 cycles before
                   reset, where the control outputs must still be unknown, so
                   that a run that does not start unknown fails. Reset is held
                   16 cycles and the outputs are checked for 400 cycles after
                   its release. No handshake, PHY word or interrupt may be
                   seen in reset, a read of ``ID`` must return 0x41475231 and a
                   read of the unmapped address 0xFFF0 must end with
                   ``PSLVERR``.
agr_tb_pair        ``lengths``, ``latency``, ``random``, ``reset_traffic`` and
                   ``drain_reinject``, each on seed 1, with the scoreboard,
                   model, monitors and assertions of ``make test``.
                   ``reset_traffic`` resets a node in mid-traffic, gives it a
                   register read, a link word and an injection beat in the
                   first cycle after the reset ends, checks that the beat is
                   not taken before the node's first commit, commits a first
                   table there and retrains both ends.
                   ``drain_reinject`` drains packets at a link cut, spills
                   them to the ring and reinjects them, as described below.
                   ``compute_traffic`` sets the hardware table source at both
                   routers, starts epoch 0, waits for ``READY``, checks the
                   node count, the signature, the up directions and the pair
                   of the torus against the model, commits and runs traffic
                   both ways.
=================  ============================================================

The pair bench is built with ``AGR_GATE_LEVEL`` defined. Its ``cut_epoch``
and ``loop_cut`` tests look inside the router and fail in such a build.

``drain_reinject`` reads the router only at its ports and registers, so it
runs unchanged on the netlist. Both nodes send packets of 1 to 9 flits to each
other under the static protocol, and both directions of link A lose signal in
a cycle in which each node's PHY monitor shows it inside a packet on that
link. Each end loops back the packets that the far end did not take whole,
and the X input they return to drains them, because their epoch is older than
the pending one. Node 0 spills every drained packet to its ring
(``DRAIN_HIGH_WATER`` = 0) and node 1 keeps them in its drain buffer (2,048).
The manager then writes the C model's tables of epoch 1, without link A, and
commits them, after which the drained packets are reinjected. The register
map has no reinjection counter, so reinjections are counted from the ejected
frames whose routing word carries ``reinjected``. The test fails unless all
of the following hold, besides exactly-once delivery in the scoreboard and the
model.

=====================  ========================================================
When                   Required
=====================  ========================================================
Before the commit      At node 0 the drain buffer is empty and one ring write
                       burst was made per packet that ``DRAINED`` counts. At
                       node 1 ``DRAIN_STATUS`` holds every packet that
                       ``DRAINED`` counts and no burst was made. No read burst
                       was made and ``RING_WRITE_PTR`` counts the bursts.
At the end             ``DRAINED`` is 1 or more at each node. ``DRAIN_STATUS``
                       reads zero, ``RING_READ_PTR`` equals
                       ``RING_WRITE_PTR``, read bursts equal write bursts, and
                       ``RING_LOST`` and ``EVENT_LOST`` are zero.
Event log              One ``DRAIN`` entry per packet that ``DRAINED`` counts,
                       each on the cut port with the window bit (bit 4 of
                       ``INFO``) set. The model accepts each entry's source and
                       destination as a packet it expects.
Ejected frames         Every reinjected frame is ejected after the commit with
                       epoch 1, and the reinjected frames match the drain
                       entries one to one in source, destination and length.
                       Their number equals ``DRAINED`` over both nodes and the
                       model's drain count.
Port counters          ``FLIT_IN`` of port 6 equals the flits of the injected
                       frames plus the drained flits of the node, and
                       ``FLIT_OUT`` of port 7 equals the drained flits.
=====================  ========================================================

At seed 1 one packet is drained at each node, the one at node 0 is spilled and
read back, and both are reinjected and delivered, on the netlist as at RTL,
where the cut falls in the same cycle (282). The test therefore writes and
reads the drain buffer macros, writes and reads the ring over the AXI4
manager and feeds both kinds of drained packet through the reinjection path.
It covers no AXI error, no full buffer or ring and no drain in the ud-sel/fa-sel
protocol at gate level.

The run of ``make gatesim`` on the netlist of ``make synth`` of this release
passed every line, and no control output was unknown in any router cycle
checked. It ran with four threads on a machine shared with other jobs, and
each line's time includes a compile of a few seconds.

=============================  =============  ========
Line                           Cycles/router  Time (s)
=============================  =============  ========
``reset_known 1``              419            2
``lengths 1``                  4,985          12
``latency 1``                  9,342          14
``random 1``                   9,809          24
``reset_traffic 1``            13,506         24
``drain_reinject 1``           10,472         15
``compute_traffic 1``          6,692          12
=============================  =============  ========

On the netlist the zero-load latency was 5 cycles with body flits at one per
cycle (``agr_tb_pair latency``), as at RTL. The other 25 lines of
``agr_tb_pair`` in the regression list, all but ``cut_epoch`` and
``loop_cut``, were also run once with the check bound, outside the target,
on the netlist of the tree before the controller's event queue and the
register block's table path became modules of their own, and passed, with no unknown control output in 319,152
router cycles. In ``drain_reinject 2`` node 0 drains and spills two packets
and node 1 drains one, as at RTL. No timing was simulated.

Layout
------

``make pnr`` lays the router out unit by unit, because the whole design has
about 660,000 cells, far more than one layout run is meant to take. The units
are the thirteen modules of ``PNR_UNITS`` in the ``Makefile``, each an instance
of ``rtl/top/agr_router.sv``. Each is synthesized alone, then placed and routed
by the stock OpenROAD-flow-scripts on ASAP7 from the one configuration
``syn/config.mk`` and the one constraint file ``syn/agr_router.sdc`` that
``make synth`` also reads. ``UNIT`` names the units of a run (``make pnr
UNIT=agr_link``), and every unit is laid out without it. The RAM macros are
placed from the platform's views with a 2 um halo, the design is optimized at
the slow corner (WC) and signed off at WC and at the fast corner (BC). The
routed netlist of every unit is then proved equal to the unit's RTL, with the
macros compared at their pins, and ``syn/pnr_report.py`` builds the table of
the layout reports. A unit passes when every net is routed, the router reports
no DRC violation, setup and hold slack are not negative at either corner, and
the equivalence check passes. The check lets the netlist take any value where
the RTL gives an unknown one: a read past the end of an array that is not a
power of two deep (the 48-entry lists of the input buffer), and the read data
of a RAM in a cycle without a read (in the injection, ejection and drain
units). Everything else is compared exactly. The table of results, with the
tree that each unit was laid out on, is in the README (Layout, unit by unit).

Every unit is laid out at full size, the link layer and the input unit for
port 0, because the other five copies differ only in the port number. Every
module of ``rtl/`` that holds logic lies in at least one unit. The RAM
wrappers lie in each unit that has a RAM, the route compute module in both the
input unit and the injection unit, and the event queue in the input unit and
the ejection unit. The link layer holds the CRC, transmit, receive, recovery
and retry store modules, the input unit the buffer, departure, route, route
compute and deadlock detector modules, the switch both allocators, their
arbiters, the crossbar and the output units, the injection unit its
packetizer, throttle and reinjection modules, the drain unit its buffer, ring,
reinjection and log modules, the controller its record and send modules, the
CSR block the table access, counter and event log modules, and the table
compute unit its traversal engine and queue. The top level itself adds only
wiring and is not laid out, so the wires between units, the floorplan of the
whole router and its clock tree have not been built.

Port budgets
~~~~~~~~~~~~

The router's own ports have a maximum delay of one fifth of the 2.5 ns period
and a minimum of 20 ps. Every input of a layout is driven by a ``BUFx2`` cell
and every output loads 4 fF, about one buffer and 20 um of wire. The ports
between units keep the 20 ps minimum, and take their maximum delays from the
synthesized router. Every port of a unit faces a register of a neighbouring
unit on the same clock tree, so in layout the port delays count from the
clock at one register of the unit itself, and each corner times them with its
own tree. Synthesis and the budget step, which have no tree, give them against
a virtual clock.

``make synth`` keeps the ports of every unit as written and writes the
budgets with ``make budgets``, which times that netlist flat by its cells and
pin loads, without wires. A net that crosses a unit border is charged 50 ps of
wire delay per border, for the port buffer, the driving cell or load and the
wire to the edge of the unit's die, so that a path that enters and leaves a
unit is granted that time at both ends. Each net between units is timed at its
driver and at the loads on the far side. The copies of a unit (the six link
layers and input units) are laid out once, so the nets that meet at one unit
port in any copy form one group, together with every net that shares a unit
port with a net of the group. Each group is granted the time halfway between
its latest arrival and its earliest required time. The driving unit must have
the output valid at the grant (output delay: period less setup uncertainty
less grant) and the reading unit counts from it (input delay: the grant), so
the two delays of each crossing sum to 2,450 ps, and a path that enters and
leaves a unit keeps at least its own delay and both allowances. A group that a
router input drives is granted its arrival and one that reaches a router
output its required time, so the router's own port budgets stay whole. The
clock, the reset (whose net has no buffer tree before layout), constants and
pins that nothing on the far side reads keep the router's budgets.

A check that cannot run stops the flow: the budget step stops on a unit
without an instance, a module that is no unit, a net with two drivers and a
unit none of whose ports beside the clock and reset could be timed, the
constraints stop on a budget for a port that the unit does not have, and a
unit's synthesis stops when it could not read a constraint. The budgets
depend on the synthesized router of the same tree, so ``make pnr`` synthesizes
the router first when its netlist is missing, and the budget step stops when
the netlist is older than a file of ``rtl/`` or the constraints.

The reset is timed from clock tree synthesis on, once the placement has
buffered it. Hold is repaired with a 20 ps margin over the estimated wires
(50 ps in the drain unit and the table manager, none in the ejection unit,
whose repair would otherwise run out of buffers). The slacks of the table
include the buffers that the layout adds at the ports, in the clock tree and
for hold.

Continuous integration
----------------------

``.ci/run`` installs its packages and runs ``make lint``, ``make elab``,
``make test``, ``make mutants``, ``make coverage`` and ``make formal`` in that
order. It is meant to take about half an hour on eight cores, and its
processor time must let a two-core machine finish well within CI's limit of
two hours, which is about 150 processor minutes for the whole run.

Most of that time is spent in the 32-router network bench. One of its lines
takes about 19 s of processor time to build and start, and then about 80 ms
for every cycle of the network, so ``commit_drain`` (2,541 cycles, 768
packets) takes 180 to 230 s. Its memory is 0.9 GB once the network is built
and out of reset, and grows steadily with the simulated cycles to 4.8 to
5.3 GB at the end, the same in every start-state form tried, while the pair
bench grows from 0.5 to 0.9 GB over its 8,700 cycles. The bench's own records
are far smaller (768 packets in the scoreboard, 32 heads per channel in each
link monitor, and departure and head traces only in the tests that check
them). The growth and most of the time come from the router's assertions. In a run without them, made once to find their cost and never in
CI, ``commit_drain`` took 58 s and 1.2 GB, and ``agr_tb_pair credit_exhaustion``
took 15 s and 0.43 GB against 24 to 27 s and 0.73 to 0.77 GB. Every assertion
stays on, so no change to the bench was found that would let more network
lines run at once. In the pair bench, a scratch copy without the concurrent
properties of the link map and the controller (119 of the router's 356) took
0.22 GB less, nearly all of the 0.24 GB that every concurrent property held,
and the immediate assertions held most of the rest. Single properties were
not measured.

Every line builds its own bench. The simulator keeps no build of a design
with C code or a two-state part, and every bench has both. A batch of runs
compiles each row again when the design holds C code, and four lines of
``agr_tb_single`` took 60 s of processor time in one batch against 52 s as
separate runs.

The random start state is the two-state form, drawn from the seed of each
line (``tools/tools.mk``). Starting the registers from random values of the
sequential tables instead fails the arbiters' assertions at time zero, before
the reset, and took more processor time. The faster two-state forms saved no
more than the spread between repeated runs, so they were not taken, and
neither was a single build thread.

The table gives the processor time (user and system) that was measured for
each change. The machine was shared, at load averages of about 15 to 65, so
only figures of the same row compare, and the whole run was not repeated.

=================  ==============================================  ==============  ===================
Target             Run                                             Before (s)      After or tried (s)
=================  ==============================================  ==============  ===================
``make test``      ``agr_tb_net commit_drain 1`` on the            190, 208        231, 199
                   simulator's own thread count, tried on one
                   thread
``make test``      the same on one thread, tried with the faster   231, 199        191, 200
                   two-state forms
``make test``      the same on one thread, tried with one build    199             181
                   thread
``make test``      the same on one thread, tried with random       231             348, fails at
                   register values instead of the two-state part                   time zero
``make test``      ``agr_tb_net link_fault 7`` and ``8``           735             0, moved to
                   (last CI run)                                                   ``make regress-net``
``make mutants``   every row, two at a time                        1,491, one      892, 36 killed,
                                                                   time-out        2 proved equal,
                                                                                   2 waived
``make mutants``   row 35, ``agr_tb_ctrl map_notices 1``           226, time-out   9, killed
``make formal``    ``agr_record`` with bitwuzla, tried with yices  137             more than 190,
                                                                                   stopped
``make formal``    ``agr_switch`` with yices, then bitwuzla        144             114
=================  ==============================================  ==============  ===================

A network line on one thread took as much processor and wall time as on the
simulator's own thread count (119 s and 123 s of wall time on a lighter load),
because the simulator keeps a second thread busy either way, so every line
runs on one thread. A mutant whose assertion fails in every cycle ran to the
wall-clock limit and counted as a time-out, and the run now stops at the
twentieth error. The two proof rows start first, because they are the
longest.

On release 1.2.0 (commit 8eaaab6), ``.ci/run`` in a clean clone with an empty
``HOME`` on eight cores, with nothing else running, passed in 47 minutes:
``make lint`` and ``make elab`` 21 s, ``make test`` 23 minutes, ``make
mutants`` 76 s, ``make coverage`` 19 minutes and ``make formal`` 2.5 minutes.
The machine spent about 305 processor minutes on the run. ``make test`` used
180 of them, 146 in the 36 lines of the 32-router network bench, 15 in
``agr_tb_single`` and 7 each in ``agr_tb_ctrl`` and ``agr_tb_pair``. The tree
before this release's last bench changes (commit 29c31d2) passed in 42.5
minutes in the same way, with ``make test`` at 20 minutes and 154 processor
minutes. The earlier figures of this section were taken at load averages of
15 to 65 and are two to three times as long.

The same run on two cores of that machine (``taskset -c 0,1``, where ``nproc``
gives 2) was stopped after 46 minutes in ``make test``, with 286 of its 321
lines done in 79 processor minutes: 29 of the 36 lines of the 32-router bench
in 3,038 s, none of the 9-router lines, 79 of the 102 single-router lines,
and every line of the other benches. A 32-router line took about 105 s of
processor time there against about 245 s on eight cores, where each line's
second simulator thread competes with the lines beside it. The estimate for
the whole run on two cores is somewhat over two hours, with ``make test``
at a little over an hour and ``make coverage``, whose Verilator builds take
most of its time, next.

A 32-router line spends most of its processor time in the router's
assertions. ``agr_tb_net link_fault 2`` took 30 s of wall time and 121 s of
processor time, and 6 s and 23 s in a run told to drop every assertion, made
only to find their cost. Its compile and start take 7.6 s of processor time
with the assertions and 2 s without, so the cost is in the run. Pinned to one
core, the same line took 103 s of wall time and 103 s of processor time, so
the simulator's second thread saves wall time at about 1.5 times the
processor time. In ``agr_tb_net uniform 1`` (112 s with every assertion and
18 s with none) scratch copies whose ``SYNTHESIS``-guarded checks were
removed from one group of units took 84 s (controller), 106 to 138 s (link
layer, input unit, link map and table units, drain with injection and CSR,
and the small units) and 109 s (every unit but the controller), and copies
that kept only the route compute unit's or only the deadlock detector's
checks took 79 s and 85 s. No small set of assertions holds the cost, so no
assertion was rewritten. Four-state simulation of the network bench fails the
arbiters' assertions at time zero, before the reset.

Not yet run
-----------

The router has not been laid out as a whole, so the wires between units and
the whole clock tree are untimed. No DRC or LVS beyond the router's own check
has been run on the unit layouts, because the platform has no sign-off deck.
