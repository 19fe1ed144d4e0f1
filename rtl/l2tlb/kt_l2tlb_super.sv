// Fully associative 2 MiB and 1 GiB entries in flops with tree pseudo-LRU. The match stage
// searches one comparator per entry, and invalidations clear through a second comparator
// per entry in the cycle after their apply, so a clear never holds back a search.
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

    // Read of the hit, in the same cycle. The context and page of a hit are the lookup's
    // own, so only the rest of the entry is read.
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
    input inv_cmd_t cmd,
    output logic clear_waiting
);
  localparam int NODES = L2_SUPER_ENTRIES;

  logic [L2_SUPER_ENTRIES-1:0] valid;
  logic [L2_SUPER_ENTRIES-1:0] valid_next;
  entry_t entries[L2_SUPER_ENTRIES];
  logic [NODES-1:1] lru;
  logic [NODES-1:1] lru_next;

  logic clear_push;
  logic clear_pending;
  inv_cmd_t clear_cmd;
  logic clear_world;
  logic clear_vmid;
  logic clear_asid;
  logic clear_page;
  logic [L2_SUPER_ENTRIES-1:0] match;
  logic [L2_SUPER_ENTRIES-1:0] inv_hit;
  logic [L2_SUPER_ENTRIES-1:0] target;
  logic [SUPER_INDEX_WIDTH-1:0] victim;
  logic [SUPER_INDEX_WIDTH-1:0] touch_index;
  logic [2*LEVEL_BITS+SID_WIDTH-1:0] unused_fields;

  assign unused_fields = {
    compare_vpn[LEVEL_BITS-1:0], clear_cmd.vpn[LEVEL_BITS-1:0], clear_cmd.sid
  };

  // Clear register. The apply arrives late in its cycle, so its command is registered and
  // clears in the next one, while a lookup that entered in the apply cycle is stale.
  assign clear_push = apply && cmd.op inside {CMD_INV_S1_ADDR, CMD_INV_S1_ADDR_VMID,
      CMD_INV_S2_ADDR, CMD_INV_ASID, CMD_INV_VMID, CMD_INV_WORLD, CMD_INV_ALL};
  assign clear_waiting = clear_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) clear_pending <= 1'b0;
    else clear_pending <= clear_push;
  end

  always_ff @(posedge clk) begin
    if (clear_push) clear_cmd <= cmd;
  end

  // Fields that the clear compares
  assign clear_world = clear_cmd.op != CMD_INV_ALL;
  assign clear_vmid = clear_cmd.op inside {CMD_INV_S1_ADDR, CMD_INV_S1_ADDR_VMID,
      CMD_INV_S2_ADDR, CMD_INV_ASID, CMD_INV_VMID};
  assign clear_asid = clear_cmd.op inside {CMD_INV_S1_ADDR, CMD_INV_ASID};
  assign clear_page = clear_cmd.op inside {CMD_INV_S1_ADDR, CMD_INV_S1_ADDR_VMID};

  // Search. An entry matches the context, with global entries skipping the ASID, and
  // covers the page at the larger of the two sizes. For a lookup the size is 4 KiB, for an
  // install this finds every entry that overlaps the new one, and an install of a global
  // entry skips the ASID too. Entries are 2 MiB or larger, so the low nine page bits never
  // take part.
  always_comb begin
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      logic whole_gib;
      whole_gib = entries[entry].size == PAGE_1G || compare_size == PAGE_1G;
      match[entry] = valid[entry]
          && entries[entry].ctx.world == compare_ctx.world
          && entries[entry].ctx.s1_enable == compare_ctx.s1_enable
          && entries[entry].ctx.s2_enable == compare_ctx.s2_enable
          && entries[entry].ctx.vmid == compare_ctx.vmid
          && (compare_global || entries[entry].is_global
              || entries[entry].ctx.asid == compare_ctx.asid)
          && entries[entry].vpn[VPN_WIDTH-1:2*LEVEL_BITS]
             == compare_vpn[VPN_WIDTH-1:2*LEVEL_BITS]
          && (whole_gib || entries[entry].vpn[LEVEL_BITS+:LEVEL_BITS]
              == compare_vpn[LEVEL_BITS+:LEVEL_BITS]);
    end
  end

  assign compare_hit = compare_valid ? match : '0;

  // Clear. A command compares what its scope names, and an address compares at the
  // stage-1 page size, so every entry split from one stage-1 page goes together.
  always_comb begin
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      logic whole_gib;
      whole_gib = entries[entry].s1_size == PAGE_1G;
      inv_hit[entry] = clear_pending && valid[entry]
          && (!clear_world || entries[entry].ctx.world == clear_cmd.world)
          && (!clear_vmid || entries[entry].ctx.vmid == clear_cmd.vmid)
          && (!clear_asid || entries[entry].is_global
              || entries[entry].ctx.asid == clear_cmd.asid)
          && (!clear_page || (entries[entry].vpn[VPN_WIDTH-1:2*LEVEL_BITS]
                              == clear_cmd.vpn[VPN_WIDTH-1:2*LEVEL_BITS]
                              && (whole_gib || entries[entry].vpn[LEVEL_BITS+:LEVEL_BITS]
                                  == clear_cmd.vpn[LEVEL_BITS+:LEVEL_BITS])));
    end
  end

  // One-hot read
  always_comb begin
    logic [1:0] size;
    logic [1:0] s1_size;
    read_entry = '0;
    size = '0;
    s1_size = '0;
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      if (read_select[entry]) begin
        read_entry.ppn = read_entry.ppn | entries[entry].ppn;
        read_entry.is_global = read_entry.is_global | entries[entry].is_global;
        read_entry.perm = read_entry.perm | entries[entry].perm;
        size = size | entries[entry].size;
        s1_size = s1_size | entries[entry].s1_size;
      end
    end
    read_entry.ppn[LEVEL_BITS-1:0] = '0;
    read_entry.size = page_size_e'(size);
    read_entry.s1_size = page_size_e'(s1_size);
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

  // An install in the cycle of a clear is stale and does not write, so the order of the
  // two does not matter
  always_comb begin
    valid_next = valid;
    valid_next = valid_next & ~inv_hit;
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
