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

Each random test also runs as ``<name>_gated`` with every ``CLOCK_GATE`` bit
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

The reset and Q-Channel tests are these.

=========================  =================================================
Test                       Stimulus and checks
=========================  =================================================
``reset_instance_all``     Reset with traffic on all four ports, walks out,
                           commands queued and ring traffic held. Client AR
                           and AW on every port, APB and a ring message are
                           offered in the first cycle after reset. The
                           message is acknowledged and discarded, every
                           register reads its reset value and each stream
                           reads its descriptor and leaf PTE again
``reset_neighbour_links``  Ring neighbours reset in each phase of a
                           handshake on ring_in and on ring_out under
                           traffic, commands and syncs
``qch_idle_stop``          Accept when idle, then each kind of request alone
                           and all together wait at the closed ports and
                           complete after the exit
``qch_wake_ring_ack``      A raw ring_out_ack alone raises QACTIVE while
                           stopped
``qch_deny_disabled``      Deny with ``ACCEPT_ENABLE`` clear, traffic while
                           denied, and a reset in STOPPED with QREQn held low
``qch_deny_busy``          Deny with a transaction downstream, a walk, a
                           prefetch walk alone, queued commands, and PSEL in
                           the answering cycle
``qch_deny_fault_record``  Deny with a fault record waiting for its write
``qch_ring_in_flight``     Requests at every point of a handshake on each
                           ring link
``qch_ring_wake``          A ring request that rises in each cycle around the
                           accept and one that arrives while stopped
``qch_random``             Entry and exit at random times under traffic,
                           commands, syncs and ring traffic
=========================  =================================================

The testbench never stops ``clk`` while the instance is stopped, so QACTIVE
is checked with the clock running.

The hardest units also have testbenches of their own in ``dv/unit``. Every
testbench runs with its bound checkers (``rtl/sva``) on, from random initial
state, and has a cycle watchdog.

``make test`` builds each testbench once and runs the unit testbenches and
every line of ``dv/tests/tests.list`` in parallel. A test that fails for a
known design fault is listed in ``dv/tests/known_issues.list`` with its
reason and is reported but not counted.

Formal proofs
-------------

``make formal`` runs each SymbiYosys job in ``dv/formal``. A harness holds the
unit at a small size, constrains only the handshakes of its environment, and
states each property as an immediate assertion. The same properties are
written as concurrent assertions in the unit's bound checker, so they are also
checked in every simulation.

=================  ==================================================  ==================
Unit               Properties                                          Proof
=================  ==================================================  ==================
kt_fifo (4 x 2)    Nothing lost or duplicated, order kept, count,       Unbounded, abc pdr
                   ready and valid consistent with the contents
kt_l2tlb_arb       At most one grant per cycle, grants only to          Unbounded, abc pdr
                   requesters, demand ahead of prefetch, a demand
                   lookup granted within 8 cycles, an install or
                   invalidation read within the age limit plus 2
=================  ==================================================  ==================

The FIFO harness pushes two marked words in order among unmarked ones and
checks that they leave once each, in order, and that neither is lost while
the FIFO is empty.

Coverage
--------

Every test run writes Verilator line, branch and cover-point data, and
``make coverage`` merges the data of the last ``make test`` and reports the
shipped RTL only (``rtl`` without the bound checkers and macro models). The
aim is 90% of lines and of branches. The cover points of the test plan are the
``cover property`` statements of the bound checkers.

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
