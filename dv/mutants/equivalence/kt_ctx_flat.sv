// kt_ctx with its interfaces opened into plain ports, because read_slang takes no top with
// interface ports
module kt_ctx_flat
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    output ctx_entry_t [NUM_PORTS-1:0][CTX_ENTRIES-1:0] entries,
    output logic [NUM_PORTS-1:0][CTX_ENTRIES-1:0] written,
    input logic [NUM_PORTS-1:0] miss_valid,
    input logic [NUM_PORTS-1:0][SID_WIDTH-1:0] miss_sid,
    input logic [NUM_PORTS-1:0] miss_world,
    output logic [NUM_PORTS-1:0] miss_ready,
    output logic [NUM_PORTS-1:0] desc_fill_valid,
    output desc_fill_t [NUM_PORTS-1:0] desc_fill,

    // Walker
    output logic desc_req_valid,
    input logic desc_req_ready,
    output desc_req_t desc_req,
    input logic desc_rsp_valid,
    input desc_rsp_t desc_rsp,

    input world_cfg_t [NUM_WORLDS-1:0] cfg_world,

    // Invalidation
    input logic inv_apply,
    input inv_cmd_t inv_cmd,
    input logic inv_epoch,
    output logic inv_busy,
    output logic [1:0] inv_pending,

    output logic idle
);

  kt_ctx_if ports[NUM_PORTS] ();
  kt_desc_if desc ();
  kt_cfg_if cfg ();
  kt_inv_if inv ();

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign entries[port] = ports[port].entries;
    assign written[port] = ports[port].written;
    assign ports[port].miss_valid = miss_valid[port];
    assign ports[port].miss_sid = miss_sid[port];
    assign ports[port].miss_world = miss_world[port];
    assign miss_ready[port] = ports[port].miss_ready;
    assign desc_fill_valid[port] = ports[port].desc_fill_valid;
    assign desc_fill[port] = ports[port].desc_fill;
  end

  assign desc_req_valid = desc.req_valid;
  assign desc.req_ready = desc_req_ready;
  assign desc_req = desc.req;
  assign desc.rsp_valid = desc_rsp_valid;
  assign desc.rsp = desc_rsp;
  assign cfg.world = cfg_world;
  assign inv.apply = inv_apply;
  assign inv.cmd = inv_cmd;
  assign inv.epoch = inv_epoch;
  assign inv_busy = inv.busy;
  assign inv_pending = inv.pending;

  kt_ctx u_ctx (
      .clk  (clk),
      .rst_n(rst_n),
      .ports(ports),
      .desc (desc),
      .cfg  (cfg),
      .inv  (inv),
      .idle (idle)
  );
endmodule
