# Formal proofs of more rtl/common cells (SymbiYosys, dv/formal), with the common_formal macro of
# dv/mk/common.mk: each target passes only when every task listed has its PASS marker. A prove
# task is k-induction (smtbmc yices); a cover task passes only when every cover statement is
# reached. The clock domain crossing, the two-flop synchroniser and the reset synchroniser run
# with SymbiYosys multiclock on (clocks, resets and asynchronous inputs free in every step of the
# solver's global clock). Each .sby sets a 170 s time-out: an undecided proof fails the target.
# sby runs the tasks of one file in parallel, as many at a time as make's jobserver allows (make
# -j2: two), or as many as the process may use cores without -j. Seen with the installed sby and
# make 4.4.1: when a prove task fails, the slot of its stopped induction engine is not given back;
# with -j2 the tasks still waiting then reach the time-out and sby does not exit. Without -j (or
# with more slots than tasks) a failing target ends in seconds; passing runs are not affected.

$(eval $(call common_formal,cdc-handshake,vtm_cdc_handshake.sby,w4 cover))
$(eval $(call common_formal,skid,vtm_skid.sby,w4 cover))
$(eval $(call common_formal,pipe-reg,vtm_pipe_reg.sby,w4 cover))
$(eval $(call common_formal,wrr-arb,vtm_wrr_arb.sby,\
  n3w2 n3w2_fixed n4w2 n4w2_fixed n8w4 n8w4_fixed cover_n3w2))
$(eval $(call common_formal,sync-2ff,vtm_sync_2ff.sby,w2 cover))
$(eval $(call common_formal,rst-sync,vtm_rst_sync.sby,prove cover))

.PHONY: formal-cells
formal-cells: formal-cdc-handshake formal-skid formal-pipe-reg formal-wrr-arb formal-sync-2ff \
  formal-rst-sync
formal: formal-cells
