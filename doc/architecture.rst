Architecture
============

Leticia-NoC is a 2D mesh of identical tiles. Every tile holds one five-port virtual-channel router (``lnc_router``), one network interface and one register block (``lnc_regs``). Routers talk to their four neighbors over point-to-point links that carry one flit per cycle in each direction, each link word protected by a CRC-16 and a go-back-N replay buffer. Packets normally travel by lookahead XY wormhole routing. When a packet meets a dead link or router, the router where it meets it (the switch router) sends a probe on a separate recovery VC class. The probe reserves a path hop by hop, backtracks where it cannot go on, and releases the packet's data behind it at a distance of K hops. An attempt that finds no path and met no busy VC ends the packet with DECERR, and every other failed attempt is retried. Input buffers are pools of physical slots behind a redirection table, tested in operation one slot at a time and retired onto spares when they fail.

The scheme of switching from wormhole routing to pipelined circuit switching at a fault follows "Hybrid fault-tolerant routing algorithm based on pipelined circuit switching" (sections 3.1.1 and 3.1.2). The slot test, the flag checks and the redirection table follow "Design of fault-tolerant router for online FIFO fault detection on network-on-chip" (sections 1.2, 2.1 to 2.3). What the ports and registers show is specified in *Interface*.

Units
-----

=================  ==========================================================================================
Unit               Contents
=================  ==========================================================================================
lnc_mesh_axi       memory build top, a grid of ``lnc_tile_axi`` with flat ports
lnc_mesh_axis      stream build top, a grid of ``lnc_tile_axis``
lnc_mesh_wiring    links and fuse lines between neighboring tiles, shared by both tops
lnc_tile_axi/axis  one router, one NI and ``lnc_regs``
lnc_router         five input units, allocator, crossbar, four links, route and probe logic, fault manager
lnc_ibuf           slot pool of one input port, per-VC logical FIFOs, redirection table, SECDED, credit return
lnc_bist           in-field test of one slot pool, one per input port
lnc_route          lookahead XY routing, fault map use, probe diversion, poisoned tails, one per input port
lnc_probe          probes, circuit setup and teardown, circuit records, claims, reroute cache
lnc_alloc          separable VC and switch allocators with speculation, QoS and age priority
lnc_xbar           crossbar, output registers, per-VC credit counters and advertised depths
lnc_link           CRC, sequence numbers, replay buffer, acknowledgment, heartbeat, error threshold
lnc_fmgr           fault state from fuses, links, pools and software, records of every router and their flood,
                   reach set (``lnc_reach``), interrupt events
lnc_axi_ni         AXI4 network interface (initiator and target sides)
lnc_axis_ni        AXI4-Stream network interface
lnc_regs           APB registers, the handshake into the mesh domain, tile and channel counters
lnc_ram_1r1w       RAM wrapper, macros above 4,096 bits and flops below
=================  ==========================================================================================

Inside a tile, units are joined by the interfaces of ``lnc_pkg``. The modport named first drives the signals that the table lists as the interface's contents.

==================  =====================================  ===================================  =========================================
Interface           Carries                                Driving modport and unit             Receiving modport and unit
==================  =====================================  ===================================  =========================================
lnc_flit_if         flit with sideband                     ``tx``: link receiver, ibuf, xbar,   ``rx``: ibuf, xbar, link transmitter,
                                                           NI (inject), router (eject)          router (inject), NI (eject)
lnc_credit_if       credit, SHRINK and GROW messages       ``tx``: ibuf, link receiver, NI      ``rx``: link transmitter, xbar, NI
lnc_circ_if         circuit and fault-state messages       ``tx``: probe, fmgr, link receiver   ``rx``: link transmitter, probe, fmgr
lnc_link_ctl_if     link status and forced death           ``link``: lnc_link                   ``router``: xbar, fmgr
lnc_ivc_if          front flit state and read grant        ``input_unit``: ibuf                 ``allocator``: alloc
lnc_ovc_if          output VC state and grants             ``output_unit``: xbar                ``allocator``: alloc
lnc_fault_if        fault map, reach set                   ``source``: fmgr                     ``sink``: route, probe
lnc_cfg_if          configuration and router events        ``regs``: lnc_regs (cfg)             ``unit``: router, NI (events back)
lnc_reg_if          register accesses in the mesh domain   ``master``: APB bridge               ``slave``: register file
lnc_bist_if         raw slot access, swaps, depth changes  ``engine``: bist                     ``pool``: ibuf
lnc_probe_in_if     probe arrivals, switching heads,       ``probe``: probe                     ``route``, ``input_unit``,
                    binds, holds, sinks and notices of                                          ``allocator``: route, ibuf, alloc
                    one input port
lnc_probe_out_if    probe flits and returned credits of    ``probe``: probe                     ``datapath``: xbar
                    one output port
==================  =====================================  ===================================  =========================================

Every interface also has a ``mon`` modport where a checker needs one.

The AXI4 NI takes its two AXI4 ports as ``lnc_axi_if``. ``lnc_tile_axi`` has flat AXI4 ports like the top, and two adapters bind them to the NI: ``lnc_axi_flat_to_if`` for the slave port and ``lnc_axi_if_to_flat`` for the master port. A tile with plain ports can be built once and placed as a block, in the simulator as in the layout.

Flits and headers
-----------------

A flit is FLIT_W bits of payload with a sideband (``flit_sb_t``) that travels beside it in the link word and the slot.

==========  =====  ================================================================
Field       Bits   Meaning
==========  =====  ================================================================
kind        2      ``FLIT_BODY`` 00, ``FLIT_HEAD`` 01, ``FLIT_TAIL`` 10, ``FLIT_SINGLE`` 11
vc          4      VC on the hop the flit is crossing
poison      1      the flit, and every later flit of its packet, is not to be trusted
==========  =====  ================================================================

A packet is a head, body flits and a tail, or one single flit. The routing header (``head_t``) is bits 63:0 of the head flit, so the narrowest flit still carries it. Everything above bit 63 and every body flit is payload of the NI.

========  =============  ==============================================================================
Bits      Field          Meaning
========  =============  ==============================================================================
63:56     ttl            probe: remaining TTL of the attempt
55:52     detour         probe: remaining detour budget
51:49     uncommitted    probe: uncommitted hops behind the front (u)
48        hold           probe: hold mode, no hop is committed before COMPLETE
47:46     resp           notice: DECERR or SLVERR
45        fault_ahead    set by an upstream router that sees this head's next port dead
44:41     reserved       zero
40:38     msg            ``msg_e`` message type
37        ret.write      return handle: write transaction
36:31     ret.tag        return handle: transaction tag
30:27     ret.epoch      return handle: epoch of the use (AXI) or reset epoch (stream) of the source
26:25     ptype          ``PKT_DATA`` 0, ``PKT_PROBE`` 1, ``PKT_NOTICE`` 2
24:22     la_port        output port at the router this flit is entering
21:18     age            saturating age, one per hop and per 16 cycles waited
17        qos            1 is high priority
16        mclass         message class (0 requests and stream data, 1 responses, credits, notices)
15:12     src.y          source tile
11:8      src.x
7:4       dst.y          destination tile
3:0       dst.x
========  =============  ==============================================================================

In a data packet or notice of the memory build, bits 63:48 hold the stamp, the slice in which the request entered the network (`Packet lifetime`_, ``lnc_pkg::head_stamp``). In a stream packet they hold the channel's generation in bits 51:48 and zero above, and the other probe fields are zero in every data packet. A probe flit carries its switch router, switch context, launch sequence number and K in the bits of the data head's identity fields, as ``probe_head_t`` in *Probe unit* shows. The ``la_port`` of a head entering router R names R's output port. R computes the port for the next router (XY from that neighbor) in stage 1 and writes it back, together with the incremented age.

VCs are numbered per port. Class c owns numbers c * (NUM_VC + NUM_RVC) onward, normal VCs first and recovery VCs after them (``lnc_pkg::normal_vc`` and ``recovery_vc``). With the defaults, VCs 0 and 1 are normal and 2 to 4 recovery in class 0, and 5 and 6 normal and 7 to 9 recovery in class 1. The local input port has the recovery numbers but no slots for them, because NIs never inject into the recovery class. The NI has ejection buffers for every VC of both classes.

Packet formats
~~~~~~~~~~~~~~

=================  =====  =======  ============================  ===========================================================
Packet             Class  ptype    msg                           Head fields used, payload
=================  =====  =======  ============================  ===========================================================
read request       0      DATA     ``MSG_READ_REQ``              ret (write 0), stamp; AXI AR fields in the payload
write request      0      DATA     ``MSG_WRITE_REQ``             ret (write 1), stamp; AXI AW fields, data beats and strobes
read response      1      DATA     ``MSG_READ_RESP``             ret, stamp, resp of the burst, data beats and per-beat responses
write response     1      DATA     ``MSG_WRITE_RESP``            ret, stamp, resp; single flit
stream data        0      DATA     ``MSG_STREAM_DATA``           channel, sequence number, message marks, beats and TKEEP
stream credit      1      DATA     ``MSG_STREAM_CREDIT``         channel, running total of freed segments
stream sync        0      DATA     ``MSG_STREAM_SYNC``           channel, last sequence number sent, needs no credit
probe              0, 1   PROBE    msg of the packet             ttl, detour, uncommitted, hold, dst, src, mclass, single flit on a recovery VC
notice             1      NOTICE   msg of the failed packet      dst is the failed packet's src, resp, ret and stamp copied, single flit
=================  =====  =======  ============================  ===========================================================

The payload layout of each NI packet (AXI fields, beat packing, strobes) and the packet lengths are given in *NI packet formats*. Routers read only ``head_t`` and the sideband.

Link word and control messages
------------------------------

A link word is ``{link_ctl_t, payload[FLIT_W-1:0], crc[15:0]}``, so LINK_W = 47 + FLIT_W + 16 (319 at the default width). The CRC is CRC-16-CCITT (polynomial 0x1021, initial value 0xFFFF, MSB first) over the control part and the payload. The payload is zero in a word without a flit and is still covered.

======  =====================  ==================================================================
Bits    Field                  Meaning
======  =====================  ==================================================================
46      has_flit               the word carries a flit
45:44   sb.kind                flit sideband
43:40   sb.vc
39      sb.poison
38:36   credit.op              ``CREDIT_NONE`` 0, ``RETURN`` 1, ``SHRINK`` 2, ``GROW`` 3, ``RECALL`` 4, ``YIELD`` 5
35:32   credit.vc
31:29   circ.op                ``CIRC_NONE`` 0, ``ACK`` 1, ``COMPLETE`` 2, ``NACK`` 3, ``KILL`` 4, ``ABORT`` 5, ``FSTATE`` 6
28:25   circ.vc                VC of the circuit on this hop
24      circ.tag               circuit tag of the circuit on this hop
23:20   circ.cause             ttl, busy, budget, dead (bit 23 to 20), accumulated over an attempt
19      circ.cut               KILL only: the sender had sent a flit of the packet onto the dead hop
18:11   circ.info              ACK: hops still to travel
10:7    seq                    sequence number of a word that carries a flit or a control message
6       ack_valid              the ack field is valid
5:2     ack                    last in-order sequence number received on the opposite direction
1       replay_req             replay from the word after ``ack``
0       heartbeat              keep-alive word
======  =====================  ==================================================================

Bit positions are those of ``link_ctl_t`` within the control part (bit 46 is link word bit LINK_W - 1). An ``FSTATE`` message takes bits 28:11 as a whole (``fstate_msg_t``), so the link word keeps its width: the router whose record it carries in bits 28:21 (y in 28:25, x in 24:21), that router's router-dead bit in bit 20, its four link-dead bits in bits 19:16 (by mesh index) and zero in bits 15:11.

Router pipeline
---------------

A head spends three cycles in a router and one on the link, so a hop takes four cycles at zero load.

=====  =====  ===============================================================================================
Cycle  Stage  Work
=====  =====  ===============================================================================================
1      BW/RC  The input register holds the link word. The link checks CRC and sequence. ``lnc_route`` reads la_port, computes the next router's port, rewrites la_port and the age, and flags a switch if the port is dead. ``lnc_ibuf`` SECDED-encodes and writes the slot with its route fields and updates the VC's registered front state, with a bypass when the VC was empty. The 2-bit priority class is registered.
2      VA/SA  VC allocation for heads and speculative switch allocation run in parallel, with switch allocation for body flits. The grant drives the VC's registered front-slot address into the RAM read port. The output unit registers the grant and decrements the credit counter.
3      ST     RAM read, SECDED correction (poison on an uncorrectable error), crossbar by the registered input port, VC replaced by the registered output VC, output register.
4      LT     The link transmitter adds sequence number, acknowledgment and CRC. The neighbor's input register captures the word at the end of the cycle.
=====  =====  ===============================================================================================

Allocation is separable for both VCs and the switch (input arbitration, then output arbitration). A speculative switch grant is used only if the same cycle's VC allocation succeeds, and speculative requests are masked by non-speculative requests at the same output. Priority is the registered 2-bit class (QoS first, then age; a low-QoS head with saturated age competes as high QoS), then masked round-robin, so no packet starves. A normal output VC is free again once its tail has been granted. The downstream FIFO may then hold the end of one packet and the start of the next, so route fields travel with each head in its slot and a VC's route state is loaded when a head reaches the front. A recovery output VC is free only when all its credits have returned and its circuit record has been released (see `Circuit records`_).

During a replay the link transmitter queues new flits in a skid queue. ``tx_ready`` high in cycle t means that flits granted in cycle t, which reach the link in cycle t + 2, will be accepted, and the output unit passes it to the allocator as ``port_ready``.

Credits and depth
-----------------

Credits are counted per output VC. The input pool sends one credit message per freed slot toward its sender, through its link or, at the local port, to the NI. The output unit keeps each downstream VC's advertised depth beside its counter.

=================  ========================================================  ==========================================
Message            Meaning                                                   Effect
=================  ========================================================  ==========================================
``CREDIT_RETURN``  a slot of the VC was freed                                sender: counter + 1
``CREDIT_SHRINK``  a freed slot whose credit is withheld                     sender: depth - 1, counter unchanged
``CREDIT_GROW``    one extra slot is given to the VC                         sender: depth + 1, counter + 1
``CREDIT_RECALL``  the pool asks for one credit of the VC back               sender: held until its counter is nonzero
``CREDIT_YIELD``   the sender gives a recalled credit back (opposite way)    sender: depth - 1, counter - 1 when sent,
                                                                             pool: advertised depth - 1 when taken
=================  ========================================================  ==========================================

The first four messages travel with the pool's credits, from the receiving router to the sending one. A YIELD travels the other way, in the credit field of a word from the sending router, and the receiving link passes it to the input pool of the port instead of the output unit. A RECALL is held by the output unit until its counter holds a credit, and the allocator sees one credit fewer while it is held, so the YIELD never takes a credit that a grant of the same cycle spends.

For every VC at all times, sender credits plus flits, credits and YIELDs in flight plus occupied slots equal the advertised depth. A RECALL in flight or held changes none of these terms. No counter goes negative or above the depth. The link transmitter must never lose a credit message, so it keeps a pending count per VC and sends one message per word.

Links
-----

Every word that carries a flit or a control message gets a 4-bit sequence number and stays in the 8-entry replay buffer until it is acknowledged. Acknowledgments and heartbeat words are not sequenced, so acknowledgments are never themselves acknowledged. The receiver accepts only the next expected sequence number, discards anything else, and asks for a replay from the first missing word. The transmitter also replays when its oldest word stays unacknowledged for REPLAY_TIMEOUT cycles. The acknowledgment loop is about six cycles, inside the eight entries, so an error-free link runs at one flit per cycle. An idle transmitter sends a heartbeat word at least every HEARTBEAT_TIMEOUT / 4 cycles.

A link is declared dead when no good word arrives for HEARTBEAT_TIMEOUT cycles, when its CRC errors plus replays within ERROR_WINDOW cycles exceed ERROR_THRESHOLD, when its input pool fails, or when the fault manager forces it (``force_dead``, from FAULT_SET, the fuses, a failed pool, a neighbor's report or a dead router). The side that declares a link dead stops transmitting altogether, so the neighbor's heartbeat timer expires as well and death is symmetric. A dead link stays dead until the mesh reset. The local port between router and NI has no link layer.

Slot pool and in-field test
---------------------------

Each input port has one slot pool holding one physical slot per logical entry of its VCs plus two spares (``lnc_pkg::pool_slots``, 58 slots at the defaults). Each VC is a logical FIFO, and the redirection table maps every logical entry to a physical slot. The pointers step over entries that are out of service. Every slot stores its flit under SECDED, so a single stuck or slow bit is corrected on read. A corrected error is counted and moves that slot to the front of the test order. The flit kind is stored three times and read by majority, so framing survives an uncorrectable error, which poisons the flit. Each VC keeps a second occupancy count, and the full and empty flags derived from both counts are compared every cycle. A mismatch fails the port.

``lnc_bist`` tests one slot per BIST_PERIOD while BIST_ENABLE is set. It sweeps the pool in ascending slot order and then in descending order, and repeats. The ascending pass catches coupling faults whose aggressor lies above its victim, and the descending pass those below. The test of the reference makes one ascending pass only. A stuck-at or transition fault is found within one pass, and a coupling fault within the two.

To take slot s out of service, the engine swaps a free spare into s's logical entry, so the VC keeps its depth. The swap is made only in a cycle when the entry holds no flit, is not the VC's write entry and has no write in flight toward it. A VC with a single entry always sits on it, so its swap is made in a cycle without a write to that VC. When no spare is free, the pool recalls one credit of its deepest VC from the sender (RECALL, answered by YIELD) and at the same time withholds the first credit freed by any other VC of the port that advertises at least two entries (SHRINK). The first VC to give up a credit makes its empty entry a spare, the pool swaps it in, and it gives the entry back with GROW after the test. A recalled credit that arrives after a SHRINK has lent is given back at once with GROW. On the slot it runs the sequence of the reference (section 2.1):

#. read
#. write the inverse, read and compare
#. wait BIST_RETENTION cycles, read and compare
#. write the original back, read and compare
#. wait BIST_RETENTION cycles, read and compare

The slot tested in the previous period stays out of service until the current test ends and is then read again, so a write that disturbs a neighbor slot is caught. Because a test keeps two slots out of service, both spares are in use during every test, and each test borrows one credit after the first retirement and two after the second (SHRINK, then GROW). In each period the engine also checks the flag logic of one VC in turn, comparing its full and empty flags with both occupancy counts and its current depth. The engine uses RAM port cycles that the datapath leaves idle.

A slot that fails is retired. A retirement with no spare left makes its VC one shallower for good (SHRINK without GROW). Before a VC would reach zero, a slot is moved to it from the deepest VC of the same port (SHRINK there, GROW here). When the port can no longer give every VC one slot, the port fails. A failed mesh port reports its link dead, and the link-death rules close what was in flight. A failed local port kills the router's four links, so the tile becomes unreachable and its NI completes new requests with DECERR. The redirection table stays a one-to-one map onto healthy slots.

Fault-tolerant routing
----------------------

``lnc_route`` holds the fault map (``fault_map_t``) of the router's own four links and its neighbors' links. A neighbor's state arrives in an ``FSTATE`` message, directly or passed on by other routers, whenever it changes. A head whose output port is dead at a router switches to circuit mode there, and that router becomes its switch router. An upstream router that already sees the dead port in its neighbor map sets ``fault_ahead``, and the switch router checks its own map in any case.

The rules of this section were settled by the probe model. *Protocol models* numbers them and gives the cases that led to them.

Probe protocol
~~~~~~~~~~~~~~

The switch router keeps the packet in its normal input VC and sets up a circuit for it with a probe. A probe is a single flit on a recovery VC of the packet's class. At every router its candidates are the live productive ports first, then, while its detour budget lasts, the live non-productive ports other than the one it came in on. At the switch router the port the packet arrived on is a candidate too, so a packet can turn back the way it came. A port named by the reroute cache for the destination is tried first within its group. A probe never waits, so a candidate without a free recovery VC is refused at once. A refusal is dead (link or neighbor dead), dead end (the neighbor is not the destination and has no other live link, counted like dead), budget, loop (a hop held by the same launch and not yet completed, counted like dead) or busy (any other hop held, or the last free VC of a port kept for an older claimant). A probe carries a launch tag of its switch router, switch context and launch sequence number, which the context advances with every launch, so the tag is unique among the packets in flight. A busy refusal sets a busy flag, which PROBE, NACK and KILL carry back to the switch router. At the destination router the local recovery VC is the only candidate and costs no TTL, so no flit reaches an NI before its circuit is complete.

A probe flit takes no credit. The output unit sends it in a cycle that the switch leaves free, and the next router's ``lnc_route`` takes it out of stage 1 before the pool, so it lands in the circuit record of its input recovery VC. The sender holds that VC for the circuit, so at most one probe is ever in flight on it. Recovery output VCs are given only by ``lnc_probe``, never by VC allocation. Once a hop is committed, ``lnc_probe`` binds the input VC to its output port and recovery VC, and the allocator then moves the circuit's flits with the credits of that VC like any active VC. At the switch router the packet's own normal VC is bound to the first hop, and its reads keep their slots (held copies) until COMPLETE frees them or a KILL rewinds the VC to the packet's head. The signals between ``lnc_probe`` and the datapath are described in *Router* and *Probe unit*.

Each router on the path keeps a circuit record for the circuit's input VC. It holds the owner (switch router, switch context and launch sequence number) and the K of the circuit, the output port, the ports tried, its own detour budget, u, the TTL, the busy flag, the mode, and whether COMPLETE has passed, the record was killed or its input link died. The output VC state holds the owner, the launch sequence number and whether the hop is committed, COMPLETE was received and a flit and the tail were sent.

============  ========  ========================  ==============================================================
Message       Way       Carried in                Effect
============  ========  ========================  ==============================================================
PROBE         forward   flit on a recovery VC     reserves one hop, carries TTL, detour budget, u, mode and busy flag
ACK(d)        backward  ``circ.op`` ACK           sent by a router whose u would exceed K, commits hop m - K
COMPLETE      backward  ``circ.op`` COMPLETE      the destination's local recovery VC is reserved, commits every hop and fills reroute caches up to the switch router
NACK(cause)   backward  ``circ.op`` NACK          the hop is released and the previous router tries its next candidate
KILL(cause)   backward  ``circ.op`` KILL          circuit abandoned, each router discards the circuit's flits and marks its record killed
ABORT         forward   ``circ.op`` ABORT         no more flits of this circuit follow on this hop, frees a killed record
============  ========  ========================  ==============================================================

Flits and circuit messages of one link direction share one sequence space, so a circuit's messages on one hop arrive in the order sent. When one step sends ACK and then NACK or KILL on the same hop, ACK goes first. The link queues two circuit messages and holds ``tx_circ.ready`` low when the queue is full. The probe model needed room for seven messages on one link direction, so the sender must wait for ``tx_circ.ready``.

Commitment
~~~~~~~~~~

Outside hold mode, a probe entering hop m commits hop m - K, so exactly min(m, K) hops behind the front are uncommitted (with K = 0 the hop just entered is committed at once). A router accepting the probe computes u + 1, and if that exceeds K it sends ACK(K) back and keeps u = K. ACK(0) commits the receiver's output hop, and ACK(d) with d above zero lowers the receiver's u by one and goes back as ACK(d - 1). Data enters a hop only once the hop is committed, so it follows K hops behind the probe.

A router backtracks only while its u and the TTL are both at least one. It sends NACK with u - 1 and frees its record as it sends it. Otherwise it sends KILL with the cause stuck or TTL and keeps its record, killed, until the ABORT that follows arrives. A NACK never arrives for a committed hop, and an assertion checks it. The TTL falls by one on every forward hop and every backtrack and is reloaded at every attempt, so it bounds the walk of each attempt.

The switch router keeps every flit it has released into an unfinished circuit. Those slots stay occupied and return no credit upstream until COMPLETE arrives, and at most VC_DEPTH flits are in a circuit before COMPLETE. A KILL before COMPLETE therefore loses nothing. The circuit's hops discard their flits, and the switch router rewinds the packet to its head for a retry. A retry runs in hold mode, in which no hop is committed until COMPLETE, so the probe can backtrack all the way to the switch router.

Outcomes and retries
~~~~~~~~~~~~~~~~~~~~

An attempt ends in one of the following ways.

* COMPLETE reaches the switch router, which frees its copies, and the rest of the packet flows.
* The destination is cut off: a router next to it sees in its fault map the destination's router dead or every link of the destination dead. At the switch router the packet ends with DECERR in the launch step, without a probe. A router on the path answers the probe with KILL(unreachable), and the switch router ends the packet with DECERR on it. Busy refusals met on the way do not matter, because the verdict comes from the fault map alone. Every router that the KILL passes keeps the destination as cut off in its reroute cache until reset and gives the verdict itself from then on.
* The attempt returns to the switch router with no candidate left, or runs out of TTL in hold mode, and met no busy refusal. The destination is unreachable within the detour limit and the TTL, and the packet ends with DECERR.
* A KILL marked cut arrives (see `Link death`_). The switch router drops the rest of the packet without a notice.
* Any other attempt that ends before COMPLETE (a front stuck with u = 0, a TTL spent outside hold mode, or any failure after a busy refusal) is retried in hold mode after a backoff. A connected packet is never dropped for lack of a free recovery VC.

The cut-off verdict and the search verdict are the only sources of a routed DECERR, and no busy VC can cause either.

The first backoff is at most BACKOFF_LIMIT cycles, and the backoff doubles after each busy failure up to 4 BACKOFF_LIMIT. The longest interval between two steps of a packet at one port is therefore shorter than the claim timeout, so a packet keeps its claims while it retries, and the order of claims, not the backoff, decides which packet goes first. An attempt refused at the switch router's own ports ends at once and spends no TTL. A launch refused only because the switch router's own circuits hold every live port's recovery VCs is not counted as an attempt. It waits and launches again with the same launch sequence number when one of its output VCs is freed, or after 64 cycles, with no backoff, and a fifth wait in a row counts as a busy failure. This wait is an edge from the normal class to the recovery class, which the deadlock argument allows.

Packets of higher rank get the recovery VCs first through claims. The rank is a strict order of packets by their age at switching plus their busy failures, saturating, then by switch router, context and destination. A probe refused busy at a port claims that port's recovery VCs of its class for its packet, unless a packet of higher rank holds the claim, and a packet of higher rank replaces the claim of a lower one. Every later refusal or grant of the claimant at that port renews the claim, and COMPLETE clears the packet's claims at each router it passes. While the claimant holds none of the port's VCs, the claim keeps one free VC for it: a packet of lower rank takes a free VC of the port only while another one stays free. A probe refused by its own packet's circuit sets no claim. A claim not renewed for the claim timeout lapses, so a claim left by a packet that ended elsewhere cannot block others for good. The packet of highest rank is therefore never kept from a port it has claimed once the circuits holding the port have ended, which makes its progress certain (*Probe unit*, "Progress of the oldest packet").

Circuit records
~~~~~~~~~~~~~~~

A router frees the record of an input recovery VC when the tail has left it and COMPLETE has passed back through it, when it sends NACK, or when the ABORT that follows its KILL arrives. The upstream router frees the output VC when it has sent the tail, received COMPLETE and got every credit back, at once after NACK, or after sending ABORT on a KILL. A short packet's tail would otherwise release hops before COMPLETE or KILL reaches them, and the backward message would find no record. With this rule the hold time grows with the path length (see `Recovery VC hold`_).

No message goes backward on a hop after COMPLETE has passed it. If the hop's link dies later, the upstream router drops the rest of the packet without a message, and the destination or the initiator's timeout answers. The switch router therefore never sends a SLVERR notice.

Notices
~~~~~~~

A class 0 packet that ends with DECERR at its switch router is dropped from its input VC, and the router sends an error notice to the source NI. The notice is a single class 1 flit built from the head's return handle, with DECERR. It is routed like any class 1 packet. When its XY port is dead at the switch router, it switches to a circuit there. The router launches a class 1 probe toward the source, and once COMPLETE arrives the notice is the circuit's only flit. A class 1 packet that ends with DECERR, notices included, is dropped and counted, and the initiator's timeout answers.

The reroute cache has 16 entries per router (destination and output port). COMPLETE fills it, and it is flushed whenever the router's fault map changes. Cached routes only order a probe's candidates, and wormhole data never follows them. A probe that finds its cached port dead tries the next candidate.

Link death
~~~~~~~~~~

When a link dies, every packet and circuit using it ends exactly once.

* Upstream of the link, the router discards the rest of every wormhole packet of which a flit has left on the link. A head that has won its VC toward the link and has not left loses nothing, so it returns to route computation and switches to a circuit at this router, as a head that had not won a VC does. For a circuit, an uncommitted hop counts as NACK(dead), and the probe goes on searching. For a committed hop that COMPLETE has not passed, the router sends KILL(dead), marked cut if it had sent any flit of the packet onto the link. After COMPLETE it sends nothing back.
* At the switch router, a KILL marked cut drops the rest of the packet without a notice, because the destination or the initiator's timeout answers. A KILL not marked cut arrives before COMPLETE and starts a retry from the held copies.
* Downstream of the link, the router frees every killed record and closes every open wormhole packet with a synthesized poisoned tail. On a circuit on which it had received a flit, it also closes the packet with a poisoned tail, absorbs the COMPLETE that can no longer go back and frees the record once both have passed. On a circuit on which it had received no flit, it sends ABORT forward and frees the record if COMPLETE had passed. Otherwise it waits for the hop's last message from downstream, frees the record on NACK, sends ABORT forward on COMPLETE or KILL and absorbs ACKs.
* The first flit into any hop is the head, so both sides agree on whether a packet can reach its destination. A poisoned packet reaches its destination NI. A target answers a poisoned request with SLVERR and does not perform it. An initiator returns SLVERR for a poisoned response.
* A packet whose head was lost with the link's replay buffer never arrives, and the initiator's timeout answers.

ABORT frees a killed record. Any other record that receives ABORT must have seen COMPLETE, and it passes ABORT on and frees itself.

``lnc_fmgr`` takes fault state from the fuses at reset and from the links, pools and FAULT_SET in operation. It keeps a record of every router of the mesh, floods each death it learns to its neighbors in fault-state messages, computes the set of tiles that the router reaches over live links (``lnc_reach``), flushes the reroute cache and raises the register events. A router whose local pool fails sends its neighbors a fault-state message with its router-dead bit and kills its four links 32 cycles later, so the neighbors mark it dead. The time a change takes to reach every router that routes by it is given in *Interface*.

Upstream of a dead link, the allocator grants no flit toward it from the cycle the fault map, or the link's own dead flag, shows the death. It drops the rest of every active wormhole packet whose head has left, and it returns every other active head to route computation and gives its output VC back. A death that the router forces (FAULT_SET, a failed pool, a neighbor's report, its own death) reaches the link one cycle after the map, so every flit granted before the map shows it still leaves on the link. Downstream, ``lnc_route`` writes a synthesized poisoned tail into every VC of the dead input that holds an open packet, each as soon as the VC has a free entry whose credit the pool has already sent.

Deadlock freedom
----------------

The channel dependency graph has four groups of channels and the NI sinks. An edge means that a packet holding a channel of the first group can wait for one of the second.

::

    N0: class 0 normal VCs, XY  ---- switch router ---->  R0: class 0 recovery VCs, reserved hops
       |  target NI, notice                                  |  target NI
       v                                                     v
    N1: class 1 normal VCs, XY  ---- switch router ---->  R1: class 1 recovery VCs, reserved hops
       |                                                     |
       v                                                     v
    initiator NI or stream sender: sinks class 1 without condition

The graph stays acyclic for the following reasons. Assertions in the bound checkers enforce every edge rule.

#. Within N0 and within N1, packets follow XY routes, whose channel order is acyclic.
#. A normal VC may wait on a recovery VC of its own class (at a switch router), and a class 0 normal VC on a class 1 recovery VC for a notice circuit, never the reverse, because recovery data never re-enters a normal VC.
#. Within R0 and R1, a reserved VC waits only on the next hop of the circuit whose data it holds, which is reserved for that circuit, and the circuit ends in the destination NI. A hop VC holds the data of at most one circuit at a time, so at every moment it has exactly one successor, and the reserved VCs form chains that end in NIs.
#. Probes never wait, and backward circuit messages travel as link control, which the receiver always accepts. The control state that a hop keeps after its VC has been freed behind the tail holds no buffer, and a VC whose two circuit tags are both in use is refused as busy, not waited for. A claimed VC is refused, not waited for.
#. A switching packet is set aside into a held run of its normal VC, and the packets behind it read on. The run holds slots of the normal VC and waits only on the recovery VCs of its own circuit, which is the normal-to-recovery edge of rule 2. A packet longer than the room its VC has left keeps the VC until its held flits are freed, which is the same edge.
#. Class 0 may wait on class 1 (at a target NI, and when a switch router turns a request into a notice), never the reverse. Class 1 packets never become notices.
#. The NI sinks class 1 without condition. An initiator reserves reorder-buffer space before it sends a request, and a stream sender holds a credit before it sends a segment.

Credits withheld by a slot test (SHRINK) or recalled by it (RECALL and YIELD) come back within one test, so they delay traffic without adding an edge. A held RECALL waits only for a credit of the output unit's own counter and never for a buffer or a channel, and a YIELD travels as link control, which the receiver always accepts.

Clocks and resets
-----------------

The mesh domain (``clk_mesh``, near 533 MHz) holds every router, link, the NI mesh sides and the registers. Each tile domain (``clk_tile[t]``, 400 MHz, asynchronous to the mesh) holds the AXI or stream side of its NI and the APB side of its registers. Flit crossings are asynchronous FIFOs with Gray pointers and register accesses cross by handshake, all built on the two-flop synchronizer wrapper. Resets are synchronous to their own clock. A reset in either domain is synchronized into the other, both sides of a crossing empty together, and the ports stay not ready until both sides are out of reset. A crossing returns no word written before a reset from when the reset reaches the other side, which takes one synchronizer delay. Until then the read side can still read words written before a write-side reset. The port-level behavior of each reset is given in *Interface*.

Latency and bounds
------------------

All figures are in mesh clock cycles.

=====================================  ==============================================================================  ==============
Figure                                 Measured                                                                        Target
=====================================  ==============================================================================  ==============
Hop at zero load                       head captured in a router's input register to its capture in the neighbor's     4
NI to NI, adjacent tiles, zero load    head leaving the source NI's injection FIFO to entering the destination NI's     at most 12
                                       ejection FIFO
Accepted throughput                    uniform random, 4-flit packets, 8 x 8                                           0.35 flits/node/cycle
Latency, use case 1                    8 x 8, six dead links, 0.1 load, mean over delivered packets                    at most 2x fault-free mean
BIST cost                              BIST_PERIOD 1,024 at 0.3 load, loss of accepted throughput                      at most 3%
=====================================  ==============================================================================  ==============

The NI-to-NI budget is 11 cycles: one to inject, one on the local link, four through the first router and its link, three through the second router, one on the local link and one to write the ejection FIFO.

The NI-to-NI figure is measured at the router's local port inside each tile, on the flit interfaces ``inject`` and ``eject`` of ``lnc_tile_axi`` (in ``lnc_mesh_axi`` at ``g_row[y].g_column[x].u_tile.inject`` and ``.eject``). The NI registers a flit onto ``inject`` in the cycle after it leaves the injection FIFO, and it writes the ejection FIFO at the clock edge that ends the cycle in which the flit is valid on ``eject``. The figure is therefore the cycle in which the head is valid on the destination's ``eject``, minus the cycle in which it is valid on the source's ``inject``, plus 2.

Recovery VC hold
~~~~~~~~~~~~~~~~

Assume four cycles per hop for the probe and the flits, two per hop for a control message going back, a circuit of n hops from the switch router to the destination NI and a packet of F flits. By the rule of *Circuit tags* in *Probe unit*, the data of a circuit holds a hop's VC from the probe's arrival until its tail has left the hop and every credit has come back, and the hop's control state holds one of the VC's two tags until COMPLETE has passed it.

* First attempt: hop 1's VC is held for about 6K + F + 13 cycles, and its tag for about max(6K + F + 9, 6n) cycles. The second term holds when COMPLETE, which takes about 6n cycles to return, comes after the tail.
* Hold mode: every hop's VC and tag are held for about 6n + F cycles, because data starts only after COMPLETE.

With n = 8, K = 2 and F = 4, hop 1's VC is held about 29 cycles in a first attempt and its tag about 48, so with two tags a VC takes a new circuit about every 29 cycles, against one every 48 when COMPLETE released the VC. The effect on the recovery VC load of use case 1 is estimated in *Performance*.

Recovery VC capacity
~~~~~~~~~~~~~~~~~~~~

The recovery VCs of one class on one link direction carry at most

  C_LINK = NUM_RVC min(1 / T_VC, 2 / T_TAG)

circuits per cycle, where T_VC is the mean time that the data of a circuit holds a hop's VC and T_TAG the mean time that its control state holds one of the VC's two tags, by the estimates above. When circuits are offered faster than C_LINK, their packets wait in their normal VCs and retry without end, and the initiator's timeout answers SLVERR for a reachable destination. Below C_LINK a refused packet is retried and, by the order of claims, gets through. While a claimant holds none of a port's VCs, a packet of lower rank sees NUM_RVC - 1 VCs there, and with NUM_RVC of 1 none, also for up to the claim timeout after a claimant that ended elsewhere. With the defaults, K = 2, F = 4 and circuits of four hops, T_VC is about 29 cycles and T_TAG about 25, so C_LINK is about 0.10 circuits per cycle. A tile whose only live link carries all its traffic must stay below C_LINK in each direction and class.

DECERR bound
~~~~~~~~~~~~

At zero load no probe meets a busy VC. From the request head leaving the source NI's injection FIFO to the notice head entering the source NI's ejection FIFO:

  B_DECERR = 8 (MESH_X + MESH_Y - 2) + 28 PROBE_TTL + 2 BACKOFF_LIMIT + 16

The first term covers the request's and the notice's XY paths at four cycles a hop. An attempt spends at most PROBE_TTL units of TTL, each a forward hop of four cycles or a backtrack of two, and its KILL returns at two cycles a hop, so an attempt that fails takes at most 6 PROBE_TTL cycles. The request needs at most two attempts and one backoff, because a first attempt that ends without DECERR is followed by one in hold mode that ends with it. If the notice's own XY path is cut, at the switch router or further on, the notice needs at most a failed attempt, one backoff and an attempt in hold mode whose probe, COMPLETE and flit take at most 10 PROBE_TTL cycles. The constant covers the switch decisions and building the notice.

At PROBE_TTL = 128 and BACKOFF_LIMIT = 64, B_DECERR is 3,776 cycles on 4 x 4, 3,840 on 8 x 8 and 3,968 on 16 x 16. NI_TIMEOUT must be larger than B_DECERR, which the default of 4,096 is.

Under load B_DECERR holds, with only the queueing of the request and the notice in normal VCs on top, for every unreachable destination, whether it is a single tile or a group of live tiles, once the switch router's reach set is complete. The launch step then gives the verdict, because it reads the reach set, the fault map or the reroute cache and no recovery VC. The reach sets of every router are complete T_REACH cycles after the death (*Interface*, "Reach sets"), and a request launched earlier gets the verdict at its first launch step after that. The notice must also find its XY path from the switch router live, because a notice circuit competes for recovery VCs like any class 1 packet, with the highest rank age.

Drain bound
~~~~~~~~~~~

The drain bound is the longest time a packet can stay in the network, from injection until it is delivered, poisoned or dropped, when every NI accepts what is ejected to it:

  B_DRAIN = 4 (MESH_X + MESH_Y - 2) + PROBE_TTL (BACKOFF_LIMIT + 12) + F_MAX

The second term covers two attempts of at most 6 PROBE_TTL cycles each and backoffs of up to PROBE_TTL times BACKOFF_LIMIT cycles in all. A packet that needs more attempts, because busy refusals keep sending it back, can stay longer (see *Known issues*). F_MAX is the longest packet in flits, a 256-beat write with its strobes: 87 at 256 bits, and 515, 258 and 38 at 64, 128 and 512 bits (*NI packet formats*). At the default registers and 256 bits, B_DRAIN is 9,839 cycles on 4 x 4 and 9,935 on 16 x 16. The AXI NI uses B_DRAIN for the destination holds of *Interface*, which make overtaking rare but on which no ordering rule depends, and the stream receiver uses it, while STREAM_TIMEOUT is 0, to time out a missing segment.

Packet lifetime
~~~~~~~~~~~~~~~

Every packet of the memory build carries a stamp, the number modulo 65,536 of the slice in which its request entered the network. A response, a refusal and an error notice carry the stamp of the request they answer. A slice is 65,536 mesh cycles (2^SLICE_W, ``lnc_pkg::SLICE_W``). Every router and every NI mesh side counts slices from the release of the mesh reset, so all agree on the current slice. A stamp is fresh while the current slice is at most STAMP_LIFE - 1 = 3 past it, and expired after that. A packet whose stamp has expired is never used.

The stamp is checked at the following points.

* A router checks every memory build head as it is read from an input VC, for the switch, as a notice or on a peek. An expired head is poisoned, so the NI that ejects it sinks it without an answer. A switching head that shows expired on its first peek is sunk by the switch router, as a poisoned head is. The router changes no credit, claim, held copy or circuit for it, because the poison bit is the only change.
* The target NI sinks an expired request without issuing it, while the request waits at the front of its ejection buffer.
* The target NI scans its 64 slots, one per cycle, and marks a slot whose stamp has expired. When the slave answers, the slot is freed and the answer is dropped.
* The initiator NI discards an expired answer and counts it in CNT_LATE. An expired answer clears no abandoned epoch.

An answer therefore completes a use only if it reaches its initiator less than 4 slices (262,144 cycles) after its request entered the network. The epoch of a use comes round into its tag's window only more than 8 slices after that (*Interface*, "Timeouts and tag reuse"), so no late answer completes a later use of its tag. An answer that arrives less than 3 slices (196,608 cycles) after its request entered is always fresh. That is more than the largest NI_TIMEOUT plus the 64-cycle scan, so the check discards only answers of uses that have already timed out, and it never turns a response into SLVERR. A discarded request or answer is answered by the initiator's timeout, counted in CNT_TIMEOUT and CNT_SLVERR at the initiator. A router and a target count no discard of their own.

Legitimate waits need no exception. A switching head that backs off, the packets queued behind it, a link replay and a circuit in setup hold a packet far less than 3 slices (at the defaults the drain bound is 9,839 cycles on 4 x 4, and B_PROGRESS 6,720 cycles for one competing claim). A packet held past its lifetime belongs to a use that its initiator has already completed with SLVERR, so its discard ends as that timeout did. A head that waits longer before a check is still caught when it is read, because its stamp stays expired until it wraps.

The stamp compares modulo 65,536 slices, so it looks fresh again 2^32 cycles after its request entered the network (8.05 s at 533 MHz). An expired head escapes the checks only if it stays at least 2^32 - 4 x 65,536 cycles between two checks, from its write into one router input VC to its read, or in one NI's injection stage. The ejection decision and the slot scan check continuously. A stay of that length in one buffer is a hang, which the network must not have under any fault set, because every packet must drain in bounded time.

In a testbench, ``LNC_SLICE_W`` shortens the slices of every router and NI alike. NI_TIMEOUT + 64 must then stay below 3 slices.
