// Keene-TLB top-level testbench
module tb_top;
  import tb_pkg::*;

  // Clocks and reset
  localparam int CLOCK_PERIOD = 10;
  logic clk = 1'b0;
  logic clk_free = 1'b0;
  logic neighbour_clk = 1'b0;
  bit instance_clock_run = 1'b1;
  bit neighbour_clock_own = 1'b0;
  real neighbour_ratio = 1.0;
  logic rst_n = 1'b0;
  logic rst_n_last = 1'b1;

  // The models see reset one cycle ahead of the design, so their VALIDs fall as rst_n falls and
  // rise in the first cycle after it rises
  logic rst_n_next = 1'b0;

  // Test selection
  string test_name = "";
  int unsigned seed = 1;
  longint unsigned watchdog_limit = 5_000_000;
  bit finished = 1'b0;

  // clk is clk_free gated by instance_clock_run, which the clock controller of the Q-Channel
  // tests clears. It stops low and starts again with a rising edge of clk_free, so no pulse is
  // cut short. The ring neighbours run on clk until a test gives them a clock of their own.
  always #(CLOCK_PERIOD / 2) begin
    clk_free = ~clk_free;
    if (clk_free ? instance_clock_run : clk) clk = ~clk;
    if (!neighbour_clock_own) neighbour_clk = clk;
  end

  // Own neighbour clock at neighbour_ratio times the instance's frequency. Each edge falls on
  // the whole time unit nearest to the exact one, from a phase offset taken from the seed, so the
  // average frequency is exact.
  initial begin
    longint start;
    longint edges;
    real half_period;
    wait (neighbour_clock_own);
    half_period = real'(CLOCK_PERIOD) / (2.0 * neighbour_ratio);
    start = longint'($time) + 1 + longint'(seed % 7);
    edges = 0;
    forever begin
      longint next;
      next = start + longint'($floor(real'(edges) * half_period + 0.5));
      if (next > longint'($time)) #(next - longint'($time));
      neighbour_clk = ~neighbour_clk;
      edges++;
    end
  end

  // Moves the ring model to a clock of its own, before the test starts traffic.
  // +neighbour_ratio overrides the ratio a test asks for.
  task automatic set_neighbour_clock(real ratio);
    void'($value$plusargs("neighbour_ratio=%f", ratio));
    neighbour_ratio = ratio;
    ring.own_clock  = 1'b1;
    ring.set_sync_stages(2, 2);
    neighbour_clock_own = 1'b1;
    $display("INFO neighbour clock at %0.3f times the instance clock", ratio);
  endtask

  always @(posedge clk) begin
    rst_n <= rst_n_next;
    rst_n_last <= rst_n;
    cycle <= cycle + 1;
  end

  // Buses
  tb_axi_if #(
      .ADDR_WIDTH(41),
      .DATA_WIDTH(128)
  ) client_bus[PORTS] ();
  tb_axi_if #(
      .ADDR_WIDTH(40),
      .DATA_WIDTH(128)
  ) down_bus[PORTS] ();
  tb_axi_if #(
      .ADDR_WIDTH(40),
      .DATA_WIDTH(64)
  ) table_bus ();

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;

  logic ring_in_req;
  logic ring_in_ack;
  logic [kt_pkg::RING_DATA_WIDTH-1:0] ring_in_data;
  logic ring_out_req;
  logic ring_out_ack;
  logic [kt_pkg::RING_DATA_WIDTH-1:0] ring_out_data;
  logic [kt_pkg::NODE_WIDTH-1:0] node_id;
  logic irq_secure;
  logic irq_normal;
  logic qreqn = 1'b1;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic test_enable = 1'b0;

  // QREQn stays high and test_enable low unless a test drives them. The ring model plays the
  // other three nodes, and the strap comes from +node_id or the seed.
  logic [1:0] node_strap = 2'd0;
  assign node_id = node_strap;

  // Raises ring_out_ack at the instance alone, for the Q-Channel wake-up test
  logic ring_out_ack_wake = 1'b0;

  // The table port has no lock, QoS or user signals
  assign table_bus.arlock = 1'b0;
  assign table_bus.arqos  = '0;
  assign table_bus.aruser = '0;
  assign table_bus.awlock = 1'b0;
  assign table_bus.awqos  = '0;
  assign table_bus.awuser = '0;

  // The slowest ring neighbour of the tests runs at a quarter of clk and answers as
  // kt_inv_ring_rx does, so the settle rule asks for (3 + 0) * 4 + 4 cycles
  localparam int RING_SETTLE = 16;

  kt_top #(
      .RING_SETTLE(RING_SETTLE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s0_awid(client_bus[0].awid),
      .s0_awaddr(client_bus[0].awaddr),
      .s0_awlen(client_bus[0].awlen),
      .s0_awsize(client_bus[0].awsize),
      .s0_awburst(client_bus[0].awburst),
      .s0_awlock(client_bus[0].awlock),
      .s0_awcache(client_bus[0].awcache),
      .s0_awprot(client_bus[0].awprot),
      .s0_awqos(client_bus[0].awqos),
      .s0_awuser(client_bus[0].awuser),
      .s0_awvalid(client_bus[0].awvalid),
      .s0_awready(client_bus[0].awready),
      .s0_wdata(client_bus[0].wdata),
      .s0_wstrb(client_bus[0].wstrb),
      .s0_wlast(client_bus[0].wlast),
      .s0_wvalid(client_bus[0].wvalid),
      .s0_wready(client_bus[0].wready),
      .s0_bid(client_bus[0].bid),
      .s0_bresp(client_bus[0].bresp),
      .s0_bvalid(client_bus[0].bvalid),
      .s0_bready(client_bus[0].bready),
      .s0_arid(client_bus[0].arid),
      .s0_araddr(client_bus[0].araddr),
      .s0_arlen(client_bus[0].arlen),
      .s0_arsize(client_bus[0].arsize),
      .s0_arburst(client_bus[0].arburst),
      .s0_arlock(client_bus[0].arlock),
      .s0_arcache(client_bus[0].arcache),
      .s0_arprot(client_bus[0].arprot),
      .s0_arqos(client_bus[0].arqos),
      .s0_aruser(client_bus[0].aruser),
      .s0_arvalid(client_bus[0].arvalid),
      .s0_arready(client_bus[0].arready),
      .s0_rid(client_bus[0].rid),
      .s0_rdata(client_bus[0].rdata),
      .s0_rresp(client_bus[0].rresp),
      .s0_rlast(client_bus[0].rlast),
      .s0_rvalid(client_bus[0].rvalid),
      .s0_rready(client_bus[0].rready),
      .s1_awid(client_bus[1].awid),
      .s1_awaddr(client_bus[1].awaddr),
      .s1_awlen(client_bus[1].awlen),
      .s1_awsize(client_bus[1].awsize),
      .s1_awburst(client_bus[1].awburst),
      .s1_awlock(client_bus[1].awlock),
      .s1_awcache(client_bus[1].awcache),
      .s1_awprot(client_bus[1].awprot),
      .s1_awqos(client_bus[1].awqos),
      .s1_awuser(client_bus[1].awuser),
      .s1_awvalid(client_bus[1].awvalid),
      .s1_awready(client_bus[1].awready),
      .s1_wdata(client_bus[1].wdata),
      .s1_wstrb(client_bus[1].wstrb),
      .s1_wlast(client_bus[1].wlast),
      .s1_wvalid(client_bus[1].wvalid),
      .s1_wready(client_bus[1].wready),
      .s1_bid(client_bus[1].bid),
      .s1_bresp(client_bus[1].bresp),
      .s1_bvalid(client_bus[1].bvalid),
      .s1_bready(client_bus[1].bready),
      .s1_arid(client_bus[1].arid),
      .s1_araddr(client_bus[1].araddr),
      .s1_arlen(client_bus[1].arlen),
      .s1_arsize(client_bus[1].arsize),
      .s1_arburst(client_bus[1].arburst),
      .s1_arlock(client_bus[1].arlock),
      .s1_arcache(client_bus[1].arcache),
      .s1_arprot(client_bus[1].arprot),
      .s1_arqos(client_bus[1].arqos),
      .s1_aruser(client_bus[1].aruser),
      .s1_arvalid(client_bus[1].arvalid),
      .s1_arready(client_bus[1].arready),
      .s1_rid(client_bus[1].rid),
      .s1_rdata(client_bus[1].rdata),
      .s1_rresp(client_bus[1].rresp),
      .s1_rlast(client_bus[1].rlast),
      .s1_rvalid(client_bus[1].rvalid),
      .s1_rready(client_bus[1].rready),
      .s2_awid(client_bus[2].awid),
      .s2_awaddr(client_bus[2].awaddr),
      .s2_awlen(client_bus[2].awlen),
      .s2_awsize(client_bus[2].awsize),
      .s2_awburst(client_bus[2].awburst),
      .s2_awlock(client_bus[2].awlock),
      .s2_awcache(client_bus[2].awcache),
      .s2_awprot(client_bus[2].awprot),
      .s2_awqos(client_bus[2].awqos),
      .s2_awuser(client_bus[2].awuser),
      .s2_awvalid(client_bus[2].awvalid),
      .s2_awready(client_bus[2].awready),
      .s2_wdata(client_bus[2].wdata),
      .s2_wstrb(client_bus[2].wstrb),
      .s2_wlast(client_bus[2].wlast),
      .s2_wvalid(client_bus[2].wvalid),
      .s2_wready(client_bus[2].wready),
      .s2_bid(client_bus[2].bid),
      .s2_bresp(client_bus[2].bresp),
      .s2_bvalid(client_bus[2].bvalid),
      .s2_bready(client_bus[2].bready),
      .s2_arid(client_bus[2].arid),
      .s2_araddr(client_bus[2].araddr),
      .s2_arlen(client_bus[2].arlen),
      .s2_arsize(client_bus[2].arsize),
      .s2_arburst(client_bus[2].arburst),
      .s2_arlock(client_bus[2].arlock),
      .s2_arcache(client_bus[2].arcache),
      .s2_arprot(client_bus[2].arprot),
      .s2_arqos(client_bus[2].arqos),
      .s2_aruser(client_bus[2].aruser),
      .s2_arvalid(client_bus[2].arvalid),
      .s2_arready(client_bus[2].arready),
      .s2_rid(client_bus[2].rid),
      .s2_rdata(client_bus[2].rdata),
      .s2_rresp(client_bus[2].rresp),
      .s2_rlast(client_bus[2].rlast),
      .s2_rvalid(client_bus[2].rvalid),
      .s2_rready(client_bus[2].rready),
      .s3_awid(client_bus[3].awid),
      .s3_awaddr(client_bus[3].awaddr),
      .s3_awlen(client_bus[3].awlen),
      .s3_awsize(client_bus[3].awsize),
      .s3_awburst(client_bus[3].awburst),
      .s3_awlock(client_bus[3].awlock),
      .s3_awcache(client_bus[3].awcache),
      .s3_awprot(client_bus[3].awprot),
      .s3_awqos(client_bus[3].awqos),
      .s3_awuser(client_bus[3].awuser),
      .s3_awvalid(client_bus[3].awvalid),
      .s3_awready(client_bus[3].awready),
      .s3_wdata(client_bus[3].wdata),
      .s3_wstrb(client_bus[3].wstrb),
      .s3_wlast(client_bus[3].wlast),
      .s3_wvalid(client_bus[3].wvalid),
      .s3_wready(client_bus[3].wready),
      .s3_bid(client_bus[3].bid),
      .s3_bresp(client_bus[3].bresp),
      .s3_bvalid(client_bus[3].bvalid),
      .s3_bready(client_bus[3].bready),
      .s3_arid(client_bus[3].arid),
      .s3_araddr(client_bus[3].araddr),
      .s3_arlen(client_bus[3].arlen),
      .s3_arsize(client_bus[3].arsize),
      .s3_arburst(client_bus[3].arburst),
      .s3_arlock(client_bus[3].arlock),
      .s3_arcache(client_bus[3].arcache),
      .s3_arprot(client_bus[3].arprot),
      .s3_arqos(client_bus[3].arqos),
      .s3_aruser(client_bus[3].aruser),
      .s3_arvalid(client_bus[3].arvalid),
      .s3_arready(client_bus[3].arready),
      .s3_rid(client_bus[3].rid),
      .s3_rdata(client_bus[3].rdata),
      .s3_rresp(client_bus[3].rresp),
      .s3_rlast(client_bus[3].rlast),
      .s3_rvalid(client_bus[3].rvalid),
      .s3_rready(client_bus[3].rready),
      .m0_awid(down_bus[0].awid),
      .m0_awaddr(down_bus[0].awaddr),
      .m0_awlen(down_bus[0].awlen),
      .m0_awsize(down_bus[0].awsize),
      .m0_awburst(down_bus[0].awburst),
      .m0_awlock(down_bus[0].awlock),
      .m0_awcache(down_bus[0].awcache),
      .m0_awprot(down_bus[0].awprot),
      .m0_awqos(down_bus[0].awqos),
      .m0_awuser(down_bus[0].awuser),
      .m0_awvalid(down_bus[0].awvalid),
      .m0_awready(down_bus[0].awready),
      .m0_wdata(down_bus[0].wdata),
      .m0_wstrb(down_bus[0].wstrb),
      .m0_wlast(down_bus[0].wlast),
      .m0_wvalid(down_bus[0].wvalid),
      .m0_wready(down_bus[0].wready),
      .m0_bid(down_bus[0].bid),
      .m0_bresp(down_bus[0].bresp),
      .m0_bvalid(down_bus[0].bvalid),
      .m0_bready(down_bus[0].bready),
      .m0_arid(down_bus[0].arid),
      .m0_araddr(down_bus[0].araddr),
      .m0_arlen(down_bus[0].arlen),
      .m0_arsize(down_bus[0].arsize),
      .m0_arburst(down_bus[0].arburst),
      .m0_arlock(down_bus[0].arlock),
      .m0_arcache(down_bus[0].arcache),
      .m0_arprot(down_bus[0].arprot),
      .m0_arqos(down_bus[0].arqos),
      .m0_aruser(down_bus[0].aruser),
      .m0_arvalid(down_bus[0].arvalid),
      .m0_arready(down_bus[0].arready),
      .m0_rid(down_bus[0].rid),
      .m0_rdata(down_bus[0].rdata),
      .m0_rresp(down_bus[0].rresp),
      .m0_rlast(down_bus[0].rlast),
      .m0_rvalid(down_bus[0].rvalid),
      .m0_rready(down_bus[0].rready),
      .m1_awid(down_bus[1].awid),
      .m1_awaddr(down_bus[1].awaddr),
      .m1_awlen(down_bus[1].awlen),
      .m1_awsize(down_bus[1].awsize),
      .m1_awburst(down_bus[1].awburst),
      .m1_awlock(down_bus[1].awlock),
      .m1_awcache(down_bus[1].awcache),
      .m1_awprot(down_bus[1].awprot),
      .m1_awqos(down_bus[1].awqos),
      .m1_awuser(down_bus[1].awuser),
      .m1_awvalid(down_bus[1].awvalid),
      .m1_awready(down_bus[1].awready),
      .m1_wdata(down_bus[1].wdata),
      .m1_wstrb(down_bus[1].wstrb),
      .m1_wlast(down_bus[1].wlast),
      .m1_wvalid(down_bus[1].wvalid),
      .m1_wready(down_bus[1].wready),
      .m1_bid(down_bus[1].bid),
      .m1_bresp(down_bus[1].bresp),
      .m1_bvalid(down_bus[1].bvalid),
      .m1_bready(down_bus[1].bready),
      .m1_arid(down_bus[1].arid),
      .m1_araddr(down_bus[1].araddr),
      .m1_arlen(down_bus[1].arlen),
      .m1_arsize(down_bus[1].arsize),
      .m1_arburst(down_bus[1].arburst),
      .m1_arlock(down_bus[1].arlock),
      .m1_arcache(down_bus[1].arcache),
      .m1_arprot(down_bus[1].arprot),
      .m1_arqos(down_bus[1].arqos),
      .m1_aruser(down_bus[1].aruser),
      .m1_arvalid(down_bus[1].arvalid),
      .m1_arready(down_bus[1].arready),
      .m1_rid(down_bus[1].rid),
      .m1_rdata(down_bus[1].rdata),
      .m1_rresp(down_bus[1].rresp),
      .m1_rlast(down_bus[1].rlast),
      .m1_rvalid(down_bus[1].rvalid),
      .m1_rready(down_bus[1].rready),
      .m2_awid(down_bus[2].awid),
      .m2_awaddr(down_bus[2].awaddr),
      .m2_awlen(down_bus[2].awlen),
      .m2_awsize(down_bus[2].awsize),
      .m2_awburst(down_bus[2].awburst),
      .m2_awlock(down_bus[2].awlock),
      .m2_awcache(down_bus[2].awcache),
      .m2_awprot(down_bus[2].awprot),
      .m2_awqos(down_bus[2].awqos),
      .m2_awuser(down_bus[2].awuser),
      .m2_awvalid(down_bus[2].awvalid),
      .m2_awready(down_bus[2].awready),
      .m2_wdata(down_bus[2].wdata),
      .m2_wstrb(down_bus[2].wstrb),
      .m2_wlast(down_bus[2].wlast),
      .m2_wvalid(down_bus[2].wvalid),
      .m2_wready(down_bus[2].wready),
      .m2_bid(down_bus[2].bid),
      .m2_bresp(down_bus[2].bresp),
      .m2_bvalid(down_bus[2].bvalid),
      .m2_bready(down_bus[2].bready),
      .m2_arid(down_bus[2].arid),
      .m2_araddr(down_bus[2].araddr),
      .m2_arlen(down_bus[2].arlen),
      .m2_arsize(down_bus[2].arsize),
      .m2_arburst(down_bus[2].arburst),
      .m2_arlock(down_bus[2].arlock),
      .m2_arcache(down_bus[2].arcache),
      .m2_arprot(down_bus[2].arprot),
      .m2_arqos(down_bus[2].arqos),
      .m2_aruser(down_bus[2].aruser),
      .m2_arvalid(down_bus[2].arvalid),
      .m2_arready(down_bus[2].arready),
      .m2_rid(down_bus[2].rid),
      .m2_rdata(down_bus[2].rdata),
      .m2_rresp(down_bus[2].rresp),
      .m2_rlast(down_bus[2].rlast),
      .m2_rvalid(down_bus[2].rvalid),
      .m2_rready(down_bus[2].rready),
      .m3_awid(down_bus[3].awid),
      .m3_awaddr(down_bus[3].awaddr),
      .m3_awlen(down_bus[3].awlen),
      .m3_awsize(down_bus[3].awsize),
      .m3_awburst(down_bus[3].awburst),
      .m3_awlock(down_bus[3].awlock),
      .m3_awcache(down_bus[3].awcache),
      .m3_awprot(down_bus[3].awprot),
      .m3_awqos(down_bus[3].awqos),
      .m3_awuser(down_bus[3].awuser),
      .m3_awvalid(down_bus[3].awvalid),
      .m3_awready(down_bus[3].awready),
      .m3_wdata(down_bus[3].wdata),
      .m3_wstrb(down_bus[3].wstrb),
      .m3_wlast(down_bus[3].wlast),
      .m3_wvalid(down_bus[3].wvalid),
      .m3_wready(down_bus[3].wready),
      .m3_bid(down_bus[3].bid),
      .m3_bresp(down_bus[3].bresp),
      .m3_bvalid(down_bus[3].bvalid),
      .m3_bready(down_bus[3].bready),
      .m3_arid(down_bus[3].arid),
      .m3_araddr(down_bus[3].araddr),
      .m3_arlen(down_bus[3].arlen),
      .m3_arsize(down_bus[3].arsize),
      .m3_arburst(down_bus[3].arburst),
      .m3_arlock(down_bus[3].arlock),
      .m3_arcache(down_bus[3].arcache),
      .m3_arprot(down_bus[3].arprot),
      .m3_arqos(down_bus[3].arqos),
      .m3_aruser(down_bus[3].aruser),
      .m3_arvalid(down_bus[3].arvalid),
      .m3_arready(down_bus[3].arready),
      .m3_rid(down_bus[3].rid),
      .m3_rdata(down_bus[3].rdata),
      .m3_rresp(down_bus[3].rresp),
      .m3_rlast(down_bus[3].rlast),
      .m3_rvalid(down_bus[3].rvalid),
      .m3_rready(down_bus[3].rready),
      .t_arid(table_bus.arid),
      .t_araddr(table_bus.araddr),
      .t_arlen(table_bus.arlen),
      .t_arsize(table_bus.arsize),
      .t_arburst(table_bus.arburst),
      .t_arcache(table_bus.arcache),
      .t_arprot(table_bus.arprot),
      .t_arvalid(table_bus.arvalid),
      .t_arready(table_bus.arready),
      .t_rid(table_bus.rid),
      .t_rdata(table_bus.rdata),
      .t_rresp(table_bus.rresp),
      .t_rlast(table_bus.rlast),
      .t_rvalid(table_bus.rvalid),
      .t_rready(table_bus.rready),
      .t_awid(table_bus.awid),
      .t_awaddr(table_bus.awaddr),
      .t_awlen(table_bus.awlen),
      .t_awsize(table_bus.awsize),
      .t_awburst(table_bus.awburst),
      .t_awcache(table_bus.awcache),
      .t_awprot(table_bus.awprot),
      .t_awvalid(table_bus.awvalid),
      .t_awready(table_bus.awready),
      .t_wdata(table_bus.wdata),
      .t_wstrb(table_bus.wstrb),
      .t_wlast(table_bus.wlast),
      .t_wvalid(table_bus.wvalid),
      .t_wready(table_bus.wready),
      .t_bid(table_bus.bid),
      .t_bresp(table_bus.bresp),
      .t_bvalid(table_bus.bvalid),
      .t_bready(table_bus.bready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .ring_in_req(ring_in_req),
      .ring_in_ack(ring_in_ack),
      .ring_in_data(ring_in_data),
      .ring_out_req(ring_out_req),
      .ring_out_ack(ring_out_ack || ring_out_ack_wake),
      .ring_out_data(ring_out_data),
      .node_id(node_id),
      .irq_secure(irq_secure),
      .irq_normal(irq_normal),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .qactive(qactive),
      .test_enable(test_enable)
  );

  // Models and protocol checkers
  for (genvar port = 0; port < PORTS; port++) begin : port_gen
    tb_axi_client #(
        .PORT(port)
    ) client (
        .clk(clk),
        .reset_n(rst_n_next),
        .bus(client_bus[port])
    );

    tb_axi_memory memory (
        .clk(clk),
        .reset_n(rst_n_next),
        .bus(down_bus[port])
    );

    tb_axi_checker #(
        .KIND("s"),
        .PORT(port)
    ) client_checker (
        .clk  (clk),
        .rst_n(rst_n),
        .bus  (client_bus[port])
    );

    tb_axi_checker #(
        .KIND("m"),
        .PORT(port)
    ) down_checker (
        .clk  (clk),
        .rst_n(rst_n),
        .bus  (down_bus[port])
    );
  end

  tb_table_memory table_memory (
      .clk(clk),
      .reset_n(rst_n_next),
      .bus(table_bus)
  );

  tb_axi_checker #(
      .KIND("t")
  ) table_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (table_bus)
  );

  tb_apb_requester apb (
      .clk(clk),
      .reset_n(rst_n_next),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .paddr(apb_paddr),
      .pwdata(apb_pwdata),
      .pstrb(apb_pstrb),
      .pprot(apb_pprot),
      .pready(apb_pready),
      .prdata(apb_prdata),
      .pslverr(apb_pslverr)
  );

  `include "tb_signature.svh"
  `include "tb_scoreboard.svh"
  `include "tb_environment.svh"
  `include "tb_invariants.svh"
  `include "tb_fault_scoreboard.svh"
  `include "tb_qchannel.svh"

tb_ring_model #(
      .INSTANCE_PERIOD(CLOCK_PERIOD),
      .INSTANCE_SETTLE(RING_SETTLE)
  ) ring (
      .clk(clk),
      .neighbour_clk(neighbour_clk),
      .instance_rst_n(rst_n),
      .node_id(node_id),
      .open_work_since(open_work_since),
      .in_req(ring_in_req),
      .in_ack(ring_in_ack),
      .in_data(ring_in_data),
      .out_req(ring_out_req),
      .out_ack(ring_out_ack),
      .out_data(ring_out_data)
  );

  // VALID and READY outputs of each port, and the requests a client presents
  logic [9:0] port_handshakes[PORTS];
  logic [PORTS-1:0] client_presents;

  for (genvar port = 0; port < PORTS; port++) begin : view_gen
    assign port_handshakes[port] = {
      client_bus[port].awready,
      client_bus[port].wready,
      client_bus[port].bvalid,
      client_bus[port].arready,
      client_bus[port].rvalid,
      down_bus[port].awvalid,
      down_bus[port].wvalid,
      down_bus[port].bready,
      down_bus[port].arvalid,
      down_bus[port].rready
    };
    assign client_presents[port] = client_bus[port].arvalid && client_bus[port].awvalid;
  end

  // Scoreboard monitors, client side first so a request is known before it shows downstream
  for (genvar port = 0; port < PORTS; port++) begin : monitor_gen
    always @(posedge clk) begin
      if (rst_n) begin
        if (client_bus[port].arvalid && client_bus[port].arready) begin
          client_request(port, 1'b0, client_bus[port].artag, client_bus[port].arid,
                         client_bus[port].araddr);
        end
        if (client_bus[port].awvalid && client_bus[port].awready) begin
          client_request(port, 1'b1, client_bus[port].awtag, client_bus[port].awid,
                         client_bus[port].awaddr);
        end
        if (client_bus[port].wvalid && client_bus[port].wready) begin
          client_write_beat(port, client_bus[port].wtag, client_bus[port].wlast);
        end

        if (down_bus[port].arvalid) begin
          down_request(port, 1'b0, down_bus[port].arready,
                       '{
                           tag: 0,
                           id: down_bus[port].arid,
                           addr: {1'b0, down_bus[port].araddr},
                           len: down_bus[port].arlen,
                           size: down_bus[port].arsize,
                           burst: down_bus[port].arburst,
                           lock: down_bus[port].arlock,
                           cache: down_bus[port].arcache,
                           prot: down_bus[port].arprot,
                           qos: down_bus[port].arqos,
                           user: down_bus[port].aruser
                       });
        end
        if (down_bus[port].awvalid) begin
          down_request(port, 1'b1, down_bus[port].awready,
                       '{
                           tag: 0,
                           id: down_bus[port].awid,
                           addr: {1'b0, down_bus[port].awaddr},
                           len: down_bus[port].awlen,
                           size: down_bus[port].awsize,
                           burst: down_bus[port].awburst,
                           lock: down_bus[port].awlock,
                           cache: down_bus[port].awcache,
                           prot: down_bus[port].awprot,
                           qos: down_bus[port].awqos,
                           user: down_bus[port].awuser
                       });
        end
        if (down_bus[port].wvalid && down_bus[port].wready) begin
          down_write_beat(port,
                          '{
                              tag: 0,
                              data: down_bus[port].wdata,
                              strb: down_bus[port].wstrb,
                              last: down_bus[port].wlast
                          });
        end

        if (client_bus[port].rvalid && client_bus[port].rready) begin
          client_read_beat(port, client_bus[port].rid, client_bus[port].rdata,
                           client_bus[port].rresp, client_bus[port].rlast);
        end
        if (client_bus[port].bvalid && client_bus[port].bready) begin
          client_write_response(port, client_bus[port].bid, client_bus[port].bresp);
        end
      end
    end
  end

  // Table-port reads per world
  always @(posedge clk) begin
    if (rst_n && table_bus.arvalid && table_bus.arready) begin
      table_reads++;
      table_reads_world[table_bus.arprot[1]]++;
    end
  end

  // Outputs at rest, and every output from the second cycle of reset on
  always @(posedge clk) begin
    if (!rst_n && !rst_n_last) check_reset_outputs();
    fold_errors();
  end

  // Test dispatch. Each test body runs in a process of its own, so the
  // simulator builds every test as a separate function instead of one very
  // large one.
  bit test_started = 1'b0;
  bit test_claimed = 1'b0;
  bit test_ended = 1'b0;

  `define KT_TEST(name) \
  initial begin \
    wait (test_started); \
    if (base_test(test_name) == `"name`") begin \
      test_claimed = 1'b1; \
      void'($urandom(seed)); \
      test_``name(); \
      test_ended = 1'b1; \
    end \
  end

  `include "tb_stimulus.svh"
  `include "tb_random_tests.svh"
  `include "kt_tests_directed.svh"
  `include "kt_tests_ring.svh"
  `include "kt_tests_inv.svh"
  `include "kt_tests_stale.svh"
  `include "kt_tests_fault.svh"
  `include "kt_tests_raster.svh"
  `include "kt_tests_descriptor.svh"
  `include "kt_tests_power.svh"
  `include "kt_tests_progress.svh"
  `include "kt_tests_ring_reset.svh"

  // Test dispatch
  always @(posedge clk) begin
    if (cycle >= watchdog_limit && !finished) begin
      finished = 1'b1;
      $display("RESULT %s FAIL watchdog", test_name);
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "none";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 5_000_000;
    if (!$value$plusargs("node_id=%d", node_strap)) node_strap = 2'(seed);
    void'($urandom(seed));
    $display("TEST %s seed %0d", test_name, seed);

    test_started = 1'b1;
    #1;
    if (!test_claimed) fail($sformatf("unknown test %s", test_name));
    else wait (test_ended);
    finish_test();
  end

endmodule
