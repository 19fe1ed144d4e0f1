Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported the faults they could
show. A second reading of the plan added DR-17 to DR-21, and the raster
trace and the first synthesis of the whole design added DR-22 and DR-23.
Later architecture changes got the same review. The change to the ring
links and turns added DR-24 to DR-28, and the area cut of the L2 and the walk
caches added DR-29. A review of the closure work added DR-30 to DR-40, the shared search of
the micro-TLB added DR-41, and the budget, gate-level and seed runs that
followed added DR-42 to DR-46. Verification of the closure work added DR-47
to DR-52, and the runs toward the release that followed added DR-53 to
DR-59. The table keeps each
failing case, its severity, the fix now in the design and the test or run
that covers it. "Not covered yet" means that the part is not built in this
release, and the case is in the test plan for that part.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A 16-beat write misses and walks, and a write of another ID that
       misses the micro-TLB but hits the L2 is released first. Its W beats
       cannot enter a buffer full of the first write's beats, and the write
       side hangs.
     - high
     - The W-buffer capacity rule applies to every write that would pass an
       older one, whether it hit or came from the pending queue. Otherwise
       writes issue in client order.
     - ``dr01_wbuf`` (top), ``dr01_wbuf`` of ``tb_utlb``
   * - DR-02
     - A request matches micro-TLB entry 7 in cycle 0, a fill rewrites entry
       7 in the same cycle, and the request uses the new PPN in cycle 1. The
       same holds for a descriptor slot, and for a request that joins a
       pending page as its answer arrives.
     - high
     - A slot written in a cycle is masked out of every match computed
       before the write. A request that meets a pending page in the cycle of
       its answer takes that answer.
     - ``dr02_fill_race`` (top), ``dr02_same_cycle`` of ``tb_utlb``
   * - DR-03
     - A cold walk runs while sixteen other contexts take the context table,
       its tag is reused by another context, and the walk installs under
       the reused tag.
     - high
     - Walks carry the full context and look the tag up when they install.
       A tag is reused only after its flash clear and once no lookup
       carrying it remains in the pipeline.
     - ``dr03_ctx_reuse`` (top), ``context_reuse`` of ``tb_l2tlb``
   * - DR-04
     - A global entry of VMID 1 is hit by VMID 2 at the same address.
     - high
     - A global entry skips only the ASID compare. The L2 keeps global
       entries once per ASID.
     - ``dr04_global_vmid`` (top), ``global_entries`` of ``tb_l2tlb``
   * - DR-05
     - A prefetch of an unmapped guard page faults, and software sees
       records and interrupts for addresses no client used.
     - medium
     - Prefetch walks are speculative and end silently when they fault with
       no demand request attached.
     - ``fault_prefetch_silent`` (top, both fault queues on, records and
       interrupts checked), ``dr05_prefetch_guard`` (top, queues off),
       ``spec_fault_silent`` of ``tb_ptw``
   * - DR-06
     - A walk ends, the address invalidation of its page applies a cycle
       later and the install lands after that. The stale entry survives the
       sync. Likewise for a prefetch fill on its way to a port.
     - high
     - Every carrier of a result is marked stale until it is written, and
       installs and prefetches count in the epoch.
     - ``dr06_install_after_inv`` (top, demand and prefetch walks),
       ``stale_answer`` of ``tb_l2tlb``, ``inv_stale`` of ``tb_utlb`` and
       ``tb_ptw``
   * - DR-07
     - The instance raises ring ack and accepts quiescence before its
       synchronizer sees req fall. The clock stops with ack high and every
       sync in the SoC hangs.
     - high
     - Quiescence needs both ring links at rest, and while stopped QACTIVE
       follows the ring signals.
     - ``power_deny_arriving`` and ``power_wake`` of ``tb_power``, and
       ``qch_ring_in_flight`` (top), which requests quiescence at every
       point of a handshake on each ring link
   * - DR-08
     - A write to a page with D clear and a read of the same page share a
       walk, and the read gets the write's fault.
     - medium
     - A walk returns the leaf, and each requester checks its own access. A
       rewalk for a permission failure never attaches to another walk.
     - ``dr08_read_after_dirty`` (top), ``merge`` and ``faults`` of ``tb_ptw``
   * - DR-09
     - A record waits in the fault writer when quiescence is accepted, so it
       is never written.
     - medium
     - Quiescence also needs the fault writer empty.
     - ``power_deny_busy`` of ``tb_power``, ``a_stopped_idle`` of the power
       checker, and ``qch_deny_fault_record`` and ``fault_quiescence`` (top)
   * - DR-10
     - The interconnect interleaves read bursts without a gap, so a faulted
       read never gets its error burst.
     - medium
     - The error burst waits for a cycle with no burst open, and after 16
       cycles goes out at the next beat boundary.
     - ``dr10_interleave`` (top, measured), ``dr10_interleave`` of ``tb_utlb``
   * - DR-11
     - On 4 KiB pages a page lasts 256 cycles while a prefetch walk takes
       270 to 1,020, so a short prefetch distance stalls on every page.
     - high
     - Prefetch distance of 1 to 7 from the descriptor, and the raster trace
       uses 2 MiB stage-2 pages.
     - ``raster_trace`` (top, measured with PFDIST 2 over CTU rows 3 to 5),
       ``make raster-frame`` (the same trace over the whole frame), and
       ``raster_4k_s1`` and ``raster_4k_s2`` (4 KiB frame buffers with
       PFDIST 2 over rows 3 and 4 and PFDIST 5 over row 3, reported without
       a target)
   * - DR-12
     - The L2 stages were counted from cycle 0, so an L2 hit took 8 cycles
       and any conflict made it 9.
     - high
     - The L2 request leaves from the cycle-1 register and the answer goes
       straight into the downstream register. With the SRAM read started in
       the arbitration cycle (DR-57) the request is valid in cycle 5.
     - ``dr12_l2_latency`` (top, measured)
   * - DR-13
     - Fifteen address invalidations queued ahead of a secure flush delay it
       to about 45 cycles.
     - high
     - A world or all command jumps ahead in its queue and retires the
       invalidations it covers.
     - ``dr13_queued_flush`` (top, measured), ``inv_flush_priority`` and
       ``inv_flush_merge`` of ``tb_inv``
   * - DR-14
     - Four ports on 4 KiB pages at both stages need more walk reads than
       eight dependent walks can issue.
     - medium
     - No change. The trace uses 2 MiB stage-2 pages and the 4 KiB variant
       is reported as a limit of the walker.
     - ``raster_4k_s2`` (top, measured over one CTU row and reported as a
       known limit of the walker). The trace drives port 0 only, so four
       ports streaming together are not run
   * - DR-15
     - Cycle 1 of the micro-TLB held the descriptor select, the context
       compare, a 32:1 select and the checks, about 2.25 ns of 2.35.
     - medium
     - The descriptor select moves into cycle 0 and is registered with the
       request.
     - ``dr15_hit_latency`` (top, measured), ``make synth``
   * - DR-16
     - A 1 GiB stage-1 page over 4 KiB stage-2 pages leaves entries in every
       L2 set, and an address invalidation reads only one set.
     - high
     - Entries record the stage-1 page size, and an address invalidation in
       a context marked splintered becomes a flash clear of the context.
     - ``dr16_splinter`` (top), ``splinter_invalidate`` of ``tb_l2tlb``
   * - DR-17
     - An address invalidation clears the micro-TLBs, and before the L2
       reads the set, a port misses on the page, hits the old L2 entry and
       refills its micro-TLB. The sync then completes with the old mapping
       in the port.
     - high
     - From the broadcast until the L2 set is cleared, every L2 lookup of
       that world is stale from its start and installs nothing.
     - ``invalidate_window`` of ``tb_l2tlb``, pipeline model of
       ``make model``
   * - DR-18
     - A stream with stage 1 disabled hits a global combined entry made for
       another stream of the same world and VMID.
     - high
     - The stage enables are part of the context in every tag and merge
       compare, global entries included.
     - ``stage1_off_global`` (top)
   * - DR-19
     - A ring request arrives as the Q-Channel accepts, the wake-up term
       drops once the synchronizer catches up, and the stopped instance
       never acknowledges.
     - high
     - While stopped, QACTIVE is driven from the raw levels of ring_in req
       and ring_out ack (now in the specification).
     - ``power_dr19`` of ``tb_power``: a ring req or ack raised in the
       cycle of the accept keeps QACTIVE high. ``qch_ring_wake`` (top)
       raises ring_in req in each cycle around the accept
   * - DR-20
     - A node resets with its old SYNC still held downstream, renumbers from
       zero, and takes the old SYNC as the return of a new one.
     - high
     - Settled in *Shootdown ring and sync protocol*.
     - Ring model of ``make model``, ``ring_case1_own_inv_after_reset`` and
       ``ring_case2_early_sync_after_reset`` of ``tb_ring``, and
       ``dr20_early_sync`` (top). The other ring cases at the top are
       ``ring_own_inv_reset``, ``ring_receiver_reset``,
       ``ring_neighbour_reset_sync``, ``ring_reset_outstanding``,
       ``ring_instance_reset`` and ``rand_inv_sync``
   * - DR-21
     - A secure flush cannot enter a queue full of syncs while the ring is
       stopped, so the 32-cycle flush limit fails.
     - high
     - A flush slot per bank beside the queue always accepts world and all
       commands, as *Shootdown ring and sync protocol* settles.
     - ``dr21_flush_stopped_ring`` (top, measured), and ``inv_flush_priority``
       of ``tb_inv``, in which with both queues full, the node taking nothing
       and arrivals waiting, the flush is broadcast two cycles after its
       write
   * - DR-22
     - At the raster trace rate the client's W channel is busy every cycle.
       Once a walk has held the writes, W runs about ten writes behind AW,
       and an 8-entry W order queue stays full, so every later write hit
       waits 3 to 8 cycles for a free entry.
     - high
     - The W order queue holds 16 writes, twice the pending queue.
     - ``w_lag_hits`` of ``tb_utlb``, ``raster_trace`` (top)
   * - DR-23
     - The invalidation broadcast was decided late in its cycle from the
       ring node's state and read by every unit in the same cycle, which
       failed 425 MHz by 304 ps in ``make synth``.
     - high
     - kt_inv registers the apply, its command and the drain start, so
       every unit starts from a flop and every apply and epoch step moves
       one cycle later together.
     - ``inv_flush_priority`` of ``tb_inv`` and the assertions of the kt_inv
       checker, the invalidation, ring and flush tests at the top, and
       ``make synth``
   * - DR-24
     - Node B is reset and fenced, forwards a RESET of node D and sends a
       second RESET, ends its fence on the first, and sends INV 0 and SYNC 1,
       which D holds. B is reset again, and the second RESET of the first
       reset ends the new fence. B's new INV 0 and SYNC 1 follow, and D's old
       SYNC 1 completes the new sync while another node still caches the
       page.
     - high
     - Every RESET carries its origin's generation, an 8-bit counter that
       steps as each reset ends and is not reset. Only an own RESET of the
       current generation ends the fence.
     - Ring model of ``make model`` (scenario with resets at nodes 0, 2 and
       0, and its variant without the generation, which fails),
       ``ring_case4_old_reset_returns`` of ``tb_ring``, and the generation
       assertions of the ring checker
   * - DR-25
     - Under saturation a node's buffer is never empty, so a local message
       that is eligible only "when it would enter an empty buffer" never
       counts towards a turn.
     - low
     - A local message is eligible when it meets every entry condition except
       the two free slots, and the count is cleared only when a local message
       enters (rule in *Shootdown ring and sync protocol*).
     - ``ring_turn_hunger`` and the saturating runs ``ring_saturated_seed10``
       and ``ring_saturated_clocks_seed11`` of ``tb_ring``
   * - DR-26
     - A null from a power-on data register carries a turn bit, and its
       receiver yields forever to an idle node, or a stale origin field ends a
       real yield early.
     - low
     - A null carries zero in every field except its kind and phase. Neither
       a null nor a repeat dropped by the phase rule sets or clears a yield.
     - The null half: the null assertions of the ring checker and the
       unequal-clock runs ``ring_clocks_seed8`` and ``ring_clocks_seed9`` of
       ``tb_ring``, in which nulls are taken and dropped. The yield half:
       ``ring_turn_yield`` of ``tb_ring`` (a null with a turn bit and an offer
       dropped by the phase rule)
   * - DR-27
     - Under saturating traffic at every node a node's own commands wait for
       an empty buffer without bound, and its syncs never complete.
     - high
     - Turns: a node that waited for four forwarded messages asks the others
       to stop sending new messages. A command enters within 34 forwarded
       messages and then two ``ring_out`` handshakes, without resets. The
       rule is settled in *Shootdown ring and sync protocol* and built in
       the ring node.
     - Turn model of ``make model`` (its variant without requests exceeds the
       bound), the saturating runs of ``tb_ring`` (worst wait 20 forwarded
       messages and 2 handshakes over 25 seeds), ``ring_local_progress`` at
       the top (worst 9) and the yield assertions of the ring checker
   * - DR-28
     - A neighbour much slower or faster than the node. After a reset of the
       sender with req high, a stale ack arrives while it offers its next
       message, or new data changes under a slow receiver's sample. After a
       reset of the receiver, the neighbour keeps offering the message it
       already took, or has already raised req for its next one, which the
       old discard rule dropped.
     - high
     - The settle time is the ``kt_top`` parameter ``RING_SETTLE``, at least
       (3 + A) * ceil(f_node / f_slow) + 4, where A is the downstream
       receiver's reaction time (DR-31). The first handshake after reset is a
       null, and a phase bit per handshake lets the receiver drop repeats
       and take every new message.
     - Link model of ``make model`` (variants without the null, the phase or
       the settle fail), ``ring_clocks_seed8`` (clocks 1:4 and 3:1 against
       the node) and ``ring_clocks_seed9`` of ``tb_ring`` with resets in
       mid-handshake and an exactly-once check on every link, and the link
       assertions of the ring checker
   * - DR-29
     - The superpage array, the L2 flash clear and the walk caches now clear
       an invalidation one cycle after its apply. A lookup, hit, install or
       walk-cache fill in that cycle could use or create an entry that the
       command removes, and a sync could complete before the clear lands.
     - high
     - No walk step starts in an apply cycle. An L2 lookup may start in one,
       is stale if it is of the command's world, and the superpage clear
       runs on comparators of its own in the cycle after the apply, before
       any later lookup searches (DR-35). A lookup already in flight at the apply is marked stale by it, so its answer installs
       nowhere, an install in the clear cycle is stale when the command
       covers it, and walk-cache installs in that cycle are dropped. A drain
       starts at the earliest one cycle after an apply and ends no sooner
       than three cycles after its start, after every delayed clear. Worked
       cycle by cycle with no fault found. The L2 world and global bits that
       the cut removed are held by the context tag and the SRAM word.
     - ``inv_l2_overtakes``, ``inv_walk_accept_race``, ``inv_port_queue_race``,
       ``inv_walk_s2_change``, ``dr06_install_after_inv`` and ``rand_inv_sync``
       (top), ``apply_hit_latency`` and ``stale_answer`` of ``tb_l2tlb``,
       ``apply_at_accept`` and ``inv_stale`` of ``tb_ptw``
   * - DR-30
     - The instance's SYNC is out while its buffer is busy (a forwarded SYNC
       held for its drain, or ring_out blocked), and two neighbour RESETs
       arrive. The SYNC takes a new number at each RESET, so its first new
       number is never sent, and the top-level ring model reported a lost
       message. A reset neighbour's RESET also waits behind SYNCs held for
       their drains, up to 34,593 cycles in ``reset_neighbour_links``.
     - high until found, then none for the design
     - The design follows the protocol's rule for renumbering. The ring model
       was at fault and now numbers the instance's SYNCs as the instance's
       counter does. ``reset_neighbour_links`` waits up to 200,000 cycles for
       a reset neighbour.
     - ``ring_reset_seq_skip`` (fails with the old model),
       ``reset_neighbour_links`` on seeds 32, 1 and 7 and on 1001 to 1025
   * - DR-31
     - The top-level ring model committed to a take on its first sample of req
       and raised ack up to three of its cycles later, even after req fell.
       After a short reset of the instance that late ack reached it after its
       settle time, ended its null, and the next message could be dropped as a
       repeat (``ring_clock_late_ack``, ``ring_clock_quarter`` seed 102).
     - medium
     - The link rule names the receiver's reaction time A, and
       ``RING_SETTLE`` must be at least (3 + A) * ceil(f_node / f_slow) + 4.
       ``kt_inv_ring_rx`` has A = 0. The ring model answers as the RTL
       receiver does, keeps the late commit as an option, and reports a
       neighbour outside the rule.
     - ``ring_clock_quarter`` (seeds 41 and 102), ``ring_clock_late_ack``
       (A = 3 at half rate), ``ring_clock_late_ack_outside`` (A = 3 at quarter
       rate, breach reported)
   * - DR-32
     - The proof of the link at a bounded clock ratio was undecided after
       900 s, so the redesigned link had no proof at any ratio.
     - medium
     - The link harnesses run each clock as an enable of the solver's step.
       ``kt_ring_link_bounded`` (ratio up to 2, settle 10) and
       ``kt_ring_link_quarter`` (ratio up to 4, settle 16) prove the handshake
       properties, and the free-ratio harness stays a listed failure.
     - ``make formal``
   * - DR-33
     - A node becomes hungry while its only waiting message is its second
       RESET or a message to send again. That message disappears when the
       first RESET or the old copy returns, so the node has nothing to send,
       and every node that yields to it holds its new commands.
     - medium
     - Only a new command or flush message starts the turn count. A RESET or
       a resend waiting alone gets no turn (listed as a known issue).
     - Worked by reading. The offer assertion of the ring checker in every
       test and the reset runs of ``tb_ring``, none of which hangs
   * - DR-34
     - The fault writer registers its full flag, so a record whose turn comes
       in the cycle in which an ``FQ_CONS`` write made room was dropped with
       ``OVERFLOW``.
     - medium
     - A record that sees the flag set waits one cycle and is dropped only if
       the flag is still set. The flag stays registered.
     - ``fault_cons_race`` (top), ``fault_overflow_cons_race`` of
       ``tb_fault``, proofs ``kt_fault`` and ``kt_fault_lost``
   * - DR-35
     - An apply held back L2 arbitration for its cycle, because the superpage
       array cleared in the next cycle on the comparators that lookups use.
       Two applies two cycles apart put the second of a port's AR and AW pair
       in cycle 9.
     - low
     - The superpage array clears on a second comparator per entry, in the
       cycle after the apply, so an apply holds back no lookup at any rate. A
       lookup or install that enters in the apply cycle is searched before
       the clear and is stale if of the command's world. (An earlier fix
       queued the clears for the cycles without a search, which still cost a
       cycle whenever lookups waited, see DR-57.)
     - ``apply_hit_latency`` of ``tb_l2tlb`` (fails on the old RTL),
       ``l2_hit_under_inv`` and ``l2_hit_four_ports`` (top), proof
       ``kt_l2tlb_super``, and the checker's ``a_clear_complete``,
       ``a_search_stale``, ``a_install_before_clear`` and
       ``a_flash_read_stale``
   * - DR-36
     - Yosys flattened kt_power, kt_inv and the micro-TLB glue into the top
       level of the netlist that ``make budgets`` reads, so 43 port groups of
       the laid-out units kept the flat share instead of a budget derived
       from the design.
     - medium
     - ``SYNTH_KEEP_MODULES`` keeps every laid-out or budgeted unit as a
       module of its own in the full ``make synth``. 28 groups keep the flat
       share, each constant or read by no unit, and the script prints the
       reason of each.
     - ``make synth``, ``make budgets``
   * - DR-37
     - The reduced-size build of the layouts and the gate-level test had
       passed no top-level test.
     - medium
     - ``make test KT_SIM_F=syn/reduced/kt_sim.f`` skips the tests of
       ``dv/tests/reduced_skip.list`` for their size dependence, and
       ``make regress`` ends with that run. The first run found the faults of
       DR-40.
     - ``make test KT_SIM_F=syn/reduced/kt_sim.f``
   * - DR-38
     - The gate-level run on the reduced-size netlist did not end, so the
       netlist had passed no test. On a smaller netlist the run found that
       Yosys had dropped the reset of single words of arrays that the RTL
       resets in a loop (the epoch counters of IDs 0 and 8 in every
       ``kt_utlb_pipe``, one set of L2 valid bits, L2 LRU bits), so the ports'
       pending flags were X after reset and the first sync never completed.
     - high
     - The gate-level run has a size variant of its own (``syn/gate/``), on
       which Icarus runs about 7 cycles per second, and the testbench's ring
       width and X checks were fixed. The four arrays are declared packed
       with one whole reset, which keeps every reset in a Yosys run of each
       module, and ``make synth`` checks every flop without reset against
       ``syn/unreset.list``. The netlists have not been rebuilt (listed).
     - ``make synth-gate``, ``make gatesim`` (fails as listed),
       ``scripts/reset_check.py`` (fails on the old netlist)
   * - DR-39
     - ``make coverage`` missed 5 of 114 cover points without naming them, and
       a clean CI run took 42 minutes against the aim of 30.
     - low
     - Four misses were points of the single ring node, now reached by
       directed cases of ``tb_ring``. The two points of the top-level ring
       node that remained are reached by ``ring_model_hungry`` (a model node
       that asks the instance for turns) and ``ring_older_reset``. CI stages
       run side by side, the long runs start first, and the mutant copies
       share a compiler cache.
     - ``make coverage``, the stage times that ``make ci`` prints
   * - DR-40
     - On the reduced-size build (``CMDQ_DEPTH`` 4) the kt_inv checker fired
       from the first cycle of every top-level test, and with the checker
       quieted, syncs under client traffic never completed, so a forwarded
       SYNC held for its drain blocked the ring node's buffer and neighbour
       RESETs did not return.
     - high at reduced size
     - The checker took its vectors as four bits per bank and its reference
       queue indexed the tail wrongly for a depth that is not a power of two.
       Both now take their widths from ``CMDQ_DEPTH``, and the queue is also
       proved at the reduced size. The stalled drain came from a next-page
       prefetch of a left epoch that waited behind retries for as long as
       every pending tag stayed full, which can also happen at full size under
       a heavier miss load. The port now drops such a prefetch.
     - ``kt_inv_queue_reduced`` of ``make formal``, ``tb_inv`` on both size
       packages, and ``prefetch_left_epoch`` of ``tb_utlb`` (fails on the
       old RTL at full size), ``make test KT_SIM_F=syn/reduced/kt_sim.f``
   * - DR-41
     - The micro-TLB's entries share one search comparator among the
       invalidation clear, the install overlap check and the prefetch probe.
       A fill that arrives in the cycle of an apply finds the comparator
       taken, and a prefetch probe can wait behind applies and fills.
     - low
     - A fill in an apply cycle is not installed, and the requests waiting
       for it still get its answer, so the next access to that page asks the
       L2 again. The prefetch probe waits for a free comparator. Worked cycle
       by cycle, no fault found.
     - ``search_port`` of ``tb_utlb``, the search assertions and
       ``c_install_dropped_in_apply`` of the micro-TLB checker, and the
       top-level random tests
   * - DR-42
     - ``make budgets`` did not time ``rst_n``, so kt_fault's path from
       ``rst_n`` to ``idle`` (+12.9 ps at WC in its layout) sat between two
       budgets that were not derived from it.
     - medium
     - ``rst_n`` is timed and budgeted from its arrival at the top-level port.
       This shows 31 groups on paths from ``rst_n`` through unit outputs gated
       with it that leave less than the 150 ps wire margin, so ``make
       budgets`` fails (listed).
     - ``make budgets``
   * - DR-43
     - The clock controller's check of the top-level testbench compared
       QACTIVE while the clock was stopped with the two raw ring levels only.
       A requester that raised PSEL between the accept and the stop made the
       check fail although QACTIVE was right.
     - low (testbench)
     - The check compares QACTIVE with every raw term that the interface
       lists (client VALIDs, PSEL, ``ring_in_req``, ``ring_out_ack``).
     - ``qch_stop_ring_traffic`` on seeds 43, 1012, 1014, 1023, 1024 and 1025
   * - DR-44
     - ``make regress`` ran a fixed list of tests, dropped the plusargs of a
       line (so ``ring_local_progress`` failed there), and a known issue also
       hid a run that did not finish.
     - low
     - ``make regress`` takes every test of the list whose run draws from its
       seed, with its plusargs, and prints the seeds run and failed per test.
       A known issue covers only a run that ended with a verdict.
     - ``make regress``, checked with a build error, a time-out and a missing
       test
   * - DR-45
     - ``ring_clock_triple`` seed 1009: 28 cycles after a 9-cycle reset of the
       ring_in neighbour in link phase 1, the instance forwards a RESET after
       dropping an INV of that neighbour.
     - high until found
     - The ring model credited an INV whose handshake the reset had cut short
       to the null handshake that followed the reset, and so recorded the INV
       as delivered twice. The instance forwarded the INV once and then the
       RESET. The model now credits only the offer that is on the link. The
       old seed 1009 run was not repeated, so this path is the likely cause,
       not a proven one.
     - ``ring_in_reset_null_ack`` (fails on the old model on every seed run),
       ``ring_clock_triple`` seeds 42 and 1009
   * - DR-46
     - The L2 arbiter grants a prefetch lookup only when no demand lookup
       waits, and the micro-TLB loads an unsent prefetch into its L2 request
       register only when no demand waits, so a prefetch of a left epoch holds
       a sync open for as long as other traffic goes on (8,000 cycles and more
       with three ports hitting the L2).
     - high
     - Prefetch lookups get the age limit of installs and invalidation reads,
       with at most two aged grants in a row past a waiting demand lookup so
       that an L2 hit stays within its budget. A prefetch in the micro-TLB's
       request register goes first after 8 demand loads.
     - ``sync_prefetch_hits``, ``sync_prefetch_traffic``, ``tb_l2tlb``
       (prefetch_age), ``tb_utlb`` (prefetch_drain), ``kt_l2tlb_arb`` proof
   * - DR-47
     - INV_ASID clears the L2 context entry of its own ASID only, so the SRAM
       copy of a global page that another ASID of the VMID walked survives
       the sync, and that ASID keeps using the old PA.
     - high
     - Each L2 context entry records that it holds a global entry, and
       INV_ASID clears every such context of the VMID as well as its own.
     - ``inv_asid_global_l2``, ``tb_l2tlb`` (asid_global)
   * - DR-48
     - The micro-TLB's L2 request register takes the lowest unsent pending
       tag. Reads allocate from the bottom and writes from the top, so under
       steady read misses a write waits 35,000 cycles, and a sync behind it
       with it. The walker's descriptor fetch pick and its answer pick have
       the same fixed order.
     - high
     - Round-robin picks in the request register, the fetch pick and the
       answer pick, with a checker bound on the wait of every unsent tag.
     - ``miss_write_progress``, ``tb_utlb`` (l2_request_order), ``tb_ptw``
       (fetch_order, answer_order)
   * - DR-49
     - kt_power takes the raw ring levels into its next state, QACCEPTn and
       QDENY through separate flops, so a req that changes at the answering
       edge can give QACCEPTn low with QDENY high, or no state at all in the
       one-hot code that synthesis made. The ports_open mask also sat before
       the ring receiver's synchronizer.
     - high
     - One synchronizer samples both ring levels, and the state and both
       answers come from that sample. The state keeps its binary code in
       synthesis. The mask acts after the ring synchronizer. QACTIVE keeps
       the raw levels.
     - ``kt_power`` proof with its structural check (each raw ring input
       reaches one flop), ``tb_power`` (power_ring_sample)
   * - DR-50
     - The ring sender loads data and raises req on the same edge, and the
       receiver copies the data in every cycle, so a data bit that arrives
       one receiver cycle after req changes the message as it is taken. No
       constraint bounded the skew.
     - high
     - The sender loads its data a cycle before it raises req, and raises req
       only with the synchronized ack low. The interface gives the skew rule,
       and the SDC limits every ring port path to a quarter period.
     - ``kt_ring_link_bounded`` (data_before_req), the ring checker, the
       top-level ring model's check on ``ring_out``
   * - DR-51
     - With two L2 context entries (the gate-level size), an install is
       granted while both tags ride in the match and read stages, and the
       allocator reuses tag 0 under a lookup in flight.
     - medium
     - While no tag is free of the pipeline, an SRAM install waits and no
       lookup enters, so a tag frees within two cycles. Larger tables never
       meet the case.
     - ``gate_ctx_reuse`` at the gate size, ``tb_l2tlb`` (tag_pressure) at
       the gate size
   * - DR-52
     - A known-issue entry named a test only, so it excused every seed and
       every failure of that test, and the raster excerpt's listed stall
       figure hid its hit-rate, SRAM, data and protocol checks.
       ``make coverage`` could not fail on coverage.
     - high
     - An entry names the test, the seed and the failure text, a run with two
       failures is never excused, and the stall figure is a result of its
       own. Coverage fails below 90% of lines or branches and on any missed
       cover point that is not listed.
     - ``make test`` and ``make coverage``, each checked with a planted
       failure
   * - DR-53
     - ``make budgets`` failed on 31 port groups. Each lay on a path from
       ``rst_n`` through a unit output gated with ``rst_n`` (the L2's fill
       valid into the micro-TLBs), with 64.6 ps or more of slack in the full
       design but less than the 150 ps wire margin once ``rst_n`` arrived at
       a client port's share of 30% of the period.
     - medium
     - The interface specification states that ``rst_n`` comes from a reset
       synchronizer flop on ``clk`` placed next to the instance, arriving 35
       to 235 ps after the clock edge, and the SDC gives it that arrival.
       The margin and the clock are unchanged.
     - ``make budgets`` (all 315 groups fit)
   * - DR-54
     - The reset check of ``make synth`` failed every unit run, because
       ``syn/unreset.list`` named arrays by their paths inside the units as
       Yosys kept them in the full design. ``make synth-gate`` failed it on
       flops that Yosys builds from FIFO read pointers, which have no RTL
       name and could not be told from a flop that lost its reset.
     - low
     - Entries name a unit and the path inside it, and the check maps them
       onto the RTL hierarchy of each run. A flop without an RTL name passes
       only when Yosys's ``sat`` proves by induction that it equals a named
       reset flop from reset on, or that it loads a constant while ``rst_n``
       is low.
     - ``make synth SYNTH_TOP=kt_power`` and ``kt_fault``, ``make
       synth-gate``, each failing on a planted missing reset in a copy
   * - DR-55
     - ``ring_clock_late_ack_outside`` reset the instance for four cycles at
       0 to 23 cycles after its req rose. With a four-cycle reset the late
       ack passes the settle time only when ``rst_n`` is first sampled low at
       one of the two instance edges that follow the neighbour's first sample
       of req. Only the first three offsets can meet that, each at some clock
       phases only, so on seeds 45 and 1002 no trial did, and the test
       failed for want of a report. Every trial's RESET and sync still
       completed there, so no breach went unreported.
     - medium
     - The test times a one-cycle reset from the neighbour's first sample of
       req, so that the late ack reaches the instance in one of the first
       three cycles after its settle time, and expects the report in each of
       six trials. A breach excuses the link faults that follow it only
       until the next instance reset. ``ring_clock_late_ack`` also runs
       three trials timed this way.
     - ``ring_clock_late_ack_outside`` and ``ring_clock_late_ack`` over seeds
       1001 to 1025 (``make regress``)
   * - DR-56
     - ``ring_clock_quarter`` seed 1022: the ring_in neighbour is reset for
       3 of its cycles in link phase 1, and 190 cycles later the ring model
       reports that the instance forwarded the neighbour's RESET after
       dropping an INV, which the instance had taken under the cut handshake
       and had forwarded before the RESET.
     - high until found
     - The DR-45 fix still left a race in the ring model. At the edge where
       the null after the reset is acknowledged, the ring_out side could run
       after the ring_in side had cleared its null flag but before the offer
       state left the handshake, and credit the forwarded INV to the stale
       offer a second time. Starting a null now marks the cut offer as done.
       The design was not at fault.
     - ``ring_clock_quarter`` seed 1022, and every ring test over seeds 1001
       to 1025 (``make regress``)
   * - DR-57
     - Ports 0 to 3 miss their micro-TLBs in the same cycle on pages held in
       the L2. The arbiter grants one lookup a cycle, in cycles 2 to 5, so
       the four requests are valid downstream 6, 7, 8 and 9 cycles after the
       handshake, and the last misses the L2 hit budget of 8. With one
       invalidation of another context applying during the lookups the last
       takes 10 cycles, one more, which matches the cycle that a superpage
       clear takes from the comparators.
     - medium
     - The L2 pipeline is one stage shorter. The SRAM read starts in the
       arbitration cycle, ahead of the superpage compare, and the compare,
       the way compare and the answer share the next cycle, so a hit alone
       is valid downstream in cycle 5. A superpage hit of a context with SRAM
       entries now enables one bank. Superpage clears run on comparators of
       their own (DR-35). The four requests are valid after 5, 6, 7 and 8
       cycles, with or without an invalidation during the lookups.
     - ``l2_hit_four_ports`` (top, measured, fails on the old RTL),
       ``apply_hit_latency`` of ``tb_l2tlb``, ``make synth
       SYNTH_TOP=kt_l2tlb``
   * - DR-58
     - The round-robin picks of the walker and the prefetch age of the L2
       arbiter lengthened input paths of both units. With the port budgets
       of ``syn/constraints.sdc``, ``make synth SYNTH_TOP=kt_ptw`` went from
       +52.9 ps to -53.0 ps (``walk.req`` through the attach compare into
       the slot contents) and ``SYNTH_TOP=kt_l2tlb`` from -211.5 ps to
       -285.6 ps (the port request valids through the grant and the context
       compare to the tag allocation).
     - medium
     - The lowest free walk slot takes every offered request, and the attach
       compare steers only its valid bit, the join and ``walk.req_ready``.
       The L2 context table compares the context of every port and of the
       install ahead of the grant, which only selects a result, and the
       apply joins the stale marks of the fill and the walk request in their
       last gate. The picks and the age rules are unchanged.
     - ``make synth SYNTH_TOP=kt_ptw`` and ``SYNTH_TOP=kt_l2tlb``, ``tb_ptw``,
       ``tb_l2tlb`` at the full and gate-level sizes, proofs
       ``kt_l2tlb_arb`` and ``kt_l2tlb_super``
   * - DR-59
     - A read and a write miss on each of the four ports in the same cycle
       are eight L2 lookups. The L2 takes one a cycle, so the last is valid
       downstream after 12 cycles, 13 with an invalidation of another
       context during the lookups, against the L2 hit budget of 8.
     - medium
     - None in this release. Four misses in one cycle meet the budget after
       DR-57, and eight would need a second lookup a cycle. The case is
       listed as a known issue.
     - ``l2_hit_eight_misses`` (top, measured, listed)
