clw_pkg.sv
clw_decode_pkg.sv
clw_ram_1p.sv
clw_ram_1r1w.sv
fakeram7_64x28.sv
fakeram7_64x256.sv
fakeram7_128x64.sv
fakeram7_256x32.sv
fakeram7_256x34.sv
fakeram7_256x256.sv
fakeram7_2048x39.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
clw_itlb.sv
clw_icache_fill.sv
clw_icache_prefetch.sv
clw_icache.sv
clw_fold.sv
clw_hist_shift.sv
clw_ghist.sv
clw_npc.sv
clw_btb.sv
clw_tage_base.sv
clw_tage_table.sv
clw_tage_select.sv
clw_tage_update.sv
clw_tage.sv
clw_sc_table.sv
clw_sc.sv
clw_loop.sv
clw_init_sweep.sv
clw_ittage_table.sv
clw_ittage.sv
clw_bp.sv
clw_ftq_bank_ram.sv
clw_ftq_entries.sv
clw_ftq.sv
clw_ras.sv
clw_recover.sv
clw_uopq.sv
clw_rvc_expand.sv
clw_decoder.sv
clw_decode_buffer.sv
clw_predecode.sv
clw_decode.sv
clw_uopc_pkg.sv
clw_uopc_match.sv
clw_uopc_lookup.sv
clw_uopc_ahead.sv
clw_uopc_tag_bank.sv
clw_uopc_tags.sv
clw_uopc_fill.sv
clw_uopc_links.sv
clw_uopc_queue.sv
clw_uopc_row.sv
clw_uopc_write.sv
clw_uopc_hit.sv
clw_uopc.sv
clw_uopc_writer.sv
clw_ifu.sv
