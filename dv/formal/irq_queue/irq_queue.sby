[options]
mode prove
depth 10

[engines]
smtbmc

[script]
read_slang -D SYNTHESIS --top bmb_irq_queue_formal bmb_pkg.sv bmb_irq_queue.sv bmb_irq_queue_formal.sv
prep -top bmb_irq_queue_formal

[files]
../../../rtl/bmb_pkg.sv
../../../rtl/bmb_irq_queue.sv
bmb_irq_queue_formal.sv
