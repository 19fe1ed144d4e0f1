// L2 to walker: misses go out, leaves and walk faults come back
interface kt_walk_if;
  import kt_pkg::*;

  logic req_valid;
  logic req_ready;
  walk_req_t req;

  logic rsp_valid;
  logic rsp_ready;
  walk_rsp_t rsp;

  modport l2(output req_valid, req, input req_ready, input rsp_valid, rsp, output rsp_ready);
  modport walker(input req_valid, req, output req_ready, output rsp_valid, rsp, input rsp_ready);
endinterface
