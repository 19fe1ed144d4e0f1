[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang kt_size_pkg.sv kt_pkg.sv kt_l2tlb_pkg.sv kt_l2tlb_super.sv kt_l2tlb_super_formal.sv --top kt_l2tlb_super_formal
prep -top kt_l2tlb_super_formal

[files]
../../syn/gate/kt_size_pkg.sv
../../rtl/pkg/kt_pkg.sv
../../rtl/l2tlb/kt_l2tlb_pkg.sv
../../rtl/l2tlb/kt_l2tlb_super.sv
kt_l2tlb_super_formal.sv
