// Reset and Q-Channel tests

localparam bit [2:0] CTRL_FAULT_QUEUE = 3'b100;

// Messages the instance put on ring_out, recorded at each rise of req
bit [kt_pkg::RING_DATA_WIDTH-1:0] power_ring_out_sent[$];

logic power_out_req_last = 1'b0;

always @(posedge clk) begin
  if (rst_n && ring_out_req && !power_out_req_last) power_ring_out_sent.push_back(ring_out_data);
  power_out_req_last <= rst_n && ring_out_req;
end

// Table-port read addresses, for the walks after a reset
bit [39:0] power_table_reads[$];

always @(posedge clk) begin
  if (rst_n && table_bus.arvalid && table_bus.arready)
    power_table_reads.push_back(table_bus.araddr);
end

function automatic bit power_table_read_seen(bit [39:0] addr);
  foreach (power_table_reads[i]) if (power_table_reads[i] == addr) return 1'b1;
  return 1'b0;
endfunction

// Waits up to max_cycles for a condition on the ring links: 0 ring_in req without ack, 1 ring_in
// req and ack, 2 ring_out req without ack, 3 ring_out req and ack
task automatic power_wait_link(int phase, int unsigned max_cycles, output bit seen);
  int unsigned waited;
  waited = 0;
  seen   = 1'b0;
  while (!seen && waited < max_cycles) begin
    @(posedge clk);
    #1;
    case (phase)
      0: seen = ring_in_req && !ring_in_ack;
      1: seen = ring_in_req && ring_in_ack;
      2: seen = ring_out_req && !ring_out_ack;
      default: seen = ring_out_req && ring_out_ack;
    endcase
    waited++;
  end
endtask

task automatic power_wait_neighbour(int node, int unsigned max_cycles = 20000);
  int unsigned waited;
  waited = 0;
  while ((ring.in_reset[node] || ring.fenced[node]) && waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
  if (ring.in_reset[node] || ring.fenced[node]) begin
    fail($sformatf("ring node %0d did not come back from its reset", ring.origin_of(node)));
  end
endtask

// Every register of both banks against the mirror, whose reset values are the specification's
task automatic power_check_registers();
  bit [11:0] offsets[19] = '{
      kt_ref_pkg::REG_ID,
      kt_ref_pkg::REG_CTRL,
      kt_ref_pkg::REG_STATUS,
      kt_ref_pkg::REG_STRTAB_BASE_LO,
      kt_ref_pkg::REG_STRTAB_BASE_HI,
      kt_ref_pkg::REG_STRTAB_SIZE,
      kt_ref_pkg::REG_CMD_ADDR,
      kt_ref_pkg::REG_CMD_CTX,
      kt_ref_pkg::REG_CMD_OP,
      kt_ref_pkg::REG_CMD_STATUS,
      kt_ref_pkg::REG_SYNC_COUNT,
      kt_ref_pkg::REG_FQ_BASE_LO,
      kt_ref_pkg::REG_FQ_BASE_HI,
      kt_ref_pkg::REG_FQ_SIZE,
      kt_ref_pkg::REG_FQ_PROD,
      kt_ref_pkg::REG_FQ_CONS,
      kt_ref_pkg::REG_FQ_STATUS,
      kt_ref_pkg::REG_CLOCK_GATE,
      kt_ref_pkg::REG_QCH_CTRL
  };
  for (int world = 0; world < 2; world++) begin
    foreach (offsets[i]) begin
      bit [31:0] data;
      apb_read(world[0], offsets[i], data);
    end
  end
endtask

// One window in each region of a distinct stream, with the leaf PTE that a walk for it must read
typedef struct {
  int window;
  bit [39:0] leaf;
  bit [39:0] descriptor;
} power_probe_t;

function automatic void power_probes(output power_probe_t probes[$]);
  bit stream_used[int];
  probes.delete();
  foreach (regions[index]) begin
    if (stream_used.exists(regions[index].stream)) continue;
    foreach (windows[i]) begin
      if (in_region(i, index)) begin
        power_probe_t probe;
        stream_t st;
        st = streams[regions[index].stream];
        probe.window = i;
        probe.leaf = (st.s1en || st.s2en) ? region_pte(regions[index], regions[index].size) : '0;
        probe.descriptor = kt_ref_pkg::descriptor_addr(st.world, st.sid);
        probes.push_back(probe);
        stream_used[regions[index].stream] = 1'b1;
        break;
      end
    end
  end
endfunction

task automatic power_probe_read(power_probe_t probe, int port);
  window_t window;
  window = windows[probe.window];
  client_read(port, 4'(port), window.base, 8'd0, {1'b0, window.world, 1'b1}, window.sid);
endtask

// The instance's own reset

// Reset with traffic on every port, walks, queued commands and ring traffic, and an access on
// every port, APB and ring_in in the first cycle after it. Then the registers read their reset
// values and the same pages walk again.
task automatic test_reset_instance_all();
  power_probe_t probes[$];
  bit [kt_pkg::RING_DATA_WIDTH-1:0] first_message;
  int unsigned forwards;
  bit first_seen;
  bit acked;
  int unsigned waited;
  int unsigned uid;

  ring_start();
  set_backpressure(10);
  ring_build_world(1'b0);
  ring_build_world(1'b1);
  power_probes(probes);
  foreach (probes[i]) power_probe_read(probes[i], i % PORTS);
  random_traffic(300, 4'b1111, 8, 40, 0, -1, 50);
  wait_quiet();
  wait_ring_idle();

  // Cached pages hit before the reset
  clear_counters();
  foreach (probes[i]) power_probe_read(probes[i], i % PORTS);
  wait_quiet();
  $display("INFO %0d table reads for %0d warm pages before the reset", table_reads, probes.size());

  // Ring held, so the instance's commands and the model's messages queue up, then traffic
  ring.hold(1'b1);
  ring_random_inv(0);
  ring.inject_sync(1, uid);
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, fresh_vmid());
  write_command(1'b1, kt_ref_sync_pkg::OP_INV_ASID, '0, fresh_asid(), fresh_vmid());
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
  write_command(1'b1, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, fresh_vmid());
  random_traffic(600, 4'b1111, 8, 40, 0, -1, 0);

  // Reset once every port has a transaction open and a walk is out
  waited = 0;
  while (waited < 5000 && !(qch_table_open != 0 && qch_client_open[0] != 0 &&
                            qch_client_open[1] != 0 && qch_client_open[2] != 0 &&
                            qch_client_open[3] != 0)) begin
    @(posedge clk);
    waited++;
  end
  $display(
      "INFO reset at cycle %0d: open transactions %0d %0d %0d %0d, table reads %0d, ring_out %0d",
      cycle, qch_client_open[0], qch_client_open[1], qch_client_open[2], qch_client_open[3],
      qch_table_open, ring_out_req);
  if (waited == 5000) fail("traffic did not reach every port and the walker before the reset");
  if (!ring_out_req) fail("no ring message was waiting on ring_out at the reset");
  reset_enter();
  reset_register_mirror();

  // First-cycle accesses, queued while in reset. CTRL is zero again, so the client requests fault
  // on the stream check.
  for (int port = 0; port < PORTS; port++) begin
    void'(queue_request(
        port, 1'b0, random_request(windows[$urandom_range(windows.size()-1)], 8, 1'b0)
    ));
    void'(queue_request(
        port, 1'b1, random_request(windows[$urandom_range(windows.size()-1)], 8, 1'b1)
    ));
  end
  fork
    begin
      bit [31:0] data;
      apb_read(1'b0, kt_ref_pkg::REG_ID, data);
    end
  join_none
  ring.inject_sync(2, uid);
  repeat (19) @(posedge clk);

  // The model loads its data a cycle before it raises req, so we release it in the last cycle of
  // the reset to have req up in the first cycle after it
  #1 ring.hold(1'b0);
  reset_leave();
  @(posedge clk);
  #1;
  if (!rst_n) fail("test: reset had not ended where the first cycle was expected");
  if (!apb_psel || !(&client_presents)) begin
    fail("the first cycle after reset did not carry AR, AW and APB requests on every port");
  end
  first_seen = ring_in_req;
  first_message = ring_in_data;
  if (!first_seen) fail("the ring model did not offer a message in the first cycle after reset");

  // The instance acknowledges the message it found offered after reset. The model node sends its
  // SYNC again under a new number once the instance's RESET reaches it.
  acked  = 1'b0;
  waited = 0;
  while (!acked && waited < 2000) begin
    @(posedge clk);
    #1;
    acked = ring_in_ack && ring_in_req && ring_in_data == first_message;
    waited++;
  end
  if (!acked) fail("the message offered in the first cycle after reset was never acknowledged");
  wait_quiet();

  power_check_registers();

  setup_world(1'b0, CTRL_ENABLE, 64);
  setup_world(1'b1, CTRL_ENABLE, 64);
  wait_unfenced();

  // The same pages walk again, descriptor read first
  foreach (probes[i]) begin
    power_table_reads.delete();
    power_probe_read(probes[i], i % PORTS);
    wait_quiet();
    if (!power_table_read_seen(probes[i].descriptor)) begin
      fail($sformatf(
           "window %h: descriptor not read again after reset", windows[probes[i].window].base));
    end
    if (probes[i].leaf != '0 && !power_table_read_seen(probes[i].leaf)) begin
      fail($sformatf(
           "window %h: leaf PTE %h not read again after reset",
           windows[probes[i].window].base,
           probes[i].leaf
           ));
    end
  end

  // Traffic, commands and syncs work again
  fork
    random_traffic(600, 4'b1111, 8, 40);
    ring_software(1'b0, 2);
    ring_software(1'b1, 2);
  join
  wait_quiet(2000000);
  wait_ring_idle();
  check_changes_covered();
  // The message found offered after reset is forwarded once if the instance had not taken it
  // before the reset, and dropped as a repeat if it had. The phase bit belongs to the link, and
  // the instance may set its turn bit.
  forwards = 0;
  foreach (power_ring_out_sent[i]) begin
    if (first_message[3:2] != node_id &&
        power_ring_out_sent[i][kt_pkg::RING_DATA_WIDTH-kt_pkg::RING_NODES-2:0] ==
        first_message[kt_pkg::RING_DATA_WIDTH-kt_pkg::RING_NODES-2:0]) begin
      forwards++;
    end
  end
  if (forwards > 1) begin
    fail($sformatf(
         "instance forwarded the message %h that it found offered after reset %0d times",
         first_message,
         forwards
         ));
  end
endtask

// A ring neighbour's reset

// Neighbours are reset in each phase of a handshake on both links of the instance, under client
// traffic and commands. Their RESET arrives in the first cycles after their reset ends.
task automatic test_reset_neighbour_links();
  bit [31:0] status;
  longint end_cycle;
  longint reset_at;
  int unsigned resets;

  ring_start();
  set_backpressure(10);
  ring.set_delays(1, 4, 0, 40);
  ring_build_world(1'b0);
  ring_build_world(1'b1);
  resets = 0;
  end_cycle = longint'(cycle) + 40000;
  fork
    random_traffic(3000, 4'b1111, 8, 40);
    ring_software(1'b0, 6);
    ring_software(1'b1, 6);
    ring_noise(end_cycle, 1'b0);
    for (int phase = 0; phase < 8; phase++) begin
      int node;
      bit seen;
      node = phase % 4 < 2 ? 2 : 0;
      repeat ($urandom_range(1500, 300)) @(posedge clk);
      if (node == 2) ring_random_inv(1);
      else random_command(1'b1);
      power_wait_link(phase % 4, 20000, seen);
      if (!seen) begin
        fail($sformatf("link phase %0d never came for the reset of node %0d", phase % 4, node));
        continue;
      end
      $display("INFO resetting ring node %0d in link phase %0d", ring.origin_of(node), phase % 4);
      ring.reset_neighbour(node, $urandom_range(200, 5));
      resets++;

      // The RESET queues behind every SYNC that the instance holds for its drain, and under this
      // traffic a drain can take thousands of cycles, so the round trip is allowed 200,000
      reset_at = longint'(cycle);
      power_wait_neighbour(node, 200000);
      $display("INFO ring node %0d back %0d cycles after its reset", ring.origin_of(node),
               longint'(cycle) - reset_at);
    end
  join
  wait_quiet(2000000);
  wait_ring_idle();
  check_changes_covered();

  // Registers keep their values, and STATUS.RING_RESET is set in both banks
  for (int world = 0; world < 2; world++) begin
    bit [31:0] data;
    apb_read(world[0], kt_ref_pkg::REG_CTRL, data);
    apb_read(world[0], kt_ref_pkg::REG_STRTAB_SIZE, data);
    read_raw(world[0], kt_ref_pkg::REG_STATUS, status);
    if (!status[0])
      fail($sformatf("STATUS.RING_RESET of bank %0d clear after %0d resets", world, resets));
  end
  apb_write(1'b0, kt_ref_pkg::REG_STATUS, 32'h1);
  read_raw(1'b0, kt_ref_pkg::REG_STATUS, status);
  if (status[0]) fail("STATUS.RING_RESET of the secure bank did not clear");
  read_raw(1'b1, kt_ref_pkg::REG_STATUS, status);
  if (!status[0]) fail("clearing the secure STATUS.RING_RESET cleared the normal one");
endtask

// Ring neighbours on a clock of their own

// Model messages at gaps counted in neighbour cycles, so they keep coming while clk is stopped
task automatic neighbour_noise(int unsigned messages, int unsigned gap_min, int unsigned gap_max);
  repeat (messages) begin
    int unsigned uid;
    repeat ($urandom_range(gap_max, gap_min)) @(posedge neighbour_clk);
    if (chance(70)) ring_random_inv($urandom_range(2));
    else ring.inject_sync($urandom_range(2), uid);
  end
endtask

// Waits for a link phase as power_wait_link does, then up to 15 more instance cycles, so that
// the reset falls anywhere in the rest of the handshake
task automatic power_reset_point(int phase, output bit seen);
  power_wait_link(phase, 20000, seen);
  if (seen) repeat ($urandom_range(15)) @(posedge clk);
endtask

// STATUS.RING_RESET is set in both banks after a neighbour's RESET has passed, and is cleared
// again for the next one
task automatic power_ring_reset_status(int node);
  for (int world = 0; world < 2; world++) begin
    bit [31:0] status;
    read_raw(world[0], kt_ref_pkg::REG_STATUS, status);
    if (!status[0]) begin
      fail($sformatf(
           "STATUS.RING_RESET of bank %0d clear after the RESET of ring node %0d",
           world,
           ring.origin_of(
               node
           )
           ));
    end
    apb_write(world[0], kt_ref_pkg::REG_STATUS, 32'h1);
  end
endtask

// Each round resets the ring_in neighbour or the ring_out neighbour at a point of a handshake on
// its link while software, clients and the model nodes keep working, and then resets the
// instance at a point of a handshake with its own commands and model messages in flight. Resets
// never overlap. Software runs only between instance resets, because an instance reset loses its
// commands and syncs. Half of the instance resets last at most 4 cycles, because a short reset
// leaves the least time for a late ack of the neighbour.
localparam int RING_CLOCK_ROUNDS = 16;

task automatic power_ring_clock_reset(real ratio);
  int unsigned neighbour_resets;
  int unsigned instance_resets;

  set_neighbour_clock(ratio);
  ring_start();
  set_backpressure(10);
  ring.set_delays(1, 4, 0, 40);
  ring_build_world(1'b0);
  ring_build_world(1'b1);
  neighbour_resets = 0;
  instance_resets  = 0;

  for (int round = 0; round < RING_CLOCK_ROUNDS; round++) begin
    int phase;
    int node;
    bit seen;
    int unsigned uid;
    int unsigned length;
    phase = round % 4;

    // Neighbour reset under traffic
    fork
      random_traffic(400, 4'b1111, 8, 40);
      ring_software(1'b0, 2);
      ring_software(1'b1, 2);
      neighbour_noise(8, 20, 600);
      begin
        node = phase < 2 ? 2 : 0;
        repeat ($urandom_range(1500, 300)) @(posedge clk);
        ring_random_inv(1);
        power_reset_point(phase, seen);
        if (!seen) begin
          fail($sformatf("link phase %0d never came for the reset of node %0d", phase, node));
        end else begin
          length = $urandom_range(200, 2);
          $display("INFO %0d resetting ring node %0d for %0d of its cycles in link phase %0d",
                   cycle, ring.origin_of(node), length, phase);
          ring.reset_neighbour(node, length);
          neighbour_resets++;

          // The RESET passes the instance on its way round, behind every SYNC that the instance
          // holds for its drain. Under this traffic a drain can take over 10,000 cycles, so the
          // round trip is allowed 200,000 as in reset_neighbour_links.
          power_wait_neighbour(node, 200000);
          power_ring_reset_status(node);
        end
      end
    join

    // Instance reset with its own commands and model messages in flight
    random_traffic(200, 4'b1111, 8, 40, 0, -1, 0);
    write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, fresh_vmid());
    write_command(1'b1, kt_ref_sync_pkg::OP_INV_ASID, '0, fresh_asid(), fresh_vmid());
    write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
    ring_random_inv(0);
    ring.inject_sync(1, uid);
    ring_random_inv(2);
    power_reset_point((phase + 1) % 4, seen);
    if (!seen) fail($sformatf("link phase %0d never came for the instance reset", (phase + 1) % 4));
    length = chance(50) ? $urandom_range(4, 1) : $urandom_range(20, 1);
    $display("INFO %0d instance reset for %0d cycles in link phase %0d, %0d requests outstanding",
             cycle, length, (phase + 1) % 4, outstanding);
    tb_reset_keep_model(length);
    instance_resets++;
    setup_world(1'b0, CTRL_ENABLE, 64);
    setup_world(1'b1, CTRL_ENABLE, 64);
    wait_unfenced();
  end

  // A last round of software after the final instance reset, then everything drains
  fork
    random_traffic(400, 4'b1111, 8, 40);
    ring_software(1'b0, 2);
    ring_software(1'b1, 2);
  join
  wait_quiet(2000000);
  wait_ring_idle();
  check_changes_covered();
  $display("INFO %0d neighbour resets and %0d instance resets", neighbour_resets, instance_resets);
endtask

// Reset in which rst_n is sampled low at exactly one edge, the next but one after the call
task automatic power_reset_one_edge();
  rst_n_next <= 1'b0;
  reset_register_mirror();
  flush_scoreboard();
  @(posedge clk);
  rst_n_next <= 1'b1;
  @(posedge clk);
endtask

// Sends an INV on ring_out and resets the instance from the first sample of its req by the
// neighbour's synchronizer, whatever the phase of the two clocks. rst_n is sampled low at one
// edge, 2 + delay edges after the first instance edge that follows the sample, which is as late
// as the neighbour's ack can come.
task automatic late_ack_reset_after_sample(int trial, int unsigned delay, output bit done);
  bit seen;
  int unsigned waited;
  done = 1'b0;
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, fresh_vmid());
  power_wait_link(2, 20000, seen);
  if (!seen) begin
    fail($sformatf("trial %0d: the INV never rose on ring_out", trial));
    return;
  end
  waited = 0;
  while (!ring.out_req_sync[0] && waited < 100) begin
    @(posedge clk);
    #1;
    waited++;
  end
  if (!ring.out_req_sync[0]) begin
    fail($sformatf("trial %0d: the neighbour never sampled ring_out req", trial));
    return;
  end
  repeat (delay) @(posedge clk);
  #1;
  $display(
      "INFO %0d trial %0d: one-cycle instance reset %0d cycles after the neighbour sampled req",
      cycle, trial, delay);
  power_reset_one_edge();
  done = 1'b1;
endtask

// The first model node commits to a take on its first synchronized sample of req and raises ack
// three of its cycles later, whether or not req is still high (A = 3). At half the instance's
// frequency that neighbour is inside the RING_SETTLE rule of the testbench. Three trials reset
// the instance as late as the neighbour's ack allows, from its first sample of req, and 24 more
// reset it 0 to 23 cycles after req rises. The instance must never take a late ack for the ack
// of its null or RESET, and its RESET must come back and a sync complete after each trial.
localparam int LATE_ACK_OFFSETS = 24;

task automatic ring_clock_late_ack_inside(real ratio);
  set_neighbour_clock(ratio);
  ring_start();
  setup_world(1'b0, CTRL_ENABLE);
  ring.late_commit = 1'b1;
  ring.take_delay_min = 3;
  ring.take_delay_max = 3;
  for (int trial = 0; trial < 3 + LATE_ACK_OFFSETS; trial++) begin
    if (trial < 3) begin
      bit done;
      late_ack_reset_after_sample(trial, trial, done);
      if (!done) break;
    end else begin
      bit seen;
      write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, fresh_vmid());
      power_wait_link(2, 20000, seen);
      if (!seen) begin
        fail($sformatf("trial %0d: the INV never rose on ring_out", trial));
        break;
      end
      repeat (trial - 3) @(posedge clk);
      $display("INFO %0d instance reset %0d cycles after ring_out req rose", cycle, trial - 3);
      tb_reset_keep_model(1);
    end
    setup_world(1'b0, CTRL_ENABLE);
    wait_unfenced();
    if (ring.instance_fenced) break;
    write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
    expect_sync_done(1'b0, 20000);
    wait_ring_idle();
  end
endtask

// At a quarter of the frequency the same neighbour is outside the rule, which asks for a
// RING_SETTLE of 28 at A = 3. With the reset timed from the neighbour's first sample of req, the
// late ack reaches the instance pins in one of the first three cycles after its settle time, and
// the ring model must report it in every trial. The instance may lose its null or RESET to that
// ack, which is the documented limit, so each trial ends with a reset while ring_out is at rest,
// after which the RESET must come back and a sync complete.
localparam int LATE_ACK_OUTSIDE_TRIALS = 6;

task automatic ring_clock_late_ack_outside(real ratio);
  set_neighbour_clock(ratio);
  ring_start();
  setup_world(1'b0, CTRL_ENABLE);
  ring.late_commit = 1'b1;
  ring.take_delay_min = 3;
  ring.take_delay_max = 3;
  ring.expect_settle_breach = 1'b1;
  for (int trial = 0; trial < LATE_ACK_OUTSIDE_TRIALS; trial++) begin
    bit done;
    int unsigned breaches;
    int unsigned delay;
    int unsigned quiet;
    int unsigned waited;
    delay = trial % 3;
    breaches = ring.settle_breaches;
    late_ack_reset_after_sample(trial, delay, done);
    if (!done) break;
    repeat (40) @(posedge clk);
    if (ring.settle_breaches == breaches) begin
      fail($sformatf(
           "trial %0d: no late ack was reported with the reset %0d cycles after the sample at ratio %0.2f",
           trial,
           delay,
           ratio
           ));
    end
    $display("INFO %0d trial %0d: instance %s after the late ack", cycle, trial,
             ring.instance_fenced ? "still fenced" : "unfenced");

    // Recovery from a reset with ring_out at rest at both ends, so that no ack of ours is late
    quiet  = 0;
    waited = 0;
    while (quiet < 64 && waited < 20000) begin
      @(posedge clk);
      #1;
      waited++;
      if (ring_out_req || ring_out_ack || ring.out_req_sync != '0) quiet = 0;
      else quiet++;
    end
    if (quiet < 64) begin
      fail($sformatf("trial %0d: ring_out never came to rest after the late ack", trial));
      break;
    end
    tb_reset_keep_model(20);
    setup_world(1'b0, CTRL_ENABLE);
    wait_unfenced();
    if (ring.instance_fenced) break;
    write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
    expect_sync_done(1'b0, 20000);
    wait_ring_idle();
  end
  $display("INFO %0d late acks reported in %0d trials", ring.settle_breaches,
           LATE_ACK_OUTSIDE_TRIALS);
endtask

task automatic test_ring_clock_late_ack();
  ring_clock_late_ack_inside(0.5);
endtask

task automatic test_ring_clock_late_ack_outside();
  ring_clock_late_ack_outside(0.25);
endtask

task automatic test_ring_clock_quarter();
  power_ring_clock_reset(0.25);
endtask

task automatic test_ring_clock_triple();
  power_ring_clock_reset(3.0);
endtask

// Q-Channel

task automatic power_qch_start();
  ring_start();
  apb.waits_allowed = 1'b1;
  setup_world(1'b0, CTRL_ENABLE, 64);
  setup_world(1'b1, CTRL_ENABLE, 64);
  for (int world = 0; world < 2; world++) begin
    int stream;
    stream =
        add_stream(world[0], 8'(4 + world), 1'b1, 1'b1, 1'b0, 3'd1, fresh_asid(), fresh_vmid());
    repeat (2) void'(add_region(stream, random_size(), random_size(), 2, LEAF_GOOD, LEAF_GOOD));
  end
  foreach (windows[i])
    client_read(i % PORTS, 4'd0, windows[i].base, 8'd0, {1'b0, windows[i].world, 1'b1},
                windows[i].sid);
  wait_quiet();
endtask

// Waits until QACTIVE has been low for the given number of edges, which the interface's idle
// condition implies
task automatic power_wait_qactive_low(int unsigned edges, int unsigned max_cycles, output bit idle);
  int unsigned low;
  int unsigned waited;
  low = 0;
  waited = 0;
  while (low < edges && waited < max_cycles) begin
    @(posedge clk);
    #1;
    waited++;
    low = qactive ? 0 : low + 1;
  end
  idle = low >= edges;
endtask

task automatic power_hit(int port, bit write);
  window_t window;
  window = windows[$urandom_range(windows.size()-1)];
  void'(queue_request(port, write, random_request(window, 4, write)));
endtask

// A harmless invalidation from a model node, for ring traffic
task automatic power_ring_inv(int node);
  int unsigned uid;
  ring.inject_inv(node, kt_ref_sync_pkg::OP_INV_VMID, 1'b1, '0, '0, fresh_vmid(), '0, uid);
endtask

// Accepted when idle, then every kind of request waits at the closed ports, each alone and then
// together, and completes after the exit
task automatic test_qch_idle_stop();
  bit accepted;
  power_qch_start();
  wait_ring_idle();
  qch_accept_enable(1'b1);

  for (int kind = 0; kind < 11; kind++) begin
    bit [31:0] data;
    qch_request(accepted);
    qch_expect(accepted, 1'b1, $sformatf("idle request before case %0d", kind));
    if (!accepted) begin
      qch_release();
      continue;
    end
    repeat (5) @(posedge clk);
    #1;
    if (qactive) fail("QACTIVE high while stopped with nothing at the inputs");

    fork
      begin
        case (kind)
          0, 1, 2, 3: power_hit(kind, 1'b0);
          4, 5, 6, 7: power_hit(kind - 4, 1'b1);
          8: apb_read(1'b0, kt_ref_pkg::REG_CTRL, data);
          9: power_ring_inv(2);
          default: begin
            for (int port = 0; port < PORTS; port++) begin
              power_hit(port, 1'b0);
              power_hit(port, 1'b1);
            end
            power_ring_inv(2);
            apb_read(1'b1, kt_ref_pkg::REG_ID, data);
          end
        endcase
      end
    join_none
    repeat ($urandom_range(60, 20)) @(posedge clk);
    #1;
    if (!qactive)
      fail($sformatf("QACTIVE low while stopped with a request waiting, case %0d", kind));
    qch_release();
    wait fork;
    wait_quiet();
    wait_ring_idle();
  end
  if (qch_accepts < 11) fail($sformatf("%0d accepts in 11 idle requests", qch_accepts));
endtask

// Raw ring_out_ack alone wakes the stopped instance, and so does ring_in req from neighbours that
// run on their own clock at three times the instance's. The clock controller stops clk after each
// accept and starts it when QACTIVE rises. No ring neighbour raises ack while our req is low, so
// the testbench raises ring_out_ack for two cycles of clk_free, shorter than the controller's
// wake-up delay. The ring node therefore never samples a handshake that the link rules forbid.
task automatic test_qch_wake_ring_ack();
  bit accepted;
  set_neighbour_clock(3.0);
  power_qch_start();
  wait_ring_idle();
  qch_accept_enable(1'b1);
  qcc_wake_delay = 6;

  fork
    qcc_request(accepted);
    begin
      wait (qcc_stopped);
      repeat (3) @(posedge clk_free);
      #3;
      if (qactive) fail("QACTIVE high with the clock stopped and nothing at the inputs");
      ring_out_ack_wake = 1'b1;
      #1;
      if (!qactive) fail("QACTIVE low with the raw ring_out_ack high and the clock stopped");
      repeat (2) @(posedge clk_free);
      if (!qactive) fail("QACTIVE fell while the raw ring_out_ack stayed high");
      ring_out_ack_wake = 1'b0;
      #1;
      if (qactive) fail("QACTIVE stayed high after the raw ring_out_ack fell");
      if (!qcc_stopped) fail("the clock ran while the raw ring_out_ack was high");
    end
  join
  qch_expect(accepted, 1'b1, "idle request before the ring_out ack");
  if (qcc_wakes != 1) fail("the raw ring_out_ack did not wake the clock controller");
  repeat (10) @(posedge clk);
  #1;
  if (!qacceptn || qdeny) fail("the instance is not back in RUN after the wake-up");
  if (qactive) fail("QACTIVE high after the clock restarted with nothing at the inputs");

  // A model message offered on ring_in while clk is stopped, at a random point of the stop
  for (int trial = 0; trial < 8; trial++) begin
    bit request_done;
    request_done = 1'b0;
    fork
      begin
        qcc_request(accepted);
        request_done = 1'b1;
      end
      begin
        wait (qcc_stopped || request_done);
        if (qcc_stopped) begin
          repeat ($urandom_range(60)) @(posedge neighbour_clk);
          if (chance(70)) begin
            power_ring_inv($urandom_range(2));
          end else begin
            int unsigned uid;
            ring.inject_sync($urandom_range(2), uid);
          end
        end
      end
    join
    qch_expect(accepted, 1'b1, $sformatf("idle request of trial %0d", trial));
    wait_ring_idle();
  end
  if (qcc_ring_in_wakes != 8) begin
    fail($sformatf("%0d of 8 stops were ended by ring_in req", qcc_ring_in_wakes));
  end

  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, fresh_vmid());
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
  expect_sync_done(1'b0);
  wait_ring_idle();
endtask

// Neighbours at a quarter of the instance's frequency keep sending while the clock controller
// stops and starts clk, and software and clients work between the stops. Every model message
// must be taken once, in order, and come back to its origin.
task automatic test_qch_stop_ring_traffic();
  bit done;
  int unsigned forwarded_start;
  int unsigned forwarded;
  int unsigned ring_in_wakes;
  set_neighbour_clock(0.25);
  power_qch_start();
  set_backpressure(10);
  ring_build_world(1'b0);
  ring_build_world(1'b1);
  qch_accept_enable(1'b1);
  qcc_stop_max = 3000;
  forwarded_start = ring.forwarded_by_instance[1] + ring.forwarded_by_instance[2];
  done = 1'b0;
  fork
    begin
      neighbour_noise(60, 20, 300);
      done = 1'b1;
    end
    begin
      random_traffic(600, 4'b1111, 8, 40, 0, -1, 600);
      ring_software(1'b0, 2);
      ring_software(1'b1, 2);
    end
    while (!done) begin
      bit accepted;
      repeat ($urandom_range(200, 1)) @(posedge clk);
      qcc_request(accepted);
    end
  join
  wait_quiet(2000000);
  wait_ring_idle();
  $display("INFO under traffic: %0d stops, %0d woken by ring_in req, %0d by other inputs,",
           qcc_stops, qcc_ring_in_wakes, qcc_wakes - qcc_ring_in_wakes);
  $display("INFO %0d restarted by the controller's own limit, %0d cycles stopped",
           qcc_timed_restarts, qcc_stop_cycles);

  // The traffic can keep the instance busy through the whole noise, so the noise goes on with
  // the clients and software quiet and each request waits for QACTIVE to stay low. The gaps are
  // shorter than the controller's own limit, so a stop accepted before the last message is ended
  // by ring_in req.
  ring_in_wakes = qcc_ring_in_wakes;
  done = 1'b0;
  fork
    begin
      neighbour_noise(12, 200, 600);
      done = 1'b1;
    end
    while (!done) begin
      bit accepted;
      bit idle;
      power_wait_qactive_low(8, 4000, idle);
      if (idle && !done) qcc_request(accepted);
    end
  join
  wait_quiet(2000000);
  wait_ring_idle();
  check_changes_covered();
  forwarded = ring.forwarded_by_instance[1] + ring.forwarded_by_instance[2] - forwarded_start;
  $display("INFO in all: %0d stops, %0d woken by ring_in req, %0d by other inputs, %0d restarted",
           qcc_stops, qcc_ring_in_wakes, qcc_wakes - qcc_ring_in_wakes, qcc_timed_restarts);
  $display("INFO by the controller's own limit, %0d cycles stopped, %0d messages forwarded",
           qcc_stop_cycles, forwarded);
  if (qcc_ring_in_wakes == ring_in_wakes)
    fail("no stop of the quiet noise was ended by ring_in req");
endtask

// ACCEPT_ENABLE clear denies, traffic runs while denied, and a reset returns the channel to RUN
// and takes a QREQn held low as a new request
task automatic test_qch_deny_disabled();
  bit accepted;
  bit [31:0] data;
  power_qch_start();
  wait_ring_idle();
  qch_request(accepted);
  qch_expect(accepted, 1'b0, "request at the reset value of ACCEPT_ENABLE");
  for (int port = 0; port < PORTS; port++) begin
    power_hit(port, 1'b0);
    power_hit(port, 1'b1);
  end
  apb_read(1'b0, kt_ref_pkg::REG_QCH_CTRL, data);
  wait_quiet();
  power_ring_inv(1);
  wait_ring_idle();
  if (!qdeny) fail("QDENY fell while QREQn was still low");
  qch_release();

  qch_accept_enable(1'b1);
  qch_accept_enable(1'b0);
  qch_request(accepted);
  qch_expect(accepted, 1'b0, "request after ACCEPT_ENABLE was cleared again");
  qch_release();

  // Reset while stopped, with QREQn held low through it
  qch_accept_enable(1'b1);
  qch_request(accepted);
  qch_expect(accepted, 1'b1, "idle request before the reset");
  reset_enter();
  reset_register_mirror();
  repeat (20) @(posedge clk);
  reset_leave();
  repeat (20) @(posedge clk);
  if (!qdeny || !qacceptn) begin
    fail($sformatf(
         "after reset with QREQn low: QACCEPTn %0d QDENY %0d, expected a deny", qacceptn, qdeny));
  end
  qch_release();
  setup_world(1'b0, CTRL_ENABLE, 64);
  setup_world(1'b1, CTRL_ENABLE, 64);
  wait_unfenced();
  for (int port = 0; port < PORTS; port++) power_hit(port, 1'b0);
  wait_quiet();
  wait_ring_idle();
endtask

// Work in progress denies: a transaction downstream, a walk with its transaction, a walk of a
// prefetch alone, queued commands, and an APB transfer in the answering cycle
task automatic test_qch_deny_busy();
  bit accepted;
  int stream;
  int unsigned waited;
  int unsigned syncs_sent;
  power_qch_start();
  wait_ring_idle();
  qch_accept_enable(1'b1);

  // Transaction downstream
  set_down_latency(300, 300);
  power_hit(1, 1'b0);
  while (qch_client_open[1] == 0) @(posedge clk);
  repeat (20) @(posedge clk);
  qch_request(accepted);
  qch_expect(accepted, 1'b0, "request with a read waiting downstream");
  qch_release();
  wait_quiet();
  set_down_latency(50, 400);

  // Demand walk
  set_table_latency(300, 300);
  stream = add_stream(1'b0, 8'd9, 1'b1, 1'b1, 1'b1, 3'd1, fresh_asid(), fresh_vmid());
  void'(add_region(stream, 1, 1, 1, LEAF_GOOD, LEAF_GOOD));
  void'(add_region(stream, 1, 1, 1, LEAF_GOOD, LEAF_GOOD));
  client_read(2, 4'd3, windows[windows.size()-2].base, 8'd0, 3'b001, 8'd9);
  while (qch_table_open == 0) @(posedge clk);
  qch_request(accepted);
  qch_expect(accepted, 1'b0, "request with a walk out");
  qch_release();
  wait_quiet();

  // A prefetch walk may still be out after its demand read has completed
  apb_write(1'b0, kt_ref_pkg::REG_CTRL, 32'(CTRL_ENABLE | CTRL_PREFETCH));
  client_read(3, 4'd4, windows[windows.size()-1].base, 8'd0, 3'b001, 8'd9);
  waited = 0;
  while (waited < 20000 && !(outstanding == 0 && qch_table_open != 0)) begin
    @(posedge clk);
    waited++;
  end
  if (outstanding == 0 && qch_table_open != 0) begin
    qch_request(accepted);
    qch_expect(accepted, 1'b0, "request with only a prefetch walk out");
    qch_release();
  end else begin
    $display("INFO no prefetch walk outlived its demand read, so that case was not run");
  end
  wait_quiet();
  set_table_latency(50, 400);

  // Commands held behind a stopped ring node
  ring.stop_node(0, 1'b1);
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, fresh_vmid());
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, fresh_vmid());
  write_command(1'b1, kt_ref_sync_pkg::OP_SYNC);
  repeat (50) @(posedge clk);
  qch_request(accepted);
  qch_expect(accepted, 1'b0, "request with commands queued and a ring message waiting");
  qch_release();
  ring.stop_node(0, 1'b0);
  expect_sync_done(1'b1);

  // A sync whose own SYNC is still on the ring. The specification does not say whether an
  // unreturned message of the instance keeps it busy, so only the answer is reported.
  ring.set_drain(1, 600, 600);
  syncs_sent = ring.sent_by_instance[2];
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
  wait_sent(2, syncs_sent + 1);
  repeat (100) @(posedge clk);
  qch_request(accepted);
  $display("INFO request with the instance's SYNC held at a model node: %s",
           accepted ? "accepted" : "denied");
  qch_release();
  ring.set_drain(1, 0, 16);
  expect_sync_done(1'b0);
  wait_ring_idle();

  // APB transfers back to back, so PSEL is high in some answering cycles and low in others
  fork
    for (int i = 0; i < 40; i++) begin
      bit [31:0] data;
      apb_read(i[0], kt_ref_pkg::REG_CTRL, data);
    end
    for (int i = 0; i < 12; i++) begin
      qch_request(accepted);
      repeat ($urandom_range(6)) @(posedge clk);
      qch_release();
    end
  join
  $display("INFO %0d accepts and %0d denies", qch_accepts, qch_denies);
endtask

// A fault record waiting for its write keeps the instance busy (DR-09)
task automatic test_qch_deny_fault_record();
  bit accepted;
  bit [39:0] queue_base;
  power_qch_start();
  wait_ring_idle();
  queue_base = model::alloc_page(1);
  apb_write(1'b0, kt_ref_pkg::REG_FQ_BASE_LO, queue_base[31:0]);
  apb_write(1'b0, kt_ref_pkg::REG_FQ_BASE_HI, 32'(queue_base[39:32]));
  apb_write(1'b0, kt_ref_pkg::REG_FQ_SIZE, 32'd4);
  apb_write(1'b0, kt_ref_pkg::REG_CTRL, 32'(CTRL_ENABLE | CTRL_FAULT_QUEUE));
  qch_accept_enable(1'b1);

  // Stream 200 lies beyond STRTAB_SIZE, so the read gets SLVERR at once and leaves a record
  client_read(0, 4'd1, 41'h0_2000_0000, 8'd0, 3'b001, 8'd200);
  wait_quiet();
  qch_request(accepted);
  qch_expect(accepted, 1'b0, "request with a fault record not yet written");
  qch_release();
endtask

// Requests at every point of a handshake on ring_in and on ring_out. An accept is legal only
// with both links at rest, which the monitor checks (DR-07).
task automatic test_qch_ring_in_flight();
  power_qch_start();
  wait_ring_idle();
  qch_accept_enable(1'b1);
  for (int link = 0; link < 2; link++) begin
    int unsigned accepts;
    int unsigned denies;
    accepts = 0;
    denies  = 0;
    for (int step = 0; step < 48; step++) begin
      bit accepted;
      bit seen;
      int unsigned offset;
      offset = step < 40 ? step : 40 * (step - 39);
      if (link == 0) power_ring_inv(2);
      else write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, fresh_vmid());
      power_wait_link(link == 0 ? 0 : 2, 5000, seen);
      if (!seen) begin
        fail($sformatf("no message on link %0d", link));
        continue;
      end
      repeat (offset) @(posedge clk);
      qch_request(accepted);
      if (accepted) begin
        accepts++;
        repeat ($urandom_range(20)) @(posedge clk);
      end else begin
        denies++;
      end
      qch_release();
      wait_ring_idle();
    end
    $display("INFO %s link: %0d accepts and %0d denies", link == 0 ? "ring_in" : "ring_out",
             accepts, denies);
    if (denies == 0) fail($sformatf("link %0d: no request fell inside a handshake", link));
    if (accepts == 0) fail($sformatf("link %0d: no request came after the handshake", link));
  end
endtask

// A ring request that rises around the accept, or while stopped, keeps QACTIVE high and waits
// until the exit (DR-19)
task automatic test_qch_ring_wake();
  bit accepted;
  power_qch_start();
  wait_ring_idle();
  qch_accept_enable(1'b1);

  // Arrival long after the accept
  qch_request(accepted);
  qch_expect(accepted, 1'b1, "idle request");
  power_ring_inv(2);
  repeat (300) @(posedge clk);
  #1;
  if (!ring_in_req) fail("the model did not offer its message to the stopped instance");
  if (!qactive) fail("QACTIVE low with ring_in req waiting at the stopped instance");
  qch_release();
  wait_ring_idle();

  // The model is released at edge delay, counted from the edge at which QREQn falls, loads its
  // data at the next edge and raises req at the one after. The answer comes at edge 4 and uses
  // the ring levels sampled at edge 2, so a release before edge 0 must be denied and a later
  // one accepted, with the message waiting until the exit.
  for (int delay = -3; delay < 10; delay++) begin
    int unsigned uid;
    ring.hold(1'b1);
    ring.inject_inv(2, kt_ref_sync_pkg::OP_INV_VMID, 1'b0, '0, '0, fresh_vmid(), '0, uid);
    repeat (10) @(posedge clk);
    fork
      begin
        repeat (3 + delay) @(posedge clk);
        #1 ring.hold(1'b0);
      end
      begin
        repeat (3) @(posedge clk);
        qreqn <= 1'b0;
        repeat (5) @(posedge clk);
        #1 accepted = !qacceptn;
        if (qacceptn && !qdeny) fail($sformatf("no answer to the request with delay %0d", delay));
      end
    join
    qch_expect(accepted, delay >= 0, $sformatf(
               "request with ring_in req released %0d cycles after QREQn fell", delay));
    if (accepted) begin
      repeat (40) @(posedge clk);
      #1;
      if (!qactive) fail($sformatf("QACTIVE low 40 cycles after a ring request, delay %0d", delay));
      if (ring_in_ack) fail("ring_in ack raised while stopped");
    end
    qch_release();
    wait_ring_idle();
  end
endtask

// Entry and exit at random times under client traffic, commands, syncs and ring traffic
task automatic test_qch_random();
  longint end_cycle;
  longint ask_until;
  bit done;
  power_qch_start();
  set_backpressure(10);
  ring_build_world(1'b0);
  ring_build_world(1'b1);
  qch_accept_enable(1'b1);
  end_cycle = longint'(cycle) + 50000;
  ask_until = end_cycle + 20000;
  done = 1'b0;
  fork
    begin
      random_traffic(2500, 4'b1111, 8, 40, 0, -1, 600);
      done = 1'b1;
    end
    ring_software(1'b0, 4);
    ring_software(1'b1, 4);
    ring_noise(end_cycle, 1'b0);
    // The ring noise keeps the instance busy until end_cycle, and the traffic may end later
    // still, so we go on asking for a while after both until one request is accepted
    while (longint'(cycle) < end_cycle || !done ||
           (qch_accepts == 0 && longint'(cycle) < ask_until)) begin
      bit accepted;
      if (!done) ask_until = longint'(cycle) + 20000;
      repeat ($urandom_range(300, 1)) @(posedge clk);
      qch_request(accepted);
      repeat (accepted ? $urandom_range(200) : $urandom_range(40)) @(posedge clk);
      qch_release();
    end
  join
  wait_quiet(2000000);
  wait_ring_idle();
  check_changes_covered();
  $display("INFO under traffic: %0d accepts, %0d denies, %0d stopped cycles", qch_accepts,
           qch_denies, qch_stopped_cycles);
  if (qch_denies == 0) fail("no request under traffic was denied");

  // The forwarded SYNCs can keep the instance busy through the whole loop, so the accepts are
  // also asked for once the traffic is over, each after QACTIVE has stayed low
  for (int request = 0; request < 4; request++) begin
    bit accepted;
    bit idle;
    power_wait_qactive_low(8, 20000, idle);
    if (!idle) begin
      fail("QACTIVE stayed high after the traffic");
      break;
    end
    qch_request(accepted);
    qch_expect(accepted, 1'b1, $sformatf("idle request %0d after the traffic", request));
    repeat ($urandom_range(200)) @(posedge clk);
    qch_release();
  end
endtask

// Test mode

// Every gated clock against its unit's idle flag. The flag is taken at the falling edge, while
// the gate latch is open, and the gated clock just after the rising edge that ends that cycle.
logic [kt_pkg::GATED_UNITS-1:0] power_idle_before;
bit power_probe_on = 1'b0;
int unsigned power_idle_cycles[kt_pkg::GATED_UNITS];
int unsigned power_stopped_idle[kt_pkg::GATED_UNITS];
int unsigned power_stopped_busy[kt_pkg::GATED_UNITS];

always @(negedge clk) power_idle_before <= dut.gated_idle;

always @(posedge clk) begin
  #1;
  if (power_probe_on && rst_n) begin
    for (int unit = 0; unit < kt_pkg::GATED_UNITS; unit++) begin
      if (power_idle_before[unit]) power_idle_cycles[unit]++;
      if (!dut.gated_clk[unit] && power_idle_before[unit]) power_stopped_idle[unit]++;
      if (!dut.gated_clk[unit] && !power_idle_before[unit]) power_stopped_busy[unit]++;
    end
  end
end

task automatic power_probe_clear();
  power_idle_cycles  = '{default: 0};
  power_stopped_idle = '{default: 0};
  power_stopped_busy = '{default: 0};
endtask

task automatic power_probe_report(string phase);
  for (int unit = 0; unit < kt_pkg::GATED_UNITS; unit++) begin
    $display("INFO %s: unit %0d idle in %0d cycles, clock stopped in %0d of them and in %0d busy",
             phase, unit, power_idle_cycles[unit], power_stopped_idle[unit],
             power_stopped_busy[unit]);
  end
endtask

// Every CLOCK_GATE bit set. With test_enable low the probe first sees every clock stop while its
// unit is idle. With test_enable high no clock stops at all, traffic in both worlds still
// matches the reference model, and the Q-Channel still accepts when the instance is idle.
task automatic test_gated_test_enable();
  bit accepted;
  ring_start();
  set_backpressure(10);
  set_valid_gaps(10);
  build_mixed_world(1'b0, 1, 5);
  build_mixed_world(1'b1, 1, 5);
  apb_write(1'b0, kt_ref_pkg::REG_CLOCK_GATE, 32'h7f);

  // Functional mode
  power_probe_clear();
  power_probe_on = 1'b1;
  random_traffic(300, 4'b1111, 8, 40);
  wait_quiet();
  repeat (100) @(posedge clk);
  power_probe_on = 1'b0;
  power_probe_report("test_enable low");
  for (int unit = 0; unit < kt_pkg::GATED_UNITS; unit++) begin
    if (power_stopped_idle[unit] == 0) begin
      fail($sformatf("unit %0d: clock never stopped while idle with test_enable low", unit));
    end
  end

  // Test mode, changed while clk is low so that no gate sees it mid-pulse
  @(negedge clk);
  test_enable = 1'b1;
  power_probe_clear();
  power_probe_on = 1'b1;
  random_traffic(1500, 4'b1111, 8, 40);
  wait_quiet();
  repeat (100) @(posedge clk);
  wait_ring_idle();
  qch_accept_enable(1'b1);
  qch_request(accepted);
  qch_expect(accepted, 1'b1, "idle request with test_enable high");
  repeat (10) @(posedge clk);
  qch_release();
  power_probe_on = 1'b0;
  power_probe_report("test_enable high");
  for (int unit = 0; unit < kt_pkg::GATED_UNITS; unit++) begin
    if (power_idle_cycles[unit] < 100) begin
      fail($sformatf(
           "unit %0d idle in only %0d cycles with test_enable high", unit, power_idle_cycles[unit]
           ));
    end
    if (power_stopped_idle[unit] != 0 || power_stopped_busy[unit] != 0) begin
      fail($sformatf(
           "unit %0d: clock stopped in %0d cycles with test_enable high",
           unit,
           power_stopped_idle[unit] + power_stopped_busy[unit]
           ));
    end
  end
  @(negedge clk);
  test_enable = 1'b0;
endtask

`KT_TEST(reset_instance_all)
`KT_TEST(reset_neighbour_links)
`KT_TEST(qch_idle_stop)
`KT_TEST(qch_wake_ring_ack)
`KT_TEST(qch_deny_disabled)
`KT_TEST(qch_deny_busy)
`KT_TEST(qch_deny_fault_record)
`KT_TEST(qch_ring_in_flight)
`KT_TEST(qch_ring_wake)
`KT_TEST(qch_random)
`KT_TEST(gated_test_enable)
`KT_TEST(ring_clock_quarter)
`KT_TEST(ring_clock_late_ack)
`KT_TEST(ring_clock_late_ack_outside)
`KT_TEST(ring_clock_triple)
`KT_TEST(qch_stop_ring_traffic)
