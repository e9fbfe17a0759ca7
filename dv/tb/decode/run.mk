include dv/model/model.mk

DECODE_TB_DIR := $(BUILD)/tb/decode
DECODE_TB_RTL := $(RTL)/clw_pkg.sv $(RTL)/clw_decode_pkg.sv $(RTL)/clw_rvc_expand.sv \
  $(RTL)/clw_decoder.sv $(RTL)/clw_decode_buffer.sv $(RTL)/clw_decode.sv dv/checkers/clw_decode_checker.sv
DECODE_TB_SOURCES := $(DECODE_TB_RTL) dv/tb/decode/tb_decode.cc

.PHONY: test_decode

# The testbench links the reference model's group decoder.
$(DECODE_TB_DIR)/Vclw_decode: $(DECODE_TB_SOURCES) dv/tb/decode/decode_hint.h $(MODEL_LIB)
	@mkdir -p $(DECODE_TB_DIR)
	$(VERILATOR) --cc --exe --build $(VERILATOR_FLAGS) -Wno-fatal --top-module clw_decode \
	  -CFLAGS "-std=c++17 -I$(abspath $(MODEL_SRC_DIR)) -I$(abspath dv/tb/decode)" -Mdir $(DECODE_TB_DIR) \
	  $(DECODE_TB_SOURCES) $(abspath $(MODEL_LIB)) > $(DECODE_TB_DIR).build.log 2>&1 || \
	  { cat $(DECODE_TB_DIR).build.log; exit 1; }

test_decode: $(DECODE_TB_DIR)/Vclw_decode
	$(DECODE_TB_DIR)/Vclw_decode $(SIM_FLAGS) +seed=$(SEED)
