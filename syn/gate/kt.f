// Keene-TLB synthesis file list at gate-level test sizes, with the clock gate on the ASAP7 cell
-f syn/gate/kt_common.f

rtl/lib/kt_clock_gate.sv
