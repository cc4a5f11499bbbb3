// ard_cim_pkg: types and helpers of the command integrity monitor.
// Function: counter widths, the monitor's derived delay set (every rule it checks as one value
// in nCK, formed from its own copy of the timing registers), the counter convention and the
// command history entry. A counter value V in cycle c is the number of nCK from the start of
// cycle c until its constraint is met: a command on phase q of cycle c satisfies it when
// q >= V. A command on phase q with delay d loads d + q, taken down by 4 nCK per cycle from
// the next cycle on.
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
    nck_t rcd;       // ACT to RD/WR: tRCD - AL, at least 1
    nck_t rtp;       // RD to precharge: AL + tRTP
    nck_t wr;        // WR to precharge: AL + CWL + 4 + tWR (+ wr_crc_dm with write CRC)
    // bank group and rank: row
    nck_t rrd_s;
    nck_t rrd_l;
    nck_t faw;
    // bank group and rank: column (same rank)
    nck_t ccd_s;     // RD to RD, RD to WR
    nck_t ccd_l;
    nck_t wccd_s;    // WR to WR: tCCD_S, at least 4 (5 with write CRC)
    nck_t wccd_l;
    nck_t wtr_s;     // WR to RD: CWL + 4 + tWTR_S (+ wr_crc_dm)
    nck_t wtr_l;
    // data bus
    nck_t rd2rd_r;   // RD to RD of another rank: 4 + rtr_rd (+1 with 2 nCK read preamble)
    nck_t wr2wr_r;   // WR to WR of another rank: 4 (5 with CRC) + rtr_wr (+1 preamble)
    nck_t wr2rd_r;   // WR to RD of another rank: CWL + 4 (5) + rtr_rd (+1) - CL, at least 1
    nck_t rd2wr;     // RD to WR of any rank: CL + 4 + 2 + rtw_extra (+1) - CWL, at least 1
    // rank
    nck_t rfc;
    nck_t xs;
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
  } cim_dly_t;

  // Violation of one command: the rule (RULE_NONE: legal)
  typedef cim_rule_e rule_t;

  // A load of a counter: delay plus phase, nCK from the start of the current cycle
  function automatic nck_t at_phase(input nck_t delay, input logic [PHASE_W-1:0] phase);
    return delay + nck_t'(phase);
  endfunction

  // Counter check: a constraint with value V is violated by a command on phase q when V > q.
  function automatic bit cnt_viol(input nck_t value, input logic [PHASE_W-1:0] phase);
    return (value[RCW-1:PHASE_W] != '0) || (value[PHASE_W-1:0] > phase);
  endfunction

  // Shadow state of one bank, of one bank group of a rank and of one rank (registered).
  // Tags name the rule of a counter's binding load (see ard_cim_state).
  localparam logic TAG_ACT_TRC = 1'b0;
  localparam logic TAG_ACT_TRP = 1'b1;
  localparam logic TAG_PRE_TRTP = 1'b0;
  localparam logic TAG_PRE_TWR = 1'b1;
  localparam logic TAG_BG_RD_TCCD = 1'b0;
  localparam logic TAG_BG_RD_TWTR = 1'b1;
  localparam logic [1:0] TAG_RK_RD_TCCD = 2'd0;
  localparam logic [1:0] TAG_RK_RD_TWTR = 2'd1;
  localparam logic [1:0] TAG_RK_RD_BUS = 2'd2;
  localparam logic TAG_RK_WR_TCCD = 1'b0;
  localparam logic TAG_RK_WR_BUS = 1'b1;
  localparam logic [1:0] TAG_ANY_TXP = 2'd0;
  localparam logic [1:0] TAG_ANY_TXS = 2'd1;
  localparam logic [1:0] TAG_ANY_TZQ = 2'd2;

  typedef struct packed {
    logic             open;
    logic [ROW_W-1:0] row;
    nck_t             act;      // ACT legal from (tRC / tRP)
    logic             act_tag;
    nck_t             pre;      // PRE legal from (tRTP / tWR)
    logic             pre_tag;
    nck_t             ras;      // PRE legal from (tRAS)
    nck_t             col;      // RD/WR legal from (tRCD)
  } bank_st_t;

  typedef struct packed {
    nck_t act;                  // ACT (tRRD_L)
    nck_t rd;                   // RD (tCCD_L / tWTR_L)
    logic rd_tag;
    nck_t wr;                   // WR (tCCD_L)
  } bg_st_t;

  typedef struct packed {
    logic       pd;             // in power-down
    logic       sr;             // in self-refresh
    logic       open_any;       // a bank of the rank is open
    nck_t       act;            // ACT (tRRD_S)
    nck_t       faw;            // ACT (tFAW): the fourth-last ACT's window
    nck_t       rd;             // RD (tCCD_S / tWTR_S / bus)
    logic [1:0] rd_tag;
    nck_t       wr;             // WR (tCCD_S / bus)
    logic       wr_tag;
    nck_t       any;            // every command but PDE, PDX, SRX (tXP / tXS / tZQ)
    logic [1:0] any_tag;
    nck_t       rfc;            // every command but PDX, SRX (tRFC)
    nck_t       mod;            // every command but MRS, PDE, PDX, SRX (tMOD)
    nck_t       mrd;            // MRS (tMRD)
    nck_t       idle;           // REF, MRS, ZQ, SRE (tRP after the last precharge)
    nck_t       pden;           // PDE (read or write burst and write recovery)
    nck_t       cke;            // PDE, SRE, PDX, SRX (tCKE, tCKESR)
  } rank_st_t;

  // Command history entry: a command that a replay may need (WR, WRA, REF, MRS, ZQCS, ZQCL)
  localparam int unsigned HIST_DEPTH = 16;
  localparam int unsigned HIST_IDX_W = 4;
  localparam int unsigned TS_W = 16;  // cycle time stamp

  typedef struct packed {
    logic               valid;
    logic               blocked;  // the monitor turned it into a deselect
    logic [TS_W-1:0]    ts;       // cycle in which it was in the scheduler's output
    logic               col;      // 1: WR/WRA (qidx), 0: REF/MRS/ZQ (row command fields)
    logic [5:0]         qidx;     // write-queue entry
    row_cmd_t           row;      // row command (phase ignored on replay)
  } hist_ent_t;

endpackage
