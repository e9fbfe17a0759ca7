RAM_TB_DIR := $(BUILD)/tb/ram
RAM_TB_SOURCES := $(RTL)/clw_ram_1p.sv $(RTL)/clw_ram_1r1w.sv $(wildcard $(RTL)/fakeram7_*.sv) \
  $(wildcard $(RTL)/fakeregfile_*.sv) $(wildcard dv/tb/ram/*.sv)

.PHONY: test_ram

$(RAM_TB_DIR)/Vtb_ram: $(RAM_TB_SOURCES)
	$(call sv_bench,tb_ram,$(RAM_TB_DIR),$(RAM_TB_SOURCES))

test_ram: $(RAM_TB_DIR)/Vtb_ram
	$(RAM_TB_DIR)/Vtb_ram $(SIM_FLAGS)
