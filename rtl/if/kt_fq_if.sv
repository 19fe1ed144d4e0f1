// Fault queue indexes and status between kt_regs and kt_fault
interface kt_fq_if;
  import kt_pkg::*;

  // FQ_CONS of each bank
  logic [NUM_WORLDS-1:0][15:0] cons;

  // FQ_PROD of each bank
  logic [NUM_WORLDS-1:0][15:0] prod;

  // One-cycle pulses that set FQ_STATUS.OVERFLOW and FQ_STATUS.WRITE_ERROR
  logic [NUM_WORLDS-1:0] overflow_set;
  logic [NUM_WORLDS-1:0] write_error_set;

  modport regs(output cons, input prod, overflow_set, write_error_set);
  modport fault(input cons, output prod, overflow_set, write_error_set);
endinterface
