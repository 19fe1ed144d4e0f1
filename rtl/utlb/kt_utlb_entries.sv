// Micro-TLB entry array with two lookup ports, a prefetch probe and one install per cycle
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
    output logic probe_hit,

    // Install
    input logic   install_valid,
    input entry_t install_entry,
    input logic   install_used,

    // Invalidation
    input logic inv_apply,
    input inv_cmd_t inv_cmd
);

  entry_t entries[UTLB_ENTRIES];
  logic [UTLB_ENTRIES-1:0] valid;
  logic [UTLB_ENTRIES-1:0] used;
  logic [ENTRY_INDEX_WIDTH-1:0] victim;
  logic [UTLB_ENTRIES-1:0] install_slot;
  logic install_slot_is_victim;

  logic [UTLB_ENTRIES-1:0] overlap;
  logic [UTLB_ENTRIES-1:0] install_onehot;
  logic [UTLB_ENTRIES-1:0] inv_clear;
  logic [UTLB_ENTRIES-1:0] written;
  logic [UTLB_ENTRIES-1:0] ar_ctx_ok;
  logic [UTLB_ENTRIES-1:0] aw_ctx_ok;
  logic [UTLB_ENTRIES-1:0] probe_match;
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

  // The check reads only the command and entry fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic inv_covers(inv_cmd_t cmd, entry_t entry);
    logic world_eq;
    logic vmid_eq;
    logic asid_eq;
    logic s1_page;
    world_eq = entry.ctx.world == cmd.world;
    vmid_eq  = world_eq && entry.ctx.vmid == cmd.vmid;
    asid_eq  = entry.ctx.asid == cmd.asid || entry.is_global;
    // Match by stage-1 page size, so splintered entries of one stage-1 page all clear
    s1_page  = page_match(entry.vpn, cmd.vpn, entry.s1_size);
    case (cmd.op)
      CMD_INV_S1_ADDR: inv_covers = vmid_eq && asid_eq && s1_page;
      CMD_INV_S1_ADDR_VMID: inv_covers = vmid_eq && s1_page;
      CMD_INV_S2_ADDR, CMD_INV_VMID: inv_covers = vmid_eq;
      CMD_INV_ASID: inv_covers = vmid_eq && asid_eq;
      CMD_INV_WORLD: inv_covers = world_eq;
      CMD_INV_ALL: inv_covers = 1'b1;
      default: inv_covers = 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Install: the new entry goes to the slot chosen in the previous cycle, and every entry
  // that overlaps it is cleared, so no two entries can answer one lookup
  always_comb begin
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      overlap[i] = install_valid && valid[i] && ctx_overlap(
          entries[i].ctx, entries[i].is_global, install_entry.ctx, install_entry.is_global) &&
          (((entries[i].vpn ^ install_entry.vpn) & page_mask(entries[i].size) &
            page_mask(install_entry.size)) == '0);
    end
  end
  assign install_onehot = install_valid ? install_slot : '0;

  // Next install slot: the first entry free after this cycle, else the round-robin victim.
  // Choosing it a cycle early keeps the priority search off the fill path.
  always_comb begin
    victim_next = victim + ENTRY_INDEX_WIDTH'(install_valid && install_slot_is_victim);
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
  always_comb begin
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      inv_clear[i] = inv_apply && valid[i] && inv_covers(inv_cmd, entries[i]);
    end
  end

  // A slot written this cycle drops out of the matches registered now
  assign written = install_onehot | overlap | inv_clear;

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
      if (ar_hits[i]) ar_entry = ar_entry | entries[i];
      if (aw_hits[i]) aw_entry = aw_entry | entries[i];
    end
    ar_used = |(ar_hits & used);
    aw_used = |(aw_hits & used);
  end

  // Prefetch probe
  always_comb begin
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      probe_match[i] = valid[i] && page_match(entries[i].vpn, probe_vpn, entries[i].size) &&
          ctx_hit(entries[i].ctx, entries[i].is_global, probe_ctx);
    end
  end
  assign probe_hit = |probe_match;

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
