// ard_test_pkg: the top-level tests, one class per file, and create_test(), which maps the
// +TEST name to its class.
package ard_test_pkg;

  import ard_axi_agent_pkg::*;
  import ard_apb_agent_pkg::*;
  import ard_env_pkg::*;

  `include "ard_test_base.svh"
  `include "ard_test_smoke.svh"
  `include "ard_test_regs.svh"
  `include "ard_test_regs_ddr5.svh"
  `include "ard_test_rand_mix.svh"
  `include "ard_test_clocks.svh"
  `include "ard_test_bursts.svh"
  `include "ard_test_decerr.svh"
  `include "ard_test_excl.svh"
  `include "ard_test_sec.svh"
  `include "ard_test_backpressure.svh"
  `include "ard_test_reset.svh"
  `include "ard_test_ecc_base.svh"
  `include "ard_test_rd_fault.svh"
  `include "ard_test_wr_fault.svh"
  `include "ard_test_wr_crc.svh"
  `include "ard_test_par_err.svh"
  `include "ard_test_gear_down.svh"
  `include "ard_test_rand_timing.svh"
  `include "ard_test_qos.svh"
  `include "ard_test_rank_mix.svh"
  `include "ard_test_perf_base.svh"
  `include "ard_test_perf_seq.svh"
  `include "ard_test_perf_rw_crc.svh"
  `include "ard_test_perf_rand2r.svh"
  `include "ard_test_perf_starve.svh"
  `include "ard_test_perf_idle_lat.svh"
  `include "ard_test_cim_recovery.svh"
  `include "ard_test_init.svh"
  `include "ard_test_init_rcw.svh"
  `include "ard_test_seq_base.svh"
  `include "ard_test_seq_mrs.svh"
  `include "ard_test_seq_mpr_cim.svh"
  `include "ard_test_seq_mpr_alert.svh"
  `include "ard_test_seq_upd.svh"
  `include "ard_test_seq_init_reset.svh"
  `include "ard_test_wdog_tmo.svh"
  `include "ard_test_wdog_init.svh"
  `include "ard_test_wdog_port.svh"
  `include "ard_test_wdog_refresh.svh"
  `include "ard_test_wdog_progress.svh"
  `include "ard_test_fault_rdvalid.svh"
  `include "ard_test_fault_selftest.svh"
  `include "ard_test_refresh.svh"
  `include "ard_ref_obs.svh"
  `include "ard_test_refresh_fgr.svh"
  `include "ard_test_refresh_pwr.svh"
  `include "ard_test_refresh_sr_rmw.svh"
  `include "ard_test_refresh_mode.svh"
  `include "ard_test_refresh_limit.svh"
  `include "ard_test_scrub.svh"
  `include "ard_test_ecc_mark.svh"
  `include "ard_test_ecc_ca_rd.svh"
  `include "ard_test_ecc_ca_wr.svh"
  `include "ard_test_ecc_poison.svh"
  `include "ard_test_ecc_mark_race.svh"
  `include "ard_test_scrub_init.svh"
  `include "ard_test_ca_base.svh"
  `include "ard_test_ca_err.svh"
  `include "ard_test_wr_crc_err.svh"
  `include "ard_test_alert_crc_retry.svh"
  `include "ard_test_cim_block_dep.svh"
  `include "ard_test_cim_replay_sched.svh"
  `include "ard_test_cim_pwr_block.svh"
  `include "ard_test_cim_lp_block.svh"
  `include "ard_test_cim_phase_move.svh"
  `include "ard_elog_sb.svh"
  `include "ard_test_scrub_base.svh"
  `include "ard_test_scrub_patrol.svh"
  `include "ard_test_scrub_mark.svh"
  `include "ard_test_ecc_margin.svh"
  `include "ard_test_scrub_demand.svh"
  `include "ard_test_scrub_race.svh"
  `include "ard_test_scrub_init_pw.svh"
  `include "ard_test_scrub_elog.svh"
  `include "ard_test_scrub_inj.svh"
  `include "ard_test_perf_cnt.svh"
  `include "ard_test_alert_faults.svh"
  `include "ard_test_lp_base.svh"
  `include "ard_test_lp.svh"
  `include "ard_test_lp_tmo.svh"
  `include "ard_test_quiesce.svh"
  `include "ard_test_quiesce_tmo.svh"
  `include "ard_test_sw_driver.svh"
  `include "ard_test_quiesce_scrub.svh"
  `include "ard_test_seq_upd_lp.svh"
  `include "ard_test_lp_ack_race.svh"
  `include "ard_test_quiesce_idle.svh"
  `include "ard_test_quiesce_skew.svh"
  `include "ard_test_seq_fields.svh"
  `include "ard_test_seq_ctrlupd_race.svh"
  `include "ard_test_alert_fatal.svh"
  `include "ard_test_wdog_port_time.svh"
  `include "ard_test_wr_crc_single.svh"
  `include "ard_test_init_tmod.svh"
  `include "ard_test_war_hazard.svh"
  `include "ard_test_rsv_change.svh"
  `include "ard_test_wr_recovery.svh"
  `include "ard_test_failsafe_base.svh"
  `include "ard_test_failsafe_wdog_port.svh"
  `include "ard_test_failsafe_wdog_progress.svh"
  `include "ard_test_failsafe_wdog_refresh.svh"
  `include "ard_test_failsafe_tmo_phyupd.svh"
  `include "ard_test_failsafe_tmo_ctrlupd.svh"
  `include "ard_test_failsafe_alert_tmo.svh"
  `include "ard_test_failsafe_alert_limit.svh"
  `include "ard_test_failsafe_tcopy.svh"
  `include "ard_test_ref_replay_base.svh"
  `include "ard_test_ref_replay_cim.svh"
  `include "ard_test_ref_replay_srx.svh"
  `include "ard_test_ref_replay_mode.svh"
  `include "ard_mr3_obs.svh"
  `include "ard_test_ref_hold_alert.svh"
  `include "ard_test_ref_mode_swref.svh"
  `include "ard_test_cim_tim_sat.svh"
  `include "ard_test_cim_tcopy_strb.svh"
  `include "ard_test_ddr5_base.svh"
  `include "ard_test_ddr5_rand_mix.svh"
  `include "ard_test_ddr5_dev_fault.svh"
  `include "ard_test_ddr5_addr_half.svh"
  `include "ard_test_ddr5_swap.svh"
  `include "ard_test_ddr5_perf_base.svh"
  `include "ard_test_ddr5_perf_lat_mon.svh"
  `include "ard_test_ddr5_perf_seq.svh"
  `include "ard_test_ddr5_perf_rand2r.svh"
  `include "ard_test_ddr5_perf_rw.svh"
  `include "ard_test_ddr5_perf_idle_lat.svh"
  `include "ard_starve5_mon.svh"
  `include "ard_test_ddr5_perf_starve.svh"
  `include "ard_test_ddr5_rd_order.svh"
  `include "ard_test_tim_sat.svh"
  `include "ard_test_sched_rsv.svh"
  `include "ard_test_ddr5_inj_half.svh"
  `include "ard_test_ddr5_tim_sat.svh"

  function automatic ard_test_base create_test(string name, ard_env env, int unsigned seed);
    case (name)
      "smoke": begin
        ard_test_smoke t = new(env, name, seed);
        return t;
      end
      "regs": begin
        ard_test_regs t = new(env, name, seed);
        return t;
      end
      "regs_ddr5": begin
        ard_test_regs_ddr5 t = new(env, name, seed);
        return t;
      end
      "rand_mix": begin
        ard_test_rand_mix t = new(env, name, seed);
        return t;
      end
      "ddr5_rand_mix": begin
        ard_test_ddr5_rand_mix t = new(env, name, seed);
        return t;
      end
      "ddr5_dev_fault": begin
        ard_test_ddr5_dev_fault t = new(env, name, seed);
        return t;
      end
      "ddr5_addr_half": begin
        ard_test_ddr5_addr_half t = new(env, name, seed);
        return t;
      end
      "ddr5_swap": begin
        ard_test_ddr5_swap t = new(env, name, seed);
        return t;
      end
      "ddr5_perf_seq": begin
        ard_test_ddr5_perf_seq t = new(env, name, seed);
        return t;
      end
      "ddr5_perf_rand2r": begin
        ard_test_ddr5_perf_rand2r t = new(env, name, seed);
        return t;
      end
      "ddr5_perf_rw": begin
        ard_test_ddr5_perf_rw t = new(env, name, seed);
        return t;
      end
      "ddr5_perf_idle_lat": begin
        ard_test_ddr5_perf_idle_lat t = new(env, name, seed);
        return t;
      end
      "ddr5_perf_starve": begin
        ard_test_ddr5_perf_starve t = new(env, name, seed);
        return t;
      end
      "ddr5_rd_order": begin
        ard_test_ddr5_rd_order t = new(env, name, seed);
        return t;
      end
      "clocks": begin
        ard_test_clocks t = new(env, name, seed);
        return t;
      end
      "bursts": begin
        ard_test_bursts t = new(env, name, seed);
        return t;
      end
      "decerr": begin
        ard_test_decerr t = new(env, name, seed);
        return t;
      end
      "backpressure": begin
        ard_test_backpressure t = new(env, name, seed);
        return t;
      end
      "reset": begin
        ard_test_reset t = new(env, name, seed);
        return t;
      end
      "rd_fault": begin
        ard_test_rd_fault t = new(env, name, seed);
        return t;
      end
      "wr_fault": begin
        ard_test_wr_fault t = new(env, name, seed);
        return t;
      end
      "wr_crc": begin
        ard_test_wr_crc t = new(env, name, seed);
        return t;
      end
      "par_err": begin
        ard_test_par_err t = new(env, name, seed);
        return t;
      end
      "gear_down": begin
        ard_test_gear_down t = new(env, name, seed);
        return t;
      end
      "rand_timing": begin
        ard_test_rand_timing t = new(env, name, seed);
        return t;
      end
      "qos": begin
        ard_test_qos t = new(env, name, seed);
        return t;
      end
      "rank_mix": begin
        ard_test_rank_mix t = new(env, name, seed);
        return t;
      end
      "cim_recovery": begin
        ard_test_cim_recovery t = new(env, name, seed);
        return t;
      end
      "perf_seq": begin
        ard_test_perf_seq t = new(env, name, seed);
        return t;
      end
      "perf_rw_crc": begin
        ard_test_perf_rw_crc t = new(env, name, seed);
        return t;
      end
      "perf_rand2r": begin
        ard_test_perf_rand2r t = new(env, name, seed);
        return t;
      end
      "perf_starve": begin
        ard_test_perf_starve t = new(env, name, seed);
        return t;
      end
      "perf_idle_lat": begin
        ard_test_perf_idle_lat t = new(env, name, seed);
        return t;
      end
      "init": begin
        ard_test_init t = new(env, name, seed);
        return t;
      end
      "refresh": begin
        ard_test_refresh t = new(env, name, seed);
        return t;
      end
      "refresh_fgr": begin
        ard_test_refresh_fgr t = new(env, name, seed);
        return t;
      end
      "refresh_limit": begin
        ard_test_refresh_limit t = new(env, name, seed);
        return t;
      end
      "refresh_mode": begin
        ard_test_refresh_mode t = new(env, name, seed);
        return t;
      end
      "refresh_pwr": begin
        ard_test_refresh_pwr t = new(env, name, seed);
        return t;
      end
      "refresh_sr_rmw": begin
        ard_test_refresh_sr_rmw t = new(env, name, seed);
        return t;
      end
      "scrub": begin
        ard_test_scrub t = new(env, name, seed);
        return t;
      end
      "ecc_mark": begin
        ard_test_ecc_mark t = new(env, name, seed);
        return t;
      end
      "ecc_ca_rd": begin
        ard_test_ecc_ca_rd t = new(env, name, seed);
        return t;
      end
      "ecc_ca_wr": begin
        ard_test_ecc_ca_wr t = new(env, name, seed);
        return t;
      end
      "ecc_poison": begin
        ard_test_ecc_poison t = new(env, name, seed);
        return t;
      end
      "ecc_mark_race": begin
        ard_test_ecc_mark_race t = new(env, name, seed);
        return t;
      end
      "ecc_margin": begin
        ard_test_ecc_margin t = new(env, name, seed);
        return t;
      end
      "scrub_init": begin
        ard_test_scrub_init t = new(env, name, seed);
        return t;
      end
      "ca_err": begin
        ard_test_ca_err t = new(env, name, seed);
        return t;
      end
      "wr_crc_err": begin
        ard_test_wr_crc_err t = new(env, name, seed);
        return t;
      end
      "alert_crc_retry": begin
        ard_test_alert_crc_retry t = new(env, name, seed);
        return t;
      end
      "cim_block_dep": begin
        ard_test_cim_block_dep t = new(env, name, seed);
        return t;
      end
      "cim_replay_sched": begin
        ard_test_cim_replay_sched t = new(env, name, seed);
        return t;
      end
      "cim_pwr_block": begin
        ard_test_cim_pwr_block t = new(env, name, seed);
        return t;
      end
      "cim_lp_block": begin
        ard_test_cim_lp_block t = new(env, name, seed);
        return t;
      end
      "cim_phase_move": begin
        ard_test_cim_phase_move t = new(env, name, seed);
        return t;
      end
      "lp": begin
        ard_test_lp t = new(env, name, seed);
        return t;
      end
      "lp_tmo": begin
        ard_test_lp_tmo t = new(env, name, seed);
        return t;
      end
      "quiesce": begin
        ard_test_quiesce t = new(env, name, seed);
        return t;
      end
      "quiesce_tmo": begin
        ard_test_quiesce_tmo t = new(env, name, seed);
        return t;
      end
      "quiesce_scrub": begin
        ard_test_quiesce_scrub t = new(env, name, seed);
        return t;
      end
      "seq_upd_lp": begin
        ard_test_seq_upd_lp t = new(env, name, seed);
        return t;
      end
      "lp_ack_race": begin
        ard_test_lp_ack_race t = new(env, name, seed);
        return t;
      end
      "quiesce_idle": begin
        ard_test_quiesce_idle t = new(env, name, seed);
        return t;
      end
      "quiesce_skew": begin
        ard_test_quiesce_skew t = new(env, name, seed);
        return t;
      end
      "seq_fields": begin
        ard_test_seq_fields t = new(env, name, seed);
        return t;
      end
      "seq_ctrlupd_race": begin
        ard_test_seq_ctrlupd_race t = new(env, name, seed);
        return t;
      end
      "scrub_patrol": begin
        ard_test_scrub_patrol t = new(env, name, seed);
        return t;
      end
      "scrub_mark": begin
        ard_test_scrub_mark t = new(env, name, seed);
        return t;
      end
      "scrub_demand": begin
        ard_test_scrub_demand t = new(env, name, seed);
        return t;
      end
      "scrub_race": begin
        ard_test_scrub_race t = new(env, name, seed);
        return t;
      end
      "scrub_init_pw": begin
        ard_test_scrub_init_pw t = new(env, name, seed);
        return t;
      end
      "scrub_elog": begin
        ard_test_scrub_elog t = new(env, name, seed);
        return t;
      end
      "scrub_inj": begin
        ard_test_scrub_inj t = new(env, name, seed);
        return t;
      end
      "perf_cnt": begin
        ard_test_perf_cnt t = new(env, name, seed);
        return t;
      end
      "alert_faults": begin
        ard_test_alert_faults t = new(env, name, seed);
        return t;
      end
      "seq_mrs": begin
        ard_test_seq_mrs t = new(env, name, seed);
        return t;
      end
      "init_rcw": begin
        ard_test_init_rcw t = new(env, name, seed);
        return t;
      end
      "seq_mpr_cim": begin
        ard_test_seq_mpr_cim t = new(env, name, seed);
        return t;
      end
      "seq_mpr_alert": begin
        ard_test_seq_mpr_alert t = new(env, name, seed);
        return t;
      end
      "seq_upd": begin
        ard_test_seq_upd t = new(env, name, seed);
        return t;
      end
      "seq_init_reset": begin
        ard_test_seq_init_reset t = new(env, name, seed);
        return t;
      end
      "wdog_tmo": begin
        ard_test_wdog_tmo t = new(env, name, seed);
        return t;
      end
      "wdog_init": begin
        ard_test_wdog_init t = new(env, name, seed);
        return t;
      end
      "wdog_port": begin
        ard_test_wdog_port t = new(env, name, seed);
        return t;
      end
      "wdog_refresh": begin
        ard_test_wdog_refresh t = new(env, name, seed);
        return t;
      end
      "wdog_progress": begin
        ard_test_wdog_progress t = new(env, name, seed);
        return t;
      end
      "fault_rdvalid": begin
        ard_test_fault_rdvalid t = new(env, name, seed);
        return t;
      end
      "fault_selftest": begin
        ard_test_fault_selftest t = new(env, name, seed);
        return t;
      end
      "sw_driver": begin
        ard_test_sw_driver t = new(env, name, seed);
        return t;
      end
      "alert_fatal": begin
        ard_test_alert_fatal t = new(env, name, seed);
        return t;
      end
      "wdog_port_time": begin
        ard_test_wdog_port_time t = new(env, name, seed);
        return t;
      end
      "wr_crc_single": begin
        ard_test_wr_crc_single t = new(env, name, seed);
        return t;
      end
      "init_tmod": begin
        ard_test_init_tmod t = new(env, name, seed);
        return t;
      end
      "war_hazard": begin
        ard_test_war_hazard t = new(env, name, seed);
        return t;
      end
      "rsv_change": begin
        ard_test_rsv_change t = new(env, name, seed);
        return t;
      end
      "wr_recovery": begin
        ard_test_wr_recovery t = new(env, name, seed);
        return t;
      end
      "failsafe_wdog_port": begin
        ard_test_failsafe_wdog_port t = new(env, name, seed);
        return t;
      end
      "failsafe_wdog_progress": begin
        ard_test_failsafe_wdog_progress t = new(env, name, seed);
        return t;
      end
      "failsafe_wdog_refresh": begin
        ard_test_failsafe_wdog_refresh t = new(env, name, seed);
        return t;
      end
      "failsafe_tmo_phyupd": begin
        ard_test_failsafe_tmo_phyupd t = new(env, name, seed);
        return t;
      end
      "failsafe_tmo_ctrlupd": begin
        ard_test_failsafe_tmo_ctrlupd t = new(env, name, seed);
        return t;
      end
      "failsafe_alert_tmo": begin
        ard_test_failsafe_alert_tmo t = new(env, name, seed);
        return t;
      end
      "failsafe_alert_limit": begin
        ard_test_failsafe_alert_limit t = new(env, name, seed);
        return t;
      end
      "failsafe_tcopy": begin
        ard_test_failsafe_tcopy t = new(env, name, seed);
        return t;
      end
      "ref_replay_cim": begin
        ard_test_ref_replay_cim t = new(env, name, seed);
        return t;
      end
      "ref_replay_srx": begin
        ard_test_ref_replay_srx t = new(env, name, seed);
        return t;
      end
      "ref_replay_mode": begin
        ard_test_ref_replay_mode t = new(env, name, seed);
        return t;
      end
      "ref_hold_alert": begin
        ard_test_ref_hold_alert t = new(env, name, seed);
        return t;
      end
      "ref_mode_swref": begin
        ard_test_ref_mode_swref t = new(env, name, seed);
        return t;
      end
      "cim_tim_sat": begin
        ard_test_cim_tim_sat t = new(env, name, seed);
        return t;
      end
      "cim_tcopy_strb": begin
        ard_test_cim_tcopy_strb t = new(env, name, seed);
        return t;
      end
      "excl": begin
        ard_test_excl t = new(env, name, seed);
        return t;
      end
      "sec": begin
        ard_test_sec t = new(env, name, seed);
        return t;
      end
      "tim_sat": begin
        ard_test_tim_sat t = new(env, name, seed);
        return t;
      end
      "sched_rsv": begin
        ard_test_sched_rsv t = new(env, name, seed);
        return t;
      end
      "ddr5_inj_half": begin
        ard_test_ddr5_inj_half t = new(env, name, seed);
        return t;
      end
      "ddr5_tim_sat": begin
        ard_test_ddr5_tim_sat t = new(env, name, seed);
        return t;
      end
      default: return null;
    endcase
  endfunction

endpackage
