// Fault queue tests, included in tb_top

// Stream 255 lies beyond STRTAB_SIZE and faults without a table read
localparam bit [7:0] FAULT_REFUSED_SID = 8'd255;
localparam int unsigned FAULT_STREAMS = 255;

task automatic fault_begin(int unsigned size_log2, bit prefetch = 1'b0);
  directed_begin(prefetch);
  for (int world = 0; world < 2; world++) begin
    apb_write(world[0], kt_ref_pkg::REG_STRTAB_SIZE, FAULT_STREAMS);
    fault_queue_enable(world[0], size_log2);
  end
  fault_consumer_stop = 1'b0;
  record_latency_min  = 0;
  record_latency_max  = 0;
endtask

task automatic fault_settle();
  wait_quiet();
  fault_drain();
endtask

// A request of a stream ID beyond STRTAB_SIZE, which faults without a table read
task automatic fault_refused(int port, bit world, bit [3:0] id, bit write, bit [40:0] addr,
                             bit priv = 1'b1, bit exec = 1'b0);
  if (write) client_write(port, id, addr, 8'd1, {exec, world, priv}, FAULT_REFUSED_SID);
  else client_read(port, id, addr, 8'd1, {exec, world, priv}, FAULT_REFUSED_SID);
endtask

// Queue state once the writer is idle: records written so far, FQ_PROD and both flags
task automatic fault_expect(string label, bit world, int unsigned written, bit overflow,
                            bit write_error);
  bit seen_overflow;
  bit seen_write_error;
  bit [31:0] data;
  directed_check(records_written[world] == written, $sformatf(
                 "%s: %0d %s records written, expected %0d",
                 label,
                 records_written[world],
                 world_name(
                     world
                 ),
                 written
                 ));
  apb_read(world, kt_ref_pkg::REG_FQ_PROD, data);
  directed_check(data == (written & kt_ref_pkg::fq_index_mask(world)), $sformatf(
                 "%s: %s FQ_PROD %0d, expected %0d",
                 label,
                 world_name(
                     world
                 ),
                 data,
                 written & kt_ref_pkg::fq_index_mask(
                     world
                 )
                 ));
  fault_status(world, seen_overflow, seen_write_error);
  directed_check(seen_overflow == overflow && seen_write_error == write_error, $sformatf(
                 "%s: %s OVERFLOW %0d WRITE_ERROR %0d, expected %0d and %0d",
                 label,
                 world_name(
                     world
                 ),
                 seen_overflow,
                 seen_write_error,
                 overflow,
                 write_error
                 ));
endtask

// Every owed record of the world written once, none shared. With losses allowed, records may
// also have been dropped by full buffers, which OVERFLOW must show.
task automatic fault_expect_all(string label, bit world, bit losses_allowed = 1'b0);
  int unsigned owed;
  int unsigned missing;
  int unsigned unexplained;
  bit overflow;
  bit write_error;
  fault_status(world, overflow, write_error);
  missing = fault_records_missing(world, 1'b0, owed, unexplained);
  if (losses_allowed && missing != 0) begin
    $display("INFO %s: %0d %s records lost, OVERFLOW %0d", label, missing, world_name(world),
             overflow);
    directed_check(
        unexplained == 0, $sformatf(
        "%s: %0d %s records lost while OVERFLOW read clear", label, unexplained, world_name(world)
        ));
    return;
  end
  if (missing != 0) void'(fault_records_missing(world, 1'b1, owed, unexplained));
  directed_check(missing == 0 && records_written[world] + records_refused[world] == owed, $sformatf(
                 "%s: %s queue owed %0d records, %0d written, %0d refused, %0d missing",
                 label,
                 world_name(
                     world
                 ),
                 owed,
                 records_written[world],
                 records_refused[world],
                 missing
                 ));
endtask

function automatic bit [40:0] fault_page(int unsigned index);
  return 41'h0_7000_0000 + 41'(index) * 41'h1000;
endfunction

// STREAM and DESC_ACCESS records from every port of both worlds. The interface does not say
// whether a port or the walker raises a record found from the descriptor, so each round makes
// two records, which any source can hold, and none may be lost. A run from one ID then fills
// the buffers, and the records that are written must keep their order.
task automatic test_fault_port_records();
  int unsigned count[2];
  bit [7:0] sids[3] = '{FAULT_REFUSED_SID, 8'd5, 8'd6};
  fault_begin(6);
  for (int world = 0; world < 2; world++) begin
    directed_stream_t good;
    directed_stream_t broken;
    good = directed_stream(world[0], 8'd1, 1'b1, 1'b0, 16'h11, 14'h11);
    directed_map(good, 41'h0_1000_0000, '0, directed_data_page(0), 0);
    broken = directed_stream(world[0], 8'd6, 1'b1, 1'b1, 16'h66, 14'h66);
    kt_ref_pkg::inject_table_error(kt_ref_pkg::descriptor_addr(world[0], 8'd6) + 40'd16,
                                   world ? RESP_DECERR : RESP_SLVERR);
    kt_ref_pkg::set_descriptor(world[0], 8'd5, kt_ref_pkg::desc_w0(
                               1'b0, 1'b1, 1'b0, 1'b0, 3'd0, 16'h55, 14'h55), 64'h0, 64'h0);
  end

  count = '{0, 0};
  foreach (sids[kind]) begin
    for (int write = 0; write < 2; write++) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int world = 0; world < 2; world++) begin
          bit [ 2:0] prot;
          bit [40:0] addr;
          prot = {port[0], world[0], port[1]};
          addr = fault_page(port) + 41'(64 * kind);
          if (write) begin
            client_write(port, 4'(port), addr, 8'd0, prot, sids[kind]);
            client_write(port, 4'(port + 4), 41'h0_1000_0100, 8'd0, prot | 3'b001, 8'd1);
          end else begin
            client_read(port, 4'(port), addr, 8'd1, prot, sids[kind]);
            client_read(port, 4'(port + 4), 41'h0_1000_0100, 8'd0, prot | 3'b001, 8'd1);
          end
          count[world]++;
        end
        fault_settle();
      end
    end
  end
  for (int world = 0; world < 2; world++) begin
    fault_expect_all("fault_port_records ports", world[0]);
    fault_expect("fault_port_records ports", world[0], count[world], 1'b0, 1'b0);
  end

  // A disabled world still records its STREAM faults
  apb_write(1'b1, kt_ref_pkg::REG_CTRL, 32'(kt_ref_pkg::CTRL_FQ_ENABLE));
  for (int port = 0; port < PORTS; port++) begin
    client_read(port, 4'd1, 41'h0_1000_0200, 8'd0, 3'b011, 8'd1);
  end
  count[1] += PORTS;
  fault_settle();
  apb_write(1'b1, kt_ref_pkg::REG_CTRL, 32'(kt_ref_pkg::CTRL_FQ_ENABLE | kt_ref_pkg::CTRL_ENABLE));
  fault_expect_all("fault_port_records disabled world", 1'b1);
  fault_expect("fault_port_records disabled world", 1'b1, count[1], 1'b0, 1'b0);

  // One port and ID, back to back, with slow record writes
  record_latency_min = 100;
  record_latency_max = 200;
  for (int index = 0; index < 12; index++) begin
    fault_refused(2, 1'b0, 4'd9, 1'b0, fault_page(16 + index));
    fault_refused(3, 1'b1, 4'd3, 1'b1, fault_page(32 + index), 1'b0);
  end
  fault_settle();
  for (int world = 0; world < 2; world++) begin
    fault_expect_all("fault_port_records order", world[0], 1'b1);
  end
endtask

// Every PTE and access fault of the walker, in both worlds, with software consuming records
task automatic test_fault_walk_records();
  fault_begin(7);
  record_latency_min = 1;
  record_latency_max = 8;
  fork
    fault_consumer(1'b0, 300);
    fault_consumer(1'b1, 30);
  join_none
  directed_pte_fault_cases();
  fault_settle();
  for (int world = 0; world < 2; world++) begin
    fault_expect_all("fault_walk_records", world[0], 1'b1);
    directed_check(records_written[world] != 0, $sformatf(
                   "fault_walk_records: no %s record was written", world_name(world[0])));
  end
endtask

// A queue of four records that wraps many times, then FQ_SIZE made smaller
task automatic test_fault_queue_wrap();
  int unsigned written;
  fault_begin(2);
  written = 0;
  for (int round = 0; round < 7; round++) begin
    for (int index = 0; index < 3; index++) begin
      fault_refused(index, 1'b0, 4'(round), round[0], fault_page(4 * round + index));
      fault_refused(index + 1, 1'b1, 4'(round), !round[0], fault_page(4 * round + index), 1'b0,
                    1'b1);
    end
    written += 3;
    fault_settle();
    for (int world = 0; world < 2; world++) begin
      fault_expect($sformatf("fault_queue_wrap round %0d", round), world[0], written, 1'b0, 1'b0);
      apb_write(world[0], kt_ref_pkg::REG_FQ_CONS, 32'(written));
    end
  end

  // Bits of FQ_CONS above the size are ignored, and FQ_PROD reads modulo a smaller size
  apb_write(1'b1, kt_ref_pkg::REG_FQ_CONS, 32'(written) | 32'hff00);
  fault_refused(0, 1'b1, 4'd1, 1'b0, fault_page(40));
  fault_settle();
  fault_expect("fault_queue_wrap high FQ_CONS bits", 1'b1, written + 1, 1'b0, 1'b0);
  fault_queue_disable(1'b1);
  apb_write(1'b1, kt_ref_pkg::REG_FQ_SIZE, 32'd1);
  fault_expect("fault_queue_wrap smaller FQ_SIZE", 1'b1, written + 1, 1'b0, 1'b0);
  fault_expect_all("fault_queue_wrap", 1'b0);
  fault_expect_all("fault_queue_wrap", 1'b1);
endtask

// Eight records of room and no software: seven are written, the rest set OVERFLOW, and every
// client still gets its SLVERR
task automatic test_fault_overflow();
  bit overflow;
  bit write_error;
  fault_begin(3);
  for (int index = 0; index < 12; index++) begin
    fault_refused(index % PORTS, index[0], 4'(index), index[1], fault_page(index));
    fault_refused((index + 1) % PORTS, !index[0], 4'(index), !index[1], fault_page(index));
    fault_settle();
    for (int world = 0; world < 2; world++) begin
      fault_expect($sformatf("fault_overflow fault %0d", index), world[0],
                   index < 7 ? index + 1 : 7, index >= 7, 1'b0);
    end
  end

  // Software catches up and clears OVERFLOW, and the queue takes records again
  for (int world = 0; world < 2; world++) begin
    apb_write(world[0], kt_ref_pkg::REG_FQ_CONS, 32'd7);
    apb_write(world[0], kt_ref_pkg::REG_FQ_STATUS, 32'h1);
    fault_status(world[0], overflow, write_error);
    directed_check(!overflow, "fault_overflow: OVERFLOW still set after its clear");
    fault_refused(world, world[0], 4'd2, 1'b0, fault_page(20 + world));
  end
  fault_settle();
  for (int world = 0; world < 2; world++) begin
    fault_expect("fault_overflow after the clear", world[0], 8, 1'b0, 1'b0);
  end
endtask

// A burst from every port with slow record writes and a queue with room for all. Records may be
// lost to full buffers, and OVERFLOW must be set exactly when one was.
task automatic test_fault_buffer_overflow();
  int unsigned owed;
  int unsigned missing;
  bit overflow;
  bit write_error;
  fault_begin(7);
  set_table_latency(300, 400);
  for (int round = 0; round < 6; round++) begin
    for (int port = 0; port < PORTS; port++) begin
      fault_refused(port, round[0], 4'(round), round[1], fault_page(round * PORTS + port));
      fault_refused(port, !round[0], 4'(round), !round[1], fault_page(round * PORTS + port));
    end
  end
  fault_settle();
  for (int world = 0; world < 2; world++) begin
    int unsigned unexplained;
    fault_status(world[0], overflow, write_error);
    missing = fault_records_missing(world[0], 1'b0, owed, unexplained);
    $display("INFO fault_buffer_overflow: %s queue lost %0d of %0d records", world_name(world[0]),
             missing, owed);
    directed_check(overflow == (missing != 0), $sformatf(
                   "fault_buffer_overflow: %s OVERFLOW %0d with %0d records lost",
                   world_name(
                       world[0]
                   ),
                   overflow,
                   missing
                   ));
  end
endtask

// Record writes answered SLVERR, DECERR and EXOKAY: WRITE_ERROR, no FQ_PROD advance, and the
// next record goes to the same slot
task automatic test_fault_write_error();
  bit [1:0] responses[3] = '{RESP_SLVERR, RESP_DECERR, 2'b01};
  bit [39:0] slot[2];
  fault_begin(4);
  for (int world = 0; world < 2; world++) begin
    fault_refused(world, world[0], 4'd1, 1'b0, fault_page(world));
  end
  fault_settle();
  for (int world = 0; world < 2; world++) begin
    fault_expect("fault_write_error first", world[0], 1, 1'b0, 1'b0);
    slot[world] = kt_ref_pkg::fq_record_addr(world[0], 16'd1);
  end

  foreach (responses[index]) begin
    for (int world = 0; world < 2; world++) begin
      kt_ref_pkg::inject_table_error(slot[world] + 40'(8 * index), responses[index]);
      fault_refused(index, world[0], 4'(index), index[0], fault_page(8 + 2 * index + world));
    end
    fault_settle();
    for (int world = 0; world < 2; world++) begin
      fault_expect($sformatf("fault_write_error response %0d", responses[index]), world[0], 1, 1'b0,
                   1'b1);
      kt_ref_pkg::inject_table_error(slot[world] + 40'(8 * index), RESP_OKAY);
      apb_write(world[0], kt_ref_pkg::REG_FQ_STATUS, 32'h2);
    end
  end

  for (int world = 0; world < 2; world++) begin
    fault_refused(3, world[0], 4'd5, 1'b1, fault_page(20 + world));
  end
  fault_settle();
  for (int world = 0; world < 2; world++) begin
    bit [63:0] word1;
    fault_expect("fault_write_error after the errors", world[0], 2, 1'b0, 1'b0);
    word1 = kt_ref_pkg::mem_read64(slot[world] + 40'd8);
    directed_check(word1[40:0] == fault_page(20 + world), $sformatf(
                   "fault_write_error: slot 1 of the %s queue holds address %h, expected %h",
                   world_name(
                       world[0]
                   ),
                   word1[40:0],
                   fault_page(
                       20 + world
                   )
                   ));
    fault_expect_all("fault_write_error", world[0]);
  end
endtask

// Interrupt levels through records, FQ_CONS and FQ_ENABLE. The scoreboard checks both levels
// every cycle, and the test checks the settled values it works out itself.
task automatic fault_expect_irq(string label, bit secure, bit normal);
  repeat (4) @(posedge clk);
  directed_check(irq_secure === secure && irq_normal === normal, $sformatf(
                 "fault_irq %s: irq_secure %b irq_normal %b, expected %b %b",
                 label,
                 irq_secure,
                 irq_normal,
                 secure,
                 normal
                 ));
endtask

task automatic test_fault_irq();
  fault_begin(3);
  fault_expect_irq("empty queues", 1'b0, 1'b0);

  fault_refused(0, 1'b0, 4'd1, 1'b0, fault_page(0));
  fault_settle();
  fault_expect_irq("one secure record", 1'b1, 1'b0);
  fault_refused(1, 1'b1, 4'd1, 1'b1, fault_page(1));
  fault_settle();
  fault_expect_irq("one record each", 1'b1, 1'b1);

  apb_write(1'b0, kt_ref_pkg::REG_FQ_CONS, 32'd1);
  fault_expect_irq("secure consumed", 1'b0, 1'b1);
  fault_queue_disable(1'b1);
  fault_expect_irq("normal queue disabled", 1'b0, 1'b0);
  fault_refused(2, 1'b1, 4'd2, 1'b0, fault_page(2));
  fault_settle();
  fault_expect("fault_irq disabled queue", 1'b1, 1, 1'b0, 1'b0);
  apb_write(1'b1, kt_ref_pkg::REG_CTRL, 32'(kt_ref_pkg::ctrl[1] | kt_ref_pkg::CTRL_FQ_ENABLE));
  fault_expect_irq("normal queue enabled again", 1'b0, 1'b1);
  apb_write(1'b1, kt_ref_pkg::REG_FQ_CONS, 32'd1);
  fault_expect_irq("normal consumed", 1'b0, 1'b0);

  // FQ_CONS ahead of FQ_PROD also differs, and a write of the same value drops the level again
  apb_write(1'b0, kt_ref_pkg::REG_FQ_CONS, 32'd5);
  fault_expect_irq("secure FQ_CONS ahead", 1'b1, 1'b0);
  apb_write(1'b0, kt_ref_pkg::REG_FQ_CONS, 32'd1);
  fault_expect_irq("secure FQ_CONS back", 1'b0, 1'b0);

  // Several records, consumed one at a time
  for (int index = 0; index < 4; index++) begin
    fault_refused(index, 1'b0, 4'(index), index[0], fault_page(8 + index));
  end
  fault_settle();
  for (int index = 2; index <= 5; index++) begin
    fault_expect_irq($sformatf("secure FQ_CONS %0d", index - 1), 1'b1, 1'b0);
    apb_write(1'b0, kt_ref_pkg::REG_FQ_CONS, 32'(index));
  end
  fault_expect_irq("secure all consumed", 1'b0, 1'b0);
  fault_expect("fault_irq", 1'b0, 5, 1'b0, 1'b0);
endtask

// DR-05 with both queues on: prefetch walks into guard pages write no record and raise no
// interrupt. A table read that returns an error proves that a prefetch walk faulted.
int unsigned table_read_errors = 0;

always @(posedge clk) begin
  if (rst_n && table_bus.rvalid && table_bus.rready && table_bus.rresp != RESP_OKAY) begin
    table_read_errors++;
  end
end

task automatic test_fault_prefetch_silent();
  fault_begin(4, 1'b1);
  table_read_errors = 0;
  directed_prefetch_guard_traffic();
  fault_settle();
  $display("INFO fault_prefetch_silent: %0d table reads returned an error", table_read_errors);
  directed_check(table_read_errors != 0, "fault_prefetch_silent: no prefetch walk met an error");
  for (int world = 0; world < 2; world++) begin
    fault_expect("fault_prefetch_silent", world[0], 0, 1'b0, 1'b0);
  end
  fault_expect_irq("after the prefetches", 1'b0, 1'b0);
endtask

// Record writes that take 3,000 cycles each: every faulted request is answered long before
task automatic test_fault_no_wait();
  longint started;
  fault_begin(4);
  set_table_latency(3000, 3000);
  started = longint'(cycle);
  for (int port = 0; port < PORTS; port++) begin
    fault_refused(port, 1'b0, 4'd1, 1'b0, fault_page(port));
    fault_refused(port, 1'b1, 4'd2, 1'b1, fault_page(8 + port));
  end
  wait_quiet(1500);
  directed_check(records_written[0] == 0 && records_written[1] == 0, $sformatf(
                 "fault_no_wait: records written after %0d cycles, faster than the memory allows",
                 longint'(cycle) - started
                 ));
  fault_drain();
  for (int world = 0; world < 2; world++) begin
    fault_expect_all("fault_no_wait", world[0]);
  end
endtask

// DR-09: a request for quiescence is never accepted while records wait in the fault writer or
// their writes are open. This release denies every request, so only that half of the rule can
// be seen here.
task automatic test_fault_quiescence();
  int unsigned denied;
  fault_begin(4);
  set_table_latency(2000, 2000);
  for (int port = 0; port < 3; port++) begin
    fault_refused(port, 1'b0, 4'd1, 1'b0, fault_page(port));
    fault_refused(port + 1, 1'b1, 4'd1, 1'b1, fault_page(4 + port));
  end
  wait_quiet(1000);
  directed_check(records_written[0] == 0 && records_written[1] == 0,
                 "fault_quiescence: records written before quiescence was requested");

  denied = 0;
  for (int round = 0; round < 4; round++) begin
    int unsigned waited;
    @(posedge clk);
    qreqn <= 1'b0;
    waited = 0;
    while (qacceptn === 1'b1 && qdeny !== 1'b1 && waited < 64) begin
      @(posedge clk);
      waited++;
    end
    directed_check(
        qacceptn === 1'b1, $sformatf(
        "fault_quiescence: QACCEPTn fell with %0d record writes open", record_writes.size()));
    if (qdeny === 1'b1) denied++;
    qreqn <= 1'b1;
    repeat (16) @(posedge clk);
    directed_check(qdeny === 1'b0, "fault_quiescence: QDENY still high after QREQn rose");
  end
  directed_check(denied == 4, $sformatf("fault_quiescence: %0d of 4 requests answered", denied));
  fault_drain();
  for (int world = 0; world < 2; world++) begin
    fault_expect("fault_quiescence", world[0], 3, 1'b0, 1'b0);
  end
endtask

// FQ_CONS write swept across the turn of a record that meets a full queue
longint fault_race_aw_cycle[2] = '{-1, -1};

always @(posedge clk) begin
  if (rst_n && table_bus.awvalid && table_bus.awready) begin
    fault_race_aw_cycle[table_bus.awid[0]] = longint'(cycle);
  end
end

// Posts an FQ_CONS write without waiting for it. The scoreboard updates the register mirror
// when the write is taken.
function automatic int unsigned fault_post_cons(bit world, bit [15:0] value);
  apb_requests.push_back('{write: 1'b1, world: world, addr: kt_ref_pkg::REG_FQ_CONS,
                         data: 32'(value), strb: 4'hf});
  return apb_issued++;
endfunction

task automatic fault_wait_apb_idle();
  while (apb_completed != apb_issued || apb_requests.size() != 0) @(posedge clk);
endtask

function automatic longint fault_last_accept();
  return fault_expected.size() == 0 ? -1 : fault_expected[fault_expected.size()-1].accepted;
endfunction

// Fills the queue of the world with records from the spare port until FQ_PROD + 1 meets FQ_CONS
task automatic fault_race_fill(bit world, int spare_port, ref int unsigned page);
  while (!kt_ref_pkg::fq_full(
      world
  )) begin
    fault_refused(spare_port, world, 4'd7, 1'b0, fault_page(page++));
    fault_settle();
  end
endtask

// One trial. The request and the FQ_CONS write are queued so that the write is taken about
// offset cycles after the client handshake, and the cycles actually seen are returned.
task automatic fault_race_trial(bit world, int port, int offset, int unsigned page,
                                output int seen_offset, output bit written, output bit overflow,
                                output longint aw_offset);
  bit [15:0] cons;
  int unsigned earlier_count;
  int unsigned ticket;
  bit write_error;
  longint accepted;

  fault_wait_apb_idle();
  @(posedge clk);
  cons = kt_ref_pkg::fq_cons[world] + 16'd1;
  earlier_count = records_written[world];
  fault_race_aw_cycle[world] = -1;
  if (offset >= 1) begin
    fault_refused(port, world, 4'd3, 1'b0, fault_page(page));
    repeat (offset - 1) @(posedge clk);
    ticket = fault_post_cons(world, cons);
  end else begin
    ticket = fault_post_cons(world, cons);
    repeat (1 - offset) @(posedge clk);
    fault_refused(port, world, 4'd3, 1'b0, fault_page(page));
  end
  while (apb_completed <= ticket) @(posedge clk);
  apb_results.delete(ticket);
  wait_quiet();
  fault_drain();

  accepted = fault_last_accept();
  seen_offset = int'(fq_cons_written_at[world] - accepted);
  written = records_written[world] != earlier_count;
  aw_offset = written ? fault_race_aw_cycle[world] - accepted : -1;
  fault_status(world, overflow, write_error);
endtask

task automatic test_fault_cons_race();
  int unsigned page;
  fault_begin(2);
  record_latency_min = 2;
  record_latency_max = 2;
  page = 0;

  for (int world = 0; world < 2; world++) begin
    int port;
    int spare_port;
    int turn;
    int first;
    int last;
    bit covered[int];
    bit tried[int];
    int failing[$];
    bit [31:0] data;
    longint reference;

    port = world ? 2 : 1;
    spare_port = world ? 3 : 0;

    // Reference: the cycle, counted from the client handshake, in which the record's write
    // address is presented when the queue has room
    fault_race_aw_cycle[world] = -1;
    fault_refused(port, world[0], 4'd3, 1'b0, fault_page(page++));
    fault_settle();
    reference = fault_race_aw_cycle[world] - fault_last_accept();
    directed_check(fault_race_aw_cycle[world] >= 0 && reference > 0, $sformatf(
                   "fault_cons_race: %s reference record not written", world_name(world[0])));
    turn = int'(reference);
    $display("INFO fault_cons_race: %s record address %0d cycles after the client handshake",
             world_name(world[0]), turn);

    // The window runs from before the handshake to past the cycle in which the record is written.
    // A trial lands a cycle or so away from its target when the request waits for the port, so
    // the sweep repeats with a wider range until every offset has been seen.
    first = -4;
    last  = turn + 4;
    for (int attempt = 0; attempt < 3; attempt++) begin
      int missing;
      missing = 0;
      for (int offset = first; offset <= last; offset++) missing += !covered.exists(offset);
      if (missing == 0) break;
      for (int target = first - attempt; target <= last + attempt; target++) begin
        int seen;
        bit written;
        bit overflow;
        longint aw_offset;
        string outcome;
        string expected;
        bit expected_written;

        if (tried.exists(target)) continue;
        tried[target] = 1'b1;
        fault_race_fill(world[0], spare_port, page);
        fault_race_trial(world[0], port, target, page++, seen, written, overflow, aw_offset);
        covered[seen] = 1'b1;
        outcome = written ? "written" : (overflow ? "dropped with OVERFLOW" : "lost");
        $display("INFO fault_cons_race: %s FQ_CONS write %0d cycles after the handshake: %s%s",
                 world_name(world[0]), seen, outcome, written ? $sformatf
                 (", address %0d cycles after it", aw_offset) : "");

        // Room from the cycle after the FQ_CONS write. The full check is made in the record's
        // turn, which precedes its write address, so a write taken at least two cycles before the
        // reference cycle must let it through and a write taken in it or later must find it
        // dropped. A write taken one cycle before may go either way, because the ports do not show
        // how far the turn lies ahead of the address.
        expected_written = seen < turn - 1;
        if (expected_written) expected = "written";
        else expected = "dropped with OVERFLOW";
        if (written == overflow || (seen != turn - 1 && written != expected_written)) begin
          failing.push_back(seen);
        end
        directed_check(written != overflow, $sformatf(
                       "fault_cons_race: %s FQ_CONS write %0d cycles after the handshake: record %s",
                       world_name(
                           world[0]
                       ),
                       seen,
                       outcome
                       ));
        if (seen != turn - 1) begin
          directed_check(written == expected_written, $sformatf(
                         "fault_cons_race: %s FQ_CONS write %0d cycles after the handshake, %0d before the record is due: record %s, expected %s",
                         world_name(
                             world[0]
                         ),
                         seen,
                         turn - seen,
                         outcome,
                         expected
                         ));
        end
        if (overflow) apb_write(world[0], kt_ref_pkg::REG_FQ_STATUS, 32'h1);
        apb_read(world[0], kt_ref_pkg::REG_FQ_PROD, data);
      end
    end

    for (int offset = first; offset <= last; offset++) begin
      directed_check(covered.exists(offset), $sformatf(
                     "fault_cons_race: no %s trial took FQ_CONS %0d cycles after the handshake",
                     world_name(
                         world[0]
                     ),
                     offset
                     ));
    end
    if (failing.size() != 0) begin
      string list;
      list = "";
      foreach (failing[i]) list = {list, $sformatf(" %0d", failing[i])};
      $display("INFO fault_cons_race: %s failing FQ_CONS offsets:%s", world_name(world[0]), list);
    end
    fault_expect_all("fault_cons_race", world[0], 1'b1);
  end
endtask

`KT_TEST(fault_port_records)
`KT_TEST(fault_walk_records)
`KT_TEST(fault_queue_wrap)
`KT_TEST(fault_overflow)
`KT_TEST(fault_buffer_overflow)
`KT_TEST(fault_write_error)
`KT_TEST(fault_irq)
`KT_TEST(fault_prefetch_silent)
`KT_TEST(fault_no_wait)
`KT_TEST(fault_quiescence)
`KT_TEST(fault_cons_race)
