Input slot pool
===============

``lnc_ibuf`` holds the flits of one router input port. Its slots sit in one ``lnc_ram_1r1w`` with one physical slot per logical entry of the port's VCs plus two spares. Every VC is a logical FIFO whose entries are mapped onto slots by a redirection table, so a slot can be swapped for a spare, lent to another VC or retired while traffic runs. The pool writes a flit at the end of stage 1, presents the registered front state of every VC to the allocator in stage 2 and delivers the corrected flit in stage 3.

The unit is split into ``lnc_ibuf`` (RAM, SECDED, raw access), ``lnc_ibuf_vc`` (one ring, its pointers and front state per VC) and ``lnc_ibuf_pool`` (slot table, service commands, credits and depths). ``lnc_ibuf_pkg`` holds the sizes you need to instantiate it.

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
=========  ==============  ==================================================

====================  =========================  =================================================
Port                  Type                       Use
====================  =========================  =================================================
clk, rst_n            input                      mesh clock, synchronous active-low reset
in                    ``lnc_flit_if.rx``         stage 1 flit from ``lnc_route``
in_route_port         ``port_e``                 output port of a head at this router
in_route_switch       input                      the head switches to circuit mode here
ivc                   ``lnc_ivc_if.input_unit``  front state out, read grant in
out                   ``lnc_flit_if.tx``         stage 3 flit, ``sb.vc`` is the input VC
credit                ``lnc_credit_if.tx``       credit and depth messages toward the sender
bist                  ``lnc_bist_if.pool``       test engine access
event_corrected       output                     pulse, a read corrected one bit
event_poisoned        output                     pulse, a read found an uncorrectable error
port_failed           output                     held until reset, see `Port failure`_
====================  =========================  =================================================

Size ``lnc_bist_if`` with ``SLOT_AW = lnc_ibuf_pkg::slot_addr_w(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL)``, ``WORD_W = lnc_ibuf_pkg::slot_word_w(FLIT_W)`` and ``NVC = 2 * (NUM_VC + NUM_RVC)``. At the defaults a mesh port has 58 slots of 273 bits, and the local port 34 slots.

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

A raw access through ``bist`` reads and writes this word unchanged. Route fields, the QoS bit and the age of every entry are kept in flops beside the ring (the entry sideband), because the allocator needs the front state before the RAM can be read.

Rings and the redirection table
-------------------------------

VC v owns ``vc_entries(v)`` logical entries, numbered 0 upward. Each entry holds a slot number (the redirection table) and an in-service bit, and the in-service entries of a VC are linked into a ring by next and prev pointers. The read and write pointers follow the next pointers, so an entry out of service is never visited and no search is needed. After reset entry i of VC v maps to slot ``vc_first_slot(v) + i``, the ring runs in entry order, and the two highest slots are the spares.

Each VC also keeps an occupancy count. The pointers give an empty flag (read equals write, full bit clear) and a full flag (read equals write, full bit set), and the count gives ``count == 0`` and ``count == ring size``. Both pairs are compared every cycle, and a mismatch fails the port. Note that the comparison only sees a wrong count when one side is at a boundary.

Front state
-----------

A flit written to an empty VC becomes the front at the same edge (the bypass), so a head written in stage 1 can be allocated in stage 2. A read grant advances the ring at the grant edge, and ``front_*`` shows the next flit in the following cycle, so one VC can be granted on back-to-back cycles. ``front_slot`` is a register per VC, and the grant selects it onto the RAM read address through one multiplexer.

When a head reaches the front, the VC loads its route state (route port, switch flag, QoS bit and age) from the entry sideband. ``front_port`` and ``front_switch`` of a body or tail flit are this held state, so a VC can hold the end of one packet and the start of the next. While a head waits at the front its age rises by one every 16 cycles and saturates at 15. The age is used for the priority class only and is not written back into the flit.

=================================================  ==========
Head at the front                                  front_prio
=================================================  ==========
low QoS, age 0 to 7                                0
low QoS, age 8 to 14                               1
high QoS, age 0 to 7                               2
high QoS with age 8 to 15, or low QoS with age 15  3
=================================================  ==========

Credits
-------

The message register sends one ``CREDIT_RETURN`` per read in the cycle after the grant. A pending SHRINK turns the next freed credit of its VC into ``CREDIT_SHRINK`` and lowers the advertised depth. A pending GROW is sent in the first cycle without a read and raises the advertised depth. The advertised depth never exceeds the ring size, so the sender cannot overrun the VC.

Service commands
----------------

The test engine holds ``take_valid``, ``return_valid`` or ``retire_valid`` with its slot until the matching done pulse. The pool serves one command at a time, retire first, then return, then take. A request must be low in the cycle after its done pulse, or the pool takes it as a new command.

Take
  A spare or a slot already out completes at once. For a slot in service, the pool swaps the lowest-numbered free spare into its entry. The swap is made only in a cycle when the entry holds no flit and is not the VC's write entry, so no write can land on the old slot. A VC parked on the entry while empty is stepped past it first. A VC with one entry is always parked on it, so its swap is made in a cycle without a write to that VC instead.

  With no spare free, the pool arms a SHRINK on the VC and, once it has been sent, removes the entry from the ring under the same rule. The take then waits for a read on that VC, so it cannot complete while the VC stays idle. If the VC has one entry left, the deepest VC of the port (lowest number on a tie) gives up its highest in-service entry instead, with a SHRINK there, and the freed slot is swapped in.

Return
  The slot fills the lowest missing entry of the VC with the fewest entries among those below their nominal depth (lowest number on a tie), and a GROW is sent. If no VC is short, it becomes a spare.

Retire
  A slot out of service or spare is retired for good. Retire a slot in service by taking it first.

Port failure
~~~~~~~~~~~~

``port_failed`` is set by a flag mismatch, or by a take that finds no spare while every VC is down to one entry. In the second case the slot stays in service and the take completes, so the engine must check ``port_failed`` before testing the slot.

Raw access and flag check
-------------------------

``access_ready`` follows the datapath: a raw write needs a cycle without ``in.valid`` and a raw read a cycle without a read grant. Read data appears one cycle after the accepted read with ``rdata_valid``. Access only slots that are out of service or spare.

``check_vc`` selects the VC whose pointer flags (``check_full``, ``check_empty``), count, ring size (``check_depth``) and advertised depth (``check_advertised``) are shown. The pool also reports its status for the registers.

=================  =============================================================
Signal             Meaning
=================  =============================================================
``spares_free``    spares not in use
``retired``        slots retired since reset
``depths``         advertised depth of every VC, 0 for a VC without entries
``port_failed``    the same as the unit's ``port_failed`` output
=================  =============================================================

Errors
------

The stored poison bit and data are corrected on read. A single-bit error pulses ``event_corrected`` and ``corrected_valid`` with the slot number on ``corrected_slot``. An uncorrectable error pulses ``event_poisoned`` and sets ``out.sb.poison``, while the kind still comes from the majority of its copies, so the packet stays framed.

Assertions
----------

``lnc_ibuf_chk`` is bound to every ``lnc_ibuf`` by ``lnc_ibuf_bind.sv``. It models the sender's credit counter from the writes and messages and checks, per VC, that sender credits plus occupied entries plus a freed credit in the message register equal the advertised depth, that no write arrives without a credit, and that the ring size covers the advertised depth. It also checks that every in-service entry maps to a slot marked in use and owned by that entry and the reverse, that the datapath writes and reads only slots in use, that no write lands on an entry being swapped or removed, that route state changes only when a head is at the front, that the flags agree, and that requests are held until done.

Tests
-----

``dv/ibuf/tb_lnc_ibuf.sv`` runs each test with a class-based reference model of the logical FIFOs, the front state, the sender's credits and the slot table. Every test is registered in ``dv/ibuf/tests.mk`` for four configurations (default, local port with 64-bit flits, minimum and maximum sizes) and starts from a random register state.

==============  ==============================================================================
Test            What it covers
==============  ==============================================================================
random          random traffic and grants with takes, raw accesses, returns and retirements
routes          back-to-back one- and two-flit packets with changing routes on every VC
swap_race       swaps lined up with writes, including a write moving onto the swapped entry
parked          takes of the entry an idle VC is parked on, with and without a spare
alone           swaps of the last slot of a VC while writes to it arrive at random
shrink          SHRINK and GROW at every occupancy of a normal and a recovery VC
retire          retirements under traffic until the port fails, slots lent between VCs
reset           resets in mid-traffic and mid-command, with traffic from the first cycle after
flag_fault      a forced count mismatch fails the port
ecc_double      two stuck data bits and a stuck kind bit in one slot, flits come out poisoned and framed
ecc_single      one stuck data bit and a stuck kind bit, flits come out corrected and the slot is reported
==============  ==============================================================================
