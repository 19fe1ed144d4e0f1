# Keene-TLB timing at 425 MHz, in ASAP7 units (ps), for the full design and
# for each unit laid out alone
# The stock flow reads clk_period by name to set the ABC delay target
set clk_period 2350
create_clock -name clk -period $clk_period [get_ports clk]
set design [current_design]

# Port budgets of a unit laid out alone
#
# A unit's ports get the times that its neighbours leave it in the full
# design, taken from the make synth netlist of kt_top at the slow corner for
# the maximum delays and at the fast corner for the minimum delays, with ideal
# clocks and no wires. An input's maximum delay is the latest arrival of the
# driving unit's output plus a wire margin of 150 ps, which stands for the wire
# between two placed units and the skew between their clock trees. Its minimum
# delay is the earliest arrival. An output's maximum delay is the receiving
# unit's path from that input to its first flop, setup included, and its
# minimum delay is the receiver's hold requirement at that input. Every bit of a
# port group gets the worst of its group. The receiver carries the margin, so a
# boundary fits when its latest arrival plus 150 ps is no later than its
# earliest required time, and make budgets prints each group's fit.
proc apply_unit_budgets {design budgets period reference} {
  set covered {}
  foreach budget $budgets {
    lassign $budget unit direction group max_delay min_delay
    if {$unit ne $design} { continue }
    set ports [get_ports -quiet [string map {[ \\[ ] \\]} $group]]
    if {![llength $ports]} { error "budget group $group of $unit matches no port" }

    # A group without a timed path in the full design keeps the share of a
    # client port, so that it is still constrained
    if {$direction eq "flat"} {
      foreach port $ports {
        if {[get_property $port direction] eq "input"} {
          set_input_delay -max [expr {0.30 * $period}] -clock clk -reference_pin $reference $port
          set_input_delay -min [expr {0.05 * $period}] -clock clk -reference_pin $reference $port
        } else {
          set_output_delay -max [expr {0.30 * $period}] -clock clk -reference_pin $reference $port
          set_output_delay -min [expr {0.05 * $period}] -clock clk -reference_pin $reference $port
        }
      }
    } elseif {$direction eq "input"} {
      set_input_delay -max $max_delay -clock clk -reference_pin $reference $ports
      set_input_delay -min $min_delay -clock clk -reference_pin $reference $ports
    } else {
      set_output_delay -max $max_delay -clock clk -reference_pin $reference $ports
      set_output_delay -min $min_delay -clock clk -reference_pin $reference $ports
    }
    foreach port $ports { lappend covered [get_full_name $port] }
  }
  return $covered
}

# Generated port budgets, begin
# Written by syn/budgets.tcl through make budgets, from the make synth netlist of kt_top.
# Unit, direction, port group, maximum and minimum delay in ps.
set unit_budgets {
  {kt_ctx input cfg.world 274 44}
  {kt_ctx input desc.req_ready 545 63}
  {kt_ctx input desc.rsp 797 71}
  {kt_ctx input desc.rsp_valid 566 61}
  {kt_ctx input inv.apply 567 61}
  {kt_ctx input inv.cmd 263 47}
  {kt_ctx input inv.epoch 266 49}
  {kt_ctx input rst_n 385 35}
  {kt_ctx input ports[0].miss_sid 257 44}
  {kt_ctx input ports[0].miss_valid 662 59}
  {kt_ctx input ports[0].miss_world 255 46}
  {kt_ctx input ports[1].miss_sid 257 44}
  {kt_ctx input ports[1].miss_valid 664 58}
  {kt_ctx input ports[1].miss_world 255 46}
  {kt_ctx input ports[2].miss_sid 259 46}
  {kt_ctx input ports[2].miss_valid 661 59}
  {kt_ctx input ports[2].miss_world 250 44}
  {kt_ctx input ports[3].miss_sid 259 46}
  {kt_ctx input ports[3].miss_valid 613 59}
  {kt_ctx input ports[3].miss_world 257 47}
  {kt_ctx output desc.req 167 19}
  {kt_ctx output desc.req_valid 293 24}
  {kt_ctx output idle 1104 33}
  {kt_ctx output inv.pending 321 53}
  {kt_ctx output ports[0].desc_fill_valid 1174 36}
  {kt_ctx output ports[0].desc_fill 1210 22}
  {kt_ctx output ports[0].entries 489 63}
  {kt_ctx output ports[0].miss_ready 352 25}
  {kt_ctx output ports[1].desc_fill_valid 1112 35}
  {kt_ctx output ports[1].desc_fill 1197 21}
  {kt_ctx output ports[1].entries 470 62}
  {kt_ctx output ports[1].miss_ready 321 15}
  {kt_ctx output ports[2].desc_fill_valid 1109 35}
  {kt_ctx output ports[2].desc_fill 1203 22}
  {kt_ctx output ports[2].entries 469 65}
  {kt_ctx output ports[2].miss_ready 338 25}
  {kt_ctx output ports[3].desc_fill_valid 1051 35}
  {kt_ctx output ports[3].desc_fill 1210 22}
  {kt_ctx output ports[3].entries 515 65}
  {kt_ctx output ports[3].miss_ready 371 25}
  {kt_fault input cfg.world 260 44}
  {kt_fault input fq.cons 254 45}
  {kt_fault input rst_n 385 35}
  {kt_fault input table_port.aw_ready 855 118}
  {kt_fault input table_port.b_id 855 118}
  {kt_fault input table_port.b_resp 855 118}
  {kt_fault input table_port.b_valid 855 118}
  {kt_fault input table_port.w_ready 855 118}
  {kt_fault input sources[0].record 255 44}
  {kt_fault input sources[0].valid 605 58}
  {kt_fault input sources[1].record 256 45}
  {kt_fault input sources[1].valid 665 59}
  {kt_fault input sources[2].record 255 44}
  {kt_fault input sources[2].valid 662 59}
  {kt_fault input sources[3].record 256 45}
  {kt_fault input sources[3].valid 608 57}
  {kt_fault input sources[4].record 255 45}
  {kt_fault input sources[4].valid 560 58}
  {kt_fault output fq.overflow_set 49 8}
  {kt_fault output fq.prod 361 36}
  {kt_fault output fq.write_error_set 49 8}
  {kt_fault output idle 1045 18}
  {kt_fault output irq_normal 940 118}
  {kt_fault output irq_secure 940 118}
  {kt_fault output table_port.aw_addr 705 118}
  {kt_fault output table_port.aw_id 705 118}
  {kt_fault output table_port.aw_prot 705 118}
  {kt_fault output table_port.aw_valid 705 118}
  {kt_fault output table_port.b_ready 705 118}
  {kt_fault output table_port.w_data 705 118}
  {kt_fault output table_port.w_last 705 118}
  {kt_fault output table_port.w_valid 705 118}
  {kt_inv_node input cmd.cmd 1358 58}
  {kt_inv_node input cmd.valid 1446 124}
  {kt_inv_node input ctx.pending 421 63}
  {kt_inv_node input l2.busy 255 46}
  {kt_inv_node input l2.pending 511 72}
  {kt_inv_node input ptw.pending 548 62}
  {kt_inv_node input rst_n 385 35}
  {kt_inv_node input ports[0].pending 747 85}
  {kt_inv_node input ports[1].pending 797 80}
  {kt_inv_node input ports[2].pending 715 82}
  {kt_inv_node input ports[3].pending 737 80}
  {kt_inv_node output cmd.free 466 36}
  {kt_inv_node output cmd.ring_reset 116 19}
  {kt_inv_node output cmd.sync_done 470 23}
  {kt_inv_node output ctx.apply 1368 72}
  {kt_inv_node output ctx.cmd 1357 65}
  {kt_inv_node output ctx.epoch 111 21}
  {kt_inv_node output idle 1108 33}
  {kt_inv_node output l2.apply 1086 37}
  {kt_inv_node output l2.cmd 1360 7}
  {kt_inv_node output l2.epoch 197 33}
  {kt_inv_node output ptw.apply 661 24}
  {kt_inv_node output ptw.cmd 723 -7}
  {kt_inv_node output ptw.epoch 123 16}
  {kt_inv_node output ports[0].apply 1162 38}
  {kt_inv_node output ports[0].cmd 1223 56}
  {kt_inv_node output ports[0].epoch 692 40}
  {kt_inv_node output ports[1].apply 1195 39}
  {kt_inv_node output ports[1].cmd 1276 43}
  {kt_inv_node output ports[1].epoch 699 35}
  {kt_inv_node output ports[2].apply 1301 37}
  {kt_inv_node output ports[2].cmd 1337 58}
  {kt_inv_node output ports[2].epoch 723 64}
  {kt_inv_node output ports[3].apply 1242 37}
  {kt_inv_node output ports[3].cmd 1266 58}
  {kt_inv_node output ports[3].epoch 632 58}
  {kt_l2tlb input inv.apply 612 79}
  {kt_l2tlb input inv.cmd 303 59}
  {kt_l2tlb input inv.epoch 313 69}
  {kt_l2tlb input rst_n 385 35}
  {kt_l2tlb input walk.req_ready 1119 79}
  {kt_l2tlb input walk.rsp 1057 72}
  {kt_l2tlb input walk.rsp_valid 489 68}
  {kt_l2tlb input ports[0].req_valid 610 62}
  {kt_l2tlb input ports[0].req 258 44}
  {kt_l2tlb input ports[1].req_valid 666 61}
  {kt_l2tlb input ports[1].req 253 44}
  {kt_l2tlb input ports[2].req_valid 665 61}
  {kt_l2tlb input ports[2].req 258 44}
  {kt_l2tlb input ports[3].req_valid 617 61}
  {kt_l2tlb input ports[3].req 253 44}
  {kt_l2tlb output idle 1034 17}
  {kt_l2tlb output inv.busy 204 29}
  {kt_l2tlb output inv.pending 263 42}
  {kt_l2tlb output walk.req 771 9}
  {kt_l2tlb output walk.req_valid 414 23}
  {kt_l2tlb output walk.rsp_ready 231 9}
  {kt_l2tlb output ports[0].fill_valid 1185 37}
  {kt_l2tlb output ports[0].fill 1141 16}
  {kt_l2tlb output ports[0].req_ready 755 29}
  {kt_l2tlb output ports[1].fill_valid 1234 36}
  {kt_l2tlb output ports[1].fill 1159 17}
  {kt_l2tlb output ports[1].req_ready 725 35}
  {kt_l2tlb output ports[2].fill_valid 1337 34}
  {kt_l2tlb output ports[2].fill 1267 16}
  {kt_l2tlb output ports[2].req_ready 653 36}
  {kt_l2tlb output ports[3].fill_valid 1279 35}
  {kt_l2tlb output ports[3].fill 1161 17}
  {kt_l2tlb output ports[3].req_ready 631 36}
  {kt_power input apb_penable 1090 118}
  {kt_power input apb_psel 1090 118}
  {kt_power input client_request 906 126}
  {kt_power input ctx_idle 447 63}
  {kt_power input gated_idle 772 64}
  {kt_power input gated_wake 963 71}
  {kt_power input inv_idle 669 71}
  {kt_power input power.accept_enable 252 45}
  {kt_power input power.clock_gate 253 44}
  {kt_power input qreqn 1090 118}
  {kt_power input ring_in_req 150 0}
  {kt_power input ring_out_ack 150 0}
  {kt_power input rst_n 385 35}
  {kt_power input test_enable 1090 118}
  {kt_power output apb_enable 487 13}
  {kt_power output apb_ready_open 967 129}
  {kt_power output apb_select 486 16}
  {kt_power output ports_open 1422 33}
  {kt_power output qacceptn 940 118}
  {kt_power output qactive 940 118}
  {kt_power output qdeny 940 118}
  {kt_ptw input desc.req 256 45}
  {kt_ptw input desc.req_valid 508 61}
  {kt_ptw input inv.apply 600 75}
  {kt_ptw input inv.cmd 296 59}
  {kt_ptw input inv.epoch 303 65}
  {kt_ptw input rst_n 385 35}
  {kt_ptw input table_port.ar_ready 855 118}
  {kt_ptw input table_port.r_data 855 118}
  {kt_ptw input table_port.r_id 855 118}
  {kt_ptw input table_port.r_last 855 118}
  {kt_ptw input table_port.r_resp 855 118}
  {kt_ptw input table_port.r_valid 855 118}
  {kt_ptw input walk.req 837 71}
  {kt_ptw input walk.req_valid 487 75}
  {kt_ptw input walk.rsp_ready 494 78}
  {kt_ptw output desc.req_ready 281 15}
  {kt_ptw output desc.rsp 644 11}
  {kt_ptw output desc.rsp_valid 281 27}
  {kt_ptw output fault.record 337 16}
  {kt_ptw output fault.valid 277 35}
  {kt_ptw output idle 1033 16}
  {kt_ptw output inv.pending 266 43}
  {kt_ptw output table_port.ar_addr 705 118}
  {kt_ptw output table_port.ar_id 705 118}
  {kt_ptw output table_port.ar_len 705 118}
  {kt_ptw output table_port.ar_prot 705 118}
  {kt_ptw output table_port.ar_valid 705 118}
  {kt_ptw output table_port.r_ready 705 118}
  {kt_ptw output walk.req_ready 224 47}
  {kt_ptw output walk.rsp 84 15}
  {kt_ptw output walk.rsp_valid 290 33}
  {kt_regs input apb.paddr 1090 118}
  {kt_regs input apb.penable 1125 57}
  {kt_regs input apb.pprot 1090 118}
  {kt_regs input apb.psel 1116 62}
  {kt_regs input apb.pstrb 1090 118}
  {kt_regs input apb.pwdata 1090 118}
  {kt_regs input apb.pwrite 1090 118}
  {kt_regs input cmd.free 568 65}
  {kt_regs input cmd.ring_reset 278 57}
  {kt_regs input cmd.sync_done 282 58}
  {kt_regs input fq.overflow_set 251 44}
  {kt_regs input fq.prod 474 60}
  {kt_regs input fq.write_error_set 251 44}
  {kt_regs input rst_n 385 35}
  {kt_regs output apb.prdata 940 118}
  {kt_regs output apb.pready 967 130}
  {kt_regs output apb.pslverr 940 118}
  {kt_regs output cfg.world 1571 6}
  {kt_regs output cmd.cmd 219 6}
  {kt_regs output cmd.valid 293 9}
  {kt_regs output fq.cons 1432 37}
  {kt_regs output power.accept_enable 204 27}
  {kt_regs output power.clock_gate 132 21}
  {kt_utlb input cfg.world 274 47}
  {kt_utlb input client.ar_addr 855 118}
  {kt_utlb input client.ar_burst 855 118}
  {kt_utlb input client.ar_cache 855 118}
  {kt_utlb input client.ar_id 855 118}
  {kt_utlb input client.ar_len 855 118}
  {kt_utlb input client.ar_lock 855 118}
  {kt_utlb input client.ar_prot 855 118}
  {kt_utlb input client.ar_qos 855 118}
  {kt_utlb input client.ar_size 855 118}
  {kt_utlb input client.ar_user 855 118}
  {kt_utlb input client.ar_valid 879 95}
  {kt_utlb input client.aw_addr 855 118}
  {kt_utlb input client.aw_burst 855 118}
  {kt_utlb input client.aw_cache 855 118}
  {kt_utlb input client.aw_id 855 118}
  {kt_utlb input client.aw_len 855 118}
  {kt_utlb input client.aw_lock 855 118}
  {kt_utlb input client.aw_prot 855 118}
  {kt_utlb input client.aw_qos 855 118}
  {kt_utlb input client.aw_size 855 118}
  {kt_utlb input client.aw_user 855 118}
  {kt_utlb input client.aw_valid 891 98}
  {kt_utlb input client.b_ready 855 118}
  {kt_utlb input client.r_ready 855 118}
  {kt_utlb input client.w_data 855 118}
  {kt_utlb input client.w_last 855 118}
  {kt_utlb input client.w_strb 855 118}
  {kt_utlb input client.w_valid 883 78}
  {kt_utlb input ctx.desc_fill 778 58}
  {kt_utlb input ctx.desc_fill_valid 538 62}
  {kt_utlb input ctx.entries 298 46}
  {kt_utlb input ctx.miss_ready 1261 80}
  {kt_utlb input down.ar_ready 855 118}
  {kt_utlb input down.aw_ready 855 118}
  {kt_utlb input down.b_id 855 118}
  {kt_utlb input down.b_resp 855 118}
  {kt_utlb input down.b_valid 855 118}
  {kt_utlb input down.r_data 855 118}
  {kt_utlb input down.r_id 855 118}
  {kt_utlb input down.r_last 855 118}
  {kt_utlb input down.r_resp 855 118}
  {kt_utlb input down.r_valid 855 118}
  {kt_utlb input down.w_ready 855 118}
  {kt_utlb input inv.apply 611 76}
  {kt_utlb input inv.cmd 305 59}
  {kt_utlb input inv.epoch 310 65}
  {kt_utlb input l2.fill 644 44}
  {kt_utlb input l2.fill_valid 661 57}
  {kt_utlb input l2.req_ready 1160 138}
  {kt_utlb input rst_n 385 35}
  {kt_utlb output client.ar_ready 739 132}
  {kt_utlb output client.aw_ready 739 132}
  {kt_utlb output client.b_id 705 118}
  {kt_utlb output client.b_resp 705 118}
  {kt_utlb output client.b_valid 705 118}
  {kt_utlb output client.r_data 705 118}
  {kt_utlb output client.r_id 705 118}
  {kt_utlb output client.r_last 705 118}
  {kt_utlb output client.r_resp 705 118}
  {kt_utlb output client.r_valid 705 118}
  {kt_utlb output client.w_ready 734 129}
  {kt_utlb output ctx.miss_sid 1008 65}
  {kt_utlb output ctx.miss_valid 762 43}
  {kt_utlb output ctx.miss_world 982 90}
  {kt_utlb output down.ar_addr 705 118}
  {kt_utlb output down.ar_burst 705 118}
  {kt_utlb output down.ar_cache 705 118}
  {kt_utlb output down.ar_id 705 118}
  {kt_utlb output down.ar_len 705 118}
  {kt_utlb output down.ar_lock 705 118}
  {kt_utlb output down.ar_prot 705 118}
  {kt_utlb output down.ar_qos 705 118}
  {kt_utlb output down.ar_size 705 118}
  {kt_utlb output down.ar_user 705 118}
  {kt_utlb output down.ar_valid 705 118}
  {kt_utlb output down.aw_addr 705 118}
  {kt_utlb output down.aw_burst 705 118}
  {kt_utlb output down.aw_cache 705 118}
  {kt_utlb output down.aw_id 705 118}
  {kt_utlb output down.aw_len 705 118}
  {kt_utlb output down.aw_lock 705 118}
  {kt_utlb output down.aw_prot 705 118}
  {kt_utlb output down.aw_qos 705 118}
  {kt_utlb output down.aw_size 705 118}
  {kt_utlb output down.aw_user 705 118}
  {kt_utlb output down.aw_valid 705 118}
  {kt_utlb output down.b_ready 705 118}
  {kt_utlb output down.r_ready 705 118}
  {kt_utlb output down.w_data 705 118}
  {kt_utlb output down.w_last 705 118}
  {kt_utlb output down.w_strb 705 118}
  {kt_utlb output down.w_valid 705 118}
  {kt_utlb output fault.record 356 16}
  {kt_utlb output fault.valid 297 24}
  {kt_utlb output idle 1045 16}
  {kt_utlb output inv.pending 323 41}
  {kt_utlb output l2.req 1349 7}
  {kt_utlb output l2.req_valid 1272 23}
  {kt_fault flat table_port.w_strb}
  {kt_fault flat table_port.aw_user}
  {kt_fault flat table_port.aw_qos}
  {kt_fault flat table_port.aw_cache}
  {kt_fault flat table_port.aw_lock}
  {kt_fault flat table_port.aw_burst}
  {kt_fault flat table_port.aw_size}
  {kt_fault flat table_port.aw_len}
  {kt_inv_node flat ring_out_ack}
  {kt_inv_node flat ring_in_data}
  {kt_inv_node flat ring_in_req}
  {kt_inv_node flat ctx.busy}
  {kt_inv_node flat ptw.busy}
  {kt_inv_node flat ports[3].busy}
  {kt_inv_node flat ports[2].busy}
  {kt_inv_node flat ports[1].busy}
  {kt_inv_node flat ports[0].busy}
  {kt_inv_node flat ring_out_data}
  {kt_inv_node flat ring_out_req}
  {kt_inv_node flat ring_in_ack}
  {kt_ctx flat inv.busy}
  {kt_ctx flat ports[3].written}
  {kt_ctx flat ports[2].written}
  {kt_ctx flat ports[1].written}
  {kt_ctx flat ports[0].written}
  {kt_ptw flat inv.busy}
  {kt_ptw flat table_port.ar_user}
  {kt_ptw flat table_port.ar_qos}
  {kt_ptw flat table_port.ar_cache}
  {kt_ptw flat table_port.ar_lock}
  {kt_ptw flat table_port.ar_burst}
  {kt_ptw flat table_port.ar_size}
  {kt_utlb flat ctx.written}
  {kt_utlb flat inv.busy}
}
# Generated port budgets, end

if {$design eq "kt_top"} {
  # Port groups: patterns, then input and output delay as a share of the period,
  # maximum before minimum
  set port_groups {
    client          {s0_* s1_* s2_* s3_*}           {0.30 0.05} {0.30 0.05}
    downstream      {m0_* m1_* m2_* m3_*}           {0.30 0.05} {0.30 0.05}
    table           {t_*}                           {0.30 0.05} {0.30 0.05}
    apb             {apb_*}                         {0.40 0.05} {0.40 0.05}
    qchannel        {qreqn qacceptn qdeny qactive}  {0.40 0.05} {0.40 0.05}
    strap_interrupt {node_id irq_secure irq_normal} {0.40 0.05} {0.40 0.05}
    test            {test_enable}                   {0.40 0.05} {0.40 0.05}
  }

  set grouped {}
  foreach {group patterns input_share output_share} $port_groups {
    set ports [get_ports -quiet $patterns]
    foreach port $ports { lappend grouped [regsub {\[.*\]$} [get_full_name $port] ""] }
    set inputs {}
    set outputs {}
    foreach port $ports {
      if {[get_property $port direction] eq "input"} { lappend inputs $port } else { lappend outputs $port }
    }
    if {[llength $inputs]} {
      set_input_delay -max [expr {[lindex $input_share 0] * $clk_period}] -clock clk $inputs
      set_input_delay -min [expr {[lindex $input_share 1] * $clk_period}] -clock clk $inputs
    }
    if {[llength $outputs]} {
      set_output_delay -max [expr {[lindex $output_share 0] * $clk_period}] -clock clk $outputs
      set_output_delay -min [expr {[lindex $output_share 1] * $clk_period}] -clock clk $outputs
    }
  }

  # rst_n comes from the integrator's reset synchronizer, a flop on clk placed
  # next to the block, so it arrives far earlier than a client port's share.
  # These are the figures of Reset in the interface specification.
  set_input_delay -max 235 -clock clk [get_ports rst_n]
  set_input_delay -min 35 -clock clk [get_ports rst_n]
  lappend grouped rst_n
} else {
  # Every budget counts from the clock as it reaches a flop of the unit rather
  # than from the clock port. This stands for a top-level tree that gives the
  # neighbours the same insertion delay, and without it every input would miss
  # hold by the unit's own clock latency once the tree is built.
  set reference [lindex [all_registers -clock_pins] 0]

  # rst_n is budgeted like any other input, from its arrival in the full design
  set grouped [concat node_id [apply_unit_budgets $design $unit_budgets $clk_period $reference]]

  # test_enable comes straight from its top-level port, as rst_n does
  set test_port [get_ports -quiet test_enable]
  if {[llength $test_port]} {
    set_input_delay -max [expr {0.40 * $clk_period + 150}] -clock clk $test_port
    set_input_delay -min [expr {0.05 * $clk_period}] -clock clk $test_port
    lappend grouped test_enable
  }

  # The outputs of the clock gates are clocks, not data, so each gate cell
  # gets a generated clock (found by type, as synthesis renames the cells).
  # The way from a gate to its port is held to a quarter of the period, as it
  # adds to the insertion delay of the gated unit's clock tree.
  set clock_outputs [get_ports -quiet gated_clk*]
  set gate_index 0
  foreach cell [get_cells -hierarchical -quiet -filter "ref_name =~ ICGx*_ASAP7_75t_R"] {
    create_generated_clock -name gated_clk_$gate_index -source [get_ports clk] -divide_by 1 \
      [get_pins -of_objects $cell -filter "direction == output"]
    incr gate_index
  }
  if {[llength $clock_outputs]} {
    set_max_delay -ignore_clock_latency [expr {0.25 * $clk_period}] -to $clock_outputs
    foreach port $clock_outputs { lappend grouped [get_full_name $port] }
  }
}

# Ring links
#
# The ring neighbours run on clocks unrelated to clk, so the ring ports are not
# synchronous I/O. req and ack enter synchronizers, and the receiver uses its
# data only once the synchronized req has risen. What has to be bounded is how
# late a data bit can be against req. The sender drives the data a whole cycle
# ahead of req, and the receiver needs it settled at its pins when req rises
# there. We hold every path between a ring port and its flop to a quarter of the
# period, which leaves the two wires between instances three quarters of the
# sender's period for data to lag req. The same limit in a unit run overrides
# the port budgets. No clock relates the two ends, so hold is not checked.
set ring_path [expr {0.25 * $clk_period}]
set ring_inputs [get_ports -quiet {ring_in_req ring_in_data* ring_out_ack}]
set ring_outputs [get_ports -quiet {ring_in_ack ring_out_req ring_out_data*}]
if {[llength $ring_inputs]} {
  set_input_delay 0 -clock clk $ring_inputs
  set_max_delay -ignore_clock_latency $ring_path -from $ring_inputs -to [all_registers -data_pins]
  set_false_path -hold -from $ring_inputs -to [all_registers -data_pins]
}
if {[llength $ring_outputs]} {
  set_output_delay 0 -clock clk $ring_outputs
  set_max_delay -ignore_clock_latency $ring_path -from [all_registers -clock_pins] -to $ring_outputs
  set_false_path -hold -to $ring_outputs
}
foreach port [concat $ring_inputs $ring_outputs] {
  lappend grouped [regsub {\[.*\]$} [get_full_name $port] ""]
}

# Every port but the clock must sit in a group
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  set base [regsub {\[[0-9]+\]$} $name ""]
  if {$name ne "clk" && [lsearch -exact $grouped $name] < 0 && [lsearch -exact $grouped $base] < 0} {
    error "port $name of $design is in no group of constraints.sdc"
  }
}

# node_id is a strap that is tied at integration and never changes while the
# instance is out of reset, so no path from it is timed.
set strap [get_ports -quiet node_id]
if {[llength $strap]} {
  set_false_path -from $strap
}

# The reset net is not buffered until placement, so its fan-out delay before
# then means nothing. We cut it unless the layout run asks for reset timing.
if {![info exists ::env(KT_TIME_RESET)]} {
  set_false_path -from [get_ports rst_n]
}
