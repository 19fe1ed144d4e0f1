// AXI4 bus between a testbench model and one port of the design
interface tb_axi_if #(
    parameter int ADDR_WIDTH = 41,
    parameter int DATA_WIDTH = 128
);
  localparam int STRB_WIDTH = DATA_WIDTH / 8;

  logic [3:0] awid;
  logic [ADDR_WIDTH-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic [7:0] awuser;
  logic awvalid;
  logic awready;

  logic [DATA_WIDTH-1:0] wdata;
  logic [STRB_WIDTH-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;

  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  logic [3:0] arid;
  logic [ADDR_WIDTH-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic [7:0] aruser;
  logic arvalid;
  logic arready;

  logic [3:0] rid;
  logic [DATA_WIDTH-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // Scoreboard tags that travel beside a client's requests and W beats
  int unsigned artag;
  int unsigned awtag;
  int unsigned wtag;

  modport manager(
      output awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awuser, awvalid,
      input awready,
      output wdata, wstrb, wlast, wvalid,
      input wready,
      input bid, bresp, bvalid,
      output bready,
      output arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, aruser, arvalid,
      input arready,
      input rid, rdata, rresp, rlast, rvalid,
      output rready,
      output artag, awtag, wtag
  );

  modport subordinate(
      input awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awuser, awvalid,
      output awready,
      input wdata, wstrb, wlast, wvalid,
      output wready,
      output bid, bresp, bvalid,
      input bready,
      input arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, aruser, arvalid,
      output arready,
      output rid, rdata, rresp, rlast, rvalid,
      input rready
  );

  modport monitor(
      input awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awuser, awvalid,
      input awready, wdata, wstrb, wlast, wvalid, wready, bid, bresp, bvalid, bready,
      input arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, aruser, arvalid,
      input arready, rid, rdata, rresp, rlast, rvalid, rready
  );
endinterface
