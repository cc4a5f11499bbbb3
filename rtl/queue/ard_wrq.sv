// ard_wrq: write queue.
// Function: entries in flops (line address, port, QoS, state pending / issued / retiring,
// whole-line flag, youngest-of-line flag, wait vectors on older same-line reads and writes),
// an age matrix, wait counters with starvation flags (held while the entry's rank is in
// refresh), row-hit and bank-open tags, the bank of every entry decoded at insertion (one-hot,
// and the same-bank age relation for the scheduler's per-bank candidates), RMW read requests
// for partial lines (oldest first, one at a time), and retirement wr_retire_dly cycles after
// issue (the alert window), never while a forward from the entry's write-buffer line is
// pending and never while the alert recovery holds retirement. Entry i owns write-buffer line i.
// States: pending -> issued (scheduler issue; the retire delay counts down) -> retiring (delay
// over) -> free (retire pulse, at most one per cycle); issued or retiring -> pending when the
// alert recovery re-pends the entry (its WR was inside an alert window or blocked).
// Latency: an insert or merge is visible to the CAM and the scheduler in the next cycle;
// o_issued includes this cycle's issue; o_retire is combinational from registered state and
// i_fwd_pending, and the entry is free from the next cycle.
// Handshakes: inserts use alloc_ok/alloc_idx of the same cycle; RMW requests valid/ready (the
// request is registered and held until ready); issue, retire and whole-set are single-cycle
// pulses with an index.
module ard_wrq
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // (the write queue uses the starvation cap and the retire delay of the scheduler settings)
  input  sched_cfg_t                                      i_sched,
  // verilator lint_on UNUSEDSIGNAL
  // Insert and merge from ard_arb
  output logic                                            o_alloc_ok,
  output logic [CFG.WQ_IDX_W-1:0]                         o_alloc_idx,
  input  logic                                            i_ins_valid,
  input  line_addr_t                                      i_ins_addr,
  input  logic [LINE_ADDR_PAR_W-1:0]                      i_ins_addr_par,
  // verilator lint_off UNUSEDSIGNAL
  // (B responses are posted by the arbiter, so the queue does not keep the port of a write)
  input  logic [CFG.PORT_W-1:0]                           i_ins_port,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [AXI_QOS_W-1:0]                            i_ins_qos,
  input  logic                                            i_ins_whole,
  input  logic [CFG.RDQ_DEPTH-1:0]                        i_ins_rd_wait,
  input  logic [CFG.WRQ_DEPTH-1:0]                        i_ins_wr_wait,
  input  logic                                            i_ins_supersede_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                         i_ins_supersede_idx,
  input  logic                                            i_merge_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                         i_merge_idx,
  input  logic [CFG.WRQ_DEPTH-1:0]                        i_hold,             // from ard_arb
  input  logic [CFG.WRQ_DEPTH-1:0]                        i_fwd_pending,      // from ard_arb
  // Whole-line notification from ard_wrpath (merge filled the mask, or RMW merge done)
  input  logic                                            i_whole_set_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                         i_whole_set_idx,
  // RMW merge done in ard_wrpath: the old line of the entry has been merged (or, for an entry
  // that a full write made whole meanwhile, discarded)
  input  logic                                            i_rmw_done_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                         i_rmw_done_idx,
  // CAM view
  output logic [CFG.WRQ_DEPTH-1:0]                        o_valid,
  output line_addr_t [CFG.WRQ_DEPTH-1:0]                  o_addr,
  output logic [CFG.WRQ_DEPTH-1:0]                        o_issued,           // includes i_issue
  output logic [CFG.WRQ_DEPTH-1:0]                        o_youngest,
  output logic [CFG.WRQ_DEPTH-1:0]                        o_whole,
  // Scheduler view
  output logic [CFG.WRQ_DEPTH-1:0]                        o_pending,          // may issue now
  output logic [CFG.WRQ_DEPTH-1:0]                        o_row_hit,
  output logic [CFG.WRQ_DEPTH-1:0]                        o_open,             // bank open
  output logic [CFG.WRQ_DEPTH-1:0][CFG.NUM_GBANKS-1:0]    o_bank_oh,          // one-hot bank
  output logic [CFG.WRQ_DEPTH-1:0][AXI_QOS_W-1:0]         o_qos,
  output logic [CFG.WRQ_DEPTH-1:0][CFG.WRQ_DEPTH-1:0]     o_older,
  output logic [CFG.WRQ_DEPTH-1:0][CFG.WRQ_DEPTH-1:0]     o_same_older,       // and same bank
  output logic [CFG.WRQ_DEPTH-1:0]                        o_starved,
  output logic [CFG.WQ_IDX_W:0]                           o_count,            // not yet issued
  // From the scheduler (aligned with its registered command outputs)
  input  logic                                            i_issue_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                         i_issue_idx,
  input  logic                                            i_row_open_valid,
  input  logic [GBANK_W-1:0]                              i_row_open_bank,
  input  logic [ROW_W-1:0]                                i_row_open_row,
  input  logic                                            i_row_close_valid,
  input  logic [GBANK_W-1:0]                              i_row_close_bank,
  input  logic                                            i_row_close_all_valid,
  input  logic [MAX_RANKS-1:0]                            i_row_close_all_rank,
  // RMW read requests to the read queue's reserved entries
  output logic                                            o_rmw_valid,
  input  logic                                            i_rmw_ready,
  output logic [CFG.WQ_IDX_W-1:0]                         o_rmw_idx,
  output line_addr_t                                      o_rmw_addr,
  output logic [LINE_ADDR_PAR_W-1:0]                      o_rmw_addr_par,
  // Read retire (clears read wait bits) and write retire
  input  logic                                            i_rd_retire_valid,
  input  logic [CFG.RQ_IDX_W-1:0]                         i_rd_retire_idx,
  output logic                                            o_retire_valid,
  output logic [CFG.WQ_IDX_W-1:0]                         o_retire_idx,
  // Alert recovery (ard_cim): re-pend an issued entry, hold retirement
  input  logic                                            i_repend_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                         i_repend_idx,
  input  logic                                            i_retire_hold,
  // From the scheduler: wait counters of a rank hold (rank in refresh)
  input  logic [CFG.NUM_RANKS-1:0]                        i_wait_pause
);

  localparam int unsigned N = CFG.WRQ_DEPTH;
  localparam int unsigned RN = CFG.RDQ_DEPTH;
  localparam int unsigned IW = CFG.WQ_IDX_W;
  localparam int unsigned CW = CFG.WQ_IDX_W + 1;
  localparam int unsigned WCW = 12;  // wait and retire-delay counters, as wide as the fields

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_wrq: unsupported configuration");
  end

  typedef enum logic [1:0] {
    WQ_FREE     = 2'd0,
    WQ_PENDING  = 2'd1,
    WQ_ISSUED   = 2'd2,
    WQ_RETIRING = 2'd3
  } wq_state_e;

  // Entry control state (reset)
  wq_state_e [N-1:0]                      state_r;
  wq_state_e [N-1:0]                      state_nxt;
  logic [N-1:0]                           whole_r;
  logic [N-1:0]                           whole_nxt;
  logic [N-1:0]                           youngest_r;
  logic [N-1:0]                           youngest_nxt;
  logic [N-1:0][RN-1:0]                   rd_wait_r;
  logic [N-1:0][RN-1:0]                   rd_wait_nxt;
  logic [N-1:0][N-1:0]                    wr_wait_r;
  logic [N-1:0][N-1:0]                    wr_wait_nxt;
  logic [N-1:0]                           rmw_done_r;
  logic [N-1:0]                           rmw_out_r;    // RMW read accepted, merge not yet done
  logic [N-1:0]                           rmw_out_nxt;
  logic [N-1:0]                           rmw_busy;     // RMW request held or outstanding
  logic [N-1:0]                           rmw_done_nxt;
  logic                                   rmw_valid_r;
  logic                                   rmw_valid_nxt;
  logic [IW-1:0]                          rmw_idx_r;
  logic [IW-1:0]                          rmw_idx_nxt;
  logic [CW-1:0]                          count_r;
  logic [CW-1:0]                          count_nxt;
  // Entry fields and counters (datapath, written with an enable)
  line_addr_t [N-1:0]                     addr_r;
  logic [N-1:0][LINE_ADDR_PAR_W-1:0]      addr_par_r;
  logic [N-1:0][AXI_QOS_W-1:0]            qos_r;
  logic [N-1:0][WCW-1:0]                  wait_r;
  logic [N-1:0][WCW-1:0]                  dly_r;

  logic [N-1:0]                           free_vec;
  logic                                   free_found;
  logic [IW-1:0]                          free_idx;
  logic [N-1:0]                           ins_vec;
  logic [N-1:0]                           issue_vec;
  logic [N-1:0]                           repend_vec;
  logic                                   repend_ok;
  logic [RN-1:0]                          rd_retire_vec;
  logic [N-1:0]                           retire_req;
  logic                                   retire_found;
  logic [IW-1:0]                          retire_idx;
  logic [N-1:0]                           retire_vec;
  logic [N-1:0]                           rmw_cand;
  logic [IW-1:0]                          rmw_gnt_idx;
  logic                                   rmw_gnt_valid;
  logic [N-1:0]                           hit;
  logic [N-1:0]                           valid_vec;
  logic [N-1:0]                           ins_wr_wait;
  logic [RN-1:0]                          ins_rd_wait;

  // Rank of an entry's line address, by the configuration's bank organization (gb_rank of the
  // global bank index, not the rank field), as an index below NUM_RANKS.
  function automatic int unsigned rank_idx(input line_addr_t addr);
    logic [RANK_W-1:0] r;
    r = gb_rank(CFG, gbank_of(addr)) & RANK_W'(CFG.NUM_RANKS - 1);
    return int'(r);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Free entry, one-hot pulses
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < N; i++) begin
      free_vec[i]  = (state_r[i] == WQ_FREE);
      valid_vec[i] = (state_r[i] != WQ_FREE);
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  // (the one-hot form of the free entry is not needed)
  ard_ffs #(
    .N(N)
  ) u_free (
    .i_vec    (free_vec),
    .o_found  (free_found),
    .o_idx    (free_idx),
    .o_onehot ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_alloc_ok  = free_found;
  assign o_alloc_idx = free_idx;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      ins_vec[i]   = i_ins_valid && (free_idx == IW'(i));
      issue_vec[i] = i_issue_valid && (i_issue_idx == IW'(i));
      // Only an issued entry goes back to pending (a repeated or late re-pend is ignored).
      repend_vec[i] = i_repend_valid && (i_repend_idx == IW'(i)) &&
                      ((state_r[i] == WQ_ISSUED) || (state_r[i] == WQ_RETIRING));
    end
    for (int j = 0; j < RN; j++) begin
      rd_retire_vec[j] = i_rd_retire_valid && (i_rd_retire_idx == CFG.RQ_IDX_W'(j));
    end
  end

  // Wait vectors of an insert: an older entry that retires in this cycle, or is no longer
  // valid, is not waited for.
  assign ins_wr_wait = i_ins_wr_wait & valid_vec & ~retire_vec;
  assign ins_rd_wait = i_ins_rd_wait & ~rd_retire_vec;

  // ---------------------------------------------------------------------------------------------
  // Age and row-hit tags
  // ---------------------------------------------------------------------------------------------
  ard_age_matrix #(
    .N    (N),
    .NINS (1)
  ) u_age (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ins_valid (i_ins_valid),
    .i_ins_idx   (free_idx),
    .o_older     (o_older)
  );

  ard_queue_bank #(
    .CFG  (CFG),
    .N    (N),
    .NINS (1)
  ) u_bank (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ins_valid  (i_ins_valid),
    .i_ins_idx    (free_idx),
    .i_ins_addr   (i_ins_addr),
    .i_older      (o_older),
    .o_bank_oh    (o_bank_oh),
    .o_same_older (o_same_older)
  );

  // verilator lint_off PINCONNECTEMPTY
  // (write entries have no retry state, so the ACT match is not needed)
  ard_queue_rowtag #(
    .CFG  (CFG),
    .N    (N),
    .NINS (1)
  ) u_rowtag (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_ins_valid           (i_ins_valid),
    .i_ins_idx             (free_idx),
    .i_ins_addr            (i_ins_addr),
    .i_entry_addr          (addr_r),
    .i_row_open_valid      (i_row_open_valid),
    .i_row_open_bank       (i_row_open_bank),
    .i_row_open_row        (i_row_open_row),
    .i_row_close_valid     (i_row_close_valid),
    .i_row_close_bank      (i_row_close_bank),
    .i_row_close_all_valid (i_row_close_all_valid),
    .i_row_close_all_rank  (i_row_close_all_rank),
    .o_hit                 (hit),
    .o_open                (o_open),
    .o_open_match          (),
    .o_ins_hit             ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------------------------
  // Retirement: delay over and no forward pending; one per cycle, lowest index first
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < N; i++) begin
      retire_req[i] = (state_r[i] == WQ_RETIRING) && !i_fwd_pending[i] && !i_retire_hold;
    end
  end

  ard_ffs #(
    .N(N)
  ) u_retire (
    .i_vec    (retire_req),
    .o_found  (retire_found),
    .o_idx    (retire_idx),
    .o_onehot (retire_vec)
  );

  assign o_retire_valid = retire_found;
  assign o_retire_idx   = retire_idx;

  // ---------------------------------------------------------------------------------------------
  // Entry state machine
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < N; i++) begin
      state_nxt[i] = state_r[i];
      unique case (state_r[i])
        WQ_FREE: begin
          if (ins_vec[i]) begin
            state_nxt[i] = WQ_PENDING;
          end
        end
        WQ_PENDING: begin
          if (issue_vec[i]) begin
            state_nxt[i] = WQ_ISSUED;
          end
        end
        WQ_ISSUED: begin
          if (repend_vec[i]) begin
            state_nxt[i] = WQ_PENDING;
          end else if (dly_r[i] == '0) begin
            state_nxt[i] = WQ_RETIRING;
          end
        end
        WQ_RETIRING: begin
          if (repend_vec[i]) begin
            state_nxt[i] = WQ_PENDING;
          end else if (retire_vec[i]) begin
            state_nxt[i] = WQ_FREE;
          end
        end
        default: state_nxt[i] = state_r[i];
      endcase
    end
  end

  // Flags and wait vectors
  always_comb begin
    for (int i = 0; i < N; i++) begin
      whole_nxt[i]    = whole_r[i] || (i_whole_set_valid && (i_whole_set_idx == IW'(i)));
      youngest_nxt[i] = youngest_r[i] &&
                        !(i_ins_supersede_valid && (i_ins_supersede_idx == IW'(i)));
      rd_wait_nxt[i]  = rd_wait_r[i] & ~rd_retire_vec;
      wr_wait_nxt[i]  = wr_wait_r[i] & ~retire_vec;
      if (ins_vec[i]) begin
        whole_nxt[i]    = i_ins_whole;
        youngest_nxt[i] = 1'b1;
        rd_wait_nxt[i]  = ins_rd_wait;
        wr_wait_nxt[i]  = ins_wr_wait;
      end
    end
  end

  // RMW requests: a partial entry whose older same-line writes have retired asks for its old
  // line once; the request is registered and held until accepted.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      rmw_cand[i] = (state_r[i] == WQ_PENDING) && !whole_r[i] && (wr_wait_r[i] == '0) &&
                    !rmw_done_r[i];
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  // (the request is registered by index)
  ard_age_pick #(
    .N(N)
  ) u_rmw_pick (
    .i_req       (rmw_cand),
    .i_older     (o_older),
    .o_gnt       (),
    .o_gnt_idx   (rmw_gnt_idx),
    .o_gnt_valid (rmw_gnt_valid)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    rmw_valid_nxt = rmw_valid_r;
    rmw_idx_nxt   = rmw_idx_r;
    rmw_done_nxt  = rmw_done_r & ~ins_vec;
    if (rmw_valid_r && i_rmw_ready) begin
      rmw_valid_nxt           = 1'b0;
      rmw_done_nxt[rmw_idx_r] = 1'b1;
    end else if (!rmw_valid_r && rmw_gnt_valid) begin
      rmw_valid_nxt = 1'b1;
      rmw_idx_nxt   = rmw_gnt_idx;
    end
  end

  // An entry whose RMW read is requested or outstanding does not issue, even when a later full
  // write has made it whole: otherwise it could issue and retire, and its buffer row be given
  // to a new write, before the old line arrives and is merged into that row.
  always_comb begin
    rmw_out_nxt = rmw_out_r & ~ins_vec;
    if (rmw_valid_r && i_rmw_ready) begin
      rmw_out_nxt[rmw_idx_r] = 1'b1;
    end
    if (i_rmw_done_valid) begin
      rmw_out_nxt[i_rmw_done_idx] = 1'b0;
    end
    for (int i = 0; i < N; i++) begin
      rmw_busy[i] = rmw_out_r[i] || (rmw_valid_r && (rmw_idx_r == IW'(i)));
    end
  end

  // Entries not yet issued
  assign repend_ok = |repend_vec;

  always_comb begin
    count_nxt = count_r + CW'(i_ins_valid) + CW'(repend_ok) - CW'(i_issue_valid);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < N; i++) begin
        state_r[i] <= WQ_FREE;
      end
      whole_r     <= '0;
      youngest_r  <= '0;
      rd_wait_r   <= '0;
      wr_wait_r   <= '0;
      rmw_done_r  <= '0;
      rmw_out_r   <= '0;
      rmw_valid_r <= 1'b0;
      rmw_idx_r   <= '0;
      count_r     <= '0;
    end else begin
      state_r     <= state_nxt;
      whole_r     <= whole_nxt;
      youngest_r  <= youngest_nxt;
      rd_wait_r   <= rd_wait_nxt;
      wr_wait_r   <= wr_wait_nxt;
      rmw_done_r  <= rmw_done_nxt;
      rmw_out_r   <= rmw_out_nxt;
      rmw_valid_r <= rmw_valid_nxt;
      rmw_idx_r   <= rmw_idx_nxt;
      count_r     <= count_nxt;
    end
  end

  // Entry fields: written on insert
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (ins_vec[i]) begin
        addr_r[i]     <= i_ins_addr;
        addr_par_r[i] <= i_ins_addr_par;
        qos_r[i]      <= i_ins_qos;
      end
    end
  end

  // Wait counter (from insert, saturating; held while the entry's rank is in refresh) and
  // retire delay (loaded on issue)
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (ins_vec[i]) begin
        wait_r[i] <= '0;
      end else if ((wait_r[i] != '1) && !i_wait_pause[rank_idx(addr_r[i])]) begin
        wait_r[i] <= wait_r[i] + WCW'(1);
      end
      if (issue_vec[i]) begin
        dly_r[i] <= i_sched.wr_retire_dly;
      end else if (dly_r[i] != '0) begin
        dly_r[i] <= dly_r[i] - WCW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < N; i++) begin
      o_valid[i]    = valid_vec[i];
      o_issued[i]   = (state_r[i] == WQ_ISSUED) || (state_r[i] == WQ_RETIRING) || issue_vec[i];
      o_pending[i]  = (state_r[i] == WQ_PENDING) && whole_r[i] && !rmw_busy[i] &&
                      (rd_wait_r[i] == '0) &&
                      (wr_wait_r[i] == '0) && !i_hold[i];
      o_row_hit[i]  = hit[i];
      o_starved[i]  = (state_r[i] == WQ_PENDING) && (wait_r[i] > i_sched.starve_cap);
    end
    o_addr         = addr_r;
    o_qos          = qos_r;
    o_youngest     = youngest_r;
    o_whole        = whole_r;
    o_count        = count_r;
    o_rmw_valid    = rmw_valid_r;
    o_rmw_idx      = rmw_idx_r;
    o_rmw_addr     = addr_r[rmw_idx_r];
    o_rmw_addr_par = addr_par_r[rmw_idx_r];
  end

`ifndef SYNTHESIS
  // Inserts only into a free entry; the allocation index is free.
  a_ins_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_valid |-> o_alloc_ok);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_ok |-> (state_r[o_alloc_idx] == WQ_FREE));
  // Legal transitions and pulses
  a_issue_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> o_pending[i_issue_idx] || (state_r[i_issue_idx] == WQ_PENDING));
  a_merge_unissued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_merge_valid |-> (state_r[i_merge_idx] == WQ_PENDING) && !issue_vec[i_merge_idx]);
  a_whole_set_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_whole_set_valid |-> (state_r[i_whole_set_idx] == WQ_PENDING));
  a_supersede_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ins_supersede_valid |-> valid_vec[i_ins_supersede_idx] && i_ins_valid);
  a_retire_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(retire_vec));
  a_retire_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_retire_valid |-> (state_r[o_retire_idx] == WQ_RETIRING) && !i_fwd_pending[o_retire_idx]);
  a_retire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_valid |=> (state_r[$past(
      o_retire_idx
  )] == WQ_FREE) || (state_r[$past(
      o_retire_idx
  )] == WQ_PENDING));
  // RMW request held stable until accepted, only for a partial pending entry
  a_rmw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rmw_valid && !i_rmw_ready) |=> o_rmw_valid && $stable(
      o_rmw_idx
  ));
  a_rmw_partial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rmw_valid |-> (state_r[o_rmw_idx] == WQ_PENDING));
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CW'(N));
  // Re-pend cannot reorder writes: no other entry of the same line is issued and unretired
  // (a later write to the line waits for this one's retirement, see ard_arb), and the entry
  // waits for no read (a write waits for older reads of its line before it issues).
  for (genvar i = 0; i < N; i++) begin : g_repend_sva
    logic same_line_issued;
    always_comb begin
      same_line_issued = 1'b0;
      for (int j = 0; j < N; j++) begin
        if ((j != i) && (addr_r[j] == addr_r[i]) &&
            ((state_r[j] == WQ_ISSUED) || (state_r[j] == WQ_RETIRING))) begin
          same_line_issued = 1'b1;
        end
      end
    end
    a_repend_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     repend_vec[i] |-> !same_line_issued && (rd_wait_r[i] == '0));
  end
`endif

endmodule
