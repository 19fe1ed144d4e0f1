// Sending half of a ring link. The data register is loaded one cycle before
// req rises and holds until the handshake has ended, so the receiver, on an
// unrelated clock, sees settled data whenever it sees req.
module kt_inv_ring_tx
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic settled,
    input logic load_valid,
    input ring_msg_t load_data,
    output logic load_ready,
    output logic ring_out_req,
    input logic ring_out_ack,
    output logic [RING_DATA_WIDTH-1:0] ring_out_data,
    output logic at_rest
);
  logic ack_sync;
  logic req_q;
  logic loaded_q;
  logic phase_q;
  logic null_q;
  ring_msg_t data_q;

  kt_sync u_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (ring_out_ack),
      .q    (ack_sync)
  );

  // The first handshake after reset carries a null, so that the receiver's
  // last phase lines up with ours before a real message goes out. The settle
  // time lets an ack from a handshake that the reset cut short reach the
  // synchronizer before we trust a low sample.
  logic link_free;
  logic send_null;
  logic start;

  assign link_free = settled && !req_q && !loaded_q && !ack_sync;
  assign send_null = link_free && null_q;
  assign load_ready = link_free && !null_q;
  assign start = send_null || (load_valid && load_ready);

  // Data goes out a cycle ahead of req. A reset in that cycle leaves req low,
  // and the next handshake starts with a null over the new data. An ack that
  // rises in that cycle can only be a late one of a neighbour outside the
  // settle rule, and req still waits for it to fall.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
      req_q <= 1'b0;
    end else if (loaded_q && !ack_sync) begin
      loaded_q <= 1'b0;
      req_q <= 1'b1;
    end else begin
      if (start) loaded_q <= 1'b1;
      if (ack_sync) req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
      null_q  <= 1'b1;
    end else if (start) begin
      phase_q <= !phase_q;
      null_q  <= 1'b0;
    end
  end

  ring_msg_t start_data;

  always_comb begin
    start_data = send_null ? '0 : load_data;
    start_data.phase = !phase_q;
  end

  always_ff @(posedge clk) begin
    if (start) begin
      data_q <= start_data;
    end
  end

  assign ring_out_req = req_q;
  assign ring_out_data = data_q;
  assign at_rest = !req_q && !loaded_q && !ack_sync && !null_q;
endmodule
