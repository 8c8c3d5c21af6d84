# Layout constraints of shp_prcm_top: the synthesis constraints and the lines that only placement, the clock tree and hold repair need.

source $::env(SHP_ROOT)/syn/shp_prcm.sdc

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
set_false_path -hold \
  -from [get_cells {u_regs.mon_window_q* u_regs.mon_lo_q* u_regs.mon_hi_q*}] \
  -to [get_cells u_clkmon.*]
set_false_path -hold \
  -from [get_cells {u_clkmon.g_meter*.u_meter.count_q* u_clkmon.g_meter*.u_meter.masked_q*}] \
  -to [get_cells {u_clkmon.g_meter*.u_eval.*}]
