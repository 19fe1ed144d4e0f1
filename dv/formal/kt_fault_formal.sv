// Formal harness of the fault writer: producer index, full queue, lost records
module kt_fault_formal
  import kt_pkg::*;
#(
    // 0: producer index and full queue, 1: lost records
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS:0] source_valid,
    input fault_rec_t [NUM_PORTS:0] source_record,
    input logic [NUM_WORLDS-1:0] fault_enable,
    input logic [NUM_WORLDS-1:0][PA_WIDTH-1:0] fq_base,
    input logic [NUM_WORLDS-1:0][4:0] fq_log2_size,
    input logic [NUM_WORLDS-1:0][15:0] cons,
    input logic aw_ready,
    input logic w_ready,
    input logic b_valid,
    input logic [T_ID_WIDTH-1:0] b_id,
    input logic [1:0] b_resp
);
  localparam int NUM_SOURCES = NUM_PORTS + 1;
  localparam int INDEX_WIDTH = 16;
  localparam int IMPLICIT_BIT = 6;
  localparam int BURSTS_WIDTH = 3;
  localparam int MAX_LOG2_SIZE = 3;

  kt_fault_if sources[NUM_SOURCES] ();
  kt_cfg_if cfg ();
  kt_fq_if fq ();
  kt_axi_if #(
      .ADDR_WIDTH(PA_WIDTH),
      .DATA_WIDTH(T_DATA_WIDTH),
      .ID_WIDTH  (T_ID_WIDTH),
      .USER_WIDTH(1)
  ) table_port ();
  logic irq_secure;
  logic irq_normal;
  logic idle;

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    assign sources[source].valid  = source_valid[source];
    assign sources[source].record = source_record[source];
  end

  always_comb begin
    cfg.world = '0;
    for (int world = 0; world < NUM_WORLDS; world++) begin
      cfg.world[world].fault_enable = fault_enable[world];
      cfg.world[world].fq_base = fq_base[world];
      cfg.world[world].fq_log2_size = fq_log2_size[world];
    end
  end

  assign fq.cons = cons;
  assign table_port.aw_ready = aw_ready;
  assign table_port.w_ready = w_ready;
  assign table_port.b_valid = b_valid;
  assign table_port.b_id = b_id;
  assign table_port.b_resp = b_resp;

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

  logic aw_done;
  logic w_done;
  logic b_done;
  logic [NUM_WORLDS-1:0][INDEX_WIDTH-1:0] size_mask;
  logic [NUM_WORLDS-1:0] okay;

  assign aw_done = table_port.aw_valid && aw_ready;
  assign w_done  = table_port.w_valid && w_ready;
  assign b_done  = b_valid && table_port.b_ready;

  always_comb begin
    for (int world = 0; world < NUM_WORLDS; world++) begin
      size_mask[world] = INDEX_WIDTH'((17'd1 << fq_log2_size[world]) - 1'b1);
      okay[world] = b_done && b_id == T_ID_WIDTH'(world) && b_resp == RESP_OKAY;
    end
  end

  // Memory side: a response needs a write of its ID whose AW and whole W burst
  // have been taken. W bursts belong to AWs in AW order, and a burst may come
  // before its AW.
  localparam int IDS = 1 << T_ID_WIDTH;
  localparam int AWAIT_DEPTH = 4;

  logic started = 1'b0;
  logic after_reset;
  logic [IDS-1:0] write_open;
  logic [IDS-1:0] data_done;
  logic [AWAIT_DEPTH-1:0][T_ID_WIDTH-1:0] awaiting;
  logic [2:0] awaiting_count;
  logic [BURSTS_WIDTH-1:0] early_bursts;
  logic [NUM_WORLDS-1:0][4:0] last_size;
  logic [NUM_WORLDS-1:0][15:0] last_cons;
  logic [NUM_WORLDS-1:0][15:0] last_prod;
  logic [NUM_WORLDS-1:0] last_okay;
  logic [NUM_WORLDS-1:0] last_held;

  logic [IDS-1:0] next_open;
  logic [IDS-1:0] next_done;
  logic [AWAIT_DEPTH-1:0][T_ID_WIDTH-1:0] next_awaiting;
  logic [2:0] next_count;
  logic [BURSTS_WIDTH-1:0] next_early;

  always_comb begin
    next_open = write_open;
    next_done = data_done;
    next_awaiting = awaiting;
    next_count = awaiting_count;
    next_early = early_bursts;
    if (b_done) begin
      next_open[b_id] = 1'b0;
      next_done[b_id] = 1'b0;
    end
    if (aw_done) begin
      next_open[table_port.aw_id] = 1'b1;
      if (next_early != '0) begin
        next_done[table_port.aw_id] = 1'b1;
        next_early = next_early - 1'b1;
      end else begin
        next_awaiting[next_count[1:0]] = table_port.aw_id;
        next_count = next_count + 1'b1;
      end
    end
    if (w_done && table_port.w_last) begin
      if (next_count != '0) begin
        next_done[next_awaiting[0]] = 1'b1;
        for (int index = 0; index < AWAIT_DEPTH - 1; index++) begin
          next_awaiting[index] = next_awaiting[index+1];
        end
        next_count = next_count - 1'b1;
      end else begin
        next_early = next_early + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    after_reset <= !rst_n;
    last_size <= fq_log2_size;
    last_cons <= cons;
    last_prod <= fq.prod;
    last_okay <= okay;
    last_held <= dut.held_q;
    if (!rst_n) begin
      write_open <= '0;
      data_done <= '0;
      awaiting_count <= '0;
      early_bursts <= '0;
    end else begin
      write_open <= next_open;
      data_done <= next_done;
      awaiting <= next_awaiting;
      awaiting_count <= next_count;
      early_bursts <= next_early;
    end
  end

  // Software keeps FQ_SIZE while the writer runs, and queues hold up to eight
  // records. For the index proof FQ_CONS starts at zero and moves only forward
  // over written records, while the record proof leaves it free.
  always_comb begin
    if (!started) assume (!rst_n);
    if (b_valid) assume (write_open[b_id] && data_done[b_id]);
    for (int world = 0; world < NUM_WORLDS; world++) begin
      assume (fq_log2_size[world] <= 5'(MAX_LOG2_SIZE));
      if (after_reset && PART == 0) assume ((cons[world] & size_mask[world]) == '0);
      if (started && !after_reset) assume (fq_log2_size[world] == last_size[world]);
      if (started && !after_reset && PART == 0) begin
        assume (((cons[world] - last_cons[world]) & size_mask[world]) <=
                ((last_prod[world] - last_cons[world]) & size_mask[world]));
      end
    end
  end

  // One marked record, the only arrival with the implicit bit set. The writer
  // never looks at that bit, so the record stands for any other.
  logic marked_arrival;
  logic marked_taken;
  logic marked_world;
  logic marked_excused;
  logic marked_written;
  logic marked_flagged;
  logic marked_beat;
  logic [NUM_SOURCES-1:0] marked_here;

  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      marked_here[source] = source_valid[source] && source_record[source].implicit;
    end
    marked_arrival = marked_here != '0;
    marked_beat = w_done && table_port.w_data[IMPLICIT_BIT] && dut.beat_q == '0;
  end

  always_comb begin
    if (marked_arrival) begin
      assume ((marked_here & (marked_here - 1'b1)) == '0);
      assume (!marked_taken);
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (marked_here[source]) assume (fault_enable[source_record[source].world]);
      end
    end
  end

  logic arrival_world;

  always_comb begin
    arrival_world = 1'b0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (marked_here[source]) arrival_world = source_record[source].world;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_taken   <= 1'b0;
      marked_world   <= 1'b0;
      marked_excused <= 1'b0;
      marked_written <= 1'b0;
      marked_flagged <= 1'b0;
    end else begin
      if (marked_arrival) begin
        marked_taken <= 1'b1;
        marked_world <= arrival_world;
      end
      if (marked_taken && !fault_enable[marked_world]) marked_excused <= 1'b1;
      if (marked_beat) marked_written <= 1'b1;
      if (marked_taken && fq.overflow_set[marked_world]) marked_flagged <= 1'b1;
    end
  end

  // Where the marked record can be held
  logic marked_held;

  always_comb begin
    marked_held = 1'b0;
    for (int world = 0; world < NUM_WORLDS; world++) begin
      if ((dut.held_q[world] || dut.writing_q[world]) && dut.slot_q[world].implicit &&
          marked_world == 1'(world)) begin
        marked_held = 1'b1;
      end
    end
  end

  logic [NUM_SOURCES-1:0] in_buffer;
  logic [NUM_SOURCES-1:0] stray_in_buffer;
  logic [NUM_SOURCES-1:0] buffer_consistent;
  logic [NUM_SOURCES-1:0][1:0] copies_in_buffer;

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_held
    fault_rec_t stored[2];

    assign buffer_consistent[source] = dut.g_source[source].u_buffer.count <= 2'd2 &&
        dut.g_source[source].u_buffer.write_ptr == (dut.g_source[source].u_buffer.read_ptr ^
        dut.g_source[source].u_buffer.count[0]);

    always_comb begin
      in_buffer[source] = 1'b0;
      stray_in_buffer[source] = 1'b0;
      copies_in_buffer[source] = '0;
      for (int entry = 0; entry < 2; entry++) begin
        stored[entry] = dut.g_source[source].u_buffer.storage[entry];
        if (stored[entry].implicit &&
            (dut.g_source[source].u_buffer.count == 2'd2 ||
             (dut.g_source[source].u_buffer.count == 2'd1 &&
              dut.g_source[source].u_buffer.read_ptr == 1'(entry)))) begin
          in_buffer[source] = 1'b1;
          copies_in_buffer[source] = copies_in_buffer[source] + 1'b1;
          if (!marked_taken || stored[entry].world != marked_world) begin
            stray_in_buffer[source] = 1'b1;
          end
        end
      end
    end
  end

  logic marked_buffered;

  assign marked_buffered = in_buffer != '0;

  // Where the marked record can be, which makes the record property inductive
  logic first_beat_open;
  logic [3:0] marked_copies;

  assign first_beat_open = dut.w_valid_q && dut.beat_q == '0;

  always_comb begin
    marked_copies = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      marked_copies = marked_copies + 4'(copies_in_buffer[source]);
    end
    for (int world = 0; world < NUM_WORLDS; world++) begin
      if (dut.slot_q[world].implicit && (dut.held_q[world] || (dut.writing_q[world] &&
          first_beat_open && dut.burst_world_q == 1'(world)))) begin
        marked_copies = marked_copies + 1'b1;
      end
    end
  end

  always_comb begin
    if (PART == 1 && started && rst_n) begin
      assert (stray_in_buffer == '0);
      assert (dut.turn_q < 3'(NUM_SOURCES));
      for (int source = 0; source < NUM_SOURCES; source++) begin
        assert (buffer_consistent[source]);
      end
      for (int world = 0; world < NUM_WORLDS; world++) begin
        assert (!(dut.held_q[world] && dut.writing_q[world]));
        if (dut.full_seen_q[world]) assert (dut.held_q[world]);
        if ((dut.held_q[world] || dut.writing_q[world]) && dut.slot_q[world].implicit) begin
          assert (marked_taken && marked_world == 1'(world));
        end
        if (dut.writing_q[world] && dut.slot_q[world].implicit &&
            !(first_beat_open && dut.burst_world_q == 1'(world))) begin
          assert (marked_written);
        end
      end
      if (dut.w_valid_q || dut.aw_valid_q) assert (dut.writing_q[dut.burst_world_q]);
      if (dut.w_valid_q) assert (dut.w_last_q == (dut.beat_q == 2'd3));
      if (!marked_taken) assert (!marked_written && !marked_flagged && !marked_excused);
      assert (marked_copies <= 4'd1);
      if (marked_written) begin
        assert (!marked_buffered);
        assert (!(dut.held_q[marked_world] && dut.slot_q[marked_world].implicit));
        assert (!(first_beat_open && dut.slot_q[dut.burst_world_q].implicit));
      end

      // Memory side against the write in flight
      for (int id = 0; id < IDS; id++) begin
        if (id < NUM_WORLDS) begin
          assert (write_open[id] == (dut.writing_q[id] &&
                                     !(dut.aw_valid_q && dut.burst_world_q == 1'(id))));
          assert (data_done[id] == (write_open[id] &&
                                    !(dut.w_valid_q && dut.burst_world_q == 1'(id))));
        end else begin
          assert (!write_open[id] && !data_done[id]);
        end
      end
      assert (early_bursts == BURSTS_WIDTH'(dut.aw_valid_q && !dut.w_valid_q));
      assert (awaiting_count == 3'(!dut.aw_valid_q && dut.w_valid_q));
      if (awaiting_count != '0) assert (awaiting[0] == T_ID_WIDTH'(dut.burst_world_q));
      if (first_beat_open) begin
        assert (dut.w_data_q[IMPLICIT_BIT] == dut.slot_q[dut.burst_world_q].implicit);
      end
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (PART == 0 && started && rst_n && !after_reset) begin
      for (int world = 0; world < NUM_WORLDS; world++) begin
        // PROD moves once per OKAY response of its world, and only into a
        // queue that is not full
        assert (fq.prod[world] ==
                ((last_prod[world] + INDEX_WIDTH'(last_okay[world])) & size_mask[world]));
        assert ((fq.prod[world] & ~size_mask[world]) == '0);
        if (okay[world]) begin
          assert (((fq.prod[world] + 1'b1 ^ cons[world]) & size_mask[world]) != '0);
        end
      end
    end

    // A record is dropped as full only after a cycle in its slot with the
    // queue full. The full flag is registered, and a record that sees it set
    // waits one cycle to find out whether a CONS write has made room.
    if (started && rst_n && !after_reset) begin
      for (int world = 0; world < NUM_WORLDS; world++) begin
        if (dut.drop_full[world]) begin
          assert (last_held[world]);
          assert (((last_prod[world] + 1'b1 ^ last_cons[world]) & size_mask[world]) == '0);
        end
      end
    end
    if (PART == 1 && started && rst_n) begin
      // The marked record is written once, or held, or lost with OVERFLOW
      // set, or dropped quietly after its world was disabled
      assert (!(marked_beat && marked_written));
      if (marked_taken && !marked_written && !marked_flagged && !marked_excused) begin
        assert (marked_held || marked_buffered || fq.overflow_set[marked_world]);
      end
    end
  end
endmodule
