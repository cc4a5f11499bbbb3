// ard_rdq: read queue.
// Function: entries in flops (line address, port, reorder slot, QoS, kind, state pending /
// issued / retry), an age matrix with two inserts per cycle, per-entry wait counters with a
// starvation flag (waiting longer than starve_cap cycles, not counting while the entry's rank
// is in refresh), per-bank row-hit and bank-open tags kept up to date from the scheduler's row
// open/close broadcasts, the bank of every entry decoded at insertion (one-hot, and the
// same-bank age relation for the scheduler's per-bank candidates), reserved entries for RMW
// and scrub reads enforced at insertion: port reads never take the last free entries still
// reserved (rsv_rmw + rsv_scrub less the RMW and scrub reads already held).
// States: pending -> issued (scheduler issue) -> free (retire) or retry (retry); retry ->
// pending once an ACT reopens the entry's row after the retry (forced row reopen).
// Latency: an insert is visible to the CAM and the scheduler in the next cycle; o_ins_hit gives
// the port insert's row-hit bit in its own cycle (the scheduler's idle fast path).
// Handshakes: inserts use alloc_ok/alloc_idx (port) and mnt_*_ok (maintenance) of the same
// cycle, both combinational from registered state; both inserts may happen in one cycle, into
// different entries (port: lowest free entry, maintenance: highest free entry). Issue, retire
// and retry are single-cycle pulses with an index; lookup is combinational.
module ard_rdq
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // (the read queue uses the reservations and the starvation cap of the scheduler settings)
  input  sched_cfg_t                                      i_sched,
  // verilator lint_on UNUSEDSIGNAL
  // Insert of port reads from ard_arb (never into reserved entries)
  output logic                                            o_alloc_ok,
  output logic [CFG.RQ_IDX_W-1:0]                         o_alloc_idx,
  input  logic                                            i_ins_valid,
  input  line_addr_t                                      i_ins_addr,
  input  logic [LINE_ADDR_PAR_W-1:0]                      i_ins_addr_par,
  input  logic [CFG.PORT_W-1:0]                           i_ins_port,
  input  logic [CFG.SLOT_W-1:0]                           i_ins_slot,
  input  logic [AXI_QOS_W-1:0]                            i_ins_qos,
  output logic                                            o_ins_hit,          // row hit now
  // Insert of RMW and scrub reads (may use the reserved entries of their kind)
  output logic                                            o_mnt_rmw_ok,
  output logic                                            o_mnt_scrub_ok,
  input  logic                                            i_mnt_ins_valid,
  input  rd_kind_e                                        i_mnt_ins_kind,
  input  line_addr_t                                      i_mnt_ins_addr,
  input  logic [LINE_ADDR_PAR_W-1:0]                      i_mnt_ins_addr_par,
  input  logic [CFG.WQ_IDX_W-1:0]                         i_mnt_ins_wq_idx,   // RMW: its write
  // CAM view
  output logic [CFG.RDQ_DEPTH-1:0]                        o_valid,
  output line_addr_t [CFG.RDQ_DEPTH-1:0]                  o_addr,
  // Scheduler view
  output logic [CFG.RDQ_DEPTH-1:0]                        o_pending,          // pending or retry
  output logic [CFG.RDQ_DEPTH-1:0]                        o_retry,            // needs a row reopen
  output logic [CFG.RDQ_DEPTH-1:0]                        o_row_hit,
  output logic [CFG.RDQ_DEPTH-1:0]                        o_open,             // bank open
  output logic [CFG.RDQ_DEPTH-1:0][CFG.NUM_GBANKS-1:0]    o_bank_oh,          // one-hot bank
  output logic [CFG.RDQ_DEPTH-1:0][AXI_QOS_W-1:0]         o_qos,
  output logic [CFG.RDQ_DEPTH-1:0][CFG.RDQ_DEPTH-1:0]     o_older,            // [i][j]: i older
  output logic [CFG.RDQ_DEPTH-1:0][CFG.RDQ_DEPTH-1:0]     o_same_older,       // and same bank
  output logic [CFG.RDQ_DEPTH-1:0]                        o_starved,
  output logic [CFG.RQ_IDX_W:0]                           o_count,            // valid entries
  // From the scheduler (aligned with its registered command outputs)
  input  logic                                            i_issue_valid,
  input  logic [CFG.RQ_IDX_W-1:0]                         i_issue_idx,
  input  logic                                            i_row_open_valid,
  input  logic [GBANK_W-1:0]                              i_row_open_bank,
  input  logic [ROW_W-1:0]                                i_row_open_row,
  input  logic                                            i_row_close_valid,
  input  logic [GBANK_W-1:0]                              i_row_close_bank,
  input  logic                                            i_row_close_all_valid,
  input  logic [MAX_RANKS-1:0]                            i_row_close_all_rank,
  // Entry lookup for ard_rdret
  input  logic [CFG.RQ_IDX_W-1:0]                         i_lookup_idx,
  output rd_kind_e                                        o_lookup_kind,
  output logic [CFG.PORT_W-1:0]                           o_lookup_port,
  output logic [CFG.SLOT_W-1:0]                           o_lookup_slot,
  output logic [CFG.WQ_IDX_W-1:0]                         o_lookup_wq_idx,
  output logic [LINE_ADDR_PAR_W-1:0]                      o_lookup_addr_par,
  // From ard_rdret
  input  logic                                            i_retire_valid,
  input  logic [CFG.RQ_IDX_W-1:0]                         i_retire_idx,
  input  logic                                            i_retry_valid,
  input  logic [CFG.RQ_IDX_W-1:0]                         i_retry_idx,
  // From the scheduler: wait counters of a rank hold (rank in refresh)
  input  logic [CFG.NUM_RANKS-1:0]                        i_wait_pause
);

  localparam int unsigned N = CFG.RDQ_DEPTH;
  localparam int unsigned IW = CFG.RQ_IDX_W;
  localparam int unsigned CW = CFG.RQ_IDX_W + 1;
  localparam int unsigned WCW = 12;  // wait counter, as wide as starve_cap

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_rdq: unsupported configuration");
  end

  typedef enum logic [1:0] {
    RQ_FREE    = 2'd0,
    RQ_PENDING = 2'd1,
    RQ_ISSUED  = 2'd2,
    RQ_RETRY   = 2'd3
  } rq_state_e;

  // Entry state (control, reset) and fields (datapath, written on insert)
  rq_state_e [N-1:0]                      state_r;
  rq_state_e [N-1:0]                      state_nxt;
  line_addr_t [N-1:0]                     addr_r;
  logic [N-1:0][LINE_ADDR_PAR_W-1:0]      addr_par_r;
  logic [N-1:0][CFG.PORT_W-1:0]           port_r;
  logic [N-1:0][CFG.SLOT_W-1:0]           slot_r;
  logic [N-1:0][AXI_QOS_W-1:0]            qos_r;
  rd_kind_e [N-1:0]                       kind_r;
  logic [N-1:0][CFG.WQ_IDX_W-1:0]         wq_idx_r;
  logic [N-1:0][WCW-1:0]                  wait_r;

  // Occupancy counters
  logic [CW-1:0]                          free_cnt_r;
  logic [CW-1:0]                          free_cnt_nxt;
  logic [CW-1:0]                          rmw_cnt_r;
  logic [CW-1:0]                          rmw_cnt_nxt;
  logic [CW-1:0]                          scrub_cnt_r;
  logic [CW-1:0]                          scrub_cnt_nxt;

  logic [N-1:0]                           free_vec;
  logic [N-1:0]                           free_rev;
  logic                                   port_free_found;
  logic [IW-1:0]                          port_free_idx;
  logic                                   mnt_free_found;
  logic [IW-1:0]                          mnt_free_rev_idx;
  logic [IW-1:0]                          mnt_idx;
  logic [CW-1:0]                          rmw_left;     // RMW reservations not yet used
  logic [CW-1:0]                          scrub_left;   // scrub reservations not yet used
  logic                                   port_ins;
  logic                                   mnt_ins;
  logic [N-1:0]                           open_match;
  // verilator lint_off UNUSEDSIGNAL
  // (the scheduler's idle fast path takes port reads only)
  logic [1:0]                             ins_hit;       // {maintenance, port} insert
  // verilator lint_on UNUSEDSIGNAL
  logic [N-1:0]                           hit;
  logic                                   retire_is_rmw;
  logic                                   retire_is_scrub;

  // Rank of an entry's line address, by the configuration's bank organization (gb_rank of the
  // global bank index, not the rank field), as an index below NUM_RANKS.
  function automatic int unsigned rank_idx(input line_addr_t addr);
    logic [RANK_W-1:0] r;
    r = gb_rank(CFG, gbank_of(addr)) & RANK_W'(CFG.NUM_RANKS - 1);
    return int'(r);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Free entries and reservations
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < N; i++) begin
      free_vec[i]         = (state_r[i] == RQ_FREE);
      free_rev[N - 1 - i] = (state_r[i] == RQ_FREE);
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  // (the free entries are used by index only)
  ard_ffs #(
    .N(N)
  ) u_port_free (
    .i_vec    (free_vec),
    .o_found  (port_free_found),
    .o_idx    (port_free_idx),
    .o_onehot ()
  );

  ard_ffs #(
    .N(N)
  ) u_mnt_free (
    .i_vec    (free_rev),
    .o_found  (mnt_free_found),
    .o_idx    (mnt_free_rev_idx),
    .o_onehot ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign mnt_idx = IW'(N - 1) - mnt_free_rev_idx;

  // Reservations left = programmed reservation minus the reads of that kind already held.
  always_comb begin
    rmw_left   = (CW'(i_sched.rsv_rmw) > rmw_cnt_r) ? CW'(i_sched.rsv_rmw) - rmw_cnt_r : '0;
    scrub_left = (CW'(i_sched.rsv_scrub) > scrub_cnt_r) ?
                 CW'(i_sched.rsv_scrub) - scrub_cnt_r : '0;
  end

  // A port read leaves every unused reservation free. A maintenance read leaves the other
  // kind's reservations free; once its own reservations are used up it also leaves one entry
  // for a port read of the same cycle, so that two inserts never break a reservation.
  always_comb begin
    o_alloc_ok     = port_free_found && (free_cnt_r > rmw_left + scrub_left);
    o_alloc_idx    = port_free_idx;
    o_mnt_rmw_ok   = mnt_free_found &&
                     (free_cnt_r > scrub_left + CW'(rmw_left == '0));
    o_mnt_scrub_ok = mnt_free_found &&
                     (free_cnt_r > rmw_left + CW'(scrub_left == '0));
  end

  assign port_ins  = i_ins_valid;
  assign o_ins_hit = ins_hit[0];
  assign mnt_ins  = i_mnt_ins_valid;

  // ---------------------------------------------------------------------------------------------
  // Age, row-hit tags
  // ---------------------------------------------------------------------------------------------
  // The port read is the older of two inserts in one cycle.
  ard_age_matrix #(
    .N    (N),
    .NINS (2)
  ) u_age (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ins_valid ({mnt_ins, port_ins}),
    .i_ins_idx   ({mnt_idx, port_free_idx}),
    .o_older     (o_older)
  );

  ard_queue_bank #(
    .CFG  (CFG),
    .N    (N),
    .NINS (2)
  ) u_bank (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ins_valid  ({mnt_ins, port_ins}),
    .i_ins_idx    ({mnt_idx, port_free_idx}),
    .i_ins_addr   ({i_mnt_ins_addr, i_ins_addr}),
    .i_older      (o_older),
    .o_bank_oh    (o_bank_oh),
    .o_same_older (o_same_older)
  );

  ard_queue_rowtag #(
    .CFG  (CFG),
    .N    (N),
    .NINS (2)
  ) u_rowtag (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_ins_valid           ({mnt_ins, port_ins}),
    .i_ins_idx             ({mnt_idx, port_free_idx}),
    .i_ins_addr            ({i_mnt_ins_addr, i_ins_addr}),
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
    .o_open_match          (open_match),
    .o_ins_hit             (ins_hit)
  );

  // ---------------------------------------------------------------------------------------------
  // Entry state machine
  // ---------------------------------------------------------------------------------------------
  // A retry entry returns to pending only on an ACT of its row after the retry (an ACT in the
  // cycle of the retry pulse does not count).
  always_comb begin
    for (int i = 0; i < N; i++) begin
      state_nxt[i] = state_r[i];
      unique case (state_r[i])
        RQ_FREE: begin
          if ((port_ins && (port_free_idx == IW'(i))) || (mnt_ins && (mnt_idx == IW'(i)))) begin
            state_nxt[i] = RQ_PENDING;
          end
        end
        RQ_PENDING: begin
          if (i_issue_valid && (i_issue_idx == IW'(i))) begin
            state_nxt[i] = RQ_ISSUED;
          end
        end
        RQ_ISSUED: begin
          if (i_retire_valid && (i_retire_idx == IW'(i))) begin
            state_nxt[i] = RQ_FREE;
          end else if (i_retry_valid && (i_retry_idx == IW'(i))) begin
            state_nxt[i] = RQ_RETRY;
          end
        end
        RQ_RETRY: begin
          if (open_match[i]) begin
            state_nxt[i] = RQ_PENDING;
          end
        end
        default: state_nxt[i] = state_r[i];
      endcase
    end
  end

  // Occupancy counters
  always_comb begin
    retire_is_rmw   = i_retire_valid && (kind_r[i_retire_idx] == RD_KIND_RMW);
    retire_is_scrub = i_retire_valid && (kind_r[i_retire_idx] == RD_KIND_SCRUB);
    free_cnt_nxt    = free_cnt_r - CW'(port_ins) - CW'(mnt_ins) + CW'(i_retire_valid);
    rmw_cnt_nxt     = rmw_cnt_r + CW'(mnt_ins && (i_mnt_ins_kind == RD_KIND_RMW)) -
                      CW'(retire_is_rmw);
    scrub_cnt_nxt   = scrub_cnt_r + CW'(mnt_ins && (i_mnt_ins_kind == RD_KIND_SCRUB)) -
                      CW'(retire_is_scrub);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < N; i++) begin
        state_r[i] <= RQ_FREE;
      end
      free_cnt_r  <= CW'(N);
      rmw_cnt_r   <= '0;
      scrub_cnt_r <= '0;
    end else begin
      state_r     <= state_nxt;
      free_cnt_r  <= free_cnt_nxt;
      rmw_cnt_r   <= rmw_cnt_nxt;
      scrub_cnt_r <= scrub_cnt_nxt;
    end
  end

  // Entry fields: written on insert
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (port_ins && (port_free_idx == IW'(i))) begin
        addr_r[i]     <= i_ins_addr;
        addr_par_r[i] <= i_ins_addr_par;
        port_r[i]     <= i_ins_port;
        slot_r[i]     <= i_ins_slot;
        qos_r[i]      <= i_ins_qos;
        kind_r[i]     <= RD_KIND_PORT;
        wq_idx_r[i]   <= '0;
      end else if (mnt_ins && (mnt_idx == IW'(i))) begin
        addr_r[i]     <= i_mnt_ins_addr;
        addr_par_r[i] <= i_mnt_ins_addr_par;
        port_r[i]     <= '0;
        slot_r[i]     <= '0;
        qos_r[i]      <= '0;
        kind_r[i]     <= i_mnt_ins_kind;
        wq_idx_r[i]   <= i_mnt_ins_wq_idx;
      end
    end
  end

  // Wait counters: cleared on insert, saturating; they count from insertion, so a read that
  // comes back for a retry keeps the time it has already waited. They hold while the entry's
  // rank is in refresh (the wait that the starvation cap bounds excludes that time).
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if ((port_ins && (port_free_idx == IW'(i))) || (mnt_ins && (mnt_idx == IW'(i)))) begin
        wait_r[i] <= '0;
      end else if ((wait_r[i] != '1) && !i_wait_pause[rank_idx(addr_r[i])]) begin
        wait_r[i] <= wait_r[i] + WCW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < N; i++) begin
      o_valid[i]   = (state_r[i] != RQ_FREE);
      o_pending[i] = (state_r[i] == RQ_PENDING) || (state_r[i] == RQ_RETRY);
      o_retry[i]   = (state_r[i] == RQ_RETRY);
      o_row_hit[i] = hit[i];
      o_starved[i] = o_pending[i] && (wait_r[i] > i_sched.starve_cap);
    end
    o_addr  = addr_r;
    o_qos   = qos_r;
    o_count = CW'(N) - free_cnt_r;
  end

  always_comb begin
    o_lookup_kind     = kind_r[i_lookup_idx];
    o_lookup_port     = port_r[i_lookup_idx];
    o_lookup_slot     = slot_r[i_lookup_idx];
    o_lookup_wq_idx   = wq_idx_r[i_lookup_idx];
    o_lookup_addr_par = addr_par_r[i_lookup_idx];
  end

`ifndef SYNTHESIS
  // Inserts go to free entries only, never both into one entry.
  a_port_ins_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_valid |-> o_alloc_ok);
  a_mnt_ins_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mnt_ins_valid |-> ((i_mnt_ins_kind == RD_KIND_RMW) ? o_mnt_rmw_ok :
                         ((i_mnt_ins_kind == RD_KIND_SCRUB) && o_mnt_scrub_ok)));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_ok |-> (state_r[o_alloc_idx] == RQ_FREE));
  a_mnt_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mnt_rmw_ok || o_mnt_scrub_ok) |-> (state_r[mnt_idx] == RQ_FREE));
  a_two_ins_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ins_valid && i_mnt_ins_valid) |-> (port_free_idx != mnt_idx));
  // Reservations: port reads never take the reserved entries. A change of the reservation
  // settings while the queue holds an entry applies in full once the queue has drained: until
  // then the entries already held may cover the new reservations.
  logic [7:0] rsv_prev_r;
  logic       rsv_moved_r;
  logic       rsv_moved;
  assign rsv_moved = (rsv_moved_r || ({i_sched.rsv_rmw, i_sched.rsv_scrub} != rsv_prev_r)) &&
                     !(&free_vec);
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_moved_r <= 1'b0;
    end else begin
      rsv_moved_r <= rsv_moved;
    end
    rsv_prev_r <= {i_sched.rsv_rmw, i_sched.rsv_scrub};
  end
  a_rsv_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_cnt_r >= rmw_left + scrub_left) || rsv_moved || $past(
      !i_rst_n
  ));
  // Legal transitions
  a_issue_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> (state_r[i_issue_idx] == RQ_PENDING));
  a_retire_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retire_valid |-> (state_r[i_retire_idx] == RQ_ISSUED));
  a_retry_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retry_valid |-> (state_r[i_retry_idx] == RQ_ISSUED));
  a_retire_retry_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_retire_valid && i_retry_valid && (i_retire_idx == i_retry_idx)));
  a_mnt_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mnt_ins_valid |-> (i_mnt_ins_kind != RD_KIND_PORT));
  // Counters agree with the entry states.
  a_free_cnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_cnt_r == CW'($countones(free_vec)));
`endif

endmodule
