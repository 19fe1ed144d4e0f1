// Bound checker for the Q-Channel and the clock gates
module kt_power_sva
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic qreqn,
    input logic qreqn_sync,
    input logic qacceptn,
    input logic qdeny,
    input logic qactive,
    input logic accept_enable,
    input logic instance_idle,
    input logic arriving,
    input logic waking,
    input logic ports_open,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_select,
    input logic apb_enable,
    input logic apb_ready_open,
    input logic [GATED_UNITS-1:0] clock_gate,
    input logic [GATED_UNITS-1:0] gated_idle,
    input logic [GATED_UNITS-1:0] gated_wake,
    input logic [GATED_UNITS-1:0] gate_open
);
  // Reset
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |-> qacceptn && !qdeny && !qactive);

  // Handshake, component side
  a_one_acknowledge :
  assert property (@(posedge clk) disable iff (!rst_n) !(!qacceptn && qdeny));

  a_one_change :
  assert property (@(posedge clk) disable iff (!rst_n) !($past(
      qacceptn
  ) != qacceptn && $past(
      qdeny
  ) != qdeny));

  a_accept_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qacceptn) |-> $past(!qreqn_sync));

  a_exit_on_release :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qacceptn) |-> $past(qreqn_sync));

  a_deny_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> $past(!qreqn_sync));

  a_continue_on_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qdeny) |-> $past(qreqn_sync));

  // Handshake, controller side, against the answer it saw when it moved QREQn
  a_request_from_run :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qreqn) |-> qacceptn && !qdeny);

  a_release_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qreqn) |-> !qacceptn || qdeny);

  // Quiescence
  a_accept_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qacceptn
  ) |-> $past(
      accept_enable && instance_idle && !arriving
  ));

  // ring_out_ack is not masked while stopped, so this also relies on a
  // neighbour that raises ack only in answer to our req
  a_stopped_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !qacceptn |-> instance_idle);

  a_stopped_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !qacceptn |-> !ports_open && !apb_select && !apb_enable && !apb_ready_open);

  a_stopped_active :
  assert property (@(posedge clk) disable iff (!rst_n) !qacceptn && waking |-> qactive);

  // Handshake against the interface state
  localparam int ANSWER_CYCLES = 4;

  // An asynchronous controller may move QREQn in the cycle in which the
  // answer shows, so one wait can follow another without a cycle between
  logic waiting;
  logic [2:0] last_state;
  logic last_waiting;
  logic [2:0] wait_cycles;

  assign waiting = rst_n && (qreqn ? !qacceptn || qdeny : qacceptn && !qdeny);

  always_ff @(posedge clk) begin
    last_state   <= {qreqn, qacceptn, qdeny};
    last_waiting <= waiting;
    if (!waiting) wait_cycles <= '0;
    else if (!last_waiting || last_state != {qreqn, qacceptn, qdeny}) wait_cycles <= 3'd1;
    else if (wait_cycles != 3'd7) wait_cycles <= wait_cycles + 1'b1;
  end

  a_accept_from_request :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qacceptn) |-> $past(!qreqn && !qdeny));

  a_exit_from_release :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qacceptn) |-> $past(qreqn));

  a_deny_from_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> $past(!qreqn && qacceptn));

  a_continue_from_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qdeny) |-> $past(qreqn));

  a_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= 3'(ANSWER_CYCLES));

  a_answer_at_third_edge :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      waiting
  ) && ($changed(
      qacceptn
  ) || $changed(
      qdeny
  )) |-> wait_cycles == 3'(ANSWER_CYCLES));

  a_active_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) waking || !instance_idle |-> qactive);

  // APB seen by the register file
  a_apb_same_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_psel && apb_penable && apb_ready_open) == (apb_select && apb_enable));

  a_apb_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) apb_enable |-> $past(
      apb_select && !apb_enable
  ));

  // Cycles with each clock stopped, reported at the end of a run
  int unsigned stopped_cycles[GATED_UNITS];

  always @(posedge clk) begin
    for (int unit = 0; unit < GATED_UNITS; unit++) begin
      if (rst_n && !gate_open[unit]) stopped_cycles[unit]++;
    end
  end

  final begin
    for (int unit = 0; unit < GATED_UNITS; unit++) begin
      $display("INFO kt_power: unit %0d clock stopped in %0d cycles", unit, stopped_cycles[unit]);
    end
  end

  // The latched enable gates the edge that ends this cycle
  for (genvar unit = 0; unit < GATED_UNITS; unit++) begin : g_unit
    a_clock_on_request :
    assert property (@(posedge clk) disable iff (!rst_n) gated_wake[unit] |-> gate_open[unit])
    else $error("kt_power: gated unit %0d missed the edge of an arriving request", unit);

    a_clock_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n) !gated_idle[unit] |-> gate_open[unit])
    else $error("kt_power: gated unit %0d stopped while busy", unit);

    a_clock_ungated :
    assert property (@(posedge clk) !clock_gate[unit] || !rst_n |-> gate_open[unit])
    else $error("kt_power: unit %0d stopped with its gate bit clear", unit);
  end
  // Cover points
  c_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(qacceptn));

  c_denied_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) && !instance_idle);

  c_wake_while_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) !qacceptn && qactive);

  for (genvar unit = 0; unit < GATED_UNITS; unit++) begin : g_gate_cover
    c_clock_stopped :
    cover property (@(posedge clk) disable iff (!rst_n) clock_gate[unit] && !gate_open[unit]);
  end
endmodule
