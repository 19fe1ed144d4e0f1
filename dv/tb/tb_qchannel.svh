// Q-Channel driver and protocol monitor, on in every top-level test

// Counts seen by the monitor
int unsigned qch_accepts = 0;
int unsigned qch_denies = 0;
int unsigned qch_stopped_cycles = 0;
int unsigned qch_errors = 0;

// Open client transactions per port and open table-port reads, counted from the handshakes
int unsigned qch_client_open[PORTS] = '{default: 0};
int unsigned qch_table_open = 0;

// State at the previous edge
logic qch_reqn_last = 1'b1;
logic qch_acceptn_last = 1'b1;
logic qch_deny_last = 1'b0;
bit qch_idle_last = 1'b0;
bit [2:0] qch_ring_raw_history = '0;
bit [2:0] qch_quiet_history = '0;
bit qch_pready_open_due = 1'b0;
logic qch_access_last = 1'b0;

// Edge at which the answer to the last change of qreqn must show. After a reset with qreqn low
// the specification gives no exact edge, so we allow a window there.
longint qch_answer_due = -1;
bit qch_answer_loose = 1'b0;

function automatic void qch_fail(string message);
  if (qch_errors < 20) fail($sformatf("Q-Channel: %s", message));
  qch_errors++;
endfunction

// Per-port views of the client and downstream channels
logic [PORTS-1:0] qch_requesting;
logic [1:0] qch_opening[PORTS];
logic [1:0] qch_closing[PORTS];
logic [7:0] qch_port_active[PORTS];

for (genvar port = 0; port < PORTS; port++) begin : qch_view_gen
  assign qch_requesting[port] = client_bus[port].awvalid || client_bus[port].wvalid ||
      client_bus[port].arvalid;
  assign qch_opening[port] = {
    client_bus[port].arvalid && client_bus[port].arready,
    client_bus[port].awvalid && client_bus[port].awready
  };
  assign qch_closing[port] = {
    client_bus[port].rvalid && client_bus[port].rready && client_bus[port].rlast,
    client_bus[port].bvalid && client_bus[port].bready
  };
  assign qch_port_active[port] = {
    client_bus[port].awready,
    client_bus[port].wready,
    client_bus[port].arready,
    client_bus[port].rvalid,
    client_bus[port].bvalid,
    down_bus[port].awvalid,
    down_bus[port].wvalid,
    down_bus[port].arvalid
  };
end

function automatic int unsigned qch_open_transactions();
  int unsigned total;
  total = 0;
  foreach (qch_client_open[port]) total += qch_client_open[port];
  return total;
endfunction

// Outputs that must be low while the ports are closed, by name
function automatic string qch_closed_activity();
  string names[8] = '{
      "m%0d_arvalid",
      "m%0d_wvalid",
      "m%0d_awvalid",
      "s%0d_bvalid",
      "s%0d_rvalid",
      "s%0d_arready",
      "s%0d_wready",
      "s%0d_awready"
  };
  string active;
  active = "";
  for (int port = 0; port < PORTS; port++) begin
    for (int i = 0; i < 8; i++) begin
      if (qch_port_active[port][i]) active = {active, " ", $sformatf(names[i], port)};
    end
  end
  if (table_bus.arvalid) active = {active, " t_arvalid"};
  if (table_bus.awvalid) active = {active, " t_awvalid"};
  if (table_bus.wvalid) active = {active, " t_wvalid"};
  if (apb_pready) active = {active, " apb_pready"};
  if (ring_in_ack) active = {active, " ring_in_ack"};
  if (ring_out_req) active = {active, " ring_out_req"};
  return active;
endfunction

// Handshake rules, answer timing, closed ports and QACTIVE. Each edge looks at the values of the
// cycle that it ends, and the open counts are brought up to date last.
always @(posedge clk) begin
  bit ring_raw;
  bit wake_inputs;
  bit work_held;
  bit idle_now;
  ring_raw = ring_in_req || ring_out_ack || ring_out_ack_wake;
  wake_inputs = (|qch_requesting) || apb_psel || ring_raw;
  work_held = qch_open_transactions() != 0 || qch_table_open != 0 || ring_out_req ||
      ring_in_ack || table_bus.awvalid || table_bus.wvalid;
  idle_now = !(|qch_requesting) && !apb_psel && !work_held && kt_ref_pkg::qch_accept_enable;

  if (!rst_n || !rst_n_last) begin
    qch_reqn_last = 1'b1;
    qch_acceptn_last = 1'b1;
    qch_deny_last = 1'b0;
    qch_answer_due = -1;
    qch_answer_loose = 1'b0;
    qch_pready_open_due = 1'b0;
    // A request held low through reset is a new request once reset ends
    if (rst_n && !qreqn) begin
      qch_reqn_last = 1'b0;
      qch_answer_due = longint'(cycle) + 8;
      qch_answer_loose = 1'b1;
    end
  end else begin
    bit reqn_changed;
    bit accept_changed;
    bit deny_changed;

    if (!qacceptn && qdeny) qch_fail("QACCEPTn low and QDENY high together");

    // Controller side, which the testbench drives
    reqn_changed = qreqn != qch_reqn_last;
    if (reqn_changed) begin
      if (!qreqn && !(qch_acceptn_last && !qch_deny_last)) begin
        qch_fail("testbench lowered QREQn outside RUN");
      end
      if (qreqn && !(!qch_acceptn_last && !qch_deny_last) && !(qch_acceptn_last && qch_deny_last))
      begin
        qch_fail("testbench raised QREQn outside STOPPED and DENIED");
      end
      qch_answer_due = longint'(cycle) + 4;
      qch_answer_loose = 1'b0;
    end

    // Device side
    accept_changed = qacceptn != qch_acceptn_last;
    deny_changed = qdeny != qch_deny_last;
    if (accept_changed || deny_changed) begin
      if (accept_changed && deny_changed) qch_fail("QACCEPTn and QDENY changed on one edge");
      if (qch_answer_due < 0) begin
        qch_fail("answer with no change of QREQn to answer");
      end else if (!qch_answer_loose && longint'(cycle) != qch_answer_due) begin
        qch_fail($sformatf(
                 "answered %0d edges after QREQn was first sampled, expected 3",
                 longint'(cycle) - qch_answer_due + 3
                 ));
      end
      if (accept_changed && !qacceptn && qreqn) qch_fail("QACCEPTn fell with QREQn high");
      if (accept_changed && qacceptn && !qreqn) qch_fail("QACCEPTn rose with QREQn low");
      if (deny_changed && qdeny && (qreqn || !qacceptn)) qch_fail("QDENY rose outside REQUEST");
      if (deny_changed && !qdeny && !qreqn) qch_fail("QDENY fell with QREQn low");
      qch_answer_due = -1;

      // The conditions of an accept hold in the cycle that ends with the answering edge. The ring
      // levels count as sampled two edges earlier, and a req that rises after that sample waits
      // at the closed port. We look one more cycle back to stay clear of the neighbours' edges.
      if (accept_changed && !qacceptn) begin
        qch_accepts++;
        if (!qch_idle_last) begin
          qch_fail($sformatf(
                   "accepted with work or requests open (ACCEPT_ENABLE %0d)",
                   kt_ref_pkg::qch_accept_enable
                   ));
        end
        if (qch_ring_raw_history[2]) qch_fail("accepted before the ring links were at rest");
      end
      // QACTIVE covers every condition of an accept but ACCEPT_ENABLE and the ring levels of two
      // edges before, so a deny after three quiet cycles with ACCEPT_ENABLE set is a fault
      if (deny_changed && qdeny) begin
        qch_denies++;
        if (qch_quiet_history == 3'b111) begin
          qch_fail("denied with QACTIVE low and ACCEPT_ENABLE set in the three cycles before");
        end
      end
    end else if (qch_answer_due >= 0 && longint'(cycle) >= qch_answer_due) begin
      if (!qch_answer_loose || longint'(cycle) >= qch_answer_due + 8) begin
        qch_fail("no answer to the last change of QREQn");
        qch_answer_due = -1;
      end
    end

    // Closed ports, and the wait state of an APB transfer that waited through them
    if (!qacceptn) begin
      string active;
      qch_stopped_cycles++;
      active = qch_closed_activity();
      if (active != "") qch_fail($sformatf("ports closed but active:%s", active));
    end
    if (qch_pready_open_due) begin
      if (!apb_pready) qch_fail("APB transfer held by the closed ports did not complete");
      qch_pready_open_due = 1'b0;
    end
    if (qacceptn && !qch_acceptn_last && qch_access_last && apb_psel && apb_penable) begin
      if (apb_pready) qch_fail("APB transfer held by the closed ports got no extra wait state");
      qch_pready_open_due = 1'b1;
    end

    qch_reqn_last = qreqn;
    qch_acceptn_last = qacceptn;
    qch_deny_last = qdeny;
  end

  // QACTIVE is combinational, so it shows every term in the same cycle, also in the first cycle
  // after reset
  if (rst_n) begin
    if (wake_inputs && !qactive) begin
      qch_fail($sformatf(
               "QACTIVE low with a request at the inputs (client VALID %0d, PSEL %0d, ring %0d)",
               |qch_requesting,
               apb_psel,
               ring_raw
               ));
    end
    if (work_held && !qactive) begin
      qch_fail($sformatf(
               "QACTIVE low with work open (%0d transactions, %0d table reads, ring out %0d in %0d)",
               qch_open_transactions(),
               qch_table_open,
               ring_out_req,
               ring_in_ack
               ));
    end
  end

  // Open counts
  if (!rst_n) begin
    qch_client_open = '{default: 0};
    qch_table_open  = 0;
  end else begin
    for (int port = 0; port < PORTS; port++) begin
      qch_client_open[port] += 32'(qch_opening[port][0]) + 32'(qch_opening[port][1]);
      qch_client_open[port] -= 32'(qch_closing[port][0]) + 32'(qch_closing[port][1]);
    end
    if (table_bus.arvalid && table_bus.arready) qch_table_open++;
    if (table_bus.rvalid && table_bus.rready && table_bus.rlast) qch_table_open--;
  end

  qch_idle_last = idle_now && rst_n;
  qch_ring_raw_history = {qch_ring_raw_history[1:0], ring_raw};
  qch_quiet_history = {
    qch_quiet_history[1:0], rst_n && !qactive && !ring_raw && kt_ref_pkg::qch_accept_enable
  };
  qch_access_last = apb_psel && apb_penable;
end

// Driver. Each task changes QREQn on an edge and returns once the instance has answered.

task automatic qch_wait_answer(int unsigned max_cycles = 12);
  int unsigned waited;
  logic acceptn;
  logic deny;
  acceptn = qacceptn;
  deny = qdeny;
  waited = 0;
  while (qacceptn === acceptn && qdeny === deny && waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
  if (qacceptn === acceptn && qdeny === deny) qch_fail("no answer within the test's wait");
endtask

// Returns 1 for an accept and 0 for a deny
task automatic qch_request(output bit accepted);
  @(posedge clk);
  if (!qacceptn || qdeny) qch_fail("test asked for quiescence outside RUN");
  qreqn <= 1'b0;
  @(posedge clk);
  qch_wait_answer();
  accepted = !qacceptn;
endtask

// Back to RUN from STOPPED or DENIED
task automatic qch_release();
  @(posedge clk);
  qreqn <= 1'b1;
  @(posedge clk);
  qch_wait_answer();
  if (!qacceptn || qdeny) qch_fail("not back in RUN after QREQn rose");
endtask

task automatic qch_accept_enable(bit on);
  apb_write(1'b0, kt_ref_pkg::REG_QCH_CTRL, 32'(on));
endtask

task automatic qch_expect(bit accepted, bit expected, string what);
  if (accepted != expected) begin
    fail($sformatf("Q-Channel %s %s, expected %s", what, accepted ? "accepted" : "denied",
                   expected ? "accept" : "deny"));
  end
endtask

// Clock controller. It stops clk a few cycles after an accept and starts it again once QACTIVE
// rises, then raises QREQn, as an SoC clock controller does. It runs on clk_free.
int unsigned qcc_stop_delay = 2;
int unsigned qcc_wake_delay = 2;
int unsigned qcc_stop_limit = 20000;
int unsigned qcc_stop_max = 0;
int unsigned qcc_stops = 0;
int unsigned qcc_wakes = 0;
int unsigned qcc_ring_in_wakes = 0;
int unsigned qcc_timed_restarts = 0;
longint qcc_stop_cycles = 0;
bit qcc_stopped = 1'b0;

// While clk is stopped the instance holds no work, so QACTIVE must equal its raw wake terms. A
// client VALID or PSEL raised between the accept and the stop stays high through the stop, and the
// ring links can still move on the neighbours' own clocks. A term that changes in the sampling time
// unit may not have reached QACTIVE yet, so a mismatch is sampled again one unit later before it
// fails.
function automatic bit qcc_qactive_matches();
  return qactive == ((|qch_requesting) || apb_psel || ring_in_req || ring_out_ack ||
                     ring_out_ack_wake);
endfunction

task automatic qcc_check_qactive(string where);
  if (qcc_qactive_matches()) return;
  #1;
  if (qcc_qactive_matches()) return;
  qch_fail($sformatf(
           "QACTIVE %0d %s with client VALID %0d, PSEL %0d, ring_in req %0d and ring_out ack %0d",
           qactive,
           where,
           |qch_requesting,
           apb_psel,
           ring_in_req,
           ring_out_ack || ring_out_ack_wake
           ));
endtask

// One request. Returns 1 when it was accepted, in which case the clock has been stopped and
// started again and the instance is back in RUN.
task automatic qcc_request(output bit accepted);
  longint waited;
  qch_request(accepted);
  if (!accepted) begin
    qch_release();
    return;
  end

  repeat (qcc_stop_delay) @(posedge clk_free);
  instance_clock_run = 1'b0;
  @(negedge clk_free);
  qcc_stopped = 1'b1;
  qcc_stops++;

  // Stopped: sample a time unit after each edge of clk_free until QACTIVE rises
  waited = 0;
  forever begin
    @(posedge clk_free or negedge clk_free);
    #1;
    waited++;
    qcc_check_qactive("while stopped");
    if (qactive) break;

    // A controller may also start the clock for reasons of its own
    if (qcc_stop_max != 0 && waited >= 2 * longint'(qcc_stop_max)) begin
      qcc_timed_restarts++;
      break;
    end
    if (waited >= 2 * longint'(qcc_stop_limit)) begin
      qch_fail($sformatf("clock stopped for %0d cycles and QACTIVE never rose", qcc_stop_limit));
      break;
    end
  end
  qcc_check_qactive("at the wake-up");
  qcc_wakes += int'(qactive);
  qcc_ring_in_wakes += int'(qactive && ring_in_req);
  qcc_stop_cycles += waited / 2;

  repeat (qcc_wake_delay) @(posedge clk_free);
  instance_clock_run = 1'b1;
  qcc_stopped = 1'b0;
  @(posedge clk);
  qch_release();
endtask
