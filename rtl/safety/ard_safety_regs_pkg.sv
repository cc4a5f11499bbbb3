// ard_safety_regs_pkg: registers owned by the DFI sequencer and the safety supervisor
// (ard_dfi_seq, ard_safety): fault collector, initialization list, handshake timeouts and
// watchdogs: addresses, access types and reset values.
// Function: constants and functions only. The register file refuses or accepts an access by
// safety_reg_access; the owning units decode the register write stream and return read data
// for their addresses (zero for any other address). Addresses free for these units' registers:
// 0x808-0x81C, 0xA08-0xA0C, 0xA20-0xA7C, 0xB0C-0xBFC.
package ard_safety_regs_pkg;

  import ard_pkg::*;
  import ard_csr_pkg::*;

  localparam reg_addr_t REG_FAULT_STATUS = 12'h800;  // W1C [0] ce, [1] ue, [2] fatal
  localparam reg_addr_t REG_FAULT_ENABLE = 12'h804;
  localparam reg_addr_t REG_INIT_CTRL = 12'hA00;
  localparam reg_addr_t REG_INIT_STATUS = 12'hA04;
  localparam reg_addr_t REG_TMO_INIT = 12'hA10;
  localparam reg_addr_t REG_TMO_CTRLUPD = 12'hA14;
  localparam reg_addr_t REG_TMO_PHYUPD = 12'hA18;
  localparam reg_addr_t REG_TMO_LP = 12'hA1C;
  localparam reg_addr_t REG_INIT_STEP_BASE = 12'hA80;  // step n: OP at +8n, ARG at +8n+4
  localparam int unsigned INIT_STEPS = 16;
  localparam reg_addr_t REG_INIT_STEP_LAST = REG_INIT_STEP_BASE + reg_addr_t'(8 * INIT_STEPS - 4);
  localparam reg_addr_t REG_WDOG_PORT = 12'hB00;
  localparam reg_addr_t REG_WDOG_REFRESH = 12'hB04;
  localparam reg_addr_t REG_WDOG_PROGRESS = 12'hB08;

  // Initialization-list operations (INIT_STEP_OP[3:0]; [7:4] mode register for MRS).
  typedef enum logic [3:0] {
    INIT_OP_END = 4'd0,
    INIT_OP_RESET_LOW = 4'd1,
    INIT_OP_RESET_HIGH = 4'd2,
    INIT_OP_CKE_LOW = 4'd3,
    INIT_OP_CKE_HIGH = 4'd4,
    INIT_OP_MRS = 4'd5,  // ARG[17:0]: op code, tMRD / tMOD observed
    INIT_OP_ZQCL = 4'd6,  // tZQinit (tim.zqcl) observed
    INIT_OP_WAIT = 4'd7  // ARG[23:0]: controller cycles
  } init_op_e;

  function automatic reg_access_e safety_reg_access(input reg_addr_t addr);
    reg_access_e acc;
    acc = ACC_NONE;
    if (addr[1:0] != 2'b00) begin
      acc = ACC_NONE;
    end else if (addr == REG_FAULT_STATUS) begin
      acc = ACC_W1C;
    end else if (addr == REG_INIT_STATUS) begin
      acc = ACC_RO;
    end else if ((addr == REG_FAULT_ENABLE) || (addr == REG_INIT_CTRL) ||
                 ((addr >= REG_TMO_INIT) && (addr <= REG_TMO_LP)) ||
                 ((addr >= REG_INIT_STEP_BASE) && (addr <= REG_INIT_STEP_LAST)) ||
                 ((addr >= REG_WDOG_PORT) && (addr <= REG_WDOG_PROGRESS))) begin
      acc = ACC_RW;
    end
    return acc;
  endfunction

  function automatic reg_data_t safety_reg_reset(input reg_addr_t addr);
    reg_data_t val;
    val = '0;
    unique case (addr)
      REG_FAULT_ENABLE:  val = 32'h0000_0007;  // CE, UE and fatal outputs enabled
      REG_TMO_INIT:      val = 32'h0010_0000;  // DFI init_start to init_complete
      REG_TMO_CTRLUPD:   val = 32'h0000_1000;
      REG_TMO_PHYUPD:    val = 32'h0000_1000;
      REG_TMO_LP:        val = 32'h0000_0400;
      REG_WDOG_PORT:     val = 32'h0010_0000;  // cycles a port transaction may take
      REG_WDOG_REFRESH:  val = 32'h0000_8000;  // cycles past tREFI x 9 without REF
      REG_WDOG_PROGRESS: val = 32'h0010_0000;  // cycles without any command while busy
      default:           val = init_step_reset(addr);
    endcase
    return val;
  endfunction

  // Default initialization list: DDR4 power-up with the test plan's DDR4-3200 mode registers.
  function automatic reg_data_t init_step_reset(input reg_addr_t addr);
    reg_data_t val;
    val = '0;
    unique case (addr)
      REG_INIT_STEP_BASE + 12'h00: val = {28'd0, INIT_OP_RESET_LOW};
      REG_INIT_STEP_BASE + 12'h08: val = {28'd0, INIT_OP_WAIT};
      REG_INIT_STEP_BASE + 12'h0C: val = 32'd80_000;  // 200 us
      REG_INIT_STEP_BASE + 12'h10: val = {28'd0, INIT_OP_RESET_HIGH};
      REG_INIT_STEP_BASE + 12'h18: val = {28'd0, INIT_OP_WAIT};
      REG_INIT_STEP_BASE + 12'h1C: val = 32'd200_000;  // 500 us
      REG_INIT_STEP_BASE + 12'h20: val = {28'd0, INIT_OP_CKE_HIGH};
      REG_INIT_STEP_BASE + 12'h28: val = {28'd0, INIT_OP_WAIT};
      REG_INIT_STEP_BASE + 12'h2C: val = 32'd144;  // tXPR = tRFC + 10 ns
      REG_INIT_STEP_BASE + 12'h30: val = {24'd0, 4'd3, INIT_OP_MRS};  // MR3
      REG_INIT_STEP_BASE + 12'h38: val = {24'd0, 4'd6, INIT_OP_MRS};  // MR6
      REG_INIT_STEP_BASE + 12'h3C: val = 32'h0000_0800;  // tCCD_L 8
      REG_INIT_STEP_BASE + 12'h40: val = {24'd0, 4'd5, INIT_OP_MRS};  // MR5
      REG_INIT_STEP_BASE + 12'h48: val = {24'd0, 4'd4, INIT_OP_MRS};  // MR4
      REG_INIT_STEP_BASE + 12'h50: val = {24'd0, 4'd2, INIT_OP_MRS};  // MR2
      REG_INIT_STEP_BASE + 12'h54: val = 32'h0000_0028;  // CWL 16
      REG_INIT_STEP_BASE + 12'h58: val = {24'd0, 4'd1, INIT_OP_MRS};  // MR1
      REG_INIT_STEP_BASE + 12'h5C: val = 32'h0000_0001;  // DLL on
      REG_INIT_STEP_BASE + 12'h60: val = {24'd0, 4'd0, INIT_OP_MRS};  // MR0
      REG_INIT_STEP_BASE + 12'h64: val = 32'h0000_0D50;  // CL 22, WR 24, DLL reset, BL8
      REG_INIT_STEP_BASE + 12'h68: val = {28'd0, INIT_OP_ZQCL};
      default:                     val = '0;  // END
    endcase
    return val;
  endfunction

endpackage
