Protocol models
===============

The probe protocol, the link replay and the probe pipeline of ``lnc_probe`` are
checked in Murphi before their RTL is written. Each model is small enough to be
searched exhaustively, and a message that a state does not expect stops the
search with an error trace. The rules that the models settled are listed at the
end of this document, and the RTL and the specification must follow them.

Running the models
------------------

You need the Debian package ``rumur`` and gcc. ``model/run.sh`` installs
nothing. It fails at once if either tool is missing, then generates, compiles
(``gcc -O2 -mcx16``) and runs every configuration in ``model/`` under the
build folder (``BUILD``, or ``MODEL_BUILD_DIR`` if set), compiling ``JOBS``
configurations at a time (``MODEL_JOBS`` if set, every core otherwise). Every
run has a limit of five minutes, and a run that times out or ends without a
verdict counts as a failure. The script prints a summary and exits non-zero if
any run failed. ``make model`` calls it.

Some runs switch a model back to a rule that it replaced and must find the
counterexample again. They show that the model still catches the fault that
changed the rule.

The model constants can be changed in a copy of the model. Set
``MODEL_PROBE_K`` to run fewer values of K, ``MODEL_ONLY`` to a regular
expression to run only the configurations whose names match it, and
``MODEL_TIME_LIMIT`` to change the limit.

Probe protocol (``model/probe.m``)
----------------------------------

The model is a 3 x 3 mesh with one recovery VC per mesh port and one local
recovery VC per tile, all of one class. Every mesh recovery VC has two circuit
tags, so it holds the data of one circuit and the control state of up to two.
Two packets meet faults at their switch routers and set up circuits at the same
time, so they compete for recovery VCs. The packet with the lower number is the
older one. Each link direction is a FIFO that carries flits, PROBE and ABORT
forward and ACK, NACK, COMPLETE and KILL for the opposite direction, in the
order sent. A router handles one message as one step. The search tries
productive ports first, then other ports while the detour budget lasts, and
always in the order E, W, N, S within a group. A probe names its packet and
attempt, as the launch tag does in the design, and carries the K of its switch
router: K for packet 0 and K_SECOND for packet 1. Equal values stand for tiles
that agree, and different values for tiles that differ or for a change of K
between the two launches.

Circuit messages and probes carry the tag of their hop. Flits carry no tag in
the routers. A flit goes to the record of its VC whose tail has not yet left
(the data owner), and the model only checks the tag and packet that it keeps
beside the flit. The upstream end gives a VC to a new circuit under rule 27, so
a hop's VC can carry the next circuit while the previous one still waits for
its COMPLETE or KILL. Credits return at once, so every credit is back when the
link carries no flit of the VC and the one-flit buffer at the far end is
empty. A probe that arrives while the other tag of its VC discards waits beside
the VC (rule 30), and the link goes on delivering behind it.

When both packets start at one switch router they arrive in one normal VC,
packet 0 first. The VC has two switch contexts. A context takes its packet's
switching head at the VC front and sets the whole packet aside into its held
run in one step, and the front goes on to the next packet. A held run reads
only when its context is bound, and the VC's single read port stays with a run
from its first flit to its tail or its rewind. A rewind sets the run back to
its first flit and gives up the read port. The other run is untouched.

The model checks the following.

* Exclusive ownership. A probe may only take a VC that is free for a new
  circuit, and a PROBE that arrives on a (VC, tag) whose record is still held
  is an error. At most one record of a VC is the data owner.
* Circuit messages. ACK, NACK, COMPLETE and KILL must find the hop's owner and
  its record, and act on their own tag. ABORT must find a killed record or a
  completed one of its tag. No flit is taken or discarded by a record of
  another circuit.
* Commitment. No flit enters an uncommitted hop, a NACK never arrives for a
  committed hop, and the u carried by a NACK equals the receiver's own count.
* Completion. Every packet completes once. DECERR is given only when the
  destination is unreachable on the fault map, and SLVERR, a poisoned delivery
  or the initiator's time-out only when a link died under a committed hop after
  COMPLETE or after a flit had crossed it. A packet whose destination is
  reachable and that no link death cut is delivered whole.
* Order. Delivered flits arrive in order and once, nothing is delivered after
  its packet ended, and a packet that delivered a flit ends with its tail.
* Verdicts. A packet whose destination is cut off is never retried once its
  switch router, or a router that one of its probes reached, has the
  destination as a neighbor.
* Draining. A state in which no rule is enabled must have every VC, record,
  held run and claim free and both packets finished, so every circuit ends. The
  retry count of a packet stays within a bound.
* Reach. Scenarios 1 and 8 must reach the cases listed under *Scenarios*. A
  case that a run does not reach fails the run.

The model has no time, so it stands in for rules 13 and 14 as follows. A packet
may retry at any step for its first two attempts, and the younger packet for
its first four, so that it can meet the older packet's claims. After that the
older packet retries only when no port it claims is held by the younger
packet or still waits for credits, which is what a retry H cycles after its
claims finds, and the younger packet retries only when the older one is done
and its circuits and claims are gone. The retry bound then holds only if the
younger packet never takes a VC that the older one has claimed.

Scenarios
~~~~~~~~~

All scenarios use a TTL of 12 and a detour limit of 2, except that
``model/run.sh`` runs scenario 7 with a TTL of 8. Tiles are given as
(x, y).

========  ============================================  ====================================================
Scenario  Faults                                        Packets
========  ============================================  ====================================================
1         link (0,0)-(1,0)                              both at (0,0) to (2,0), 2 flits and 1 flit
2         router (1,1)                                  (0,1) to (2,1) with 2 flits, (1,0) to (1,2) with 1
3         links (2,1)-(2,2) and (1,2)-(2,2)             (2,1) to (2,2) and (1,2) to (2,2), both unreachable
4         as scenario 3                                 (2,1) to (2,2) unreachable, (1,2) to (2,1) reachable
5         link (0,0)-(1,0), then any link at any step   one packet, (0,0) to (2,0), 2 flits
6         links (2,1)-(2,2), (1,2)-(2,2), (2,0)-(2,1)   (2,0) to (2,2) and (0,0) to (2,2), both cut off,
          and (0,0)-(1,0)                               with switch routers away from (2,2)
7         links (0,2)-(1,2), (1,1)-(1,2) and            (2,1) to (2,2) and (1,1) to (1,2), both in a
          (2,1)-(2,2)                                   group of two live tiles that nothing reaches
8         link (0,0)-(1,0), then link (1,1)-(2,1) at    as scenario 1
          any step
========  ============================================  ====================================================

In scenarios 3 and 4 the switch routers are next to the cut-off tile, so the
verdict comes at the launch. Scenario 6 needs probes to reach a neighbor of the
cut-off tile, through routers that the two packets share, and scenario 7 needs
the search verdict. In scenarios 1 and 8 both packets share one normal VC at
(0,0) and both circuits start on the hop (0,0)-(0,1), so the second circuit
can take that hop's VC behind the first one's tail.

``model/run.sh`` runs scenarios 1 and 8 with ``YOUNG_FREE`` of 2, so the
younger packet gets no early retries beyond the first two. The model must reach
these cases, which are cover statements in ``model/probe.m``:

============================================================  =========
Case                                                          Scenarios
============================================================  =========
a hop VC taken behind a tail before its COMPLETE came back    1 and 8
the second packet of a VC ends first                          1 and 8
the first packet of a VC rewound while the second is bound    8
a KILL comes back for a hop whose tail left                   8
a KILL comes back for a hop VC that carries the next circuit  8
a killed record's VC holds the next circuit's flit            8
a link death ahead of the tail (a poisoned delivery)          8
a probe arrival waits for the other tag's discard             8
============================================================  =========

The model has no mesh reset, so a reset in the middle of a setup is left to the
testbenches.

Results
~~~~~~~

The model has about 1,900 lines and a state vector of 16,260 bits. A version
with a vector of 16,872 bits crashed in the checker's state set, so you must
keep new state small. The
table gives, for the runs of this version of the model, the states that
``model/run.sh`` explored on this machine (8 cores, 24 GiB) and the time of the
check on two threads (``MODEL_JOBS=2``) at a load of 15 to 20. Only K = 1 was
run on this version. Generating and compiling one configuration took five to
six minutes at that load, which is most of the time of ``make model``, so the
other values of K and the runs with two values of K were left for a run with
more cores (``MODEL_PROBE_K`` and ``MODEL_ONLY`` select them).

=========  =================  ==================================================
Scenario   K = 1              Notes
=========  =================  ==================================================
1          466,074 in 95 s    reaches its two cases
2          41,631 in 6 s
3          4 in 0 s
4          42 in 0 s
5          139,257 in 25 s
6          200,368 in 44 s
7          time-out           past 1.6 million states after 300 s
8          time-out           past 820,000 states after 300 s
=========  =================  ==================================================

Scenarios 7 and 8 ran past the time limit, so they fail. Scenario 7 had
106,132 states at K = 1 in the earlier version of the model and has more than
1.6 million in this one. Its destinations cannot be reached, but with K of 1
a switch router sends its flits as soon as its first hop commits. The first
hop's VC is then free behind the tail while the search goes on, and the other
packet takes its other tag, so the failing searches of the two packets overlap
far more than before. A TTL of 6 did not bring it under the limit either
(past 910,000 states after 145 s on one thread). Scenario 8 with a
TTL of 8 also ran past 450,000 states on one thread and did not finish, so
the cases listed for scenario 8 are not shown to be reached by a passing run.
An earlier run of scenario 8 reached the probe arrival that waits for the
other tag's discard (rule 30) before that wait was modeled.

The runs with replaced rules find their counterexamples, as they must:

================================  ======================================================  ================
Run                               Counterexample                                          States and time
================================  ======================================================  ================
``probe_tail_frees_hop``          COMPLETE for a hop that the upstream router freed       886 in 0 s
``probe_match_vc_only``           an ACK acts on another circuit's hop                    1,386 in 1 s
``probe_discard_after_tail``      a freed record drains the next circuit's flit           4,208 in 0 s
================================  ======================================================  ================

``probe_tail_frees_hop`` frees the hop at the tail on both sides. COMPLETE then
comes back to an upstream router that has no entry for it.
``probe_match_vc_only`` finds a hop by its VC alone. The ACK of the second
circuit on the hop (0,0)-(0,1) commits the first circuit's entry, whose tail
has already left. ``probe_discard_after_tail`` lets a record drain its VC when
it is freed after its tail left. The first circuit's COMPLETE at (0,1) then
throws away the second circuit's flit. The runs with replaced rules of the
earlier version (``probe_shared_ttl_unreachable``, ``probe_shared_ttl_reachable``
and ``probe_no_verdict``) were not run on this version.

What the probe model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A link death together with a competing packet, except the one link of
  scenario 8. Scenario 5 has one packet.
* More than two packets, so a third circuit refused busy because both tags of
  its VC are held, and a third packet waiting for a switch context, are not
  reached. Both message classes, more than one recovery VC per port, and
  recovery VCs deeper than one flit are left out too.
* The depth of a normal VC. A held run always has room, so a switching packet
  never keeps the VC front, and the set-aside takes one step.
* Normal traffic in the switch router's VC. Only the two held runs compete for
  the read port.
* Mesh resets.
* Credits in flight. A credit returns at once, so the upstream end of a hop is
  free for the next circuit in the step in which the downstream buffer empties.
* The reroute cache. The model always tries candidates in one order, which is
  one of the orders the cache can produce.
* Causes other than busy. NACK carries only the busy bit because dead and
  budget refusals do not change any decision.
* Time. Backoff, the claim timeout and the replay timeout are rules, so the
  model checks the retry bound only under the retry rule given above. A claim
  of a packet that is still retrying never lapses, and the claims of a
  finished packet lapse at any step.
* The hold-back of one VC for a claimant. With one recovery VC per port, a
  claim keeps the whole port from younger packets. A run that clears a claim
  at its claimant's grant, as the replaced rule did, still passes, so the
  model does not show why a grant must keep the claim. The unit test
  ``probe_claim_kept`` checks it.
* The growth of the rank with busy failures. The older packet stays older.
* Fault maps that differ between routers. Every router sees every death at
  once, so a router next to a cut-off tile always knows it.
* Cut-off entries of the reroute cache.
* In scenarios 1, 7 and 8, more than two early retries of the younger packet,
  and in scenario 7 searches longer than a TTL of 8.
* A probe that passes through a dead router's neighbor before the fault map
  reaches it. Every router sees every dead link at once.

Link replay (``model/link.m``)
------------------------------

The model has two link ends with 4-bit sequence numbers and 8-entry replay
buffers. Side A sends 18 sequenced words, so the sequence number wraps, and
side B sends one. A word carries the cumulative acknowledgment (the next
expected sequence number) and may carry a replay request. Words in each
direction travel in a two-word FIFO. Up to two faults are injected at any time,
each a CRC error (the receiver drops the whole word and counts the error) or a
lost word, and the wire can break once. A side counts CRC errors and replays
and declares the link dead past two. A dead side stops transmitting, and the
other side's heartbeat times out once its input has drained.

The model checks that every accepted word is the next one in order and was not
accepted before, that the window stays within the replay buffer, that nothing is
acknowledged before it arrived, and that from every state the link can reach a
state in which every word is delivered and acknowledged with both sides alive,
or both sides are dead. A second run with a 16-entry replay buffer and one fault
must find a word accepted twice.

The model has about 300 lines.

=====================  ==========  ========
Run                    States      Time (s)
=====================  ==========  ========
link                   5,736,603   113
link_window_too_deep   2,919,392   67
=====================  ==========  ========

Both runs were made on one thread (``MODEL_JOBS=1``) at a load of about 30.
``link_window_too_deep`` with two faults found its word accepted twice only
after 10,968,254 states and 459 s on one thread, past the time limit, so
``model/run.sh`` runs it with one fault.

What the link model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The error window. Errors count from reset, so the threshold stands for the
  worst window.
* Early timeouts. The replay timeout is longer than the acknowledgment loop, so
  it fires only once nothing of the window is on the wires.
* The difference between flits and control messages, which share one sequence
  space and are handled alike.
* More than 18 words in one direction and more than two faults.

Probe pipeline (``model/probe_pipe.m``)
---------------------------------------

The model is one router's probe pipeline, cycle by cycle, in two parts that
``PART`` selects.

The first part follows the tables through the read and decide stages (stages
3 and 4 in *Probe unit*). One circuit message per cycle enters the read stage
from the input queues of the four ports, in any order, or the cycle has a
bubble. The read stage reads the circuit record of the message's circuit and
the output VC table. The decide stage makes the decision of the message-level
model on what was read, and its write lands at the end of the cycle. Two
circuits enter on W and on S and try overlapping output ports. The neighbors answer what the
router sent: a probe is answered with NACK, with ACK(1) then NACK, with ACK(0)
then COMPLETE, or with KILL, and a KILL sent upstream is answered with ABORT.

A reference copy of the tables is updated by the message-level rules in the
order that messages leave stage 2. After every cycle the router's tables and
the messages it sent must equal those of the reference, and every output VC
must have one owner. The design's rule passes. Two more runs must fail: one
with no stall and no bypass, and one that only stalls a message of the circuit
in the decide stage.

The second part checks the order of stage 1 and the waits that *Order of
steps* in *Probe unit* states. It has ``RECORDS`` input records,
``OTHERS`` other entries, ``STAGES`` stages with the masking of the design,
and a drain of ``DRAIN`` cycles. A probe arrives at any record that is free,
draining or waiting for the step that frees it, a held circuit ends at any
time, and every other entry requests whenever it is not in flight, so every
order of requests is tried. The model asserts B_ARRIVAL for the arrivals at
record 0, S_A for the steps of record 0 and S_O for the last other entry, each
from the formula of *Probe unit* at the model's sizes and each in a run of its
own (``OBSERVE``). The runs have three records, two other entries and four
stages, and a drain of one cycle instead of three, which the formulas take
as a parameter, to stay within the time limit. ``probe_pipe_one_round_robin``
goes back to one round robin over every entry with a separate drain step and
must find an arrival that waits longer than B_ARRIVAL.

The circuit tags do not change what the pipeline model checks, so it is kept
as it is. Every record and output entry of a (VC, tag) is a table entry of its
own, and the first part already takes its two circuits through separate
records and overlapping output entries. The tags only raise the numbers of
records and entries, which the bounds of *Probe unit* take as parameters. A
probe arrival that waits for the other tag of its VC has the wait of an
arrival at its own record while that record waits for the step that frees it,
which the second part already tries. The other record is freed by its NACK
step, or by the ABORT that follows its KILL, and then drains. That ABORT can
arrive just behind the probe on the same link (rule 30), so the bound holds
from the ABORT's arrival and not from the probe's.

The model has about 620 lines.

==========================  =========  =====================================================
Run                         States     Result
==========================  =========  =====================================================
probe_pipe                  9,140      passes in under a second
probe_pipe_no_bypass        203        finds tables that differ from the message-level model
                                       after a stale read of a freed output VC
probe_pipe_stall_only       228        finds a step that sends other messages than the
                                       message-level model, after one output VC is taken
                                       twice
probe_pipe_order_arrival    1,893,520  passes in 65 s
probe_pipe_order_step       830,011    passes in 34 s
probe_pipe_order_other      894,090    passes in 30 s
probe_pipe_order_run2       2,010,395  passes in 62 s
probe_pipe_one_round_robin  1,045,226  finds an arrival that waits longer than B_ARRIVAL
==========================  =========  =====================================================

The states at which a run that must fail stops vary from run to run, because
the search runs on several threads. The run times were taken with three
threads on a loaded machine.

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Flits, credits and the switch allocator. Only circuit messages use the
  pipeline.
* More than two circuits and link deaths.
* The path through the switch router's own record, which uses the same stages.
* The pick and locate stages in the first part, which read no table that a
  step writes. Any order of messages is tried instead of the design's order.
* Tables in the second part. A step changes only the phase of its record
  (release, end of the drain, probe taken) or clears an other entry's request.
* Stalls of the decide stage, which the bounds do not count.
* More than three records and two other entries. The bounds at the design's
  sizes come from the same formulas. The runs show that no wait exceeds its
  bound, and not that a wait reaches it.
* The discard of a drained VC, which must have ended in the allocator before
  the probe step binds the VC at the destination. ``model_pipe_arrival_first``
  checks it.

Rules settled by the models
---------------------------

The specification and ``lnc_probe`` must follow these rules. Each was needed to
make a model pass or was a choice that the plan left open.

Messages and ordering
~~~~~~~~~~~~~~~~~~~~~

1. PROBE is a single flit on a recovery VC and carries the tag of the hop it
   crosses. ACK, NACK, COMPLETE and KILL travel as link control messages on the
   reverse link and name the hop by its recovery VC and tag. ABORT travels
   forward as a link control message and names the VC and tag too. A message
   acts only on the record or output VC entry of its own VC and tag. Matched
   by VC alone, an ACK for the second circuit of a VC lands on the entry of
   the first.
2. Flits and control messages of one link direction share one sequence space,
   so a circuit's messages on one hop arrive in the order sent. When one step
   sends ACK and then NACK or KILL on the same hop, ACK goes first.
3. A circuit record exists for every input recovery VC and tag. It holds the
   owner (the packet and its attempt, which the probe names by its launch
   tag), the K of the probe, the output port and the tag of its output entry,
   the ports tried, its own detour budget, u, the TTL, the busy flag, hold
   mode, and the flags for COMPLETE passed, killed, input link dead, tail in
   and tail out. An output VC entry exists for every output recovery VC and
   tag and holds the owner, the attempt, the input port and tag of its record,
   committed, COMPLETE received, flit sent and tail sent. No two packets in
   flight share an owner, and an attempt is never taken for another attempt
   of its packet.

Commitment and backtracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~

4. A router accepting a probe on hop m computes u + 1. Outside hold mode, if
   that exceeds the K carried by the probe it sends ACK(K) back and keeps
   u = K. The probe carries the K that its switch router applied.
5. ACK(0) commits the receiver's output hop. ACK(d) with d above zero lowers
   the receiver's u by one and goes back as ACK(d - 1). An ACK with d above
   zero at the switch router is an error.
6. A router backtracks only with u of at least one and a TTL of at least one,
   sending NACK with u - 1, and frees its record as it sends it. Otherwise it
   sends KILL with cause stuck or TTL and keeps its record, killed, until the
   ABORT arrives. The u in a NACK must equal the receiver's u.
7. A candidate is refused as dead (link or neighbor dead), dead end (rule 25,
   counted like dead), budget, loop (held by the same attempt of the same
   packet and not yet completed, counted like dead) or busy (held by another
   circuit, by an earlier attempt of the same packet, by a completed hop, or
   kept for an older claimant by rule 14). A busy refusal sets the busy flag,
   which PROBE, NACK and KILL carry back to the switch router.
8. At the destination router the local recovery VC is the only candidate and
   costs no TTL. COMPLETE is sent when it is reserved.

Release of hops (case a)
~~~~~~~~~~~~~~~~~~~~~~~~

9. A router frees the record of an input recovery VC and tag only when the
   tail has left it and COMPLETE has passed back through it, or when it sends
   NACK, or when the ABORT that follows its KILL arrives. The upstream router
   frees the output VC entry when it has granted the tail and received
   COMPLETE, at once after NACK, or after queuing ABORT on a KILL. An entry
   whose tail was granted but that has no COMPLETE yet holds no data and only
   routes the hop's COMPLETE or KILL. Its VC can already carry the next
   circuit under rule 27.
10. No message goes backward on a hop after COMPLETE has passed it. If the hop's
    link dies later, the upstream router drops the rest of the packet without a
    message, and the initiator's timeout answers. The switch router never sends
    a SLVERR notice.

With rule 9 a hop's control state is held from the probe's arrival until both
the tail and COMPLETE have passed, and with rule 27 its VC only until the tail
has left it and its credits are back. Take 4 cycles per hop for the probe and the flits, 2
cycles per hop for a control message going back, and F flits per packet. Hop 1
of an n-hop circuit is then held for about max(6K + F + 9, 6n) cycles. The
second term is new. At 0.05 circuits per cycle on a port beside a dead link,
six-hop circuits at K = 4 and F = 4 raise the load from about 1.65 to 1.85
circuits, and the refusal rate of three recovery VCs from about 16% to 19%.
Eight-hop circuits give about 27%. Refusals are retried (rule 11), so the
default of three recovery VCs stands, and the use case 1 run must report the
refusal rate.

Outcomes and retries (case b)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

11. A packet ends with DECERR only on a verdict. The search verdict is given
    to a search that returns to the switch router with no candidate left, or
    runs out of TTL in hold mode, and saw no busy refusal. The cut-off verdict
    of rule 24 is given whatever refusals the attempt met. Every other attempt
    that ends before COMPLETE is retried in hold mode, and a connected packet
    is never dropped for lack of a free VC.
12. The TTL is a budget for one attempt and is reloaded at every retry. It
    bounds the walk of each search.
13. The backoff doubles after each busy failure up to four times its first
    value and no further, and a switch context waits for its router's own
    circuits at most four times in a row. The longest interval between two
    steps of one packet at one port must stay below the claim timeout of rule
    14, so that no claim lapses while its claimant retries. The backoff need not outlast the
    competitor's circuits, because rule 14 already keeps every younger packet
    off the VC that an older claimant needs.
14. Age priority uses claims, in a strict order of packets by rank: the age at
    switching plus the busy failures, saturating, then the packet's identity.
    A probe refused busy at a port claims that port's recovery VCs of its
    class for its packet, unless a packet of higher rank holds the claim, and
    replaces the claim of a lower one. The claimant renews its claim, with its
    current rank, whenever it is refused there or takes a VC there, and a
    grant never clears a claim. While a port is claimed and the claimant holds
    none of its VCs, a packet of lower rank takes a free VC only if another
    stays free, and the claimant and packets of higher rank take any free VC. COMPLETE clears every
    claim of its packet at each router it passes. A claim that its claimant
    has not renewed for the claim timeout lapses, so a claim left by a packet
    that ended without COMPLETE at that router cannot block others for good.
    A probe refused by its own packet's circuit sets no claim.
15. A KILL marked cut makes the switch router drop the rest of the packet
    without a notice. A KILL not marked cut before COMPLETE makes it retry from
    its held copies.

Link death
~~~~~~~~~~

16. Upstream of a dead link, a router treats an uncommitted hop as NACK(dead)
    and goes on searching. It sends KILL(dead) for a committed hop that COMPLETE
    has not passed, marked cut if any flit was sent on it, also when the tail
    was already granted. Nothing is discarded for such a KILL at a record whose
    tail has left, because its VC may carry the next circuit. After COMPLETE it
    applies rule 10. Once an entry is freed behind its tail, a death of its
    link while the tail is still on the wire is seen only downstream, which
    closes the packet with a poisoned tail under rule 17.
17. Downstream of a dead link, a router frees a killed record. If it had
    received a flit and its tail had not arrived, it closes the packet with a
    poisoned tail, which belongs to the VC's data owner. A record that received
    a flit absorbs the COMPLETE that can no longer go back, and is freed when
    the tail has left and COMPLETE has arrived. If it had received no flit and COMPLETE had
    passed, it sends ABORT forward and frees the record. Otherwise the record
    waits for the hop's last message from downstream. It frees the record on
    NACK, sends ABORT forward on COMPLETE or KILL, and absorbs ACKs.
18. ABORT frees a killed record. Any other record that receives ABORT must have
    seen COMPLETE, and it passes ABORT on and frees itself.

19. A link direction can have several circuit messages waiting at once (ACKs
    passing back, KILL, ABORT and a new PROBE). The model needed room for
    seven in scenario 3 at K = 1 and 2, so the control-message queue of
    ``lnc_link`` must either hold that many or hold back the sender.

Probe pipeline
~~~~~~~~~~~~~~

20. The record and output VC writes of the decide stage are bypassed to the
    read of the same cycle. No stall is needed. A stall of same-circuit
    messages alone is not enough, because two circuits can take one output VC
    in back-to-back cycles. ``lnc_probe`` registers only the record and the
    step's own flags and heads in the read stage and reads the output VC
    table in the decide stage itself.

26. Stage 1 takes the records that hold a probe arrival first, in a round
    robin of their own, and lets the other requests in after at most
    ``ARRIVAL_RUN`` arrival steps in a row. A drained record with an arrival
    takes the probe in the step that ends its drain. With one round robin over
    every entry and a separate drain step, an arrival can wait for three full
    rounds.

Circuit tags and switch contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

27. A recovery VC of a port and class is free for a new circuit when none of
    its entries is the data owner (valid with the tail not yet granted), at
    least one of its two tags has no valid entry, and every credit is back.
    The new circuit takes the lowest free tag and its probe carries it. A VC
    that is not free refuses the probe busy, or as a loop if a valid entry of
    either tag belongs to the same attempt and has no COMPLETE. The owners of
    the valid entries of both tags hold the port for the busy and claim rules.
    A refusal for credits alone has no holder.
28. A flit carries no tag. It belongs to the record of its VC that is valid and
    whose tail has not left, and at most one record of a VC is such a data
    owner. A record ignores its VC once its tail has left.
29. Discard and drain are per circuit. A killed record discards its VC until
    its ABORT only while its tail has not left. A record freed after its tail
    left does not drain, and one freed before drains as before. Draining or
    discarding after the tail left throws away the next circuit's flit.
30. A probe arriving on a tag whose other tag discards waits beside the VC and
    is taken when the discard ends. The discard and the drain must leave the
    waiting probe in place, and the wait must not hold back the link's
    control messages, because the ABORT that ends the discard arrives behind
    the probe. This happens when a KILL not marked cut comes back after the
    tail was granted: the killed record downstream discarded the flits, the
    credits came back, and the upstream router gave the VC to a new circuit
    before the KILL reached it.
31. Each normal VC of the switch router has two switch contexts, which take its
    switching heads in arrival order. A context sets its packet aside into a
    held run, so the packet behind it reaches the VC front. A bound run reads
    onto its recovery VC and keeps the VC's read port from its first flit to
    its tail. A rewind sets the run back to its first flit and gives up the
    read port, and the other run and the VC queue are untouched. Completion
    frees the run (release_held), and a cut or a verdict sinks it.

Link replay
~~~~~~~~~~~

21. Every word carries the receiver's next expected sequence number as a
    cumulative acknowledgment. The transmitter accepts it only if it lies
    between its oldest unacknowledged word and its newest word.
22. The receiver accepts only the next expected word. A word up to 7 ahead
    makes it request a replay from the first missing word, once per gap, and
    any other word is an old duplicate that it acknowledges again. The replay
    buffer must therefore hold at most 8 words for 4-bit sequence numbers.
23. CRC errors at the receiver and replays at the transmitter count toward the
    error threshold. A side that declares the link dead stops transmitting.

Verdicts (case c)
~~~~~~~~~~~~~~~~~

24. A router that has the destination as a neighbor gives the cut-off verdict
    when its fault map shows the destination's router dead, or every link of
    the destination dead, mesh edges and the link between the two included.
    At the switch router the packet then ends with DECERR without a probe.
    Any other router answers such a probe with KILL(unreachable) instead of
    searching, and the switch router ends the packet with DECERR on it,
    whatever its busy flag and mode. Busy refusals never delay the verdict.
    Every router that the KILL passes keeps the destination as cut off and
    gives the verdict itself from then on. A KILL(unreachable) can arrive
    after ACK(0) has bound the packet's VC, and the switch router then
    rewinds the VC before it ends the packet.
25. A candidate whose far router is not the destination and has no live link
    other than the one back is a dead end, refused like a dead port. A busy
    VC on it sets no busy flag and no claim, because no path to the
    destination passes that router.

The fault map only adds deaths until the next mesh reset, so both rules give a
verdict that stays true, and neither reads the state of any recovery VC. Rule
24 covers a destination that is cut off alone. A destination in a group of
live tiles that no live path joins to the switch router still depends on the
search verdict of rule 11.

Directed test cases
-------------------

Every counterexample found by the models is kept as a directed test in
``dv/tests/cases/model_*.txt`` for the testbenches of ``lnc_probe`` and
``lnc_link``. A case is plain text with these entries.

==================  =============================================================
Entry               Content
==================  =============================================================
title line          a ``#`` and what the case shows
topology or unit    the mesh (tiles as (x,y)) or the unit under test
faults              links or routers dead at reset or during the run
k, ttl, limits      the values of K, TTL and detour limit where they matter
hazard rule         the pipeline stall or bypass under test
packets, circuits   switch router, destination, flits, class and age
events              numbered steps that the testbench forces in order
expected            the outcome under the rules above, and how the old rule fails
==================  =============================================================
