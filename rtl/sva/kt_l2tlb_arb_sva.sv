// L2 arbiter checks, the concurrent form of its proof
module kt_l2tlb_arb_sva
  import kt_pkg::*;
  import kt_l2tlb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] lookup_valid,
    input logic [NUM_PORTS-1:0] lookup_prefetch,
    input logic install_valid,
    input logic inv_valid,
    input logic prefetch_waiting,
    input logic [NUM_PORTS-1:0] grant_lookup,
    input logic grant_install,
    input logic grant_inv
);
  // Bounds as the proof gives them
  localparam int DEMAND_BOUND = 10;
  localparam int AGED_BOUND = AGE_LIMIT + 3;
  localparam int PREFETCH_BOUND = 32;
  localparam int WAIT_WIDTH = 6;

  logic [NUM_PORTS-1:0] demand;
  logic [NUM_PORTS-1:0] prefetch;
  logic [NUM_PORTS+1:0] grants;
  logic demand_served;
  logic [NUM_PORTS-1:0][WAIT_WIDTH-1:0] demand_wait;
  logic [NUM_PORTS-1:0][WAIT_WIDTH-1:0] prefetch_wait;
  logic [WAIT_WIDTH-1:0] install_wait;
  logic [WAIT_WIDTH-1:0] inv_wait;
  logic [WAIT_WIDTH-1:0] prefetch_age;
  logic [1:0] passed_demand;

  assign demand = lookup_valid & ~lookup_prefetch;
  assign prefetch = lookup_valid & lookup_prefetch;
  assign grants = {grant_lookup, grant_install, grant_inv};
  assign demand_served = (grant_lookup & demand) != '0;

  // Wait counters, cleared when a request is granted or withdrawn. The prefetch age counts
  // as the rule states it, from the first cycle that any port presents a prefetch, and the
  // passed count gives the grants made in a row while a demand lookup waited.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      demand_wait <= '0;
      prefetch_wait <= '0;
      install_wait <= '0;
      inv_wait <= '0;
      prefetch_age <= '0;
      passed_demand <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        demand_wait[port] <= (demand[port] && !grant_lookup[port]) ? demand_wait[port] + 1'b1 : '0;
        prefetch_wait[port] <= (prefetch[port] && !grant_lookup[port]) ?
            prefetch_wait[port] + 1'b1 : '0;
      end
      install_wait <= (install_valid && !grant_install) ? install_wait + 1'b1 : '0;
      inv_wait <= (inv_valid && !grant_inv) ? inv_wait + 1'b1 : '0;
      if (!prefetch_waiting || (grant_lookup & prefetch) != '0) prefetch_age <= '0;
      else if (prefetch_age != '1) prefetch_age <= prefetch_age + 1'b1;
      passed_demand <= (demand != '0 && !demand_served && passed_demand != 2'd3) ?
          passed_demand + 1'b1 : '0;
    end
  end

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grants));

  grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_lookup & ~lookup_valid) == '0 && !(grant_install && !install_valid) &&
      !(grant_inv && !inv_valid));

  // A prefetch goes ahead of a demand lookup only once prefetches have waited the age limit
  demand_before_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      |grant_lookup && !demand_served && |demand |-> prefetch_age >= WAIT_WIDTH'(AGE_LIMIT));

  // At most two grants in a row pass a waiting demand lookup, which bounds what an L2 hit
  // can wait with no other demand lookup
  demand_passed_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      demand != '0 && !demand_served |-> passed_demand < 2'(AGED_RUN));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    demand_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        demand_wait[port] < WAIT_WIDTH'(DEMAND_BOUND));

    prefetch_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        prefetch_wait[port] < WAIT_WIDTH'(PREFETCH_BOUND));
  end

  install_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) install_wait < WAIT_WIDTH'(AGED_BOUND));

  inv_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) inv_wait < WAIT_WIDTH'(AGED_BOUND));

  // Cover points. An install, invalidation read or prefetch granted over a demand lookup
  // can only have reached the age limit.
  c_demand_over_prefetch :
  cover property (@(posedge clk) disable iff (!rst_n) demand_served && prefetch != '0);

  c_install_aged :
  cover property (@(posedge clk) disable iff (!rst_n) grant_install && demand != '0);

  c_inv_aged :
  cover property (@(posedge clk) disable iff (!rst_n) grant_inv && demand != '0);

  c_prefetch_aged :
  cover property (@(posedge clk) disable iff (!rst_n) (grant_lookup & prefetch) != '0 &&
      demand != '0);
endmodule
