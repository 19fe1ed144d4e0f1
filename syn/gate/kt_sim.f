// Keene-TLB simulation file list at gate-level test sizes, with behavioural models and bound checkers
-f syn/gate/kt_common.f

rtl/lib/sim/kt_clock_gate.sv
rtl/lib/sim/fakeram7_128x64.sv

rtl/sva/kt_fifo_sva.sv
rtl/sva/kt_fifo_bind.sv
rtl/sva/kt_l2tlb_arb_sva.sv
rtl/sva/kt_l2tlb_arb_bind.sv
rtl/sva/kt_ctx_sva.sv
rtl/sva/kt_ctx_bind.sv
rtl/sva/kt_regs_sva.sv
rtl/sva/kt_regs_bind.sv
rtl/sva/kt_fault_sva.sv
rtl/sva/kt_fault_bind.sv
rtl/sva/kt_l2tlb_sva.sv
rtl/sva/kt_l2tlb_bind.sv
rtl/sva/kt_ptw_sva.sv
rtl/sva/kt_ptw_bind.sv
rtl/sva/kt_pwc_sva.sv
rtl/sva/kt_pwc_bind.sv
rtl/sva/kt_utlb_sva.sv
rtl/sva/kt_utlb_bind.sv
rtl/sva/kt_inv_queue_ref.sv
rtl/sva/kt_inv_sva.sv
rtl/sva/kt_inv_bind.sv
rtl/sva/kt_inv_drain_ref.sv
rtl/sva/kt_inv_drain_sva.sv
rtl/sva/kt_inv_drain_bind.sv
rtl/sva/kt_inv_ring_sva.sv
rtl/sva/kt_inv_ring_bind.sv
rtl/sva/kt_inv_ring_table_sva.sv
rtl/sva/kt_inv_ring_table_bind.sv

rtl/sva/kt_power_sva.sv
rtl/sva/kt_power_bind.sv
