Design review
=============

The plan was reviewed before design work by readers who had only the
requirements and the plan. Each finding below was worked as a concrete case,
and the plan was changed. A second set of cases, found by reading the plan and
the requirements later, follows in the same form. The last column names the
test or run that covers the case, or says that none exists yet, and the cover
point of the test plan that shows the case was reached in ``make coverage``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - A channel holds packet A waiting for Y+ and behind it packet B for this
       node. With one route register per channel, B's eject route replaced A's
       and A was ejected at the wrong node. Queued control flits hit this
       constantly.
     - high
     - The route of every head is stored beside it in the buffer and loaded
       when it reaches the front.
     - ``agr_tb_single queued_routes`` and ``queued_channels`` (adaptive and escape channels). Control flits no longer queue, because the controller takes them on arrival (``agr_tb_ctrl channel_zero``). Cover point ``cover_queued_head``.
   * - A2
     - The node holds ejection back for 40 cycles with a 32-cycle time-out. A
       head routed to eject timed out and entered escape away from its own
       destination, or was drained there.
     - high
     - The blocked timer runs only while the head is routed to torus ports.
     - ``agr_tb_single eject_backpressure`` (torus inputs). The injection input's timer is not covered here. Cover point ``cover_eject_wait``.
   * - A3
     - Misroute limit 0 and the only minimal link of the source down. The
       injected head had no candidate, no timer and no escape port, and blocked
       injection for good.
     - high
     - The injection input has its own table copy and blocked timer and enters
       escape like a torus input.
     - ``agr_tb_single inject_escape`` at time-outs 32 and 64, and
       ``inject_no_drain`` for a head whose escape port is also down. Cover point ``cover_inject_escape_entry``.
   * - A4
     - A head routed to X+ waits and X+ goes down. The next allocation granted
       it a freed X+ channel, and it hung or was discarded without a log entry.
     - high
     - The VC allocator masks candidates with the live ports in every cycle.
       An escape head whose port is down is drained at allocation.
     - ``agr_tb_single cut_waiting`` and ``cut_waiting_log`` (adaptive and escape heads), ``agr_tb_pair link_cut``. Cover points ``cover_candidate_down`` and ``cover_escape_port_down``.
   * - A5
     - A packet whose head crossed the crossbar to X+ in the cycle X+ went down
       was discarded whole, though it never left the node. A cut under load
       also lost the packets inside the replay window.
     - high
     - The retry store keeps each packet until its tail is acknowledged, each
       end's notice carries its last accepted sequence number, and every packet
       the far end did not fully accept is looped back and routed again. On a
       node fault only packets whose head was never sent are looped back.
     - ``agr_link_tb store_full`` shows the store keeping packets until their tails are acknowledged, and ``agr_link_tb recover_notice`` and ``recover_timeout`` show which packets are looped back, freed or discarded for far notices and at the time-out. ``agr_tb_pair link_cut 1 +busy +recovery`` cuts a link under load and delivers every packet intact exactly once, and ``agr_tb_net link_fault`` does so on the 4x4x2 torus in every protocol. The ``agr_retry_store`` proof of ``make formal`` shows that every flit not yet acknowledged stays in an entry of its own and is resent as it was pushed. Cover points ``cover_down_on_head``, ``cover_loop_input_full`` and ``cover_timeout_discard``.
   * - A6
     - Retrain after a cut reset the credits while the far input still held 30
       flits, and 22 flits overwrote others. The same after a router reset.
     - high
     - Retrain completes only when the receiving input and the retry store at
       each end are empty.
     - ``agr_link_tb retrain_busy``, ``retrain_unacked`` and ``recover_retrain``, ``agr_tb_pair reset_traffic``. ``agr_tb_pair retrain`` retrains the far end on its ``LINK_DOWN`` entry, as the manager must. Cover point ``cover_retrain_input_busy``.
   * - A7
     - With chained windows e1 then e2 in ud-sel, a head routed under e0 timed
       out and entered escape after e2's commit still carrying e0, which aliases
       in the 2-bit epoch and gives a wrong drain decision.
     - high
     - Escape entry always uses the active table and epoch, and an entry read
       under an older epoch is read again.
     - Partly. ``agr_tb_single swap_on_timeout`` commits in the cycle a timer expires and checks the hop's port and epoch under the new table, and ``inject_swap_on_timeout`` does the same at the injection input and a torus input with the commit taking effect on and one cycle before the expiry cycle. Chained windows run in ``agr_tb_net second_fault``. ``agr_tb_single commit_busy_escape`` commits while a timed-out head waits for a full escape channel, and requires it to leave on the new table's escape port. Cover points ``cover_entry_reread`` and ``cover_commit_busy_escape``.
   * - A8
     - Two distant faults were both announced with epoch a+1. Deduplication by
       epoch alone stopped each notice partway, so neither reached every node.
     - medium
     - Notices are identified by epoch, origin node and origin port. Every
       distinct notice floods everywhere, and an epoch covers all faults
       announced with it.
     - ``make model`` (flood model, scopes ``two_faults_far`` and ``two_faults_near``), ``agr_tb_pair cut_epoch`` (both ends announce epoch 1 and each takes the other's notice as new) and ``agr_tb_ctrl two_origins``. The ``agr_record`` proof of ``make formal`` shows that the record holds each key (epoch, origin, origin port) once. Cover points ``cover_notice_joins_epoch`` and ``cover_both_ends_declared``.
   * - A9
     - Two copies of a notice arrived together and both went to output 7 with
       the forward, which cost a cycle per hop and missed the 40-cycle flood
       budget over four hops.
     - medium
     - The controller takes control flits from stage 1, only first-seen notices
       are forwarded, and they win every output. Output 7 carries the drain
       channel.
     - ``agr_tb_single notice_forward`` (forward in 5 cycles on every other live port), ``agr_tb_ctrl same_cycle`` (one forward of two copies) and ``agr_tb_pair cut_epoch`` (origin's notice 4 cycles after the link went down). ``agr_tb_net flood`` measures the flood time on the 4x4x2 torus (worst 32 cycles over ten faults). The ``agr_switch`` proof of ``make formal`` shows that a control flit wins every output it asks for. Cover point ``cover_notice_twins``.
   * - A10
     - Stage 2 did credit sums, a six-way maximum, 33 round-robin arbiters and
       the read-address select in series, about 2.3 to 2.9 ns against 2.5 ns.
     - medium
     - Credit rankings, occupancy sums and head pointers are registered. A stage
       that misses moves logic into its neighbours and never adds a stage.
     - ``make synth``, worst paths in ``build/synth/synth.log``. No cover point, because the case is one of timing.
   * - A11
     - A timed-out head's first request was speculative and lost to a streaming
       body flit at the same input, so escape entry took 5 cycles or more.
     - medium
     - Escape-entry requests are not speculative and rank just below control.
     - ``agr_tb_single escape_entry`` at time-outs 32 and 64, with escape packets streaming through the same inputs. Cover point ``cover_entry_over_held``.
   * - A12
     - Drain writes and spill reads on one-port banks of the same parity
       collided every cycle. Writes won, so the spill starved.
     - low
     - On a conflict the read wins and the write waits one cycle in a skid,
       after which the two streams alternate banks.
     - ``agr_drain_tb spill_backpressure`` (drain channel at one flit per cycle
       during the spill, with the write channels stalled), ``read_gaps`` (a spill
       and a reinjection whose reads stop and start) and ``random``. Cover points ``cover_bank_conflict``, ``cover_spill_aw_stall`` and ``cover_spill_w_stall``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Only direction B to A of a link is cut. A declares the link down and
       floods a notice. B still sees the link up, records the notice as seen,
       later times out, waits for a far-end notice that has already passed,
       and at the recovery time-out discards stored packets that A never
       accepted.
     - high
     - A node that receives a notice naming the far end of one of its own links
       declares its end down at once in the same epoch, sends its own notice,
       and recovers with the received sequence number.
     - Rule in the interface specification, ``make model`` (flood model, scope ``one_fault`` with one-way cuts), ``agr_tb_pair fault_declare`` and ``cut_epoch`` with ``+one_way``, ``agr_tb_ctrl far_end`` and ``epoch_alias``. Cover point ``cover_far_end_declare``.
   * - B2
     - Escape heads waiting at a commit keep the route of the old table, skip
       the new drain flag, and with new escape traffic close a cycle of full
       escape queues that never drains.
     - high
     - At the swap every escape head that holds no output channel is routed
       again under the new table, with its drain and restamp rules, before it
       can be granted one.
     - ``agr_tb_single escape_swap``, and ``escape_reread`` for the bound on the read with single-flit packets arriving back to back.
       ``agr_tb_net escape_commit`` checks every escape head that crosses a
       commit on the 4x4x2 torus, with escape heads waiting on the escape
       channel at three nodes when the commit lands. The ``agr_table_swap``
       proof of ``make formal`` shows that a packet keeps its head's bank until
       its tail, and ``agr_table_swap_grant`` that no escape head without an
       output channel is granted in the cycle of the swap (case D1). Cover
       points ``cover_escape_reroute`` and ``cover_old_epoch_arrival``.
   * - B3
     - A hot spot keeps adaptive channels of X+ blocked, and a stream of new
       escape entries, which rank above packets already on the escape channel,
       starves an escape head that has no timer.
     - medium
     - A free escape output channel alternates its grant between heads already
       on the escape channel and new escape entries.
     - ``agr_tb_single escape_turn_entry`` (entries from the timer), ``escape_turn``
       and ``escape_turn_input`` (head and entries on one input), and
       ``escape_turn_order`` (an escape head behind its own input's entries
       against another input's escape heads, which the heads' own order at
       the output lets out after at most one of them). The
       ``agr_switch`` proof of ``make formal`` shows that an entry chosen at its
       input is refused for the turn only in the first cycle a head asks, so an
       input is never held on a refused entry. Cover points ``cover_turn_entry`` and ``cover_turn_head``.
   * - B4
     - With an epoch skipped, a new fault joins an epoch that is already being
       committed, its window closes with a table that still uses the failed
       link, and nodes stand two epochs apart, which the 2-bit field cannot
       order.
     - high
     - Epoch numbers are never skipped. The table manager refuses to begin a
       bank whose epoch is not the active epoch plus one, and every epoch is
       committed at all nodes before the next is written.
     - ``agr_tb_pair tables`` and ``table_refusals``, and ``agr_tb_net no_skip``
       with chained faults and skipped-epoch begins on the 4x4x2 torus. Cover point ``cover_begin_refused``.
   * - B5
     - With channel 0 down to its reserved slots, new notices on a ring each
       wait for a slot held by another new notice, and nothing moves.
     - high
     - A new notice is copied into the controller's resend record on arrival
       and its channel-0 slot is freed. It is sent later from the record, port
       by port.
     - Rule in the interface specification, ``make model`` (flood model), ``agr_tb_single record_full`` (33 notices in a row on one port, each slot freed on arrival) and ``agr_tb_ctrl channel_zero``. In ``make formal``, ``agr_table_swap`` shows that an arriving control flit goes to the controller in its cycle and never into the buffer, and ``agr_record`` that a recorded notice stays pending on every port until that port acknowledges it or is declared. Cover point ``cover_record_refused`` (the 33rd notice, refused by the full record).

Third review
------------

The reconfiguration, recovery and drain plan was read again by one reader with
the requirements, the plan and the interface specification. Its cases are
below, numbered on from the second review.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Fault F1 opens epoch e+1 and F2 opens e+2. During the commit sweep of
       e+1, node Y (active e+1) announces a third fault on its link to Z (still
       at e) as e+3, which a 2-bit comparison at Z reads as one behind. Z only
       acknowledges it, never applies the far-end rule, and later discards
       packets Y never accepted.
     - high
     - The controller, the table manager, the notices and the commit and epoch
       registers count epochs with 8-bit numbers. Headers keep the low 2 bits.
     - ``agr_tb_ctrl epoch_alias`` and ``make model`` (flood model scope
       ``commit_sweep_two_bit`` reproduces the alias with 2-bit epochs and must
       fail, the scopes with commits pass). ``agr_tb_net commit_sweep`` runs the
       sequence on the 4x4x2 torus. Cover point ``cover_notice_three_ahead``.
   * - C2
     - An adaptive head times out in the cycle of a commit. Its escape port
       must be read from the new bank, but back-to-back arriving heads hold the
       input's one-port table, so escape entry waits without bound or an
       arriving head loses its read.
     - high
     - A table read of a buffered head takes the port ahead of the lookahead,
       and the arriving head whose read lost is stored unrouted and read when
       it reaches the front of its channel. The 4-cycle escape-entry bound
       holds at a commit.
     - ``agr_tb_single swap_on_timeout`` (swap on the expiry cycle with single-flit packets arriving back to back on the same input), ``inject_swap_on_timeout`` and ``escape_reread``. Cover points ``cover_swap_on_expiry``, ``cover_inject_swap_on_expiry`` and ``cover_read_deferred``.
   * - C3
     - Drain buffer and ring full. The injection input's front packet is routed
       to output 7 and waits for drain credit, while the only way to free drain
       space is reinjection through that same input. The node hangs.
     - high
     - Discarded packets pass output 7 without buffer space or credit, and the
       injection input never sends a packet to output 7 for draining.
     - ``agr_drain_tb capacity`` (discarded packets pass with no credit left),
       ``agr_tb_single parity`` (a discard on channel 1) and
       ``inject_no_drain`` (the injection input keeps a packet that would be
       drained), and ``drain_full_inject`` (buffer and ring full, an
       unreachable and a timed-out packet at the injection input, reinjection
       completing). Cover points ``cover_discard_no_credit``, ``cover_inject_discard`` and ``cover_ring_full``.
   * - C4
     - A spilled packet's write burst gets SLVERR and the packet was dropped,
       which breaks exactly-once delivery on an error the block can absorb.
     - medium
     - Buffer space is freed only at an OKAY write response. On a write error
       the packet stays in the buffer and is reinjected from there, logged with
       an interrupt. A read-back error is logged, counted and interrupts.
     - ``agr_drain_tb write_error``, ``read_error`` and ``errors``,
       ``agr_tb_single drain_ring`` (write error and interrupt). The
       ``agr_drain_spill`` proof of ``make formal`` (bounded, 20 cycles) shows
       that a spilled packet's space is freed only after an OKAY response. Cover points ``cover_ring_write_error`` and ``cover_ring_read_error``.
   * - C5
     - The requirements give 16 KB of drain buffer per torus input, and the
       plan had 16 KB for the whole node.
     - medium
     - 96 KB in one pool, twelve 256x256 macros in two interleaved banks.
     - ``agr_drain_tb capacity`` (96 KB held without a spill). Cover point ``cover_drain_buffer_full``.

Findings after design
---------------------

Cases found later by the proofs and tests, with the design built, are kept in
the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - An escape head arrives and is routed under the active bank in the cycle
       in which the next epoch is committed. In the swap cycle its request
       still carries the old bank's escape port, the allocator grants it, and
       it leaves without the new table's drain flag or port. Escape entries
       were already held back in that cycle, escape heads were not.
     - high
     - An escape head that holds no output channel makes no request in the
       cycle of the swap, as escape entries already did, and is routed again
       under the new table before it bids.
     - The ``agr_table_swap_grant`` proof of ``make formal`` (it found the
       case), the swap checker in every ``agr_tb_single`` test, and
       ``agr_tb_single escape_swap_grant`` with a moved escape port and with a
       drain flag, both of which fail on the design without the fix.
   * - D2
     - A port stops being live while its link stays up and it is not declared
       (its ``LINK_ENABLE`` bit cleared before the link reacts, or its
       dimension set to size 1) in the cycle a notice is in allocation for it.
       The request left the port out without handing it back, so the notice
       was neither queued nor expected there, was never sent on that port,
       and no longer counted in ``FLOOD_BUSY``.
     - high
     - A port that cannot send, for want of a credit or because it is no
       longer live, leaves the request and its notice is queued again in the
       record, unless the port is declared.
     - The ``agr_record_pending`` proof of ``make formal`` (it found the
       case), the record checker in every ``agr_tb_ctrl`` test, and
       ``agr_tb_ctrl live_leave``, which fails on the design without the fix.
   * - D3
     - A commit drops the entry of a notice that is in allocation, waiting
       for its other ports after one without credit left it. The request
       kept ``FLOOD_BUSY`` set while it lasted and was granted after the
       commit, so a notice of the committed epoch still went out.
     - medium
     - The request keeps the epoch of its notice in a register and is
       withdrawn in the cycle the commit drops the entry, as is a notice
       taken from an entry dropped in the cycle it was chosen. Its ports go
       back to the record with the entry, and it counts in ``FLOOD_BUSY``
       only as long as the entry does.
     - The ``agr_record_busy`` proof of ``make formal`` (it found the case),
       the record checker, and ``agr_tb_ctrl commit_refused``, which fails on
       the design without the fix.
   * - D4
     - One direction of a link is cut while a worm from that link's input
       passes through to another output and a packet sent on the link is
       looped back on the worm's channel. The looped-back head reaches the
       input before the cut worm's poisoned tail is sent, is taken as a body
       flit of the open worm and leaves inside it. The worm's packet is
       delivered twice and the looped-back one never (random network seed
       116).
     - high
     - The link holds a looped-back head while the input owes a poisoned
       tail on its channel, so the tail closes the worm first. The
       specification states the rule under link recovery.
     - ``agr_tb_pair loop_cut`` seeds 2 and 4, which fail on the design
       without the fix, the recovery assertion on looped-back heads in every
       test, and ``agr_tb_net random 116``.

Code review of the built design
-------------------------------

The landed design was read again against the requirements' RTL rules and its
own benches before release. These cases were found and fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - ``agr_reconfig`` held about 670 lines of logic ahead of its
       assertions, and ``agr_csr`` about 610, past the split at about 600
       lines that the RTL rules set.
     - low
     - The controller's event queue is the module ``agr_reconfig_events``,
       and the register block's table access path is ``agr_csr_table``,
       each with its own assertions. The controller synthesizes to the
       same netlist as before. A reading of the old and new register block
       finds its outputs unchanged, because every response is still gated by
       the access phase. No proof of that was completed.
     - Every controller and register test of ``make test``, the record jobs
       of ``make formal``, and ``make pnr UNIT=agr_reconfig`` and
       ``UNIT=agr_csr``, whose routed netlists are proved equal to the new
       RTL.
   * - E2
     - The epoch compare was written out in three controller modules, so a
       change to the rule could reach one of them and not the others.
     - low
     - One function, ``epoch_ahead``, in the package. Mutant row 26 moved
       with its line.
     - ``agr_tb_single record_full`` catches row 26 (``make mutants``).
   * - E3
     - After the register block split, mutant row 19 survived, because the
       only read that caught it moved into the table module.
     - low
     - The pair bench's reset check reads the reset value of every block
       register that it did not read before.
     - ``agr_tb_pair tables`` catches row 19 (``make mutants``).
   * - E4
     - ``agr_tb_pair loop_cut 2`` never reached its case in the coverage
       build, because that build draws other delays for the same seed.
     - medium
     - The test cuts the link in a cycle taken from the PHY monitors (an
       open worm into node 0's X- input and a packet of node 0 open on the
       same channel), not from the random stream.
     - ``agr_tb_pair loop_cut`` seeds 2 and 4 in ``make test`` and
       ``make coverage``.
   * - E5
     - No gate-level test drained a packet, so the drain buffer macros, the
       ring spill and the reinjection feed never ran on the netlist.
     - medium
     - A pair test cuts a link inside packets, drains, spills, reads back and
       reinjects them, and reads the router only at its ports and registers.
     - ``agr_tb_pair drain_reinject`` in ``make test`` and ``make gatesim``.
   * - E6
     - The register header gave no access types, reset values or event info
       fields, and the specification named fewer info bits of
       ``COMMIT_REFUSED`` and ``BEGIN_REFUSED`` than the table manager fills.
     - low
     - The header carries them, and the specification states the whole info
       field of both events.
     - ``dv/model/agr_regs_test.c`` in ``make test`` compares every header
       value with the specification.

Review of table computation in hardware
---------------------------------------

Before the link map was built, the plan with its new section on table
computation in hardware was reviewed by one reader with only the requirements
and the plan. The reader recomputed the compute budget (at most four states
per node and half an entry pair, about 3.9 cycles a state within 16 cycles per
node) and found it reachable. The cases below were checked and the plan was
changed. The link map and the record rework that fix F1 to F3 were built
first, and the table compute unit that completes F2 to F4 after them.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A 16-node board of a 16x16x16 pod loses power, and its 40 outside
       neighbours each declare a port down in one of two epochs. The 32-entry
       record, freed only at commit, takes the first 32 notices at each node,
       a different 32 at each, and refuses the rest. They are resent for ever,
       the flood is never over and the window never closes, in both table
       sources.
     - high
     - Record entries are freed once every port they were queued to has
       acknowledged or gone down, and the fault set of pending epochs lives
       in the link map. A notice that misses the record is new unless it
       carries the resend bit, and a resend that misses is looked up in the
       map. A commit sweep clears the pending bits of its epoch.
     - ``agr_tb_ctrl record_free`` (40 notices of one epoch), ``record_full``,
       ``resend_freed``, ``resend_new``, ``resend_slot``, ``origin_kept`` and
       ``declared_copy``, ``agr_tb_net many_notices``, and the flood model's
       scopes in ``make model``. Cover points ``cover_full_record_freed``,
       ``cover_lookup_seen`` and ``cover_lookup_new``.
   * - F2
     - No window is open and active = pending = 4 after map writes for a
       retrained link. The manager begins 5 everywhere and commits it at the
       z = 0 nodes. A link fault at a z = 1 node is announced as 5, which the
       z = 0 nodes take as their active epoch and only acknowledge. The two
       halves hold different trees in epoch 5.
     - high
     - A ``BEGIN`` of e (and, with the compute unit, a start of e) raises the
       pending epoch to e without opening a window, so a later fault takes
       e + 1. The manager makes one round of ``WINDOW`` reads after its last
       ``BEGIN`` and before its first commit.
     - ``agr_tb_ctrl begin_raise`` and ``agr_tb_net begin_no_window``, and
       the flood model's ``start_without_window`` scope, whose copy without
       the raise must fail. Cover point ``cover_pending_raised``. For a start
       of the compute unit, ``agr_tb_single compute_tables`` checks the raise
       with no window open.
   * - F3
     - A retrained link's map fields are cleared at 10 nodes when another
       link fails and a window opens. With map writes refused in a window, 22
       nodes kept the link down, and the tables or signatures never matched.
     - medium
     - Map writes over APB are accepted whenever no sweep (and, with the
       compute unit, no computation) runs, window or not, and the manager
       finishes each map update at every node before its next ``BEGIN``.
     - ``agr_tb_ctrl map_apb`` (fields written and read in an open window) and
       ``agr_tb_net map_window``, also in the hardware source, where every
       node's signature must be equal. ``agr_tb_single compute_pslverr``
       checks that map accesses get ``PSLVERR`` only while a computation
       runs.
   * - F4
     - Node 0 is alive with all six links down. Every node roots at node 1,
       and at node 0 the first pass reaches the other 31 nodes, so the plan
       marked them reachable while node 0's own passes found no port. An
       injected packet with no candidate and no escape port blocked the
       injection input.
     - medium
     - A destination is reachable only when both the pass from the root and
       the pass from this node reach it, as in the model, and the model's
       root rule (node 0, or the lowest-numbered node with a live link) is
       stated in the verification document.
     - The model's root rule is tested by its self-test in ``make test``.
       ``agr_tb_compute isolated_root`` and ``agr_tb_traverse corners`` build
       tables at other nodes with node 0 alive and isolated, and
       ``agr_tb_net node_fault`` with ``+victim=0`` fails node 0 in the
       hardware source with every table checked against the model. Cover
       points ``cover_root_moved`` and ``cover_unreached_source``.

Review of deferred forwarding, the first epoch and protocol selection
---------------------------------------------------------------------

After release 1.1 the plan gained three changes, which one reader with only
the requirements and the plan reviewed before they were built: a notice that
finds the record full is deferred through the link map instead of refused,
no epoch is active or pending after reset until the first table is begun and
committed, and each node can choose its own reconfiguration protocol. The
reader worked the mixed-protocol argument and the two-cycle switch through
ud-sel beside static and fa-sel, a node fault and a second fault that raises
the severity, and found them sound. The cases below were checked and the plan
was changed. G1 to G5 are built in this tree, G5 with the protocol selector.
G6 was found later by the 40-link storm test. Its fix changes the send rule
and was decided from the requirements and the plan, with the storm's
measurements, before it was built.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - Node C's record is full and it defers notice N from X1 and
       acknowledges it. X2 gets N around C and sends C its first copy with
       the resend bit clear, which misses the record, so C takes N as new
       and sends first copies. X1 has freed N and takes it as new too, and N
       floods the pod a second time.
     - high
     - While the deferral queue or the owed-row vector is not empty, every
       record miss is looked up in the map, resend bit or not, and deferral
       writes go ahead of lookups. First copies are not looked up otherwise.
     - ``agr_tb_ctrl defer_two_ports`` and ``defer_lookup_order``, the flood
       model's ``record_full`` scope, whose copy without the lookup
       (``first_copy_unchecked``) must fail in ``make model``. Cover point ``cover_first_copy_looked_up``.
   * - G2
     - A node two hops from C fails and three or four new notices reach C's
       full record in one cycle. A deferred notice had no entry to hold it
       until its map writes, so it could be lost after it was acknowledged.
       The owed path could also write back a stale row over a deferral into
       the same row, losing an owed bit while flood-busy cleared.
     - high
     - A deferral queue of four entries holds deferred notices until their
       map writes, a notice is acknowledged once queued and refused when the
       queue is full, and the queue drains by map writes alone. The owed path
       clears only the owed bits it recorded, by the map's read-modify-write
       with forwarding, and a row's mark only when the written row holds none.
     - ``agr_tb_ctrl defer_queue_full``, ``defer_owed_row`` and
       ``defer_two_full`` (the two full records that refused each other for
       ever in release 1.1), the proof ``agr_defer`` in ``make formal``, and
       the flood model's ``record_full_cycle`` scope, with ``stale_owed_clear``
       as its known-bad copy. Cover points
       ``cover_deferral``, ``cover_deferral_queue_full``,
       ``cover_owed_recorded`` and ``cover_deferral_beside_owed_clear``.
   * - G3
     - Link A.p to B.q fails and both ends announce it. Both notices wrote
       both map fields, each holding one epoch, origin bit, kind and sequence
       number, so the far-end write of the second notice overwrote the
       first's kind, sequence number and owed bit, and with epochs e and
       e + 1 a deferred forward went out with the wrong epoch.
     - high
     - Each map field has a link part (down, pending, the older epoch) and an
       origin part (origin bit, the notice's own epoch, kind, sequence number,
       owed bit) that only the notice whose origin it is writes. Lookups and
       deferred forwards read the origin part.
     - ``agr_tb_ctrl defer_two_epochs`` and ``defer_far_end``, the link map
       proof ``agr_link_map`` in ``make formal``, the flood model's
       ``far_end_origin_write`` copy, which must fail, and the compare of all
       30 bits of every map field in the network tests.
   * - G4
     - Node R resets in a pod at epoch 200 and a retrained link fails before
       R's first table. R announced the fault with its reset pending epoch
       plus one, which its neighbours took as ahead of 200, so windows opened
       across the pod that no commit closed. User packets could also reach R
       before it had a table.
     - high
     - The first begin after reset sets the pending epoch and its commit the
       active one, with any number. Until its first commit a node injects
       nothing, routes no user flit from its torus inputs, announces no fault
       with an epoch of its own, and records, forwards and maps notices
       without opening a window.
     - ``agr_tb_single compute_reset 3 +first_epoch=200`` and
       ``first_epoch`` with first epochs 127, 128, 129 and 255 in both table
       sources, and ``agr_tb_net rejoin``. Cover points
       ``cover_first_commit_high_epoch`` and
       ``cover_first_computed_commit_high_epoch``.
   * - G5
     - The load count was taken at the crossbar, two or more cycles before
       the transmit interface and before ejection backpressure and replays,
       so a count on a threshold gave the design one class and the testbench
       another.
     - medium
     - Load is counted at the interfaces: first transmissions of user flits
       on the six PHY transmit interfaces and beats accepted on the
       AXI4-Stream output, with the interval boundaries there.
     - ``agr_tb_single select_load_count`` (every interval's count against
       the bench's own count at the interfaces, with ejection backpressure
       and a replay) and ``select_threshold`` (counts exactly on each
       threshold). With the bench's transmit count moved two cycles earlier
       in a copy of the bench, 35 of the 81 reads of ``select_load_count 1``
       failed.
   * - G6
     - Forty links of the 4x4x2 torus fail in one cycle. The floods end and
       both epochs commit, but nearly all traffic then runs on the escape
       channel, whose up*/down* routes cross the few live links of the root.
       Escape channels wait for credit, many held to the two reserved slots
       because the far buffer's shared space is full, and the pod delivers
       about 1.8 flits a cycle. Every packet is delivered exactly once, but
       up to 38,000 cycles after the last commit, past the network bench's
       age bound of 33,064 cycles. No cycle of waits, lost credit or starved
       request was found.
     - medium
     - The last 9 of the 38 shared slots (one whole packet) are kept from
       the adaptive channels. An adaptive channel may take a shared slot
       only while fewer than 29 are in use, and the escape and control
       channels take any of the 38. The 2 reserved slots per channel and the
       38 shared slots of the requirements stay, and an adaptive channel
       alone still covers the 24-cycle credit loop with 31 slots. An escape
       channel behind a buffer whose shared part is full of adaptive flits
       then has 11 slots for a 15-cycle loop (L = 3) instead of 2. The
       free adaptive credits of the port ranking count only the adaptive
       part. A later escape entry was not taken, because the heads that
       wait in a window enter escape after the commit in ud-sel whatever
       the time-out.
     - ``agr_tb_single escape_share``, ``send_rule`` and ``buffer_full``,
       ``port_ranking`` (the ranking's free adaptive credits),
       ``agr_tb_ctrl credit_hold``, the transmit monitors' send-rule check
       in every single-router, pair and network test, the proof
       ``agr_output_unit_credit`` in ``make formal`` and cover point
       ``cover_adaptive_full``. ``agr_tb_net storm 1`` and ``storm 2
       +source=hardware`` measure the drain.

Findings after release 1.2
--------------------------

Release 1.2.0 was read again against its specification, its README and the
requirements' sign-off rules. The cases below were found in the design and
the flow and fixed. H2 changes how the inputs, the ejection unit and the
drain unit hand their entries to the event log. That change was written and
then reviewed by one reader with only the requirements, the plan and the
specification before it landed, and the reader's cases follow as H8 on.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Four inputs drain full-rate streams into output 7 while the buffer is
       read for a spill or for reinjection. A read stream has gaps, and after
       each gap the next read meets the next write in one bank. The write
       waits in the skid register, the buffer takes no new write while the
       skid is full, and the skid empties only into the bank the read leaves
       free, so the drain channel ran at 0.937 flit per cycle beside a spill
       and 0.920 beside reinjection.
     - medium
     - The skid holds two writes, and the buffer's ready comes from its count
       alone. In a cycle without a read the oldest waiting write and the next
       one are written together, one to each bank, so the skid empties at
       every gap. Up to two tails can then be written in one cycle, which
       the ready-packet count adds.
     - ``agr_drain_tb read_gaps`` 1 and 2 (WREADY and reinjection
       backpressure, which failed at 0.84 and 0.98 before the fix), and
       ``agr_tb_single drain_write_rate`` 1 to 5 at the router (one flit per
       cycle on output 7 beside a spill, beside reinjection and with no read,
       with and without gaps).
   * - H2
     - Three worms of one input are cut by loss of signal. In the cycles
       after the failure the link, the controller and the ejection unit log
       as well, so the round-robin log leaves the input's holding register
       occupied for more than a cycle. The input handed one cut to the log
       in every cycle without a departure whatever its holding register held,
       so two ``CUT`` entries were logged and one counted in ``EVENT_LOST``
       with the log nearly empty. The ejection unit's poison drops and the
       drain unit's events overran their holding registers in the same way.
     - medium
     - The holding registers of the inputs, the ejection unit and the drain
       unit have two slots, and their free flag is the ready of a valid and
       ready pair. An input keeps four departure entries in a queue and one
       pending cut per channel, the ejection unit four poison drops. An
       entry is lost only when its unit's queue is full, which needs a full
       log or a run of entries from one unit faster than one per round of
       the log.
     - ``agr_tb_single cut_log`` on ports 0, 3 and 5 (three ``CUT`` entries,
       none lost, which found two before the fix), ``drain_event_lost`` and
       every link-fault and node-fault test of ``make test``.
   * - H3
     - After reset, with ``RING_SIZE`` still 0, ``DRAIN_STATUS`` read
       0x40000000. ``RING_FULL`` held because a count of 0 is not below 0
       slots.
     - low
     - The ring is full only when it has slots. Nothing but the status bit
       uses the flag.
     - Every ``agr_drain_tb`` test reads the status after reset with no ring
       slots, and ``agr_tb_pair tables`` and ``reset_traffic`` read
       ``DRAIN_STATUS`` and the ring pointers among the reset values.
   * - H4
     - The unit layouts gave every port a maximum delay of one fifth of the
       period and no driving cell or load, so a layout could not fail on a
       path between units. The path from a link transmitter's ready flag
       through the switch allocator into an input unit's channel state took
       about 2,430 ps of logic in three units, whose layouts each reported
       between 67 and 628 ps of slack.
     - medium
     - ``make synth`` keeps every laid-out unit whole, and the budget step
       times the synthesized router at the unit pins and gives each net
       between units the time halfway between its arrival and its required
       time, so the two sides of a crossing sum to the period less the setup
       uncertainty. Every port has a buffer as its driving cell, a 4 fF load
       and a 20 ps minimum delay, and a layout times its ports from the clock
       at one of its own registers. With these budgets the protocol
       selector, the switch and the input unit first missed setup or hold,
       and the halfway split and the grouping of the input unit's six copies
       mended them without an RTL change.
     - ``make pnr`` (13 of 13 units meet both corners) and ``make synth``,
       which misses the clock by 32.5 ps with the units kept whole (README,
       known issues).
   * - H5
     - ``make pnr`` laid out 12 units and not the protocol selector, which is
       instantiated at the top level and so lies in no other unit, and the
       synthesis report printed no endpoints of the link map, the table
       compute unit or the selector.
     - low
     - The selector is in the unit list, and the report prints the worst
       endpoints of every unit and fails when a unit has no cells.
     - ``make pnr`` and ``make synth``.
   * - H6
     - Every line of ``make test`` started from one and the same register
       image, because a start state drawn per seed had tripped two checks
       that were not disabled in reset: the allocator's channel checks
       (immediate assertions at time zero) and the 1R1W wrapper's same-entry
       check at the first edge.
     - medium
     - Both checks are clocked and disabled during reset, and every line
       draws its start state from its own seed. Two bench monitors read the
       router only after the first rising edge, because a router whose
       synchronized reset starts low from a random state takes its reset
       values at that edge.
     - Every line of ``make test``.
   * - H7
     - Five lint waivers of the top level (``map_op_ready``, ``map_op_done``,
       ``map_op_field``, ``raise_valid``, ``raise_epoch``) gave a reason that
       was no longer true, and would have hidden a later disconnection.
     - low
     - The waivers are deleted. All five signals are connected.
     - ``make lint``.
   * - H8
     - A link fails with worms open on channels 1 and 4 of its input, and
       the cut of channel 4 waits behind a departure while the log is busy.
       Recovery loops a stored packet back on channel 4 before that cut is
       logged. The cut took the routing word of the channel's last head, so
       its ``CUT`` entry named the looped-back packet.
     - high
     - Each pending cut keeps a copy of its own worm's routing word, taken
       when the cut falls due.
     - ``agr_tb_single cut_word``.
   * - H9
     - With H2, ``IRQ_STATUS`` was set when an entry reached its holding
       register. Software that enables only ``UNREACHABLE`` and pops on an
       interrupt lets the log fill with other kinds, and an input's
       ``UNREACHABLE`` then waits in its queue with no interrupt, or is lost
       with only ``LOST`` set, against the specification's three cycles.
     - medium
     - The inputs, the ejection unit and the drain unit report the kinds of
       their events in the cycle they fall due, and the interrupt status is
       set from those reports.
     - ``agr_tb_single irq_waiting``.
   * - H10
     - The specification still gave every source one holding register,
       promised that the inputs, the ejection unit and the drain unit lose
       nothing while the log has room, and that the injection unit loses
       none. An input that discards a two-flit packet every second cycle
       while two other sources report fills its queue in about 40 cycles
       with the log half empty.
     - medium
     - The specification gives the slots, the queues, the seven entries one
       input can hold and the rule that a loss needs a full log or a run
       faster than one entry per round of the log.
     - Specification only.
   * - H11
     - The specification required every source's entries in arrival order,
       but an input logs its cuts only after its waiting departures, later
       ones included, and the drain unit ranked its kinds.
     - medium
     - The specification states the input's rule (departures in order, cuts
       after every waiting departure, lowest channel first) and the drain
       unit's turn order. Arrival order holds for the other sources.
     - ``agr_tb_single cut_log`` (departure entries before the cuts).
   * - H12
     - A link goes down and its far notice arrives at once. The reader
       worked ``LINK_DOWN`` and recovery's first ``CUT`` into consecutive
       cycles, where the link's single holding register would lose the cut
       with the log nearly empty. The design already holds back recovery's
       first packet until 18 cycles after recovery starts, which the
       specification did not say, so that case does not arise. A last
       ``CUT`` followed within a round of the log by ``LINK_UP`` after a
       retrain could still be lost in the same way.
     - medium
     - Every source that does not read the free flag has two slots, and the
       specification gives the link's spacing from its ``LINK_DOWN``. A link
       loses an entry only when the log was full since its entry before the
       previous one.
     - ``agr_tb_single link_event_pair`` (five links cut under traffic, every
       ``LINK_DOWN`` and ``CUT`` logged, the first ``CUT`` of each link 23
       cycles after its ``LINK_DOWN``, none lost). No test retrains a link
       right after its last ``CUT``.
   * - H13
     - The injection unit's ``UNREACHABLE`` and ``RANGE_DROP`` of one cycle,
       and the compute unit's two restarts of one notice, reached a single
       slot one cycle apart and could be lost with the log almost empty.
     - low
     - Both sources have two slots like the links, and the specification
       gives their loss rule.
     - No test of its own. The injection and compute tests of ``make test``
       check that no entry is lost in their cases.
   * - H14
     - The drain unit offered its waiting events by rank. With a full buffer
       that raises ``DRAIN`` each time its queue becomes full, faster than
       the log serves the unit, ``AXI_ERROR`` and ``POISON_DROP`` were never
       offered and each new one replaced the last.
     - medium
     - The drain unit offers its five kinds in turn, starting after the
       kind it offered last.
     - No test reaches the starvation case. ``agr_tb_single
       drain_event_lost`` and the ``agr_drain_tb`` error tests check that
       every drain-unit event is logged or counted as lost in the new order.
   * - H15
     - The protocol selector offered the oldest entry of its queue in every
       cycle, and the log counted it as lost in every cycle in which its
       holding register was occupied, although the selector kept it and
       logged it later. Found by the top level's new check that the
       controller and the selector offer an entry only to a free holding
       register, in ``agr_tb_net random 5``.
     - medium
     - The selector offers an entry only in a cycle in which it hands it
       over, as the controller does.
     - The top level's assertion in every test, ``agr_tb_net random 5``.
