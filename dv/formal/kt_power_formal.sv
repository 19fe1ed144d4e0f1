// Formal harness of kt_power: the Q-Channel handshake and the closed ports
module kt_power_formal
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic qreqn,
    input logic [NUM_PORTS-1:0] client_request,
    input logic apb_psel,
    input logic apb_penable,
    input logic ring_in_req,
    input logic ring_out_ack,
    input logic [GATED_UNITS-1:0] gated_idle,
    input logic [GATED_UNITS-1:0] gated_wake,
    input logic ctx_idle,
    input logic inv_idle,
    input logic [GATED_UNITS-1:0] clock_gate,
    input logic accept_enable
);
  // A change of QREQn first sampled at edge n is answered at edge n + 3, so
  // the interface stays in REQUEST, EXIT or CONTINUE for exactly four cycles
  localparam int ANSWER_CYCLES = 4;

  kt_power_if power ();

  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic ports_open;
  logic apb_select;
  logic apb_enable;
  logic apb_ready_open;
  logic [GATED_UNITS-1:0] gated_clk;

  assign power.clock_gate = clock_gate;
  assign power.accept_enable = accept_enable;

  kt_power dut (
      .clk(clk),
      .rst_n(rst_n),
      .power(power),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .qactive(qactive),
      .client_request(client_request),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .ring_in_req(ring_in_req),
      .ring_out_ack(ring_out_ack),
      .ports_open(ports_open),
      .apb_select(apb_select),
      .apb_enable(apb_enable),
      .apb_ready_open(apb_ready_open),
      .gated_idle(gated_idle),
      .gated_wake(gated_wake),
      .ctx_idle(ctx_idle),
      .inv_idle(inv_idle),
      .gated_clk(gated_clk)
  );

  // Quiescence as the specification lists it. The ring levels count as
  // sampled two edges before the answering edge.
  logic arriving;
  logic busy;
  logic quiet;
  logic [1:0] ring_seen = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) ring_seen <= '0;
    else ring_seen <= {ring_seen[0], ring_in_req || ring_out_ack};
  end

  assign arriving = |client_request || apb_psel || ring_in_req || ring_out_ack;
  assign busy = !(&gated_idle && ctx_idle && inv_idle);
  assign quiet = accept_enable && !busy && !(|client_request || apb_psel || ring_seen[1]);

  // Interface state of the previous cycle
  logic started = 1'b0;
  logic last_reset;
  logic last_qreqn;
  logic last_qacceptn;
  logic last_qdeny;
  logic last_quiet;
  logic last_select;
  logic last_enable;
  logic last_waiting;
  logic [2:0] wait_cycles;

  // The controller has moved QREQn and waits for the answer. An asynchronous
  // controller may move QREQn again in the cycle in which the answer shows,
  // so a new wait can follow an answer without a cycle between them.
  logic waiting;
  logic same_state;
  logic answer;

  assign waiting = rst_n && (qreqn ? !qacceptn || qdeny : qacceptn && !qdeny);
  assign same_state = qreqn == last_qreqn && qacceptn == last_qacceptn && qdeny == last_qdeny;
  assign answer = last_waiting && (qacceptn != last_qacceptn || qdeny != last_qdeny);

  always_ff @(posedge clk) begin
    started <= 1'b1;
    last_reset <= !rst_n;
    last_qreqn <= qreqn;
    last_qacceptn <= qacceptn;
    last_qdeny <= qdeny;
    last_quiet <= quiet;
    last_select <= apb_select;
    last_enable <= apb_enable;
    last_waiting <= waiting;
    if (!waiting) wait_cycles <= '0;
    else if (!same_state || !last_waiting) wait_cycles <= 3'd1;
    else if (wait_cycles != 3'd7) wait_cycles <= wait_cycles + 1'b1;
  end

  // Environment: the controller moves QREQn only in the states that allow it,
  // as it saw them in the previous cycle or sees them now, and PENABLE comes
  // only with PSEL
  always_comb begin
    if (!started) assume (!rst_n);
    if (apb_penable) assume (apb_psel);
  end

  always_ff @(posedge clk) begin
    if (started) begin
      if (last_qreqn && !qreqn) assume (last_qacceptn && !last_qdeny || qacceptn && !qdeny);
      if (!last_qreqn && qreqn) assume (!last_qacceptn || last_qdeny || !qacceptn || qdeny);
    end
  end

  // Reset
  always_comb begin
    if (!rst_n) reset_outputs : assert (qacceptn && !qdeny && !qactive);
  end

  // Handshake and ports
  logic moved;

  assign moved = started && !last_reset && rst_n;

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      one_acknowledge : assert (!(!qacceptn && qdeny));
      answer_in_time : assert (wait_cycles <= 3'(ANSWER_CYCLES));
      if (!qacceptn) begin
        stopped_closed : assert (!ports_open && !apb_select && !apb_enable && !apb_ready_open);
      end
      if (arriving || busy) active_when_busy : assert (qactive);
      apb_same_completion :
      assert ((apb_psel && apb_penable && apb_ready_open) == (apb_select && apb_enable));
    end
    if (moved) begin
      one_change : assert (!(last_qacceptn != qacceptn && last_qdeny != qdeny));
      if (last_qacceptn && !qacceptn) begin
        accept_from_request : assert (!last_qreqn && !last_qdeny && last_quiet);
      end
      if (!last_qacceptn && qacceptn) exit_from_release : assert (last_qreqn);
      if (!last_qdeny && qdeny) deny_from_request : assert (!last_qreqn && last_qacceptn);
      if (last_qdeny && !qdeny) continue_from_release : assert (last_qreqn);
      if (answer) answer_at_third_edge : assert (wait_cycles == 3'(ANSWER_CYCLES));
      if (apb_enable) apb_setup_first : assert (last_select && !last_enable);
    end
  end
endmodule
