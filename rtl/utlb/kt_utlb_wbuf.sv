// W hold buffer. Client beats are stored in client order at absolute beat positions, and
// every write knows its range from the AW lengths before it. Downstream W follows the order
// in which writes were issued, so a write that passed an older one reads its beats from the
// middle of the buffer. Faulted writes are read the same way and dropped.
module kt_utlb_wbuf
  import kt_pkg::*;
  import kt_utlb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Client W
    input logic client_valid,
    output logic client_ready,
    input logic [DATA_WIDTH-1:0] client_data,
    input logic [STRB_WIDTH-1:0] client_strb,
    input logic client_last,

    // Downstream W
    output logic down_valid,
    input logic down_ready,
    output logic [DATA_WIDTH-1:0] down_data,
    output logic [STRB_WIDTH-1:0] down_strb,
    output logic down_last,

    // Beat ranges of accepted writes
    input logic aw_accept,
    input logic [7:0] aw_len,
    output logic [BEAT_POS_WIDTH-1:0] aw_pos,
    output logic [BEAT_POS_WIDTH-1:0] head,

    // Writes in downstream order
    input logic push_valid,
    output logic push_ready,
    input worder_t push_order,
    output logic drained_valid,
    output logic [QUEUE_INDEX_WIDTH-1:0] drained_index,

    output logic idle
);

  typedef struct packed {
    logic [DATA_WIDTH-1:0] data;
    logic [STRB_WIDTH-1:0] strb;
    logic last;
  } beat_t;

  beat_t beats[WBUF_BEATS];
  logic [WBUF_BEATS-1:0] consumed;
  logic [BEAT_POS_WIDTH-1:0] write_pos;
  logic client_accept;

  logic order_valid;
  logic order_pop;
  worder_t order;
  // Fill level of the order queue is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(WORDER_DEPTH+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BEAT_COUNT_WIDTH-1:0] offset;
  logic [BEAT_POS_WIDTH-1:0] read_pos;
  logic available;
  logic consume;
  logic last_of_write;
  logic out_valid_q;
  logic out_load;

  // Client side
  assign client_ready  = rst_n && (write_pos - head) < BEAT_POS_WIDTH'(WBUF_BEATS);
  assign client_accept = client_valid && client_ready;

  always_ff @(posedge clk) begin
    if (client_accept) begin
      beats[write_pos[WBUF_INDEX_WIDTH-1:0]] <= '{
          data: client_data,
          strb: client_strb,
          last: client_last
      };
    end
  end

  kt_fifo #(
      .WIDTH($bits(worder_t)),
      .DEPTH(WORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_valid),
      .in_ready(push_ready),
      .in_data(push_order),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data(order),
      .count(order_count)
  );

  // Read side: one beat per cycle of the write at the head of the order
  assign read_pos = order.start + BEAT_POS_WIDTH'(offset);
  assign available = order_valid && (read_pos - head) < (write_pos - head);
  assign out_load = !out_valid_q || down_ready;
  assign consume = available && (order.sink || out_load);
  assign last_of_write = offset == order.beats - 1'b1;
  assign order_pop = consume && last_of_write;
  assign drained_valid = order_pop && order.sink;
  assign drained_index = order.index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pos <= '0;
      aw_pos <= '0;
      head <= '0;
      consumed <= '0;
      offset <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (client_accept) write_pos <= write_pos + 1'b1;
      if (aw_accept) aw_pos <= aw_pos + BEAT_POS_WIDTH'(aw_len) + 1'b1;

      if (consume) begin
        offset <= last_of_write ? '0 : offset + 1'b1;
      end

      // The head frees one consumed beat per cycle
      for (int i = 0; i < WBUF_BEATS; i++) begin
        if (consumed[head[WBUF_INDEX_WIDTH-1:0]] && i == int'(head[WBUF_INDEX_WIDTH-1:0])) begin
          consumed[i] <= 1'b0;
        end else if (consume && i == int'(read_pos[WBUF_INDEX_WIDTH-1:0])) begin
          consumed[i] <= 1'b1;
        end
      end
      if (consumed[head[WBUF_INDEX_WIDTH-1:0]]) head <= head + 1'b1;

      if (out_load) out_valid_q <= consume && !order.sink;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && consume && !order.sink) begin
      down_data <= beats[read_pos[WBUF_INDEX_WIDTH-1:0]].data;
      down_strb <= beats[read_pos[WBUF_INDEX_WIDTH-1:0]].strb;
      down_last <= beats[read_pos[WBUF_INDEX_WIDTH-1:0]].last;
    end
  end

  assign down_valid = rst_n && out_valid_q;
  assign idle = !order_valid && !out_valid_q && write_pos == head;
endmodule
