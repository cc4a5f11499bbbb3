// ard_env_pkg: the top-level verification environment: virtual interface types, coverage,
// scoreboard, performance monitors (DDR4 DFI, DDR5 subchannels), register model and the
// environment class.
package ard_env_pkg;

  import ard_axi_agent_pkg::*;
  import ard_apb_agent_pkg::*;

  typedef virtual ard_axi_if ard_axi_vif_t;
  typedef virtual ard_apb_if ard_apb_vif_t;
  typedef virtual ard_tb_ctrl_if ard_ctrl_vif_t;
  typedef virtual ard_dfi_if #(
    .NUM_RANKS(ard_tb_cfg_pkg::TB_NUM_RANKS),
    .NUM_PINS (ard_tb_cfg_pkg::TB_NUM_PINS)
  ) ard_dfi_vif_t;
  typedef ard_dfi_agent_pkg::ard_ddr4_model#(
    .NUM_RANKS(ard_tb_cfg_pkg::TB_NUM_RANKS),
    .NUM_PINS (ard_tb_cfg_pkg::TB_NUM_PINS)
  ) ard_ddr4_model_t;
  // server-ddr5: one DFI channel interface per subchannel and the RDIMM model of both (declared
  // in every configuration; built at server-ddr5 only).
  typedef virtual ard_dfi5_if #(
    .NUM_RANKS(ard_tb_cfg_pkg::TB_NUM_RANKS),
    .NUM_PINS (ard_tb_cfg_pkg::TB_NUM_PINS)
  ) ard_dfi5_vif_t;
  typedef ard_dfi_agent_pkg::ard_ddr5_rdimm#(
    .NUM_RANKS(ard_tb_cfg_pkg::TB_NUM_RANKS),
    .NUM_PINS (ard_tb_cfg_pkg::TB_NUM_PINS)
  ) ard_ddr5_rdimm_t;
  typedef ard_dfi_agent_pkg::ard_ddr5_model#(
    .NUM_RANKS(ard_tb_cfg_pkg::TB_NUM_RANKS),
    .NUM_PINS (ard_tb_cfg_pkg::TB_NUM_PINS)
  ) ard_ddr5_model_t;

  `include "ard_cov.svh"
  `include "ard_sb_rec.svh"
  `include "ard_scoreboard.svh"
  `include "ard_dfi_cmd_rec.svh"
  `include "ard_perf_mon.svh"
  `include "ard_perf5_mon.svh"
  `include "ard_reg_model.svh"
  `include "ard_env.svh"

endpackage
