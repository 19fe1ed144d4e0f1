// Walker unit testbench
// Testbench processes update their own bookkeeping with blocking assignments,
// and tasks return counts and answers that a test may not need.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_ptw;
  import kt_pkg::*;
  import tb_ptw_pkg::*;

  logic   clk;
  logic   rst_n;
  longint cycle;

  kt_walk_if walk ();
  kt_desc_if desc ();
  kt_axi_if #(
      .ADDR_WIDTH(PA_WIDTH),
      .DATA_WIDTH(T_DATA_WIDTH),
      .ID_WIDTH  (T_ID_WIDTH),
      .USER_WIDTH(1)
  ) table_port ();
  kt_inv_if inv ();
  kt_fault_if fault ();
  logic idle;

  kt_ptw u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .walk(walk),
      .desc(desc),
      .table_port(table_port),
      .inv(inv),
      .fault(fault),
      .idle(idle)
  );

  tb_ptw_mem u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .port (table_port)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Test bookkeeping and the cycle watchdog
  string test_name = "startup";
  string first_error;
  int errors;
  int failed_tests;
  longint deadline;

  function automatic void error(string message);
    if (errors == 0) first_error = message;
    errors++;
    $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  always @(posedge clk) begin
    if (deadline != 0 && cycle > deadline) begin
      $display("RESULT %s FAIL watchdog: no progress by cycle %0d", test_name, cycle);
      $finish;
    end
  end

  // Walk request driver. Requests queue up and are offered in order; valid
  // stays up through a reset so that the first cycle after it is exercised.
  walk_req_t walk_queue[$];
  int walk_stall_cycles;

  always @(posedge clk) begin
    if (rst_n && walk.req_valid && walk.req_ready) void'(walk_queue.pop_front());
    if (rst_n && walk.req_valid && !walk.req_ready) walk_stall_cycles++;
    if (walk_queue.size() > 0) begin
      walk.req_valid <= 1'b1;
      walk.req <= walk_queue[0];
    end else begin
      walk.req_valid <= 1'b0;
    end
  end

  desc_req_t desc_queue[$];

  always @(posedge clk) begin
    if (rst_n && desc.req_valid && desc.req_ready) void'(desc_queue.pop_front());
    if (desc_queue.size() > 0) begin
      desc.req_valid <= 1'b1;
      desc.req <= desc_queue[0];
    end else begin
      desc.req_valid <= 1'b0;
    end
  end

  int rsp_ready_percent = 70;
  bit rsp_hold;

  always @(posedge clk) begin
    walk.rsp_ready <= !rsp_hold && $urandom_range(99) < rsp_ready_percent;
  end

  // Monitors
  typedef struct {
    longint cycle;
    walk_rsp_t rsp;
    bit [NUM_PORTS-1:0] taken;
  } answer_t;

  answer_t answers[$];
  desc_rsp_t desc_answers[$];
  fault_rec_t records[$];
  longint walk_accept_cycle;
  longint desc_accept_cycle;
  longint apply_cycle;

  bit trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n && walk.req_valid && walk.req_ready) begin
      $display("%0d walk port %0d tag %0d addr %h no_merge %0d prefetch %0d", cycle, walk.req.port,
               walk.req.req.tag, walk.req.req.addr, walk.req.req.no_merge, walk.req.req.prefetch);
    end
    if (trace && rst_n && walk.rsp_valid && walk.rsp_ready) begin
      $display("%0d answer mask %b tags %h fault %0d stale %0d", cycle, walk.rsp.port_mask,
               walk.rsp.tags, walk.rsp.fault.cause, walk.rsp.stale);
    end
    if (rst_n && walk.rsp_valid && walk.rsp_ready) answers.push_back('{cycle, walk.rsp, '0});
    if (rst_n && walk.req_valid && walk.req_ready) walk_accept_cycle = cycle;
    if (rst_n && desc.req_valid && desc.req_ready) desc_accept_cycle = cycle;
    if (rst_n && inv.apply) apply_cycle = cycle;
    if (rst_n && desc.rsp_valid) desc_answers.push_back(desc.rsp);
    if (rst_n && fault.valid) records.push_back(fault.record);
    if (!rst_n && (table_port.ar_valid || table_port.r_ready || walk.req_ready ||
                   walk.rsp_valid || desc.req_ready || desc.rsp_valid || fault.valid)) begin
      error("valid or ready output high in reset");
    end
    if (inv.busy) error("busy raised");
  end

  // Helpers
  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    walk_queue.delete();
    desc_queue.delete();
    clocks(4);
    answers.delete();
    desc_answers.delete();
    records.delete();
    rst_n <= 1'b1;
    clocks(1);
  endtask

  task automatic begin_test(string name, longint limit = 400000);
    test_name = name;
    errors = 0;
    first_error = "";
    latency_min = 50;
    latency_max = 400;
    ar_ready_percent = 70;
    rsp_ready_percent = 70;
    rsp_hold = 1'b0;
    inv.apply <= 1'b0;
    inv.epoch <= 1'b0;
    reset_dut();
    reads = 0;
    max_outstanding = 0;
    ar_log.delete();
    walk_stall_cycles = 0;
    deadline = cycle + limit;
  endtask

  task automatic end_test();
    clocks(20);
    foreach (answers[i]) begin
      if (answers[i].taken != answers[i].rsp.port_mask) begin
        error($sformatf(
              "answer at cycle %0d not expected by the test (mask %b, taken %b)",
              answers[i].cycle,
              answers[i].rsp.port_mask,
              answers[i].taken
              ));
      end
    end
    if (records.size() != 0) error($sformatf("%0d fault records not expected", records.size()));
    if (desc_answers.size() != 0) error("descriptor answer not expected");
    if (!idle) error("walker not idle at the end of the test");
    if (u_mem.protocol_errors != 0) error("table-port attributes wrong");
    if (errors == 0) $display("RESULT %s PASS", test_name);
    else begin
      $display("RESULT %s FAIL %s", test_name, first_error);
      failed_tests++;
    end
    deadline = 0;
  endtask

  bit [13:0] next_vmid = 14'd1;

  function automatic tctx_t fresh_ctx(bit world, bit s1_enable, bit s2_enable,
                                      bit [15:0] asid = 16'h0005);
    next_vmid++;
    return new_ctx(world, s1_enable, s2_enable, next_vmid, asid);
  endfunction

  function automatic walk_req_t make_req(tctx_t c, int port, int tag, bit [40:0] va, bit write = 0,
                                         bit exec = 0, bit priv = 1, bit prefetch = 0,
                                         bit no_merge = 0);
    walk_req_t r;
    r = '0;
    r.port = PORT_WIDTH'(port);
    r.req.tag = PEND_TAG_WIDTH'(tag);
    r.req.prefetch = prefetch;
    r.req.no_merge = no_merge;
    r.req.ctx.world = c.world;
    r.req.ctx.s1_enable = c.s1_enable;
    r.req.ctx.s2_enable = c.s2_enable;
    r.req.ctx.vmid = c.vmid;
    r.req.ctx.asid = c.asid;
    r.req.s1_root = c.s1_root;
    r.req.s2_root = c.s2_root;
    r.req.addr = va;
    r.req.access.write = write;
    r.req.access.exec = exec;
    r.req.access.priv = priv;
    r.req.sid = 8'(8'h40 + port);
    return r;
  endfunction

  function automatic result_t model_of(tctx_t c, walk_req_t r);
    return model_walk(c, r.req.addr, r.req.access.write, r.req.access.exec, r.req.access.priv,
                      r.req.no_merge);
  endfunction

  task automatic wait_answer(int port, int tag, output walk_rsp_t rsp, output longint at);
    forever begin
      foreach (answers[i]) begin
        if (answers[i].rsp.port_mask[port] && !answers[i].taken[port] &&
            answers[i].rsp.tags[port] == PEND_TAG_WIDTH'(tag)) begin
          answers[i].taken[port] = 1'b1;
          rsp = answers[i].rsp;
          at = answers[i].cycle;
          return;
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    while (!idle || walk_queue.size() != 0 || desc_queue.size() != 0) @(posedge clk);
    clocks(2);
  endtask

  // Compare an answer with the reference walk. gpa_offset says whether the
  // offset bits of a final-address GPA are compared too.
  function automatic void check_answer(string what, walk_req_t r, walk_rsp_t rsp, result_t exp,
                                       bit gpa_offset = 1);
    logic [VPN_WIDTH-1:0] mask;
    if (exp.cause != C_NONE) begin
      if (int'(rsp.fault.cause) != exp.cause || int'(rsp.fault.stage) != exp.stage) begin
        error($sformatf(
              "%s: fault %0d stage %0d, expected %0d stage %0d",
              what,
              rsp.fault.cause,
              rsp.fault.stage,
              exp.cause,
              exp.stage
              ));
      end else if (exp.stage == 2 && (rsp.fault.implicit != exp.implicit ||
                   (gpa_offset || exp.implicit ? rsp.fault.gpa != exp.gpa :
                    rsp.fault.gpa[40:12] != exp.gpa[40:12]))) begin
        error($sformatf(
              "%s: implicit %0d gpa %h, expected %0d %h",
              what,
              rsp.fault.implicit,
              rsp.fault.gpa,
              exp.implicit,
              exp.gpa
              ));
      end
      return;
    end
    if (rsp.fault.cause != FAULT_NONE) begin
      error($sformatf("%s: unexpected fault %0d stage %0d", what, rsp.fault.cause, rsp.fault.stage
            ));
      return;
    end
    mask = page_mask(page_size_e'(exp.size));
    if (rsp.entry.ctx != r.req.ctx || rsp.entry.vpn != r.req.addr[40:12] ||
        int'(rsp.entry.size) != exp.size || int'(rsp.entry.s1_size) != exp.s1_size ||
        ((rsp.entry.ppn ^ exp.ppn) & mask[PPN_WIDTH-1:0]) != '0 ||
        rsp.entry.is_global != exp.is_global ||
        rsp.entry.perm != {exp.r, exp.w, exp.x, exp.u, exp.d}) begin
      error($sformatf(
            {
              "%s: entry ppn %h size %0d s1_size %0d global %0d perm %b, expected ",
              "ppn %h size %0d s1_size %0d global %0d perm %b"
            },
            what,
            rsp.entry.ppn,
            int'(rsp.entry.size),
            int'(rsp.entry.s1_size),
            rsp.entry.is_global,
            rsp.entry.perm,
            exp.ppn,
            exp.size,
            exp.s1_size,
            exp.is_global,
            {
              exp.r, exp.w, exp.x, exp.u, exp.d
            }
            ));
    end
  endfunction

  // Check the one fault record of a faulting walk against its first demand requester
  task automatic check_record(string what, walk_req_t r, walk_rsp_t rsp);
    clocks(3);
    if (records.size() != 1) begin
      error($sformatf("%s: %0d fault records, expected 1", what, records.size()));
      records.delete();
      return;
    end
    if (records[0].cause != rsp.fault.cause || records[0].stage != rsp.fault.stage ||
        records[0].implicit != rsp.fault.implicit || records[0].gpa != rsp.fault.gpa ||
        records[0].world != r.req.ctx.world || records[0].port != r.port ||
        records[0].sid != r.req.sid || records[0].addr != r.req.addr ||
        records[0].access != r.req.access || records[0].vmid != r.req.ctx.vmid ||
        records[0].asid != r.req.ctx.asid) begin
      error($sformatf("%s: fault record fields differ from the walk and its requester", what));
    end
    records.delete();
  endtask

  // One walk alone: returns its answer, its table reads and its cycles
  task automatic run_walk(string what, tctx_t c, walk_req_t r, output walk_rsp_t rsp,
                          output int walk_reads, output longint cycles);
    result_t exp;
    int reads_before;
    longint start;
    longint at;
    exp = model_of(c, r);
    reads_before = reads;
    start = cycle;
    walk_queue.push_back(r);
    wait_answer(int'(r.port), int'(r.req.tag), rsp, at);
    wait_idle();
    walk_reads = reads - reads_before;
    cycles = at - start;
    check_answer(what, r, rsp, exp);
    if (rsp.fault.cause != FAULT_NONE && !r.req.prefetch) check_record(what, r, rsp);
  endtask

  task automatic check_walk(string what, tctx_t c, walk_req_t r, int expected_reads = -1);
    walk_rsp_t rsp;
    int walk_reads;
    longint cycles;
    run_walk(what, c, r, rsp, walk_reads, cycles);
    if (expected_reads >= 0 && walk_reads != expected_reads) begin
      error($sformatf("%s: %0d table reads, expected %0d", what, walk_reads, expected_reads));
    end
  endtask

  // Data mappings. Guest and physical data pages come from regions of their
  // own, so a superpage never lands on a stage-2 table of a stage-1 table page.
  bit [28:0] data_gpa_next = 29'h0400_0000;
  bit [27:0] data_pa_next = 28'h0800_0000;

  function automatic bit [28:0] data_gpa(int level);
    bit [28:0] size;
    bit [28:0] page;
    size = 29'h1 << (9 * level);
    page = ((data_gpa_next + size - 1) / size) * size;
    data_gpa_next = page + size;
    return page;
  endfunction

  function automatic bit [27:0] data_pa(int level);
    bit [27:0] size;
    bit [27:0] page;
    size = 28'h1 << (9 * level);
    page = ((data_pa_next + size - 1) / size) * size;
    data_pa_next = page + size;
    return page;
  endfunction

  function automatic bit [28:0] low_bits(bit [28:0] page, int level);
    return page & ((29'h1 << (9 * level)) - 1);
  endfunction

  // Map the page of va through stage 1 at s1_level and stage 2 at s2_level;
  // returns the final guest page. The guest region is sized for the larger
  // of the two pages, so a stage-2 superpage covers no other mapping.
  function automatic bit [28:0] map_page(tctx_t c, bit [40:0] va, int s1_level, int s2_level,
                                         bit [7:0] s1_flags = F_LEAF, bit [7:0] s2_flags = F_LEAF);
    bit [28:0] va_page;
    bit [28:0] final_page;
    va_page = va[40:12];
    final_page = va_page;
    if (c.s1_enable) begin
      bit [28:0] base;
      base = c.s2_enable ?
          data_gpa(s1_level > s2_level ? s1_level : s2_level) : {1'b0, data_pa(s1_level)};
      s1_map(c, va_page & ~low_bits('1, s1_level), 44'(base), s1_level, s1_flags);
      final_page = base | low_bits(va_page, s1_level);
    end
    if (c.s2_enable) begin
      s2_map(c, final_page & ~low_bits('1, s2_level), data_pa(s2_level), s2_level, s2_flags);
    end
    return final_page;
  endfunction

  function automatic bit [40:0] random_va(int region);
    return {3'b000, 8'(region), 18'($urandom), 12'($urandom)};
  endfunction

  function automatic bit [40:0] random_gpa();
    bit [28:0] page;
    page = data_gpa(2);
    return {page | 29'($urandom_range(262143)), 12'($urandom)};
  endfunction

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  // Every page size at both stages, and each stage alone
  task automatic test_page_sizes();
    tctx_t c;
    walk_rsp_t rsp;
    int walk_reads;
    longint cycles;
    walk_req_t r;
    begin_test("page_sizes");
    for (int s1_level = 0; s1_level < 3; s1_level++) begin
      for (int s2_level = 0; s2_level < 3; s2_level++) begin
        c = fresh_ctx(1'b1, 1'b1, 1'b1);
        r = make_req(c, 0, 1, random_va(1));
        void'(map_page(c, r.req.addr, s1_level, s2_level));
        run_walk($sformatf("nested s1 level %0d s2 level %0d", s1_level, s2_level), c, r, rsp,
                 walk_reads, cycles);
        if (int'(rsp.entry.size) != (s1_level < s2_level ? s1_level : s2_level) ||
            int'(rsp.entry.s1_size) != s1_level) begin
          error($sformatf(
                "s1 level %0d s2 level %0d: size %0d s1_size %0d",
                s1_level,
                s2_level,
                rsp.entry.size,
                rsp.entry.s1_size
                ));
        end
      end
      c = fresh_ctx(1'b0, 1'b1, 1'b0);
      r = make_req(c, 1, 2, random_va(2));
      void'(map_page(c, r.req.addr, s1_level, 0));
      run_walk($sformatf("stage 1 alone level %0d", s1_level), c, r, rsp, walk_reads, cycles);
      if (int'(rsp.entry.size) != s1_level || int'(rsp.entry.s1_size) != s1_level) begin
        error($sformatf("stage 1 level %0d: size %0d", s1_level, rsp.entry.size));
      end
      c = fresh_ctx(1'b1, 1'b0, 1'b1);
      r = make_req(c, 2, 3, random_gpa());
      void'(map_page(c, r.req.addr, 0, s1_level));
      run_walk($sformatf("stage 2 alone level %0d", s1_level), c, r, rsp, walk_reads, cycles);
      if (int'(rsp.entry.size) != s1_level || int'(rsp.entry.s1_size) != s1_level) begin
        error($sformatf(
              "stage 2 level %0d: size %0d s1_size %0d", s1_level, rsp.entry.size, rsp.entry.s1_size
              ));
      end
    end
    end_test();
  endtask

  // A 1 GiB stage-1 page over 4 KiB stage-2 pages gives 4 KiB entries
  task automatic test_s1_1g_over_s2_4k();
    tctx_t c;
    bit [28:0] guest;
    bit [27:0] frame[2];
    bit [40:0] va;
    int offset[2];
    walk_rsp_t rsp;
    int walk_reads;
    longint cycles;
    walk_req_t r;
    begin_test("s1_1g_over_s2_4k");
    c = fresh_ctx(1'b1, 1'b1, 1'b1);
    guest = data_gpa(2);
    va = {3'b000, 8'd7, 30'h0};
    s1_map(c, va[40:12], 44'(guest), 2, F_LEAF);
    offset[0] = 5;
    offset[1] = 200000;
    for (int i = 0; i < 2; i++) begin
      frame[i] = data_pa(0);
      s2_map(c, guest + 29'(offset[i]), frame[i], 0, F_LEAF);
    end
    for (int i = 0; i < 2; i++) begin
      r = make_req(c, i, 4, va + 41'(offset[i] * 4096 + 8));
      run_walk($sformatf("page %0d", i), c, r, rsp, walk_reads, cycles);
      if (rsp.entry.size != PAGE_4K || rsp.entry.s1_size != PAGE_1G ||
          rsp.entry.ppn != frame[i]) begin
        error($sformatf(
              "page %0d: size %0d s1_size %0d ppn %h, expected 4K, 1G, %h",
              i,
              rsp.entry.size,
              rsp.entry.s1_size,
              rsp.entry.ppn,
              frame[i]
              ));
      end
    end
    end_test();
  endtask

  // A cold nested walk reads 15 PTEs
  task automatic test_cold_nested_15();
    tctx_t c;
    walk_rsp_t rsp;
    int walk_reads;
    longint cycles;
    walk_req_t r;
    result_t exp;
    begin_test("cold_nested_15");
    latency_min = 100;
    latency_max = 100;
    ar_ready_percent = 100;
    rsp_ready_percent = 100;
    c = fresh_ctx(1'b1, 1'b1, 1'b1);
    r = make_req(c, 0, 0, random_va(3));
    void'(map_page(c, r.req.addr, 0, 0));
    exp = model_of(c, r);
    if (exp.reads != 15) error($sformatf("reference walk reads %0d, expected 15", exp.reads));
    run_walk("cold", c, r, rsp, walk_reads, cycles);
    if (walk_reads != 15) error($sformatf("cold nested walk read %0d PTEs", walk_reads));
    $display("MEASURE tb_ptw cold_nested_reads %0d", walk_reads);
    $display("MEASURE tb_ptw cold_nested_cycles %0d at 100-cycle read latency", cycles);
    $display("MEASURE tb_ptw cold_nested_overhead_per_read %0.1f cycles",
             real'(cycles - 15 * 100) / 15.0);
    end_test();
  endtask

  // Walk caches: a second walk in the same 2 MiB region
  task automatic test_pwc_hits();
    tctx_t c;
    bit [40:0] va;
    bit [28:0] guest;
    walk_rsp_t rsp;
    int walk_reads;
    longint cycles;
    begin_test("pwc_hits");
    latency_min = 60;
    latency_max = 60;

    // Stage-2 data on a 2 MiB page: the cold walk reads two stage-2 PTEs for
    // the final GPA instead of three, and the second walk one stage-1 PTE
    c = fresh_ctx(1'b1, 1'b1, 1'b1);
    va = {3'b000, 8'd9, 9'd3, 9'd40, 12'h010};
    guest = data_gpa(1);
    s1_map(c, va[40:12], 44'(guest + 29'd40), 0, F_LEAF);
    s1_map(c, va[40:12] + 29'd1, 44'(guest + 29'd41), 0, F_LEAF);
    s1_map(c, va[40:12] + 29'd512, 44'(guest + 29'd300), 0, F_LEAF);
    s2_map(c, guest, data_pa(1), 1, F_LEAF);
    check_walk("nested cold", c, make_req(c, 0, 0, va), 14);
    run_walk("nested same 2 MiB", c, make_req(c, 0, 1, va + 41'h1000), rsp, walk_reads, cycles);
    if (walk_reads != 1)
      error($sformatf("nested same 2 MiB: %0d table reads, expected 1", walk_reads));
    $display("MEASURE tb_ptw pwc_hit_reads %0d", walk_reads);
    $display("MEASURE tb_ptw pwc_hit_cycles %0d at 60-cycle read latency", cycles);

    // Another 2 MiB region of the same 1 GiB: level-1 pointer hit, new
    // level-0 table translated by stage 2, final GPA hits the 2 MiB leaf
    check_walk("nested upper pointer hit", c, make_req(c, 0, 2, va + 41'h20_0000), 5);

    // Stage-2 data on 4 KiB pages: the final GPA misses
    c  = fresh_ctx(1'b1, 1'b1, 1'b1);
    va = {3'b000, 8'd10, 9'd3, 9'd40, 12'h010};
    void'(map_page(c, va, 0, 0));
    void'(map_page(c, va + 41'h1000, 0, 0));
    check_walk("nested 4K cold", c, make_req(c, 1, 0, va), 15);
    check_walk("nested 4K same 2 MiB", c, make_req(c, 1, 1, va + 41'h1000), 4);

    // Stage 1 alone
    c  = fresh_ctx(1'b0, 1'b1, 1'b0);
    va = {3'b000, 8'd11, 9'd3, 9'd40, 12'h010};
    void'(map_page(c, va, 0, 0));
    void'(map_page(c, va + 41'h1000, 0, 0));
    check_walk("stage 1 cold", c, make_req(c, 2, 0, va), 3);
    check_walk("stage 1 same 2 MiB", c, make_req(c, 2, 1, va + 41'h1000), 1);

    // Stage 2 alone on a 2 MiB page: the leaf cache answers without a read
    c  = fresh_ctx(1'b1, 1'b0, 1'b1);
    va = {data_gpa(1), 12'h0} + 41'h3_4010;
    void'(map_page(c, va, 0, 1));
    check_walk("stage 2 cold", c, make_req(c, 3, 0, va), 2);
    check_walk("stage 2 same 2 MiB", c, make_req(c, 3, 1, va + 41'h1000), 0);
    end_test();
  endtask

  // Fault cases, each on its own context
  typedef enum {
    ACCESS_READ,
    ACCESS_WRITE,
    ACCESS_EXEC,
    ACCESS_USER_READ,
    ACCESS_USER_WRITE
  } access_kind_e;

  task automatic fault_case(string name, tctx_t c, bit [40:0] va, access_kind_e kind, bit no_merge,
                            int cause, int stage, bit implicit = 0);
    walk_req_t r;
    walk_rsp_t rsp;
    int walk_reads;
    longint cycles;
    r = make_req(
        c,
        2,
        5,
        va,
        kind == ACCESS_WRITE || kind == ACCESS_USER_WRITE,
        kind == ACCESS_EXEC,
        !(kind == ACCESS_USER_READ || kind == ACCESS_USER_WRITE),
        1'b0,
        no_merge
    );
    run_walk(name, c, r, rsp, walk_reads, cycles);
    if (int'(rsp.fault.cause) != cause || int'(rsp.fault.stage) != stage ||
        (cause != C_NONE && stage == 2 && rsp.fault.implicit != implicit)) begin
      error($sformatf(
            "%s: fault %0d stage %0d implicit %0d, case expects %0d stage %0d",
            name,
            rsp.fault.cause,
            rsp.fault.stage,
            rsp.fault.implicit,
            cause,
            stage
            ));
    end
  endtask

  // A nested context with va mapped through 4 KiB pages at both stages
  function automatic tctx_t nested(bit [40:0] va, int s1_level = 0, int s2_level = 0,
                                   bit [7:0] s1_flags = F_LEAF, bit [7:0] s2_flags = F_LEAF);
    tctx_t c;
    c = fresh_ctx(1'b1, 1'b1, 1'b1, 16'h0011);
    void'(map_page(c, va, s1_level, s2_level, s1_flags, s2_flags));
    return c;
  endfunction

  function automatic void patch(bit [39:0] addr, bit [63:0] set_bits, bit [63:0] clear_bits);
    mem_write(addr, (mem_read(addr) | set_bits) & ~clear_bits);
  endfunction

  task automatic test_faults();
    tctx_t c;
    bit [40:0] va;
    bit [39:0] addr;
    bit [28:0] table_page;
    begin_test("faults");
    va = {3'b000, 8'd20, 18'h0_1234, 12'h468};

    // Checks on stage-1 PTEs
    c  = nested(va);
    patch(s1_pte_addr(c, va, 2), 0, 64'(F_V));
    fault_case("s1 pointer V clear", c, va, ACCESS_READ, 0, C_INVALID, 1);
    c = nested(va);
    mem_write(s1_pte_addr(c, va, 1), make_pte(44'h0, F_V | F_W));
    fault_case("s1 W without R", c, va, ACCESS_READ, 0, C_INVALID, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 0), 64'h1 << 60, 0);
    fault_case("s1 reserved bits", c, va, ACCESS_READ, 0, C_RESERVED, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 0), 0, 64'(F_R) | 64'(F_W) | 64'(F_X));
    fault_case("s1 pointer at level 0", c, va, ACCESS_READ, 0, C_INVALID, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 2), 64'(F_A), 0);
    fault_case("s1 pointer with A", c, va, ACCESS_READ, 0, C_RESERVED, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 1), 64'(F_U), 0);
    fault_case("s1 pointer with U", c, va, ACCESS_READ, 0, C_RESERVED, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 1), 64'(F_D), 0);
    fault_case("s1 pointer with D", c, va, ACCESS_READ, 0, C_RESERVED, 1);
    c = nested(va, 1, 1);
    patch(s1_pte_addr(c, va, 1), 64'h1 << 10, 0);
    fault_case("s1 misaligned 2M", c, va, ACCESS_READ, 0, C_INVALID, 1);
    c = nested(va, 2, 2);
    patch(s1_pte_addr(c, va, 2), 64'h1 << 19, 0);
    fault_case("s1 misaligned 1G", c, va, ACCESS_READ, 0, C_INVALID, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 0), 64'h1 << (10 + 29), 0);
    fault_case("s1 leaf GPA range", c, va, ACCESS_READ, 0, C_ADDRESS, 1);
    c = fresh_ctx(1'b1, 1'b1, 1'b0);
    void'(map_page(c, va, 0, 0));
    patch(s1_pte_addr(c, va, 0), 64'h1 << (10 + 28), 0);
    fault_case("s1 leaf PA range", c, va, ACCESS_READ, 0, C_ADDRESS, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 2), 64'h1 << 50, 0);
    fault_case("s1 pointer range", c, va, ACCESS_READ, 0, C_ADDRESS, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 0), 0, 64'(F_A));
    fault_case("s1 A clear", c, va, ACCESS_READ, 0, C_ACCESS_FLAG, 1);
    c = nested(va);
    fault_case("VA bits 40:39 not bit 38", c, va | (41'h1 << 39), ACCESS_READ, 0, C_ADDRESS, 1);
    c = fresh_ctx(1'b1, 1'b0, 1'b0);
    fault_case("bare address bit 40", c, va | (41'h1 << 40), ACCESS_READ, 0, C_ADDRESS, 0);

    // Checks on stage-2 PTEs, implicit and final
    c = nested(va);
    patch(s2_pte_addr(c, s1_pte_gpa(c, va, 2), 2), 0, 64'(F_V));
    fault_case("s2 root V clear for the s1 root", c, va, ACCESS_READ, 0, C_INVALID, 2, 1);
    c = nested(va);
    patch(s2_pte_addr(c, s1_pte_gpa(c, va, 1), 0), 0, 64'(F_U));
    fault_case("s2 U clear for an s1 table", c, va, ACCESS_READ, 0, C_PERMISSION, 2, 1);
    c = nested(va);
    patch(s2_pte_addr(c, s1_pte_gpa(c, va, 0), 0), 64'(F_X), 64'(F_R) | 64'(F_W));
    fault_case("s2 R clear for an s1 table", c, va, ACCESS_READ, 0, C_PERMISSION, 2, 1);

    // The same, with the stage-2 leaf already cached by a walk whose final
    // GPA is that table page
    c = nested(va);
    table_page = 29'(s1_pte_gpa(c, va, 0) >> 12);
    patch(s2_pte_addr(c, {table_page, 12'h0}, 0), 64'(F_X), 64'(F_R) | 64'(F_W));
    s1_map(c, va[40:12] ^ 29'h4_0000, 44'(table_page), 0, F_LEAF);
    fault_case("walk to an execute-only table page", c, va ^ (41'h4_0000 << 12), ACCESS_EXEC, 0,
               C_NONE, 0);
    fault_case("s2 cached leaf without R for an s1 table", c, va, ACCESS_READ, 0, C_PERMISSION, 2,
               1);
    c = nested(va);
    patch(s2_pte_addr(c, {s1_leaf_gpa(c, va), va[11:0]}, 0), 0, 64'(F_A));
    fault_case("s2 final A clear", c, va, ACCESS_READ, 0, C_ACCESS_FLAG, 2, 0);
    c = nested(va);
    patch(s2_pte_addr(c, {s1_leaf_gpa(c, va), va[11:0]}, 0), 64'h1 << (10 + 28), 0);
    fault_case("s2 final PA range", c, va, ACCESS_READ, 0, C_ADDRESS, 2, 0);
    c = nested(va, 0, 1);
    patch(s2_pte_addr(c, {s1_leaf_gpa(c, va), va[11:0]}, 1), 64'h1 << 12, 0);
    fault_case("s2 final misaligned 2M", c, va, ACCESS_READ, 0, C_INVALID, 2, 0);
    c = nested(va);
    patch(s2_pte_addr(c, {s1_leaf_gpa(c, va), va[11:0]}, 1), 64'(F_D), 0);
    fault_case("s2 pointer with D", c, va, ACCESS_READ, 0, C_RESERVED, 2, 0);
    c = nested(va);
    patch(s2_pte_addr(c, {s1_leaf_gpa(c, va), va[11:0]}, 2), 64'h1 << 45, 0);
    fault_case("s2 pointer range", c, va, ACCESS_READ, 0, C_ADDRESS, 2, 0);

    // Bus errors
    c = nested(va);
    inject_error(s1_pte_addr(c, va, 1), RESP_SLVERR);
    fault_case("SLVERR on an s1 PTE", c, va, ACCESS_READ, 0, C_BUS, 1);
    c = nested(va);
    inject_error(s2_pte_addr(c, {s1_leaf_gpa(c, va), va[11:0]}, 0), RESP_DECERR);
    fault_case("DECERR on a final s2 PTE", c, va, ACCESS_READ, 0, C_BUS, 2, 0);
    c = nested(va);
    inject_error(s2_pte_addr(c, s1_pte_gpa(c, va, 2), 2), RESP_SLVERR);
    fault_case("SLVERR on an implicit s2 PTE", c, va, ACCESS_READ, 0, C_BUS, 2, 1);

    // Order of the checks within one PTE and along the walk
    c = nested(va);
    addr = s1_pte_addr(c, va, 1);
    inject_error(addr, RESP_SLVERR);
    patch(addr, 0, 64'(F_V));
    fault_case("order: bus before V", c, va, ACCESS_READ, 0, C_BUS, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 1), 64'h1 << 63, 64'(F_V));
    fault_case("order: V before reserved", c, va, ACCESS_READ, 0, C_INVALID, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 0), 64'h1 << 56, 64'(F_R) | 64'(F_W) | 64'(F_X));
    fault_case("order: reserved before level-0 pointer", c, va, ACCESS_READ, 0, C_RESERVED, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 0), 0, 64'(F_R) | 64'(F_W) | 64'(F_X));
    fault_case("order: level-0 pointer before A on a pointer", c, va, ACCESS_READ, 0, C_INVALID, 1);
    c = nested(va, 1, 1);
    patch(s1_pte_addr(c, va, 1), 64'h1 << 10 | 64'h1 << 40, 0);
    fault_case("order: misaligned before range", c, va, ACCESS_READ, 0, C_INVALID, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 0), 64'h1 << 40, 64'(F_A));
    fault_case("order: range before A", c, va, ACCESS_READ, 0, C_ADDRESS, 1);
    c = nested(va);
    patch(s2_pte_addr(c, {s1_leaf_gpa(c, va), va[11:0]}, 0), 0, 64'(F_A) | 64'(F_U));
    fault_case("order: A before U at stage 2", c, va, ACCESS_READ, 0, C_ACCESS_FLAG, 2, 0);
    c = nested(va);
    patch(s2_pte_addr(c, s1_pte_gpa(c, va, 1), 0), 0, 64'(F_U) | 64'(F_R) | 64'(F_W));
    patch(s2_pte_addr(c, s1_pte_gpa(c, va, 1), 0), 64'(F_X), 0);
    fault_case("order: U before implicit R", c, va, ACCESS_READ, 0, C_PERMISSION, 2, 1);
    c = nested(va);
    patch(s1_pte_addr(c, va, 0), 0, 64'(F_A));
    patch(s2_pte_addr(c, {s1_leaf_gpa(c, va), va[11:0]}, 0), 0, 64'(F_V));
    fault_case("order: s1 leaf before final s2", c, va, ACCESS_READ, 0, C_ACCESS_FLAG, 1);
    c = nested(va, 0, 0, F_LEAF & ~F_W);
    patch(s2_pte_addr(c, {s1_leaf_gpa(c, va), va[11:0]}, 0), 0, 64'(F_V));
    fault_case("order: walk fault before access check", c, va, ACCESS_WRITE, 1, C_INVALID, 2);

    // Access checks of no_merge walks, and the leaf of an ordinary walk
    c = nested(va, 0, 0, F_LEAF & ~F_U);
    fault_case("no_merge user read of U clear", c, va, ACCESS_USER_READ, 1, C_PERMISSION, 1);
    c = nested(va, 0, 0, F_LEAF & ~F_U);
    fault_case("no_merge privileged read of U clear", c, va, ACCESS_READ, 1, C_NONE, 0);
    c = nested(va, 0, 0, F_V | F_X | F_U | F_A);
    fault_case("no_merge read of execute-only", c, va, ACCESS_READ, 1, C_PERMISSION, 1);
    c = nested(va, 0, 0, F_LEAF & ~F_X);
    fault_case("no_merge exec without X", c, va, ACCESS_EXEC, 1, C_PERMISSION, 1);
    c = nested(va, 0, 0, F_V | F_R | F_U | F_A | F_D);
    fault_case("no_merge write to read-only", c, va, ACCESS_WRITE, 1, C_PERMISSION, 1);
    c = nested(va, 0, 0, F_LEAF & ~F_D);
    fault_case("no_merge write with D clear", c, va, ACCESS_WRITE, 1, C_DIRTY, 1);
    c = nested(va, 0, 0, F_LEAF, F_LEAF & ~F_W);
    fault_case("no_merge write, s2 read-only", c, va, ACCESS_WRITE, 1, C_PERMISSION, 2);
    c = nested(va, 0, 0, F_LEAF, F_LEAF & ~F_D);
    fault_case("no_merge write, s2 D clear", c, va, ACCESS_WRITE, 1, C_DIRTY, 2);
    c = nested(va, 0, 0, F_LEAF, F_LEAF & ~F_X);
    fault_case("no_merge exec, s2 without X", c, va, ACCESS_EXEC, 1, C_PERMISSION, 2);
    c = nested(va, 0, 0, F_LEAF & ~F_D, F_LEAF & ~F_W);
    fault_case("order: s1 D before s2 W", c, va, ACCESS_WRITE, 1, C_DIRTY, 1);
    c = nested(va, 0, 0, F_V | F_R | F_A | F_D);
    fault_case("order: s1 U before s1 W", c, va, ACCESS_USER_WRITE, 1, C_PERMISSION, 1);
    c = nested(va);
    fault_case("no_merge allowed", c, va, ACCESS_WRITE, 1, C_NONE, 0);
    c = nested(va, 0, 0, F_LEAF & ~F_D);
    fault_case("ordinary write with D clear returns the leaf", c, va, ACCESS_WRITE, 0, C_NONE, 0);
    c = nested(va, 0, 0, F_LEAF, F_V | F_X | F_U | F_A);
    fault_case("ordinary read of s2 execute-only returns the leaf", c, va, ACCESS_READ, 0, C_NONE,
               0);
    end_test();
  endtask

  // Guest page that stage 1 gives for va
  function automatic bit [28:0] s1_leaf_gpa(tctx_t c, bit [40:0] va);
    bit [63:0] entry;
    for (int level = 0; level < 3; level++) begin
      entry = mem_read(s1_pte_addr(c, va, level));
      if (entry[0] && entry[3:1] != 3'b000) begin
        return 29'((entry[53:10] & ~((44'h1 << (9 * level)) - 1)) |
                   (44'(va[40:12]) & ((44'h1 << (9 * level)) - 1)));
      end
    end
    return '0;
  endfunction

  // The four stage-enable combinations in both worlds, with their read counts
  task automatic test_stage_enables();
    tctx_t c;
    walk_req_t r;
    int expected[4] = '{0, 3, 3, 15};
    int first;
    begin_test("stage_enables");
    for (int world = 0; world < 2; world++) begin
      for (int mode = 0; mode < 4; mode++) begin
        c = fresh_ctx(1'(world), mode[0], mode[1]);
        if (mode == 0) r = make_req(c, 0, mode, {1'b0, 28'($urandom), 12'h123});
        else if (mode == 2) r = make_req(c, 0, mode, random_gpa());
        else r = make_req(c, 0, mode, random_va(30));
        if (mode != 0) void'(map_page(c, r.req.addr, 0, 0));
        first = ar_log.size();
        check_walk($sformatf("world %0d s1 %0d s2 %0d", world, mode[0], mode[1]), c, r,
                   expected[mode]);
        for (int i = first; i < ar_log.size(); i++) begin
          if (ar_log[i].prot != {1'b0, 1'(world), 1'b1} || ar_log[i].len != 0) begin
            error($sformatf(
                  "world %0d: read with ARPROT %b ARLEN %0d", world, ar_log[i].prot, ar_log[i].len
                  ));
          end
        end
      end
    end
    end_test();
  endtask

  // Eight walks at once with reordered reads, then a ninth that must wait
  task automatic test_concurrent8();
    tctx_t c[12];
    walk_req_t r[12];
    result_t exp[12];
    walk_rsp_t rsp;
    longint at;
    begin_test("concurrent8");
    for (int i = 0; i < 12; i++) begin
      c[i] = fresh_ctx(1'(i % 2), 1'b1, 1'b1);
      r[i] = make_req(c[i], i % 4, i / 4, random_va(40 + i));
      void'(map_page(c[i], r[i].req.addr, i % 3, (i / 3) % 3));
      exp[i] = model_of(c[i], r[i]);
    end
    for (int i = 0; i < 12; i++) walk_queue.push_back(r[i]);
    for (int i = 0; i < 12; i++) begin
      wait_answer(i % 4, i / 4, rsp, at);
      check_answer($sformatf("walk %0d", i), r[i], rsp, exp[i]);
    end
    wait_idle();
    if (max_outstanding != WALK_SLOTS) begin
      error($sformatf("at most %0d reads outstanding, expected 8", max_outstanding));
    end
    if (walk_stall_cycles == 0) error("the ninth walk was taken with eight in flight");
    $display("MEASURE tb_ptw max_reads_outstanding %0d", max_outstanding);
    end_test();
  endtask

  // Merging of requesters, and the cases that must not merge
  task automatic test_merge();
    tctx_t c;
    tctx_t other;
    bit [40:0] va;
    walk_req_t r[2];
    walk_rsp_t rsp;
    walk_rsp_t rsp2;
    longint at;
    int reads_before;
    begin_test("merge");

    // Two demands on one page: one walk, one answer naming both
    c  = fresh_ctx(1'b1, 1'b1, 1'b1);
    va = random_va(50);
    void'(map_page(c, va, 0, 0));
    reads_before = reads;
    r[0] = make_req(c, 0, 1, va);
    r[1] = make_req(c, 1, 2, va + 41'h10);
    walk_queue.push_back(r[0]);
    walk_queue.push_back(r[1]);
    wait_answer(0, 1, rsp, at);
    wait_answer(1, 2, rsp2, at);
    wait_idle();
    if (rsp != rsp2 || rsp.port_mask != 4'b0011) error("two demands were not merged");
    check_answer("merged", r[0], rsp, model_of(c, r[0]));
    if (reads - reads_before != 15) error($sformatf("merged walk read %0d", reads - reads_before));

    // no_merge never joins, nor does a second tag of the same port
    va = random_va(51);
    void'(map_page(c, va, 0, 0));
    r[0] = make_req(c, 2, 3, va);
    r[1] = make_req(c, 3, 4, va, 1, 0, 1, 0, 1);
    walk_queue.push_back(r[0]);
    walk_queue.push_back(r[1]);
    wait_answer(2, 3, rsp, at);
    wait_answer(3, 4, rsp2, at);
    if (rsp.port_mask != 4'b0100 || rsp2.port_mask != 4'b1000) error("no_merge walk merged");
    check_answer("ordinary beside no_merge", r[0], rsp, model_of(c, r[0]));
    check_answer("no_merge", r[1], rsp2, model_of(c, r[1]));
    r[0] = make_req(c, 1, 5, va, 0, 0, 1, 0, 1);
    r[1] = make_req(c, 2, 6, va);
    walk_queue.push_back(r[0]);
    clocks(20);
    walk_queue.push_back(r[1]);
    wait_answer(1, 5, rsp, at);
    wait_answer(2, 6, rsp2, at);
    if (rsp.port_mask != 4'b0010 || rsp2.port_mask != 4'b0100) error("joined a no_merge walk");
    r[0] = make_req(c, 0, 5, va);
    r[1] = make_req(c, 0, 6, va);
    walk_queue.push_back(r[0]);
    walk_queue.push_back(r[1]);
    wait_answer(0, 5, rsp, at);
    wait_answer(0, 6, rsp2, at);
    if (rsp.port_mask != 4'b0001 || rsp2.port_mask != 4'b0001) error("one port merged twice");

    // Another ASID on the same page is another context
    va = random_va(52);
    void'(map_page(c, va, 0, 0));
    other = c;
    other.asid = 16'h0077;
    r[0] = make_req(c, 1, 3, va);
    r[1] = make_req(other, 2, 4, va);
    walk_queue.push_back(r[0]);
    walk_queue.push_back(r[1]);
    wait_answer(1, 3, rsp, at);
    wait_answer(2, 4, rsp2, at);
    if (rsp.port_mask != 4'b0010 || rsp2.port_mask != 4'b0100) error("contexts merged");
    wait_idle();

    // A demand joining a faulting prefetch makes it ordinary: one record, for the demand
    va = random_va(53);
    void'(map_page(c, va, 0, 0));
    patch(s1_pte_addr(c, va, 0), 0, 64'(F_V));
    r[0] = make_req(c, 0, 7, va, 0, 0, 1, 1);
    r[1] = make_req(c, 1, 0, va + 41'h88, 1, 0, 0);
    walk_queue.push_back(r[0]);
    clocks(20);
    walk_queue.push_back(r[1]);
    wait_answer(0, 7, rsp, at);
    wait_answer(1, 0, rsp2, at);
    if (rsp != rsp2 || rsp.port_mask != 4'b0011) error("demand did not join the prefetch walk");
    check_answer("prefetch joined by demand", r[1], rsp, model_of(c, r[1]));
    check_record("prefetch joined by demand", r[1], rsp);

    // A prefetch joining a demand walk
    va = random_va(54);
    void'(map_page(c, va, 0, 0));
    r[0] = make_req(c, 2, 1, va);
    r[1] = make_req(c, 3, 2, va, 0, 0, 1, 1);
    walk_queue.push_back(r[0]);
    walk_queue.push_back(r[1]);
    wait_answer(2, 1, rsp, at);
    wait_answer(3, 2, rsp2, at);
    if (rsp != rsp2 || rsp.port_mask != 4'b1100) error("prefetch did not join the demand walk");
    check_answer("demand joined by prefetch", r[0], rsp, model_of(c, r[0]));
    end_test();
  endtask

  // A prefetch walk that faults alone answers the L2 but writes no record
  task automatic test_spec_fault_silent();
    tctx_t c;
    bit [40:0] va;
    walk_req_t r;
    walk_rsp_t rsp;
    int walk_reads;
    longint cycles;
    begin_test("spec_fault_silent");
    c  = fresh_ctx(1'b0, 1'b1, 1'b1);
    va = random_va(60);
    r  = make_req(c, 1, 3, va, 0, 0, 1, 1);
    run_walk("unmapped prefetch", c, r, rsp, walk_reads, cycles);
    if (rsp.fault.cause != FAULT_INVALID || rsp.port_mask != 4'b0010) begin
      error("prefetch fault not answered");
    end
    clocks(50);
    if (records.size() != 0) error("speculative fault wrote a record");
    records.delete();
    void'(map_page(c, va, 0, 0));
    r = make_req(c, 1, 4, va, 0, 0, 1, 1);
    run_walk("mapped prefetch", c, r, rsp, walk_reads, cycles);
    end_test();
  endtask

  // Descriptor fetches
  task automatic desc_case(string name, bit world, bit [7:0] sid, int error_beat, bit [1:0] resp,
                           int apply_world = -1);
    bit [39:0] addr;
    bit [63:0] words[4];
    int first;
    bit expect_stale;
    expect_stale = apply_world == int'(world);
    addr = {data_pa(0), 12'h0} + 40'(32 * sid);
    for (int i = 0; i < 4; i++) begin
      words[i] = {$urandom, $urandom};
      mem_write(addr + 40'(8 * i), words[i]);
    end
    if (error_beat >= 0) inject_error(addr + 40'(8 * error_beat), resp);
    first = ar_log.size();
    desc_queue.push_back('{world: world, sid: sid, tag: 3'(sid), addr: addr});
    if (apply_world >= 0) begin
      clocks(30);
      inv.cmd   <= '{op: CMD_INV_STREAM, world: 1'(apply_world), sid: sid, default: '0};
      inv.apply <= 1'b1;
      clocks(1);
      inv.apply <= 1'b0;
    end
    while (desc_answers.size() == 0) @(posedge clk);
    if (desc_answers[0].world != world || desc_answers[0].sid != sid ||
        desc_answers[0].tag != 3'(sid) || desc_answers[0].error != (error_beat >= 0) ||
        desc_answers[0].stale != expect_stale ||
        (error_beat < 0 && desc_answers[0].data != {words[2], words[1], words[0]})) begin
      error($sformatf(
            "%s: answer world %0d sid %0d error %0d stale %0d",
            name,
            desc_answers[0].world,
            desc_answers[0].sid,
            desc_answers[0].error,
            desc_answers[0].stale
            ));
    end
    void'(desc_answers.pop_front());
    if (ar_log.size() != first + 1 || ar_log[first].len != 3 || ar_log[first].addr != addr ||
        ar_log[first].prot != {1'b0, world, 1'b1}) begin
      error($sformatf("%s: descriptor read not one burst of four with the world's ARPROT", name));
    end
    clocks(5);
    if (desc_answers.size() != 0) error($sformatf("%s: second answer", name));
  endtask

  task automatic test_desc();
    tctx_t c[7];
    walk_req_t r[7];
    walk_rsp_t rsp;
    longint at;
    begin_test("desc");
    desc_case("secure", 1'b0, 8'd3, -1, 2'b00);
    desc_case("normal", 1'b1, 8'd200, -1, 2'b00);
    desc_case("SLVERR on beat 2", 1'b1, 8'd17, 2, RESP_SLVERR);
    desc_case("DECERR on beat 0", 1'b0, 8'd18, 0, RESP_DECERR);
    desc_case("invalidation of its world", 1'b0, 8'd19, -1, 2'b00, 0);
    desc_case("invalidation of the other world", 1'b1, 8'd20, -1, 2'b00, 0);

    // Beside seven walks, with two fetches queued
    for (int i = 0; i < 7; i++) begin
      c[i] = fresh_ctx(1'b1, 1'b1, 1'b1);
      r[i] = make_req(c[i], i % 4, i / 4, random_va(70 + i));
      void'(map_page(c[i], r[i].req.addr, 0, 0));
      walk_queue.push_back(r[i]);
    end
    clocks(3);
    desc_queue.push_back('{world: 1'b1, sid: 8'd5, tag: 3'd1, addr: 40'h10_0000_0000});
    desc_queue.push_back('{world: 1'b0, sid: 8'd6, tag: 3'd2, addr: 40'h10_0000_0100});
    for (int i = 0; i < 7; i++) begin
      wait_answer(i % 4, i / 4, rsp, at);
      check_answer($sformatf("walk %0d beside fetches", i), r[i], rsp, model_of(c[i], r[i]));
    end
    wait_idle();
    if (desc_answers.size() != 2 || desc_answers[0].sid + desc_answers[1].sid != 8'd11 ||
        desc_answers[0].tag + desc_answers[1].tag != 3'd3 ||
        desc_answers[0].sid - desc_answers[0].tag != 8'd4) begin
      error("queued descriptor fetches not each answered once with their tags");
    end
    desc_answers.delete();
    end_test();
  endtask

  // Four fetches in flight at once under IDs 8 to 11, answered in any order:
  // a read error on one, an apply of one world while all are in flight, and a
  // fifth fetch that waits for a free fetch slot
  task automatic test_desc_overlap();
    localparam int FETCHES = 5;
    bit [39:0] addr[FETCHES];
    bit [63:0] words[FETCHES][3];
    bit [15:0] ids;
    bit [FETCHES-1:0] seen;
    int first;
    longint start;
    longint issued;
    begin_test("desc_overlap");
    latency_min = 80;
    latency_max = 80;
    ar_ready_percent = 100;
    for (int i = 0; i < FETCHES; i++) begin
      addr[i] = {data_pa(0), 12'h0} + 40'(32 * (50 + i));
      for (int word = 0; word < 3; word++) begin
        words[i][word] = {$urandom, $urandom};
        mem_write(addr[i] + 40'(8 * word), words[i][word]);
      end
    end
    inject_error(addr[2] + 40'(8), RESP_SLVERR);
    first = ar_log.size();
    start = cycle;
    for (int i = 0; i < 4; i++) begin
      desc_queue.push_back('{world: 1'(i % 2), sid: 8'(50 + i), tag: 3'(i), addr: addr[i]});
    end
    while (ar_log.size() < first + 4) @(posedge clk);
    issued = cycle;
    if (issued - start > 10)
      error($sformatf("four fetches took %0d cycles to issue", issued - start));
    ids = '0;
    for (int i = first; i < first + 4; i++) begin
      if (ar_log[i].id < 8 || ar_log[i].id > 11 || ids[ar_log[i].id]) begin
        error($sformatf("fetch read on ID %0d", ar_log[i].id));
      end
      ids[ar_log[i].id] = 1'b1;
    end
    if (desc.req_ready) error("fetch slot offered with four fetches in flight");
    apply(CMD_INV_STREAM, 1'b1);
    desc_queue.push_back('{world: 1'b1, sid: 8'd54, tag: 3'd4, addr: addr[4]});
    while (desc_answers.size() < FETCHES) @(posedge clk);
    if (cycle - start > 2 * 80 + 40)
      error($sformatf("five fetches took %0d cycles", cycle - start));
    seen = '0;
    foreach (desc_answers[i]) begin
      int index;
      bit stale;
      bit world;
      index = int'(desc_answers[i].tag);
      stale = index == 1 || index == 3;
      world = index == 4 || index % 2 == 1;
      if (index >= FETCHES || seen[index]) begin
        error($sformatf("answer with tag %0d", index));
        continue;
      end
      seen[index] = 1'b1;
      if (desc_answers[i].sid != 8'(50 + index) || desc_answers[i].world != world ||
          desc_answers[i].error != (index == 2) || desc_answers[i].stale != stale ||
          (index != 2 && desc_answers[i].data != {words[index][2], words[index][1], words[index][0]}))
      begin
        error($sformatf(
              "fetch %0d answered sid %0d world %0d error %0d stale %0d",
              index,
              desc_answers[i].sid,
              desc_answers[i].world,
              desc_answers[i].error,
              desc_answers[i].stale
              ));
      end
      if (i < 4 && index == 4) error("fifth fetch answered before a slot was free");
    end
    desc_answers.delete();
    if (ar_log.size() != first + FETCHES) error("fetches not read exactly once each");
    wait_idle();
    end_test();
  endtask

  task automatic apply(cmd_op_e op, bit world, bit [13:0] vmid = 0, bit [15:0] asid = 0,
                       bit [28:0] vpn = 0);
    inv.cmd   <= '{op: op, world: world, vmid: vmid, asid: asid, vpn: vpn, sid: 8'h0};
    inv.apply <= 1'b1;
    clocks(1);
    inv.apply <= 1'b0;
  endtask

  // Invalidations: stale walks, walk-cache clears, epochs
  task automatic test_inv_stale();
    tctx_t c[2];
    walk_req_t r[2];
    walk_rsp_t rsp;
    longint at;
    bit [40:0] va;
    bit [28:0] guest;
    begin_test("inv_stale");

    // A walk of the invalidated world answers stale; the other world's does not
    for (int i = 0; i < 2; i++) begin
      c[i] = fresh_ctx(1'(i), 1'b1, 1'b1);
      r[i] = make_req(c[i], i, 1, random_va(80));
      void'(map_page(c[i], r[i].req.addr, 0, 0));
      walk_queue.push_back(r[i]);
    end
    clocks(300);
    apply(CMD_INV_VMID, 1'b1, c[1].vmid);
    for (int i = 0; i < 2; i++) begin
      wait_answer(i, 1, rsp, at);
      check_answer($sformatf("world %0d", i), r[i], rsp, model_of(c[i], r[i]));
      if (rsp.stale != (i == 1)) error($sformatf("world %0d walk stale %0d", i, rsp.stale));
    end
    wait_idle();

    // The stale walk installed nothing
    check_walk("after a stale walk", c[1], make_req(c[1], 1, 2, r[1].req.addr), 15);

    // Stale marking while the answer waits for the L2
    rsp_hold = 1'b1;
    r[0] = make_req(c[0], 0, 3, random_va(81));
    void'(map_page(c[0], r[0].req.addr, 0, 0));
    walk_queue.push_back(r[0]);
    while (!walk.rsp_valid) @(posedge clk);
    clocks(3);
    apply(CMD_INV_STREAM, 1'b0);
    clocks(3);
    rsp_hold = 1'b0;
    wait_answer(0, 3, rsp, at);
    if (!rsp.stale) error("invalidation under a held answer did not mark it stale");
    wait_idle();

    // Walk-cache clears, counted in table reads. Stage 2 maps the data with a
    // 2 MiB page, so a cold walk reads 14 PTEs.
    latency_min = 60;
    latency_max = 60;
    c[0] = fresh_ctx(1'b1, 1'b1, 1'b1);
    va = {3'b000, 8'd82, 9'd3, 9'd40, 12'h010};
    guest = data_gpa(1);
    s1_map(c[0], va[40:12], 44'(guest + 29'd40), 0, F_LEAF);
    s1_map(c[0], va[40:12] + 29'd1, 44'(guest + 29'd41), 0, F_LEAF);
    s2_map(c[0], guest, data_pa(1), 1, F_LEAF);
    r[0] = make_req(c[0], 0, 0, va);
    r[1] = make_req(c[0], 0, 1, va + 41'h1000);
    check_walk("cold", c[0], r[0], 14);
    check_walk("warm", c[0], r[1], 1);
    apply(CMD_INV_S1_ADDR, 1'b1, c[0].vmid, c[0].asid, va[40:12]);
    check_walk("after INV_S1_ADDR", c[0], r[1], 3);
    apply(CMD_INV_S2_ADDR, 1'b1, c[0].vmid, 0, 29'(s1_pte_gpa(c[0], va, 0) >> 12));
    check_walk("after INV_S2_ADDR of the level-0 table", c[0], r[1], 6);
    apply(CMD_INV_S2_ADDR, 1'b1, c[0].vmid, 0, guest + 29'd41);
    check_walk("after INV_S2_ADDR of the data", c[0], r[1], 5);
    apply(CMD_INV_WORLD, 1'b0);
    apply(CMD_INV_VMID, 1'b1, c[0].vmid + 14'd1);
    apply(CMD_INV_ASID, 1'b1, c[0].vmid, c[0].asid + 16'd1);
    check_walk("after invalidations of others", c[0], r[1], 1);
    apply(CMD_INV_ASID, 1'b1, c[0].vmid, c[0].asid);
    check_walk("after INV_ASID", c[0], r[1], 3);
    apply(CMD_INV_VMID, 1'b1, c[0].vmid);
    check_walk("after INV_VMID", c[0], r[1], 14);
    apply(CMD_INV_WORLD, 1'b1);
    check_walk("after INV_WORLD", c[0], r[1], 14);
    apply(CMD_INV_ALL, 1'b0);
    check_walk("after INV_ALL", c[0], r[1], 14);

    // Epochs: each walk counts in the epoch current at its start
    latency_min = 50;
    latency_max = 400;
    if (inv.pending != 2'b00) error("pending with nothing in flight");
    r[0] = make_req(c[0], 1, 4, random_va(83));
    void'(map_page(c[0], r[0].req.addr, 0, 0));
    walk_queue.push_back(r[0]);
    clocks(10);
    inv.epoch <= 1'b1;
    r[1] = make_req(c[0], 2, 4, random_va(84));
    void'(map_page(c[0], r[1].req.addr, 0, 0));
    walk_queue.push_back(r[1]);
    clocks(10);
    if (inv.pending != 2'b11) error($sformatf("pending %b with a walk in each epoch", inv.pending));
    wait_answer(1, 4, rsp, at);
    while (cycle < at + 3) @(posedge clk);
    if (!walk_done_before(2, 4) && inv.pending != 2'b10) begin
      error($sformatf("pending %b after the epoch-0 walk", inv.pending));
    end
    wait_answer(2, 4, rsp, at);
    wait_idle();
    if (inv.pending != 2'b00) error("pending after both walks");
    end_test();
  endtask

  // An invalidation of the world applied in exactly the accept cycle: the walk
  // and the fetch are in flight at the end of the broadcast cycle, so both
  // answer stale, and the walk fills no walk cache
  task automatic test_apply_at_accept();
    tctx_t c;
    walk_req_t r;
    walk_rsp_t rsp;
    longint at;
    bit [39:0] addr;
    begin_test("apply_at_accept");
    c = fresh_ctx(1'b1, 1'b1, 1'b1);
    r = make_req(c, 2, 5, random_va(86));
    void'(map_page(c, r.req.addr, 0, 0));
    @(negedge clk);
    walk_queue.push_back(r);
    @(posedge clk);
    inv.cmd   <= '{op: CMD_INV_VMID, world: 1'b1, vmid: c.vmid + 14'd1, default: '0};
    inv.apply <= 1'b1;
    inv.epoch <= 1'b1;
    @(posedge clk);
    inv.apply <= 1'b0;
    @(posedge clk);
    if (walk_accept_cycle != apply_cycle) begin
      error($sformatf("walk accepted in cycle %0d, apply in %0d", walk_accept_cycle, apply_cycle));
    end
    clocks(5);
    if (inv.pending != 2'b10)
      error($sformatf("pending %b, expected the walk in epoch 1", inv.pending));
    wait_answer(2, 5, rsp, at);
    check_answer("walk", r, rsp, model_of(c, r));
    if (!rsp.stale) error("walk accepted in the apply cycle answered without the stale mark");
    wait_idle();
    if (inv.pending != 2'b00) error("pending after the walk");
    check_walk("after the stale walk", c, make_req(c, 2, 6, r.req.addr), 15);

    // The same for a descriptor fetch, with the apply of the other world as a control
    for (int world = 0; world < 2; world++) begin
      addr = {data_pa(0), 12'h0} + 40'(32 * (40 + world));
      @(negedge clk);
      desc_queue.push_back('{world: 1'b0, sid: 8'(40 + world), tag: 3'(world), addr: addr});
      @(posedge clk);
      inv.cmd   <= '{op: CMD_INV_STREAM, world: 1'(world), sid: 8'(40 + world), default: '0};
      inv.apply <= 1'b1;
      inv.epoch <= 1'(world);
      @(posedge clk);
      inv.apply <= 1'b0;
      @(posedge clk);
      if (desc_accept_cycle != apply_cycle) begin
        error($sformatf("fetch accepted in cycle %0d, apply in %0d", desc_accept_cycle, apply_cycle
              ));
      end
      clocks(5);
      if (inv.pending != (world == 0 ? 2'b01 : 2'b10)) begin
        error($sformatf("fetch pending %b in epoch %0d", inv.pending, world));
      end
      while (desc_answers.size() == 0) @(posedge clk);
      if (desc_answers[0].stale != (world == 0)) begin
        error($sformatf(
              "fetch with an apply of world %0d in its accept cycle answered stale %0d",
              world,
              desc_answers[0].stale
              ));
      end
      void'(desc_answers.pop_front());
      wait_idle();
    end
    end_test();
  endtask

  // A request that its port marked stale starts a stale walk. The walk fills
  // no walk cache, and a fresh request for the same page does not attach to it.
  task automatic test_port_stale();
    tctx_t c;
    walk_req_t r[2];
    walk_rsp_t rsp;
    longint at;
    begin_test("port_stale");
    c = fresh_ctx(1'b1, 1'b1, 1'b1);
    r[0] = make_req(c, 1, 2, random_va(87));
    r[0].req.stale = 1'b1;
    void'(map_page(c, r[0].req.addr, 0, 0));
    walk_queue.push_back(r[0]);
    wait_answer(1, 2, rsp, at);
    check_answer("stale request", r[0], rsp, model_of(c, r[0]));
    if (!rsp.stale) error("walk for a stale request answered without the stale mark");
    wait_idle();
    check_walk("after the stale walk", c, make_req(c, 1, 3, r[0].req.addr), 15);

    c = fresh_ctx(1'b0, 1'b1, 1'b1);
    r[0] = make_req(c, 0, 4, random_va(88));
    r[0].req.stale = 1'b1;
    r[1] = make_req(c, 3, 4, r[0].req.addr);
    void'(map_page(c, r[0].req.addr, 0, 0));
    walk_queue.push_back(r[0]);
    clocks(30);
    walk_queue.push_back(r[1]);
    for (int i = 0; i < 2; i++) begin
      wait_answer(int'(r[i].port), 4, rsp, at);
      check_answer($sformatf("request %0d", i), r[i], rsp, model_of(c, r[i]));
      if ($countones(rsp.port_mask) != 1) error("fresh request attached to a stale walk");
      if (rsp.stale != (i == 0)) error($sformatf("request %0d answered stale %0d", i, rsp.stale));
    end
    wait_idle();
    end_test();
  endtask

  function automatic bit walk_done_before(int port, int tag);
    foreach (answers[i]) begin
      if (answers[i].rsp.port_mask[port] && answers[i].rsp.tags[port] == PEND_TAG_WIDTH'(tag))
        return 1;
    end
    return 0;
  endfunction

  // Reset with eight walks and a fetch in flight, then a walk in the first cycle
  task automatic test_reset_traffic();
    tctx_t c;
    walk_req_t r;
    walk_rsp_t rsp;
    longint at;
    begin_test("reset_traffic");
    c = fresh_ctx(1'b1, 1'b1, 1'b1);
    for (int i = 0; i < 9; i++) begin
      r = make_req(c, i % 4, i / 4, random_va(90 + i));
      void'(map_page(c, r.req.addr, 0, 0));
      walk_queue.push_back(r);
    end
    desc_queue.push_back('{world: 1'b1, sid: 8'd9, tag: 3'd0, addr: 40'h10_0000_0200});
    clocks(300 + int'($urandom_range(200)));

    // The walk waits at the port through the reset
    r = make_req(c, 3, 7, random_va(99));
    void'(map_page(c, r.req.addr, 0, 0));
    rst_n <= 1'b0;
    walk_queue.delete();
    desc_queue.delete();
    walk_queue.push_back(r);
    clocks(4);
    answers.delete();
    desc_answers.delete();
    records.delete();
    rst_n <= 1'b1;
    @(posedge clk);
    if (!(walk.req_valid && walk.req_ready)) error("walk not taken in the first cycle after reset");
    wait_answer(3, 7, rsp, at);
    check_answer("after reset", r, rsp, model_of(c, r));
    wait_idle();
    clocks(500);
    if (answers.size() != 1 || desc_answers.size() != 0) error("answer from before the reset");
    end_test();
  endtask

  // Random walks over a pool of contexts with random pages, sizes, flags and
  // broken PTEs, random merging, no_merge and prefetch
  task automatic test_random();
    localparam int CONTEXTS = 6;
    localparam int PAGES = 24;
    localparam int REQUESTS = 400;
    tctx_t c[CONTEXTS];
    bit [40:0] va[CONTEXTS][PAGES];
    bit [28:0] final_page[CONTEXTS][PAGES];
    int s1_level[CONTEXTS][PAGES];
    int s2_level[CONTEXTS][PAGES];
    walk_req_t sent[NUM_PORTS][PEND_TAGS];
    bit busy[NUM_PORTS][PEND_TAGS];
    int ctx_of[NUM_PORTS][PEND_TAGS];
    int issued;
    int answered;
    int expected_records;
    int faulted;
    int merged;
    longint start;
    walk_rsp_t rsp;
    begin_test("random", 3000000);
    start = cycle;
    rsp_ready_percent = 60;
    for (int i = 0; i < CONTEXTS; i++) begin
      int mode;
      mode = (i == 0) ? 3 : int'($urandom_range(3));
      c[i] = fresh_ctx(1'($urandom_range(1)), mode[0], mode[1]);
      for (int p = 0; p < PAGES; p++) begin
        bit [7:0] s1_flags;
        bit [7:0] s2_flags;
        va[i][p] = (mode == 2) ? random_gpa() : (mode == 0 ? {1'b0, 28'($urandom), 12'h0} :
                                                 random_va(100 + p));
        s1_flags = F_LEAF & ~(($urandom_range(3) == 0) ? 8'($urandom) & (F_W | F_D | F_U) : 0);
        if ($urandom_range(7) == 0) s1_flags |= F_G;
        s2_flags = F_LEAF & ~(($urandom_range(3) == 0) ? 8'($urandom) & (F_W | F_D | F_X) : 0);
        s1_level[i][p] = $urandom_range(2);
        s2_level[i][p] = $urandom_range(2);
        if (mode != 0) begin
          final_page[i][p] =
              map_page(c[i], va[i][p], s1_level[i][p], s2_level[i][p], s1_flags, s2_flags);
        end
      end

      // Break about one page in eight at its leaf, and one upper-level PTE in
      // some contexts: V or A clear, reserved bits, or a bus error
      for (int p = 0; p < PAGES && mode != 0; p++) begin
        bit [39:0] addr;
        bit upper;
        upper = p == PAGES - 1 && $urandom_range(1) == 0;
        if ($urandom_range(7) != 0 && !upper) continue;
        if (mode[0] && (!mode[1] || $urandom_range(1) == 0)) begin
          addr = s1_pte_addr(c[i], va[i][p], upper ? 2 : s1_level[i][p]);
        end else begin
          addr = s2_pte_addr(c[i], {final_page[i][p], 12'h0}, upper ? 2 : s2_level[i][p]);
        end
        case ($urandom_range(
            3
        ))
          0: patch(addr, 0, 64'(F_V));
          1: patch(addr, 0, 64'(F_A));
          2: patch(addr, 64'h1 << 62, 0);
          default: inject_error(addr, RESP_SLVERR);
        endcase
      end
    end

    issued = 0;
    answered = 0;
    expected_records = 0;
    faulted = 0;
    merged = 0;
    foreach (busy[p, t]) busy[p][t] = 0;
    while (answered < REQUESTS) begin
      // Issue a request to a free tag of a random port
      if (issued < REQUESTS && walk_queue.size() < 4 && $urandom_range(3) == 0) begin
        int port;
        int tag;
        int i;
        int p;
        port = $urandom_range(NUM_PORTS - 1);
        tag  = $urandom_range(PEND_TAGS - 1);
        if (!busy[port][tag]) begin
          i = $urandom_range(CONTEXTS - 1);
          p = $urandom_range(PAGES - 1) % ($urandom_range(1) == 1 ? 4 : PAGES);
          sent[port][tag] = make_req(
              c[i],
              port,
              tag,
              va[i][p] + 41'($urandom_range(
                  4095
              )),
              1'($urandom_range(
                  1
              )),
              $urandom_range(
                  5
              ) == 0,
              1'($urandom_range(
                  1
              )),
              $urandom_range(
                  9
              ) == 0,
              $urandom_range(
                  9) == 0
          );
          sent[port][tag].req.addr[11:0] = 12'($urandom);
          ctx_of[port][tag] = i;
          busy[port][tag] = 1;
          walk_queue.push_back(sent[port][tag]);
          issued++;
        end
      end

      // Check every answer against the reference walk of each requester
      while (answers.size() > 0) begin
        bit demand;
        rsp = answers[0].rsp;
        demand = 0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (rsp.port_mask[port]) begin
            int tag;
            tag = int'(rsp.tags[port]);
            if (!busy[port][tag]) error($sformatf("answer for idle port %0d tag %0d", port, tag));
            else begin
              check_answer($sformatf("port %0d tag %0d", port, tag), sent[port][tag], rsp, model_of(
                           c[ctx_of[port][tag]], sent[port][tag]), 0);
              if (!sent[port][tag].req.prefetch) demand = 1;
              busy[port][tag] = 0;
              answered++;
            end
          end
        end
        if (rsp.fault.cause != FAULT_NONE && demand) expected_records++;
        if (rsp.fault.cause != FAULT_NONE) faulted++;
        if (trace && rsp.fault.cause != FAULT_NONE) begin
          $display("random fault %0d stage %0d mask %b", rsp.fault.cause, rsp.fault.stage,
                   rsp.port_mask);
        end
        if ($countones(rsp.port_mask) > 1) merged++;
        void'(answers.pop_front());
      end
      @(posedge clk);
    end
    wait_idle();
    if (records.size() != expected_records) begin
      error($sformatf("%0d fault records, expected %0d", records.size(), expected_records));
    end
    records.delete();
    $display(
        "random: %0d cycles, %0d requests, %0d faulting answers, %0d merged answers, %0d reads",
        cycle - start, REQUESTS, faulted, merged, reads);
    end_test();
  endtask

  // Descriptor fetches keep every fetch slot busy while the table port takes an address only
  // now and then, so a slot that answers is refilled and waiting again within a few reads.
  // Each fetch must still be read within a bounded number of table reads: the fetches ahead
  // of it in the queue, in the slots and in the AR register, each read once.
  task automatic test_fetch_order();
    localparam int CYCLES = 20000;
    localparam int READ_LIMIT = 3 * kt_ptw_pkg::DESC_FETCHES;
    localparam int TAGS = 2 ** DESC_TAG_WIDTH;
    localparam int OPEN = TAGS < 2 * kt_ptw_pkg::DESC_FETCHES ? TAGS : 2 * kt_ptw_pkg::DESC_FETCHES;
    bit tag_busy[TAGS];
    bit [7:0] tag_sid[TAGS];
    int pushed_reads[TAGS];
    longint pushed_cycle[TAGS];
    int next;
    int open;
    int answered;
    int most_reads;
    longint longest;
    longint stop;
    begin_test("fetch_order");
    stop = cycle + CYCLES;
    latency_min = 10;
    latency_max = 10;
    ar_ready_percent = 3;
    tag_busy = '{default: 0};
    next = 0;
    open = 0;
    answered = 0;
    most_reads = 0;
    longest = 0;
    while (cycle < stop || open > 0) begin
      if (desc_queue.size() == 0 && open < OPEN && cycle < stop) begin
        int tag;
        tag = 0;
        while (tag_busy[tag]) tag++;
        tag_busy[tag] = 1'b1;
        tag_sid[tag]  = 8'(next);
        desc_queue.push_back('{world: next[0], sid: 8'(next), tag: DESC_TAG_WIDTH'(tag),
                             addr: {data_pa(0), 12'h0} + 40'(32 * (next % 64))});
        pushed_reads[tag] = reads;
        pushed_cycle[tag] = cycle;
        next++;
        open++;
      end
      @(posedge clk);
      while (desc_answers.size() > 0) begin
        desc_rsp_t answer;
        int tag;
        answer = desc_answers.pop_front();
        tag = int'(answer.tag);
        if (!tag_busy[tag] || answer.sid != tag_sid[tag] || answer.world != answer.sid[0]) begin
          error($sformatf(
                "fetch of stream %0d answered with tag %0d world %0d",
                answer.sid,
                answer.tag,
                answer.world
                ));
        end
        tag_busy[tag] = 1'b0;
        if (reads - pushed_reads[tag] > most_reads) most_reads = reads - pushed_reads[tag];
        if (cycle - pushed_cycle[tag] > longest) longest = cycle - pushed_cycle[tag];
        answered++;
        open--;
      end
    end
    wait_idle();
    $display("fetch_order: %0d fetches, at most %0d table reads (limit %0d) and %0d cycles",
             answered, most_reads, READ_LIMIT, longest);
    if (answered < 100) error($sformatf("only %0d fetches answered", answered));
    if (most_reads > READ_LIMIT) begin
      error($sformatf("a fetch waited through %0d table reads, limit %0d", most_reads, READ_LIMIT));
    end
    end_test();
  endtask

  // Stage-1 walks of two table reads keep every walk slot busy while the L2 takes an answer
  // only now and then, so finished walks pile up. Each walk must still be answered within a
  // bounded number of answers after it is queued: one to free a slot for it, the few given
  // while it walks, and one for every other slot.
  task automatic test_answer_order();
    localparam int CYCLES = 20000;
    localparam int ANSWER_LIMIT = 3 * WALK_SLOTS;
    localparam int OPEN = NUM_PORTS * PEND_TAGS;
    tctx_t c[4];
    walk_req_t sent[NUM_PORTS][PEND_TAGS];
    tctx_t ctx_of[NUM_PORTS][PEND_TAGS];
    bit busy[NUM_PORTS][PEND_TAGS];
    int queued_at[NUM_PORTS][PEND_TAGS];
    int next;
    int open;
    int answered;
    int most_answers;
    longint stop;
    begin_test("answer_order");
    latency_min = 10;
    latency_max = 10;
    ar_ready_percent = 100;
    rsp_ready_percent = 3;
    for (int i = 0; i < 4; i++) c[i] = fresh_ctx(1'(i % 2), 1'b1, 1'b0);
    busy = '{default: 0};
    next = 0;
    open = 0;
    answered = 0;
    most_answers = 0;
    stop = cycle + CYCLES;
    while (cycle < stop || open > 0) begin
      if (walk_queue.size() == 0 && open < OPEN && cycle < stop) begin
        int port;
        int tag;
        int free;
        free = 0;
        while (busy[free%NUM_PORTS][free/NUM_PORTS]) free++;
        port = free % NUM_PORTS;
        tag = free / NUM_PORTS;
        ctx_of[port][tag] = c[next%4];
        sent[port][tag] = make_req(c[next%4], port, tag, random_va(90 + next % 8));
        void'(map_page(c[next%4], sent[port][tag].req.addr, 0, 0));
        busy[port][tag] = 1'b1;
        queued_at[port][tag] = answered;
        walk_queue.push_back(sent[port][tag]);
        next++;
        open++;
      end
      @(posedge clk);
      while (answers.size() > 0) begin
        walk_rsp_t rsp;
        rsp = answers[0].rsp;
        for (int port = 0; port < NUM_PORTS; port++) begin
          int tag;
          if (!rsp.port_mask[port]) continue;
          tag = int'(rsp.tags[port]);
          if (!busy[port][tag]) begin
            error($sformatf("answer for idle port %0d tag %0d", port, tag));
            continue;
          end
          check_answer($sformatf("port %0d tag %0d", port, tag), sent[port][tag], rsp, model_of(
                       ctx_of[port][tag], sent[port][tag]));
          if (answered - queued_at[port][tag] > most_answers) begin
            most_answers = answered - queued_at[port][tag];
          end
          busy[port][tag] = 1'b0;
          open--;
        end
        answered++;
        void'(answers.pop_front());
      end
    end
    wait_idle();
    $display("answer_order: %0d walks, at most %0d answers from queueing to answer (limit %0d)",
             answered, most_answers, ANSWER_LIMIT);
    if (answered < 100) error($sformatf("only %0d walks answered", answered));
    if (most_answers > ANSWER_LIMIT) begin
      error($sformatf("a walk waited through %0d answers, limit %0d", most_answers, ANSWER_LIMIT));
    end
    end_test();
  endtask

  int seed;

  initial begin
    rst_n = 1'b0;
    walk.req_valid = 1'b0;
    desc.req_valid = 1'b0;
    inv.apply = 1'b0;
    inv.epoch = 1'b0;
    inv.cmd = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    test_page_sizes();
    test_s1_1g_over_s2_4k();
    test_cold_nested_15();
    test_pwc_hits();
    test_faults();
    test_stage_enables();
    test_concurrent8();
    test_merge();
    test_spec_fault_silent();
    test_desc();
    test_desc_overlap();
    test_fetch_order();
    test_answer_order();
    test_inv_stale();
    test_apply_at_accept();
    test_port_stale();
    test_reset_traffic();
    test_random();
    $display("tb_ptw: %0d tests failed", failed_tests);
    $finish;
  end
endmodule
