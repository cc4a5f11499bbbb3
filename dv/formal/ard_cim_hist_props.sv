// ard_cim_hist_props: properties of the command history ard_cim_hist, bound into every instance.
// Function: a reference model of the history as the monitor page (section "Recovery") and the
// block's header specify it, kept from the ports: the commands a replay needs (REF, MRS, ZQCS,
// ZQCL of the row slot, a PDE, PDX, SRE or SRX of the row slot kept off the bus, WR/WRA of the
// column slot) are recorded unless the history is frozen or cleared, up to two per cycle in
// phase order, at the slot after the newest entry (o_oldest + o_count, modulo 16), the oldest
// being overwritten when all 16 are held. The
// model holds per slot the valid bit, time stamp, blocked flag and slot kind, the number held
// (records since reset or the last clear, at most 16) and the newest lost time stamp (an
// overwritten entry, or a command not recorded while frozen or cleared). Properties: o_count
// is that number (so at most 16) and is the records minus the overwritten entries; a slot is
// valid exactly when it lies within o_count slots from o_oldest (the replay pointer
// o_oldest + k, k < o_count, names the k-th oldest entry); the newest slot advances by the
// records of the cycle; the entry read at i_rd_idx is the model's (valid, time stamp, blocked,
// kind); every lost entry is reported: o_lost_valid and o_lost_ts are the model's, and a lost
// blocked entry sets o_lost_blocked, which falls only on i_lost_ack. So no entry of an alert
// window is overwritten or dropped without the gap report. Each property is a clocked
// assertion of one expression (dv/formal/ard_cim_hist.sby).
// Latency: none; the checker only observes.
module ard_cim_hist_props
  import ard_pkg::*;
  import ard_cim_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic [TS_W-1:0]       i_now,
  // verilator lint_off UNUSEDSIGNAL
  input row_cmd_t              i_row,
  input logic                  i_row_on_bus,
  input col_cmd_t              i_col,
  // verilator lint_on UNUSEDSIGNAL
  input logic                  i_col_on_bus,
  input logic                  i_freeze,
  input logic                  i_clear,
  input logic                  i_lost_ack,
  input logic [HIST_IDX_W-1:0] i_rd_idx,
  // verilator lint_off UNUSEDSIGNAL
  input hist_ent_t             o_ent,
  // verilator lint_on UNUSEDSIGNAL
  input logic [HIST_IDX_W-1:0] o_oldest,
  input logic [HIST_IDX_W:0]   o_count,
  input logic                  o_lost_valid,
  input logic [TS_W-1:0]       o_lost_ts,
  input logic                  o_lost_blocked
);

  localparam int unsigned N = HIST_DEPTH;
  localparam int unsigned IW = HIST_IDX_W;

  // Model
  logic [N-1:0]           m_valid_r;
  logic [N-1:0][TS_W-1:0] m_ts_r;
  logic [N-1:0]           m_blk_r;
  logic [N-1:0]           m_col_r;
  logic [IW:0]            m_n_r;
  logic                   m_lost_r;
  logic [TS_W-1:0]        m_lost_ts_r;
  // Previous cycle
  logic                   past_ok_r;
  logic                   past_rec_r;    // a cycle without clear
  logic [IW-1:0]          past_next_r;   // slot after the newest entry, plus the records
  logic                   past_blk_lost_r;
  logic                   past_blk_r;    // o_lost_blocked
  logic                   past_ack_r;

  // Records of this cycle, in phase order
  logic          row_rec;
  logic          col_rec;
  logic          rec_on;
  logic          n0;
  logic          n1;
  logic          e0_col;
  logic          e0_blk;
  logic          e1_col;
  logic          e1_blk;
  logic [IW-1:0] w0;
  logic [IW-1:0] w1;
  logic          lost0;
  logic          lost1;
  logic          blk_lost;

  always_comb begin
    row_rec  = i_row.valid && ((i_row.cmd == CMD_REF) || (i_row.cmd == CMD_MRS) ||
                               (i_row.cmd == CMD_ZQCS) || (i_row.cmd == CMD_ZQCL) ||
                               (((i_row.cmd == CMD_PDE) || (i_row.cmd == CMD_PDX) ||
                                 (i_row.cmd == CMD_SRE) || (i_row.cmd == CMD_SRX)) &&
                                !i_row_on_bus));
    col_rec  = i_col.valid && is_wr_cmd(i_col.cmd);
    rec_on   = !i_freeze && !i_clear;
    n0       = (row_rec || col_rec) && rec_on;
    n1       = row_rec && col_rec && rec_on;
    // the column command first when both come and its phase is the earlier one
    e0_col   = !row_rec || (col_rec && (i_col.phase < i_row.phase));
    e1_col   = !e0_col;
    e0_blk   = e0_col ? !i_col_on_bus : !i_row_on_bus;
    e1_blk   = e1_col ? !i_col_on_bus : !i_row_on_bus;
    w0       = o_oldest + o_count[IW-1:0];
    w1       = w0 + IW'(1);
    lost0    = n0 && m_valid_r[w0];
    lost1    = n1 && m_valid_r[w1];
    blk_lost = (!rec_on && ((row_rec && !i_row_on_bus) || (col_rec && !i_col_on_bus))) ||
               (lost0 && m_blk_r[w0]) || (lost1 && m_blk_r[w1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r   <= '0;
      m_n_r       <= '0;
      m_lost_r    <= 1'b0;
      m_lost_ts_r <= '0;
    end else begin
      if (i_clear) begin
        m_valid_r <= '0;
        m_n_r     <= '0;
      end else begin
        if (n0) begin
          m_valid_r[w0] <= 1'b1;
          m_ts_r[w0]    <= i_now;
          m_blk_r[w0]   <= e0_blk;
          m_col_r[w0]   <= e0_col;
        end
        if (n1) begin
          m_valid_r[w1] <= 1'b1;
          m_ts_r[w1]    <= i_now;
          m_blk_r[w1]   <= e1_blk;
          m_col_r[w1]   <= e1_col;
        end
        m_n_r <= ((m_n_r + (IW + 1)'(n0) + (IW + 1)'(n1)) > (IW + 1)'(N)) ? (IW + 1)'(N) :
            m_n_r + (IW + 1)'(n0) + (IW + 1)'(n1);
      end
      if (!rec_on && (row_rec || col_rec)) begin
        m_lost_r    <= 1'b1;
        m_lost_ts_r <= i_now;
      end else if (lost1) begin
        m_lost_r    <= 1'b1;
        m_lost_ts_r <= m_ts_r[w1];
      end else if (lost0) begin
        m_lost_r    <= 1'b1;
        m_lost_ts_r <= m_ts_r[w0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    past_ok_r       <= i_rst_n;
    past_rec_r      <= !i_clear;
    past_next_r     <= w0 + IW'(n0) + IW'(n1);
    past_blk_lost_r <= blk_lost;
    past_blk_r      <= o_lost_blocked;
    past_ack_r      <= i_lost_ack;
  end

  // Slots within o_count from o_oldest
  logic win_ok;
  always_comb begin
    win_ok = 1'b1;
    for (int unsigned k = 0; k < N; k++) begin
      if (m_valid_r[k] != ((IW + 1)'(IW'(IW'(k) - o_oldest)) < o_count)) begin
        win_ok = 1'b0;
      end
    end
  end

  p_count :
  assert property (@(posedge i_clk) !i_rst_n || (o_count == m_n_r));
  p_count_range :
  assert property (@(posedge i_clk) !i_rst_n || (o_count <= (IW + 1)'(N)));
  p_window :
  assert property (@(posedge i_clk) !i_rst_n || win_ok);
  p_advance :
  assert property (@(posedge i_clk)
                   !i_rst_n || !past_ok_r || !past_rec_r ||
                   ((o_oldest + o_count[IW-1:0]) == past_next_r));
  p_entry :
  assert property (@(posedge i_clk)
                   !i_rst_n || ((o_ent.valid == m_valid_r[i_rd_idx]) &&
                                (!o_ent.valid || ((o_ent.ts == m_ts_r[i_rd_idx]) &&
                                                  (o_ent.blocked == m_blk_r[i_rd_idx]) &&
                                                  (o_ent.col == m_col_r[i_rd_idx])))));
  p_lost :
  assert property (@(posedge i_clk)
                   !i_rst_n || ((o_lost_valid == m_lost_r) &&
                                (!o_lost_valid || (o_lost_ts == m_lost_ts_r))));
  p_lost_blk_set :
  assert property (@(posedge i_clk) !i_rst_n || !past_ok_r || !past_blk_lost_r || o_lost_blocked);
  p_lost_blk_hold :
  assert property (@(posedge i_clk)
                   !i_rst_n || !past_ok_r || !past_blk_r || o_lost_blocked || past_ack_r);

endmodule
