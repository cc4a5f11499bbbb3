// ard_sched_own: starved owner of every bank, for the scheduler's starvation bound.
// Function: a bank with a starved entry (wait above starve_cap) has one owner direction, read
// or write: the direction whose entry of the bank starved first (entries of one bank belong to
// one rank, whose wait counters pause together, so the first to starve is the oldest); when
// both starve in the same cycle, the batch direction. The owner's starved entries own the bank
// until their column commands: stage 1 (ard_sched_elig) gives no other entry an ACT or PRE to
// the bank, and while the owner needs a new row (a starved miss of the owner direction and no
// starved hit of it, o_need_row) no column command of another entry to the open row, so that
// nothing pushes the owner's precharge later. The bank passes to the other direction when the
// owner direction has no starved entry left in the bank, or when it has had a starved column
// command to the bank and only starved misses remain while the other direction has a starved
// entry of the bank: starved entries of one bank are then served one after the other,
// alternating between the directions, so two starved misses of different rows never close each
// other's row.
// Latency: summaries of cycle c and the column command in the output register in c to the
// owner registers at the end of c; o_need_row combinational from the registers and the
// summaries. Handshakes: none.
module ard_sched_own
  import ard_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  // Per-bank summaries of both queues (ard_sched_bsum): starved hit, starved miss
  input  logic [CFG.NUM_GBANKS-1:0] i_hit_st_rd,
  input  logic [CFG.NUM_GBANKS-1:0] i_row_st_rd,
  input  logic [CFG.NUM_GBANKS-1:0] i_hit_st_wr,
  input  logic [CFG.NUM_GBANKS-1:0] i_row_st_wr,
  input  logic                      i_mode_wr,      // batch direction (1: writes)
  // Column command of a starved entry in the output register
  input  logic                      i_col_st_valid,
  input  logic                      i_col_st_wr,    // of the write queue
  input  logic [GBANK_W-1:0]        i_col_st_bank,
  // Owner per bank
  output logic [CFG.NUM_GBANKS-1:0] o_own_valid,
  output logic [CFG.NUM_GBANKS-1:0] o_own_wr,       // 1: the write direction owns the bank
  output logic [CFG.NUM_GBANKS-1:0] o_need_row      // the owner waits for its PRE or ACT
);

  localparam int unsigned NB = CFG.NUM_GBANKS;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_sched_own: unsupported configuration");
  end

  logic [NB-1:0] own_v_r;
  logic [NB-1:0] own_v_nxt;
  logic [NB-1:0] own_wr_r;
  logic [NB-1:0] own_wr_nxt;
  logic [NB-1:0] served_r;      // the owner has had a starved column command to the bank
  logic [NB-1:0] served_nxt;

  // Owner next state per bank
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      logic st_rd;
      logic st_wr;
      logic st_own;
      logic st_oth;
      logic hit_own;
      logic served_evt;
      st_rd      = i_hit_st_rd[b] || i_row_st_rd[b];
      st_wr      = i_hit_st_wr[b] || i_row_st_wr[b];
      st_own     = own_wr_r[b] ? st_wr : st_rd;
      st_oth     = own_wr_r[b] ? st_rd : st_wr;
      hit_own    = own_wr_r[b] ? i_hit_st_wr[b] : i_hit_st_rd[b];
      served_evt = i_col_st_valid && (i_col_st_bank == GBANK_W'(b)) &&
                   (i_col_st_wr == own_wr_r[b]);
      own_v_nxt[b]  = own_v_r[b];
      own_wr_nxt[b] = own_wr_r[b];
      served_nxt[b] = served_r[b] || (own_v_r[b] && served_evt);
      if (!own_v_r[b]) begin
        // A new owner: the direction that starved first, the batch direction on a tie
        own_v_nxt[b]  = st_rd || st_wr;
        own_wr_nxt[b] = st_wr && (!st_rd || i_mode_wr);
        served_nxt[b] = 1'b0;
      end else if (!st_own) begin
        // The owner direction is served: the other direction's starved entry, if any
        own_v_nxt[b]  = st_oth;
        own_wr_nxt[b] = !own_wr_r[b];
        served_nxt[b] = 1'b0;
      end else if (served_r[b] && !hit_own && st_oth) begin
        // Served once, only starved misses left, the other direction starved: it takes over
        own_wr_nxt[b] = !own_wr_r[b];
        served_nxt[b] = 1'b0;
      end
    end
  end

  // The owner needs a new row: a starved miss of its direction and no starved hit of it (a
  // starved hit is served first; its row is the open one)
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      o_need_row[b] = own_v_r[b] &&
                      (own_wr_r[b] ? (i_row_st_wr[b] && !i_hit_st_wr[b]) :
                                     (i_row_st_rd[b] && !i_hit_st_rd[b]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_v_r  <= '0;
      own_wr_r <= '0;
      served_r <= '0;
    end else begin
      own_v_r  <= own_v_nxt;
      own_wr_r <= own_wr_nxt;
      served_r <= served_nxt;
    end
  end

  assign o_own_valid = own_v_r;
  assign o_own_wr    = own_wr_r;

`ifndef SYNTHESIS
  // A bank without a starved entry has no owner one cycle later; an owner always has a
  // starved entry of either direction in the cycle it was set.
  for (genvar b = 0; b < NB; b++) begin : g_sva
    a_own_released :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_hit_st_rd[b] || i_row_st_rd[b] || i_hit_st_wr[b] || i_row_st_wr[b]) |=> !own_v_r[b]);
    a_served_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) served_r[b] |-> own_v_r[b]);
  end
`endif

endmodule
