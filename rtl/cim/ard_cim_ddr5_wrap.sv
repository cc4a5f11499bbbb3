// ard_cim_ddr5_wrap: the DDR5 rules of ard_cim on the controller's generic commands (one
// subchannel of server-ddr5).
// Function: converts the row and column command of the cycle (row_cmd_t / col_cmd_t, bank named
// by the global bank index) into their DDR5 form (d5_row_of / d5_col_of), checks them with
// ard_cim_ddr5 and gives the final commands back in the generic form, valid cleared for a
// blocked one; a command with no DDR5 form (ZQCS, ZQCL, PDE, PDX, SRE, SRX, a column code in the
// row slot, a row code in the column slot) never reaches the bus and, with checking on, is
// flagged as RULE5_CMD_CODE and counts as blocked. The DDR5 timing copy is taken from
// i_cfg.d5_tim at every register write to the DDR5 timing registers. Beside it, a copy of the
// three register values that the recovery reads (DFI write latency, populated ranks, write
// retire delay), one parity bit each, taken from i_cfg at a write to their register. Forms the
// cycle's violation record in the register layout (doc/units/cim.rst, "DDR5") and the
// recovery's wait after its last PREA (tRP of the copy, in cycles).
// Latency: commands, verdicts and record are combinational (conversion, checks, select); a
// timing write is used by the checks two cycles later; the copies' parity status and the wait
// are registered.
// Handshakes: none; o_par_new is a pulse.
module ard_cim_ddr5_wrap
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_regs_map_pkg::*;
  import ard_cim_regs_pkg::*;
  import ard_cim_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_cmd_pkg::*;
  import ard_ddr5_tim_pkg::*;
  import ard_cim_ddr5_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_DDR5_CTRL
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  // Register write stream (address only) and the register file's values
  input  logic                   i_reg_wr_valid,
  input  reg_addr_t              i_reg_wr_addr,
  // verilator lint_off UNUSEDSIGNAL
  // (the DDR5 timing set and the three values of the recovery are read)
  input  csr_cfg_t               i_cfg,
  // verilator lint_on UNUSEDSIGNAL
  // Settings
  input  logic                   i_check_en,
  input  logic                   i_block_en,     // with i_check_en
  // Diagnostic injection: invert parity bit i_flip_idx of the copies
  input  logic                   i_flip_valid,
  input  logic [5:0]             i_flip_idx,
  // Commands after the injection, and the final commands (valid low: blocked)
  input  row_cmd_t               i_row,
  input  col_cmd_t               i_col,
  output row_cmd_t               o_row,
  output col_cmd_t               o_col,
  // Verdicts and the record of the cycle (the violation on the earlier phase)
  output logic                   o_row_viol,
  output logic                   o_col_viol,
  output reg_data_t              o_vinfo,
  output line_addr_t             o_vaddr,
  // Timing-copy parity: level and new-error pulse
  output logic                   o_par_err,
  output logic                   o_par_new,
  // Values of the recovery
  output logic [TIM_W-1:0]       o_tphy_wrlat,
  output logic [11:0]            o_retire_dly,
  output logic [MAX_RANKS-1:0]   o_rank_en,
  output logic [7:0]             o_prea_wait
);

  if (!cfg_ok(CFG) || (CFG.PROTO != PROTO_DDR5)) begin : g_cfg_check
    $error("ard_cim_ddr5_wrap: not a DDR5 configuration");
  end

  localparam ddr5_cfg_t CFG5 = ddr5_cfg_of(CFG);
  localparam int unsigned NR = CFG.NUM_RANKS;
  // Parity words of ard_cim_ddr5's timing copy (flip indices 0 to N_TCOPY - 1); the NCW
  // words of the recovery's values follow (write latency, ranks, retire delay).
  localparam int unsigned N_TCOPY = ($bits(d5_tim_cfg_t) - 2) / D5_TIM_W + 1;
  localparam int unsigned NCW = 3;

  if (N_TCOPY + NCW > 64) begin : g_flip_check
    $error("ard_cim_ddr5_wrap: the parity flip index (6 bits) cannot name every word");
  end

  // ---------------------------------------------------------------------------------------------
  // Conversion and the DDR5 rules
  // ---------------------------------------------------------------------------------------------
  d5_row_cmd_t d5_row;
  d5_col_cmd_t d5_col;
  // verilator lint_off UNUSEDSIGNAL
  // (the final DDR5 commands give their valid to the generic ones; the recovery reads tRP of
  // the derived delays)
  d5_row_cmd_t d5_fin_row;
  d5_col_cmd_t d5_fin_col;
  cim5_dly_t   dly;
  // verilator lint_on UNUSEDSIGNAL
  logic        row_noform;
  logic        col_noform;
  logic        core_row_viol;
  rule5_t      core_row_rule;
  logic        core_col_viol;
  rule5_t      core_col_rule;
  logic        core_par_err;
  logic        core_par_new;
  logic        tim_wr;
  logic [NR-1:0] rank_en;

  always_comb begin
    d5_row     = d5_row_of(i_row);
    d5_col     = d5_col_of(i_col);
    row_noform = i_row.valid && !d5_row.valid;
    col_noform = i_col.valid && !d5_col.valid;
    tim_wr     = i_reg_wr_valid && d5_tim_hit(i_reg_wr_addr);
  end

  // verilator lint_off PINCONNECTEMPTY
  // (ard_cim keeps the status, record and counters of both protocols in its registers)
  ard_cim_ddr5 #(
    .CFG(CFG5)
  ) u_rules (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_check_en      (i_check_en),
    .i_block_en      (i_block_en),
    .i_rank_en       (rank_en),
    .i_tim_wr_valid  (tim_wr),
    .i_tim_wr        (i_cfg.d5_tim),
    .i_inj_flip_valid(i_flip_valid && (i_flip_idx < 6'(N_TCOPY))),
    .i_inj_flip_idx  (i_flip_idx[4:0]),
    .i_row_cmd       (d5_row),
    .i_col_cmd       (d5_col),
    .o_row_cmd       (d5_fin_row),
    .o_col_cmd       (d5_fin_col),
    .o_row_viol      (core_row_viol),
    .o_row_rule      (core_row_rule),
    .o_col_viol      (core_col_viol),
    .o_col_rule      (core_col_rule),
    .o_viol          (),
    .o_dly           (dly),
    .o_par_err       (core_par_err),
    .i_st_clr        (1'b0),
    .o_st_viol       (),
    .o_st_blocked    (),
    .o_st_viol_ovf   (),
    .o_st_tim_par    (),
    .o_first         (),
    .o_viol_count    (),
    .o_block_count   (),
    .o_fault_viol    (),
    .o_fault_tim_par (core_par_new)
  );
  // verilator lint_on PINCONNECTEMPTY

  // The final commands in the generic form: a command with no DDR5 form reached the rules as a
  // deselect, so its final valid is low as well.
  logic   row_viol;
  logic   col_viol;
  rule5_t row_rule;
  rule5_t col_rule;

  always_comb begin
    o_row       = i_row;
    o_row.valid = d5_fin_row.valid;
    o_col       = i_col;
    o_col.valid = d5_fin_col.valid;
    row_viol    = core_row_viol || (row_noform && i_check_en);
    col_viol    = core_col_viol || (col_noform && i_check_en);
    row_rule    = row_noform ? RULE5_CMD_CODE : core_row_rule;
    col_rule    = col_noform ? RULE5_CMD_CODE : core_col_rule;
  end

  assign o_row_viol = row_viol;
  assign o_col_viol = col_viol;

  // ---------------------------------------------------------------------------------------------
  // Record of the cycle: command code (cmd_e), DDR5 rule, rank, bank {bg, ba} of the rank in
  // VI_D5_BANK, phase, slot, blocked; the address in the controller line-address layout.
  // ---------------------------------------------------------------------------------------------
  logic row_is_first;

  always_comb begin
    row_is_first = row_viol && (!col_viol || (i_row.phase <= i_col.phase));
    o_vinfo      = '0;
    o_vaddr      = '0;
    if (row_is_first) begin
      o_vinfo[VI_CMD_LSB+:4]        = i_row.cmd;
      o_vinfo[VI_RULE_LSB+:8]       = row_rule;
      o_vinfo[VI_RANK_LSB+:2]       = d5_row.rank;
      o_vinfo[VI_D5_BANK_LSB+:5]    = {d5_row.bg, d5_row.ba};
      o_vinfo[VI_PHASE_LSB+:2]      = i_row.phase;
      o_vinfo[VI_BLOCKED_BIT]       = !o_row.valid;
      o_vaddr.rank                  = i_row.rank;
      o_vaddr.bg                    = i_row.bg;
      o_vaddr.ba                    = i_row.ba;
      o_vaddr.row                   = i_row.row;
    end else begin
      o_vinfo[VI_CMD_LSB+:4]        = i_col.cmd;
      o_vinfo[VI_RULE_LSB+:8]       = col_rule;
      o_vinfo[VI_RANK_LSB+:2]       = d5_col.rank;
      o_vinfo[VI_D5_BANK_LSB+:5]    = {d5_col.bg, d5_col.ba};
      o_vinfo[VI_PHASE_LSB+:2]      = i_col.phase;
      o_vinfo[VI_COL_BIT]           = 1'b1;
      o_vinfo[VI_BLOCKED_BIT]       = !o_col.valid;
      o_vaddr                       = i_col.addr;
    end
    o_vinfo[VI_VALID_BIT] = 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Copy of the recovery's register values, one even-parity bit per value
  // ---------------------------------------------------------------------------------------------
  localparam csr_cfg_t CFG_DEFAULT = csr_cfg_default(CFG);

  logic [TIM_W-1:0]     wrlat_r;
  logic [MAX_RANKS-1:0] ranks_r;
  logic [11:0]          retire_r;
  logic [NCW-1:0]       cpar_r;
  logic [NCW-1:0]       cpar_nxt;
  logic [NCW-1:0]       cwr;
  logic [NCW-1:0]       cbad;
  logic [NCW-1:0]       cbad_r;
  logic                 cnew_r;

  always_comb begin
    cwr[0]   = i_reg_wr_valid && (i_reg_wr_addr == REG_DFI_TPHY_WRLAT);
    cwr[1]   = i_reg_wr_valid && (i_reg_wr_addr == REG_DFI_CTRL);
    cwr[2]   = i_reg_wr_valid && (i_reg_wr_addr == REG_SCHED_RETIRE);
    cpar_nxt = cpar_r;
    if (cwr[0]) cpar_nxt[0] = ^i_cfg.dfi.tphy_wrlat;
    if (cwr[1]) cpar_nxt[1] = ^i_cfg.dfi.rank_en;
    if (cwr[2]) cpar_nxt[2] = ^i_cfg.sched.wr_retire_dly;
    for (int k = 0; k < NCW; k++) begin
      if (i_flip_valid && (i_flip_idx == 6'(N_TCOPY + k))) begin
        cpar_nxt[k] = !cpar_nxt[k];
      end
    end
    cbad[0] = cpar_r[0] != ^wrlat_r;
    cbad[1] = cpar_r[1] != ^ranks_r;
    cbad[2] = cpar_r[2] != ^retire_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrlat_r  <= CFG_DEFAULT.dfi.tphy_wrlat;
      ranks_r  <= CFG_DEFAULT.dfi.rank_en;
      retire_r <= CFG_DEFAULT.sched.wr_retire_dly;
      cpar_r   <= {^CFG_DEFAULT.sched.wr_retire_dly, ^CFG_DEFAULT.dfi.rank_en,
                   ^CFG_DEFAULT.dfi.tphy_wrlat};
      cbad_r   <= '0;
      cnew_r   <= 1'b0;
    end else begin
      if (cwr[0]) wrlat_r <= i_cfg.dfi.tphy_wrlat;
      if (cwr[1]) ranks_r <= i_cfg.dfi.rank_en;
      if (cwr[2]) retire_r <= i_cfg.sched.wr_retire_dly;
      cpar_r <= cpar_nxt;
      cbad_r <= cbad;
      cnew_r <= |(cbad & ~cbad_r);
    end
  end

  assign rank_en      = ranks_r[NR-1:0];
  assign o_tphy_wrlat = wrlat_r;
  assign o_retire_dly = retire_r;
  assign o_rank_en    = ranks_r;
  assign o_par_err    = core_par_err || (cbad_r != '0);
  assign o_par_new    = core_par_new || cnew_r;

  // Recovery wait after the cycle of the last PREA (PREab on phase 0 to 3): the replay's first
  // request is registered in the scheduler one cycle later and issued on phase 0 at the
  // earliest, so ceil((tRP + 3) / 4) cycles keep tRP from every phase.
  logic [7:0] prea_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prea_wait_r <= '0;
    end else begin
      prea_wait_r <= 8'((dly.rp + nck_t'(6)) >> 2);
    end
  end

  assign o_prea_wait = prea_wait_r;

`ifndef SYNTHESIS
  // Every violation is printed (simulation only), so that a test log shows what was flagged.
  always @(posedge i_clk) begin
    if (i_rst_n && row_viol) begin
      $display("%t ard_cim: row command %s rank %0d bank %0d phase %0d: rule %s%s", $time,
               i_row.cmd.name(), d5_row.rank, {d5_row.bg, d5_row.ba}, i_row.phase, row_rule.name(),
               o_row.valid ? "" : ", blocked");
    end
    if (i_rst_n && col_viol) begin
      $display("%t ard_cim: column command %s line %08h phase %0d: rule %s%s", $time,
               i_col.cmd.name(), i_col.addr, i_col.phase, col_rule.name(),
               o_col.valid ? "" : ", blocked");
    end
  end

  // A command leaves only as it came (valid aside), and a command with no DDR5 form never.
  a_row_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_row.valid |-> (i_row.valid && !row_noform));
  a_col_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_col.valid |-> (i_col.valid && !col_noform));
  // A command kept off the bus was flagged, unless checking is off (no DDR5 form only).
  a_row_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_row.valid && !o_row.valid && i_check_en) |-> row_viol);
  a_col_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_col.valid && !o_col.valid && i_check_en) |-> col_viol);
`endif

endmodule
