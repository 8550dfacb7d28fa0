Architecture
============

agadir-rtr is the router and network interface of one node of a 3D torus. An
8x8 crossbar of 256-bit flits joins six torus ports, the node's injection and
ejection interfaces and an internal service port. The block runs on one core
clock of 400 MHz in ASAP7 and implements the Detour-UD scheme of "Performance
Evaluation of Dynamic Network Reconfiguration using Detour-UD Routing"
(sections 2 and 3): adaptive virtual channels without routing restriction, one
up*/down* escape channel that a packet enters after a blocked-packet time-out
and never leaves, drain flags in the routing tables, a table version in every
header, and four reconfiguration protocols selected at run time.

The port-level behaviour is specified in ``doc/interface.rst``. This chapter
describes how the block is built.

Ports and virtual channels
--------------------------

==========  ===========================================  ==========================================
Port        Input side                                   Output side
==========  ===========================================  ==========================================
0 to 5      X+, X-, Y+, Y-, Z+, Z- link receive and      output unit and link transmit
            input unit
6           injection unit (new and reinjected packets)  ejection unit
7           reconfiguration controller                   drain unit
==========  ===========================================  ==========================================

A torus link carries five virtual channels: channel 0 for control packets,
channel 1 for escape packets and channels 2 to 4 for adaptive packets. Ports 6
and 7 have a single channel in each direction. Both ports of a dimension of
size one are disabled.

Packets and flits
-----------------

A packet is a head flit followed by up to eight body flits, the last flit
being the tail. The head flit carries a 192-bit user header above the 64-bit
routing word, so a packet holds up to 256 bytes of payload. The routing word
holds the destination and source node (x, y and z in 4 bits each), the length
in flits, a 2-bit epoch, a 3-bit misroute count and the escape, phase and
reinjected bits. Inside the router a flit also carries its type, its virtual
channel and a poison bit. A poisoned packet is never delivered. It is
discarded, counted and logged with its header wherever it leaves the network.

Node identifiers are ``{z, y, x}``, so the 4,096-entry routing table is
indexed by the destination directly. The torus size and the node's own
coordinates are registers.

Pipeline
--------

=====  ==============  ==================================================================
Cycle  Stage           Work
=====  ==============  ==================================================================
0      link receive    CRC-32 and sequence check, credit and acknowledgment decode,
                       table read issued from the head flit's routing word
1      router 1        buffer write, route compute with the table entry
2      router 2        speculative separable VC and switch allocation
3      router 3        buffer read, header rewrite, crossbar into the output register
4      link transmit   sequence number, CRC-32, retry-store write, framing
5                      head flit on the transmit interface
=====  ==============  ==================================================================

A head flit therefore leaves the next port 5 cycles after it arrives, 3 of them
in the router, and body flits follow at one per cycle because a packet that
holds its output channel only needs switch allocation. Allocation is the
tightest stage. Per-output credit rankings, shared-occupancy sums, send
permissions and each channel's head-slot pointer are kept in registers that
are updated every cycle, so stage 2 selects by mask and compares nothing wide.
A stage that misses timing moves logic into its neighbours, never into a new
stage.

Link layer
----------

The PHY interface carries one 256-bit flit and a link control word per cycle
in each direction. The control word holds the word kind (data or idle), the
sequence number, channel, flit type and poison bit of the flit, the cumulative
acknowledgment, a replay request, cumulative freed-flit counters of all five
channels, the training state and a CRC-32 over the flit and the rest of the
word.

The transmitter numbers every data flit and keeps it in a 128-entry retry store
(two one-port 64x256 RAMs) until the tail of its packet is acknowledged. A
sequence-to-entry map lets the store replay in sequence order from the oldest
unacknowledged flit on a replay request or an acknowledgment time-out. Each
channel has 9 entries reserved so that it can always hold one whole packet, and
an output channel is offered to a new packet only when the store can take the
whole packet. New flits wait during a replay, and a small skid buffer covers
the flits already granted when the link's ready falls.

The receiver accepts only the expected sequence number with a good CRC, drops
everything else and requests one replay per error episode. Credits travel as
cumulative counters in every control word, so a corrupted word delays credits
but never loses one. An idle word is sent when credits or acknowledgments have
changed or the heartbeat interval has passed.

A link is declared down on loss of signal from the PHY, when no good word
arrives within the link-down time-out, after a programmed number of replays
without progress, when the far end reports its own end down in the training
field, or when software clears the link's enable bit. It stays down until software retrains it. Retraining resets
sequence numbers and credits at both ends and completes only when the
receiving input unit and the retry store at each end are empty.

Input unit and credits
----------------------

Each torus input has a 48-flit buffer shared by its five channels, with 2
flits reserved per channel and 38 shared. Both ends of a link track the
occupancy of every channel. A flit may be sent on channel v when v holds fewer
than 2 flits, or when the shared flits in use (the sum over channels of
occupancy above 2) are fewer than 38 for the control and escape channels and
fewer than 29 for an adaptive channel. The last 9 shared slots, one whole
packet, are thereby kept for the escape channel. Without them, adaptive flits
that wait downstream can fill the shared part and hold every escape channel
behind them to its 2 reserved slots, which after a wide fault leaves the pod
draining at the escape channel's credit rate. The credit loop from upstream
switch allocation to a usable returned credit is 2L + 9 cycles for a PHY
latency of L cycles. An adaptive channel alone has 31 slots, which cover the
24-cycle loop and so allow L up to 7 at a flit per cycle. An escape channel
behind a shared part that adaptive flits have filled still has 11 slots, so it
sends 11 flits in each credit loop rather than 2.

The buffer is a linked-list queue per channel over a 1R1W RAM with one write
and one read per cycle. The route of every head is computed as the head is
written and stored beside it in flip-flops (38 bits: the route, a stale bit,
the phase and the destination), then loaded into the channel's route register
when the head reaches the front, because a channel can hold several packets.
Each channel is idle, routed and waiting, active with an output channel, or
waiting for its table entry to be read again after a commit.

Route compute
-------------

Route compute runs in router stage 1 for every head flit. It decides whether
the packet is ejected here, and otherwise produces a mask of minimal adaptive
ports, a mask of non-minimal ports, the escape port from the routing table, and
a drain or discard decision. Ring distance counts the wraparound link, and a
distance of exactly half a ring makes both directions minimal. Ports whose link
is down are removed. The allocator masks every stored candidate set with the
live ports again in every cycle, so a head routed before a link failed is never
granted a channel on it. Non-minimal ports exclude the arrival port and are
offered only while the misroute count is below the programmed limit (0 to 7).
Each non-minimal hop increments the count, which saturates.

Routing tables
--------------

Each torus input and the injection input hold two banks of 4,096 entries, each
bank a 2048x39 one-port RAM holding two 10-bit entries per word (19 bits of
the word are unused). An entry holds the
up-phase next port, the down-phase next port or none, a reachable bit, a drain
flag and parity. Per bank the table manager keeps the epoch, the direction (up
or down) of each of the node's six output channels in that version, and a
state: idle, writing, ready or active. Software over APB, or the table compute
unit through a second writer port, writes the inactive bank, broadcast to all
seven copies, and it is never read for routing while it is being written.

The drain flag is computed as each entry is written. It is set when the
entry's up-phase port was a down channel in the active version and is an up
channel in the new one, as in section 2.3 of the reference paper. The first
table after reset carries no drain flags. Epoch numbers are never skipped. Writing a bank
can only begin with the active epoch plus one (modulo 4), or with any epoch
before the first commit. A commit names an epoch, is refused unless the other
bank is ready with that epoch, and swaps the active bank for every copy in one
cycle. A head keeps the bank and epoch it was routed with,
so the swap takes effect at packet boundaries. Escape heads that hold no output
channel at the swap are routed again under the new table. Their routes still
come from the old bank in the swap cycle, so neither they nor escape entries
make a request in that cycle.

An escape packet is routed with the table of its own epoch when a bank holds
that epoch and is active or ready. When its epoch is exactly one behind the
active one, it is drained if the active entry's drain flag is set, or if it is in the
down phase and the entry has no down-phase port. Otherwise its epoch is
rewritten to the active one and it continues in the same phase. Any other
epoch is drained and logged, and a packet whose destination is unreachable
under its table is discarded and logged.

Table compute unit
------------------

With ``TABLE_SOURCE`` set to hardware, the table compute unit builds the
writing bank from the link map. Its control (``agr_table_compute``) checks a
start against the bank states, begins the bank in the same cycle, waits for
any sweep of the map, and then copies the map: it reads every row of the
programmed torus through the map's row port, one row per cycle when the map
has a free slot (controller operations and row reads take turns), turns each
row into a six-bit live mask for the epoch, folds the masks into the CRC-32
signature six bits a cycle, and takes the first row with a live port as the
root. The traversal engine (``agr_table_traverse``) then runs the three
breadth-first passes and returns entry pairs, which the control writes through
the table manager's second writer port after this node's up directions. A map
write of the held epoch or an older one, seen on the controller's operation
port, aborts the engine and begins the bank again one cycle later.

The engine issues one state a cycle at most, from the start of a pass or the
head of its queue. The state's six neighbours are computed and their visit
bits read in the next stage, and the state is decided in the third, with the
marks of the state ahead forwarded. The visit bits are three flops per node,
in rows of 16 x positions: the first pass keeps a reached bit and the level
modulo 3, which is enough to orient a link because neighbouring levels differ
by at most one, and the node's up directions are written when it leaves the
queue. The two level bits then mark the second pass's up and down states, and
are merged in one cycle into a reach bit at the end of that pass, which frees
one bit for the third pass. Everything read once per state lives in one-port
RAMs used one phase at a time.

.. list-table:: RAMs of the traversal engine
   :header-rows: 1

   * - RAM
     - Size
     - Written
     - Read
   * - live masks
     - 4,096 x 6
     - during the copy
     - first pass
   * - live masks and up directions
     - 4,096 x 12
     - first pass
     - second and third passes
   * - labels (up and down, even and odd node)
     - 4 of 2,048 x 3
     - when a node's first state of the pass leaves the queue
     - result reads
   * - queue
     - 4,096 words of two 17-bit states
     - from a 32-entry tail buffer, two states a word
     - into an 8-entry head buffer

A state is issued only while the tail buffer has room for six pushes from it
and from every state ahead of it, so the decision never stalls, and the queue
RAM is bypassed while it is empty. The queue holds the 2N states of the
second pass. When this node is not reached by the first pass, the second and
third passes are skipped. The engine returns one pair a cycle, two cycles
after the request. At 16x16x16 the unit takes about 14,900 cycles, of which
the copy is 4,100 and the passes about 8,900, against a budget of 66,048.

Allocators, crossbar and output units
-------------------------------------

VC and switch allocation run in parallel in one stage and are separable, input
first. A head requests an output channel and, speculatively, the switch.
Speculative switch requests lose to packets that already hold an output
channel. The order at every arbiter is control flits, flits from port 7,
escape-entry requests, packets that hold an output channel, then speculative
heads, with round robin inside each class. A free escape output channel
alternates its grant between heads already on the escape channel and new
escape entries, so a stream of entries cannot starve an escape packet, which
has no timer. An adaptive head prefers a minimal
port, chooses among candidates by free downstream credits, and takes a
non-minimal port only when no minimal port has a free adaptive channel.

The crossbar is 8x8 by 256 bits and can send one input to several outputs in
the same cycle, which the flood of control packets uses. Each torus output
unit keeps the state of its five downstream channels (free or held by one input
channel), their occupancy counters and the link's ready.

The path from the output channel state through both arbiters into the input
channel state is among the longest of the design. Each output unit therefore
also keeps a channel's free flag and credit check as one register, so the
allocators start from a single flop per channel and the link's ready. The grant
is known last in the cycle. The output units work out their next state for
every channel that a send could name, and the injection unit forms its buffer
counts and blocked-timer expiry without the grant, so the grant only selects a
result. In the input unit the valid flag of the grant drives only the fields
that a pop changes. The route of the entry behind the front is loaded without
the grant, and an entry that a pop leaves behind the front takes its route from
the buffer's store in the next cycle. The output of a routed head, and the head
fields of the departure record, are picked by the granted channel alone,
because they are read only once the grant has stood. None of this adds a
cycle. The slack of the full-size design is measured by ``make synth``.

Escape entry and deadlock detection
-----------------------------------

Every adaptive channel of a torus input and of the injection input has a
blocked timer. It counts cycles in which its head is routed to torus ports and
gets no output channel, and it clears when the packet advances. Heads routed to
ejection or drain never time out, because those outputs always sink. Outside a
reconfiguration window a timed-out packet enters escape: its request changes to
the escape channel at the active table's port, its escape bit is set, its epoch
becomes the active one, and it never leaves the escape channel again. An
escape-entry request is not speculative and crosses the crossbar within 4
cycles of the later of time-out and the escape channel being free with credit.

Reconfiguration
---------------

A window opens at a node when a fault is declared there or when it first
receives a notice of a newer epoch, and it closes at the commit of its newest
pending epoch. The protocol register, or in its automatic setting the protocol
selector described below, selects the behaviour in the window:

===============  =======================  ==================================  ==============================
Protocol         New injection            Adaptive packet at time-out         Escape packets
===============  =======================  ==================================  ==============================
static           stopped                  drained                             drained
ud-sel           continues                waits, enters escape after commit   drained when blocked by a fault
                                                                              or flagged after commit
ud-sel/throttle  token-bucket throttled   as ud-sel                           as ud-sel
ud-sel/fa-sel    continues                drained                             as ud-sel
===============  =======================  ==================================  ==============================

Control packets are single flits on channel 0: a fault notice (epoch, origin
node and port, fault kind, and the last sequence number the origin accepted on
the failed link) and an acknowledgment. Every distinct notice is flooded to
every node and acknowledged hop by hop, and the controller resends to a port
that has not acknowledged within the resend time-out.

The controller takes the control flits of the six torus inputs in stage 1 and
deduplicates notices against a 32-entry record of keys (epoch, origin node,
origin port) with one queued and one expected bit per port. The record holds
the notices still being sent, and an entry is freed once every port it was
queued to has acknowledged it or gone down and both of its writes into the
link map are done. The link map holds the fault state of the pod, so a resend
that misses the record (a bit in the notice marks it) is looked up there
through one lookup slot per port, while a first copy that misses is new. Only
a resend can arrive after its entry was freed, because a neighbour sends its
first copy of a notice before its acknowledgment of ours. A new notice is
written into the record in stage 1, and the controller registers its request
to input 7 for stage 2, so a forwarded notice leaves in the same 5 cycles as a
data head and the crossbar multicasts it to every port it is queued for. A
request names only the ports that had channel-0 credit when it was chosen, and
it reaches the allocator from registers, because every output arbiter waits on
input 7. A port that has lost its credit by the allocation cycle leaves the
request and has its notice queued again in the record, and the request is
granted on the other ports one cycle later, so a neighbour that returns no
credit holds up only its own port. Acknowledgments owed wait in a short queue
per port and go after every queued notice. The record registers the rank of the
free entry that each granted notice will take together with the grant, so the
write one cycle later starts at registers, and the controller reports in
``FLOOD_BUSY`` whether it still has a notice to send or to see acknowledged.
The reported pending epoch and the one after it, which the node's own next
notice takes, are chosen among the registered pending and raised epochs and
the active epoch and not computed from their distance, because the record and
the deferral queue look up the declared key in the same cycle.
The module is split into the arrival and declaration logic (``agr_reconfig``),
the pending epoch, its raise by a table begin and the window
(``agr_reconfig_epoch``), the record (``agr_reconfig_record``), the map side
with the picking of map writes, the operations in flight and the lookup slots
(``agr_reconfig_map``), the sending side with the acknowledgment queues and
resend timers (``agr_reconfig_send``), and the eight-entry queue that collects
the controller's events, several a cycle, for the event log
(``agr_reconfig_events``).

In the automatic setting of ``PROTOCOL`` the protocol selector
(``agr_proto_select``) chooses each window's protocol. It sits between the
controller and the units that read the window, and replaces only the window's
protocol field, so the torus inputs, their deadlock detectors and the
injection unit are unchanged. From the controller it takes the open flag, the
notices and declarations that the recorded epoch takes in the cycle (one bit
per arrival port and one for the lookup slot, and one for a declaration), and
a flag that the recorded epoch is two or more ahead of the active one. The
link transmitters flag the first transmission of every user flit alongside the
word on ``phy_tx_o``, and with the ejection stream's handshake these seven bits
are registered at the selector's edge before they are summed, so the interface
ports reach one flop. A 16-bit phase counter, compared with a mask built from
the interval exponent, marks the last cycle of each interval. The notice count,
the local and second-epoch flags, the severity and the choice are registered
every cycle and start from zero while no window is open, so the cycle before an
opening computes the opening's choice and the protocol is in force from the
opening without an extra stage. The settings and the load class are held in
registers that follow the register block while no window is open. The
selector's deepest path runs from the registered notices through the epoch compare, a 7-bit count,
two 8-bit compares and the 9-entry policy select into the choice register. A
queue of four choices waits for the event log's holding register.

The link map (``agr_link_map``) has one row per node, with a 30-bit field per
torus port. The link part of a field (down, pending and the 8-bit epoch) is
merged by every notice naming the port, and the origin part (origin bit, the
notice's own epoch, fault kind, sequence number and forward-owed bit) is
written only by the notice whose origin is the port. The 180-bit row is kept
in five one-port RAMs of 36 bits behind the RAM wrapper (ten 2048x39 macros at
full size), and every operation reads the whole row, merges it and writes it
back, with the read data registered before the merge. The row written last is
forwarded to the operation that read the same row in the cycle before that
write, so back-to-back read-modify-writes of one row (notice writes, owed
clears, register writes and sweep rows) act in the order taken. Operations of
the controller (field write, lookup, row read and owed clear) complete in order
three cycles after they are taken. A sweep clears every row after reset, one
row per cycle, and at every commit a sweep reads and writes every row of the
programmed torus at two cycles a row, clearing the pending bits of the
committed epoch. The sweep and the table compute unit step through the torus
with one package function. Register accesses go ahead of controller
operations, and neither is taken during a sweep.

When a link goes down, the input unit at each end closes every open worm of
that port with a poisoned tail. The transmitter keeps its retry store. When the
far end's notice arrives, stored packets whose tail the far end accepted are
freed and the others are looped back whole into the same port's input unit and
routed again, so a link fault under load delivers every packet intact exactly
once. Without a notice within the recovery time-out, the far node is taken as
failed, and stored packets whose head was sent are discarded and logged while
the others are looped back.

Recovery sits in the link layer (``agr_link_recovery``). Once the notice or
the time-out has decided, it scans the store in sequence order from its oldest
flit, reading each stored flit once through the store's RAM port and freeing
its entry. A looped-back flit enters the receive path's output register and
table lookahead in place of an accepted flit, which the link never has while
recovering, so the input unit is unchanged. The link counts the input's
occupancy from the flits it delivers and the slots the input reports freed,
and holds the scan while the next flit would break the send rule.

Injection, ejection and drain
-----------------------------

The injection unit takes one AXI4-Stream frame per packet, stores the whole
packet before its head is offered to the allocator, drops frames longer than
9 beats or addressed outside the programmed torus, fills the routing word and stamps the active
epoch. It has its own table copy, route compute and blocked timer. A static
window stops new frames at the stream and a ud-sel/throttle window meters them
with a token bucket (``agr_inject_throttle``). Drained packets are stored whole
in a 16-flit reinjection buffer between windows and take turns with new packets
at packet boundaries (``agr_inject_reinject``). The new-packet buffer and the
reinjection buffer share one packet queue design (``agr_inject_packets``),
which keeps the destination, source and length of every whole packet until it
is routed. The injection input never
drains: a head that would be drained there keeps bidding for its adaptive
ports until it advances or the next commit routes it again, so a full drain
buffer can never block reinjection. The ejection unit presents
packets on AXI4-Stream out through a FIFO whose space is the eject channel's
credit, and holds each packet until its tail has arrived so that a poisoned
packet is discarded whole.

The drain unit (``rtl/drain``) takes output 7. Flits of discarded packets are
dropped as they arrive. Drained flits pass a 32-flit staging queue, whose free
slots are the drain channel's credit, into a 96 KB buffer of twelve 256x256
one-port macros in two banks interleaved by flit. A descriptor queue keeps the
length of every whole packet in arrival order. A read and a write that meet on
one bank are resolved on the write side by a skid of two flits. The read is
performed and the write waits in the skid, after which the two streams
alternate banks. In a cycle without a read the oldest waiting write and the
next one are written together, one to each bank, so the skid empties at every
gap in the read stream and the write stream loses no cycle when the reads
resume. The buffer takes a write whenever the skid has a free entry, which
keeps the read arbitration out of the staging queue's timing path. The second
entry is needed only when a write waits more than one cycle, as when two reads
in a row take its bank.
Up to two tails can be written in one cycle, and a packet becomes ready for
spill or reinjection when its tail is written. Spill and reinjection share the
read port round robin, flit by flit. Above the high-water mark the oldest packets
are written to 512-byte slots of a ring in node memory through the 256-bit
AXI4 manager (``agr_drain_ring``), up to four bursts at a time. Buffer space is freed
in start order, and a spilled packet's space only at an OKAY write response,
so a write error leaves the packet in the buffer for reinjection. Reinjection
serves kept packets first, then the buffer, then the ring. A read-back lands in
the reinjection queue (``agr_drain_reinject``) and is shown only once every
beat arrived without error. The unit's events pass through ``agr_drain_log``,
which holds one waiting event of each kind and offers them in turn, each until
the event log takes it.

Registers
---------

An APB4 register block on the core clock holds identity, coordinates and torus
size, protocol and time-outs, link control and status, table programming and
commit, access to the link map, an event log of 64 entries, per-port and per-node counters and a level
interrupt. The C header ``sw/include/agr_regs.h`` gives the map.

The block (``agr_csr``) decodes the address, holds the configuration
registers, the interrupt and the read data multiplexer, and has four
submodules. The table access path (``agr_csr_table``) takes the seven table
registers and the three map registers as one group, and stretches a
``MAP_DATA`` access until the map answers. It presents the writing bank to software, holds the
table strobes and their payload, stretches a ``TABLE_DATA`` read until the
table manager returns the pair, and keeps the outcome of the last begin and
commit. The protocol selector's registers (``agr_csr_select``) hold its
settings, store the interval exponent within 8 to 16 and give the selector's
status word. The counters (``agr_counters``) and the event log
(``agr_event_log``) are the other two.

The event log has a holding register per source and moves one of them into a
64-entry RAM each cycle, round robin, while the RAM has room. Each holding
register gives its source a free flag.

The controller and the protocol selector read the flag in the cycle they offer
an entry, and hand the oldest entry of their queues over only when it is set,
so their holding registers have one slot. Every other source has two. The
inputs, the ejection unit and the drain unit are placed apart from the
register block and register their entries, so they use the flag as the ready
of a valid and ready pair. The flag is set while at most one slot is used, so
it comes straight from a register and still lets one entry per cycle through
while the log serves that source every cycle. The links, the injection unit,
the table manager and the compute unit never wait, and lose an entry only when
both slots are in use. A link spaces the cut entries of its recovery by one
round of the log (20 cycles), so the two slots take its ``LINK_DOWN`` or
``LINK_UP`` beside a cut.

An input keeps its departure entries (``DRAIN``, ``UNREACHABLE``) in a queue of
four (``agr_event_queue``) and its cut worms as one flag per channel, with the
routing word of the cut worm's head copied when the cut falls due, because a
looped-back head can reach the channel before the cut is logged. A departure
goes to the port in the cycle after the head leaves if nothing waits, and the
cuts follow once the queue is empty, lowest channel first. The ejection unit
queues its poison drops in the same module. The drain unit offers its five
waiting kinds in turn. These three units also report the kinds of their
events in the cycle they fall due, and the interrupt status is set from those
reports, so an entry that waits in its unit does not delay its interrupt.

Reset and clocking
------------------

There is one clock and one active-low asynchronous reset, released through a
two-stage synchronizer. No port accepts a transfer while the block is in reset.
A router reset looks like a node fault to the neighbours. A link retrain is a
local reset of one link layer. RAMs and synchronizers sit behind wrappers, and
the RAM wrapper maps every array over 4,096 bits to an ASAP7 macro.
