// Receiving half of a ring link
module kt_inv_ring_rx
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic settled,
    input logic open,
    input logic ring_in_req,
    output logic ring_in_ack,
    input logic [RING_DATA_WIDTH-1:0] ring_in_data,
    output logic arrival_valid,
    output ring_msg_t arrival,
    input logic arrival_take,
    output logic at_rest
);
  logic req_sync;
  logic req_open;
  logic ack_q;
  logic last_phase_q;
  logic [RING_DATA_WIDTH-1:0] data_q;

  kt_sync u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (ring_in_req),
      .q    (req_sync)
  );

  // The link rule has the data settled at our pins by the time req rises
  // there, and the copy below is taken at least one edge after the first
  // synchronizer flop saw req. A free-running copy is therefore valid
  // whenever the synchronized req is high.
  always_ff @(posedge clk) begin
    data_q <= ring_in_data;
  end

  // Offer decode. A null or an offer whose phase matches the last one taken
  // is acknowledged here and goes no further. While the Q-Channel has the
  // ports closed a new req waits behind the synchronizer.
  ring_msg_t offer;
  logic offer_seen;
  logic offer_new;
  logic drop;

  assign offer = ring_msg_t'(data_q);
  assign req_open = open && req_sync;
  assign offer_seen = settled && req_open && !ack_q;
  assign offer_new = offer.phase != last_phase_q;
  assign drop = offer_seen && (!offer_new || offer.msg_type == RING_NULL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
    end else if (settled) begin
      if (drop || arrival_take) begin
        ack_q <= 1'b1;
      end else if (!req_sync) begin
        ack_q <= 1'b0;
      end
    end
  end

  // Last phase taken. It is kept across our reset, so that an offer we took
  // just before the reset and still see afterwards is dropped as a repeat.
  // Its power-on value is harmless, because the sender's first handshake
  // after its own reset is a null.
  always_ff @(posedge clk) begin
    if (rst_n && (drop || arrival_take)) begin
      last_phase_q <= offer.phase;
    end
  end

  assign arrival_valid = offer_seen && offer_new && offer.msg_type != RING_NULL;
  assign arrival = offer;
  assign ring_in_ack = ack_q;
  assign at_rest = !req_open && !ack_q;
endmodule
