[tasks]
step
down
request
cover

[options]
step: mode prove
down: mode prove
request: mode prove
cover: mode cover
cover: depth 50

[engines]
step: abc pdr
down: abc pdr
request: abc pdr
cover: smtbmc yices

[script]
step: read_slang -D SYNTHESIS -D FORMAL -D ONE_STEP -I . shp_pkg.sv shp_sync_2ff.sv shp_req_ack_capture.sv shp_pcap_port.sv shp_pcap_decide.sv shp_pcap_formal.sv --top shp_pcap_formal
down: read_slang -D SYNTHESIS -D FORMAL -D DOWN_ZERO -I . shp_pkg.sv shp_sync_2ff.sv shp_req_ack_capture.sv shp_pcap_port.sv shp_pcap_decide.sv shp_pcap_formal.sv --top shp_pcap_formal
request: read_slang -D SYNTHESIS -D FORMAL -D ONE_REQUEST -I . shp_pkg.sv shp_sync_2ff.sv shp_req_ack_capture.sv shp_pcap_port.sv shp_pcap_decide.sv shp_pcap_formal.sv --top shp_pcap_formal
cover: read_slang -D SYNTHESIS -D FORMAL -D REACH -I . shp_pkg.sv shp_sync_2ff.sv shp_req_ack_capture.sv shp_pcap_port.sv shp_pcap_decide.sv shp_pcap_formal.sv --top shp_pcap_formal
prep -top shp_pcap_formal

[files]
../../rtl/pkg/shp_pkg.sv
../../rtl/pkg/shp_assert.svh
../../rtl/cells/shp_sync_2ff.sv
../../rtl/cells/shp_req_ack_capture.sv
../../rtl/pcap/shp_pcap_port.sv
../../rtl/pcap/shp_pcap_decide.sv
shp_pcap_formal.sv
