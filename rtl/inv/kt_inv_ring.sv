// Shootdown ring node of kt_inv. Arrivals are acted on in arrival order and
// forwarded through a two-slot buffer, and own messages return into an origin
// table that frees INVs, completes syncs and resends after a neighbour reset.
// A local message enters only an empty buffer, and a node that has waited too
// long marks what it forwards so that the others hold their new messages.
module kt_inv_ring
  import kt_pkg::*;
#(
    parameter int RING_SETTLE = 15
) (
    input logic clk,
    input logic rst_n,
    input logic [NODE_WIDTH-1:0] node_id,
    input logic ring_in_open,
    input logic ring_in_req,
    output logic ring_in_ack,
    input logic [RING_DATA_WIDTH-1:0] ring_in_data,
    output logic ring_out_req,
    input logic ring_out_ack,
    output logic [RING_DATA_WIDTH-1:0] ring_out_data,
    kt_ring_if.node ring
);
  localparam int SLOTS = 2;
  localparam int COUNT_WIDTH = $clog2(SLOTS + 1);
  localparam int TICKET_WIDTH = ring.DRAIN_COUNT_WIDTH;
  localparam int ENTRIES = 4;

  typedef struct packed {
    ring_msg_t msg;
    logic hold;
    logic [TICKET_WIDTH-1:0] ticket;
  } slot_t;

  function automatic ring_msg_t make_message(ring_type_e kind, logic [NODE_WIDTH-1:0] origin,
                                             logic [RING_SEQ_WIDTH-1:0] seq, inv_cmd_t cmd);
    make_message = '0;
    make_message.msg_type = kind;
    make_message.origin = origin;
    make_message.seq = seq;
    if (kind == RING_INV) begin
      make_message.op = cmd.op;
      make_message.world = cmd.world;
      make_message.sid = cmd.sid;
      make_message.asid = cmd.asid;
      make_message.vmid = cmd.vmid;
      make_message.vpn = cmd.vpn;
    end
  endfunction

  // Settle time after reset. Both links ignore the neighbours for
  // RING_SETTLE cycles, so that a handshake that the reset cut short has shown
  // its last edge at both ends before we act on a sample. The integrator sizes
  // it for the slower neighbour clock.
  logic [RING_SETTLE_WIDTH-1:0] settle_count_q;
  logic settled;

  assign settled = settle_count_q == RING_SETTLE_WIDTH'(RING_SETTLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (!settled) begin
      settle_count_q <= settle_count_q + 1'b1;
    end
  end

  // Link halves
  logic arrival_valid;
  ring_msg_t arrival;
  logic arrival_take;
  logic in_at_rest;
  logic out_load;
  logic out_ready;
  logic out_at_rest;
  slot_t [SLOTS-1:0] slots_q;

  kt_inv_ring_rx u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .settled(settled),
      .open(ring_in_open),
      .ring_in_req(ring_in_req),
      .ring_in_ack(ring_in_ack),
      .ring_in_data(ring_in_data),
      .arrival_valid(arrival_valid),
      .arrival(arrival),
      .arrival_take(arrival_take),
      .at_rest(in_at_rest)
  );

  kt_inv_ring_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .settled(settled),
      .load_valid(out_load),
      .load_data(slots_q[0].msg),
      .load_ready(out_ready),
      .ring_out_req(ring_out_req),
      .ring_out_ack(ring_out_ack),
      .ring_out_data(ring_out_data),
      .at_rest(out_at_rest)
  );

  // Arrival decode
  logic [COUNT_WIDTH-1:0] count_q;
  logic slot_free;
  logic both_free;
  logic arrival_own;
  logic arrival_reset;
  logic arrival_command;
  logic arrival_sync;

  assign slot_free = count_q < COUNT_WIDTH'(SLOTS);
  assign both_free = count_q == '0;
  assign arrival_own = arrival.origin == node_id;
  assign arrival_reset = !arrival_own && arrival.msg_type == RING_RESET;
  assign arrival_command = !arrival_own && arrival.msg_type != RING_RESET;
  assign arrival_sync = arrival.msg_type == RING_SYNC;

  // Local messages waiting. The offer of kt_inv is seen through a register
  // here, so that take_valid never depends on send_valid.
  logic reset_send_q;
  logic fence_q;
  logic send_valid_q;
  logic table_full;
  logic table_empty;
  logic resend_valid;
  logic local_first;

  // A new command or flush message waits while the node yields and is not
  // hungry. hold_new_q is a flop, so turns add one input to the decision.
  logic command_waiting;
  logic hold_new_q;

  assign command_waiting = send_valid_q && !fence_q && !table_full;
  assign local_first = both_free &&
      (reset_send_q || resend_valid || (command_waiting && !hold_new_q));

  // Arrivals. An own message never enters the buffer, so it needs no slot.
  logic handover;

  assign ring.take_valid = arrival_valid && arrival_command && slot_free && !local_first;
  assign handover = ring.take_valid && ring.take_ready;

  always_comb begin
    ring.take_cmd = '0;
    ring.take_cmd.op = arrival_sync ? CMD_SYNC : arrival.op;
    if (!arrival_sync) begin
      ring.take_cmd.world = arrival.world;
      ring.take_cmd.vmid  = arrival.vmid;
      ring.take_cmd.asid  = arrival.asid;
      ring.take_cmd.vpn   = arrival.vpn;
      ring.take_cmd.sid   = arrival.sid;
    end
  end

  assign arrival_take = arrival_valid && !local_first &&
      (arrival_own || (arrival_reset && slot_free) || handover);

  logic take_reset;
  logic take_own;

  assign take_reset = arrival_take && arrival_reset;
  assign take_own   = arrival_take && arrival_own;

  // Local messages in priority order
  logic send_reset;
  logic send_again;
  logic send_new;
  logic local_free;

  assign local_free = both_free && !arrival_take;
  assign send_reset = local_free && reset_send_q && settled;
  assign send_again = local_free && !reset_send_q && resend_valid;
  assign ring.send_ready = local_free && !reset_send_q && !resend_valid && !fence_q &&
      !table_full && !hold_new_q;
  assign send_new = ring.send_valid && ring.send_ready;

  // Drains started, one for each SYNC handed over or sent
  logic [TICKET_WIDTH-1:0] started_q;
  logic [TICKET_WIDTH-1:0] ticket;

  assign ticket = started_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= '0;
    end else if ((handover && arrival_sync) || (send_new && ring.send_cmd.op == CMD_SYNC)) begin
      started_q <= ticket;
    end
  end

  // Origin table
  logic [RING_SEQ_WIDTH-1:0] add_seq;
  logic resend_sync;
  logic [RING_SEQ_WIDTH-1:0] resend_seq;
  inv_cmd_t resend_cmd;
  logic return_valid;

  // Own INVs and SYNCs are dropped during the fence, because their numbers
  // may match the new messages of the counter that restarted at zero
  assign return_valid = take_own && !fence_q && arrival.msg_type != RING_RESET;

  kt_inv_ring_table #(
      .ENTRIES(ENTRIES),
      .TICKET_WIDTH(TICKET_WIDTH)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .add_valid(send_new),
      .add_cmd(ring.send_cmd),
      .add_ticket(ticket),
      .add_seq(add_seq),
      .return_valid(return_valid),
      .return_sync(arrival_sync),
      .return_seq(arrival.seq),
      .resend_all(take_reset),
      .resend_valid(resend_valid),
      .resend_sync(resend_sync),
      .resend_seq(resend_seq),
      .resend_cmd(resend_cmd),
      .resend_take(send_again),
      .drain_done_count(ring.drain_done_count),
      .sync_done(ring.sync_done),
      .full(table_full),
      .empty(table_empty)
  );

  // RESET generation. It steps once as each reset ends and, like the
  // receiver's last phase, is not reset. Only an own RESET of the current
  // generation ends the fence, because one sent before an earlier reset can
  // return while a newer fence is up. Any power-on value is safe, as no own
  // RESET exists then. The RESET leaves only once settled, after the step.
  logic in_reset_q;
  logic [RING_SEQ_WIDTH-1:0] generation_q;

  always_ff @(posedge clk) begin
    in_reset_q <= !rst_n;
    if (in_reset_q && rst_n) begin
      generation_q <= generation_q + 1'b1;
    end
  end

  // Fence and RESET
  logic own_reset_back;

  assign own_reset_back = take_own && arrival.msg_type == RING_RESET && fence_q &&
      arrival.seq == generation_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_q <= 1'b1;
      reset_send_q <= 1'b1;
      send_valid_q <= 1'b0;
      ring.ring_reset <= 1'b0;
    end else begin
      send_valid_q <= ring.send_valid;
      ring.ring_reset <= take_reset;
      if (own_reset_back) begin
        fence_q <= 1'b0;
        reset_send_q <= 1'b0;
      end else if (take_reset && fence_q) begin
        reset_send_q <= 1'b1;
      end else if (send_reset) begin
        reset_send_q <= 1'b0;
      end
    end
  end

  // Turns. While a command waits, the node counts the messages it takes into
  // its buffer. Once it has counted TURN_WAIT and yields to nobody it is
  // hungry and sets its own turn bit in every message it forwards. A taken
  // message with another node's bit makes us yield to that node until a
  // message of that origin or any RESET passes. A RESET clears the yields
  // before its own bits are applied.
  localparam int TURN_WAIT = 4;
  localparam int WAIT_WIDTH = $clog2(TURN_WAIT + 1);

  logic [RING_NODES-1:0] own_bit;
  logic local_enter;
  logic [RING_NODES-1:0] yield_q;
  logic [RING_NODES-1:0] yield_next;
  logic [WAIT_WIDTH-1:0] wait_count_q;
  logic [WAIT_WIDTH-1:0] wait_count_next;
  logic hungry_q;
  logic hungry_next;

  assign own_bit = RING_NODES'(1) << node_id;
  assign local_enter = send_reset || send_again || send_new;

  always_comb begin
    yield_next = yield_q;
    if (arrival_take) begin
      if (arrival.msg_type == RING_RESET) begin
        yield_next = '0;
      end else begin
        yield_next[arrival.origin] = 1'b0;
      end
      yield_next = yield_next | (arrival.turn & ~own_bit);
    end

    wait_count_next = wait_count_q;
    if (local_enter) begin
      wait_count_next = '0;
    end else if (arrival_take && !arrival_own && command_waiting &&
                 wait_count_q != WAIT_WIDTH'(TURN_WAIT)) begin
      wait_count_next = wait_count_q + 1'b1;
    end

    hungry_next = !local_enter && (hungry_q ||
        (command_waiting && wait_count_next == WAIT_WIDTH'(TURN_WAIT) && yield_next == '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      yield_q <= '0;
      wait_count_q <= '0;
      hungry_q <= 1'b0;
      hold_new_q <= 1'b0;
    end else begin
      yield_q <= yield_next;
      wait_count_q <= wait_count_next;
      hungry_q <= hungry_next;
      hold_new_q <= yield_next != '0 && !hungry_next;
    end
  end

  // Forwarding buffer
  logic  push;
  slot_t push_slot;
  logic  pop;

  assign pop = count_q != '0 && !slots_q[0].hold && out_ready;
  assign out_load = pop;
  assign push = (arrival_take && (arrival_reset || arrival_command)) || send_reset ||
      send_again || send_new;

  always_comb begin
    push_slot = '{msg: arrival, hold: 1'b0, ticket: ticket};
    if (arrival_take) begin
      push_slot.hold = arrival_command && arrival_sync;
      if (hungry_q) push_slot.msg.turn = arrival.turn | own_bit;
    end else if (send_reset) begin
      push_slot.msg = make_message(RING_RESET, node_id, generation_q, '0);
    end else if (send_again) begin
      push_slot.msg =
          make_message(resend_sync ? RING_SYNC : RING_INV, node_id, resend_seq, resend_cmd);
    end else begin
      push_slot.msg = make_message(ring.send_cmd.op == CMD_SYNC ? RING_SYNC : RING_INV, node_id,
                                   add_seq, ring.send_cmd);
    end
  end

  slot_t [SLOTS-1:0] slots_next;
  logic [COUNT_WIDTH-1:0] count_next;
  logic [TICKET_WIDTH-1:0] drain_distance;

  always_comb begin
    slots_next = slots_q;
    count_next = count_q;

    // A held SYNC goes on once the drain it started has ended
    for (int i = 0; i < SLOTS; i++) begin
      drain_distance = ring.drain_done_count - slots_next[i].ticket;
      if (!drain_distance[TICKET_WIDTH-1]) begin
        slots_next[i].hold = 1'b0;
      end
    end

    if (pop) begin
      slots_next[0] = slots_next[1];
      count_next = count_next - 1'b1;
    end

    if (push) begin
      slots_next[count_next[0]] = push_slot;
      count_next = count_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      slots_q <= '0;
    end else begin
      count_q <= count_next;
      slots_q <= slots_next;
    end
  end

  assign ring.idle = settled && both_free && table_empty && !reset_send_q && !resend_valid &&
      in_at_rest && out_at_rest;
endmodule
