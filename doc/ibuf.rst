Input slot pool
===============

``lnc_ibuf`` holds the flits of one router input port. Its slots sit in one ``lnc_ram_1r1w`` with one physical slot per logical entry of the port's VCs plus two spares. Every VC is a logical FIFO whose entries are mapped onto slots by a redirection table, so a slot can be swapped for a spare, lent to another VC or retired while traffic runs. The pool writes a flit at the end of stage 1, presents the registered front state of every VC to the allocator in stage 2 and delivers the corrected flit in stage 3. ``lnc_bist``, one per input port, tests one slot of the pool in each test period without stopping traffic, as in "Design of fault-tolerant router for online FIFO fault detection on network-on-chip" (sections 1.2 and 2.1 to 2.3).

The unit is split into ``lnc_ibuf`` (RAM, slot sideband, SECDED, raw access), ``lnc_ibuf_vc`` (one ring, its pointers and front state per VC), ``lnc_ibuf_pool`` (slot table and service commands) and ``lnc_ibuf_credit`` (credit channel, recalls and advertised depths). ``lnc_ibuf_pkg`` holds the sizes you need to instantiate it.

Parameters and ports
--------------------

=========  ==============  ==================================================
Parameter  Default         Meaning
=========  ==============  ==================================================
FLIT_W     256             flit payload bits
NUM_VC     2               normal VCs per class
NUM_RVC    3               recovery VCs per class
VC_DEPTH   8               entries of a normal VC
RVC_DEPTH  4               entries of a recovery VC
LOCAL      0               1 at the local port, whose recovery VCs have no entries
RECALL     not LOCAL       1 lets a lending take recall a credit from the sender
=========  ==============  ==================================================

====================  ==============================  =================================================
Port                  Type                            Use
====================  ==============================  =================================================
clk, rst_n            input                           mesh clock, synchronous active-low reset
in                    ``lnc_flit_if.rx``              stage 1 flit from ``lnc_route``
in_route_port         ``port_e``                      output port of a head at this router
in_route_switch       input                           the head switches to circuit mode here
ivc                   ``lnc_ivc_if.input_unit``       front state out, read grant in
circuit               ``lnc_probe_in_if.input_unit``  holds, releases, rewinds and peeks of circuits
read_keep             input, one bit per VC           reads kept for their link's verdict, see `Kept reads`_
keep_settle           input, one bit per VC           pulse, kept flits are freed
keep_recall           input, one bit per VC           pulse, the VC rewinds to its oldest kept flit
out                   ``lnc_flit_if.tx``              stage 3 flit, ``sb.vc`` is the input VC
credit                ``lnc_credit_if.tx``            credit, depth and RECALL messages toward the sender
answer                ``lnc_credit_if.rx``            the sender's messages, of which the pool takes CREDIT_YIELD
bist                  ``lnc_bist_if.pool``            test engine access
vc_room               output, one bit per VC          registered, the VC has at least one free entry
vc_credit             output, one bit per VC          the VC has a free entry whose credit has left the message register
event_corrected       output                          pulse, a read corrected one bit
event_poisoned        output                          pulse, a read found an uncorrectable error
port_failed           output                          held until reset, see `Port failure`_
====================  ==============================  =================================================

Size ``lnc_bist_if`` with ``SLOT_AW = lnc_ibuf_pkg::slot_addr_w(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL)``, ``WORD_W = lnc_ibuf_pkg::slot_word_w(FLIT_W)`` and ``NVC = 2 * (NUM_VC + NUM_RVC)``. Its ``SIDE_W`` must stay at its default, ``lnc_ibuf_pkg::SIDE_W`` (33). At the defaults a mesh port has 58 slots of 273 bits, and the local port 34 slots.

Slot word
---------

=========================  ===================  ====================================
Width, from the LSB        Field                Note
=========================  ===================  ====================================
FLIT_W                     data                 under SECDED
1                          poison               under SECDED
``slot_check_w(FLIT_W)``   check bits           Hamming code plus overall parity
6                          flit kind, 3 copies  read by bitwise majority
=========================  ===================  ====================================

A raw access through ``bist`` reads and writes this word unchanged, together with the slot's sideband word (``access_side_wdata``, ``side_rdata``). The kind, route port, switch flag, QoS bit and age of every slot are kept in flops beside the RAM (the slot sideband, ``side_q``), because the allocator needs the front state before the RAM can be read. The sideband is stored three times and voted bit by bit, so that a single faulty flop changes no flit's route while it waits for the test to find it. At the defaults this costs 1,914 flops per mesh port.

The sideband is written one cycle after its flit, from a register that holds the slot number and the word. The stage 1 valid then drives one register instead of the enables of every sideband flop. A front load or raw read of that slot in the cycle between takes the registered word. The test's read right after its write therefore checks the register, and the re-read after the retention delay checks the sideband flops.

RAM words and sideband flops hold data and are not reset, so a slot that was never written holds unknown values in simulation and arbitrary ones in silicon. The pool keeps a reset flag per slot that is set by its first write, and a raw read returns it as ``rdata_written``. Only written slots reach the front registers or the read port, so the contents of an unwritten slot steer nothing.

Fault injection points
----------------------

Every bit that belongs to slot s is either in the RAM word or in the slot's sideband flops, and both are in the slot test. Paths are given below an ``lnc_ibuf`` instance. ``KIND_BIT`` is ``FLIT_W + 1 + slot_check_w(FLIT_W)``, the first bit of the kind copies. The RAM wrapper uses flops when ``slot_word_w(FLIT_W)`` times the slot count is at most 4,096 bits (the 64-bit test configurations) and 64 x 64 macros otherwise (the default of 273 bits and 58 slots).

=======================================================================================  =====================================================
Path                                                                                     Index meaning
=======================================================================================  =====================================================
``u_ram.g_flops.memory[s][b]``                                                           slot s, word bit b (flop build)
``u_ram.g_macros.g_bank[s / 64].g_slice[b / 64].u_macro.memory[s % 64][b % 64]``         slot s, word bit b (macro build)
``side_q[s][b]``                                                                         slot s, sideband bit b (copy b / 11)
=======================================================================================  =====================================================

==================================  ================================================
Word bit b                          Content
==================================  ================================================
0 to FLIT_W - 1                     flit data
FLIT_W                              poison
FLIT_W + 1 to KIND_BIT - 1          SECDED check bits
KIND_BIT + 2k, KIND_BIT + 2k + 1    flit kind, copy k (k = 0 to 2), LSB first
==================================  ================================================

The sideband holds three copies of an 11-bit field (``side_t``), copy k in bits 11k + 10 to 11k. Within each copy the bits are as follows.

=============  ==========================================================
Copy bit       Content
=============  ==========================================================
1:0            flit kind
4:2            route port at this router (``port_e``)
5              switch flag
6              QoS bit of a head
10:7           age of a head
=============  ==========================================================

A slot's sideband is written in the cycle after its flit and voted bit by bit when the slot's flit comes to the front, so one forced bit changes no front state, and two forced bits in the same position of two copies show up as a wrong ``front_kind``, ``front_port``, ``front_switch`` or ``front_prio``. The per-VC front registers (``g_vc[v].g_ring.u_vc.front_kind_q``, ``route_port_q``, ``route_switch_q``, ``route_qos_q``, ``age_q``, ``front_slot_q``) and the ring pointers belong to a VC, not to a slot, and are outside the slot test. Slots ``pool_entries`` and above are the spares after reset.

Rings and the redirection table
-------------------------------

VC v owns ``vc_entries(v)`` logical entries, numbered 0 upward. Each entry holds a slot number (the redirection table) and an in-service bit, and the in-service entries of a VC are linked into a ring by next and prev pointers. The pointers follow the next pointers, so an entry out of service is never visited and no search is needed. After reset entry i of VC v maps to slot ``vc_first_slot(v) + i``, the ring runs in entry order, and the two highest slots are the spares.

The occupied entries of a VC form one run. It starts at the free pointer with the flits whose slot waits to be freed, continues with the held flits (held for a circuit or kept for their link's verdict) and ends with the unread flits, from the read pointer up to the write pointer. Each VC keeps an occupancy count and a count of each part. The pointers give an empty flag (free pointer equals write pointer, full bit clear) and a full flag (the same with the full bit set), and the count gives ``count == 0`` and ``count == ring size``. Both pairs are compared every cycle, together with the sum of the three parts, and a mismatch fails the port. Note that the flag comparison only sees a wrong count when one side is at a boundary.

Front state
-----------

A flit written to a VC with no unread flit becomes the front at the same edge (the bypass), so a head written in stage 1 can be allocated in stage 2. A read grant advances the read pointer at the grant edge, and ``front_*`` shows the next flit in the following cycle, so one VC can be granted on back-to-back cycles. ``front_slot`` is a register per VC, and the grant selects it onto the RAM read address through one multiplexer. The hop stays at four cycles.

When a head reaches the front, the VC loads its route state (route port, switch flag, QoS bit and age) from the voted sideband of its slot. ``front_port`` and ``front_switch`` of a body or tail flit are this held state, so a VC can hold the end of one packet and the start of the next. While a head waits at the front its age rises by one every 16 cycles and saturates at 15. The age is used for the priority class only and is not written back into the flit.

=================================================  ==========
Head at the front                                  front_prio
=================================================  ==========
low QoS, age 0 to 7                                0
low QoS, age 8 to 14                               1
high QoS, age 0 to 7                               2
high QoS with age 8 to 15, or low QoS with age 15  3
=================================================  ==========

Circuit holds
-------------

``lnc_probe`` keeps the flits that a switch router has released into an unfinished circuit. It drives the following signals of ``circuit`` per VC.

================  =========  ==================================================================
Signal            Kind       Effect in the pool
================  =========  ==================================================================
hold              level      a read moves the flit into the held part, with no free and no credit
release_held      pulse      every held flit waits for its free, one credit per cycle follows
rewind            pulse      the read pointer returns to the oldest held flit, which is the front again
held_none         output     no flit of the VC is held or waiting for its free
peek_grant        pulse      the read of this cycle on ``peek_vc`` neither pops nor frees
================  =========  ==================================================================

Once the tail of a held packet has been read, the VC shows no front (``front_valid`` low) until ``release_held`` or ``rewind``, though its front registers already load the next head. The first read under hold also stores that flit's front state, so a rewind restores its kind, slot, route port, switch flag, QoS bit and age without reading the sideband. ``hold`` must drop in the cycle of ``release_held``, and no read of a VC may come in the cycle of its rewind. A peek reads the front slot like a switch read and delivers the flit on ``out`` one cycle later, and the allocator must present it as port p's read of that cycle (``ivc.read_valid`` with ``read_vc`` equal to ``peek_vc``).

Kept reads
~~~~~~~~~~

The allocator keeps a head read toward a link, and the flits read behind it, until the link has taken the head (see the router's document, "Kept reads"). The router connects the allocator's ``read_keep``, ``keep_settle`` and ``keep_recall`` of ``lnc_ivc_if`` to the ports of the same names. Recovery VCs ignore them, and they default to zero, so a testbench without an allocator can leave them unconnected.

===============  =========  ==================================================================
Signal           Kind       Effect in the pool
===============  =========  ==================================================================
read_keep        level      a read moves the flit into the held part, with no free and no credit, and hides no front
keep_settle      pulse      the oldest held flit waits for its free, with every held flit behind it up to the next held head
keep_recall      pulse      the read pointer returns to the oldest held flit, which is the front again
===============  =========  ==================================================================

At most two flits are held this way, and the VC stores the front state of both, so a recall restores the oldest one and a settle that leaves a second head behind makes it the oldest. ``read_keep`` is never raised under ``hold``, and no read of a VC may come in the cycle of its recall.

Credits
-------

A slot returns its credit when it is freed, and the pool frees at most one slot per cycle, so one message leaves per cycle. The message register sends it in the cycle after the free. The credit channel is granted in this order:

#. a pending GROW of a return or a cancel, which raises the advertised depth
#. a GROW that gives a recalled credit back
#. a pending RECALL
#. one VC with flits waiting for their free, in round-robin order, oldest flit first
#. the read of this cycle, whose slot is freed at once

A read that does not get the channel, or that follows flits still waiting, joins the waiting flits of its VC, so no credit is lost and the free order of a VC stays the ring order. Without holds, kept reads and GROWs every read frees its slot at once, as before. A pending SHRINK turns the next freed credit of its VC into ``CREDIT_SHRINK`` and lowers the advertised depth. The advertised depth (``depths``, ``check_advertised``) takes up a SHRINK or GROW in the cycle after the message leaves, to keep the late read grant away from the depth counters. A YIELD on ``answer`` is registered first and lowers the advertised depth of its VC one cycle later, two cycles after it arrives. The advertised depth never exceeds the ring size, so the sender cannot overrun the VC, and a SHRINK always carries a freed credit, so the sender's counter never goes negative.

The pool issues at most one SHRINK or GROW per service command, one more when a take is cancelled after its SHRINK, and one RECALL with its GROW when the recalled credit is not needed (see `Service commands`_). Two commands on one VC can follow each other within a few cycles, so the link's credit queue must hold the depth changes and the RECALL of a VC in order, see the link's own document.

Service commands
----------------

The test engine holds ``take_valid``, ``return_valid`` or ``retire_valid`` with its slot until the matching done pulse. The pool serves one command at a time, retire first, then return, then take. A request must be low in the cycle after its done pulse, or the pool takes it as a new command.

Take
  A spare or a slot already out completes at once. For a slot in service, the pool swaps the lowest-numbered free spare into its entry. The swap is made in the first cycle in which the entry holds no flit. When the entry is the VC's write entry, as for an empty VC parked on it or a VC with one entry, a write in that cycle goes to the new slot, so no write lands on the old slot and the swap never waits for the late write valid.

  With no spare free, the pool borrows a slot in two ways at once. It sends a RECALL for its deepest VC whose advertised depth is at least 2 (lowest number on a tie), and it arms a SHRINK on every other VC of the port with an advertised depth of at least 2. The sender answers the RECALL with a YIELD as soon as its counter holds a credit, and a VC frees a credit whenever a flit is read. The first to come lends. For a YIELD the recalled VC lends, and for a SHRINK the VC that sent it. The lending VC then removes its lowest entry that holds no flit and is not its write entry, and the slot of that entry becomes a spare. The take then goes on as with a spare, so the tested entry is swapped as above. The lent slot comes back to the lending VC when the test returns a slot, because a return fills the shallowest VC below its nominal depth. If no VC has two credits, the take completes at once with ``take_skipped`` and changes nothing.

  On an idle port, or an idle VC whose sender holds its credits, the YIELD comes back one link round trip after the RECALL leaves, and the take completes about 14 cycles after its request. A recall that finds the sender's counter empty waits there until a read of that VC returns a credit, and a busy VC of the port lends by SHRINK meanwhile. A YIELD that arrives after a SHRINK has lent, or after the take has ended, is given back at once with a GROW, so the recalled VC gets its depth back within a few cycles.

  One recall is open per port, from the RECALL until its YIELD is taken and, if not needed, given back. While it is open the pool sends no other RECALL and arms no SHRINK on the recalled VC, so one take never removes two entries of one VC. A take that starts while a recall is still open arms the other VCs and can also be served by that recall's YIELD.

  A lending VC whose only free entry is its write entry waits for its next read, which frees one more entry. After the loan its occupied entries plus its flits in flight are at most its new depth, so this happens only when the VC holds exactly that many flits and none is in flight.

Cancel
  While a take waits for its swap, its lender or its removal, ``take_cancel`` ends it with ``take_done`` and ``take_skipped``. A SHRINK that has already gone out is given back with a GROW before the done pulse. A RECALL that has not yet left is dropped, and one that has left stays open until its YIELD, which is then given back with a GROW. A take that already turned the lent slot into a spare leaves it there, and the next return gives the lending VC its depth back. Hold ``take_cancel`` with ``take_valid`` until the done pulse.

Return
  The slot fills the lowest missing entry of the VC with the fewest entries among those below their nominal depth (lowest number on a tie), and a GROW is sent. If no VC is short, it becomes a spare. The new entry is linked in just before the write entry. A write to the VC in the same cycle goes to the new entry's slot and the write entry stays, and otherwise the new entry becomes the write entry. The links are therefore the same with or without the write, and the late write valid only chooses the write pointer.

Retire
  A slot out of service or spare is retired for good. Retire a slot in service by taking it first.

Port failure
~~~~~~~~~~~~

``port_failed`` is set by a flag or count mismatch, by a retirement that leaves fewer healthy slots than VCs with entries, or by the test engine through ``fail_port``. It stays set until reset, and ``lnc_fmgr`` then kills the port's link (all four links for the local port).

Raw access and flag check
-------------------------

``access_ready`` follows the datapath: a raw write needs a cycle without ``in.valid`` and a raw read a cycle without a read grant. Read data appears one cycle after the accepted read with ``rdata_valid``, ``side_rdata`` and ``rdata_written``. The engine holds a read until ``rdata_valid`` rather than watching ``access_ready``, so the late read grant reaches no engine state. Access only slots that are out of service or spare.

``check_vc`` selects the VC whose pointer flags (``check_full``, ``check_empty``), count, ring size (``check_depth``) and advertised depth (``check_advertised``) are shown. The pool also reports its status for the registers, which ``lnc_router`` brings out as SLOT_STATUS and VC_DEPTH.

=================  =============================================================
Signal             Meaning
=================  =============================================================
``spares_free``    spares not in use
``retired``        slots retired since reset
``depths``         advertised depth of every VC, 0 for a VC without entries
``port_failed``    the same as the unit's ``port_failed`` output
=================  =============================================================

In-field test
-------------

``lnc_bist`` starts one slot test every BIST_PERIOD cycles (``cfg.bist_period``) while BIST_ENABLE is set. When a test takes longer than the period, the next one starts as soon as it ends. Clearing BIST_ENABLE lets the test in progress finish, and the engine then reads the slot it still holds out once more and returns it. A take that is still waiting when BIST_ENABLE is cleared is cancelled at once, so SPARES_FREE settles within a few cycles.

=============  =======================  ====================================================
Port           Type                     Use
=============  =======================  ====================================================
clk, rst_n     input                    mesh clock, synchronous active-low reset
cfg            ``mesh_cfg_t``           bist_enable, bist_period, bist_retention
bist           ``lnc_bist_if.engine``   the pool's test port
event_retired  output                   pulse, a slot was retired
=============  =======================  ====================================================

The parameters are those of ``lnc_ibuf`` at the same port. Each test takes slot s out of service and runs the sequence of the reference on its RAM word and sideband word together:

#. read the original contents, or take zero for a slot that was never written
#. write the inverse, read and compare
#. wait BIST_RETENTION cycles, read and compare
#. write the original back, read and compare
#. wait BIST_RETENTION cycles, read and compare

The slot tested before s stays out of service until this sequence ends and is then read again and compared with a 32-bit fold of its restored contents, so a write to s that disturbs it is caught. The engine then retires every slot that failed, returns the previous slot if it passed, and keeps s out for the next test. Last, it compares the full and empty flags of one VC per test, in turn, with its count, ring size and advertised depth, and fails the port on a mismatch.

Slots are taken in sweep order, which runs up from slot 0 to the last slot and then down to slot 0, and repeats. The ascending pass catches coupling faults whose aggressor lies above its victim, and the descending pass those below. A slot that reports a corrected error is tested next, ahead of the sweep. Retired slots and the slot still out from the last test are stepped over.

A take that has waited 1,023 cycles is cancelled, and the slot is skipped until the sweep comes back to it. At a mesh port this happens only when the tested entry stays occupied that long, or when the sender holds no credit of the recalled VC and no VC of the port frees one, which takes a VC that is full and not read for 1,023 cycles. The local port does not recall, because the NIs do not answer a RECALL, so there a take also waits while no VC frees a credit. A take that finds no slot to put in its place is retried in the next test, after the previous slot is back. When such a take was for a slot with a corrected error and no slot of the engine is out, the engine fails the port, because the pool can no longer give every VC a healthy slot. The same holds when the take of such a slot is cancelled after 1,023 cycles with no spare free, because then no VC of the port could lend a slot. This is how the local port fails when every slot is faulty and its VCs carry no traffic. A mesh port recalls credits from idle VCs too, recovery VCs included, so a fully faulty mesh pool retires slots until every VC is down to one and then fails as given in `Port failure`_.

Sweep time
~~~~~~~~~~

A test takes about 2 x BIST_RETENTION + 50 cycles under traffic (79 cycles measured at the default retention of 16, with writes in half the cycles and reads in 60%), well inside the default period, so one slot is tested per period. A sweep is one ascending and one descending pass, 2 (S - 1) tests for a pool of S slots. A stuck-at or transition fault in any bit of a slot is found within one sweep plus the test running when it appears, and a coupling fault between neighbors within the same time.

====================  =====  ===============================  ==========
Pool                  Slots  Sweep, cycles                    At 533 MHz
====================  =====  ===============================  ==========
mesh port, defaults   58     114 x BIST_PERIOD = 116,736      219 us
local port, defaults  34     66 x BIST_PERIOD = 67,584        127 us
====================  =====  ===============================  ==========

Cancelled or retried takes add a period each. A take that lends by recall adds about 14 cycles to the test, well inside the default period. With a period shorter than the test time, the sweep takes 2 (S - 1) test times instead. A raw access waits for a cycle that the datapath leaves idle, so a port written or read in every cycle stalls the test.

Retirement
~~~~~~~~~~

A failing slot has already been replaced by a spare when it was taken, so its retirement only counts it (``event_retired``, ``retired``). Once both spares are gone, every test borrows a slot with a SHRINK on the first VC that frees a credit, and a retirement leaves the port one entry short for good. Returns fill the shallowest VC first, and a VC lends only while it advertises two entries or more, so no VC reaches zero. The port fails as given in `Port failure`_.

Errors
------

The stored poison bit and data are corrected on read. A single-bit error pulses ``event_corrected`` and ``corrected_valid`` with the slot number on ``corrected_slot``. An uncorrectable error pulses ``event_poisoned`` and sets ``out.sb.poison``, while the kind still comes from the majority of its copies, so the packet stays framed.

Assertions
----------

``lnc_ibuf_chk`` is bound to every ``lnc_ibuf`` by ``lnc_ibuf_bind.sv``. It models the sender's credit counter from the writes and messages and checks, per VC, that sender credits plus occupied entries plus a freed credit in the message register equal the advertised depth, that no write arrives without a credit, and that the ring size covers the advertised depth. The modeled sender credits include a YIELD on its way, which leaves them when the pool takes it. The checker also checks that one RECALL is open at a time and only on a VC that advertises at least two entries, that a YIELD is taken only for the open RECALL, that no SHRINK is sent on the recalled VC while its RECALL is open, and that the pool never sends a YIELD. It also checks that the redirection table is a one-to-one map of in-service entries onto slots in use, that the datapath writes and reads only slots in use, that no write lands on an entry being swapped or removed, that route state changes only when a head is at the front, that only written slots reach the front and the read port and every control output stays known, that the flags agree, that at most one slot is freed per cycle and only one holding a read flit, that ``vc_room`` matches the count, and that requests are held until done. The pool updates its slot table one cycle after a swap or a removal in the ring, so that the late write valid reaches one sequencer flop instead of the table, and the checker applies that pending update before it compares the table with the rings.

``lnc_bist_chk`` is bound to every ``lnc_bist`` by ``lnc_bist_bind.sv``. It checks that one request is raised at a time and known, that the engine takes no slot it retired and not the slot still out, that it reads and writes only its own two slots, and that every ``event_retired`` follows a retirement.

The mesh testbench checks the credit invariant of every link with ``lnc_mesh_credit_chk`` (``dv/checkers``), bound to ``tb_mesh``. Per VC of every link direction it checks that the sender's credits, plus flits and credits in flight, plus occupied slots of the receiving pool equal the pool's advertised depth, until either end declares the link dead. A mesh test gets it by listing ``dv/checkers/credit_chk.f`` in its file list, as ``dv/mesh/tb_mesh.f`` does. The circuit testbench and the top-level testbenches of both builds place the same per-link checker, ``lnc_credit_link_chk``, on every link by including ``dv/checkers/lnc_credit_links.svh``. Before the include you define ``LNC_CREDIT_ROUTER(y, x)`` as the path of the router at (x, y), ``LNC_CREDIT_CLK``, ``LNC_CREDIT_RST_N`` and ``LNC_CREDIT_NVC`` (the VC count of a port), and you add ``+incdir+dv/checkers`` and ``dv/checkers/lnc_credit_link_chk.sv`` to the file list. ``+bist_period=N`` turns the slot test on in every router of the mesh, and ``+bist_faults`` sticks one sideband bit in each of slots 0 to 5 of router (0,0)'s east pool.

Tests
-----

``dv/ibuf/tb_lnc_ibuf.sv`` runs each test with a class-based reference model of the logical FIFOs, the held flits, the front state, the sender's credits and the slot table. The model's sender answers every RECALL with a YIELD on ``answer`` once it holds a credit of the VC, after a random delay, and checks the credit invariant every cycle with the YIELDs on their way. ``dv/bist/tb_lnc_bist.sv`` runs ``lnc_bist`` on ``lnc_ibuf`` with the same traffic model, lets the engine drive the test port and injects faults by forcing slot words and sideband words. Every test starts from a random register state and is registered in ``dv/ibuf/tests.mk`` or ``dv/bist/tests.mk``.

=====================  ==============================================================================
Test                   What it covers
=====================  ==============================================================================
random                 random traffic and grants with takes, raw accesses, returns and retirements
routes                 back-to-back one- and two-flit packets with changing routes on every VC
swap_race              swaps lined up with writes, including a write moving onto the swapped entry
parked                 takes of the entry an idle VC is parked on, with and without a spare
alone                  swaps of the last slot of a VC while writes to it arrive at random
shrink                 SHRINK and GROW at every occupancy of a normal and a recovery VC, with the sender holding its answer to the RECALL
retire                 retirements under traffic until takes are skipped, then a port failure
retire_spare           retirement of a spare, then takes past the last spare
reset                  resets in mid-traffic and mid-command, with traffic from the first cycle after
flag_fault             a forced count mismatch fails the port
ecc_double             two stuck data bits and a stuck kind bit in one slot, flits come out poisoned and framed
ecc_single             one stuck data bit and a stuck kind bit, flits come out corrected and the slot is reported
circuit                holds, releases, rewinds and peeks under traffic, with takes and returns
cancel                 cancelled takes on a port without traffic, after a slot was lent, and while waiting for a swap, with the sender holding its answer, which is given back with a GROW afterwards
recall                 takes on a port without traffic completed by recall within 16 cycles, a recall that finds every credit of its VC in use and completes after reads resume, and takes, returns and cancels under traffic with answers delayed by up to 12 cycles, so recalls race returns and SHRINK and GROW
bist_faults            stuck-at and transition faults in random bits of random slots, each retired within one sweep
bist_exhaust           retirements past the spares until every VC has one slot, then a port failure
bist_coupling          a coupling fault excited in the ascending pass and found in the descending pass
bist_tail              a fault in the slot holding the only flit of a VC, a tail
bist_circuit           holds, releases and rewinds with the engine running
bist_idle              with the spares in use, a sweep with traffic on one VC only and a sweep without traffic complete without a cancel, each take within 20 cycles at a mesh port, and a take whose RECALL the sender does not answer is given back as soon as the test is disabled
bist_mesh_2x2          the mesh smoke test with the slot test on in every router and the credit checker
bist_mesh_2x2_retire   the same with six broken slots at one port, retired past the spares with SHRINK
=====================  ==============================================================================
