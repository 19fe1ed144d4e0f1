// Testbench model of the command side of kt_inv for one ring node

// The model keeps its state in blocking assignments on the clock edge.
/* verilator lint_off BLKSEQ */
module tb_ring_inv
  import kt_pkg::*;
  import tb_ring_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input int node,
    input logic scoreboard,
    input logic buffer_blocked,
    input logic [RING_DATA_WIDTH-1:0] ring_in_data,
    kt_ring_if.inv ring
);
  localparam int QUEUE_DEPTH = CMDQ_DEPTH;

  typedef struct {
    bit valid;
    inv_cmd_t cmd;
  } flush_slot_t;

  typedef struct {
    int drain;
    int remaining;
  } pending_drain_t;

  // Software side
  inv_cmd_t queue[NUM_WORLDS][$];
  flush_slot_t flush[NUM_WORLDS];
  int next_serial = 0;

  // Offer and handover
  logic send_valid_q;
  inv_cmd_t send_cmd_q;
  int offer_bank;
  bit offer_flush;
  logic apply_q;
  int turn = 0;

  // Drains
  pending_drain_t pending[$];
  logic [3:0] done_count_q;
  int local_drains = 0;

  // A directed test can hold the drains and end them one at a time
  bit hold_drains = 1'b0;
  int release_drains = 0;

  // Counts for directed tests
  int handed_invs = 0;
  int handed_syncs = 0;
  int sent_count = 0;
  int sync_done_count[NUM_WORLDS];
  int ring_reset_count = 0;
  inv_cmd_t sent_cmds[$];
  int offer_wait = 0;
  int offer_wait_max = 0;
  int buffer_wait = 0;
  int buffer_wait_max = 0;
  bit in_reset = 1'b0;

  assign ring.send_valid = send_valid_q;
  assign ring.send_cmd = send_cmd_q;
  assign ring.take_ready = apply_q;
  assign ring.drain_done_count = done_count_q;

  function automatic void clear_waits();
    offer_wait = 0;
    offer_wait_max = 0;
    buffer_wait = 0;
    buffer_wait_max = 0;
  endfunction

  function automatic inv_cmd_t new_command(int bank, cmd_op_e op);
    inv_cmd_t cmd;
    cmd.op = op;
    cmd.world = bank[0];
    cmd.vmid = VMID_WIDTH'(random_next());
    cmd.asid = ASID_WIDTH'(random_next());
    cmd.sid = SID_WIDTH'(random_next());
    cmd.vpn = VPN_WIDTH'(random_next());
    cmd.vpn[SERIAL_WIDTH+:NODE_WIDTH] = NODE_WIDTH'(node);
    cmd.vpn[SERIAL_WIDTH-1:0] = SERIAL_WIDTH'(next_serial);
    next_serial++;
    if (op == CMD_SYNC) begin
      cmd.vmid = '0;
      cmd.asid = '0;
      cmd.sid  = '0;
      cmd.vpn  = '0;
    end
    return cmd;
  endfunction

  // Software writes. A flush shares an unsent flush of its bank, and an all
  // command replaces a waiting world command.
  function automatic void write_command(int bank, cmd_op_e op);
    if (op == CMD_INV_WORLD || op == CMD_INV_ALL) begin
      if (!flush[bank].valid) begin
        flush[bank].valid = 1'b1;
        flush[bank].cmd   = new_command(bank, op);
      end else if (op == CMD_INV_ALL && flush[bank].cmd.op == CMD_INV_WORLD) begin
        flush[bank].cmd.op = CMD_INV_ALL;
      end
    end else if (queue[bank].size() < QUEUE_DEPTH) begin
      queue[bank].push_back(new_command(bank, op));
    end
  endfunction

  function automatic void random_write();
    int bank = random_below(NUM_WORLDS);
    cmd_op_e op;
    if (random_percent(behaviour[node].flush_percent)) begin
      op = random_percent(50) ? CMD_INV_WORLD : CMD_INV_ALL;
    end else if (random_percent(behaviour[node].sync_percent)) begin
      op = CMD_SYNC;
    end else begin
      case (random_below(
          6
      ))
        0: op = CMD_INV_S1_ADDR;
        1: op = CMD_INV_S1_ADDR_VMID;
        2: op = CMD_INV_S2_ADDR;
        3: op = CMD_INV_ASID;
        4: op = CMD_INV_VMID;
        default: op = CMD_INV_STREAM;
      endcase
    end
    write_command(bank, op);
  endfunction

  function automatic int drain_time();
    if (random_percent(behaviour[node].long_drain_percent)) begin
      return random_below(behaviour[node].long_drain + 1);
    end
    return random_below(behaviour[node].drain_max + 1);
  endfunction

  function automatic int begin_drain();
    int drain = scoreboard ? start_drain(node) : local_drains;
    local_drains++;
    pending.push_back('{drain: drain, remaining: drain_time()});
    return drain;
  endfunction

  // Drains end in order, and two that are due together end in one cycle
  function automatic void run_drains();
    for (int i = 0; i < pending.size(); i++) pending[i].remaining--;
    for (int ended = 0; ended < 2; ended++) begin
      if (pending.size() == 0 || (hold_drains ? release_drains == 0 : pending[0].remaining > 0)) begin
        break;
      end
      if (hold_drains) release_drains--;
      if (scoreboard) end_drain(node, pending[0].drain);
      if (scoreboard && ended == 1) cover_event("two drains end together");
      void'(pending.pop_front());
      done_count_q <= done_count_q + 4'(ended + 1);
    end
  endfunction

  // Flush slots first, then the queue heads, taking turns between banks. Like
  // kt_inv, the model keeps an offer up until the node takes it, because a
  // yield of the other nodes ends only when our message passes them.
  function automatic void choose_offer(bit apply);
    send_valid_q <= 1'b0;
    for (int i = 0; i < NUM_WORLDS; i++) begin
      int bank = (turn + i) % NUM_WORLDS;
      if (flush[bank].valid) begin
        send_valid_q <= apply;
        send_cmd_q   <= flush[bank].cmd;
        offer_bank  = bank;
        offer_flush = 1'b1;
        return;
      end
    end
    for (int i = 0; i < NUM_WORLDS; i++) begin
      int bank = (turn + i) % NUM_WORLDS;
      if (queue[bank].size() != 0) begin
        send_valid_q <= apply;
        send_cmd_q   <= queue[bank][0];
        offer_bank  = bank;
        offer_flush = 1'b0;
        return;
      end
    end
  endfunction

  function automatic bit busy();
    bit any = pending.size() != 0;
    for (int bank = 0; bank < NUM_WORLDS; bank++) begin
      any |= flush[bank].valid || queue[bank].size() != 0;
    end
    return any;
  endfunction

  always @(posedge clk) begin
    bit apply;
    bit offered;
    int drain;
    ring_msg_t msg;
    write_t write;
    now = $time / 10;
    if (!rst_n) begin
      if (!in_reset && scoreboard) note_reset(node);
      in_reset = 1'b1;
      for (int bank = 0; bank < NUM_WORLDS; bank++) begin
        queue[bank].delete();
        flush[bank].valid = 1'b0;
      end
      pending.delete();
      send_valid_q <= 1'b0;
      apply_q <= 1'b0;
      done_count_q <= '0;
    end else begin
      in_reset = 1'b0;

      // Events of the cycle that ends at this edge
      offered  = ring.send_valid && !ring.send_ready;
      if (ring.send_valid && !ring.send_ready) begin
        offer_wait++;
        if (offer_wait > offer_wait_max) offer_wait_max = offer_wait;
      end else if (ring.send_valid) begin
        offer_wait = 0;
      end
      if (ring.send_valid && !ring.send_ready && buffer_blocked) begin
        buffer_wait++;
        if (buffer_wait > buffer_wait_max) buffer_wait_max = buffer_wait;
      end else if (ring.send_valid) begin
        buffer_wait = 0;
      end
      if (ring.send_valid && ring.send_ready) begin
        drain = -1;
        if (send_cmd_q.op == CMD_SYNC) drain = begin_drain();
        if (scoreboard) note_send(node, send_cmd_q, drain);
        sent_count++;
        sent_cmds.push_back(send_cmd_q);
        if (offer_flush) flush[offer_bank].valid = 1'b0;
        else void'(queue[offer_bank].pop_front());
        turn = (turn + 1) % NUM_WORLDS;
      end

      if (ring.take_valid && ring.take_ready) begin
        msg   = ring_msg_t'(ring_in_data);
        drain = -1;
        if (ring.take_cmd.op == CMD_SYNC) begin
          drain = begin_drain();
          handed_syncs++;
        end else begin
          handed_invs++;
        end
        if (scoreboard) note_take(node, ring.take_cmd, msg, drain);
      end

      for (int bank = 0; bank < NUM_WORLDS; bank++) begin
        if (ring.sync_done[bank]) begin
          sync_done_count[bank]++;
          if (scoreboard) note_sync_done(node, bank);
        end
      end

      if (ring.ring_reset) begin
        ring_reset_count++;
        if (scoreboard) note_ring_reset(node, ring_msg_t'(ring_in_data));
      end

      // Next cycle
      run_drains();
      if (random_percent(behaviour[node].command_percent)) random_write();
      if (node == NODES) begin
        while (directed_writes.size() != 0) begin
          write = directed_writes.pop_front();
          write_command(write.bank, write.op);
        end
      end
      apply = random_percent(behaviour[node].apply_percent);
      apply_q <= apply;
      choose_offer(apply || offered);
    end
  end
endmodule
