// ard_dfi_agent_pkg: the DFI agent of the testbench: DDR4 timing configuration, write CRC
// reference, per-rank bank and timing checker and the DDR4 device model behind a DFI 1:4 PHY.
// Plain classes with constructors; the testbench top connects ard_dfi_if to the controller,
// builds an ard_ddr4_cfg, then an ard_ddr4_model on the interface, and forks its run() task.
package ard_dfi_agent_pkg;

  // Widest burst with write CRC: 10 beats of 72 pins.
  localparam int unsigned CRC_BURST_W = 10 * 72;

  // DDR4 commands as the device decodes them.
  typedef enum int {
    D4_DES,
    D4_NOP,
    D4_ACT,
    D4_PRE,
    D4_PREA,
    D4_RD,
    D4_RDA,
    D4_WR,
    D4_WRA,
    D4_REF,
    D4_MRS,
    D4_ZQCS,
    D4_ZQCL,
    D4_SRE,
    D4_SRX,
    D4_PDE,
    D4_PDX,
    D4_RFU
  } ddr4_cmd_e;

  // One applied CA error, as the device saw it (coverage and scoreboard records).
  typedef struct {
    longint      t;          // nCK of the command
    realtime     at;         // simulation time of its controller cycle
    int unsigned rank;       // first selected rank
    ddr4_cmd_e   sent;       // command the controller sent
    ddr4_cmd_e   seen;       // command the device decoded (D4_DES: not executed)
    bit [23:0]   clean;      // pins as sent
    bit [23:0]   mask;       // pins flipped
    int unsigned npins;
    bit          detected;   // caught by CA parity (ALERT_n pulse, command ignored)
    bit          ignored;    // inside the ALERT_n window of an earlier parity error
    bit          effect;     // the device acted differently from the command sent
  } ca_inj_rec_t;

  `include "agents/dfi/ard_ddr4_cfg.svh"
  `include "agents/dfi/ard_ddr4_crc.svh"
  `include "agents/dfi/ard_ddr4_rank.svh"
  `include "agents/dfi/ard_ddr4_bus.svh"
  `include "agents/dfi/ard_ddr4_model.svh"

endpackage
