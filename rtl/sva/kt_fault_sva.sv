// Bound checker for kt_fault
module kt_fault_sva
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [T_ID_WIDTH-1:0] aw_id,
    input logic [PA_WIDTH-1:0] aw_addr,
    input logic [7:0] aw_len,
    input logic [2:0] aw_size,
    input logic [1:0] aw_burst,
    input logic [3:0] aw_cache,
    input logic [2:0] aw_prot,
    input logic aw_valid,
    input logic aw_ready,
    input logic [T_DATA_WIDTH-1:0] w_data,
    input logic [T_STRB_WIDTH-1:0] w_strb,
    input logic w_last,
    input logic w_valid,
    input logic w_ready,
    input logic [T_ID_WIDTH-1:0] b_id,
    input logic [1:0] b_resp,
    input logic b_valid,
    input logic b_ready,
    input logic [NUM_WORLDS-1:0][15:0] prod,
    input logic [NUM_WORLDS-1:0][15:0] prod_read,
    input logic [NUM_WORLDS-1:0][15:0] cons,
    input logic [NUM_WORLDS-1:0][15:0] size_mask,
    input logic [NUM_WORLDS-1:0] overflow_set,
    input logic [NUM_WORLDS-1:0] enabled,
    input logic [NUM_PORTS:0] take,
    input logic [NUM_PORTS:0] buffer_ready,
    input fault_rec_t arrive_record[NUM_PORTS+1],
    input logic [NUM_WORLDS-1:0] held,
    input logic [NUM_WORLDS-1:0] full_seen,
    input logic [NUM_WORLDS-1:0] drop_full,
    input logic [NUM_WORLDS-1:0] writing,
    input logic grant_valid,
    input logic grant_world,
    input logic issue_valid,
    input logic issue_world,
    input logic irq_secure,
    input logic irq_normal,
    input logic idle
);
  localparam int BEATS = FAULT_RECORD_BYTES / T_STRB_WIDTH;
  localparam int MAX_OUTSTANDING = NUM_WORLDS;
  localparam int IDS = 1 << T_ID_WIDTH;
  localparam int RECORD_SHIFT = $clog2(FAULT_RECORD_BYTES);
  localparam logic [7:0] BURST_LENGTH = 8'(BEATS - 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(T_STRB_WIDTH));

  logic aw_done;
  logic w_done;
  logic b_done;

  assign aw_done = aw_valid && aw_ready;
  assign w_done  = w_valid && w_ready;
  assign b_done  = b_valid && b_ready;

  // Fixed AW fields of a record write
  logic aw_fields_fixed;

  assign aw_fields_fixed = aw_len == BURST_LENGTH && aw_size == BEAT_SIZE && aw_burst == 2'b01 &&
      aw_cache == 4'b0011 && aw_prot[0] && !aw_prot[2] && aw_addr[RECORD_SHIFT-1:0] == '0;

  // Burst bookkeeping. Bursts count AW handshakes and W bursts separately,
  // and a write is complete once both have been seen.
  int beat;
  int aw_count;
  int w_burst_count;
  int b_count;
  logic [IDS-1:0] outstanding;
  int outstanding_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= 0;
      aw_count <= 0;
      w_burst_count <= 0;
      b_count <= 0;
      outstanding <= '0;
    end else begin
      if (w_done) beat <= w_last ? 0 : beat + 1;
      if (aw_done) aw_count <= aw_count + 1;
      if (w_done && w_last) w_burst_count <= w_burst_count + 1;
      if (b_done) begin
        b_count <= b_count + 1;
        outstanding[b_id] <= 1'b0;
      end
      if (aw_done) outstanding[aw_id] <= 1'b1;
    end
  end

  always_comb begin
    outstanding_count = 0;
    for (int id = 0; id < IDS; id++) outstanding_count += int'(outstanding[id]);
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !aw_valid && !w_valid && !b_ready && !irq_secure &&
      !irq_normal);

  // AW and W handshakes
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw_ready |=> aw_valid && $stable(
      {aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_cache, aw_prot}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      {w_data, w_strb, w_last}
  ));

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_fields_fixed);

  a_full_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_strb == '1);

  a_last_on_fourth_beat :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_last == (beat == BEATS - 1));

  a_one_burst_per_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_count - w_burst_count <= 1 && w_burst_count - aw_count <= 1);

  // Outstanding writes
  a_one_write_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) aw_done |-> !outstanding[aw_id]);

  a_id_is_world :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> aw_id == T_ID_WIDTH'(aw_prot[1]));

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_count <= MAX_OUTSTANDING);

  a_b_has_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid |-> outstanding[b_id] && aw_count > b_count && w_burst_count > b_count);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !aw_valid && !w_valid && outstanding == '0);

  // PROD moves only in the cycle after an OKAY response of its world, by one,
  // and never into a full queue
  for (genvar world = 0; world < NUM_WORLDS; world++) begin : g_world
    logic okay;
    logic okay_before;
    logic running_before;
    logic held_before;
    logic [15:0] prod_before;
    logic [15:0] read_before;
    logic [15:0] mask_before;
    logic [15:0] cons_before;

    assign okay = b_done && b_id == T_ID_WIDTH'(world) && b_resp == RESP_OKAY;

    always_ff @(posedge clk) begin
      okay_before <= okay;
      running_before <= rst_n;
      held_before <= held[world];
      prod_before <= prod[world];
      read_before <= prod_read[world];
      mask_before <= size_mask[world];
      cons_before <= cons[world];
    end

    a_prod_after_okay :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_before && prod[world] != prod_before |-> okay_before);

    a_prod_once_per_okay :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_before && size_mask[world] == mask_before |->
        prod_read[world] == ((read_before + 16'(okay_before)) & size_mask[world]));

    a_prod_below_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        (prod_read[world] & ~size_mask[world]) == '0);

    a_prod_not_past_cons :
    assert property (@(posedge clk) disable iff (!rst_n)
        okay |-> ((prod_read[world] + 1'b1 ^ cons[world]) & size_mask[world]) != '0);

    // The full flag is registered and a record that sees it waits a cycle, so
    // a drop as full needs a record that already sat in its slot in the
    // previous cycle, with the queue full by that cycle's indexes
    a_full_drop_when_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_before && drop_full[world] |-> held_before &&
        ((read_before + 1'b1 ^ cons_before) & mask_before) == '0);

    a_full_seen_held :
    assert property (@(posedge clk) disable iff (!rst_n) full_seen[world] |-> held[world]);

    // A record that saw the queue full is written after all
    c_full_then_written :
    cover property (@(posedge clk) disable iff (!rst_n)
        full_seen[world] && issue_valid && issue_world == 1'(world));

    // A record leaves its world slot by a write, or dropped with OVERFLOW, or
    // dropped quietly while its world is disabled, and a new one never lands
    // on a held or writing slot
    a_slot_drop_flagged :
    assert property (@(posedge clk) disable iff (!rst_n)
        held[world] && enabled[world] && !(issue_valid && issue_world == 1'(world)) |=>
        held[world] || overflow_set[world]);

    a_slot_not_overwritten :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_valid && grant_world == 1'(world) |-> !held[world] && !writing[world]);
  end

  // A record that finds its buffer full is lost with OVERFLOW of its world
  logic [NUM_PORTS:0] arrive_world;

  always_comb begin
    for (int source = 0; source <= NUM_PORTS; source++) begin
      arrive_world[source] = arrive_record[source].world;
    end
  end

  for (genvar source = 0; source <= NUM_PORTS; source++) begin : g_source
    a_buffer_drop_flagged :
    assert property (@(posedge clk) disable iff (!rst_n)
        take[source] && !buffer_ready[source] |=> overflow_set[$past(
        arrive_world[source]
    )]);
  end
  // Cover points
  c_record_error :
  cover property (@(posedge clk) disable iff (!rst_n) b_done && b_resp != 2'b00);

  c_both_worlds_writing :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_done && aw_prot[1] ##[1:40] aw_done && !aw_prot[1]);

  c_queue_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      prod[0]
  ) != '0 && prod[0] == '0 || $past(
      prod[1]
  ) != '0 && prod[1] == '0);

  c_both_interrupts :
  cover property (@(posedge clk) disable iff (!rst_n) irq_secure && irq_normal);
endmodule
