// Stale walks and stale descriptor answers around a descriptor change, included in tb_top

typedef enum int {
  STALE_S1_ROOT,
  STALE_NESTED_S1_ROOT,
  STALE_NESTED_S2_ROOT
} stale_change_e;

localparam int unsigned STALE_BLOCKERS = 8;
localparam int unsigned STALE_APPLY_LIMIT = 20_000;

// Table-port view of one descriptor read
bit [39:0] stale_desc_addr;
bit stale_desc_armed = 1'b0;
bit stale_desc_issued = 1'b0;
bit [3:0] stale_desc_id;
longint stale_desc_ar = -1;
longint stale_desc_first = -1;
longint stale_stream_written = -1;

always @(posedge clk) begin
  if (rst_n && apb_psel && apb_penable && apb_pready && apb_pwrite &&
      apb_paddr == kt_ref_pkg::REG_CMD_OP && apb_pwdata[3:0] == INV_STREAM) begin
    stale_stream_written = longint'(cycle);
  end

  if (!rst_n) begin
    stale_desc_armed  = 1'b0;
    stale_desc_issued = 1'b0;
  end else if (stale_desc_issued) begin
    if (table_bus.rvalid && table_bus.rready && table_bus.rid == stale_desc_id) begin
      if (stale_desc_first < 0) stale_desc_first = longint'(cycle);
      if (table_bus.rlast) begin
        stale_desc_armed  = 1'b0;
        stale_desc_issued = 1'b0;
      end
    end
  end else if (stale_desc_armed && table_bus.arvalid && table_bus.arready &&
               table_bus.araddr == stale_desc_addr) begin
    stale_desc_id = table_bus.arid;
    stale_desc_ar = longint'(cycle);
    stale_desc_issued = 1'b1;
  end
end

function automatic void stale_watch_descriptor(bit [39:0] addr);
  stale_desc_addr = addr;
  stale_desc_ar = -1;
  stale_desc_first = -1;
  stale_desc_issued = 1'b0;
  stale_desc_armed = 1'b1;
endfunction

// Waits for the AR of the watched read, or with beat set for its first R beat
task automatic stale_wait_descriptor(bit beat, int unsigned limit, output longint mark);
  longint start;
  start = longint'(cycle);
  mark  = beat ? stale_desc_first : stale_desc_ar;
  while (mark < 0 && longint'(cycle) - start < longint'(limit)) begin
    @(posedge clk);
    mark = beat ? stale_desc_first : stale_desc_ar;
  end
endtask

// An INV leaves on ring_out only after this instance has applied it
task automatic stale_wait_applied(int unsigned sent_before, output longint applied);
  longint start;
  start = longint'(cycle);
  while (ring.sent_by_instance[1] == sent_before &&
         longint'(cycle) - start < longint'(STALE_APPLY_LIMIT)) begin
    @(posedge clk);
  end
  applied = longint'(cycle);
  if (ring.sent_by_instance[1] == sent_before) begin
    fail($sformatf("no INV left on ring_out within %0d cycles", STALE_APPLY_LIMIT));
    applied = -1;
  end
endtask

// Pages and descriptors

function automatic void stale_write_descriptor(directed_stream_t stream, bit [15:0] asid,
                                               bit [13:0] vmid);
  kt_ref_pkg::set_descriptor(stream.world, stream.sid, kt_ref_pkg::desc_w0(
                             1'b1, stream.s1en, stream.s2en, 1'b0, 3'd0, asid, vmid),
                             64'(stream.s1root), 64'(stream.s2root));
endfunction

// Maps a page to fresh data under the stream's tables and returns its guest page
function automatic bit [40:0] stale_map(directed_stream_t stream, bit [40:0] va);
  bit [40:0] gpa;
  gpa = directed_guest_page(0);
  directed_map(stream, va, gpa, directed_data_page(0), 0);
  return gpa;
endfunction

function automatic inv_page_t stale_page(directed_stream_t stream, bit [40:0] va);
  inv_page_t page;
  page.stream = stream;
  page.va = va;
  page.old_result = directed_model(stream, va, 1'b0);
  page.new_result = page.old_result;
  directed_check(!page.old_result.fault, $sformatf("model faults on stale test page %h", va));
  return page;
endfunction

// A stage-2 root that places every stage-1 table of the pages where the old root has it
function automatic void stale_copy_tables(directed_stream_t stream, bit [27:0] s2root,
                                          inv_page_t pages[$]);
  foreach (pages[index]) begin
    for (int level = 2; level >= 0; level--) begin
      bit [40:0] gaddr;
      bit [39:0] pa;
      gaddr = kt_ref_pkg::pte_gaddr_s1(stream.s1root, 1'b1, stream.s2root, pages[index].va, level);
      pa = kt_ref_pkg::pte_addr_s1(stream.s1root, 1'b1, stream.s2root, pages[index].va, level);
      kt_ref_pkg::map_s2(s2root, gaddr & ~41'hfff, pa & ~40'hfff, 0, kt_ref_pkg::TABLE_S2_FLAGS);
    end
  end
endfunction

// Walk-cache fills from an old descriptor set

// One trial: the stream's descriptor moves to new tables that map the same pages elsewhere,
// while the first page's request is pending in port 0. With blocked set, eight cold misses
// are meant to hold every pending-page tag of the port first, so that the request waits in
// the port queue for thousands of cycles before its L2 request can leave. After the sync, the
// first page and a page of the same last-level table must translate through the new tables.
task automatic stale_walk_trial(inout directed_stream_t stream, input stale_change_e change,
                                bit [15:0] asid, bit [13:0] vmid, bit blocked, int gap,
                                bit [40:0] base);
  directed_stream_t renewed;
  inv_page_t first;
  inv_page_t near;
  inv_page_t blockers[$];
  inv_page_t all[$];
  inv_page_t checked[$];
  bit [40:0] first_gpa;
  int unsigned request;
  int unsigned tickets[$];
  longint accepted;
  bit [3:0] scope;

  // Old tables
  first_gpa = stale_map(stream, base + 41'h1000);
  if (change == STALE_NESTED_S2_ROOT) begin
    kt_ref_pkg::map_s1(stream.s1root, 1'b1, stream.s2root, base + 41'h2000, first_gpa, 0,
                       DIRECTED_PAGE);
  end else begin
    void'(stale_map(stream, base + 41'h2000));
  end
  first = stale_page(stream, base + 41'h1000);
  near  = stale_page(stream, base + 41'h2000);
  all.push_back(first);
  all.push_back(near);
  if (blocked) begin
    for (int index = 0; index < int'(STALE_BLOCKERS); index++) begin
      bit [40:0] va;
      va = base + 41'h10_0000 + 41'(index) * 41'h1000;
      void'(stale_map(stream, va));
      blockers.push_back(stale_page(stream, va));
      all.push_back(blockers[index]);
    end
  end

  // New tables. A new stage-2 root keeps the stage-1 tables in place and moves every guest
  // data page.
  renewed = stream;
  if (change == STALE_NESTED_S2_ROOT) begin
    renewed.s2root = kt_ref_pkg::new_s2_root();
    stale_copy_tables(stream, renewed.s2root, all);
    foreach (all[index]) begin
      if (index == 1) continue;
      kt_ref_pkg::map_s2(renewed.s2root, all[index].old_result.gpa & ~41'hfff, directed_data_page(0
                         ), 0, DIRECTED_PAGE);
    end
  end else begin
    renewed.s1root = kt_ref_pkg::new_s1_root(stream.s2en, stream.s2root);
    foreach (all[index]) void'(stale_map(renewed, all[index].va));
  end
  stale_write_descriptor(renewed, asid, vmid);
  foreach (all[index]) begin
    all[index].new_result = directed_model(renewed, all[index].va, 1'b0);
    directed_check(
        !all[index].new_result.fault && all[index].new_result.pa != all[index].old_result.pa,
        $sformatf("model gives no new mapping for %h", all[index].va));
  end
  stale_write_descriptor(stream, asid, vmid);
  first = all[0];
  near  = all[1];

  scope = (change == STALE_NESTED_S2_ROOT) ? INV_VMID : INV_ASID;
  apb_write(stream.world, kt_ref_pkg::REG_CMD_CTX, {2'b0, vmid, asid});
  for (int index = 0; index < int'(blockers.size()); index++) begin
    int unsigned tag;
    tag = inv_read(0, 4'(index), blockers[index]);
    inv_allow(tag, blockers[index].new_result.pa + 40'h40);
  end

  // Software writes the descriptor, then INV_STREAM and the scope of the old context
  if (gap < 0) begin
    stale_write_descriptor(renewed, asid, vmid);
    tickets.push_back(inv_post_op(stream.world, INV_STREAM, stream.sid));
    tickets.push_back(inv_post_op(stream.world, scope));
    repeat (-gap) @(posedge clk);
    request = inv_read(0, 4'd9, first);
    inv_allow(request, first.old_result.pa + 40'h40);
  end else begin
    request = inv_read(0, 4'd9, first);
    inv_wait_accepted(request, accepted);
    repeat (gap) @(posedge clk);
    inv_allow(request, first.new_result.pa + 40'h40);
    stale_write_descriptor(renewed, asid, vmid);
    tickets.push_back(inv_post_op(stream.world, INV_STREAM, stream.sid));
    tickets.push_back(inv_post_op(stream.world, scope));
  end
  foreach (tickets[index]) inv_collect(tickets[index]);
  inv_wait_accepted(request, accepted);
  inv_sync(stream.world);
  $display("INFO stale_walk_cache_fill: change %0d blocked %0d INV_STREAM at %0d old page used %0d",
           change, blocked, stale_stream_written - accepted, inv_used(first.old_result.pa));

  stream = renewed;
  checked.push_back(first);
  checked.push_back(near);
  inv_check_after(checked, 4'b0011);
endtask

// The command pair is posted from 8 cycles before the first page's request is queued to 9
// cycles after its AR handshake, then from 0 to 66 cycles after it with the port queue
// blocked. The change rotates over a stage-1 root change alone, the same in a nested stream,
// and a stage-2 root change.
task automatic test_stale_walk_cache_fill();
  directed_stream_t streams[2];
  bit [15:0] asids[2] = '{16'd12, 16'd13};
  bit [13:0] vmids[2] = '{14'd12, 14'd13};

  inv_begin();
  set_table_latency(150, 250);
  set_down_latency(20, 60);
  streams[0] = directed_stream(1'b1, 8'd12, 1'b1, 1'b0, asids[0], vmids[0]);
  streams[1] = directed_stream(1'b0, 8'd13, 1'b1, 1'b1, asids[1], vmids[1]);

  // Descriptors cached before the first trial
  for (int index = 0; index < 2; index++) begin
    void'(stale_map(streams[index], 41'h0_1000_0000));
    void'(inv_read(index, 4'd0, stale_page(streams[index], 41'h0_1000_0000)));
  end
  wait_quiet();

  for (int trial = 0; trial < 30; trial++) begin
    stale_change_e change;
    int index;
    bit blocked;
    int gap;
    change = stale_change_e'(trial % 3);
    index = (change == STALE_S1_ROOT) ? 0 : 1;
    blocked = trial >= 18;
    gap = blocked ? (trial - 18) * 6 : trial - 8;
    stale_walk_trial(streams[index], change, asids[index], vmids[index], blocked, gap,
                     41'h0_2000_0000 + 41'(trial) * 41'h20_0000);
  end
endtask

// Stale descriptor answers

// One trial on a stream whose descriptor is not cached. The first read misses and its
// descriptor read is in flight when the descriptor changes. With wide set the new descriptor
// sits in a second stream table and STRTAB_BASE moves to it, so the read in flight returns the
// old descriptor however long it takes. Otherwise the descriptor changes in place just after
// the read has returned its first beat, which holds the changed word. A read of the same port
// after the INV has applied, and every read after the sync, must use the new descriptor.
task automatic stale_descriptor_trial(bit wide, int delay, bit [7:0] sid, bit [40:0] base,
                                      bit [39:0] tables[2], inout int current,
                                      output bit in_flight);
  directed_stream_t stream;
  directed_stream_t renewed;
  inv_page_t pages[3];
  inv_page_t checked[$];
  bit [63:0] word0;
  int unsigned first;
  int unsigned during;
  int unsigned tickets[$];
  int unsigned sent_before;
  longint written;
  longint applied;
  longint mark;

  stream = directed_stream(1'b1, sid, 1'b1, 1'b0, 16'(256 + sid), 14'd20);
  for (int index = 0; index < 3; index++) begin
    void'(stale_map(stream, base + 41'(index + 1) * 41'h1000));
    pages[index] = stale_page(stream, base + 41'(index + 1) * 41'h1000);
  end

  // The new descriptor: a new root under a new ASID, or stage 1 turned off
  renewed = stream;
  if (wide) begin
    renewed.s1root = kt_ref_pkg::new_s1_root(1'b0, '0);
    foreach (pages[index]) void'(stale_map(renewed, pages[index].va));
    word0 = kt_ref_pkg::desc_w0(1'b1, 1'b1, 1'b0, 1'b0, 3'd0, 16'(512 + sid), 14'd20);
  end else begin
    renewed.s1en = 1'b0;
    word0 = kt_ref_pkg::desc_w0(1'b1, 1'b0, 1'b0, 1'b0, 3'd0, 16'(256 + sid), 14'd20);
  end

  stale_watch_descriptor(kt_ref_pkg::descriptor_addr(1'b1, sid));
  first = inv_read(0, 4'd1, pages[0]);
  stale_wait_descriptor(!wide, 2000, mark);
  directed_check(mark >= 0, "stale_descriptor_answer: no descriptor read for the first request");
  while (longint'(cycle) < mark + longint'(delay)) @(posedge clk);

  // Software changes the descriptor, then writes INV_STREAM and SYNC
  sent_before = ring.sent_by_instance[1];
  if (wide) begin
    bit [39:0] other;
    other = tables[1-current];
    kt_ref_pkg::mem_write64(other + 40'(32 * sid), word0);
    kt_ref_pkg::mem_write64(other + 40'(32 * sid) + 40'd8, 64'(renewed.s1root));
    kt_ref_pkg::mem_write64(other + 40'(32 * sid) + 40'd16, 64'h0);
    kt_ref_pkg::mem_write64(other + 40'(32 * sid) + 40'd24, 64'h0);
    apb_write(1'b1, kt_ref_pkg::REG_STRTAB_BASE_LO, other[31:0]);
    apb_write(1'b1, kt_ref_pkg::REG_STRTAB_BASE_HI, 32'(other[39:32]));
    current = 1 - current;
  end else begin
    kt_ref_pkg::mem_write64(kt_ref_pkg::descriptor_addr(1'b1, sid), word0);
  end
  foreach (pages[index]) begin
    pages[index].new_result = directed_model(renewed, pages[index].va, 1'b0);
    directed_check(
        !pages[index].new_result.fault && pages[index].new_result.pa != pages[index].old_result.pa,
        $sformatf("model gives no new mapping for %h", pages[index].va));
  end
  inv_allow(first, pages[0].new_result.pa + 40'h40);
  tickets.push_back(inv_post_op(1'b1, INV_STREAM, sid));
  tickets.push_back(inv_post_op(1'b1, INV_SYNC));
  @(inv_op_written);
  written = inv_op_cycle;

  // Before the apply is seen a read may still wait for the old answer
  during  = inv_read(0, 4'd2, pages[1]);
  inv_allow(during, pages[1].old_result.pa + 40'h40);
  stale_wait_applied(sent_before, applied);
  in_flight = stale_desc_armed;
  void'(inv_read(0, 4'd3, pages[2]));
  foreach (tickets[index]) inv_collect(tickets[index]);
  inv_wait_syncs(1'b1);
  $display("INFO stale_descriptor_answer: wide %0d AR %0d first beat %0d apply seen %0d", wide,
           stale_desc_ar - written, stale_desc_first - written, applied - written);
  $display("INFO stale_descriptor_answer: read in flight at the apply %0d old page used %0d",
           in_flight, inv_used(pages[0].old_result.pa));

  foreach (pages[index]) checked.push_back(pages[index]);
  inv_check_after(checked, 4'b0011);
endtask

// The change is swept from 0 to 150 cycles after the descriptor AR with the stream table
// swapped, then from 0 to 30 cycles after the first beat of the read with the descriptor
// changed in place
task automatic test_stale_descriptor_answer();
  bit [39:0] tables[2];
  int current;
  int unsigned wide_in_flight;

  inv_begin();
  set_table_latency(300, 400);
  set_down_latency(20, 60);
  tables[0] = kt_ref_pkg::descriptor_addr(1'b1, 8'd0);
  tables[1] = kt_ref_pkg::alloc_page(2);
  current = 0;
  wide_in_flight = 0;
  for (int trial = 0; trial < 32; trial++) begin
    bit wide;
    bit in_flight;
    wide = trial < 16;
    stale_descriptor_trial(wide, wide ? trial * 10 : (trial - 16) * 2, 8'(32 + trial),
                           41'h0_3000_0000 + 41'(trial) * 41'h20_0000, tables, current, in_flight);
    if (wide && in_flight) wide_in_flight++;
  end
  directed_check(wide_in_flight >= 8, $sformatf(
                 "stale_descriptor_answer: the read was in flight at the apply in %0d of 16 swapped trials",
                 wide_in_flight
                 ));
endtask

`KT_TEST(stale_walk_cache_fill)
`KT_TEST(stale_descriptor_answer)
