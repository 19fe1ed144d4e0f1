// Unit testbench of kt_l2tlb

// Testbench helpers take whole integers, commands and entries and read only some of their bits
/* verilator lint_off UNUSEDSIGNAL */
module tb_l2tlb;
  import kt_pkg::*;

  localparam int HIT_LATENCY = 2;

  // A port's L2 request leaves its cycle-1 register and is first seen here in cycle 2 of the
  // client transaction. Its fill reaches the port one cycle before downstream VALID, which must
  // come by cycle 8.
  localparam int REQUEST_CYCLE = 2;
  localparam int DOWNSTREAM_BUDGET = 8;
  localparam int TEST_CYCLES = 60000;
  localparam int MAX_REQUESTS = 65536;
  localparam int WINDOW_BOUND = 10;
  localparam int EPOCH_BOUND = 200;

  // Waits in the L2 arbiter as its proof gives them
  localparam int AGE_LIMIT = kt_l2tlb_pkg::AGE_LIMIT;
  localparam int PREFETCH_BOUND = 32;

  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Unit under test
  kt_l2_req_if port_if[NUM_PORTS] ();
  kt_walk_if walk_if ();
  kt_inv_if inv_if ();
  logic idle;

  kt_l2tlb dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ports(port_if),
      .walk (walk_if),
      .inv  (inv_if),
      .idle (idle)
  );

  logic [NUM_PORTS-1:0] drive_valid;
  l2_req_t drive_req[NUM_PORTS];
  logic [NUM_PORTS-1:0] seen_ready;
  logic [NUM_PORTS-1:0] seen_fill_valid;
  fill_t seen_fill[NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign port_if[port].req_valid = drive_valid[port];
    assign port_if[port].req = drive_req[port];
    assign seen_ready[port] = port_if[port].req_ready;
    assign seen_fill_valid[port] = port_if[port].fill_valid;
    assign seen_fill[port] = port_if[port].fill;
  end

  logic walk_req_ready;
  logic walk_rsp_valid;
  walk_rsp_t walk_rsp;
  logic inv_apply;
  inv_cmd_t inv_cmd;
  logic inv_epoch;
  logic inv_tables_changed;

  assign walk_if.req_ready = walk_req_ready;
  assign walk_if.rsp_valid = walk_rsp_valid;
  assign walk_if.rsp = walk_rsp;
  assign inv_if.apply = inv_apply;
  assign inv_if.cmd = inv_cmd;
  assign inv_if.epoch = inv_epoch;

  // Test bookkeeping
  string test_name;
  int errors;
  string first_error;
  bit test_running;
  int deadline;

  function automatic void fail(string reason);
    if (errors == 0) first_error = reason;
    errors++;
    $display("ERROR cycle %0d %s: %s", cycle, test_name, reason);
  endfunction

  // A failing assertion of the bound checker fails the running test. Verilator would stop
  // at the first one, so the error limit is raised and its error count is watched instead.
  int assertion_errors;

  always @(posedge clk) begin
`ifdef VERILATOR
    int count;
    count = $c32("Verilated::threadContextp()->errorCount()");
    if (count != assertion_errors) begin
      assertion_errors <= count;
      if (test_running) fail("assertion of the bound checker failed");
    end
`endif
    if (test_running && cycle > deadline) begin
      $display("RESULT %s FAIL watchdog: no progress by cycle %0d", test_name, cycle);
      $finish;
    end
  end

  // Page map of the stand-in walker. A 1 GiB region's low index bits pick the layout of
  // every page in it: bits 2:0 the page sizes, bit 4 global, bit 5 faulting.
  // Tables change by generation: of everything, of a world, or of one VMID
  int generation_all;
  int generation_world[NUM_WORLDS];
  int generation[bit [VMID_WIDTH:0]];
  bit fault_enable;

  function automatic logic [VPN_WIDTH-1:0] page(int region, int middle, int low);
    page = {11'(region), 9'(middle), 9'(low)};
  endfunction

  function automatic logic [31:0] mix(logic [127:0] value);
    logic [31:0] hash;
    hash = 32'h811c_9dc5;
    for (int index = 0; index < 16; index++) hash = (hash ^ 32'(value[index*8+:8])) * 32'h0100_0193;
    mix = hash ^ (hash >> 15);
  endfunction

  function automatic int generation_of(logic world, logic [VMID_WIDTH-1:0] vmid);
    generation_of = generation_all + generation_world[world] +
        (generation.exists({world, vmid}) ? generation[{world, vmid}] : 0);
  endfunction

  function automatic void translate(ctx_t ctx, logic [VPN_WIDTH-1:0] vpn, int gen,
                                    output entry_t entry, output fault_info_t fault);
    page_size_e size;
    page_size_e s1_size;
    logic [VPN_WIDTH-1:0] mask;
    logic [31:0] hash;
    logic is_global;
    case (vpn[20:18])
      3'd0, 3'd6: begin
        size = PAGE_4K;
        s1_size = PAGE_4K;
      end
      3'd1, 3'd7: begin
        size = PAGE_2M;
        s1_size = PAGE_2M;
      end
      3'd2: begin
        size = PAGE_1G;
        s1_size = PAGE_1G;
      end
      3'd3: begin
        size = PAGE_4K;
        s1_size = PAGE_1G;
      end
      3'd4: begin
        size = PAGE_2M;
        s1_size = PAGE_1G;
      end
      default: begin
        size = PAGE_4K;
        s1_size = PAGE_2M;
      end
    endcase
    if (!ctx.s1_enable) s1_size = size;
    is_global = ctx.s1_enable && vpn[22];
    mask = page_mask(size);
    hash = mix(
        128'({
          ctx.world,
          ctx.s1_enable,
          ctx.s2_enable,
          ctx.vmid,
          is_global ? 16'h0 : ctx.asid,
          gen,
          vpn & mask
        })
    );
    entry = '0;
    entry.ctx = ctx;
    entry.vpn = vpn;
    entry.ppn = hash[PPN_WIDTH-1:0] & mask[PPN_WIDTH-1:0];
    entry.size = size;
    entry.s1_size = s1_size;
    entry.is_global = is_global;
    entry.perm = '{r: 1'b1, w: hash[28], x: hash[29], u: hash[30], d: hash[31]};
    fault = '0;
    if (fault_enable && vpn[23]) begin
      entry = '0;
      fault.cause = FAULT_INVALID;
      fault.stage = 2'd1;
      fault.gpa = {vpn, 12'h0};
    end
  endfunction

  function automatic bit entry_matches(entry_t got, ctx_t ctx, logic [VPN_WIDTH-1:0] vpn, int gen);
    entry_t want;
    fault_info_t fault;
    logic [VPN_WIDTH-1:0] mask;
    translate(ctx, vpn, gen, want, fault);
    mask = page_mask(want.size);
    entry_matches = fault.cause == FAULT_NONE && got.size == want.size
        && got.s1_size == want.s1_size && got.is_global == want.is_global
        && got.perm == want.perm && got.ppn == want.ppn && (got.vpn & mask) == (vpn & mask)
        && got.ctx.world == ctx.world && got.ctx.s1_enable == ctx.s1_enable
        && got.ctx.s2_enable == ctx.s2_enable && got.ctx.vmid == ctx.vmid
        && (want.is_global || got.ctx.asid == ctx.asid);
  endfunction

  // Model of what the L2 may hold: 4 KiB entries by exact context and page, superpages in
  // a list. Replacement may drop entries at any time, so the model only rules hits out.
  typedef struct {
    ctx_t ctx;
    logic [VPN_WIDTH-1:0] vpn;
    page_size_e size;
    page_size_e s1_size;
    bit is_global;
  } model_entry_t;

  model_entry_t model_small[bit [$bits(ctx_t)+VPN_WIDTH-1:0]];
  model_entry_t model_super[$];

  // 4 KiB entries that a command may have cleared without naming them
  model_entry_t model_loose[bit [$bits(ctx_t)+VPN_WIDTH-1:0]];

  function automatic bit super_covers(model_entry_t held, ctx_t ctx, logic [VPN_WIDTH-1:0] vpn);
    super_covers = held.ctx.world == ctx.world && held.ctx.s1_enable == ctx.s1_enable
        && held.ctx.s2_enable == ctx.s2_enable && held.ctx.vmid == ctx.vmid
        && (held.ctx.asid == ctx.asid || held.is_global) && page_match(held.vpn, vpn, held.size);
  endfunction

  function automatic bit model_holds(ctx_t ctx, logic [VPN_WIDTH-1:0] vpn);
    model_holds = model_small.exists({ctx, vpn});
    foreach (model_super[index]) begin
      if (super_covers(model_super[index], ctx, vpn)) model_holds = 1'b1;
    end
  endfunction

  function automatic bit model_may_hold(ctx_t ctx, logic [VPN_WIDTH-1:0] vpn);
    model_may_hold = model_holds(ctx, vpn) || model_loose.exists({ctx, vpn});
  endfunction

  function automatic void model_add(entry_t entry);
    model_entry_t held;
    held = '{
        ctx: entry.ctx,
        vpn: entry.vpn,
        size: entry.size,
        s1_size: entry.s1_size,
        is_global: entry.is_global
    };
    if (entry.size == PAGE_4K) begin
      model_small[{entry.ctx, entry.vpn}] = held;
      model_loose.delete({entry.ctx, entry.vpn});
    end else begin
      for (int index = model_super.size() - 1; index >= 0; index--) begin
        if (super_covers(
                model_super[index], entry.ctx, entry.vpn & page_mask(entry.size)
            ) || super_covers(
                held,
                model_super[index].ctx,
                model_super[index].vpn & page_mask(
                    model_super[index].size)
            )) begin
          model_super.delete(index);
        end
      end
      model_super.push_back(held);
    end
  endfunction

  // What a command must clear. A global entry of any ASID of the VMID goes with an ASID
  // command or an address command of any ASID.
  function automatic bit command_covers(inv_cmd_t command, model_entry_t held);
    logic same_vm;
    same_vm = held.ctx.world == command.world && held.ctx.vmid == command.vmid;
    case (command.op)
      CMD_INV_S1_ADDR:
      command_covers = same_vm && (held.ctx.asid == command.asid || held.is_global) &&
          page_match(held.vpn, command.vpn, held.s1_size);
      CMD_INV_S1_ADDR_VMID:
      command_covers = same_vm && page_match(held.vpn, command.vpn, held.s1_size);
      CMD_INV_S2_ADDR, CMD_INV_VMID: command_covers = same_vm;
      CMD_INV_ASID: command_covers = same_vm && (held.ctx.asid == command.asid || held.is_global);
      CMD_INV_WORLD: command_covers = held.ctx.world == command.world;
      CMD_INV_ALL: command_covers = 1'b1;
      default: command_covers = 1'b0;
    endcase
  endfunction

  function automatic bit command_stales(inv_cmd_t command, logic world);
    command_stales = command.op == CMD_INV_ALL || command.world == world;
  endfunction

  // The SRAM keeps the global bit only in the word, so an ASID command may clear the other
  // 4 KiB entries of every context of the VMID as well
  function automatic void model_invalidate(inv_cmd_t command);
    bit [$bits(ctx_t)+VPN_WIDTH-1:0] keys[$];
    bit [$bits(ctx_t)+VPN_WIDTH-1:0] loose_keys[$];
    foreach (model_small[key]) begin
      if (command_covers(command, model_small[key])) keys.push_back(key);
      else if (command.op == CMD_INV_ASID && model_small[key].ctx.world == command.world
               && model_small[key].ctx.vmid == command.vmid) begin
        loose_keys.push_back(key);
      end
    end
    foreach (model_loose[key]) if (command_covers(command, model_loose[key])) keys.push_back(key);
    foreach (loose_keys[index]) model_loose[loose_keys[index]] = model_small[loose_keys[index]];
    foreach (keys[index]) model_loose.delete(keys[index]);
    foreach (keys[index]) model_small.delete(keys[index]);
    foreach (loose_keys[index]) model_small.delete(loose_keys[index]);
    for (int index = model_super.size() - 1; index >= 0; index--) begin
      if (command_covers(command, model_super[index])) model_super.delete(index);
    end
  endfunction

  // Requests
  typedef struct {
    int port;
    ctx_t ctx;
    logic [VPN_WIDTH-1:0] vpn;
    bit prefetch;
    bit no_merge;
    bit port_stale;
    int tag;
    bit presented;
    int present_cycle;
    bit accepted;
    int accept_cycle;
    bit epoch;
    bit in_window;
    bit must_stale;
    int gen;
    bit walked;
    bit walk_stale;
    int walk_cycle;
    int enables_at_walk;
    bit answered;
    int answer;
    bit done;
    bit dropped;
    int fill_cycle;
    fill_t fill;
  } request_t;

  request_t requests[MAX_REQUESTS];
  int request_count;
  int port_queue[NUM_PORTS][$];
  int driving[NUM_PORTS];
  int tag_owner[NUM_PORTS][PEND_TAGS];
  int port_gap_percent;

  // No request is presented before this cycle
  int present_from;

  function automatic int send(int port, ctx_t ctx, logic [VPN_WIDTH-1:0] vpn, bit prefetch = 1'b0,
                              bit no_merge = 1'b0, bit port_stale = 1'b0);
    int id;
    id = request_count;
    if (id == MAX_REQUESTS - 1) begin
      $display("RESULT %s FAIL request table of the testbench full", test_name);
      $finish;
    end
    request_count++;
    requests[id] = '{fill: fill_t'('0), default: '0};
    requests[id].port = port;
    requests[id].ctx = ctx;
    requests[id].vpn = vpn;
    requests[id].prefetch = prefetch;
    requests[id].no_merge = no_merge;
    requests[id].port_stale = port_stale;
    requests[id].tag = -1;
    requests[id].answer = -1;
    port_queue[port].push_back(id);
    send = id;
  endfunction

  // Walk answers as sent, with the requests they answer
  typedef struct {
    walk_rsp_t rsp;
    int ids[NUM_PORTS];
    bit epoch;
    int accept_cycle;
    bit decided;
  } answer_t;

  answer_t answers[$];

  // Stand-in walker
  typedef struct {
    bit active;
    ctx_t ctx;
    logic [VPN_WIDTH-1:0] vpn;
    bit no_merge;
    bit stale;
    int finish;
    logic [NUM_PORTS-1:0] port_mask;
    logic [NUM_PORTS-1:0][PEND_TAG_WIDTH-1:0] tags;
  } walk_t;

  typedef struct {
    walk_rsp_t rsp;
    logic world;
  } queued_rsp_t;

  walk_t walks[WALK_SLOTS];
  queued_rsp_t rsp_queue[$];
  int walker_min_latency;
  int walker_max_latency;
  int walker_next_latency;
  int walker_ready_percent;
  int walker_stale_percent;
  bit walker_force_stale;
  bit walker_merge;
  bit walker_hold;

  // Random traffic settings
  ctx_t traffic_contexts[$];
  int invalidate_per_mille;

  // Counters and measurements
  int sram_enables;
  int bank_enables[L2_BANKS];
  int walk_requests;
  int merged_walks;
  int hit_fills;
  int stale_fills;
  int min_miss_latency;
  int window_hits;
  int window_misses;
  logic window_world;
  bit check_round_robin;
  bit check_demand_first;
  int prefetches_aged;
  int inv_aged_grants;
  ctx_t watch_ctx;
  int watch_write_cycle;
  int round_robin_checks;
  int last_round_robin_port;
  int epoch_flip_cycle;
  bit epoch_watch;

  always @(posedge clk) begin
    if (rst_n && dut.sram_enable_any) sram_enables <= sram_enables + 1;
    for (int bank = 0; bank < L2_BANKS; bank++) begin
      if (rst_n && dut.bank_enable[bank]) bank_enables[bank] <= bank_enables[bank] + 1;
    end
    if (rst_n && dut.u_arb.grant_inv && dut.u_arb.demand != '0)
      inv_aged_grants <= inv_aged_grants + 1;
    if (rst_n && dut.sram_write && dut.m_op.ctx == watch_ctx && watch_write_cycle < 0)
      watch_write_cycle <= cycle;
  end

  // Per-cycle model: handshakes, walker, fills, invalidations, then new requests
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycle();
    end else begin
      accept_requests();
      walker_take_request();
      walker_take_answer_handshake();
      check_fills();
      apply_command();
      check_pending();
      walker_step();
    end
    drive_requests();
  end

  function automatic void reset_cycle();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (seen_ready[port] || seen_fill_valid[port]) fail("port READY or VALID high in reset");
    end
    if (walk_if.req_valid || walk_if.rsp_ready) fail("walker READY or VALID high in reset");

    // Everything in flight is lost, except what a port presents across the reset
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int tag = 0; tag < PEND_TAGS; tag++) begin
        if (tag_owner[port][tag] >= 0 && tag_owner[port][tag] != driving[port]) begin
          requests[tag_owner[port][tag]].dropped = 1'b1;
          tag_owner[port][tag] = -1;
        end
      end
    end
    foreach (walks[slot]) walks[slot].active = 1'b0;
    rsp_queue.delete();
    answers.delete();
    model_small.delete();
    model_loose.delete();
    model_super.delete();
    walk_rsp_valid <= 1'b0;
    walk_req_ready <= 1'b0;
  endfunction

  function automatic void accept_requests();
    logic [NUM_PORTS-1:0] demand;
    int accepted_port;
    accepted_port = -1;
    demand = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      demand[port] = drive_valid[port] && !drive_req[port].prefetch;
      if (drive_valid[port] && seen_ready[port]) begin
        int id;
        id = driving[port];
        if (accepted_port >= 0) fail("two lookups accepted in one cycle");
        accepted_port = port;
        requests[id].accepted = 1'b1;
        requests[id].accept_cycle = cycle;
        requests[id].epoch = inv_epoch;
        requests[id].gen = generation_of(requests[id].ctx.world, requests[id].ctx.vmid);
        requests[id].in_window = inv_if.busy && window_world == requests[id].ctx.world;
        requests[id].must_stale = requests[id].in_window || requests[id].port_stale;
        driving[port] = -1;
      end
    end

    // A prefetch may pass waiting demand requests only once it has waited the age limit
    if (check_demand_first && accepted_port >= 0 && demand != '0
        && drive_req[accepted_port].prefetch) begin
      int id;
      id = tag_owner[accepted_port][drive_req[accepted_port].tag];
      if (cycle - requests[id].present_cycle < AGE_LIMIT)
        fail($sformatf(
             "prefetch accepted after %0d cycles while a demand request waited",
             cycle - requests[id].present_cycle
             ));
      else prefetches_aged++;
    end
    if (check_round_robin && demand == '1) begin
      if (accepted_port < 0) begin
        fail("no lookup accepted while four ports waited");
      end else begin
        if (last_round_robin_port >= 0 && accepted_port != (last_round_robin_port + 1) % NUM_PORTS)
          fail($sformatf("port %0d served after port %0d", accepted_port, last_round_robin_port));
        round_robin_checks++;
      end
      last_round_robin_port = accepted_port;
    end else begin
      last_round_robin_port = -1;
    end
  endfunction

  function automatic void walker_take_request();
    walk_req_t request;
    int id;
    bit attached;
    if (!(walk_if.req_valid && walk_req_ready)) return;
    request = walk_if.req;
    id = tag_owner[request.port][request.req.tag];
    walk_requests++;
    if (id < 0) begin
      fail($sformatf("walk request for idle port %0d tag %0d", request.port, request.req.tag));
      return;
    end
    if (requests[id].walked) fail("request walked twice");
    if (request.req.addr[VA_WIDTH-1:PAGE_SHIFT] != requests[id].vpn
        || request.req.ctx != requests[id].ctx || request.req.no_merge != requests[id].no_merge
        || request.req.prefetch != requests[id].prefetch) begin
      fail("walk request differs from the port request");
    end
    if (request.req.stale != (requests[id].must_stale || (inv_apply && command_stales(
            inv_cmd, requests[id].ctx.world
        )))) begin
      fail($sformatf("walk request stale %0b against the lookup's mark", request.req.stale));
    end
    requests[id].walked = 1'b1;
    requests[id].walk_stale = request.req.stale;
    requests[id].walk_cycle = cycle;
    requests[id].enables_at_walk = sram_enables;

    attached = 1'b0;
    foreach (walks[slot]) begin
      if (!attached && walker_merge && walks[slot].active && !walks[slot].stale
          && !walks[slot].no_merge && !request.req.no_merge && walks[slot].vpn == requests[id].vpn
          && walks[slot].ctx == request.req.ctx && !walks[slot].port_mask[request.port]) begin
        walks[slot].port_mask[request.port] = 1'b1;
        walks[slot].tags[request.port] = request.req.tag;
        attached = 1'b1;
        merged_walks++;
      end
    end
    foreach (walks[slot]) begin
      if (!attached && !walks[slot].active) begin
        int latency;
        latency = walker_next_latency > 0 ? walker_next_latency :
            $urandom_range(walker_max_latency, walker_min_latency);
        walker_next_latency = 0;
        walks[slot] = '{
            active: 1'b1,
            ctx: request.req.ctx,
            vpn: requests[id].vpn,
            no_merge: request.req.no_merge,
            stale: request.req.stale,
            finish: cycle + latency,
            port_mask: '0,
            tags: '0
        };
        walks[slot].port_mask[request.port] = 1'b1;
        walks[slot].tags[request.port] = request.req.tag;
        attached = 1'b1;
      end
    end
    if (!attached) fail("walker took a request with no free slot");
  endfunction

  function automatic void walker_take_answer_handshake();
    answer_t answer;
    if (!(walk_rsp_valid && walk_if.rsp_ready)) return;
    answer.rsp = walk_rsp;
    answer.epoch = inv_epoch;
    answer.accept_cycle = cycle;
    answer.decided = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      answer.ids[port] = -1;
      if (walk_rsp.port_mask[port]) begin
        int id;
        id = tag_owner[port][walk_rsp.tags[port]];
        answer.ids[port] = id;
        if (id < 0) begin
          fail("walker answered an unknown request");
        end else begin
          requests[id].answered = 1'b1;
          requests[id].answer   = answers.size();
        end
      end
    end
    answers.push_back(answer);
  endfunction

  function automatic void check_fills();
    int filled[$];
    for (int port = 0; port < NUM_PORTS; port++) begin
      fill_t fill;
      int id;
      bit expected_stale;
      if (!seen_fill_valid[port]) continue;
      fill = seen_fill[port];
      id   = tag_owner[port][fill.tag];
      if (id < 0) begin
        fail($sformatf("fill to port %0d tag %0d without a request", port, fill.tag));
        continue;
      end
      if (!requests[id].accepted) fail("fill before the request was accepted");
      expected_stale = requests[id].must_stale ||
          (inv_apply && command_stales(inv_cmd, requests[id].ctx.world));
      if (requests[id].walked) begin
        answer_t answer;
        if (!requests[id].answered) begin
          fail("fill of a walked request before the walker answered");
        end else begin
          answer = answers[requests[id].answer];
          expected_stale = expected_stale || answer.rsp.stale;
          for (int other = 0; other < NUM_PORTS; other++) begin
            if (answer.ids[other] >= 0 && requests[answer.ids[other]].must_stale)
              expected_stale = 1'b1;
          end
          if (fill.entry != answer.rsp.entry || fill.fault != answer.rsp.fault)
            fail($sformatf("port %0d fill differs from the walk answer", port));
          if (cycle - requests[id].accept_cycle < min_miss_latency || min_miss_latency == 0)
            min_miss_latency = cycle - requests[id].accept_cycle;
          filled.push_back(requests[id].answer);
        end
      end else begin
        hit_fills++;
        if (cycle - requests[id].accept_cycle != HIT_LATENCY)
          fail($sformatf("hit latency %0d", cycle - requests[id].accept_cycle));
        if (requests[id].no_merge) fail("no_merge request answered from the L2");
        if (fill.fault.cause != FAULT_NONE) fail("fault answered from the L2");
        if (!entry_matches(
                fill.entry,
                requests[id].ctx,
                requests[id].vpn,
                generation_of(
                    requests[id].ctx.world, requests[id].ctx.vmid)
            ) && !(fill.stale && entry_matches(
                fill.entry, requests[id].ctx, requests[id].vpn, requests[id].gen
            ))) begin
          entry_t want;
          fault_info_t want_fault;
          translate(requests[id].ctx, requests[id].vpn, generation_of(
                    requests[id].ctx.world, requests[id].ctx.vmid), want, want_fault);
          fail($sformatf(
               "port %0d hit returned a wrong translation for vpn %h", port, requests[id].vpn));
          $display(
              "  ctx %p accepted %0d stale %0b generation %0d/%0d fault %0d\n  got  %p\n  want %p",
              requests[id].ctx, requests[id].accept_cycle, fill.stale, requests[id].gen,
              generation_of(requests[id].ctx.world, requests[id].ctx.vmid), want_fault.cause,
              fill.entry, want);
        end
        if (!fill.stale && !model_may_hold(requests[id].ctx, requests[id].vpn))
          fail($sformatf("port %0d hit on vpn %h that the L2 cannot hold", port, requests[id].vpn));
        if (requests[id].in_window) window_hits++;
      end
      if (fill.stale != expected_stale)
        fail($sformatf("port %0d fill stale %0b, expected %0b", port, fill.stale, expected_stale));
      if (fill.stale) stale_fills++;
      if (requests[id].in_window && requests[id].walked) window_misses++;
      requests[id].done = 1'b1;
      requests[id].fill_cycle = cycle;
      requests[id].fill = fill;
      tag_owner[port][fill.tag] = -1;
    end

    // Each answer reaches all its ports in one cycle and installs unless anything is stale
    foreach (filled[index]) begin
      int number;
      bit install;
      number = filled[index];
      if (answers[number].decided) continue;
      answers[number].decided = 1'b1;
      install = !answers[number].rsp.stale && answers[number].rsp.fault.cause == FAULT_NONE;
      for (int port = 0; port < NUM_PORTS; port++) begin
        int id;
        id = answers[number].ids[port];
        if (id < 0) continue;
        if (!requests[id].done || requests[id].fill_cycle != cycle)
          fail("walk answer reached its ports in different cycles");
        if (requests[id].must_stale) install = 1'b0;
      end
      if (install) model_add(answers[number].rsp.entry);
    end
  endfunction

  function automatic void apply_command();
    if (!inv_apply) return;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int tag = 0; tag < PEND_TAGS; tag++) begin
        int id;
        id = tag_owner[port][tag];
        if (id >= 0 && requests[id].accepted && command_stales(inv_cmd, requests[id].ctx.world))
          requests[id].must_stale = 1'b1;
      end
    end
    foreach (walks[slot]) begin
      if (walks[slot].active && command_stales(inv_cmd, walks[slot].ctx.world))
        walks[slot].stale = 1'b1;
    end
    foreach (rsp_queue[index]) begin
      if (command_stales(inv_cmd, rsp_queue[index].world)) rsp_queue[index].rsp.stale = 1'b1;
    end
    if ((inv_cmd.op == CMD_INV_S1_ADDR || inv_cmd.op == CMD_INV_S1_ADDR_VMID) && !inv_if.busy)
      window_world = inv_cmd.world;
    model_invalidate(inv_cmd);

    // Software changed the tables before the command, so new walks see new translations
    if (inv_tables_changed) begin
      case (inv_cmd.op)
        CMD_INV_ALL:   generation_all++;
        CMD_INV_WORLD: generation_world[inv_cmd.world]++;
        default: begin
          if (!generation.exists({inv_cmd.world, inv_cmd.vmid}))
            generation[{inv_cmd.world, inv_cmd.vmid}] = 0;
          generation[{inv_cmd.world, inv_cmd.vmid}]++;
        end
      endcase
    end
  endfunction

  // Work of an epoch keeps its pending bit high, and an old epoch drains
  function automatic void check_pending();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int tag = 0; tag < PEND_TAGS; tag++) begin
        int id;
        id = tag_owner[port][tag];
        if (id >= 0 && requests[id].accepted && requests[id].accept_cycle < cycle
            && !requests[id].walked && !inv_if.pending[requests[id].epoch]) begin
          fail("lookup in the L2 without its epoch pending");
        end
      end
    end
    foreach (answers[number]) begin
      if (!answers[number].decided && answers[number].accept_cycle < cycle
          && !inv_if.pending[answers[number].epoch]) begin
        fail("install without its epoch pending");
      end
    end
    if (epoch_watch && !inv_if.pending[!inv_epoch]) epoch_watch = 1'b0;
    if (epoch_watch && cycle - epoch_flip_cycle > EPOCH_BOUND) begin
      fail("old epoch still pending");
      epoch_watch = 1'b0;
    end
  endfunction

  function automatic void walker_step();
    int free;
    foreach (walks[slot]) begin
      if (walks[slot].active && cycle >= walks[slot].finish) begin
        queued_rsp_t queued;
        entry_t entry;
        fault_info_t fault;
        translate(walks[slot].ctx, walks[slot].vpn, generation_of(
                  walks[slot].ctx.world, walks[slot].ctx.vmid), entry, fault);
        queued.rsp = '0;
        queued.rsp.port_mask = walks[slot].port_mask;
        queued.rsp.tags = walks[slot].tags;
        queued.rsp.stale = walks[slot].stale || walker_force_stale ||
            $urandom_range(99) < walker_stale_percent;
        queued.rsp.entry = entry;
        queued.rsp.fault = fault;
        queued.world = walks[slot].ctx.world;
        rsp_queue.push_back(queued);
        walks[slot].active = 1'b0;
      end
    end

    if (!walk_rsp_valid || walk_if.rsp_ready) begin
      if (rsp_queue.size() > 0 && !walker_hold) begin
        walk_rsp <= rsp_queue.pop_front().rsp;
        walk_rsp_valid <= 1'b1;
      end else begin
        walk_rsp_valid <= 1'b0;
      end
    end

    free = 0;
    foreach (walks[slot]) if (!walks[slot].active) free++;
    walk_req_ready <= free > 0 && $urandom_range(99) < walker_ready_percent;
  endfunction

  // Ports present a queued request as soon as one of their tags is free
  function automatic void drive_requests();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (driving[port] >= 0) continue;
      drive_valid[port] <= 1'b0;
      if (cycle + 1 < present_from) continue;
      if (port_queue[port].size() > 0 && $urandom_range(99) >= port_gap_percent) begin
        int tag;
        tag = -1;
        for (int step = 0; step < PEND_TAGS; step++) begin
          int candidate;
          candidate = (step + request_count + port) % PEND_TAGS;
          if (tag < 0 && tag_owner[port][candidate] < 0) tag = candidate;
        end
        if (tag >= 0) begin
          int id;
          l2_req_t request;
          id = port_queue[port].pop_front();
          tag_owner[port][tag] = id;
          driving[port] = id;
          requests[id].tag = tag;
          requests[id].presented = 1'b1;
          requests[id].present_cycle = cycle + 1;
          request = '0;
          request.tag = PEND_TAG_WIDTH'(tag);
          request.prefetch = requests[id].prefetch;
          request.no_merge = requests[id].no_merge;
          request.stale = requests[id].port_stale;
          request.epoch = inv_epoch;
          request.ctx = requests[id].ctx;
          request.s1_root = VPN_WIDTH'(mix({requests[id].ctx, 8'h1}));
          request.s2_root = PPN_WIDTH'(mix({requests[id].ctx, 8'h2}));
          request.addr = {requests[id].vpn, 12'($urandom_range(4095))};
          request.access = 3'($urandom_range(7));
          request.sid = 8'($urandom_range(255));
          drive_req[port]   <= request;
          drive_valid[port] <= 1'b1;
        end
      end
    end
  endfunction

  // Test steps
  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    inv_apply <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic apply(cmd_op_e op, logic world, logic [VMID_WIDTH-1:0] vmid,
                       logic [ASID_WIDTH-1:0] asid, logic [VPN_WIDTH-1:0] vpn);
    inv_cmd_t command;
    command = '0;
    command.op = op;
    command.world = world;
    command.vmid = vmid;
    command.asid = asid;
    command.vpn = vpn;
    @(posedge clk);
    inv_apply <= 1'b1;
    inv_cmd   <= command;
    @(posedge clk);
    inv_apply <= 1'b0;
  endtask

  task automatic wait_not_busy();
    do @(negedge clk); while (inv_if.busy);
  endtask

  task automatic wait_done(int id);
    while (!requests[id].done) @(posedge clk);
  endtask

  function automatic bit all_done();
    all_done = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_queue[port].size() > 0 || driving[port] >= 0) all_done = 1'b0;
      for (int tag = 0; tag < PEND_TAGS; tag++) if (tag_owner[port][tag] >= 0) all_done = 1'b0;
    end
  endfunction

  task automatic drain();
    while (!all_done() || !idle || inv_if.busy) @(posedge clk);
  endtask

  // Send one request and wait for its fill
  task automatic lookup(int port, ctx_t ctx, logic [VPN_WIDTH-1:0] vpn, output int id,
                        input bit no_merge = 1'b0);
    id = send(port, ctx, vpn, 1'b0, no_merge);
    wait_done(id);
  endtask

  task automatic expect_hit(int port, ctx_t ctx, logic [VPN_WIDTH-1:0] vpn, string what);
    int id;
    lookup(port, ctx, vpn, id);
    if (requests[id].walked) fail($sformatf("%s: expected an L2 hit on vpn %h", what, vpn));
  endtask

  task automatic expect_walk(int port, ctx_t ctx, logic [VPN_WIDTH-1:0] vpn, string what);
    int id;
    lookup(port, ctx, vpn, id);
    if (!requests[id].walked) fail($sformatf("%s: expected a walk for vpn %h", what, vpn));
  endtask

  // Whether the build's context table and superpage array hold a test's working set. At
  // smaller sizes a test still checks that nothing cleared hits, but it lets entries that it
  // keeps be replaced.
  function automatic bit sizes_hold(int contexts, int superpages);
    sizes_hold = L2_CTX_ENTRIES >= contexts && L2_SUPER_ENTRIES >= superpages;
  endfunction

  task automatic expect_kept(bit fits, int port, ctx_t ctx, logic [VPN_WIDTH-1:0] vpn, string what);
    int id;
    if (fits) expect_hit(port, ctx, vpn, what);
    else lookup(port, ctx, vpn, id);
  endtask

  function automatic ctx_t context_of(logic world, int vmid, int asid, bit s1_enable = 1'b1,
                                      bit s2_enable = 1'b1);
    context_of = '{
        world: world,
        s1_enable: s1_enable,
        s2_enable: s2_enable,
        vmid: VMID_WIDTH'(vmid),
        asid: ASID_WIDTH'(asid)
    };
  endfunction

  task automatic start_test(string name);
    test_name = name;
    errors = 0;
    first_error = "";
    walker_min_latency = 1;
    walker_max_latency = 1;
    walker_next_latency = 0;
    walker_ready_percent = 100;
    walker_stale_percent = 0;
    walker_force_stale = 1'b0;
    walker_merge = 1'b1;
    walker_hold = 1'b0;
    fault_enable = 1'b0;
    port_gap_percent = 0;
    present_from = 0;
    check_round_robin = 1'b0;
    check_demand_first = 1'b0;
    prefetches_aged = 0;
    inv_aged_grants = 0;
    watch_ctx = '1;
    watch_write_cycle = -1;
    round_robin_checks = 0;
    epoch_watch = 1'b0;
    invalidate_per_mille = 3;
    request_count = 0;
    sram_enables = 0;
    bank_enables = '{default: 0};
    walk_requests = 0;
    merged_walks = 0;
    hit_fills = 0;
    stale_fills = 0;
    min_miss_latency = 0;
    window_hits = 0;
    window_misses = 0;
    inv_epoch <= 1'b0;
    generation.delete();
    generation_all   = 0;
    generation_world = '{0, 0};
    inv_tables_changed <= 1'b0;
    reset_dut(4);
    @(posedge clk);
    deadline = cycle + TEST_CYCLES;
    test_running = 1'b1;
  endtask

  task automatic finish_test();
    drain();
    repeat (2) @(posedge clk);
    if (!idle) fail("not idle after the traffic drained");
    if (inv_if.pending != 2'b00) fail("epoch still pending after the traffic drained");
    if (inv_if.busy) fail("busy after the traffic drained");
    test_running = 1'b0;
    if (errors == 0) $display("RESULT %s PASS", test_name);
    else $display("RESULT %s FAIL %s", test_name, first_error);
  endtask

  // Tests

  // L2 hit two cycles after the handshake and one lookup per cycle
  task automatic test_hit_latency();
    ctx_t ctx;
    int id;
    int ids[$];
    int accepts[$];
    start_test("hit_latency");
    ctx = context_of(1, 1, 1);
    expect_walk(0, ctx, page(0, 1, 1), "first access");
    $display("MEASURE tb_l2tlb miss_to_fill %0d cycles with a one-cycle walker", min_miss_latency);
    lookup(0, ctx, page(0, 1, 1), id);
    if (requests[id].walked) fail("second access missed");
    $display("MEASURE tb_l2tlb hit_to_fill %0d cycles target %0d",
             requests[id].fill_cycle - requests[id].accept_cycle, HIT_LATENCY);

    for (int index = 0; index < 8; index++) expect_walk(index % 4, ctx, page(0, 2, index), "fill");
    for (int port = 0; port < NUM_PORTS; port++) begin
      ids.push_back(send(port, ctx, page(0, 2, port)));
      ids.push_back(send(port, ctx, page(0, 2, port + 4)));
    end
    foreach (ids[index]) begin
      wait_done(ids[index]);
      if (requests[ids[index]].walked) fail("back-to-back access missed");
      accepts.push_back(requests[ids[index]].accept_cycle);
    end
    accepts.sort();
    for (int index = 1; index < accepts.size(); index++) begin
      if (accepts[index] != accepts[index-1] + 1) fail("lookups not accepted one per cycle");
    end
    $display("MEASURE tb_l2tlb lookups_per_cycle %0.2f target 1",
             real'(accepts.size()) / real'(accepts[accepts.size()-1] - accepts[0] + 1));
    finish_test();
  endtask

  // The SRAM read starts in the arbitration cycle, before the superpage search, so every
  // hit of a context with a tag enables its page's bank once, superpage or not. A context
  // without a tag and a no_merge request enable no bank.
  task automatic expect_bank_reads(int port, ctx_t ctx, logic [VPN_WIDTH-1:0] vpn, int reads,
                                   string what);
    int counts[L2_BANKS];
    int cycles_before;
    counts = bank_enables;
    cycles_before = sram_enables;
    expect_hit(port, ctx, vpn, what);
    repeat (2) @(posedge clk);
    for (int bank = 0; bank < L2_BANKS; bank++) begin
      int want;
      want = (bank == int'(vpn[0])) ? reads : 0;
      if (bank_enables[bank] - counts[bank] != want)
        fail($sformatf(
             "%s on vpn %h enabled bank %0d %0d times, expected %0d",
             what,
             vpn,
             bank,
             bank_enables[bank] - counts[bank],
             want
             ));
    end
    if (sram_enables - cycles_before != reads)
      fail($sformatf(
           "%s on vpn %h enabled SRAM in %0d cycles, expected %0d",
           what,
           vpn,
           sram_enables - cycles_before,
           reads
           ));
  endtask

  task automatic test_superpage_sram_read();
    ctx_t ctx;
    ctx_t bare;
    ctx_t other;
    logic [VPN_WIDTH-1:0] no_merge_pages[3];
    int enables_before;
    int id;
    start_test("superpage_sram_read");
    ctx = context_of(0, 2, 7);
    expect_walk(0, ctx, page(1, 5, 0), "2M fill");
    expect_walk(1, ctx, page(2, 0, 0), "1G fill");
    expect_walk(2, ctx, page(0, 3, 3), "4K fill");
    repeat (4) @(posedge clk);

    // Superpage hits of a tagged context read one bank each, as a 4 KiB hit does
    enables_before = sram_enables;
    for (int index = 0; index < 6; index++) begin
      expect_bank_reads(index % 4, ctx, page(1, 5, index * 37), 1, "2M hit");
      expect_bank_reads((index + 1) % 4, ctx, page(2, index * 50, index * 3), 1, "1G hit");
    end
    $display("MEASURE tb_l2tlb sram_enables_per_superpage_hit %0.2f target 1",
             real'(sram_enables - enables_before) / 12.0);
    expect_bank_reads(3, ctx, page(0, 3, 3), 1, "4K hit");

    // No_merge requests of the tagged context read nothing before their walks
    no_merge_pages = '{page(1, 5, 3), page(2, 0, 9), page(0, 3, 3)};
    foreach (no_merge_pages[index]) begin
      enables_before = sram_enables;
      lookup(index, ctx, no_merge_pages[index], id, 1'b1);
      if (!requests[id].walked || requests[id].enables_at_walk != enables_before)
        fail($sformatf("no_merge request on vpn %h enabled SRAM", no_merge_pages[index]));
    end

    // Superpage hits of a context that never installed a 4 KiB page have no tag and read
    // nothing. Its entries may replace the ones above at small sizes.
    bare = context_of(0, 2, 9);
    expect_walk(3, bare, page(1, 9, 0), "2M fill without a tag");
    expect_walk(0, bare, page(2, 1, 0), "1G fill without a tag");
    repeat (4) @(posedge clk);
    for (int index = 0; index < 4; index++) begin
      expect_bank_reads(index, bare, page(1, 9, index * 5), 0, "2M hit without a tag");
      expect_bank_reads(index, bare, page(2, index * 9, index), 0, "1G hit without a tag");
    end

    // A context with no tag reads nothing before its walk
    other = context_of(0, 2, 8);
    enables_before = sram_enables;
    lookup(0, other, page(0, 3, 3), id);
    if (!requests[id].walked || requests[id].enables_at_walk != enables_before)
      fail("lookup of an untagged context enabled SRAM");
    finish_test();
  endtask

  // Miss, walk, install and later hit for every page layout and context kind
  task automatic test_miss_install_sizes();
    ctx_t contexts[3];
    int   id;
    start_test("miss_install_sizes");
    contexts[0] = context_of(1, 3, 4);
    contexts[1] = context_of(1, 3, 4, 1'b0, 1'b1);
    contexts[2] = context_of(0, 5, 9, 1'b1, 1'b0);
    foreach (contexts[number]) begin
      for (int layout = 0; layout < 8; layout++) begin
        for (int shared = 0; shared < 2; shared++) begin
          int region;
          region = layout + 16 * shared;
          expect_walk(layout % 4, contexts[number], page(region, 4, 2 + layout), "cold");
          expect_hit((layout + 1) % 4, contexts[number], page(region, 4, 2 + layout), "same page");
          if (layout inside {1, 2, 4, 7})
            expect_hit((layout + 2) % 4, contexts[number], page(region, 4, 100), "same superpage");
          if (layout == 2)
            expect_hit((layout + 3) % 4, contexts[number], page(region, 200, 7), "same 1G page");
        end
      end
    end

    // Faults are delivered and never installed
    fault_enable = 1'b1;
    lookup(0, contexts[0], page(32, 1, 1), id);
    if (!requests[id].walked || requests[id].fill.fault.cause == FAULT_NONE)
      fail("fault answer not delivered");
    expect_walk(1, contexts[0], page(32, 1, 1), "after fault");
    lookup(2, contexts[0], page(33, 1, 0), id);
    expect_walk(3, contexts[0], page(33, 1, 0), "after superpage fault");
    finish_test();
  endtask

  // One walk answers several ports in the same cycle
  task automatic test_merged_walk();
    ctx_t ctx;
    int first;
    int second;
    int ids[$];
    int walks_before;
    start_test("merged_walk");
    ctx = context_of(1, 6, 2);
    walker_min_latency = 30;
    walker_max_latency = 30;
    first = send(0, ctx, page(0, 7, 7));
    second = send(1, ctx, page(0, 7, 7));
    wait_done(first);
    wait_done(second);
    if (requests[first].answer != requests[second].answer || requests[first].answer < 0)
      fail("two requests for one page not answered by one walk");
    if (requests[first].fill_cycle != requests[second].fill_cycle)
      fail("merged answer reached the ports in different cycles");

    for (int port = 0; port < NUM_PORTS; port++) ids.push_back(send(port, ctx, page(1, 9, 0)));
    foreach (ids[index]) wait_done(ids[index]);
    for (int index = 1; index < ids.size(); index++) begin
      if (requests[ids[index]].fill_cycle != requests[ids[0]].fill_cycle)
        fail("four-port answer reached the ports in different cycles");
    end

    // no_merge requests walk on their own even when the page is cached
    walks_before = walk_requests;
    first = send(2, ctx, page(0, 7, 7), 1'b0, 1'b1);
    second = send(3, ctx, page(0, 11, 0));
    ids.delete();
    ids.push_back(send(0, ctx, page(0, 11, 0), 1'b0, 1'b1));
    foreach (ids[index]) wait_done(ids[index]);
    wait_done(first);
    wait_done(second);
    if (!requests[first].walked) fail("no_merge request answered from the L2");
    if (requests[ids[0]].answer == requests[second].answer) fail("no_merge request shared a walk");
    if (walk_requests - walks_before != 3) fail("unexpected number of walks");
    $display("INFO merged walks: %0d", merged_walks);
    finish_test();
  endtask

  // Round-robin over four ports, demand ahead of prefetch
  task automatic test_round_robin();
    ctx_t ctx;
    int ids[$];
    int last_demand;
    int first_prefetch;
    start_test("round_robin");
    ctx = context_of(0, 1, 1);
    for (int index = 0; index < 8; index++) expect_walk(index % 4, ctx, page(0, 0, index), "fill");
    repeat (4) @(posedge clk);

    check_round_robin = 1'b1;
    for (int round = 0; round < 12; round++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        ids.push_back(send(port, ctx, page(0, 0, (round + port) % 8)));
      end
    end
    foreach (ids[index]) wait_done(ids[index]);
    check_round_robin = 1'b0;
    if (round_robin_checks < 40)
      fail($sformatf("round-robin seen in only %0d cycles", round_robin_checks));

    ids.delete();
    check_demand_first = 1'b1;
    for (int index = 0; index < 10; index++) begin
      ids.push_back(send(0, ctx, page(0, 0, index % 8), 1'b1));
      ids.push_back(send(1, ctx, page(0, 0, (index + 1) % 8)));
      ids.push_back(send(2, ctx, page(0, 0, (index + 2) % 8)));
    end
    foreach (ids[index]) wait_done(ids[index]);
    check_demand_first = 1'b0;
    last_demand = 0;
    first_prefetch = cycle;
    foreach (ids[index]) begin
      if (requests[ids[index]].prefetch) begin
        if (requests[ids[index]].accept_cycle < first_prefetch)
          first_prefetch = requests[ids[index]].accept_cycle;
      end else if (requests[ids[index]].accept_cycle > last_demand) begin
        last_demand = requests[ids[index]].accept_cycle;
      end
    end
    if (first_prefetch < requests[ids[0]].present_cycle + AGE_LIMIT)
      fail("prefetch served before the age limit");
    if (prefetches_aged == 0 || first_prefetch > last_demand)
      fail("no prefetch passed the demand requests at the age limit");
    finish_test();
  endtask

  // Context table full: tags are reused after their entries are cleared (DR-03)
  task automatic test_context_reuse();
    ctx_t ctx;
    ctx_t late;
    int   id;
    int   misses;
    int   late_id;
    start_test("context_reuse");

    for (int asid = 1; asid <= 20; asid++) begin
      expect_walk(asid % 4, context_of(1, 9, asid), page(0, 0, asid), "fill");
    end
    misses = 0;
    for (int asid = 1; asid <= 20; asid++) begin
      lookup(asid % 4, context_of(1, 9, asid), page(0, 0, asid), id);
      if (requests[id].walked) misses++;
    end
    if (misses < 4) fail($sformatf("only %0d of 20 contexts lost their entries", misses));
    $display("INFO contexts that lost entries: %0d of 20", misses);

    // A walk is in flight while sixteen other contexts take every tag
    late = context_of(1, 9, 100);
    walker_next_latency = 300;
    late_id = send(0, late, page(0, 5, 5));
    while (!requests[late_id].walked) @(posedge clk);
    for (int asid = 200; asid < 216; asid++) begin
      expect_walk(asid % 4, context_of(1, 9, asid), page(0, 1, asid), "tag taker");
    end
    wait_done(late_id);
    expect_hit(1, late, page(0, 5, 5), "late install");
    for (int asid = 200; asid < 216; asid++) begin
      ctx = context_of(1, 9, asid);
      expect_walk(asid % 4, ctx, page(0, 5, 5), "other context, same page");
    end
    finish_test();
  endtask

  // Global entries are shared by ASIDs through the superpage array, kept per ASID in
  // SRAM, and never shared across VMIDs or worlds (DR-04)
  task automatic test_global_entries();
    ctx_t own;
    ctx_t other_asid;
    ctx_t other_vmid;
    ctx_t other_world;
    int   id;
    start_test("global_entries");
    own = context_of(1, 1, 1);
    other_asid = context_of(1, 1, 2);
    other_vmid = context_of(1, 2, 1);
    other_world = context_of(0, 1, 1);
    lookup(0, own, page(16, 0, 3), id);
    if (!requests[id].fill.entry.is_global) fail("4K page not global");
    lookup(1, own, page(17, 2, 0), id);
    if (!requests[id].fill.entry.is_global) fail("2M page not global");
    expect_hit(2, own, page(16, 0, 3), "own 4K");
    expect_hit(3, own, page(17, 2, 9), "own 2M");
    expect_hit(0, other_asid, page(17, 2, 20), "other ASID 2M");
    expect_walk(1, other_asid, page(16, 0, 3), "other ASID 4K");
    expect_hit(2, other_asid, page(16, 0, 3), "other ASID 4K copy");
    expect_walk(3, other_vmid, page(16, 0, 3), "other VMID 4K");
    expect_walk(0, other_vmid, page(17, 2, 0), "other VMID 2M");
    expect_walk(1, other_world, page(16, 0, 3), "other world 4K");
    expect_walk(2, other_world, page(17, 2, 0), "other world 2M");
    finish_test();
  endtask

  // An install replaces the entry that holds its page
  task automatic test_install_replace();
    ctx_t ctx;
    int   id;
    int   enables_before;
    start_test("install_replace");
    ctx = context_of(0, 4, 4);
    expect_walk(0, ctx, page(0, 3, 9), "4K fill");
    expect_walk(1, ctx, page(1, 3, 0), "2M fill");
    expect_walk(2, ctx, page(2, 0, 0), "1G fill");

    // The tables change, and a no_merge request walks and replaces the old entry
    generation[{ctx.world, ctx.vmid}] = 1;
    enables_before = sram_enables;
    lookup(3, ctx, page(0, 3, 9), id, 1'b1);
    if (!requests[id].walked || requests[id].enables_at_walk != enables_before)
      fail("no_merge request looked up the SRAM");
    expect_hit(0, ctx, page(0, 3, 9), "replaced 4K");
    lookup(1, ctx, page(1, 3, 5), id, 1'b1);
    expect_hit(2, ctx, page(1, 3, 0), "replaced 2M");
    lookup(3, ctx, page(2, 7, 7), id, 1'b1);
    expect_hit(0, ctx, page(2, 1, 1), "replaced 1G");
    finish_test();
  endtask

  // A stale walk answer is delivered to every requester and installed nowhere
  task automatic test_stale_answer();
    ctx_t ctx;
    int   first;
    int   second;
    start_test("stale_answer");
    ctx = context_of(1, 8, 3);
    walker_min_latency = 20;
    walker_max_latency = 20;
    walker_force_stale = 1'b1;
    first = send(0, ctx, page(0, 4, 4));
    second = send(2, ctx, page(0, 4, 4));
    wait_done(first);
    wait_done(second);
    if (!requests[first].fill.stale || !requests[second].fill.stale)
      fail("stale answer delivered as fresh");
    first = send(1, ctx, page(1, 4, 0));
    wait_done(first);
    walker_force_stale = 1'b0;
    expect_walk(3, ctx, page(0, 4, 4), "after stale 4K answer");
    expect_walk(0, ctx, page(1, 4, 3), "after stale 2M answer");
    expect_hit(1, ctx, page(0, 4, 4), "after fresh answer");
    finish_test();
  endtask

  // A request that its port marked stale is stale in the L2 from its start. Nothing its walk
  // brings back is installed, and every port on that walk gets the answer as stale.
  task automatic test_port_stale();
    ctx_t ctx;
    int   marked;
    int   shared;
    start_test("port_stale");
    walker_min_latency = 20;
    walker_max_latency = 20;
    ctx = context_of(1, 9, 5);
    marked = send(0, ctx, page(6, 7, 1), 1'b0, 1'b0, 1'b1);
    wait_done(marked);
    if (!requests[marked].walked) fail("marked request did not walk");
    if (!requests[marked].fill.stale) fail("answer to a marked request delivered as fresh");
    expect_walk(1, ctx, page(6, 7, 1), "after the answer to a marked request");

    // A marked request that joins a fresh walk makes its answer stale for every port
    shared = send(2, ctx, page(6, 7, 2));
    while (!requests[shared].walked) @(posedge clk);
    marked = send(0, ctx, page(6, 7, 2), 1'b0, 1'b0, 1'b1);
    wait_done(marked);
    wait_done(shared);
    if (requests[marked].answer != requests[shared].answer)
      fail("the marked and the fresh request did not share a walk");
    else if (!requests[marked].fill.stale || !requests[shared].fill.stale)
      fail("shared walk of a marked request delivered as fresh");
    expect_walk(3, ctx, page(6, 7, 2), "after a shared walk with a marked request");

    // The walk of a marked request starts stale, so a fresh request walks on its own
    marked = send(0, ctx, page(6, 7, 4), 1'b0, 1'b0, 1'b1);
    while (!requests[marked].walked) @(posedge clk);
    if (!requests[marked].walk_stale) fail("walk request of a marked request sent fresh");
    shared = send(2, ctx, page(6, 7, 4));
    wait_done(marked);
    wait_done(shared);
    if (requests[marked].answer == requests[shared].answer)
      fail("a fresh request joined the walk of a marked request");
    if (!requests[marked].fill.stale) fail("answer to a marked request delivered as fresh");
    if (requests[shared].fill.stale) fail("fresh walk beside a marked one delivered as stale");
    expect_hit(3, ctx, page(6, 7, 4), "after the fresh walk beside a marked one");

    expect_walk(1, ctx, page(6, 7, 3), "fresh request");
    marked = send(2, ctx, page(6, 7, 3), 1'b0, 1'b0, 1'b1);
    wait_done(marked);
    if (requests[marked].walked) fail("marked request did not hit");
    if (!requests[marked].fill.stale) fail("hit of a marked request delivered as fresh");
    finish_test();
  endtask

  // A lookup made stale while its walk request waits in the miss queue may carry an old
  // descriptor set, so the request goes to the walker marked stale
  task automatic test_walk_request_stale();
    ctx_t ctx;
    int   id;
    start_test("walk_request_stale");
    walker_ready_percent = 0;
    ctx = context_of(0, 10, 6);
    id = send(1, ctx, page(7, 2, 1));
    while (!requests[id].accepted) @(posedge clk);
    repeat (6) @(posedge clk);
    apply(CMD_INV_STREAM, 1'b0, '0, '0, '0);
    walker_ready_percent = 100;
    wait_done(id);
    if (!requests[id].walked) fail("request did not walk");
    else if (!requests[id].walk_stale) fail("walk request of a stale lookup sent fresh");
    if (!requests[id].fill.stale) fail("answer to a stale lookup delivered as fresh");
    expect_walk(2, ctx, page(7, 2, 1), "after the walk of a stale lookup");
    finish_test();
  endtask

  // An address invalidation in a splintered context clears the whole context (DR-16)
  task automatic test_splinter_invalidate();
    ctx_t split;
    ctx_t plain;
    ctx_t neighbour;
    bit   fits;
    start_test("splinter_invalidate");
    fits = sizes_hold(3, 2);
    split = context_of(1, 3, 1);
    plain = context_of(1, 3, 2);
    neighbour = context_of(1, 3, 3);
    for (int index = 0; index < 4; index++) begin
      expect_walk(index, split, page(3, index, 5 * index), "splinter fill");
    end
    expect_walk(0, split, page(4, 0, 0), "2M splinter fill");
    expect_walk(1, split, page(4, 1, 0), "2M splinter fill");
    for (int index = 0; index < 3; index++) expect_walk(index, plain, page(0, 1, index), "fill");
    expect_walk(3, neighbour, page(3, 0, 5), "neighbour fill");

    apply(CMD_INV_S1_ADDR, 1'b1, 3, 1, page(3, 7, 100));
    wait_not_busy();
    for (int index = 0; index < 4; index++) begin
      expect_walk(index, split, page(3, index, 5 * index), "splinter after invalidation");
    end
    for (int index = 0; index < 3; index++)
      expect_kept(fits, index, plain, page(0, 1, index), "plain");
    expect_kept(fits, 3, neighbour, page(3, 0, 5), "neighbour");

    apply(CMD_INV_S1_ADDR, 1'b1, 3, 1, page(4, 3, 7));
    wait_not_busy();
    expect_walk(0, split, page(4, 0, 9), "2M splinter after invalidation");
    expect_walk(1, split, page(4, 1, 9), "2M splinter after invalidation");

    apply(CMD_INV_S1_ADDR, 1'b1, 3, 2, page(0, 1, 0));
    wait_not_busy();
    expect_walk(0, plain, page(0, 1, 0), "plain page invalidated");
    expect_kept(fits, 1, plain, page(0, 1, 1), "plain neighbour kept");
    expect_kept(fits, 2, plain, page(0, 1, 2), "plain neighbour kept");
    finish_test();
  endtask

  // Lookups that start before the set is cleared are stale and install nothing
  task automatic test_invalidate_window();
    ctx_t ctx;
    ctx_t busy_ctx;
    int ids[$];
    int id;
    int start;
    int busy_cycles;
    start_test("invalidate_window");
    ctx = context_of(0, 2, 2);
    busy_ctx = context_of(1, 2, 2);
    expect_walk(0, ctx, page(0, 2, 2), "fill");
    for (int port = 1; port < NUM_PORTS; port++)
      expect_walk(port, busy_ctx, page(0, 6, port), "fill");
    for (int round = 0; round < 30; round++) begin
      for (int port = 1; port < NUM_PORTS; port++)
      ids.push_back(send(port, busy_ctx, page(0, 6, port)));
    end
    repeat (6) @(posedge clk);

    start = cycle;
    apply(CMD_INV_S1_ADDR, 1'b0, 2, 2, page(0, 2, 2));
    id = send(0, ctx, page(0, 2, 2));
    busy_cycles = 0;
    do begin
      @(negedge clk);
      if (inv_if.busy) busy_cycles++;
    end while (inv_if.busy || cycle <= start + 3);
    wait_done(id);
    if (!requests[id].in_window) fail("lookup did not start inside the invalidation window");
    if (!requests[id].fill.stale) fail("lookup inside the window not stale");
    if (busy_cycles > WINDOW_BOUND) fail($sformatf("set read waited %0d cycles", busy_cycles));
    $display("MEASURE tb_l2tlb address_invalidation_busy %0d cycles under demand traffic",
             busy_cycles);
    $display("INFO window lookup %s", requests[id].walked ? "walked" : "hit the old entry");
    foreach (ids[index]) wait_done(ids[index]);
    expect_walk(0, ctx, page(0, 2, 2), "after the set was cleared");
    expect_hit(1, ctx, page(0, 2, 2), "after a fresh fill");

    // A window lookup that walks installs nothing
    walker_min_latency = 5;
    walker_max_latency = 5;
    apply(CMD_INV_S1_ADDR, 1'b0, 2, 2, page(0, 9, 9));
    id = send(2, ctx, page(0, 12, 12));
    wait_done(id);
    if (requests[id].in_window) begin
      if (!requests[id].fill.stale) fail("walked lookup inside the window not stale");
      expect_walk(3, ctx, page(0, 12, 12), "after a window walk");
    end else begin
      fail("second lookup did not start inside the window");
    end
    finish_test();
  endtask

  // Every invalidation scope clears what it names and keeps the rest
  task automatic test_invalidate_scopes();
    ctx_t contexts[8];
    cmd_op_e ops[8];
    int id;
    bit fits;
    start_test("invalidate_scopes");
    fits = sizes_hold(8, 16);
    for (int index = 0; index < 8; index++) begin
      contexts[index] = context_of(index[2], 1 + index[1], 1 + index[0]);
    end
    ops = '{
        CMD_INV_S1_ADDR,
        CMD_INV_S1_ADDR_VMID,
        CMD_INV_ASID,
        CMD_INV_VMID,
        CMD_INV_S2_ADDR,
        CMD_INV_WORLD,
        CMD_INV_STREAM,
        CMD_INV_ALL
    };
    foreach (ops[number]) begin
      int busy_seen;
      foreach (contexts[index]) begin
        lookup(index % 4, contexts[index], page(0, 0, 4 * index), id);
        lookup(index % 4, contexts[index], page(0, 0, 4 * index + 1), id);
        lookup(index % 4, contexts[index], page(16, 0, 4 * index + 2), id);
        lookup(index % 4, contexts[index], page(1, 1, 0), id);
        lookup(index % 4, contexts[index], page(17, 2, 0), id);
      end
      repeat (4) @(posedge clk);
      busy_seen = 0;
      apply(ops[number], 1'b1, 1, 1, ops[number] == CMD_INV_S1_ADDR ? page(16, 0, 4 * 5 + 2) : page(
            0, 0, 4 * 5));
      do begin
        @(negedge clk);
        if (inv_if.busy) busy_seen++;
      end while (inv_if.busy);
      if (busy_seen > 0 && !(ops[number] inside {CMD_INV_S1_ADDR, CMD_INV_S1_ADDR_VMID}))
        fail($sformatf("%s left busy high", ops[number].name()));
      foreach (contexts[index]) begin
        logic [VPN_WIDTH-1:0] pages[5];
        pages = '{
            page(0, 0, 4 * index),
            page(0, 0, 4 * index + 1),
            page(16, 0, 4 * index + 2),
            page(1, 1, 0),
            page(17, 2, 0)
        };
        foreach (pages[slot]) begin
          if (model_holds(contexts[index], pages[slot]))
            expect_kept(fits, index % 4, contexts[index], pages[slot], ops[number].name());
          else if (model_may_hold(contexts[index], pages[slot]))
            lookup(index % 4, contexts[index], pages[slot], id);
          else expect_walk(index % 4, contexts[index], pages[slot], ops[number].name());
        end
      end
    end

    finish_test();
  endtask

  // Random traffic over the given contexts, optionally with a reset in the middle of it
  function automatic void default_contexts();
    traffic_contexts.delete();
    traffic_contexts.push_back(context_of(0, 1, 1));
    traffic_contexts.push_back(context_of(0, 1, 2));
    traffic_contexts.push_back(context_of(1, 1, 1));
    traffic_contexts.push_back(context_of(1, 2, 1));
    traffic_contexts.push_back(context_of(1, 2, 3, 1'b0, 1'b1));
    traffic_contexts.push_back(context_of(0, 3, 1, 1'b1, 1'b0));
  endfunction

  task automatic random_traffic(int cycles, int reset_at);
    ctx_t contexts[$];
    contexts = traffic_contexts;
    for (int step = 0; step < cycles; step++) begin
      @(posedge clk);
      inv_apply <= 1'b0;
      inv_tables_changed <= 1'b0;
      if (step == reset_at) begin
        int first;
        int presented[$];
        int gap;
        bit served;
        gap = port_gap_percent;
        port_gap_percent = 0;
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        for (int port = 0; port < NUM_PORTS; port++) begin
          foreach (port_queue[port][index]) requests[port_queue[port][index]].dropped = 1'b1;
          port_queue[port].delete();
        end
        first = send(0, contexts[0], page(0, 0, 0));
        @(posedge clk);
        #1;
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (driving[port] >= 0) presented.push_back(driving[port]);
        end
        port_gap_percent = gap;
        rst_n <= 1'b1;
        @(posedge clk);
        #1;
        served = 1'b0;
        foreach (presented[index]) begin
          if (requests[presented[index]].accepted
              && requests[presented[index]].accept_cycle == cycle - 1) begin
            served = 1'b1;
          end
        end
        if (!served) fail("no request accepted in the first cycle after reset");
        wait_done(first);
        if (!requests[first].walked) fail("L2 hit after reset");
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_queue[port].size() < 3 && $urandom_range(99) < 50) begin
          int number;
          int region;
          number = $urandom_range(contexts.size() - 1);
          region = $urandom_range(7) + 16 * $urandom_range(1) + 32 * ($urandom_range(15) == 0);
          void'(send(
              port,
              contexts[number],
              page(
                  region, $urandom_range(1), $urandom_range(7)
              ),
              $urandom_range(
                  9
              ) == 0,
              $urandom_range(
                  29) == 0
          ));
        end
      end
      if ($urandom_range(999) < invalidate_per_mille) begin
        inv_cmd_t command;
        int number;
        number = $urandom_range(contexts.size() - 1);
        command = '0;
        command.op = cmd_op_e'($urandom_range(8, 1));
        command.world = contexts[number].world;
        command.vmid = contexts[number].vmid;
        command.asid = contexts[number].asid;
        command.vpn =
            page($urandom_range(7) + 16 * $urandom_range(1), $urandom_range(1), $urandom_range(7));
        inv_tables_changed <= command.op inside {CMD_INV_S2_ADDR, CMD_INV_VMID, CMD_INV_WORLD,
                                                 CMD_INV_ALL}
            && $urandom_range(
            1
        ) == 1;
        inv_apply <= 1'b1;
        inv_cmd <= command;
      end
      if ($urandom_range(399) == 0 && !epoch_watch) begin
        inv_epoch <= !inv_epoch;
        epoch_flip_cycle = cycle + 1;
        epoch_watch = 1'b1;
      end
    end
    @(posedge clk);
    inv_apply <= 1'b0;
  endtask

  task automatic test_reset_traffic();
    start_test("reset_traffic");
    walker_min_latency = 1;
    walker_max_latency = 40;
    walker_ready_percent = 70;
    port_gap_percent = 20;
    default_contexts();
    random_traffic(4000, 2000);
    drain();
    if (!idle) fail("not idle after reset and drain");
    finish_test();
  endtask

  task automatic test_random();
    start_test("random");
    walker_min_latency = 1;
    walker_max_latency = 60;
    walker_ready_percent = 70;
    walker_stale_percent = 3;
    fault_enable = 1'b1;
    port_gap_percent = 30;
    default_contexts();
    random_traffic(30000, -1);
    drain();
    $display(
        "INFO random: %0d requests, %0d hits, %0d walks, %0d merged, %0d stale fills, %0d SRAM enables",
        request_count, hit_fills, walk_requests, merged_walks, stale_fills, sram_enables);
    // Smaller tables hold fewer of the pages, so fewer requests hit and merge
    if (sizes_hold(16, 64)) begin
      if (hit_fills < 1000 || merged_walks < 10 || stale_fills < 10)
        fail("random traffic reached too few hits, merges or stale answers");
    end else if (hit_fills < 20 || merged_walks < 1 || stale_fills < 10) begin
      fail("random traffic reached too few hits, merges or stale answers");
    end
    finish_test();
  endtask

  // More contexts than tags under concurrent traffic, so tags are reused while other
  // lookups are in flight
  task automatic test_context_thrash();
    start_test("context_thrash");
    walker_min_latency = 1;
    walker_max_latency = 8;
    traffic_contexts.delete();
    for (int index = 0; index < 40; index++) begin
      traffic_contexts.push_back(context_of(1'(index % 2), 1 + index % 3, 1 + index));
    end
    invalidate_per_mille = 1;
    random_traffic(20000, -1);
    drain();
    $display("INFO context_thrash: %0d requests, %0d hits, %0d walks", request_count, hit_fills,
             walk_requests);
    if (hit_fills < (sizes_hold(16, 64) ? 1000 : 20)) fail("context thrash reached too few hits");
    finish_test();
  endtask

  // Hit traffic: one page per port from first_port up, of the port's context in turn
  task automatic fill_traffic(ctx_t contexts[$], int first_port);
    for (int port = first_port; port < NUM_PORTS; port++) begin
      expect_walk(port, contexts[port%contexts.size()], page(0, 20, port), "traffic fill");
    end
  endtask

  function automatic void queue_traffic(ctx_t contexts[$], int first_port, int rounds,
                                        ref int ids[$]);
    for (int round = 0; round < rounds; round++) begin
      for (int port = first_port; port < NUM_PORTS; port++) begin
        ids.push_back(send(port, contexts[port%contexts.size()], page(0, 20, port)));
      end
    end
  endfunction

  // Waits for every request of the list and gives the last cycle that one was accepted
  task automatic wait_all(int ids[$], output int last_accept);
    last_accept = 0;
    foreach (ids[index]) begin
      wait_done(ids[index]);
      if (requests[ids[index]].accept_cycle > last_accept)
        last_accept = requests[ids[index]].accept_cycle;
    end
  endtask

  // An address invalidation read and a walk install, each waiting behind demand lookups on
  // all four ports, must still get the pipeline while the lookups continue
  task automatic test_age_limit();
    ctx_t traffic;
    ctx_t cleared;
    ctx_t walked;
    int ids[$];
    int miss;
    int start;
    int busy_cycles;
    int lean_cycles;
    int last_accept;
    start_test("age_limit");
    traffic = context_of(1, 4, 4);
    cleared = context_of(0, 5, 5);
    walked  = context_of(1, 6, 6);
    fill_traffic('{traffic}, 0);
    expect_walk(0, cleared, page(0, 21, 0), "fill of the invalidated page");
    repeat (4) @(posedge clk);

    walker_next_latency = 30;
    miss = send(0, walked, page(0, 22, 1));
    queue_traffic('{traffic}, 0, 60, ids);
    repeat (8) @(posedge clk);

    // Set read under full demand traffic
    start = cycle;
    apply(CMD_INV_S1_ADDR, 1'b0, 5, 5, page(0, 21, 0));
    busy_cycles = 0;
    lean_cycles = 0;
    do begin
      @(negedge clk);
      if (inv_if.busy) begin
        busy_cycles++;
        if (drive_valid == '0) lean_cycles++;
      end
    end while (inv_if.busy || cycle <= start + 3);
    if (busy_cycles > WINDOW_BOUND) fail($sformatf("set read waited %0d cycles", busy_cycles));
    if (lean_cycles > 0) fail($sformatf("%0d busy cycles without a lookup presented", lean_cycles));

    // Install under the same traffic
    wait_done(miss);
    wait_all(ids, last_accept);
    foreach (ids[index]) if (requests[ids[index]].walked) fail("traffic lookup missed");
    if (!requests[miss].walked) fail("miss did not walk");
    if (requests[miss].fill_cycle >= last_accept) fail("install waited for the traffic to end");
    $display("INFO age_limit: set read busy %0d cycles, walk answer to fill %0d cycles",
             busy_cycles, requests[miss].fill_cycle - answers[requests[miss].answer].accept_cycle);

    expect_walk(1, cleared, page(0, 21, 0), "invalidated page");
    expect_hit(2, walked, page(0, 22, 1), "page installed under traffic");
    finish_test();
  endtask

  // A global 4 KiB page read through two ASIDs has a copy under each context's tag. An ASID
  // command or an address command of either ASID must clear both copies.
  task automatic test_asid_global();
    ctx_t first;
    ctx_t second;
    cmd_op_e ops[2];
    logic [VPN_WIDTH-1:0] pages[2];
    start_test("asid_global");
    ops = '{CMD_INV_ASID, CMD_INV_S1_ADDR};
    for (int world = 0; world < NUM_WORLDS; world++) begin
      first  = context_of(1'(world), 4, 10);
      second = context_of(1'(world), 4, 11);
      foreach (ops[number]) begin
        pages = '{page(16, number, 7), page(19, number, 7)};
        foreach (pages[slot]) begin
          string what;
          what =
              $sformatf("%s of ASID 11, world %0d, vpn %h", ops[number].name(), world, pages[slot]);
          expect_walk(0, first, pages[slot], "first ASID");
          expect_walk(0, second, pages[slot], "second ASID");
          expect_hit(0, first, pages[slot], "first ASID again");
          inv_tables_changed <= 1'b1;
          apply(ops[number], 1'(world), 4, 11, pages[slot]);
          inv_tables_changed <= 1'b0;
          wait_not_busy();
          expect_walk(0, first, pages[slot], what);
          expect_walk(0, second, pages[slot], what);
        end
      end
    end
    finish_test();
  endtask

  // With two context tags, lookups of two contexts take turns in the match stage, which
  // carries one tag. A walk answer of a third context takes the other and must install
  // while the lookups go on.
  task automatic test_tag_pressure();
    ctx_t contexts[$];
    ctx_t walked;
    int ids[$];
    int miss;
    int last_accept;
    start_test("tag_pressure");
    contexts = '{context_of(0, 3, 0, 1'b0, 1'b1), context_of(1, 3, 0, 1'b0, 1'b1)};
    walked = context_of(0, 5, 0, 1'b0, 1'b1);
    watch_ctx = walked;
    fill_traffic(contexts, 0);
    repeat (4) @(posedge clk);

    walker_next_latency = 30;
    miss = send(0, walked, page(0, 31, 1));
    queue_traffic(contexts, 0, 60, ids);
    wait_done(miss);
    wait_all(ids, last_accept);
    if (!requests[miss].walked) fail("miss did not walk");
    if (requests[miss].fill_cycle >= last_accept) fail("install waited for the traffic to end");
    if (watch_write_cycle < 0 || watch_write_cycle >= last_accept)
      fail("page not written to SRAM while the traffic went on");
    $display("INFO tag_pressure: walk answer to fill %0d cycles",
             requests[miss].fill_cycle - answers[requests[miss].answer].accept_cycle);
    expect_kept(sizes_hold(3, 0), 1, walked, page(0, 31, 1), "page installed under traffic");
    finish_test();
  endtask

  // A prefetch lookup waits behind demand lookups on the other three ports for at most the
  // arbiter's bound
  task automatic test_prefetch_age();
    ctx_t traffic;
    ctx_t prefetched;
    int ids[$];
    int prefetch;
    int last_accept;
    int waited;
    start_test("prefetch_age");
    traffic = context_of(1, 4, 4);
    prefetched = context_of(1, 3, 3);
    fill_traffic('{traffic}, 1);
    repeat (4) @(posedge clk);

    check_demand_first = 1'b1;
    queue_traffic('{traffic}, 1, 80, ids);
    repeat (10) @(posedge clk);
    prefetch = send(0, prefetched, page(0, 23, 1), 1'b1);
    wait_done(prefetch);
    wait_all(ids, last_accept);
    check_demand_first = 1'b0;
    waited = requests[prefetch].accept_cycle - requests[prefetch].present_cycle;
    $display("MEASURE tb_l2tlb prefetch_wait_under_demand %0d cycles bound %0d", waited,
             PREFETCH_BOUND);
    if (requests[prefetch].accept_cycle >= last_accept)
      fail("prefetch waited for the demand traffic to end");
    if (waited >= PREFETCH_BOUND) fail($sformatf("prefetch waited %0d cycles", waited));
    finish_test();
  endtask

  // An address invalidation applied in a cycle without a lookup starts its set read while
  // demand lookups on all four ports begin the cycle after. The read waits for the age limit
  // and then passes them.
  task automatic test_inv_aged();
    ctx_t traffic;
    ctx_t cleared;
    int ids[$];
    int busy_cycles;
    start_test("inv_aged");
    traffic = context_of(1, 4, 4);
    cleared = context_of(0, 5, 5);
    fill_traffic('{traffic}, 0);
    for (int offset = 0; offset < 4; offset++) begin
      expect_walk(0, cleared, page(0, 21, offset), "fill of the invalidated page");
      repeat (4) @(posedge clk);
      present_from = cycle + 2 + offset;
      queue_traffic('{traffic}, 0, 10, ids);
      apply(CMD_INV_S1_ADDR, 1'b0, 5, 5, page(0, 21, offset));
      busy_cycles = 0;
      do begin
        @(negedge clk);
        if (inv_if.busy) busy_cycles++;
      end while (inv_if.busy);
      if (busy_cycles > WINDOW_BOUND) fail($sformatf("set read waited %0d cycles", busy_cycles));
      drain();
      present_from = 0;
      expect_walk(1, cleared, page(0, 21, offset), "invalidated page");
    end
    $display("INFO inv_aged: %0d set reads granted over demand lookups", inv_aged_grants);
    if (inv_aged_grants == 0) fail("no set read passed a waiting demand lookup");
    finish_test();
  endtask

  // Hits of the given pages on one port, the first presented in a known cycle and the next
  // as soon as the port may, with applies of a command from offset first to offset last
  // relative to it, one in every every cycles. Gives the cycles from the first presentation to
  // the last fill.
  task automatic timed_hits(int port, ctx_t ctx, logic [VPN_WIDTH-1:0] vpns[$], inv_cmd_t command,
                            int first, int last, int every, output int latency);
    int ids[$];
    int start;
    @(negedge clk);
    start = cycle + 8;
    present_from = start;
    fork
      begin
        while (cycle <= start + last + 1) begin
          inv_apply <= cycle >= start + first && cycle <= start + last &&
              (cycle - start - first) % every == 0;
          inv_cmd <= command;
          @(negedge clk);
        end
        inv_apply <= 1'b0;
      end
      begin
        foreach (vpns[index]) ids.push_back(send(port, ctx, vpns[index]));
        foreach (ids[index]) wait_done(ids[index]);
      end
    join
    present_from = 0;
    wait_not_busy();
    if (requests[ids[0]].present_cycle != start)
      fail($sformatf(
           "request presented in cycle %0d, planned for %0d", requests[ids[0]].present_cycle, start
           ));
    latency = 0;
    foreach (ids[index]) begin
      if (requests[ids[index]].walked)
        fail($sformatf("expected an L2 hit on vpn %h", requests[ids[index]].vpn));
      if (requests[ids[index]].fill_cycle - start > latency)
        latency = requests[ids[index]].fill_cycle - start;
    end
  endtask

  function automatic inv_cmd_t command_of(cmd_op_e op, logic world, logic [VPN_WIDTH-1:0] vpn);
    command_of = '0;
    command_of.op = op;
    command_of.world = world;
    command_of.vpn = vpn;
  endfunction

  // One apply, or two applies two cycles apart, at each offset around the request. No apply
  // may add a cycle to the hit, and every downstream cycle is checked against the budget.
  task automatic sweep_applies(int number, string name, ctx_t ctx, logic [VPN_WIDTH-1:0] vpns[$],
                               inv_cmd_t command, int applies, int alone, inout int worst);
    string line;
    string what;
    int latency;
    line = "";
    what = $sformatf("%0d %s apply%s", applies, command.op.name(),
                     applies > 1 ? "s two cycles apart" : "");
    for (int offset = -4; offset <= HIT_LATENCY + 1; offset++) begin
      timed_hits(number, ctx, vpns, command, offset, offset + 2 * (applies - 1), 2, latency);
      line = {line, $sformatf(" %0d", REQUEST_CYCLE + latency + 1)};
      if (latency > worst) worst = latency;
      if (latency != alone)
        fail($sformatf(
             "%s with %s from offset %0d took %0d cycles, alone %0d",
             name,
             what,
             offset,
             latency,
             alone
             ));
      if (REQUEST_CYCLE + latency + 1 > DOWNSTREAM_BUDGET)
        fail($sformatf(
             "%s with %s from offset %0d: downstream VALID in cycle %0d",
             name,
             what,
             offset,
             REQUEST_CYCLE + latency + 1
             ));
    end
    $display("INFO apply_hit_latency %s, %s from offsets -4 to %0d: downstream cycle%s", name,
             what, HIT_LATENCY + 1, line);
  endtask

  // Hit latency with invalidation traffic, counted as the budget counts it: the request is
  // first seen in cycle 2 and downstream VALID follows the fill by one cycle. Superpage clears
  // run on comparators of their own in the cycle after the apply, so no apply holds a lookup
  // back. A superpage hit, a 4 KiB hit and the second of two requests of one port (a read and
  // a write that miss together) must take exactly as long as alone under one apply at any
  // offset, two applies two cycles apart at any offset, applies in every other cycle and
  // applies in every cycle, of a command that clears nothing in the L2 and of one that clears.
  task automatic test_apply_hit_latency();
    ctx_t ctx;
    logic [VPN_WIDTH-1:0] cases[3][$];
    string names[3] = '{"superpage_hit", "4k_hit", "second_of_two_hits"};
    inv_cmd_t commands[3];
    int alone[3] = '{HIT_LATENCY, HIT_LATENCY, HIT_LATENCY + 1};
    int worst;
    int latency;
    int burst;
    int phase;
    start_test("apply_hit_latency");
    ctx = context_of(0, 3, 9);
    cases[0].push_back(page(1, 6, 0));
    cases[1].push_back(page(0, 4, 4));
    cases[2].push_back(page(1, 6, 0));
    cases[2].push_back(page(0, 4, 4));
    expect_walk(0, ctx, page(1, 6, 0), "2M fill");
    expect_walk(0, ctx, page(0, 4, 4), "4K fill");

    // Address command of another page of the world, which also starts a set read, a stream
    // command and a flush of the other world
    commands[0] = command_of(CMD_INV_S1_ADDR, 1'b0, page(0, 4, 100));
    commands[1] = command_of(CMD_INV_STREAM, 1'b0, '0);
    commands[2] = command_of(CMD_INV_WORLD, 1'b1, '0);

    foreach (cases[number]) begin
      timed_hits(number, ctx, cases[number], commands[0], -100, -100, 1, latency);
      if (latency != alone[number])
        fail($sformatf(
             "%s alone took %0d cycles, expected %0d", names[number], latency, alone[number]));
      worst = latency;
      foreach (commands[kind]) begin
        sweep_applies(number, names[number], ctx, cases[number], commands[kind], 1, alone[number],
                      worst);
      end
      $display("MEASURE tb_l2tlb %s_one_apply downstream cycle %0d target %0d", names[number],
               REQUEST_CYCLE + worst + 1, DOWNSTREAM_BUDGET);

      // Two applies two cycles apart
      worst = alone[number];
      foreach (commands[kind]) begin
        sweep_applies(number, names[number], ctx, cases[number], commands[kind], 2, alone[number],
                      worst);
      end
      $display("MEASURE tb_l2tlb %s_two_applies downstream cycle %0d target %0d", names[number],
               REQUEST_CYCLE + worst + 1, DOWNSTREAM_BUDGET);

      // Applies in every other cycle, in both phases against the request
      worst = 0;
      for (phase = 0; phase < 2; phase++) begin
        timed_hits(number, ctx, cases[number], commands[2], -6 + phase, 20, 2, latency);
        if (latency > worst) worst = latency;
        if (latency != alone[number])
          fail($sformatf(
               "%s with applies in every other cycle from offset %0d took %0d cycles",
               names[number],
               -6 + phase,
               latency
               ));
        if (REQUEST_CYCLE + latency + 1 > DOWNSTREAM_BUDGET)
          fail($sformatf(
               "%s with applies in every other cycle from offset %0d: downstream VALID in cycle %0d",
               names[number],
               -6 + phase,
               REQUEST_CYCLE + latency + 1
               ));
      end
      $display("MEASURE tb_l2tlb %s_apply_every_2nd_cycle downstream cycle %0d target %0d",
               names[number], REQUEST_CYCLE + worst + 1, DOWNSTREAM_BUDGET);

      // Applies in every cycle, of a command without anything to clear in the L2 and of one
      // that clears
      burst = 200;
      timed_hits(number, ctx, cases[number], commands[1], -6, burst, 1, latency);
      $display("MEASURE tb_l2tlb %s_stream_apply_every_cycle_%0d downstream cycle %0d target %0d",
               names[number], burst, REQUEST_CYCLE + latency + 1, DOWNSTREAM_BUDGET);
      if (latency != alone[number])
        fail($sformatf(
             "%s under %0d cycles of stream applies took %0d cycles", names[number], burst, latency
             ));
      if (REQUEST_CYCLE + latency + 1 > DOWNSTREAM_BUDGET)
        fail($sformatf(
             "%s under %0d cycles of stream applies: downstream VALID in cycle %0d",
             names[number],
             burst,
             REQUEST_CYCLE + latency + 1
             ));
      timed_hits(number, ctx, cases[number], commands[2], -6, burst, 1, latency);
      $display("MEASURE tb_l2tlb %s_apply_every_cycle_%0d downstream cycle %0d target %0d",
               names[number], burst, REQUEST_CYCLE + latency + 1, DOWNSTREAM_BUDGET);
      if (latency != alone[number])
        fail(
            $sformatf(
            "%s under %0d cycles of clearing applies took %0d cycles", names[number], burst, latency
            ));
    end
    finish_test();
  endtask

  // A walk counts in the epoch of its start. A lookup that waits for the walker across an
  // epoch bump keeps the old epoch pending until the walker takes it, and the L2 then lets
  // that epoch go while the walk runs.
  task automatic test_walk_epoch();
    ctx_t ctx;
    int   id;
    int   taken;
    start_test("walk_epoch");
    walker_ready_percent = 0;
    ctx = context_of(1, 11, 7);
    id = send(0, ctx, page(8, 1, 1));
    while (!requests[id].accepted) @(posedge clk);
    inv_epoch <= 1'b1;
    repeat (20) @(posedge clk);
    if (!inv_if.pending[0]) fail("lookup waiting for the walker left its epoch");

    walker_next_latency  = 400;
    walker_ready_percent = 100;
    while (!requests[id].walked) @(posedge clk);
    taken = cycle;
    repeat (2) @(posedge clk);
    while (!walk_rsp_valid) begin
      if (inv_if.pending[0]) begin
        fail($sformatf("old epoch still pending %0d cycles into the walk", cycle - taken));
        break;
      end
      @(posedge clk);
    end
    wait_done(id);
    if (!requests[id].walked) fail("request did not walk");
    finish_test();
  endtask

  // Run
  initial begin
    string only;
    rst_n = 1'b0;
    inv_apply = 1'b0;
    inv_cmd = '0;
    inv_epoch = 1'b0;
    inv_tables_changed = 1'b0;
    drive_valid = '0;
    walk_req_ready = 1'b0;
    walk_rsp_valid = 1'b0;
    walk_rsp = '0;
    test_running = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      driving[port] = -1;
      for (int tag = 0; tag < PEND_TAGS; tag++) tag_owner[port][tag] = -1;
    end
    if (!$value$plusargs("TEST=%s", only)) only = "";
    assertion_errors = 0;
`ifdef VERILATOR
    $c("Verilated::threadContextp()->errorLimit(1000000);");
`endif

    if (only == "" || only == "hit_latency") test_hit_latency();
    if (only == "" || only == "superpage_sram_read") test_superpage_sram_read();
    if (only == "" || only == "miss_install_sizes") test_miss_install_sizes();
    if (only == "" || only == "merged_walk") test_merged_walk();
    if (only == "" || only == "round_robin") test_round_robin();
    if (only == "" || only == "context_reuse") test_context_reuse();
    if (only == "" || only == "global_entries") test_global_entries();
    if (only == "" || only == "install_replace") test_install_replace();
    if (only == "" || only == "stale_answer") test_stale_answer();
    if (only == "" || only == "port_stale") test_port_stale();
    if (only == "" || only == "walk_request_stale") test_walk_request_stale();
    if (only == "" || only == "splinter_invalidate") test_splinter_invalidate();
    if (only == "" || only == "invalidate_window") test_invalidate_window();
    if (only == "" || only == "invalidate_scopes") test_invalidate_scopes();
    if (only == "" || only == "context_thrash") test_context_thrash();
    if (only == "" || only == "reset_traffic") test_reset_traffic();
    if (only == "" || only == "random") test_random();
    if (only == "" || only == "age_limit") test_age_limit();
    if (only == "" || only == "walk_epoch") test_walk_epoch();
    if (only == "" || only == "apply_hit_latency") test_apply_hit_latency();
    if (only == "" || only == "asid_global") test_asid_global();
    if (only == "" || only == "tag_pressure") test_tag_pressure();
    if (only == "" || only == "prefetch_age") test_prefetch_age();
    if (only == "" || only == "inv_aged") test_inv_aged();
    $finish;
  end
endmodule
