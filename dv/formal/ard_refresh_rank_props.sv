// ard_refresh_rank_props: refresh debt of one rank (ard_refresh_rank), bound into every instance.
// Function: the DDR4 pull-in limit of the mode in force (JEDEC DDR4 SDRAM standard, "Refresh
// Command" and "Fine Granularity Refresh Mode": 8 REFs of 1x, 16 of 2x, 32 of 4x beyond the
// regular one): no REF that counts in the debt is acknowledged with the debt at the limit, the
// REF of the 9 (17, 33) interval bound included; no REF is acknowledged while the ranks hold
// for the MR3 write, and none is held or raised in the cycle that applies a new mode (it would
// be counted in the old mode's terms after the conversion); a rank at the postponement limit
// of its mode (active, no other request taken, not in the hold) asks for an urgent REF in the
// next cycle; the debt stays within the register's range (-40..60). The pull-in floor of the
// debt across mode changes depends on the stagger leads of ard_refresh, which are free here;
// the upper DDR4 bound (9 intervals without REF) is the scheduler's: the rank asks for the urgent
// REF at the limit (above), and the debt rises past it only while that REF is not served.
// Each property is a clocked assertion of one expression, the form SymbiYosys
// proves (dv/formal/ard_refresh_rank.sby); values of the previous cycle are held in registers
// of this checker.
// Latency: none; the checker only observes.
module ard_refresh_rank_props
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_refresh_regs_pkg::*;
(
  input logic              i_clk,
  input logic              i_rst_n,
  input ref_cfg_t          i_cfg,
  input logic              i_rank_en,
  input logic              i_mode_hold,
  input logic              i_apply,
  input logic              i_hold,
  input logic              i_ack,
  input logic              o_req,
  input cmd_e              o_cmd,
  input logic              o_urgent,
  // state of the rank
  input logic              req_r,
  input cmd_e              cmd_r,
  input ref_pwr_e          pwr_r,
  input logic signed [6:0] debt_r,
  input logic        [2:0] extra_r,
  input logic signed [6:0] mode_max
);

  logic paid_ref;  // an acknowledged REF that counts in the debt

  assign paid_ref = i_ack && (cmd_r == CMD_REF) && (extra_r == '0);

  // Previous cycle: a rank at its mode's postponement limit that must ask for a REF now.
  logic past_ok_r;
  logic past_at_limit_r;

  always_ff @(posedge i_clk) begin
    past_ok_r       <= i_rst_n;
    past_at_limit_r <= i_rank_en && i_cfg.ref_en && (debt_r >= mode_max) &&
                       (pwr_r == PWR_ACTIVE) && !i_mode_hold && !i_apply && !(req_r && i_hold);
  end

  p_pull_limit :
  assert property (@(posedge i_clk) !i_rst_n || !paid_ref || (debt_r > -mode_max));
  p_debt_range :
  assert property (@(posedge i_clk) !i_rst_n || ((debt_r <= 7'sd60) && (debt_r >= -7'sd40)));
  p_hold_no_ref :
  assert property (@(posedge i_clk) !i_rst_n || !(i_mode_hold && i_ack && (cmd_r == CMD_REF)));
  p_apply_no_ref :
  assert property (@(posedge i_clk) !i_rst_n || !(i_apply && req_r && (cmd_r == CMD_REF)));
  p_urgent_at_limit :
  assert property (@(posedge i_clk)
                   !i_rst_n || !past_ok_r || !past_at_limit_r || !i_rank_en || !i_cfg.ref_en ||
                   (o_req && (o_cmd == CMD_REF) && o_urgent));

endmodule
