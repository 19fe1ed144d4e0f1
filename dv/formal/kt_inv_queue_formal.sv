// Formal harness of the command queues and flush slots of kt_inv
module kt_inv_queue_formal
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input inv_cmd_t cmd_in,
    input logic send_ready,
    input logic take_valid,
    input inv_cmd_t take_cmd,
    input logic [NUM_PORTS+2:0] busy,
    input logic [NUM_PORTS+2:0][1:0] pending
);
  localparam int DEPTH = CMDQ_DEPTH;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  function automatic logic is_flush(cmd_op_e op);
    return op == CMD_INV_WORLD || op == CMD_INV_ALL;
  endfunction

  kt_cmd_if cmd ();
  kt_ring_if ring ();
  kt_inv_if ports[NUM_PORTS] ();
  kt_inv_if l2 ();
  kt_inv_if ptw ();
  kt_inv_if ctx ();
  logic idle;

  assign cmd.valid = cmd_valid;
  assign cmd.cmd = cmd_in;
  assign ring.send_ready = send_ready;
  assign ring.take_valid = take_valid;
  assign ring.take_cmd = take_cmd;
  assign ring.sync_done = '0;
  assign ring.ring_reset = 1'b0;
  assign ring.idle = 1'b1;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign ports[port].busy = busy[port];
    assign ports[port].pending = pending[port];
  end
  assign l2.busy = busy[NUM_PORTS];
  assign l2.pending = pending[NUM_PORTS];
  assign ptw.busy = busy[NUM_PORTS+1];
  assign ptw.pending = pending[NUM_PORTS+1];
  assign ctx.busy = busy[NUM_PORTS+2];
  assign ctx.pending = pending[NUM_PORTS+2];

  kt_inv dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .ring(ring),
      .ports(ports),
      .l2(l2),
      .ptw(ptw),
      .ctx(ctx),
      .idle(idle)
  );

  logic send_fire;
  logic take_fire;
  logic send_flush;

  assign send_fire  = ring.send_valid && send_ready;
  assign take_fire  = take_valid && ring.take_ready;
  assign send_flush = is_flush(ring.send_cmd.op);

  // Reference queues and slots
  logic started = 1'b0;
  logic written_valid;
  inv_cmd_t written_cmd;
  logic [NUM_WORLDS-1:0] written_here;
  inv_cmd_t [NUM_WORLDS-1:0][DEPTH-1:0] model_entries;
  logic [NUM_WORLDS-1:0][COUNT_WIDTH-1:0] model_count;
  logic [NUM_WORLDS-1:0] model_slot;
  logic [NUM_WORLDS-1:0] model_slot_all;

  always_ff @(posedge clk) started <= 1'b1;

  kt_inv_queue_ref model (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd(cmd_in),
      .send_fire(send_fire),
      .send_cmd(ring.send_cmd),
      .written_valid(written_valid),
      .written_cmd(written_cmd),
      .written_queued(written_here),
      .entries(model_entries),
      .count(model_count),
      .slot(model_slot),
      .slot_all(model_slot_all)
  );

  // Environment: kt_regs sends known opcodes, INV_ALL from the secure bank
  // only, and a queued command only while the bank shows a free entry. The
  // ring node never takes a local message in the cycle it hands over an
  // arrival.
  always_comb begin
    if (!started) assume (!rst_n);
    if (!rst_n) assume (!cmd_valid);
    if (cmd_valid) begin
      assume (cmd_in.op >= CMD_INV_S1_ADDR && cmd_in.op <= CMD_SYNC);
      assume (!(cmd_in.op == CMD_INV_ALL && cmd_in.world == WORLD_NORMAL));
      if (!is_flush(cmd_in.op)) assume (cmd.free[cmd_in.world] != '0);
    end
    assume (!(send_fire && take_fire));
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      for (int bank = 0; bank < NUM_WORLDS; bank++) begin
        assert (model_count[bank] <= COUNT_WIDTH'(DEPTH));
        assert ((COUNT_WIDTH + 1)'(model_count[bank]) + (COUNT_WIDTH + 1)'(written_here[bank]) <=
                (COUNT_WIDTH + 1)'(DEPTH));
        assert (cmd.free[bank] ==
                COUNT_WIDTH'(DEPTH) - model_count[bank] - COUNT_WIDTH'(written_here[bank]));
        if (send_fire && ring.send_cmd.world == 1'(bank) && !send_flush) begin
          assert (model_count[bank] != '0);
          assert (ring.send_cmd == model_entries[bank][0]);
        end
        if (send_fire && ring.send_cmd.world == 1'(bank) && send_flush) begin
          assert (model_slot[bank]);
          assert (ring.send_cmd.op == (model_slot_all[bank] ? CMD_INV_ALL : CMD_INV_WORLD));
        end
      end

      // The flush slots go first, and work is offered whenever some is held
      if (model_slot != '0 && ring.send_valid) assert (send_flush);
      assert (ring.send_valid == (!(written_valid && is_flush(
          written_cmd.op
      )) && (model_slot != '0 || model_count != '0)));

    end
  end

  // Register and queue contents, which make the properties above inductive. A
  // sync carries nothing but its bank.
  inv_cmd_t [NUM_WORLDS-1:0] sync_cmd;

  always_comb begin
    sync_cmd = '0;
    for (int bank = 0; bank < NUM_WORLDS; bank++) begin
      sync_cmd[bank].op = CMD_SYNC;
      sync_cmd[bank].world = 1'(bank);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert (dut.in_valid_q == written_valid);
      if (written_valid) begin
        assert (dut.in_cmd_q == written_cmd);
        assert (written_cmd.op >= CMD_INV_S1_ADDR && written_cmd.op <= CMD_SYNC);
        if (written_cmd.op == CMD_SYNC) assert (written_cmd == sync_cmd[written_cmd.world]);
      end
    end
  end

  for (genvar bank = 0; bank < NUM_WORLDS; bank++) begin : g_contents
    logic [COUNT_WIDTH-1:0] model_syncs;

    always_comb begin
      model_syncs = '0;
      for (int index = 0; index < DEPTH; index++) begin
        if (COUNT_WIDTH'(index) < model_count[bank] && model_entries[bank][index].op == CMD_SYNC) begin
          model_syncs = model_syncs + 1'b1;
        end
      end
    end

    always_comb begin
      if (started && rst_n) begin
        assert (dut.g_bank[bank].u_queue.count_q == model_count[bank]);
        assert (dut.g_bank[bank].u_queue.syncs_q == model_syncs);
        assert (dut.g_bank[bank].u_queue.slot_valid_q == model_slot[bank]);
        assert (dut.g_bank[bank].u_queue.slot_all_q == model_slot_all[bank]);
        if (model_slot_all[bank]) assert (model_slot[bank]);
        for (int index = 0; index < DEPTH; index++) begin
          if (COUNT_WIDTH'(index) < model_count[bank]) begin
            assert (model_entries[bank][index].world == 1'(bank));
            assert (model_entries[bank][index].op >= CMD_INV_S1_ADDR);
            assert (model_entries[bank][index].op <= CMD_SYNC);
            assert (!is_flush(model_entries[bank][index].op));
            if (model_entries[bank][index].op == CMD_SYNC) begin
              assert (model_entries[bank][index] == sync_cmd[bank]);
            end
            assert (dut.g_bank[bank].u_queue.entries_q[index] == model_entries[bank][index]);
          end
        end
      end
    end
  end
endmodule
