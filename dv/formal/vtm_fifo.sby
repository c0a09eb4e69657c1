# Proof of vtm_fifo (k-induction, smtbmc) in four depths. Run by `make formal-fifo`.
[tasks]
d1
d2
d4
d5

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
d1: read_slang -G DEPTH=1 -G WIDTH=4 --top vtm_fifo vtm_fifo.sv vtm_fifo_fv.sv
d2: read_slang -G DEPTH=2 -G WIDTH=4 --top vtm_fifo vtm_fifo.sv vtm_fifo_fv.sv
d4: read_slang -G DEPTH=4 -G WIDTH=4 --top vtm_fifo vtm_fifo.sv vtm_fifo_fv.sv
d5: read_slang -G DEPTH=5 -G WIDTH=4 --top vtm_fifo vtm_fifo.sv vtm_fifo_fv.sv
prep -top vtm_fifo

[files]
../../rtl/common/vtm_fifo.sv
vtm_fifo_fv.sv
