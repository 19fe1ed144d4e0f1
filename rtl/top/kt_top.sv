// Keene-TLB instance: four translated client ports, shared L2 TLB and walker
module kt_top
  import kt_pkg::*;
#(
    parameter int RING_SETTLE = 15
) (
    input logic clk,
    input logic rst_n,

    // s0
    input logic [ID_WIDTH-1:0] s0_awid,
    input logic [VA_WIDTH-1:0] s0_awaddr,
    input logic [7:0] s0_awlen,
    input logic [2:0] s0_awsize,
    input logic [1:0] s0_awburst,
    input logic s0_awlock,
    input logic [3:0] s0_awcache,
    input logic [2:0] s0_awprot,
    input logic [3:0] s0_awqos,
    input logic [USER_WIDTH-1:0] s0_awuser,
    input logic s0_awvalid,
    output logic s0_awready,
    input logic [DATA_WIDTH-1:0] s0_wdata,
    input logic [STRB_WIDTH-1:0] s0_wstrb,
    input logic s0_wlast,
    input logic s0_wvalid,
    output logic s0_wready,
    output logic [ID_WIDTH-1:0] s0_bid,
    output logic [1:0] s0_bresp,
    output logic s0_bvalid,
    input logic s0_bready,
    input logic [ID_WIDTH-1:0] s0_arid,
    input logic [VA_WIDTH-1:0] s0_araddr,
    input logic [7:0] s0_arlen,
    input logic [2:0] s0_arsize,
    input logic [1:0] s0_arburst,
    input logic s0_arlock,
    input logic [3:0] s0_arcache,
    input logic [2:0] s0_arprot,
    input logic [3:0] s0_arqos,
    input logic [USER_WIDTH-1:0] s0_aruser,
    input logic s0_arvalid,
    output logic s0_arready,
    output logic [ID_WIDTH-1:0] s0_rid,
    output logic [DATA_WIDTH-1:0] s0_rdata,
    output logic [1:0] s0_rresp,
    output logic s0_rlast,
    output logic s0_rvalid,
    input logic s0_rready,

    // s1
    input logic [ID_WIDTH-1:0] s1_awid,
    input logic [VA_WIDTH-1:0] s1_awaddr,
    input logic [7:0] s1_awlen,
    input logic [2:0] s1_awsize,
    input logic [1:0] s1_awburst,
    input logic s1_awlock,
    input logic [3:0] s1_awcache,
    input logic [2:0] s1_awprot,
    input logic [3:0] s1_awqos,
    input logic [USER_WIDTH-1:0] s1_awuser,
    input logic s1_awvalid,
    output logic s1_awready,
    input logic [DATA_WIDTH-1:0] s1_wdata,
    input logic [STRB_WIDTH-1:0] s1_wstrb,
    input logic s1_wlast,
    input logic s1_wvalid,
    output logic s1_wready,
    output logic [ID_WIDTH-1:0] s1_bid,
    output logic [1:0] s1_bresp,
    output logic s1_bvalid,
    input logic s1_bready,
    input logic [ID_WIDTH-1:0] s1_arid,
    input logic [VA_WIDTH-1:0] s1_araddr,
    input logic [7:0] s1_arlen,
    input logic [2:0] s1_arsize,
    input logic [1:0] s1_arburst,
    input logic s1_arlock,
    input logic [3:0] s1_arcache,
    input logic [2:0] s1_arprot,
    input logic [3:0] s1_arqos,
    input logic [USER_WIDTH-1:0] s1_aruser,
    input logic s1_arvalid,
    output logic s1_arready,
    output logic [ID_WIDTH-1:0] s1_rid,
    output logic [DATA_WIDTH-1:0] s1_rdata,
    output logic [1:0] s1_rresp,
    output logic s1_rlast,
    output logic s1_rvalid,
    input logic s1_rready,

    // s2
    input logic [ID_WIDTH-1:0] s2_awid,
    input logic [VA_WIDTH-1:0] s2_awaddr,
    input logic [7:0] s2_awlen,
    input logic [2:0] s2_awsize,
    input logic [1:0] s2_awburst,
    input logic s2_awlock,
    input logic [3:0] s2_awcache,
    input logic [2:0] s2_awprot,
    input logic [3:0] s2_awqos,
    input logic [USER_WIDTH-1:0] s2_awuser,
    input logic s2_awvalid,
    output logic s2_awready,
    input logic [DATA_WIDTH-1:0] s2_wdata,
    input logic [STRB_WIDTH-1:0] s2_wstrb,
    input logic s2_wlast,
    input logic s2_wvalid,
    output logic s2_wready,
    output logic [ID_WIDTH-1:0] s2_bid,
    output logic [1:0] s2_bresp,
    output logic s2_bvalid,
    input logic s2_bready,
    input logic [ID_WIDTH-1:0] s2_arid,
    input logic [VA_WIDTH-1:0] s2_araddr,
    input logic [7:0] s2_arlen,
    input logic [2:0] s2_arsize,
    input logic [1:0] s2_arburst,
    input logic s2_arlock,
    input logic [3:0] s2_arcache,
    input logic [2:0] s2_arprot,
    input logic [3:0] s2_arqos,
    input logic [USER_WIDTH-1:0] s2_aruser,
    input logic s2_arvalid,
    output logic s2_arready,
    output logic [ID_WIDTH-1:0] s2_rid,
    output logic [DATA_WIDTH-1:0] s2_rdata,
    output logic [1:0] s2_rresp,
    output logic s2_rlast,
    output logic s2_rvalid,
    input logic s2_rready,

    // s3
    input logic [ID_WIDTH-1:0] s3_awid,
    input logic [VA_WIDTH-1:0] s3_awaddr,
    input logic [7:0] s3_awlen,
    input logic [2:0] s3_awsize,
    input logic [1:0] s3_awburst,
    input logic s3_awlock,
    input logic [3:0] s3_awcache,
    input logic [2:0] s3_awprot,
    input logic [3:0] s3_awqos,
    input logic [USER_WIDTH-1:0] s3_awuser,
    input logic s3_awvalid,
    output logic s3_awready,
    input logic [DATA_WIDTH-1:0] s3_wdata,
    input logic [STRB_WIDTH-1:0] s3_wstrb,
    input logic s3_wlast,
    input logic s3_wvalid,
    output logic s3_wready,
    output logic [ID_WIDTH-1:0] s3_bid,
    output logic [1:0] s3_bresp,
    output logic s3_bvalid,
    input logic s3_bready,
    input logic [ID_WIDTH-1:0] s3_arid,
    input logic [VA_WIDTH-1:0] s3_araddr,
    input logic [7:0] s3_arlen,
    input logic [2:0] s3_arsize,
    input logic [1:0] s3_arburst,
    input logic s3_arlock,
    input logic [3:0] s3_arcache,
    input logic [2:0] s3_arprot,
    input logic [3:0] s3_arqos,
    input logic [USER_WIDTH-1:0] s3_aruser,
    input logic s3_arvalid,
    output logic s3_arready,
    output logic [ID_WIDTH-1:0] s3_rid,
    output logic [DATA_WIDTH-1:0] s3_rdata,
    output logic [1:0] s3_rresp,
    output logic s3_rlast,
    output logic s3_rvalid,
    input logic s3_rready,

    // m0
    output logic [ID_WIDTH-1:0] m0_awid,
    output logic [PA_WIDTH-1:0] m0_awaddr,
    output logic [7:0] m0_awlen,
    output logic [2:0] m0_awsize,
    output logic [1:0] m0_awburst,
    output logic m0_awlock,
    output logic [3:0] m0_awcache,
    output logic [2:0] m0_awprot,
    output logic [3:0] m0_awqos,
    output logic [USER_WIDTH-1:0] m0_awuser,
    output logic m0_awvalid,
    input logic m0_awready,
    output logic [DATA_WIDTH-1:0] m0_wdata,
    output logic [STRB_WIDTH-1:0] m0_wstrb,
    output logic m0_wlast,
    output logic m0_wvalid,
    input logic m0_wready,
    input logic [ID_WIDTH-1:0] m0_bid,
    input logic [1:0] m0_bresp,
    input logic m0_bvalid,
    output logic m0_bready,
    output logic [ID_WIDTH-1:0] m0_arid,
    output logic [PA_WIDTH-1:0] m0_araddr,
    output logic [7:0] m0_arlen,
    output logic [2:0] m0_arsize,
    output logic [1:0] m0_arburst,
    output logic m0_arlock,
    output logic [3:0] m0_arcache,
    output logic [2:0] m0_arprot,
    output logic [3:0] m0_arqos,
    output logic [USER_WIDTH-1:0] m0_aruser,
    output logic m0_arvalid,
    input logic m0_arready,
    input logic [ID_WIDTH-1:0] m0_rid,
    input logic [DATA_WIDTH-1:0] m0_rdata,
    input logic [1:0] m0_rresp,
    input logic m0_rlast,
    input logic m0_rvalid,
    output logic m0_rready,

    // m1
    output logic [ID_WIDTH-1:0] m1_awid,
    output logic [PA_WIDTH-1:0] m1_awaddr,
    output logic [7:0] m1_awlen,
    output logic [2:0] m1_awsize,
    output logic [1:0] m1_awburst,
    output logic m1_awlock,
    output logic [3:0] m1_awcache,
    output logic [2:0] m1_awprot,
    output logic [3:0] m1_awqos,
    output logic [USER_WIDTH-1:0] m1_awuser,
    output logic m1_awvalid,
    input logic m1_awready,
    output logic [DATA_WIDTH-1:0] m1_wdata,
    output logic [STRB_WIDTH-1:0] m1_wstrb,
    output logic m1_wlast,
    output logic m1_wvalid,
    input logic m1_wready,
    input logic [ID_WIDTH-1:0] m1_bid,
    input logic [1:0] m1_bresp,
    input logic m1_bvalid,
    output logic m1_bready,
    output logic [ID_WIDTH-1:0] m1_arid,
    output logic [PA_WIDTH-1:0] m1_araddr,
    output logic [7:0] m1_arlen,
    output logic [2:0] m1_arsize,
    output logic [1:0] m1_arburst,
    output logic m1_arlock,
    output logic [3:0] m1_arcache,
    output logic [2:0] m1_arprot,
    output logic [3:0] m1_arqos,
    output logic [USER_WIDTH-1:0] m1_aruser,
    output logic m1_arvalid,
    input logic m1_arready,
    input logic [ID_WIDTH-1:0] m1_rid,
    input logic [DATA_WIDTH-1:0] m1_rdata,
    input logic [1:0] m1_rresp,
    input logic m1_rlast,
    input logic m1_rvalid,
    output logic m1_rready,

    // m2
    output logic [ID_WIDTH-1:0] m2_awid,
    output logic [PA_WIDTH-1:0] m2_awaddr,
    output logic [7:0] m2_awlen,
    output logic [2:0] m2_awsize,
    output logic [1:0] m2_awburst,
    output logic m2_awlock,
    output logic [3:0] m2_awcache,
    output logic [2:0] m2_awprot,
    output logic [3:0] m2_awqos,
    output logic [USER_WIDTH-1:0] m2_awuser,
    output logic m2_awvalid,
    input logic m2_awready,
    output logic [DATA_WIDTH-1:0] m2_wdata,
    output logic [STRB_WIDTH-1:0] m2_wstrb,
    output logic m2_wlast,
    output logic m2_wvalid,
    input logic m2_wready,
    input logic [ID_WIDTH-1:0] m2_bid,
    input logic [1:0] m2_bresp,
    input logic m2_bvalid,
    output logic m2_bready,
    output logic [ID_WIDTH-1:0] m2_arid,
    output logic [PA_WIDTH-1:0] m2_araddr,
    output logic [7:0] m2_arlen,
    output logic [2:0] m2_arsize,
    output logic [1:0] m2_arburst,
    output logic m2_arlock,
    output logic [3:0] m2_arcache,
    output logic [2:0] m2_arprot,
    output logic [3:0] m2_arqos,
    output logic [USER_WIDTH-1:0] m2_aruser,
    output logic m2_arvalid,
    input logic m2_arready,
    input logic [ID_WIDTH-1:0] m2_rid,
    input logic [DATA_WIDTH-1:0] m2_rdata,
    input logic [1:0] m2_rresp,
    input logic m2_rlast,
    input logic m2_rvalid,
    output logic m2_rready,

    // m3
    output logic [ID_WIDTH-1:0] m3_awid,
    output logic [PA_WIDTH-1:0] m3_awaddr,
    output logic [7:0] m3_awlen,
    output logic [2:0] m3_awsize,
    output logic [1:0] m3_awburst,
    output logic m3_awlock,
    output logic [3:0] m3_awcache,
    output logic [2:0] m3_awprot,
    output logic [3:0] m3_awqos,
    output logic [USER_WIDTH-1:0] m3_awuser,
    output logic m3_awvalid,
    input logic m3_awready,
    output logic [DATA_WIDTH-1:0] m3_wdata,
    output logic [STRB_WIDTH-1:0] m3_wstrb,
    output logic m3_wlast,
    output logic m3_wvalid,
    input logic m3_wready,
    input logic [ID_WIDTH-1:0] m3_bid,
    input logic [1:0] m3_bresp,
    input logic m3_bvalid,
    output logic m3_bready,
    output logic [ID_WIDTH-1:0] m3_arid,
    output logic [PA_WIDTH-1:0] m3_araddr,
    output logic [7:0] m3_arlen,
    output logic [2:0] m3_arsize,
    output logic [1:0] m3_arburst,
    output logic m3_arlock,
    output logic [3:0] m3_arcache,
    output logic [2:0] m3_arprot,
    output logic [3:0] m3_arqos,
    output logic [USER_WIDTH-1:0] m3_aruser,
    output logic m3_arvalid,
    input logic m3_arready,
    input logic [ID_WIDTH-1:0] m3_rid,
    input logic [DATA_WIDTH-1:0] m3_rdata,
    input logic [1:0] m3_rresp,
    input logic m3_rlast,
    input logic m3_rvalid,
    output logic m3_rready,

    // Table port
    output logic [T_ID_WIDTH-1:0] t_arid,
    output logic [PA_WIDTH-1:0] t_araddr,
    output logic [7:0] t_arlen,
    output logic [2:0] t_arsize,
    output logic [1:0] t_arburst,
    output logic [3:0] t_arcache,
    output logic [2:0] t_arprot,
    output logic t_arvalid,
    input logic t_arready,
    input logic [T_ID_WIDTH-1:0] t_rid,
    input logic [T_DATA_WIDTH-1:0] t_rdata,
    input logic [1:0] t_rresp,
    input logic t_rlast,
    input logic t_rvalid,
    output logic t_rready,
    output logic [T_ID_WIDTH-1:0] t_awid,
    output logic [PA_WIDTH-1:0] t_awaddr,
    output logic [7:0] t_awlen,
    output logic [2:0] t_awsize,
    output logic [1:0] t_awburst,
    output logic [3:0] t_awcache,
    output logic [2:0] t_awprot,
    output logic t_awvalid,
    input logic t_awready,
    output logic [T_DATA_WIDTH-1:0] t_wdata,
    output logic [T_STRB_WIDTH-1:0] t_wstrb,
    output logic t_wlast,
    output logic t_wvalid,
    input logic t_wready,
    input logic [T_ID_WIDTH-1:0] t_bid,
    input logic [1:0] t_bresp,
    input logic t_bvalid,
    output logic t_bready,

    // APB4
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_WIDTH-1:0] apb_paddr,
    input logic [APB_DATA_WIDTH-1:0] apb_pwdata,
    input logic [APB_DATA_WIDTH/8-1:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic apb_pready,
    output logic [APB_DATA_WIDTH-1:0] apb_prdata,
    output logic apb_pslverr,

    // Shootdown ring
    input logic ring_in_req,
    output logic ring_in_ack,
    input logic [RING_DATA_WIDTH-1:0] ring_in_data,
    output logic ring_out_req,
    input logic ring_out_ack,
    output logic [RING_DATA_WIDTH-1:0] ring_out_data,
    input logic [NODE_WIDTH-1:0] node_id,

    // Interrupts
    output logic irq_secure,
    output logic irq_normal,

    // Q-Channel
    input  logic qreqn,
    output logic qacceptn,
    output logic qdeny,
    output logic qactive,

    // Test mode
    input logic test_enable
);

  // Unit interfaces
  kt_axi_if #(
      .ADDR_WIDTH(VA_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .ID_WIDTH  (ID_WIDTH),
      .USER_WIDTH(USER_WIDTH)
  ) client[NUM_PORTS] ();

  kt_axi_if #(
      .ADDR_WIDTH(PA_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .ID_WIDTH  (ID_WIDTH),
      .USER_WIDTH(USER_WIDTH)
  ) down[NUM_PORTS] ();

  kt_axi_if #(
      .ADDR_WIDTH(PA_WIDTH),
      .DATA_WIDTH(T_DATA_WIDTH),
      .ID_WIDTH  (T_ID_WIDTH),
      .USER_WIDTH(1)
  ) table_port ();

  kt_apb_if apb ();
  kt_cfg_if cfg ();
  kt_ctx_if ctx[NUM_PORTS] ();
  kt_l2_req_if l2_req[NUM_PORTS] ();
  kt_walk_if walk ();
  kt_desc_if desc ();
  kt_inv_if inv_port[NUM_PORTS] ();
  kt_inv_if inv_l2 ();
  kt_inv_if inv_ptw ();
  kt_inv_if inv_ctx ();
  kt_fq_if fq ();
  kt_cmd_if command ();
  kt_ring_if ring ();
  kt_power_if power_ctl ();

  // Fault record sources: the four ports, then the walker
  kt_fault_if fault_source[NUM_PORTS+1] ();

  logic [NUM_PORTS-1:0] port_idle;
  logic l2_idle;
  logic ptw_idle;
  logic ctx_idle;
  logic fault_idle;

  // Power control
  logic ports_open;
  logic apb_select;
  logic apb_enable;
  logic apb_ready_open;
  logic inv_idle;
  logic [NUM_PORTS-1:0] client_request;
  logic [GATED_UNITS-1:0] gated_idle;
  logic [GATED_UNITS-1:0] gated_wake;
  logic [GATED_UNITS-1:0] gated_clk;
  logic [NUM_PORTS-1:0] l2_request;
  logic [NUM_PORTS:0] fault_arriving;

  // s0 to client[0]
  assign client[0].aw_id = s0_awid;
  assign client[0].aw_addr = s0_awaddr;
  assign client[0].aw_len = s0_awlen;
  assign client[0].aw_size = s0_awsize;
  assign client[0].aw_burst = s0_awburst;
  assign client[0].aw_lock = s0_awlock;
  assign client[0].aw_cache = s0_awcache;
  assign client[0].aw_prot = s0_awprot;
  assign client[0].aw_qos = s0_awqos;
  assign client[0].aw_user = s0_awuser;
  assign client[0].aw_valid = s0_awvalid && ports_open;
  assign s0_awready = client[0].aw_ready && ports_open;
  assign client[0].w_data = s0_wdata;
  assign client[0].w_strb = s0_wstrb;
  assign client[0].w_last = s0_wlast;
  assign client[0].w_valid = s0_wvalid && ports_open;
  assign s0_wready = client[0].w_ready && ports_open;
  assign s0_bid = client[0].b_id;
  assign s0_bresp = client[0].b_resp;
  assign s0_bvalid = client[0].b_valid;
  assign client[0].b_ready = s0_bready;
  assign client[0].ar_id = s0_arid;
  assign client[0].ar_addr = s0_araddr;
  assign client[0].ar_len = s0_arlen;
  assign client[0].ar_size = s0_arsize;
  assign client[0].ar_burst = s0_arburst;
  assign client[0].ar_lock = s0_arlock;
  assign client[0].ar_cache = s0_arcache;
  assign client[0].ar_prot = s0_arprot;
  assign client[0].ar_qos = s0_arqos;
  assign client[0].ar_user = s0_aruser;
  assign client[0].ar_valid = s0_arvalid && ports_open;
  assign s0_arready = client[0].ar_ready && ports_open;
  assign s0_rid = client[0].r_id;
  assign s0_rdata = client[0].r_data;
  assign s0_rresp = client[0].r_resp;
  assign s0_rlast = client[0].r_last;
  assign s0_rvalid = client[0].r_valid;
  assign client[0].r_ready = s0_rready;

  // s1 to client[1]
  assign client[1].aw_id = s1_awid;
  assign client[1].aw_addr = s1_awaddr;
  assign client[1].aw_len = s1_awlen;
  assign client[1].aw_size = s1_awsize;
  assign client[1].aw_burst = s1_awburst;
  assign client[1].aw_lock = s1_awlock;
  assign client[1].aw_cache = s1_awcache;
  assign client[1].aw_prot = s1_awprot;
  assign client[1].aw_qos = s1_awqos;
  assign client[1].aw_user = s1_awuser;
  assign client[1].aw_valid = s1_awvalid && ports_open;
  assign s1_awready = client[1].aw_ready && ports_open;
  assign client[1].w_data = s1_wdata;
  assign client[1].w_strb = s1_wstrb;
  assign client[1].w_last = s1_wlast;
  assign client[1].w_valid = s1_wvalid && ports_open;
  assign s1_wready = client[1].w_ready && ports_open;
  assign s1_bid = client[1].b_id;
  assign s1_bresp = client[1].b_resp;
  assign s1_bvalid = client[1].b_valid;
  assign client[1].b_ready = s1_bready;
  assign client[1].ar_id = s1_arid;
  assign client[1].ar_addr = s1_araddr;
  assign client[1].ar_len = s1_arlen;
  assign client[1].ar_size = s1_arsize;
  assign client[1].ar_burst = s1_arburst;
  assign client[1].ar_lock = s1_arlock;
  assign client[1].ar_cache = s1_arcache;
  assign client[1].ar_prot = s1_arprot;
  assign client[1].ar_qos = s1_arqos;
  assign client[1].ar_user = s1_aruser;
  assign client[1].ar_valid = s1_arvalid && ports_open;
  assign s1_arready = client[1].ar_ready && ports_open;
  assign s1_rid = client[1].r_id;
  assign s1_rdata = client[1].r_data;
  assign s1_rresp = client[1].r_resp;
  assign s1_rlast = client[1].r_last;
  assign s1_rvalid = client[1].r_valid;
  assign client[1].r_ready = s1_rready;

  // s2 to client[2]
  assign client[2].aw_id = s2_awid;
  assign client[2].aw_addr = s2_awaddr;
  assign client[2].aw_len = s2_awlen;
  assign client[2].aw_size = s2_awsize;
  assign client[2].aw_burst = s2_awburst;
  assign client[2].aw_lock = s2_awlock;
  assign client[2].aw_cache = s2_awcache;
  assign client[2].aw_prot = s2_awprot;
  assign client[2].aw_qos = s2_awqos;
  assign client[2].aw_user = s2_awuser;
  assign client[2].aw_valid = s2_awvalid && ports_open;
  assign s2_awready = client[2].aw_ready && ports_open;
  assign client[2].w_data = s2_wdata;
  assign client[2].w_strb = s2_wstrb;
  assign client[2].w_last = s2_wlast;
  assign client[2].w_valid = s2_wvalid && ports_open;
  assign s2_wready = client[2].w_ready && ports_open;
  assign s2_bid = client[2].b_id;
  assign s2_bresp = client[2].b_resp;
  assign s2_bvalid = client[2].b_valid;
  assign client[2].b_ready = s2_bready;
  assign client[2].ar_id = s2_arid;
  assign client[2].ar_addr = s2_araddr;
  assign client[2].ar_len = s2_arlen;
  assign client[2].ar_size = s2_arsize;
  assign client[2].ar_burst = s2_arburst;
  assign client[2].ar_lock = s2_arlock;
  assign client[2].ar_cache = s2_arcache;
  assign client[2].ar_prot = s2_arprot;
  assign client[2].ar_qos = s2_arqos;
  assign client[2].ar_user = s2_aruser;
  assign client[2].ar_valid = s2_arvalid && ports_open;
  assign s2_arready = client[2].ar_ready && ports_open;
  assign s2_rid = client[2].r_id;
  assign s2_rdata = client[2].r_data;
  assign s2_rresp = client[2].r_resp;
  assign s2_rlast = client[2].r_last;
  assign s2_rvalid = client[2].r_valid;
  assign client[2].r_ready = s2_rready;

  // s3 to client[3]
  assign client[3].aw_id = s3_awid;
  assign client[3].aw_addr = s3_awaddr;
  assign client[3].aw_len = s3_awlen;
  assign client[3].aw_size = s3_awsize;
  assign client[3].aw_burst = s3_awburst;
  assign client[3].aw_lock = s3_awlock;
  assign client[3].aw_cache = s3_awcache;
  assign client[3].aw_prot = s3_awprot;
  assign client[3].aw_qos = s3_awqos;
  assign client[3].aw_user = s3_awuser;
  assign client[3].aw_valid = s3_awvalid && ports_open;
  assign s3_awready = client[3].aw_ready && ports_open;
  assign client[3].w_data = s3_wdata;
  assign client[3].w_strb = s3_wstrb;
  assign client[3].w_last = s3_wlast;
  assign client[3].w_valid = s3_wvalid && ports_open;
  assign s3_wready = client[3].w_ready && ports_open;
  assign s3_bid = client[3].b_id;
  assign s3_bresp = client[3].b_resp;
  assign s3_bvalid = client[3].b_valid;
  assign client[3].b_ready = s3_bready;
  assign client[3].ar_id = s3_arid;
  assign client[3].ar_addr = s3_araddr;
  assign client[3].ar_len = s3_arlen;
  assign client[3].ar_size = s3_arsize;
  assign client[3].ar_burst = s3_arburst;
  assign client[3].ar_lock = s3_arlock;
  assign client[3].ar_cache = s3_arcache;
  assign client[3].ar_prot = s3_arprot;
  assign client[3].ar_qos = s3_arqos;
  assign client[3].ar_user = s3_aruser;
  assign client[3].ar_valid = s3_arvalid && ports_open;
  assign s3_arready = client[3].ar_ready && ports_open;
  assign s3_rid = client[3].r_id;
  assign s3_rdata = client[3].r_data;
  assign s3_rresp = client[3].r_resp;
  assign s3_rlast = client[3].r_last;
  assign s3_rvalid = client[3].r_valid;
  assign client[3].r_ready = s3_rready;

  // down[0] to m0
  assign m0_awid = down[0].aw_id;
  assign m0_awaddr = down[0].aw_addr;
  assign m0_awlen = down[0].aw_len;
  assign m0_awsize = down[0].aw_size;
  assign m0_awburst = down[0].aw_burst;
  assign m0_awlock = down[0].aw_lock;
  assign m0_awcache = down[0].aw_cache;
  assign m0_awprot = down[0].aw_prot;
  assign m0_awqos = down[0].aw_qos;
  assign m0_awuser = down[0].aw_user;
  assign m0_awvalid = down[0].aw_valid;
  assign down[0].aw_ready = m0_awready;
  assign m0_wdata = down[0].w_data;
  assign m0_wstrb = down[0].w_strb;
  assign m0_wlast = down[0].w_last;
  assign m0_wvalid = down[0].w_valid;
  assign down[0].w_ready = m0_wready;
  assign down[0].b_id = m0_bid;
  assign down[0].b_resp = m0_bresp;
  assign down[0].b_valid = m0_bvalid;
  assign m0_bready = down[0].b_ready;
  assign m0_arid = down[0].ar_id;
  assign m0_araddr = down[0].ar_addr;
  assign m0_arlen = down[0].ar_len;
  assign m0_arsize = down[0].ar_size;
  assign m0_arburst = down[0].ar_burst;
  assign m0_arlock = down[0].ar_lock;
  assign m0_arcache = down[0].ar_cache;
  assign m0_arprot = down[0].ar_prot;
  assign m0_arqos = down[0].ar_qos;
  assign m0_aruser = down[0].ar_user;
  assign m0_arvalid = down[0].ar_valid;
  assign down[0].ar_ready = m0_arready;
  assign down[0].r_id = m0_rid;
  assign down[0].r_data = m0_rdata;
  assign down[0].r_resp = m0_rresp;
  assign down[0].r_last = m0_rlast;
  assign down[0].r_valid = m0_rvalid;
  assign m0_rready = down[0].r_ready;

  // down[1] to m1
  assign m1_awid = down[1].aw_id;
  assign m1_awaddr = down[1].aw_addr;
  assign m1_awlen = down[1].aw_len;
  assign m1_awsize = down[1].aw_size;
  assign m1_awburst = down[1].aw_burst;
  assign m1_awlock = down[1].aw_lock;
  assign m1_awcache = down[1].aw_cache;
  assign m1_awprot = down[1].aw_prot;
  assign m1_awqos = down[1].aw_qos;
  assign m1_awuser = down[1].aw_user;
  assign m1_awvalid = down[1].aw_valid;
  assign down[1].aw_ready = m1_awready;
  assign m1_wdata = down[1].w_data;
  assign m1_wstrb = down[1].w_strb;
  assign m1_wlast = down[1].w_last;
  assign m1_wvalid = down[1].w_valid;
  assign down[1].w_ready = m1_wready;
  assign down[1].b_id = m1_bid;
  assign down[1].b_resp = m1_bresp;
  assign down[1].b_valid = m1_bvalid;
  assign m1_bready = down[1].b_ready;
  assign m1_arid = down[1].ar_id;
  assign m1_araddr = down[1].ar_addr;
  assign m1_arlen = down[1].ar_len;
  assign m1_arsize = down[1].ar_size;
  assign m1_arburst = down[1].ar_burst;
  assign m1_arlock = down[1].ar_lock;
  assign m1_arcache = down[1].ar_cache;
  assign m1_arprot = down[1].ar_prot;
  assign m1_arqos = down[1].ar_qos;
  assign m1_aruser = down[1].ar_user;
  assign m1_arvalid = down[1].ar_valid;
  assign down[1].ar_ready = m1_arready;
  assign down[1].r_id = m1_rid;
  assign down[1].r_data = m1_rdata;
  assign down[1].r_resp = m1_rresp;
  assign down[1].r_last = m1_rlast;
  assign down[1].r_valid = m1_rvalid;
  assign m1_rready = down[1].r_ready;

  // down[2] to m2
  assign m2_awid = down[2].aw_id;
  assign m2_awaddr = down[2].aw_addr;
  assign m2_awlen = down[2].aw_len;
  assign m2_awsize = down[2].aw_size;
  assign m2_awburst = down[2].aw_burst;
  assign m2_awlock = down[2].aw_lock;
  assign m2_awcache = down[2].aw_cache;
  assign m2_awprot = down[2].aw_prot;
  assign m2_awqos = down[2].aw_qos;
  assign m2_awuser = down[2].aw_user;
  assign m2_awvalid = down[2].aw_valid;
  assign down[2].aw_ready = m2_awready;
  assign m2_wdata = down[2].w_data;
  assign m2_wstrb = down[2].w_strb;
  assign m2_wlast = down[2].w_last;
  assign m2_wvalid = down[2].w_valid;
  assign down[2].w_ready = m2_wready;
  assign down[2].b_id = m2_bid;
  assign down[2].b_resp = m2_bresp;
  assign down[2].b_valid = m2_bvalid;
  assign m2_bready = down[2].b_ready;
  assign m2_arid = down[2].ar_id;
  assign m2_araddr = down[2].ar_addr;
  assign m2_arlen = down[2].ar_len;
  assign m2_arsize = down[2].ar_size;
  assign m2_arburst = down[2].ar_burst;
  assign m2_arlock = down[2].ar_lock;
  assign m2_arcache = down[2].ar_cache;
  assign m2_arprot = down[2].ar_prot;
  assign m2_arqos = down[2].ar_qos;
  assign m2_aruser = down[2].ar_user;
  assign m2_arvalid = down[2].ar_valid;
  assign down[2].ar_ready = m2_arready;
  assign down[2].r_id = m2_rid;
  assign down[2].r_data = m2_rdata;
  assign down[2].r_resp = m2_rresp;
  assign down[2].r_last = m2_rlast;
  assign down[2].r_valid = m2_rvalid;
  assign m2_rready = down[2].r_ready;

  // down[3] to m3
  assign m3_awid = down[3].aw_id;
  assign m3_awaddr = down[3].aw_addr;
  assign m3_awlen = down[3].aw_len;
  assign m3_awsize = down[3].aw_size;
  assign m3_awburst = down[3].aw_burst;
  assign m3_awlock = down[3].aw_lock;
  assign m3_awcache = down[3].aw_cache;
  assign m3_awprot = down[3].aw_prot;
  assign m3_awqos = down[3].aw_qos;
  assign m3_awuser = down[3].aw_user;
  assign m3_awvalid = down[3].aw_valid;
  assign down[3].aw_ready = m3_awready;
  assign m3_wdata = down[3].w_data;
  assign m3_wstrb = down[3].w_strb;
  assign m3_wlast = down[3].w_last;
  assign m3_wvalid = down[3].w_valid;
  assign down[3].w_ready = m3_wready;
  assign down[3].b_id = m3_bid;
  assign down[3].b_resp = m3_bresp;
  assign down[3].b_valid = m3_bvalid;
  assign m3_bready = down[3].b_ready;
  assign m3_arid = down[3].ar_id;
  assign m3_araddr = down[3].ar_addr;
  assign m3_arlen = down[3].ar_len;
  assign m3_arsize = down[3].ar_size;
  assign m3_arburst = down[3].ar_burst;
  assign m3_arlock = down[3].ar_lock;
  assign m3_arcache = down[3].ar_cache;
  assign m3_arprot = down[3].ar_prot;
  assign m3_arqos = down[3].ar_qos;
  assign m3_aruser = down[3].ar_user;
  assign m3_arvalid = down[3].ar_valid;
  assign down[3].ar_ready = m3_arready;
  assign down[3].r_id = m3_rid;
  assign down[3].r_data = m3_rdata;
  assign down[3].r_resp = m3_rresp;
  assign down[3].r_last = m3_rlast;
  assign down[3].r_valid = m3_rvalid;
  assign m3_rready = down[3].r_ready;

  // Table port
  assign t_arid = table_port.ar_id;
  assign t_araddr = table_port.ar_addr;
  assign t_arlen = table_port.ar_len;
  assign t_arsize = table_port.ar_size;
  assign t_arburst = table_port.ar_burst;
  assign t_arcache = table_port.ar_cache;
  assign t_arprot = table_port.ar_prot;
  assign t_arvalid = table_port.ar_valid;
  assign table_port.ar_ready = t_arready;
  assign table_port.r_id = t_rid;
  assign table_port.r_data = t_rdata;
  assign table_port.r_resp = t_rresp;
  assign table_port.r_last = t_rlast;
  assign table_port.r_valid = t_rvalid;
  assign t_rready = table_port.r_ready;

  assign t_awid = table_port.aw_id;
  assign t_awaddr = table_port.aw_addr;
  assign t_awlen = table_port.aw_len;
  assign t_awsize = table_port.aw_size;
  assign t_awburst = table_port.aw_burst;
  assign t_awcache = table_port.aw_cache;
  assign t_awprot = table_port.aw_prot;
  assign t_awvalid = table_port.aw_valid;
  assign table_port.aw_ready = t_awready;
  assign t_wdata = table_port.w_data;
  assign t_wstrb = table_port.w_strb;
  assign t_wlast = table_port.w_last;
  assign t_wvalid = table_port.w_valid;
  assign table_port.w_ready = t_wready;
  assign table_port.b_id = t_bid;
  assign table_port.b_resp = t_bresp;
  assign table_port.b_valid = t_bvalid;
  assign t_bready = table_port.b_ready;

  // APB
  assign apb.psel = apb_select;
  assign apb.penable = apb_enable;
  assign apb.pwrite = apb_pwrite;
  assign apb.paddr = apb_paddr;
  assign apb.pwdata = apb_pwdata;
  assign apb.pstrb = apb_pstrb;
  assign apb.pprot = apb_pprot;
  assign apb_pready = apb.pready && apb_ready_open;
  assign apb_prdata = apb.prdata;
  assign apb_pslverr = apb.pslverr;

  // Invalidation unit and ring node
  kt_inv u_inv (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(command),
      .ring(ring),
      .ports(inv_port),
      .l2(inv_l2),
      .ptw(inv_ptw),
      .ctx(inv_ctx),
      .idle(inv_idle)
  );

  kt_inv_ring #(
      .RING_SETTLE(RING_SETTLE)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .node_id(node_id),
      .ring_in_open(ports_open),
      .ring_in_req(ring_in_req),
      .ring_in_ack(ring_in_ack),
      .ring_in_data(ring_in_data),
      .ring_out_req(ring_out_req),
      .ring_out_ack(ring_out_ack),
      .ring_out_data(ring_out_data),
      .ring(ring)
  );

  // Raw client requests, seen even while the ports are closed
  assign client_request = {
    s3_arvalid || s3_awvalid || s3_wvalid,
    s2_arvalid || s2_awvalid || s2_wvalid,
    s1_arvalid || s1_awvalid || s1_wvalid,
    s0_arvalid || s0_awvalid || s0_wvalid
  };

  // Clock-gate wake-ups: anything that reaches a unit's state in this cycle
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_wake
    assign gated_idle[port] = port_idle[port];
    assign gated_wake[port] = client[port].ar_valid || client[port].aw_valid ||
        client[port].w_valid || l2_req[port].fill_valid || ctx[port].desc_fill_valid ||
        down[port].r_valid || down[port].b_valid || inv_port[port].apply;
    assign l2_request[port] = l2_req[port].req_valid;
  end

  for (genvar source = 0; source <= NUM_PORTS; source++) begin : g_fault_wake
    assign fault_arriving[source] = fault_source[source].valid;
  end

  assign gated_idle[GATE_L2] = l2_idle;
  assign gated_idle[GATE_WALKER] = ptw_idle;
  assign gated_idle[GATE_FAULT] = fault_idle;
  assign gated_wake[GATE_L2] = l2_request != '0 || walk.rsp_valid || inv_l2.apply;
  assign gated_wake[GATE_WALKER] = walk.req_valid || desc.req_valid || table_port.r_valid ||
      inv_ptw.apply;
  assign gated_wake[GATE_FAULT] = fault_arriving != '0 || table_port.b_valid;

  // Q-Channel and clock gates
  kt_power u_power (
      .clk(clk),
      .rst_n(rst_n),
      .power(power_ctl),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .qactive(qactive),
      .client_request(client_request),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .ring_in_req(ring_in_req),
      .ring_out_ack(ring_out_ack),
      .ports_open(ports_open),
      .apb_select(apb_select),
      .apb_enable(apb_enable),
      .apb_ready_open(apb_ready_open),
      .gated_idle(gated_idle),
      .gated_wake(gated_wake),
      .ctx_idle(ctx_idle),
      .inv_idle(inv_idle),
      .gated_clk(gated_clk),
      .test_enable(test_enable)
  );

  // Registers
  kt_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .cfg(cfg),
      .fq(fq),
      .cmd(command),
      .power(power_ctl)
  );

  // Client ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    kt_utlb #(
        .PORT(port)
    ) u_utlb (
        .clk(gated_clk[port]),
        .rst_n(rst_n),
        .client(client[port]),
        .down(down[port]),
        .ctx(ctx[port]),
        .l2(l2_req[port]),
        .cfg(cfg),
        .inv(inv_port[port]),
        .fault(fault_source[port]),
        .idle(port_idle[port])
    );
  end

  // Descriptor cache
  kt_ctx u_ctx (
      .clk  (clk),
      .rst_n(rst_n),
      .ports(ctx),
      .desc (desc),
      .cfg  (cfg),
      .inv  (inv_ctx),
      .idle (ctx_idle)
  );

  // L2 TLB
  kt_l2tlb u_l2tlb (
      .clk  (gated_clk[GATE_L2]),
      .rst_n(rst_n),
      .ports(l2_req),
      .walk (walk),
      .inv  (inv_l2),
      .idle (l2_idle)
  );

  // Walker and walk caches
  kt_ptw u_ptw (
      .clk(gated_clk[GATE_WALKER]),
      .rst_n(rst_n),
      .walk(walk),
      .desc(desc),
      .table_port(table_port),
      .inv(inv_ptw),
      .fault(fault_source[NUM_PORTS]),
      .idle(ptw_idle)
  );

  // Fault queues
  kt_fault u_fault (
      .clk(gated_clk[GATE_FAULT]),
      .rst_n(rst_n),
      .sources(fault_source),
      .cfg(cfg),
      .fq(fq),
      .table_port(table_port),
      .irq_secure(irq_secure),
      .irq_normal(irq_normal),
      .idle(fault_idle)
  );
endmodule
