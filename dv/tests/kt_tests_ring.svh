// Ring tests: random invalidations and syncs under traffic, and the ring protocol cases

bit [13:0] ring_next_vmid = 14'h1000;
bit [15:0] ring_next_asid = 16'h8000;

function automatic bit [13:0] fresh_vmid();
  return ring_next_vmid++;
endfunction

function automatic bit [15:0] fresh_asid();
  return ring_next_asid++;
endfunction

function automatic bit [63:0] stream_word(int stream, int word);
  return model::mem_read64(
      kt_ref_pkg::descriptor_addr(streams[stream].world, streams[stream].sid) + 40'(8 * word));
endfunction

// Stage-2 leaf that maps a guest address, and its level
function automatic bit stage2_leaf(bit [27:0] s2root, bit [40:0] gpa, output bit [39:0] entry,
                                   output int level);
  bit [39:0] table_pa;
  bit [63:0] pte;
  table_pa = {s2root[27:2], 2'b00, 12'h0};
  entry = '0;
  level = 0;
  for (int walk_level = 2; walk_level >= 0; walk_level--) begin
    bit [10:0] index;
    index = walk_level == 2 ? gpa[40:30] : 11'(gpa[12+9*walk_level+:9]);
    entry = table_pa + 40'(index) * 8;
    pte   = model::mem_read64(entry);
    if (!pte[0]) return 1'b0;
    if (!kt_ref_pkg::is_pointer(pte)) begin
      level = walk_level;
      return 1'b1;
    end
    table_pa = {pte[37:10], 12'h0};
  end
  return 1'b0;
endfunction

function automatic bit in_region(int window, int index);
  return windows[window].stream == regions[index].stream &&
      windows[window].base >= regions[index].base &&
      windows[window].base < regions[index].base + page_bytes(regions[index].size);
endfunction

// Stage-2 pages behind the windows of a region at a new guest target
// One page size for all of them, because pages of two sizes in one guest range would overlap
function automatic void map_region_guests(int index, bit [40:0] target);
  int unsigned size;
  size = random_size();
  foreach (windows[i]) begin
    if (in_region(i, index)) begin
      map_guest(regions[index].stream, target + (windows[i].base - regions[index].base), size,
                LEAF_GOOD);
    end
  end
endfunction

function automatic bit [40:0] new_target(int index);
  int stream;
  bit [40:0] bytes;
  stream = regions[index].stream;
  bytes  = page_bytes(regions[index].size);
  if (!streams[stream].s2en) return {1'b0, random_pa(regions[index].size)};
  return free_slot(stream, 1'b1) | ({11'h0, 30'($urandom)} & ~(bytes - 1) & 41'h3fff_ffff);
endfunction

// Changes. Each returns the change and a covering command of the smallest useful scope.

typedef struct {
  int change;
  bit world;
  bit [3:0] opcode;
  bit [28:0] page;
  bit [15:0] asid;
  bit [13:0] vmid;
  bit [7:0] sid;
} ring_change_t;

function automatic ring_change_t change_stage1_leaf(int index);
  ring_change_t result;
  stream_t st;
  bit [39:0] entry;
  bit [63:0] pte;
  bit [63:0] word0;
  bit [40:0] target;
  int choice;
  st = streams[regions[index].stream];
  word0 = stream_word(regions[index].stream, 0);
  entry = region_pte(regions[index], regions[index].size);
  pte = model::mem_read64(entry);
  target = new_target(index);
  if (st.s2en) map_region_guests(index, target);

  result.change = kt_ref_sync_pkg::tracker::begin_change(
      kt_ref_sync_pkg::CHANGE_S1_LEAF,
      st.world,
      regions[index].base[40:12],
      word0[45:32],
      word0[31:16],
      pte[5],
      st.s2en,
      st.sid,
      longint'(cycle)
  );
  kt_ref_sync_pkg::tracker::change_word(result.change, entry, {
                                        pte[63:54], 44'(target[40:12]), pte[9:0]});
  regions[index].target = target;
  table_changed(result.change);

  result.world = st.world;
  result.page = regions[index].base[40:12];
  result.asid = word0[31:16];
  result.vmid = word0[45:32];
  result.sid = '0;
  choice = $urandom_range(st.s2en ? 6 : 5);
  case (choice)
    0, 1: result.opcode = kt_ref_sync_pkg::OP_INV_S1_ADDR;
    2: result.opcode = kt_ref_sync_pkg::OP_INV_S1_ADDR_VMID;
    3: result.opcode = kt_ref_sync_pkg::OP_INV_ASID;
    4: result.opcode = kt_ref_sync_pkg::OP_INV_VMID;
    5: result.opcode = chance(70) ? kt_ref_sync_pkg::OP_INV_S1_ADDR : kt_ref_sync_pkg::OP_INV_WORLD;
    default: result.opcode = kt_ref_sync_pkg::OP_INV_S2_ADDR;
  endcase
  return result;
endfunction

function automatic ring_change_t change_stage2_leaf(int index);
  ring_change_t result;
  stream_t st;
  bit [39:0] entry;
  bit [63:0] pte;
  bit [63:0] word0;
  bit [40:0] gpa;
  bit [39:0] pa;
  int level;
  st = streams[regions[index].stream];
  word0 = stream_word(regions[index].stream, 0);
  gpa = regions[index].target;
  foreach (windows[i]) begin
    if (in_region(i, index)) begin
      gpa = regions[index].target + (windows[i].base - regions[index].base);
      break;
    end
  end
  result.change = 0;
  if (!stage2_leaf(st.s2root, gpa, entry, level)) begin
    fail($sformatf("test: no stage-2 leaf for guest address %h", gpa));
    return result;
  end
  pte = model::mem_read64(entry);
  pa = random_pa(level);

  result.change = kt_ref_sync_pkg::tracker::begin_change(
      kt_ref_sync_pkg::CHANGE_S2_LEAF,
      st.world,
      gpa[40:12],
      word0[45:32],
      '0,
      1'b0,
      st.s1en,
      st.sid,
      longint'(cycle)
  );
  kt_ref_sync_pkg::tracker::change_word(result.change, entry, {pte[63:54], 44'(pa[39:12]), pte[9:0]
                                        });
  table_changed(result.change);

  result.world = st.world;
  result.page  = gpa[40:12];
  result.asid  = '0;
  result.vmid  = word0[45:32];
  result.sid   = '0;
  case ($urandom_range(
      4
  ))
    0, 1, 2: result.opcode = kt_ref_sync_pkg::OP_INV_S2_ADDR;
    3: result.opcode = kt_ref_sync_pkg::OP_INV_VMID;
    default: result.opcode = kt_ref_sync_pkg::OP_INV_WORLD;
  endcase
  return result;
endfunction

// New tables under a new context, so the old context's cached entries are never used again and
// only the descriptor needs invalidating
function automatic ring_change_t change_descriptor(int stream);
  ring_change_t result;
  stream_t st;
  bit [39:0] base;
  bit [63:0] word0;
  bit [28:0] s1root;
  bit [27:0] s2root;
  st = streams[stream];
  base = kt_ref_pkg::descriptor_addr(st.world, st.sid);
  word0 = model::mem_read64(base);
  s1root = st.s1root;
  s2root = st.s2root;

  if (st.s1en) begin
    s1root = model::new_s1_root(st.s2en, st.s2root);
    foreach (regions[index]) begin
      if (regions[index].stream == stream) begin
        bit [40:0] target;
        bit [63:0] pte;
        pte = model::mem_read64(region_pte(regions[index], regions[index].size));
        target = new_target(index);
        if (st.s2en) map_region_guests(index, target);
        model::map_s1(s1root, st.s2en, st.s2root, regions[index].base, target, regions[index].size,
                      pte[7:0]);
        regions[index].target = target;
      end
    end
  end else begin
    s2root = model::new_s2_root();
    foreach (regions[index]) begin
      if (regions[index].stream == stream) begin
        model::map_s2(s2root, regions[index].base, random_pa(regions[index].size),
                      regions[index].size, LEAF_GOOD);
      end
    end
  end

  word0[31:16] = fresh_asid();
  word0[45:32] = fresh_vmid();
  result.change = kt_ref_sync_pkg::tracker::begin_change(
      kt_ref_sync_pkg::CHANGE_DESCRIPTOR,
      st.world,
      '0,
      word0[45:32],
      word0[31:16],
      1'b0,
      1'b0,
      st.sid,
      longint'(cycle)
  );
  kt_ref_sync_pkg::tracker::change_word(result.change, base, word0);
  kt_ref_sync_pkg::tracker::change_word(result.change, base + 40'd8, 64'(s1root));
  kt_ref_sync_pkg::tracker::change_word(result.change, base + 40'd16, 64'(s2root));
  streams[stream].s1root = s1root;
  streams[stream].s2root = s2root;
  table_changed(result.change);

  result.world = st.world;
  result.page = '0;
  result.asid = '0;
  result.vmid = '0;
  result.sid = st.sid;
  result.opcode = chance(85) ? kt_ref_sync_pkg::OP_INV_STREAM : kt_ref_sync_pkg::OP_INV_WORLD;
  return result;
endfunction

// One change of a random kind in one world, on a stream that no other pending change uses
function automatic ring_change_t random_change(bit world, ref bit used[int]);
  ring_change_t result;
  int candidates[$];
  int index;
  int kind;
  result.change = 0;
  foreach (regions[i]) begin
    if (streams[regions[i].stream].world == world && !used.exists(
            regions[i].stream
        ) && (streams[regions[i].stream].s1en || streams[regions[i].stream].s2en)) begin
      candidates.push_back(i);
    end
  end
  if (candidates.size() == 0) return result;
  index = candidates[$urandom_range(candidates.size()-1)];
  used[regions[index].stream] = 1'b1;

  kind = $urandom_range(5);
  if (kind == 5) return change_descriptor(regions[index].stream);
  if (streams[regions[index].stream].s1en && (kind < 3 || !streams[regions[index].stream].s2en))
    return change_stage1_leaf(index);
  return change_stage2_leaf(index);
endfunction

// An invalidation of random scope and fields that covers nothing in particular
task automatic random_command(bit world);
  bit [3:0] opcode;
  opcode = 4'($urandom_range(world ? 7 : 8, 1));
  case (opcode)
    kt_ref_sync_pkg::OP_INV_WORLD, kt_ref_sync_pkg::OP_INV_ALL: write_command(world, opcode);
    kt_ref_sync_pkg::OP_INV_STREAM: write_command(world, opcode, '0, '0, '0, 8'($urandom));
    default:
    write_command(world, opcode, 29'($urandom), 16'($urandom), 14'($urandom_range(14'h1100)));
  endcase
endtask

task automatic ring_random_inv(int node);
  bit [3:0] opcode;
  bit world;
  bit [28:0] page;
  bit [15:0] asid;
  bit [13:0] vmid;
  bit [7:0] sid;
  int unsigned uid;
  opcode = 4'($urandom_range(8, 1));
  world = opcode == kt_ref_sync_pkg::OP_INV_ALL ? 1'b0 : 1'($urandom);
  page = opcode inside {4'd1, 4'd2, 4'd3} ? 29'($urandom) : '0;
  asid = opcode inside {4'd1, 4'd4} ? 16'($urandom) : '0;
  vmid = opcode inside {4'd1, 4'd2, 4'd3, 4'd4, 4'd5} ? 14'($urandom_range(14'h1100)) : '0;
  sid = opcode == kt_ref_sync_pkg::OP_INV_STREAM ? 8'($urandom) : '0;
  ring.inject_inv(node, opcode, world, page, asid, vmid, sid, uid);
endtask

// Software of one bank: changes, covering invalidations, noise, and a sync it waits for
task automatic ring_software(bit world, int unsigned rounds);
  for (int round = 0; round < int'(rounds); round++) begin
    bit used[int];
    ring_change_t change;
    bit done;
    repeat ($urandom_range(
        2, 1
    )) begin
      change = random_change(world, used);
      if (change.change == 0) continue;
      if (chance(30)) random_command(world);
      if (world == 1'b0 && chance(5)) change.opcode = kt_ref_sync_pkg::OP_INV_ALL;
      write_command(world, change.opcode, change.page, change.asid, change.vmid, change.sid);
    end
    if (chance(30)) random_command(world);
    write_command(world, kt_ref_sync_pkg::OP_SYNC);
    wait_syncs(world, 200000, done);
    if (!done) begin
      fail($sformatf("bank %0d: sync of round %0d did not complete", world, round));
      return;
    end
    repeat ($urandom_range(1500, 100)) @(posedge clk);
  end
endtask

// Ring traffic of the model nodes, with one neighbour reset part way through
task automatic ring_noise(longint end_cycle, bit reset_one);
  longint reset_at;
  bit reset_done;
  reset_at = longint'(cycle) + (end_cycle - longint'(cycle)) / 3 +
      longint'($urandom_range(int'((end_cycle - longint'(cycle)) / 3)));
  reset_done = !reset_one;
  while (longint'(cycle) < end_cycle) begin
    int unsigned uid;
    repeat ($urandom_range(800, 100)) @(posedge clk);
    if (chance(60)) ring_random_inv($urandom_range(2));
    else ring.inject_sync($urandom_range(2), uid);
    if (!reset_done && longint'(cycle) >= reset_at) begin
      ring.reset_neighbour($urandom_range(2), $urandom_range(300, 5));
      reset_done = 1'b1;
    end
  end
endtask

task automatic wait_unfenced(int unsigned max_cycles = 20000);
  int unsigned waited;
  waited = 0;
  while (ring.instance_fenced && waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
  if (ring.instance_fenced) fail("the instance's RESET did not come back");
endtask

task automatic wait_ring_idle(int unsigned max_cycles = 200000);
  bit idle;
  ring.wait_idle(max_cycles, idle);
  if (!idle) begin
    fail($sformatf("ring did not drain, %0d model messages not returned", ring.pending_own()));
  end
endtask

task automatic check_changes_covered();
  foreach (kt_ref_sync_pkg::changes[id]) begin
    if (kt_ref_sync_pkg::changes[id].covered < 0) begin
      fail($sformatf("table change %0d was never covered by an invalidation and sync", id));
    end
  end
endtask

// Streams of every stage combination with the same stream IDs in both worlds
task automatic ring_build_world(bit world);
  setup_world(world, CTRL_ENABLE | CTRL_PREFETCH, 64);
  for (int combination = 1; combination < 4; combination++) begin
    for (int copy = 0; copy < 2; copy++) begin
      int stream;
      stream = add_stream(
          world,
          8'(10 * combination + copy),
          combination[0],
          combination[1],
          chance(
              50
          ),
          3'($urandom_range(
              3, 1
          )),
          fresh_asid(),
          fresh_vmid()
      );
      repeat (3) begin
        void'(add_region(
            stream,
            random_size(),
            random_size(),
            $urandom_range(
                3, 1
            ),
            LEAF_GOOD | (chance(
                30
            ) ? PTE_X : 8'h0),
            LEAF_GOOD
        ));
      end
    end
  end
  void'(add_region(
      add_stream(
          world, 8'd40, 1'b0, 1'b0, 1'b0, 3'd1, '0, fresh_vmid()
      ),
      0,
      0,
      2,
      LEAF_GOOD,
      LEAF_GOOD
  ));
endtask

task automatic ring_start();
  start_test();
  wait_unfenced();
endtask

// Random test: traffic on every port in both worlds while software changes tables, invalidates
// and syncs in both banks, the model nodes send their own messages and one of them is reset
task automatic test_rand_inv_sync();
  longint end_cycle;
  ring_start();
  set_backpressure(10);
  set_valid_gaps(10);
  ring_build_world(1'b0);
  ring_build_world(1'b1);
  end_cycle = longint'(cycle) + 60000;
  fork
    random_traffic(6000, 4'b1111, 8, 40);
    ring_software(1'b0, 12);
    ring_software(1'b1, 12);
    ring_noise(end_cycle, 1'b1);
  join
  wait_quiet(2000000);
  wait_ring_idle();
  check_changes_covered();
endtask

// Directed ring cases

task automatic wait_sent(int kind, int unsigned count, int unsigned max_cycles = 20000);
  int unsigned waited;
  waited = 0;
  while (ring.sent_by_instance[kind] < count && waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
  if (ring.sent_by_instance[kind] < count) begin
    fail($sformatf(
         "instance sent %0d messages of kind %0d, expected %0d",
         ring.sent_by_instance[kind],
         kind,
         count
         ));
  end
endtask

// Waits for ring_out req (0) or ring_in ack (1) to rise
task automatic wait_ring_signal(int which, string what, int unsigned max_cycles = 5000);
  int unsigned waited;
  waited = 0;
  while ((which == 0 ? ring_out_req : ring_in_ack) !== 1'b1 && waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
  if ((which == 0 ? ring_out_req : ring_in_ack) !== 1'b1) fail($sformatf("%s did not rise", what));
endtask

task automatic expect_sync_done(bit world, int unsigned max_cycles = 100000);
  bit done;
  wait_syncs(world, max_cycles, done);
  if (!done) fail($sformatf("bank %0d: sync did not complete", world));
endtask

task automatic reset_instance_keep_ring(bit [1:0] worlds, int unsigned size = 256);
  tb_reset_keep_model();
  for (int world = 0; world < 2; world++) begin
    if (worlds[world]) setup_world(world[0], CTRL_ENABLE, size);
  end
endtask

// Case 1: the instance is reset with its INV offered on ring_out, the model takes the INV after
// the reset and returns it ahead of the new RESET
task automatic test_ring_own_inv_reset();
  int unsigned sent;
  ring_start();
  setup_world(1'b0, CTRL_ENABLE);
  ring.take_delay_max = 0;
  ring.set_sync_stages(6, 2);
  ring.stop_node(0, 1'b1);
  sent = ring.sent_by_instance[1];
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, 14'h123);
  wait_ring_signal(0, "ring_out req for the INV");

  reset_enter();
  ring.stop_node(0, 1'b0);
  reset_register_mirror();
  repeat (20) @(posedge clk);
  reset_leave();
  setup_world(1'b0, CTRL_ENABLE);
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, 14'h124);
  if (ring.sent_by_instance[1] != sent + 1)
    fail("the model did not take the old INV after the reset");
  ring.set_sync_stages(2, 2);

  // With the new INV held at the last node, the instance may hold only four messages unreturned
  wait_unfenced();
  wait_sent(1, sent + 2);
  ring.stop_node(2, 1'b1);
  for (int i = 0; i < 4; i++) begin
    write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, 14'(14'h130 + i));
  end
  repeat (1500) @(posedge clk);
  if (ring.sent_by_instance[1] != sent + 5) begin
    fail($sformatf(
         "instance sent %0d INVs with four unreturned, expected 3 more",
         ring.sent_by_instance[1] - sent - 2
         ));
  end
  ring.stop_node(2, 1'b0);
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
  expect_sync_done(1'b0);
  wait_sent(1, sent + 6);
  wait_ring_idle();
endtask

// Case 2 (DR-20): the old SYNC is held at the first node while the instance is reset, and the
// new sync reuses its number
task automatic test_dr20_early_sync();
  int stream;
  int index;
  ring_change_t change;
  bit [31:0] count;
  longint start;
  ring_start();
  setup_world(1'b0, CTRL_ENABLE);
  stream = add_stream(1'b0, 8'd1, 1'b1, 1'b0, 1'b0, 3'd1, 16'h0011, 14'h0021);
  index  = add_region(stream, 0, 0, 1, LEAF_GOOD, LEAF_GOOD);
  void'(add_region(stream, 0, 0, 1, LEAF_GOOD, LEAF_GOOD));
  client_read(0, 4'd1, windows[0].base, 8'd0, 3'b001, 8'd1);
  wait_quiet();

  ring.set_drain(0, 3000, 3000);
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_S1_ADDR, windows[1].base[40:12], 16'h0011, 14'h0021);
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
  wait_sent(2, 1);
  repeat (50) @(posedge clk);

  reset_instance_keep_ring(2'b01);
  ring.set_drain(0, 0, 16);
  change = change_stage1_leaf(index);
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_S1_ADDR, change.page, change.asid, change.vmid);
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);

  // The sync may complete only once its own SYNC has come back
  start = longint'(cycle);
  count = 0;
  while (count == 0 && longint'(cycle) - start < 20000) begin
    read_sync_count(1'b0, count);
    if (count != 0 && ring.syncs_returned == 0) begin
      fail("sync completed before the new SYNC came back");
    end
    repeat (10) @(posedge clk);
  end
  if (count == 0) fail("sync did not complete");
  for (int port = 0; port < PORTS; port++) begin
    client_read(port, 4'd2, windows[0].base, 8'd0, 3'b001, 8'd1);
  end
  wait_quiet();
  wait_ring_idle();
endtask

// Case 3: the instance is reset after raising ring_in ack for its RESET and before the model
// has seen the ack, so the model still offers the old RESET
task automatic test_ring_receiver_reset();
  int unsigned sent;
  start_test();
  setup_world(1'b0, CTRL_ENABLE);
  ring.take_delay_max = 0;
  ring.set_sync_stages(2, 8);
  ring.lose_ack_in_reset = 1'b1;
  ring.stop_node(2, 1'b1);
  wait_sent(3, 1);
  sent = ring.sent_by_instance[1];
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, 14'h0321);
  repeat (200) @(posedge clk);
  if (ring.sent_by_instance[1] != sent) fail("instance sent an INV before its RESET returned");

  ring.stop_node(2, 1'b0);
  wait_ring_signal(1, "ring_in ack for the RESET");
  for (int i = 0; i < 4 && !ring_out_req; i++) @(posedge clk);
  $display("INFO ring_out req %0d when the second reset starts", ring_out_req);
  reset_enter();
  if (ring.returned_to_instance[3] != 0) fail("the model saw the ack before the reset");
  reset_register_mirror();
  ring.stop_node(1, 1'b1);
  repeat (20) @(posedge clk);
  reset_leave();
  ring.lose_ack_in_reset = 1'b0;
  ring.set_sync_stages(2, 2);
  setup_world(1'b0, CTRL_ENABLE);
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, 14'h0322);

  // The model's fence check fails any INV sent before the new RESET returns
  repeat (1500) @(posedge clk);
  if (!ring.instance_fenced) fail("the old RESET ended the fence");
  ring.stop_node(1, 1'b0);
  wait_unfenced();
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
  expect_sync_done(1'b0);
  wait_ring_idle();
endtask

// A neighbour is reset while the instance's SYNC is held there
task automatic test_ring_neighbour_reset_sync();
  bit [31:0] status;
  bit [31:0] count;
  ring_start();
  setup_world(1'b0, CTRL_ENABLE);
  ring.set_drain(1, 2000, 2000);
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, 14'h0444);
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
  wait_sent(2, 1);
  repeat (300) @(posedge clk);
  ring.reset_neighbour(1, 100);
  ring.set_drain(1, 0, 16);
  expect_sync_done(1'b0);
  read_sync_count(1'b0, count);
  if (count != 1) fail($sformatf("SYNC_COUNT %0d after one sync", count));
  if (ring.sent_by_instance[2] < 2) fail("instance did not send its SYNC again");
  for (int world = 0; world < 2; world++) begin
    apb_read(world[0], kt_ref_pkg::REG_STATUS, status);
    if (!status[0])
      fail($sformatf("bank %0d: STATUS.RING_RESET is clear after a neighbour's RESET", world));
  end
  apb_write(1'b1, kt_ref_pkg::REG_STATUS, 32'h1);
  apb_read(1'b0, kt_ref_pkg::REG_STATUS, status);
  apb_read(1'b1, kt_ref_pkg::REG_STATUS, status);
  wait_ring_idle();
endtask

// The instance is reset with its own and the model's messages on the ring and in its buffer
task automatic test_ring_reset_outstanding();
  int unsigned uids[$];
  int unsigned uid;
  int stream;
  ring_start();
  setup_world(1'b0, CTRL_ENABLE);
  setup_world(1'b1, CTRL_ENABLE);
  stream = add_stream(1'b0, 8'd2, 1'b1, 1'b1, 1'b0, 3'd1, 16'h0022, 14'h0022);
  void'(add_region(stream, 0, 0, 4, LEAF_GOOD, LEAF_GOOD));
  ring.set_drain(2, 1500, 1500);

  ring.inject_inv(0, kt_ref_sync_pkg::OP_INV_VMID, 1'b0, '0, '0, 14'h0555, '0, uid);
  uids.push_back(uid);
  ring.inject_sync(0, uid);
  uids.push_back(uid);
  ring.inject_sync(1, uid);
  uids.push_back(uid);
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, 14'h0556);
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
  write_command(1'b1, kt_ref_sync_pkg::OP_INV_WORLD);
  write_command(1'b1, kt_ref_sync_pkg::OP_SYNC);
  random_traffic(200, 4'b1111, 4, 40, 0, -1, 20);
  wait_sent(2, 2);
  repeat (1700) @(posedge clk);

  reset_instance_keep_ring(2'b11);
  ring.set_drain(2, 0, 16);
  wait_unfenced();
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
  write_command(1'b1, kt_ref_sync_pkg::OP_SYNC);
  expect_sync_done(1'b0);
  expect_sync_done(1'b1);
  foreach (uids[i]) begin
    bit done;
    ring.wait_returned(uids[i], 50000, done);
    if (!done) fail($sformatf("model message %0d did not return after the instance's reset", i));
  end
  wait_ring_idle();
endtask

// The instance is reset twice in mid-traffic while the model keeps its state and traffic
task automatic test_ring_instance_reset();
  ring_start();
  set_backpressure(10);
  ring_build_world(1'b0);
  ring_build_world(1'b1);
  for (int round = 0; round < 2; round++) begin
    int unsigned uid;
    fork
      random_traffic(800, 4'b1111, 8, 40);
      ring_software(1'b0, 3);
      ring_software(1'b1, 3);
    join
    random_traffic(300, 4'b1111, 8, 40, 0, -1, 0);
    ring_random_inv(0);
    ring.inject_sync(1, uid);
    ring_random_inv(2);
    repeat ($urandom_range(2000, 100)) @(posedge clk);
    $display("INFO instance reset in round %0d at cycle %0d with %0d requests outstanding", round,
             cycle, outstanding);
    reset_instance_keep_ring(2'b11, 64);
    wait_unfenced();
    random_traffic(300, 4'b1111, 8, 40);
    ring_software(1'b0, 1);
    ring_software(1'b1, 1);
  end
  wait_quiet(2000000);
  wait_ring_idle();
  check_changes_covered();
endtask

// Two RESETs reach the instance while its SYNC is out and its forwarding buffer is busy, so the
// SYNC takes a new number at each RESET before it is sent again, and the first of them is never
// used. The first model node holds the old SYNC and then stops taking from ring_out.
task automatic wait_forwards_due(int unsigned count);
  int unsigned waited;
  waited = 0;
  while (ring.expected_forward.size() < count && waited < 3000) begin
    @(posedge clk);
    waited++;
  end
  if (ring.expected_forward.size() < count) begin
    fail($sformatf(
         "instance took %0d messages to forward, expected %0d", ring.expected_forward.size(), count
         ));
  end
endtask

task automatic test_ring_reset_seq_skip();
  int unsigned syncs;
  int unsigned forwards;
  bit [7:0] first_number;
  ring_start();
  setup_world(1'b0, CTRL_ENABLE);
  ring.stop_node(1, 1'b1);
  syncs = ring.sent_by_instance[2];
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
  wait_sent(2, syncs + 1);
  first_number = ring.last_from_instance.seq;
  ring.stop_node(0, 1'b1);
  repeat (20) @(posedge clk);

  // A model INV waits on ring_out, then each RESET of the last node stays in the buffer
  forwards = ring.expected_forward.size();
  ring_random_inv(2);
  wait_forwards_due(forwards + 1);
  ring.reset_neighbour(2, 20);
  wait_forwards_due(forwards + 2);
  ring.reset_neighbour(2, 20);
  wait_forwards_due(forwards + 3);
  repeat (100) @(posedge clk);
  if (ring.sent_by_instance[2] != syncs + 1) fail("instance sent its SYNC again too early");

  ring.stop_node(0, 1'b0);
  ring.stop_node(1, 1'b0);
  wait_sent(2, syncs + 2);
  if (ring.last_from_instance.kind != 2'd2 || ring.last_from_instance.seq != first_number + 8'd2)
  begin
    fail($sformatf(
         "SYNC sent again with number %0d, expected %0d after two RESETs",
         ring.last_from_instance.seq,
         first_number + 8'd2
         ));
  end
  expect_sync_done(1'b0);
  wait_ring_idle();
endtask

// The invalidation tests are included after this file, so their page type is declared ahead
typedef struct inv_page_t;

localparam int RING_FLUSH_ARRIVALS = 8;
localparam int RING_FLUSH_OFFSETS = 24;

// Ring INVs of other origins seen leaving on ring_out, as number and origin
bit [9:0] ring_flush_forwarded[$];
logic ring_flush_req_last = 1'b0;

always @(posedge clk) begin
  if (rst_n && ring_out_req && !ring_flush_req_last && ring_out_data[1:0] == 2'd1 &&
      ring_out_data[3:2] != node_id) begin
    ring_flush_forwarded.push_back(ring_out_data[11:2]);
  end
  ring_flush_req_last <= rst_n && ring_out_req;
end

function automatic bit same_messages(bit [9:0] seen[$], bit [9:0] expected[$]);
  if (seen.size() != expected.size()) return 1'b0;
  foreach (seen[i]) if (seen[i] != expected[i]) return 1'b0;
  return 1'b1;
endfunction

// World flushes of both banks are written while the last model node offers ring INVs back to
// back. The write moves one cycle per trial against the first offer, so some flush applies in
// the cycle an arrival is offered and the arrival must wait a cycle. One arrival covers a page
// of the other world, so a lost or repeated arrival shows in the reads as well as on ring_out.
task automatic test_ring_flush_arrival();
  directed_stream_t streams_by_world[2];
  inv_page_t kept[2];
  int unsigned forwarded_before;

  inv_begin();
  set_table_latency(5, 15);
  set_down_latency(5, 15);
  ring.set_delays(1, 1, 0, 4);
  ring.take_delay_max = 0;
  streams_by_world[0] = directed_stream(1'b0, 8'd12, 1'b1, 1'b1, 16'd12, 14'd12);
  streams_by_world[1] = directed_stream(1'b1, 8'd12, 1'b1, 1'b1, 16'd12, 14'd12);
  kept[0] = inv_map(streams_by_world[0]);
  kept[1] = inv_map(streams_by_world[1]);
  ring_flush_forwarded.delete();
  forwarded_before = ring.forwarded_by_instance[1];

  for (int trial = 0; trial < 2 * RING_FLUSH_OFFSETS; trial++) begin
    bit world;
    int offset;
    inv_page_t flushed;
    inv_page_t covered;
    bit [9:0] expected[$];
    int unsigned uids[$];
    int unsigned ticket;
    int unsigned reads_before;
    world   = trial[0];
    offset  = trial / 2;

    // Entries to flush, to invalidate from the ring and to keep
    flushed = inv_map(streams_by_world[world]);
    covered = inv_map(streams_by_world[!world]);
    void'(inv_read(0, 4'd1, flushed));
    void'(inv_read(1, 4'd1, covered));
    void'(inv_read(2, 4'd1, kept[!world]));
    wait_quiet();
    flushed = inv_remap(flushed);
    covered = inv_remap(covered);

    // Arrivals, all queued at the last model node
    for (int index = 0; index < RING_FLUSH_ARRIVALS; index++) begin
      int unsigned uid;
      expected.push_back({ring.next_seq[2], ring.origin_of(2)});
      if (index == RING_FLUSH_ARRIVALS / 2) begin
        ring.inject_inv(2, kt_ref_sync_pkg::OP_INV_S1_ADDR, !world, inv_page_number(covered.va),
                        16'd12, 14'd12, 8'h0, uid);
      end else begin
        ring.inject_inv(2, kt_ref_sync_pkg::OP_INV_S1_ADDR, 1'($urandom),
                        29'h1F00_0000 | 29'(trial * RING_FLUSH_ARRIVALS + index), 16'hFFFF,
                        14'h3FFF, 8'h0, uid);
      end
      uids.push_back(uid);
    end

    // Flush write at the chosen offset from the first offer
    while (ring_in_req !== 1'b1) @(posedge clk);
    repeat (offset) @(posedge clk);
    ticket = inv_post_op(world, kt_ref_sync_pkg::OP_INV_WORLD);
    inv_collect(ticket);

    foreach (uids[index]) begin
      bit done;
      ring.wait_returned(uids[index], 20000, done);
      directed_check(
          done, $sformatf(
          "ring_flush_arrival: trial %0d, arrival %0d did not come back to its origin", trial, index
          ));
    end
    directed_check(same_messages(ring_flush_forwarded, expected), $sformatf(
                   "ring_flush_arrival: trial %0d forwarded %p, expected %p",
                   trial,
                   ring_flush_forwarded,
                   expected
                   ));
    ring_flush_forwarded.delete();
    inv_sync(world);

    // The other world keeps its entry without a walk
    reads_before = table_reads_world[!world];
    void'(inv_read(2, 4'd2, kept[!world], 12'h100));
    void'(inv_read(3, 4'd2, kept[!world], 12'h100));
    wait_quiet();
    directed_check(table_reads_world[!world] == reads_before, $sformatf(
                   "ring_flush_arrival: trial %0d, %0d table reads of world %0d for a kept page",
                   trial,
                   table_reads_world[!world] - reads_before,
                   !world
                   ));

    // The flushed page and the page named by the arrival walk to their new mappings
    reads_before = table_reads_world[world];
    void'(inv_read(0, 4'd3, flushed, 12'h080));
    wait_quiet();
    directed_check(
        table_reads_world[world] > reads_before, $sformatf(
        "ring_flush_arrival: trial %0d, flushed page of world %0d did not walk", trial, world));
    reads_before = table_reads_world[!world];
    void'(inv_read(1, 4'd3, covered, 12'h080));
    wait_quiet();
    directed_check(table_reads_world[!world] > reads_before, $sformatf(
                   "ring_flush_arrival: trial %0d, page of the arrival did not walk", trial));
  end

  directed_check(
      ring.forwarded_by_instance[1] - forwarded_before == 2 * RING_FLUSH_OFFSETS * RING_FLUSH_ARRIVALS,
      $sformatf(
      "ring_flush_arrival: %0d INVs forwarded, expected %0d",
      ring.forwarded_by_instance[1] - forwarded_before,
      2 * RING_FLUSH_OFFSETS * RING_FLUSH_ARRIVALS
      ));
  inv_sync(1'b0);
  inv_sync(1'b1);
  wait_ring_idle();
endtask

// Local progress under a saturated ring

// Messages of other origins that the instance takes from ring_in, counted as its ack rises. An
// offer with the phase of the last one is a repeat, which it acknowledges and drops.
int unsigned ring_taken = 0;
logic ring_taken_ack_last = 1'b0;
logic ring_taken_phase = 1'b0;

always @(posedge clk) begin
  kt_pkg::ring_msg_t offer;
  offer = kt_pkg::ring_msg_t'(ring_in_data);
  if (rst_n && ring_in_ack && !ring_taken_ack_last) begin
    if (offer.phase != ring_taken_phase && offer.msg_type != kt_pkg::RING_NULL &&
        offer.origin != node_id) begin
      ring_taken++;
    end
    ring_taken_phase <= offer.phase;
  end
  ring_taken_ack_last <= rst_n && ring_in_ack;
end

// Own INVs and SYNCs of the instance at their first rise of ring_out req, as cycle, kind and the
// count of messages it had taken by then
typedef struct {
  longint      left;
  bit [1:0]    kind;
  bit [7:0]    seq;
  int unsigned taken;
} ring_departure_t;

ring_departure_t ring_departures[$];
logic ring_departure_req_last = 1'b0;

always @(posedge clk) begin
  if (rst_n && ring_out_req && !ring_departure_req_last && ring_out_data[3:2] == node_id &&
      ring_out_data[1:0] inside {2'd1, 2'd2}) begin
    ring_departures.push_back('{left: longint'(cycle), kind: ring_out_data[1:0],
                              seq: ring_out_data[11:4], taken: ring_taken});
  end
  ring_departure_req_last <= rst_n && ring_out_req;
end

// The last model node keeps a message of its own ready for the instance and every model node
// forwards at once. In the first phase the first node also acknowledges at once. In the second
// it acknowledges 4 to 8 of its cycles late, as a busy neighbour would, so that arrivals come
// faster than the instance can pass them on and its buffer stays full. Software writes INVs and
// SYNCs to the secure bank one at a time. Each wait runs from the end of its CMD_OP write until
// its req rises on ring_out and is counted in messages of other origins that the instance took
// meanwhile. The bound, in those messages, comes from +ring_progress_bound, and the test fails
// without it.
localparam int RING_PROGRESS_COMMANDS = 12;
localparam longint RING_PROGRESS_LIMIT = 40000;

// Returns the worst wait of the phase, and how many waits passed the bound
task automatic ring_progress_phase(string label, bit bound_given, int unsigned bound,
                                   output longint worst, output int unsigned late);
  longint total;
  longint worst_cycles;
  int unsigned measured;
  worst = 0;
  late = 0;
  total = 0;
  measured = 0;
  worst_cycles = 0;
  for (int index = 0; index < RING_PROGRESS_COMMANDS; index++) begin
    bit sync;
    longint written;
    longint waited;
    int unsigned taken_before;
    int unsigned forwarded;
    sync = index % 3 == 2;
    ring_departures.delete();
    if (sync) write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
    else write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, fresh_vmid());
    written = longint'(cycle);
    taken_before = ring_taken;
    while (ring_departures.size() == 0 && longint'(cycle) - written < RING_PROGRESS_LIMIT) begin
      @(posedge clk);
    end
    if (ring_departures.size() == 0) begin
      waited = RING_PROGRESS_LIMIT;
      forwarded = ring_taken - taken_before;
      fail($sformatf(
           "%s: local %s written at cycle %0d did not leave within %0d cycles",
           label,
           sync ? "SYNC" : "INV",
           written,
           RING_PROGRESS_LIMIT
           ));
    end else begin
      waited = ring_departures[0].left - written;
      forwarded = ring_departures[0].taken - taken_before;
      if (ring_departures[0].kind != (sync ? 2'd2 : 2'd1)) begin
        fail($sformatf(
             "%s: local command %0d left as kind %0d", label, index, ring_departures[0].kind));
      end
    end
    $display("INFO %s: local %s %0d written at cycle %0d waited %0d cycles and %0d messages",
             label, sync ? "SYNC" : "INV", index, written, waited, forwarded);
    if (bound_given && forwarded > bound) late++;
    if (longint'(forwarded) > worst) worst = longint'(forwarded);
    if (waited > worst_cycles) worst_cycles = waited;
    total += waited;
    measured++;

    // A message that never left has been waiting behind the whole phase
    if (ring_departures.size() == 0) break;
    repeat ($urandom_range(200, 20)) @(posedge clk);
  end
  $display("MEASURE ring_local_progress_%s_worst_wait %0d messages bound %s", label, worst,
           bound_given ? $sformatf("%0d", bound) : "not given");
  $display("INFO %s: worst wait %0d cycles", label, worst_cycles);
  $display("INFO %s: mean wait %0d cycles over %0d local messages", label,
           total / longint'(measured), measured);
endtask

task automatic test_ring_local_progress();
  int unsigned bound;
  bit bound_given;
  longint worst[2];
  int unsigned late[2];
  real ratio;
  bound_given = $value$plusargs("ring_progress_bound=%d", bound);
  if ($value$plusargs("neighbour_ratio=%f", ratio)) set_neighbour_clock(ratio);
  ring_start();
  setup_world(1'b0, CTRL_ENABLE);
  ring.set_delays(0, 0, 0, 0);
  ring.take_delay_min = 0;
  ring.take_delay_max = 0;
  ring.flood = 1'b1;
  repeat (500) @(posedge clk);
  ring_progress_phase("fast", bound_given, bound, worst[0], late[0]);

  ring.take_delay_min = 4;
  ring.take_delay_max = 8;
  repeat (500) @(posedge clk);
  ring_progress_phase("busy", bound_given, bound, worst[1], late[1]);

  if (!bound_given) fail("no +ring_progress_bound given, so the measured waits are unchecked");
  else if (late[0] + late[1] != 0)
    fail($sformatf("%0d local messages waited for more than %0d messages", late[0] + late[1], bound
         ));

  // The ring drains, every message comes back and every sync completes
  ring.flood = 1'b0;
  ring.take_delay_min = 0;
  ring.take_delay_max = 3;
  expect_sync_done(1'b0);
  wait_ring_idle();
endtask

`KT_TEST(rand_inv_sync)
`KT_TEST(ring_own_inv_reset)
`KT_TEST(dr20_early_sync)
`KT_TEST(ring_receiver_reset)
`KT_TEST(ring_neighbour_reset_sync)
`KT_TEST(ring_reset_outstanding)
`KT_TEST(ring_instance_reset)
`KT_TEST(ring_reset_seq_skip)
`KT_TEST(ring_flush_arrival)
`KT_TEST(ring_local_progress)

// Turns asked of the instance

// Every model node follows the turn rule and keeps up to two messages waiting while software
// writes commands to both banks back to back. The slow forwarding keeps the model queues busy,
// so a node with a waiting message keeps taking arrivals until it becomes hungry.
localparam int RING_HUNGRY_MESSAGES = 24;
localparam int RING_HUNGRY_COMMANDS = 48;

int unsigned ring_hungry_uids[$];

task automatic ring_hungry_messages(int node);
  for (int index = 0; index < RING_HUNGRY_MESSAGES; index++) begin
    int unsigned uid;
    while (ring.waiting[node].size() >= 2) @(posedge clk);
    if (index % 4 == 3) begin
      ring.inject_sync(node, uid);
    end else begin
      ring.inject_inv(node, kt_ref_sync_pkg::OP_INV_VMID, 1'($urandom), '0, '0, 14'($urandom_range(
                      14'h1100)), '0, uid);
    end
    ring_hungry_uids.push_back(uid);
  end
endtask

task automatic ring_hungry_software(bit world);
  for (int index = 0; index < RING_HUNGRY_COMMANDS; index++) begin
    if (index % 4 == 3) write_command(world, kt_ref_sync_pkg::OP_SYNC);
    else random_command(world);
  end
endtask

task automatic test_ring_model_hungry();
  int unsigned hungry_turns;
  int unsigned worst;
  ring_start();
  setup_world(1'b0, CTRL_ENABLE);
  setup_world(1'b1, CTRL_ENABLE);
  ring.set_delays(16, 32, 0, 16);
  ring.turn_rule = 1'b1;
  ring_hungry_uids.delete();
  fork
    ring_hungry_messages(0);
    ring_hungry_messages(1);
    ring_hungry_messages(2);
    ring_hungry_software(1'b0);
    ring_hungry_software(1'b1);
  join

  // Every command of both sides completes
  expect_sync_done(1'b0);
  expect_sync_done(1'b1);
  foreach (ring_hungry_uids[i]) begin
    bit done;
    ring.wait_returned(ring_hungry_uids[i], 50000, done);
    if (!done) fail($sformatf("model message %0d did not return", i));
  end
  wait_ring_idle();

  // The model checks each entry against the bound, so here we only show that turns were asked
  hungry_turns = 0;
  worst = 0;
  for (int node = 0; node < 3; node++) begin
    $display("INFO model node %0d became hungry %0d times and waited at most %0d messages",
             ring.origin_of(node), ring.hungry_turns[node], ring.worst_turn_wait[node]);
    hungry_turns += ring.hungry_turns[node];
    if (ring.worst_turn_wait[node] > worst) worst = ring.worst_turn_wait[node];
  end
  $display("MEASURE ring_model_hungry_worst_wait %0d messages bound %0d", worst, ring.TURN_BOUND);
  $display("INFO instance took %0d messages that carried a model node's turn bit",
           ring.turns_asked_of_instance);
  if (hungry_turns == 0) fail("no model node became hungry");
  if (ring.turns_asked_of_instance == 0) fail("instance took no message with a model turn bit");
endtask

// An own RESET of an older generation

function automatic bit ring_holds_own_reset(int node);
  foreach (ring.queue[node][i]) begin
    if (ring.queue[node][i].message.kind == 2'd3 && ring.queue[node][i].message.origin == node_id)
      return 1'b1;
  end
  return 1'b0;
endfunction

task automatic wait_own_reset_held(int node, string what);
  int unsigned waited;
  waited = 0;
  while (!ring_holds_own_reset(
      node
  ) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (!ring_holds_own_reset(node)) fail($sformatf("%s did not reach model node %0d", what, node));
endtask

// The instance is reset twice in a row. The last model node stops with the RESET of the first
// reset, and the second model node stops with the RESET of the second behind it. The old RESET
// is then returned alone while software has an INV and a SYNC waiting.
task automatic test_ring_older_reset();
  int unsigned resets;
  int unsigned returned_resets;
  int unsigned invs;
  int unsigned syncs;
  ring_start();
  setup_world(1'b0, CTRL_ENABLE);
  ring.set_delays(20, 20, 0, 16);

  resets = ring.sent_by_instance[3];
  reset_instance_keep_ring(2'b01);
  wait_sent(3, resets + 1);
  wait_own_reset_held(2, "RESET of the first reset");
  ring.stop_node(2, 1'b1);

  reset_instance_keep_ring(2'b01);
  wait_sent(3, resets + 2);
  wait_own_reset_held(1, "RESET of the second reset");
  ring.stop_node(1, 1'b1);
  invs  = ring.sent_by_instance[1];
  syncs = ring.sent_by_instance[2];
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, 14'h0777);
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);

  // The old RESET is taken and dropped, and the instance stays fenced
  returned_resets = ring.returned_to_instance[3];
  ring.stop_node(2, 1'b0);
  for (int waited = 0; waited < 2000 && ring.returned_to_instance[3] == returned_resets; waited++)
    @(posedge clk);
  if (ring.returned_to_instance[3] == returned_resets)
    fail("the old RESET did not reach the instance");
  repeat (1500) @(posedge clk);
  if (ring.sent_by_instance[1] != invs || ring.sent_by_instance[2] != syncs)
    fail("instance sent its INV or SYNC after the RESET of its first reset returned");
  if (ring.sent_by_instance[3] != resets + 2) fail("instance sent another RESET");
  if (!ring.instance_fenced) fail("the model took the old RESET as the end of the fence");

  // The new RESET ends the fence, and the commands behind it complete
  ring.stop_node(1, 1'b0);
  wait_unfenced();
  wait_sent(1, invs + 1);
  wait_sent(2, syncs + 1);
  expect_sync_done(1'b0);
  write_command(1'b0, kt_ref_sync_pkg::OP_INV_VMID, '0, '0, 14'h0778);
  write_command(1'b0, kt_ref_sync_pkg::OP_SYNC);
  expect_sync_done(1'b0);
  wait_ring_idle();
endtask

`KT_TEST(ring_model_hungry)
`KT_TEST(ring_older_reset)
