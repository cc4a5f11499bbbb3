// ard_dfi_seq_regs: registers of the DFI sequencer.
// Function: the 16 INIT_STEP op/arg pairs, MRS_CMD, MPR_CMD, UPD_CTRL and CTRLUPD_INTERVAL,
// decoded from the register write stream with byte strobes and reset to their specified
// values (the list's reset value is the DDR4 power-up sequence); bits without a field are not
// stored, so they read 0 and ignore writes (doc/registers.rst); the INIT_CTRL command pulses
// (start, mrs, mpr); the read multiplexer of the sequencer's addresses, with INIT_STATUS and
// MPR_DATA from the sequencer.
// Latency: a written value is in the outputs from the cycle after the write pulse; the command
// pulses are combinational from the write pulse; read data is combinational from i_ureg_addr.
// Handshakes: register write stream (one pulse per accepted write) and read multiplexer.
module ard_dfi_seq_regs
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_safety_regs_pkg::*;
#(
  parameter int unsigned STEP_W = 4,   // step index width
  parameter int unsigned OP_W   = 13,  // stored INIT_STEP_OP bits
  parameter int unsigned ARG_W  = 24,  // stored INIT_STEP_ARG bits
  parameter int unsigned MRS_W  = 26,  // stored MRS_CMD bits (30 with a channel mask)
  parameter int unsigned MPR_W  = 26   // stored MPR_CMD bits
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  // Register write stream and read multiplexer
  input  logic                             i_reg_wr_valid,
  input  reg_addr_t                        i_reg_wr_addr,
  input  reg_data_t                        i_reg_wr_data,
  input  reg_strb_t                        i_reg_wr_strb,
  input  reg_addr_t                        i_ureg_addr,
  output reg_data_t                        o_reg_rdata,     // zero outside these addresses
  // Read-only values of the sequencer
  input  reg_data_t                        i_init_status,   // INIT_STATUS
  input  reg_data_t                        i_mpr_data,      // MPR_DATA
  // Register contents
  output logic [INIT_STEPS-1:0][OP_W-1:0]  o_step_op,
  output logic [INIT_STEPS-1:0][ARG_W-1:0] o_step_arg,
  output logic [MRS_W-1:0]                 o_mrs_cmd,       // MRS_CMD
  output logic [MPR_W-1:0]                 o_mpr_cmd,       // MPR_CMD
  output logic [4:0]                       o_upd_ctrl,      // UPD_CTRL
  output logic [31:0]                      o_ctrlupd_intv,  // CTRLUPD_INTERVAL
  // INIT_CTRL command pulses
  output logic                             o_start,         // INIT_CTRL.start written
  output logic                             o_mrs,           // INIT_CTRL.mrs written
  output logic                             o_mpr            // INIT_CTRL.mpr written
);

  if ((1 << STEP_W) != INIT_STEPS) begin : g_par_check
    $error("ard_dfi_seq_regs: STEP_W must index the INIT_STEPS steps");
  end
  if ((OP_W > 13) || (MRS_W > 30) || (MPR_W > 26)) begin : g_width_check
    $error("ard_dfi_seq_regs: a register is stored wider than its fields");
  end

  // Fields of the registers (doc/registers.rst); every other bit reads 0 and ignores writes.
  localparam int unsigned MPR_OP_W = 18;  // MPR_CMD [17:0]: MR3 op code
  localparam int unsigned MPR_LOC_LSB = 20;  // MPR_CMD [21:20]: MPR location
  localparam int unsigned MPR_RANK_LSB = 24;  // MPR_CMD [25:24]: rank
  localparam logic [31:0] STEP_OP_FIELDS = 32'hF | (32'h7 << INIT_OP_MR_LSB) |
      (32'hF << INIT_OP_RANK_LSB) | (32'h1 << INIT_OP_NCK_BIT);
  // MRS_CMD: op code, mode register, rank, and with two channels (MRS_W = 30) the channel mask
  localparam logic [31:0] MRS_CMD_FIELDS = ((32'h1 << MRS_CMD_MR_LSB) - 1) |
      (32'h7 << MRS_CMD_MR_LSB) | (32'((1 << RANK_W) - 1) << MRS_CMD_RANK_LSB) |
      ((MRS_W > MRS_CMD_CH_LSB) ? (32'((1 << (MRS_W - MRS_CMD_CH_LSB)) - 1) << MRS_CMD_CH_LSB) :
                                  32'h0);
  localparam logic [31:0] MPR_CMD_FIELDS = ((32'h1 << MPR_OP_W) - 1) | (32'h3 << MPR_LOC_LSB) |
      (32'((1 << RANK_W) - 1) << MPR_RANK_LSB);

  logic [INIT_STEPS-1:0][OP_W-1:0]  step_op_r;
  logic [INIT_STEPS-1:0][ARG_W-1:0] step_arg_r;
  logic [MRS_W-1:0]                 mrs_cmd_r;
  logic [MPR_W-1:0]                 mpr_cmd_r;
  logic [4:0]                       upd_ctrl_r;
  logic [31:0]                      ctrlupd_intv_r;
  logic                             ctrl_wr;

  function automatic reg_data_t merge(input reg_data_t old, input reg_data_t wdata,
                                      input reg_strb_t strb);
    reg_data_t v;
    for (int b = 0; b < 4; b++) begin
      v[b*8+:8] = strb[b] ? wdata[b*8+:8] : old[b*8+:8];
    end
    return v;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // (the step index is the address bits above the OP/ARG word bit)
  function automatic logic [STEP_W-1:0] step_idx(input reg_addr_t addr);
    return addr[STEP_W+2:3];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic bit is_step(input reg_addr_t addr);
    return (addr >= REG_INIT_STEP_BASE) && (addr <= REG_INIT_STEP_LAST);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // INIT_CTRL command pulses
  // ---------------------------------------------------------------------------------------------
  assign ctrl_wr = i_reg_wr_valid && (i_reg_wr_addr == REG_INIT_CTRL) && i_reg_wr_strb[0];
  assign o_start = ctrl_wr && i_reg_wr_data[INIT_CTRL_START_BIT];
  assign o_mrs   = ctrl_wr && i_reg_wr_data[INIT_CTRL_MRS_BIT];
  assign o_mpr   = ctrl_wr && i_reg_wr_data[INIT_CTRL_MPR_BIT];

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < INIT_STEPS; s++) begin
        step_op_r[s]  <= OP_W'(init_step_reset(REG_INIT_STEP_BASE + reg_addr_t'(8 * s)));
        step_arg_r[s] <= ARG_W'(init_step_reset(REG_INIT_STEP_BASE + reg_addr_t'(8 * s + 4)));
      end
      mrs_cmd_r      <= MRS_W'(safety_reg_reset(REG_MRS_CMD));
      mpr_cmd_r      <= MPR_W'(safety_reg_reset(REG_MPR_CMD));
      upd_ctrl_r     <= 5'(safety_reg_reset(REG_UPD_CTRL));
      ctrlupd_intv_r <= safety_reg_reset(REG_CTRLUPD_INTERVAL);
    end else if (i_reg_wr_valid) begin
      if (is_step(i_reg_wr_addr) && !i_reg_wr_addr[2]) begin
        step_op_r[step_idx(i_reg_wr_addr)] <=
            OP_W'(merge(32'(step_op_r[step_idx(i_reg_wr_addr)]), i_reg_wr_data, i_reg_wr_strb) &
                  STEP_OP_FIELDS);
      end
      if (is_step(i_reg_wr_addr) && i_reg_wr_addr[2]) begin
        step_arg_r[step_idx(i_reg_wr_addr)] <=
            ARG_W'(merge(32'(step_arg_r[step_idx(i_reg_wr_addr)]), i_reg_wr_data, i_reg_wr_strb));
      end
      if (i_reg_wr_addr == REG_MRS_CMD) begin
        mrs_cmd_r <= MRS_W'(merge(32'(mrs_cmd_r), i_reg_wr_data, i_reg_wr_strb) & MRS_CMD_FIELDS);
      end
      if (i_reg_wr_addr == REG_MPR_CMD) begin
        mpr_cmd_r <= MPR_W'(merge(32'(mpr_cmd_r), i_reg_wr_data, i_reg_wr_strb) & MPR_CMD_FIELDS);
      end
      if (i_reg_wr_addr == REG_UPD_CTRL) begin
        upd_ctrl_r <= 5'(merge(32'(upd_ctrl_r), i_reg_wr_data, i_reg_wr_strb));
      end
      if (i_reg_wr_addr == REG_CTRLUPD_INTERVAL) begin
        ctrlupd_intv_r <= merge(ctrlupd_intv_r, i_reg_wr_data, i_reg_wr_strb);
      end
    end
  end

  assign o_step_op      = step_op_r;
  assign o_step_arg     = step_arg_r;
  assign o_mrs_cmd      = mrs_cmd_r;
  assign o_mpr_cmd      = mpr_cmd_r;
  assign o_upd_ctrl     = upd_ctrl_r;
  assign o_ctrlupd_intv = ctrlupd_intv_r;

  // ---------------------------------------------------------------------------------------------
  // Read multiplexer (zero outside this unit's addresses)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    o_reg_rdata = '0;
    if (is_step(i_ureg_addr) && (i_ureg_addr[1:0] == 2'b00)) begin
      o_reg_rdata = i_ureg_addr[2] ? 32'(step_arg_r[step_idx(i_ureg_addr)]) :
          32'(step_op_r[step_idx(i_ureg_addr)]);
    end
    unique case (i_ureg_addr)
      REG_INIT_STATUS:      o_reg_rdata = i_init_status;
      REG_MRS_CMD:          o_reg_rdata = 32'(mrs_cmd_r);
      REG_MPR_CMD:          o_reg_rdata = 32'(mpr_cmd_r);
      REG_MPR_DATA:         o_reg_rdata = i_mpr_data;
      REG_UPD_CTRL:         o_reg_rdata = 32'(upd_ctrl_r);
      REG_CTRLUPD_INTERVAL: o_reg_rdata = ctrlupd_intv_r;
      default:              ;
    endcase
  end

`ifndef SYNTHESIS
  // The three INIT_CTRL commands are pulses of the write stream.
  a_cmd_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_start || o_mrs || o_mpr) |-> i_reg_wr_valid);
  // No register holds a bit outside its fields.
  a_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((32'(mrs_cmd_r) & ~MRS_CMD_FIELDS) == '0) && ((32'(mpr_cmd_r) & ~MPR_CMD_FIELDS) == '0));
`endif

endmodule
