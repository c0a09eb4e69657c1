# Netlist simulation: unit tests run on a Yosys netlist of the unit (word-level cells or generic
# gates) instead of its RTL, so that a disagreement between the synthesis front end (read_slang)
# and the simulator (Verilator) fails a test. Build folder $(NETLIST_BUILD).
#   make netlist-qr         vtm_qr_engine at MOD_MAX = MOD_QAM256 (the default): netlist, then
#                           tb_qr_directed, tb_qr_random, tb_qr_stall, tb_qr_corner, tb_qr_perf,
#                           tb_qr_reset on it
#   make netlist-qr-mod64   the same at MOD_MAX = MOD_QAM64 with the _mod64 tests
#   make netlist-lane       vtm_lane in the test-chip set (K_MAX 4, MOD_MAX 2, IN_DEPTH 1):
#                           netlist, then tb_lane_tc_streams (every NT x constellation x K)
#   make netlist-selftest   a small module where read_slang and Verilator read a select of a
#                           signed typedef differently: its test must pass on the RTL and fail
#                           on the netlist
# dv/scripts/vtm_netlist.py writes the netlist: read_slang with the layout flow's options on the
# unit's file lists (expanded by syn/flist.sh), the test build's parameters (-G), the rtl/common
# RAM wrappers as black boxes (their RTL is simulated beside the netlist), then synth -flatten
# to Yosys's generic gates without ABC (NETLIST_ABC=--abc maps with ABC) or only synth's coarse
# passes (word-level cells), as NETLIST_QR_LEVEL and NETLIST_LANE_LEVEL say, write_verilog
# -noattr.
# The module is renamed <unit>_gates; dv/netlist/<unit>.sv gives it the unit's name, parameters
# (checked against those of the netlist) and ports, so that the testbench is unchanged. The
# tests run through the unit's own test rules (tb_qr.mk, tb_lane.mk) with the design list
# pointed at the netlist and the checker list cut to the checkers of the unit's ports: the
# checkers bound inside the unit (vtm_qr_engine_stage_chk, vtm_qr_engine_bank_chk; the lane's
# level, DP-unit and LLR-unit checkers and the tie monitor) have no module to bind to in a flat
# netlist and are left out. A Yosys error or a missing netlist fails the target, as does a
# failed test or a port checker that is not in the build.
# The QR engine's netlist and its simulator are large builds: run make netlist-qr with JOBS=4 in
# a large-build slot. None of these targets is in make test: the suite is already over its CI
# time target (the QR run takes about 24 minutes, the lane's about 24).
NETLIST_BUILD ?= $(BUILD)/netlist
NETLIST_ABC ?=
# Netlist level of each unit: gates (generic gates, synth -flatten) or words (word-level cells:
# synth's coarse passes, flattened, no gate mapping; doc/synthesis.rst, "Netlist simulation").
# The QR engine's gate netlist (265,933 generic gates) builds and runs; the lane's (745,523 in
# the test-chip set) is more than Verilator builds on the shared machine (killed, out of
# memory, after 15 minutes), so the lane runs at the word level.
NETLIST_QR_LEVEL ?= gates
NETLIST_LANE_LEVEL ?= words
# Memory cap of a synthesis (kB, ulimit -v): it fails instead of starving the machine.
NETLIST_VMEM ?= 12000000
# Verilator compile jobs of a netlist simulator build; extra Verilator options of those builds.
NETLIST_JOBS ?= $(JOBS)
NETLIST_VL_EXTRA ?=
# (A lower cap already in force stays.)
NETLIST_PY = { ulimit -v $(NETLIST_VMEM) 2>/dev/null || test "$$(ulimit -v)" != unlimited; } && \
  TMPDIR=/tmp $(PYTHON) dv/scripts/vtm_netlist.py

# The design file lists of each unit (a planted-bug run points NETLIST_QR_F or NETLIST_LANE_F
# at a list of a copy and NETLIST_BUILD at a folder of its own).
NETLIST_QR_F ?= rtl/qr/qr.f
NETLIST_LANE_F ?= rtl/lane/lane.f
NETLIST_QR_LISTS = $(PKG_F) rtl/common/common.f $(NETLIST_QR_F)
NETLIST_LANE_LISTS = $(PKG_F) rtl/common/common.f $(NETLIST_LANE_F)
netlist_deps = $(shell syn/flist.sh $(1) 2>/dev/null) $(1) dv/scripts/vtm_netlist.py

# ----------------------------------------------------------------------------------------------
# QR engine. netlist_qr: $(1) build folder, $(2) MOD_MAX value (as tb_qr.mk's build of the set
# passes it), $(3) tests, $(4) target name, $(5) tb_qr.mk's name of the simulator build.
# ----------------------------------------------------------------------------------------------
NETLIST_QR_TESTS := tb_qr_directed tb_qr_random tb_qr_stall tb_qr_corner tb_qr_perf tb_qr_reset
NETLIST_QR64_TESTS := tb_qr_mod64 tb_qr_directed_mod64 tb_qr_stall_mod64 tb_qr_corner_mod64 \
  tb_qr_perf_mod64 tb_qr_reset_mod64
NETLIST_QR_CHK := dv/checkers/vtm_qr_engine_chk.sv

define netlist_qr
NETLIST_NL_$(1) := $(NETLIST_BUILD)/$(1)/vtm_qr_engine_gates.sv
$$(NETLIST_NL_$(1)): $$(call netlist_deps,$(NETLIST_QR_LISTS))
	@echo "$(4): synthesis of vtm_qr_engine (MOD_MAX $(2)), log $(NETLIST_BUILD)/$(1)/yosys.log"
	@$$(NETLIST_PY) --top vtm_qr_engine --lists $(NETLIST_QR_LISTS) --out $(NETLIST_BUILD)/$(1) \
	  --param MOD_MAX=$(2) --level $(NETLIST_QR_LEVEL) $(NETLIST_ABC) \
	  --tb-list $(NETLIST_BUILD)/$(1)/design.f \
	  --tb-head "-f $(PKG_F)" --tb-head "-f rtl/common/common.f" --tb-pkgs $(NETLIST_QR_F) \
	  --tb-add dv/netlist/vtm_qr_engine.sv \
	  || { echo "$(4): FAILED (no netlist)"; exit 1; }

.PHONY: $(4)
$(4): $$(NETLIST_NL_$(1))
	@test -s $(NETLIST_BUILD)/$(1)/design.f || { echo "$(4): FAILED (no design list)"; exit 1; }
	@pass=0; fail=0; for t in $(3); do \
	  t0=$$$$(date +%s); \
	  $(MAKE) --no-print-directory run-$$$$t TB_QR_RTL_F=$(NETLIST_BUILD)/$(1)/design.f \
	    TB_QR_BUILD=$(NETLIST_BUILD)/$(1)/tb TB_QR_ENGINE_CHK=$(NETLIST_QR_CHK) \
	    TB_QR_VL_EXTRA="-j $(NETLIST_JOBS) +define+VTM_NETLIST_QR_MOD_MAX=$(2) $(NETLIST_VL_EXTRA)" \
	    >$(NETLIST_BUILD)/$(1)/$$$$t.log 2>&1; rc=$$$$?; t1=$$$$(date +%s); \
	  if [ $$$$rc -eq 0 ] && grep -q "^TEST PASSED" $(NETLIST_BUILD)/$(1)/$$$$t.log; then \
	    pass=$$$$((pass + 1)); echo "$(4): $$$$t passed on the netlist ($$$$((t1 - t0)) s)"; \
	  else \
	    fail=$$$$((fail + 1)); tail -n 20 $(NETLIST_BUILD)/$(1)/$$$$t.log; \
	    echo "$(4): $$$$t FAILED on the netlist ($$$$((t1 - t0)) s)," \
	      "log $(NETLIST_BUILD)/$(1)/$$$$t.log"; \
	  fi; \
	done; \
	grep -qs u_vtm_qr_engine_chk $(NETLIST_BUILD)/$(1)/tb/$(5)/*.h \
	  || { echo "$(4): the port checker vtm_qr_engine_chk is not in the build"; \
	       fail=$$$$((fail + 1)); }; \
	echo "$(4): $$$$pass passed, $$$$fail failed"; test $$$$fail -eq 0
endef

NETLIST_QR256_DIR = qr_mod256_$(NETLIST_QR_LEVEL)
NETLIST_QR64_DIR = qr_mod64_$(NETLIST_QR_LEVEL)
$(eval $(call netlist_qr,$(NETLIST_QR256_DIR),3,$(NETLIST_QR_TESTS),netlist-qr,qr_mod256))
$(eval $(call netlist_qr,$(NETLIST_QR64_DIR),2,$(NETLIST_QR64_TESTS),netlist-qr-mod64,qr_mod64))

# ----------------------------------------------------------------------------------------------
# Lane, test-chip set (tb_lane.mk's set tc). The points that tb_lane and vtm_lane_chk observe
# inside the lane become output ports of the netlist (--probe), named as dv/netlist/vtm_lane.sv
# expects them.
# ----------------------------------------------------------------------------------------------
NETLIST_LANE_TESTS := tb_lane_tc_streams
NETLIST_LANE_PARAMS := K_MAX=4 MOD_MAX=2 IN_DEPTH=1
NETLIST_LANE_PROBES := fifo_pop=nl_fifo_pop vid_q=nl_vid_q in_ready=nl_in_ready \
  u_llr.llr_cap_surv_o=nl_llr_cap_surv u_llr.dp_llr_cdp_valid_i=nl_cdp_valid \
  u_llr.dp_llr_cdp_ready_o=nl_cdp_ready u_llr.dp_llr_cdp_i=nl_cdp
NETLIST_LANE_DIR := $(NETLIST_BUILD)/lane_tc_$(NETLIST_LANE_LEVEL)
NETLIST_LANE_NL := $(NETLIST_LANE_DIR)/vtm_lane_gates.sv
NETLIST_LANE_DEFS := +define+VTM_NETLIST_LANE_K_MAX=4 +define+VTM_NETLIST_LANE_MOD_MAX=2 \
  +define+VTM_NETLIST_LANE_IN_DEPTH=1

$(NETLIST_LANE_NL): $(call netlist_deps,$(NETLIST_LANE_LISTS))
	@echo "netlist-lane: synthesis of vtm_lane ($(NETLIST_LANE_PARAMS))," \
	  "log $(NETLIST_LANE_DIR)/yosys.log"
	@$(NETLIST_PY) --top vtm_lane --lists $(NETLIST_LANE_LISTS) --out $(NETLIST_LANE_DIR) \
	  $(addprefix --param ,$(NETLIST_LANE_PARAMS)) $(addprefix --probe ,$(NETLIST_LANE_PROBES)) \
	  --level $(NETLIST_LANE_LEVEL) $(NETLIST_ABC) --tb-list $(NETLIST_LANE_DIR)/design.f \
	  --tb-pkgs $(NETLIST_LANE_F) \
	  --tb-add dv/netlist/vtm_lane_nl_llr_probe.sv dv/netlist/vtm_lane.sv \
	  || { echo "netlist-lane: FAILED (no netlist)"; exit 1; }

# tb_lane.mk's simulator build does not depend on the wrappers in dv/netlist: the simulator is
# deleted here when one of them is newer.
.PHONY: netlist-lane
netlist-lane: $(NETLIST_LANE_NL)
	@test -s $(NETLIST_LANE_DIR)/design.f || { echo "netlist-lane: FAILED (no design list)"; exit 1; }
	@bin=$(NETLIST_LANE_DIR)/tb/tc/Vtb_lane; test ! -e $$bin \
	  || test -z "$$(find dv/netlist -name '*.sv' -newer $$bin)" || rm -f $$bin
	@pass=0; fail=0; for t in $(NETLIST_LANE_TESTS); do \
	  t0=$$(date +%s); \
	  $(MAKE) --no-print-directory run-$$t TB_LANE_RTL_F=$(NETLIST_LANE_DIR)/design.f \
	    TB_LANE_BUILD=$(NETLIST_LANE_DIR)/tb TB_LANE_CHK_F=dv/netlist/tb_lane_nl_chk.f \
	    TB_LANE_XFLAGS="$(NETLIST_LANE_DEFS) $(NETLIST_VL_EXTRA)" \
	    >$(NETLIST_LANE_DIR)/$$t.log 2>&1; rc=$$?; t1=$$(date +%s); \
	  if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" $(NETLIST_LANE_DIR)/$$t.log; then \
	    pass=$$((pass + 1)); echo "netlist-lane: $$t passed on the netlist ($$((t1 - t0)) s)"; \
	  else \
	    fail=$$((fail + 1)); tail -n 20 $(NETLIST_LANE_DIR)/$$t.log; \
	    echo "netlist-lane: $$t FAILED on the netlist ($$((t1 - t0)) s)," \
	      "log $(NETLIST_LANE_DIR)/$$t.log"; \
	  fi; \
	done; \
	grep -qs u_vtm_lane_chk $(NETLIST_LANE_DIR)/tb/tc/*.h \
	  || { echo "netlist-lane: the checker vtm_lane_chk is not in the build"; fail=$$((fail + 1)); }; \
	echo "netlist-lane: $$pass passed, $$fail failed"; test $$fail -eq 0

# ----------------------------------------------------------------------------------------------
# Self-test (dv/netlist/selftest): vtm_nl_sx widens a bit-select and a part-select of a signed
# typedef'd vector, which SystemVerilog makes unsigned (zero-extended). Its test must pass on the
# RTL and report mismatches on the netlist, where read_slang sign-extends. Then the script must
# fail, and leave no netlist, when Yosys fails (false) or exits 0 without writing one (true).
# ----------------------------------------------------------------------------------------------
NETLIST_ST_DIR := $(NETLIST_BUILD)/selftest
NETLIST_ST_TB := dv/netlist/selftest/tb_vtm_nl_sx.sv --top-module tb_vtm_nl_sx
NETLIST_ST_NL = $(NETLIST_PY) --top vtm_nl_sx --name vtm_nl_sx --lists dv/netlist/selftest/sx.f

.PHONY: netlist-selftest
netlist-selftest:
	@rm -rf $(NETLIST_ST_DIR) && mkdir -p $(NETLIST_ST_DIR)
	@for lv in gates words; do \
	  $(NETLIST_ST_NL) --level $$lv --out $(NETLIST_ST_DIR)/nl_$$lv \
	    --tb-list $(NETLIST_ST_DIR)/nl_$$lv/design.f --tb-pkgs dv/netlist/selftest/sx.f \
	    || { echo "netlist-selftest: FAILED (synthesis, $$lv)"; exit 1; }; \
	done
	@for v in rtl nl_gates nl_words; do \
	  if [ $$v = rtl ]; then src="-f dv/netlist/selftest/sx.f"; \
	  else src="-f $(NETLIST_ST_DIR)/$$v/design.f"; fi; \
	  mkdir -p $(NETLIST_ST_DIR)/$$v; \
	  $(VERILATOR) $(VL_SIM_FLAGS) $$src $(NETLIST_ST_TB) -Mdir $(NETLIST_ST_DIR)/$$v/obj \
	    >$(NETLIST_ST_DIR)/$$v.build.log 2>&1 \
	    || { tail -n 20 $(NETLIST_ST_DIR)/$$v.build.log; \
	         echo "netlist-selftest: FAILED (build of the $$v simulation)"; exit 1; }; \
	  $(NETLIST_ST_DIR)/$$v/obj/Vtb_vtm_nl_sx >$(NETLIST_ST_DIR)/$$v.log 2>&1; \
	  echo $$? >$(NETLIST_ST_DIR)/$$v.rc; \
	done
	@test "$$(cat $(NETLIST_ST_DIR)/rtl.rc)" = 0 && grep -q "^TEST PASSED" $(NETLIST_ST_DIR)/rtl.log \
	  || { cat $(NETLIST_ST_DIR)/rtl.log; echo "netlist-selftest: FAILED (RTL test)"; exit 1; }
	@echo "netlist-selftest: RTL test passed"
	@for v in nl_gates nl_words; do \
	  test "$$(cat $(NETLIST_ST_DIR)/$$v.rc)" != 0 \
	    && grep -q "^TEST FAILED" $(NETLIST_ST_DIR)/$$v.log \
	    && grep -q "^mismatch" $(NETLIST_ST_DIR)/$$v.log \
	    || { cat $(NETLIST_ST_DIR)/$$v.log; \
	         echo "netlist-selftest: FAILED ($$v: the test did not see the sign extension)"; \
	         exit 1; }; \
	  echo "netlist-selftest: $$v netlist test failed as it must, with" \
	    "$$(grep -c '^mismatch' $(NETLIST_ST_DIR)/$$v.log) mismatches (read_slang sign-extends)"; \
	done
	@for y in false true; do \
	  mkdir -p $(NETLIST_ST_DIR)/$$y; \
	  cp $(NETLIST_ST_DIR)/nl_gates/vtm_nl_sx.sv $(NETLIST_ST_DIR)/$$y/; \
	  if $(NETLIST_ST_NL) --out $(NETLIST_ST_DIR)/$$y --yosys $$y >$(NETLIST_ST_DIR)/$$y.log 2>&1; \
	  then echo "netlist-selftest: FAILED (Yosys '$$y': the script passed)"; exit 1; fi; \
	  test ! -e $(NETLIST_ST_DIR)/$$y/vtm_nl_sx.sv \
	    || { echo "netlist-selftest: FAILED (Yosys '$$y': a netlist is left)"; exit 1; }; \
	  echo "netlist-selftest: Yosys '$$y': $$(tail -n 1 $(NETLIST_ST_DIR)/$$y.log)"; \
	done
	@echo "netlist-selftest: ok"
