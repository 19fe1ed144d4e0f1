// Raster decode trace on port 0 and its translation targets

bind fakeram7_128x64 tb_sram_counter sram_counter (
    .clk  (clk),
    .ce_in(ce_in),
    .we_in(we_in)
);

// A decoder of width x height pixels writes its output frame line by line and reads two
// reference frames in 64 x 64 blocks, one CTU row at a time. It also reads its bitstream and
// writes metadata (16 bytes per 16 x 16 block) sequentially, spread evenly over the CTU row.
typedef struct {
  int unsigned width;
  int unsigned height;
  int unsigned bytes_per_pixel;
  int unsigned first_row;
  int unsigned rows;
  int unsigned bitstream_bytes;
  int unsigned metadata_bytes;
  int unsigned motion_range;
  bit [31:0] motion_seed;
  bit frames_on_4k;
  bit stage2_on_4k;
  bit [2:0] prefetch_distance;
  int unsigned latency;
} raster_config_t;

// Streams of the breakdown, each with one direction
typedef enum int {
  RASTER_OUTPUT_WRITES,
  RASTER_REFERENCE_READS,
  RASTER_BITSTREAM_READS,
  RASTER_METADATA_WRITES
} raster_stream_t;

localparam int RASTER_STREAMS = 4;

typedef struct {
  bit [40:0] addr;
  bit [3:0] id;
  raster_stream_t stream;
} raster_burst_t;

typedef struct {
  longint translations;
  longint hits;
  longint bank_enables;
  longint macro_enables;
  longint address_cycles;
  longint stall_cycles;
} raster_figures_t;

localparam int unsigned RASTER_BLOCK = 64;
localparam int unsigned RASTER_BURST = 64;
localparam int RASTER_RATE = 4;
localparam int RASTER_HIT_LATENCY = 2;
localparam bit [7:0] RASTER_SID = 8'd17;

// Buffers: output frame, two reference frames, bitstream, metadata. Each gets 64 MiB of client
// and guest address space, with its guest pages at a fixed offset from their physical pages.
localparam int RASTER_BUFFERS = 5;
localparam int RASTER_BITSTREAM = 3;
localparam int RASTER_METADATA = 4;
localparam bit [40:0] RASTER_REGION = 41'h400_0000;
localparam bit [40:0] RASTER_VA_BASE = 41'h10_0000_0000;
localparam bit [40:0] RASTER_GPA_BASE = 41'h0_4000_0000;
localparam bit [39:0] RASTER_PA_BASE = 40'h10_0000_0000;
localparam bit [40:0] RASTER_2M = 41'h20_0000;

// 4K HDR at 2 bytes per pixel (10-bit samples in 16-bit words), bitstream at 40 Mbit/s and 60
// frames/s, from cold caches. The run starts at CTU row 3 (line 192), so that the first 2 MiB
// boundary of every frame (line 273) falls inside it. A CTU row takes about 64,000 cycles on
// 2 MiB frame pages and up to four times that on 4 KiB pages, and the testbench simulates 2,400
// to 3,500 cycles per second of one core, so each test runs as many rows as stay well inside the
// time limit of a test on a loaded machine. +raster_rows and +raster_first_row change the run, and
// make raster-frame uses them to run the whole frame.
function automatic raster_config_t raster_default(int unsigned rows);
  raster_config_t trace;
  trace.width = 3840;
  trace.height = 2160;
  trace.bytes_per_pixel = 2;
  trace.first_row = 3;
  trace.rows = rows;
  trace.bitstream_bytes = 83_334;
  trace.metadata_bytes = 518_400;
  trace.motion_range = 64;
  trace.motion_seed = 32'd1;
  trace.frames_on_4k = 1'b0;
  trace.stage2_on_4k = 1'b0;
  // The budget gives d = 2 for stage 2 on 2 MiB pages and d = 5 on 4 KiB pages
  trace.prefetch_distance = 3'd2;
  trace.latency = 250;
  void'($value$plusargs("raster_rows=%d", trace.rows));
  void'($value$plusargs("raster_first_row=%d", trace.first_row));
  return trace;
endfunction

function automatic longint unsigned raster_buffer_bytes(raster_config_t trace, int buffer);
  case (buffer)
    RASTER_BITSTREAM: return longint'(trace.bitstream_bytes);
    RASTER_METADATA: return longint'(trace.metadata_bytes);
    default: return longint'(trace.width) * trace.bytes_per_pixel * trace.height;
  endcase
endfunction

function automatic bit [40:0] raster_va(int buffer);
  return RASTER_VA_BASE + RASTER_REGION * 41'(buffer);
endfunction

// Page tables

// Stage 1 maps frames on 2 MiB or 4 KiB pages, bitstream and metadata on 4 KiB pages. Stage 2
// maps all guest memory, page tables included, on 2 MiB or 4 KiB pages.
task automatic raster_tables(raster_config_t trace);
  bit [27:0] s2root;
  bit [28:0] s1root;
  s2root = model::new_s2_root();
  s1root = model::new_s1_root(1'b1, s2root);
  model::set_descriptor(1'b0, RASTER_SID, kt_ref_pkg::desc_w0(
                        1'b1, 1'b1, 1'b1, 1'b1, trace.prefetch_distance, 16'h0042, 14'h0042), {
                        35'h0, s1root}, {36'h0, s2root});

  for (int buffer = 0; buffer < RASTER_BUFFERS; buffer++) begin
    bit [40:0] bytes;
    bit [40:0] s1step;
    bit [40:0] s2step;
    bit [40:0] gpa;
    int unsigned s1size;
    int unsigned s2size;
    bytes = (41'(raster_buffer_bytes(trace, buffer)) + RASTER_2M - 1) & ~(RASTER_2M - 1);
    s1size = (buffer < RASTER_BITSTREAM && !trace.frames_on_4k) ? 1 : 0;
    s2size = trace.stage2_on_4k ? 0 : 1;
    s1step = page_bytes(s1size);
    s2step = page_bytes(s2size);
    gpa = RASTER_GPA_BASE + RASTER_REGION * 41'(buffer);
    for (bit [40:0] offset = 0; offset < bytes; offset += s1step) begin
      model::map_s1(s1root, 1'b1, s2root, raster_va(buffer) + offset, gpa + offset, s1size,
                    LEAF_GOOD);
    end
    for (bit [40:0] offset = 0; offset < bytes; offset += s2step) begin
      model::map_s2(s2root, gpa + offset, RASTER_PA_BASE + 40'(gpa - RASTER_GPA_BASE + offset),
                    s2size, LEAF_GOOD);
    end
  end

  // The builder puts stage-1 tables on 4 KiB stage-2 pages. With stage 2 on 2 MiB pages we
  // replace those by 2 MiB leaves over the whole table pool, once every table exists.
  if (!trace.stage2_on_4k) begin
    for (
        bit [39:0] block = kt_ref_pkg::TABLE_POOL_BASE;
        block < kt_ref_pkg::next_table_page;
        block += 40'(RASTER_2M)
    ) begin
      model::write_pte_raw(model::pte_addr_s2(s2root, 41'(block) + kt_ref_pkg::TABLE_GPA_OFFSET, 1),
                           kt_ref_pkg::make_pte(44'(block[39:12]), kt_ref_pkg::TABLE_S2_FLAGS));
    end
  end
endtask

// Trace

// A motion vector component in [-range, range], hashed from the block and the trace's own seed.
// The variants run on other test seeds but must read the same blocks, and no vector may depend on
// timing.
function automatic int raster_motion(raster_config_t trace, int unsigned row, int unsigned block,
                                     int unsigned reference, int unsigned axis);
  bit [31:0] hash;
  hash = mix(trace.motion_seed ^ mix({row[11:0], block[11:0], reference[3:0], axis[3:0]}));
  return int'(hash % (2 * trace.motion_range + 1)) - int'(trace.motion_range);
endfunction

function automatic int raster_clamp(int value, int low, int high);
  return value < low ? low : (value > high ? high : value);
endfunction

// Reads and writes of one CTU row. Reference reads use IDs 0 and 1, the bitstream ID 2, output
// writes ID 0 and metadata ID 1.
function automatic void raster_row(raster_config_t trace, int unsigned row,
                                   ref raster_burst_t reads[$], ref raster_burst_t writes[$]);
  longint unsigned pitch;
  int unsigned block_bytes;
  int unsigned ctu_rows;
  int unsigned bitstream_share;
  int unsigned metadata_share;
  int unsigned first_line;
  int unsigned last_line;
  raster_burst_t references[$];
  raster_burst_t outputs[$];

  pitch = longint'(trace.width) * trace.bytes_per_pixel;
  block_bytes = RASTER_BLOCK * trace.bytes_per_pixel;
  ctu_rows = (trace.height + RASTER_BLOCK - 1) / RASTER_BLOCK;
  first_line = row * RASTER_BLOCK;
  last_line = (first_line + RASTER_BLOCK < trace.height) ? first_line + RASTER_BLOCK : trace.height;

  // Reference blocks, each moved by its motion vector and aligned to a burst
  for (int block = 0; block < int'(trace.width / RASTER_BLOCK); block++) begin
    for (int reference = 0; reference < 2; reference++) begin
      int x;
      int y;
      longint unsigned column;
      x = raster_clamp(
          block * RASTER_BLOCK + raster_motion(
              trace, row, block, reference, 0
          ),
          0,
          int'(trace.width - RASTER_BLOCK)
      );
      y = raster_clamp(
          int'(first_line) + raster_motion(
              trace, row, block, reference, 1
          ),
          0,
          int'(trace.height - RASTER_BLOCK)
      );
      column = (longint'(x) * trace.bytes_per_pixel) & ~longint'(RASTER_BURST - 1);
      for (int line = 0; line < int'(RASTER_BLOCK); line++) begin
        for (int burst = 0; burst < int'(block_bytes / RASTER_BURST); burst++) begin
          references.push_back('{
                               addr:
                               raster_va
                               (
                                   1 + reference
                               ) + 41'(
                               longint'(y + line) * pitch + column + longint'(burst * RASTER_BURST)
                               ),
                               id: 4'(reference), stream: RASTER_REFERENCE_READS});
        end
      end
    end
  end

  // Output lines in raster order
  for (int line = int'(first_line); line < int'(last_line); line++) begin
    for (longint unsigned offset = 0; offset < pitch; offset += RASTER_BURST) begin
      outputs.push_back('{addr: raster_va(0) + 41'(longint'(line) * pitch + offset), id: 4'd0,
                        stream: RASTER_OUTPUT_WRITES});
    end
  end

  // Bitstream and metadata bursts of this row's share of the frame, spread evenly
  bitstream_share = (trace.bitstream_bytes / RASTER_BURST + ctu_rows - 1) / ctu_rows;
  metadata_share  = (trace.metadata_bytes / RASTER_BURST + ctu_rows - 1) / ctu_rows;
  raster_merge(references, bitstream_share, RASTER_BITSTREAM, row * bitstream_share,
               raster_buffer_bytes(trace, RASTER_BITSTREAM), 4'd2, RASTER_BITSTREAM_READS, reads);
  raster_merge(outputs, metadata_share, RASTER_METADATA, row * metadata_share, raster_buffer_bytes(
               trace, RASTER_METADATA), 4'd1, RASTER_METADATA_WRITES, writes);
endfunction

function automatic void raster_merge(raster_burst_t main[$], int unsigned share, int buffer,
                                     int unsigned first, longint unsigned buffer_bytes,
                                     bit [3:0] id, raster_stream_t stream,
                                     ref raster_burst_t merged[$]);
  int unsigned interval;
  int unsigned inserted;
  interval = (share == 0) ? main.size() + 1 : main.size() / share;
  if (interval == 0) interval = 1;
  inserted = 0;
  foreach (main[i]) begin
    merged.push_back(main[i]);
    if ((i + 1) % interval == 0 && inserted < share) begin
      longint unsigned offset;
      offset = (longint'(first + inserted) * RASTER_BURST) % buffer_bytes;
      merged.push_back('{addr: raster_va(buffer) + 41'(offset), id: id, stream: stream});
      inserted++;
    end
  end
endfunction

function automatic int raster_page_shift(raster_config_t trace, bit [40:0] addr);
  longint unsigned buffer;
  buffer = longint'((addr - RASTER_VA_BASE) / RASTER_REGION);
  return (buffer < RASTER_BITSTREAM && !trace.frames_on_4k) ? 21 : 12;
endfunction

function automatic string raster_stream_name(raster_stream_t stream);
  case (stream)
    RASTER_OUTPUT_WRITES: return "output writes";
    RASTER_REFERENCE_READS: return "reference reads";
    RASTER_BITSTREAM_READS: return "bitstream reads";
    default: return "metadata writes";
  endcase
endfunction

// Requests in flight and the tallies of the run
typedef struct {
  raster_stream_t stream;
  bit write;
  bit [3:0] id;
  bit [40:0] addr;
  bit new_page;
  longint presented;
  longint accepted;
  longint last_beat;
} raster_request_t;

typedef struct {
  longint translations;
  longint hits;
  longint misses;
  longint new_page_misses;
  longint l2_range;
  longint walk_range;
  longint long_range;
  longint address_cycles;
  longint stall_cycles;
  longint held_cycles;
  longint cold_stall_cycles;
  longint worst_latency;
  int unsigned new_page_cases;
  int unsigned known_page_cases;
} raster_tally_t;

string raster_label;
raster_config_t raster_current;
raster_request_t raster_requests[int unsigned];
int unsigned raster_waiting[$];
longint raster_page_used[bit [40:0]];
raster_tally_t raster_streams[RASTER_STREAMS];
raster_tally_t raster_directions[2];
raster_tally_t raster_port;
bit raster_measuring = 1'b0;
bit raster_presented[2];
bit raster_held[2];
bit raster_known[2];
raster_stream_t raster_held_stream[2];
longint raster_first_issue;
longint raster_down_held;
longint raster_early;
longint raster_faulted;
longint raster_taken[2];
raster_request_t raster_worst[RASTER_STREAMS];
longint raster_worst_issue[RASTER_STREAMS];

localparam int unsigned RASTER_CASES = 4;

// One direction at the trace rate. A request is queued at a falling edge, so its VALID rises in
// the next cycle, and never less than 4 cycles after the previous handshake of its direction,
// also across CTU rows.
task automatic raster_feed(bit write, raster_burst_t bursts[$]);
  foreach (bursts[i]) begin
    int unsigned tag;
    @(negedge clk);
    while (longint'(cycle) + 1 < raster_taken[write] + RASTER_RATE) @(negedge clk);
    tag = queue_request(
        0,
        write,
        make_request(
            bursts[i].id, bursts[i].addr, 8'd3, 3'b000, RASTER_SID, 3'd4, BURST_INCR)
    );
    raster_requests[tag] = '{
        stream: bursts[i].stream,
        write: write,
        id: bursts[i].id,
        addr: bursts[i].addr,
        new_page: 1'b0,
        presented: -1,
        accepted: -1,
        last_beat: -1
    };
    while (raster_requests.exists(tag) && raster_requests[tag].accepted < 0) @(negedge clk);
    raster_taken[write] = raster_requests.exists(tag) ? raster_requests[tag].accepted :
        longint'(cycle);
  end
endtask

// Port monitor

// Handshakes are sampled at the rising edge, where every output still holds the value of the
// cycle that ends
function automatic void raster_sample(bit write, bit valid, bit ready, int unsigned tag);
  raster_presented[write] = valid;
  raster_held[write] = valid && !ready;
  raster_known[write] = valid && raster_requests.exists(tag);
  if (raster_known[write]) begin
    bit [40:0] page;
    raster_held_stream[write] = raster_requests[tag].stream;
    if (raster_requests[tag].presented < 0) raster_requests[tag].presented = longint'(cycle);
    if (ready) begin
      raster_requests[tag].accepted = longint'(cycle);
      page = raster_requests[tag].addr >>
          raster_page_shift(raster_current, raster_requests[tag].addr);
      if (!raster_page_used.exists(page)) begin
        raster_page_used[page] = longint'(cycle);
        raster_requests[tag].new_page = 1'b1;
      end
      raster_waiting.push_back(tag);
    end
  end
endfunction

always @(posedge clk) begin
  if (raster_measuring && rst_n) begin
    raster_sample(1'b0, client_bus[0].arvalid, client_bus[0].arready, client_bus[0].artag);
    raster_sample(1'b1, client_bus[0].awvalid, client_bus[0].awready, client_bus[0].awtag);
    if (client_bus[0].wvalid && client_bus[0].wready && client_bus[0].wlast &&
        raster_requests.exists(
            client_bus[0].wtag
        )) begin
      raster_requests[client_bus[0].wtag].last_beat = longint'(cycle);
    end
    if ((down_bus[0].arvalid && !down_bus[0].arready) ||
        (down_bus[0].awvalid && !down_bus[0].awready)) begin
      raster_down_held++;
    end
  end
end

function automatic void raster_case(string kind, raster_request_t request, longint now);
  bit [40:0] page;
  bit [40:0] source;
  string detail;
  string age;
  age = "known";
  if (request.new_page) age = "new";
  page   = request.addr >> raster_page_shift(raster_current, request.addr);
  source = page - 41'(raster_current.prefetch_distance);
  if (raster_page_used.exists(source)) begin
    detail = $sformatf(
        "page P-%0d first used in cycle %0d",
        raster_current.prefetch_distance,
        raster_page_used[source]
    );
  end else begin
    detail = $sformatf("page P-%0d not used", raster_current.prefetch_distance);
  end
  if (request.write && request.last_beat >= 0) begin
    detail = $sformatf("%s, last W beat taken in cycle %0d", detail, request.last_beat);
  end else if (request.write) begin
    detail = {detail, ", last W beat not yet taken"};
  end
  $display(
      "INFO %s case, %s: %s, %s ID %0h VA %h, presented in cycle %0d, accepted in %0d, valid downstream in %0d (%0d cycles), %s page, %s",
      raster_label, kind, raster_stream_name(request.stream), direction(request.write), request.id,
      request.addr, request.presented, request.accepted, now, now - request.accepted, age, detail);
endfunction

// A translation completes in the cycle its request is valid downstream. Downstream READY is
// high throughout (checked), so the scoreboard's handshake marks that cycle.
function automatic void raster_issue(int unsigned tag, longint now);
  raster_request_t request;
  longint latency;
  request = raster_requests[tag];
  raster_requests.delete(tag);
  latency = now - request.accepted;
  if (raster_first_issue < 0) raster_first_issue = now;
  raster_streams[request.stream].translations++;
  if (latency == RASTER_HIT_LATENCY) begin
    raster_streams[request.stream].hits++;
    return;
  end
  if (latency < RASTER_HIT_LATENCY) begin
    raster_early++;
    return;
  end

  raster_streams[request.stream].misses++;
  if (request.new_page) raster_streams[request.stream].new_page_misses++;
  if (latency <= 8) raster_streams[request.stream].l2_range++;
  else if (latency <= longint'(raster_current.latency)) raster_streams[request.stream].walk_range++;
  else raster_streams[request.stream].long_range++;
  if (latency > raster_streams[request.stream].worst_latency) begin
    raster_streams[request.stream].worst_latency = latency;
  end

  // The worst miss of each stream and its first misses on new and on known pages, after the
  // cold start
  if (request.accepted <= raster_first_issue) return;
  if (raster_worst_issue[request.stream] < 0 ||
      latency > raster_worst_issue[request.stream] - raster_worst[request.stream].accepted) begin
    raster_worst[request.stream] = request;
    raster_worst_issue[request.stream] = now;
  end
  if (request.new_page) begin
    if (raster_streams[request.stream].new_page_cases >= RASTER_CASES) return;
    raster_streams[request.stream].new_page_cases++;
  end else begin
    if (raster_streams[request.stream].known_page_cases >= RASTER_CASES) return;
    raster_streams[request.stream].known_page_cases++;
  end
  raster_case("miss", request, now);
endfunction

// Address and stall cycles of the cycle that ended at the last rising edge. A request waits for
// translation from the cycle after its handshake until the cycle before it is valid
// downstream, and it stalls from the cycle in which a hit would be valid downstream.
function automatic void raster_account(longint now);
  bit waiting[2];
  bit late[2];
  bit [RASTER_STREAMS-1:0] stream_active;
  bit [RASTER_STREAMS-1:0] stream_late;
  bit [RASTER_STREAMS-1:0] stream_held;
  bit cold;
  waiting = '{1'b0, 1'b0};
  late = '{1'b0, 1'b0};
  stream_active = '0;
  stream_late = '0;
  stream_held = '0;
  for (int write = 0; write < 2; write++) begin
    if (raster_known[write]) begin
      stream_active[raster_held_stream[write]] = 1'b1;
      if (raster_held[write]) stream_held[raster_held_stream[write]] = 1'b1;
    end
  end

  for (int i = raster_waiting.size() - 1; i >= 0; i--) begin
    int unsigned tag;
    raster_request_t request;
    tag = raster_waiting[i];
    request = raster_requests[tag];
    if (!transactions.exists(tag) || transactions[tag].expected.fault) begin
      raster_faulted++;
      raster_waiting.delete(i);
    end else if (transactions[tag].down_seen) begin
      raster_issue(tag, now);
      raster_waiting.delete(i);
    end else begin
      if (request.accepted < now) begin
        waiting[request.write] = 1'b1;
        stream_active[request.stream] = 1'b1;
      end
      if (request.accepted + RASTER_HIT_LATENCY <= now) begin
        late[request.write] = 1'b1;
        stream_late[request.stream] = 1'b1;
      end
    end
  end

  // The cold start ends in the cycle in which the first translation is valid downstream
  cold = raster_first_issue < 0;
  for (int write = 0; write < 2; write++) begin
    if (raster_presented[write] || waiting[write]) raster_directions[write].address_cycles++;
    if (raster_held[write] || late[write]) begin
      raster_directions[write].stall_cycles++;
      if (cold) raster_directions[write].cold_stall_cycles++;
    end
    if (raster_held[write]) raster_directions[write].held_cycles++;
  end
  for (int stream = 0; stream < RASTER_STREAMS; stream++) begin
    if (stream_active[stream]) raster_streams[stream].address_cycles++;
    if (stream_held[stream] || stream_late[stream]) begin
      raster_streams[stream].stall_cycles++;
      if (cold) raster_streams[stream].cold_stall_cycles++;
    end
    if (stream_held[stream]) raster_streams[stream].held_cycles++;
  end
  if (raster_presented[0] || raster_presented[1] || waiting[0] || waiting[1]) begin
    raster_port.address_cycles++;
  end
  if (raster_held[0] || raster_held[1] || late[0] || late[1]) begin
    raster_port.stall_cycles++;
    if (cold) raster_port.cold_stall_cycles++;
  end
  if (raster_held[0] || raster_held[1]) raster_port.held_cycles++;
endfunction

always @(negedge clk) begin
  if (raster_measuring && rst_n) raster_account(longint'(cycle) - 1);
end

function automatic void raster_clear();
  raster_tally_t empty;
  empty = '{default: 0};
  raster_requests.delete();
  raster_waiting.delete();
  raster_page_used.delete();
  raster_streams = '{default: empty};
  raster_directions = '{default: empty};
  raster_port = empty;
  raster_presented = '{1'b0, 1'b0};
  raster_held = '{1'b0, 1'b0};
  raster_known = '{1'b0, 1'b0};
  raster_first_issue = -1;
  raster_down_held = 0;
  raster_early = 0;
  raster_faulted = 0;
  raster_taken = '{default: -longint'(RASTER_RATE)};
  raster_worst_issue = '{default: -1};
endfunction

// The run, and the checks that the trace kept its rate and shape
task automatic raster_run(string label, raster_config_t trace, output raster_figures_t figures);
  raster_burst_t reads[$];
  raster_burst_t writes[$];
  longint unsigned bank_enables_before;
  longint unsigned macro_enables_before;
  longint unsigned bank_writes_before;
  longint started;
  longint scoreboard_hits;
  int unsigned macros;

  start_test();
  set_table_latency(trace.latency, trace.latency);
  set_down_latency(trace.latency, trace.latency);
  set_interleave(0);
  setup_world(1'b0, CTRL_ENABLE | CTRL_PREFETCH);
  raster_tables(trace);

  $display(
      "INFO %s: %0dx%0d, %0d bytes per pixel, CTU rows %0d to %0d (lines %0d to %0d), PFDIST %0d, %s frames, %s stage 2",
      label, trace.width, trace.height, trace.bytes_per_pixel, trace.first_row,
      trace.first_row + trace.rows - 1, trace.first_row * RASTER_BLOCK,
      (trace.first_row + trace.rows) * RASTER_BLOCK - 1, trace.prefetch_distance,
      trace.frames_on_4k ? "4 KiB" : "2 MiB", trace.stage2_on_4k ? "4 KiB" : "2 MiB");

  clear_counters();
  raster_label   = label;
  raster_current = trace;
  raster_clear();
  bank_enables_before = tb_sram_pkg::bank_enables;
  macro_enables_before = tb_sram_pkg::macro_enables;
  bank_writes_before = tb_sram_pkg::bank_write_enables;
  started = longint'(cycle);
  raster_measuring = 1'b1;
  for (int row = 0; row < int'(trace.rows); row++) begin
    reads.delete();
    writes.delete();
    raster_row(trace, trace.first_row + row, reads, writes);
    fork
      raster_feed(1'b0, reads);
      raster_feed(1'b1, writes);
    join
  end
  wait_quiet(2_000_000);
  raster_measuring = 1'b0;

  // The trace must keep its own rate and its tables must be right
  for (int write = 0; write < 2; write++) begin
    for (int i = 1; i < accepted_at[0][write].size(); i++) begin
      if (accepted_at[0][write][i] - accepted_at[0][write][i-1] < RASTER_RATE) begin
        fail($sformatf(
             "%s: two %s addresses %0d cycles apart",
             label,
             direction(
                 write[0]
             ),
             accepted_at[0][write][i] - accepted_at[0][write][i-1]
             ));
        break;
      end
    end
  end
  if (completed_faults != 0 || raster_faulted != 0) begin
    fail($sformatf("%s: %0d requests faulted", label, completed_faults));
  end

  // Latencies count only while downstream READY stays high
  if (raster_down_held != 0) begin
    fail($sformatf("%s: downstream READY was low in %0d cycles", label, raster_down_held));
  end
  if (raster_early != 0) begin
    fail($sformatf(
         "%s: %0d requests were valid downstream sooner than %0d cycles",
         label,
         raster_early,
         RASTER_HIT_LATENCY
         ));
  end
  if (raster_waiting.size() != 0) begin
    fail($sformatf("%s: %0d requests were never valid downstream", label, raster_waiting.size()));
  end

  // Two banks of four way macros
  macros = 0;
  foreach (tb_sram_pkg::macros_in_bank[bank]) begin
    $display("INFO %s: SRAM bank %s holds %0d macros", label, bank,
             tb_sram_pkg::macros_in_bank[bank]);
    macros += tb_sram_pkg::macros_in_bank[bank];
  end
  if (tb_sram_pkg::macros_in_bank.num() != 2 || macros != 8) begin
    fail($sformatf(
         "%s: found %0d macros in %0d banks, expected two banks of four",
         label,
         macros,
         tb_sram_pkg::macros_in_bank.num()
         ));
  end

  figures.translations = 0;
  figures.hits = 0;
  foreach (raster_streams[stream]) begin
    bit write;
    write = stream == RASTER_OUTPUT_WRITES || stream == RASTER_METADATA_WRITES;
    figures.translations += raster_streams[stream].translations;
    figures.hits += raster_streams[stream].hits;
    raster_directions[write] = raster_sum(raster_directions[write], raster_streams[stream]);
  end

  // The scoreboard measures the same latencies from the first downstream VALID
  scoreboard_hits = 0;
  for (int write = 0; write < 2; write++) begin
    foreach (latency[0][write][i]) begin
      if (latency[0][write][i] == RASTER_HIT_LATENCY) scoreboard_hits++;
    end
  end
  if (scoreboard_hits != figures.hits ||
      figures.translations != longint'(accepted_at[0][0].size() + accepted_at[0][1].size())) begin
    fail($sformatf(
         "%s: %0d hits of %0d translations, but the scoreboard saw %0d of %0d",
         label,
         figures.hits,
         figures.translations,
         scoreboard_hits,
         accepted_at[0][0].size() + accepted_at[0][1].size()
         ));
  end

  figures.bank_enables   = longint'(tb_sram_pkg::bank_enables - bank_enables_before);
  figures.macro_enables  = longint'(tb_sram_pkg::macro_enables - macro_enables_before);
  figures.address_cycles = raster_port.address_cycles;
  figures.stall_cycles   = raster_port.stall_cycles;
  $display(
      "INFO %s: %0d cycles from cycle %0d, %0d reads and %0d writes, %0d hits, %0d table reads",
      label, longint'(cycle) - started, started, accepted_at[0][0].size(),
      accepted_at[0][1].size(), figures.hits, table_reads);
  $display("INFO %s: SRAM %0d bank enables (%0d of them writing), %0d macro enables", label,
           figures.bank_enables, longint'(tb_sram_pkg::bank_write_enables - bank_writes_before),
           figures.macro_enables);
  $display("INFO %s: %0d address cycles, %0d stall cycles, %0d of them with the client held off",
           label, figures.address_cycles, figures.stall_cycles, raster_port.held_cycles);
  $display(
      "INFO %s: cold start to the first translation valid downstream in cycle %0d: %0d stall cycles",
      label, raster_first_issue, raster_port.cold_stall_cycles);
  raster_breakdown(label);
  if (figures.translations == 0 || figures.address_cycles == 0) begin
    fail($sformatf("%s: nothing was measured", label));
  end
endtask

function automatic raster_tally_t raster_sum(raster_tally_t total, raster_tally_t part);
  total.translations += part.translations;
  total.hits += part.hits;
  total.misses += part.misses;
  total.new_page_misses += part.new_page_misses;
  total.l2_range += part.l2_range;
  total.walk_range += part.walk_range;
  total.long_range += part.long_range;
  if (part.worst_latency > total.worst_latency) total.worst_latency = part.worst_latency;
  return total;
endfunction

// Stall cycles and misses by direction and by stream. A cycle in which several streams stall
// counts once for each, so the streams can add up to more than the port.
function automatic void raster_line(string label, string name, raster_tally_t tally);
  $display(
      "INFO %s: %s: %0d translations, %0d hits, %0d misses (%0d on a new page), miss latency 3 to 8 cycles %0d, 9 to %0d cycles %0d, longer %0d, worst %0d",
      label, name, tally.translations, tally.hits, tally.misses, tally.new_page_misses,
      tally.l2_range, raster_current.latency, tally.walk_range, tally.long_range,
      tally.worst_latency);
  $display(
      "INFO %s: %s: %0d address cycles, %0d stall cycles (%0d held off, %0d in the cold start)",
      label, name, tally.address_cycles, tally.stall_cycles, tally.held_cycles,
      tally.cold_stall_cycles);
endfunction

function automatic void raster_breakdown(string label);
  raster_line(label, "reads", raster_directions[0]);
  raster_line(label, "writes", raster_directions[1]);
  for (int stream = 0; stream < RASTER_STREAMS; stream++) begin
    raster_line(label, raster_stream_name(raster_stream_t'(stream)), raster_streams[stream]);
  end
  for (int stream = 0; stream < RASTER_STREAMS; stream++) begin
    if (raster_worst_issue[stream] >= 0) begin
      raster_case("worst", raster_worst[stream], raster_worst_issue[stream]);
    end
  end
endfunction

function automatic real raster_percent(longint part, longint whole);
  return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
endfunction

// Figures of a variant are printed without a target. The SRAM target counts a cycle in which a
// bank is enabled, and the per-macro figure is printed beside it. The stall figure is a result of
// its own (RESULT <test>.stall), so that a listed miss of the stall target leaves every other check
// of the run in the test's own verdict.
function automatic void raster_report(string label, raster_figures_t figures, bit targets);
  real   hit_rate;
  real   enables;
  real   macro_enables;
  real   stalls;
  string hit_target;
  string enables_target;
  string stall_target;
  hit_rate = raster_percent(figures.hits, figures.translations);
  enables = figures.translations == 0 ? 0.0 :
      real'(figures.bank_enables) / real'(figures.translations);
  macro_enables = figures.translations == 0 ? 0.0 :
      real'(figures.macro_enables) / real'(figures.translations);
  stalls = raster_percent(figures.stall_cycles, figures.address_cycles);
  if (targets) begin
    hit_target = " target >= 97";
    enables_target = " target <= 0.05";
    stall_target = " target <= 3";
  end
  $display("MEASURE %s_utlb_hit_rate %0.2f %%%s", label, hit_rate, hit_target);
  $display("MEASURE %s_sram_enables %0.4f bank_per_translation%s", label, enables, enables_target);
  $display("MEASURE %s_sram_macro_enables %0.4f macro_per_translation", label, macro_enables);
  $display("MEASURE %s_stall_share %0.2f %%%s", label, stalls, stall_target);
  if (targets) begin
    if (hit_rate < 97.0) fail($sformatf("%s: micro-TLB hit rate %0.2f%%", label, hit_rate));
    if (enables > 0.05) fail($sformatf("%s: %0.4f SRAM enables per translation", label, enables));
    if (stalls > 3.0) begin
      $display("RESULT %s.stall FAIL stalls in %0.2f%% of address cycles, target 3%%", test_name,
               stalls);
    end else begin
      $display("RESULT %s.stall PASS", test_name);
    end
  end
endfunction

// CTU rows 3 to 5 (lines 192 to 383)
task automatic test_raster_trace();
  raster_figures_t figures;
  raster_run("raster", raster_default(3), figures);
  raster_report("raster", figures, 1'b1);
endtask

// CTU rows 3 and 4 (lines 192 to 319)
task automatic test_raster_4k_s1();
  raster_config_t  trace;
  raster_figures_t figures;
  trace = raster_default(2);
  trace.frames_on_4k = 1'b1;
  raster_run("raster_4k_s1", trace, figures);
  raster_report("raster_4k_s1", figures, 1'b0);
endtask

// CTU row 3 alone (lines 192 to 255), because two rows take about 380,000 cycles
task automatic test_raster_4k_s2();
  raster_config_t  trace;
  raster_figures_t figures;
  trace = raster_default(1);
  trace.frames_on_4k = 1'b1;
  trace.stage2_on_4k = 1'b1;
  trace.prefetch_distance = 3'd5;
  raster_run("raster_4k_s2", trace, figures);
  raster_report("raster_4k_s2", figures, 1'b0);
endtask

`KT_TEST(raster_trace)
`KT_TEST(raster_4k_s1)
`KT_TEST(raster_4k_s2)
