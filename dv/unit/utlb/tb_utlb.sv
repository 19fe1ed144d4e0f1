// Unit testbench of one client port, with stand-ins for kt_ctx, the L2 and both AXI sides

// Stimulus arithmetic mixes int loop counters with page numbers on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// Behavioural stand-ins update their state with blocking assignments at the clock edges
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
// Class fields and struct arguments are read in part, which this lint cannot follow
/* verilator lint_off UNUSEDSIGNAL */
module tb_utlb;
  import kt_pkg::*;

  localparam int PORT_UNDER_TEST = 2;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int NUM_IDS = 16;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // The L2 answers a hit 2 cycles after it takes the request, and a walk answer can come
  // as soon, so the stand-in never answers sooner. The port registers the miss request in
  // cycle 1, the L2 takes it in cycle 2 when ready, and the answer goes downstream one
  // cycle after the fill.
  localparam int L2_ANSWER_MIN = 2;
  localparam int MISS_CYCLES = 3;

  logic clk;
  logic rst_n;
  logic idle;
  int unsigned cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #1 clk = ~clk;
  end
  always @(posedge clk) cycle <= cycle + 1;

  kt_axi_if #(
      .ADDR_WIDTH(VA_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .ID_WIDTH  (ID_WIDTH),
      .USER_WIDTH(USER_WIDTH)
  ) client ();

  kt_axi_if #(
      .ADDR_WIDTH(PA_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .ID_WIDTH  (ID_WIDTH),
      .USER_WIDTH(USER_WIDTH)
  ) down ();

  kt_ctx_if ctx ();
  kt_l2_req_if l2 ();
  kt_cfg_if cfg ();
  kt_inv_if inv ();
  kt_fault_if fault ();

  kt_utlb #(
      .PORT(PORT_UNDER_TEST)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .client(client),
      .down(down),
      .ctx(ctx),
      .l2(l2),
      .cfg(cfg),
      .inv(inv),
      .fault(fault),
      .idle(idle)
  );

  // ---------------------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------------------

  string test_name;
  bit test_failed;
  string fail_reason;
  int fail_count;

  function automatic void fail(string reason);
    if (!test_failed) fail_reason = reason;
    test_failed = 1'b1;
    fail_count++;
    if (fail_count <= 10) $display("[%0d] %s: %s", cycle, test_name, reason);
  endfunction

  // Knobs, in percent or cycles
  int client_rate;
  int w_rate;
  int r_ready_rate;
  int b_ready_rate;
  int down_ar_rate;
  int down_aw_rate;
  int down_w_rate;
  int resp_latency_min;
  int resp_latency_max;
  bit r_interleave;
  int l2_ready_rate;
  int l2_latency_min;
  int l2_latency_max;
  int l2_prefetch_latency;
  int l2_stale_rate;
  int l2_outstanding_limit;
  int l2_ready_from;
  int ctx_ready_rate;
  int ctx_latency;
  bit [VPN_WIDTH-1:0] slow_vpn[$];
  int slow_latency;

  task automatic set_default_knobs();
    client_rate = 100;
    w_rate = 100;
    r_ready_rate = 100;
    b_ready_rate = 100;
    down_ar_rate = 100;
    down_aw_rate = 100;
    down_w_rate = 100;
    resp_latency_min = 2;
    resp_latency_max = 2;
    r_interleave = 1'b0;
    l2_ready_rate = 100;
    l2_latency_min = L2_ANSWER_MIN;
    l2_latency_max = L2_ANSWER_MIN;
    l2_prefetch_latency = 0;
    l2_stale_rate = 0;
    l2_outstanding_limit = 0;
    l2_ready_from = 0;
    ctx_ready_rate = 100;
    ctx_latency = 4;
    slow_vpn.delete();
    slow_latency = 0;
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Expected model: descriptors, page map and access rules
  // ---------------------------------------------------------------------------------------

  typedef struct {
    bit fault;
    fault_cause_e cause;
    bit [PPN_WIDTH-1:0] ppn;
    page_size_e size;
    page_size_e s1_size;
    perm_t perm;
    bit is_global;
  } map_t;

  map_t page_map[bit [63:0]];
  desc_set_t desc_table[2][256];
  bit desc_read_error[2][256];
  bit world_enable[2];
  bit world_prefetch[2];

  function automatic bit [63:0] map_key(ctx_t c, bit [VPN_WIDTH-1:0] vpn, bit is_global);
    return {1'b0, c.world, c.s1_enable, c.s2_enable, c.vmid, is_global ? 16'h0 : c.asid, vpn};
  endfunction

  function automatic bit [VPN_WIDTH-1:0] size_mask(page_size_e size);
    case (size)
      PAGE_2M: return {{(VPN_WIDTH - 9) {1'b1}}, 9'h0};
      PAGE_1G: return {{(VPN_WIDTH - 18) {1'b1}}, 18'h0};
      default: return '1;
    endcase
  endfunction

  function automatic void map_page(ctx_t c, bit [VPN_WIDTH-1:0] vpn, page_size_e size,
                                   bit [PPN_WIDTH-1:0] ppn, perm_t perm, bit is_global = 1'b0,
                                   page_size_e s1_size = PAGE_4K);
    map_t m;
    m.fault = 1'b0;
    m.cause = FAULT_NONE;
    m.ppn = ppn & size_mask(size) [PPN_WIDTH-1:0];
    m.size = size;
    m.s1_size = (s1_size > size) ? s1_size : size;
    m.perm = perm;
    m.is_global = is_global;
    page_map[map_key(c, vpn&size_mask(size), is_global)] = m;
  endfunction

  function automatic void map_fault(ctx_t c, bit [VPN_WIDTH-1:0] vpn, fault_cause_e cause);
    map_t m;
    m.ppn = '0;
    m.perm = '0;
    m.is_global = 1'b0;
    m.fault = 1'b1;
    m.cause = cause;
    m.size = PAGE_4K;
    m.s1_size = PAGE_4K;
    page_map[map_key(c, vpn, 1'b0)] = m;
  endfunction

  function automatic bit map_find(ctx_t c, bit [VPN_WIDTH-1:0] vpn, output map_t m);
    page_size_e sizes[3] = '{PAGE_4K, PAGE_2M, PAGE_1G};
    for (int g = 0; g < 2; g++) begin
      foreach (sizes[i]) begin
        bit [63:0] key;
        key = map_key(c, vpn & size_mask(sizes[i]), g[0]);
        if (page_map.exists(
                key
            ) && page_map[key].size == sizes[i] && page_map[key].is_global == g[0]) begin
          m = page_map[key];
          return 1'b1;
        end
      end
    end
    m.fault = 1'b1;
    m.cause = FAULT_INVALID;
    m.ppn = '0;
    m.size = PAGE_4K;
    m.s1_size = PAGE_4K;
    m.perm = '0;
    m.is_global = 1'b0;
    return 1'b0;
  endfunction

  function automatic bit model_access_ok(perm_t p, bit write, bit exec, bit priv);
    bit kind;
    kind = write ? (p.w & p.d) : exec ? p.x : p.r;
    return kind && (priv || p.u);
  endfunction

  function automatic ctx_t model_ctx(desc_set_t set, bit world);
    ctx_t c;
    c.world = world;
    c.s1_enable = set.s1_enable;
    c.s2_enable = set.s2_enable;
    c.vmid = set.vmid;
    c.asid = set.asid;
    return c;
  endfunction

  function automatic bit [PA_WIDTH-1:0] model_pa(map_t m, bit [VA_WIDTH-1:0] addr);
    bit [PPN_WIDTH-1:0] low;
    low = addr[PAGE_SHIFT+:PPN_WIDTH] & ~size_mask(m.size) [PPN_WIDTH-1:0];
    return {m.ppn | low, addr[PAGE_SHIFT-1:0]};
  endfunction

  function automatic desc_set_t make_set(bit s1, bit s2, bit [VMID_WIDTH-1:0] vmid,
                                         bit [ASID_WIDTH-1:0] asid, bit pf = 1'b0,
                                         bit [2:0] distance = 3'd1);
    desc_set_t set;
    set = '0;
    set.loaded = 1'b1;
    set.permitted = 1'b1;
    set.s1_enable = s1;
    set.s2_enable = s2;
    set.prefetch_enable = pf;
    set.prefetch_distance = distance;
    set.vmid = vmid;
    set.asid = asid;
    set.s1_root = VPN_WIDTH'(32'h100 + asid);
    set.s2_root = PPN_WIDTH'(32'h200 + vmid);
    return set;
  endfunction

  perm_t perm_all = '{r: 1, w: 1, x: 1, u: 1, d: 1};
  perm_t perm_read = '{r: 1, w: 0, x: 0, u: 1, d: 1};
  perm_t perm_clean = '{r: 1, w: 1, x: 0, u: 1, d: 0};
  perm_t perm_kernel = '{r: 1, w: 1, x: 0, u: 0, d: 1};

  // ---------------------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------------------

  class txn_c;
    int seq;
    bit write;
    bit [ID_WIDTH-1:0] id;
    bit [VA_WIDTH-1:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit lock;
    bit [3:0] cache;
    bit [2:0] prot;
    bit [3:0] qos;
    bit [7:0] sid;
    int not_before;
    bit faulted;
    bit record;
    fault_cause_e record_cause;
    bit [PA_WIDTH-1:0] pa_ok[$];
    bit [PA_WIDTH-1:0] pa_used;
    int accept_cycle;
    int down_cycle;
    int first_resp_cycle;
    int done_cycle;
    int beats_seen;
    bit w_complete;
    bit done;

    function new();
      accept_cycle = -1;
      down_cycle = -1;
      first_resp_cycle = -1;
      done_cycle = -1;
      burst = 2'b01;
      size = 3'd4;
      cache = 4'h3;
      qos = 4'h0;
      lock = 1'b0;
    endfunction
  endclass

  int next_seq;
  txn_c all_txns[$];
  txn_c ar_queue[$];
  txn_c aw_queue[$];
  txn_c w_queue[$];
  txn_c down_expect[2][NUM_IDS][$];
  txn_c resp_expect[2][NUM_IDS][$];
  txn_c records_expected[$];

  function automatic txn_c new_txn(bit write, bit [ID_WIDTH-1:0] id, bit [VA_WIDTH-1:0] addr,
                                   bit [7:0] sid, bit world, bit [7:0] len = 8'd0,
                                   int not_before = 0, bit priv = 1'b1, bit exec = 1'b0);
    txn_c t = new();
    t.seq = next_seq++;
    t.write = write;
    t.id = id;
    t.addr = addr;
    t.sid = sid;
    t.len = len;
    t.prot = {exec && !write, world, priv};
    t.qos = t.seq[3:0];
    t.not_before = not_before;
    return t;
  endfunction

  task automatic send(txn_c t);
    all_txns.push_back(t);
    if (t.write) aw_queue.push_back(t);
    else ar_queue.push_back(t);
  endtask

  function automatic void model(txn_c t);
    bit world;
    desc_set_t set;
    ctx_t c;
    map_t m;
    world = t.prot[1];
    t.faulted = 1'b0;
    t.record = 1'b0;
    t.pa_ok.delete();
    set = desc_table[world][t.sid];
    if (!world_enable[world]) begin
      t.faulted = 1'b1;
      t.record = 1'b1;
      t.record_cause = FAULT_STREAM;
    end else if (desc_read_error[world][t.sid]) begin
      t.faulted = 1'b1;
      t.record = 1'b1;
      t.record_cause = FAULT_DESC_ACCESS;
    end else if (!set.permitted) begin
      t.faulted = 1'b1;
      t.record = 1'b1;
      t.record_cause = FAULT_STREAM;
    end else if (!set.s1_enable && !set.s2_enable) begin
      if (t.addr[VA_WIDTH-1]) t.faulted = 1'b1;
      else t.pa_ok.push_back(t.addr[PA_WIDTH-1:0]);
    end else begin
      c = model_ctx(set, world);
      if (!map_find(c, t.addr[VA_WIDTH-1:PAGE_SHIFT], m) || m.fault) t.faulted = 1'b1;
      else if (!model_access_ok(m.perm, t.write, t.prot[2], t.prot[0])) t.faulted = 1'b1;
      else t.pa_ok.push_back(model_pa(m, t.addr));
    end
  endfunction

  function automatic void accept_txn(txn_c t);
    t.accept_cycle = cycle;
    model(t);
    if (!t.faulted) down_expect[t.write][t.id].push_back(t);
    resp_expect[t.write][t.id].push_back(t);
    if (t.record) records_expected.push_back(t);
  endfunction

  function automatic bit [DATA_WIDTH-1:0] w_pattern(int seq, int beat);
    return {seq[31:0], beat[31:0], ~seq[31:0], 32'h5A00_0000 | beat[31:0]};
  endfunction

  function automatic bit [DATA_WIDTH-1:0] r_pattern(bit [PA_WIDTH-1:0] pa, int beat,
                                                    bit [ID_WIDTH-1:0] id);
    return {24'h0, pa, beat[7:0], id, 52'h5_A5A5_A5A5_A5A5};
  endfunction

  // ---------------------------------------------------------------------------------------
  // Client driver and monitor
  // ---------------------------------------------------------------------------------------

  txn_c ar_current;
  txn_c aw_current;
  int w_beat;
  bit w_presenting;
  int r_beat[NUM_IDS];

  task automatic drive_idle_client();
    client.ar_valid = 1'b0;
    client.aw_valid = 1'b0;
    client.w_valid  = 1'b0;
    client.r_ready  = 1'b0;
    client.b_ready  = 1'b0;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      drive_idle_client();
      ar_current   = null;
      aw_current   = null;
      w_presenting = 1'b0;
    end else begin
      if (ar_current == null) begin
        client.ar_valid = 1'b0;
        if (ar_queue.size() > 0 && ar_queue[0].not_before <= int'(cycle) && chance(
                client_rate
            )) begin
          ar_current = ar_queue.pop_front();
          client.ar_id = ar_current.id;
          client.ar_addr = ar_current.addr;
          client.ar_len = ar_current.len;
          client.ar_size = ar_current.size;
          client.ar_burst = ar_current.burst;
          client.ar_lock = ar_current.lock;
          client.ar_cache = ar_current.cache;
          client.ar_prot = ar_current.prot;
          client.ar_qos = ar_current.qos;
          client.ar_user = ar_current.sid;
          client.ar_valid = 1'b1;
        end
      end
      if (aw_current == null) begin
        client.aw_valid = 1'b0;
        if (aw_queue.size() > 0 && aw_queue[0].not_before <= int'(cycle) && chance(
                client_rate
            )) begin
          aw_current = aw_queue.pop_front();
          client.aw_id = aw_current.id;
          client.aw_addr = aw_current.addr;
          client.aw_len = aw_current.len;
          client.aw_size = aw_current.size;
          client.aw_burst = aw_current.burst;
          client.aw_lock = aw_current.lock;
          client.aw_cache = aw_current.cache;
          client.aw_prot = aw_current.prot;
          client.aw_qos = aw_current.qos;
          client.aw_user = aw_current.sid;
          client.aw_valid = 1'b1;
          w_queue.push_back(aw_current);
        end
      end
      if (!w_presenting) begin
        client.w_valid = 1'b0;
        if (w_queue.size() > 0 && chance(w_rate)) begin
          client.w_data  = w_pattern(w_queue[0].seq, w_beat);
          client.w_strb  = STRB_WIDTH'(w_queue[0].seq * 7 + w_beat);
          client.w_last  = w_beat == int'(w_queue[0].len);
          client.w_valid = 1'b1;
          w_presenting   = 1'b1;
        end
      end
      client.r_ready = chance(r_ready_rate);
      client.b_ready = chance(b_ready_rate);
    end
  end

  // Drive a request on its channel at once, bypassing the queue
  function automatic void present_now(txn_c t);
    if (t.write) begin
      aw_current = t;
      client.aw_id = t.id;
      client.aw_addr = t.addr;
      client.aw_len = t.len;
      client.aw_size = t.size;
      client.aw_burst = t.burst;
      client.aw_lock = t.lock;
      client.aw_cache = t.cache;
      client.aw_prot = t.prot;
      client.aw_qos = t.qos;
      client.aw_user = t.sid;
      client.aw_valid = 1'b1;
      w_queue.push_back(t);
    end else begin
      ar_current = t;
      client.ar_id = t.id;
      client.ar_addr = t.addr;
      client.ar_len = t.len;
      client.ar_size = t.size;
      client.ar_burst = t.burst;
      client.ar_lock = t.lock;
      client.ar_cache = t.cache;
      client.ar_prot = t.prot;
      client.ar_qos = t.qos;
      client.ar_user = t.sid;
      client.ar_valid = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (client.ar_valid && client.ar_ready) begin
        accept_txn(ar_current);
        ar_current = null;
      end
      if (client.aw_valid && client.aw_ready) begin
        accept_txn(aw_current);
        aw_current = null;
      end
      if (client.w_valid && client.w_ready) begin
        w_presenting = 1'b0;
        if (w_beat == int'(w_queue[0].len)) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (client.r_valid && client.r_ready) check_client_r();
      if (client.b_valid && client.b_ready) check_client_b();
    end
  end

  function automatic void finish_txn(txn_c t);
    t.done = 1'b1;
    t.done_cycle = cycle;
  endfunction

  function automatic void check_client_r();
    txn_c t;
    int   id;
    id = client.r_id;
    if (resp_expect[0][id].size() == 0) begin
      fail($sformatf("R beat for ID %0d with no read outstanding", id));
      return;
    end
    t = resp_expect[0][id][0];
    if (t.first_resp_cycle < 0) t.first_resp_cycle = cycle;
    if (t.faulted) begin
      if (client.r_resp != SLVERR || client.r_data != '0) begin
        fail($sformatf(
             "read %0d (addr %h) expected SLVERR, got resp %0d", t.seq, t.addr, client.r_resp));
      end
    end else begin
      if (t.down_cycle < 0) fail($sformatf("read %0d answered before it went downstream", t.seq));
      else if (client.r_resp != OKAY || client.r_data != r_pattern(
              t.pa_used, t.beats_seen, t.id
          )) begin
        fail($sformatf("read %0d beat %0d data or resp wrong", t.seq, t.beats_seen));
      end
    end
    if (client.r_last != (t.beats_seen == int'(t.len))) begin
      fail($sformatf("read %0d RLAST wrong on beat %0d", t.seq, t.beats_seen));
    end
    t.beats_seen++;
    if (client.r_last || t.beats_seen > int'(t.len)) begin
      void'(resp_expect[0][id].pop_front());
      finish_txn(t);
    end
  endfunction

  function automatic void check_client_b();
    txn_c t;
    int   id;
    id = client.b_id;
    if (resp_expect[1][id].size() == 0) begin
      fail($sformatf("B for ID %0d with no write outstanding", id));
      return;
    end
    t = resp_expect[1][id].pop_front();
    t.first_resp_cycle = cycle;
    if (t.faulted) begin
      if (client.b_resp != SLVERR) fail($sformatf("write %0d expected SLVERR", t.seq));
    end else begin
      if (!t.w_complete) fail($sformatf("write %0d answered before its W completed", t.seq));
      if (client.b_resp != OKAY) fail($sformatf("write %0d expected OKAY", t.seq));
    end
    finish_txn(t);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Downstream slave
  // ---------------------------------------------------------------------------------------

  typedef struct {
    txn_c t;
    int   ready_cycle;
  } sched_t;

  typedef struct {
    bit [DATA_WIDTH-1:0] data;
    bit [STRB_WIDTH-1:0] strb;
    bit last;
  } w_beat_t;

  w_beat_t w_rx[$];
  sched_t r_sched[NUM_IDS][$];
  sched_t b_sched[NUM_IDS][$];
  txn_c down_w_order[$];
  int down_w_beat;
  bit r_presenting;
  int r_current_id;
  int r_current_beat[NUM_IDS];
  bit b_presenting;
  int r_gap_cycles;

  function automatic void check_down_addr(
      txn_c t, bit [PA_WIDTH-1:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst, bit lock,
      bit [3:0] cache, bit [2:0] prot, bit [3:0] qos, bit [7:0] user);
    bit ok;
    ok = 1'b0;
    foreach (t.pa_ok[i]) if (t.pa_ok[i] == addr) ok = 1'b1;
    if (!ok) begin
      fail($sformatf(
           "%s %0d (va %h) went downstream to %h, expected %h",
           t.write ? "write" : "read",
           t.seq,
           t.addr,
           addr,
           t.pa_ok.size() > 0 ? t.pa_ok[0] : 40'h0
           ));
    end
    if (len != t.len || size != t.size || burst != t.burst || lock != t.lock ||
        cache != t.cache || prot != t.prot || qos != t.qos || user != t.sid) begin
      fail($sformatf("request %0d fields changed downstream", t.seq));
    end
    t.pa_used = addr;
    t.down_cycle = cycle;
  endfunction

  function automatic txn_c take_down(bit write, int id);
    if (down_expect[write][id].size() == 0) begin
      fail($sformatf("unexpected downstream %s with ID %0d", write ? "AW" : "AR", id));
      return null;
    end
    return down_expect[write][id].pop_front();
  endfunction

  function automatic int latency();
    return $urandom_range(resp_latency_max, resp_latency_min);
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      down.ar_ready = 1'b0;
      down.aw_ready = 1'b0;
      down.w_ready  = 1'b0;
      down.r_valid  = 1'b0;
      down.b_valid  = 1'b0;
      r_presenting  = 1'b0;
      b_presenting  = 1'b0;
    end else begin
      down.ar_ready = chance(down_ar_rate);
      down.aw_ready = chance(down_aw_rate);
      down.w_ready  = chance(down_w_rate);

      if (!r_presenting) begin
        int ready_ids[$];
        ready_ids.delete();
        down.r_valid = 1'b0;
        for (int id = 0; id < NUM_IDS; id++) begin
          if (r_sched[id].size() > 0 && r_sched[id][0].ready_cycle <= int'(cycle)) begin
            ready_ids.push_back(id);
          end
        end
        if (!r_interleave && r_current_id >= 0) begin
          ready_ids.delete();
          ready_ids.push_back(r_current_id);
        end
        if (ready_ids.size() > 0) begin
          int   id;
          txn_c t;
          id = ready_ids[$urandom_range(ready_ids.size()-1)];
          t = r_sched[id][0].t;
          down.r_id = id;
          down.r_data = r_pattern(t.pa_used, r_current_beat[id], t.id);
          down.r_resp = OKAY;
          down.r_last = r_current_beat[id] == int'(t.len);
          down.r_valid = 1'b1;
          r_presenting = 1'b1;
          r_current_id = id;
        end
      end

      if (!b_presenting) begin
        int ready_ids[$];
        ready_ids.delete();
        down.b_valid = 1'b0;
        for (int id = 0; id < NUM_IDS; id++) begin
          if (b_sched[id].size() > 0 && b_sched[id][0].ready_cycle <= int'(cycle)) begin
            ready_ids.push_back(id);
          end
        end
        if (ready_ids.size() > 0) begin
          int id;
          id = ready_ids[$urandom_range(ready_ids.size()-1)];
          down.b_id = id;
          down.b_resp = OKAY;
          down.b_valid = 1'b1;
          b_presenting = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (down.ar_valid && down.ar_ready) begin
        txn_c t;
        t = take_down(1'b0, down.ar_id);
        if (t != null) begin
          check_down_addr(t, down.ar_addr, down.ar_len, down.ar_size, down.ar_burst, down.ar_lock,
                          down.ar_cache, down.ar_prot, down.ar_qos, down.ar_user);
          r_sched[down.ar_id].push_back('{t: t, ready_cycle: cycle + latency()});
        end
      end
      if (down.aw_valid && down.aw_ready) begin
        txn_c t;
        t = take_down(1'b1, down.aw_id);
        if (t != null) begin
          check_down_addr(t, down.aw_addr, down.aw_len, down.aw_size, down.aw_burst, down.aw_lock,
                          down.aw_cache, down.aw_prot, down.aw_qos, down.aw_user);
          down_w_order.push_back(t);
        end
      end
      if (down.w_valid && down.w_ready) begin
        w_rx.push_back('{data: down.w_data, strb: down.w_strb, last: down.w_last});
      end
      // W may arrive ahead of its AW, so beats pair up with writes as both show up
      while (w_rx.size() > 0 && down_w_order.size() > 0) begin
        txn_c t;
        w_beat_t beat;
        t = down_w_order[0];
        beat = w_rx.pop_front();
        if (beat.data != w_pattern(
                t.seq, down_w_beat
            ) || beat.strb != STRB_WIDTH'(t.seq * 7 + down_w_beat) ||
                beat.last != (down_w_beat == int'(t.len))) begin
          fail($sformatf("write %0d beat %0d wrong downstream", t.seq, down_w_beat));
        end
        if (down_w_beat == int'(t.len)) begin
          t.w_complete = 1'b1;
          void'(down_w_order.pop_front());
          down_w_beat = 0;
          b_sched[t.id].push_back('{t: t, ready_cycle: cycle + latency()});
        end else begin
          down_w_beat++;
        end
      end
      if (down.r_valid && down.r_ready) begin
        int id;
        id = down.r_id;
        r_presenting = 1'b0;
        if (down.r_last) begin
          void'(r_sched[id].pop_front());
          r_current_beat[id] = 0;
          r_current_id = -1;
        end else begin
          r_current_beat[id]++;
        end
      end
      if (down.b_valid && down.b_ready) begin
        void'(b_sched[down.b_id].pop_front());
        b_presenting = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Descriptor cache stand-in
  // ---------------------------------------------------------------------------------------

  // The set is read when the fetch is taken, and an apply of the world marks the fetch stale
  typedef struct {
    int ready_cycle;
    bit [SID_WIDTH-1:0] sid;
    bit world;
    bit stale;
    bit epoch;
    desc_set_t set;
  } desc_job_t;

  desc_job_t desc_jobs[$];
  ctx_entry_t [CTX_ENTRIES-1:0] ctx_slots;
  int ctx_victim;
  int desc_misses;
  int stale_descriptors;
  int pending_slot_write;
  ctx_entry_t pending_slot_value;

  task automatic ctx_preload(bit [SID_WIDTH-1:0] sid, bit world);
    int slot;
    slot = -1;
    for (int i = 0; i < CTX_ENTRIES; i++) begin
      if (ctx_slots[i].valid && ctx_slots[i].sid == sid) slot = i;
    end
    if (slot < 0) begin
      slot = ctx_victim;
      ctx_victim = (ctx_victim + 1) % CTX_ENTRIES;
      ctx_slots[slot] = '0;
      ctx_slots[slot].valid = 1'b1;
      ctx_slots[slot].sid = sid;
    end
    ctx_slots[slot].set[world] = desc_table[world][sid];
    ctx_slots[slot].set[world].loaded = 1'b1;
    ctx.entries = ctx_slots;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      ctx.miss_ready = 1'b0;
      ctx.desc_fill_valid = 1'b0;
      ctx.written = '0;
      pending_slot_write = -1;
    end else begin
      // The slot written in the previous cycle shows its new contents from now on
      if (pending_slot_write >= 0) begin
        ctx_slots[pending_slot_write] = pending_slot_value;
        ctx.entries = ctx_slots;
        pending_slot_write = -1;
      end
      ctx.miss_ready = chance(ctx_ready_rate);
      ctx.desc_fill_valid = 1'b0;
      ctx.written = '0;
      if (desc_jobs.size() > 0 && desc_jobs[0].ready_cycle <= int'(cycle)) begin
        desc_job_t  job;
        desc_fill_t answer;
        job = desc_jobs.pop_front();
        answer = '0;
        answer.sid = job.sid;
        answer.world = job.world;
        answer.error = desc_read_error[job.world][job.sid];
        answer.stale = job.stale;
        answer.epoch = job.epoch;
        answer.set = job.set;
        answer.set.loaded = 1'b1;
        if (!world_enable[job.world]) answer.set.permitted = 1'b0;
        ctx.desc_fill = answer;
        ctx.desc_fill_valid = 1'b1;
        stale_descriptors += int'(job.stale);
        if (!answer.error && !job.stale) begin
          int slot;
          slot = -1;
          for (int i = 0; i < CTX_ENTRIES; i++) begin
            if (ctx_slots[i].valid && ctx_slots[i].sid == job.sid) slot = i;
          end
          if (slot < 0) begin
            slot = ctx_victim;
            ctx_victim = (ctx_victim + 1) % CTX_ENTRIES;
            pending_slot_value = '0;
            pending_slot_value.valid = 1'b1;
            pending_slot_value.sid = job.sid;
          end else begin
            pending_slot_value = ctx_slots[slot];
          end
          pending_slot_value.set[job.world] = answer.set;
          pending_slot_write = slot;
          ctx.written[slot] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ctx.miss_valid && ctx.miss_ready) begin
      desc_misses++;
      desc_jobs.push_back('{ready_cycle: cycle + ctx_latency, sid: ctx.miss_sid,
                          world: ctx.miss_world, stale: 1'b0, epoch: inv.epoch,
                          set: desc_table[ctx.miss_world][ctx.miss_sid]});
    end
    if (rst_n && inv.apply) begin
      foreach (desc_jobs[i]) begin
        if (inv.cmd.op == CMD_INV_ALL || inv.cmd.world == desc_jobs[i].world)
          desc_jobs[i].stale = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // L2 stand-in
  // ---------------------------------------------------------------------------------------

  fill_t fill_at[int];
  l2_req_t l2_log[$];
  int l2_take_cycle[$];
  int l2_outstanding;
  bit l2_force_stale;
  bit l2_allow_change;

  function automatic fill_t l2_answer(l2_req_t req);
    fill_t f;
    map_t m;
    bit [VPN_WIDTH-1:0] vpn;
    f = '0;
    f.tag = req.tag;
    vpn = req.addr[VA_WIDTH-1:PAGE_SHIFT];
    if (!map_find(req.ctx, vpn, m)) begin
      f.fault.cause = FAULT_INVALID;
      f.fault.stage = 2'd1;
    end else if (m.fault) begin
      f.fault.cause = m.cause;
      f.fault.stage = 2'd1;
    end else if (req.no_merge && !model_access_ok(
            m.perm, req.access.write, req.access.exec, req.access.priv
        )) begin
      f.fault.cause = (req.access.write && m.perm.w && !m.perm.d) ? FAULT_DIRTY : FAULT_PERMISSION;
      f.fault.stage = 2'd1;
    end else begin
      f.entry.ctx = req.ctx;
      f.entry.vpn = vpn & size_mask(m.size);
      f.entry.ppn = m.ppn;
      f.entry.size = m.size;
      f.entry.s1_size = m.s1_size;
      f.entry.is_global = m.is_global;
      f.entry.perm = m.perm;
    end
    f.stale = l2_force_stale || chance(l2_stale_rate) || req.stale;
    return f;
  endfunction

  function automatic int l2_delay(l2_req_t req);
    int delay;
    delay = $urandom_range(l2_latency_max, l2_latency_min);
    if (req.prefetch && l2_prefetch_latency > 0) delay = l2_prefetch_latency;
    foreach (slow_vpn[i]) begin
      if (slow_vpn[i] == req.addr[VA_WIDTH-1:PAGE_SHIFT]) delay = slow_latency;
    end
    if (delay < L2_ANSWER_MIN)
      fail($sformatf("L2 stand-in set to answer %0d cycles after the handshake", delay));
    return delay;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      l2.req_ready  = 1'b0;
      l2.fill_valid = 1'b0;
    end else begin
      l2.fill_valid = 1'b0;
      if (fill_at.exists(int'(cycle))) begin
        l2.fill = fill_at[int'(cycle)];
        l2.fill_valid = 1'b1;
        fill_at.delete(int'(cycle));
        l2_outstanding--;
      end
      // A limit stands for walks shared with other ports
      l2.req_ready = chance(l2_ready_rate) && int'(cycle) >= l2_ready_from &&
          (l2_outstanding_limit == 0 || l2_outstanding < l2_outstanding_limit);
    end
  end

  always @(posedge clk) begin
    if (rst_n && l2.req_valid && l2.req_ready) begin
      int at;
      l2_log.push_back(l2.req);
      l2_take_cycle.push_back(int'(cycle));
      at = int'(cycle) + l2_delay(l2.req);
      while (fill_at.exists(at)) at++;
      fill_at[at] = l2_answer(l2.req);
      l2_outstanding++;
    end
  end

  function automatic int count_l2(bit prefetch_only = 1'b0, bit no_merge_only = 1'b0);
    int n;
    n = 0;
    foreach (l2_log[i]) begin
      if (prefetch_only && !l2_log[i].prefetch) continue;
      if (no_merge_only && !l2_log[i].no_merge) continue;
      n++;
    end
    return n;
  endfunction

  function automatic int count_l2_vpn(bit [VPN_WIDTH-1:0] vpn, bit prefetch);
    int n;
    n = 0;
    foreach (l2_log[i]) begin
      if (l2_log[i].addr[VA_WIDTH-1:PAGE_SHIFT] == vpn && l2_log[i].prefetch == prefetch) n++;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Fault records
  // ---------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && fault.valid) begin
      int found;
      found = -1;
      foreach (records_expected[i]) begin
        if (found < 0 && records_expected[i].addr == fault.record.addr &&
            records_expected[i].sid == fault.record.sid &&
            records_expected[i].write == fault.record.access.write) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail($sformatf("unexpected fault record for %h", fault.record.addr));
      end else begin
        txn_c t;
        t = records_expected[found];
        records_expected.delete(found);
        if (fault.record.cause != t.record_cause || fault.record.world != t.prot[1] ||
            fault.record.stage != 2'd0 || fault.record.port != PORT_WIDTH'(PORT_UNDER_TEST) ||
            fault.record.access.priv != t.prot[0] || fault.record.access.exec != t.prot[2]) begin
          fail($sformatf("fault record fields wrong for request %0d", t.seq));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Coverage probes for the same-cycle cases. They count events inside the port only to show
  // that a test reached its case; no expected value comes from them.
  // ---------------------------------------------------------------------------------------

  int masked_lookups;
  int joins_in_fill_cycle;
  int shared_same_cycle;
  int masked_lookups_total;
  int joins_total;
  int forced_error_bursts;
  int late_descriptors;
  int bypassed_descriptors;
  int retry_joins;
  int stale_page_meets;
  int retry_allocs;
  int writes_passed;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < UTLB_ENTRIES; i++) begin
        if (dut.u_entries.written[i] && dut.u_entries.valid[i]) begin
          if (client.ar_valid && client.ar_ready && page_match(
                  dut.u_entries.entries[i].vpn,
                  client.ar_addr[VA_WIDTH-1:PAGE_SHIFT],
                  dut.u_entries.entries[i].size
              ))
            masked_lookups++;
          if (client.aw_valid && client.aw_ready && page_match(
                  dut.u_entries.entries[i].vpn,
                  client.aw_addr[VA_WIDTH-1:PAGE_SHIFT],
                  dut.u_entries.entries[i].size
              ))
            masked_lookups++;
        end
      end
      if ((dut.ar_miss_valid && dut.ar_filled) || (dut.aw_miss_valid && dut.aw_filled)) begin
        joins_in_fill_cycle++;
      end
      if (dut.aw_miss_valid && dut.u_pages.aw_with_ar) shared_same_cycle++;
      if (dut.u_resp.r_err_start && dut.u_resp.open_bursts != '0) forced_error_bursts++;
      if ((dut.u_read.s1_valid && dut.u_read.late_desc) ||
          (dut.u_write.s1_valid && dut.u_write.late_desc))
        late_descriptors++;
      if ((dut.u_read.accept && dut.u_read.fill_bypass) ||
          (dut.u_write.accept && dut.u_write.fill_bypass))
        bypassed_descriptors++;
      if (dut.ar_miss_valid && l2.fill_valid && dut.u_pages.slot_stale[l2.fill.tag])
        stale_page_meets++;
      if (dut.u_pages.retry_done && dut.u_pages.other_join) retry_joins++;
      if (dut.u_pages.retry_done && dut.u_pages.other_alloc) retry_allocs++;
      if (dut.u_write.queue_issue_take &&
          (dut.u_write.u_queue.issue_select & ~dut.u_write.u_queue.in_order) != '0)
        writes_passed++;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Reset, configuration and invalidation helpers
  // ---------------------------------------------------------------------------------------

  function automatic void clear_tb_state();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    all_txns.delete();
    records_expected.delete();
    for (int d = 0; d < 2; d++) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        down_expect[d][id].delete();
        resp_expect[d][id].delete();
      end
    end
    for (int id = 0; id < NUM_IDS; id++) begin
      r_sched[id].delete();
      b_sched[id].delete();
      r_current_beat[id] = 0;
    end
    down_w_order.delete();
    w_rx.delete();
    down_w_beat = 0;
    r_current_id = -1;
    w_beat = 0;
    desc_jobs.delete();
    fill_at.delete();
    l2_outstanding = 0;
    ar_current = null;
    aw_current = null;
  endfunction

  task automatic apply_reset(int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    clear_tb_state();
    for (int i = 0; i < CTX_ENTRIES; i++) ctx_slots[i] = '0;
    ctx.entries = ctx_slots;
    ctx_victim = 0;
    inv.apply = 1'b0;
    inv.cmd = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic update_cfg();
    world_cfg_t [NUM_WORLDS-1:0] worlds;
    worlds = '0;
    for (int w = 0; w < 2; w++) begin
      worlds[w].enable = world_enable[w];
      worlds[w].prefetch_enable = world_prefetch[w];
      worlds[w].strtab_size = 9'd256;
    end
    cfg.world = worlds;
  endtask

  task automatic apply_inv(cmd_op_e op, bit world, bit [VMID_WIDTH-1:0] vmid = '0,
                           bit [ASID_WIDTH-1:0] asid = '0, bit [VPN_WIDTH-1:0] vpn = '0);
    @(negedge clk);
    inv.apply = 1'b1;
    inv.cmd   = '{op: op, world: world, vmid: vmid, asid: asid, vpn: vpn, sid: '0};
    @(negedge clk);
    inv.apply = 1'b0;
  endtask

  function automatic int open_txns();
    int n;
    n = 0;
    foreach (all_txns[i]) if (!all_txns[i].done) n++;
    return n;
  endfunction

  task automatic wait_done(int limit = 20000);
    int waited;
    waited = 0;
    while ((open_txns() > 0 || ar_queue.size() > 0 || aw_queue.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%0d requests never completed", open_txns()));
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Stimulus that must land in one cycle fails rather than waits when that cycle has passed
  task automatic wait_negedge(int target);
    do @(negedge clk); while (int'(cycle) < target);
    if (int'(cycle) != target) fail($sformatf("stimulus: cycle %0d already passed", target));
  endtask

  task automatic end_checks();
    int waited;
    wait_done();
    waited = 0;
    while (!(idle && inv.pending == 2'b00 && l2_outstanding == 0) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!idle) fail("port not idle after traffic drained");
    if (inv.pending != 2'b00) fail("epoch pending still set after traffic drained");
    if (records_expected.size() > 0)
      fail($sformatf("%0d fault records missing", records_expected.size()));
    for (int d = 0; d < 2; d++) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        if (down_expect[d][id].size() > 0) fail("a request never went downstream");
      end
    end
    if (w_rx.size() > 0) fail($sformatf("%0d downstream W beats belong to no write", w_rx.size()));
  endtask

  // Common context used by most tests: normal world, both stages
  localparam bit [SID_WIDTH-1:0] SID_MAIN = 8'd1;
  ctx_t main_ctx;

  task automatic base_setup(bit prefetch = 1'b0, bit [2:0] distance = 3'd1);
    page_map.delete();
    for (int w = 0; w < 2; w++) begin
      for (int s = 0; s < 256; s++) begin
        desc_table[w][s] = '0;
        desc_read_error[w][s] = 1'b0;
      end
      world_enable[w]   = 1'b1;
      world_prefetch[w] = 1'b0;
    end
    world_prefetch[1] = prefetch;
    desc_table[1][SID_MAIN] = make_set(1'b1, 1'b1, 14'd5, 16'd7, prefetch, distance);
    desc_table[0][SID_MAIN] = make_set(1'b1, 1'b1, 14'd9, 16'd3);
    main_ctx = model_ctx(desc_table[1][SID_MAIN], 1'b1);
    update_cfg();
    ctx_preload(SID_MAIN, 1'b1);
    ctx_preload(SID_MAIN, 1'b0);
    l2_log.delete();
    l2_take_cycle.delete();
    l2_force_stale = 1'b0;
    masked_lookups_total += masked_lookups;
    joins_total += joins_in_fill_cycle;
    masked_lookups = 0;
    joins_in_fill_cycle = 0;
    desc_misses = 0;
    inv.epoch = 1'b0;
  endtask

  function automatic bit [VA_WIDTH-1:0] page_addr(bit [VPN_WIDTH-1:0] vpn, int offset = 0);
    return {vpn, 12'h0} + VA_WIDTH'(offset);
  endfunction

  function automatic bit [PPN_WIDTH-1:0] ppn_of(bit [VPN_WIDTH-1:0] vpn);
    return PPN_WIDTH'(vpn * 3 + 28'h40000);
  endfunction

  // Map n consecutive 4 KiB pages of the main context
  task automatic map_range(bit [VPN_WIDTH-1:0] first, int n, perm_t perm);
    for (int i = 0; i < n; i++) begin
      map_page(main_ctx, first + VPN_WIDTH'(i), PAGE_4K, ppn_of(first + VPN_WIDTH'(i)), perm);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------

  task automatic test_hit_latency();
    int start;
    int first_ar;
    int last_ar;
    int first_aw;
    int last_aw;
    int bad;
    txn_c hits[$];
    base_setup();
    map_range(29'h100, 16, perm_all);
    for (int i = 0; i < 16; i++) send(new_txn(1'b0, 4'd0, page_addr(29'h100 + i), SID_MAIN, 1'b1));
    wait_done();
    if (count_l2() != 16) fail($sformatf("warm-up made %0d L2 requests, expected 16", count_l2()));

    start = cycle + 4;
    for (int i = 0; i < 32; i++) begin
      txn_c r;
      txn_c w;
      r = new_txn(1'b0, 4'(i), page_addr(29'h100 + (i % 16), 64 * i), SID_MAIN, 1'b1, 8'd0, start);
      w = new_txn(1'b1, 4'(i + 3), page_addr(29'h100 + ((i + 5) % 16), 64 * i), SID_MAIN, 1'b1,
                  8'd0, start);
      send(r);
      send(w);
      hits.push_back(r);
      hits.push_back(w);
    end
    wait_done();

    bad = 0;
    first_ar = 1 << 30;
    last_ar = 0;
    first_aw = 1 << 30;
    last_aw = 0;
    foreach (hits[i]) begin
      if (hits[i].down_cycle - hits[i].accept_cycle != 2) bad++;
      if (hits[i].write) begin
        first_aw = (hits[i].accept_cycle < first_aw) ? hits[i].accept_cycle : first_aw;
        last_aw  = (hits[i].accept_cycle > last_aw) ? hits[i].accept_cycle : last_aw;
      end else begin
        first_ar = (hits[i].accept_cycle < first_ar) ? hits[i].accept_cycle : first_ar;
        last_ar  = (hits[i].accept_cycle > last_ar) ? hits[i].accept_cycle : last_ar;
      end
    end
    $display(
        "  hit latency: %0d of 64 hits not exactly 2 cycles; AR accepts over %0d cycles, AW over %0d",
        bad, last_ar - first_ar + 1, last_aw - first_aw + 1);
    if (bad != 0) fail($sformatf("%0d hits did not take exactly 2 cycles", bad));
    if (last_ar - first_ar != 31 || last_aw - first_aw != 31)
      fail("hits not accepted one per cycle");
    if (count_l2() != 16) fail("hits made L2 requests");
  endtask

  // Each pass fixes the L2 answer delay, first at the shortest, and expects every miss alone
  // downstream MISS_CYCLES after that delay. The write of a same-cycle pair to two pages
  // takes the L2 request register one cycle later.
  task automatic test_l2_hit_latency();
    for (int delay = L2_ANSWER_MIN; delay <= L2_ANSWER_MIN + 1; delay++) begin
      txn_c a;
      txn_c b;
      txn_c c;
      txn_c d;
      txn_c e;
      txn_c f;
      int l2_before;
      int alone;
      bit [VPN_WIDTH-1:0] base;
      base = 29'h200 + VPN_WIDTH'(29'h40 * (delay - L2_ANSWER_MIN));
      alone = MISS_CYCLES + delay;
      l2_latency_min = delay;
      l2_latency_max = delay;
      map_range(base, 8, perm_all);

      a = new_txn(1'b0, 4'd1, page_addr(base), SID_MAIN, 1'b1, 8'd0, cycle + 4);
      send(a);
      wait_done();
      b = new_txn(1'b1, 4'd1, page_addr(base + 1), SID_MAIN, 1'b1, 8'd0, cycle + 4);
      send(b);
      wait_done();
      c = new_txn(1'b0, 4'd2, page_addr(base + 2), SID_MAIN, 1'b1, 8'd0, cycle + 4);
      d = new_txn(1'b1, 4'd2, page_addr(base + 3), SID_MAIN, 1'b1, 8'd0, cycle + 4);
      send(c);
      send(d);
      wait_done();
      l2_before = count_l2();
      e = new_txn(1'b0, 4'd3, page_addr(base + 4, 64), SID_MAIN, 1'b1, 8'd0, cycle + 4);
      f = new_txn(1'b1, 4'd3, page_addr(base + 4, 128), SID_MAIN, 1'b1, 8'd0, cycle + 4);
      send(e);
      send(f);
      wait_done();

      $display(
          "  L2 answer in %0d: read %0d, write %0d, same-cycle read %0d and write %0d, same page %0d and %0d",
          delay, a.down_cycle - a.accept_cycle, b.down_cycle - b.accept_cycle,
          c.down_cycle - c.accept_cycle, d.down_cycle - d.accept_cycle,
          e.down_cycle - e.accept_cycle, f.down_cycle - f.accept_cycle);
      if (a.down_cycle - a.accept_cycle != alone)
        fail($sformatf("read L2 hit did not take %0d cycles", alone));
      if (b.down_cycle - b.accept_cycle != alone)
        fail($sformatf("write L2 hit did not take %0d cycles", alone));
      if (c.accept_cycle != d.accept_cycle) fail("same-cycle misses were not accepted together");
      if (c.down_cycle - c.accept_cycle != alone || d.down_cycle - d.accept_cycle != alone + 1) begin
        fail($sformatf(
             "same-cycle read and write misses did not take %0d and %0d cycles", alone, alone + 1));
      end
      if (e.down_cycle - e.accept_cycle != alone || f.down_cycle - f.accept_cycle != alone) begin
        fail($sformatf("same-cycle misses to one page did not both take %0d cycles", alone));
      end
      if (count_l2() - l2_before != 1) fail("same-cycle misses to one page made two L2 requests");

      // Back-to-back misses to 16 pages, one per cycle, each still an L2 hit alone
      begin
        txn_c misses[$];
        int   start;
        int   slow;
        map_range(base + 29'h20, 16, perm_all);
        start = cycle + 4;
        for (int i = 0; i < 16; i++) begin
          misses.push_back(new_txn(
                           1'b0, 4'(i), page_addr(base + 29'h20 + i), SID_MAIN, 1'b1, 8'd0, start));
          send(misses[i]);
        end
        wait_done();
        slow = 0;
        foreach (misses[i]) if (misses[i].down_cycle - misses[i].accept_cycle != alone) slow++;
        $display("  16 back-to-back misses accepted over %0d cycles, %0d not in %0d",
                 misses[15].accept_cycle - misses[0].accept_cycle + 1, slow, alone);
        if (misses[15].accept_cycle - misses[0].accept_cycle != 15)
          fail("misses stalled the client");
        if (slow != 0) fail($sformatf("back-to-back misses did not each take %0d cycles", alone));
      end
    end
  endtask

  task automatic test_page_sizes();
    txn_c t[$];
    base_setup();
    map_page(main_ctx, 29'h300, PAGE_4K, 28'h1234, perm_all);
    map_page(main_ctx, 29'h1000, PAGE_2M, 28'h22200, perm_all);
    map_page(main_ctx, 29'h80000, PAGE_1G, 28'h4C0000, perm_all, 1'b0, PAGE_1G);
    send(new_txn(1'b0, 4'd0, page_addr(29'h300, 8), SID_MAIN, 1'b1));
    send(new_txn(1'b0, 4'd0, page_addr(29'h1000 + 29'h5, 16), SID_MAIN, 1'b1));
    send(new_txn(1'b0, 4'd0, page_addr(29'h80000 + 29'h3_1234, 32), SID_MAIN, 1'b1));
    wait_done();
    if (count_l2() != 3)
      fail($sformatf("first touches made %0d L2 requests, expected 3", count_l2()));
    for (int i = 0; i < 24; i++) begin
      send(new_txn(1'b0, 4'(i), page_addr(29'h1000 + VPN_WIDTH'(i * 21), 64), SID_MAIN, 1'b1));
      send(new_txn(1'b1, 4'(i), page_addr(29'h80000 + VPN_WIDTH'(i * 9001), 128), SID_MAIN, 1'b1));
      send(new_txn(1'b1, 4'(i + 1), page_addr(29'h300, 256), SID_MAIN, 1'b1));
    end
    wait_done();
    if (count_l2() != 3)
      fail($sformatf("superpage hits made %0d extra L2 requests", count_l2() - 3));
  endtask

  task automatic test_hit_under_miss();
    txn_c slow;
    txn_c other;
    txn_c behind;
    txn_c slow_w;
    txn_c other_w;
    txn_c behind_w;
    base_setup();
    map_range(29'h400, 32, perm_all);
    send(new_txn(1'b0, 4'd0, page_addr(29'h401), SID_MAIN, 1'b1));
    send(new_txn(1'b1, 4'd0, page_addr(29'h402), SID_MAIN, 1'b1));
    wait_done();
    slow_vpn.push_back(29'h410);
    slow_vpn.push_back(29'h411);
    slow_latency = 60;

    slow = new_txn(1'b0, 4'd1, page_addr(29'h410), SID_MAIN, 1'b1, 8'd3, cycle + 4);
    other = new_txn(1'b0, 4'd2, page_addr(29'h401, 64), SID_MAIN, 1'b1, 8'd1, cycle + 6);
    behind = new_txn(1'b0, 4'd1, page_addr(29'h401, 128), SID_MAIN, 1'b1, 8'd0, cycle + 7);
    slow_w = new_txn(1'b1, 4'd4, page_addr(29'h411), SID_MAIN, 1'b1, 8'd1, cycle + 4);
    other_w = new_txn(1'b1, 4'd5, page_addr(29'h402, 64), SID_MAIN, 1'b1, 8'd1, cycle + 6);
    behind_w = new_txn(1'b1, 4'd4, page_addr(29'h402, 128), SID_MAIN, 1'b1, 8'd0, cycle + 7);
    send(slow);
    send(other);
    send(behind);
    send(slow_w);
    send(other_w);
    send(behind_w);
    wait_done();
    if (!(other.down_cycle < slow.down_cycle)) fail("read hit of another ID did not pass the miss");
    if (other.down_cycle - other.accept_cycle != 2)
      fail("read hit under a miss took more than 2 cycles");
    if (!(behind.down_cycle > slow.down_cycle)) fail("read of the same ID passed the older miss");
    if (!(other_w.down_cycle < slow_w.down_cycle))
      fail("write hit of another ID did not pass the miss");
    if (!(behind_w.down_cycle > slow_w.down_cycle))
      fail("write of the same ID passed the older miss");

    // Many IDs, random backpressure; order is checked by the scoreboard
    slow_vpn.delete();
    l2_latency_min = L2_ANSWER_MIN;
    l2_latency_max = 30;
    down_ar_rate = 70;
    down_aw_rate = 70;
    r_ready_rate = 80;
    resp_latency_max = 20;
    for (int i = 0; i < 400; i++) begin
      bit write;
      write = chance(50);
      send(new_txn(
           write,
           4'($urandom_range(
               5
           )),
           page_addr(
               29'h400 + $urandom_range(31), 64 * $urandom_range(63)
           ),
           SID_MAIN,
           1'b1,
           write ? 8'($urandom_range(
               3
           )) : 8'($urandom_range(
               7))
           ));
    end
  endtask

  task automatic test_dr01_wbuf();
    txn_c a;
    txn_c b;
    base_setup();
    map_range(29'h500, 16, perm_all);
    slow_vpn.push_back(29'h500);
    slow_vpn.push_back(29'h504);
    slow_latency = 80;

    // Case 1: 16 + 4 beats do not fit, so the second write waits in order
    a = new_txn(1'b1, 4'd1, page_addr(29'h500), SID_MAIN, 1'b1, 8'd15, cycle + 4);
    b = new_txn(1'b1, 4'd2, page_addr(29'h501), SID_MAIN, 1'b1, 8'd3, cycle + 5);
    send(a);
    send(b);
    wait_done();
    if (!(b.down_cycle > a.down_cycle))
      fail("write that cannot fit the buffer passed an older write");

    // Case 2: 4 + 4 beats fit, so the L2 hit passes the walk
    a = new_txn(1'b1, 4'd1, page_addr(29'h504), SID_MAIN, 1'b1, 8'd3, cycle + 4);
    b = new_txn(1'b1, 4'd2, page_addr(29'h505), SID_MAIN, 1'b1, 8'd3, cycle + 5);
    send(a);
    send(b);
    wait_done();
    if (!(b.down_cycle < a.down_cycle))
      fail("write that fits the buffer did not pass the older write");

    // Case 3: a burst longer than the buffer streams through, with writes around it
    send(new_txn(1'b1, 4'd3, page_addr(29'h506), SID_MAIN, 1'b1, 8'd40));
    send(new_txn(1'b1, 4'd4, page_addr(29'h507), SID_MAIN, 1'b1, 8'd2));
    send(new_txn(1'b1, 4'd3, page_addr(29'h508), SID_MAIN, 1'b1, 8'd255));
    wait_done();

    // Case 4: faulted writes drain their beats among good ones
    send(new_txn(1'b1, 4'd5, page_addr(29'h509), SID_MAIN, 1'b1, 8'd7));
    send(new_txn(1'b1, 4'd5, page_addr(29'h7777), SID_MAIN, 1'b1, 8'd7));
    send(new_txn(1'b1, 4'd6, page_addr(29'h7778), SID_MAIN, 1'b1, 8'd20));
    send(new_txn(1'b1, 4'd5, page_addr(29'h50A), SID_MAIN, 1'b1, 8'd3));

    // Random writes with W lagging and backpressure
    wait_done();
    slow_vpn.delete();
    l2_latency_max = 40;
    w_rate = 60;
    down_w_rate = 60;
    down_aw_rate = 60;
    for (int i = 0; i < 300; i++) begin
      bit [VPN_WIDTH-1:0] vpn;
      vpn = chance(10) ? 29'h7000 + $urandom_range(15) : 29'h500 + $urandom_range(15);
      send(new_txn(
           1'b1,
           4'($urandom_range(
               7
           )),
           page_addr(
               vpn
           ),
           SID_MAIN,
           1'b1,
           chance(
               10
           ) ? 8'($urandom_range(
               40
           )) : 8'($urandom_range(
               7))
           ));
    end
  endtask

  task automatic test_dr02_same_cycle();
    int fill_cycle;
    base_setup();
    // Part a: a second request meets the pending page at every offset around its fill, at the
    // shortest L2 answer and one cycle later
    for (int delay = L2_ANSWER_MIN; delay <= L2_ANSWER_MIN + 1; delay++) begin
      int joins_before;
      joins_before   = joins_in_fill_cycle;
      l2_latency_min = delay;
      l2_latency_max = delay;
      for (int offset = 1; offset <= 6; offset++) begin
        bit [VPN_WIDTH-1:0] vpn;
        int start;
        vpn = 29'h600 + VPN_WIDTH'(16 * (delay - L2_ANSWER_MIN) + offset);
        map_page(main_ctx, vpn, PAGE_4K, ppn_of(vpn), perm_all);
        start = cycle + 4;
        send(new_txn(1'b0, 4'd1, page_addr(vpn), SID_MAIN, 1'b1, 8'd0, start));
        send(new_txn(1'b0, 4'd2, page_addr(vpn, 64), SID_MAIN, 1'b1, 8'd0, start + offset));
        send(new_txn(1'b1, 4'd3, page_addr(vpn, 128), SID_MAIN, 1'b1, 8'd0, start + offset));
        wait_done();
      end
      $display("  joins in the fill cycle with the L2 answer in %0d: %0d", delay,
               joins_in_fill_cycle - joins_before);
      if (joins_in_fill_cycle == joins_before)
        fail($sformatf("no request met a pending page in its fill cycle, answer in %0d", delay));
    end

    // Part b: fill all 32 entries, then probe each victim in the cycle it is replaced
    map_range(29'h700, 32, perm_all);
    map_range(29'h800, 32, perm_all);
    apply_inv(CMD_INV_ALL, 1'b0);
    for (int i = 0; i < 32; i++)
      send(new_txn(1'b0, 4'd0, page_addr(29'h700 + VPN_WIDTH'(i)), SID_MAIN, 1'b1));
    wait_done();
    l2_latency_min = L2_ANSWER_MIN;
    l2_latency_max = L2_ANSWER_MIN;
    for (int i = 0; i < 32; i++) begin
      fill_cycle = cycle + 4 + MISS_CYCLES - 1 + L2_ANSWER_MIN;
      send(new_txn(1'b0, 4'd1, page_addr(29'h800 + VPN_WIDTH'(i)), SID_MAIN, 1'b1, 8'd0, cycle + 4
           ));
      for (int k = 0; k < 32; k += 8) begin
        send(new_txn(
             1'b0,
             4'(2 + k / 8),
             page_addr(
                 29'h700 + VPN_WIDTH'((i + k) % 32), 64
             ),
             SID_MAIN,
             1'b1,
             8'd0,
             fill_cycle
             ));
        send(new_txn(
             1'b1,
             4'(2 + k / 8),
             page_addr(
                 29'h700 + VPN_WIDTH'((i + k + 1) % 32), 64
             ),
             SID_MAIN,
             1'b1,
             8'd0,
             fill_cycle
             ));
      end
      wait_done();
    end
    $display("  lookups masked by a same-cycle write: %0d", masked_lookups);
    if (masked_lookups == 0) fail("no lookup met an entry written in its cycle");
  endtask

  task automatic test_dr10_interleave();
    txn_c bad;
    int   waited;
    base_setup();
    map_range(29'h900, 8, perm_all);
    for (int i = 0; i < 8; i++) send(new_txn(1'b0, 4'd0, page_addr(29'h900 + i), SID_MAIN, 1'b1));
    wait_done();

    // Part a: back-to-back whole bursts; the error burst goes between them
    resp_latency_min = 1;
    resp_latency_max = 3;
    for (int i = 0; i < 40; i++) begin
      send(new_txn(1'b0, 4'(i % 6), page_addr(29'h900 + (i % 8), 64), SID_MAIN, 1'b1, 8'd7));
      if (i == 10) send(new_txn(1'b0, 4'd9, page_addr(29'h9999), SID_MAIN, 1'b1, 8'd3));
    end
    wait_done();

    // Part b: downstream interleaves bursts of several IDs on every beat
    r_interleave = 1'b1;
    check_error_gap = 1'b0;
    resp_latency_min = 1;
    resp_latency_max = 1;
    for (int i = 0; i < 60; i++) begin
      send(new_txn(1'b0, 4'(i % 8), page_addr(29'h900 + (i % 8), 64), SID_MAIN, 1'b1, 8'd15));
    end
    bad = new_txn(1'b0, 4'd9, page_addr(29'h9998), SID_MAIN, 1'b1, 8'd3, cycle + 30);
    send(bad);
    wait_done();
    waited = bad.first_resp_cycle - bad.accept_cycle;
    $display("  error burst under interleaving: first beat %0d cycles after accept", waited);
    if (waited > 40) fail($sformatf("error burst waited %0d cycles under interleaving", waited));
  endtask

  // Client-side check that an error burst never splits an open downstream burst while the
  // downstream does not interleave
  bit check_error_gap;
  bit [NUM_IDS-1:0] client_open;
  always @(posedge clk) begin
    if (!rst_n) begin
      client_open = '0;
    end else if (client.r_valid && client.r_ready) begin
      if (check_error_gap && client.r_resp == SLVERR && client_open != '0 &&
          !client_open[client.r_id]) begin
        fail("error burst went out while a downstream burst was open");
      end
      client_open[client.r_id] = !client.r_last;
    end
  end

  task automatic test_not_permitted();
    base_setup();
    // Cached set that is not permitted
    desc_table[1][3] = make_set(1'b1, 1'b1, 14'd5, 16'd7);
    desc_table[1][3].permitted = 1'b0;
    ctx_preload(8'd3, 1'b1);
    // Not cached and not permitted
    desc_table[1][4] = make_set(1'b1, 1'b0, 14'd5, 16'd7);
    desc_table[1][4].permitted = 1'b0;
    // Descriptor read error
    desc_read_error[1][5] = 1'b1;
    // Bare stream
    desc_table[1][6] = make_set(1'b0, 1'b0, 14'd0, 16'd0);
    // World switched off
    world_enable[0] = 1'b0;
    update_cfg();

    send(new_txn(1'b0, 4'd1, page_addr(29'hA00, 8), 8'd3, 1'b1, 8'd3));
    send(new_txn(1'b1, 4'd1, page_addr(29'hA00, 8), 8'd3, 1'b1, 8'd1));
    send(new_txn(1'b0, 4'd2, page_addr(29'hA01), 8'd4, 1'b1, 8'd0));
    send(new_txn(1'b1, 4'd2, page_addr(29'hA01), 8'd4, 1'b1, 8'd2));
    send(new_txn(1'b0, 4'd3, page_addr(29'hA02), 8'd5, 1'b1, 8'd1));
    send(new_txn(1'b0, 4'd3, page_addr(29'hA03), 8'd5, 1'b1, 8'd0));
    send(new_txn(1'b1, 4'd3, page_addr(29'hA04), 8'd5, 1'b1, 8'd0));
    send(new_txn(1'b0, 4'd4, 41'h0_1234_5678, 8'd6, 1'b1, 8'd0));
    send(new_txn(1'b1, 4'd4, 41'h0_ABCD_E000, 8'd6, 1'b1, 8'd1));
    send(new_txn(1'b0, 4'd4, 41'h1_0000_1000, 8'd6, 1'b1, 8'd0));
    send(new_txn(1'b0, 4'd5, page_addr(29'hA05), SID_MAIN, 1'b0, 8'd0));
    send(new_txn(1'b1, 4'd5, page_addr(29'hA05), SID_MAIN, 1'b0, 8'd0));
    wait_done();
    if (count_l2() != 0) fail($sformatf("faulting streams made %0d L2 requests", count_l2()));
  endtask

  task automatic test_perm_rewalk();
    txn_c t;
    int   l2_before;
    base_setup();
    map_page(main_ctx, 29'hB00, PAGE_4K, 28'hB00, perm_read);
    map_page(main_ctx, 29'hB01, PAGE_4K, 28'hB01, perm_clean);
    map_page(main_ctx, 29'hB02, PAGE_4K, 28'hB02, perm_read);
    map_page(main_ctx, 29'hB03, PAGE_4K, 28'hB03, perm_kernel);
    map_page(main_ctx, 29'hB04, PAGE_4K, 28'hB04, perm_read);
    send(new_txn(1'b0, 4'd1, page_addr(29'hB00), SID_MAIN, 1'b1));
    send(new_txn(1'b0, 4'd1, page_addr(29'hB01), SID_MAIN, 1'b1));
    send(new_txn(1'b0, 4'd1, page_addr(29'hB03), SID_MAIN, 1'b1));
    wait_done();

    // Cached entry fails the check: one no_merge request each
    l2_before = count_l2();
    send(new_txn(1'b1, 4'd2, page_addr(29'hB00, 64), SID_MAIN, 1'b1));
    send(new_txn(1'b1, 4'd3, page_addr(29'hB01, 64), SID_MAIN, 1'b1));
    send(new_txn(1'b0, 4'd4, page_addr(29'hB03, 64), SID_MAIN, 1'b1, 8'd0, 0, 1'b0));
    send(new_txn(1'b0, 4'd5, page_addr(29'hB00, 128), SID_MAIN, 1'b1));
    wait_done();
    if (count_l2(1'b0, 1'b1) != 3)
      fail($sformatf("%0d no_merge requests, expected 3", count_l2(1'b0, 1'b1)));
    if (count_l2() - l2_before != 3) fail("a permitted hit made an L2 request");
    foreach (l2_log[i]) begin
      if (l2_log[i].no_merge && l2_log[i].addr[VA_WIDTH-1:PAGE_SHIFT] == 29'hB00 &&
          !l2_log[i].access.write) begin
        fail("no_merge request carries the wrong access");
      end
    end

    // Fill fails the check for a waiting write, passes for a waiting read of the same page
    send(new_txn(1'b1, 4'd6, page_addr(29'hB02), SID_MAIN, 1'b1));
    send(new_txn(1'b0, 4'd7, page_addr(29'hB02, 64), SID_MAIN, 1'b1));
    wait_done();
    if (count_l2_vpn(29'hB02, 1'b0) != 2) fail("fill failing a waiting write did not re-walk it");

    // Tables changed under the re-walk: the write now passes
    send(new_txn(1'b0, 4'd8, page_addr(29'hB04), SID_MAIN, 1'b1));
    wait_done();
    map_page(main_ctx, 29'hB04, PAGE_4K, 28'hB04, perm_all);
    t = new_txn(1'b1, 4'd8, page_addr(29'hB04, 64), SID_MAIN, 1'b1);
    send(t);
    wait_done();
    if (t.down_cycle < 0) fail("write that passes after a re-walk did not go downstream");
  endtask

  task automatic test_prefetch();
    txn_c t;
    base_setup(1'b1, 3'd2);
    map_range(29'hC00, 16, perm_all);
    map_page(main_ctx, 29'h4000, PAGE_2M, 28'h60000, perm_all);
    map_page(main_ctx, 29'h4400, PAGE_2M, 28'h70000, perm_all);

    // Demand install of P prefetches P + 2
    send(new_txn(1'b0, 4'd1, page_addr(29'hC00), SID_MAIN, 1'b1));
    wait_done();
    wait_cycles(20);
    if (count_l2_vpn(29'hC02, 1'b1) != 1) fail("no prefetch of P + 2 after the install of P");
    t = new_txn(1'b0, 4'd1, page_addr(29'hC02, 64), SID_MAIN, 1'b1, 8'd0, cycle + 2);
    send(t);
    wait_done();
    if (count_l2_vpn(29'hC02, 1'b0) != 0) fail("prefetched page still made a demand request");
    if (t.down_cycle - t.accept_cycle != 2) fail("prefetched page did not hit");
    wait_cycles(20);
    // First hit of the prefetched page prefetches the next one
    if (count_l2_vpn(29'hC04, 1'b1) != 1) fail("first hit of a prefetched page did not prefetch");

    // Superpage: next 2 MiB page at distance 2
    send(new_txn(1'b0, 4'd2, page_addr(29'h4000 + 29'h33), SID_MAIN, 1'b1));
    wait_done();
    wait_cycles(20);
    if (count_l2_vpn(29'h4400, 1'b1) != 1) fail("no prefetch of the 2 MiB page two pages on");

    // Already cached: no prefetch
    send(new_txn(1'b0, 4'd3, page_addr(29'hC0A), SID_MAIN, 1'b1));
    wait_done();
    wait_cycles(20);
    send(new_txn(1'b0, 4'd3, page_addr(29'hC08), SID_MAIN, 1'b1));
    wait_done();
    wait_cycles(20);
    if (count_l2_vpn(29'hC0A, 1'b1) != 0) fail("prefetch of a cached page");

    // Prefetch fault is silent; a demand that joined it walks again as demand
    l2_prefetch_latency = 30;
    map_fault(main_ctx, 29'hC0E, FAULT_INVALID);
    send(new_txn(1'b0, 4'd4, page_addr(29'hC0C), SID_MAIN, 1'b1));
    wait_done();
    wait_cycles(8);
    t = new_txn(1'b0, 4'd4, page_addr(29'hC0E), SID_MAIN, 1'b1);
    send(t);
    wait_done();
    if (count_l2_vpn(29'hC0E, 1'b1) != 1) fail("no prefetch of the faulting page");
    if (count_l2_vpn(29'hC0E, 1'b0) != 1) fail("demand on a faulted prefetch did not walk again");
    if (!t.faulted) fail("model: faulting page expected a fault");

    // A prefetch that waits for the L2 counts in the epoch it started in, with no client
    // transaction open
    l2_prefetch_latency = 200;
    map_range(29'hC30, 4, perm_all);
    send(new_txn(1'b0, 4'd7, page_addr(29'hC30), SID_MAIN, 1'b1));
    wait_done();
    wait_cycles(10);
    if (count_l2_vpn(29'hC32, 1'b1) != 1) begin
      fail("no prefetch of P + 2 to hold");
    end else if (open_txns() != 0 || inv.pending != 2'b01) begin
      fail("a prefetch waiting for the L2 does not count in its epoch");
    end
    wait_cycles(250);
    if (inv.pending != 2'b00) fail("pending still set after the prefetch answer");
    l2_prefetch_latency = 30;

    // Distance 0 is taken as 1
    desc_table[1][2] = make_set(1'b1, 1'b1, 14'd5, 16'd7, 1'b1, 3'd0);
    ctx_preload(8'd2, 1'b1);
    map_range(29'hC20, 4, perm_all);
    send(new_txn(1'b0, 4'd6, page_addr(29'hC20), 8'd2, 1'b1));
    wait_done();
    wait_cycles(20);
    if (count_l2_vpn(29'hC21, 1'b1) != 1) fail("prefetch distance 0 did not fetch the next page");

    // Prefetch off in the world: nothing speculative
    world_prefetch[1] = 1'b0;
    update_cfg();
    l2_log.delete();
    l2_take_cycle.delete();
    send(new_txn(1'b0, 4'd5, page_addr(29'hC05), SID_MAIN, 1'b1));
    wait_done();
    wait_cycles(20);
    if (count_l2(1'b1) != 0) fail("prefetch with the world's prefetch switched off");
  endtask

  // A prefetch that started before an epoch bump must not hold the drain of the left epoch
  // while retries of the new epoch keep the second path of the pending pages busy. SID 2
  // shares the main context without prefetch, and its pages answer slowly to keep every
  // pending tag in use. Reads and writes share the tags, so both directions are used to
  // leave room in the read queue for waiting retries.
  task automatic test_prefetch_left_epoch();
    localparam bit [SID_WIDTH-1:0] SID_PLAIN = 8'd2;
    localparam int OLD_PAGES = PEND_TAGS + 2;
    localparam int NEW_PAGES = 3 * PEND_TAGS;
    txn_c old_txns[$];
    txn_c t;
    bit prefetch_held;
    int waited;
    base_setup(1'b1, 3'd1);
    desc_table[1][SID_PLAIN] = make_set(1'b1, 1'b1, 14'd5, 16'd7);
    ctx_preload(SID_PLAIN, 1'b1);
    map_range(29'hD00, 4, perm_all);
    map_range(29'hE00, OLD_PAGES + NEW_PAGES, perm_all);
    for (int i = 0; i < OLD_PAGES + NEW_PAGES; i++) slow_vpn.push_back(29'hE00 + VPN_WIDTH'(i));
    slow_latency = 300;

    // D01 arrives as the prefetch of D00 and stays unused
    send(new_txn(1'b0, 4'd1, page_addr(29'hD00), SID_MAIN, 1'b1));
    wait_done();
    wait_cycles(20);
    if (count_l2_vpn(29'hD01, 1'b1) != 1) fail("no prefetch of D01 to start from");

    // Epoch 0: slow misses take every pending tag and leave retries waiting, then the first
    // hit of D01 starts the prefetch of D02
    for (int i = 0; i < OLD_PAGES; i++) begin
      t = new_txn(i < PEND_TAGS && i[0], 4'(i), page_addr(29'hE00 + VPN_WIDTH'(i)), SID_PLAIN,
                  1'b1);
      old_txns.push_back(t);
      send(t);
    end
    waited = 0;
    while (!(ar_queue.size() == 0 && aw_queue.size() == 0 && dut.u_pages.other_valid &&
             !dut.u_pages.other_prefetch) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200) fail("no retry waited for a pending tag");
    t = new_txn(1'b0, 4'd15, page_addr(29'hD01, 32), SID_MAIN, 1'b1);
    old_txns.push_back(t);
    send(t);
    prefetch_held = 1'b0;
    for (int i = 0; i < 50 && !prefetch_held; i++) begin
      @(posedge clk);
      if (dut.u_pages.p2_valid && dut.u_pages.other_valid && !dut.u_pages.other_prefetch)
        prefetch_held = 1'b1;
    end
    if (!prefetch_held) fail("the prefetch of D02 never waited behind a retry");

    // Epoch 1: more slow misses keep retries waiting long after the old requests are done
    @(negedge clk);
    inv.epoch = 1'b1;
    for (int i = 0; i < NEW_PAGES; i++) begin
      send(new_txn(i[0], 4'(i), page_addr(29'hE00 + VPN_WIDTH'(OLD_PAGES + i)), SID_PLAIN, 1'b1));
    end

    waited = 0;
    while (waited < 5000) begin
      bit old_open;
      old_open = 1'b0;
      foreach (old_txns[i]) if (!old_txns[i].done) old_open = 1'b1;
      if (!old_open) break;
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000) fail("epoch 0 requests never completed");
    waited = 0;
    while (inv.pending[0] && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    if (inv.pending[0]) begin
      fail("pending[0] held after every epoch 0 request completed");
    end else if (ar_queue.size() == 0 && open_txns() == 0) begin
      fail("epoch 1 traffic ended before epoch 0 was checked");
    end
  endtask

  task automatic test_inv_stale();
    txn_c t;
    int   l2_before;
    ctx_t secure_ctx;
    ctx_t other_asid;
    base_setup();
    secure_ctx = model_ctx(desc_table[0][SID_MAIN], 1'b0);
    desc_table[1][2] = make_set(1'b1, 1'b1, 14'd5, 16'd8);
    ctx_preload(8'd2, 1'b1);
    other_asid = model_ctx(desc_table[1][2], 1'b1);
    map_range(29'hD00, 8, perm_all);
    for (int i = 0; i < 8; i++) begin
      map_page(secure_ctx, 29'hD00 + VPN_WIDTH'(i), PAGE_4K, 28'h5D00 + PPN_WIDTH'(i), perm_all);
      map_page(other_asid, 29'hD00 + VPN_WIDTH'(i), PAGE_4K, 28'h6D00 + PPN_WIDTH'(i), perm_all);
    end

    // World flush: secure entries go, normal entries stay
    for (int i = 0; i < 8; i++) begin
      send(new_txn(1'b0, 4'd1, page_addr(29'hD00 + i), SID_MAIN, 1'b1));
      send(new_txn(1'b0, 4'd2, page_addr(29'hD00 + i), SID_MAIN, 1'b0));
    end
    wait_done();
    apply_inv(CMD_INV_WORLD, 1'b0);
    l2_before = count_l2();
    for (int i = 0; i < 8; i++) begin
      send(new_txn(1'b0, 4'd1, page_addr(29'hD00 + i, 64), SID_MAIN, 1'b1));
      send(new_txn(1'b0, 4'd2, page_addr(29'hD00 + i, 64), SID_MAIN, 1'b0));
    end
    wait_done();
    if (count_l2() - l2_before != 8)
      fail($sformatf("world flush: %0d L2 requests, expected 8", count_l2() - l2_before));

    // Address invalidation by ASID, and ASID invalidation
    send(new_txn(1'b0, 4'd3, page_addr(29'hD03), 8'd2, 1'b1));
    wait_done();
    apply_inv(CMD_INV_S1_ADDR, 1'b1, 14'd5, 16'd7, 29'hD02);
    l2_before = count_l2();
    send(new_txn(1'b0, 4'd1, page_addr(29'hD02, 8), SID_MAIN, 1'b1));
    send(new_txn(1'b0, 4'd1, page_addr(29'hD01, 8), SID_MAIN, 1'b1));
    send(new_txn(1'b0, 4'd3, page_addr(29'hD03, 8), 8'd2, 1'b1));
    wait_done();
    if (count_l2() - l2_before != 1) fail("address invalidation cleared the wrong entries");
    apply_inv(CMD_INV_ASID, 1'b1, 14'd5, 16'd7);
    l2_before = count_l2();
    send(new_txn(1'b0, 4'd1, page_addr(29'hD04, 8), SID_MAIN, 1'b1));
    send(new_txn(1'b0, 4'd3, page_addr(29'hD03, 16), 8'd2, 1'b1));
    wait_done();
    if (count_l2() - l2_before != 1) fail("ASID invalidation cleared the wrong entries");
    apply_inv(CMD_INV_VMID, 1'b1, 14'd5);
    l2_before = count_l2();
    send(new_txn(1'b0, 4'd3, page_addr(29'hD03, 24), 8'd2, 1'b1));
    wait_done();
    if (count_l2() - l2_before != 1) fail("VMID invalidation kept an entry of the VMID");

    // Address invalidation for every ASID of the VMID
    send(new_txn(1'b0, 4'd1, page_addr(29'hD05), SID_MAIN, 1'b1));
    send(new_txn(1'b0, 4'd3, page_addr(29'hD05), 8'd2, 1'b1));
    send(new_txn(1'b0, 4'd3, page_addr(29'hD04), 8'd2, 1'b1));
    wait_done();
    apply_inv(CMD_INV_S1_ADDR_VMID, 1'b1, 14'd5, 16'd0, 29'hD05);
    l2_before = count_l2();
    send(new_txn(1'b0, 4'd1, page_addr(29'hD05, 8), SID_MAIN, 1'b1));
    send(new_txn(1'b0, 4'd3, page_addr(29'hD05, 8), 8'd2, 1'b1));
    send(new_txn(1'b0, 4'd3, page_addr(29'hD04, 8), 8'd2, 1'b1));
    wait_done();
    if (count_l2() - l2_before != 2)
      fail("address invalidation of the VMID cleared the wrong entries");

    // Splintered entry: 4 KiB entry of a 1 GiB stage-1 page clears by any address in it
    map_page(main_ctx, 29'h40000, PAGE_4K, 28'h7777, perm_all, 1'b0, PAGE_1G);
    send(new_txn(1'b0, 4'd1, page_addr(29'h40000), SID_MAIN, 1'b1));
    wait_done();
    apply_inv(CMD_INV_S1_ADDR, 1'b1, 14'd5, 16'd7, 29'h4ABCD);
    l2_before = count_l2();
    send(new_txn(1'b0, 4'd1, page_addr(29'h40000, 8), SID_MAIN, 1'b1));
    wait_done();
    if (count_l2() - l2_before != 1) fail("address invalidation kept a splintered entry");

    // Stale fill: the waiting request gets the answer, the entry is not installed
    slow_vpn.push_back(29'hD06);
    slow_latency = 30;
    t = new_txn(1'b0, 4'd1, page_addr(29'hD06, 8), SID_MAIN, 1'b1);
    apply_inv(CMD_INV_ALL, 1'b0);
    send(t);
    wait_cycles(15);
    apply_inv(CMD_INV_S1_ADDR, 1'b1, 14'd1, 16'd1, 29'h0);
    wait_done();
    slow_vpn.delete();
    l2_before = count_l2();
    send(new_txn(1'b0, 4'd1, page_addr(29'hD06, 16), SID_MAIN, 1'b1));
    wait_done();
    if (count_l2() - l2_before != 1) fail("fill marked stale by an invalidation was installed");

    // Fill marked stale by the L2
    l2_force_stale = 1'b1;
    send(new_txn(1'b0, 4'd1, page_addr(29'hD07, 8), SID_MAIN, 1'b1));
    wait_done();
    l2_force_stale = 1'b0;
    l2_before = count_l2();
    send(new_txn(1'b0, 4'd1, page_addr(29'hD07, 16), SID_MAIN, 1'b1));
    wait_done();
    if (count_l2() - l2_before != 1) fail("fill marked stale by the L2 was installed");

    // Epochs: old work keeps pending[0] until it drains, new work counts in epoch 1
    resp_latency_min = 40;
    resp_latency_max = 40;
    send(new_txn(1'b0, 4'd1, page_addr(29'hD01, 64), SID_MAIN, 1'b1));
    wait_cycles(10);
    if (inv.pending != 2'b01) fail("pending[0] not set for an outstanding read");
    @(negedge clk);
    inv.epoch = 1'b1;
    send(new_txn(1'b0, 4'd2, page_addr(29'hD01, 128), SID_MAIN, 1'b1));
    wait_cycles(10);
    if (inv.pending != 2'b11) fail("pending not set for both epochs");
    while (open_txns() > 1) @(posedge clk);
    @(posedge clk);
    if (inv.pending != 2'b10) fail("pending[0] did not clear when epoch 0 drained");
    wait_done();
  endtask

  // An invalidation applied while a page waits in the port for the L2 to take its request.
  // The request must leave marked stale, and the answer must not be installed.
  task automatic test_stale_wait();
    int l2_before;
    map_range(29'hE00, 8, perm_all);
    for (int delay = 0; delay < 6; delay++) begin
      bit [VPN_WIDTH-1:0] vpn;
      bit found;
      vpn = 29'hE00 + VPN_WIDTH'(delay);
      l2_ready_rate = 0;
      l2_before = count_l2();
      send(new_txn(1'b0, 4'd1, page_addr(vpn), SID_MAIN, 1'b1));
      while (!l2.req_valid) @(posedge clk);
      wait_cycles(delay);
      if (delay[0]) apply_inv(CMD_INV_STREAM, 1'b1);
      else apply_inv(CMD_INV_S1_ADDR, 1'b1, 14'd5, 16'd7, 29'h1F000);
      wait_cycles(3);
      l2_ready_rate = 100;
      wait_done();
      found = 1'b0;
      for (int i = l2_before; i < l2_log.size(); i++) begin
        if (l2_log[i].addr[VA_WIDTH-1:PAGE_SHIFT] == vpn) begin
          found = 1'b1;
          if (!l2_log[i].stale)
            fail($sformatf(
                 "L2 request of page %h left unmarked %0d cycles into its wait", vpn, delay));
        end
      end
      if (!found) fail($sformatf("no L2 request for page %h", vpn));
      l2_before = count_l2();
      send(new_txn(1'b0, 4'd2, page_addr(vpn, 64), SID_MAIN, 1'b1));
      wait_done();
      if (count_l2() - l2_before != 1)
        fail($sformatf("answer for page %h marked while it waited was installed", vpn));
    end
  endtask

  // A new request meets a pending page that an invalidation has marked stale, in the cycles
  // around that page's fill. It must send its own L2 request and get the new translation.
  task automatic test_stale_page_join();
    bit [VPN_WIDTH-1:0] vpn;
    int fill_cycle;
    int l2_before;
    txn_c late[$];
    vpn = 29'hE40;
    map_range(vpn, 1, perm_all);
    slow_vpn.push_back(vpn);
    slow_latency = 30;
    stale_page_meets = 0;
    l2_before = count_l2();
    send(new_txn(1'b0, 4'd1, page_addr(vpn), SID_MAIN, 1'b1));
    while (count_l2() == l2_before) @(posedge clk);
    slow_vpn.delete();
    fill_cycle = -1;
    foreach (fill_at[at]) fill_cycle = at;

    // The page table changes and the invalidation of the page is applied
    map_page(main_ctx, vpn, PAGE_4K, 28'h9E40, perm_all);
    apply_inv(CMD_INV_S1_ADDR, 1'b1, 14'd5, 16'd7, vpn);
    for (int i = 0; i < 7; i++) begin
      late.push_back(
          new_txn(1'b0, 4'(2 + i), page_addr(vpn, 16 * i), SID_MAIN, 1'b1, 8'd0, fill_cycle - 4));
      send(late[i]);
    end
    wait_done();
    if (count_l2_vpn(vpn, 1'b0) - 1 < 1) fail("late requests never sent their own L2 request");
    foreach (late[i]) begin
      if (late[i].pa_used[PA_WIDTH-1:PAGE_SHIFT] != 28'h9E40)
        fail($sformatf("request %0d took the stale answer", late[i].seq));
    end
    if (stale_page_meets == 0) fail("no request reached its lookup in the stale page's fill cycle");
    send(new_txn(1'b0, 4'd1, page_addr(vpn, 128), SID_MAIN, 1'b1));
    wait_done();
  endtask

  // A descriptor fetch in flight when INV_STREAM applies answers stale with the old set. The
  // request that waited for it may use that set, marked stale. Requests that arrive after the
  // apply, also in the cycles around the stale answer, fetch again and use the new set.
  task automatic test_stale_descriptor();
    localparam bit [SID_WIDTH-1:0] SID_MOVED = 8'd40;
    ctx_t old_ctx;
    ctx_t new_ctx;
    txn_c first;
    txn_c late[$];
    int answer_cycle;
    int misses_before;
    bit [VPN_WIDTH-1:0] vpn;
    vpn = 29'hE80;
    desc_table[1][SID_MOVED] = make_set(1'b1, 1'b1, 14'd5, 16'd21);
    old_ctx = model_ctx(desc_table[1][SID_MOVED], 1'b1);
    map_page(old_ctx, vpn, PAGE_4K, 28'h1E80, perm_all);
    ctx_latency = 30;
    stale_descriptors = 0;
    misses_before = desc_misses;
    first = new_txn(1'b0, 4'd1, page_addr(vpn), SID_MOVED, 1'b1);
    send(first);
    while (desc_jobs.size() == 0) @(posedge clk);
    answer_cycle = desc_jobs[0].ready_cycle;
    wait_cycles(5);

    // Software moves the stream to a new address space, then invalidates it
    desc_table[1][SID_MOVED] = make_set(1'b1, 1'b1, 14'd5, 16'd22);
    new_ctx = model_ctx(desc_table[1][SID_MOVED], 1'b1);
    map_page(new_ctx, vpn, PAGE_4K, 28'h2E80, perm_all);
    @(negedge clk);
    inv.apply = 1'b1;
    inv.cmd   = '{op: CMD_INV_STREAM, world: 1'b1, sid: SID_MOVED, default: '0};
    @(negedge clk);
    inv.apply = 1'b0;
    for (int i = 0; i < 7; i++) begin
      late.push_back(
          new_txn(
          1'b0, 4'(2 + i), page_addr(vpn, 16 * (i + 1)), SID_MOVED, 1'b1, 8'd0, answer_cycle - 4 + i
          ));
      send(late[i]);
    end
    wait_done();
    if (stale_descriptors != 1) fail($sformatf("%0d stale descriptor answers", stale_descriptors));
    if (desc_misses - misses_before < 2) fail("no descriptor fetch after the invalidation");
    if (first.pa_used[PA_WIDTH-1:PAGE_SHIFT] != 28'h1E80)
      fail("the waiting request did not take the stale answer");
    foreach (late[i]) begin
      if (late[i].pa_used[PA_WIDTH-1:PAGE_SHIFT] != 28'h2E80)
        fail($sformatf("request %0d after the invalidation used the old descriptor", i));
    end
    foreach (l2_log[i]) begin
      if (l2_log[i].ctx == old_ctx && !l2_log[i].stale)
        fail("L2 request with the old descriptor set left unmarked");
      if (l2_log[i].ctx == new_ctx && l2_log[i].stale)
        fail("L2 request with the new descriptor set marked stale");
    end
  endtask

  task automatic test_reset_traffic();
    bit [VPN_WIDTH-1:0] vpn;
    base_setup();
    map_range(29'hE00, 16, perm_all);
    l2_latency_max = 20;
    down_ar_rate = 80;
    resp_latency_max = 10;
    for (int i = 0; i < 200; i++) begin
      send(new_txn(
           chance(
               50
           ),
           4'($urandom_range(
               7
           )),
           page_addr(
               29'hE00 + $urandom_range(15)
           ),
           SID_MAIN,
           1'b1,
           8'($urandom_range(
               3))
           ));
    end
    wait_cycles(60);

    // Reset in mid traffic; every VALID and READY output must stay low
    @(negedge clk);
    rst_n = 1'b0;
    for (int i = 0; i < 6; i++) begin
      @(posedge clk);
      if (client.ar_ready || client.aw_ready || client.w_ready || client.r_valid ||
          client.b_valid || down.ar_valid || down.aw_valid || down.w_valid || down.r_ready ||
          down.b_ready || l2.req_valid || ctx.miss_valid || fault.valid) begin
        fail("a VALID or READY output was high in reset");
      end
    end
    @(negedge clk);
    clear_tb_state();
    for (int i = 0; i < CTX_ENTRIES; i++) ctx_slots[i] = '0;
    ctx.entries = ctx_slots;
    l2_log.delete();
    l2_take_cycle.delete();
    ctx_preload(SID_MAIN, 1'b1);

    // A request in the first cycle out of reset on both channels
    begin
      txn_c r;
      txn_c w;
      vpn = 29'hE05;
      r   = new_txn(1'b0, 4'd1, page_addr(vpn, 8), SID_MAIN, 1'b1, 8'd1);
      w   = new_txn(1'b1, 4'd1, page_addr(vpn, 16), SID_MAIN, 1'b1, 8'd1);
      all_txns.push_back(r);
      all_txns.push_back(w);
      rst_n = 1'b1;
      present_now(r);
      present_now(w);
      @(posedge clk);
      if (!(client.ar_valid && client.ar_ready && client.aw_valid && client.aw_ready)) begin
        fail("first-cycle request after reset was not taken");
      end
    end
    for (int i = 0; i < 100; i++) begin
      send(new_txn(
           chance(
               50
           ),
           4'($urandom_range(
               7
           )),
           page_addr(
               29'hE00 + $urandom_range(15)
           ),
           SID_MAIN,
           1'b1,
           8'($urandom_range(
               3))
           ));
    end
  endtask

  task automatic test_random_mix();
    base_setup(1'b1, 3'd1);
    desc_table[1][2] = make_set(1'b1, 1'b0, 14'd5, 16'd9, 1'b1, 3'd3);
    desc_table[0][3] = make_set(1'b0, 1'b1, 14'd2, 16'd0);
    desc_table[1][4] = make_set(1'b1, 1'b1, 14'd5, 16'd7);
    desc_table[1][4].permitted = 1'b0;
    desc_read_error[1][5] = 1'b1;
    desc_table[1][6] = make_set(1'b0, 1'b0, 14'd0, 16'd0);
    for (int s = 1; s <= 6; s++) begin
      for (int w = 0; w < 2; w++) begin
        ctx_t c;
        c = model_ctx(desc_table[w][s], w[0]);
        for (int p = 0; p < 48; p++) begin
          int kind;
          bit [VPN_WIDTH-1:0] vpn;
          vpn  = 29'hF00 + VPN_WIDTH'(p);
          kind = $urandom_range(99);
          if (kind < 60)
            map_page(c, vpn, PAGE_4K, PPN_WIDTH'($urandom), chance(85) ? perm_all : perm_read);
          else if (kind < 70) map_fault(c, vpn, FAULT_INVALID);
        end
        map_page(c, 29'h10000 + 29'h200 * s, PAGE_2M, PPN_WIDTH'($urandom), perm_all);
        map_page(c, 29'h80000, PAGE_1G, 28'h4000000 >> 0, perm_all, 1'b0, PAGE_1G);
      end
    end
    client_rate = 70;
    w_rate = 70;
    r_ready_rate = 70;
    b_ready_rate = 70;
    down_ar_rate = 70;
    down_aw_rate = 70;
    down_w_rate = 70;
    resp_latency_min = 1;
    resp_latency_max = 30;
    l2_ready_rate = 70;
    l2_latency_min = L2_ANSWER_MIN;
    l2_latency_max = 40;
    l2_stale_rate = 5;
    ctx_ready_rate = 60;
    ctx_latency = 10;
    check_error_gap = 1'b0;
    for (int i = 0; i < 3000; i++) begin
      bit write;
      bit world;
      int sid;
      bit [VA_WIDTH-1:0] addr;
      int kind;
      write = chance(45);
      kind  = $urandom_range(99);
      // Mostly the two translating normal streams, some secure, a few faulting streams
      if (kind < 55) sid = 1;
      else if (kind < 75) sid = 2;
      else if (kind < 85) sid = 3;
      else sid = $urandom_range(6, 4);
      world = (sid == 3) ? 1'b0 : (sid == 1) ? chance(85) : 1'b1;
      kind  = $urandom_range(99);
      if (kind < 70) addr = page_addr(29'hF00 + $urandom_range(47), 64 * $urandom_range(63));
      else if (kind < 85) addr = page_addr(29'h10000 + 29'h200 * sid + $urandom_range(511), 64);
      else addr = page_addr(29'h80000 + $urandom_range(29'h3FFFF), 64);
      if (sid == 6 && chance(20)) addr[VA_WIDTH-1] = 1'b1;
      send(new_txn(
           write,
           4'($urandom_range(
               15
           )),
           addr,
           8'(sid),
           world,
           write ? 8'($urandom_range(
               chance(5) ? 30 : 3
           )) : 8'($urandom_range(
               7
           )),
           0,
           chance(
               90
           ),
           !write && chance(
               10)
           ));
    end
    // Invalidations that change no mapping only move hits to misses
    fork
      begin
        repeat (12) begin
          wait_cycles($urandom_range(600, 200));
          case ($urandom_range(
              3
          ))
            0: apply_inv(CMD_INV_WORLD, 1'($urandom_range(1)));
            1: apply_inv(CMD_INV_ASID, 1'b1, 14'd5, 16'd7);
            2: apply_inv(CMD_INV_S1_ADDR, 1'b1, 14'd5, 16'd7, 29'hF00 + $urandom_range(47));
            default: apply_inv(CMD_INV_ALL, 1'b0);
          endcase
        end
      end
    join_none
  endtask

  // W held back while 16 four-beat writes hit one 2 MiB page. Each AW must still be valid
  // downstream 2 cycles after its handshake, since the order queue has room for all of them.
  task automatic test_w_lag_hits();
    txn_c writes [$];
    int   waited;
    int   late;
    base_setup();
    map_page(main_ctx, 29'h1A00, PAGE_2M, 28'h36000, perm_all);
    send(new_txn(1'b0, 4'd0, page_addr(29'h1A00), SID_MAIN, 1'b1));
    wait_done();

    w_rate = 0;
    for (int i = 0; i < 16; i++) begin
      bit [VA_WIDTH-1:0] addr;
      addr = page_addr(29'h1A00 + VPN_WIDTH'(i * 5), 64 * i);
      writes.push_back(new_txn(1'b1, 4'(i % 4), addr, SID_MAIN, 1'b1, 8'd3, cycle + 2));
      send(writes[i]);
    end
    waited = 0;
    while (writes[15].accept_cycle < 0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(8);

    late = 0;
    foreach (writes[i]) if (writes[i].down_cycle - writes[i].accept_cycle != 2) late++;
    $display("  W lag: %0d of 16 write hits not downstream in exactly 2 cycles", late);
    if (writes[15].accept_cycle < 0) fail("writes were not accepted while W was held back");
    if (late != 0) fail($sformatf("%0d write hits waited for W data of older writes", late));

    w_rate = 100;
    wait_done();
  endtask

  // The port keeps one descriptor ask per stream and world, so a stream that misses while
  // another stream's fetch is in flight sends its own ask and does not wait for that answer.
  task automatic test_desc_other_stream();
    localparam bit [SID_WIDTH-1:0] SID_FIRST = 8'd50;
    ctx_t first_ctx;
    txn_c first;
    txn_c second;
    int   answer_cycle;
    bit   asked;
    desc_table[1][SID_FIRST] = make_set(1'b1, 1'b1, 14'd5, 16'd40);
    first_ctx = model_ctx(desc_table[1][SID_FIRST], 1'b1);
    map_page(first_ctx, 29'hE90, PAGE_4K, 28'h3E90, perm_all);
    map_range(29'hE91, 1, perm_all);

    // Neither stream is cached
    for (int i = 0; i < CTX_ENTRIES; i++) ctx_slots[i] = '0;
    ctx.entries = ctx_slots;
    ctx_victim = 0;
    ctx_latency = 40;

    first = new_txn(1'b0, 4'd1, page_addr(29'hE90), SID_FIRST, 1'b1);
    send(first);
    while (desc_jobs.size() == 0) @(posedge clk);
    answer_cycle = desc_jobs[0].ready_cycle;
    second = new_txn(1'b0, 4'd2, page_addr(29'hE91, 32), SID_MAIN, 1'b1);
    send(second);

    asked = 1'b0;
    while (int'(cycle) < answer_cycle) begin
      @(posedge clk);
      foreach (desc_jobs[i]) if (desc_jobs[i].sid == SID_MAIN && desc_jobs[i].world) asked = 1'b1;
    end
    if (!asked) fail("stream 1 sent no descriptor ask while the fetch of stream 50 was in flight");
    wait_done();
    if (first.pa_used[PA_WIDTH-1:PAGE_SHIFT] != 28'h3E90)
      fail("stream 50 did not get its own translation");
    if (second.pa_used[PA_WIDTH-1:PAGE_SHIFT] != ppn_of(29'hE91))
      fail("stream 1 did not get its own translation");
  endtask

  // ---------------------------------------------------------------------------------------
  // Open-ended stream traffic
  // ---------------------------------------------------------------------------------------

  // Four streams, both worlds, two of them nested. Each stream reads 1 to 3 pages after its
  // last read and writes to one of the 8 pages after it, wrapping within STREAM_PAGES pages.
  localparam int STREAMS = 4;
  localparam int STREAM_PAGES = 400;
  localparam int STREAM_OPEN = 4;
  localparam bit [VPN_WIDTH-1:0] STREAM_BASE = 29'h20000;
  localparam int STREAM_L2_LATENCY_MAX = 160;
  localparam int STREAM_L2_WALKS = 2;

  bit [SID_WIDTH-1:0] stream_sid[STREAMS];
  bit stream_world[STREAMS];

  task automatic stream_setup(bit prefetch);
    for (int s = 0; s < STREAMS; s++) begin
      ctx_t c;
      bit   nested;
      stream_sid[s] = SID_WIDTH'(10 + s / 2);
      stream_world[s] = s[0];
      nested = s == 1 || s == 2;
      desc_table[s[0]][stream_sid[s]] =
          make_set(1'b1, nested, VMID_WIDTH'(20 + s), ASID_WIDTH'(30 + s), prefetch, 3'(1 + s % 3));
      ctx_preload(stream_sid[s], s[0]);
      c = model_ctx(desc_table[s[0]][stream_sid[s]], s[0]);
      // Prefetches run a few pages past the wrap
      for (int p = 0; p < STREAM_PAGES + 8; p++) begin
        map_page(c, STREAM_BASE + VPN_WIDTH'(p), PAGE_4K, PPN_WIDTH'(28'h50000 + 1024 * s + p),
                 perm_all);
      end
    end
    world_prefetch[0] = prefetch;
    world_prefetch[1] = prefetch;
    update_cfg();
    l2_latency_min = L2_ANSWER_MIN;
    l2_latency_max = STREAM_L2_LATENCY_MAX;
    l2_outstanding_limit = STREAM_L2_WALKS;
  endtask

  function automatic void drop_done(ref txn_c open[$]);
    for (int i = open.size() - 1; i >= 0; i--) if (open[i].done) open.delete(i);
  endfunction

  task automatic stream_traffic(int cycles);
    int last_page[STREAMS];
    txn_c open_reads[$];
    txn_c open_writes[$];
    foreach (last_page[s]) last_page[s] = $urandom_range(STREAM_PAGES - 1);
    repeat (cycles) begin
      int   s;
      txn_c t;
      @(posedge clk);
      drop_done(open_reads);
      drop_done(open_writes);
      if (open_reads.size() < STREAM_OPEN && chance(60)) begin
        s = $urandom_range(STREAMS - 1);
        last_page[s] = (last_page[s] + $urandom_range(3, 1)) % STREAM_PAGES;
        t = new_txn(
            1'b0,
            4'($urandom_range(
                15
            )),
            page_addr(
                STREAM_BASE + last_page[s], 64 * $urandom_range(63)
            ),
            stream_sid[s],
            stream_world[s]
        );
        send(t);
        open_reads.push_back(t);
      end
      if (open_writes.size() < STREAM_OPEN && chance(30)) begin
        s = $urandom_range(STREAMS - 1);
        t = new_txn(
            1'b1,
            4'($urandom_range(
                15
            )),
            page_addr(
                STREAM_BASE + (last_page[s] + $urandom_range(
                    8, 1
                )) % STREAM_PAGES,
                64 * $urandom_range(
                    63)
            ),
            stream_sid[s],
            stream_world[s],
            8'($urandom_range(
                1))
        );
        send(t);
        open_writes.push_back(t);
      end
    end
  endtask

  // Read misses keep refilling the low pending slots while the L2 takes a new request only
  // as an old one is answered. Every request must still reach the L2 and go downstream while
  // the traffic goes on. An unsent slot is passed over at most once by every other slot, and
  // each of those waits at most one L2 answer, so a request is downstream within two such
  // rounds even when it waits behind an older write of its ID.
  task automatic test_l2_request_order();
    localparam int TRAFFIC_CYCLES = 20000;
    localparam int WAIT_LIMIT = 2 * (PEND_TAGS + 1) * STREAM_L2_LATENCY_MAX;
    int stop;
    int longest[2];
    int after_stop;
    int l2_writes;
    stream_setup(1'b0);
    stream_traffic(TRAFFIC_CYCLES);
    stop = cycle;
    wait_done();

    longest = '{0, 0};
    after_stop = 0;
    foreach (all_txns[i]) begin
      txn_c t;
      int   waited;
      t = all_txns[i];
      if (t.accept_cycle < 0 || t.down_cycle < 0) continue;
      waited = t.down_cycle - t.accept_cycle;
      if (waited > longest[t.write]) longest[t.write] = waited;
      if (t.down_cycle > stop && t.accept_cycle < stop - WAIT_LIMIT) after_stop++;
    end
    l2_writes = 0;
    foreach (l2_log[i]) if (l2_log[i].access.write) l2_writes++;
    $display("  L2 request order: longest wait read %0d, write %0d cycles (limit %0d), %0d of %0d",
             longest[0], longest[1], WAIT_LIMIT, l2_writes, count_l2());
    $display("  L2 requests for writes, %0d requests downstream only after the traffic stopped",
             after_stop);
    if (longest[0] > WAIT_LIMIT || longest[1] > WAIT_LIMIT) begin
      fail($sformatf(
           "a miss waited %0d cycles to go downstream, limit %0d",
           longest[longest[1]>longest[0]],
           WAIT_LIMIT
           ));
    end
    if (after_stop != 0) begin
      fail($sformatf("%0d requests went downstream only after the traffic stopped", after_stop));
    end
  endtask

  // Prefetching streams under the same steady misses, with the epoch switched now and then as
  // a drain would. Once the last request of the left epoch is answered, its prefetches must
  // still reach the L2 and be answered while the traffic goes on.
  task automatic test_prefetch_drain();
    localparam int TRAFFIC_CYCLES = 30000;
    localparam int DRAIN_LIMIT = PEND_TAGS * (kt_utlb_pkg::PREFETCH_WAIT_LIMIT + 1) *
        STREAM_L2_LATENCY_MAX;
    int stop;
    int drains;
    int longest;
    bit traffic_done;
    stream_setup(1'b1);
    stop = cycle + TRAFFIC_CYCLES;
    drains = 0;
    longest = 0;
    traffic_done = 1'b0;
    fork
      begin
        stream_traffic(TRAFFIC_CYCLES);
        traffic_done = 1'b1;
      end
      while (!traffic_done && !test_failed) begin
        bit left;
        int last_done;
        txn_c older[$];
        wait_cycles($urandom_range(1000, 300));
        if (int'(cycle) > stop - DRAIN_LIMIT) break;
        @(negedge clk);
        left = inv.epoch;
        inv.epoch = !left;
        foreach (all_txns[i])
        if (all_txns[i].accept_cycle >= 0 && !all_txns[i].done) older.push_back(all_txns[i]);
        last_done = cycle;
        while (inv.pending[left]) begin
          @(posedge clk);
          drop_done(older);
          if (older.size() > 0) last_done = cycle;
          else if (int'(cycle) - last_done > DRAIN_LIMIT) break;
        end
        if (inv.pending[left]) begin
          fail($sformatf(
               "epoch %0d still pending %0d cycles after its last request", left, DRAIN_LIMIT));
        end else begin
          drains++;
          if (int'(cycle) - last_done > longest) longest = int'(cycle) - last_done;
        end
      end
    join
    wait_done();
    // The last prefetches may still wait for the L2
    for (int i = 0; i < DRAIN_LIMIT && !idle; i++) @(posedge clk);
    $display("  prefetch drain: %0d drains, longest wait after the last request %0d (limit %0d)",
             drains, longest, DRAIN_LIMIT);
    if (count_l2(1'b1) == 0) fail("no prefetch reached the L2");
    if (drains < 5) fail($sformatf("only %0d drains ended under traffic", drains));
  endtask

  // ---------------------------------------------------------------------------------------
  // Runner
  // ---------------------------------------------------------------------------------------

  string only_test;
  int test_start;
  int unsigned assertion_base;
  int tests_run;
  int tests_failed;

  // An apply of the other world in a fill cycle has the search port, so the request waiting
  // on the fill gets its answer but the page is not installed. The same fill a cycle apart
  // from the apply installs.
  task automatic test_search_port();
    int l2_before;
    l2_latency_min = L2_ANSWER_MIN;
    l2_latency_max = L2_ANSWER_MIN;
    map_range(29'hA00, 2, perm_all);
    for (int k = 0; k < 2; k++) begin
      bit [VPN_WIDTH-1:0] vpn;
      int fill_cycle;
      int handshake;
      vpn = 29'hA00 + VPN_WIDTH'(k);

      // The L2 takes the request in a cycle fixed in advance
      l2_ready_from = int'(cycle) + 1000;
      send(new_txn(1'b0, 4'd1, page_addr(vpn), SID_MAIN, 1'b1));
      while (!l2.req_valid) @(posedge clk);
      handshake = int'(cycle) + 3;
      l2_ready_from = handshake;
      fill_cycle = handshake + L2_ANSWER_MIN - k;
      wait_negedge(fill_cycle);
      inv.apply = 1'b1;
      inv.cmd   = '{op: CMD_INV_WORLD, world: 1'b0, vmid: '0, asid: '0, vpn: '0, sid: '0};
      @(negedge clk);
      inv.apply = 1'b0;
      wait_done();
      if (l2_take_cycle.size() == 0 || l2_take_cycle[l2_take_cycle.size()-1] != handshake)
        fail($sformatf("stimulus: page %h not taken by the L2 in cycle %0d", vpn, handshake));

      l2_before = count_l2();
      send(new_txn(1'b0, 4'd2, page_addr(vpn, 64), SID_MAIN, 1'b1));
      wait_done();
      if (k == 0 && count_l2() - l2_before != 1)
        fail($sformatf(
             "fill in the apply cycle: %0d L2 requests on the next access, expected 1",
             count_l2() - l2_before
             ));
      if (k == 1 && count_l2() - l2_before != 0)
        fail($sformatf(
             "fill after the apply: %0d L2 requests on the next access, expected 0",
             count_l2() - l2_before
             ));
    end
  endtask

  // An invalidation of the page's world is applied in one cycle from just before the L2 takes
  // the request to just after its fill, with the answer at the shortest delay and one later.
  // An apply up to and including the fill cycle keeps the answer out of the micro-TLB. A read
  // and a write that meet the page in its fill cycle take the answer unless the apply came
  // before that cycle, and then they send requests of their own.
  task automatic test_fill_window();
    int pass;
    int joins_before;
    pass = 0;
    joins_before = joins_in_fill_cycle;
    stale_page_meets = 0;
    for (int delay = L2_ANSWER_MIN; delay <= L2_ANSWER_MIN + 1; delay++) begin
      for (int offset = -1; offset <= delay + 1; offset++) begin
        for (int meet = 0; meet < 2; meet++) begin
          bit [VPN_WIDTH-1:0] vpn;
          int handshake;
          int fill;
          int requests;
          int l2_before;
          int expected;
          int taken;
          vpn = 29'h1C00 + VPN_WIDTH'(pass);
          pass++;
          map_range(vpn, 1, perm_all);
          l2_latency_min = delay;
          l2_latency_max = delay;

          // Hold the L2 off, then let it take the request in a known cycle
          l2_ready_from  = int'(cycle) + 1000;
          send(new_txn(1'b0, 4'd1, page_addr(vpn), SID_MAIN, 1'b1));
          while (!l2.req_valid) @(posedge clk);
          handshake = int'(cycle) + 3;
          fill = handshake + delay;
          l2_ready_from = handshake;
          if (meet != 0) begin
            send(new_txn(1'b0, 4'd2, page_addr(vpn, 64), SID_MAIN, 1'b1, 8'd0, fill - 1));
            send(new_txn(1'b1, 4'd3, page_addr(vpn, 128), SID_MAIN, 1'b1, 8'd0, fill - 1));
          end
          wait_negedge(handshake + offset);
          inv.apply = 1'b1;
          inv.cmd = '{
              op: CMD_INV_S1_ADDR,
              world: 1'b1,
              vmid: 14'd5,
              asid: 16'd7,
              vpn: 29'h1F000,
              sid: '0
          };
          @(negedge clk);
          inv.apply = 1'b0;
          wait_done();
          taken = -1;
          foreach (l2_log[i]) begin
            if (taken < 0 && l2_log[i].addr[VA_WIDTH-1:PAGE_SHIFT] == vpn) taken = l2_take_cycle[i];
          end
          if (taken != handshake)
            fail($sformatf(
                 "stimulus: page %h taken by the L2 in cycle %0d, not %0d", vpn, taken, handshake));

          // Requests of the apply cycle are stale themselves and share with no other request
          requests = count_l2_vpn(vpn, 1'b0);
          if (meet != 0) begin
            if ((offset < delay - 1 && requests != 2) || (offset == delay - 1 && requests < 2) ||
                (offset > delay && requests != 1)) begin
              fail($sformatf(
                   "answer in %0d, apply %0d after the handshake: %0d L2 requests for the page",
                   delay,
                   offset,
                   requests
                   ));
            end
          end

          // The next access hits exactly when an answer was installed
          if (meet == 0) expected = (offset <= delay) ? 1 : 0;
          else if (offset == delay - 1) expected = 1;
          else if (offset == delay) expected = -1;
          else expected = 0;
          l2_before = count_l2();
          send(new_txn(1'b0, 4'd4, page_addr(vpn, 256), SID_MAIN, 1'b1));
          wait_done();
          if (expected >= 0 && count_l2() - l2_before != expected)
            fail($sformatf(
                 "answer in %0d, apply %0d after the handshake%s: next access made %0d L2 requests, expected %0d",
                 delay,
                 offset,
                 (meet != 0) ? " with requests in the fill cycle" : "",
                 count_l2() - l2_before,
                 expected
                 ));
          if (meet != 0)
            $display(
                "  answer in %0d, apply %0d after the handshake: %0d L2 requests, next %0d",
                delay,
                offset,
                requests,
                count_l2() - l2_before
            );
        end
      end
    end
    if (joins_in_fill_cycle == joins_before) fail("no request joined a page in its fill cycle");
    if (stale_page_meets == 0) fail("no request met a marked page in its fill cycle");
  endtask

  // Misses that wait behind an older miss of their ID get their answer at the shortest delay
  // long before they may issue. They keep it, issue in order and make no second request.
  task automatic test_fill_behind_id();
    txn_c older[2];
    txn_c younger[2];
    txn_c hit[2];
    int start;
    map_range(29'h1D00, 8, perm_all);
    for (int w = 0; w < 2; w++) begin
      send(new_txn(w[0], 4'd0, page_addr(29'h1D04 + w), SID_MAIN, 1'b1));
      slow_vpn.push_back(29'h1D00 + w);
    end
    wait_done();
    slow_latency = 40;
    start = cycle + 4;
    for (int w = 0; w < 2; w++) begin
      older[w] = new_txn(w[0], 4'(5 + w), page_addr(29'h1D00 + w), SID_MAIN, 1'b1, 8'd1, start);
      younger[w] =
          new_txn(w[0], 4'(5 + w), page_addr(29'h1D02 + w), SID_MAIN, 1'b1, 8'd0, start + 1);
      hit[w] =
          new_txn(w[0], 4'(5 + w), page_addr(29'h1D04 + w, 64), SID_MAIN, 1'b1, 8'd0, start + 2);
      send(older[w]);
      send(younger[w]);
      send(hit[w]);
    end
    wait_done();
    for (int w = 0; w < 2; w++) begin
      if (!(younger[w].down_cycle > older[w].down_cycle))
        fail($sformatf("%s miss passed the older miss of its ID", w ? "write" : "read"));
      if (!(hit[w].down_cycle > younger[w].down_cycle))
        fail($sformatf("%s hit passed the older miss of its ID", w ? "write" : "read"));
      if (count_l2_vpn(29'h1D02 + w, 1'b0) != 1)
        fail($sformatf(
             "%s miss answered while blocked made %0d L2 requests",
             w ? "write" : "read",
             count_l2_vpn(
                 29'h1D02 + w, 1'b0
             )
             ));
    end
  endtask

  task automatic run_test(string name);
    bit timed_out;
    test_name = name;
    test_failed = 1'b0;
    fail_reason = "";
    fail_count = 0;
    timed_out = 1'b0;
    test_start = cycle;
    assertion_base = dut.u_utlb_sva.failures;
    set_default_knobs();
    check_error_gap = 1'b1;
    apply_reset();
    base_setup();
    fork
      begin
        // Each test draws its own stream, so one test's length never shifts another's stimulus
        process::self().srandom(seed + tests_run * 7919);
        case (name)
          "hit_latency": test_hit_latency();
          "l2_hit_latency": test_l2_hit_latency();
          "page_sizes": test_page_sizes();
          "hit_under_miss": test_hit_under_miss();
          "dr01_wbuf": test_dr01_wbuf();
          "dr02_same_cycle": test_dr02_same_cycle();
          "dr10_interleave": test_dr10_interleave();
          "not_permitted": test_not_permitted();
          "perm_rewalk": test_perm_rewalk();
          "prefetch": test_prefetch();
          "prefetch_left_epoch": test_prefetch_left_epoch();
          "inv_stale": test_inv_stale();
          "stale_wait": test_stale_wait();
          "stale_page_join": test_stale_page_join();
          "stale_descriptor": test_stale_descriptor();
          "reset_traffic": test_reset_traffic();
          "random_mix": test_random_mix();
          "w_lag_hits": test_w_lag_hits();
          "desc_other_stream": test_desc_other_stream();
          "search_port": test_search_port();
          "fill_window": test_fill_window();
          "fill_behind_id": test_fill_behind_id();
          "l2_request_order": test_l2_request_order();
          "prefetch_drain": test_prefetch_drain();
          default: fail("unknown test");
        endcase
        end_checks();
      end
      begin
        wait_cycles(WATCHDOG_CYCLES);
        timed_out = 1'b1;
      end
    join_any
    disable fork;
    if (timed_out) fail($sformatf("watchdog after %0d cycles", WATCHDOG_CYCLES));
    if (dut.u_utlb_sva.failures != assertion_base) begin
      fail($sformatf(
           "%0d assertion failures in the bound checker", dut.u_utlb_sva.failures - assertion_base
           ));
    end
    begin
      int faulted;
      faulted = 0;
      foreach (all_txns[i]) if (all_txns[i].faulted) faulted++;
      $display(
          "  %s: %0d requests (%0d faulted), %0d L2 requests (%0d prefetch, %0d no_merge), %0d descriptor misses, %0d cycles",
          name, all_txns.size(), faulted, count_l2(), count_l2(1'b1), count_l2(1'b0, 1'b1),
          desc_misses, int'(cycle) - test_start);
    end
    tests_run++;
    if (test_failed) begin
      tests_failed++;
      $display("RESULT %s FAIL %s", name, fail_reason);
    end else begin
      $display("RESULT %s PASS", name);
    end
  endtask

  int seed;

  initial begin
    string names[$];
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    names = '{
        "hit_latency",
        "l2_hit_latency",
        "page_sizes",
        "hit_under_miss",
        "dr01_wbuf",
        "dr02_same_cycle",
        "dr10_interleave",
        "not_permitted",
        "perm_rewalk",
        "prefetch",
        "prefetch_left_epoch",
        "inv_stale",
        "stale_wait",
        "stale_page_join",
        "stale_descriptor",
        "reset_traffic",
        "random_mix",
        "w_lag_hits",
        "desc_other_stream",
        "search_port",
        "fill_window",
        "fill_behind_id",
        "l2_request_order",
        "prefetch_drain"
    };
    if (!$value$plusargs("TEST=%s", only_test)) only_test = "";
    drive_idle_client();
    rst_n = 1'b0;
    foreach (names[i]) begin
      if (only_test == "" || only_test == names[i]) run_test(names[i]);
    end
    if (tests_run == 0) $display("RESULT %s FAIL no such test", only_test);
    $display(
        "events: %0d masked lookups, %0d joins in a fill cycle, %0d same-cycle read/write shares, %0d forced error bursts",
        masked_lookups_total + masked_lookups, joins_total + joins_in_fill_cycle,
        shared_same_cycle, forced_error_bursts);
    $display(
        "events: %0d late descriptors, %0d cycle-0 descriptor bypasses, %0d retry joins, %0d retry allocations, %0d writes passed",
        late_descriptors, bypassed_descriptors, retry_joins, retry_allocs, writes_passed);
    $display("tb_utlb: %0d tests, %0d failed", tests_run, tests_failed);
    $finish;
  end
endmodule
