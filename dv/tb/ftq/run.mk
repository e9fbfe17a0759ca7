FTQ_TB_DIR := $(BUILD)/tb/ftq
FTQ_TB_SOURCES := $(RTL)/clw_pkg.sv $(RTL)/clw_ram_1r1w.sv $(wildcard $(RTL)/fakeregfile_*.sv) \
  $(RTL)/clw_ftq_bank_ram.sv $(RTL)/clw_ftq_entries.sv $(RTL)/clw_ftq.sv \
  $(RTL)/clw_ras.sv $(RTL)/clw_recover.sv \
  dv/checkers/clw_ftq_checker.sv dv/checkers/clw_ras_checker.sv \
  dv/tb/ftq/tb_ftq_block.sv dv/tb/ftq/tb_ftq.sv

.PHONY: test_ftq

$(FTQ_TB_DIR)/Vtb_ftq: $(FTQ_TB_SOURCES)
	$(call sv_bench,tb_ftq,$(FTQ_TB_DIR),$(FTQ_TB_SOURCES))

test_ftq: $(FTQ_TB_DIR)/Vtb_ftq
	$(FTQ_TB_DIR)/Vtb_ftq $(SIM_FLAGS)
