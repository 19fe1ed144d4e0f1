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
    input logic [NUM_PORTS-1:0] grant_lookup,
    input logic grant_install,
    input logic grant_inv
);
  // Bounds as the proof gives them
  localparam int DEMAND_BOUND = 8;
  localparam int AGED_BOUND = AGE_LIMIT + 2;
  localparam int WAIT_WIDTH = 4;

  logic [NUM_PORTS-1:0] demand;
  logic [NUM_PORTS+1:0] grants;
  logic [NUM_PORTS-1:0][WAIT_WIDTH-1:0] demand_wait;
  logic [WAIT_WIDTH-1:0] install_wait;
  logic [WAIT_WIDTH-1:0] inv_wait;

  assign demand = lookup_valid & ~lookup_prefetch;
  assign grants = {grant_lookup, grant_install, grant_inv};

  // Wait counters, cleared when a request is granted or withdrawn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      demand_wait <= '0;
      install_wait <= '0;
      inv_wait <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        demand_wait[port] <= (demand[port] && !grant_lookup[port]) ? demand_wait[port] + 1'b1 : '0;
      end
      install_wait <= (install_valid && !grant_install) ? install_wait + 1'b1 : '0;
      inv_wait <= (inv_valid && !grant_inv) ? inv_wait + 1'b1 : '0;
    end
  end

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grants));

  grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_lookup & ~lookup_valid) == '0 && !(grant_install && !install_valid) &&
      !(grant_inv && !inv_valid));

  demand_before_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|grant_lookup && (grant_lookup & demand) == '0 && |demand));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_demand
    demand_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        demand_wait[port] < WAIT_WIDTH'(DEMAND_BOUND));
  end

  install_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) install_wait < WAIT_WIDTH'(AGED_BOUND));

  inv_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) inv_wait < WAIT_WIDTH'(AGED_BOUND));

  // Cover points. An install or invalidation read granted over a demand lookup can only
  // have reached the age limit.
  c_demand_over_prefetch :
  cover property (@(posedge clk) disable iff (!rst_n)
      (grant_lookup & demand) != '0 && (lookup_valid & lookup_prefetch) != '0);

  c_install_aged :
  cover property (@(posedge clk) disable iff (!rst_n) grant_install && demand != '0);

  c_inv_aged :
  cover property (@(posedge clk) disable iff (!rst_n) grant_inv && demand != '0);
endmodule
