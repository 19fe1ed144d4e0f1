// Fault record from a port or the walker to kt_fault
interface kt_fault_if;
  import kt_pkg::*;

  // No backpressure: kt_fault drops a record it cannot hold and flags overflow
  logic valid;
  fault_rec_t record;

  modport source(output valid, record);
  modport sink(input valid, record);
endinterface
