Known issues
============

Features not built, tests that fail and targets not met, one line and a reason each. Tests listed
in ``dv/known_failures.txt`` appear here as well; today that file lists none.

Features not built
------------------

- Rotation replay: descriptors with G above 4 (Y_PER_TILE) are rejected with ST_BAD_DESC, because
  without the replay every group must fit in one tile of H and at most four y vectors.
- Performance counters: the window 0x400 - 0x7FF answers PSLVERR and IRQ_STATUS.CNT_OVF stays 0,
  because the counters are not built.
- Trace: the window 0x800 - 0xBFF answers PSLVERR and IRQ_STATUS.TRACE_FULL stays 0, because the
  trace RAM and its event logic are not built.
- Capture: the window 0xC00 - 0xFFF answers PSLVERR and descriptor flag 2 is ignored, because the
  capture unit is not built.
- Single-step: ring CTRL bits 3 (STEP_MODE) and 4 (STEP) read 0 and ignore writes, and descriptor
  flag 3 is ignored, because single-step is not built.

Specification and package
-------------------------

- ERR_ADDR after ST_WR_ERR: the specification gives the AWADDR of the first failing LLR write
  burst, but ``vtm_retire_t`` in ``vtm_pkg`` carries no address, so the write DMA cannot yet
  report it to the job manager.

Verification
------------

- Performance targets: not yet measured, because no performance test exists (:doc:`performance`).
- The five corner cases of the requirements and every test of :doc:`testplan` other than
  ``sw_driver``: planned, not written.
