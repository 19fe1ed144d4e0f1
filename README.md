# Keene-TLB

Keene-TLB is a distributed I/O translation unit. One instance translates the
addresses of four AXI4 clients in two stages (Sv39 over Sv39x4) for a secure
and a normal world, and sends them on as 40-bit physical addresses. Four
instances behave as one TLB by passing invalidations and syncs around a
shootdown ring.

```
 client 0..3 ──AXI4──> kt_utlb[0..3] ──AXI4──> downstream 0..3
                          │   ▲
             miss, prefetch   fill
                          ▼   │
    kt_ctx <────────> kt_l2tlb <────> kt_ptw ── kt_pwc
   (descriptors)                         │
                                         ▼
 APB4 ──> kt_regs ──> kt_inv ──> every cache above
                        │
 ring_in ──> kt_inv_ring ──> ring_out    table port (AXI4, 64-bit) <── kt_fault
 Q-Channel <──> kt_power (clock gates of the ports, L2, walker, fault writer)
```

## Features

- Four AXI4 client ports, each with a 32-entry fully associative micro-TLB
  (4 KiB, 2 MiB and 1 GiB pages), separate read and write lookups, hits under
  a miss across IDs, next-page prefetch and a 16-beat W hold buffer.
- A 16-entry stream descriptor cache with a secure and a normal set per
  stream, and up to four descriptor reads in flight.
- A shared 1,024-entry 4-way L2 TLB in two banks of `fakeram7_128x64` macros,
  with 64 superpage entries in flops and a 16-entry context table.
- Eight concurrent nested walks on one pipeline, Svade A and D faults, walk
  merging and speculative prefetch walks, with a 32-entry stage-1 pointer
  cache and a 64-entry stage-2 leaf cache.
- Invalidation by address, guest address, ASID, VMID, world, stream and all,
  from two 8-entry command queues (one per register bank) with a flush slot
  each, and syncs that wait only for older work through a one-bit epoch.
- A shootdown ring node with four-phase links, a two-slot forwarding buffer,
  an origin table of four unreturned messages and the reset fence.
- APB4 registers banked by PPROT[1], and per-world fault queues in memory
  with level interrupts.
- A clock gate per port, for the L2, for the walker and for the fault writer,
  each enabled by a `CLOCK_GATE` bit, and an AMBA Q-Channel that accepts
  quiescence only when the instance is idle.

The ports, registers and memory formats are specified in
[doc/interface.rst](doc/interface.rst). The design is explained in
[doc/architecture.rst](doc/architecture.rst), the ring protocol in
[doc/ring_protocol.rst](doc/ring_protocol.rst), the verification in
[doc/verification.rst](doc/verification.rst), and the review of the plan in
[doc/design_review.rst](doc/design_review.rst). Software uses
[include/kt_regs.h](include/kt_regs.h).

## Using it

| Command | What it does |
|---|---|
| `make ci` | Lint, elaboration check, proofs, unit and top-level tests, coverage, and the CI share of the mutants beside the tests. This is the test command |
| `make lint` | Verilator `-Wall` and slang on the shipped file lists, Verible format check |
| `make elab` | Yosys reads the design and fails on latches, loops, undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs of the harnesses in `dv/formal` |
| `make test` | Unit testbenches and the top-level tests of `dv/tests/tests.list`; prints `N passed, M failed` |
| `make coverage` | Line, branch and cover-point coverage of the RTL from the last `make test` |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` against its test, on copies |
| `make model` | The rumur models of the ring and the invalidation pipeline (outside CI) |
| `make synth` | ASAP7 synthesis and OpenSTA timing at 425 MHz (outside CI) |

The tools are Verilator 5, slang, Verible, Yosys with `read_slang`,
SymbiYosys, rumur and the OpenROAD flow scripts for ASAP7. `.ci/run` installs
the Debian packages it needs and runs `make ci`. One clean run of `bash .ci/run` took
about 34 minutes on 8 cores that other jobs were sharing, against the aim of
half an hour. The mutants run beside the tests, and each testbench is built
once.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Micro-TLB hit, cycles added to AR or AW | at most 2 | 2 | `make test` (dr15_hit_latency) |
| Micro-TLB translations per cycle per port and direction | 1 | 1.00 | `make test` (dr15_hit_latency) |
| L2 hit, cycles added | at most 8 | 6 | `make test` (dr12_l2_latency) |
| PTE reads of a cold nested 4 KiB walk | 15 | 15 | `make test` (cold_nested_15) |
| PTE reads with a stage-1 pointer hit and a stage-2 leaf hit | 1 | 1 | `make test` (pwc_hits) |
| Extra wait of an error read burst under continuous interleaving | next beat boundary after 16 cycles | 16 cycles | `make test` (dr10_interleave) |
| Micro-TLB hit rate, raster decode trace | at least 97% | 70.4%, missed (see known issues) | `make test` (raster_trace) |
| L2 SRAM enables per translation, raster decode trace | at most 0.05 | 0.0039 or less | `make test` (raster_trace) |
| Translation stall cycles, prefetch on, 250-cycle memory | at most 3% | 49.0%, missed (see known issues) | `make test` (raster_trace) |
| Raster trace, frame buffers on 4 KiB stage-1 pages: hit rate, SRAM enables, stalls | none | 0.56%, 1.73 or less, 85.1% | `make test` (raster_4k_s1) |
| Raster trace, 4 KiB pages at both stages: hit rate, SRAM enables, stalls | none | 21.2%, 2.37 or less, 91.3% | `make test` (raster_4k_s2) |
| Four first translations of uncached streams on four ports, stages off, 250-cycle memory | within L + 32 cycles | 277 cycles, bound 283 (L = 251) | `make test` (desc_overlap) |
| Secure-world flush with both queues full and ring traffic, normal entries kept | within 32 cycles | no secure entry used by the earliest probe, 2 cycles after the write, and no normal entry lost | `make test` (secure_flush_target, dr13_queued_flush, dr21_flush_stopped_ring) |
| Clock on ASAP7, slow corner, before placement | 425 MHz | not rerun on this design (see Synthesis) | `make synth` |
| Line, branch and cover-point coverage of the RTL | 90% of lines and branches, every cover point | lines 100.0% (1,451), branches 97.1% (4,357 of 4,485), cover points 38 of 40 | `make coverage` |
| Ring and pipeline models | pass | pass, 6,186,383 and 51,164 states | `make model` |

The raster decode trace is generated by a task of the top-level testbench
from its parameters: a 3840 x 2160 decoder on port 0 at 2 bytes per pixel
writes its output frame line by line and reads two reference frames in
64 x 64 blocks (motion vectors within 64 pixels), with a 40 Mbit/s bitstream
read and 16 bytes of metadata per 16 x 16 block written through 4 KiB pages.
Every burst is 64 bytes, at most one address per 4 cycles in each direction,
and the table and downstream memories answer after 250 cycles. The run covers
CTU rows 3 and 4 (lines 192 to 319) from cold caches, which take every frame
across its first 2 MiB boundary. Stage 2 maps the guest, page tables
included, with 2 MiB pages. The descriptor asks for PFDIST 2, because a 4 KiB
page at the trace rate lasts 256 cycles and a prefetch walk over 2 MiB
stage-2 pages takes about 270. The variant with 4 KiB stage-2 pages uses
PFDIST 5 against walks of about 1,020 cycles.

We count a translation as a micro-TLB hit when its request is valid
downstream exactly 2 cycles after the client handshake. SRAM enables are
counted per bank and cycle by a counter bound to every `fakeram7_128x64`.
Address cycles are the cycles in which port 0's client holds ARVALID or
AWVALID or an accepted request is not yet valid downstream, and a stall cycle
is one of them in which the client is held off or a request has waited past
the 2-cycle hit latency. Downstream READY is always high in this test.

## Synthesis

`make synth` synthesizes the full-size design with the stock ASAP7 flow
(slang front end, hierarchical, no ABC) and times it with OpenSTA at 2.35 ns
against the slow-corner library, data pins only, before placement. It has not
been run to completion on this release, which adds kt_inv, its ring node and
kt_power and restructures the micro-TLB's pending queues. On the previous
release, without those, it gave 707,976 cells and the eight
`fakeram7_128x64` way macros, with no negative slack (worst +464 ps). The
worst path per unit of that run:

| Unit | Cells | Worst slack | Logic levels |
|---|---|---|---|
| kt_utlb (each of four) | about 114,000 | +505 ps | 36 |
| kt_l2tlb | 134,300 | +572 ps | 38 |
| kt_ptw with kt_pwc | 75,500 | +1,143 ps | 24 |
| kt_ctx | 24,200 | +1,087 ps | 26 |
| kt_regs | 2,300 | +930 ps | 11 |
| kt_fault | 9,800 | +1,318 ps | 8 |

Placement, routing, the fast corner and hold have not been run, and the cell
count is far above what one layout run handles, so `make pnr` will need
reduced sizes or unit-by-unit runs.

## Known issues

Each line is a failing check, a missed or unmeasured target, or a feature not
built yet, with its reason.

- The raster decode trace misses two of its targets: 70.4% micro-TLB hits
  (target 97%) and stalls in 49.0% of address cycles (target 3%). The trace
  writes 64-byte bursts of four beats, and these writes are not valid
  downstream 2 cycles after their handshake even when they hit, so they count
  as misses and stalls. The same reads without any write hit 99.8%.
  `raster_trace` is listed in `dv/tests/known_issues.list`. This is the first
  measurement of the trace.
- The cold start of the trace (descriptor read and cold nested walk) alone
  stalls port 0 for about 3,700 cycles, about 4% of the address cycles of the
  two-row run. The stall target can only be met over a longer run or with the
  cold start left out, and the specification does not say which.
- With 4 KiB pages at both stages the walker, not the micro-TLB, bounds the
  trace (design review DR-14). `raster_4k_s2` reports this variant without a
  target.
- The raster and SRAM figures come from a build that counted SRAM enables per
  way macro rather than per bank, so they are upper bounds.
- `make synth` has not been rerun on this release (see Synthesis), so neither
  the 425 MHz figure nor the cell counts cover kt_inv, kt_power or the new
  pending queues. The micro-TLB stays close to its earlier size, because each
  pending entry still holds the request's descriptor set.
- The secure-flush measurement bounds the clear time by its earliest probe,
  2 cycles after the write, rather than giving the exact cycle.
- Two of the 40 cover points are not hit in `make coverage` (see
  `build/coverage/user`), and no line or branch is excluded.
- Mutants m10 and m12 survive their tests and are waived with reasons in
  `dv/mutants/waivers.txt`. m03 and m17 survive too and are proved
  equivalent by eqy (`dv/mutants/prove.sh`).
- A request that fails its access check on a cached or fresh entry is
  re-walked every time, because faults are not cached. A stream that keeps
  faulting on one page costs one or more table reads per request.
- The ring node's 15-cycle settle time after reset assumes neighbour clocks
  down to about half the instance's frequency. The testbenches run every node
  on one clock.
- A local ring message enters only an empty forwarding buffer, so under a
  saturated ring it can wait long (up to 5,706 cycles in the ring unit
  testbench at injection rates far above real ones).
- kt_inv keeps one busy flag for the L2's set reads, so an address
  invalidation applied after a sync also holds that sync's epoch bump until
  its set read is done.
- A page that its port marked stale sends its L2 request marked, and the L2
  installs nothing from it, but the walk that the L2 starts for such a
  lookup is not marked stale. It can fill the walk caches from the request's
  old descriptor set (for example an old S1ROOT after `INV_STREAM` and
  `INV_ASID`), and that entry survives the sync. Likewise a stale descriptor
  answer, from a read that was in flight when an invalidation of its stream
  or world applied, can be taken by a request of that port that arrived after
  the invalidation, which then uses the old descriptor after the sync. Both
  were found by reading the RTL and have no test in this release.
- `qch_wake_ring_ack` fails: while the instance is stopped, a raw
  `ring_out_ack` raised alone changes the ring node's synchronized link
  state, and the power checker's assertion that a stopped instance stays
  idle fires. Whether the checker or the node must change is not settled.
  The test is listed in `dv/tests/known_issues.list`.
