LOOP_TB_DIR := $(BUILD)/tb/loop
LOOP_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1r1w.sv $(wildcard $(RTL)/fakeregfile_*.sv) \
  $(RTL)/clw_loop.sv dv/checkers/clw_loop_checker.sv dv/tb/loop/tb_loop.sv

.PHONY: test_loop

$(LOOP_TB_DIR)/Vtb_loop: $(LOOP_TB_SOURCES)
	$(call sv_bench,tb_loop,$(LOOP_TB_DIR),$(LOOP_TB_SOURCES))

test_loop: $(LOOP_TB_DIR)/Vtb_loop
	$(LOOP_TB_DIR)/Vtb_loop $(SIM_FLAGS)
