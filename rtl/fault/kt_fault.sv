// Fault queue writer. Each source (four ports and the walker) has a two-record
// buffer, and a round-robin arbiter moves one record a cycle into the slot of
// its world. A world keeps at most one record write in flight, so every write
// lands at FQ_PROD and a failed write leaves no hole in the queue. The worlds
// take turns on the shared AW and W channels and use their world number as AWID.
module kt_fault (
    input logic clk,
    input logic rst_n,
    kt_fault_if.sink sources[kt_pkg::NUM_PORTS+1],
    kt_cfg_if.unit cfg,
    kt_fq_if.fault fq,
    kt_axi_if.write_master table_port,
    output logic irq_secure,
    output logic irq_normal,
    output logic idle
);
  import kt_pkg::*;

  localparam int NUM_SOURCES = NUM_PORTS + 1;
  localparam int SOURCE_WIDTH = $clog2(NUM_SOURCES);
  localparam int BUFFER_DEPTH = 2;
  localparam int COUNT_WIDTH = $clog2(BUFFER_DEPTH + 1);
  localparam int RECORD_WIDTH = $bits(fault_rec_t);
  localparam int INDEX_WIDTH = 16;
  localparam int LOG2_WIDTH = 5;
  localparam int RECORD_SHIFT = $clog2(FAULT_RECORD_BYTES);
  localparam int BEATS = FAULT_RECORD_BYTES / T_STRB_WIDTH;
  localparam int BEAT_WIDTH = $clog2(BEATS);

  // Write burst
  localparam logic [7:0] BURST_LENGTH = 8'(BEATS - 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(T_STRB_WIDTH));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NORMAL = 4'b0011;
  localparam logic [BEAT_WIDTH-1:0] LAST_BEAT = BEAT_WIDTH'(BEATS - 1);

  // Record word 0
  localparam int CAUSE_LSB = 0;
  localparam int STAGE_LSB = 4;
  localparam int IMPLICIT_BIT = 6;
  localparam int WORLD_BIT = 7;
  localparam int WRITE_BIT = 8;
  localparam int INSTRUCTION_BIT = 9;
  localparam int PRIVILEGED_BIT = 10;
  localparam int PORT_LSB = 12;
  localparam int STREAM_LSB = 16;
  localparam logic [1:0] STAGE_2 = 2'd2;

  function automatic logic [T_DATA_WIDTH-1:0] record_word(fault_rec_t fault,
                                                          logic [BEAT_WIDTH-1:0] index);
    record_word = '0;
    case (index)
      2'd0: begin
        record_word[CAUSE_LSB+:4] = fault.cause;
        record_word[STAGE_LSB+:2] = fault.stage;
        record_word[IMPLICIT_BIT] = fault.implicit;
        record_word[WORLD_BIT] = fault.world;
        record_word[WRITE_BIT] = fault.access.write;
        record_word[INSTRUCTION_BIT] = fault.access.exec;
        record_word[PRIVILEGED_BIT] = fault.access.priv;
        record_word[PORT_LSB+:PORT_WIDTH] = fault.port;
        record_word[STREAM_LSB+:SID_WIDTH] = fault.sid;
      end
      2'd1: record_word[VA_WIDTH-1:0] = fault.addr;
      2'd2: if (fault.stage == STAGE_2) record_word[VA_WIDTH-1:0] = fault.gpa;
      default: begin
        record_word[ASID_WIDTH-1:0] = fault.asid;
        record_word[ASID_WIDTH+:VMID_WIDTH] = fault.vmid;
      end
    endcase
  endfunction

  // Source inputs
  logic [NUM_SOURCES-1:0] arrive_valid;
  fault_rec_t arrive_record[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] take;
  logic [NUM_SOURCES-1:0] buffer_ready;
  logic [NUM_SOURCES-1:0] head_valid;
  fault_rec_t head_record[NUM_SOURCES];
  logic [COUNT_WIDTH-1:0] buffer_count[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] pop;
  logic [NUM_WORLDS-1:0] buffer_overflow;

  // Records are taken only while the world has FQ_ENABLE set. One that finds
  // its buffer full is lost and flags overflow.
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    assign arrive_valid[source] = sources[source].valid;
    assign arrive_record[source] = sources[source].record;
    assign take[source] = arrive_valid[source] &&
        cfg.world[arrive_record[source].world].fault_enable;

    kt_fifo #(
        .WIDTH(RECORD_WIDTH),
        .DEPTH(BUFFER_DEPTH)
    ) u_buffer (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(take[source]),
        .in_ready(buffer_ready[source]),
        .in_data(arrive_record[source]),
        .out_valid(head_valid[source]),
        .out_ready(pop[source]),
        .out_data(head_record[source]),
        .count(buffer_count[source])
    );
  end

  always_comb begin
    buffer_overflow = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (take[source] && !buffer_ready[source]) begin
        buffer_overflow[arrive_record[source].world] = 1'b1;
      end
    end
  end

  // World slots and writes in flight
  logic [NUM_WORLDS-1:0] held_q;
  logic [NUM_WORLDS-1:0] writing_q;
  fault_rec_t slot_q[NUM_WORLDS];

  // Source arbitration
  logic [SOURCE_WIDTH-1:0] turn_q;
  logic [NUM_SOURCES-1:0] eligible;
  logic grant_valid;
  logic [SOURCE_WIDTH-1:0] grant;
  logic [SOURCE_WIDTH-1:0] candidate;
  fault_rec_t grant_record;

  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      eligible[source] = head_valid[source] && !held_q[head_record[source].world] &&
          !writing_q[head_record[source].world];
    end

    // The lowest offset from turn_q wins, so the loop runs from the highest
    grant_valid = 1'b0;
    grant = '0;
    for (int offset = NUM_SOURCES - 1; offset >= 0; offset--) begin
      candidate = SOURCE_WIDTH'(int'(turn_q) + offset >= NUM_SOURCES ?
          int'(turn_q) + offset - NUM_SOURCES : int'(turn_q) + offset);
      if (eligible[candidate]) begin
        grant_valid = 1'b1;
        grant = candidate;
      end
    end

    grant_record = head_record[grant];
    for (int source = 0; source < NUM_SOURCES; source++) begin
      pop[source] = grant_valid && grant == SOURCE_WIDTH'(source);
    end
  end

  // Queue state per world. FQ_BASE is aligned to the queue size, so the record
  // index is merged into it without an adder, and base bits below the queue
  // size are taken as zero.
  logic [NUM_WORLDS-1:0][INDEX_WIDTH-1:0] prod_q;
  logic [NUM_WORLDS-1:0][INDEX_WIDTH-1:0] size_mask;
  logic [NUM_WORLDS-1:0][INDEX_WIDTH-1:0] prod_next;
  logic [NUM_WORLDS-1:0] full_next;
  logic [NUM_WORLDS-1:0] pending_next;
  logic [NUM_WORLDS-1:0][PA_WIDTH-1:0] address_next;
  logic [NUM_WORLDS-1:0] enabled;
  logic [NUM_WORLDS-1:0] irq_next;

  always_comb begin
    for (int world = 0; world < NUM_WORLDS; world++) begin
      for (int bit_index = 0; bit_index < INDEX_WIDTH; bit_index++) begin
        size_mask[world][bit_index] = LOG2_WIDTH'(bit_index) < cfg.world[world].fq_log2_size;
      end
      enabled[world] = cfg.world[world].fault_enable;
      prod_next[world] = (prod_q[world] + 1'b1) & size_mask[world];
      full_next[world] = ((prod_next[world] ^ fq.cons[world]) & size_mask[world]) == '0;
      pending_next[world] = ((prod_q[world] ^ fq.cons[world]) & size_mask[world]) != '0;
      address_next[world] = {
        cfg.world[world].fq_base[PA_WIDTH-1:RECORD_SHIFT+INDEX_WIDTH],
        (cfg.world[world].fq_base[RECORD_SHIFT+:INDEX_WIDTH] & ~size_mask[world]) |
            (prod_q[world] & size_mask[world]),
        RECORD_SHIFT'(0)
      };
      irq_next[world] = enabled[world] && pending_next[world];
    end
  end

  // The full flag and the record address are registered. Both are one cycle
  // behind PROD and CONS, which is safe because a slot is loaded no earlier
  // than the cycle after its world's last write response.
  logic [NUM_WORLDS-1:0] full_q;
  logic [NUM_WORLDS-1:0][PA_WIDTH-1:0] address_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q <= '0;
      address_q <= '0;
    end else begin
      full_q <= full_next;
      address_q <= address_next;
    end
  end

  // Issue decision. A record of a disabled world is dropped quietly and one
  // that finds its queue full is dropped with overflow, without waiting for
  // the write channels. The full flag lags FQ_CONS by a cycle, so a record
  // that sees it set waits one cycle and is dropped only if the flag is still
  // set. Otherwise a CONS write in the record's first cycle in its slot would
  // lose the record although the queue has room.
  logic aw_valid_q;
  logic w_valid_q;
  logic channel_free;
  logic [NUM_WORLDS-1:0] full_wait;
  logic [NUM_WORLDS-1:0] full_seen_q;
  logic [NUM_WORLDS-1:0] drop_full;
  logic [NUM_WORLDS-1:0] drop_disabled;
  logic [NUM_WORLDS-1:0] ready_to_issue;
  logic last_world_q;
  logic issue_valid;
  logic issue_world;

  always_comb begin
    channel_free = !aw_valid_q && !w_valid_q;
    for (int world = 0; world < NUM_WORLDS; world++) begin
      drop_disabled[world] = held_q[world] && !enabled[world];
      full_wait[world] = held_q[world] && enabled[world] && full_q[world] && !full_seen_q[world];
      drop_full[world] = held_q[world] && enabled[world] && full_q[world] && full_seen_q[world];
      ready_to_issue[world] = held_q[world] && enabled[world] && !full_q[world];
    end
    issue_valid = channel_free && ready_to_issue != '0;
    if (ready_to_issue == '1) issue_world = !last_world_q;
    else issue_world = ready_to_issue[WORLD_NORMAL];
  end

  // Write channels
  logic [PA_WIDTH-1:0] aw_addr_q;
  logic burst_world_q;
  logic [BEAT_WIDTH-1:0] beat_q;
  logic w_last_q;
  logic [T_DATA_WIDTH-1:0] w_data_q;
  logic aw_done;
  logic w_done;
  logic b_done;
  logic [NUM_WORLDS-1:0] b_match;
  logic b_error;

  assign aw_done = table_port.aw_valid && table_port.aw_ready;
  assign w_done  = table_port.w_valid && table_port.w_ready;
  assign b_done  = table_port.b_valid && table_port.b_ready;
  assign b_error = table_port.b_resp != RESP_OKAY;

  always_comb begin
    for (int world = 0; world < NUM_WORLDS; world++) begin
      b_match[world] = b_done && writing_q[world] && table_port.b_id == T_ID_WIDTH'(world);
    end
  end

  // Control
  logic [NUM_WORLDS-1:0] overflow_q;
  logic [NUM_WORLDS-1:0] write_error_q;
  logic [NUM_WORLDS-1:0] irq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_q <= '0;
      held_q <= '0;
      writing_q <= '0;
      prod_q <= '0;
      last_world_q <= 1'b0;
      full_seen_q <= '0;
      aw_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      burst_world_q <= 1'b0;
      beat_q <= '0;
      w_last_q <= 1'b0;
      overflow_q <= '0;
      write_error_q <= '0;
      irq_q <= '0;
    end else begin
      if (grant_valid) begin
        turn_q <= grant == SOURCE_WIDTH'(NUM_SOURCES - 1) ? '0 : grant + 1'b1;
        held_q[grant_record.world] <= 1'b1;
      end

      for (int world = 0; world < NUM_WORLDS; world++) begin
        if (drop_disabled[world] || drop_full[world]) held_q[world] <= 1'b0;
      end
      full_seen_q <= full_wait;

      if (issue_valid) begin
        held_q[issue_world] <= 1'b0;
        writing_q[issue_world] <= 1'b1;
        last_world_q <= issue_world;
        aw_valid_q <= 1'b1;
        w_valid_q <= 1'b1;
        burst_world_q <= issue_world;
        beat_q <= '0;
        w_last_q <= 1'b0;
      end

      if (aw_done) aw_valid_q <= 1'b0;

      if (w_done) begin
        beat_q   <= beat_q + 1'b1;
        w_last_q <= beat_q + 1'b1 == LAST_BEAT;
        if (w_last_q) w_valid_q <= 1'b0;
      end

      for (int world = 0; world < NUM_WORLDS; world++) begin
        if (b_match[world]) begin
          writing_q[world] <= 1'b0;
          if (!b_error) prod_q[world] <= prod_next[world];
        end
      end

      overflow_q <= buffer_overflow | drop_full;
      write_error_q <= b_match & {NUM_WORLDS{b_error}};
      irq_q <= irq_next;
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (grant_valid) slot_q[grant_record.world] <= grant_record;
    if (issue_valid) begin
      aw_addr_q <= address_q[issue_world];
      w_data_q  <= record_word(slot_q[issue_world], '0);
    end else if (w_done && !w_last_q) begin
      w_data_q <= record_word(slot_q[burst_world_q], beat_q + 1'b1);
    end
  end

  // Table port. VALID and READY are gated with rst_n so that they are low
  // from the first cycle of reset, before the flops have been cleared.
  assign table_port.aw_id = T_ID_WIDTH'(burst_world_q);
  assign table_port.aw_addr = aw_addr_q;
  assign table_port.aw_len = BURST_LENGTH;
  assign table_port.aw_size = BEAT_SIZE;
  assign table_port.aw_burst = BURST_INCR;
  assign table_port.aw_lock = 1'b0;
  assign table_port.aw_cache = CACHE_NORMAL;
  assign table_port.aw_prot = {1'b0, burst_world_q, 1'b1};
  assign table_port.aw_qos = '0;
  assign table_port.aw_user = '0;
  assign table_port.aw_valid = rst_n && aw_valid_q;
  assign table_port.w_data = w_data_q;
  assign table_port.w_strb = '1;
  assign table_port.w_last = w_last_q;
  assign table_port.w_valid = rst_n && w_valid_q;
  assign table_port.b_ready = rst_n;

  // Registers and interrupts
  always_comb begin
    for (int world = 0; world < NUM_WORLDS; world++) begin
      fq.prod[world] = prod_q[world] & size_mask[world];
    end
  end
  assign fq.overflow_set = overflow_q;
  assign fq.write_error_set = write_error_q;

  assign irq_secure = rst_n && irq_q[WORLD_SECURE];
  assign irq_normal = rst_n && irq_q[WORLD_NORMAL];

  // Idle also waits for the interrupts to follow PROD and CONS, so a gated
  // clock is restarted by a CONS write that changes an interrupt.
  logic buffered;

  always_comb begin
    buffered = 1'b0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (buffer_count[source] != '0) buffered = 1'b1;
    end
  end

  assign idle = !rst_n || (!buffered && held_q == '0 && writing_q == '0 && !aw_valid_q &&
      !w_valid_q && overflow_q == '0 && write_error_q == '0 && irq_q == irq_next);
endmodule
