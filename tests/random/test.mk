# test-seq-model: self-test of the instruction-level sequencer model and the random program
# generator, built with the host compiler alone (no RTL). The random-program top-level tests
# in this folder are compiled into the top-level binary by tests/top/test.mk.
TESTS += test-seq-model

SEQ_MODEL_BUILD := $(BUILD)/seq_model
SEQ_MODEL_SOURCES := tests/random/model_selftest.cpp tests/model/seq_model.cpp \
  tests/model/random_program.cpp tests/model/alu_model.cpp
SEQ_MODEL_BIN := $(SEQ_MODEL_BUILD)/model_selftest

$(SEQ_MODEL_BIN): $(SEQ_MODEL_SOURCES) $(wildcard tests/model/*.h) tests/random/test.mk
	@mkdir -p $(@D)
	@$(CXX) -std=c++17 -O1 -Wall -Wextra -Werror -DPCALC_SEQ_MODEL_SELFTEST -o $@ $(SEQ_MODEL_SOURCES) \
	  || { echo "FAIL seq-model.build"; exit 1; }

test-seq-model: $(SEQ_MODEL_BIN)
	@$(SEQ_MODEL_BIN)
