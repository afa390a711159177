NI packet formats
=================

The AXI network interface (``lnc_axi_ni``) turns every AXI transaction into one request packet and one response packet. Its tile side holds the initiator (``s_axi``) and the target (``m_axi``) and runs in the tile clock. Its mesh side injects into and ejects from the router's local port and runs in the mesh clock. Five asynchronous FIFOs join the two sides: read requests, write requests and target responses go toward the mesh, and requests for the target and responses for the initiator come back. Requests travel in message class 0 and responses in class 1.

This page gives the layout of every packet the NI sends or accepts, and the rules the NI keeps internally. The behavior at the ports is specified in :doc:`interface`.

Flit layout
-----------

A flit of ``FLIT_W`` bits is seen as ``C = FLIT_W / 64`` chunks of 64 bits, chunk ``i`` at bits ``64 i + 63`` to ``64 i``. The routing header (``lnc_pkg::head_t``) is chunk 0 of the first flit of every packet. The NI fills the head as follows.

==============  ==============================================================================
Field           Value
==============  ==============================================================================
dst, src        destination and source tile
mclass          0 for requests, 1 for responses and notices
qos             AxQOS[3] of the request, copied into its response
age             0
la_port         XY output port at the source router, set by the mesh side at injection
ptype           ``PKT_DATA``, or ``PKT_NOTICE`` for a timeout notice
ret             write bit, initiator tag and the use's epoch
bits 63:48      stamp, the slice of the request's entry into the network, set by the mesh side at injection
msg             ``MSG_READ_REQ``, ``MSG_WRITE_REQ``, ``MSG_READ_RESP`` or ``MSG_WRITE_RESP``
resp            OKAY in requests, the response in write responses, refusals and notices
other fields    0 (fault_ahead, busy, attempt)
==============  ==============================================================================

A response packet carries the request's ``ret`` handle and stamp unchanged, so the initiator finds its tag, epoch and the age of its request in it. A router that builds an error notice copies both from the request. The write bit of ``ret`` tells write and read responses apart, also in notices that a router builds.

Requests
--------

A request starts with three header chunks: the head, the address and the attributes. They are placed in order from chunk 0 of the first flit, so the header takes one flit when ``C`` is 4 or more, two flits at 128 bits and three flits at 64 bits. Unused chunks of the last header flit are zero.

===============  ======  ===========================================
Attribute chunk  Bits    Content
===============  ======  ===========================================
advance          50      set by the target's mesh side, see `Timeout counts`_
stale            49      set by the target's mesh side, see `Timeout counts`_
fence            48:33   timeout count of the source NI
id               32:25   AxID at the initiator port
len              24:17   AxLEN
size             16:14   AxSIZE
burst            13:12   AxBURST
lock             11      AxLOCK
cache            10:7    AxCACHE
prot             6:4     AxPROT
qos              3:0     AxQOS
reserved         63:51   0
===============  ======  ===========================================

The address chunk holds the whole AXI address, zero-extended to 64 bits, and the target passes it to ``m_axi`` unchanged. The target uses the id field only to pair exclusive accesses (see `Exclusive access`_). The initiator leaves fence, stale and advance at 0, and its mesh side writes the fence field as the request enters the network. A read request is the header alone, and its last header flit is the tail.

A write request continues with its data in units. A unit is one flit that holds a sideband chunk in chunk 0 and ``G = C - 1`` beats in chunks 1 to ``G``. Byte ``j`` of the sideband chunk is the write strobe of the beat in chunk ``j + 1``. At 64 bits, where a flit holds one chunk, a unit is two flits: a sideband flit with the strobe in byte 0, then the data flit. Units start in the flit after the header. The last unit is the tail and may be partly filled, and the target counts beats from AxLEN.

Responses
---------

A write response, a refusal and a notice are a single flit that holds only the head. A refusal has ``resp`` SLVERR and answers a request that the target could not perform or found stale. A timeout notice is built by the initiator's own mesh side and never enters the network.

A read response is a head flit followed by data units laid out as in a write request. The sideband byte of each beat holds the beat's response in bits 1:0 and a valid flag in bit 7, so a partly filled last unit marks its empty places. A read response whose head carries a response other than OKAY has no data, and the initiator returns that response on every beat.

Packet lengths
--------------

=========  ======  =============  ===============  ===========================
FLIT_W     C       Header flits   Beats per unit   Longest packet (256 beats)
=========  ======  =============  ===============  ===========================
64         1       3              1 (two flits)    515
128        2       2              1                258
256        4       1              3                87
512        8       1              7                38
=========  ======  =============  ===============  ===========================

The longest packet enters the NI's drain period below.

Poison
------

A poisoned flit anywhere after the head makes the whole packet poisoned. The target answers a poisoned request with a refusal and does not issue it, and the initiator completes a poisoned response with SLVERR. A packet whose head flit is poisoned cannot be trusted to name its source or tag, so the mesh side sinks it without an answer and the initiator's timeout completes the transaction.

Internal rules
--------------

Tags and epochs
~~~~~~~~~~~~~~~

The initiator gives every transaction one of 64 tags, reads from the lowest free tag and writes from the highest, and frees a tag as soon as its transaction has completed. The mesh side stamps an epoch into the ``epoch`` field of the ``ret`` handle of every request it injects, by the rules of *Interface*, and records the tag as open, with the epoch, its start time and its destination. A response or notice is accepted only while its tag is open, with the same write bit and the same epoch, and accepting it closes the tag, so a tag completes once.

A scanner reads one tag per mesh cycle, so a tag that has been open for NI_TIMEOUT cycles is closed within 64 more cycles, and a timeout notice with SLVERR is passed to the initiator. A response that arrives in the same cycle as the scan wins. A tile reset closes every open tag, and the scanner reaches each of them within the 64-cycle sweep that follows.

A use of a tag that times out or is open at a tile reset is marked, and the scanner abandons it when it next reaches the tag, within 64 cycles. The mesh side keeps the abandoned epochs of every tag relative to the current slice, as an 8-bit set whose bit i stands for epoch s + i. It sets the bit of an abandoned use when its epoch lies in the window. At every slice boundary it shifts every set down by one place, which drops the epoch of the slice that ends and brings in a clear bit for the epoch that enters. A response or notice that matches no open use is discarded and counted as a late response, and one whose epoch has its bit set clears it one cycle later. A late answer that arrives while its use is marked ends the mark, and the use is then not abandoned. A request head takes the epoch s + i of the lowest clear bit i of its tag's set. The mesh side registers a vector of tags that are marked or whose set is full and passes it to the initiator through a synchronizer, and the initiator gives out no such tag. A head that took a tag in the few cycles before its bit arrived waits at the mesh side. A mesh reset clears every set and restarts the slices.

This rule relies on every request being answered by at most one packet (a response, a refusal or a notice), which the network and the target keep. Because the slices are 65,536 cycles long and the window covers half of the 16 epochs, an epoch comes round into a window only more than 524,288 cycles after a request stamped with it entered the network. The stamp keeps every older answer out, as described below. The cost is 8 abandoned bits and 4 epoch bits per tag (768 flops), a 16-bit cycle counter, four 16-bit slice numbers, and 128 flops that synchronize the unusable vector.

Stamps
~~~~~~

The mesh side keeps the numbers of the current slice and of the three before it, and a stamp is fresh while it equals one of them. It writes the current slice number into bits 63:48 of every request head it injects.

* A response or notice from the network completes a use only if its stamp is fresh. An expired one is discarded, counted in CNT_LATE and leaves the abandoned sets unchanged, because its epoch may already belong to a later abandoned use.
* A request whose stamp has expired when it reaches the front of the target's ejection buffer is sunk without a slot and without an answer, as a request with a poisoned head is.
* The slot table keeps each request's stamp. A scan reads one slot per mesh cycle and marks an open slot whose stamp has expired, so every slot is marked within 64 cycles of its expiry. The slave's answer to a marked slot frees the slot and is dropped. The walk after a tile reset frees a marked slot without a refusal.
* A refusal and a response carry the stamp of their request. The stamps and marks cost 1,088 flops in the slot table.

Routers poison an expired head as they read it (*Architecture*, "Packet lifetime"), so an expired answer that reaches the initiator is usually poisoned already. It is discarded either way.

Holds
~~~~~

The drain period is ``4 (MESH_X + MESH_Y - 2) + PROBE_TTL (BACKOFF_LIMIT + 12) + F_MAX`` mesh cycles, with F_MAX from the table above. Holds are kept in two sets that move on at the end of every drain period.

* After a tile reset, the mesh side reads every tag that was open and holds its destination for one to two drain periods. It injects no request head until this sweep of 64 cycles is over.
* After a write times out, its destination is held for one to two drain periods.
* A request head for a held destination waits at the mesh side. Reads and writes queue separately, so a held write does not stop reads.

These holds make it unlikely that a newer request overtakes an old one in the network. Neither tag reuse nor the order after a timeout depends on them.

Timeout counts
~~~~~~~~~~~~~~

The initiator's mesh side counts its timeouts, and tile resets that found a tag open, in a 16-bit fence count. It stamps the count it holds when a request head leaves into the fence field of that request. The target's mesh side keeps, for every source tile, the last count it has delivered to the target. As it delivers the attribute chunk of a request, it compares the request's count with that entry.

==========================  =======================================  ===================
Request's count             Marking                                  Entry
==========================  =======================================  ===================
no entry yet, or equal      none                                     set to the count
higher                      advance                                  set to the count
lower                       stale                                    unchanged
==========================  =======================================  ===================

A count is lower when the entry minus the count, modulo 65,536, lies between 1 and 32,767. The target refuses a stale request with SLVERR and does not issue it. It issues a request marked advance only when no slot is busy on ``m_axi``, so every request it issued earlier has been answered by the slave. A refusal of a request whose use was abandoned is discarded at the initiator as a late answer. The table costs 17 flops per tile of the mesh, 272 at 4 x 4.

Target slots
~~~~~~~~~~~~

The mesh side gives every request it passes to the target one of 64 slots and keeps the request's source, ``ret`` handle and QoS bit there. The slot keeps the request's stamp, and the slot number travels to the target in the head's ``ttl`` field and is also the ID on ``m_axi``, except for a paired exclusive write (see `Exclusive access`_). The target answers with the slot number in the same field, and the mesh side rebuilds the response head from the slot, with the request's stamp, and frees the slot when the head is injected. A response is sent however late it is while its stamp is fresh, because the initiator needs it to end an abandoned use of its tag. While the tile is in reset, the mesh side answers new requests itself, and after a tile reset it sends a refusal for every slot still open. A slot is not reused while the target still uses its ID, which covers slave responses that are still due after a mesh reset.

Exclusive access
~~~~~~~~~~~~~~~~

A slave's exclusive monitor pairs an exclusive read with the exclusive write that follows it by their ID. The target therefore issues the exclusive write of an initiator thread, named by its source tile and its AxID, with the ID of the thread's last exclusive read, and passes EXOKAY back unchanged.

When an exclusive read is queued for ``m_axi``, the target reserves its slot number for the thread in a table of four entries. A reserved ID is kept busy toward the mesh side, so no other request is given it. The busy vector leaves the target from a flop, because an ID that moves from a reservation to a loan in one edge could glitch free in the decoded vector. A later exclusive read of the same thread moves the reservation to its own slot. When the table is full, a new thread replaces an entry chosen in round-robin order. The exclusive write that finds its thread's reservation is issued with the reserved ID, and the ID stays busy until its B arrives. The B is returned to the slot of the write. An exclusive write that finds no reservation, because no exclusive read of its thread went before it, because the entry was taken by another thread, or because a mesh reset cleared the table, is not issued. The target answers it with OKAY, which is the AXI response of a failed exclusive write, so the master retries the sequence. Reservations are cleared by a mesh reset and by a tile reset.

Ejection buffers
~~~~~~~~~~~~~~~~

The mesh side has a region of its ejection buffer for every VC of both classes, recovery VCs included, with the depth that the router advertises for it. A circuit ends on a recovery VC of the local port, and its flits are written into that VC's own region whatever the normal VCs hold. Each class is read one packet at a time, and every flit read returns its credit on ``eject_credit`` with its own VC number.

Pipeline stages
~~~~~~~~~~~~~~~

Two stages keep the NI's long decisions off the crossing outputs and the tag table, at the cost of a cycle each on the way into the network.

* The initiator stages the oldest AR and the oldest AW for a tile cycle before it gives them a tag. Because the address FIFOs and stages sit ahead of the tags, the initiator counts the transactions open at ``s_axi`` and takes no AW or AR while 64 are open. With one place left, AR and AW take turns at it, one tile cycle each. While a request is loaded into its stage, its ID (and for a read its destination) is compared with all 64 tags, and the result is kept up to date as tags are freed. The same-ID holds of *Interface* then read registered match vectors.
* The mesh side reads the three crossings toward the network (read requests, write requests, target responses) through a register stage of two entries each, so the injection arbiter decodes heads from registers. A stage is emptied while its crossing is down, so it passes on no word after a reset has reached the mesh side.

Neither stage lies between ``inject`` and ``eject``, so the NI-to-NI figure of *Architecture* is unchanged.

Resets between the domains
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each side treats the other domain as down once all five crossings report it down, and as up again once any crossing is up. No producer therefore drops a valid that a crossing could still take. On a mesh reset, the initiator drops the queued request commands, which hold a tag. It counts, at the edge where the mesh side goes down, how many commands wait in each command FIFO and how many requests wait in the address FIFOs and stages, and marks that many of each as stale. The mark does not depend on how many resets follow, so a write whose W beats come after several mesh resets is still dropped. A stale command is never sent. A stale request takes a tag once the mesh side is back and completes with SLVERR without being sent (DECERR if its address reaches no tile). The write packetizer takes and drops the W beats of both. Every other open transaction completes with SLVERR when the mesh side is back. While the mesh side is down, the initiator raises no new B and starts no new read burst. A response that is already raised stays up, and a read burst that has started runs to its last beat. The target drops requests not yet issued, finishes write bursts already started and discards the responses of transactions issued before the reset. It issues no request until every request issued before the reset has finished on ``m_axi``, because the timeout counts that order requests after a timeout restart with the mesh side.

A tile reset cuts the packets that the mesh side is injecting from the tile's crossings. The mesh side ends each of them with a poisoned tail on its VC as soon as that VC has a credit, which can be after the tile side is up again, and it takes no flit from the same crossing before that tail.

A mesh reset drops the flit that waits at the tile side of a crossing toward the network, in the write packetizer or the response packetizer, together with the rest of its packet. The first flit to cross after the reset is therefore always a head.

Limits
------

* A write costs its header flits on top of its data, so single-beat writes enter the network at one every two cycles at 256 bits.
* At 64 bits a read request takes three flits. Once the queues are full, AR takes one single-beat read every 6 mesh cycles with VC_DEPTH 4, and every 4 mesh cycles with VC_DEPTH 8 or 16.
* At 64 bits every W beat takes a strobe flit and a data flit. With VC_DEPTH 4 the local port's credit loop needs more than the four slots, so W runs at one flit every two mesh cycles, one beat every 4 mesh cycles. With VC_DEPTH 8 or 16, W runs at half a beat per tile cycle. R is released from the reorder buffer at one beat per tile cycle.
* A tag whose window holds 8 abandoned epochs is out of use until the next slice boundary, at most 65,536 mesh cycles.
* A packet that stays 2^32 mesh cycles or more in one router input VC or in the injection stage carries a stamp that looks fresh again. A later use of its tag can then take its answer.
* A source whose fence count has moved on by 32,768 or more since the target last delivered one of its requests is taken as stale there, until its count moves on again.
* A request that carries a new count waits at its target until nothing is outstanding on ``m_axi``, and the requests behind it wait too.
* After a mesh reset, a target issues nothing until its slave has answered every request issued before the reset.
* The target pairs exclusive accesses of four initiator threads at a time. More threads that interleave exclusive sequences at one target take each other's entries, so their exclusive writes fail and must be retried.

The rates at 64 bits were measured between neighbors with one normal VC, a tile clock of 2,500 ps and a mesh clock of 1,876 ps, by ``make test T=top_channel_rates_2x2`` (VC_DEPTH 4: W 0.339 beats per tile cycle, R 1.000, AR 0.224) and its twins ``top_channel_rates_depth8_2x2`` and ``top_channel_rates_depth16_2x2`` (W 0.501, R 1.000, AR 0.333).
