# M0008 against the unmutated design, on the fine estimator's engine in the wide build. Both
# copies are elaborated from the lint top with Build=2, and the engine instance, flattened with
# its divider and multiplier, is compared on its own.
[gold]
read_verilog -lib @MACROS@
read_slang --keep-hierarchy -D SYNTHESIS --top bmb_lint_top -G Build=2 -F @GOLD@/bmb_tcspc.f @REPO@/dv/lint/bmb_lint_top.sv
hierarchy -top bmb_lint_top
rename bmb_fine_engine$bmb_lint_top.u_tcspc.u_fine.u_engine fine_engine
hierarchy -top fine_engine
flatten
prep -top fine_engine

[gate]
read_verilog -lib @MACROS@
read_slang --keep-hierarchy -D SYNTHESIS --top bmb_lint_top -G Build=2 -F @GATE@/bmb_tcspc.f @REPO@/dv/lint/bmb_lint_top.sv
hierarchy -top bmb_lint_top
rename bmb_fine_engine$bmb_lint_top.u_tcspc.u_fine.u_engine fine_engine
hierarchy -top fine_engine
flatten
prep -top fine_engine

[strategy sat]
use sat
depth 5
