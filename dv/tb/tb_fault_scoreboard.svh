// Fault records, queue registers and interrupts, checked against the reference model

typedef struct {
  int unsigned tag;
  kt_ref_pkg::record_prediction_t prediction;
  bit [3:0] id;
  longint accepted;
  longint completed;
  int unsigned changes_accepted;
  int unsigned changes_completed;
  bit enabled;
  int unsigned records;
} fault_expectation_t;

typedef struct {
  bit [3:0] id;
  bit [39:0] addr;
  bit [63:0] data[4];
  int unsigned beats;
} record_write_t;

fault_expectation_t fault_expected[$];
int unsigned fault_open[$];
record_write_t record_writes[$];
bit [63:0] record_early_beats[$];
bit record_write_in_flight[2];
longint last_record_activity = 0;

// Per world
int unsigned records_written[2];
int unsigned records_refused[2];
int unsigned fq_enable_changes[2];
longint fq_enable_changed_at[2];
longint fq_cons_written_at[2];
bit overflow_seen[2];

// Spans in which OVERFLOW was read clear since its last clear, so no record was dropped there
longint overflow_cleared_at[2];
longint clean_from[2][$];
longint clean_until[2][$];

// Expected interrupt levels of the last three cycles, newest first
bit [2:0] irq_history[2];

// Test hooks: software that consumes records, and a stop for it
bit fault_consumer_stop = 1'b0;

function automatic string world_name(bit world);
  return world ? "normal" : "secure";
endfunction

function automatic void fault_scoreboard_clear();
  fault_expected.delete();
  fault_open.delete();
  record_writes.delete();
  record_early_beats.delete();
  for (int world = 0; world < 2; world++) begin
    record_write_in_flight[world] = 1'b0;
    records_written[world] = 0;
    records_refused[world] = 0;
    fq_enable_changes[world] = 0;
    fq_enable_changed_at[world] = 0;
    fq_cons_written_at[world] = 0;
    overflow_seen[world] = 1'b0;
    overflow_cleared_at[world] = longint'(cycle);
    clean_from[world].delete();
    clean_until[world].delete();
    irq_history[world] = '0;
    kt_ref_pkg::fq_prod[world] = '0;
    kt_ref_pkg::fq_status[world] = '0;
  end
endfunction

function automatic bit fq_enabled(bit world);
  return (kt_ref_pkg::ctrl[world] & kt_ref_pkg::CTRL_FQ_ENABLE) != '0;
endfunction

// Predictions, made as the client port accepts a request
function automatic void fault_request(int port, bit write, int unsigned tag, bit [3:0] id);
  transaction_t t;
  fault_expectation_t expectation;
  bit world;
  if (!transactions.exists(tag)) return;
  t = transactions[tag];
  if (!kt_ref_pkg::record_expected(t.expected)) return;
  world = t.request.prot[1];
  expectation.tag = tag;
  expectation.prediction = kt_ref_pkg::predict_record(
      port, write, t.request.prot, t.request.user, t.request.addr, t.expected);
  expectation.id = id;
  expectation.accepted = longint'(cycle);
  expectation.completed = -1;
  expectation.changes_accepted = fq_enable_changes[world];
  expectation.changes_completed = fq_enable_changes[world];
  expectation.enabled = fq_enabled(world);
  expectation.records = 0;
  fault_expected.push_back(expectation);
  fault_open.push_back(fault_expected.size() - 1);
endfunction

// A record is owed when FQ_ENABLE stayed set from acceptance to the response. Around a change
// of FQ_ENABLE the record may or may not be taken.
function automatic int unsigned changes_until_done(fault_expectation_t expectation);
  return expectation.completed < 0 ? fq_enable_changes[expectation.prediction.record.world] :
      expectation.changes_completed;
endfunction

function automatic bit record_owed(fault_expectation_t expectation);
  return expectation.enabled && expectation.changes_accepted == changes_until_done(expectation);
endfunction

function automatic bit record_allowed(fault_expectation_t expectation);
  return expectation.enabled || expectation.changes_accepted != changes_until_done(expectation);
endfunction

function automatic void note_completions();
  for (int i = fault_open.size() - 1; i >= 0; i--) begin
    if (!transactions.exists(fault_expected[fault_open[i]].tag)) begin
      fault_expected[fault_open[i]].completed = longint'(cycle);
      fault_expected[fault_open[i]].changes_completed =
          fq_enable_changes[fault_expected[fault_open[i]].prediction.record.world];
      fault_open.delete(i);
    end
  end
endfunction

// STREAM faults found from the registers alone, on one port, channel and ID, reach the fault
// writer in acceptance order, so their records must be written in that order
function automatic bit record_order_fixed(fault_expectation_t older, fault_expectation_t younger);
  return older.prediction.refused_early && younger.prediction.refused_early &&
      older.prediction.record.cause == 4'(kt_ref_pkg::CAUSE_STREAM) &&
      younger.prediction.record.cause == 4'(kt_ref_pkg::CAUSE_STREAM) &&
      older.prediction.record.world == younger.prediction.record.world &&
      older.prediction.record.port == younger.prediction.record.port &&
      older.prediction.record.write == younger.prediction.record.write &&
      older.id == younger.id && older.accepted < younger.accepted;
endfunction

function automatic void match_record(bit world, kt_ref_pkg::fault_record_t record, bit [1:0] resp);
  int found;
  found = -1;
  foreach (fault_expected[i]) begin
    if (fault_expected[i].records == 0 && fault_expected[i].prediction.record.world == world &&
        kt_ref_pkg::record_matches(fault_expected[i].prediction, record)) begin
      found = i;
      break;
    end
  end
  if (found < 0) begin
    string why;
    why = "matches no faulting request";
    foreach (fault_expected[i]) begin
      if (fault_expected[i].prediction.record.world == world &&
          kt_ref_pkg::record_matches(fault_expected[i].prediction, record)) begin
        why = "is a duplicate";
      end
    end
    fail($sformatf("%s record %s: %s", world_name(world), why, kt_ref_pkg::describe_record(record)));
    return;
  end
  fault_expected[found].records++;
  if (!record_allowed(fault_expected[found])) begin
    fail($sformatf("%s record for a fault taken while FQ_ENABLE was clear: %s", world_name(world),
                   kt_ref_pkg::describe_record(record)));
  end
  foreach (fault_expected[i]) begin
    if (fault_expected[i].records != 0 && i != found &&
        record_order_fixed(fault_expected[found], fault_expected[i])) begin
      fail($sformatf("%s record written after the record of a younger request: %s",
                     world_name(world), kt_ref_pkg::describe_record(record)));
    end
  end
  if (resp != RESP_OKAY) records_refused[world]++;
endfunction

// Table-port write monitor
function automatic void record_address(bit [3:0] id, bit [39:0] addr);
  record_write_t write;
  bit world;
  world = id[0];
  last_record_activity = longint'(cycle);
  if (record_write_in_flight[world]) begin
    fail($sformatf("second %s record write %h while one is in flight", world_name(world), addr));
  end
  record_write_in_flight[world] = 1'b1;
  if (addr != kt_ref_pkg::fq_record_addr(world, kt_ref_pkg::fq_prod[world])) begin
    fail($sformatf("%s record written at %h, expected %h for FQ_PROD %0d", world_name(world),
                   addr, kt_ref_pkg::fq_record_addr(world, kt_ref_pkg::fq_prod[world]),
                   kt_ref_pkg::fq_prod[world] & kt_ref_pkg::fq_index_mask(world)));
  end

  // The writer checks FQ_ENABLE and the full condition a little before the AW handshake
  if (!fq_enabled(world) && longint'(cycle) - fq_enable_changed_at[world] > 3) begin
    fail($sformatf("%s record written at %h while FQ_ENABLE is clear", world_name(world), addr));
  end
  if (kt_ref_pkg::fq_full(world) && longint'(cycle) - fq_cons_written_at[world] > 3) begin
    fail($sformatf("%s record written at %h into a full queue, FQ_PROD %0d FQ_CONS %0d",
                   world_name(world), addr,
                   kt_ref_pkg::fq_prod[world] & kt_ref_pkg::fq_index_mask(world),
                   kt_ref_pkg::fq_cons[world] & kt_ref_pkg::fq_index_mask(world)));
  end

  write.id = id;
  write.addr = addr;
  write.beats = 0;
  while (write.beats < 4 && record_early_beats.size() != 0) begin
    write.data[write.beats] = record_early_beats.pop_front();
    write.beats++;
  end
  record_writes.push_back(write);
endfunction

function automatic void record_beat(bit [63:0] data);
  foreach (record_writes[i]) begin
    if (record_writes[i].beats < 4) begin
      record_writes[i].data[record_writes[i].beats] = data;
      record_writes[i].beats++;
      return;
    end
  end
  record_early_beats.push_back(data);
endfunction

function automatic void record_response(bit [3:0] id, bit [1:0] resp);
  record_write_t write;
  int found;
  bit world;
  world = id[0];
  last_record_activity = longint'(cycle);
  found = -1;
  foreach (record_writes[i]) begin
    if (record_writes[i].id == id) begin
      found = i;
      break;
    end
  end
  if (found < 0 || record_writes[found].beats != 4) begin
    fail($sformatf("t B of ID %0d with no complete record write", id));
    return;
  end
  write = record_writes[found];
  record_writes.delete(found);
  record_write_in_flight[world] = 1'b0;
  match_record(world, kt_ref_pkg::decode_record(write.data[0], write.data[1], write.data[2],
                                                write.data[3]), resp);
  if (resp == RESP_OKAY) begin
    kt_ref_pkg::fq_prod[world] = (kt_ref_pkg::fq_prod[world] + 16'd1) &
        kt_ref_pkg::fq_index_mask(world);
    records_written[world]++;
  end else begin
    kt_ref_pkg::fq_status[world][1] = 1'b1;
  end
endfunction

// APB writes update the register mirror in the cycle the design takes them, so that the
// interrupt and full checks see the same timing as the design. The APB task updates the mirror
// again when it completes, which changes nothing.
function automatic void snoop_apb_write();
  bit world;
  bit enabled;
  bit error;
  world   = apb_pprot[1];
  enabled = fq_enabled(world);
  model::apb_write(world, apb_paddr, apb_pwdata, apb_pstrb, error);
  if (fq_enabled(world) != enabled) begin
    fq_enable_changes[world]++;
    fq_enable_changed_at[world] = longint'(cycle);
  end
  if (apb_paddr == kt_ref_pkg::REG_FQ_CONS) fq_cons_written_at[world] = longint'(cycle);
  if (apb_paddr == kt_ref_pkg::REG_FQ_STATUS && apb_pwdata[0] && apb_pstrb[0]) begin
    overflow_cleared_at[world] = longint'(cycle);
  end
endfunction

// The interrupt may follow a change of FQ_PROD, FQ_CONS or FQ_ENABLE up to three cycles late:
// one for FQ_PROD to advance after the response and two for the registered interrupt. The level
// sampled at an edge is checked against the expected levels after the three edges before it.
function automatic void check_irq(bit world, logic level);
  if (level !== irq_history[world][0] && level !== irq_history[world][1] &&
      level !== irq_history[world][2]) begin
    fail($sformatf("irq_%s %b, expected %b for the last three cycles", world_name(world), level,
                   irq_history[world][0]));
  end
endfunction

function automatic void push_irq_expected();
  for (int world = 0; world < 2; world++) begin
    irq_history[world] = {irq_history[world][1:0], kt_ref_pkg::irq_expected(world[0])};
  end
endfunction

initial fault_scoreboard_clear();

always @(posedge clk) begin
  if (!rst_n) begin
    fault_scoreboard_clear();
  end else begin
    check_irq(1'b0, irq_secure);
    check_irq(1'b1, irq_normal);
    if (apb_psel && apb_penable && apb_pready && apb_pwrite) snoop_apb_write();
    if (table_bus.bvalid && table_bus.bready) record_response(table_bus.bid, table_bus.bresp);
    if (table_bus.awvalid && table_bus.awready) begin
      record_address(table_bus.awid, table_bus.awaddr);
    end
    if (table_bus.wvalid && table_bus.wready) record_beat(table_bus.wdata);
    push_irq_expected();
    note_completions();
  end
end

for (genvar port = 0; port < PORTS; port++) begin : fault_monitor_gen
  always @(posedge clk) begin
    if (rst_n) begin
      if (client_bus[port].arvalid && client_bus[port].arready) begin
        fault_request(port, 1'b0, client_bus[port].artag, client_bus[port].arid);
      end
      if (client_bus[port].awvalid && client_bus[port].awready) begin
        fault_request(port, 1'b1, client_bus[port].awtag, client_bus[port].awid);
      end
    end
  end
end

// Queue set-up and software

task automatic fault_queue_enable(bit world, int unsigned size_log2);
  bit [39:0] base;
  if (size_log2 > 7) fail($sformatf("fault queue of 2^%0d records does not fit a page", size_log2));
  base = model::alloc_page(1);
  apb_write(world, kt_ref_pkg::REG_FQ_BASE_LO, base[31:0]);
  apb_write(world, kt_ref_pkg::REG_FQ_BASE_HI, 32'(base[39:32]));
  apb_write(world, kt_ref_pkg::REG_FQ_SIZE, size_log2);
  apb_write(world, kt_ref_pkg::REG_FQ_CONS, 32'(kt_ref_pkg::fq_prod[world]));
  apb_write(world, kt_ref_pkg::REG_CTRL,
            32'(kt_ref_pkg::ctrl[world] | kt_ref_pkg::CTRL_FQ_ENABLE));
endtask

task automatic fault_queue_disable(bit world);
  apb_write(world, kt_ref_pkg::REG_CTRL,
            32'(kt_ref_pkg::ctrl[world] & ~kt_ref_pkg::CTRL_FQ_ENABLE));
endtask

// FQ_STATUS read without the mirror: OVERFLOW is set at a time the model cannot know
task automatic fault_status(bit world, output bit overflow, output bit write_error);
  apb_result_t result;
  apb_transfer('{write: 1'b0, world: world, addr: kt_ref_pkg::REG_FQ_STATUS, data: 32'h0,
                 strb: 4'h0}, result);
  overflow = result.data[0];
  write_error = result.data[1];
  if (result.aborted) return;
  if (result.error || result.data[31:2] != '0) begin
    fail($sformatf("%s FQ_STATUS reads %h PSLVERR %0d", world_name(world), result.data,
                   result.error));
  end
  if (write_error != kt_ref_pkg::fq_status[world][1]) begin
    fail($sformatf("%s WRITE_ERROR %0d, expected %0d", world_name(world), write_error,
                   kt_ref_pkg::fq_status[world][1]));
  end
  overflow_seen[world] |= overflow;

  // OVERFLOW is set within two cycles of a drop, and the read was taken a cycle ago
  if (!overflow) begin
    clean_from[world].push_back(overflow_cleared_at[world]);
    clean_until[world].push_back(longint'(cycle) - 4);
  end
endtask

// A lost record is explained by OVERFLOW unless OVERFLOW was read clear over the whole time in
// which the record could have been dropped. The record reaches the writer before the response,
// or a few cycles after it.
function automatic bit loss_explained(fault_expectation_t expectation);
  bit world;
  longint latest;
  world  = expectation.prediction.record.world;
  latest = expectation.completed < 0 ? longint'(cycle) : expectation.completed + 20;
  foreach (clean_from[world][i]) begin
    if (clean_from[world][i] < expectation.accepted && latest <= clean_until[world][i]) return 1'b0;
  end
  return overflow_seen[world];
endfunction

// Software that waits for the interrupt, reads FQ_PROD and consumes up to it. Records may be
// written while the read waits its turn on the APB, so FQ_PROD may read anywhere between the
// values before and after.
task automatic fault_consumer(bit world, int unsigned max_delay);
  while (!fault_consumer_stop) begin
    apb_result_t result;
    bit [15:0] earlier;
    bit [15:0] later;
    bit [15:0] mask;
    @(posedge clk);
    if ((world ? irq_normal : irq_secure) !== 1'b1) continue;
    repeat ($urandom_range(max_delay)) @(posedge clk);
    earlier = kt_ref_pkg::fq_prod[world];
    apb_transfer('{write: 1'b0, world: world, addr: kt_ref_pkg::REG_FQ_PROD, data: 32'h0,
                   strb: 4'h0}, result);
    later = kt_ref_pkg::fq_prod[world];
    mask  = kt_ref_pkg::fq_index_mask(world);
    if (result.aborted) continue;
    if (((result.data[15:0] - earlier) & mask) > ((later - earlier) & mask) ||
        result.data[31:16] != 0 || (result.data[15:0] & ~mask) != 0) begin
      fail($sformatf("%s FQ_PROD reads %h during traffic, expected %h to %h", world_name(world),
                     result.data, earlier & mask, later & mask));
    end
    apb_write(world, kt_ref_pkg::REG_FQ_CONS, result.data);
    begin
      bit overflow;
      bit write_error;
      fault_status(world, overflow, write_error);
      if (overflow) apb_write(world, kt_ref_pkg::REG_FQ_STATUS, 32'h1);
    end
  end
endtask

// Wait until the fault writer has been idle long enough to hold no record
task automatic fault_drain(int unsigned max_cycles = 400000);
  int unsigned waited;
  waited = 0;
  while ((record_writes.size() != 0 || longint'(cycle) - last_record_activity < 300) &&
         waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
  if (record_writes.size() != 0) begin
    fail($sformatf("%0d record writes still open after %0d cycles", record_writes.size(),
                   max_cycles));
  end
  note_completions();
endtask

// A fault with no record of its own is accounted for when it could share the record of a
// request that was in flight with it. Otherwise it was lost, and OVERFLOW must explain it.
function automatic int unsigned fault_records_missing(bit world, bit show, output int unsigned owed,
                                                      output int unsigned unexplained);
  int unsigned missing;
  missing = 0;
  owed = 0;
  unexplained = 0;
  foreach (fault_expected[i]) begin
    bit shared;
    fault_expectation_t expectation;
    expectation = fault_expected[i];
    if (expectation.prediction.record.world != world || !record_owed(expectation)) continue;
    owed++;
    if (expectation.records != 0) continue;
    shared = 1'b0;
    foreach (fault_expected[j]) begin
      if (fault_expected[j].records != 0 &&
          kt_ref_pkg::may_share_record(expectation.prediction, fault_expected[j].prediction) &&
          fault_expected[j].accepted <= expectation.completed &&
          (fault_expected[j].completed < 0 || expectation.accepted <= fault_expected[j].completed))
      begin
        shared = 1'b1;
        break;
      end
    end
    if (shared) continue;
    missing++;
    if (!loss_explained(expectation)) begin
      unexplained++;
      if (show) begin
        $display("  no record for s%0d %s ID %0h accepted %0d answered %0d: %s",
                 expectation.prediction.record.port, direction(expectation.prediction.record.write),
                 expectation.id, expectation.accepted, expectation.completed,
                 kt_ref_pkg::describe_record(expectation.prediction.record));
      end
    end
  end
  return missing;
endfunction

// Closing checks once traffic has stopped
task automatic fault_finish();
  fault_consumer_stop = 1'b1;
  if (!rst_n) return;
  fault_drain();
  for (int world = 0; world < 2; world++) begin
    bit overflow;
    bit write_error;
    bit [31:0] data;
    int unsigned owed;
    int unsigned missing;
    int unsigned unexplained;
    missing = fault_records_missing(world[0], 1'b0, owed, unexplained);
    if (owed == 0 && !fq_enabled(world[0])) continue;
    fault_status(world[0], overflow, write_error);
    apb_read(world[0], kt_ref_pkg::REG_FQ_PROD, data);
    missing = fault_records_missing(world[0], 1'b1, owed, unexplained);
    $display("INFO %s queue: %0d records owed, %0d written, %0d refused, %0d lost, OVERFLOW %0s",
             world_name(world[0]), owed, records_written[world], records_refused[world], missing,
             overflow_seen[world] ? "seen" : "not seen");
    if (unexplained != 0) begin
      fail($sformatf("%0d %s fault records lost while OVERFLOW read clear", unexplained,
                     world_name(world[0])));
    end
  end
endtask
