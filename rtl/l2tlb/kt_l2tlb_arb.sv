// L2 pipeline arbiter: one operation per cycle, demand lookups ahead of invalidation reads,
// installs and prefetches. Each of those three gets an age limit, after which it goes ahead
// of demand, but never more than two aged grants in a row while a demand lookup waits.
module kt_l2tlb_arb
  import kt_pkg::*;
  import kt_l2tlb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests that can enter this cycle
    input logic [NUM_PORTS-1:0] lookup_valid,
    input logic [NUM_PORTS-1:0] lookup_prefetch,
    input logic install_valid,
    input logic inv_valid,

    // Requests that are waiting, whether or not they can enter
    input logic prefetch_waiting,
    input logic install_waiting,
    input logic inv_waiting,

    output logic [NUM_PORTS-1:0] grant_lookup,
    output logic grant_install,
    output logic grant_inv
);
  logic [PORT_WIDTH-1:0] demand_pointer;
  logic [PORT_WIDTH-1:0] prefetch_pointer;
  logic [AGE_WIDTH-1:0] prefetch_age;
  logic [AGE_WIDTH-1:0] install_age;
  logic [AGE_WIDTH-1:0] inv_age;
  logic [1:0] aged_run;

  logic [NUM_PORTS-1:0] demand;
  logic [NUM_PORTS-1:0] prefetch;
  logic [NUM_PORTS-1:0] demand_pick;
  logic [NUM_PORTS-1:0] prefetch_pick;
  logic prefetch_aged;
  logic install_aged;
  logic inv_aged;
  logic aged_turn;
  logic aged_grant;

  assign demand = lookup_valid & ~lookup_prefetch;
  assign prefetch = lookup_valid & lookup_prefetch;
  assign prefetch_aged = prefetch_age == AGE_WIDTH'(AGE_LIMIT);
  assign install_aged = install_age == AGE_WIDTH'(AGE_LIMIT);
  assign inv_aged = inv_age == AGE_WIDTH'(AGE_LIMIT);
  assign aged_turn = aged_run != 2'(AGED_RUN);

  // Round-robin picks
  function automatic logic [NUM_PORTS-1:0] rotate_pick(logic [NUM_PORTS-1:0] requests,
                                                       logic [PORT_WIDTH-1:0] pointer);
    logic found;
    logic [PORT_WIDTH-1:0] port;
    rotate_pick = '0;
    found = 1'b0;
    for (int step = 0; step < NUM_PORTS; step++) begin
      port = pointer + PORT_WIDTH'(step);
      if (!found && requests[port]) begin
        rotate_pick[port] = 1'b1;
        found = 1'b1;
      end
    end
  endfunction

  assign demand_pick   = rotate_pick(demand, demand_pointer);
  assign prefetch_pick = rotate_pick(prefetch, prefetch_pointer);

  // Priority
  always_comb begin
    grant_lookup = '0;
    grant_install = 1'b0;
    grant_inv = 1'b0;
    aged_grant = 1'b0;
    if (inv_valid && inv_aged && aged_turn) begin
      grant_inv  = 1'b1;
      aged_grant = 1'b1;
    end else if (install_valid && install_aged && aged_turn) begin
      grant_install = 1'b1;
      aged_grant = 1'b1;
    end else if ((|prefetch) && prefetch_aged && aged_turn) begin
      grant_lookup = prefetch_pick;
      aged_grant   = 1'b1;
    end else if (|demand) begin
      grant_lookup = demand_pick;
    end else if (inv_valid) begin
      grant_inv = 1'b1;
    end else if (install_valid) begin
      grant_install = 1'b1;
    end else begin
      grant_lookup = prefetch_pick;
    end
    if (!rst_n) begin
      grant_lookup = '0;
      grant_install = 1'b0;
      grant_inv = 1'b0;
    end
  end

  // Pointers move past the port just served
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      demand_pointer   <= '0;
      prefetch_pointer <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (grant_lookup[port] && demand[port]) demand_pointer <= PORT_WIDTH'(port + 1);
        if (grant_lookup[port] && prefetch[port]) prefetch_pointer <= PORT_WIDTH'(port + 1);
      end
    end
  end

  // Ages count cycles spent waiting and saturate at the limit. The run counts aged grants
  // made in a row while a demand lookup waited.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch_age <= '0;
      install_age <= '0;
      inv_age <= '0;
      aged_run <= '0;
    end else begin
      if (!prefetch_waiting || (|(grant_lookup & prefetch))) prefetch_age <= '0;
      else if (!prefetch_aged) prefetch_age <= prefetch_age + 1'b1;
      if (!install_waiting || grant_install) install_age <= '0;
      else if (!install_aged) install_age <= install_age + 1'b1;
      if (!inv_waiting || grant_inv) inv_age <= '0;
      else if (!inv_aged) inv_age <= inv_age + 1'b1;
      aged_run <= (aged_grant && (|demand)) ? aged_run + 1'b1 : '0;
    end
  end
endmodule
