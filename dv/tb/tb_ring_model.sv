// Ring model: the three other instances of the shootdown ring, with checks of the instance's side
module tb_ring_model #(
    parameter int INSTANCE_PERIOD = 10,
    parameter int INSTANCE_SETTLE = 15
) (
    input logic clk,
    input logic neighbour_clk,
    input logic instance_rst_n,
    input logic [1:0] node_id,
    input longint open_work_since,
    output logic in_req,
    input logic in_ack,
    output logic [kt_pkg::RING_DATA_WIDTH-1:0] in_data,
    input logic out_req,
    output logic out_ack,
    input logic [kt_pkg::RING_DATA_WIDTH-1:0] out_data
);
  import tb_pkg::*;

  localparam int NODES = 3;
  localparam int SYNC_DEPTH = 8;

  localparam bit [1:0] KIND_NULL = 2'd0;
  localparam bit [1:0] KIND_INV = 2'd1;
  localparam bit [1:0] KIND_SYNC = 2'd2;
  localparam bit [1:0] KIND_RESET = 2'd3;

  typedef struct packed {
    logic [3:0]  turn;
    logic        phase;
    logic [28:0] page;
    logic [13:0] vmid;
    logic [15:0] asid;
    logic [7:0]  sid;
    logic        world;
    logic [3:0]  opcode;
    logic [7:0]  seq;
    logic [1:0]  origin;
    logic [1:0]  kind;
  } message_t;

  typedef struct {
    message_t message;
    longint ready;
    int unsigned uid;
    int incarnation;
  } item_t;

  typedef struct {
    message_t message;
    int unsigned uid;
  } own_t;

  typedef struct {
    message_t message;
    bit droppable;
    longint offered;
  } forward_t;

  typedef struct {
    message_t message;
    bit resend_allowed;
    longint returned;
  } instance_entry_t;

  // Knobs
  int unsigned forward_min = 1;
  int unsigned forward_max = 8;
  int unsigned drain_min[NODES] = '{0, 0, 0};
  int unsigned drain_max[NODES] = '{16, 16, 16};
  int unsigned take_delay_min = 0;
  int unsigned take_delay_max = 3;
  int unsigned out_sync_stages = 2;
  int unsigned in_sync_stages = 2;
  bit held = 1'b0;
  bit flood = 1'b0;
  bit node_stopped[NODES] = '{default: 1'b0};
  bit expect_reset_message = 1'b1;
  bit lose_ack_in_reset = 1'b0;
  bit trace = 1'b0;

  // A neighbour with a clock of its own waits after its reset until a handshake that the reset
  // cut short can no longer move. We wait settle_cycles of our clock and at least
  // SETTLE_INSTANCE_CYCLES of the instance's, so that an instance ack raised for our old req is
  // seen before we offer again at any clock ratio.
  localparam int SETTLE_INSTANCE_CYCLES = 6;
  bit own_clock = 1'b0;
  int unsigned settle_cycles = 15;
  longint settle_end_cycle[NODES] = '{default: 0};
  longint settle_end_time[NODES] = '{default: 0};

  // Neighbour cycles, equal to the instance's cycles while the neighbours run on clk
  longint ring_cycle = 0;

  always @(posedge neighbour_clk) ring_cycle <= ring_cycle + 1;

  function automatic bit link_settling(int node);
    return own_clock &&
        (ring_cycle < settle_end_cycle[node] || longint'($time) < settle_end_time[node]);
  endfunction

  initial trace = $test$plusargs("ring_trace");

  // Model nodes: forwarding queues, origin tables, fences and resets
  item_t queue[NODES][$];
  own_t own[NODES][$];
  bit [7:0] next_seq[NODES] = '{default: 8'd0};
  bit [7:0] generation[NODES] = '{default: 8'd0};
  bit fenced[NODES] = '{default: 1'b0};
  bit in_reset[NODES] = '{default: 1'b0};
  longint reset_end[NODES];
  bit ring_reset_seen[NODES] = '{default: 1'b0};
  bit returned[int unsigned];
  int unsigned next_uid = 1;

  // Turns. By default a model node enters its messages without waiting for free slots, so it
  // never becomes hungry and never sets a turn bit. It passes the bits on, yields as an instance
  // does, and holds its new messages while it yields.
  localparam int TURN_WAIT = 4;
  localparam int TABLE_ENTRIES = 4;
  bit [3:0] yield_to[NODES] = '{default: 4'd0};
  item_t waiting[NODES][$];

  // With turn_rule set a model node enters a test message only into an empty queue and with a
  // free table entry, counts the messages it takes while one waits, and once hungry marks what it
  // takes. Every entry is checked against TURN_BOUND, the longest wait in taken messages that the
  // turn rule allows.
  localparam int TURN_BOUND = 34;
  bit turn_rule = 1'b0;
  int unsigned turn_count[NODES] = '{default: 0};
  bit hungry[NODES] = '{default: 1'b0};
  int unsigned hungry_turns[NODES] = '{default: 0};
  int unsigned worst_turn_wait[NODES] = '{default: 0};
  int unsigned turns_asked_of_instance = 0;

  // The instance as seen from its links
  int incarnation = 0;
  bit instance_fenced = 1'b1;
  longint fence_lifted = 0;
  bit reset_sent = 1'b0;
  longint reset_left = -1;
  longint instance_released = 0;
  bit [7:0] instance_seq = 8'd0;
  instance_entry_t instance_table[$];
  forward_t expected_forward[$];
  forward_t fenced_sends[$];
  int unsigned extra_resets = 0;
  message_t stale_link_data;
  bit stale_link = 1'b0;
  bit rst_seen = 1'b0;

  // Messages the instance forwarded since its last own message. It may set
  // its turn bit only once it has forwarded TURN_WAIT of them.
  int unsigned forwarded_since_own = 0;

  // Counts for tests
  int unsigned sent_by_instance[4] = '{default: 0};
  int unsigned returned_to_instance[4] = '{default: 0};
  int unsigned forwarded_by_instance[4] = '{default: 0};
  int unsigned syncs_returned = 0;
  message_t last_from_instance;
  int unsigned violations = 0;

  // A test that places a neighbour outside the RING_SETTLE rule on purpose sets
  // expect_settle_breach. The late ack is then counted, and the link faults that follow it are
  // shown without failing the test until the instance is reset again.
  bit expect_settle_breach = 1'b0;
  int unsigned settle_breaches = 0;
  int breach_incarnation = -1;

  function automatic void violation(string message);
    if (expect_settle_breach && breach_incarnation == incarnation) begin
      $display("INFO ring after the late ack: %s (neighbour cycle %0d)", message, ring_cycle);
      return;
    end
    violations++;
    fail($sformatf("ring: %s (neighbour cycle %0d)", message, ring_cycle));
  endfunction

  function automatic bit [1:0] origin_of(int node);
    return 2'(node_id + 2'(node) + 2'd1);
  endfunction

  function automatic string show(message_t message);
    string kinds[4] = '{"kind0", "INV", "SYNC", "RESET"};
    return $sformatf(
        "%s origin %0d seq %0d op %0d world %0d",
        kinds[message.kind],
        message.origin,
        message.seq,
        message.opcode,
        message.world
    );
  endfunction

  // Field rules. An INV carries the command registers, and the fields that its opcode does not
  // use are zero.
  function automatic void check_fields(message_t message, string where);
    bit bad;
    bad = 1'b0;
    case (message.kind)
      KIND_INV: begin
        case (message.opcode)
          4'd1: bad = message.sid != 0;
          4'd2, 4'd3: bad = message.sid != 0 || message.asid != 0;
          4'd4: bad = message.sid != 0 || message.page != 0;
          4'd5: bad = message.sid != 0 || message.page != 0 || message.asid != 0;
          4'd6:
          bad = message.sid != 0 || message.page != 0 || message.asid != 0 || message.vmid != 0;
          4'd7: bad = message.page != 0 || message.asid != 0 || message.vmid != 0;
          4'd8: bad = {message.sid, message.page, message.asid, message.vmid, message.world} != 0;
          default: bad = 1'b1;
        endcase
      end
      KIND_SYNC:
      bad = {message.page, message.vmid, message.asid, message.sid, message.world,
                        message.opcode} != 0;
      KIND_RESET:
      bad = {message.page, message.vmid, message.asid, message.sid, message.world,
                         message.opcode} != 0;
      default: bad = 1'b1;
    endcase
    if (bad) violation($sformatf("%s carries an illegal message %h", where, message));
  endfunction

  function automatic void push(int node, item_t item, int unsigned extra = 0);
    item.ready = ring_cycle + longint'(pick(forward_min, forward_max)) + longint'(extra);
    queue[node].push_back(item);
  endfunction

  function automatic item_t make_item(message_t message, int incarnation_in = -1);
    item_t item;
    item.message = message;
    item.ready = 0;
    item.uid = next_uid++;
    item.incarnation = incarnation_in;
    return item;
  endfunction

  function automatic message_t own_message(int node, bit [1:0] kind);
    message_t message;
    message = '0;
    message.kind = kind;
    message.origin = origin_of(node);
    if (kind != KIND_RESET) begin
      message.seq = next_seq[node];
      next_seq[node]++;
    end else begin
      message.seq = generation[node];
    end
    return message;
  endfunction

  // A RESET of another node: forward it, then send again every own message not yet returned,
  // each SYNC under a new number
  function automatic void take_foreign_reset(int node, item_t item);
    push(node, item);
    ring_reset_seen[node] = 1'b1;
    foreach (own[node][i]) begin
      item_t copy;
      if (own[node][i].message.kind == KIND_SYNC) begin
        own[node][i].message.seq = next_seq[node];
        next_seq[node]++;
      end
      copy = make_item(own[node][i].message);
      copy.uid = own[node][i].uid;
      push(node, copy);
    end
    if (fenced[node]) push(node, make_item(own_message(node, KIND_RESET)));
  endfunction

  function automatic void note_turns(int node, message_t message);
    if (message.kind == KIND_RESET) yield_to[node] = '0;
    else yield_to[node][message.origin] = 1'b0;
    yield_to[node] |= message.turn & ~(4'd1 << origin_of(node));
  endfunction

  // The turn bits change on the way, so messages are compared without them
  function automatic bit same_fields(message_t a, message_t b);
    a.turn = '0;
    b.turn = '0;
    return a == b;
  endfunction

  function automatic void own_return(int node, item_t item);
    if (item.message.kind == KIND_RESET) begin
      if (generation_current(node, item.message)) fenced[node] = 1'b0;
      return;
    end
    if (fenced[node]) return;
    foreach (own[node][i]) begin
      if (own[node][i].message.seq == item.message.seq) begin
        if (own[node][i].message.kind != item.message.kind) begin
          violation($sformatf("%s came back with the number of another kind", show(item.message)));
        end else if (!same_fields(own[node][i].message, item.message)) begin
          violation($sformatf(
                    "%s came back changed from %s", show(item.message), show(own[node][i].message)
                    ));
        end
        returned[own[node][i].uid] = 1'b1;
        own[node].delete(i);
        return;
      end
    end
  endfunction

  // A model node takes a message from its upstream link
  function automatic void receive(int node, item_t item);
    if (trace)
      $display("TRACE %0d ring node %0d takes %s", cycle, origin_of(node), show(item.message));
    note_turns(node, item.message);
    if (item.message.origin == origin_of(node)) begin
      own_return(node, item);
      return;
    end
    if (turn_rule) begin
      if (hungry[node]) item.message.turn[origin_of(node)] = 1'b1;
      if (turn_eligible(node)) turn_count[node]++;
    end
    case (item.message.kind)
      KIND_SYNC: push(node, item, pick(drain_min[node], drain_max[node]));
      KIND_RESET: take_foreign_reset(node, item);
      default: push(node, item);
    endcase
  endfunction

  function automatic bit turn_eligible(int node);
    return waiting[node].size() != 0 && !in_reset[node] && !fenced[node] &&
        own[node].size() < TABLE_ENTRIES;
  endfunction

  // A waiting message enters by the buffer rule, and a hungry node ignores its yields
  function automatic void turn_enter(int node);
    item_t item;
    if (turn_count[node] >= TURN_WAIT && yield_to[node] == '0 && !hungry[node]) begin
      hungry[node] = 1'b1;
      hungry_turns[node]++;
    end
    if (!turn_eligible(node) || queue[node].size() != 0 || (yield_to[node] != '0 && !hungry[node]))
      return;
    if (turn_count[node] > worst_turn_wait[node]) worst_turn_wait[node] = turn_count[node];
    if (turn_count[node] > TURN_BOUND) begin
      violation($sformatf(
                "model node %0d entered its message after %0d taken messages, past the bound of %0d",
                origin_of(
                    node
                ),
                turn_count[node],
                TURN_BOUND
                ));
    end
    item = waiting[node].pop_front();
    own[node].push_back('{message: item.message, uid: item.uid});
    push(node, item);
    turn_count[node] = 0;
    hungry[node] = 1'b0;
  endfunction

  function automatic bit head_ready(int node);
    return queue[node].size() != 0 && queue[node][0].ready <= ring_cycle && !held &&
        !node_stopped[node] && !in_reset[node];
  endfunction

  function automatic bit can_take(int node);
    return !held && !node_stopped[node] && !in_reset[node];
  endfunction

  // Instance side: its own messages

  function automatic void fence_violation(message_t message);
    violation($sformatf("instance sent %s while fenced after its reset", show(message)));
  endfunction

  function automatic message_t without_instance_turn(message_t message);
    message.turn[node_id] = 1'b0;
    return message;
  endfunction

  function automatic void instance_own(message_t message, int sent_incarnation, longint rise);
    forwarded_since_own = 0;
    if (message.turn != '0) violation($sformatf("instance sent %s with turn bits", show(message)));
    if (message.kind == KIND_RESET) begin
      if (sent_incarnation != incarnation) return;
      check_instance_generation(message);
      if (!reset_sent) begin
        reset_sent = 1'b1;
        reset_left = rise;
      end else if (extra_resets != 0) begin
        extra_resets--;
      end
      return;
    end

    // A message loaded before the last reset may still be taken, and is not checked
    if (sent_incarnation != incarnation) return;
    if (!reset_sent) violation($sformatf("instance sent %s before its RESET", show(message)));

    // The fence may have ended a cycle before we record its RESET as delivered, so the check of
    // a message taken meanwhile waits for that record
    if (instance_fenced)
      fenced_sends.push_back('{message: message, droppable: 1'b0, offered: rise});
    else if (rise <= fence_lifted) fence_violation(message);

    if (message.seq == instance_seq) begin
      instance_entry_t entry;
      instance_seq++;
      entry.message = message;
      entry.resend_allowed = 1'b0;
      entry.returned = -1;
      instance_table.push_back(entry);
      return;
    end
    foreach (instance_table[i]) begin
      if (instance_table[i].message == message && instance_table[i].resend_allowed) begin
        instance_table[i].resend_allowed = 1'b0;
        return;
      end
    end
    violation($sformatf(
              "instance sent %s out of sequence, next number %0d", show(message), instance_seq));
  endfunction

  // Instance side: a message of another origin must leave in the order it arrived
  function automatic void instance_forward(message_t message, longint open_at_rise);
    int found;
    found = -1;
    if (message.turn[node_id] && forwarded_since_own < TURN_WAIT) begin
      violation($sformatf(
                "instance set its turn bit on %s after forwarding only %0d messages",
                show(
                    message
                ),
                forwarded_since_own
                ));
    end
    forwarded_since_own++;
    message = without_instance_turn(message);
    foreach (expected_forward[i]) begin
      if (expected_forward[i].message == message) begin
        found = i;
        break;
      end
      if (!expected_forward[i].droppable) break;
    end
    if (stale_link && message == without_instance_turn(stale_link_data) && found < 0) begin
      stale_link = 1'b0;
      return;
    end
    if (found < 0) begin
      foreach (expected_forward[i]) begin
        if (expected_forward[i].message == message) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        violation($sformatf("instance forwarded %s without taking it", show(message)));
        return;
      end
      violation($sformatf(
                "instance forwarded %s after dropping %s",
                show(
                    message
                ),
                show(
                    expected_forward[0].message
                )
                ));
    end

    // Own messages not returned when the instance took this RESET may be sent again after it,
    // also those still in its buffer then. A return offered before the RESET was taken first,
    // because both came on ring_in.
    if (message.kind == KIND_RESET) begin
      for (int i = instance_table.size() - 1; i >= 0; i--) begin
        if (instance_table[i].returned >= 0 &&
            instance_table[i].returned < expected_forward[found].offered) begin
          instance_table.delete(i);
        end
      end

      // Each SYNC still out takes the next number in table order, also one that an earlier RESET
      // renumbered and that has not gone out again since, so the instance may skip that number.
      // A copy that came back after the RESET carried the old number and was stale.
      foreach (instance_table[i]) begin
        instance_table[i].resend_allowed = 1'b1;
        if (instance_table[i].message.kind == KIND_SYNC) begin
          instance_table[i].message.seq = instance_seq;
          instance_table[i].returned = -1;
          instance_seq++;
        end
      end
    end

    if (message.kind == KIND_SYNC) begin
      if (open_at_rise <= expected_forward[found].offered) begin
        violation($sformatf(
                  "instance forwarded %s with work from cycle %0d open, older than the SYNC (%0d)",
                  show(
                      message
                  ),
                  open_at_rise,
                  expected_forward[found].offered
                  ));
      end
      kt_ref_sync_pkg::ring_sync_done(message.origin, expected_forward[found].offered, cycle);
    end
    repeat (found + 1) void'(expected_forward.pop_front());
  endfunction

  // Instance side: a message the ring model has delivered on ring_in
  function automatic void delivered(item_t item, longint offered, longint acked);
    bit droppable;
    message_t message;
    message   = item.message;
    droppable = !reset_sent || acked <= reset_left + 3;
    if (trace) begin
      $display("TRACE %0d instance takes %s%s", cycle, show(message),
               droppable ? " (may drop)" : "");
    end
    if ((message.turn & ~(4'd1 << node_id)) != '0) turns_asked_of_instance++;
    if (message.origin == node_id) begin
      returned_to_instance[message.kind]++;
      if (droppable || item.incarnation != incarnation) return;
      if (message.kind == KIND_RESET) begin
        if (instance_fenced) begin
          instance_fenced = 1'b0;
          fence_lifted = offered + 1;
          foreach (fenced_sends[i]) begin
            if (fenced_sends[i].offered <= fence_lifted) fence_violation(fenced_sends[i].message);
          end
          fenced_sends.delete();
        end
        return;
      end
      if (message.kind == KIND_SYNC) syncs_returned++;
      foreach (instance_table[i]) begin
        if (instance_table[i].message.seq == message.seq && instance_table[i].returned < 0) begin
          instance_table[i].returned = offered;
          break;
        end
      end
      while (instance_table.size() > 64 && instance_table[0].returned >= 0) begin
        void'(instance_table.pop_front());
      end
      return;
    end

    expected_forward.push_back('{message: message, droppable: droppable, offered: offered});
    if (droppable) return;
    case (message.kind)
      KIND_INV: begin
        kt_ref_sync_pkg::ring_invalidation(message.origin, message.opcode, message.world,
                                           message.page, message.asid, message.vmid, message.sid,
                                           cycle);
      end
      KIND_RESET: begin
        kt_ref_pkg::ring_reset_seen = '{1'b1, 1'b1};
        if (instance_fenced) extra_resets++;
      end
      default: ;
    endcase
  endfunction

  // Link rule: settle. A model node acts on neither link for MODEL_SETTLE
  // cycles after its reset, as the instance does for RING_SETTLE.
  localparam int MODEL_SETTLE = 15;

  function automatic bit link_settled(int node);
    return !in_reset[node] && !link_settling(node) &&
        ring_cycle >= reset_end[node] + longint'(MODEL_SETTLE);
  endfunction

  // Link rule: phase. The phase belongs to the link, so messages are kept
  // without it and it is added when offered and removed when taken. Our
  // receiver on ring_out keeps its last phase across its resets.
  bit in_phase = 1'b0;
  bit out_last_phase = 1'b0;

  function automatic message_t link_strip(message_t message);
    message.phase = 1'b0;
    return message;
  endfunction

  function automatic message_t link_offer(message_t message);
    in_phase = !in_phase;
    message.phase = in_phase;
    return message;
  endfunction

  // Takes the offer unless it is a null or a repeat, which are acknowledged
  // and dropped
  function automatic bit link_take(message_t message);
    bit fresh;
    fresh = message.phase != out_last_phase;
    out_last_phase = message.phase;
    return fresh && message.kind != KIND_NULL;
  endfunction

  // Link rule: null first. After a reset of the offering node its first
  // handshake is a null, and the instance's first offer after its own reset
  // must be one. A null carries zero in every field but its phase.
  bit in_null_due = 1'b1;
  bit offering_null = 1'b0;
  int null_checked_incarnation = 0;

  function automatic void link_check_offer(message_t message, int rise_incarnation);
    if (message.kind == KIND_NULL && link_strip(message) != '0) begin
      violation($sformatf("instance sent a null with fields set (%h)", message));
    end
    if (rise_incarnation == incarnation && null_checked_incarnation != incarnation) begin
      null_checked_incarnation = incarnation;
      if (message.kind != KIND_NULL) begin
        violation($sformatf("instance's first offer after reset is %s, not a null", show(message)));
      end
    end
  endfunction

  // Link rule: RESET generation. A model node steps its generation as it
  // leaves reset, and only its own RESET of that generation ends its fence.
  // The instance's RESETs of one reset carry one generation, and a new reset
  // a new one.
  int instance_generation_incarnation = -1;
  bit [7:0] instance_generation;

  function automatic bit generation_current(int node, message_t message);
    return message.seq == generation[node];
  endfunction

  function automatic void check_instance_generation(message_t message);
    if (instance_generation_incarnation == incarnation) begin
      if (message.seq != instance_generation) begin
        violation($sformatf(
                  "instance RESETs of one reset carry generations %0d and %0d",
                  instance_generation,
                  message.seq
                  ));
      end
    end else begin
      if (instance_generation_incarnation >= 0 && message.seq == instance_generation) begin
        violation($sformatf("instance RESET after a new reset kept generation %0d", message.seq));
      end
      instance_generation_incarnation = incarnation;
      instance_generation = message.seq;
    end
  endfunction

  // Node moves and resets

  always @(posedge clk) begin
    // Instance reset
    if (!instance_rst_n && !rst_seen) begin
      // The instance may have taken its own RESET on ring_in with an ack that we never saw.
      // What it sent after that offer was not fenced.
      foreach (fenced_sends[i]) begin
        if (!(offer_state == OFFER_REQ && !offering_null && !offer_delivered && in_ack &&
              ack_rise >= offered_at && offered.message.origin == node_id &&
              offered.message.kind == KIND_RESET && offered.incarnation == incarnation &&
              reset_sent && ack_rise > reset_left + 3 && fenced_sends[i].offered > offered_at + 1))
        begin
          fence_violation(fenced_sends[i].message);
        end
      end
      fenced_sends.delete();
      rst_seen = 1'b1;
      incarnation++;
      forwarded_since_own = 0;
      instance_fenced = 1'b1;
      reset_sent = 1'b0;
      reset_left = -1;
      instance_seq = 8'd0;
      instance_table.delete();
      expected_forward.delete();
      extra_resets = 0;
      syncs_returned = 0;
      stale_link = out_req;
      stale_link_data = link_strip(out_data);
    end
    if (instance_rst_n && rst_seen) begin
      rst_seen = 1'b0;
      instance_released = longint'(cycle);
    end
    if (expect_reset_message && instance_rst_n && !reset_sent &&
        longint'(cycle) == instance_released + 2000) begin
      violation("instance sent no RESET within 2000 cycles of leaving reset");
    end
  end

  always @(posedge neighbour_clk) begin
    // Neighbours leaving reset put their RESET first and stay fenced until it returns
    for (int node = 0; node < NODES; node++) begin
      if (in_reset[node] && ring_cycle >= reset_end[node]) begin
        in_reset[node] = 1'b0;
        fenced[node]   = 1'b1;
        generation[node]++;
        settle_end_cycle[node] = ring_cycle + longint'(settle_cycles);
        settle_end_time[node] = longint'($time) + longint'(SETTLE_INSTANCE_CYCLES * INSTANCE_PERIOD);
        push(node, make_item(own_message(node, KIND_RESET)));
        $display("INFO %0d ring node %0d leaves reset", cycle, origin_of(node));
      end
    end

    // With flood set the last node always has a message of its own ready for the instance
    if (flood && !in_reset[NODES-1] && !fenced[NODES-1] && queue[NODES-1].size() < 2 &&
        own[NODES-1].size() < TABLE_ENTRIES && yield_to[NODES-1] == '0) begin
      message_t message;
      item_t item;
      message = own_message(NODES - 1, KIND_INV);
      message.opcode = kt_ref_sync_pkg::OP_INV_VMID;
      message.world = 1'b1;
      message.vmid = 14'h3f00 | 14'(message.seq);
      item = make_item(message);
      own[NODES-1].push_back('{message: message, uid: item.uid});
      push(NODES - 1, item);
    end

    // New messages of the tests enter unless the node yields
    for (int node = 0; node < NODES; node++) begin
      if (turn_rule) begin
        turn_enter(node);
        continue;
      end
      while (waiting[node].size() != 0 && !in_reset[node] && !fenced[node] &&
             yield_to[node] == '0) begin
        item_t item;
        item = waiting[node].pop_front();
        own[node].push_back('{message: item.message, uid: item.uid});
        push(node, item);
      end
    end

    // Links between model nodes
    for (int node = 0; node < NODES - 1; node++) begin
      if (head_ready(node) && can_take(node + 1)) receive(node + 1, queue[node].pop_front());
    end
  end

  // Link state, ring_in side first

  typedef enum {
    OFFER_IDLE,
    OFFER_LEAD,
    OFFER_REQ,
    OFFER_DONE
  } offer_state_e;

  offer_state_e offer_state = OFFER_IDLE;
  logic [SYNC_DEPTH-1:0] in_ack_sync = '0;
  logic in_ack_last = 1'b0;
  logic in_req_last = 1'b0;
  longint offered_at = 0;
  longint ack_rise = 0;
  longint req_dropped = -100;
  item_t offered;
  bit offer_delivered = 1'b0;

  // A return on offer when the last node is reset is recorded only if the instance acknowledges
  // it, which it may still do while its synchronizer shows our old req
  bit cut_return_open = 1'b0;

  typedef enum {
    TAKE_IDLE,
    TAKE_WAIT,
    TAKE_ACKED
  } take_state_e;

  take_state_e take_state = TAKE_IDLE;
  logic [SYNC_DEPTH-1:0] out_req_sync = '0;
  logic out_req_last = 1'b0;
  longint ack_high_at = -100;
  message_t out_rise_data;
  longint out_rise = 0;
  longint out_rise_open = 0;
  int out_rise_incarnation = 0;
  longint take_at = 0;
  message_t taken_data;
  longint taken_rise = 0;
  longint taken_open = 0;
  int taken_incarnation = 0;

  initial out_ack = 1'b0;

  // Instance ring_out, checked at the instance's edges. Link rule: the data is stable for a whole
  // instance cycle before req rises and while req is high.
  message_t out_data_last;

  always @(posedge clk) begin
    if (instance_rst_n) begin
      if (out_req && !out_req_last) begin
        if (out_ack) violation("instance raised ring_out req while ack was high");
        if (out_data != out_data_last) begin
          violation($sformatf(
                    "ring_out data changed from %h to %h in the cycle before req rose",
                    out_data_last,
                    out_data
                    ));
        end
        out_rise = longint'(cycle);
        out_rise_data = out_data;
        out_rise_open = open_work_since;
        out_rise_incarnation = incarnation;
      end
      if (out_req && out_req_last && out_data != out_rise_data) begin
        violation($sformatf(
                  "ring_out data changed from %h to %h while req was high", out_rise_data, out_data
                  ));
      end
      if (!out_req && out_req_last && longint'(cycle) > ack_high_at + longint'(SYNC_DEPTH)) begin
        violation("instance lowered ring_out req before ack");
      end
    end
    out_req_last  <= instance_rst_n && out_req;
    out_data_last <= out_data;
    if (out_ack) ack_high_at = longint'(cycle);
  end

  // The first model node takes messages from ring_out. By default it decides in each of its
  // cycles on its synchronized req and data as kt_inv_ring_rx does, raising ack at the end of a
  // cycle in which it sees req, and it gives up a take it was waiting for once req is gone.
  // With late_commit it commits on its first sample of req and raises ack take_delay cycles
  // later even if req has fallen meanwhile, a neighbour that can answer up to
  // max(take_delay_max, 1) of its cycles after its synchronized req falls.
  bit late_commit = 1'b0;
  message_t out_data_q;
  longint req_seen_at = 0;
  int ack_incarnation = 0;
  longint ack_lateness = 0;

  always @(posedge neighbour_clk) begin
    logic req_seen;
    bit waiting;
    message_t message;
    // The instance's outputs are unknown until its reset has been sampled once
    out_req_sync <= {out_req_sync[SYNC_DEPTH-2:0], out_req && cycle >= 2};
    req_seen = out_req_sync[out_sync_stages-1];
    out_data_q <= out_data;
    if (req_seen) req_seen_at = ring_cycle;

    if (!link_settled(0)) begin
      out_ack <= 1'b0;
      take_state <= TAKE_IDLE;
    end else if (take_state == TAKE_ACKED) begin
      if (!req_seen) begin
        out_ack <= 1'b0;
        take_state <= TAKE_IDLE;
      end
    end else begin
      // On its own clock the node can see req before the check above has recorded its rise at
      // the next instance edge, and then waits for that record
      waiting = take_state == TAKE_WAIT;
      if (!waiting && req_seen && can_take(0) && !(own_clock && out_req && !out_req_last)) begin
        take_at = ring_cycle + longint'(pick(take_delay_min, take_delay_max));
        taken_data = out_data;
        taken_rise = out_rise;
        taken_open = out_rise_open;
        taken_incarnation = out_rise_incarnation;
        take_state <= TAKE_WAIT;
        waiting = !late_commit;
      end

      if (waiting && !late_commit && !req_seen) begin
        take_state <= TAKE_IDLE;
      end else if (waiting && ring_cycle >= take_at && can_take(0)) begin
        if (late_commit) begin
          // On one clock the data is read when the ack rises. On its own clock the node keeps
          // what it saw with req, so a late ack after an instance reset acknowledges the old
          // message.
          message = own_clock ? taken_data : out_data;
          if (!own_clock) begin
            taken_rise = out_rise;
            taken_open = out_rise_open;
            taken_incarnation = out_rise_incarnation;
          end
        end else begin
          // A take at an edge where the instance is already in reset is one of a message loaded
          // before that reset, as a take after it is. The reset is recorded at this same edge,
          // so the incarnation is marked old here.
          message = out_data_q;
          taken_rise = out_rise;
          taken_open = out_rise_open;
          taken_incarnation = instance_rst_n ? out_rise_incarnation : -1;
        end
        ack_incarnation = taken_incarnation;
        ack_lateness = ring_cycle - req_seen_at;
        out_ack <= 1'b1;
        take_state <= TAKE_ACKED;
        link_check_offer(message, taken_incarnation);
        if (link_take(message)) begin
          message = link_strip(message);
          last_from_instance = message;
          check_fields(message, "ring_out");
          if (message.origin == node_id) begin
            sent_by_instance[message.kind]++;
            instance_own(message, taken_incarnation, taken_rise);
            receive(0, make_item(message, taken_incarnation));
          end else begin
            forwarded_by_instance[message.kind]++;
            if (offer_state == OFFER_REQ && !offering_null && !offer_delivered && in_ack &&
                offered.message == without_instance_turn(
                    message
                )) begin
              delivered(offered, offered_at, ack_rise);
              offer_delivered = 1'b1;
            end
            instance_forward(message, taken_open);
            receive(0, make_item(message));
          end
        end
      end
    end
  end

  // Link rule: late ack. An ack that answers a handshake cut short by the instance's reset must
  // have reached the instance's synchronizer two cycles before its settle time ends, or the
  // instance can take it for the ack of its first new handshake. A neighbour that breaks this is
  // outside the RING_SETTLE rule for its clock ratio and reaction time.
  longint instance_up = 0;
  bit ack_before_settle = 1'b0;
  bit late_ack_shown = 1'b0;

  always @(posedge clk) begin
    if (!instance_rst_n) begin
      instance_up = 0;
      late_ack_shown = 1'b0;
    end else begin
      instance_up++;
      if (out_ack && ack_incarnation != incarnation && !late_ack_shown) begin
        late_ack_shown = 1'b1;
        if (own_clock) begin
          $display("INFO %0d ring: ack of a handshake cut short by reset seen %0d cycles after it",
                   cycle, instance_up - 1);
        end
      end
      if (instance_up == longint'(INSTANCE_SETTLE) - 1) ack_before_settle = out_ack;
      if (instance_up >= longint'(INSTANCE_SETTLE) && out_ack && !ack_before_settle &&
          ack_incarnation != incarnation) begin
        string report;
        report = $sformatf(
            "neighbour outside the RING_SETTLE rule of the link: ack of a handshake cut short by the instance's reset rose %0d of its cycles after its synchronized req fell and reached the instance %0d cycles after reset, past its RING_SETTLE of %0d",
            ack_lateness,
            instance_up - 1,
            INSTANCE_SETTLE
        );
        ack_before_settle = 1'b1;
        if (expect_settle_breach) begin
          settle_breaches++;
          breach_incarnation = incarnation;
          $display("INFO %0d ring: %s", cycle, report);
        end else begin
          violation(report);
        end
      end
    end
  end

  // Instance ring_in, checked at the instance's edges
  always @(posedge clk) begin
    if (instance_rst_n) begin
      if (in_ack && !in_ack_last) begin
        ack_rise = longint'(cycle);
        if (!in_req && longint'(cycle) > req_dropped + longint'(SYNC_DEPTH)) begin
          violation("instance raised ring_in ack with req low");
        end
      end
      if (cut_return_open && in_ack) begin
        cut_return_open = 1'b0;
        offer_delivered = 1'b1;
        delivered(offered, offered_at, ack_rise);
      end
      if (!in_ack && in_ack_last && in_req && in_req_last) begin
        violation("instance lowered ring_in ack while req was high");
      end
    end
    in_ack_last <= instance_rst_n && in_ack;
    in_req_last <= in_req;
  end

  // The last model node offers messages on ring_in. Link rule: the data is driven a cycle of ours
  // ahead of req, except one bit per offer, which changes with req as the latest the rule allows.
  // The late bit moves on by one with every offer.
  message_t lead_data;
  int unsigned late_bit = 0;

  initial in_req = 1'b0;

  function automatic message_t offer_lead(message_t message);
    lead_data = link_offer(message);
    late_bit = (late_bit + 1) % $bits(message_t);
    message = lead_data;
    message[late_bit] = in_data[late_bit];
    return message;
  endfunction

  always @(posedge neighbour_clk) begin
    logic ack_seen;
    in_ack_sync <= {in_ack_sync[SYNC_DEPTH-2:0], in_ack && cycle >= 2};
    ack_seen = in_ack_sync[in_sync_stages-1];

    // With lose_ack_in_reset an ack cut short by the instance's reset never reaches us, as when
    // our synchronizer misses the pulse, so we keep offering the message
    if (lose_ack_in_reset && !instance_rst_n && offer_state == OFFER_REQ) begin
      in_ack_sync <= '0;
      ack_seen = 1'b0;
    end

    if (!link_settled(NODES - 1)) begin
      if (in_req) req_dropped = longint'(cycle);
      in_req <= 1'b0;
      offer_state <= OFFER_IDLE;
      in_null_due = 1'b1;
    end else begin
      case (offer_state)
        OFFER_IDLE: begin
          if (!ack_seen) cut_return_open = 1'b0;
          // The ring_out side credits a forwarded message to the offer on ring_in, and at the
          // edge where the null's ack is seen it can run after offering_null has fallen but before
          // offer_state leaves OFFER_REQ. The offer cut short by our reset is marked done here so
          // that it is never credited to the null.
          if (in_null_due && !ack_seen) begin
            offering_null   = 1'b1;
            offer_delivered = 1'b1;
            in_data <= offer_lead('0);
            offer_state <= OFFER_LEAD;
          end else if (head_ready(NODES - 1) && !ack_seen) begin
            offered = queue[NODES-1][0];
            offer_delivered = 1'b0;
            in_data <= offer_lead(offered.message);
            offer_state <= OFFER_LEAD;
          end
        end
        OFFER_LEAD: begin
          in_data <= lead_data;
          in_req  <= 1'b1;
          if (!offering_null) offered_at = longint'(cycle);
          offer_state <= OFFER_REQ;
        end
        OFFER_REQ: begin
          // On its own clock the node can see ack before the check above has recorded its
          // rise at the next instance edge, and then waits for that record
          if (ack_seen && !(own_clock && in_ack && !in_ack_last) && offering_null) begin
            offering_null = 1'b0;
            in_null_due   = 1'b0;
            in_req <= 1'b0;
            offer_state <= OFFER_DONE;
          end else if (ack_seen && !(own_clock && in_ack && !in_ack_last)) begin
            void'(queue[NODES-1].pop_front());
            if (!offer_delivered) delivered(offered, offered_at, ack_rise);
            offer_delivered = 1'b1;
            in_req <= 1'b0;
            offer_state <= OFFER_DONE;
          end
        end
        default: if (!ack_seen) offer_state <= OFFER_IDLE;
      endcase
    end
  end

  // Test interface

  task automatic set_delays(int unsigned forward_low, int unsigned forward_high,
                            int unsigned drain_low, int unsigned drain_high);
    forward_min = forward_low;
    forward_max = forward_high;
    for (int node = 0; node < NODES; node++) begin
      drain_min[node] = drain_low;
      drain_max[node] = drain_high;
    end
  endtask

  task automatic set_drain(int node, int unsigned low, int unsigned high);
    drain_min[node] = low;
    drain_max[node] = high;
  endtask

  task automatic set_sync_stages(int unsigned out_stages, int unsigned in_stages);
    out_sync_stages = (out_stages < 1) ? 1 : (out_stages > SYNC_DEPTH ? SYNC_DEPTH : out_stages);
    in_sync_stages  = (in_stages < 1) ? 1 : (in_stages > SYNC_DEPTH ? SYNC_DEPTH : in_stages);
  endtask

  task automatic hold(bit on);
    held = on;
  endtask

  task automatic stop_node(int node, bit on);
    node_stopped[node] = on;
  endtask

  // Each returns the uid of the message for wait_returned
  task automatic inject_inv(int node, bit [3:0] opcode, bit world, bit [28:0] page, bit [15:0] asid,
                            bit [13:0] vmid, bit [7:0] sid, output int unsigned uid);
    message_t message;
    item_t item;
    while (in_reset[node] || fenced[node]) @(posedge clk);
    message = own_message(node, KIND_INV);
    message.opcode = opcode;
    message.world = world;
    message.page = page;
    message.asid = asid;
    message.vmid = vmid;
    message.sid = sid;
    item = make_item(message);
    waiting[node].push_back(item);
    uid = item.uid;
  endtask

  task automatic inject_sync(int node, output int unsigned uid);
    item_t item;
    while (in_reset[node] || fenced[node]) @(posedge clk);
    item = make_item(own_message(node, KIND_SYNC));
    waiting[node].push_back(item);
    uid = item.uid;
  endtask

  task automatic wait_returned(int unsigned uid, int unsigned max_cycles, output bit done);
    int unsigned waited;
    waited = 0;
    while (!returned.exists(
        uid
    ) && waited < max_cycles) begin
      @(posedge clk);
      waited++;
    end
    done = returned.exists(uid);
  endtask

  // The node loses its queue, origin table and counter, and the ring stops at it
  task automatic reset_neighbour(int node, int unsigned cycles);
    in_reset[node]  = 1'b1;
    reset_end[node] = ring_cycle + longint'(cycles);
    queue[node].delete();
    own[node].delete();
    waiting[node].delete();
    yield_to[node] = '0;
    turn_count[node] = 0;
    hungry[node] = 1'b0;
    next_seq[node] = 8'd0;

    // The instance may still take the message under a request cut short, or have taken the one
    // under an ack we had not yet seen
    if (node == NODES - 1 && offer_state == OFFER_REQ && !offering_null &&
        offered.message.origin != node_id) begin
      expected_forward.push_back('{message: offered.message, droppable: 1'b1, offered: offered_at
                                 });
    end
    if (node == NODES - 1 && offer_state == OFFER_REQ && !offering_null && !offer_delivered &&
        offered.message.origin == node_id) begin
      cut_return_open = 1'b1;
    end
    fenced[node] = 1'b0;
    $display("INFO %0d ring node %0d enters reset", cycle, origin_of(node));
  endtask

  task automatic wait_idle(int unsigned max_cycles, output bit idle);
    int unsigned waited;
    waited = 0;
    idle   = 1'b0;
    while (waited < max_cycles && !idle) begin
      @(posedge clk);
      waited++;
      idle = !in_req && !out_req && !out_ack && !in_ack;
      for (int node = 0; node < NODES; node++) begin
        idle &= queue[node].size() == 0 && own[node].size() == 0 && waiting[node].size() == 0 &&
            !in_reset[node] && !fenced[node];
      end
    end
  endtask

  function automatic int unsigned pending_own();
    int unsigned count;
    count = 0;
    for (int node = 0; node < NODES; node++) count += own[node].size() + waiting[node].size();
    return count;
  endfunction

  // Checks at the end of a test
  function automatic void final_checks();
    foreach (fenced_sends[i]) fence_violation(fenced_sends[i].message);
    fenced_sends.delete();
    if (expect_reset_message && instance_rst_n && !reset_sent &&
        longint'(cycle) > instance_released + 200) begin
      violation("instance sent no RESET after leaving reset");
    end
    if (expect_reset_message && extra_resets != 0) begin
      violation($sformatf("instance owes %0d RESETs for RESETs taken while fenced", extra_resets));
    end
    $display(
        "INFO ring: instance sent %0d INV %0d SYNC %0d RESET, forwarded %0d INV %0d SYNC %0d RESET",
        sent_by_instance[1], sent_by_instance[2], sent_by_instance[3], forwarded_by_instance[1],
        forwarded_by_instance[2], forwarded_by_instance[3]);
  endfunction

endmodule
