// ard_rdret_dec: read capture, syndromes, holding FIFO and decoder of the DDR4 read return path.
// Function: tag FIFO of issued reads (entry, kind, port, slot, RMW entry, address parity check,
// expected phases); capture of the 8 beats of each read at lat = ph + trddata_en + tphy_rdlat
// phases after the start of the cycle after the RD (cycle c+1+lat/4, phase lat%4), across
// controller-cycle boundaries, checked against dfi_rddata_valid (a missing valid marks the
// line, never shifts it); syndromes with the expected line address folded in, computed in the
// capture stage; the in-order holding FIFO (ard_rdret_hold); the correcting decoder
// (ard_ecc_dec, marks sampled when a line enters it). A line with a missing valid, and every
// line with ecc_en low, passes the decoder as clean (its data is not used).
// Latency: last data phase in cycle X: capture and syndromes registered at the end of X, the
// line at the output in X+1 for a clean line with nothing queued ahead; a decoded line 6
// (erasures only) to 8 (slow path) cycles later.
// Handshakes: DFI read data is never backpressured (the scheduler's RD_RET_CREDITS cover the
// tag FIFO, the capture stage, the holding FIFO and the decoder); decoded lines valid/ready,
// i_ready may depend on the outputs but not on o_valid (the decoder's bypass).
module ard_rdret_dec
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // (the capture reads trddata_en and tphy_rdlat of the DFI settings and ecc_en and
  // addr_fold_en of the ECC settings)
  input  dfi_cfg_t                            i_dfi,
  input  ecc_cfg_t                            i_ecc,
  // verilator lint_on UNUSEDSIGNAL
  // Devices marked failed, sampled by the decoder when a line enters it
  input  dev_mark_t                           i_dev_mark,
  // Issued column commands and the read-queue entry of a RD/RDA (looked up in its cycle)
  input  col_cmd_t                            i_col_cmd,
  input  rd_kind_e                            i_lookup_kind,
  input  logic [CFG.PORT_W-1:0]               i_lookup_port,
  input  logic [CFG.SLOT_W-1:0]               i_lookup_slot,
  input  logic [CFG.WQ_IDX_W-1:0]             i_lookup_wq_idx,
  input  logic [LINE_ADDR_PAR_W-1:0]          i_lookup_addr_par,
  // DFI read data
  input  logic [CFG.DFI_DATA_W-1:0]           i_dfi_rddata,
  input  logic [DFI_PHASES-1:0]               i_dfi_rddata_valid,
  // Decoded lines, in DRAM return order, with their tag
  output logic                                o_valid,
  input  logic                                i_ready,
  output logic [CFG.LINE_W-1:0]               o_data,
  output err_class_e                          o_class,
  output line_addr_t                          o_addr_rx,
  output logic [MAX_CODE_LEN-1:0]             o_err_pos,
  output logic [3:0]                          o_err_num,
  output logic [DEV_IDX_W-1:0]                o_err_dev,
  output logic [MAX_MARKS-1:0]                o_mark_used,
  output logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] o_syndrome,
  output logic [CFG.RQ_IDX_W-1:0]             o_qidx,
  output rd_kind_e                            o_kind,
  output logic [CFG.PORT_W-1:0]               o_port,
  output logic [CFG.SLOT_W-1:0]               o_slot,
  output logic [CFG.WQ_IDX_W-1:0]             o_wq_idx,
  output line_addr_t                          o_addr,      // expected line address
  output logic                                o_verr,      // missing dfi_rddata_valid
  output logic                                o_addr_err,  // command address parity (ecc_en)
  // Events
  output logic                                o_rd_valid_err,
  output logic [3:0]                          o_rd_beats   // data beats this cycle
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_rdret_dec: unsupported configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Names
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned NUM_DQ = CFG.NUM_DQ;
  localparam int unsigned NUM_PINS = CFG.NUM_PINS;
  localparam int unsigned RIW = CFG.RQ_IDX_W;
  localparam int unsigned PAIR_W = 2 * NUM_PINS;  // two beats on one DFI phase
  localparam int unsigned TS_W = 6;  // cycle stamp of the first data cycle
  localparam int unsigned OFS_W = 5;  // RD to first data cycle, 1..31
  localparam int unsigned MAX_LAT = 4 * 30 + 3;  // lat/4 + 1 <= 31

  typedef struct packed {
    logic [RIW-1:0]             qidx;
    rd_kind_e                   kind;
    logic [CFG.PORT_W-1:0]      port;
    logic [CFG.SLOT_W-1:0]      slot;
    logic [CFG.WQ_IDX_W-1:0]    wq_idx;
    line_addr_t                 addr;
    logic                       addr_err;  // command address parity differs from the entry's
  } tag_info_t;

  typedef struct packed {
    tag_info_t                  info;
    logic [PHASE_W-1:0]         sp;        // first data phase
    logic [TS_W-1:0]            due;       // first data cycle
  } tag_t;

  // What the decoder carries with a line (its tag).
  typedef struct packed {
    logic [RIW-1:0]             qidx;
    rd_kind_e                   kind;
    logic [CFG.PORT_W-1:0]      port;
    logic [CFG.SLOT_W-1:0]      slot;
    logic [CFG.WQ_IDX_W-1:0]    wq_idx;
    line_addr_t                 addr;
    logic                       verr;      // missing dfi_rddata_valid on its phases
    logic                       addr_err;  // command address parity differs (ecc_en)
  } dec_tag_t;

  // A captured line on its way through the holding FIFO.
  typedef struct packed {
    dec_tag_t                            tag;
    logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] syndrome;  // zero with ecc_en low or verr
    logic [LINE_W-1:0]                   data;
  } line_t;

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
    base           = {1'b0, i_dfi.trddata_en} + {1'b0, i_dfi.tphy_rdlat};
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
  // Tag FIFO: one tag per RD/RDA, looked up in the read queue in the cycle of the command
  // ---------------------------------------------------------------------------------------------
  logic [TS_W-1:0] now_r;
  logic            cmd_rd;
  tag_t            tag_in;
  tag_t            tag_head;
  logic            tag_ready;
  logic            tag_valid;
  logic            tag_pop;
  logic [$clog2(RD_RET_CREDITS+1)-1:0] tag_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + TS_W'(1);
    end
  end


  always_comb begin
    cmd_rd          = i_col_cmd.valid && is_rd_cmd(i_col_cmd.cmd);
    tag_in.info.qidx     = i_col_cmd.qidx[RIW-1:0];
    tag_in.info.kind     = i_lookup_kind;
    tag_in.info.port     = i_lookup_port;
    tag_in.info.slot     = i_lookup_slot;
    tag_in.info.wq_idx   = i_lookup_wq_idx;
    tag_in.info.addr     = i_col_cmd.addr;
    tag_in.info.addr_err = line_addr_par(i_col_cmd.addr) != i_lookup_addr_par;
    tag_in.sp       = cfg_sp_r[i_col_cmd.phase];
    tag_in.due      = now_r + TS_W'(cfg_ofs_r[i_col_cmd.phase]);
  end

  ard_sync_fifo #(
    .WIDTH ($bits(tag_t)),
    .DEPTH (RD_RET_CREDITS)
  ) u_tag_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (cmd_rd),
    .o_ready (tag_ready),
    .i_data  (tag_in),
    .o_valid (tag_valid),
    .i_ready (tag_pop),
    .o_data  (tag_head),
    .o_count (tag_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Capture. A read whose first phase sp is not 0 starts in one cycle (phases sp..3, kept in
  // the previous-cycle register) and completes in the next (phases 0..sp-1); at most one read
  // starts and one completes per cycle because bursts do not overlap.
  // ---------------------------------------------------------------------------------------------
  logic                              head_due;
  logic [DFI_PHASES-1:0]             head_mask;
  logic [DFI_PHASES-1:0]             tail_mask;
  logic [DFI_PHASES-1:0]             exp_valid;
  logic                              head_verr;
  logic                              tail_verr;
  logic                              extra_valid;
  logic                              comp_head;   // head read completes in this cycle (sp = 0)
  logic                              comp_tail;   // started read completes in this cycle
  logic                              comp;
  tag_info_t                         comp_tag;
  logic                              comp_verr;
  logic [PHASE_W:0]                  comp_k;      // pair j comes from phase j + k (>= 4: now)

  logic                              tail_valid_r;
  tag_info_t                         tail_info_r;
  logic [PHASE_W-1:0]                tail_sp_r;
  logic                              tail_verr_r;
  logic [DFI_PHASES-1:0][PAIR_W-1:0] prev_r;
  logic [DFI_PHASES-1:0][PAIR_W-1:0] cur;

  always_comb begin
    cur         = i_dfi_rddata;
    head_due    = tag_valid && (tag_head.due == now_r);
    head_mask   = head_due ? phases_from(tag_head.sp) : '0;
    tail_mask   = tail_valid_r ? ~phases_from(tail_sp_r) : '0;
    exp_valid   = head_mask | tail_mask;
    head_verr   = (i_dfi_rddata_valid & head_mask) != head_mask;
    tail_verr   = (i_dfi_rddata_valid & tail_mask) != tail_mask;
    extra_valid = (i_dfi_rddata_valid & ~exp_valid) != '0;
    tag_pop     = head_due;
    comp_head   = head_due && (tag_head.sp == '0);
    comp_tail   = tail_valid_r;
    comp        = comp_head || comp_tail;
    comp_tag    = comp_tail ? tail_info_r : tag_head.info;
    comp_verr   = comp_tail ? (tail_verr_r || tail_verr) : head_verr;
    comp_k      = comp_tail ? {1'b0, tail_sp_r} : (PHASE_W + 1)'(DFI_PHASES);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_valid_r <= 1'b0;
    end else begin
      tail_valid_r <= head_due && (tag_head.sp != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_due && (tag_head.sp != '0)) begin
      tail_info_r <= tag_head.info;
      tail_sp_r   <= tag_head.sp;
      tail_verr_r <= head_verr;
      prev_r      <= cur;
    end
  end

  // Assemble the line: pair j is from the previous cycle's phase j + k when j + k < 4, else
  // from this cycle's phase j + k - 4.
  logic [DFI_PHASES-1:0][PAIR_W-1:0]   comp_pair;
  logic [LINE_W-1:0]                   comp_data;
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
    for (int beat = 0; beat < BURST_BEATS; beat++) begin
      for (int p = 0; p < NUM_DQ; p++) begin
        comp_data[beat*NUM_DQ+p] = comp_pair[beat/2][(beat%2)*NUM_PINS+p];
      end
      for (int c = 0; c < NUM_CB; c++) begin
        comp_check[c][beat] = comp_pair[beat/2][(beat%2)*NUM_PINS+NUM_DQ+c];
      end
    end
  end

  // Syndromes beside the data move, one registered stage.
  logic                                syn_valid;
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] syn;
  // verilator lint_off UNUSEDSIGNAL
  // (the decoder tests the syndromes itself)
  logic                                syn_nonzero;
  // verilator lint_on UNUSEDSIGNAL

  ard_ecc_syn #(
    .CFG(CFG)
  ) u_syn (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (comp),
    .i_data     (comp_data),
    .i_check    (comp_check),
    .i_addr     (comp_tag.addr),
    .i_fold_en  (i_ecc.addr_fold_en),
    .o_valid    (syn_valid),
    .o_syndrome (syn),
    .o_nonzero  (syn_nonzero)
  );

  logic              cap_valid_r;
  tag_info_t         cap_tag_r;
  logic              cap_verr_r;
  logic [LINE_W-1:0] cap_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
    end else begin
      cap_valid_r <= comp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (comp) begin
      cap_tag_r  <= comp_tag;
      cap_verr_r <= comp_verr;
      cap_data_r <= comp_data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Holding FIFO and decoder. A line with a missing valid goes through the decoder as clean
  // (its data is not used); so does every line with ecc_en low.
  // ---------------------------------------------------------------------------------------------
  line_t cap_line;
  line_t hold_line;
  logic  hold_valid;
  logic  hold_ready;

  always_comb begin
    cap_line.tag.qidx     = cap_tag_r.qidx;
    cap_line.tag.kind     = cap_tag_r.kind;
    cap_line.tag.port     = cap_tag_r.port;
    cap_line.tag.slot     = cap_tag_r.slot;
    cap_line.tag.wq_idx   = cap_tag_r.wq_idx;
    cap_line.tag.addr     = cap_tag_r.addr;
    cap_line.tag.verr     = cap_verr_r;
    cap_line.tag.addr_err = i_ecc.ecc_en && cap_tag_r.addr_err;
    cap_line.syndrome     = (i_ecc.ecc_en && !cap_verr_r) ? syn : '0;
    cap_line.data         = cap_data_r;
  end

  ard_rdret_hold #(
    .WIDTH ($bits(line_t)),
    .DEPTH (RD_RET_CREDITS)
  ) u_hold (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (cap_valid_r),
    .i_data  (cap_line),
    .o_valid (hold_valid),
    .i_ready (hold_ready),
    .o_data  (hold_line)
  );

  dec_tag_t out_tag;

  ard_ecc_dec #(
    .CFG   (CFG),
    .TAG_W ($bits(dec_tag_t))
  ) u_dec (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (hold_valid),
    .o_ready     (hold_ready),
    .i_data      (hold_line.data),
    .i_syndrome  (hold_line.syndrome),
    .i_addr      (hold_line.tag.addr),
    .i_mark      (i_dev_mark),
    .i_tag       (hold_line.tag),
    .o_valid     (o_valid),
    .i_ready     (i_ready),
    .o_data      (o_data),
    .o_class     (o_class),
    .o_addr_rx   (o_addr_rx),
    .o_err_pos   (o_err_pos),
    .o_err_num   (o_err_num),
    .o_err_dev   (o_err_dev),
    .o_mark_used (o_mark_used),
    .o_syndrome  (o_syndrome),
    .o_tag       (out_tag)
  );

  always_comb begin
    o_qidx     = out_tag.qidx;
    o_kind     = out_tag.kind;
    o_port     = out_tag.port;
    o_slot     = out_tag.slot;
    o_wq_idx   = out_tag.wq_idx;
    o_addr     = out_tag.addr;
    o_verr     = out_tag.verr;
    o_addr_err = out_tag.addr_err;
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

  assign o_rd_valid_err = rd_valid_err_r;
  assign o_rd_beats     = rd_beats_r;

`ifndef SYNTHESIS
  // The read-return credits keep the tag FIFO from overflowing.
  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_rd |-> tag_ready);
  a_tag_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(tag_count) <= RD_RET_CREDITS);
  // Supported read latency whenever a read is issued.
  a_rdlat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_rd |-> cfg_lat_ok_r)
  else $error("ard_rdret_dec: trddata_en + tphy_rdlat above 120 phases");
  // The head's first data cycle lies ahead (a missed stamp would shift every later line).
  a_head_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_valid |-> ((tag_head.due - now_r) < TS_W'(32)));
  // Bursts do not overlap: at most one completion per cycle, phases disjoint.
  a_one_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(comp_head && comp_tail));
  a_phases_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_mask & tail_mask) == '0);
  // The syndrome stage lines up with the capture register.
  a_syn_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) syn_valid == cap_valid_r);
  // A decoded line never carries the pending class.
  a_no_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_class != ERR_PEND));
`endif

endmodule
