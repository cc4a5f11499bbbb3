// ard_sched_mnt: maintenance requests of the scheduler's row-command slot.
// Function: stage 1 selects one request (urgent ones first, then the lowest requester index)
// and decides what it needs next: a command that needs its rank idle (REF, ZQCS, ZQCL, MRS,
// SRE, PDE) while a bank of the rank is open first gets a PREA of the rank (the drain), and
// while it waits no ACT goes to that rank (urgent: no column command either); any other
// command (PREA, PRE, PDX, SRX, or an idle-rank command on an idle rank) is issued directly.
// Its legality comes from the timing answer for the rank (or bank) and the command in the
// output register. Stage 2 applies the output register's command again at distance 1 and
// offers the command to the row slot, where maintenance comes before queue commands.
// Latency: request to o_row_cmd at least 2 cycles; the requester holds valid and the command
// until o_mnt_ack (a pulse when the command itself, not its drain PREA, is in o_row_cmd) and
// drops valid in the cycle after it.
// Handshakes: valid/ack per requester. A requester whose enable (i_mnt_en) is low is not
// selected, and a selection of it in the output register (its command or its drain PREA) is
// not offered: its held request waits, unchanged, until the enable returns.
// A command names its bank by the global bank index in its fields {rank, bg, ba}; a rank
// command names bank 0 of its rank (rank_gb); the rank comes from gb_rank in both protocols.
module ard_sched_mnt
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_sched_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  // Requests
  input  logic [NUM_MNT-1:0]                  i_mnt_valid,
  input  row_cmd_t [NUM_MNT-1:0]              i_mnt_cmd,
  input  logic [NUM_MNT-1:0]                  i_mnt_urgent,
  input  logic [NUM_MNT-1:0]                  i_mnt_en,      // requester may be selected
  input  logic [NUM_MNT-1:0]                  i_ack_r,       // ack in the output register
  // Stage-1 view: bank state and earliest phases two cycles ahead
  input  logic [CFG.NUM_GBANKS-1:0]           i_open,
  input  phase_ok_t [CFG.NUM_GBANKS-1:0]      i_pre_ok,
  input  phase_ok_t [CFG.NUM_RANKS-1:0][NUM_RANK_CMDS-1:0] i_rank_ok,
  // Stage-2 view: the output register's commands at distance 1
  input  row_cmd_t                            i_x1_row,
  input  col_cmd_t                            i_x1_col,
  input  kp_tab_t                             i_kp1,
  input  logic                                i_gear_down,
  // Blocks of queue commands per rank (from the registered selection)
  output logic [CFG.NUM_RANKS-1:0]            o_act_block,
  output logic [CFG.NUM_RANKS-1:0]            o_col_block,
  // Row-slot candidate
  output logic                                o_valid,
  output row_cmd_t                            o_cmd,
  output logic [NUM_MNT-1:0]                  o_ack,         // one-hot with o_valid, or zero
  output logic                                o_urgent       // the request is urgent
);

  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned BIDX_W = $clog2(NB);
  localparam int unsigned MW = $clog2(NUM_MNT);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_sched_mnt: unsupported configuration");
  end

  logic [NUM_MNT-1:0] req;
  logic               sel_found;
  logic [MW-1:0]      sel_idx;
  row_cmd_t           sel_cmd;
  logic               sel_idle_need;
  logic               rank_idle;
  logic               drain;
  row_cmd_t           issue_cmd;
  phase_ok_t          issue_ok;
  int                 rank_i;
  logic [BIDX_W-1:0]  bank_i;

  // Registered selection
  logic               sel_valid_r;
  logic [MW-1:0]      sel_idx_r;
  row_cmd_t           cmd_r;
  logic               drain_r;
  logic               idle_need_r;
  logic               urgent_r;
  logic               ok_r;

  // Selection: urgent first, then the lowest index, among the enabled requesters; a request
  // acknowledged by the output register is not selected again.
  always_comb begin
    req       = i_mnt_valid & i_mnt_en & ~i_ack_r;
    sel_found = 1'b0;
    sel_idx   = '0;
    for (int m = NUM_MNT - 1; m >= 0; m--) begin
      if (req[m]) begin
        sel_found = 1'b1;
        sel_idx   = MW'(m);
      end
    end
    for (int m = NUM_MNT - 1; m >= 0; m--) begin
      if (req[m] && i_mnt_urgent[m]) begin
        sel_idx = MW'(m);
      end
    end
    sel_cmd = i_mnt_cmd[sel_idx];
  end

  // Drain or command, and its legality two cycles ahead
  // verilator lint_off UNUSEDSIGNAL
  // (rank bits above NUM_RANKS are zero and not decoded)
  always_comb begin
    logic [GBANK_W-1:0] gb;
    gb            = row_gb(sel_cmd);
    rank_i        = int'(rank_idx(CFG, gb));
    bank_i        = gb[BIDX_W-1:0];
    rank_idle     = (i_open[rank_i*CFG.BANKS_PER_RANK +: CFG.BANKS_PER_RANK] == '0);
    sel_idle_need = needs_idle(sel_cmd.cmd);
    drain         = sel_idle_need && !rank_idle;
    issue_cmd     = sel_cmd;
    if (drain) begin
      issue_cmd.cmd = CMD_PREA;
    end
    if (issue_cmd.cmd == CMD_PRE) begin
      issue_ok = i_pre_ok[bank_i];
    end else begin
      issue_ok = i_rank_ok[rank_i][rank_class(issue_cmd.cmd)];
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
    end else begin
      sel_valid_r <= sel_found;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_idx_r   <= sel_idx;
    cmd_r       <= issue_cmd;
    cmd_r.phase <= issue_ok.phase;
    drain_r     <= drain;
    idle_need_r <= sel_idle_need;
    urgent_r    <= i_mnt_urgent[sel_idx];
    ok_r        <= !issue_ok.blocked;
  end

  // Blocks of queue commands to the rank being drained
  always_comb begin
    for (int r = 0; r < NR; r++) begin
      o_act_block[r] = sel_valid_r && idle_need_r &&
                       (gb_rank(CFG, row_gb(cmd_r)) == RANK_W'(r));
      o_col_block[r] = o_act_block[r] && urgent_r;
    end
  end

  // Stage 2: the output register's commands at distance 1, gear-down
  always_comb begin
    phase_ok_t s1;
    phase_ok_t fin;
    s1.blocked = 1'b0;
    s1.phase   = cmd_r.phase;
    fin        = gear_down(later(s1, inflight(CFG, (cmd_r.cmd == CMD_PRE) ? TGT_PRE : TGT_RANK,
                                              row_gb(cmd_r), i_x1_row, i_x1_col, i_kp1)),
                           i_gear_down);
    // The enable is applied again here: a requester disabled in this cycle gets neither its
    // command nor its drain PREA from the selection of the previous cycle.
    o_valid    = sel_valid_r && ok_r && i_mnt_valid[sel_idx_r] && i_mnt_en[sel_idx_r] &&
                 !i_ack_r[sel_idx_r] && !fin.blocked;
    o_cmd      = cmd_r;
    o_cmd.valid = o_valid;
    o_cmd.phase = fin.phase;
    o_urgent   = urgent_r;
    o_ack      = '0;
    if (o_valid && !drain_r) begin
      o_ack[sel_idx_r] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Only row-slot maintenance commands are accepted.
  a_mnt_cmd_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sel_found) |-> (sel_cmd.cmd != CMD_ACT) && !is_col_cmd(
      sel_cmd.cmd
  ) && (sel_cmd.cmd != CMD_NOP));
  a_ack_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ack));
  // A disabled requester gets no command (and no drain PREA) in the row slot.
  a_en_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_mnt_en[sel_idx_r]);
`endif

endmodule
