# Registers keep their polarity, and the reference and every stage are
# written, so that eqcheck can match the routed netlist against the RTL.
set_design_rules -same_polarity

rename synthesize shp_synthesize_plain
proc synthesize {args} {
  set out $::env(SYN_OUT)
  write_reference -findings $out/ref.findings $out/ref.v
  shp_synthesize_plain {*}$args -stages $out/stages
}

source $::env(SHP_ROOT)/tools/synth.tcl
