// Flop state of the SRAM entries (valid bit and context tag) and per-set pseudo-LRU
module kt_l2tlb_meta
  import kt_pkg::*;
  import kt_l2tlb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Set read for the match stage
    input logic [INDEX_WIDTH-1:0] read_index,
    output logic [L2_WAYS-1:0] read_valid,
    output logic [L2_WAYS-1:0][L2_CTX_TAG_WIDTH-1:0] read_tag,
    output logic [LRU_WIDTH-1:0] read_lru,

    // Install, address clear and replacement update, all on the set in the match stage
    input logic [INDEX_WIDTH-1:0] update_index,
    input logic write_valid,
    input logic [L2_WAYS-1:0] write_way,
    input logic [L2_CTX_TAG_WIDTH-1:0] write_tag,
    input logic clear_valid,
    input logic [L2_WAYS-1:0] clear_way,
    input logic touch_valid,
    input logic [WAY_WIDTH-1:0] touch_way,

    // Flash clear by context tag
    input logic [L2_CTX_ENTRIES-1:0] flash_tag
);
  // Valid and LRU bits are packed, because Yosys turns an unpacked array with a loop
  // reset into a memory and then loses the reset of some of its words
  logic [NUM_SETS-1:0][L2_WAYS-1:0] valid;
  logic [L2_WAYS-1:0][L2_CTX_TAG_WIDTH-1:0] tag[NUM_SETS];
  logic [NUM_SETS-1:0][LRU_WIDTH-1:0] lru;
  logic [NUM_SETS-1:0] update_set;

  assign read_valid = valid[read_index];
  assign read_tag   = tag[read_index];
  assign read_lru   = lru[read_index];

  // One set decoder for every update
  always_comb begin
    for (int index = 0; index < NUM_SETS; index++) begin
      update_set[index] = update_index == INDEX_WIDTH'(index);
    end
  end

  // Valid bits. An install wins over a flash clear in the same cycle, because a stale
  // install never writes and so the written way always belongs to a live context.
  // The world of an entry is the world of its tag's context, so a world flush reaches
  // it through flash_tag.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      for (int index = 0; index < NUM_SETS; index++) begin
        for (int way = 0; way < L2_WAYS; way++) begin
          valid[index][way] <= (valid[index][way] && !flash_tag[tag[index][way]]
              && !(clear_valid && update_set[index] && clear_way[way]))
              || (write_valid && update_set[index] && write_way[way]);
        end
      end
    end
  end

  // Replacement update. Each tree bit loads its new value directly, so the old bits of the
  // set need no read port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lru <= '0;
    end else if (touch_valid) begin
      for (int index = 0; index < NUM_SETS; index++) begin
        if (update_set[index]) lru[index] <= lru_touch(lru[index], touch_way);
      end
    end
  end

  // Context tags are data and need no reset
  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_SETS; index++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        if (write_valid && update_set[index] && write_way[way]) tag[index][way] <= write_tag;
      end
    end
  end
endmodule
