// Invalidation and sync unit, command side. Register commands wait in one
// queue per bank until the ring node takes them, and world and all commands go
// to a flush slot per bank. One command per cycle is chosen (a flush, an
// arrival from the ring or a local command as the node takes it), and every
// SYNC sent or taken starts a drain on the epoch. Both go through one register
// to the units, so a flush reaches them two cycles after its write.
module kt_inv
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kt_cmd_if.inv cmd,
    kt_ring_if.inv ring,
    kt_inv_if.inv ports[kt_pkg::NUM_PORTS],
    kt_inv_if.inv l2,
    kt_inv_if.inv ptw,
    kt_inv_if.inv ctx,
    output logic idle
);
  localparam int CONSUMERS = NUM_PORTS + 3;
  localparam int COUNT_WIDTH = $clog2(CMDQ_DEPTH + 1);
  localparam int DRAIN_COUNT_WIDTH = 4;

  // Only the fields an opcode uses travel, so the ring carries zeros elsewhere
  function automatic inv_cmd_t used_fields(inv_cmd_t raw);
    used_fields = '0;
    used_fields.op = raw.op;
    used_fields.world = raw.world;
    case (raw.op)
      CMD_INV_S1_ADDR: begin
        used_fields.vpn  = raw.vpn;
        used_fields.asid = raw.asid;
        used_fields.vmid = raw.vmid;
      end
      CMD_INV_S1_ADDR_VMID, CMD_INV_S2_ADDR: begin
        used_fields.vpn  = raw.vpn;
        used_fields.vmid = raw.vmid;
      end
      CMD_INV_ASID: begin
        used_fields.asid = raw.asid;
        used_fields.vmid = raw.vmid;
      end
      CMD_INV_VMID: used_fields.vmid = raw.vmid;
      CMD_INV_STREAM: used_fields.sid = raw.sid;
      default: ;
    endcase
  endfunction

  function automatic logic is_flush(cmd_op_e op);
    return op == CMD_INV_WORLD || op == CMD_INV_ALL;
  endfunction

  // Input register

  logic in_valid_q;
  inv_cmd_t in_cmd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) in_valid_q <= 1'b0;
    else in_valid_q <= cmd.valid;
  end

  always_ff @(posedge clk) begin
    if (cmd.valid) in_cmd_q <= used_fields(cmd.cmd);
  end

  logic flush_now;
  logic [NUM_WORLDS-1:0] push;
  logic [NUM_WORLDS-1:0] flush;

  always_comb begin
    flush_now = in_valid_q && is_flush(in_cmd_q.op);
    for (int bank = 0; bank < NUM_WORLDS; bank++) begin
      push[bank]  = in_valid_q && !is_flush(in_cmd_q.op) && in_cmd_q.world == 1'(bank);
      flush[bank] = flush_now && in_cmd_q.world == 1'(bank);
    end
  end

  // Bank queues and flush slots

  logic [NUM_WORLDS-1:0] head_valid;
  inv_cmd_t [NUM_WORLDS-1:0] head_cmd;
  logic [NUM_WORLDS-1:0] slot_valid;
  inv_cmd_t [NUM_WORLDS-1:0] slot_cmd;
  logic [NUM_WORLDS-1:0][COUNT_WIDTH-1:0] count;
  logic [NUM_WORLDS-1:0] pop;
  logic [NUM_WORLDS-1:0] slot_sent;

  for (genvar bank = 0; bank < NUM_WORLDS; bank++) begin : g_bank
    kt_inv_queue #(
        .BANK(1'(bank))
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push(push[bank]),
        .push_cmd(in_cmd_q),
        .pop(pop[bank]),
        .flush(flush[bank]),
        .flush_all(in_cmd_q.op == CMD_INV_ALL),
        .slot_sent(slot_sent[bank]),
        .head_valid(head_valid[bank]),
        .head_cmd(head_cmd[bank]),
        .slot_valid(slot_valid[bank]),
        .slot_cmd(slot_cmd[bank]),
        .count(count[bank])
    );

    // A command still in the input register already holds its entry
    assign cmd.free[bank] = COUNT_WIDTH'(CMDQ_DEPTH) - count[bank] - COUNT_WIDTH'(push[bank]);
  end

  // Local offer: flush slots, then the queue heads in turn. An offer the node
  // does not take stays the same, so the turn moves only when one is taken.

  logic can_apply;
  logic prefer_q;
  logic queue_bank;
  logic from_slot;
  logic slot_bank;
  logic send_valid;
  logic send_fire;
  inv_cmd_t send_cmd;

  always_comb begin
    can_apply  = rst_n && !flush_now;
    from_slot  = |slot_valid;
    slot_bank  = !slot_valid[0];
    queue_bank = head_valid[prefer_q] ? prefer_q : !prefer_q;
    send_valid = can_apply && (from_slot || (|head_valid));
    send_cmd   = from_slot ? slot_cmd[slot_bank] : head_cmd[queue_bank];
    send_fire  = send_valid && ring.send_ready;
    for (int bank = 0; bank < NUM_WORLDS; bank++) begin
      slot_sent[bank] = send_fire && from_slot && slot_bank == 1'(bank);
      pop[bank] = send_fire && !from_slot && queue_bank == 1'(bank);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) prefer_q <= 1'b0;
    else if (send_valid && !from_slot) prefer_q <= send_fire ? !queue_bank : queue_bank;
  end

  assign ring.send_valid = send_valid;
  assign ring.send_cmd   = send_cmd;
  assign ring.take_ready = can_apply;

  // Apply and drain start. A flush message was applied when it was written, so
  // sending it applies nothing.

  logic take_fire;
  logic apply_next;
  inv_cmd_t apply_cmd_next;
  logic drain_start_next;

  always_comb begin
    take_fire = ring.take_valid && can_apply;
    apply_next = rst_n && (flush_now || (take_fire && ring.take_cmd.op != CMD_SYNC)
        || (send_fire && !from_slot && send_cmd.op != CMD_SYNC));
    if (flush_now) apply_cmd_next = in_cmd_q;
    else if (take_fire) apply_cmd_next = ring.take_cmd;
    else apply_cmd_next = send_cmd;
    drain_start_next = (take_fire && ring.take_cmd.op == CMD_SYNC)
        || (send_fire && send_cmd.op == CMD_SYNC);
  end

  // Broadcast register. The choice above comes late in the cycle, and the
  // units start deep logic on apply, so they get it one cycle later from flops.
  // The drain start takes the same register to stay behind every older apply.
  // The node forwards a taken arrival no earlier than the cycle after it, so
  // the local apply still comes first.

  logic apply_q;
  inv_cmd_t apply_cmd_q;
  logic drain_start_q;
  logic apply;
  inv_cmd_t apply_cmd;
  logic drain_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_q <= 1'b0;
      drain_start_q <= 1'b0;
    end else begin
      apply_q <= apply_next;
      drain_start_q <= drain_start_next;
    end
  end

  always_ff @(posedge clk) begin
    if (apply_next) apply_cmd_q <= apply_cmd_next;
  end

  assign apply = rst_n && apply_q;
  assign apply_cmd = apply_cmd_q;
  assign drain_start = drain_start_q;

  // Epoch

  logic [CONSUMERS-1:0] busy;
  logic [CONSUMERS-1:0][1:0] pending;
  logic epoch;
  logic drains_idle;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign ports[port].apply = apply;
    assign ports[port].cmd = apply_cmd;
    assign ports[port].epoch = epoch;
    assign busy[port] = ports[port].busy;
    assign pending[port] = ports[port].pending;
  end

  assign l2.apply = apply;
  assign l2.cmd = apply_cmd;
  assign l2.epoch = epoch;
  assign busy[NUM_PORTS] = l2.busy;
  assign pending[NUM_PORTS] = l2.pending;

  assign ptw.apply = apply;
  assign ptw.cmd = apply_cmd;
  assign ptw.epoch = epoch;
  assign busy[NUM_PORTS+1] = ptw.busy;
  assign pending[NUM_PORTS+1] = ptw.pending;

  assign ctx.apply = apply;
  assign ctx.cmd = apply_cmd;
  assign ctx.epoch = epoch;
  assign busy[NUM_PORTS+2] = ctx.busy;
  assign pending[NUM_PORTS+2] = ctx.pending;

  kt_inv_drain #(
      .CONSUMERS  (CONSUMERS),
      .COUNT_WIDTH(DRAIN_COUNT_WIDTH)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .start(drain_start),
      .busy(busy),
      .pending(pending),
      .epoch(epoch),
      .done_count(ring.drain_done_count),
      .idle(drains_idle)
  );

  // Status to the registers
  assign cmd.sync_done = ring.sync_done;
  assign cmd.ring_reset = ring.ring_reset;

  assign idle = !in_valid_q && count == '0 && slot_valid == '0 && !apply_q && !drain_start_q &&
      drains_idle && ring.idle;
endmodule
