// Progress, sync-bound and stale-entry tests, included in tb_top

// A sync completes once its SYNC has gone round the ring and the drain that it started is done.
// After the last older answer we allow one walk of the longest kind in the test, at the longest
// table latency, for a walk or prefetch that this answer left behind, and PROGRESS_RING_SLACK
// cycles for the rest: four link handshakes of about ten cycles each, three model nodes that take
// within 3 cycles, forward within 8 and hold a SYNC for a drain of up to 16 (121 cycles in all),
// the 18 cycles in which a drain ends once its count is zero, and the SYNC_COUNT reads.
localparam int unsigned PROGRESS_RING_SLACK = 300;
localparam int unsigned PROGRESS_S1_READS = 3;
localparam int unsigned PROGRESS_NESTED_READS = 15;

// Every request must be valid downstream or answered within this many cycles of its handshake.
// Four ports hold at most 64 pending misses, which 8 walks of at most 15 reads of 160 cycles serve
// within 19,200 cycles in any fair order. We round up.
localparam int unsigned PROGRESS_REQUEST_BOUND = 20_000;

// Pages of one stream, mapped back to back from base
typedef struct {
  directed_stream_t stream;
  bit [40:0] base;
  int unsigned pages;
} progress_space_t;

progress_space_t progress_spaces[$];
bit progress_traffic_on = 1'b0;

// Cycles from the handshake by which every open request must be valid downstream or answered
int unsigned progress_bound = 0;
bit progress_late_seen = 1'b0;

// Request age monitor
always @(posedge clk) begin
  if (rst_n && progress_bound != 0 && !progress_late_seen && cycle % 64 == 0) begin
    foreach (transactions[tag]) begin
      transaction_t t;
      t = transactions[tag];
      if (t.accepted >= 0 && !t.down_seen && t.first_response < 0 &&
          longint'(cycle) - t.accepted > longint'(progress_bound)) begin
        fail($sformatf(
             "%s accepted at %0d is neither downstream nor answered %0d cycles later (bound %0d)",
             describe(
                 tag
             ),
             t.accepted,
             longint'(cycle) - t.accepted,
             progress_bound
             ));
        progress_late_seen = 1'b1;
        break;
      end
    end
  end
end

// Ends the test with a message once the given number of cycles has passed
task automatic progress_watchdog(int unsigned cycles, string what);
  fork
    begin
      longint deadline;
      deadline = longint'(cycle) + longint'(cycles);
      while (longint'(cycle) < deadline) @(posedge clk);
      fail($sformatf("watchdog: %s not done within %0d cycles", what, cycles));
      finish_test();
    end
  join_none
endtask

task automatic progress_begin(bit prefetch);
  directed_begin(prefetch);
  wait_unfenced();
  set_down_latency(10, 40);
  progress_spaces.delete();
  progress_bound = 0;
  progress_late_seen = 1'b0;
endtask

// 4 KiB pages with every permission at both enabled stages
function automatic int progress_add_space(bit world, bit [7:0] sid, bit s1en, bit s2en, bit pfen,
                                          bit [2:0] pfdist, bit [15:0] asid, bit [13:0] vmid,
                                          int unsigned pages);
  progress_space_t space;
  space.stream = directed_stream(world, sid, s1en, s2en, asid, vmid, pfen, pfdist);
  space.base   = 41'h0_2000_0000 + 41'(progress_spaces.size()) * 41'h0100_0000;
  space.pages  = pages;
  for (int page = 0; page < int'(pages); page++) begin
    directed_map(space.stream, space.base + 41'(page) * 41'h1000, directed_guest_page(0),
                 directed_data_page(0), 0);
  end
  progress_spaces.push_back(space);
  return progress_spaces.size() - 1;
endfunction

// One INCR burst of 16-byte beats inside a page
function automatic request_t progress_request(int space, int unsigned page, bit [7:0] len);
  bit [40:0] offset;
  progress_space_t target;
  target = progress_spaces[space];
  offset = 41'($urandom_range(255 - int'(len))) << 4;
  return make_request(
      4'($urandom),
      target.base + 41'(page) * 41'h1000 + offset,
      len,
      {
        1'b0, target.stream.world, 1'b1
      },
      target.stream.sid,
      3'd4,
      BURST_INCR
  );
endfunction

function automatic void progress_purge(ref int unsigned tags[$]);
  for (int i = tags.size() - 1; i >= 0; i--) begin
    if (!transactions.exists(tags[i])) tags.delete(i);
  end
endfunction

// Keeps one port busy while progress_traffic_on is set, each request in a space drawn from
// first_space to last_space. In each cycle a read goes out with read_percent while fewer reads are
// open than a limit drawn from open_min to open_max, and a write likewise. With stride set, each
// read goes 1 to 3 pages past the port's last and each write to one of the 8 pages after that
// read. Otherwise both take random pages.
task automatic progress_traffic(int port, int first_space, int last_space,
                                int unsigned read_percent, int unsigned write_percent,
                                int unsigned open_min, int unsigned open_max, bit stride,
                                bit [7:0] write_len_max);
  int unsigned reads [$];
  int unsigned writes[$];
  int unsigned pages;
  int unsigned page;
  pages = progress_spaces[first_space].pages;
  page  = $urandom_range(pages - 1);
  while (progress_traffic_on) begin
    progress_purge(reads);
    progress_purge(writes);
    if (reads.size() < pick(open_min, open_max) && chance(read_percent)) begin
      page = stride ? (page + $urandom_range(3, 1)) % pages : $urandom_range(pages - 1);
      reads.push_back(queue_request(
                      port,
                      1'b0,
                      progress_request(
                          $urandom_range(last_space, first_space), page, 8'($urandom_range(3)))
                      ));
    end
    if (writes.size() < pick(open_min, open_max) && chance(write_percent)) begin
      int unsigned target;
      target = stride ? (page + $urandom_range(8, 1)) % pages : $urandom_range(pages - 1);
      writes.push_back(queue_request(
                       port,
                       1'b1,
                       progress_request(
                           $urandom_range(
                               last_space, first_space
                           ),
                           target,
                           8'($urandom_range(
                               write_len_max)))
                       ));
    end
    @(posedge clk);
  end
endtask

// Waits for a sync written in cycle written. It must complete within slack cycles of the later of
// its write and the last answer to a request accepted up to the write, and within limit cycles of
// the write in any case. Returns the cycles from that later point to the completion.
task automatic progress_sync_wait(bit world, longint written, int unsigned slack,
                                  int unsigned limit, string label, output longint late);
  int unsigned older[$];
  longint settled;
  bit [31:0] count;
  bit reported;
  foreach (transactions[tag]) begin
    if (transactions[tag].accepted >= 0 && transactions[tag].accepted <= written) begin
      older.push_back(tag);
    end
  end
  settled  = written;
  reported = 1'b0;
  while (inv_sync_written[world].size() != 0) begin
    for (int i = older.size() - 1; i >= 0; i--) begin
      if (!transactions.exists(older[i])) begin
        older.delete(i);
        settled = longint'(cycle);
      end
    end
    if (!reported && older.size() == 0 && longint'(cycle) > settled + longint'(slack)) begin
      fail($sformatf(
           "%s: sync of bank %0d written at %0d still open %0d cycles after the last older answer at %0d (bound %0d)",
           label,
           world,
           written,
           longint'(cycle) - settled,
           settled,
           slack
           ));
      reported = 1'b1;
    end
    if (longint'(cycle) > written + longint'(limit)) begin
      fail($sformatf(
           "%s: sync of bank %0d written at %0d still open after %0d cycles, %0d older requests open",
           label,
           world,
           written,
           limit,
           older.size()
           ));
      foreach (older[i]) begin
        $display("  open: %s, accepted %0d, downstream %0d", describe(older[i]),
                 transactions[older[i]].accepted, transactions[older[i]].down_seen);
      end
      finish_test();
    end
    read_raw(world, kt_ref_pkg::REG_SYNC_COUNT, count);
  end
  late = longint'(cycle) - settled;
endtask

task automatic progress_sync(bit world, int unsigned slack, int unsigned limit, string label);
  longint written;
  longint late;
  inv_post_and_wait(world, INV_SYNC, written);
  progress_sync_wait(world, written, slack, limit, label, late);
  $display("INFO %s: sync of bank %0d written at %0d done %0d cycles after its last older answer",
           label, world, written, late);
endtask

function automatic void progress_report_latency();
  int unsigned worst[2] = '{0, 0};
  for (int port = 0; port < PORTS; port++) begin
    for (int write = 0; write < 2; write++) begin
      foreach (latency[port][write][i]) begin
        if (latency[port][write][i] > worst[write]) worst[write] = latency[port][write][i];
      end
    end
  end
  $display("INFO longest wait from handshake to downstream VALID: reads %0d, writes %0d cycles",
           worst[0], worst[1]);
endfunction

// Tests

// INV_ASID of one ASID must also clear the L2 copy of a global page that another ASID of the
// VMID installed. The first read after the sync comes from port 1, which has never seen the page,
// so it cannot be served by a micro-TLB alone.
task automatic progress_global_case(bit world, bit [40:0] va);
  directed_stream_t first;
  directed_stream_t second;
  bit [39:0] pa;
  first = directed_stream(world, 8'd1, 1'b1, 1'b0, 16'd10, 14'd4);
  second = directed_stream(world, 8'd2, 1'b1, 1'b0, 16'd11, 14'd4);
  pa = directed_data_page(0);
  directed_map(first, va, '0, pa, 0, 8'hFF);
  directed_map(second, va, '0, pa, 0, 8'hFF);
  directed_expect_pa("inv_asid_global_l2 before", first, va, 1'b0, pa);
  directed_expect_pa("inv_asid_global_l2 before", second, va, 1'b0, pa);

  directed_read(0, 4'd1, first, va);
  wait_quiet();
  directed_read(0, 4'd2, second, va);
  wait_quiet();

  // Move the page in both tables, then invalidate the second ASID
  directed_map(first, va, '0, pa + 40'h10_0000, 0, 8'hFF);
  directed_map(second, va, '0, pa + 40'h10_0000, 0, 8'hFF);
  directed_expect_pa("inv_asid_global_l2 after", first, va + 41'h40, 1'b0, pa + 40'h10_0040);
  inv_command(world, INV_ASID, '0, 16'd11, 14'd4);
  inv_sync(world);

  directed_read(1, 4'd3, first, va + 41'h40);
  wait_quiet();
  directed_read(2, 4'd4, second, va + 41'h40);
  directed_read(0, 4'd5, first, va + 41'h40);
  wait_quiet();
endtask

task automatic test_inv_asid_global_l2();
  progress_begin(1'b0);
  progress_watchdog(200_000, "inv_asid_global_l2");
  set_table_latency(20, 60);
  progress_global_case(1'b0, 41'h0_3000_0000);
  progress_global_case(1'b1, 41'h0_3100_0000);
endtask

// A first read of a prefetching context with a SYNC written just after its handshake, while
// three ports keep the L2 busy with hits of another context. The CMD_OP write of the SYNC lands
// 1 to 5 cycles after the handshake when the port takes the read at once.
task automatic test_sync_prefetch_hits();
  int cold;
  int hot;
  int unsigned slack;
  int unsigned trials;
  int unsigned late_trials;
  bit [2:0] distance;
  progress_begin(1'b1);
  progress_watchdog(400_000, "sync_prefetch_hits");
  set_table_latency(40, 40);

  // The L2 sees a lookup in nearly every cycle only when downstream answers this fast
  set_down_latency(1, 4);
  distance = 3'($urandom_range(7, 1));
  cold = progress_add_space(1'b1, 8'd1, 1'b1, 1'b0, 1'b1, distance, 16'd3, 14'd3, 256);
  hot = progress_add_space(1'b1, 8'd2, 1'b1, 1'b0, 1'b0, 3'd1, 16'd4, 14'd3, 160);
  $display("INFO prefetch distance %0d", distance);

  // Every page of the hot context in the L2, and only the last 32 of each port in its micro-TLB
  for (int port = 0; port < PORTS; port++) begin
    for (int page = 0; page < 160; page++) begin
      void'(queue_request(port, 1'b0, progress_request(hot, page, 8'd0)));
    end
    wait_quiet();
  end

  progress_bound = PROGRESS_REQUEST_BOUND;
  progress_traffic_on = 1'b1;
  for (int port = 1; port < PORTS; port++) begin
    fork
      automatic int traffic_port = port;
      progress_traffic(traffic_port, hot, hot, 100, 100, 6, 12, 1'b0, 8'd3);
    join_none
  end
  repeat (300) @(posedge clk);

  slack  = PROGRESS_S1_READS * table_latency_max + PROGRESS_RING_SLACK;
  trials = 8;
  void'($value$plusargs("progress_trials=%d", trials));
  late_trials = 0;
  for (int trial = 0; trial < int'(trials); trial++) begin
    int unsigned tag;
    int unsigned errors_before;
    longint written;
    longint late;
    errors_before = errors;
    tag = queue_request(0, 1'b0, progress_request(cold, 16 * trial, 8'd3));
    watched[tag] = -1;
    repeat ($urandom_range(4)) @(posedge clk);
    inv_post_and_wait(1'b1, INV_SYNC, written);
    progress_sync_wait(1'b1, written, slack, 20_000, $sformatf("trial %0d", trial), late);
    $display(
        "INFO trial %0d: read accepted at %0d, SYNC written at %0d, done %0d cycles after the last older answer",
        trial, transactions.exists(tag) ? transactions[tag].accepted : watched_accepted[tag],
        written, late);
    if (errors != errors_before) late_trials++;
    while (transactions.exists(tag)) @(posedge clk);
  end
  $display("INFO %0d of %0d syncs missed the bound of %0d cycles", late_trials, trials, slack);
  progress_traffic_on = 1'b0;
  wait_quiet();
endtask

// Four prefetching contexts, every port on new pages, and syncs of both banks during the traffic
task automatic test_sync_prefetch_traffic();
  int spaces[PORTS];
  int unsigned slack;
  int unsigned syncs;
  progress_begin(1'b1);
  progress_watchdog(600_000, "sync_prefetch_traffic");
  set_table_latency(40, 160);
  for (int index = 0; index < PORTS; index++) begin
    spaces[index] = progress_add_space(
        index[0],
        8'(1 + index),
        1'b1,
        index >= 2,
        1'b1,
        3'($urandom_range(
            3, 1
        )),
        16'(30 + index),
        14'(30 + index),
        1200
    );
  end

  progress_bound = PROGRESS_REQUEST_BOUND;
  progress_traffic_on = 1'b1;
  for (int port = 0; port < PORTS; port++) begin
    fork
      automatic int traffic_port = port;
      progress_traffic(traffic_port, spaces[traffic_port], spaces[traffic_port], 50, 30, 2, 6, 1'b1,
                       8'd1);
    join_none
  end

  slack = PROGRESS_NESTED_READS * table_latency_max + PROGRESS_RING_SLACK;
  syncs = 12;
  void'($value$plusargs("progress_syncs=%d", syncs));
  for (int index = 0; index < int'(syncs); index++) begin
    repeat ($urandom_range(600, 100)) @(posedge clk);
    progress_sync(index[0], slack, 30_000, $sformatf("sync %0d", index));
  end
  progress_traffic_on = 1'b0;
  wait_quiet();
endtask

// Reads and writes that miss on every port, in four contexts of both worlds, with a sync of each
// bank during the traffic
task automatic test_miss_write_progress();
  int spaces[PORTS];
  int unsigned traffic_cycles;
  int unsigned slack;
  longint traffic_end;
  bit mixed;
  progress_begin(1'b0);
  set_table_latency(40, 160);
  set_down_latency(1, 4);
  traffic_cycles = 60_000;
  void'($value$plusargs("progress_cycles=%d", traffic_cycles));
  progress_watchdog(traffic_cycles + 200_000, "miss_write_progress");
  for (int index = 0; index < PORTS; index++) begin
    spaces[index] = progress_add_space(index[0], 8'(1 + index), 1'b1, index >= 2, 1'b0, 3'd1,
                                       16'(20 + index), 14'(20 + index), 400);
  end

  progress_bound = PROGRESS_REQUEST_BOUND;
  progress_traffic_on = 1'b1;
  traffic_end = longint'(cycle) + longint'(traffic_cycles);
  // Each port keeps to its own context unless +progress_mixed=1 spreads its requests over all four
  mixed = 1'b0;
  void'($value$plusargs("progress_mixed=%d", mixed));
  for (int port = 0; port < PORTS; port++) begin
    fork
      automatic int traffic_port = port;
      progress_traffic(traffic_port, mixed ? spaces[0] : spaces[traffic_port],
                       mixed ? spaces[PORTS-1] : spaces[traffic_port], 60, 30, 4, 4, 1'b1, 8'd1);
    join_none
  end

  // One sync per bank during the traffic, bounded like the requests older than it
  slack = PROGRESS_NESTED_READS * table_latency_max + PROGRESS_RING_SLACK;
  repeat (traffic_cycles / 4) @(posedge clk);
  progress_sync(1'b0, slack, PROGRESS_REQUEST_BOUND + slack, "miss_write_progress");
  progress_sync(1'b1, slack, PROGRESS_REQUEST_BOUND + slack, "miss_write_progress");

  while (longint'(cycle) < traffic_end) @(posedge clk);
  progress_traffic_on = 1'b0;
  progress_report_latency();
  wait_quiet();
  progress_bound = 0;
endtask

// Six stage-2-only contexts of both worlds on all four ports. With the two L2 context entries of
// the gate-level size build, tags are taken back and bound again all the time.
task automatic test_gate_ctx_reuse();
  int unsigned requests;
  start_test();
  set_table_latency(5, 200);
  set_down_latency(10, 60);
  setup_world(1'b0, CTRL_ENABLE);
  setup_world(1'b1, CTRL_ENABLE);
  for (int index = 0; index < 6; index++) begin
    int stream;
    stream =
        add_stream(index[0], 8'(1 + index), 1'b0, 1'b1, 1'b0, 3'd1, 16'(index), 14'(40 + index));
    repeat (3) void'(add_region(stream, 0, random_size(), 4, LEAF_GOOD | PTE_X, LEAF_GOOD | PTE_X));
  end
  requests = 6000;
  void'($value$plusargs("progress_requests=%d", requests));
  progress_watchdog(400_000, "gate_ctx_reuse");
  random_traffic(requests, 4'hf, 16, 40);
  wait_quiet();
endtask

`KT_TEST(inv_asid_global_l2)
`KT_TEST(sync_prefetch_hits)
`KT_TEST(sync_prefetch_traffic)
`KT_TEST(miss_write_progress)
`KT_TEST(gate_ctx_reuse)
