// ard_starve5_mon: queue waits of the two DDR5 subchannels of server-ddr5 for the starvation
// bound, as ard_perf_mon measures them at DDR4: a line's wait runs from its insertion into the
// read or write queue of its subchannel (probed on the controller's queue inserts, control
// interface sc_*_ins_*) to the column command of the line on that subchannel's DFI, less the
// cycles its rank spends in refresh (REFab to REFab + tRFC1, from the DFI). The DFI of each
// subchannel is decoded with the DFI agent's DDR5 decoder (ard_ddr5_decode, the DDR5 command
// truth table, not the controller's encoding); ACTs give each bank's open row, so every column
// command names its line (rank, bank group, bank, row R16..R0, column C10..C4), matched with
// the oldest unserved insert of the same line and direction. REFsb is counted, not excluded.
// Timing: inserts and the DFI are sampled at the same clock edge, as in ard_perf_mon; the DFI
// is decoded from the first cycle with every chip select high.
class ard_starve5_mon;

  localparam int unsigned NSC = 2;
  localparam int unsigned NR = ard_tb_cfg_pkg::TB_NUM_RANKS;
  localparam int unsigned BANKS = 32;
  localparam int unsigned PHASES = 4;

  typedef ard_dfi_agent_pkg::ard_ddr5_decode dec_t;

  typedef struct {
    int unsigned key;    // {rank, bg, ba, row R16..R0, column C10..C4}: bits 30:0 of the line
    bit          is_wr;
    longint      cycle;
  } ins_t;

  ard_dfi5_vif_t vif[NSC];
  ard_ctrl_vif_t ctrl;
  int unsigned   trfc_cycles;    // tRFC1 rounded up to controller cycles

  dec_t          dec[NSC];
  bit            started;
  longint        cycle;
  int unsigned   open_row[NSC][NR][BANKS];
  bit            row_open[NSC][NR][BANKS];
  longint        ref_cycles[NSC][NR][$];
  ins_t          pend[NSC][$];   // inserts whose column command has not been seen

  // Results
  longint        max_wait;
  longint        max_wait_rd;
  longint        max_wait_wr;
  longint        max_wait_sc[NSC];
  longint        n_wait;
  longint        n_ins;
  longint        n_col;
  longint        n_col_unmatched;  // column commands with no insert of their line
  longint        n_refab;
  longint        n_refsb;
  longint        n_illegal;

  function new(ard_dfi5_vif_t vif0, ard_dfi5_vif_t vif1, ard_ctrl_vif_t ctrl_if,
               int unsigned trfc_nck);
    vif[0] = vif0;
    vif[1] = vif1;
    ctrl = ctrl_if;
    trfc_cycles = (trfc_nck + 3) / 4;
    started = 1'b0;
    cycle = 0;
    max_wait = 0;
    max_wait_rd = 0;
    max_wait_wr = 0;
    n_wait = 0;
    n_ins = 0;
    n_col = 0;
    n_col_unmatched = 0;
    n_refab = 0;
    n_refsb = 0;
    n_illegal = 0;
    for (int c = 0; c < NSC; c++) begin
      dec[c] = new(NR);
      max_wait_sc[c] = 0;
      foreach (row_open[c, r, b]) row_open[c][r][b] = 1'b0;
    end
  endfunction

  task run();
    forever begin
      @(posedge vif[0].clk);
      cycle++;
      sample ();
    end
  endtask

  function void add_ins(int unsigned c, bit [31:0] line, bit is_wr);
    ins_t q;
    q.key = line[30:0];
    q.is_wr = is_wr;
    q.cycle = cycle;
    pend[c].push_back(q);
    n_ins++;
  endfunction

  function void sample ();
    bit [3:0] cs_n;
    for (int c = 0; c < NSC; c++) begin
      if (ctrl.sc_rq_ins_valid[c] === 1'b1) add_ins(c, ctrl.sc_rq_ins_addr[c], 1'b0);
      if (ctrl.sc_rmw_ins_valid[c] === 1'b1) add_ins(c, ctrl.sc_rmw_ins_addr[c], 1'b0);
      if (ctrl.sc_wq_ins_valid[c] === 1'b1) add_ins(c, ctrl.sc_wq_ins_addr[c], 1'b1);
    end
    // Decoding starts at a cycle with every chip select of both subchannels high, so that no
    // two-cycle command is cut.
    if (!started) begin
      started = 1'b1;
      for (int c = 0; c < NSC; c++) begin
        if (vif[c].dfi_cs_n !== '1) started = 1'b0;
      end
      if (!started) return;
    end
    for (int c = 0; c < NSC; c++) begin
      for (int p = 0; p < PHASES; p++) begin
        cs_n = '1;
        for (int r = 0; r < NR; r++) cs_n[r] = (vif[c].dfi_cs_n[p][r] !== 1'b0);
        dec[c].phase(cycle * PHASES + p, vif[c].dfi_address[p], cs_n, vif[c].dfi_parity_in[p]);
      end
      while (dec[c].cmd_q.size() != 0) handle_cmd(c, dec[c].cmd_q.pop_front());
    end
  endfunction

  function void handle_cmd(int unsigned c, dec_t::cmd_t d);
    longint t;
    t = d.t / PHASES;  // controller cycle of the command's first phase
    case (d.kind)
      dec_t::D5D_ACT: begin
        open_row[c][d.rank][d.bg*4+d.ba] = d.row;
        row_open[c][d.rank][d.bg*4+d.ba] = 1'b1;
      end
      dec_t::D5D_PREPB: row_open[c][d.rank][d.bg*4+d.ba] = 1'b0;
      dec_t::D5D_PREAB: begin
        for (int b = 0; b < BANKS; b++) row_open[c][d.rank][b] = 1'b0;
      end
      dec_t::D5D_PRESB: begin
        for (int g = 0; g < 8; g++) row_open[c][d.rank][g*4+d.ba] = 1'b0;
      end
      dec_t::D5D_REFAB: begin
        ref_cycles[c][d.rank].push_back(t);
        n_refab++;
      end
      dec_t::D5D_REFSB: n_refsb++;
      dec_t::D5D_ILLEGAL: n_illegal++;
      dec_t::D5D_RD, dec_t::D5D_RDA, dec_t::D5D_WR, dec_t::D5D_WRA: begin
        col_cmd(c, d, t);
      end
      default: ;
    endcase
  endfunction

  // Cycles of rank r of subchannel c inside a REFab window between cycles t0 and t1.
  function longint refresh_cycles(int unsigned c, int unsigned r, longint t0, longint t1);
    longint excl;
    longint lo;
    longint hi;
    excl = 0;
    foreach (ref_cycles[c][r][j]) begin
      lo = ref_cycles[c][r][j];
      hi = lo + longint'(trfc_cycles);
      if (lo < t0) lo = t0;
      if (hi > t1) hi = t1;
      if (hi > lo) excl += hi - lo;
    end
    return excl;
  endfunction

  function void col_cmd(int unsigned c, dec_t::cmd_t d, longint t);
    int unsigned bank;
    bit          wr;
    bit [30:0]   key;
    longint      w;
    bank = d.bg * 4 + d.ba;
    wr = (d.kind == dec_t::D5D_WR) || (d.kind == dec_t::D5D_WRA);
    n_col++;
    // Line of the command, in the controller's DDR5 line layout: [30:25] {rank, bg, ba},
    // [24] 0, [23:7] row R16..R0, [6:0] column C10..C4.
    key = '0;
    key[30:25] = 6'({d.rank[0], d.bg[2:0], d.ba[1:0]});
    key[23:7] = 17'(open_row[c][d.rank][bank]);
    key[6:0] = 7'(d.col >> 4);
    if (!row_open[c][d.rank][bank]) n_col_unmatched++;
    else begin
      bit found;
      found = 1'b0;
      for (int k = 0; k < pend[c].size(); k++) begin
        if ((pend[c][k].key != key) || (pend[c][k].is_wr != wr)) continue;
        w = t - pend[c][k].cycle - refresh_cycles(c, d.rank, pend[c][k].cycle, t);
        if (w > max_wait) max_wait = w;
        if (wr && (w > max_wait_wr)) max_wait_wr = w;
        if (!wr && (w > max_wait_rd)) max_wait_rd = w;
        if (w > max_wait_sc[c]) max_wait_sc[c] = w;
        n_wait++;
        pend[c].delete(k);
        found = 1'b1;
        break;
      end
      if (!found) n_col_unmatched++;
    end
    if ((d.kind == dec_t::D5D_RDA) || (d.kind == dec_t::D5D_WRA)) row_open[c][d.rank][bank] = 1'b0;
  endfunction

  // Inserts whose column command has not been seen (their wait is not measured).
  function int unsigned n_pending();
    return pend[0].size() + pend[1].size();
  endfunction

endclass
