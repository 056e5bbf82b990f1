[tasks]
add
model
step
narrow
total

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
add: read_slang -D SYNTHESIS -D TASK_ADD --top bmb_bank_lemma_formal bmb_pkg.sv bmb_sram_sp.sv bmb_secded_enc.sv bmb_secded_syn.sv bmb_secded_fix.sv bmb_accum_queue.sv bmb_accum_ecc.sv bmb_accum_bank.sv bmb_bank_model_pkg.sv bmb_bank_lemma_formal.sv
model: read_slang -D SYNTHESIS --top bmb_bank_lemma_formal bmb_pkg.sv bmb_sram_sp.sv bmb_secded_enc.sv bmb_secded_syn.sv bmb_secded_fix.sv bmb_accum_queue.sv bmb_accum_ecc.sv bmb_accum_bank.sv bmb_bank_model_pkg.sv bmb_bank_lemma_formal.sv
narrow: read_slang -D SYNTHESIS -D TASK_NARROW --top bmb_bank_lemma_formal bmb_pkg.sv bmb_sram_sp.sv bmb_secded_enc.sv bmb_secded_syn.sv bmb_secded_fix.sv bmb_accum_queue.sv bmb_accum_ecc.sv bmb_accum_bank.sv bmb_bank_model_pkg.sv bmb_bank_lemma_formal.sv
step: read_slang -D SYNTHESIS -D TASK_STEP --top bmb_bank_lemma_formal bmb_pkg.sv bmb_sram_sp.sv bmb_secded_enc.sv bmb_secded_syn.sv bmb_secded_fix.sv bmb_accum_queue.sv bmb_accum_ecc.sv bmb_accum_bank.sv bmb_bank_model_pkg.sv bmb_bank_lemma_formal.sv
total: read_slang -D SYNTHESIS -D TASK_TOTAL --top bmb_bank_lemma_formal bmb_pkg.sv bmb_sram_sp.sv bmb_secded_enc.sv bmb_secded_syn.sv bmb_secded_fix.sv bmb_accum_queue.sv bmb_accum_ecc.sv bmb_accum_bank.sv bmb_bank_model_pkg.sv bmb_bank_lemma_formal.sv
prep -top bmb_bank_lemma_formal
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
bmb_bank_lemma_formal.sv
