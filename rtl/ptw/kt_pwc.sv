// Walk caches. The stage-1 cache holds 32 pointers from a context and VA
// prefix to the physical page of the next stage-1 table, and the stage-2 cache
// holds 64 leaves from a guest page of a world and VMID to its physical page.
// A lookup compares every tag in its first cycle and selects the hit in its
// second, the stage-2 cache one 32-entry half at a time; the walker picks the
// half. Installs and invalidation clears take effect in one cycle.
module kt_pwc
  import kt_pkg::*;
  import kt_ptw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kt_pwc_if.cache pwc
);

  s1_tag_t [PWC_S1_ENTRIES-1:0] s1_tags;
  s1_data_t [PWC_S1_ENTRIES-1:0] s1_data;
  logic [PWC_S1_ENTRIES-1:0] s1_valid;
  logic [PWC_S1_INDEX_WIDTH-1:0] s1_victim;
  s2_tag_t [PWC_S2_ENTRIES-1:0] s2_tags;
  s2_data_t [PWC_S2_ENTRIES-1:0] s2_data;
  logic [PWC_S2_ENTRIES-1:0] s2_valid;
  logic [PWC_S2_INDEX_WIDTH-1:0] s2_victim;

  logic [PWC_S1_ENTRIES-1:0] s1_clear;
  logic [PWC_S2_ENTRIES-1:0] s2_clear;
  logic s1_write;
  logic s2_write;
  logic [PWC_S1_ENTRIES-1:0] s1_overlap;
  logic [PWC_S2_ENTRIES-1:0] s2_overlap;
  logic [PWC_S1_ENTRIES-1:0] s1_written;
  logic [PWC_S2_ENTRIES-1:0] s2_written;
  logic [PWC_S1_ENTRIES-1:0] s1_changed;
  logic [PWC_S2_ENTRIES-1:0] s2_changed;

  logic [PWC_S1_ENTRIES-1:0] s1_match;
  logic [PWC_S1_ENTRIES-1:0] s1_upper;
  logic [PWC_S2_ENTRIES-1:0] s2_match;
  logic [PWC_S1_ENTRIES-1:0] s1_lower_hits;
  logic [PWC_S1_ENTRIES-1:0] s1_upper_hits;
  logic [PWC_S2_ENTRIES-1:0] s2_hits;
  logic [PWC_S1_ENTRIES-1:0] s1_lower_live;
  logic [PWC_S1_ENTRIES-1:0] s1_upper_live;
  logic [PWC_S2_ENTRIES-1:0] s2_live;
  s1_data_t s1_lower_data;
  s1_data_t s1_upper_data;
  logic [1:0] s2_low_size;
  logic [1:0] s2_high_size;
  s2_result_t s2_low;
  s2_result_t s2_high;
  s1_result_t s1_result;
  s1_result_t s1_result_q;
  s2_result_t s2_low_result;
  s2_result_t s2_high_result;

  // Invalidation clears
  always_comb begin
    for (int i = 0; i < PWC_S1_ENTRIES; i++) begin
      s1_clear[i] = 1'b0;
      if (inv_covers_world(
              pwc.clear_valid, pwc.clear_cmd.op, pwc.clear_cmd.world, s1_tags[i].ctx.world
          )) begin
        case (pwc.clear_cmd.op)
          CMD_INV_S1_ADDR, CMD_INV_S1_ADDR_VMID, CMD_INV_S2_ADDR, CMD_INV_VMID:
          s1_clear[i] = s1_tags[i].ctx.vmid == pwc.clear_cmd.vmid;
          CMD_INV_ASID:
          s1_clear[i] = s1_tags[i].ctx.vmid == pwc.clear_cmd.vmid &&
              s1_tags[i].ctx.asid == pwc.clear_cmd.asid;
          CMD_INV_WORLD, CMD_INV_ALL: s1_clear[i] = 1'b1;
          default: s1_clear[i] = 1'b0;
        endcase
      end
    end

    for (int i = 0; i < PWC_S2_ENTRIES; i++) begin
      s2_clear[i] = 1'b0;
      if (inv_covers_world(
              pwc.clear_valid, pwc.clear_cmd.op, pwc.clear_cmd.world, s2_tags[i].world
          )) begin
        case (pwc.clear_cmd.op)
          CMD_INV_S2_ADDR:
          s2_clear[i] = s2_tags[i].vmid == pwc.clear_cmd.vmid &&
              page_match(s2_tags[i].gpa, pwc.clear_cmd.vpn, s2_tags[i].size);
          CMD_INV_VMID: s2_clear[i] = s2_tags[i].vmid == pwc.clear_cmd.vmid;
          CMD_INV_WORLD, CMD_INV_ALL: s2_clear[i] = 1'b1;
          default: s2_clear[i] = 1'b0;
        endcase
      end
    end
  end

  // Installs. An install removes every entry that covers any of its pages, so
  // a lookup never sees two hits, and goes to the round-robin victim. A clear
  // of the install's world in the same cycle drops it.
  assign s1_write = pwc.s1_install_valid && !inv_covers_world(
      pwc.clear_valid, pwc.clear_cmd.op, pwc.clear_cmd.world, pwc.s1_install.tag.ctx.world
  );
  assign s2_write = pwc.s2_install_valid && !inv_covers_world(
      pwc.clear_valid, pwc.clear_cmd.op, pwc.clear_cmd.world, pwc.s2_install.tag.world
  );

  always_comb begin
    for (int i = 0; i < PWC_S1_ENTRIES; i++) begin
      s1_overlap[i] = s1_write && s1_valid[i] && s1_tags[i].ctx == pwc.s1_install.tag.ctx &&
          s1_tags[i].upper == pwc.s1_install.tag.upper &&
          s1_tags[i].key[S1_KEY_WIDTH-1:LEVEL_BITS] ==
          pwc.s1_install.tag.key[S1_KEY_WIDTH-1:LEVEL_BITS] &&
          (pwc.s1_install.tag.upper ||
           s1_tags[i].key[LEVEL_BITS-1:0] == pwc.s1_install.tag.key[LEVEL_BITS-1:0]);
      s1_written[i] = s1_write && s1_victim == PWC_S1_INDEX_WIDTH'(i);
    end

    for (int i = 0; i < PWC_S2_ENTRIES; i++) begin
      s2_overlap[i] = s2_write && s2_valid[i] && s2_tags[i].world == pwc.s2_install.tag.world &&
          s2_tags[i].vmid == pwc.s2_install.tag.vmid &&
          page_match(
        s2_tags[i].gpa,
        pwc.s2_install.tag.gpa,
        (s2_tags[i].size > pwc.s2_install.tag.size) ? s2_tags[i].size : pwc.s2_install.tag.size
      );
      s2_written[i] = s2_write && s2_victim == PWC_S2_INDEX_WIDTH'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid  <= '0;
      s2_valid  <= '0;
      s1_victim <= '0;
      s2_victim <= '0;
    end else begin
      s1_valid <= (s1_valid & ~s1_clear & ~s1_overlap) | s1_written;
      s2_valid <= (s2_valid & ~s2_clear & ~s2_overlap) | s2_written;
      if (s1_write) s1_victim <= s1_victim + 1'b1;
      if (s2_write) s2_victim <= s2_victim + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_write) begin
      s1_tags[s1_victim] <= pwc.s1_install.tag;
      s1_data[s1_victim] <= pwc.s1_install.data;
    end
    if (s2_write) begin
      s2_tags[s2_victim] <= pwc.s2_install.tag;
      s2_data[s2_victim] <= pwc.s2_install.data;
    end
  end

  // An entry cleared or written behind a compare is masked out of its select
  always_ff @(posedge clk) begin
    s1_changed <= s1_clear | s1_overlap | s1_written;
    s2_changed <= s2_clear | s2_overlap | s2_written;
  end

  // Compare
  always_comb begin
    for (int i = 0; i < PWC_S1_ENTRIES; i++) begin
      s1_upper[i] = s1_tags[i].upper;
      s1_match[i] = s1_valid[i] && s1_tags[i].ctx == pwc.s1_key.ctx &&
          s1_tags[i].key[S1_KEY_WIDTH-1:LEVEL_BITS] ==
          pwc.s1_key.vpn[LEVEL_BITS*2+:LEVEL_BITS] &&
          (s1_tags[i].upper ||
           s1_tags[i].key[LEVEL_BITS-1:0] == pwc.s1_key.vpn[LEVEL_BITS+:LEVEL_BITS]);
    end

    for (int i = 0; i < PWC_S2_ENTRIES; i++) begin
      s2_match[i] = s2_valid[i] && s2_tags[i].world == pwc.s2_key.world &&
          s2_tags[i].vmid == pwc.s2_key.vmid &&
          page_match(s2_tags[i].gpa, pwc.s2_key.gpa, s2_tags[i].size);
    end
  end

  always_ff @(posedge clk) begin
    s1_lower_hits <= pwc.s1_lookup_valid ? s1_match & ~s1_upper : '0;
    s1_upper_hits <= pwc.s1_lookup_valid ? s1_match & s1_upper : '0;
    s2_hits <= pwc.s2_lookup_valid ? s2_match : '0;
  end

  // Select. A level-0 table pointer beats a level-1 one.
  assign s1_lower_live = s1_lower_hits & ~s1_changed;
  assign s1_upper_live = s1_upper_hits & ~s1_changed;
  assign s2_live = s2_hits & ~s2_changed;

  always_comb begin
    s1_lower_data = '0;
    s1_upper_data = '0;
    for (int i = 0; i < PWC_S1_ENTRIES; i++) begin
      if (s1_lower_live[i]) s1_lower_data |= s1_data[i];
      if (s1_upper_live[i]) s1_upper_data |= s1_data[i];
    end
    s1_result.hit = |(s1_lower_live | s1_upper_live);
    s1_result.upper = ~|s1_lower_live;
    s1_result.data = |s1_lower_live ? s1_lower_data : s1_upper_data;

    s2_low_size = '0;
    s2_high_size = '0;
    s2_low = '0;
    s2_high = '0;
    for (int i = 0; i < PWC_S2_HALF; i++) begin
      if (s2_live[i]) begin
        s2_low_size |= s2_tags[i].size;
        s2_low.data |= s2_data[i];
      end
      if (s2_live[PWC_S2_HALF+i]) begin
        s2_high_size |= s2_tags[PWC_S2_HALF+i].size;
        s2_high.data |= s2_data[PWC_S2_HALF+i];
      end
    end
    s2_low.hit   = |s2_live[PWC_S2_HALF-1:0];
    s2_low.size  = page_size_e'(s2_low_size);
    s2_high.hit  = |s2_live[PWC_S2_ENTRIES-1:PWC_S2_HALF];
    s2_high.size = page_size_e'(s2_high_size);
  end

  always_ff @(posedge clk) begin
    s1_result_q <= s1_result;
    s2_low_result <= s2_low;
    s2_high_result <= s2_high;
  end

  assign pwc.s1_result = s1_result_q;
  assign pwc.s2_result = s2_low_result.hit ? s2_low_result : s2_high_result;

endmodule
