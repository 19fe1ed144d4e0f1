// Bound checker for kt_regs
module kt_regs_sva
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_WIDTH-1:0] paddr,
    input logic [APB_DATA_WIDTH-1:0] pwdata,
    input logic [APB_DATA_WIDTH/8-1:0] pstrb,
    input logic [2:0] pprot,
    input logic pready,
    input logic [APB_DATA_WIDTH-1:0] prdata,
    input logic pslverr,
    input logic [NUM_WORLDS-1:0] overflow_set,
    input logic [NUM_WORLDS-1:0] write_error_set,
    input logic [NUM_WORLDS-1:0] overflow,
    input logic [NUM_WORLDS-1:0] write_error
);
  logic access;

  assign access = psel && penable;

  // Reset
  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  // Completer
  a_always_ready :
  assert property (@(posedge clk) rst_n |-> pready);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access);

  // PRDATA is driven only in the access phase of a read, so it cannot move
  // under a requester that samples late.
  a_rdata_only_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(access && !pwrite) |-> prdata == '0);

  // Requester
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_before_access :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(psel && !penable));

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |=> !penable);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ));

  // Fault queue status flags
  a_overflow_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_set != '0 |=> (overflow & $past(
      overflow_set
  )) == $past(
      overflow_set
  ));

  a_write_error_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_error_set != '0 |=> (write_error & $past(
      write_error_set
  )) == $past(
      write_error_set
  ));

  a_overflow_rises_on_set :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (overflow & ~$past(
      overflow
  )) != '0 |-> (overflow & ~$past(
      overflow
  ) & ~$past(
      overflow_set
  )) == '0);

  a_write_error_rises_on_set :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (write_error & ~$past(
      write_error
  )) != '0 |-> (write_error & ~$past(
      write_error
  ) & ~$past(
      write_error_set
  )) == '0);
endmodule
