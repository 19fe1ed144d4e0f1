// Enable counter bound to every fakeram7_128x64
module tb_sram_counter (
    input logic clk,
    input logic ce_in,
    input logic we_in
);
  string bank;

  initial begin
    bank = tb_sram_pkg::bank_of($sformatf("%m"));
    tb_sram_pkg::macros_in_bank[bank]++;
  end

  always @(posedge clk) begin
    if (ce_in === 1'b1) tb_sram_pkg::enable(bank, $time, we_in === 1'b1);
  end
endmodule
