// Unit testbench for kt_inv_ring: four nodes in a ring, and one node whose
// neighbours the testbench plays for the directed cases
module tb_ring;
  import kt_pkg::*;
  import tb_ring_pkg::*;

  localparam int SETTLE_LIMIT = 60000;
  localparam int STALL_LIMIT = 6000;
  localparam int WAIT_LIMIT = 2000;
  localparam int BASE_PERIOD = 10;

  // Settle time of the ring nodes, for neighbour clocks up to four times
  // slower than the node
  localparam int RING_SETTLE = 16;

  // With +seed=N for N above 1, every random run takes other seeds
  int unsigned seed_base = 0;

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed) && seed > 1) seed_base = 1000 * seed;
  end

  // Runs without resets check the wait of new commands against its bound
  bit   turn_bounded = 1'b0;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Node clocks. A random run may give each node its own period, and the
  // testbench itself runs on clk, which is never slower than a node.
  int node_period[NODES] = '{default: BASE_PERIOD};
  logic [NODES-1:0] node_clk;

  for (genvar n = 0; n < NODES; n++) begin : g_clock
    initial begin
      node_clk[n] = 1'b0;
      #(n);
      forever #(node_period[n] / 2) node_clk[n] = ~node_clk[n];
    end
  end

  // Ring of four nodes. Link n runs from node n to node n + 1.
  logic [NODES-1:0] node_rst_n;
  logic [NODES-1:0] link_req;
  logic [NODES-1:0] link_ack;
  logic [NODES-1:0][RING_DATA_WIDTH-1:0] link_data;
  logic [NODES-1:0] node_idle;
  logic [NODES-1:0] model_busy;

  kt_ring_if rings[NODES] ();

  for (genvar n = 0; n < NODES; n++) begin : g_node
    localparam int UP = (n + NODES - 1) % NODES;

    kt_inv_ring #(
        .RING_SETTLE(RING_SETTLE)
    ) u_node (
        .clk(node_clk[n]),
        .rst_n(node_rst_n[n]),
        .node_id(NODE_WIDTH'(n)),
        .ring_in_open(1'b1),
        .ring_in_req(link_req[UP]),
        .ring_in_ack(link_ack[UP]),
        .ring_in_data(link_data[UP]),
        .ring_out_req(link_req[n]),
        .ring_out_ack(link_ack[n]),
        .ring_out_data(link_data[n]),
        .ring(rings[n])
    );

    tb_ring_inv u_inv (
        .clk(node_clk[n]),
        .rst_n(node_rst_n[n]),
        .node(n),
        .scoreboard(1'b1),
        .buffer_blocked(!u_node.fence_q && !u_node.table_full && !u_node.reset_send_q &&
                        !u_node.resend_valid),
        .ring_in_data(link_data[UP]),
        .ring(rings[n])
    );

    assign node_idle[n]  = rings[n].idle;
    assign model_busy[n] = u_inv.busy();

    // Takes on the link from upstream
    always @(posedge node_clk[n]) begin
      if (node_rst_n[n] && u_node.arrival_take) link_take(UP, u_node.arrival);
    end

    // Wait of each new command. It starts when the command has an offer, the
    // node is not fenced and its origin table has room. A RESET taken or sent
    // meanwhile puts the wait outside the bound.
    bit   command_waits = 1'b0;
    bit   reset_met = 1'b0;
    int   forwarded = 0;
    int   handshakes = 0;
    logic out_req_q = 1'b0;

    always @(posedge node_clk[n]) begin
      if (!node_rst_n[n]) begin
        command_waits = 1'b0;
      end else begin
        if (!command_waits && rings[n].send_valid && !u_node.fence_q && !u_node.table_full) begin
          command_waits = 1'b1;
          reset_met = 1'b0;
          forwarded = 0;
          handshakes = 0;
        end
        if (command_waits) begin
          // A req that rises at this edge was loaded before this cycle's take
          if (link_req[n] && !out_req_q) handshakes++;
          if (u_node.arrival_take && !u_node.arrival_own) begin
            forwarded++;
            handshakes = 0;
          end
          if (u_node.take_reset || u_node.send_reset || u_node.send_again) reset_met = 1'b1;
          if (rings[n].send_valid && rings[n].send_ready) begin
            note_turn_wait(n, forwarded, handshakes, turn_bounded && !reset_met);
            command_waits = 1'b0;
          end
        end
      end
      out_req_q <= node_rst_n[n] && link_req[n];
    end

    // Coverage of the protocol corners, read from the node
    always @(posedge node_clk[n]) begin
      if (node_rst_n[n] && count_covers) begin
        if (u_node.u_rx.drop && u_node.u_rx.offer.msg_type != RING_NULL) begin
          cover_event("repeat dropped by the phase rule");
        end
        if (u_node.u_rx.drop && u_node.u_rx.offer.msg_type == RING_NULL && u_node.u_rx.offer_new)
          cover_event("null taken");
        if (u_node.arrival_take && !link_req[UP])
          cover_event("message taken after its sender reset");
        if (u_node.return_valid && u_node.u_table.return_match == '0) begin
          cover_event("stale own copy dropped");
        end
        if (u_node.take_own && u_node.fence_q && u_node.arrival.msg_type != RING_RESET) begin
          cover_event("own message dropped while fenced");
        end
        if (u_node.take_own && !u_node.fence_q && u_node.arrival.msg_type == RING_RESET) begin
          cover_event("extra own RESET dropped");
        end
        if (u_node.take_reset && u_node.fence_q) cover_event("RESET taken while fenced");
        if (u_node.send_again) cover_event("message sent again");
        if (u_node.take_reset && u_node.u_table.resend_match != '0) begin
          for (int i = 0; i < 4; i++) begin
            if (u_node.u_table.entries_q[i].valid && u_node.u_table.entries_q[i].sync &&
                !u_node.u_table.entries_q[i].returned) begin
              cover_event("SYNC renumbered");
            end
          end
        end
        if (u_node.count_q == 2'd2 && u_node.slots_q[0].hold &&
            u_node.slots_q[1].msg.msg_type == RING_RESET) begin
          cover_event("SYNC held with a RESET behind it");
        end
        for (int i = 0; i < 4; i++) begin
          if (u_node.u_table.entries_q[i].valid && u_node.u_table.entries_q[i].returned &&
              !u_node.u_table.entries_q[i].drained) begin
            cover_event("returned SYNC waits for its drain");
          end
        end
        if (u_node.u_table.full) cover_event("origin table full");
        if (u_node.arrival_valid && u_node.local_first)
          cover_event("arrival waits for a local message");
        if (u_node.arrival_take && !u_node.arrival_own && u_node.hungry_q) begin
          cover_event("hungry node marks a forwarded message");
        end
        if (rings[n].send_valid && u_node.both_free && u_node.hold_new_q) begin
          cover_event("new command held by a yield");
        end
      end
    end
  end

  // Link monitor. Every offer that the receiver acknowledged is taken exactly
  // once, unless it is a null, and an offer cut short by a reset of its
  // sender at most once. A take must match the offer on the link.
  typedef struct {
    ring_msg_t msg;
    int taken;
    bit cut;
    bit done;
  } offer_t;

  offer_t offers[NODES][$];
  logic [NODES-1:0] link_req_q;
  longint last_activity;
  int count_link_takes;

  function automatic void check_offer(int link);
    offer_t offer;
    if (offers[link].size() == 0) return;
    offer = offers[link][$];
    if (offer.done && !offer.cut && offer.msg.msg_type != RING_NULL && offer.taken == 0) begin
      fail($sformatf("link %0d: acknowledged message %h never taken", link, offer.msg));
    end
  endfunction

  function automatic void link_take(int link, ring_msg_t msg);
    int last = offers[link].size() - 1;
    count_link_takes++;
    if (msg.msg_type == RING_NULL) fail($sformatf("link %0d: null taken as a message", link));
    if (last < 0 || offers[link][last].msg != msg) begin
      fail($sformatf("link %0d: taken %h is not the message on offer", link, msg));
    end else begin
      offers[link][last].taken++;
      if (offers[link][last].taken > 1) fail($sformatf("link %0d: %h taken twice", link, msg));
    end
  endfunction

  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (link_req[n] && !link_req_q[n]) begin
        check_offer(n);
        offers[n].push_back('{msg: ring_msg_t'(link_data[n]), taken: 0, cut: 1'b0, done: 1'b0});
        note_link(n, ring_msg_t'(link_data[n]));
        last_activity = now;
      end
      if (offers[n].size() != 0 && link_req[n] && !node_rst_n[n]) offers[n][$].cut = 1'b1;
      if (offers[n].size() != 0 && !link_req[n] && link_req_q[n]) begin
        offers[n][$].done = 1'b1;
        if (!node_rst_n[n]) offers[n][$].cut = 1'b1;
      end
    end
    link_req_q <= link_req;
  end

  // Node with a testbench-driven ring
  logic single_rst_n;
  logic single_in_req;
  logic single_in_ack;
  logic [RING_DATA_WIDTH-1:0] single_in_data;
  logic single_out_req;
  logic single_out_ack;
  logic [RING_DATA_WIDTH-1:0] single_out_data;

  kt_ring_if single_ring ();

  kt_inv_ring u_single (
      .clk(clk),
      .rst_n(single_rst_n),
      .node_id('0),
      .ring_in_open(1'b1),
      .ring_in_req(single_in_req),
      .ring_in_ack(single_in_ack),
      .ring_in_data(single_in_data),
      .ring_out_req(single_out_req),
      .ring_out_ack(single_out_ack),
      .ring_out_data(single_out_data),
      .ring(single_ring)
  );

  tb_ring_inv u_single_inv (
      .clk(clk),
      .rst_n(single_rst_n),
      .node(NODES),
      .scoreboard(1'b0),
      .buffer_blocked(1'b0),
      .ring_in_data(single_in_data),
      .ring(single_ring)
  );

  // Receiver played by the testbench. In auto mode it takes every message
  // after a few cycles, otherwise the test drives ack itself. Like the node,
  // it drops nulls and offers whose phase matches the last one taken.
  bit out_auto;
  int out_delay;
  bit out_phase;
  ring_msg_t out_seen[$];

  always @(posedge clk) begin
    if (out_auto) begin
      if (single_out_req && !single_out_ack) begin
        if (out_delay >= 3) begin
          ring_msg_t msg;
          msg = ring_msg_t'(single_out_data);
          if (msg.phase != out_phase && msg.msg_type != RING_NULL) out_seen.push_back(msg);
          out_phase = msg.phase;
          single_out_ack <= 1'b1;
          out_delay = 0;
        end else begin
          out_delay++;
        end
      end else if (!single_out_req && single_out_ack) begin
        single_out_ack <= 1'b0;
      end
    end
  end

  bit count_covers;

  // Settings of a random run
  function automatic void set_behaviour(int command_percent, int apply_percent, int drain_max,
                                        int long_drain_percent);
    for (int n = 0; n <= NODES; n++) begin
      behaviour[n] = '{
          command_percent: command_percent,
          sync_percent: 25,
          flush_percent: 4,
          apply_percent: apply_percent,
          drain_max: drain_max,
          long_drain_percent: long_drain_percent,
          long_drain: 300
      };
    end
  endfunction

  function automatic void stop_commands();
    for (int n = 0; n <= NODES; n++) behaviour[n].command_percent = 0;
  endfunction

  function automatic void report();
    if (errors == 0) $display("RESULT %s PASS", test_name);
    else $display("RESULT %s FAIL %s", test_name, first_error);
  endfunction

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Reset of one node, at a random time or in the middle of a handshake on
  // one of its links
  bit resets_on;

  task automatic reset_node(int node, int length);
    int up = (node + NODES - 1) % NODES;
    if (link_req[node] && !link_ack[node]) cover_event("reset with ring_out req waiting");
    if (link_req[node] && link_ack[node]) cover_event("reset with ring_out acknowledged");
    if (link_ack[up]) cover_event("reset with ring_in ack high");
    if (link_req[up] && !link_ack[up]) cover_event("reset with ring_in req waiting");
    node_rst_n[node] <= 1'b0;
    cycles((length + 1) * node_period[node] / BASE_PERIOD + 1);
    node_rst_n[node] <= 1'b1;
  endtask

  task automatic reset_stimulus(int gap);
    while (resets_on) begin
      int node = random_below(NODES);
      int up = (node + NODES - 1) % NODES;
      int mode = random_below(4);
      cycles(gap / 2 + random_below(gap));
      if (!resets_on) break;
      for (int i = 0; i < 400 && mode != 0; i++) begin
        if (mode == 1 && link_req[up] && link_ack[up]) break;
        if (mode == 2 && link_req[node] && !link_ack[node]) break;
        if (mode == 3 && (link_ack[node] || (link_req[up] && !link_ack[up]))) break;
        @(posedge clk);
      end
      reset_node(node, 1 + random_below(5));
    end
  endtask

  task automatic reset_ring();
    node_rst_n <= '0;
    cycles(12);
    node_rst_n <= '1;
  endtask

  // One random run on the ring, with the node clocks of the last set_clocks
  function automatic void set_clocks(int period0, int period1, int period2, int period3);
    node_period = '{period0, period1, period2, period3};
  endfunction

  task automatic random_run(string name, int unsigned seed, int traffic_cycles, int reset_gap,
                            int command_percent, int apply_percent, int drain_max,
                            int long_drain_percent = 5);
    longint start;
    bit settled;
    clear(name);
    for (int n = 0; n < NODES; n++) offers[n].delete();
    count_link_takes = 0;
    random_seed(seed + seed_base);
    turn_bounded = reset_gap == 0;
    set_behaviour(command_percent, apply_percent, drain_max, long_drain_percent);
    g_node[0].u_inv.clear_waits();
    g_node[1].u_inv.clear_waits();
    g_node[2].u_inv.clear_waits();
    g_node[3].u_inv.clear_waits();
    reset_ring();
    start = now;
    last_activity = now;

    resets_on = reset_gap > 0;
    fork
      if (reset_gap > 0) reset_stimulus(reset_gap);
    join_none

    while (now - start < traffic_cycles && errors == 0) begin
      @(posedge clk);
      if (now - last_activity > STALL_LIMIT) begin
        fail($sformatf("watchdog: no ring activity for %0d cycles", STALL_LIMIT));
      end
    end
    resets_on = 1'b0;
    stop_commands();
    wait fork;

    // Everything drains and every node comes to rest
    settled = 1'b0;
    for (int i = 0; i < SETTLE_LIMIT && errors == 0; i++) begin
      @(posedge clk);
      if (node_idle == '1 && model_busy == '0) begin
        settled = 1'b1;
        break;
      end
    end
    if (!settled && errors == 0) begin
      fail($sformatf(
           "watchdog: ring not idle %0d cycles after traffic stopped (idle %b busy %b)",
           SETTLE_LIMIT,
           node_idle,
           model_busy
           ));
    end
    cycles(50);
    if (node_idle != '1) fail("a node left idle with no traffic");
    for (int n = 0; n < NODES; n++) check_offer(n);
    final_checks();
    $display(
        "STATS %s: %0d INVs and %0d SYNCs sent, %0d syncs completed, %0d applied (%0d again), %0d resets, %0d RESETs taken, %0d link takes, clocks %0d %0d %0d %0d",
        name, count_sent_invs, count_sent_syncs, count_completed, count_applied, count_duplicates,
        count_resets, count_ring_resets, count_link_takes, node_period[0], node_period[1],
        node_period[2], node_period[3]);
    $display(
        "STATS %s: longest wait of an offer %0d %0d %0d %0d cycles, for the buffer %0d %0d %0d %0d",
        name, g_node[0].u_inv.offer_wait_max, g_node[1].u_inv.offer_wait_max,
        g_node[2].u_inv.offer_wait_max, g_node[3].u_inv.offer_wait_max,
        g_node[0].u_inv.buffer_wait_max, g_node[1].u_inv.buffer_wait_max,
        g_node[2].u_inv.buffer_wait_max, g_node[3].u_inv.buffer_wait_max);
    $display(
        "STATS %s: worst wait of %0d new commands %0d forwarded messages (bound %0d), then %0d ring_out handshakes (bound %0d); %0d forwarded messages with a RESET during the wait",
        name, turn_waits, turn_wait_max, TURN_BOUND, turn_handshakes_max, TURN_HANDSHAKES,
        turn_reset_wait_max);
    if (turn_bounded && turn_waits == 0 && errors == 0) fail("no command wait measured");
    if (errors == 0 && count_completed == 0) fail("no sync completed");
    report();
  endtask

  localparam string COVER_NAMES[20] = '{
      "repeat dropped by the phase rule",
      "null taken",
      "message taken after its sender reset",
      "stale own copy dropped",
      "own message dropped while fenced",
      "extra own RESET dropped",
      "RESET taken while fenced",
      "message sent again",
      "SYNC renumbered",
      "SYNC held with a RESET behind it",
      "returned SYNC waits for its drain",
      "origin table full",
      "arrival waits for a local message",
      "reset with ring_out req waiting",
      "reset with ring_out acknowledged",
      "reset with ring_in ack high",
      "reset with ring_in req waiting",
      "two drains end together",
      "hungry node marks a forwarded message",
      "new command held by a yield"
  };

  function automatic void check_covers();
    clear("ring_random_coverage");
    foreach (COVER_NAMES[i]) begin
      int count = covers.exists(COVER_NAMES[i]) ? covers[COVER_NAMES[i]] : 0;
      $display("COVER %s: %0d", COVER_NAMES[i], count);
      if (count == 0) fail($sformatf("never reached: %s", COVER_NAMES[i]));
    end
    report();
  endfunction

  // Directed cases on the single node
  task automatic reset_single(int length);
    single_rst_n <= 1'b0;
    cycles(length);
    single_rst_n <= 1'b1;
  endtask

  task automatic wait_out(output ring_msg_t msg, input string what);
    msg = '0;
    for (int i = 0; i < WAIT_LIMIT; i++) begin
      if (out_seen.size() != 0) begin
        msg = out_seen.pop_front();
        return;
      end
      @(posedge clk);
    end
    fail($sformatf("watchdog: no %s on ring_out", what));
  endtask

  // Sender played by the testbench. It is never reset, so it toggles its
  // phase for every handshake and sends no null.
  bit in_phase;

  // A repeat carries the phase of the last offer, and the node must drop it
  task automatic send_in(ring_msg_t msg, bit again = 1'b0);
    int i;
    for (i = 0; i < WAIT_LIMIT && single_in_ack; i++) @(posedge clk);
    if (!again) in_phase = !in_phase;
    msg.phase = in_phase;
    single_in_data <= msg;
    single_in_req  <= 1'b1;
    @(posedge clk);
    for (i = 0; i < WAIT_LIMIT && !single_in_ack; i++) @(posedge clk);
    single_in_req <= 1'b0;
    @(posedge clk);
    for (i = 0; i < WAIT_LIMIT && single_in_ack; i++) @(posedge clk);
    if (i == WAIT_LIMIT) fail("watchdog: ring_in handshake stuck");
  endtask

  function automatic void expect_message(ring_msg_t msg, ring_type_e kind, int seq, string what);
    if (msg.msg_type != kind || msg.origin != '0 || (kind != RING_RESET && msg.seq != 8'(seq))) begin
      fail($sformatf(
           "expected %s (kind %0d, number %0d), got kind %0d origin %0d number %0d",
           what,
           kind,
           seq,
           msg.msg_type,
           msg.origin,
           msg.seq
           ));
    end
  endfunction

  function automatic void expect_command(ring_msg_t msg, inv_cmd_t cmd, string what);
    if (msg.op != cmd.op || msg.vpn != cmd.vpn || msg.world != cmd.world) begin
      fail($sformatf("%s does not carry the command that software wrote", what));
    end
  endfunction

  task automatic quiet(int count, string what);
    for (int i = 0; i < count; i++) begin
      @(posedge clk);
      if (out_seen.size() != 0) begin
        fail($sformatf("message on ring_out while %s", what));
        break;
      end
    end
  endtask

  task automatic start_single(string name);
    ring_msg_t reset_message;
    clear(name);
    set_behaviour(0, 100, 4, 0);
    directed_writes.delete();
    u_single_inv.sent_cmds.delete();
    u_single_inv.sync_done_count = '{default: 0};
    u_single_inv.handed_invs = 0;
    u_single_inv.handed_syncs = 0;
    out_auto = 1'b1;
    out_seen.delete();
    single_in_req <= 1'b0;
    reset_single(3);
    wait_out(reset_message, "RESET after reset");
    expect_message(reset_message, RING_RESET, 0, "RESET");

    // The node's last phase is not reset and may match our next offer after
    // power-on, so a null lines it up first, as a sender does after reset
    send_in('0);
    send_in(reset_message);
    cycles(10);
    if (!single_ring.idle) fail("node not idle after its RESET returned");
  endtask

  function automatic void write(int bank, cmd_op_e op);
    directed_writes.push_back('{bank: bank, op: op});
  endfunction

  function automatic void expect_no_handover();
    if (u_single_inv.handed_invs != 0 || u_single_inv.handed_syncs != 0) begin
      fail("own message handed over to kt_inv");
    end
  endfunction

  // Case 1: own INV returns after the origin's reset
  task automatic case_own_inv_after_reset();
    ring_msg_t old_inv;
    ring_msg_t reset_message;
    ring_msg_t new_inv;
    int i;
    start_single("ring_case1_own_inv_after_reset");

    // INV number 0 goes out, and the node is reset with req high. The ring
    // model takes the INV after the reset.
    out_auto = 1'b0;
    write(0, CMD_INV_ASID);
    for (i = 0; i < WAIT_LIMIT && !single_out_req; i++) @(posedge clk);
    old_inv = ring_msg_t'(single_out_data);
    expect_message(old_inv, RING_INV, 0, "first INV");
    out_phase = old_inv.phase;
    single_rst_n   <= 1'b0;
    single_out_ack <= 1'b1;
    cycles(2);
    single_rst_n <= 1'b1;
    write(0, CMD_INV_VMID);
    for (i = 0; i < WAIT_LIMIT && single_out_req; i++) @(posedge clk);
    single_out_ack <= 1'b0;
    out_auto = 1'b1;

    // RESET goes out, the new INV waits behind the fence
    wait_out(reset_message, "RESET");
    expect_message(reset_message, RING_RESET, 0, "RESET");
    quiet(60, "fenced");

    // The old INV comes back first and is dropped
    send_in(old_inv);
    quiet(40, "fenced after the old INV returned");
    expect_no_handover();

    // Once the RESET is back the new INV goes out with number 0 again, and
    // its entry stays until this copy returns
    send_in(reset_message);
    wait_out(new_inv, "new INV");
    expect_message(new_inv, RING_INV, 0, "new INV");
    if (u_single_inv.sent_cmds.size() != 2) fail("new INV not taken from kt_inv");
    else expect_command(new_inv, u_single_inv.sent_cmds[1], "new INV");
    cycles(40);
    if (single_ring.idle) fail("entry of the new INV freed before it returned");
    send_in(new_inv);
    cycles(10);
    if (!single_ring.idle) fail("entry of the new INV not freed on its return");
    expect_no_handover();
    report();
  endtask

  // End of the early-sync cases: once the fence has ended, the new INV and
  // SYNC go out as numbers 0 and 1, and the sync completes on the new SYNC
  task automatic finish_new_sync();
    ring_msg_t new_inv;
    ring_msg_t new_sync;
    wait_out(new_inv, "new INV");
    expect_message(new_inv, RING_INV, 0, "new INV");
    wait_out(new_sync, "new SYNC");
    expect_message(new_sync, RING_SYNC, 1, "new SYNC");
    cycles(60);
    send_in(new_inv);
    cycles(60);
    if (u_single_inv.sync_done_count[0] != 0) fail("sync completed before the new SYNC returned");
    send_in(new_sync);
    for (int i = 0; i < WAIT_LIMIT && u_single_inv.sync_done_count[0] == 0; i++) @(posedge clk);
    if (u_single_inv.sync_done_count[0] != 1) fail("sync did not complete once");
    cycles(10);
    if (!single_ring.idle) fail("node not idle at the end");
    expect_no_handover();
    report();
  endtask

  // Case 2: early sync completion after the origin's reset
  task automatic case_early_sync_after_reset();
    ring_msg_t old_inv;
    ring_msg_t old_sync;
    ring_msg_t reset_message;
    start_single("ring_case2_early_sync_after_reset");

    // INV 0 and SYNC 1 go out, and the next node holds the SYNC
    write(0, CMD_INV_S1_ADDR);
    write(0, CMD_SYNC);
    wait_out(old_inv, "first INV");
    expect_message(old_inv, RING_INV, 0, "first INV");
    wait_out(old_sync, "first SYNC");
    expect_message(old_sync, RING_SYNC, 1, "first SYNC");

    // Reset. The RESET queues behind the held SYNC, and software writes an
    // INV of the changed page and a sync at once.
    reset_single(2);
    write(0, CMD_INV_S1_ADDR);
    write(0, CMD_SYNC);
    wait_out(reset_message, "RESET");
    expect_message(reset_message, RING_RESET, 0, "RESET");
    quiet(80, "fenced");

    // The old messages return ahead of the RESET and are dropped
    send_in(old_inv);
    send_in(old_sync);
    quiet(60, "fenced after the old SYNC returned");
    if (u_single_inv.sync_done_count[0] != 0) fail("sync completed on the old SYNC");

    // After the RESET the new INV and SYNC take numbers 0 and 1
    send_in(reset_message);
    finish_new_sync();
  endtask

  // Case 3: receiver reset in mid-handshake
  task automatic case_receiver_reset();
    ring_msg_t first_reset;
    ring_msg_t second_reset;
    ring_msg_t old_inv;
    ring_msg_t new_inv;
    int i;
    start_single("ring_case3_receiver_reset");

    // A second RESET of the node is taken and acknowledged, but the ring
    // model keeps req high as if it had not yet seen the ack
    reset_single(3);
    wait_out(first_reset, "RESET");
    in_phase = !in_phase;
    first_reset.phase = in_phase;
    single_in_data <= first_reset;
    single_in_req  <= 1'b1;
    for (i = 0; i < WAIT_LIMIT && !single_in_ack; i++) @(posedge clk);
    write(0, CMD_INV_STREAM);
    wait_out(old_inv, "INV");
    expect_message(old_inv, RING_INV, 0, "INV");

    // Reset with req still high. The node must drop the offered RESET as a
    // repeat, because its phase is the last one taken.
    reset_single(2);
    write(0, CMD_INV_ASID);
    wait_out(second_reset, "second RESET");
    expect_message(second_reset, RING_RESET, 0, "second RESET");
    for (i = 0; i < WAIT_LIMIT && !single_in_ack; i++) @(posedge clk);
    if (!single_in_ack) fail("offered RESET not acknowledged after the reset");
    single_in_req <= 1'b0;
    for (i = 0; i < WAIT_LIMIT && single_in_ack; i++) @(posedge clk);
    quiet(60, "fenced after the old RESET was dropped");

    // The old INV returns and is dropped, the new RESET ends the fence
    send_in(old_inv);
    quiet(40, "fenced after the old INV returned");
    send_in(second_reset);
    wait_out(new_inv, "new INV");
    expect_message(new_inv, RING_INV, 0, "new INV");
    if (u_single_inv.sent_cmds.size() != 2) fail("new INV not taken from kt_inv");
    else expect_command(new_inv, u_single_inv.sent_cmds[1], "new INV");
    send_in(new_inv);
    cycles(10);
    if (!single_ring.idle) fail("node not idle at the end");
    expect_no_handover();
    report();
  endtask

  // An own RESET from before the last reset returns during the new fence.
  // The node was reset, forwarded a RESET of node 2 while fenced and so sent
  // a second RESET, sent INV 0 and SYNC 1 once the first RESET was back, and
  // was reset again. The second RESET of the first reset must not end the
  // new fence, or the old SYNC 1 would complete the new sync 1.
  task automatic case_old_reset_returns();
    ring_msg_t first_reset;
    ring_msg_t foreign_reset;
    ring_msg_t forwarded;
    ring_msg_t extra_reset;
    ring_msg_t old_inv;
    ring_msg_t old_sync;
    ring_msg_t new_reset;
    start_single("ring_case4_old_reset_returns");

    reset_single(3);
    wait_out(first_reset, "RESET of the first reset");
    expect_message(first_reset, RING_RESET, 0, "RESET");
    foreign_reset = '0;
    foreign_reset.msg_type = RING_RESET;
    foreign_reset.origin = 2'd2;
    send_in(foreign_reset);
    wait_out(forwarded, "forwarded RESET");
    if (forwarded.msg_type != RING_RESET || forwarded.origin != 2'd2) begin
      fail("RESET of node 2 not forwarded");
    end
    wait_out(extra_reset, "second RESET of the first reset");
    expect_message(extra_reset, RING_RESET, 0, "second RESET");
    if (extra_reset.seq != first_reset.seq) fail("RESETs of one reset carry two generations");

    send_in(first_reset);
    write(0, CMD_INV_S1_ADDR);
    write(0, CMD_SYNC);
    wait_out(old_inv, "INV 0");
    expect_message(old_inv, RING_INV, 0, "INV 0");
    wait_out(old_sync, "SYNC 1");
    expect_message(old_sync, RING_SYNC, 1, "SYNC 1");

    // Second reset, then the old second RESET comes back
    reset_single(2);
    wait_out(new_reset, "RESET of the second reset");
    expect_message(new_reset, RING_RESET, 0, "RESET");
    if (new_reset.seq == extra_reset.seq) fail("RESETs of two resets carry one generation");
    write(0, CMD_INV_S1_ADDR);
    write(0, CMD_SYNC);
    send_in(extra_reset);
    quiet(80, "fenced after a RESET of the earlier reset returned");
    send_in(old_sync);
    quiet(40, "fenced after the old SYNC returned");
    if (u_single_inv.sync_done_count[0] != 0) fail("sync completed on the old SYNC");

    // The current RESET ends the fence
    send_in(new_reset);
    finish_new_sync();
  endtask

  // A returned SYNC becomes complete in the cycle in which an INV returns.
  // The table removes one entry per cycle, so the completion waits a cycle.
  // The drain is ended so that the table sees it in the cycle of the INV
  // take, two edges after req rises.
  task automatic case_completion_meets_return();
    ring_msg_t inv_a;
    ring_msg_t sync;
    ring_msg_t inv_b;
    bit met;
    start_single("ring_sync_completion_meets_inv_return");
    u_single_inv.hold_drains = 1'b1;
    u_single_inv.release_drains = 0;

    write(0, CMD_INV_ASID);
    write(0, CMD_SYNC);
    write(0, CMD_INV_VMID);
    wait_out(inv_a, "first INV");
    wait_out(sync, "SYNC");
    wait_out(inv_b, "second INV");
    expect_message(sync, RING_SYNC, 1, "SYNC");
    send_in(inv_a);
    send_in(sync);
    cycles(20);
    if (u_single_inv.sync_done_count[0] != 0) fail("sync completed before its drain ended");

    @(posedge clk);
    in_phase = !in_phase;
    inv_b.phase = in_phase;
    single_in_data <= inv_b;
    single_in_req <= 1'b1;
    u_single_inv.release_drains <= 1;
    met = 1'b0;
    for (int i = 0; i < 8; i++) begin
      @(posedge clk);
      if (u_single.u_table.complete_match != '0 && u_single.u_table.return_inv) met = 1'b1;
    end
    if (!met) fail("completion and INV return did not meet, the corner was not reached");
    for (int i = 0; i < WAIT_LIMIT && !single_in_ack; i++) @(posedge clk);
    single_in_req <= 1'b0;
    for (int i = 0; i < WAIT_LIMIT && single_in_ack; i++) @(posedge clk);
    cycles(10);
    if (u_single_inv.sync_done_count[0] != 1) fail("sync did not complete exactly once");
    if (!single_ring.idle) fail("node not idle at the end");
    expect_no_handover();
    u_single_inv.hold_drains = 1'b0;
    report();
  endtask

  // Turns

  function automatic ring_msg_t foreign_message(int origin, int seq, logic [RING_NODES-1:0] turn);
    ring_msg_t msg;
    msg = '0;
    msg.msg_type = RING_INV;
    msg.origin = NODE_WIDTH'(origin);
    msg.seq = RING_SEQ_WIDTH'(seq);
    msg.op = CMD_INV_ASID;
    msg.asid = ASID_WIDTH'(seq + 1);
    msg.turn = turn;
    return msg;
  endfunction

  task automatic expect_forward(int origin, logic [RING_NODES-1:0] turn, string what);
    ring_msg_t msg;
    wait_out(msg, what);
    if (msg.msg_type != RING_INV || msg.origin != NODE_WIDTH'(origin) || msg.turn != turn) begin
      fail($sformatf(
           "expected %s with turn %b, got kind %0d origin %0d turn %b",
           what,
           turn,
           msg.msg_type,
           msg.origin,
           msg.turn
           ));
    end
  endtask

  // One handshake on ring_out with the testbench as receiver
  task automatic take_out(output ring_msg_t msg);
    int i;
    for (i = 0; i < WAIT_LIMIT && !single_out_req; i++) @(posedge clk);
    msg = ring_msg_t'(single_out_data);
    out_phase = msg.phase;
    single_out_ack <= 1'b1;
    for (i = 0; i < WAIT_LIMIT && single_out_req; i++) @(posedge clk);
    single_out_ack <= 1'b0;
    @(posedge clk);
    if (i == WAIT_LIMIT) fail("watchdog: ring_out handshake stuck");
  endtask

  // A null with a turn bit sets no yield. A message with the bit of node 2
  // holds the next command until a message of node 2 passes. An offer with
  // the last phase, dropped as a repeat, and a message of node 3 end nothing.
  task automatic case_turn_yield();
    ring_msg_t own;
    ring_msg_t null_message;
    start_single("ring_turn_yield");

    null_message = '0;
    null_message.msg_type = RING_NULL;
    null_message.turn = 4'b0100;
    send_in(null_message);
    write(0, CMD_INV_ASID);
    wait_out(own, "own INV after a null with a turn bit");
    expect_message(own, RING_INV, 0, "first own INV");
    send_in(own);

    send_in(foreign_message(1, 0, 4'b0100));
    expect_forward(1, 4'b0100, "INV of node 1 with the bit of node 2");
    write(0, CMD_INV_VMID);
    quiet(80, "yielding to node 2");
    send_in(foreign_message(2, 1, '0), 1'b1);
    quiet(60, "yielding after a repeat of node 2");
    send_in(foreign_message(3, 2, '0));
    expect_forward(3, '0, "INV of node 3");
    quiet(60, "yielding after a message of node 3");
    send_in(foreign_message(2, 3, '0));
    expect_forward(2, '0, "INV of node 2");
    wait_out(own, "own INV after the yield ended");
    expect_message(own, RING_INV, 1, "second own INV");
    if (own.turn != '0) fail("own INV carries a turn bit");
    send_in(own);
    cycles(10);
    if (!single_ring.idle) fail("node not idle at the end");
    report();
  endtask

  // With ring_out slow and arrivals waiting, a command counts the arrivals
  // the node takes. The node is hungry after four and marks the fifth and
  // later ones with its own bit (node 0), until its command enters.
  task automatic case_turn_hunger();
    ring_msg_t msg;
    ring_msg_t own;
    logic [RING_NODES-1:0] turn;
    start_single("ring_turn_hunger");
    out_auto = 1'b0;

    // The link register and both slots fill before the command is offered
    for (int i = 0; i < 3; i++) send_in(foreign_message(1, i, '0));
    write(0, CMD_INV_VMID);
    cycles(10);

    for (int i = 3; i < 9; i++) begin
      take_out(msg);
      if (msg.origin != 2'd1 || msg.seq != 8'(i - 3) || msg.turn != '0) begin
        fail($sformatf(
             "forwarded message %0d is origin %0d number %0d turn %b",
             i - 3,
             msg.origin,
             msg.seq,
             msg.turn
             ));
      end
      send_in(foreign_message(1, i, '0));
    end

    out_auto = 1'b1;
    for (int i = 6; i < 9; i++) begin
      turn = i < 7 ? 4'b0000 : 4'b0001;
      expect_forward(1, turn, $sformatf("forwarded INV %0d", i));
    end
    wait_out(own, "own INV after the hungry node's buffer drained");
    expect_message(own, RING_INV, 0, "own INV");
    if (own.turn != '0) fail("own INV carries a turn bit");

    // The entry ended the hunger
    send_in(foreign_message(1, 9, '0));
    expect_forward(1, '0, "INV forwarded after the command entered");
    send_in(own);
    cycles(10);
    if (!single_ring.idle) fail("node not idle at the end");
    report();
  endtask

  // A command of another node as it arrives on ring_in
  function automatic ring_msg_t foreign_inv(int origin, int seq);
    ring_msg_t msg;
    msg = foreign_message(origin, seq, '0);
    msg.world = 1'(seq);
    msg.asid = ASID_WIDTH'(16'h0a50 + seq);
    msg.vpn = VPN_WIDTH'(32'h1_2340 + seq);
    return msg;
  endfunction

  function automatic void expect_forwarded(ring_msg_t msg, ring_msg_t sent, string what);
    msg.phase = sent.phase;
    if (msg != sent) fail($sformatf("%s forwarded as %h, sent as %h", what, msg, sent));
  endfunction

  // Every arrival goes on unchanged and in order and is handed to kt_inv once
  task automatic expect_arrivals(ring_msg_t offered[]);
    ring_msg_t forwarded;
    foreach (offered[n]) begin
      wait_out(forwarded, "forwarded INV");
      expect_forwarded(forwarded, offered[n], $sformatf("arrival %0d", n));
    end
    cycles(20);
    if (u_single_inv.handed_invs != offered.size()) begin
      fail($sformatf(
           "%0d of %0d arrivals handed to kt_inv", u_single_inv.handed_invs, offered.size()));
    end
    if (!single_ring.idle) fail("node not idle at the end");
  endtask

  // Four own messages are out and none has returned, so the fifth waits for a return
  task automatic case_own_table_full();
    ring_msg_t sent[5];
    start_single("ring_own_table_full");
    for (int i = 0; i < 5; i++) write(i % NUM_WORLDS, CMD_INV_S1_ADDR);
    for (int i = 0; i < 4; i++) begin
      wait_out(sent[i], "own INV");
      expect_message(sent[i], RING_INV, i, "own INV");
    end
    quiet(100, "four own messages are unreturned");

    send_in(sent[0]);
    wait_out(sent[4], "fifth INV");
    expect_message(sent[4], RING_INV, 4, "fifth INV");
    if (u_single_inv.sent_cmds.size() != 5) fail("not every INV was taken from kt_inv");
    else for (int i = 0; i < 5; i++) expect_command(sent[i], u_single_inv.sent_cmds[i], "own INV");
    for (int i = 1; i < 5; i++) send_in(sent[i]);
    cycles(10);
    if (!single_ring.idle) fail("node not idle after every INV returned");
    expect_no_handover();
    report();
  endtask

  // The RESET of node 2 arrives while two own INVs are unreturned. The node
  // forwards it and sends both INVs again, in their order and with their numbers.
  task automatic case_resend_on_foreign_reset();
    ring_msg_t first[2];
    ring_msg_t foreign_reset;
    ring_msg_t out[3];
    ring_msg_t again[$];
    bit forwarded;
    start_single("ring_resend_on_foreign_reset");
    write(0, CMD_INV_S2_ADDR);
    write(1, CMD_INV_VMID);
    wait_out(first[0], "first INV");
    expect_message(first[0], RING_INV, 0, "first INV");
    wait_out(first[1], "second INV");
    expect_message(first[1], RING_INV, 1, "second INV");

    foreign_reset = '0;
    foreign_reset.msg_type = RING_RESET;
    foreign_reset.origin = 2'd2;
    send_in(foreign_reset);
    forwarded = 1'b0;
    for (int i = 0; i < 3; i++) begin
      wait_out(out[i], "message after the RESET of node 2");
      if (out[i].msg_type == RING_RESET && out[i].origin == 2'd2 && !forwarded) forwarded = 1'b1;
      else again.push_back(out[i]);
    end
    if (!forwarded) fail("RESET of node 2 not forwarded");
    if (again.size() != 2) begin
      fail("unreturned INVs not sent again");
    end else begin
      for (int i = 0; i < 2; i++) expect_forwarded(again[i], first[i], "INV sent again");
    end
    quiet(60, "both INVs were sent again");

    // The copies sent again return and free the table
    for (int i = 0; i < again.size(); i++) send_in(again[i]);
    cycles(10);
    if (!single_ring.idle) fail("node not idle after the INVs returned");
    expect_no_handover();
    report();
  endtask

  // The next node stops taking. The node takes arrivals until its buffer is
  // full and then holds ring_in, and once ring_out moves again every message
  // goes on in order and is handed to kt_inv once.
  task automatic case_buffer_full();
    ring_msg_t offered[];
    int taken;
    int i;
    start_single("ring_buffer_full");
    offered = new[4];
    out_auto = 1'b0;
    taken = 0;
    for (int n = 0; n < offered.size(); n++) begin
      offered[n] = foreign_inv(1, n);
      in_phase = !in_phase;
      offered[n].phase = in_phase;
      single_in_data <= offered[n];
      single_in_req  <= 1'b1;
      for (i = 0; i < 100 && !single_in_ack; i++) @(posedge clk);
      if (!single_in_ack) break;
      single_in_req <= 1'b0;
      for (i = 0; i < WAIT_LIMIT && single_in_ack; i++) @(posedge clk);
      taken++;
    end
    if (taken < 2) fail($sformatf("only %0d arrivals taken while ring_out was held", taken));
    if (taken == offered.size()) fail("ring_in never held while ring_out was held");

    // ring_out moves again, and the held offer is taken
    out_auto = 1'b1;
    for (int n = taken; n < offered.size(); n++) begin
      if (n != taken) begin
        in_phase = !in_phase;
        offered[n].phase = in_phase;
        single_in_data <= offered[n];
        single_in_req  <= 1'b1;
      end
      for (i = 0; i < WAIT_LIMIT && !single_in_ack; i++) @(posedge clk);
      single_in_req <= 1'b0;
      for (i = 0; i < WAIT_LIMIT && single_in_ack; i++) @(posedge clk);
      if (i == WAIT_LIMIT) fail("watchdog: ring_in handshake stuck");
    end
    expect_arrivals(offered);
    report();
  endtask

  // kt_inv takes arrivals only now and then, so an arrival waits for it
  task automatic case_handover_held();
    ring_msg_t offered[];
    start_single("ring_handover_held");
    offered = new[6];
    behaviour[NODES].apply_percent = 15;
    for (int n = 0; n < offered.size(); n++) begin
      offered[n] = foreign_inv(3, n);
      send_in(offered[n]);
      offered[n].phase = in_phase;
    end
    expect_arrivals(offered);
    behaviour[NODES].apply_percent = 100;
    report();
  endtask

  initial begin
    node_rst_n = '0;
    single_rst_n = 1'b0;
    single_in_req = 1'b0;
    single_in_data = '0;
    single_out_ack = 1'b0;
    out_auto = 1'b0;
    out_delay = 0;
    out_phase = 1'b0;
    in_phase = 1'b0;
    resets_on = 1'b0;
    count_covers = 1'b1;
    set_behaviour(0, 100, 4, 0);
    cycles(4);

    random_run("ring_traffic_seed1", 1, 20000, 0, 20, 80, 30);
    random_run("ring_traffic_seed2", 2, 20000, 0, 40, 50, 60);
    random_run("ring_resets_seed3", 3, 30000, 900, 20, 80, 30);
    random_run("ring_resets_seed4", 4, 30000, 400, 30, 70, 30);
    random_run("ring_resets_seed5", 5, 30000, 1500, 40, 90, 10);
    random_run("ring_resets_seed6", 6, 30000, 600, 10, 60, 100);
    random_run("ring_long_drains_seed7", 7, 40000, 3000, 40, 80, 20, 50);

    // Node clocks at 1:4 and 3:1 against their neighbours, then at ratios
    // that never line up
    set_clocks(10, 40, 10, 30);
    random_run("ring_clocks_seed8", 8, 40000, 700, 20, 80, 30);
    set_clocks(10, 30, 40, 14);
    random_run("ring_clocks_seed9", 9, 40000, 500, 30, 70, 30);
    set_clocks(BASE_PERIOD, BASE_PERIOD, BASE_PERIOD, BASE_PERIOD);

    // Saturating traffic: every node always has a command waiting
    random_run("ring_saturated_seed10", 10, 20000, 0, 100, 100, 4, 0);
    set_clocks(10, 30, 40, 14);
    random_run("ring_saturated_clocks_seed11", 11, 30000, 0, 100, 100, 4, 0);
    set_clocks(BASE_PERIOD, BASE_PERIOD, BASE_PERIOD, BASE_PERIOD);

    count_covers = 1'b0;
    check_covers();

    // The ring stays in reset while the directed cases run
    node_rst_n <= '0;
    cycles(2);

    case_own_inv_after_reset();
    case_early_sync_after_reset();
    case_receiver_reset();
    case_old_reset_returns();
    case_completion_meets_return();
    case_turn_yield();
    case_turn_hunger();
    case_own_table_full();
    case_resend_on_foreign_reset();
    case_buffer_full();
    case_handover_held();
    $finish;
  end
endmodule
