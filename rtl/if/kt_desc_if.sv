// Descriptor fetch, kt_ctx to the walker
interface kt_desc_if;
  import kt_pkg::*;

  logic req_valid;
  logic req_ready;
  desc_req_t req;

  // No backpressure on the answer
  logic rsp_valid;
  desc_rsp_t rsp;

  modport ctx(output req_valid, req, input req_ready, input rsp_valid, rsp);
  modport walker(input req_valid, req, output req_ready, output rsp_valid, rsp);
endinterface
