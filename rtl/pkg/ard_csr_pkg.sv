// ard_csr_pkg: the configuration that the register file drives into the controller units, as
// one struct of per-unit sub-structs, and the status and event inputs that it collects.
// Function: types, the legal maxima of the timing values and their range check. The register
// addresses, access types and reset values are defined in ard_regs_map_pkg (generated from
// nothing: hand-written next to the register file) and in doc/registers.rst. Reset values of
// the fields give a legal DDR4-3200 setting (see the test plan), so that a unit simulated
// without APB programming still runs.
package ard_csr_pkg;

  import ard_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_tim_pkg::*;

  // Register access: address, data and strobe types and access types, shared by the register
  // file (ard_regs_map_pkg) and the register packages of the units that own registers.
  typedef logic [APB_ADDR_W-1:0] reg_addr_t;
  typedef logic [APB_DATA_W-1:0] reg_data_t;
  typedef logic [APB_DATA_W/8-1:0] reg_strb_t;

  typedef enum logic [2:0] {
    ACC_NONE = 3'd0,  // unmapped: PSLVERR
    ACC_RO   = 3'd1,  // read only: a write gives PSLVERR
    ACC_RW   = 3'd2,  // read and write
    ACC_W1C  = 3'd3,  // read; writing 1 clears a bit
    ACC_WO   = 3'd4   // write only (command bits): reads 0
  } reg_access_e;

  // Address map: AXI address to line address.
  typedef struct packed {
    // Line-address bit i (0..30) takes AXI address bit sel[i]; bit 31 is always 0.
    logic [30:0][5:0]            sel;
    // BG, BA and rank hashing: line bg[b] ^= ^(row & bg_xor_mask[b]); BA and rank likewise.
    logic [BG_W-1:0][ROW_W-1:0]   bg_xor_mask;
    logic [RANK_W-1:0][ROW_W-1:0] rank_xor_mask;
    logic [BA_W-1:0][ROW_W-1:0]   ba_xor_mask;
    // Mapped window, in 1 MiB units of the AXI address: base <= addr[39:20] <= limit.
    logic [19:0]                 win_base;
    logic [19:0]                 win_limit;
  } amap_cfg_t;

  // DRAM timing, every value in nCK (DRAM clocks).
  typedef struct packed {
    logic [TIM_W-1:0] cl;
    logic [TIM_W-1:0] cwl;
    logic [TIM_W-1:0] al;
    logic [TIM_W-1:0] pl;        // CA parity latency, added to RL and WL when parity is on
    logic [TIM_W-1:0] rcd;
    logic [TIM_W-1:0] rp;
    logic [TIM_W-1:0] ras;
    logic [TIM_W-1:0] rc;
    logic [TIM_W-1:0] rtp;
    logic [TIM_W-1:0] wr;
    logic [TIM_W-1:0] ccd_s;
    logic [TIM_W-1:0] ccd_l;
    logic [TIM_W-1:0] rrd_s;
    logic [TIM_W-1:0] rrd_l;
    logic [TIM_W-1:0] wtr_s;
    logic [TIM_W-1:0] wtr_l;
    logic [TIM_W-1:0] faw;
    logic [TIM_W-1:0] rfc;
    logic [TIM_W-1:0] refi;
    logic [TIM_W-1:0] xp;
    logic [TIM_W-1:0] xs;
    logic [TIM_W-1:0] mrd;
    logic [TIM_W-1:0] mod;
    logic [TIM_W-1:0] zqcs;
    logic [TIM_W-1:0] zqcl;
    logic [TIM_W-1:0] cke;
    logic [TIM_W-1:0] cksre;
    logic [TIM_W-1:0] cksrx;
    logic [TIM_W-1:0] rtr_rd;    // extra gap between reads to different ranks
    logic [TIM_W-1:0] rtr_wr;    // extra gap between writes to different ranks
    logic [TIM_W-1:0] rtw_extra; // extra read-to-write gap beyond RL + 4 + 2 - WL
    logic [TIM_W-1:0] wr_crc_dm; // extra write recovery with write CRC on
    logic             rd_pre2;   // 2 nCK read preamble
    logic             wr_pre2;   // 2 nCK write preamble
  } tim_cfg_t;
  // The timing values of tim_cfg_t (cl first), ahead of the two preamble flags.
  localparam int unsigned NUM_TIM_VALUES = ($bits(tim_cfg_t) - 2) / TIM_W;

  // Legal maxima of the timing values (nCK; the timing engine's page, "Legal ranges"). The
  // register file stores a larger value as its maximum, so every unit that reads the register
  // file's copy reads values within them. PL and tREFI have no maximum of their own (the field).
  localparam logic [TIM_W-1:0] TIM_MAX_SHORT = 16'd63;  // latencies, tRCD, tRP, tWR, tCCD, ...
  localparam logic [TIM_W-1:0] TIM_MAX_FAW = 16'd127;
  localparam logic [TIM_W-1:0] TIM_MAX_MID = 16'd255;  // tRAS, tRC, tMOD, tZQCS
  localparam logic [TIM_W-1:0] TIM_MAX_LONG = 16'd2047;  // tRFC (tRFC2, tRFC4), tXS, tZQCL
  localparam logic [TIM_W-1:0] TIM_MAX_FIELD = '1;  // PL, tREFI

  localparam tim_cfg_t TIM_CFG_MAX = '{
      cl: TIM_MAX_SHORT,
      cwl: TIM_MAX_SHORT,
      al: TIM_MAX_SHORT,
      pl: TIM_MAX_FIELD,
      rcd: TIM_MAX_SHORT,
      rp: TIM_MAX_SHORT,
      ras: TIM_MAX_MID,
      rc: TIM_MAX_MID,
      rtp: TIM_MAX_SHORT,
      wr: TIM_MAX_SHORT,
      ccd_s: TIM_MAX_SHORT,
      ccd_l: TIM_MAX_SHORT,
      rrd_s: TIM_MAX_SHORT,
      rrd_l: TIM_MAX_SHORT,
      wtr_s: TIM_MAX_SHORT,
      wtr_l: TIM_MAX_SHORT,
      faw: TIM_MAX_FAW,
      rfc: TIM_MAX_LONG,
      refi: TIM_MAX_FIELD,
      xp: TIM_MAX_SHORT,
      xs: TIM_MAX_LONG,
      mrd: TIM_MAX_SHORT,
      mod: TIM_MAX_MID,
      zqcs: TIM_MAX_MID,
      zqcl: TIM_MAX_LONG,
      cke: TIM_MAX_SHORT,
      cksre: TIM_MAX_SHORT,
      cksrx: TIM_MAX_SHORT,
      rtr_rd: TIM_MAX_SHORT,
      rtr_wr: TIM_MAX_SHORT,
      rtw_extra: TIM_MAX_SHORT,
      wr_crc_dm: TIM_MAX_SHORT,
      rd_pre2: 1'b1,
      wr_pre2: 1'b1
  };

  // Every timing value of t within its maximum (the contract of the register file's copy).
  // verilator lint_off UNUSEDSIGNAL
  // (the preamble flags have no maximum)
  function automatic bit tim_in_range(input tim_cfg_t t);
    logic [NUM_TIM_VALUES-1:0][TIM_W-1:0] v;
    logic [NUM_TIM_VALUES-1:0][TIM_W-1:0] m;
    bit ok;
    v  = t[$bits(tim_cfg_t)-1-:NUM_TIM_VALUES*TIM_W];
    m  = TIM_CFG_MAX[$bits(tim_cfg_t)-1-:NUM_TIM_VALUES*TIM_W];
    ok = 1'b1;
    for (int i = 0; i < NUM_TIM_VALUES; i++) begin
      ok &= (v[i] <= m[i]);
    end
    return ok;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // DFI and DRAM mode.
  typedef struct packed {
    logic [TIM_W-1:0]                   tphy_wrlat;   // WR command phase to dfi_wrdata_en, phases
    logic [TIM_W-1:0]                   trddata_en;   // RD command phase to dfi_rddata_en, phases
    logic [TIM_W-1:0]                   tphy_rdlat;   // dfi_rddata_en to dfi_rddata_valid, phases
    logic [MAX_RANKS-1:0][MAX_RANKS-1:0] wr_odt_map;  // [target rank] -> ODT ranks on a write
    logic [MAX_RANKS-1:0][MAX_RANKS-1:0] rd_odt_map;  // [target rank] -> ODT ranks on a read
    logic                               ca_parity_en;
    logic                               wr_crc_en;
    logic                               gear_down_en;
    logic                               init_skip;    // DRAM initialized outside the controller
    logic [MAX_RANKS-1:0]               rank_en;      // populated ranks
  } dfi_cfg_t;

  // Scheduler.
  typedef struct packed {
    logic [6:0]  wr_hi_wm;       // write-queue level that starts a write batch
    logic [6:0]  wr_lo_wm;       // write-queue level that ends a write batch
    logic [6:0]  rd_min_batch;   // reads before a switch to writes, when reads are waiting
    logic [6:0]  wr_min_batch;   // writes before a switch to reads, when writes are waiting
    logic [11:0] starve_cap;     // cycles a request may wait before it is served first
    page_policy_e page_policy;
    logic [3:0]  page_hist_thr;  // adaptive policy: hits of the last 8 accesses to keep open
    logic [3:0]  rsv_rmw;        // read-queue entries reserved for RMW reads (at least 1)
    logic [3:0]  rsv_scrub;      // read-queue entries reserved for scrub reads (at least 1)
    logic [11:0] wr_retire_dly;  // cycles after a write's data left before it retires
    logic [11:0] starve_prep;    // wait at which a request's bank is prepared ahead of the cap
  } sched_cfg_t;

  // QoS and bandwidth credits per port.
  typedef struct packed {
    logic [MAX_PORTS-1:0][QOS_LVL_W-1:0] port_prio;    // added to AxQOS, saturating at 15
    logic [7:0]                          aging_step;   // cycles of waiting per priority step
    logic [MAX_PORTS-1:0][7:0]           credit_rate;  // credits added every 16 cycles
    logic [MAX_PORTS-1:0][11:0]          credit_max;   // credit ceiling (lines)
    logic                                credit_en;
  } qos_cfg_t;

  // ECC and error handling.
  typedef struct packed {
    logic       ecc_en;         // check and correct on reads
    logic       addr_fold_en;   // fold the line address into the code
    logic [3:0] retry_max;      // retries of an ADDR or UE read before SLVERR
    logic       demand_scrub_en;
    logic [7:0] ce_threshold;   // device CE count that marks a device failed
  } ecc_cfg_t;

  // Refresh and power (ard_refresh).
  typedef enum logic [1:0] {
    FGR_1X = 2'd0,  // tREFI, tRFC1
    FGR_2X = 2'd1,  // tREFI / 2, tRFC2
    FGR_4X = 2'd2   // tREFI / 4, tRFC4
  } fgr_mode_e;

  typedef struct packed {
    logic             ref_en;
    logic [3:0]       ref_postpone_max;  // up to 8 by DDR4
    logic [3:0]       ref_pullin_max;    // up to 8 by DDR4
    logic [4:0]       ref_postpone_2x;   // 2x mode, REFs of the mode: up to 16 by DDR4
    logic [4:0]       ref_pullin_2x;     // 2x mode: up to 16 by DDR4
    logic [5:0]       ref_postpone_4x;   // 4x mode, REFs of the mode: up to 32 by DDR4
    logic [5:0]       ref_pullin_4x;     // 4x mode: up to 32 by DDR4
    fgr_mode_e        fgr_mode;          // fine-granularity refresh mode (as programmed in MR3)
    logic             temp_2x;           // high temperature: refresh at twice the rate
    logic             zq_en;             // periodic ZQCS
    logic             zq_srx_long;       // ZQCL after self-refresh exit (else ZQCS)
    logic             sr_clk_dis;        // DRAM clock disabled while every rank self-refreshes
    logic             lp_pd_en;          // DFI low-power handshake in power-down
    logic             lp_sr_en;          // DFI low-power handshake in self-refresh
    logic             quiesce_sr;        // a quiesce ends in self-refresh
    logic [31:0]      zq_interval;       // cycles between ZQCS
    logic [15:0]      pd_idle;           // idle cycles before precharge power-down, 0 = off
    logic [23:0]      sr_idle;           // idle cycles before self-refresh, 0 = off
    logic [15:0]      ref_idle;          // idle cycles before a postponed or pulled-in REF
    logic [TIM_W-1:0] rfc2;              // tRFC2 (nCK), 2x mode
    logic [TIM_W-1:0] rfc4;              // tRFC4 (nCK), 4x mode
    logic [3:0]       lp_wakeup_pd;      // dfi_lp_wakeup in power-down
    logic [3:0]       lp_wakeup_sr;      // dfi_lp_wakeup in self-refresh
    logic [15:0]      lp_tmo;            // cycles from dfi_lp_*_req to dfi_lp_ack, 0 = off
    logic [31:0]      quiesce_tmo;       // cycles from quiesce request to ack, 0 = off
    logic [15:0]      xsdll;             // tXSDLL (nCK): SRX to the first RD or WR of the rank
  } ref_cfg_t;

  // Diagnostic error injection kinds (inject_cfg_t.kind), as in doc/registers.rst.
  localparam logic [3:0] INJ_PIN = 4'd0;  // write data symbol of one pin
  localparam logic [3:0] INJ_DEVICE = 4'd1;  // write data symbols of one device
  localparam logic [3:0] INJ_ADDR = 4'd2;  // folded address byte
  localparam logic [3:0] INJ_CA_PARITY = 4'd3;  // CA parity (command monitor)
  localparam logic [3:0] INJ_CRC = 4'd4;  // write CRC of one device
  localparam logic [3:0] INJ_WBUF = 4'd5;  // write-buffer bits
  localparam logic [3:0] INJ_PORT_PARITY = 4'd6;  // W-channel parity at port `device`
  localparam logic [3:0] INJ_MON_RULE = 4'd7;  // monitor rule (command monitor)
  localparam logic [3:0] INJ_TIMING_PARITY = 4'd8;  // timing-copy parity (command monitor)
  localparam logic [3:0] INJ_RD_ORDER = 4'd9;  // DDR5 read capture: half 0 kept from syndromes

  // Diagnostic error injection (write path, port, monitor).
  typedef struct packed {
    logic        en;
    logic [3:0]  kind;        // see doc/registers.rst
    logic [6:0]  pin;
    logic [4:0]  device;
    logic [7:0]  pattern;
    logic        once;
    logic        addr_match;  // write-path kinds: only writes to `addr`
    line_addr_t  addr;
    logic [15:0] skip;        // write-path and port kinds: eligible writes passed over first
  } inject_cfg_t;

  typedef struct packed {
    amap_cfg_t   amap;
    tim_cfg_t    tim;
    dfi_cfg_t    dfi;
    sched_cfg_t  sched;
    qos_cfg_t    qos;
    ecc_cfg_t    ecc;
    ref_cfg_t    refr;
    inject_cfg_t inject;
    // server-ddr5 only (constant in the DDR4 configurations): the DDR5 timing set of both
    // subchannels and the DDR5 address map (doc/units/ddr5.rst, doc/registers.rst)
    d5_tim_cfg_t    d5_tim;
    ddr5_amap_cfg_t d5_amap;
  } csr_cfg_t;

  // Event pulses from the units into the register file (counters and interrupt status).
  typedef struct packed {
    logic [3:0] rd_beats;   // DFI read data beats this cycle (0..8)
    logic [3:0] wr_beats;   // DFI write data beats this cycle (0..8, CRC beats excluded)
    logic       act;
    logic       pre;        // PRE, PREA or auto-precharge
    logic       rd;
    logic       wr;
    logic       row_hit;    // a column command issued without an ACT of its own
    logic       fwd;        // read served by forwarding from the write buffer
    logic       ecc_ce;
    logic       ecc_ue;
    logic       ecc_addr;
    logic       wbuf_ce;    // write-buffer SEC-DED single-bit corrected
    logic       wbuf_ue;    // write-buffer SEC-DED double-bit
    logic       enc_par_err;// parity mismatch at the encoder
    logic       port_par_err;
    logic       rd_valid_err; // missing or extra dfi_rddata_valid
  } csr_event_t;

  // Reset value of the whole configuration: the test plan's DDR4-3200 (22-22-22) timing set for
  // 8 Gb devices and the default address map of the configuration (BG bits right above the line
  // offset, so that consecutive lines alternate bank groups).
  // verilator lint_off UNUSEDSIGNAL
  // (the defaults depend on a few fields of the configuration only)
  function automatic csr_cfg_t csr_cfg_default(input cfg_t cfg);
    csr_cfg_t c;
    int unsigned offs;
    int unsigned row_bits;
    int unsigned bit_pos;
    c = '0;
    offs     = cfg.OFFS_W;
    row_bits = (cfg.DEV_W == 4) ? 17 : 16;  // 8 Gb: 128K rows (x4), 64K rows (x8)
    // Address map. A selector of 63 (outside the AXI address) gives a constant 0.
    for (int i = 0; i < 31; i++) begin
      c.amap.sel[i] = 6'd63;
    end
    bit_pos = offs;
    for (int i = 0; i < BG_W; i++) begin
      c.amap.sel[27+i] = 6'(bit_pos);
      bit_pos++;
    end
    for (int i = 0; i < COL_W; i++) begin
      c.amap.sel[i] = 6'(bit_pos);
      bit_pos++;
    end
    for (int i = 0; i < BA_W; i++) begin
      c.amap.sel[25+i] = 6'(bit_pos);
      bit_pos++;
    end
    for (int i = 0; i < row_bits; i++) begin
      c.amap.sel[7+i] = 6'(bit_pos);
      bit_pos++;
    end
    for (int i = 0; i < $clog2(cfg.NUM_RANKS); i++) begin
      c.amap.sel[29+i] = 6'(bit_pos);
      bit_pos++;
    end
    // Bank and bank-group hashing with the row: the parity of the even row bits flips BA[0] and
    // BG[1], that of the odd row bits BA[1] and BG[0]. Streams whose addresses differ only in
    // row bits (regions a power of two apart) then use different banks at the same offset, and
    // the rows of one bank rotate over the banks. Each map stays a bijection for a given row.
    c.amap.ba_xor_mask[0] = 18'h15555;
    c.amap.ba_xor_mask[1] = 18'h2AAAA;
    c.amap.bg_xor_mask[0] = 18'h2AAAA;
    c.amap.bg_xor_mask[1] = 18'h15555;
    c.amap.win_base  = 20'd0;
    c.amap.win_limit = 20'((64'd1 << (bit_pos - 20)) - 1);
    // DRAM timing (nCK at 0.625 ns).
    c.tim.cl        = 16'd22;
    c.tim.cwl       = 16'd16;
    c.tim.al        = 16'd0;
    c.tim.pl        = 16'd6;
    c.tim.rcd       = 16'd22;
    c.tim.rp        = 16'd22;
    c.tim.ras       = 16'd52;
    c.tim.rc        = 16'd74;
    c.tim.rtp       = 16'd12;
    c.tim.wr        = 16'd24;
    c.tim.ccd_s     = 16'd4;
    c.tim.ccd_l     = 16'd8;
    c.tim.rrd_s     = 16'd4;
    c.tim.rrd_l     = 16'd8;
    c.tim.wtr_s     = 16'd4;
    c.tim.wtr_l     = 16'd12;
    c.tim.faw       = (cfg.DEV_W == 4) ? 16'd16 : 16'd34;
    c.tim.rfc       = 16'd560;
    c.tim.refi      = 16'd12480;
    c.tim.xp        = 16'd10;
    c.tim.xs        = 16'd576;
    c.tim.mrd       = 16'd10;
    c.tim.mod       = 16'd24;
    c.tim.zqcs      = 16'd128;
    c.tim.zqcl      = 16'd512;
    c.tim.cke       = 16'd8;
    c.tim.cksre     = 16'd16;
    c.tim.cksrx     = 16'd16;
    c.tim.rtr_rd    = 16'd2;
    c.tim.rtr_wr    = 16'd2;
    c.tim.rtw_extra = 16'd0;
    c.tim.wr_crc_dm = 16'd6;
    c.tim.rd_pre2   = 1'b0;
    c.tim.wr_pre2   = 1'b0;
    // DFI: the PHY adds 2 nCK on both directions (see doc/integration.rst).
    c.dfi.tphy_wrlat   = 16'd14;  // WL - 2
    c.dfi.trddata_en   = 16'd20;  // RL - 2
    c.dfi.tphy_rdlat   = 16'd8;
    for (int r = 0; r < MAX_RANKS; r++) begin
      c.dfi.wr_odt_map[r] = MAX_RANKS'(1) << r;
      c.dfi.rd_odt_map[r] = '0;
    end
    c.dfi.ca_parity_en = 1'b0;
    c.dfi.wr_crc_en    = 1'b0;
    c.dfi.gear_down_en = 1'b0;
    c.dfi.init_skip    = 1'b0;
    c.dfi.rank_en      = MAX_RANKS'((1 << cfg.NUM_RANKS) - 1);
    // Scheduler.
    // Batches long enough to amortize the read/write turnarounds: a write batch starts at 3/4 of
    // the write queue after at least one read queue's worth of reads (64 at server-rdimm) and
    // runs for at least half a write queue (32) down to 1/8 of it.
    c.sched.wr_hi_wm      = 7'((cfg.WRQ_DEPTH * 3) / 4);
    c.sched.wr_lo_wm      = 7'(cfg.WRQ_DEPTH / 8);
    c.sched.rd_min_batch  = 7'(cfg.RDQ_DEPTH);
    c.sched.wr_min_batch  = 7'(cfg.WRQ_DEPTH / 2);
    c.sched.starve_cap    = 12'd128;
    c.sched.starve_prep   = 12'd96;
    c.sched.page_policy   = PAGE_ADAPTIVE;
    c.sched.page_hist_thr = 4'd2;
    c.sched.rsv_rmw       = (cfg.RDQ_DEPTH >= 16) ? 4'd2 : 4'd1;
    c.sched.rsv_scrub     = 4'd1;
    c.sched.wr_retire_dly = 12'd16;
    // QoS.
    for (int p = 0; p < MAX_PORTS; p++) begin
      c.qos.port_prio[p]   = '0;
      c.qos.credit_rate[p] = 8'd16;
      c.qos.credit_max[p]  = 12'd256;
    end
    c.qos.aging_step = 8'd16;
    c.qos.credit_en  = 1'b0;
    // ECC.
    c.ecc.ecc_en          = 1'b1;
    c.ecc.addr_fold_en    = 1'b1;
    c.ecc.retry_max       = 4'd2;
    c.ecc.demand_scrub_en = 1'b0;
    c.ecc.ce_threshold    = 8'd16;
    // Refresh and power.
    c.refr.ref_en           = 1'b1;
    c.refr.ref_postpone_max = 4'd8;
    c.refr.ref_pullin_max   = 4'd8;
    c.refr.ref_postpone_2x  = 5'd16;
    c.refr.ref_pullin_2x    = 5'd16;
    c.refr.ref_postpone_4x  = 6'd32;
    c.refr.ref_pullin_4x    = 6'd32;
    c.refr.zq_interval      = 32'd51_200_000;  // 128 ms at 400 MHz
    c.refr.pd_idle          = 16'd0;
    c.refr.sr_idle          = 24'd0;
    c.refr.ref_idle         = 16'd256;
    c.refr.fgr_mode         = FGR_1X;
    c.refr.temp_2x          = 1'b0;
    c.refr.zq_en            = 1'b1;
    c.refr.zq_srx_long      = 1'b1;
    c.refr.sr_clk_dis       = 1'b0;
    c.refr.lp_pd_en         = 1'b0;
    c.refr.lp_sr_en         = 1'b0;
    c.refr.quiesce_sr       = 1'b0;
    c.refr.rfc2             = 16'd416;  // 260 ns, 8 Gb
    c.refr.rfc4             = 16'd256;  // 160 ns, 8 Gb
    c.refr.lp_wakeup_pd     = 4'd2;
    c.refr.lp_wakeup_sr     = 4'd8;
    c.refr.lp_tmo           = 16'd256;
    c.refr.quiesce_tmo      = 32'd400_000;  // 1 ms at 400 MHz
    c.refr.xsdll            = 16'd1024;  // tDLLK of DDR4-3200
    c.inject = '0;
    // server-ddr5: the test plan's DDR5-3200 timing set and the default DDR5 map (the DDR5
    // fields of a DDR4 configuration are zero and have no register).
    c.d5_tim  = '0;
    c.d5_amap = '0;
    if (cfg.PROTO == PROTO_DDR5) begin
      c.d5_tim  = D5_TIM_3200;
      c.d5_amap = ddr5_amap_default(ddr5_cfg_of(cfg));
      // The DDR4 fields that a DDR5 channel also reads take DDR5 values. DFI latencies for
      // CL 26 / CWL 24 with the test PHY's 2 nCK each way (doc/integration.rst, "DFI timing
      // parameters": tphy_wrlat = WL - 2, trddata_en = RL - 2; DDR5 has no AL and no PL).
      c.dfi.tphy_wrlat = D5_TIM_3200.cwl - 16'd2;
      c.dfi.trddata_en = D5_TIM_3200.cl - 16'd2;
      c.dfi.tphy_rdlat = 16'd8;
      // Refresh: tREFI 3.9 us and tRFC1 of the DDR5 set; the DDR5 standard allows 4 REFab
      // postponed and 4 pulled in at the normal rate (8 of each in fine-granularity mode).
      c.tim.refi             = D5_TIM_3200.refi;
      c.tim.rfc              = D5_TIM_3200.rfc;
      c.refr.ref_postpone_max = 4'd4;
      c.refr.ref_pullin_max   = 4'd4;
      c.refr.ref_postpone_2x  = 5'd8;
      c.refr.ref_pullin_2x    = 5'd8;
    end
    return c;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
