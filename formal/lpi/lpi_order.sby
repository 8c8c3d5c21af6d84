[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D ORDER -I . shp_pkg.sv shp_sync_2ff.sv shp_qch_ctl.sv shp_pch_ctl.sv shp_lpi_formal.sv --top shp_lpi_formal
bmc: read_slang -D SYNTHESIS -D ORDER -I . shp_pkg.sv shp_sync_2ff.sv shp_qch_ctl.sv shp_pch_ctl.sv shp_lpi_formal.sv --top shp_lpi_formal
cover: read_slang -D SYNTHESIS -D REACH -I . shp_pkg.sv shp_sync_2ff.sv shp_qch_ctl.sv shp_pch_ctl.sv shp_lpi_formal.sv --top shp_lpi_formal
prep -top shp_lpi_formal

[files]
../../rtl/pkg/shp_pkg.sv
../../rtl/pkg/shp_assert.svh
../../rtl/cells/shp_sync_2ff.sv
../../rtl/lpi/shp_qch_ctl.sv
../../rtl/lpi/shp_pch_ctl.sv
shp_lpi_formal.sv
