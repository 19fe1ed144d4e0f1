// Reference model and scoreboard of the ring unit testbench
package tb_ring_pkg;
  import kt_pkg::*;

  localparam int NODES = 4;
  localparam int SERIAL_WIDTH = 20;

  // Random numbers, one fixed-seed stream for the whole testbench
  int unsigned random_state = 32'h1;

  function automatic void random_seed(int unsigned seed);
    random_state = seed == 0 ? 32'h1 : seed;
  endfunction

  function automatic int unsigned random_next();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int random_below(int limit);
    return int'(random_next() % unsigned'(limit));
  endfunction

  function automatic bit random_percent(int percent);
    return random_below(100) < percent;
  endfunction

  // Behaviour of each command-side model. Slot NODES is the model beside the
  // node that the directed tests drive.
  typedef struct {
    int command_percent;
    int sync_percent;
    int flush_percent;
    int apply_percent;
    int drain_max;
    int long_drain_percent;
    int long_drain;
  } behaviour_t;

  behaviour_t behaviour[NODES+1];

  typedef struct {
    int bank;
    cmd_op_e op;
  } write_t;

  write_t directed_writes[$];

  // Every command carries its node and a serial in the page number, so that
  // a copy on the ring can be traced to the command it came from
  function automatic int command_origin(inv_cmd_t cmd);
    return int'(cmd.vpn[SERIAL_WIDTH+:NODE_WIDTH]);
  endfunction

  function automatic int command_serial(inv_cmd_t cmd);
    return int'(cmd.vpn[SERIAL_WIDTH-1:0]);
  endfunction

  typedef struct {
    inv_cmd_t cmd;
    longint sent_at;
    bit sent;
    bit lost_ok;
    bit duplicate_ok;
    int applied[NODES];
    longint first_applied[NODES];
  } inv_record_t;

  typedef struct {
    longint sent_at;
    int first_inv;
    int last_inv;
    int drain;
  } sync_record_t;

  typedef struct {
    int origin;
    longint taken_at;
    int drain;
  } sync_take_t;

  // A drain ends at done_at, or is lost with its node in a reset
  typedef struct {
    longint started_at;
    longint done_at;
  } drain_t;

  longint now;
  string test_name;
  int errors;
  string first_error;

  inv_record_t invs[NODES][int];
  int sent_order[NODES][$];
  int reset_floor[NODES];
  sync_record_t syncs[NODES][NUM_WORLDS][$];
  sync_take_t sync_takes[NODES][$];
  drain_t drains[NODES][$];
  longint resets[NODES][$];
  ring_msg_t out_log[NODES][$];
  int log_position[NODES][NODES];

  // Waits of new commands, in messages the node took into its buffer from the
  // first cycle in which the command could enter but for the free slots, and
  // in ring_out handshakes after the last of them. The bound is the one of
  // the ring protocol for a ring without resets.
  localparam int TURN_BOUND = 34;
  localparam int TURN_HANDSHAKES = 2;

  int turn_wait_max;
  int turn_handshakes_max;
  int turn_waits;
  int turn_reset_wait_max;

  function automatic void note_turn_wait(int node, int forwarded, int handshakes, bit bounded);
    if (!bounded) begin
      if (forwarded > turn_reset_wait_max) turn_reset_wait_max = forwarded;
      return;
    end
    turn_waits++;
    if (forwarded > turn_wait_max) turn_wait_max = forwarded;
    if (handshakes > turn_handshakes_max) turn_handshakes_max = handshakes;
    if (forwarded > TURN_BOUND) begin
      fail($sformatf(
           "node %0d command waited %0d forwarded messages, bound %0d", node, forwarded, TURN_BOUND
           ));
    end
    if (handshakes > TURN_HANDSHAKES) begin
      fail($sformatf(
           "node %0d command waited %0d ring_out handshakes after its last forwarded message",
           node,
           handshakes
           ));
    end
  endfunction

  // Events that the random runs must reach, counted over all runs
  int covers[string];

  function automatic void cover_event(string name);
    if (covers.exists(name)) covers[name]++;
    else covers[name] = 1;
  endfunction

  // Statistics of a run
  int count_sent_invs;
  int count_sent_syncs;
  int count_completed;
  int count_applied;
  int count_duplicates;
  int count_resets;
  int count_ring_resets;

  function automatic void fail(string message);
    if (errors == 0) first_error = message;
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s", test_name, now, message);
  endfunction

  function automatic void clear(string name);
    test_name = name;
    errors = 0;
    first_error = "";
    for (int node = 0; node < NODES; node++) begin
      invs[node].delete();
      sent_order[node].delete();
      reset_floor[node] = 0;
      for (int bank = 0; bank < NUM_WORLDS; bank++) syncs[node][bank].delete();
      sync_takes[node].delete();
      drains[node].delete();
      resets[node].delete();
      out_log[node].delete();
      for (int other = 0; other < NODES; other++) log_position[node][other] = 0;
    end
    count_sent_invs = 0;
    count_sent_syncs = 0;
    count_completed = 0;
    count_applied = 0;
    count_duplicates = 0;
    count_resets = 0;
    count_ring_resets = 0;
    turn_wait_max = 0;
    turn_handshakes_max = 0;
    turn_waits = 0;
    turn_reset_wait_max = 0;
  endfunction

  function automatic int start_drain(int node);
    drains[node].push_back('{started_at: now, done_at: -1});
    return drains[node].size() - 1;
  endfunction

  function automatic void end_drain(int node, int drain);
    drains[node][drain].done_at = now;
  endfunction

  function automatic bit drain_ended(int node, int drain);
    return drains[node][drain].done_at >= 0;
  endfunction

  // A reset loses the node's commands, drains and unreturned messages
  function automatic void note_reset(int node);
    count_resets++;
    resets[node].push_back(now);
    for (int i = 0; i < drains[node].size(); i++) begin
      if (drains[node][i].done_at < 0) drains[node][i].done_at = now;
    end
    for (int bank = 0; bank < NUM_WORLDS; bank++) syncs[node][bank].delete();
    foreach (invs[node][serial]) invs[node][serial].lost_ok = 1'b1;
    reset_floor[node] = sent_order[node].size();
  endfunction

  // Another node's RESET makes this node send its unreturned messages again.
  // The RESET is still on the input link in the cycle of the pulse.
  function automatic void note_ring_reset(int node, ring_msg_t msg);
    count_ring_resets++;
    if (msg.msg_type != RING_RESET || int'(msg.origin) == node) begin
      fail($sformatf("node %0d reported a RESET that is not on its input (%h)", node, msg));
    end else begin
      check_order(node, msg);
    end
    foreach (invs[node][serial]) invs[node][serial].duplicate_ok = 1'b1;
  endfunction

  function automatic void note_send(int node, inv_cmd_t cmd, int drain);
    if (cmd.op == CMD_SYNC) begin
      count_sent_syncs++;
      syncs[node][cmd.world].push_back('{sent_at: now, first_inv: reset_floor[node],
                                       last_inv: sent_order[node].size(), drain: drain});
    end else begin
      int serial = command_serial(cmd);
      count_sent_invs++;
      if (command_origin(cmd) != node) fail($sformatf("node %0d sends a command of another", node));
      if (invs[node].exists(serial) && invs[node][serial].sent) begin
        fail($sformatf("node %0d command %0d offered twice", node, serial));
      end
      invs[node][serial] = '{
          cmd: cmd,
          sent_at: now,
          sent: 1'b1,
          lost_ok: 1'b0,
          duplicate_ok: 1'b0,
          applied: '{default: 0},
          first_applied: '{default: -1}
      };
      sent_order[node].push_back(serial);
    end
  endfunction

  // Link monitor: each message an origin puts on its own output link
  function automatic void note_link(int node, ring_msg_t msg);
    if (int'(msg.origin) == node) out_log[node].push_back(msg);
  endfunction

  // The phase belongs to the link, and the turn bits are set on the way
  function automatic bit same_message(ring_msg_t a, ring_msg_t b);
    a.phase = 1'b0;
    b.phase = 1'b0;
    a.turn  = '0;
    b.turn  = '0;
    return a == b;
  endfunction

  // Copies from one origin reach every node as a subsequence of what the
  // origin put on its output link: a reset may lose copies, never reorder them
  function automatic void check_order(int node, ring_msg_t msg);
    int origin = int'(msg.origin);
    int position = log_position[node][origin];
    while (position < out_log[origin].size() && !same_message(
        out_log[origin][position], msg
    )) begin
      position++;
    end
    if (position == out_log[origin].size()) begin
      fail($sformatf(
           "node %0d took a message of node %0d out of order or never sent (%h)", node, origin, msg
           ));
    end else begin
      log_position[node][origin] = position + 1;
    end
  endfunction

  function automatic void note_take(int node, inv_cmd_t cmd, ring_msg_t msg, int drain);
    int origin = int'(msg.origin);
    if (origin == node) begin
      fail($sformatf("node %0d handed over its own message", node));
      return;
    end
    check_order(node, msg);
    if (msg.msg_type == RING_SYNC) begin
      if (cmd.op != CMD_SYNC) fail($sformatf("node %0d SYNC handed over as op %0d", node, cmd.op));
      sync_takes[node].push_back('{origin: origin, taken_at: now, drain: drain});
    end else if (msg.msg_type == RING_INV) begin
      int serial = command_serial(cmd);
      if (command_origin(
              cmd
          ) != origin || !invs[origin].exists(
              serial
          ) || !invs[origin][serial].sent) begin
        fail($sformatf("node %0d applied an INV that node %0d never sent", node, origin));
        return;
      end
      if (invs[origin][serial].cmd != cmd) begin
        fail($sformatf(
             "node %0d applied INV %0d of node %0d with other fields", node, serial, origin));
      end
      count_applied++;
      if (invs[origin][serial].applied[node] > 0) count_duplicates++;
      invs[origin][serial].applied[node]++;
      if (invs[origin][serial].first_applied[node] < 0) begin
        invs[origin][serial].first_applied[node] = now;
      end
    end else begin
      fail($sformatf("node %0d handed over a message of kind %0d", node, msg.msg_type));
    end
  endfunction

  // A completed sync: every other node has applied the INVs its origin sent
  // before it, and has since ended a drain for a SYNC of that origin or been
  // reset. The origin has ended its own drain for the SYNC.
  function automatic void note_sync_done(int node, int bank);
    sync_record_t sync;
    count_completed++;
    if (syncs[node][bank].size() == 0) begin
      fail($sformatf("node %0d bank %0d completed a sync it did not send", node, bank));
      return;
    end
    sync = syncs[node][bank].pop_front();
    if (!drain_ended(node, sync.drain)) begin
      fail($sformatf("node %0d completed a sync before its own drain ended", node));
    end
    for (int other = 0; other < NODES; other++) begin
      longint needed;
      bit drained;
      if (other == node) continue;
      needed = sync.sent_at;
      for (int i = sync.first_inv; i < sync.last_inv; i++) begin
        inv_record_t inv = invs[node][sent_order[node][i]];
        if (inv.applied[other] == 0) begin
          fail($sformatf(
               "node %0d completed a sync before node %0d applied INV %0d",
               node,
               other,
               sent_order[node][i]
               ));
        end else if (inv.first_applied[other] > needed) begin
          needed = inv.first_applied[other];
        end
      end
      drained = 1'b0;
      foreach (sync_takes[other][i]) begin
        if (sync_takes[other][i].origin == node && sync_takes[other][i].taken_at >= needed &&
            drain_ended(
                other, sync_takes[other][i].drain
            )) begin
          drained = 1'b1;
        end
      end
      foreach (resets[other][i]) begin
        if (resets[other][i] >= needed) drained = 1'b1;
      end
      if (!drained) begin
        fail($sformatf("node %0d completed a sync before node %0d drained for it", node, other));
      end
    end
  endfunction

  // End of a run: every sync that no reset of its origin lost has completed,
  // and every INV reached every other node, once unless it was sent again
  function automatic void final_checks();
    for (int node = 0; node < NODES; node++) begin
      for (int bank = 0; bank < NUM_WORLDS; bank++) begin
        if (syncs[node][bank].size() != 0) begin
          fail($sformatf(
               "node %0d bank %0d has %0d syncs that never completed",
               node,
               bank,
               syncs[node][bank].size()
               ));
        end
      end
      foreach (invs[node][serial]) begin
        for (int other = 0; other < NODES; other++) begin
          if (other == node) continue;
          if (invs[node][serial].applied[other] == 0 && !invs[node][serial].lost_ok) begin
            fail($sformatf("INV %0d of node %0d never applied at node %0d", serial, node, other));
          end
          if (invs[node][serial].applied[other] > 1 && !invs[node][serial].duplicate_ok) begin
            fail($sformatf(
                 "INV %0d of node %0d applied %0d times at node %0d",
                 serial,
                 node,
                 invs[node][serial].applied[other],
                 other
                 ));
          end
        end
      end
    end
  endfunction
endpackage
