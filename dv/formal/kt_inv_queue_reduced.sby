[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang kt_size_pkg.sv kt_pkg.sv kt_cmd_if.sv kt_ring_if.sv kt_inv_if.sv kt_inv_queue.sv kt_inv_drain.sv kt_inv.sv kt_inv_queue_ref.sv kt_inv_queue_formal.sv --top kt_inv_queue_formal
prep -top kt_inv_queue_formal

[files]
../../syn/reduced/kt_size_pkg.sv
../../rtl/pkg/kt_pkg.sv
../../rtl/if/kt_cmd_if.sv
../../rtl/if/kt_ring_if.sv
../../rtl/if/kt_inv_if.sv
../../rtl/inv/kt_inv_queue.sv
../../rtl/inv/kt_inv_drain.sv
../../rtl/inv/kt_inv.sv
../../rtl/sva/kt_inv_queue_ref.sv
kt_inv_queue_formal.sv
