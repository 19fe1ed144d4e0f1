// Layout partition: the invalidation unit with its ring node
module kt_inv_node
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NODE_WIDTH-1:0] node_id,
    input logic ring_in_req,
    output logic ring_in_ack,
    input logic [RING_DATA_WIDTH-1:0] ring_in_data,
    output logic ring_out_req,
    input logic ring_out_ack,
    output logic [RING_DATA_WIDTH-1:0] ring_out_data,
    kt_cmd_if.inv cmd,
    kt_inv_if.inv ports[NUM_PORTS],
    kt_inv_if.inv l2,
    kt_inv_if.inv ptw,
    kt_inv_if.inv ctx,
    output logic idle
);
  kt_ring_if ring ();

  kt_inv u_inv (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .ring(ring),
      .ports(ports),
      .l2(l2),
      .ptw(ptw),
      .ctx(ctx),
      .idle(idle)
  );

  // The Q-Channel mask of ring_in comes from kt_power, outside this
  // partition, so the partition is laid out with its ports open
  kt_inv_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .node_id(node_id),
      .ring_in_open(1'b1),
      .ring_in_req(ring_in_req),
      .ring_in_ack(ring_in_ack),
      .ring_in_data(ring_in_data),
      .ring_out_req(ring_out_req),
      .ring_out_ack(ring_out_ack),
      .ring_out_data(ring_out_data),
      .ring(ring)
  );
endmodule
