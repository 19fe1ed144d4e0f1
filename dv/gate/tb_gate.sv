// Gate-level testbench of kt_top for Icarus Verilog
`timescale 1ns / 1ps
module tb_gate;

  // Run
  localparam int PORTS = 4;
  localparam int IDS = 8;
  localparam int WINDOWS = 4;
  localparam int RESET_CYCLES = 20;
  localparam int FIRST_PHASE = 24;
  localparam int TRANSACTIONS = 36;
  localparam int WATCHDOG = 200000;

  // Width of a ring message, RING_DATA_WIDTH of kt_pkg
  localparam int RING_WIDTH = 89;

  // Table memory and address map
  localparam logic [39:0] TABLE_BASE = 40'h00_4000_0000;
  localparam int TABLE_WORDS = 131072;
  localparam logic [40:0] GUEST_TABLE_BASE = 41'h0_1000_0000;

  // PTE flags: pointer, stage-1 leaf (V R W A D) and stage-2 leaf (V R W U A D)
  localparam logic [7:0] POINTER = 8'h01;
  localparam logic [7:0] S1_LEAF = 8'hc7;
  localparam logic [7:0] S2_LEAF = 8'hd7;

  // Registers
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STRTAB_BASE_LO = 12'h010;
  localparam logic [11:0] REG_STRTAB_BASE_HI = 12'h014;
  localparam logic [11:0] REG_STRTAB_SIZE = 12'h018;
  localparam logic [11:0] REG_CMD_ADDR = 12'h020;
  localparam logic [11:0] REG_CMD_CTX = 12'h024;
  localparam logic [11:0] REG_CMD_OP = 12'h028;
  localparam logic [11:0] REG_CMD_STATUS = 12'h02c;
  localparam logic [11:0] REG_SYNC_COUNT = 12'h030;
  localparam logic [31:0] ID_VALUE = 32'h4b54_0100;
  localparam logic [3:0] OP_INV_S1_ADDR = 4'd1;
  localparam logic [3:0] OP_SYNC = 4'd9;

  // Clock, reset and verdict
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  integer errors = 0;
  integer x_errors = 0;
  integer reset_edges = 0;
  reg out_of_reset = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 500 == 0) $display("INFO cycle %0d", cycle);
    if (!rst_n) reset_edges <= reset_edges + 1;
    if (cycle >= WATCHDOG) begin
      $display("ERROR watchdog: %0d cycles", cycle);
      $display("RESULT tb_gate FAIL watchdog");
      $finish;
    end
  end

  task automatic fail(input [8*120-1:0] message);
    errors = errors + 1;
    if (errors <= 50) $display("ERROR %0d %0s", cycle, message);
  endtask

  // Client ports, driven by the testbench
  reg [PORTS*4-1:0] s_awid;
  reg [PORTS*41-1:0] s_awaddr;
  reg [PORTS*8-1:0] s_awlen;
  reg [PORTS*3-1:0] s_awsize;
  reg [PORTS*2-1:0] s_awburst;
  reg [PORTS*3-1:0] s_awprot;
  reg [PORTS*8-1:0] s_awuser;
  reg [PORTS-1:0] s_awvalid;
  reg [PORTS*128-1:0] s_wdata;
  reg [PORTS-1:0] s_wlast;
  reg [PORTS-1:0] s_wvalid;
  reg [PORTS-1:0] s_bready;
  reg [PORTS*4-1:0] s_arid;
  reg [PORTS*41-1:0] s_araddr;
  reg [PORTS*8-1:0] s_arlen;
  reg [PORTS*3-1:0] s_arsize;
  reg [PORTS*2-1:0] s_arburst;
  reg [PORTS*3-1:0] s_arprot;
  reg [PORTS*8-1:0] s_aruser;
  reg [PORTS-1:0] s_arvalid;
  reg [PORTS-1:0] s_rready;

  // Client ports, driven by the design
  wire [PORTS-1:0] s_awready_w;
  wire [PORTS-1:0] s_wready_w;
  wire [PORTS*4-1:0] s_bid_w;
  wire [PORTS*2-1:0] s_bresp_w;
  wire [PORTS-1:0] s_bvalid_w;
  wire [PORTS-1:0] s_arready_w;
  wire [PORTS*4-1:0] s_rid_w;
  wire [PORTS*128-1:0] s_rdata_w;
  wire [PORTS*2-1:0] s_rresp_w;
  wire [PORTS-1:0] s_rlast_w;
  wire [PORTS-1:0] s_rvalid_w;

  // Downstream ports, driven by the design
  wire [PORTS*4-1:0] m_awid_w;
  wire [PORTS*40-1:0] m_awaddr_w;
  wire [PORTS*8-1:0] m_awlen_w;
  wire [PORTS*3-1:0] m_awsize_w;
  wire [PORTS*2-1:0] m_awburst_w;
  wire [PORTS-1:0] m_awlock_w;
  wire [PORTS*4-1:0] m_awcache_w;
  wire [PORTS*3-1:0] m_awprot_w;
  wire [PORTS*4-1:0] m_awqos_w;
  wire [PORTS*8-1:0] m_awuser_w;
  wire [PORTS-1:0] m_awvalid_w;
  wire [PORTS*128-1:0] m_wdata_w;
  wire [PORTS*16-1:0] m_wstrb_w;
  wire [PORTS-1:0] m_wlast_w;
  wire [PORTS-1:0] m_wvalid_w;
  wire [PORTS-1:0] m_bready_w;
  wire [PORTS*4-1:0] m_arid_w;
  wire [PORTS*40-1:0] m_araddr_w;
  wire [PORTS*8-1:0] m_arlen_w;
  wire [PORTS*3-1:0] m_arsize_w;
  wire [PORTS*2-1:0] m_arburst_w;
  wire [PORTS-1:0] m_arlock_w;
  wire [PORTS*4-1:0] m_arcache_w;
  wire [PORTS*3-1:0] m_arprot_w;
  wire [PORTS*4-1:0] m_arqos_w;
  wire [PORTS*8-1:0] m_aruser_w;
  wire [PORTS-1:0] m_arvalid_w;
  wire [PORTS-1:0] m_rready_w;

  // Downstream ports, driven by the testbench
  reg [PORTS-1:0] m_awready;
  reg [PORTS-1:0] m_wready;
  reg [PORTS*4-1:0] m_bid;
  reg [PORTS-1:0] m_bvalid;
  reg [PORTS-1:0] m_arready;
  reg [PORTS*4-1:0] m_rid;
  reg [PORTS*128-1:0] m_rdata;
  reg [PORTS-1:0] m_rlast;
  reg [PORTS-1:0] m_rvalid;

  // Table port
  wire [3:0] t_arid_w;
  wire [39:0] t_araddr_w;
  wire [7:0] t_arlen_w;
  wire [2:0] t_arsize_w;
  wire [1:0] t_arburst_w;
  wire [3:0] t_arcache_w;
  wire [2:0] t_arprot_w;
  wire t_arvalid_w;
  reg t_arready;
  reg [3:0] t_rid;
  reg [63:0] t_rdata;
  reg t_rlast;
  reg t_rvalid;
  wire t_rready_w;
  wire [3:0] t_awid_w;
  wire [39:0] t_awaddr_w;
  wire [7:0] t_awlen_w;
  wire [2:0] t_awsize_w;
  wire [1:0] t_awburst_w;
  wire [3:0] t_awcache_w;
  wire [2:0] t_awprot_w;
  wire t_awvalid_w;
  wire [63:0] t_wdata_w;
  wire [7:0] t_wstrb_w;
  wire t_wlast_w;
  wire t_wvalid_w;
  wire t_bready_w;

  // APB
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [11:0] apb_paddr;
  reg [31:0] apb_pwdata;
  reg [2:0] apb_pprot;
  wire apb_pready_w;
  wire [31:0] apb_prdata_w;
  wire apb_pslverr_w;

  // Ring looped back, as for a standalone instance
  wire ring_out_req_w;
  wire ring_in_ack_w;
  wire [RING_WIDTH-1:0] ring_out_data_w;

  // Interrupts and Q-Channel
  wire irq_secure_w;
  wire irq_normal_w;
  wire qacceptn_w;
  wire qdeny_w;
  wire qactive_w;

  kt_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s0_awid(s_awid[0*4+:4]),
      .s0_awaddr(s_awaddr[0*41+:41]),
      .s0_awlen(s_awlen[0*8+:8]),
      .s0_awsize(s_awsize[0*3+:3]),
      .s0_awburst(s_awburst[0*2+:2]),
      .s0_awlock(1'b0),
      .s0_awcache(4'b0011),
      .s0_awprot(s_awprot[0*3+:3]),
      .s0_awqos(4'd0),
      .s0_awuser(s_awuser[0*8+:8]),
      .s0_awvalid(s_awvalid[0]),
      .s0_awready(s_awready_w[0]),
      .s0_wdata(s_wdata[0*128+:128]),
      .s0_wstrb(16'hffff),
      .s0_wlast(s_wlast[0]),
      .s0_wvalid(s_wvalid[0]),
      .s0_wready(s_wready_w[0]),
      .s0_bid(s_bid_w[0*4+:4]),
      .s0_bresp(s_bresp_w[0*2+:2]),
      .s0_bvalid(s_bvalid_w[0]),
      .s0_bready(s_bready[0]),
      .s0_arid(s_arid[0*4+:4]),
      .s0_araddr(s_araddr[0*41+:41]),
      .s0_arlen(s_arlen[0*8+:8]),
      .s0_arsize(s_arsize[0*3+:3]),
      .s0_arburst(s_arburst[0*2+:2]),
      .s0_arlock(1'b0),
      .s0_arcache(4'b0011),
      .s0_arprot(s_arprot[0*3+:3]),
      .s0_arqos(4'd0),
      .s0_aruser(s_aruser[0*8+:8]),
      .s0_arvalid(s_arvalid[0]),
      .s0_arready(s_arready_w[0]),
      .s0_rid(s_rid_w[0*4+:4]),
      .s0_rdata(s_rdata_w[0*128+:128]),
      .s0_rresp(s_rresp_w[0*2+:2]),
      .s0_rlast(s_rlast_w[0]),
      .s0_rvalid(s_rvalid_w[0]),
      .s0_rready(s_rready[0]),
      .s1_awid(s_awid[1*4+:4]),
      .s1_awaddr(s_awaddr[1*41+:41]),
      .s1_awlen(s_awlen[1*8+:8]),
      .s1_awsize(s_awsize[1*3+:3]),
      .s1_awburst(s_awburst[1*2+:2]),
      .s1_awlock(1'b0),
      .s1_awcache(4'b0011),
      .s1_awprot(s_awprot[1*3+:3]),
      .s1_awqos(4'd1),
      .s1_awuser(s_awuser[1*8+:8]),
      .s1_awvalid(s_awvalid[1]),
      .s1_awready(s_awready_w[1]),
      .s1_wdata(s_wdata[1*128+:128]),
      .s1_wstrb(16'hffff),
      .s1_wlast(s_wlast[1]),
      .s1_wvalid(s_wvalid[1]),
      .s1_wready(s_wready_w[1]),
      .s1_bid(s_bid_w[1*4+:4]),
      .s1_bresp(s_bresp_w[1*2+:2]),
      .s1_bvalid(s_bvalid_w[1]),
      .s1_bready(s_bready[1]),
      .s1_arid(s_arid[1*4+:4]),
      .s1_araddr(s_araddr[1*41+:41]),
      .s1_arlen(s_arlen[1*8+:8]),
      .s1_arsize(s_arsize[1*3+:3]),
      .s1_arburst(s_arburst[1*2+:2]),
      .s1_arlock(1'b0),
      .s1_arcache(4'b0011),
      .s1_arprot(s_arprot[1*3+:3]),
      .s1_arqos(4'd1),
      .s1_aruser(s_aruser[1*8+:8]),
      .s1_arvalid(s_arvalid[1]),
      .s1_arready(s_arready_w[1]),
      .s1_rid(s_rid_w[1*4+:4]),
      .s1_rdata(s_rdata_w[1*128+:128]),
      .s1_rresp(s_rresp_w[1*2+:2]),
      .s1_rlast(s_rlast_w[1]),
      .s1_rvalid(s_rvalid_w[1]),
      .s1_rready(s_rready[1]),
      .s2_awid(s_awid[2*4+:4]),
      .s2_awaddr(s_awaddr[2*41+:41]),
      .s2_awlen(s_awlen[2*8+:8]),
      .s2_awsize(s_awsize[2*3+:3]),
      .s2_awburst(s_awburst[2*2+:2]),
      .s2_awlock(1'b0),
      .s2_awcache(4'b0011),
      .s2_awprot(s_awprot[2*3+:3]),
      .s2_awqos(4'd2),
      .s2_awuser(s_awuser[2*8+:8]),
      .s2_awvalid(s_awvalid[2]),
      .s2_awready(s_awready_w[2]),
      .s2_wdata(s_wdata[2*128+:128]),
      .s2_wstrb(16'hffff),
      .s2_wlast(s_wlast[2]),
      .s2_wvalid(s_wvalid[2]),
      .s2_wready(s_wready_w[2]),
      .s2_bid(s_bid_w[2*4+:4]),
      .s2_bresp(s_bresp_w[2*2+:2]),
      .s2_bvalid(s_bvalid_w[2]),
      .s2_bready(s_bready[2]),
      .s2_arid(s_arid[2*4+:4]),
      .s2_araddr(s_araddr[2*41+:41]),
      .s2_arlen(s_arlen[2*8+:8]),
      .s2_arsize(s_arsize[2*3+:3]),
      .s2_arburst(s_arburst[2*2+:2]),
      .s2_arlock(1'b0),
      .s2_arcache(4'b0011),
      .s2_arprot(s_arprot[2*3+:3]),
      .s2_arqos(4'd2),
      .s2_aruser(s_aruser[2*8+:8]),
      .s2_arvalid(s_arvalid[2]),
      .s2_arready(s_arready_w[2]),
      .s2_rid(s_rid_w[2*4+:4]),
      .s2_rdata(s_rdata_w[2*128+:128]),
      .s2_rresp(s_rresp_w[2*2+:2]),
      .s2_rlast(s_rlast_w[2]),
      .s2_rvalid(s_rvalid_w[2]),
      .s2_rready(s_rready[2]),
      .s3_awid(s_awid[3*4+:4]),
      .s3_awaddr(s_awaddr[3*41+:41]),
      .s3_awlen(s_awlen[3*8+:8]),
      .s3_awsize(s_awsize[3*3+:3]),
      .s3_awburst(s_awburst[3*2+:2]),
      .s3_awlock(1'b0),
      .s3_awcache(4'b0011),
      .s3_awprot(s_awprot[3*3+:3]),
      .s3_awqos(4'd3),
      .s3_awuser(s_awuser[3*8+:8]),
      .s3_awvalid(s_awvalid[3]),
      .s3_awready(s_awready_w[3]),
      .s3_wdata(s_wdata[3*128+:128]),
      .s3_wstrb(16'hffff),
      .s3_wlast(s_wlast[3]),
      .s3_wvalid(s_wvalid[3]),
      .s3_wready(s_wready_w[3]),
      .s3_bid(s_bid_w[3*4+:4]),
      .s3_bresp(s_bresp_w[3*2+:2]),
      .s3_bvalid(s_bvalid_w[3]),
      .s3_bready(s_bready[3]),
      .s3_arid(s_arid[3*4+:4]),
      .s3_araddr(s_araddr[3*41+:41]),
      .s3_arlen(s_arlen[3*8+:8]),
      .s3_arsize(s_arsize[3*3+:3]),
      .s3_arburst(s_arburst[3*2+:2]),
      .s3_arlock(1'b0),
      .s3_arcache(4'b0011),
      .s3_arprot(s_arprot[3*3+:3]),
      .s3_arqos(4'd3),
      .s3_aruser(s_aruser[3*8+:8]),
      .s3_arvalid(s_arvalid[3]),
      .s3_arready(s_arready_w[3]),
      .s3_rid(s_rid_w[3*4+:4]),
      .s3_rdata(s_rdata_w[3*128+:128]),
      .s3_rresp(s_rresp_w[3*2+:2]),
      .s3_rlast(s_rlast_w[3]),
      .s3_rvalid(s_rvalid_w[3]),
      .s3_rready(s_rready[3]),
      .m0_awid(m_awid_w[0*4+:4]),
      .m0_awaddr(m_awaddr_w[0*40+:40]),
      .m0_awlen(m_awlen_w[0*8+:8]),
      .m0_awsize(m_awsize_w[0*3+:3]),
      .m0_awburst(m_awburst_w[0*2+:2]),
      .m0_awlock(m_awlock_w[0]),
      .m0_awcache(m_awcache_w[0*4+:4]),
      .m0_awprot(m_awprot_w[0*3+:3]),
      .m0_awqos(m_awqos_w[0*4+:4]),
      .m0_awuser(m_awuser_w[0*8+:8]),
      .m0_awvalid(m_awvalid_w[0]),
      .m0_awready(m_awready[0]),
      .m0_wdata(m_wdata_w[0*128+:128]),
      .m0_wstrb(m_wstrb_w[0*16+:16]),
      .m0_wlast(m_wlast_w[0]),
      .m0_wvalid(m_wvalid_w[0]),
      .m0_wready(m_wready[0]),
      .m0_bid(m_bid[0*4+:4]),
      .m0_bresp(2'b00),
      .m0_bvalid(m_bvalid[0]),
      .m0_bready(m_bready_w[0]),
      .m0_arid(m_arid_w[0*4+:4]),
      .m0_araddr(m_araddr_w[0*40+:40]),
      .m0_arlen(m_arlen_w[0*8+:8]),
      .m0_arsize(m_arsize_w[0*3+:3]),
      .m0_arburst(m_arburst_w[0*2+:2]),
      .m0_arlock(m_arlock_w[0]),
      .m0_arcache(m_arcache_w[0*4+:4]),
      .m0_arprot(m_arprot_w[0*3+:3]),
      .m0_arqos(m_arqos_w[0*4+:4]),
      .m0_aruser(m_aruser_w[0*8+:8]),
      .m0_arvalid(m_arvalid_w[0]),
      .m0_arready(m_arready[0]),
      .m0_rid(m_rid[0*4+:4]),
      .m0_rdata(m_rdata[0*128+:128]),
      .m0_rresp(2'b00),
      .m0_rlast(m_rlast[0]),
      .m0_rvalid(m_rvalid[0]),
      .m0_rready(m_rready_w[0]),
      .m1_awid(m_awid_w[1*4+:4]),
      .m1_awaddr(m_awaddr_w[1*40+:40]),
      .m1_awlen(m_awlen_w[1*8+:8]),
      .m1_awsize(m_awsize_w[1*3+:3]),
      .m1_awburst(m_awburst_w[1*2+:2]),
      .m1_awlock(m_awlock_w[1]),
      .m1_awcache(m_awcache_w[1*4+:4]),
      .m1_awprot(m_awprot_w[1*3+:3]),
      .m1_awqos(m_awqos_w[1*4+:4]),
      .m1_awuser(m_awuser_w[1*8+:8]),
      .m1_awvalid(m_awvalid_w[1]),
      .m1_awready(m_awready[1]),
      .m1_wdata(m_wdata_w[1*128+:128]),
      .m1_wstrb(m_wstrb_w[1*16+:16]),
      .m1_wlast(m_wlast_w[1]),
      .m1_wvalid(m_wvalid_w[1]),
      .m1_wready(m_wready[1]),
      .m1_bid(m_bid[1*4+:4]),
      .m1_bresp(2'b00),
      .m1_bvalid(m_bvalid[1]),
      .m1_bready(m_bready_w[1]),
      .m1_arid(m_arid_w[1*4+:4]),
      .m1_araddr(m_araddr_w[1*40+:40]),
      .m1_arlen(m_arlen_w[1*8+:8]),
      .m1_arsize(m_arsize_w[1*3+:3]),
      .m1_arburst(m_arburst_w[1*2+:2]),
      .m1_arlock(m_arlock_w[1]),
      .m1_arcache(m_arcache_w[1*4+:4]),
      .m1_arprot(m_arprot_w[1*3+:3]),
      .m1_arqos(m_arqos_w[1*4+:4]),
      .m1_aruser(m_aruser_w[1*8+:8]),
      .m1_arvalid(m_arvalid_w[1]),
      .m1_arready(m_arready[1]),
      .m1_rid(m_rid[1*4+:4]),
      .m1_rdata(m_rdata[1*128+:128]),
      .m1_rresp(2'b00),
      .m1_rlast(m_rlast[1]),
      .m1_rvalid(m_rvalid[1]),
      .m1_rready(m_rready_w[1]),
      .m2_awid(m_awid_w[2*4+:4]),
      .m2_awaddr(m_awaddr_w[2*40+:40]),
      .m2_awlen(m_awlen_w[2*8+:8]),
      .m2_awsize(m_awsize_w[2*3+:3]),
      .m2_awburst(m_awburst_w[2*2+:2]),
      .m2_awlock(m_awlock_w[2]),
      .m2_awcache(m_awcache_w[2*4+:4]),
      .m2_awprot(m_awprot_w[2*3+:3]),
      .m2_awqos(m_awqos_w[2*4+:4]),
      .m2_awuser(m_awuser_w[2*8+:8]),
      .m2_awvalid(m_awvalid_w[2]),
      .m2_awready(m_awready[2]),
      .m2_wdata(m_wdata_w[2*128+:128]),
      .m2_wstrb(m_wstrb_w[2*16+:16]),
      .m2_wlast(m_wlast_w[2]),
      .m2_wvalid(m_wvalid_w[2]),
      .m2_wready(m_wready[2]),
      .m2_bid(m_bid[2*4+:4]),
      .m2_bresp(2'b00),
      .m2_bvalid(m_bvalid[2]),
      .m2_bready(m_bready_w[2]),
      .m2_arid(m_arid_w[2*4+:4]),
      .m2_araddr(m_araddr_w[2*40+:40]),
      .m2_arlen(m_arlen_w[2*8+:8]),
      .m2_arsize(m_arsize_w[2*3+:3]),
      .m2_arburst(m_arburst_w[2*2+:2]),
      .m2_arlock(m_arlock_w[2]),
      .m2_arcache(m_arcache_w[2*4+:4]),
      .m2_arprot(m_arprot_w[2*3+:3]),
      .m2_arqos(m_arqos_w[2*4+:4]),
      .m2_aruser(m_aruser_w[2*8+:8]),
      .m2_arvalid(m_arvalid_w[2]),
      .m2_arready(m_arready[2]),
      .m2_rid(m_rid[2*4+:4]),
      .m2_rdata(m_rdata[2*128+:128]),
      .m2_rresp(2'b00),
      .m2_rlast(m_rlast[2]),
      .m2_rvalid(m_rvalid[2]),
      .m2_rready(m_rready_w[2]),
      .m3_awid(m_awid_w[3*4+:4]),
      .m3_awaddr(m_awaddr_w[3*40+:40]),
      .m3_awlen(m_awlen_w[3*8+:8]),
      .m3_awsize(m_awsize_w[3*3+:3]),
      .m3_awburst(m_awburst_w[3*2+:2]),
      .m3_awlock(m_awlock_w[3]),
      .m3_awcache(m_awcache_w[3*4+:4]),
      .m3_awprot(m_awprot_w[3*3+:3]),
      .m3_awqos(m_awqos_w[3*4+:4]),
      .m3_awuser(m_awuser_w[3*8+:8]),
      .m3_awvalid(m_awvalid_w[3]),
      .m3_awready(m_awready[3]),
      .m3_wdata(m_wdata_w[3*128+:128]),
      .m3_wstrb(m_wstrb_w[3*16+:16]),
      .m3_wlast(m_wlast_w[3]),
      .m3_wvalid(m_wvalid_w[3]),
      .m3_wready(m_wready[3]),
      .m3_bid(m_bid[3*4+:4]),
      .m3_bresp(2'b00),
      .m3_bvalid(m_bvalid[3]),
      .m3_bready(m_bready_w[3]),
      .m3_arid(m_arid_w[3*4+:4]),
      .m3_araddr(m_araddr_w[3*40+:40]),
      .m3_arlen(m_arlen_w[3*8+:8]),
      .m3_arsize(m_arsize_w[3*3+:3]),
      .m3_arburst(m_arburst_w[3*2+:2]),
      .m3_arlock(m_arlock_w[3]),
      .m3_arcache(m_arcache_w[3*4+:4]),
      .m3_arprot(m_arprot_w[3*3+:3]),
      .m3_arqos(m_arqos_w[3*4+:4]),
      .m3_aruser(m_aruser_w[3*8+:8]),
      .m3_arvalid(m_arvalid_w[3]),
      .m3_arready(m_arready[3]),
      .m3_rid(m_rid[3*4+:4]),
      .m3_rdata(m_rdata[3*128+:128]),
      .m3_rresp(2'b00),
      .m3_rlast(m_rlast[3]),
      .m3_rvalid(m_rvalid[3]),
      .m3_rready(m_rready_w[3]),
      .t_arid(t_arid_w),
      .t_araddr(t_araddr_w),
      .t_arlen(t_arlen_w),
      .t_arsize(t_arsize_w),
      .t_arburst(t_arburst_w),
      .t_arcache(t_arcache_w),
      .t_arprot(t_arprot_w),
      .t_arvalid(t_arvalid_w),
      .t_arready(t_arready),
      .t_rid(t_rid),
      .t_rdata(t_rdata),
      .t_rresp(2'b00),
      .t_rlast(t_rlast),
      .t_rvalid(t_rvalid),
      .t_rready(t_rready_w),
      .t_awid(t_awid_w),
      .t_awaddr(t_awaddr_w),
      .t_awlen(t_awlen_w),
      .t_awsize(t_awsize_w),
      .t_awburst(t_awburst_w),
      .t_awcache(t_awcache_w),
      .t_awprot(t_awprot_w),
      .t_awvalid(t_awvalid_w),
      .t_awready(1'b1),
      .t_wdata(t_wdata_w),
      .t_wstrb(t_wstrb_w),
      .t_wlast(t_wlast_w),
      .t_wvalid(t_wvalid_w),
      .t_wready(1'b1),
      .t_bid(4'd0),
      .t_bresp(2'b00),
      .t_bvalid(1'b0),
      .t_bready(t_bready_w),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(4'hf),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready_w),
      .apb_prdata(apb_prdata_w),
      .apb_pslverr(apb_pslverr_w),
      .ring_in_req(ring_out_req_w),
      .ring_in_ack(ring_in_ack_w),
      .ring_in_data(ring_out_data_w),
      .ring_out_req(ring_out_req_w),
      .ring_out_ack(ring_in_ack_w),
      .ring_out_data(ring_out_data_w),
      .node_id(2'd0),
      .irq_secure(irq_secure_w),
      .irq_normal(irq_normal_w),
      .qreqn(1'b1),
      .qacceptn(qacceptn_w),
      .qdeny(qdeny_w),
      .qactive(qactive_w),
      .test_enable(1'b0)
  );

`ifdef KT_NETLIST
  // Power-on values of the two ring registers that reset leaves alone, the last phase taken and
  // the RESET generation. Silicon starts with some value and the interface allows any, but in
  // the netlist they would stay X, so we force a value over the first edges of reset, where each
  // flop samples it, and then release them.
  initial begin
    force dut.u_ring.\u_rx.last_phase_q = 1'b1;
    force dut.u_ring.\generation_q[0] = 1'b1;
    force dut.u_ring.\generation_q[1] = 1'b0;
    force dut.u_ring.\generation_q[2] = 1'b1;
    force dut.u_ring.\generation_q[3] = 1'b0;
    force dut.u_ring.\generation_q[4] = 1'b0;
    force dut.u_ring.\generation_q[5] = 1'b1;
    force dut.u_ring.\generation_q[6] = 1'b0;
    force dut.u_ring.\generation_q[7] = 1'b1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    release dut.u_ring.\u_rx.last_phase_q ;
    release dut.u_ring.\generation_q[0] ;
    release dut.u_ring.\generation_q[1] ;
    release dut.u_ring.\generation_q[2] ;
    release dut.u_ring.\generation_q[3] ;
    release dut.u_ring.\generation_q[4] ;
    release dut.u_ring.\generation_q[5] ;
    release dut.u_ring.\generation_q[6] ;
    release dut.u_ring.\generation_q[7] ;
  end
`endif

  // Outputs as they stand before each rising edge. Every decision of the testbench uses these
  // copies, taken at the falling edge, so that it never races the netlist's own edge.
  reg [PORTS-1:0] s_awready_q;
  reg [PORTS-1:0] s_wready_q;
  reg [PORTS*4-1:0] s_bid_q;
  reg [PORTS*2-1:0] s_bresp_q;
  reg [PORTS-1:0] s_bvalid_q;
  reg [PORTS-1:0] s_arready_q;
  reg [PORTS*4-1:0] s_rid_q;
  reg [PORTS*128-1:0] s_rdata_q;
  reg [PORTS*2-1:0] s_rresp_q;
  reg [PORTS-1:0] s_rlast_q;
  reg [PORTS-1:0] s_rvalid_q;
  reg [PORTS*4-1:0] m_awid_q;
  reg [PORTS*40-1:0] m_awaddr_q;
  reg [PORTS*8-1:0] m_awlen_q;
  reg [PORTS-1:0] m_awvalid_q;
  reg [PORTS*128-1:0] m_wdata_q;
  reg [PORTS*16-1:0] m_wstrb_q;
  reg [PORTS-1:0] m_wlast_q;
  reg [PORTS-1:0] m_wvalid_q;
  reg [PORTS-1:0] m_bready_q;
  reg [PORTS*4-1:0] m_arid_q;
  reg [PORTS*40-1:0] m_araddr_q;
  reg [PORTS*8-1:0] m_arlen_q;
  reg [PORTS-1:0] m_arvalid_q;
  reg [PORTS-1:0] m_rready_q;
  reg [PORTS*25-1:0] m_awfields_q;
  reg [PORTS*25-1:0] m_arfields_q;
  reg [3:0] t_arid_q;
  reg [39:0] t_araddr_q;
  reg [7:0] t_arlen_q;
  reg [7:0] t_arformat_q;
  reg t_arvalid_q;
  reg t_rready_q;
  reg t_awvalid_q;
  reg apb_pready_q;
  reg [31:0] apb_prdata_q;
  reg apb_pslverr_q;

  // Fields that pass through unchanged: size, burst, lock, cache, prot, QoS and user
  function automatic [24:0] fields(input [2:0] size, input [1:0] burst, input lock,
                                   input [3:0] cache, input [2:0] prot, input [3:0] qos,
                                   input [7:0] user);
    fields = {size, burst, lock, cache, prot, qos, user};
  endfunction

  integer sample_port;

  always @(negedge clk) begin
    s_awready_q <= s_awready_w;
    s_wready_q <= s_wready_w;
    s_bid_q <= s_bid_w;
    s_bresp_q <= s_bresp_w;
    s_bvalid_q <= s_bvalid_w;
    s_arready_q <= s_arready_w;
    s_rid_q <= s_rid_w;
    s_rdata_q <= s_rdata_w;
    s_rresp_q <= s_rresp_w;
    s_rlast_q <= s_rlast_w;
    s_rvalid_q <= s_rvalid_w;
    m_awid_q <= m_awid_w;
    m_awaddr_q <= m_awaddr_w;
    m_awlen_q <= m_awlen_w;
    m_awvalid_q <= m_awvalid_w;
    m_wdata_q <= m_wdata_w;
    m_wstrb_q <= m_wstrb_w;
    m_wlast_q <= m_wlast_w;
    m_wvalid_q <= m_wvalid_w;
    m_bready_q <= m_bready_w;
    m_arid_q <= m_arid_w;
    m_araddr_q <= m_araddr_w;
    m_arlen_q <= m_arlen_w;
    m_arvalid_q <= m_arvalid_w;
    m_rready_q <= m_rready_w;
    for (sample_port = 0; sample_port < PORTS; sample_port = sample_port + 1) begin
      m_awfields_q[sample_port*25+:25] <= fields(
          m_awsize_w[sample_port*3+:3],
          m_awburst_w[sample_port*2+:2],
          m_awlock_w[sample_port],
          m_awcache_w[sample_port*4+:4],
          m_awprot_w[sample_port*3+:3],
          m_awqos_w[sample_port*4+:4],
          m_awuser_w[sample_port*8+:8]
      );
      m_arfields_q[sample_port*25+:25] <= fields(
          m_arsize_w[sample_port*3+:3],
          m_arburst_w[sample_port*2+:2],
          m_arlock_w[sample_port],
          m_arcache_w[sample_port*4+:4],
          m_arprot_w[sample_port*3+:3],
          m_arqos_w[sample_port*4+:4],
          m_aruser_w[sample_port*8+:8]
      );
    end
    t_arid_q <= t_arid_w;
    t_araddr_q <= t_araddr_w;
    t_arlen_q <= t_arlen_w;
    t_arformat_q <= {t_arsize_w, t_arburst_w, t_arcache_w[1:0], t_arprot_w[0]};
    t_arvalid_q <= t_arvalid_w;
    t_rready_q <= t_rready_w;
    t_awvalid_q <= t_awvalid_w;
    apb_pready_q <= apb_pready_w;
    apb_prdata_q <= apb_prdata_w;
    apb_pslverr_q <= apb_pslverr_w;
  end

  // Control outputs. From the second edge of reset they must hold their reset values, and
  // after reset they must never be X or Z.
  wire [PORTS*10-1:0] port_controls = {
    s_awready_w,
    s_wready_w,
    s_bvalid_w,
    s_arready_w,
    s_rvalid_w,
    m_awvalid_w,
    m_wvalid_w,
    m_bready_w,
    m_arvalid_w,
    m_rready_w
  };
  wire [14:0] other_controls = {
    t_arvalid_w,
    t_rready_w,
    t_awvalid_w,
    t_wvalid_w,
    t_bready_w,
    apb_pready_w,
    ring_in_ack_w,
    ring_out_req_w,
    irq_secure_w,
    irq_normal_w,
    qdeny_w,
    qactive_w,
    qacceptn_w,
    apb_pslverr_w,
    1'b0
  };

  always @(negedge clk) begin
    if (^{port_controls, other_controls} === 1'bx) begin
      if (!rst_n && reset_edges >= 1 || out_of_reset) begin
        x_errors = x_errors + 1;
        if (x_errors <= 10) begin
          $display("ERROR %0d control output unknown, reset %0d", cycle, rst_n);
          $display("  ports (awready wready bvalid arready rvalid, downstream awvalid wvalid");
          $display("  bready arvalid rready, 4 bits each from port 3): %b", port_controls);
          $display("  t_arvalid t_rready t_awvalid t_wvalid t_bready pready ring_in_ack");
          $display("  ring_out_req irq_secure irq_normal qdeny qactive qacceptn pslverr: %b",
                   other_controls[14:1]);
        end
      end
    end else if (!rst_n && reset_edges >= 1) begin
      if (port_controls != '0 || other_controls[14:2] != 13'h0001) begin
        fail("control output off its reset value in reset");
      end
    end
  end

  // Table memory
  reg [63:0] table_memory[TABLE_WORDS];
  reg [39:0] next_table_page;
  reg [40:0] next_guest_page;
  reg [39:0] stream_table[2];

  function automatic in_table(input [39:0] addr);
    in_table = addr >= TABLE_BASE && addr < TABLE_BASE + 40'(8 * TABLE_WORDS) && addr[2:0] == 0;
  endfunction

  function automatic [63:0] table_read(input [39:0] addr);
    if (in_table(addr)) table_read = table_memory[(addr-TABLE_BASE)>>3];
    else table_read = 64'h0;
  endfunction

  task automatic table_write(input [39:0] addr, input [63:0] data);
    if (!in_table(addr)) fail("testbench wrote outside the table memory");
    else table_memory[(addr-TABLE_BASE)>>3] = data;
  endtask

  function automatic [63:0] make_pte(input [40:0] addr, input [7:0] flags);
    make_pte = {25'h0, addr[40:12], 2'b00, flags};
  endfunction

  // Expected translation, walked in the testbench's own memory image

  // Index of level 2, 1 or 0 of a table. The stage-2 root takes 11 bits.
  function automatic [13:0] table_offset(input [40:0] addr, input integer level, input stage2);
    if (level == 2 && stage2) table_offset = {addr[40:30], 3'b000};
    else table_offset = {2'b00, addr[12+9*level+:9], 3'b000};
  endfunction

  function automatic [40:0] leaf_address(input [63:0] pte, input [40:0] addr, input integer level);
    case (level)
      0: leaf_address = {pte[38:10], addr[11:0]};
      1: leaf_address = {pte[38:19], addr[20:0]};
      default: leaf_address = {pte[38:28], addr[29:0]};
    endcase
  endfunction

  // {fault, PA} of a guest physical address
  function automatic [40:0] stage2(input [40:0] gpa, input [39:0] root);
    reg [39:0] table_addr;
    reg [63:0] pte;
    reg [40:0] result;
    reg [40:0] leaf;
    reg done;
    integer level;
    table_addr = root;
    result = {1'b1, 40'h0};
    done = 1'b0;
    for (level = 2; level >= 0; level = level - 1) begin
      if (!done) begin
        pte = table_read(table_addr + 40'(table_offset(gpa, level, 1'b1)));
        if (!pte[0] || pte[63:38] != 0) begin
          done = 1'b1;
        end else if (pte[1] || pte[3]) begin
          done = 1'b1;
          leaf = leaf_address(pte, gpa, level);
          if (!leaf[40]) result = {1'b0, leaf[39:0]};
        end else begin
          table_addr = {pte[37:10], 12'h000};
        end
      end
    end
    stage2 = result;
  endfunction

  // {fault, GPA} of a virtual address, tables located through stage 2
  function automatic [41:0] stage1(input [40:0] va, input [40:0] root, input [39:0] s2_root);
    reg [40:0] table_gpa;
    reg [40:0] entry;
    reg [63:0] pte;
    reg [41:0] result;
    reg done;
    integer level;
    table_gpa = root;
    result = {1'b1, 41'h0};
    done = 1'b0;
    for (level = 2; level >= 0; level = level - 1) begin
      if (!done) begin
        entry = stage2(table_gpa + 41'(table_offset(va, level, 1'b0)), s2_root);
        if (entry[40]) begin
          done = 1'b1;
        end else begin
          pte = table_read(entry[39:0]);
          if (!pte[0] || pte[63:39] != 0) begin
            done = 1'b1;
          end else if (pte[1] || pte[3]) begin
            done   = 1'b1;
            result = {1'b0, leaf_address(pte, va, level)};
          end else begin
            table_gpa = {pte[38:10], 12'h000};
          end
        end
      end
    end
    stage1 = result;
  endfunction

  // {fault, PA} of a client address of a stream with both stages on
  function automatic [40:0] expected_pa(input world, input [7:0] sid, input [40:0] va);
    reg [63:0] word0;
    reg [63:0] word1;
    reg [63:0] word2;
    reg [41:0] guest;
    word0 = table_read(stream_table[world] + 40'(32 * sid));
    word1 = table_read(stream_table[world] + 40'(32 * sid + 8));
    word2 = table_read(stream_table[world] + 40'(32 * sid + 16));
    guest = stage1(va, {word1[28:0], 12'h000}, {word2[27:2], 14'h0000});
    if (word0[2:0] != 3'b111 || guest[41] || va[40:39] != {2{va[38]}}) begin
      expected_pa = {1'b1, 40'h0};
    end else begin
      expected_pa = stage2(guest[40:0], {word2[27:2], 14'h0000});
    end
  endfunction

  // Table builders

  task automatic new_table_page(output [39:0] page);
    integer word;
    page = next_table_page;
    next_table_page = next_table_page + 40'h1000;
    for (word = 0; word < 512; word = word + 1) table_write(page + 40'(8 * word), 64'h0);
  endtask

  // The Sv39x4 root is four pages on a 16 KiB boundary
  task automatic new_s2_root(output [39:0] root);
    reg [39:0] page;
    integer count;
    next_table_page = (next_table_page + 40'h3fff) & ~40'h3fff;
    root = next_table_page;
    for (count = 0; count < 4; count = count + 1) new_table_page(page);
  endtask

  task automatic s2_map(input [39:0] root, input [40:0] gpa, input [39:0] pa,
                        input integer leaf_level);
    reg [39:0] table_addr;
    reg [39:0] entry;
    reg [39:0] page;
    reg [63:0] pte;
    integer level;
    table_addr = root;
    for (level = 2; level > leaf_level; level = level - 1) begin
      entry = table_addr + 40'(table_offset(gpa, level, 1'b1));
      pte   = table_read(entry);
      if (!pte[0]) begin
        new_table_page(page);
        pte = make_pte({1'b0, page}, POINTER);
        table_write(entry, pte);
      end
      table_addr = {pte[37:10], 12'h000};
    end
    table_write(table_addr + 40'(table_offset(gpa, leaf_level, 1'b1)), make_pte({1'b0, pa}, S2_LEAF
                ));
  endtask

  // A stage-1 table page lives at a fresh guest page, mapped by a 4 KiB stage-2 leaf
  task automatic new_guest_table(input [39:0] s2_root, output [40:0] gpa);
    reg [39:0] page;
    new_table_page(page);
    gpa = next_guest_page;
    next_guest_page = next_guest_page + 41'h1000;
    s2_map(s2_root, gpa, page, 0);
  endtask

  task automatic s1_map(input [40:0] root, input [39:0] s2_root, input [40:0] va, input [40:0] gpa,
                        input integer leaf_level);
    reg [40:0] table_gpa;
    reg [40:0] entry;
    reg [40:0] page;
    reg [63:0] pte;
    integer level;
    table_gpa = root;
    for (level = 2; level >= leaf_level; level = level - 1) begin
      entry = stage2(table_gpa + 41'(table_offset(va, level, 1'b0)), s2_root);
      if (entry[40]) fail("testbench could not place a stage-1 table");
      pte = table_read(entry[39:0]);
      if (level == leaf_level) begin
        table_write(entry[39:0], make_pte(gpa, S1_LEAF));
      end else begin
        if (!pte[0]) begin
          new_guest_table(s2_root, page);
          pte = make_pte(page, POINTER);
          table_write(entry[39:0], pte);
        end
        table_gpa = {pte[38:10], 12'h000};
      end
    end
  endtask

  // Streams, one per port: world, stream ID, ASID, VMID and the pages it uses
  reg port_world[PORTS];
  reg [7:0] port_sid[PORTS];
  reg [15:0] port_asid[PORTS];
  reg [13:0] port_vmid[PORTS];
  reg [40:0] port_s1_root[PORTS];
  reg [39:0] port_s2_root[PORTS];
  reg [40:0] window_va[PORTS][WINDOWS];

  task automatic add_stream(input integer port, input world, input [7:0] sid, input [15:0] asid,
                            input [13:0] vmid, input prefetch);
    reg [39:0] descriptor;
    reg [39:0] s2_root;
    reg [40:0] s1_root;
    port_world[port] = world;
    port_sid[port]   = sid;
    port_asid[port]  = asid;
    port_vmid[port]  = vmid;
    // Icarus drops a task output into an array element, so the roots come back through locals
    new_s2_root(s2_root);
    new_guest_table(s2_root, s1_root);
    port_s2_root[port] = s2_root;
    port_s1_root[port] = s1_root;
    descriptor = stream_table[world] + 40'(32 * sid);
    table_write(descriptor, {18'h0, vmid, asid, 9'h0, 3'd1, prefetch, 3'b111});
    table_write(descriptor + 8, {35'h0, port_s1_root[port][40:12]});
    table_write(descriptor + 16, {36'h0, port_s2_root[port][39:12]});
    table_write(descriptor + 24, 64'h0);
  endtask

  // Port 0: secure, 4 KiB stage-1 pages over one 2 MiB stage-2 page. Port 1: normal, a 2 MiB
  // stage-1 page over 4 KiB stage-2 pages. Port 2: secure, 2 MiB over 2 MiB. Port 3: normal,
  // 4 KiB over 4 KiB with next-page prefetch, whose last prefetch finds no page.
  localparam logic [40:0] REMAP_GPA = 41'h0_8001_7000;

  task automatic build_tables();
    integer page;
    next_table_page = TABLE_BASE + 40'h2000;
    next_guest_page = GUEST_TABLE_BASE;
    stream_table[0] = TABLE_BASE;
    stream_table[1] = TABLE_BASE + 40'h1000;
    for (page = 0; page < 2 * 512 / 4; page = page + 1) begin
      table_write(TABLE_BASE + 40'(32 * page), 64'h0);
    end

    add_stream(0, 1'b0, 8'd1, 16'h0101, 14'h0011, 1'b0);
    s2_map(port_s2_root[0], 41'h0_8000_0000, 40'h12_3440_0000, 1);
    for (page = 0; page < WINDOWS; page = page + 1) begin
      window_va[0][page] = 41'h0_0040_0000 + 41'(page * 4096);
      s1_map(port_s1_root[0], port_s2_root[0], window_va[0][page],
             41'h0_8000_0000 + 41'((5 * page + 3) * 4096), 0);
    end

    add_stream(1, 1'b1, 8'd2, 16'h0202, 14'h0022, 1'b0);
    s1_map(port_s1_root[1], port_s2_root[1], 41'h0_6000_0000, 41'h1_0000_0000, 1);
    for (page = 0; page < 512; page = page + 1) begin
      s2_map(port_s2_root[1], 41'h1_0000_0000 + 41'(page * 4096),
             40'h45_6700_0000 + 40'(((37 * page) % 512) * 4096), 0);
    end
    window_va[1][0] = 41'h0_6000_0000;
    window_va[1][1] = 41'h0_6000_1000;
    window_va[1][2] = 41'h0_6000_5000;
    window_va[1][3] = 41'h0_6010_9000;

    add_stream(2, 1'b0, 8'd3, 16'h0303, 14'h0033, 1'b0);
    s1_map(port_s1_root[2], port_s2_root[2], 41'h0_2000_0000, 41'h0_c020_0000, 1);
    s1_map(port_s1_root[2], port_s2_root[2], 41'h0_2020_0000, 41'h0_c000_0000, 1);
    s2_map(port_s2_root[2], 41'h0_c000_0000, 40'h77_0000_0000, 1);
    s2_map(port_s2_root[2], 41'h0_c020_0000, 40'h66_1220_0000, 1);
    window_va[2][0] = 41'h0_2000_0000;
    window_va[2][1] = 41'h0_2003_4000;
    window_va[2][2] = 41'h0_2020_1000;
    window_va[2][3] = 41'h0_2021_f000;

    add_stream(3, 1'b1, 8'd4, 16'h0404, 14'h0044, 1'b1);
    for (page = 0; page < WINDOWS; page = page + 1) begin
      window_va[3][page] = 41'h0_0800_0000 + 41'(page * 4096);
      s1_map(port_s1_root[3], port_s2_root[3], window_va[3][page],
             41'h2_0000_0000 + 41'(page * 4096), 0);
      s2_map(port_s2_root[3], 41'h2_0000_0000 + 41'(page * 4096),
             40'h31_0000_0000 + 40'((3 * page + 1) * 4096), 0);
    end

    // The remapped guest page of port 0, inside the same stage-2 page
    if (stage2(REMAP_GPA, port_s2_root[0]) !== {1'b0, 40'h12_3441_7000}) begin
      fail("testbench stage 2 of the remapped page is wrong");
    end
  endtask

  // Transactions of each port: direction, window, offset, length and ID
  reg tx_write[PORTS][TRANSACTIONS];
  reg [40:0] tx_addr[PORTS][TRANSACTIONS];
  reg [7:0] tx_len[PORTS][TRANSACTIONS];
  reg [3:0] tx_id[PORTS][TRANSACTIONS];

  // Reads and writes up to 64 bytes that never cross a 4 KiB page. Port 0 reads and writes
  // window 1 at the start and at the end of the first phase and at the start of the second, so
  // the remapped page is cached at the invalidation and used after the sync.
  task automatic build_transactions();
    integer port;
    integer index;
    integer window;
    reg pinned;
    for (port = 0; port < PORTS; port = port + 1) begin
      for (index = 0; index < TRANSACTIONS; index = index + 1) begin
        tx_write[port][index] = ($random & 32'hff) < 100;
        window = $random & 3;
        pinned = index <= 1 || (index >= FIRST_PHASE - 2 && index <= FIRST_PHASE + 1);
        if (port == 0 && pinned) begin
          window = 1;
          tx_write[port][index] = index[0];
        end
        tx_addr[port][index] = window_va[port][window] + 41'((($random & 32'hffff) % 63) * 64);
        tx_len[port][index]  = 8'($random & 3);
        tx_id[port][index]   = 4'($random & 7);
      end
    end
  endtask

  // Patterns of read and write data
  function automatic [127:0] read_data(input [39:0] pa, input [7:0] beat);
    read_data = {pa + 40'(16 * beat), 24'h5a5a5a, ~pa, beat, 16'hc3c3};
  endfunction

  function automatic [127:0] write_data(input integer port, input [3:0] id, input [15:0] tag,
                                        input [7:0] beat);
    write_data = {4'(port), id, tag, beat, 32'hfeed_0000, tag, ~tag, 8'(port), id, beat, 12'h3a5};
  endfunction

  // Per port and direction, the one transaction open under each ID
  reg rd_busy[PORTS][IDS];
  reg rd_sent[PORTS][IDS];
  reg [39:0] rd_pa[PORTS][IDS];
  reg [7:0] rd_len[PORTS][IDS];
  reg [7:0] rd_beat[PORTS][IDS];
  reg wr_busy[PORTS][IDS];
  reg wr_sent[PORTS][IDS];
  reg wr_data_done[PORTS][IDS];
  reg [39:0] wr_pa[PORTS][IDS];
  reg [7:0] wr_len[PORTS][IDS];
  reg [7:0] wr_beat[PORTS][IDS];
  reg [15:0] wr_tag[PORTS][IDS];

  // Progress of each port through its transactions
  integer phase_end[PORTS];
  integer rd_next[PORTS];
  integer wr_next[PORTS];
  integer rd_done[PORTS];
  integer wr_done[PORTS];
  integer writes_issued[PORTS];

  // Client W queue, downstream read queue, downstream write order and B queue, 16 deep
  reg [3:0] client_w_id[PORTS][16];
  reg [7:0] client_w_len[PORTS][16];
  integer client_w_head[PORTS];
  integer client_w_tail[PORTS];
  reg [7:0] client_w_beat[PORTS];
  reg [3:0] down_r_id[PORTS][16];
  reg [7:0] down_r_len[PORTS][16];
  reg [39:0] down_r_pa[PORTS][16];
  integer down_r_head[PORTS];
  integer down_r_tail[PORTS];
  reg [7:0] down_r_beat[PORTS];
  integer down_r_wait[PORTS];
  reg down_aw_held[PORTS];
  reg [3:0] down_w_id[PORTS][16];
  integer down_w_head[PORTS];
  integer down_w_tail[PORTS];
  reg [7:0] down_w_beat[PORTS];
  reg [3:0] down_b_id[PORTS][16];
  integer down_b_head[PORTS];
  integer down_b_tail[PORTS];
  integer down_b_wait[PORTS];

  function automatic integer next_index(input integer start, input integer port, input write);
    integer index;
    next_index = TRANSACTIONS;
    for (index = TRANSACTIONS - 1; index >= start; index = index - 1) begin
      if (tx_write[port][index] == write) next_index = index;
    end
  endfunction

  genvar port;
  for (port = 0; port < PORTS; port = port + 1) begin : g_port
    reg [40:0] expected;
    reg [3:0] id;
    reg [7:0] beat;
    reg [127:0] data;
    reg handshake;
    integer index;

    initial begin
      rd_next[port] = 0;
      wr_next[port] = 0;
      rd_done[port] = 0;
      wr_done[port] = 0;
      writes_issued[port] = 0;
      phase_end[port] = 0;
      client_w_head[port] = 0;
      client_w_tail[port] = 0;
      client_w_beat[port] = 0;
      down_r_head[port] = 0;
      down_r_tail[port] = 0;
      down_r_beat[port] = 0;
      down_r_wait[port] = 0;
      down_w_head[port] = 0;
      down_w_tail[port] = 0;
      down_w_beat[port] = 0;
      down_aw_held[port] = 1'b0;
      down_b_head[port] = 0;
      down_b_tail[port] = 0;
      down_b_wait[port] = 0;
      for (index = 0; index < IDS; index = index + 1) begin
        rd_busy[port][index] = 1'b0;
        wr_busy[port][index] = 1'b0;
        wr_tag[port][index]  = 16'(index);
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        // Client AR
        if (s_arvalid[port] && s_arready_q[port]) s_arvalid[port] <= 1'b0;
        if (!s_arvalid[port] || s_arready_q[port]) begin
          index = next_index(rd_next[port], port, 1'b0);
          if (index < phase_end[port] && !rd_busy[port][tx_id[port][index]]) begin
            id = tx_id[port][index];
            expected = expected_pa(port_world[port], port_sid[port], tx_addr[port][index]);
            if (expected[40]) fail("testbench has no translation for a read");
            rd_busy[port][id] = 1'b1;
            rd_sent[port][id] = 1'b0;
            rd_pa[port][id]   = expected[39:0];
            rd_len[port][id]  = tx_len[port][index];
            rd_beat[port][id] = 8'd0;
            s_arid[port*4+:4] <= id;
            s_araddr[port*41+:41] <= tx_addr[port][index];
            s_arlen[port*8+:8] <= tx_len[port][index];
            s_arvalid[port] <= 1'b1;
            rd_next[port] = index + 1;
          end
        end

        // Client AW, and its W beats queued in issue order
        if (s_awvalid[port] && s_awready_q[port]) s_awvalid[port] <= 1'b0;
        if (!s_awvalid[port] || s_awready_q[port]) begin
          index = next_index(wr_next[port], port, 1'b1);
          if (index < phase_end[port] && !wr_busy[port][tx_id[port][index]]) begin
            id = tx_id[port][index];
            expected = expected_pa(port_world[port], port_sid[port], tx_addr[port][index]);
            if (expected[40]) fail("testbench has no translation for a write");
            wr_busy[port][id] = 1'b1;
            wr_sent[port][id] = 1'b0;
            wr_data_done[port][id] = 1'b0;
            wr_pa[port][id] = expected[39:0];
            wr_len[port][id] = tx_len[port][index];
            wr_beat[port][id] = 8'd0;
            wr_tag[port][id] = wr_tag[port][id] + 16'd8;
            s_awid[port*4+:4] <= id;
            s_awaddr[port*41+:41] <= tx_addr[port][index];
            s_awlen[port*8+:8] <= tx_len[port][index];
            s_awvalid[port] <= 1'b1;
            client_w_id[port][client_w_tail[port]%16] = id;
            client_w_len[port][client_w_tail[port]%16] = tx_len[port][index];
            client_w_tail[port] = client_w_tail[port] + 1;
            writes_issued[port] = writes_issued[port] + 1;
            wr_next[port] = index + 1;
          end
        end

        // Client W
        handshake = s_wvalid[port] && s_wready_q[port];
        if (handshake) begin
          if (s_wlast[port]) begin
            client_w_head[port] = client_w_head[port] + 1;
            client_w_beat[port] = 8'd0;
          end else begin
            client_w_beat[port] = client_w_beat[port] + 8'd1;
          end
        end
        if (!s_wvalid[port] || handshake) begin
          if (client_w_head[port] != client_w_tail[port] && ($random & 7) != 0) begin
            id   = client_w_id[port][client_w_head[port]%16];
            beat = client_w_beat[port];
            s_wdata[port*128+:128] <= write_data(port, id, wr_tag[port][id], beat);
            s_wlast[port] <= beat == client_w_len[port][client_w_head[port]%16];
            s_wvalid[port] <= 1'b1;
          end else begin
            s_wvalid[port] <= 1'b0;
          end
        end

        // Client R
        if (s_rvalid_q[port] && s_rready[port]) begin
          id = s_rid_q[port*4+:4];
          if (id >= IDS || !rd_busy[port][id] || !rd_sent[port][id]) begin
            fail("client read data for no open read");
          end else begin
            beat = rd_beat[port][id];
            if (s_rresp_q[port*2+:2] !== 2'b00) fail("client read response not OKAY");
            if (s_rdata_q[port*128+:128] !== read_data(rd_pa[port][id], beat)) begin
              $display("  port %0d ID %0d beat %0d: %h, expected %h", port, id, beat,
                       s_rdata_q[port*128+:128], read_data(rd_pa[port][id], beat));
              fail("client read data mismatch");
            end
            if (s_rlast_q[port] !== (beat == rd_len[port][id])) fail("client RLAST misplaced");
            rd_beat[port][id] = beat + 8'd1;
            if (s_rlast_q[port]) begin
              rd_busy[port][id] = 1'b0;
              rd_done[port] = rd_done[port] + 1;
            end
          end
        end
        s_rready[port] <= ($random & 3) != 0;

        // Client B
        if (s_bvalid_q[port] && s_bready[port]) begin
          id = s_bid_q[port*4+:4];
          if (id >= IDS || !wr_busy[port][id] || !wr_data_done[port][id]) begin
            fail("client write response for no finished write");
          end else begin
            if (s_bresp_q[port*2+:2] !== 2'b00) fail("client write response not OKAY");
            wr_busy[port][id] = 1'b0;
            wr_done[port] = wr_done[port] + 1;
          end
        end
        s_bready[port] <= ($random & 3) != 0;

        // Downstream AR, checked against the testbench's translation
        if (m_arvalid_q[port] && m_arready[port]) begin
          id = m_arid_q[port*4+:4];
          if (id >= IDS || !rd_busy[port][id] || rd_sent[port][id]) begin
            fail("downstream read for no open read");
          end else begin
            if (m_araddr_q[port*40+:40] !== rd_pa[port][id]) begin
              $display("  port %0d ID %0d: ARADDR %h, expected %h", port, id,
                       m_araddr_q[port*40+:40], rd_pa[port][id]);
              fail("downstream read address mismatch");
            end
            if (m_arlen_q[port*8+:8] !== rd_len[port][id]) fail("downstream ARLEN changed");
            if (m_arfields_q[port*25+:25] !== fields(
                    3'd4,
                    2'b01,
                    1'b0,
                    4'b0011,
                    {1'b0, port_world[port], 1'b1},
                    4'(port),
                    port_sid[port]
                )) begin
              fail("downstream AR fields changed");
            end
            rd_sent[port][id] = 1'b1;
            down_r_id[port][down_r_tail[port]%16] = id;
            down_r_len[port][down_r_tail[port]%16] = rd_len[port][id];
            down_r_pa[port][down_r_tail[port]%16] = rd_pa[port][id];
            down_r_tail[port] = down_r_tail[port] + 1;
          end
        end
        m_arready[port] <= ($random & 3) != 0;

        // Downstream R, in AR order after a short wait
        if (m_rvalid[port] && m_rready_q[port]) begin
          if (m_rlast[port]) begin
            down_r_head[port] = down_r_head[port] + 1;
            down_r_beat[port] = 8'd0;
            down_r_wait[port] = $random & 7;
          end else begin
            down_r_beat[port] = down_r_beat[port] + 8'd1;
          end
        end
        if (!m_rvalid[port] || m_rready_q[port]) begin
          if (down_r_head[port] != down_r_tail[port] && down_r_wait[port] == 0) begin
            index = down_r_head[port] % 16;
            m_rid[port*4+:4] <= down_r_id[port][index];
            m_rdata[port*128+:128] <= read_data(down_r_pa[port][index], down_r_beat[port]);
            m_rlast[port] <= down_r_beat[port] == down_r_len[port][index];
            m_rvalid[port] <= 1'b1;
          end else begin
            m_rvalid[port] <= 1'b0;
            if (down_r_wait[port] > 0) down_r_wait[port] = down_r_wait[port] - 1;
          end
        end

        // Downstream AW, checked and put in W order in its first cycle of AWVALID, because
        // its W beats may go ahead of the handshake
        if (m_awvalid_q[port] && !down_aw_held[port]) begin
          id = m_awid_q[port*4+:4];
          if (id >= IDS || !wr_busy[port][id] || wr_sent[port][id]) begin
            fail("downstream write for no open write");
          end else begin
            if (m_awaddr_q[port*40+:40] !== wr_pa[port][id]) begin
              $display("  port %0d ID %0d: AWADDR %h, expected %h", port, id,
                       m_awaddr_q[port*40+:40], wr_pa[port][id]);
              fail("downstream write address mismatch");
            end
            if (m_awlen_q[port*8+:8] !== wr_len[port][id]) fail("downstream AWLEN changed");
            if (m_awfields_q[port*25+:25] !== fields(
                    3'd4,
                    2'b01,
                    1'b0,
                    4'b0011,
                    {1'b0, port_world[port], 1'b1},
                    4'(port),
                    port_sid[port]
                )) begin
              fail("downstream AW fields changed");
            end
            wr_sent[port][id] = 1'b1;
            down_w_id[port][down_w_tail[port]%16] = id;
            down_w_tail[port] = down_w_tail[port] + 1;
          end
        end
        down_aw_held[port] = m_awvalid_q[port] && !m_awready[port];
        m_awready[port] <= ($random & 3) != 0;

        // Downstream W, in downstream AW order
        if (m_wvalid_q[port] && m_wready[port]) begin
          if (down_w_head[port] == down_w_tail[port]) begin
            fail("downstream W beat ahead of its AW");
          end else begin
            id   = down_w_id[port][down_w_head[port]%16];
            beat = down_w_beat[port];
            data = write_data(port, id, wr_tag[port][id], beat);
            if (m_wdata_q[port*128+:128] !== data) begin
              $display("  port %0d ID %0d beat %0d: %h, expected %h", port, id, beat,
                       m_wdata_q[port*128+:128], data);
              fail("downstream write data mismatch");
            end
            if (m_wstrb_q[port*16+:16] !== 16'hffff) fail("downstream WSTRB changed");
            if (m_wlast_q[port] !== (beat == wr_len[port][id])) fail("downstream WLAST misplaced");
            if (m_wlast_q[port]) begin
              wr_data_done[port][id] = 1'b1;
              down_w_head[port] = down_w_head[port] + 1;
              down_w_beat[port] = 8'd0;
              down_b_id[port][down_b_tail[port]%16] = id;
              down_b_tail[port] = down_b_tail[port] + 1;
            end else begin
              down_w_beat[port] = beat + 8'd1;
            end
          end
        end
        m_wready[port] <= ($random & 3) != 0;

        // Downstream B
        if (m_bvalid[port] && m_bready_q[port]) begin
          down_b_head[port] = down_b_head[port] + 1;
          down_b_wait[port] = $random & 7;
        end
        if (!m_bvalid[port] || m_bready_q[port]) begin
          if (down_b_head[port] != down_b_tail[port] && down_b_wait[port] == 0) begin
            m_bid[port*4+:4] <= down_b_id[port][down_b_head[port]%16];
            m_bvalid[port]   <= 1'b1;
          end else begin
            m_bvalid[port] <= 1'b0;
            if (down_b_wait[port] > 0) down_b_wait[port] = down_b_wait[port] - 1;
          end
        end
      end
    end
  end

  // Table port: reads answered in order from the table memory after a short wait. Nothing may
  // be written, because no request faults.
  reg [3:0] table_r_id[32];
  reg [39:0] table_r_addr[32];
  reg [7:0] table_r_len[32];
  integer table_r_head = 0;
  integer table_r_tail = 0;
  integer table_r_wait = 0;
  reg [7:0] table_r_beat = 8'd0;
  integer table_reads = 0;
  integer table_slot;

  always @(posedge clk) begin
    if (rst_n) begin
      if (t_arvalid_q && t_arready) begin
        if (!in_table(t_araddr_q) || !in_table(t_araddr_q + 40'(8 * t_arlen_q))) begin
          $display("  table read at %h", t_araddr_q);
          fail("table read outside the table memory");
        end
        if (t_arformat_q !== {3'd3, 2'b01, 2'b11, 1'b1}) begin
          fail("table read with a wrong size, burst, cache or protection");
        end
        table_r_id[table_r_tail%32] = t_arid_q;
        table_r_addr[table_r_tail%32] = t_araddr_q;
        table_r_len[table_r_tail%32] = t_arlen_q;
        table_r_tail = table_r_tail + 1;
        table_reads = table_reads + 1;
      end
      t_arready <= ($random & 3) != 0;

      if (t_rvalid && t_rready_q) begin
        if (t_rlast) begin
          table_r_head = table_r_head + 1;
          table_r_beat = 8'd0;
          table_r_wait = $random & 7;
        end else begin
          table_r_beat = table_r_beat + 8'd1;
        end
      end
      if (!t_rvalid || t_rready_q) begin
        if (table_r_head != table_r_tail && table_r_wait == 0) begin
          table_slot = table_r_head % 32;
          t_rid <= table_r_id[table_slot];
          t_rdata <= table_read(table_r_addr[table_slot] + 40'(8 * table_r_beat));
          t_rlast <= table_r_beat == table_r_len[table_slot];
          t_rvalid <= 1'b1;
        end else begin
          t_rvalid <= 1'b0;
          if (table_r_wait > 0) table_r_wait = table_r_wait - 1;
        end
      end

      if (t_awvalid_q) fail("fault record written to the table port");
    end
  end

  // APB requester
  task automatic apb_transfer(input world, input write, input [11:0] addr, input [31:0] wdata,
                              output [31:0] rdata);
    integer waited;
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= wdata;
    apb_pprot <= {1'b0, world, 1'b1};
    @(posedge clk);
    apb_penable <= 1'b1;
    waited = 0;
    @(posedge clk);
    while (!apb_pready_q && waited < 100) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (!apb_pready_q) fail("APB transfer never completed");
    if (apb_pslverr_q !== 1'b0) fail("APB transfer returned PSLVERR");
    rdata = apb_prdata_q;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input world, input [11:0] addr, input [31:0] data);
    reg [31:0] unused;
    apb_transfer(world, 1'b1, addr, data, unused);
  endtask

  task automatic apb_read(input world, input [11:0] addr, output [31:0] data);
    apb_transfer(world, 1'b0, addr, 32'h0, data);
  endtask

  task automatic program_world(input world, input [2:0] ctrl);
    apb_write(world, REG_STRTAB_BASE_LO, {stream_table[world][31:5], 5'h00});
    apb_write(world, REG_STRTAB_BASE_HI, {24'h0, stream_table[world][39:32]});
    apb_write(world, REG_STRTAB_SIZE, 32'd16);
    apb_write(world, REG_CTRL, {29'h0, ctrl});
  endtask

  // Runs the transactions up to first_end on port 0 and up to end_index on the others until all
  // have completed
  task automatic run_phase(input integer first_end, input integer end_index,
                           input integer max_cycles);
    integer port;
    integer expected;
    integer finished;
    integer waited;
    expected = first_end + (PORTS - 1) * end_index;
    phase_end[0] = first_end;
    for (port = 1; port < PORTS; port = port + 1) phase_end[port] = end_index;
    waited   = 0;
    finished = 0;
    while (finished != expected && waited < max_cycles) begin
      @(posedge clk);
      waited   = waited + 1;
      finished = 0;
      for (port = 0; port < PORTS; port = port + 1) begin
        finished = finished + rd_done[port] + wr_done[port];
      end
    end
    $display("INFO %0d transactions completed by cycle %0d", finished, cycle);
    if (finished != expected) fail("transactions still open at the end of a phase");
  endtask

  // Main sequence
  reg [31:0] read_value;
  reg [40:0] remap_va;
  reg [39:0] remap_entry;
  reg [40:0] old_pa;
  reg [40:0] new_pa;
  integer waited;

  initial begin
    s_awid = '0;
    s_awaddr = '0;
    s_awlen = '0;
    s_awsize = {PORTS{3'd4}};
    s_awburst = {PORTS{2'b01}};
    s_awprot = '0;
    s_awuser = '0;
    s_awvalid = '0;
    s_wdata = '0;
    s_wlast = '0;
    s_wvalid = '0;
    s_bready = '0;
    s_arid = '0;
    s_araddr = '0;
    s_arlen = '0;
    s_arsize = {PORTS{3'd4}};
    s_arburst = {PORTS{2'b01}};
    s_arprot = '0;
    s_aruser = '0;
    s_arvalid = '0;
    s_rready = '0;
    m_awready = '0;
    m_wready = '0;
    m_bid = '0;
    m_bvalid = '0;
    m_arready = '0;
    m_rid = '0;
    m_rdata = '0;
    m_rlast = '0;
    m_rvalid = '0;
    t_arready = 1'b0;
    t_rid = 4'd0;
    t_rdata = 64'h0;
    t_rlast = 1'b0;
    t_rvalid = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = 12'h0;
    apb_pwdata = 32'h0;
    apb_pprot = 3'b000;

    build_tables();
    build_transactions();
    for (waited = 0; waited < PORTS; waited = waited + 1) begin
      s_awprot[waited*3+:3] = {1'b0, port_world[waited], 1'b1};
      s_arprot[waited*3+:3] = {1'b0, port_world[waited], 1'b1};
      s_awuser[waited*8+:8] = port_sid[waited];
      s_aruser[waited*8+:8] = port_sid[waited];
    end

    // Reset from X, then the ring's own RESET message goes round
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    out_of_reset = 1'b1;
    repeat (100) @(posedge clk);

    apb_read(1'b0, REG_ID, read_value);
    if (read_value !== ID_VALUE) fail("ID register does not read its value");
    program_world(1'b0, 3'b001);
    program_world(1'b1, 3'b011);

    // Port 0 ends the first phase alone on window 1, so that its descriptor and the page stay
    // cached up to the invalidation even at the smallest sizes
    run_phase(FIRST_PHASE - 2, FIRST_PHASE, 60000);
    run_phase(FIRST_PHASE, FIRST_PHASE, 2000);

    // Port 0 remaps window 1 to another guest page, then invalidates that page and syncs
    remap_va = window_va[0][1];
    old_pa   = expected_pa(1'b0, port_sid[0], remap_va);
    s1_map(port_s1_root[0], port_s2_root[0], remap_va, REMAP_GPA, 0);
    new_pa = expected_pa(1'b0, port_sid[0], remap_va);
    $display("INFO window %h moves from %h to %h", remap_va, old_pa[39:0], new_pa[39:0]);
    if (old_pa[40] || new_pa[40] || old_pa == new_pa) fail("testbench remap did not take");
    apb_write(1'b0, REG_CMD_ADDR, {3'b000, remap_va[40:12]});
    apb_write(1'b0, REG_CMD_CTX, {2'b00, port_vmid[0], port_asid[0]});
    apb_write(1'b0, REG_CMD_OP, {28'h0, OP_INV_S1_ADDR});
    apb_write(1'b0, REG_CMD_OP, {28'h0, OP_SYNC});
    read_value = 32'h0;
    waited = 0;
    while (read_value !== 32'd1 && waited < 200) begin
      apb_read(1'b0, REG_SYNC_COUNT, read_value);
      waited = waited + 1;
    end
    $display("INFO sync completed by cycle %0d, SYNC_COUNT %0d", cycle, read_value);
    if (read_value !== 32'd1) fail("sync did not complete");
    apb_read(1'b0, REG_CMD_STATUS, read_value);
    if (read_value[8] !== 1'b0) fail("CMD_STATUS.ERROR set or unknown");

    run_phase(TRANSACTIONS, TRANSACTIONS, 60000);

    // Verdict
    repeat (20) @(posedge clk);
    if (irq_secure_w !== 1'b0 || irq_normal_w !== 1'b0) fail("interrupt raised");
    $display("INFO %0d cycles, %0d table reads, %0d writes issued on port 0", cycle, table_reads,
             writes_issued[0]);
    if (x_errors != 0) $display("ERROR %0d cycles with an unknown control output", x_errors);
    if (errors == 0 && x_errors == 0) $display("RESULT tb_gate PASS");
    else $display("RESULT tb_gate FAIL %0d errors, %0d unknown-output cycles", errors, x_errors);
    $finish;
  end

endmodule
