# Detection part of the bit-true reference model (spec/detect) and its NumPy check.
#   make run-model_det   builds build/spec-det/libvtm_model_det.so and runs check_det.py
MODEL_DET_DIR := $(BUILD)/spec-det
MODEL_DET_SO := $(MODEL_DET_DIR)/libvtm_model_det.so
MODEL_DET_SRC := dv/model/vtm_model_det.cpp
MODEL_DET_HDR := dv/model/vtm_model.h dv/model/vtm_model_det.h
MODEL_CXX ?= g++
MODEL_DET_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror -fPIC -shared

$(MODEL_DET_SO): $(MODEL_DET_SRC) $(MODEL_DET_HDR)
	@mkdir -p $(MODEL_DET_DIR)
	$(MODEL_CXX) $(MODEL_DET_CXXFLAGS) -Idv/model -o $@ $(MODEL_DET_SRC)

TESTS += model_det

.PHONY: run-model_det model-det-lib
model-det-lib: $(MODEL_DET_SO)

run-model_det: $(MODEL_DET_SO)
	$(PYTHON) dv/model/tests/check_det.py --lib $(MODEL_DET_SO)
