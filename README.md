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
  an origin table of four unreturned messages, the reset fence with a RESET
  generation, and turns that let a waiting local command in within a bounded
  number of forwarded messages. The links tolerate unrelated neighbour clocks
  and resets on either side, with a settle time set by the `kt_top` parameter
  `RING_SETTLE` from the slowest neighbour clock and the receiver's reaction
  time.
- APB4 registers banked by PPROT[1], and per-world fault queues in memory
  with level interrupts.
- A clock gate per port, for the L2, for the walker and for the fault writer,
  each enabled by a `CLOCK_GATE` bit and held open by the `test_enable` input
  for scan and at-speed test, and an AMBA Q-Channel that accepts quiescence
  only when the instance is idle.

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
| `make formal` | SymbiYosys proofs of the harnesses in `dv/formal`. A harness listed in `dv/formal/known_failures.list` reports its known counterexample without failing |
| `make test` | Unit testbenches and the top-level tests of `dv/tests/tests.list`, then prints `N passed, M failed`. A failure that `dv/tests/known_issues.list` lists by test, seed and FAIL reason is printed and not counted |
| `make coverage` | Line, branch and cover-point coverage of the RTL from the last `make test`. Fails below 90% of lines or of branches, without data of the top-level testbench, or on a missed cover point that `dv/tests/known_issues.list` does not list |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` against its test, on copies |
| `make regress` | Every top-level test whose run draws from its seed (all but `ref_selfcheck`, `desc_overlap` and the raster traces), with the plusargs of its line, over seeds 1001 to 1025 (`REGRESS_SEEDS`), with the seeds run and failed per test in `build/regress/seeds.txt`, then the top-level suite on the reduced-size build and the L2 tag tests (`tb_l2tlb`, `gate_ctx_reuse`) on the gate-level size build, outside CI |
| `make model` | The rumur models of the ring and the invalidation pipeline (outside CI) |
| `make raster-frame` | The raster decode trace over a whole frame, with its figures (outside CI) |
| `make synth` | ASAP7 synthesis and OpenSTA timing at 425 MHz (outside CI), of one unit alone with `SYNTH_TOP=<unit>` |
| `make budgets` | Port budgets of the layout units from a full `make synth` netlist, written into `syn/constraints.sdc` (outside CI) |
| `make pnr` | ASAP7 placement and routing of each unit with its budgets, checked for routing, DRC and setup and hold at both corners (outside CI), of one unit with `PNR_TOP=<unit>` |
| `make gatesim` | The gate-level test of a synthesized netlist in Icarus Verilog, from X (outside CI) |

The tools are Verilator 5, slang, Verible, Yosys with `read_slang`,
SymbiYosys, rumur and the OpenROAD flow scripts for ASAP7. `.ci/run` installs
the Debian packages it needs, ccache among them, and runs `make ci`. Its
stages run side by side: the test build starts first, lint, elaboration and
the proofs run beside it, and the mutants run at the lowest priority on
copies that share a compiler cache. `make ci` prints the time of each stage,
and `make test` the slowest runs. A clean run of `bash .ci/run` from a fresh clone with an empty HOME,
on this release's RTL and tests before the last list and format fixes, took
28 minutes on a shared 8-core machine with a regression run beside it. Its
lint stage failed only on the format of one proof harness, since fixed.
Elaboration was clean, 14 of 15 proofs proved with `kt_ring_link` failing
only its listed properties, and the mutants gave 26 killed, 2 proved
equivalent and 2 waived. The tests gave 252 passed and 2 failed, the two
being the new `l2_hit_eight_misses` and `l2_super_inv_four_ports`, which are
now listed, with `raster_trace`'s stall figure failing as listed. Coverage
passed. The stages took 975 s (tests), 1,629 s (mutants, beside the tests,
which end the run), 195 s (proofs), 224 s (elaboration), 104 s (lint) and
9 s (coverage). The `tb_utlb` bench at the shorter L2 answer joined after
that run.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Micro-TLB hit, cycles added to AR or AW | at most 2 | 2 | `make test` (dr15_hit_latency) |
| Micro-TLB translations per cycle per port and direction | 1 | 1.00 | `make test` (dr15_hit_latency) |
| L2 hit with no other L2 work ahead of it, cycles added | at most 8 | 5 | `make test` (dr12_l2_latency) |
| L2 hit with one invalidation applying at any cycle of the lookup, cycles added | at most 8 | 5 | `make test` (l2_hit_under_inv) |
| L2 hit with both command queues kept full, with the ring flooded as well, and with the ring flooded alone, on pages walked before the floods | at most 8 | 5, 5 and 5, every read hit | `make test` (l2_hit_under_inv) |
| L2 hits of four ports that miss in the same cycle, cycles added, first to last | at most 8 | 5, 6, 7 and 8 | `make test` (l2_hit_four_ports) |
| Last of four same-cycle L2 hits with one invalidation applying at any cycle of the lookups, with both queues full, with the ring flooded as well, and with the ring flooded alone | at most 8 | 8, 8, 8 and 8 | `make test` (l2_hit_four_ports) |
| L2 hits of a read and a write miss on each of the four ports in one cycle (eight lookups), first to last, alone and with one invalidation of another context | at most 8 | 5 to 12 alone, 5 to 13 with one apply, missed (see known issues) | `make test` (l2_hit_eight_misses) |
| Second L2 hit of a port's AR and AW pair with one apply, with two applies two cycles apart, and with applies in every other cycle | at most 8 | 6, 6 and 6 | `make test TESTS=tb_l2tlb` (apply_hit_latency) |
| Wait of a local ring command under saturating neighbour traffic, in forwarded messages | at most 34 (ring protocol bound) | 9 at the top, 20 in the ring testbench over seeds 1001 to 1025 (2 `ring_out` handshakes against 2) | `make test` (ring_local_progress, tb_ring) |
| PTE reads of a cold nested 4 KiB walk | 15 | 15 | `make test` (cold_nested_15) |
| PTE reads with a stage-1 pointer hit and a stage-2 leaf hit | 1 | 1 | `make test` (pwc_hits) |
| Extra wait of an error read burst under continuous interleaving | next beat boundary after 16 cycles | 16 cycles | `make test` (dr10_interleave) |
| Micro-TLB hit rate, raster decode trace, whole frame | at least 97% | 99.73% | `make raster-frame` |
| L2 SRAM enables per translation, raster decode trace, whole frame | at most 0.05 | 0.0032 bank enables (0.0121 macro enables) | `make raster-frame` |
| Translation stall cycles, prefetch on, 250-cycle memory, raster decode trace, whole frame | at most 3% | 0.99% | `make raster-frame` |
| Micro-TLB hit rate, raster decode trace, CTU rows 3 to 5 | at least 97% | 99.84% | `make test` (raster_trace) |
| L2 SRAM enables per translation, raster decode trace, CTU rows 3 to 5 | at most 0.05 | 0.0010 bank enables (0.0032 macro enables) | `make test` (raster_trace) |
| Translation stall cycles, prefetch on, 250-cycle memory, CTU rows 3 to 5 | at most 3% | 5.84%, missed (see known issues) | `make test` (raster_trace) |
| Raster trace, frame buffers on 4 KiB stage-1 pages: hit rate, SRAM bank (macro) enables, stalls | none | 49.82%, 0.590 (2.28), 70.2% | `make test` (raster_4k_s1) |
| Raster trace, 4 KiB pages at both stages: hit rate, SRAM bank (macro) enables, stalls | none | 51.66%, 0.826 (3.19), 92.7% | `make test` (raster_4k_s2) |
| Four first translations of uncached streams on four ports, stages off, 250-cycle memory | within L + 32 cycles | 277 cycles, bound 283 (L = 251) | `make test` (desc_overlap) |
| Secure-world flush with both queues full and ring traffic, normal entries kept | within 32 cycles | no secure entry used by the earliest probe, 2 cycles after the write, and no normal entry lost | `make test` (secure_flush_target, dr13_queued_flush, dr21_flush_stopped_ring) |
| Clock on ASAP7, slow corner, before placement | 425 MHz | met, worst slack +311.9 ps (see Synthesis) | `make synth` |
| Clock on ASAP7 after routing, slow and fast corner, setup and hold | 425 MHz, no negative slack | met in kt_regs, kt_power, kt_fault, kt_inv_node and kt_ptw at reduced sizes, worst slack +3.2 ps (setup, kt_power, WC), other units not yet laid out (see Layout) | `make pnr` |
| Cells of the full-size design, with the way macros | none | 609,890 and 8 `fakeram7_128x64` | `make synth` |
| Line, branch and cover-point coverage of the RTL | 90% of lines and branches, every cover point | lines 100.0% (1,568 of 1,568), branches 96.6% (4,755 of 4,920), cover points 134 of 134 in every instance | `make coverage` |
| SymbiYosys proofs of the queues, drains, fault writer, Q-Channel, ring table, ring link and L2 superpage clears | pass | 14 of 15 harnesses proved, with the structural check of kt_power's one ring sample, the command queues also at the reduced size and the link at clock ratios up to 2 and up to 4; `kt_ring_link` proves data stability and at most one take, and fails its two listed handshake properties with free clock ratios (see known issues) | `make formal` |
| Seed sweep of the ring tests, seeds 1001 to 1025 | every seed passes, 25 seeds per test | Every ring test (the ring and sync lines of the suite, the four ring clock tests, `ring_in_reset_null_ack`, `qch_stop_ring_traffic` and `reset_neighbour_links`) and `qch_random`, 25 seeds each in one run with `REGRESS_TESTS` set to them and `REGRESS_REDUCED=0`: 500 runs, 0 failed. The run before the ring model fix of DR-56 failed only `ring_clock_quarter` 1022, through that fault. The gate-level part of the same run passed 25 of 25 (`tb_l2tlb` cases and `gate_ctx_reuse`) | `make regress` |
| Ring, link, turn and pipeline models | pass | pass, 7,640,144, 1,936, 4,290,761 and 65,422 states, in 103, 0, 52 and 67 s | `make model` |

The raster decode trace is generated by a task of the top-level testbench
from its parameters: a 3840 x 2160 decoder on port 0 at 2 bytes per pixel
writes its output frame line by line and reads two reference frames in
64 x 64 blocks (motion vectors within 64 pixels, hashed from a seed of the
trace, so that the three tests read the same blocks), with a 40 Mbit/s
bitstream read and 16 bytes of metadata per 16 x 16 block written through
4 KiB pages. Every burst is 64 bytes, and each direction presents its next
address 4 cycles after its previous handshake. The table and downstream
memories answer after 250 cycles. Every run starts from cold caches at CTU
row 3 (line 192), so that each frame crosses its first 2 MiB boundary
(line 273). `raster_trace` runs CTU rows 3 to 5 (lines 192 to 383),
`raster_4k_s1` rows 3 and 4, and `raster_4k_s2` row 3 alone. A CTU row takes
about 64,000 cycles on 2 MiB frame pages and up to four times as many on
4 KiB pages, and the top-level testbench simulates about 2,400 to 3,500
cycles per second on one core, so longer runs would not stay well inside the
time limit of a test on a loaded machine. `make raster-frame` runs the same
trace over the whole frame (CTU rows 0 to 33, about 2.1 million cycles). Stage 2 maps the guest, page
tables included, with 2 MiB pages. The descriptor asks for PFDIST 2, because
a 4 KiB page at the trace rate lasts 256 cycles and a prefetch walk over
2 MiB stage-2 pages takes about 270. The variant with 4 KiB stage-2 pages
uses PFDIST 5 against walks of about 1,020 cycles.

We count a translation as a micro-TLB hit when its request is valid
downstream exactly 2 cycles after the client handshake. Address cycles are
the cycles in which port 0's client holds ARVALID or AWVALID or an accepted
request is not yet valid downstream, and a stall cycle is one of them in
which the client is held off or a request has waited past the 2-cycle hit
latency. Downstream READY stays high, and the test fails if it falls. The
cold start, up to the first translation valid downstream, is part of every
figure. An SRAM enable is a cycle in which any way macro of a bank is
enabled, counted once for that bank by a counter bound to every
`fakeram7_128x64`, and the count per macro is given beside it. The log of
each test breaks the misses and stall cycles down by direction and by stream
(output writes, reference reads, bitstream reads, metadata writes), gives the
stall cycles of the cold start, and shows the first misses and the worst
miss of each stream with their addresses and cycles.

## Synthesis

`make synth` synthesizes the full-size design with the stock ASAP7 flow
(slang front end, hierarchical) and times the netlist with OpenSTA at 2.35 ns
against the slow-corner library, data pins only, before placement.
`SYNTH_KEEP_MODULES` in `syn/config.mk` keeps each unit that is laid out or
budgeted alone (kt_regs, kt_power, kt_fault, kt_inv, kt_inv_ring, kt_ctx,
kt_ptw, kt_l2tlb and the four kt_utlb) as a module of its own, so the cell
report is per unit and `make budgets` finds every unit port by name. Yosys
does not look inside a module that it keeps, so each unit's own sub-blocks
are flattened into it. Note that `-noabc` only removes the generic ABC pass
of Yosys's `synth`. The flow's own ABC step still maps every kept module onto
the ASAP7 cells, with the clock period as its delay target. The flow runs as
a serial make, because the stock Makefile starts two Yosys runs on the same
files under `make -j`, and Yosys uses at most `SYNTH_THREADS` threads (3 by
default). The timing step fails unless it finds the eight way macros, exactly
seven clock-gating cells and no other latch.

`make synth SYNTH_TOP=<unit>` synthesizes one unit alone with the port
budgets that `make budgets` wrote for it into `syn/constraints.sdc` (see
Layout). Every unit meets 425 MHz alone with the budgets
now in `syn/constraints.sdc`, and passes its reset check:

| Unit | Cells | Worst slack | Logic levels | Worst path | Flop to flop | Make target |
|---|---|---|---|---|---|---|
| kt_utlb | 98,396 | +137.0 ps | 30 | `ctx.desc_fill` to the write queue's request | +489.1 ps | `make synth SYNTH_TOP=kt_utlb` |
| kt_l2tlb | 114,207 | +447.3 ps | 1 | `inv.apply` through the fill's stale mark to `ports[2].fill` | +946.6 ps | `make synth SYNTH_TOP=kt_l2tlb` |
| kt_ptw with kt_pwc | 68,543 | +740.0 ps | 12 | `walk.req` through the attach compare to `walk.req_ready` | +1,188.2 ps | `make synth SYNTH_TOP=kt_ptw` |
| kt_ctx | 24,342 | +412.5 ps | 4 | `inv.apply` to `ports[3].desc_fill` | +1,484.9 ps | `make synth SYNTH_TOP=kt_ctx` |
| kt_inv with its ring node | 14,002 | +481.3 ps | 0 | the receiver's ack flop to `ring_in_ack` | +1,190.6 ps | `make synth SYNTH_TOP=kt_inv_node`, with `KT_EXTRA_FILES` naming `syn/kt_inv_node.sv` |
| kt_fault | 9,174 | +572.7 ps | 11 | `cfg.world` to `idle` | +1,521.5 ps | `make synth SYNTH_TOP=kt_fault` |
| kt_regs | 2,522 | +578.3 ps | 12 | `apb.pprot[1]` to `cmd.valid` | +1,728.6 ps | `make synth SYNTH_TOP=kt_regs` |
| kt_power | 127, 7 of them clock gates | +161.9 ps | 3 | `apb_psel` to `qactive` | +2,033.3 ps | `make synth SYNTH_TOP=kt_power` |

The other figures of this section come from the full design.

Every run ends with a reset check (`scripts/reset_check.py`). A flop without
reset fails it unless its array is listed in `syn/unreset.list` with the
reason. The check reads each flop's RTL name from the name that Yosys gives
it, and builds its full path from the kept modules of the netlist and from the
RTL hierarchy of the design that Yosys elaborated
(`1_1_yosys_canonicalize.rtlil`). An entry names a unit and the array's path
inside it (`kt_utlb u_read.u_queue.state`) and covers every instance of that
unit, so a unit run is held to the same arrays as the full design even where
Yosys cuts the hierarchy elsewhere (in the layout run of kt_inv with its ring
node, kt_inv is flattened into the wrapper and its command queues are kept as
modules of their own). Yosys names a flop after one of the wires it drives, so
a register behind a unit output can carry the port's name in the full design
and its own in a unit run, and the list gives both names where a run has shown
it (kt_fault's `aw_addr_q` and `w_data_q`, kt_ptw's `ar_addr`).

Yosys also makes flops that have no RTL name. Its `memory_dff` pass folds a
FIFO's read pointer into the read port of the storage array as an address
register, and `memory_map` later builds that register as new flops beside the
pointer, with the pointer's reset turned into logic on their D inputs. The
stock flow's first `synth` call takes no arguments, so `-nordff` cannot be
passed to it. The check proves each such flop instead. It finds a named reset
flop of the same module that holds the same value in 64 random runs after a
reset, and that keeps doing so from random states in which only the candidate
pairs are equal. Then Yosys's `sat` proves all pairs of the module together by
induction on the gates that feed them, with the ASAP7 cell functions and every
other flop, submodule, macro output and input left free. The proof shows that
both flops of a pair are equal after any cycle with `rst_n` low, and that
pairs that are equal before a clock edge are equal after it. A flop without a
partner must instead be proved to load a constant after any cycle with `rst_n`
low, that is to have a reset of its own in the logic. This covers a unit run
of kt_l2tlb, in which Yosys keeps the superpage array as a module of its own
and gives 62 of its flops no RTL name. A flop that neither proof covers, a
failed proof or one that takes more than 30 minutes fails the check, and the
proofs are written to `reset_copies.log`. A failed proof fails every flop of
its module that it covers, because they are proved together. Run by hand on
the netlist of a full `make synth SYNTH_THREADS=2` of this release's RTL, the
check passes with 89,117 flops, 78,164 of them without reset in 156 listed
arrays, and 33 copies of read pointers and of kt_fault's `burst_world_q`
proved.

We ran `make synth SYNTH_THREADS=2` on this release's RTL. It gave 609,890
cells (87,208 µm²) with the eight `fakeram7_128x64` way macros. The seven
clock gates are `ICGx1_ASAP7_75t_R` cells, there is no other latch, and
Yosys's check found no undriven, multiply driven or looped net. 425 MHz is
met at the slow corner with a worst slack of +311.9 ps and no negative slack,
with the `node_id` strap cut from timing and `rst_n` at the arrival of the
interface's reset timing. The run took 101 minutes on a loaded 8-core machine,
and its reset check passed. The budgets now in `syn/constraints.sdc` come
from the netlist of the release before, whose L2 pipeline was one stage
longer. `make budgets` on this run's netlist fitted all 315 groups (34 on the
flat share), but we kept the older budgets, because only kt_l2tlb has been
synthesized alone since, and against the older budgets. The unit rows below
other than kt_l2tlb are from the release before, whose RTL of those units is
unchanged. The per-unit rows of the full run below are from the release
before as well. The run was made with the reset check from before the
copy proofs, which failed on the 33 copies, and the present check was then run
by hand on the same netlist and passed.

| Unit | Cells | Worst slack | Logic levels | Worst path |
|---|---|---|---|---|
| kt_top glue | 45 | +311.9 ps | 3 | `apb_psel` to `qactive` |
| kt_power | 127, 7 of them clock gates | +545.8 ps | 1 | `ring_out_ack` to the ring level synchronizer |
| kt_inv_ring | 4,690 | +545.9 ps | 1 | `ring_out_ack` to the sender's ack synchronizer |
| kt_inv | 7,672 | +768.7 ps | 14 | `apb_paddr[5]` to the command input register |
| kt_utlb, port 0 to 3 | 94,960 to 96,443 each | +838.1 to +906.5 ps | 28 to 31 | kt_inv's context command or apply register, or an L2 flop, to the install slot, the L2 request register or the write queue |
| kt_regs | 2,540 | +948.0 ps | 11 | `apb_paddr[8]` to a world register |
| kt_l2tlb | 109,053 | +1,167.5 ps | 24 | a copy of the miss queue's read pointer to the request table |
| kt_ptw with kt_pwc | 64,159 | +1,181.2 ps | 24 | the same L2 flop to the walk slot information |
| kt_fault | 9,382 | +1,320.9 ps | 8 | `t_bid[2]` to a fault queue producer index |
| kt_ctx | 24,270 | +1,402.6 ps | 19 | the walker's answer index to a port's written flag |

The ring ports of kt_power and kt_inv_ring are held to a quarter period by the
ring link rule, which gives their single-level paths the smallest slack
inside the units. The previous release's run, with the behavioural clock gates, before the area
cuts of the L2, the walker and the micro-TLB, and with kt_power, kt_inv and
the micro-TLB's glue flattened into the top level, gave 710,761 cells and
+226.2 ps. An earlier run, before kt_inv registered its broadcast, failed
with a worst slack of -303.9 ps (design review DR-23).

## Layout

The full-size design has about 711,000 cells, far more than one layout run
takes on these machines, so `make pnr` lays it out unit by unit with the stock
OpenROAD flow, from `syn/config.mk` and `syn/constraints.sdc`. `make pnr
PNR_TOP=<unit>` runs one unit, and plain `make pnr` runs the units of
`PNR_UNITS` one after another. kt_inv is laid out with its ring node through
the wrapper `syn/kt_inv_node.sv`. Every run goes through synthesis,
floorplan, placement, clock-tree synthesis, routing and the final report at
2.35 ns, with setup and hold timed at both the slow (WC) and the fast (BC)
corner on the extracted parasitics. `scripts/pnr_report.py` then reads the
flow's reports and fails the run on a missing report or line it cannot parse,
an unrouted net, a router DRC violation, or negative setup or hold slack at
either corner. The report also gives the wall-clock minutes of each flow stage, and the
step in which an unfinished run stopped. A run uses `PNR_THREADS` threads (4
by default) and writes to `build/pnr_<unit>`.

The seven clock gates are `ICGx1_ASAP7_75t_R` cells in the layout. Clock-tree
synthesis balances their clock pins with the flops, and the timer checks each
enable as a clock-gating check against the cell's own setup and hold times.
The report gives the worst enable check and, for kt_power, the spread of the
clock latency at its seven gated-clock outputs.

### Results

| Unit | Sizes | Cells | Area | Utilization | Unrouted nets | Router DRC | WC setup WNS / TNS | WC hold WNS / TNS | BC setup WNS / TNS | BC hold WNS / TNS | Clock skew, setup, WC / BC | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| kt_regs | full | 3,081 | 390.9 µm² | 44.2% | 0 | 0 | +158.7 / 0.0 ps | +5.3 / 0.0 ps | +310.5 / 0.0 ps | +22.0 / 0.0 ps | 20.9 / 11.6 ps | `make pnr PNR_TOP=kt_regs` |
| kt_power | full | 224 | 24.2 µm² | 52.2% | 0 | 0 | +3.2 / 0.0 ps | +89.4 / 0.0 ps | +79.0 / 0.0 ps | +48.0 / 0.0 ps | 36.1 / 15.9 ps | `make pnr PNR_TOP=kt_power` |
| kt_fault | full | 10,287 | 1,437.6 µm² | 43.3% | 0 | 0 | +233.0 / 0.0 ps | +54.7 / 0.0 ps | +312.8 / 0.0 ps | +48.1 / 0.0 ps | 20.1 / 12.9 ps | `make pnr PNR_TOP=kt_fault` |
| kt_inv_node | full | 12,980 | 1,819.1 µm² | 38.9% | 0 | 0 | +15.0 / 0.0 ps | +65.2 / 0.0 ps | +69.6 / 0.0 ps | +40.1 / 0.0 ps | 19.7 / 13.2 ps | `make pnr PNR_TOP=kt_inv_node` |
| kt_ptw | reduced | 28,111 | 4,123.8 µm² | 41.5% | 0 | 0 | +34.1 / 0.0 ps | +44.7 / 0.0 ps | +321.2 / 0.0 ps | +25.8 / 0.0 ps | 29.5 / 20.1 ps | `make pnr PNR_TOP=kt_ptw KT_F=syn/reduced/kt.f` |
| kt_utlb | reduced | 64,583 | 9,172.0 µm² | 41.1% | not ended | not ended | +14.3 / 0.0 ps after global routing | not timed | not timed | +48.2 / 0.0 ps after global routing | 35.2 ps / not timed | `make pnr PNR_TOP=kt_utlb KT_F=syn/reduced/kt.f` |

Cells are the standard cells of the final layout without fill, and area and
utilization are theirs in the core. Each run above passed every check of
`scripts/pnr_report.py` except kt_utlb's, whose detailed routing had not
ended, so its row gives the figures after global routing (see below).
The kt_regs run took 50 minutes on an 8-core machine
that several other builds were sharing, 34 of them in detailed routing,
kt_power took 17 minutes with 2 threads, and kt_fault 33 minutes with 2
threads, 25 of them in detailed routing, at a load average of 9 to 16.
kt_inv_node took 49 minutes with 2 threads, 37 of them in detailed routing,
at a load average of 10 to 29 after its first few minutes. kt_ptw at reduced
sizes took 71 minutes with 3 threads, 53 of them in detailed routing, at a
load average of 6 to 20, and detailed routing peaked at 9.5 GB.

kt_regs was laid out before the budgets counted from the clock at a flop of
the unit (see Port budgets), with every port delay counted from the clock
port, and has not been rerun since. kt_power was laid out on this release's
RTL, with its ring levels sampled once and the ring ports timed by the link
rule (see Ring link timing in the interface specification).

kt_fault was laid out on this release's RTL, in which a record that finds its
queue full waits one cycle and is dropped only if the queue is still full. It
used the budgets that `syn/constraints.sdc` held before the interface stated
the arrival of `rst_n`, from a `make budgets` run that failed on 31 groups of
reset paths, none of them kt_fault's own. Neither clock-tree synthesis nor the repair
after global routing found a setup or hold violation to fix. Its worst setup
path is the reset feed-through from `rst_n` to `idle` (+233.0 ps at WC),
which uses 146.0 ps of the 379 ps that the two port budgets leave it. The
worst flop-to-flop setup slack is +1,054.0 ps at WC, into a world's record
slot, and the worst hold slack is +48.1 ps at BC, from a world's record
address register to the AW address register. An earlier kt_fault run, with
every port delay counted from the clock port, stopped in clock-tree synthesis
with -101.5 ps of hold slack at the record buffer flops after 2,118 hold
buffers, because their clock came about 100 ps after the port's through the
new tree. That is why the budgets now count from a flop's clock.

kt_inv_node was laid out on this release's RTL with the same earlier
budgets, in which 3 of its groups on reset paths did not fit. Neither
clock-tree synthesis nor the repair after global routing found a setup or hold violation to fix. Its worst setup path is the
reset feed-through from `rst_n` to `ctx.apply` (+15.0 ps at WC, +5.9 ps in the
global-routing estimate), which uses 109.0 ps of the 124 ps that the two port
budgets leave it. The worst flop-to-flop setup slack is +810.7 ps at WC,
from kt_inv's command input register to an entry of the first bank's queue,
and the worst hold slack is +40.1 ps at BC, from the ring node's slot table
to its output data register. The unit has no clock gate, so the report has
no enable check for it.

kt_ptw with kt_pwc was laid out on this release's RTL at the reduced sizes
(see Large units), with the same earlier full-size budgets as kt_fault and
kt_inv_node, which gave `walk.req` an arrival of 1,582 ps (837 ps in the
budgets now in `syn/constraints.sdc`). Neither clock-tree
synthesis nor the repair after global routing found a setup or hold
violation to fix. Its worst setup path (+34.1 ps at WC, +5.7 ps in the
global-routing estimate) starts at the requesting port number of a walk
request (`walk.req[149]`), goes through the attach compare against the live
walks and the lowest-match select, and ends at the stream ID of walk slot 2.
It uses 697.8 ps of the 768 ps that the input budget of `walk.req` leaves
it. The worst flop-to-flop setup slack is +966.5 ps at WC, from the walk
pipeline's step slot to a slot's walk state. A timing run by hand on the
final database, not part of any make target, has the worst path from
`rst_n` (to `table_port.r_ready`) at +477.8 ps at WC. The worst hold slack is
+25.8 ps at BC, on the PTE check result passing from the second to the third
stage of the walk pipeline. The unit has no clock gate, so the report has no
enable check for it. Note that the attach compare is one of the searching
paths that the reduced sizes make shallower. Its lowest-match select spans
four slots here and eight at full size, so the full-size walker can be
expected to have less than these 34.1 ps on that path.

The first kt_ctx run stopped at pin placement. kt_ctx sends its 16-entry
descriptor table (3,184 bits) to each of the four ports, so the unit alone
has 13,811 port bits, and a die at 40% utilization has room for 3,616 pins at
two tracks a pin on one layer pair. Synthesis also adds about 10,100
buffers to drive the four copies. `syn/config.mk` now places kt_ctx's pins on
two layer pairs at one track on a die at 30%. The second run (`make pnr
PNR_TOP=kt_ctx`, on the previous release's RTL) placed all 13,811 pins in
the 14,592 places, and global routing left no overflow. Pin access for the
13,813 terminals took about 25 minutes in each of global and detailed
routing, and global placement ran 31 routability iterations in 39 minutes.
After global routing the worst setup path was the reset feed-through from
`rst_n` to `ports[0].desc_fill_valid` (+19.5 ps at WC, estimated), and the
worst hold slack +52.6 ps at BC. Detailed routing had 12,891 violations after
its first iteration and had not ended 3 h 25 min after the start, at a load
average of about 20, so the unit has no results row yet. A wrapper that
brings the table out once would say more about the full design.

kt_utlb was laid out on this release's RTL at the reduced sizes (see Large
units), with the full-size port budgets now in `syn/constraints.sdc`. Its
synthesis gave 64,210 cells, and the die is 22,955 µm² at 40% utilization.
Clock-tree synthesis found no setup or hold violation to fix. The repair
after global routing found 77 endpoints with setup violations, the worst at
-44.8 ps, and fixed them with one buffer, four larger cells and two pin
swaps. Global routing left no overflow. The run took 33 minutes up to
detailed routing with 4 threads (17 of them in global routing, 11 of those
in pin access), at a load average of 2 to 20. Detailed routing had 12,222
violations at 80% of its first iteration and used 18.5 GB of the machine's
24 GB. It had not ended 56 minutes after the start and was stopped, so the row above gives
the global-routing report, which times setup only at WC and hold only at BC.

In that report the worst setup path (+14.3 ps at WC) starts at the
descriptor fill from kt_ctx (`ctx.desc_fill[106]`), which the read pipe
compares with the stream and world of its stage-1 request, and goes through
the pipe's miss (`ar_miss_valid`) to the search for a free pending tag in
kt_utlb_pages. A write miss of the same cycle can share the read's tag, so
the write's tag and its filled flag (`aw_filled`) wait for that search, and
the path ends in the write pipe's stage-1 entry at a request register of the
write queue (`u_write.u_queue.req[1][126]`). It uses 1,516.9 ps of the
1,572 ps that the input budget of `ctx.desc_fill` (778 ps) leaves it. The
same path is the worst of the full-size `make synth SYNTH_TOP=kt_utlb`, at
+137.0 ps without wires. The free-tag search spans four tags here and eight
at full size, so the full-size port can be expected to have less slack on
this path after layout. The path may be false, though. By the RTL a request
looks up the micro-TLB only when its descriptor was found in cycle 0
(`s1_lookup`), so a late descriptor never makes a miss in the same cycle,
and `aw_filled` uses the write's tag only when the write joins an older
miss, in which case the read's search does not change it. We read this from
the RTL and have not timed the path under these conditions. The worst
flop-to-flop setup slack is +302.2 ps at WC, from the W buffer's head
pointer to the write queue, and the worst hold slack is +48.2 ps at BC, on
a `same_older` flag of the write queue that feeds back to itself. The unit has no clock gate.

In the kt_power layout the seven clock-gating cells and the flops that drive
their enables share one tree (the skew above includes the cells' clock
pins). The clock latency at the seven gated-clock outputs lies between 65.1
and 129.4 ps at WC and between 53.9 and 116.4 ps at BC, a spread of 64.3 and
62.5 ps that the top-level tree must absorb. Every enable is timed as a
clock-gating check, with worst slacks of +809.1 ps (setup) and +144.3 ps
(hold) at WC and +924.9 ps and +83.0 ps at BC.

### Port budgets

A unit laid out alone does not see its neighbours, so each port gets the time
that the full design leaves it. `make budgets` times the netlist of a full
`make synth` with `syn/budgets.tcl` (slow corner for maximum delays, fast
corner for minimum delays, ideal clocks, no wires) and writes the budgets
into the generated part of `syn/constraints.sdc`. An input gets the latest
arrival of the driving unit's output plus a wire margin of 150 ps, and at
least the earliest arrival. An output gets the receiving unit's path from
that input to its first flop, setup included, and its hold requirement as the
minimum. The margin stands for the wire between two placed units and the skew
between their clock trees. Every port group takes the worst of its bits.
Every delay counts from the clock as it reaches one flop of the unit (the
SDC's `-reference_pin`), which stands for a top-level tree that gives every
unit the same insertion delay.

`rst_n` is timed like any other input, from the arrival that the interface
specification gives for it (Reset timing). The instance has no reset
synchronizer of its own, and the integrator drives `rst_n` from a synchronizer
flop on `clk` placed next to it, so `rst_n` arrives at most 235 ps and at least
35 ps after the clock edge. Every unit's `rst_n` gets a budget of 385 ps (the
arrival plus the margin) with a minimum of 35 ps.

We ran `make budgets` on the netlist of a full `make synth SYNTH_THREADS=2`
of this release's RTL. It derived 315 port groups from the full design, and
all 315 fit. The tightest is the path from `apb_psel` through kt_power to
`qactive`, which leaves 161.9 ps beyond the margin, and the L2's fill into
the micro-TLBs arrives at 493.5 ps with 439.7 ps to spare. 34 groups keep
the flat share of a client port (30% of the period, 5% as the minimum). Most
are constant (tie cells, such as the `busy` inputs of kt_inv and the fixed AW
fields of the table port) or read by no unit (such as the ports' `written`
flags). The other six are the ring ports of kt_inv_node, which the timing
constraints hold to the ring link rule instead, in a unit run as in the full
design, so the flat share never applies to them. No real connection is left
without a derived budget. kt_fault's reset path to `idle` now has 920 ps
between its two budgets, up from 379.

The run before, on a netlist from before this release's RTL changes and with
`rst_n` at the 30% share of a client port, failed on 31 groups (design review
DR-53). Each was on a path from `rst_n` through a unit output gated with
`rst_n` (for example the L2's fill valid into the micro-TLBs), with 64.6 ps or
more of slack in the full design but less than the 150 ps margin once the
reset arrived at 705 ps.

### Large units

kt_utlb (about 98,000 cells per port), kt_l2tlb (107,000 after its area
cut) and kt_ptw with kt_pwc (68,000) are each past what one run can take here, where about 30,000
cells route in an hour and 60,000 cells need 18 GB. We lay them out at
reduced sizes from a variant of the size package (see Reduced sizes) that
keeps every structure and data width and shrinks only the entry counts, to
bring each unit to about 30,000 cells:

| Unit | Full size | Reduced size |
|---|---|---|
| kt_utlb | `UTLB_ENTRIES` 32, `PEND_TAGS` 8, `WBUF_BEATS` 16 | 8, 4, 8 |
| kt_l2tlb | `L2_SUPER_ENTRIES` 64, `L2_CTX_ENTRIES` 16, way macros unchanged | 16, 4 |
| kt_ptw | `WALK_SLOTS` 8, `PWC_S1_ENTRIES` 32, `PWC_S2_ENTRIES` 64 | 4, 8, 16 |

kt_ptw with kt_pwc has 28,111 cells at these sizes and has been laid out
with the full-size port budgets (see Results). kt_utlb comes to 64,210 cells
at these sizes, not 30,000, against 98,396 at full size in
`make synth SYNTH_TOP=kt_utlb`. Its entry array shrinks from 23,536 to 6,247
cells, but its two request queues (22,832 cells) keep their depth of 8
(`QUEUE_DEPTH` in `kt_utlb_pkg`), and the pipes, the pending-tag slots and
the W buffer lose only about a third. Its layout has not ended (see
Results). kt_l2tlb is not laid out in this release.

The flop arrays and their search logic are what make these units large, while
the paths between them and the pipelines around them stay the same at fewer
entries. Note that a smaller array also has fewer levels in its compare and
priority trees, so a reduced-size layout understates the depth of the
searching paths by a few gates. Those paths are timed at full size by
`make synth`, which has them at +552.5 ps or more. The worst setup path of
the kt_ptw layout is one of them, the attach compare of a new walk request
against the walk slots.


## Reduced sizes

Every structure size lives in `rtl/pkg/kt_size_pkg.sv`, and `kt_pkg` takes its
constants from there, so that a build for layout or gate-level simulation can
swap that one package and change no RTL. `syn/reduced/` holds such a variant
with its own file lists, `syn/reduced/kt.f` for synthesis and
`syn/reduced/kt_sim.f` for simulation, which `make lint` checks against the
product's lists. `make synth KT_F=syn/reduced/kt.f` synthesizes it, and
`make test KT_SIM_F=syn/reduced/kt_sim.f` runs the tests on it and reports
the tests of `dv/tests/reduced_skip.list` as skipped, each with the size that
it depends on, and `make regress` ends with this run. The command queue proof
also runs on the reduced package (`kt_inv_queue_reduced` in `make formal`).
The four ports, every bus width and the register map stay as they are.

| Constant | Product | Reduced |
|---|---|---|
| `UTLB_ENTRIES`, micro-TLB entries per port | 32 | 8 |
| `PEND_TAGS`, pending pages per port | 8 | 4 |
| `WBUF_BEATS`, W hold buffer beats per port | 16 | 8 |
| `CTX_ENTRIES`, descriptor cache entries | 16 | 4 |
| `DESC_TRACKERS`, descriptor fetch trackers | 8 | 4 |
| `L2_WAYS`, `L2_BANKS`, `L2_SETS` | 4, 2, 128 | 4, 2, 128 |
| `L2_SUPER_ENTRIES`, superpage entries | 64 | 16 |
| `L2_CTX_ENTRIES`, L2 context table entries | 16 | 4 |
| `WALK_SLOTS`, concurrent walks | 8 | 4 |
| `PWC_S1_ENTRIES`, `PWC_S2_ENTRIES` | 32, 64 | 8, 16 |
| `CMDQ_DEPTH`, command queue entries per bank | 8 | 4 |

The L2 keeps its 128 sets. `kt_ram_sp` maps only a 128 x 64 array onto the
`fakeram7_128x64` macro and builds any other depth from flops, and eight way
arrays of 32 sets would add 16,384 flops, far more than the valid, tag and
replacement flops of the 768 entries that they would remove. The widths that
follow from the sizes (pending tag, walk slot, descriptor tag, context tag, set
index) are derived in `kt_pkg`. The descriptor reads take the table-port IDs
above the walks' own, so at reduced size they use `t_arid` 4 to 7, and
`WALK_SLOTS` must stay a multiple of four. The unit packages
hold a few sizes of their own that the variant does not change: the pending
request queue and the W order queue of a port (`kt_utlb_pkg`), the L2 miss
and install queues (`kt_l2tlb_pkg`) and the four descriptor fetches of the
walker (`kt_ptw_pkg`).

## Gate-level test

`make gatesim` runs one top-level test on a synthesized netlist in Icarus
Verilog, outside CI. It uses the platform's ASAP7 cell models of the typical
corner and the project's own model of `fakeram7_128x64`, because the
platform's fakeram7 Verilog files are empty stubs. By default it takes the
netlist of the gate-level size variant in `syn/gate/`, which `make
synth-gate` (that is `make synth KT_F=syn/gate/kt.f
SYNTH_DIR=build/synth_gate`) writes, and `GATE_NETLIST` names another. The
target fails on a missing file, a port width mismatch, a time-out
(`GATE_TIMEOUT`, 7,200 s) or a run without its PASS line, and it prints the
compile and run times.

Icarus did not finish the full-size netlist (about 711,000 cells) within an
hour, nor the reduced-size one (391,784 cells) within 9 minutes, so the
gate-level run has a size variant of its own, which changes constants only.
It keeps every structure at the smallest size that the derived widths allow:
2 micro-TLB entries, pending pages, W buffer beats, descriptor cache entries
and trackers, superpage entries, L2 context entries, walk cache entries and
command queue entries. The walk slots stay at 4, a multiple of four, and the
L2 keeps its 4 ways, 2 banks and 128 sets, so that the eight way macros are
in the netlist.

The testbench (`dv/gate/tb_gate.sv`) keeps to the SystemVerilog that Icarus
takes. Every flop of the netlist starts at X, and reset is held for 20
cycles. The two ring registers that reset leaves alone by design (the last
phase taken and the RESET generation) are forced to a power-on value over the
first edges of reset in the netlist build, because the interface allows any
value there. An APB requester then programs the stream tables and enables
both worlds. Tasks build the stream descriptors and nested
Sv39-over-Sv39x4 tables in a table memory, with 4 KiB and 2 MiB pages at
both stages, and each port has its own stream (ports 0 and 2 secure, 1 and 3
normal). Each port runs a random mix of reads and writes of one to four
beats against its own downstream memory, with backpressure on every channel.
After the first 24 transactions per port, port 0 alone uses a page that it
then remaps, invalidates by address and syncs, so that the page is cached at
the invalidation even at these sizes, and then uses it again in the next 12.
The ring is looped back, as for a standalone instance.

The expected physical address of every request comes from the testbench's
own walk of its memory image. Every downstream address, length and
passed-through field, every write beat and every client response is checked,
and the table port must see no write. The test fails on a mismatch, on a
200,000-cycle watchdog, on any control output that is off its reset value from
the second cycle of reset on, and on any control output or status read that
is X or Z after reset. The controls are every VALID and READY of the client
and downstream ports (BVALID and RVALID included), the table port's valids
and readies, PREADY, PSLVERR, both ring req and ack, both interrupts,
QACCEPTn, QDENY and QACTIVE.

| Run | Result |
|---|---|
| Testbench against the gate-size RTL in Verilator (not a netlist), built by hand with `verilator --binary` | pass, 2,560 cycles, 144 transactions, 465 table reads |
| The same with the invalidation command left out | fails on the remapped page's downstream addresses, as it should |
| `make synth-gate SYNTH_THREADS=2` | 265,006 cells (40,114.3 µm² with the eight macros) in 27 minutes, 7 `ICGx1_ASAP7_75t_R` cells and no other latch, 425 MHz met at the slow corner with +311.9 ps (`apb_psel` to `qactive`), worst flop-to-flop slack +940.1 ps. The reset check passes: 42,580 flops, 32,991 of them without reset in 156 listed arrays, and every flop without an RTL name proved to copy a FIFO read pointer or kt_fault's `burst_world_q` |
| `make gatesim` on that netlist | pass from X: 2,398 cycles, 144 transactions, 466 table reads, the sync completed at cycle 1,639, no X on any control output. Compile 16 s, run 169 s |

Both netlist runs were made on the RTL of the release before, whose L2
pipeline was one stage longer. On this release's RTL `make synth-gate` gave
267,092 cells, +311.9 ps and a passing reset check, and `make gatesim` on
that netlist had not ended when this release was cut, so the gate-level test
of this RTL is not run. The runs before had the L2's
context lookups ahead of the grant and the walker's attach compare off the
slot writes. The arrays that the RTL resets as packed words keep every reset
in this netlist (the micro-TLB epoch and downstream counters and the L2 valid
and LRU bits). kt_power's state is kept binary, so Yosys adds no copy of it.

## Known issues

Each line is a failing check, a missed or unmeasured target, a weakness or a
feature not built yet, with its reason.

Tests and proofs

- `raster_trace`, the three-row excerpt of the raster decode trace that runs
  in CI, misses the stall target (5.84% of address cycles against 3%),
  while the whole frame of `make raster-frame` meets it with 0.56%. The
  excerpt starts from cold caches, and its first pages walk one after another
  (the descriptor read and first nested walk, then the first pages of the
  metadata, the second reference frame and the bitstream), because the
  client's read channel is in order. Page P + 1 of each stream's first page
  also walks on demand, since a prefetch of P + 2 never covers it. A whole
  frame spreads these over about 1.3 million address cycles.
- Under the traffic of `qch_random` and `qch_stop_ring_traffic` the
  instance can hold forwarded SYNCs for drains of 6,000 to 14,000 cycles, and
  on some seeds it is busy at every request of the traffic phase. Over seeds
  1001 to 1025 of `make regress`, 7 runs of `qch_random` had no accept and 8
  runs of `qch_stop_ring_traffic` no stop while the traffic ran. Both tests
  therefore end with requests made once the traffic is quiet and QACTIVE has
  stayed low for 8 cycles, which must be accepted. An accept under traffic,
  or a stop ended by ring_in req while the clients work, is counted but not
  required. In those runs no request was denied after three cycles of
  QACTIVE low with `ACCEPT_ENABLE` set, which the Q-Channel monitor now
  fails, so the denials under traffic found the instance busy. The drains
  last as long as the walker takes to serve the older requests (see the
  drain item under Design).
- `ring_clock_triple` seed 1009 once reported that the instance forwarded
  the RESET of its ring_in neighbour after dropping an INV of that neighbour.
  The directed test `ring_in_reset_null_ack` gives the same report on every
  seed through a fault of the ring model, which credited an INV whose
  handshake a reset had cut short to the null after the reset (design review
  DR-45). The model is fixed and both tests pass, but the old run of seed 1009
  was not repeated on its build, so this is the likely cause rather than a
  proven one.
- A ring neighbour outside the `RING_SETTLE` rule (a slower clock than the
  setting covers, or an ack later than its reaction time A allows) is not
  supported. Its late ack after our reset can end our null and lose the next
  message. The instance cannot tell such an ack from a real answer, so the
  RTL has no check, and the top-level ring model reports it
  (`ring_clock_late_ack_outside`).
- `make formal` lists two properties of `kt_ring_link` as known failures in
  `dv/formal/known_failures.list`. With the two clocks free, a late ack of a
  handshake cut by a sender reset can end a later handshake, because no
  settle time covers an unbounded clock ratio. `kt_ring_link_bounded`
  (ratio up to 2, settle 10) and `kt_ring_link_quarter` (ratio up to 4,
  settle 16) prove them. The link proofs run each clock as an enable of the
  solver's step, model no metastability and have no late-committing
  receiver, so a reaction time above zero rests on the top-level tests.
- The link handshake properties have no bound checker in simulation. The
  ring unit testbench checks delivery at both ends of every link instead.
- The drain bound of `kt_inv_drain_bound` (18 cycles) holds for units that
  stay busy at most 3 cycles and end the work of a left epoch within 3. Later
  syncs that join a waiting bump lengthen an earlier drain, and only the
  limit of six open drains stops that growth.
- The kt_fault proofs take queues of up to 8 records, and the index proof
  assumes that software moves `FQ_CONS` only forward over written records.
  The kt_power proof leaves the units' idle inputs free, so that the
  instance stays idle while stopped rests on the closed ports and on ring
  neighbours that raise ack only in answer to req.
- While the instance has local commands waiting, the ring model yields to
  its turns, so the ring brings almost no arrivals (none in the phases of
  `l2_hit_under_inv` and `l2_hit_four_ports` with both queues full and the
  ring flooded). The ring reaches its full rate only once the queues are
  empty, which both tests measure as a phase of its own.
- `miss_write_progress` does not reproduce the 35,000-cycle wait of a write
  behind steady read misses that the walker-order fault gave (its worst on
  the old RTL was about 10,000 to 19,000 cycles, under its 20,000-cycle
  check), and it fails on the old RTL through its sync bound instead.
  `tb_utlb` (l2_request_order) shows the starving write itself.
  `gate_ctx_reuse` reaches the tag case at the gate-level sizes on seed 21
  only of seeds 1 to 26, and it runs at those sizes only in `make regress`.
- At the reduced and gate-level sizes the L2 unit tests accept fewer hits
  (at least 20 where full size asks for 1,000) and no longer insist on a hit
  where the tables cannot hold the working set. They still fail on any hit
  of a cleared entry. At the reduced size four older `tb_utlb` cases
  (hit_latency, l2_hit_latency, dr02_same_cycle, inv_stale) and two `tb_ptw`
  cases (desc, desc_overlap) fail on fixed page counts and IDs that assume
  the full sizes. Twelve `tb_regs` cases fail there too, because they expect
  8 free entries in CMD_STATUS and the reduced command queue holds 4, and so
  does `tb_ctx` (ctx_both_worlds, "streams 20 to 29 not one slot each"),
  whose cause was not traced. That run is outside CI.
- The secure-flush measurement bounds the clear time by its earliest probe,
  2 cycles after the write, rather than giving the exact cycle.
- Mutants m10 and m12 survive their tests and are waived with reasons in
  `dv/mutants/waivers.txt`. m03 and m17 survive too and are proved
  equivalent by eqy (`dv/mutants/prove.sh`). m11 left the table when the
  walk caches were rewritten, and m02 when the micro-TLB's searches became
  one, and m31 and m32 were drawn in their places.
- On the reduced-size build syncs do not complete while client traffic
  goes on. In `make test KT_SIM_F=syn/reduced/kt_sim.f`, 13 of the 16 runs of
  `rand_inv_sync`, `qch_random`, `ring_clock_quarter`, `ring_clock_triple`,
  `reset_neighbour_links` and `qch_stop_ring_traffic` fail (a sync of the
  first round does not complete, a neighbour's RESET does not come back, or
  no stop is ended by a ring req), and only `ring_clock_triple` (both seeds)
  and `ring_clock_quarter` seed 102 pass. Built without coverage, as
  `make regress` runs it, 11 of the 16 fail, and so does `gated_test_enable`
  seed 41 (a Q-Channel request with test_enable high is denied), which
  passes with coverage and was not traced. No unit holds a drain for work
  it need not wait for. The open count of the left epoch is that of the
  ports' pending queues, which are full at every bump (8 requests per
  direction and port), and most of those requests need a walk. The tests
  use 14 contexts and streams, more than the reduced L2 context table (4
  tags) and descriptor cache (4 entries) hold, and the ring noise
  invalidates often enough that most walks end stale and fill no cache.
  Four walk slots answer 23 to 87 walks per drain, averaging 640 to 1,370
  cycles each, so the 17 to 93 older requests take 5,500 to 18,500 cycles
  to leave, while at most 20 newer ones finish ahead of them. In
  `rand_inv_sync` and `qch_random` the ring noise sends a SYNC about every
  1,100 cycles for 50,000 to 60,000 cycles, and the two-slot forward buffer
  lets at most two SYNCs share a bump, so the SYNCs queue at the neighbours
  and the instance's own SYNC waits behind them for longer than the 200,000
  cycles the tests allow. The other failing runs also wait on SYNCs held
  for their drains, but they were not traced further. We measured the drain
  figures with temporary monitors in a reduced-size build without coverage
  running `rand_inv_sync` seed 31, and removed them afterwards. This run is
  part of `make regress`, outside CI.
- `make model` took 384 s for the ring model, past the five minutes we aim
  for. Only the link model was rerun on this release, after the sender's
  load and req became separate steps. The ring model
  checks the RESET generation in one order of three resets and still models
  the link with the receiver's old discard rule. The turn model has no
  resets, so the turn bound is checked only in runs without resets, and the
  top-level ring model never becomes hungry itself, so the instance's own
  yields are exercised only in `tb_ring`. The pipeline model starts at the broadcast that the units
  see, so kt_inv's broadcast register and the one-cycle-late clears of the L2
  and walk caches are outside it.

Design

- Back-to-back steps of the walk pipeline run at half rate (3 steps in 6
  cycles).
- The L2 takes one lookup a cycle, so misses that reach it together wait
  for each other. Four same-cycle misses (one per port) meet the L2 hit
  budget of 8 with 5, 6, 7 and 8 cycles. A read and a write miss on each
  port in one cycle are eight lookups, valid downstream after 5 to 12 cycles
  (13 for the last with one invalidation of another context applying), so
  the writes miss the budget (`l2_hit_eight_misses`, listed in
  `dv/tests/known_issues.list`). An L2 hit also waits
  one cycle for each install, invalidation read or prefetch that has waited
  the age limit and goes ahead of it, at most two in a row, which is
  reasoned from the pipeline and not measured at the top.
- A superpage hit in a context that also holds 4 KiB entries enables one
  SRAM bank, because the SRAM read starts before the superpage compare to
  keep the L2 hit at 5 cycles. Over the whole raster frame the micro-TLB
  hit rate fell from 99.97% to 99.73% and the stalls rose from 0.56% to
  0.99% with the shorter L2 pipeline (`make raster-frame` on both), with the
  same number of table reads (297 against 293). Both still meet their
  targets. Over rows 0 to 7 the L2 answered 343 more micro-TLB misses than
  before. The cause is not found: the port's handling of a fill two cycles
  after its L2 request was read and tested in `tb_utlb` without a fault.
- `l2_super_inv_four_ports` (four ports reading superpages while every
  superpage scope invalidates them, from the APB and from the ring) fails
  with an illegal message on `ring_out` reported by the ring model. The test
  is new and the failure is not yet traced to the design or to the test's
  use of the ring model. It is listed in `dv/tests/known_issues.list`.
- `make regress` on this release's RTL ran 2,300 seeded runs with 4
  failures: `rand_mixed` and `rand_mixed_gated` on seeds 1015 and 1017 each
  lose one normal-world fault record of a stage-1 fault while OVERFLOW reads
  clear (the client still gets SLVERR). Both seeds pass on the RTL with the
  longer L2 pipeline. Our unconfirmed reading is a race between a
  speculative prefetch walk that faults silently and a demand miss to the
  same page that takes its answer, which the earlier L2 answer exposes. The
  same run's reduced-size pass had 10 failures, mostly syncs that did not
  complete (`ring_clock_triple`, `ring_clock_quarter`, `qch_random`,
  `rand_inv_sync`, `reset_neighbour_links`, `l2_hit_four_ports`,
  `l2_hit_under_inv`, `gated_test_enable`), which were not compared with the
  release before at that size.
- A node whose only waiting local message is a RESET or a message to send
  again gets no turn, so its wait has no bound under saturating traffic
  (design review DR-33). A reset neighbour's RESET also waits behind SYNCs
  held for their drains, up to 34,593 cycles in `reset_neighbour_links`. In
  `ring_clock_triple` seed 1009 three SYNCs ahead of a neighbour's RESET are
  held for about 9,200, 8,300 and 2,500 cycles, each drain ending a few
  cycles after the last older client request completes under 50 to 400
  cycles of memory latency. The ring tests allow a neighbour's RESET 200,000
  cycles to come back, a test budget and not a figure of the specification.
- Under the random traffic and ring noise of the ring and Q-Channel tests a
  drain lasts as long as the walker takes to serve the older requests. At
  the bump of a drain longer than 5,000 cycles, 14 to 123 client requests of
  the left epoch are outstanding, most of them L2 misses. Cold nested walks
  read 10 to 15 PTEs at 50 to 400 cycles each and take 1,800 to 3,900
  cycles, and walks that end stale fill no walk cache, so the eight slots
  mostly answer 45 to 90 walks in such a drain, which takes 5,000 to 12,000
  cycles. The round-robin picks of the pending slots and of the L2 let newer
  misses of other slots and ports through the walker before the last older
  one, which lengthens some drains (one drain of `qch_random` seed 40 waited
  9,370 cycles for 34 older requests while 64 walks were answered). Each
  such wait is bounded by one turn of each pick, which we argue from the
  RTL and did not measure. Once the traffic ends the held SYNCs drain in a
  cycle or two each. One drain of `ring_clock_triple` seed 1009, after its
  round's traffic had ended, waited 6,378 cycles for four reads of one ID on
  one port while the walker answered only three walks of about 2,500 cycles
  each, and why those walks ran one after another was not traced. These
  figures come from temporary monitors in builds without coverage running
  `rand_inv_sync` seed 31, `qch_random` seed 40, `ring_clock_triple` seed
  1009 and `qch_stop_ring_traffic` seed 1025, whose random initial values
  differ from those of `make test`.
- A request that fails its access check on a cached or fresh entry is
  re-walked every time, because faults are not cached.
- With 4 KiB pages at both stages the walker, not the micro-TLB, bounds the
  trace (design review DR-14).
- The W order queue of a port holds 16 writes. That size is argued from the
  8-entry pending queue and the trace rate, not proved.
- `RING_SETTLE` must be sized by the integrator for the slowest neighbour
  clock and the downstream receiver's reaction time. The ring checker only
  checks its range (15 to 4,095). The RESET
  generation is 8 bits, so it wraps after 256 resets of one node while an
  old RESET of that node is still on the ring.
- The whole-frame raster figures were measured with `make raster-frame`
  before kt_inv's broadcast register, the L2 and walker area cuts, the ring
  link changes and this release's fair picks. The CTU-row excerpt in CI was
  run on this release.
- The ring link's data-to-req rule rests on the constraints that the
  integrator places on each link (see Ring link timing in the interface
  specification). Simulation and the proofs have no wire delay, so they
  check only that the sender loads data a cycle before req.

Area, synthesis and layout

- The micro-TLB misses the area aim of half its size after two attempts.
  Sharing one search comparator per entry among invalidation, install
  overlap and the prefetch probe, and selecting only the hit fields that the
  pipe reads, brought one port from 113,323 to 101,061 cells in
  `make synth SYNTH_TOP=kt_utlb` (-10.8%, worst slack +154.9 ps). What holds
  the rest is 13,745 flops, each with a load select because the ASAP7 flops
  have no enable, the W buffer (15,522 cells), the two lookup ports and the
  95-bit descriptor-set select of each pipe. Clock gates on rows of held state
  or a context table that entries point into would go further and were not
  tried.
- kt_l2tlb and kt_ptw with kt_pwc were cut by 20% and 13% in unit runs (see
  the Area parts of "Misses" and "Walks" in the Keene-TLB architecture).
- `make pnr` has passed for kt_regs, kt_power, kt_fault and kt_inv_node, and
  for kt_ptw at reduced sizes. kt_regs was laid out with the budgets from
  before they counted from a flop's clock. kt_power's layout has +3.2 ps of
  setup slack at WC, on its own RTL of this release. The kt_ctx layout fits
  its pins and routes globally without overflow, but its detailed routing
  had not ended after more than two hours (12,891 violations after the first
  iteration). Its best figures are the global-routing estimates, +19.5 ps of
  setup slack at WC and +52.6 ps of hold slack at BC. kt_fault and kt_inv
  with its ring node (kt_inv_node) were laid out on this release's RTL, and
  they and kt_ptw (below) are the only layouts of this release. They used the
  budgets from before the interface stated the arrival of `rst_n`, from a
  `make budgets` run that failed on 31 groups of reset paths, and have not
  been rerun with the budgets now in `syn/constraints.sdc`. The worst setup slacks of kt_fault and
  kt_inv_node are +233.0 ps and +15.0 ps at WC, on the reset feed-throughs
  from `rst_n` to `idle` and to `ctx.apply`, which the two budgets leave 379
  ps and 124 ps. kt_l2tlb has not been laid out, because it is past what one
  layout run can take at full size. kt_ptw with kt_pwc was
  laid out on this release's RTL only at reduced sizes (four walk slots
  instead of eight, walk caches of 8 and 16 entries instead of 32 and 64).
  Its port budgets are the same earlier full-size ones, which gave
  `walk.req` an arrival of 1,582 ps against 837 ps now. A reduced layout understates the depth of the searching paths, and
  the worst setup path of this one (+34.1 ps at WC) is such a path, the
  attach compare of a new walk request against the walk slots. The full-size
  walker has not been shown to meet 425 MHz after layout.
  kt_utlb was laid out only at reduced sizes (8 entries, 4 pending tags and
  8 W beats instead of 32, 8 and 16), with the budgets now in
  `syn/constraints.sdc`, and its detailed routing had not ended after 23
  minutes, with 18.5 GB in use, when the run was stopped. Its best figures
  are the global-routing estimates, +14.3 ps of setup slack at WC and
  +48.2 ps of hold slack at BC. Its worst setup path goes through the search
  for a free pending tag, over four tags instead of eight. The full-size
  micro-TLB has not been shown to meet 425 MHz after layout.
- The port budgets rest on the arrival of `rst_n` that the interface
  specification asks of the integrator (at most 235 ps after the clock
  edge). A reset synchronizer placed further from the instance, or clocked
  from another branch of the tree, makes the reset paths through the gated
  unit outputs miss their budgets. The figure was taken from a hand-run
  OpenSTA timing of one ASAP7 flop and inverter, not from a layout.
- A register behind a unit output that Yosys names after its own wire in a
  unit run, and after the port in the full design, fails the reset check of
  a unit run until its second name is listed in `syn/unreset.list`, as
  kt_fault's two table port registers, kt_ptw's `ar_addr` and the
  micro-TLB's `write_error_done_index` were. Every unit has passed a unit
  run with the list as it stands.
- The minimum input delays are the earliest arrivals of the full design with
  ideal clocks and no margin, so the hold budgets assume that the units'
  clock trees are balanced against each other at the top level. The gated
  clocks are balanced only within the kt_power layout, because no layout of
  the whole block exists.
- The reset check pairs a flop without an RTL name with its named reset flop
  from a random simulation, before the proof. A copy that the simulation
  cannot pair passes on the proof of its own reset alone, which shows that
  it is reset but not which register it copies. A failed proof fails every
  flop that it covers in the module, so the report does not say which one
  is wrong.
