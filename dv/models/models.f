+incdir+.
fakeram7_128x64.sv
fakeram7_2048x39.sv
