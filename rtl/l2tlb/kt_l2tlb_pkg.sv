// L2 TLB sizes, SRAM word layout and pipeline payload
package kt_l2tlb_pkg;
  import kt_pkg::*;

  // Index of a set across both banks is VPN[7:0]: VPN[0] is the bank, VPN[7:1] the set
  localparam int INDEX_WIDTH = L2_SET_WIDTH + $clog2(L2_BANKS);
  localparam int NUM_SETS = L2_SETS * L2_BANKS;
  localparam int VPN_TAG_WIDTH = VPN_WIDTH - INDEX_WIDTH;
  localparam int WAY_WIDTH = $clog2(L2_WAYS);
  localparam int LRU_WIDTH = L2_WAYS - 1;
  localparam int SUPER_INDEX_WIDTH = $clog2(L2_SUPER_ENTRIES);

  localparam int MISS_QUEUE_DEPTH = 4;
  localparam int MISS_COUNT_WIDTH = $clog2(MISS_QUEUE_DEPTH + 1);
  localparam int INSTALL_QUEUE_DEPTH = 2;
  localparam int INSTALL_COUNT_WIDTH = $clog2(INSTALL_QUEUE_DEPTH + 1);

  // Cycles an install, invalidation read or prefetch may wait behind demand lookups, and
  // how many of them may go ahead of demand in a row once aged
  localparam int AGE_LIMIT = 4;
  localparam int AGE_WIDTH = $clog2(AGE_LIMIT + 1);
  localparam int AGED_RUN = 2;

  // One 4 KiB entry in a way macro. Its valid, world, global and context tag sit in flops.
  localparam int SPARE_WIDTH = L2_RAM_WIDTH - 1 - VPN_TAG_WIDTH - PPN_WIDTH - $bits(
      perm_t
  ) - $bits(
      page_size_e
  );

  typedef struct packed {
    logic [SPARE_WIDTH-1:0] spare;
    logic is_global;
    logic [VPN_TAG_WIDTH-1:0] vpn_tag;
    logic [PPN_WIDTH-1:0] ppn;
    perm_t perm;
    page_size_e s1_size;
  } ram_word_t;

  typedef enum logic [1:0] {
    OP_LOOKUP   = 2'd0,
    OP_INSTALL  = 2'd1,
    OP_INV_READ = 2'd2
  } op_kind_e;

  // An operation in the match stage. Installs and invalidation reads keep their payload
  // at the head of their own queue until the match stage retires them.
  typedef struct packed {
    op_kind_e kind;
    logic [PORT_WIDTH-1:0] port;
    l2_req_t req;
    ctx_t ctx;
    logic [VPN_WIDTH-1:0] vpn;
    logic is_global;
    logic write_sram;
    logic write_super;
    logic tag_valid;
    logic [L2_CTX_TAG_WIDTH-1:0] tag;
  } op_t;

  // Walk answer waiting to be installed, with the epoch it counts against
  typedef struct packed {
    logic epoch;
    walk_rsp_t rsp;
  } install_t;

  // Tree pseudo-LRU over four ways: bit 0 picks the pair, bits 1 and 2 the way in it
  function automatic logic [WAY_WIDTH-1:0] lru_victim(logic [LRU_WIDTH-1:0] bits);
    if (!bits[0]) lru_victim = bits[1] ? 2'd1 : 2'd0;
    else lru_victim = bits[2] ? 2'd3 : 2'd2;
  endfunction

  function automatic logic [LRU_WIDTH-1:0] lru_touch(logic [LRU_WIDTH-1:0] bits,
                                                     logic [WAY_WIDTH-1:0] way);
    lru_touch = bits;
    lru_touch[0] = !way[1];
    if (!way[1]) lru_touch[1] = !way[0];
    else lru_touch[2] = !way[0];
  endfunction

  // Lowest set bit of a way vector
  function automatic logic [WAY_WIDTH-1:0] first_way(logic [L2_WAYS-1:0] ways);
    first_way = '0;
    for (int way = L2_WAYS - 1; way >= 0; way--) begin
      if (ways[way]) first_way = WAY_WIDTH'(way);
    end
  endfunction

  // Larger of two page sizes
  function automatic page_size_e larger_size(page_size_e a, page_size_e b);
    larger_size = (a > b) ? a : b;
  endfunction

endpackage
