Keene-TLB architecture
======================

Keene-TLB sits between four AXI4 clients and the interconnect and turns every
client address into a physical address. Each client port has its own
micro-TLB, so the common case (a hit) costs two cycles and never leaves the
port. Misses go to a shared L2 TLB, and L2 misses go to a walker that runs up
to eight nested Sv39-over-Sv39x4 walks at once through the table port. Four
instances in the SoC behave as one TLB because they pass every invalidation
and sync around a shootdown ring.

.. code-block:: text

    client 0..3 ──AXI4──> kt_utlb[0..3] ──AXI4──> downstream 0..3
                             │   ▲
                miss, prefetch   fill
                             ▼   │
       kt_ctx <────────> kt_l2tlb <────> kt_ptw ── kt_pwc
      (descriptors)          ▲              │
                             │              ▼
    APB4 ──> kt_regs ──> kt_inv       table port (AXI4, 64-bit) <── kt_fault
                         ▲    │
               ring in ──┘    └──> ring out

Units
-----

=========  =====  ===========================================================
Unit       Count  Job
=========  =====  ===========================================================
kt_utlb    4      Client port: 32-entry micro-TLB, pending queue, prefetch,
                  W hold buffer, per-ID order and error responses
kt_ctx     1      16-entry stream descriptor cache, a secure and a normal set
                  per entry
kt_l2tlb   1      1,024-entry 4-way L2 in two SRAM banks, 64 superpage
                  entries in flops, context table, answer bus to the ports
kt_ptw     1      Eight walk slots on one pipeline, descriptor fetches, read
                  side of the table port
kt_pwc     1      32-entry stage-1 pointer cache, 64-entry stage-2 leaf cache
kt_regs    1      APB4 register banks selected by PPROT[1]
kt_inv     1      Command queues, flush slots, invalidation broadcast, epochs
                  and drains, and the ring node kt_inv_ring
kt_fault   1      Fault queues in memory and interrupts
kt_power   1      Q-Channel and the clock gates of the ports, L2, walker and
                  fault writer
=========  =====  ===========================================================

Units talk through SystemVerilog interfaces (``kt_*_if``) whose payload types
live in ``kt_pkg``. The top, ``kt_top``, has flat ports only. Besides the
connections it holds only the Q-Channel masks of the port handshakes and the
wake-up terms of the clock gates (see Power). The RAM, clock gate and synchronizer sit behind the wrappers
``kt_ram_sp``, ``kt_clock_gate`` and ``kt_sync``. In synthesis and layout
``kt_clock_gate`` is the ASAP7 integrated clock-gating cell
``ICGx1_ASAP7_75t_R``, so that clock-tree synthesis balances the gated clocks
and timing checks each enable as a clock-gating check. Simulation uses a
behavioural latch and AND gate of the same function instead. The file list
selects which one is built: ``rtl/kt.f`` for synthesis, lint and elaboration,
``rtl/kt_sim.f`` for the testbenches.

What gets cached
----------------

Everything we cache is a *combined* entry from a client page to a physical
page. It carries its context (world, stage enables, VMID and ASID) and the
smaller of its two stage page sizes. For example, a 1 GiB stage-1 page
mapped onto 4 KiB stage-2 pages caches as many 4 KiB entries, each of which
remembers that its stage-1 page was 1 GiB. The permissions are ANDed across
the stages (R, W, X, D), and U comes from stage 1.

A global entry skips only the ASID compare. The world, the stage enables and
the VMID are always compared, because the entry holds a stage-2 result that
belongs to one guest, and because a stream without stage 1 must never pick up
a stage-1 result made for another stream of the same guest.

When a request fails its permission or D check on a cached entry, we don't
try to work out the cause from the combined bits. The request sends its own
L2 request marked ``no_merge``, the walker rewalks the page for that one
access and reports the exact cause, stage and guest address.

Micro-TLB hit path
------------------

The client handshake is cycle 0. In that cycle we match the stream ID against
the 16 descriptor tags from kt_ctx, pick the world's set with AxPROT[1], and
compare the page number against the 32 entries at each page size. The set
and the match vector are registered with the request. In cycle 1 we compare
the context, select the hit, check the permissions and the same-ID order and
load the downstream register, so the request is valid downstream in cycle 2.
The AR and AW channels have their own match logic into the shared entries,
so a port translates one read and one write per cycle.

A slot that is written in some cycle is masked out of every match computed
before the write. Without this, a request that matched entry 7 in cycle 0
could read the PPN of a different page that was filled into entry 7 at the
end of cycle 0.

Besides the two lookup ports, each entry has one search comparator. It
serves the flash clear of an invalidation, the overlap check of an install
and the prefetch probe, in that order, one of them per cycle. A fill that
arrives in the cycle of an apply is therefore not installed, although the
requests waiting for it still take its answer, and a prefetch waits for the
probe while an apply or a fill has the comparators. A hit reads out only the
PPN, page size and permissions of its entry. The next-page prefetch takes its
page number from the request, which under the entry's page size is the same
page.

Misses
------

A request that misses, or that has an older request of its own ID still
waiting, goes into the port's pending queue. Hits of other IDs go past it.
Requests to the same page share one L2 request, identified by a pending-page
tag (eight per port). The L2 answers every accepted request exactly once on
the port's fill bus, with no backpressure. A fill either installs a combined
entry (and releases the waiting requests in arrival order per ID, ahead of new
hits) or carries a fault that holds for every access to the page.

Each direction has its own queue of eight entries. An entry keeps the AXI
fields of the request, the descriptor set that a later L2 request needs, its
pending-page tag, its W beat positions (writes only) and a few state bits. The
address field holds the client address until the request is translated and
the physical address after that, so a translated request needs no second
address. The queue works out what a fill or an arriving descriptor set means
once (the fault and permission outcome for each AxPROT value), and every entry
with the matching tag or stream takes that outcome. The picks for issue,
error, fault record, L2 retry and descriptor ask each read only the fields
their consumer uses.

A pending page that is marked stale, because an invalidation of its world was
applied after its first lookup, sends its L2 request with ``stale`` set, also
when the mark arrives while the request waits for the L2 to take it. We need
this because the page may carry a descriptor set from before the invalidation
(after ``INV_STREAM``, for example, an old table root). The L2 treats such a
lookup as stale from its start, so it installs nothing that the lookup's walk
returns and answers every port on that walk with a stale fill. A lookup that
is stale when the walker accepts its walk request also hands the mark to the
walker, which then starts the walk stale, so the old roots fill no walk cache.

A request marked ``no_merge`` is not looked up in the L2. Its page is cached
with the very entry that just failed the access check, so the L2 sends it
straight to the walker, and its answer replaces the cached entry when it is
installed.

The L2 pipeline runs as follows, counting from the client handshake:

=====  =========================================================
Cycle  Step
=====  =========================================================
1      Port misses and registers the L2 request
2      L2 round-robin arbitration (demand ahead of prefetch),
       context tag, SRAM address and enable
3      Superpage compare, SRAM read of the four ways, way compare,
       answer into the fill flop
4      Fill flop drives the port's fill bus, port loads its
       downstream register
5      Request valid downstream
=====  =========================================================

An L2 hit alone therefore adds five cycles. The pipeline takes one operation
a cycle, so each lookup, install or invalidation set read granted ahead of a
hit adds one more cycle, and an SRAM install in the hit's bank adds two
(the install writes in cycle 3, the cycle in which the next operation's read
would start). The budget of eight holds while these add at most three cycles.
Four ports that miss in one cycle are granted in cycles 2 to 5, so the last
of them is valid downstream in cycle 8, and an invalidation applying while
they wait adds nothing, because it takes no cycle of the pipeline.
``l2_hit_four_ports`` of ``make test`` measures both. A read and a write miss
on each of the four ports in one cycle are eight lookups, and the last of
them is granted in cycle 9 and misses the budget (see the known issues). No
lookup enters while the misses waiting for the walker and the lookup in the
match stage fill the four-entry miss queue.

The SRAM read starts in the arbitration cycle, before the superpage compare,
because a compare of the granted request against 64 entries after the grant
would not leave time for the SRAM's address setup. A lookup that hits a
superpage therefore still enables one bank. The read is skipped for a lookup
whose context has no tag in the context table (it can have no SRAM entry)
and for a ``no_merge`` request, so the SRAM is still enabled only on a
micro-TLB miss, a prefetch, an install or an address invalidation, never on
a micro-TLB hit. On the raster decode trace this stays far under the budget
of 0.05 enables per translation (see the README).

The arbiter grants one operation per cycle. Demand lookups of the four ports
are served round-robin, and invalidation set reads, installs and prefetch
lookups take the cycles without one, in that order. Each of these three has
an age limit of four cycles (``AGE_LIMIT``), after which it goes ahead of the
demand lookups. Without it a prefetch could wait for as long as the other
ports kept the L2 busy, and a sync would wait with it, because the prefetch
counts against the epoch of its start.

The age limit also bounds what the aged grants can add to an L2 hit. After a
grant a source must wait four more cycles to age again, and the arbiter makes
at most two aged grants in a row while a demand lookup waits. A demand lookup
that meets no other demand lookup therefore waits at most two cycles and is
valid downstream by cycle 7. The proof ``kt_l2tlb_arb`` of ``make formal``
gives these bounds on the wait in the arbiter:

=====================================================  ==================
Request                                                Wait, cycles
=====================================================  ==================
Demand lookup with no other demand lookup              at most 2
Demand lookup with all four ports waiting              at most 9
Install or invalidation set read                       at most 6
Prefetch lookup                                        at most 31
=====================================================  ==================

For example, with demand lookups on three ports in every cycle, a prefetch of
the fourth port enters after four cycles (``prefetch_age`` of ``make test
TESTS=tb_l2tlb``).

The superpage array has two comparators per entry, one for the match-stage
search and one for invalidation clears. Every command except the stream and
sync commands can clear superpage entries. The apply arrives late in its
cycle, so the array registers the command and clears in the next cycle. A
lookup that enters in the cycle of the apply is searched in that next cycle,
before the clear lands, and the apply marks it stale if it is of the
command's world. Every later lookup sees the cleared array. An install in the
clear cycle comes from a walk that the apply made stale when it is of the
command's world, so it writes nothing the clear should have removed.

The test ``apply_hit_latency`` of ``make test TESTS=tb_l2tlb`` measures the
downstream cycle against the budget of 8, sweeping the applies over every
cycle from 4 cycles before the request to 4 cycles after it. The commands are
an address invalidation of another page of the request's world, a stream
invalidation and a world flush of the other world, and the worst of the three
is given.

============================================  =========  =====  ===========
Invalidation applies                          Superpage  4 KiB  Second of a
                                              hit        hit    port's pair
============================================  =========  =====  ===========
None                                          5          5      6
One                                           5          5      6
Two, two cycles apart                         5          5      6
Every other cycle                             5          5      6
Stream command in every cycle                 5          5      6
World flush in every cycle, 200 cycles        5          5      6
============================================  =========  =====  ===========

Two applies in consecutive cycles do occur at the top. A flush applies two
cycles after its APB write, and a ring arrival that waited in the cycle that
chose the flush applies in the cycle after it. The two clears then run in
consecutive cycles. ``inv_super_clear_pair`` of ``make test`` reaches this
with normal flushes written back to back and a flooded ring, and checks the
reads after the syncs.

The L2 keeps a valid bit and a 4-bit context tag of every SRAM entry in
flops. A 16-entry context table maps a full context to its tag, which makes
invalidation by world, VMID or ASID a flash clear. An entry belongs to the
world of its tag's context, so a world flush is a flash clear of the world's
tags. The global bit that an address invalidation needs comes with the SRAM
word in the match stage. A global page read through two ASIDs has a copy under
each context's tag, so an ASID command also clears every context of its VMID
that has held a global entry since its last flash clear. Walks carry the full
context and look the tag up only when they install, so a walk that outlives
its context's tag cannot install under a tag that now belongs to someone
else.

A flash clear reaches the valid bits at the end of the cycle after the one
that decides it (an apply, or the allocation of a reused tag). This keeps the
context table's compare out of the paths into the 1,024 valid flops. A lookup
that enters in the cycle of an apply therefore reads its set before the flash
clear lands, and searches the superpage array before that apply's clear. Every
context that the apply clears is of the command's world, and the apply marks
a lookup of that world stale as it enters. Its answer goes to its requests and
is installed nowhere, as for any lookup already in flight at an apply. After
an allocation the match stage holds the install that took the tag, so no
lookup reads a set with a reused tag before its flash clear lands. The
install writes its own entry in that cycle, and the write wins over the
flash clear. Only the match stage carries a tag, so even the two-entry table
of the gate-level build always has one to allocate.

The request valids of the ports arrive late in the arbitration cycle, so
nothing after the grant may wait for a context compare. The context table
compares the context of every port's request and of the install at the head
of the install queue while the arbiter decides, and the grant only selects one
of these results. The tag for an allocation is chosen from flop state alone,
so a granted install only enables the write. The apply also arrives late, and
it enters the stale marks of the fill and of the walk request in their last
gate.

Area
~~~~

Most of the L2's area is flop state and searches that must run in parallel.
Figures are ASAP7 cells from ``make synth SYNTH_TOP=kt_l2tlb``, which keeps
the metadata, the superpage array and the context table as modules of their
own. The total counts each way macro as one cell. The unit meets 425 MHz
with a worst slack of +63.3 ps at the output of the fill stale mark, and
+911.3 ps from flop to flop.

================  =======  =======  ======  ==========================================
Module            Before   After    Flops   Contents
================  =======  =======  ======  ==========================================
kt_l2tlb_meta     76,934   65,697   5,888   Valid bits and context tags of 1,024
                                            entries, 256 pseudo-LRU sets, set read,
                                            flash clear
kt_l2tlb_super    40,180   26,795   5,495   64 superpage entries, one comparator per
                                            entry, hit select, replacement
kt_l2tlb_ctx      4,368    4,347    596     16 contexts, lookup and scope compare,
                                            tag choice
kt_l2tlb (own)    12,489   10,153   1,898   Request table, miss and install queues,
                                            arbiter, pipeline and fill registers
Total             133,979  107,000  13,877  Area 20,228 µm² before, 16,477 µm² after,
                                            the eight macros (2,752 µm²) included
================  =======  =======  ======  ==========================================

The shorter pipeline with the clear comparators of the superpage array was
synthesized with ``make synth SYNTH_TOP=kt_l2tlb`` against the budgets of the
release before. The unit grew from 108,858 to 114,207 cells (kt_l2tlb_super
from 27,209 to 31,316, kt_l2tlb_meta 64,778, kt_l2tlb_ctx 8,232 and the
L2's own logic 9,873), with 13,597 flops. It meets 425 MHz with +447.3 ps at
the fill's stale mark, +1,070.6 ps from the port request valids through the
grant to the SRAM address, and +946.6 ps from flop to flop. The table above
gives the figures of the area cut and is not rerun.

The context table compares five contexts in every cycle (one per port and
the install). In the same unit run kt_l2tlb_ctx has 8,345 cells and the
unit 108,858, against the figures of the area cut in the table.

The match stage reads only the set it needs, 23 bits through a 256-way
select. Entries hold no world or global bit, because the tag's context holds
the world and the SRAM word holds the global bit. The install, the address
clear and the replacement update share one set decoder, and the tree bits of
a set load their new values without a read of the old ones.

Superpage entries neither store nor compare the low nine page bits, which
never matter for a 2 MiB or 1 GiB entry. A hit reads only the PPN, sizes,
permissions and global bit, and answers with the lookup's own context and
page. A global entry hit from another ASID therefore answers with
the lookup's ASID, which no consumer compares for a global entry.

The "Before" column is the L2 whose match stage reads a group of eight sets
(216 bits through a 128-way select), whose entries each hold a world and a
global bit with a second flash clear by world, and whose superpage entries
store the low page bits and compare against the lookup and each
invalidation separately.

What is left is storage and required parallel search. Each of the 5,888
metadata flops needs its own next-state logic, at least a load select,
because the ASAP7 library has no flop with an enable, and each of the 1,024 valid bits needs a 16-way select of the flash
vector by its tag, so that a flash clear reaches every entry in one cycle.
The set read and the buffer trees that fan the flash vector and the update
index out to 1,024 entries take most of the remaining cells. The superpage
array holds 5,248 entry bits with their load selects, 64 comparators of 53
bits and the one-hot hit select. Cutting further would mean fewer or
narrower entries, or a flash clear that takes more than one cycle.

Write data
----------

W beats enter a 16-beat buffer in client order. Beat positions are counted
from reset, so every write knows its beat range from the AW lengths before it,
whether its beats have arrived or not. A write that goes downstream joins the
W order queue, and the buffer sends the beats of the write at the head of that
queue, from the middle of the buffer if that write passed an older one. A
faulted write takes its turn in the same queue and its beats are dropped.

Which writes may pass an older one that still waits for its translation is
given in *Keene-TLB interface specification*, Ordering and outcomes. A burst
longer than the buffer issues in order and streams through.

The order queue holds 16 writes, twice the pending queue, because W can trail
AW by more than eight writes. For example, on the raster trace a write of
four beats arrives every four cycles, which keeps W busy in every cycle. Once
a miss has held a full pending queue, the eight writes it releases go
downstream together, their beats follow at one per cycle, and the gap stays
until the client pauses. Each new write hit still goes downstream in cycle 2
meanwhile. A write that finds the order queue full waits in the pending queue,
so W holds back a hit only when the order queue is full. The write whose
last beat waits in the output register has already left the queue, so at
most 17 writes are downstream ahead of their data.

Micro-TLB area
~~~~~~~~~~~~~~

A port is mostly held state and the logic that loads and searches it.
Figures are ASAP7 cells from ``make synth SYNTH_TOP=kt_utlb``, which keeps
the submodules of one port as modules of their own. "Before" is the port
with a search comparator per entry for each of invalidation, install overlap
and prefetch probe, and with a full 100-bit hit select on each lookup port.
"After" is the port with the shared search port and the narrow hit select
described under the hit path. The port meets 425 MHz in both runs, with a
worst slack of +87.9 ps before and +154.9 ps after.

==================  =======  =======  ======  ================================
Module              Before   After    Flops   Contents
==================  =======  =======  ======  ================================
kt_utlb_entries     33,321   23,536   3,302   32 entries, two lookup ports,
                                              one search port
kt_utlb_wbuf        16,632   15,522   3,058   16-beat W hold buffer and the
                                              W order queue
kt_utlb_pages       15,003   14,347   1,796   8 pending pages, their L2
                                              requests and answers
kt_utlb_queue (W)   13,183   13,218   1,912   Write pending queue and picks
kt_utlb_queue (R)   10,798   10,234   1,608   Read pending queue and picks
kt_utlb_pipe (W)    10,787   10,780     719   Write lookup stages, counters,
                                              downstream register
kt_utlb_pipe (R)    10,281   10,152     683   Read lookup stages, counters,
                                              downstream register
kt_utlb_resp         2,185    2,139     481   Responses and their buffers
Port glue            1,133    1,133     186   Descriptor asks, fault record
Total               113,323  101,061  13,745
==================  =======  =======  ======  ================================

The cut is in the entries. The shared search comparator leaves three page
compares (two lookups and the search) and three context compares per entry,
and the hit select reads 35 bits of an entry instead of 100. Both show in
the comparator cells, 5,736 XNOR and XOR cells after against 9,882 before.
The read queue and read pipe of the "After" port hold no W beat positions.
The W buffer has the same RTL in both runs and differs by 1,110 cells, so
differences of that size in one module come from the mapping and not from
the design.

What is left is mostly storage and parallel search that the features need.
The port holds 13,745 flops. An ASAP7 flop has no enable, so each held bit
also needs a load select of about two gates, which puts flops and their
selects at an estimated 40% of the port. The W buffer alone holds 2,320 bits
of data, strobes and last flags, below the 4,096 bits from which an array
goes into a RAM, so it stays in flops. The entries keep two lookup ports,
so that a read and a write translate in every cycle, and each lookup port
compares every entry's page and context. The six picks of each
pending queue already carry only the fields that their consumers read,
because synthesis drops the rest, and each pipe selects a 95-bit descriptor
set from the 16 descriptor tags in cycle 0. A much smaller port would need a
different structure, such as clock gating of whole rows of held state in
place of per-bit load selects, or a small context table so that entries hold
a context number instead of a 33-bit context.

Walks
-----

kt_ptw holds eight walk slots that share one pipeline: each cycle one slot can
look up the walk caches, check a returned PTE or issue a read. Each slot owns
one ARID, so up to eight reads are outstanding and their data may return in
any order. A cold nested walk reads 15 PTEs. The stage-1 pointer cache holds
the physical address of the next stage-1 table, and the stage-2 leaf cache
maps guest pages to physical pages, so a walk next to a recent one usually
needs a single read.

A miss to a page and context that a live walk already serves attaches to
that walk instead of starting another, unless that walk is stale. A walk started by a prefetch is
speculative: if it faults with no demand request attached, the fault is
returned to the L2 (so the prefetch's tag gets its answer) but nothing is
recorded.

Descriptor fetches do not use walk slots. The walker has four fetch slots of
its own, each reading one descriptor as a single four-beat read under ARIDs 8
to 11, and fetch reads take turns with walk reads for the AR register. kt_ctx
merges misses of one stream and world into one of its eight fetch trackers
and tags the fetch with the tracker's number, so answers can come back in any
order. A tracker that an invalidation has made stale takes no new misses, and
a later miss of its stream starts a second fetch beside it.

The answer of a stale tracker reaches the ports with ``stale`` set and the
epoch of its fetch, and it is not cached. A port keeps one ask per stream and
world, and an apply of the world drops these asks, so a request that misses
after the apply asks again and waits for the new fetch. A stale answer serves
only the waiting requests that are themselves marked stale and that arrived
in the epoch of the fetch. They keep the mark, so their L2 requests carry it.
A request that arrived in the other epoch could outlive the sync that waits
for the fetch, so it asks again, as does any other request that lets a stale
answer go by. A request in its first two cycles never takes a stale answer.

While a walk answer waits for the L2 to take it, its stale
flag can still rise if an invalidation of its world applies, so checkers of
that handshake allow ``stale`` to go from 0 to 1 and hold every other field.

Each walk cache has one comparator per entry. It serves the lookups of the
pipeline, the overlap search of an install and the search of an invalidation,
one of them per cycle. The pipeline starts no step while its last stage
holds one, because that step may leave an install for the next cycle, and
none in the cycle of an apply. Steps that follow each other closely therefore
go through at half the rate, which is small beside a table read.

Area
~~~~

The walker's area is mostly the two walk caches, and most of theirs is
storage. Figures are ASAP7 cells from ``make synth SYNTH_TOP=kt_ptw``, which
keeps kt_pwc and kt_ptw_pipe as modules of their own. With the port budgets
of ``syn/constraints.sdc`` the unit meets 425 MHz in 68,543 cells, with a
worst slack of +13.0 ps from ``walk.req`` through the attach compare to
``walk.req_ready`` and +1,188.2 ps from flop to flop. The table gives the
figures of the area cut.

The attach compare of a new walk request against the eight slots settles
late, because the request arrives at its budget from the L2. So the lowest
free slot takes every offered request whether it starts a walk or attaches
elsewhere, and the compare steers only that slot's valid bit, the join and
``walk.req_ready``. Nothing reads a free slot.

==============  ======  ======  ======  ==================================================
Module          Before  After   Flops   Contents
==============  ======  ======  ======  ==================================================
kt_pwc          49,611  40,291  7,985   32 pointers and 64 leaves, one comparator per
                                        entry, hit select
kt_ptw_pipe     8,526   7,288   265     Slot pick, key forming, PTE checks, step decision
kt_ptw (own)    20,204  20,572  4,307   Eight slots, four fetch slots, attach compare,
                                        read issue, answer and fault record
Total           78,341  68,151  12,557  Area 11,503 µm² before, 9,926 µm² after
==============  ======  ======  ======  ==================================================

The shared comparator of each walk cache, and one hit select of the stage-1
cache for table and upper pointers alike, take about 9,300 cells out of
kt_pwc. The "Before" column is the walker with three comparators per entry,
for the lookup, the install overlap and the invalidation, and two stage-1 hit
selects. Of the 40,291 that are left, about 15,600 are the 7,584 entry bits
(7,985 flops with the registers) and the load select in front of each,
because the ASAP7 library has no flop with an enable. The comparators of 96
entries (51 tag bits for a pointer, 44 for a leaf), the one-hot hit selects
(29 and 34 data bits) and the buffer trees that drive the search key to
every entry make up the rest. None of this is repeated, so a further cut
would need fewer or narrower entries.

The pipeline's last stage reads only the 56 bits of its slot's 179-bit walk
state that a step carries forward, because every step that goes on to a read
sets the read address and the finishing step sets the result. The slot storage
of kt_ptw (walk state, requester record, PTE and the four fetch buffers) is
held once, and its 8-way selects serve different consumers (pick, check,
step, read issue, answer), so we left them as they are.

Invalidation and consistency
----------------------------

Each unit applies an invalidation to its flop-held entries in the cycle that
kt_inv broadcasts it, with three exceptions in the L2 and the walker. The
walk caches search for the entries to clear with their lookup comparators in
the next cycle, the L2 superpage array clears on comparators of its own in
the next cycle, and the L2 valid bits take their flash clear in the next
cycle. The walker starts no lookup in the broadcast cycle, so the cycle after
it is free. The L2 keeps taking lookups in every cycle. A lookup already under
way or started in the broadcast cycle that could match a cleared entry is of
the command's world, so it belongs to an L2 lookup or a walk that the
broadcast makes stale, and every later lookup sees the cleared entries.

In the broadcast cycle every carrier of a result of that world is marked
stale: walks, L2 lookups, pending port requests, prefetches,
the install queue and fills on their way to a port. A stale result still goes
to the requests already waiting for it but is installed nowhere.

An address invalidation in the L2 must read one SRAM set, and that read waits
for the bank. From the broadcast until the set is cleared, every L2 lookup of
that world is stale from its start. Otherwise a micro-TLB miss could hit the
entry that is about to be cleared and refill the micro-TLB after the
broadcast had already cleared it. The L2 holds one pending set read. A second
address invalidation that arrives while it waits is turned into a flash clear
of every context it covers.

Units count their outstanding work per epoch and report it to kt_inv, which
completes a sync once every older epoch's count is zero. The details of the
ring and the sync are in *Shootdown ring and sync protocol*.

Invalidation unit
-----------------

kt_inv has a command side, which is described here, and a ring node,
``kt_inv_ring``, which follows *Shootdown ring and sync protocol*. The two
talk over ``kt_ring_if``: we offer one local message at a time on
``send_*``, and the node hands us the ring arrivals that need local action on
``take_*``. The command side is ``kt_inv`` with one ``kt_inv_queue`` per
register bank and one ``kt_inv_drain``.

Commands
~~~~~~~~

A ``CMD_OP`` write that kt_regs accepts is registered once when it enters
kt_inv, so the APB decode never reaches the queue flops. In the next cycle
the command either joins its bank's queue or, for ``INV_WORLD`` and
``INV_ALL``, goes to the bank's flush slot. The queue holds eight commands
and shifts toward entry 0, so its head comes straight from flops. The free
count on ``CMD_STATUS`` is eight minus the queue occupancy, minus one while a
queued command (not a flush) of that bank sits in the entry register. kt_regs rejects a queued
opcode when the count is zero, and a flush is never rejected.

We keep only the fields an opcode uses (for example VMID and page number for
``INV_S2_ADDR``) and clear the rest when the command enters, so the units and
the ring see zeros in the others.

Applying
~~~~~~~~

We choose at most one command per cycle and broadcast it on every
``kt_inv_if`` (the four ports, the L2, the walker and the descriptor cache),
which all see the same ``apply``, ``cmd`` and ``epoch``. The choice depends on
the node's handshakes and settles late in the cycle, while the units start
deep logic on ``apply``. We therefore register ``apply`` and ``cmd`` before
they leave kt_inv, and every command is applied in the cycle after it is
chosen.

=========================================  ====================================
Source                                     Chosen in
=========================================  ====================================
Flush written in the previous cycle        The cycle after the APB write, ahead
                                           of everything else
INV arrival taken from the node            The cycle it is taken
Local INV taken by the node                The cycle it is taken
=========================================  ====================================

For example, a flush written in cycle 10 is chosen in cycle 11 and reaches
the units in cycle 12, and an arrival taken in cycle 20 is applied in cycle 21.

In a flush cycle we hold ``take_ready`` low and offer nothing, and the node
keeps its arrival for the next cycle. The node never hands over an arrival
and takes a local message in the same cycle. A flush message that the node
sends later was applied when it was written, so sending it applies nothing.
A SYNC, sent or taken, applies nothing and starts a drain. The drain start
goes through the same register as ``apply``, so it stays behind the apply of
every older command.

Flush slots
~~~~~~~~~~~

A flush retires the invalidations still in its bank's queue, as
*Shootdown ring and sync protocol* (World flush slot) describes. A sync
carries nothing but its bank, so we rebuild the queue in one cycle as the
syncs it held. For example, a secure queue holding ``INV_S1_ADDR``,
``SYNC``, ``INV_VMID``, ``SYNC`` becomes two syncs after an ``INV_WORLD``,
and ``CMD_STATUS`` then reads 6 free entries.

The slot holds one message, which a later flush shares while it is unsent.
After the message has left, the next flush takes the slot again.

Offer order
~~~~~~~~~~~

We offer the secure flush slot, then the normal flush slot, then the two
queue heads in turn. The turn passes to the other bank when a head is taken.
An offer that the node does not take is repeated unchanged in the next cycle
unless a flush is written in between, so the node can register our offer.
A sync therefore enters the ring behind its bank's flush message and behind
every older command of its bank.

Drains
~~~~~~

``kt_inv_drain`` keeps the one-bit epoch and two counts: drains started and
waiting for a bump, and drains bumped and waiting for the older epoch to
empty.

=====================  ======================================================
Event                  Condition
=====================  ======================================================
Bump                   A drain waits, no unit is busy with a command applied
                       before the drain started, and no unit counts work in
                       the epoch we are about to enter
Drains of a bump end   No unit counts work in the epoch we left
=====================  ======================================================

The two conditions read the same pending flags, so a drain that waits behind
a running one bumps in the cycle the running one ends (when no older command
keeps a unit busy), and every drain waiting at that time shares the bump. The
L2 holds ``busy`` until the set read of an address invalidation has cleared
its set, so a sync never bumps past an address invalidation applied before it.
An address invalidation applied after the sync does not hold the bump. We
tell the two apart without a tag because a unit is busy with one command at a
time and raises ``busy`` in the cycle after the apply, while no apply shares a
cycle with a drain start. The units that are busy when a drain starts are
recorded, and a bit is dropped when that unit's ``busy`` falls. Busy flags
that rise later belong to newer commands and are ignored until the next
drain starts. Each ended drain adds one to
``drain_done_count``, and the node uses that count to release the SYNCs it
holds. At most six drains can be open (four SYNCs in the origin table and two
in the forwarding buffer), and the 4-bit counts leave room for that, which
the checker asserts.

``idle`` is high when no command is registered, queued or in a slot, no apply
or drain start waits in the broadcast register, no drain is open and the node
reports ``idle``. kt_power needs it before it accepts quiescence.

Ring node
~~~~~~~~~

The ring node ``kt_inv_ring`` talks to the command side of kt_inv through
``kt_ring_if``. It holds the two link halves (``kt_inv_ring_rx`` and
``kt_inv_ring_tx``), the two-slot forwarding buffer and the origin table
(``kt_inv_ring_table``). kt_inv offers its next local message on the send
side and gets the arrivals that need local action on the take side. The node
counts the drains that kt_inv starts, one for every SYNC handed over or sent,
and compares that count with the number of drains kt_inv reports ended. A
forwarded SYNC therefore leaves the buffer, and an own sync completes, only
once its own drain has ended. The origin table removes at most one entry a
cycle, so a sync whose completion meets an INV return completes a cycle
later.

Faults
------

kt_fault takes fault records from the four ports and from the walker. Each
source has a two-record buffer, and a round-robin arbiter moves one record a
cycle into the slot of its world. A world holds one record in its slot and
has at most one record write in flight, so every write lands at ``FQ_PROD``
and a failed write leaves no hole in the queue. The two worlds take turns on
the AW and W channels of the table port and use the world as AWID.

The full flag of each world is registered from ``FQ_PROD``, ``FQ_CONS`` and
``FQ_SIZE``, which keeps the index compare out of the issue decision. In a
record's first cycle in its slot the flag therefore still shows the queue of
the cycle before. A record that sees the flag set waits one more cycle and is
dropped with ``OVERFLOW`` only if the flag is still set. Without that wait, a
``FQ_CONS`` write that takes effect in the record's first cycle would lose the
record although the queue has room. The wait costs one cycle only for a
record that meets a full queue. *Keene-TLB interface specification*, section
*Fault queue*, gives the rule as software sees it.

Power
-----

kt_power holds the Q-Channel state machine and seven clock gates: one for
each port, one for the L2, one for the walker with its PWC and one for the
fault writer, in the bit order of ``CLOCK_GATE``. kt_regs, kt_ctx, kt_inv and
kt_power itself stay on the free-running clock. Every gated unit reports
``idle``, and the top ORs the inputs that can change a unit's state into a
wake-up term for it:

=================  ======================================================
Unit               Wake-up inputs
=================  ======================================================
kt_utlb            Client AWVALID, WVALID and ARVALID after the Q-Channel
                   mask, its L2 fill, the descriptor fill broadcast,
                   downstream RVALID and BVALID, invalidation apply
kt_l2tlb           Any port's L2 request, the walk answer, invalidation
                   apply
kt_ptw and kt_pwc  Walk request, descriptor fetch, table-port RVALID,
                   invalidation apply
kt_fault           A record from any port or the walker, table-port BVALID
=================  ======================================================

A unit's clock runs while its ``CLOCK_GATE`` bit is clear, in reset, while it
is busy, in every cycle with a wake-up, and for two more cycles after the
last busy or wake-up cycle. The enable latch is transparent while ``clk`` is
low, so a request that arrives in some cycle clocks the edge that ends that
cycle, exactly as without gating. The two extra cycles let flops that load
every cycle settle. For example, an invalidation that reaches an idle walker
raises the PWC's one-cycle change flags, and they must fall again before the
clock stops. Data flops that are read only under a valid bit can still hold
an older value while the clock is off, which no port can see.

The units read the registers combinationally when work arrives, so a
register write needs no wake-up, with one exception. The fault writer keeps
its interrupts in flops, and its ``idle`` is low while an interrupt differs
from its next value, so a write to ``FQ_CONS`` or ``FQ_ENABLE`` that changes
an interrupt restarts its clock.

The Q-Channel answers in a REQUEST state one cycle after the synchronized
``qreqn`` falls. It accepts when ``ACCEPT_ENABLE`` is set, every unit
including kt_ctx and kt_inv is idle, and nothing is arriving at a port in
that cycle. Requiring no VALID in the accepting cycle means no transfer can
complete on the accepting edge, and from the next cycle on the top masks the
client VALIDs and READYs, PSEL and PREADY, and ``ring_in_req``. The register
file decodes in the setup phase, so an APB transfer that waited in its access
phase is shown to it as a fresh setup phase when the ports open.

The gated clocks rise in the same Verilator time step as ``clk``, so a gated
flop samples the same values as a flop on ``clk``. The assertions
``a_clock_on_request`` and ``a_clock_while_busy`` of the power checker read
the latched enable of each gate, and the checker prints at the end of a run
how many cycles each clock was stopped. A top-level test run with
``+clock_gate=7f`` gates every unit from the start of the test. Note that a
test that resets the instance in mid-run runs ungated after the reset,
because the reset clears ``CLOCK_GATE``.

Unit interfaces
---------------

=================  =========================================================
Interface          Carries
=================  =========================================================
kt_axi_if          AXI4 channels (client, downstream and table port)
kt_apb_if          APB4 completer side
kt_cfg_if          Per-world configuration from the registers
kt_ctx_if          Descriptor table to the port's cycle-0 match, descriptor
                   misses and the broadcast of arriving sets
kt_desc_if         Descriptor fetches from kt_ctx to the walker
kt_l2_req_if       One request per pending page and the fill bus back
kt_walk_if         L2 misses to the walker and walk results back
kt_inv_if          Invalidation apply pulse, epoch, per-epoch pending flags
kt_cmd_if          Accepted commands from the registers, free entries and
                   the sync and ring-reset pulses back
kt_ring_if         Local offers and ring arrivals between the command side
                   of kt_inv and its ring node, ended drains
kt_fault_if        Fault records to kt_fault
kt_power_if        CLOCK_GATE and QCH_CTRL from the registers to kt_power
=================  =========================================================
