// Valid/ready FIFO with first-word fall-through
module kt_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input logic [WIDTH-1:0] in_data,
    output logic out_valid,
    input logic out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);
  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] storage[DEPTH];
  logic [PTR_WIDTH-1:0] read_ptr;
  logic [PTR_WIDTH-1:0] write_ptr;
  logic push;
  logic pop;

  assign in_ready = rst_n && (count != DEPTH[$clog2(DEPTH+1)-1:0]);
  assign out_valid = rst_n && (count != '0);
  assign out_data = storage[read_ptr];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  function automatic logic [PTR_WIDTH-1:0] next_ptr(logic [PTR_WIDTH-1:0] ptr);
    next_ptr = (ptr == PTR_WIDTH'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      if (push) write_ptr <= next_ptr(write_ptr);
      if (pop) read_ptr <= next_ptr(read_ptr);
      count <= count + push - pop;
    end
  end

  // Storage is data only and needs no reset
  always_ff @(posedge clk) begin
    if (push) storage[write_ptr] <= in_data;
  end
endmodule
