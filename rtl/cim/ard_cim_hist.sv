// ard_cim_hist: the 16-entry command history of the alert recovery.
// Function: records every command that a replay may need, as the scheduler issued it (before
// the monitor's injection): WR/WRA of the column slot (write-queue entry), REF, MRS, ZQCS, ZQCL
// of the row slot, and a PDE, PDX, SRE or SRX that the monitor kept off the bus, with the cycle
// time stamp and whether the monitor kept it off the bus. Up to two
// entries per cycle, in phase order, into a circular buffer; the oldest entry is overwritten
// when the buffer is full. The time stamp of the newest entry that is lost (overwritten, or
// not recorded while the history is frozen for a replay or cleared) is kept, so that the
// recovery can tell whether its window is covered; a lost blocked entry is flagged until
// i_lost_ack. i_clear empties the history (the lost time stamp stays valid).
// Latency: an entry written in cycle c is readable from cycle c+1 (o_ent is combinational
// from i_rd_idx and the registered entries).
// Handshakes: none.
module ard_cim_hist
  import ard_pkg::*;
  import ard_cim_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic [TS_W-1:0]       i_now,         // cycle time stamp
  // Commands as the scheduler issued them, and whether each reaches the bus
  input  row_cmd_t              i_row,
  input  logic                  i_row_on_bus,
  // verilator lint_off UNUSEDSIGNAL
  // (a write is replayed through its write-queue entry, which holds the address)
  input  col_cmd_t              i_col,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                  i_col_on_bus,
  // Control from the recovery
  input  logic                  i_freeze,      // record nothing (replay in progress)
  input  logic                  i_clear,       // empty the history
  input  logic                  i_lost_ack,    // the recovery has taken the blocked-loss flag
  // Contents
  input  logic [HIST_IDX_W-1:0] i_rd_idx,
  output hist_ent_t             o_ent,
  output logic [HIST_IDX_W-1:0] o_oldest,      // index of the oldest entry
  output logic [HIST_IDX_W:0]   o_count,       // entries held (0..16)
  output logic                  o_lost_valid,  // an entry was lost since reset
  output logic [TS_W-1:0]       o_lost_ts,     // time stamp of the newest lost entry
  output logic                  o_lost_blocked // a blocked entry was lost since the ack
);

  localparam int unsigned N = HIST_DEPTH;

  hist_ent_t [N-1:0]       ent_r;
  logic [HIST_IDX_W-1:0]   wptr_r;
  logic [HIST_IDX_W:0]     count_r;
  logic                    lost_valid_r;
  logic [TS_W-1:0]         lost_ts_r;
  logic                    lost_blk_r;

  // ---------------------------------------------------------------------------------------------
  // New entries of this cycle, in phase order
  // ---------------------------------------------------------------------------------------------
  logic      row_rec;
  logic      col_rec;
  hist_ent_t row_ent;
  hist_ent_t col_ent;
  hist_ent_t first_ent;
  hist_ent_t second_ent;
  logic      n_first;
  logic      n_second;

  // A PDE, PDX, SRE or SRX is recorded only when the monitor blocked it: the scheduler and the
  // refresh manager have taken it as issued, and the replay re-issues it. One that reached the
  // bus is not replayed after an alert.
  always_comb begin
    row_rec = i_row.valid && ((i_row.cmd == CMD_REF) || (i_row.cmd == CMD_MRS) ||
                              (i_row.cmd == CMD_ZQCS) || (i_row.cmd == CMD_ZQCL) ||
                              (is_pwr_cmd(i_row.cmd) && !i_row_on_bus));
    col_rec = i_col.valid && is_wr_cmd(i_col.cmd);
    row_ent         = '0;
    row_ent.valid   = 1'b1;
    row_ent.blocked = !i_row_on_bus;
    row_ent.ts      = i_now;
    row_ent.col     = 1'b0;
    row_ent.row     = i_row;
    col_ent         = '0;
    col_ent.valid   = 1'b1;
    col_ent.blocked = !i_col_on_bus;
    col_ent.ts      = i_now;
    col_ent.col     = 1'b1;
    col_ent.qidx    = i_col.qidx;
    // Order: the earlier phase first; with one entry it goes first.
    if (row_rec && col_rec && (i_col.phase < i_row.phase)) begin
      first_ent  = col_ent;
      second_ent = row_ent;
    end else if (row_rec) begin
      first_ent  = row_ent;
      second_ent = col_ent;
    end else begin
      first_ent  = col_ent;
      second_ent = row_ent;
    end
    n_first  = (row_rec || col_rec) && !i_freeze && !i_clear;
    n_second = row_rec && col_rec && !i_freeze && !i_clear;
  end

  // ---------------------------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------------------------
  logic [HIST_IDX_W-1:0] w0;
  logic [HIST_IDX_W-1:0] w1;
  logic                  ev0;  // the first new entry overwrites a valid entry
  logic                  ev1;

  always_comb begin
    w0  = wptr_r;
    w1  = wptr_r + HIST_IDX_W'(1);
    ev0 = n_first && ent_r[w0].valid;
    ev1 = n_second && ent_r[w1].valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < N; k++) begin
        ent_r[k].valid <= 1'b0;
      end
      wptr_r  <= '0;
      count_r <= '0;
    end else if (i_clear) begin
      for (int k = 0; k < N; k++) begin
        ent_r[k].valid <= 1'b0;
      end
      count_r <= '0;
    end else begin
      if (n_first) begin
        ent_r[w0] <= first_ent;
      end
      if (n_second) begin
        ent_r[w1] <= second_ent;
      end
      wptr_r  <= wptr_r + HIST_IDX_W'(n_first) + HIST_IDX_W'(n_second);
      count_r <= (count_r + (HIST_IDX_W + 1)'(n_first) + (HIST_IDX_W + 1)'(n_second) >
                  (HIST_IDX_W + 1)'(N)) ? (HIST_IDX_W + 1)'(N) :
                 count_r + (HIST_IDX_W + 1)'(n_first) + (HIST_IDX_W + 1)'(n_second);
    end
  end

  // Lost entries: overwritten, or not recorded while frozen
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_valid_r <= 1'b0;
      lost_ts_r    <= '0;
      lost_blk_r   <= 1'b0;
    end else begin
      if ((i_freeze || i_clear) && (row_rec || col_rec)) begin
        lost_valid_r <= 1'b1;
        lost_ts_r    <= i_now;
        lost_blk_r   <= lost_blk_r || (row_rec && !i_row_on_bus) || (col_rec && !i_col_on_bus);
      end else if (!i_clear && (ev0 || ev1)) begin
        lost_valid_r <= 1'b1;
        lost_ts_r    <= ev1 ? ent_r[w1].ts : ent_r[w0].ts;
        lost_blk_r   <= lost_blk_r || (ev0 && ent_r[w0].blocked) || (ev1 && ent_r[w1].blocked);
      end
      if (i_lost_ack && !(row_rec || col_rec)) begin
        lost_blk_r <= 1'b0;
      end
    end
  end

  assign o_ent          = ent_r[i_rd_idx];
  assign o_oldest       = wptr_r - count_r[HIST_IDX_W-1:0];
  assign o_count        = count_r;
  assign o_lost_valid   = lost_valid_r;
  assign o_lost_ts      = lost_ts_r;
  assign o_lost_blocked = lost_blk_r;

`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (HIST_IDX_W + 1)'(N));
`endif

endmodule
