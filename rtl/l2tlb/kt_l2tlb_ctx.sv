// Context table: maps a full translation context to the 4-bit tag kept with each SRAM entry
module kt_l2tlb_ctx
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Arbitration stage lookups, one per port and one for the install at the queue head
    input ctx_t port_ctx[NUM_PORTS],
    output logic [NUM_PORTS-1:0] port_hit,
    output logic [NUM_PORTS-1:0][L2_CTX_TAG_WIDTH-1:0] port_tag,
    input ctx_t install_ctx,
    output logic install_hit,
    output logic [L2_CTX_TAG_WIDTH-1:0] install_tag,

    // Allocation for an install whose context has no tag. The tag carried by the match
    // stage is never chosen, so no lookup in flight can see a reused tag.
    input logic allocate,
    input logic [L2_CTX_ENTRIES-1:0] in_use,
    output logic [L2_CTX_TAG_WIDTH-1:0] allocate_tag,

    // Install written to SRAM
    input logic write_valid,
    input logic [L2_CTX_TAG_WIDTH-1:0] write_tag,
    input logic write_splintered,
    input logic write_global,

    // Invalidation scope
    input inv_cmd_t cmd,
    output logic [L2_CTX_ENTRIES-1:0] cover_all,
    output logic [L2_CTX_ENTRIES-1:0] cover_global,
    output logic [L2_CTX_ENTRIES-1:0] splintered,
    output logic [L2_CTX_ENTRIES-1:0] splintered_global,
    input logic [L2_CTX_ENTRIES-1:0] flash
);
  logic [L2_CTX_ENTRIES-1:0] valid;
  logic [L2_CTX_ENTRIES-1:0] occupied;
  logic [L2_CTX_ENTRIES-1:0] holds_global;
  ctx_t contexts[L2_CTX_ENTRIES];
  logic [L2_CTX_TAG_WIDTH-1:0] pointer;

  logic [L2_CTX_ENTRIES-1:0] empty;
  logic [L2_CTX_ENTRIES-1:0] free;
  logic [L2_CTX_ENTRIES-1:0] spare;
  logic [L2_CTX_ENTRIES-1:0] evictable;
  logic [VPN_WIDTH+SID_WIDTH-1:0] unused_cmd_fields;

  assign unused_cmd_fields = {cmd.vpn, cmd.sid};

  // Lookups
  always_comb begin
    port_hit = '0;
    port_tag = '0;
    install_hit = 1'b0;
    install_tag = '0;
    for (int entry = 0; entry < L2_CTX_ENTRIES; entry++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (valid[entry] && contexts[entry] == port_ctx[port]) begin
          port_hit[port] = 1'b1;
          port_tag[port] = L2_CTX_TAG_WIDTH'(entry);
        end
      end
      if (valid[entry] && contexts[entry] == install_ctx) begin
        install_hit = 1'b1;
        install_tag = L2_CTX_TAG_WIDTH'(entry);
      end
    end
  end

  // Choice of tag: a never-used one, then a bound one with no entries, then round-robin
  // over the rest
  assign free = ~valid;
  assign empty = valid & ~occupied & ~in_use;
  assign evictable = ~in_use;

  always_comb begin
    logic found;
    logic [L2_CTX_TAG_WIDTH-1:0] candidate;
    found = 1'b0;
    allocate_tag = '0;
    spare = (|free) ? free : empty;
    for (int entry = 0; entry < L2_CTX_ENTRIES; entry++) begin
      if (!found && spare[entry]) begin
        allocate_tag = L2_CTX_TAG_WIDTH'(entry);
        found = 1'b1;
      end
    end
    for (int step = 0; step < L2_CTX_ENTRIES; step++) begin
      candidate = pointer + L2_CTX_TAG_WIDTH'(step);
      if (!found && evictable[candidate]) begin
        allocate_tag = candidate;
        found = 1'b1;
      end
    end
  end

  // Scope of an invalidation. An address command also reaches the global entries
  // that other ASIDs of the VMID keep under their own tags. An ASID command clears the
  // whole of every context of the VMID that has held a global entry since its last clear,
  // because the SRAM keeps the global bit only in the word.
  always_comb begin
    for (int entry = 0; entry < L2_CTX_ENTRIES; entry++) begin
      logic same_vm;
      logic same_as;
      same_vm = valid[entry] && contexts[entry].world == cmd.world
          && contexts[entry].vmid == cmd.vmid;
      same_as = contexts[entry].asid == cmd.asid;
      cover_global[entry] = 1'b0;
      case (cmd.op)
        CMD_INV_S1_ADDR: begin
          cover_all[entry] = same_vm && same_as;
          cover_global[entry] = same_vm && !same_as;
        end
        CMD_INV_ASID: cover_all[entry] = same_vm && (same_as || holds_global[entry]);
        CMD_INV_S1_ADDR_VMID, CMD_INV_S2_ADDR, CMD_INV_VMID: cover_all[entry] = same_vm;
        CMD_INV_WORLD: cover_all[entry] = valid[entry] && contexts[entry].world == cmd.world;
        CMD_INV_ALL: cover_all[entry] = valid[entry];
        default: cover_all[entry] = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      occupied <= '0;
      holds_global <= '0;
      splintered <= '0;
      splintered_global <= '0;
      pointer <= '0;
    end else begin
      occupied <= occupied & ~flash;
      holds_global <= holds_global & ~flash;
      splintered <= splintered & ~flash;
      splintered_global <= splintered_global & ~flash;
      if (write_valid) begin
        occupied[write_tag] <= 1'b1;
        if (write_global) holds_global[write_tag] <= 1'b1;
        if (write_splintered) splintered[write_tag] <= 1'b1;
        if (write_splintered && write_global) splintered_global[write_tag] <= 1'b1;
      end
      if (allocate) begin
        valid[allocate_tag] <= 1'b1;
        occupied[allocate_tag] <= 1'b0;
        holds_global[allocate_tag] <= 1'b0;
        splintered[allocate_tag] <= 1'b0;
        splintered_global[allocate_tag] <= 1'b0;
        if (!(|free) && !(|empty)) pointer <= allocate_tag + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) contexts[allocate_tag] <= install_ctx;
  end
endmodule
