// sched_env: one configuration of the scheduler unit bench: the read and write queues and the
// scheduler as in ard_ddrc, driven by random line requests to a few rows of every bank (row
// hits and conflicts), random read returns and credits, random REF requests (some urgent),
// random halt windows, and the reference timing engine (random extra blocks): sched_tim_ref
// with the DDR4 rules, or at DDR5 (server-ddr5, one subchannel: 2 ranks x 32 banks, global bank
// index {rank, bg[2:0], ba[1:0]}, bit 31 of every line set as for subchannel 1) sched5_tim_ref
// with the DDR5 rules, the two-cycle command placement and the DFI stage's phase-0 flag.
// Settings per seed: page policy, starvation cap, gear-down, write CRC. A run is three parts,
// each ended by a drain: the random requests; case A, a starved read and a starved write of one
// bank on different rows (each behind a stream of row hits to a third row of the bank); case B,
// every entry of one queue starving together (the queue kept at its admission limit with
// requests to one bank, each on a row of its own), for the read and then the write queue. Both
// cases run at the seed's cap, or at 128 where that is 4,000. Checks, besides those of
// sched_tim_ref and every RTL assertion, in every part:
// - a column command names a queued, not yet issued entry of its own queue, with that entry's
//   address, and its bank's open row is the entry's row;
// - age: a read goes to an entry only when no older read of the same bank and row has been
//   pending for the three cycles before it (the bank's oldest row hit goes first);
// - halt: no queue command in the cycle after a halt cycle;
// - work conserving: while only one direction has entries, no maintenance request and no halt
//   is pending, no entry is starved and (reads) a credit is free, a row hit whose column command
//   was legal (answer and reference) for WC_CYCLES cycles gets a column command in that window,
//   and a miss of a closed bank whose ACT was legal for WC_CYCLES cycles gets a row command;
// - every inserted entry is served by the end of each drain.
// These count in o_errors. The starvation bound counts apart, in o_starve_errors (the bench's
// second verdict): with a cap below 1,000, no entry waits longer than the cap plus
// STARVE_SLACK cycles (the specification's margin, 32) from insertion to its column command,
// less the cycles its rank spends in refresh (REF to REF + tRFC, from the bench's own record
// of the REF commands).
module sched_env
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t        CFG          = CFG_SERVER_RDIMM,
  parameter string       NAME         = "",
  parameter int unsigned N_REQ        = 6000,   // line requests per run
  parameter int unsigned WC_CYCLES    = 8,      // work-conserving window
  parameter int unsigned N_CASE_A     = 4,      // case A: repetitions (bank, rows drawn anew)
  parameter int unsigned N_CASE_B     = 40,     // case B: requests per queue
  parameter int unsigned STARVE_SLACK = 32      // starvation bound beyond the cap
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_start,
  output logic o_done,
  output int   o_errors,        // every check but the starvation bound
  output int   o_starve_errors  // entries over the starvation bound
);

  localparam int unsigned RD = CFG.RDQ_DEPTH;
  localparam int unsigned WD = CFG.WRQ_DEPTH;
  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned NR = CFG.NUM_RANKS;

  csr_cfg_t cfg;
  // Read queue
  logic                          rq_alloc_ok;
  logic [CFG.RQ_IDX_W-1:0]       rq_alloc_idx;
  logic                          rq_ins_valid;
  line_addr_t                    rq_ins_addr;
  logic                          rq_ins_hit;
  logic [RD-1:0]                 rq_valid;
  line_addr_t [RD-1:0]           rq_addr;
  logic [RD-1:0]                 rq_pending;
  logic [RD-1:0]                 rq_retry;
  logic [RD-1:0]                 rq_row_hit;
  logic [RD-1:0]                 rq_open;
  logic [RD-1:0][NB-1:0]         rq_bank_oh;
  logic [RD-1:0][AXI_QOS_W-1:0]  rq_qos;
  logic [RD-1:0][RD-1:0]         rq_older;
  logic [RD-1:0][RD-1:0]         rq_same_older;
  logic [RD-1:0]                 rq_starved;
  logic [CFG.RQ_IDX_W:0]         rq_count;
  logic                          rq_retire_valid;
  logic [CFG.RQ_IDX_W-1:0]       rq_retire_idx;
  logic [AXI_QOS_W-1:0]          ins_qos;
  // Write queue
  logic                          wq_alloc_ok;
  logic [CFG.WQ_IDX_W-1:0]       wq_alloc_idx;
  logic                          wq_ins_valid;
  line_addr_t                    wq_ins_addr;
  logic [WD-1:0]                 wq_valid;
  line_addr_t [WD-1:0]           wq_addr;
  logic [WD-1:0]                 wq_pending;
  logic [WD-1:0]                 wq_row_hit;
  logic [WD-1:0]                 wq_open;
  logic [WD-1:0][NB-1:0]         wq_bank_oh;
  logic [WD-1:0][AXI_QOS_W-1:0]  wq_qos;
  logic [WD-1:0][WD-1:0]         wq_older;
  logic [WD-1:0][WD-1:0]         wq_same_older;
  logic [WD-1:0]                 wq_starved;
  logic [CFG.WQ_IDX_W:0]         wq_count;
  // Scheduler
  phase_ok_t [NB-1:0]                    act_ok;
  phase_ok_t [NB-1:0]                    pre_ok;
  phase_ok_t [NB-1:0]                    rd_ok;
  phase_ok_t [NB-1:0]                    wr_ok;
  phase_ok_t [NR-1:0][NUM_RANK_CMDS-1:0] rank_ok;
  logic [NUM_MNT-1:0]            mnt_valid;
  row_cmd_t [NUM_MNT-1:0]        mnt_cmd;
  logic [NUM_MNT-1:0]            mnt_urgent;
  logic [NUM_MNT-1:0]            mnt_ack;
  logic                          halt;
  logic                          credit_ret;
  row_cmd_t                      row_cmd;
  col_cmd_t                      col_cmd;
  logic                          rq_issue_valid;
  logic [CFG.RQ_IDX_W-1:0]       rq_issue_idx;
  logic                          wq_issue_valid;
  logic [CFG.WQ_IDX_W-1:0]       wq_issue_idx;
  logic                          row_open_valid;
  logic [GBANK_W-1:0]            row_open_bank;
  logic [ROW_W-1:0]              row_open_row;
  logic                          row_close_valid;
  logic [GBANK_W-1:0]            row_close_bank;
  logic                          row_close_all_valid;
  logic [MAX_RANKS-1:0]          row_close_all_rank;
  logic                          row_hit_event;
  logic                          admit_hold;
  logic [NR-1:0]                 wait_pause;
  logic                          ph0_busy;
  // Reference
  logic [NB-1:0]                 ref_open;
  logic [NB-1:0][ROW_W-1:0]      ref_row;
  int                            ref_errors;

  // ---------------------------------------------------------------------------------------------
  // Settings of the run
  // ---------------------------------------------------------------------------------------------
  initial begin
    int unsigned pick;
    int unsigned seed;
    cfg = csr_cfg_default(CFG);
    pick = $urandom_range(2);
    cfg.sched.page_policy = (pick == 0) ? PAGE_OPEN : ((pick == 1) ? PAGE_CLOSED : PAGE_ADAPTIVE);
    // The cap follows the seed (+SEED), so that every list of three consecutive seeds has each
    // of the three caps, in another order for a configuration of one rank (automotive-x8).
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    pick = (seed + ((CFG.NUM_RANKS == 1) ? 1 : 0)) % 3;
    cfg.sched.starve_cap = (pick == 0) ? 12'd48 : ((pick == 1) ? 12'd128 : 12'd4000);
    // The early-preparation age stays below the cap: its reset value with the caps of 128 and
    // 4,000, three quarters of the cap (as the reset values' ratio) with the cap of 48.
    if (cfg.sched.starve_cap == 12'd48) cfg.sched.starve_prep = 12'd36;
    cfg.dfi.gear_down_en = ($urandom_range(3) == 0);
    cfg.dfi.wr_crc_en = ($urandom_range(1) == 0);
    cfg.tim.rfc = 16'd120;  // short refreshes, so that many fall inside a run
    if (CFG.PROTO == PROTO_DDR5) begin
      cfg.d5_tim.rfc = 16'd120;
    end
    $display("%s: page policy %0d, starve_cap %0d, starve_prep %0d, gear-down %0d, write CRC %0d",
             NAME, cfg.sched.page_policy, cfg.sched.starve_cap, cfg.sched.starve_prep,
             cfg.dfi.gear_down_en, cfg.dfi.wr_crc_en);
  end

  // ---------------------------------------------------------------------------------------------
  // Design under test: queues and scheduler, connected as in ard_ddrc
  // ---------------------------------------------------------------------------------------------
  ard_rdq #(
    .CFG(CFG)
  ) u_rdq (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_sched               (cfg.sched),
    .o_alloc_ok            (rq_alloc_ok),
    .o_alloc_idx           (rq_alloc_idx),
    .i_ins_valid           (rq_ins_valid),
    .i_ins_addr            (rq_ins_addr),
    .i_ins_addr_par        ('0),
    .i_ins_port            ('0),
    .i_ins_slot            ('0),
    .i_ins_qos             (ins_qos),
    .o_ins_hit             (rq_ins_hit),
    .o_mnt_rmw_ok          (),
    .o_mnt_scrub_ok        (),
    .i_mnt_ins_valid       (1'b0),
    .i_mnt_ins_kind        (RD_KIND_RMW),
    .i_mnt_ins_addr        ('0),
    .i_mnt_ins_addr_par    ('0),
    .i_mnt_ins_wq_idx      ('0),
    .o_valid               (rq_valid),
    .o_addr                (rq_addr),
    .o_pending             (rq_pending),
    .o_retry               (rq_retry),
    .o_row_hit             (rq_row_hit),
    .o_open                (rq_open),
    .o_bank_oh             (rq_bank_oh),
    .o_qos                 (rq_qos),
    .o_older               (rq_older),
    .o_same_older          (rq_same_older),
    .o_starved             (rq_starved),
    .o_count               (rq_count),
    .i_issue_valid         (rq_issue_valid),
    .i_issue_idx           (rq_issue_idx),
    .i_row_open_valid      (row_open_valid),
    .i_row_open_bank       (row_open_bank),
    .i_row_open_row        (row_open_row),
    .i_row_close_valid     (row_close_valid),
    .i_row_close_bank      (row_close_bank),
    .i_row_close_all_valid (row_close_all_valid),
    .i_row_close_all_rank  (row_close_all_rank),
    .i_lookup_idx          ('0),
    .o_lookup_kind         (),
    .o_lookup_port         (),
    .o_lookup_slot         (),
    .o_lookup_wq_idx       (),
    .o_lookup_addr_par     (),
    .i_retire_valid        (rq_retire_valid),
    .i_retire_idx          (rq_retire_idx),
    .i_retry_valid         (1'b0),
    .i_retry_idx           ('0),
    .i_wait_pause          (wait_pause)
  );

  ard_wrq #(
    .CFG(CFG)
  ) u_wrq (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_sched               (cfg.sched),
    .o_alloc_ok            (wq_alloc_ok),
    .o_alloc_idx           (wq_alloc_idx),
    .i_ins_valid           (wq_ins_valid),
    .i_ins_addr            (wq_ins_addr),
    .i_ins_addr_par        ('0),
    .i_ins_port            ('0),
    .i_ins_qos             (ins_qos),
    .i_ins_whole           (1'b1),
    .i_ins_rd_wait         ('0),
    .i_ins_wr_wait         ('0),
    .i_ins_supersede_valid (1'b0),
    .i_ins_supersede_idx   ('0),
    .i_merge_valid         (1'b0),
    .i_merge_idx           ('0),
    .i_hold                ('0),
    .i_fwd_pending         ('0),
    .i_whole_set_valid     (1'b0),
    .i_whole_set_idx       ('0),
    .i_rmw_done_valid      (1'b0),
    .i_rmw_done_idx        ('0),
    .o_valid               (wq_valid),
    .o_addr                (wq_addr),
    .o_issued              (),
    .o_youngest            (),
    .o_whole               (),
    .o_pending             (wq_pending),
    .o_row_hit             (wq_row_hit),
    .o_open                (wq_open),
    .o_bank_oh             (wq_bank_oh),
    .o_qos                 (wq_qos),
    .o_older               (wq_older),
    .o_same_older          (wq_same_older),
    .o_starved             (wq_starved),
    .o_count               (wq_count),
    .i_issue_valid         (wq_issue_valid),
    .i_issue_idx           (wq_issue_idx),
    .i_row_open_valid      (row_open_valid),
    .i_row_open_bank       (row_open_bank),
    .i_row_open_row        (row_open_row),
    .i_row_close_valid     (row_close_valid),
    .i_row_close_bank      (row_close_bank),
    .i_row_close_all_valid (row_close_all_valid),
    .i_row_close_all_rank  (row_close_all_rank),
    .o_rmw_valid           (),
    .i_rmw_ready           (1'b0),
    .o_rmw_idx             (),
    .o_rmw_addr            (),
    .o_rmw_addr_par        (),
    .i_rd_retire_valid     (rq_retire_valid),
    .i_rd_retire_idx       (rq_retire_idx),
    .o_retire_valid        (),
    .o_retire_idx          (),
    .i_repend_valid        (1'b0),
    .i_repend_idx          ('0),
    .i_retire_hold         (1'b0),
    .i_wait_pause          (wait_pause)
  );

  ard_sched #(
    .CFG(CFG)
  ) u_sched (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_sched               (cfg.sched),
    .i_tim                 (cfg.tim),
    .i_dfi                 (cfg.dfi),
    .i_rq_pending          (rq_pending),
    .i_rq_retry            (rq_retry),
    .i_rq_row_hit          (rq_row_hit),
    .i_rq_open             (rq_open),
    .i_rq_bank_oh          (rq_bank_oh),
    .i_rq_addr             (rq_addr),
    .i_rq_qos              (rq_qos),
    .i_rq_older            (rq_older),
    .i_rq_same_older       (rq_same_older),
    .i_rq_starved          (rq_starved),
    .i_rq_count            (rq_count),
    .i_rq_ins_valid        (rq_ins_valid),
    .i_rq_ins_idx          (rq_alloc_idx),
    .i_rq_ins_addr         (rq_ins_addr),
    .i_rq_ins_hit          (rq_ins_hit),
    .i_wq_pending          (wq_pending),
    .i_wq_row_hit          (wq_row_hit),
    .i_wq_open             (wq_open),
    .i_wq_bank_oh          (wq_bank_oh),
    .i_wq_addr             (wq_addr),
    .i_wq_qos              (wq_qos),
    .i_wq_older            (wq_older),
    .i_wq_same_older       (wq_same_older),
    .i_wq_starved          (wq_starved),
    .i_wq_count            (wq_count),
    .i_act_ok              (act_ok),
    .i_pre_ok              (pre_ok),
    .i_rd_ok               (rd_ok),
    .i_wr_ok               (wr_ok),
    .i_rank_ok             (rank_ok),
    .i_mnt_valid           (mnt_valid),
    .i_mnt_cmd             (mnt_cmd),
    .i_mnt_urgent          (mnt_urgent),
    .i_mnt_en              ('1),
    .o_mnt_ack             (mnt_ack),
    .i_halt                (halt),
    .i_rank_block          ('0),
    .i_rd_credit_return    (credit_ret),
    .i_ph0_busy            (ph0_busy),
    .i_d5_tim              (cfg.d5_tim),
    .o_row_cmd             (row_cmd),
    .o_col_cmd             (col_cmd),
    .o_rq_issue_valid      (rq_issue_valid),
    .o_rq_issue_idx        (rq_issue_idx),
    .o_wq_issue_valid      (wq_issue_valid),
    .o_wq_issue_idx        (wq_issue_idx),
    .o_row_open_valid      (row_open_valid),
    .o_row_open_bank       (row_open_bank),
    .o_row_open_row        (row_open_row),
    .o_row_close_valid     (row_close_valid),
    .o_row_close_bank      (row_close_bank),
    .o_row_close_all_valid (row_close_all_valid),
    .o_row_close_all_rank  (row_close_all_rank),
    .o_row_hit_event       (row_hit_event),
    .o_admit_hold          (admit_hold),
    .o_wait_pause          (wait_pause)
  );

  if (CFG.PROTO == PROTO_DDR5) begin : g_ref_d5
    sched5_tim_ref #(
      .CFG (CFG),
      .NAME(NAME)
    ) u_ref (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tim      (cfg.d5_tim),
      .i_row_cmd  (row_cmd),
      .i_col_cmd  (col_cmd),
      .o_act_ok   (act_ok),
      .o_pre_ok   (pre_ok),
      .o_rd_ok    (rd_ok),
      .o_wr_ok    (wr_ok),
      .o_rank_ok  (rank_ok),
      .o_ph0_busy (ph0_busy),
      .o_open     (ref_open),
      .o_row      (ref_row),
      .o_errors   (ref_errors)
    );
  end else begin : g_ref_d4
    assign ph0_busy = 1'b0;
    sched_tim_ref #(
      .CFG (CFG),
      .NAME(NAME)
    ) u_ref (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_tim     (cfg.tim),
      .i_dfi     (cfg.dfi),
      .i_row_cmd (row_cmd),
      .i_col_cmd (col_cmd),
      .o_act_ok  (act_ok),
      .o_pre_ok  (pre_ok),
      .o_rd_ok   (rd_ok),
      .o_wr_ok   (wr_ok),
      .o_rank_ok (rank_ok),
      .o_open    (ref_open),
      .o_row     (ref_row),
      .o_errors  (ref_errors)
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Entry model and stimulus
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit         valid;     // inserted, column command not yet seen
    line_addr_t addr;
    longint     t_ins;
    longint     ref_excl;  // cycles of its rank in refresh since the insertion
    longint     halt_cyc;  // halt cycles since the insertion (counted in the wait; reported)
    int         part;      // part of the run that inserted it (part_e)
    int         role;      // case A: ROLE_X (the read), ROLE_Y (the write), else ROLE_NONE
  } ent_t;

  // Parts of the run, in order; each ends with a drain.
  typedef enum int {
    PART_RAND,
    PART_A,
    PART_B_RD,
    PART_B_WR,
    NUM_PARTS
  } part_e;
  localparam int ROLE_NONE = 0;
  localparam int ROLE_X = 1;
  localparam int ROLE_Y = 2;
  function automatic string part_name(input int p);
    case (p)
      PART_RAND: return "random";
      PART_A:    return "case A";
      PART_B_RD: return "case B (reads)";
      default:   return "case B (writes)";
    endcase
  endfunction

  // Case A: rows of the bank under test; X and Y enter A_T0 cycles into a repetition, the
  // stream of hits to A_ROW_HIT runs until the cap plus A_TAIL cycles after that.
  localparam int unsigned A_T0 = 16;
  localparam int unsigned A_TAIL = 96;

  ent_t        rq_m[RD];
  ent_t        wq_m[WD];
  longint      cyc;
  int          errors;
  int unsigned n_sent;
  int unsigned n_served;
  longint      max_wait;
  longint      ret_due[$];       // read returns: cycle
  int unsigned ret_idx[$];
  int unsigned rd_out;           // reads issued, credit not yet returned
  longint      ref_end[NR];      // end of the rank's refresh window (reference)
  int unsigned mnt_rank;
  int          halt_left;
  bit          halt_d;
  int unsigned wc_col_cnt;
  int unsigned wc_act_cnt;
  // Parts and their figures
  part_e       part;
  bit          part_ins;         // the part's inserts are on (off in its drain)
  longint      part_max[NUM_PARTS];
  int unsigned part_n[NUM_PARTS];
  int unsigned part_capped[NUM_PARTS];  // entries that waited the cap or longer
  int unsigned part_viol[NUM_PARTS];    // entries that waited longer than the bound
  // Case A: bank, rows, time in the repetition, X and Y sent, their waits
  int unsigned a_bank;
  int unsigned a_row_hit;
  int unsigned a_row_x;
  int unsigned a_row_y;
  int unsigned a_y_dly;
  longint      a_t;
  bit          a_x_sent;
  bit          a_y_sent;
  longint      a_wait_x;
  longint      a_wait_y;
  // Case B: bank, row of the last insert, inserts of the part
  int unsigned b_bank;
  int unsigned b_row;             // row of the next insert
  int unsigned b_sent;
  // Rows of the last three cycles' pending reads for the age check
  logic [RD-1:0] rq_pend_d1;
  logic [RD-1:0] rq_pend_d2;
  logic [RD-1:0] rq_pend_d3;

  int starve_errors;  // entries over the starvation bound (part_viol summed)

  function automatic void err(input string msg);
    errors++;
    if (errors <= 20) $display("%s ERROR cycle %0d: %s", NAME, cyc, msg);
  endfunction

  // A wait over the starvation bound: each part prints its first three.
  function automatic void starve_err(input int p, input string msg);
    starve_errors++;
    part_viol[p]++;
    if (part_viol[p] <= 3) $display("%s STARVE cycle %0d: %s", NAME, cyc, msg);
  endfunction

  // DDR5: the controller line address of a subchannel-1 line, [31] = 1, [30:25] the global bank
  // index, row R16..R0 in [23:7] (the DDR5 page, "Controller line address and commands")
  function automatic line_addr_t rand_addr();
    line_addr_t a;
    a = '0;
    if (CFG.PROTO == PROTO_DDR5) begin
      logic [GBANK_W-1:0] b;
      b                    = GBANK_W'($urandom_range(NB - 1));
      {a.rank, a.bg, a.ba} = b;
      a.rsvd               = 1'b1;
    end else begin
      a.rank = RANK_W'($urandom_range(NR - 1));
      a.bg   = BG_W'($urandom_range(NUM_BG - 1));
      a.ba   = BA_W'($urandom_range(NUM_BA - 1));
    end
    a.row = ROW_W'($urandom_range(3));   // four rows per bank: hits and conflicts
    a.col = 7'($urandom_range(127));
    return a;
  endfunction

  // A line of global bank b, row and column (DDR5: bit 31 set as in rand_addr)
  function automatic line_addr_t make_addr(input int unsigned b, input int unsigned row,
                                           input int unsigned col);
    line_addr_t a;
    a                    = '0;
    {a.rank, a.bg, a.ba} = GBANK_W'(b);
    a.rsvd               = (CFG.PROTO == PROTO_DDR5);
    a.row                = ROW_W'(row);
    a.col                = 7'(col);
    return a;
  endfunction

  // A random bank other than b
  function automatic int unsigned other_bank(input int unsigned b);
    return (b + 1 + $urandom_range(NB - 2)) % NB;
  endfunction

  // The model of an entry inserted in this cycle; in case A, the line of the bank under test and
  // row `row` is X (reads) or Y (writes), named by `role`.
  function automatic ent_t new_ent(input line_addr_t a, input int role, input int unsigned row);
    ent_t e;
    e.valid    = 1'b1;
    e.addr     = a;
    e.t_ins    = cyc;
    e.ref_excl = 0;
    e.halt_cyc = 0;
    e.part     = int'(part);
    e.role     = ROLE_NONE;
    if ((part == PART_A) && (gb(a) == a_bank) && (a.row == ROW_W'(row))) e.role = role;
    return e;
  endfunction

  // Global bank index of a line and its rank (DDR5: 32 banks per rank)
  function automatic int unsigned gb(input line_addr_t a);
    return int'({a.rank, a.bg, a.ba});
  endfunction

  function automatic int unsigned rank_of(input line_addr_t a);
    return gb(a) / ((CFG.PROTO == PROTO_DDR5) ? 32 : 16);
  endfunction

  // Case A, one cycle of a repetition: a stream of read row hits to (a_bank, a_row_hit) keeps
  // that row open and the scheduler in read mode (reads always wait); reads and a few writes
  // to other banks add load; X, a read miss to a_row_x, and Y, a write miss to a_row_y, both of
  // the same bank and of the lowest QoS, enter A_T0 cycles (Y up to 8 more) into the
  // repetition. X waits behind the hits, Y behind the read batches, until both are starved.
  function automatic void stim_case_a();
    int unsigned cap;
    cap = int'(cfg.sched.starve_cap);
    if (rq_alloc_ok) begin
      if (!a_x_sent && (a_t >= A_T0)) begin
        rq_ins_valid = 1'b1;
        rq_ins_addr  = make_addr(a_bank, a_row_x, $urandom_range(127));
        ins_qos      = '0;
        a_x_sent     = 1'b1;
      end else if ((a_t < A_T0 + cap + A_TAIL) && ($urandom_range(99) < 70)) begin
        rq_ins_valid = 1'b1;
        rq_ins_addr  = make_addr(a_bank, a_row_hit, $urandom_range(127));
      end else if ((a_t < A_T0 + cap + A_TAIL) && ($urandom_range(99) < 20)) begin
        rq_ins_valid = 1'b1;
        rq_ins_addr  = make_addr(other_bank(a_bank), $urandom_range(3), $urandom_range(127));
      end
    end
    if (wq_alloc_ok) begin
      if (!a_y_sent && (a_t >= A_T0 + a_y_dly)) begin
        wq_ins_valid = 1'b1;
        wq_ins_addr  = make_addr(a_bank, a_row_y, $urandom_range(127));
        ins_qos      = '0;
        a_y_sent     = 1'b1;
      end else if ((a_t < A_T0 + cap + A_TAIL) && ($urandom_range(99) < 6)) begin
        wq_ins_valid = 1'b1;
        wq_ins_addr  = make_addr(other_bank(a_bank), $urandom_range(3), $urandom_range(127));
      end
    end
  endfunction

  // Case B, one cycle: the queue under test gets a request whenever it and the admission
  // throttle take one, every request to b_bank on a row of its own (b_row counts up), so that
  // every entry is a row miss behind all the others and the queue stays at its limit.
  function automatic void stim_case_b();
    if (b_sent >= N_CASE_B) return;
    if ((part == PART_B_RD) && rq_alloc_ok) begin
      rq_ins_valid = 1'b1;
      rq_ins_addr  = make_addr(b_bank, b_row, $urandom_range(127));
      b_row++;
      b_sent++;
    end
    if ((part == PART_B_WR) && wq_alloc_ok) begin
      wq_ins_valid = 1'b1;
      wq_ins_addr  = make_addr(b_bank, b_row, $urandom_range(127));
      b_row++;
      b_sent++;
    end
  endfunction

  // Inserts, read returns, maintenance and halt, driven on the falling edge
  always @(negedge i_clk) begin
    rq_ins_valid    = 1'b0;
    wq_ins_valid    = 1'b0;
    rq_retire_valid = 1'b0;
    credit_ret      = 1'b0;
    if (i_rst_n && i_start) begin
      ins_qos = AXI_QOS_W'($urandom_range(15));
      if (part_ins && !admit_hold && !((part == PART_RAND) && (n_sent >= N_REQ))) begin
        case (part)
          PART_RAND: begin
            if (rq_alloc_ok && ($urandom_range(99) < 30)) begin
              rq_ins_valid = 1'b1;
              rq_ins_addr  = rand_addr();
            end
            if (wq_alloc_ok && ($urandom_range(99) < 20)) begin
              wq_ins_valid = 1'b1;
              wq_ins_addr  = rand_addr();
            end
          end
          PART_A:  stim_case_a();
          default: stim_case_b();
        endcase
        n_sent += int'(rq_ins_valid) + int'(wq_ins_valid);
      end
      if (part == PART_A) a_t++;
      if ((ret_due.size() != 0) && (ret_due[0] <= cyc)) begin
        rq_retire_valid = 1'b1;
        rq_retire_idx   = CFG.RQ_IDX_W'(ret_idx[0]);
        credit_ret      = 1'b1;
        void'(ret_due.pop_front());
        void'(ret_idx.pop_front());
      end
      // REF requests now and then, one at a time, some urgent
      if (!mnt_valid[MNT_REFRESH] && ($urandom_range(399) == 0)) begin
        mnt_rank = $urandom_range(NR - 1);
        mnt_valid[MNT_REFRESH]      = 1'b1;
        mnt_cmd[MNT_REFRESH]        = '0;
        mnt_cmd[MNT_REFRESH].valid  = 1'b1;
        mnt_cmd[MNT_REFRESH].cmd    = CMD_REF;
        if (CFG.PROTO == PROTO_DDR5) begin
          // A rank command names bank 0 of its rank
          {mnt_cmd[MNT_REFRESH].rank, mnt_cmd[MNT_REFRESH].bg, mnt_cmd[MNT_REFRESH].ba} =
              GBANK_W'(mnt_rank * 32);
        end else begin
          mnt_cmd[MNT_REFRESH].rank = RANK_W'(mnt_rank);
        end
        mnt_urgent[MNT_REFRESH] = ($urandom_range(3) == 0);
      end
      // Halt windows
      if (halt_left > 0) begin
        halt_left--;
      end else if ($urandom_range(999) == 0) begin
        halt_left = $urandom_range(20, 3);
      end
      halt = (halt_left > 0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Checks on the committed commands (sampled at the rising edge)
  // ---------------------------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cyc <= 0;
      errors     = 0;
      starve_errors = 0;
      n_served   = 0;
      max_wait   = 0;
      rd_out     = 0;
      halt_left  = 0;
      halt       = 1'b0;
      halt_d     = 1'b0;
      wc_col_cnt = 0;
      wc_act_cnt = 0;
      mnt_valid  = '0;
      mnt_cmd    = '0;
      mnt_urgent = '0;
      for (int i = 0; i < RD; i++) rq_m[i].valid = 1'b0;
      for (int i = 0; i < WD; i++) wq_m[i].valid = 1'b0;
      for (int r = 0; r < NR; r++) ref_end[r] = -1;
      rq_pend_d1 <= '0;
      rq_pend_d2 <= '0;
      rq_pend_d3 <= '0;
    end else begin
      cyc <= cyc + 1;
      // Maintenance acknowledge
      if (mnt_ack[MNT_REFRESH]) mnt_valid[MNT_REFRESH] = 1'b0;
      // Refresh windows of the reference: REF to REF + tRFC
      if (row_cmd.valid && (row_cmd.cmd == CMD_REF)) begin
        line_addr_t ra;
        ra = '0;
        {ra.rank, ra.bg, ra.ba} = {row_cmd.rank, row_cmd.bg, row_cmd.ba};
        ref_end[rank_of(ra)] = cyc + (longint'((CFG.PROTO == PROTO_DDR5) ? cfg.d5_tim.rfc :
                                                                         cfg.tim.rfc) + 3) / 4;
      end
      for (int i = 0; i < RD; i++) begin
        if (rq_m[i].valid && (ref_end[rank_of(rq_m[i].addr)] > cyc)) rq_m[i].ref_excl++;
        if (rq_m[i].valid && halt) rq_m[i].halt_cyc++;
      end
      for (int i = 0; i < WD; i++) begin
        if (wq_m[i].valid && (ref_end[rank_of(wq_m[i].addr)] > cyc)) wq_m[i].ref_excl++;
        if (wq_m[i].valid && halt) wq_m[i].halt_cyc++;
      end
      // Halt: no queue command in the cycle after a halt cycle
      if (halt_d && (col_cmd.valid || (row_cmd.valid && ((row_cmd.cmd == CMD_ACT) ||
                                                         (row_cmd.cmd == CMD_PRE))))) begin
        err("queue command after a halt cycle");
      end
      halt_d = halt;
      // Column commands: a queued entry of the right queue with its own address
      if (col_cmd.valid) begin
        bit     wr;
        int     q;
        longint w;
        ent_t   e;
        string  msg;
        wr = (col_cmd.cmd == CMD_WR) || (col_cmd.cmd == CMD_WRA);
        q  = int'(col_cmd.qidx);
        if (wr ? !wq_m[q].valid : !rq_m[q].valid) begin
          err($sformatf("%s to entry %0d that is not queued", wr ? "WR" : "RD", q));
        end else begin
          line_addr_t a;
          a = wr ? wq_m[q].addr : rq_m[q].addr;
          if (col_cmd.addr != a) begin
            err($sformatf("column command address %0h, entry %0d holds %0h", col_cmd.addr, q, a));
          end
          e = wr ? wq_m[q] : rq_m[q];
          w = cyc - e.t_ins - e.ref_excl;
          if (w > max_wait) max_wait = w;
          if (w > part_max[e.part]) part_max[e.part] = w;
          part_n[e.part]++;
          if (w >= longint'(cfg.sched.starve_cap)) part_capped[e.part]++;
          if (e.role == ROLE_X) a_wait_x = w;
          if (e.role == ROLE_Y) a_wait_y = w;
          if ((cfg.sched.starve_cap < 1000) &&
              (w > longint'(cfg.sched.starve_cap) + longint'(STARVE_SLACK))) begin
            msg = $sformatf("%s: %s entry %0d (bank %0d row %0h) waited %0d cycles",
                            part_name(e.part), wr ? "write" : "read", q, gb(a), a.row, w);
            msg = {msg, $sformatf(" (cap %0d, bound %0d; ", cfg.sched.starve_cap,
                                  cfg.sched.starve_cap + STARVE_SLACK)};
            msg = {msg, $sformatf("%0d halt cycles inside the wait, %0d refresh cycles excluded)",
                                  e.halt_cyc, e.ref_excl)};
            starve_err(e.part, msg);
          end
          // Age: no older read of the same bank and row pending for the last three cycles
          if (!wr) begin
            for (int j = 0; j < RD; j++) begin
              if ((j != q) && rq_m[j].valid && (rq_m[j].addr.row == a.row) && (gb(
                      rq_m[j].addr
                  ) == gb(
                      a
                  )) && (rq_m[j].t_ins < rq_m[q].t_ins) && rq_pend_d1[j] && rq_pend_d2[j] &&
                      rq_pend_d3[j]) begin
                err($sformatf("RD to entry %0d before the older entry %0d of its bank and row", q, j
                    ));
              end
            end
          end
          if (wr) wq_m[q].valid = 1'b0;
          else begin
            rq_m[q].valid = 1'b0;
            rd_out++;
            ret_due.push_back(cyc + longint'($urandom_range(30, 8)));
            ret_idx.push_back(q);
          end
          n_served++;
        end
      end
      if (credit_ret) rd_out--;
      // Inserts of this cycle (the queues take them at this edge)
      if (rq_ins_valid) begin
        rq_m[rq_alloc_idx] = new_ent(rq_ins_addr, ROLE_X, a_row_x);
      end
      if (wq_ins_valid) begin
        wq_m[wq_alloc_idx] = new_ent(wq_ins_addr, ROLE_Y, a_row_y);
      end
      rq_pend_d3 <= rq_pend_d2;
      rq_pend_d2 <= rq_pend_d1;
      rq_pend_d1 <= rq_pending;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Work conserving
  // ---------------------------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (i_rst_n && i_start) begin
      bit only_rd;
      bit only_wr;
      bit quiet;
      bit col_ready;
      bit act_ready;
      only_rd = (rq_pending != '0) && (wq_valid == '0);
      only_wr = (wq_pending != '0) && (rq_valid == '0);
      quiet = (mnt_valid == '0) && !halt && !halt_d && ((rq_starved | wq_starved) == '0) &&
              (only_rd ? (rd_out < RD_RET_CREDITS) : only_wr);
      col_ready = 1'b0;
      act_ready = 1'b0;
      if (quiet) begin
        for (int i = 0; i < RD; i++) begin
          if (only_rd && rq_m[i].valid && rq_pending[i]) begin
            int unsigned b;
            b = gb(rq_m[i].addr);
            if (ref_open[b] && (ref_row[b] == rq_m[i].addr.row) && !rd_ok[b].blocked &&
                (rd_ok[b].phase == 2'd0))
              col_ready = 1'b1;
            if (!ref_open[b] && !act_ok[b].blocked && (act_ok[b].phase == 2'd0)) act_ready = 1'b1;
          end
        end
        for (int i = 0; i < WD; i++) begin
          if (only_wr && wq_m[i].valid && wq_pending[i]) begin
            int unsigned b;
            b = gb(wq_m[i].addr);
            if (ref_open[b] && (ref_row[b] == wq_m[i].addr.row) && !wr_ok[b].blocked &&
                (wr_ok[b].phase == 2'd0))
              col_ready = 1'b1;
            if (!ref_open[b] && !act_ok[b].blocked && (act_ok[b].phase == 2'd0)) act_ready = 1'b1;
          end
        end
      end
      // The answers seen here are for two cycles ahead: a command is expected within the
      // window, which covers the pipeline's latency.
      wc_col_cnt = (col_ready && !col_cmd.valid) ? wc_col_cnt + 1 : 0;
      wc_act_cnt = (act_ready && !row_cmd.valid) ? wc_act_cnt + 1 : 0;
      if (wc_col_cnt > WC_CYCLES) begin
        err($sformatf("no column command for %0d cycles while a row hit was legal", wc_col_cnt));
        wc_col_cnt = 0;
      end
      if (wc_act_cnt > WC_CYCLES) begin
        err($sformatf("no row command for %0d cycles while an ACT was legal", wc_act_cnt));
        wc_act_cnt = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Run: the random requests, case A, case B (reads, writes), each followed by a drain until
  // every entry is served
  // ---------------------------------------------------------------------------------------------
  task automatic drain(input string what);
    part_ins = 1'b0;
    fork
      wait (n_served == n_sent);
      begin
        repeat (20000) @(posedge i_clk);
        err($sformatf("drain after %s: %0d of %0d requests served", what, n_served, n_sent));
      end
    join_any
    disable fork;
    repeat (20) @(posedge i_clk);
  endtask

  task automatic print_part(input part_e p);
    $display("%s: %s: %0d entries, largest wait %0d cycles, %0d at the cap (%0d) or longer, %s",
             NAME, part_name(p), part_n[p], part_max[p], part_capped[p], cfg.sched.starve_cap,
             $sformatf("%0d over the bound (%0d)", part_viol[p],
                       cfg.sched.starve_cap + STARVE_SLACK));
  endtask

  initial begin
    int unsigned r;
    o_done   = 1'b0;
    n_sent   = 0;
    part     = PART_RAND;
    part_ins = 1'b0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_max[p]    = 0;
      part_n[p]      = 0;
      part_capped[p] = 0;
      part_viol[p]   = 0;
    end
    wait (i_start);
    part_ins = 1'b1;
    wait (n_sent >= N_REQ);
    drain(part_name(PART_RAND));
    print_part(PART_RAND);
    // The directed cases run at the seed's cap, or at 128 where the seed has no bound (4,000).
    if (cfg.sched.starve_cap >= 1000) begin
      cfg.sched.starve_cap  = 12'd128;
      cfg.sched.starve_prep = csr_cfg_default(CFG).sched.starve_prep;
    end
    part = PART_A;
    for (r = 0; r < N_CASE_A; r++) begin
      a_bank    = $urandom_range(NB - 1);
      a_row_hit = $urandom_range(3);
      a_row_x   = (a_row_hit + 1 + $urandom_range(2)) % 4;
      a_row_y   = (a_row_x + 1) % 4;
      if (a_row_y == a_row_hit) a_row_y = (a_row_y + 1) % 4;
      a_y_dly   = $urandom_range(8);
      a_t       = 0;
      a_x_sent  = 1'b0;
      a_y_sent  = 1'b0;
      a_wait_x  = -1;
      a_wait_y  = -1;
      part_ins  = 1'b1;
      wait (a_x_sent && a_y_sent && (a_t >= A_T0 + longint'(cfg.sched.starve_cap) + A_TAIL));
      drain($sformatf("case A repetition %0d", r));
      $display("%s: case A repetition %0d: bank %0d, hits to row %0d; %s %0d cycles, %s %0d cycles",
               NAME, r, a_bank, a_row_hit, $sformatf("read to row %0d waited", a_row_x), a_wait_x,
               $sformatf("write to row %0d waited", a_row_y), a_wait_y);
      if ((a_wait_x < 0) || (a_wait_y < 0)) begin
        err($sformatf("case A repetition %0d: the read or the write not served", r));
      end
    end
    print_part(PART_A);
    for (int p = PART_B_RD; p <= PART_B_WR; p++) begin
      part     = part_e'(p);
      b_bank   = $urandom_range(NB - 1);
      b_row    = 16 + $urandom_range(1000);
      b_sent   = 0;
      part_ins = 1'b1;
      wait (b_sent >= N_CASE_B);
      drain(part_name(p));
      print_part(part_e'(p));
      if (part_n[p] != N_CASE_B) begin
        err($sformatf("%s: %0d of %0d entries served", part_name(p), part_n[p], N_CASE_B));
      end
    end
    $display("%s: %0d requests served, largest wait %0d cycles, %0d cycles", NAME, n_served,
             max_wait, cyc);
    o_done = 1'b1;
  end

  assign o_errors = errors + ref_errors;
  assign o_starve_errors = starve_errors;

endmodule
