Keene-TLB interface specification
=================================

A Keene-TLB instance translates the addresses of four AXI4 clients from I/O
virtual addresses to 40-bit physical addresses. Each client transaction is
translated in the world named by its AxPROT[1] (0 secure, 1 normal), through
the stream descriptor selected by its AxUSER[7:0], in up to two stages: Sv39
(stage 1) over Sv39x4 (stage 2), as defined by the RISC-V privileged
architecture, with the Svade rule for the A and D bits. Page tables and
stream tables live in memory and are read through the table port. This
document gives everything that can be seen at the ports and registers. The
ring protocol between instances is specified in *Shootdown ring and sync
protocol*.

The instance has one clock ``clk`` and one synchronous active-low reset
``rst_n``. Every signal in this document is sampled on the rising edge of
``clk``.

Ports
-----

Client slave ports
~~~~~~~~~~~~~~~~~~

There are four client ports ``s0_*`` to ``s3_*``. Each is a full AXI4 slave.
``<i>`` stands for the port number.

==================  =====  =====  ===========================================
Signal              Dir    Width  Use
==================  =====  =====  ===========================================
s<i>_awid            in     4     Write ID, passed to m<i>_awid
s<i>_awaddr          in     41    I/O virtual address
s<i>_awlen           in     8     Passed through
s<i>_awsize          in     3     Passed through
s<i>_awburst         in     2     Passed through
s<i>_awlock          in     1     Passed through
s<i>_awcache         in     4     Passed through
s<i>_awprot          in     3     [0] privileged, [1] world, [2] instruction
s<i>_awqos           in     4     Passed through
s<i>_awuser          in     8     Stream ID, passed through
s<i>_awvalid         in     1
s<i>_awready         out    1
s<i>_wdata           in     128
s<i>_wstrb           in     16
s<i>_wlast           in     1
s<i>_wvalid          in     1
s<i>_wready          out    1
s<i>_bid             out    4
s<i>_bresp           out    2
s<i>_bvalid          out    1
s<i>_bready          in     1
s<i>_arid            in     4     Same use as the AW fields
s<i>_araddr          in     41
s<i>_arlen           in     8
s<i>_arsize          in     3
s<i>_arburst         in     2
s<i>_arlock          in     1
s<i>_arcache         in     4
s<i>_arprot          in     3
s<i>_arqos           in     4
s<i>_aruser          in     8
s<i>_arvalid         in     1
s<i>_arready         out    1
s<i>_rid             out    4
s<i>_rdata           out    128
s<i>_rresp           out    2
s<i>_rlast           out    1
s<i>_rvalid          out    1
s<i>_rready          in     1
==================  =====  =====  ===========================================

Downstream master ports
~~~~~~~~~~~~~~~~~~~~~~~

``m0_*`` to ``m3_*`` carry the translated transactions of the client port
with the same number. They have the same signals with the directions
reversed, except that ``m<i>_awaddr`` and ``m<i>_araddr`` are 40 bits wide.
Every field other than the address is the client's own value. Downstream IDs
equal client IDs.

Table port
~~~~~~~~~~

``t_*`` is an AXI4 master with a 64-bit data bus and 4-bit IDs. The read
channels carry page-table and stream-table reads. The write channels carry
fault records.

==================  =====  =====  ===========================================
Signal              Dir    Width  Use
==================  =====  =====  ===========================================
t_arid               out    4     0 to 7 for walks (one per walk slot), 8
                                  to 11 for descriptor reads
t_araddr             out    40    Physical address
t_arlen              out    8     0 for a PTE, 3 for a stream descriptor
t_arsize             out    3     3 (8 bytes)
t_arburst            out    2     INCR
t_arcache            out    4     0011 (normal, non-cacheable, bufferable)
t_arprot             out    3     [0] 1, [1] world of the walk, [2] 0
t_arvalid            out    1
t_arready            in     1
t_rid                in     4     Data of different IDs may arrive in any order
t_rdata              in     64
t_rresp              in     2     SLVERR and DECERR end the walk with a fault
t_rlast              in     1
t_rvalid             in     1
t_rready             out    1     High out of reset
t_awid               out    4     0 for the secure queue, 1 for the normal queue
t_awaddr             out    40    Address of a fault record
t_awlen              out    8     3 (four beats, 32 bytes)
t_awsize             out    3     3
t_awburst            out    2     INCR
t_awcache            out    4     0011
t_awprot             out    3     [0] 1, [1] world of the queue, [2] 0
t_awvalid            out    1
t_awready            in     1
t_wdata              out    64
t_wstrb              out    8     All ones
t_wlast              out    1
t_wvalid             out    1
t_wready             in     1
t_bid                in     4
t_bresp              in     2
t_bvalid             in     1
t_bready             out    1     High out of reset
==================  =====  =====  ===========================================

APB, ring and other ports
~~~~~~~~~~~~~~~~~~~~~~~~~

==================  =====  =====  ===========================================
Signal              Dir    Width  Use
==================  =====  =====  ===========================================
apb_psel             in     1     APB4 completer
apb_penable          in     1
apb_pwrite           in     1
apb_paddr            in     12    Byte address, word aligned
apb_pwdata           in     32
apb_pstrb            in     4     Byte lanes of a write
apb_pprot            in     3     [1] selects the bank: 0 secure, 1 normal
apb_pready           out    1     Low in reset and while the ports are
                                  closed (see Q-Channel)
apb_prdata           out    32
apb_pslverr          out    1
ring_in_req          in     1     Four-phase request from the upstream node
ring_in_ack          out    1
ring_in_data         in     RD    Message, settled when ring_in_req rises
                                  and stable while it is high
ring_out_req         out    1     Four-phase request to the downstream node
ring_out_ack         in     1
ring_out_data        out    RD    Message, loaded a cycle before
                                  ring_out_req rises and stable while it
                                  is high
node_id              in     2     Static strap, ring origin of this instance
irq_secure           out    1     Level interrupt of the secure fault queue
irq_normal           out    1     Level interrupt of the normal fault queue
qreqn                in     1     AMBA Q-Channel
qacceptn             out    1
qdeny                out    1
qactive              out    1
test_enable          in     1     Test mode, holds every unit clock running
clk                  in     1
rst_n                in     1     Synchronous, active low
==================  =====  =====  ===========================================

``RD`` is the ring message width, 89 bits, laid out in *Shootdown ring and
sync protocol*.

=======  ===============  ====================================================
Bits     Field            Value
=======  ===============  ====================================================
1:0      Kind             0 NULL, 1 INV, 2 SYNC, 3 RESET
3:2      Origin           ``node_id`` of the node that first sent it
11:4     Sequence number  INV and SYNC. The RESET generation in a RESET
15:12    Opcode           ``CMD_OP`` code (INV only)
16       World            0 secure, 1 normal (INV only)
24:17    Stream ID
40:25    ASID
54:41    VMID
83:55    Page number      ``CMD_ADDR``
84       Phase            Toggled by the link's sender for every handshake
88:85    Turn             Bit n set by node n while it is hungry
=======  ===============  ====================================================

Parameter
~~~~~~~~~

==============  =======  ====================================================
Parameter       Default  Use
==============  =======  ====================================================
RING_SETTLE     15       Cycles after reset in which the ring node acts on
                         neither link. 15 to 4,095
==============  =======  ====================================================

The two ring neighbours may run on clocks unrelated to ``clk``. The
integrator must set ``RING_SETTLE`` to at least
(3 + A) * ceil(f_clk / f_slow) + 4, where ``f_slow`` is the slower of the two
neighbours' clock frequencies and ``A`` is the reaction time of the
downstream neighbour in its own cycles: how late after its synchronized
``ring_out_req`` falls it may still raise ``ring_out_ack``. A Keene-TLB
instance answers in the cycle it decides, so ``A`` = 0 between instances, the
default covers neighbours down to a third of the instance's frequency, and
4,095 covers a ratio of about 1,360. A neighbour that commits to a take and
answers up to three of its cycles later has ``A`` = 3 and needs 16 at half
the frequency. Simulation stops with an assertion of the ring checker on a
value outside the range. A neighbour outside the rule is not supported (see
*Shootdown ring and sync protocol*, Links).

Ring link timing
~~~~~~~~~~~~~~~~

Only req and ack are synchronized. The receiver copies ``ring_in_data`` in
every cycle and decodes the copy taken at the edge where its synchronized req
first shows high, at least one edge after its first synchronizer flop sampled
req. The sender loads ``ring_out_data`` one ``clk`` cycle before it raises
``ring_out_req``, and keeps it until ack has fallen after the handshake. Data
and req are not timed against each other as synchronous paths, because the
two ends run on unrelated clocks. The link rule bounds instead how late a data
bit may be against req:

===========  ===================================================  ==========
Rule         Limit                                                425 MHz
===========  ===================================================  ==========
Port path    Between a ring pin and its flop, for data, req and   588 ps
             ack, at most 0.25 of the period
Output lead  ``ring_out_data`` stable at the pins at least 0.75   1,762 ps
             of the period before ``ring_out_req`` rises
Input lead   ``ring_in_data`` settled at the pins no later than   0 ps
             ``ring_in_req`` rises
===========  ===================================================  ==========

Between two instances the data wires may therefore be slower than the req
wire by up to 0.75 of the sending instance's period. The integrator holds
this with a maximum-delay or skew constraint on each link's data and req nets
taken together, instead of input and output delays, and does not check hold
on them. The timing constraints of ``make synth`` set the port path on every
ring port of the instance. A neighbour of another design must settle its
data at our pins before its req rises there. The receiver has some margin
beyond the rule, as a bit that settles up to one of its periods less 588 ps
after req is still copied correctly, but that margin is left to the
synchronizer.

Translation
-----------

Stream selection
~~~~~~~~~~~~~~~~

A request of world ``w`` with stream ID ``s`` uses entry ``s`` of world
``w``'s stream table, whose base and size are in the ``STRTAB_BASE`` and
``STRTAB_SIZE`` registers of bank ``w``. The descriptor is read from
``STRTAB_BASE + 32 * s`` as one four-beat read with ``t_arprot[1] = w``.
The request is not permitted, and faults with cause ``STREAM`` without any
page-table read, when any of these holds:

* ``CTRL.ENABLE`` of bank ``w`` is 0,
* ``s`` is not below ``STRTAB_SIZE`` of bank ``w``,
* the descriptor's ``V`` bit is 0.

``CTRL.ENABLE`` applies to every request. A new ``STRTAB_BASE`` or
``STRTAB_SIZE`` reaches a stream whose descriptor is cached only after an
``INV_STREAM`` or ``INV_WORLD`` of the world or an ``INV_ALL``, and a sync.

A descriptor read that returns SLVERR or DECERR on any beat faults the
request with cause ``DESC_ACCESS``. A secure and a normal request of the same stream use
two different descriptors and never share a translation.

Descriptor reads
~~~~~~~~~~~~~~~~

Up to four descriptor reads are in flight at once, each under its own
``t_arid`` from 8 to 11, beside the walks' reads. They may complete in any
order. Every miss of a stream and world whose descriptor is already being read
waits for that read, so two misses of one stream in one world make one read,
whether they come from one port or several and whether they arrive in one
cycle or in different cycles. Misses of one stream in the two worlds make two
reads, which overlap.

When four ports each send the first request of a different stream in the
same cycle, all four requests are valid on their downstream ports within
``L + 32`` cycles of that cycle. ``L`` is the read latency of the table port,
counted from the cycle of the AR handshake to the cycle of the first R beat.
The bound is for streams with both stages disabled, so that the descriptor
read is the only table read on the path. It assumes that the table port
accepts every AR at once, returns the beats of due reads back to back and is
otherwise idle, and that the downstream ports are ready. Fifteen of the 32
cycles are taken by the R beats of the four reads, which share the data bus,
so the last read ends 15 cycles after the first beat of the first.

Stream descriptor
~~~~~~~~~~~~~~~~~

A descriptor is 32 bytes, read as four little-endian 64-bit words.

=====  =======  =================  ==========================================
Word   Bits     Field              Meaning
=====  =======  =================  ==========================================
0      0        V                  Stream permitted in this world
0      1        S1EN               Stage 1 enabled
0      2        S2EN               Stage 2 enabled
0      3        PFEN               Next-page prefetch enabled
0      6:4      PFDIST             Prefetch distance in pages, 1 to 7
0      31:16    ASID               Stage-1 address space ID
0      45:32    VMID               Virtual machine ID
1      28:0     S1ROOT             Page number of the Sv39 root table
2      27:0     S2ROOT             Page number of the Sv39x4 root table
3      63:0     Reserved           Ignored
=====  =======  =================  ==========================================

All other bits are ignored. ``S1ROOT`` is a guest physical page number when
stage 2 is enabled and a physical page number otherwise. The Sv39x4 root
table is 16 KiB, so bits 1:0 of ``S2ROOT`` are taken as zero. A ``PFDIST``
of 0 is taken as 1.

Stage enables
~~~~~~~~~~~~~

==== ==== ======================================================
S1EN S2EN Translation
==== ==== ======================================================
0    0    PA = address[39:0]. Address bit 40 set faults (``ADDRESS``, stage 0)
1    0    Sv39 gives the PA directly. Table addresses are physical
0    1    The address is a 41-bit guest physical address (GPA), Sv39x4 gives the PA
1    1    Sv39 gives a GPA, Sv39x4 translates it and every stage-1 table address
==== ==== ======================================================

With stage 1 enabled, address bits 40 and 39 must both equal bit 38, or the
request faults with cause ``ADDRESS`` at stage 1. With stage 2 disabled, an
``S1ROOT`` with bit 28 set faults with cause ``ADDRESS`` at stage 1 before
any read.

The stage enables belong to the translation context. A stream never uses a
translation made for a stream with other enables, even with the same world,
VMID and ASID.

Page-table entries
~~~~~~~~~~~~~~~~~~

PTEs are 64 bits with the RISC-V layout: ``V`` (0), ``R`` (1), ``W`` (2),
``X`` (3), ``U`` (4), ``G`` (5), ``A`` (6), ``D`` (7), RSW (9:8, ignored),
``PPN`` (53:10) and bits 63:54, which must be zero. A stage-1 table at level
``i`` is indexed by ``VA[12+9i+8:12+9i]``. The stage-2 root is indexed by
``GPA[40:30]`` (11 bits) and the lower levels by nine bits as in Sv39. Leaves
are allowed at every level and give 4 KiB, 2 MiB or 1 GiB pages. The block
never writes a PTE. A clear ``A`` bit, or a clear ``D`` bit on a write, is a
fault (Svade).

A walk reads at most 15 PTEs. With both stages enabled, each of the three
stage-1 table addresses and the final GPA takes up to three stage-2 reads.
Stage-2 translations of stage-1 table addresses are implicit reads.

Fault causes and their order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The walk checks each PTE as it is read, in walk order: stage-1 levels from
the root, each preceded by the stage-2 translation of its table address, and
then the stage-2 translation of the final GPA. The first failing check gives
the fault. At each PTE the checks run in this order:

1. The read returns SLVERR or DECERR: ``BUS``.
2. ``V`` is 0, or ``W`` is 1 with ``R`` 0: ``INVALID``.
3. Bits 63:54 are not zero: ``RESERVED``.
4. A pointer (``R``, ``W`` and ``X`` all 0) at level 0: ``INVALID``. A
   pointer with ``D``, ``A`` or ``U`` set: ``RESERVED``.
5. A leaf above level 0 whose low PPN bits are not zero (misaligned
   superpage): ``INVALID``.
6. The next table or page lies outside the address space: ``ADDRESS``. A
   stage-1 PPN above bit 28 of a GPA (stage 2 enabled) or above bit 27 of a
   PA (stage 2 disabled), and a stage-2 PPN above bit 27.
7. A leaf with ``A`` 0: ``ACCESS_FLAG``.
8. A stage-2 leaf with ``U`` 0: ``PERMISSION``.
9. A stage-2 leaf for an implicit read with ``R`` 0: ``PERMISSION``.

These faults hold for every access to the page. If the walk ends without
one, the access of each request is checked against the two leaves, stage 1
first:

1. Stage 1, an unprivileged request (AxPROT[0] = 0) to a page with ``U`` 0:
   ``PERMISSION``.
2. Stage 1, a read needs ``R``, an instruction read (ARPROT[2] = 1) needs
   ``X`` instead, a write needs ``W``: ``PERMISSION``.
3. Stage 1, a write to a page with ``D`` 0: ``DIRTY``.
4. Stage 2, the same ``R``, ``X`` or ``W`` rule: ``PERMISSION``.
5. Stage 2, a write with ``D`` 0: ``DIRTY``.

A privileged request may use a page with ``U`` 1. A disabled stage passes
every check.

=====  ===========  ===========================================================
Code   Cause        Meaning
=====  ===========  ===========================================================
1      STREAM       Stream not permitted in the world
2      DESC_ACCESS  Descriptor read returned an error
3      ADDRESS      Address outside the VA, GPA or PA range
4      INVALID      Invalid, malformed or misaligned PTE
5      RESERVED     Reserved PTE bits set
6      ACCESS_FLAG  Leaf with A clear
7      DIRTY        Write to a leaf with D clear
8      PERMISSION   R, W, X or U check failed
9      BUS          PTE read returned SLVERR or DECERR
=====  ===========  ===========================================================

The stage of a fault is 1 or 2, or 0 for ``STREAM``, ``DESC_ACCESS`` and the
bare-mode address check. For a stage-2 fault the record gives the GPA that
was being translated and whether it was an implicit read. For an implicit
read that GPA is the address of the stage-1 PTE being fetched.

Faulted requests
~~~~~~~~~~~~~~~~

A faulted read is answered with ARLEN+1 beats of RRESP = SLVERR and zero
data, with RLAST on the last beat. A faulted write has its W beats accepted
and dropped, then one B with BRESP = SLVERR. Nothing of a faulted request
goes downstream. The response never waits for the fault record to be
written.

An error response keeps its place in the order of its ID, so it waits until
no older request of that ID is outstanding downstream. The beats of an error
read burst go out back to back. The burst starts in a cycle in which no
downstream read burst of the port is open, and if downstream bursts stay
interleaved for 16 cycles, it starts at the next beat boundary instead.

Successful requests
~~~~~~~~~~~~~~~~~~~

The request goes out on the downstream port of the same number with the
translated address and every other field unchanged. Responses from the
downstream port are returned to the client unchanged. A request never
crosses a 4 KiB boundary (an AXI4 rule), so it needs one translation.

Caching and consistency
~~~~~~~~~~~~~~~~~~~~~~~

The block caches descriptors, combined translations and walk steps.
Software that changes a descriptor or PTE must invalidate and then sync. Until
the sync completes, a request may use either the old or the new value.

A descriptor read that is in flight when an ``INV_STREAM``, ``INV_WORLD`` or
``INV_ALL`` of its world is applied is stale, and so is a read that starts in
the cycle of the apply. Every command of the world marks the read, also an
``INV_STREAM`` of another stream, because the mark is not decoded further. The
requests that were already waiting for the read may use the descriptor that
it returns, which may be the old or the new one, and nothing they bring back
is cached. A request of that stream and world that misses after the apply does
not wait for the stale read. It starts a read of its own, which returns the
new descriptor.
After a sync completes, no request uses a value that was invalidated before
the sync was written. A translation is cached under the full context (world,
stage enables, VMID, ASID). A global page (``G`` set in the stage-1 leaf or a
stage-1 pointer above it) is shared by every ASID of the same world, stage
enables and VMID, never across VMIDs or worlds. Software must map a global
page identically in every address space that can see it.

Next-page prefetch
~~~~~~~~~~~~~~~~~~

When ``CTRL.PF_ENABLE`` of the world and ``PFEN`` of the descriptor are both
set, the first use of a page ``P`` may start a walk for the page ``P + d``
(``d = PFDIST`` pages of ``P``'s size). A prefetch walk that faults ends
silently: no record, no interrupt, no effect on any request. Its only
visible effect is table-port reads.

Ordering and outcomes
~~~~~~~~~~~~~~~~~~~~~

* Requests of one port and direction with the same ID leave downstream in
  arrival order, and their responses return to the client in that order, a
  faulted request's SLVERR included.
* Requests with different IDs are independent. A hit does not wait for an
  older miss of another ID, except where the write data rule below holds it.
* W beats are accepted in client order into a 16-beat buffer per port and
  leave downstream in downstream AW order. A write may go downstream ahead of
  an older write that is still waiting for its translation only if every
  beat from the oldest beat still held for downstream to the last beat of its
  own burst fits in the buffer. Otherwise writes go downstream in client
  order, which is always the case for a burst of more than 16 beats.
* A port holds ARREADY (AWREADY) low while its pending queue of eight reads
  (writes) is full, counting a request still in its lookup cycle, and while
  255 reads (writes) of the port have been accepted and not yet completed to
  the client.
* Reads and writes of one port are independent, as in AXI4.
* Requests from different ports, or of both worlds, to one page are
  translated independently. Which finishes first is free.
* Table-port reads of different walks may be issued and completed in any
  order. A walk issues one read at a time.
* Two requests that miss on one page may share one walk, or use two.

Registers
---------

The register file is reached over APB. ``PPROT[1]`` selects the bank: 0
selects the secure bank and 1 the normal bank. Both banks have the same map
below 0x100. Each bank's registers configure its own world only. Registers
marked *secure only* exist in the secure bank; a normal-bank access to one
reads zero, ignores the write and returns PSLVERR. An access to an offset not
in the map, or to an address that is not word aligned, reads zero, ignores
the write and returns PSLVERR. A write to a read-only field is ignored
without an error. A W1C flag is cleared by writing 1 to it, and a write of 0
leaves it. Writes honour PSTRB, and a CMD_OP write takes a byte lane with a
clear PSTRB bit as zero. Fields not listed read zero.

=======  ==============  ====  ==============================================
Offset   Name            Acc   Fields
=======  ==============  ====  ==============================================
0x000    ID              RO    0x4B54_0100
0x004    CTRL            RW    [0] ENABLE, [1] PF_ENABLE, [2] FQ_ENABLE
0x008    STATUS          W1C   [0] RING_RESET: a ring reset was seen
0x010    STRTAB_BASE_LO  RW    [31:5] table base bits 31:5
0x014    STRTAB_BASE_HI  RW    [7:0] table base bits 39:32
0x018    STRTAB_SIZE     RW    [8:0] number of streams. Values above
                               256 read back as written and act as 256
0x020    CMD_ADDR        RW    [28:0] page number for address commands
0x024    CMD_CTX         RW    [15:0] ASID, [29:16] VMID
0x028    CMD_OP          WO    [3:0] opcode, [15:8] stream ID. Writing
                               queues a command from CMD_ADDR, CMD_CTX and
                               this word. Reads zero
0x02C    CMD_STATUS      RO    [3:0] free queue entries, [8] ERROR (W1C)
0x030    SYNC_COUNT      RO    Syncs of this bank completed, modulo 2^32
0x040    FQ_BASE_LO      RW    [31:5] fault queue base bits 31:5
0x044    FQ_BASE_HI      RW    [7:0] fault queue base bits 39:32
0x048    FQ_SIZE         RW    [3:0] log2 of the queue size in records
0x04C    FQ_PROD         RO    [15:0] producer index
0x050    FQ_CONS         RW    [15:0] consumer index
0x054    FQ_STATUS       W1C   [0] OVERFLOW, [1] WRITE_ERROR
0x100    CLOCK_GATE      RW    Secure only. [3:0] ports, [4] L2, [5] walker
                               and PWC, [6] fault writer
0x104    QCH_CTRL        RW    Secure only. [0] ACCEPT_ENABLE
=======  ==============  ====  ==============================================

Every register resets to zero except ID and CMD_STATUS, whose free count
reads 8 because both queues are empty.

A set ``CLOCK_GATE`` bit lets the clock of that unit stop while the unit is
idle. The clock restarts in the cycle in which anything arrives for the unit,
so the bits change nothing that can be seen at the ports or in the registers.
``QCH_CTRL.ACCEPT_ENABLE`` clear makes the Q-Channel deny every request, as
described below.

With ``test_enable`` high every unit clock runs in every cycle, whatever the
``CLOCK_GATE`` bits and the state of the units, because it holds each clock
gate open. It is meant for scan and at-speed test and must be low in
functional use, where it is a static input. The ``CLOCK_GATE`` register, the
Q-Channel handshake, QACTIVE and the closed ports are not changed by it and
behave as described below. A clock controller can still stop ``clk`` itself
after an accept.

Commands
~~~~~~~~

A write to ``CMD_OP`` queues one command of the bank's world. The opcodes are:

======  ================  ====================================================
Code    Command           Clears
======  ================  ====================================================
1       INV_S1_ADDR       Translations of the page at CMD_ADDR for the VMID
                          and ASID, and global ones of the VMID
2       INV_S1_ADDR_VMID  Translations of the page for every ASID of the VMID
3       INV_S2_ADDR       Stage-2 translations of the guest page at CMD_ADDR
                          and every combined translation of the VMID
4       INV_ASID          Everything of the VMID and ASID, global included
5       INV_VMID          Everything of the VMID
6       INV_WORLD         Everything of the world
7       INV_STREAM        The cached descriptor of the stream
8       INV_ALL           Everything of both worlds (secure bank only)
9       SYNC              Nothing. Completes when every earlier invalidation
                          of its bank has taken effect in all four
                          instances
======  ================  ====================================================

An invalidation may clear more than it names, never less. A write to
``CMD_OP`` with an unknown opcode or ``INV_ALL`` from the normal bank sets
``CMD_STATUS.ERROR`` and queues nothing. So does any other command that finds
the queue full, except ``INV_WORLD`` and ``INV_ALL``: these go to a flush slot
of their own beside the queue, which always accepts them, as
*Shootdown ring and sync protocol* describes.

``SYNC_COUNT`` of a bank counts the syncs of that bank that have completed.
``STATUS.RING_RESET`` is set in both banks when the instance takes the RESET
of another node, and each bank clears its own copy.

Fault queue
~~~~~~~~~~~

Each world has a queue of ``2^FQ_SIZE`` records of 32 bytes at ``FQ_BASE``
(aligned to its size), written with ``t_awprot[1]`` = the world. A record is
written at ``FQ_BASE + 32 * FQ_PROD`` and ``FQ_PROD`` advances after an OKAY
write response. The queue is full when ``FQ_PROD + 1`` equals ``FQ_CONS``
modulo the size. A record that finds the queue full or the internal buffer
full is dropped and sets ``OVERFLOW``, as described below. A write that
returns an error sets ``WRITE_ERROR`` and the record is dropped. The world's
interrupt is high while ``FQ_ENABLE`` is set and ``FQ_PROD`` differs from
``FQ_CONS``. Records are written only while ``FQ_ENABLE`` is set.

Records come from the four client ports and from the walker, and several can
arrive in one cycle. The block holds up to two records per source, one record
per world waiting for its write, and one write per world in flight. Sources
are served in round-robin order. Records of one source are written in arrival
order, and records of different sources have no order. A record that arrives
while its source already holds two is dropped and sets ``OVERFLOW`` of its
world.

Because each world has at most one record write in flight, a failed write
leaves no gap in the queue. A write response other than OKAY (SLVERR, DECERR
or EXOKAY) sets ``WRITE_ERROR``, drops the record and leaves ``FQ_PROD``
unchanged. ``FQ_PROD`` advances in the cycle after an OKAY response.

A record's turn is the first cycle in which it waits in its world's slot for
the write channels. When the writer holds no other record, a record that
reaches the writer in cycle n has its turn in cycle n + 2. The record is
dropped as full only if the queue is full, by ``FQ_PROD`` and ``FQ_CONS``,
both in its turn and in the cycle before, and it is then dropped in the cycle
after its turn. While ``FQ_CONS`` only moves forward, as it does when software
consumes records, this is the same as a full queue in the turn: a record that
finds room in its turn is written, and a ``FQ_CONS`` write that takes effect
in the turn or earlier saves it. For example, with three records in a queue of
four, software that consumes one and writes ``FQ_CONS`` in the turn of a
fourth record gets that record written at the freed index.

Only two events set ``OVERFLOW``: a record dropped as full, and a record that
arrives while its source already holds two. A record is taken only while
``FQ_ENABLE`` of its world is set, and a buffered record is dropped if
``FQ_ENABLE`` is clear when its turn comes. Neither of these drops sets
``OVERFLOW``. A write that has already started completes and advances
``FQ_PROD`` as usual.

Indexes are taken modulo the queue size. ``FQ_PROD`` always reads below
``2^FQ_SIZE``, and bits of ``FQ_CONS`` at and above ``FQ_SIZE`` are ignored.
``FQ_PROD`` advances modulo the size of the moment. A change of ``FQ_SIZE``
leaves the held index unchanged, and it reads modulo the new size (for
example 5 with 8 records reads 1 with 4 records). ``FQ_SIZE`` 0 gives a queue
that is always full. Bits of ``FQ_BASE`` from bit 5 up to bit ``4 + FQ_SIZE``
are taken as zero. Software should change ``FQ_BASE`` and ``FQ_SIZE`` only
while ``FQ_ENABLE`` is clear.

``OVERFLOW`` and ``WRITE_ERROR`` are set within two cycles of the drop or the
write response. If a set and a write of 1 to clear fall in one cycle, the flag
stays set. The interrupts are registered and follow ``FQ_PROD``, ``FQ_CONS``
and ``FQ_ENABLE`` within two cycles.

=====  =======  ==============================================================
Word   Bits     Field
=====  =======  ==============================================================
0      3:0      CAUSE
0      5:4      STAGE
0      6        IMPLICIT: stage-2 fault of a stage-1 table read
0      7        WORLD
0      8        WRITE
0      9        INSTRUCTION: ARPROT[2] of a read, 0 for a write
0      10       PRIVILEGED
0      13:12    PORT
0      23:16    STREAM
1      40:0     Client address
2      40:0     GPA of a stage-2 fault, otherwise 0
3      15:0     ASID
3      29:16    VMID
=====  =======  ==============================================================

One record is written per faulting walk, for the first non-speculative
request attached to it, and one per request that faults with ``STREAM`` or
``DESC_ACCESS``. A bare-mode address fault (stage 0) writes no record.
ASID and VMID are not defined for a stage-0 fault (``STREAM`` or
``DESC_ACCESS``).

Q-Channel
---------

The Q-Channel lets a clock controller stop the clock of the instance.
``qreqn`` goes through a two-flop synchronizer, so the controller can sit in
another clock domain, and ``qacceptn`` and ``qdeny`` come from flops, gated
only with ``rst_n``. The instance answers a change of ``qreqn`` at the third
rising edge of ``clk`` after the first edge that samples the new level. For
example, with ``qreqn`` first sampled low at edge 10, the instance accepts or
denies at edge 13.

The instance accepts quiescence (QACCEPTn low) only when all of these hold in
the cycle that ends with the answering edge:

* ``QCH_CTRL.ACCEPT_ENABLE`` is set,
* the instance holds no transaction, walk, L2 lookup, install, command or
  ring message,
* the fault writer holds no record and has no write outstanding,
* both ring links are at rest, with req and ack low on both sides after
  synchronization,
* ``ring_in_req`` and ``ring_out_ack`` were low at the edge two cycles before
  the answering edge,
* no client AWVALID, WVALID or ARVALID is high and PSEL is low.

Otherwise it denies (QDENY high). While ``ACCEPT_ENABLE`` is clear, which is
its reset value, every request is denied. The states follow the AMBA
Q-Channel:

==========  =====  ========  =====  =========================================
State       QREQn  QACCEPTn  QDENY  Instance
==========  =====  ========  =====  =========================================
RUN         1      1         0      Normal operation
REQUEST     0      1         0      Normal operation until the answer
STOPPED     0      0         0      Ports closed, the clock may be stopped
EXIT        1      0         0      Ports closed until QACCEPTn rises
DENIED      0      1         1      Normal operation
CONTINUE    1      1         1      Normal operation, QDENY falls
==========  =====  ========  =====  =========================================

The controller lowers ``qreqn`` only in RUN and raises it only in STOPPED or
DENIED, and it must have the clock running again before it raises
``qreqn`` in STOPPED.

The ring levels come from other clock domains, so the Q-Channel takes them
through a synchronizer of its own and decides on that one sample. With
``qreqn`` first sampled low at edge 10, the answer at edge 13 uses the ring
levels of edge 11. A ``ring_in_req`` that rises after edge 11 does not hold
the answer back. The instance accepts, the req waits at the closed port, and
QACTIVE rises with it, so the controller restarts the clock if it had stopped
it and raises ``qreqn``. The message is taken after the exit.

While the ports are closed (QACCEPTn low) the instance accepts no transfer on
any port. AWREADY, WREADY and ARREADY of every client port and ``apb_pready``
are low, and the ring receiver ignores its synchronized ``ring_in_req``. A
requester simply waits with its VALID or PSEL high. ``ring_out_ack`` needs no
mask, because a neighbour raises it only in answer to ``ring_out_req`` and
both links are at rest when quiescence is accepted. The instance therefore
stays idle from the accept until the exit. An APB transfer that is already in its access phase when
QACCEPTn rises gets one more wait state before it completes.

QACTIVE is high while any client AWVALID, WVALID or ARVALID, PSEL, the raw
``ring_in_req`` or the raw ``ring_out_ack`` is high, and while the instance
holds any of the work in the second to fourth items above. It is
combinational, so it works with the clock stopped. The raw ring levels are used, not a difference from
their synchronized values, because both are low at rest and a request that
arrives as quiescence is accepted must still wake the clock.

A requester may raise VALID or PSEL after the accept and before the controller
has stopped the clock. That request waits at the closed port and holds QACTIVE
high from the moment the clock stops, so the controller starts the clock again
at once. With the clock stopped the instance holds no work, and QACTIVE equals
the OR of the raw terms above.

A reset returns the Q-Channel to RUN. If ``qreqn`` is low when reset ends,
the instance takes it as a new request and answers it as above.

Reset
-----

While ``rst_n`` is low, every VALID and READY output, both interrupts,
``qdeny`` and ``qactive`` are low and ``qacceptn`` is high. These outputs are
gated with ``rst_n`` itself, so they change in the same cycle as ``rst_n``.
``ring_in_ack`` and ``ring_out_req`` come from flops and are low from the
first rising edge of ``clk`` at which ``rst_n`` is sampled low. Reset clears
every cached descriptor, translation and walk step, every queue and every
register. Buffered fault records and record writes in flight are lost, and
``FQ_PROD`` returns to zero. The clients, the interconnect side and the APB
requester share the instance's reset domain and must be reset with it,
because transactions in flight are lost.

The ring neighbours are separate reset domains. A neighbour's reset is
handled by the ring protocol in *Shootdown ring and sync protocol*. The ring
data registers are not reset, so a reset on one side never changes data
under a handshake. Two ring registers keep their value across reset: the
last phase taken on ``ring_in`` and the RESET generation. Both may hold any
value at power-on.

Reset timing
~~~~~~~~~~~~

The instance has no reset synchronizer of its own. The integrator drives
``rst_n`` from the last flop of a reset synchronizer that is clocked by the
instance's ``clk`` and placed next to the instance, so that ``rst_n`` both
falls and rises just after a rising edge of ``clk``. Inside the instance
several unit outputs are gated with ``rst_n``, as are the VALID and READY
outputs, so paths from ``rst_n`` cross from unit to unit and need it early in
the cycle. The timing constraints of ``make synth`` and the port
budgets of the layout units assume this arrival at the ``rst_n`` pin,
counted from the rising edge of ``clk`` at the instance's flops:

========  ==========  =====================================================
Limit     Arrival     Assumes
========  ==========  =====================================================
Latest    235 ps      Clock to output of the synchronizer flop and its
                      output buffer at the slow corner, plus the wire to the
                      pin and the skew between the flop's clock and ours
Earliest  35 ps       The same flop and buffer at the fast corner, with no
                      wire
========  ==========  =====================================================

An ASAP7 ``DFFHQNx1`` with an ``INVx2`` as its output stage gives 92 to
152 ps at the slow corner for a load of 2 to 20 fF, and 40 to 62 ps at the
fast corner (an OpenSTA run by hand on the platform's libraries, with an
ideal clock). The latest arrival therefore leaves about 80 ps for the wire
and the clock skew. A synchronizer that sits further away, or on another
branch of the clock tree, must be buffered or placed so that it still meets
both limits.
