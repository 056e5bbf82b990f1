# M0030 against the unmutated design in the wide build, which has 128 pixels like the default
# build, so a 7-bit pixel is never out of range there either. Both copies are elaborated from
# the lint top with Build=2, and the window table instance is compared on its own.
[gold]
read_verilog -lib @MACROS@
read_slang --keep-hierarchy -D SYNTHESIS --top bmb_lint_top -G Build=2 -F @GOLD@/bmb_tcspc.f @REPO@/dv/lint/bmb_lint_top.sv
hierarchy -top bmb_lint_top
rename bmb_window_table$bmb_lint_top.u_tcspc.u_ingress.u_window_table window_table
hierarchy -top window_table
prep -top window_table

[gate]
read_verilog -lib @MACROS@
read_slang --keep-hierarchy -D SYNTHESIS --top bmb_lint_top -G Build=2 -F @GATE@/bmb_tcspc.f @REPO@/dv/lint/bmb_lint_top.sv
hierarchy -top bmb_lint_top
rename bmb_window_table$bmb_lint_top.u_tcspc.u_ingress.u_window_table window_table
hierarchy -top window_table
prep -top window_table

[strategy sat]
use sat
depth 5
