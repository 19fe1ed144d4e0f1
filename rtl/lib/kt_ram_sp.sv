// Single-port RAM wrapper; 128 x 64 maps onto the ASAP7 fakeram7_128x64 macro
module kt_ram_sp #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input logic clk,
    input logic enable,
    input logic write,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [WIDTH-1:0] write_data,
    output logic [WIDTH-1:0] read_data
);
  // Read data is valid in the cycle after an enabled read and is undefined otherwise.
  if (DEPTH == 128 && WIDTH == 64) begin : g_macro
    fakeram7_128x64 u_macro (
        .clk(clk),
        .ce_in(enable),
        .we_in(write),
        .addr_in(addr),
        .wd_in(write_data),
        .rd_out(read_data)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) mem[addr] <= write_data;
        else read_data <= mem[addr];
      end
    end
  end
endmodule
