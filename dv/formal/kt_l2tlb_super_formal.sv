// Formal harness of the superpage array: invalidation clears and the match-stage search
module kt_l2tlb_super_formal
  import kt_pkg::*;
  import kt_l2tlb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic compare_valid,
    input ctx_t compare_ctx,
    input logic [VPN_WIDTH-1:0] compare_vpn,
    input page_size_e compare_size,
    input logic compare_global,
    input logic [L2_SUPER_ENTRIES-1:0] read_select,
    input logic touch_valid,
    input logic [L2_SUPER_ENTRIES-1:0] touch_select,
    input logic clear_valid,
    input logic [L2_SUPER_ENTRIES-1:0] clear_select,
    input logic write_valid,
    input entry_t write_entry,
    input logic apply,
    input inv_cmd_t cmd,
    input logic [SUPER_INDEX_WIDTH-1:0] index
);
  logic [L2_SUPER_ENTRIES-1:0] compare_hit;
  entry_t read_entry;
  logic [L2_SUPER_ENTRIES-1:0] written;
  logic clear_waiting;

  // Every input is free, so searches, installs and applies meet in any cycle. The
  // properties follow one entry, picked by a symbolic index, on the two-entry array of the
  // gate-level size package, because every entry has the same comparators. Left out: the
  // read port, the replacement order and the choice of the install slot, which nothing
  // here checks, and the stale marks of the L2, which are assumed below.
  kt_l2tlb_super dut (
      .clk(clk),
      .rst_n(rst_n),
      .compare_valid(compare_valid),
      .compare_ctx(compare_ctx),
      .compare_vpn(compare_vpn),
      .compare_size(compare_size),
      .compare_global(compare_global),
      .compare_hit(compare_hit),
      .read_select(read_select),
      .read_entry(read_entry),
      .written(written),
      .touch_valid(touch_valid),
      .touch_select(touch_select),
      .clear_valid(clear_valid),
      .clear_select(clear_select),
      .write_valid(write_valid),
      .write_entry(write_entry),
      .apply(apply),
      .cmd(cmd),
      .clear_waiting(clear_waiting)
  );

  // Scope of a command, after the command table of Registers and commands. An address
  // compares at the stage-1 page size of the entry.
  function automatic logic covers(inv_cmd_t command, entry_t entry);
    logic same_guest;
    logic same_asid;
    logic same_page;
    int   offset;
    offset = entry.s1_size == PAGE_1G ? 2 * LEVEL_BITS : LEVEL_BITS;
    same_guest = entry.ctx.world == command.world && entry.ctx.vmid == command.vmid;
    same_asid = entry.is_global || entry.ctx.asid == command.asid;
    same_page = (entry.vpn >> offset) == (command.vpn >> offset);
    case (command.op)
      CMD_INV_S1_ADDR: covers = same_guest && same_asid && same_page;
      CMD_INV_S1_ADDR_VMID: covers = same_guest && same_page;
      CMD_INV_S2_ADDR, CMD_INV_VMID: covers = same_guest;
      CMD_INV_ASID: covers = same_guest && same_asid;
      CMD_INV_WORLD: covers = entry.ctx.world == command.world;
      CMD_INV_ALL: covers = 1'b1;
      default: covers = 1'b0;
    endcase
  endfunction

  // Search rule: the full context, with the ASID skipped for a global entry or a global
  // install, and the page at the larger of the entry's size and the searched size
  function automatic logic searches(entry_t entry, ctx_t ctx, logic [VPN_WIDTH-1:0] vpn,
                                    page_size_e size, logic is_global);
    page_size_e span;
    int offset;
    span = entry.size > size ? entry.size : size;
    offset = LEVEL_BITS * int'(span);
    searches = entry.ctx.world == ctx.world
        && entry.ctx.s1_enable == ctx.s1_enable
        && entry.ctx.s2_enable == ctx.s2_enable
        && entry.ctx.vmid == ctx.vmid
        && (entry.is_global || is_global || entry.ctx.asid == ctx.asid)
        && (entry.vpn >> offset) == (vpn >> offset);
  endfunction

  entry_t tracked;

  assign tracked = dut.entries[index];

  // Reference of the clear register
  logic started = 1'b0;
  logic [SUPER_INDEX_WIDTH-1:0] first_index;
  logic clearing;
  logic pending;
  inv_cmd_t pending_cmd;
  logic cleared;
  inv_cmd_t cleared_cmd;
  logic kept;
  logic touched;

  assign clearing = apply && !(cmd.op inside {CMD_NONE, CMD_INV_STREAM, CMD_SYNC});
  assign touched  = clear_valid && clear_select[index];

  always_ff @(posedge clk) begin
    started <= 1'b1;
    first_index <= index;
    pending <= rst_n && clearing;
    if (clearing) pending_cmd <= cmd;
    cleared <= rst_n && pending;
    cleared_cmd <= pending_cmd;
    kept <= rst_n && dut.valid[index] && !touched && !(pending && covers(pending_cmd, tracked));
  end

  // Environment. The L2 installs only entries of 2 MiB and 1 GiB from walks whose stage-1
  // page is never smaller than the entry, and searches at a defined size. An install
  // in the clear cycle of its world is stale and does not write, which the L2 checker
  // asserts as a_install_before_clear, so here no write in a clear cycle holds an entry
  // that the clear covers.
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (index == first_index);
    assume (cmd.op <= CMD_SYNC);
    assume (compare_size <= PAGE_1G);
    assume (write_entry.size inside {PAGE_2M, PAGE_1G});
    assume (write_entry.s1_size inside {PAGE_2M, PAGE_1G});
    assume (write_entry.s1_size >= write_entry.size);
    if (pending && write_valid) assume (!covers(pending_cmd, write_entry));
  end

  // Properties
  always_ff @(posedge clk) begin
    if (started) begin
      assert (clear_waiting == pending);
      if (pending) assert (dut.clear_cmd == pending_cmd);
      if (dut.valid[index]) begin
        assert (tracked.size inside {PAGE_2M, PAGE_1G});
        assert (tracked.s1_size inside {PAGE_2M, PAGE_1G});
      end
      if (cleared && dut.valid[index]) assert (!covers(cleared_cmd, tracked));
      if (kept) assert (dut.valid[index]);
      if (dut.valid[index] && !written[index]) assert (kept);
      assert (compare_hit[index] == (compare_valid && dut.valid[index] && searches(
          tracked, compare_ctx, compare_vpn, compare_size, compare_global
      )));
    end
  end
endmodule
