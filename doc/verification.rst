Verification
============

The block is checked by simulation against a transaction-level reference
model, by SymbiYosys proofs of small units, by mutants, and by the rumur
models of the ring and the invalidation pipeline (see *Shootdown ring and sync
protocol*, Model checking). This document says how each is run and what it
covers.

Testbenches
-----------

The top-level testbench (``dv/tb``) is module-based SystemVerilog with
bus-functional models: four AXI4 clients, four downstream memories, the table
memory with page tables and stream tables built by tasks, 50 to 400 cycles of
latency and reordering across IDs, an APB4 requester, and a ring model that
plays the other three instances. The reference model (``dv/ref/kt_ref_pkg.sv``)
walks the same memory image and predicts every translation, fault and fault
record. The scoreboard checks each downstream request and client response
against it, and checks the three invariants of the specification on every
run.

Four tests (``rand_single``, ``rand_mixed``, ``rand_same_page`` and
``reset_traffic``) also run as ``<name>_gated`` with every ``CLOCK_GATE`` bit
set and the seed of ``<name>``. The testbench prints a signature of every
output and every input handshake, cycle by cycle, with payloads taken only
while their VALID is high, and ``make test`` fails the gated run when its
signature differs from that of the ungated run.

A Q-Channel monitor (``dv/tb/tb_qchannel.svh``) also runs in every top-level
test. It checks the legal state changes of QREQn, QACCEPTn and QDENY, that
each change of QREQn is answered at the third edge after the edge that first
samples it, that an accept comes only with ``ACCEPT_ENABLE`` set, no VALID or
PSEL at the inputs, no client transaction or table read open and both ring
links at rest, that nothing moves on any port while QACCEPTn is low, the extra
APB wait state at the exit, and that QACTIVE is high whenever one of its terms
can be seen at the ports. Work that the ports cannot show, such as a queued
command or a fault record, is left to the directed tests that create it.
The converse is checked through QACTIVE. It is high while the instance holds
any work of the accept conditions or sees a request at its inputs, so a deny
after three cycles in which QACTIVE and the raw ring levels were low with
``ACCEPT_ENABLE`` set fails the test.

The instance clock ``clk`` is a gated copy of a free-running ``clk_free`` in
``tb_top``. A clock controller model beside the monitor can stop it. After an
accept it clears the gate, so ``clk`` stops low at the next falling edge, and
once QACTIVE rises it waits a few cycles of ``clk_free``, lets ``clk`` start
again with a rising edge and then raises QREQn, as the Q-Channel requires.
While ``clk`` is stopped the controller samples QACTIVE one time unit after
every edge of ``clk_free`` and fails the test unless it equals the OR of the
raw client VALIDs, PSEL, ``ring_in_req`` and ``ring_out_ack``, because a
stopped instance holds no work. A mismatch is sampled again one unit later
before it fails, because a term that changes in the sampling unit may not have
reached QACTIVE yet. The clients, memories and APB requester run on ``clk``
and stop with it. Only the ring can move while the clock is stopped, but a
client or the APB requester can raise VALID or PSEL in the two cycles between
the accept and the stop and so wake the instance as soon as it stops.

The ring model runs its three nodes on ``neighbour_clk``, which is ``clk``
itself unless a test calls ``set_neighbour_clock`` with a ratio to the
instance's frequency (``+neighbour_ratio`` overrides the ratio). The own clock
places each edge on the whole time unit nearest to the exact one, from a phase
offset taken from the seed, so its average frequency is exact. At three times
the frequency its period alternates between 3 and 4 units against the 10 of
``clk``, and at a quarter it is 40 units. On its own clock the model differs
from the one-clock model in three ways.

* ``ring_out`` req and ``ring_in`` ack each pass two flops on
  ``neighbour_clk`` before the model acts on them.
* The first node captures the message in the cycle in which it decides to
  take it and raises ack up to three of its cycles later, as hardware with a
  busy buffer would. The one-clock model reads the data when it raises ack.
* A node leaving its own reset leaves its links alone for 15 of its cycles
  and at least 6 of the instance's, so that a late ack of the instance for a
  request that the reset cut short cannot be taken for the ack of its next
  message at any ratio.

The checks of the instance's side of both links, and every time stamp that the
checks compare, stay on ``clk``. Because the model can see a rise on its own
clock before those checks have recorded it at the next instance edge, it
waits for that record before it takes a message or an ack.

The reset, Q-Channel, ring-collision, ring-clock and ring-progress tests are
these.

================================  =================================================
Test                              Stimulus and checks
================================  =================================================
``reset_instance_all``            Reset with traffic on all four ports, walks out,
                                  commands queued and ring traffic held. Client AR
                                  and AW on every port, APB and a ring message are
                                  offered in the first cycle after reset. The
                                  message is acknowledged and forwarded at most
                                  once, every register reads its reset value and
                                  each stream reads its descriptor and leaf PTE
                                  again
``reset_neighbour_links``         Ring neighbours reset in each phase of a
                                  handshake on ring_in and on ring_out under
                                  traffic, commands and syncs
``qch_idle_stop``                 Accept when idle, then each kind of request alone
                                  and all together wait at the closed ports and
                                  complete after the exit
``qch_wake_ring_ack``             Neighbours at three times the instance's
                                  frequency. With ``clk`` stopped by the clock
                                  controller, a raw ring_out_ack alone raises
                                  QACTIVE and its fall lowers it, and in eight more
                                  stops a model message offered on ring_in wakes
                                  the clock and is taken once
``qch_deny_disabled``             Deny with ``ACCEPT_ENABLE`` clear, traffic while
                                  denied, and a reset in STOPPED with QREQn held low
``qch_deny_busy``                 Deny with a transaction downstream, a walk, a
                                  prefetch walk alone, queued commands, and PSEL in
                                  the answering cycle
``qch_deny_fault_record``         Deny with a fault record waiting for its write
``qch_ring_in_flight``            Requests at every point of a handshake on each
                                  ring link
``qch_ring_wake``                 A ring request that rises in each cycle around the
                                  accept and one that arrives while stopped
``qch_random``                    Entry and exit at random times under traffic,
                                  commands, syncs and ring traffic, where at
                                  least one request must be denied. Then four
                                  requests after the traffic, each made once
                                  QACTIVE has been low for 8 cycles, must be
                                  accepted
``gated_test_enable``             Every ``CLOCK_GATE`` bit set. With
                                  ``test_enable`` low each gated clock is seen to
                                  stop while its unit is idle, with it high no
                                  gated clock stops, traffic in both worlds matches
                                  the reference model and an idle request is
                                  accepted
``ring_flush_arrival``            World flushes of both banks written one cycle
                                  later in each trial against back-to-back ring
                                  INVs. Every INV leaves once in arrival order,
                                  the flushed world walks again, the other world
                                  keeps its entries and syncs complete
``ring_reset_seq_skip``           The instance's SYNC is held by the first model
                                  node, which then stops taking from ring_out, and
                                  the last node is reset twice, so the instance
                                  takes two RESETs before it can send the SYNC
                                  again. The SYNC takes a new number at each
                                  RESET and must go out with the second, and the
                                  sync must complete. The ring model numbers the
                                  instance's messages as its counter does, so the
                                  first new number is never sent
``qch_stop_ring_traffic``         Neighbours at a quarter of the frequency send 60
                                  messages at gaps of their own cycles while the
                                  controller stops and starts ``clk`` at random
                                  times, with client traffic, commands and syncs
                                  between the stops. Then they send 12 more with
                                  the clients and software quiet, each request
                                  waits until QACTIVE has been low for 8 cycles,
                                  and at least one stop of this part must be
                                  ended by ring_in req
``ring_clock_quarter``            Neighbours at a quarter of the frequency. Each of
                                  16 rounds resets the ring_in or the ring_out
                                  neighbour 0 to 15 cycles after one phase of a
                                  handshake on its link begins, under traffic,
                                  commands and syncs, then resets the instance in
                                  the same way with its own commands and model
                                  messages in flight. The phases rotate, and half
                                  of the instance resets last at most 4 cycles.
                                  Every model message must return, every later
                                  sync must complete and ``STATUS.RING_RESET`` must
                                  be set after each neighbour's reset
``ring_clock_triple``             The same at three times the frequency
``ring_clock_late_ack``           Neighbours at half the frequency, and the
                                  first node commits to a take on its first
                                  synchronized sample of req and raises ack
                                  three of its cycles later even if req has
                                  fallen (``A`` = 3, inside the ``RING_SETTLE``
                                  rule at the testbench's 16). In three trials
                                  ``rst_n`` is low for one cycle, timed from
                                  the first sample of the INV's req by the
                                  neighbour, so that the ack comes as late as
                                  it can. In 24 more, ``rst_n`` is low for four
                                  cycles from 0 to 23 cycles after the INV
                                  rises on ring_out. Its RESET must come back
                                  and a sync must complete after each trial,
                                  and no late ack may reach the instance after
                                  its settle time
``ring_clock_late_ack_outside``   The same neighbour at a quarter of the
                                  frequency, where the rule asks for 28. In
                                  six trials the one-cycle reset is timed from
                                  the neighbour's first sample of req, so the
                                  late ack reaches the instance in one of the
                                  first three cycles after its settle time on
                                  every seed. The ring model must report it as
                                  a breach of the rule in every trial. Each
                                  trial then resets the instance with
                                  ring_out at rest, and its RESET must come
                                  back and a sync complete
``ring_local_progress``           The last model node has a message ready whenever
                                  it has fewer than four unreturned and does not
                                  yield, and every node forwards at once. The
                                  first node acknowledges at once in the first
                                  phase and 4 to 8 of its cycles late in the
                                  second, so that the instance's buffer stays
                                  full. In each phase 12 INVs and SYNCs written one
                                  at a time to the secure bank each wait from
                                  their ``CMD_OP`` write until their req rises on
                                  ring_out, counted in messages of other origins
                                  that the instance takes meanwhile. The test
                                  prints the worst wait of each phase and fails
                                  unless every wait is within
                                  ``+ring_progress_bound`` messages, which it
                                  requires and ``dv/tests/tests.list`` sets to the
                                  bound of the ring protocol
``ring_model_hungry``             Every model node follows ``turn_rule``, forwards
                                  16 to 32 cycles late and keeps up to two of its
                                  24 INVs and SYNCs waiting, while software writes
                                  48 commands to each bank back to back, every
                                  fourth a SYNC.
                                  Every model message must enter within the
                                  bound and return, and every sync must
                                  complete. The test fails unless a model node
                                  became hungry and the instance took a message
                                  that carried its bit
``ring_older_reset``              The instance is reset twice in a row. The last
                                  model node stops with the RESET of the first
                                  reset, and the second node with the RESET of
                                  the second behind it. The old RESET is then
                                  returned alone while an INV and a SYNC are
                                  written. The instance must take it, and for
                                  1,500 cycles send nothing of its own and no
                                  further RESET. It must send the INV and SYNC
                                  once the new RESET has returned, and that
                                  sync and one after it must complete
================================  =================================================

Every test in this table also runs the three invariants of the scoreboard
and the ring model's checks: order of forwarded messages, sequence numbers,
the fence after the instance's reset, the RESETs owed, and the return of
every model message.

The model nodes carry the turn field and obey it as an instance does. A node
that takes a message with the bit of another node yields to it, and holds its
new messages, the test's and the flood's, until a message of that node or a
RESET passes. By default the model enters its messages without waiting for
free slots, so a model node never becomes hungry and never sets a bit. The
model checks that the instance passes the bits on, leaves its own messages
with the field zero, and sets its own bit only after it has forwarded four
messages since its last own message.

A test can set ``turn_rule`` to make the model nodes ask for turns. A node
then enters a message of the test only into an empty queue and while it
holds fewer than four unreturned messages. While such a message waits, the
node counts the messages it takes, and once the count reaches four and it
yields to nobody it is hungry and sets its bit in every message it takes, as
*Shootdown ring and sync protocol* (Turns) describes. The model fails the
test when a node enters a message after more than 34 taken messages, the
bound of the protocol. ``ring_model_hungry`` prints the longest wait of any
model node, which was 16 messages with ``make test TESTS="ring_model_hungry
ring_older_reset"``. The model's queues have no fixed size and the wait is
counted in messages only, not in handshakes. The flood ignores
``turn_rule``. The instance's yields themselves are checked by the ring
checker's assertion, not by the model.

The other Q-Channel tests keep ``clk`` running while the instance is
stopped, which the Q-Channel allows. ``qch_wake_ring_ack`` and
``qch_stop_ring_traffic`` let the clock controller stop it. No ring neighbour
raises ack while our req is low, so ``qch_wake_ring_ack`` raises
``ring_out_ack`` from the testbench for two cycles of ``clk_free``, shorter
than the controller's wake-up delay of six. The ring node therefore never
samples it, and QACTIVE is checked as a combinational path.

The performance targets are measured by ``raster_trace``, which drives the
raster decode trace into port 0, and by its two 4 KiB variants
``raster_4k_s1`` and ``raster_4k_s2``. They print the figures as ``MEASURE``
lines, and their ``INFO`` lines break misses and stall cycles down by
direction and by stream, give the stall cycles of the cold start, and show
the first misses and the worst miss of each stream with their addresses and
cycles. The trace, the definitions of a hit, an address cycle and a stall
cycle, and the results are in the Measured results section of the README.

Two tests check that a request which meets an invalidation while it waits
leaves nothing stale behind it. Each sweeps the command over a range of cycles
around the request, with table reads of 150 to 400 cycles so that walks and
descriptor reads are in flight.

===========================  ===============================================
Test                         Stimulus and checks
===========================  ===============================================
``stale_walk_cache_fill``    A stream's stage-1 or stage-2 root changes while
                             a miss of it is pending, and after the sync its
                             page and a page of the same last-level table
                             translate through the new tables
``stale_descriptor_answer``  A descriptor changes while its read is in
                             flight, and a read of the same port after the
                             INV has applied, and every read after the sync,
                             use the new descriptor
===========================  ===============================================

Three more tests sweep one event cycle by cycle against a request and repeat
the whole scenario for every offset.

=====================  =====================================================
Test                   Stimulus and checks
=====================  =====================================================
``fault_cons_race``    Each world's queue of four records is full, and a
                       read of a stream beyond ``STRTAB_SIZE`` faults while
                       software writes ``FQ_CONS`` to free one record. The
                       write is swept from 4 cycles before the client
                       handshake to 4 cycles after the cycle in which the
                       record's write address appears with room in the
                       queue, which a first read of each world measures.
                       A write taken before that cycle must let the record
                       through (``FQ_PROD`` advances, ``OVERFLOW`` stays
                       clear), a later one must leave it dropped with
                       ``OVERFLOW``, and the write in that cycle may do
                       either
``l2_hit_under_inv``   Reads of ports 1 to 3 hit pages that port 0 has
                       walked, so they miss the micro-TLB and hit the L2.
                       The latency is measured alone, with one command of
                       another context per trial (secure ``INV_ASID`` and
                       ``INV_S1_ADDR``, normal ``INV_VMID`` and
                       ``INV_WORLD``, and a ring ``INV_VMID`` of another
                       secure VMID) swept over the cycles around the
                       lookup, and under floods of commands of other
                       contexts: both command queues kept full from the
                       APB, then the ring model flooding as well, then the
                       ring flooding alone once the queues are empty. Every
                       read that hits must be valid downstream within 8
                       cycles. Under the floods a read may walk instead,
                       and only a 1,000-cycle watchdog applies to it
``l2_hit_four_ports``  Ports 0 to 3 miss their micro-TLBs in one cycle, each
                       on a page that the next port has walked, on 4 KiB
                       and on 2 MiB pages. The four handshakes must fall in
                       one cycle and all four reads must hit the L2. The
                       same trial then runs with the commands of
                       ``l2_hit_under_inv`` swept around it and under its
                       three floods. Every read that hits must be valid
                       downstream within 8 cycles
=====================  =====================================================

A trial whose read walks instead of hitting gives no sample, and an offset
of the window that no trial reached fails the test. ``l2_hit_four_ports``
counts a read as a walk when the stage-1 leaf PTE of its page is read on the
table port during the trial. Under the floods both tests read pages that
were walked before the floods began, because a walk that meets an
invalidation of its own world is installed nowhere. While the instance has
local commands waiting, the ring model yields to its turns and the ring
brings almost no arrivals, so the ring reaches its full rate only in the
third flood, which fails unless the instance forwards a ring INV during it.

``l2_hit_eight_misses`` runs the trial of ``l2_hit_four_ports`` with a read
and a write miss on every port in one cycle, alone and with one invalidation
of another context swept around it, and checks each of the eight against the
budget of 8. ``l2_super_inv_four_ports`` keeps all four ports reading 2 MiB
pages from the superpage array while software moves some of them and
invalidates them with every superpage scope in turn, from the APB and from
the ring, each followed by a sync. The reference model's sync tracker checks
every read, and after each sync every moved page must translate to its new
mapping on every port. Both tests are listed as known failures.

``inv_super_clear_pair`` makes two superpage clears run in the L2 in
consecutive cycles.
Secure reads of all four ports cycle over 36 2 MiB pages, more than a
micro-TLB holds, so they miss and hit the superpage array in nearly every
cycle. Meanwhile the normal bank writes 40 ``INV_WORLD`` commands back to
back and the ring model floods, so flushes and ring arrivals apply in
neighbouring cycles. Before the burst four secure pages and four normal pages
change their tables. The secure ones are invalidated by ``INV_S1_ADDR``
messages from another ring node and the normal ones by the flushes, and reads
of them during the burst may use either mapping. After syncs of both banks,
reads of the changed pages on every port must use the new tables. The test
watches the L2 checker's ``clear_pair`` (``u_l2tlb.u_sva.clear_pair``, a
clear running in the cycle of the next clearing apply) and fails unless it
was seen, repeating the burst up to four times.

The hardest units also have testbenches of their own in ``dv/unit``. Every
testbench runs with its bound checkers (``rtl/sva``) on, from random initial
state, and has a cycle watchdog.

``make test`` builds each testbench once and runs the unit testbenches and
every line of ``dv/tests/tests.list`` in parallel. A line gives the test and
its seed, and may add plusargs for that run. A run that was not built, timed
out, crashed or printed no RESULT line fails, and so does a selected test
that is not in the list.

A test may print a result of its own for one figure, named after the test
with a suffix. ``raster_trace`` does this for its stall share
(``raster_trace.stall``), while its hit rate, SRAM enables, data and protocol
checks stay in the verdict of ``raster_trace`` itself. A run that fails in
more than one way, for example with a FAIL line and a Verilator assertion,
gets every reason behind a count (``2 failures: ...``). The testbench's own
FAIL line also counts its errors (``3 errors, first: ...``).

Known issues
~~~~~~~~~~~~

A test that fails for a known reason stays in the suite and is listed in
``dv/tests/known_issues.list``. An entry names the test, the seed and the
FAIL reason that it excuses, in quotes, followed by the reason why. In the
quoted text ``*`` stands for any text, and the text must match the whole FAIL
reason. For example, this entry excuses one ring model error on seed 1009,
whatever the fields of the two messages and the cycle are.

.. code-block:: text

   ring_clock_triple 1009 "1 errors, first: ring: instance forwarded RESET origin * after dropping INV origin *" ...

The same test on another seed, a second error on that seed, or any other
reason fails the stage, and so does a run that could not finish or failed in
more than one way. A case of a unit testbench is named after its testbench
with seed 1 (``tb_fault.fault_disabled 1``). ``make test`` prints the excused
failures and the listed runs that pass, and counts neither an excused failure
nor a skipped run. An entry that cannot be parsed, or that names a run which
is not a line of ``dv/tests/tests.list`` or a unit testbench, fails the stage.
The same file lists the cover points that ``make coverage`` may miss (see
Coverage below).

The top-level testbench is the largest build, so it starts first. The runs
named in ``dv/tests/long_runs.list`` start ahead of the rest, longest first
by the CPU seconds of a run, because a long run that starts late keeps the
whole test stage waiting while the other cores sit idle. Each run's wall and CPU seconds go to
``build/test/times.txt``, and ``make test`` prints the slowest runs with the
build time of every testbench.

``make test KT_SIM_F=syn/reduced/kt_sim.f`` runs the same tests on the
reduced-size build (see *Keene-TLB*, Reduced sizes). A test that depends on
the full sizes, for example through a fixed count or a queue filled to its
full-size depth, is listed in ``dv/tests/reduced_skip.list`` with the
dependence. On that build it is reported as skipped with its reason and
counted neither as passed nor as failed.

``make regress`` runs the top-level tests over seeds 1001 to 1025
(``REGRESS_SEEDS`` sets the count), outside CI. The seed of a run draws the
memory latencies, backpressure and traffic, the phase and timing of the ring
model's clock, and the node ID of the instance. Every test of
``dv/tests/tests.list`` takes part, with the plusargs of its line, except
``ref_selfcheck``, which exercises only the reference model, and
``desc_overlap`` and the raster traces, whose figures are measured at fixed
latencies without interleaving and are meant not to change with the seed. The
summary gives, for each test, the seeds run
and failed, the failing seeds and the average CPU seconds of a run, and it is
kept in ``build/regress/seeds.txt``. For example, a sweep of
``qch_stop_ring_traffic`` over seeds 1001 to 1025 gave this row.

.. code-block:: text

   test                          runs failed    CPU  failed seeds
   qch_stop_ring_traffic           25      0      5

A seed whose run was not built, timed out or crashed is marked
``(unfinished)``, and a seed whose failure an entry of the known issues
excuses is marked ``(known issue)``. The target fails when a run fails
without such an entry, when a run cannot finish, or when a test ran on fewer
seeds than asked. It ends with the
reduced-size run above unless ``REGRESS_REDUCED=0`` is given.

Formal proofs
-------------

``make formal`` runs each SymbiYosys job in ``dv/formal``. A harness holds the
unit's real RTL, constrains only the handshakes and rules of its environment,
and states each property as an immediate assertion. The same properties are
written as concurrent assertions in the unit's bound checker, so they are also
checked in every simulation. A proof by induction also asserts the register
state that makes its properties inductive, and these assertions are part of
the proof.

The run times below are the elapsed times that SymbiYosys reported for each
job in one ``make formal`` on a shared 8-core machine under heavy load. The
whole run took 3 minutes 41 seconds. The ``kt_fault`` and ``kt_fault_lost``
rows come from a later run of those two jobs alone
(``make formal FORMAL_JOBS="kt_fault kt_fault_lost"``), after the full-drop
rule changed.

.. list-table::
   :header-rows: 1
   :widths: 18 46 14 10 12

   * - Harness (unit)
     - Properties
     - Engine
     - Depth
     - Result, time
   * - ``kt_fifo`` (kt_fifo, 4 x 2)
     - Nothing lost or duplicated, order kept, count, ready and valid
       consistent with the contents
     - abc pdr
     - unbounded
     - proved, 11 s
   * - ``kt_l2tlb_arb`` (kt_l2tlb_arb)
     - At most one grant per cycle, grants only to requesters, demand ahead
       of prefetch, a demand lookup granted within 8 cycles, an install or
       invalidation read within the age limit plus 2
     - abc pdr
     - unbounded
     - proved, 4 s
   * - ``kt_l2tlb_super`` (kt_l2tlb_super at the gate-level size, two
       entries)
     - A clearing apply is followed by exactly one clear in the next cycle,
       after it no valid entry is one that the command covers (given the
       stale marks, assumed), an entry that no clear or install touches
       keeps its valid bit, and the search hit equals a reference of the
       search rule
     - smtbmc bitwuzla, k-induction
     - depth 3
     - proved, 2 s
   * - ``kt_inv_queue`` (kt_inv with both bank queues and flush slots, 8
       entries each)
     - Each bank's commands leave once and in order, a world or all flush
       retires exactly the queued invalidations of its bank while syncs keep
       their order, the flush message carries every merged flush (all wins
       over world), flush slots go first, work is offered whenever some is
       held, ``free`` equals eight minus the entries
     - smtbmc bitwuzla
     - unbounded (induction, 1 step)
     - proved, 71 s
   * - ``kt_inv_queue_reduced`` (same harness on the reduced size
       package, 4 entries each)
     - As ``kt_inv_queue``, with ``free`` equal to four minus the entries
     - smtbmc bitwuzla
     - unbounded (induction, 1 step)
     - proved, 11 s (``make formal FORMAL_JOBS="kt_inv_queue
       kt_inv_queue_reduced"``)
   * - ``kt_inv_drain`` (kt_inv_drain, 7 units)
     - A bump needs a waiting drain, no unit busy with a command applied
       before a waiting drain, and an empty epoch to enter. Drains end only
       once the epoch they left is empty, all drains of a bump end together,
       a running drain ends no later than the next bump, and ``epoch``,
       ``done_count`` and ``idle`` follow
     - abc pdr
     - unbounded
     - proved, 3 s
   * - ``kt_inv_drain_bound`` (same harness, units that finish)
     - Every drain ends at most 18 cycles after its start
     - abc pdr
     - unbounded
     - proved, 60 s
   * - ``kt_fault`` (kt_fault, queues of 1 to 8 records)
     - ``FQ_PROD`` moves by one exactly in the cycle after each OKAY
       response of its world, never into a full queue, and reads below the
       queue size. A record is dropped as full only after a cycle in its
       world's slot in which the queue was full
     - abc pdr
     - unbounded
     - proved, 25 s
   * - ``kt_fault_lost`` (kt_fault, queues of 1 to 8 records)
     - A record is written once, or held, or lost with ``OVERFLOW`` set, or
       dropped after its world's ``FQ_ENABLE`` was cleared. The full-drop
       property of ``kt_fault`` also holds with ``FQ_CONS`` free
     - smtbmc yices
     - unbounded (induction, 2 steps)
     - proved, 13 s
   * - ``kt_utlb_queue`` (write pending queue of kt_utlb, 4 entries)
     - No departure past an earlier request of the same ID, every pushed
       request leaves exactly once, no pick names an invalid entry, the free
       count matches the requests held
     - abc pdr
     - unbounded
     - proved, about 15 s

The FIFO harness pushes two marked words in order among unmarked ones and
checks that they leave once each, in order, and that neither is lost while
the FIFO is empty.

The queue harness drives kt_inv from free commands and ring handshakes. The
environment follows the register and ring interfaces: opcodes are known,
``INV_ALL`` comes from the secure bank only, a queued command is written only
while its bank shows a free entry, and the ring node never takes a local
message in the cycle it hands over an arrival. The units' ``busy`` and
``pending`` are free. The reference queues (``rtl/sva/kt_inv_queue_ref.sv``,
shared with the bound checker of kt_inv) hold every written command, with the
fields its opcode names and zeros elsewhere, from the cycle after its write.
A sent head leaves the front of its bank's queue, and a flush keeps only the
syncs of its bank in their order. A sent command must equal the head of the
reference queue, so a lost, duplicated, reordered or wrongly retired command
fails the proof.

The drain harness stands in for the seven units with free ``busy`` and
``pending`` flags under the rules the drain relies on: a unit raises ``busy``
only in the cycle after an apply, no apply shares a cycle with a drain start,
work counts against the epoch of the cycle it starts in, and at most six
drains are open, as the ring node allows. The drain counts of the reference
(``rtl/sva/kt_inv_drain_ref.sv``) are shared with the bound checker of
kt_inv_drain. The checker of kt_inv asserts the first three rules on the real
units, or on the unit models of ``tb_inv``, in every test. For
``kt_inv_drain_bound`` the units also finish, so ``busy`` stays high for at
most 3 cycles in a row and a unit's work in an epoch that is no longer
current ends within 3 cycles. A watched drain, picked freely among all
starts, must then end within 18 cycles of its start. The bound is tight: the
engine finds a trace of 18 cycles, where later syncs join the waiting bump
one after another and each brings units busy with commands applied after the
watched drain's start but before its own. Six open drains stop that growth.
The bound counts the drain start registered in kt_inv, one cycle after the
SYNC is taken or sent. In simulation the checker of kt_inv_drain watches one
drain at a time and asserts the bound only while every unit behaves as the
proof assumes. Real units count client transactions that take hundreds of
cycles, so that check rarely applies in the tests.

The fault harness drives kt_fault with free records, configuration and write
responses. A response comes only for a write whose AW and whole W burst have
been taken, and ``FQ_SIZE`` stays fixed while the writer runs. The queue size
is limited to 8 records, so that the 16-bit indexes stay small for the
engine. For ``kt_fault`` software starts both indexes at zero and moves
``FQ_CONS`` only forward over written records. ``kt_fault_lost`` leaves
``FQ_CONS`` free and follows one marked record, the only arrival with the
``implicit`` bit set (the writer never looks at that bit). As long as the
record has been neither written nor flagged and its world stayed enabled, it
must be in a source buffer or its world's slot, or ``OVERFLOW`` of its world
must be set in that cycle. The simulation checker of kt_fault holds the same
properties in their local form: each drop path sets ``OVERFLOW`` of the
record's world, and no record lands on a held or writing slot.

The pending-queue harness runs the write queue (the read queue is the same
logic without the W sink) at four entries through its ``DEPTH`` parameter.
Every input is free except for the rules its neighbours keep: a push only
with a free entry, an issue, sink, record, retry or error start only while
the queue offers one, one retry and one error response outstanding at a time,
each finished with the index it was started with, and a drain only for a sunk
write. A request leaves by issue or by the end of its error response. The
harness counts pushes less departures and marks two requests of one ID, the
first pushed before the second, then checks that a marked request stays
valid until it leaves, that the second never leaves while the first is
queued, and that the count equals the valid entries and the free count. A
sink is not a departure. It drains the W beats of a faulted write, which may
happen ahead of an older write of the same ID when the beats fit the buffer,
while the error response still waits for the older write. The bound checker
of kt_utlb states the same properties for both queues at eight entries,
against its own numbering of the pushes.

To see that the jobs can fail, we ran four of them once on copies of the RTL
with a planted fault (deliberate test bugs, under ``build``). With a drain
that bumps without waiting for busy units, ``kt_inv_drain`` failed after 6
cycles. With mutant m24 (the world slot is not loaded on a grant)
``kt_fault_lost`` was not proved. With mutant m25 (``FQ_PROD`` never
advances, so every queue looks full) ``kt_fault`` failed on the full-drop
property. With a queue that does not take a sent sync off its count of syncs,
``kt_inv_queue`` was not proved. Before the full-drop property was added,
``kt_fault`` passed on m25, because no record was ever written. With a
writer that drops a record as full in its first cycle in the slot, without
the one-cycle wait, ``kt_fault`` failed on the full-drop property after 4
steps and ``kt_fault_lost`` was not proved (its induction step failed on the
same property).

Q-Channel and ring harnesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Five more harnesses take the real RTL of kt_power, of the origin table of the
ring node, and of one ring link (the sender ``kt_inv_ring_tx`` of one node and
the receiver ``kt_inv_ring_rx`` of the next, each with its own ``kt_sync``).
A property that fails names the label of its assertion in the log. The times
below are those that ``make formal`` printed on a shared 8-core machine with a
load average of about 30, so they are well above what an idle machine needs.

.. list-table::
   :header-rows: 1
   :widths: 16 44 14 12 14

   * - Harness
     - Properties
     - Engine and depth
     - Result
     - Time
   * - ``kt_power``
     - QACCEPTn falls only in REQUEST, with ``ACCEPT_ENABLE`` set, every unit
       idle and nothing arriving. QACCEPTn and QDENY are never asserted
       together and never change at one edge. QACCEPTn rises only in EXIT,
       QDENY rises only in REQUEST and falls only in CONTINUE, and each
       change of QREQn is answered at the third edge after its first sample.
       While QACCEPTn is low the ports, PSEL, PENABLE and PREADY are closed.
       An APB transfer completes at the port exactly when it completes at the
       register file, which sees a setup phase first. QACTIVE is high while
       anything arrives or a unit is busy, and the outputs rest in reset.
       Before the proof, a structural check requires that each raw ring
       level (``ring_in_req``, ``ring_out_ack``) reaches exactly one flop of
       kt_power, the first of its synchronizer.
     - abc pdr, unbounded
     - proved
     - 4 s
   * - ``kt_inv_ring_table`` (4 entries)
     - At most four unreturned messages, with ``full`` and ``empty`` right. A
       return whose number is outstanding frees exactly the oldest entry with
       that number, and a stale number frees none. A sync completes only
       after its SYNC has returned and its drain has ended. Every entry,
       sequence number and message to send again agrees with a model of the
       table rules.
     - smtbmc bitwuzla, k-induction depth 2, unbounded
     - proved
     - 9 s
   * - ``kt_ring_link``, any clock ratio, settle of 15
     - ``data_stable``: data stable while req is high.
       ``data_before_req``: data does not change at the edge where req
       rises.
       ``taken_at_most_once``: the watched message is taken at most once.
       ``taken_before_ack``: the watched message, offered after the settle
       time, has been taken when the sender ends its handshake.
       ``ack_of_message``: a handshake that the sender ends was acknowledged
       for its own message and not for another (told apart by the watched
       message's marker), so a cut handshake never acknowledges the next.
     - abc pdr with keep-going, unbounded
     - ``data_stable`` and ``taken_at_most_once`` proved,
       ``taken_before_ack`` and ``ack_of_message`` fail (known issue)
     - 16 s
   * - ``kt_ring_link_bounded``, at most two edges of either clock between
       two edges of the other, settle of 10
     - ``data_before_req`` and the three handshake properties above
     - abc pdr, unbounded
     - proved
     - 55 s
   * - ``kt_ring_link_quarter``, at most four edges of either clock between
       two edges of the other, settle of 16
     - ``data_before_req`` and the three handshake properties above
     - abc pdr, unbounded
     - proved
     - 54 s

The kt_power harness lets the controller move QREQn only as the Q-Channel
allows, that is, lower it in RUN and raise it in STOPPED or DENIED. It judges
the state on the outputs of the previous cycle or of the current one, because
an asynchronous controller can react within the cycle in which an answer
shows, so one wait can follow the last without a cycle between them. PENABLE
comes only with PSEL. The idle and wake-up inputs of the units, the raw
requests and the register bits are free. The harness therefore cannot show
that the instance stays idle while it is stopped. That rests on the closed
ports and on neighbours that raise ``ring_out_ack`` only in answer to req
(see the known issues in the README).

The table harness plays the ring node. The node takes at most one message a
cycle (a new command, a return of its own, the RESET of another node or a
message sent again). It adds a message only below four entries and when
nothing waits to be sent again, and it sends again only what the table offers.
A returning number is never outstanding under the other kind, which the
specification rules out. The drains of kt_inv are a counter: every SYNC added
starts one, arrivals from other nodes can start others, and they end in start
order, any number in a cycle, with at most seven open. For each SYNC the model
counts how many drains must still end, rather than comparing tickets, so the
proof also checks the table's modulo compare of ``drain_done_count``. The
model's own invariants (entries packed from the bottom, flags only on SYNCs,
drains ahead of an entry at most those open) are asserted too, which lets the
induction close at depth 2.

In the link harnesses each node has its own clock, a free input. The proof
flow maps every flip-flop to one of the solver's step that loads only while
the clock input of its node is high (``dv/formal/kt_ring_link_ticks.v``), so
each step is an edge of one clock, of both or of neither, and every ratio and
phase is covered. The phase and marker bits of the data reach the receiver one
sender edge after the rest, as late as the link rule allows. We use this in place of ``multiclock on``, which samples
every flip-flop and clock once more, because with it the bounded proof was
still open after 900 s. Each reset is free and synchronous to its own clock,
and each node counts its own settle as the ring node does, 15 cycles in
``kt_ring_link`` and the least that the ``RING_SETTLE`` rule of *Shootdown
ring and sync protocol*, Links, allows for ``A`` = 0 in the bounded
harnesses (3 * 2 + 4 = 10 and 3 * 4 + 4 = 16). A bound of R edges means that
neither clock is more than R times faster than the other. The receiving node takes an arrival
whenever it likes. One message is watched. It is offered with both nodes out
of reset and settled, and the properties about it hold until either node is
reset again, because a reset may lose a message or let it be taken twice by
design (see *Shootdown ring and sync protocol*, Links). The harnesses model no
metastability beyond the two flops of each synchronizer. No progress is
proved, so a handshake that never ends is not caught.

On this release ``kt_ring_link`` ends with a counterexample, which is listed
in ``dv/formal/known_failures.list`` and does not fail ``make formal``. The
ring link now starts with a null after each reset of the sender and carries a
phase bit, and the settle time is the parameter ``RING_SETTLE`` (15 by
default, which the harness uses). The counterexample below was found with
``multiclock on``. The current flow fails the same two properties, and we have
not compared its trace step by step with this one.

* Stimulus: the sender offers its first null and is reset at its next edge,
  with req high. The receiver's clock is much slower, and its next edge comes
  14 sender cycles later. Its synchronizer still shows req high then, so it
  drops the null and raises ack. The sender leaves its settle time, offers a
  second null with the same phase, and ends that handshake on the late ack.
  The receiver lowers ack, sees the second null's req, drops it as a repeat
  and raises ack again, while the sender offers message B, the watched one.
* Expected: B is taken once, and its handshake ends on an ack raised for B.
* Seen: the sender takes the ack raised for the second null as the ack of B
  and lowers req. B is never taken, so it is lost.

Before the redesign the same harness failed in the same way without the
nulls: the receiver took a message whose handshake a sender reset had cut and
its late ack ended the next message's handshake. The phase bit stops a
second copy, but the sender still cannot tell which handshake an ack
answers, so the settle time must outlast the slower neighbour's late answer.

With the clock ratio bounded the handshake properties hold.
``kt_ring_link_bounded`` proves them at a ratio of up to two with a settle of
10 cycles, and ``kt_ring_link_quarter`` at up to four with 16, the setting of
the top-level testbench. To see how much of the rule the proofs use, we also
ran the bounded harness by hand with other settles (``-G SETTLE_CYCLES``).
At a ratio of up to two it fails at a settle of 5 and is proved at 6, 7, 8, 9
and 15. At up to four it fails at 9 and is proved at 10, 12, 13, 14 and 15.
The harness has no metastability, so the least safe settles it finds (6 and
10) lie R + 2 cycles below the rule for a bound of R, and the rule keeps that
margin for a synchronizer flop that resolves late. The harnesses have no
late-committing receiver, so the term ``A`` of the rule is shown only by the
top-level tests ``ring_clock_late_ack`` and ``ring_clock_late_ack_outside``.
Over seeds 1001 to 1025 of ``make regress``, the ring model printed the late
acks of ``ring_clock_late_ack`` at most 8 cycles after reset, well inside the
settle time of 16, and those of the timed trials of
``ring_clock_late_ack_outside`` 15 to 18 cycles after reset, where all 150
were reported as breaches.

The same properties run in simulation. ``kt_power_sva`` holds the kt_power
properties (``a_accept_from_request`` to ``a_apb_setup_first``, with the older
``a_accept_when_idle``, ``a_one_acknowledge``, ``a_one_change`` and
``a_stopped_closed``), and ``kt_inv_ring_table_sva`` holds the table
properties (``a_four_entries`` to ``a_sync_done_on_complete``). The link's
data check is the sending-link group of ``kt_inv_ring_sva``. The three
handshake properties of the link have no bound checker. They need both ends
of a link in RTL, which only ``tb_ring`` has, and it checks message delivery
in the testbench instead, with node clocks at 1:4 and 3:1 in two of its
runs.

Coverage
--------

Every test run writes Verilator line, branch and cover-point data.
``make coverage`` merges the data of the last ``make test`` and checks three
targets: 90% of the lines and 90% of the branches of the RTL, and every cover
point of the test plan hit. The cover points are the ``cover property``
statements of the bound checkers. Two parts of ``rtl`` are excluded, and no
line or branch of the RTL is excluded on its own.

===================  ======================================================
Excluded             Reason
===================  ======================================================
``rtl/sva``          The bound checkers belong to the testbench, and their
                     cover points are counted as cover points
``rtl/lib/sim``      Behavioural models of the SRAM macro and the clock
                     gate, which the product takes from the ASAP7 library
===================  ======================================================

The stage fails when lines or branches are below 90%, and when the data holds
no run of the top-level testbench, because only ``tb_top`` holds every RTL
module and the unit testbenches alone would give the figures of a part of the
design. A small selection of tests fails it as well. For example, ``make test
TESTS="raster_trace ring_clock_triple tb_fault"`` followed by ``make
coverage`` reached 95.7% of lines, 88.8% of branches and 45 of 66 cover
points. ``build/coverage`` keeps the line and branch data per file
(``line.rtl.info``, ``branch.rtl.info``) and every cover point with its count
(``cover_points.txt``).

``verilator_coverage`` counts a cover point once for every checker instance
path. After a full ``make test`` the points below therefore appear twice,
once under their unit testbench and once under ``tb_top``, and the top-level
tests must hit the second copy as well. The instances of a generate loop,
such as the ring nodes of ``tb_ring`` or the micro-TLBs of the four ports,
share one path with the index ``*``. ``tb_ring`` holds the ring node twice,
as the four nodes of its random runs and as ``u_single``, the node whose ring
the directed cases play, so the ring node's points count twice in
``tb_ring``.

A missed cover point fails the stage unless it is listed in
``dv/tests/known_issues.list`` as ``cover`` followed by the checker, the point
and the reason. The list names no cover point at present. An earlier release
listed a point of the L2 checker this way:

.. code-block:: text

   cover kt_l2tlb_sva.c_clear_queue_full two superpage clears waiting at once ...; ...

An entry excuses a miss of its point in every instance of its checker. It
fails the stage when every instance hits the point, so that the entry must
then be removed, and when the point is no longer in its checker or in the
data.

The translation units carry the cover points below, each in the bound checker
of its unit, and the last column names the unit test that hits it. For
``tb_utlb`` and ``tb_l2tlb`` we ran each test alone to find the tests that hit
a point. ``tb_ptw`` and ``tb_ctx`` have no switch to run one test, so for them
the column names the test written for the case.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - Shows
     - Hit by
   * - ``c_hit_under_miss`` (kt_utlb)
     - A read hits and issues while an older read of another ID
       waits for its L2 answer.
     - ``hit_under_miss`` of ``tb_utlb``
   * - ``c_hit_behind_own_miss`` (kt_utlb)
     - A read hits but is queued behind an older miss of its own
       ID.
     - ``hit_under_miss`` of ``tb_utlb``
   * - ``c_join_in_fill_cycle`` (kt_utlb)
     - A miss meets its pending page in the cycle the L2 answer
       arrives and takes that answer.
     - ``dr02_same_cycle`` of ``tb_utlb``
   * - ``c_masked_match`` (kt_utlb)
     - A request is accepted in the cycle an entry matching its
       page is written, so that entry is masked out of its match.
     - ``dr02_same_cycle`` of ``tb_utlb``
   * - ``c_write_passes`` (kt_utlb)
     - A write hits and issues past an older write still in
       translation, because the W buffer holds the beats of both.
     - ``dr01_wbuf``, ``dr02_same_cycle`` of ``tb_utlb``
   * - ``c_write_held_by_wbuf`` (kt_utlb)
     - A write hits with its ID free but is queued, because the W
       buffer cannot hold its beats beside those of the older
       pending writes.
     - ``dr01_wbuf`` of ``tb_utlb``
   * - ``c_prefetch_issued`` (kt_utlb)
     - The L2 takes a next-page prefetch.
     - ``prefetch`` of ``tb_utlb``
   * - ``c_prefetch_used`` (kt_utlb)
     - A request hits an entry that a prefetch fill installed.
     - ``prefetch`` of ``tb_utlb``
   * - ``c_error_burst_held`` (kt_utlb)
     - The error burst of a faulted read waits while a downstream
       read burst is open.
     - ``dr10_interleave`` of ``tb_utlb``
   * - ``c_error_burst_forced`` (kt_utlb)
     - The error burst starts at a beat boundary with a downstream
       burst still open, once the interleaving has lasted 16
       cycles.
     - ``dr10_interleave`` of ``tb_utlb``
   * - ``c_super_hit_sram_read`` (kt_l2tlb)
     - A lookup hits a superpage entry while the SRAM read that started
       before the search runs.
     - ``superpage_sram_read`` of ``tb_l2tlb``
   * - ``c_demand_over_prefetch`` (kt_l2tlb)
     - A demand lookup is granted while a prefetch lookup waits.
     - ``round_robin`` of ``tb_l2tlb``
   * - ``c_install_aged`` (kt_l2tlb)
     - An install is granted over a waiting demand lookup, which
       only the age limit allows.
     - ``age_limit`` of ``tb_l2tlb``
   * - ``c_inv_aged`` (kt_l2tlb)
     - An address invalidation read is granted over a waiting
       demand lookup.
     - ``inv_aged`` of ``tb_l2tlb``, and the top-level random tests
   * - ``c_prefetch_aged`` (kt_l2tlb)
     - A prefetch lookup that has waited the age limit is granted over a
       waiting demand lookup.
     - ``prefetch_age`` of ``tb_l2tlb``
   * - ``c_search_in_clear`` (kt_l2tlb)
     - A lookup or install searches the superpage array in the cycle in
       which the clear of the apply in its entry cycle runs.
     - ``apply_hit_latency``, ``random`` of ``tb_l2tlb``
   * - ``c_clear_pair`` (kt_l2tlb)
     - A superpage clear runs in the cycle of the next clearing apply.
     - ``apply_hit_latency`` of ``tb_l2tlb``
   * - ``c_flash_read`` (kt_l2tlb)
     - A lookup that entered in the cycle of an apply reads its set while
       the flash clear of its own context lands.
     - ``random``, ``reset_traffic`` of ``tb_l2tlb``
   * - ``c_tag_reused`` (kt_l2tlb)
     - A context tag that is bound to another context is allocated
       again.
     - ``context_reuse`` of ``tb_l2tlb``
   * - ``c_splintered_flash`` (kt_l2tlb)
     - An address invalidation in a context marked as holding
       splintered entries becomes a flash clear of that context.
     - ``splinter_invalidate`` of ``tb_l2tlb``
   * - ``c_stale_answer_dropped`` (kt_l2tlb)
     - A stale walk answer without a fault goes to its requesters
       and is written nowhere.
     - ``stale_answer`` of ``tb_l2tlb``
   * - ``c_all_slots_walking`` (kt_ptw)
     - All eight walk slots are busy.
     - ``concurrent8`` of ``tb_ptw``
   * - ``c_walk_attach`` (kt_ptw)
     - A new miss attaches to a walk in flight.
     - ``merge`` of ``tb_ptw``
   * - ``c_speculative_fault_silent`` (kt_ptw)
     - A prefetch walk with no demand requester ends in a fault,
       which writes no record.
     - ``spec_fault_silent`` of ``tb_ptw``
   * - ``c_stale_leaf_answered`` (kt_ptw)
     - A walk marked stale answers its requesters with a leaf.
     - ``inv_stale`` of ``tb_ptw``
   * - ``c_cold_nested_walk`` (kt_ptw)
     - A walk ends with a leaf after 15 table reads.
     - ``cold_nested_15`` of ``tb_ptw``
   * - ``c_s1_pointer_hit`` (kt_pwc)
     - A stage-1 lookup hits a pointer to a level-0 table.
     - ``pwc_hits`` of ``tb_ptw``
   * - ``c_s1_upper_hit`` (kt_pwc)
     - A stage-1 lookup hits only a pointer to a level-1 table.
     - ``pwc_hits`` of ``tb_ptw``
   * - ``c_s2_leaf_hit`` (kt_pwc)
     - A stage-2 lookup hits a leaf.
     - ``pwc_hits`` of ``tb_ptw``
   * - ``c_replace`` (kt_ctx)
     - A descriptor answer replaces another stream in a full table.
     - ``ctx_replacement`` of ``tb_ctx``
   * - ``c_world_refused`` (kt_ctx)
     - A miss is answered as not permitted without a read, because
       its world is off or the stream lies past the table.
     - ``ctx_no_read_denied`` of ``tb_ctx``
   * - ``c_stream_not_permitted`` (kt_ctx)
     - A descriptor read returns a set with V clear for its world.
     - ``ctx_not_permitted_cached`` of ``tb_ctx``

Under ``tb_top``, ``c_clear_pair`` needs two clearing applies in
consecutive cycles, which ``inv_super_clear_pair`` makes.

The random runs of ``tb_ring`` hit the points of ``kt_inv_ring`` in the
four-node ring, and the directed cases below hit them in ``u_single``. They
take their expected messages from the messages that the testbench sent and
from the ring rules of the specification.

.. list-table::
   :header-rows: 1
   :widths: 25 50 25

   * - Cover point (kt_inv_ring)
     - Case and its checks
     - Case of ``tb_ring``
   * - ``c_table_full``
     - Five INVs are written. Four go out with the numbers 0 to 3, nothing
       goes out while none has returned, and the fifth goes out as number 4
       once INV 0 returns.
     - ``ring_own_table_full``
   * - ``c_resend_after_reset``
     - The RESET of node 2 arrives with INVs 0 and 1 unreturned. It is
       forwarded, and both INVs go out again in order and unchanged.
     - ``ring_resend_on_foreign_reset``
   * - ``c_buffer_full``
     - ring_out is held while other nodes' INVs arrive. The node takes at
       least two and then holds ring_in, and once ring_out moves every INV
       is forwarded unchanged and in order and handed to kt_inv once.
     - ``ring_buffer_full``
   * - ``c_arrival_held``
     - The kt_inv model takes an arrival in 15% of the cycles. Six INVs of
       node 3 are forwarded unchanged and in order and handed over once each.
     - ``ring_handover_held``

In the instance under ``tb_top``, ``c_older_reset_dropped`` needs an own
RESET of an older generation that returns after a second reset of the
instance, which ``ring_older_reset`` makes, and ``c_command_yields`` needs a
hungry neighbour. The model nodes of ``ring_model_hungry`` follow
``turn_rule``, so they become hungry and the instance must yield to them.

``make coverage`` after a full ``make test`` of this release (248 passed, 0
failed, with the five listed failures) reported 134 of 134 cover points in
every instance, 99.9% of lines (1,564 of 1,566) and 96.7% of branches (4,796
of 4,960). ``c_clear_queue_full`` was hit in 5 cycles under ``tb_top``, all of
them in ``inv_super_clear_pair``.

Mutants
-------

``dv/mutants/mutants.tsv`` lists one-line faults drawn by
``dv/mutants/draw.sh`` with ``shuf`` from a fixed seed per unit, half on
control lines, each with the test that must catch it. These are deliberate
test bugs: ``make mutants`` applies each one to its own copy of the sources
under ``build/mutants`` and runs its test there, and never changes the
product. A mutant is killed when its test fails, including by the cycle
watchdog. A build error or a wall-clock time-out is not a kill.

Each row names its line by number and by its old text. The script takes the
numbered line while it still holds that text, and otherwise the one line of
the file that does, so a row follows its line when edits move it. A text that
is gone or found twice makes the row ``line gone``. A few rows can be rerun
on their own, for example ``bash dv/mutants/run.sh m01 m08``.

The catching tests build and run together on an unmutated copy first, as
the baseline, and then four rows run at a time (``MUTANT_PARALLEL``). The
copies share one ccache directory under ``build/mutants``, so a copy takes
the objects of the Verilator runtime library and of any generated file that
its mutant left unchanged from the cache. Every row of the report ends with
its wall time. For example, ``JOBS=2 bash dv/mutants/run.sh m19 m20`` on a
shared 8-core machine at a load of about 35 built the baseline ``tb_regs`` in
354 s and each mutated copy in 55 s, because each copy compiled one of its 23
files anew and took the rest from the cache.

Some faults cannot change what a module does. A survivor with a config in
``dv/mutants/equivalence`` is handed to ``dv/mutants/prove.sh``, which writes
the mutated copy of the file under ``build/equivalence`` and runs eqy on it
against the unmutated module. The row counts as equivalent only when eqy
proves every partition. An unfinished or failed proof, or a machine without
eqy, leaves the row a survivor. For example, m03 starts the
pending-page search of ``kt_utlb_pages`` two slots past the end of the slot
vector. The extra passes can only set result bits that do not exist, so the
search returns the same slot. m17 does the same to the descriptor slot search
of kt_ctx, where the extra passes read mask bits that do not exist. Yosys
turns each such read into an unknown value, and eqy lets it take any value in
the mutated design. The search is used only with a nonzero mask, and the
lowest set bit decides the result whatever the extra passes chose, so the
proof completes. read_slang takes no top module with interface ports, so
``kt_ctx_flat.sv`` opens the interfaces of kt_ctx into plain ports for this
proof, and the config gives each signal one partition rather than one per
bit to keep the partitioner fast. A survivor that is neither killed nor proved is listed with
its reason in ``dv/mutants/known_survivors.txt``, and at most two are waived
with a reason in ``dv/mutants/waivers.txt``.

The last full run of ``make mutants`` (``JOBS=3``) gave the following.

=====================  =====  ===========================
Verdict                Rows   Rows by id
=====================  =====  ===========================
Killed by its test     26     All others
Proved equivalent      2      m03, m17
Waived                 2      m10, m12
Open survivors         0
=====================  =====  ===========================

That run predates the rewrite of the walk caches, where the line of m11 was
rewritten. m11 therefore left the table, and m31 was drawn in its place from
the same unit and class with ``draw.sh --replace``. ``tb_ptw`` killed m31.

The shared entry search of the micro-TLB removed the line of m02, which left
the table in the same way, and m32 was drawn in its place. In the first CI
run after the draw m32 survived (the pending flag of a waiting page slot set
to zero), because no case checked the epoch count of a prefetch that waits
for the L2 with no client transaction open. The prefetch case of ``tb_utlb``
now checks it and fails with m32 applied by hand to a copy. Every other row
of that run kept its verdict.

Continuous integration
----------------------

``make ci`` is the command that ``.ci/run`` runs. Its stages run side by
side, and each writes its log to ``build/ci``. The test build starts at once,
because every test waits for it. Lint, elaboration and the proofs run beside
it at a lower priority, the proofs in parallel, and the mutants run at the
lowest priority for as long as they need. Coverage starts when the tests are
done. A stage that fails does not stop the others. At the end the logs are
printed in the order lint, elaboration, proofs, mutants and coverage, then the
wall and CPU seconds of each stage, and then the test log, so that the test
summary closes the output. The CPU seconds show how much of a shared machine
each stage needs, which the wall times of stages that run side by side do not.

The testbenches are compiled at Verilator's default of ``-Os``. We tried
``-O2`` on ``tb_ring`` (``make test-build TESTS=tb_ring JOBS=2 OPT_FAST=-O2``
against the same build without ``OPT_FAST``) on a shared machine. The build
took 238 s of CPU against 138 s, and two runs of the testbench took 4.4 and
5.6 s of CPU against 4.6 and 4.9 s, so ``-O2`` bought no speed that the
noise would show and we kept ``-Os``. The top-level testbench has not been
compared.
