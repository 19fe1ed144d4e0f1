// One L2 SRAM bank: four one-port way macros on a shared set address
module kt_l2tlb_bank
  import kt_pkg::*;
(
    input logic clk,
    input logic enable,
    input logic write,
    input logic [L2_WAYS-1:0] write_way,
    input logic [L2_SET_WIDTH-1:0] addr,
    input logic [L2_RAM_WIDTH-1:0] write_data,
    output logic [L2_WAYS-1:0][L2_RAM_WIDTH-1:0] read_data
);
  // A read enables all four ways, a write only the chosen one
  for (genvar way = 0; way < L2_WAYS; way++) begin : g_way
    kt_ram_sp #(
        .DEPTH(L2_SETS),
        .WIDTH(L2_RAM_WIDTH)
    ) u_ram (
        .clk(clk),
        .enable(enable && (!write || write_way[way])),
        .write(write),
        .addr(addr),
        .write_data(write_data),
        .read_data(read_data[way])
    );
  end
endmodule
