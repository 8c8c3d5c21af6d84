# Timing constraints of shp_prcm_top, in picoseconds (the ASAP7 libraries' unit).

# PERIODS
set ref_period 10000.0
set sys_period 2222.0
set pll_period 2222.0
set ro_period  667.0
set port_share 0.3

# CLOCK PINS INSIDE THE CLOCK GENERATOR
# The pre-divider output and the two clock points of every slice are outputs of
# kept wrapper instances, so the names below survive synthesis.
set prediv_pin  {u_clkgen.u_prediv/ro_div_clk_o}
set mux_pin_fmt {u_clkgen.g_slice[%d].u_slice.u_mux.u_gate/clk_o}
set out_pin_fmt {u_clkgen.g_slice[%d].u_slice.u_div.u_gate/clk_o}

# PRIMARY CLOCKS
create_clock -name ref_clk -period $ref_period [get_ports ref_clk_i]
create_clock -name sys_clk -period $sys_period [get_ports sys_clk_i]
create_clock -name ro_clk  -period $ro_period  [get_ports ro_clk_i]
for {set p 0} {$p < 4} {incr p} {
  create_clock -name pll$p -period $pll_period [get_ports "pll_clk_i\[$p\]"]
}

# The untrimmed RO at 1.5 GHz reaches only the pre-divider. Behind it the RO is
# timed at a quarter of that rate, which covers RO_DIV 4 and above on any trim.
# It is declared as a clock of its own at the pre-divider output, because the
# pre-divider is the only logic on ro_clk and nothing else is timed against it.
create_clock -name ro_div -period [expr {4.0 * $ro_period}] [get_pins $prediv_pin]

# SLICE CLOCKS
# A slice may run on the RO, the reference or its own rail's PLL, and the
# fastest of them is the PLL at 450 MHz. Each slice's logic is therefore timed
# on one clock at the mux output, generated from its rail's PLL, and its output
# clock is declared with the divider at 1. The source clocks stop at the mux,
# because only one leg is enabled at a time.
proc slice_pll {c} {
  if {$c >= 1 && $c <= 16} { return pll0 }
  if {$c >= 17 && $c <= 24} { return pll2 }
  return pll3
}

set source_clocks [get_clocks {ref_clk ro_div pll0 pll1 pll2 pll3}]

# SYS's sequencer runs on the reference, or on the pre-divided RO while the
# reference is lost, through a glitch-free mux of its own. It is timed at the
# faster of the two.
set seq_pin [get_pins {u_clkgen.u_seq_clock.u_mux.u_gate/clk_o}]
create_generated_clock -name seq_clk -source [get_pins $prediv_pin] -master_clock ro_div \
  -divide_by 1 $seq_pin
set_sense -type clock -stop_propagation -clocks [get_clocks {ref_clk ro_div}] $seq_pin
for {set c 0} {$c < 40} {incr c} {
  set mux_pin [get_pins [format $mux_pin_fmt $c]]
  set out_pin [get_pins [format $out_pin_fmt $c]]
  set pll [slice_pll $c]
  create_generated_clock -name slice$c -source [get_ports "pll_clk_i\[[string index $pll end]\]"] \
    -master_clock $pll -divide_by 1 $mux_pin
  set_sense -type clock -stop_propagation -clocks $source_clocks $mux_pin
  create_generated_clock -name gen$c -source $mux_pin -master_clock slice$c -divide_by 1 $out_pin
}

set_clock_uncertainty -setup 50.0 [all_clocks]
set_clock_transition 20.0 [all_clocks]

# CLOCK DOMAIN CROSSINGS
# Every crossing passes a synchronizer wrapper. The first stage of each two-flop
# synchronizer is given one fast period so that bits of a quasi-static bus
# arrive together. Held data of the request/acknowledge wrapper is stable two
# destination cycles before the request is seen, so it gets the same bound.
set cdc_budget $pll_period
set_max_delay $cdc_budget -ignore_clock_latency -to [get_cells -hier meta_q*]
set_max_delay $cdc_budget -ignore_clock_latency -from [get_cells -hier src_data_q*]
set_max_delay $cdc_budget -ignore_clock_latency -from [get_cells -hier dst_rsp_q*]
set_max_delay $cdc_budget -ignore_clock_latency -from [get_cells -hier gray_q*]

# The pre-divider's divider bus is sampled by the raw RO, whose period can be as
# short as 667 ps. Bits that arrive more than one RO period apart can agree for
# two samples on a value the source never held, so this bus gets a tighter bound
# than the PLL period above. 500 ps leaves 167 ps for the clock skew at both
# ends, the sampling window of the first stage and RO jitter. The bound also
# covers the release of the stage's own reset, which must land within one RO
# period as well.
set ro_div_budget 500.0
set_max_delay $ro_div_budget -ignore_clock_latency -to [get_cells u_clkgen.u_prediv/u_div_sync/meta_q*]

# The meter window, limits and enables are written on sys_clk and read by the
# meters on ref_clk without a synchronizer. The register block refuses a write
# to them while the meter is enabled, so they are static whenever a meter uses
# them; one reference period bounds the wires so that a new setting has arrived
# before the meter is enabled.
set_max_delay $ref_period -ignore_clock_latency \
  -from [get_cells {u_regs.mon_window_q* u_regs.mon_lo_q* u_regs.mon_hi_q*}] \
  -to [get_cells u_clkmon.*]

# Reset synchronizers assert asynchronously and release in their own clock, so
# only the path into their reset input is cut.
foreach sync [get_cells -hier -filter {ref_name == shp_rst_sync} *] {
  set_false_path -through [get_pins "[get_full_name $sync]/rst_ni"]
}

# The meters hold each window's count and mask steady, then toggle a flag that
# reaches sys_clk through a synchronizer; the evaluation takes the held values
# once it sees the toggle, at least two sys_clk cycles later.
set_max_delay $sys_period -ignore_clock_latency \
  -from [get_cells {u_clkmon.g_meter*.u_meter.count_q* u_clkmon.g_meter*.u_meter.masked_q*}] \
  -to [get_cells {u_clkmon.g_meter*.u_eval.*}]

# A leg's kill forces its clock low only on a source that has stopped, or that
# has stayed high past the second timeout, so it meets no clock edge that a
# register uses. The pulse-width proof of the mux covers it.
set kill_pins {}
for {set c 0} {$c < 40} {incr c} {
  for {set s 0} {$s < 6} {incr s} {
    lappend kill_pins "u_clkgen.g_slice\[$c\].u_slice.u_mux.g_leg\[$s\].u_kill/en_i"
  }
}
for {set s 0} {$s < 2} {incr s} {
  lappend kill_pins "u_clkgen.u_seq_clock.u_mux.g_leg\[$s\].u_kill/en_i"
}
set_false_path -through [get_pins $kill_pins]

# A leg's clear resets its synchronizer asynchronously, on a source that has
# stopped or been given up. The clear lifts only while the leg's request is
# low, so the synchronizer's input equals its reset value at the release.
set leg_clear_pins {}
for {set c 0} {$c < 40} {incr c} {
  for {set s 0} {$s < 6} {incr s} {
    lappend leg_clear_pins "u_clkgen.g_slice\[$c\].u_slice.u_mux.g_leg\[$s\].u_leg_rst/rst_no"
  }
}
for {set s 0} {$s < 2} {incr s} {
  lappend leg_clear_pins "u_clkgen.u_seq_clock.u_mux.g_leg\[$s\].u_leg_rst/rst_no"
}
set_false_path -through [get_pins $leg_clear_pins]

# The thermal request's pulse synchronizer keeps its sys_clk side on the
# always-on reset, so that a core reset cannot drop a request. That reset is
# released while the thermal unit is still held by the core reset, so no
# request meets the release.
set_false_path -through [get_pins u_rst.u_sync_therm/src_rst_ni]

# SEQUENCER RESETS INTO THE MUX LEGS
# The switch sequencers hold their leg request, clear and kill outputs at their
# reset values while their reset is asserted, and the flops behind them hold the
# same values when it is released. A release of the sys_clk reset or of the SYS
# sequencer reset therefore makes no transition at a leg synchronizer or at a
# kill gate in a source clock. The assertion is asynchronous and comes with
# aon_rst_ni, which also resets each leg through its own source reset.
set_false_path -from [get_cells u_clkgen.u_sys_rst/out_q*] \
  -to [get_clocks {ref_clk ro_div pll0 pll1 pll2 pll3}]
set_false_path -from [get_cells u_clkgen.u_seq_clock.u_seq_rst/out_q*] \
  -to [get_clocks {pll0 pll1 pll2 pll3}]

# PORTS
set sys_in  [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i* tsens_code_i* tsens_valid_i*}]
set sys_out [get_ports {pready_o prdata_o* pslverr_o irq_o sw_trickle_en_o* sw_main_en_o* iso_en_o* ret_save_o* ret_restore_o* sram_pm_o* qreqn_o* preq_o* pstate_o* pll_en_o* pll_cfg_o* vreg_code_o* vreg_req_o* cpm_req_o* droop_en_o* droop_thresh_o* act_req_o*}]
set ref_in  [get_ports {otp_ack_i otp_rdata_i* otp_err_i}]
set ref_out [get_ports {otp_req_o otp_addr_o* ro_en_o ro_trim_o*}]
# Asynchronous inputs enter through synchronizers. Only their wire to the first
# stage is timed, against the clock that samples them.
set async_ref [get_ports {por_ni brownout_i wdog_rst_req_i dbg_rst_req_i wake_pin_i host_wake_i}]
set async_sys [get_ports {sw_trickle_ack_i* sw_main_ack_i* qacceptn_i* qdeny_i* qactive_i* paccept_i* pdeny_i* pactive_i* pll_lock_i* vreg_ack_i* cpm_ack_i* droop_i* act_ack_i*}]
set async_delay 200.0
# A monitor code comes from the monitor's clock but is held from before its ack
# rises until after the request falls, and it is captured only once the ack has
# passed the two-flop synchronizer. It therefore needs no synchronizer of its
# own, and it is timed into the capture flops against sys_clk with the delay of
# the asynchronous inputs, which also keeps the eight bits of a code together.
# A cluster's activity count is held the same way while its ack is high.
set held_sys [get_ports {cpm_code_i* act_cnt_i*}]

set_input_delay  -max [expr {$port_share * $sys_period}] -clock sys_clk $sys_in
set_input_delay  -min 0.0 -clock sys_clk $sys_in
set_output_delay -max [expr {$port_share * $sys_period}] -clock sys_clk $sys_out
set_output_delay -min 0.0 -clock sys_clk $sys_out
set_input_delay  -max [expr {$port_share * $ref_period}] -clock ref_clk $ref_in
set_input_delay  -min 0.0 -clock ref_clk $ref_in
set_input_delay  -max $async_delay -clock ref_clk $async_ref
set_input_delay  -min 0.0 -clock ref_clk $async_ref
set_output_delay -max [expr {$port_share * $ref_period}] -clock ref_clk $ref_out
set_output_delay -min 0.0 -clock ref_clk $ref_out
set_input_delay  -max $async_delay -clock sys_clk $async_sys
set_input_delay  -min 0.0 -clock sys_clk $async_sys
set_input_delay  -max $async_delay -clock sys_clk $held_sys
set_input_delay  -min 0.0 -clock sys_clk $held_sys

# The droop detector outputs are also caught in the COMPUTE slices on each
# slice's undivided clock (slices 1 to 16), so their wire to those catchers is
# timed against the slice clocks as well as sys_clk.
set droop_in [get_ports {droop_i*}]
for {set c 1} {$c <= 16} {incr c} {
  set_input_delay -max $async_delay -clock slice$c -add_delay $droop_in
  set_input_delay -min 0.0 -clock slice$c -add_delay $droop_in
}

# Each functional reset leaves in the clock of its own slice (the reset table of
# the specification).
set reset_clock {1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 19 22 25 28 32 23 33 1 2 3 4 5 6 7 8}
for {set r 0} {$r < 32} {incr r} {
  set c [lindex $reset_clock $r]
  set port [get_ports "rst_no\[$r\]"]
  set_output_delay -max [expr {$port_share * $pll_period}] -clock gen$c $port
  set_output_delay -min 0.0 -clock gen$c $port
}

# gen_clk_o carries the generated clocks themselves and takes no port delay.
set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
