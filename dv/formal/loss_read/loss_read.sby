[options]
mode prove
depth 2

[engines]
smtbmc

[script]
read_slang -D SYNTHESIS --top bmb_loss_read_formal bmb_pkg.sv bmb_loss_counters.sv bmb_loss_read_formal.sv
prep -top bmb_loss_read_formal

[files]
../../../rtl/bmb_pkg.sv
../../../rtl/bmb_loss_counters.sv
bmb_loss_read_formal.sv
