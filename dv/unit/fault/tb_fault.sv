// Unit testbench for kt_fault

// The monitor keeps its model in blocking assignments on the clock edge.
/* verilator lint_off BLKSEQ */
module tb_fault;
  import kt_pkg::*;

  localparam int NUM_SOURCES = NUM_PORTS + 1;
  localparam int TEST_CYCLE_LIMIT = 300000;
  localparam int BEATS = 4;
  localparam int SERIAL_BITS = 20;
  localparam int INDEX_WIDTH = 16;

  // Records a source can hold, and records a world holds between the
  // buffers and the table port (one waiting, one in flight)
  localparam int SOURCE_RECORDS = 2;
  localparam int WORLD_RECORDS = 2;

  // Cycles from a record's arrival at an idle writer to the first cycle it
  // spends in its world slot, whose FQ_CONS decides whether the queue is full
  localparam int TURN_CYCLES = 2;

  typedef enum {
    NOT_TAKEN,
    PENDING,
    ISSUED,
    WRITTEN,
    ERRORED,
    LOST_IN_RESET
  } state_e;

  typedef enum {
    LOSS_NONE,
    LOSS_FLAGGED,
    LOSS_SILENT
  } loss_e;

  typedef struct {
    fault_rec_t record;
    int source;
    int order;
    state_e state;
  } presented_t;

  typedef struct {
    logic [T_ID_WIDTH-1:0] id;
    logic [PA_WIDTH-1:0] addr;
    logic world;
  } aw_t;

  typedef struct {
    logic [T_ID_WIDTH-1:0] id;
    logic [1:0] resp;
    logic world;
    int serial;
    int due;
  } b_t;

  typedef logic [BEATS-1:0][T_DATA_WIDTH-1:0] burst_t;

  logic clk;
  logic rst_n;
  logic irq_secure;
  logic irq_normal;
  logic idle;

  kt_fault_if sources[NUM_SOURCES] ();
  kt_cfg_if cfg ();
  kt_fq_if fq ();
  kt_axi_if #(
      .ADDR_WIDTH(PA_WIDTH),
      .DATA_WIDTH(T_DATA_WIDTH),
      .ID_WIDTH  (T_ID_WIDTH),
      .USER_WIDTH(1)
  ) table_port ();

  kt_fault dut (
      .clk(clk),
      .rst_n(rst_n),
      .sources(sources),
      .cfg(cfg),
      .fq(fq),
      .table_port(table_port),
      .irq_secure(irq_secure),
      .irq_normal(irq_normal),
      .idle(idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stimulus
  logic [NUM_SOURCES-1:0] source_valid;
  fault_rec_t source_record[NUM_SOURCES];
  world_cfg_t [NUM_WORLDS-1:0] world_config;
  logic [NUM_WORLDS-1:0][INDEX_WIDTH-1:0] cons;

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    assign sources[source].valid  = source_valid[source];
    assign sources[source].record = source_record[source];
  end
  assign cfg.world = world_config;
  assign fq.cons   = cons;

  // Memory side of the table port
  logic aw_ready;
  logic w_ready;
  logic b_valid;
  logic [T_ID_WIDTH-1:0] b_id;
  logic [1:0] b_resp;

  assign table_port.aw_ready = aw_ready;
  assign table_port.w_ready = w_ready;
  assign table_port.b_valid = b_valid;
  assign table_port.b_id = b_id;
  assign table_port.b_resp = b_resp;
  assign table_port.ar_ready = 1'b0;
  assign table_port.r_id = '0;
  assign table_port.r_data = '0;
  assign table_port.r_resp = '0;
  assign table_port.r_last = 1'b0;
  assign table_port.r_valid = 1'b0;

  // Memory behaviour, set per test
  int aw_ready_percent;
  int w_ready_percent;
  bit aw_stall;
  int b_latency_min;
  int b_latency_max;
  int slverr_percent;
  int decerr_percent;
  bit auto_consume;
  int consume_odds;

  // Test state
  string test_name;
  int test_errors;
  string first_error;
  int cycle;
  int test_start_cycle;

  presented_t presented[int];
  int arrive_cycle[int];
  logic [NUM_WORLDS-1:0][INDEX_WIDTH-1:0] cons_seen[int];
  int next_serial;
  int stream_count[NUM_SOURCES][NUM_WORLDS];
  int last_order[NUM_SOURCES][NUM_WORLDS];

  // Model of the software-visible queue state
  logic [INDEX_WIDTH-1:0] model_prod[NUM_WORLDS];
  int outstanding[NUM_WORLDS];

  // Counts for the current test
  int overflow_pulses[NUM_WORLDS];
  int write_error_pulses[NUM_WORLDS];
  int error_responses[NUM_WORLDS];
  int slverr_count;
  int decerr_count;
  int written_by_source[NUM_SOURCES];

  // Bus model queues
  aw_t aw_queue[$];
  burst_t w_queue[$];
  b_t b_queue[$];
  burst_t w_collect;
  int w_beat;
  bit b_taken;

  function automatic void fail(string message);
    if (test_errors == 0) first_error = message;
    test_errors++;
    $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic logic [INDEX_WIDTH-1:0] size_mask(int world);
    return INDEX_WIDTH'((33'd1 << world_config[world].fq_log2_size) - 1);
  endfunction

  function automatic bit queue_full(int world, logic [INDEX_WIDTH-1:0] prod,
                                    logic [INDEX_WIDTH-1:0] cons_value);
    return (((prod + 1'b1) ^ cons_value) & size_mask(world)) == '0;
  endfunction

  function automatic logic irq_model(int world);
    return world_config[world].fault_enable &&
        ((model_prod[world] ^ cons[world]) & size_mask(world)) != '0;
  endfunction

  // Record layout, as software reads it from the queue
  function automatic burst_t expected_words(fault_rec_t record);
    burst_t words = '0;
    words[0][3:0] = record.cause;
    words[0][5:4] = record.stage;
    words[0][6] = record.implicit;
    words[0][7] = record.world;
    words[0][8] = record.access.write;
    words[0][9] = record.access.exec;
    words[0][10] = record.access.priv;
    words[0][13:12] = record.port;
    words[0][23:16] = record.sid;
    words[1][40:0] = record.addr;
    if (record.stage == 2'd2) words[2][40:0] = record.gpa;
    words[3][15:0]  = record.asid;
    words[3][29:16] = record.vmid;
    return words;
  endfunction

  // Every record carries a serial number in the low bits of its address
  function automatic fault_rec_t make_record(int source, bit world);
    fault_rec_t record;
    record.world = world;
    record.cause = fault_cause_e'($urandom_range(1, 9));
    record.stage = 2'($urandom_range(2));
    record.implicit = 1'($urandom);
    record.access = access_t'($urandom);
    record.port = source < NUM_PORTS ? PORT_WIDTH'(source) : PORT_WIDTH'($urandom);
    record.sid = SID_WIDTH'($urandom);
    record.addr = {(VA_WIDTH - SERIAL_BITS)'($urandom), SERIAL_BITS'(next_serial)};
    record.gpa = {(VA_WIDTH - 32)'($urandom), $urandom};
    record.vmid = VMID_WIDTH'($urandom);
    record.asid = ASID_WIDTH'($urandom);
    next_serial++;
    return record;
  endfunction

  function automatic int serial_of(logic [SERIAL_BITS-1:0] addr);
    return int'(addr);
  endfunction

  // Bus model: ready and response drivers
  int choices[$];
  bit oldest;
  int pick;

  always @(negedge clk) begin
    if (!rst_n) begin
      b_valid = 1'b0;
      b_queue.delete();
      b_taken = 0;
    end else begin
      if (b_taken) begin
        for (int index = 0; index < b_queue.size(); index++) begin
          if (b_queue[index].id == b_id) begin
            b_queue.delete(index);
            break;
          end
        end
        b_valid = 1'b0;
        b_taken = 0;
      end
      if (!b_valid) begin
        choices.delete();
        for (int index = 0; index < b_queue.size(); index++) begin
          oldest = 1;
          for (int older = 0; older < index; older++) begin
            if (b_queue[older].id == b_queue[index].id) oldest = 0;
          end
          if (oldest && b_queue[index].due <= cycle) choices.push_back(index);
        end
        if (choices.size() > 0) begin
          pick = choices[$urandom_range(choices.size()-1)];
          b_valid = 1'b1;
          b_id = b_queue[pick].id;
          b_resp = b_queue[pick].resp;
        end else begin
          b_id   = T_ID_WIDTH'($urandom);
          b_resp = 2'($urandom);
        end
      end
    end
    aw_ready = !aw_stall && $urandom_range(99) < aw_ready_percent;
    w_ready  = $urandom_range(99) < w_ready_percent;
  end

  // Software consumer
  always @(negedge clk) begin
    if (rst_n && auto_consume) begin
      for (int world = 0; world < NUM_WORLDS; world++) begin
        if ($urandom_range(consume_odds) == 0) cons[world] = model_prod[world];
      end
    end
  end

  // Monitor
  // Interrupt inputs as the model sees them: FQ_ENABLE, PROD and CONS
  logic [2*INDEX_WIDTH:0] irq_inputs[NUM_WORLDS][3];
  logic [INDEX_WIDTH-1:0] prod_history[NUM_WORLDS][2];
  logic [NUM_WORLDS-1:0] irq_seen;
  logic [INDEX_WIDTH-1:0] prod_now;
  logic [NUM_WORLDS-1:0] enable_before;
  bit aw_was_valid;
  bit aw_waiting;
  bit w_waiting;
  logic [T_ID_WIDTH+PA_WIDTH+8+3+2+4+3-1:0] aw_held;
  logic [T_DATA_WIDTH+T_STRB_WIDTH:0] w_held;

  function automatic void clear_history();
    for (int world = 0; world < NUM_WORLDS; world++) begin
      for (int age = 0; age < 3; age++) irq_inputs[world][age] = '0;
      for (int age = 0; age < 2; age++) prod_history[world][age] = '0;
    end
  endfunction

  function automatic void on_record(int source);
    fault_rec_t record = source_record[source];
    int serial = serial_of(record.addr[SERIAL_BITS-1:0]);
    bit world = record.world;
    if (presented.exists(serial)) fail($sformatf("serial %0d presented twice", serial));
    arrive_cycle[serial] = cycle;
    if (world_config[world].fault_enable) begin
      presented[serial] = '{record, source, stream_count[source][world], PENDING};
      stream_count[source][world]++;
    end else begin
      presented[serial] = '{record, source, -1, NOT_TAKEN};
    end
  endfunction

  function automatic void on_aw();
    aw_t request;
    logic world = table_port.aw_prot[1];
    logic [PA_WIDTH-1:0] expected_addr;
    request.id = table_port.aw_id;
    request.addr = table_port.aw_addr;
    request.world = world;
    if (table_port.aw_len !== 8'd3 || table_port.aw_size !== 3'd3 ||
        table_port.aw_burst !== 2'b01 || table_port.aw_cache !== 4'b0011)
      fail($sformatf(
           "AW len %0d size %0d burst %b cache %b",
           table_port.aw_len,
           table_port.aw_size,
           table_port.aw_burst,
           table_port.aw_cache
           ));
    if (table_port.aw_prot[0] !== 1'b1 || table_port.aw_prot[2] !== 1'b0)
      fail($sformatf("AWPROT %b", table_port.aw_prot));
    if (table_port.aw_id !== T_ID_WIDTH'(world))
      fail($sformatf("AWID %0d for world %0d", table_port.aw_id, world));
    if (outstanding[world] != 0)
      fail($sformatf("second write of world %0d while one is in flight", world));
    expected_addr =
        (world_config[world].fq_base & ~(PA_WIDTH'(size_mask(int'(world))) * FAULT_RECORD_BYTES)) +
        PA_WIDTH'((model_prod[world] & size_mask(int'(world)))) * FAULT_RECORD_BYTES;
    if (table_port.aw_addr !== expected_addr)
      fail($sformatf(
           "world %0d AWADDR %h, expected %h (PROD %0d)",
           world,
           table_port.aw_addr,
           expected_addr,
           model_prod[world]
           ));
    outstanding[world]++;
    aw_queue.push_back(request);
  endfunction

  function automatic void on_w();
    if (table_port.w_strb !== '1) fail($sformatf("WSTRB %h", table_port.w_strb));
    if (table_port.w_last !== (w_beat == BEATS - 1))
      fail($sformatf("WLAST %b on beat %0d", table_port.w_last, w_beat));
    w_collect[w_beat] = table_port.w_data;
    if (w_beat == BEATS - 1 || table_port.w_last) begin
      w_queue.push_back(w_collect);
      w_beat = 0;
    end else begin
      w_beat++;
    end
  endfunction

  // A write is checked once its address and all four beats have arrived
  function automatic void on_write(aw_t request, burst_t words);
    int serial = serial_of(words[1][SERIAL_BITS-1:0]);
    b_t response;
    int roll;
    if (!presented.exists(serial)) begin
      fail($sformatf("write of unknown record %h at %h", words[1], request.addr));
      serial = -1;
    end else begin
      presented_t entry = presented[serial];
      burst_t expected = expected_words(entry.record);
      if (entry.state != PENDING)
        fail($sformatf("record %0d written in state %s", serial, entry.state.name()));
      if (entry.record.world != request.world)
        fail($sformatf(
             "record %0d of world %0d in queue %0d", serial, entry.record.world, request.world));
      for (int beat = 0; beat < BEATS; beat++) begin
        if (words[beat] !== expected[beat])
          fail($sformatf(
               "record %0d word %0d is %h, expected %h", serial, beat, words[beat], expected[beat]
               ));
      end
      if (entry.order <= last_order[entry.source][request.world])
        fail($sformatf(
             "record %0d of source %0d world %0d out of order (%0d after %0d)",
             serial,
             entry.source,
             request.world,
             entry.order,
             last_order[entry.source][request.world]
             ));
      last_order[entry.source][request.world] = entry.order;
      presented[serial].state = ISSUED;
    end
    roll = $urandom_range(99);
    response.id = request.id;
    response.world = request.world;
    response.serial = serial;
    response.resp = roll < slverr_percent ? RESP_SLVERR :
        roll < slverr_percent + decerr_percent ? RESP_DECERR : RESP_OKAY;
    response.due = cycle + $urandom_range(b_latency_max, b_latency_min);
    b_queue.push_back(response);
  endfunction

  function automatic void on_b();
    int index = -1;
    for (int entry = 0; entry < b_queue.size(); entry++) begin
      if (b_queue[entry].id == b_id) begin
        index = entry;
        break;
      end
    end
    if (index < 0) begin
      fail("B without a write");
      return;
    end
    begin
      b_t response = b_queue[index];
      outstanding[response.world]--;
      if (response.resp == RESP_OKAY) begin
        model_prod[response.world] = (model_prod[response.world] + 1'b1) &
            size_mask(int'(response.world));
        if (response.serial >= 0) begin
          presented[response.serial].state = WRITTEN;
          written_by_source[presented[response.serial].source]++;
        end
      end else begin
        error_responses[response.world]++;
        if (response.resp == RESP_SLVERR) slverr_count++;
        else decerr_count++;
        if (response.serial >= 0) presented[response.serial].state = ERRORED;
      end
    end
    b_taken = 1;
  endfunction

  function automatic void on_reset();
    if (table_port.aw_valid !== 1'b0 || table_port.w_valid !== 1'b0 || table_port.b_ready !== 1'b0)
      fail($sformatf(
           "in reset AWVALID %b WVALID %b BREADY %b",
           table_port.aw_valid,
           table_port.w_valid,
           table_port.b_ready
           ));
    if (irq_secure !== 1'b0 || irq_normal !== 1'b0)
      fail($sformatf("in reset interrupts %b%b", irq_normal, irq_secure));
    foreach (presented[serial]) begin
      if (presented[serial].state inside {PENDING, ISSUED}) presented[serial].state = LOST_IN_RESET;
    end
    for (int world = 0; world < NUM_WORLDS; world++) begin
      model_prod[world]  = '0;
      outstanding[world] = 0;
    end
    aw_queue.delete();
    w_queue.delete();
    w_beat = 0;
    aw_waiting = 0;
    w_waiting = 0;
    aw_was_valid = 0;
    clear_history();

    // Counts start again, because a reset also loses records that had been
    // dropped with overflow and responses whose pulses had not yet been seen
    for (int world = 0; world < NUM_WORLDS; world++) begin
      overflow_pulses[world] = 0;
      write_error_pulses[world] = 0;
      error_responses[world] = 0;
    end
  endfunction

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle - test_start_cycle > TEST_CYCLE_LIMIT) begin
      $display("RESULT %s FAIL watchdog after %0d cycles", test_name, TEST_CYCLE_LIMIT);
      $finish;
    end

    if (!rst_n) begin
      on_reset();
    end else begin
      // Handshake stability
      if (aw_waiting && (table_port.aw_valid !== 1'b1 || aw_held !== {
              table_port.aw_id,
              table_port.aw_addr,
              table_port.aw_len,
              table_port.aw_size,
              table_port.aw_burst,
              table_port.aw_cache,
              table_port.aw_prot
          }))
        fail("AW changed before AWREADY");
      if (w_waiting && (table_port.w_valid !== 1'b1 ||
                        w_held !== {table_port.w_data, table_port.w_strb, table_port.w_last}))
        fail("W changed before WREADY");
      aw_waiting = table_port.aw_valid && !aw_ready;
      w_waiting = table_port.w_valid && !w_ready;
      aw_held = {
        table_port.aw_id,
        table_port.aw_addr,
        table_port.aw_len,
        table_port.aw_size,
        table_port.aw_burst,
        table_port.aw_cache,
        table_port.aw_prot
      };
      w_held = {table_port.w_data, table_port.w_strb, table_port.w_last};

      // A write starts only while its world has FQ_ENABLE set
      if (table_port.aw_valid && !aw_was_valid && !enable_before[table_port.aw_prot[1]])
        fail($sformatf("write to world %0d started while FQ_ENABLE is clear", table_port.aw_prot[1]
             ));
      aw_was_valid = table_port.aw_valid;
      for (int world = 0; world < NUM_WORLDS; world++) begin
        enable_before[world] = world_config[world].fault_enable;
      end

      // Records and bus traffic
      for (int world = 0; world < NUM_WORLDS; world++) cons_seen[cycle][world] = cons[world];
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (source_valid[source]) on_record(source);
      end
      if (table_port.aw_valid && aw_ready) on_aw();
      if (table_port.w_valid && w_ready) on_w();
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        on_write(aw_queue.pop_front(), w_queue.pop_front());
      end
      if (b_valid && table_port.b_ready && !b_taken) on_b();

      // Status pulses
      for (int world = 0; world < NUM_WORLDS; world++) begin
        if (fq.overflow_set[world]) overflow_pulses[world]++;
        if (fq.write_error_set[world]) write_error_pulses[world]++;
      end

      // PROD follows the model once it has been steady for two cycles, and the
      // interrupts once their inputs have been steady for three
      irq_seen = {irq_normal, irq_secure};
      for (int world = 0; world < NUM_WORLDS; world++) begin
        prod_now = model_prod[world] & size_mask(world);
        irq_inputs[world][2] = irq_inputs[world][1];
        irq_inputs[world][1] = irq_inputs[world][0];
        irq_inputs[world][0] = {
          world_config[world].fault_enable, prod_now, cons[world] & size_mask(world)
        };
        if (irq_inputs[world][0] == irq_inputs[world][1] &&
            irq_inputs[world][1] == irq_inputs[world][2] && irq_seen[world] !== irq_model(
                world
            ))
          fail($sformatf(
               "world %0d interrupt %b, expected %b", world, irq_seen[world], irq_model(world)));
        prod_history[world][1] = prod_history[world][0];
        prod_history[world][0] = prod_now;
        if (prod_history[world][0] == prod_history[world][1] && fq.prod[world] !== prod_now)
          fail($sformatf("world %0d fq.prod %0d, expected %0d", world, fq.prod[world], prod_now));
      end

      if (idle && (outstanding[0] != 0 || outstanding[1] != 0 || table_port.aw_valid ||
                   table_port.w_valid))
        fail("idle with a write in flight");
    end
  end

  // Stimulus tasks, each starting and ending at a falling edge
  fault_rec_t staged[NUM_SOURCES];

  task automatic present_staged(logic [NUM_SOURCES-1:0] mask);
    for (int source = 0; source < NUM_SOURCES; source++) source_record[source] = staged[source];
    source_valid = mask;
    @(negedge clk);
    source_valid = '0;
  endtask

  task automatic present_one(int source, bit world);
    staged[source] = make_record(source, world);
    present_staged(NUM_SOURCES'(1) << source);
  endtask

  task automatic wait_quiet();
    int calm = 0;
    while (calm < 4) begin
      @(negedge clk);
      if (idle && aw_queue.size() == 0 && w_queue.size() == 0 && b_queue.size() == 0 &&
          w_beat == 0 && !table_port.aw_valid && !table_port.w_valid &&
          outstanding[0] == 0 && outstanding[1] == 0)
        calm++;
      else calm = 0;
    end
  endtask

  task automatic settle();
    repeat (4) @(negedge clk);
  endtask

  function automatic logic [PA_WIDTH-1:0] random_base(int log2_size);
    logic [PA_WIDTH-1:0] base = {8'($urandom), $urandom};
    return base & ~((PA_WIDTH'(1) << (log2_size + 5)) - 1);
  endfunction

  task automatic configure(int world, bit enable, int log2_size);
    world_config[world].fault_enable = enable;
    world_config[world].fq_log2_size = 5'(log2_size);
    world_config[world].fq_base = random_base(log2_size);
    world_config[world].enable = 1'($urandom);
    world_config[world].prefetch_enable = 1'($urandom);
    world_config[world].strtab_base = {8'($urandom), $urandom};
    world_config[world].strtab_size = 9'($urandom);
  endtask

  task automatic memory_fast();
    aw_ready_percent = 100;
    w_ready_percent = 100;
    aw_stall = 0;
    b_latency_min = 1;
    b_latency_max = 4;
    slverr_percent = 0;
    decerr_percent = 0;
  endtask

  task automatic apply_reset(int cycles);
    source_valid = '0;
    rst_n = 1'b0;
    cons = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic begin_test(string name);
    test_name = name;
    test_errors = 0;
    first_error = "";
    test_start_cycle = cycle;
    presented.delete();
    arrive_cycle.delete();
    cons_seen.delete();
    for (int source = 0; source < NUM_SOURCES; source++) begin
      written_by_source[source] = 0;
      for (int world = 0; world < NUM_WORLDS; world++) begin
        stream_count[source][world] = 0;
        last_order[source][world]   = -1;
      end
    end
    for (int world = 0; world < NUM_WORLDS; world++) begin
      overflow_pulses[world] = 0;
      write_error_pulses[world] = 0;
      error_responses[world] = 0;
    end
    slverr_count = 0;
    decerr_count = 0;
    auto_consume = 0;
    consume_odds = 4;
    memory_fast();
    apply_reset(3);
  endtask

  function automatic int count(int world, state_e state);
    int total = 0;
    foreach (presented[serial]) begin
      if (int'(presented[serial].record.world) == world && presented[serial].state == state)
        total++;
    end
    return total;
  endfunction

  // Every record is written, failed, dropped or lost in a reset, and the
  // status pulses match
  function automatic void check_accounting(loss_e loss);
    for (int world = 0; world < NUM_WORLDS; world++) begin
      int dropped = count(world, PENDING);
      if (count(world, ISSUED) != 0)
        fail($sformatf("world %0d has %0d writes without a response", world, count(world, ISSUED)));
      if (write_error_pulses[world] != error_responses[world])
        fail($sformatf(
             "world %0d WRITE_ERROR pulses %0d for %0d error responses",
             world,
             write_error_pulses[world],
             error_responses[world]
             ));
      case (loss)
        LOSS_NONE: begin
          if (dropped != 0 || overflow_pulses[world] != 0)
            fail($sformatf(
                 "world %0d dropped %0d records with %0d overflow pulses, expected none",
                 world,
                 dropped,
                 overflow_pulses[world]
                 ));
        end
        LOSS_FLAGGED: begin
          if (dropped > 0 && overflow_pulses[world] == 0)
            fail($sformatf("world %0d dropped %0d records without overflow", world, dropped));
          if (overflow_pulses[world] > dropped)
            fail($sformatf(
                 "world %0d has %0d overflow pulses for %0d dropped records",
                 world,
                 overflow_pulses[world],
                 dropped
                 ));
        end
        default: begin
          if (overflow_pulses[world] != 0)
            fail($sformatf(
                 "world %0d overflow pulses %0d, expected none", world, overflow_pulses[world]));
        end
      endcase
    end
  endfunction

  task automatic end_test();
    if (test_errors == 0) $display("RESULT %s PASS", test_name);
    else $display("RESULT %s FAIL %s", test_name, first_error);
  endtask

  function automatic void expect_count(string what, int seen, int expected);
    if (seen != expected) fail($sformatf("%s %0d, expected %0d", what, seen, expected));
  endfunction

  function automatic void expect_irq(logic [NUM_WORLDS-1:0] expected);
    if ({irq_normal, irq_secure} !== expected)
      fail($sformatf("interrupts %b%b, expected %b", irq_normal, irq_secure, expected));
  endfunction

  // Random traffic for a number of cycles, one chance in odds per source and cycle
  task automatic random_traffic(int cycles, int odds);
    repeat (cycles) begin
      logic [NUM_SOURCES-1:0] mask = '0;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if ($urandom_range(odds - 1) == 0) begin
          mask[source]   = 1'b1;
          staged[source] = make_record(source, 1'($urandom));
        end
      end
      present_staged(mask);
    end
  endtask

  // Tests
  task automatic test_record_fields();
    begin_test("fault_record_fields");
    configure(0, 1, 6);
    configure(1, 1, 6);
    auto_consume = 1;
    for (int world = 0; world < NUM_WORLDS; world++) begin
      // All fields clear, all set, and the GPA word for each stage
      for (int pattern = 0; pattern < 6; pattern++) begin
        int source = $urandom_range(NUM_SOURCES - 1);
        fault_rec_t record = make_record(source, world[0]);
        fault_rec_t filled = record;
        if (pattern == 0) filled = '0;
        else if (pattern == 1) filled = '1;
        else begin
          filled.stage = 2'(pattern - 2);
          filled.gpa   = '1;
        end
        filled.world = world[0];
        filled.addr[SERIAL_BITS-1:0] = record.addr[SERIAL_BITS-1:0];
        staged[source] = filled;
        present_staged(NUM_SOURCES'(1) << source);
        wait_quiet();
      end
      // Random contents through every source, every field value seen over the run
      for (int round = 0; round < 60; round++) begin
        int source = $urandom_range(NUM_SOURCES - 1);
        fault_rec_t record = make_record(source, world[0]);
        record.cause = fault_cause_e'($urandom_range(15));
        record.stage = 2'($urandom_range(3));
        record.port = PORT_WIDTH'($urandom);
        staged[source] = record;
        present_staged(NUM_SOURCES'(1) << source);
        wait_quiet();
      end
    end
    check_accounting(LOSS_NONE);
    for (int world = 0; world < NUM_WORLDS; world++) begin
      expect_count($sformatf("world %0d records written", world), count(world, WRITTEN), 66);
    end
    end_test();
  endtask

  task automatic test_awprot();
    begin_test("fault_awprot_world");
    configure(0, 1, 5);
    configure(1, 1, 5);
    auto_consume = 1;
    for (int round = 0; round < 40; round++) begin
      present_one($urandom_range(NUM_SOURCES - 1), round[0]);
      if (round % 4 == 3) wait_quiet();
    end
    wait_quiet();
    check_accounting(LOSS_NONE);
    expect_count("secure records written", count(0, WRITTEN), 20);
    expect_count("normal records written", count(1, WRITTEN), 20);
    end_test();
  endtask

  task automatic test_prod_wrap();
    begin_test("fault_prod_wrap");
    configure(0, 1, 3);
    configure(1, 1, 1);
    auto_consume = 1;
    consume_odds = 0;
    for (int round = 0; round < 20; round++) begin
      for (int world = 0; world < NUM_WORLDS; world++) begin
        int size = world == 0 ? 8 : 2;
        present_one($urandom_range(NUM_SOURCES - 1), world[0]);
        wait_quiet();
        expect_count($sformatf("world %0d FQ_PROD", world), int'(fq.prod[world]),
                     (round + 1) % size);
      end
    end

    // Base bits below the queue size are taken as zero
    world_config[1].fq_base = world_config[1].fq_base | 40'h20;
    repeat (3) begin
      present_one($urandom_range(NUM_SOURCES - 1), 1);
      wait_quiet();
    end

    // A smaller FQ_SIZE takes PROD modulo the new size: 5 of 8 becomes 1 of 4
    present_one($urandom_range(NUM_SOURCES - 1), 0);
    wait_quiet();
    expect_count("FQ_PROD before the size change", int'(fq.prod[0]), 5);
    world_config[0].fq_log2_size = 5'd2;
    settle();
    expect_count("FQ_PROD after the size change", int'(fq.prod[0]), 1);
    present_one($urandom_range(NUM_SOURCES - 1), 0);
    wait_quiet();
    expect_count("FQ_PROD after a record at the new size", int'(fq.prod[0]), 2);

    check_accounting(LOSS_NONE);
    expect_count("secure records written", count(0, WRITTEN), 22);
    expect_count("normal records written", count(1, WRITTEN), 23);
    end_test();
  endtask

  // One record at a time, so whether the queue is full is known before each
  task automatic test_overflow_queue();
    int written[NUM_WORLDS];
    int dropped[NUM_WORLDS];
    int prod_count[NUM_WORLDS];
    logic [INDEX_WIDTH-1:0] cons_values[4] = '{16'h0000, 16'h0002, 16'hFFF1, 16'h8003};
    begin_test("fault_overflow_queue");
    configure(0, 1, 2);
    configure(1, 1, 0);
    for (int world = 0; world < NUM_WORLDS; world++) begin
      written[world] = 0;
      dropped[world] = 0;
      prod_count[world] = 0;
    end
    foreach (cons_values[step]) begin
      cons[0] = cons_values[step];
      cons[1] = cons_values[step];
      for (int round = 0; round < 5; round++) begin
        for (int world = 0; world < NUM_WORLDS; world++) begin
          int size = world == 0 ? 4 : 1;
          bit full = (prod_count[world] + 1) % size == int'(cons[world]) % size;
          present_one($urandom_range(NUM_SOURCES - 1), world[0]);
          wait_quiet();
          if (full) begin
            dropped[world]++;
          end else begin
            written[world]++;
            prod_count[world] = (prod_count[world] + 1) % size;
          end
          expect_count($sformatf("world %0d FQ_PROD", world), int'(fq.prod[world]),
                       prod_count[world]);
        end
      end
    end
    for (int world = 0; world < NUM_WORLDS; world++) begin
      expect_count($sformatf("world %0d records written", world), count(world, WRITTEN),
                   written[world]);
      expect_count($sformatf("world %0d records dropped", world), count(world, PENDING),
                   dropped[world]);
      expect_count($sformatf("world %0d overflow pulses", world), overflow_pulses[world],
                   dropped[world]);
    end
    if (dropped[0] == 0 || written[0] == 0) fail("the sequence did not fill the queue");
    check_accounting(LOSS_FLAGGED);
    end_test();
  endtask

  // FQ_CONS moves one record on a full queue in a window of cycles around the
  // turn of a new record. The record is dropped with OVERFLOW only if the queue
  // is still full in its turn, and is written otherwise.
  task automatic test_overflow_cons_race();
    int cases[2] = '{0, 0};
    begin_test("fault_overflow_cons_race");
    configure(0, 1, 2);
    configure(1, 1, 1);
    for (int world = 0; world < NUM_WORLDS; world++) begin
      for (int offset = -3; offset <= TURN_CYCLES + 3; offset++) begin
        int source = $urandom_range(NUM_SOURCES - 1);
        int serial;
        int pulses_before;
        bit full;
        logic [INDEX_WIDTH-1:0] prod_before;
        logic [INDEX_WIDTH-1:0] turn_cons;
        fault_rec_t record;

        // Fill
        forever begin
          if (queue_full(world, model_prod[world], cons[world])) break;
          present_one(source, world[0]);
          wait_quiet();
        end
        prod_before = model_prod[world];
        pulses_before = overflow_pulses[world];

        // Record at step 0, CONS write at step offset
        record = make_record(source, world[0]);
        serial = serial_of(record.addr[SERIAL_BITS-1:0]);
        source_record[source] = record;
        for (int step = -3; step <= TURN_CYCLES + 3; step++) begin
          source_valid = step == 0 ? NUM_SOURCES'(1) << source : '0;
          if (step == offset) cons[world] = cons[world] + 1'b1;
          @(negedge clk);
        end
        source_valid = '0;
        wait_quiet();

        // Expected outcome from the queue as it stood in the record's turn
        turn_cons = cons_seen[arrive_cycle[serial]+TURN_CYCLES][world];
        full = queue_full(world, prod_before, turn_cons);
        cases[full]++;
        if (full) begin
          if (presented[serial].state != PENDING || overflow_pulses[world] != pulses_before + 1 ||
              model_prod[world] != prod_before)
            fail($sformatf(
                 "world %0d CONS at step %0d: record %s with %0d overflow pulses, expected a drop",
                 world,
                 offset,
                 presented[serial].state.name(),
                 overflow_pulses[world] - pulses_before
                 ));
        end else begin
          if (presented[serial].state != WRITTEN || overflow_pulses[world] != pulses_before ||
              model_prod[world] != ((prod_before + 1'b1) & size_mask(
                  world
              )))
            fail($sformatf(
                 "world %0d CONS at step %0d: record %s with %0d overflow pulses, expected a write",
                 world,
                 offset,
                 presented[serial].state.name(),
                 overflow_pulses[world] - pulses_before
                 ));
        end
        expect_count($sformatf("world %0d FQ_PROD", world), int'(fq.prod[world]),
                     int'(model_prod[world]));
      end
    end
    if (cases[0] == 0 || cases[1] == 0)
      fail($sformatf("%0d written and %0d dropped cases, expected both", cases[0], cases[1]));
    check_accounting(LOSS_FLAGGED);
    end_test();
  endtask

  task automatic test_overflow_buffer();
    int fewest;
    int most;
    begin_test("fault_overflow_buffer");
    configure(0, 1, 7);
    configure(1, 1, 7);
    auto_consume = 1;

    // Writer held off while every source presents six records in a row
    aw_stall = 1;
    for (int round = 0; round < 6; round++) begin
      for (int source = 0; source < NUM_SOURCES; source++) staged[source] = make_record(source, 0);
      present_staged('1);
    end
    repeat (20) @(negedge clk);
    aw_stall = 0;
    wait_quiet();
    check_accounting(LOSS_FLAGGED);
    if (count(0, WRITTEN) > NUM_SOURCES * SOURCE_RECORDS + WORLD_RECORDS)
      fail($sformatf("%0d records written, more than the buffers hold", count(0, WRITTEN)));
    if (overflow_pulses[0] == 0) fail("no overflow with every buffer full");
    foreach (presented[serial]) begin
      if (presented[serial].order < SOURCE_RECORDS && presented[serial].state != WRITTEN)
        fail($sformatf(
             "record %0d of source %0d, among the first %0d, was not written",
             serial,
             presented[serial].source,
             SOURCE_RECORDS
             ));
    end

    // Saturation: every source served in turn
    for (int source = 0; source < NUM_SOURCES; source++) written_by_source[source] = 0;
    aw_ready_percent = 60;
    w_ready_percent  = 60;
    repeat (1000) begin
      for (int source = 0; source < NUM_SOURCES; source++) staged[source] = make_record(source, 0);
      present_staged('1);
    end
    wait_quiet();
    check_accounting(LOSS_FLAGGED);
    fewest = written_by_source[0];
    most   = written_by_source[0];
    for (int source = 1; source < NUM_SOURCES; source++) begin
      fewest = written_by_source[source] < fewest ? written_by_source[source] : fewest;
      most   = written_by_source[source] > most ? written_by_source[source] : most;
    end
    if (fewest < 5 || most - fewest > 2)
      fail($sformatf("unfair service, %0d to %0d records per source", fewest, most));
    if (overflow_pulses[1] != 0) fail("overflow in the normal world, which had no records");
    end_test();
  endtask

  task automatic test_write_error();
    begin_test("fault_write_error");
    configure(0, 1, 5);
    configure(1, 1, 5);
    auto_consume   = 1;
    slverr_percent = 30;
    decerr_percent = 30;
    for (int round = 0; round < 80; round++) begin
      present_one($urandom_range(NUM_SOURCES - 1), 1'($urandom));
      wait_quiet();
    end
    check_accounting(LOSS_NONE);
    if (slverr_count == 0 || decerr_count == 0)
      fail($sformatf("responses SLVERR %0d DECERR %0d, expected both", slverr_count, decerr_count));
    for (int world = 0; world < NUM_WORLDS; world++) begin
      if (count(world, ERRORED) == 0 || count(world, WRITTEN) == 0)
        fail($sformatf("world %0d saw no mix of good and failed writes", world));
    end
    end_test();
  endtask

  task automatic test_interrupts();
    begin_test("fault_interrupts");
    configure(0, 1, 4);
    configure(1, 1, 4);
    settle();
    expect_irq(2'b00);
    for (int world = 0; world < NUM_WORLDS; world++) begin
      logic [NUM_WORLDS-1:0] mine = NUM_WORLDS'(1) << world;
      int other = 1 - world;
      logic [INDEX_WIDTH-1:0] start = fq.prod[world];
      logic [INDEX_WIDTH-1:0] after = (start + 16'd3) & 16'hF;
      cons[world] = start;
      cons[other] = fq.prod[other];
      settle();
      expect_irq('0);
      repeat (3) begin
        present_one($urandom_range(NUM_SOURCES - 1), world[0]);
        wait_quiet();
      end
      expect_count("FQ_PROD", int'(fq.prod[world]), int'(after));
      expect_irq(mine);

      // CONS is compared modulo the queue size
      cons[world] = after;
      settle();
      expect_irq('0);
      cons[world] = after | 16'h8000;
      settle();
      expect_irq('0);
      cons[world] = after | 16'h0010;
      settle();
      expect_irq('0);
      cons[world] = (after - 16'd1) & 16'hF;
      settle();
      expect_irq(mine);

      // FQ_ENABLE gates the interrupt
      world_config[world].fault_enable = 1'b0;
      settle();
      expect_irq('0);
      world_config[world].fault_enable = 1'b1;
      settle();
      expect_irq(mine);

      // Both worlds at once
      present_one($urandom_range(NUM_SOURCES - 1), other[0]);
      wait_quiet();
      expect_irq('1);
      cons[other] = fq.prod[other];
      settle();
      expect_irq(mine);
      cons[world] = after;
      settle();
      expect_irq('0);
    end
    check_accounting(LOSS_NONE);
    end_test();
  endtask

  task automatic test_five_sources();
    int total = 0;
    begin_test("fault_five_sources");
    configure(0, 1, 6);
    configure(1, 1, 6);
    auto_consume = 1;
    for (int round = 0; round < 40; round++) begin
      int cycles = round % 2 == 0 ? 1 : SOURCE_RECORDS;
      if (round % 4 == 3) aw_stall = 1;
      repeat (cycles) begin
        for (int source = 0; source < NUM_SOURCES; source++) begin
          staged[source] = make_record(source, 1'($urandom));
        end
        present_staged('1);
        total += NUM_SOURCES;
      end
      repeat ($urandom_range(10)) @(negedge clk);
      aw_stall = 0;
      wait_quiet();
    end
    check_accounting(LOSS_NONE);
    expect_count("records written", count(0, WRITTEN) + count(1, WRITTEN), total);
    end_test();
  endtask

  task automatic test_disabled();
    int written_before[NUM_WORLDS];
    begin_test("fault_disabled");

    // Secure world off, normal world on
    configure(0, 0, 4);
    configure(1, 1, 4);
    auto_consume = 1;
    for (int round = 0; round < 30; round++) begin
      present_one($urandom_range(NUM_SOURCES - 1), 1'($urandom));
      wait_quiet();
    end
    expect_count("secure records written", count(0, WRITTEN), 0);
    if (count(0, NOT_TAKEN) == 0 || count(1, WRITTEN) == 0) fail("no mix of worlds");
    check_accounting(LOSS_NONE);

    // Both off: nothing is taken, so the unit stays idle
    world_config[1].fault_enable = 1'b0;
    settle();
    for (int round = 0; round < 4; round++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        staged[source] = make_record(source, 1'($urandom));
      end
      present_staged('1);
      if (!idle) fail("not idle after records of disabled worlds");
    end
    settle();
    if (!idle) fail("not idle after records of disabled worlds");

    // Cleared with records buffered: at most the write already issued goes out
    world_config[0].fault_enable = 1'b1;
    world_config[1].fault_enable = 1'b1;
    for (int world = 0; world < NUM_WORLDS; world++) written_before[world] = count(world, WRITTEN);
    aw_stall = 1;
    for (int round = 0; round < SOURCE_RECORDS; round++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        staged[source] = make_record(source, 1'($urandom));
      end
      present_staged('1);
    end
    repeat (6) @(negedge clk);
    world_config[0].fault_enable = 1'b0;
    world_config[1].fault_enable = 1'b0;
    @(negedge clk);
    aw_stall = 0;
    wait_quiet();
    for (int world = 0; world < NUM_WORLDS; world++) begin
      if (count(world, WRITTEN) > written_before[world] + 1)
        fail($sformatf("world %0d wrote buffered records after FQ_ENABLE cleared", world));
    end
    check_accounting(LOSS_SILENT);
    end_test();
  endtask

  task automatic test_backpressure();
    begin_test("fault_backpressure");
    configure(0, 1, 4);
    configure(1, 1, 5);
    auto_consume = 1;
    consume_odds = 200;
    aw_ready_percent = 30;
    w_ready_percent = 30;
    b_latency_min = 50;
    b_latency_max = 400;
    slverr_percent = 5;
    decerr_percent = 5;
    random_traffic(20000, 400);
    wait_quiet();
    check_accounting(LOSS_FLAGGED);
    if (count(0, WRITTEN) + count(1, WRITTEN) < 40)
      fail($sformatf("only %0d records written", count(0, WRITTEN) + count(1, WRITTEN)));
    end_test();
  endtask

  // Reset lands at random, with an AW waiting, in the middle of a W burst or
  // with an interrupt high. Each kind must be reached at least once.
  task automatic wait_for_reset_point(int kind);
    for (int wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
      case (kind)
        1: if (table_port.aw_valid) return;
        2: if (table_port.w_valid && w_beat > 0) return;
        3: if (irq_secure || irq_normal) return;
        default: return;
      endcase
      if (wait_cycles % 50 == 49) present_one($urandom_range(NUM_SOURCES - 1), 1'($urandom));
      else @(negedge clk);
    end
    fail($sformatf("reset point %0d not reached", kind));
  endtask

  task automatic test_reset_traffic();
    int reached[4] = '{0, 0, 0, 0};
    begin_test("fault_reset_traffic");
    configure(0, 1, 3);
    configure(1, 1, 4);
    auto_consume = 1;
    consume_odds = 40;
    for (int round = 0; round < 16; round++) begin
      int source;
      int kind = round % 4;
      fault_rec_t record;
      aw_ready_percent = $urandom_range(30, 100);
      w_ready_percent = kind == 2 ? 20 : $urandom_range(30, 100);
      b_latency_min = 2;
      b_latency_max = 40;
      slverr_percent = 5;
      decerr_percent = 0;
      random_traffic($urandom_range(100, 600), 8);
      if (kind == 1) aw_stall = 1;
      wait_for_reset_point(kind);
      if (kind == 1 && table_port.aw_valid) reached[1]++;
      if (kind == 2 && table_port.w_valid && w_beat > 0) reached[2]++;
      if (kind == 3 && (irq_secure || irq_normal)) reached[3]++;
      apply_reset($urandom_range(1, 4));
      aw_stall = 0;
      slverr_percent = 0;

      // A record in the first cycle after reset lands at index 0
      source = $urandom_range(NUM_SOURCES - 1);
      record = make_record(source, 1'($urandom));
      staged[source] = record;
      present_staged(NUM_SOURCES'(1) << source);
      wait_quiet();
      if (presented[serial_of(record.addr[SERIAL_BITS-1:0])].state != WRITTEN)
        fail($sformatf(
             "record after reset ended in state %s",
             presented[serial_of(
                 record.addr[SERIAL_BITS-1:0]
             )].state.name()
             ));
      expect_count("FQ_PROD after the first record", int'(fq.prod[record.world]), 1);
      expect_count("FQ_PROD of the other world", int'(fq.prod[!record.world]), 0);
    end
    for (int kind = 1; kind < 4; kind++) begin
      if (reached[kind] == 0) fail($sformatf("no reset at point %0d", kind));
    end
    check_accounting(LOSS_FLAGGED);
    end_test();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    test_start_cycle = 0;
    test_name = "startup";
    next_serial = 1;
    rst_n = 1'b0;
    source_valid = '0;
    foreach (source_record[source]) source_record[source] = '0;
    world_config = '0;
    cons = '0;
    b_valid = 1'b0;
    b_id = '0;
    b_resp = '0;
    aw_was_valid = 0;
    enable_before = '0;
    auto_consume = 0;
    consume_odds = 4;
    memory_fast();
    clear_history();
    for (int world = 0; world < NUM_WORLDS; world++) begin
      model_prod[world]  = '0;
      outstanding[world] = 0;
    end
    @(negedge clk);

    test_record_fields();
    test_awprot();
    test_prod_wrap();
    test_overflow_queue();
    test_overflow_cons_race();
    test_overflow_buffer();
    test_write_error();
    test_interrupts();
    test_five_sources();
    test_disabled();
    test_backpressure();
    test_reset_traffic();
    $finish;
  end
endmodule
