// Fully associative 2 MiB and 1 GiB entries in flops with tree pseudo-LRU. One comparator
// per entry serves both the match-stage search and the invalidation clears, which take
// turns. An applied command waits in a two-entry queue and clears in the first cycle
// without a search, one or two cycles after its apply.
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

    // Read stage select. The context and page of a hit are the lookup's own, so only
    // the rest of the entry is read.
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
    input logic search_next,
    output logic search_free,
    output logic clear_waiting
);
  localparam int NODES = L2_SUPER_ENTRIES;

  logic [L2_SUPER_ENTRIES-1:0] valid;
  logic [L2_SUPER_ENTRIES-1:0] valid_next;
  entry_t entries[L2_SUPER_ENTRIES];
  logic [NODES-1:1] lru;
  logic [NODES-1:1] lru_next;

  logic clear_push;
  logic clear_turn;
  logic [1:0] clear_count;
  logic [1:0] clear_count_next;
  inv_cmd_t clear_cmd[2];
  logic [L2_SUPER_ENTRIES-1:0] match;
  logic [L2_SUPER_ENTRIES-1:0] inv_hit;
  logic [L2_SUPER_ENTRIES-1:0] target;
  logic [SUPER_INDEX_WIDTH-1:0] victim;
  logic [SUPER_INDEX_WIDTH-1:0] touch_index;
  logic [2*LEVEL_BITS+SID_WIDTH-1:0] unused_fields;

  assign unused_fields = {
    compare_vpn[LEVEL_BITS-1:0], clear_cmd[0].vpn[LEVEL_BITS-1:0], clear_cmd[0].sid
  };

  // Clear queue. A search may enter only when no clear is left but the one of this cycle's
  // apply, so a clear waits behind at most one search and the queue holds at most two.
  // search_free has a flop of its own, because clear_turn fans out to the compare operand
  // of every entry and its buffer tree would lengthen the arbitration path.
  assign clear_push = apply && cmd.op inside {CMD_INV_S1_ADDR, CMD_INV_S1_ADDR_VMID,
      CMD_INV_S2_ADDR, CMD_INV_ASID, CMD_INV_VMID, CMD_INV_WORLD, CMD_INV_ALL};
  assign clear_count_next = clear_count - 2'(clear_turn) + 2'(clear_push);
  assign clear_waiting = clear_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_count <= '0;
      clear_turn  <= 1'b0;
      search_free <= 1'b1;
    end else begin
      clear_count <= clear_count_next;
      clear_turn  <= clear_count_next != '0 && !search_next;
      search_free <= clear_count_next == '0 || (clear_count_next == 2'd1 && !search_next);
    end
  end

  always_ff @(posedge clk) begin
    if (clear_turn) clear_cmd[0] <= clear_cmd[1];
    if (clear_push) begin
      if (clear_count == 2'(clear_turn)) clear_cmd[0] <= cmd;
      else clear_cmd[1] <= cmd;
    end
  end

  // Compare operand and the fields that take part. A search compares every field,
  // except the ASID for an install of a global entry. An invalidation compares what
  // its scope names.
  ctx_t key_ctx;
  logic [VPN_WIDTH-1:LEVEL_BITS] key_vpn;
  logic key_world;
  logic key_enables;
  logic key_vmid;
  logic key_asid;
  logic key_page;
  logic key_1g;

  always_comb begin
    key_ctx = compare_ctx;
    key_vpn = compare_vpn[VPN_WIDTH-1:LEVEL_BITS];
    key_world = 1'b1;
    key_enables = 1'b1;
    key_vmid = 1'b1;
    key_asid = !compare_global;
    key_page = 1'b1;
    key_1g = compare_size == PAGE_1G;
    if (clear_turn) begin
      key_ctx.world = clear_cmd[0].world;
      key_ctx.vmid = clear_cmd[0].vmid;
      key_ctx.asid = clear_cmd[0].asid;
      key_vpn = clear_cmd[0].vpn[VPN_WIDTH-1:LEVEL_BITS];
      key_world = clear_cmd[0].op != CMD_INV_ALL;
      key_enables = 1'b0;
      key_vmid = clear_cmd[0].op inside {CMD_INV_S1_ADDR, CMD_INV_S1_ADDR_VMID, CMD_INV_S2_ADDR,
          CMD_INV_ASID, CMD_INV_VMID};
      key_asid = clear_cmd[0].op inside {CMD_INV_S1_ADDR, CMD_INV_ASID};
      key_page = clear_cmd[0].op inside {CMD_INV_S1_ADDR, CMD_INV_S1_ADDR_VMID};
      key_1g = 1'b0;
    end
  end

  // Search. An entry matches the context, with global entries skipping only the ASID,
  // and covers the page at the larger of the two sizes. For a lookup the size is 4 KiB,
  // for an install this finds every entry that overlaps the new one. An invalidation
  // compares at the stage-1 page size, so every entry split from one stage-1 page goes
  // together. Entries are 2 MiB or larger, so the low nine page bits never take part.
  always_comb begin
    for (int entry = 0; entry < L2_SUPER_ENTRIES; entry++) begin
      logic whole_gib;
      whole_gib = clear_turn ? entries[entry].s1_size == PAGE_1G
          : (entries[entry].size == PAGE_1G || key_1g);
      match[entry] = valid[entry]
          && (!key_world || entries[entry].ctx.world == key_ctx.world)
          && (!key_enables || (entries[entry].ctx.s1_enable == key_ctx.s1_enable
                               && entries[entry].ctx.s2_enable == key_ctx.s2_enable))
          && (!key_vmid || entries[entry].ctx.vmid == key_ctx.vmid)
          && (!key_asid || entries[entry].ctx.asid == key_ctx.asid || entries[entry].is_global)
          && (!key_page || (entries[entry].vpn[VPN_WIDTH-1:2*LEVEL_BITS]
                            == key_vpn[VPN_WIDTH-1:2*LEVEL_BITS]
                            && (whole_gib || entries[entry].vpn[LEVEL_BITS+:LEVEL_BITS]
                                == key_vpn[LEVEL_BITS+:LEVEL_BITS])));
    end
  end

  assign compare_hit = compare_valid ? match : '0;
  assign inv_hit = clear_turn ? match : '0;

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
