// Formal harness of one ring link: the sender of one node and the receiver of
// the next, on free-running clocks of their own and with resets at any time
module kt_ring_link_formal
  import kt_pkg::*;
#(
    // Most edges of one clock between two edges of the other, 0 for any
    parameter int CLOCK_RATIO = 0,
    // Cycles of its own clock for which a node acts on neither link after reset
    parameter int SETTLE_CYCLES = 15
) (
    input logic tx_clk,
    input logic tx_rst_n,
    input logic rx_clk,
    input logic rx_rst_n,
    input logic load_valid,
    input logic load_watched,
    input logic take_ready
);
  localparam int SETTLE_WIDTH = $clog2(SETTLE_CYCLES + 1);

  logic load_ready;
  logic ring_req;
  logic ring_ack;
  logic [RING_DATA_WIDTH-1:0] ring_data;
  logic tx_at_rest;
  logic arrival_valid;
  ring_msg_t arrival;
  logic arrival_take;
  logic rx_at_rest;
  ring_msg_t load_data;
  logic tx_settled;
  logic rx_settled;

  // One message is watched, and only it carries a set marker bit
  always_comb begin
    load_data = '0;
    load_data.msg_type = RING_INV;
    load_data.seq[0] = load_watched;
  end

  assign arrival_take = arrival_valid && take_ready;

  kt_inv_ring_tx u_tx (
      .clk(tx_clk),
      .rst_n(tx_rst_n),
      .settled(tx_settled),
      .load_valid(load_valid),
      .load_data(load_data),
      .load_ready(load_ready),
      .ring_out_req(ring_req),
      .ring_out_ack(ring_ack),
      .ring_out_data(ring_data),
      .at_rest(tx_at_rest)
  );

  // Link wires. The phase and marker bits reach the receiver one sender edge
  // after the rest of the data, which is as late as the link rule allows.
  logic [1:0] late_bits;
  ring_msg_t rx_data;

  always_ff @(posedge tx_clk) begin
    late_bits <= {ring_msg_t'(ring_data).phase, ring_msg_t'(ring_data).seq[0]};
  end

  always_comb begin
    rx_data = ring_msg_t'(ring_data);
    rx_data.phase = late_bits[1];
    rx_data.seq[0] = late_bits[0];
  end

  kt_inv_ring_rx u_rx (
      .clk(rx_clk),
      .rst_n(rx_rst_n),
      .settled(rx_settled),
      .open(1'b1),
      .ring_in_req(ring_req),
      .ring_in_ack(ring_ack),
      .ring_in_data(rx_data),
      .arrival_valid(arrival_valid),
      .arrival(arrival),
      .arrival_take(arrival_take),
      .at_rest(rx_at_rest)
  );

  // Settle counters of the two nodes
  logic [SETTLE_WIDTH-1:0] tx_settle_count;
  logic [SETTLE_WIDTH-1:0] rx_settle_count;

  assign tx_settled = tx_settle_count == SETTLE_WIDTH'(SETTLE_CYCLES);
  assign rx_settled = rx_settle_count == SETTLE_WIDTH'(SETTLE_CYCLES);

  always_ff @(posedge tx_clk) begin
    if (!tx_rst_n) tx_settle_count <= '0;
    else if (!tx_settled) tx_settle_count <= tx_settle_count + 1'b1;
  end

  always_ff @(posedge rx_clk) begin
    if (!rx_rst_n) rx_settle_count <= '0;
    else if (!rx_settled) rx_settle_count <= rx_settle_count + 1'b1;
  end

  // Sending side: the watched message, the handshakes the sender ends, and
  // the data of the previous edge
  logic tx_started = 1'b0;
  logic load;
  logic data_marker;
  logic watched_loaded = 1'b0;
  logic tx_disturbed = 1'b0;
  logic last_req;
  logic [RING_DATA_WIDTH-1:0] last_data;
  logic handshake_ends;

  assign load = load_valid && load_ready;
  assign data_marker = ring_msg_t'(ring_data).seq[0];
  assign handshake_ends = tx_rst_n && ring_req && u_tx.ack_sync;

  always_ff @(posedge tx_clk) begin
    tx_started <= 1'b1;
    last_req <= ring_req;
    last_data <= ring_data;
    if (load && load_watched) watched_loaded <= 1'b1;
    if (!tx_rst_n && watched_loaded) tx_disturbed <= 1'b1;
  end

  // Receiving side: takes of the watched message, and the message each ack
  // was raised for. The receiver raises ack on a synchronized req with ack
  // low, for a message it takes or one it drops without offering it.
  logic rx_started = 1'b0;
  logic [1:0] watched_takes = '0;
  logic rx_disturbed = 1'b0;
  logic ack_marker;

  always_ff @(posedge rx_clk) begin
    rx_started <= 1'b1;
    if (rx_rst_n && arrival_take && arrival.seq[0] && watched_takes != 2'd3) begin
      watched_takes <= watched_takes + 1'b1;
    end
    if (!rx_rst_n && watched_loaded) rx_disturbed <= 1'b1;
    if (rx_rst_n && rx_settled && u_rx.req_sync && !ring_ack && (!arrival_valid || arrival_take)) begin
      ack_marker <= arrival.seq[0];
    end
  end

  // Clock ratio. Each side toggles a flag at its edges and counts its own edges
  // since it last saw the other side's flag change.
  localparam int RUN_WIDTH = $clog2(CLOCK_RATIO + 2);

  logic tx_toggle = 1'b0;
  logic rx_toggle = 1'b0;
  logic tx_toggle_seen = 1'b0;
  logic rx_toggle_seen = 1'b0;
  logic [RUN_WIDTH-1:0] tx_run = '0;
  logic [RUN_WIDTH-1:0] rx_run = '0;

  always_ff @(posedge tx_clk) begin
    tx_toggle <= !tx_toggle;
    rx_toggle_seen <= rx_toggle;
    if (rx_toggle != rx_toggle_seen) tx_run <= RUN_WIDTH'(1);
    else if (tx_run <= RUN_WIDTH'(CLOCK_RATIO)) tx_run <= tx_run + 1'b1;
  end

  always_ff @(posedge rx_clk) begin
    rx_toggle <= !rx_toggle;
    tx_toggle_seen <= tx_toggle;
    if (tx_toggle != tx_toggle_seen) rx_run <= RUN_WIDTH'(1);
    else if (rx_run <= RUN_WIDTH'(CLOCK_RATIO)) rx_run <= rx_run + 1'b1;
  end

  always_comb begin
    if (CLOCK_RATIO != 0) begin
      assume (tx_run <= RUN_WIDTH'(CLOCK_RATIO));
      assume (rx_run <= RUN_WIDTH'(CLOCK_RATIO));
    end
  end

  // Environment: both nodes start in reset, and the watched message is one
  // offered with both nodes settled
  always_comb begin
    if (!tx_started) assume (!tx_rst_n && !ring_req);
    if (!rx_started) assume (!rx_rst_n && !ring_ack);
    if (load_watched) assume (!watched_loaded && tx_rst_n && rx_rst_n && rx_settled);
  end

  // Properties. The sender ends a handshake at the edge where it lowers req
  // on a synchronized ack. The check of stable data needs no bound on the
  // clocks, so it is left out of the proofs with one.
  always_ff @(posedge tx_clk) begin
    if (CLOCK_RATIO == 0 && tx_started && tx_rst_n && last_req && ring_req) begin
      data_stable : assert (ring_data == last_data);
    end
    if (tx_started && tx_rst_n && !last_req && ring_req) begin
      data_before_req : assert (ring_data == last_data);
    end
    if (handshake_ends) begin
      ack_of_message : assert (ack_marker == data_marker);
    end
    if (handshake_ends && data_marker && !tx_disturbed && !rx_disturbed) begin
      taken_before_ack : assert (watched_takes == 2'd1);
    end
  end

  always_comb begin
    if (!tx_disturbed && !rx_disturbed) begin
      taken_at_most_once : assert (watched_takes <= 2'd1);
    end
  end
endmodule
