# M0030 against the unmutated design. Both are elaborated from bmb_tcspc in the default build
# with the hierarchy kept, and the window table instance of the ingress, the only module that
# differs, is compared with the parameters it has there.
[gold]
read_verilog -lib @MACROS@
read_slang --keep-hierarchy -D SYNTHESIS --top bmb_tcspc -F @GOLD@/bmb_tcspc.f
hierarchy -top bmb_tcspc
rename bmb_window_table$bmb_tcspc.u_ingress.u_window_table window_table
hierarchy -top window_table
prep -top window_table

[gate]
read_verilog -lib @MACROS@
read_slang --keep-hierarchy -D SYNTHESIS --top bmb_tcspc -F @GATE@/bmb_tcspc.f
hierarchy -top bmb_tcspc
rename bmb_window_table$bmb_tcspc.u_ingress.u_window_table window_table
hierarchy -top window_table
prep -top window_table

[strategy sat]
use sat
depth 5
