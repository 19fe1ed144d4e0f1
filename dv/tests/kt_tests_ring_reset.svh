// Ring neighbour resets at fixed points of a handshake

// Messages of one origin that the instance put on ring_out from index first of
// power_ring_out_sent on
function automatic void ring_out_of_origin(int first, bit [1:0] origin,
                                           ref kt_pkg::ring_msg_t messages[$]);
  messages.delete();
  for (int i = first; i < power_ring_out_sent.size(); i++) begin
    kt_pkg::ring_msg_t message;
    message = kt_pkg::ring_msg_t'(power_ring_out_sent[i]);
    if (message.msg_type != kt_pkg::RING_NULL && message.origin == origin)
      messages.push_back(message);
  end
endfunction

// The ring_in neighbour runs at three times the instance's frequency and sees the instance's ack
// through eight stages. It is reset for 9 of its cycles just after the instance has raised ack
// for its INV, so the INV is in the instance and the neighbour never saw it delivered. The first
// model node takes nothing until the instance acknowledges the null that the neighbour offers
// after its settle time, and then takes the INV at once. The instance must pass on the INV once
// and then the neighbour's RESET.
task automatic test_ring_in_reset_null_ack();
  kt_pkg::ring_msg_t messages[$];
  bit [1:0] neighbour;
  bit [13:0] vmid;
  int unsigned uid;
  int unsigned waited;
  int first;
  bit seen;

  set_neighbour_clock(3.0);
  ring_start();
  setup_world(1'b0, CTRL_ENABLE);
  ring.take_delay_min = 0;
  ring.take_delay_max = 0;
  ring.set_sync_stages(2, 8);
  ring.stop_node(0, 1'b1);
  neighbour = ring.origin_of(2);
  first = power_ring_out_sent.size();
  vmid = fresh_vmid();
  ring.inject_inv(2, kt_ref_sync_pkg::OP_INV_VMID, 1'b1, '0, '0, vmid, '0, uid);

  // Neighbour reset under the instance's ack
  power_wait_link(1, 20000, seen);
  if (!seen) begin
    fail("the instance never acknowledged the INV of the ring_in neighbour");
    return;
  end
  $display("INFO %0d resetting ring node %0d under the instance's ack", cycle, neighbour);
  ring.reset_neighbour(2, 9);
  if (ring.expected_forward.size() != 1 || !ring.expected_forward[0].droppable)
    fail("the neighbour saw the instance's ack before its reset");

  // First node released while the instance acknowledges the null
  waited = 0;
  do begin
    @(posedge clk);
    #1;
    waited++;
  end while (!(ring.offering_null && ring_in_ack) && waited < 2000);
  if (!(ring.offering_null && ring_in_ack)) begin
    fail("the instance never acknowledged the neighbour's null");
    ring.stop_node(0, 1'b0);
    return;
  end
  $display("INFO %0d first node released while the null is acknowledged", cycle);
  ring.stop_node(0, 1'b0);
  power_wait_neighbour(2);
  wait_ring_idle();

  // The neighbour's INV once, then its RESET
  ring_out_of_origin(first, neighbour, messages);
  if (messages.size() != 2 || messages[0].msg_type != kt_pkg::RING_INV ||
      messages[0].vmid != vmid || messages[1].msg_type != kt_pkg::RING_RESET) begin
    string seen_list;
    seen_list = "";
    foreach (messages[i]) seen_list = {seen_list, $sformatf(" %h", messages[i])};
    fail($sformatf(
         "ring_out carried%s from ring node %0d, expected its INV of VMID %h and then its RESET",
         seen_list == "" ? " nothing" : seen_list,
         neighbour,
         vmid
         ));
  end
endtask

`KT_TEST(ring_in_reset_null_ack)
