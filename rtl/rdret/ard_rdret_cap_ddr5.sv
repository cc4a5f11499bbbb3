// ard_rdret_cap_ddr5: read capture of one DDR5 subchannel (server-ddr5).
// Function: tag FIFO of issued RDs/RDAs (read-queue entry, kind, expected line address, first
// data cycle and phase); capture of the 16 beats of each read at lat = ph + trddata_en +
// tphy_rdlat phases after the start of the cycle after the RD (cycle T = c+1+lat/4, phase
// sp = lat%4), as two codewords of 4 phases each: half 0 on phases sp.. of T, half 1 on phases
// sp.. of T+1, each completing in the next cycle when sp > 0. Every phase is checked against
// dfi_rddata_valid: a missing valid marks the line (never shifts it; the next read keeps its
// own phases); a valid on a phase that no read expects raises only the fault event. Each half
// enters ard_ecc_syn_ddr5 in the cycle it completes, with the expected address folded in.
// A capture order fault of the syndrome unit (o_order_err) is handled as a missing valid: a
// half 1 without its half 0 leaves marked (o_verr), a half 0 that meets a held one makes the
// held half's line leave marked in the next cycle (the syndrome unit drops both halves), and
// o_rd_valid_err pulses. Diagnostic injection (kind INJ_RD_ORDER, `device` = i_subch) keeps
// half 0 of a read from the syndrome unit, so that the fault and its handling can be tested.
// Latency: last data phase in cycle X: the line, both codewords' syndromes and nonzero flags,
// the mark and the tag are registered at the end of X (o_valid in X+1); a clean line adds no
// cycle. Throughput: one read per two cycles (tCCD 8 nCK), back to back without a gap.
// Handshakes: none. DFI read data is never backpressured and the line output has no ready:
// the scheduler's read-return credits (RD_RET_CREDITS) cover the tag FIFO and the lines
// behind this stage (asserted: the tag FIFO never overflows).
module ard_rdret_cap_ddr5
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ecc_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_cmd_pkg::*;
#(
  parameter ddr5_cfg_t CFG = CFG_SERVER_DDR5
) (
  input  logic                                                   i_clk,
  input  logic                                                   i_rst_n,
  // Configuration (static during traffic)
  input  logic [TIM_W-1:0]                                       i_trddata_en,  // phases
  input  logic [TIM_W-1:0]                                       i_tphy_rdlat,  // phases
  input  logic                                                   i_fold_en,
  input  logic                                                   i_subch,       // injection
  // verilator lint_off UNUSEDSIGNAL
  // (the capture reads en, kind, device, once and skip of the injection settings)
  input  inject_cfg_t                                            i_inject,
  // verilator lint_on UNUSEDSIGNAL
  // Issued column commands of the subchannel and the tag of a RD/RDA
  // verilator lint_off UNUSEDSIGNAL
  // (the capture takes the kind and phase; the expected line comes with the tag)
  input  d5_col_cmd_t                                            i_col_cmd,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [CFG.RQ_IDX_W-1:0]                                i_col_rq_idx,
  input  rd_kind_e                                               i_col_kind,
  input  logic [LINE_ADDR_W-1:0]                                 i_col_addr,    // expected
  // DFI read data of the subchannel
  input  logic [CFG.DFI_DATA_W-1:0]                              i_dfi_rddata,
  input  logic [DFI_PHASES-1:0]                                  i_dfi_rddata_valid,
  // Captured lines, in DRAM return order (no backpressure)
  output logic                                                   o_valid,
  output logic [CFG.LINE_W-1:0]                                  o_data,        // half 0 low
  output logic [DDR5_CW_HALVES-1:0][NUM_CHECK_SYM-1:0][SYM_W-1:0] o_syndrome,    // [h][j-1]
  output logic [DDR5_CW_HALVES-1:0]                              o_nonzero,
  output logic                                                   o_verr,        // valid fault
  output logic [CFG.RQ_IDX_W-1:0]                                o_rq_idx,
  output rd_kind_e                                               o_kind,
  output logic [LINE_ADDR_W-1:0]                                 o_addr,        // expected
  // Events
  output logic                                                   o_rd_valid_err,
  output logic [3:0]                                             o_rd_beats     // this cycle
);

  if (!ddr5_cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_rdret_cap_ddr5: unsupported configuration");
  end
  if (CFG.DFI_DATA_W != DFI_PHASES * BEATS_PER_PHASE * CFG.SUBCH_PINS) begin : g_dfi_check
    $error("ard_rdret_cap_ddr5: DFI data must be 4 phases of 2 beats of the subchannel");
  end
  if (CFG.CW_PER_BURST != DDR5_CW_HALVES) begin : g_cw_check
    $error("ard_rdret_cap_ddr5: a burst must hold exactly two codewords");
  end

  // ---------------------------------------------------------------------------------------------
  // Names
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CW_W = CFG.CW_DATA_W;
  localparam int unsigned NUM_DQ = CFG.SUBCH_DQ;
  localparam int unsigned NUM_PINS = CFG.SUBCH_PINS;
  localparam int unsigned RIW = CFG.RQ_IDX_W;
  localparam int unsigned HALF_BEATS = BURST_BEATS;  // 8 beats per codeword
  localparam int unsigned PAIR_W = BEATS_PER_PHASE * NUM_PINS;  // two beats on one phase
  localparam int unsigned TS_W = 6;  // cycle stamp of the first data cycle
  localparam int unsigned OFS_W = 5;  // RD to first data cycle, 1..31
  localparam int unsigned MAX_LAT = 4 * 30 + 3;  // lat/4 + 1 <= 31

  if (HALF_BEATS / BEATS_PER_PHASE != DFI_PHASES) begin : g_half_check
    $error("ard_rdret_cap_ddr5: a codeword must fill the four phases of one cycle");
  end

  typedef struct packed {
    logic [RIW-1:0]         rq_idx;
    rd_kind_e               kind;
    logic [LINE_ADDR_W-1:0] addr;
    logic                   inj;     // diagnostic injection: half 0 kept from the syndromes
  } tag_info_t;

  typedef struct packed {
    tag_info_t          info;
    logic [PHASE_W-1:0] sp;   // first data phase
    logic [TS_W-1:0]    due;  // first data cycle
  } tag_t;

  function automatic logic [DFI_PHASES-1:0] phases_from(input logic [PHASE_W-1:0] s);
    return ~((DFI_PHASES'(1) << s) - DFI_PHASES'(1));  // phases s..3
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Configuration per command phase (registered; static during traffic)
  // ---------------------------------------------------------------------------------------------
  logic [DFI_PHASES-1:0][OFS_W-1:0]   cfg_ofs_r;
  logic [DFI_PHASES-1:0][PHASE_W-1:0] cfg_sp_r;
  logic                               cfg_lat_ok_r;
  logic [DFI_PHASES-1:0][OFS_W-1:0]   cfg_ofs_nxt;
  logic [DFI_PHASES-1:0][PHASE_W-1:0] cfg_sp_nxt;
  logic                               cfg_lat_ok_nxt;

  always_comb begin
    logic [TIM_W:0] lat;
    logic [TIM_W:0] base;
    base           = {1'b0, i_trddata_en} + {1'b0, i_tphy_rdlat};
    cfg_lat_ok_nxt = base <= (TIM_W + 1)'(MAX_LAT - (DFI_PHASES - 1));
    for (int ph = 0; ph < DFI_PHASES; ph++) begin
      lat             = base + (TIM_W + 1)'(ph);
      cfg_ofs_nxt[ph] = OFS_W'((lat >> PHASE_W) + (TIM_W + 1)'(1));
      cfg_sp_nxt[ph]  = lat[PHASE_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_ofs_r    <= '0;
      cfg_sp_r     <= '0;
      cfg_lat_ok_r <= 1'b0;
    end else begin
      cfg_ofs_r    <= cfg_ofs_nxt;
      cfg_sp_r     <= cfg_sp_nxt;
      cfg_lat_ok_r <= cfg_lat_ok_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tag FIFO: one tag per RD/RDA
  // ---------------------------------------------------------------------------------------------
  logic [TS_W-1:0]                     now_r;
  logic                                cmd_rd;
  tag_t                                tag_in;
  tag_t                                tag_head;
  logic                                tag_ready;
  logic                                tag_valid;
  logic                                tag_pop;
  logic [$clog2(RD_RET_CREDITS+1)-1:0] tag_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + TS_W'(1);
    end
  end

  // Injection arming (the write path's rules, on the reads of this subchannel): with `en` and
  // kind INJ_RD_ORDER every RD/RDA of subchannel `device` is eligible; the first `skip` after a
  // rising edge of `en` pass, then the next one is hit (with `once`), or every following one.
  logic        inj_armed_r;
  logic        inj_armed_nxt;
  logic [15:0] inj_skip_cnt_r;
  logic [15:0] inj_skip_cnt_nxt;
  logic        inj_elig;
  logic        inj_fire;

  always_comb begin
    cmd_rd   = i_col_cmd.valid && ((i_col_cmd.cmd == D5_RD) || (i_col_cmd.cmd == D5_RDA));
    inj_elig = cmd_rd && i_inject.en && (i_inject.kind == INJ_RD_ORDER)
            && (i_inject.device == 5'(i_subch)) && inj_armed_r;
    inj_fire = inj_elig && (inj_skip_cnt_r == i_inject.skip);
    inj_armed_nxt    = inj_armed_r;
    inj_skip_cnt_nxt = inj_skip_cnt_r;
    if (!i_inject.en) begin
      inj_armed_nxt    = 1'b1;
      inj_skip_cnt_nxt = '0;
    end else if (inj_fire && i_inject.once) begin
      inj_armed_nxt = 1'b0;
    end else if (inj_elig && !inj_fire) begin
      inj_skip_cnt_nxt = inj_skip_cnt_r + 16'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_armed_r    <= 1'b1;
      inj_skip_cnt_r <= '0;
    end else begin
      inj_armed_r    <= inj_armed_nxt;
      inj_skip_cnt_r <= inj_skip_cnt_nxt;
    end
  end

  always_comb begin
    tag_in.info.rq_idx = i_col_rq_idx;
    tag_in.info.kind   = i_col_kind;
    tag_in.info.addr   = i_col_addr;
    tag_in.info.inj    = inj_fire;
    tag_in.sp          = cfg_sp_r[i_col_cmd.phase];
    tag_in.due         = now_r + TS_W'(cfg_ofs_r[i_col_cmd.phase]);
  end

  ard_sync_fifo #(
    .WIDTH($bits(tag_t)),
    .DEPTH(RD_RET_CREDITS)
  ) u_tag_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(cmd_rd),
    .o_ready(tag_ready),
    .i_data (tag_in),
    .o_valid(tag_valid),
    .i_ready(tag_pop),
    .o_data (tag_head),
    .o_count(tag_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Capture of the halves. The head read's half 0 starts in its due cycle T, its half 1 in T+1
  // (then the tag leaves the FIFO). A half whose first phase sp is not 0 starts in one cycle
  // (phases sp..3, kept in the previous-cycle register) and completes in the next (phases
  // 0..sp-1). Reads do not overlap, so at most one half starts and one completes per cycle.
  // ---------------------------------------------------------------------------------------------
  logic                              head_h1_r;    // the head's half 1 starts in this cycle
  logic                              start0;
  logic                              start;
  logic                              start_half;
  logic [DFI_PHASES-1:0]             head_mask;
  logic [DFI_PHASES-1:0]             tail_mask;
  logic [DFI_PHASES-1:0]             exp_valid;
  logic                              head_verr;
  logic                              tail_verr;
  logic                              extra_valid;
  logic                              comp_head;    // a half starts and completes (sp = 0)
  logic                              comp_tail;    // the half started last cycle completes
  logic                              comp;
  logic                              comp_half;
  tag_info_t                         comp_info;
  logic                              comp_verr;
  logic [PHASE_W:0]                  comp_k;       // pair j comes from phase j + k (>= 4: now)

  logic                              tail_valid_r;
  logic                              tail_half_r;
  tag_info_t                         tail_info_r;
  logic [PHASE_W-1:0]                tail_sp_r;
  logic                              tail_verr_r;
  logic [DFI_PHASES-1:0][PAIR_W-1:0] prev_r;
  logic [DFI_PHASES-1:0][PAIR_W-1:0] cur;

  always_comb begin
    cur         = i_dfi_rddata;
    start0      = tag_valid && !head_h1_r && (tag_head.due == now_r);
    start       = start0 || head_h1_r;
    start_half  = head_h1_r;
    tag_pop     = head_h1_r;
    head_mask   = start ? phases_from(tag_head.sp) : '0;
    tail_mask   = tail_valid_r ? ~phases_from(tail_sp_r) : '0;
    exp_valid   = head_mask | tail_mask;
    head_verr   = (i_dfi_rddata_valid & head_mask) != head_mask;
    tail_verr   = (i_dfi_rddata_valid & tail_mask) != tail_mask;
    extra_valid = (i_dfi_rddata_valid & ~exp_valid) != '0;
    comp_head   = start && (tag_head.sp == '0);
    comp_tail   = tail_valid_r;
    comp        = comp_head || comp_tail;
    comp_half   = comp_tail ? tail_half_r : start_half;
    comp_info   = comp_tail ? tail_info_r : tag_head.info;
    comp_verr   = comp_tail ? (tail_verr_r || tail_verr) : head_verr;
    comp_k      = comp_tail ? {1'b0, tail_sp_r} : (PHASE_W + 1)'(DFI_PHASES);
  end

  // Control state: the head's half 1 follows its half 0; a started half waits for its tail.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_h1_r    <= 1'b0;
      tail_valid_r <= 1'b0;
    end else begin
      head_h1_r    <= start0;
      tail_valid_r <= start && (tag_head.sp != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (start && (tag_head.sp != '0)) begin
      tail_half_r <= start_half;
      tail_info_r <= tag_head.info;
      tail_sp_r   <= tag_head.sp;
      tail_verr_r <= head_verr;
      prev_r      <= cur;
    end
  end

  // Assemble the codeword: pair j is from the previous cycle's phase j + k when j + k < 4, else
  // from this cycle's phase j + k - 4.
  logic [DFI_PHASES-1:0][PAIR_W-1:0]   comp_pair;
  logic [CW_W-1:0]                     comp_data;
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] comp_check;

  always_comb begin
    for (int j = 0; j < DFI_PHASES; j++) begin
      comp_pair[j] = '0;
      for (int k = 1; k <= DFI_PHASES; k++) begin
        if (int'(comp_k) == k) begin
          comp_pair[j] = (j + k < DFI_PHASES) ? prev_r[(j+k)%DFI_PHASES] : cur[(j+k)%DFI_PHASES];
        end
      end
    end
    for (int beat = 0; beat < HALF_BEATS; beat++) begin
      for (int p = 0; p < NUM_DQ; p++) begin
        comp_data[beat*NUM_DQ+p] = comp_pair[beat/2][(beat%2)*NUM_PINS+p];
      end
      for (int c = 0; c < NUM_CB; c++) begin
        comp_check[c][beat] = comp_pair[beat/2][(beat%2)*NUM_PINS+NUM_DQ+c];
      end
    end
  end

  // Syndromes of each codeword beside the data move; half 0's are held until half 1's. An
  // injected read's half 0 does not enter (the syndrome unit then sees its half 1 alone).
  logic syn_in_valid;
  logic syn_valid;
  logic syn_order_err;

  always_comb begin
    syn_in_valid = comp && !(!comp_half && comp_info.inj);
  end

  ard_ecc_syn_ddr5 #(
    .CFG(CFG)
  ) u_syn (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (syn_in_valid),
    .i_half     (comp_half),
    .i_data     (comp_data),
    .i_check    (comp_check),
    .i_addr     (comp_info.addr),
    .i_fold_en  (i_fold_en),
    .o_valid    (syn_valid),
    .o_syndrome (o_syndrome),
    .o_nonzero  (o_nonzero),
    .o_order_err(syn_order_err)
  );

  // Line registers: half 0's data and mark wait for half 1; the line leaves with the syndromes.
  // The tags of the last two halves 0 are kept: when the syndrome unit reports a half 0 that met
  // a held one (o_order_err without a line, the cycle after that half 0), the held half's line
  // (the older tag) leaves marked, so that its read is answered by the missing-valid handling.
  logic            line_valid_r;
  logic [CW_W-1:0] h0_data_r;
  logic            h0_verr_r;
  tag_info_t       h0_info_r;
  // verilator lint_off UNUSEDSIGNAL
  // (a lost line leaves marked whatever its injection mark)
  tag_info_t       lost_info_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [CW_W-1:0] h1_data_r;
  tag_info_t       line_info_r;
  logic            line_verr_r;
  logic            comp_h0;
  logic            comp_h1;
  logic            order_lost;

  always_comb begin
    comp_h0 = comp && !comp_half;
    comp_h1 = comp && comp_half;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
    end else begin
      line_valid_r <= comp_h1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (comp_h0) begin
      h0_data_r   <= comp_data;
      h0_verr_r   <= comp_verr;
      h0_info_r   <= comp_info;
      lost_info_r <= h0_info_r;
    end
    if (comp_h1) begin
      h1_data_r   <= comp_data;
      line_info_r <= comp_info;
      line_verr_r <= comp_verr || h0_verr_r;
    end
  end

  // A lost line never meets a captured line: it follows a half 0's completion, a line follows a
  // half 1's, and at most one half completes per cycle.
  always_comb begin
    order_lost = syn_order_err && !syn_valid;
    o_valid    = line_valid_r || order_lost;
    o_data     = {h1_data_r, h0_data_r};
    o_verr     = line_verr_r || syn_order_err;
    o_rq_idx   = order_lost ? lost_info_r.rq_idx : line_info_r.rq_idx;
    o_kind     = order_lost ? lost_info_r.kind : line_info_r.kind;
    o_addr     = order_lost ? lost_info_r.addr : line_info_r.addr;
  end

  // Events.
  logic       rd_valid_err_r;
  logic [3:0] rd_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_err_r <= 1'b0;
      rd_beats_r     <= '0;
    end else begin
      rd_valid_err_r <= head_verr || tail_verr || extra_valid;
      rd_beats_r     <= 4'($countones(i_dfi_rddata_valid)) << 1;
    end
  end

  // A capture order fault is a read-data valid fault of the line it marks.
  assign o_rd_valid_err = rd_valid_err_r || syn_order_err;
  assign o_rd_beats     = rd_beats_r;

`ifndef SYNTHESIS
  // The tag FIFO holds at most the reads that the read-return credits allow.
  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_rd |-> tag_ready);
  a_tag_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(tag_count) <= RD_RET_CREDITS);
  // Supported read latency whenever a read is issued.
  a_rdlat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_rd |-> cfg_lat_ok_r)
  else $error("ard_rdret_cap_ddr5: trddata_en + tphy_rdlat above 120 phases");
  // The head's first data cycle lies ahead (a missed stamp would shift every later line).
  a_head_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tag_valid && !head_h1_r) |-> ((tag_head.due - now_r) < TS_W'(32)));
  // Reads do not overlap: the next read is not due while the head's half 1 starts, at most
  // one half completes per cycle and the phases of the starting and completing halves are
  // disjoint.
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_h1_r |=> !(tag_valid && (tag_head.due == now_r - TS_W'(1))));
  a_one_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(comp_head && comp_tail));
  a_phases_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_mask & tail_mask) == '0);
  // Halves pair up in order: the syndrome unit sees a capture order fault only for an injected
  // read (its half 1 alone, with the line), and the line register leaves together with its
  // syndromes.
  a_no_order_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    syn_order_err |-> (line_valid_r && line_info_r.inj));
  a_lost_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_lost |-> !line_valid_r);
  a_syn_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) syn_valid == line_valid_r);
  a_line_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_rq_idx, o_kind, o_addr, o_verr}
  ));
`endif

endmodule
