// ard_sched_elig: scheduler stage 1 for one queue: per-bank eligibility, registered.
// Function: every bank combines its own state (open, earliest phases of ACT, PRE and this
// queue's column command from the timing answers and the command in the output register,
// auto-precharge decision, pending-hit summaries) and its rank's blocks (maintenance drain,
// power-down, halt) into eligibility bits per class of entry, so that an entry needs one
// lookup by its bank index in stage 2 and no entry reads a multi-bit bank state:
//   column, entry not starved (col_n) or starved (col_s): bank open, column command not
//            blocked, rank not blocked; entries that are not starved also wait while a starved
//            entry of the batch direction needs a new row for the bank;
//   row, entry not starved and not in retry (row_n): ACT of a closed bank (same starved-row
//            rule), or PRE of an open bank when no hit that could be served is pending
//            (FR-FCFS: hits of this queue and of the batch direction);
//   row, entry starved or in retry (row_x): ACT of a closed bank, or PRE of an open bank when
//            no starved hit is pending (two starved entries of one bank never close each
//            other's row in turn; a retry forces the row to be reopened).
// The bank's candidates of stage 1 are its oldest pending hit and its oldest pending miss; the
// oldest is the longest waiting, so a candidate is starved exactly when the bank has a starved
// entry of its kind, and o_el_hit / o_el_miss give the class bit that applies to it
// (combinational, for the candidates' lookup in stage 1). It also flags, per rank and bank
// group, a starved hit whose column command is legal, and per rank, a starved entry that waits
// for an ACT, for the starvation protection of stage 2.
// Latency: one cycle (registered outputs); o_el_hit / o_el_miss combinational. Handshakes: none.
module ard_sched_elig
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_sched_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  // Per bank: state, summaries and earliest phases for a command two cycles from now
  input  logic [CFG.NUM_GBANKS-1:0]           i_open,
  input  logic [CFG.NUM_GBANKS-1:0]           i_hit_block,  // a hit that holds the row
  input  logic [CFG.NUM_GBANKS-1:0]           i_hit_starved,// a starved hit holds the row
  input  logic [CFG.NUM_GBANKS-1:0]           i_row_starved,// a starved entry needs a new row
  input  logic [CFG.NUM_GBANKS-1:0]           i_own_hit_st, // this queue: a starved hit
  input  logic [CFG.NUM_GBANKS-1:0]           i_own_row_st, // this queue: a starved miss
  input  logic [CFG.NUM_GBANKS-1:0]           i_ap,         // column command closes the row
  input  phase_ok_t [CFG.NUM_GBANKS-1:0]      i_act_ok,
  input  phase_ok_t [CFG.NUM_GBANKS-1:0]      i_pre_ok,
  input  phase_ok_t [CFG.NUM_GBANKS-1:0]      i_col_ok,
  // Per rank: no ACT (maintenance drain), no queue row command, no column command
  input  logic [CFG.NUM_RANKS-1:0]            i_act_block,
  input  logic [CFG.NUM_RANKS-1:0]            i_row_block,
  input  logic [CFG.NUM_RANKS-1:0]            i_col_block,
  // Class bit of the bank's hit and miss candidates (combinational, stage 1)
  output logic [CFG.NUM_GBANKS-1:0]           o_el_hit,
  output logic [CFG.NUM_GBANKS-1:0]           o_el_miss,
  // Registered per-bank eligibility (idle fast path) and attributes of a winner
  output logic [CFG.NUM_GBANKS-1:0]           o_col_n,
  output logic [CFG.NUM_GBANKS-1:0][PHASE_W-1:0] o_col_phase,
  output logic [CFG.NUM_GBANKS-1:0]           o_col_ap,
  output logic [CFG.NUM_GBANKS-1:0]           o_row_act,    // 1: ACT, 0: PRE
  output logic [CFG.NUM_GBANKS-1:0][PHASE_W-1:0] o_row_phase,
  // Registered summary of the starved eligible entries
  output logic [CFG.NUM_RANKS*CFG.NUM_BG-1:0] o_starved_col_grp,
  output logic [CFG.NUM_RANKS-1:0]            o_starved_act_rank
);

  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned NBG = CFG.NUM_BG;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_sched_elig: unsupported configuration");
  end

  logic [NB-1:0]              col_n_nxt;
  logic [NB-1:0]              col_s_nxt;
  logic [NB-1:0]              row_n_nxt;
  logic [NB-1:0]              row_x_nxt;
  logic [NB-1:0]              act_s_nxt;
  logic [NB-1:0][PHASE_W-1:0] row_phase_nxt;
  logic [NR*NBG-1:0]          starved_col_grp_nxt;
  logic [NR-1:0]              starved_act_rank_nxt;

  // Rank of global bank b (the configuration's bank organization)
  function automatic int rank_of(input int b);
    return b / CFG.BANKS_PER_RANK;
  endfunction

  // Column commands
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      col_s_nxt[b] = i_open[b] && !i_col_ok[b].blocked && !i_col_block[rank_of(b)];
      col_n_nxt[b] = col_s_nxt[b] && !i_row_starved[b];
    end
  end

  // Row commands: ACT to a closed bank, PRE of an open bank
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      logic act_ok;
      logic pre_ok;
      act_ok           = !i_open[b] && !i_act_ok[b].blocked && !i_act_block[rank_of(b)] &&
                         !i_row_block[rank_of(b)];
      pre_ok           = i_open[b] && !i_pre_ok[b].blocked && !i_row_block[rank_of(b)];
      act_s_nxt[b]     = act_ok;
      row_x_nxt[b]     = act_ok || (pre_ok && !i_hit_starved[b]);
      row_n_nxt[b]     = (act_ok && !i_row_starved[b]) || (pre_ok && !i_hit_block[b]);
      row_phase_nxt[b] = i_open[b] ? i_pre_ok[b].phase : i_act_ok[b].phase;
    end
  end

  // Class bits of the candidates: starved, or not starved (the oldest entry of a kind is starved
  // when any entry of that kind in the bank is)
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      o_el_hit[b]  = i_own_hit_st[b] ? col_s_nxt[b] : col_n_nxt[b];
      o_el_miss[b] = i_own_row_st[b] ? row_x_nxt[b] : row_n_nxt[b];
    end
  end

  // Starved eligible entries by rank and bank group (column) and by rank (ACT)
  always_comb begin
    starved_col_grp_nxt  = '0;
    starved_act_rank_nxt = '0;
    for (int b = 0; b < NB; b++) begin
      if (col_s_nxt[b] && i_own_hit_st[b]) begin
        starved_col_grp_nxt[grp_idx(CFG, GBANK_W'(b))] = 1'b1;
      end
      if (act_s_nxt[b] && i_own_row_st[b]) begin
        starved_act_rank_nxt[rank_of(b)] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_col_n            <= '0;
      o_starved_col_grp  <= '0;
      o_starved_act_rank <= '0;
    end else begin
      o_col_n            <= col_n_nxt;
      o_starved_col_grp  <= starved_col_grp_nxt;
      o_starved_act_rank <= starved_act_rank_nxt;
    end
  end

  // Attributes of the eligible banks (meaningful only with the eligibility bits)
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NB; b++) begin
      o_col_phase[b] <= i_col_ok[b].phase;
    end
    o_col_ap    <= i_ap;
    o_row_act   <= ~i_open;
    o_row_phase <= row_phase_nxt;
  end

endmodule
