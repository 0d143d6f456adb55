[tasks]
port
fabric
wr_arb
caps

[options]
port: mode prove
port: depth 8
fabric: mode prove
fabric: depth 2
wr_arb: mode prove
wr_arb: depth 4
caps: mode prove
caps: depth 2

[engines]
port: smtbmc yices
fabric: smtbmc bitwuzla
wr_arb: smtbmc yices
caps: smtbmc bitwuzla

[script]
port: read_slang --top sfr_fabric_port_formal -G NUM_HEADS=2 sfr_pkg.sv sfr_fabric_port.sv sfr_fabric_port_formal.sv
port: prep -top sfr_fabric_port_formal
fabric: read_slang --top sfr_fabric_formal -G NUM_HEADS=4 sfr_pkg.sv sfr_fifo.sv sfr_fabric_skid.sv sfr_fabric_order.sv sfr_fabric_cap.sv sfr_fabric_room.sv sfr_fabric_bucket.sv sfr_fabric_credit.sv sfr_fabric_local.sv sfr_fabric_port.sv sfr_fabric_wr_arb.sv sfr_fabric_wdata.sv sfr_fabric_resp_dir.sv sfr_fabric_resp.sv sfr_fabric.sv sfr_fabric_formal.sv
fabric: prep -top sfr_fabric_formal
wr_arb: read_slang --top sfr_fabric_wr_arb_formal sfr_pkg.sv sfr_fabric_wr_arb.sv sfr_fabric_wr_arb_formal.sv
wr_arb: prep -top sfr_fabric_wr_arb_formal
caps: read_slang --top sfr_fabric_formal -G NUM_HEADS=2 -G CAPS=1 sfr_pkg.sv sfr_fifo.sv sfr_fabric_skid.sv sfr_fabric_order.sv sfr_fabric_cap.sv sfr_fabric_room.sv sfr_fabric_bucket.sv sfr_fabric_credit.sv sfr_fabric_local.sv sfr_fabric_port.sv sfr_fabric_wr_arb.sv sfr_fabric_wdata.sv sfr_fabric_resp_dir.sv sfr_fabric_resp.sv sfr_fabric.sv sfr_fabric_formal.sv
caps: prep -top sfr_fabric_formal

[files]
../../rtl/sfr_pkg.sv
../../rtl/common/sfr_fifo.sv
../../rtl/fabric/sfr_fabric_skid.sv
../../rtl/fabric/sfr_fabric_order.sv
../../rtl/fabric/sfr_fabric_cap.sv
../../rtl/fabric/sfr_fabric_room.sv
../../rtl/fabric/sfr_fabric_bucket.sv
../../rtl/fabric/sfr_fabric_credit.sv
../../rtl/fabric/sfr_fabric_local.sv
../../rtl/fabric/sfr_fabric_port.sv
../../rtl/fabric/sfr_fabric_wr_arb.sv
../../rtl/fabric/sfr_fabric_wdata.sv
../../rtl/fabric/sfr_fabric_resp_dir.sv
../../rtl/fabric/sfr_fabric_resp.sv
../../rtl/fabric/sfr_fabric.sv
sfr_fabric_formal.sv
sfr_fabric_port_formal.sv
sfr_fabric_wr_arb_formal.sv
