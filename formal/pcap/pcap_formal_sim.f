+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/cells/shp_req_ack_capture.sv
${SHP_ROOT}/rtl/pcap/shp_pcap_port.sv
${SHP_ROOT}/rtl/pcap/shp_pcap_decide.sv
${SHP_ROOT}/formal/pcap/shp_pcap_formal.sv
${SHP_ROOT}/formal/pcap/shp_pcap_formal_sva.sv
${SHP_ROOT}/formal/pcap/shp_pcap_formal_sim.sv
