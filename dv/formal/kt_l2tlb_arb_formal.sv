// Formal harness of the L2 arbiter: one grant per cycle and bounded waits
module kt_l2tlb_arb_formal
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
    input logic install_waiting,
    input logic inv_waiting
);
  // A demand lookup waits for the other ports once each and for the aged grants between
  // them, at most two in a row and one per source in AGE_LIMIT + 1 cycles. A prefetch waits
  // for the age limit and the aged grants ahead of it, once for each port that prefetches.
  // These are the tightest bounds that prove with AGE_LIMIT = 4, and one less fails.
  localparam int DEMAND_BOUND = 10;
  localparam int AGED_BOUND = AGE_LIMIT + 3;
  localparam int PREFETCH_BOUND = 32;
  localparam int WAIT_WIDTH = 6;

  logic [NUM_PORTS-1:0] grant_lookup;
  logic grant_install;
  logic grant_inv;

  kt_l2tlb_arb dut (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(lookup_valid),
      .lookup_prefetch(lookup_prefetch),
      .install_valid(install_valid),
      .inv_valid(inv_valid),
      .prefetch_waiting(prefetch_waiting),
      .install_waiting(install_waiting),
      .inv_waiting(inv_waiting),
      .grant_lookup(grant_lookup),
      .grant_install(grant_install),
      .grant_inv(grant_inv)
  );

  logic started = 1'b0;
  logic [NUM_PORTS-1:0] demand;
  logic [NUM_PORTS-1:0] prefetch;
  logic demand_served;
  logic [NUM_PORTS-1:0][WAIT_WIDTH-1:0] demand_wait;
  logic [NUM_PORTS-1:0][WAIT_WIDTH-1:0] prefetch_wait;
  logic [WAIT_WIDTH-1:0] install_wait;
  logic [WAIT_WIDTH-1:0] inv_wait;
  logic [WAIT_WIDTH-1:0] prefetch_age;
  logic [1:0] passed_demand;

  logic [NUM_PORTS+1:0] grants;

  assign demand = lookup_valid & ~lookup_prefetch;
  assign prefetch = lookup_valid & lookup_prefetch;
  assign grants = {grant_lookup, grant_install, grant_inv};
  assign demand_served = (grant_lookup & demand) != '0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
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

  // Environment: a request stays until granted, keeps its kind and is counted as waiting
  always_ff @(posedge clk) begin
    if (started && rst_n && $past(rst_n)) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if ($past(demand[port] && !grant_lookup[port])) assume (demand[port]);
        if ($past(prefetch[port] && !grant_lookup[port])) assume (prefetch[port]);
      end
      if ($past(install_valid && !grant_install)) assume (install_valid);
      if ($past(inv_valid && !grant_inv)) assume (inv_valid);
    end
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (prefetch != '0) assume (prefetch_waiting);
    if (install_valid) assume (install_waiting);
    if (inv_valid) assume (inv_waiting);
  end

  // Properties
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert ((grants & (grants - 1'b1)) == '0);
      assert ((grant_lookup & ~lookup_valid) == '0);
      assert (!(grant_install && !install_valid));
      assert (!(grant_inv && !inv_valid));
      if (|grant_lookup && !demand_served && |demand)
        assert (prefetch_age >= WAIT_WIDTH'(AGE_LIMIT));
      if (demand != '0 && !demand_served) assert (passed_demand < 2'(AGED_RUN));
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (demand_wait[port] < WAIT_WIDTH'(DEMAND_BOUND));
        assert (prefetch_wait[port] < WAIT_WIDTH'(PREFETCH_BOUND));
      end
      assert (install_wait < WAIT_WIDTH'(AGED_BOUND));
      assert (inv_wait < WAIT_WIDTH'(AGED_BOUND));
    end
  end
endmodule
