// Client port internal types and helpers
package kt_utlb_pkg;
  import kt_pkg::*;

  // Sizes
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_INDEX_WIDTH = $clog2(QUEUE_DEPTH);
  localparam int ENTRY_INDEX_WIDTH = $clog2(UTLB_ENTRIES);
  localparam int COUNT_WIDTH = 8;
  localparam int OUTSTANDING_MAX = 255;
  localparam int NUM_IDS = 2 ** ID_WIDTH;
  localparam int DESC_ASKS = 4;
  localparam int ERROR_WAIT_LIMIT = 16;

  // Demand loads of the L2 request register that an unsent prefetch waits through before
  // it goes first
  localparam int PREFETCH_WAIT_LIMIT = 8;
  localparam int PREFETCH_WAIT_WIDTH = $clog2(PREFETCH_WAIT_LIMIT + 1);

  // A write takes a W order entry when it goes downstream and frees it with its last beat.
  // After a miss W can trail AW by a whole pending queue, and at the full W rate that gap
  // stays until the client pauses, so the order queue holds twice the pending queue to keep
  // write hits issuing in cycle 2 meanwhile.
  localparam int WORDER_DEPTH = 2 * QUEUE_DEPTH;

  // W beat positions count beats in client order. Outstanding writes hold at
  // most OUTSTANDING_MAX * 256 beats, so 18 bits never alias.
  localparam int BEAT_POS_WIDTH = 18;
  localparam int BEAT_COUNT_WIDTH = 9;
  localparam int WBUF_INDEX_WIDTH = $clog2(WBUF_BEATS);

  // Address channel fields as the client presents them
  typedef struct packed {
    logic [ID_WIDTH-1:0] id;
    logic [VA_WIDTH-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [USER_WIDTH-1:0] user;
  } addr_req_t;

  typedef enum logic [2:0] {
    STATE_WAIT_DESC = 3'd0,
    STATE_NEED_L2 = 3'd1,
    STATE_WAIT_FILL = 3'd2,
    STATE_READY = 3'd3,
    STATE_FAULT = 3'd4
  } pend_state_e;

  // Descriptor lookup outcome registered with the request
  typedef enum logic [1:0] {
    DESC_FOUND = 2'd0,
    DESC_MISSING = 2'd1,
    DESC_READ_ERROR = 2'd2
  } desc_status_e;

  // Pending queue entry as pushed by the lookup stage. The address field holds the client
  // address until the request is translated and the physical address after that.
  typedef struct packed {
    pend_state_e state;
    addr_req_t req;
    desc_set_t set;
    logic [PEND_TAG_WIDTH-1:0] tag;
    logic no_merge;
    logic stale;
    logic epoch;
    logic asked;
    logic record;
    logic desc_error;
    logic [BEAT_POS_WIDTH-1:0] beat_start;
    logic [BEAT_POS_WIDTH-1:0] beat_end;
  } queue_entry_t;

  // What the slot table needs to look up or request one page
  typedef struct packed {
    ctx_t ctx;
    logic [VPN_WIDTH-1:0] s1_root;
    logic [PPN_WIDTH-1:0] s2_root;
    logic [VA_WIDTH-1:0] addr;
    access_t access;
    logic [SID_WIDTH-1:0] sid;
    logic prefetch_enable;
    logic [2:0] prefetch_distance;
    logic no_merge;
    logic stale;
  } lookup_t;

  // Page in first use, for the next-page prefetch
  typedef struct packed {
    logic [VPN_WIDTH-1:0] vpn;
    page_size_e size;
    logic [2:0] distance;
    ctx_t ctx;
    logic [VPN_WIDTH-1:0] s1_root;
    logic [PPN_WIDTH-1:0] s2_root;
    logic [SID_WIDTH-1:0] sid;
  } prefetch_t;

  // W order queue entry: one write, issued downstream or sunk
  typedef struct packed {
    logic [BEAT_POS_WIDTH-1:0] start;
    logic [BEAT_COUNT_WIDTH-1:0] beats;
    logic sink;
    logic [QUEUE_INDEX_WIDTH-1:0] index;
  } worder_t;

  // Helpers take whole structs and read only the fields they need
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic ctx_t make_ctx(desc_set_t set, logic world);
    make_ctx.world = world;
    make_ctx.s1_enable = set.s1_enable;
    make_ctx.s2_enable = set.s2_enable;
    make_ctx.vmid = set.vmid;
    make_ctx.asid = set.asid;
  endfunction

  function automatic access_t make_access(addr_req_t req, logic is_write);
    make_access.write = is_write;
    make_access.exec  = !is_write && req.prot[2];
    make_access.priv  = req.prot[0];
  endfunction

  // Combined-entry access check
  function automatic logic access_ok(perm_t perm, access_t access);
    logic kind_ok;
    if (access.write) kind_ok = perm.w && perm.d;
    else if (access.exec) kind_ok = perm.x;
    else kind_ok = perm.r;
    access_ok = kind_ok && (access.priv || perm.u);
  endfunction

  // A lookup of ctx may use an entry of entry_ctx
  function automatic logic ctx_hit(ctx_t entry_ctx, logic entry_global, ctx_t ctx);
    ctx_hit = entry_ctx.world == ctx.world && entry_ctx.s1_enable == ctx.s1_enable &&
        entry_ctx.s2_enable == ctx.s2_enable && entry_ctx.vmid == ctx.vmid &&
        (entry_global || entry_ctx.asid == ctx.asid);
  endfunction

  // Two entries that one lookup could both hit
  function automatic logic ctx_overlap(ctx_t a_ctx, logic a_global, ctx_t b_ctx, logic b_global);
    ctx_overlap = a_ctx.world == b_ctx.world && a_ctx.s1_enable == b_ctx.s1_enable &&
        a_ctx.s2_enable == b_ctx.s2_enable && a_ctx.vmid == b_ctx.vmid &&
        (a_global || b_global || a_ctx.asid == b_ctx.asid);
  endfunction

  function automatic logic [VPN_WIDTH-1:0] addr_vpn(logic [VA_WIDTH-1:0] addr);
    addr_vpn = addr[VA_WIDTH-1:PAGE_SHIFT];
  endfunction

  // An invalidation of a world marks every result of that world stale
  function automatic logic inv_marks_world(inv_cmd_t cmd, logic world);
    inv_marks_world = cmd.op != CMD_NONE && cmd.op != CMD_SYNC &&
        (cmd.op == CMD_INV_ALL || cmd.world == world);
  endfunction

  // Outcome of an L2 fill for one waiting request
  function automatic queue_entry_t apply_fill(queue_entry_t entry, fill_t fill, logic fill_prefetch,
                                              logic is_write);
    apply_fill = entry;
    if (fill.fault.cause != FAULT_NONE) begin
      // A prefetch fault is silent, so the demand requests on it walk again
      if (fill_prefetch) begin
        apply_fill.state = STATE_NEED_L2;
        apply_fill.no_merge = 1'b0;
      end else begin
        apply_fill.state  = STATE_FAULT;
        apply_fill.record = 1'b0;
      end
    end else if (access_ok(fill.entry.perm, make_access(entry.req, is_write))) begin
      apply_fill.state = STATE_READY;
      apply_fill.req.addr = {1'b0, entry_pa(fill.entry, entry.req.addr)};
    end else begin
      apply_fill.state = STATE_NEED_L2;
      apply_fill.no_merge = 1'b1;
    end
  endfunction

  // Outcome of a descriptor set for one request that had none. A stream without translation
  // keeps its client address, which is then the physical address.
  function automatic queue_entry_t apply_desc(queue_entry_t entry, logic error, desc_set_t set,
                                              logic world_enabled);
    apply_desc = entry;
    apply_desc.no_merge = 1'b0;
    if (error) begin
      apply_desc.state = STATE_FAULT;
      apply_desc.record = 1'b1;
      apply_desc.desc_error = 1'b1;
      apply_desc.set = '0;
    end else begin
      apply_desc.set = set;
      if (!set.permitted || !world_enabled) begin
        apply_desc.state = STATE_FAULT;
        apply_desc.record = 1'b1;
        apply_desc.desc_error = 1'b0;
      end else if (!set.s1_enable && !set.s2_enable) begin
        apply_desc.state  = entry.req.addr[VA_WIDTH-1] ? STATE_FAULT : STATE_READY;
        apply_desc.record = 1'b0;
      end else begin
        apply_desc.state = STATE_NEED_L2;
      end
    end
  endfunction

  function automatic lookup_t make_lookup(queue_entry_t entry, logic is_write);
    make_lookup.ctx = make_ctx(entry.set, entry.req.prot[1]);
    make_lookup.s1_root = entry.set.s1_root;
    make_lookup.s2_root = entry.set.s2_root;
    make_lookup.addr = entry.req.addr;
    make_lookup.access = make_access(entry.req, is_write);
    make_lookup.sid = entry.req.user;
    make_lookup.prefetch_enable = entry.set.prefetch_enable;
    make_lookup.prefetch_distance = entry.set.prefetch_distance;
    make_lookup.no_merge = entry.no_merge;
    make_lookup.stale = entry.stale;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
