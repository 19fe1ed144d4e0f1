// Q-Channel and unit clock gates. The Q-Channel accepts quiescence only when
// every unit is idle and nothing is arriving at a port, and from then until it
// has raised QACCEPTn again the top holds every port closed. The ring levels
// come from other clock domains and reach the decision through one
// synchronizer. Each gated unit has its own clock gate, which runs while the
// unit is busy, in every cycle in which something arrives for it, and for two
// cycles after its last activity. The test_enable input holds every gate open
// for scan and at-speed test.
module kt_power
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kt_power_if.power power,

    // Q-Channel
    input  logic qreqn,
    output logic qacceptn,
    output logic qdeny,
    output logic qactive,

    // Raw requests at the ports
    input logic [NUM_PORTS-1:0] client_request,
    input logic apb_psel,
    input logic apb_penable,
    input logic ring_in_req,
    input logic ring_out_ack,

    // Port masks
    output logic ports_open,
    output logic apb_select,
    output logic apb_enable,
    output logic apb_ready_open,

    // Units
    input logic [GATED_UNITS-1:0] gated_idle,
    input logic [GATED_UNITS-1:0] gated_wake,
    input logic ctx_idle,
    input logic inv_idle,
    output logic [GATED_UNITS-1:0] gated_clk,

    // Test mode
    input logic test_enable
);

  // Flops that settle a cycle or two after the last activity (status pulses,
  // pipeline data) reach their rest values before the clock stops
  localparam int IDLE_TAIL = 2;

  typedef enum logic [2:0] {
    Q_RUN,
    Q_REQUEST,
    Q_STOPPED,
    Q_EXIT,
    Q_DENIED,
    Q_CONTINUE
  } q_state_e;

  // Instance state. The neighbours' levels are sampled once, so that the next
  // state and both answers see the same value at the answering edge.
  logic [1:0] ring_sync;
  logic waking;
  logic arriving;
  logic instance_idle;
  logic accept;

  kt_sync #(
      .WIDTH(2)
  ) u_ring_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d({ring_in_req, ring_out_ack}),
      .q(ring_sync)
  );

  assign waking = |client_request || apb_psel || ring_in_req || ring_out_ack;
  assign arriving = |client_request || apb_psel || ring_sync != '0;
  assign instance_idle = &gated_idle && ctx_idle && inv_idle;
  assign accept = power.accept_enable && instance_idle && !arriving;

  // Q-Channel state
  logic qreqn_sync;
  // Kept in its own binary code, so that every state flop keeps its name and
  // its reset through synthesis
  (* fsm_encoding = "none" *) q_state_e state_q;
  q_state_e state_next;
  logic qacceptn_q;
  logic qdeny_q;

  kt_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(qreqn),
      .q(qreqn_sync)
  );

  always_comb begin
    state_next = state_q;
    case (state_q)
      Q_RUN: if (!qreqn_sync) state_next = Q_REQUEST;
      Q_REQUEST: state_next = accept ? Q_STOPPED : Q_DENIED;
      Q_STOPPED: if (qreqn_sync) state_next = Q_EXIT;
      Q_DENIED: if (qreqn_sync) state_next = Q_CONTINUE;
      default: state_next = Q_RUN;
    endcase
  end

  // QACCEPTn and QDENY come straight from flops, so they cannot glitch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= Q_RUN;
      qacceptn_q <= 1'b1;
      qdeny_q <= 1'b0;
    end else begin
      state_q <= state_next;
      qacceptn_q <= !(state_next == Q_STOPPED || state_next == Q_EXIT);
      qdeny_q <= state_next == Q_DENIED || state_next == Q_CONTINUE;
    end
  end

  assign qacceptn = !rst_n || qacceptn_q;
  assign qdeny = rst_n && qdeny_q;

  // QACTIVE is combinational from the raw inputs because the clock may be off.
  // The unit idle levels arrive late in the cycle, so they meet the rest only
  // at the last gate.
  (* keep *) logic active_early;

  assign active_early = waking || !ctx_idle || !inv_idle;
  assign qactive = rst_n && (active_early || gated_idle != '1);

  // Port masks
  assign ports_open = qacceptn_q;

  // A requester that started while the ports were closed may already be in
  // its access phase when they open. We show the register file a setup phase
  // first and hold PREADY low for that cycle, because it decodes in setup.
  logic apb_setup_q;

  assign apb_select = apb_psel && ports_open;
  assign apb_enable = apb_penable && ports_open && apb_setup_q;
  assign apb_ready_open = ports_open && (apb_setup_q || !apb_penable);

  always_ff @(posedge clk) begin
    if (!rst_n) apb_setup_q <= 1'b0;
    else apb_setup_q <= apb_select && !apb_enable;
  end

  // Clock gates
  logic [GATED_UNITS-1:0] unit_active;
  logic [GATED_UNITS-1:0][IDLE_TAIL-1:0] tail_q;
  logic [GATED_UNITS-1:0] clock_enable;

  assign unit_active = ~gated_idle | gated_wake;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q <= '1;
    end else begin
      for (int unit = 0; unit < GATED_UNITS; unit++) begin
        tail_q[unit] <= {tail_q[unit][IDLE_TAIL-2:0], unit_active[unit]};
      end
    end
  end

  for (genvar unit = 0; unit < GATED_UNITS; unit++) begin : g_gate
    assign clock_enable[unit] = !power.clock_gate[unit] || !rst_n || unit_active[unit] ||
        tail_q[unit] != '0;

    kt_clock_gate u_gate (
        .clk(clk),
        .enable(clock_enable[unit]),
        .test_enable(test_enable),
        .gated_clk(gated_clk[unit])
    );
  end
endmodule
