// Shared L2 TLB: 1,024 4 KiB entries in two SRAM banks and 64 superpage entries in flops.
// Port misses, walk answers and address invalidations share one pipeline: arbitration,
// context tag and SRAM address, then superpage search, SRAM read and way compare into the
// fill register. Misses wait in a small queue for the walker, and each walk answer is
// installed and sent to every port that waits on it in the same cycle.
module kt_l2tlb
  import kt_pkg::*;
  import kt_l2tlb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kt_l2_req_if.l2 ports[kt_pkg::NUM_PORTS],
    kt_walk_if.l2 walk,
    kt_inv_if.unit inv,
    output logic idle
);
  // Port signals
  logic [NUM_PORTS-1:0] port_req_valid;
  logic [NUM_PORTS-1:0] port_req_ready;
  l2_req_t port_req[NUM_PORTS];
  logic [NUM_PORTS-1:0] port_fill_valid;
  fill_t port_fill[NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign port_req_valid[port] = ports[port].req_valid;
    assign port_req[port] = ports[port].req;
    assign ports[port].req_ready = port_req_ready[port];
    assign ports[port].fill_valid = port_fill_valid[port];
    assign ports[port].fill = port_fill[port];
  end

  // Pipeline registers
  logic m_valid;
  op_t m_op;
  logic m_search;
  logic m_sram_read;
  logic sram_write;

  // Fill registers. Entry and fault are shared, because one operation fills per cycle.
  logic [NUM_PORTS-1:0] fill_valid_q;
  logic [NUM_PORTS-1:0][PEND_TAG_WIDTH-1:0] fill_tag_q;
  logic [NUM_PORTS-1:0] fill_stale_q;
  logic [NUM_PORTS-1:0] fill_world_q;
  entry_t fill_entry_q;
  fault_info_t fill_fault_q;
  logic fill_epoch_q;

  // Invalidation commands

  logic apply;
  inv_cmd_t cmd;
  logic [NUM_WORLDS-1:0] cmd_world;
  logic [NUM_WORLDS-1:0] apply_world;
  logic apply_address;

  assign apply = rst_n && inv.apply;
  assign cmd = inv.cmd;
  assign apply_address = apply && (cmd.op == CMD_INV_S1_ADDR || cmd.op == CMD_INV_S1_ADDR_VMID);

  // Every carrier of the command's world turns stale, whatever the operation
  always_comb begin
    for (int world = 0; world < NUM_WORLDS; world++) begin
      cmd_world[world]   = cmd.op == CMD_INV_ALL || cmd.world == 1'(world);
      apply_world[world] = apply && cmd_world[world];
    end
  end

  // Request table, one slot per port and pending tag, from acceptance to fill

  logic [NUM_PORTS-1:0][PEND_TAGS-1:0] request_busy;
  logic [NUM_PORTS-1:0][PEND_TAGS-1:0] request_walking;
  logic [NUM_PORTS-1:0][PEND_TAGS-1:0] request_world;
  logic [NUM_PORTS-1:0][PEND_TAGS-1:0] request_stale;
  logic [NUM_PORTS-1:0][PEND_TAGS-1:0] request_epoch;
  logic [NUM_PORTS-1:0][PEND_TAGS-1:0] stale_now;
  logic [NUM_PORTS-1:0][PEND_TAGS-1:0] answered;
  logic [NUM_PORTS-1:0] grant_lookup;
  logic [NUM_PORTS-1:0] start_stale;
  logic walk_req_valid;
  logic walk_req_ready;
  walk_req_t miss_head;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int tag = 0; tag < PEND_TAGS; tag++) begin
        stale_now[port][tag] = request_stale[port][tag] || apply_world[request_world[port][tag]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_busy <= '0;
      request_walking <= '0;
      request_world <= '0;
      request_stale <= '0;
      request_epoch <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int tag = 0; tag < PEND_TAGS; tag++) begin
          if (answered[port][tag]) request_busy[port][tag] <= 1'b0;
          if (stale_now[port][tag]) request_stale[port][tag] <= 1'b1;
          if (walk_req_valid && walk_req_ready && miss_head.port == PORT_WIDTH'(port)
              && miss_head.req.tag == PEND_TAG_WIDTH'(tag)) begin
            request_walking[port][tag] <= 1'b1;
          end
          if (grant_lookup[port] && port_req[port].tag == PEND_TAG_WIDTH'(tag)) begin
            request_busy[port][tag] <= 1'b1;
            request_walking[port][tag] <= 1'b0;
            request_world[port][tag] <= port_req[port].ctx.world;
            request_stale[port][tag] <= start_stale[port];
            request_epoch[port][tag] <= inv.epoch;
          end
        end
      end
    end
  end

  // Install queue for walk answers

  install_t install_head;
  logic install_head_valid;
  logic install_in_ready;
  logic install_pop;
  logic [INSTALL_COUNT_WIDTH-1:0] unused_install_count;
  logic [1:0][INSTALL_COUNT_WIDTH-1:0] install_epoch_count;
  logic walk_rsp_valid;
  walk_rsp_t walk_rsp;

  assign walk_rsp_valid = walk.rsp_valid;
  assign walk_rsp = walk.rsp;

  kt_fifo #(
      .WIDTH($bits(install_t)),
      .DEPTH(INSTALL_QUEUE_DEPTH)
  ) u_install_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_rsp_valid),
      .in_ready(install_in_ready),
      .in_data({inv.epoch, walk_rsp}),
      .out_valid(install_head_valid),
      .out_ready(install_pop),
      .out_data(install_head),
      .count(unused_install_count)
  );

  assign walk.rsp_ready = install_in_ready;

  // Installs count against the epoch of their arrival until they retire
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_epoch_count <= '0;
    end else begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        install_epoch_count[epoch] <= install_epoch_count[epoch]
            + INSTALL_COUNT_WIDTH'(walk_rsp_valid && install_in_ready && inv.epoch == 1'(epoch))
            - INSTALL_COUNT_WIDTH'(install_pop && install_head.epoch == 1'(epoch));
      end
    end
  end

  // Miss queue to the walker

  walk_req_t miss_in;
  logic miss_push;
  logic miss_in_ready;
  logic [MISS_COUNT_WIDTH-1:0] miss_count;

  kt_fifo #(
      .WIDTH($bits(walk_req_t)),
      .DEPTH(MISS_QUEUE_DEPTH)
  ) u_miss_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(miss_push),
      .in_ready(miss_in_ready),
      .in_data(miss_in),
      .out_valid(walk_req_valid),
      .out_ready(walk_req_ready),
      .out_data(miss_head),
      .count(miss_count)
  );

  // The walk takes the lookup's stale mark as it stands when the walker accepts it. A stale
  // lookup may carry a descriptor set from before the invalidation, and a walk from its old
  // roots must not fill the walk caches. The apply arrives late in the cycle, so it joins
  // the head's own mark in the last gate and skips the reset gate of apply, which the mark
  // does not need because it counts only with the request valid.
  always_comb begin
    walk.req = miss_head;
    walk.req.req.stale = request_stale[miss_head.port][miss_head.req.tag]
        || (inv.apply && cmd_world[request_world[miss_head.port][miss_head.req.tag]]);
  end

  assign walk.req_valid = walk_req_valid;
  assign walk_req_ready = walk.req_ready;

  // Address invalidation waiting for its set read

  logic inv_pending;
  logic inv_world;
  logic [VPN_WIDTH-1:0] inv_vpn;
  logic [L2_CTX_ENTRIES-1:0] inv_cover_all;
  logic [L2_CTX_ENTRIES-1:0] inv_cover_global;
  logic inv_done;
  logic [NUM_WORLDS-1:0] window;

  logic [L2_CTX_ENTRIES-1:0] cover_all;
  logic [L2_CTX_ENTRIES-1:0] cover_global;
  logic [L2_CTX_ENTRIES-1:0] splintered;
  logic [L2_CTX_ENTRIES-1:0] splintered_global;
  logic [L2_CTX_ENTRIES-1:0] ctx_flash;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inv_pending <= 1'b0;
    end else begin
      if (inv_done) inv_pending <= 1'b0;
      if (apply_address && !inv_pending) inv_pending <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (apply_address && !inv_pending) begin
      inv_world <= cmd.world;
      inv_vpn <= cmd.vpn;
      inv_cover_all <= cover_all;
      inv_cover_global <= cover_global;
    end
  end

  // A lookup of the world that starts before the set is cleared may still hit the old
  // entry, so it is stale from the start and nothing it brings back is installed.
  always_comb begin
    for (int world = 0; world < NUM_WORLDS; world++) begin
      window[world] = inv_pending && inv_world == 1'(world);
    end
  end

  assign inv.busy = inv_pending;

  // Flash clears by context. A splintered context loses everything on an address command
  // that reaches its entries, and so does every covered context when a set read is
  // already waiting.
  always_comb begin
    ctx_flash = '0;
    if (apply) begin
      case (cmd.op)
        CMD_INV_S1_ADDR, CMD_INV_S1_ADDR_VMID: begin
          if (inv_pending) ctx_flash = cover_all | cover_global;
          else ctx_flash = (cover_all & splintered) | (cover_global & splintered_global);
        end
        CMD_INV_S2_ADDR, CMD_INV_ASID, CMD_INV_VMID, CMD_INV_WORLD, CMD_INV_ALL: begin
          ctx_flash = cover_all;
        end
        default: ctx_flash = '0;
      endcase
    end
  end

  // Arbitration stage (cycle 2)

  logic [L2_BANKS-1:0] bank_block;
  logic lookup_room;
  logic [NUM_PORTS-1:0] lookup_valid;
  logic [NUM_PORTS-1:0] lookup_prefetch;
  logic prefetch_waiting;
  logic install_usable;
  logic install_sram;
  logic install_super;
  logic install_in_pipe;
  logic install_waiting;
  logic install_valid;
  logic inv_in_pipe;
  logic inv_waiting;
  logic inv_valid;
  logic grant_install;
  logic grant_inv;
  logic a_valid;
  logic a_search;
  logic a_sram_read;
  op_t a_op;
  ctx_t a_ctx;
  ctx_t port_ctx[NUM_PORTS];
  logic [NUM_PORTS-1:0] port_ctx_hit;
  logic [NUM_PORTS-1:0][L2_CTX_TAG_WIDTH-1:0] port_ctx_tag;
  logic install_ctx_hit;
  logic [L2_CTX_TAG_WIDTH-1:0] install_ctx_tag;
  logic ctx_hit;
  logic [L2_CTX_TAG_WIDTH-1:0] ctx_tag;
  logic allocate;
  logic [L2_CTX_TAG_WIDTH-1:0] allocate_tag;
  logic [L2_CTX_ENTRIES-1:0] in_use;

  // An SRAM install writes in the match stage, in the cycle in which the operation granted
  // next would read, so that operation must keep off its bank
  always_comb begin
    for (int bank = 0; bank < L2_BANKS; bank++) begin
      bank_block[bank] = m_valid && m_op.kind == OP_INSTALL && m_op.write_sram
          && m_op.vpn[0] == 1'(bank);
    end
  end

  // A lookup in the match stage may still need a miss queue slot
  assign lookup_room = miss_in_ready
      && (int'(miss_count) + int'(m_valid && m_op.kind == OP_LOOKUP) < MISS_QUEUE_DEPTH);

  // A lookup that enters in the cycle of an apply is searched before that apply's clear,
  // and it is stale if of the command's world
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      lookup_valid[port] = port_req_valid[port] && lookup_room
          && !bank_block[port_req[port].addr[PAGE_SHIFT]];
      lookup_prefetch[port] = port_req[port].prefetch;
      start_stale[port] = port_req[port].stale || window[port_req[port].ctx.world]
          || apply_world[port_req[port].ctx.world];
    end
  end

  assign prefetch_waiting = |(port_req_valid & lookup_prefetch);

  assign install_usable = !install_head.rsp.stale && install_head.rsp.fault.cause == FAULT_NONE;
  assign install_sram = install_usable && install_head.rsp.entry.size == PAGE_4K;
  assign install_super = install_usable && install_head.rsp.entry.size != PAGE_4K;
  assign install_in_pipe = m_valid && m_op.kind == OP_INSTALL;
  assign install_waiting = install_head_valid && !install_in_pipe;
  assign install_valid = install_waiting
      && !(install_sram && bank_block[install_head.rsp.entry.vpn[0]]);

  assign inv_in_pipe = m_valid && m_op.kind == OP_INV_READ;
  assign inv_waiting = inv_pending && !inv_in_pipe;
  assign inv_valid = inv_waiting && !bank_block[inv_vpn[0]];

  kt_l2tlb_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(lookup_valid),
      .lookup_prefetch(lookup_prefetch),
      .install_valid(install_valid),
      .inv_valid(inv_valid),
      .prefetch_waiting(prefetch_waiting),
      .install_waiting(install_waiting),
      .inv_waiting(inv_waiting),
      .grant_lookup(grant_lookup),
      .grant_install(grant_install),
      .grant_inv(grant_inv)
  );

  assign port_req_ready = grant_lookup;
  assign a_valid = (|grant_lookup) || grant_install || grant_inv;

  // Operations that search the superpage array in the match stage
  assign a_search = ((|grant_lookup) && !a_op.req.no_merge)
      || (grant_install && (install_sram || install_super));

  always_comb begin
    a_ctx = install_head.rsp.entry.ctx;
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_ctx[port] = port_req[port].ctx;
      if (grant_lookup[port]) a_ctx = port_req[port].ctx;
    end
  end

  // Context tag. The port request valids arrive late in the cycle, so the table looks up
  // the context of every port and of the install ahead of the grant, which only selects.
  always_comb begin
    ctx_hit = install_ctx_hit;
    ctx_tag = install_ctx_tag;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (grant_lookup[port]) begin
        ctx_hit = port_ctx_hit[port];
        ctx_tag = port_ctx_tag[port];
      end
    end
  end

  // Tag in flight. Only the match stage carries one, so a table of two or more entries
  // always has a tag to allocate.
  always_comb begin
    for (int entry = 0; entry < L2_CTX_ENTRIES; entry++) begin
      in_use[entry] = m_valid && m_op.tag_valid && m_op.tag == L2_CTX_TAG_WIDTH'(entry);
    end
  end

  assign allocate = grant_install && install_sram && !install_ctx_hit;

  always_comb begin
    a_op = '0;
    a_op.ctx = a_ctx;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (grant_lookup[port]) begin
        a_op.kind = OP_LOOKUP;
        a_op.port = PORT_WIDTH'(port);
        a_op.req  = port_req[port];
        a_op.vpn  = port_req[port].addr[VA_WIDTH-1:PAGE_SHIFT];
      end
    end
    if (grant_install) begin
      a_op.kind = OP_INSTALL;
      a_op.vpn = install_head.rsp.entry.vpn;
      a_op.is_global = install_head.rsp.entry.is_global;
      a_op.write_sram = install_sram;
      a_op.write_super = install_super;
    end
    if (grant_inv) begin
      a_op.kind = OP_INV_READ;
      a_op.vpn  = inv_vpn;
    end
    a_op.tag_valid = !grant_inv && (ctx_hit || allocate);
    a_op.tag = ctx_hit ? ctx_tag : allocate_tag;
  end

  kt_l2tlb_ctx u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .port_ctx(port_ctx),
      .port_hit(port_ctx_hit),
      .port_tag(port_ctx_tag),
      .install_ctx(install_head.rsp.entry.ctx),
      .install_hit(install_ctx_hit),
      .install_tag(install_ctx_tag),
      .allocate(allocate),
      .in_use(in_use),
      .allocate_tag(allocate_tag),
      .write_valid(sram_write),
      .write_tag(m_op.tag),
      .write_splintered(install_head.rsp.entry.s1_size != PAGE_4K),
      .write_global(m_op.is_global),
      .cmd(cmd),
      .cover_all(cover_all),
      .cover_global(cover_global),
      .splintered(splintered),
      .splintered_global(splintered_global),
      .flash(ctx_flash)
  );

  // The SRAM is read for every operation that may use the set, before the superpage
  // search, because a search after the grant would not meet the clock. A lookup without a
  // context tag has no SRAM entry, and a no_merge request goes to the walker.
  assign a_sram_read = ((|grant_lookup) && !a_op.req.no_merge && a_op.tag_valid)
      || (grant_install && install_sram) || grant_inv;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
      m_search <= 1'b0;
      m_sram_read <= 1'b0;
    end else begin
      m_valid <= a_valid;
      m_search <= a_search;
      m_sram_read <= a_sram_read;
    end
  end

  always_ff @(posedge clk) begin
    m_op <= a_op;
  end

  // Match stage (cycle 3): superpage search, flop state of the set, SRAM read and way
  // compare, answers, installs and set clear

  logic [L2_SUPER_ENTRIES-1:0] super_hit;
  logic [L2_WAYS-1:0] set_valid;
  logic [L2_WAYS-1:0][L2_CTX_TAG_WIDTH-1:0] set_tag;
  logic [LRU_WIDTH-1:0] set_lru;
  logic [L2_WAYS-1:0] way_ok;
  logic [L2_WAYS-1:0] way_all;
  logic [L2_BANKS-1:0][L2_WAYS-1:0][L2_RAM_WIDTH-1:0] bank_read_data;
  ram_word_t [L2_WAYS-1:0] words;
  logic [L2_WAYS-1:0] way_hit;
  ram_word_t hit_word;
  entry_t super_entry;
  entry_t super_answer;
  entry_t sram_entry;
  logic lookup_super;
  logic lookup_sram;
  logic install_stale;
  logic install_write;
  logic super_write;
  logic [WAY_WIDTH-1:0] install_way;
  ram_word_t install_word;
  logic [SPARE_WIDTH-1:0] unused_word_spare;

  // A way is a candidate when it belongs to the operation's context, or for an
  // invalidation read, to a context the command covers. A context covered only for its
  // global entries is settled by the global bit of the SRAM word.
  always_comb begin
    for (int way = 0; way < L2_WAYS; way++) begin
      if (m_op.kind == OP_INV_READ) begin
        way_ok[way] = set_valid[way]
            && (inv_cover_all[set_tag[way]] || inv_cover_global[set_tag[way]]);
        way_all[way] = inv_cover_all[set_tag[way]];
      end else begin
        way_ok[way]  = set_valid[way] && m_op.tag_valid && set_tag[way] == m_op.tag;
        way_all[way] = 1'b1;
      end
    end
  end

  always_comb begin
    hit_word = '0;
    for (int way = 0; way < L2_WAYS; way++) begin
      words[way] = ram_word_t'(bank_read_data[m_op.vpn[0]][way]);
      way_hit[way] = m_sram_read && way_ok[way] && (way_all[way] || words[way].is_global)
          && words[way].vpn_tag == m_op.vpn[VPN_WIDTH-1:INDEX_WIDTH];
      if (way_hit[way]) hit_word = hit_word | words[way];
    end
  end

  assign unused_word_spare = hit_word.spare;

  always_comb begin
    sram_entry = '0;
    sram_entry.ctx = m_op.ctx;
    sram_entry.vpn = m_op.vpn;
    sram_entry.ppn = hit_word.ppn;
    sram_entry.size = PAGE_4K;
    sram_entry.s1_size = hit_word.s1_size;
    sram_entry.is_global = hit_word.is_global;
    sram_entry.perm = hit_word.perm;
  end

  always_comb begin
    super_answer = super_entry;
    super_answer.ctx = m_op.ctx;
    super_answer.vpn = m_op.vpn;
  end

  // A superpage hit goes ahead of an SRAM hit of the same page
  assign lookup_super = m_valid && m_op.kind == OP_LOOKUP && (|super_hit);
  assign lookup_sram = m_valid && m_op.kind == OP_LOOKUP && !(|super_hit) && (|way_hit);
  assign miss_push = m_valid && m_op.kind == OP_LOOKUP && !lookup_super && !lookup_sram;
  assign miss_in = '{port: m_op.port, req: m_op.req};

  // An install writes only when neither the walk nor any requester waiting on it is stale.
  // The walk may have used the descriptor set of a stale requester, so the other requesters
  // get the answer as stale too and do not install it either.
  always_comb begin
    install_stale = install_head.rsp.stale;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (install_head.rsp.port_mask[port] && stale_now[port][install_head.rsp.tags[port]]) begin
        install_stale = 1'b1;
      end
    end
  end

  assign install_write = m_valid && m_op.kind == OP_INSTALL && !install_stale
      && install_head.rsp.fault.cause == FAULT_NONE;
  assign sram_write = install_write && m_op.write_sram;
  assign super_write = install_write && m_op.write_super;
  assign install_pop = m_valid && m_op.kind == OP_INSTALL;
  assign inv_done = m_valid && m_op.kind == OP_INV_READ;

  // Install way: the one already holding the page, else an invalid one, else the victim
  always_comb begin
    if (|way_hit) install_way = first_way(way_hit);
    else if (!(&set_valid)) install_way = first_way(~set_valid);
    else install_way = lru_victim(set_lru);
  end

  always_comb begin
    install_word = '0;
    install_word.is_global = install_head.rsp.entry.is_global;
    install_word.vpn_tag = install_head.rsp.entry.vpn[VPN_WIDTH-1:INDEX_WIDTH];
    install_word.ppn = install_head.rsp.entry.ppn;
    install_word.perm = install_head.rsp.entry.perm;
    install_word.s1_size = install_head.rsp.entry.s1_size;
  end

  // Answers
  logic [NUM_PORTS-1:0] answer_valid;
  logic [NUM_PORTS-1:0][PEND_TAG_WIDTH-1:0] answer_tag;
  logic [NUM_PORTS-1:0] answer_stale;
  logic [NUM_PORTS-1:0] answer_world;
  entry_t answer_entry;
  fault_info_t answer_fault;
  logic answer_epoch;

  always_comb begin
    answer_valid = '0;
    answer_tag = '0;
    answer_stale = '0;
    answer_world = '0;
    answer_entry = lookup_super ? super_answer : sram_entry;
    answer_fault = '0;
    answer_epoch = request_epoch[m_op.port][m_op.req.tag];
    answered = '0;
    if (lookup_super || lookup_sram) begin
      answer_valid[m_op.port] = 1'b1;
      answer_tag[m_op.port] = m_op.req.tag;
      answer_stale[m_op.port] = stale_now[m_op.port][m_op.req.tag];
      answer_world[m_op.port] = request_world[m_op.port][m_op.req.tag];
      answered[m_op.port][m_op.req.tag] = 1'b1;
    end
    if (install_pop) begin
      answer_entry = install_head.rsp.entry;
      answer_fault = install_head.rsp.fault;
      answer_epoch = install_head.epoch;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (install_head.rsp.port_mask[port]) begin
          answer_valid[port] = 1'b1;
          answer_tag[port] = install_head.rsp.tags[port];
          answer_stale[port] = install_stale;
          answer_world[port] = request_world[port][install_head.rsp.tags[port]];
          answered[port][install_head.rsp.tags[port]] = 1'b1;
        end
      end
    end
  end

  // Flop state, superpage array and SRAM banks

  logic [L2_CTX_ENTRIES-1:0] flash_tag;
  logic [L2_CTX_ENTRIES-1:0] flash_tag_q;
  logic super_clear_waiting;
  logic [L2_WAYS-1:0] install_way_select;
  logic [L2_BANKS-1:0] bank_enable;
  logic [L2_BANKS-1:0] bank_write;

  // Read by testbenches and the checker through the hierarchy
  /* verilator lint_off UNUSEDSIGNAL */
  logic sram_enable_any;
  logic [L2_SUPER_ENTRIES-1:0] super_written_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign install_way_select = L2_WAYS'(1) << install_way;

  // A reused tag loses its old entries when it is allocated. Flash clears reach the valid
  // bits one cycle late, which keeps the context table's compare out of the paths to the
  // 1,024 valid flops. A set read with a flashed tag in that cycle belongs to a lookup that
  // entered in the apply cycle and is stale, or to the install that took a reused tag.
  always_comb begin
    flash_tag = ctx_flash;
    if (allocate) flash_tag[allocate_tag] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) flash_tag_q <= '0;
    else flash_tag_q <= flash_tag;
  end

  kt_l2tlb_meta u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .read_index(m_op.vpn[INDEX_WIDTH-1:0]),
      .read_valid(set_valid),
      .read_tag(set_tag),
      .read_lru(set_lru),
      .update_index(m_op.vpn[INDEX_WIDTH-1:0]),
      .write_valid(sram_write),
      .write_way(install_way_select),
      .write_tag(m_op.tag),
      .clear_valid(inv_done),
      .clear_way(way_hit),
      .touch_valid(lookup_sram || sram_write),
      .touch_way(sram_write ? install_way : first_way(way_hit)),
      .flash_tag(flash_tag_q)
  );

  kt_l2tlb_super u_super (
      .clk(clk),
      .rst_n(rst_n),
      .compare_valid(m_search),
      .compare_ctx(m_op.ctx),
      .compare_vpn(m_op.vpn),
      .compare_size(m_op.kind == OP_INSTALL ? install_head.rsp.entry.size : PAGE_4K),
      .compare_global(m_op.is_global),
      .compare_hit(super_hit),
      .read_select(super_hit),
      .read_entry(super_entry),
      .written(super_written_q),
      .touch_valid(lookup_super),
      .touch_select(super_hit),
      .clear_valid(install_write),
      .clear_select(super_hit),
      .write_valid(super_write),
      .write_entry(install_head.rsp.entry),
      .apply(apply),
      .cmd(cmd),
      .clear_waiting(super_clear_waiting)
  );

  // The install in the match stage owns its bank's address, because bank_block keeps the
  // operation granted in that cycle off it. The select therefore comes from flops and not
  // from the late stale mark of the install.
  for (genvar bank = 0; bank < L2_BANKS; bank++) begin : g_bank
    logic bank_read;

    assign bank_read = a_sram_read && a_op.vpn[0] == 1'(bank);
    assign bank_write[bank] = sram_write && m_op.vpn[0] == 1'(bank);
    assign bank_enable[bank] = rst_n && (bank_read || bank_write[bank]);

    kt_l2tlb_bank u_bank (
        .clk(clk),
        .enable(bank_enable[bank]),
        .write(bank_write[bank]),
        .write_way(install_way_select),
        .addr(bank_block[bank] ? m_op.vpn[INDEX_WIDTH-1:1] : a_op.vpn[INDEX_WIDTH-1:1]),
        .write_data(install_word),
        .read_data(bank_read_data[bank])
    );
  end

  assign sram_enable_any = |bank_enable;

  // Fill registers (cycle 4)

  always_ff @(posedge clk) begin
    if (!rst_n) fill_valid_q <= '0;
    else fill_valid_q <= answer_valid;
  end

  always_ff @(posedge clk) begin
    fill_tag_q   <= answer_tag;
    fill_stale_q <= answer_stale;
    fill_world_q <= answer_world;
    fill_entry_q <= answer_entry;
    fill_fault_q <= answer_fault;
    fill_epoch_q <= answer_epoch;
  end

  // A command applied in the fill cycle still marks the fill. As for the walk request, the
  // apply joins last and without its reset gate, because the mark counts only with the
  // fill valid.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_fill_valid[port] = rst_n && fill_valid_q[port];
      port_fill[port].tag   = fill_tag_q[port];
      port_fill[port].stale = fill_stale_q[port] || (inv.apply && cmd_world[fill_world_q[port]]);
      port_fill[port].entry = fill_entry_q;
      port_fill[port].fault = fill_fault_q;
    end
  end

  // Epochs and idle

  always_comb begin
    for (int epoch = 0; epoch < 2; epoch++) begin
      logic [NUM_PORTS-1:0][PEND_TAGS-1:0] in_epoch;
      in_epoch = epoch == 1 ? request_epoch : ~request_epoch;
      inv.pending[epoch] = (|(request_busy & ~request_walking & in_epoch))
          || install_epoch_count[epoch] != '0
          || ((|fill_valid_q) && fill_epoch_q == 1'(epoch));
    end
  end

  assign idle = !(|request_busy) && !install_head_valid && !m_valid
      && !(|fill_valid_q) && !inv_pending && !super_clear_waiting;
endmodule
