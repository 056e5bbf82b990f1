[options]
mode prove
depth 10

[engines]
smtbmc

[script]
read_slang -D SYNTHESIS --top bmb_skid_formal bmb_skid.sv bmb_skid_formal.sv
prep -top bmb_skid_formal

[files]
../../../rtl/bmb_skid.sv
bmb_skid_formal.sv
