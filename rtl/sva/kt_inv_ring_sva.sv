// Bound checker for kt_inv_ring
module kt_inv_ring_sva
  import kt_pkg::*;
#(
    parameter int RING_SETTLE = 15
) (
    input logic clk,
    input logic rst_n,
    input logic ring_in_ack,
    input logic ring_out_req,
    input logic [RING_DATA_WIDTH-1:0] ring_out_data,
    input logic [NODE_WIDTH-1:0] node_id,
    input logic [RING_SEQ_WIDTH-1:0] generation,
    input logic fence_end,
    input logic settled,
    input logic in_req_sync,
    input logic out_ack_sync,
    input logic arrival_valid,
    input ring_msg_t arrival,
    input logic arrival_own,
    input logic arrival_take,
    input logic in_drop,
    input logic fenced,
    input logic push,
    input logic local_push,
    input logic pop,
    input logic [1:0] buffer_count,
    input logic [2:0] table_count,
    input logic table_add,
    input logic table_resend_all,
    input logic return_valid,
    input logic return_kind_error,
    input logic take_valid,
    input logic take_ready,
    input logic send_valid,
    input logic send_ready,
    input logic [RING_NODES-1:0] yield_to,
    input logic hungry,
    input logic [RING_NODES-1:0] push_turn
);
  localparam int SLOTS = 2;
  localparam int ENTRIES = 4;

  // Outputs in reset
  assert property (@(posedge clk) !rst_n |=> !ring_in_ack && !ring_out_req)
  else $error("ring link outputs high in reset");

  // Sending link
  assert property (@(posedge clk) disable iff (!rst_n) ring_out_req |=> !ring_out_req || $stable(
      ring_out_data
  ))
  else $error("ring_out_data changed while req was high");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ring_out_req
  ) |-> $stable(
      ring_out_data
  ))
  else $error("ring_out_data changed in the cycle before req rose");

  assert property (@(posedge clk) disable iff (!rst_n)
    ring_out_req && !out_ack_sync |=> ring_out_req)
  else $error("ring_out_req fell before ack was seen");

  assert property (@(posedge clk) disable iff (!rst_n)
    !ring_out_req && out_ack_sync |=> !ring_out_req)
  else $error("ring_out_req rose while ack was still high");

  // Receiving link
  assert property (@(posedge clk) disable iff (!rst_n)
    !ring_in_ack && !in_req_sync |=> !ring_in_ack)
  else $error("ring_in_ack rose without a request");

  assert property (@(posedge clk) disable iff (!rst_n) ring_in_ack && in_req_sync |=> ring_in_ack)
  else $error("ring_in_ack fell while req was still high");

  assert property (@(posedge clk) disable iff (!rst_n)
    arrival_take |-> arrival_valid && in_req_sync && !ring_in_ack)
  else $error("message taken with no request pending");

  assert property (@(posedge clk) disable iff (!rst_n) arrival_valid |-> arrival.msg_type != RING_NULL)
  else $error("null passed to the node");

  // Link rules: settle, null first, phase
  initial begin
    assert (RING_SETTLE >= RING_SETTLE_MIN && RING_SETTLE < 2 ** RING_SETTLE_WIDTH)
    else
      $fatal(
          1,
          "RING_SETTLE %0d is outside %0d to %0d",
          RING_SETTLE,
          RING_SETTLE_MIN,
          2 ** RING_SETTLE_WIDTH - 1
      );
  end

  ring_msg_t out_message;
  ring_msg_t out_fields;
  logic out_req_q;
  logic out_rise;
  logic out_first_q;
  logic out_phase_q;

  assign out_message = ring_msg_t'(ring_out_data);
  assign out_rise = ring_out_req && !out_req_q;

  always_comb begin
    out_fields = out_message;
    out_fields.phase = 1'b0;
  end

  always_ff @(posedge clk) begin
    out_req_q <= rst_n && ring_out_req;
    if (!rst_n) begin
      out_first_q <= 1'b1;
    end else if (out_rise) begin
      out_first_q <= 1'b0;
      out_phase_q <= out_message.phase;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    out_rise && out_first_q |-> out_message.msg_type == RING_NULL)
  else $error("first ring_out handshake after reset is not a null");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_rise && !out_first_q |-> out_message.phase != out_phase_q)
  else $error("ring_out phase did not toggle");

  assert property (@(posedge clk) disable iff (!rst_n)
    ring_out_req && out_message.msg_type == RING_NULL |-> out_fields == '0)
  else $error("null with a field other than its phase set");

  assert property (@(posedge clk) disable iff (!rst_n) ring_out_req || ring_in_ack |-> settled)
  else $error("link active before the settle time ended");

  // RESET generation
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_out_req && out_message.msg_type == RING_RESET && out_message.origin == node_id |->
      out_message.seq == generation)
  else $error("own RESET on ring_out with another generation");

  assert property (@(posedge clk) disable iff (!rst_n)
    fence_end |-> arrival.msg_type == RING_RESET && arrival.origin == node_id &&
      arrival.seq == generation)
  else $error("fence ended by a message other than an own RESET of this generation");

  // Forwarding buffer
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count <= 2'(SLOTS))
  else $error("forwarding buffer over capacity");

  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> buffer_count < 2'(SLOTS) && !(arrival_take && arrival_own))
  else $error("push into a full buffer or of an own message");

  assert property (@(posedge clk) disable iff (!rst_n)
    local_push |-> buffer_count == '0 && !arrival_take)
  else $error("local message with a slot taken");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> buffer_count != '0)
  else $error("pop from an empty buffer");

  // Origin table
  assert property (@(posedge clk) disable iff (!rst_n) table_count <= 3'(ENTRIES))
  else $error("more than four unreturned messages");

  assert property (@(posedge clk) disable iff (!rst_n)
    table_add |-> table_count < 3'(ENTRIES) && !table_resend_all)
  else $error("origin table entry added when full or during a resend");

  assert property (@(posedge clk) disable iff (!rst_n) return_valid |-> !return_kind_error)
  else $error("own message returned with a number outstanding under the other kind");

  // Command side
  assert property (@(posedge clk) disable iff (!rst_n)
    !(take_valid && take_ready && send_valid && send_ready))
  else $error("arrival handed over and local message taken in one cycle");

  // kt_inv drops its offer only for the cycle of a flush broadcast, and the
  // flush message takes the place of the commands it retired
  assert property (@(posedge clk) disable iff (!rst_n) send_valid && !send_ready |-> ##[1:2] send_valid)
  else $error("offer to the ring withdrawn without a replacement");

  // Turns
  logic send_fire;
  logic [RING_NODES-1:0] own_bit;

  assign send_fire = send_valid && send_ready;
  assign own_bit   = RING_NODES'(1) << node_id;

  for (genvar j = 0; j < RING_NODES; j++) begin : g_yield
    logic yield_end;

    assign yield_end = arrival_take &&
        (arrival.origin == NODE_WIDTH'(j) || arrival.msg_type == RING_RESET);

    assert property (@(posedge clk) disable iff (!rst_n)
      arrival_take && arrival.turn[j] && node_id != NODE_WIDTH'(j) |=>
        (!send_fire || hungry) until yield_end)
    else $error("new command sent while yielding to node %0d", j);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    push && arrival_take |-> push_turn == (arrival.turn | (hungry ? own_bit : '0)))
  else $error("forwarded turn field is not the arrival's with the own bit of a hungry node");

  assert property (@(posedge clk) disable iff (!rst_n)
    ring_out_req && out_message.origin == node_id && out_message.msg_type != RING_NULL |->
      out_message.turn == '0)
  else $error("own message on ring_out with a turn bit set");

  // Cover points
  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) buffer_count == 2'(SLOTS));

  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) table_count == 3'(ENTRIES));

  c_local_waits_for_ring :
  cover property (@(posedge clk) disable iff (!rst_n) send_valid && !send_ready && push);

  c_resend_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) table_resend_all && table_count != '0);

  c_own_return :
  cover property (@(posedge clk) disable iff (!rst_n) return_valid);

  c_offer_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) in_drop && in_req_sync);

  c_older_reset_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
    arrival_take && arrival_own && arrival.msg_type == RING_RESET && fenced &&
      arrival.seq != generation);

  c_arrival_held :
  cover property (@(posedge clk) disable iff (!rst_n) take_valid && !take_ready);

  c_hungry_marks :
  cover property (@(posedge clk) disable iff (!rst_n) push && arrival_take && hungry);

  c_command_yields :
  cover property (@(posedge clk) disable iff (!rst_n)
    send_valid && !send_ready && yield_to != '0 && !hungry && buffer_count == '0);
endmodule
