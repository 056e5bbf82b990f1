[tasks]
depth2
depth3

[options]
mode prove
depth 12

[engines]
smtbmc

[script]
depth2: read_slang -D SYNTHESIS -G FifoDepth=2 --top bmb_ingress_lane_formal bmb_pkg.sv bmb_fifo.sv bmb_skid.sv bmb_ingress_lane.sv bmb_ingress_lane_formal.sv
depth3: read_slang -D SYNTHESIS -G FifoDepth=3 --top bmb_ingress_lane_formal bmb_pkg.sv bmb_fifo.sv bmb_skid.sv bmb_ingress_lane.sv bmb_ingress_lane_formal.sv
prep -top bmb_ingress_lane_formal

[files]
../../../rtl/bmb_pkg.sv
../../../rtl/bmb_fifo.sv
../../../rtl/bmb_skid.sv
../../../rtl/bmb_ingress_lane.sv
bmb_ingress_lane_formal.sv
