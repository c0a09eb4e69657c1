# Software header and driver (sw/): the header is checked against rtl/pkg/vtm_pkg.sv, and the
# driver, compiled with warnings as errors, runs against a C model of the register block that
# checks every register access against the register map (dv/tests/sw/).
TESTS += sw_driver

SW_CC ?= gcc
SW_CFLAGS := -std=c99 -O1 -Wall -Wextra -Werror -Wpedantic
SW_BUILD := $(BUILD)/spec-sys
SW_DRV_SRC := sw/vtm_driver.c
SW_TEST_SRC := dv/tests/sw/vtm_fake_regs.c dv/tests/sw/test_sw_driver.c

.PHONY: run-sw_driver
run-sw_driver:
	@mkdir -p $(SW_BUILD)
	@$(PYTHON) dv/tests/sw/check_regs_h.py --pkg rtl/pkg/vtm_pkg.sv --header sw/vtm_regs.h \
	  --build $(SW_BUILD) || { echo "TEST FAILED"; exit 1; }
	@$(SW_CC) $(SW_CFLAGS) -Isw -Idv/tests/sw $(SW_DRV_SRC) $(SW_TEST_SRC) \
	  -o $(SW_BUILD)/test_sw_driver || { echo "TEST FAILED"; exit 1; }
	@$(SW_BUILD)/test_sw_driver
