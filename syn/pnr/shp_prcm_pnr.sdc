source $::env(SHP_ROOT)/syn/shp_prcm.sdc

# CLOCK STOPS AT THE MUX OUTPUTS
# The layout keeps the wrapper hierarchy, and its timer does not act on a
# set_sense at a pin of a module. The source clocks are therefore stopped
# again at the leaf pin that drives each mux output, so that slice logic is
# timed on its slice clock alone, as in synthesis.
proc leaf_driver {pin_name} {
  set name $pin_name
  for {set depth 0} {$depth < 8} {incr depth} {
    set driver ""
    foreach pin [get_pins -of_objects [get_nets $name]] {
      if {[get_property $pin direction] eq "output" && [get_full_name $pin] ne $name} {
        set driver $pin
      }
    }
    if {$driver eq ""} {
      error "no driver below $pin_name"
    }
    if {![get_property $driver is_hierarchical]} {
      return $driver
    }
    set name [get_full_name $driver]
  }
  error "no leaf driver below $pin_name"
}

set_sense -type clock -stop_propagation -clocks [get_clocks {ref_clk ro_div}] \
  [leaf_driver u_clkgen.u_seq_clock.u_mux.u_gate/clk_o]
for {set c 0} {$c < 40} {incr c} {
  set_sense -type clock -stop_propagation -clocks $source_clocks \
    [leaf_driver [format $mux_pin_fmt $c]]
}

# RESET SYNCHRONIZERS
# The layout gives each kept module instance a module name of its own
# (shp_rst_sync_u_...), so the filter of the synthesis constraints finds only
# one reset synchronizer. The cut into the reset input of every other one is
# made here, for the reason given there.
foreach sync [get_cells -hier -filter {ref_name =~ shp_rst_sync* && ref_name !~ shp_rst_sync_en*} *] {
  set_false_path -through [get_pins "[get_full_name $sync]/rst_ni"]
}

# HOLD AT CROSSINGS
# Each max_delay of the synthesis constraints bounds the setup side of a
# crossing and leaves a hold check between two clocks that have no phase
# relation, which would only add delay cells. The hold side of these paths is
# cut: the first synchronizer stage samples at any phase, and the held data,
# Gray codes, meter settings and meter results are stable whenever the other
# side reads them.
set_false_path -hold -to [get_cells -hier meta_q*]
set_false_path -hold -from [get_cells -hier src_data_q*]
set_false_path -hold -from [get_cells -hier dst_rsp_q*]
set_false_path -hold -from [get_cells -hier gray_q*]
set_false_path -hold -to [get_cells u_clkgen.u_prediv/u_div_sync/meta_q*]
set_false_path -hold \
  -from [get_cells {u_regs.mon_window_q* u_regs.mon_lo_q* u_regs.mon_hi_q*}] \
  -to [get_cells u_clkmon.*]
set_false_path -hold \
  -from [get_cells {u_clkmon.g_meter*.u_meter.count_q* u_clkmon.g_meter*.u_meter.masked_q*}] \
  -to [get_cells {u_clkmon.g_meter*.u_eval.*}]
