[options]
mode prove

[engines]
abc pdr

[script]
# The neighbours' levels reach exactly one flop of kt_power, the first of
# their synchronizer, so that the answer cannot split on a changing level
read_slang kt_size_pkg.sv kt_pkg.sv kt_power_if.sv kt_sync.sv kt_clock_gate.sv kt_power.sv --top kt_power --allow-toplevel-iface-ports
prep -top kt_power
flatten
dffunmap
select -assert-count 1 w:ring_in_req %co*:-$dff[Q] t:$dff %i
select -assert-count 1 w:ring_out_ack %co*:-$dff[Q] t:$dff %i
design -reset

read_slang kt_size_pkg.sv kt_pkg.sv kt_power_if.sv kt_sync.sv kt_clock_gate.sv kt_power.sv kt_power_formal.sv --top kt_power_formal
prep -top kt_power_formal

[files]
../../rtl/pkg/kt_size_pkg.sv
../../rtl/pkg/kt_pkg.sv
../../rtl/if/kt_power_if.sv
../../rtl/lib/kt_sync.sv
../../rtl/lib/sim/kt_clock_gate.sv
../../rtl/power/kt_power.sv
kt_power_formal.sv
