// ard_cim_ddr5: DDR5 rules of the command integrity monitor, one instance per subchannel.
// Function: checks the subchannel's row-slot and column-slot command of every cycle against
// its own shadow state of every bank (ard_cim_ddr5_state, fed only from the commands it lets
// pass) and its own parity-protected copy of the timing registers (ard_cim_ddr5_tcopy);
// flags each violation with its rule and, with blocking on, turns the command into a deselect
// (valid low). Reports each cycle's violation, keeps sticky status bits, the first violation
// since the status was cleared, and saturating violation and block counters (ports; register
// addresses are not assigned yet). REFab, REFsb, MRR and NOP are recognised and pass the slot
// and mode-register rules only: their own rules are not built (doc/units/cim_ddr5.rst).
// Latency: i_row_cmd / i_col_cmd to o_row_cmd / o_col_cmd and the per-cycle report is
// combinational (verdict selects and a multiplexer in front of the DFI command stage's output
// register); a command's shadow state is seen by the checks of the next cycle. A timing write
// is used by the checks two cycles later. Status, record and counters are registered.
// Handshakes: none; o_fault_* are one-cycle pulses, o_st_* sticky levels cleared by i_st_clr.
module ard_cim_ddr5
  import ard_cim_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_cmd_pkg::*;
  import ard_ddr5_tim_pkg::*;
  import ard_cim_ddr5_pkg::*;
#(
  parameter ddr5_cfg_t CFG = CFG_SERVER_DDR5
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  // Settings
  input  logic                     i_check_en,      // flag violations
  input  logic                     i_block_en,      // turn a violating command into a deselect
  input  logic [CFG.NUM_RANKS-1:0] i_rank_en,       // populated ranks
  // Timing registers of the subchannel (write pulse: the set is taken into the copy)
  input  logic                     i_tim_wr_valid,
  input  d5_tim_cfg_t              i_tim_wr,
  // Diagnostic injection: invert parity bit i_inj_flip_idx of the timing copy
  input  logic                     i_inj_flip_valid,
  input  logic [4:0]               i_inj_flip_idx,
  // Commands of the subchannel (the scheduler's registered outputs)
  input  d5_row_cmd_t              i_row_cmd,
  input  d5_col_cmd_t              i_col_cmd,
  // Final commands to the DFI command stage (valid low: blocked, a deselect)
  output d5_row_cmd_t              o_row_cmd,
  output d5_col_cmd_t              o_col_cmd,
  // Per-cycle verdicts of both slots and the report of the earlier-phase violation
  output logic                     o_row_viol,
  output rule5_t                   o_row_rule,
  output logic                     o_col_viol,
  output rule5_t                   o_col_rule,
  output cim5_viol_t               o_viol,
  // Derived delays of the timing copy (the recovery's wait after PREab) and its parity error
  // (a level until the bad word is written again)
  output cim5_dly_t                o_dly,
  output logic                     o_par_err,
  // Status (sticky until i_st_clr), first-violation record, counters (saturating)
  input  logic                     i_st_clr,        // clears the status; re-arms the record
  output logic                     o_st_viol,       // a violation was flagged
  output logic                     o_st_blocked,    // a command was blocked
  output logic                     o_st_viol_ovf,   // a violation after the first
  output logic                     o_st_tim_par,    // timing-copy parity error
  output cim5_viol_t               o_first,         // first violation since the clear
  output logic [31:0]              o_viol_count,    // cycles with a violation
  output logic [31:0]              o_block_count,   // cycles with a blocked command
  // Fault and interrupt pulses
  output logic                     o_fault_viol,    // a violation (UE class)
  output logic                     o_fault_tim_par  // a timing-copy word turned bad (fatal)
);

  if (!ddr5_cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_cim_ddr5: unsupported configuration");
  end

  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned NB = NR * CFG.BANKS_PER_RANK;

  // ---------------------------------------------------------------------------------------------
  // Timing copy, checks, shadow state
  // ---------------------------------------------------------------------------------------------
  cim5_dly_t                              dly;
  logic                                   par_err;
  logic                                   par_new;
  bank5_st_t [NB-1:0]                     st_bank;
  bg5_st_t   [NR-1:0][CFG.NUM_BG-1:0]     st_bg;
  rank5_st_t [NR-1:0]                     st_rank;
  logic                                   ph0_busy;
  d5_row_cmd_t                            fin_row;
  d5_col_cmd_t                            fin_col;

  ard_cim_ddr5_tcopy u_tcopy (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wr_valid  (i_tim_wr_valid),
    .i_wr_tim    (i_tim_wr),
    .i_flip_valid(i_inj_flip_valid),
    .i_flip_idx  (i_inj_flip_idx),
    .o_dly       (dly),
    .o_par_err   (par_err),
    .o_par_new   (par_new)
  );

  ard_cim_ddr5_check #(
    .CFG(CFG)
  ) u_check (
    .i_check_en(i_check_en),
    .i_block_en(i_check_en && i_block_en),
    .i_rank_en (i_rank_en),
    .i_dly     (dly),
    .i_bank    (st_bank),
    .i_bg      (st_bg),
    .i_rank    (st_rank),
    .i_ph0_busy(ph0_busy),
    .i_row     (i_row_cmd),
    .i_col     (i_col_cmd),
    .o_row_viol(o_row_viol),
    .o_row_rule(o_row_rule),
    .o_col_viol(o_col_viol),
    .o_col_rule(o_col_rule),
    .o_row     (fin_row),
    .o_col     (fin_col)
  );

  ard_cim_ddr5_state #(
    .CFG(CFG)
  ) u_state (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_dly     (dly),
    .i_row     (fin_row),
    .i_col     (fin_col),
    .o_bank    (st_bank),
    .o_bg      (st_bg),
    .o_rank    (st_rank),
    .o_ph0_busy(ph0_busy)
  );

  assign o_row_cmd = fin_row;
  assign o_col_cmd = fin_col;
  assign o_dly     = dly;
  assign o_par_err = par_err;

  // ---------------------------------------------------------------------------------------------
  // Report of the cycle: the violation on the earlier phase of the two
  // ---------------------------------------------------------------------------------------------
  logic       any_viol;
  logic       any_block;
  logic       row_is_first;
  cim5_viol_t viol;

  always_comb begin
    any_viol     = o_row_viol || o_col_viol;
    any_block    = (i_row_cmd.valid && !fin_row.valid) || (i_col_cmd.valid && !fin_col.valid);
    row_is_first = o_row_viol && (!o_col_viol || (i_row_cmd.phase <= i_col_cmd.phase));
    viol         = '0;
    viol.valid   = any_viol;
    if (row_is_first) begin
      viol.cmd     = i_row_cmd.cmd;
      viol.rule    = o_row_rule;
      viol.rank    = i_row_cmd.rank;
      viol.bg      = i_row_cmd.bg;
      viol.ba      = i_row_cmd.ba;
      viol.phase   = i_row_cmd.phase;
      viol.blocked = !fin_row.valid;
    end else if (o_col_viol) begin
      viol.col     = 1'b1;
      viol.cmd     = i_col_cmd.cmd;
      viol.rule    = o_col_rule;
      viol.rank    = i_col_cmd.rank;
      viol.bg      = i_col_cmd.bg;
      viol.ba      = i_col_cmd.ba;
      viol.phase   = i_col_cmd.phase;
      viol.blocked = !fin_col.valid;
    end
  end

  assign o_viol = viol;

  // ---------------------------------------------------------------------------------------------
  // Status, first-violation record, counters
  // ---------------------------------------------------------------------------------------------
  logic       st_viol_r;
  logic       st_blocked_r;
  logic       st_ovf_r;
  logic       st_par_r;
  cim5_viol_t first_r;

  // A new event wins over a clear of the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_viol_r    <= 1'b0;
      st_blocked_r <= 1'b0;
      st_ovf_r     <= 1'b0;
      st_par_r     <= 1'b0;
    end else begin
      st_viol_r    <= (st_viol_r && !i_st_clr) || any_viol;
      st_blocked_r <= (st_blocked_r && !i_st_clr) || any_block;
      st_ovf_r     <= (st_ovf_r && !i_st_clr) || (any_viol && st_viol_r);
      st_par_r     <= (st_par_r && !i_st_clr) || par_err;
    end
  end

  // The record holds the first violation after the violation status was clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= '0;
    end else if (any_viol && !st_viol_r) begin
      first_r <= viol;
    end
  end

  logic [31:0] viol_cnt_r;
  logic [31:0] block_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      viol_cnt_r  <= '0;
      block_cnt_r <= '0;
    end else begin
      if (any_viol && (viol_cnt_r != '1)) begin
        viol_cnt_r <= viol_cnt_r + 32'd1;
      end
      if (any_block && (block_cnt_r != '1)) begin
        block_cnt_r <= block_cnt_r + 32'd1;
      end
    end
  end

  assign o_st_viol       = st_viol_r;
  assign o_st_blocked    = st_blocked_r;
  assign o_st_viol_ovf   = st_ovf_r;
  assign o_st_tim_par    = st_par_r;
  assign o_first         = first_r;
  assign o_viol_count    = viol_cnt_r;
  assign o_block_count   = block_cnt_r;
  assign o_fault_viol    = any_viol;
  assign o_fault_tim_par = par_new;

`ifndef SYNTHESIS
  // A blocked command was flagged, and only with checking and blocking on.
  a_block_only_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   any_block |-> (i_check_en && i_block_en));
  a_row_block_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_row_cmd.valid && !fin_row.valid) |-> o_row_viol);
  a_col_block_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_col_cmd.valid && !fin_col.valid) |-> o_col_viol);
  // A flagged violation names a rule, and a legal command names none.
  a_row_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_row_viol == (o_row_rule != RULE5_NONE));
  a_col_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_col_viol == (o_col_rule != RULE5_NONE));
  // With blocking on, the final commands of a cycle never share a phase and no final command
  // starts on a phase that the previous cycle's final command still holds.
  a_final_phases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_check_en && i_block_en && fin_row.valid && fin_col.valid) |->
                   (fin_row.phase != fin_col.phase));
  a_final_spill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_check_en && i_block_en && ph0_busy) |->
                   !((fin_row.valid && (fin_row.phase == '0)) ||
                     (fin_col.valid && (fin_col.phase == '0))));
  // Nothing is flagged with checking off.
  a_quiet_when_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_check_en |-> !any_viol);
`endif

endmodule
