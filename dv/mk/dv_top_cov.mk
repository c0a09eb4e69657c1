# Top-level tests written for cover points that the other top-level tests left unhit
# (dv/tb/vtm_coverage.svh, make dv-top-coverage), built and run by the dv_top_test macro of
# dv_top.mk:
#   top_ring_states    every ring state read on every ring (DRAINING, ABORTING, HALTED on each
#                      of the macro cell's eight rings and the test chip's two)
#   top_hy_offsets     every pair of H and y start offsets in a bus beat, one aligned and the
#                      other not included (16 pairs need the macro cell's 16-byte beat; the test
#                      chip's 4 pairs as well)
#   top_replay_g_mid   G from 65 to 4,095 subcarriers per H (test chip)
#   top_irq_mask       interrupt events with IRQ_ENABLE 0, outputs masked and unmasked with the
#                      status pending (test chip)
$(eval $(call dv_top_test,top_ring_states,macro testchip,134))
$(eval $(call dv_top_test,top_hy_offsets,macro testchip,135))
$(eval $(call dv_top_test,top_replay_g_mid,testchip,136))
$(eval $(call dv_top_test,top_irq_mask,testchip,137))
TESTS += top_ring_states top_hy_offsets top_replay_g_mid top_irq_mask
