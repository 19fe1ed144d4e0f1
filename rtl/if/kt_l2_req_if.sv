// Port to L2: one request per pending page, and the L2's answer back
interface kt_l2_req_if;
  import kt_pkg::*;

  // Request, from the port's cycle-1 register
  logic req_valid;
  logic req_ready;
  l2_req_t req;

  // Answer. No backpressure: the port takes every answer in the cycle it is valid.
  logic fill_valid;
  fill_t fill;

  modport port(output req_valid, req, input req_ready, input fill_valid, fill);
  modport l2(input req_valid, req, output req_ready, output fill_valid, fill);
endinterface
