# M0029 against the unmutated sequencer from reset: a miter of both copies of bmb_seq with
# every input free, started from the state one reset cycle leaves, proved by PDR
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top bmb_seq @GOLD@/bmb_pkg.sv @GOLD@/bmb_seq.sv
rename bmb_seq gold
design -stash gold_design
read_slang -D SYNTHESIS --top bmb_seq @GATE@/bmb_pkg.sv @GATE@/bmb_seq.sv
rename bmb_seq gate
design -copy-from gold_design -as gold gold
proc
opt_clean
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sim -clock in_clk_i -resetn in_rst_ni -rstlen 1 -n 1 -w miter
