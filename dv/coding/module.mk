# Coding chain tests

CODING_DIR := $(BUILD)/coding
CODING_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+11
CODING_MODEL_LIB := $(BUILD)/model/libal_model.a

# Package constants serve every unit, so the benches do not list the unused ones
CODING_VERILATE = $(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
	--x-initial unique --x-assign unique

# RS encoder alone against the bench's own encoder
$(CODING_DIR)/rs/Val_rs_enc: rtl/al_pkg.sv rtl/al_rs_enc.sv dv/coding/tb_rs.cpp dv/coding/coding_ref.h \
		dv/common/pair_bench.h
	@mkdir -p $(CODING_DIR)/rs
	$(CODING_VERILATE) -CFLAGS "$(CXXOPT) -I$(CURDIR)/dv/coding" \
		--top-module al_rs_enc --Mdir $(CODING_DIR)/rs \
		rtl/al_pkg.sv rtl/al_rs_enc.sv dv/coding/tb_rs.cpp

# Whole chain against the bench's chain and the reference model
CODING_CHAIN_SRC := rtl/al_pkg.sv rtl/al_frame_builder.sv rtl/al_rs_enc.sv rtl/al_conv_enc.sv \
	rtl/al_bpm_mapper.sv dv/coding/al_coding_chain.sv

$(CODING_DIR)/chain/Val_coding_chain: $(CODING_CHAIN_SRC) dv/coding/tb_coding.cpp dv/coding/coding_ref.h \
		dv/common/pair_bench.h $(CODING_MODEL_LIB) dv/model/al_model.h
	@mkdir -p $(CODING_DIR)/chain
	$(CODING_VERILATE) -CFLAGS "$(CXXOPT) -I$(CURDIR)/dv/coding -I$(CURDIR)/dv/model" \
		-LDFLAGS "$(CURDIR)/$(CODING_MODEL_LIB)" \
		--top-module al_coding_chain --Mdir $(CODING_DIR)/chain \
		$(CODING_CHAIN_SRC) dv/coding/tb_coding.cpp

.PHONY: test-rs test-coding
test-rs: $(CODING_DIR)/rs/Val_rs_enc
	$< $(CODING_RUN_ARGS)

test-coding: $(CODING_DIR)/chain/Val_coding_chain
	$< $(CODING_RUN_ARGS)

TESTS += test-rs test-coding
