// Response path. Downstream R and B pass through a two-entry buffer and an output register
// to the client unchanged, and error responses of faulted requests are merged in at the
// output register. An error read burst starts only when no downstream burst is open, or
// at the next beat after ERROR_WAIT_LIMIT cycles of interleaving.
module kt_utlb_resp
  import kt_pkg::*;
  import kt_utlb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Downstream R and B
    input logic down_r_valid,
    output logic down_r_ready,
    input logic [ID_WIDTH-1:0] down_r_id,
    input logic [DATA_WIDTH-1:0] down_r_data,
    input logic [1:0] down_r_resp,
    input logic down_r_last,
    input logic down_b_valid,
    output logic down_b_ready,
    input logic [ID_WIDTH-1:0] down_b_id,
    input logic [1:0] down_b_resp,

    // Client R and B
    output logic client_r_valid,
    input logic client_r_ready,
    output logic [ID_WIDTH-1:0] client_r_id,
    output logic [DATA_WIDTH-1:0] client_r_data,
    output logic [1:0] client_r_resp,
    output logic client_r_last,
    output logic client_b_valid,
    input logic client_b_ready,
    output logic [ID_WIDTH-1:0] client_b_id,
    output logic [1:0] client_b_resp,

    // Faulted reads and writes ready for their answer
    input logic read_error_valid,
    input logic [ID_WIDTH-1:0] read_error_id,
    input logic [7:0] read_error_len,
    input logic [QUEUE_INDEX_WIDTH-1:0] read_error_index,
    output logic read_error_done,
    output logic [QUEUE_INDEX_WIDTH-1:0] read_error_done_index,
    input logic write_error_valid,
    input logic [ID_WIDTH-1:0] write_error_id,
    input logic [QUEUE_INDEX_WIDTH-1:0] write_error_index,
    output logic write_error_done,
    output logic [QUEUE_INDEX_WIDTH-1:0] write_error_done_index,

    // Last beats taken by the client
    output logic read_done_valid,
    output logic [ID_WIDTH-1:0] read_done_id,
    output logic read_done_error,
    output logic write_done_valid,
    output logic [ID_WIDTH-1:0] write_done_id,
    output logic write_done_error,

    output logic idle
);

  typedef struct packed {
    logic [ID_WIDTH-1:0] id;
    logic [DATA_WIDTH-1:0] data;
    logic [1:0] resp;
    logic last;
  } r_beat_t;

  typedef struct packed {
    logic [ID_WIDTH-1:0] id;
    logic [1:0] resp;
  } b_beat_t;

  // Read buffer
  logic r_buf_valid;
  logic r_buf_pop;
  r_beat_t r_buf;
  // Fill levels of the response buffers are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] r_buf_count;
  logic [1:0] b_buf_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read output
  logic r_out_valid;
  r_beat_t r_out;
  logic r_out_error;
  logic [QUEUE_INDEX_WIDTH-1:0] r_out_index;
  logic r_load;
  logic r_accept;

  // Error read burst
  logic r_err_busy;
  logic r_err_sending;
  logic [ID_WIDTH-1:0] r_err_id;
  logic [7:0] r_err_left;
  logic [QUEUE_INDEX_WIDTH-1:0] r_err_index;
  logic r_err_start;
  logic r_err_beat;
  logic [NUM_IDS-1:0] open_bursts;
  logic [$clog2(ERROR_WAIT_LIMIT+1)-1:0] r_err_wait;
  logic r_err_forced;

  // Write response
  logic b_buf_valid;
  logic b_buf_pop;
  b_beat_t b_buf;
  logic b_out_valid;
  b_beat_t b_out;
  logic b_out_error;
  logic [QUEUE_INDEX_WIDTH-1:0] b_out_index;
  logic b_load;
  logic b_accept;
  logic b_err_take;

  kt_fifo #(
      .WIDTH($bits(r_beat_t)),
      .DEPTH(2)
  ) u_r_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(down_r_valid),
      .in_ready(down_r_ready),
      .in_data({down_r_id, down_r_data, down_r_resp, down_r_last}),
      .out_valid(r_buf_valid),
      .out_ready(r_buf_pop),
      .out_data(r_buf),
      .count(r_buf_count)
  );

  assign r_load = !r_out_valid || client_r_ready;
  assign r_accept = r_out_valid && client_r_ready;

  // Error burst start: between bursts, or at a beat boundary once the wait limit is reached
  assign r_err_forced = r_err_wait >= ERROR_WAIT_LIMIT[$bits(r_err_wait)-1:0];
  assign r_err_start = !r_err_busy && read_error_valid && r_load &&
      (open_bursts == '0 || r_err_forced);
  assign r_err_beat = r_load && (r_err_start || r_err_sending);
  assign r_buf_pop = r_load && r_buf_valid && !r_err_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_out_valid <= 1'b0;
      r_err_busy <= 1'b0;
      r_err_sending <= 1'b0;
      open_bursts <= '0;
      r_err_wait <= '0;
    end else begin
      if (r_load) r_out_valid <= r_err_beat || r_buf_valid;

      if (r_buf_pop) open_bursts[r_buf.id] <= !r_buf.last;

      if (!r_err_busy && read_error_valid && open_bursts != '0) begin
        if (!r_err_forced) r_err_wait <= r_err_wait + 1'b1;
      end else begin
        r_err_wait <= '0;
      end

      if (r_err_start) begin
        r_err_busy <= 1'b1;
        r_err_sending <= read_error_len != 8'd0;
      end else if (r_err_beat && r_err_left == 8'd1) begin
        r_err_sending <= 1'b0;
      end
      if (read_error_done) r_err_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (r_err_start) begin
      r_err_id <= read_error_id;
      r_err_index <= read_error_index;
      r_err_left <= read_error_len;
    end else if (r_err_beat) begin
      r_err_left <= r_err_left - 1'b1;
    end

    if (r_err_beat) begin
      r_out.id <= r_err_start ? read_error_id : r_err_id;
      r_out.data <= '0;
      r_out.resp <= RESP_SLVERR;
      r_out.last <= r_err_start ? read_error_len == 8'd0 : r_err_left == 8'd1;
      r_out_error <= 1'b1;
      r_out_index <= r_err_start ? read_error_index : r_err_index;
    end else if (r_buf_pop) begin
      r_out <= r_buf;
      r_out_error <= 1'b0;
    end
  end

  assign client_r_valid = rst_n && r_out_valid;
  assign client_r_id = r_out.id;
  assign client_r_data = r_out.data;
  assign client_r_resp = r_out.resp;
  assign client_r_last = r_out.last;

  assign read_done_valid = r_accept && r_out.last;
  assign read_done_id = r_out.id;
  assign read_done_error = r_out_error;
  assign read_error_done = r_accept && r_out.last && r_out_error;
  assign read_error_done_index = r_out_index;

  // Write response
  kt_fifo #(
      .WIDTH($bits(b_beat_t)),
      .DEPTH(2)
  ) u_b_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(down_b_valid),
      .in_ready(down_b_ready),
      .in_data({down_b_id, down_b_resp}),
      .out_valid(b_buf_valid),
      .out_ready(b_buf_pop),
      .out_data(b_buf),
      .count(b_buf_count)
  );

  // An error B waits for its ID to go quiet, so it can take the register at once
  assign b_load = !b_out_valid || client_b_ready;
  assign b_accept = b_out_valid && client_b_ready;
  assign b_err_take = b_load && write_error_valid && !(b_out_valid && b_out_error);
  assign b_buf_pop = b_load && b_buf_valid && !b_err_take;

  always_ff @(posedge clk) begin
    if (!rst_n) b_out_valid <= 1'b0;
    else if (b_load) b_out_valid <= b_err_take || b_buf_valid;
  end

  always_ff @(posedge clk) begin
    if (b_err_take) begin
      b_out.id <= write_error_id;
      b_out.resp <= RESP_SLVERR;
      b_out_error <= 1'b1;
      b_out_index <= write_error_index;
    end else if (b_buf_pop) begin
      b_out <= b_buf;
      b_out_error <= 1'b0;
    end
  end

  assign client_b_valid = rst_n && b_out_valid;
  assign client_b_id = b_out.id;
  assign client_b_resp = b_out.resp;

  assign write_done_valid = b_accept;
  assign write_done_id = b_out.id;
  assign write_done_error = b_out_error;
  assign write_error_done = b_accept && b_out_error;
  assign write_error_done_index = b_out_index;

  assign idle = !r_buf_valid && !r_out_valid && !r_err_busy && !b_buf_valid && !b_out_valid;
endmodule
