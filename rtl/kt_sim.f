// Keene-TLB simulation file list: the synthesis list, macro models and bound checkers
-f rtl/kt.f

rtl/lib/sim/fakeram7_128x64.sv

rtl/sva/kt_ctx_sva.sv
rtl/sva/kt_ctx_bind.sv
rtl/sva/kt_regs_sva.sv
rtl/sva/kt_regs_bind.sv
