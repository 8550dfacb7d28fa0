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

``agr_tb_single drain_full_inject`` fills the drain buffer (3,072 flits) with
a two-slot ring full behind it, then puts an unreachable packet and a packet
that times out with its only port full at the injection input. The unreachable
packets must pass output 7 without drain credit, the timed-out packet must
never be drained and must leave once its port frees or after the commit, and
every drained packet must be reinjected and leave once.
``inject_swap_on_timeout`` lands a commit on the expiry cycle of a blocked
timer, and one cycle before it, at the injection input (time-outs 32 and 64)
and at a torus input (``+torus_head``), and requires the new table's escape
port within the escape-entry bound. ``buffer_full`` fills one torus input to
the send rule's limit (46 data flits) and ``control_priority`` forwards a
notice while every output streams body flits. ``agr_tb_pair retrain`` retrains
the far end of each link on its ``LINK_DOWN`` entry, as the manager must.
``eject_backpressure`` requires that exactly ``EjectDepth`` flits enter the
ejection buffer while ``TREADY`` is held low.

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
                           and the epochs go on to e+3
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
                           windows waits for the second commit
=========================  ==================================================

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
machine, which is about 3.4 minutes at three benches at a time. The known
seed 116 of the random test adds 125 to 153 seconds more.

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
through the failed node are excused as in ``node_fault``.

``make test`` runs seeds 1 and 2, and seed 116 marked ``known``.
``make regress-net SEEDS=N FIRST_SEED=S`` writes a list of N seeds from S
(default 20 from 101) into ``build/regress-net`` and runs it two benches at a
time (``NET_JOBS``).

The table lists every run of the random test for this release: seeds 1 and 2 of
``make test`` and 40 seeds of ``make regress-net`` (seeds 101 to 133 and 138 to
144). 41 of 42 passed. Seed 116 failed and stays in the regression list marked
``known``, as described below. The runs were made two at a time on a shared
machine, where one run took between 1.5 and 12 minutes. The rate is in
thousandths of a flit per node and cycle. The reinjections are those seen
between the last commit of the first fault and the second fault, and where
there were none the second fault came 400 cycles after that commit. The drained
count covers the whole run.

====  ========  ========  ====  ================  =======  =======  ============  ======
Seed  Protocol  Time-out  Rate  Faults            Packets  Drained  Reinjections  Result
====  ========  ========  ====  ================  =======  =======  ============  ======
1     static    64        233   one way, link     4362     192      5             pass
2     ud-sel    64        126   node, one way     3287     0        0             pass
101   fa-sel    32        126   node, link        3525     5        0             pass
102   fa-sel    64        221   link, one way     4085     27       3             pass
103   fa-sel    64        186   one way, link     3260     9        2             pass
104   ud-sel    32        193   one way, one way  4077     0        0             pass
105   ud-sel    32        130   link, one way     3034     0        0             pass
106   throttle  32        134   node, one way     3679     0        0             pass
107   fa-sel    32        231   one way, link     4530     15       4             pass
108   static    64        125   one way, one way  2426     186      2             pass
109   ud-sel    64        141   node, one way     3544     0        0             pass
110   static    64        152   link, one way     2987     219      2             pass
111   ud-sel    32        200   node, one way     5260     0        0             pass
112   static    64        166   one way, link     3531     208      5             pass
113   static    32        196   node, link        4576     209      6             pass
114   fa-sel    32        162   link, link        3393     0        0             pass
115   fa-sel    32        214   link, one way     4207     12       1             pass
116   throttle  32        202   node, one way     5329     0        0             fail
117   static    64        166   link, one way     3363     222      6             pass
118   ud-sel    64        230   one way, link     5095     0        0             pass
119   fa-sel    64        126   node, link        3514     2        0             pass
120   ud-sel    64        164   link, one way     3923     0        0             pass
121   fa-sel    64        216   link, one way     4410     20       4             pass
122   ud-sel    64        114   one way, link     2606     0        0             pass
123   fa-sel    64        135   link, one way     3021     1        0             pass
124   throttle  32        118   link, one way     2753     0        0             pass
125   ud-sel    64        241   one way, one way  5170     0        0             pass
126   throttle  64        123   one way, link     2849     0        0             pass
127   fa-sel    32        148   link, one way     3198     8        0             pass
128   throttle  32        241   one way, link     5495     0        0             pass
129   throttle  64        135   link, link        3058     0        0             pass
130   ud-sel    32        240   link, link        5894     0        0             pass
131   static    64        166   link, link        3099     191      5             pass
132   ud-sel    64        121   node, one way     3310     0        0             pass
133   static    64        130   node, one way     3273     203      1             pass
138   static    64        177   one way, link     3259     165      2             pass
139   static    32        217   node, link        5035     176      9             pass
140   fa-sel    64        207   one way, one way  4566     0        0             pass
141   ud-sel    64        194   node, link        5214     0        0             pass
142   ud-sel    32        244   one way, one way  5606     0        0             pass
143   ud-sel    32        218   node, one way     5641     0        0             pass
144   fa-sel    32        201   node, link        5735     9        0             pass
====  ========  ========  ====  ================  =======  =======  ============  ======

Seed 116 (throttle, time-out 32, 202 thousandths) fails against this release.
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
2523 is delivered twice, and 3122 is never delivered.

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
are keyed by epoch, origin node and origin port, and every router keeps its
active and pending epochs, a merge of a fault that would put the pending epoch
three ahead, and the far-end rule. Epoch numbers are compared modulo 256 as the
controller compares them. A manager commits the epochs in order, at every node
before the next epoch begins, so active epochs differ by one across the nodes
during a sweep. It begins a sweep only when every node has declared its own
cut ports and holds every notice of the epoch that can still reach it.

The model checks that every notice reaches both ends of every live link once
the flood is over, that no state with work left is stuck, that no node takes a
newer notice for an old one or an old notice for a newer one, that a pending
epoch is never more than three ahead of its own active epoch, that active
epochs of two nodes are never more than one apart, that a node resends only on
a link with a cut direction, and that the pending epoch never exceeds the
number of faulted links. ``dv/murphi/run_flood.sh`` runs seven scopes, each
stopped after five minutes, on every hardware thread unless ``THREADS`` is set.
The figures below were taken with two threads on a shared machine.

=====================  ===========================================================  =========  =====
Scope                  Faults                                                       States     Time
=====================  ===========================================================  =========  =====
one_fault              one, of every kind, with acknowledgments, wire loss and      29,559     6 s
                       commits
two_faults_no_acks     two, of every kind, with wire loss and commits, without      67,255     16 s
                       acknowledgments
two_faults_far         two, both directions, the second on the opposite link,       1,075,086  199 s
                       without commits
two_faults_near        two, both directions, on neighbouring links, without         1,262,799  299 s
                       commits
two_nodes              two, of every kind including faults outside the pair, with   364,639    37 s
                       commits
commit_sweep           three on a pair, including faults outside it, with commits   273,938    41 s
                       and without acknowledgments
commit_sweep_two_bit   as commit_sweep with a 2-bit comparison, which must fail     12,752     1 s
=====================  ===========================================================  =========  =====

With the 2-bit comparison the model finds the epoch alias of the design
review. Node 0 announces a fault outside the pair with epoch 1, node 1 takes
it and announces one of its own with epoch 2, the sweep of epoch 1 commits
node 0, and node 0 then declares its link to node 1 with epoch 3. Node 1, still
at epoch 0, reads epoch 3 as one behind. The scope keeps that trace and must
fail. With 8-bit numbers no such state is reached. The trace is the
directed test ``agr_tb_ctrl epoch_alias``.

Without the condition on the start of a sweep the model finds two more cases.
A commit at a node that overtakes the far end's notice of the same epoch turns
that notice into an old one, which is only acknowledged, so the node never
gets the far end's sequence number for its failed link and its retry store
waits for the recovery time-out. A notice still in a channel-0 buffer while its
node commits twice arrives two epochs behind. The flood-model findings of the
interface specification hold the rule taken for the manager.
``agr_tb_ctrl window`` checks that an overtaken far-end notice is only
acknowledged and leaves the link up.

The model leaves out retraining, time-out values and the flood-time target,
the record's 32 entries and the removal of keys at a commit (a key once seen
is kept), the queue of 4 owed acknowledgments per port, the multicast through
input 7, the notice fields other than the key, and the data-path recovery. The
two scopes on the ring with two faults leave out commits, with which they
exceed five minutes, and ``commit_sweep`` leaves out acknowledgments. The runs
with acknowledgments leave out one-direction cuts and wire loss combined with a
second fault.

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
router sends against them. Most tests also compare the window with the
``WINDOW`` register and with the controller's ``window`` output, and every
test ends by checking that nothing owed or queued on a live port was left
unsent.

=============  ================================================================
Test           Case
=============  ================================================================
forward        a new notice is acknowledged on its arrival port and sent once
               on every other port, 5 cycles after the receive interface
duplicate      the same notice again, on the same port and on another, is only
               acknowledged
same_cycle     two copies in one cycle, the lower port's copy taken as new
two_origins    notices whose keys differ in the origin, the origin port or the
               epoch alone are all flooded
old_epoch      notices of the active epoch and one behind are only acknowledged
record_full    32 paced notices fill the record, and a 33rd is neither
               recorded nor acknowledged and logs ``NOTICE`` with ``INFO`` 3
resend         a neighbour that does not acknowledge gets the notice again
               after ``RESEND_TIMEOUT``, the others never, and resends stop at
               its acknowledgment
ack_declare    an acknowledgment reaches the receive interface from two
               cycles before to two cycles after its port is declared, and
               is discarded
declare        ``FAULT_DECLARE`` gives a notice of epoch pending + 1 with fault
               3 on every other port, 6 cycles after the strobe
link_down      loss of signal gives a notice with fault 0 and the link's last
               sequence number, 4 cycles after the link goes down
merge          a third declaration joins epoch 2 and logs ``MERGE``
far_end        a notice naming the far end of a live link declares that port
               with the notice's epoch and passes ``last_seq`` to the link
window         the window opens with the latched protocol, stays open at the
               commit of the older of two epochs and closes at the newer, and
               an overtaken far-end notice is only acknowledged
channel_zero   every other channel of an input is full and the neighbour sends
               notices back to back, which arrive at the rate of the two
               reserved slots and are all acknowledged
epoch_alias    with epochs 1 and 2 pending at active epoch 0, a neighbour's
               notice of epoch 3 for the link between them is taken as new and
               declares the link
=============  ================================================================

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
Deadlock detector           2      drawn, all caught
Reconfiguration controller  4      drawn, all caught
==========================  =====  ===========================================

Formal proofs
-------------

``make formal`` runs every SymbiYosys job of ``dv/formal`` through Yosys with
``read_slang``, each against one module at a small size, and fails unless every
job ends in PASS. A harness drives the module through its named ports, models
what the rest of the router guarantees as assumptions, and states its
properties as immediate assertions. Where an induction needs them, the harness
also states invariants on registers inside the module. The RTL is read with
``SYNTHESIS`` defined, so the concurrent assertions of the modules stay out of
the proof. Ownership, counter bounds and control fairness also have concurrent
counterparts in the assertion sections, listed below, which run in every
simulation. Channel order, resent data, exact credit counts and the fairness of
the output and input arbiters need a model of the surrounding traffic, and in
simulation they are checked by the scoreboards of the benches instead.

=======================  ====================  ============================  ===================
Job                      Module and size       Properties                    Kind
=======================  ====================  ============================  ===================
agr_input_buffer_owner   agr_input_buffer,     A slot handed out by the      k-induction,
                         6 slots, 5 channels   free list is never in use.    unbounded
                                               Free slots, slots in use and
                                               the slot being released add
                                               up to the depth.
agr_input_buffer_order   agr_input_buffer,     Every channel reads back its  k-induction,
                         4 slots, 5 channels   flits in arrival order with   unbounded
                                               their own data, through the
                                               buffer's links and RAM, and
                                               ``second_next_o`` gives the
                                               slot behind the front.
agr_retry_store          agr_retry_store,      A push takes an entry not in  bounded, 14 cycles
                         4 entries in two      use. The unacknowledged
                         banks                 window maps to distinct
                                               entries in use. A resent
                                               flit carries the sequence
                                               number, channel and type it
                                               was pushed with.
agr_output_unit_credit   agr_output_unit       Each channel counter equals   k-induction,
                         (torus), 12-flit      the flits held downstream,    unbounded
                         buffer, 2 reserved    so it never goes below zero.
                         per channel           The downstream buffer and
                                               its shared pool never
                                               overflow.
agr_arbiter              agr_prio_arbiter      At most one grant, to the     k-induction,
                         with agr_rr_arbiter,  first class with a request    unbounded
                         8 requesters,         and only to a requester of
                         5 classes             it. A held request waits at
                                               most 7 cycles in which its
                                               class is served.
=======================  ====================  ============================  ===================

Every job passed. The times below were taken on a shared machine under heavy
load, where the whole target took 9 to 13 min of wall time and about 3 min of
processor time. The order job takes most of it, and it ends at 600 s like every
job, so it is the first to fail on an overloaded machine.

=======================  ======  ========
Job                      Result  Time (s)
=======================  ======  ========
agr_arbiter              PASS    104
agr_input_buffer_order   PASS    562
agr_input_buffer_owner   PASS    29
agr_output_unit_credit   PASS    1
agr_retry_store          PASS    53
=======================  ======  ========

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

Slot order and ownership are the hardest part for the solvers, because a proof
must know that the free list holds every free slot exactly once. Both input
buffer jobs state this as an invariant on the free list, and the order job also
states the links, tail and stored data of every queue, so both close by
induction. The retry store job has no such invariants and is bounded. Its depth
of 14 cycles lets an entry be pushed, acknowledged, walked, freed and pushed
again.

The concurrent assertions in the RTL that correspond to these properties are:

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

Coverage
--------

``make coverage`` builds each bench of ``dv/tests/cases/regression.list`` in
Verilator with line and branch coverage and cover properties
(``--coverage-line --coverage-user``), runs every line of the list with its
seed and plusargs, merges the data with ``verilator_coverage``, and reports
line and branch coverage per unit. A unit is a folder of ``rtl``, and the
report takes its files from ``rtl/agr_router.f``, so new units and benches are
picked up without a change. Every register starts from zero, unlike in
``make test``. In Verilator the asynchronous reset can see no falling edge at
time zero, so with random values the first clock edge can come before the reset
takes effect, and the PHY monitors of ``agr_tb_single`` stop on the random word sent
in that cycle. Regression lines are left out by ``dv/coverage/subset.txt``
(lines ``skip BENCH TEST``). It leaves out the network benches, whose builds of
9 and 32 routers would take longer than the whole target and which run the
same RTL as the other benches.

The figures are Verilator's. A line counts as covered when a statement block,
case item or branch that contains it ran, and a branch is each arm of an ``if``
or of a conditional operator. The target is 90% of lines and of branches in
every unit, with every cover point hit. ``make coverage`` passes
``--enforce`` to ``dv/coverage/report.py`` and fails when the whole or a unit
misses the line or branch target. A cover point that is not hit is reported,
and fails the target only with ``--enforce-points``, which CI leaves off. A test that fails under
Verilator is reported and its data is kept. The C++ of the benches is compiled
without optimization (``COVERAGE_OPT`` sets another level), which takes less
than half the processor time of ``-O1``.

In the CI run of a clean clone of this release, over the regression lines of
five benches (the network lines left out), no test failed under Verilator.
The figures per unit were:

========  ===============  ======  ===============  ========
Unit      Lines            Line %  Branches         Branch %
========  ===============  ======  ===============  ========
alloc     242 of 243       99.6    42 of 44         95.5
common    21 of 21         100.0   10 of 10         100.0
csr       395 of 408       96.8    81 of 82         98.8
deadlock  21 of 21         100.0   6 of 6           100.0
drain     429 of 429       100.0   162 of 162       100.0
eject     86 of 86         100.0   28 of 28         100.0
inject    267 of 280       95.4    116 of 122       95.1
input     439 of 439       100.0   123 of 124       99.2
link      666 of 667       99.9    191 of 198       96.5
reconfig  584 of 585       99.8    113 of 118       95.8
route     71 of 74         95.9    21 of 22         95.5
table     111 of 111       100.0   40 of 40         100.0
top       6 of 6           100.0   0 of 0           n/a
xbar      101 of 101       100.0   32 of 32         100.0
All       3439 of 3471     99.1    965 of 988       97.7
========  ===============  ======  ===============  ========

The package has no coverage points. ``make coverage`` writes every point not
hit to ``build/coverage/missed.txt``.

Exclusions are listed in ``dv/coverage/exclusions.tsv`` by file, source text
and kind, each with its reason, and the report counts the points each one
removes.

==============================  ======  ===============================================
Rule                            Points  Reason
==============================  ======  ===============================================
Assertion sections of ``rtl``   22      Checker logic between ```ifndef SYNTHESIS`` and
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

The cover points of the test plan are named cover properties in the assertion
sections, listed in ``dv/coverage/cover_points.tsv``, and counted from the
coverage data, since ``get_coverage()`` gives 0 in Verilator.

=======================  ==========================================  ======
Cover point              Event                                       Hits
=======================  ==========================================  ======
cover_buffer_full        An input buffer with every data slot in     1121
                         use
cover_replay_restart     A replay started while another is still     66
                         being sent
cover_store_held         A flit arriving while the retry store       140
                         holds back a channel
cover_shared_full        An output with its shared credit pool       105266
                         used up
cover_credit_reset_held  A credit reset while flits are counted      7
                         downstream
=======================  ==========================================  ======

Control flits are taken by the controller on arrival and never occupy a buffer
slot, so an input buffer holds at most 46 data flits and its full point counts
every data slot in use. A point for a control request waiting behind another
input was dropped, because only the controller issues control requests.

Not yet run
-----------

The layout flow has not been set up.
