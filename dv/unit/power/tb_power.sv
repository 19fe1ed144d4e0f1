// Unit testbench for kt_power

// The checker keeps its model in blocking assignments on the clock edge.
/* verilator lint_off BLKSEQ */
module tb_power;
  import kt_pkg::*;

  localparam int TEST_CYCLE_LIMIT = 200000;
  localparam int RANDOM_CYCLES = 40000;

  // QREQn is answered at the third rising edge after it is first sampled at a new level
  localparam int ANSWER_EDGES = 3;

  // The decision sees the ring levels as sampled two edges before the answering edge
  localparam int RING_SAMPLE_EDGES = 2;

  // A gated clock runs for two cycles after the unit's last busy or wake-up cycle
  localparam int TAIL_CYCLES = 2;

  logic clk;
  logic rst_n;
  kt_power_if power ();

  logic qreqn;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic [NUM_PORTS-1:0] client_request;
  logic apb_psel;
  logic apb_penable;
  logic ring_in_req;
  logic ring_out_ack;
  logic ports_open;
  logic apb_select;
  logic apb_enable;
  logic apb_ready_open;
  logic [GATED_UNITS-1:0] gated_idle;
  logic [GATED_UNITS-1:0] gated_wake;
  logic ctx_idle;
  logic inv_idle;
  logic [GATED_UNITS-1:0] gated_clk;

  kt_power dut (
      .clk(clk),
      .rst_n(rst_n),
      .power(power),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .qactive(qactive),
      .client_request(client_request),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .ring_in_req(ring_in_req),
      .ring_out_ack(ring_out_ack),
      .ports_open(ports_open),
      .apb_select(apb_select),
      .apb_enable(apb_enable),
      .apb_ready_open(apb_ready_open),
      .gated_idle(gated_idle),
      .gated_wake(gated_wake),
      .ctx_idle(ctx_idle),
      .inv_idle(inv_idle),
      .gated_clk(gated_clk),
      .test_enable(1'b0)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  string test_name;
  int test_errors;
  string first_error;
  int cycle;
  int test_start_cycle;

  function automatic void fail(string message);
    if (test_errors == 0) first_error = message;
    test_errors++;
    $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    test_errors = 0;
    first_error = "";
    test_start_cycle = cycle;
  endtask

  task automatic end_test();
    if (test_errors == 0) $display("RESULT %s PASS", test_name);
    else $display("RESULT %s FAIL %s", test_name, first_error);
  endtask

  // Model
  // Index n holds QREQn as sampled n edges ago
  logic [ANSWER_EDGES+1:0] qreqn_seen;
  logic [RING_SAMPLE_EDGES-1:0] ring_seen;
  logic model_acceptn;
  logic model_deny;
  logic model_setup;
  logic [GATED_UNITS-1:0][TAIL_CYCLES-1:0] model_tail;
  logic [GATED_UNITS-1:0] model_clock;
  int accepts;
  int denials;

  function automatic logic arriving();
    return client_request != '0 || apb_psel || ring_in_req || ring_out_ack;
  endfunction

  function automatic logic arriving_sampled();
    return client_request != '0 || apb_psel || ring_seen[RING_SAMPLE_EDGES-1];
  endfunction

  function automatic logic all_idle();
    return gated_idle == '1 && ctx_idle && inv_idle;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - test_start_cycle > TEST_CYCLE_LIMIT) begin
      $display("RESULT %s FAIL watchdog after %0d cycles", test_name, TEST_CYCLE_LIMIT);
      $finish;
    end

    // Step the model on the values of the cycle that this edge ends
    for (int unit = 0; unit < GATED_UNITS; unit++) begin
      logic active;
      active = !gated_idle[unit] || gated_wake[unit];
      model_clock[unit] = !power.clock_gate[unit] || !rst_n || active || model_tail[unit] != '0;
      model_tail[unit] = rst_n ? {model_tail[unit][TAIL_CYCLES-2:0], active} : '1;
    end
    if (!rst_n) begin
      qreqn_seen = '1;
      model_acceptn = 1'b1;
      model_deny = 1'b0;
      model_setup = 1'b0;
    end else begin
      model_setup = apb_psel && model_acceptn && !(apb_penable && model_setup);
      qreqn_seen  = {qreqn_seen[ANSWER_EDGES:0], qreqn};
      if (qreqn_seen[ANSWER_EDGES] != qreqn_seen[ANSWER_EDGES+1]) begin
        if (!qreqn_seen[ANSWER_EDGES]) begin
          if (power.accept_enable && all_idle() && !arriving_sampled()) begin
            model_acceptn = 1'b0;
            accepts++;
          end else begin
            model_deny = 1'b1;
            denials++;
          end
        end else begin
          model_acceptn = 1'b1;
          model_deny = 1'b0;
        end
      end
    end
    ring_seen = rst_n ? {ring_seen[RING_SAMPLE_EDGES-2:0], ring_in_req || ring_out_ack} : '0;

    // Compare once the edge has settled
    #1;
    if (qacceptn !== (model_acceptn || !rst_n))
      fail($sformatf("qacceptn %b, expected %b", qacceptn, model_acceptn || !rst_n));
    if (qdeny !== (model_deny && rst_n))
      fail($sformatf("qdeny %b, expected %b", qdeny, model_deny && rst_n));
    if (qactive !== (rst_n && (arriving() || !all_idle())))
      fail($sformatf("qactive %b, expected %b", qactive, rst_n && (arriving() || !all_idle())));
    if (rst_n) begin
      if (ports_open !== model_acceptn)
        fail($sformatf("ports_open %b, expected %b", ports_open, model_acceptn));
      if (apb_select !== (apb_psel && model_acceptn))
        fail($sformatf("apb_select %b, expected %b", apb_select, apb_psel && model_acceptn));
      if (apb_enable !== (apb_penable && model_acceptn && model_setup))
        fail($sformatf(
             "apb_enable %b, expected %b", apb_enable, apb_penable && model_acceptn && model_setup
             ));
      if (apb_ready_open !== (model_acceptn && (model_setup || !apb_penable)))
        fail($sformatf(
             "apb_ready_open %b, expected %b",
             apb_ready_open,
             model_acceptn && (model_setup || !apb_penable)
             ));
    end
    for (int unit = 0; unit < GATED_UNITS; unit++) begin
      if (gated_clk[unit] !== model_clock[unit])
        fail($sformatf(
             "unit %0d clock %s, expected %s",
             unit,
             gated_clk[unit] ? "ran" : "stopped",
             model_clock[unit] ? "to run" : "to stop"
             ));
    end
  end

  // Stimulus, driven at the falling edge
  task automatic quiet();
    client_request = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    ring_in_req = 1'b0;
    ring_out_ack = 1'b0;
    gated_idle = '1;
    gated_wake = '0;
    ctx_idle = 1'b1;
    inv_idle = 1'b1;
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    qreqn = 1'b1;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Lower QREQn and wait for the answer, returning 1 if it was an accept
  task automatic request(output bit accepted);
    qreqn = 1'b0;
    for (int wait_cycle = 0; wait_cycle < 10; wait_cycle++) begin
      @(negedge clk);
      if (!qacceptn || qdeny) break;
    end
    accepted = !qacceptn;
    if (qacceptn && !qdeny) fail("no answer to QREQn");
  endtask

  task automatic release_request();
    qreqn = 1'b1;
    for (int wait_cycle = 0; wait_cycle < 10; wait_cycle++) begin
      @(negedge clk);
      if (qacceptn && !qdeny) break;
    end
    if (!qacceptn || qdeny) fail("no return to run after QREQn rose");
  endtask

  task automatic expect_answer(bit accept, string what);
    bit accepted;
    request(accepted);
    if (accepted != accept) fail($sformatf("%s: %s", what, accepted ? "accepted" : "denied"));
    wait_cycles($urandom_range(3));
    release_request();
    wait_cycles(1);
  endtask

  // One wake-up source at a time, raised while stopped
  task automatic wake_source(int source, bit level);
    case (source)
      0, 1, 2, 3: client_request[source] = level;
      4: apb_psel = level;
      5: ring_in_req = level;
      default: ring_out_ack = level;
    endcase
  endtask

  initial begin
    int seed;
    bit accepted;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    test_start_cycle = 0;
    test_name = "startup";
    accepts = 0;
    denials = 0;
    model_tail = '1;
    ring_seen = '0;
    power.clock_gate = '0;
    power.accept_enable = 1'b0;
    quiet();
    rst_n = 1'b0;
    qreqn = 1'b1;
    @(negedge clk);

    // Outputs in reset with every input busy, and every clock running
    begin_test("power_reset");
    client_request = '1;
    apb_psel = 1'b1;
    ring_in_req = 1'b1;
    ring_out_ack = 1'b1;
    gated_idle = '0;
    power.clock_gate = '1;
    power.accept_enable = 1'b1;
    qreqn = 1'b0;
    wait_cycles(6);
    quiet();
    qreqn = 1'b1;
    apply_reset(2);
    wait_cycles(4);
    end_test();

    // Quiescence accepted when idle, and the ports closed until QACCEPTn is high again
    begin_test("power_accept");
    power.accept_enable = 1'b1;
    for (int round = 0; round < 4; round++) begin
      request(accepted);
      if (!accepted) fail("idle instance denied");
      wait_cycles($urandom_range(1, 6));
      if (ports_open) fail("ports open while stopped");
      release_request();
      if (!ports_open) fail("ports closed after exit");
      wait_cycles($urandom_range(2));
    end
    end_test();

    // Denied while any unit is busy
    begin_test("power_deny_busy");
    for (int unit = 0; unit < GATED_UNITS + 2; unit++) begin
      quiet();
      if (unit < GATED_UNITS) gated_idle[unit] = 1'b0;
      else if (unit == GATED_UNITS) ctx_idle = 1'b0;
      else inv_idle = 1'b0;
      expect_answer(0, $sformatf("busy unit %0d", unit));
    end
    quiet();
    expect_answer(1, "all idle again");
    end_test();

    // Denied while anything is arriving at a port
    begin_test("power_deny_arriving");
    for (int source = 0; source < 7; source++) begin
      quiet();
      wake_source(source, 1'b1);
      expect_answer(0, $sformatf("source %0d arriving", source));
    end
    quiet();
    end_test();

    // ACCEPT_ENABLE clear denies every request
    begin_test("power_deny_disabled");
    power.accept_enable = 1'b0;
    for (int round = 0; round < 3; round++) expect_answer(0, "ACCEPT_ENABLE clear");
    power.accept_enable = 1'b1;
    expect_answer(1, "ACCEPT_ENABLE set again");
    end_test();

    // QACTIVE from each source while stopped, and the exit that follows
    begin_test("power_wake");
    for (int source = 0; source < 7; source++) begin
      quiet();
      request(accepted);
      if (!accepted) fail("idle instance denied");
      wait_cycles($urandom_range(1, 4));
      if (qactive) fail("QACTIVE high while stopped and quiet");
      wake_source(source, 1'b1);
      #1;
      if (!qactive) fail($sformatf("QACTIVE low with source %0d raised", source));
      wait_cycles($urandom_range(1, 8));
      if (!qactive) fail($sformatf("QACTIVE dropped with source %0d still high", source));
      release_request();
      quiet();
      wait_cycles(1);
    end
    end_test();

    // A ring request raised in the cycle of the accept keeps QACTIVE up
    begin_test("power_dr19");
    for (int round = 0; round < 4; round++) begin
      quiet();
      qreqn = 1'b0;
      while (qacceptn && !qdeny) begin
        @(posedge clk);
        #2;
        if (!qacceptn || qdeny) break;
        @(negedge clk);
      end
      if (!qacceptn) begin
        if (round[0]) ring_in_req = 1'b1;
        else ring_out_ack = 1'b1;
        #1;
        if (!qactive) fail("QACTIVE low with a raw ring level raised as the request was accepted");
        wait_cycles($urandom_range(4, 12));
        if (!qactive) fail("QACTIVE dropped while the raw ring level is high");
      end else begin
        fail("idle instance denied");
      end
      @(negedge clk);
      release_request();
      quiet();
      wait_cycles(1);
    end
    end_test();

    // A ring level raised before the sample that the decision uses gets a
    // denial. One raised after it gets an accept, holds QACTIVE up while the
    // ports stay closed, and is seen only after the exit.
    begin_test("power_ring_sample");
    for (int round = 0; round < 8; round++) begin
      int lead;
      bit ring_in;
      bit denied;
      lead = round % 4;
      ring_in = round < 4;
      quiet();
      qreqn = 1'b0;
      wait_cycles(ANSWER_EDGES - lead);
      if (ring_in) ring_in_req = 1'b1;
      else ring_out_ack = 1'b1;
      wait_cycles(lead);
      @(posedge clk);
      #2;
      denied = qdeny;
      if (lead >= RING_SAMPLE_EDGES && !denied) begin
        fail($sformatf("ring level raised %0d cycles before the answer was not denied", lead));
      end
      if (lead < RING_SAMPLE_EDGES) begin
        if (qacceptn) begin
          fail($sformatf("ring level raised %0d cycles before the answer was not accepted", lead));
        end
        if (!qactive) fail("QACTIVE low with a ring level raised after the sample");
        repeat (4) begin
          @(negedge clk);
          if (ports_open || !qactive) fail("ports opened or QACTIVE fell while stopped");
        end
      end
      @(negedge clk);
      release_request();
      quiet();
      wait_cycles(1);
    end
    end_test();

    // An APB transfer started while stopped reaches the register file as a
    // setup phase and then an access phase
    begin_test("power_apb_hold");
    for (int round = 0; round < 3; round++) begin
      quiet();
      request(accepted);
      apb_psel = 1'b1;
      @(negedge clk);
      apb_penable = 1'b1;
      wait_cycles(round);
      qreqn = 1'b1;
      while (!qacceptn) @(negedge clk);
      if (!apb_select || apb_enable || apb_ready_open)
        fail("first cycle after exit is not a setup phase with PREADY held");
      @(negedge clk);
      if (!apb_enable || !apb_ready_open) fail("access phase did not follow the setup phase");
      quiet();
      wait_cycles(2);
    end
    end_test();

    // Gate enables under random busy, wake-up and CLOCK_GATE patterns
    begin_test("power_gates");
    for (int step = 0; step < 4000; step++) begin
      @(negedge clk);
      if ($urandom_range(7) == 0) power.clock_gate = GATED_UNITS'($urandom);
      for (int unit = 0; unit < GATED_UNITS; unit++) begin
        gated_idle[unit] = $urandom_range(3) != 0;
        gated_wake[unit] = $urandom_range(5) == 0;
      end
      if ($urandom_range(9) == 0) begin
        repeat ($urandom_range(8)) @(negedge clk);
        gated_idle = '1;
        gated_wake = '0;
        repeat ($urandom_range(8)) @(negedge clk);
      end
      if ($urandom_range(499) == 0) apply_reset($urandom_range(1, 3));
    end
    quiet();
    power.clock_gate = '0;
    wait_cycles(4);
    end_test();

    // Random controller and instance, with resets
    begin_test("power_random");
    accepts = 0;
    denials = 0;
    for (int step = 0; step < RANDOM_CYCLES; step++) begin
      @(negedge clk);
      if ($urandom_range(49) == 0) power.accept_enable = $urandom_range(3) != 0;
      if ($urandom_range(99) == 0) power.clock_gate = GATED_UNITS'($urandom);
      if ($urandom_range(3) == 0) begin
        for (int unit = 0; unit < GATED_UNITS; unit++) begin
          gated_idle[unit] = $urandom_range(15) != 0;
          gated_wake[unit] = $urandom_range(15) == 0;
        end
        ctx_idle = $urandom_range(31) != 0;
        inv_idle = $urandom_range(31) != 0;
        client_request = $urandom_range(15) == 0 ? NUM_PORTS'($urandom) : '0;
        ring_in_req = $urandom_range(31) == 0;
        ring_out_ack = $urandom_range(31) == 0;
        apb_psel = $urandom_range(15) == 0;
        apb_penable = apb_psel && $urandom_range(1) == 0;
      end

      // Units stay idle while stopped, as the closed ports keep them at the top
      if (!qacceptn) begin
        gated_idle = '1;
        gated_wake = '0;
        ctx_idle   = 1'b1;
        inv_idle   = 1'b1;
      end

      // A legal controller: request from run, release once answered
      if (qreqn && qacceptn && !qdeny && $urandom_range(19) == 0) qreqn = 1'b0;
      else if (!qreqn && (!qacceptn || qdeny) && $urandom_range(qactive ? 1 : 9) == 0) qreqn = 1'b1;

      if ($urandom_range(4999) == 0) apply_reset($urandom_range(1, 3));
    end
    quiet();
    qreqn = 1'b1;
    wait_cycles(8);
    $display("INFO power_random: %0d accepts, %0d denials", accepts, denials);
    if (accepts < 20 || denials < 20) fail("too few accepts or denials to mean anything");
    end_test();

    $finish;
  end
endmodule
