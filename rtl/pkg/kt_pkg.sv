// Keene-TLB shared sizes, encodings and unit-to-unit payloads
package kt_pkg;

  // Sizes
  localparam int NUM_PORTS = 4;
  localparam int PORT_WIDTH = 2;
  localparam int NUM_WORLDS = 2;

  localparam int ID_WIDTH = 4;
  localparam int DATA_WIDTH = 128;
  localparam int STRB_WIDTH = DATA_WIDTH / 8;
  localparam int USER_WIDTH = 8;
  localparam int VA_WIDTH = 41;
  localparam int PA_WIDTH = 40;
  localparam int PAGE_SHIFT = 12;
  localparam int VPN_WIDTH = VA_WIDTH - PAGE_SHIFT;
  localparam int PPN_WIDTH = PA_WIDTH - PAGE_SHIFT;
  localparam int LEVEL_BITS = 9;

  localparam int SID_WIDTH = 8;
  localparam int ASID_WIDTH = 16;
  localparam int VMID_WIDTH = 14;

  localparam int T_ID_WIDTH = 4;
  localparam int T_DATA_WIDTH = 64;
  localparam int T_STRB_WIDTH = T_DATA_WIDTH / 8;

  localparam int APB_ADDR_WIDTH = 12;
  localparam int APB_DATA_WIDTH = 32;

  // Structure sizes come from kt_size_pkg, which a reduced build replaces
  localparam int UTLB_ENTRIES = kt_size_pkg::UTLB_ENTRIES;
  localparam int WBUF_BEATS = kt_size_pkg::WBUF_BEATS;
  localparam int PEND_TAGS = kt_size_pkg::PEND_TAGS;
  localparam int PEND_TAG_WIDTH = $clog2(PEND_TAGS);

  localparam int CTX_ENTRIES = kt_size_pkg::CTX_ENTRIES;
  localparam int CTX_INDEX_WIDTH = $clog2(CTX_ENTRIES);

  localparam int L2_WAYS = kt_size_pkg::L2_WAYS;
  localparam int L2_BANKS = kt_size_pkg::L2_BANKS;
  localparam int L2_SETS = kt_size_pkg::L2_SETS;
  localparam int L2_ENTRIES = L2_WAYS * L2_BANKS * L2_SETS;
  localparam int L2_SET_WIDTH = $clog2(L2_SETS);
  localparam int L2_RAM_WIDTH = 64;
  localparam int L2_SUPER_ENTRIES = kt_size_pkg::L2_SUPER_ENTRIES;
  localparam int L2_CTX_ENTRIES = kt_size_pkg::L2_CTX_ENTRIES;
  localparam int L2_CTX_TAG_WIDTH = $clog2(L2_CTX_ENTRIES);

  localparam int WALK_SLOTS = kt_size_pkg::WALK_SLOTS;
  localparam int WALK_SLOT_WIDTH = $clog2(WALK_SLOTS);
  localparam int PWC_S1_ENTRIES = kt_size_pkg::PWC_S1_ENTRIES;
  localparam int PWC_S2_ENTRIES = kt_size_pkg::PWC_S2_ENTRIES;

  localparam int CMDQ_DEPTH = kt_size_pkg::CMDQ_DEPTH;
  localparam int NODE_WIDTH = 2;
  localparam int RING_SEQ_WIDTH = 8;

  localparam int DESC_BYTES = 32;
  localparam int DESC_WORDS = DESC_BYTES / 8;
  localparam int DESC_USED_WORDS = 3;
  localparam int DESC_TRACKERS = kt_size_pkg::DESC_TRACKERS;
  localparam int DESC_TAG_WIDTH = $clog2(DESC_TRACKERS);
  localparam int STRTAB_SIZE_WIDTH = SID_WIDTH + 1;
  localparam int FAULT_RECORD_BYTES = 32;

  // Clock-gated units in CLOCK_GATE bit order: the ports, then L2, walker and fault writer
  localparam int GATE_L2 = NUM_PORTS;
  localparam int GATE_WALKER = NUM_PORTS + 1;
  localparam int GATE_FAULT = NUM_PORTS + 2;
  localparam int GATED_UNITS = NUM_PORTS + 3;

  // World, as carried on AxPROT[1], ARPROT[1] and PPROT[1]
  typedef enum logic {
    WORLD_SECURE = 1'b0,
    WORLD_NORMAL = 1'b1
  } world_e;

  typedef enum logic [1:0] {
    PAGE_4K = 2'd0,
    PAGE_2M = 2'd1,
    PAGE_1G = 2'd2
  } page_size_e;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Sv39 / Sv39x4 PTE fields
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_G = 5;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;
  localparam int PTE_PPN_LSB = 10;
  localparam int PTE_PPN_BITS = 44;
  localparam int PTE_RESERVED_LSB = 54;

  // Translation context. Stage enables are part of the tag, so a stream that
  // bypasses stage 1 never hits a combined entry of a stream that uses it.
  typedef struct packed {
    logic world;
    logic s1_enable;
    logic s2_enable;
    logic [VMID_WIDTH-1:0] vmid;
    logic [ASID_WIDTH-1:0] asid;
  } ctx_t;

  // One world's half of a stream descriptor, as cached in kt_ctx
  typedef struct packed {
    logic loaded;
    logic permitted;
    logic s1_enable;
    logic s2_enable;
    logic prefetch_enable;
    logic [2:0] prefetch_distance;
    logic [ASID_WIDTH-1:0] asid;
    logic [VMID_WIDTH-1:0] vmid;
    logic [VPN_WIDTH-1:0] s1_root;
    logic [PPN_WIDTH-1:0] s2_root;
  } desc_set_t;

  typedef struct packed {
    logic valid;
    logic [SID_WIDTH-1:0] sid;
    desc_set_t [NUM_WORLDS-1:0] set;
  } ctx_entry_t;

  // Stream descriptor word 0
  localparam int DESC_VALID = 0;
  localparam int DESC_S1_ENABLE = 1;
  localparam int DESC_S2_ENABLE = 2;
  localparam int DESC_PF_ENABLE = 3;
  localparam int DESC_PF_DIST_LSB = 4;
  localparam int DESC_ASID_LSB = 16;
  localparam int DESC_VMID_LSB = 32;

  typedef struct packed {
    logic write;
    logic exec;
    logic priv;
  } access_t;

  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic d;
  } perm_t;

  // Combined VA-to-PA entry. vpn and ppn are 4 KiB page numbers; the low
  // 9 or 18 bits are don't-care for 2 MiB and 1 GiB entries.
  typedef struct packed {
    ctx_t ctx;
    logic [VPN_WIDTH-1:0] vpn;
    logic [PPN_WIDTH-1:0] ppn;
    page_size_e size;
    page_size_e s1_size;
    logic is_global;
    perm_t perm;
  } entry_t;

  typedef enum logic [3:0] {
    FAULT_NONE = 4'd0,
    FAULT_STREAM = 4'd1,
    FAULT_DESC_ACCESS = 4'd2,
    FAULT_ADDRESS = 4'd3,
    FAULT_INVALID = 4'd4,
    FAULT_RESERVED = 4'd5,
    FAULT_ACCESS_FLAG = 4'd6,
    FAULT_DIRTY = 4'd7,
    FAULT_PERMISSION = 4'd8,
    FAULT_BUS = 4'd9
  } fault_cause_e;

  typedef struct packed {
    fault_cause_e cause;
    logic [1:0] stage;
    logic implicit;
    logic [VA_WIDTH-1:0] gpa;
  } fault_info_t;

  // Port to L2 request, one per pending page. Stale is set when an invalidation of the
  // world has been applied since the request's page was first looked up in the port.
  typedef struct packed {
    logic [PEND_TAG_WIDTH-1:0] tag;
    logic prefetch;
    logic no_merge;
    logic stale;
    logic epoch;
    ctx_t ctx;
    logic [VPN_WIDTH-1:0] s1_root;
    logic [PPN_WIDTH-1:0] s2_root;
    logic [VA_WIDTH-1:0] addr;
    access_t access;
    logic [SID_WIDTH-1:0] sid;
  } l2_req_t;

  // L2 to port answer
  typedef struct packed {
    logic [PEND_TAG_WIDTH-1:0] tag;
    logic stale;
    entry_t entry;
    fault_info_t fault;
  } fill_t;

  // L2 to walker
  typedef struct packed {
    logic [PORT_WIDTH-1:0] port;
    l2_req_t req;
  } walk_req_t;

  // Walker to L2: every requester attached to the walk, at most one per port
  typedef struct packed {
    logic [NUM_PORTS-1:0] port_mask;
    logic [NUM_PORTS-1:0][PEND_TAG_WIDTH-1:0] tags;
    logic stale;
    entry_t entry;
    fault_info_t fault;
  } walk_rsp_t;

  // Descriptor fetch, kt_ctx to kt_ptw. The tag names the kt_ctx tracker and
  // comes back with the answer. Word 3 of a descriptor is reserved and not returned.
  typedef struct packed {
    logic world;
    logic [SID_WIDTH-1:0] sid;
    logic [DESC_TAG_WIDTH-1:0] tag;
    logic [PA_WIDTH-1:0] addr;
  } desc_req_t;

  typedef struct packed {
    logic world;
    logic [SID_WIDTH-1:0] sid;
    logic [DESC_TAG_WIDTH-1:0] tag;
    logic error;
    logic stale;
    logic [DESC_USED_WORDS-1:0][T_DATA_WIDTH-1:0] data;
  } desc_rsp_t;

  // kt_ctx to the ports when a descriptor set arrives. A stale answer was read across an
  // invalidation of its world, and epoch is the one current when its fetch was taken.
  typedef struct packed {
    logic [SID_WIDTH-1:0] sid;
    logic world;
    logic error;
    logic stale;
    logic epoch;
    desc_set_t set;
  } desc_fill_t;

  // Invalidation commands
  typedef enum logic [3:0] {
    CMD_NONE = 4'd0,
    CMD_INV_S1_ADDR = 4'd1,
    CMD_INV_S1_ADDR_VMID = 4'd2,
    CMD_INV_S2_ADDR = 4'd3,
    CMD_INV_ASID = 4'd4,
    CMD_INV_VMID = 4'd5,
    CMD_INV_WORLD = 4'd6,
    CMD_INV_STREAM = 4'd7,
    CMD_INV_ALL = 4'd8,
    CMD_SYNC = 4'd9
  } cmd_op_e;

  typedef struct packed {
    cmd_op_e op;
    logic world;
    logic [VMID_WIDTH-1:0] vmid;
    logic [ASID_WIDTH-1:0] asid;
    logic [VPN_WIDTH-1:0] vpn;
    logic [SID_WIDTH-1:0] sid;
  } inv_cmd_t;

  // Ring messages, laid out as "Shootdown ring and sync protocol" gives them
  typedef enum logic [1:0] {
    RING_NULL  = 2'd0,
    RING_INV   = 2'd1,
    RING_SYNC  = 2'd2,
    RING_RESET = 2'd3
  } ring_type_e;

  localparam int RING_NODES = 2 ** NODE_WIDTH;

  typedef struct packed {
    logic [RING_NODES-1:0] turn;
    logic phase;
    logic [VPN_WIDTH-1:0] vpn;
    logic [VMID_WIDTH-1:0] vmid;
    logic [ASID_WIDTH-1:0] asid;
    logic [SID_WIDTH-1:0] sid;
    logic world;
    cmd_op_e op;
    logic [RING_SEQ_WIDTH-1:0] seq;
    logic [NODE_WIDTH-1:0] origin;
    ring_type_e msg_type;
  } ring_msg_t;

  localparam int RING_DATA_WIDTH = $bits(ring_msg_t);
  localparam int RING_SETTLE_WIDTH = 12;
  localparam int RING_SETTLE_MIN = 15;

  // Fault record as queued for kt_fault
  typedef struct packed {
    logic world;
    fault_cause_e cause;
    logic [1:0] stage;
    logic implicit;
    access_t access;
    logic [PORT_WIDTH-1:0] port;
    logic [SID_WIDTH-1:0] sid;
    logic [VA_WIDTH-1:0] addr;
    logic [VA_WIDTH-1:0] gpa;
    logic [VMID_WIDTH-1:0] vmid;
    logic [ASID_WIDTH-1:0] asid;
  } fault_rec_t;

  // Per-world configuration from kt_regs
  typedef struct packed {
    logic enable;
    logic prefetch_enable;
    logic [PA_WIDTH-1:0] strtab_base;
    logic [STRTAB_SIZE_WIDTH-1:0] strtab_size;
    logic fault_enable;
    logic [PA_WIDTH-1:0] fq_base;
    logic [4:0] fq_log2_size;
  } world_cfg_t;

  // Page-size helpers
  function automatic logic [VPN_WIDTH-1:0] page_mask(page_size_e size);
    case (size)
      PAGE_2M: page_mask = {{(VPN_WIDTH - LEVEL_BITS) {1'b1}}, {LEVEL_BITS{1'b0}}};
      PAGE_1G: page_mask = {{(VPN_WIDTH - 2 * LEVEL_BITS) {1'b1}}, {(2 * LEVEL_BITS) {1'b0}}};
      default: page_mask = '1;
    endcase
  endfunction

  function automatic logic page_match(logic [VPN_WIDTH-1:0] entry_vpn, logic [VPN_WIDTH-1:0] vpn,
                                      page_size_e size);
    page_match = ((entry_vpn ^ vpn) & page_mask(size)) == '0;
  endfunction

  // Physical address of an access through an entry
  function automatic logic [PA_WIDTH-1:0] entry_pa(entry_t entry, logic [VA_WIDTH-1:0] addr);
    logic [VPN_WIDTH-1:0] mask;
    logic [PPN_WIDTH-1:0] ppn;
    mask = page_mask(entry.size);
    ppn = (entry.ppn & mask[PPN_WIDTH-1:0]) | (addr[PAGE_SHIFT+:PPN_WIDTH] & ~mask[PPN_WIDTH-1:0]);
    entry_pa = {ppn, addr[PAGE_SHIFT-1:0]};
  endfunction

endpackage
