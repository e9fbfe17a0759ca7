UOPQ_TB_DIR := $(BUILD)/tb/uopq
UOPQ_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_uopq.sv dv/checkers/clw_uopq_checker.sv \
  dv/tb/common/tb_uop_pkg.sv \
  dv/tb/uopq/tb_uopq.sv

.PHONY: test_uopq

$(UOPQ_TB_DIR)/Vtb_uopq: $(UOPQ_TB_SOURCES)
	$(call sv_bench,tb_uopq,$(UOPQ_TB_DIR),$(UOPQ_TB_SOURCES))

test_uopq: $(UOPQ_TB_DIR)/Vtb_uopq
	$(UOPQ_TB_DIR)/Vtb_uopq $(SIM_FLAGS)
