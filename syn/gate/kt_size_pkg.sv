// Keene-TLB structure sizes of the gate-level test build
package kt_size_pkg;

  // Client ports
  localparam int UTLB_ENTRIES = 2;
  localparam int PEND_TAGS = 2;
  localparam int WBUF_BEATS = 2;

  // Descriptor cache
  localparam int CTX_ENTRIES = 2;
  localparam int DESC_TRACKERS = 2;

  // L2 TLB. The pseudo-LRU is written for four ways, the bank is VPN[0], and only a 128-set
  // bank maps onto the way macros, so these three stay at their product values.
  localparam int L2_WAYS = 4;
  localparam int L2_BANKS = 2;
  localparam int L2_SETS = 128;
  localparam int L2_SUPER_ENTRIES = 2;
  localparam int L2_CTX_ENTRIES = 2;

  // Walker and walk caches. The descriptor reads take the table-port IDs above the walks'.
  localparam int WALK_SLOTS = 4;
  localparam int PWC_S1_ENTRIES = 2;
  localparam int PWC_S2_ENTRIES = 2;

  // Command queues, one per register bank
  localparam int CMDQ_DEPTH = 2;

endpackage
