// ard_sched: FR-FCFS command scheduler.
// Function: stage 1 forms per bank and queue the eligibility classes (ard_sched_elig: timing
// answers with the command in the output register at distance 2, bank state, blocks,
// summaries) and the bank's candidates, its oldest pending row hit and oldest pending miss
// (ard_sched_cand), registered per entry with their class bit. Stage 2 (ard_sched_pick per
// queue) applies the output register's command again at distance 1 through per-relation
// answers and picks across the candidates (starved oldest first, then urgent QoS, then age):
// one row command (maintenance first, then ACT or PRE of the batch direction, then the other
// direction, then an early-close PRE) and one column command (RD/RDA/WR/WRA of the batch
// direction), each on its earliest legal phase, never on the same phase, never to the same
// bank. The picks give entry and bank indices; the addresses are read by index after the
// output register (ard_sched_out). Batching with watermarks and minimum batch sizes, open /
// closed / adaptive page policy, gear-down, read-return credits, maintenance drain
// (ard_sched_mnt), refresh windows for the queues' wait counters (ard_sched_rfw). CFG.PROTO:
// at DDR5, two-phase commands in disjoint windows, the DDR5 in-flight floors, no gear-down.
// Latency: queue view and timing answers of cycle c to o_row_cmd / o_col_cmd in cycle c+2.
// Handshakes: maintenance requests valid/ack (ack pulses when the command is in o_row_cmd);
// queue updates and broadcasts are pulses aligned with o_row_cmd / o_col_cmd; the row-hit event
// follows its column command by one cycle.
module ard_sched
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ddr5_tim_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                                i_clk,
  input  logic                                                i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // (the scheduler reads its fields of the settings: batching, page policy, timing values
  // of the short constraints, write CRC and gear-down)
  input  sched_cfg_t                                          i_sched,
  input  tim_cfg_t                                            i_tim,
  input  dfi_cfg_t                                            i_dfi,
  // DDR5 timing registers of the subchannel (read at PROTO_DDR5 only)
  input  d5_tim_cfg_t                                         i_d5_tim,
  // verilator lint_on UNUSEDSIGNAL
  // Read queue view
  input  logic [CFG.RDQ_DEPTH-1:0]                            i_rq_pending,
  input  logic [CFG.RDQ_DEPTH-1:0]                            i_rq_retry,
  input  logic [CFG.RDQ_DEPTH-1:0]                            i_rq_row_hit,
  input  logic [CFG.RDQ_DEPTH-1:0]                            i_rq_open,
  input  logic [CFG.RDQ_DEPTH-1:0][CFG.NUM_GBANKS-1:0]        i_rq_bank_oh,
  input  line_addr_t [CFG.RDQ_DEPTH-1:0]                      i_rq_addr,
  input  logic [CFG.RDQ_DEPTH-1:0][AXI_QOS_W-1:0]             i_rq_qos,
  input  logic [CFG.RDQ_DEPTH-1:0][CFG.RDQ_DEPTH-1:0]         i_rq_older,
  input  logic [CFG.RDQ_DEPTH-1:0][CFG.RDQ_DEPTH-1:0]         i_rq_same_older,
  input  logic [CFG.RDQ_DEPTH-1:0]                            i_rq_starved,
  // verilator lint_off UNUSEDSIGNAL
  // (batching looks at pending reads, not at the read-queue level)
  input  logic [CFG.RQ_IDX_W:0]                               i_rq_count,
  // verilator lint_on UNUSEDSIGNAL
  // Port read entering the read queue in this cycle (idle fast path)
  input  logic                                                i_rq_ins_valid,
  input  logic [CFG.RQ_IDX_W-1:0]                             i_rq_ins_idx,
  input  line_addr_t                                          i_rq_ins_addr,
  input  logic                                                i_rq_ins_hit,
  // Write queue view
  input  logic [CFG.WRQ_DEPTH-1:0]                            i_wq_pending,
  input  logic [CFG.WRQ_DEPTH-1:0]                            i_wq_row_hit,
  input  logic [CFG.WRQ_DEPTH-1:0]                            i_wq_open,
  input  logic [CFG.WRQ_DEPTH-1:0][CFG.NUM_GBANKS-1:0]        i_wq_bank_oh,
  input  line_addr_t [CFG.WRQ_DEPTH-1:0]                      i_wq_addr,
  input  logic [CFG.WRQ_DEPTH-1:0][AXI_QOS_W-1:0]             i_wq_qos,
  input  logic [CFG.WRQ_DEPTH-1:0][CFG.WRQ_DEPTH-1:0]         i_wq_older,
  input  logic [CFG.WRQ_DEPTH-1:0][CFG.WRQ_DEPTH-1:0]         i_wq_same_older,
  input  logic [CFG.WRQ_DEPTH-1:0]                            i_wq_starved,
  input  logic [CFG.WQ_IDX_W:0]                               i_wq_count,
  // Timing engine answers (for a command registered two cycles from now)
  input  phase_ok_t [CFG.NUM_GBANKS-1:0]                      i_act_ok,
  input  phase_ok_t [CFG.NUM_GBANKS-1:0]                      i_pre_ok,
  input  phase_ok_t [CFG.NUM_GBANKS-1:0]                      i_rd_ok,
  input  phase_ok_t [CFG.NUM_GBANKS-1:0]                      i_wr_ok,
  input  phase_ok_t [CFG.NUM_RANKS-1:0][NUM_RANK_CMDS-1:0]    i_rank_ok,
  // Maintenance requests (MNT_REFRESH, MNT_DFI_SEQ, MNT_RECOVERY)
  input  logic [NUM_MNT-1:0]                                  i_mnt_valid,
  input  row_cmd_t [NUM_MNT-1:0]                              i_mnt_cmd,      // phase ignored
  input  logic [NUM_MNT-1:0]                                  i_mnt_urgent,
  input  logic [NUM_MNT-1:0]                                  i_mnt_en,       // may be selected
  output logic [NUM_MNT-1:0]                                  o_mnt_ack,
  input  logic                                                i_halt,         // no queue commands
  input  logic [CFG.NUM_RANKS-1:0]                            i_rank_block,   // no ACT / column
  // DDR5 DFI command stage: phase 0 of the commands in o_row_cmd / o_col_cmd is taken by the
  // second half of the previous cycle's phase-3 command (0 at DDR4; checked, see below)
  // verilator lint_off UNUSEDSIGNAL
  // (read by assertions only)
  input  logic                                                i_ph0_busy,
  // verilator lint_on UNUSEDSIGNAL
  // Read-return credits (one per line that ard_rdret has passed on)
  input  logic                                                i_rd_credit_return,
  // Issued commands (registered)
  output row_cmd_t                                            o_row_cmd,
  output col_cmd_t                                            o_col_cmd,
  // Queue updates (registered, aligned with o_row_cmd / o_col_cmd)
  output logic                                                o_rq_issue_valid,
  output logic [CFG.RQ_IDX_W-1:0]                             o_rq_issue_idx,
  output logic                                                o_wq_issue_valid,
  output logic [CFG.WQ_IDX_W-1:0]                             o_wq_issue_idx,
  output logic                                                o_row_open_valid,
  output logic [GBANK_W-1:0]                                  o_row_open_bank,
  output logic [ROW_W-1:0]                                    o_row_open_row,
  output logic                                                o_row_close_valid,
  output logic [GBANK_W-1:0]                                  o_row_close_bank,
  output logic                                                o_row_close_all_valid,
  output logic [MAX_RANKS-1:0]                                o_row_close_all_rank,
  // Events (registered, one cycle after the column command in o_col_cmd)
  output logic                                                o_row_hit_event,// column command
                                                                              // without own ACT
  // Admission throttle (registered): the queues take no new line request
  output logic                                                o_admit_hold,
  // Refresh windows (registered): the queues' wait counters of the rank hold
  output logic [CFG.NUM_RANKS-1:0]                            o_wait_pause
);

  import ard_sched_pkg::*;

  localparam int unsigned RD = CFG.RDQ_DEPTH;
  localparam int unsigned WD = CFG.WRQ_DEPTH;
  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned NBG = CFG.NUM_BG;  // bank groups of one rank
  localparam int unsigned BPR = CFG.BANKS_PER_RANK;
  localparam bit IS_D5 = CFG.PROTO == PROTO_DDR5;
  localparam int BURST_NCK = 4 * CFG.BURST_CYCLES;  // one line on the data bus, nCK
  localparam int unsigned RIW = CFG.RQ_IDX_W;
  localparam int unsigned WIW = CFG.WQ_IDX_W;
  localparam int unsigned BIDX_W = $clog2(NB);
  localparam int unsigned CRD_W = $clog2(RD_RET_CREDITS + 1);
  localparam int unsigned BCNT_W = 7;  // batch counter, as wide as the minimum batch sizes
  localparam logic [BCNT_W-1:0] STARVE_BATCH = 7'd8;  // batch before a switch for a starved entry
  localparam int unsigned SCYC_W = 6;  // cycles a starved entry of the other direction waits
  localparam logic [SCYC_W-1:0] STARVE_CYC = 6'd32;  // for the batch to end, at most
  localparam int unsigned ADM_CNT_W = $clog2(RD + WD + 1);
  localparam logic MODE_RD = 1'b0;
  localparam logic MODE_WR = 1'b1;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_sched: unsupported configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------------
  // Floors of the in-flight constraints, from the timing registers (refreshed every cycle)
  kp_tab_t                     kp1_r;
  kp_tab_t                     kp2_r;
  fl_tab_t                     ft1_r;        // distance-1 floors resolved per phase, rounded
  logic                        gd_en;        // gear-down setting (never at DDR5)
  logic                        gd_r;
  // Output register (the command in flight seen by both stages, without addresses) and its pick
  row_cmd_t                    row_r;
  row_cmd_t                    row_nxt;
  col_cmd_t                    col_r;
  col_cmd_t                    col_nxt;
  logic                        row_nxt_from_q;
  logic                        row_nxt_q_wr;
  logic [5:0]                  row_nxt_qidx;
  logic                        rq_issue_nxt;
  logic                        wq_issue_nxt;
  logic [NUM_MNT-1:0]          ack_r;
  logic [NUM_MNT-1:0]          ack_nxt;
  logic                        col_hit;
  // Bank and rank state
  logic [NB-1:0]               open;
  logic [NB-1:0]               fresh;
  logic [NB-1:0]               hist_low;
  logic [NR-1:0]               pd;
  phase_ok_t [NR-1:0]          faw;
  // Stage 1 per bank and rank
  phase_ok_t [NB-1:0]          s1_act;
  phase_ok_t [NB-1:0]          s1_pre;
  phase_ok_t [NB-1:0]          s1_rd;
  phase_ok_t [NB-1:0]          s1_wr;
  phase_ok_t [NR-1:0][NUM_RANK_CMDS-1:0] s1_rank;
  logic [NB-1:0]               hit_any;
  logic [NB-1:0]               hit_two;
  logic [NB-1:0]               hit_rd;
  logic [NB-1:0]               hit_wr;
  logic [NB-1:0]               two_rd;
  logic [NB-1:0]               two_wr;
  logic [NB-1:0]               hit_st_rd;
  logic [NB-1:0]               hit_st_wr;
  logic [NB-1:0]               row_st_rd;
  logic [NB-1:0]               row_st_wr;
  logic [NB-1:0]               rq_hit_block;
  logic [NB-1:0]               wq_hit_block;
  logic [NB-1:0]               rq_hit_st;
  logic [NB-1:0]               wq_hit_st;
  logic [NB-1:0]               row_starved;
  logic [NR*NBG-1:0]           rq_starved_col_grp;
  logic [NR*NBG-1:0]           wq_starved_col_grp;
  logic [NR-1:0]               rq_starved_act_rank;
  logic [NR-1:0]               wq_starved_act_rank;
  logic [NR-1:0]               starved_act_rank;
  logic [NB-1:0]               ap_bank;
  logic [NB-1:0]               ec_ok_r;
  logic [NB-1:0][PHASE_W-1:0]  ec_phase_r;
  logic [NR-1:0]               act_block;
  logic [NR-1:0]               row_block;
  logic [NR-1:0]               col_block;
  logic [NR-1:0]               mnt_act_block;
  logic [NR-1:0]               mnt_col_block;
  logic [NB-1:0]               rq_el_hit;
  logic [NB-1:0]               rq_el_miss;
  logic [NB-1:0]               wq_el_hit;
  logic [NB-1:0]               wq_el_miss;
  logic [RD-1:0]               rq_cand_hit;
  logic [WD-1:0]               wq_cand_hit;
  logic [RD-1:0]               rq_urgent;
  logic [WD-1:0]               wq_urgent;
  // Stage 1 registered per bank
  logic [NB-1:0]               rq_col_n;
  logic [NB-1:0][PHASE_W-1:0]  rq_col_phase;
  logic [NB-1:0]               col_ap;
  logic [NB-1:0]               row_act;
  logic [NB-1:0][PHASE_W-1:0]  row_phase;
  logic [NB-1:0][PHASE_W-1:0]  wq_col_phase;
  // Stage 1 registered per entry
  logic [RD-1:0]               rq_c_col;
  logic [RD-1:0]               rq_c_act;
  logic [RD-1:0]               rq_c_pre;
  logic [RD-1:0]               rq_c_st;
  logic [RD-1:0]               rq_c_x;
  logic [RD-1:0]               rq_c_ur;
  logic [WD-1:0]               wq_c_col;
  logic [WD-1:0]               wq_c_act;
  logic [WD-1:0]               wq_c_pre;
  logic [WD-1:0]               wq_c_st;
  logic [WD-1:0]               wq_c_x;
  logic [WD-1:0]               wq_c_ur;
  // Stage 2 per bank: earliest phases with the output register's commands at distance 1
  phase_ok_t [NB-1:0]          rd_fin;
  phase_ok_t [NB-1:0]          wr_fin;
  phase_ok_t [NB-1:0]          row_fin;
  logic [NB-1:0]               rq_bank_col_n;
  logic [NR-1:0]               rq_col_st_rank;
  logic                        fast_valid;
  logic [BIDX_W-1:0]           fast_bank;
  // Stage 2 picks
  logic                        rc_valid;
  logic [RIW-1:0]              rc_idx;
  logic [BIDX_W-1:0]           rc_bank;
  logic                        rr_valid;
  logic [RIW-1:0]              rr_idx;
  logic [BIDX_W-1:0]           rr_bank;
  logic                        rr_act;
  logic                        wc_valid;
  logic [WIW-1:0]              wc_idx;
  logic [BIDX_W-1:0]           wc_bank;
  logic                        wr_valid;
  logic [WIW-1:0]              wr_idx;
  logic [BIDX_W-1:0]           wr_bank;
  logic                        wr_act;
  logic                        mnt_valid;
  row_cmd_t                    mnt_cmd;
  logic [NUM_MNT-1:0]          mnt_ack;
  logic                        mnt_urgent;
  logic [NB-1:0]               ec_req;
  logic [NB-1:0][PHASE_W-1:0]  ec_fin;
  logic                        ec_found;
  logic [BIDX_W-1:0]           ec_idx;
  logic [NB-1:0]               ec_gnt;
  // Row and column selection
  row_cmd_t                    row_sel;
  logic                        row_sel_mnt;
  logic                        row_sel_q;      // a queue row command
  logic                        row_sel_q_wr;
  logic [5:0]                  row_sel_qidx;
  col_cmd_t                    col_sel;
  logic [PHASE_W-1:0]          step;
  // DDR5: the output register's command on phase 3 takes phase 0 of the next cycle
  logic                        spill_r;
  logic                        spill_nxt;
  // Batching and credits
  logic                        mode_r;
  logic                        mode_nxt;
  logic [BCNT_W-1:0]           batch_cnt_r;
  logic [BCNT_W-1:0]           batch_cnt_nxt;
  logic [SCYC_W-1:0]           starve_cyc_r;  // cycles of a starved entry of the other direction
  logic [SCYC_W-1:0]           starve_cyc_nxt;
  logic                        other_starving;
  logic [CRD_W-1:0]            credit_r;
  logic [CRD_W-1:0]            credit_nxt;
  logic                        rd_waiting;
  logic                        wr_waiting;
  logic                        rd_starving;
  logic                        wr_starving;
  logic                        wr_batch_full;
  logic                        wr_full_held;
  logic                        rd_row_fresh;
  logic                        wr_row_fresh;
  // Admission throttle
  logic [ADM_CNT_W-1:0]        rq_pend_cnt;
  logic [ADM_CNT_W-1:0]        wq_pend_cnt;

  // verilator lint_off UNUSEDSIGNAL
  // (rank bits above NUM_RANKS are zero and not decoded)
  function automatic logic [BIDX_W-1:0] bidx(input line_addr_t addr);
    logic [GBANK_W-1:0] gb;
    gb = gbank_of(addr);
    return gb[BIDX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Bank fields of a bank index (the rest of the address is read by entry index later)
  function automatic line_addr_t bank_addr(input logic [BIDX_W-1:0] b);
    line_addr_t         a;
    logic [GBANK_W-1:0] gb;
    a      = '0;
    gb     = GBANK_W'(b);
    a.rank = gb[GBANK_W-1:RBANK_W];
    a.bg   = gb[RBANK_W-1:BA_W];
    a.ba   = gb[BA_W-1:0];
    return a;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Timing-register floors for the commands in flight (quasi-static, one cycle behind)
  // ---------------------------------------------------------------------------------------------
  // Gear-down is a DDR4 mode: forced off at DDR5.
  assign gd_en = i_dfi.gear_down_en && !IS_D5;

  if (IS_D5) begin : g_kp_d5
    always_ff @(posedge i_clk) begin
      kp1_r <= kp_table_d5(i_d5_tim, BURST_NCK, 1);
      kp2_r <= kp_table_d5(i_d5_tim, BURST_NCK, 2);
      ft1_r <= fl_table(kp_table_d5(i_d5_tim, BURST_NCK, 1), gd_en);
      gd_r  <= gd_en;
    end
  end else begin : g_kp_d4
    always_ff @(posedge i_clk) begin
      kp1_r <= kp_table(i_tim, i_dfi.wr_crc_en, 1);
      kp2_r <= kp_table(i_tim, i_dfi.wr_crc_en, 2);
      ft1_r <= fl_table(kp_table(i_tim, i_dfi.wr_crc_en, 1), gd_en);
      gd_r  <= gd_en;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bank and rank state from the scheduler's own commands
  // ---------------------------------------------------------------------------------------------
  ard_sched_bank #(
    .CFG(CFG)
  ) u_bank (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_faw      (IS_D5 ? TIM_W'(i_d5_tim.faw) : i_tim.faw),
    .i_hist_thr (i_sched.page_hist_thr),
    .i_gear_down(gd_en),
    .i_row_cmd  (row_r),
    .i_col_cmd  (col_r),
    .o_open     (open),
    .o_fresh    (fresh),
    .o_hist_low (hist_low),
    .o_pd       (pd),
    .o_faw      (faw),
    .o_col_hit  (col_hit)
  );

  // ---------------------------------------------------------------------------------------------
  // Stage 1 per bank: timing answers with the output register's commands at distance 2
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      logic [GBANK_W-1:0] gb;
      gb        = GBANK_W'(b);
      s1_act[b] = gear_down(later(i_act_ok[b], inflight(CFG, TGT_ACT, gb, row_r, col_r, kp2_r)),
                            gd_r);
      s1_pre[b] = gear_down(later(i_pre_ok[b], inflight(CFG, TGT_PRE, gb, row_r, col_r, kp2_r)),
                            gd_r);
      s1_rd[b]  = gear_down(later(i_rd_ok[b], inflight(CFG, TGT_RD, gb, row_r, col_r, kp2_r)),
                            gd_r);
      s1_wr[b]  = gear_down(later(i_wr_ok[b], inflight(CFG, TGT_WR, gb, row_r, col_r, kp2_r)),
                            gd_r);
    end
    for (int r = 0; r < NR; r++) begin
      logic [GBANK_W-1:0] rgb;  // a rank command names bank 0 of its rank
      rgb = rank_gb(CFG, RANK_W'(r));
      for (int k = 0; k < NUM_RANK_CMDS; k++) begin
        s1_rank[r][k] = gear_down(
            later(i_rank_ok[r][k], inflight(CFG, TGT_RANK, rgb, row_r, col_r, kp2_r)), gd_r);
      end
    end
  end

  // Urgent QoS (AxQOS 8..15)
  always_comb begin
    for (int i = 0; i < RD; i++) begin
      rq_urgent[i] = i_rq_qos[i][AXI_QOS_W-1];
    end
    for (int i = 0; i < WD; i++) begin
      wq_urgent[i] = i_wq_qos[i][AXI_QOS_W-1];
    end
  end

  // Candidates of every bank (stage 1): oldest pending hit and oldest pending miss per queue
  ard_sched_cand #(
    .CFG (CFG),
    .N   (RD)
  ) u_rq_cand (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_pending       (i_rq_pending),
    .i_retry         (i_rq_retry),
    .i_row_hit       (i_rq_row_hit),
    .i_open          (i_rq_open),
    .i_starved       (i_rq_starved),
    .i_urgent        (rq_urgent),
    .i_bank_oh       (i_rq_bank_oh),
    .i_same_older    (i_rq_same_older),
    .i_x_issue_valid (o_rq_issue_valid),
    .i_x_issue_idx   (o_rq_issue_idx),
    .i_el_hit        (rq_el_hit),
    .i_el_miss       (rq_el_miss),
    .o_cand_hit      (rq_cand_hit),
    .o_col           (rq_c_col),
    .o_act           (rq_c_act),
    .o_pre           (rq_c_pre),
    .o_starved       (rq_c_st),
    .o_cls_x         (rq_c_x),
    .o_urgent        (rq_c_ur)
  );

  ard_sched_cand #(
    .CFG (CFG),
    .N   (WD)
  ) u_wq_cand (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_pending       (i_wq_pending),
    .i_retry         ('0),
    .i_row_hit       (i_wq_row_hit),
    .i_open          (i_wq_open),
    .i_starved       (i_wq_starved),
    .i_urgent        (wq_urgent),
    .i_bank_oh       (i_wq_bank_oh),
    .i_same_older    (i_wq_same_older),
    .i_x_issue_valid (o_wq_issue_valid),
    .i_x_issue_idx   (o_wq_issue_idx),
    .i_el_hit        (wq_el_hit),
    .i_el_miss       (wq_el_miss),
    .o_cand_hit      (wq_cand_hit),
    .o_col           (wq_c_col),
    .o_act           (wq_c_act),
    .o_pre           (wq_c_pre),
    .o_starved       (wq_c_st),
    .o_cls_x         (wq_c_x),
    .o_urgent        (wq_c_ur)
  );

  // Pending row hits per bank, per queue: any, two or more, starved; a starved entry that needs
  // a new row. Two or more hits over both queues decide the auto-precharge.
  ard_sched_bsum #(
    .CFG (CFG),
    .N   (RD)
  ) u_rq_bsum (
    .i_pending  (i_rq_pending),
    .i_retry    (i_rq_retry),
    .i_row_hit  (i_rq_row_hit),
    .i_bank_oh  (i_rq_bank_oh),
    .i_starved  (i_rq_starved),
    .i_cand_hit (rq_cand_hit),
    .o_hit      (hit_rd),
    .o_hit_two  (two_rd),
    .o_hit_st   (hit_st_rd),
    .o_row_st   (row_st_rd)
  );

  ard_sched_bsum #(
    .CFG (CFG),
    .N   (WD)
  ) u_wq_bsum (
    .i_pending  (i_wq_pending),
    .i_retry    ('0),
    .i_row_hit  (i_wq_row_hit),
    .i_bank_oh  (i_wq_bank_oh),
    .i_starved  (i_wq_starved),
    .i_cand_hit (wq_cand_hit),
    .o_hit      (hit_wr),
    .o_hit_two  (two_wr),
    .o_hit_st   (hit_st_wr),
    .o_row_st   (row_st_wr)
  );

  assign hit_two = two_rd | two_wr | (hit_rd & hit_wr);

  // A miss may close a row only when no hit of its own queue and none of the batch direction
  // is pending: hits of the other direction cannot be served in this batch, and waiting for
  // them could hold the bank for ever.
  always_comb begin
    hit_any        = hit_rd | hit_wr;
    rq_hit_block   = hit_rd | ((mode_r == MODE_WR) ? hit_wr : '0);
    wq_hit_block   = hit_wr | ((mode_r == MODE_RD) ? hit_rd : '0);
    rq_hit_st      = hit_st_rd | ((mode_r == MODE_WR) ? hit_st_wr : '0);
    wq_hit_st      = hit_st_wr | ((mode_r == MODE_RD) ? hit_st_rd : '0);
    row_starved    = (mode_r == MODE_RD) ? row_st_rd : row_st_wr;
  end

  // Page policy: auto-precharge on the column command, early-close PRE of an idle bank
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      logic close_pred;
      close_pred = (i_sched.page_policy == PAGE_CLOSED) ||
                   ((i_sched.page_policy == PAGE_ADAPTIVE) && hist_low[b]);
      ap_bank[b] = close_pred && !hit_two[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ec_ok_r <= '0;
    end else begin
      for (int b = 0; b < NB; b++) begin
        ec_ok_r[b] <= open[b] && !hit_any[b] && !s1_pre[b].blocked &&
                      !row_block[b/BPR] &&
                      ((i_sched.page_policy == PAGE_CLOSED) ||
                       ((i_sched.page_policy == PAGE_ADAPTIVE) && hist_low[b]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NB; b++) begin
      ec_phase_r[b] <= s1_pre[b].phase;
    end
  end

  // Rank blocks: maintenance drain, power-down or self-refresh, halt
  always_comb begin
    for (int r = 0; r < NR; r++) begin
      row_block[r] = pd[r] || i_halt || i_rank_block[r];
      act_block[r] = row_block[r] || mnt_act_block[r];
      col_block[r] = row_block[r] || mnt_col_block[r];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 1 per bank and queue: eligibility classes
  // ---------------------------------------------------------------------------------------------
  // The write queue's instance repeats the row attributes of the read queue's (the same bank
  // state and answers); only its column phase is used.
  // verilator lint_off PINCONNECTEMPTY
  ard_sched_elig #(
    .CFG(CFG)
  ) u_rq_elig (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_open             (open),
    .i_hit_block        (rq_hit_block),
    .i_hit_starved      (rq_hit_st),
    .i_row_starved      (row_starved),
    .i_own_hit_st       (hit_st_rd),
    .i_own_row_st       (row_st_rd),
    .i_ap               (ap_bank),
    .i_act_ok           (s1_act),
    .i_pre_ok           (s1_pre),
    .i_col_ok           (s1_rd),
    .i_act_block        (act_block),
    .i_row_block        (row_block),
    .i_col_block        (col_block),
    .o_el_hit           (rq_el_hit),
    .o_el_miss          (rq_el_miss),
    .o_col_n            (rq_col_n),
    .o_col_phase        (rq_col_phase),
    .o_col_ap           (col_ap),
    .o_row_act          (row_act),
    .o_row_phase        (row_phase),
    .o_starved_col_grp  (rq_starved_col_grp),
    .o_starved_act_rank (rq_starved_act_rank)
  );

  ard_sched_elig #(
    .CFG(CFG)
  ) u_wq_elig (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_open             (open),
    .i_hit_block        (wq_hit_block),
    .i_hit_starved      (wq_hit_st),
    .i_row_starved      (row_starved),
    .i_own_hit_st       (hit_st_wr),
    .i_own_row_st       (row_st_wr),
    .i_ap               (ap_bank),
    .i_act_ok           (s1_act),
    .i_pre_ok           (s1_pre),
    .i_col_ok           (s1_wr),
    .i_act_block        (act_block),
    .i_row_block        (row_block),
    .i_col_block        (col_block),
    .o_el_hit           (wq_el_hit),
    .o_el_miss          (wq_el_miss),
    .o_col_n            (),
    .o_col_phase        (wq_col_phase),
    .o_col_ap           (),
    .o_row_act          (),
    .o_row_phase        (),
    .o_starved_col_grp  (wq_starved_col_grp),
    .o_starved_act_rank (wq_starved_act_rank)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign starved_act_rank = rq_starved_act_rank | wq_starved_act_rank;

  // ---------------------------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------------------------
  ard_sched_mnt #(
    .CFG(CFG)
  ) u_mnt (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_mnt_valid  (i_mnt_valid),
    .i_mnt_cmd    (i_mnt_cmd),
    .i_mnt_urgent (i_mnt_urgent),
    .i_mnt_en     (i_mnt_en),
    .i_ack_r      (ack_r),
    .i_open       (open),
    .i_pre_ok     (s1_pre),
    .i_rank_ok    (s1_rank),
    .i_x1_row     (row_r),
    .i_x1_col     (col_r),
    .i_kp1        (kp1_r),
    .i_gear_down  (gd_r),
    .o_act_block  (mnt_act_block),
    .o_col_block  (mnt_col_block),
    .o_valid      (mnt_valid),
    .o_cmd        (mnt_cmd),
    .o_ack        (mnt_ack),
    .o_urgent     (mnt_urgent)
  );

  // ---------------------------------------------------------------------------------------------
  // Stage 2 per bank: the earliest phases with the output register's commands at distance 1
  // (read by the winners' bank index after the picks, and the idle fast path's eligibility)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < NR; k++) begin
      rq_col_st_rank[k] = rq_starved_col_grp[k*NBG+:NBG] != '0;
    end
    for (int b = 0; b < NB; b++) begin
      logic [GBANK_W-1:0] gb;
      phase_ok_t          s1;
      logic               yield;
      gb         = GBANK_W'(b);
      s1.blocked = 1'b0;
      s1.phase   = rq_col_phase[b];
      rd_fin[b]  = later(s1, inflight_fl(CFG, TGT_RD, gb, row_r, col_r, ft1_r));
      s1.phase   = wq_col_phase[b];
      wr_fin[b]  = later(s1, inflight_fl(CFG, TGT_WR, gb, row_r, col_r, ft1_r));
      s1.phase   = row_phase[b];
      row_fin[b] = later(s1, inflight_fl(CFG, row_act[b] ? TGT_ACT : TGT_PRE, gb, row_r, col_r,
                                         ft1_r));
      if (row_act[b]) begin
        row_fin[b] = later(row_fin[b], faw[b/BPR]);
      end
      // The idle fast path takes a read that is not starved: the starvation protection applies
      yield = rq_starved_col_grp[grp_idx(CFG, gb)] ||
              ((rq_col_st_rank & ~(NR'(1) << (b / BPR))) != '0);
      rq_bank_col_n[b] = rq_col_n[b] && !rd_fin[b].blocked && !yield &&
                         (mode_r == MODE_RD) && (credit_r != '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: picks across the banks' candidates
  // ---------------------------------------------------------------------------------------------
  ard_sched_pick #(
    .CFG   (CFG),
    .N     (RD),
    .IS_WR (1'b0)
  ) u_rq_pick (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_col              (rq_c_col),
    .i_act              (rq_c_act),
    .i_pre              (rq_c_pre),
    .i_starved          (rq_c_st),
    .i_cls_x            (rq_c_x),
    .i_urgent           (rq_c_ur),
    .i_pending          (i_rq_pending),
    .i_addr             (i_rq_addr),
    .i_older            (i_rq_older),
    .i_x1_row           (row_r),
    .i_x1_col           (col_r),
    .i_x1_issue_valid   (o_rq_issue_valid),
    .i_x1_issue_idx     (o_rq_issue_idx),
    .i_ft1              (ft1_r),
    .i_faw              (faw),
    .i_col_en           ((mode_r == MODE_RD) && (credit_r != '0)),
    .i_starved_col_grp  (rq_starved_col_grp),
    .i_starved_act_rank (starved_act_rank),
    .o_col_valid        (rc_valid),
    .o_col_idx          (rc_idx),
    .o_col_bank         (rc_bank),
    .o_row_valid        (rr_valid),
    .o_row_idx          (rr_idx),
    .o_row_bank         (rr_bank),
    .o_row_act          (rr_act)
  );

  ard_sched_pick #(
    .CFG   (CFG),
    .N     (WD),
    .IS_WR (1'b1)
  ) u_wq_pick (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_col              (wq_c_col),
    .i_act              (wq_c_act),
    .i_pre              (wq_c_pre),
    .i_starved          (wq_c_st),
    .i_cls_x            (wq_c_x),
    .i_urgent           (wq_c_ur),
    .i_pending          (i_wq_pending),
    .i_addr             (i_wq_addr),
    .i_older            (i_wq_older),
    .i_x1_row           (row_r),
    .i_x1_col           (col_r),
    .i_x1_issue_valid   (o_wq_issue_valid),
    .i_x1_issue_idx     (o_wq_issue_idx),
    .i_ft1              (ft1_r),
    .i_faw              (faw),
    .i_col_en           (mode_r == MODE_WR),
    .i_starved_col_grp  (wq_starved_col_grp),
    .i_starved_act_rank (starved_act_rank),
    .o_col_valid        (wc_valid),
    .o_col_idx          (wc_idx),
    .o_col_bank         (wc_bank),
    .o_row_valid        (wr_valid),
    .o_row_idx          (wr_idx),
    .o_row_bank         (wr_bank),
    .o_row_act          (wr_act)
  );

  // Early-close PRE: lowest eligible bank
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      phase_ok_t s1;
      phase_ok_t fin;
      s1.blocked = 1'b0;
      s1.phase   = ec_phase_r[b];
      fin        = later(s1, inflight_fl(CFG, TGT_PRE, GBANK_W'(b), row_r, col_r, ft1_r));
      ec_req[b]  = ec_ok_r[b] && open[b] && !fin.blocked;
      ec_fin[b]  = fin.phase;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  // (the bank is used by index)
  ard_ffs #(
    .N(NB)
  ) u_ec_pick (
    .i_vec    (ec_req),
    .o_found  (ec_found),
    .o_idx    (ec_idx),
    .o_onehot (ec_gnt)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------------------------
  // Row slot: maintenance, batch direction, other direction, early close
  // ---------------------------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // (the bank fields of the bank address are read)
  always_comb begin
    logic               use_rd;
    logic               q_valid;
    logic [BIDX_W-1:0]  bk;
    logic               act;
    line_addr_t         ba_a;
    // Batch direction first: its row commands prepare the next column commands. The halt
    // (an input late in the cycle) applies here, after the picks, not to their requests.
    q_valid      = (rr_valid || wr_valid) && !i_halt;
    use_rd       = (mode_r == MODE_RD) ? rr_valid : !wr_valid;
    bk           = use_rd ? rr_bank : wr_bank;
    act          = use_rd ? rr_act : wr_act;
    ba_a         = bank_addr(bk);
    row_sel      = '0;
    row_sel_mnt  = 1'b0;
    row_sel_q    = 1'b0;
    row_sel_q_wr = !use_rd;
    row_sel_qidx = use_rd ? 6'(rr_idx) : 6'(wr_idx);
    if (mnt_valid) begin
      row_sel     = mnt_cmd;
      row_sel_mnt = 1'b1;
    end else if (q_valid) begin
      row_sel.valid = 1'b1;
      row_sel.cmd   = act ? CMD_ACT : CMD_PRE;
      row_sel.phase = row_fin[bk].phase;
      row_sel.rank  = ba_a.rank;
      row_sel.bg    = ba_a.bg;
      row_sel.ba    = ba_a.ba;
      row_sel_q     = act;
    end else if (ec_found && !i_halt) begin
      ba_a          = bank_addr(ec_idx);
      row_sel.valid = 1'b1;
      row_sel.cmd   = CMD_PRE;
      row_sel.phase = ec_fin[ec_idx];
      row_sel.rank  = ba_a.rank;
      row_sel.bg    = ba_a.bg;
      row_sel.ba    = ba_a.ba;
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // Idle fast path: a port read entering the read queue in this cycle that hits an open row is
  // picked straight from the insert when the read pick has no candidate, with the bank's
  // stage-2 eligibility (the same timing answers and masks as a queued entry of that bank). The
  // queue shows the entry pending in the next cycle, when this command is in the output
  // register (its address read from the queue's storage) and masked like any other issued entry.
  always_comb begin
    fast_bank  = bidx(i_rq_ins_addr);
    fast_valid = i_rq_ins_valid && i_rq_ins_hit && !rc_valid && rq_bank_col_n[fast_bank];
  end

  // Column slot: the batch direction's pick, or the fast path in read mode
  always_comb begin
    col_sel = '0;
    if ((mode_r == MODE_RD) && rc_valid) begin
      col_sel.valid = 1'b1;
      col_sel.cmd   = col_ap[rc_bank] ? CMD_RDA : CMD_RD;
      col_sel.phase = rd_fin[rc_bank].phase;
      col_sel.qidx  = 6'(rc_idx);
      col_sel.addr  = bank_addr(rc_bank);
    end else if ((mode_r == MODE_RD) && fast_valid) begin
      col_sel.valid = 1'b1;
      col_sel.cmd   = col_ap[fast_bank] ? CMD_RDA : CMD_RD;
      col_sel.phase = rd_fin[fast_bank].phase;
      col_sel.qidx  = 6'(i_rq_ins_idx);
      col_sel.addr  = bank_addr(fast_bank);
    end else if ((mode_r == MODE_WR) && wc_valid) begin
      col_sel.valid = 1'b1;
      col_sel.cmd   = col_ap[wc_bank] ? CMD_WRA : CMD_WR;
      col_sel.phase = wr_fin[wc_bank].phase;
      col_sel.qidx  = 6'(wc_idx);
      col_sel.addr  = bank_addr(wc_bank);
    end
    // The halt applies after the picks (see the row slot), before the row/column conflict
    if (i_halt) begin
      col_sel = '0;
    end
  end

  // Row against column in the same cycle: never the same bank (same rank for a rank-level
  // command), never the same phase (the row command moves later, else the column command,
  // else one is dropped), and one close broadcast per cycle (a PRE turns the column command's
  // auto-precharge off).
  // DDR5: a command takes the CA phases from its first phase on (two for ACT, MRW and the
  // column commands, one for PREpb, PREab and REFab, d5_row_width); the two slots' phases must
  // not overlap, and a command on phase 3 takes phase 0 of the next cycle, so both slots of
  // the next cycle start on phase 1 or later (spill_r, from the output register's commands).
  // Every move is to a later phase, which the earliest-phase answers allow.
  assign step = gd_r ? PHASE_W'(2) : PHASE_W'(1);

  always_comb begin
    logic               conflict;
    logic               drop_col;
    logic [PHASE_W:0]   row_w;
    logic [PHASE_W:0]   row_p;
    logic [PHASE_W:0]   col_p;
    row_nxt  = row_sel;
    col_nxt  = col_sel;
    drop_col = row_sel_mnt && mnt_urgent;
    conflict = row_sel.valid && col_sel.valid &&
               (gb_rank(CFG, row_gb(row_sel)) == gb_rank(CFG, col_gb(col_sel))) &&
               (is_rank_cmd(row_sel.cmd) || (row_gb(row_sel) == col_gb(col_sel)));
    row_w    = d5_row_width(row_sel.cmd);
    row_p    = {1'b0, row_sel.phase};
    col_p    = {1'b0, col_sel.phase};
    if (IS_D5 && spill_r) begin
      if (row_p == '0) begin
        row_p = (PHASE_W + 1)'(1);
      end
      if (col_p == '0) begin
        col_p = (PHASE_W + 1)'(1);
      end
    end
    if (IS_D5) begin
      row_nxt.phase = row_p[PHASE_W-1:0];
      col_nxt.phase = col_p[PHASE_W-1:0];
    end
    if (conflict) begin
      if (drop_col) begin
        col_nxt.valid = 1'b0;
      end else begin
        row_nxt.valid = 1'b0;
      end
    end else if (IS_D5) begin
      // Windows [row_p, row_p + row_w - 1] and [col_p, col_p + 1] overlap
      if (row_sel.valid && col_sel.valid && (row_p <= col_p + (PHASE_W + 1)'(1)) &&
          (col_p < row_p + row_w)) begin
        if (col_p <= (PHASE_W + 1)'(1)) begin
          row_nxt.phase = PHASE_W'(col_p + (PHASE_W + 1)'(2));
        end else if (row_p + row_w <= (PHASE_W + 1)'(3)) begin
          col_nxt.phase = PHASE_W'(row_p + row_w);
        end else if (drop_col) begin
          col_nxt.valid = 1'b0;
        end else begin
          row_nxt.valid = 1'b0;
        end
      end
    end else if (row_sel.valid && col_sel.valid && (row_sel.phase == col_sel.phase)) begin
      if (row_sel.phase <= PHASE_W'(3) - step) begin
        row_nxt.phase = row_sel.phase + step;
      end else if (col_sel.phase <= PHASE_W'(3) - step) begin
        col_nxt.phase = col_sel.phase + step;
      end else if (drop_col) begin
        col_nxt.valid = 1'b0;
      end else begin
        row_nxt.valid = 1'b0;
      end
    end
    if (row_nxt.valid && (row_nxt.cmd == CMD_PRE) && col_nxt.valid && is_ap_cmd(col_nxt.cmd)) begin
      col_nxt.cmd = is_rd_cmd(col_nxt.cmd) ? CMD_RD : CMD_WR;
    end
    if (!row_nxt.valid) begin
      row_nxt = '0;
    end
    if (!col_nxt.valid) begin
      col_nxt = '0;
    end
    row_nxt_from_q = row_sel_q;
    row_nxt_q_wr   = row_sel_q_wr;
    row_nxt_qidx   = row_sel_qidx;
    rq_issue_nxt   = col_nxt.valid && is_rd_cmd(col_nxt.cmd);
    wq_issue_nxt   = col_nxt.valid && is_wr_cmd(col_nxt.cmd);
    ack_nxt        = row_nxt.valid ? mnt_ack : '0;
  end

  // DDR5: a two-phase command of this pick on phase 3 takes phase 0 of the next cycle
  always_comb begin
    logic row_spill;
    logic col_spill;
    row_spill = row_nxt.valid && (d5_row_width(row_nxt.cmd) == 3'd2) &&
                (row_nxt.phase == PHASE_W'(3));
    col_spill = col_nxt.valid && (col_nxt.phase == PHASE_W'(3));
    spill_nxt = IS_D5 && (row_spill || col_spill);
  end

  // ---------------------------------------------------------------------------------------------
  // Output register; addresses read by entry index from the queues' storage
  // ---------------------------------------------------------------------------------------------
  ard_sched_out #(
    .CFG(CFG)
  ) u_out (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_row_nxt    (row_nxt),
    .i_row_from_q (row_nxt_from_q),
    .i_row_q_wr   (row_nxt_q_wr),
    .i_row_qidx   (row_nxt_qidx),
    .i_col_nxt    (col_nxt),
    .i_rq_addr    (i_rq_addr),
    .i_wq_addr    (i_wq_addr),
    .o_row_reg    (row_r),
    .o_col_reg    (col_r),
    .o_row_cmd    (o_row_cmd),
    .o_col_cmd    (o_col_cmd)
  );

  // ---------------------------------------------------------------------------------------------
  // Admission throttle: bounds the entries that wait in the queues (see ard_sched_adm)
  // ---------------------------------------------------------------------------------------------
  ard_sched_adm #(
    .RD        (RD),
    .WD        (WD),
    .CNT_W     (ADM_CNT_W),
    .COL_CYCLES(CFG.BURST_CYCLES)
  ) u_adm (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_starve_cap (i_sched.starve_cap),
    .i_rq_pending (i_rq_pending),
    .i_wq_pending (i_wq_pending),
    .o_rq_pend_cnt(rq_pend_cnt),
    .o_wq_pend_cnt(wq_pend_cnt),
    .o_hold       (o_admit_hold)
  );

  // ---------------------------------------------------------------------------------------------
  // Refresh windows of the ranks: the wait counters of their entries hold
  // ---------------------------------------------------------------------------------------------
  ard_sched_rfw #(
    .CFG(CFG)
  ) u_rfw (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_rfc          (IS_D5 ? TIM_W'(i_d5_tim.rfc) : i_tim.rfc),
    .i_row_cmd      (row_r),
    .i_drain_urgent (mnt_col_block),
    .o_pause        (o_wait_pause)
  );

  // ---------------------------------------------------------------------------------------------
  // Read/write batching and read credits
  // ---------------------------------------------------------------------------------------------
  // While the admission throttle holds, the write queue cannot fill to its high watermark: it
  // then counts as full when writes are at least half of the waiting entries (wr_full_held).
  // The throttle then also keeps new reads out, so a read batch can only run down the reads
  // already pending, fewer with every command and more often waiting for their rows: such a
  // batch ends without its minimum size (unless a read is starved, which the batch serves).
  assign wr_full_held  = o_admit_hold && (wq_pend_cnt >= rq_pend_cnt);
  assign wr_batch_full = (7'(i_wq_count) >= i_sched.wr_hi_wm) || wr_full_held;
  // An open row without a column access yet and with a pending hit of the batch direction: a
  // batch that ended now would leave the hit to the next batch of its direction, and the
  // other direction's misses could close the row before it (an ACT without a column command
  // costs the bank tRC). A batch ends by its size, the watermarks or the throttle only once no
  // such row is left; tRCD bounds the wait (the ends for a starved entry and for an empty
  // queue do not wait). A row whose ACT is picked in the cycle of the decision, or is in the
  // output register then (the hit tags follow one cycle later), is not seen.
  assign rd_row_fresh  = (fresh & hit_rd) != '0;
  assign wr_row_fresh  = (fresh & hit_wr) != '0;

  always_comb begin
    rd_waiting  = i_rq_pending != '0;
    wr_waiting  = i_wq_pending != '0;
    rd_starving = (i_rq_pending & i_rq_starved) != '0;
    wr_starving = (i_wq_pending & i_wq_starved) != '0;
    mode_nxt    = mode_r;
    // A starved entry of the other direction ends the batch after STARVE_BATCH commands or
    // STARVE_CYC cycles, whichever comes first, also when this direction has starved entries
    // too, so that neither a long minimum batch nor a batch of slow commands holds a starved
    // entry far past the starvation cap.
    other_starving = (mode_r == MODE_RD) ? wr_starving : rd_starving;
    if (mode_r == MODE_RD) begin
      if (wr_waiting && (!rd_waiting ||
          ((batch_cnt_r >= i_sched.rd_min_batch) && wr_batch_full && !rd_row_fresh) ||
          (wr_full_held && !rd_starving && !rd_row_fresh) ||
          (wr_starving && ((batch_cnt_r >= STARVE_BATCH) || (starve_cyc_r >= STARVE_CYC))))) begin
        mode_nxt = MODE_WR;
      end
    end else begin
      // Without a write waiting the scheduler returns to read mode, so that an idle read is not
      // delayed by a mode switch.
      if (!wr_waiting || (rd_waiting &&
          (((batch_cnt_r >= i_sched.wr_min_batch) && (7'(i_wq_count) <= i_sched.wr_lo_wm) &&
            !wr_row_fresh) ||
           (rd_starving && ((batch_cnt_r >= STARVE_BATCH) || (starve_cyc_r >= STARVE_CYC)))))) begin
        mode_nxt = MODE_RD;
      end
    end
    starve_cyc_nxt = '0;
    if ((mode_nxt == mode_r) && other_starving) begin
      starve_cyc_nxt = (starve_cyc_r != '1) ? starve_cyc_r + SCYC_W'(1) : starve_cyc_r;
    end
    batch_cnt_nxt = batch_cnt_r;
    if (mode_nxt != mode_r) begin
      batch_cnt_nxt = '0;
    end else if ((o_rq_issue_valid || o_wq_issue_valid) && (batch_cnt_r != '1)) begin
      batch_cnt_nxt = batch_cnt_r + BCNT_W'(1);
    end
    credit_nxt = credit_r - CRD_W'(rq_issue_nxt) + CRD_W'(i_rd_credit_return);
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r       <= '0;
      mode_r      <= MODE_RD;
      batch_cnt_r <= '0;
      starve_cyc_r <= '0;
      credit_r    <= CRD_W'(RD_RET_CREDITS);
      o_rq_issue_valid      <= 1'b0;
      o_wq_issue_valid      <= 1'b0;
      o_row_open_valid      <= 1'b0;
      o_row_close_valid     <= 1'b0;
      o_row_close_all_valid <= 1'b0;
      o_row_hit_event       <= 1'b0;
      spill_r               <= 1'b0;
    end else begin
      ack_r       <= ack_nxt;
      mode_r      <= mode_nxt;
      batch_cnt_r <= batch_cnt_nxt;
      starve_cyc_r <= starve_cyc_nxt;
      credit_r    <= credit_nxt;
      o_rq_issue_valid      <= rq_issue_nxt;
      o_wq_issue_valid      <= wq_issue_nxt;
      o_row_open_valid      <= row_nxt.valid && (row_nxt.cmd == CMD_ACT);
      o_row_close_valid     <= (row_nxt.valid && (row_nxt.cmd == CMD_PRE)) ||
                               (col_nxt.valid && is_ap_cmd(col_nxt.cmd));
      o_row_close_all_valid <= row_nxt.valid && (row_nxt.cmd == CMD_PREA);
      o_row_hit_event       <= col_hit;
      spill_r               <= spill_nxt;
    end
  end

  // Broadcast payloads (meaningful with their valid bits)
  always_ff @(posedge i_clk) begin
    o_rq_issue_idx       <= RIW'(col_nxt.qidx);
    o_wq_issue_idx       <= WIW'(col_nxt.qidx);
    o_row_open_bank      <= row_gb(row_nxt);
    o_row_close_bank     <= (row_nxt.valid && (row_nxt.cmd == CMD_PRE)) ?
                            row_gb(row_nxt) : col_gb(col_nxt);
    o_row_close_all_rank <= MAX_RANKS'(1) << gb_rank(CFG, row_gb(row_nxt));
  end

  // The opened row is read by index with the ACT (aligned with o_row_cmd)
  assign o_row_open_row = o_row_cmd.row;
  assign o_mnt_ack      = ack_r;

`ifndef SYNTHESIS
  // Row and column command never on the same phase; gear-down keeps even nCK.
  a_phase_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_row_cmd.valid && o_col_cmd.valid) |-> (o_row_cmd.phase != o_col_cmd.phase));
  a_gear_down_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gd_r |-> !(o_row_cmd.valid && o_row_cmd.phase[0]) && !(o_col_cmd.valid && o_col_cmd.phase[0]));
  // Read credits: never more than the pool, no read without a credit.
  a_credit_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CRD_W'(RD_RET_CREDITS));
  a_credit_spend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_issue_nxt |-> (credit_r != '0));
  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_credit_return |-> (credit_r != CRD_W'(RD_RET_CREDITS)) || rq_issue_nxt);
  // Queue updates follow the column command; one close broadcast per cycle.
  a_issue_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rq_issue_valid && o_wq_issue_valid));
  a_issue_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rq_issue_valid || o_wq_issue_valid) == o_col_cmd.valid);
  a_close_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(row_nxt.valid && (row_nxt.cmd == CMD_PRE) && col_nxt.valid && is_ap_cmd(
      col_nxt.cmd
  )));
  // Column commands only to row hits of pending entries.
  a_rd_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rq_issue_nxt |-> (i_rq_pending[col_nxt.qidx[RIW-1:0]] && i_rq_row_hit[col_nxt.qidx[RIW-1:0]]) ||
                     (fast_valid && i_rq_ins_valid && (col_nxt.qidx[RIW-1:0] == i_rq_ins_idx)));
  // The fast path takes an entry that was free (the queue shows it pending in the next cycle).
  a_fast_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rq_issue_nxt && !rc_valid) |=> i_rq_pending[o_rq_issue_idx] && i_rq_row_hit[o_rq_issue_idx]);
  // Column commands only to entries of the named bank (the bank index came with the pick).
  a_col_entry_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rq_issue_nxt && rc_valid) |-> (bidx(
      i_rq_addr[col_nxt.qidx[RIW-1:0]]
  ) == bidx(
      col_nxt.addr
  )));
  a_wcol_entry_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_issue_nxt |-> (bidx(
      i_wq_addr[col_nxt.qidx[WIW-1:0]]
  ) == bidx(
      col_nxt.addr
  )));
  a_wr_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wq_issue_nxt |-> i_wq_pending[col_nxt.qidx[WIW-1:0]] && i_wq_row_hit[col_nxt.qidx[WIW-1:0]]);
  // Maintenance acknowledge: one-hot, only for a requester that asks.
  a_ack_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_mnt_ack));
  a_ack_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ack_nxt != '0) |-> ((ack_nxt & i_mnt_valid) == ack_nxt));
  a_ec_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ec_gnt));
  // DDR5: the CA phases of the row and column command of one cycle do not overlap, and
  // phase 0 is free after a command on phase 3. The DFI command stage's own record of the
  // spill (i_ph0_busy) may only be set where the scheduler's is: it can be clear where the
  // scheduler's is set, when the command integrity monitor blocked the phase-3 command.
  if (IS_D5) begin : g_d5_sva
    logic [PHASE_W:0] row_end;  // first phase after each command's window
    logic [PHASE_W:0] col_end;
    logic             ph0_used;
    logic             spill_d;
    assign row_end  = 3'(o_row_cmd.phase) + d5_row_width(o_row_cmd.cmd);
    assign col_end  = 3'(o_col_cmd.phase) + 3'd2;
    assign ph0_used = (o_row_cmd.valid && (o_row_cmd.phase == '0)) ||
                      (o_col_cmd.valid && (o_col_cmd.phase == '0));
    always_ff @(posedge i_clk) begin
      spill_d <= spill_r;
    end
    a_d5_windows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_row_cmd.valid && o_col_cmd.valid) |->
        (row_end <= 3'(o_col_cmd.phase)) || (col_end <= 3'(o_row_cmd.phase)));
    a_d5_ph0_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) spill_d |-> !ph0_used);
    a_d5_ph0_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ph0_busy |-> spill_d && !ph0_used);
  end else begin : g_d4_sva
    a_ph0_busy_d4 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ph0_busy);
  end
`endif

endmodule
