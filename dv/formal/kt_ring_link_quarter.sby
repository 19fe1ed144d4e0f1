[options]
mode prove

[engines]
abc pdr

[script]
read_slang kt_size_pkg.sv kt_pkg.sv kt_sync.sv kt_inv_ring_tx.sv kt_inv_ring_rx.sv kt_ring_link_formal.sv --top kt_ring_link_formal -G CLOCK_RATIO=4 -G SETTLE_CYCLES=16
prep -top kt_ring_link_formal
flatten
async2sync
chformal -lower
dffunmap
techmap
techmap -map kt_ring_link_ticks.v t:$_DFF_P_
select -assert-none t:$_*DFF* t:$_DLATCH*

[files]
../../rtl/pkg/kt_size_pkg.sv
../../rtl/pkg/kt_pkg.sv
../../rtl/lib/kt_sync.sv
../../rtl/inv/kt_inv_ring_tx.sv
../../rtl/inv/kt_inv_ring_rx.sv
kt_ring_link_formal.sv
kt_ring_link_ticks.v
