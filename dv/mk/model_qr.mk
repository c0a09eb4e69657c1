# QR part of the bit-true reference model (spec/qr) and its NumPy check.
#   make run-model_qr   builds build/spec-qr/libvtm_model_qr.so and runs check_qr.py
# MODEL_OBJS collects the position-independent objects of every model part, for the shared
# library build/model/libvtm_model.so that links them all.
MODEL_QR_DIR := $(BUILD)/spec-qr
MODEL_QR_OBJ := $(MODEL_QR_DIR)/vtm_model_qr.o
MODEL_QR_SO := $(MODEL_QR_DIR)/libvtm_model_qr.so
MODEL_QR_SRC := dv/model/vtm_model_qr.cpp
MODEL_QR_HDR := dv/model/vtm_model.h dv/model/qr_tables.h
MODEL_CXX ?= g++
MODEL_QR_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror -fPIC

MODEL_OBJS += $(MODEL_QR_OBJ)

$(MODEL_QR_OBJ): $(MODEL_QR_SRC) $(MODEL_QR_HDR)
	@mkdir -p $(MODEL_QR_DIR)
	$(MODEL_CXX) $(MODEL_QR_CXXFLAGS) -Idv/model -c -o $@ $(MODEL_QR_SRC)

$(MODEL_QR_SO): $(MODEL_QR_OBJ)
	$(MODEL_CXX) -shared -o $@ $(MODEL_QR_OBJ)

TESTS += model_qr

.PHONY: run-model_qr model-qr-lib
model-qr-lib: $(MODEL_QR_SO)

run-model_qr: $(MODEL_QR_SO)
	$(PYTHON) dv/model/tests/check_qr.py --lib $(MODEL_QR_SO)
