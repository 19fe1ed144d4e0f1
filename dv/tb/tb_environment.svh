// Environment tasks called by the random and directed tests

// Reset
task automatic reset_enter();
  @(posedge clk);
  rst_n_next <= 1'b0;
  @(posedge clk);
  @(posedge clk);
  flush_scoreboard();
endtask

task automatic reset_leave();
  @(posedge clk);
  rst_n_next <= 1'b1;
endtask

task automatic tb_reset(int unsigned cycles = 20);
  reset_enter();
  repeat (cycles) @(posedge clk);
  model::reset_model();
  reset_leave();
endtask

// The model has no register reset of its own, so we write every register of the mirror back
// to its reset value. Read-only counters such as FQ_PROD and SYNC_COUNT cannot be put back.
function automatic void reset_register_mirror();
  bit error;
  bit [11:0] read_write[12] = '{
      kt_ref_pkg::REG_CTRL,
      kt_ref_pkg::REG_STRTAB_BASE_LO,
      kt_ref_pkg::REG_STRTAB_BASE_HI,
      kt_ref_pkg::REG_STRTAB_SIZE,
      kt_ref_pkg::REG_CMD_ADDR,
      kt_ref_pkg::REG_CMD_CTX,
      kt_ref_pkg::REG_FQ_BASE_LO,
      kt_ref_pkg::REG_FQ_BASE_HI,
      kt_ref_pkg::REG_FQ_SIZE,
      kt_ref_pkg::REG_FQ_CONS,
      kt_ref_pkg::REG_CLOCK_GATE,
      kt_ref_pkg::REG_QCH_CTRL
  };
  bit [11:0] write_one_to_clear[3] = '{
      kt_ref_pkg::REG_STATUS,
      kt_ref_pkg::REG_CMD_STATUS,
      kt_ref_pkg::REG_FQ_STATUS
  };
  for (int world = 0; world < 2; world++) begin
    foreach (read_write[i]) begin
      model::apb_write(world[0], read_write[i], 32'h0, 4'hf, error);
    end
    foreach (write_one_to_clear[i]) begin
      model::apb_write(world[0], write_one_to_clear[i], 32'hffff_ffff, 4'hf, error);
    end
  end
endfunction

task automatic tb_reset_keep_model(int unsigned cycles = 20);
  reset_enter();
  reset_register_mirror();
  repeat (cycles) @(posedge clk);
  reset_leave();
endtask

// Registers
task automatic apb_transfer(apb_request_t request, output apb_result_t result);
  int unsigned ticket;
  ticket = apb_issued++;
  apb_requests.push_back(request);
  while (apb_completed <= ticket) @(posedge clk);
  result = apb_results[ticket];
  apb_results.delete(ticket);
endtask

task automatic apb_write(bit world, bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
  apb_result_t result;
  bit expected_error;
  apb_transfer('{write: 1'b1, world: world, addr: addr, data: data, strb: strb}, result);
  if (result.aborted) return;
  model::apb_write(world, addr, data, strb, expected_error);
  if (result.error != expected_error) begin
    fail($sformatf(
         "APB write %s %h = %h strobe %b: PSLVERR %0d, expected %0d",
         world ? "normal" : "secure",
         addr,
         data,
         strb,
         result.error,
         expected_error
         ));
  end
endtask

task automatic apb_read(bit world, bit [11:0] addr, output bit [31:0] data);
  apb_result_t result;
  bit expected_error;
  bit [31:0] expected;
  apb_transfer('{write: 1'b0, world: world, addr: addr, data: 32'h0, strb: 4'h0}, result);
  data = result.data;
  if (result.aborted) return;
  model::apb_read(world, addr, expected, expected_error);

  // The free entries of the command queue depend on the ring, so they are only bounded
  if (addr == kt_ref_pkg::REG_CMD_STATUS && result.data[3:0] <= expected[3:0]) begin
    expected[3:0] = result.data[3:0];
  end
  if (result.error != expected_error || result.data != expected) begin
    fail($sformatf(
         "APB read %s %h: %h PSLVERR %0d, expected %h PSLVERR %0d",
         world ? "normal" : "secure",
         addr,
         result.data,
         result.error,
         expected,
         expected_error
         ));
  end
endtask

// Client requests, queued without waiting
task automatic client_read(int port, bit [3:0] id, bit [40:0] addr, bit [7:0] len, bit [2:0] prot,
                           bit [7:0] sid, bit [2:0] size = 3'd4, bit [1:0] burst = BURST_INCR);
  void'(queue_request(port, 1'b0, make_request(id, addr, len, prot, sid, size, burst)));
endtask

task automatic client_write(int port, bit [3:0] id, bit [40:0] addr, bit [7:0] len, bit [2:0] prot,
                            bit [7:0] sid, bit [2:0] size = 3'd4, bit [1:0] burst = BURST_INCR);
  void'(queue_request(port, 1'b1, make_request(id, addr, len, prot, sid, size, burst)));
endtask

task automatic wait_quiet(int unsigned max_cycles = 200000);
  int unsigned waited;
  waited = 0;
  while (outstanding != 0 && waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
  if (outstanding != 0) begin
    int shown;
    fail($sformatf("%0d requests still outstanding after %0d cycles", outstanding, max_cycles));
    shown = 0;
    foreach (transactions[tag]) begin
      if (shown < 8) begin
        $display("  outstanding: %s, accepted %0d, downstream %0d, beats %0d", describe(tag),
                 transactions[tag].accepted, transactions[tag].down_seen, transactions[tag].beats);
      end
      shown++;
    end
  end
  repeat (2) @(posedge clk);
  check_leftovers();
endtask

// Knobs. A plusarg of the same name overrides what a test asks for, to explore other settings
// with a test unchanged.
task automatic set_table_latency(int unsigned min, int unsigned max);
  void'($value$plusargs("table_latency_min=%d", min));
  void'($value$plusargs("table_latency_max=%d", max));
  table_latency_min = min;
  table_latency_max = max;
endtask

task automatic set_down_latency(int unsigned min, int unsigned max);
  void'($value$plusargs("down_latency_min=%d", min));
  void'($value$plusargs("down_latency_max=%d", max));
  down_latency_min = min;
  down_latency_max = max;
endtask

task automatic set_backpressure(int unsigned percent);
  void'($value$plusargs("backpressure=%d", percent));
  backpressure = percent;
endtask

task automatic set_valid_gaps(int unsigned percent);
  void'($value$plusargs("valid_gaps=%d", percent));
  valid_gaps = percent;
endtask

task automatic set_interleave(int unsigned percent);
  void'($value$plusargs("interleave=%d", percent));
  interleave = percent;
endtask

task automatic set_down_errors(int unsigned percent);
  void'($value$plusargs("down_errors=%d", percent));
  down_error = percent;
endtask

// +clock_gate=<hex> writes CLOCK_GATE at the start of a test (7f gates every unit). A gated
// test writes 7f and any other test writes 0, so that both see the same APB transfers.
task automatic set_clock_gate();
  bit [31:0] value;
  value = (base_test(test_name) == test_name) ? 32'h0 : 32'h7f;
  void'($value$plusargs("clock_gate=%h", value));
  apb_write(1'b0, kt_ref_pkg::REG_CLOCK_GATE, value);
endtask


function automatic void check_reset_outputs();
  string active;
  active = "";
  for (int port = 0; port < PORTS; port++) begin
    string names[10] = '{
        "m%0d_rready",
        "m%0d_arvalid",
        "m%0d_bready",
        "m%0d_wvalid",
        "m%0d_awvalid",
        "s%0d_rvalid",
        "s%0d_arready",
        "s%0d_bvalid",
        "s%0d_wready",
        "s%0d_awready"
    };
    for (int i = 0; i < 10; i++) begin
      if (port_handshakes[port][i]) active = {active, " ", $sformatf(names[i], port)};
    end
  end
  if (table_bus.arvalid) active = {active, " t_arvalid"};
  if (table_bus.rready) active = {active, " t_rready"};
  if (table_bus.awvalid) active = {active, " t_awvalid"};
  if (table_bus.wvalid) active = {active, " t_wvalid"};
  if (table_bus.bready) active = {active, " t_bready"};
  if (apb_pready) active = {active, " apb_pready"};
  if (ring_in_ack) active = {active, " ring_in_ack"};
  if (ring_out_req) active = {active, " ring_out_req"};
  if (irq_secure) active = {active, " irq_secure"};
  if (irq_normal) active = {active, " irq_normal"};
  if (qdeny) active = {active, " qdeny"};
  if (qactive) active = {active, " qactive"};
  if (!qacceptn) active = {active, " qacceptn low"};
  if (active != "") fail($sformatf("in reset:%s", active));
endfunction

// Verdict
task automatic finish_test();
  ring_final_checks();
  fault_finish();
  fold_errors();
  if (outstanding != 0) begin
    fail($sformatf("test ended with %0d requests outstanding", outstanding));
    fold_errors();
  end
  finished = 1'b1;
  $display("INFO knobs: table latency %0d to %0d, downstream latency %0d to %0d",
           table_latency_min, table_latency_max, down_latency_min, down_latency_max);
  $display("INFO knobs: backpressure %0d%%, VALID gaps %0d%%, interleave %0d%%, errors %0d%%",
           backpressure, valid_gaps, interleave, down_error);
  $display("INFO %0d requests completed, %0d of them faulted", completed_requests,
           completed_faults);
  foreach (fault_causes[cause]) begin
    if (fault_causes[cause] != 0) $display("INFO   cause %0d: %0d", cause, fault_causes[cause]);
  end
  if (tb_errors == 0) $display("RESULT %s PASS", test_name);
  else $display("RESULT %s FAIL %0d errors, first: %s", test_name, tb_errors, first_error);
  $finish;
endtask
