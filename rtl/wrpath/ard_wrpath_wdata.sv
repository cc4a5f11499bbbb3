// ard_wrpath_wdata: DFI write data of the write path.
// Function: for every WR/WRA in i_col_cmd (cycle c, on the DFI in c+1 at phase ph) the first
// data phase is lat = ph + tphy_wrlat phases after the start of c+1: cycle T = c+1+lat/4,
// phase lat%4. The command waits in a delay FIFO (timestamped with its RAM read cycle
// R = T-4) and reads the write buffer at R with the highest port priority (in cycle c itself
// when R = c). Stages: R read; R+1 SEC-DED corrected row registered; R+2 RS encode with the
// line address folded, byte-parity check; R+3 poison (check symbols XOR the code of the
// complemented address), diagnostic injection, DDR4 write CRC and placement of the 8 (10)
// beats on phases lat%4.. of cycle T and the next; the output register drives the DFI in T.
// A spill register carries the phases that fall into T+1. tphy_wrlat range: 12..72 phases.
// Handshakes: none (the read port is granted whenever requested); the timing engine keeps
// bursts from overlapping, which is asserted here.
module ard_wrpath_wdata
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ecc_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                     i_clk,
  input  logic                                     i_rst_n,
  // Configuration
  input  logic [TIM_W-1:0]                         i_tphy_wrlat,  // phases
  input  logic                                     i_wr_crc_en,
  input  logic                                     i_fold_en,
  input  inject_cfg_t                              i_inject,
  // Issued column commands
  input  col_cmd_t                                 i_col_cmd,
  // Per-row state held in ard_wrpath
  input  logic [CFG.WRQ_DEPTH-1:0]                 i_row_poison,
  input  logic [CFG.WRQ_DEPTH-1:0][LINE_ADDR_PAR_W-1:0] i_row_addr_par,
  // Write-buffer read port (highest priority) and its corrected row one cycle later
  output logic                                     o_rd_req,
  output logic [CFG.WQ_IDX_W-1:0]                  o_rd_idx,
  input  logic [CFG.LINE_W-1:0]                    i_rd_data,
  input  logic [CFG.LINE_BYTES-1:0]                i_rd_mask,
  input  logic [CFG.LINE_BYTES-1:0]                i_rd_par,
  input  logic                                     i_rd_ue,
  // Row written poisoned by this write (encoder parity mismatch or SEC-DED double error)
  output logic                                     o_poison_set_valid,
  output logic [CFG.WQ_IDX_W-1:0]                  o_poison_set_idx,
  // DFI write data
  output logic [CFG.DFI_DATA_W-1:0]                o_dfi_wrdata,
  output logic [DFI_PHASES-1:0]                    o_dfi_wrdata_en,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_wrdata_cs_n,
  // Events
  output logic                                     o_enc_par_err,
  output logic [3:0]                               o_wr_beats
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_wrpath_wdata: unsupported configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Names
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned LB = CFG.LINE_BYTES;
  localparam int unsigned NUM_DQ = CFG.NUM_DQ;
  localparam int unsigned NUM_PINS = CFG.NUM_PINS;
  localparam int unsigned NUM_DEV = CFG.NUM_DEV;
  localparam int unsigned DEV_W = CFG.DEV_W;
  localparam int unsigned IDX_W = CFG.WQ_IDX_W;
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned PAIR_W = 2 * NUM_PINS;  // two beats on one DFI phase
  localparam int unsigned NUM_PAIRS = CRC_BEATS / 2;  // 4 data pairs, 1 CRC pair
  localparam int unsigned PIPE_CYC = 4;  // RAM read to DFI output cycle
  localparam int unsigned DLY_W = 4;  // command delay, 0..15 cycles
  localparam int unsigned TS_W = 5;  // timestamp: twice the delay
  localparam int unsigned DLY_DEPTH = 16;  // commands waiting for R
  localparam int unsigned MIN_LAT = PIPE_CYC * 3;  // 12: R = c for lat/4 = 3
  localparam int unsigned MAX_WRLAT = 72;  // lat/4 - 3 <= 15 for ph = 3
  localparam check_mask_t POISON_DELTA = enc_addr_complement(NUM_DQ);

  // Diagnostic injection kinds handled here (i_inject.kind).
  // (INJ_PIN, INJ_DEVICE, INJ_ADDR and INJ_CRC of ard_csr_pkg)

  typedef struct packed {
    logic [IDX_W-1:0]   idx;
    line_addr_t         addr;
    logic [PHASE_W-1:0] sp;    // first data phase in cycle T
    logic [TS_W-1:0]    due;   // cycle R (low bits of the cycle counter)
    logic               crc;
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

  // Injection masks from the register fields (registered).
  logic [BURST_BEATS-1:0][NUM_PINS-1:0] inj_pin_mask_r;
  logic [BURST_BEATS-1:0][NUM_PINS-1:0] inj_pin_mask_nxt;
  line_addr_t                           inj_addr_mask_r;
  line_addr_t                           inj_addr_mask_nxt;

  always_comb begin
    for (int b = 0; b < BURST_BEATS; b++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        inj_pin_mask_nxt[b][p] = i_inject.pattern[b]
            && (((i_inject.kind == INJ_PIN) && (int'(i_inject.pin) == p))
             || ((i_inject.kind == INJ_DEVICE) && (int'(i_inject.device) == p / DEV_W)));
      end
    end
    inj_addr_mask_nxt = (i_inject.kind == INJ_ADDR)
                      ? line_addr_t'(32'(i_inject.pattern) << (8 * i_inject.pin[1:0])) : '0;
  end

  always_ff @(posedge i_clk) begin
    inj_pin_mask_r  <= inj_pin_mask_nxt;
    inj_addr_mask_r <= inj_addr_mask_nxt;
  end

  // ---------------------------------------------------------------------------------------------
  // Command delay: read cycle R = c + cfg_dly[ph]
  // ---------------------------------------------------------------------------------------------
  logic [TS_W-1:0] now_r;
  logic            cmd_wr;
  logic [DLY_W-1:0] cmd_dly;
  wr_ent_t         cmd_ent;
  logic            cmd_bypass;
  logic            dq_push;
  logic            dq_ready;
  logic            dq_valid;
  logic            dq_pop;
  wr_ent_t         dq_head;
  logic [$clog2(DLY_DEPTH+1)-1:0] dq_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + TS_W'(1);
    end
  end

  always_comb begin
    cmd_wr       = i_col_cmd.valid && is_wr_cmd(i_col_cmd.cmd);
    cmd_dly      = cfg_dly_r[i_col_cmd.phase];
    cmd_ent.idx  = i_col_cmd.qidx[IDX_W-1:0];
    cmd_ent.addr = i_col_cmd.addr;
    cmd_ent.sp   = cfg_sp_r[i_col_cmd.phase];
    cmd_ent.due  = now_r + TS_W'(cmd_dly);
    cmd_ent.crc  = i_wr_crc_en;
    cmd_bypass   = cmd_wr && (cmd_dly == '0);
    dq_push      = cmd_wr && (cmd_dly != '0);
    dq_pop       = dq_valid && (dq_head.due == now_r);
  end

  ard_sync_fifo #(
    .WIDTH (ENT_W),
    .DEPTH (DLY_DEPTH)
  ) u_dly_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (dq_push),
    .o_ready (dq_ready),
    .i_data  (cmd_ent),
    .o_valid (dq_valid),
    .i_ready (dq_pop),
    .o_data  (dq_head),
    .o_count (dq_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Stage A (cycle R): RAM read, address parity against the stored line-address parity
  // ---------------------------------------------------------------------------------------------
  logic [IDX_W-1:0]   a_idx;
  line_addr_t         a_addr;
  logic [PHASE_W-1:0] a_sp;
  logic               a_crc;
  logic               a_addr_err;

  always_comb begin
    o_rd_req   = cmd_bypass || dq_pop;
    a_idx      = cmd_bypass ? cmd_ent.idx : dq_head.idx;
    a_addr     = cmd_bypass ? cmd_ent.addr : dq_head.addr;
    a_sp       = cmd_bypass ? cmd_ent.sp : dq_head.sp;
    a_crc      = cmd_bypass ? cmd_ent.crc : dq_head.crc;
    o_rd_idx   = a_idx;
    a_addr_err = line_addr_par(a_addr) != i_row_addr_par[a_idx];
  end

  // Arming: a write is eligible when its line matches `addr` (with `addr_match`); the first
  // `skip` eligible writes after a rising edge of `en` pass, then the next one is corrupted
  // (with `once`), or every following one.
  logic        inj_armed_r;
  logic        inj_armed_nxt;
  logic [15:0] inj_skip_cnt_r;
  logic [15:0] inj_skip_cnt_nxt;
  logic        inj_kind_mine;
  logic        inj_elig;
  logic        inj_fire;

  always_comb begin
    inj_kind_mine = (i_inject.kind == INJ_PIN) || (i_inject.kind == INJ_DEVICE)
                 || (i_inject.kind == INJ_ADDR) || (i_inject.kind == INJ_CRC);
    inj_elig      = o_rd_req && i_inject.en && inj_kind_mine && inj_armed_r
                 && (!i_inject.addr_match || (a_addr == i_inject.addr));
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

  logic             b_valid_r;
  logic [IDX_W-1:0] b_idx_r;
  line_addr_t       b_addr_r;
  logic [PHASE_W-1:0] b_sp_r;
  logic             b_crc_r;
  logic             b_inj_r;
  logic             b_poison_r;   // stored poison or address parity mismatch
  logic             b_addr_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= o_rd_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_rd_req) begin
      b_idx_r      <= a_idx;
      b_addr_r     <= a_addr;
      b_sp_r       <= a_sp;
      b_crc_r      <= a_crc;
      b_inj_r      <= inj_fire;
      b_poison_r   <= i_row_poison[a_idx] || a_addr_err;
      b_addr_err_r <= a_addr_err;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage B (R+1): corrected row from the shared row decoder
  // ---------------------------------------------------------------------------------------------
  logic             c_valid_r;
  logic [IDX_W-1:0] c_idx_r;
  line_addr_t       c_addr_r;
  logic [PHASE_W-1:0] c_sp_r;
  logic             c_crc_r;
  logic             c_inj_r;
  logic             c_poison_r;
  logic             c_addr_err_r;
  logic [LINE_W-1:0] c_data_r;
  logic [LB-1:0]    c_par_r;
  logic [LB-1:0]    c_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_idx_r      <= b_idx_r;
      c_addr_r     <= b_addr_r;
      c_sp_r       <= b_sp_r;
      c_crc_r      <= b_crc_r;
      c_inj_r      <= b_inj_r;
      c_poison_r   <= b_poison_r || i_rd_ue;
      c_addr_err_r <= b_addr_err_r;
      c_data_r     <= i_rd_data;
      c_par_r      <= i_rd_par;
      c_mask_r     <= i_rd_mask;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage C (R+2): RS encode (address folded, injected address error), byte-parity check
  // ---------------------------------------------------------------------------------------------
  line_addr_t        c_fold_addr;
  logic [LB-1:0]     c_par_calc;
  logic              c_par_err;
  logic              enc_valid;
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] enc_check;

  always_comb begin
    c_fold_addr = c_addr_r ^ (c_inj_r ? inj_addr_mask_r : '0);
    for (int k = 0; k < LB; k++) begin
      c_par_calc[k] = ^c_data_r[8*k+:8];
    end
    c_par_err = c_par_calc != c_par_r;
  end

  ard_ecc_enc #(
    .CFG(CFG)
  ) u_enc (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (c_valid_r),
    .i_data    (c_data_r),
    .i_addr    (c_fold_addr),
    .i_fold_en (i_fold_en),
    .o_valid   (enc_valid),
    .o_check   (enc_check)
  );

  logic             d_valid_r;
  logic [IDX_W-1:0] d_idx_r;
  logic [RANK_W-1:0] d_rank_r;
  logic [PHASE_W-1:0] d_sp_r;
  logic             d_crc_r;
  logic             d_inj_r;
  logic             d_poison_r;
  logic             d_par_err_r;  // byte parity or address parity mismatch
  logic [LINE_W-1:0] d_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      d_idx_r     <= c_idx_r;
      d_rank_r    <= c_addr_r.rank;
      d_sp_r      <= c_sp_r;
      d_crc_r     <= c_crc_r;
      d_inj_r     <= c_inj_r;
      d_poison_r  <= c_poison_r || c_par_err;
      d_par_err_r <= c_par_err || c_addr_err_r;
      d_data_r    <= c_data_r;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage D (R+3): poison, injection, write CRC, placement on the DFI phases
  // ---------------------------------------------------------------------------------------------
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0]  d_check;
  logic [BURST_BEATS-1:0][NUM_PINS-1:0] d_burst;   // [beat][pin]
  logic [NUM_DEV-1:0][DEV_W-1:0]        crc_beat8;
  logic [NUM_DEV-1:0][DEV_W-1:0]        crc_beat9;
  logic [NUM_PAIRS-1:0][PAIR_W-1:0]     d_pair;

  always_comb begin
    d_check = enc_check ^ (d_poison_r ? POISON_DELTA : '0);
    for (int b = 0; b < BURST_BEATS; b++) begin
      for (int p = 0; p < NUM_DQ; p++) begin
        d_burst[b][p] = d_data_r[b*NUM_DQ+p];
      end
      for (int k = 0; k < NUM_CB; k++) begin
        d_burst[b][NUM_DQ+k] = d_check[k][b];
      end
    end
    if (d_inj_r) begin
      d_burst = d_burst ^ inj_pin_mask_r;
    end
  end

  for (genvar d = 0; d < NUM_DEV; d++) begin : g_crc
    logic [DEV_W*8-1:0] dev_bits;
    logic [DEV_W-1:0]   beat8;
    logic [DEV_W-1:0]   beat9;
    logic [SYM_W-1:0]   crc_flip;
    always_comb begin
      for (int i = 0; i < DEV_W; i++) begin
        for (int t = 0; t < BURST_BEATS; t++) begin
          dev_bits[8*i+t] = d_burst[t][DEV_W*d+i];
        end
      end
      crc_flip = (d_inj_r && (i_inject.kind == INJ_CRC) && (int'(i_inject.device) == d))
               ? i_inject.pattern : '0;
    end
    ard_wrpath_crc #(
      .DEV_W(DEV_W)
    ) u_crc (
      .i_data  (dev_bits),
      .o_beat8 (beat8),
      .o_beat9 (beat9)
    );
    if (DEV_W == 4) begin : g_flip_x4
      assign crc_beat8[d] = beat8 ^ crc_flip[3:0];
      assign crc_beat9[d] = beat9 ^ crc_flip[7:4];
    end else begin : g_flip_x8
      assign crc_beat8[d] = beat8 ^ crc_flip[DEV_W-1:0];
      assign crc_beat9[d] = beat9;
    end
  end

  always_comb begin
    for (int j = 0; j < BURST_BEATS / 2; j++) begin
      d_pair[j] = {d_burst[2*j+1], d_burst[2*j]};
    end
    d_pair[NUM_PAIRS-1] = {crc_beat9, crc_beat8};
  end

  // Phase q of cycle T takes pair q - sp; phase q of cycle T+1 takes pair q + 4 - sp.
  logic [DFI_PHASES-1:0][PAIR_W-1:0] cur_data;
  logic [DFI_PHASES-1:0]             cur_en;
  logic [DFI_PHASES-1:0]             cur_dat;
  logic [DFI_PHASES-1:0][PAIR_W-1:0] spill_data_nxt;
  logic [DFI_PHASES-1:0]             spill_en_nxt;
  logic [DFI_PHASES-1:0]             spill_dat_nxt;

  always_comb begin
    int unsigned j;
    for (int q = 0; q < DFI_PHASES; q++) begin
      cur_en[q]   = d_valid_r && (q >= int'(d_sp_r));
      cur_dat[q]  = cur_en[q];
      cur_data[q] = '0;
      if (q >= int'(d_sp_r)) begin
        cur_data[q] = d_pair[q-int'(d_sp_r)];
      end
      j                 = unsigned'(q + DFI_PHASES - int'(d_sp_r));
      spill_data_nxt[q] = '0;
      spill_en_nxt[q]   = 1'b0;
      spill_dat_nxt[q]  = 1'b0;
      if (j < BURST_BEATS / 2) begin
        spill_data_nxt[q] = d_pair[j];
        spill_en_nxt[q]   = d_valid_r;
        spill_dat_nxt[q]  = d_valid_r;
      end else if (j == NUM_PAIRS - 1) begin
        spill_data_nxt[q] = d_pair[j];
        spill_en_nxt[q]   = d_valid_r && d_crc_r;
      end
    end
  end

  logic [DFI_PHASES-1:0][PAIR_W-1:0] spill_data_r;
  logic [DFI_PHASES-1:0]             spill_en_r;
  logic [DFI_PHASES-1:0]             spill_dat_r;
  logic [RANK_W-1:0]                 spill_rank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spill_en_r  <= '0;
      spill_dat_r <= '0;
    end else begin
      spill_en_r  <= spill_en_nxt;
      spill_dat_r <= spill_dat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_valid_r) begin
      spill_data_r <= spill_data_nxt;
      spill_rank_r <= d_rank_r;
    end
  end

  // Output register: the new burst's first phases OR the previous burst's spilled phases.
  logic [DFI_PHASES-1:0][PAIR_W-1:0]  out_data_nxt;
  logic [DFI_PHASES-1:0]              out_en_nxt;
  logic [DFI_PHASES-1:0][NR-1:0]      out_cs_n_nxt;
  logic [3:0]                         out_beats_nxt;
  logic [DFI_PHASES-1:0][PAIR_W-1:0]  out_data_r;
  logic [DFI_PHASES-1:0]              out_en_r;
  logic [DFI_PHASES-1:0][NR-1:0]      out_cs_n_r;
  logic [3:0]                         out_beats_r;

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
      out_beats_nxt   = out_beats_nxt + ((cur_dat[q] || spill_dat_r[q]) ? 4'd2 : 4'd0);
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
  assign o_poison_set_valid = d_valid_r && d_poison_r;
  assign o_poison_set_idx   = d_idx_r;
  assign o_enc_par_err      = d_valid_r && d_par_err_r;

`ifndef SYNTHESIS
  // Supported write latency whenever a write is issued.
  a_wrlat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_wr |-> cfg_lat_ok_r)
  else $error("ard_wrpath_wdata: tphy_wrlat outside 12..72");
  // The delay FIFO never overflows (one write per cycle, at most 15 cycles of delay).
  a_dly_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dq_push |-> dq_ready);
  a_dly_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(dq_count) <= DLY_DEPTH);
  // The head's read cycle lies ahead of now (a missed timestamp would stall the FIFO).
  a_dly_head_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dq_valid |-> ((dq_head.due - now_r) < TS_W'(DLY_DEPTH)));
  // Two writes never need the read port in the same cycle (distinct first data cycles).
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cmd_bypass && dq_pop));
  // A write only reads a whole line.
  a_line_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> (&c_mask_r));
  // No DFI overrun: a new burst never lands on a phase that the previous one still holds.
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cur_en & spill_en_r) == '0);
  // The encoder output lines up with stage D.
  a_enc_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enc_valid == d_valid_r);
  // Data beats never exceed one burst per cycle.
  a_beats_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_beats <= 4'd8);
`endif

endmodule
