Stream network interface
========================

The stream network interface (``lnc_axis_ni``) carries AXI4-Stream messages between tiles. Its tile side holds the AXI4-Stream slave (``s_axis``) and master (``m_axis``) and runs in the tile clock. Everything else runs in the mesh clock: the sender, which cuts messages into segments, the receiver, which puts segments back in order, and the injection and ejection at the router's local port. Two asynchronous FIFOs join the sides, one beat wide each. The tile side (``lnc_axis_ni_tile``) holds the ``m_axis`` output register and a few bits per channel that carry messages through a mesh reset. All other protocol state sits in the mesh domain beside the registers.

You connect the stream build through ``lnc_mesh_axis``. The behavior at its ports is given in :doc:`interface` ("Stream build operation"). This page gives the packet formats, the sender and receiver rules that verification needs, and the registers the stream build adds.

Mesh top
--------

``lnc_mesh_axis`` has these parameters. The first seven are those of ``lnc_mesh_axi`` and have the same ranges.

================  ===========  =======  ===============================================
Parameter         Range        Default  Meaning
================  ===========  =======  ===============================================
MESH_X, MESH_Y    2 to 16      4, 4     mesh width and height in tiles
FLIT_W            64 to 512    256      flit payload width, a multiple of 64
NUM_VC            1 to 3       2        normal VCs per message class
NUM_RVC           1 to 3       3        recovery VCs per message class
VC_DEPTH          4 to 16      8        slots per normal VC
RVC_DEPTH         4 to 16      4        slots per recovery VC
STREAM_CHANNELS   1 to 16      4        channels per tile, sending and receiving
SEGMENT_FLITS     1 to 16      4        largest segment in data units
CHANNEL_SEGMENTS  2 to 16      4        receive buffer per channel in segments
================  ===========  =======  ===============================================

NT is MESH_X * MESH_Y. Every per-tile port is a packed array over the tile number t, and every port of tile t is synchronous to ``clk_tile[t]`` unless the table says otherwise.

=================  ===  =======================  ======  ==============================================
Signal             Dir  Width                    Clock   Description
=================  ===  =======================  ======  ==============================================
clk_mesh           in   1                        mesh    mesh clock
rst_mesh_n         in   1                        mesh    synchronous mesh reset, active low
clk_tile           in   [NT-1:0]                 tile t  clock of tile t's stream and APB sides
rst_tile_n         in   [NT-1:0]                 tile t  synchronous reset of tile t, active low
s_axis_tdata       in   [NT-1:0][63:0]                   data the tile sends
s_axis_tkeep       in   [NT-1:0][7:0]
s_axis_tlast       in   [NT-1:0]
s_axis_tdest       in   [NT-1:0][7:0]                    destination tile {y, x}
s_axis_tid         in   [NT-1:0][3:0]                    channel, below STREAM_CHANNELS
s_axis_tvalid      in   [NT-1:0]
s_axis_tready      out  [NT-1:0]
m_axis_tdata       out  [NT-1:0][63:0]                   data the tile receives
m_axis_tkeep       out  [NT-1:0][7:0]
m_axis_tlast       out  [NT-1:0]
m_axis_tdest       out  [NT-1:0][7:0]                    source tile {y, x}
m_axis_tid         out  [NT-1:0][3:0]                    channel as sent
m_axis_tuser       out  [NT-1:0]                         last beat of a message that lost a segment
m_axis_tvalid      out  [NT-1:0]
m_axis_tready      in   [NT-1:0]
s_apb_psel         in   [NT-1:0]
s_apb_penable      in   [NT-1:0]
s_apb_pwrite       in   [NT-1:0]
s_apb_paddr        in   [NT-1:0][11:0]
s_apb_pwdata       in   [NT-1:0][31:0]
s_apb_prdata       out  [NT-1:0][31:0]
s_apb_pready       out  [NT-1:0]
s_apb_pslverr      out  [NT-1:0]
irq                out  [NT-1:0]                         tile interrupt, active high
fuse_tile_dead     in   [NT-1:0]                 static  tile t is fused off
fuse_link_dead_h   in   [(MESH_X-1)*MESH_Y-1:0]  static  link (x, y) to (x+1, y) is dead
fuse_link_dead_v   in   [MESH_X*(MESH_Y-1)-1:0]  static  link (x, y) to (x, y+1) is dead
=================  ===  =======================  ======  ==============================================

``lnc_tile_axis`` is one tile. It has the ports of ``lnc_tile_axi`` with the stream ports of one tile in place of the AXI4 ports, and the three stream parameters. It holds ``lnc_tile_core`` (router, register block and reset synchronizers, shared with the memory build) and ``lnc_axis_ni``.

Packet formats
--------------

A flit is seen as C = FLIT_W / 64 chunks of 64 bits, as in *NI packet formats*. Every stream packet starts with two header chunks: the routing head (``lnc_pkg::head_t``) in chunk 0 and the stream chunk in chunk 1. The header is one flit when C is 2 or more and two flits at 64 bits. Unused chunks of a header flit are zero.

The NI fills the head as follows. The channel, the sending tile's reset epoch and the message slot of a segment travel in the ``ret`` handle, and the channel's generation travels in the stamp bits, which stream packets need for nothing else. A router copies both into the error notice it builds from the head, so the notice names the channel, the epoch, the generation and the message of the segment or sync that failed.

============  ===================================================================================
Field         Value
============  ===================================================================================
dst, src      destination and source tile
mclass        0 for data and sync, 1 for credits
qos           0
ptype         ``PKT_DATA``
msg           ``MSG_STREAM_DATA``, ``MSG_STREAM_SYNC`` or ``MSG_STREAM_CREDIT``
ret.write     bit 2 of the message slot (data only, see `Sender`_)
ret.tag       channel (TID) in bits 3:0, bits 1:0 of the message slot in bits 5:4 (data only)
ret.epoch     reset epoch of the sending tile (in a credit, the epoch copied from the data it answers)
resp          OKAY
stamp         generation of the channel in bits 51:48, as ``gen`` in the stream chunk, bits 63:52 zero
probe fields  0 (busy, attempt, fault_ahead)
============  ===================================================================================

The stream chunk (``lnc_axis_ni_pkg::stream_chunk_t``) is the same for all three messages.

=====  =========  ==========================================================================
Bits   Field      Meaning
=====  =========  ==========================================================================
63:16  reserved   0
15:14  reserved   0
13     last       data: the segment ends a message (holds the beat with TLAST), sync: see below
12     first      data: the segment starts a message
11:8   gen        generation of the sending channel, see `Sender`_
7:0    seq        data: sequence number; sync: segments sent; credit: running total freed
=====  =========  ==========================================================================

Stream data
~~~~~~~~~~~

``MSG_STREAM_DATA`` travels in class 0. The header is followed by one to SEGMENT_LEN data units, the last of which is the tail. A unit is one flit at C of 2 or more, holding a sideband chunk in chunk 0 and G = C - 1 beats in chunks 1 to G. At 64 bits a unit is two flits, the sideband flit and then one beat, so G is 1.

=====  =========  =====================================================
Bits   Field      Sideband chunk
=====  =========  =====================================================
63:56  beats      beats in this unit, 1 to G
55:0   keep       byte j holds the TKEEP of the beat in chunk j + 1
=====  =========  =====================================================

At C = 8 the seventh TKEEP byte (bits 55:48) is used, so ``beats`` never overlaps a TKEEP byte. Only the last unit of a segment can hold fewer than G beats. Beats appear in the order they were accepted on ``s_axis``, and TDATA travels unchanged.

=========  ====  ===============  ======================
FLIT_W     C     Beats per unit   Longest segment, flits
=========  ====  ===============  ======================
64         1     1 (two flits)    2 + 2 SEGMENT_FLITS
128        2     1                1 + SEGMENT_FLITS
256        4     3                1 + SEGMENT_FLITS
512        8     7                1 + SEGMENT_FLITS
=========  ====  ===============  ======================

Stream sync
~~~~~~~~~~~

``MSG_STREAM_SYNC`` travels in class 0 and is the header alone (one flit, two at 64 bits). Its ``seq`` is the number of segments the channel has sent in its generation, modulo 256, so every segment below it exists. Its ``last`` bit is set when the last of those segments ended a message (or none was sent). It needs no credit.

Stream credit
~~~~~~~~~~~~~

``MSG_STREAM_CREDIT`` travels in class 1 from the receiving tile to the sending tile and is the header alone. Its ``gen`` and ``ret.epoch`` are those of the receiver's state for the channel, and its ``seq`` is the running total of segments the receiver has freed for the channel in that generation, modulo 256. A later credit packet makes up for an earlier one that was lost.

Error notices
~~~~~~~~~~~~~

A segment or sync that ends with DECERR at a switch router comes back as a class 1 notice built by that router. Its ``ptype`` is ``PKT_NOTICE``, ``resp`` is DECERR, ``dst`` is the sending tile, and ``msg``, ``ret`` and the stamp bits are copied, so the notice names the channel, the epoch and the generation. The sender takes a notice only when its epoch is the current one, and a notice of an older generation of the channel only counts its message (see `Sender`_). A credit packet that fails is dropped in the network and repaired by the next one. A poisoned segment is discarded by the receiver and later skipped like a lost one.

Sender
------

The sender takes beats from the tile crossing in order, one per mesh cycle, and keeps a table of STREAM_CHANNELS channels in flops: destination, generation, next sequence number, running credit total, sync timer, the timer of an unanswered sync, the unreachable flag, and four message slots (the first sequence number of the message that holds each and whether it has been counted). The syncs, the timers of unanswered syncs, the unreachable flag and the probes are kept in ``lnc_axis_ni_send_sync``, and ``lnc_axis_ni_send_unit`` packs the beats into units.

* A segment holds beats of one channel. It ends after its last beat with TLAST, when it holds SEGMENT_LEN full units, when the next beat is of another channel, or when no beat has arrived for 16 mesh cycles.
* A segment is sent only with a credit of its channel. The channel holds STREAM_CREDITS minus the segments it has sent that the running credit total does not yet cover. A segment is opened and filled before its credit has returned, so the time to fill it is not part of the credit loop, but the beat that would close it waits at the front of the crossing until the credit is there, and so does every other channel. A segment of a channel marked unreachable, or one still open when the sender restarts after a tile reset, is closed without a credit, because its credits may never return.
* A beat that starts a message with a new TDEST waits until every credit of the channel has returned. The channel then moves on to the next generation and starts again at sequence number 0.
* While a channel has credits outstanding or a message in progress (a beat without TLAST taken, and not yet the message's TLAST), it sends a sync once NI_TIMEOUT cycles have passed without a segment or sync of the channel. A source that stops in the middle of a message therefore keeps the message open at the receiver (see `Receiver`_). A channel marked unreachable sends only the probes below, and a sender that restarts after a tile reset sends no sync.
* A credit packet is taken when its source, generation and epoch match the channel and its total lies between the running total and the next sequence number. Any other credit packet is dropped.
* A DECERR notice of the channel's current generation marks the channel unreachable. While it is marked, the rest of the message in progress and every further message of the channel to the same TDEST are taken at one beat per mesh cycle and dropped up to each TLAST, and no beat of the channel waits for a credit. A SLVERR notice is counted in CNT_SLVERR and changes nothing else.
* A receiver answers every sync with a credit packet, so a channel whose credits cannot come back is found by its syncs. When a channel with segments out has sent a sync and then takes no credit packet for 16 NI_TIMEOUT + 2 B_DRAIN mesh cycles, its return route is taken as lost and the channel is marked unreachable, as by a DECERR notice. Its segments reach the receiver, so they are not counted, but the rest of its message in progress and its further messages to the same TDEST are dropped and counted as below. The sixteen sync periods let a loss of credits that ends sooner be repaired without a drop.
* A marked channel probes its route with a sync once one drain bound has passed since its last notice or probe and no segment of the channel is open. The first probe after the mark moves the channel to the next generation with full credits, so it carries ``seq`` 0 and ``last`` set, and the probes that follow repeat it in that generation. A probe needs no credit and no beat waits for it. A credit packet of the probe's generation, taken under the rule above, clears the mark, and the channel's next message is sent as usual. A DECERR notice for a probe keeps the mark, so a destination that stays unreachable gets one probe per drain bound.
* The mark is also cleared at the start of a message with another TDEST. The channel then moves on to the next generation with full credits at once.
* A beat that waits for a credit, or for the credits of a TDEST change, holds ``s_axis`` for every channel. A marked channel never waits. A channel whose destination becomes unreachable holds ``s_axis`` for at most NI_TIMEOUT + B_DECERR + 64 mesh cycles at zero load (7,936 on 4 x 4 at the reset registers), counted from the first cycle in which one of its beats waits. Each segment it has out either ends with DECERR within B_DECERR of its injection or has reached the receiver, and a credit that cannot come back is replaced by the sync that leaves within NI_TIMEOUT of the wait's start, because the channel's last segment was opened before it, and whose DECERR marks the channel. The 64 cycles cover the sync's wait behind a segment being injected and the taking of the notice. Busy retries can delay a DECERR further (see *Known issues*). A channel whose credits cannot come back while its segments arrive holds ``s_axis`` for at most 17 NI_TIMEOUT + 2 B_DRAIN + 64 mesh cycles (89,374 on 4 x 4 at the reset registers), counted in the same way, because its sync leaves within NI_TIMEOUT of the wait's start.
* CNT_DECERR counts one per message that lost a segment to DECERR or had beats dropped by the sender, whatever the order in which the notices arrive. Every segment names its message by a slot in the ``ret`` handle: slot 4 for a message of one segment, slots 0 to 3 in turn for messages of several segments, and slot 5 for a segment sent after its message was counted. A notice for slot 4 counts. The first notice for one of slots 0 to 3 whose generation is that of the message in the slot counts that message, and later notices for the slot do not. A message dropped whole is counted at its first beat. When a mark drops the rest of a message in progress, that message is counted at once unless a notice has already counted it, and the segment it still closes names slot 5. A notice for a sync or for slot 5 is not counted itself. A notice of an older generation is counted under these rules but never marks the channel, because it names a segment or sync sent before the channel moved on.
* A slot is given again only when the message that held it has no segment out. The first segment of a message of several segments waits at its close until then, like a segment that waits for a credit. Because the three messages between hold two segments each, this wait can happen only with STREAM_CREDITS of 8 or more. A move to the next generation frees every slot at once.
* A beat whose TID is STREAM_CHANNELS or above is taken and dropped, and its TLAST counts one DECERR. A fused-off tile takes and drops every beat in the same way.
* After a tile reset the sender takes no beat and sends no sync or probe for one drain bound, then starts every channel at sequence number 0 with full credits and the new epoch. A segment that was being filled when the reset reached the mesh side is closed and sent with what it holds, so no packet is cut in the network.

Receiver
--------

The receiver keeps, for every channel number, the key of the sending channel (source tile, epoch and generation), the next sequence number to deliver, a bit per buffer place, and the running total of freed segments. Segments are written into one buffer (``lnc_ram_1r1w``) with a region per channel, a place per segment and a word per unit. The place and unit counts are CHANNEL_SEGMENTS and SEGMENT_FLITS rounded up to powers of two, and a segment goes to place ``seq`` modulo the place count. The receiver (``lnc_axis_ni_recv``) parses packets, writes the buffer and keeps the channel state. It picks the next segment and hands it to the delivery unit (``lnc_axis_ni_deliver``). Credit packets, the counts of skipped and dropped segments and the channel status leave through ``lnc_axis_ni_recv_report``. The delivery unit reads the segment's units from the buffer into a queue of four units, which also carries each unit's channel, source and marks, and serializes the queue into beats toward the tile crossing. The buffer place is freed when its last unit has been read, so the next segment is picked and read while the queue still holds beats of the one before, and beats of consecutive segments follow each other without a gap.

* A segment or sync whose key differs from the stored one resets the channel to the new key, with sequence number 0 and total 0. A message that was partly delivered is ended with the added beat below.
* A segment whose sequence number lies outside the window of CHANNEL_SEGMENTS from the next number to deliver, or whose place is taken, is dropped and counted in STREAM_DROPPED. A segment sent with a credit always has its place, so only a stale packet or a segment closed without a credit (see `Sender`_) is dropped. When the dropped segment is the one just past the window (the next number to deliver plus CHANNEL_SEGMENTS), the receiver keeps its number. Once the segment enters the window it is known to be missing, as if from a sync that said it ended a message, so it is skipped under the timeout below and the message that held it is ended at once with the added beat (see the rule for the last known segment below). A segment closed without a credit is the last one its sender sends of that message, so nothing of the message can follow it.
* A segment is placed by the window at its header and kept only if its number is still in the window when its tail arrives. A segment whose number is skipped while it arrives, in the cycle of its tail too, is late, and it is dropped and counted in STREAM_DROPPED.
* Segments are delivered in sequence order, one whole segment at a time, with round-robin between channels that have their next segment. A freed segment (one whose units have all been read) adds one to the running total and asks for a credit packet. Requests of one channel are merged until the packet is sent.
* A sync asks for a credit packet and raises the known end of the channel to its ``seq`` when that lies within the window.
* While the next segment is missing and a later one has arrived or is known from a sync, a timer counts mesh cycles. When it reaches the receive timeout (STREAM_TIMEOUT, or the drain bound while STREAM_TIMEOUT is 0), the segment is skipped, its credit is returned, and CNT_TIMEOUT and the NI_TIMEOUT interrupt count it. The timer then starts again for the next missing segment.
* The last beat of a message that lost a segment carries TUSER. If a segment that starts a message is delivered while the previous message has not ended, the receiver first delivers an added beat with TKEEP zero, TDATA zero, and TLAST and TUSER set.
* Every data segment names its message by the slot in its ``ret`` handle (see `Sender`_), and the receiver keeps the slot of each place and of the channel's open message. A segment that does not start a message continues the open message when bits 1:0 of the two slots agree, or when the segment names slot 5. Any other such segment belongs to a later message whose start was lost, for example when the segments between them were skipped. The receiver then ends the open message with the added beat first, and delivers the later message from that segment on with TUSER on its last beat. A segment of slot 5 is the last one its message sends, so after it every segment that does not start a message belongs to a later one.
* When the skipped segment is the last one known and the segment or sync that made it known said that it ended a message, the receiver delivers the added beat at once, with no later message needed. A channel that goes quiet after losing the segment with TLAST therefore has its message ended within NI_TIMEOUT + B_DRAIN + the receive timeout mesh cycles after the segment was sent: the sender's sync leaves after NI_TIMEOUT, reaches the receiver within B_DRAIN, and the receiver skips the segment one receive timeout later. A lost sync is repeated after another NI_TIMEOUT.
* A message is open at the receiver once a segment of it without TLAST has been delivered. When a channel has a message open, no segment ready to deliver and no gap, and no segment or sync of the channel has arrived for NI_TIMEOUT + the receive timeout mesh cycles (NI_TIMEOUT of the receiving tile), the receiver ends the message with the added beat. It then drops the channel's segments that do not start a message, until one that does. A sender syncs at least every NI_TIMEOUT while a message is in progress, and its packets arrive within B_DRAIN, so with NI_TIMEOUT alike on every tile and the receive timeout at the drain bound, only a message whose rest can never arrive is ended this way: its segment with TLAST ended with DECERR, every route from the sender was cut, or the sender was reset. The added beat is handed toward ``m_axis`` within B_DRAIN + NI_TIMEOUT + the receive timeout mesh cycles after the last segment or sync of the channel that reaches the receiver was sent, for example after the last route to the receiver was cut, whatever the sender does.
* While the tile side is in reset, delivered beats are dropped. Afterwards, every channel that has received a segment or sync since the mesh reset drops its beats until a segment that starts a message. The other channels hold no part of a message, so after a mesh reset, and at power-up, a channel whose first message loses its first segment delivers the rest of that message with TUSER on its last beat, as at any other time.
* Every segment dropped whole is counted in STREAM_DROPPED of its channel: on arrival, for lack of a place or because it is late; when a segment or sync of a new key resets the channel, every segment the channel still holds; and at delivery, while the tile side is in reset, after it in a channel that had received a segment or sync until a segment that starts a message, and while the channel drops the rest of a message that the receiver ended. A segment that was partly delivered when the tile side went into reset is not counted.

Mesh reset
----------

A mesh reset empties both crossings and resets the sender and receiver, so a message that was in flight at the reset loses its remaining beats. The tile side keeps running and ends such messages on both of its ports.

* The beat offered on ``m_axis`` is held with its payload until TREADY takes it. The receiving crossing is not read again until the tile side has closed every message that was open on ``m_axis``.
* A message is open on ``m_axis`` when a beat of its channel (TID) without TLAST has been offered. After the reset, every open message is ended with the added beat of `Receiver`_ (TKEEP and TDATA zero, TLAST and TUSER set, the TDEST and TID of the message), lowest TID first, before any later beat.
* A message is open on ``s_axis`` when a beat of its channel without TLAST has been taken. Its remaining beats are taken and dropped up to its TLAST once the mesh side is back, so they never reach the receiver as a message of their own. A message that starts after the reset is sent as usual, and the dropped beats are counted nowhere.
* While the mesh side is in reset, TREADY of ``s_axis`` is low.

A message of which no beat reached ``m_axis`` before the reset is lost without a mark, as is a message whose beats were all taken on ``s_axis`` but were still in the sending crossing.

Registers
---------

The stream build adds the following registers. In the memory build their addresses complete with PSLVERR, as every unlisted address does.

**STREAM_CFG** (0x030, reset SEGMENT_FLITS)

=====  ===========  ======  =============  ====================================================
Bits   Field        Access  Reset          Description
=====  ===========  ======  =============  ====================================================
31:5   reserved     RO      0
4:0    SEGMENT_LEN  RW      SEGMENT_FLITS  data units per segment at most, 1 to SEGMENT_FLITS
=====  ===========  ======  =============  ====================================================

A write of 0 or of a value above SEGMENT_FLITS completes with PSLVERR and changes nothing. A new value applies to segments opened after the write.

**STREAM_CREDITS** (0x034, reset CHANNEL_SEGMENTS)

=====  ========  ======  ================  =====================================================
Bits   Field     Access  Reset             Description
=====  ========  ======  ================  =====================================================
31:5   reserved  RO      0
4:0    CREDITS   RW      CHANNEL_SEGMENTS  segments each sending channel may have unanswered
=====  ========  ======  ================  =====================================================

A write of 0 or of a value above CHANNEL_SEGMENTS completes with PSLVERR and changes nothing. The value applies to every sending channel of the tile from the next segment it sends. A channel that has more segments out than a lowered value sends nothing until enough credits have returned. Change it between messages if you need each message to see one value.

**STREAM_TIMEOUT** (0x038, reset 0x0000_0000)

=====  ========  ======  =====  ==============================================================
Bits   Field     Access  Reset  Description
=====  ========  ======  =====  ==============================================================
31:16  reserved  RO      0
15:0   TIMEOUT   RW      0      mesh cycles a receiving channel waits for a missing segment
=====  ========  ======  =====  ==============================================================

A TIMEOUT of 0 selects the drain bound, which follows ROUTE_CFG. A new value applies within two mesh cycles of the write, also to a timer that is already running. A value below the drain bound makes the receiver skip segments that are late but not lost, and such a segment is then dropped when it arrives.

**STREAM_STATUS0 to STREAM_STATUS15** (0x200 + 4c for channel c, reads 0 for c at or above STREAM_CHANNELS)

=====  ===========  ======  ================  ==========================================================
Bits   Field        Access  Reset             Description
=====  ===========  ======  ================  ==========================================================
31:24  RECV_SEQ     RO      0                 receiver: next sequence number to deliver
23:16  SEND_SEQ     RO      0                 sender: next sequence number to send
15:13  reserved     RO      0
12:8   CREDITS      RO      CHANNEL_SEGMENTS  sender: credits held, STREAM_CREDITS less the segments out
7:2    reserved     RO      0
1      GAP          RO      0                 receiver: the next segment is missing and its timer runs
0      UNREACHABLE  RO      0                 sender: the channel's destination is marked unreachable
=====  ===========  ======  ================  ==========================================================

The NI event counters and the NI_TIMEOUT interrupt of *Interface* count the stream events: CNT_DECERR and CNT_SLVERR the notices as described under `Sender`_, CNT_TIMEOUT the skipped segments.

Every channel also has four event counters of its own. They are 32 bits wide and saturate at 0xFFFF_FFFF, and they behave as the tile's event counters do: CNT_THRESHOLD applies to them, each can raise COUNTER_LIMIT, and CNT_CLEAR clears them by kind (bits 13 to 15 and 17). Counters of a channel at or above STREAM_CHANNELS read 0.

==============================  ======================  ======  ======================================================================
Register                        Address                 Access  Counts
==============================  ======================  ======  ======================================================================
STREAM_SENT0 to STREAM_SENT15   0x240 + 4c              RO      segments of sending channel c handed to the router
STREAM_NOTICES0 to 15           0x280 + 4c              RO      error notices (DECERR and SLVERR) taken for sending channel c
STREAM_SKIPPED0 to 15           0x2C0 + 4c              RO      segments skipped by receiving channel c, counted in CNT_TIMEOUT too
STREAM_DROPPED0 to 15           0x300 + 4c              RO      segments dropped whole by receiving channel c, see `Receiver`_
==============================  ======================  ======  ======================================================================

A segment is counted in STREAM_SENT when its head is injected, so a segment that is later lost or ends with DECERR is counted. Syncs and credit packets are not counted. A notice is counted in STREAM_NOTICES only when the sender takes it, that is when its epoch is the current one, so notices for segments sent before a tile reset are not counted, and every notice for a probe is counted. A segment dropped on arrival just past the window is counted in STREAM_DROPPED when it arrives and in STREAM_SKIPPED when it is skipped. The counters of a channel count one event per mesh cycle each and are updated one mesh cycle after the event (STREAM_DROPPED two, because the receiver registers its drops before it adds them up), and drops of one channel in the same cycle are counted in consecutive cycles.

**CNT_CLEAR** bits in the stream build

====  =====================  ======  ============================================
Bit   Field                  Access  Description
====  =====================  ======  ============================================
17    CLEAR_STREAM_DROPPED   W1C     writing 1 clears every STREAM_DROPPED counter
15    CLEAR_STREAM_SKIPPED   W1C     writing 1 clears every STREAM_SKIPPED counter
14    CLEAR_STREAM_NOTICES   W1C     writing 1 clears every STREAM_NOTICES counter
13    CLEAR_STREAM_SENT      W1C     writing 1 clears every STREAM_SENT counter
====  =====================  ======  ============================================

Limits
------

* A marked channel that moves to the next generation gives its slots to new messages at once, while segments of the old generation can still be in the network. A notice that arrives after its slot has been given to a message of the new generation cannot be told to its own message and is not counted.
* Sequence numbers, totals and generations wrap (8, 8 and 4 bits). A channel that changes its TDEST sixteen times and comes back to a receiver within one drain bound can meet a stale sync there, and a notice that arrives sixteen generations late is taken for the current one. A segment that stays in the network longer than the drain bound, after 256 later segments of its channel, can be taken as new.
* A whole message inside a skipped or dropped segment leaves no mark on ``m_axis``. It is seen only in CNT_TIMEOUT, STREAM_SKIPPED or STREAM_DROPPED.
* The slots of messages of several segments repeat every fourth such message. When the end of an open message, every message after it up to the fourth message of several segments (or the eighth, and so on) and the start of that message are all lost, the rest of that message is delivered as the continuation of the open one, without the added beat. Its last beat still carries TUSER.
* A source that stops in the middle of a message for longer than NI_TIMEOUT + the receive timeout, while its syncs are lost, has the message ended at the receiver, and the rest of it is dropped.
* Trailing segments lost together are skipped one drain bound apart.
* One channel between neighbors carries 1.00 beats per tile cycle with messages of 200 to 222 beats at 256 bits (``axis_throughput_long``), 0.999 with 64-beat messages (``top_axis_perf``) and 0.96 to 0.98 with messages of 1 to 23 beats (``axis_throughput`` on two message shapes). Short messages are limited by the credit loop, because their segments are short.
* A segment is sent only when it is closed, so a source that stops in the middle of a message delays its last beats by 16 mesh cycles.
* Because segments are whole before their head is injected, a tile reset never leaves a partly injected stream packet, and the poisoned tail of *Interface* is not needed in the stream build.
