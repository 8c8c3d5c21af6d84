set_design_rules -same_polarity

# Registers keep their polarity and every stage is written, so that
# eqcheck can pair the routed netlist with the reference.
rename synthesize shp_synthesize_plain
proc synthesize {args} {
  set out $::env(SYN_OUT)
  write_reference -findings $out/ref.findings $out/ref.v
  shp_synthesize_plain {*}$args -stages $out/stages
}

source $::env(SHP_ROOT)/tools/synth.tcl
