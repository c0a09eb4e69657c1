# Proof of vtm_pipe_reg (k-induction, smtbmc) and a cover run (one transfer per cycle is
# reachable). Run by `make formal-pipe-reg`.
[tasks]
w4 prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12
timeout 170

[engines]
smtbmc yices

[script]
read_slang -G WIDTH=4 --top vtm_pipe_reg vtm_pipe_reg.sv vtm_pipe_reg_fv.sv
prep -top vtm_pipe_reg

[files]
../../rtl/common/vtm_pipe_reg.sv
vtm_pipe_reg_fv.sv
