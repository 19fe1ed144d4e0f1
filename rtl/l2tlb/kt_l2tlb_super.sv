// Fully associative 2 MiB and 1 GiB entries in flops with tree pseudo-LRU
module kt_l2tlb_super
  import kt_pkg::*;
  import kt_l2tlb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Match stage search
    input logic compare_valid,
    input ctx_t compare_ctx,
    input logic [VPN_WIDTH-1:0] compare_vpn,
    input page_size_e compare_size,
    input logic compare_global,
    output logic [L2_SUPER_ENTRIES-1:0] compare_hit,

    // Read stage select
    input logic [L2_SUPER_ENTRIES-1:0] read_select,
    output entry_t read_entry,
    output logic [L2_SUPER_ENTRIES-1:0] written,

    // Replacement update on a hit
    input logic touch_valid,
    input logic [L2_SUPER_ENTRIES-1:0] touch_select,

    // Install: clear the entries that overlap the new one, then write it
    input logic clear_valid,
    input logic [L2_SUPER_ENTRIES-1:0] clear_select,
    input logic write_valid,
    input entry_t write_entry,

    // Invalidation
    input logic apply,
    input inv_cmd_t cmd
);
  localparam int NODES = L2_SUPER_ENTRIES;

  logic [L2_SUPER_ENTRIES-1:0] valid;
  logic [L2_SUPER_ENTRIES-1:0] valid_next;
  entry_t entries[L2_SUPER_ENTRIES];
  logic [NODES-1:1] lru;
  logic [NODES-1:1] lru_next;

  logic [L2_SUPER_ENTRIES-1:0] inv_hit;
  logic [L2_SUPER_ENTRIES-1:0] target;
  logic [SUPER_INDEX_WIDTH-1:0] victim;
  logic [SUPER_INDEX_WIDTH-1:0] touch_index;
  logic [SID_WIDTH-1:0] unused_cmd_sid;

  assign unused_cmd_sid = cmd.sid;

  // Search. An entry matches the lookup context, with global entries skipping only the
  // ASID, and covers the page at the larger of the two sizes. For a lookup the size is
  // 4 KiB, for an install this finds every entry that overlaps the new one.
  always_comb begin
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      compare_hit[entry] = compare_valid && valid[entry]
          && entries[entry].ctx.world == compare_ctx.world
          && entries[entry].ctx.s1_enable == compare_ctx.s1_enable
          && entries[entry].ctx.s2_enable == compare_ctx.s2_enable
          && entries[entry].ctx.vmid == compare_ctx.vmid
          && (entries[entry].ctx.asid == compare_ctx.asid || entries[entry].is_global
              || compare_global)
          && page_match(entries[entry].vpn, compare_vpn,
                        larger_size(entries[entry].size, compare_size));
    end
  end

  // One-hot read
  always_comb begin
    read_entry = '0;
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      if (read_select[entry]) read_entry = read_entry | entries[entry];
    end
  end

  // Invalidation match. Address commands compare at the stage-1 page size, so every
  // entry split from one stage-1 page goes together.
  always_comb begin
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      logic same_vm;
      logic same_as;
      logic same_page;
      same_vm   = entries[entry].ctx.world == cmd.world && entries[entry].ctx.vmid == cmd.vmid;
      same_as   = entries[entry].ctx.asid == cmd.asid || entries[entry].is_global;
      same_page = page_match(entries[entry].vpn, cmd.vpn, entries[entry].s1_size);
      case (cmd.op)
        CMD_INV_S1_ADDR: inv_hit[entry] = same_vm && same_as && same_page;
        CMD_INV_S1_ADDR_VMID: inv_hit[entry] = same_vm && same_page;
        CMD_INV_S2_ADDR, CMD_INV_VMID: inv_hit[entry] = same_vm;
        CMD_INV_ASID: inv_hit[entry] = same_vm && same_as;
        CMD_INV_WORLD: inv_hit[entry] = entries[entry].ctx.world == cmd.world;
        CMD_INV_ALL: inv_hit[entry] = 1'b1;
        default: inv_hit[entry] = 1'b0;
      endcase
    end
  end

  // Pseudo-LRU victim, walking the tree from the root
  always_comb begin
    int node;
    node = 1;
    for (int level = 0; level < SUPER_INDEX_WIDTH; level++) node = 2 * node + int'(lru[node]);
    victim = SUPER_INDEX_WIDTH'(node - NODES);
  end

  // Install slot: an overlapping entry, else an invalid one, else the victim
  always_comb begin
    logic found;
    target = '0;
    found  = 1'b0;
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      if (!found && clear_valid && clear_select[entry]) begin
        target[entry] = 1'b1;
        found = 1'b1;
      end
    end
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      if (!found && !valid[entry]) begin
        target[entry] = 1'b1;
        found = 1'b1;
      end
    end
    if (!found) target[victim] = 1'b1;
  end

  always_comb begin
    valid_next = valid;
    if (apply) valid_next = valid_next & ~inv_hit;
    if (clear_valid) valid_next = valid_next & ~clear_select;
    if (write_valid) valid_next = valid_next | target;
  end

  // Replacement update on a hit or on the slot just written
  always_comb begin
    int node;
    touch_index = '0;
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      if (write_valid ? target[entry] : touch_select[entry]) begin
        touch_index = SUPER_INDEX_WIDTH'(entry);
      end
    end
    lru_next = lru;
    node = NODES + int'(touch_index);
    for (int level = 0; level < SUPER_INDEX_WIDTH; level++) begin
      lru_next[node>>1] = !node[0];
      node = node >> 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      lru <= '0;
      written <= '0;
    end else begin
      valid <= valid_next;
      if (write_valid || touch_valid) lru <= lru_next;
      written <= write_valid ? target : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      if (write_valid && target[entry]) entries[entry] <= write_entry;
    end
  end
endmodule
