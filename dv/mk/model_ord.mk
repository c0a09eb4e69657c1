# Column ordering of the reference model (next release; spec/qr, section "Column ordering (next
# release)") and its NumPy check. The library links the QR, detection and system parts.
#   make run-model_ord   builds build/spec-ord/libvtm_model_ord.so and runs check_ord.py
#                        (about 8 s; in the suite)
MODEL_ORD_DIR := $(BUILD)/spec-ord
MODEL_ORD_SO := $(MODEL_ORD_DIR)/libvtm_model_ord.so
MODEL_ORD_SRC := dv/model/vtm_model_qr.cpp dv/model/vtm_model_det.cpp dv/model/vtm_model_sys.cpp
MODEL_ORD_HDR := dv/model/vtm_model.h dv/model/vtm_model_det.h dv/model/vtm_model_sys.h \
  dv/model/qr_tables.h
MODEL_CXX ?= g++
MODEL_ORD_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror -fPIC -shared

$(MODEL_ORD_SO): $(MODEL_ORD_SRC) $(MODEL_ORD_HDR)
	@mkdir -p $(MODEL_ORD_DIR)
	$(MODEL_CXX) $(MODEL_ORD_CXXFLAGS) -Idv/model -o $@ $(MODEL_ORD_SRC)

TESTS += model_ord

.PHONY: run-model_ord model-ord-lib
model-ord-lib: $(MODEL_ORD_SO)

run-model_ord: $(MODEL_ORD_SO)
	$(PYTHON) dv/model/tests/check_ord.py --lib $(MODEL_ORD_SO)
