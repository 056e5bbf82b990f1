[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS bmb_pkg.sv bmb_record_check_formal.sv --top bmb_record_check_serial
read_slang -D SYNTHESIS bmb_pkg.sv bmb_record_check_formal.sv --top bmb_record_check_masked
proc
opt_clean
miter -equiv -flatten -make_assert bmb_record_check_serial bmb_record_check_masked miter
hierarchy -top miter
# A SAT solver cannot prove two different parity networks of 120 inputs equal in useful time,
# so ABC first collapses the miter into its global BDD, which is exact for every input
flatten
techmap
opt -full
abc -g AND,XOR -script +strash;collapse;strash;map
opt -full
sat -verify -prove trigger 0 miter

[files]
../../../rtl/bmb_pkg.sv
bmb_record_check_formal.sv
