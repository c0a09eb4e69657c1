Vantage-MIMO receive block: specification
=========================================

Vantage-MIMO (module prefix ``vtm_``) is a MIMO receive block for a base-station baseband chip.
It reads per-subcarrier channel matrices H and received vectors y from memory, computes the QR
decomposition of each H with the y vectors rotated alongside (z = Q^H y), runs soft-output K-Best
detection on the real-valued tree, and writes 8-bit log-likelihood ratios (LLRs) back to memory.
Jobs are described by 64-byte descriptors in descriptor rings; software programs the block through
an APB4 register interface and the block moves all data through one AXI4 manager port.

The release maxima are four spatial layers (NT), four receive antennas (NR), QPSK to 256-QAM and
K up to 16. The rotation replay (groups of more than four vectors per H) and the debug unit
(counters, trace, capture, single-step) are built; what is not met or not tested is in
:doc:`known-issues`.

The mathematical reference is the thesis "VLSI Implementation of Digital Signal Processing
Algorithms for MIMO Detection and Channel Pre-Processing", University of Toronto, 2010, cited in
this specification as "the thesis" by section. Constellations and bit mappings follow 3GPP
TS 38.211, section 5.1.

The authority for every width, encoding, register offset, descriptor word and inter-unit struct
is the SystemVerilog package ``rtl/pkg/vtm_pkg.sv``. This specification restates them and fixes
the behaviour behind them; where the two disagree, the disagreement is a defect and is listed in
:doc:`known-issues`.

.. toctree::
   :maxdepth: 2
   :caption: System

   architecture
   interfaces
   registers
   descriptor
   memory_formats
   performance
   integration
   synthesis
   testplan
   known-issues

.. toctree::
   :maxdepth: 2
   :caption: Algorithms

   spec/qr
   spec/detect

.. toctree::
   :maxdepth: 1
   :caption: Units

   units/vtm_job_mgr
   units/vtm_rd_dma
   units/vtm_tile_buf
   units/vtm_qr_engine
   units/vtm_rot_replay
   units/vtm_rz_dist
   units/vtm_lane
   units/lane
   units/lane_dp_llr
   units/vtm_out_reorder
   units/vtm_wr_dma
   units/vtm_regs
   units/vtm_apb_cdc
   units/vtm_dbg
