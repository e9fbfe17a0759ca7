include dv/model/model.mk

PREDECODE_TB_DIR := $(BUILD)/tb/predecode
PREDECODE_TB_RTL := $(RTL)/clw_pkg.sv $(RTL)/clw_decode_pkg.sv $(RTL)/clw_predecode.sv \
  dv/checkers/clw_predecode_checker.sv
PREDECODE_TB_SOURCES := $(PREDECODE_TB_RTL) dv/tb/predecode/tb_predecode.cc

.PHONY: test_predecode

# The reference takes control-transfer kinds from the model decoder.
$(PREDECODE_TB_DIR)/Vclw_predecode: $(PREDECODE_TB_SOURCES) dv/tb/decode/decode_hint.h $(MODEL_LIB)
	@mkdir -p $(PREDECODE_TB_DIR)
	$(VERILATOR) --cc --exe --build $(VERILATOR_FLAGS) -Wno-fatal --top-module clw_predecode \
	  -CFLAGS "-std=c++17 -I$(abspath $(MODEL_SRC_DIR)) -I$(abspath dv/tb/decode)" -Mdir $(PREDECODE_TB_DIR) \
	  $(PREDECODE_TB_SOURCES) $(abspath $(MODEL_LIB)) > $(PREDECODE_TB_DIR).build.log 2>&1 || \
	  { cat $(PREDECODE_TB_DIR).build.log; exit 1; }

test_predecode: $(PREDECODE_TB_DIR)/Vclw_predecode
	$(PREDECODE_TB_DIR)/Vclw_predecode $(SIM_FLAGS) +seed=$(SEED)
