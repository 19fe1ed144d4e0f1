// Pending pages of one port: eight slots, each one L2 request and one fill, shared by both
// directions. Cycle-1 misses join a slot of the same page and context or take a free one and
// go straight into the L2 request register. Retries from the queues and next-page prefetches
// share a second path that is one cycle behind, reserves its slot first and gives way to a
// same-cycle miss on its page. A page and context therefore have one live request, apart
// from no_merge requests and requests left behind by a stale one.
module kt_utlb_pages
  import kt_pkg::*;
  import kt_utlb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Cycle-1 misses
    input logic ar_miss_valid,
    input lookup_t ar_miss,
    output logic ar_join,
    output logic ar_alloc,
    output logic [PEND_TAG_WIDTH-1:0] ar_tag,
    output logic ar_filled,
    input logic aw_miss_valid,
    input lookup_t aw_miss,
    output logic aw_join,
    output logic aw_alloc,
    output logic [PEND_TAG_WIDTH-1:0] aw_tag,
    output logic aw_filled,

    // Retries from the queues
    input logic ar_retry_valid,
    input lookup_t ar_retry,
    input logic [QUEUE_INDEX_WIDTH-1:0] ar_retry_index,
    output logic ar_retry_take,
    input logic aw_retry_valid,
    input lookup_t aw_retry,
    input logic [QUEUE_INDEX_WIDTH-1:0] aw_retry_index,
    output logic aw_retry_take,
    output logic retry_done,
    output logic retry_done_write,
    output logic [QUEUE_INDEX_WIDTH-1:0] retry_done_index,
    output logic [PEND_TAG_WIDTH-1:0] retry_done_tag,

    // Pages in first use
    input logic ar_prefetch_valid,
    input prefetch_t ar_prefetch,
    output logic ar_prefetch_accept,
    input logic aw_prefetch_valid,
    input prefetch_t aw_prefetch,
    output logic aw_prefetch_accept,

    // Micro-TLB probe and install
    output logic [VPN_WIDTH-1:0] probe_vpn,
    output ctx_t probe_ctx,
    input logic probe_ready,
    input logic probe_hit,
    output logic install_valid,
    output entry_t install_entry,
    output logic install_used,

    // L2
    output logic l2_req_valid,
    input logic l2_req_ready,
    output l2_req_t l2_req,
    input logic l2_fill_valid,
    input fill_t l2_fill,
    output logic fill_prefetch,

    input world_cfg_t [NUM_WORLDS-1:0] cfg_world,
    input logic inv_apply,
    input inv_cmd_t inv_cmd,
    input logic inv_epoch,
    output logic [1:0] pending,
    output logic idle
);

  // Slots
  logic [PEND_TAGS-1:0] slot_valid;
  logic [PEND_TAGS-1:0] slot_requested;
  logic [PEND_TAGS-1:0] slot_prefetch;
  logic [PEND_TAGS-1:0] slot_no_merge;
  logic [PEND_TAGS-1:0] slot_stale;
  logic [PEND_TAGS-1:0] slot_demand;
  logic [PEND_TAGS-1:0] slot_epoch;
  lookup_t slot_lookup[PEND_TAGS];

  logic [PEND_TAGS-1:0] filling;
  logic [PEND_TAGS-1:0] joinable;
  logic [PEND_TAGS-1:0] slot_marked;
  logic ar_marked;
  logic aw_marked;

  // Cycle-1 misses
  logic [PEND_TAGS-1:0] ar_same;
  logic [PEND_TAGS-1:0] aw_same;
  logic [PEND_TAGS-1:0] free_for_miss;
  logic [PEND_TAGS-1:0] ar_alloc_onehot;
  logic [PEND_TAGS-1:0] aw_alloc_onehot;
  logic [PEND_TAG_WIDTH-1:0] ar_alloc_tag;
  logic [PEND_TAG_WIDTH-1:0] aw_alloc_tag;
  logic aw_with_ar;

  // Retry and prefetch path
  logic other_valid;
  logic other_prefetch;
  lookup_t other_lookup;
  logic other_write;
  logic [QUEUE_INDEX_WIDTH-1:0] other_index;
  logic other_epoch;
  logic [PEND_TAGS-1:0] other_same;
  logic [PEND_TAGS-1:0] other_join_vector;
  logic [PEND_TAGS-1:0] reserve_onehot;
  logic [PEND_TAG_WIDTH-1:0] reserve_tag;
  logic other_yield;
  logic other_join;
  logic other_alloc;
  logic other_drop;
  logic other_marked;
  logic other_load;
  logic load_ar_retry;
  logic load_aw_retry;
  logic retry_turn;

  // Prefetch stages
  logic p1_valid;
  prefetch_t p1;
  logic p1_epoch;
  logic p2_valid;
  lookup_t p2_lookup;
  logic p2_epoch;
  logic p1_left;
  logic p2_left;
  logic p2_to_other;
  logic p1_to_p2;
  logic p1_free;
  logic [VPN_WIDTH:0] p1_target;
  lookup_t p1_lookup;
  logic install_prefetch_valid;
  logic install_prefetch_accept;
  prefetch_t install_prefetch;

  // Install
  logic [PEND_TAG_WIDTH-1:0] fill_tag;
  logic install_world;

  // L2 request register
  logic req_valid_q;
  logic req_load;
  logic [PEND_TAGS-1:0] unsent_demand;
  logic [PEND_TAGS-1:0] unsent_prefetch;
  logic [PEND_TAGS-1:0] load_slot_onehot;
  logic [PEND_TAGS-1:0] demand_pick;
  logic [PEND_TAGS-1:0] prefetch_pick;
  // Kept binary, so that synthesis does not recode the pointers into state machines
  // whose flops lose their RTL names and visible reset
  (* fsm_encoding = "none" *) logic [PEND_TAG_WIDTH-1:0] demand_last;
  (* fsm_encoding = "none" *) logic [PEND_TAG_WIDTH-1:0] prefetch_last;
  logic [PREFETCH_WAIT_WIDTH-1:0] prefetch_wait;
  logic prefetch_due;
  logic load_prefetch;
  logic load_ar;
  logic load_aw;

  function automatic logic [PEND_TAGS-1:0] first_set(logic [PEND_TAGS-1:0] vector);
    first_set = '0;
    for (int i = 0; i < PEND_TAGS; i++) begin
      if (vector[i] && first_set == '0) first_set[i] = 1'b1;
    end
  endfunction

  function automatic logic [PEND_TAGS-1:0] last_set(logic [PEND_TAGS-1:0] vector);
    last_set = '0;
    for (int i = PEND_TAGS - 1; i >= 0; i--) begin
      if (vector[i] && last_set == '0) last_set[i] = 1'b1;
    end
  endfunction

  // Round-robin pick: the first set bit above the last grant, else the first set bit
  function automatic logic [PEND_TAGS-1:0] next_set(logic [PEND_TAGS-1:0] vector,
                                                    logic [PEND_TAG_WIDTH-1:0] last);
    logic [PEND_TAGS-1:0] above;
    for (int i = 0; i < PEND_TAGS; i++) above[i] = vector[i] && PEND_TAG_WIDTH'(i) > last;
    next_set = (above != '0) ? first_set(above) : first_set(vector);
  endfunction

  function automatic logic [PEND_TAG_WIDTH-1:0] encode(logic [PEND_TAGS-1:0] onehot);
    encode = '0;
    for (int i = 0; i < PEND_TAGS; i++) begin
      if (onehot[i]) encode = encode | PEND_TAG_WIDTH'(i);
    end
  endfunction

  // Page compare and request build read only the fields they need
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_page(lookup_t a, lookup_t b);
    same_page = addr_vpn(a.addr) == addr_vpn(b.addr) && a.ctx == b.ctx;
  endfunction

  function automatic l2_req_t make_req(lookup_t lookup, logic [PEND_TAG_WIDTH-1:0] tag,
                                       logic prefetch, logic no_merge, logic stale, logic epoch);
    make_req.tag = tag;
    make_req.prefetch = prefetch;
    make_req.no_merge = no_merge;
    make_req.stale = stale;
    make_req.epoch = epoch;
    make_req.ctx = lookup.ctx;
    make_req.s1_root = lookup.s1_root;
    make_req.s2_root = lookup.s2_root;
    make_req.addr = lookup.addr;
    make_req.access = lookup.access;
    make_req.sid = lookup.sid;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot status
  assign fill_tag = l2_fill.tag;
  always_comb begin
    for (int s = 0; s < PEND_TAGS; s++) begin
      filling[s] = l2_fill_valid && fill_tag == PEND_TAG_WIDTH'(s);
      joinable[s] = slot_valid[s] && !slot_stale[s] && !slot_no_merge[s];
      slot_marked[s] = inv_apply && inv_marks_world(inv_cmd, slot_lookup[s].ctx.world);
      ar_same[s] = joinable[s] && same_page(slot_lookup[s], ar_miss);
      aw_same[s] = joinable[s] && same_page(slot_lookup[s], aw_miss);
      other_same[s] = slot_valid[s] && same_page(slot_lookup[s], other_lookup);
    end
  end

  assign ar_marked = inv_apply && inv_marks_world(inv_cmd, ar_miss.ctx.world);
  assign aw_marked = inv_apply && inv_marks_world(inv_cmd, aw_miss.ctx.world);

  // The second path reserves the first free slot whether or not it ends up using it
  assign reserve_onehot = other_valid ? first_set(~slot_valid) : '0;
  assign reserve_tag = encode(reserve_onehot);
  assign free_for_miss = ~slot_valid & ~reserve_onehot;

  // Read miss
  assign ar_join = ar_miss_valid && ar_same != '0;
  assign ar_alloc_onehot = (ar_miss_valid && !ar_join) ? first_set(free_for_miss) : '0;
  assign ar_alloc = ar_alloc_onehot != '0;
  assign ar_alloc_tag = encode(ar_alloc_onehot);
  assign ar_tag = ar_join ? encode(first_set(ar_same)) : ar_alloc_tag;
  assign ar_filled = ar_join && filling[ar_tag];

  // Write miss, which may share the slot the read takes in the same cycle
  assign aw_with_ar = ar_alloc && !ar_miss.stale && same_page(ar_miss, aw_miss);
  assign aw_join = aw_miss_valid && (aw_same != '0 || aw_with_ar);
  assign aw_alloc_onehot = (aw_miss_valid && !aw_join) ? last_set(
      free_for_miss & ~ar_alloc_onehot
  ) : '0;
  assign aw_alloc = aw_alloc_onehot != '0;
  assign aw_alloc_tag = encode(aw_alloc_onehot);
  assign aw_tag = (aw_same != '0) ? encode(
      first_set(aw_same)
  ) : aw_with_ar ? ar_alloc_tag : aw_alloc_tag;
  assign aw_filled = aw_miss_valid && aw_same != '0 && filling[aw_tag];

  // Retry and prefetch path
  assign other_join_vector = other_same & joinable & ~filling;
  assign other_yield = (ar_alloc && same_page(
      ar_miss, other_lookup
  )) || (aw_alloc && same_page(
      aw_miss, other_lookup
  ));
  assign other_marked = inv_apply && inv_marks_world(inv_cmd, other_lookup.ctx.world);
  assign probe_vpn = addr_vpn(other_lookup.addr);
  assign probe_ctx = other_lookup.ctx;

  always_comb begin
    other_join  = 1'b0;
    other_alloc = 1'b0;
    other_drop  = 1'b0;
    if (other_valid) begin
      if (other_prefetch) begin
        // A prefetch of a page that is cached or pending, with no free slot or of a left epoch
        // is dropped. The micro-TLB probe waits while an apply or a fill has the search port.
        if ((other_same & ~slot_stale) != '0 || reserve_onehot == '0 || other_marked ||
            other_epoch != inv_epoch) begin
          other_drop = 1'b1;
        end else if (probe_ready && probe_hit) begin
          other_drop = 1'b1;
        end else if (probe_ready && !other_yield) begin
          other_alloc = 1'b1;
        end
      end else if (!other_lookup.no_merge && other_join_vector != '0) begin
        other_join = 1'b1;
      end else if (!other_lookup.no_merge && (other_same & joinable & filling) != '0) begin
        // Joining a slot in its fill cycle would miss the fill, so wait one cycle
        other_join = 1'b0;
      end else if (reserve_onehot != '0 && !other_yield) begin
        other_alloc = 1'b1;
      end
    end
  end

  assign retry_done = other_valid && !other_prefetch && (other_join || other_alloc);
  assign retry_done_write = other_write;
  assign retry_done_index = other_index;
  assign retry_done_tag = other_join ? encode(first_set(other_join_vector)) : reserve_tag;

  // Load the second path from a retry, else from the prefetch stage
  always_comb begin
    load_ar_retry = 1'b0;
    load_aw_retry = 1'b0;
    if (!other_valid) begin
      if (ar_retry_valid && (!aw_retry_valid || !retry_turn)) load_ar_retry = 1'b1;
      else if (aw_retry_valid) load_aw_retry = 1'b1;
    end
  end
  assign ar_retry_take = load_ar_retry;
  assign aw_retry_take = load_aw_retry;
  assign p2_to_other = p2_valid && !p2_left && !other_valid && !ar_retry_valid && !aw_retry_valid;
  assign other_load = load_ar_retry || load_aw_retry || p2_to_other;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_valid <= 1'b0;
      retry_turn  <= 1'b0;
    end else begin
      if (other_load) other_valid <= 1'b1;
      else if (other_join || other_alloc || other_drop) other_valid <= 1'b0;
      if (load_ar_retry) retry_turn <= 1'b1;
      else if (load_aw_retry) retry_turn <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (other_load) begin
      other_prefetch <= p2_to_other;
      other_write <= load_aw_retry;
      other_index <= load_aw_retry ? aw_retry_index : ar_retry_index;
      other_epoch <= p2_epoch;
      if (load_ar_retry) other_lookup <= ar_retry;
      else if (load_aw_retry) other_lookup <= aw_retry;
      else other_lookup <= p2_lookup;
    end else if (other_marked) begin
      other_lookup.stale <= 1'b1;
    end
  end

  // Install of a fill
  assign install_world = slot_lookup[fill_tag].ctx.world;
  assign install_valid = l2_fill_valid && slot_valid[fill_tag] &&
      l2_fill.fault.cause == FAULT_NONE && !l2_fill.stale && !slot_stale[fill_tag] &&
      !(inv_apply && inv_marks_world(
      inv_cmd, install_world
  ));
  assign install_entry = l2_fill.entry;
  assign fill_prefetch = slot_prefetch[fill_tag];

  // An install for a demand request is the first use of its page
  assign install_prefetch_valid = install_valid && slot_demand[fill_tag] &&
      slot_lookup[fill_tag].prefetch_enable && cfg_world[install_world].prefetch_enable;
  assign install_used = slot_demand[fill_tag] &&
      (!install_prefetch_valid || install_prefetch_accept);
  assign install_prefetch.vpn = l2_fill.entry.vpn;
  assign install_prefetch.size = l2_fill.entry.size;
  assign install_prefetch.distance = slot_lookup[fill_tag].prefetch_distance;
  assign install_prefetch.ctx = slot_lookup[fill_tag].ctx;
  assign install_prefetch.s1_root = slot_lookup[fill_tag].s1_root;
  assign install_prefetch.s2_root = slot_lookup[fill_tag].s2_root;
  assign install_prefetch.sid = slot_lookup[fill_tag].sid;

  // A prefetch of an epoch that a drain has left is dropped where it waits. The second path
  // takes a prefetch only when no retry waits, so under steady misses it can wait for as long
  // as they last, and the drain with it.
  assign p1_left = p1_epoch != inv_epoch;
  assign p2_left = p2_epoch != inv_epoch;

  // Prefetch stage 1 takes one page per cycle: install first, then read, then write
  assign p1_to_p2 = p1_valid && (!p2_valid || p2_to_other);
  assign p1_free = !p1_valid || p1_to_p2;
  assign install_prefetch_accept = install_prefetch_valid && p1_free;
  assign ar_prefetch_accept = ar_prefetch_valid && p1_free && !install_prefetch_valid;
  assign aw_prefetch_accept = aw_prefetch_valid && p1_free && !install_prefetch_valid &&
      !ar_prefetch_valid;

  // Stage 2 target: P + d pages of P's size, dropped past the top of the address space
  always_comb begin
    logic [VPN_WIDTH:0] delta;
    logic [2:0] distance;
    distance = (p1.distance == 3'd0) ? 3'd1 : p1.distance;
    case (p1.size)
      PAGE_2M: delta = (VPN_WIDTH + 1)'(distance) << LEVEL_BITS;
      PAGE_1G: delta = (VPN_WIDTH + 1)'(distance) << (2 * LEVEL_BITS);
      default: delta = (VPN_WIDTH + 1)'(distance);
    endcase
    p1_target = {1'b0, p1.vpn & page_mask(p1.size)} + delta;

    p1_lookup = '0;
    p1_lookup.ctx = p1.ctx;
    p1_lookup.s1_root = p1.s1_root;
    p1_lookup.s2_root = p1.s2_root;
    p1_lookup.addr = {p1_target[VPN_WIDTH-1:0], {PAGE_SHIFT{1'b0}}};
    p1_lookup.sid = p1.sid;
    p1_lookup.prefetch_enable = 1'b1;
    p1_lookup.prefetch_distance = p1.distance;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
    end else begin
      if (install_prefetch_accept || ar_prefetch_accept || aw_prefetch_accept) begin
        p1_valid <= 1'b1;
      end else if (p1_to_p2 || p1_left || (inv_apply && inv_marks_world(
              inv_cmd, p1.ctx.world
          ))) begin
        p1_valid <= 1'b0;
      end

      if (p1_to_p2 && !p1_left && !p1_target[VPN_WIDTH] && !(inv_apply && inv_marks_world(
              inv_cmd, p1.ctx.world
          ))) begin
        p2_valid <= 1'b1;
      end else if (p2_to_other || p2_left || (inv_apply && inv_marks_world(
              inv_cmd, p2_lookup.ctx.world
          ))) begin
        p2_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (install_prefetch_accept) p1 <= install_prefetch;
    else if (ar_prefetch_accept) p1 <= ar_prefetch;
    else if (aw_prefetch_accept) p1 <= aw_prefetch;
    if (install_prefetch_accept || ar_prefetch_accept || aw_prefetch_accept) p1_epoch <= inv_epoch;
    if (p1_to_p2) begin
      p2_lookup <= p1_lookup;
      p2_epoch  <= p1_epoch;
    end
  end

  // L2 request register: queued demand slots, then this cycle's misses, then prefetches.
  // Slots are picked round-robin, because a fixed order lets new misses in low slots
  // starve a write in a high one. A prefetch that has waited through PREFETCH_WAIT_LIMIT
  // demand loads goes first once, so that its epoch can drain under steady misses.
  assign req_load = !req_valid_q || l2_req_ready;
  assign unsent_demand = slot_valid & ~slot_requested & ~slot_prefetch;
  assign unsent_prefetch = slot_valid & ~slot_requested & slot_prefetch;
  assign demand_pick = next_set(unsent_demand, demand_last);
  assign prefetch_pick = next_set(unsent_prefetch, prefetch_last);
  assign prefetch_due = prefetch_wait == PREFETCH_WAIT_WIDTH'(PREFETCH_WAIT_LIMIT);
  assign load_prefetch = req_load && unsent_prefetch != '0 &&
      (prefetch_due || (unsent_demand == '0 && !ar_alloc && !aw_alloc));

  always_comb begin
    load_slot_onehot = '0;
    load_ar = 1'b0;
    load_aw = 1'b0;
    if (load_prefetch) load_slot_onehot = prefetch_pick;
    else if (req_load) begin
      if (unsent_demand != '0) load_slot_onehot = demand_pick;
      else if (ar_alloc) load_ar = 1'b1;
      else if (aw_alloc) load_aw = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q   <= 1'b0;
      demand_last   <= '0;
      prefetch_last <= '0;
      prefetch_wait <= '0;
    end else if (req_load) begin
      req_valid_q <= load_slot_onehot != '0 || load_ar || load_aw;
      if (load_prefetch) prefetch_last <= encode(load_slot_onehot);
      else if (unsent_demand != '0) demand_last <= encode(load_slot_onehot);
      if (load_prefetch || unsent_prefetch == '0) prefetch_wait <= '0;
      else prefetch_wait <= prefetch_wait + 1'b1;
    end
  end

  // The request takes the stale mark of its slot, and an invalidation that is applied while
  // the L2 has not taken it yet marks it too. The L2 relies on the mark, because the slot may
  // carry a descriptor set from before the invalidation.
  always_ff @(posedge clk) begin
    if (load_ar) begin
      l2_req <= make_req(ar_miss, ar_alloc_tag, 1'b0, 1'b0, ar_miss.stale || ar_marked, inv_epoch);
    end else if (load_aw) begin
      l2_req <= make_req(aw_miss, aw_alloc_tag, 1'b0, 1'b0, aw_miss.stale || aw_marked, inv_epoch);
    end else if (load_slot_onehot != '0) begin
      for (int s = 0; s < PEND_TAGS; s++) begin
        if (load_slot_onehot[s]) begin
          l2_req <= make_req(
              slot_lookup[s],
              PEND_TAG_WIDTH'(s),
              slot_prefetch[s],
              slot_no_merge[s],
              slot_stale[s] || slot_marked[s],
              slot_epoch[s]
          );
        end
      end
    end else if (inv_apply && inv_marks_world(inv_cmd, l2_req.ctx.world)) begin
      l2_req.stale <= 1'b1;
    end
  end

  assign l2_req_valid = rst_n && req_valid_q;

  // Slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      for (int s = 0; s < PEND_TAGS; s++) begin
        logic joined;
        joined = (ar_join && ar_same != '0 && ar_tag == PEND_TAG_WIDTH'(s)) ||
            (aw_join && aw_same != '0 && aw_tag == PEND_TAG_WIDTH'(s)) ||
            (other_join && retry_done_tag == PEND_TAG_WIDTH'(s));

        if (ar_alloc_onehot[s] || aw_alloc_onehot[s] || (other_alloc && reserve_onehot[s])) begin
          slot_valid[s] <= 1'b1;
          slot_requested[s] <= (load_ar && ar_alloc_onehot[s]) || (load_aw && aw_alloc_onehot[s]);
          slot_prefetch[s] <= other_alloc && reserve_onehot[s] && other_prefetch;
          slot_no_merge[s] <= other_alloc && reserve_onehot[s] && other_lookup.no_merge;
          slot_demand[s] <= !(other_alloc && reserve_onehot[s] && other_prefetch);
          slot_epoch[s] <= (other_alloc && reserve_onehot[s] && other_prefetch) ? other_epoch :
              inv_epoch;
        end else begin
          if (filling[s]) slot_valid[s] <= 1'b0;
          if (load_slot_onehot[s]) slot_requested[s] <= 1'b1;
          if (joined) begin
            slot_demand[s] <= 1'b1;
            // A demand joining a prefetch that has not left yet turns it into a demand
            if (!slot_requested[s] && !load_slot_onehot[s]) slot_prefetch[s] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < PEND_TAGS; s++) begin
      if (ar_alloc_onehot[s]) begin
        slot_lookup[s] <= ar_miss;
        slot_stale[s]  <= ar_miss.stale || ar_marked;
      end else if (aw_alloc_onehot[s]) begin
        slot_lookup[s] <= aw_miss;
        slot_stale[s]  <= aw_miss.stale || aw_marked;
      end else if (other_alloc && reserve_onehot[s]) begin
        slot_lookup[s] <= other_lookup;
        slot_stale[s]  <= other_lookup.stale || other_marked;
      end else if (slot_marked[s]) begin
        slot_stale[s] <= 1'b1;
      end
    end
  end

  // Epoch bookkeeping: slots and prefetches count against the epoch they started in
  always_comb begin
    pending = '0;
    for (int s = 0; s < PEND_TAGS; s++) begin
      if (slot_valid[s]) pending[slot_epoch[s]] = 1'b1;
    end
    if (p1_valid) pending[p1_epoch] = 1'b1;
    if (p2_valid) pending[p2_epoch] = 1'b1;
    if (other_valid && other_prefetch) pending[other_epoch] = 1'b1;
  end

  assign idle = slot_valid == '0 && !p1_valid && !p2_valid && !other_valid && !req_valid_q;
endmodule
