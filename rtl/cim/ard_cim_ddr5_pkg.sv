// ard_cim_ddr5_pkg: types of the command integrity monitor's DDR5 rules (one subchannel).
// Function: the DDR5 rule codes, the monitor's derived DDR5 delay set (every rule it checks as
// one value in nCK, formed from its own copy of the timing registers) and the shadow state
// of one bank, one bank group of a rank and one rank as per-phase verdicts of the counters.
// The counter convention is that of the DDR4 rules (ard_cim_pkg): a counter value V in cycle
// c is the number of nCK from the start of cycle c until its constraint is met; a command on
// phase q satisfies it when q >= V; a command on phase q with delay d loads d + q - 4.
// Times count from the nCK of a command's first cycle (doc/units/cim_ddr5.rst).
package ard_cim_ddr5_pkg;

  import ard_cim_pkg::*;
  import ard_ddr5_cmd_pkg::*;

  // Violated DDR5 rule of one command (RULE5_NONE: legal). Codes 1 to 15 are slot and state
  // rules, 16 and up timing rules; doc/units/cim_ddr5.rst gives the priority.
  typedef enum logic [7:0] {
    RULE5_NONE       = 8'd0,
    RULE5_ACT_OPEN   = 8'd1,   // ACT to an open bank
    RULE5_COL_CLOSED = 8'd2,   // RD/RDA/WR/WRA to a closed bank
    RULE5_SAME_PHASE = 8'd8,   // the row and the column command on one phase
    RULE5_CMD_CODE   = 8'd10,  // command code not allowed in its slot
    RULE5_RANK       = 8'd11,  // command to a rank that is not populated or not enabled
    RULE5_PH_HELD    = 8'd12,  // command on the second phase of a two-cycle command
    RULE5_PH_SPILL   = 8'd13,  // command on phase 0 held by the last cycle's phase-3 command
    RULE5_TRCD       = 8'd16,
    RULE5_TRP        = 8'd17,  // ACT after a precharge or an auto-precharge of its bank
    RULE5_TRAS       = 8'd18,
    RULE5_TRC        = 8'd19,
    RULE5_TRTP       = 8'd20,
    RULE5_TWR        = 8'd21,  // precharge in the write recovery; RDA whose auto-precharge
                               // falls inside the write recovery of a WR of the bank
    RULE5_TCCD_S     = 8'd22,  // RD to RD, other bank group
    RULE5_TCCD_L     = 8'd23,  // RD to RD, same bank group
    RULE5_TRRD_S     = 8'd24,
    RULE5_TRRD_L     = 8'd25,
    RULE5_TWTR_S     = 8'd26,
    RULE5_TWTR_L     = 8'd27,
    RULE5_TFAW       = 8'd28,
    RULE5_TCCD_S_WR  = 8'd29,  // WR to WR, other bank group
    RULE5_TCCD_L_WR  = 8'd30,  // WR to WR, same bank group
    RULE5_TPPD       = 8'd31,  // precharge to precharge of a rank
    RULE5_TMRD       = 8'd32,  // MRW to a command other than MRW of the rank
    RULE5_TMRW       = 8'd33,  // MRW to MRW of the rank
    RULE5_RTW        = 8'd34,  // RD to WR on the data bus (any rank)
    RULE5_RANK_SW    = 8'd35   // RD or WR after a burst of another rank (rank switch)
  } cim5_rule_e;

  typedef cim5_rule_e rule5_t;

  // Width of the bank-group and rank counters: the longest of their delays at the legal maxima
  // of the DDR5 timing registers (RD to WR, CL + 8 + rtw_extra + 1, up to 263 nCK) needs one
  // bit more than the DDR4 monitor's GCW; the bank counters keep BCW (up to 389 nCK).
  // verilator lint_off UNUSEDPARAM
  // (every configuration's file list reads this package; only a DDR5 monitor uses them)
  localparam int unsigned D5_GCW = 9;

  // Burst of BL16 on the data bus, in nCK
  localparam int unsigned D5_BURST_NCK = 8;
  // verilator lint_on UNUSEDPARAM

  // Derived delays in nCK from the nCK of the earlier command's first cycle
  // (doc/units/cim_ddr5.rst, "Rules").
  typedef struct packed {
    // bank
    nck_t rc;        // ACT to ACT, same bank
    nck_t rp;        // precharge to ACT
    nck_t ras;       // ACT to precharge
    nck_t ras_rp;    // ACT to ACT after an auto-precharge that tRAS delayed: tRAS + tRP
    nck_t rcd;       // ACT to RD/WR
    nck_t rtp;       // RD to precharge
    nck_t wr;        // WR to precharge: CWL + 8 + tWR
    nck_t rtp_rp;    // RDA to ACT: tRTP + tRP
    nck_t wr_rp;     // WRA to ACT: CWL + 8 + tWR + tRP
    nck_t wr_rda;    // WR to RDA: wr - rtp, at least 0
    // bank group and rank: row
    nck_t rrd_s;
    nck_t rrd_l;
    nck_t faw;
    nck_t ppd;
    // bank group and rank: column
    nck_t ccd_s;     // RD to RD: tCCD_S, at least 8
    nck_t ccd_l;
    nck_t ccd_s_wr;  // WR to WR: tCCD_S_WR, at least 8
    nck_t ccd_l_wr;
    nck_t wtr_s;     // WR to RD: CWL + 8 + tWTR_S
    nck_t wtr_l;
    // data bus
    nck_t rd2wr;     // RD to WR, any rank: CL + 8 + rtw_extra (+1 rd_pre2) - CWL, at least 1
    nck_t rd2rd_r;   // RD to RD of another rank: 8 + rtr_rd (+1 rd_pre2)
    nck_t wr2wr_r;   // WR to WR of another rank: 8 + rtr_wr (+1 wr_pre2)
    nck_t wr2rd_r;   // WR to RD of another rank: CWL + 8 + rtr_rd (+1 wr_pre2) - CL, at least 1
    // rank
    nck_t mrd;       // MRW to another command of the rank
    nck_t mrw;       // MRW to MRW
  } cim5_dly_t;

  // Shadow state of one bank (per-phase verdicts of one counter per rule)
  typedef struct packed {
    logic  open;
    logic  ap;      // closed by RDA/WRA: a precharge is early until the auto-precharge starts
    logic  ap_rd;   // ... by an RDA (its auto-precharge waits for tRTP and tRAS only)
    busy_t wr_rda;  // RDA: its auto-precharge would fall inside the write recovery of a WR
    busy_t act_rc;  // ACT: tRC
    busy_t act_rp;  // ACT: tRP after its precharge or auto-precharge
    busy_t ras;     // precharge: tRAS
    busy_t rtp;     // precharge: tRTP
    busy_t wr;      // precharge: tWR
    busy_t rcd;     // RD/WR: tRCD
    busy_t ras_rp;  // ACT + tRAS + tRP (an auto-precharge of this cycle, in the pair rules)
  } bank5_st_t;

  typedef struct packed {
    busy_t act;     // ACT: tRRD_L
    busy_t ccd;     // RD: tCCD_L
    busy_t ccd_wr;  // WR: tCCD_L_WR
    busy_t wtr;     // RD: tWTR_L
  } bg5_st_t;

  typedef struct packed {
    busy_t act;     // ACT: tRRD_S
    busy_t faw;     // ACT: tFAW
    busy_t ppd;     // precharge: tPPD
    busy_t ccd;     // RD: tCCD_S
    busy_t ccd_wr;  // WR: tCCD_S_WR
    busy_t wtr;     // RD: tWTR_S
    busy_t rtw;     // WR: after a RD of any rank
    busy_t rsw_rd;  // RD: after a burst of another rank
    busy_t rsw_wr;  // WR: after a WR of another rank
    busy_t mrd;     // every command but MRW and NOP: tMRD
    busy_t mrw;     // MRW: tMRW
  } rank5_st_t;

  // Violation report of one command (per cycle: the earlier phase of the two; the record holds
  // the first one after the status was cleared)
  typedef struct packed {
    logic                  valid;
    logic                  col;      // 1: the column-slot command, 0: the row-slot command
    logic                  blocked;  // turned into a deselect
    d5_cmd_e               cmd;
    rule5_t                rule;
    logic [D5_RANK_W-1:0]  rank;
    logic [D5_BG_W-1:0]    bg;
    logic [D5_BA_W-1:0]    ba;
    logic [D5_PHASE_W-1:0] phase;
  } cim5_viol_t;

  // Precharge commands of the row slot
  function automatic bit d5_is_pre(input d5_cmd_e cmd);
    return (cmd == D5_PREPB) || (cmd == D5_PREAB) || (cmd == D5_PRESB);
  endfunction

  // A command waits for tMRD after an MRW of its rank: every command but MRW and NOP.
  function automatic bit d5_waits_mrd(input d5_cmd_e cmd);
    return (cmd != D5_MRW) && (cmd != D5_NOP);
  endfunction

endpackage
