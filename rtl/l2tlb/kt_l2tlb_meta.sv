// Flop state of the SRAM entries (valid, world, global, context tag) and per-set pseudo-LRU
module kt_l2tlb_meta
  import kt_pkg::*;
  import kt_l2tlb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Group of eight sets for the match stage
    input logic [GROUP_INDEX_WIDTH-1:0] group,
    output logic [GROUP_SIZE-1:0][L2_WAYS-1:0] group_valid,
    output logic [GROUP_SIZE-1:0][L2_WAYS-1:0] group_global,
    output logic [GROUP_SIZE-1:0][L2_WAYS-1:0][L2_CTX_TAG_WIDTH-1:0] group_tag,
    output logic [GROUP_SIZE-1:0][LRU_WIDTH-1:0] group_lru,

    // Install
    input logic write_valid,
    input logic [INDEX_WIDTH-1:0] write_index,
    input logic [L2_WAYS-1:0] write_way,
    input logic write_world,
    input logic write_global,
    input logic [L2_CTX_TAG_WIDTH-1:0] write_tag,

    // Address invalidation of one set
    input logic clear_valid,
    input logic [INDEX_WIDTH-1:0] clear_index,
    input logic [L2_WAYS-1:0] clear_way,

    // Replacement update
    input logic touch_valid,
    input logic [INDEX_WIDTH-1:0] touch_index,
    input logic [WAY_WIDTH-1:0] touch_way,

    // Flash clears
    input logic [L2_CTX_ENTRIES-1:0] flash_tag,
    input logic [NUM_WORLDS-1:0] flash_world
);
  logic [L2_WAYS-1:0] valid[NUM_SETS];
  logic [L2_WAYS-1:0] valid_next[NUM_SETS];
  logic [L2_WAYS-1:0] world[NUM_SETS];
  logic [L2_WAYS-1:0] is_global[NUM_SETS];
  logic [L2_WAYS-1:0][L2_CTX_TAG_WIDTH-1:0] tag[NUM_SETS];
  logic [LRU_WIDTH-1:0] lru[NUM_SETS];

  // Group read
  always_comb begin
    for (int member = 0; member < GROUP_SIZE; member++) begin
      group_valid[member] = valid[{group, GROUP_WIDTH'(member)}];
      group_global[member] = is_global[{group, GROUP_WIDTH'(member)}];
      group_tag[member] = tag[{group, GROUP_WIDTH'(member)}];
      group_lru[member] = lru[{group, GROUP_WIDTH'(member)}];
    end
  end

  // Valid bits. An install wins over a flash clear in the same cycle, because a stale
  // install never writes and so the written way always belongs to a live context.
  always_comb begin
    for (int index = 0; index < NUM_SETS; index++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        valid_next[index][way] = valid[index][way] && !flash_tag[tag[index][way]]
            && !flash_world[world[index][way]];
        if (clear_valid && clear_index == INDEX_WIDTH'(index) && clear_way[way]) begin
          valid_next[index][way] = 1'b0;
        end
        if (write_valid && write_index == INDEX_WIDTH'(index) && write_way[way]) begin
          valid_next[index][way] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_SETS; index++) begin
        valid[index] <= '0;
        lru[index]   <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_SETS; index++) valid[index] <= valid_next[index];
      if (touch_valid) lru[touch_index] <= lru_touch(lru[touch_index], touch_way);
    end
  end

  // Entry attributes are data and need no reset
  always_ff @(posedge clk) begin
    if (write_valid) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        if (write_way[way]) begin
          world[write_index][way] <= write_world;
          is_global[write_index][way] <= write_global;
          tag[write_index][way] <= write_tag;
        end
      end
    end
  end
endmodule
