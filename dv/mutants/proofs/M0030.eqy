# M0030 against the unmutated design: the whole default build of bmb_tcspc, SRAM macros as
# black boxes
[gold]
read_verilog -lib @MACROS@
read_slang -D SYNTHESIS --top bmb_tcspc -F @GOLD@/bmb_tcspc.f
prep -top bmb_tcspc

[gate]
read_verilog -lib @MACROS@
read_slang -D SYNTHESIS --top bmb_tcspc -F @GATE@/bmb_tcspc.f
prep -top bmb_tcspc

[strategy sat]
use sat
depth 5
