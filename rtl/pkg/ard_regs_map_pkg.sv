// ard_regs_map_pkg: the APB register map of Arbor-DDRC (doc/registers.rst).
// Function: byte addresses of every register (32-bit registers on word addresses of a 4 KiB
// space), access types, the packing of the configuration struct ard_csr_pkg::csr_cfg_t into
// registers (cfg_read / cfg_write, one case over the address each). Registers owned by a unit
// (status, commands, logs, tables) are defined in that unit's register package
// (ard_cim_regs_pkg, ard_refresh_regs_pkg, ard_scrub_regs_pkg, ard_safety_regs_pkg,
// ard_port_regs_pkg): their
// access types come from there and their read data from the unit. Reset values of the
// configuration registers are cfg_read(csr_cfg_default(CFG), addr), so they equal the shared
// defaults by construction.
package ard_regs_map_pkg;

  import ard_pkg::*;
  import ard_ecc_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_tim_pkg::*;
  import ard_csr_pkg::*;
  import ard_cim_regs_pkg::*;
  import ard_refresh_regs_pkg::*;
  import ard_scrub_regs_pkg::*;
  import ard_safety_regs_pkg::*;
  import ard_port_regs_pkg::*;

  localparam reg_data_t ARD_ID = 32'h4152_4443;  // "ARDC"
  localparam reg_data_t ARD_VERSION = 32'h0001_0000;  // major 1, minor 0

  // Register byte addresses (word aligned).
  typedef enum logic [APB_ADDR_W-1:0] {
    REG_ID = 12'h000,
    REG_VERSION = 12'h004,
    REG_HWCFG0 = 12'h008,
    REG_HWCFG1 = 12'h00C,
    REG_CTRL = 12'h010,
    REG_IRQ_STATUS = 12'h020,
    REG_IRQ_ENABLE = 12'h024,
    REG_IRQ_TEST = 12'h028,
    REG_PERF_BASE = 12'h040,  // NUM_PERF consecutive counters
    REG_AMAP_SEL_BASE = 12'h100,  // 7 registers, 0x100 .. 0x118
    REG_AMAP_BG_XOR0 = 12'h120,
    REG_AMAP_BG_XOR1 = 12'h124,
    REG_AMAP_RANK_XOR0 = 12'h128,
    REG_AMAP_RANK_XOR1 = 12'h12C,
    REG_AMAP_WIN_BASE = 12'h130,
    REG_AMAP_WIN_LIMIT = 12'h134,
    REG_AMAP_BA_XOR0 = 12'h138,
    REG_AMAP_BA_XOR1 = 12'h13C,
    REG_D5_TIM_BASE = 12'hE00,  // server-ddr5: d5_tim_cfg_t, one field per register
    REG_D5_AMAP_BASE = 12'hD00,  // server-ddr5: ddr5_amap_cfg_t
    REG_TIM_BASE = 12'h200,
    REG_TIM_PREAMBLE = 12'h280,  // [0] rd_pre2, [1] wr_pre2
    REG_DFI_TPHY_WRLAT = 12'h300,
    REG_DFI_TRDDATA_EN = 12'h304,
    REG_DFI_TPHY_RDLAT = 12'h308,
    REG_DFI_ODT = 12'h30C,  // [15:0] wr_odt_map, [31:16] rd_odt_map
    REG_DFI_CTRL = 12'h310,
    REG_SCHED_WM = 12'h340,  // [6:0] hi, [14:8] lo, [22:16] rd, [30:24] wr
    REG_SCHED_CTRL = 12'h344,
    REG_SCHED_RETIRE = 12'h348,  // [11:0] wr_retire_dly
    REG_QOS_CTRL = 12'h380,  // [15:0] port_prio, [23:16] aging, [24] en
    REG_QOS_CREDIT_BASE = 12'h390,  // per port: [7:0] rate, [27:16] max
    REG_ECC_CTRL = 12'h3C0,
    REG_REF_CTRL = 12'h400,
    REG_REF_ZQ_INTERVAL = 12'h404,
    REG_REF_PD_IDLE = 12'h408,
    REG_REF_SR_IDLE = 12'h40C,
    REG_REF_RFC = 12'h410,  // [15:0] tRFC2, [31:16] tRFC4
    REG_REF_LP = 12'h414,  // [3:0] wakeup in power-down, [7:4] in self-refresh, [31:16] timeout
    REG_REF_QUIESCE_TMO = 12'h418,
    REG_REF_IDLE = 12'h41C,  // [15:0] idle cycles before a postponed or pulled-in REF
    REG_REF_XSDLL = 12'h420,  // [15:0] tXSDLL (nCK): SRX to the first RD or WR
    REG_REF_LIMIT = 12'h424,  // postponement and pull-in limits of the 2x and 4x modes
    REG_INJ_CTRL = 12'h440,
    REG_INJ_ADDR = 12'h444,  // line address of the address match
    REG_INJ_SKIP = 12'h448  // [15:0] eligible writes passed over before the first injection
  } reg_addr_e;

  // -------------------------------------------------------------------------------------------
  // Fields of the control, interrupt and performance-counter registers
  // -------------------------------------------------------------------------------------------
  // CTRL fields
  typedef enum int unsigned {
    CTRL_PERF_FREEZE_BIT = 0,  // RW: counters hold their value
    CTRL_PERF_CLEAR_BIT = 1,  // WO: counters and snapshot to 0
    CTRL_PERF_SNAP_BIT = 2,  // WO: copy all counters to the snapshot
    CTRL_UNIT_CH_LSB = 8  // RW with more than one channel: channel of the unit registers
  } ctrl_bit_e;
  // CTRL.UNIT_CH: the channel whose command monitor, refresh manager, scrub unit and device
  // CE counters and marks a unit-register access reaches (a flop only with two channels).
  localparam int unsigned UNIT_CH_W = $clog2(MAX_CH);

  // HWCFG0 fields added for the protocol and the channel count (bits 15:12; 0 in the DDR4
  // configurations, whose value is unchanged).
  localparam int unsigned HWCFG0_PROTO_LSB = 12;  // [13:12] PROTO_DDR4 0, PROTO_DDR5 1
  localparam int unsigned HWCFG0_CH_LSB = 14;  // [15:14] channels - 1

  // Interrupt status bits (one per error event of csr_event_t).
  // Bits 0..7 come from the error events of csr_event_t (ard_perf_counters), bits 8..31 are
  // pulses from the units (NUM_UNIT_IRQ, in the order below; bits 20..31 are reserved and read
  // 0 unless set through IRQ_TEST).
  localparam int unsigned NUM_IRQ = 32;
  localparam int unsigned NUM_EVENT_IRQ = 8;
  localparam int unsigned NUM_UNIT_IRQ = NUM_IRQ - NUM_EVENT_IRQ;
  typedef enum int unsigned {
    IRQ_ECC_CE = 0,
    IRQ_ECC_UE = 1,
    IRQ_ECC_ADDR = 2,
    IRQ_WBUF_CE = 3,
    IRQ_WBUF_UE = 4,
    IRQ_ENC_PAR = 5,
    IRQ_PORT_PAR = 6,
    IRQ_RD_VALID = 7,
    IRQ_FAULT = 8,  // fault collector: an enabled fault status bit was set
    IRQ_ELOG = 9,  // error log: a new record
    IRQ_DEV_MARK = 10,  // a device was marked failed
    IRQ_SCRUB_DONE = 11,  // patrol-scrub pass done
    IRQ_ECC_INIT_DONE = 12,  // ECC initialization fill done
    IRQ_INIT_DONE = 13,  // DFI initialization list done
    IRQ_ALERT = 14,  // ALERT_n recovery done
    IRQ_CIM = 15,  // command monitor violation
    IRQ_SEC_DENY = 16,  // secure region: an access was denied
    IRQ_MARK_REFUSED = 17,  // automatic device marking refused a mark that leaves no margin
    IRQ_DEGRADED = 18,  // a mark that leaves no check symbol for detection came into force
    IRQ_FAILSAFE = 19  // the fail-safe state was entered after a fatal fault
  } irq_bit_e;

  // Performance counters, in address order from REG_PERF_BASE.
  localparam int unsigned NUM_PERF = 9;
  typedef enum int unsigned {
    PERF_CYCLES = 0,
    PERF_RD_BEATS = 1,
    PERF_WR_BEATS = 2,
    PERF_ACT = 3,
    PERF_PRE = 4,
    PERF_RD = 5,
    PERF_WR = 6,
    PERF_ROW_HIT = 7,
    PERF_FWD = 8
  } perf_idx_e;
  localparam reg_addr_t REG_PERF_LAST = REG_PERF_BASE + reg_addr_t'(4 * (NUM_PERF - 1));

  // -------------------------------------------------------------------------------------------
  // Configuration (csr_cfg_t)
  // -------------------------------------------------------------------------------------------
  // Address map: AMAP_SEL<k> holds the selectors of line bits 5k .. 5k+4, 6 bits each.
  localparam int unsigned AMAP_SEL_PER_REG = 5;
  localparam int unsigned AMAP_SEL_W = 6;

  // Timing: one 16-bit value in nCK per register, in the order of tim_cfg_t.
  localparam int unsigned NUM_TIM = 32;
  typedef enum int unsigned {
    TIM_CL = 0,
    TIM_CWL = 1,
    TIM_AL = 2,
    TIM_PL = 3,
    TIM_RCD = 4,
    TIM_RP = 5,
    TIM_RAS = 6,
    TIM_RC = 7,
    TIM_RTP = 8,
    TIM_WR = 9,
    TIM_CCD_S = 10,
    TIM_CCD_L = 11,
    TIM_RRD_S = 12,
    TIM_RRD_L = 13,
    TIM_WTR_S = 14,
    TIM_WTR_L = 15,
    TIM_FAW = 16,
    TIM_RFC = 17,
    TIM_REFI = 18,
    TIM_XP = 19,
    TIM_XS = 20,
    TIM_MRD = 21,
    TIM_MOD = 22,
    TIM_ZQCS = 23,
    TIM_ZQCL = 24,
    TIM_CKE = 25,
    TIM_CKSRE = 26,
    TIM_CKSRX = 27,
    TIM_RTR_RD = 28,
    TIM_RTR_WR = 29,
    TIM_RTW_EXTRA = 30,
    TIM_WR_CRC_DM = 31
  } tim_idx_e;
  localparam reg_addr_t REG_TIM_LAST = REG_TIM_BASE + reg_addr_t'(4 * (NUM_TIM - 1));
  // server-ddr5 timing registers: the 27 values of d5_tim_cfg_t in field order (cl first), one
  // per register from REG_D5_TIM_BASE, then one register with the two preamble bits.
  localparam int unsigned NUM_D5_TIM = 27;
  localparam reg_addr_t REG_D5_TIM_PREAMBLE = REG_D5_TIM_BASE + reg_addr_t'(4 * NUM_D5_TIM);
  localparam reg_addr_t REG_D5_TIM_LAST = REG_D5_TIM_PREAMBLE;  // [0] rd_pre2, [1] wr_pre2
  localparam int unsigned D5_TIM_VALUES_W = NUM_D5_TIM * D5_TIM_W;  // the values, cl first

  // server-ddr5 address map registers (ddr5_amap_cfg_t), from REG_D5_AMAP_BASE: six selector
  // registers of five 6-bit selectors each (line-address bits 5k .. 5k+4), then one register
  // per remaining field, bank-group, bank and rank masks in index order.
  localparam int unsigned D5_AMAP_SEL_REGS = DDR5_AMAP_SEL_BITS / AMAP_SEL_PER_REG;
  localparam reg_addr_t REG_D5_AMAP_SEL_LAST =
      REG_D5_AMAP_BASE + reg_addr_t'(4 * (D5_AMAP_SEL_REGS - 1));
  localparam reg_addr_t REG_D5_AMAP_SUBCH_SEL = 12'hD18;  // [5:0] subch_sel
  localparam reg_addr_t REG_D5_AMAP_SUBCH_XOR = 12'hD1C;  // [31:0] subch_xor_mask
  localparam reg_addr_t REG_D5_AMAP_BG_XOR0 = 12'hD20;  // [16:0] bg_xor_mask[0], [1] +4, [2] +8
  localparam reg_addr_t REG_D5_AMAP_BA_XOR0 = 12'hD2C;  // [16:0] ba_xor_mask[0], [1] +4
  localparam reg_addr_t REG_D5_AMAP_RANK_XOR = 12'hD34;  // [16:0] rank_xor_mask[0]
  localparam reg_addr_t REG_D5_AMAP_WIN_BASE = 12'hD38;  // [19:0] win_base
  localparam reg_addr_t REG_D5_AMAP_WIN_LIMIT = 12'hD3C;  // [19:0] win_limit
  localparam reg_addr_t REG_D5_AMAP_LAST = REG_D5_AMAP_WIN_LIMIT;

  // DFI
  typedef enum int unsigned {
    DFI_CTRL_CA_PARITY_BIT = 0,
    DFI_CTRL_WR_CRC_BIT = 1,
    DFI_CTRL_GEAR_DOWN_BIT = 2,
    DFI_CTRL_INIT_SKIP_BIT = 3,
    DFI_CTRL_RANK_EN_LSB = 8  // [11:8]
  } dfi_ctrl_bit_e;

  // QoS credit registers, one per port.
  localparam reg_addr_t REG_QOS_CREDIT_LAST =
      REG_QOS_CREDIT_BASE + reg_addr_t'(4 * (MAX_PORTS - 1));

  // -------------------------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------------------------
  function automatic bit in_range(input reg_addr_t addr, input reg_addr_t first,
                                  input reg_addr_t last);
    return (addr >= first) && (addr <= last);
  endfunction

  // A register write to the server-ddr5 timing registers (the monitor's DDR5 timing copy takes
  // the set in the cycle after such a write).
  function automatic bit d5_tim_hit(input reg_addr_t addr);
    return in_range(addr, REG_D5_TIM_BASE, REG_D5_TIM_LAST);
  endfunction

  // A timing value stored as at most its legal maximum (never wrapped).
  function automatic logic [TIM_W-1:0] sat_max(input logic [TIM_W-1:0] value,
                                               input logic [TIM_W-1:0] max);
    return (value > max) ? max : value;
  endfunction

  // Read-queue reservations of SCHED_CTRL ([23:20] RMW, [27:24] scrub reads): each at least 1,
  // and together at most the read queue's entries less one, so that a port read always finds
  // an entry of an empty queue (ard_rdq admits a port read while its free entries exceed the
  // reservations left). A write beyond that keeps the RMW field up to the limit less one and
  // gives the scrub field what is left.
  localparam int unsigned RSV_W = 4;
  typedef logic [RSV_W-1:0] rsv_t;
  localparam rsv_t RSV_MIN = rsv_t'(1);

  // verilator lint_off UNUSEDSIGNAL
  // (only the read-queue depth of the configuration decides)
  function automatic int unsigned rsv_sum_max(input cfg_t cfg);
    return cfg.RDQ_DEPTH - 1;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic rsv_t rsv_clamp(input rsv_t value, input int unsigned hi);
    rsv_t top;
    top = (hi < (1 << RSV_W) - 1) ? rsv_t'(hi) : '1;
    return (value < RSV_MIN) ? RSV_MIN : ((value > top) ? top : value);
  endfunction

  // The limits that cfg_write keeps in every stored configuration: timing values within their
  // maxima (tRFC2 and tRFC4 within tRFC's), read-queue reservations within theirs.
  // verilator lint_off UNUSEDSIGNAL
  // (only the timing values, tRFC2, tRFC4 and the reservations are checked)
  function automatic bit cfg_limits_ok(input cfg_t cfg, input csr_cfg_t c);
    bit ok;
    ok = tim_in_range(c.tim) && d5_tim_in_range(c.d5_tim);
    ok &= (c.refr.rfc2 <= TIM_MAX_LONG) && (c.refr.rfc4 <= TIM_MAX_LONG);
    ok &= (c.sched.rsv_rmw >= RSV_MIN) && (c.sched.rsv_scrub >= RSV_MIN);
    ok &= (int'(c.sched.rsv_rmw) + int'(c.sched.rsv_scrub)) <= int'(rsv_sum_max(cfg));
    return ok;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Word index of addr relative to base.
  function automatic int unsigned word_of(input reg_addr_t addr, input reg_addr_t base);
    reg_addr_t offs;
    offs = addr - base;
    return int'(offs) >> 2;
  endfunction

  function automatic reg_data_t merge_strb(input reg_data_t old_word, input reg_data_t wdata,
                                           input reg_strb_t strb);
    reg_data_t word;
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      word[b*8+:8] = strb[b] ? wdata[b*8+:8] : old_word[b*8+:8];
    end
    return word;
  endfunction

  // Is addr one of the configuration registers (cfg_read / cfg_write)?
  function automatic bit is_cfg_reg(input reg_addr_t addr);
    bit hit;
    hit = in_range(addr, REG_AMAP_SEL_BASE, REG_AMAP_BA_XOR1);
    hit |= in_range(addr, REG_TIM_BASE, REG_TIM_LAST) || (addr == REG_TIM_PREAMBLE);
    hit |= in_range(addr, REG_DFI_TPHY_WRLAT, REG_DFI_CTRL);
    hit |= in_range(addr, REG_SCHED_WM, REG_SCHED_RETIRE) || (addr == REG_QOS_CTRL);
    hit |= in_range(addr, REG_QOS_CREDIT_BASE, REG_QOS_CREDIT_LAST) || (addr == REG_ECC_CTRL);
    hit |= in_range(addr, REG_REF_CTRL, REG_REF_LIMIT);
    hit |= in_range(addr, REG_INJ_CTRL, REG_INJ_SKIP);
    // 0x11C lies between the selector registers and the XOR masks and is not mapped.
    return hit && (addr[1:0] == 2'b00) && (addr != 12'h11C);
  endfunction

  // Is addr one of the server-ddr5 configuration registers (d5_tim, d5_amap)? They exist at
  // PROTO_DDR5 only (cfg_reg_access); in the DDR4 configurations these addresses are unmapped.
  function automatic bit is_d5_cfg_reg(input reg_addr_t addr);
    bit hit;
    hit = in_range(addr, REG_D5_TIM_BASE, REG_D5_TIM_LAST);
    hit |= in_range(addr, REG_D5_AMAP_BASE, REG_D5_AMAP_LAST);
    return hit && (addr[1:0] == 2'b00);
  endfunction

  // Is addr a register owned by a unit (its access type from the unit's register package,
  // its read data from the unit)? At most one unit owns an address (checked in ard_regfile).
  function automatic bit is_unit_reg(input reg_addr_t addr);
    bit hit;
    hit = (cim_reg_access(addr) != ACC_NONE) || (refresh_reg_access(addr) != ACC_NONE);
    hit |= (scrub_reg_access(addr) != ACC_NONE) || (safety_reg_access(addr) != ACC_NONE);
    hit |= (port_reg_access(addr) != ACC_NONE);
    return hit;
  endfunction

  // Number of units that claim addr (0 or 1 in a consistent map).
  function automatic int unsigned unit_reg_owners(input reg_addr_t addr);
    int unsigned n;
    n = 0;
    n += (cim_reg_access(addr) != ACC_NONE) ? 1 : 0;
    n += (refresh_reg_access(addr) != ACC_NONE) ? 1 : 0;
    n += (scrub_reg_access(addr) != ACC_NONE) ? 1 : 0;
    n += (safety_reg_access(addr) != ACC_NONE) ? 1 : 0;
    n += (port_reg_access(addr) != ACC_NONE) ? 1 : 0;
    return n;
  endfunction

  // Access type of a unit-owned register.
  function automatic reg_access_e unit_reg_access(input reg_addr_t addr);
    reg_access_e acc;
    acc = cim_reg_access(addr);
    if (refresh_reg_access(addr) != ACC_NONE) begin
      acc = refresh_reg_access(addr);
    end
    if (scrub_reg_access(addr) != ACC_NONE) begin
      acc = scrub_reg_access(addr);
    end
    if (safety_reg_access(addr) != ACC_NONE) begin
      acc = safety_reg_access(addr);
    end
    if (port_reg_access(addr) != ACC_NONE) begin
      acc = port_reg_access(addr);
    end
    return acc;
  endfunction

  // Is addr a unit register of a channel's units (command monitor, refresh manager, scrub
  // unit): with more than one channel it reaches the channel of CTRL.UNIT_CH only.
  function automatic bit is_ch_unit_reg(input reg_addr_t addr);
    bit hit;
    bit scrub_unit;
    scrub_unit = in_range(addr, REG_SCRUB_CTRL, REG_SCRUB_DEMAND_CNT);
    hit = (cim_reg_access(addr) != ACC_NONE) || (refresh_reg_access(addr) != ACC_NONE);
    hit |= scrub_unit && (scrub_reg_access(addr) != ACC_NONE);
    return hit;
  endfunction

  // Access type of every register of the DDR4 map (the server-ddr5 configuration registers
  // are added by cfg_reg_access).
  function automatic reg_access_e reg_access(input reg_addr_t addr);
    reg_access_e acc;
    acc = ACC_NONE;
    if (addr[1:0] != 2'b00) begin
      acc = ACC_NONE;
    end else if ((addr == REG_ID) || (addr == REG_VERSION) || (addr == REG_HWCFG0) ||
                 (addr == REG_HWCFG1) || in_range(
            addr, REG_PERF_BASE, REG_PERF_LAST
        )) begin
      acc = ACC_RO;
    end else if ((addr == REG_CTRL) || (addr == REG_IRQ_ENABLE) || is_cfg_reg(addr)) begin
      acc = ACC_RW;
    end else if (addr == REG_IRQ_STATUS) begin
      acc = ACC_W1C;
    end else if (addr == REG_IRQ_TEST) begin
      acc = ACC_WO;
    end else if (is_unit_reg(addr)) begin
      acc = unit_reg_access(addr);
    end
    return acc;
  endfunction

  // Access type of every register of a configuration: the map of reg_access, and at
  // PROTO_DDR5 the server-ddr5 configuration registers.
  // verilator lint_off UNUSEDSIGNAL
  // (only the protocol of the configuration decides)
  function automatic reg_access_e cfg_reg_access(input cfg_t cfg, input reg_addr_t addr);
    reg_access_e acc;
    acc = reg_access(addr);
    if ((cfg.PROTO == PROTO_DDR5) && is_d5_cfg_reg(addr)) begin
      acc = ACC_RW;
    end
    return acc;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // -------------------------------------------------------------------------------------------
  // Configuration struct to and from register words
  // -------------------------------------------------------------------------------------------
  // The server-ddr5 fields (d5_tim, d5_amap) are decoded here for every configuration; the
  // register file reaches them at PROTO_DDR5 only (cfg_reg_access).
  function automatic reg_data_t cfg_read(input csr_cfg_t c, input reg_addr_t addr);
    reg_data_t v;
    logic [NUM_TIM-1:0][TIM_W-1:0] tim;
    logic [NUM_D5_TIM-1:0][D5_TIM_W-1:0] d5_tim;
    v      = '0;
    tim    = c.tim[$bits(tim_cfg_t)-1-:NUM_TIM*TIM_W];
    d5_tim = c.d5_tim[$bits(d5_tim_cfg_t)-1-:D5_TIM_VALUES_W];
    if (in_range(addr, REG_AMAP_SEL_BASE, REG_AMAP_SEL_BASE + 12'h18)) begin
      for (int k = 0; k < AMAP_SEL_PER_REG; k++) begin
        int unsigned bit_idx;
        bit_idx = word_of(addr, REG_AMAP_SEL_BASE) * AMAP_SEL_PER_REG + k;
        if (bit_idx < 31) begin
          v[k*AMAP_SEL_W+:AMAP_SEL_W] = c.amap.sel[bit_idx];
        end
      end
    end else if (in_range(addr, REG_TIM_BASE, REG_TIM_LAST)) begin
      // tim_cfg_t lists cl first (most significant): register TIM_BASE + 4i is field i.
      v[TIM_W-1:0] = tim[NUM_TIM-1-word_of(addr, REG_TIM_BASE)];
    end else if (in_range(addr, REG_QOS_CREDIT_BASE, REG_QOS_CREDIT_LAST)) begin
      v[7:0]   = c.qos.credit_rate[word_of(addr, REG_QOS_CREDIT_BASE)];
      v[27:16] = c.qos.credit_max[word_of(addr, REG_QOS_CREDIT_BASE)];
    end else if (in_range(addr, REG_D5_TIM_BASE, REG_D5_TIM_PREAMBLE - reg_addr_t'(4))) begin
      // d5_tim_cfg_t lists cl first (most significant): register D5_TIM_BASE + 4i is field i.
      v[D5_TIM_W-1:0] = d5_tim[NUM_D5_TIM-1-word_of(addr, REG_D5_TIM_BASE)];
    end else if (in_range(addr, REG_D5_AMAP_BASE, REG_D5_AMAP_SEL_LAST)) begin
      for (int k = 0; k < AMAP_SEL_PER_REG; k++) begin
        v[k*AMAP_SEL_W+:AMAP_SEL_W] =
            c.d5_amap.sel[word_of(addr, REG_D5_AMAP_BASE)*AMAP_SEL_PER_REG+k];
      end
    end else if (in_range(addr, REG_D5_AMAP_BG_XOR0, REG_D5_AMAP_BG_XOR0 + reg_addr_t'(8))) begin
      v[DDR5_CW_ROW_W-1:0] = c.d5_amap.bg_xor_mask[word_of(addr, REG_D5_AMAP_BG_XOR0)];
    end else if (in_range(addr, REG_D5_AMAP_BA_XOR0, REG_D5_AMAP_BA_XOR0 + reg_addr_t'(4))) begin
      v[DDR5_CW_ROW_W-1:0] = c.d5_amap.ba_xor_mask[word_of(addr, REG_D5_AMAP_BA_XOR0)];
    end else begin
      unique case (addr)
        REG_AMAP_BG_XOR0:   v[ROW_W-1:0] = c.amap.bg_xor_mask[0];
        REG_AMAP_BG_XOR1:   v[ROW_W-1:0] = c.amap.bg_xor_mask[1];
        REG_AMAP_RANK_XOR0: v[ROW_W-1:0] = c.amap.rank_xor_mask[0];
        REG_AMAP_RANK_XOR1: v[ROW_W-1:0] = c.amap.rank_xor_mask[1];
        REG_AMAP_WIN_BASE:  v[19:0] = c.amap.win_base;
        REG_AMAP_WIN_LIMIT: v[19:0] = c.amap.win_limit;
        REG_AMAP_BA_XOR0:   v[ROW_W-1:0] = c.amap.ba_xor_mask[0];
        REG_AMAP_BA_XOR1:   v[ROW_W-1:0] = c.amap.ba_xor_mask[1];
        REG_TIM_PREAMBLE:   v[1:0] = {c.tim.wr_pre2, c.tim.rd_pre2};
        REG_DFI_TPHY_WRLAT: v[TIM_W-1:0] = c.dfi.tphy_wrlat;
        REG_DFI_TRDDATA_EN: v[TIM_W-1:0] = c.dfi.trddata_en;
        REG_DFI_TPHY_RDLAT: v[TIM_W-1:0] = c.dfi.tphy_rdlat;
        REG_DFI_ODT:        v = {c.dfi.rd_odt_map, c.dfi.wr_odt_map};
        REG_DFI_CTRL: begin
          v[DFI_CTRL_CA_PARITY_BIT]                  = c.dfi.ca_parity_en;
          v[DFI_CTRL_WR_CRC_BIT]                     = c.dfi.wr_crc_en;
          v[DFI_CTRL_GEAR_DOWN_BIT]                  = c.dfi.gear_down_en;
          v[DFI_CTRL_INIT_SKIP_BIT]                  = c.dfi.init_skip;
          v[DFI_CTRL_RANK_EN_LSB+:MAX_RANKS]         = c.dfi.rank_en;
        end
        REG_SCHED_WM: begin
          v[6:0]   = c.sched.wr_hi_wm;
          v[14:8]  = c.sched.wr_lo_wm;
          v[22:16] = c.sched.rd_min_batch;
          v[30:24] = c.sched.wr_min_batch;
        end
        REG_SCHED_CTRL: begin
          v[11:0]  = c.sched.starve_cap;
          v[13:12] = c.sched.page_policy;
          v[19:16] = c.sched.page_hist_thr;
          v[23:20] = c.sched.rsv_rmw;
          v[27:24] = c.sched.rsv_scrub;
        end
        REG_SCHED_RETIRE: begin
          v[11:0]  = c.sched.wr_retire_dly;
          v[27:16] = c.sched.starve_prep;
        end
        REG_QOS_CTRL: begin
          v[15:0]  = c.qos.port_prio;
          v[23:16] = c.qos.aging_step;
          v[24]    = c.qos.credit_en;
        end
        REG_ECC_CTRL: begin
          v[0]    = c.ecc.ecc_en;
          v[1]    = c.ecc.addr_fold_en;
          v[2]    = c.ecc.demand_scrub_en;
          v[7:4]  = c.ecc.retry_max;
          v[15:8] = c.ecc.ce_threshold;
        end
        REG_REF_CTRL: begin
          v[0]    = c.refr.ref_en;
          v[7:4]  = c.refr.ref_postpone_max;
          v[11:8] = c.refr.ref_pullin_max;
          v[13:12] = c.refr.fgr_mode;
          v[14]    = c.refr.temp_2x;
          v[16]    = c.refr.zq_en;
          v[17]    = c.refr.zq_srx_long;
          v[18]    = c.refr.sr_clk_dis;
          v[20]    = c.refr.lp_pd_en;
          v[21]    = c.refr.lp_sr_en;
          v[24]    = c.refr.quiesce_sr;
        end
        REG_REF_ZQ_INTERVAL: v = c.refr.zq_interval;
        REG_REF_PD_IDLE:     v[15:0] = c.refr.pd_idle;
        REG_REF_SR_IDLE:     v[23:0] = c.refr.sr_idle;
        REG_REF_RFC: begin
          v[15:0]  = c.refr.rfc2;
          v[31:16] = c.refr.rfc4;
        end
        REG_REF_LP: begin
          v[3:0]   = c.refr.lp_wakeup_pd;
          v[7:4]   = c.refr.lp_wakeup_sr;
          v[31:16] = c.refr.lp_tmo;
        end
        REG_REF_QUIESCE_TMO: v = c.refr.quiesce_tmo;
        REG_REF_IDLE:        v[15:0] = c.refr.ref_idle;
        REG_REF_XSDLL:       v[15:0] = c.refr.xsdll;
        REG_REF_LIMIT: begin
          v[4:0]   = c.refr.ref_postpone_2x;
          v[12:8]  = c.refr.ref_pullin_2x;
          v[21:16] = c.refr.ref_postpone_4x;
          v[29:24] = c.refr.ref_pullin_4x;
        end
        REG_INJ_CTRL: begin
          v[0]     = c.inject.en;
          v[1]     = c.inject.once;
          v[2]     = c.inject.addr_match;
          v[7:4]   = c.inject.kind;
          v[14:8]  = c.inject.pin;
          v[20:16] = c.inject.device;
          v[31:24] = c.inject.pattern;
        end
        REG_INJ_ADDR: v = c.inject.addr;
        REG_INJ_SKIP: v[15:0] = c.inject.skip;
        REG_D5_TIM_PREAMBLE:   v[1:0] = {c.d5_tim.wr_pre2, c.d5_tim.rd_pre2};
        REG_D5_AMAP_SUBCH_SEL: v[DDR5_AMAP_SEL_W-1:0] = c.d5_amap.subch_sel;
        REG_D5_AMAP_SUBCH_XOR: v = c.d5_amap.subch_xor_mask;
        REG_D5_AMAP_RANK_XOR:  v[DDR5_CW_ROW_W-1:0] = c.d5_amap.rank_xor_mask[0];
        REG_D5_AMAP_WIN_BASE:  v[DDR5_AMAP_WIN_W-1:0] = c.d5_amap.win_base;
        REG_D5_AMAP_WIN_LIMIT: v[DDR5_AMAP_WIN_W-1:0] = c.d5_amap.win_limit;
        default: v = '0;
      endcase
    end
    return v;
  endfunction

  // Write of one configuration register of configuration cfg: the word is merged under the
  // byte strobes and its fields are stored; bits without a field are ignored. A timing value
  // above its legal maximum (TIM_CFG_MAX, D5_TIM_CFG_MAX; tRFC2 and tRFC4 of REF_RFC take
  // tRFC's) is stored as the maximum, and the read-queue reservations within their limits
  // (rsv_clamp), so that every unit reads the register file's copy within range.
  function automatic csr_cfg_t cfg_write(input cfg_t cfg, input csr_cfg_t c_in,
                                         input reg_addr_t addr, input reg_data_t wdata,
                                         input reg_strb_t strb);
    csr_cfg_t c;
    reg_data_t v;
    logic [NUM_TIM-1:0][TIM_W-1:0] tim;
    logic [NUM_D5_TIM-1:0][D5_TIM_W-1:0] d5_tim;
    logic [NUM_TIM-1:0][TIM_W-1:0] tim_max;
    logic [NUM_D5_TIM-1:0][D5_TIM_W-1:0] d5_tim_max;
    c          = c_in;
    v          = merge_strb(cfg_read(c_in, addr), wdata, strb);
    tim        = c.tim[$bits(tim_cfg_t)-1-:NUM_TIM*TIM_W];
    d5_tim     = c.d5_tim[$bits(d5_tim_cfg_t)-1-:D5_TIM_VALUES_W];
    tim_max    = TIM_CFG_MAX[$bits(tim_cfg_t)-1-:NUM_TIM*TIM_W];
    d5_tim_max = D5_TIM_CFG_MAX[$bits(d5_tim_cfg_t)-1-:D5_TIM_VALUES_W];
    if (in_range(addr, REG_AMAP_SEL_BASE, REG_AMAP_SEL_BASE + 12'h18)) begin
      for (int k = 0; k < AMAP_SEL_PER_REG; k++) begin
        int unsigned bit_idx;
        bit_idx = word_of(addr, REG_AMAP_SEL_BASE) * AMAP_SEL_PER_REG + k;
        if (bit_idx < 31) begin
          c.amap.sel[bit_idx] = v[k*AMAP_SEL_W+:AMAP_SEL_W];
        end
      end
    end else if (in_range(addr, REG_TIM_BASE, REG_TIM_LAST)) begin
      tim[NUM_TIM-1-word_of(addr, REG_TIM_BASE)] =
          sat_max(v[TIM_W-1:0], tim_max[NUM_TIM-1-word_of(addr, REG_TIM_BASE)]);
      c.tim[$bits(tim_cfg_t)-1-:NUM_TIM*TIM_W] = tim;
    end else if (in_range(addr, REG_QOS_CREDIT_BASE, REG_QOS_CREDIT_LAST)) begin
      c.qos.credit_rate[word_of(addr, REG_QOS_CREDIT_BASE)] = v[7:0];
      c.qos.credit_max[word_of(addr, REG_QOS_CREDIT_BASE)]  = v[27:16];
    end else if (in_range(addr, REG_D5_TIM_BASE, REG_D5_TIM_PREAMBLE - reg_addr_t'(4))) begin
      d5_tim[NUM_D5_TIM-1-word_of(addr, REG_D5_TIM_BASE)] =
          sat_max(v[D5_TIM_W-1:0], d5_tim_max[NUM_D5_TIM-1-word_of(addr, REG_D5_TIM_BASE)]);
      c.d5_tim[$bits(d5_tim_cfg_t)-1-:D5_TIM_VALUES_W] = d5_tim;
    end else if (in_range(addr, REG_D5_AMAP_BASE, REG_D5_AMAP_SEL_LAST)) begin
      for (int k = 0; k < AMAP_SEL_PER_REG; k++) begin
        c.d5_amap.sel[word_of(addr, REG_D5_AMAP_BASE)*AMAP_SEL_PER_REG+k] =
            v[k*AMAP_SEL_W+:AMAP_SEL_W];
      end
    end else if (in_range(addr, REG_D5_AMAP_BG_XOR0, REG_D5_AMAP_BG_XOR0 + reg_addr_t'(8))) begin
      c.d5_amap.bg_xor_mask[word_of(addr, REG_D5_AMAP_BG_XOR0)] = v[DDR5_CW_ROW_W-1:0];
    end else if (in_range(addr, REG_D5_AMAP_BA_XOR0, REG_D5_AMAP_BA_XOR0 + reg_addr_t'(4))) begin
      c.d5_amap.ba_xor_mask[word_of(addr, REG_D5_AMAP_BA_XOR0)] = v[DDR5_CW_ROW_W-1:0];
    end else begin
      unique case (addr)
        REG_AMAP_BG_XOR0:   c.amap.bg_xor_mask[0] = v[ROW_W-1:0];
        REG_AMAP_BG_XOR1:   c.amap.bg_xor_mask[1] = v[ROW_W-1:0];
        REG_AMAP_RANK_XOR0: c.amap.rank_xor_mask[0] = v[ROW_W-1:0];
        REG_AMAP_RANK_XOR1: c.amap.rank_xor_mask[1] = v[ROW_W-1:0];
        REG_AMAP_WIN_BASE:  c.amap.win_base = v[19:0];
        REG_AMAP_WIN_LIMIT: c.amap.win_limit = v[19:0];
        REG_AMAP_BA_XOR0:   c.amap.ba_xor_mask[0] = v[ROW_W-1:0];
        REG_AMAP_BA_XOR1:   c.amap.ba_xor_mask[1] = v[ROW_W-1:0];
        REG_TIM_PREAMBLE:   {c.tim.wr_pre2, c.tim.rd_pre2} = v[1:0];
        REG_DFI_TPHY_WRLAT: c.dfi.tphy_wrlat = v[TIM_W-1:0];
        REG_DFI_TRDDATA_EN: c.dfi.trddata_en = v[TIM_W-1:0];
        REG_DFI_TPHY_RDLAT: c.dfi.tphy_rdlat = v[TIM_W-1:0];
        REG_DFI_ODT:        {c.dfi.rd_odt_map, c.dfi.wr_odt_map} = v;
        REG_DFI_CTRL: begin
          c.dfi.ca_parity_en = v[DFI_CTRL_CA_PARITY_BIT];
          c.dfi.wr_crc_en    = v[DFI_CTRL_WR_CRC_BIT];
          c.dfi.gear_down_en = v[DFI_CTRL_GEAR_DOWN_BIT];
          c.dfi.init_skip    = v[DFI_CTRL_INIT_SKIP_BIT];
          c.dfi.rank_en      = v[DFI_CTRL_RANK_EN_LSB+:MAX_RANKS];
        end
        REG_SCHED_WM: begin
          c.sched.wr_hi_wm     = v[6:0];
          c.sched.wr_lo_wm     = v[14:8];
          c.sched.rd_min_batch = v[22:16];
          c.sched.wr_min_batch = v[30:24];
        end
        REG_SCHED_CTRL: begin
          c.sched.starve_cap    = v[11:0];
          c.sched.page_policy   = page_policy_e'(v[13:12]);
          c.sched.page_hist_thr = v[19:16];
          c.sched.rsv_rmw       = rsv_clamp(v[23:20], rsv_sum_max(cfg) - 1);
          c.sched.rsv_scrub     = rsv_clamp(v[27:24], rsv_sum_max(cfg) - int'(c.sched.rsv_rmw));
        end
        REG_SCHED_RETIRE: begin
          c.sched.wr_retire_dly = v[11:0];
          c.sched.starve_prep   = v[27:16];
        end
        REG_QOS_CTRL: begin
          c.qos.port_prio  = v[15:0];
          c.qos.aging_step = v[23:16];
          c.qos.credit_en  = v[24];
        end
        REG_ECC_CTRL: begin
          c.ecc.ecc_en          = v[0];
          c.ecc.addr_fold_en    = v[1];
          c.ecc.demand_scrub_en = v[2];
          c.ecc.retry_max       = v[7:4];
          c.ecc.ce_threshold    = v[15:8];
        end
        REG_REF_CTRL: begin
          c.refr.ref_en           = v[0];
          c.refr.ref_postpone_max = v[7:4];
          c.refr.ref_pullin_max   = v[11:8];
          // The reserved encoding 3 reads back as written and acts as 1x (ard_refresh).
          c.refr.fgr_mode         = fgr_mode_e'(v[13:12]);
          c.refr.temp_2x          = v[14];
          c.refr.zq_en            = v[16];
          c.refr.zq_srx_long      = v[17];
          c.refr.sr_clk_dis       = v[18];
          c.refr.lp_pd_en         = v[20];
          c.refr.lp_sr_en         = v[21];
          c.refr.quiesce_sr       = v[24];
        end
        REG_REF_ZQ_INTERVAL: c.refr.zq_interval = v;
        REG_REF_PD_IDLE:     c.refr.pd_idle = v[15:0];
        REG_REF_SR_IDLE:     c.refr.sr_idle = v[23:0];
        REG_REF_RFC: begin
          c.refr.rfc2 = sat_max(v[15:0], TIM_MAX_LONG);
          c.refr.rfc4 = sat_max(v[31:16], TIM_MAX_LONG);
        end
        REG_REF_LP: begin
          c.refr.lp_wakeup_pd = v[3:0];
          c.refr.lp_wakeup_sr = v[7:4];
          c.refr.lp_tmo       = v[31:16];
        end
        REG_REF_QUIESCE_TMO: c.refr.quiesce_tmo = v;
        REG_REF_IDLE:        c.refr.ref_idle = v[15:0];
        REG_REF_XSDLL:       c.refr.xsdll = v[15:0];
        REG_REF_LIMIT: begin
          c.refr.ref_postpone_2x = v[4:0];
          c.refr.ref_pullin_2x   = v[12:8];
          c.refr.ref_postpone_4x = v[21:16];
          c.refr.ref_pullin_4x   = v[29:24];
        end
        REG_INJ_CTRL: begin
          c.inject.en      = v[0];
          c.inject.once    = v[1];
          c.inject.addr_match = v[2];
          c.inject.kind    = v[7:4];
          c.inject.pin     = v[14:8];
          c.inject.device  = v[20:16];
          c.inject.pattern = v[31:24];
        end
        REG_INJ_ADDR: c.inject.addr = line_addr_t'(v & 32'h7FFF_FFFF);
        REG_INJ_SKIP: c.inject.skip = v[15:0];
        REG_D5_TIM_PREAMBLE:   {c.d5_tim.wr_pre2, c.d5_tim.rd_pre2} = v[1:0];
        REG_D5_AMAP_SUBCH_SEL: c.d5_amap.subch_sel = v[DDR5_AMAP_SEL_W-1:0];
        REG_D5_AMAP_SUBCH_XOR: c.d5_amap.subch_xor_mask = v;
        REG_D5_AMAP_RANK_XOR:  c.d5_amap.rank_xor_mask[0] = v[DDR5_CW_ROW_W-1:0];
        REG_D5_AMAP_WIN_BASE:  c.d5_amap.win_base = v[DDR5_AMAP_WIN_W-1:0];
        REG_D5_AMAP_WIN_LIMIT: c.d5_amap.win_limit = v[DDR5_AMAP_WIN_W-1:0];
        default: ;
      endcase
    end
    return c;
  endfunction

endpackage
