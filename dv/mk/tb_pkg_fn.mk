# Unit tests of package functions that the design calls at run time, each checked over its
# whole input range against the QR reference model (dv/model/vtm_model_qr.cpp) over DPI:
#   make run-tb_qr_pkg_fn    vtm_qr_pkg::qr_sat_w, every 24-bit CORDIC word (dv/tests/qr)
#   make run-tb_rep_pkg_fn   vtm_rep_pkg::rep_conv_z, every 22-bit working word (dv/tests/replay)
# Each test also requires every arm of its function (both saturations and the range between)
# to be taken, counted from the reference values: Verilator does not count an arm that ends
# in a return, so make coverage cannot show these arms (doc/testplan.rst, "Code coverage").
# TB_PKG_FN_RTL names the design folder (default rtl); a planted-bug copy is run by pointing
# it, and TB_PKG_FN_BUILD, at the copy.
TB_PKG_FN_BUILD ?= $(BUILD)/tb-pkg-fn
TB_PKG_FN_RTL ?= rtl
TB_PKG_FN_PKGS = $(TB_PKG_FN_RTL)/pkg/vtm_pkg.sv $(TB_PKG_FN_RTL)/qr/vtm_qr_pkg.sv

# tb_pkg_fn_test: $(1) test (testbench top), $(2) test folder, $(3) further package files.
define tb_pkg_fn_test
TESTS += $(1)
.PHONY: run-$(1)
run-$(1):
	@mkdir -p $(TB_PKG_FN_BUILD)/$(1)
	@echo "build $(1): $(TB_PKG_FN_PKGS) $(3), log $(TB_PKG_FN_BUILD)/$(1)/build.log"
	@flock $(TB_PKG_FN_BUILD)/$(1).lock $(VERILATOR) $(VL_SIM_FLAGS) --build-jobs 1 \
	  -Mdir $(TB_PKG_FN_BUILD)/$(1) --top-module $(1) -o V$(1) $(TB_PKG_FN_PKGS) $(3) \
	  dv/tests/$(2)/$(1).sv $(CURDIR)/dv/tests/$(2)/$(1)_dpi.cpp -CFLAGS -I$(CURDIR)/dv/model \
	  >$(TB_PKG_FN_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 30 $(TB_PKG_FN_BUILD)/$(1)/build.log; echo "TEST FAILED (build)"; exit 1; }
	@$(TB_PKG_FN_BUILD)/$(1)/V$(1) $(call vl_cov_run,$(1)) \
	  || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

$(eval $(call tb_pkg_fn_test,tb_qr_pkg_fn,qr,))
$(eval $(call tb_pkg_fn_test,tb_rep_pkg_fn,replay,$(TB_PKG_FN_RTL)/replay/vtm_rep_pkg.sv))
