+incdir+rtl/include
+incdir+rtl/common
rtl/common/macros/fakeram7_128x64.v
rtl/common/macros/fakeram7_2048x39.v
rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeram7_256x32.v
rtl/common/macros/fakeram7_256x34.v
rtl/common/macros/fakeram7_64x21.v
rtl/common/macros/fakeram7_64x25.v
rtl/common/macros/fakeram7_64x28.v
rtl/common/macros/fakeram_256x128.v
rtl/common/macros/fakeram_256x64.v
rtl/common/macros/fakeram_32x46.v
rtl/common/macros/fakeram_512x8.v
rtl/common/macros/fakeram_64x20.v
rtl/common/macros/fakeram_64x22.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/pk_fifo.v
rtl/common/pk_hs_dst.v
rtl/common/pk_hs_src.v
rtl/common/pk_ram_1p.v
rtl/common/pk_ram_1r1w.v
rtl/common/pk_ram_tile_1p.v
rtl/common/pk_ram_tile_1r1w.v
rtl/common/pk_ram_tile_1r1w_mask.v
rtl/common/pk_rmw.v
rtl/common/pk_sync_bit.v
rtl/units/pk_brx.v
rtl/units/pk_brx_queue.v
rtl/units/pk_csr.v
rtl/units/pk_csr_axil.v
rtl/units/pk_csr_bank.v
rtl/units/pk_csr_check.v
rtl/units/pk_csr_check_budget.v
rtl/units/pk_csr_check_pin.v
rtl/units/pk_csr_check_profile.v
rtl/units/pk_csr_check_table.v
rtl/units/pk_csr_config.v
rtl/units/pk_csr_event.v
rtl/units/pk_csr_table.v
rtl/units/pk_ctx.v
rtl/units/pk_ctx_arb.v
rtl/units/pk_dba.v
rtl/units/pk_dba_div.v
rtl/units/pk_dba_pass.v
rtl/units/pk_dba_pin.v
rtl/units/pk_dba_sweep.v
rtl/units/pk_dba_take.v
rtl/units/pk_map.v
rtl/units/pk_map_crc.v
rtl/units/pk_notice.v
rtl/units/pk_mon.v
rtl/units/pk_mon_list.v
rtl/units/pk_mon_op.v
rtl/units/pk_mon_queue.v
rtl/units/pk_notice_off.v
rtl/units/pk_plan.v
rtl/units/pk_plan_desc.v
rtl/units/pk_plan_obs.v
rtl/units/pk_range.v
rtl/units/pk_range_place.v
rtl/units/pk_range_upd.v
rtl/units/pk_range_win.v
rtl/units/pk_rpt.v
rtl/units/pk_stat.v
rtl/units/pk_stat_gnt.v
rtl/units/pk_stat_rx.v
rtl/units/pk_tbase.v
rtl/pk_top.v
