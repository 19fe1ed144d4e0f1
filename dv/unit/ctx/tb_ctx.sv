// Unit testbench for kt_ctx

// The monitor keeps its model in blocking assignments on the clock edge, and
// the helpers take int arguments of which only the low bits index anything.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_ctx;
  import kt_pkg::*;

  localparam int TEST_CYCLE_LIMIT = 200000;
  localparam int STREAMS = 1 << SID_WIDTH;
  localparam int KEYS = NUM_WORLDS * STREAMS;
  localparam int NO_KEY = -1;

  typedef logic [DESC_WORDS-1:0][T_DATA_WIDTH-1:0] desc_words_t;

  typedef struct {
    int key;
    int cycle;
  } timed_key_t;

  typedef struct {
    int key;
    int tag;
    int cycle;
  } memory_read_t;

  // One fetch as the ports see it, from its first accepted miss to its fill.
  // The model gives each window the tracker that kt_ctx allocates for it (the
  // lowest free one), so that a stale and a fresh fetch of one stream can be
  // told apart by the tag of their reads.
  typedef struct {
    int key;
    int cycle;
    bit epoch;
    bit deny;
    bit stale;
    bit read;
    int tag;
  } window_t;

  typedef struct {
    int cycle;
    inv_cmd_t cmd;
  } apply_t;

  logic clk;
  logic rst_n;
  logic idle;

  kt_ctx_if ports[NUM_PORTS] ();
  kt_desc_if desc ();
  kt_cfg_if cfg ();
  kt_inv_if inv ();

  kt_ctx dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ports(ports),
      .desc (desc),
      .cfg  (cfg),
      .inv  (inv),
      .idle (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Port-side signals
  logic [NUM_PORTS-1:0] miss_valid;
  logic [NUM_PORTS-1:0] miss_world;
  logic [SID_WIDTH-1:0] miss_sid[NUM_PORTS];
  logic [NUM_PORTS-1:0] miss_ready;
  ctx_entry_t [CTX_ENTRIES-1:0] port_entries[NUM_PORTS];
  logic [CTX_ENTRIES-1:0] port_written[NUM_PORTS];
  logic [NUM_PORTS-1:0] port_fill_valid;
  desc_fill_t port_fill[NUM_PORTS];
  world_cfg_t world_config[NUM_WORLDS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign ports[port].miss_valid = miss_valid[port];
    assign ports[port].miss_world = miss_world[port];
    assign ports[port].miss_sid = miss_sid[port];
    assign miss_ready[port] = ports[port].miss_ready;
    assign port_entries[port] = ports[port].entries;
    assign port_written[port] = ports[port].written;
    assign port_fill_valid[port] = ports[port].desc_fill_valid;
    assign port_fill[port] = ports[port].desc_fill;
  end

  for (genvar world = 0; world < NUM_WORLDS; world++) begin : g_cfg
    assign cfg.world[world] = world_config[world];
  end

  // Test bookkeeping
  string test_name;
  int test_errors;
  string first_error;
  int cycle;
  int test_start_cycle;

  function automatic void fail(string message);
    if (test_errors == 0) first_error = message;
    test_errors++;
    if (test_errors <= 20) $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic int make_key(logic world, logic [SID_WIDTH-1:0] sid);
    return int'(world) * STREAMS + int'(sid);
  endfunction

  function automatic int stream_key(int world, int sid);
    return world * STREAMS + sid;
  endfunction

  function automatic string key_name(int key);
    return $sformatf("(world %0d, sid %0d)", key / STREAMS, key % STREAMS);
  endfunction

  // Descriptor fields as the stream descriptor table defines them
  function automatic desc_set_t expected_set(logic [2:0][T_DATA_WIDTH-1:0] words);
    desc_set_t set;
    set = '0;
    set.loaded = 1'b1;
    set.permitted = words[0][0];
    set.s1_enable = words[0][1];
    set.s2_enable = words[0][2];
    set.prefetch_enable = words[0][3];
    set.prefetch_distance = words[0][6:4] == 3'd0 ? 3'd1 : words[0][6:4];
    set.asid = words[0][31:16];
    set.vmid = words[0][45:32];
    set.s1_root = words[1][28:0];
    set.s2_root = {words[2][27:2], 2'b00};
    return set;
  endfunction

  // Memory behind the walker
  desc_words_t memory[KEYS];
  int force_error[KEYS];
  memory_read_t memory_queue[$];
  int ready_percent;
  int latency_min;
  int latency_max;
  int error_percent;
  int stale_percent;

  // Applies hooked to a response: 1 in the response cycle, 2 in the next cycle
  int hook_key;
  int hook_mode;
  inv_cmd_t hook_cmd;

  apply_t apply_queue[$];
  int apply_period;
  int epoch_period;
  logic epoch_value;

  // Reset driven from the falling edge so agents see it in order
  int reset_hold;
  bit drop_on_release;
  int release_cycle;
  bit accept_at_release;

  // Port agents
  timed_key_t jobs[NUM_PORTS][$];
  bit active[NUM_PORTS];
  bit accepted[NUM_PORTS];
  bit hold[NUM_PORTS];
  int max_waiting;
  int hit_count[NUM_PORTS];
  int miss_count[NUM_PORTS];
  desc_set_t last_hit[NUM_PORTS];
  int accept_cycle[NUM_PORTS];

  // Model of fetches, the table and the waiting requests
  window_t windows[$];
  bit tracker_busy[DESC_TRACKERS];
  bit held[KEYS];
  desc_set_t held_set[KEYS];
  int must_hold[$];
  timed_key_t waiting[NUM_PORTS][$];
  int read_count[KEYS];
  int fill_count[KEYS];
  desc_fill_t last_fill[KEYS];

  bit response_seen;
  int response_key;
  int response_tag;
  logic response_error;
  logic response_stale;
  desc_words_t response_data;

  // Traffic seen, for the summary line
  int fills;
  int installs;
  int full_installs;
  int half_installs;
  int bypass_installs;
  int last_install_cycle;
  logic [SID_WIDTH-1:0] last_install_sid;
  int deny_fills;
  int error_fills;
  int stale_fills;
  int applies;
  int held_misses;
  int stale_beside_fresh;
  int max_in_flight;

  bit snapshot_valid;
  ctx_entry_t [CTX_ENTRIES-1:0] last_entries;
  logic [CTX_ENTRIES-1:0] last_written;
  bit last_apply;
  bit last_req_waiting;
  desc_req_t last_req;

  function automatic void model_clear();
    windows.delete();
    foreach (tracker_busy[tag]) tracker_busy[tag] = 0;
    for (int key = 0; key < KEYS; key++) held[key] = 0;
    must_hold.delete();
    for (int port = 0; port < NUM_PORTS; port++) waiting[port].delete();
    response_seen = 0;
    snapshot_valid = 0;
    last_req_waiting = 0;
  endfunction

  function automatic bit apply_covers(logic world);
    return inv.apply && (inv.cmd.op == CMD_INV_ALL || inv.cmd.world == world);
  endfunction

  // The window that a new miss of the stream joins: one no apply has reached,
  // or one opened for another port in this cycle
  function automatic int joinable_window(int key);
    bit fresh;
    foreach (windows[index]) begin
      fresh = !windows[index].stale && !apply_covers(1'(key / STREAMS));
      if (windows[index].key == key && (fresh || windows[index].cycle == cycle)) return index;
    end
    return -1;
  endfunction

  function automatic int open_windows(int key);
    int count = 0;
    foreach (windows[index]) count += int'(windows[index].key == key);
    return count;
  endfunction

  function automatic int free_tracker();
    for (int tag = 0; tag < DESC_TRACKERS; tag++) if (!tracker_busy[tag]) return tag;
    return -1;
  endfunction

  function automatic int find_slot(int key);
    for (int slot = 0; slot < CTX_ENTRIES; slot++) begin
      if (port_entries[0][slot].valid && port_entries[0][slot].sid == SID_WIDTH'(key % STREAMS) &&
          port_entries[0][slot].set[key/STREAMS].loaded)
        return slot;
    end
    return -1;
  endfunction

  function automatic int valid_slots();
    int count = 0;
    for (int slot = 0; slot < CTX_ENTRIES; slot++) count += int'(port_entries[0][slot].valid);
    return count;
  endfunction

  // Table against the model
  function automatic void check_table();
    ctx_entry_t [CTX_ENTRIES-1:0] entries = port_entries[0];
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (port_entries[port] !== entries || port_written[port] !== port_written[0] ||
          port_fill_valid[port] !== port_fill_valid[0] ||
          (port_fill_valid[0] && port_fill[port] !== port_fill[0]))
        fail($sformatf("port %0d sees another table or fill than port 0", port));
    end
    for (int slot = 0; slot < CTX_ENTRIES; slot++) begin
      if (entries[slot].valid !== (entries[slot].set[0].loaded | entries[slot].set[1].loaded))
        fail($sformatf(
             "slot %0d valid %b with loaded halves %b%b",
             slot,
             entries[slot].valid,
             entries[slot].set[1].loaded,
             entries[slot].set[0].loaded
             ));
      if (!entries[slot].valid) continue;
      for (int other = slot + 1; other < CTX_ENTRIES; other++) begin
        if (entries[other].valid && entries[other].sid == entries[slot].sid)
          fail($sformatf("slots %0d and %0d both hold sid %0d", slot, other, entries[slot].sid));
      end
      for (int world = 0; world < NUM_WORLDS; world++) begin
        int key = make_key(world[0], entries[slot].sid);
        if (!entries[slot].set[world].loaded) continue;
        if (!held[key])
          fail($sformatf("slot %0d holds %s, which must not be cached", slot, key_name(key)));
        else if (entries[slot].set[world] !== held_set[key])
          fail($sformatf(
               "slot %0d holds %s as %h, expected %h",
               slot,
               key_name(
                   key
               ),
               entries[slot].set[world],
               held_set[key]
               ));
      end
    end
    foreach (must_hold[index]) begin
      if (find_slot(must_hold[index]) < 0)
        fail($sformatf("%s not in the table after its install", key_name(must_hold[index])));
    end
    must_hold.delete();

    // Only an install may change a slot other than by clearing it
    if (snapshot_valid) begin
      if (!$onehot0(last_written)) fail("more than one slot written in a cycle");
      for (int slot = 0; slot < CTX_ENTRIES; slot++) begin
        bit cleared_only = last_apply;
        if (entries[slot] === last_entries[slot] || last_written[slot]) continue;
        for (int world = 0; world < NUM_WORLDS; world++) begin
          if (entries[slot].set[world].loaded && (!last_entries[slot].set[world].loaded ||
              entries[slot].set[world] !== last_entries[slot].set[world]))
            cleared_only = 0;
        end
        if (entries[slot].valid && entries[slot].sid !== last_entries[slot].sid) cleared_only = 0;
        if (!cleared_only) fail($sformatf("slot %0d changed without written", slot));
      end
    end
    if (port_written[0] != '0 && (!port_fill_valid[0] || port_fill[0].error))
      fail("written high without a fill being installed");
  endfunction

  function automatic void check_counts();
    logic [1:0] pending = '0;
    bit any_open = windows.size() > 0;
    foreach (windows[index]) pending[windows[index].epoch] = 1'b1;
    if (inv.pending !== pending) fail($sformatf("pending %b, expected %b", inv.pending, pending));
    if (idle !== !any_open) fail($sformatf("idle %b with fetches open %b", idle, any_open));
    if (inv.busy !== 1'b0) fail("busy high");
  endfunction

  function automatic void take_fill();
    desc_fill_t fill = port_fill[0];
    int key = make_key(fill.world, fill.sid);
    bit install = 0;
    bit read;
    int index = -1;
    window_t window;
    if (response_seen && response_key == key) begin
      foreach (windows[candidate]) begin
        if (windows[candidate].read && windows[candidate].tag == response_tag) index = candidate;
      end
    end else begin
      // A not-permitted answer: its tracker was freed in the previous cycle
      foreach (windows[candidate]) begin
        if (windows[candidate].key == key && windows[candidate].deny &&
            (index < 0 || windows[candidate].tag < windows[index].tag))
          index = candidate;
      end
      if (index >= 0) tracker_busy[windows[index].tag] = 0;
    end
    if (index < 0) begin
      fail($sformatf("fill for %s with no miss outstanding", key_name(key)));
      return;
    end
    window = windows[index];
    read   = window.read;
    if (read) begin
      if (!response_seen || response_key != key) begin
        fail($sformatf("fill for %s without its response in the previous cycle", key_name(key)));
      end else begin
        if (fill.error !== response_error)
          fail($sformatf(
               "fill for %s error %b, expected %b", key_name(key), fill.error, response_error));
        else if (!fill.error && fill.set !== expected_set(response_data[2:0]))
          fail($sformatf(
               "fill for %s set %h, expected %h",
               key_name(
                   key
               ),
               fill.set,
               expected_set(
                   response_data[2:0]
               )
               ));
        install = !response_error && !response_stale && !window.stale && !apply_covers(fill.world);
      end
    end else begin
      if (!window.deny) fail($sformatf("fill for %s without a descriptor read", key_name(key)));
      if (fill.error || !fill.set.loaded || fill.set.permitted)
        fail($sformatf("fill for %s not a plain not-permitted answer", key_name(key)));
    end
    if (fill.stale !== (window.stale || apply_covers(fill.world) || (read && response_stale)))
      fail($sformatf("fill for %s stale %b against its fetch", key_name(key), fill.stale));
    if (fill.epoch !== window.epoch)
      fail($sformatf(
           "fill for %s epoch %b, fetch taken in %b", key_name(key), fill.epoch, window.epoch));
    fills++;
    deny_fills += int'(!read);
    error_fills += int'(read && fill.error);
    stale_fills += int'(read && !fill.error && !install);
    if (install) begin
      installs++;
      if (valid_slots() == CTX_ENTRIES && find_slot(
              make_key(0, fill.sid)
          ) < 0 && find_slot(
              make_key(1, fill.sid)
          ) < 0)
        full_installs++;
      half_installs += int'(find_slot(make_key(!fill.world, fill.sid)) >= 0);
      bypass_installs += int'(last_install_cycle == cycle - 1 && last_install_sid == fill.sid);
      last_install_cycle = cycle;
      last_install_sid = fill.sid;
      held[key] = 1;
      held_set[key] = expected_set(response_data[2:0]);
      must_hold.push_back(key);
    end
    windows.delete(index);
    fill_count[key]++;
    last_fill[key] = fill;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = waiting[port].size() - 1; index >= 0; index--) begin
        if (waiting[port][index].key == key && waiting[port][index].cycle < cycle)
          waiting[port].delete(index);
      end
    end
  endfunction

  function automatic void check_acceptance();
    for (int port = 0; port < NUM_PORTS; port++) begin
      int key = make_key(miss_world[port], miss_sid[port]);
      if (!miss_valid[port] || miss_ready[port]) continue;
      held_misses++;
      if (joinable_window(key) >= 0 && windows[joinable_window(key)].cycle < cycle)
        fail($sformatf("port %0d miss for %s, already in flight, not accepted", port, key_name(key)
             ));
      for (int other = 0; other < NUM_PORTS; other++) begin
        if (miss_valid[other] && miss_ready[other] && make_key(
                miss_world[other], miss_sid[other]
            ) == key)
          fail($sformatf(
               "ports %0d and %0d miss on %s, only one accepted", other, port, key_name(key)));
      end
    end
  endfunction

  function automatic void take_accepts();
    for (int port = 0; port < NUM_PORTS; port++) begin
      int key = make_key(miss_world[port], miss_sid[port]);
      if (!(miss_valid[port] && miss_ready[port])) continue;
      if (joinable_window(key) < 0) begin
        window_t window;
        window.key = key;
        window.cycle = cycle;
        window.epoch = inv.epoch;
        window.deny = !world_config[miss_world[port]].enable ||
            {1'b0, miss_sid[port]} >= world_config[miss_world[port]].strtab_size;
        window.stale = 0;
        window.read = 0;
        window.tag = free_tracker();
        if (window.tag < 0)
          fail($sformatf("miss for %s accepted with every tracker busy", key_name(key)));
        else tracker_busy[window.tag] = 1;
        stale_beside_fresh += int'(open_windows(key) > 0);
        windows.push_back(window);
      end
      waiting[port].push_back('{key, cycle});
      accepted[port] = 1;
      accept_cycle[port] = cycle;
      if (cycle == release_cycle) accept_at_release = 1;
    end
  endfunction

  function automatic void take_apply();
    for (int key = 0; key < KEYS; key++) begin
      logic world = key >= STREAMS;
      if (!apply_covers(world)) continue;
      foreach (windows[index]) if (windows[index].key == key) windows[index].stale = 1;
      if (inv.cmd.op == CMD_INV_ALL || (inv.cmd.op == CMD_INV_WORLD) ||
          (inv.cmd.op == CMD_INV_STREAM && key % STREAMS == int'(inv.cmd.sid)))
        held[key] = 0;
    end
  endfunction

  function automatic void take_request();
    desc_req_t req = desc.req;
    int key = make_key(req.world, req.sid);
    logic [PA_WIDTH-1:0] address;
    int index = -1;
    address = world_config[req.world].strtab_base + PA_WIDTH'(DESC_BYTES * int'(req.sid));
    foreach (windows[candidate]) if (windows[candidate].tag == int'(req.tag)) index = candidate;
    if (index < 0 || windows[index].key != key) begin
      fail($sformatf(
           "read of %s on tag %0d, which no miss of the stream holds", key_name(key), req.tag));
      return;
    end
    if (windows[index].read)
      fail($sformatf("second read of %s on tag %0d", key_name(key), req.tag));
    if (windows[index].deny) fail($sformatf("read of %s, which is not permitted", key_name(key)));
    if (req.addr !== address)
      fail($sformatf("read of %s at %h, expected %h", key_name(key), req.addr, address));
    windows[index].read = 1;
    read_count[key]++;
    memory_queue.push_back('{key, int'(req.tag), cycle + $urandom_range(latency_max, latency_min)});
    if (memory_queue.size() > max_in_flight) max_in_flight = memory_queue.size();
  endfunction

  // Monitor: every check samples the cycle that ends at this edge
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle - test_start_cycle > TEST_CYCLE_LIMIT) begin
      $display("RESULT %s FAIL watchdog after %0d cycles", test_name, TEST_CYCLE_LIMIT);
      $finish;
    end
    if (!rst_n) begin
      if (miss_ready !== '0 || port_fill_valid !== '0 || desc.req_valid !== 1'b0)
        fail("a valid or ready output is high in reset");
      model_clear();
    end else begin
      check_table();
      check_counts();
      if (last_req_waiting && (desc.req_valid !== 1'b1 || desc.req !== last_req))
        fail("descriptor read changed or dropped before it was taken");

      if (port_fill_valid[0]) take_fill();
      else if (response_seen)
        fail($sformatf("response for %s not broadcast", key_name(response_key)));
      response_seen = 0;

      check_acceptance();
      take_accepts();
      if (inv.apply) begin
        applies++;
        take_apply();
      end
      if (desc.req_valid && desc.req_ready) take_request();
      if (desc.rsp_valid) begin
        response_seen = 1;
        response_key = make_key(desc.rsp.world, desc.rsp.sid);
        response_tag = int'(desc.rsp.tag);
        tracker_busy[response_tag] = 0;
        response_error = desc.rsp.error;
        response_stale = desc.rsp.stale;
        response_data = desc.rsp.data;
      end

      snapshot_valid = 1;
      last_entries = port_entries[0];
      last_written = port_written[0];
      last_apply = inv.apply;
      last_req_waiting = desc.req_valid && !desc.req_ready;
      last_req = desc.req;
    end
  end

  // Drivers, all on the falling edge
  always @(negedge clk) begin
    automatic bit apply_now = 0;
    automatic inv_cmd_t apply_cmd = '0;

    // Reset
    if (reset_hold > 0) begin
      rst_n = 1'b0;
      reset_hold--;
    end else if (!rst_n) begin
      rst_n = 1'b1;
      release_cycle = cycle + 1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        hold[port] = 0;
        if (drop_on_release && port < NUM_PORTS - 1) begin
          active[port] = 0;
          miss_valid[port] = 1'b0;
          jobs[port].delete();
        end
      end
    end

    // Walker and memory
    desc.req_ready = $urandom_range(99) < ready_percent;
    desc.rsp_valid = 1'b0;
    if (!rst_n) begin
      memory_queue.delete();
    end else begin
      automatic int ready_index[$];
      foreach (memory_queue[index]) begin
        if (memory_queue[index].cycle <= cycle + 1) ready_index.push_back(index);
      end
      if (ready_index.size() > 0) begin
        automatic int pick = ready_index[$urandom_range(ready_index.size()-1)];
        automatic int key = memory_queue[pick].key;
        desc.rsp.tag = DESC_TAG_WIDTH'(memory_queue[pick].tag);
        memory_queue.delete(pick);
        desc.rsp_valid = 1'b1;
        desc.rsp.world = key >= STREAMS;
        desc.rsp.sid   = SID_WIDTH'(key % STREAMS);
        desc.rsp.data  = memory[key][DESC_USED_WORDS-1:0];
        desc.rsp.error = $urandom_range(99) < error_percent;
        desc.rsp.stale = $urandom_range(99) < stale_percent;
        if (force_error[key] > 0) begin
          desc.rsp.error = 1'b1;
          force_error[key]--;
        end
        if (key == hook_key) begin
          if (hook_mode == 1) apply_queue.push_back('{cycle + 1, hook_cmd});
          else apply_queue.push_back('{cycle + 2, hook_cmd});
          hook_key = NO_KEY;
        end
      end
    end

    // Invalidations and epoch
    for (int index = apply_queue.size() - 1; index >= 0; index--) begin
      if (apply_queue[index].cycle <= cycle + 1) begin
        apply_now = 1;
        apply_cmd = apply_queue[index].cmd;
        apply_queue.delete(index);
      end
    end
    if (!apply_now && apply_period > 0 && $urandom_range(apply_period - 1) == 0) begin
      automatic int roll = $urandom_range(99);
      apply_now = 1;
      apply_cmd.world = 1'($urandom);
      apply_cmd.sid = SID_WIDTH'($urandom_range(39));
      apply_cmd.op = roll < 55 ? CMD_INV_STREAM : roll < 70 ? CMD_INV_WORLD :
          roll < 75 ? CMD_INV_ALL :
          roll < 85 ? CMD_INV_S1_ADDR : roll < 95 ? CMD_INV_VMID : CMD_SYNC;
      apply_cmd.vmid = VMID_WIDTH'($urandom);
      apply_cmd.asid = ASID_WIDTH'($urandom);
      apply_cmd.vpn = VPN_WIDTH'($urandom);
    end
    inv.apply = apply_now;
    inv.cmd   = apply_now ? apply_cmd : random_cmd();
    if (epoch_period > 0 && $urandom_range(epoch_period - 1) == 0) epoch_value = !epoch_value;
    inv.epoch = epoch_value;

    // Port agents: look the stream up as a port would, else miss
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (active[port] && accepted[port]) begin
        active[port] = 0;
        miss_valid[port] = 1'b0;
      end
      accepted[port] = 0;
      if (!active[port] && !hold[port] && jobs[port].size() > 0 &&
          waiting[port].size() < max_waiting) begin
        automatic timed_key_t job = jobs[port].pop_front();
        automatic int key = job.key;
        automatic int slot = -1;
        for (int index = 0; index < CTX_ENTRIES; index++) begin
          if (port_entries[port][index].valid && !port_written[port][index] &&
              port_entries[port][index].sid == SID_WIDTH'(key % STREAMS) &&
              port_entries[port][index].set[key/STREAMS].loaded)
            slot = index;
        end
        if (slot >= 0 && rst_n) begin
          hit_count[port] += 1;
          last_hit[port] = port_entries[port][slot].set[key/STREAMS];
        end else begin
          miss_count[port] += 1;
          active[port] = 1;
          miss_valid[port] = 1'b1;
          miss_world[port] = key >= STREAMS;
          miss_sid[port] = SID_WIDTH'(key % STREAMS);
        end
      end else if (!active[port]) begin
        miss_valid[port] = 1'b0;
        miss_world[port] = 1'($urandom);
        miss_sid[port]   = SID_WIDTH'($urandom);
      end
    end
  end

  // Test helpers
  function automatic inv_cmd_t random_cmd();
    inv_cmd_t cmd;
    cmd.op = cmd_op_e'($urandom_range(15));
    cmd.world = 1'($urandom);
    cmd.vmid = VMID_WIDTH'($urandom);
    cmd.asid = ASID_WIDTH'($urandom);
    cmd.vpn = VPN_WIDTH'($urandom);
    cmd.sid = SID_WIDTH'($urandom);
    return cmd;
  endfunction

  task automatic step(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  function automatic desc_words_t random_descriptor(bit permitted);
    desc_words_t words;
    for (int word = 0; word < DESC_WORDS; word++) words[word] = {$urandom, $urandom};
    words[0][0] = permitted;
    return words;
  endfunction

  function automatic void fill_memory();
    for (int key = 0; key < KEYS; key++) begin
      memory[key] = random_descriptor($urandom_range(9) != 0);
      force_error[key] = 0;
    end
  endfunction

  function automatic void set_world(int world, bit enable, int size);
    world_config[world] = '0;
    world_config[world].enable = enable;
    world_config[world].prefetch_enable = 1'($urandom);
    world_config[world].fault_enable = 1'($urandom);
    world_config[world].strtab_base = PA_WIDTH'({$urandom, $urandom}) & ~PA_WIDTH'(DESC_BYTES - 1);
    world_config[world].strtab_size = STRTAB_SIZE_WIDTH'(size);
    world_config[world].fq_base = PA_WIDTH'({$urandom, $urandom});
    world_config[world].fq_log2_size = 5'($urandom);
  endfunction

  function automatic void quiet_knobs();
    ready_percent = 100;
    latency_min = 2;
    latency_max = 12;
    error_percent = 0;
    stale_percent = 0;
    apply_period = 0;
    epoch_period = 0;
    max_waiting = 8;
    hook_key = NO_KEY;
  endfunction

  task automatic reset_for_test();
    reset_hold = 3;
    step(5);
  endtask

  task automatic begin_test(string name);
    test_name = name;
    test_errors = 0;
    first_error = "";
    test_start_cycle = cycle;
    fills = 0;
    installs = 0;
    full_installs = 0;
    half_installs = 0;
    bypass_installs = 0;
    last_install_cycle = -2;
    deny_fills = 0;
    error_fills = 0;
    stale_fills = 0;
    applies = 0;
    held_misses = 0;
    stale_beside_fresh = 0;
    max_in_flight = 0;
    quiet_knobs();
    fill_memory();
    set_world(0, 1, 256);
    set_world(1, 1, 256);
    for (int key = 0; key < KEYS; key++) begin
      read_count[key] = 0;
      fill_count[key] = 0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      hit_count[port]  = 0;
      miss_count[port] = 0;
      jobs[port].delete();
      hold[port] = 0;
    end
    reset_for_test();
  endtask

  task automatic end_test();
    $display("INFO %s fills %0d, installs %0d, into a full table %0d, beside the other half %0d",
             test_name, fills, installs, full_installs, half_installs);
    $display("INFO %s same stream in the previous cycle %0d, not permitted %0d, read errors %0d",
             test_name, bypass_installs, deny_fills, error_fills);
    $display("INFO %s stale %0d, applies %0d, miss cycles held off %0d, beside a stale fetch %0d",
             test_name, stale_fills, applies, held_misses, stale_beside_fresh);
    if (test_errors == 0) $display("RESULT %s PASS", test_name);
    else $display("RESULT %s FAIL %s", test_name, first_error);
  endtask

  function automatic bit drained();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (jobs[port].size() > 0 || active[port] || waiting[port].size() > 0) return 0;
    end
    return idle && memory_queue.size() == 0 && apply_queue.size() == 0 && reset_hold == 0;
  endfunction

  task automatic drain();
    step(1);
    while (!drained()) step(1);
    step(2);
  endtask

  task automatic request(int port, logic world, int sid);
    jobs[port].push_back('{stream_key(int'(world), sid), 0});
  endtask

  task automatic expect_true(bit condition, string message);
    if (!condition) fail(message);
  endtask

  task automatic schedule_apply(cmd_op_e op, logic world, int sid, int delay);
    inv_cmd_t cmd = '0;
    cmd.op = op;
    cmd.world = world;
    cmd.sid = SID_WIDTH'(sid);
    apply_queue.push_back('{cycle + delay, cmd});
  endtask

  task automatic random_jobs(int ports_used, int count, int sid_range);
    for (int port = 0; port < ports_used; port++) begin
      for (int job = 0; job < count; job++) begin
        request(port, 1'($urandom), $urandom_range(sid_range - 1));
      end
    end
  endtask

  task automatic random_knobs();
    ready_percent = 60;
    latency_min   = 1;
    latency_max   = 60;
    error_percent = 4;
    stale_percent = 3;
    apply_period  = 80;
    epoch_period  = 50;
    max_waiting   = 4;
  endtask

  initial begin
    int seed;
    int key;
    int slot;
    int missing;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    test_start_cycle = 0;
    test_name = "startup";
    rst_n = 1'b0;
    reset_hold = 0;
    drop_on_release = 0;
    release_cycle = -1;
    epoch_value = 1'b0;
    miss_valid = '0;
    miss_world = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      miss_sid[port] = '0;
      active[port]   = 0;
      accepted[port] = 0;
    end
    desc.req_ready = 1'b0;
    desc.rsp_valid = 1'b0;
    desc.rsp = '0;
    inv.apply = 1'b0;
    inv.cmd = '0;
    inv.epoch = 1'b0;
    world_config[0] = '0;
    world_config[1] = '0;
    quiet_knobs();
    model_clear();

    // A hit after the fetch, in each world
    begin_test("ctx_hit_each_world");
    request(0, 0, 3);
    drain();
    request(0, 0, 3);
    drain();
    expect_true(hit_count[0] == 1 && miss_count[0] == 1, "second secure request did not hit");
    request(1, 1, 200);
    drain();
    request(1, 1, 200);
    request(2, 1, 3);
    drain();
    expect_true(hit_count[1] == 1 && miss_count[1] == 1, "second normal request did not hit");
    expect_true(miss_count[2] == 1, "normal request hit the secure half");
    expect_true(read_count[stream_key(0, 3)] == 1 && read_count[stream_key(1, 200
                )] == 1 && read_count[stream_key(1, 3)] == 1,
                "unexpected number of descriptor reads");
    end_test();

    // Both halves of one stream in one slot, answers back to back
    begin_test("ctx_both_worlds");
    latency_min = 10;
    latency_max = 10;
    request(0, 0, 9);
    request(1, 1, 9);
    drain();
    slot = find_slot(stream_key(0, 9));
    expect_true(slot >= 0 && slot == find_slot(stream_key(1, 9)),
                "both halves of sid 9 not in one slot");
    expect_true(valid_slots() == 1, "more than one slot used by one stream");
    request(2, 0, 9);
    request(3, 1, 9);
    drain();
    expect_true(hit_count[2] == 1 && hit_count[3] == 1, "halves of sid 9 did not hit");
    latency_min = 5;
    latency_max = 5;
    for (int sid = 20; sid < 30; sid++) begin
      request(sid % 4, sid[0], sid);
      request((sid + 1) % 4, !sid[0], sid);
    end
    drain();
    expect_true(valid_slots() == 11, "streams 20 to 29 not one slot each");
    end_test();

    // Four ports missing on one stream share one read
    begin_test("ctx_dedup_four_ports");
    latency_min = 40;
    latency_max = 40;
    for (int port = 0; port < NUM_PORTS; port++) begin
      accept_cycle[port] = -1;
      request(port, 1, 17);
    end
    step(3);
    expect_true(
        accept_cycle[0] >= 0 && accept_cycle[0] == accept_cycle[1] &&
                accept_cycle[1] == accept_cycle[2] && accept_cycle[2] == accept_cycle[3],
        "same-cycle misses not accepted together");
    for (int round = 0; round < 3; round++) begin
      step(5);
      for (int port = 0; port < NUM_PORTS; port++) request(port, 1, 17);
    end
    drain();
    expect_true(read_count[stream_key(1, 17)] == 1, "misses on one stream made more than one read");
    expect_true(fill_count[stream_key(1, 17)] == 1, "misses on one stream saw more than one fill");
    for (int port = 0; port < NUM_PORTS; port++) request(port, 1, 17);
    drain();
    expect_true(hit_count[0] + hit_count[1] + hit_count[2] + hit_count[3] == 4,
                "stream 17 did not hit on every port");
    latency_min = 5;
    latency_max = 20;
    for (int port = 0; port < NUM_PORTS; port++) request(port, port[0], 30 + port);
    drain();
    for (int port = 0; port < NUM_PORTS; port++) begin
      expect_true(read_count[stream_key(port%2, 30+port)] == 1, "distinct misses not all read");
    end
    end_test();

    // Reads of four streams overlap, and so do the two worlds of one stream.
    // A read error on one of them leaves the others whole.
    begin_test("ctx_overlap");
    latency_min = 40;
    latency_max = 40;
    force_error[stream_key(1, 101)] = 1;
    for (int port = 0; port < NUM_PORTS; port++) request(port, port[0], 100 + port);
    drain();
    expect_true(max_in_flight == NUM_PORTS, $sformatf(
                "%0d reads in flight at most, expected %0d", max_in_flight, NUM_PORTS));
    for (int port = 0; port < NUM_PORTS; port++) begin
      expect_true(read_count[stream_key(port%2, 100+port)] == 1, "stream not read once");
      expect_true((find_slot(stream_key(port % 2, 100 + port)) >= 0) == (port != 1),
                  "only the failed read must stay out of the table");
    end
    expect_true(last_fill[stream_key(1, 101)].error && error_fills == 1,
                "read error not on its own fill");
    max_in_flight = 0;
    request(0, 0, 110);
    request(0, 1, 110);
    drain();
    expect_true(max_in_flight == 2, "both worlds of one stream not read at once");
    expect_true(find_slot(stream_key(0, 110)) >= 0 && find_slot(stream_key(0, 110)) == find_slot(
                stream_key(1, 110)), "both worlds of one stream not installed");
    end_test();

    // Misses merge into a read of their stream and world until an apply of the
    // world; a miss after it starts a read of its own and installs its answer
    begin_test("ctx_merge_and_stale");
    latency_min = 40;
    latency_max = 40;
    request(0, 0, 120);
    step(6);
    request(1, 0, 120);
    step(6);
    request(2, 0, 120);
    drain();
    expect_true(read_count[stream_key(0, 120)] == 1 && fill_count[stream_key(0, 120)] == 1,
                "misses in different cycles not merged");
    request(0, 1, 121);
    step(10);
    schedule_apply(CMD_INV_STREAM, 1, 121, 1);
    step(4);
    request(1, 1, 121);
    request(2, 1, 121);
    drain();
    expect_true(read_count[stream_key(1, 121)] == 2 && fill_count[stream_key(1, 121)] == 2,
                "miss after the apply joined the stale read");
    expect_true(stale_fills == 1 && stale_beside_fresh == 1,
                "stale read not answered beside the fresh one");
    expect_true(find_slot(stream_key(1, 121)) >= 0, "fresh read after the apply not installed");
    request(3, 1, 122);
    step(10);
    schedule_apply(CMD_INV_S1_ADDR, 0, 0, 1);
    step(2);
    request(0, 1, 122);
    drain();
    expect_true(read_count[stream_key(1, 122)] == 1,
                "apply of the other world stopped a miss from joining");
    end_test();

    // Seventeen streams: one replacement, and only once the table is full
    begin_test("ctx_replacement");
    latency_min = 3;
    latency_max = 8;
    for (int index = 0; index < CTX_ENTRIES; index++) begin
      request(index % NUM_PORTS, 0, 100 + index);
      drain();
      expect_true(valid_slots() == index + 1, $sformatf(
                  "%0d streams fill %0d slots", index + 1, valid_slots()));
    end
    request(1, 0, 116);
    drain();
    missing = 0;
    key = NO_KEY;
    for (int index = 0; index < CTX_ENTRIES; index++) begin
      if (find_slot(stream_key(0, 100 + index)) < 0) begin
        missing++;
        key = stream_key(0, 100 + index);
      end
    end
    expect_true(valid_slots() == CTX_ENTRIES && find_slot(stream_key(0, 116)) >= 0 && missing == 1,
                "seventeenth stream did not replace exactly one slot");
    if (key != NO_KEY) begin
      request(2, 0, key % STREAMS);
      drain();
      expect_true(read_count[key] == 2, "replaced stream not read again");
    end
    // A stream installed into a full table survives the next 15 installs
    for (int index = 0; index < CTX_ENTRIES; index++) begin
      request(index % NUM_PORTS, 1, 140 + index);
      drain();
    end
    missing = 0;
    for (int index = 0; index < CTX_ENTRIES; index++) begin
      missing += int'(find_slot(stream_key(1, 140 + index)) < 0);
    end
    expect_true(missing == 0, $sformatf("%0d of the 16 newest streams replaced", missing));
    latency_min = 6;
    latency_max = 6;
    request(0, 0, 120);
    request(1, 1, 120);
    drain();
    expect_true(find_slot(stream_key(0, 120)) >= 0 && find_slot(stream_key(0, 120)) == find_slot(
                stream_key(1, 120)), "halves of a stream installed into a full table split");
    for (int round = 0; round < 6; round++) begin
      random_jobs(NUM_PORTS, 30, 60);
      drain();
    end
    end_test();

    // Disabled world and short table: answered without a read
    begin_test("ctx_no_read_denied");
    set_world(0, 1, 10);
    set_world(1, 0, 256);
    request(0, 1, 5);
    request(1, 0, 10);
    request(2, 0, 12);
    request(3, 0, 255);
    request(0, 0, 9);
    drain();
    for (int port = 0; port < NUM_PORTS; port++) request(port, 1, 5);
    drain();
    expect_true(read_count[stream_key(1, 5)] == 0 && read_count[stream_key(0, 10
                )] == 0 && read_count[stream_key(0, 12)] == 0 && read_count[stream_key(0, 255
                )] == 0, "a stream that is not permitted was read");
    expect_true(read_count[stream_key(0, 9)] == 1, "last stream of the table not read");
    expect_true(fill_count[stream_key(1, 5)] == 2 && !last_fill[stream_key(1, 5)].set.permitted,
                "disabled world not answered for each miss");
    set_world(0, 1, 300);
    request(0, 0, 255);
    drain();
    set_world(0, 1, 511);
    request(1, 0, 254);
    drain();
    set_world(0, 1, 256);
    request(2, 0, 253);
    drain();
    set_world(0, 1, 0);
    request(3, 0, 0);
    drain();
    expect_true(read_count[stream_key(0, 255)] == 1 && read_count[stream_key(0, 254
                )] == 1 && read_count[stream_key(0, 253)] == 1,
                "sizes of 256 and above did not cover sid 255");
    expect_true(read_count[stream_key(0, 0)] == 0, "size 0 still read sid 0");
    end_test();

    // Descriptor read error: broadcast, not cached, read again next time
    begin_test("ctx_read_error");
    force_error[stream_key(0, 40)] = 1;
    force_error[stream_key(1, 41)] = 1;
    request(0, 0, 40);
    request(1, 1, 41);
    request(2, 0, 42);
    drain();
    expect_true(last_fill[stream_key(0, 40)].error && last_fill[stream_key(1, 41)].error,
                "read error not broadcast");
    expect_true(find_slot(stream_key(0, 40)) < 0 && find_slot(stream_key(1, 41)) < 0,
                "failed read installed");
    request(0, 0, 40);
    request(1, 1, 41);
    drain();
    expect_true(read_count[stream_key(0, 40)] == 2 && find_slot(stream_key(0, 40)) >= 0,
                "stream not read again after an error");
    error_percent = 30;
    random_jobs(NUM_PORTS, 40, 24);
    drain();
    end_test();

    // A descriptor with V clear is cached and answers at once
    begin_test("ctx_not_permitted_cached");
    memory[stream_key(1, 41)] = random_descriptor(0);
    request(0, 1, 41);
    drain();
    expect_true(!last_fill[stream_key(1, 41)].set.permitted, "V clear broadcast as permitted");
    expect_true(find_slot(stream_key(1, 41)) >= 0, "not-permitted set not cached");
    request(1, 1, 41);
    drain();
    expect_true(hit_count[1] == 1 && !last_hit[1].permitted && read_count[stream_key(1, 41)] == 1,
                "not-permitted set did not hit without a read");
    end_test();

    // Invalidation scopes, stale fetches and epochs
    begin_test("ctx_invalidation");
    request(0, 0, 50);
    request(1, 1, 50);
    request(2, 0, 51);
    request(3, 1, 52);
    drain();
    schedule_apply(CMD_INV_STREAM, 0, 50, 1);
    drain();
    expect_true(find_slot(stream_key(0, 50)) < 0 && find_slot(stream_key(1, 50)) >= 0 && find_slot(
                stream_key(0, 51)) >= 0 && find_slot(stream_key(1, 52)) >= 0,
                "stream invalidation cleared the wrong halves");
    schedule_apply(CMD_INV_WORLD, 1, 0, 1);
    drain();
    expect_true(find_slot(stream_key(1, 50)) < 0 && find_slot(stream_key(1, 52)) < 0 && find_slot(
                stream_key(0, 51)) >= 0 && valid_slots() == 1, "world invalidation wrong");
    schedule_apply(CMD_INV_ALL, 1, 0, 1);
    drain();
    expect_true(valid_slots() == 0, "invalidate-all left slots");

    // Stale while in flight
    latency_min = 30;
    latency_max = 30;
    request(0, 0, 60);
    request(1, 0, 61);
    request(2, 1, 62);
    step(10);
    schedule_apply(CMD_INV_WORLD, 0, 0, 1);
    drain();
    expect_true(fill_count[stream_key(0, 60)] == 1 && find_slot(stream_key(0, 60)) < 0 && find_slot(
                stream_key(0, 61)) < 0, "stale fetch installed or not broadcast");
    expect_true(find_slot(stream_key(1, 62)) >= 0, "fetch of the other world lost");
    request(0, 0, 60);
    drain();
    expect_true(read_count[stream_key(0, 60)] == 2 && find_slot(stream_key(0, 60)) >= 0,
                "stale stream not read again");
    request(3, 0, 63);
    step(10);
    schedule_apply(CMD_INV_S1_ADDR, 0, 0, 1);
    drain();
    expect_true(find_slot(stream_key(0, 63)) < 0, "fetch installed across an address invalidation");

    // Applies in the response cycle and in the broadcast cycle
    latency_min = 8;
    latency_max = 8;
    for (int mode = 1; mode <= 2; mode++) begin
      hook_key = stream_key(1, 70 + mode);
      hook_mode = mode;
      hook_cmd = '0;
      hook_cmd.op = CMD_INV_STREAM;
      hook_cmd.world = 1'b1;
      hook_cmd.sid = 8'd99;
      request(mode, 1, 70 + mode);
      drain();
      expect_true(fill_count[stream_key(1, 70+mode)] == 1 && find_slot(stream_key(1, 70 + mode)
                  ) < 0, $sformatf(
                  "install not dropped by an apply %0d cycles after the response", mode - 1));
      hook_key = stream_key(1, 74 + mode);
      hook_cmd.world = 1'b0;
      request(mode, 1, 74 + mode);
      drain();
      expect_true(find_slot(stream_key(1, 74 + mode)) >= 0,
                  "apply of the other world dropped an install");
    end

    // Clearing one half while the other half installs
    request(0, 1, 80);
    drain();
    hook_key = stream_key(0, 80);
    hook_mode = 2;
    hook_cmd = '0;
    hook_cmd.op = CMD_INV_STREAM;
    hook_cmd.world = 1'b1;
    hook_cmd.sid = 8'd80;
    request(1, 0, 80);
    drain();
    expect_true(find_slot(stream_key(0, 80)) >= 0 && find_slot(stream_key(1, 80)) < 0,
                "clear and install of one slot in one cycle went wrong");

    // Epoch counts
    latency_min = 40;
    latency_max = 40;
    epoch_value = 1'b0;
    request(0, 0, 90);
    step(10);
    epoch_value = 1'b1;
    request(1, 1, 91);
    step(10);
    expect_true(inv.pending == 2'b11, "fetches of both epochs not pending");
    step(28);
    expect_true(inv.pending == 2'b10, "old epoch still pending after its fetch");
    drain();
    expect_true(inv.pending == 2'b00 && idle, "pending or busy after the drain");
    end_test();

    // Random traffic from four ports
    begin_test("ctx_random");
    set_world(0, 1, 36);
    random_knobs();
    random_jobs(NUM_PORTS, 1500, 40);
    drain();
    end_test();

    // Reset under traffic, with a miss in the first cycle after each reset
    begin_test("ctx_reset_traffic");
    set_world(0, 1, 36);
    random_knobs();
    for (int round = 0; round < 8; round++) begin
      random_jobs(NUM_PORTS - 1, 200, 40);
      step($urandom_range(50, 400));
      hold[NUM_PORTS-1] = 1;
      request(NUM_PORTS - 1, 1'(round), 200 + round);
      drop_on_release = round % 2 == 0;
      accept_at_release = 0;
      reset_hold = $urandom_range(1, 5);
      step(8);
      expect_true(accept_at_release, "no miss accepted in the first cycle after reset");
      if (drop_on_release)
        expect_true(accept_cycle[NUM_PORTS-1] == release_cycle,
                    "lone miss in the first cycle after reset not accepted");
      for (int port = 0; port < NUM_PORTS - 1; port++) jobs[port].delete();
      drain();
      expect_true(fill_count[stream_key(round%2, 200+round)] == 1,
                  "first miss after reset not answered");
    end
    end_test();

    $finish;
  end
endmodule
