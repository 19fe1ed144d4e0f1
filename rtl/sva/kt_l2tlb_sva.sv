// Checker bound into kt_l2tlb
module kt_l2tlb_sva
  import kt_pkg::*;
  import kt_l2tlb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic [NUM_PORTS-1:0] port_req_valid,
    input logic [NUM_PORTS-1:0] port_req_ready,
    input l2_req_t port_req[NUM_PORTS],
    input logic [NUM_PORTS-1:0] port_fill_valid,
    input fill_t port_fill[NUM_PORTS],

    // Walker
    input logic walk_req_valid,
    input logic walk_req_ready,
    input walk_req_t walk_req,
    input logic walk_rsp_valid,
    input logic walk_rsp_ready,
    input walk_rsp_t walk_rsp,

    // Pipeline
    input logic m_valid,
    input op_kind_e m_kind,
    input logic [PORT_WIDTH-1:0] m_port,
    input logic [PEND_TAG_WIDTH-1:0] m_request_tag,
    input logic m_world,
    input logic m_tag_valid,
    input logic [L2_CTX_TAG_WIDTH-1:0] m_tag,
    input logic m_search,
    input ctx_t m_ctx,
    input logic [INDEX_WIDTH-1:0] m_index,
    input logic m_sram_read,
    input logic m_no_merge,
    input logic m_write_sram,
    input logic [L2_SUPER_ENTRIES-1:0] super_hit,
    input logic [NUM_PORTS-1:0][PEND_TAGS-1:0] request_stale,
    input logic install_write,
    input logic miss_push,
    input logic miss_in_ready,
    input logic lookup_sram,
    input logic sram_write,
    input logic a_sram_read,
    input logic a_bank,
    input logic [L2_BANKS-1:0] bank_write,
    input logic [L2_WAYS-1:0] install_way_select,
    input logic [VPN_TAG_WIDTH-1:0] install_vpn_tag,

    // Context table
    input logic allocate,
    input logic [L2_CTX_TAG_WIDTH-1:0] allocate_tag,
    input logic [L2_CTX_ENTRIES-1:0] in_use,
    input logic [L2_CTX_ENTRIES-1:0] ctx_valid,
    input ctx_t ctx_contexts[L2_CTX_ENTRIES],

    // SRAM entry flops
    input logic [NUM_SETS-1:0][L2_WAYS-1:0] meta_valid,
    input logic [L2_WAYS-1:0][L2_CTX_TAG_WIDTH-1:0] meta_tag[NUM_SETS],

    // Superpage array
    input logic [L2_SUPER_ENTRIES-1:0] super_valid,
    input entry_t super_entries[L2_SUPER_ENTRIES],
    input logic [L2_SUPER_ENTRIES-1:0] super_written,
    input logic clear_push,
    input logic clear_pending,
    input inv_cmd_t clear_cmd,

    // Flash clear landing on the valid bits
    input logic [L2_CTX_ENTRIES-1:0] flash_tag_q,

    // Cover point sources
    input logic apply_address,
    input logic inv_pending,
    input logic [L2_CTX_ENTRIES-1:0] ctx_flash,
    input logic install_stale,
    input fault_cause_e install_cause,
    input logic [NUM_PORTS-1:0] install_ports
);
  // Reset
  property p_reset_quiet;
    @(posedge clk) !rst_n |-> port_req_ready == '0 && port_fill_valid == '0 && !walk_req_valid
        && !walk_rsp_ready;
  endproperty
  a_reset_quiet :
  assert property (p_reset_quiet)
  else $error("kt_l2tlb: VALID or READY output high in reset");

  // Handshake stability. The previous cycle is kept in flops because $stable on an
  // element of an unpacked port array reported false changes in Verilator 5.052.
  logic [NUM_PORTS-1:0] req_waiting_q;
  l2_req_t req_q[NUM_PORTS];
  logic walk_req_waiting_q;
  walk_req_t walk_req_q;
  logic walk_rsp_waiting_q;
  walk_rsp_t walk_rsp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_waiting_q <= '0;
      walk_req_waiting_q <= 1'b0;
      walk_rsp_waiting_q <= 1'b0;
    end else begin
      req_waiting_q <= port_req_valid & ~port_req_ready;
      walk_req_waiting_q <= walk_req_valid && !walk_req_ready;
      walk_rsp_waiting_q <= walk_rsp_valid && !walk_rsp_ready;
    end
    req_q <= port_req;
    walk_req_q <= walk_req;
    walk_rsp_q <= walk_rsp;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        // A waiting request may only take the stale mark
        if (req_waiting_q[port]) begin
          l2_req_t marked;
          marked = req_q[port];
          marked.stale = port_req[port].stale;
          a_req_stable :
          assert (port_req_valid[port] && port_req[port] == marked &&
                  (port_req[port].stale || !req_q[port].stale))
          else $error("kt_l2tlb: port %0d request changed while waiting", port);
        end
      end
      // A waiting walk request may only take the stale mark of its lookup
      if (walk_req_waiting_q) begin
        walk_req_t marked;
        marked = walk_req_q;
        marked.req.stale = walk_req.req.stale;
        a_walk_req_stable :
        assert (walk_req_valid && walk_req == marked && (walk_req.req.stale || !walk_req_q.req.stale))
        else $error("kt_l2tlb: walk request changed while waiting");
      end
      // A waiting walk answer may only take the stale mark
      if (walk_rsp_waiting_q) begin
        walk_rsp_t marked_rsp;
        marked_rsp = walk_rsp_q;
        marked_rsp.stale = walk_rsp.stale;
        a_walk_rsp_stable :
        assert (walk_rsp_valid && walk_rsp == marked_rsp && (walk_rsp.stale || !walk_rsp_q.stale))
        else $error("kt_l2tlb: walk answer changed while waiting");
      end
    end
  end

  // One fill per accepted request
  logic [NUM_PORTS-1:0][PEND_TAGS-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_fill_valid[port]) begin
          a_fill_expected :
          assert (outstanding[port][port_fill[port].tag])
          else
            $error(
                "kt_l2tlb: fill to port %0d tag %0d without a request", port, port_fill[port].tag
            );
          outstanding[port][port_fill[port].tag] <= 1'b0;
        end
        if (port_req_valid[port] && port_req_ready[port]) begin
          a_tag_free :
          assert (!outstanding[port][port_req[port].tag])
          else $error("kt_l2tlb: port %0d reused tag %0d", port, port_req[port].tag);
          outstanding[port][port_req[port].tag] <= 1'b1;
        end
      end
      if (walk_rsp_valid && walk_rsp_ready) begin
        a_rsp_requesters :
        assert (walk_rsp.port_mask != '0)
        else $error("kt_l2tlb: walk answer without requesters");
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (walk_rsp.port_mask[port]) begin
            a_rsp_known :
            assert (outstanding[port][walk_rsp.tags[port]])
            else
              $error("kt_l2tlb: walk answer for idle port %0d tag %0d", port, walk_rsp.tags[port]);
          end
        end
      end
    end
  end

  // Lookup slots are reserved in the miss queue
  a_miss_room :
  assert property (@(posedge clk) disable iff (!rst_n) miss_push |-> miss_in_ready)
  else $error("kt_l2tlb: miss queue overflow");

  // The SRAM is read for exactly the lookups that have a context tag and may merge, whether
  // they hit a superpage or not, the SRAM installs and the invalidation reads
  logic sram_read_wanted;

  assign sram_read_wanted = m_kind == OP_INV_READ
      || (m_kind == OP_LOOKUP && m_tag_valid && !m_no_merge)
      || (m_kind == OP_INSTALL && m_write_sram);

  a_sram_read_needed :
  assert property (@(posedge clk) disable iff (!rst_n) m_sram_read |-> m_valid && sram_read_wanted)
  else $error("kt_l2tlb: SRAM read for an operation that does not use the set");

  a_sram_read_made :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && sram_read_wanted |-> m_sram_read)
  else $error("kt_l2tlb: no SRAM read for an operation that uses the set");

  // Each bank has one port, so a read never starts on the bank that an install writes
  a_bank_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) a_sram_read |-> !bank_write[a_bank])
  else $error("kt_l2tlb: SRAM read and install write on bank %0d in one cycle", a_bank);

  // The allocation skips only the tag in the match stage, so one more must exist
  initial begin
    a_ctx_entries :
    assert (L2_CTX_ENTRIES >= 2)
    else
      $error("kt_l2tlb: a context table of %0d entries leaves no tag to allocate", L2_CTX_ENTRIES);
  end

  // Tag reuse: a tag carried in the pipeline is never reallocated, and a reallocated
  // tag owns no SRAM entry but the install's own once its flash clear has landed, a cycle
  // after the allocation
  logic [1:0] allocate_q;
  logic [1:0][L2_CTX_TAG_WIDTH-1:0] allocate_tag_q;
  logic written_q;
  logic [INDEX_WIDTH-1:0] written_index_q;
  logic [L2_WAYS-1:0] written_way_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocate_q <= '0;
      written_q  <= 1'b0;
    end else begin
      allocate_q <= {allocate_q[0], allocate};
      written_q  <= sram_write;
    end
    allocate_tag_q  <= {allocate_tag_q[0], allocate_tag};
    written_index_q <= m_index;
    written_way_q   <= install_way_select;
  end

  a_alloc_idle_tag :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> !in_use[allocate_tag])
  else $error("kt_l2tlb: tag %0d reallocated while in flight", allocate_tag);

  logic reused_tag_held;

  always_comb begin
    reused_tag_held = 1'b0;
    for (int index = 0; index < NUM_SETS; index++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        if (meta_valid[index][way] && meta_tag[index][way] == allocate_tag_q[1]
            && !(written_q && written_index_q == INDEX_WIDTH'(index) && written_way_q[way]))
          reused_tag_held = 1'b1;
      end
    end
  end

  a_alloc_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) allocate_q[1] |-> !reused_tag_held)
  else $error("kt_l2tlb: tag %0d reused before its entries were cleared", allocate_tag_q[1]);

  // SRAM writes and hits use the tag of their own context
  a_write_own_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      sram_write |-> m_tag_valid && ctx_valid[m_tag] && ctx_contexts[m_tag] == m_ctx)
  else $error("kt_l2tlb: install under a tag of another context");

  a_hit_own_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_sram |-> m_tag_valid && ctx_valid[m_tag] && ctx_contexts[m_tag] == m_ctx)
  else $error("kt_l2tlb: SRAM hit under a tag of another context");

  // No two valid SRAM entries for one page in one context. The checker keeps its own copy
  // of the page tag written into each way.
  logic [VPN_TAG_WIDTH-1:0] shadow_vpn_tag[NUM_SETS][L2_WAYS];

  always_ff @(posedge clk) begin
    if (sram_write) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        if (install_way_select[way]) begin
          shadow_vpn_tag[m_index][way] <= install_vpn_tag;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && written_q) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        for (int other = 0; other < L2_WAYS; other++) begin
          if (written_way_q[way] && other != way) begin
            a_sram_unique :
            assert (!(meta_valid[written_index_q][other]
                      && meta_tag[written_index_q][other] == meta_tag[written_index_q][way]
                      && shadow_vpn_tag[written_index_q][other]
                         == shadow_vpn_tag[written_index_q][way]))
            else $error("kt_l2tlb: two SRAM entries for one page in set %0d", written_index_q);
          end
        end
      end
    end
  end

  // No two valid superpage entries that one lookup could both match
  function automatic logic super_overlap(ctx_t a_ctx, logic a_global, logic [VPN_WIDTH-1:0] a_vpn,
                                         page_size_e a_size, ctx_t b_ctx, logic b_global,
                                         logic [VPN_WIDTH-1:0] b_vpn, page_size_e b_size);
    super_overlap = a_ctx.world == b_ctx.world && a_ctx.s1_enable == b_ctx.s1_enable
        && a_ctx.s2_enable == b_ctx.s2_enable && a_ctx.vmid == b_ctx.vmid
        && (a_ctx.asid == b_ctx.asid || a_global || b_global)
        && page_match(a_vpn, b_vpn, larger_size(a_size, b_size));
  endfunction

  logic [SUPER_INDEX_WIDTH-1:0] written_slot;
  logic super_duplicate;

  always_comb begin
    written_slot = '0;
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      if (super_written[entry]) written_slot = SUPER_INDEX_WIDTH'(entry);
    end
    super_duplicate = 1'b0;
    for (int other = 0; other < L2_SUPER_ENTRIES; other++) begin
      if (SUPER_INDEX_WIDTH'(other) != written_slot && super_valid[other] && super_overlap(
              super_entries[other].ctx,
              super_entries[other].is_global,
              super_entries[other].vpn,
              super_entries[other].size,
              super_entries[written_slot].ctx,
              super_entries[written_slot].is_global,
              super_entries[written_slot].vpn,
              super_entries[written_slot].size
          )) begin
        super_duplicate = 1'b1;
      end
    end
  end

  a_super_unique :
  assert property (@(posedge clk) disable iff (!rst_n) super_written != '0 |-> !super_duplicate)
  else $error("kt_l2tlb: superpage entry %0d overlaps another valid entry", written_slot);

  // Superpage clears run in the cycle after their apply, on comparators of their own. A
  // search in that cycle entered in the apply cycle, so it is stale when of the command's
  // world, and an install then writes nothing of that world. After the clear no valid
  // entry is one that the command names.
  function automatic logic clear_covers(inv_cmd_t command, entry_t entry);
    logic same_page;
    same_page = entry.vpn[VPN_WIDTH-1:2*LEVEL_BITS] == command.vpn[VPN_WIDTH-1:2*LEVEL_BITS]
        && (entry.s1_size == PAGE_1G
            || entry.vpn[LEVEL_BITS+:LEVEL_BITS] == command.vpn[LEVEL_BITS+:LEVEL_BITS]);
    case (command.op)
      CMD_INV_ALL: clear_covers = 1'b1;
      CMD_INV_WORLD: clear_covers = entry.ctx.world == command.world;
      CMD_INV_VMID, CMD_INV_S2_ADDR:
      clear_covers = entry.ctx.world == command.world && entry.ctx.vmid == command.vmid;
      CMD_INV_ASID:
      clear_covers = entry.ctx.world == command.world && entry.ctx.vmid == command.vmid
          && (entry.is_global || entry.ctx.asid == command.asid);
      CMD_INV_S1_ADDR_VMID:
      clear_covers = entry.ctx.world == command.world && entry.ctx.vmid == command.vmid
          && same_page;
      CMD_INV_S1_ADDR:
      clear_covers = entry.ctx.world == command.world && entry.ctx.vmid == command.vmid
          && (entry.is_global || entry.ctx.asid == command.asid) && same_page;
      default: clear_covers = 1'b0;
    endcase
  endfunction

  logic clear_covers_m;
  logic clear_checked_q;
  inv_cmd_t clear_checked_cmd_q;
  logic clear_left;
  logic clear_pair;

  assign clear_covers_m = clear_pending
      && (clear_cmd.op == CMD_INV_ALL || clear_cmd.world == m_world);
  assign clear_pair = clear_pending && clear_push;

  always_ff @(posedge clk) begin
    if (!rst_n) clear_checked_q <= 1'b0;
    else clear_checked_q <= clear_pending;
    clear_checked_cmd_q <= clear_cmd;
  end

  always_comb begin
    clear_left = 1'b0;
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      if (super_valid[entry] && clear_covers(clear_checked_cmd_q, super_entries[entry])) begin
        clear_left = 1'b1;
      end
    end
  end

  a_clear_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) clear_push |=> clear_pending)
  else $error("kt_l2tlb: superpage clear not run in the cycle after its apply");

  a_clear_complete :
  assert property (@(posedge clk) disable iff (!rst_n) clear_checked_q |-> !clear_left)
  else $error("kt_l2tlb: superpage entry left valid after a clear that covers it");

  a_search_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_search && m_kind == OP_LOOKUP && clear_covers_m |-> request_stale[m_port][m_request_tag])
  else $error("kt_l2tlb: lookup searched in its world's clear cycle without the stale mark");

  a_install_before_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_search && m_kind == OP_INSTALL && clear_covers_m |-> !install_write)
  else $error("kt_l2tlb: install searched in its world's clear cycle and was written");

  // A set read in the cycle that a flash clear lands is a lookup that the apply made stale
  a_flash_read_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_kind == OP_LOOKUP && m_tag_valid && flash_tag_q[m_tag]
      |-> request_stale[m_port][m_request_tag])
  else $error("kt_l2tlb: lookup read a set with a flashed tag without the stale mark");

  // Cover points
  c_super_hit_sram_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_kind == OP_LOOKUP && super_hit != '0 && m_sram_read);

  c_search_in_clear :
  cover property (@(posedge clk) disable iff (!rst_n) m_search && clear_pending);

  c_clear_pair :
  cover property (@(posedge clk) disable iff (!rst_n) clear_pair);

  c_flash_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_kind == OP_LOOKUP && m_tag_valid && flash_tag_q[m_tag]);

  c_tag_reused :
  cover property (@(posedge clk) disable iff (!rst_n) allocate && ctx_valid[allocate_tag]);

  c_splintered_flash :
  cover property (@(posedge clk) disable iff (!rst_n)
      apply_address && !inv_pending && ctx_flash != '0);

  c_stale_answer_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_kind == OP_INSTALL && install_stale && install_cause == FAULT_NONE &&
      install_ports != '0);
endmodule
