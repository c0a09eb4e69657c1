# Proof of vtm_cdc_handshake (k-induction, smtbmc, multiclock: both clocks free inputs) and a
# cover run that shows complete transfers are reachable. Run by `make formal-cdc-handshake`.
[tasks]
w4 prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24
multiclock on
timeout 170

[engines]
smtbmc yices

[script]
read_verilog -formal vtm_cdc_handshake_gclk.v
read_slang -G WIDTH=4 -f cdc.f
prep -top vtm_cdc_handshake

[file cdc.f]
--top vtm_cdc_handshake
vtm_sync_2ff.sv
vtm_cdc_handshake.sv
vtm_cdc_handshake_fv.sv

[files]
../../rtl/common/vtm_sync_2ff.sv
../../rtl/common/vtm_cdc_handshake.sv
vtm_cdc_handshake_gclk.v
vtm_cdc_handshake_fv.sv
