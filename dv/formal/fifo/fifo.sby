[tasks]
depth1
depth3
depth4

[options]
mode prove
depth 10

[engines]
smtbmc

[script]
depth1: read_slang -D SYNTHESIS -G Depth=1 --top bmb_fifo_formal bmb_fifo.sv bmb_fifo_formal.sv
depth3: read_slang -D SYNTHESIS -G Depth=3 --top bmb_fifo_formal bmb_fifo.sv bmb_fifo_formal.sv
depth4: read_slang -D SYNTHESIS -G Depth=4 --top bmb_fifo_formal bmb_fifo.sv bmb_fifo_formal.sv
prep -top bmb_fifo_formal

[files]
../../../rtl/bmb_fifo.sv
bmb_fifo_formal.sv
