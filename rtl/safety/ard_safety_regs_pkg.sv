// ard_safety_regs_pkg: registers owned by the DFI sequencer and the safety supervisor
// (ard_dfi_seq, ard_safety): fault collector, initialization list, software mode-register
// access, handshake timeouts and watchdogs: addresses, fields, access types and reset values.
// Function: constants and functions only. The register file refuses or accepts an access by
// safety_reg_access; the owning units decode the register write stream and return read data
// for their addresses (zero for any other address). ard_dfi_seq owns 0xA00-0xA0C, 0xA30-0xA3C
// and the list 0xA80-0xAFC; ard_safety owns 0x800-0x81C, 0xA10-0xA2C, 0xB00-0xB0C and the
// fail-safe registers 0xB40-0xB54 (ard_safety_failsafe; 0xB58-0xB7C reserved).
package ard_safety_regs_pkg;

  import ard_pkg::*;
  import ard_csr_pkg::*;

  // Fault collector (ard_safety)
  localparam reg_addr_t REG_FAULT_STATUS = 12'h800;  // W1C [0] ce, [1] ue, [2] fatal (sticky)
  localparam reg_addr_t REG_FAULT_ENABLE = 12'h804;  // RW  [0] ce, [1] ue, [2] fatal outputs
  localparam reg_addr_t REG_FAULT_SRC_STATUS = 12'h808;  // W1C one bit per fault source
  localparam reg_addr_t REG_FAULT_SRC_ENABLE = 12'h80C;  // RW  one bit per fault source
  localparam reg_addr_t REG_FAULT_SEV0 = 12'h810;  // RW  2 bits per source, sources 0..15
  localparam reg_addr_t REG_FAULT_SEV1 = 12'h814;  // RW  2 bits per source, sources 16..31
  localparam reg_addr_t REG_FAULT_TEST = 12'h818;  // WO  [0] ce, [1] ue, [2] fatal: force
  localparam reg_addr_t REG_FAULT_CTRL = 12'h81C;  // RW  [0] halt issue on a fatal fault
  // Initialization list and software mode-register access (ard_dfi_seq)
  localparam reg_addr_t REG_INIT_CTRL = 12'hA00;  // WO  [0] start the list, [1] issue MRS_CMD
  localparam reg_addr_t REG_INIT_STATUS = 12'hA04;  // RO  see INIT_ST_*
  localparam reg_addr_t REG_MRS_CMD = 12'hA08;  // RW  [17:0] op code, [20:18] MR, [25:24] rank,
                                                // [29:28] channel mask (two channels)
  localparam reg_addr_t REG_UPD_CTRL = 12'hA0C;  // RW  see UPD_CTRL_*
  // Handshake timeouts in controller cycles, 0 = no check (ard_safety)
  localparam reg_addr_t REG_TMO_INIT = 12'hA10;  // dfi_init_start to dfi_init_complete
  localparam reg_addr_t REG_TMO_CTRLUPD = 12'hA14;  // dfi_ctrlupd_req to dfi_ctrlupd_ack
  localparam reg_addr_t REG_TMO_PHYUPD = 12'hA18;  // PHY update of type 0 held (ack to req low)
  localparam reg_addr_t REG_TMO_RSVD_A1C = 12'hA1C;  // reserved: REF_LP[31:16] times dfi_lp_ack
  localparam reg_addr_t REG_TMO_PHYUPD1 = 12'hA20;  // PHY update of type 1 held
  localparam reg_addr_t REG_TMO_PHYUPD2 = 12'hA24;  // PHY update of type 2 held
  localparam reg_addr_t REG_TMO_PHYUPD3 = 12'hA28;  // PHY update of type 3 held
  localparam reg_addr_t REG_TMO_PHYUPD_RESP = 12'hA2C;  // dfi_phyupd_req to dfi_phyupd_ack
  // Update scheduling (ard_dfi_seq)
  localparam reg_addr_t REG_CTRLUPD_INTERVAL = 12'hA30;  // cycles between controller updates
  // Software MPR read (ard_dfi_seq)
  localparam reg_addr_t REG_MPR_CMD = 12'hA34;  // RW  [17:0] MR3, [21:20] location, [25:24] rank
  localparam reg_addr_t REG_MPR_DATA = 12'hA38;  // RO  see MPR_DATA_*
  localparam reg_addr_t REG_INIT_STEP_BASE = 12'hA80;  // step n: OP at +8n, ARG at +8n+4
  localparam int unsigned INIT_STEPS = 16;
  localparam reg_addr_t REG_INIT_STEP_LAST = REG_INIT_STEP_BASE + reg_addr_t'(8 * INIT_STEPS - 4);
  // Watchdogs (ard_safety), 0 = off
  localparam reg_addr_t REG_WDOG_PORT = 12'hB00;  // cycles an AXI transaction may take
  localparam reg_addr_t REG_WDOG_REFRESH = 12'hB04;  // cycles past 9 x tREFI without REF
  localparam reg_addr_t REG_WDOG_PROGRESS = 12'hB08;  // cycles without a command while busy
  localparam reg_addr_t REG_WDOG_PORT_INFO = 12'hB0C;  // RO first port watchdog report
  // Fail-safe state after a fatal fault (ard_safety_failsafe)
  localparam reg_addr_t REG_FAILSAFE_CTRL = 12'hB40;  // RW  see FS_CTRL_*
  localparam reg_addr_t REG_FAILSAFE_DRAIN = 12'hB44;  // RW  [23:0] drain time, cycles
  localparam reg_addr_t REG_FAILSAFE_CMD = 12'hB48;  // WO  see FS_CMD_*
  localparam reg_addr_t REG_FAILSAFE = 12'hB4C;  // RO  status, see FS_ST_*
  localparam reg_addr_t REG_FAILSAFE_TIME = 12'hB50;  // RO  cycle count at the fatal fault
  localparam reg_addr_t REG_FAILSAFE_COUNT = 12'hB54;  // RO  transactions answered (saturating)

  // INIT_CTRL command bits
  localparam int unsigned INIT_CTRL_START_BIT = 0;
  localparam int unsigned INIT_CTRL_MRS_BIT = 1;
  localparam int unsigned INIT_CTRL_MPR_BIT = 2;  // MPR read of MPR_CMD
  // INIT_STATUS fields
  localparam int unsigned INIT_ST_DONE_BIT = 0;  // list done or skipped: traffic released
  localparam int unsigned INIT_ST_BUSY_BIT = 1;  // PHY handshake or list running
  localparam int unsigned INIT_ST_SKIPPED_BIT = 2;  // ended by init_skip
  localparam int unsigned INIT_ST_PHY_BIT = 3;  // first dfi_init_complete seen
  localparam int unsigned INIT_ST_STEP_LSB = 4;  // [7:4] step being executed
  localparam int unsigned INIT_ST_MRS_BUSY_BIT = 8;  // software MRS waiting for its command
  localparam int unsigned INIT_ST_MRS_ACK_BIT = 9;  // software MRS issued (until next start)
  localparam int unsigned INIT_ST_PHYUPD_BIT = 10;  // PHY update acknowledged, issue held
  localparam int unsigned INIT_ST_CTRLUPD_BIT = 11;  // controller update requested
  localparam int unsigned INIT_ST_RESET_N_BIT = 12;  // level driven on RESET_n
  localparam int unsigned INIT_ST_MPR_BUSY_BIT = 13;  // MPR read accepted, not yet done
  localparam int unsigned INIT_ST_MPR_DONE_BIT = 14;  // MPR read done, MPR_DATA valid
  localparam int unsigned INIT_ST_MRS_REFUSED_BIT = 15;  // software MRS to MR3 with A2 refused
  localparam int unsigned INIT_ST_CKE_LSB = 16;  // [19:16] CKE level per rank
  localparam int unsigned INIT_ST_MPR_REFUSED_BIT = 20;  // MPR read refused (server-ddr5)
  // UPD_CTRL fields
  localparam int unsigned UPD_CTRL_PREA_LSB = 0;  // [3:0] per PHY update type: close banks first
  localparam int unsigned UPD_CTRL_SRX_BIT = 4;  // controller update after self-refresh exit

  // MRS_CMD fields (mode register 7 is the RDIMM register control word)
  localparam int unsigned MRS_CMD_MR_LSB = 18;
  localparam int unsigned MRS_CMD_RANK_LSB = 24;
  // [29:28] channel mask with two channels (0: every channel); not stored with one channel.
  localparam int unsigned MRS_CMD_CH_LSB = 28;

  // MPR_DATA fields: [7:0] the MPR value on DQ0 (bit 7 = UI0), as the serial format returns it
  localparam int unsigned MPR_DATA_DIFF_BIT = 8;  // a pin's UIs differ from DQ0's
  localparam int unsigned MPR_DATA_TMO_BIT = 9;  // no read data valid for the RD
  localparam int unsigned MPR_DATA_VALID_BIT = 31;  // a read has completed since the start

  // WDOG_PORT_INFO fields
  localparam int unsigned WDOG_INFO_ID_LSB = 0;  // [15:0] AXI ID
  localparam int unsigned WDOG_INFO_PORT_LSB = 16;  // [17:16] port
  localparam int unsigned WDOG_INFO_WR_BIT = 18;  // 1: write transaction
  localparam int unsigned WDOG_INFO_VALID_BIT = 31;  // a report is held

  // FAILSAFE_CTRL fields
  localparam int unsigned FS_CTRL_EN_BIT = 0;  // a fatal fault enters the fail-safe (reset 1)
  // FAILSAFE_CMD fields (write 1)
  localparam int unsigned FS_CMD_SOFT_RESET_BIT = 0;  // in the fail-safe: reset the back end
  localparam int unsigned FS_CMD_RELEASE_BIT = 1;  // leave the fail-safe (see FS_ST_*)
  // FAILSAFE status fields
  localparam int unsigned FS_ST_STATE_LSB = 0;  // [1:0] fs_state_e
  localparam int unsigned FS_ST_SOFT_RESET_BIT = 2;  // back-end soft reset in progress
  localparam int unsigned FS_ST_RESET_DONE_BIT = 3;  // soft reset done since the entry
  localparam int unsigned FS_ST_PORTS_IDLE_BIT = 4;  // no AXI transaction outstanding
  localparam int unsigned FS_ST_REFUSED_BIT = 5;  // the last release was refused
  localparam int unsigned FS_ST_CAUSE_LSB = 8;  // [12:8] fault source that caused the entry
  localparam int unsigned FS_ST_CAUSE_VALID_BIT = 15;  // a cause is held (since reset)
  localparam int unsigned FS_ST_ENTRIES_LSB = 16;  // [23:16] entries since reset (saturating)
  localparam int unsigned FS_SOFT_RESET_CYCLES = 512;  // length of the back-end soft reset

  // Fail-safe states (FAILSAFE[1:0])
  typedef enum logic [1:0] {
    FS_OFF = 2'd0,  // normal operation
    FS_DRAIN = 2'd1,  // fatal fault: issue stopped, the drain time runs
    FS_ACTIVE = 2'd2  // every transaction answered SLVERR without DRAM access
  } fs_state_e;

  // Fault severities (FAULT_SEVn, 2 bits per source)
  typedef enum logic [1:0] {
    SEV_CE = 2'd0,
    SEV_UE = 2'd1,
    SEV_FATAL = 2'd2,
    SEV_FATAL3 = 2'd3  // reserved encoding, treated as fatal
  } fault_sev_e;

  // Fault source index n (FAULT_SRC_* bit n) is field n of fault_src_t counted from its first
  // field (ecc_ce = 0 .. wr_subch = 28): bit NUM_FAULT_SRC-1-n of the packed struct.
  function automatic logic [31:0] fault_src_bits(input fault_src_t src);
    logic [NUM_FAULT_SRC-1:0] packed_src;
    logic [31:0] bits;
    packed_src = src;
    bits = '0;
    for (int n = 0; n < NUM_FAULT_SRC; n++) begin
      bits[n] = packed_src[NUM_FAULT_SRC-1-n];
    end
    return bits;
  endfunction

  // Reset severity per source index (doc/units/safety.rst): corrected or recovered events are
  // CE, lost or poisoned data UE (a DDR5 line not written for its subchannel bit included),
  // handshake timeouts, watchdogs and alert limits fatal. A fatal
  // event enters the fail-safe state: a missing or extra read valid is UE (the read is retried,
  // the ALERT_n recovery relies on it; exhausted retries answer SLVERR), not fatal.
  localparam logic [31:0] FAULT_SEV0_RESET = {
    2'(SEV_FATAL),  // 15 alert_limit
    2'(SEV_UE),  // 14 replay_gap
    2'(SEV_UE),  // 13 cim_viol
    2'(SEV_CE),  // 12 crc_alert
    2'(SEV_CE),  // 11 ca_alert
    2'(SEV_UE),  // 10 scrub_ue
    2'(SEV_CE),  //  9 dev_mark
    2'(SEV_UE),  //  8 rd_valid (retried; exhausted: SLVERR)
    2'(SEV_UE),  //  7 port_par
    2'(SEV_UE),  //  6 enc_par
    2'(SEV_UE),  //  5 wbuf_ue
    2'(SEV_CE),  //  4 wbuf_ce
    2'(SEV_UE),  //  3 ecc_poison
    2'(SEV_UE),  //  2 ecc_addr
    2'(SEV_UE),  //  1 ecc_ue
    2'(SEV_CE)  //  0 ecc_ce
  };
  localparam logic [31:0] FAULT_SEV1_RESET = {
    6'h00,  // 31..29 no source
    2'(SEV_UE),  // 28 wr_subch (DDR5: the line is not written)
    2'(SEV_CE),  // 27 sec_deny
    2'(SEV_UE),  // 26 dev_degraded
    2'(SEV_FATAL),  // 25 wdog_progress
    2'(SEV_FATAL),  // 24 wdog_refresh
    2'(SEV_FATAL),  // 23 wdog_port
    2'(SEV_FATAL),  // 22 tmo_quiesce
    2'(SEV_FATAL),  // 21 tmo_lp
    2'(SEV_FATAL),  // 20 tmo_phyupd
    2'(SEV_FATAL),  // 19 tmo_ctrlupd
    2'(SEV_FATAL),  // 18 tmo_init
    2'(SEV_FATAL),  // 17 tim_copy_par
    2'(SEV_FATAL)  // 16 alert_tmo
  };
  localparam logic [31:0] FAULT_SRC_MASK = 32'((64'd1 << NUM_FAULT_SRC) - 1);

  // Initialization-list operations: INIT_STEP_OP[3:0] operation, [6:4] mode register (MRS),
  // [11:8] rank mask (MRS, RCW, ZQCL, CKE; 0 = every populated rank), [12] WAIT counts nCK.
  typedef enum logic [3:0] {
    INIT_OP_END = 4'd0,  // the list ends
    INIT_OP_RESET_LOW = 4'd1,  // RESET_n low and CKE low
    INIT_OP_RESET_HIGH = 4'd2,  // RESET_n high
    INIT_OP_CKE_LOW = 4'd3,  // CKE low (ranks of the mask)
    INIT_OP_CKE_HIGH = 4'd4,  // CKE high (ranks of the mask)
    INIT_OP_MRS = 4'd5,  // ARG[17:0]: op code; tMRD / tMOD by the timing engine
    INIT_OP_ZQCL = 4'd6,  // tZQinit (tim.zqcl) by the timing engine
    INIT_OP_WAIT = 4'd7,  // ARG[23:0]: controller cycles, or nCK with OP[12]
    INIT_OP_RCW = 4'd8,  // ARG[12:0]: RDIMM control word (MRS to MR7, DA12..DA0)
    INIT_OP_DFI_HS = 4'd9  // dfi_init_start until dfi_init_complete; ARG[0]: see it low first
  } init_op_e;
  localparam int unsigned INIT_OP_MR_LSB = 4;
  localparam int unsigned INIT_OP_RANK_LSB = 8;
  localparam int unsigned INIT_OP_NCK_BIT = 12;

  function automatic bit safety_is_rw(input reg_addr_t addr);
    return (addr == REG_FAULT_ENABLE) || (addr == REG_FAULT_SRC_ENABLE) ||
        (addr == REG_FAULT_SEV0) || (addr == REG_FAULT_SEV1) || (addr == REG_FAULT_CTRL) ||
        (addr == REG_MRS_CMD) || (addr == REG_UPD_CTRL) || (addr == REG_CTRLUPD_INTERVAL) ||
        (addr == REG_MPR_CMD) || (addr == REG_FAILSAFE_CTRL) || (addr == REG_FAILSAFE_DRAIN) ||
        ((addr >= REG_TMO_INIT) && (addr <= REG_TMO_PHYUPD_RESP) &&
         (addr != REG_TMO_RSVD_A1C)) ||
        ((addr >= REG_INIT_STEP_BASE) && (addr <= REG_INIT_STEP_LAST)) ||
        ((addr >= REG_WDOG_PORT) && (addr <= REG_WDOG_PROGRESS));
  endfunction

  function automatic reg_access_e safety_reg_access(input reg_addr_t addr);
    reg_access_e acc;
    acc = ACC_NONE;
    if (addr[1:0] != 2'b00) begin
      acc = ACC_NONE;
    end else if ((addr == REG_FAULT_STATUS) || (addr == REG_FAULT_SRC_STATUS)) begin
      acc = ACC_W1C;
    end else if ((addr == REG_INIT_STATUS) || (addr == REG_WDOG_PORT_INFO) ||
                 (addr == REG_MPR_DATA) || (addr == REG_FAILSAFE) ||
                 (addr == REG_FAILSAFE_TIME) || (addr == REG_FAILSAFE_COUNT)) begin
      acc = ACC_RO;
    end else if ((addr == REG_INIT_CTRL) || (addr == REG_FAULT_TEST) ||
                 (addr == REG_FAILSAFE_CMD)) begin
      acc = ACC_WO;
    end else if (safety_is_rw(addr)) begin
      acc = ACC_RW;
    end
    return acc;
  endfunction

  function automatic reg_data_t safety_reg_reset(input reg_addr_t addr);
    reg_data_t val;
    val = '0;
    unique case (addr)
      REG_FAULT_ENABLE:     val = 32'h0000_0007;  // CE, UE and fatal outputs enabled
      REG_FAULT_SRC_ENABLE: val = FAULT_SRC_MASK;  // every source enabled
      REG_FAULT_SEV0:       val = FAULT_SEV0_RESET;
      REG_FAULT_SEV1:       val = FAULT_SEV1_RESET;
      REG_UPD_CTRL:         val = 32'h0000_0010;  // update after SRX, no PREA before PHY updates
      REG_TMO_INIT:         val = 32'h0010_0000;  // 2.6 ms
      REG_TMO_CTRLUPD:      val = 32'h0000_1000;
      REG_TMO_PHYUPD:       val = 32'h0000_1000;
      REG_TMO_PHYUPD1:      val = 32'h0000_1000;
      REG_TMO_PHYUPD2:      val = 32'h0000_1000;
      REG_TMO_PHYUPD3:      val = 32'h0000_1000;
      REG_TMO_PHYUPD_RESP:  val = 32'h0000_0200;
      REG_CTRLUPD_INTERVAL: val = 32'h0000_0000;  // no periodic controller update
      REG_WDOG_PORT:        val = 32'h0010_0000;  // cycles a port transaction may take
      REG_WDOG_REFRESH:     val = 32'h0000_8000;  // cycles past tREFI x 9 without REF
      REG_WDOG_PROGRESS:    val = 32'h0010_0000;  // cycles without any command while busy
      REG_FAILSAFE_CTRL:    val = 32'h0000_0001;  // fail-safe on: a fatal fault never hangs
      REG_FAILSAFE_DRAIN:   val = 32'h0000_0400;  // 1024 cycles (2.56 us at 400 MHz)
      default:              val = init_step_reset(addr);
    endcase
    return val;
  endfunction

  function automatic logic [31:0] init_op(input init_op_e op, input logic [2:0] mr);
    return {25'd0, mr, op};
  endfunction

  // Default initialization list: DDR4 power-up (JEDEC DDR4 SDRAM standard, power-up and
  // initialization sequence) with the test plan's DDR4-3200 mode registers. Controller cycles
  // at 400 MHz; nCK steps at 1600 MHz.
  function automatic reg_data_t init_step_reset(input reg_addr_t addr);
    reg_data_t val;
    val = '0;
    unique case (addr)
      REG_INIT_STEP_BASE + 12'h00: val = init_op(INIT_OP_RESET_LOW, 3'd0);
      REG_INIT_STEP_BASE + 12'h08: val = init_op(INIT_OP_WAIT, 3'd0);
      REG_INIT_STEP_BASE + 12'h0C: val = 32'd80_000;  // RESET_n low 200 us
      REG_INIT_STEP_BASE + 12'h10: val = init_op(INIT_OP_RESET_HIGH, 3'd0);
      REG_INIT_STEP_BASE + 12'h18: val = init_op(INIT_OP_WAIT, 3'd0);
      REG_INIT_STEP_BASE + 12'h1C: val = 32'd200_000;  // RESET_n high to CKE high 500 us
      REG_INIT_STEP_BASE + 12'h20: val = init_op(INIT_OP_CKE_HIGH, 3'd0);
      REG_INIT_STEP_BASE + 12'h28: val = init_op(INIT_OP_WAIT, 3'd0) | 32'h1000;
      REG_INIT_STEP_BASE + 12'h2C: val = 32'd576;  // tXPR = tRFC + 10 ns, nCK
      REG_INIT_STEP_BASE + 12'h30: val = init_op(INIT_OP_MRS, 3'd3);
      REG_INIT_STEP_BASE + 12'h38: val = init_op(INIT_OP_MRS, 3'd6);
      REG_INIT_STEP_BASE + 12'h3C: val = 32'h0000_1000;  // tCCD_L 8 (A12:A10 = 100)
      REG_INIT_STEP_BASE + 12'h40: val = init_op(INIT_OP_MRS, 3'd5);
      REG_INIT_STEP_BASE + 12'h48: val = init_op(INIT_OP_MRS, 3'd4);
      REG_INIT_STEP_BASE + 12'h50: val = init_op(INIT_OP_MRS, 3'd2);
      REG_INIT_STEP_BASE + 12'h54: val = 32'h0000_0028;  // CWL 16
      REG_INIT_STEP_BASE + 12'h58: val = init_op(INIT_OP_MRS, 3'd1);
      REG_INIT_STEP_BASE + 12'h5C: val = 32'h0000_0001;  // DLL on
      REG_INIT_STEP_BASE + 12'h60: val = init_op(INIT_OP_MRS, 3'd0);
      REG_INIT_STEP_BASE + 12'h64: val = 32'h0000_0D50;  // CL 22, WR 24, DLL reset, BL8
      REG_INIT_STEP_BASE + 12'h68: val = init_op(INIT_OP_ZQCL, 3'd0);
      REG_INIT_STEP_BASE + 12'h70: val = init_op(INIT_OP_WAIT, 3'd0) | 32'h1000;
      REG_INIT_STEP_BASE + 12'h74: val = 32'd1024;  // tZQinit and tDLLK, nCK
      REG_INIT_STEP_BASE + 12'h78: val = init_op(INIT_OP_DFI_HS, 3'd0);  // training handoff
      REG_INIT_STEP_BASE + 12'h7C: val = 32'h0000_0001;  // dfi_init_complete low first
      default:                     val = '0;  // END
    endcase
    return val;
  endfunction

endpackage
