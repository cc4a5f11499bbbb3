// ard_ddr5_tim_pkg: the DDR5 timing register set of one subchannel (server-ddr5) and the test
// plan's DDR5-3200 timing set.
// Function: types, constants and the range check of the values (no logic of its own). Every
// value is in nCK (DRAM clocks, four per controller cycle at DFI 1:4). The timing engine
// (ard_timing_ddr5), the command integrity monitor's DDR5 rules and the DDR5 device model of
// the testbench all read this one struct: the engine from the registers, the monitor from its
// own parity-protected copy, the model from the test's settings. The rules each value
// constrains are those of the DDR5 standard, named by the field; a field that a unit does not
// yet use is listed as such on the unit's page.
package ard_ddr5_tim_pkg;

  localparam int unsigned D5_TIM_W = 16;  // width of one timing value (nCK)

  typedef struct packed {
    // latencies
    logic [D5_TIM_W-1:0] cl;         // CAS latency (RL = CL)
    logic [D5_TIM_W-1:0] cwl;        // CAS write latency (WL = CWL = CL - 2)
    // bank
    logic [D5_TIM_W-1:0] rcd;        // ACT to RD / WR, same bank
    logic [D5_TIM_W-1:0] rp;         // PREpb / PREab / PREsb to ACT, same bank
    logic [D5_TIM_W-1:0] ras;        // ACT to PRE, same bank
    logic [D5_TIM_W-1:0] rc;         // ACT to ACT, same bank
    logic [D5_TIM_W-1:0] rtp;        // RD to PRE, same bank (RDA: auto-precharge start)
    logic [D5_TIM_W-1:0] wr;         // end of the write burst to PRE, same bank
    // column to column
    logic [D5_TIM_W-1:0] ccd_s;      // RD to RD, WR to WR, other bank group
    logic [D5_TIM_W-1:0] ccd_l;      // RD to RD, same bank group
    logic [D5_TIM_W-1:0] ccd_l_wr;   // WR to WR, same bank group
    logic [D5_TIM_W-1:0] ccd_s_wr;   // WR to WR, other bank group
    logic [D5_TIM_W-1:0] wtr_s;      // end of the write burst to RD, other bank group
    logic [D5_TIM_W-1:0] wtr_l;      // end of the write burst to RD, same bank group
    logic [D5_TIM_W-1:0] rtw_extra;  // RD to WR: gap beyond RL + BL/2 - WL (preambles, ODT)
    // row to row
    logic [D5_TIM_W-1:0] rrd_s;      // ACT to ACT, other bank group
    logic [D5_TIM_W-1:0] rrd_l;      // ACT to ACT, same bank group
    logic [D5_TIM_W-1:0] faw;        // four-activate window of a rank
    logic [D5_TIM_W-1:0] ppd;        // precharge to precharge of a rank
    // rank switch (extra gaps between column commands to different ranks)
    logic [D5_TIM_W-1:0] rtr_rd;     // RD to RD, other rank: gap beyond BL/2
    logic [D5_TIM_W-1:0] rtr_wr;     // WR to WR, other rank: gap beyond BL/2
    // refresh and mode registers (hooks of the refresh manager, the sequencer and the monitor)
    logic [D5_TIM_W-1:0] rfc;        // REFab to any command of the rank (tRFC1)
    logic [D5_TIM_W-1:0] rfcsb;      // REFsb to ACT of the refreshed banks
    logic [D5_TIM_W-1:0] refsbrd;    // REFsb to ACT of another bank of the rank
    logic [D5_TIM_W-1:0] refi;       // average refresh interval
    logic [D5_TIM_W-1:0] mrd;        // MRW to any other command of the rank
    logic [D5_TIM_W-1:0] mrw;        // MRW to MRW
    logic                rd_pre2;    // 2 nCK read preamble (adds to the read-to-write gap)
    logic                wr_pre2;    // 2 nCK write preamble (adds to the write-to-read gap)
  } d5_tim_cfg_t;
  // The timing values of d5_tim_cfg_t (cl first), ahead of the two preamble flags.
  localparam int unsigned NUM_D5_TIM_VALUES = ($bits(d5_tim_cfg_t) - 2) / D5_TIM_W;

  // Legal maxima of the DDR5 timing values (nCK; the DDR5 timing engine's page, "Legal
  // ranges"). The register file stores a larger value as its maximum, so every unit that reads
  // the register file's copy reads values within them. tRFCsb, tREFSBRD and tREFI have no
  // maximum of their own (the field).
  localparam logic [D5_TIM_W-1:0] D5_TIM_MAX_SHORT = 16'd127;  // latencies, tRCD, tWR, ...
  localparam logic [D5_TIM_W-1:0] D5_TIM_MAX_MID = 16'd255;  // tRAS, tRC, tFAW
  localparam logic [D5_TIM_W-1:0] D5_TIM_MAX_LONG = 16'd2047;  // tRFC
  localparam logic [D5_TIM_W-1:0] D5_TIM_MAX_FIELD = '1;  // tRFCsb, tREFSBRD, tREFI

  localparam d5_tim_cfg_t D5_TIM_CFG_MAX = '{
      cl: D5_TIM_MAX_SHORT,
      cwl: D5_TIM_MAX_SHORT,
      rcd: D5_TIM_MAX_SHORT,
      rp: D5_TIM_MAX_SHORT,
      ras: D5_TIM_MAX_MID,
      rc: D5_TIM_MAX_MID,
      rtp: D5_TIM_MAX_SHORT,
      wr: D5_TIM_MAX_SHORT,
      ccd_s: D5_TIM_MAX_SHORT,
      ccd_l: D5_TIM_MAX_SHORT,
      ccd_l_wr: D5_TIM_MAX_SHORT,
      ccd_s_wr: D5_TIM_MAX_SHORT,
      wtr_s: D5_TIM_MAX_SHORT,
      wtr_l: D5_TIM_MAX_SHORT,
      rtw_extra: D5_TIM_MAX_SHORT,
      rrd_s: D5_TIM_MAX_SHORT,
      rrd_l: D5_TIM_MAX_SHORT,
      faw: D5_TIM_MAX_MID,
      ppd: D5_TIM_MAX_SHORT,
      rtr_rd: D5_TIM_MAX_SHORT,
      rtr_wr: D5_TIM_MAX_SHORT,
      rfc: D5_TIM_MAX_LONG,
      rfcsb: D5_TIM_MAX_FIELD,
      refsbrd: D5_TIM_MAX_FIELD,
      refi: D5_TIM_MAX_FIELD,
      mrd: D5_TIM_MAX_SHORT,
      mrw: D5_TIM_MAX_SHORT,
      rd_pre2: 1'b1,
      wr_pre2: 1'b1
  };

  // Every timing value of t within its maximum (the contract of the register file's copy).
  // verilator lint_off UNUSEDSIGNAL
  // (the preamble flags have no maximum)
  function automatic bit d5_tim_in_range(input d5_tim_cfg_t t);
    logic [NUM_D5_TIM_VALUES-1:0][D5_TIM_W-1:0] v;
    logic [NUM_D5_TIM_VALUES-1:0][D5_TIM_W-1:0] m;
    bit ok;
    v  = t[$bits(d5_tim_cfg_t)-1-:NUM_D5_TIM_VALUES*D5_TIM_W];
    m  = D5_TIM_CFG_MAX[$bits(d5_tim_cfg_t)-1-:NUM_D5_TIM_VALUES*D5_TIM_W];
    ok = 1'b1;
    for (int i = 0; i < NUM_D5_TIM_VALUES; i++) begin
      ok &= (v[i] <= m[i]);
    end
    return ok;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Rank-level command classes answered per rank by the DDR5 timing engine (ard_timing_ddr5).
  typedef enum logic [1:0] {
    D5_RCMD_PREAB = 2'd0,  // precharge all banks of the rank
    D5_RCMD_REFAB = 2'd1,  // all-bank refresh
    D5_RCMD_MRW   = 2'd2   // mode register write
  } d5_rank_cmd_e;
  localparam int unsigned D5_NUM_RANK_CMDS = 3;

  // The test plan's DDR5-3200 timing set (tCK 0.625 ns, the 26-26-26 speed bin of DDR5-3200:
  // tAA, tRCD and tRP 16.25 ns; 16 Gb x4 devices, 1 KB page): the DDR5 standard's minimum values
  // rounded up to whole nCK (tRC 48.25 ns gives 78; the standard's own rounding would allow
  // 77). tCCD_L_WR is the larger of the standard's two same-bank-group write-to-write values
  // (the one with an internal read-modify-write). Reset value of the registers at server-ddr5
  // and the setting of the DDR5 tests; the DDR5 timing engine's unit page lists each source.
  localparam d5_tim_cfg_t D5_TIM_3200 = '{
      cl: 16'd26,
      cwl: 16'd24,
      rcd: 16'd26,
      rp: 16'd26,
      ras: 16'd52,
      rc: 16'd78,
      rtp: 16'd12,
      wr: 16'd48,
      ccd_s: 16'd8,
      ccd_l: 16'd8,
      ccd_l_wr: 16'd32,
      ccd_s_wr: 16'd8,
      wtr_s: 16'd4,
      wtr_l: 16'd16,
      rtw_extra: 16'd2,
      rrd_s: 16'd8,
      rrd_l: 16'd8,
      faw: 16'd32,
      ppd: 16'd2,
      rtr_rd: 16'd2,
      rtr_wr: 16'd2,
      rfc: 16'd472,
      rfcsb: 16'd208,
      refsbrd: 16'd48,
      refi: 16'd6240,
      mrd: 16'd23,
      mrw: 16'd8,
      rd_pre2: 1'b1,
      wr_pre2: 1'b1
  };

endpackage
