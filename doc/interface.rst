Interface specification
=======================

agadir-rtr is the router of one node of a 3D-torus fabric of up to 16x16x16
nodes. The block ``agr_router`` has six torus ports (X+, X-, Y+, Y-, Z+ and
Z-), each a 256-bit PHY flit interface with a link control word beside the
flit, an AXI4-Stream pair towards the node for injection and ejection, an AXI4
manager towards node memory for the drain ring, an APB4 register port and one
interrupt. It implements the Detour-UD scheme of "Performance Evaluation of
Dynamic Network Reconfiguration using Detour-UD Routing" (sections 2 and 3).

Internal structure is described in ``doc/architecture.rst``.

Ports
-----

.. list-table:: Ports of ``agr_router``
   :header-rows: 1
   :widths: 18 8 14 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - core clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``phy_tx_o``
     - out
     - 6 x 355
     - PHY word sent on torus port p (``agr_phy_req_t``)
   * - ``phy_rx_i``
     - in
     - 6 x 356
     - PHY word received on torus port p, and loss of signal in bit 355
       (``agr_phy_rsp_t``)
   * - ``inject_req_i``
     - in
     - 270
     - injection stream, ``TVALID``, ``TDATA``, ``TLAST`` and ``TDEST``
       (``agr_axis_req_t``)
   * - ``inject_rsp_o``
     - out
     - 1
     - injection stream ``TREADY`` (``agr_axis_rsp_t``)
   * - ``eject_req_o``
     - out
     - 270
     - ejection stream, same fields as the injection stream
   * - ``eject_rsp_i``
     - in
     - 1
     - ejection stream ``TREADY``
   * - ``ring_req_o``
     - out
     - 438
     - AXI4 manager requests, channels AW, W, AR and the B and R ready
       (``agr_axi_req_t``)
   * - ``ring_rsp_i``
     - in
     - 274
     - AXI4 manager responses, channels B, R and the AW, W and AR ready
       (``agr_axi_rsp_t``)
   * - ``apb_req_i``
     - in
     - 58
     - APB4 request, 16-bit address, 32-bit data (``agr_apb_req_t``)
   * - ``apb_rsp_o``
     - out
     - 34
     - APB4 response, ``PREADY``, ``PRDATA`` and ``PSLVERR``
       (``agr_apb_rsp_t``)
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, active high

Torus port p is numbered as in ``agr_port_e``: 0 X+, 1 X-, 2 Y+, 3 Y-, 4 Z+,
5 Z-. Port 6 is the node port (injection and ejection) and port 7 the service
port (drain channel and reconfiguration controller). The port number also
selects the element of ``phy_tx_o`` and ``phy_rx_i`` and the bit of every
per-port register field. The opposite of port p is p with bit 0 inverted.

The request and response structs are type parameters of the block, and the
sizes of one build are fields of the configuration struct ``Cfg``
(``agr_cfg_t``). Every figure in this specification is that of the default
configuration ``AgrDefaultCfg``.

.. list-table:: Default configuration
   :header-rows: 1

   * - Field
     - Value
     - Meaning
   * - ``BufDepth``
     - 48
     - flits of the input buffer of a torus port
   * - ``BufReserved``
     - 2
     - flits reserved per channel in that buffer
   * - ``BufEscapeShare``
     - 9
     - shared flits of that buffer that only channels 0 and 1 may take, one
       whole packet
   * - ``RetryDepth``
     - 128
     - entries of the retry store of a torus port
   * - ``RetryReserved``
     - 9
     - entries reserved per channel in the retry store
   * - ``SkidDepth``
     - 4
     - flits of the transmit skid of a torus port
   * - ``TableDepth``
     - 4096
     - entries per routing-table bank. A smaller power of two keeps every
       register field, and pairs and destinations then address a bank modulo
       its size.
   * - ``InjectDepth``
     - 32
     - flits of the injection buffer
   * - ``EjectDepth``
     - 32
     - flits of the ejection buffer, and credits of outputs 6 and 7
   * - ``DrainDepth``
     - 512
     - whole packets the drain buffer can hold
   * - ``DrainFlits``
     - 3072
     - flits of the drain buffer (96 KB)
   * - ``EventDepth``
     - 64
     - entries of the event log
   * - ``CounterWidth``
     - 32
     - bits of every counter

Clock and reset
---------------

Every port is synchronous to ``clk_i`` and every input is sampled at its
rising edge. There is no other clock. ``rst_ni`` resets the whole block
asynchronously. Its release passes through a two-stage synchronizer, so the
logic leaves reset at the second rising edge of ``clk_i`` at which ``rst_ni``
is high, and the cycle after that edge is called the first cycle after reset.
While the block is in reset no port accepts or offers a transfer. The state of
every port in reset and in the first cycle after it is given in
`Reset behaviour`_.

Packets and flits
-----------------

A packet is one head flit and zero to eight body flits, the last flit being
the tail, so a packet is 1 to 9 flits of 256 bits. A single-flit packet is
both head and tail. Bits 63:0 of the head flit are the routing word, and the
rest of the head flit and every other flit are user data, which the router
carries unchanged.

.. list-table:: Routing word, bits 63:0 of every head flit (``agr_route_word_t``)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 11:0
     - ``dst``
     - destination node {z, y, x}, 4 bits each, x in bits 3:0
   * - 23:12
     - ``src``
     - source node, same layout
   * - 27:24
     - ``length``
     - flits in the packet, 1 to 9
   * - 29:28
     - ``epoch``
     - table version the packet was last routed with
   * - 32:30
     - ``misroute``
     - non-minimal hops taken
   * - 33
     - ``escape``
     - the packet travels on the escape channel
   * - 34
     - ``phase_down``
     - the packet has taken a down channel on the escape channel
   * - 35
     - ``reinjected``
     - the packet was drained and injected again
   * - 63:36
     - reserved
     - zero when injected, carried unchanged

Node identifiers are {z, y, x}, so a node identifier indexes the routing
table directly. Every flit also carries a type (``agr_flit_type_e``, bit 0
head and bit 1 tail), the virtual channel it travels on and a poison bit. A
packet with a poisoned flit is never delivered.

Every torus link carries five virtual channels.

.. list-table:: Virtual channels of a torus link (``agr_vc_e``)
   :header-rows: 1

   * - Channel
     - Name
     - Carries
   * - 0
     - control
     - single-flit control packets
   * - 1
     - escape
     - escape packets, routed up*/down*
   * - 2, 3, 4
     - adaptive
     - all other packets

Link layer
----------

Each torus port runs one link layer, and the two ends of a link run the same
protocol. The link numbers data flits, protects every word with a CRC-32,
keeps every flit it sends until the tail of its packet is acknowledged, resends
by go-back-N, returns credits as cumulative counters, and declares the link
down on loss of signal, silence or repeated replays. A link that is down stays
down until software retrains it.

PHY word
~~~~~~~~

In every cycle each direction of a link carries one PHY word of 355 bits
(``agr_phy_word_t``): a valid bit, a 98-bit link control word
(``agr_link_ctrl_t``) and 256 bits of flit data. The receive side adds loss of
signal from the PHY as bit 355 of ``phy_rx_i``.

.. list-table:: PHY word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 355
     - ``los``
     - loss of signal, receive side only
   * - 354
     - ``valid``
     - a word is sent in this cycle
   * - 353:322
     - ``ctrl.crc``
     - CRC-32 over bits 321:0
   * - 321:282
     - ``ctrl.freed``
     - cumulative freed-slot counter per channel, 8 bits each, channel 4 in
       bits 321:314 down to channel 0 in bits 289:282
   * - 281
     - ``ctrl.replay_req``
     - replay request
   * - 280:273
     - ``ctrl.ack``
     - sequence number of the last flit the sender of this word accepted
   * - 272:271
     - ``ctrl.train``
     - link state of the sender, 0 up, 1 reset, 2 ready, 3 down
       (``agr_train_e``)
   * - 270
     - ``ctrl.poison``
     - poison bit of the flit
   * - 269:268
     - ``ctrl.ftype``
     - flit type
   * - 267:265
     - ``ctrl.vc``
     - virtual channel of the flit
   * - 264:257
     - ``ctrl.seq``
     - sequence number of the flit
   * - 256
     - ``ctrl.is_data``
     - 1 for a data word, 0 for an idle word
   * - 255:0
     - ``data``
     - flit data

Every word that is sent (``valid`` = 1), data or idle, carries the current
``ack``, ``freed``, ``train`` and ``replay_req`` of its sender and a CRC. In
an idle word ``seq``, ``vc``, ``ftype``, ``poison`` and ``data`` are zero. A
word with ``valid`` = 0 is all zeros and is ignored by the receiver.

CRC-32
~~~~~~

The CRC uses the polynomial 0x04C11DB7 with an initial value of 0xFFFFFFFF,
no reflection and no final inversion. It covers the 322-bit message of bits
321:0 of the word, bit 321 first, so it protects the whole control word and
the data. A good word has ``valid`` = 1, ``los`` = 0 and a matching CRC.

.. list-table:: CRC reference values
   :header-rows: 1

   * - Message
     - CRC
   * - all zeros
     - 0xCDCE3C17
   * - idle word with ``train`` = 1, ``ack`` = 255, all else zero (the first
       word after reset)
     - 0xF67CD76A

Link states
~~~~~~~~~~~

.. list-table:: Link states
   :header-rows: 1

   * - State
     - ``train`` sent
     - ``LINK_STATUS``
     - Words sent
   * - up
     - 0
     - ``UP`` = 1
     - data words, and idle words as in `Idle words and heartbeat`_
   * - training, reset phase
     - 1
     - ``TRAINING`` = 1
     - an idle word every cycle
   * - training, ready phase
     - 2
     - ``TRAINING`` = 1
     - an idle word every cycle
   * - down
     - 3
     - both 0
     - idle words as in `Idle words and heartbeat`_, never a data word

While the port's ``LINK_ENABLE`` bit is 0 the link is down and sends nothing
(``valid`` = 0), and a retrain is ignored. When the bit is set again the link
stays down until it is retrained.

Sequence numbers and acceptance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Data flits carry an 8-bit sequence number that starts at 0 after training and
is incremented for every new flit. A resent flit keeps its number. Both ends
use one sequence space for all five channels, so flits are accepted in the
order the far end sent them, across channels. Let d be the word's ``seq``
minus the expected number, modulo 256. In the up state the receiver:

* accepts a good data word with ``train`` = 0 and d = 0, and increments the
  expected number
* drops a good data word with d from 1 to 127 (a flit was lost) and counts
  it as an error
* drops a good data word with d from 128 to 255 (a resent flit it already
  holds) without an error
* drops a word with a bad CRC and counts it as an error.

A good data word with ``train`` other than 0 is never accepted.
In training and in the down state no data flit is accepted and no error is
counted, except for the word that completes training (see `Training`_). The
sender keeps at most 128 flits between the oldest flit not yet freed and the
next new one, so the sequence space never aliases.

Acknowledgment
~~~~~~~~~~~~~~

``ack`` is cumulative and is taken from good words only, as follows.

.. list-table:: Words whose ``ack`` is taken
   :header-rows: 1

   * - State of this end
     - ``train`` of the word
   * - up
     - 0
   * - down, or training in the reset phase
     - 0 or 3
   * - training in the ready phase
     - only the word that completes training

An ``ack`` is taken only when it lies between the last acknowledged number and
the last number sent. Any other value is ignored. A flit stays in the retry
store until the tail of its packet is acknowledged, and the whole packet, up to
9 entries, is freed then. Acknowledged flits are freed at one flit per cycle,
so a large acknowledgment step frees over the following cycles.

Replay
~~~~~~

An error episode starts with the first error the receiver counts while it is
not in one, and ends when it accepts the expected flit. The first word this end
sends after an episode starts carries ``replay_req`` = 1, and an idle word is
sent for it if no data word is due. No other word of the episode carries the
request. A request still waiting when its episode ends is withdrawn.

The sender starts a replay when a good up word with ``replay_req`` = 1
arrives, or when its acknowledgment time-out expires. The time-out counter
counts cycles in which at least one flit is unacknowledged, a flit counting
from the cycle in which it is first on ``phy_tx_o``. It restarts at zero on
acknowledgment progress and when a replay starts, and stays at zero while no
flit is unacknowledged. The replay starts in the cycle in which the counter
reaches ``ACK_TIMEOUT``, and 0 disables the time-out.

A replay resends, in sequence order and one per cycle, every flit from the
first unacknowledged number (taken from the ``ack`` of the requesting word) up
to the last number sent. New flits wait until the last resent flit has been
sent, and resent flits are not charged to credits again.

A replay skips what acknowledgments received during it cover. When a good word
that acknowledges sequence number s is on ``phy_rx_i`` in cycle C, s is not
resent on ``phy_tx_o`` in cycle C + 3 or later. The replay goes on with the
first unacknowledged flit in the cycle its resend would have used or in cycle
C + 5, whichever is earlier, and the cycles from C + 3 up to it carry no data
word. A resend of s can still appear in cycles C + 1 and C + 2, and the
receiver drops it as a duplicate.

.. list-table:: Replay timing
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - requesting word on ``phy_rx_i``
     - first resent flit on ``phy_tx_o``
     - 4
   * - a flit first on ``phy_tx_o``, never acknowledged
     - its resend by time-out on ``phy_tx_o``
     - ``ACK_TIMEOUT`` + 3
   * - a word with acknowledgment progress on ``phy_rx_i``, flits still
       unacknowledged
     - resend by time-out on ``phy_tx_o``
     - ``ACK_TIMEOUT`` + 5

When ``REPLAY_LIMIT`` is not 0 and that many replays have started since the
last acknowledgment progress, the next replay that is due is not started and
the link goes down with cause replay limit. Acknowledgment progress clears the
count.

Credits and the send rule
~~~~~~~~~~~~~~~~~~~~~~~~~

Each end counts, per channel and modulo 256, the slots its input buffer has
freed, from 0 after training. Every word carries these counters, including the
slots freed in the cycle it is sent. For each good up word the other end
returns, per channel, the word's counter minus that of the previous good up
word, modulo 256, as credits usable from the second cycle after the word. A
corrupted word therefore delays credits but never loses one. Words other than
up words return no credit, except that the credits of the last good up word
can still be returned in the first cycle after the link leaves the up state.

The sender keeps the occupancy ``occ[v]`` of every downstream channel v, the
flits sent on v less the credits returned for v. With 48 slots downstream, 2
reserved per channel and 38 shared, a flit may be sent on v only when
``occ[v]`` < 2 or when the shared flits in use, the sum over channels of
``max(occ[v] - 2, 0)``, are fewer than a limit. The limit is 38 for the control
channel (0) and the escape channel (1), and 29 for an adaptive channel (2 to
4), so the last 9 shared slots, one whole packet, are kept for channels 0 and
1. Occupancy and the rule are evaluated on the state at the start of the
cycle. With no credit returned, an adaptive channel alone can therefore send
31 flits and the escape channel alone 40. Once 29 shared slots are in use, an
adaptive channel can send only into its own reserved slots, while channels 0
and 1 can still take the last 9 shared slots between them.

A returned slot is reported in the cycle after its flit leaves the input
buffer. When two channel-0 slots fall due in one cycle, the second is reported
in a later cycle.

Retry store admission
~~~~~~~~~~~~~~~~~~~~~

The retry store has 128 entries, and a new packet is granted an output channel
only when the store can take a whole packet of 9 flits on that channel. Each
channel charges entries as flits reach the transmitter: a head that is not a
tail charges 9, a single-flit packet charges 1, a tail returns what its packet
did not use, and freed entries are returned one cycle after they are freed. The
claim is the sum over channels of the larger of the channel's charge and 9. A
new packet on channel v is admitted in a cycle when the link was up in the
cycle before and, for the charges at the start of that cycle, the claim plus
what a 9-flit packet on v adds to it plus 27 is at most 128. The 27 covers
three grants that the charges cannot yet show. A new packet on a channel with
no charge adds nothing to the claim, so it is refused only while the claim is
within 27 of the depth.

New flits are not granted during a replay, and flits granted before the
transmitter stopped wait in the skid of 4 flits, which is sent in order before
any later flit. A flit that reaches the transmitter while the link is up, with
no replay and an empty skid, is on ``phy_tx_o`` in the next cycle.

Idle words and heartbeat
~~~~~~~~~~~~~~~~~~~~~~~~

In the up and down states an idle word is sent in a cycle with no data word
when ``ack`` or a freed counter differs from the last word sent, when a replay
request is waiting (up state only), or when ``HEARTBEAT`` cycles have passed
since the last word sent. ``HEARTBEAT`` = 0 disables the heartbeat. It must be
shorter than the far end's ``LINK_DOWN_TIMEOUT``.

Link down
~~~~~~~~~

The link leaves the up state on the first of these conditions, in order of
priority.

.. list-table:: Causes of leaving the up state
   :header-rows: 1

   * - Condition
     - Next state
     - ``CAUSE``
     - Event ``INFO[2]``
   * - ``LINK_ENABLE`` bit cleared
     - down
     - 3, software
     - 0
   * - ``los`` high
     - down
     - 0, loss of signal
     - 0
   * - a good word with ``train`` = 1 or 3 (the far end left the up state)
     - down
     - 0, loss of signal
     - 1
   * - no good word for ``LINK_DOWN_TIMEOUT`` cycles (0 disables)
     - down
     - 1, time-out
     - 0
   * - a replay due past ``REPLAY_LIMIT``
     - down
     - 2, replay limit
     - 0
   * - a declaration from the reconfiguration controller
     - down
     - 3, software
     - 0
   * - ``LINK_RETRAIN`` bit written
     - training, reset phase
     - 3, software
     - 0

Leaving the up state increments the ``LINK_DOWN`` counter and logs
``LINK_DOWN`` in the next cycle. While the link is not up the transmitter sends
no new flit and resends nothing, and the retry store keeps its flits.
Acknowledgments that still arrive free packets whose tails the far end
accepted.

In the down state the transmitter still takes the flits of packets that already
hold one of its output channels, writes them into the
retry store with the next sequence numbers and does not send them. No new
packet is granted on a port whose link is not up. A declaration is ignored
while the link is not up. The store is otherwise emptied by recovery.

Recovery
~~~~~~~~

Recovery of the retry store starts in the cycle in which the link leaves the up
state, whatever the cause. It waits for the far end's notice, which the
reconfiguration controller passes to the link with the last sequence number the
far end accepted (F), or for the recovery time-out. While it waits,
acknowledgments still free packets as in `Acknowledgment`_. From the notice or
the time-out on, no acknowledgment is taken, and every stored packet is either
freed, looped back into the port's own input unit, or discarded.

A far notice is taken when it arrives in the cycle in which the link leaves the
up state or while recovery waits. Any other notice is ignored, and so is a
second one. F is taken as a final acknowledgment under the rule of
`Acknowledgment`_, so an F outside the window changes nothing.

.. list-table:: Outcome of a stored packet
   :header-rows: 1

   * - Packet
     - With the far notice
     - At the time-out
   * - tail acknowledged, or covered by F
     - freed
     - not stored
   * - control packet (channel 0)
     - freed
     - freed
   * - head sent on ``phy_tx_o`` (the last new flit can be sent in the first
       cycle after the link left the up state)
     - looped back
     - discarded and logged
   * - head never sent
     - looped back
     - looped back

A looped-back packet keeps its channel and is delivered whole, head first, with
the flits exactly as stored, including a header already rewritten for the hop.
Looped-back flits are offered to the input unit in sequence order, at most one
per cycle, in the same form as accepted flits: a head's table read is issued in
the cycle before the flit (``lookahead_o``), and the flit is counted as
``FLIT_IN``. The input unit then routes the packet again like an arriving one.

The link keeps its own count of the input buffer's occupancy per channel,
flits delivered less slots reported freed, including flits received from the
far end before the fault and cut worms still in the buffer. A looped-back flit
on channel v is delivered only under the send rule of `Credits and the send
rule`_ applied to that count, so the loop-back never overruns the input. A
looped-back head on channel v also waits while the input still owes the
poisoned tail of a worm cut on channel v (see `Poisoned tails on link-down`_).
That tail therefore closes the cut worm's output channel before the head
reaches the input, and a looped-back packet never joins a cut worm. A flit
that must wait holds back the flits behind it.

Every looped-back or discarded packet is logged once as ``CUT`` by the link
(see `Event log and interrupts`_) when its head leaves the store. The link
holds back its first packet until 18 cycles after recovery starts and every
later one until 18 cycles after the one before, so its ``CUT`` entries are at
least 18 cycles apart and follow its ``LINK_DOWN`` by at least 18 cycles. With
the two slots of its holding register, an entry of the link is therefore lost
only when the log was full at some time since the link's entry before the
previous one. Control packets are not logged, because the controller resends
them.

The recovery time-out counts from the first cycle after the link left the up
state. A notice that arrives in the cycle in which the count reaches
``RECOVERY_TIMEOUT`` is still taken, and without one the time-out acts in that
cycle. ``RECOVERY_TIMEOUT`` = 0 disables the time-out, and the store is then
emptied only by acknowledgments or a far notice.

Recovery ends when the store is empty, no packet holds an output channel of
the port and no flit has reached the transmitter for 3 cycles. While it waits
this can happen before any notice, for example when acknowledgments free every
stored packet, and a later notice is then ignored. Until recovery ends, the
transmitter takes the flits of packets that hold its output channels in the
training state too.

A ``LINK_RETRAIN`` write during recovery starts training as usual, and
recovery continues unchanged. Training cannot leave the reset phase before
recovery has ended. A reset of the router ends recovery and clears the store,
and a declaration or far notice in the first cycle after reset is ignored,
because the link is training.

Training
~~~~~~~~

A ``LINK_RETRAIN`` write in the down state and the end of reset start training
in the reset phase. A retrain during training is ignored. The link moves to the
ready phase when all of these hold:

* recovery has ended, the retry store and the skid are empty, no new flit has
  been granted for 3 cycles and none is arriving
* this end's input buffer is empty and no accepted flit is pending
* a good word with ``train`` other than 0 has arrived since training began,
  so the far end is known to have left the up state.

On entering the ready phase the transmit numbering restarts, with next
sequence number 0 and last acknowledged number 255. The receive numbering is
kept through the ready phase, so the far end can still take acknowledgments of
the old numbering.

The ready phase ends in the up state when a good word with ``train`` = 2 or 0
arrives. In that cycle the receive numbering restarts (expected number 0, last
accepted 255, no error episode) and the freed counters of both directions
restart at 0. An up data word with ``seq`` = 0 that ends the ready phase is
accepted. ``LINK_UP`` is logged in the next cycle, and the downstream
occupancy restarts at zero.

Retraining therefore clears the sequence numbers, the acknowledgment state, the
error episode, the replay count and the freed counters, and the far end's
downstream occupancy. It does not clear the retry store, which must be empty
before training can complete.

Routing
-------

Every head flit that enters a torus input or the injection input is routed
once at that node, from its routing word and the two table entries of its
destination. Control flits (channel 0) are not routed. In this release every
control flit that arrives on a torus input is consumed there, and its slot is
reported freed in the next cycle. The result of routing a head is one of these
outcomes.

.. list-table:: Routing outcomes
   :header-rows: 1

   * - Outcome
     - When
     - Output
   * - eject
     - ``dst`` equals ``NODE``, whatever the epoch, escape bit or phase
     - 6
   * - discard
     - an adaptive packet whose destination is unreachable in the active
       table, or an escape packet by `Escape hops and epochs`_
     - 7
   * - drain
     - an escape packet by `Escape hops and epochs`_
     - 7
   * - escape hop
     - any other packet with ``escape`` set
     - channel 1 of ``esc_port``
   * - adaptive
     - any other packet
     - an adaptive channel of a minimal or non-minimal port

Ejection comes first, so a packet at its destination is always delivered.
Drained and discarded packets leave whole on output 7, the drain channel.

A port is live when its link is up, its ``LINK_ENABLE`` bit is set and its
dimension has a size above 1. Every candidate set contains live ports only, and
the allocator masks the stored sets with the live ports again in every cycle,
so a head routed before a link failed is never granted a channel on it.

Adaptive candidates
~~~~~~~~~~~~~~~~~~~

The minimal set holds, for every dimension in which the destination coordinate
differs from the node's, each direction whose ring distance is minimal. With
``n`` the size of the dimension (its ``TORUS_SIZE`` field plus one) and ``d``
the distance in the plus direction, ``(dst - here) mod n``, the plus port is
minimal when ``2d <= n`` and the minus port when ``2d >= n``. Distances wrap
over the dateline link, and at exactly half the ring both directions are
minimal, so a dimension of size 2 always offers both ports.

.. list-table:: Minimal ports in one dimension (X shown)
   :header-rows: 1

   * - Size
     - Here
     - Destination
     - Minimal ports
   * - 4
     - 0
     - 1
     - X+
   * - 4
     - 0
     - 3
     - X- (over the dateline)
   * - 4
     - 1
     - 3
     - X+ and X-
   * - 5
     - 3
     - 0
     - X+ (over the dateline)
   * - 2
     - 1
     - 0
     - X+ and X-
   * - 16
     - 2
     - 10
     - X+ and X-

The non-minimal set holds every live port that is not minimal and is not the
port the packet arrived on. It is offered only while the packet's ``misroute``
is below ``MISROUTE_LIMIT``, so a limit of 0 disables misrouting. Packets from
the injection input exclude no arrival port.

An adaptive packet is routed with the active table. The active entry's
``UP_PORT`` is kept with the route as the packet's escape port. Before the
first commit no bank is active, every destination counts as reachable and an
adaptive packet has no escape port.

Escape hops and epochs
~~~~~~~~~~~~~~~~~~~~~~

A packet with ``escape`` set travels only on channel 1 and never returns to the
adaptive channels. Its next port is the entry's ``UP_PORT`` in the up phase and
its ``DOWN_PORT`` in the down phase. A hop on an output channel that is a down
channel in the table used puts the packet in the down phase, and a packet never
returns to the up phase. The table and the outcome depend on the packet's
epoch, and the conditions of each row are checked in the order given.

.. list-table:: Escape packet outcome by epoch
   :header-rows: 1

   * - Packet epoch
     - Table used
     - Outcome
   * - held by a bank that is active or ready
     - that bank
     - discarded if unreachable, drained if in the down phase with no
       down-phase port, otherwise routed with its epoch unchanged
   * - one behind the active epoch (modulo 4), and held by no such bank
     - the active bank
     - drained if the entry's drain flag is set or if in the down phase with no
       down-phase port, otherwise discarded if unreachable, otherwise routed
       with the epoch rewritten to the active one and the phase unchanged
   * - any other epoch
     - none
     - drained
   * - any epoch, before the first commit
     - none
     - drained

An escape packet whose next port is not live is drained, both when it is
routed and later while its head waits at the front of its channel. A table
entry that names port 6 or 7 counts as a port that is not live.

Every routing read checks the parity of the entry it uses. An entry whose
``PARITY`` bit does not make the entry's parity even counts as unreachable, so
the packet is discarded on output 7 and logged as ``UNREACHABLE``, whatever
its reachable, drain and port fields say.

When the active bank changes, every escape head at the input that holds no
output channel is routed again under the new table state before it is offered
to the allocator, including heads queued behind other packets. The new routing
uses the epoch the head would have carried out (its own, or the active epoch
it was restamped to), with the same destination and phase. Adaptive heads, and
heads already routed to eject, drain or discard, keep their route.

Each input has one table port. A head already in the buffer that needs a
table read (an escape head after a swap, or a head entering escape) takes the
port ahead of the lookahead of an arriving head, lower channel first. The
arriving head whose read lost the port is written into the buffer unrouted,
and it is routed by a read of its own once it is at the front of its channel.
Such reads also go ahead of the lookahead but after the reads of the first
kind. At zero load no head is deferred.

Header rewrite
~~~~~~~~~~~~~~

A head flit that leaves on a torus port has its routing word rewritten as
below, and every other bit of the packet passes unchanged. Flits that leave on
output 6 or 7 and control flits are never rewritten.

.. list-table:: Routing word rewrite on a torus hop
   :header-rows: 1

   * - Field
     - New value
   * - ``misroute``
     - incremented when the hop uses a non-minimal port, holding at 7
   * - ``escape``
     - set when the output channel is channel 1, never cleared
   * - ``phase_down``
     - set when the hop is on channel 1 and takes a down channel of the table
       used, never cleared
   * - ``epoch``
     - the epoch of the table used at this node (the active epoch for an
       adaptive packet, the packet's own or the restamped epoch for an escape
       packet), and the arriving epoch unchanged before the first commit

Ordering on a channel
~~~~~~~~~~~~~~~~~~~~~

Packets on one input channel leave in the order they arrived, and the flits of
two packets never interleave on a channel, at an input or an output. A channel
can hold several packets, each with its own route. Body flits of a packet that
holds its output channel follow one per cycle. A head flit is on ``phy_tx_o`` of
the next port 5 cycles after it was on ``phy_rx_i`` at zero load, 3 of them in
the router.

Poisoned tails on link-down
~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the link of a torus port leaves the up state, every worm whose head has
entered that port's input and whose tail has not is closed. After its last
buffered flit the input sends a poisoned tail flit with a zero payload on the
same output channel, without a buffer slot or credit of its own. The front part
of the packet continues and is discarded where it leaves the network. Each
closed worm is logged once as ``CUT``. Worms whose tail has arrived are not
affected.

Allocation
----------

An 8x8 crossbar joins every input to every output. In each cycle every input
sends at most one flit and every output takes at most one flit, except that one
control flit from one input can leave on several torus outputs in the same
cycle.

Output channels
~~~~~~~~~~~~~~~

.. list-table:: Channels of each output
   :header-rows: 1

   * - Output
     - Channel
     - Carries
     - Held by a packet
   * - 0 to 5
     - 0
     - control flits
     - never
   * - 0 to 5
     - 1
     - escape packets, including packets entering escape at this node
     - from head to tail
   * - 0 to 5
     - 2, 3, 4
     - adaptive packets
     - from head to tail
   * - 6
     - one
     - ejected packets
     - from head to tail
   * - 7
     - 0
     - drained packets
     - from head to tail
   * - 7
     - 1
     - discarded packets (unreachable, including bad table parity)
     - from head to tail

An output channel is free, or held by one packet from the cycle its head is
granted up to and including the cycle its tail is granted. Another packet can
take it from the next cycle. A new packet is given a torus output channel only
when, in that cycle, the channel is free (channel 0 always is), the port is
live, the retry store admits the packet, the send rule allows a flit on the
channel and the transmitter takes new flits. Such a channel is called
available. A body flit of a packet that holds a channel needs only the send
rule and the transmitter, and is sent even when the port is no longer live. A
flit sent while the port's link is down takes no downstream slot, because the
transmitter keeps it in the retry store, and from the cycle after the link
leaves the up state its flits no longer need the send rule. A worm cut at a
full downstream buffer therefore still drains from its input. A port that
stops being live while its link stays up (its ``LINK_ENABLE`` bit cleared, or
its dimension set to size 1) still puts flits on the wire, so they keep the
send rule and count against the far buffer.

Output 6 and channel 0 of output 7 each start with 32 credits after reset. A
flit sent uses one, and a freed slot returns one for the next cycle. A new
packet needs the channel free and a credit, and a body flit needs a credit.
Channel 1 of output 7 has no credit, so a new discarded packet needs only the
channel free, and a full drain buffer never holds a discard back.

Choice of output
~~~~~~~~~~~~~~~~

The output of a head is chosen from its route in this order.

#. A control flit goes on channel 0 to every live port it names, in one cycle,
   and only when channel 0 is available on all of them at once. A control flit
   none of whose ports is live is removed without being sent.
#. A packet routed to drain goes to output 7 on channel 0, and a packet
   routed to discard goes to output 7 on channel 1.
#. A packet routed to eject goes to output 6.
#. An escape packet, or a packet entering escape, goes to its escape port on
   channel 1. When that port is missing or not live, the packet is drained on
   output 7 instead.
#. Any other packet is offered the live minimal ports that have an available
   adaptive channel, and only when there is none, the live non-minimal ports
   that have one. It takes the offered port with the most free adaptive
   credits, the lower port number on a tie, and on that port the
   lowest-numbered available adaptive channel. An adaptive head with no
   offered port waits.

The free adaptive credits of torus output p are ``max(29 - shared, 0) + sum over
v in 2..4 of max(2 - occ[v], 0)``. The ranking used in a cycle is taken on the
occupancy at the start of the previous cycle, so it does not yet see the flits
sent and the credits returned in that cycle. Only the choice among offered
ports depends on the ranking, so the send rule is exact. A minimal port whose transmitter is replaying or whose retry store refuses the
packet is not offered in that cycle, so a head can take a non-minimal port
while a minimal link replays.

Priority classes
~~~~~~~~~~~~~~~~

.. list-table:: Priority classes, highest first
   :header-rows: 1

   * - Class
     - Requests
   * - 1
     - control flits from torus inputs
   * - 2
     - flits from input 7
   * - 3
     - escape entries, and escape heads in their turn
   * - 4
     - flits of packets that hold an output channel
   * - 5
     - other heads

Allocation is separable, input first. Every input chooses one of its channels
whose flit could be sent this cycle, by class and then round robin within the
class. Every output then takes one of the inputs that chose it, by class and
then round robin. An input is granted when it won every output it asked for,
which for a control flit is all of its ports. A head that loses at either stage
asks again in the next cycle.

Round robin is kept per class at every input and every output. After a grant
the granted channel or input becomes the last of its class at that arbiter,
and arbiters whose choice did not lead to a grant keep their order. After
reset every order starts at channel 0 and input 0.

Escape channel turns
~~~~~~~~~~~~~~~~~~~~

Every torus output keeps a turn for its channel 1 between escape entries and
escape heads (escape packets that are not entering escape), because escape
packets have no timer and could otherwise starve. While the turn is with
heads, an escape head asking for that port ranks in class 3 and escape entries
for that port are refused at that output for as long as such a head asks. From
the cycle after such a head first asks, a refused entry is not offered at its
input either, so that input chooses among its other channels (the escape head
itself, or a flit of a packet that holds a channel). A new packet granted
on channel 1 gives the turn to heads when it was an escape entry
and to entries when it was an escape head. After reset the turn is with
entries, so an escape head waits for at most one entry's packet on its output
channel.

While the turn is with heads and an eligible escape head asks for the port,
the output takes class 3 in a round-robin order kept for escape heads alone,
which only a granted escape head moves on. Entries keep the order of class 3.
With one order for both, each entry granted from an input moves the order past
that input, so an escape head waiting there behind its own input's entries
would lose every turn to the escape heads of another input.

Node port
---------

The node attaches through two AXI4-Stream interfaces, one for injection and one
for ejection. Each stream carries one packet per frame, and beat i of a frame is
flit i of the packet.

.. list-table:: Stream signals, both directions
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``TVALID``
     - 1
     - a beat is offered
   * - ``TREADY``
     - 1
     - the beat is taken at the rising edge where both are high
   * - ``TDATA``
     - 256
     - flit data, the routing word in bits 63:0 of the first beat
   * - ``TLAST``
     - 1
     - last beat of the frame
   * - ``TDEST``
     - 12
     - node {z, y, x}, the destination on injection and the source on
       ejection

Every beat carries 32 bytes, so there is no ``TKEEP`` or ``TSTRB``, and there
is no ``TID`` or ``TUSER``. The sender holds ``TVALID`` high and the beat
unchanged until it is taken, and ``TREADY`` may be low for any number of
cycles.

Injection
~~~~~~~~~

The injection unit stores every frame whole in a buffer of 32 flits before the
packet competes for an output, so a slow source never holds a network channel.
A frame of 1 to 9 beats becomes one packet of the same length. ``TDEST`` is
read from the first beat. Bits 63:0 of the first beat are replaced by a
routing word, and all other data bits are carried unchanged.

.. list-table:: Routing word of a new packet
   :header-rows: 1

   * - Field
     - Value
   * - ``dst``
     - ``TDEST`` of the first beat
   * - ``src``
     - ``NODE``
   * - ``length``
     - number of beats
   * - ``epoch``
     - epoch of the active bank when the packet is routed
   * - other fields
     - zero, until the first hop rewrites them

The packet is routed like a packet on a torus input, with the injection input's
own copy of the routing table. A routed packet keeps its epoch and route until
it leaves, across a commit, unless it enters escape (see `Escape entry at the
injection input`_). Packets leave in the order in which they were routed, one
flit per cycle, and are never interleaved. New packets are routed in the order
of their frames. At zero load the head flit is on ``phy_tx_o`` in the sixth
cycle after the cycle in which the last beat is transferred.

``TREADY`` depends only on registered state. It is low while the buffer holds
32 flits, counting the beats already taken of the frame in progress, except
while the rest of a dropped frame is being taken. For the first beat of a frame
it is also low until the cycle after the first commit after reset (see `Epochs
after reset`_), while a static window holds new injection and while the token
bucket of a throttle window is empty (see `New injection in a window`_). Every
frame increments exactly one of the ``INJECTED`` and ``RANGE_DROP`` counters.

A frame is dropped whole when a coordinate of its destination is above the
matching field of ``TORUS_SIZE``, or when it is longer than 9 beats, which is
found when its tenth beat arrives. Every beat of a dropped frame is still
taken, up to and including the one with ``TLAST``, and no part of it enters the
network. After the last beat ``RANGE_DROP`` is incremented and ``RANGE_DROP``
is logged, and ``TREADY`` is then low for at least one cycle and until the
entry has been handed to the event log.

An unreachable packet is discarded on output 7 as at a torus input, on channel
1, and needs no drain buffer space.

New injection in a window
^^^^^^^^^^^^^^^^^^^^^^^^^

The injection unit sees the window state one cycle after the controller, and
the protocol it acts on is the one latched when the window opened. Only the
start of a frame is gated. A frame whose first beat has been taken is always
taken to its end, and packets already in the buffer are routed and leave as
usual.

.. list-table:: New frames in a window
   :header-rows: 1

   * - Protocol
     - First beat of a frame
   * - static
     - not taken until the window closes
   * - ud-sel, ud-sel/fa-sel
     - taken as outside a window
   * - ud-sel/throttle
     - taken only while the token bucket holds a token

The token bucket counts tokens from 0 to ``THROTTLE.BURST``. Outside a
ud-sel/throttle window it holds ``BURST`` tokens and its refill counter is
zero, so a window starts with a full bucket. During the window the refill
counter counts cycles, and at the end of every ``RATE``-th cycle one token is
added (every cycle when ``RATE`` is 0 or 1). A ``RATE`` written during the
window sets the interval that starts after the next token. Every frame costs one token,
whatever its length, and the token is taken in the cycle its first beat is
taken, also for a frame that is then dropped. When a token is added and taken
in the same cycle the count is unchanged, and the count never exceeds
``BURST``. A ``BURST`` of 0 stops new frames for the whole window. In a window
of W cycles at most ``BURST`` + floor(W / ``RATE``) frames are started, and
when ``BURST`` is 1 or more a source that always offers a frame while the
buffer has room starts at least floor(W / ``RATE``).

Escape entry at the injection input
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The injection input has one blocked timer, for the head at its front. The
timer counts the cycles in which that head is routed to torus ports and is not
granted, and clears when the head is granted. When it reaches
``BLOCKED_TIMEOUT`` outside a window, the head enters escape as in `Escape
entry`_, with a request on channel 1 of the active table's escape port. A head
routed before the last commit has its table entry read again first, which adds
two cycles, and this also holds when the commit falls in the cycle the timer
expires.

The injection input never sends a packet to output 7 for draining, because a
drained packet would come back through this input and a full drain buffer must
never block it. A head that a torus input would drain stays at the front and
keeps bidding for its adaptive ports instead. This applies to a head that times
out inside a window, in every protocol, and to one that times out outside a
window while its escape port is down. Such a head leaves on an adaptive port
when one frees, or enters escape as soon as no window is open and its escape
port is up. For an escape port that went down this takes the next commit,
after which the head's entry is read again under the new table.

Reinjection
^^^^^^^^^^^

Drained packets come back from the drain unit whole and oldest first. The
injection unit takes their flits only while no window is open, into a
reinjection buffer of 16 flits, and a drained packet is routed only once its
tail is stored, so a slow drain read never holds a network channel. A stored
drained packet that has not been routed also waits while a window is open.

Between windows, new and drained packets take turns at packet boundaries. When
both kinds have a whole packet waiting, the kind that was not routed last goes
next, and when only one kind has a packet waiting it goes at once. A drained
packet is routed like a new one, under the active table, and leaves with its
routing word rewritten.

.. list-table:: Routing word of a reinjected packet
   :header-rows: 1

   * - Field
     - Value
   * - ``dst``, ``src``, ``length``
     - as drained
   * - ``epoch``
     - epoch of the active bank when the packet is routed
   * - ``misroute``, ``escape``, ``phase_down``
     - zero, until the first hop rewrites them as for a new packet
   * - ``reinjected``
     - one
   * - reserved bits
     - zero

Reinjected packets are not counted in ``INJECTED``.

Ejection
~~~~~~~~

Packets for this node leave the crossbar on output 6 into an ejection buffer of
32 flits, whose free space is the credit of output 6. The buffer holds each
packet until its tail has arrived and only then shows its first beat. The first
beat is the head flit as it arrived, routing word included. ``TDEST`` is the
``src`` of that routing word on every beat of the frame, and ``TLAST`` marks
the tail. Frames follow in the order their packets arrived, one beat per cycle
while ``TREADY`` is high. ``EJECTED`` is incremented when the last beat is
taken. At zero load the first beat of a packet of n flits is offered n + 6
cycles after its head flit was on ``phy_rx_i``.

A packet with any poisoned flit is discarded whole when its tail arrives and is
never shown. Its slots are freed at once, their credits return one per cycle,
``POISON_DROP`` is incremented and ``POISON_DROP`` is logged.

The node must always sink ejection traffic. It may hold ``TREADY`` low for any
time, and packets for the node then wait in the network. A head routed to
ejection never times out, but a node that never takes its frames stops every
packet routed through the ports that feed it.

Drain unit
----------

Output 7, the drain channel, carries two kinds of packet. A flit on channel 0
belongs to a drained packet, which is kept and later reinjected. A flit on
channel 1 belongs to a discarded packet (unreachable or bad table parity),
which the drain unit takes and throws away in the cycle it arrives, without
buffer space or credit. Both kinds are logged and counted where they leave
their input.

Drain channel and buffer
~~~~~~~~~~~~~~~~~~~~~~~~

Drained flits enter an input staging queue of 32 flits (``EjectDepth``), whose
free slots are the credit of output 7. The unit returns one credit for every
flit that leaves the staging queue, at most one per cycle. From the staging
queue the flits are written in arrival order into the drain buffer of 3,072
flits (``DrainFlits``), which holds up to 512 whole packets (``DrainDepth``).
The buffer is two one-port banks, even flit addresses in one and odd in the
other. When a read and the waiting write need the same bank, the read is
performed and the write waits one cycle in a skid register, so a write stream
and a read stream each keep one flit per cycle.

A packet becomes available for spill or reinjection once its tail is written.
A drained packet of which any flit is poisoned is discarded whole when its tail
leaves the staging queue. Its space is freed at once, ``POISON_DROP`` (node
counter 2) is incremented and a ``POISON_DROP`` event is logged with its
header.

A flit leaves the staging queue only while the buffer has a free flit and, for
a tail, room for one more packet. When the buffer stays full, the staging queue
fills, output 7 runs out of credit and a ``DRAIN`` event with ``INFO`` = 2 is
logged, once each time the queue becomes full. With the spill on, this happens
when the ring is full as well or the spill falls behind the drain channel. No
flit is ever dropped.

Space is freed in the order packets were started for spill or reinjection. A
packet kept after a write error therefore holds back the space of younger
packets until it has been reinjected. At most eight packets can be started and
not yet freed, and no further packet is started for spill or reinjection while
eight are.

Ring spill
~~~~~~~~~~

The ring is ``RING_SIZE`` slots of 512 bytes at ``RING_BASE`` in node memory,
reached through the 256-bit AXI4 manager (``ring_req_o``, ``ring_rsp_i``).
The spill is on while the buffer holds more flits than ``DRAIN_HIGH_WATER`` or
holds 512 packets. While it is on and the ring has a free slot, the oldest
whole packet that is not yet started is written to the slot at
``RING_WRITE_PTR``. The first spill after the spill turned on logs a ``DRAIN``
event with ``INFO`` = 1.

.. list-table:: Ring bursts
   :header-rows: 1

   * - Field
     - Write (spill)
     - Read (read-back)
   * - address
     - ``RING_BASE`` + 512 x ``RING_WRITE_PTR``
     - ``RING_BASE`` + 512 x ``RING_READ_PTR``
   * - ``LEN``
     - flits of the packet minus 1
     - 8 (nine beats)
   * - ``SIZE``, ``BURST``
     - 5 (32 bytes), INCR
     - 5 (32 bytes), INCR
   * - ``ID``, ``CACHE``, ``PROT``
     - 0
     - 0
   * - ``WSTRB``
     - all ones
     -
   * - outstanding
     - up to four bursts
     - one burst

Write bursts go to consecutive slots, and their responses are taken in order.
Write and read bursts can be outstanding at the same time, and write data may
be offered before its address is taken. ``BREADY`` is high while a write is
outstanding and ``RREADY`` while a read is outstanding. ``AWVALID`` of a spill
rises only in a cycle after one in which ``BVALID`` was low. Every request
channel holds ``VALID`` and its payload until ``READY``. Together the
outstanding writes and the packets in the ring never exceed ``RING_SIZE``.

A packet's buffer space is freed only when its write response is OKAY.
``RING_WRITE_PTR`` then advances by one slot, wrapping at ``RING_SIZE``, and
the slot may be read back. A write response of SLVERR or DECERR leaves
``RING_WRITE_PTR`` unchanged. The packet stays in the buffer and is reinjected
from there, and an ``AXI_ERROR`` event is logged with its header. Every write
burst whose ``AWVALID`` rose before that response was taken is given up too,
whatever its own response. Its packet stays in the buffer without a log entry,
and no spill starts until all of their responses are in. The next spill then
writes the slot at ``RING_WRITE_PTR`` again.

Reinjection
~~~~~~~~~~~

Drained packets leave towards the injection unit on ``reinject_valid``,
``reinject_flit`` and ``reinject_ready``. A flit moves in a cycle in which
valid and ready are both high. Packets are whole and head first, with
``ftype`` marking head and tail, ``vc`` 0 and ``poison`` 0. The unit takes a
new packet for reinjection only in a cycle in which ``reinject_ready`` is high,
the previous packet is read up to its last flit, no read-back is under way, and
its 12-flit reinjection queue has room for a whole packet beside the flits it
holds and is reading. The injection unit must therefore raise
``reinject_ready`` without waiting for ``reinject_valid``. The injection unit keeps ``reinject_ready`` low while
a reconfiguration window is open. The unit takes, in this order:

#. the oldest packet kept in the buffer after a write error
#. the oldest packet in the buffer that is not started
#. the packet in the ring slot at ``RING_READ_PTR``.

A read-back fetches nine beats and uses the length in the routing word of the
first beat. ``RING_READ_PTR`` advances when the last beat arrives. The packet
is offered only after every beat arrived with an OKAY response and the length
is 1 to 9. Otherwise the packet is lost, ``RING_LOST`` (node counter 6) is
incremented and an ``AXI_ERROR`` event is logged. This is the only case in
which the block loses a packet without a link or node fault.

A reset empties the staging queue, the buffer and the reinjection queue and
sets both ring pointers to 0, so packets left in the ring are abandoned. A
burst outstanding on the AXI4 port at the reset is not completed.

Events of the drain unit
~~~~~~~~~~~~~~~~~~~~~~~~

The drain unit reports to the log as source 14 with ``PORT`` = 7, at most one
event per cycle. It keeps one waiting event of each of five kinds, in this
order: ``DRAIN`` for a staging queue full without credit, ``DRAIN`` for a
spill, a write error, a read error and a poison drop. It offers them in turn,
starting with the first waiting kind after the kind it offered last (after
reset, with the first kind), and an offered event stays on its port until the
log takes it. While an event of one kind waits, a second of the same kind
replaces it. The replaced event is lost and counted in ``EVENT_LOST``, and the
node counters count both. Its interrupt bit is set in either case.

Registers
---------

The register port is an APB4 completer on ``clk_i`` with a 16-bit byte
address and 32-bit data. Every register is 32 bits wide and word aligned. Bits
not named in a register's table are reserved, read as zero and ignore writes.
The C header ``sw/include/agr_regs.h`` gives every offset, field and value
below with the prefix ``AGR_``.

Bus behaviour
~~~~~~~~~~~~~

Every transfer completes with zero wait states, except a read of
``TABLE_DATA`` (at most six cycles from the start of its access phase to
``PREADY`` for a writing bank, and for a ready bank until one of the seven
table copies has a cycle without a route read, which traffic can delay), an accepted read or write of ``MAP_DATA`` (at most seven cycles),
and a transfer in the first cycle after reset (see `Reset behaviour`_).
``PSLVERR`` is asserted with ``PREADY``, and the transfer has no effect, when:

* the address is not in the map, which includes ``PADDR[1:0]`` not zero and
  the unused words of the link status, port counter and node counter groups
* a write has ``PSTRB`` other than ``4'b1111``
* a table write needs a bank in the writing state and none is, or a
  ``TABLE_DATA`` read finds no bank writing or ready, or comes while
  ``COMPUTE_STATUS.BUSY`` is set
  (see `Table programming and commit`_)
* a ``TABLE_CTRL`` write has both ``BEGIN`` and ``FINISH`` set
* a ``MAP_DATA`` access finds ``MAP_STATUS.SWEEP`` or
  ``COMPUTE_STATUS.BUSY`` set, or ``MAP_ADDR.PORT`` above 5
* a ``TABLE_SOURCE`` write comes while a window is open, the bank that is not
  active is in the writing state, or ``COMPUTE_STATUS.BUSY`` is set
* a ``COMPUTE_START`` write comes while ``TABLE_SOURCE.HARDWARE`` is 0
* a ``TABLE_CTRL``, ``TABLE_DIRS`` or ``TABLE_DATA`` write comes while
  ``COMPUTE_STATUS.BUSY`` or ``READY`` is set.

A write to a read-only register is ignored and completes without error, and a
read of a write-only register returns zero. ``PPROT`` is ignored. Read data is
taken in the access phase, except for ``EVENT_DATA0`` to ``EVENT_DATA3``,
which are taken in the setup phase. A write takes effect in the cycle after its
access phase and is seen by a read whose access phase is at least two cycles
after it, which is the earliest that APB allows.

Register map
~~~~~~~~~~~~

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x41475231
     - block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010200
     - register map version
   * - 0x0008
     - ``NODE``
     - RW
     - 0x00000000
     - coordinates of this node
   * - 0x000C
     - ``TORUS_SIZE``
     - RW
     - 0x00000000
     - size minus one per dimension
   * - 0x0010
     - ``PROTOCOL``
     - RW
     - 0x00000001
     - reconfiguration protocol
   * - 0x0014
     - ``MISROUTE_LIMIT``
     - RW
     - 0x00000002
     - non-minimal hops allowed per packet
   * - 0x0018
     - ``BLOCKED_TIMEOUT``
     - RW
     - 0x00000020
     - blocked-packet time-out
   * - 0x001C
     - ``HEARTBEAT``
     - RW
     - 0x00000020
     - idle word interval
   * - 0x0020
     - ``LINK_DOWN_TIMEOUT``
     - RW
     - 0x00000400
     - cycles without a good word before link-down
   * - 0x0024
     - ``ACK_TIMEOUT``
     - RW
     - 0x00000080
     - cycles without acknowledgment progress before a replay
   * - 0x0028
     - ``REPLAY_LIMIT``
     - RW
     - 0x00000008
     - replays without progress before link-down
   * - 0x002C
     - ``RESEND_TIMEOUT``
     - RW
     - 0x00000100
     - notice resend time-out
   * - 0x0030
     - ``RECOVERY_TIMEOUT``
     - RW
     - 0x00001000
     - wait for the far end's notice
   * - 0x0034
     - ``THROTTLE``
     - RW
     - 0x00040010
     - token bucket rate and burst
   * - 0x0040
     - ``LINK_ENABLE``
     - RW
     - 0x0000003F
     - link enable per torus port
   * - 0x0044
     - ``LINK_RETRAIN``
     - WO
     - 0x00000000
     - retrain per torus port
   * - 0x004C
     - ``FAULT_DECLARE``
     - WO
     - 0x00000000
     - software fault declaration per torus port
   * - 0x0080 + 4p
     - ``LINK_STATUS``\ p
     - RO
     - 0x00000002
     - state of the link of torus port p, p = 0 to 5
   * - 0x0100
     - ``TABLE_CTRL``
     - WO
     - 0x00000000
     - begin and finish writing a table
   * - 0x0104
     - ``TABLE_DIRS``
     - RW
     - 0x00000000
     - up directions of the writing bank
   * - 0x0108
     - ``TABLE_ADDR``
     - RW
     - 0x00000000
     - entry pair index
   * - 0x010C
     - ``TABLE_DATA``
     - RW
     - 0x00000000
     - one entry pair
   * - 0x0110
     - ``COMMIT``
     - WO
     - 0x00000000
     - commit the ready bank
   * - 0x0114
     - ``TABLE_STATUS``
     - RO
     - 0x00000000
     - bank states and epochs
   * - 0x0118
     - ``TABLE_EPOCH``
     - RO
     - 0x00000000
     - 8-bit epoch numbers of both banks
   * - 0x011C
     - ``WINDOW``
     - RO
     - 0x00000000
     - reconfiguration window state
   * - 0x0120
     - ``MAP_ADDR``
     - RW
     - 0x00000000
     - row and port of the link map field
   * - 0x0124
     - ``MAP_DATA``
     - RW
     - none
     - one field of the link map
   * - 0x0128
     - ``MAP_STATUS``
     - RO
     - 0x00000001
     - link map sweep state
   * - 0x012C
     - ``DEFERRED``
     - RO
     - 0x00000000
     - notices deferred by the controller
   * - 0x0140
     - ``TABLE_SOURCE``
     - RW
     - 0x00000000
     - who writes the tables
   * - 0x0144
     - ``COMPUTE_START``
     - WO
     - 0x00000000
     - start the table compute unit
   * - 0x0148
     - ``COMPUTE_STATUS``
     - RO
     - 0x00000000
     - state of the table compute unit
   * - 0x014C
     - ``COMPUTE_NODES``
     - RO
     - 0x00000000
     - nodes in the tree of the last computation
   * - 0x0150
     - ``COMPUTE_CYCLES``
     - RO
     - 0x00000000
     - length of the last computation
   * - 0x0154
     - ``COMPUTE_SIGNATURE``
     - RO
     - 0x00000000
     - signature of the link state of the last computation
   * - 0x0160
     - ``LOAD_INTERVAL``
     - RW
     - 0x0000000A
     - length of the load measurement interval
   * - 0x0164
     - ``LOAD_MEDIUM``
     - RW
     - 0x00000100
     - flits per interval for load class 1
   * - 0x0168
     - ``LOAD_HIGH``
     - RW
     - 0x00000400
     - flits per interval for load class 2
   * - 0x016C
     - ``SEVERITY_THRESHOLD``
     - RW
     - 0x00000503
     - notices for severity 1 and 2
   * - 0x0170
     - ``PROTOCOL_POLICY``
     - RW
     - 0x0003EFB5
     - protocol for each load class and severity
   * - 0x0174
     - ``SELECT_STATUS``
     - RO
     - 0x00000000
     - last load count, load class, severity and protocol in force
   * - 0x0200
     - ``EVENT_COUNT``
     - RO
     - 0x00000000
     - entries in the event log
   * - 0x0204
     - ``EVENT_POP``
     - WO
     - 0x00000000
     - remove the oldest entry
   * - 0x0208
     - ``EVENT_LOST``
     - RW
     - 0x00000000
     - events lost, any write clears
   * - 0x0210 + 4w
     - ``EVENT_DATA``\ w
     - RO
     - 0x00000000
     - word w of the oldest entry, w = 0 to 3
   * - 0x0300
     - ``IRQ_STATUS``
     - RW1C
     - 0x00000000
     - interrupt causes
   * - 0x0304
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - interrupt enables
   * - 0x0400 + 0x20p + 4i
     - ``PORT_COUNTER``
     - RO
     - 0x00000000
     - counter i of port p, p = 0 to 7, i = 0 to 4
   * - 0x0500 + 4i
     - ``NODE_COUNTER``
     - RO
     - 0x00000000
     - node counter i, i = 0 to 6
   * - 0x0600
     - ``RING_BASE_LO``
     - RW
     - 0x00000000
     - drain ring base, low word
   * - 0x0604
     - ``RING_BASE_HI``
     - RW
     - 0x00000000
     - drain ring base, high bits
   * - 0x0608
     - ``RING_SIZE``
     - RW
     - 0x00000000
     - drain ring size in slots
   * - 0x060C
     - ``RING_WRITE_PTR``
     - RO
     - 0x00000000
     - next slot the drain unit writes
   * - 0x0610
     - ``RING_READ_PTR``
     - RO
     - 0x00000000
     - next slot the drain unit reads back
   * - 0x0614
     - ``DRAIN_HIGH_WATER``
     - RW
     - 0x00000800
     - drain buffer occupancy above which packets spill
   * - 0x0618
     - ``DRAIN_STATUS``
     - RO
     - 0x00000000
     - drain buffer occupancy and state

The ``LINK_STATUS`` reset value is what it reads in the first cycle after
reset, with the link training. ``TORUS_SIZE`` holds each size minus one, so the
reset value describes a 1x1x1 torus, in which no torus port is live.

Configuration registers
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Configuration fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Description
   * - ``NODE``, ``TORUS_SIZE``
     - 3:0
     - ``X``
     - x coordinate, or x size minus one
   * - ``NODE``, ``TORUS_SIZE``
     - 7:4
     - ``Y``
     - y coordinate, or y size minus one
   * - ``NODE``, ``TORUS_SIZE``
     - 11:8
     - ``Z``
     - z coordinate, or z size minus one
   * - ``PROTOCOL``
     - 1:0
     - ``MODE``
     - 0 static, 1 ud-sel, 2 ud-sel/throttle, 3 ud-sel/fa-sel
   * - ``PROTOCOL``
     - 4
     - ``AUTO``
     - 1 selects the automatic setting, in which ``MODE`` is not used and the
       node chooses the protocol of each window, see `Automatic protocol
       selection`_
   * - ``MISROUTE_LIMIT``
     - 2:0
     - ``LIMIT``
     - 0 to 7
   * - ``BLOCKED_TIMEOUT``, ``HEARTBEAT``, ``LINK_DOWN_TIMEOUT``,
       ``ACK_TIMEOUT``, ``RESEND_TIMEOUT``, ``RECOVERY_TIMEOUT``
     - 15:0
     - ``VALUE``
     - cycles
   * - ``REPLAY_LIMIT``
     - 3:0
     - ``VALUE``
     - replays
   * - ``THROTTLE``
     - 15:0
     - ``RATE``
     - cycles between two tokens of the injection token bucket, 0 and 1 give
       a token every cycle
   * - ``THROTTLE``
     - 31:16
     - ``BURST``
     - tokens the bucket holds at most, each new frame costs one token
   * - ``LINK_ENABLE``
     - 5:0
     - ``PORT``
     - one bit per torus port, 1 enables the link

``PROTOCOL`` is latched by the reconfiguration controller when a window opens
and takes effect at the next window. The registers of the protocol selector
are given in `Protocol selection registers`_. ``RESEND_TIMEOUT`` is the controller's
resend time-out and ``RECOVERY_TIMEOUT`` the links' wait for the far end's
notice. ``BLOCKED_TIMEOUT`` acts on the torus inputs and the injection input,
and ``THROTTLE`` on the injection input.

Link control and status
~~~~~~~~~~~~~~~~~~~~~~~

``LINK_RETRAIN`` and ``FAULT_DECLARE`` have one bit per torus port in bits
5:0. Writing a one sends a one-cycle pulse to the port's link layer (retrain)
or to the reconfiguration controller (fault declaration) in the cycle after the
access phase, and writing zero does nothing. A fault declaration takes effect
as described in `Notices and declaration`_.

.. list-table:: ``LINK_STATUS``\ p
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``UP``
     - the link is up and carries data
   * - 1
     - ``TRAINING``
     - the link is training
   * - 3:2
     - ``CAUSE``
     - cause of the last link-down, 0 loss of signal, 1 time-out, 2 replay
       limit, 3 software

Table registers
~~~~~~~~~~~~~~~

.. list-table:: Table programming fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Description
   * - ``TABLE_CTRL``
     - 0
     - ``BEGIN``
     - start writing the inactive bank with epoch ``EPOCH``
   * - ``TABLE_CTRL``
     - 1
     - ``FINISH``
     - end writing, the bank becomes ready
   * - ``TABLE_CTRL``
     - 15:8
     - ``EPOCH``
     - epoch number of the new table, used with ``BEGIN``
   * - ``TABLE_DIRS``
     - 5:0
     - ``UP``
     - one bit per torus port, 1 when that output is an up channel
   * - ``TABLE_ADDR``
     - 10:0
     - ``PAIR``
     - entry pair index, entries 2 ``PAIR`` and 2 ``PAIR`` + 1
   * - ``TABLE_DATA``
     - 9:0
     - ``ENTRY0``
     - entry 2 ``PAIR``
   * - ``TABLE_DATA``
     - 25:16
     - ``ENTRY1``
     - entry 2 ``PAIR`` + 1
   * - ``COMMIT``
     - 7:0
     - ``EPOCH``
     - epoch number to commit
   * - ``TABLE_EPOCH``
     - 7:0
     - ``ACTIVE_EPOCH``
     - epoch number of the active bank, 0 before the first commit
   * - ``TABLE_EPOCH``
     - 15:8
     - ``OTHER_EPOCH``
     - epoch number of the other bank
   * - ``WINDOW``
     - 0
     - ``OPEN``
     - 1 while a reconfiguration window is open
   * - ``WINDOW``
     - 1
     - ``FLOOD_BUSY``
     - 1 while this node still has a notice to send, to see acknowledged or
       to forward from the link map, see `Flood busy and commit`_
   * - ``WINDOW``
     - 2
     - ``PENDING_VALID``
     - 1 once a pending epoch is set, 0 from reset until the first accepted
       ``BEGIN`` or ``COMPUTE_START``
   * - ``WINDOW``
     - 5:4
     - ``PROTOCOL``
     - protocol in force, see `Automatic protocol selection`_. In the manual
       setting it is the ``MODE`` latched when the window opened
   * - ``WINDOW``
     - 15:8
     - ``PENDING_EPOCH``
     - the pending epoch number, see `Windows and protocols`_
   * - ``MAP_ADDR``
     - 11:0
     - ``ROW``
     - node identifier {z, y, x} of the row
   * - ``MAP_ADDR``
     - 18:16
     - ``PORT``
     - torus port of the field, 0 to 5
   * - ``MAP_DATA``
     - 29:0
     - ``FIELD``
     - the field at ``MAP_ADDR``, link part and origin part, laid out as in
       `Link map`_
   * - ``MAP_STATUS``
     - 0
     - ``SWEEP``
     - 1 while a sweep of the link map runs or waits to start
   * - ``DEFERRED``
     - 31:0
     - ``COUNT``
     - notices taken into the deferral queue since reset, wrapping, see
       `Deferral and the owed path`_
   * - ``TABLE_SOURCE``
     - 0
     - ``HARDWARE``
     - 0 tables written over APB, 1 tables built by the table compute unit
   * - ``COMPUTE_START``
     - 7:0
     - ``EPOCH``
     - epoch number of the tables to build
   * - ``COMPUTE_STATUS``
     - 0
     - ``BUSY``
     - 1 from an accepted start or a restart until the bank is ready
   * - ``COMPUTE_STATUS``
     - 1
     - ``READY``
     - 1 while the unit holds a ready bank that is not yet committed
   * - ``COMPUTE_STATUS``
     - 2
     - ``REFUSED``
     - the last start was refused, cleared by an accepted start
   * - ``COMPUTE_STATUS``
     - 15:8
     - ``EPOCH``
     - epoch number of the last accepted start
   * - ``COMPUTE_STATUS``
     - 31:16
     - ``RESTARTS``
     - restarts since the last accepted start, saturating at 0xFFFF
   * - ``COMPUTE_NODES``
     - 12:0
     - ``NODES``
     - nodes reached from the root by the last finished computation
   * - ``COMPUTE_CYCLES``
     - 23:0
     - ``CYCLES``
     - cycles of the last finished computation, saturating, see
       `Start, refusal and timing`_
   * - ``COMPUTE_SIGNATURE``
     - 31:0
     - ``SIGNATURE``
     - CRC-32 of the link state of the last finished computation

``TABLE_DIRS`` reads the up directions of the bank that is not active.

.. list-table:: Routing-table entry, in both halves of ``TABLE_DATA``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 2:0
     - ``UP_PORT``
     - next port in the up phase
   * - 5:3
     - ``DOWN_PORT``
     - next port in the down phase
   * - 6
     - ``DOWN_VALID``
     - the destination has a down-phase port
   * - 7
     - ``REACHABLE``
     - the destination is reachable under this table
   * - 8
     - ``DRAIN``
     - drain flag, computed by the hardware
   * - 9
     - ``PARITY``
     - even parity over bits 8:0, computed by the hardware

.. list-table:: ``TABLE_STATUS``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``ACTIVE_VALID``
     - a bank is active, zero from reset until the first commit
   * - 1
     - ``ACTIVE_BANK``
     - index of the active bank, or before the first commit of the bank that
       is not written first
   * - 5:4
     - ``ACTIVE_EPOCH``
     - low two bits of the active bank's epoch number
   * - 9:8
     - ``OTHER_STATE``
     - state of the other bank, 0 idle, 1 writing, 2 ready
   * - 13:12
     - ``OTHER_EPOCH``
     - low two bits of the other bank's epoch number
   * - 16
     - ``COMMIT_REFUSED``
     - the last commit was refused, cleared by an accepted commit
   * - 17
     - ``BEGIN_REFUSED``
     - the last ``BEGIN`` was refused, cleared by an accepted ``BEGIN``
   * - 29:24
     - ``ACTIVE_DIRS``
     - up directions of the active bank

Protocol selection registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These registers hold the settings and the state of the protocol selector. The
thresholds, the policy, ``LOAD_INTERVAL`` and ``PROTOCOL.AUTO`` are latched
when a window opens, as given in `Automatic protocol selection`_.

.. list-table:: Protocol selection fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Description
   * - ``LOAD_INTERVAL``
     - 4:0
     - ``K``
     - the interval is 2^K cycles. A write below 8 stores 8 and a write
       above 16 stores 16
   * - ``LOAD_MEDIUM``, ``LOAD_HIGH``
     - 18:0
     - ``FLITS``
     - load threshold in flits per interval
   * - ``SEVERITY_THRESHOLD``
     - 7:0
     - ``MODERATE``
     - distinct new notices for severity 1
   * - ``SEVERITY_THRESHOLD``
     - 15:8
     - ``SEVERE``
     - distinct new notices for severity 2
   * - ``PROTOCOL_POLICY``
     - 2i+1:2i
     - ``CHOICE``\ i
     - protocol for load class c and severity s, i = 3c + s, coded as
       ``PROTOCOL.MODE``
   * - ``SELECT_STATUS``
     - 18:0
     - ``LOAD_COUNT``
     - user flits that left the node in the last completed interval
   * - ``SELECT_STATUS``
     - 21:20
     - ``LOAD_CLASS``
     - load class of the last completed interval
   * - ``SELECT_STATUS``
     - 25:24
     - ``SEVERITY``
     - severity of the protocol in force
   * - ``SELECT_STATUS``
     - 29:28
     - ``PROTOCOL``
     - protocol in force, equal to ``WINDOW.PROTOCOL``
   * - ``SELECT_STATUS``
     - 31
     - ``MEASURED``
     - 1 once an interval has completed since reset

A threshold of 0 is always reached. ``PROTOCOL_POLICY`` may name static, and
its reset value never does. ``LOAD_COUNT``, ``LOAD_CLASS`` and ``MEASURED``
are those of the last completed interval whatever the setting, and
``SEVERITY`` is kept in the manual setting too. While no window is open,
``SEVERITY`` keeps its value of the last cycle of the last window, and it reads
0 from reset until the first window. ``PROTOCOL`` always equals
``WINDOW.PROTOCOL``, which after a window run in the automatic setting keeps
the protocol in force in its last cycle until the next window opens.

Counters
~~~~~~~~

Every counter is 32 bits wide, read only, and wraps. A read includes every
event that happened at the ports at least three cycles before its access phase,
and later events show in later reads. The event is the word on ``phy_rx_i`` for
ports 0 to 5, the last beat of the frame for ``INJECTED``, ``RANGE_DROP`` and
``EJECTED``, and the last beat of the read-back for ``RING_LOST``. ``FLIT_OUT``
of ports 0 to 5 includes a word on ``phy_tx_o`` already in a read two cycles
after it. ``LINK_DOWN`` takes four cycles from a good word with ``train`` = 1
or 3, a replay request past ``REPLAY_LIMIT`` or the access phase of a
``LINK_ENABLE`` or ``LINK_RETRAIN`` write, and five from that of a
``FAULT_DECLARE`` write. An event inside the router, a time-out included, is in
every read three or more cycles after it.
Every counter reads zero after reset until a unit reports an event that it
counts. Leaving reset is not counted.

.. list-table:: Counters
   :header-rows: 1

   * - Index
     - Port counter
     - Counts on ports 0 to 5
     - Node counter
     - Counts
   * - 0
     - ``FLIT_IN``
     - flits accepted
     - ``INJECTED``
     - frames taken whole by the injection unit
   * - 1
     - ``FLIT_OUT``
     - data words on ``phy_tx_o``, new or resent
     - ``EJECTED``
     - frames whose last beat was taken
   * - 2
     - ``CRC_ERROR``
     - words with ``valid`` = 1 and a bad CRC, in every link state
     - ``POISON_DROP``
     - poisoned packets discarded at ejection or in the drain unit
   * - 3
     - ``REPLAY``
     - replays started
     - ``RANGE_DROP``
     - frames dropped at injection
   * - 4
     - ``LINK_DOWN``
     - times the link left the up state
     - ``UNREACHABLE``
     - packets discarded as unreachable, when the head leaves its input
   * - 5
     -
     -
     - ``DRAINED``
     - packets drained, when the head leaves its input
   * - 6
     -
     -
     - ``RING_LOST``
     - drained packets lost at a ring read-back error

On port 6 ``FLIT_IN`` counts flits leaving the injection unit into the crossbar
and ``FLIT_OUT`` flits entering the ejection buffer, poisoned ones included.
On port 7 ``FLIT_OUT`` counts flits leaving the crossbar on the drain channel.
The other counters of ports 6 and 7 stay at zero.

Drain ring registers
~~~~~~~~~~~~~~~~~~~~

These registers describe the ring of 512-byte slots in node memory and the
drain buffer (see `Drain unit`_). Software must program the ring before the
first fault and not change it while the ring holds packets. A ``RING_SIZE`` of
0 disables the spill. The ring holds ``RING_SIZE`` packets when full, and
``RING_WRITE_PTR`` equals ``RING_READ_PTR`` both when it is full and when it
is empty (``DRAIN_STATUS.RING_FULL`` tells them apart).

.. list-table:: Drain ring fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Description
   * - ``RING_BASE_LO``
     - 31:9
     - ``ADDR``
     - base address bits 31:9, bits 8:0 of the base are zero
   * - ``RING_BASE_HI``
     - 15:0
     - ``ADDR``
     - base address bits 47:32
   * - ``RING_SIZE``
     - 15:0
     - ``SLOTS``
     - slots in the ring
   * - ``RING_WRITE_PTR``
     - 15:0
     - ``SLOT``
     - slot index written next
   * - ``RING_READ_PTR``
     - 15:0
     - ``SLOT``
     - slot index read back next
   * - ``DRAIN_HIGH_WATER``
     - 15:0
     - ``FLITS``
     - packets spill while the buffer holds more flits than this. A value of
       3072 or more turns the spill off, except when 512 packets are held.
   * - ``DRAIN_STATUS``
     - 11:0
     - ``FLITS``
     - flits held in the drain buffer, including packets being received
   * -
     - 21:12
     - ``PACKETS``
     - whole packets held in the drain buffer
   * -
     - 30
     - ``RING_FULL``
     - every ring slot holds a packet
   * -
     - 31
     - ``SPILL``
     - the spill is on (more flits than ``DRAIN_HIGH_WATER``, or 512 packets)

Table programming and commit
----------------------------

Every torus input and the injection input has its own copy of the routing
table, and every copy has two banks of 4,096 entries indexed by the
destination. Each bank has a state, an epoch and the up directions of the six
torus outputs in that version. A bank is used for routing only while it is
active or ready, and at most one bank is active. Software writes the bank that
is not active, and every write reaches that bank in all seven copies.

.. list-table:: Bank states
   :header-rows: 1

   * - State
     - Meaning
   * - idle
     - holds no valid table. Both banks are idle after reset.
   * - writing
     - being written by software, never used for routing
   * - ready
     - written and waiting for its commit. Escape packets of its epoch are
       routed with it.
   * - active
     - the table of the node. New packets are stamped with its epoch.

After reset the first table is written into bank 1. A table is written and
committed as follows.

#. Write ``TABLE_CTRL`` with ``BEGIN`` and the new epoch, which must be the
   active epoch number plus one (modulo 256) once a table is active. Before
   the first commit after reset any epoch number is taken. The inactive bank
   enters the writing state with that epoch, its up directions are cleared and
   ``TABLE_ADDR`` is set to zero. The node's pending epoch is raised to the
   new epoch when that is ahead of it, or set to it before the first commit,
   without opening a window (see `Windows and protocols`_ and `Epochs after
   reset`_).
#. Write ``TABLE_DIRS`` before the first entry, because the drain flags are
   computed from it.
#. Write all 2,048 pairs through ``TABLE_DATA``. ``TABLE_ADDR`` advances by
   one after every write and wraps from 2047 to 0, and it can be written to
   start elsewhere. Every pair must be written, because entries not written
   since reset are undefined.
#. Optionally read pairs back through ``TABLE_ADDR`` and ``TABLE_DATA``. A
   read returns the pair at ``TABLE_ADDR`` of the writing or ready bank, with
   ``DRAIN`` and ``PARITY``, and leaves ``TABLE_ADDR`` unchanged.
#. Write ``TABLE_CTRL`` with ``FINISH``. The bank becomes ready.
#. Write ``COMMIT`` with the epoch of step 1.

An accepted commit swaps the active bank of all seven copies on the clock
edge that ends its access phase, so routing uses the new bank from the cycle
in which the write takes effect. The old active bank becomes idle, ``ACTIVE_EPOCH`` holds the new epoch
and ``COMMIT_REFUSED`` is cleared. The swap is atomic at packet boundaries,
because a head keeps the bank and epoch it was routed with until its tail has
left, apart from the rerouting of waiting escape heads in
`Escape hops and epochs`_. The injection unit stamps the new epoch on every
head it routes after the swap.

Because a ``BEGIN`` must name the active epoch plus one, epoch numbers are
never skipped and every accepted commit after the first advances the active
epoch by one. The table of the pending epoch can be restarted with another
``BEGIN`` of the same epoch, for example to load a table that also covers a
later fault. The manager of the fabric must write the ready table at every
node before it commits any node, and commit every epoch at all nodes before it
writes the next, so the active epochs of any two nodes are at most one apart.
It must also commit an epoch only once its flood is over, as ``FLOOD_BUSY``
shows (see `Flood busy and commit`_), and a commit is accepted whatever that
bit reads.
The 2-bit epoch in a header is compared with the active epoch of every node the
packet passes, and needs this bound.

Drain flag and parity
~~~~~~~~~~~~~~~~~~~~~

The hardware computes two bits of every entry as the pair is written, and
ignores what software writes in them. ``DRAIN`` is set when a bank is active,
the entry's ``UP_PORT`` is a torus port, and that port is a down channel in the
active bank and an up channel in the writing bank, as in section 2.3 of the
reference paper. ``REACHABLE`` and the down-phase fields do not affect it, so
an unreachable entry can carry a drain flag. The first table after reset has no
drain flags. ``PARITY`` makes the number of ones in the ten entry bits even.
The flags of a pair use the up directions held when the pair is written, and a
later ``TABLE_DIRS`` write does not change pairs already written.

Entries expected from the manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The router does not check table contents. The reference model writes the
entry of a node for its own identifier as reachable, with ``UP_PORT`` and
``DOWN_PORT`` equal to 6 and ``DOWN_VALID`` set, which reads back as 0x0F6, and
writes every unreachable entry, including those outside the programmed torus,
with all four software fields zero. A port whose link is down, or whose
dimension has size 1, is written as a down channel in ``TABLE_DIRS``.

Table computation in hardware
-----------------------------

The table compute unit builds the tables of an epoch at this node from the
link map, so that the manager of the fabric computes and writes no entry.
``TABLE_SOURCE.HARDWARE`` chooses who fills the bank that is not active: 0
(after reset) for software over ``TABLE_CTRL``, ``TABLE_DIRS`` and
``TABLE_DATA`` as in `Table programming and commit`_, 1 for the unit, which is
started with one write of ``COMPUTE_START``. The bank states, the drain flags,
the commit and its epoch rules are the same for both sources. The unit writes
its results through the table manager's write port, which adds ``DRAIN`` and
``PARITY`` as for a pair written over APB.

Link state used
~~~~~~~~~~~~~~~

A computation of epoch e takes port p of node n as live when the dimension of
p has a size above 1 and the map field of row n, port p is not down for e. A
field is down for e when ``DOWN`` is set and either ``PENDING`` is clear or
``EPOCH`` is e or older ((e - ``EPOCH``) mod 256 between 0 and 127). A field
pending with a later epoch is taken as up, so every node builds e from the same
fault set once the flood of e is over, whatever later faults it has heard of.
Only the row of the node being expanded is read. The controller writes both
ends of every link it hears of, and software that writes the map must also
write both ends, because a map whose two ends of a link disagree gives tables
that the reference model does not define.

Result
~~~~~~

The unit writes exactly the entries of `Entries expected from the manager`_
that the reference model computes for the live set above, bit for bit. The
root is node 0 when it has a live port, otherwise the lowest-numbered node
with a live port, otherwise node 0. A link is up from the end with the higher
level in the breadth-first tree from the root, or with the same level and the
higher node identifier. ``UP_PORT`` of a destination d is the lowest port on a
shortest legal up*/down* path from this node to d, ``DOWN_PORT`` the lowest
port on a shortest path that takes only down channels, and ``DOWN_VALID`` is
set when such a path exists and both are 0 otherwise. ``REACHABLE`` is set
only when d is in the tree of the root and a legal path from this node reaches
it. The up directions of
the writing bank are this node's up channels. Only nodes inside the
programmed torus are visited and written. Entries outside it are written as
zero where they share a pair with a torus node, and the other pairs are left
as they were.

``COMPUTE_SIGNATURE`` is a CRC-32 of the link state used, with the
polynomial 0x04C11DB7, the initial value 0xFFFFFFFF, no reflection and no final
inversion. It takes the six live bits of every node of the torus, x fastest,
then y, then z, bit 5 first, one bit at a time as
``crc = (crc << 1) ^ (crc[31] ^ bit ? 0x04C11DB7 : 0)``. Equal signatures at
two nodes mean equal live sets. ``COMPUTE_NODES`` is the number of nodes in
the tree of the root, the root included.

Start, refusal and timing
~~~~~~~~~~~~~~~~~~~~~~~~~

A ``COMPUTE_START`` write is taken in the cycle after its access phase. It is
refused, ``COMPUTE_STATUS.REFUSED`` is set and a ``BEGIN_REFUSED`` event of
source 17 is logged with the first cause that applies.

.. list-table:: Refused starts
   :header-rows: 1

   * - ``INFO``
     - Cause
   * - 2
     - ``COMPUTE_STATUS.BUSY`` is set
   * - 3
     - the bank that is not active is being written over APB
   * - 1
     - a bank is active and ``EPOCH`` is not the active epoch plus one. Before
       the first commit after reset no epoch is refused.

An accepted start clears ``REFUSED``, ``READY`` and ``RESTARTS``, sets
``BUSY`` and ``COMPUTE_STATUS.EPOCH``, and begins the writing bank with epoch
e exactly as a ``BEGIN`` does, including the raise of the pending epoch. The
unit then waits for any sweep of the link map, reads every row of the torus,
runs its three passes, writes the up directions and every entry pair, and
finishes the bank, which becomes ready. ``BUSY`` falls and ``READY`` rises in
the cycle after the bank becomes ready, together with ``COMPUTE_NODES``,
``COMPUTE_CYCLES`` and ``COMPUTE_SIGNATURE``. ``READY`` falls at the commit of
e, at the next accepted start, or at a restart.

The bank is ready at most 16 N + 512 cycles after the later of the accepted
start and the end of the link map's sweep, for N nodes of the programmed torus
(66,048 cycles for 16x16x16 and 1,024 for 4x4x2). ``COMPUTE_CYCLES`` gives
that count for the last computation, from the later of the start (or last
restart) and the end of the sweep.

A new notice of epoch e or older that the controller writes into the link map
while the unit is busy or holds a ready bank of e restarts the computation.
``RESTARTS`` counts it, a ``NOTICE`` event of source 17 with ``INFO`` 5 is
logged, ``READY`` falls, the bank is begun again and the computation starts
over from the map. A notice of a later epoch does not restart it.

Manager flow
~~~~~~~~~~~~

With the hardware source the manager builds and commits epoch e as follows.

#. Read ``WINDOW`` at every node until ``FLOOD_BUSY`` is clear at all of them
   and the pending epochs agree.
#. Write ``COMPUTE_START`` with e at every node.
#. Read ``COMPUTE_STATUS`` at every node until ``READY`` is set at all of them.
#. Read ``WINDOW`` at every node once more. If a flood has started again,
   return to step 1, because a restarted node will report ready again.
#. Compare ``COMPUTE_SIGNATURE`` of every node. Unequal signatures mean that
   the nodes built from different link states.
#. Write ``COMMIT`` with e at every node.

``TABLE_SOURCE`` can be changed only while no window is open, no bank is in
the writing state and the unit is not busy. The manager must finish any map
update at every node before its next start.

Event log and interrupts
------------------------

Units report events to the register block, which keeps them in a log of 64
entries. Each of the 19 sources has a holding register, of one slot for the
controller and the protocol selector and of two slots for every other source.
The holding registers move into the log one entry per cycle, in round-robin
order over the sources that hold an entry, while the log has room, so a
source with an entry is served at least once in every 19 cycles until the log
is full. Each holding register gives its source a free flag. The log and
every holding register are empty after reset, and every free flag is set. A
source logs only the events listed below for it. Link-down and link-up events
carry epoch 0, because the link layer holds no table state. The ejection unit
reports exactly one poison-drop event per poisoned packet it discards and
nothing else, and each is logged or counted as lost.

``EVENT_COUNT`` (bits 6:0) gives the entries in the log, 0 to 64.
``EVENT_DATA0`` to ``EVENT_DATA3`` show the oldest entry and read as zero
while the log is empty. Because they are read in the setup phase, an entry that
enters an empty log in the setup cycle of a read is not yet shown by it. A
write of any value to ``EVENT_POP`` removes the oldest entry.

.. list-table:: Event entry
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Description
   * - ``EVENT_DATA0``
     - 3:0
     - ``KIND``
     - event kind
   * - ``EVENT_DATA0``
     - 6:4
     - ``PORT``
     - port of the event
   * - ``EVENT_DATA0``
     - 15:8
     - ``EPOCH``
     - epoch number of the event, or the 2-bit epoch of the header it carries
   * - ``EVENT_DATA0``
     - 22:16
     - ``INFO``
     - kind-specific information
   * - ``EVENT_DATA0``
     - 28:24
     - ``SOURCE``
     - reporting source
   * - ``EVENT_DATA1``
     - 31:0
     - ``HEADER``
     - routing word bits 31:0 of the packet concerned, or zero
   * - ``EVENT_DATA2``
     - 31:0
     - ``HEADER``
     - routing word bits 63:32, or zero
   * - ``EVENT_DATA3``
     - 31:0
     - ``TIME``
     - core cycles since reset when the entry reached its holding register,
       wrapping

.. list-table:: Event sources
   :header-rows: 1

   * - ``SOURCE``
     - Unit
   * - 0 to 5
     - link layer of port 0 to 5
   * - 6 to 11
     - input of port 0 to 5
   * - 12
     - injection unit
   * - 13
     - ejection unit
   * - 14
     - drain unit
   * - 15
     - table manager
   * - 16
     - reconfiguration controller
   * - 17
     - table compute unit
   * - 18
     - protocol selector

.. list-table:: Event kinds reported in this release
   :header-rows: 1
   :widths: 6 16 12 12 12 24 18

   * - Kind
     - Name
     - Source
     - ``PORT``
     - ``EPOCH``
     - ``INFO``
     - ``HEADER``
   * - 1
     - ``LINK_DOWN``
     - link
     - the port
     - 0
     - bits 1:0 cause, bit 2 set when the far end left the up state
     - zero
   * - 5
     - ``COMMIT``
     - table manager
     - 0
     - named epoch
     - bit 0 the bank that became active
     - zero
   * - 6
     - ``DRAIN``
     - input
     - arrival port
     - header epoch
     - bits 2:0 input channel, bit 3 set when drained by the epoch rules and
       clear when the escape port was down, bit 4 set when drained by the
       window protocol (a time-out in a static or ud-sel/fa-sel window, or
       the static epoch rule)
     - routing word as received
   * - 6
     - ``DRAIN``
     - drain unit
     - 7
     - 0
     - 1 spill started, 2 drain channel out of credit because the buffer is
       full
     - zero
   * - 7
     - ``CUT``
     - input
     - the port
     - header epoch
     - bits 2:0 input channel
     - routing word as received
   * - 7
     - ``CUT``
     - link
     - the port
     - header epoch
     - bits 2:0 channel of the stored packet, bit 3 set when the packet was
       looped back and clear when it was discarded
     - routing word as stored
   * - 8
     - ``UNREACHABLE``
     - input, injection
     - arrival port, 6 for injection
     - header epoch
     - bits 2:0 input channel, 0 for injection
     - routing word as received, or as written by the injection unit
   * - 10
     - ``AXI_ERROR``
     - drain unit
     - 7
     - header epoch for a write, 0 for a read
     - bits 1:0 the error response, bit 2 set for a read-back, bit 3 set when
       a read-back gave a length outside 1 to 9
     - routing word of the spilled packet, or of the first beat read back
   * - 11
     - ``POISON_DROP``
     - ejection, drain unit
     - 6 for ejection, 7 for the drain unit
     - header epoch
     - flits received of the packet, a poisoned tail added by an input
       included
     - routing word of the head flit
   * - 12
     - ``RANGE_DROP``
     - injection
     - 6
     - 0
     - 0 destination out of range, 1 frame too long, 0 for both
     - ``dst`` = ``TDEST``, ``src`` = ``NODE``, ``length`` = beats saturating
       at 15, other fields zero
   * - 13
     - ``COMMIT_REFUSED``
     - table manager
     - 0
     - named epoch
     - bits 1:0 state of the other bank, bits 6:2 bits 4:0 of its epoch
       number
     - zero
   * - 14
     - ``LINK_UP``
     - link
     - the port
     - 0
     - 0
     - zero
   * - 15
     - ``BEGIN_REFUSED``
     - table manager
     - 0
     - named epoch
     - bits 6:0 of the active epoch number
     - zero
   * - 15
     - ``BEGIN_REFUSED``
     - table compute unit
     - 0
     - named epoch
     - 1 epoch not the active epoch plus one, 2 unit busy, 3 bank written
       over APB
     - zero
   * - 2
     - ``NOTICE``
     - table compute unit
     - port of the map write
     - epoch of the map write
     - 5 the computation restarted
     - zero
   * - 2
     - ``NOTICE``
     - controller
     - declared, arrival or resending port
     - epoch of the notice, the pending epoch for a resend
     - 0 declaration, 1 new notice received and recorded (also a looked-up
       notice found new), 2 resend, 3 declaration waiting because the record
       is full, or new notice refused because the record and the deferral
       queue are full, 4 notice refused because its port's lookup slot is
       occupied, 6 new notice deferred because the record is full
     - bits 63:0 of the notice with ``resend`` read as 0, zero for a resend
   * - 3
     - ``WINDOW_OPEN``
     - controller
     - 0
     - pending epoch
     - ``PROTOCOL.MODE`` latched at the opening, in either setting
     - zero
   * - 3
     - ``WINDOW_OPEN``
     - protocol selector
     - 0 for the choice at the opening, 1 for a choice at a severity rise
     - ``WINDOW.PENDING_EPOCH`` in the cycle the choice comes into force
     - bits 1:0 the protocol chosen, bits 3:2 the load class, bits 5:4 the
       severity
     - zero
   * - 4
     - ``WINDOW_CLOSE``
     - controller
     - 0
     - active epoch
     - 0
     - zero
   * - 9
     - ``MERGE``
     - controller
     - declared port
     - the pending epoch the fault joins
     - 0
     - bits 63:0 of the notice

A drained or unreachable packet is counted, and its entry falls due, when its
head leaves towards output 7. An input logs its departure entries in the order
they fell due. A cut is logged only in a cycle in which no departure entry of
the input waits or falls due, so cuts follow every departure that fell due
before them and can follow later ones too. Cuts of several channels follow at
most one per cycle, lowest channel first, and each ``CUT`` carries the routing
word of its own worm's head. The drain unit orders its entries as in `Events
of the drain unit`_, and every other source logs its entries in the order they
arrived. The injection unit hands the log at most one entry per cycle, a
departure entry before a drop that falls due in the same cycle.

An entry of a link, the injection unit, the table manager or the table compute
unit is taken into its holding register in the cycle it arrives, and is lost
when both slots are occupied and neither is emptied in that cycle. This
happens when the source reports more than two entries within one round of the
log, or when the log is full, because a holding register is not emptied until
software pops an entry.

The inputs, the ejection unit and the drain unit wait instead until their
holding register can take the entry, which it can while at most one of its
slots is in use, and they keep waiting entries in the unit. An input keeps up
to four departure entries in a queue besides the one offered on its port, and
one pending cut per channel. The ejection unit keeps up to four poison drops
in the same way. A departure or poison drop that finds its queue full is lost,
and so is a cut of a channel whose previous cut is not yet logged. Up to seven
entries of one input can thus wait, so a loss needs a full log or a run of
entries from one unit faster than one per round of the log. For example, an
input that discards a two-flit packet every second cycle while two other
sources report fills its queue in about 40 cycles.

The reconfiguration controller can raise several events in one
cycle. It keeps them in a queue of 8, in the order arrivals by port, resends
by port, the looked-up resend, declaration, merge, window open, window close,
and hands the oldest to
the log in every cycle in which its holding register can take it. An event that finds that queue
full is lost as well. The protocol selector keeps its choices in a queue of 4
in the same way, and logs them only in the automatic setting. Every lost event
increments ``EVENT_LOST`` (bits 15:0), which saturates at 0xFFFF, and several
events lost in one cycle are all counted.

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` bit k, for k from 1 to 15, is set when an event of kind k falls
due in an input, the ejection unit or the drain unit, whether it is logged
later or lost, and when an event of kind k of any other source reaches the
register block, whether it is taken into its holding register or lost. An
event that waits in the queue of the controller or the protocol selector
reaches the register block when it is handed to the log. Bit 0 (``LOST``) is
set when an event is lost. Writing a one to a bit clears it, and writing
zero leaves it. ``IRQ_ENABLE`` has the same layout. ``irq_o`` is high while
any bit is set in both registers. It follows an event by at most three cycles,
and a clear or enable write by at most two cycles after the access phase.

Reset behaviour
---------------

While ``rst_ni`` is low every register of the block holds its reset value and
no port accepts or offers a transfer.

.. list-table:: Ports in reset and in the first cycle after reset
   :header-rows: 1

   * - Port
     - In reset
     - First cycle after reset
   * - ``phy_tx_o``
     - all zeros
     - all zeros, then from the second cycle after reset an idle word with
       ``train`` = 1 every cycle when the port's ``LINK_ENABLE`` bit is set,
       until training completes
   * - ``phy_rx_i``
     - ignored
     - decoded as in `Training`_, and no data flit is accepted before the link
       is up
   * - injection stream
     - ``TREADY`` low
     - ``TREADY`` low, and low for a first beat until the cycle after the
       first commit
   * - ejection stream
     - ``TVALID`` low
     - ``TVALID`` low, until a whole packet has arrived
   * - ``ring_req_o``
     - all zeros
     - all zeros
   * - APB
     - ``PREADY`` low
     - a transfer whose access phase falls in this cycle gets one wait state
       and then completes normally
   * - ``irq_o``
     - low
     - low

After reset no epoch is active or pending. Until its first commit the node
injects nothing and routes no user flit from its torus inputs, as given in
`Epochs after reset`_. The first grant on a torus port after reset can happen
once its link is up.
A reset in mid-traffic loses every flit inside the router. A frame partly taken
on the injection stream is lost, and the source must send it again from its
first beat. While ``rst_ni`` is low the source may withdraw a beat it offered,
and from the first cycle after reset the AXI4-Stream rules apply again. A
frame partly shown on the ejection stream ends without ``TLAST``, and the node
must discard the beats it has taken of it.

A reset in mid-computation ends the computation and clears
``COMPUTE_STATUS``, ``COMPUTE_NODES``, ``COMPUTE_CYCLES`` and
``COMPUTE_SIGNATURE``. Both banks are idle, and a start can be written in the
first cycle after reset, which waits for the map's reset sweep.

The link map is swept after every reset, one row per cycle from the first
cycle after reset, so ``MAP_DATA`` answers with ``PSLVERR`` until the sweep
ends (4,096 cycles at full size). A reset during the sweep starts it again
from row 0. Notices received meanwhile are recorded, forwarded and
acknowledged as usual, and their map writes wait for the sweep's end.

To its neighbours a reset of one router looks like a node fault. The link of
each neighbour goes down on the first word with ``train`` = 1, or on its
link-down time-out, and must be retrained by software. A retrain is a local reset of one link
layer, with the effects given in `Training`_.

Where requests meet
-------------------

This chapter gives the outcome wherever two requests meet on one address or
resource in this release. Cases of the reconfiguration controller are in the
next chapter.

.. list-table:: Link layer
   :header-rows: 1

   * - Case
     - Outcome
   * - replay request during a replay
     - the replay restarts from the first unacknowledged flit, and a flit
       already read from the store is still sent
   * - acknowledgment time-out and replay request in one cycle
     - one replay, counted once
   * - acknowledgment that passes the replay position
     - the replay continues from the first unacknowledged flit, with the
       timing of `Replay`_
   * - replay request in a word that also makes acknowledgment progress
     - the replay count restarts and this replay counts as the first
   * - replay request decoded in a cycle in which a new flit is sent
     - the replay starts, with the same 4-cycle timing
   * - retrain while flits are still buffered in the far input
     - the far end stays in the reset phase until its input is empty, so this
       end stays in the ready phase and no credit is reset early
   * - retrain of one end while the other is up
     - the other end sees ``train`` = 1 and goes down, and trains after its
       own retrain
   * - retrain while this end holds unacknowledged flits, or a packet whose
       tail it never received
     - training waits in the reset phase until acknowledgments or recovery
       empty the store
   * - far notice in the cycle in which the recovery time-out is reached
     - the notice is taken
   * - declaration and ``LINK_RETRAIN`` in the same cycle
     - the link goes down, and the retrain is ignored
   * - far notice in the cycle in which the link leaves the up state
     - the notice is taken
   * - acknowledgment and far notice in the same cycle
     - both are taken, the notice's number one cycle later, so every packet
       covered by either is freed
   * - words of the old numbering still in the PHY when training completes
     - they precede the far end's first word with ``train`` other than 0 and
       are not taken
   * - acknowledgment outside the window, for example from an old numbering
       or from a far end that was reset
     - ignored

.. list-table:: Switch
   :header-rows: 1

   * - Case
     - Outcome
   * - several heads want the same output channel
     - by class, then round robin within the class
   * - control flit and a body flit of a held packet want one output
     - the control flit is sent, and the body flit follows later on its own
       channel
   * - two control flits want overlapping ports
     - all outputs use one round-robin order of the inputs for control flits,
       so the two are never split between them and neither waits forever
   * - credit return and a flit sent on one channel in one cycle
     - the credit is usable from the next cycle and the flit counts from the
       next cycle
   * - retrain and a flit sent in the same cycle
     - the occupancy restarts at zero and only that flit counts against it
   * - link goes down while heads wait for its port
     - no new packet is granted on the port from the cycle the port stops
       being live, and packets that hold a channel on it keep sending
   * - escape entry and escape head want channel 1 of one port
     - they alternate by the turn in `Escape channel turns`_

.. list-table:: Routing tables
   :header-rows: 1

   * - Case
     - Outcome
   * - two table requests in one cycle
     - cannot happen, because requests come one per APB transfer
   * - ``TABLE_DATA`` write, no bank writing, or read, no bank writing or
       ready
     - ``PSLVERR``, nothing changes, ``TABLE_ADDR`` unchanged
   * - ``TABLE_DIRS`` write or ``FINISH``, no bank writing
     - ``PSLVERR``, nothing changes
   * - ``BEGIN`` with an epoch other than the active epoch plus one, once a
       table is active
     - refused, no bank changes, ``BEGIN_REFUSED`` set, event logged,
       ``TABLE_ADDR`` set to zero, no ``PSLVERR``
   * - ``BEGIN`` while the other bank is writing or ready
     - the bank restarts writing with the new epoch, and the whole table must
       be written again
   * - ``COMMIT`` while the other bank is idle or writing, or with another
       epoch
     - refused, no state changes, ``COMMIT_REFUSED`` set, event logged, no
       ``PSLVERR``
   * - commit in the cycle an escape head is granted an output channel
     - the head keeps its route
   * - commit in the cycle an escape head is routed, or while one waits
       without an output channel
     - the head makes no request in the cycle of the swap, and it is routed
       again under the new table before it bids
   * - commit in the cycle a blocked timer expires
     - both are taken, and the head's entry is read again under the new table
       before it is offered, within the bound of `Escape entry`_
   * - commit while a timed-out head waits for channel 1 of its escape port
     - the head makes no request in the cycle of the swap, and its entry is
       read again under the new table before it bids again
   * - table read of a buffered head and the lookahead of an arriving head in
       one cycle
     - the buffered head reads, and the arriving head is stored unrouted and
       read when it reaches the front of its channel

.. list-table:: Table compute unit
   :header-rows: 1

   * - Case
     - Outcome
   * - ``COMPUTE_START`` in the cycle a commit takes effect
     - cannot happen, because both come one per APB transfer. A start is
       checked against the bank state that includes every earlier commit
   * - controller map write of epoch e or older in the cycle the bank
       becomes ready
     - the computation restarts, ``READY`` does not rise
   * - controller map write of epoch e or older in the cycle of an accepted
       commit of e, or later
     - no restart
   * - ``COMMIT`` while the unit restarts, or in the cycle of its new begin
     - the begin is taken, the commit is refused with ``COMMIT_REFUSED``
   * - table write over APB while the unit is busy or holds a ready bank
     - ``PSLVERR``, nothing changes
   * - ``MAP_DATA`` access while the unit is busy
     - ``PSLVERR``, nothing changes. An access while it holds a ready bank is
       accepted and does not restart it
   * - a refused start and a restart in one cycle
     - both take effect, and only the refusal is logged
   * - two map writes of one notice (origin and far end)
     - two restarts, each counted and logged

.. list-table:: Registers and event log
   :header-rows: 1

   * - Case
     - Outcome
   * - events of several sources in one cycle
     - all kept, order between sources free
   * - link, injection, table manager or compute event while both slots of
       its source's holding register are occupied and neither is emptied
     - lost, counted in ``EVENT_LOST`` and ``IRQ_STATUS.LOST``
   * - input, ejection or drain-unit event while two slots of its source's
       holding register are occupied
     - waits in its unit
   * - departure or poison drop while its unit's queue of four is full
     - lost, counted in ``EVENT_LOST`` and ``IRQ_STATUS.LOST``
   * - cut of a channel whose previous cut is not yet logged
     - lost, counted in ``EVENT_LOST`` and ``IRQ_STATUS.LOST``
   * - drain-unit event while one of its kind waits in the drain unit
     - the waiting one is replaced, counted in ``EVENT_LOST`` and
       ``IRQ_STATUS.LOST``
   * - event lost within two cycles of a write to ``EVENT_LOST``
     - may count before or after the clear
   * - ``IRQ_STATUS`` clear and a new event of that kind in one cycle
     - the bit stays set
   * - ``EVENT_POP`` while the log is empty
     - ignored
   * - pulses of several units on one node counter in one cycle
     - each counts once

.. list-table:: Reset and the first epoch
   :header-rows: 1

   * - Case
     - Outcome
   * - register access whose access phase is in the first cycle after reset
     - one wait state, then as at any other time. A ``BEGIN`` or
       ``COMPUTE_START`` is taken with any epoch and sets the pending epoch, a
       start then waits for the map's reset sweep, a ``COMMIT`` is refused
       because no bank is ready, and ``WINDOW`` reads 0
   * - first ``BEGIN`` or start after reset in the cycle a notice is recorded
     - both take effect. The pending epoch is set to the epoch begun and the
       notice sets or moves the recorded epoch, and no window opens
   * - ``BEGIN`` or start before the first commit while a notice of a later
       epoch is recorded
     - taken, and the window opens at the commit because the recorded epoch
       is ahead of the one committed
   * - reset while a window is open
     - the window, the pending, raised and recorded epochs, the record and
       the active bank are cleared with every other register, and no
       ``WINDOW_CLOSE`` is logged. The node is then as after any reset, and
       notices of the old window that arrive later are recorded and forwarded
       without opening a window
   * - notice arriving in the access-phase cycle of the first commit
     - taken as before the commit, and the window opens in the next cycle
       when its epoch is ahead of the epoch committed
   * - notice arriving in the cycle after the first commit
     - taken under the committed epoch, and only acknowledged when its epoch
       is not ahead of it
   * - declaration in the cycle after the first commit
     - recorded with the pending epoch plus one
   * - a notice naming the far end of a port whose notice waits, recorded in
       the access-phase cycle of the first commit
     - the waiting notice takes that notice's epoch
   * - user head arriving at a torus input in the cycle after the first commit
     - routed under the committed table at once
   * - frame offered at injection in the access-phase cycle of the first
       commit
     - its first beat can be taken from the next cycle

Reconfiguration
---------------

The reconfiguration controller declares faults, floods and acknowledges fault
notices, keeps the window state and the pending epoch, and
tells the links when the far end's notice of a failed link has arrived. The
deadlock detector, the recovery of a failed link's retry store, the drain
unit, and the injection input's blocked timer, escape entry, window gating,
token-bucket throttle and reinjection are described in their own sections.

Control packets
~~~~~~~~~~~~~~~

Control packets are single flits on channel 0, a notice or an acknowledgment.
An acknowledgment repeats every field of the notice it acknowledges other than
``resend``, with ``kind`` 2. A control flit of any other kind is taken and
ignored.

.. list-table:: Control flit (``agr_control_flit_t``)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``kind``
     - 1 notice, 2 acknowledgment (``agr_control_kind_e``)
   * - 2
     - ``resend``
     - 1 on a notice sent again, see `Receiving and sending`_. Zero in an
       acknowledgment, and ignored in a received one
   * - 10:3
     - ``epoch``
     - epoch number of the notice
   * - 22:11
     - ``origin``
     - node that declared the fault
   * - 25:23
     - ``origin_port``
     - its port that went down
   * - 27:26
     - ``fault``
     - 0 loss of signal, 1 time-out, 2 replay limit, 3 software
   * - 35:28
     - ``last_seq``
     - last sequence number the origin accepted on the failed link
   * - 255:36
     - reserved
     - zero

Windows and protocols
~~~~~~~~~~~~~~~~~~~~~

Epoch numbers are 8 bits wide and compared modulo 256. An epoch e is ahead of
the active epoch a when (e - a) mod 256 lies between 1 and 127. The recorded
epoch is the newest epoch of a notice the node has recorded. The raised epoch
is the newest epoch named by an accepted ``BEGIN`` (see `Table programming and
commit`_). The pending epoch is the newer of the two while one of them is
ahead of the active epoch, and the active epoch otherwise. A window is open
while the recorded epoch is ahead of the active epoch, so a ``BEGIN`` raises
the pending epoch without opening a window. Before the first commit after reset
no epoch is active and no window opens, see `Epochs after reset`_. The recorded
epoch takes a declaration or new notice in the cycle after it is recorded or
deferred, so the window opens two cycles after the first one of a newer epoch,
and it closes in the cycle after the access phase of the ``COMMIT`` that makes
the active epoch equal to the recorded
epoch. ``PROTOCOL`` is latched as the window opens and holds until the next
window opens.

A ``BEGIN`` of epoch e raises the pending epoch to e when e is ahead of it, so
a fault declared at a node that has begun e is announced with e + 1 and never
with an epoch that another node may already have committed. The manager makes
one round of ``WINDOW`` reads after its last ``BEGIN`` of an epoch and before
its first commit of it, so that a fault announced with e before a node began e
is in the table of e at every node or the round finds the flood not over.

.. list-table:: Window output of the controller (``agr_window_t``), also read in ``WINDOW``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``open``
     - a window is open
   * - ``protocol``
     - protocol latched at the opening of the window
   * - ``pending``
     - the pending epoch, raised epoch included
   * - ``pending_valid``
     - a pending epoch is set, see `Epochs after reset`_

.. list-table:: Protocols
   :header-rows: 1

   * - Protocol
     - New injection in a window
     - Adaptive packet at time-out in a window
     - Escape packets
   * - static
     - stopped
     - drained
     - drained
   * - ud-sel
     - continues
     - waits, enters escape after commit
     - drained when blocked directly by a fault, or by the drain flag after
       commit
   * - ud-sel/throttle
     - token-bucket throttled
     - as ud-sel
     - as ud-sel
   * - ud-sel/fa-sel
     - continues
     - drained
     - as ud-sel

The torus inputs take the window from the reconfiguration controller as its
open flag, the protocol latched when it opened and the pending epoch number. A
head whose blocked timer expires while the window is open is drained in a
static or ud-sel/fa-sel window. In a ud-sel or ud-sel/throttle window it keeps
bidding for its adaptive ports with the timer expired, and it enters escape in
the first cycle after the window closes unless it was granted an adaptive
channel first.

In a static window every head at the front of a torus input channel that is
routed neither to eject nor to output 7 is drained when its epoch differs from
the low 2 bits of the pending epoch. The epoch of an adaptive head is that of
the table it was routed with, and the epoch of an escape head is its own or
the restamped one. A packet's epoch lies within one of the active epoch and
the pending epoch is at most two ahead of it, so every epoch other than the
pending one is older. The rule reaches heads that were already waiting in
allocation when the window opened, and heads that become the front later, but
not packets that already hold an output channel. Every packet drained by the
window is logged as ``DRAIN`` with bit 4 of ``INFO`` set.

The rule applies to every head that bids in allocation from the cycle after
the window opens up to and including the cycle it closes. A head granted in the
cycle the window opens keeps its output channel, and a head drained by the rule
stays drained after the window closes. Packets that the injection input took
before its stop (see `New injection in a window`_) leave the node during the
window as usual, and the next torus input drains them by the same rule unless
they are ejected there.

An escape packet whose next port is not live is drained in every protocol, as
in `Escape hops and epochs`_. Reinjection of drained packets waits for commit
in every protocol.

Automatic protocol selection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``PROTOCOL.AUTO`` set, the protocol selector chooses the protocol of each
window from the load of the node and the severity of the faults it has heard
of, and gives it to every unit that acts on the window's protocol: the torus
inputs, their deadlock detectors and the injection input. With ``AUTO`` clear
the protocol in force is ``PROTOCOL.MODE`` latched when the window opens, and
the selector changes nothing.

Cycles are counted from the first cycle after reset. In every cycle c the
selector works with a set of settings, made of ``PROTOCOL.AUTO``,
``LOAD_INTERVAL``, ``LOAD_MEDIUM``, ``LOAD_HIGH``, ``SEVERITY_THRESHOLD`` and
``PROTOCOL_POLICY``. While no window is open in cycle c they are the register
values of cycle c, and while a window is open they are those of the cycle
before. A write changes a register from the cycle after its access phase, so a
write whose access phase lies two or more cycles before a window opens applies
to that window, and a later one applies to the next window.

Load
^^^^

The load is the number of user flits that left the node in a measurement
interval. A flit is counted in the cycle it is on the interface: a data word
on ``phy_tx_o`` of a torus port whose channel is not channel 0 and which is
the first transmission of its sequence number (a replay is not counted), and a
beat of the ejection stream with ``TVALID`` and ``TREADY`` high. Up to seven
flits count in one cycle. Control flits, idle words and replays are not
counted.

An interval is 2^K cycles long, with K from ``LOAD_INTERVAL`` (10 after
reset). The first interval starts in the first cycle after reset, and each
interval starts in the cycle after the last one of the one before. When an
interval ends in cycle L, its count is in ``SELECT_STATUS.LOAD_COUNT`` from
cycle L + 2, together with its load class:

.. list-table:: Load class of an interval
   :header-rows: 1

   * - Count
     - Load class
   * - at least ``LOAD_HIGH``
     - 2
   * - below ``LOAD_HIGH`` and at least ``LOAD_MEDIUM``
     - 1
   * - below both
     - 0

The thresholds are those of the settings of cycle L. The load class is 0
until the first interval after reset has completed, and ``MEASURED`` is set
from cycle L + 2 of that interval. The length of the interval in progress in
cycle c is given by K of the settings of cycle c - 1. When K of the settings of
cycle c differs from that of cycle c - 1, the interval in progress ends in
cycle c. It is counted when cycle c is its last cycle under the old K, and
otherwise its flits are discarded. The next interval starts in cycle c + 1
with the new K. A write of a new K outside a window therefore starts an
interval two cycles after its access phase, and a write during a window starts
one in the cycle after the window's first closed cycle. A write of the same K
changes nothing.

Severity
^^^^^^^^

A notice or declaration recorded or deferred by the controller in cycle t is
counted in cycle t + 1, the cycle in which the recorded epoch takes it, when
its epoch is ahead of the active epoch in cycle t + 1 or no epoch is active
yet. Each counted notice
received on a torus port, or found new by a lookup, adds one to the notice
count, which saturates at 255. Each notice is new only once at a node, so
the count is of distinct notices. A counted declaration of one of this node's
ports, by the link, by software or by the far-end rule, and a declaration that
merges into the pending epoch, sets the local flag. The second-epoch flag is
set in a cycle in which the recorded epoch, with the notices counted in that
cycle, is two or more ahead of the active epoch, and never before the first
commit. Forwards of the owed path are
not counted, because their notices were counted when they were deferred.

The count and both flags of cycle c start from zero when no window is open in
cycle c, and from those of cycle c - 1 while a window is open. So the notices
that open a window, counted in the cycle before it opens, count in it. The
severity of cycle c follows from them and the thresholds of its settings:

.. list-table:: Severity
   :header-rows: 1

   * - Condition in cycle c
     - Severity
   * - second-epoch flag set, or notice count at least ``SEVERE``
     - 2
   * - otherwise local flag set, or notice count at least ``MODERATE``
     - 1
   * - otherwise
     - 0

With the reset thresholds of 3 and 5, one link fault elsewhere (two notices)
is severity 0, two link faults elsewhere are 1, and a node fault elsewhere
(six notices) is 2. Severity never falls within a window.

Choice
^^^^^^

The load class of cycle c is ``SELECT_STATUS.LOAD_CLASS`` of cycle c when no
window is open in cycle c, and that of cycle c - 1 while a window is open. It is
therefore taken in the cycle before the window opens and held until the window
closes, so a protocol that lowers the load cannot switch itself off. The
choice of cycle c is field i = 3 x (load class) + (severity) of the policy of
the settings of cycle c. Its reset value is:

.. list-table:: Reset policy
   :header-rows: 1

   * - Load class
     - Severity 0
     - Severity 1
     - Severity 2
   * - 0
     - ud-sel
     - ud-sel
     - ud-sel/fa-sel
   * - 1
     - ud-sel/throttle
     - ud-sel/fa-sel
     - ud-sel/fa-sel
   * - 2
     - ud-sel/throttle
     - ud-sel/fa-sel
     - ud-sel/fa-sel

When a window is open in cycle c + 1 and ``AUTO`` is set in the settings of
cycle c, the protocol in force in cycle c + 1 is the choice of cycle c. A
notice recorded in cycle t therefore changes the protocol from cycle t + 2,
which is also the cycle in which a window opened by it opens. The choice is
made at the opening and changes only when the severity rises, so a window
changes protocol at most twice. Every unit acts on the protocol in force with
the delay it has for the window itself, so the injection input follows one
cycle later. A switch into static drains, from its first cycle, every head at
the front of a torus input channel under the rule of `Windows and protocols`_,
as at a window's opening, and stops new frames at the injection input. A switch
into ud-sel/throttle starts the token bucket full at that point, as at a
window's opening. Packets drained before a switch stay drained.

Every choice in the automatic setting is logged as a ``WINDOW_OPEN`` event of
the protocol selector (source 18) in the cycle the choice comes into force,
with ``PORT`` 0 at the opening and 1 at a severity rise, and with the protocol,
load class and severity of the choice. A rise in the cycle before the opening
is part of the opening's choice, and a rise in a window's last cycle is not a
choice. A ``COMMIT`` whose access phase is in cycle A makes the committed
epoch active from cycle A + 1, so a window that it closes has A as its last
cycle. ``SELECT_STATUS.SEVERITY`` gives the severity of the choice in force
and ``SELECT_STATUS.PROTOCOL`` the protocol in force.

.. list-table:: Where the selector's requests meet
   :header-rows: 1

   * - Case
     - Outcome
   * - notice counted in the access-phase cycle A of a ``COMMIT`` that leaves
       no pending epoch
     - the active epoch changes and the window closes in cycle A + 1, so A is
       the window's last cycle. The notice counts in A, but a choice of A
       would come into force after the window, so it is not made, not logged
       and not shown in ``SELECT_STATUS.SEVERITY``
   * - notice counted in cycle A + 1 of that commit
     - compared with the committed epoch. When its epoch is ahead it opens the
       next window and counts in it, and otherwise it is not counted
   * - severity rise and a commit that leaves a pending epoch, in one cycle
     - the window stays open and the rise takes effect as usual
   * - interval ending in the cycle a window opens, or in one of the two
       cycles before it
     - its class is not used by that window, which takes the class of the
       interval before, and it is used from the next window
   * - register write whose access phase is in the cycle a window opens or in
       the cycle before
     - applies to the next window, and reads back as any other write
   * - ``LOAD_INTERVAL`` write during a window
     - the interval in progress keeps its length until the window closes
   * - two rises in consecutive cycles
     - two choices, each logged, the second in force one cycle after the first
   * - reset while a window is open
     - the selector's registers, counts, load class and severity return to
       their reset values with every other register, and no choice is logged.
       The first interval starts in the first cycle after reset

The network bench computes each node's expected choice from its own count of
the flits that left the node at its interfaces and of the notices delivered to
it, never from the router's registers.

Epochs after reset
~~~~~~~~~~~~~~~~~~

After reset no epoch is active or pending. The first table begun after reset,
by a ``BEGIN`` or by an accepted ``COMPUTE_START``, can carry any epoch number
from 0 to 255, and it sets the pending epoch to that number. Its commit sets
the active epoch. Neither is compared with a reset value, so a node that
rejoins a pod whose epochs have moved on takes the pod's epoch number as its
first. A later ``BEGIN`` or start accepted before the first commit sets the
pending epoch again, so the last one counts. From the first commit on, the
rules of `Windows and protocols`_ apply.

Until its first commit a node has no epoch of its own. It opens no window,
injects nothing, routes no user flit that arrives on its torus inputs, and
records no notice of its own with an epoch it chose. It still receives,
records, forwards and acknowledges notices and writes them into its link map.

.. list-table:: Behaviour before the first commit
   :header-rows: 1

   * - Function
     - Behaviour
   * - notice received
     - taken as in `Receiving and sending`_, except that no notice is old, so
       a notice that misses the record is new (or looked up, with ``resend``
       1) whatever its epoch. It is written into the link map and can restart
       a computation as at any other time.
   * - recorded epoch
     - set by the first notice recorded after reset, and moved to the epoch of
       a later recorded notice when that epoch is ahead of it. Of several
       notices recorded in one cycle the one furthest ahead of the recorded
       epoch is taken, and the highest epoch number when none was recorded
       before.
   * - window
     - never open. ``PROTOCOL`` is latched in every cycle in which a notice is
       recorded, and no ``WINDOW_OPEN`` is logged.
   * - declaration of a port whose link goes down, or by ``FAULT_DECLARE``
     - the port is declared as in `Notices and declaration`_ and the link is
       taken down, but its notice waits. When a notice naming the far end of
       the port is recorded, the waiting notice is recorded with that notice's
       epoch, as a far-end declaration is. Otherwise it is recorded after
       the first commit with the pending epoch plus one, as any declaration.
       It is dropped when the port's link comes up again after training. A
       waiting notice is not counted in ``FLOOD_BUSY`` and logs nothing.
   * - far-end rule
     - unchanged, the notice takes the epoch of the notice received
   * - injection
     - the first beat of a frame is not taken
   * - torus inputs
     - user flits are held unrouted in the input buffer, see below
   * - ``COMPUTE_START``
     - taken with any epoch, refused only while the unit is busy or the
       other bank is written over APB

A declared notice waits for the far end's epoch because the far end needs this
node's last accepted sequence number to loop back, and not discard, the
packets that this node did not accept (see `Recovery`_). The far end declares
the link itself, so its notice reaches this node over the other links.

A torus input of a node that has not committed takes user flits as usual at the
link layer. They are acknowledged and written into the input buffer, but no
head is routed. A head that reaches the front of its channel stays there
unrouted and bids for no output, and the flits behind it stay in the buffer.
Slots are reported freed only when flits leave the buffer, so a channel whose
slots are all taken stops the far end under the send rule of `Credits and the
send rule`_ and nothing is lost. Channel 0 is not held, because the controller
takes every control flit in the cycle it arrives and frees its slot at once,
and channel 0 keeps its two reserved slots, so notices and acknowledgments
always pass. This hold needs no change of the link protocol or of the far end.
Refusing user flits at the link instead would also stop the control flits sent
after them, because the five channels share one sequence space and a refused
flit is replayed with everything behind it.

.. list-table:: Ports of a node before its first commit
   :header-rows: 1

   * - Port
     - Seen there
   * - ``phy_rx_i``
     - data words accepted and acknowledged as in `Sequence numbers and
       acceptance`_, on every channel
   * - ``phy_tx_o``
     - idle words and control flits only. The freed counters of channels 1 to
       4 do not advance, and that of channel 0 advances with every control
       flit taken.
   * - injection stream
     - ``TREADY`` low
   * - ejection stream
     - ``TVALID`` low

A link whose input buffer holds user flits cannot complete training until they
have left it, which is after the first commit (see `Training`_).

At the first commit of epoch e the following take effect.

* Record entries whose epoch is not ahead of e are freed once their map writes
  are done, as at any commit.
* When the recorded epoch is ahead of e, the window opens in the cycle after
  the commit, with the protocol latched as above, and ``WINDOW_OPEN`` is
  logged.
* A waiting declaration is recorded from the cycle after the commit, with the
  pending epoch plus one.
* Every held head is read under the new table through its input's table port
  and routed like an arriving head, the lowest channel of an input first, one
  read per cycle at each input.
* The injection input takes the first beat of a frame from the cycle after the
  commit.

.. list-table:: Epoch fields before the first commit
   :header-rows: 1

   * - Field
     - Reads
   * - ``TABLE_STATUS.ACTIVE_VALID``
     - 0
   * - ``TABLE_EPOCH.ACTIVE_EPOCH``
     - 0, which is no epoch number while ``ACTIVE_VALID`` is 0
   * - ``TABLE_EPOCH.OTHER_EPOCH``
     - epoch of the table begun, 0 before the first ``BEGIN`` or start
   * - ``WINDOW.OPEN``
     - 0
   * - ``WINDOW.PENDING_VALID``
     - 0 until the first accepted ``BEGIN`` or start, then 1 until the next
       reset
   * - ``WINDOW.PENDING_EPOCH``
     - 0 until the first accepted ``BEGIN`` or start, then the epoch of the
       last one accepted
   * - ``WINDOW.PROTOCOL``
     - 0 until a notice is recorded, then the protocol latched as above

Escape entry
~~~~~~~~~~~~

Every adaptive channel (2 to 4) of a torus input has a blocked timer. It
counts the cycles in which the head at the front of the channel is routed to
torus ports as an adaptive packet and is not granted, and it clears when the
head is granted. Heads routed to eject, drain or discard never time out, and
escape packets have no timer. A head first offered to allocation in cycle c
and never granted times out in cycle c + ``BLOCKED_TIMEOUT`` (c + 1 for 0),
and bids as an escape entry from that cycle. A head that arrives at an empty
channel is first offered two cycles after it was on ``phy_rx_i``. The
injection input keeps a timer of its own by the same rules.

When a head times out outside a window and a table is active, the packet
enters escape. Its request changes to channel 1 of the escape port, which is
the ``UP_PORT`` of its destination in the active table, and its hop takes the
active epoch and sets ``escape`` (and ``phase_down`` when that channel is a
down channel). A head whose route was read before the last swap, including a
swap in the cycle it times out, is read again under the active table before it
bids, using the table port ahead of arriving heads as in `Escape hops and
epochs`_. An entry that is unreachable discards the packet, and an escape port
that is not live drains it. An escape entry is not speculative, ranks in class
3 and takes its turn on channel 1 as in `Escape channel turns`_. Once entered,
the packet stays on channel 1 at this node and every later one.

The head crosses the crossbar within 4 cycles of the later of its time-out and
channel 1 of its escape port being available, also when the table swaps in the
cycle it times out while heads arrive back to back on its input. Inside a
window the protocols above decide instead.

Notices and declaration
~~~~~~~~~~~~~~~~~~~~~~~

A notice is identified by its key, the epoch, origin node and origin port. Two
notices with the same epoch and different origins are different notices, and
both are flooded to every node. The controller keeps the notices it is still
sending in a record of 32 entries, with one queued and one expected bit per
torus port, and writes every notice it records into the link map (see `Link
map`_), which holds the fault state of the pod. An entry is freed once none of
its ports is queued or expected, that is once every port it was queued to has
acknowledged it or was declared, and not before both of its map writes are
done. An entry whose epoch is no longer ahead of the active epoch is freed as
well, once its map writes are done. So the record holds the notices in flight
and not the fault set, and nothing bounds the number of notices of one epoch.
A notice of the active epoch or behind is only acknowledged.

A new notice that finds the record full is deferred. It waits in a deferral
queue of 4 entries for its two map writes, which also set ``OWED`` in the
origin part of its origin field, and the origin's row is then marked in the
owed-row vector, one bit per row of the map. The deferred notice is
acknowledged on its arrival port as if it had been recorded, and it is
forwarded later from the map by the owed path (see `Deferral and the owed
path`_). A new notice is refused, and not acknowledged, only when the record
and the deferral queue are both full. The deferral queue empties by map writes
alone, which wait for no neighbour, so two nodes with full records never
refuse each other's notices for long.

A notice that misses the record and the deferral queue is new unless it
carries ``resend``, except while the node defers (see `Deferral and the owed
path`_). A neighbour's first copy of a notice always arrives before that
neighbour's acknowledgment of the same notice, because channel 0 is in order
and a port sends a queued notice before an owed acknowledgment, so a first
copy never arrives after the entry it would hit was freed. Only a resend can,
and a resend that misses the record is looked up in the map, so a node
forwards a notice at most once. A declaration drops the port's queued and
expected bits and can leave an entry with nothing to wait for while the
declared link still delivers the flits it took, for up to two cycles after a
software or far-end declaration. No entry is freed in the cycle of a
declaration or in the two cycles after it, so a first copy taken on the port
then still finds its entry.

A node declares a port down when its link reports down (``LINK_DOWN``), when
software writes ``FAULT_DECLARE`` for a port whose link is up, or by the
far-end rule below. A port that is already declared is not declared again
until its link has come up after training. At the declaration the controller
drops every queued and expected notice and every owed acknowledgment of that
port, and from then on sends nothing on it. A software or far-end declaration
pulses ``link_declare`` for the port in the next cycle, which takes the link
down with cause software.

The declaration records a new notice with the node's own identifier and port
as origin, the link's last accepted sequence number and the link's cause (3
for a software or far-end declaration), and queues it for every other live
port that is not declared. Its epoch is the pending epoch plus one, taken as
the pending epoch stood at the start of the cycle, which a notice recorded in
that cycle or the cycle before has not raised yet. When the pending epoch is already two or more
ahead of the active epoch, the notice takes the pending epoch instead and
``MERGE`` is logged. Before the first commit after reset the notice
waits instead, as given in `Epochs after reset`_. A link-down
declaration is recorded in the cycle of the link's down pulse. A software or
far-end declaration is recorded two cycles after it was made, once the link
has stopped accepting flits, so that the sequence number in the notice is
final. One declaration is recorded per cycle, those waiting first and then the
lowest port. A declaration that finds the record full waits for a free entry
and is never deferred, and the first cycle it waits logs ``NOTICE`` with
``INFO`` 3.

A node that records a new notice naming the far end of one of its own live,
undeclared ports declares that port down at once. The far end of port p is the
neighbour on p, worked out from ``NODE`` and ``TORUS_SIZE`` with wraparound,
and its port opposite to p. The notice of this declaration takes the epoch of
the notice received, also when the pending epoch is newer, because that
epoch's table already excludes the link. A link fault therefore costs one
epoch, whichever end detects it first and whether one or both directions were
cut.

When a notice that is new or already recorded names the far end of a declared
port, the controller pulses ``far_notice`` for that port with ``far_seq``
equal to the notice's ``last_seq``, once per down episode and not before the
port's link reports that it is down.

Receiving and sending
~~~~~~~~~~~~~~~~~~~~~

The controller takes every control flit of every torus input in stage 1, in
the cycle it arrives, and the input frees its slot at once, so receiving never
waits for sending. Acknowledgments owed are kept in a queue of 4 per port.

.. list-table:: Control flits at a torus input
   :header-rows: 1

   * - Flit
     - Action
   * - acknowledgment on a live port
     - the notice with that key is no longer expected on the port; an
       acknowledgment that matches no expected notice is discarded
   * - acknowledgment on a declared port
     - discarded
   * - notice held in the record or the deferral queue, or whose epoch is not
       ahead of the active epoch
     - an acknowledgment is owed on the arrival port
   * - notice that misses the record and the deferral queue, ``resend`` 0,
       while the node does not defer
     - new, see below
   * - notice that misses the record and the deferral queue, ``resend`` 1, or
       any such notice while the node defers
     - held in the arrival port's lookup slot and looked up in the map, see
       below
   * - notice to be held in a lookup slot while the slot is occupied
     - refused: not recorded and not acknowledged, so that the sender resends
       it later, and ``NOTICE`` is logged with ``INFO`` 4

A new notice raises the recorded epoch to its epoch, applies the far-end rule
and owes an acknowledgment on its arrival port, whether it is recorded or
deferred. The new notices of a cycle, arrivals by port, lowest first, then the
looked-up notice decided new, take the free entries of the record first, then
the free places of the deferral queue, and the rest are refused:

.. list-table:: New notice
   :header-rows: 1

   * - Place
     - Action
   * - free record entry
     - recorded and written to the map, queued for every other live port that
       is not declared, and ``NOTICE`` is logged with ``INFO`` 1
   * - record full, free place in the deferral queue
     - deferred, ``DEFERRED`` counts it, and ``NOTICE`` is logged with
       ``INFO`` 6
   * - record and deferral queue full
     - refused: not recorded, not deferred and not acknowledged, so that the
       sender resends it, and ``NOTICE`` is logged with ``INFO`` 3. The
       recorded epoch, the far-end rule and the window are not affected

Free record entries are counted as they stood in the cycle before, so an entry
freed in cycle t takes a notice from cycle t + 2, and free places of the
deferral queue as they stand at the start of the cycle, so a place freed in
cycle t takes a notice from cycle t + 1. A declaration, and then the owed
path, take an entry only when the new notices of the cycle leave one free.

No acknowledgment is owed on a declared port. An acknowledgment that finds its
port's queue full is not sent, and the sender's resend brings the notice
again. Two copies of one notice that miss the record and the deferral queue in
the same cycle count once: when any of them is new (``resend`` 0 while the
node does not defer), the lowest such port takes it as new and every other
copy as held, and otherwise each is held in its own port's lookup slot.

Each torus port has one lookup slot. A held notice reads its origin's field
of the map (row = ``origin``, port = ``origin_port``), and in the cycle after
the field returns it is decided against the record and the deferral queue as
they then stand, that cycle's new notices included. An entry or a deferred
notice whose map write the read did not see is still held then, because it is
freed only after its own writes are done:

* a notice now in the record or the deferral queue is taken as held, and an
  acknowledgment is owed on its arrival port;
* otherwise a notice whose field has ``ORIGIN`` set and a ``NOTICE_EPOCH``
  equal to the notice's epoch has been seen before, and an acknowledgment is
  owed;
* otherwise it is new and is taken as a new notice arriving in that cycle,
  ordered after the arrivals of the cycle, so it is recorded, deferred or
  refused as above;
* a notice whose epoch is no longer ahead of the active epoch is only
  acknowledged.

A notice that misses in cycle t holds its slot from t + 1. Map operations are
issued one per cycle, deferral writes first, then lookups, lowest port first,
then record writes, then the owed path, with at most four in flight, and on an
idle map the decision falls in cycle t + 6. When a decision and an arrival owe
an acknowledgment on one port in the same cycle, the arrival's is queued
first, and with one free place in the port's queue only the arrival's is kept.
A looked-up notice taken as new logs ``NOTICE`` on the slot's port with
``INFO`` 1, 6 or 3 as above, and one found seen logs nothing. The
controller's events of one cycle are queued in the order arrivals, resend
time-outs, the looked-up notice, the declaration, ``MERGE``, window open and
window close.

The slot is free again from the cycle after the decision, and is emptied when
its port is declared, together with a lookup still in flight for it. A notice
to be held on a port declared in the cycle it arrives takes no slot and is
neither acknowledged nor logged. A notice sent by this node carries ``resend``
0 until its entry has been queued again by a resend time-out on any port, and
1 on every copy after that. An entry recorded by the owed path carries
``resend`` 1 on every copy.

The controller sends through input 7 of the switch, one control flit per
cycle, which the crossbar copies to every port the flit names. A port can send
in a cycle when it is live, not declared and channel 0 of its output has a
credit, as the output's state stands at the start of the cycle. The choice of a
flit takes the credit as it stood in the cycle before, and the flit's
allocation cycle takes its own. In a cycle in which no flit is in allocation,
or the flit in allocation is granted or has no port left, the controller
chooses one flit, in this order:

1. the oldest recorded notice queued for a port that can send, for every such
   port;
2. a notice recorded in this cycle, for every live port other than its arrival
   port that can send;
3. an owed acknowledgment, for the next port in round-robin order that can
   send and has none in allocation.

The chosen flit is in allocation in the next cycle and names only the ports it
was chosen for. When all of them can send it is granted on all of them in that
cycle. A port that cannot, because the flit before took its last credit,
because it is no longer live or because it was declared, leaves the flit in
that cycle, nothing is chosen in that cycle, and the flit is granted on the
remaining ports one cycle later.
A notice is queued again in the record for a port that left it, unless the
port was declared. An acknowledgment leaves its port's queue only when it is
granted.

A port whose neighbour returns no credit therefore takes part in no choice, and
the other ports send every control flit as if that port were absent. Its queued
notices and owed acknowledgments wait in the record and in its queue, and go
out when credit returns, or are dropped when the port is declared. Nothing
else of the node waits for it.

Each port sends control flits in this order:

* the notices queued for it in the order they were recorded, older first.
  Notices recorded in the same cycle are ordered by arrival port, lowest first,
  with a declaration after them. A notice queued again, by a resend or because
  it left a flit, keeps its place.
* an acknowledgment only when it was chosen in a cycle in which no notice was
  queued for a port that could send, so a notice queued for a port goes out
  there before the acknowledgments owed on it.
* acknowledgments in the order they were owed.

Each port has a resend timer, which runs while a notice is expected on the port
and restarts at every notice sent on the port and every acknowledgment received
on it. When it reaches ``RESEND_TIMEOUT``, every notice expected on the port
is queued again and ``NOTICE`` is logged with ``INFO`` 2. ``RESEND_TIMEOUT``
of 0 disables resends. ``RESEND_TIMEOUT`` must exceed the longest round trip
of a notice and its acknowledgment over one link, so a port resends only while
its link is failing and stops when the link is declared down.

On an idle path a forwarded notice is on the transmit interface 5 cycles after
it was on the receive interface. When the flit before it took the last credit
of one of its ports, a flit reaches its other ports one cycle later, and the
control flits waiting behind it are one cycle later as well. The origin's
notice is on the transmit interface 4 cycles after its link's down pulse. After a ``FAULT_DECLARE``
strobe, ``link_declare`` follows in the next cycle and the notice is on the
transmit interface 6 cycles after the strobe.

The controller declares a port down at the link and passes it the far end's
notice with its sequence number. The link then frees, loops back or discards
its stored packets as given in `Recovery`_, and without a notice the far node
is taken as failed at the recovery time-out.

.. list-table:: Where notices meet
   :header-rows: 1

   * - Case
     - Outcome
   * - both ends of a link declare in the same cycle
     - two notices of the same epoch, both flooded, each end taking the
       other's as new and passing it to its link as the far end's notice
   * - two distant faults declared before either notice arrives
     - both notices take the same epoch, both reach every node, and one table
       covers both faults
   * - a second fault at a node that has seen epoch e
     - its notice takes epoch e + 1, or e when e is already two ahead of the
       active epoch
   * - a declaration is recorded in the cycle a new notice of epoch e + 1
       arrives, or the cycle after, at a node whose pending epoch was e
     - both take epoch e + 1, as two faults declared before either notice
       arrived
   * - a notice naming the far end of a live link arrives
     - the link is declared here too, with that notice's epoch, before the
       local time-out
   * - a link goes down while notices cross it
     - flits on the wire are lost and flits in the receiving buffer are
       taken, and every node still connected to the origin receives the notice
       over other links
   * - an acknowledgment meets the declaration of its port
     - the acknowledgment is discarded
   * - a notice arrives in the cycle its entry is dropped by a commit
     - it is acknowledged, as a recorded notice or as an old one, and is not
       forwarded again
   * - a far-end declaration names a key the record already holds
     - nothing new is recorded
   * - a neighbour stops returning channel-0 credit while a flood passes
     - the other ports send every notice and acknowledgment without delay, the
       port's own notices and acknowledgments wait and go out in the order
       above once credit returns
   * - a commit while ``FLOOD_BUSY`` is set
     - accepted, see `Flood busy and commit`_
   * - a neighbour's acknowledgment of a notice was lost and it resends the
       notice after this node freed the entry
     - the resend is looked up in the map, found, and only acknowledged
   * - a resend of a notice this node never received
     - looked up, not found, and taken as new
   * - a resend and a first copy of the same notice in one cycle, on two
       ports, while the node does not defer
     - the first copy is new and the resend counts as recorded
   * - a first copy arrives while a resend of the same notice waits in a
       lookup slot
     - the first copy is new, and the resend is acknowledged as recorded when
       its lookup returns
   * - a notice arrives during a sweep of the map
     - recorded, forwarded and acknowledged at once. Its map writes wait for
       the sweep's end and its entry stays held until they are done
   * - two notices name one port with different epochs
     - the field keeps the older epoch whichever arrives first, see `Link
       map`_
   * - a fault is declared after a ``BEGIN`` of e with no window open
     - its notice takes e + 1 and opens the window
   * - the record is full and entries are freed by acknowledgments
     - a notice arriving in the cycle after the entries are freed is still
       deferred, and the entries take new notices from the cycle after that
   * - the same new notice arrives from two ports some cycles apart at a full
       record
     - the first copy is deferred and acknowledged, the second is looked up,
       found in the deferral queue or the map, and only acknowledged. The
       notice is recorded once, by the owed path, and flooded once
   * - six new notices arrive in one cycle at a full record with 4 free places
       in the deferral queue
     - ports 0 to 3 are deferred and acknowledged, ports 4 and 5 are refused
       with ``INFO`` 3 and come back as resends, which are looked up
   * - a notice is deferred into a row the owed path is working on
     - the owed path clears only the bits it recorded, the returned row still
       holds the new ``OWED`` bit, or the row is marked again after it, and the
       notice is forwarded in a later turn
   * - the two ends of a link announce it with epochs e and e + 1 at a node
       whose record is full
     - both notices are deferred, the link part keeps e, each origin part
       keeps its own notice, and the owed path forwards each with its own
       epoch, fault kind and sequence number
   * - a commit of e while notices of e are deferred or owed
     - their map writes are made, without ``OWED`` from the commit on, and
       owed fields of e are cleared and not forwarded, so ``FLOOD_BUSY`` falls
       once they are cleared
   * - a reset while rows are owed
     - the deferral queue and the owed-row vector are emptied and the reset
       sweep clears the map, so nothing is forwarded from before the reset
   * - two notices of one origin port with different epochs are both
       deferred before the owed path reads the row
     - the origin part holds the later one written, and only that one is
       forwarded by the owed path
   * - a notice of one origin port is written between the owed path's read
       of the row and its clear
     - the returned row shows the other epoch, and the owed path forwards
       that notice as well

Deferral and the owed path
~~~~~~~~~~~~~~~~~~~~~~~~~~

The node defers while its deferral queue holds a notice or a row of its
owed-row vector is marked, both as they stood at the start of the cycle. While
it defers, a first copy of a notice can arrive from a second neighbour after
the first neighbour's copy was deferred and acknowledged, so every notice that
misses the record and the deferral queue is looked up in the map, with
``resend`` 0 or 1. While it does not defer, no first copy is looked up, and a
forwarded notice keeps the 5-cycle path of `Receiving and sending`_.

A deferred notice leaves the deferral queue in the order it entered, once both
of its map writes are done. The origin write (row ``origin``, port
``origin_port``) merges the link part as a recorded notice does and writes the
origin part with ``ORIGIN`` 1, the notice's epoch, fault kind and sequence
number, and ``OWED`` 1. The far-end write merges the link part of the far
end's field only. A deferred notice whose epoch is no longer ahead of the
active epoch when its origin write is issued is written with ``OWED`` 0 and
marks no row. Otherwise the origin's row is marked in the owed-row vector in
the cycle after the origin write is done.

The owed path forwards one marked row at a time, the lowest marked row first,
and starts while the vector has a marked row:

#. It reads the whole row from the map.
#. It takes each field of the row with ``OWED`` 1, lowest port first, as the
   notice of that field's origin part (row and port as origin, ``NOTICE_EPOCH``
   as epoch, its fault kind and sequence number). A notice whose epoch is not
   ahead of the active epoch, that is already in the record, or that is taken
   as new in the same cycle, is passed over. One that the deferral queue still
   holds waits until its map writes are done. Every other one is recorded as a
   new entry, one every two cycles, in a cycle in which the new notices and the
   declaration leave a record entry free, and is queued for every live port
   that is not declared, its arrival port included. The neighbour it came
   from takes it as a resend, finds it in its own map and only acknowledges
   it.
#. It clears ``OWED`` in the fields it recorded or passed over, and only in
   those, by a read-modify-write of the map that returns the row as written.
#. When a cleared field of the returned row holds a ``NOTICE_EPOCH`` other
   than the one it read, another notice of that origin port was written
   between the read and the clear, and the owed path takes those fields again
   from step 2 with the returned row.
#. Otherwise it clears the row's mark when the returned row has no ``OWED`` bit
   set, unless the row is marked again in the same cycle, and keeps the mark
   otherwise, so a notice deferred into the row while the owed path worked on
   it is forwarded in a later turn.

``DEFERRED`` counts every notice taken into the deferral queue. It is 32 bits
wide and wraps, and a read returns every deferral made at least two cycles
before its access phase. Recording from the owed path raises no event and is
not counted again, and a notice it records carries ``resend`` 1 on every
copy. A row that the owed
path reads while a deferral into it is still waiting for its origin write is
read without that field, and the row's mark, set after that write, brings the
owed path back to it.

Flood busy and commit
~~~~~~~~~~~~~~~~~~~~~

``FLOOD_BUSY`` (bit 1 of ``WINDOW``) is set while any of these holds at the
node:

* a recorded notice is queued for, or in allocation on, a port that is live
  and not declared;
* a recorded notice was sent on such a port and is not yet acknowledged there;
* a recorded notice has a map write not yet done;
* a lookup slot holds a notice;
* the deferral queue holds a notice, a row of the owed-row vector is marked,
  or the owed path works on a row;
* a declaration of the node waits to be recorded.

The bit is registered, so it rises in the cycle after the first of these
begins and falls in the cycle after the last one ends. Owed acknowledgments do
not count, because the neighbour that sent the notice stays busy until they
arrive. Entries dropped by a commit no longer count.

A forwarded notice keeps its sender busy until the acknowledgment arrives, and
the receiver records or defers the notice, and is busy, before it sends the
acknowledgment. A deferred notice keeps the node busy until the owed path has
recorded it, or passed over it, and cleared its row's mark, and the recorded
entry keeps it busy until every port has acknowledged it. While a notice of any epoch is still travelling, at least one
node is therefore busy, and the sender and receiver of a notice are both busy
for at least L + 6 cycles, L being the PHY latency of the link. The flood of an
epoch and the far-end declarations it causes are over when ``FLOOD_BUSY`` is 0
at every node at once. Software shows this with a round of ``WINDOW`` reads
whose sampling cycles all lie within L + 6 cycles of each other, reading every
node at the same time for example, that finds the bit clear at every node. A
round that finds it set anywhere, or takes longer, is repeated. The manager
must commit an epoch at any node only after such a round.

The router does not check this rule, and accepts a commit whatever
``FLOOD_BUSY`` reads. The commit frees the record's entries that are no longer
ahead of the new active epoch once their map writes are done, with their queued
and expected ports, so the bit can fall through the commit itself, and those
notices are neither sent nor resent again. Deferred notices of such an epoch
still make their map writes, without ``OWED`` when the commit comes before the
origin write is issued, and the owed path passes over the owed fields of such
an epoch, so they are cleared and never forwarded. Such a notice in allocation in the
cycle its entry is freed is withdrawn in that cycle and is granted on no port.
A notice of the committed epoch that arrives later is only acknowledged and is
not written to the map, so its flood stops at that node and the node's map
lacks it, and a far-end notice among them is not passed to its link, whose
recovery then ends at the recovery time-out.

Link map
~~~~~~~~

The link map holds the fault state of the pod as this node has heard it. It
has one row per node, indexed by the node identifier {z, y, x} like the
routing table, and one 30-bit field per torus port of the row. Each field has
two parts. The link part says whether the link is down and with which epoch,
and is merged by every notice that names the port, from either end. The origin
part describes the one notice whose origin is this row's node and this port,
and is written only by that notice. Lookups and deferred forwards read the
origin part, and the table compute unit reads the link part.

.. list-table:: Map field (``agr_map_field_t``), also ``MAP_DATA``
   :header-rows: 1

   * - Bits
     - Field
     - Part
     - Meaning
   * - 7:0
     - ``EPOCH``
     - link
     - epoch number of the link's fault, the older one when the two ends
       announce it with different epochs
   * - 8
     - ``ORIGIN``
     - origin
     - the origin part holds a notice of this row's node naming this port
   * - 9
     - ``PENDING``
     - link
     - ``EPOCH`` has not been committed at this node
   * - 10
     - ``DOWN``
     - link
     - the port is down
   * - 18:11
     - ``NOTICE_EPOCH``
     - origin
     - the epoch carried by that notice
   * - 20:19
     - ``FAULT``
     - origin
     - its fault kind, coded as in the notice
   * - 28:21
     - ``LAST_SEQ``
     - origin
     - its last accepted sequence number
   * - 29
     - ``OWED``
     - origin
     - the notice was deferred and its forward is still owed

Operations
^^^^^^^^^^

The controller drives one operation at a time with a valid and ready
handshake. An operation accepted in cycle t completes in cycle t + 3, and
operations complete in the order they were accepted.

.. list-table:: Controller operations (``agr_map_op_t``)
   :header-rows: 1

   * - ``kind``
     - Operation
     - Result in the cycle of ``op_done_o``
   * - 0, ``MapWrite``
     - merges ``epoch`` into the link part of field (``row``, ``port``).
       With ``origin`` 1 it also writes that field's origin part as
       ``ORIGIN`` 1, ``NOTICE_EPOCH`` = ``epoch``, ``FAULT`` = ``fault``,
       ``LAST_SEQ`` = ``last_seq`` and ``OWED`` = ``owed``
     - ``op_field_o``, the field before the write
   * - 1, ``MapLookup``
     - reads field (``row``, ``port``)
     - ``op_field_o``, the field
   * - 2, ``MapRowRead``
     - reads row ``row``
     - ``op_row_o``, the row
   * - 3, ``MapOwedClear``
     - clears ``OWED`` in the field of every port set in ``clear`` and
       leaves every other bit of the row
     - ``op_row_o``, the row as written

When the controller records a new notice it issues two writes: the origin's own
field (row ``origin``, port ``origin_port``) with ``origin`` 1, and the far
end's field (the neighbour of ``origin`` across ``origin_port`` with
wraparound, the opposite port) with ``origin`` 0, both with the notice's epoch.
A deferred notice issues the same two writes, with ``owed`` on the first as
`Deferral and the owed path`_ gives it. A write merges its epoch E into the
link part as follows, so the link part does not depend on the order in which
the node hears notices.

.. list-table:: Notice write into the link part
   :header-rows: 1

   * - Link part before
     - Link part after
   * - ``DOWN`` 0
     - ``DOWN`` 1, ``PENDING`` 1, ``EPOCH`` E
   * - ``DOWN`` 1, ``PENDING`` 0
     - unchanged
   * - ``DOWN`` 1, ``PENDING`` 1, ``EPOCH`` E, or E ahead of ``EPOCH``
     - unchanged
   * - ``DOWN`` 1, ``PENDING`` 1, ``EPOCH`` ahead of E
     - ``EPOCH`` E

The origin part is written whole by the origin's write, whatever the field
held before, also when the link part is committed and stays unchanged, so a
later notice of the same origin port replaces an earlier one, ``OWED``
included. A write with ``origin`` 0 leaves the origin part as it was.

Every operation sees the map as left by every operation accepted before it,
register accesses and sweeps included. The map is a one-port RAM that is read
when an operation is accepted and written two cycles later. An operation
accepted in the cycle after a write to the same row reads that row before the
write, so the map replaces the row it read with the row written, and
back-to-back read-modify-writes of one row never lose a write. In particular
an ``OWED`` bit written by a deferral survives an owed clear of the same row
accepted in the next cycle unless its port is in ``clear``, and a write
accepted in the cycle after an owed clear merges into the row as the clear left
it. The row returned by the owed clear shows what the clear wrote, and a later
write is not in it. An owed clear acts on the row as it stands when the clear
is taken, so a port in ``clear`` whose origin part was rewritten after the
controller's row read loses the new ``OWED`` bit as well.

Sweeps
^^^^^^

After reset a sweep writes zero into every field, one row per cycle from the
first cycle after reset, so ``MAP_STATUS.SWEEP`` reads 1 for 4,096 cycles at
full size. At every accepted commit of epoch e a sweep visits every row of the
programmed torus, x fastest, then y, then z, and clears ``PENDING`` in every
field whose epoch is e or older ((e - ``EPOCH``) mod 256 between 0 and 127).
The origin part, ``OWED`` included, is left as it is. The controller's owed
path clears the ``OWED`` bits of epochs that are no longer ahead of the active
epoch without forwarding them (see `Deferral and the owed path`_), and keeps
those of later epochs. The commit sweep takes two cycles per row, and ``SWEEP``
is already 1 for a register access that follows the ``COMMIT`` transfer and
stays 1 for at most 2N + 3 cycles for N rows (67 cycles for the 4x4x2 torus).
``SWEEP`` is 1 while either sweep runs or waits to start. During a sweep the
map takes no controller operation and no row read of the table compute unit.
Controller operations wait in the controller, whose record entries and
deferral queue stay held meanwhile, so no notice is lost. A commit during a commit sweep starts another
sweep of the newest committed epoch when the first ends.

Register access
^^^^^^^^^^^^^^^

Software reads and writes single fields through ``MAP_ADDR`` and ``MAP_DATA``
whenever no sweep runs and the table compute unit is not busy, window or not.
``MAP_DATA`` reads all 30 bits with zeros above, and a write takes bits 29:0,
ignores the rest and replaces the whole field, origin part and ``OWED``
included. A write that clears ``OWED`` of a deferred notice cancels its
forward, and one that sets ``OWED`` forwards nothing, because the controller
marks owed rows only for its own deferrals, so software should write ``OWED``
as 0 and write a field only while ``FLOOD_BUSY`` is 0. The manager uses these
writes for links known to be bad when a pod is brought up, for a retrained
link, and for a node that rejoins after its own reset, whose map is otherwise
clear. It must finish each such update at every node before its next
``BEGIN``. A read of ``WINDOW`` shows the pending epoch raised by a ``BEGIN``
when its access phase is at least four cycles after that of the ``BEGIN``, and
a fault declared earlier than that builds on the pending epoch before the
raise.

Operations enter the map one per cycle, except in the cycle in which the RAM is
written. The reset sweep takes every cycle, then a waiting register access
goes first, the commit sweep next, and the controller and the table compute
unit take turns when both wait. A register access therefore waits for the
controller operations that have already started, at most two, and then goes
ahead of the others.

.. list-table:: Where operations meet
   :header-rows: 1

   * - Case
     - Outcome
   * - a deferral's origin write, then an owed clear of the same row one
       cycle later
     - the clear sees the written field, and the new ``OWED`` bit survives
       unless its port is in ``clear``
   * - an owed clear, then a notice write into the same row one cycle later
     - the write merges into the cleared row, and the clear returns the row
       without the write
   * - two notice writes into one row on consecutive cycles
     - both merge, in the order accepted
   * - a row read or lookup one cycle after a write to its row
     - returns the row or field with the write
   * - a software write and a notice write to the same field
     - a notice write that has started is replaced by the software write, and
       one still waiting merges into the written field
   * - a notice write of a link whose two ends announce it with different
       epochs
     - the link part keeps the older epoch, and each end's origin part keeps
       its own notice
   * - a commit while owed bits are set
     - the sweep clears ``PENDING`` and keeps every ``OWED`` bit
   * - a row read of the table compute unit after a notice write
     - returns the row with the write

Flood model
~~~~~~~~~~~

The flood and acknowledgment protocol was model-checked with rumur
(``dv/murphi/agr_flood.m``, run by ``dv/murphi/run_flood.sh``) on four routers
on a ring with two torus ports each, and on two routers joined by two links as
in a dimension of size 2. Every input has a channel-0 buffer of two slots. A
link fault cuts one or both directions and can lose the last message on the
wire, and time-outs are untimed. Each router keeps a record whose entries are
freed on acknowledgment once their map writes are done, a deferral queue in
front of the map, owed-row marks, a link map whose fields have the link part
and the origin part of `Link map`_, the resend bit, one lookup slot per port,
and an owed acknowledgment that can be lost as if its queue were full. A full
record defers a new notice and a full deferral queue refuses it. The owed path
records the owed fields of the lowest marked row and clears their owed bits in
a later step. While a deferral is queued or a row is owed every record miss is
looked up, and a lookup reads the map only once the deferral queue is empty. A
manager starts an epoch once every node's ``FLOOD_BUSY`` is clear, raises the
pending epoch at every node, reads every node again, and commits node by node,
and it can start an epoch that no notice names. Epoch numbers are compared
modulo 256.

The model checks that every notice reaches both ends of every live link and
that their maps agree once the flood is over, that no entry is freed before its
map writes are done, that no node takes a notice as new twice, that a
looked-up notice is found exactly when the node took it, that a deferred notice
is recorded again by the owed path with its own epoch before the node's
``FLOOD_BUSY`` clears, that no commit comes before the flood of its epoch
reached the node, that no fault is announced with an epoch a node has
committed, that no state is stuck with work left, and that the end of the flood
stays reachable. Its scopes, their sizes and what they leave out are listed in
``doc/verification.rst``.

.. list-table:: Findings of the flood model
   :header-rows: 1

   * - Finding
     - Rule taken
   * - an acknowledgment still buffered from a port that was just declared
       down matched nothing
     - an acknowledgment from a declared port is discarded
   * - one link fault cut in both directions opened two epochs, because the
       notice of one end reached the other end before its own time-out, and two
       such faults reached the merge
     - the far-end rule of `Notices and declaration`_
   * - with notices identified by epoch alone, two faults of the same epoch
       stopped each other's flood
     - a notice is identified by epoch, origin node and origin port
   * - without any resend every notice still reached every connected node,
       because control flits are lost only on a link that is then declared
       down
     - resends stay as a guard, bounded by the link-down time-out, and are
       needed for a retrained link
   * - a notice held in channel 0 until every other port could take it could
       form a cycle of waiting channel-0 buffers on a torus, which the model's
       scopes cannot show
     - receiving never waits for sending, and notices are sent from the
       controller's record
   * - with 2-bit epoch numbers, a node still at the old active epoch during
       a commit sweep read its neighbour's notice three epochs ahead as one
       behind
     - 8-bit epoch numbers compared modulo 256
   * - a commit at a node that overtook the far end's notice of the same epoch
       made that notice an old one, which is only acknowledged, so the node's
       failed link never got the far end's sequence number
     - the manager commits an epoch at any node only once the flood of its
       notices and the far-end declarations they cause are over, which
       ``FLOOD_BUSY`` shows
   * - a declaration dropped the last queued and expected ports of an entry,
       which was freed while the declared link could still deliver a
       neighbour's first copy of the notice, so the copy was taken as new and
       flooded again
     - no entry is freed in the cycle of a declaration or in the two cycles
       after it (``agr_tb_ctrl declared_copy``)
   * - the two ends of one link announced it with different epochs, the older
       one took the origin's field and cleared its origin bit, and a resend of
       the origin's notice after its entry was freed was found unseen and
       flooded again
     - an older epoch taking the link part of a field leaves its origin part
       alone, and a looked-up resend is seen when the origin part has the
       origin bit and the notice's epoch (``agr_tb_ctrl origin_kept``)
   * - entries freed before their map writes let a resend's lookup run ahead
       of the write and find the notice unseen
     - an entry is freed only after both map writes are done
       (``agr_tb_ctrl resend_freed``, the ``agr_record_map`` proof)
   * - a manager start with no window open let a fault at a started node take
       the started epoch, which other nodes then committed without it
     - a ``BEGIN`` raises the pending epoch (``agr_tb_ctrl begin_raise``,
       ``agr_tb_net begin_no_window``)
   * - two neighbours with full records, each holding notices queued towards
       the other that the other does not hold, refused each other's notices and
       resends for ever, so the flood never ended
     - a full record defers a new notice through the map, and only a full
       deferral queue refuses one (scope ``record_full_cycle``)
   * - a neighbour's first copy of a notice that the node had deferred missed
       the record and was taken as new, so the notice was flooded twice
     - every record miss is looked up while a deferral is queued or a row is
       owed (scope ``first_copy_unchecked``)
   * - a lookup that read the map before a deferral write of its notice took
       the notice as new
     - the map serves every queued deferral write before a lookup (scope
       ``lookup_before_deferral_write``)
   * - an owed forward sent with the resend bit clear reached the neighbour
       the deferred notice came from, which had freed its entry and took it as
       new
     - the owed path sends with the resend bit set, to every live port
       (scope ``owed_forward_first_copy``)
   * - the owed clear wrote back the row it had read over a deferral into the
       same row, so an owed bit and the row's mark were lost and ``FLOOD_BUSY``
       cleared with the deferred notice never forwarded
     - the owed clear is a read-modify-write of the row as it stands that
       clears only the owed bits recorded, and the mark only when the written
       row holds none (scope ``stale_owed_clear``)
   * - the far end's write of a link overwrote the origin's epoch and owed bit
       in the field, so a deferred notice was never forwarded
     - only the notice whose origin a field names writes its origin part
       (scope ``far_end_origin_write``)
   * - an entry that the owed path recorded when every port of the node was
       declared had no port to wait on and was never freed, so a full record
       held it and a waiting declaration was never recorded
     - such an entry is freed at once, as any entry with no queued or expected
       port

Link replay model
~~~~~~~~~~~~~~~~~

The replay protocol of the link layer, which is built, was model-checked with
rumur (``dv/murphi``, run by ``make model``) before its RTL was written, with
two channels, packets of two flits, a retry store of 5 entries with 2 reserved
per channel, sequence numbers modulo 10, one receive slot per channel and one
word in flight each way, every word possibly corrupted. It checks that store
entries have one owner until their tail is acknowledged, that every flit is
accepted once and in order, that credits are neither lost nor invented, that
the store claim stays within its depth, and that the receiver can always pass
through the whole sequence space again. It explores 1,775,930 states in 44 to
76 seconds on eight threads. It found that an acknowledgment time-out followed
by the acknowledgment of the flits it was about to resend left the replay
position behind the acknowledged point, from which the rule that a replay skips
what a new acknowledgment covers was taken. It leaves out link-down, training,
reset, the skid and the two-cycle grant delay.
