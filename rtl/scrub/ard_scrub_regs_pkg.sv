// ard_scrub_regs_pkg: registers owned by the scrub unit and the error log (ard_scrub,
// ard_errlog): addresses, access types and reset values.
// Function: constants and functions only. The register file refuses or accepts an access by
// scrub_reg_access; the owning unit decodes the register write stream and returns read data
// for its addresses (zero for any other address). Free addresses of this unit's ranges:
// 0x8B0-0x8BC, 0x974-0x9FC. Fields: doc/registers.rst.
package ard_scrub_regs_pkg;

  import ard_pkg::*;
  import ard_csr_pkg::*;

  // Error log (ard_errlog): first and latest record, overflow, clear, per-class interrupts.
  localparam reg_addr_t REG_ELOG_FIRST_ADDR = 12'h820;
  localparam reg_addr_t REG_ELOG_FIRST_SYN0 = 12'h824;
  localparam reg_addr_t REG_ELOG_FIRST_SYN1 = 12'h828;
  localparam reg_addr_t REG_ELOG_FIRST_INFO = 12'h82C;
  localparam reg_addr_t REG_ELOG_LAST_ADDR = 12'h830;
  localparam reg_addr_t REG_ELOG_LAST_SYN0 = 12'h834;
  localparam reg_addr_t REG_ELOG_LAST_SYN1 = 12'h838;
  localparam reg_addr_t REG_ELOG_LAST_INFO = 12'h83C;
  localparam reg_addr_t REG_ELOG_OVERFLOW = 12'h840;
  localparam reg_addr_t REG_ELOG_CTRL = 12'h844;
  localparam reg_addr_t REG_ELOG_FIRST_ADDR_RX = 12'h848;
  localparam reg_addr_t REG_ELOG_FIRST_POS0 = 12'h84C;
  localparam reg_addr_t REG_ELOG_FIRST_POS1 = 12'h850;
  localparam reg_addr_t REG_ELOG_FIRST_POS2 = 12'h854;
  localparam reg_addr_t REG_ELOG_FIRST_TIME = 12'h858;
  localparam reg_addr_t REG_ELOG_FIRST_SRC = 12'h85C;
  localparam reg_addr_t REG_ELOG_LAST_ADDR_RX = 12'h860;
  localparam reg_addr_t REG_ELOG_LAST_POS0 = 12'h864;
  localparam reg_addr_t REG_ELOG_LAST_POS1 = 12'h868;
  localparam reg_addr_t REG_ELOG_LAST_POS2 = 12'h86C;
  localparam reg_addr_t REG_ELOG_LAST_TIME = 12'h870;
  localparam reg_addr_t REG_ELOG_LAST_SRC = 12'h874;
  localparam reg_addr_t REG_ELOG_IRQ_STATUS = 12'h878;
  localparam reg_addr_t REG_ELOG_IRQ_ENABLE = 12'h87C;

  // Device CE counters and marks (ard_errlog_dev).
  localparam reg_addr_t REG_DEV_CE_BASE = 12'h880;  // 5 registers, 4 devices of 8 bits each
  localparam int unsigned DEV_CE_REGS = 5;
  localparam reg_addr_t REG_DEV_CE_LAST = REG_DEV_CE_BASE + reg_addr_t'(4 * (DEV_CE_REGS - 1));
  localparam reg_addr_t REG_DEV_CE_SEL = 12'h894;  // rank shown in DEV_CE_CNT0..4
  localparam reg_addr_t REG_DEV_CE_LEAK = 12'h898;  // decrement interval, 1024 cycles
  localparam reg_addr_t REG_DEV_CE_CTRL = 12'h89C;  // [0] clear all counters
  localparam reg_addr_t REG_DEV_MARK = 12'h8A0;
  localparam reg_addr_t REG_DEV_MARK_STATUS = 12'h8A4;
  localparam reg_addr_t REG_DEV_MARK_CTRL = 12'h8A8;  // [0] allow a mark that leaves no margin
  localparam reg_addr_t REG_DEV_MARK_MARGIN = 12'h8AC;  // detection margin, refusals (W1C [1])

  // DEV_MARK_CTRL and DEV_MARK_MARGIN fields.
  localparam int unsigned DEV_MARK_CTRL_NOMARGIN_EN_BIT = 0;
  localparam int unsigned DEV_MARK_MARGIN_DEGRADED_BIT = 0;  // a no-margin mark is in force
  localparam int unsigned DEV_MARK_MARGIN_REFUSED_BIT = 1;  // automatic mark refused (W1C)
  localparam int unsigned DEV_MARK_MARGIN_SW_REFUSED_BIT = 2;  // last DEV_MARK write refused

  // Patrol scrub and ECC initialization (ard_scrub).
  localparam reg_addr_t REG_SCRUB_CTRL = 12'h940;
  localparam reg_addr_t REG_SCRUB_INTERVAL = 12'h944;
  localparam reg_addr_t REG_SCRUB_STATUS = 12'h948;
  localparam reg_addr_t REG_SCRUB_START = 12'h94C;
  localparam reg_addr_t REG_SCRUB_END = 12'h950;
  localparam reg_addr_t REG_SCRUB_RANKS = 12'h954;
  localparam reg_addr_t REG_SCRUB_INFO = 12'h958;
  localparam reg_addr_t REG_SCRUB_CUR = 12'h95C;
  localparam reg_addr_t REG_SCRUB_WB_CNT = 12'h960;
  localparam reg_addr_t REG_SCRUB_ERR_CNT = 12'h964;
  localparam reg_addr_t REG_ECC_INIT_CTRL = 12'h968;
  localparam reg_addr_t REG_SCRUB_PASS_TIME = 12'h96C;
  localparam reg_addr_t REG_SCRUB_DEMAND_CNT = 12'h970;

  // SCRUB_CTRL fields.
  localparam int unsigned SCRUB_CTRL_EN_BIT = 0;  // patrol scrub on
  localparam int unsigned SCRUB_CTRL_ONCE_BIT = 1;  // stop after one pass
  localparam int unsigned SCRUB_CTRL_POISON_BIT = 2;  // write UE lines back poisoned
  localparam int unsigned SCRUB_CTRL_PASS_TIME_BIT = 3;  // rate from SCRUB_PASS_TIME

  // Error-log record classes (ELOG_*_INFO[3:0]); ELOG_IRQ_STATUS/ENABLE have one bit each.
  typedef enum logic [3:0] {
    LOG_NONE      = 4'd0,
    LOG_CE        = 4'd1,   // corrected data error (decoder)
    LOG_ADDR      = 4'd2,   // address error (decoder)
    LOG_POISON    = 4'd3,   // poisoned line read (decoder)
    LOG_UE        = 4'd4,   // uncorrectable (decoder)
    LOG_WBUF_CE   = 4'd5,   // write-buffer SEC-DED single-bit corrected
    LOG_WBUF_UE   = 4'd6,   // write-buffer SEC-DED double-bit
    LOG_ENC_PAR   = 4'd7,   // parity mismatch at the encoder
    LOG_PORT_PAR  = 4'd8,   // AXI parity error at a port
    LOG_CA_ALERT  = 4'd9,   // ALERT_n for CA parity
    LOG_CRC_ALERT = 4'd10,  // ALERT_n for write CRC
    LOG_CIM_VIOL  = 4'd11,  // command monitor violation
    LOG_DEV_MARK  = 4'd12,  // a device was marked failed by its CE counter
    LOG_RD_VALID  = 4'd13,  // missing or extra dfi_rddata_valid
    LOG_MARK_REFUSED = 4'd14  // a device crossed its threshold; a mark there leaves no margin
  } log_class_e;
  localparam int unsigned NUM_LOG_CLASS = 15;

  // Channel of a record (ELOG_*_INFO[28]; the subchannel at server-ddr5, 0 with one channel).
  localparam int unsigned ELOG_INFO_CH_LSB = 28;
  // Record source (ELOG_*_INFO[5:4]).
  typedef enum logic [1:0] {
    LOG_SRC_PORT  = 2'd0,  // port read: port and reorder slot in the record
    LOG_SRC_RMW   = 2'd1,  // read of a read-modify-write
    LOG_SRC_SCRUB = 2'd2,  // patrol-scrub read
    LOG_SRC_OTHER = 2'd3   // not a decoded line (write path, port, monitor, marks)
  } log_src_e;

  function automatic reg_access_e scrub_reg_access(input reg_addr_t addr);
    reg_access_e acc;
    acc = ACC_NONE;
    if (addr[1:0] != 2'b00) begin
      acc = ACC_NONE;
    end else if (((addr >= REG_ELOG_FIRST_ADDR) && (addr <= REG_ELOG_OVERFLOW)) ||
                 ((addr >= REG_ELOG_FIRST_ADDR_RX) && (addr <= REG_ELOG_LAST_SRC)) ||
                 ((addr >= REG_DEV_CE_BASE) && (addr <= REG_DEV_CE_LAST)) ||
                 (addr == REG_DEV_MARK_STATUS) || (addr == REG_SCRUB_STATUS) ||
                 ((addr >= REG_SCRUB_INFO) && (addr <= REG_SCRUB_ERR_CNT)) ||
                 (addr == REG_SCRUB_DEMAND_CNT)) begin
      acc = ACC_RO;
    end else if ((addr == REG_ELOG_CTRL) || (addr == REG_DEV_CE_CTRL) ||
                 (addr == REG_ECC_INIT_CTRL)) begin
      acc = ACC_WO;
    end else if ((addr == REG_ELOG_IRQ_STATUS) || (addr == REG_DEV_MARK_MARGIN)) begin
      acc = ACC_W1C;
    end else if ((addr == REG_ELOG_IRQ_ENABLE) || (addr == REG_DEV_CE_SEL) ||
                 (addr == REG_DEV_CE_LEAK) || (addr == REG_DEV_MARK) ||
                 (addr == REG_DEV_MARK_CTRL) ||
                 ((addr >= REG_SCRUB_CTRL) && (addr <= REG_SCRUB_INTERVAL)) ||
                 ((addr >= REG_SCRUB_START) && (addr <= REG_SCRUB_RANKS)) ||
                 (addr == REG_SCRUB_PASS_TIME)) begin
      acc = ACC_RW;
    end
    return acc;
  endfunction

  function automatic reg_data_t scrub_reg_reset(input reg_addr_t addr);
    reg_data_t val;
    val = '0;
    case (addr)
      REG_SCRUB_INTERVAL:  val = 32'h0001_0000;  // cycles between patrol-scrub reads
      REG_SCRUB_END:       val = 32'h1FFF_FFFF;  // every bank, row and column
      REG_SCRUB_RANKS:     val = 32'h0000_000F;  // every populated rank
      REG_ELOG_IRQ_ENABLE: val = 32'h0000_7FFE;  // every class
      REG_DEV_MARK_MARGIN: val = 32'h0000_0080;  // 8 check symbols for detection, no mark
      default:             val = '0;
    endcase
    return val;
  endfunction

endpackage
