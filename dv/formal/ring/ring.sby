[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS bmb_pkg.sv bmb_result_ring.sv bmb_formal_ring.sv --top bmb_formal_ring
prep -top bmb_formal_ring

[files]
../../../rtl/bmb_pkg.sv
../../../rtl/bmb_result_ring.sv
bmb_formal_ring.sv
