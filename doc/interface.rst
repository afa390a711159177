Interface
=========

Leticia-NoC is seen from outside through flat ports at the mesh top, one group per tile, and through one APB register block per tile. Every tile holds a router, a network interface (NI) and its registers. The memory build (``lnc_mesh_axi``) gives each tile an AXI4 initiator port and an AXI4 target port, and the stream build (``lnc_mesh_axis``) gives each tile an AXI4-Stream send port and receive port. This page gives everything you need at those ports and registers to connect the mesh and to verify it. The bounds it refers to (drain bound, DECERR bound, latency) are defined once, in *Architecture*.

Parameters
----------

================  ==================  =======  =====================================================
Parameter         Range               Default  Meaning
================  ==================  =======  =====================================================
MESH_X, MESH_Y    2 to 16             4, 4     mesh width and height in tiles
FLIT_W            64 to 512           256      flit payload width, a multiple of 64
NUM_VC            1 to 3              2        normal VCs per message class
NUM_RVC           1 to 3              3        recovery VCs per message class
VC_DEPTH          4 to 16             8        slots per normal VC
RVC_DEPTH         4 to 16             4        slots per recovery VC
ADDR_W            TILE_LSB + 8 to 64  40       AXI address width (memory build)
TILE_LSB          12 to ADDR_W - 8    32       lowest bit of the tile field in an address
STREAM_CHANNELS   1 to 16             4        stream channels per tile (stream build)
SEGMENT_FLITS     1 to 16             4        largest segment in flits (stream build)
CHANNEL_SEGMENTS  2 to 16             4        receive buffer per channel in segments (stream build)
================  ==================  =======  =====================================================

NT = MESH_X * MESH_Y is the number of tiles. Tile t sits at x = t % MESH_X and y = t / MESH_X, so t = y * MESH_X + x, and every per-tile port is a packed array indexed by t. North is y - 1 and east is x + 1. A tile number in a packet or register is written {y, x} with 4 bits each.

Ports of the memory build
-------------------------

``lnc_mesh_axi`` has the following ports. Per-tile groups are arrays over t, so ``s_axi_awaddr`` is ``[NT-1:0][ADDR_W-1:0]``. Every port of tile t is synchronous to ``clk_tile[t]`` unless the table says otherwise.

Clocks, resets, interrupts and fuses

================  ===  =======================  ======  =====================================================
Signal            Dir  Width                    Clock   Description
================  ===  =======================  ======  =====================================================
clk_mesh          in   1                        mesh    clock of every router, link and NI mesh side
rst_mesh_n        in   1                        mesh    synchronous reset of the mesh domain, active low
clk_tile          in   [NT-1:0]                 tile t  clock of tile t's AXI, stream and APB sides
rst_tile_n        in   [NT-1:0]                 tile t  synchronous reset of tile t, active low
irq               out  [NT-1:0]                 tile t  tile interrupt, active high
fuse_tile_dead    in   [NT-1:0]                 static  tile t is defective and fused off
fuse_link_dead_h  in   [(MESH_X-1)*MESH_Y-1:0]  static  link (x, y) to (x+1, y) is dead, index y*(MESH_X-1)+x
fuse_link_dead_v  in   [MESH_X*(MESH_Y-1)-1:0]  static  link (x, y) to (x, y+1) is dead, index y*MESH_X+x
================  ===  =======================  ======  =====================================================

The fuses must be stable while ``rst_mesh_n`` is asserted and are sampled during the mesh reset. A change while the mesh runs has no effect until the next mesh reset. A fused-off tile has a dead router and four dead links. Its initiator port completes every transaction with DECERR without entering the network, its target port issues nothing, and its registers stay accessible.

AXI4 ports (``s_axi_*`` is the tile's initiator, the NI is the slave; ``m_axi_*`` is the tile's target, the NI is the master)

=======  =========  =========  ============  ===========================
Signal   s_axi dir  m_axi dir  Width         Notes
=======  =========  =========  ============  ===========================
awid     in         out        8 (s), 6 (m)  m_axi uses the NI's own IDs
awaddr   in         out        ADDR_W
awlen    in         out        8
awsize   in         out        3
awburst  in         out        2
awlock   in         out        1
awcache  in         out        4
awprot   in         out        3
awqos    in         out        4
awvalid  in         out        1
awready  out        in         1
wdata    in         out        64
wstrb    in         out        8
wlast    in         out        1
wvalid   in         out        1
wready   out        in         1
bid      out        in         8 (s), 6 (m)
bresp    out        in         2
bvalid   out        in         1
bready   in         out        1
arid     in         out        8 (s), 6 (m)
araddr   in         out        ADDR_W
arlen    in         out        8
arsize   in         out        3
arburst  in         out        2
arlock   in         out        1
arcache  in         out        4
arprot   in         out        3
arqos    in         out        4
arvalid  in         out        1
arready  out        in         1
rid      out        in         8 (s), 6 (m)
rdata    out        in         64
rresp    out        in         2
rlast    out        in         1
rvalid   out        in         1
rready   in         out        1
=======  =========  =========  ============  ===========================

APB port (the NI's register block is the slave)

=============  ===  =====  ==============================
Signal         Dir  Width  Description
=============  ===  =====  ==============================
s_apb_psel     in   1
s_apb_penable  in   1
s_apb_pwrite   in   1
s_apb_paddr    in   12     byte address, see `Registers`_
s_apb_pwdata   in   32
s_apb_prdata   out  32
s_apb_pready   out  1
s_apb_pslverr  out  1
=============  ===  =====  ==============================

Ports of the stream build
-------------------------

``lnc_mesh_axis`` has the same clocks, resets, ``irq``, fuses and APB ports as the memory build. In place of the AXI4 ports every tile has an AXI4-Stream slave (``s_axis_*``, data the tile sends) and an AXI4-Stream master (``m_axis_*``, data the tile receives).

======  ==========  ==========  =====  =================================================================
Signal  s_axis dir  m_axis dir  Width  Meaning
======  ==========  ==========  =====  =================================================================
tdata   in          out         64
tkeep   in          out         8      byte qualifiers, carried unchanged
tlast   in          out         1      last beat of a message
tdest   in          out         8      send: destination tile {y, x}; receive: source tile {y, x}
tid     in          out         4      channel, below STREAM_CHANNELS
tuser   none        out         1      error mark, set on the last beat of a message that lost a segment
tvalid  in          out         1
tready  out         in          1
======  ==========  ==========  =====  =================================================================

Ports of one tile
-----------------

``lnc_tile_axi`` is the tile of the memory build and is placed NT times by ``lnc_mesh_axi``. It has one copy of every per-tile group above (``clk_tile``, ``rst_tile_n``, ``s_apb_*``, ``irq``), the mesh clock and reset, and the following. It has the flat ``s_axi_*`` and ``m_axi_*`` groups of one tile, and inside it ``lnc_axi_ni_ports`` binds them to the NI's ``lnc_axi_if`` ports. ``lnc_tile_axis`` has the flat stream ports of one tile instead.

=======================  ===  ====================  ======  ==========================================================================
Signal                   Dir  Width                 Clock   Description
=======================  ===  ====================  ======  ==========================================================================
tile                     in   ``lnc_pkg::coord_t``  static  this tile's coordinates {y, x}
fuse_tile_dead           in   1                     static  this tile is fused off
fuse_link_dead           in   [3:0]                 static  own link dead, by mesh index (0 north, 1 east, 2 south, 3 west)
fuse_neighbor_dead       in   [3:0]                 static  neighbor tile at that mesh index is fused off or absent
fuse_neighbor_link_dead  in   [3:0][3:0]            static  [p][q]: link q of the neighbor at mesh index p is dead
link_rx_valid            in   [3:0]                 mesh    a link word arrives from the neighbor
link_rx_word             in   [3:0][LINK_W-1:0]     mesh    link word from the neighbor
link_tx_valid            out  [3:0]                 mesh    a link word leaves toward the neighbor
link_tx_word             out  [3:0][LINK_W-1:0]     mesh    link word toward the neighbor
=======================  ===  ====================  ======  ==========================================================================

LINK_W is ``lnc_pkg::link_word_w(FLIT_W)`` (319 at the default width). The top joins ``link_tx_*`` of one tile to ``link_rx_*`` of its neighbor at the opposite mesh index. It drives ``fuse_link_dead`` high for a link whose fuse is set, for a link to a fused-off tile and for a port at the mesh edge, and ties the edge ports' ``link_rx_valid`` low. A missing or fused-off neighbor is given with all four of its links dead in ``fuse_neighbor_link_dead``, and a live one with its own ``fuse_link_dead``. ``link_tx_*`` is driven from the sending tile's registers through the CRC logic and captured by the neighbor's input register at the next edge, so a link is a one-cycle path between tiles.

Inside the tile, the router's fault manager (``lnc_fmgr``) holds the fault map. The router takes the fuses and the FAULT_SET bits, and it gives the fault map, its router-dead state and the status of its slot pools to the registers. The router-dead state also tells the NI to complete new requests with DECERR, both for a fused-off tile and for a tile whose local slot pool has failed.

Memory build operation
----------------------

Address decode
~~~~~~~~~~~~~~

The destination tile of a request is ``addr[TILE_LSB +: 8]``, read as {y, x} with y in the upper four bits. The address of the first beat decides the tile for the whole burst. A request completes with DECERR without entering the network when its x is MESH_X or above, its y is MESH_Y or above, or any address bit above TILE_LSB + 7 is set. The target tile's ``m_axi`` port receives the full address unchanged, together with AxLEN, AxSIZE, AxBURST, AxLOCK, AxCACHE, AxPROT and AxQOS. A request to the tile's own target travels through its own router and is handled like any other.

Initiator port
~~~~~~~~~~~~~~

Each NI maps the 8-bit AXI IDs onto 64 transaction tags, shared by reads and writes, so at most 64 transactions are outstanding at one ``s_axi`` port. A transaction is outstanding from its AW or AR handshake until its B handshake or the handshake of its last R beat, and the NI holds AWREADY and ARREADY low while 64 are outstanding. The following rules apply.

* Responses are returned in per-ID order. Responses with different IDs can be returned in any order.
* A read burst is returned contiguously, with no beat of another burst between its first beat and RLAST. The NI sends a read into the network only when its reorder buffer can hold the whole response, and it releases a burst on R only once the whole response is in the buffer. The buffer holds 512 beats for at most 64 reads, and it frees space in the order in which the reads were sent, so a read whose response comes late keeps the space of every later read. ARREADY can therefore stay low while fewer than 64 transactions are outstanding.
* A write is held while an earlier write with the same AWID is open. A write stays open until its B enters the NI's two-entry response queue toward ``s_axi``, which can be before the B handshake. Because W data follows AW order, a held write also holds the writes behind it, whatever their IDs. A master that streams writes on one AWID therefore gets one burst per network round trip (the measured figure is given in the README). Pipelining of same-ID writes is later work.
* A read is held while an earlier read with the same ARID to the same tile is open. A read stays open until its whole response is in the reorder buffer, which can be before the handshake of its last R beat. Reads with one ID therefore reach one target in order. Reads with one ID to different tiles can be outstanding together. Reads enter the network in AR order, so a held read also holds the reads behind it.
* A request is also held while no tag is free, while the destination is in a hold after a tile reset or a timed-out write (see `Timeouts and tag reuse`_), and during a reset (see `Resets`_).
* Apart from these holds, every channel accepts or delivers one beat per tile clock cycle, within the packet rates of *NI packet formats* (Limits): W at 64-bit flits, AR at 64-bit flits, and single-beat writes at 256-bit flits. The exception is R between two read bursts with the same ARID, where it stays idle for two tile clock cycles, because the second burst can be chosen for release only once the last beat of the first has been released.
* AxQOS[3] is the packet's QoS bit (1 is high priority). The other AxQOS bits are only passed to the target.
* Every transaction gets exactly one response (one B, or one R burst with RLAST).

An NI may hold AWREADY, WREADY or ARREADY low while a request is held.

Target port
~~~~~~~~~~~

The NI's target side issues requests on ``m_axi`` in the order their packets arrive, each with its own 6-bit ID, so at most 64 transactions are outstanding on one ``m_axi`` port and the slave can complete them in any order. A write is issued only after its whole request packet has arrived, so a poisoned write is never partly performed. The target side answers a poisoned request with SLVERR without issuing it. A request whose head flit is poisoned cannot be trusted to name its source, so the target side drops it and the initiator's timeout answers SLVERR. It passes OKAY, EXOKAY, SLVERR and DECERR from the slave back unchanged, per beat for reads.

The slave must answer every request. A response that the slave returns after its initiator has completed the transaction with SLVERR from the timeout is still sent while its stamp is fresh, and the initiator discards it. Once the request's stamp has expired, the target drops the response, and it drops a request that arrives with an expired stamp without issuing it.

Error responses
~~~~~~~~~~~~~~~

========  ==================================================================  =====================================================================
Response  Cause                                                               Decided by
========  ==================================================================  =====================================================================
DECERR    address outside the mesh                                            source NI, no packet is sent
DECERR    this tile is fused off                                              source NI, no packet is sent
DECERR    destination cut off or unreachable within detour limit and TTL      router where the request switched to circuit mode, by an error notice
SLVERR    NI timeout                                                          source NI
SLVERR    response packet poisoned                                            source NI
SLVERR    target received a poisoned request                                  target NI
SLVERR    request or response whose head flit was poisoned                    source NI, by the timeout
SLVERR    request or response dropped for an expired stamp                    source NI, by the timeout
SLVERR    transaction outstanding at a mesh reset                             source NI, once the mesh side is back
SLVERR    target tile in reset when the request arrived or while it was open  target NI
SLVERR    passed through from the target slave                                target slave
DECERR    passed through from the target slave                                target slave
========  ==================================================================  =====================================================================

A transaction completed with an error has no other effect at ``s_axi``. A write completed with DECERR by the source NI is answered after its last W beat. A read completed with an error returns ARLEN + 1 beats, every one with that response. A DECERR for an unreachable destination arrives within the DECERR bound of *Architecture* at zero load, also when the notice's first port at the switch router is dead, because the notice then goes by a circuit of its own. A destination is cut off when its router is dead or all its links are dead. Its DECERR comes from the fault map and not from a search. Under load it keeps to the DECERR bound, plus queueing, when the request switches to circuit mode at a router that knows the destination is cut off and the notice's XY path back is live. A router next to a fused-off tile knows it from reset, and the DECERR bound of *Architecture* gives the other cases. A link that dies under a packet after its head has crossed it shows as a poisoned request or response, or as a timeout if the head was lost. A packet none of whose flits had left on the link when it died is sent around the fault by a circuit and completes normally.

Timeouts and tag reuse
~~~~~~~~~~~~~~~~~~~~~~

Every tag has a timer in the mesh clock, and the NI checks one tag per mesh cycle. A transaction whose tag has been outstanding for NI_TIMEOUT cycles therefore completes with SLVERR within 64 more cycles, and a response that arrives later is discarded. Tiles can have different values of NI_TIMEOUT. NI_TIMEOUT must be larger than the DECERR bound, or an unreachable destination will return SLVERR.

Every use of a tag carries a 4-bit epoch in its return handle, and a response or error notice completes a transaction only when its tag, write bit and epoch match the open use. Any other answer is discarded and counted in CNT_LATE. A tag is reused as soon as its transaction has completed. The epoch of a use is taken from the time its request enters the network, by the following rules.

* The mesh side divides time into slices of 65,536 mesh cycles, which follow each other from the first cycle in which the NI is out of the mesh reset (after the tile's reset synchronizer), and numbers them modulo 16 from 0. The window of a tag in slice s is the 8 epochs s, s + 1, ..., s + 7, modulo 16.
* A request takes the first epoch of its tag's window, in that order, that is not abandoned for the tag.
* A use that ends without its answer, by a timeout or by a tile reset while it is open, is abandoned when the NI's scan next reaches its tag, within 64 cycles. Its epoch is then marked abandoned for the tag if it lies in the tag's window at that time.
* An abandoned epoch is cleared when its late answer arrives with a fresh stamp or when it leaves the window at the end of its slice, whichever comes first. A late answer that arrives before its use is abandoned is discarded in the same way, and its use is then not abandoned.
* A tag is not used while its use waits to be abandoned, or while all 8 epochs of its window are abandoned. At the next slice boundary a new epoch enters the window, so lost answers keep a tag out of use for at most 65,536 mesh cycles. A request that already holds such a tag waits at the mesh side.

An answer can complete a use other than its own only after its epoch has come round into the window again, which takes more than 8 slices. Every packet also carries a stamp, the slice in which its request entered the network, and no request is issued and no answer is taken once 4 slices have begun since then (*Architecture*, "Packet lifetime"). A late answer therefore never completes a later use of its tag, whatever the number of lost answers, timeouts and tile resets in between, and however long the answer stayed in the network or at its target slave. The one exception is a packet that stays in one buffer until its stamp wraps, 2^32 mesh cycles, which is a hang. An answer that arrives less than 3 slices (196,608 mesh cycles) after its request entered the network is never discarded for its age, so the stamp changes only the fate of answers to uses that have already timed out. A mesh reset loses every packet, ends every use and restarts the slices.

An abandoned epoch whose answer is lost stays abandoned until its slice ends, and one epoch enters the window per slice. A tag can therefore lose the answers of 8 uses at once, and after that of one use per slice, while requests go to the other tags. A use that times out and whose answer is lost counts one in CNT_TIMEOUT and one in CNT_SLVERR. Every answer that arrives and completes no transaction counts one in CNT_LATE, whether its epoch is still abandoned or has left the window, and also when its stamp has expired. An expired answer clears no abandoned epoch. A request that the target drops for an expired stamp is counted only by the initiator's timeout.

New requests from the NI to every tile that had a transaction outstanding at the tile reset are held for one to two drain bounds, and after a write times out, new requests to that write's tile are held the same way. These holds make it rare for a later request to overtake an old one in the network. The ordering below does not rely on them.

Order after a timeout
~~~~~~~~~~~~~~~~~~~~~

A request that completed with SLVERR from the NI timeout may already have been performed at its target, may still be performed, or may never be. You can rely on the following rule.

* A timed-out request is performed, if at all, before every later request from the same ``s_axi`` port to the same tile. A later request is one whose AW or AR handshake follows the timed-out transaction's B handshake, or the handshake of its last R beat.

For a timed-out write to an address, a later write to that address from the same port is never overwritten by the timed-out one. When no other write reaches the address, the first later read of it from the same port returns either the value before the timed-out write or that write's data, and every read after it returns the same value. A timed-out read returns no data, and its slave may have performed it. You must read again, and for a slave whose reads have side effects (a FIFO that is popped), you cannot tell whether the side effect took place. Requests to different tiles are not ordered by this rule, and neither are requests from different ``s_axi`` ports.

The NI keeps this rule with a 16-bit count of its own timeouts and tile resets, which every request carries from the moment it enters the network. A target refuses with SLVERR, and does not issue, a request that carries a lower count than a request it has already taken from the same tile. A request that carries a higher count is issued only once nothing is outstanding on ``m_axi``, so the slave finishes every earlier request first. Note that a request sent before the timeout that is overtaken in the network by a later request from its port therefore also completes with SLVERR, without being performed. A refusal for a transaction that has already completed is discarded and counted in CNT_LATE. The count compares correctly while a tile's count has moved on by less than 32,768 since the target last took a request from that tile.

Requests that meet
~~~~~~~~~~~~~~~~~~

=============================================================  ==========================================================================================================================
Case                                                           Outcome
=============================================================  ==========================================================================================================================
two initiators write one address                               order free, both complete with OKAY
one initiator, two writes with different AWIDs to one address  order free (AXI4)
one initiator, two writes with one AWID to one address         performed in issue order, the second is sent once the first B has reached the NI
one initiator, write then read with one ID to one address      order free, the read is not ordered after the write unless the master waits for B
one initiator, two reads with one ARID to one tile             reach the target in issue order, responses in issue order
one initiator, two reads with one ARID to different tiles      overlap in the network, responses in issue order
reads with different ARIDs                                     responses in any order, each burst contiguous
error notice and late response for one tag                     the first to arrive completes the tag, the other is discarded
timed-out request and a later request to the same tile         the timed-out one is performed first or never, see `Order after a timeout`_
timeout and response for one tag in the same cycle             the response completes the tag
mesh reset and response for one tag                            the tag completes once, with the response or with SLVERR
exclusive access (AxLOCK = 1)                                  passed to the slave, see *Known issues*
requests from several tiles to one target                      issued on ``m_axi`` in arrival order, arrival order free
register write while packets are in flight                     a packet that switches to circuit mode after the write uses the new values, a probe in flight keeps the budgets it carries
FAULT_SET and in-field death of one link in the same cycle     the link dies once, counted once in CNT_LINK_DEATH, one LINK_DIED event
=============================================================  ==========================================================================================================================

Stream build operation
----------------------

A channel is the pair of a sending tile and a TID. A message is the beats up to and including TLAST, and every beat of a message must carry the TDEST and TID of its first beat. A channel's TDEST can change only between messages and only once every credit of the channel has returned. A channel uses its TID toward its TDEST from its first message to that TDEST until it sends a message to another TDEST. At any time, at most one sending channel may use a given TID toward a given receiving tile, so another tile can take that TID toward that receiver only after the channel has moved to another TDEST.

The sending NI cuts each message into segments of at most SEGMENT_FLITS flits, numbers them per channel, and sends a segment only while it holds an end-to-end credit for that channel. A channel has the number of credits set in STREAM_CREDITS, CHANNEL_SEGMENTS at reset. A beat of a channel without credit holds ``s_axis`` for every channel, except in a channel whose destination is marked unreachable (below). The receiving NI places segments by sequence number, so the network's reordering is undone, and delivers each message on ``m_axis`` in order within its channel, with TDATA, TKEEP and TLAST as sent, TID as sent and TDEST set to the sending tile. Beats of different channels interleave only at segment boundaries. TDATA bytes whose TKEEP bit is low are undefined at the receiver.

The receiver returns credits as running totals in class 1 packets, so a lost return is repaired by the next one. While a channel has credits outstanding or a message in progress, the sender sends a sync packet every NI_TIMEOUT cycles in which it has sent no segment. A sync needs no credit and carries the channel's last sequence number. The receiver answers a sync with its running total. It also learns from the sync whether trailing segments are missing and whether the last segment sent ended a message. A segment still missing one receive timeout after the receiver knew of the gap is skipped, and its credit is returned. The receive timeout is STREAM_TIMEOUT, or the drain bound while STREAM_TIMEOUT is 0. With these two rules neither a lost credit return nor a lost last segment can stop a channel.

When a segment is skipped, the message that contained it is delivered with its surviving beats, and its last beat carries TUSER. If the skipped segment held the message's TLAST, the receiver ends the message with an added beat whose TKEEP is zero and TLAST and TUSER are set. It adds the beat before any beat of a later message, also when the start of that message was skipped too, or, when the channel sends nothing more, as soon as it skips the segment. The one exception is a later message whose start was skipped and that is the fourth message of several segments after the open one (or the eighth, and so on), with every message between them lost as well. The rest of that message then continues the open one without the added beat (*Stream network interface*, Limits). In that case the added beat is handed toward ``m_axis`` within NI_TIMEOUT + B_DRAIN + the receive timeout mesh cycles after the lost segment was sent, unless the sync is lost too. A message that stays open at the receiver while no segment or sync of its channel arrives for NI_TIMEOUT + the receive timeout is ended with the same added beat, whatever the sender does, so a message whose rest can never arrive (its segment with TLAST ended with DECERR, or the route was cut) is ended within B_DRAIN + NI_TIMEOUT + the receive timeout after the last of its channel's packets that reach the receiver was sent. NI_TIMEOUT should be alike on every tile of the stream build.

An error notice for a segment (DECERR or SLVERR) is counted at the sender. While its channel's destination is marked unreachable, the sender accepts that channel's beats at full rate and drops them up to each TLAST instead of holding ``s_axis``, and counts one DECERR per message. It probes the route with a sync one drain bound after the last notice, and the mark clears when the receiver answers. A channel whose destination becomes unreachable holds ``s_axis`` for the other channels for at most NI_TIMEOUT + B_DECERR + 64 mesh cycles at zero load, the rule and its bound being given in *Stream network interface*. A segment closed without a credit that finds no place at the receiver is dropped, counted in STREAM_DROPPED and marked on ``m_axis`` as a lost segment is.

Resets
------

Each clock domain can be reset alone. No port accepts a transfer while the logic behind it is in reset. Every crossing between the tile and mesh domains is reset from both sides, and the ports on both sides stay not ready until both domains are out of reset and the crossing is empty. A request presented in the first cycle after a reset ends is accepted once the port is ready and is not lost.

Mesh reset alone
~~~~~~~~~~~~~~~~

* Every router, link and NI mesh side returns to its reset state, and every packet in the network is lost. The registers return to their reset values and the fuses are sampled again.
* Every tile port is not ready: AWREADY, WREADY and ARREADY (``s_axi``), TREADY (``s_axis``), BREADY and RREADY (``m_axi``) are low. No new AW or AR is raised on ``m_axi``, and no B or R on ``s_axi``. A VALID that was already asserted stays asserted with its payload until it is accepted, as AXI requires. A write burst already started on ``m_axi`` is finished with its real data, and requests not yet issued on ``m_axi`` are dropped. In the stream build this holds for TVALID on ``m_axis`` too.
* APB accesses complete with PSLVERR.
* In the stream build, a message left open on ``m_axis`` by the reset is ended with an added beat (TKEEP zero, TLAST and TUSER set) before any later beat, and the rest of a message left open on ``s_axis`` is taken and dropped up to its TLAST.
* Transactions outstanding at ``s_axi`` complete with SLVERR once the mesh side is back. These include the transactions whose AW or AR handshake came before the NI's tile side saw the reset and that still wait in its address queues. None of them is issued at a target after the reset, and the NI still takes every W beat of such a write. A read burst of which some beats were already delivered is not cut, because the NI releases a burst only when the whole response is in its buffer.
* After the reset, the target side accepts the responses of transactions it issued before the reset and discards them. It issues no new request on ``m_axi`` until every request issued there before the reset has finished, so a write issued before the reset is performed before every later one.

Tile reset alone
~~~~~~~~~~~~~~~~

* The tile's AXI or stream side, its APB side and ``irq`` restart. The registers keep their values.
* The NI's mesh side ends every partly injected packet with a poisoned tail before it accepts new flits, and sinks the rest of every partly ejected packet. The stream NI injects only whole segments, so it never has a partly injected packet to end.
* While the tile is in reset, the target side answers requests with SLVERR, and it answers the requests that were outstanding on ``m_axi`` at the reset with SLVERR.
* Responses for transactions issued before the reset are dropped and counted in CNT_LATE. The NI recognizes them by the epoch of their tag, as in `Timeouts and tag reuse`_, however many tile resets come in between.
* Destinations with transactions outstanding at the reset are held, and tag numbers are reused at once, as in `Timeouts and tag reuse`_. A request outstanding at the reset is performed, if at all, before every request that the NI sends after the reset to the same tile, as in `Order after a timeout`_.
* In the stream build, the tile's sending channels restart at sequence number zero with full credits once the drain bound has passed, and its receiving channels discard partly received messages. A receiver resets its state for a sending channel when a segment or sync arrives with a new epoch of the sending tile.

Registers
---------

Every tile has its own register block (``lnc_regs``), reached through the tile's APB slave port in the tile clock. The registers live in the mesh domain, and every access crosses to it by a request and acknowledge handshake, so PREADY is held low for a few cycles of both clocks on every access. A write has taken effect in the mesh domain when PREADY is asserted for it.

The port is APB3 with PSLVERR. Addresses are 12-bit byte addresses of 32-bit registers.

* An access with PADDR[1:0] not zero, or to an address not listed below, completes with PSLVERR. A read of it returns 0 and a write changes nothing.
* From the assertion of the mesh reset until about three tile clock cycles plus one mesh clock cycle after its release, every access completes with PSLVERR, answered from the tile side. An access that is waiting when the mesh reset is asserted completes with PSLVERR.
* An access that the mesh side answered just before a mesh reset can still complete without PSLVERR, and a read then returns the value from before the reset.
* A write to a read-only register completes without error and changes nothing.
* Reserved bits read as 0 and ignore writes.
* A write that is refused (PSLVERR) changes no field of its register.
* When the tile reset is asserted during an access, the write is either performed whole or not at all.

The register values are reset by the mesh reset. A tile reset alone does not change them.

Register map
~~~~~~~~~~~~

======  ==================  ======  ======================================================
Offset  Name                Access  Contents
======  ==================  ======  ======================================================
0x000   ID                  RO      block identifier and version
0x004   TILE_INFO           RO      tile coordinates, mesh size, build
0x008   BUILD_INFO          RO      flit width, VC counts and depths
0x010   ROUTE_CFG           RW      probe TTL, detour limit, K, backoff limit
0x014   BIST_CFG            RW      buffer test period, retention delay, enable
0x018   LINK_CFG            RW      heartbeat timeout, replay timeout, error threshold
0x01C   ERROR_WINDOW        RW      link error window
0x020   NI_TIMEOUT          RW      NI transaction timeout, stream sync period
0x030   STREAM_CFG          RW      segment length (stream build)
0x034   STREAM_CREDITS      RW      end-to-end credits per channel (stream build)
0x038   STREAM_TIMEOUT      RW      receive timeout for a missing segment (stream build)
0x040   FAULT_MAP           RO      link and router fault state
0x044   FAULT_SET           RW      links marked dead by software
0x04C   FAULT_STATUS        W1C     the fault state changed
0x050   FAULT_ENABLE        RW      fault state interrupt enable
0x080   SLOT_STATUS0 to 4   RO      slot pool status of input port 0 to 4 (0x080 + 4p)
0x0A0   VC_DEPTH_p_n        RO      current VC depths of input port p (0x0A0 + 0x10p + 4n)
0x100   CNT_CRC_ERROR       RO      CRC errors
0x104   CNT_REPLAY          RO      link replays
0x108   CNT_CORRECTED       RO      corrected slot errors
0x10C   CNT_POISONED        RO      poisoned flits
0x110   CNT_LINK_DEATH      RO      link deaths
0x114   CNT_DECERR          RO      DECERR completions
0x118   CNT_SLVERR          RO      SLVERR completions
0x11C   CNT_TIMEOUT         RO      NI timeouts
0x120   CNT_CLEAR           W1C     counter clear
0x124   CNT_THRESHOLD       RW      counter interrupt threshold
0x140   INT_STATUS          W1C     interrupt status
0x144   INT_ENABLE          RW      interrupt enable
0x160   CNT_PROBE           RO      probes launched
0x164   CNT_NACK            RO      NACKs sent
0x168   CNT_KILL            RO      KILLs sent
0x16C   CNT_NOTICE          RO      DECERR notices sent
0x170   CNT_DROPPED         RO      class 1 packets dropped
0x174   CNT_LATE            RO      late responses discarded by the NI
0x200   STREAM_STATUS0-15   RO      stream channel c state (0x200 + 4c, stream build)
0x240   STREAM_SENT0-15     RO      segments sent by stream channel c (0x240 + 4c, stream build)
0x280   STREAM_NOTICES0-15  RO      error notices taken for stream channel c (0x280 + 4c, stream build)
0x2C0   STREAM_SKIPPED0-15  RO      segments skipped by stream channel c (0x2C0 + 4c, stream build)
0x300   STREAM_DROPPED0-15  RO      segments dropped by stream channel c (0x300 + 4c, stream build)
======  ==================  ======  ======================================================

STREAM_CFG, STREAM_CREDITS, STREAM_TIMEOUT, STREAM_STATUS and the channel counters (STREAM_SENT, STREAM_NOTICES, STREAM_SKIPPED, STREAM_DROPPED) exist only in the stream build, and their fields are given in *Stream network interface*. In the memory build their addresses complete with PSLVERR. The registers of a channel at or above STREAM_CHANNELS read 0.

Ports are numbered as in ``lnc_pkg::port_e`` (0 local, 1 north, 2 east, 3 south, 4 west). Fields with one bit per mesh port use the mesh index (bit 0 north, 1 east, 2 south, 3 west). North is the neighbor at y - 1.

Identification
~~~~~~~~~~~~~~

**ID** (0x000, reset 0x4C4E_0001)

=====  =====  ======  ======  ==================================
Bits   Field  Access  Reset   Description
=====  =====  ======  ======  ==================================
31:16  BLOCK  RO      0x4C4E  block identifier
15:8   MAJOR  RO      0x00    major version of this register map
7:0    MINOR  RO      0x01    minor version of this register map
=====  =====  ======  ======  ==================================

**TILE_INFO** (0x004)

=====  =========  ======  ==========  ============================================
Bits   Field      Access  Reset       Description
=====  =========  ======  ==========  ============================================
31:17  reserved   RO      0
16     STREAM     RO      build       1 in the stream build, 0 in the memory build
15:12  MESH_Y_M1  RO      MESH_Y - 1  mesh height minus one
11:8   MESH_X_M1  RO      MESH_X - 1  mesh width minus one
7:4    Y          RO      tile y      this tile's y coordinate
3:0    X          RO      tile x      this tile's x coordinate
=====  =========  ======  ==========  ============================================

**BUILD_INFO** (0x008, reset 0x0408_E100 with the default parameters)

=====  =========  ======  =========  ==========================
Bits   Field      Access  Reset      Description
=====  =========  ======  =========  ==========================
31:29  reserved   RO      0
28:24  RVC_DEPTH  RO      RVC_DEPTH  slots per recovery VC
23:21  reserved   RO      0
20:16  VC_DEPTH   RO      VC_DEPTH   slots per normal VC
15:14  NUM_RVC    RO      NUM_RVC    recovery VCs per class
13:12  NUM_VC     RO      NUM_VC     normal VCs per class
11:10  reserved   RO      0
9:0    FLIT_W     RO      FLIT_W     flit payload width in bits
=====  =========  ======  =========  ==========================

Configuration
~~~~~~~~~~~~~

The reset values are those of ``lnc_pkg::MESH_CFG_RESET``. All times are in mesh clock cycles. The probe TTL, detour limit, backoff limit and K are applied by the router where a packet switches to circuit mode. The probe carries that router's K, and every hop of the circuit uses it, so the tiles may hold different values of K. A write of K takes effect at the next probe launch of the tile, including the next retry of a packet already in circuit mode, and circuits already being set up keep the K they were launched with. You can change K at any time. Keep PROBE_TTL and BACKOFF_LIMIT alike on every tile, because each router times the claims it holds from its own values, and a claim can lapse between the retries of a packet whose switch router has larger ones. A claim is timed from the values in force when it is set or renewed, so a write reaches the claims held at that moment only at their next renewal. While you write the tiles one by one, such lapses cost only the priority of the claimants. PROBE_TTL must be at least 8. A BACKOFF_LIMIT of 0 gives a backoff of one cycle.

**ROUTE_CFG** (0x010, reset 0x0040_2680)

=====  =============  ======  =====  ==================================================
Bits   Field          Access  Reset  Description
=====  =============  ======  =====  ==================================================
31:24  reserved       RO      0
23:16  BACKOFF_LIMIT  RW      64     largest first backoff (later up to 4 times)
15     reserved       RO      0
14:12  K              RW      2      hops between probe front and released data, 0 to 4
11:8   DETOUR_LIMIT   RW      6      non-productive hops allowed per probe
7:0    PROBE_TTL      RW      128    TTL of every probe attempt
=====  =============  ======  =====  ==================================================

A write with K above 4 completes with PSLVERR and leaves the whole register unchanged.

**BIST_CFG** (0x014, reset 0x0010_0400)

=====  ==============  ======  =====  ===================================================
Bits   Field           Access  Reset  Description
=====  ==============  ======  =====  ===================================================
31     BIST_ENABLE     RW      0      1 runs the in-field buffer test on every input port
30:24  reserved        RO      0
23:16  BIST_RETENTION  RW      16     retention delay between write and re-read
15:0   BIST_PERIOD     RW      1024   cycles between the starts of two slot tests
=====  ==============  ======  =====  ===================================================

When a slot test takes longer than BIST_PERIOD, the next test starts as soon as it ends. Clearing BIST_ENABLE lets the test in progress finish and starts no new one.

**LINK_CFG** (0x018, reset 0x0010_1840)

=====  =================  ======  =====  ======================================================================
Bits   Field              Access  Reset  Description
=====  =================  ======  =====  ======================================================================
31:24  reserved           RO      0
23:16  ERROR_THRESHOLD    RW      16     a link dies when its CRC errors plus replays in the window exceed this
15:8   REPLAY_TIMEOUT     RW      24     cycles the oldest unacknowledged word waits before a replay
7:0    HEARTBEAT_TIMEOUT  RW      64     cycles without a good word before a link dies
=====  =================  ======  =====  ======================================================================

HEARTBEAT_TIMEOUT must be at least 8 and larger than REPLAY_TIMEOUT. An idle side of a link sends a heartbeat every quarter of its own HEARTBEAT_TIMEOUT, and the other side kills the link after its own HEARTBEAT_TIMEOUT without a good word, so each tile's HEARTBEAT_TIMEOUT must also be larger than a quarter of every neighbor's. Keep it alike on every tile. A write that lowers HEARTBEAT_TIMEOUT restarts the count of silent cycles on every link of the tile, so the new value is counted from the write and not from the last good word. A write that raises it applies to the silence already counted. A healthy link therefore stays alive when its two ends take the same new value less than three quarters of the smaller of the old and new values apart, in mesh cycles. When the writes are further apart, for example tile by tile, every step must keep the rule between neighbors, so change the value by less than a factor of four at a time (64, then 32, then 15, for example).

**ERROR_WINDOW** (0x01C, reset 0x0000_1000)

=====  ============  ======  =====  ========================================
Bits   Field         Access  Reset  Description
=====  ============  ======  =====  ========================================
31:16  reserved      RO      0
15:0   ERROR_WINDOW  RW      4096   length of the window for ERROR_THRESHOLD
=====  ============  ======  =====  ========================================

Each side of a link counts its receiver's CRC errors plus its transmitter's replays in sub-windows of S = ceil(ERROR_WINDOW / 8) cycles, which follow each other from the mesh reset. The side declares the link dead in the cycle after the count of the current sub-window and the eight before it exceeds ERROR_THRESHOLD. Because any ERROR_WINDOW consecutive cycles lie inside those nine sub-windows, more than ERROR_THRESHOLD errors within ERROR_WINDOW cycles always kill the link, wherever they fall. Errors more than 9S - 1 cycles apart never count together, so the window can reach up to 9S cycles (4,608 at the default of 4,096). A write to ERROR_WINDOW takes effect in the current sub-window and keeps the counts already made, except that writing 0 clears them. An error enters the count in the cycle after it occurs.

**NI_TIMEOUT** (0x020, reset 0x0000_1000)

=====  ==========  ======  =====  ===========================================================
Bits   Field       Access  Reset  Description
=====  ==========  ======  =====  ===========================================================
31:16  reserved    RO      0
15:0   NI_TIMEOUT  RW      4096   cycles a transaction tag may stay outstanding (0 acts as 1)
=====  ==========  ======  =====  ===========================================================

In the stream build, NI_TIMEOUT is the number of cycles without a segment after which a channel with credits outstanding or a message in progress sends a sync, and it is part of the time after which a receiver ends a message whose channel has gone quiet (*Stream network interface*), so it should be alike on every tile. Values below the round-trip time of the network are accepted and make transactions time out. A HEARTBEAT_TIMEOUT that breaks the rules given with LINK_CFG, or an ERROR_THRESHOLD of 0, will kill links that are healthy. A REPLAY_TIMEOUT below 8 can cause replays on a healthy link, and an ERROR_WINDOW of 0 turns the error count off.

Fault state
~~~~~~~~~~~

The fault map of a tile is kept by the router's fault manager. It starts from the fuses, sampled during the mesh reset, and only adds deaths until the next mesh reset. A link dies in operation when its link layer declares it dead (heartbeat or error threshold), when the input pool of its port fails, when FAULT_SET marks it, when the neighbor reports it dead, or when the router dies. The router dies when its local input pool fails. It then reports its death and four dead links to its neighbors and kills its four links 32 cycles later, so the tile becomes unreachable and its NI completes new requests with DECERR.

Every router keeps a record of every router of the mesh (its router-dead bit and its four link-dead bits) and floods the deaths it learns. Every change of a router's own record is sent to each neighbor whose link is live, in an ``FSTATE`` message on the link's control channel, and a router that learns a new death of another router's record from such a message sends the merged record on in the same way (*Probe unit*, "Reach set"). A router enters the records of its neighbors, as last received, in its NEIGHBOR_DEAD and NEIGHBOR_ROUTER_DEAD fields. A death at a neighbor that no live path joins to the router therefore does not appear there, and the router does not fill in the shared link from its own side. A neighbor's record that names the shared link dead, or the neighbor dead, kills the shared link at this side too.

From the records every router computes the set of tiles that live links join to it. A request whose destination is outside the set of its switch router ends with DECERR at that router, without a probe.

**FAULT_MAP** (0x040). Bits 23:0 hold the router's ``lnc_pkg::fault_map_t`` unchanged. A port at the edge of the mesh reads as a dead link, and a missing neighbor reads as a dead router with four dead links. The reset value follows the fuses (``fuse_tile_dead``, ``fuse_link_dead_h``, ``fuse_link_dead_v``) and the mesh edge. A bit that is set stays set until the mesh reset.

=====  ====================  ======  =====  ============================================================
Bits   Field                 Access  Reset  Description
=====  ====================  ======  =====  ============================================================
31:25  reserved              RO      0
24     ROUTER_DEAD           RO      fuse   this router is fused off or its local input pool has failed
23:20  OWN_DEAD              RO      fuses  own link dead, one bit per mesh port
19:16  NEIGHBOR_ROUTER_DEAD  RO      fuses  the neighbor router at each mesh port is dead
15:0   NEIGHBOR_DEAD         RO      fuses  bit 4p + q: link q of the neighbor at mesh port p is dead
=====  ====================  ======  =====  ============================================================

**FAULT_SET** (0x044, reset 0x0000_0000)

====  =========  ======  =====  ===========================================
Bits  Field      Access  Reset  Description
====  =========  ======  =====  ===========================================
31:4  reserved   RO      0
3:0   LINK_DEAD  RW      0      1 marks the own link at that mesh port dead
====  =========  ======  =====  ===========================================

Writing 1 kills the link exactly as an in-field detection does, with the link-death rules of *Architecture* and a LINK_DIED interrupt. Writing 0 afterwards changes the read value only, because a dead link stays dead until the mesh reset.

**FAULT_STATUS** (0x04C, reset 0x0000_0000) and **FAULT_ENABLE** (0x050, reset 0x0000_0000)

====  ========  =======================  =====  ========================================================
Bits  Field     Access                   Reset  Description
====  ========  =======================  =====  ========================================================
31:1  reserved  RO                       0
0     CHANGED   W1C (status), RW         0      FAULT_MAP changed in operation, neighbor fields included
====  ========  =======================  =====  ========================================================

CHANGED is never set by the fuses at the mesh reset. When FAULT_MAP changes in the cycle of a write of 1 to CHANGED, the bit stays set.

Propagation bound
~~~~~~~~~~~~~~~~~

The table gives the longest time, in mesh cycles, from a cause to the fault map of each router that routes by it, and to the records and reach sets of every router, when no word of the messages involved is corrupted and a live path joins the router to the cause. The cause is the cycle in which the fault manager sees it: the link layer's dead status, the FAULT_SET bit in the mesh domain, the pool's failed status or an arriving ``FSTATE``. A router routes by a link when the link is its own or belongs to a neighbor.

=============================================  ================================  ==============================
Cause                                          Routers                           Bound
=============================================  ================================  ==============================
a link dies at one side                        that side                         1
                                               that side's neighbors             8
                                               the far side                      HEARTBEAT_TIMEOUT + 8
                                               the far side's neighbors          HEARTBEAT_TIMEOUT + 16
a router's local pool fails                    the dead router                   1 (ROUTER_DEAD), 34 (OWN_DEAD)
                                               its neighbors (all three fields)  8
                                               their neighbors                   16
a router's record changes                      routers d live hops away          d H (H = 8)
any death                                      reach sets of every router        T_REACH (see below)
                                               still joined to it
=============================================  ================================  ==============================

The far side of a link learns of its death by heartbeat loss, because a dead side sends nothing. A router's own state reaches its neighbors' maps in four cycles when the link's circuit queue is empty, and the bound allows for one message ahead of it. A record passed on by a router takes four cycles a hop on an idle link, and the bound of H = 8 cycles a hop allows for one message ahead of it as well. Fault-state messages go ahead of probe messages on every link, so the bounds hold under any flit load. Each replay of a message word on the way adds up to REPLAY_TIMEOUT + 12 cycles, and each other record waiting for the same link adds one cycle. If the death notice of a router is lost, its neighbors see their links to it die by heartbeat within 32 + HEARTBEAT_TIMEOUT + 8 cycles, and their NEIGHBOR_ROUTER_DEAD bit for it stays clear.

Reach sets
~~~~~~~~~~

The time from a death to a completed reach set at every router that is still joined to the router that sees it is

  T_REACH = T_SEEN + D (H + Q) + D + 2

where T_SEEN is the cycle in which the first router on that side sees the death (1 at the side that detects it, HEARTBEAT_TIMEOUT + 8 when only the far side of a link remains, 8 for the neighbors of a router whose pool failed), D is the largest number of live hops from that router to a router it reaches (MESH_X + MESH_Y - 2 when the live paths are as short as XY paths, and never more than the number of tiles minus one), Q is the number of other records that changed in the same interval and wait for the same links, and D + 2 is the last pass of the reach unit. With several deaths the bound is taken from the last of them.

On 8 x 8 with HEARTBEAT_TIMEOUT 64, D = 14 and up to 16 changed records, T_REACH is at most 72 + 14 x 24 + 16 = 424 cycles. ``reach_group_cut``, ``reach_stale_neighbor`` and ``reach_random`` (``make test``, 4 x 4 and 5 x 3 fault managers on modelled links of four cycles, HEARTBEAT of 40, ready three cycles in four) check a bound of this form and print each measured time, up to 167 cycles in those runs.

A request whose switch router launches it at least T_REACH after the death that cut its destination off ends with DECERR in the launch step, so B_DECERR of *Architecture* holds under any load, with only the queueing of the request and the notice in normal VCs on top. A request launched earlier ends with DECERR at its first launch step after T_REACH at the latest, because every retry reads the set again. That is at most T_REACH + 6 PROBE_TTL + 4 BACKOFF_LIMIT after the death (1,448 cycles on 8 x 8 at the defaults), plus the notice's return and the queueing, within B_DECERR and below NI_TIMEOUT.

Slot pools and VC depths
~~~~~~~~~~~~~~~~~~~~~~~~

**SLOT_STATUS0 to SLOT_STATUS4** (0x080 + 4p for input port p)

=====  ===========  ======  =====  =============================================
Bits   Field        Access  Reset  Description
=====  ===========  ======  =====  =============================================
31     PORT_FAILED  RO      0      the pool can no longer give every VC one slot
30:16  reserved     RO      0
15:8   RETIRED      RO      0      slots retired since the mesh reset
7:3    reserved     RO      0
2:0    SPARES_FREE  RO      2      spare slots not in use
=====  ===========  ======  =====  =============================================

SPARES_FREE drops while a slot test holds a spare, so it changes from period to period even without a fault.

**VC_DEPTH_p_n** (0x0A0 + 0x10p + 4n, n = 0 to 2, for input port p)

=====  ========  ======  =========  ==========================
Bits   Field     Access  Reset      Description
=====  ========  ======  =========  ==========================
31:29  reserved  RO      0
28:24  DEPTH3    RO      see below  current depth of VC 4n + 3
23:21  reserved  RO      0
20:16  DEPTH2    RO      see below  current depth of VC 4n + 2
15:13  reserved  RO      0
12:8   DEPTH1    RO      see below  current depth of VC 4n + 1
7:5    reserved  RO      0
4:0    DEPTH0    RO      see below  current depth of VC 4n
=====  ========  ======  =========  ==========================

VCs are numbered as in ``lnc_pkg::normal_vc`` and ``lnc_pkg::recovery_vc``. The depth is the number of logical entries the VC has in the port's pool. It resets to VC_DEPTH for a normal VC and RVC_DEPTH for a recovery VC, and reads 0 for a VC number above 2 * (NUM_VC + NUM_RVC) - 1 and for the recovery VCs of the local port (port 0), which have no slots. It is one lower while a slot test borrows a credit of that VC, and lower for good after a retirement with no spare left. With the default parameters the reset values are 0x0404_0808, 0x0408_0804 and 0x0000_0404 for a mesh port, and 0x0000_0808, 0x0008_0800 and 0x0000_0000 for the local port.

Event counters
~~~~~~~~~~~~~~

Every counter is 32 bits, counts up from 0 after the mesh reset and saturates at 0xFFFF_FFFF. Events of several ports in one cycle add together.

==============  ======  =====  ================================================================
Register        Access  Reset  Counts
==============  ======  =====  ================================================================
CNT_CRC_ERROR   RO      0      link words received with a CRC error, all mesh ports
CNT_REPLAY      RO      0      replays started by the link transmitters, all mesh ports
CNT_CORRECTED   RO      0      slot reads with a corrected single-bit error, all input ports
CNT_POISONED    RO      0      flits poisoned by an uncorrectable slot error, all input ports
CNT_LINK_DEATH  RO      0      own links that died in operation (fuse faults are not counted)
CNT_DECERR      RO      0      transactions completed with DECERR at this tile's initiator port
CNT_SLVERR      RO      0      transactions completed with SLVERR at this tile's initiator port
CNT_TIMEOUT     RO      0      transaction tags that reached NI_TIMEOUT
CNT_PROBE       RO      0      probes launched by this router as a switch router
CNT_NACK        RO      0      NACK messages sent by this router
CNT_KILL        RO      0      KILL messages sent by this router
CNT_NOTICE      RO      0      DECERR notices sent by this router
CNT_DROPPED     RO      0      class 1 packets dropped by this router for an unreachable destination
CNT_LATE        RO      0      responses and notices that this tile's initiator discarded
==============  ======  =====  ================================================================

Counters 0 to 7 are at 0x100 + 4i (CNT_CRC_ERROR to CNT_TIMEOUT), and counters 8 to 13 at 0x160 + 4(i - 8) (CNT_PROBE to CNT_LATE).

CNT_DECERR and CNT_SLVERR count one per transaction (one B, or one R burst), whatever the cause, including responses passed through from the target. CNT_LATE counts one per response, refusal or error notice that reaches the initiator while the tile is out of reset and completes no transaction, most of them the late answers of timed-out or reset transactions (see `Timeouts and tag reuse`_). In the stream build CNT_LATE stays 0, CNT_DECERR counts one per message that lost a segment to DECERR or was dropped at the sender, CNT_SLVERR counts the SLVERR notices received by the sending NI, and CNT_TIMEOUT counts the segments the receiving NI skipped.

**CNT_CLEAR** (0x120, reset 0x0000_0000)

=====  ========  ======  =====  ============================================
Bits   Field     Access  Reset  Description
=====  ========  ======  =====  ============================================
31:18  reserved  RO      0
17     DROPPED   W1C     0      stream build: clears the STREAM_DROPPED counters, reads 0
16     LATE      W1C     0      writing 1 clears CNT_LATE (counter 13), reads 0
15:13  STREAM    W1C     0      stream build: clears the other channel counters, reads 0
12:0   CLEAR     W1C     0      writing 1 to bit i clears counter i, reads 0
=====  ========  ======  =====  ============================================

An event in the cycle in which its counter is cleared is not counted. In the memory build a DECERR or SLVERR completion is counted when its response enters the NI's queue toward ``s_axi``, which is one tile cycle before its B or last R handshake while BREADY and RREADY are high. The count reaches the counter at the fifth mesh clock edge after that. A CNT_CLEAR write clears at the third mesh clock edge after the end of its first access cycle, or up to 3 - k tile cycles later when its setup phase starts k < 3 tile cycles after the edge at which the previous APB access ended. The clear removes the counts that reached the counter at or before that edge. In silicon each of the two crossings can take one mesh clock edge more when its synchronizer resolves late, so a count that reaches the counter within one edge of the clear may or may not be removed.

**CNT_THRESHOLD** (0x124, reset 0xFFFF_FFFF)

====  =========  ======  ==========  =======================================
Bits  Field      Access  Reset       Description
====  =========  ======  ==========  =======================================
31:0  THRESHOLD  RW      0xFFFFFFFF  counter value that raises COUNTER_LIMIT
====  =========  ======  ==========  =======================================

COUNTER_LIMIT is set one mesh cycle after any event counter, the stream channel counters included, goes from below THRESHOLD to THRESHOLD or above, so ``irq`` follows such a crossing one mesh cycle later than the other events. The crossing is judged against the THRESHOLD of the cycle in which the count changed. A THRESHOLD of 0 never raises it.

Interrupts
~~~~~~~~~~

The tile's interrupt is ``irq = |(INT_STATUS & INT_ENABLE) | (FAULT_STATUS & FAULT_ENABLE)``. It is formed in the mesh domain and synchronized to the tile clock, so ``irq[t]`` follows a change of either register after two to three tile clock cycles. It is low while either domain is in reset. A status bit is set by an event in operation, never by the fuses at reset. When an event and a write of 1 to its bit fall in the same cycle, the bit stays set.

**INT_STATUS** (0x140, reset 0x0000_0000) and **INT_ENABLE** (0x144, reset 0x0000_0000)

====  =============  ================  =====  ============================================================================
Bits  Field          Access            Reset  Set when
====  =============  ================  =====  ============================================================================
31:5  reserved       RO                0
4     NI_TIMEOUT     W1C (status), RW  0      a transaction tag reached NI_TIMEOUT, or a stream receiver skipped a segment
3     COUNTER_LIMIT  W1C (status), RW  0      an event counter reached CNT_THRESHOLD
2     SLOT_RETIRED   W1C (status), RW  0      a slot of any input pool was retired
1     PORT_FAILED    W1C (status), RW  0      an input pool failed (PORT_FAILED in SLOT_STATUS)
0     LINK_DIED      W1C (status), RW  0      an own link died in operation (any cause, FAULT_SET included)
====  =============  ================  =====  ============================================================================
