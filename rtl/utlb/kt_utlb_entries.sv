// Micro-TLB entry array with two lookup ports and one search port. The search port serves, in
// this order, the flash clear of an invalidation, the overlap check of an install and the
// prefetch probe, one per cycle, through one comparator per entry. An install is dropped in
// the cycle of an apply, and the probe waits while either of the others has the port.
module kt_utlb_entries
  import kt_pkg::*;
  import kt_utlb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read lookup: page compare in cycle 0, context compare and select in cycle 1
    input logic [VPN_WIDTH-1:0] ar_vpn,
    output logic [UTLB_ENTRIES-1:0] ar_match,
    input logic [UTLB_ENTRIES-1:0] ar_match_q,
    input ctx_t ar_ctx,
    output logic [UTLB_ENTRIES-1:0] ar_hits,
    output entry_t ar_entry,
    output logic ar_used,
    input logic ar_touch,

    // Write lookup
    input logic [VPN_WIDTH-1:0] aw_vpn,
    output logic [UTLB_ENTRIES-1:0] aw_match,
    input logic [UTLB_ENTRIES-1:0] aw_match_q,
    input ctx_t aw_ctx,
    output logic [UTLB_ENTRIES-1:0] aw_hits,
    output entry_t aw_entry,
    output logic aw_used,
    input logic aw_touch,

    // Prefetch probe
    input logic [VPN_WIDTH-1:0] probe_vpn,
    input ctx_t probe_ctx,
    output logic probe_ready,
    output logic probe_hit,

    // Install
    input logic   fill_valid,
    input logic   install_valid,
    input entry_t install_entry,
    input logic   install_used,

    // Invalidation
    input logic inv_apply,
    // The stream of a command does not matter to the entries
    /* verilator lint_off UNUSEDSIGNAL */
    input inv_cmd_t inv_cmd
    /* verilator lint_on UNUSEDSIGNAL */
);

  entry_t entries[UTLB_ENTRIES];
  logic [UTLB_ENTRIES-1:0] valid;
  logic [UTLB_ENTRIES-1:0] used;
  logic [ENTRY_INDEX_WIDTH-1:0] victim;
  logic [UTLB_ENTRIES-1:0] install_slot;
  logic install_slot_is_victim;

  logic search_inv;
  logic install_take;
  logic [VPN_WIDTH-1:0] key_vpn;
  logic [VPN_WIDTH-1:0] key_mask;
  ctx_t key_ctx;
  logic key_s1_size;
  logic ignore_world;
  logic ignore_stages;
  logic ignore_vmid;
  logic ignore_asid;
  logic ignore_page;
  logic key_none;
  logic [UTLB_ENTRIES-1:0] search_hit;

  logic [UTLB_ENTRIES-1:0] overlap;
  logic [UTLB_ENTRIES-1:0] install_onehot;
  logic [UTLB_ENTRIES-1:0] inv_clear;
  logic [UTLB_ENTRIES-1:0] written;
  logic [UTLB_ENTRIES-1:0] ar_ctx_ok;
  logic [UTLB_ENTRIES-1:0] aw_ctx_ok;
  logic [UTLB_ENTRIES-1:0] free_next;
  logic [ENTRY_INDEX_WIDTH-1:0] victim_next;
  logic [UTLB_ENTRIES-1:0] victim_onehot;

  // Lowest set bit in log depth
  function automatic logic [UTLB_ENTRIES-1:0] lowest_one(logic [UTLB_ENTRIES-1:0] vector);
    logic [UTLB_ENTRIES-1:0] below;
    below = vector << 1;
    for (int step = 1; step < UTLB_ENTRIES; step = step * 2) below = below | (below << step);
    lowest_one = vector & ~below;
  endfunction

  // A hit reads out only the PPN, size and permissions, which is all the pipe uses, so each
  // lookup port selects 35 bits of an entry rather than 100
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t hit_fields(entry_t entry);
    hit_fields = '0;
    hit_fields.ppn = entry.ppn;
    hit_fields.size = entry.size;
    hit_fields.perm = entry.perm;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Search key. The fill cycle selects the install key whether or not the fill installs,
  // which keeps the install decision off the key select.
  assign search_inv   = inv_apply && inv_cmd.op != CMD_NONE && inv_cmd.op != CMD_SYNC;
  assign install_take = install_valid && !search_inv;
  assign probe_ready  = !search_inv && !fill_valid;

  always_comb begin
    key_vpn = probe_vpn;
    key_mask = '1;
    key_ctx = probe_ctx;
    key_s1_size = 1'b0;
    ignore_world = 1'b0;
    ignore_stages = 1'b0;
    ignore_vmid = 1'b0;
    ignore_asid = 1'b0;
    ignore_page = 1'b0;
    key_none = 1'b0;
    if (search_inv) begin
      // Match by stage-1 page size, so splintered entries of one stage-1 page all clear
      key_vpn = inv_cmd.vpn;
      key_ctx = '0;
      key_ctx.world = inv_cmd.world;
      key_ctx.vmid = inv_cmd.vmid;
      key_ctx.asid = inv_cmd.asid;
      key_s1_size = 1'b1;
      ignore_stages = 1'b1;
      case (inv_cmd.op)
        CMD_INV_S1_ADDR: ;
        CMD_INV_S1_ADDR_VMID: ignore_asid = 1'b1;
        CMD_INV_S2_ADDR, CMD_INV_VMID: begin
          ignore_asid = 1'b1;
          ignore_page = 1'b1;
        end
        CMD_INV_ASID: ignore_page = 1'b1;
        CMD_INV_WORLD: begin
          ignore_vmid = 1'b1;
          ignore_asid = 1'b1;
          ignore_page = 1'b1;
        end
        CMD_INV_ALL: begin
          ignore_world = 1'b1;
          ignore_vmid  = 1'b1;
          ignore_asid  = 1'b1;
          ignore_page  = 1'b1;
        end
        default: key_none = 1'b1;
      endcase
    end else if (fill_valid) begin
      key_vpn = install_entry.vpn;
      key_mask = page_mask(install_entry.size);
      key_ctx = install_entry.ctx;
      ignore_asid = install_entry.is_global;
    end
  end

  // One comparator per entry
  always_comb begin
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      logic [VPN_WIDTH-1:0] mask;
      logic page_ok;
      logic world_ok;
      logic stages_ok;
      logic vmid_ok;
      logic asid_ok;
      mask = page_mask(key_s1_size ? entries[i].s1_size : entries[i].size) & key_mask;
      page_ok = ignore_page || ((entries[i].vpn ^ key_vpn) & mask) == '0;
      world_ok = ignore_world || entries[i].ctx.world == key_ctx.world;
      stages_ok = ignore_stages || (entries[i].ctx.s1_enable == key_ctx.s1_enable &&
                                    entries[i].ctx.s2_enable == key_ctx.s2_enable);
      vmid_ok = ignore_vmid || entries[i].ctx.vmid == key_ctx.vmid;
      asid_ok = ignore_asid || entries[i].is_global || entries[i].ctx.asid == key_ctx.asid;
      search_hit[i] = valid[i] && !key_none && page_ok && world_ok && stages_ok && vmid_ok &&
          asid_ok;
    end
  end

  // Install: the new entry goes to the slot chosen in the previous cycle, and every entry
  // that overlaps it is cleared, so no two entries can answer one lookup
  assign overlap = install_take ? search_hit : '0;
  assign install_onehot = install_take ? install_slot : '0;

  // Next install slot: the first entry free after this cycle, else the round-robin victim.
  // Choosing it a cycle early keeps the priority search off the fill path.
  always_comb begin
    victim_next = victim + ENTRY_INDEX_WIDTH'(install_take && install_slot_is_victim);
    victim_onehot = '0;
    victim_onehot[victim_next] = 1'b1;
    // Skip the entry written now, which a free slot may have been
    if ((victim_onehot & install_onehot) != '0) begin
      victim_next   = victim_next + 1'b1;
      victim_onehot = {victim_onehot[UTLB_ENTRIES-2:0], victim_onehot[UTLB_ENTRIES-1]};
    end
    free_next = (~valid | overlap | inv_clear) & ~install_onehot;
  end

  // Flash clear
  assign inv_clear = search_inv ? search_hit : '0;

  // A slot written this cycle drops out of the matches registered now
  assign written   = install_onehot | overlap | inv_clear;

  // Cycle 0 page compare
  always_comb begin
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      ar_match[i] = valid[i] && !written[i] && page_match(entries[i].vpn, ar_vpn, entries[i].size);
      aw_match[i] = valid[i] && !written[i] && page_match(entries[i].vpn, aw_vpn, entries[i].size);
    end
  end

  // Cycle 1 context compare and select
  always_comb begin
    ar_entry = '0;
    aw_entry = '0;
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      ar_ctx_ok[i] = ctx_hit(entries[i].ctx, entries[i].is_global, ar_ctx);
      aw_ctx_ok[i] = ctx_hit(entries[i].ctx, entries[i].is_global, aw_ctx);
    end
    ar_hits = ar_match_q & ar_ctx_ok;
    aw_hits = aw_match_q & aw_ctx_ok;

    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      if (ar_hits[i]) ar_entry = ar_entry | hit_fields(entries[i]);
      if (aw_hits[i]) aw_entry = aw_entry | hit_fields(entries[i]);
    end
    ar_used = |(ar_hits & used);
    aw_used = |(aw_hits & used);
  end

  // Prefetch probe
  assign probe_hit = probe_ready && search_hit != '0;

  // Valid, used and install slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      used <= '0;
      victim <= '0;
      install_slot <= 'b1;
      install_slot_is_victim <= 1'b0;
    end else begin
      victim <= victim_next;
      if (free_next != '0) begin
        install_slot <= lowest_one(free_next);
        install_slot_is_victim <= 1'b0;
      end else begin
        install_slot <= victim_onehot;
        install_slot_is_victim <= 1'b1;
      end

      for (int i = 0; i < UTLB_ENTRIES; i++) begin
        if (install_onehot[i]) begin
          valid[i] <= 1'b1;
          used[i]  <= install_used;
        end else begin
          if (overlap[i] || inv_clear[i]) valid[i] <= 1'b0;
          if ((ar_hits[i] && ar_touch) || (aw_hits[i] && aw_touch)) used[i] <= 1'b1;
        end
      end
    end
  end

  // Entry contents are data only
  always_ff @(posedge clk) begin
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      if (install_onehot[i]) entries[i] <= install_entry;
    end
  end
endmodule
