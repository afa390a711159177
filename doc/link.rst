Link layer
==========

``lnc_link`` is the link layer of one mesh port. Its transmitter turns the flits, credits and circuit messages of the router into link words, numbers them and keeps them until the neighbor acknowledges them. Its receiver checks every word, passes on the words that arrive in order and asks for a replay of the rest. Two ``lnc_link`` instances face each other across every mesh link, one in each router.

The unit is split into ``lnc_link_tx`` (word selection, replay buffer, skid queue, circuit queue), ``lnc_link_rx`` (input register, checks, delivery), ``lnc_link_credit`` (pending credit messages) and the top ``lnc_link`` (timers and death). ``lnc_link_chk`` holds the assertions and is bound from ``lnc_link_bind.sv``, which you add to a simulation file list after ``link.f``.

Ports
-----

=============  ========================  ===================================================================
Port           Type                      Use
=============  ========================  ===================================================================
cfg            ``mesh_cfg_t``            HEARTBEAT_TIMEOUT, REPLAY_TIMEOUT, ERROR_THRESHOLD, ERROR_WINDOW
tx_valid       out, 1                    a word leaves toward the neighbor
tx_word        out, LINK_W               the word, combinational from this router's registers
rx_valid       in, 1                     a word arrives from the neighbor
rx_word        in, LINK_W                the word, captured in the input register
tx_flit        ``lnc_flit_if.rx``        flits from the crossbar output register (cycle 4)
tx_credit      ``lnc_credit_if.rx``      credit, depth and RECALL messages of this port's input pool
tx_answer      ``lnc_credit_if.rx``      YIELD messages of this port's output unit
tx_circ        ``lnc_circ_if.rx``        circuit and fault-state messages, with ready
rx_flit        ``lnc_flit_if.tx``        flits toward route and input buffer (cycle 1)
rx_credit      ``lnc_credit_if.tx``      the neighbor's messages, to the output unit and, for a YIELD, the input pool
rx_circ        ``lnc_circ_if.tx``        the neighbor's circuit messages; the consumer must hold ready high
ctl            ``lnc_link_ctl_if.link``  dead, tx_ready, crc_error and replay pulses, force_dead
=============  ========================  ===================================================================

The parameter NVC (default 16) is the number of VCs whose credits are queued. The router can set it to its own VC count to save flops, and a credit message for a higher VC is then lost and flagged by the checker.

Link word
---------

A word is ``{link_ctl_t, payload, crc}`` with a CRC-16-CCITT (initial value 0xFFFF, polynomial 0x1021, MSB first) over the control fields and the payload. LINK_W is 319 bits at 256-bit flits.

============  ===================================================================================
Field         Meaning
============  ===================================================================================
has_flit, sb  a flit is carried in the payload, with its kind, VC and poison bit
credit        one credit message, or CREDIT_NONE
circ          one circuit message, or CIRC_NONE
seq           sequence number of a word with a flit or a message
ack_valid     the receiver has accepted at least one word since reset
ack           sequence number of the last word accepted in order
replay_req    the receiver asks for every word after ``ack`` again
heartbeat     the word carries no flit and no message and is not sequenced
============  ===================================================================================

A word is sequenced exactly when it carries a flit, a credit or a circuit message, and then ``heartbeat`` is 0. The payload and sideband of a word without a flit are zero. One word can carry a flit, a credit and a circuit message together.

Transmitter
-----------

In every cycle the transmitter sends at most one word, chosen in this order:

#. the next word of a replay, taken from the replay buffer with a fresh acknowledgment field
#. a new sequenced word, when the replay buffer has a free entry and a flit, credit or circuit message is waiting
#. a heartbeat word, when an acknowledgment or replay request is due or the line has been idle for HEARTBEAT_TIMEOUT / 4 cycles

A new word takes its flit from the head of the skid queue, or straight from ``tx_flit`` when the queue is empty, so a flit leaves in the cycle it arrives and a hop takes four cycles. Flits that arrive during a replay or while the buffer holds eight unacknowledged words wait in the four-entry skid queue. ``ctl.tx_ready`` is registered and is high only while the queue has three free entries, because a flit granted in cycle t reaches ``tx_flit`` in cycle t + 2 behind at most two earlier grants. Without errors the queue stays empty and ``tx_ready`` stays high.

Circuit messages enter a two-entry queue, and ``tx_circ.ready`` is high while it has room. Credit messages are never refused. Each VC keeps a count of pending returns, a signed net depth change, a RECALL flag, a second net depth change for the changes that arrive behind the RECALL, and a YIELD flag. A round-robin arbiter over the VCs loads one message into a staging register. Within the chosen VC it takes a YIELD first, then a RETURN, then the net depth change, and the RECALL only once that change is zero. When the RECALL leaves, the second net change becomes the first. A message that finds nothing pending goes straight to the staging register and leaves one cycle after it arrives. When the pool's message and a YIELD arrive in the same cycle with nothing pending, the YIELD goes straight through and the other message queues.

Because the output unit applies RETURN as counter + 1, SHRINK as depth - 1 and GROW as depth + 1 and counter + 1, a SHRINK and a GROW of one VC have together the effect of one RETURN, in either order. A SHRINK that arrives while the net change of its VC is positive, or a GROW while it is negative, therefore moves the net change one step toward zero and adds a return. The sender ends with the counter and depth it would have reached with every message sent alone, and its counter stays between 0 and its depth after every message it applies. Returns can leave in another order than they arrived, within a VC as well as across VCs. A RECALL finds the sender at the depth that the pool advertised when it sent the RECALL, because the depth changes sent before it leave first and those sent after it wait behind it. The pool has at most one RECALL open per port, and the neighbor's output unit sends at most one YIELD per RECALL, so one flag of each kind is enough per VC.

Sequence and acknowledgment rules
---------------------------------

* New words are numbered consecutively from 0 after reset, modulo 16. At most eight words are unacknowledged.
* The receiver accepts a CRC-good sequenced word only when its number is the next one expected. It discards all other sequenced words.
* Every word, replays and heartbeats included, carries the receiver's current ``ack``. Acknowledgments are cumulative and are never acknowledged themselves.
* After accepting a word, or after discarding a duplicate (a number up to eight behind the expected one), the receiver makes an acknowledgment due. If the transmitter has nothing else to send, it sends a heartbeat to carry it.
* The transmitter takes an acknowledgment only from a CRC-good word and only if it lies inside its window, so a stale one is ignored.

From a word leaving one side to its acknowledgment freeing the replay entry takes five cycles, so the eight entries let an error-free link carry one flit per cycle.

Replay
------

On a CRC error, or on a CRC-good sequenced word that lies ahead of the expected one, the receiver sets ``replay_req`` on its next word. It asks once per gap and asks again only after it has accepted the missing word. The transmitter then goes back to the first unacknowledged word and sends every stored word again, in order, before any new word.

The transmitter also goes back when its oldest word has waited REPLAY_TIMEOUT cycles without an acknowledgment. The wait restarts at every acknowledgment and at every replay, and it does not run during a replay. The timeout covers a lost replay request and a lost last acknowledgment. A repeated error on a word that was already asked for is also recovered by the timeout, because the receiver does not ask twice for one gap.

Every replay start pulses ``ctl.replay`` for one cycle and every CRC error pulses ``ctl.crc_error``, one cycle after the event.

Link death
----------

A link is declared dead when any of the following holds:

* no CRC-good word has arrived for HEARTBEAT_TIMEOUT cycles
* the CRC errors of the receiver plus the replays of the transmitter within the error window exceed ERROR_THRESHOLD
* ``ctl.force_dead`` is high in a cycle (the fault manager raises it for FAULT_SET, a fuse, a failed input pool, a death reported by the neighbor and a dead router)

The silence count restarts at every CRC-good word. A write that lowers HEARTBEAT_TIMEOUT restarts it as well, so the lowered value is counted from the cycle after the write reaches the link, and the silence counted under the old value is not held against it. This matters because an idle neighbor spaces its heartbeats by a quarter of its own value, which was the old one until its write. A write that raises HEARTBEAT_TIMEOUT keeps the count. When both sides of a link are given the same value in the same cycle, an idle link therefore stays alive across the write.

The error window slides in steps of one sub-window of S = ceil(ERROR_WINDOW / 8) cycles, as *Interface* specifies under ERROR_WINDOW. The link keeps the error count of each of the last eight sub-windows in a ring, the count of the current one and their running sum. At the end of a sub-window it stores the current count in the ring in place of the oldest and subtracts the oldest from the sum. The count takes the registered ``crc_error`` and ``replay`` pulses, so an error enters it one cycle after the event, in the sub-window of that cycle. Every error moves by the same cycle, so the window keeps its length, and the replay decision of the transmitter stays off the adders. The link dies in the cycle after the sum exceeds ERROR_THRESHOLD, two cycles after the last error. The counts are nine bits wide, which is enough because the link dies one cycle after the sum passes the threshold (at most 255) and then counts at most one more registered pulse of each kind. An ERROR_WINDOW of 0 disables the error count and clears it.

A dead side sends nothing, so the neighbor's heartbeat timer expires within HEARTBEAT_TIMEOUT cycles and both sides report the death. A dead side delivers nothing more on ``rx_flit``, ``rx_credit`` and ``rx_circ``, and it accepts and drops everything offered to it, so ``tx_ready`` and ``tx_circ.ready`` are high. ``ctl.dead`` stays high until reset. The words in the replay buffer and the skid queue are lost.

During reset ``tx_ready`` and ``tx_circ.ready`` are low and no word is sent, even when ``tx_flit`` is still valid in the first cycle of reset.

Settings
--------

REPLAY_TIMEOUT of at least 8 avoids replays on a healthy link, because an acknowledgment takes four cycles. The rules for HEARTBEAT_TIMEOUT, between the fields of one tile and between neighbors, are stated with LINK_CFG in :doc:`interface`. Replays count toward ERROR_THRESHOLD, so a line that loses acknowledgments often will die at the default threshold even though no word was corrupted.

Pending returns of one VC are counted up to 63 and each net depth change ranges from -32 to +31. Under the credit rules of :doc:`architecture` neither limit can be reached, because both stay below the largest depth (31). A message beyond them, a second RECALL or YIELD of a VC while one waits, or a message for a VC at or above NVC is lost and flagged by the checker.

Timing
------

Two paths carry the CRC. In cycle 4 the word is selected from the crossbar output register, the skid queue or the replay buffer and passes through a CRC tree over 303 bits to the wire. In cycle 1 the input register feeds the CRC check and the sequence compare, which gate the valid bits of ``rx_flit``, ``rx_credit`` and ``rx_circ``. Acknowledgments and replay requests from the receiver reach the transmitter through a register, so no path runs from the input register to the output word.

Checker
-------

``lnc_link_chk`` asserts the following on every cycle out of reset:

* at most eight words are unacknowledged, and the send pointer stays inside the window
* new words are numbered consecutively and the acknowledged pointer only moves forward
* every sequenced word on the wire carries the send pointer's number, and the heartbeat mark matches the word's contents
* the receiver accepts words in consecutive order and delivers only accepted words
* a dead link neither transmits nor delivers, and stays dead
* the skid queue never overflows, no credit message is lost (RECALL and YIELD included), and the circuit consumer is ready
* the error count equals the current sub-window's count plus the eight in the ring
* the link dies of silence only after HEARTBEAT_TIMEOUT cycles without a CRC-good word, counted from the last such word or the last write that lowered the timeout

Tests
-----

The testbench (``dv/link``) joins two links back to back through a channel model that can flip one to three bits of a word, drop words, drop only heartbeat words, or cut the wire, independently in each direction. Both sides send random flits, credits (with SHRINK and GROW) and circuit messages, and a flit is granted only while ``tx_ready`` is high and is offered two cycles later. A scoreboard per direction checks that flits and circuit messages arrive intact, in order and exactly once, and that every credit message has its effect. The credit model follows the rules of the input pool (a RETURN or SHRINK only for an occupied slot, depth between 1 and 16, one RECALL open per VC) and spends credits at the far side, which answers a RECALL with a YIELD through its own link once its counter holds a credit. Each delivered message must match one that was sent, with a RETURN standing for either a RETURN or a SHRINK and GROW pair of its VC. After every message the sender's counter must lie between 0 and its depth, and counter plus occupied slots plus pending credits and YIELDs must equal the advertised depth. After a drain the sender's depth and counter must agree with the input pool. Every test starts from random flop values.

================  =====================================================================================================
Test              What it shows
================  =====================================================================================================
throughput        without errors each direction delivers 4,000 flits in 4,000 cycles, every flit one cycle after it was
                  offered, with ``tx_ready`` always high and no replay
random            ten phases of random load and of random flips and drops in both directions, then a drain and an idle
                  period of eight heartbeat timeouts that must leave the link alive
random_w64,       the random test at 64-bit and 512-bit flits
random_w512
ack_loss          half of all heartbeat words lost in both directions and repeated outages of one direction
replay_timeout    the acknowledgment direction cut for 30 cycles at a time; the first replay must start 12 to 18 cycles
                  after the cut (REPLAY_TIMEOUT 12) and no replay request may be sent
crc_replay        1% of words corrupted in one direction; every error is reported, replay requests are sent, and at least
                  80% of the flit rate is kept
mid_reset         both sides reset five times under traffic with errors; nothing is accepted or sent during reset, and
                  traffic offered from the first cycle after it arrives exactly once
heartbeat_lower   on an idle link, HEARTBEAT_TIMEOUT lowered on both sides in one cycle, 64 to 15 at each point of the
                  heartbeat spacing and then random pairs from 32 to 255 down to 8 or more; the link must stay alive.
                  Then one direction is cut and the timeout is lowered from 64 to 16 after 20 silent cycles; the far
                  side dies 14 to 20 cycles after the write and the other side within HEARTBEAT_TIMEOUT + 4 after it
heartbeat_death   one direction cut; the far side dies within HEARTBEAT_TIMEOUT + 4 cycles and the other side within
                  HEARTBEAT_TIMEOUT + 4 cycles after it
error_death       10% of words corrupted in one direction; the first side dies within two error windows and the other
                  within HEARTBEAT_TIMEOUT + 4 cycles after it
force_dead        ``force_dead`` on one side; that side dies at once and the other follows within HEARTBEAT_TIMEOUT + 4
error_window      ERROR_THRESHOLD (12) corrupted words leave the link alive; after they have aged out, 13 corrupted
                  words around the fourth edge of ERROR_WINDOW (512) from reset kill it within three cycles of the last
                  one, and the far side follows
credit_changes    patterns of three and more SHRINK and GROW of one VC with returns between, at one message per cycle, on
                  a clean line and then with 2% of words flipped and 2% dropped, followed by 4,000 cycles of random
                  messages on that VC; at least three depth changes must be pending at once and every effect must arrive
credit_recall     RECALLs between SHRINK, GROW and RETURN of their own VC on a clean and a faulty line, then 6,000 cycles
                  of random recalls and changes on every VC; the far side answers each RECALL with a YIELD from its
                  counter, every RECALL must find the depth the pool advertised when it sent it, and some RECALLs must
                  queue behind a pending depth change
================  =====================================================================================================

In the crc_replay test the link keeps about 94% of the flit rate with one word in a hundred corrupted.
