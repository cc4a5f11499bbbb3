// arb_env: one instance of ard_arb with behavioral models of its neighbours and an ordering
// checker, written from the architecture page ("Request flow and ordering", "Arbiter and CAM",
// "Queues") and the arbiter's unit page.
// Models: port requesters (random reads and writes to a few hot lines, full and partial masks,
// stable payload until ready); read queue (insert at alloc_idx, issue by the scheduler model,
// retire after a decode delay); write queue (insert, merge, supersede, wait vectors cleared by
// retires, hold and forward-pending masks, RMW fill of partial lines, retire after a replay
// delay); scheduler (a pick from the hold of cycle c is visible in i_wq_issued in c + 2); write
// path (operations applied in order after a random latency, one done pulse each; forwards read
// the write buffer after a random latency, one done pulse each, in order); DRAM contents.
// Reference: a memory updated in grant order. Each read expects the memory value at its grant
// and is checked where its data is produced (DRAM read at issue, or forward from the write
// buffer); at the end the DRAM must equal the reference. Inserts, merges, supersedes and wait
// vectors are checked against the queue models when the arbiter drives them.
// Channels: with CFG.NUM_CH = 2 every queue, write-path and scheduler model exists once per
// channel, the lines are controller line addresses of server-ddr5 (doc/units/ddr5.rst: channel
// bit 31, global bank index {rank, bg[2:0], ba[1:0]} in bits 30:25, bit 24 zero, row, column),
// the hot lines come in pairs that differ only in the channel bit, and every insert, merge,
// forward and wait vector is checked to stay in the line's channel.
module arb_env
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t  CFG  = CFG_SERVER_RDIMM,
  parameter string NAME = "server"
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_start,     // begin traffic after reset
  output logic o_done,      // traffic and drain finished
  output int   o_errors
);

  localparam int unsigned NP = CFG.NUM_PORTS;
  localparam int unsigned RD = CFG.RDQ_DEPTH;
  localparam int unsigned WD = CFG.WRQ_DEPTH;
  localparam int unsigned LW = CFG.LINE_W;
  localparam int unsigned LB = CFG.LINE_BYTES;
  localparam int unsigned NSLOT = CFG.ROB_SLOTS;
  localparam int unsigned NCH = CFG.NUM_CH;
  localparam int unsigned SUBCH_BIT = CH_SEL_BIT;  // line-address bit of the channel
  localparam int unsigned HOT_LINES = 6;
  localparam int unsigned COLD_LINES = 26;

  typedef logic [LW-1:0] line_t;
  typedef logic [LB-1:0] mask_t;

  // ---------------------------------------------------------------------------------------
  // DUT signals
  // ---------------------------------------------------------------------------------------
  qos_cfg_t                                   qos;
  logic       [NP-1:0]                        rd_valid;
  logic       [NP-1:0]                        rd_ready;
  line_addr_t [NP-1:0]                        rd_addr;
  logic       [NP-1:0][LINE_ADDR_PAR_W-1:0]   rd_addr_par;
  logic       [NP-1:0][CFG.SLOT_W-1:0]        rd_slot;
  logic       [NP-1:0][AXI_QOS_W-1:0]         rd_qos;
  logic       [NP-1:0]                        wr_valid;
  logic       [NP-1:0]                        wr_ready;
  line_addr_t [NP-1:0]                        wr_addr;
  logic       [NP-1:0][LINE_ADDR_PAR_W-1:0]   wr_addr_par;
  logic       [NP-1:0][AXI_QOS_W-1:0]         wr_qos;
  logic       [NP-1:0][LW-1:0]                wr_data;
  logic       [NP-1:0][LB-1:0]                wr_mask;
  logic       [NP-1:0][LB-1:0]                wr_par;
  logic       [NP-1:0]                        wr_poison;
  logic       [NCH-1:0][RD-1:0]               rq_valid;
  line_addr_t [NCH-1:0][RD-1:0]               rq_addr;
  logic       [NCH-1:0]                       rq_alloc_ok;
  logic       [NCH-1:0][CFG.RQ_IDX_W-1:0]     rq_alloc_idx;
  logic       [NCH-1:0]                       rq_ins_valid;
  line_addr_t [NCH-1:0]                       rq_ins_addr;
  logic       [NCH-1:0][LINE_ADDR_PAR_W-1:0]  rq_ins_addr_par;
  logic       [NCH-1:0][CFG.PORT_W-1:0]       rq_ins_port;
  logic       [NCH-1:0][CFG.SLOT_W-1:0]       rq_ins_slot;
  logic       [NCH-1:0][AXI_QOS_W-1:0]        rq_ins_qos;
  logic       [NCH-1:0]                       rq_retire_valid;
  logic       [NCH-1:0][CFG.RQ_IDX_W-1:0]     rq_retire_idx;
  logic       [NCH-1:0][WD-1:0]               wq_valid;
  line_addr_t [NCH-1:0][WD-1:0]               wq_addr;
  logic       [NCH-1:0][WD-1:0]               wq_issued;
  logic       [NCH-1:0][WD-1:0]               wq_youngest;
  logic       [NCH-1:0][WD-1:0]               wq_whole;
  logic       [NCH-1:0]                       wq_alloc_ok;
  logic       [NCH-1:0][CFG.WQ_IDX_W-1:0]     wq_alloc_idx;
  logic       [NCH-1:0]                       wq_ins_valid;
  line_addr_t [NCH-1:0]                       wq_ins_addr;
  logic       [NCH-1:0][LINE_ADDR_PAR_W-1:0]  wq_ins_addr_par;
  logic       [NCH-1:0][CFG.PORT_W-1:0]       wq_ins_port;
  logic       [NCH-1:0][AXI_QOS_W-1:0]        wq_ins_qos;
  logic       [NCH-1:0]                       wq_ins_whole;
  logic       [NCH-1:0][RD-1:0]               wq_ins_rd_wait;
  logic       [NCH-1:0][WD-1:0]               wq_ins_wr_wait;
  logic       [NCH-1:0]                       wq_ins_supersede_valid;
  logic       [NCH-1:0][CFG.WQ_IDX_W-1:0]     wq_ins_supersede_idx;
  logic       [NCH-1:0]                       wq_merge_valid;
  logic       [NCH-1:0]                       wr_done;
  logic       [NCH-1:0][CFG.WQ_IDX_W-1:0]     wq_merge_idx;
  logic       [NCH-1:0][WD-1:0]               wq_hold;
  logic       [NCH-1:0][WD-1:0]               wq_fwd_pending;
  logic       [NCH-1:0]                       wq_retire_valid;
  logic       [NCH-1:0][CFG.WQ_IDX_W-1:0]     wq_retire_idx;
  logic       [NCH-1:0]                       wb_op_valid;
  logic       [NCH-1:0][CFG.WQ_IDX_W-1:0]     wb_op_idx;
  logic       [NCH-1:0]                       wb_op_merge;
  logic       [NCH-1:0][LW-1:0]               wb_op_data;
  logic       [NCH-1:0][LB-1:0]               wb_op_mask;
  logic       [NCH-1:0][LB-1:0]               wb_op_par;
  logic       [NCH-1:0][LINE_ADDR_PAR_W-1:0]  wb_op_addr_par;
  logic       [NCH-1:0]                       wb_op_poison;
  logic       [NCH-1:0]                       wb_op_done;
  logic       [NCH-1:0]                       fwd_valid;
  logic       [NCH-1:0][CFG.WQ_IDX_W-1:0]     fwd_idx;
  logic       [NCH-1:0][CFG.PORT_W-1:0]       fwd_port;
  logic       [NCH-1:0][CFG.SLOT_W-1:0]       fwd_slot;
  logic       [NCH-1:0]                       fwd_done;
  logic                                       fwd_event;

  ard_arb #(
    .CFG(CFG)
  ) u_dut (
    .i_clk                   (i_clk),
    .i_rst_n                 (i_rst_n),
    .i_qos                   (qos),
    .i_rd_valid              (rd_valid),
    .o_rd_ready              (rd_ready),
    .i_rd_addr               (rd_addr),
    .i_rd_addr_par           (rd_addr_par),
    .i_rd_slot               (rd_slot),
    .i_rd_qos                (rd_qos),
    .i_rd_excl               ('0),
    .i_wr_valid              (wr_valid),
    .o_wr_ready              (wr_ready),
    .i_wr_addr               (wr_addr),
    .i_wr_addr_par           (wr_addr_par),
    .i_wr_qos                (wr_qos),
    .i_wr_data               (wr_data),
    .i_wr_mask               (wr_mask),
    .i_wr_par                (wr_par),
    .i_wr_poison             (wr_poison),
    .i_wr_excl               ('0),
    .o_excl_resp_valid       (),
    .o_excl_resp_ok          (),
    .o_excl_pass             (),
    .o_excl_fail             (),
    .i_mw_valid              ('0),
    .o_mw_ready              (),
    .i_mw_addr               ('0),
    .i_mw_addr_par           ('0),
    .i_mw_data               ('0),
    .i_mw_par                ('0),
    .i_mw_poison             ('0),
    .i_mw_weak               ('0),
    .i_port_hold             ('0),
    .o_mw_drop               (),
    .o_wr_done               (wr_done),
    .o_wr_snoop_valid        (),
    .o_wr_snoop_addr         (),
    .i_rq_valid              (rq_valid),
    .i_rq_addr               (rq_addr),
    .i_rq_alloc_ok           (rq_alloc_ok),
    .i_rq_alloc_idx          (rq_alloc_idx),
    .o_rq_ins_valid          (rq_ins_valid),
    .o_rq_ins_addr           (rq_ins_addr),
    .o_rq_ins_addr_par       (rq_ins_addr_par),
    .o_rq_ins_port           (rq_ins_port),
    .o_rq_ins_slot           (rq_ins_slot),
    .o_rq_ins_qos            (rq_ins_qos),
    .i_rq_retire_valid       (rq_retire_valid),
    .i_rq_retire_idx         (rq_retire_idx),
    .i_wq_valid              (wq_valid),
    .i_wq_addr               (wq_addr),
    .i_wq_issued             (wq_issued),
    .i_wq_youngest           (wq_youngest),
    .i_wq_whole              (wq_whole),
    .i_wq_alloc_ok           (wq_alloc_ok),
    .i_wq_alloc_idx          (wq_alloc_idx),
    .o_wq_ins_valid          (wq_ins_valid),
    .o_wq_ins_addr           (wq_ins_addr),
    .o_wq_ins_addr_par       (wq_ins_addr_par),
    .o_wq_ins_port           (wq_ins_port),
    .o_wq_ins_qos            (wq_ins_qos),
    .o_wq_ins_whole          (wq_ins_whole),
    .o_wq_ins_rd_wait        (wq_ins_rd_wait),
    .o_wq_ins_wr_wait        (wq_ins_wr_wait),
    .o_wq_ins_supersede_valid(wq_ins_supersede_valid),
    .o_wq_ins_supersede_idx  (wq_ins_supersede_idx),
    .o_wq_merge_valid        (wq_merge_valid),
    .o_wq_merge_idx          (wq_merge_idx),
    .o_wq_hold               (wq_hold),
    .o_wq_fwd_pending        (wq_fwd_pending),
    .i_wq_retire_valid       (wq_retire_valid),
    .i_wq_retire_idx         (wq_retire_idx),
    .o_wb_op_valid           (wb_op_valid),
    .o_wb_op_idx             (wb_op_idx),
    .o_wb_op_merge           (wb_op_merge),
    .o_wb_op_data            (wb_op_data),
    .o_wb_op_mask            (wb_op_mask),
    .o_wb_op_par             (wb_op_par),
    .o_wb_op_addr_par        (wb_op_addr_par),
    .o_wb_op_poison          (wb_op_poison),
    .i_wb_op_done            (wb_op_done),
    .o_fwd_valid             (fwd_valid),
    .o_fwd_idx               (fwd_idx),
    .o_fwd_port              (fwd_port),
    .o_fwd_slot              (fwd_slot),
    .i_fwd_done              (fwd_done),
    .o_fwd_event             (fwd_event)
  );

  // ---------------------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------------------
  // Reference memory (grant order) and DRAM contents, per line address.
  line_t ref_mem[logic [31:0]];
  line_t dram[logic [31:0]];
  logic [31:0] lines[HOT_LINES + COLD_LINES];

  // Port requests: the pending request of each port and its outstanding reads.
  typedef struct {
    logic [31:0] addr;
    line_t       exp;
    bit          busy;
  } rd_slot_t;
  rd_slot_t slots[NP][NSLOT];

  // Read queue model of each channel.
  bit          rq_v[NCH][RD];
  bit          rq_iss[NCH][RD];
  logic [31:0] rq_a[NCH][RD];
  int          rq_p[NCH][RD];
  int          rq_s[NCH][RD];
  int          rq_cnt[NCH][RD];

  // Write queue model and write buffer of each channel.
  bit          wq_v[NCH][WD];
  bit          wq_iss[NCH][WD];
  bit          wq_young[NCH][WD];
  bit          wq_whl[NCH][WD];
  logic [31:0] wq_a[NCH][WD];
  logic [RD-1:0] wq_rw[NCH][WD];
  logic [WD-1:0] wq_ww[NCH][WD];
  int          wq_cnt[NCH][WD];
  line_t       wb_data[NCH][WD];
  mask_t       wb_mask[NCH][WD];
  int          wb_ops_pending[NCH][WD];

  // Write-path operation and forward queues of each channel, applied in order.
  typedef struct {
    int    idx;
    bit    merge;
    line_t data;
    mask_t mask;
    int    due;
  } op_t;
  typedef struct {
    int idx;
    int port;
    int slot;
    int due;
  } fwd_t;
  op_t  opq[NCH][$];
  fwd_t fwdq[NCH][$];

  // Scheduler pipeline of each channel: a pick in cycle c becomes an issue in c + 2.
  int pick0[NCH];  // -1: none
  int pick1[NCH];

  int    errors;
  longint cyc;
  int n_fast_chk;
  int n_rd_gnt, n_wr_gnt, n_rq_ins, n_wq_ins, n_merge, n_fwd, n_rd_ret, n_rmw, n_supersede;
  int n_wr_done;
  int n_ch_rq_ins[NCH];
  int n_ch_wq_ins[NCH];
  int n_ch_merge[NCH];
  int n_ch_fwd[NCH];
  int last_progress;
  bit traffic_on;
  bit done_r;

  assign o_errors = errors;
  assign o_done   = done_r;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%s] ERROR cycle %0d: %s", NAME, cyc, msg);
  endfunction

  function automatic line_t rand_line();
    line_t v;
    for (int i = 0; i < LW; i += 32) v[i+:32] = $urandom();
    return v;
  endfunction

  function automatic line_t merge_bytes(line_t old_v, line_t new_v, mask_t m);
    line_t r;
    r = old_v;
    for (int b = 0; b < LB; b++) if (m[b]) r[b*8+:8] = new_v[b*8+:8];
    return r;
  endfunction

  function automatic mask_t byte_par(line_t d);
    mask_t p;
    for (int b = 0; b < LB; b++) p[b] = ^d[b*8+:8];
    return p;
  endfunction

  function automatic logic [31:0] pick_line();
    if ($urandom_range(0, 99) < 85) return lines[$urandom_range(0, HOT_LINES-1)];
    return lines[HOT_LINES+$urandom_range(0, COLD_LINES-1)];
  endfunction

  // Channel of a line: the subchannel bit with two channels, else 0.
  function automatic int ch_of(logic [31:0] a);
    return (NCH > 1) ? int'(a[SUBCH_BIT]) : 0;
  endfunction

  function automatic int free_slot(int p);
    int cand[$];
    for (int s = 0; s < NSLOT; s++) if (!slots[p][s].busy) cand.push_back(s);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(0, cand.size()-1)];
  endfunction

  // ---------------------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------------------
  // Traffic mix, from the seed: 0 balanced, 1 read-heavy, 2 write-heavy with mostly partial
  // lines, 3 bandwidth credits on and frequent allocation refusals.
  int mix;
  int rd_pct;
  int wr_pct;
  int partial_pct;
  int alloc_pct;

  initial begin
    line_addr_t la;
    logic [31:0] bits;
    int seed;
    int j;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    mix = seed % 4;
    rd_pct = (mix == 1) ? 60 : (mix == 2) ? 15 : 30;
    wr_pct = (mix == 1) ? 10 : (mix == 2) ? 50 : 30;
    partial_pct = (mix == 2) ? 70 : 35;
    alloc_pct = (mix == 3) ? 60 : 90;
    qos = csr_cfg_default(CFG).qos;
    if (mix == 3) begin
      qos.credit_en = 1'b1;
      for (int p = 0; p < MAX_PORTS; p++) begin
        qos.credit_rate[p] = 8'(1 + 2 * p);
        qos.credit_max[p]  = 12'(8 + 8 * p);
      end
    end
    // With two channels the lines come in pairs, equal but for the subchannel bit, so that a
    // compare across channels would find false same-line conflicts.
    for (int i = 0; i < HOT_LINES + COLD_LINES; i++) begin
      j = (NCH > 1) ? i / 2 : i;
      if ((NCH == 1) || (i % 2 == 0)) begin
        la = '0;
        la.col = COL_W'(j);
        la.row = ROW_W'($urandom_range(0, 3));
        la.ba = BA_W'(j % 4);
        la.bg = BG_W'(j / 4);
        la.rank = RANK_W'((CFG.NUM_RANKS > 1) ? (j % CFG.NUM_RANKS) : 0);
        bits = la;
        if (NCH > 1) begin
          // controller line address: {channel 0, rank, bg[2:0], ba[1:0], 0, row, column}
          bits = {
            1'b0,
            1'((CFG.NUM_RANKS > 1) ? (j % CFG.NUM_RANKS) : 0),
            3'(j / 4),
            2'(j % 4),
            1'b0,
            17'($urandom_range(0, 3)),
            7'(j)
          };
        end
      end else begin
        bits = lines[i-1];
        bits[SUBCH_BIT] = 1'b1;
      end
      lines[i] = bits;
      ref_mem[lines[i]] = rand_line();
      dram[lines[i]] = ref_mem[lines[i]];
    end
    for (int p = 0; p < NP; p++) for (int s = 0; s < NSLOT; s++) slots[p][s].busy = 0;
    for (int c = 0; c < NCH; c++) begin
      for (int i = 0; i < RD; i++) rq_v[c][i] = 0;
      for (int i = 0; i < WD; i++) begin
        wq_v[c][i] = 0;
        wb_ops_pending[c][i] = 0;
      end
      pick0[c] = -1;
      pick1[c] = -1;
      n_ch_rq_ins[c] = 0;
      n_ch_wq_ins[c] = 0;
      n_ch_merge[c] = 0;
      n_ch_fwd[c] = 0;
    end
    errors = 0;
    cyc = 0;
    done_r = 0;
    traffic_on = 0;
    last_progress = 0;
    n_rd_gnt = 0;
    n_wr_gnt = 0;
    n_wr_done = 0;
    n_rq_ins = 0;
    n_wq_ins = 0;
    n_merge = 0;
    n_fwd = 0;
    n_rd_ret = 0;
    n_rmw = 0;
    n_supersede = 0;
    rd_valid = '0;
    wr_valid = '0;
    rd_addr = '0;
    rd_addr_par = '0;
    rd_slot = '0;
    rd_qos = '0;
    wr_addr = '0;
    wr_addr_par = '0;
    wr_qos = '0;
    wr_data = '0;
    wr_mask = '0;
    wr_par = '0;
    wr_poison = '0;
    rq_alloc_ok = '0;
    rq_alloc_idx = '0;
    wq_alloc_ok = '0;
    wq_alloc_idx = '0;
    rq_retire_valid = '0;
    rq_retire_idx = '0;
    wq_retire_valid = '0;
    wq_retire_idx = '0;
    wb_op_done = '0;
    fwd_done = '0;
    drive_views();
  end

  // Queue views seen by the arbiter (registered state of the models).
  function automatic void drive_views();
    for (int c = 0; c < NCH; c++) begin
      for (int i = 0; i < RD; i++) begin
        rq_valid[c][i] = rq_v[c][i];
        rq_addr[c][i]  = rq_v[c][i] ? line_addr_t'(rq_a[c][i]) : '0;
      end
      for (int i = 0; i < WD; i++) begin
        wq_valid[c][i]    = wq_v[c][i];
        wq_addr[c][i]     = wq_v[c][i] ? line_addr_t'(wq_a[c][i]) : '0;
        wq_youngest[c][i] = wq_v[c][i] && wq_young[c][i];
        wq_whole[c][i]    = wq_v[c][i] && wq_whl[c][i];
        wq_issued[c][i]   = wq_v[c][i] && wq_iss[c][i];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Per-cycle models. At each falling edge the inputs of the coming rising edge are driven
  // from the model state; one time unit later the arbiter's outputs (settled) are taken as
  // the transactions of that edge and applied to the models.
  // ---------------------------------------------------------------------------------------
  bit  [NP-1:0] rd_taken;
  bit  [NP-1:0] wr_taken;
  int           last_op_due[NCH];
  int           last_fwd_due[NCH];
  int           idle_cycles;
  // Idle-bypass latency check: with no write anywhere, a granted read is inserted into the read
  // queue of its channel in the next cycle unless that read queue refuses the allocation.
  bit           fast_exp;
  int           fast_port;
  int           fast_slot;
  int           fast_ch;
  longint       last_refusal;

  localparam int unsigned TRAFFIC_CYCLES = 12000;
  localparam int unsigned STALL_LIMIT = 4000;
  localparam int unsigned READ_ONLY_CYCLES = 2000;

  function automatic int pick_random(bit cand[$]);
    int idx[$];
    foreach (cand[i]) if (cand[i]) idx.push_back(i);
    if (idx.size() == 0) return -1;
    return idx[$urandom_range(0, idx.size()-1)];
  endfunction

  // Scheduler of channel c: the pick of two cycles ago issues now; a new pick uses this
  // cycle's hold.
  task automatic sched_step(int c);
    bit cand[$];
    int k;
    if (pick1[c] >= 0) begin
      k = pick1[c];
      if (!wq_v[c][k] || wq_iss[c][k])
        fail($sformatf("ch%0d: picked write entry %0d vanished", c, k));
      if (wb_ops_pending[c][k] != 0) begin
        fail($sformatf(
             "ch%0d: write entry %0d issued with a write-buffer operation outstanding", c, k));
      end
      if (wb_mask[c][k] != '1)
        fail($sformatf("ch%0d: write entry %0d issued while not whole", c, k));
      wq_iss[c][k] = 1'b1;
      dram[wq_a[c][k]] = wb_data[c][k];
      wq_cnt[c][k] = $urandom_range(2, 24);
      last_progress = int'(cyc);
    end
    pick1[c] = pick0[c];
    pick0[c] = -1;
    for (int i = 0; i < WD; i++) begin
      cand.push_back(
          wq_v[c][i] && !wq_iss[c][i] && wq_whl[c][i] && (wq_rw[c][i] == '0) &&
          (wq_ww[c][i] == '0) && !wq_hold[c][i] && (i != pick1[c]));
    end
    if ($urandom_range(0, 99) < 60) pick0[c] = pick_random(cand);
    // Reads: issue one pending entry; its data comes from the DRAM now.
    cand.delete();
    for (int i = 0; i < RD; i++) cand.push_back(rq_v[c][i] && !rq_iss[c][i]);
    if ($urandom_range(0, 99) < 50) begin
      k = pick_random(cand);
      if (k >= 0) begin
        rq_iss[c][k] = 1'b1;
        rq_cnt[c][k] = $urandom_range(2, 12);
        check_read(rq_p[c][k], rq_s[c][k], rq_a[c][k], dram[rq_a[c][k]], "DRAM");
      end
    end
  endtask

  function automatic void check_read(int p, int s, logic [31:0] a, line_t data, string src);
    if (!slots[p][s].busy) begin
      fail($sformatf("read data for port %0d slot %0d that has no read outstanding", p, s));
      return;
    end
    if (slots[p][s].addr != a) begin
      fail($sformatf(
           "read of port %0d slot %0d served for line %h, requested %h", p, s, a, slots[p][s].addr
           ));
    end else if (data !== slots[p][s].exp) begin
      fail($sformatf(
           "read of line %h (port %0d slot %0d, from %s) returned stale or wrong data", a, p, s, src
           ));
    end
    slots[p][s].busy = 0;
    n_rd_ret++;
    last_progress = int'(cyc);
  endfunction

  // Retire pulses, write-path done pulses, RMW fills and allocation of channel c.
  task automatic channel_step(int c);
    bit cand[$];
    int k;
    rq_retire_valid[c] = 1'b0;
    wq_retire_valid[c] = 1'b0;
    wb_op_done[c] = 1'b0;
    fwd_done[c] = 1'b0;
    for (int i = 0; i < RD; i++) if (rq_v[c][i] && rq_iss[c][i] && rq_cnt[c][i] > 0) rq_cnt[c][i]--;
    for (int i = 0; i < WD; i++) if (wq_v[c][i] && wq_iss[c][i] && wq_cnt[c][i] > 0) wq_cnt[c][i]--;
    sched_step(c);
    for (int i = 0; i < RD; i++) cand.push_back(rq_v[c][i] && rq_iss[c][i] && (rq_cnt[c][i] == 0));
    k = pick_random(cand);
    if (k >= 0) begin
      rq_retire_valid[c] = 1'b1;
      rq_retire_idx[c] = CFG.RQ_IDX_W'(k);
    end
    cand.delete();
    // A write entry retires after its replay delay, never while a forward from it is pending.
    for (int i = 0; i < WD; i++) begin
      cand.push_back(wq_v[c][i] && wq_iss[c][i] && (wq_cnt[c][i] == 0) && !wq_fwd_pending[c][i]);
    end
    k = pick_random(cand);
    if (k >= 0) begin
      wq_retire_valid[c] = 1'b1;
      wq_retire_idx[c] = CFG.WQ_IDX_W'(k);
    end
    // Write-buffer operations, in order.
    if ((opq[c].size() != 0) && (opq[c][0].due <= int'(cyc))) begin
      op_t op;
      op = opq[c].pop_front();
      if (op.merge) begin
        wb_data[c][op.idx] = merge_bytes(wb_data[c][op.idx], op.data, op.mask);
        wb_mask[c][op.idx] = wb_mask[c][op.idx] | op.mask;
        if (wb_mask[c][op.idx] == '1) wq_whl[c][op.idx] = 1'b1;
      end else begin
        wb_data[c][op.idx] = op.data;
        wb_mask[c][op.idx] = op.mask;
      end
      wb_ops_pending[c][op.idx]--;
      wb_op_done[c] = 1'b1;
    end
    // Forwards, in order: the line is read from the write buffer now.
    if ((fwdq[c].size() != 0) && (fwdq[c][0].due <= int'(cyc))) begin
      fwd_t f;
      f = fwdq[c].pop_front();
      check_read(f.port, f.slot, wq_a[c][f.idx], wb_data[c][f.idx], "forward");
      fwd_done[c] = 1'b1;
    end
    // RMW fill of a partial line whose older writes have all retired.
    cand.delete();
    for (int i = 0; i < WD; i++) begin
      cand.push_back(
          wq_v[c][i] && !wq_whl[c][i] && !wq_iss[c][i] && (wq_ww[c][i] == '0) &&
          (wb_ops_pending[c][i] == 0));
    end
    if ($urandom_range(0, 99) < 25) begin
      k = pick_random(cand);
      if (k >= 0) begin
        wb_data[c][k] = merge_bytes(dram[wq_a[c][k]], wb_data[c][k], wb_mask[c][k]);
        wb_mask[c][k] = '1;
        wq_whl[c][k] = 1'b1;
        n_rmw++;
      end
    end
    // Allocation views (random refusals model a full or reserved queue).
    cand.delete();
    for (int i = 0; i < RD; i++) cand.push_back(!rq_v[c][i]);
    k = pick_random(cand);
    rq_alloc_ok[c] = (k >= 0) && ($urandom_range(0, 99) < alloc_pct);
    rq_alloc_idx[c] = (k >= 0) ? CFG.RQ_IDX_W'(k) : '0;
    cand.delete();
    for (int i = 0; i < WD; i++) cand.push_back(!wq_v[c][i]);
    k = pick_random(cand);
    wq_alloc_ok[c] = (k >= 0) && ($urandom_range(0, 99) < alloc_pct);
    wq_alloc_idx[c] = (k >= 0) ? CFG.WQ_IDX_W'(k) : '0;
  endtask

  // The channels' models, then the port requests.
  task automatic drive_step();
    for (int c = 0; c < NCH; c++) channel_step(c);
    // Port requests: a granted request is replaced; a waiting one stays as it is.
    for (int p = 0; p < NP; p++) begin
      if (rd_taken[p]) rd_valid[p] = 1'b0;
      if (wr_taken[p]) wr_valid[p] = 1'b0;
      if (!rd_valid[p] && traffic_on && ($urandom_range(0, 99) < rd_pct)) begin
        int s;
        s = free_slot(p);
        if (s >= 0) begin
          line_addr_t la;
          la = line_addr_t'(pick_line());
          slots[p][s].busy = 1;
          slots[p][s].addr = la;
          rd_valid[p] = 1'b1;
          rd_addr[p] = la;
          rd_addr_par[p] = line_addr_par(la);
          rd_slot[p] = CFG.SLOT_W'(s);
          rd_qos[p] = AXI_QOS_W'($urandom_range(0, 15));
        end
      end
      // Mix 1 starts with reads only, so that the idle bypass (no write anywhere) is used.
      if (!wr_valid[p] && traffic_on && !((mix == 1) && (cyc < READ_ONLY_CYCLES)) &&
          ($urandom_range(
              0, 99
          ) < wr_pct)) begin
        line_addr_t la;
        line_t d;
        mask_t m;
        la = line_addr_t'(pick_line());
        d = rand_line();
        m = '1;
        if ($urandom_range(0, 99) < partial_pct) begin
          for (int b = 0; b < LB; b++) m[b] = ($urandom_range(0, 1) == 1);
        end
        wr_valid[p] = 1'b1;
        wr_addr[p] = la;
        wr_addr_par[p] = line_addr_par(la);
        wr_qos[p] = AXI_QOS_W'($urandom_range(0, 15));
        wr_data[p] = d;
        wr_mask[p] = m;
        wr_par[p] = byte_par(d);
        wr_poison[p] = 1'b0;
      end
    end
    rd_taken = '0;
    wr_taken = '0;
    drive_views();
  endtask

  // Read-queue insert of channel c.
  task automatic sample_rq_ins(int c, int wq_ret);
    int k;
    int p;
    int s;
    k = int'(rq_alloc_idx[c]);
    p = int'(rq_ins_port[c]);
    s = int'(rq_ins_slot[c]);
    if (!rq_alloc_ok[c]) fail($sformatf("ch%0d: read-queue insert without alloc_ok", c));
    if (rq_v[c][k]) fail($sformatf("ch%0d: read-queue insert into valid entry %0d", c, k));
    if (ch_of(rq_ins_addr[c]) != c) begin
      fail($sformatf(
           "read of line %h inserted into the read queue of channel %0d", rq_ins_addr[c], c));
    end
    for (int i = 0; i < WD; i++) begin
      if (wq_v[c][i] && (wq_a[c][i] == rq_ins_addr[c]) && (i != wq_ret)) begin
        fail($sformatf(
             "ch%0d: read of line %h queued for DRAM while write entry %0d holds the line",
             c,
             rq_ins_addr[c],
             i
             ));
      end
    end
    if (!slots[p][s].busy || (slots[p][s].addr != rq_ins_addr[c])) begin
      fail($sformatf(
           "ch%0d: read-queue insert of line %h for port %0d slot %0d: no such read",
           c,
           rq_ins_addr[c],
           p,
           s
           ));
    end
    rq_v[c][k] = 1'b1;
    rq_iss[c][k] = 1'b0;
    rq_a[c][k] = rq_ins_addr[c];
    rq_p[c][k] = p;
    rq_s[c][k] = s;
    n_rq_ins++;
    n_ch_rq_ins[c]++;
  endtask

  // Write-queue insert of channel c: wait vectors and supersede against the queue models.
  task automatic sample_wq_ins(int c, int rq_ret, int wq_ret);
    int k;
    int young;
    logic [RD-1:0] rd_same;
    logic [RD-1:0] rd_same_keep;
    logic [WD-1:0] wr_same;
    logic [WD-1:0] wr_same_keep;
    k = int'(wq_alloc_idx[c]);
    young = -1;
    if (!wq_alloc_ok[c]) fail($sformatf("ch%0d: write-queue insert without alloc_ok", c));
    if (wq_v[c][k]) fail($sformatf("ch%0d: write-queue insert into valid entry %0d", c, k));
    if (ch_of(wq_ins_addr[c]) != c) begin
      fail($sformatf(
           "write of line %h inserted into the write queue of channel %0d", wq_ins_addr[c], c));
    end
    for (int i = 0; i < RD; i++) begin
      rd_same[i] = rq_v[c][i] && (rq_a[c][i] == wq_ins_addr[c]);
      rd_same_keep[i] = rd_same[i] && (i != rq_ret);
    end
    for (int i = 0; i < WD; i++) begin
      wr_same[i] = wq_v[c][i] && (wq_a[c][i] == wq_ins_addr[c]);
      wr_same_keep[i] = wr_same[i] && (i != wq_ret);
      if (wr_same_keep[i] && wq_young[c][i]) young = i;
    end
    if (((rd_same_keep & ~wq_ins_rd_wait[c]) != '0) || ((wq_ins_rd_wait[c] & ~rd_same) != '0)) begin
      fail($sformatf(
           "ch%0d: write to %h: rd_wait %h, same-line read entries %h",
           c,
           wq_ins_addr[c],
           wq_ins_rd_wait[c],
           rd_same
           ));
    end
    if (((wr_same_keep & ~wq_ins_wr_wait[c]) != '0) || ((wq_ins_wr_wait[c] & ~wr_same) != '0)) begin
      fail($sformatf(
           "ch%0d: write to %h: wr_wait %h, same-line write entries %h",
           c,
           wq_ins_addr[c],
           wq_ins_wr_wait[c],
           wr_same
           ));
    end
    if (young >= 0) begin
      if (!wq_ins_supersede_valid[c] || (int'(wq_ins_supersede_idx[c]) != young)) begin
        fail(
            $sformatf(
            "ch%0d: write to %h does not supersede the youngest entry %0d", c, wq_ins_addr[c], young
            ));
      end
    end else if (wq_ins_supersede_valid[c] && (int'(wq_ins_supersede_idx[c]) != wq_ret)) begin
      fail($sformatf(
           "ch%0d: write to %h supersedes entry %0d without a same-line entry",
           c,
           wq_ins_addr[c],
           wq_ins_supersede_idx[c]
           ));
    end
    if (!wb_op_valid[c] || wb_op_merge[c] || (int'(wb_op_idx[c]) != k)) begin
      fail($sformatf("ch%0d: write-queue insert without its new-line write-buffer operation", c));
    end else if (wq_ins_whole[c] != (wb_op_mask[c] == '1)) begin
      fail($sformatf("ch%0d: write-queue insert: whole flag differs from the byte mask", c));
    end
    if (wq_ins_supersede_valid[c]) begin
      wq_young[c][wq_ins_supersede_idx[c]] = 1'b0;
      n_supersede++;
    end
    wq_v[c][k] = 1'b1;
    wq_iss[c][k] = 1'b0;
    wq_young[c][k] = 1'b1;
    wq_whl[c][k] = wq_ins_whole[c];
    wq_a[c][k] = wq_ins_addr[c];
    wq_rw[c][k] = wq_ins_rd_wait[c] & ~((rq_ret >= 0) ? (RD'(1) << rq_ret) : '0);
    wq_ww[c][k] = wq_ins_wr_wait[c] & ~((wq_ret >= 0) ? (WD'(1) << wq_ret) : '0);
    wb_mask[c][k] = '0;
    n_wq_ins++;
    n_ch_wq_ins[c]++;
  endtask

  // Merge, write-buffer operation and forward request of channel c.
  task automatic sample_wb(int c);
    // Merge: only into a valid, unissued entry of the same line that the scheduler is not
    // about to issue.
    if (wq_merge_valid[c]) begin
      int k;
      k = int'(wq_merge_idx[c]);
      if (!wq_v[c][k] || wq_iss[c][k]) begin
        fail($sformatf("ch%0d: merge into entry %0d that is issued or free", c, k));
      end else if (wq_a[c][k] != wq_ins_addr[c]) begin
        fail($sformatf(
             "ch%0d: write to %h merged into entry %0d of line %h", c, wq_ins_addr[c], k, wq_a[c][k]
             ));
      end
      if ((pick0[c] == k) || (pick1[c] == k)) begin
        fail($sformatf("ch%0d: merge into entry %0d while the scheduler is issuing it", c, k));
      end
      if (!wb_op_valid[c] || !wb_op_merge[c] || (int'(wb_op_idx[c]) != k)) begin
        fail($sformatf("ch%0d: merge without its merge write-buffer operation", c));
      end
      n_merge++;
      n_ch_merge[c]++;
    end
    if (wb_op_valid[c]) begin
      op_t op;
      op.idx = int'(wb_op_idx[c]);
      op.merge = wb_op_merge[c];
      op.data = wb_op_data[c];
      op.mask = wb_op_mask[c];
      last_op_due[c] = (last_op_due[c] > int'(cyc)) ? last_op_due[c] : int'(cyc);
      last_op_due[c] += $urandom_range(1, 4);
      op.due = last_op_due[c];
      opq[c].push_back(op);
      wb_ops_pending[c][op.idx]++;
    end
    // Forward request: only from a valid, whole entry of the read's line (in the read's
    // channel) with no operation outstanding.
    if (fwd_valid[c]) begin
      fwd_t f;
      int k;
      k = int'(fwd_idx[c]);
      f.idx = k;
      f.port = int'(fwd_port[c]);
      f.slot = int'(fwd_slot[c]);
      if (!wq_v[c][k] || !wq_whl[c][k] || (wb_ops_pending[c][k] != 0)) begin
        fail($sformatf("ch%0d: forward from entry %0d that is free, partial or being written", c, k
             ));
      end
      if (!slots[f.port][f.slot].busy || (slots[f.port][f.slot].addr != wq_a[c][k])) begin
        fail($sformatf(
             "ch%0d: forward from entry %0d (line %h) for port %0d slot %0d: no such read",
             c,
             k,
             wq_a[c][k],
             f.port,
             f.slot
             ));
      end
      last_fwd_due[c] = (last_fwd_due[c] > int'(cyc)) ? last_fwd_due[c] : int'(cyc);
      last_fwd_due[c] += $urandom_range(1, 5);
      f.due = last_fwd_due[c];
      fwdq[c].push_back(f);
      n_fwd++;
      n_ch_fwd[c]++;
    end
  endtask

  // Transactions of the coming edge, checked against the models and applied.
  task automatic sample_step();
    int rq_ret[NCH];
    int wq_ret[NCH];
    for (int c = 0; c < NCH; c++) begin
      rq_ret[c] = rq_retire_valid[c] ? int'(rq_retire_idx[c]) : -1;
      wq_ret[c] = wq_retire_valid[c] ? int'(wq_retire_idx[c]) : -1;
      if (!rq_alloc_ok[c]) last_refusal = cyc;
    end
    // Idle-bypass latency (reads-only phase).
    if (fast_exp && rq_alloc_ok[fast_ch]) begin
      if (!rq_ins_valid[fast_ch] || (int'(rq_ins_port[fast_ch]) != fast_port) ||
          (int'(rq_ins_slot[fast_ch]) != fast_slot)) begin
        fail($sformatf(
             "read of port %0d slot %0d not inserted in the cycle after its grant",
             fast_port,
             fast_slot
             ));
      end
    end
    fast_exp = 1'b0;
    // Grants: the reference memory is updated in grant order.
    for (int p = 0; p < NP; p++) begin
      if (rd_ready[p]) begin
        if ((n_wr_gnt == 0) && (cyc > last_refusal + 4) && (opq[ch_of(
                rd_addr[p]
            )].size() == 0)) begin
          fast_exp  = 1'b1;
          fast_port = p;
          fast_slot = int'(rd_slot[p]);
          fast_ch   = ch_of(rd_addr[p]);
          n_fast_chk++;
        end
        if (!rd_valid[p]) fail($sformatf("read ready without a request on port %0d", p));
        slots[p][rd_slot[p]].exp = ref_mem[rd_addr[p]];
        rd_taken[p] = 1'b1;
        n_rd_gnt++;
        last_progress = int'(cyc);
      end
      if (wr_ready[p]) begin
        if (!wr_valid[p]) fail($sformatf("write ready without a request on port %0d", p));
        ref_mem[wr_addr[p]] = merge_bytes(ref_mem[wr_addr[p]], wr_data[p], wr_mask[p]);
        wr_taken[p] = 1'b1;
        n_wr_gnt++;
        last_progress = int'(cyc);
      end
    end
    if ($countones(rq_ins_valid) > 1) fail("read-queue inserts into two channels in one cycle");
    if ($countones(wb_op_valid) > 1) fail("write-buffer operations in two channels in one cycle");
    for (int c = 0; c < NCH; c++) begin
      if (rq_ins_valid[c]) sample_rq_ins(c, wq_ret[c]);
      if (wq_ins_valid[c]) sample_wq_ins(c, rq_ret[c], wq_ret[c]);
      // Write completion: this bench has no maintenance or exclusive writes, so every granted
      // write ends as an insert or a merge in its channel, and the completion marks exactly
      // those cycles; no write completes before it was granted.
      if (wr_done[c] != (wq_ins_valid[c] || wq_merge_valid[c])) begin
        fail($sformatf(
             "ch%0d: write completion %0d with insert %0d, merge %0d",
             c,
             wr_done[c],
             wq_ins_valid[c],
             wq_merge_valid[c]
             ));
      end
      if (wr_done[c]) begin
        n_wr_done++;
        if (n_wr_done > n_wr_gnt) fail("write completion without a granted write");
      end
      sample_wb(c);
    end
    // Retires take effect at the edge: wait bits clear in every entry of the channel.
    for (int c = 0; c < NCH; c++) begin
      if (rq_ret[c] >= 0) begin
        rq_v[c][rq_ret[c]] = 1'b0;
        for (int i = 0; i < WD; i++) wq_rw[c][i][rq_ret[c]] = 1'b0;
        last_progress = int'(cyc);
      end
      if (wq_ret[c] >= 0) begin
        if (wq_fwd_pending[c][wq_ret[c]]) fail("write entry retired with a forward pending");
        wq_v[c][wq_ret[c]] = 1'b0;
        for (int i = 0; i < WD; i++) wq_ww[c][i][wq_ret[c]] = 1'b0;
        last_progress = int'(cyc);
      end
    end
  endtask

  function automatic bit all_idle();
    bit idle;
    idle = (rd_valid == '0) && (wr_valid == '0);
    for (int p = 0; p < NP; p++) for (int s = 0; s < NSLOT; s++) idle &= !slots[p][s].busy;
    for (int c = 0; c < NCH; c++) begin
      idle &= (opq[c].size() == 0) && (fwdq[c].size() == 0);
      for (int i = 0; i < RD; i++) idle &= !rq_v[c][i];
      for (int i = 0; i < WD; i++) idle &= !wq_v[c][i];
    end
    return idle;
  endfunction

  task automatic final_check();
    foreach (ref_mem[a]) begin
      if (dram[a] !== ref_mem[a]) fail($sformatf("DRAM line %h differs from the reference", a));
    end
    $display("[%s] traffic mix %0d, idle-bypass latency checks %0d", NAME, mix, n_fast_chk);
    $display("[%s] grants: %0d reads, %0d writes; reads to DRAM %0d, forwarded %0d, returned %0d;",
             NAME, n_rd_gnt, n_wr_gnt, n_rq_ins, n_fwd, n_rd_ret);
    $display("[%s] write entries %0d (superseding %0d), merges %0d, RMW fills %0d; errors %0d",
             NAME, n_wq_ins, n_supersede, n_merge, n_rmw, errors);
    if (NCH > 1) begin
      for (int c = 0; c < NCH; c++) begin
        $display(
            "[%s] channel %0d: reads to DRAM %0d, write entries %0d, merges %0d, forwarded %0d",
            NAME, c, n_ch_rq_ins[c], n_ch_wq_ins[c], n_ch_merge[c], n_ch_fwd[c]);
        if ((n_ch_rq_ins[c] == 0) || (n_ch_wq_ins[c] == 0) || (n_ch_merge[c] == 0) ||
            (n_ch_fwd[c] == 0)) begin
          fail($sformatf("traffic did not exercise inserts, merges and forwards in channel %0d", c
               ));
        end
      end
    end
    if (n_rd_ret != n_rd_gnt) fail("not every granted read returned exactly once");
    if (n_wr_done != n_wr_gnt) begin
      fail($sformatf("%0d write completions for %0d granted writes", n_wr_done, n_wr_gnt));
    end
    if ((mix == 1) && (n_fast_chk == 0)) fail("the reads-only phase checked no idle-bypass insert");
    if ((n_fwd == 0) || (n_merge == 0) || (n_supersede == 0) || (n_rmw == 0)) begin
      fail("traffic did not exercise forwarding, merging, superseding and RMW");
    end
  endtask

  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      rd_taken = '0;
      wr_taken = '0;
      for (int c = 0; c < NCH; c++) begin
        last_op_due[c]  = 0;
        last_fwd_due[c] = 0;
      end
      idle_cycles = 0;
      fast_exp = 1'b0;
      fast_ch = 0;
      last_refusal = 0;
      n_fast_chk = 0;
    end else if (i_start && !done_r) begin
      cyc++;
      traffic_on = cyc < TRAFFIC_CYCLES;
      drive_step();
      #1;
      sample_step();
      if (!traffic_on && all_idle()) idle_cycles++;
      if (idle_cycles > 20) begin
        final_check();
        done_r = 1'b1;
      end else if ((int'(cyc) - last_progress) > STALL_LIMIT) begin
        fail("no progress (deadlock)");
        final_check();
        done_r = 1'b1;
      end
    end
  end

endmodule
