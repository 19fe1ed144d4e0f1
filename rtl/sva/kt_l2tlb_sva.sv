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
    input logic [NUM_PORTS-1:0][PEND_TAGS-1:0] request_stale,
    input logic install_write,
    input logic miss_push,
    input logic miss_in_ready,
    input logic r_valid,
    input op_kind_e r_kind,
    input ctx_t r_ctx,
    input logic [INDEX_WIDTH-1:0] r_index,
    input logic r_tag_valid,
    input logic [L2_CTX_TAG_WIDTH-1:0] r_tag,
    input logic r_sram_read,
    input logic [L2_SUPER_ENTRIES-1:0] r_super_hit,
    input logic lookup_sram,
    input logic sram_write,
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
    input logic clear_turn,
    input logic [1:0] clear_count,
    input inv_cmd_t clear_head,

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

  // A superpage hit keeps the SRAM off
  a_super_sram_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid && r_kind == OP_LOOKUP && r_sram_read |-> r_super_hit == '0)
  else $error("kt_l2tlb: SRAM read after a superpage hit");

  // Tag reuse: a tag carried in the pipeline is never reallocated, and a reallocated
  // tag owns no SRAM entry once its flash clear has landed, a cycle after the allocation
  logic [1:0] allocate_q;
  logic [1:0][L2_CTX_TAG_WIDTH-1:0] allocate_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) allocate_q <= '0;
    else allocate_q <= {allocate_q[0], allocate};
    allocate_tag_q <= {allocate_tag_q[0], allocate_tag};
  end

  a_alloc_idle_tag :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> !in_use[allocate_tag])
  else $error("kt_l2tlb: tag %0d reallocated while in flight", allocate_tag);

  logic reused_tag_held;

  always_comb begin
    reused_tag_held = 1'b0;
    for (int index = 0; index < NUM_SETS; index++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        if (meta_valid[index][way] && meta_tag[index][way] == allocate_tag_q[1])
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
      sram_write |-> r_tag_valid && ctx_valid[r_tag] && ctx_contexts[r_tag] == r_ctx)
  else $error("kt_l2tlb: install under a tag of another context");

  a_hit_own_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_sram |-> r_tag_valid && ctx_valid[r_tag] && ctx_contexts[r_tag] == r_ctx)
  else $error("kt_l2tlb: SRAM hit under a tag of another context");

  // No two valid SRAM entries for one page in one context. The checker keeps its own copy
  // of the page tag written into each way.
  logic [VPN_TAG_WIDTH-1:0] shadow_vpn_tag[NUM_SETS][L2_WAYS];
  logic written_q;
  logic [INDEX_WIDTH-1:0] written_index_q;
  logic [L2_WAYS-1:0] written_way_q;

  always_ff @(posedge clk) begin
    if (!rst_n) written_q <= 1'b0;
    else written_q <= sram_write;
    written_index_q <= r_index;
    written_way_q   <= install_way_select;
    if (sram_write) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        if (install_way_select[way]) begin
          shadow_vpn_tag[r_index][way] <= install_vpn_tag;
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

  // Superpage clears and searches take turns on one comparator per entry. A clear waits
  // behind at most one search, the one that entered in its apply cycle, and that search is
  // stale when of the command's world.
  logic clear_push_q;
  logic clear_covers_m;

  always_ff @(posedge clk) begin
    if (!rst_n) clear_push_q <= 1'b0;
    else clear_push_q <= clear_push;
  end

  assign clear_covers_m = clear_count != '0
      && (clear_head.op == CMD_INV_ALL || clear_head.world == m_world);

  a_clear_turn_free :
  assert property (@(posedge clk) disable iff (!rst_n) clear_turn |-> !m_search)
  else $error("kt_l2tlb: superpage clear and search in one cycle");

  a_clear_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_count != 2'd3 && (clear_count != 2'd2 || clear_turn))
  else $error("kt_l2tlb: superpage clear queue overflow");

  a_search_after_clears :
  assert property (@(posedge clk) disable iff (!rst_n) m_search |-> clear_count == 2'(clear_push_q))
  else $error("kt_l2tlb: search ahead of an older superpage clear");

  a_search_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_search && m_kind == OP_LOOKUP && clear_covers_m |-> request_stale[m_port][m_request_tag])
  else $error("kt_l2tlb: lookup searched before its world's clear without the stale mark");

  a_install_before_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_search && m_kind == OP_INSTALL && clear_covers_m |=> !install_write)
  else $error("kt_l2tlb: install searched before its world's clear and was written");

  // A set read in the cycle that a flash clear lands is a lookup that the apply made stale
  a_flash_read_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_kind == OP_LOOKUP && m_tag_valid && flash_tag_q[m_tag]
      |-> request_stale[m_port][m_request_tag])
  else $error("kt_l2tlb: lookup read a set with a flashed tag without the stale mark");

  // Cover points
  c_super_hit_sram_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_valid && r_kind == OP_LOOKUP && r_super_hit != '0 && !r_sram_read);

  c_search_in_apply :
  cover property (@(posedge clk) disable iff (!rst_n) m_search && clear_count != '0);

  c_clear_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) clear_count == 2'd2);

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
      r_valid && r_kind == OP_INSTALL && install_stale && install_cause == FAULT_NONE &&
      install_ports != '0);
endmodule
