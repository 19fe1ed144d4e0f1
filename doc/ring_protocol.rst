Shootdown ring and sync protocol
================================

Four Keene-TLB instances behave as one TLB because all invalidations and syncs
go around a ring that links them. Each instance is a node of the ring. A node
passes messages from ``ring_in`` to ``ring_out``, applies the invalidations it
sees, and holds a sync until its older local work has drained. A standalone
instance loops ``ring_out`` back to ``ring_in``, so its messages still come
back to it.

This document gives the protocol as kt_inv must implement it. Rumur models
checked it before the RTL was written, and the rules below include the ones
the models made us decide. The last sections say what the models check and
list the RTL test cases that come from their counterexamples.

Messages
--------

A message carries its kind and its origin, which is the ``node_id`` strap of
the node that first sent it.

=======  =========================================  ==========================================
Kind     Other fields                               Meaning
=======  =========================================  ==========================================
INV      Sequence number, and the command as it     Apply this invalidation
         left the command queue or the flush slot
SYNC     Sequence number                            Drain older work, then pass the SYNC on
RESET    Generation                                 The origin has just left reset
NULL     None                                       Link handshake only, never forwarded
=======  =========================================  ==========================================

A message is ``RD`` = 89 bits wide. An INV carries the fields of the command
registers, and fields that a kind or opcode does not use are zero. A null is
zero in every field except its phase.

=======  ===============  ====================================================
Bits     Field            Value
=======  ===============  ====================================================
1:0      Kind             0 NULL, 1 INV, 2 SYNC, 3 RESET
3:2      Origin           ``node_id`` of the origin
11:4     Sequence number  INV and SYNC. The generation in a RESET
15:12    Opcode           ``CMD_OP`` code 1 to 8 (INV only)
16       World            0 secure, 1 normal (INV only)
24:17    Stream ID        For ``INV_STREAM``
40:25    ASID
54:41    VMID
83:55    Page number      ``CMD_ADDR``, a virtual or guest page
84       Phase            Set by the sender of each link, see `Links`_
88:85    Turn             Bit n set by node n while it is hungry, see `Turns`_
=======  ===============  ====================================================

Each node has an 8-bit sequence counter, which is reset with the node. A new
INV or SYNC takes the next number when it enters the ring. An INV that is sent
again keeps its number. A SYNC takes a new number when a RESET of another node
arrives, as described under `Reset of one node`_.

Links
-----

Each link is a four-phase handshake with the data held stable while req is
high. The receiver synchronizes req and the sender synchronizes ack through
``kt_sync``, so the two neighbours may run on unrelated clocks. The sender
loads the data register only when its req and synchronized ack are low, and
raises req one cycle later, so that the data has settled before the receiver
can see req. The receiver raises ack once it has taken the message and lowers
it when it sees req low. The data registers are not reset, and a reset in the
cycle between the load and req leaves req low. The skew that data and req may
have between two nodes is given in *Keene-TLB interface specification*,
Ring link timing.

Every handshake carries a phase bit, which the sender toggles for each new
offer. The receiver keeps the phase of the last offer it acknowledged (its
last phase). It takes an offer only if the offer's phase differs from its last
phase, and it acknowledges an offer with the same phase and drops it as a
repeat. For example, a node takes an INV with phase 1 and raises ack, and is
then reset before the sender has seen that ack. The sender still offers the
INV. After the reset the node finds the offer's phase equal to its last phase,
acknowledges it and drops it, so the INV is taken once. Had the sender seen
the ack in time and raised req for its next message, that message would carry
phase 0 and be taken.

Three rules make the phase safe across resets of either side.

* The receiver's last phase is not reset. It is the only link state that
  survives a reset, and it must, because the offer that the reset cut short
  may still be waiting. The sender's phase is reset.
* After a reset, the sender's first handshake carries a null. The receiver
  acknowledges a null and never passes it on, but it does take the null's
  phase as its last phase when the phase is new. The null therefore lines the
  receiver up with the sender's phase, whatever the receiver held from before
  the reset or from power-on, and a power-on value is never taken as a
  message. A null may itself be dropped as a repeat, which costs nothing.
* A node acts on neither link for ``RING_SETTLE`` cycles after it leaves reset
  (the settle time). A handshake that the reset cut short can still move for a
  few cycles at the neighbour, whose synchronizer shows the old req and which
  may raise ack for it just then. A sender that trusted its first synchronized
  ack could see that late ack while it offers its null and take it as the
  null's ack. Worse, new data loaded while a slow receiver still samples the
  old req can be sampled while it changes.

How late a receiver may still answer is a rule of the link. Its reaction
time ``A`` is the number of its own cycles from the edge at which its
synchronized req falls to the last edge at which it may still raise ack for
that req. kt_inv_ring_rx decides in every cycle on its current synchronized
req and raises ack at the end of that cycle, so its ack can rise at the edge
where the synchronized req falls but never later, and ``A`` = 0 for a
Keene-TLB neighbour. A receiver that commits to a take on its first sample of
req and raises ack three cycles later, whether or not req is still high, has
``A`` = 3. Every receiver raises ack only after it has seen req, and lowers it
only after its synchronized req is low.

``RING_SETTLE`` is a parameter of ``kt_top`` (default 15, a 12-bit counter).
The integrator must set it to at least

    RING_SETTLE >= (3 + A) * ceil(f_node / f_slow) + 4

where ``f_node`` is the instance's clock, ``f_slow`` the slower of the
clocks of its two ring neighbours and ``A`` the reaction time of the
downstream neighbour, which receives ``ring_out``. The time covers two
synchronizer stages, one reaction cycle and ``A`` late cycles at the
neighbour, our own synchronizer, and two cycles of margin. Some examples:

=================  ===  ========================
f_node / f_slow    A    Least ``RING_SETTLE``
=================  ===  ========================
1                  0    7
3                  0    13
4                  0    16
2                  3    16
4                  3    28
=================  ===  ========================

The default covers Keene-TLB neighbours down to a third of the node's
frequency. The link harnesses of *Verification* (Formal proofs) prove the
link with the least settle that the formula gives for ``A`` = 0 at ratios of
up to two and up to four. A value below 15 or above 4,095 stops simulation through an
assertion of the ring checker, and 4,095 covers (3 + A) times the ratio up
to 4,091.

A neighbour outside the rule is not supported. Its ack for a handshake that
our reset cut short can then rise after our settle time, while we offer the
null. We end the null on it, so the receiver never sees the null and keeps
the phase of the message it took before our reset. If that phase equals the
phase of our next message, the message is dropped as a repeat, and when that
message is our RESET the node stays fenced until another RESET reaches it.
A late ack that comes after our new req has risen looks exactly like the
answer to it, so the RTL has no check for it. The ring model of the
top-level testbench reports such an ack as a breach of this rule.

A node stopped by its Q-Channel while a neighbour is reset with req high is
safe, although the neighbour's settle counts its own cycles while our clock
is stopped. While QACCEPTn is low the receiver ignores its synchronized
``ring_in`` req, and the clock restarts before QREQn rises, so both
synchronizer stages reload from the current levels before the receiver looks
at ``ring_in`` again.

A sender that is reset with req high may still have its message taken,
because the receiver's synchronizer shows req for two more cycles and the
data register keeps its value. The protocol tolerates this copy, and a
message lost with the reset is sent again after the RESET described under
`Reset of one node`_.

Forwarding buffer
-----------------

Each node forwards through a buffer of two slots in arrival order, so no
message passes another.

* An arriving message enters when one slot is free.
* A local message enters only when both slots are free. Local messages are, in
  priority order, the node's RESET, messages sent again after a RESET, flush
  messages and new commands. A flush message or new command also needs a free
  entry in the origin table (see `Commands at the origin`_).
* A message that returns to its origin never enters the buffer. The origin
  takes it at the input, so it can always sink its returns.
* A node takes at most one message a cycle, from the link or local. With both
  slots free, a local message that was already waiting in the previous cycle
  goes first.

A node acts on a message when it takes it from the link, in arrival order. It
applies an INV in the cycle after it takes it. It starts the local drain for a
SYNC in that cycle too, and the SYNC then waits at the head of the buffer until
that drain is done. A taken message can leave the buffer no earlier than that
cycle and reaches the link register at its end, so the node has applied an INV
before its neighbour can see it. It handles a RESET at once and forwards it.

The ring cannot fill with injected messages. A local message leaves at least
one free slot at its node, and forwarding only moves a message between a
buffer slot and a link register, so one free place always remains. The message
behind that place can always move, because a SYNC held for its drain moves
once the drain ends, and drains always end.

Turns
-----

The buffer rule keeps the ring moving, but on its own it lets a node starve.
Under saturating traffic a node's buffer may never be empty, so its own
messages never enter. We do not relax the buffer rule for this, because a
node that refused arrivals or injected into its last slot would use up the one
free place that the argument above relies on. Instead a node that has waited
long enough asks the other nodes to stop sending new messages. Each message
carries a turn field for this, with one bit per node.

* A new command or flush message is eligible when it meets every entry
  condition except the two free slots (an offer from kt_inv, no fence and a
  free table entry). While one is eligible, the node counts the messages it
  takes into its buffer, up to ``TURN_WAIT`` = 4. The count is cleared only
  when a local message enters.
* Once the count has reached ``TURN_WAIT`` and the node yields to nobody, it
  is hungry. A hungry node sets its own bit in the turn field of every
  message that it takes into its buffer, RESETs included. Every node passes
  the other bits on unchanged, and its own messages leave with the field
  zero.
* A node that takes a message (forwarded or its own return) with bit j set,
  j not its own, yields to node j. Taking any message of origin j ends the
  yield to j, and taking any RESET ends every yield before the bits of that
  RESET are applied. Nulls and repeats dropped by the phase rule do neither.
* While a node yields to anyone and is not hungry, it sends no new command
  and no flush message. RESETs and messages sent again never wait, because
  resets bound them.
* A hungry node ignores its yields. Its local message enters by the buffer
  rule, and the entry of any local message clears the count and the hungry
  state.

Only a new command or flush message starts the count, because a RESET or a
message to send again can disappear before it enters. The second RESET of a
fenced node is dropped when its first RESET returns, and a message waiting to
be sent again is dropped when its old copy returns. A node that had become
hungry for it would have nothing left to send, and the nodes that yield to it
would hold their new messages until it sends something else. A node whose
only waiting message is a RESET or a message to send again therefore gets no
turn, and its wait has no bound under saturating traffic.

A yield ends only when a message of the hungry node passes, so kt_inv must
never withdraw an offer to the ring without a replacement. It drops its offer
only in the cycle in which it broadcasts a flush, and the flush message then
takes the place of the INVs that the flush retired. The ring checker asserts
that an offer that is not taken is up again within two cycles. A hungry node
stays hungry through that cycle, because only an entry clears it.

In kt_inv_ring the count, the hungry state and the yields are flops, updated
at the end of the cycle from the message taken in it. The take and send
decision reads one more flop, which is set while the node yields and is not
hungry, so the turns put no logic of the cycle in front of that decision. A
node takes at most one message a cycle and a local message never enters in a
cycle with a take, so these updates happen in the same order as the steps of
the turn model, in which a take and its updates are one step.

The rules only hold local messages back. They never refuse an arrival or
inject outside the buffer rule, so the place argument above still holds.
Every yield ends, because the hungry node's message reaches every node after
all the requests it marked (links and buffers keep order), or its reset sends
a RESET that ends them.

Without resets, a new command waits at most ``BOUND`` = 34 forwarded messages
from the time it is eligible, and then at most two ``ring_out`` handshakes,
not counting the drain of a SYNC held at the head of the buffer. The bound
comes from counting what node X can still forward once it is hungry. For each
other node M these are M's messages not yet past X, plus new ones that M sends
before it yields. New messages need table entries, and until M sees X's
request only returns that passed X earlier free any, so together at most L = 4.
M's first message past X afterwards returns to M carrying the request, so M
yields then, plus one message if M was hungry itself. X therefore forwards at
most (L + 1)(N - 1) = 15 messages while hungry, drains its buffer in at most
two handshakes and enters. A node that yields when its command becomes
eligible first waits out the node it yields to, which takes the same number
again. From eligibility that gives ``TURN_WAIT`` + 2(L + 1)(N - 1) = 34. The
step for a node that yields to several nodes at once was argued for one yield
at a time only.

Forwarded messages are counted as the node takes them into its buffer. The
ring unit testbench checks the bound in every run without resets, from the
first cycle in which a new command is eligible, and fails on a wait of more
than 34 messages or of more than two handshakes after the last of them. Two of
its runs give every node a new command in every cycle, one of them with
unequal node clocks. With ``make test TESTS=tb_ring`` the worst wait was 18
messages and two handshakes. At the top level ``ring_local_progress`` checks
the same bound in the messages that the instance takes between the
``CMD_OP`` write and the rise of its req on ``ring_out``, and measured a worst
wait of 9 messages (203 cycles) with ``make test TESTS=ring_local_progress``.

Commands at the origin
----------------------

A command at the head of a bank queue enters the ring when the buffer rule
allows it, the node is not fenced after a reset, and no RESET, message to send
again or flush message of the node is waiting. kt_inv applies it locally, or
starts the drain for its SYNC, in the cycle after it enters. The message
reaches the link register no earlier than the end of that cycle, so the origin
applies its INV first. A command that has to wait does not hold kt_inv, and
ring arrivals keep being applied meanwhile.

The origin keeps its unreturned messages in a table of four entries in send
order, with enough of each command to send it again. When one of its messages
returns, the origin looks up the sequence number among the outstanding
entries.

* An INV whose number is outstanding frees its entry.
* A SYNC whose number is outstanding is marked returned. Its sync completes
  once the drain that the SYNC started at the origin is done, and only then is
  the entry freed. A returned SYNC waiting for the drain therefore keeps its
  entry for a while.
* A message whose number is not outstanding is a stale copy and is dropped.
* A number that is outstanding under the other kind cannot occur, and the RTL
  asserts so.

A sync enters the ring behind all older commands of its bank and behind the
flush message of its bank. When it completes, all nodes have applied the INVs
that the origin sent before it and have drained the work older than those
INVs. A sync does not wait for invalidations that other instances have not yet
sent.

Drains
------

A drain uses the one-bit epoch of the instance. An accepted transaction, walk
or prefetch counts against the epoch current at its start, until its last
response beat is accepted, or until its result is installed or dropped. A SYNC
bumps the epoch once all older commands have applied and waits until the count
of the older epoch is zero. A SYNC that arrives during a drain waits for that
drain to end and then bumps again, and SYNCs waiting together share one bump.
An epoch is therefore not entered again while it still counts older work. An
address invalidation counts as applied only when the L2 has cleared its set
(see `Address invalidations in the L2`_).

Work that counts in an epoch must end in bounded time once that epoch is
left, or the drain waits for as long as the work does. A next-page prefetch
that has not yet taken a pending-page tag is the one case where this needs
care. It reaches the tag table only in a cycle when neither queue of its port
has a retry waiting, and under steady misses with every tag in use that cycle
may not come for as long as the client keeps missing. The port therefore
drops such a prefetch when its epoch is left, which is always safe because
nothing waits for a prefetch. The reduced-size build showed this first, since
its four tags per port stay full under the random tests, but eight tags fill
in the same way under a heavier miss load (``prefetch_left_epoch`` in
``tb_utlb``).

Reset of one node
-----------------

While a node is in reset it drives req and ack low and takes nothing, so the
ring stops at its input. The node loses its buffer, origin table, command
queues, flush slots, drains, epoch and sequence counter. Its APB requester is
reset with it, so no software waits for the lost commands. It keeps its RESET
generation, an 8-bit counter that steps once as each reset ends.

1. Once the settle time has passed, the node puts its RESET into the empty
   buffer before it takes any message. The RESET carries the new generation.
2. Until one of its RESETs of the current generation returns, the node is
   fenced. It sends no message of its own except RESET, and it drops the INVs
   and SYNCs of its origin that return, and its RESETs of older generations.
   Commands and flush messages wait, although a flush still applies locally
   at once.
3. If the RESET of another node arrives during the fence, the node forwards it
   and then sends one more RESET, because the first may have been lost in that
   node's reset.
4. A node that takes the RESET of another node sets ``STATUS.RING_RESET``,
   forwards the RESET, and then sends again, in order and before any new
   command, the messages of its origin that have not returned. Each such SYNC takes a new sequence number when the RESET is
   taken, so a copy of it that is still on the ring becomes stale. A SYNC that
   has returned and waits for its drain is not sent again.
5. A node that is not fenced drops a returning RESET of its origin, which is an
   extra copy.

The fence is needed because the counter of the reset node starts again at
zero. Its old messages are still ahead of its RESET on the ring, and without
the fence an old SYNC returns with the number of a new one and completes it
early (cases 1 and 2 under `Cases for the RTL tests`_). The old copies are all
ahead of the RESET, so they have all arrived once it returns.

The generation is needed because a node can have two RESETs of one reset on
the ring (rule 3), and the second may still be out when the node is reset
again. For example, in a ring A, B, C, D, node B is reset and sends RESET
B1. Node D is reset while B1 is at C, so B1 travels behind D's RESET, which
reaches B during its fence, and B sends a second RESET B1x. B1 returns, B
sends INV 0 and SYNC 1, and D holds that SYNC for a long drain. B is reset
again and sends B2, which queues behind the old SYNC at D. Now B1x returns.
Without the generation it would end the new fence, B would send a new INV 0
and SYNC 1 behind B2, and the old SYNC 1 released by D would complete the new
sync while the new INV was still on its way to A. With the generation, B drops
B1x and stays fenced until B2 returns, and the old SYNC 1 arrives before B2.
The counter is not reset, so that it still differs after the reset, and its
power-on value does not matter because no RESET of the node exists then. An
old RESET matches again only after 256 further resets of its origin while it
is still on the ring.

A stale copy can match a newer entry of another node only after that node has
taken 256 numbers while the copy is on the ring. A node takes at most four
numbers for each RESET it receives, and its new messages wait for returns that
are behind the copy, so this needs more than 60 resets while one message is on
the ring. We accept that limit.

World flush slot
----------------

Each register bank has one flush slot beside its 8-entry command queue, for
world and all commands. The slot always accepts, also when the queue is full,
the ring is stopped or the node holds four unreturned messages.

* The command applies locally at once. kt_inv chooses the slot before any
  other source in the cycle after it is written and broadcasts it in the next
  cycle, two cycles after the write, and the units clear their flop-held
  entries in the broadcast cycle. A pending L2 set read does not delay it.
  Secure entries are therefore gone a few cycles after the APB write, well
  inside the 32 cycles of the specification.
* The INV for the command waits in the slot. It enters the ring behind the
  RESET of the node and the messages it sends again, and before any newer
  command of its bank, and it takes an origin table entry like any INV.
  Invalidations of the bank still in the queue are retired because the flush
  covers them, and the syncs of the bank go after the flush message.
* A flush that arrives while the slot holds an unsent message shares that
  message. An all command replaces a waiting world command, and a world
  command adds nothing to a waiting all command.

Address invalidations in the L2
-------------------------------

An address invalidation clears the micro-TLBs in its broadcast cycle and the
PWC and the superpage flops in the cycle after it, but the L2 must read the set to find the matching
ways. That read waits for demand lookups until it reaches the age limit, so
lookups can still find the old entry after the broadcast. Two rules close this
window.

* From its broadcast until its set read has cleared the set, an address
  invalidation is open. An L2 lookup of world W that starts while an address
  invalidation of world W is open is stale from its start. Its answer goes to
  its requests and nothing is installed from it.
* An address invalidation counts as applied, for the sync behind it, only once
  its set read has cleared the set. The requests that met the open window are
  therefore counted in the older epoch, and the sync waits for them.

Stale marking
-------------

The broadcast of an invalidation of world W marks stale everything of world W
that can still install a result (walks, L2 lookups, pending port requests,
install queue entries, results on the fill bus, and PWC and descriptor fills).
The models made us decide these details.

* Marking covers what is in flight at the end of the broadcast cycle,
  including what is loaded in that cycle, and the clear wins over an install
  into the same flops in that cycle.
* An L2 lookup takes the stale mark of the request that sent it.
* A new request never joins a stale pending page and never takes a stale
  answer in its arrival cycle. It sends its own L2 request instead.
* A walk started after the broadcast for a fresh lookup is not stale, because
  it reads the new tables. A lookup that is stale when the walker accepts its
  walk request starts a stale walk, whether its port marked it or the
  broadcast reached it in the L2. Such a lookup may carry a descriptor set
  from before the broadcast (an old ``S1ROOT`` after ``INV_STREAM``, for
  example), so its walk fills no walk cache and no fresh request attaches to
  it.
* A stale walk result passes the install queue to its requests but is written
  nowhere.

Model checking
--------------

The models are ``kt_ring``, ``kt_ring_link``, ``kt_ring_turn`` and
``kt_inv_pipe`` in ``dv/model``. ``make model`` generates, compiles and runs
them with rumur (two threads, C compiled with
``-O2 -mcx16``) and fails on any error, violated property, deadlock or cover
that is not hit. Each model also has variants that restore a rule as the
architecture first stated it, and ``make model`` checks that each variant
still fails on its property. The search is breadth-first, so a counterexample
is always a shortest one. CI does not run these models.

The ring model has three nodes with two-slot buffers and four-phase links.
Software issues INVs, SYNCs and world flushes, and any node can be reset in
mid-traffic, including in the middle of a handshake on either of its links. A
single page table entry changes once. Each node has a cached bit for the old
mapping, and nodes 1 and 2 each have one walk slot for a walk that read it.
These two nodes stand for any two, because the other roles can fall on any
node. One run checks six scenarios, whose budgets keep the state space small.
Flushes count as commands. The link is abstracted to one message in flight
with a choice, at a reset, of whether the neighbour still sees the cut
handshake, and a receiver that is reset may drop an offer that it finds
waiting. The phase rule of `Links`_ drops only repeats, which is one of the
model's choices, and ``kt_ring_link`` checks the link itself.

======================  ========  =======  ======  ==============  =========
Scenario                Commands  Flushes  Resets  Origins         Walks
======================  ========  =======  ======  ==============  =========
Traffic                 3         2        0       any node        2
One reset               2         0        1       any node        2
One origin, one reset   4         0        1       node 0          2
Two resets              1         0        2       any node        2
One origin, two resets  2         0        2       node 0          none
Nodes 0, 2, 0 reset     4         0        3       node 0          1
======================  ========  =======  ======  ==============  =========

The last scenario is the case of the generation under `Reset of one node`_ on
three nodes. Node 0 is reset, then node 2, then node 0 again, each time
between handshakes. Node 0 issues INVs of other pages before its second reset
and changes the page table entry after it, and node 2 has the one walk, which
starts after its reset.

The ring model checks the following properties.

* Once a sync completes that its origin issued after invalidating the changed
  page, no node has the old mapping cached or a walk that read it in flight.
* A returning copy retires only the entry of its own command. Each command is
  therefore retired once, and its other copies are dropped as stale.
* An unexpected message is an error. This covers a return whose number is
  outstanding under the other kind and a message into a full buffer.
* Returned SYNCs lead the origin table.
* There is no deadlock, and every sync completes once resets stop. A path
  always ends, because the budgets are finite and a message leaves the ring at
  its origin. The check requires that a path ends only where all buffers,
  links, origin tables, fences and flush slots are empty, so each SYNC issued
  has completed unless the reset of its node lost it.

The link model ``kt_ring_link`` has one link, three messages and two resets
of either side at any point. The sender loads its data and raises req in two
steps, as the RTL does. Every register that is not reset may hold any
value at power-on, and each synchronizer may show a level late or miss a short
pulse, which stands for any clock ratio. The settle time is modeled as "no
edge left in a synchronizer and the receiver has answered what it saw", which
is what ``RING_SETTLE`` must cover. The formula for ``RING_SETTLE`` itself is
not checked by the model. It checks that every message is taken once, that a
message the sender saw acknowledged was taken, that a power-on value is never
taken, that the data is stable whenever the receiver can sample it, and that
there is no deadlock.

The turn model ``kt_ring_turn`` has three nodes with two-slot buffers, a
``ring_out`` register with its own return-to-zero step, three origin table
entries per node (nine messages fill all nine places), ``TURN_WAIT`` = 2 and a
command always waiting at every node, in all interleavings. It has no resets,
SYNC holds or flushes. It checks that no state is stuck, that each table entry
has exactly one copy on the ring, and that a command waits at most
``TURN_WAIT`` + 2(L + 1)(N - 1) = 18 forwarded messages at its size. The bound
formula is therefore checked at three nodes only. At four nodes it rests on
the argument under `Turns`_.

The pipeline model runs one instance cycle by cycle. One port with two pending
slots requests page V, and misses of the other ports appear only as demand
lookups that take the bank. The model has two walk slots with their PWC
lookups (the stage-1 non-leaf entry and two stage-2 lookups of the guest page G
that holds the tables of V), a walk-to-L2 install queue of one entry, the L2
arbitration, the match stage (SRAM read, install write, set clear) and the
fill register that drives micro-TLB 0, PWC fills, and the epoch with its
counts. V's L2 entry may sit in the SRAM or in the superpage array. Its flash
clear and its superpage clear land at the end of the cycle after the apply,
and the set read of an address invalidation clears an SRAM entry. Software changes either the stage-1 leaf of V
(address invalidation) or the stage-2 leaf of G (guest-address invalidation),
then issues the invalidation and a sync, after an optional earlier sync. The
age limit is 3. The model checks the following properties.

* Nothing derived from the old mapping is written into the micro-TLB, the L2
  or the PWC after the broadcast.
* Once the sync completes, no table, walk, install, L2 stage, PWC fill or
  downstream transaction holds the old mapping.
* An epoch is not entered while it still counts older work.
* From every reachable state the sync can still complete (rumur liveness).

These are the results of ``make model`` with ``THREADS=2`` on a shared 8-core
machine whose load average was between 13 and 33 during the run.

============  ==========  ========  ===========================================
Model         States      Time      Variants that fail as expected
============  ==========  ========  ===========================================
kt_ring       7,640,144   662 s     no fence, no discard after reset, no
                                    generation
kt_inv_pipe   65,422      67 s      no address window
kt_ring_turn  4,290,761   95 s      no turn requests (bound exceeded)
kt_ring_link  1,936       0 s       no null (an acknowledged message was not
                                    taken), no phase (taken twice), no settle
                                    (data changes under a sampled req)
============  ==========  ========  ===========================================

The link row comes from a later run of ``make -C dv/model kt_ring_link``,
after the sender's load and its req became two steps, and the pipeline row
from a later ``make model`` after the L2 pipeline lost a stage, with a load
average of about 8. The whole target, with
compilation and the variants, took 39 minutes. The
ring model runs longer than the five minutes we aim for, mostly because of its
scenario with three resets, and its variant without the generation needed 356
seconds to reach its counterexample.

The models leave out the following.

* The ring model has no fourth node, no command queues or banks (a command is
  issued when it can enter the ring), no scopes other than this page and other
  pages, one world, no walks that start after the change, and no Q-Channel.
  It keeps two origin table entries per node instead of four, and 3-bit
  sequence numbers, which wrap in the two-reset scenarios without any check
  failing. At these sizes the ring never holds enough messages to fill, so the
  reserved buffer slot is never needed and rests on the argument under
  `Forwarding buffer`_.
* The ring model abstracts the links as described above, so it has neither
  the phase bit, the null nor the settle time, and it checks the generation
  on three nodes with three resets in one order only.
* The link model has one link and no ring above it, and it does not check the
  ``RING_SETTLE`` formula, only that the settle time ends once no edge is
  left. A node stopped by its Q-Channel is argued under `Links`_, not modeled.
* The turn model has no resets, SYNC holds, flushes or link phases, and it
  checks the bound at three nodes, with three table entries and
  ``TURN_WAIT`` = 2. A node yielding to two nodes at once is reached only at
  that size.
* The pipeline model has no prefetches, descriptor fills,
  splintered contexts, ASID, VMID or world scopes, second world, ring, or
  separate AR and AW lookups, and it has one invalidation per run. A request
  uses the micro-TLB contents of its accept cycle instead of the two-stage hit
  pipeline.

Cases for the RTL tests
-----------------------

Each case comes from a counterexample or from the review of the link and turn
rules. In cases 1 to 6 the ring model of the top-level testbench plays the
other three instances, and cases 7 and 8 run in the ring unit testbench.
Cases 1 to 3 and 7 come from the ring model, cases 4 to 6 from the pipeline
model and case 8 from the review of the turn rules. Cases 5 and 6 show why
the rules on the set read and on stale pending pages are needed.

1. **Own INV returns after the origin's reset.** Stimulus: the DUT sends an INV
   (number 0) and is reset while ``ring_out`` req is high, and the ring model
   takes that INV after the reset. After reset the DUT sends RESET, and
   software writes a new INV at once. The ring model returns the old INV before
   the RESET. Expected: the DUT drops the old INV, holds the new INV until its
   RESET has returned, and frees the entry of the new INV only on its own
   return.
2. **Early sync completion after the origin's reset.** Stimulus: ring order
   DUT, A, B, with A and B played by the ring model. The DUT sends an INV for
   another page (number 0) and a SYNC (number 1), and A holds the SYNC for a
   long drain. The DUT is reset and sends RESET, which queues behind the SYNC
   at A. Software changes a PTE and writes its INV and a sync, which get
   numbers 0 and 1 again. A then forwards the old SYNC. Expected: the DUT drops
   the old SYNC, sends the new INV and SYNC only after its RESET has returned,
   and reports the sync complete only after the new SYNC has returned. Under
   the rules as first written the DUT completed the sync on the old SYNC while
   A and B still held the old mapping.
3. **Receiver reset in mid-handshake.** Stimulus: the DUT is reset, its RESET
   returns and the DUT raises ``ring_in`` ack. The DUT sends an INV, then is
   reset again before the ring model has seen that ack, so the ring model keeps
   offering the old RESET. Expected: after the second reset the DUT
   acknowledges the offered RESET and drops it as a repeat, because its phase
   is the DUT's last phase, stays fenced until its new RESET returns, and
   drops its old INV when it returns. Taking the old RESET again ended the
   fence, and the old INV retired a new INV with the same number.
4. **L2 lookup overtakes the set read.** Stimulus: page V is in the L2 and in
   micro-TLB 0. Software changes the PTE of V and writes an address
   invalidation of V and a sync. In the cycle after the broadcast port 0 reads
   V and misses, and its L2 lookup goes ahead of the set read. Expected: the
   lookup hits the old L2 entry and the read gets the old translation, but
   micro-TLB 0 is not refilled, and the sync completes only after the set read
   and the last beat of that read. A read of V after the sync walks and gets
   the new address. Under the rules as first written micro-TLB 0 kept the old
   mapping after the sync.
5. **Set read held off by other ports.** Stimulus: as in case 4, but with no
   port 0 traffic and with misses of ports 1 to 3 in the same bank in every
   cycle for longer than the age limit. Expected: the sync does not complete
   before the set read has cleared the set of V, and a later miss on V walks.
   A sync that bumped at the broadcast completed with V still in the L2.
6. **Request meets a stale pending page.** Stimulus: a read of V from port 0
   misses and waits for its L2 answer, the address invalidation of V is
   broadcast, a second read of V with another ID arrives, and software writes
   a sync. Expected: the second read sends its own L2 request and never gets
   the answer of the first read, and no read of V goes downstream with the old
   address after the sync completes. Joining the stale page handed the old
   address to a request that the sync did not wait for.
7. **Own RESET of an earlier reset returns during a newer fence.** Stimulus
   (``ring_case4_old_reset_returns`` of ``tb_ring``, one node with the
   testbench as its neighbours): the node is reset, takes a RESET of node 2
   while fenced and so sends a second RESET, ends its fence on the first, and
   sends INV 0 and SYNC 1. It is reset again, and the testbench returns the
   second RESET of the first reset and then the old SYNC 1. Expected: the
   node stays fenced and sends nothing of its own until the RESET of its
   second reset returns, drops the old SYNC, and completes the new sync only
   on the new SYNC 1. Without the generation the old RESET ended the fence.
   In ``kt_ring`` this is the scenario with resets at nodes 0, 2 and 0, whose
   variant without the generation fails on "a return retires only its own
   message" (an old INV 0 retires the new one), the shortest trace of the
   same fault.
8. **Yield and hunger of one node.** Stimulus (``ring_turn_yield`` and
   ``ring_turn_hunger`` of ``tb_ring``, node 0 with the testbench as its
   neighbours): a null carrying the bit of node 2, as a data register may
   hold at power-on, arrives and software writes an INV. Then a message of node 1 with the bit of node 2 arrives, software
   writes a second INV, and an offer with the last phase, a message of node 3
   and a message of node 2 follow. Expected: the first INV leaves at once, the
   message of node 1 leaves with its turn field unchanged, and the second INV
   leaves only behind the message of node 2, with its turn field zero. In the
   second part the testbench acknowledges ``ring_out`` one message at a time
   while arrivals wait, and software writes an INV once the link register and
   both slots are full. Expected: the node takes four arrivals with the INV
   eligible, sets bit 0 in the fifth and later ones, and sends the INV once
   its buffer is empty. The next message it forwards has no bit set.
