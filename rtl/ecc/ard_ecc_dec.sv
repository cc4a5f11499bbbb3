// ard_ecc_dec: correcting decoder of the read return path (errors and erasures, in order).
// Function: lines after the syndrome stage enter a line FIFO (LF_DEPTH entries, flops) in
// DRAM return order; a line with nonzero syndromes also enters the decode pipeline with the
// marks sampled at its acceptance. Pipeline (one line per cycle, in order):
//   E0 erasure locator Gamma of the marked devices (per-device constant, product of two at x4)
//   ET modified syndromes T = Gamma S mod x^8; residual = T_f..T_7 (f erasures)
//   BM key equation, 2 iterations per cycle: 8 - f iterations when f = 0 or residual nonzero
//      (slow path), none for erasures only; E0 loads it directly when f = 0 and ET is empty
//   C1 errata evaluator Omega = Lambda S mod x^8, degree check; C2 parallel Chien search
//   FO values and class (combinational), written into the line's FIFO entry
// The FIFO head leaves when it is clean or decoded; a clean line with an empty decoder passes
// in the same cycle. Lines behind a decoding line wait in the FIFO and then leave one per cycle.
// Latency added to a line (cycles, no older line): clean 0, erasures only 6, slow path with
// f = 4: 7, slow path without marks: 8. Throughput: erasures only one line per cycle, slow path
// one line per 4 cycles (f = 0) or 2 cycles (f = 4).
// Handshakes: valid/ready; o_ready depends on registered state only (FIFO room, E0 free).
module ard_ecc_dec
  import ard_pkg::*;
  import ard_ecc_pkg::*;
#(
  parameter cfg_t        CFG   = CFG_SERVER_RDIMM,
  parameter int unsigned TAG_W = 8                 // opaque per-line tag, returned with the line
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  // Lines after the syndrome stage, in DRAM return order
  input  logic                                i_valid,
  output logic                                o_ready,      // low while the slow path is busy
  input  logic [CFG.LINE_W-1:0]               i_data,       // received data, line layout
  input  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] i_syndrome,   // [j-1] = S_j, address folded
  input  line_addr_t                          i_addr,       // expected line address
  input  dev_mark_t                           i_mark,       // sampled when the line is accepted
  input  logic [TAG_W-1:0]                    i_tag,
  // Decoded lines, in the order they were accepted
  output logic                                o_valid,
  input  logic                                i_ready,      // may depend on o_class / o_tag
  output logic [CFG.LINE_W-1:0]               o_data,       // corrected (CLEAN/CE); else received
  output err_class_e                          o_class,
  output line_addr_t                          o_addr_rx,    // reconstructed received address
  output logic [MAX_CODE_LEN-1:0]             o_err_pos,    // bit p: position p corrected/located
  output logic [3:0]                          o_err_num,    // set bits of o_err_pos
  output logic [DEV_IDX_W-1:0]                o_err_dev,    // device of the located errors (CE)
  output logic [MAX_MARKS-1:0]                o_mark_used,  // marks applied as erasures
  output logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] o_syndrome,   // i_syndrome of this line
  output logic [TAG_W-1:0]                    o_tag
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_ecc_dec: unsupported configuration");
  end
  if ((CFG.CODE_N > MAX_CODE_LEN) || (CFG.NUM_DEV > (1 << DEV_IDX_W))) begin : g_width_check
    $error("ard_ecc_dec: code length or device count beyond the report fields");
  end
  if (TAG_W < 1) begin : g_tag_check
    $error("ard_ecc_dec: TAG_W must be at least 1");
  end

  // ---------------------------------------------------------------------------------------------
  // Names
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned DEV_W = CFG.DEV_W;
  localparam int unsigned NUM_DEV = CFG.NUM_DEV;
  localparam int unsigned LF_DEPTH = 8;  // covers the erasure path at one line per cycle
  localparam int unsigned IDX_W = $clog2(LF_DEPTH);
  localparam int unsigned CNT_W = $clog2(LF_DEPTH + 1);
  localparam int unsigned ERAS_W = 4;  // number of erasure positions, 0..8

  typedef loc_poly_t [NUM_DEV-1:0] dev_loc_t;
  function automatic dev_loc_t dev_locs();
    dev_loc_t t;
    for (int unsigned d = 0; d < NUM_DEV; d++) begin
      t[d] = dev_eras_loc(CFG.NUM_DQ, DEV_W, d);
    end
    return t;
  endfunction
  localparam dev_loc_t DEV_LOC = dev_locs();

  // A line in the decode pipeline: its FIFO entry and its marks.
  typedef struct packed {
    logic [IDX_W-1:0]                    idx;
    logic [MAX_MARKS-1:0]                used;
    logic [MAX_MARKS-1:0][DEV_IDX_W-1:0] dev;
    logic [ERAS_W-1:0]                   num_eras;
  } side_t;

  typedef struct packed {
    side_t     side;
    syn_poly_t syn;
  } bm_side_t;

  // One line-FIFO entry.
  typedef struct packed {
    err_class_e                          cls;
    logic [LINE_W-1:0]                   data;
    line_addr_t                          addr_rx;
    syn_poly_t                           syn;
    logic [TAG_W-1:0]                    tag;
    logic [MAX_CODE_LEN-1:0]             err_pos;
    logic [3:0]                          err_num;
    logic [DEV_IDX_W-1:0]                err_dev;
    logic [MAX_MARKS-1:0]                mark_used;
  } entry_t;

  // ---------------------------------------------------------------------------------------------
  // Input: clean test, marks, erasure locator
  // ---------------------------------------------------------------------------------------------
  logic                                in_clean;
  logic [MAX_MARKS-1:0]                in_used;
  logic [ERAS_W-1:0]                   in_num_eras;
  loc_poly_t                           in_loc_a;
  loc_poly_t                           in_loc_b;
  loc_poly_t                           in_gamma;

  // A mark is applied when valid and naming a device of the channel; at x8 only mark 0; a
  // second mark naming the first mark's device is ignored.
  always_comb begin
    in_clean   = i_syndrome == '0;
    in_used[0] = i_mark.valid[0] && (int'(i_mark.dev[0]) < NUM_DEV);
    in_used[1] = (DEV_W == 4) && i_mark.valid[1] && (int'(i_mark.dev[1]) < NUM_DEV)
              && !(in_used[0] && (i_mark.dev[1] == i_mark.dev[0]));
    in_num_eras = ERAS_W'(DEV_W) * ERAS_W'($countones(in_used));
  end

  // Gamma = Gamma_a Gamma_b, each the constant locator of one marked device (1 when unused):
  // (DEV_W + 1)^2 general multiplies at x4; at x8 Gamma_b = 1.
  always_comb begin
    in_loc_a    = '0;
    in_loc_a[0] = 8'h01;
    in_loc_b    = '0;
    in_loc_b[0] = 8'h01;
    for (int d = 0; d < NUM_DEV; d++) begin
      if (in_used[0] && (int'(i_mark.dev[0]) == d)) begin
        in_loc_a = DEV_LOC[d];
      end
      if (in_used[1] && (int'(i_mark.dev[1]) == d)) begin
        in_loc_b = DEV_LOC[d];
      end
    end
    in_gamma = '0;
    for (int i = 0; i <= DEV_W; i++) begin
      for (int j = 0; j <= DEV_W; j++) begin
        if (i + j < LOC_N) begin
          in_gamma[i+j] ^= (DEV_W == 4) ?
              gf_mul(in_loc_a[i], in_loc_b[j]) : ((j == 0) ? in_loc_a[i] : '0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Line FIFO control
  // ---------------------------------------------------------------------------------------------
  entry_t [LF_DEPTH-1:0]    lf_r;
  logic   [LF_DEPTH-1:0]    lf_done_r;   // entry decoded (or clean): may leave
  logic   [IDX_W-1:0]       wptr_r;
  logic   [IDX_W-1:0]       rptr_r;
  logic   [CNT_W-1:0]       count_r;
  logic                     lf_full;
  logic                     e0_free;
  logic                     bypass;
  logic                     accept;
  logic                     push;
  logic                     pop;
  logic                     dec_in;      // accepted line enters the decode pipeline
  entry_t                   head;
  entry_t                   push_entry;

  always_comb begin
    lf_full = count_r == CNT_W'(LF_DEPTH);
    o_ready = !lf_full && e0_free;
    accept  = i_valid && o_ready;
    bypass  = i_valid && in_clean && (count_r == '0);
    push    = accept && !(bypass && i_ready);
    dec_in  = accept && !in_clean;
    head    = lf_r[rptr_r];
    pop     = (count_r != '0) && lf_done_r[rptr_r] && i_ready;
  end

  always_comb begin
    push_entry.cls       = ERR_NONE;
    push_entry.data      = i_data;
    push_entry.addr_rx   = i_addr;
    push_entry.syn       = i_syndrome;
    push_entry.tag       = i_tag;
    push_entry.err_pos   = '0;
    push_entry.err_num   = '0;
    push_entry.err_dev   = '0;
    push_entry.mark_used = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // E0 and ET stages; BM load
  // ---------------------------------------------------------------------------------------------
  logic              e0_valid_r;
  side_t             e0_side_r;
  syn_poly_t         e0_syn_r;
  loc_poly_t         e0_gamma_r;
  logic              et_valid_r;
  side_t             et_side_r;
  syn_poly_t         et_syn_r;
  syn_poly_t         et_t_r;
  loc_poly_t         et_gamma_r;
  side_t             in_side;
  syn_poly_t         et_t_nxt;
  logic              bm_can_load;
  logic              bm_load_et;
  logic              bm_load_e0;
  logic              et_free;
  logic              e0_to_et;
  logic              et_resid;
  logic              et_slow;
  syn_poly_t         bm_delta;
  loc_poly_t         bm_lambda;
  logic [2:0]        bm_iters;
  bm_side_t          bm_side_in;

  always_comb begin
    in_side.idx      = wptr_r;
    in_side.used     = in_used;
    in_side.dev      = i_mark.dev;
    in_side.num_eras = in_num_eras;
  end

  always_comb begin
    bm_load_et = et_valid_r && bm_can_load;
    bm_load_e0 = !et_valid_r && e0_valid_r && (e0_side_r.num_eras == '0) && bm_can_load;
    et_free    = !et_valid_r || bm_load_et;
    e0_to_et   = e0_valid_r && !bm_load_e0 && et_free;
    e0_free    = !e0_valid_r || bm_load_e0 || e0_to_et;
    et_t_nxt   = loc_syn_mul(e0_gamma_r, e0_syn_r);
  end

  // Residual check: T_f..T_7 are the modified syndromes of the errors outside the erasures.
  always_comb begin
    et_resid = 1'b0;
    for (int k = 0; k < NUM_CHECK_SYM; k++) begin
      if (k >= int'(et_side_r.num_eras)) begin
        et_resid |= et_t_r[k] != '0;
      end
    end
    et_slow = (et_side_r.num_eras == '0) || et_resid;
  end

  // BM initial values: from ET, d = T_f.. (shifted down by f), lambda = Gamma, 8 - f
  // iterations on the slow path; from E0 (no marks), d = S, lambda = 1, 8 iterations.
  always_comb begin
    bm_delta = '0;
    for (int i = 0; i < NUM_CHECK_SYM; i++) begin
      for (int ff = 0; ff <= NUM_CHECK_SYM; ff += DEV_W) begin
        if ((int'(et_side_r.num_eras) == ff) && (i + ff < NUM_CHECK_SYM)) begin
          bm_delta[i] = et_t_r[(i+ff)%NUM_CHECK_SYM];
        end
      end
    end
    if (bm_load_et) begin
      bm_lambda       = et_gamma_r;
      bm_iters        = et_slow ? 3'((NUM_CHECK_SYM - int'(et_side_r.num_eras)) / 2) : '0;
      bm_side_in.side = et_side_r;
      bm_side_in.syn  = et_syn_r;
    end else begin
      bm_delta        = e0_syn_r;
      bm_lambda       = e0_gamma_r;
      bm_iters        = 3'(NUM_CHECK_SYM / 2);
      bm_side_in.side = e0_side_r;
      bm_side_in.syn  = e0_syn_r;
    end
  end

  // Datapath registers: enable, no reset.
  always_ff @(posedge i_clk) begin
    if (dec_in) begin
      e0_side_r  <= in_side;
      e0_syn_r   <= i_syndrome;
      e0_gamma_r <= in_gamma;
    end
    if (e0_to_et) begin
      et_side_r  <= e0_side_r;
      et_syn_r   <= e0_syn_r;
      et_t_r     <= et_t_nxt;
      et_gamma_r <= e0_gamma_r;
    end
  end

  // Control state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e0_valid_r <= 1'b0;
      et_valid_r <= 1'b0;
    end else begin
      e0_valid_r <= dec_in || (e0_valid_r && !e0_free);
      et_valid_r <= e0_to_et || (et_valid_r && !bm_load_et);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Key equation, evaluator, Chien search, values and class
  // ---------------------------------------------------------------------------------------------
  logic                               bm_done;
  loc_poly_t                          bm_lambda_out;
  bm_side_t                           bm_side_out;
  logic                               ch_valid;
  logic [CFG.CODE_N-1:0]              ch_root;
  logic [CFG.CODE_N-1:0][SYM_W-1:0]   ch_lam_odd;
  logic [CFG.CODE_N-1:0][SYM_W-1:0]   ch_xom;
  logic [3:0]                         ch_deg;
  logic                               ch_deg_ok;
  logic [DEV_IDX_W-1:0]               ch_loc_dev;
  // verilator lint_off UNUSEDSIGNAL
  // (the number of erasures is used by the degree check inside the Chien stage)
  side_t                              ch_side;
  // verilator lint_on UNUSEDSIGNAL
  err_class_e                         fo_class;
  logic [LINE_W-1:0]                  fo_corr;
  logic [LINE_ADDR_W-1:0]             fo_addr_delta;
  logic [MAX_CODE_LEN-1:0]            fo_err_pos;
  logic [3:0]                         fo_err_num;
  logic [DEV_IDX_W-1:0]               fo_err_dev;

  ard_ecc_dec_bm #(
    .SIDE_W($bits(bm_side_t))
  ) u_bm (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_load     (bm_load_et || bm_load_e0),
    .o_can_load (bm_can_load),
    .i_delta    (bm_delta),
    .i_lambda   (bm_lambda),
    .i_iters    (bm_iters),
    .i_side     (bm_side_in),
    .o_done     (bm_done),
    .o_lambda   (bm_lambda_out),
    .o_side     (bm_side_out)
  );

  ard_ecc_dec_chien #(
    .CFG    (CFG),
    .SIDE_W ($bits(side_t))
  ) u_chien (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (bm_done),
    .i_lambda   (bm_lambda_out),
    .i_syndrome (bm_side_out.syn),
    .i_num_eras (bm_side_out.side.num_eras),
    .i_mark_used(bm_side_out.side.used),
    .i_mark_dev (bm_side_out.side.dev),
    .i_side     (bm_side_out.side),
    .o_valid    (ch_valid),
    .o_root     (ch_root),
    .o_lam_odd  (ch_lam_odd),
    .o_xom      (ch_xom),
    .o_deg      (ch_deg),
    .o_deg_ok   (ch_deg_ok),
    .o_loc_dev  (ch_loc_dev),
    .o_side     (ch_side)
  );

  ard_ecc_dec_fo #(
    .CFG(CFG)
  ) u_fo (
    .i_root       (ch_root),
    .i_lam_odd    (ch_lam_odd),
    .i_xom        (ch_xom),
    .i_deg        (ch_deg),
    .i_deg_ok     (ch_deg_ok),
    .i_loc_dev    (ch_loc_dev),
    .i_mark_used  (ch_side.used),
    .i_mark_dev   (ch_side.dev),
    .o_class      (fo_class),
    .o_corr       (fo_corr),
    .o_addr_delta (fo_addr_delta),
    .o_err_pos    (fo_err_pos),
    .o_err_num    (fo_err_num),
    .o_err_dev    (fo_err_dev)
  );

  // ---------------------------------------------------------------------------------------------
  // Line FIFO storage: push at the tail, decode result into the line's entry, pop at the head
  // ---------------------------------------------------------------------------------------------
  logic [LF_DEPTH-1:0] lf_done_nxt;

  always_comb begin
    lf_done_nxt = lf_done_r;
    if (ch_valid) begin
      lf_done_nxt[ch_side.idx] = 1'b1;
    end
    if (push) begin
      lf_done_nxt[wptr_r] = in_clean;
    end
  end

  // Datapath registers: enable, no reset. The decode result XORs the corrections onto the
  // entry's received data and address.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < LF_DEPTH; e++) begin
      if (push && (int'(wptr_r) == e)) begin
        lf_r[e] <= push_entry;
      end else if (ch_valid && (int'(ch_side.idx) == e)) begin
        lf_r[e].cls       <= fo_class;
        lf_r[e].data      <= lf_r[e].data ^ fo_corr;
        lf_r[e].addr_rx   <= lf_r[e].addr_rx ^ fo_addr_delta;
        lf_r[e].err_pos   <= fo_err_pos;
        lf_r[e].err_num   <= fo_err_num;
        lf_r[e].err_dev   <= fo_err_dev;
        lf_r[e].mark_used <= ch_side.used;
      end
    end
  end

  // Control state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lf_done_r <= '0;
      wptr_r    <= '0;
      rptr_r    <= '0;
      count_r   <= '0;
    end else begin
      lf_done_r <= lf_done_nxt;
      wptr_r    <= wptr_r + IDX_W'(push);
      rptr_r    <= rptr_r + IDX_W'(pop);
      count_r   <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output: FIFO head, or the input line on the bypass
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    if (count_r == '0) begin
      o_valid     = bypass;
      o_data      = i_data;
      o_class     = ERR_NONE;
      o_addr_rx   = i_addr;
      o_err_pos   = '0;
      o_err_num   = '0;
      o_err_dev   = '0;
      o_mark_used = '0;
      o_syndrome  = i_syndrome;
      o_tag       = i_tag;
    end else begin
      o_valid     = lf_done_r[rptr_r];
      o_data      = head.data;
      o_class     = head.cls;
      o_addr_rx   = head.addr_rx;
      o_err_pos   = head.err_pos;
      o_err_num   = head.err_num;
      o_err_dev   = head.err_dev;
      o_mark_used = head.mark_used;
      o_syndrome  = head.syn;
      o_tag       = head.tag;
    end
  end

`ifndef SYNTHESIS
  // The FIFO never overflows and a decode result never lands on a free or finished entry.
  a_lf_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= LF_DEPTH);
  a_lf_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !lf_full);
  a_result_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ch_valid |-> !lf_done_r[ch_side.idx] && !(push && (wptr_r == ch_side.idx)));
  // Only the oldest lines are in the FIFO: a line enters the pipeline only with an entry.
  a_dec_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_in |-> push);
  // BM loads from exactly one source.
  a_bm_one_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bm_load_et && bm_load_e0));
  // Output stable while not taken.
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  ) && $stable(
      o_tag
  ) && $stable(
      o_class
  )));
  // Never corrected data without a decode: a clean class has zero syndromes.
  a_clean_is_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && (o_class == ERR_NONE)) |-> (o_syndrome == '0));
`endif

endmodule
