// Formal harness of the superpage clear queue: clears and searches never share the
// comparators, and every clear runs in apply order within two cycles of its apply
module kt_l2tlb_super_formal
  import kt_pkg::*;
  import kt_l2tlb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apply,
    input inv_cmd_t cmd,
    input logic search_next,
    input ctx_t compare_ctx,
    input logic [VPN_WIDTH-1:0] compare_vpn,
    input logic compare_global
);
  logic [L2_SUPER_ENTRIES-1:0] compare_hit;
  entry_t read_entry;
  logic [L2_SUPER_ENTRIES-1:0] written;
  logic search_free;
  logic clear_waiting;
  logic search_q;

  // Searches run in the cycle after they are granted, as in the L2 pipeline. Entries are
  // never written here, because the properties do not depend on them.
  kt_l2tlb_super dut (
      .clk(clk),
      .rst_n(rst_n),
      .compare_valid(search_q),
      .compare_ctx(compare_ctx),
      .compare_vpn(compare_vpn),
      .compare_size(PAGE_4K),
      .compare_global(compare_global),
      .compare_hit(compare_hit),
      .read_select('0),
      .read_entry(read_entry),
      .written(written),
      .touch_valid(1'b0),
      .touch_select('0),
      .clear_valid(1'b0),
      .clear_select('0),
      .write_valid(1'b0),
      .write_entry('0),
      .apply(apply),
      .cmd(cmd),
      .search_next(search_next),
      .search_free(search_free),
      .clear_waiting(clear_waiting)
  );

  // Reference queue of the commands that clear, as a ring of two slots with their ages
  logic started = 1'b0;
  logic reference_push;
  logic [1:0] reference_count;
  logic reference_head;
  logic reference_tail;
  inv_cmd_t reference_cmd[2];
  logic [2:0] reference_age[2];

  assign reference_push = apply && !(cmd.op inside {CMD_NONE, CMD_INV_STREAM, CMD_SYNC});
  assign reference_tail = reference_head ^ reference_count[0];

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      search_q <= 1'b0;
      reference_count <= '0;
      reference_head <= 1'b0;
    end else begin
      search_q <= search_next;
      reference_count <= reference_count - 2'(dut.clear_turn) + 2'(reference_push);
      if (dut.clear_turn) reference_head <= !reference_head;
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (reference_age[slot] != '1) reference_age[slot] <= reference_age[slot] + 1'b1;
    end
    if (reference_push) begin
      reference_cmd[reference_tail] <= cmd;
      reference_age[reference_tail] <= 3'd1;
    end
  end

  // Environment: the arbiter grants a search only when the comparators are free for it,
  // and commands carry a defined operation
  always_comb begin
    if (!started) assume (!rst_n);
    if (search_next) assume (search_free);
    assume (cmd.op <= CMD_SYNC);
  end

  // Properties
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (reference_count != 2'd3);
      assert (dut.clear_count == reference_count);
      assert (clear_waiting == (reference_count != '0));
      assert (!(dut.clear_turn && search_q));
      assert (search_free == (dut.clear_count == 2'(dut.clear_turn)));
      if (dut.clear_turn) begin
        assert (reference_count != '0);
        assert (dut.clear_cmd[0] == reference_cmd[reference_head]);
      end
      if (reference_count != '0) assert (reference_age[reference_head] <= 3'd2);
      if (reference_count == 2'd2) begin
        assert (dut.clear_turn);
        assert (dut.clear_cmd[1] == reference_cmd[!reference_head]);
      end
      if (reference_count == '0 || (reference_count == 2'd1 && dut.clear_turn))
        assert (search_free);
    end
  end
endmodule
