// ard_dfi_seq_mnt: maintenance request path of the DFI sequencer (requester MNT_DFI_SEQ).
// Function: one registered request at a time to the scheduler's maintenance port, by priority:
// the initialization list's MRS, RCW (MRS to MR7) and ZQCL, else the PREA of every populated
// rank not in power-down or self-refresh before a PHY update, else the MPR read's MRS to MR3,
// else the software MRS of MRS_CMD (after the list, with no update and no MPR read in
// progress). Each request records its owner, so the acknowledge goes to the engine that asked.
// INIT_CTRL.mrs sets mrs_busy until the MRS is acknowledged, then mrs_ack. A software MRS to
// MR3 with A2 = 1 (MPR mode) is refused: no command, mrs_refused instead of mrs_busy (MPR_CMD
// is the MPR read; nothing else holds queue issue, refresh and the recovery for a rank in MPR
// mode).
// At DDR5 (CFG.PROTO) a rank command names bank 0 of its rank (rank_gb) and every mode-register
// command is an MRS that the DDR5 command stage sends as MRW: row[7:0] OP, row[15:8] MRA,
// row[16] CW, taken from the list's argument or MRS_CMD[16:0] (an RCW step sets CW); the MR
// field of a DDR4 MRS has no meaning there, and no MRS is refused as an MPR entry.
// Latency: a request is asked for in the cycle after its engine raises it and is held until
// the ack; the next one can start in the cycle after that.
// Handshakes: maintenance valid/ack (valid and command held until ack, valid low in the cycle
// after); PREA request/done level pair with the update engine.
module ard_dfi_seq_mnt
  import ard_pkg::*;
  import ard_safety_regs_pkg::*;
#(
  parameter cfg_t        CFG   = CFG_SERVER_RDIMM,
  parameter int unsigned NR    = 4,  // ranks
  parameter int unsigned MRS_W = 26  // stored MRS_CMD bits
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  // Configuration and state of the sequencer
  input  logic [NR-1:0]     i_populated,   // DFI_CTRL.rank_en
  input  logic [NR-1:0]     i_rank_pd_sr,  // refresh manager: in power-down or self-refresh
  input  logic              i_done,        // the list is done or skipped
  input  logic              i_upd_hold,    // a PHY or controller update holds issue
  input  logic              i_mpr_busy,    // an MPR read is in progress
  // verilator lint_off UNUSEDSIGNAL
  // (the register's reserved bits between the op code and the fields are not used)
  input  logic [MRS_W-1:0]  i_mrs_cmd,     // MRS_CMD
  // verilator lint_on UNUSEDSIGNAL
  input  logic              i_mrs_start,   // INIT_CTRL.mrs written
  // Initialization list: a command step for one rank
  input  logic              i_list_req,
  input  logic [RANK_W-1:0] i_list_rank,
  input  init_op_e          i_list_op,     // MRS, RCW or ZQCL
  input  logic [2:0]        i_list_mr,
  input  logic [17:0]       i_list_arg,    // MRS op code, RCW word (DA12..DA0)
  output logic              o_list_ack,
  // PHY update: PREA of every populated rank
  input  logic              i_prea_req,
  output logic              o_prea_done,
  // MPR read: MRS to MR3
  input  logic              i_mpr_req,
  input  logic [17:0]       i_mpr_op,
  input  logic [RANK_W-1:0] i_mpr_rank,
  output logic              o_mpr_ack,
  // Maintenance request port of the scheduler
  output logic              o_mnt_valid,
  output row_cmd_t          o_mnt_cmd,
  output logic              o_mnt_urgent,
  input  logic              i_mnt_ack,
  // Software MRS status
  output logic              o_mrs_busy,
  output logic              o_mrs_ack,
  output logic              o_mrs_refused  // the last INIT_CTRL.mrs was refused (MPR entry)
);

  localparam logic [2:0] MR_RCW = 3'd7;  // RDIMM control words are written as MRS to MR7
  localparam logic [2:0] MR_MPR = 3'd3;  // MR3 holds the MPR mode
  localparam int unsigned MR3_MPR_BIT = 2;  // MR3 A2: MPR mode
  localparam bit DDR5 = (CFG.PROTO == PROTO_DDR5);
  localparam int unsigned D5_MRW_W = 17;  // row[16:0] of a DDR5 MRW: CW, MRA, OP
  localparam int unsigned D5_CW_BIT = 16;  // row[16]: the MRW writes an RCD control word

  if (NR != CFG.NUM_RANKS) begin : g_par_check
    $error("ard_dfi_seq_mnt: NR must be the ranks of CFG");
  end

  // Bank fields of a rank command at DDR4 (rank, bank group and bank of an MRS) and DDR5
  // (bank 0 of the rank: the global bank index across the three fields).
  function automatic row_cmd_t rank_cmd(input row_cmd_t c_in, input logic [RANK_W-1:0] r);
    row_cmd_t c;
    c = c_in;
    c.rank = r;
    if (DDR5) begin
      {c.rank, c.bg, c.ba} = rank_gb(CFG, r);
    end
    return c;
  endfunction

  // The request is registered in o_mnt_*: a new one starts in the cycle after an ack. Its
  // owner is recorded when it starts, so the ack goes to the engine that asked.
  typedef enum logic [1:0] {
    OWN_LIST = 2'd0,
    OWN_PREA = 2'd1,
    OWN_MRS  = 2'd2,
    OWN_MPR  = 2'd3
  } mnt_owner_e;

  row_cmd_t          mnt_cmd_nxt;
  logic              mnt_valid_r;
  logic              mnt_valid_nxt;
  row_cmd_t          mnt_cmd_r;
  mnt_owner_e        own_r;
  mnt_owner_e        own_nxt;
  logic              mnt_ack_prea;
  logic              mnt_ack_mrs;
  logic [NR-1:0]     prea_todo_r;
  logic [NR-1:0]     prea_todo_nxt;
  logic              prea_busy_r;
  logic [RANK_W-1:0] prea_rank;
  logic              mrs_busy_r;
  logic              mrs_ack_r;
  logic              mrs_refused_r;
  logic              mrs_mpr_entry;  // MRS_CMD is an MRS to MR3 with A2 = 1
  logic              mnt_prea;
  logic              mnt_mrs;
  logic              mnt_mpr;

  // ---------------------------------------------------------------------------------------------
  // Precharge of every populated rank before a PHY update, one PREA per rank, but the ranks in
  // power-down or self-refresh: the scheduler issues no PREA to them, and the refresh manager's
  // requests (their exits) wait from the update's drain on. The set is taken at the request,
  // after the drain, when no power-down or self-refresh entry or exit can still be on its way.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    prea_rank = '0;
    for (int r = NR - 1; r >= 0; r--) begin
      if (prea_todo_r[r]) begin
        prea_rank = RANK_W'(r);
      end
    end
    prea_todo_nxt = prea_todo_r;
    if (i_prea_req && !prea_busy_r) begin
      prea_todo_nxt = i_populated & ~i_rank_pd_sr;
    end else begin
      for (int r = 0; r < NR; r++) begin
        if (mnt_ack_prea && (prea_rank == RANK_W'(r))) begin
          prea_todo_nxt[r] = 1'b0;
        end
      end
    end
  end
  assign o_prea_done = prea_busy_r && (prea_todo_r == '0);

  // ---------------------------------------------------------------------------------------------
  // One maintenance request at a time: the list, else the update's PREA, else the MPR read's
  // MRS, else software MRS (which waits for the list and for no update or MPR read).
  // ---------------------------------------------------------------------------------------------
  assign mnt_prea = !i_list_req && prea_busy_r && (prea_todo_r != '0);
  assign mnt_mpr  = !i_list_req && !prea_busy_r && i_mpr_req;
  assign mnt_mrs  = !i_list_req && !prea_busy_r && i_done && !i_upd_hold && !i_mpr_busy &&
      mrs_busy_r;

  // DDR4 SDRAM standard, "Multi Purpose Register": MR3 A2 = 1 enters MPR mode.
  assign mrs_mpr_entry = !DDR5 && (i_mrs_cmd[MRS_CMD_MR_LSB+:3] == MR_MPR) &&
      i_mrs_cmd[MR3_MPR_BIT];

  assign o_list_ack   = i_mnt_ack && (own_r == OWN_LIST);
  assign mnt_ack_prea = i_mnt_ack && (own_r == OWN_PREA);
  assign mnt_ack_mrs  = i_mnt_ack && (own_r == OWN_MRS);
  assign o_mpr_ack    = i_mnt_ack && (own_r == OWN_MPR);

  always_comb begin
    logic [2:0] mr;
    mnt_cmd_nxt       = '0;
    mnt_cmd_nxt.valid = 1'b1;
    mr                = i_list_mr;
    own_nxt           = OWN_MRS;
    if (i_list_req) begin
      own_nxt          = OWN_LIST;
      mnt_cmd_nxt.rank = i_list_rank;
      if (i_list_op == INIT_OP_ZQCL) begin
        mnt_cmd_nxt.cmd = CMD_ZQCL;
      end else begin
        mr              = (i_list_op == INIT_OP_RCW) ? MR_RCW : i_list_mr;
        mnt_cmd_nxt.cmd = CMD_MRS;
        mnt_cmd_nxt.bg  = {1'b0, mr[2]};
        mnt_cmd_nxt.ba  = mr[1:0];
        mnt_cmd_nxt.row = (i_list_op == INIT_OP_RCW) ? ROW_W'(i_list_arg[12:0]) :
            ROW_W'(i_list_arg[17:0]);
      end
    end else if (mnt_prea) begin
      own_nxt          = OWN_PREA;
      mnt_cmd_nxt.cmd  = CMD_PREA;
      mnt_cmd_nxt.rank = prea_rank;
    end else if (mnt_mpr) begin
      own_nxt          = OWN_MPR;
      mnt_cmd_nxt.cmd  = CMD_MRS;
      mnt_cmd_nxt.rank = i_mpr_rank;
      mnt_cmd_nxt.bg   = '0;
      mnt_cmd_nxt.ba   = BA_W'(MR_MPR);
      mnt_cmd_nxt.row  = ROW_W'(i_mpr_op);
    end else begin
      mr               = i_mrs_cmd[MRS_CMD_MR_LSB+:3];
      mnt_cmd_nxt.cmd  = CMD_MRS;
      mnt_cmd_nxt.rank = i_mrs_cmd[MRS_CMD_RANK_LSB+:RANK_W];
      mnt_cmd_nxt.bg   = {1'b0, mr[2]};
      mnt_cmd_nxt.ba   = mr[1:0];
      mnt_cmd_nxt.row  = (mr == MR_RCW) ? ROW_W'(i_mrs_cmd[12:0]) : ROW_W'(i_mrs_cmd[17:0]);
    end
    // DDR5: the rank command's bank fields and the MRW fields of the row.
    if (DDR5) begin
      mnt_cmd_nxt = rank_cmd(mnt_cmd_nxt, mnt_cmd_nxt.rank);
      if (i_list_req && (i_list_op == INIT_OP_RCW)) begin
        mnt_cmd_nxt.row = ROW_W'({1'b1, i_list_arg[D5_CW_BIT-1:0]});
      end else if (i_list_req) begin
        mnt_cmd_nxt.row = ROW_W'(i_list_arg[D5_MRW_W-1:0]);
      end else if (!mnt_prea && !mnt_mpr) begin
        mnt_cmd_nxt.row = ROW_W'(i_mrs_cmd[D5_MRW_W-1:0]);
      end
    end
    // Held until the ack; low in the cycle after it; a new request from an idle port.
    if (mnt_valid_r) begin
      mnt_valid_nxt = !i_mnt_ack;
    end else begin
      mnt_valid_nxt = i_list_req || mnt_prea || mnt_mpr || mnt_mrs;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mnt_valid_r <= 1'b0;
      prea_todo_r <= '0;
      prea_busy_r <= 1'b0;
      mrs_busy_r  <= 1'b0;
      mrs_ack_r   <= 1'b0;
      mrs_refused_r <= 1'b0;
    end else begin
      mnt_valid_r <= mnt_valid_nxt;
      prea_todo_r <= prea_todo_nxt;
      if (i_prea_req && !prea_busy_r) begin
        prea_busy_r <= 1'b1;
      end else if (!i_prea_req) begin
        prea_busy_r <= 1'b0;
      end
      if (i_mrs_start && !mrs_busy_r) begin
        mrs_busy_r    <= !mrs_mpr_entry;
        mrs_ack_r     <= 1'b0;
        mrs_refused_r <= mrs_mpr_entry;
      end else if (mnt_ack_mrs) begin
        mrs_busy_r <= 1'b0;
        mrs_ack_r  <= 1'b1;
      end
    end
  end

  // Owner (control) and command payload (datapath), loaded when a request starts and held
  // until its ack.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r <= OWN_LIST;
    end else if (mnt_valid_nxt && !mnt_valid_r) begin
      own_r <= own_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mnt_valid_nxt && !mnt_valid_r) begin
      mnt_cmd_r <= mnt_cmd_nxt;
    end
  end

  assign o_mnt_valid  = mnt_valid_r;
  assign o_mnt_cmd    = mnt_cmd_r;
  assign o_mnt_urgent = (own_r != OWN_MRS);
  assign o_mrs_busy   = mrs_busy_r;
  assign o_mrs_ack    = mrs_ack_r;
  assign o_mrs_refused = mrs_refused_r;

`ifndef SYNTHESIS
  // Maintenance request: valid and command held until the ack, low in the cycle after it.
  a_mnt_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mnt_valid && !i_mnt_ack) |=> (o_mnt_valid && $stable(
      o_mnt_cmd
  )));
  a_mnt_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_mnt_valid && i_mnt_ack) |=>
      !o_mnt_valid);
  // A refused MRS (MPR entry) never becomes a request.
  a_mrs_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mrs_refused |-> !o_mrs_busy);
  a_ack_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mnt_ack |-> o_mnt_valid);
  // No update PREA is asked for a rank in power-down or self-refresh (at DDR4, where the rank
  // field names the rank).
  if (!DDR5) begin : g_prea_chk
    a_prea_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_mnt_valid && (own_r == OWN_PREA)) |->
        ((i_rank_pd_sr & (NR'(1) << o_mnt_cmd.rank)) == '0));
  end
  // The owner stays while a request is open.
  a_own_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_mnt_valid && !i_mnt_ack) |=> $stable(
      own_r
  ));
`endif

endmodule
