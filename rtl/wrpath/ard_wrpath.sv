// ard_wrpath: write path.
// Function: write buffer (one row per write-queue entry) in a 1R1W RAM, rows of data, byte mask
// and byte parity under SEC-DED (72,64) per 64-bit word; poison, line-address parity and row
// valid per entry in flops. Write-buffer operations (new line, merge under the byte mask, newer
// bytes win) come through a WBUF_OP_CREDITS-entry FIFO, RMW old lines from ard_rdret through a
// one-line buffer (old bytes only where the mask is clear); both share a read, correct and
// merge, write pipeline. Forwarding requests (FWD_CREDITS-entry FIFO) read, correct and check
// the line and hand it to ard_rdret (ard_wrpath_fwd). Every WR/WRA becomes DFI write data in
// ard_wrpath_wdata (DDR4: a BL8 burst in one cycle) or ard_wrpath_wdata_ddr5 (DDR5: a BL16
// burst of two codewords over two cycles, one write-buffer read per line).
// Latency: operation accepted in cycle t: RAM read t, merge t+1, RAM write t+2, o_op_done and
// o_whole_set t+3 (later while the read port or a same-row operation blocks it). Forward: read
// t, correct t+1, parity check t+2, o_fwd_line_valid from t+3. Write data: see
// ard_wrpath_wdata and ard_wrpath_wdata_ddr5 (smallest tphy_wrlat 12).
// RAM read port priority: DFI write data, then merges and RMW merges, then forwards.
// Handshakes: operations and forwarding requests are credited by ard_arb (never refused);
// o_op_done once per operation in order, o_fwd_done once per forwarded line when ard_rdret
// takes it; forwarded lines and RMW lines valid/ready.
module ard_wrpath
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ddr5_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // (the write path reads tphy_wrlat and wr_crc_en of the DFI settings and addr_fold_en of the
  // ECC settings)
  input  dfi_cfg_t                                  i_dfi,
  input  ecc_cfg_t                                  i_ecc,
  // (DDR5 only: the subchannel index of this channel, a constant)
  input  logic                                      i_subch,
  // verilator lint_on UNUSEDSIGNAL
  input  inject_cfg_t                               i_inject,
  // Write-buffer operations from ard_arb
  input  logic                                      i_op_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                   i_op_idx,
  input  logic                                      i_op_merge,
  input  logic [CFG.LINE_W-1:0]                     i_op_data,
  input  logic [CFG.LINE_BYTES-1:0]                 i_op_mask,
  input  logic [CFG.LINE_BYTES-1:0]                 i_op_par,
  input  logic [LINE_ADDR_PAR_W-1:0]                i_op_addr_par,
  input  logic                                      i_op_poison,
  output logic                                      o_op_done,
  // Forwarding requests from ard_arb
  input  logic                                      i_fwd_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                   i_fwd_idx,
  input  logic [CFG.PORT_W-1:0]                     i_fwd_port,
  input  logic [CFG.SLOT_W-1:0]                     i_fwd_slot,
  output logic                                      o_fwd_done,
  // Forwarded lines to ard_rdret
  output logic                                      o_fwd_line_valid,
  input  logic                                      i_fwd_line_ready,
  output logic [CFG.PORT_W-1:0]                     o_fwd_line_port,
  output logic [CFG.SLOT_W-1:0]                     o_fwd_line_slot,
  output logic [CFG.LINE_W-1:0]                     o_fwd_line_data,
  output logic                                      o_fwd_line_err,    // poisoned or SEC-DED UE
  // RMW old lines from ard_rdret
  input  logic                                      i_rmw_valid,
  output logic                                      o_rmw_ready,
  input  logic [CFG.WQ_IDX_W-1:0]                   i_rmw_idx,
  input  logic [CFG.LINE_W-1:0]                     i_rmw_data,
  input  logic                                      i_rmw_ue,
  // Whole-line notification to ard_wrq
  output logic                                      o_whole_set_valid,
  output logic [CFG.WQ_IDX_W-1:0]                   o_whole_set_idx,
  // RMW merge done (the old line of the entry is merged or, for a whole row, discarded)
  output logic                                      o_rmw_done_valid,
  output logic [CFG.WQ_IDX_W-1:0]                   o_rmw_done_idx,
  // Issued column commands (the scheduler's registered output) and write retire
  input  col_cmd_t                                  i_col_cmd,
  input  logic                                      i_retire_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                   i_retire_idx,
  // DFI write data
  output logic [CFG.DFI_DATA_W-1:0]                 o_dfi_wrdata,
  output logic [DFI_PHASES-1:0]                     o_dfi_wrdata_en,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0]  o_dfi_wrdata_cs_n,
  // Events
  output logic                                      o_wbuf_ce,
  output logic                                      o_wbuf_ue,
  output logic                                      o_enc_par_err,
  output logic                                      o_subch_err,      // DDR5: line not written
  output logic [3:0]                                o_wr_beats        // data beats this cycle
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_wrpath: unsupported configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Names
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned LB = CFG.LINE_BYTES;
  localparam int unsigned IDX_W = CFG.WQ_IDX_W;
  localparam int unsigned DEPTH = CFG.WRQ_DEPTH;
  localparam int unsigned META_W = ((2 * LB + 63) / 64) * 64;
  localparam int unsigned WBUF_ROW_W = ((LINE_W + META_W) / 64) * 72;

  typedef enum logic [1:0] {
    OP_NEW   = 2'd0,  // new line: no read, bytes outside the mask are zero
    OP_MERGE = 2'd1,  // merge: incoming bytes win under the incoming mask
    OP_RMW   = 2'd2   // RMW: old DRAM bytes fill where the stored mask is clear
  } op_kind_e;

  typedef struct packed {
    logic [IDX_W-1:0]           idx;
    logic                       merge;
    logic [LINE_W-1:0]          data;
    logic [LB-1:0]              mask;
    logic [LB-1:0]              par;
    logic [LINE_ADDR_PAR_W-1:0] addr_par;
    logic                       poison;
  } op_ent_t;


  function automatic logic [LB-1:0] byte_parity(input logic [LINE_W-1:0] data);
    logic [LB-1:0] par;
    for (int k = 0; k < LB; k++) begin
      par[k] = ^data[8*k+:8];
    end
    return par;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Per-row state in flops
  // ---------------------------------------------------------------------------------------------
  logic [DEPTH-1:0]                       row_valid_r;
  logic [DEPTH-1:0]                       row_poison_r;
  logic [DEPTH-1:0][LINE_ADDR_PAR_W-1:0]  row_addr_par_r;

  // ---------------------------------------------------------------------------------------------
  // RAM and the shared row decoder
  // ---------------------------------------------------------------------------------------------
  logic                 ram_ren;
  logic [IDX_W-1:0]     ram_raddr;
  logic [WBUF_ROW_W-1:0] ram_rdata;
  logic                 ram_wen;
  logic [IDX_W-1:0]     ram_waddr;
  logic [WBUF_ROW_W-1:0] ram_wdata;
  logic [LINE_W-1:0]    dec_data;
  logic [LB-1:0]        dec_mask;
  logic [LB-1:0]        dec_par;
  logic                 dec_ce;
  logic                 dec_ue;
  logic                 rd_valid_r;   // ram_rdata holds the row read in the previous cycle

  ard_ram_1r1w #(
    .WIDTH (WBUF_ROW_W),
    .DEPTH (DEPTH)
  ) u_ram (
    .i_clk   (i_clk),
    .i_wen   (ram_wen),
    .i_waddr (ram_waddr),
    .i_wdata (ram_wdata),
    .i_ren   (ram_ren),
    .i_raddr (ram_raddr),
    .o_rdata (ram_rdata)
  );

  ard_wrpath_row_dec #(
    .CFG(CFG)
  ) u_row_dec (
    .i_row  (ram_rdata),
    .o_data (dec_data),
    .o_mask (dec_mask),
    .o_par  (dec_par),
    .o_ce   (dec_ce),
    .o_ue   (dec_ue)
  );

  // ---------------------------------------------------------------------------------------------
  // DFI write data
  // ---------------------------------------------------------------------------------------------
  logic             wr_rd_req;
  logic [IDX_W-1:0] wr_rd_idx;
  logic             wr_poison_set;
  logic [IDX_W-1:0] wr_poison_idx;

  if (CFG.PROTO == PROTO_DDR4) begin : g_wdata_ddr4
    ard_wrpath_wdata #(
      .CFG(CFG)
    ) u_wdata (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tphy_wrlat       (i_dfi.tphy_wrlat),
      .i_wr_crc_en        (i_dfi.wr_crc_en),
      .i_fold_en          (i_ecc.addr_fold_en),
      .i_inject           (i_inject),
      .i_col_cmd          (i_col_cmd),
      .i_row_poison       (row_poison_r),
      .i_row_addr_par     (row_addr_par_r),
      .o_rd_req           (wr_rd_req),
      .o_rd_idx           (wr_rd_idx),
      .i_rd_data          (dec_data),
      .i_rd_mask          (dec_mask),
      .i_rd_par           (dec_par),
      .i_rd_ue            (dec_ue),
      .o_poison_set_valid (wr_poison_set),
      .o_poison_set_idx   (wr_poison_idx),
      .o_dfi_wrdata       (o_dfi_wrdata),
      .o_dfi_wrdata_en    (o_dfi_wrdata_en),
      .o_dfi_wrdata_cs_n  (o_dfi_wrdata_cs_n),
      .o_enc_par_err      (o_enc_par_err),
      .o_wr_beats         (o_wr_beats)
    );
    // A DDR4 channel's lines carry no subchannel bit (bit 31 of the line address is reserved).
    assign o_subch_err = 1'b0;
  end else begin : g_wdata_ddr5
    // DDR5 (one BL16 burst per line, two codewords): the stage reads the whole line in one
    // write-buffer read and takes the row's line address, address parity and poison in the
    // cycle after the read (R+1). The write buffer keeps each row's controller line address
    // (bits 31..0 of the entry's WR command, written when the WR is issued: the operations
    // carry no address) and hands it over in the fold layout of half 0, whose byte parities
    // equal those of the controller address, so the port's stored address parity is checked
    // against it unchanged. Injection: pin bit 6 (pins are 0..39) selects the codeword.
    localparam ddr5_cfg_t D5 = ddr5_cfg_of(CFG);
    logic [DEPTH-1:0][LINE_ADDR_W-1:0] row_addr_r;
    logic                              wr_cmd;
    logic [IDX_W-1:0]                  wr_cmd_idx;
    logic [IDX_W-1:0]                  wr_b_idx_r;
    inject_cfg_t                       d5_inject;
    logic [LINE_ADDR_W-1:0]            d5_rd_addr;
    logic                              d5_rd_poison;

    always_comb begin
      wr_cmd           = i_col_cmd.valid && is_wr_cmd(i_col_cmd.cmd);
      wr_cmd_idx       = i_col_cmd.qidx[IDX_W-1:0];
      d5_inject        = i_inject;
      d5_inject.addr   = line_addr_t'(d5_fold_addr(i_inject.addr, 1'b0));
      d5_rd_addr       = d5_fold_addr(line_addr_t'(row_addr_r[wr_b_idx_r]), 1'b0);
      d5_rd_poison     = row_poison_r[wr_b_idx_r] || dec_ue;
    end

    // Datapath registers: the row's address is written with the command, read one cycle after
    // the write-buffer read at the earliest (R >= c).
    always_ff @(posedge i_clk) begin
      if (wr_cmd) begin
        row_addr_r[wr_cmd_idx] <= i_col_cmd.addr;
      end
    end

    always_ff @(posedge i_clk) begin
      if (wr_rd_req) begin
        wr_b_idx_r <= wr_rd_idx;
      end
    end

    ard_wrpath_wdata_ddr5 #(
      .CFG(D5)
    ) u_wdata (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tphy_wrlat      (i_dfi.tphy_wrlat),
      .i_subch           (i_subch),
      .i_fold_en         (i_ecc.addr_fold_en),
      .i_inject          (d5_inject),
      .i_inject_half     (i_inject.pin[6]),
      .i_col_cmd         (d5_col_of(i_col_cmd)),
      .i_col_wq_idx      (wr_cmd_idx),
      .o_rd_req          (wr_rd_req),
      .o_rd_idx          (wr_rd_idx),
      .i_rd_data         (dec_data),
      .i_rd_par          (dec_par),
      .i_rd_addr         (d5_rd_addr),
      .i_rd_addr_par     (row_addr_par_r[wr_b_idx_r]),
      .i_rd_poison       (d5_rd_poison),
      .o_poison_set_valid(wr_poison_set),
      .o_poison_set_idx  (wr_poison_idx),
      .o_dfi_wrdata      (o_dfi_wrdata),
      .o_dfi_wrdata_en   (o_dfi_wrdata_en),
      .o_dfi_wrdata_cs_n (o_dfi_wrdata_cs_n),
      .o_enc_par_err     (o_enc_par_err),
      .o_subch_err       (o_subch_err),
      .o_wr_beats        (o_wr_beats)
    );

`ifndef SYNTHESIS
    // Every row the stage reads had its address written by its WR command (R >= c), and a
    // written line is whole (RMW merges complete before the WR is eligible).
    logic             wr_b_valid_r;
    logic [DEPTH-1:0] row_addr_set_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_b_valid_r   <= 1'b0;
        row_addr_set_r <= '0;
      end else begin
        wr_b_valid_r <= wr_rd_req;
        if (wr_cmd) begin
          row_addr_set_r[wr_cmd_idx] <= 1'b1;
        end
      end
    end
    a_d5_addr_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_b_valid_r |-> row_addr_set_r[wr_b_idx_r]);
    a_d5_line_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_b_valid_r |-> (&dec_mask));
`endif
  end

  // ---------------------------------------------------------------------------------------------
  // Operation inputs: FIFO from ard_arb, one-line buffer from ard_rdret
  // ---------------------------------------------------------------------------------------------
  op_ent_t op_in;
  op_ent_t op_head;
  logic    op_fifo_ready;
  logic    op_fifo_valid;
  logic    op_pop;
  logic [$clog2(WBUF_OP_CREDITS+1)-1:0] op_count;

  always_comb begin
    op_in.idx      = i_op_idx;
    op_in.merge    = i_op_merge;
    op_in.data     = i_op_data;
    op_in.mask     = i_op_mask;
    op_in.par      = i_op_par;
    op_in.addr_par = i_op_addr_par;
    op_in.poison   = i_op_poison;
  end

  ard_sync_fifo #(
    .WIDTH ($bits(op_ent_t)),
    .DEPTH (WBUF_OP_CREDITS)
  ) u_op_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (i_op_valid),
    .o_ready (op_fifo_ready),
    .i_data  (op_in),
    .o_valid (op_fifo_valid),
    .i_ready (op_pop),
    .o_data  (op_head),
    .o_count (op_count)
  );

  logic              rmw_buf_valid_r;
  logic [IDX_W-1:0]  rmw_buf_idx_r;
  logic [LINE_W-1:0] rmw_buf_data_r;
  logic [LB-1:0]     rmw_buf_par_r;
  logic              rmw_buf_ue_r;
  logic              rmw_take;
  logic              rmw_pop;

  assign o_rmw_ready = !rmw_buf_valid_r;
  assign rmw_take    = i_rmw_valid && !rmw_buf_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_buf_valid_r <= 1'b0;
    end else if (rmw_take) begin
      rmw_buf_valid_r <= 1'b1;
    end else if (rmw_pop) begin
      rmw_buf_valid_r <= 1'b0;
    end
  end

  // The old bytes get fresh parity: their parity is checked again at the encoder.
  always_ff @(posedge i_clk) begin
    if (rmw_take) begin
      rmw_buf_idx_r  <= i_rmw_idx;
      rmw_buf_data_r <= i_rmw_data;
      rmw_buf_par_r  <= byte_parity(i_rmw_data);
      rmw_buf_ue_r   <= i_rmw_ue;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Merge pipeline. Stage A: pick (RMW buffer first) and read. A row with an operation in
  // stage B or W is not read again until it is written (the RAM returns old data for a read in
  // the cycle of the write), so same-row operations stay ordered without a bypass.
  // ---------------------------------------------------------------------------------------------
  logic              ob_valid_r;
  op_kind_e          ob_kind_r;
  logic [IDX_W-1:0]  ob_idx_r;
  logic [LINE_W-1:0] ob_data_r;
  logic [LB-1:0]     ob_mask_r;
  logic [LB-1:0]     ob_par_r;
  logic [LINE_ADDR_PAR_W-1:0] ob_addr_par_r;
  logic              ob_poison_r;
  logic              ow_valid_r;
  op_kind_e          ow_kind_r;
  logic [IDX_W-1:0]  ow_idx_r;
  logic [LINE_W-1:0] ow_data_r;
  logic [LB-1:0]     ow_mask_r;
  logic [LB-1:0]     ow_par_r;
  logic [LINE_ADDR_PAR_W-1:0] ow_addr_par_r;
  logic              ow_poison_r;
  logic              ow_whole_r;

  logic              rmw_hazard;
  logic              op_hazard;
  logic              rmw_go;
  logic              op_go;
  logic              oa_read;
  logic [IDX_W-1:0]  oa_idx;

  always_comb begin
    rmw_hazard = (ob_valid_r && (ob_idx_r == rmw_buf_idx_r))
              || (ow_valid_r && (ow_idx_r == rmw_buf_idx_r));
    op_hazard  = (ob_valid_r && (ob_idx_r == op_head.idx))
              || (ow_valid_r && (ow_idx_r == op_head.idx));
    rmw_go     = rmw_buf_valid_r && !rmw_hazard && !wr_rd_req;
    op_go      = !rmw_go && op_fifo_valid && !op_hazard && (!op_head.merge || !wr_rd_req);
    rmw_pop    = rmw_go;
    op_pop     = op_go;
    oa_read    = rmw_go || (op_go && op_head.merge);
    oa_idx     = rmw_go ? rmw_buf_idx_r : op_head.idx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ob_valid_r <= 1'b0;
    end else begin
      ob_valid_r <= rmw_go || op_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rmw_go) begin
      ob_kind_r     <= OP_RMW;
      ob_idx_r      <= rmw_buf_idx_r;
      ob_data_r     <= rmw_buf_data_r;
      ob_mask_r     <= '0;
      ob_par_r      <= rmw_buf_par_r;
      ob_addr_par_r <= '0;
      ob_poison_r   <= rmw_buf_ue_r;
    end else if (op_go) begin
      ob_kind_r     <= op_head.merge ? OP_MERGE : OP_NEW;
      ob_idx_r      <= op_head.idx;
      ob_data_r     <= op_head.data;
      ob_mask_r     <= op_head.mask;
      ob_par_r      <= op_head.par;
      ob_addr_par_r <= op_head.addr_par;
      ob_poison_r   <= op_head.poison;
    end
  end

  // Stage B: merge with the corrected stored row.
  logic [LINE_W-1:0] row_data;
  logic [LB-1:0]     row_mask;
  logic [LB-1:0]     row_par;
  logic [LB-1:0]     inc_mask;
  logic [LINE_W-1:0] mrg_data;
  logic [LB-1:0]     mrg_mask;
  logic [LB-1:0]     mrg_par;
  logic              mrg_poison;
  logic              mrg_whole;

  always_comb begin
    logic stored;
    stored   = ob_kind_r != OP_NEW;
    row_data = stored ? dec_data : '0;
    row_mask = stored ? dec_mask : '0;
    row_par  = stored ? dec_par : '0;
    inc_mask = (ob_kind_r == OP_RMW) ? ~row_mask : ob_mask_r;
    for (int k = 0; k < LB; k++) begin
      mrg_data[8*k +: 8] = inc_mask[k] ? ob_data_r[8*k +: 8] : row_data[8*k +: 8];
      mrg_par[k]         = inc_mask[k] ? ob_par_r[k] : row_par[k];
    end
    mrg_mask   = row_mask | inc_mask;
    // The old line of an RMW read is discarded when a full write has made the row whole
    // meanwhile: its uncorrectable flag must not poison the newer data.
    mrg_poison = (ob_poison_r && !((ob_kind_r == OP_RMW) && (&row_mask))) || (stored && dec_ue);
    mrg_whole  = (&mrg_mask) && !(&row_mask) && stored;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ow_valid_r <= 1'b0;
    end else begin
      ow_valid_r <= ob_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ob_valid_r) begin
      ow_kind_r     <= ob_kind_r;
      ow_idx_r      <= ob_idx_r;
      ow_data_r     <= mrg_data;
      ow_mask_r     <= mrg_mask;
      ow_par_r      <= mrg_par;
      ow_addr_par_r <= ob_addr_par_r;
      ow_poison_r   <= mrg_poison;
      ow_whole_r    <= mrg_whole;
    end
  end

  // Stage W: SEC-DED encode and RAM write. Diagnostic injection of write-buffer bits: with
  // kind INJ_WBUF, `pattern` is XORed onto data byte `pin` of the next row written, after the
  // check bits are formed (one bit: a corrected error on every read of the row, two: a double
  // error that poisons the line); the first `skip` rows after a rising edge of `en` pass, and
  // `once` limits it to one row per rising edge of `en`.
  logic [WBUF_ROW_W-1:0] row_enc;
  logic [WBUF_ROW_W-1:0] wbuf_inj_mask;
  logic                  wbuf_inj_elig;
  logic                  wbuf_inj_fire;
  logic                  wbuf_inj_armed_r;
  logic                  wbuf_inj_armed_nxt;
  logic [15:0]           wbuf_inj_skip_r;
  logic [15:0]           wbuf_inj_skip_nxt;

  ard_wrpath_row_enc #(
    .CFG(CFG)
  ) u_row_enc (
    .i_data (ow_data_r),
    .i_mask (ow_mask_r),
    .i_par  (ow_par_r),
    .o_row  (row_enc)
  );

  always_comb begin
    wbuf_inj_elig = ow_valid_r && i_inject.en && (i_inject.kind == INJ_WBUF) && wbuf_inj_armed_r;
    wbuf_inj_fire = wbuf_inj_elig && (wbuf_inj_skip_r == i_inject.skip);
    wbuf_inj_mask = '0;
    for (int k = 0; k < LB; k++) begin
      if (int'(i_inject.pin) == k) begin
        wbuf_inj_mask[8*k+:8] = i_inject.pattern;
      end
    end
    ram_wdata          = row_enc ^ (wbuf_inj_fire ? wbuf_inj_mask : '0);
    wbuf_inj_armed_nxt = wbuf_inj_armed_r;
    wbuf_inj_skip_nxt  = wbuf_inj_skip_r;
    if (!i_inject.en) begin
      wbuf_inj_armed_nxt = 1'b1;
      wbuf_inj_skip_nxt  = '0;
    end else if (wbuf_inj_fire && i_inject.once) begin
      wbuf_inj_armed_nxt = 1'b0;
    end else if (wbuf_inj_elig && !wbuf_inj_fire) begin
      wbuf_inj_skip_nxt = wbuf_inj_skip_r + 16'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbuf_inj_armed_r <= 1'b1;
      wbuf_inj_skip_r  <= '0;
    end else begin
      wbuf_inj_armed_r <= wbuf_inj_armed_nxt;
      wbuf_inj_skip_r  <= wbuf_inj_skip_nxt;
    end
  end

  assign ram_wen   = ow_valid_r;
  assign ram_waddr = ow_idx_r;

  logic             op_done_r;
  logic             whole_set_r;
  logic [IDX_W-1:0] whole_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_done_r   <= 1'b0;
      whole_set_r <= 1'b0;
    end else begin
      op_done_r   <= ow_valid_r && (ow_kind_r != OP_RMW);
      whole_set_r <= ow_valid_r && ow_whole_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ow_valid_r) begin
      whole_idx_r <= ow_idx_r;
    end
  end

  assign o_op_done         = op_done_r;
  assign o_whole_set_valid = whole_set_r;
  assign o_whole_set_idx   = whole_idx_r;
  assign o_rmw_done_valid  = rmw_go;
  assign o_rmw_done_idx    = rmw_buf_idx_r;

  // ---------------------------------------------------------------------------------------------
  // Per-row state updates: a new line sets them, merges and writes can only add poison, a
  // retire frees the row.
  // ---------------------------------------------------------------------------------------------
  logic [DEPTH-1:0]                      row_valid_nxt;
  logic [DEPTH-1:0]                      row_poison_nxt;
  logic [DEPTH-1:0][LINE_ADDR_PAR_W-1:0] row_addr_par_nxt;

  always_comb begin
    row_valid_nxt    = row_valid_r;
    row_poison_nxt   = row_poison_r;
    row_addr_par_nxt = row_addr_par_r;
    if (i_retire_valid) begin
      row_valid_nxt[i_retire_idx] = 1'b0;
    end
    if (wr_poison_set) begin
      row_poison_nxt[wr_poison_idx] = 1'b1;
    end
    if (ow_valid_r) begin
      if (ow_kind_r == OP_NEW) begin
        row_valid_nxt[ow_idx_r]    = 1'b1;
        row_poison_nxt[ow_idx_r]   = ow_poison_r;
        row_addr_par_nxt[ow_idx_r] = ow_addr_par_r;
      end else begin
        row_poison_nxt[ow_idx_r] = row_poison_r[ow_idx_r] || ow_poison_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r    <= '0;
      row_poison_r   <= '0;
      row_addr_par_r <= '0;
    end else begin
      row_valid_r    <= row_valid_nxt;
      row_poison_r   <= row_poison_nxt;
      row_addr_par_r <= row_addr_par_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Forwarding reads
  // ---------------------------------------------------------------------------------------------
  logic             fwd_rd_req;
  logic [IDX_W-1:0] fwd_rd_idx;

  ard_wrpath_fwd #(
    .CFG(CFG)
  ) u_fwd (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_fwd_valid      (i_fwd_valid),
    .i_fwd_idx        (i_fwd_idx),
    .i_fwd_port       (i_fwd_port),
    .i_fwd_slot       (i_fwd_slot),
    .o_fwd_done       (o_fwd_done),
    .i_port_busy      (wr_rd_req || oa_read),
    .o_rd_req         (fwd_rd_req),
    .o_rd_idx         (fwd_rd_idx),
    .i_rd_data        (dec_data),
    .i_rd_par         (dec_par),
    .i_rd_ue          (dec_ue),
    .i_row_poison     (row_poison_r),
    .o_fwd_line_valid (o_fwd_line_valid),
    .i_fwd_line_ready (i_fwd_line_ready),
    .o_fwd_line_port  (o_fwd_line_port),
    .o_fwd_line_slot  (o_fwd_line_slot),
    .o_fwd_line_data  (o_fwd_line_data),
    .o_fwd_line_err   (o_fwd_line_err)
  );

  // ---------------------------------------------------------------------------------------------
  // RAM read port: DFI write data, then merges, then forwards
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ram_ren   = wr_rd_req || oa_read || fwd_rd_req;
    ram_raddr = wr_rd_req ? wr_rd_idx : (oa_read ? oa_idx : fwd_rd_idx);
  end

  logic wbuf_ce_r;
  logic wbuf_ue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      wbuf_ce_r  <= 1'b0;
      wbuf_ue_r  <= 1'b0;
    end else begin
      rd_valid_r <= ram_ren;
      wbuf_ce_r  <= rd_valid_r && dec_ce;
      wbuf_ue_r  <= rd_valid_r && dec_ue;
    end
  end

  assign o_wbuf_ce = wbuf_ce_r;
  assign o_wbuf_ue = wbuf_ue_r;

`ifndef SYNTHESIS
  // Credits held by ard_arb: the operation FIFO never refuses.
  a_op_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> op_fifo_ready);
  // One reader of the RAM per cycle.
  a_port_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {wr_rd_req, oa_read, fwd_rd_req}
  ));
  // Merges, RMW merges, forwards and writes address rows that hold a line.
  a_merge_row_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (op_go && op_head.merge) |-> row_valid_r[op_head.idx]);
  a_rmw_row_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rmw_go |-> row_valid_r[rmw_buf_idx_r]);
  a_fwd_row_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_rd_req |-> row_valid_r[fwd_rd_idx]);
  a_wr_row_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_col_cmd.valid && is_wr_cmd(
      i_col_cmd.cmd
  )) |-> row_valid_r[i_col_cmd.qidx[IDX_W-1:0]]);
  // A new line goes to a free row.
  a_new_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (op_go && !op_head.merge) |-> !row_valid_r[op_head.idx]);
  // Valid/ready: an RMW line stays stable until taken.
  a_rmw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rmw_valid && !o_rmw_ready) |=> (i_rmw_valid && $stable(
      i_rmw_idx
  )));
  // Operation counts stay within the credits.
  a_op_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(op_count) <= WBUF_OP_CREDITS);
`endif

endmodule
