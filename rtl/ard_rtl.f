// Arbor-DDRC RTL file list, shared by every configuration (paths relative to the repository).
rtl/pkg/ard_pkg.sv
rtl/pkg/ard_ecc_pkg.sv
rtl/pkg/ard_ddr5_cmd_pkg.sv
rtl/pkg/ard_ddr5_pkg.sv
rtl/pkg/ard_ddr5_tim_pkg.sv
rtl/pkg/ard_csr_pkg.sv
rtl/cim/ard_cim_regs_pkg.sv
rtl/refresh/ard_refresh_regs_pkg.sv
rtl/scrub/ard_scrub_regs_pkg.sv
rtl/safety/ard_safety_regs_pkg.sv
rtl/port/ard_port_regs_pkg.sv
rtl/pkg/ard_regs_map_pkg.sv
rtl/pkg/ard_dfi_pkg.sv
rtl/cim/ard_cim_pkg.sv
rtl/common/ard_sync.sv
rtl/common/ard_rst_sync.sv
rtl/common/ard_async_fifo.sv
rtl/common/ard_sync_fifo.sv
rtl/common/ard_bundle_cdc.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/ard_ram_1rw.sv
rtl/common/ard_ram_1r1w.sv
rtl/common/ard_clk_gate.sv
rtl/common/ard_age_matrix.sv
rtl/common/ard_age_pick.sv
rtl/common/ard_rr_arb.sv
rtl/common/ard_secded_enc.sv
rtl/common/ard_secded_dec.sv
rtl/common/ard_ffs.sv
rtl/regs/ard_apb_slave.sv
rtl/regs/ard_regfile.sv
rtl/regs/ard_perf_counters.sv
rtl/regs/ard_regs.sv
rtl/port/ard_port_pkg.sv
rtl/port/ard_port_amap.sv
rtl/port/ard_port_map.sv
rtl/port/ard_port_sec.sv
rtl/port/ard_port_regs.sv
rtl/port/ard_port_freelist.sv
rtl/port/ard_port_rd.sv
rtl/port/ard_port_rob.sv
rtl/port/ard_port_wr.sv
rtl/port/ard_port_retire.sv
rtl/port/ard_port_wdog.sv
rtl/port/ard_port_quiesce.sv
rtl/port/ard_port.sv
rtl/arb/ard_arb_cam.sv
rtl/arb/ard_arb_grant.sv
rtl/arb/ard_arb_fwd.sv
rtl/arb/ard_arb_excl.sv
rtl/arb/ard_arb_opcred.sv
rtl/arb/ard_arb.sv
rtl/queue/ard_queue_bank.sv
rtl/queue/ard_queue_rowtag.sv
rtl/queue/ard_rdq.sv
rtl/queue/ard_wrq.sv
rtl/sched/ard_sched_pkg.sv
rtl/sched/ard_sched_bank.sv
rtl/sched/ard_sched_bsum.sv
rtl/sched/ard_sched_elig.sv
rtl/sched/ard_sched_cand.sv
rtl/sched/ard_sched_pick.sv
rtl/sched/ard_sched_mnt.sv
rtl/sched/ard_sched_adm.sv
rtl/sched/ard_sched_rfw.sv
rtl/sched/ard_sched_out.sv
rtl/sched/ard_sched.sv
rtl/sched/ard_cmd_path_syn.sv
rtl/sched/ard_dfi_cmd_win.sv
rtl/sched/ard_dfi_cmd_dly.sv
rtl/sched/ard_dfi_cmd.sv
rtl/timing/ard_timing_pkg.sv
rtl/timing/ard_timing_cnt.sv
rtl/timing/ard_timing_cfg.sv
rtl/timing/ard_timing_rank.sv
rtl/timing/ard_timing.sv
rtl/refresh/ard_refresh_rank.sv
rtl/refresh/ard_refresh_lp.sv
rtl/refresh/ard_refresh_quiesce.sv
rtl/refresh/ard_refresh_regs.sv
rtl/refresh/ard_refresh.sv
rtl/ecc/ard_ecc_enc.sv
rtl/ecc/ard_ecc_syn.sv
rtl/ecc/ard_ecc_dec_bm.sv
rtl/ecc/ard_ecc_dec_chien.sv
rtl/ecc/ard_ecc_dec_fo.sv
rtl/ecc/ard_ecc_dec.sv
rtl/wrpath/ard_wrpath_row_enc.sv
rtl/wrpath/ard_wrpath_row_dec.sv
rtl/wrpath/ard_wrpath_crc.sv
rtl/wrpath/ard_wrpath_wdata.sv
rtl/wrpath/ard_wrpath_fwd.sv
rtl/wrpath/ard_wrpath.sv
rtl/rdret/ard_rdret_hold.sv
rtl/rdret/ard_rdret_dec.sv
rtl/rdret/ard_rdret_ddr5.sv
rtl/rdret/ard_rdret_rden_ddr5.sv
rtl/rdret/ard_rdret.sv
rtl/cim/ard_cim_cnt.sv
rtl/cim/ard_cim_tcopy.sv
rtl/cim/ard_cim_state_bank.sv
rtl/cim/ard_cim_state_rank.sv
rtl/cim/ard_cim_state.sv
rtl/cim/ard_cim_check.sv
rtl/cim/ard_cim_inj.sv
rtl/cim/ard_cim_hist.sv
rtl/cim/ard_cim_rec.sv
rtl/cim/ard_cim.sv
rtl/safety/ard_dfi_seq_upd.sv
rtl/safety/ard_dfi_seq_mpr.sv
rtl/safety/ard_dfi_seq_regs.sv
rtl/safety/ard_dfi_seq_list.sv
rtl/safety/ard_dfi_seq_mnt.sv
rtl/safety/ard_dfi_seq.sv
rtl/safety/ard_safety_tmo.sv
rtl/safety/ard_safety_failsafe.sv
rtl/safety/ard_safety.sv
rtl/scrub/ard_errlog_dev.sv
rtl/scrub/ard_errlog.sv
rtl/scrub/ard_scrub_walk.sv
rtl/scrub/ard_scrub_wb.sv
rtl/scrub/ard_scrub_rate.sv
rtl/scrub/ard_scrub.sv
rtl/top/ard_channel.sv
rtl/top/ard_ddrc.sv
rtl/port/ard_port_amap_ddr5.sv
rtl/ecc/ard_ecc_enc_ddr5.sv
rtl/ecc/ard_ecc_syn_ddr5.sv
rtl/ecc/ard_ecc_dec_ddr5.sv
rtl/timing/ard_timing_ddr5_pkg.sv
rtl/timing/ard_timing_ddr5_cfg.sv
rtl/timing/ard_timing_ddr5_rank.sv
rtl/timing/ard_timing_ddr5.sv
rtl/sched/ard_dfi_cmd_ddr5.sv
rtl/cim/ard_cim_ddr5_pkg.sv
rtl/cim/ard_cim_ddr5_tcopy.sv
rtl/cim/ard_cim_ddr5_state.sv
rtl/cim/ard_cim_ddr5_check.sv
rtl/cim/ard_cim_ddr5.sv
rtl/cim/ard_cim_ddr5_wrap.sv
rtl/cim/ard_cim_rules.sv
rtl/wrpath/ard_wrpath_wdata_ddr5.sv
rtl/rdret/ard_rdret_cap_ddr5.sv
rtl/rdret/ard_rdret_dec_ddr5.sv
rtl/top/ard_channel_ddr5_tim.sv
rtl/top/ard_channel_ddr5_dfi.sv
