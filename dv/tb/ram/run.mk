RAM_TB_DIR := $(BUILD)/tb/ram
RAM_TB_SOURCES := $(RTL)/clw_ram_1p.sv $(RTL)/clw_ram_1r1w.sv $(wildcard $(RTL)/fakeram7_*.sv) \
  $(wildcard $(RTL)/fakeregfile_*.sv) $(wildcard dv/tb/ram/*.sv)

.PHONY: test_ram

$(RAM_TB_DIR)/Vtb_ram: $(RAM_TB_SOURCES)
	@mkdir -p $(RAM_TB_DIR)
	$(VERILATOR) --binary --timing $(VERILATOR_FLAGS) -Wno-fatal --top-module tb_ram \
	  -Mdir $(RAM_TB_DIR) $(RAM_TB_SOURCES) > $(RAM_TB_DIR).build.log 2>&1 || \
	  { cat $(RAM_TB_DIR).build.log; exit 1; }

test_ram: $(RAM_TB_DIR)/Vtb_ram
	$(RAM_TB_DIR)/Vtb_ram $(SIM_FLAGS)
