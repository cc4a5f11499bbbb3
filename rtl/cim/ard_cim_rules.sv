// ard_cim_rules: the protocol's shadow state, rules and timing copy of the command integrity
// monitor (ard_cim), selected by CFG.PROTO.
// Function: DDR4: the copy of the timing, DFI and scheduler registers decoded from the register
// write stream (ard_cim_tcopy), the checks (ard_cim_check) and the shadow state
// (ard_cim_state); DDR5: the DDR5 rules on the generic commands (ard_cim_ddr5_wrap, its timing
// copy taken from i_cfg.d5_tim). Gives the final commands (valid cleared for a blocked one),
// the verdicts of both slots, which commands were kept off the bus by the monitor, the cycle's
// violation record in the register layout, the copy's parity status and the values that the
// recovery reads: DFI write latency, write retire delay, populated ranks, the ranks a PREA may
// be sent to, the wait after the recovery's last PREA (DDR5 only: tRP; 0 at DDR4, where
// the monitor's own tRP rule guards the replayed REF and MRS), and per rank (DDR4; DDR5 has no
// power-down or self-refresh in this release) which of PDE, PDX, SRE, SRX its state allows and
// whether a timing rule of those commands or of the commands after them still runs.
// Latency: commands, verdicts and record are combinational; the shadow state of a command is
// seen by the checks of the next cycle; copy writes take effect after two cycles.
// Handshakes: none; o_par_new is a pulse.
module ard_cim_rules
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_regs_map_pkg::*;
  import ard_cim_regs_pkg::*;
  import ard_cim_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  // Register write stream and the register file's values
  input  logic                     i_reg_wr_valid,
  input  reg_addr_t                i_reg_wr_addr,
  input  reg_data_t                i_reg_wr_data,
  input  reg_strb_t                i_reg_wr_strb,
  input  csr_cfg_t                 i_cfg,
  // Settings (CIM_CTRL)
  input  logic                     i_check_en,
  input  logic                     i_block_en,     // with i_check_en
  input  logic                     i_pre_idle_en,
  // Diagnostic injection of the copy's parity
  input  logic                     i_flip_valid,
  input  logic [5:0]               i_flip_idx,
  // Commands after the injection; the DFI sequencer's MPR read and bus hold
  input  row_cmd_t                 i_row,
  input  col_cmd_t                 i_col,
  input  logic                     i_col_seq,
  input  logic                     i_seq_hold,
  input  logic [CFG.NUM_RANKS-1:0] i_ref_unsure,   // recovery: REF count of the rank uncertain
  // Final commands (valid low: blocked) and whether the column command reaches the bus
  output row_cmd_t                 o_row,
  output col_cmd_t                 o_col,
  output logic                     o_col_on_bus,
  // Verdicts, commands kept off the bus by the monitor, record of the cycle
  output logic                     o_row_viol,
  output logic                     o_col_viol,
  output logic                     o_row_blk,
  output logic                     o_col_blk,
  output reg_data_t                o_vinfo,
  output line_addr_t               o_vaddr,
  // Timing-copy parity
  output logic                     o_par_err,
  output logic                     o_par_new,
  // Values of the recovery
  output logic [TIM_W-1:0]         o_tphy_wrlat,
  output logic [11:0]              o_retire_dly,
  output logic [MAX_RANKS-1:0]     o_rank_en,
  output logic [CFG.NUM_RANKS-1:0] o_rank_idle_pwr,
  output logic [7:0]               o_prea_wait,
  output logic [CFG.NUM_RANKS-1:0][3:0] o_rank_pwr_ok,  // by cmd[1:0]: PDE, PDX, SRE, SRX
  output logic [CFG.NUM_RANKS-1:0] o_rank_pwr_busy
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_cim_rules: unsupported configuration");
  end

  localparam int unsigned NR = CFG.NUM_RANKS;

  if (CFG.PROTO == PROTO_DDR5) begin : g_ddr5
    // verilator lint_off UNUSEDSIGNAL
    // (DDR5 takes its copy from i_cfg; there is no MPR mode, power-down or self-refresh state,
    // so no refresh state around self-refresh, and the DDR4 PRE-to-idle-bank flag has no DDR5
    // rule)
    logic unused_ddr4;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_ddr4 = ^{i_reg_wr_data, i_reg_wr_strb, i_pre_idle_en, i_col_seq, i_seq_hold,
                           i_ref_unsure};

    ard_cim_ddr5_wrap #(
      .CFG(CFG)
    ) u_ddr5 (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_wr_valid(i_reg_wr_valid),
      .i_reg_wr_addr (i_reg_wr_addr),
      .i_cfg         (i_cfg),
      .i_check_en    (i_check_en),
      .i_block_en    (i_block_en),
      .i_flip_valid  (i_flip_valid),
      .i_flip_idx    (i_flip_idx),
      .i_row         (i_row),
      .i_col         (i_col),
      .o_row         (o_row),
      .o_col         (o_col),
      .o_row_viol    (o_row_viol),
      .o_col_viol    (o_col_viol),
      .o_vinfo       (o_vinfo),
      .o_vaddr       (o_vaddr),
      .o_par_err     (o_par_err),
      .o_par_new     (o_par_new),
      .o_tphy_wrlat  (o_tphy_wrlat),
      .o_retire_dly  (o_retire_dly),
      .o_rank_en     (o_rank_en),
      .o_prea_wait   (o_prea_wait)
    );

    // A command with no DDR5 form is kept off the bus whatever the blocking; with checking on
    // it is flagged and counts as blocked (the scheduler holds it as issued, so the recovery
    // must run), with checking off it is dropped unflagged.
    assign o_col_on_bus    = o_col.valid;
    assign o_row_blk       = i_row.valid && !o_row.valid && i_check_en;
    assign o_col_blk       = i_col.valid && !o_col.valid && i_check_en;
    assign o_rank_idle_pwr = '1;
    assign o_rank_pwr_ok   = '0;
    assign o_rank_pwr_busy = '0;

`ifndef SYNTHESIS
    a_row_block_flagged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_blk |-> o_row_viol);
    a_col_block_flagged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_col_blk |-> o_col_viol);
`endif
  end else begin : g_ddr4
    // verilator lint_off UNUSEDSIGNAL
    // (the DDR4 copy decodes the register write stream itself; the copy holds whole
    // registers, parity-checked; the recovery reads the write latency, the populated ranks and
    // the write retire delay, the checks the derived delays)
    csr_cfg_t   unused_cfg;
    dfi_cfg_t   cp_dfi;
    sched_cfg_t cp_sched;
    // verilator lint_on UNUSEDSIGNAL
    cim_dly_t                        cp_dly;
    bank_st_t [CFG.NUM_GBANKS-1:0]   st_bank;
    bg_st_t   [NR-1:0][NUM_BG-1:0]   st_bg;
    rank_st_t [NR-1:0]               st_rank;
    rule_t                           row_rule;
    rule_t                           col_rule;
    col_cmd_t                        bus_col;

    assign unused_cfg   = i_cfg;
    assign o_col_on_bus = bus_col.valid;

    ard_cim_tcopy #(
      .CFG(CFG)
    ) u_tcopy (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (i_reg_wr_valid),
      .i_wr_addr   (i_reg_wr_addr),
      .i_wr_data   (i_reg_wr_data),
      .i_wr_strb   (i_reg_wr_strb),
      .i_flip_valid(i_flip_valid),
      .i_flip_idx  (i_flip_idx),
      .o_dfi       (cp_dfi),
      .o_sched     (cp_sched),
      .o_dly       (cp_dly),
      .o_par_err   (o_par_err),
      .o_par_new   (o_par_new)
    );

    ard_cim_check #(
      .CFG(CFG)
    ) u_check (
      .i_check_en   (i_check_en),
      .i_block_en   (i_block_en),
      .i_pre_idle_en(i_pre_idle_en),
      .i_rank_en    (cp_dfi.rank_en),
      .i_dly        (cp_dly),
      .i_bank       (st_bank),
      .i_bg         (st_bg),
      .i_rank       (st_rank),
      .i_row        (i_row),
      .i_col        (i_col),
      .i_col_seq    (i_col_seq),
      .o_row_viol   (o_row_viol),
      .o_row_rule   (row_rule),
      .o_col_viol   (o_col_viol),
      .o_col_rule   (col_rule),
      .o_row        (o_row),
      .o_col        (o_col),
      .o_col_bus    (bus_col)
    );

    ard_cim_state #(
      .CFG(CFG)
    ) u_state (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dly       (cp_dly),
      .i_row       (o_row),
      .i_col       (bus_col),
      .i_ref_unsure(i_ref_unsure),
      .o_bank      (st_bank),
      .o_bg        (st_bg),
      .o_rank      (st_rank)
    );

    assign o_row_blk    = i_row.valid && !o_row.valid;
    assign o_col_blk    = i_col.valid && !o_col.valid;
    assign o_tphy_wrlat = cp_dfi.tphy_wrlat;
    assign o_retire_dly = cp_sched.wr_retire_dly;
    assign o_rank_en    = cp_dfi.rank_en;
    assign o_prea_wait  = '0;

    // The recovery's PREA skips a rank in power-down, self-refresh or MPR mode (the standard
    // allows no PREA in MPR mode, and the MPR rules keep every bank of such a rank closed). A
    // rank in MPR mode for the DFI sequencer's MPR read is not skipped: its PREA waits for the
    // read to end (MNT_RECOVERY is disabled while the sequencer holds the bus), so that the
    // exit MRS is in the history before the replay takes its snapshot and the PREA finds the
    // rank out of MPR mode. The hold is stretched by SEQ_HOLD_CYC cycles: the exit MRS reaches
    // the shadow state up to two cycles after the sequencer's hold drops.
    localparam int unsigned SEQ_HOLD_CYC = 4;
    logic [SEQ_HOLD_CYC-1:0] seq_hold_r;
    logic                    seq_hold_any;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seq_hold_r <= '0;
      end else begin
        seq_hold_r <= {seq_hold_r[SEQ_HOLD_CYC-2:0], i_seq_hold};
      end
    end
    assign seq_hold_any = i_seq_hold || (seq_hold_r != '0);

    always_comb begin
      for (int r = 0; r < NR; r++) begin
        o_rank_idle_pwr[r] = !st_rank[r].pd && !st_rank[r].sr && !(st_rank[r].mpr && !seq_hold_any);
      end
    end

    // Power-down and self-refresh entries and exits that the rank's state allows (the state
    // rules of "Rules"; a PDE needs no bank closed), and whether a timing rule of those commands
    // (tRFC, tMOD, tZQ, tRP before SRE, power-down entry after a burst, tCKE) or of the
    // commands after an exit (tXP, tXS, tXSDLL) still runs on phase 0 of this cycle.
    always_comb begin
      for (int r = 0; r < NR; r++) begin
        o_rank_pwr_ok[r][0] = !st_rank[r].pd && !st_rank[r].sr && !st_rank[r].mpr;
        o_rank_pwr_ok[r][1] = st_rank[r].pd;
        o_rank_pwr_ok[r][2] = !st_rank[r].pd && !st_rank[r].sr && !st_rank[r].mpr &&
                              !st_rank[r].open_any && !st_rank[r].sre_ref;
        o_rank_pwr_ok[r][3] = st_rank[r].sr;
        o_rank_pwr_busy[r]  = st_rank[r].rfc[0] || st_rank[r].mod[0] || st_rank[r].zq[0] ||
                              st_rank[r].idle[0] || st_rank[r].pden_rd[0] ||
                              st_rank[r].pden_wr[0] || st_rank[r].cke[0] || st_rank[r].xp[0] ||
                              st_rank[r].xs[0] || st_rank[r].xsdll[0];
      end
    end

    // Record of the cycle: the violation of the earlier phase of the two
    logic row_is_first;

    always_comb begin
      row_is_first = o_row_viol && (!o_col_viol || (i_row.phase <= i_col.phase));
      o_vinfo      = '0;
      o_vaddr      = '0;
      if (row_is_first) begin
        o_vinfo[VI_CMD_LSB+:4]   = i_row.cmd;
        o_vinfo[VI_RULE_LSB+:8]  = row_rule;
        o_vinfo[VI_RANK_LSB+:2]  = i_row.rank;
        o_vinfo[VI_BANK_LSB+:4]  = {i_row.bg, i_row.ba};
        o_vinfo[VI_PHASE_LSB+:2] = i_row.phase;
        o_vinfo[VI_BLOCKED_BIT]  = !o_row.valid;
        o_vaddr.rank             = i_row.rank;
        o_vaddr.bg               = i_row.bg;
        o_vaddr.ba               = i_row.ba;
        o_vaddr.row              = i_row.row;
      end else begin
        o_vinfo[VI_CMD_LSB+:4]   = i_col.cmd;
        o_vinfo[VI_RULE_LSB+:8]  = col_rule;
        o_vinfo[VI_RANK_LSB+:2]  = i_col.addr.rank;
        o_vinfo[VI_BANK_LSB+:4]  = {i_col.addr.bg, i_col.addr.ba};
        o_vinfo[VI_PHASE_LSB+:2] = i_col.phase;
        o_vinfo[VI_COL_BIT]      = 1'b1;
        o_vinfo[VI_BLOCKED_BIT]  = !o_col.valid;
        o_vaddr                  = i_col.addr;
      end
      o_vinfo[VI_VALID_BIT] = 1'b1;
    end

`ifndef SYNTHESIS
    // Every violation is printed (simulation only), so that a test log shows what was flagged.
    always @(posedge i_clk) begin
      if (i_rst_n && o_row_viol) begin
        $display("%t ard_cim: row command %s rank %0d bank %0d phase %0d: rule %s%s", $time,
                 i_row.cmd.name(), i_row.rank, {i_row.bg, i_row.ba}, i_row.phase, row_rule.name(),
                 o_row.valid ? "" : ", blocked");
      end
      if (i_rst_n && o_col_viol) begin
        $display("%t ard_cim: column command %s line %08h phase %0d: rule %s%s", $time,
                 i_col.cmd.name(), i_col.addr, i_col.phase, col_rule.name(),
                 o_col.valid ? "" : ", blocked");
      end
    end

    // A command is only blocked with blocking on, and a blocked command was flagged.
    a_block_only_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (o_row_blk || o_col_blk) |-> i_block_en);
    a_row_block_flagged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_blk |-> o_row_viol);
    a_col_block_flagged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_col_blk |-> o_col_viol);
`endif
  end

endmodule
