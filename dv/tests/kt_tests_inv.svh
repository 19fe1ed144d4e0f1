// Invalidation, sync and world-flush tests, included in tb_top

localparam int unsigned INV_SYNC_LIMIT = 40_000;
localparam int unsigned INV_FLUSH_TARGET = 32;
localparam bit [3:0] INV_S1_ADDR = 4'd1;
localparam bit [3:0] INV_S1_ADDR_VMID = 4'd2;
localparam bit [3:0] INV_S2_ADDR = 4'd3;
localparam bit [3:0] INV_ASID = 4'd4;
localparam bit [3:0] INV_VMID = 4'd5;
localparam bit [3:0] INV_WORLD = 4'd6;
localparam bit [3:0] INV_STREAM = 4'd7;
localparam bit [3:0] INV_ALL = 4'd8;
localparam bit [3:0] INV_SYNC = 4'd9;

// Queue states set up before each flush of a sweep
typedef enum int {
  FLUSH_PLAIN,
  FLUSH_DR13,
  FLUSH_STOPPED_SYNCS,
  FLUSH_FULL_TRAFFIC
} inv_flush_mode_e;

// One page of a test, with the outcome before and after its change
typedef struct {
  directed_stream_t stream;
  bit [40:0] va;
  kt_ref_pkg::result_t old_result;
  kt_ref_pkg::result_t new_result;
} inv_page_t;

bit [40:0] inv_next_va;

// Command monitor
longint inv_op_cycle = -1;
bit [3:0] inv_op_code;
event inv_op_written;
longint inv_sync_written[2][$];
bit [31:0] inv_sync_seen[2];

// Downstream pages and one watched table-port read
bit inv_down_pages[bit [39:0]];
bit [39:0] inv_watch_addr;
bit inv_watch_armed = 1'b0;
bit inv_watch_issued = 1'b0;
bit [3:0] inv_watch_id;
longint inv_watch_returned = -1;

// A completed sync must not leave behind a transaction accepted before its CMD_OP write. We
// learn of the completion from a SYNC_COUNT read, so this only catches requests still open at
// that read.
function automatic void inv_sync_advanced(bit world, bit [31:0] value);
  bit [31:0] delta;
  longint written;
  delta = value - inv_sync_seen[world];
  inv_sync_seen[world] = value;
  if (delta == 0) return;
  if (delta > 32'(inv_sync_written[world].size())) begin
    fail($sformatf(
         "SYNC_COUNT of bank %0d advanced by %0d with %0d syncs written",
         world,
         delta,
         inv_sync_written[world].size()
         ));
    inv_sync_written[world].delete();
    return;
  end
  written = -1;
  for (int i = 0; i < int'(delta); i++) written = inv_sync_written[world].pop_front();
  foreach (transactions[tag]) begin
    if (transactions[tag].accepted >= 0 && transactions[tag].accepted < written) begin
      fail($sformatf(
           "sync of bank %0d written at %0d completed before %s, accepted at %0d",
           world,
           written,
           describe(
               tag
           ),
           transactions[tag].accepted
           ));
    end
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    inv_sync_seen = '{0, 0};
    inv_sync_written[0].delete();
    inv_sync_written[1].delete();
    inv_watch_armed  = 1'b0;
    inv_watch_issued = 1'b0;
  end else begin
    if (apb_psel && apb_penable && apb_pready) begin
      if (apb_pwrite && apb_paddr == kt_ref_pkg::REG_CMD_OP) begin
        inv_op_cycle = longint'(cycle);
        inv_op_code  = apb_pstrb[0] ? apb_pwdata[3:0] : 4'h0;
        if (inv_op_code == INV_SYNC) inv_sync_written[apb_pprot[1]].push_back(longint'(cycle));
        ->inv_op_written;
      end
      if (!apb_pwrite && apb_paddr == kt_ref_pkg::REG_SYNC_COUNT && !apb_pslverr) begin
        inv_sync_advanced(apb_pprot[1], apb_prdata);
      end
    end

    if (inv_watch_armed && table_bus.arvalid && table_bus.arready &&
        table_bus.araddr == inv_watch_addr) begin
      inv_watch_id = table_bus.arid;
      inv_watch_issued = 1'b1;
    end
    if (inv_watch_issued && table_bus.rvalid && table_bus.rready && table_bus.rid == inv_watch_id)
    begin
      inv_watch_armed = 1'b0;
      inv_watch_issued = 1'b0;
      inv_watch_returned = longint'(cycle);
    end
  end
end

for (genvar port = 0; port < PORTS; port++) begin : inv_down_gen
  always @(posedge clk) begin
    if (rst_n && down_bus[port].arvalid && down_bus[port].arready) begin
      inv_down_pages[{down_bus[port].araddr[39:12], 12'h0}] = 1'b1;
    end
    if (rst_n && down_bus[port].awvalid && down_bus[port].awready) begin
      inv_down_pages[{down_bus[port].awaddr[39:12], 12'h0}] = 1'b1;
    end
  end
end

// Ring control through the ring model. Stopped, the last model node passes nothing on, so the
// first ones take this instance's messages and hold them and its origin table fills.

bit inv_traffic_on = 1'b0;

task automatic inv_ring_stop();
  ring.stop_node(2, 1'b1);
endtask

task automatic inv_ring_resume();
  ring.stop_node(2, 1'b0);
endtask

// Each model node holds a message for this long, so a message takes three times as long
task automatic inv_ring_slow(int unsigned delay);
  ring.set_delays(delay, delay, delay, delay);
endtask

// Other origins send SYNCs and secure invalidations of pages no test maps, which must not touch
// the entries under test
task automatic inv_ring_traffic(bit on);
  inv_traffic_on = on;
  if (!on) return;
  fork
    begin
      int unsigned uid;
      while (inv_traffic_on) begin
        if (chance(50)) ring.inject_sync($urandom_range(2), uid);
        else
          ring.inject_inv($urandom_range(2), INV_S1_ADDR, 1'b0, 29'h1F00_0000 | 29'($urandom_range(
                          4095)), 16'hFFFF, 14'h3FFF, 8'h0, uid);
        repeat ($urandom_range(60, 20)) @(posedge clk);
      end
    end
  join_none
endtask

// Registers and commands

task automatic inv_command(bit world, bit [3:0] opcode, bit [28:0] page = '0, bit [15:0] asid = '0,
                           bit [13:0] vmid = '0, bit [7:0] sid = '0);
  apb_write(world, kt_ref_pkg::REG_CMD_ADDR, 32'(page));
  apb_write(world, kt_ref_pkg::REG_CMD_CTX, {2'b0, vmid, asid});
  apb_write(world, kt_ref_pkg::REG_CMD_OP, {16'h0, sid, 4'h0, opcode});
endtask

// CMD_OP write that does not wait for its APB transfer, to place it in a chosen cycle
function automatic int unsigned inv_post_op(bit world, bit [3:0] opcode, bit [7:0] sid = '0);
  bit error;
  model::apb_write(world, kt_ref_pkg::REG_CMD_OP, {16'h0, sid, 4'h0, opcode}, 4'hf, error);
  apb_requests.push_back('{write: 1'b1, world: world, addr: kt_ref_pkg::REG_CMD_OP,
                         data: {16'h0, sid, 4'h0, opcode}, strb: 4'hf});
  return apb_issued++;
endfunction

task automatic inv_collect(int unsigned ticket);
  while (apb_completed <= ticket) @(posedge clk);
  if (apb_results[ticket].error) fail("CMD_OP write returned PSLVERR");
  apb_results.delete(ticket);
endtask

// Posts a command word and returns once its write is seen at the port
task automatic inv_post_and_wait(bit world, bit [3:0] opcode, output longint written,
                                 input bit [7:0] sid = '0);
  int unsigned ticket;
  ticket = inv_post_op(world, opcode, sid);
  @(inv_op_written);
  written = inv_op_cycle;
  inv_collect(ticket);
endtask

task automatic inv_wait_syncs(bit world, int unsigned limit = INV_SYNC_LIMIT);
  bit [31:0] count;
  longint start;
  start = longint'(cycle);
  while (inv_sync_written[world].size() != 0 && longint'(cycle) - start < longint'(limit)) begin
    read_raw(world, kt_ref_pkg::REG_SYNC_COUNT, count);
  end
  // Every later step waits on syncs too, so the test ends here
  if (inv_sync_written[world].size() != 0) begin
    fail($sformatf(
         "%0d syncs of bank %0d still open after %0d cycles",
         inv_sync_written[world].size(),
         world,
         limit
         ));
    finish_test();
  end
endtask

task automatic inv_sync(bit world);
  apb_write(world, kt_ref_pkg::REG_CMD_OP, 32'(INV_SYNC));
  inv_wait_syncs(world);
endtask

task automatic inv_check_status(string label, bit world, bit [3:0] free, bit error);
  bit [31:0] data;
  read_raw(world, kt_ref_pkg::REG_CMD_STATUS, data);
  directed_check(data == {23'h0, error, 4'h0, free}, $sformatf(
                 "%s: CMD_STATUS of bank %0d reads %h, expected %h",
                 label,
                 world,
                 data,
                 {
                   23'h0, error, 4'h0, free
                 }
                 ));
endtask

// Writes a command until the bank reports its queue full. A rejected SYNC is taken off the
// monitor's list.
task automatic inv_fill_queue(bit world, bit [3:0] opcode, output int unsigned accepted);
  bit [31:0] status;
  accepted = 0;
  read_raw(world, kt_ref_pkg::REG_CMD_STATUS, status);
  for (int i = 0; i < 16 && status[3:0] != 0; i++) begin
    inv_command(world, opcode, 29'(i + 1), 16'd999, 14'd999);
    read_raw(world, kt_ref_pkg::REG_CMD_STATUS, status);
    if (status[8]) begin
      if (opcode == INV_SYNC) void'(inv_sync_written[world].pop_back());
      apb_write(world, kt_ref_pkg::REG_CMD_STATUS, 32'h100);
    end else begin
      accepted++;
    end
  end
  directed_check(status[3:0] == 0, $sformatf(
                 "bank %0d queue still has %0d free entries after 16 commands", world, status[3:0]
                 ));
endtask

// Pages and requests

function automatic bit [40:0] inv_fresh_va();
  bit [40:0] va;
  va = inv_next_va;
  inv_next_va = inv_next_va + 41'h1000;
  return va;
endfunction

function automatic inv_page_t inv_map(directed_stream_t stream, bit [40:0] va = '1,
                                      int unsigned size = 0);
  inv_page_t page;
  page.stream = stream;
  page.va = (va == '1) ? inv_fresh_va() : va;
  directed_map(stream, page.va, directed_guest_page(size), directed_data_page(size), size);
  page.old_result = directed_model(stream, page.va, 1'b0);
  page.new_result = page.old_result;
  directed_check(!page.old_result.fault, $sformatf("model faults on fresh page %h", page.va));
  return page;
endfunction

// New target for a page: the stage-1 leaf moves to a new guest page, or with stage 1 off the
// stage-2 leaf moves to a new data page
function automatic inv_page_t inv_remap(inv_page_t page, int unsigned size = 0);
  directed_stream_t stream;
  bit [40:0] gpa;
  bit [39:0] pa;
  stream = page.stream;
  gpa = directed_guest_page(size);
  pa = directed_data_page(size);
  if (stream.s1en) begin
    kt_ref_pkg::map_s1(stream.s1root, stream.s2en, stream.s2root, page.va,
                       stream.s2en ? gpa : 41'(pa), size, DIRECTED_PAGE);
    if (stream.s2en) kt_ref_pkg::map_s2(stream.s2root, gpa, pa, size, DIRECTED_PAGE);
  end else begin
    kt_ref_pkg::map_s2(stream.s2root, page.va & ~41'(directed_page_bytes(size) - 1), pa, size,
                       DIRECTED_PAGE);
  end
  page.new_result = directed_model(stream, page.va, 1'b0);
  directed_check(!page.new_result.fault && page.new_result.pa != page.old_result.pa, $sformatf(
                 "model gives no new mapping for %h", page.va));
  return page;
endfunction

function automatic int unsigned inv_read(int port, bit [3:0] id, inv_page_t page,
                                         bit [11:0] offset = 12'h040, bit [7:0] len = 8'd3);
  int unsigned tag;
  tag = queue_request(
      port,
      1'b0,
      make_request(
          id,
          page.va + 41'(offset),
          len,
          {
            1'b0, page.stream.world, 1'b1
          },
          page.stream.sid,
          3'd4,
          BURST_INCR)
  );
  watched[tag] = -1;
  return tag;
endfunction

// Lets a request that is still open use a second address
function automatic void inv_allow(int unsigned tag, bit [39:0] pa);
  if (!transactions.exists(tag)) return;
  transactions[tag].alternate = transactions[tag].expected;
  transactions[tag].alternate.pa = pa;
  transactions[tag].has_alternate = 1'b1;
endfunction

// The request may use the page's mapping from before or after its change
function automatic int unsigned inv_read_either(int port, bit [3:0] id, inv_page_t page,
                                                bit [11:0] offset = 12'h040);
  int unsigned tag;
  tag = inv_read(port, id, page, offset);
  inv_allow(tag, page.old_result.pa + 40'(offset));
  return tag;
endfunction

task automatic inv_wait_accepted(int unsigned tag, output longint accepted);
  while (transactions.exists(tag) && transactions[tag].accepted < 0) @(posedge clk);
  accepted = transactions.exists(tag) ? transactions[tag].accepted : watched_accepted[tag];
endtask

function automatic bit inv_used(bit [39:0] pa);
  return inv_down_pages.exists({pa[39:12], 12'h0});
endfunction

function automatic bit [28:0] inv_page_number(bit [40:0] addr);
  return addr[40:12];
endfunction

task automatic inv_begin(bit prefetch = 1'b0);
  directed_begin(prefetch);
  wait_unfenced();
  set_table_latency(10, 30);
  set_down_latency(10, 30);
  inv_next_va = 41'h0_1000_0000;
  inv_down_pages.delete();
endtask

// Reads after a completed sync must all use the new mappings
task automatic inv_check_after(inv_page_t pages[$], bit [3:0] port_mask = 4'hf);
  foreach (pages[index]) begin
    for (int port = 0; port < PORTS; port++) begin
      if (port_mask[port]) void'(inv_read(port, 4'(index), pages[index], 12'h080));
    end
  end
  wait_quiet();
endtask

// Pipeline-model cases

// Case 4: a port-0 miss on V in the cycles after the invalidation of V may still hit the old L2
// entry, and the sync written after that read must wait for its last beat
task automatic test_inv_l2_overtakes();
  directed_stream_t stream;
  inv_begin();
  set_down_latency(150, 250);
  stream = directed_stream(1'b1, 8'd1, 1'b1, 1'b1, 16'd1, 14'd1);
  for (int delay = 0; delay < 16; delay++) begin
    inv_page_t page;
    inv_page_t checked[$];
    int unsigned window;
    longint written;
    longint accepted;
    page = inv_map(stream);
    void'(inv_read(0, 4'd1, page));
    wait_quiet();

    page = inv_remap(page);
    apb_write(1'b1, kt_ref_pkg::REG_CMD_ADDR, 32'(inv_page_number(page.va)));
    apb_write(1'b1, kt_ref_pkg::REG_CMD_CTX, {2'b0, 14'd1, 16'd1});
    inv_post_and_wait(1'b1, INV_S1_ADDR, written);
    while (longint'(cycle) < written + delay - 1) @(posedge clk);
    window = inv_read_either(0, 4'd2, page);
    inv_wait_accepted(window, accepted);
    inv_sync(1'b1);
    checked.push_back(page);
    inv_check_after(checked, 4'b0011);
  end
endtask

// Case 5: misses of ports 1 to 3 keep the L2 busy while V is invalidated, and a later miss on V
// must walk
task automatic test_inv_set_read_held();
  directed_stream_t stream;
  inv_page_t busy[$];
  inv_page_t page;
  inv_page_t checked[$];
  int unsigned walk_reads;

  inv_begin();
  set_down_latency(2, 6);
  stream = directed_stream(1'b1, 8'd2, 1'b1, 1'b1, 16'd2, 14'd2);
  for (int index = 0; index < 120; index++) busy.push_back(inv_map(stream));
  page = inv_map(stream);
  foreach (busy[index]) void'(inv_read(0, 4'(index), busy[index], 12'h0, 8'd0));
  wait_quiet();
  void'(inv_read(0, 4'd1, page));
  wait_quiet();

  for (int round = 0; round < 8; round++) begin
    for (int port = 1; port < PORTS; port++) begin
      for (int index = 0; index < 40; index++) begin
        void'(inv_read(port, 4'(index), busy[(port-1)*40+index], 12'h0, 8'd0));
      end
    end
  end
  repeat (60) @(posedge clk);
  page = inv_remap(page);
  inv_command(1'b1, INV_S1_ADDR, inv_page_number(page.va), 16'd2, 14'd2);
  inv_sync(1'b1);
  wait_quiet();

  walk_reads = table_reads;
  checked.push_back(page);
  inv_check_after(checked, 4'b0001);
  directed_check(table_reads > walk_reads,
                 "inv_set_read_held: the miss on V after the sync did not walk");
  inv_check_after(checked);
endtask

// Case 6: a second read of V arrives after the invalidation while the first waits for its
// answer, and must not take that stale answer
task automatic test_inv_stale_pending();
  directed_stream_t stream;
  inv_begin();
  set_table_latency(100, 100);
  stream = directed_stream(1'b0, 8'd3, 1'b1, 1'b1, 16'd3, 14'd3);
  for (int delay = 0; delay < 12; delay++) begin
    inv_page_t page;
    inv_page_t checked[$];
    int unsigned first;
    int unsigned second;
    longint written;
    longint accepted;
    page  = inv_map(stream);
    first = inv_read(0, 4'd1, page);
    inv_wait_accepted(first, accepted);
    repeat (10) @(posedge clk);

    page = inv_remap(page);
    inv_allow(first, page.new_result.pa + 40'h40);
    apb_write(1'b0, kt_ref_pkg::REG_CMD_ADDR, 32'(inv_page_number(page.va)));
    apb_write(1'b0, kt_ref_pkg::REG_CMD_CTX, {2'b0, 14'd3, 16'd3});
    inv_post_and_wait(1'b0, INV_S1_ADDR, written);
    while (longint'(cycle) < written + delay - 1) @(posedge clk);
    second = inv_read_either(0, 4'd2, page);
    inv_wait_accepted(second, accepted);
    inv_sync(1'b0);
    checked.push_back(page);
    inv_check_after(checked, 4'b0101);
  end
endtask

// Corner cases of the requirements

// The stage-2 leaf of the guest page that holds V's last stage-1 table moves to a copy whose
// entry for V points elsewhere, while the walk of V runs
task automatic test_inv_walk_s2_change();
  directed_stream_t stream;
  inv_begin();
  set_table_latency(40, 40);
  stream = directed_stream(1'b1, 8'd4, 1'b1, 1'b1, 16'd4, 14'd4);
  for (int trial = 0; trial < 12; trial++) begin
    inv_page_t page;
    inv_page_t neighbour;
    inv_page_t checked[$];
    bit [40:0] table_gpa;
    bit [39:0] table_pa;
    bit [39:0] copy_pa;
    bit [40:0] new_gpa;
    bit [39:0] new_pa;
    int unsigned walk;
    longint accepted;

    page = inv_map(stream, 41'h0_2000_0000 + 41'(trial) * 41'h20_0000);
    neighbour = inv_map(stream, page.va + 41'h1000);
    table_gpa = kt_ref_pkg::pte_gaddr_s1(stream.s1root, 1'b1, stream.s2root, page.va, 0) & ~41'hfff;
    table_pa = kt_ref_pkg::pte_addr_s1(stream.s1root, 1'b1, stream.s2root, page.va, 0) & ~40'hfff;
    walk = inv_read(0, 4'd1, page);
    inv_wait_accepted(walk, accepted);
    repeat (trial * 50) @(posedge clk);

    copy_pa = kt_ref_pkg::alloc_page(1);
    for (int entry = 0; entry < 512; entry++) begin
      kt_ref_pkg::write_pte_raw(copy_pa + 40'(entry * 8), kt_ref_pkg::mem_read64(
                                table_pa + 40'(entry * 8)));
    end
    new_gpa = directed_guest_page(0);
    new_pa  = directed_data_page(0);
    kt_ref_pkg::map_s2(stream.s2root, new_gpa, new_pa, 0, DIRECTED_PAGE);
    kt_ref_pkg::write_pte_raw(copy_pa + 40'(page.va[20:12]) * 8, kt_ref_pkg::make_pte(
                              44'(new_gpa[40:12]), DIRECTED_PAGE));
    kt_ref_pkg::map_s2(stream.s2root, table_gpa, copy_pa, 0, kt_ref_pkg::TABLE_S2_FLAGS);
    page.new_result = directed_model(stream, page.va, 1'b0);
    directed_check(page.new_result.pa == new_pa, "inv_walk_s2_change: model does not see the copy");
    inv_allow(walk, page.new_result.pa + 40'h40);

    inv_command(1'b1, INV_S2_ADDR, inv_page_number(table_gpa), 16'd4, 14'd4);
    void'(inv_read_either(1, 4'd1, page));
    void'(inv_read(2, 4'd1, neighbour));
    inv_sync(1'b1);
    checked.push_back(page);
    checked.push_back(neighbour);
    inv_check_after(checked, 4'b0011);
  end
endtask

// A normal hit and a secure miss of the same ID on port 0 around a secure world flush. Both
// complete once in ID order. The secure read uses the new tables once the 32 cycles of the
// flush target have passed.
task automatic test_inv_flush_order();
  directed_stream_t secure;
  directed_stream_t normal;
  inv_page_t kept;
  int unsigned normal_reads;

  inv_begin();
  secure = directed_stream(1'b0, 8'd5, 1'b1, 1'b1, 16'd5, 14'd5);
  normal = directed_stream(1'b1, 8'd5, 1'b1, 1'b1, 16'd5, 14'd5);
  kept   = inv_map(normal);
  void'(inv_read(0, 4'd3, kept));
  wait_quiet();
  normal_reads = table_reads_world[1];

  for (int delay = 0; delay < 44; delay += 2) begin
    inv_page_t page;
    inv_page_t checked[$];
    longint written;
    page = inv_map(secure);
    void'(inv_read(0, 4'd1, page));
    void'(inv_read(1, 4'd1, page));
    wait_quiet();

    page = inv_remap(page);
    inv_post_and_wait(1'b0, INV_WORLD, written);
    while (longint'(cycle) < written + delay - 1) @(posedge clk);
    void'(inv_read(0, 4'd3, kept));
    if (delay < int'(INV_FLUSH_TARGET)) void'(inv_read_either(0, 4'd3, page));
    else void'(inv_read(0, 4'd3, page));
    void'(inv_read(0, 4'd3, kept, 12'h100));
    wait_quiet();
    while (longint'(cycle) < written + INV_FLUSH_TARGET) @(posedge clk);
    checked.push_back(page);
    inv_check_after(checked, 4'b0011);
  end

  // The normal page stays cached through every flush
  directed_check(table_reads_world[1] == normal_reads, $sformatf(
                 "inv_flush_order: %0d normal table reads after the secure flushes",
                 table_reads_world[1] - normal_reads
                 ));
endtask

// Design-review cases

// Arms the table-port watch on one PTE address and waits for its data, or gives up
task automatic inv_watch_read(bit [39:0] addr, int unsigned limit, output bit seen);
  longint start;
  inv_watch_addr = addr;
  inv_watch_returned = -1;
  inv_watch_armed = 1'b1;
  start = longint'(cycle);
  while (inv_watch_returned < 0 && longint'(cycle) - start < longint'(limit)) @(posedge clk);
  seen = inv_watch_returned >= 0;
  inv_watch_armed = 1'b0;
endtask

// DR-06: the INV_S1_ADDR write is swept over the cycles after the last PTE read of a walk
// returns, so the invalidation applies between the end of the walk and its install. The first
// half uses demand walks, the second the prefetch walk of the next page.
task automatic test_dr06_install_after_inv();
  directed_stream_t stream;
  int unsigned prefetches;
  inv_begin(1'b1);
  set_table_latency(30, 30);
  stream = directed_stream(1'b1, 8'd6, 1'b1, 1'b0, 16'd6, 14'd6, 1'b1, 3'd1);
  void'(inv_read(0, 4'd0, inv_map(stream)));
  wait_quiet();
  prefetches = 0;
  for (int trial = 0; trial < 40; trial++) begin
    inv_page_t first;
    inv_page_t page;
    inv_page_t checked[$];
    int unsigned walk;
    int unsigned ticket;
    bit seen;
    first = inv_map(stream);
    page  = inv_map(stream);
    apb_write(1'b1, kt_ref_pkg::REG_CMD_ADDR, 32'(inv_page_number(page.va)));
    apb_write(1'b1, kt_ref_pkg::REG_CMD_CTX, {2'b0, 14'd6, 16'd6});
    if (trial < 20) begin
      walk = inv_read(trial % 2, 4'd1, page);
    end else begin
      void'(inv_read(trial % 2, 4'd1, first));
      walk = 0;
    end
    inv_watch_read(kt_ref_pkg::pte_addr_s1(stream.s1root, 1'b0, '0, page.va, 0), 2000, seen);
    if (trial >= 20 && seen) prefetches++;

    // The walk holds its old leaf now, so the change cannot reach it
    page = inv_remap(page);
    if (walk != 0) inv_allow(walk, page.new_result.pa + 40'h40);
    while (longint'(cycle) < inv_watch_returned + trial % 20) @(posedge clk);
    ticket = inv_post_op(1'b1, INV_S1_ADDR);
    inv_collect(ticket);
    inv_sync(1'b1);
    checked.push_back(page);
    inv_check_after(checked, 4'b0011);
  end
  directed_check(
      prefetches >= 10, $sformatf(
      "dr06_install_after_inv: only %0d of 20 prefetch trials saw the prefetch walk", prefetches));
endtask

// One trial per delay: secure pages are cached, their PTEs change, the secure bank writes
// INV_WORLD and the probes are accepted a chosen number of cycles after that write. A secure
// entry still cached gives the old address without a walk, a cleared one walks and gives the
// new address, so the largest delay that still saw an old address bounds the clear time. The
// normal pages must keep hitting with no normal-world table read.
task automatic inv_flush_sweep(string label, inv_flush_mode_e mode, int step,
                               output int cleared_by);
  directed_stream_t secure;
  directed_stream_t normal;
  inv_page_t kept[$];
  int unsigned normal_reads;
  int longest;
  int earliest;

  secure = directed_stream(1'b0, 8'd7, 1'b1, 1'b1, 16'd7, 14'd7);
  normal = directed_stream(1'b1, 8'd7, 1'b1, 1'b1, 16'd7, 14'd7);
  for (int port = 0; port < PORTS; port++) begin
    kept.push_back(inv_map(normal));
    void'(inv_read(port, 4'd0, kept[port]));
  end
  wait_quiet();
  normal_reads = table_reads_world[1];
  cleared_by = -1;
  longest = -1;
  earliest = 1000;

  for (int delay = 0; delay <= int'(INV_FLUSH_TARGET) + 2; delay += step) begin
    inv_page_t pages[$];
    int unsigned probes[$];
    int unsigned secure_reads;
    int unsigned accepted_sets;
    longint written;
    int unsigned unused;

    // Four micro-TLB entries, one L2 entry that port 1 lacks, one 2 MiB entry from port 3
    for (int index = 0; index < 5; index++) pages.push_back(inv_map(secure));
    pages.push_back(inv_map(secure, 41'h0_4000_0000 + 41'(delay) * 41'h20_0000, 1));
    for (int port = 0; port < PORTS; port++) void'(inv_read(port, 4'd1, pages[port]));
    void'(inv_read(0, 4'd1, pages[4]));
    void'(inv_read(3, 4'd1, pages[5]));
    wait_quiet();
    for (int index = 0; index < 5; index++) pages[index] = inv_remap(pages[index]);
    pages[5] = inv_remap(pages[5], 1);

    case (mode)
      FLUSH_DR13: begin
        for (int index = 0; index < 7; index++) begin
          inv_command(1'b0, INV_S1_ADDR, 29'(index + 100), 16'd99, 14'd99);
        end
        inv_fill_queue(1'b1, INV_S1_ADDR, unused);
      end
      FLUSH_STOPPED_SYNCS: inv_fill_queue(1'b0, INV_SYNC, unused);
      FLUSH_FULL_TRAFFIC: begin
        inv_fill_queue(1'b0, (delay % 4 == 0) ? INV_SYNC : INV_S1_ADDR, unused);
        inv_fill_queue(1'b1, (delay % 4 == 0) ? INV_S1_ADDR : INV_SYNC, unused);
      end
      default: ;
    endcase
    inv_down_pages.delete();
    secure_reads = table_reads_world[0];

    inv_post_and_wait(1'b0, INV_WORLD, written);
    while (longint'(cycle) < written + delay - 1) @(posedge clk);
    probes.push_back(inv_read_either(0, 4'd2, pages[0]));
    probes.push_back(inv_read_either(1, 4'd2, pages[1]));
    probes.push_back(inv_read_either(2, 4'd2, pages[2]));
    probes.push_back(inv_read_either(3, 4'd2, pages[3]));
    probes.push_back(inv_read_either(1, 4'd3, pages[4]));
    probes.push_back(inv_read_either(2, 4'd3, pages[5]));
    for (int port = 0; port < PORTS; port++) void'(inv_read(port, 4'd4, kept[port], 12'h100));
    wait_quiet();

    accepted_sets = 0;
    foreach (probes[index]) begin
      longint accepted;
      int offset;
      accepted = watched_accepted.exists(probes[index]) ? watched_accepted[probes[index]] : -1;
      offset   = int'(accepted - written);
      if (accepted < 0) continue;
      accepted_sets++;
      if (offset > longest) longest = offset;
      if (offset < earliest) earliest = offset;
      if (inv_used(pages[index].old_result.pa)) begin
        if (offset + 1 > cleared_by) cleared_by = offset + 1;
      end else begin
        directed_check(inv_used(pages[index].new_result.pa), $sformatf(
                       "%s: probe %0d used neither address", label, index));
      end
    end
    directed_check(accepted_sets == probes.size(), $sformatf(
                   "%s: %0d probes have no accept cycle", label, probes.size() - accepted_sets));
    if (cleared_by <= delay) begin
      directed_check(
          table_reads_world[0] > secure_reads, $sformatf(
          "%s: new secure addresses at delay %0d without a secure table read", label, delay));
    end
  end

  directed_check(table_reads_world[1] == normal_reads, $sformatf(
                 "%s: %0d normal-world table reads, so normal entries were lost",
                 label,
                 table_reads_world[1] - normal_reads
                 ));
  directed_check(longest >= int'(INV_FLUSH_TARGET), $sformatf(
                 "%s: the latest probe came %0d cycles after the write", label, longest));
  // With no old address seen the clear came before the earliest probe, which is the bound
  if (cleared_by < 0) cleared_by = earliest;
  $display("MEASURE secure_flush_cycles %0d cycles target <= %0d (%s)", cleared_by,
           INV_FLUSH_TARGET, label);
  directed_check(cleared_by <= int'(INV_FLUSH_TARGET), $sformatf(
                 "%s: a secure entry was used %0d cycles after INV_WORLD", label, cleared_by - 1));
endtask

// DR-13: seven secure and eight normal address invalidations wait ahead of a secure flush
task automatic test_dr13_queued_flush();
  int cleared_by;
  inv_begin();
  inv_ring_stop();

  // Four held syncs fill the origin table, so the invalidations below stay in their queues
  for (int index = 0; index < 4; index++) apb_write(1'b1, kt_ref_pkg::REG_CMD_OP, 32'(INV_SYNC));
  inv_flush_sweep("dr13_queued_flush", FLUSH_DR13, 2, cleared_by);
  inv_ring_resume();
  inv_sync(1'b0);
  inv_sync(1'b1);
  inv_check_status("dr13_queued_flush", 1'b0, 4'd8, 1'b0);
  inv_check_status("dr13_queued_flush", 1'b1, 4'd8, 1'b0);
endtask

// DR-21: world and all commands with the secure queue full of syncs and the ring stopped
task automatic test_dr21_flush_stopped_ring();
  directed_stream_t secure;
  directed_stream_t normal;
  inv_page_t pages[$];
  int unsigned syncs;
  int cleared_by;
  bit [31:0] status;

  inv_begin();
  inv_ring_stop();
  inv_flush_sweep("dr21_flush_stopped_ring", FLUSH_STOPPED_SYNCS, 4, cleared_by);
  directed_check(ring.sent_by_instance[1] + ring.sent_by_instance[2] == 4, $sformatf(
                 "dr21_flush_stopped_ring: %0d INVs and SYNCs sent into the stopped ring, expected 4",
                 ring.sent_by_instance[1] + ring.sent_by_instance[2]
                 ));

  // INV_ALL takes the flush slot of a full queue too
  secure = directed_stream(1'b0, 8'd8, 1'b1, 1'b1, 16'd8, 14'd8);
  normal = directed_stream(1'b1, 8'd8, 1'b1, 1'b1, 16'd8, 14'd8);
  pages.push_back(inv_map(secure));
  pages.push_back(inv_map(normal));
  void'(inv_read(0, 4'd1, pages[0]));
  void'(inv_read(1, 4'd1, pages[1]));
  wait_quiet();
  pages[0] = inv_remap(pages[0]);
  pages[1] = inv_remap(pages[1]);
  inv_fill_queue(1'b0, INV_SYNC, syncs);
  inv_command(1'b0, INV_ALL);
  read_raw(1'b0, kt_ref_pkg::REG_CMD_STATUS, status);
  directed_check(!status[8], "dr21_flush_stopped_ring: INV_ALL into a full queue set ERROR");
  inv_command(1'b0, INV_WORLD);
  read_raw(1'b0, kt_ref_pkg::REG_CMD_STATUS, status);
  directed_check(!status[8], "dr21_flush_stopped_ring: INV_WORLD into a full queue set ERROR");

  inv_ring_resume();
  inv_wait_syncs(1'b0);
  inv_sync(1'b0);
  inv_check_after(pages);
  inv_check_status("dr21_flush_stopped_ring", 1'b0, 4'd8, 1'b0);
endtask

// DR-16: a 1 GiB stage-1 page over 4 KiB stage-2 pages leaves entries in many L2 sets. The
// specification does not give the L2 set index, so the parts differ in several page-number
// bits.
task automatic test_dr16_splinter();
  directed_stream_t stream;
  bit [40:0] base;
  bit [40:0] target;
  bit [40:0] moved;
  bit [40:0] offsets[8];
  inv_page_t parts[$];
  int unsigned walk_reads;

  inv_begin();
  stream = directed_stream(1'b1, 8'd9, 1'b1, 1'b1, 16'd9, 14'd9);
  base   = 41'h0_4000_0000;
  target = directed_guest_page(2);
  moved  = directed_guest_page(2);
  kt_ref_pkg::map_s1(stream.s1root, 1'b1, stream.s2root, base, target, 2, DIRECTED_PAGE);
  for (int index = 0; index < 8; index++) begin
    inv_page_t part;
    offsets[index] = 41'(index) * 41'h1000 + 41'(index) * 41'h10_0000 + 41'(index) * 41'h80_0000;
    kt_ref_pkg::map_s2(stream.s2root, target + offsets[index], directed_data_page(0), 0,
                       DIRECTED_PAGE);
    kt_ref_pkg::map_s2(stream.s2root, moved + offsets[index], directed_data_page(0), 0,
                       DIRECTED_PAGE);
    part.stream = stream;
    part.va = base + offsets[index];
    part.old_result = directed_model(stream, part.va, 1'b0);
    directed_check(!part.old_result.fault, "dr16_splinter: part not mapped in the model");
    parts.push_back(part);
  end
  foreach (parts[index]) begin
    void'(inv_read(1, 4'(index), parts[index]));
    void'(inv_read(2, 4'(index), parts[index]));
  end
  wait_quiet();

  // Move the whole 1 GiB page and invalidate one 4 KiB part of it
  kt_ref_pkg::map_s1(stream.s1root, 1'b1, stream.s2root, base, moved, 2, DIRECTED_PAGE);
  foreach (parts[index]) begin
    parts[index].new_result = directed_model(stream, parts[index].va, 1'b0);
    directed_check(parts[index].new_result.pa != parts[index].old_result.pa,
                   "dr16_splinter: model gives no new mapping");
  end
  inv_command(1'b1, INV_S1_ADDR, inv_page_number(parts[3].va), 16'd9, 14'd9);
  inv_sync(1'b1);

  walk_reads = table_reads;
  inv_check_after(parts);
  directed_check(table_reads > walk_reads, "dr16_splinter: the other parts did not walk");
endtask

// Secure-world flush target with both command queues full and ring traffic
task automatic test_secure_flush_target();
  int cleared_by;
  inv_begin();
  inv_ring_slow(100);
  inv_ring_traffic(1'b1);
  inv_flush_sweep("secure_flush_target", FLUSH_FULL_TRAFFIC, 1, cleared_by);
  inv_ring_traffic(1'b0);
  inv_wait_syncs(1'b0);
  inv_wait_syncs(1'b1);
  wait_ring_idle();
endtask

// Weaknesses found by reasoning

// The command write is swept from just before the AR handshake of a cold miss to 20 cycles
// after it, so one trial applies it in the cycle the walker accepts the walk. The scope rotates
// over commands that cover the request's world.
task automatic test_inv_walk_accept_race();
  directed_stream_t stream;
  bit [3:0] scopes[4] = '{INV_S1_ADDR, INV_ASID, INV_VMID, INV_WORLD};
  inv_begin();
  set_table_latency(3, 8);
  stream = directed_stream(1'b0, 8'd10, 1'b1, 1'b1, 16'd10, 14'd10);
  void'(inv_read(0, 4'd0, inv_map(stream)));
  wait_quiet();
  for (int trial = 0; trial < 96; trial++) begin
    inv_page_t page;
    inv_page_t checked[$];
    int unsigned request;
    int unsigned ticket;
    int gap;
    longint accepted;
    page = inv_map(stream);
    gap  = trial % 24 - 3;
    apb_write(1'b0, kt_ref_pkg::REG_CMD_ADDR, 32'(inv_page_number(page.va)));
    apb_write(1'b0, kt_ref_pkg::REG_CMD_CTX, {2'b0, 14'd10, 16'd10});
    if (gap < 0) begin
      page   = inv_remap(page);
      ticket = inv_post_op(1'b0, scopes[trial/24]);
      repeat (-gap) @(posedge clk);
      request = inv_read_either(0, 4'd1, page);
    end else begin
      request = inv_read(0, 4'd1, page);
      repeat (gap) @(posedge clk);
      page = inv_remap(page);
      inv_allow(request, page.new_result.pa + 40'h40);
      ticket = inv_post_op(1'b0, scopes[trial/24]);
    end
    inv_collect(ticket);
    inv_wait_accepted(request, accepted);
    $display("INFO trial %0d: command %0d written %0d cycles after the AR handshake", trial,
             scopes[trial/24], inv_op_cycle - accepted);
    inv_sync(1'b0);
    checked.push_back(page);
    inv_check_after(checked, 4'b0011);
  end
endtask

// Eight cold misses take every pending-page tag of port 0, so a later read of an L2-resident
// page waits in the port queue before its L2 request can leave
task automatic test_inv_port_queue_race();
  directed_stream_t stream;
  inv_begin();
  set_table_latency(60, 80);
  stream = directed_stream(1'b1, 8'd11, 1'b1, 1'b1, 16'd11, 14'd11);
  for (int trial = 0; trial < 20; trial++) begin
    inv_page_t page;
    inv_page_t checked[$];
    int unsigned request;
    longint accepted;
    int unsigned ticket;
    page = inv_map(stream);
    void'(inv_read(1, 4'd1, page));
    wait_quiet();
    apb_write(1'b1, kt_ref_pkg::REG_CMD_ADDR, 32'(inv_page_number(page.va)));
    apb_write(1'b1, kt_ref_pkg::REG_CMD_CTX, {2'b0, 14'd11, 16'd11});

    for (int index = 0; index < 8; index++) void'(inv_read(0, 4'(index), inv_map(stream)));
    request = inv_read(0, 4'd9, page);
    inv_wait_accepted(request, accepted);
    while (longint'(cycle) < accepted + trial - 2) @(posedge clk);

    page = inv_remap(page);
    inv_allow(request, page.new_result.pa + 40'h40);
    ticket = inv_post_op(1'b1, INV_S1_ADDR);
    inv_collect(ticket);
    inv_sync(1'b1);
    checked.push_back(page);
    inv_check_after(checked, 4'b0011);
  end
endtask

// L2 hit latency under invalidation

typedef enum int {
  HIT_INV_ASID,
  HIT_INV_S1_ADDR,
  HIT_INV_VMID_NORMAL,
  HIT_INV_WORLD_NORMAL,
  HIT_INV_RING
} hit_inv_kind_e;

longint hit_ring_in_taken = -1;
longint hit_ring_out_offered = -1;
logic   hit_ring_in_ack_last = 1'b0;
logic   hit_ring_out_req_last = 1'b0;

always @(posedge clk) begin
  hit_ring_in_ack_last  <= ring_in_ack;
  hit_ring_out_req_last <= ring_out_req;
  if (rst_n && ring_in_ack === 1'b1 && hit_ring_in_ack_last !== 1'b1) begin
    hit_ring_in_taken = longint'(cycle);
  end
  if (rst_n && ring_out_req === 1'b1 && hit_ring_out_req_last !== 1'b1) begin
    hit_ring_out_offered = longint'(cycle);
  end
end

// Pages that port 0 has walked, so that ports 1 to 3 miss their micro-TLBs and hit the L2
inv_page_t hit_pages[$];
int unsigned hit_next_use;
directed_stream_t hit_stream;

task automatic hit_prime(int unsigned count);
  for (int index = 0; index < int'(count); index++) begin
    hit_pages.push_back(inv_map(hit_stream));
    void'(inv_read(0, 4'd0, hit_pages[$], 12'h0, 8'd0));
  end
  wait_quiet();
endtask

// The next page and port that have not met yet
task automatic hit_next(output inv_page_t page, output int port);
  if (hit_next_use >= 3 * hit_pages.size()) hit_prime(4);
  page = hit_pages[hit_next_use/3];
  port = 1 + hit_next_use % 3;
  hit_next_use++;
endtask

function automatic string hit_kind_name(hit_inv_kind_e kind);
  case (kind)
    HIT_INV_ASID: return "secure INV_ASID of another ASID";
    HIT_INV_S1_ADDR: return "secure INV_S1_ADDR of another page";
    HIT_INV_VMID_NORMAL: return "normal INV_VMID";
    HIT_INV_WORLD_NORMAL: return "normal INV_WORLD";
    default: return "ring INV_VMID of another secure VMID";
  endcase
endfunction

function automatic int hit_latency(int port);
  if (table_reads != 0 || latency[port][0].size() != 1) return -1;
  return int'(latency[port][0][0]);
endfunction

// One read that should hit the L2. Returns its latency, or -1 when it walked instead.
task automatic hit_sample(inv_page_t page, int port, output int cycles, output longint accepted);
  int unsigned tag;
  clear_counters();
  tag = inv_read(port, 4'd5, page, 12'h0, 8'd0);
  inv_wait_accepted(tag, accepted);
  wait_quiet();
  cycles = hit_latency(port);
endtask

// Command registers of one trial, written ahead of it so that only CMD_OP needs placing
task automatic hit_command_prepare(hit_inv_kind_e kind, int offset, output bit world,
                                   output bit [3:0] opcode);
  world = kind inside {HIT_INV_VMID_NORMAL, HIT_INV_WORLD_NORMAL};
  opcode = kind == HIT_INV_ASID ? INV_ASID : kind == HIT_INV_S1_ADDR ? INV_S1_ADDR :
      kind == HIT_INV_VMID_NORMAL ? INV_VMID : INV_WORLD;
  if (kind != HIT_INV_RING) begin
    apb_write(world, kt_ref_pkg::REG_CMD_ADDR, 32'h1F00_0000 | 32'(offset & 255));
    apb_write(world, kt_ref_pkg::REG_CMD_CTX, {2'b0, 14'd12, 16'd99});
  end
  while (apb_completed != apb_issued || apb_requests.size() != 0) @(posedge clk);
  hit_ring_in_taken = -1;
endtask

// CMD_OP write, or the ring message offered by a model node
task automatic hit_command_send(hit_inv_kind_e kind, bit world, bit [3:0] opcode, int offset,
                                output int unsigned ticket);
  int unsigned uid;
  ticket = 0;
  if (kind == HIT_INV_RING) begin
    ring.inject_inv(2, INV_VMID, 1'b0, '0, '0, 14'h3E00 | 14'(offset & 255), '0, uid);
  end else begin
    ticket = inv_post_op(world, opcode);
  end
endtask

// Cycles from the client handshake to the CMD_OP write, or to the instance's ack of the ring
// message
function automatic int hit_command_seen(hit_inv_kind_e kind, longint accepted);
  if (kind == HIT_INV_RING)
    return hit_ring_in_taken < 0 ? 1000 : int'(hit_ring_in_taken - accepted);
  return int'(inv_op_cycle - accepted);
endfunction

// One trial with one invalidation. The command is written, or the ring message offered, about
// offset cycles after the read is queued, and the offset actually seen is returned.
task automatic hit_trial(hit_inv_kind_e kind, int offset, output int seen, output int cycles);
  inv_page_t page;
  int port;
  int unsigned tag;
  int unsigned ticket;
  longint accepted;
  bit world;
  bit [3:0] opcode;

  hit_next(page, port);
  hit_command_prepare(kind, offset, world, opcode);
  @(posedge clk);

  clear_counters();
  if (offset >= 0) begin
    tag = inv_read(port, 4'd5, page, 12'h0, 8'd0);
    repeat (offset) @(posedge clk);
  end
  hit_command_send(kind, world, opcode, offset, ticket);
  if (offset < 0) begin
    repeat (-offset) @(posedge clk);
    tag = inv_read(port, 4'd5, page, 12'h0, 8'd0);
  end
  inv_wait_accepted(tag, accepted);
  if (kind != HIT_INV_RING) inv_collect(ticket);
  wait_quiet();
  wait_ring_idle();

  cycles = hit_latency(port);
  seen   = hit_command_seen(kind, accepted);
endtask

// Sweeps one kind of invalidation over a window of offsets and returns the worst latency. With
// four (eight) set every trial is one of four ports missing together (with a read and a write
// each), and its latency the worst of the requests that hit, which the caller checks.
task automatic hit_sweep(hit_inv_kind_e kind, int first, int last, output int worst,
                         input bit four = 1'b0, input bit eight = 1'b0);
  bit covered[int];
  bit tried  [int];
  int walked;
  worst  = 0;
  walked = 0;
  for (int attempt = 0; attempt < 4; attempt++) begin
    int missing;
    missing = 0;
    for (int offset = first; offset <= last; offset++) missing += !covered.exists(offset);
    if (missing == 0) break;
    for (int target = first - 24; target <= last + 2; target++) begin
      int seen;
      int cycles;
      if (kind != HIT_INV_RING && (target < first - attempt || target > last)) continue;
      if (tried.exists(target)) continue;
      tried[target] = 1'b1;
      if (eight) eight_command_trial(kind, target, seen, cycles);
      else if (four) four_command_trial(kind, target, seen, cycles);
      else hit_trial(kind, target, seen, cycles);
      if (cycles < 0) begin
        walked++;
        $display("INFO %s: %s at %0d walked, no sample", test_name, hit_kind_name(kind), seen);
        continue;
      end
      $display("INFO %s: %s at %0d: L2 hit after %0d cycles", test_name, hit_kind_name(kind), seen,
               cycles);
      if (seen >= first && seen <= last) covered[seen] = 1'b1;
      if (cycles > worst) worst = cycles;
      if (!four && !eight) begin
        directed_check(cycles <= 8, $sformatf(
                       "%s: %s %0d cycles after the handshake: L2 hit after %0d cycles",
                       test_name,
                       hit_kind_name(
                           kind
                       ),
                       seen,
                       cycles
                       ));
      end
      if (kind == HIT_INV_RING && seen > last) break;
    end
  end
  for (int offset = first; offset <= last; offset++) begin
    directed_check(covered.exists(offset), $sformatf(
                   "%s: no L2 hit sampled with a %s %0d cycles after the handshake",
                   test_name,
                   hit_kind_name(
                       kind
                   ),
                   offset
                   ));
  end
  $display("INFO %s: %s: worst %0d cycles, %0d trials walked", test_name, hit_kind_name(kind),
           worst, walked);
endtask

// Both banks write INV_VMID of VMIDs no stream uses as fast as the APB allows. A command that
// finds its queue full is refused, so both queues stay full.
bit hit_flood_on = 1'b0;

task automatic hit_local_flood();
  fork
    begin
      int unsigned count;
      count = 0;
      while (hit_flood_on) begin
        apb_result_t result;
        bit world;
        world = count[0];
        apb_transfer(
            '{
                write: 1'b1,
                world: world,
                addr: kt_ref_pkg::REG_CMD_CTX,
                data: {2'b0, 14'h3D00 | 14'(count[8:1]), 16'h0},
                strb: 4'hf
            },
            result);
        apb_transfer(
            '{
                write: 1'b1,
                world: world,
                addr: kt_ref_pkg::REG_CMD_OP,
                data: 32'(INV_VMID),
                strb: 4'hf
            },
            result);
        count++;
      end
    end
  join_none
endtask

// A read that walks instead of hitting is allowed, because an invalidation may clear more than
// it names, so the watchdog covers every read and the hit figure only the reads that hit. With
// four set every sample is four ports missing together.
task automatic hit_saturated(string label, int unsigned samples, output int worst_hit,
                             output int worst_read, input bit four = 1'b0);
  int walked;
  int reads;
  int unsigned sent;
  int unsigned forwarded;
  worst_hit = -1;
  worst_read = 0;
  walked = 0;
  reads = 0;
  sent = ring.sent_by_instance[1];
  forwarded = ring.forwarded_by_instance[1];
  repeat (200) @(posedge clk);
  for (int index = 0; index < int'(samples); index++) begin
    int cycles[PORTS];
    int read_cycles[PORTS];
    int count;
    if (four) begin
      four_trial(0, 1'b0, HIT_INV_RING, 0, cycles, read_cycles);
      count = PORTS;
    end else begin
      inv_page_t page;
      int port;
      longint accepted;
      hit_next(page, port);
      hit_sample(page, port, cycles[0], accepted);
      read_cycles[0] = latency[port][0].size() == 1 ? int'(latency[port][0][0]) : 100_000;
      count = 1;
    end
    for (int read = 0; read < count; read++) begin
      reads++;
      if (read_cycles[read] > worst_read) worst_read = read_cycles[read];
      if (cycles[read] < 0) walked++;
      else if (cycles[read] > worst_hit) worst_hit = cycles[read];
      directed_check(read_cycles[read] <= 1000, $sformatf(
                     "%s: %s: read valid downstream after %0d cycles, past the 1,000-cycle watchdog",
                     test_name,
                     label,
                     read_cycles[read]
                     ));
    end
    repeat ($urandom_range(20)) @(posedge clk);
  end
  $display(
      "INFO %s: %s: %0d of %0d reads hit the L2, %0d walked, %0d local INV sent and %0d INV forwarded meanwhile",
      test_name, label, reads - walked, reads, walked, ring.sent_by_instance[1] - sent,
      ring.forwarded_by_instance[1] - forwarded);
endtask

function automatic string hit_figure(int cycles);
  return cycles < 0 ? "none" : $sformatf("%0d", cycles);
endfunction

function automatic void hit_report(string label, int worst[2]);
  if (worst[0] < 0) $display("MEASURE l2_hit_latency_%s none, every read walked", label);
  else $display("MEASURE l2_hit_latency_%s %0d cycles target <= 8", label, worst[0]);
  $display("MEASURE l2_resident_read_latency_%s %0d cycles watchdog <= 1000", label, worst[1]);
endfunction

// One apply per trial, every kind. The flush of the other world applies two cycles after its
// write, and the queued and ring commands a few cycles after theirs, so the windows start early
// enough to put an apply in every cycle of the lookups.
task automatic hit_sweep_kinds(output int single, input bit four = 1'b0);
  int worst;
  hit_inv_kind_e kinds[5] = '{
      HIT_INV_ASID,
      HIT_INV_S1_ADDR,
      HIT_INV_VMID_NORMAL,
      HIT_INV_WORLD_NORMAL,
      HIT_INV_RING
  };
  single = 0;
  foreach (kinds[index]) begin
    case (kinds[index])
      HIT_INV_WORLD_NORMAL: hit_sweep(kinds[index], -4, 8, worst, four);
      HIT_INV_RING: hit_sweep(kinds[index], -2, 8, worst, four);
      default: hit_sweep(kinds[index], -14, 8, worst, four);
    endcase
    if (worst > single) single = worst;
  end
endtask

// Both queues kept full from the APB, then the ring flooded as well, then the ring flooded alone.
// The reads use pages walked before the floods, because a walk that meets an invalidation of its
// world is installed nowhere. While the instance has local commands waiting, the ring model
// yields to its turns, so the ring brings few arrivals until the queues are empty.
task automatic hit_flood_phases(int unsigned samples, bit four, output int local_only[2],
                                output int saturated[2], output int ring_only[2]);
  int unsigned forwarded;
  if (four) four_stock(3 * samples);
  else hit_prime(samples);
  ring.take_delay_min = 0;
  ring.take_delay_max = 0;
  hit_flood_on = 1'b1;
  hit_local_flood();
  hit_saturated("both queues full", samples, local_only[0], local_only[1], four);
  ring.flood = 1'b1;
  hit_saturated("both queues full and the ring flooded", samples, saturated[0], saturated[1], four);

  hit_flood_on = 1'b0;
  while (apb_completed != apb_issued || apb_requests.size() != 0) @(posedge clk);
  hit_queues_drain();
  forwarded = ring.forwarded_by_instance[1];
  hit_saturated("the ring flooded alone", samples, ring_only[0], ring_only[1], four);
  directed_check(ring.forwarded_by_instance[1] != forwarded, $sformatf(
                 "%s: no ring INV was forwarded with the ring flooded alone", test_name));
  ring.flood = 1'b0;
  ring.take_delay_max = 3;
  wait_ring_idle();
endtask

// Clears the refusals of the flood and waits until both queues are empty
task automatic hit_queues_drain();
  for (int world = 0; world < 2; world++) begin
    bit [31:0] status;
    longint start;
    start = longint'(cycle);
    read_raw(world[0], kt_ref_pkg::REG_CMD_STATUS, status);
    if (status[8]) apb_write(world[0], kt_ref_pkg::REG_CMD_STATUS, 32'h100);
    while (status[3:0] != 4'd8 && longint'(cycle) - start < 20_000) begin
      read_raw(world[0], kt_ref_pkg::REG_CMD_STATUS, status);
    end
    directed_check(status[3:0] == 4'd8, $sformatf(
                   "%s: bank %0d still holds %0d commands 20,000 cycles after the flood",
                   test_name,
                   world,
                   8 - status[3:0]
                   ));
  end
endtask

task automatic hit_begin();
  inv_begin();
  set_down_latency(1, 4);
  ring.set_delays(0, 0, 0, 0);
  hit_stream = directed_stream(1'b0, 8'd12, 1'b1, 1'b1, 16'd12, 14'd12);
  hit_pages.delete();
  hit_next_use = 0;
endtask

task automatic test_l2_hit_under_inv();
  int alone;
  int single;
  int saturated [2];
  int local_only[2];
  int ring_only [2];

  hit_begin();
  hit_prime(4);

  // Alone
  alone = 0;
  for (int index = 0; index < 6; index++) begin
    inv_page_t page;
    int port;
    int cycles;
    longint accepted;
    hit_next(page, port);
    hit_sample(page, port, cycles, accepted);
    directed_check(cycles >= 0, "l2_hit_under_inv: a read of an L2-resident page walked");
    if (cycles > alone) alone = cycles;
  end
  $display("MEASURE l2_hit_latency_alone %0d cycles target <= 8", alone);
  directed_check(alone <= 8, $sformatf("l2_hit_under_inv: L2 hit alone after %0d cycles", alone));

  hit_sweep_kinds(single);
  $display("MEASURE l2_hit_latency_one_inv %0d cycles target <= 8", single);

  hit_flood_phases(24, 1'b0, local_only, saturated, ring_only);
  hit_report("queues_full", local_only);
  hit_report("saturated", saturated);
  hit_report("ring_flood", ring_only);
  directed_check(local_only[0] <= 8 && saturated[0] <= 8 && ring_only[0] <= 8, $sformatf(
                 "l2_hit_under_inv: L2 hit after %s cycles with both queues full, %s with the ring flooded as well and %s with the ring flooded alone",
                 hit_figure(
                     local_only[0]
                 ),
                 hit_figure(
                     saturated[0]
                 ),
                 hit_figure(
                     ring_only[0]
                 )
                 ));
endtask

// Ports that miss together. Page p is walked first by the port after the one that will use it, so
// that it is held in the L2 and in no micro-TLB of its own port, and then every port reads its
// own page (and writes another, for the eight-miss trials) with all handshakes in one cycle.

bit [40:0] four_next_va;
bit four_watch_on = 1'b0;
bit four_table_read[bit [39:0]];
int four_seen;

always @(posedge clk) begin
  if (rst_n && four_watch_on && table_bus.arvalid && table_bus.arready) begin
    four_table_read[40'(table_bus.araddr)] = 1'b1;
  end
end

task automatic four_prime(int unsigned size, int unsigned count, output inv_page_t pages[$]);
  pages.delete();
  for (int index = 0; index < int'(count); index++) begin
    if (size == 0) begin
      pages.push_back(inv_map(hit_stream));
    end else begin
      pages.push_back(inv_map(hit_stream, four_next_va, size));
      four_next_va += 41'(directed_page_bytes(size));
    end
    void'(inv_read((index * PORTS / int'(count) + 1) % PORTS, 4'd0, pages[$], 12'h0, 8'd0));
  end
  wait_quiet();
endtask

// Trials of the flood phases take pages primed before the flood, because a walk that an
// invalidation of its world meets is installed nowhere
inv_page_t four_ready[$];

task automatic four_stock(int unsigned trials);
  for (int trial = 0; trial < int'(trials); trial++) begin
    inv_page_t pages[$];
    four_prime(0, PORTS, pages);
    foreach (pages[port]) four_ready.push_back(pages[port]);
  end
endtask

function automatic int unsigned four_write(int port, inv_page_t page);
  int unsigned tag;
  tag = queue_request(
      port,
      1'b1,
      make_request(
          4'd6, page.va, 8'd0, {1'b0, page.stream.world, 1'b1}, page.stream.sid, 3'd4, BURST_INCR)
  );
  watched[tag] = -1;
  return tag;
endfunction

// With writes set, request 2p is the read of port p and request 2p + 1 its write
function automatic void four_queue(inv_page_t pages[$], bit writes, output int unsigned tags[$]);
  tags.delete();
  foreach (pages[request]) begin
    if (writes && request % 2 == 1) tags.push_back(four_write(request / 2, pages[request]));
    else
      tags.push_back(inv_read(writes ? request / 2 : request, 4'd6, pages[request], 12'h0, 8'd0));
  end
endfunction

// One trial, with a command placed about offset cycles from the requests when with_command is
// set. cycles gives each request's L2 hit latency, or -1 when it walked, which shows as a read of
// its page's stage-1 leaf on the table port, and request_cycles the latency of every request.
task automatic four_requests(int unsigned size, inv_page_t pages[$], bit writes, bit with_command,
                             hit_inv_kind_e kind, int offset, output int cycles[$],
                             output int request_cycles[$]);
  int unsigned tags[$];
  longint accepted[$];
  int unsigned ticket;
  bit world;
  bit [3:0] opcode;
  bit together;
  string handshakes;

  if (with_command) hit_command_prepare(kind, offset, world, opcode);

  // Queued between edges, so that the clients raise their VALIDs at the same edge
  @(negedge clk);
  clear_counters();
  four_table_read.delete();
  four_watch_on = 1'b1;
  if (!with_command || offset >= 0) begin
    four_queue(pages, writes, tags);
    if (with_command) repeat (offset) @(posedge clk);
  end
  if (with_command) hit_command_send(kind, world, opcode, offset, ticket);
  if (with_command && offset < 0) begin
    repeat (-offset) @(posedge clk);
    @(negedge clk);
    four_queue(pages, writes, tags);
  end
  foreach (tags[request]) begin
    longint when;
    inv_wait_accepted(tags[request], when);
    accepted.push_back(when);
  end
  if (with_command && kind != HIT_INV_RING) inv_collect(ticket);
  wait_quiet();
  if (with_command) wait_ring_idle();
  four_watch_on = 1'b0;

  together = 1'b1;
  handshakes = "";
  foreach (accepted[request]) begin
    together &= accepted[request] == accepted[0];
    handshakes = {handshakes, request == 0 ? "" : ", ", $sformatf("%0d", accepted[request])};
  end
  directed_check(together, $sformatf(
                 "%s: the %0d handshakes came in cycles %s", test_name, accepted.size(), handshakes
                 ));

  cycles.delete();
  request_cycles.delete();
  foreach (pages[request]) begin
    int port;
    bit write;
    bit [39:0] leaf;
    int seen;
    port = writes ? request / 2 : request;
    write = writes && request % 2 == 1;
    leaf = kt_ref_pkg::pte_addr_s1(hit_stream.s1root, hit_stream.s2en, hit_stream.s2root,
                                   pages[request].va, int'(size));
    seen = latency[port][write].size() == 1 ? int'(latency[port][write][0]) : 100_000;
    request_cycles.push_back(seen);
    cycles.push_back(four_table_read.exists(leaf) ? -1 : seen);
  end
  if (with_command) four_seen = hit_command_seen(kind, accepted[0]);
endtask

task automatic four_trial(int unsigned size, bit with_command, hit_inv_kind_e kind, int offset,
                          output int cycles[PORTS], output int read_cycles[PORTS]);
  inv_page_t pages[$];
  int hit_cycles[$];
  int request_cycles[$];
  if (four_ready.size() >= PORTS) repeat (PORTS) pages.push_back(four_ready.pop_front());
  else four_prime(size, PORTS, pages);
  four_requests(size, pages, 1'b0, with_command, kind, offset, hit_cycles, request_cycles);
  foreach (cycles[port]) begin
    cycles[port] = hit_cycles[port];
    read_cycles[port] = request_cycles[port];
  end
endtask

// A sweep trial of hit_sweep: the worst of the reads that hit, or -1 when all four walked
task automatic four_command_trial(hit_inv_kind_e kind, int offset, output int seen,
                                  output int cycles);
  int port_cycles[PORTS];
  int read_cycles[PORTS];
  four_trial(0, 1'b1, kind, offset, port_cycles, read_cycles);
  seen   = four_seen;
  cycles = -1;
  foreach (port_cycles[port]) if (port_cycles[port] > cycles) cycles = port_cycles[port];
endtask

task automatic test_l2_hit_four_ports();
  int ranked[PORTS];
  int single;
  int saturated[2];
  int local_only[2];
  int ring_only[2];

  hit_begin();
  four_next_va = 41'h0_4000_0000;
  four_ready.delete();

  // Alone, on 4 KiB pages (SRAM) and 2 MiB pages (superpage array)
  ranked = '{default: 0};
  for (int trial = 0; trial < 8; trial++) begin
    int cycles[PORTS];
    int read_cycles[PORTS];
    int sorted[$];
    four_trial(trial % 2, 1'b0, HIT_INV_RING, 0, cycles, read_cycles);
    foreach (cycles[port]) begin
      directed_check(
          cycles[port] >= 0, $sformatf(
          "l2_hit_four_ports: alone, the read of port %0d walked instead of hitting the L2", port));
      sorted.push_back(cycles[port]);
    end
    sorted.sort();
    foreach (sorted[rank]) if (sorted[rank] > ranked[rank]) ranked[rank] = sorted[rank];
    $display(
        "INFO l2_hit_four_ports: alone, %s pages: ports 0 to 3 valid downstream after %0d, %0d, %0d and %0d cycles",
        trial % 2 == 1 ? "2 MiB" : "4 KiB", cycles[0], cycles[1], cycles[2], cycles[3]);
  end
  $display(
      "MEASURE l2_hit_four_ports_alone %0d, %0d, %0d and %0d cycles, first to last, target <= 8",
      ranked[0], ranked[1], ranked[2], ranked[3]);

  hit_sweep_kinds(single, 1'b1);
  $display("MEASURE l2_hit_four_ports_one_inv %0d cycles target <= 8", single);

  hit_flood_phases(8, 1'b1, local_only, saturated, ring_only);
  hit_report("four_ports_queues_full", local_only);
  hit_report("four_ports_saturated", saturated);
  hit_report("four_ports_ring_flood", ring_only);

  directed_check(
      ranked[PORTS-1] <= 8 && single <= 8 && local_only[0] <= 8 && saturated[0] <= 8 &&
      ring_only[0] <= 8,
      $sformatf(
      "l2_hit_four_ports: L2 hits of four same-cycle misses valid downstream after up to %0d cycles alone, %0d with one apply, %s with both queues full, %s with the ring flooded as well and %s with the ring flooded alone, budget 8",
      ranked[PORTS-1],
      single,
      hit_figure(
          local_only[0]
      ),
      hit_figure(
          saturated[0]
      ),
      hit_figure(
          ring_only[0]
      )
      ));
endtask

// Two superpage clears waiting at once. Secure reads of all four ports miss their micro-TLBs and
// hit L2 superpages in nearly every cycle, while normal INV_WORLD writes at the APB rate meet a
// flooded ring. A flush applies two cycles after its write, and an arrival held back in the
// cycle that chose the flush applies in the cycle after it, so two clears can queue behind a
// lookup that entered in the cycle of the first. Pages of both worlds change before the burst,
// and reads after the syncs must use the new tables.

localparam int unsigned PAIR_PAGES = 40;
localparam int unsigned PAIR_CHANGED = 4;
localparam int unsigned PAIR_FLUSHES = 40;

inv_page_t pair_steady[$];
inv_page_t pair_changed[$];
bit pair_traffic_on = 1'b0;
bit pair_count_on = 1'b0;
int unsigned pair_full_cycles = 0;

// The L2 checker's view of its superpage clear queue
always @(posedge clk) begin
  if (rst_n && pair_count_on && dut.u_l2tlb.u_sva.clear_pair) pair_full_cycles++;
end

// Each port keeps two reads queued, over more pages than its micro-TLB holds. Every eighth read
// goes to a changed page and may use its old or new mapping.
task automatic pair_traffic();
  pair_traffic_on = 1'b1;
  fork
    begin
      int unsigned count;
      int unsigned next  [PORTS];
      count = 0;
      foreach (next[port]) next[port] = 9 * port;
      while (pair_traffic_on) begin
        for (int port = 0; port < PORTS; port++) begin
          if (read_requests[port].size() < 2) begin
            if (count % 8 == 7) begin
              void'(inv_read_either(port, 4'(count), pair_changed[count/8%pair_changed.size()],
                                    12'h0));
            end else begin
              void'(inv_read(
                  port, 4'(count), pair_steady[next[port]%pair_steady.size()], 12'h0, 8'd0
              ));
              next[port]++;
            end
            count++;
          end
        end
        @(posedge clk);
      end
    end
  join_none
endtask

task automatic test_inv_super_clear_pair();
  directed_stream_t secure;
  directed_stream_t normal;
  inv_page_t pages[$];
  int unsigned uids[$];
  int unsigned tickets[$];
  int unsigned rounds;

  inv_begin();
  set_down_latency(1, 4);
  ring.set_delays(0, 0, 0, 0);
  ring.take_delay_min = 0;
  ring.take_delay_max = 0;
  secure = directed_stream(1'b0, 8'd20, 1'b1, 1'b1, 16'd20, 14'd20);
  normal = directed_stream(1'b1, 8'd21, 1'b1, 1'b1, 16'd21, 14'd21);

  // 2 MiB pages, all held in the superpage array
  for (int index = 0; index < int'(PAIR_PAGES + PAIR_CHANGED); index++) begin
    bit [40:0] va;
    va = 41'h0_8000_0000 + 41'(index) * 41'h20_0000;
    pages.push_back(inv_map(index < int'(PAIR_PAGES) ? secure : normal, va, 1));
    void'(inv_read(index % PORTS, 4'd0, pages[$], 12'h0, 8'd0));
  end
  wait_quiet();

  // The first secure pages are invalidated by ring INV_S1_ADDR and the normal ones by the
  // flushes
  pair_steady.delete();
  pair_changed.delete();
  foreach (pages[index]) begin
    if (index < int'(PAIR_CHANGED) || index >= int'(PAIR_PAGES)) begin
      pair_changed.push_back(inv_remap(pages[index], 1));
    end else begin
      pair_steady.push_back(pages[index]);
    end
  end

  pair_traffic();
  repeat (300) @(posedge clk);
  pair_full_cycles = 0;
  pair_count_on = 1'b1;
  for (rounds = 0; rounds < 4 && (rounds == 0 || pair_full_cycles == 0); rounds++) begin
    ring.flood = 1'b1;
    if (rounds == 0) begin
      for (int index = 0; index < int'(PAIR_CHANGED); index++) begin
        int unsigned uid;
        ring.inject_inv(0, INV_S1_ADDR, 1'b0, inv_page_number(pair_changed[index].va), 16'd20,
                        14'd20, 8'd0, uid);
        uids.push_back(uid);
      end
    end
    for (int flush = 0; flush < int'(PAIR_FLUSHES); flush++) begin
      tickets.push_back(inv_post_op(1'b1, INV_WORLD));
    end
    while (tickets.size() != 0) inv_collect(tickets.pop_front());
    ring.flood = 1'b0;
    repeat (100) @(posedge clk);
  end
  pair_count_on = 1'b0;
  $display(
      "INFO inv_super_clear_pair: two superpage clears waited together in %0d cycles, %0d flush bursts run",
      pair_full_cycles, rounds);
  directed_check(pair_full_cycles != 0, $sformatf(
                 "inv_super_clear_pair: the superpage clear queue never held two clears, %0d flush bursts run",
                 rounds
                 ));

  // Syncs written once every invalidation has applied
  foreach (uids[index]) begin
    bit done;
    ring.wait_returned(uids[index], 20_000, done);
    directed_check(done, "inv_super_clear_pair: a ring INV_S1_ADDR did not return");
  end
  wait_ring_idle();
  inv_sync(1'b0);
  inv_sync(1'b1);
  pair_traffic_on = 1'b0;
  wait_quiet();
  inv_check_after(pair_changed);
endtask

// Eight misses in one cycle: every port reads one page and writes another, all held in the L2

localparam int unsigned EIGHT_REQUESTS = 2 * PORTS;

int unsigned eight_size;
int eight_worst_inv[EIGHT_REQUESTS];

function automatic string eight_figures(int cycles[EIGHT_REQUESTS]);
  string text;
  text = "";
  foreach (cycles[request]) begin
    text = {
      text,
      request == 0 ? "" : ", ",
      $sformatf("s%0d %s %s", request / 2, request % 2 ? "AW" : "AR", hit_figure(cycles[request]))
    };
  end
  return text;
endfunction

task automatic eight_trial(int unsigned size, bit with_command, hit_inv_kind_e kind, int offset,
                           output int cycles[EIGHT_REQUESTS]);
  inv_page_t pages[$];
  int hit_cycles[$];
  int request_cycles[$];
  four_prime(size, EIGHT_REQUESTS, pages);
  four_requests(size, pages, 1'b1, with_command, kind, offset, hit_cycles, request_cycles);
  foreach (cycles[request]) cycles[request] = hit_cycles[request];
endtask

// A sweep trial of hit_sweep: the worst of the requests that hit, or -1 when all eight walked.
// The worst of each request over the sweeps is kept for the report.
task automatic eight_command_trial(hit_inv_kind_e kind, int offset, output int seen,
                                   output int cycles);
  int request_cycles[EIGHT_REQUESTS];
  eight_trial(eight_size, 1'b1, kind, offset, request_cycles);
  seen   = four_seen;
  cycles = -1;
  foreach (request_cycles[request]) begin
    if (request_cycles[request] > cycles) cycles = request_cycles[request];
    if (request_cycles[request] > eight_worst_inv[request]) begin
      eight_worst_inv[request] = request_cycles[request];
    end
  end
  $display("INFO %s: %s pages, %s at %0d: %s", test_name, eight_size == 1 ? "2 MiB" : "4 KiB",
           hit_kind_name(kind), seen, eight_figures(request_cycles));
endtask

task automatic test_l2_hit_eight_misses();
  int alone[EIGHT_REQUESTS];
  int ranked[EIGHT_REQUESTS];
  int alone_worst;
  int inv_worst;
  hit_inv_kind_e kinds[5] = '{
      HIT_INV_ASID,
      HIT_INV_S1_ADDR,
      HIT_INV_VMID_NORMAL,
      HIT_INV_WORLD_NORMAL,
      HIT_INV_RING
  };

  hit_begin();
  four_next_va = 41'h0_4000_0000;

  // Alone, on 4 KiB pages (SRAM) and 2 MiB pages (superpage array)
  alone = '{default: 0};
  ranked = '{default: 0};
  for (int trial = 0; trial < 8; trial++) begin
    int cycles[EIGHT_REQUESTS];
    int sorted[$];
    eight_trial(trial % 2, 1'b0, HIT_INV_RING, 0, cycles);
    foreach (cycles[request]) begin
      directed_check(cycles[request] >= 0, $sformatf(
                     "l2_hit_eight_misses: alone, the s%0d %s walked instead of hitting the L2",
                     request / 2,
                     request % 2 ? "write" : "read"
                     ));
      if (cycles[request] > alone[request]) alone[request] = cycles[request];
      sorted.push_back(cycles[request]);
    end
    sorted.sort();
    foreach (sorted[rank]) if (sorted[rank] > ranked[rank]) ranked[rank] = sorted[rank];
    $display("INFO l2_hit_eight_misses: alone, %s pages: %s", trial % 2 == 1 ? "2 MiB" : "4 KiB",
             eight_figures(cycles));
  end
  $display("MEASURE l2_hit_eight_misses_alone %s cycles target <= 8", eight_figures(alone));
  $display(
      "MEASURE l2_hit_eight_misses_alone_ranked %0d, %0d, %0d, %0d, %0d, %0d, %0d and %0d cycles, first to last, target <= 8",
      ranked[0], ranked[1], ranked[2], ranked[3], ranked[4], ranked[5], ranked[6], ranked[7]);

  // One apply per trial over every cycle of the eight lookups, which run up to four cycles
  // longer than those of four ports, on both page sizes
  eight_worst_inv = '{default: -1};
  for (int size = 0; size < 2; size++) begin
    eight_size = size;
    foreach (kinds[index]) begin
      int worst;
      case (kinds[index])
        HIT_INV_WORLD_NORMAL: hit_sweep(kinds[index], -4, 12, worst, 1'b0, 1'b1);
        HIT_INV_RING: hit_sweep(kinds[index], -2, 12, worst, 1'b0, 1'b1);
        default: hit_sweep(kinds[index], -14, 12, worst, 1'b0, 1'b1);
      endcase
    end
  end
  $display("MEASURE l2_hit_eight_misses_one_inv %s cycles target <= 8", eight_figures(
           eight_worst_inv));

  alone_worst = 0;
  inv_worst   = 0;
  foreach (alone[request]) begin
    if (alone[request] > alone_worst) alone_worst = alone[request];
    if (eight_worst_inv[request] > inv_worst) inv_worst = eight_worst_inv[request];
  end
  directed_check(alone_worst <= 8 && inv_worst <= 8, $sformatf(
                 "l2_hit_eight_misses: L2 hits of eight same-cycle misses valid downstream after up to %0d cycles alone and %0d with one apply, budget 8",
                 alone_worst,
                 inv_worst
                 ));
endtask

// Superpage invalidation under four-port traffic. The ports read 2 MiB pages held in the L2
// superpage array, more of them than a micro-TLB holds, while software moves some of the pages
// and invalidates them with every scope that reaches superpage entries, from both banks and from
// the ring. The moves go through the sync tracker, so every read is checked against the
// reference model, and may take the old mapping only until a sync that covers the move completes.

typedef struct {
  inv_page_t page;
  int owner;
  bit global_page;
} super_inv_page_t;

// A and B share a VMID and their stage-2 tables, C has A's ASID under another VMID, and D has
// A's numbers in the secure world
localparam int SUPER_INV_A = 0;
localparam int SUPER_INV_B = 1;
localparam int SUPER_INV_C = 2;
localparam int SUPER_INV_D = 3;

directed_stream_t super_inv_streams[4];
bit [15:0] super_inv_asid[4] = '{16'd40, 16'd41, 16'd40, 16'd40};
bit [13:0] super_inv_vmid[4] = '{14'd40, 14'd40, 14'd41, 14'd40};
super_inv_page_t super_inv_pages[$];
bit super_inv_traffic_on = 1'b0;
int unsigned super_inv_queued[PORTS];

// Reads queued per page and port since the last sync, at index page * PORTS + port
int unsigned super_inv_reads[];

function automatic string super_inv_scope(bit [3:0] opcode);
  case (opcode)
    INV_S1_ADDR: return "INV_S1_ADDR";
    INV_S1_ADDR_VMID: return "INV_S1_ADDR_VMID";
    INV_S2_ADDR: return "INV_S2_ADDR";
    INV_ASID: return "INV_ASID";
    INV_VMID: return "INV_VMID";
    INV_WORLD: return "INV_WORLD";
    default: return "INV_ALL";
  endcase
endfunction

function automatic string super_inv_describe(int index);
  return $sformatf(
      "page %h of stream %0d in bank %0d",
      super_inv_pages[index].page.va,
      super_inv_pages[index].page.stream.sid,
      super_inv_pages[index].page.stream.world
  );
endfunction

task automatic super_inv_add(int owner, bit [40:0] va);
  super_inv_page_t entry;
  entry.page = inv_map(super_inv_streams[owner], va, 1);
  entry.owner = owner;
  entry.global_page = 1'b0;
  super_inv_pages.push_back(entry);
endtask

// Mapped identically through A and B, as software must map a global page
task automatic super_inv_add_global(bit [40:0] va);
  bit [40:0] gpa;
  bit [39:0] pa;
  gpa = directed_guest_page(1);
  pa  = directed_data_page(1);
  foreach (super_inv_streams[owner]) begin
    super_inv_page_t entry;
    if (owner != SUPER_INV_A && owner != SUPER_INV_B) continue;
    directed_map(super_inv_streams[owner], va, gpa, pa, 1, DIRECTED_PAGE | kt_ref_pkg::PTE_G);
    entry.page.stream = super_inv_streams[owner];
    entry.page.va = va;
    entry.page.old_result = directed_model(entry.page.stream, va, 1'b0);
    entry.page.new_result = entry.page.old_result;
    entry.owner = owner;
    entry.global_page = 1'b1;
    super_inv_pages.push_back(entry);
  end
endtask

// Each port keeps two reads queued and goes through every page in turn, from a starting point
// of its own, at a random 64-byte line of the 2 MiB page
task automatic super_inv_traffic();
  super_inv_traffic_on = 1'b1;
  fork
    begin
      int unsigned count;
      int unsigned next  [PORTS];
      count = 0;
      foreach (next[port]) next[port] = 11 * port;
      while (super_inv_traffic_on) begin
        for (int port = 0; port < PORTS; port++) begin
          if (read_requests[port].size() < 2) begin
            int index;
            inv_page_t page;
            index = int'(next[port] % super_inv_pages.size());
            page  = super_inv_pages[index].page;
            page.va += {20'h0, 9'($urandom), 6'($urandom), 6'h0};
            void'(inv_read(port, 4'(count), page, 12'h0, 8'd0));
            super_inv_reads[index*PORTS+port]++;
            super_inv_queued[port]++;
            next[port]++;
            count++;
          end
        end
        @(posedge clk);
      end
    end
  join_none
endtask

// Waits until every port has queued rotations times as many reads as there are pages
task automatic super_inv_rotate(int unsigned rotations);
  int unsigned start[PORTS];
  longint begun;
  bit done;
  start = super_inv_queued;
  begun = longint'(cycle);
  do begin
    @(posedge clk);
    done = 1'b1;
    foreach (start[port]) begin
      done &= super_inv_queued[port] - start[port] >= rotations * super_inv_pages.size();
    end
  end while (!done && longint'(cycle) - begun < 200_000);
  directed_check(
      done, "l2_super_inv_four_ports: the ports did not get through their pages in 200,000 cycles");
endtask

function automatic int super_inv_pick(int owner, bit global_page);
  int candidates[$];
  foreach (super_inv_pages[index]) begin
    if (super_inv_pages[index].owner == owner &&
        super_inv_pages[index].global_page == global_page) begin
      candidates.push_back(index);
    end
  end
  return candidates[$urandom_range(candidates.size()-1)];
endfunction

// The page of another context at the same VA, or -1
function automatic int super_inv_twin(int index, int owner);
  foreach (super_inv_pages[other]) begin
    if (super_inv_pages[other].owner == owner &&
        super_inv_pages[other].global_page == super_inv_pages[index].global_page &&
        super_inv_pages[other].page.va == super_inv_pages[index].page.va) begin
      return other;
    end
  end
  return -1;
endfunction

function automatic bit [40:0] super_inv_guest(int owner);
  bit [40:0] gpa;
  gpa = directed_guest_page(1);
  kt_ref_pkg::map_s2(super_inv_streams[owner].s2root, gpa, directed_data_page(1), 1,
                     DIRECTED_PAGE | kt_ref_pkg::PTE_U);
  return gpa;
endfunction

// Table changes. Each is recorded under the page number that its covering address command names,
// which may be any 4 KiB page inside the 2 MiB page.

function automatic int super_inv_move_s1(int index, bit [40:0] gpa, bit [28:0] page_number);
  super_inv_page_t entry;
  directed_stream_t stream;
  bit [39:0] leaf;
  bit [63:0] pte;
  int change;
  entry = super_inv_pages[index];
  stream = entry.page.stream;
  leaf = kt_ref_pkg::pte_addr_s1(stream.s1root, stream.s2en, stream.s2root, entry.page.va, 1);
  pte = kt_ref_pkg::mem_read64(leaf);
  change = kt_ref_sync_pkg::tracker::begin_change(
      kt_ref_sync_pkg::CHANGE_S1_LEAF,
      stream.world,
      page_number,
      super_inv_vmid[entry.owner],
      super_inv_asid[entry.owner],
      entry.global_page,
      stream.s2en,
      stream.sid,
      longint'(cycle)
  );
  kt_ref_sync_pkg::tracker::change_word(change, leaf, {pte[63:54], 44'(gpa[40:12]), pte[9:0]});
  table_changed(change);
  return change;
endfunction

function automatic bit [40:0] super_inv_guest_of(int index);
  kt_ref_pkg::result_t result;
  result = directed_model(super_inv_pages[index].page.stream, super_inv_pages[index].page.va, 1'b0);
  return result.gpa & ~41'h1F_FFFF;
endfunction

function automatic int super_inv_move_s2(int index, bit [28:0] page_number);
  super_inv_page_t entry;
  directed_stream_t stream;
  bit [40:0] gpa;
  bit [39:0] pa;
  bit [39:0] leaf;
  bit [63:0] pte;
  int change;
  entry = super_inv_pages[index];
  stream = entry.page.stream;
  gpa = super_inv_guest_of(index);
  pa = directed_data_page(1);
  leaf = kt_ref_pkg::pte_addr_s2(stream.s2root, gpa, 1);
  pte = kt_ref_pkg::mem_read64(leaf);
  change = kt_ref_sync_pkg::tracker::begin_change(
      kt_ref_sync_pkg::CHANGE_S2_LEAF,
      stream.world,
      page_number,
      super_inv_vmid[entry.owner],
      '0,
      1'b0,
      stream.s1en,
      stream.sid,
      longint'(cycle)
  );
  kt_ref_sync_pkg::tracker::change_word(change, leaf, {pte[63:54], 44'(pa[39:12]), pte[9:0]});
  table_changed(change);
  return change;
endfunction

function automatic bit [28:0] super_inv_inner(bit [40:0] base);
  return inv_page_number(base) | 29'($urandom_range(511));
endfunction

// One round: pages of the scope move, the command and a sync covering it are sent from the
// bank or from a ring model node, and every port then reads every page once more
task automatic super_inv_round(bit [3:0] opcode, bit from_ring);
  int changes[$];
  int moved[$];
  int owner;
  int index;
  int twin;
  bit world;
  bit [28:0] page_number;
  bit [15:0] asid;
  bit [13:0] vmid;
  bit [40:0] gpa;
  bit done;
  string label;

  world = 1'b1;
  page_number = '0;
  asid = '0;
  vmid = '0;
  case (opcode)
    INV_S1_ADDR: begin
      owner = $urandom_range(SUPER_INV_B, SUPER_INV_A);
      index = super_inv_pick(owner, 1'b0);
      page_number = super_inv_inner(super_inv_pages[index].page.va);
      asid = super_inv_asid[owner];
      vmid = super_inv_vmid[owner];
      changes.push_back(super_inv_move_s1(index, super_inv_guest(owner), page_number));
      moved.push_back(index);
    end
    INV_S1_ADDR_VMID: begin
      do begin
        index = super_inv_pick(SUPER_INV_B, 1'b0);
        twin  = super_inv_twin(index, SUPER_INV_A);
      end while (twin < 0);
      page_number = super_inv_inner(super_inv_pages[index].page.va);
      asid = 16'd77;
      vmid = super_inv_vmid[SUPER_INV_A];
      changes.push_back(super_inv_move_s1(index, super_inv_guest(SUPER_INV_B), page_number));
      changes.push_back(super_inv_move_s1(twin, super_inv_guest(SUPER_INV_A), page_number));
      moved.push_back(index);
      moved.push_back(twin);
    end
    INV_S2_ADDR: begin
      owner = $urandom_range(1) ? SUPER_INV_C : SUPER_INV_A;
      index = super_inv_pick(owner, 1'b0);
      page_number = super_inv_inner(super_inv_guest_of(index));
      vmid = super_inv_vmid[owner];
      changes.push_back(super_inv_move_s2(index, page_number));
      moved.push_back(index);
    end
    INV_ASID: begin
      // A global page moves in both address spaces, and the command names one of them
      owner = $urandom_range(SUPER_INV_B, SUPER_INV_A);
      index = super_inv_pick(owner, 1'b0);
      asid  = super_inv_asid[owner];
      vmid  = super_inv_vmid[owner];
      changes.push_back(
          super_inv_move_s1(
          index, super_inv_guest(owner), inv_page_number(super_inv_pages[index].page.va)));
      moved.push_back(index);
      index = super_inv_pick(SUPER_INV_A, 1'b1);
      twin  = super_inv_twin(index, SUPER_INV_B);
      gpa   = super_inv_guest(SUPER_INV_A);
      changes.push_back(super_inv_move_s1(
                        index, gpa, inv_page_number(super_inv_pages[index].page.va)));
      changes.push_back(super_inv_move_s1(twin, gpa, inv_page_number(super_inv_pages[twin].page.va)
                        ));
      moved.push_back(index);
      moved.push_back(twin);
    end
    default: begin
      // INV_VMID moves a page of A and one of B, INV_WORLD one of A and one of C, and INV_ALL
      // one of A and one of D
      owner = opcode == INV_VMID ? SUPER_INV_B : opcode == INV_WORLD ? SUPER_INV_C : SUPER_INV_D;
      world = opcode != INV_ALL;
      vmid  = opcode == INV_VMID ? super_inv_vmid[SUPER_INV_A] : '0;
      foreach (super_inv_streams[other]) begin
        if (other != SUPER_INV_A && other != owner) continue;
        index = super_inv_pick(other, 1'b0);
        changes.push_back(
            super_inv_move_s1(
            index, super_inv_guest(other), inv_page_number(super_inv_pages[index].page.va)));
        moved.push_back(index);
      end
    end
  endcase
  label =
      $sformatf("%s %s", from_ring ? "ring" : world ? "normal" : "secure", super_inv_scope(opcode));

  repeat ($urandom_range(300)) @(posedge clk);
  if (from_ring) begin
    int node;
    int unsigned uid;
    node = $urandom_range(2);
    ring.inject_inv(node, opcode, world, page_number, asid, vmid, 8'd0, uid);
    ring.inject_sync(node, uid);
    ring.wait_returned(uid, INV_SYNC_LIMIT, done);
  end else begin
    write_command(world, opcode, page_number, asid, vmid);
    write_command(world, kt_ref_sync_pkg::OP_SYNC);
    wait_syncs(world, INV_SYNC_LIMIT, done);
  end
  directed_check(done, $sformatf(
                 "l2_super_inv_four_ports: the sync after the %s did not complete", label));
  foreach (changes[change]) begin
    directed_check(kt_ref_sync_pkg::changes[changes[change]].covered >= 0, $sformatf(
                   "l2_super_inv_four_ports: the tracker does not count the move of %s covered after the %s and its sync",
                   super_inv_describe(
                       moved[change]
                   ),
                   label
                   ));
  end

  foreach (super_inv_reads[read]) super_inv_reads[read] = 0;
  super_inv_rotate(1);
  foreach (moved[page]) begin
    for (int port = 0; port < PORTS; port++) begin
      directed_check(super_inv_reads[moved[page]*PORTS+port] != 0, $sformatf(
                     "l2_super_inv_four_ports: port %0d did not read %s after the %s and its sync",
                     port,
                     super_inv_describe(
                         moved[page]
                     ),
                     label
                     ));
    end
  end
  $display("INFO l2_super_inv_four_ports: %s of %0d moved pages synced in cycle %0d", label,
           moved.size(), cycle);
endtask

task automatic test_l2_super_inv_four_ports();
  bit [3:0] scopes[7] = '{
      INV_S1_ADDR,
      INV_S1_ADDR_VMID,
      INV_S2_ADDR,
      INV_ASID,
      INV_VMID,
      INV_WORLD,
      INV_ALL
  };
  bit [40:0] base;
  inv_page_t all[$];

  inv_begin();
  set_down_latency(1, 4);
  super_inv_streams[SUPER_INV_A] = directed_stream(1'b1, 8'd40, 1'b1, 1'b1, 16'd40, 14'd40);
  super_inv_streams[SUPER_INV_B] = directed_stream(1'b1, 8'd41, 1'b1, 1'b1, 16'd41, 14'd40, 1'b0,
                                                   3'd0, super_inv_streams[SUPER_INV_A].s2root);
  super_inv_streams[SUPER_INV_C] = directed_stream(1'b1, 8'd42, 1'b1, 1'b1, 16'd40, 14'd41);
  super_inv_streams[SUPER_INV_D] = directed_stream(1'b0, 8'd40, 1'b1, 1'b1, 16'd40, 14'd40);

  // 42 superpage entries: 20 pages of A, 8 of B (4 at VAs of A), 2 global pages seen through A
  // and B, and 4 of C and 6 of D, all at VAs of A
  base = 41'h0_8000_0000;
  super_inv_pages.delete();
  for (int index = 0; index < 20; index++)
    super_inv_add(SUPER_INV_A, base + 41'(index) * 41'h20_0000);
  for (int index = 0; index < 8; index++) begin
    super_inv_add(SUPER_INV_B, base + 41'(index < 4 ? index : 16 + index) * 41'h20_0000);
  end
  for (int index = 0; index < 2; index++)
    super_inv_add_global(base + 41'(24 + index) * 41'h20_0000);
  for (int index = 0; index < 4; index++)
    super_inv_add(SUPER_INV_C, base + 41'(4 + index) * 41'h20_0000);
  for (int index = 0; index < 6; index++)
    super_inv_add(SUPER_INV_D, base + 41'(8 + index) * 41'h20_0000);
  foreach (super_inv_pages[index]) begin
    void'(inv_read(index % PORTS, 4'd0, super_inv_pages[index].page, 12'h0, 8'd0));
  end
  wait_quiet();

  // Steady traffic: every micro-TLB miss must hit the L2
  super_inv_reads  = new[super_inv_pages.size() * PORTS];
  super_inv_queued = '{default: 0};
  super_inv_traffic();
  super_inv_rotate(1);
  clear_counters();
  super_inv_rotate(2);
  directed_check(table_reads == 0, $sformatf(
                 "l2_super_inv_four_ports: %0d table reads while the ports read pages held in the L2",
                 table_reads
                 ));
  for (int port = 0; port < PORTS; port++) begin
    int misses;
    misses = 0;
    foreach (latency[port][0][read]) misses += latency[port][0][read] > 2;
    $display("INFO l2_super_inv_four_ports: port %0d missed its micro-TLB in %0d of %0d reads",
             port, misses, latency[port][0].size());
    directed_check(misses * 8 >= latency[port][0].size(), $sformatf(
                   "l2_super_inv_four_ports: port %0d missed its micro-TLB in only %0d of %0d reads",
                   port,
                   misses,
                   latency[port][0].size()
                   ));
  end

  // Every scope from the banks, then from the ring
  for (int source = 0; source < 2; source++) begin
    foreach (scopes[scope]) super_inv_round(scopes[scope], source == 1);
  end

  super_inv_traffic_on = 1'b0;
  wait_quiet();
  wait_ring_idle();
  check_changes_covered();
  foreach (super_inv_pages[index]) all.push_back(super_inv_pages[index].page);
  inv_check_after(all);
endtask

// Commands

// Each scope clears at least what it names, seen through reads after a sync. Pages it does not
// name keep their tables, so they translate the same whether or not they were cleared.
task automatic test_inv_scopes();
  directed_stream_t first;
  directed_stream_t second;
  directed_stream_t other_vm;
  directed_stream_t by_stream;
  directed_stream_t secure;
  inv_page_t changed[$];
  inv_page_t kept[$];
  inv_page_t global_first;
  inv_page_t global_second;
  int unsigned syncs[2];
  bit [39:0] root;

  inv_begin();
  first = directed_stream(1'b1, 8'd1, 1'b1, 1'b1, 16'd1, 14'd1);
  second = directed_stream(1'b1, 8'd2, 1'b1, 1'b1, 16'd2, 14'd1, 1'b0, 3'd0, first.s2root);
  other_vm = directed_stream(1'b1, 8'd3, 1'b1, 1'b1, 16'd1, 14'd2);
  by_stream = directed_stream(1'b1, 8'd4, 1'b1, 1'b0, 16'd4, 14'd4);
  secure = directed_stream(1'b0, 8'd1, 1'b1, 1'b1, 16'd1, 14'd1);
  syncs = '{0, 0};

  for (bit [3:0] scope = 1; scope <= 8; scope++) begin
    changed.delete();
    kept.delete();
    kept.push_back(inv_map(other_vm));
    kept.push_back(inv_map(secure));
    case (scope)
      INV_S1_ADDR: begin
        changed.push_back(inv_map(first));
        global_first = inv_map(first);
        kt_ref_pkg::map_s1(first.s1root, 1'b1, first.s2root, global_first.va,
                           global_first.old_result.gpa & ~41'hfff, 0,
                           DIRECTED_PAGE | kt_ref_pkg::PTE_G);
        global_second.stream = second;
        global_second.va = global_first.va;
        kt_ref_pkg::map_s1(second.s1root, 1'b1, second.s2root, global_first.va,
                           global_first.old_result.gpa & ~41'hfff, 0,
                           DIRECTED_PAGE | kt_ref_pkg::PTE_G);
        global_second.old_result = directed_model(second, global_second.va, 1'b0);
        kept.push_back(inv_map(second));
      end
      INV_S1_ADDR_VMID: begin
        changed.push_back(inv_map(first));
        changed.push_back(inv_map(second, changed[0].va));
      end
      INV_S2_ADDR: changed.push_back(inv_map(first));
      INV_ASID: begin
        changed.push_back(inv_map(first));
        changed.push_back(inv_map(first));
        kept.push_back(inv_map(second));
      end
      INV_VMID: begin
        changed.push_back(inv_map(first));
        changed.push_back(inv_map(second));
      end
      INV_STREAM:  changed.push_back(inv_map(by_stream));
      INV_WORLD: begin
        changed.push_back(inv_map(first));
        changed.push_back(inv_map(other_vm));
        kept.delete();
        kept.push_back(inv_map(secure));
      end
      default: begin
        changed.push_back(inv_map(first));
        changed.push_back(inv_map(secure));
        kept.delete();
      end
    endcase

    foreach (changed[index]) begin
      void'(inv_read(index % 4, 4'd1, changed[index]));
      void'(inv_read((index + 1) % 4, 4'd2, changed[index]));
    end
    foreach (kept[index]) void'(inv_read(index % 4, 4'd3, kept[index]));
    if (scope == INV_S1_ADDR) begin
      void'(inv_read(2, 4'd4, global_first));
      void'(inv_read(3, 4'd4, global_second));
    end
    wait_quiet();

    case (scope)
      INV_S1_ADDR: begin
        changed[0] = inv_remap(changed[0]);
        inv_command(1'b1, INV_S1_ADDR, inv_page_number(changed[0].va), 16'd1, 14'd1);

        // A global page moves in both address spaces and is invalidated under the other ASID
        kt_ref_pkg::map_s1(first.s1root, 1'b1, first.s2root, global_first.va,
                           changed[0].new_result.gpa & ~41'hfff, 0,
                           DIRECTED_PAGE | kt_ref_pkg::PTE_G);
        kt_ref_pkg::map_s1(second.s1root, 1'b1, second.s2root, global_first.va,
                           changed[0].new_result.gpa & ~41'hfff, 0,
                           DIRECTED_PAGE | kt_ref_pkg::PTE_G);
        global_first.new_result  = directed_model(first, global_first.va, 1'b0);
        global_second.new_result = directed_model(second, global_second.va, 1'b0);
        changed.push_back(global_first);
        changed.push_back(global_second);
        inv_command(1'b1, INV_S1_ADDR, inv_page_number(global_first.va), 16'd2, 14'd1);
      end
      INV_S1_ADDR_VMID: begin
        changed[0] = inv_remap(changed[0]);
        changed[1] = inv_remap(changed[1]);
        inv_command(1'b1, INV_S1_ADDR_VMID, inv_page_number(changed[0].va), 16'd77, 14'd1);
      end
      INV_S2_ADDR: begin
        bit [40:0] gpa;
        gpa = changed[0].old_result.gpa & ~41'hfff;
        kt_ref_pkg::map_s2(first.s2root, gpa, directed_data_page(0), 0, DIRECTED_PAGE);
        changed[0].new_result = directed_model(first, changed[0].va, 1'b0);
        inv_command(1'b1, INV_S2_ADDR, inv_page_number(gpa), 16'd0, 14'd1);
      end
      INV_ASID: begin
        changed[0] = inv_remap(changed[0]);
        changed[1] = inv_remap(changed[1]);
        inv_command(1'b1, INV_ASID, '0, 16'd1, 14'd1);
      end
      INV_VMID: begin
        changed[0] = inv_remap(changed[0]);
        changed[1] = inv_remap(changed[1]);
        inv_command(1'b1, INV_VMID, '0, 16'd0, 14'd1);
      end
      INV_STREAM: begin
        // A new root under a new ASID, so only a fresh descriptor finds the new mapping
        root = kt_ref_pkg::alloc_page(1);
        kt_ref_pkg::map_s1(29'(root[39:12]), 1'b0, '0, changed[0].va, 41'(directed_data_page(0)), 0,
                           DIRECTED_PAGE);
        kt_ref_pkg::set_descriptor(1'b1, 8'd4, kt_ref_pkg::desc_w0(
                                   1'b1, 1'b1, 1'b0, 1'b0, 3'd0, 16'd5, 14'd4), 64'(root[39:12]),
                                   64'h0);
        changed[0].new_result = directed_model(by_stream, changed[0].va, 1'b0);
        inv_command(1'b1, INV_STREAM, '0, 16'd0, 14'd0, 8'd4);
      end
      INV_WORLD: begin
        changed[0] = inv_remap(changed[0]);
        changed[1] = inv_remap(changed[1]);
        inv_command(1'b1, INV_WORLD);
      end
      default: begin
        changed[0] = inv_remap(changed[0]);
        changed[1] = inv_remap(changed[1]);
        inv_command(1'b0, INV_ALL);
      end
    endcase
    if (scope == INV_ALL) begin
      inv_sync(1'b0);
      syncs[0]++;
    end else begin
      inv_sync(1'b1);
      syncs[1]++;
    end
    inv_check_after(changed);
    inv_check_after(kept, 4'b0101);
  end

  for (int world = 0; world < 2; world++) begin
    bit [31:0] count;
    read_raw(world[0], kt_ref_pkg::REG_SYNC_COUNT, count);
    directed_check(
        count == syncs[world], $sformatf(
        "inv_scopes: SYNC_COUNT of bank %0d reads %0d after %0d syncs", world, count, syncs[world]
        ));
    inv_check_status("inv_scopes", world[0], 4'd8, 1'b0);
  end
endtask

// Command errors, CMD_STATUS and SYNC_COUNT
task automatic test_inv_command_errors();
  bit [31:0] count;
  int unsigned accepted;

  inv_begin();
  for (int world = 0; world < 2; world++) begin
    inv_check_status("after reset", world[0], 4'd8, 1'b0);
    read_raw(world[0], kt_ref_pkg::REG_SYNC_COUNT, count);
    directed_check(count == 0, $sformatf(
                   "SYNC_COUNT of bank %0d reads %0d after reset", world, count));
  end

  // Unknown opcodes and INV_ALL from the normal bank queue nothing
  for (int world = 0; world < 2; world++) begin
    for (int opcode = 0; opcode < 16; opcode++) begin
      if (opcode >= 1 && opcode <= 9 && !(opcode == 8 && world == 1)) continue;
      inv_command(world[0], 4'(opcode), 29'h123, 16'd1, 14'd1);
      inv_check_status($sformatf("opcode %0d", opcode), world[0], 4'd8, 1'b1);
      apb_write(world[0], kt_ref_pkg::REG_CMD_STATUS, 32'h100);
      inv_check_status($sformatf("opcode %0d cleared", opcode), world[0], 4'd8, 1'b0);
    end

    // A clear byte lane is taken as zero, so this SYNC becomes opcode 0
    apb_write(world[0], kt_ref_pkg::REG_CMD_OP, 32'(INV_SYNC), 4'b1110);
    inv_check_status("SYNC without its byte lane", world[0], 4'd8, 1'b1);
    apb_write(world[0], kt_ref_pkg::REG_CMD_STATUS, 32'h100);
  end

  // One sync per bank counts once in its own bank
  inv_sync(1'b1);
  inv_sync(1'b1);
  inv_sync(1'b0);
  read_raw(1'b1, kt_ref_pkg::REG_SYNC_COUNT, count);
  directed_check(count == 2, $sformatf("normal SYNC_COUNT reads %0d after two syncs", count));
  read_raw(1'b0, kt_ref_pkg::REG_SYNC_COUNT, count);
  directed_check(count == 1, $sformatf("secure SYNC_COUNT reads %0d after one sync", count));

  // Full queue with the ring stopped
  inv_ring_stop();
  inv_fill_queue(1'b1, INV_SYNC, accepted);
  inv_command(1'b1, INV_S1_ADDR, 29'h55, 16'd1, 14'd1);
  inv_check_status("INV_S1_ADDR into a full queue", 1'b1, 4'd0, 1'b1);
  apb_write(1'b1, kt_ref_pkg::REG_CMD_STATUS, 32'h100);
  inv_command(1'b1, INV_SYNC);
  void'(inv_sync_written[1].pop_back());
  inv_check_status("SYNC into a full queue", 1'b1, 4'd0, 1'b1);
  apb_write(1'b1, kt_ref_pkg::REG_CMD_STATUS, 32'h100);
  inv_command(1'b1, INV_WORLD);
  inv_check_status("INV_WORLD into a full queue", 1'b1, 4'd0, 1'b0);
  inv_ring_resume();
  inv_wait_syncs(1'b1);
  read_raw(1'b1, kt_ref_pkg::REG_SYNC_COUNT, count);
  directed_check(count == 2 + accepted, $sformatf(
                 "normal SYNC_COUNT reads %0d after %0d syncs", count, 2 + accepted));
  inv_check_status("after the ring resumed", 1'b1, 4'd8, 1'b0);
endtask

// Dispatch

`KT_TEST(inv_l2_overtakes)
`KT_TEST(inv_set_read_held)
`KT_TEST(inv_stale_pending)
`KT_TEST(inv_walk_s2_change)
`KT_TEST(inv_flush_order)
`KT_TEST(dr06_install_after_inv)
`KT_TEST(dr13_queued_flush)
`KT_TEST(dr16_splinter)
`KT_TEST(dr21_flush_stopped_ring)
`KT_TEST(secure_flush_target)
`KT_TEST(inv_walk_accept_race)
`KT_TEST(inv_port_queue_race)
`KT_TEST(inv_scopes)
`KT_TEST(inv_command_errors)
`KT_TEST(l2_hit_under_inv)
`KT_TEST(l2_hit_four_ports)
`KT_TEST(inv_super_clear_pair)
`KT_TEST(l2_super_inv_four_ports)
`KT_TEST(l2_hit_eight_misses)
