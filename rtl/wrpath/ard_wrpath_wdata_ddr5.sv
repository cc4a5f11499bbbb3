// ard_wrpath_wdata_ddr5: DFI write data of one DDR5 subchannel (server-ddr5).
// Function: for every WR/WRA in i_col_cmd (cycle c, on the DFI in c+1 at phase ph) the BL16
// burst's first data phase is lat = ph + tphy_wrlat phases after the start of c+1: cycle
// T = c+1+lat/4, phase sp = lat%4; its 8 phases (2 beats of 40 pins each) run to phase sp-1 of
// T+2 (sp > 0) or the end of T+1 (sp = 0). The command waits in a delay FIFO until its
// write-buffer read cycle R = T-4. Stages: R read request; R+1 line, address, parity and poison
// from the write buffer registered; R+2 parity and address checks, half 0 (beats 0-7) into
// ard_ecc_enc_ddr5; R+3 half 1 into the encoder, half 0 placed on phases sp..3 of T and the
// spill register; R+4 half 1 placed; the output register drives the DFI. A line whose stored
// address names the other subchannel (bit 30 of the fold layout against i_subch) is not written:
// its burst leaves no data enable, chip select or data on the DFI, and o_subch_err pulses.
// Handshakes: none. The write-buffer read port has the highest priority and answers one cycle
// after o_rd_req; the scheduler spaces WRs by tCCD (at least two cycles, 8 nCK), which keeps
// bursts from overlapping (asserted). tphy_wrlat range: 12..72 phases.
module ard_wrpath_wdata_ddr5
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ecc_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_cmd_pkg::*;
#(
  parameter ddr5_cfg_t CFG = CFG_SERVER_DDR5
) (
  input  logic                                     i_clk,
  input  logic                                     i_rst_n,
  // Configuration (static during traffic)
  input  logic [TIM_W-1:0]                         i_tphy_wrlat,   // phases
  input  logic                                     i_subch,        // this stage's subchannel
  input  logic                                     i_fold_en,
  input  inject_cfg_t                              i_inject,
  input  logic                                     i_inject_half,  // codeword the pattern hits
  // Issued column commands of the subchannel and the write-buffer line of a WR/WRA
  input  d5_col_cmd_t                              i_col_cmd,
  input  logic [CFG.WQ_IDX_W-1:0]                  i_col_wq_idx,
  // Write-buffer read port (highest priority); the line answers in the next cycle
  output logic                                     o_rd_req,
  output logic [CFG.WQ_IDX_W-1:0]                  o_rd_idx,
  input  logic [CFG.LINE_W-1:0]                    i_rd_data,      // half 0 in bits 255:0
  input  logic [CFG.LINE_BYTES-1:0]                i_rd_par,       // even parity per byte
  input  logic [LINE_ADDR_W-1:0]                   i_rd_addr,      // ddr5_line_addr_t
  input  logic [LINE_ADDR_PAR_W-1:0]               i_rd_addr_par,  // even parity per byte
  input  logic                                     i_rd_poison,    // line known bad
  // Line written poisoned by this write (stored poison, parity or address mismatch)
  output logic                                     o_poison_set_valid,
  output logic [CFG.WQ_IDX_W-1:0]                  o_poison_set_idx,
  // DFI write data of the subchannel
  output logic [CFG.DFI_DATA_W-1:0]                o_dfi_wrdata,
  output logic [DFI_PHASES-1:0]                    o_dfi_wrdata_en,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_wrdata_cs_n,
  // Events
  output logic                                     o_enc_par_err,  // parity or address check
  output logic                                     o_subch_err,    // line of the other subch.
  output logic [3:0]                               o_wr_beats      // data beats this cycle
);

  if (!ddr5_cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_wrpath_wdata_ddr5: unsupported configuration");
  end
  if (CFG.DFI_DATA_W != DFI_PHASES * BEATS_PER_PHASE * CFG.SUBCH_PINS) begin : g_dfi_check
    $error("ard_wrpath_wdata_ddr5: DFI data must be 4 phases of 2 beats of the subchannel");
  end
  if (CFG.CW_PER_BURST != DDR5_CW_HALVES) begin : g_cw_check
    $error("ard_wrpath_wdata_ddr5: a burst must hold exactly two codewords");
  end

  // ---------------------------------------------------------------------------------------------
  // Names
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned CW_W = CFG.CW_DATA_W;  // one codeword's data bits
  localparam int unsigned LB = CFG.LINE_BYTES;
  localparam int unsigned NUM_DQ = CFG.SUBCH_DQ;
  localparam int unsigned NUM_PINS = CFG.SUBCH_PINS;
  localparam int unsigned DEV_W = CFG.DEV_W;
  localparam int unsigned IDX_W = CFG.WQ_IDX_W;
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned HALF_BEATS = BURST_BEATS;  // 8 beats per codeword
  localparam int unsigned PAIR_W = BEATS_PER_PHASE * NUM_PINS;  // two beats on one phase
  localparam int unsigned HALF_PHASES = HALF_BEATS / BEATS_PER_PHASE;  // 4
  localparam int unsigned PIPE_CYC = 4;  // write-buffer read to DFI output cycle
  localparam int unsigned DLY_W = 4;  // command delay, 0..15 cycles
  localparam int unsigned TS_W = 5;  // timestamp: twice the delay
  localparam int unsigned DLY_DEPTH = 8;  // WRs waiting for R: one per two cycles over 15
  localparam int unsigned MIN_LAT = PIPE_CYC * 3;  // 12: R = c for lat/4 = 3
  localparam int unsigned MAX_WRLAT = 72;  // lat/4 - 3 <= 15 for ph = 3
  localparam check_mask_t POISON_DELTA = enc_addr_complement(NUM_DQ);
  // i_inject.pin: the pin index in its low PIN_IDX_W bits (pins 0..NUM_PINS-1); its top bit
  // names the codeword (i_inject_half), so the pin compare takes the index bits only.
  localparam int unsigned PIN_IDX_W = $clog2(NUM_PINS);

  if (PIN_IDX_W >= $bits(i_inject.pin)) begin : g_pin_idx_check
    $error("ard_wrpath_wdata_ddr5: the injection pin field leaves no bit for the codeword");
  end

  if (HALF_PHASES != DFI_PHASES) begin : g_half_check
    $error("ard_wrpath_wdata_ddr5: a codeword must fill the four phases of one cycle");
  end

  typedef struct packed {
    logic [IDX_W-1:0]       idx;
    logic [D5_RANK_W-1:0]   rank;
    logic [D5_BG_W-1:0]     bg;
    logic [D5_BA_W-1:0]     ba;
    logic [D5_COL_W-1:0]    col;
    logic [PHASE_W-1:0]     sp;    // first data phase in cycle T
    logic [TS_W-1:0]        due;   // cycle R (low bits of the cycle counter)
  } wr_ent_t;
  localparam int unsigned ENT_W = $bits(wr_ent_t);

  // ---------------------------------------------------------------------------------------------
  // Configuration derived per command phase (registered; the settings are static during traffic)
  // ---------------------------------------------------------------------------------------------
  logic [DFI_PHASES-1:0][DLY_W-1:0]   cfg_dly_r;
  logic [DFI_PHASES-1:0][PHASE_W-1:0] cfg_sp_r;
  logic                               cfg_lat_ok_r;
  logic [DFI_PHASES-1:0][DLY_W-1:0]   cfg_dly_nxt;
  logic [DFI_PHASES-1:0][PHASE_W-1:0] cfg_sp_nxt;
  logic                               cfg_lat_ok_nxt;

  always_comb begin
    logic [TIM_W-1:0] lat;
    logic [TIM_W-1:0] lat_cyc;
    cfg_lat_ok_nxt = (i_tphy_wrlat >= TIM_W'(MIN_LAT)) && (i_tphy_wrlat <= TIM_W'(MAX_WRLAT));
    for (int ph = 0; ph < DFI_PHASES; ph++) begin
      lat             = i_tphy_wrlat + TIM_W'(ph);
      lat_cyc         = lat >> PHASE_W;
      cfg_dly_nxt[ph] = DLY_W'(lat_cyc - TIM_W'(PIPE_CYC - 1));
      cfg_sp_nxt[ph]  = lat[PHASE_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_dly_r    <= '0;
      cfg_sp_r     <= '0;
      cfg_lat_ok_r <= 1'b0;
    end else begin
      cfg_dly_r    <= cfg_dly_nxt;
      cfg_sp_r     <= cfg_sp_nxt;
      cfg_lat_ok_r <= cfg_lat_ok_nxt;
    end
  end

  // Injection masks of one codeword from the register fields (registered).
  logic [HALF_BEATS-1:0][NUM_PINS-1:0] inj_pin_mask_r;
  logic [HALF_BEATS-1:0][NUM_PINS-1:0] inj_pin_mask_nxt;
  logic [LINE_ADDR_W-1:0]              inj_addr_mask_r;
  logic [LINE_ADDR_W-1:0]              inj_addr_mask_nxt;
  logic                                inj_half_r;

  always_comb begin
    for (int b = 0; b < HALF_BEATS; b++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        inj_pin_mask_nxt[b][p] = i_inject.pattern[b]
            && (((i_inject.kind == INJ_PIN) && (int'(i_inject.pin[PIN_IDX_W-1:0]) == p))
             || ((i_inject.kind == INJ_DEVICE) && (int'(i_inject.device) == p / DEV_W)));
      end
    end
    inj_addr_mask_nxt = (i_inject.kind == INJ_ADDR)
                      ? (32'(i_inject.pattern) << (8 * i_inject.pin[1:0])) : '0;
  end

  always_ff @(posedge i_clk) begin
    inj_pin_mask_r  <= inj_pin_mask_nxt;
    inj_addr_mask_r <= inj_addr_mask_nxt;
    inj_half_r      <= i_inject_half;
  end

  // ---------------------------------------------------------------------------------------------
  // Command delay: read cycle R = c + cfg_dly[ph]
  // ---------------------------------------------------------------------------------------------
  logic [TS_W-1:0]                now_r;
  logic                           cmd_wr;
  logic [DLY_W-1:0]               cmd_dly;
  wr_ent_t                        cmd_ent;
  logic                           cmd_bypass;
  logic                           dq_push;
  logic                           dq_ready;
  logic                           dq_valid;
  logic                           dq_pop;
  wr_ent_t                        dq_head;
  logic [$clog2(DLY_DEPTH+1)-1:0] dq_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + TS_W'(1);
    end
  end

  always_comb begin
    cmd_wr       = i_col_cmd.valid && ((i_col_cmd.cmd == D5_WR) || (i_col_cmd.cmd == D5_WRA));
    cmd_dly      = cfg_dly_r[i_col_cmd.phase];
    cmd_ent.idx  = i_col_wq_idx;
    cmd_ent.rank = i_col_cmd.rank;
    cmd_ent.bg   = i_col_cmd.bg;
    cmd_ent.ba   = i_col_cmd.ba;
    cmd_ent.col  = i_col_cmd.col;
    cmd_ent.sp   = cfg_sp_r[i_col_cmd.phase];
    cmd_ent.due  = now_r + TS_W'(cmd_dly);
    cmd_bypass   = cmd_wr && (cmd_dly == '0);
    dq_push      = cmd_wr && (cmd_dly != '0);
    dq_pop       = dq_valid && (dq_head.due == now_r);
  end

  ard_sync_fifo #(
    .WIDTH(ENT_W),
    .DEPTH(DLY_DEPTH)
  ) u_dly_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(dq_push),
    .o_ready(dq_ready),
    .i_data (cmd_ent),
    .o_valid(dq_valid),
    .i_ready(dq_pop),
    .o_data (dq_head),
    .o_count(dq_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Stage A (cycle R): write-buffer read request, injection arming
  // ---------------------------------------------------------------------------------------------
  wr_ent_t a_ent;

  always_comb begin
    o_rd_req = cmd_bypass || dq_pop;
    a_ent    = cmd_bypass ? cmd_ent : dq_head;
    o_rd_idx = a_ent.idx;
  end

  // Arming (as in the DDR4 write path): with `en` every write is eligible (with `addr_match`
  // only writes whose command column and bank match `addr`; the row is not on the column
  // command); the first `skip` eligible writes after a rising edge of `en` pass, then the next
  // one is corrupted (with `once`), or every following one.
  logic        inj_armed_r;
  logic        inj_armed_nxt;
  logic [15:0] inj_skip_cnt_r;
  logic [15:0] inj_skip_cnt_nxt;
  logic        inj_kind_mine;
  logic        inj_match;
  logic        inj_elig;
  logic        inj_fire;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // (the column command carries no row, subchannel or half index to match)
    ddr5_line_addr_t m;
    // verilator lint_on UNUSEDSIGNAL
    m             = ddr5_line_addr_t'(i_inject.addr);
    inj_kind_mine = (i_inject.kind == INJ_PIN) || (i_inject.kind == INJ_DEVICE)
                 || (i_inject.kind == INJ_ADDR);
    inj_match     = (a_ent.rank[DDR5_CW_RANK_W-1:0] == m.rank) && (a_ent.bg == m.bg)
                 && (a_ent.ba == m.ba) && (a_ent.col == m.col);
    inj_elig      = o_rd_req && i_inject.en && inj_kind_mine && inj_armed_r
                 && (!i_inject.addr_match || inj_match);
    inj_fire      = inj_elig && (inj_skip_cnt_r == i_inject.skip);
    inj_armed_nxt = inj_armed_r;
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

  logic    b_valid_r;
  wr_ent_t b_ent_r;
  logic    b_inj_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= o_rd_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_rd_req) begin
      b_ent_r <= a_ent;
      b_inj_r <= inj_fire;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage B (R+1): the write buffer's answer registered
  // ---------------------------------------------------------------------------------------------
  logic                       c_valid_r;
  // verilator lint_off UNUSEDSIGNAL
  // (the read-cycle stamp is used only in the delay FIFO)
  wr_ent_t                    c_ent_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                       c_inj_r;
  logic [LINE_W-1:0]          c_data_r;
  logic [LB-1:0]              c_par_r;
  ddr5_line_addr_t            c_addr_r;
  logic [LINE_ADDR_PAR_W-1:0] c_addr_par_r;
  logic                       c_poison_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_ent_r      <= b_ent_r;
      c_inj_r      <= b_inj_r;
      c_data_r     <= i_rd_data;
      c_par_r      <= i_rd_par;
      c_addr_r     <= ddr5_line_addr_t'(i_rd_addr);
      c_addr_par_r <= i_rd_addr_par;
      c_poison_r   <= i_rd_poison;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage C (R+2: half 0, R+3: half 1): checks, encoder
  // ---------------------------------------------------------------------------------------------
  // Checks of the line: byte parity of the data, parity of the stored line address, and the
  // stored address against the command's rank, bank group, bank and column (a write-buffer
  // index or address fault would write the wrong line with a valid codeword).
  logic [LB-1:0] c_par_calc;
  logic          c_par_err;
  logic          c_addr_err;
  logic          c_subch_err;

  always_comb begin
    for (int k = 0; k < LB; k++) begin
      c_par_calc[k] = ^c_data_r[8*k+:8];
    end
    c_par_err  = c_par_calc != c_par_r;
    c_addr_err = (line_addr_par(line_addr_t'(c_addr_r)) != c_addr_par_r)
              || (c_addr_r.half != 1'b0)
              || (c_addr_r.rank != c_ent_r.rank[DDR5_CW_RANK_W-1:0])
              || (c_ent_r.rank[D5_RANK_W-1:DDR5_CW_RANK_W] != '0)
              || (c_addr_r.bg != c_ent_r.bg) || (c_addr_r.ba != c_ent_r.ba)
              || (c_addr_r.col != c_ent_r.col);
    // The command carries no subchannel: a line routed to the wrong subchannel's queues (its
    // address parity intact) would be written over the line of the same rank, bank and column
    // here, with a valid codeword of its own address, and its own line would keep stale data.
    c_subch_err = c_addr_r.subch != i_subch;
  end

  // Half 1 enters the encoder in the cycle after half 0, from the same stage-B registers (the
  // next line's answer is registered at the end of that cycle at the earliest).
  logic                   c_second_r;
  logic                   enc_in_valid;
  logic                   enc_in_half;
  logic [CW_W-1:0]        enc_in_data;
  logic [LINE_ADDR_W-1:0] enc_in_addr;
  logic                   enc_in_inj;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_second_r <= 1'b0;
    end else begin
      c_second_r <= c_valid_r;
    end
  end

  always_comb begin
    enc_in_valid = c_valid_r || c_second_r;
    enc_in_half  = c_second_r;
    enc_in_data  = c_second_r ? c_data_r[CW_W+:CW_W] : c_data_r[0+:CW_W];
    enc_in_inj   = c_inj_r && (inj_half_r == enc_in_half);
    enc_in_addr  = c_addr_r ^ (enc_in_inj ? inj_addr_mask_r : '0);
  end

  // Poison is applied in the placement stage as the check-symbol delta of the complemented
  // address (the code is linear), so that a parity or address error found beside the encoding
  // of half 0 poisons both halves; the encoder itself runs with i_poison low.
  logic                                enc_valid;
  logic                                enc_half;
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] enc_check;

  ard_ecc_enc_ddr5 #(
    .CFG(CFG)
  ) u_enc (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_valid  (enc_in_valid),
    .i_half   (enc_in_half),
    .i_data   (enc_in_data),
    .i_addr   (enc_in_addr),
    .i_poison (1'b0),
    .i_fold_en(i_fold_en),
    .o_valid  (enc_valid),
    .o_half   (enc_half),
    .o_check  (enc_check)
  );

  // Per line (loaded with half 0, used by both halves' placement).
  logic                 d_poison_r;
  logic                 d_par_err_r;
  logic                 d_drop_r;    // the line is not written (subchannel mismatch)
  logic [IDX_W-1:0]     d_idx_r;
  logic [D5_RANK_W-1:0] d_rank_r;
  logic [PHASE_W-1:0]   d_sp_r;
  logic                 d_first_r;   // the placement stage holds half 0 of its line
  // Per codeword (loaded with each half).
  logic [CW_W-1:0]      e_data_r;
  logic                 e_inj_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_first_r <= 1'b0;
    end else begin
      d_first_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      d_poison_r  <= c_poison_r || c_par_err || c_addr_err;
      d_par_err_r <= c_par_err || c_addr_err;
      d_drop_r    <= c_subch_err;
      d_idx_r     <= c_ent_r.idx;
      d_rank_r    <= c_ent_r.rank;
      d_sp_r      <= c_ent_r.sp;
    end
    if (enc_in_valid) begin
      e_data_r <= enc_in_data;
      e_inj_r  <= enc_in_inj;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage D (R+3: half 0, R+4: half 1): poison, injection, placement on the DFI phases
  // ---------------------------------------------------------------------------------------------
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] d_check;
  logic [HALF_BEATS-1:0][NUM_PINS-1:0] d_beats;  // [beat][pin] of the codeword
  logic [HALF_PHASES-1:0][PAIR_W-1:0]  d_pair;

  always_comb begin
    d_check = enc_check ^ (d_poison_r ? POISON_DELTA : '0);
    for (int b = 0; b < HALF_BEATS; b++) begin
      for (int p = 0; p < NUM_DQ; p++) begin
        d_beats[b][p] = e_data_r[b*NUM_DQ+p];
      end
      for (int k = 0; k < NUM_CB; k++) begin
        d_beats[b][NUM_DQ+k] = d_check[k][b];
      end
    end
    if (e_inj_r) begin
      d_beats = d_beats ^ inj_pin_mask_r;
    end
    for (int j = 0; j < HALF_PHASES; j++) begin
      d_pair[j] = {d_beats[2*j+1], d_beats[2*j]};
    end
  end

  // Phase q of this output cycle takes pair q - sp; phase q of the next one pair q + 4 - sp.
  // A dropped line enables no phase (both halves: d_drop_r is loaded with half 0 and held
  // through half 1, the next line's half 0 loads it two cycles later at the earliest).
  logic [DFI_PHASES-1:0][PAIR_W-1:0] cur_data;
  logic [DFI_PHASES-1:0]             cur_en;
  logic [DFI_PHASES-1:0][PAIR_W-1:0] spill_data_nxt;
  logic [DFI_PHASES-1:0]             spill_en_nxt;
  logic                              place;

  always_comb begin
    int unsigned j;
    place = enc_valid && !d_drop_r;
    for (int q = 0; q < DFI_PHASES; q++) begin
      cur_en[q]   = place && (q >= int'(d_sp_r));
      cur_data[q] = '0;
      if (q >= int'(d_sp_r)) begin
        cur_data[q] = d_pair[q-int'(d_sp_r)];
      end
      j                 = unsigned'(q + DFI_PHASES - int'(d_sp_r));
      spill_data_nxt[q] = '0;
      spill_en_nxt[q]   = 1'b0;
      if (j < HALF_PHASES) begin
        spill_data_nxt[q] = d_pair[j];
        spill_en_nxt[q]   = place;
      end
    end
  end

  logic [DFI_PHASES-1:0][PAIR_W-1:0] spill_data_r;
  logic [DFI_PHASES-1:0]             spill_en_r;
  logic [D5_RANK_W-1:0]              spill_rank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spill_en_r <= '0;
    end else begin
      spill_en_r <= spill_en_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enc_valid) begin
      spill_data_r <= spill_data_nxt;
      spill_rank_r <= d_rank_r;
    end
  end

  // Output register: the current codeword's first phases OR the previous one's spilled phases.
  logic [DFI_PHASES-1:0][PAIR_W-1:0] out_data_nxt;
  logic [DFI_PHASES-1:0]             out_en_nxt;
  logic [DFI_PHASES-1:0][NR-1:0]     out_cs_n_nxt;
  logic [3:0]                        out_beats_nxt;
  logic [DFI_PHASES-1:0][PAIR_W-1:0] out_data_r;
  logic [DFI_PHASES-1:0]             out_en_r;
  logic [DFI_PHASES-1:0][NR-1:0]     out_cs_n_r;
  logic [3:0]                        out_beats_r;

  always_comb begin
    logic [NR-1:0] cur_cs_n;
    logic [NR-1:0] spill_cs_n;
    cur_cs_n      = ~(NR'(1) << d_rank_r);
    spill_cs_n    = ~(NR'(1) << spill_rank_r);
    out_beats_nxt = '0;
    for (int q = 0; q < DFI_PHASES; q++) begin
      out_en_nxt[q]   = cur_en[q] || spill_en_r[q];
      out_data_nxt[q] = cur_en[q] ? cur_data[q] : (spill_en_r[q] ? spill_data_r[q] : '0);
      out_cs_n_nxt[q] = cur_en[q] ? cur_cs_n : (spill_en_r[q] ? spill_cs_n : '1);
      out_beats_nxt   = out_beats_nxt + (out_en_nxt[q] ? 4'(BEATS_PER_PHASE) : 4'd0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_en_r    <= '0;
      out_cs_n_r  <= '1;
      out_beats_r <= '0;
    end else begin
      out_en_r    <= out_en_nxt;
      out_cs_n_r  <= out_cs_n_nxt;
      out_beats_r <= out_beats_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_data_r <= out_data_nxt;
  end

  assign o_dfi_wrdata       = out_data_r;
  assign o_dfi_wrdata_en    = out_en_r;
  assign o_dfi_wrdata_cs_n  = out_cs_n_r;
  assign o_wr_beats         = out_beats_r;
  assign o_poison_set_valid = d_first_r && d_poison_r;
  assign o_poison_set_idx   = d_idx_r;
  assign o_enc_par_err      = d_first_r && d_par_err_r;
  assign o_subch_err        = d_first_r && d_drop_r;

`ifndef SYNTHESIS
  // Supported write latency whenever a write is issued.
  a_wrlat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_wr |-> cfg_lat_ok_r)
  else $error("ard_wrpath_wdata_ddr5: tphy_wrlat outside 12..72");
  // The delay FIFO never overflows (one WR per two cycles, at most 15 cycles of delay).
  a_dly_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dq_push |-> dq_ready);
  a_dly_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(dq_count) <= DLY_DEPTH);
  // The head's read cycle lies ahead of now (a missed timestamp would stall the FIFO).
  a_dly_head_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dq_valid |-> ((dq_head.due - now_r) < TS_W'(16)));
  // Two writes never need the read port in the same cycle.
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cmd_bypass && dq_pop));
  // Write-buffer reads at least two cycles apart (the burst rate), so that half 1 of a line
  // never meets half 0 of the next one in the encoder.
  a_read_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> !o_rd_req);
  a_enc_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(c_valid_r && c_second_r));
  // No DFI overrun: a codeword never lands on a phase that the previous one still holds.
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cur_en & spill_en_r) == '0);
  // The encoder output lines up with the placement stage: half 0 with its line's first cycle.
  a_enc_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enc_valid |-> (enc_half == !d_first_r));
  a_enc_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d_first_r |-> enc_valid);
  // Data beats never exceed one codeword per cycle.
  a_beats_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_beats <= 4'd8);
  a_wr_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> !$isunknown(
      {i_rd_data, i_rd_par, i_rd_addr, i_rd_addr_par, i_rd_poison}
  ));
`endif

endmodule
