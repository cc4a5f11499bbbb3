// ard_cim_pkg: types and helpers of the command integrity monitor.
// Function: counter widths, the monitor's derived delay set (every rule it checks as one value
// in nCK, formed from its own copy of the timing registers), the counter convention and the
// command history entry. A counter value V in cycle c is the number of nCK from the start of
// cycle c until its constraint is met: a command on phase q of cycle c satisfies it when
// q >= V. A command on phase q with delay d loads d + q - 4 for the next cycle; the counter
// keeps, registered, the per-phase verdict busy[q] = (V > q) that the checks read.
package ard_cim_pkg;

  import ard_pkg::*;
  import ard_cim_regs_pkg::*;

  localparam int unsigned CYCLE_NCK = DFI_PHASES;

  // Counter widths (each value saturates below the top of its width)
  localparam int unsigned BCW = 9;  // per bank: tRC, tRP, tRAS, tRTP, tWR, tRCD
  localparam int unsigned GCW = 8;  // per bank group and rank: tCCD, tRRD, tWTR, tFAW, bus
  localparam int unsigned RCW = 12;  // per rank: tRFC, tXS, tXP, tZQ, tMRD, tMOD, tCKE, PDE

  typedef logic [RCW-1:0] nck_t;  // a delay in nCK, as wide as the widest counter

  // Derived delays in nCK from the nCK of the command that imposes them (doc/units/cim.rst,
  // "Rules"). PL delays every command inside the device by the same amount and cancels in
  // every command-to-command delay; it counts only where CKE (not delayed by PL) follows a
  // data burst (power-down entry).
  typedef struct packed {
    // bank
    nck_t rc;        // ACT to ACT, same bank
    nck_t rp;        // precharge to ACT, REF, MRS, ZQ, SRE
    nck_t ras;       // ACT to precharge
    nck_t ras_rp;    // ACT to ACT after an auto-precharge that tRAS delayed: tRAS + tRP
    nck_t rcd;       // ACT to RD/WR: tRCD - AL, at least 1
    nck_t rtp;       // RD to precharge: AL + tRTP
    nck_t wr;        // WR to precharge: AL + CWL + 4 + tWR (+ wr_crc_dm with write CRC)
    nck_t rtp_rp;    // RDA to ACT: AL + tRTP + tRP
    nck_t wr_rp;     // WRA to ACT: AL + CWL + 4 + tWR (+ wr_crc_dm) + tRP
    nck_t wr_rda;    // WR to RDA: wr - rtp, at least 0 (the RDA's auto-precharge, AL + tRTP
                     // after it, must not fall inside the write recovery of the WR)
    // bank group and rank: row
    nck_t rrd_s;
    nck_t rrd_l;
    nck_t faw;
    // bank group and rank: column (same rank)
    nck_t ccd_s;     // RD to RD and WR to WR: tCCD_S, at least 4
    nck_t ccd_l;
    nck_t wtr_s;     // WR to RD: CWL + 4 + tWTR_S (+ wr_crc_dm)
    nck_t wtr_l;
    // data bus
    nck_t wburst;    // WR to WR of the same rank: the burst, 4 (5 with write CRC)
    nck_t rd2rd_r;   // RD to RD of another rank: 4 + rtr_rd (+1 with 2 nCK read preamble)
    nck_t wr2wr_r;   // WR to WR of another rank: 4 (5 with CRC) + rtr_wr (+1 preamble)
    nck_t wr2rd_r;   // WR to RD of another rank: CWL + 4 (5) + rtr_rd (+1) - CL, at least 1
    nck_t rd2wr;     // RD to WR of any rank: CL + 4 + 2 + rtw_extra (+1) - CWL, at least 1
    // rank
    nck_t rfc;       // tRFC of the refresh mode in force (REF_CTRL: tRFC1, tRFC2, tRFC4)
    nck_t xs;
    nck_t xsdll;     // SRX to a RD or RDA (a command that needs the DLL locked)
    nck_t xp;
    nck_t mrd;
    nck_t mod;
    nck_t zqcs;
    nck_t zqcl;
    nck_t cke;       // CKE low or high minimum
    nck_t ckesr;     // SRE to SRX: tCKE + 1
    nck_t rdpden;    // RD to PDE: RL + 4 + 1 (RL with PL)
    nck_t wrpden;    // WR to PDE: WL + 4 + tWR (+ wr_crc_dm), WL with PL
    // modes
    logic gear_down;
    logic [1:0] fgr;   // refresh mode of REF_CTRL: FGR_MODE_1X, FGR_MODE_2X, FGR_MODE_4X
  } cim_dly_t;

  // Final commands of one cycle, decoded once by ard_cim_state for its bank and rank blocks.
  typedef struct packed {
    logic row_act;
    logic row_pre;
    logic row_prea;
    logic row_ref;
    logic row_mrs;
    logic row_mr3;      // MRS to MR3 ({BG0, BA1, BA0} = 3)
    logic row_zq;       // ZQCS or ZQCL
    logic row_pde;
    logic row_pdx;
    logic row_sre;
    logic row_srx;
    logic col_any;      // a column command is valid
    logic col_rd;       // valid RD or RDA
    logic col_wr;       // valid column command that is not a read (taken as a WR)
    logic col_ap;       // RDA or WRA code (valid not included)
    logic col_rd_code;  // read code (valid not included: value selects only)
    logic col_first;    // both valid, the column command on the earlier phase
  } cim_cmd_t;

  // Counter load values of one cycle: each delay plus its command's phase, for the start of
  // the next cycle (ld_next), formed once per command for every bank and rank block.
  typedef struct packed {
    nck_t rc;
    nck_t rp;
    nck_t ras;
    nck_t ras_rp;
    nck_t rcd;
    nck_t rrd_s;
    nck_t rrd_l;
    nck_t faw;
    nck_t rfc;
    nck_t xs;
    nck_t xsdll;
    nck_t xp;
    nck_t mrd;
    nck_t mod;
    nck_t zq;           // tZQCS or tZQCL by the command
    nck_t cke;          // tCKE, or tCKESR after SRE
    nck_t rtp;
    nck_t wr;
    nck_t ap;           // auto-precharge: tRTP + tRP after RDA, tWR + tRP after WRA
    nck_t ccd_s;
    nck_t ccd_l;
    nck_t wtr_s;
    nck_t wtr_l;
    nck_t wburst;
    nck_t rd2rd;
    nck_t wr2wr;
    nck_t wr2rd;
    nck_t rd2wr;
    nck_t rdpden;
    nck_t wrpden;
    nck_t wr_rda;
    nck_t wr_end_now;   // end of a WR's write recovery, in nCK from the start of this cycle
    nck_t ras_end_act;  // ACT + tRAS of this cycle's ACT, in nCK from the start of this cycle
  } cim_ld_t;

  // Fine-granularity refresh modes as the monitor counts them (REF_CTRL or MR3 A8:A6)
  localparam logic [1:0] FGR_MODE_1X = 2'd0;
  localparam logic [1:0] FGR_MODE_2X = 2'd1;
  localparam logic [1:0] FGR_MODE_4X = 2'd2;

  // Violation of one command: the rule (RULE_NONE: legal)
  typedef cim_rule_e rule_t;

  // The value that a load of delay d by a command on phase q gives a counter at the start of
  // the next cycle: d + q - 4, at least 0 (see ard_cim_cnt).
  function automatic nck_t ld_next(input nck_t delay, input logic [PHASE_W-1:0] phase);
    nck_t v;
    v = delay + nck_t'(phase);
    return (v > nck_t'(CYCLE_NCK)) ? v - nck_t'(CYCLE_NCK) : '0;
  endfunction

  // A timing value at most max: a value above it is max, never wrapped. Both monitors (DDR4 and
  // DDR5) saturate their own copy of the timing registers with it, at the maxima of the register
  // packages (TIM_CFG_MAX, D5_TIM_CFG_MAX), whatever the register file stored, so that their
  // checks do not rest on the register file's saturation.
  function automatic logic [TIM_W-1:0] tim_lim(input logic [TIM_W-1:0] value,
                                               input logic [TIM_W-1:0] max);
    return (value > max) ? max : value;
  endfunction

  // Per-phase verdict of one counter (registered): busy[q] is set when a command on phase q of
  // this cycle is too early for the counter's constraint.
  typedef logic [DFI_PHASES-1:0] busy_t;

  // Shadow state of one bank, of one bank group of a rank and of one rank, as per-phase
  // verdicts of one counter per rule (see ard_cim_state).
  typedef struct packed {
    logic             open;
    logic             ap;       // closed by RDA/WRA: a PRE is early until the auto-precharge
                                // starts (its tRAS, tRTP or tWR counter still runs)
    logic             ap_rd;    // ... by an RDA (its auto-precharge waits for tRTP and tRAS
                                // only, not for the write recovery of an earlier WR)
    busy_t            wr_rda;   // RDA: its auto-precharge would fall inside the write recovery
                                // of the last WR (none when tRAS delays it past that)
    logic [ROW_W-1:0] row;
    busy_t            act_rc;   // ACT: tRC from its ACT
    busy_t            act_rp;   // ACT, and REF/MRS/ZQ/SRE of the rank: tRP after its precharge
    busy_t            ras;      // PRE: tRAS from its ACT
    busy_t            rtp;      // PRE: tRTP from its RD
    busy_t            wr;       // PRE: tWR from its WR
    busy_t            rcd;      // RD/WR: tRCD from its ACT
  } bank_st_t;

  typedef struct packed {
    busy_t act;                 // ACT: tRRD_L
    busy_t ccd;                 // RD: tCCD_L from a RD
    busy_t ccd_wr;              // WR: tCCD_L from a WR
    busy_t wtr;                 // RD: tWTR_L
  } bg_st_t;

  typedef struct packed {
    logic  pd;                  // in power-down
    logic  sr;                  // in self-refresh
    logic  open_any;            // a bank of the rank is open
    busy_t act;                 // ACT: tRRD_S
    busy_t faw;                 // ACT: tFAW (the fourth-last ACT's window)
    busy_t ccd;                 // RD: tCCD_S from a RD
    busy_t ccd_wr;              // WR: tCCD_S from a WR
    busy_t wtr;                 // RD: tWTR_S
    busy_t bus_rd;              // RD: data bus after a burst of another rank
    busy_t bus_wr;              // WR: data bus after a read of any rank, a write of another
                                // rank, or the write burst of this rank
    busy_t xp;                  // every command but PDE, PDX, SRX: tXP
    busy_t xs;                  // likewise: tXS
    busy_t xsdll;               // RD, RDA: tXSDLL after SRX
    busy_t zq;                  // likewise: tZQCS, tZQCL
    busy_t rfc;                 // every command but PDX, SRX: tRFC
    busy_t mod;                 // every command but MRS, PDX, SRX: tMOD
    busy_t mrd;                 // MRS: tMRD
    busy_t idle;                // REF, MRS, ZQ, SRE: tRP after the last precharge of a bank
    busy_t pden_rd;             // PDE: read burst
    busy_t pden_wr;             // PDE: write burst and write recovery
    busy_t cke;                 // PDE, SRE, PDX, SRX: tCKE, tCKESR
    logic  mpr;                 // in MPR mode (MR3 A2 = 1 last written)
    logic  sre_ref;             // SRE: no REF since the last SRX
    logic  srx_ref;             // ACT, RD, WR: extra REFs of the 2x / 4x mode owed after SRX
  } rank_st_t;

  // MPR mode: an MRS to MR3 ({BG0, BA1, BA0} = 3) sets it with A2 = 1 and clears it with A2 = 0
  // (DDR4 SDRAM standard, "Multi Purpose Register").
  localparam logic [2:0] MR_ADDR_MR3 = 3'd3;
  localparam int unsigned MR3_MPR_BIT = 2;
  // MR3 A8:A6: fine-granularity refresh (000 1x, 001 and 101 2x, 010 and 110 4x; the rest are
  // reserved and counted as 1x, as the refresh manager counts a reserved REF_CTRL mode).
  localparam int unsigned MR3_FGR_LSB = 6;

  function automatic logic [1:0] mr3_fgr(input logic [2:0] a8_a6);
    unique case (a8_a6)
      3'b001, 3'b101: return FGR_MODE_2X;
      3'b010, 3'b110: return FGR_MODE_4X;
      default:        return FGR_MODE_1X;
    endcase
  endfunction

  // Power-down and self-refresh entries and exits (CKE changes)
  function automatic logic is_pwr_cmd(input cmd_e cmd);
    return (cmd == CMD_PDE) || (cmd == CMD_PDX) || (cmd == CMD_SRE) || (cmd == CMD_SRX);
  endfunction

  // Command history entry: a command that a replay may need (WR, WRA, REF, MRS, ZQCS, ZQCL, and
  // a blocked PDE, PDX, SRE or SRX)
  localparam int unsigned HIST_DEPTH = 16;
  localparam int unsigned HIST_IDX_W = 4;
  localparam int unsigned TS_W = 16;  // cycle time stamp

  typedef struct packed {
    logic               valid;
    logic               blocked;  // the monitor turned it into a deselect
    logic [TS_W-1:0]    ts;       // cycle in which it was in the scheduler's output
    logic               col;      // 1: WR/WRA (qidx), 0: a row command (its fields)
    logic [5:0]         qidx;     // write-queue entry
    row_cmd_t           row;      // row command (phase ignored on replay)
  } hist_ent_t;

endpackage
