// Unit testbench for kt_inv

// The monitor keeps its model in blocking assignments on the clock edge.
/* verilator lint_off BLKSEQ */
module tb_inv;
  import kt_pkg::*;

  localparam int CONSUMERS = NUM_PORTS + 3;
  localparam int L2_UNIT = NUM_PORTS;
  localparam int TEST_CYCLE_LIMIT = 200000;
  localparam int DRAIN_MODULO = 16;
  localparam int SETTLE_LIMIT = 4000;
  localparam int LOCAL_SYNCS = 4;
  localparam int REMOTE_SYNCS = 2;

  typedef struct {
    inv_cmd_t cmd;
    longint   accepted;
  } queued_t;

  typedef struct {
    longint start;
    longint finish;
    bit epoch;
  } work_t;

  // A drain starts in the cycle after its SYNC handshake, when the broadcast
  // register passes it to kt_inv_drain
  typedef struct {
    longint start;
    bit bumped;
    bit local_sync;
  } drain_t;

  logic clk;
  logic rst_n;
  logic idle;

  kt_cmd_if cmd ();
  kt_ring_if ring ();
  kt_inv_if port_inv[NUM_PORTS] ();
  kt_inv_if l2_inv ();
  kt_inv_if ptw_inv ();
  kt_inv_if ctx_inv ();

  kt_inv dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .ring(ring),
      .ports(port_inv),
      .l2(l2_inv),
      .ptw(ptw_inv),
      .ctx(ctx_inv),
      .idle(idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Consumer side: flattened so that the monitor can index it
  logic [CONSUMERS-1:0] unit_busy;
  logic [CONSUMERS-1:0][1:0] unit_pending;
  logic [CONSUMERS-1:0] seen_apply;
  inv_cmd_t seen_cmd[CONSUMERS];
  logic [CONSUMERS-1:0] seen_epoch;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign port_inv[port].busy = unit_busy[port];
    assign port_inv[port].pending = unit_pending[port];
    assign seen_apply[port] = port_inv[port].apply;
    assign seen_cmd[port] = port_inv[port].cmd;
    assign seen_epoch[port] = port_inv[port].epoch;
  end

  assign l2_inv.busy = unit_busy[L2_UNIT];
  assign l2_inv.pending = unit_pending[L2_UNIT];
  assign seen_apply[L2_UNIT] = l2_inv.apply;
  assign seen_cmd[L2_UNIT] = l2_inv.cmd;
  assign seen_epoch[L2_UNIT] = l2_inv.epoch;
  assign ptw_inv.busy = unit_busy[L2_UNIT+1];
  assign ptw_inv.pending = unit_pending[L2_UNIT+1];
  assign seen_apply[L2_UNIT+1] = ptw_inv.apply;
  assign seen_cmd[L2_UNIT+1] = ptw_inv.cmd;
  assign seen_epoch[L2_UNIT+1] = ptw_inv.epoch;
  assign ctx_inv.busy = unit_busy[L2_UNIT+2];
  assign ctx_inv.pending = unit_pending[L2_UNIT+2];
  assign seen_apply[L2_UNIT+2] = ctx_inv.apply;
  assign seen_cmd[L2_UNIT+2] = ctx_inv.cmd;
  assign seen_epoch[L2_UNIT+2] = ctx_inv.epoch;

  // Test bookkeeping

  string test_name;
  int test_errors;
  string first_error;
  longint cycle;
  longint test_start_cycle;

  function automatic void fail(string message);
    if (test_errors == 0) first_error = message;
    test_errors++;
    if (test_errors <= 20) $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  // Knobs, set by the tests. Rates are in percent per cycle.
  int send_rate;
  int take_rate;
  int arrival_rate;
  int arrival_sync_rate;
  int work_rate;
  int work_length;
  int set_read_length;
  int set_read_minimum;
  bit hold_busy;
  bit held_shown;
  bit hold_new_work;
  bit ring_idle_knob;
  int status_rate;

  // Model of the command side, written from the specification

  queued_t queue_model[NUM_WORLDS][$];
  bit slot_model[NUM_WORLDS];
  bit slot_all_model[NUM_WORLDS];
  bit flush_waiting;
  inv_cmd_t flush_cmd;
  int passed_over[NUM_WORLDS];

  // Ring node model: arrivals to hand over and drains started
  inv_cmd_t arrivals[$];
  drain_t drains[$];
  int drains_ended;
  logic [3:0] done_count_seen;

  // Consumer model: work per unit, set reads of the L2
  work_t work[CONSUMERS][$];
  work_t set_reads[$];
  logic [CONSUMERS-1:0][1:0] pending_shown;
  logic [CONSUMERS-1:0][1:0] pending_one_back;
  logic [CONSUMERS-1:0][1:0] pending_two_back;
  logic busy_shown;
  logic held_one_back;
  logic held_two_back;
  logic epoch_seen;

  // Counters for the tests
  int sent_count;
  int taken_count;
  int apply_count;
  int bump_count;
  int flush_messages;
  longint last_flush_write;
  longint last_flush_apply;

  // Choice of the last sample, which the broadcast register shows now
  bit due_apply;
  inv_cmd_t due_cmd;
  bit due_flush;

  // Fields each opcode uses, from the command table of the interface specification
  function automatic bit same_command(inv_cmd_t seen, inv_cmd_t expected);
    if (seen.op !== expected.op || seen.world !== expected.world) return 0;
    case (expected.op)
      CMD_INV_S1_ADDR:
      return seen.vpn === expected.vpn && seen.asid === expected.asid &&
          seen.vmid === expected.vmid;
      CMD_INV_S1_ADDR_VMID, CMD_INV_S2_ADDR:
      return seen.vpn === expected.vpn && seen.vmid === expected.vmid;
      CMD_INV_ASID: return seen.asid === expected.asid && seen.vmid === expected.vmid;
      CMD_INV_VMID: return seen.vmid === expected.vmid;
      CMD_INV_STREAM: return seen.sid === expected.sid;
      default: return 1;
    endcase
  endfunction

  // Ring messages carry zeros in the fields their opcode does not use
  function automatic bit unused_zero(inv_cmd_t seen);
    inv_cmd_t mask;
    mask = '0;
    case (seen.op)
      CMD_INV_S1_ADDR: begin
        mask.vpn  = '1;
        mask.asid = '1;
        mask.vmid = '1;
      end
      CMD_INV_S1_ADDR_VMID, CMD_INV_S2_ADDR: begin
        mask.vpn  = '1;
        mask.vmid = '1;
      end
      CMD_INV_ASID: begin
        mask.asid = '1;
        mask.vmid = '1;
      end
      CMD_INV_VMID: mask.vmid = '1;
      CMD_INV_STREAM: mask.sid = '1;
      default: ;
    endcase
    mask.op = cmd_op_e'(4'hF);
    mask.world = 1'b1;
    return (seen & ~mask) == '0;
  endfunction

  function automatic string show(inv_cmd_t value);
    return $sformatf(
        "op %0d world %0d vmid %h asid %h vpn %h sid %h",
        value.op,
        value.world,
        value.vmid,
        value.asid,
        value.vpn,
        value.sid
    );
  endfunction

  function automatic bit is_flush_op(cmd_op_e op);
    return op == CMD_INV_WORLD || op == CMD_INV_ALL;
  endfunction

  function automatic inv_cmd_t random_command(bit world, bit allow_flush);
    inv_cmd_t value;
    int pick;
    value.vmid  = VMID_WIDTH'($urandom);
    value.asid  = ASID_WIDTH'($urandom);
    value.vpn   = VPN_WIDTH'({$urandom, $urandom});
    value.sid   = SID_WIDTH'($urandom);
    value.world = world;
    do begin
      pick = $urandom_range(1, 9);
    end while ((!allow_flush && is_flush_op(
        cmd_op_e'(pick)
    )) || (pick == CMD_INV_ALL && world == WORLD_NORMAL));
    value.op = cmd_op_e'(pick);
    return value;
  endfunction

  function automatic int model_free(int bank);
    return CMDQ_DEPTH - queue_model[bank].size();
  endfunction

  function automatic bit model_empty();
    return queue_model[0].size() == 0 && queue_model[1].size() == 0 && !slot_model[0] &&
        !slot_model[1] && !flush_waiting;
  endfunction

  function automatic bit work_empty();
    for (int unit = 0; unit < CONSUMERS; unit++) begin
      for (int item = 0; item < work[unit].size(); item++)
      if (work[unit][item].finish > cycle) return 0;
    end
    foreach (set_reads[item]) if (set_reads[item].finish > cycle) return 0;
    return 1;
  endfunction

  function automatic void model_reset();
    for (int bank = 0; bank < NUM_WORLDS; bank++) begin
      queue_model[bank].delete();
      slot_model[bank] = 0;
      slot_all_model[bank] = 0;
      passed_over[bank] = 0;
    end
    flush_waiting = 0;
    due_apply = 0;
    due_cmd = '0;
    due_flush = 0;
    arrivals.delete();
    drains.delete();
    drains_ended = 0;
    done_count_seen = '0;
    for (int unit = 0; unit < CONSUMERS; unit++) work[unit].delete();
    set_reads.delete();
    pending_shown = '0;
    pending_one_back = '0;
    pending_two_back = '0;
    busy_shown = 1'b0;
    held_one_back = 1'b0;
    held_two_back = 1'b0;
    epoch_seen = 1'b0;
  endfunction

  // A sent message must be the one the specification puts first: a flush
  // slot, secure bank first, or the head of a bank queue, neither bank passed
  // over twice in a row while its head waits.
  function automatic bit check_send(inv_cmd_t sent);
    int bank;
    for (bank = 0; bank < NUM_WORLDS; bank++) begin
      if (slot_model[bank]) begin
        inv_cmd_t expected;
        expected = '0;
        expected.op = slot_all_model[bank] ? CMD_INV_ALL : CMD_INV_WORLD;
        expected.world = 1'(bank);
        check(
            same_command(sent, expected), $sformatf(
            "sent %s, expected the flush message of bank %0d (%s)", show(sent), bank, show(expected)
            ));
        slot_model[bank] = 0;
        slot_all_model[bank] = 0;
        flush_messages++;
        return 1;
      end
    end
    bank = sent.world;
    if (queue_model[bank].size() == 0) begin
      fail($sformatf("sent %s with nothing queued in bank %0d", show(sent), bank));
      return 0;
    end
    check(same_command(sent, queue_model[bank][0].cmd), $sformatf(
          "sent %s, expected the head of bank %0d (%s)",
          show(
              sent
          ),
          bank,
          show(
              queue_model[bank][0].cmd
          )
          ));
    void'(queue_model[bank].pop_front());
    passed_over[bank] = 0;
    if (queue_model[!bank].size() != 0 && queue_model[!bank][0].accepted <= cycle - 2) begin
      passed_over[!bank]++;
      check(passed_over[!bank] <= 1, $sformatf("bank %0d passed over twice in a row", !bank));
    end else begin
      passed_over[!bank] = 0;
    end
    return 0;
  endfunction

  // What may be offered: the first waiting flush message, else the head of a
  // bank queue that has been in the queue for two cycles
  function automatic bit offer_allowed(inv_cmd_t offer);
    inv_cmd_t expected;
    for (int bank = 0; bank < NUM_WORLDS; bank++) begin
      if (slot_model[bank]) begin
        expected = '0;
        expected.op = slot_all_model[bank] ? CMD_INV_ALL : CMD_INV_WORLD;
        expected.world = 1'(bank);
        return same_command(offer, expected);
      end
    end
    if (queue_model[offer.world].size() == 0) return 0;
    return queue_model[offer.world][0].accepted <= cycle - 2 && same_command(
        offer, queue_model[offer.world][0].cmd
    );
  endfunction

  // Drains end in start order. A drain seen ended now was decided two samples
  // back, so no work counted before its start may have been shown then.
  function automatic void check_drain_end(int index);
    drain_t drain = drains[index];
    check(drain.bumped, $sformatf("drain %0d ended without an epoch bump", index));
    for (int unit = 0; unit < CONSUMERS; unit++) begin
      for (int item = 0; item < work[unit].size(); item++) begin
        if (work[unit][item].start <= drain.start && work[unit][item].finish > cycle - 2)
          check(0, $sformatf(
                "drain %0d (started cycle %0d) ended with unit %0d work of cycle %0d outstanding",
                index,
                drain.start,
                unit,
                work[unit][item].start
                ));
      end
    end
    foreach (set_reads[item]) begin
      if (set_reads[item].start < drain.start && set_reads[item].finish > cycle - 2)
        check(0, $sformatf(
              "drain %0d ended with the set read of cycle %0d open", index, set_reads[item].start));
    end
  endfunction

  // Monitor, reference model and the ring node and consumers played by the
  // bench. Inputs assigned at one sample are seen by kt_inv in the next cycle,
  // and what it registers then shows up at the sample after, so a bump or a
  // drain end seen now was decided on the inputs assigned two samples back.

  always @(posedge clk) begin
    bit send_fire;
    bit take_fire;
    bit sent_slot;
    bit expect_apply;
    bit model_done;
    int open_local;
    int open_remote;
    inv_cmd_t expected_cmd;
    int delta;

    cycle = cycle + 1;
    if (cycle - test_start_cycle > TEST_CYCLE_LIMIT) begin
      $display("RESULT %s FAIL watchdog after %0d cycles", test_name, TEST_CYCLE_LIMIT);
      $finish;
    end

    if (!rst_n) begin
      check(seen_apply == '0, "apply in reset");
      check(!ring.send_valid && !ring.take_ready, "ring handshake active in reset");
      model_reset();
      ring.send_ready <= 1'b0;
      ring.take_valid <= 1'b0;
      ring.sync_done <= '0;
      ring.ring_reset <= 1'b0;
      unit_busy <= '0;
      unit_pending <= '0;
    end else begin
      send_fire = ring.send_valid && ring.send_ready;
      take_fire = ring.take_valid && ring.take_ready;
      pending_two_back = pending_one_back;
      pending_one_back = pending_shown;
      held_two_back = held_one_back;
      held_one_back = held_shown;

      // Broadcast is the same at every unit
      for (int unit = 1; unit < CONSUMERS; unit++) begin
        check(
            seen_apply[unit] === seen_apply[0] && seen_epoch[unit] === seen_epoch[0] &&
                  (!seen_apply[0] || seen_cmd[unit] === seen_cmd[0]),
            $sformatf("unit %0d sees another broadcast than unit 0", unit));
      end

      // Free entries, counting commands written in earlier cycles
      for (int bank = 0; bank < NUM_WORLDS; bank++) begin
        check(cmd.free[bank] == 4'(model_free(bank)), $sformatf(
              "bank %0d free %0d, expected %0d", bank, cmd.free[bank], model_free(bank)));
      end

      // Epoch: a bump needs a waiting drain, an empty epoch to enter and every
      // set read applied before the drain's start done, and it covers the
      // drains started before it. A held busy stands for an older command.
      if (seen_epoch[0] !== epoch_seen) begin
        automatic bit any = 0;
        bump_count++;
        check(!held_two_back, "epoch bumped while a unit was busy");
        for (int unit = 0; unit < CONSUMERS; unit++) begin
          check(!pending_two_back[unit][seen_epoch[0]], $sformatf(
                "epoch %0d entered while unit %0d still counted work in it", seen_epoch[0], unit));
        end
        foreach (drains[index]) begin
          if (index >= drains_ended && !drains[index].bumped && drains[index].start <= cycle - 2)
          begin
            drains[index].bumped = 1;
            any = 1;
            foreach (set_reads[item]) begin
              if (set_reads[item].start < drains[index].start && set_reads[item].finish > cycle - 2)
                check(0, $sformatf(
                      "epoch bumped for the drain of cycle %0d with the older set read of cycle %0d open",
                      drains[index].start,
                      set_reads[item].start
                      ));
            end
          end
        end
        check(any, "epoch bumped with no drain waiting");
        epoch_seen = seen_epoch[0];
      end

      // Ended drains, in order
      delta = (int'(ring.drain_done_count) - int'(done_count_seen) + DRAIN_MODULO) % DRAIN_MODULO;
      if (delta != 0) begin
        if (drains_ended + delta > drains.size()) begin
          fail($sformatf("%0d drains ended, only %0d started", drains_ended + delta, drains.size()
               ));
        end else begin
          for (int index = drains_ended; index < drains_ended + delta; index++)
          check_drain_end(index);
        end
        drains_ended += delta;
        done_count_seen = ring.drain_done_count;
      end

      // Idle, against the model before this cycle's handshakes
      model_done = model_empty() && !due_apply && drains_ended == drains.size() && ring.idle;
      check(idle === model_done, $sformatf(
            "idle %b, expected %b (queues %0d %0d, drains %0d of %0d)",
            idle,
            model_done,
            queue_model[0].size(),
            queue_model[1].size(),
            drains_ended,
            drains.size()
            ));

      // Status pulses pass straight through
      check(cmd.sync_done === ring.sync_done && cmd.ring_reset === ring.ring_reset,
            "sync_done or ring_reset not passed through");

      // A flush written last cycle goes before every other source
      check(ring.take_ready === !flush_waiting, $sformatf(
            "take_ready %b with a flush %s", ring.take_ready, flush_waiting ? "due" : "not due"));
      check(!(flush_waiting && ring.send_valid), "local offer in the flush cycle");
      check(!(send_fire && take_fire), "local message and arrival in one cycle");
      if (ring.send_valid)
        check(unused_zero(ring.send_cmd), $sformatf(
              "offer %s has unused fields set", show(ring.send_cmd)));
      if (ring.send_valid)
        check(offer_allowed(ring.send_cmd), $sformatf("offer %s out of order", show(ring.send_cmd)
              ));

      // Expected apply
      expect_apply = 0;
      expected_cmd = '0;
      if (flush_waiting) begin
        expect_apply = 1;
        expected_cmd = flush_cmd;
      end else if (take_fire) begin
        expect_apply = ring.take_cmd.op != CMD_SYNC;
        expected_cmd = ring.take_cmd;
      end
      if (send_fire) begin
        sent_count++;
        sent_slot = check_send(ring.send_cmd);
        if (!sent_slot && ring.send_cmd.op != CMD_SYNC) begin
          expect_apply = 1;
          expected_cmd = ring.send_cmd;
        end
        if (ring.send_cmd.op == CMD_SYNC) drains.push_back('{cycle + 1, 0, 1});
      end
      if (take_fire) begin
        taken_count++;
        void'(arrivals.pop_front());
        if (ring.take_cmd.op == CMD_SYNC) drains.push_back('{cycle + 1, 0, 0});
      end
      check(seen_apply[0] === due_apply, $sformatf("apply %b, expected %b", seen_apply[0], due_apply
            ));
      if (seen_apply[0] && due_apply)
        check(same_command(seen_cmd[0], due_cmd), $sformatf(
              "applied %s, expected %s", show(seen_cmd[0]), show(due_cmd)));
      if (seen_apply[0]) apply_count++;
      if (due_flush) last_flush_apply = seen_apply[0] ? cycle : -1;
      due_apply = expect_apply;
      due_cmd   = expected_cmd;
      due_flush = flush_waiting;

      // The flush written last cycle takes effect now
      if (flush_waiting) begin
        automatic int bank = flush_cmd.world;
        automatic queued_t kept[$];
        for (int index = 0; index < queue_model[bank].size(); index++) begin
          if (queue_model[bank][index].cmd.op == CMD_SYNC) kept.push_back(queue_model[bank][index]);
        end
        queue_model[bank] = kept;
        passed_over[bank] = 0;
        if (slot_model[bank]) slot_all_model[bank] |= flush_cmd.op == CMD_INV_ALL;
        else slot_all_model[bank] = flush_cmd.op == CMD_INV_ALL;
        slot_model[bank] = 1;
        flush_waiting = 0;
      end

      // Commands written this cycle
      if (cmd.valid) begin
        if (is_flush_op(cmd.cmd.op)) begin
          flush_waiting = 1;
          flush_cmd = cmd.cmd;
          last_flush_write = cycle;
        end else begin
          check(model_free(cmd.cmd.world) > 0, "command written to a full queue");
          queue_model[cmd.cmd.world].push_back('{cmd.cmd, cycle});
        end
      end

      // Consumers: work counted in the epoch seen at its start, L2 set reads
      for (int unit = 0; unit < CONSUMERS; unit++) begin
        automatic work_t kept[$];
        for (int item = 0; item < work[unit].size(); item++)
        if (work[unit][item].finish > cycle - 3) kept.push_back(work[unit][item]);
        work[unit] = kept;
        if ($urandom_range(99) < work_rate)
          work[unit].push_back('{cycle, cycle + $urandom_range(1, work_length), seen_epoch[0]});
        if (hold_new_work && seen_epoch[0] != 1'b0)
          work[unit].push_back('{cycle, cycle + 1000000, seen_epoch[0]});
      end
      if (seen_apply[0] &&
          (seen_cmd[0].op == CMD_INV_S1_ADDR || seen_cmd[0].op == CMD_INV_S1_ADDR_VMID))
        set_reads.push_back('{cycle, cycle + $urandom_range(set_read_minimum, set_read_length), 1'b0
                            });
      begin
        automatic work_t kept_reads[$];
        foreach (set_reads[item])
        if (set_reads[item].finish > cycle - 3) kept_reads.push_back(set_reads[item]);
        set_reads = kept_reads;
      end
      pending_shown = '0;
      for (int unit = 0; unit < CONSUMERS; unit++) begin
        for (int item = 0; item < work[unit].size(); item++)
        if (work[unit][item].finish > cycle) pending_shown[unit][work[unit][item].epoch] = 1'b1;
      end
      // A held busy rises only after an apply, as a unit's busy does
      if (!hold_busy) held_shown = 1'b0;
      else if (seen_apply[0]) held_shown = 1'b1;
      busy_shown = held_shown;
      foreach (set_reads[item]) if (set_reads[item].finish > cycle) busy_shown = 1'b1;
      unit_pending <= pending_shown;
      unit_busy <= '0;
      unit_busy[L2_UNIT] <= busy_shown;

      // Ring node: arrivals, and local messages only when nothing is handed
      // over. A node keeps at most four messages of its own and two arrivals,
      // and each SYNC among them holds its place until its drain has ended.
      open_local  = 0;
      open_remote = 0;
      for (int index = drains_ended; index < drains.size(); index++) begin
        if (drains[index].local_sync) open_local++;
        else open_remote++;
      end
      if ($urandom_range(99) < arrival_rate && arrivals.size() < 4) begin
        automatic inv_cmd_t arrival;
        arrival = random_command(1'($urandom), 1);
        if ($urandom_range(99) < arrival_sync_rate) arrival.op = CMD_SYNC;
        arrivals.push_back(masked(arrival));
      end
      if (arrivals.size() != 0 && $urandom_range(
              99
          ) < take_rate && !(arrivals[0].op == CMD_SYNC && open_remote >= REMOTE_SYNCS)) begin
        ring.take_valid <= 1'b1;
        ring.take_cmd   <= arrivals[0];
        ring.send_ready <= 1'b0;
      end else begin
        ring.take_valid <= 1'b0;
        ring.take_cmd   <= '0;
        ring.send_ready <= $urandom_range(99) < send_rate && open_local < LOCAL_SYNCS;
      end
      ring.sync_done <= $urandom_range(99) < status_rate ? 2'($urandom) : 2'b00;
      ring.ring_reset <= $urandom_range(99) < status_rate ? 1'($urandom) : 1'b0;
      ring.idle <= ring_idle_knob;
    end
  end

  function automatic inv_cmd_t masked(inv_cmd_t raw);
    inv_cmd_t value;
    value = raw;
    if (value.op == CMD_SYNC) begin
      value = '0;
      value.op = CMD_SYNC;
      value.world = raw.world;
    end
    return value;
  endfunction

  // Register side, as kt_regs would drive it: a queued command is written
  // only when its bank has a free entry, which we take from the model

  task automatic write_command(inv_cmd_t value, output bit accepted);
    accepted = is_flush_op(value.op) || cmd.free[value.world] != 0;
    if (!is_flush_op(value.op))
      check((cmd.free[value.world] == 0) == (model_free(value.world) == 0), $sformatf(
            "bank %0d free %0d at a write, model has %0d",
            value.world,
            cmd.free[value.world],
            model_free(
                value.world
            )
            ));
    if (accepted) begin
      cmd.valid = 1'b1;
      cmd.cmd   = value;
    end
    @(negedge clk);
    cmd.valid = 1'b0;
    cmd.cmd   = inv_cmd_t'($urandom);
  endtask

  task automatic write_when_free(bit world, cmd_op_e op);
    while (cmd.free[world] == 0) @(negedge clk);
    write_op(world, op);
  endtask

  task automatic write_op(bit world, cmd_op_e op);
    inv_cmd_t value;
    bit accepted;
    value = random_command(world, 1);
    value.op = op;
    write_command(value, accepted);
    check(accepted, $sformatf("bank %0d op %0d not accepted", world, op));
  endtask

  // The apply of a flush is seen two samples after its write
  task automatic check_flush_applied(string label);
    repeat (2) @(negedge clk);
    check(last_flush_apply == last_flush_write + 2, $sformatf(
          "%s: flush written in cycle %0d, applied in cycle %0d",
          label,
          last_flush_write,
          last_flush_apply
          ));
  endtask

  task automatic idle_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic set_quiet_ring();
    send_rate = 0;
    take_rate = 0;
    arrival_rate = 0;
  endtask

  // Let everything drain and check that nothing is left
  task automatic settle();
    int waited;
    send_rate = 100;
    take_rate = 100;
    arrival_rate = 0;
    work_rate = 0;
    hold_busy = 0;
    hold_new_work = 0;
    ring_idle_knob = 1;
    waited = 0;
    while (!(model_empty() && arrivals.size() == 0 && drains_ended == drains.size() &&
             work_empty() && idle) && waited < SETTLE_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(waited < SETTLE_LIMIT, $sformatf(
          "did not settle: queues %0d %0d, slots %0d %0d, arrivals %0d, drains %0d of %0d, idle %b",
          queue_model[0].size(),
          queue_model[1].size(),
          slot_model[0],
          slot_model[1],
          arrivals.size(),
          drains_ended,
          drains.size(),
          idle
          ));
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    cmd.valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic begin_test(string name);
    test_name = name;
    test_errors = 0;
    first_error = "";
    test_start_cycle = cycle;
    send_rate = 60;
    take_rate = 50;
    arrival_rate = 10;
    arrival_sync_rate = 25;
    work_rate = 20;
    work_length = 30;
    set_read_length = 6;
    set_read_minimum = 1;
    hold_busy = 0;
    hold_new_work = 0;
    ring_idle_knob = 1;
    status_rate = 5;
    sent_count = 0;
    taken_count = 0;
    apply_count = 0;
    bump_count = 0;
    flush_messages = 0;
    apply_reset(3);
  endtask

  task automatic end_test();
    settle();
    if (test_errors == 0) $display("RESULT %s PASS", test_name);
    else $display("RESULT %s FAIL %s", test_name, first_error);
  endtask

  // Random traffic of both banks with every command kind
  task automatic random_traffic(int writes, int gap);
    for (int index = 0; index < writes; index++) begin
      inv_cmd_t value;
      bit accepted;
      bit world = 1'($urandom);
      value = random_command(world, $urandom_range(99) < 8);
      write_command(value, accepted);
      if ($urandom_range(99) < 5) begin
        int choice = $urandom_range(2);
        send_rate = choice == 0 ? 0 : choice == 1 ? 30 : 90;
      end
      if (gap > 0) idle_cycles($urandom_range(gap));
    end
  endtask

  // Tests

  task automatic test_free_full();
    bit accepted;
    inv_cmd_t value;
    begin_test("inv_free_full");
    set_quiet_ring();
    for (int index = 0; index < CMDQ_DEPTH; index++) begin
      value = random_command(WORLD_SECURE, 0);
      write_command(value, accepted);
      check(accepted, "secure queue full too early");
      check(cmd.free[0] == 4'(CMDQ_DEPTH - 1 - index), $sformatf(
            "secure free %0d after %0d writes", cmd.free[0], index + 1));
    end
    check(cmd.free[1] == 4'(CMDQ_DEPTH), "normal free changed");
    value = random_command(WORLD_SECURE, 0);
    write_command(value, accepted);
    check(!accepted, "ninth secure command taken");
    for (int index = 0; index < 3; index++) write_op(WORLD_NORMAL, CMD_INV_VMID);
    check(cmd.free[1] == 4'(CMDQ_DEPTH - 3), "normal free after three writes");
    write_op(WORLD_SECURE, CMD_INV_WORLD);
    idle_cycles(3);
    check(flush_messages == 0 && sent_count == 0, "sent with the ring stopped");
    send_rate = 100;
    idle_cycles(40);
    check(cmd.free[0] == 4'(CMDQ_DEPTH) && cmd.free[1] == 4'(CMDQ_DEPTH), "queues not empty");
    end_test();
  endtask

  // A secure flush with both queues full, arrivals waiting and the ring taking
  // nothing is applied two cycles after its write
  task automatic test_flush_priority();
    int secure_syncs;
    int normal_syncs;
    begin_test("inv_flush_priority");
    set_quiet_ring();
    secure_syncs = 0;
    normal_syncs = 0;
    for (int index = 0; index < CMDQ_DEPTH; index++) begin
      write_op(WORLD_SECURE, index % 3 == 2 ? CMD_SYNC : CMD_INV_S1_ADDR);
      write_op(WORLD_NORMAL, index % 4 == 3 ? CMD_SYNC : CMD_INV_ASID);
      if (index % 3 == 2) secure_syncs++;
      if (index % 4 == 3) normal_syncs++;
    end
    arrival_rate = 100;
    take_rate = 100;
    idle_cycles(5);
    for (int round = 0; round < 4; round++) begin
      write_op(WORLD_SECURE, round[0] ? CMD_INV_ALL : CMD_INV_WORLD);
      check_flush_applied("secure flush");
      idle_cycles($urandom_range(2));
    end
    write_op(WORLD_NORMAL, CMD_INV_WORLD);
    check_flush_applied("normal flush");
    arrival_rate = 0;
    idle_cycles(10);
    check(cmd.free[0] == 4'(CMDQ_DEPTH - secure_syncs), $sformatf(
          "secure free %0d after flush, expected %0d", cmd.free[0], CMDQ_DEPTH - secure_syncs));
    check(cmd.free[1] == 4'(CMDQ_DEPTH - normal_syncs), $sformatf(
          "normal free %0d after flush, expected %0d", cmd.free[1], CMDQ_DEPTH - normal_syncs));

    // Secure queue full of syncs
    for (int index = secure_syncs; index < CMDQ_DEPTH; index++) write_op(WORLD_SECURE, CMD_SYNC);
    check(cmd.free[0] == 0, "secure queue of syncs not full");
    write_op(WORLD_SECURE, CMD_INV_WORLD);
    check_flush_applied("flush over a queue of syncs");
    check(cmd.free[0] == 0, "a sync was retired");
    end_test();
  endtask

  // Merging in the slot and retirement with syncs in place
  task automatic test_flush_merge();
    begin_test("inv_flush_merge");
    arrival_rate = 0;
    for (int shape = 0; shape < 4; shape++) begin
      send_rate = 0;
      write_op(WORLD_SECURE, CMD_INV_S1_ADDR);
      write_op(WORLD_SECURE, CMD_SYNC);
      write_op(WORLD_SECURE, CMD_INV_STREAM);
      write_op(WORLD_SECURE, shape[0] ? CMD_INV_ALL : CMD_INV_WORLD);
      write_op(WORLD_SECURE, CMD_INV_VMID);
      write_op(WORLD_SECURE, CMD_SYNC);
      write_op(WORLD_SECURE, shape[1] ? CMD_INV_ALL : CMD_INV_WORLD);
      write_op(WORLD_NORMAL, CMD_INV_S2_ADDR);
      idle_cycles(2);
      check(cmd.free[0] == 4'(CMDQ_DEPTH - 2), $sformatf(
            "secure free %0d, expected two syncs kept", cmd.free[0]));
      flush_messages = 0;
      send_rate = 100;
      while (!model_empty() && cycle - last_flush_write < 400) @(negedge clk);
      check(flush_messages == 1, $sformatf("%0d flush messages, expected one", flush_messages));
    end
    // A flush after its predecessor left takes a new message
    flush_messages = 0;
    send_rate = 0;
    write_op(WORLD_NORMAL, CMD_INV_WORLD);
    send_rate = 100;
    for (int waited = 0; waited < 400 && flush_messages == 0; waited++) @(negedge clk);
    check(flush_messages == 1, "first normal flush message not sent");
    write_op(WORLD_NORMAL, CMD_INV_WORLD);
    for (int waited = 0; waited < 400 && flush_messages == 1; waited++) @(negedge clk);
    check(flush_messages == 2, $sformatf("%0d flush messages, expected two", flush_messages));
    end_test();
  endtask

  // Send order with slow acceptance, checked against the model
  task automatic test_send_order();
    begin_test("inv_send_order");
    arrival_rate = 15;
    for (int round = 0; round < 6; round++) begin
      send_rate = 20 + 15 * round;
      random_traffic(150, 2);
    end
    end_test();
  endtask

  // Drains end in order, one per SYNC sent or taken
  task automatic test_drain_order();
    int started;
    begin_test("inv_drain_order");
    arrival_sync_rate = 70;
    arrival_rate = 20;
    work_rate = 40;
    work_length = 60;
    for (int index = 0; index < 60; index++) begin
      write_when_free(1'($urandom), $urandom_range(2) == 0 ? CMD_INV_S1_ADDR : CMD_SYNC);
      idle_cycles($urandom_range(6));
    end
    settle();
    started = drains.size();
    check(started > 40, $sformatf("only %0d drains started", started));
    check(drains_ended == started, $sformatf("%0d of %0d drains ended", drains_ended, started));
    end_test();
  endtask

  // A drain waits for a busy unit, and drains that wait together share a bump
  task automatic test_drain_busy();
    int bumps;
    begin_test("inv_drain_busy");
    arrival_rate = 0;
    work_rate = 0;
    idle_cycles(5);
    hold_busy = 1;
    write_op(WORLD_SECURE, CMD_INV_VMID);
    write_op(WORLD_SECURE, CMD_SYNC);
    write_op(WORLD_NORMAL, CMD_SYNC);
    write_op(WORLD_SECURE, CMD_SYNC);
    idle_cycles(40);
    check(drains.size() == 3, $sformatf("%0d drains started", drains.size()));
    check(bump_count == 0, "epoch bumped while busy");
    check(drains_ended == 0, "drain ended while busy");
    bumps = bump_count;
    hold_busy = 0;
    idle_cycles(10);
    check(bump_count == bumps + 1, $sformatf(
          "%0d bumps for three waiting drains", bump_count - bumps));
    check(drains_ended == 3, $sformatf("%0d drains ended", drains_ended));

    // The address invalidation ahead of a sync holds it until its set read is done
    set_read_length = 60;
    write_op(WORLD_SECURE, CMD_INV_S1_ADDR);
    write_op(WORLD_SECURE, CMD_SYNC);
    idle_cycles(100);
    set_read_length = 6;
    end_test();
  endtask

  // The set read of an address invalidation applied after a sync does not hold
  // that sync's bump, but it holds the bump of the next sync. Old-epoch work
  // keeps the second sync waiting until the newer set read has started.
  task automatic test_drain_newer_set_read();
    int bumps;
    longint read_end;
    begin_test("inv_drain_newer_set_read");
    arrival_rate = 0;
    work_rate = 0;
    idle_cycles(5);
    work[0].push_back('{cycle, cycle + 150, seen_epoch[0]});
    write_op(WORLD_SECURE, CMD_SYNC);
    while (bump_count == 0 && cycle - test_start_cycle < 100) @(negedge clk);
    check(bump_count == 1, "first sync did not bump");

    write_op(WORLD_SECURE, CMD_SYNC);
    set_read_minimum = 400;
    set_read_length  = 400;
    write_op(WORLD_SECURE, CMD_INV_S1_ADDR);
    while (set_reads.size() == 0 && cycle - test_start_cycle < 200) @(negedge clk);
    check(set_reads.size() == 1, "no set read for the address invalidation");
    check(drains.size() == 2 && drains[1].start < set_reads[0].start,
          "second sync did not start before the address invalidation applied");
    read_end = set_reads[0].finish;
    set_read_minimum = 1;
    set_read_length = 6;

    // The old-epoch work ends, so the second sync bumps and both drains end
    while (drains_ended < 2 && cycle < read_end) @(negedge clk);
    idle_cycles(5);
    check(cycle < read_end, "the newer set read ended before the test could see the bump");
    check(bump_count == 2, $sformatf(
          "%0d bumps, the second sync waited for the set read of a newer command", bump_count));
    check(drains_ended == 2, $sformatf("%0d of 2 drains ended", drains_ended));

    // A third sync is younger than the address invalidation, so it waits
    bumps = bump_count;
    write_op(WORLD_SECURE, CMD_SYNC);
    idle_cycles(50);
    check(cycle < read_end, "the set read ended before the third sync was checked");
    check(bump_count == bumps, "third sync bumped before the older set read was done");
    while (cycle < read_end + 10) @(negedge clk);
    check(bump_count == bumps + 1, "third sync did not bump after the set read");
    end_test();
  endtask

  // A drain waits for the older epoch only: work of the new epoch that never
  // ends does not hold it
  task automatic test_drain_older_only();
    begin_test("inv_drain_older_only");
    arrival_rate = 0;
    work_rate = 30;
    work_length = 20;
    idle_cycles(20);
    hold_new_work = 1;
    write_op(WORLD_NORMAL, CMD_SYNC);
    idle_cycles(80);
    check(drains.size() == 1 && drains_ended == 1, $sformatf(
          "%0d of %0d drains ended with new-epoch work held", drains_ended, drains.size()));
    work_rate = 0;
    hold_new_work = 0;
    for (int unit = 0; unit < CONSUMERS; unit++) begin
      for (int item = 0; item < work[unit].size(); item++) work[unit][item].finish = cycle;
    end
    end_test();
  endtask

  // A second sync during a running drain waits for it, then bumps again
  task automatic test_drain_again();
    begin_test("inv_drain_again");
    arrival_rate = 0;
    work_rate = 50;
    work_length = 80;
    for (int round = 0; round < 20; round++) begin
      write_when_free(1'($urandom), CMD_SYNC);
      idle_cycles($urandom_range(1, 30));
    end
    work_rate = 0;
    idle_cycles(200);
    check(drains_ended == drains.size(), "drains still open");
    check(bump_count >= 2, $sformatf("%0d bumps", bump_count));
    end_test();
  endtask

  task automatic test_random();
    begin_test("inv_random");
    for (int round = 0; round < 8; round++) begin
      arrival_rate = $urandom_range(30);
      arrival_sync_rate = $urandom_range(60);
      take_rate = $urandom_range(20, 100);
      work_rate = $urandom_range(50);
      work_length = $urandom_range(5, 80);
      ring_idle_knob = 1'($urandom);
      random_traffic(300, $urandom_range(3));
    end
    end_test();
  endtask

  // Reset in mid-traffic, then a command in the first cycle after reset
  task automatic test_reset_traffic();
    begin_test("inv_reset_traffic");
    for (int round = 0; round < 12; round++) begin
      fork
        random_traffic(1000, 2);
        idle_cycles($urandom_range(20, 300));
      join_any
      disable fork;
      cmd.valid = 1'b0;
      rst_n = 1'b0;
      idle_cycles($urandom_range(1, 4));
      rst_n = 1'b1;
      check(cmd.free[0] == 4'(CMDQ_DEPTH) && cmd.free[1] == 4'(CMDQ_DEPTH),
            "queues not empty after reset");
      check(ring.drain_done_count == '0 && seen_epoch[0] == 1'b0, "drains left after reset");
      if (round % 2 == 0) begin
        write_op(WORLD_SECURE, CMD_INV_WORLD);
        check_flush_applied("flush after reset");
      end else begin
        write_op(WORLD_NORMAL, CMD_INV_S2_ADDR);
      end
    end
    end_test();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    test_start_cycle = 0;
    test_name = "startup";
    rst_n = 1'b0;
    cmd.valid = 1'b0;
    cmd.cmd = '0;
    ring.send_ready = 1'b0;
    ring.take_valid = 1'b0;
    ring.take_cmd = '0;
    ring.sync_done = '0;
    ring.ring_reset = 1'b0;
    ring.idle = 1'b1;
    unit_busy = '0;
    unit_pending = '0;
    model_reset();
    @(negedge clk);

    test_free_full();
    test_flush_priority();
    test_flush_merge();
    test_send_order();
    test_drain_order();
    test_drain_busy();
    test_drain_newer_set_read();
    test_drain_older_only();
    test_drain_again();
    test_random();
    test_reset_traffic();
    $finish;
  end
endmodule
