// Keene-TLB design files at gate-level test sizes, shared by its synthesis and simulation lists
syn/gate/kt_size_pkg.sv
rtl/pkg/kt_pkg.sv
rtl/utlb/kt_utlb_pkg.sv
rtl/l2tlb/kt_l2tlb_pkg.sv
rtl/ptw/kt_ptw_pkg.sv

rtl/if/kt_apb_if.sv
rtl/if/kt_axi_if.sv
rtl/if/kt_cfg_if.sv
rtl/if/kt_cmd_if.sv
rtl/if/kt_ctx_if.sv
rtl/if/kt_desc_if.sv
rtl/if/kt_fault_if.sv
rtl/if/kt_fq_if.sv
rtl/if/kt_inv_if.sv
rtl/if/kt_l2_req_if.sv
rtl/if/kt_power_if.sv
rtl/if/kt_pwc_if.sv
rtl/if/kt_ring_if.sv
rtl/if/kt_walk_if.sv

rtl/lib/kt_ram_sp.sv
rtl/lib/kt_sync.sv
rtl/lib/kt_fifo.sv

rtl/utlb/kt_utlb_entries.sv
rtl/utlb/kt_utlb_queue.sv
rtl/utlb/kt_utlb_pipe.sv
rtl/utlb/kt_utlb_pages.sv
rtl/utlb/kt_utlb_wbuf.sv
rtl/utlb/kt_utlb_resp.sv
rtl/utlb/kt_utlb.sv

rtl/l2tlb/kt_l2tlb_arb.sv
rtl/l2tlb/kt_l2tlb_ctx.sv
rtl/l2tlb/kt_l2tlb_super.sv
rtl/l2tlb/kt_l2tlb_bank.sv
rtl/l2tlb/kt_l2tlb_meta.sv
rtl/l2tlb/kt_l2tlb.sv

rtl/ptw/kt_pwc.sv
rtl/ptw/kt_ptw_pipe.sv
rtl/ptw/kt_ptw.sv

rtl/ctx/kt_ctx.sv

rtl/regs/kt_regs.sv

rtl/inv/kt_inv_queue.sv
rtl/inv/kt_inv_drain.sv
rtl/inv/kt_inv.sv
rtl/inv/kt_inv_ring_rx.sv
rtl/inv/kt_inv_ring_tx.sv
rtl/inv/kt_inv_ring_table.sv
rtl/inv/kt_inv_ring.sv

rtl/fault/kt_fault.sv

rtl/power/kt_power.sv

rtl/top/kt_top.sv
