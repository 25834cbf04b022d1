# Reference model
#
# Other test areas link the model through these variables:
#   MODEL_SRC   model source, for a build that compiles it itself
#   MODEL_INC   include flag for al_model.h
#   MODEL_LIB   static library of the model, built by the rule below
#   MODEL_CLI   command-line front end, used by the Python checks
#   COEF_TABLE  generated coefficient table that the model loads

MODEL_SRC := dv/model/al_model.cpp
MODEL_HDR := dv/model/al_model.h
MODEL_INC := -Idv/model
MODEL_DIR := $(BUILD)/model
MODEL_OBJ := $(MODEL_DIR)/al_model.o
MODEL_LIB := $(MODEL_DIR)/libal_model.a
MODEL_CLI := $(MODEL_DIR)/al_model_cli
MODEL_TEST := $(MODEL_DIR)/al_model_test
COEF_TABLE := dv/tests/cases/coef_rom.txt

MODEL_CXXFLAGS := -std=c++17 $(CXXOPT) -Wall -Wextra $(MODEL_INC)

$(MODEL_OBJ): $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(MODEL_DIR)
	$(CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJ)
	rm -f $@
	$(AR) rcs $@ $^

$(MODEL_CLI): dv/model/al_model_cli.cpp $(MODEL_HDR) $(MODEL_LIB)
	$(CXX) $(MODEL_CXXFLAGS) $< $(MODEL_LIB) -o $@

$(MODEL_TEST): dv/model/al_model_test.cpp $(MODEL_HDR) $(MODEL_LIB)
	$(CXX) $(MODEL_CXXFLAGS) $< $(MODEL_LIB) -o $@

.PHONY: model-lib test-model
model-lib: $(MODEL_LIB) $(MODEL_CLI)

# Run the self-test, which also loads the generated table
test-model: $(MODEL_TEST)
	$(MODEL_TEST) $(MODEL_DIR) $(COEF_TABLE)

TESTS += test-model
