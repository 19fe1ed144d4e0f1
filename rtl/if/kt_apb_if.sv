// APB4 completer bundle
interface kt_apb_if;
  import kt_pkg::*;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_WIDTH-1:0] paddr;
  logic [APB_DATA_WIDTH-1:0] pwdata;
  logic [APB_DATA_WIDTH/8-1:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [APB_DATA_WIDTH-1:0] prdata;
  logic pslverr;

  modport requester(
      output psel, penable, pwrite, paddr, pwdata, pstrb, pprot,
      input pready, prdata, pslverr
  );

  modport completer(
      input psel, penable, pwrite, paddr, pwdata, pstrb, pprot,
      output pready, prdata, pslverr
  );
endinterface
