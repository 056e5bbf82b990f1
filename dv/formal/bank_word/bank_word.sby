[tasks]
base
step
word
total
scan

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
base: read_slang -D SYNTHESIS -D TASK_BASE --top bmb_bank_formal bmb_pkg.sv bmb_sram_sp.sv bmb_secded_enc.sv bmb_secded_syn.sv bmb_secded_fix.sv bmb_accum_queue.sv bmb_accum_ecc.sv bmb_accum_bank.sv bmb_bank_model_pkg.sv bmb_bank_formal.sv
step: read_slang -D SYNTHESIS -D TASK_STEP --top bmb_bank_formal bmb_pkg.sv bmb_sram_sp.sv bmb_secded_enc.sv bmb_secded_syn.sv bmb_secded_fix.sv bmb_accum_queue.sv bmb_accum_ecc.sv bmb_accum_bank.sv bmb_bank_model_pkg.sv bmb_bank_formal.sv
word: read_slang -D SYNTHESIS -D TASK_WORD --top bmb_bank_formal bmb_pkg.sv bmb_sram_sp.sv bmb_secded_enc.sv bmb_secded_syn.sv bmb_secded_fix.sv bmb_accum_queue.sv bmb_accum_ecc.sv bmb_accum_bank.sv bmb_bank_model_pkg.sv bmb_bank_formal.sv
total: read_slang -D SYNTHESIS -D TASK_TOTAL --top bmb_bank_formal bmb_pkg.sv bmb_sram_sp.sv bmb_secded_enc.sv bmb_secded_syn.sv bmb_secded_fix.sv bmb_accum_queue.sv bmb_accum_ecc.sv bmb_accum_bank.sv bmb_bank_model_pkg.sv bmb_bank_formal.sv
scan: read_slang -D SYNTHESIS -D TASK_SCAN --top bmb_bank_formal bmb_pkg.sv bmb_sram_sp.sv bmb_secded_enc.sv bmb_secded_syn.sv bmb_secded_fix.sv bmb_accum_queue.sv bmb_accum_ecc.sv bmb_accum_bank.sv bmb_bank_model_pkg.sv bmb_bank_formal.sv
prep -top bmb_bank_formal
memory_map
opt -fast

[files]
../../../rtl/bmb_pkg.sv
../../../rtl/bmb_sram_sp.sv
../../../rtl/bmb_secded_enc.sv
../../../rtl/bmb_secded_syn.sv
../../../rtl/bmb_secded_fix.sv
../../../rtl/bmb_accum_queue.sv
../../../rtl/bmb_accum_ecc.sv
../../../rtl/bmb_accum_bank.sv
../bank/bmb_bank_model_pkg.sv
../bank/bmb_bank_formal.sv
