// ard_starve5_mon: line waits of the two DDR5 subchannels of server-ddr5 for the starvation
// bound, as ard_perf_mon measures them at DDR4. A line's wait runs to the column command of
// the line on its subchannel's DFI, less the cycles its rank spends in refresh (REFab to REFab
// + tRFC1, from the DFI), and is taken from two starts: the AXI handshake (AR, or the last W
// beat; the monitor is a listener of the AXI monitors), and the insertion into the read or
// write queue of its subchannel (probed on the controller's queue inserts, control interface
// sc_*_ins_*). The DFI of each subchannel is decoded with the DFI agent's DDR5 decoder
// (ard_ddr5_decode, the DDR5 command truth table, not the controller's encoding); ACTs give
// each bank's open row, so every column command names its line (rank, bank group, bank, row
// R16..R0, column C10..C4). A column command serves the oldest unserved insert of the same
// line and direction, and the oldest open AXI request of them (a write closes every open
// write request of its line, merged in the queue; a read served by forwarding is closed by its
// first R beat); the AXI line comes from the C++ model's DDR5 map. REFsb is counted, not
// excluded. Timing: inserts, AXI handshakes and the DFI are taken at the cycle count of the
// controller clock, as in ard_perf_mon; the DFI is decoded from the first cycle with every
// chip select high.
class ard_starve5_mon extends ard_axi_listener;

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
  // AXI side: open line requests per subchannel (key as the inserts'; cycle of the handshake)
  // and the transaction number of each read, to close its lines at its first R beat.
  typedef struct {
    int unsigned key;
    bit          is_wr;
    longint      cycle;
    int unsigned tag;
  } req_t;
  req_t          reqs[NSC][$];
  int unsigned   n_txn_tag;
  int unsigned   rd_tags[int unsigned][$];
  bit            r_first[int unsigned];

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
  // Results from the AXI handshake
  longint        max_axi_wait;
  longint        max_axi_wait_rd;
  longint        max_axi_wait_wr;
  longint        max_axi_wait_sc[NSC];
  longint        n_axi_wait;
  longint        n_axi_req;
  longint        n_axi_shared;     // matches with another open request of the line and direction
  longint        max_axi_wait_sole;  // the largest over the other matches
  longint        n_axi_unmapped;   // AXI lines outside the map (not tracked)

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
    max_axi_wait = 0;
    max_axi_wait_rd = 0;
    max_axi_wait_wr = 0;
    n_axi_wait = 0;
    n_axi_req = 0;
    n_axi_shared = 0;
    max_axi_wait_sole = 0;
    n_axi_unmapped = 0;
    n_txn_tag = 0;
    for (int c = 0; c < NSC; c++) begin
      dec[c] = new(NR);
      max_wait_sc[c] = 0;
      max_axi_wait_sc[c] = 0;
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
      match_axi(c, d.rank, key, wr, t);
    end
    if ((d.kind == dec_t::D5D_RDA) || (d.kind == dec_t::D5D_WRA)) row_open[c][d.rank][bank] = 1'b0;
  endfunction

  // Inserts whose column command has not been seen (their wait is not measured).
  function int unsigned n_pending();
    return pend[0].size() + pend[1].size();
  endfunction

  // AXI line requests neither served by a column command nor closed by an R beat.
  function int unsigned n_axi_open();
    return reqs[0].size() + reqs[1].size();
  endfunction

  // The column command of (key, wr) on subchannel c at cycle t, rank r: the oldest open AXI
  // request of the line and direction gives the wait; a write closes every open write request
  // of its line.
  function void match_axi(int unsigned c, int unsigned r, bit [30:0] key, bit wr, longint t);
    int     first;
    int     n_open;
    longint w;
    first = -1;
    n_open = 0;
    for (int k = 0; k < reqs[c].size(); k++) begin
      if ((reqs[c][k].key != key) || (reqs[c][k].is_wr != wr)) continue;
      if (first < 0) first = k;
      n_open++;
    end
    if (first < 0) return;
    w = t - reqs[c][first].cycle - refresh_cycles(c, r, reqs[c][first].cycle, t);
    if (w > max_axi_wait) max_axi_wait = w;
    if (wr && (w > max_axi_wait_wr)) max_axi_wait_wr = w;
    if (!wr && (w > max_axi_wait_rd)) max_axi_wait_rd = w;
    if (w > max_axi_wait_sc[c]) max_axi_wait_sc[c] = w;
    if (n_open > 1) n_axi_shared++;
    else if (w > max_axi_wait_sole) max_axi_wait_sole = w;
    n_axi_wait++;
    for (int k = reqs[c].size() - 1; k >= first; k--) begin
      if ((reqs[c][k].key != key) || (reqs[c][k].is_wr != wr)) continue;
      if (wr || (k == first)) reqs[c].delete(k);
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // AXI side
  // -------------------------------------------------------------------------------------------
  static function int unsigned axi_key(int unsigned port, bit is_wr, bit [15:0] id);
    return (port << 17) | (int'(is_wr) << 16) | int'(id);
  endfunction

  // The lines of transaction t as open requests, keyed as the inserts: the C++ model's DDR5
  // line address ([30] subchannel, [29] rank, [28:26] bg, [25:24] ba, [23:7] row, [6:0]
  // column) in the controller's layout ([30:25] {rank, bg, ba}, [24] 0).
  function void add_reqs(ard_axi_txn t, bit is_wr);
    int          la;
    bit [31:0]   l;
    bit [31:0]   seen[$];
    req_t        q;
    int unsigned c;
    for (int unsigned i = 0; i < t.num_beats(); i++) begin
      if (ard_model_pkg::ard_model_map(longint'(t.beat_addr(i)), la) == 0) begin
        n_axi_unmapped++;
        continue;
      end
      l = la;
      if ((seen.size() > 0) && (seen[$] == l)) continue;
      seen.push_back(l);
      c = int'(l[30]);
      q.key = '0;
      q.key[30:25] = l[29:24];
      q.key[23:0] = l[23:0];
      q.is_wr = is_wr;
      q.cycle = cycle;
      q.tag = n_txn_tag;
      reqs[c].push_back(q);
      n_axi_req++;
    end
  endfunction

  // First R beat of read `tag`: its line requests still open were served without a DRAM read.
  function void drop_reads(int unsigned tag);
    for (int c = 0; c < NSC; c++) begin
      for (int k = reqs[c].size() - 1; k >= 0; k--) begin
        if (!reqs[c][k].is_wr && (reqs[c][k].tag == tag)) reqs[c].delete(k);
      end
    end
  endfunction

  virtual function void on_aw(int unsigned port, ard_axi_txn t);
  endfunction

  virtual function void on_w(
      int unsigned port, ard_axi_txn t, int unsigned beat, bit [ard_tb_cfg_pkg::TB_DATA_W-1:0] data,
      bit [ard_tb_cfg_pkg::TB_STRB_W-1:0] strb, bit [ard_tb_cfg_pkg::TB_STRB_W-1:0] par);
    if (beat == t.num_beats() - 1) begin
      n_txn_tag++;
      add_reqs(t, 1'b1);
    end
  endfunction

  virtual function void on_b(int unsigned port, bit [15:0] id, bit [1:0] resp);
  endfunction

  virtual function void on_ar(int unsigned port, ard_axi_txn t);
    n_txn_tag++;
    rd_tags[axi_key(port, 1'b0, t.id)].push_back(n_txn_tag);
    add_reqs(t, 1'b0);
  endfunction

  virtual function void on_r(int unsigned port, bit [15:0] id,
                             bit [ard_tb_cfg_pkg::TB_DATA_W-1:0] data,
                             bit [ard_tb_cfg_pkg::TB_STRB_W-1:0] par, bit [1:0] resp, bit last);
    if (!r_first.exists(port) || r_first[port]) begin
      if (rd_tags.exists(
              axi_key(port, 1'b0, id)
          ) && (rd_tags[axi_key(
              port, 1'b0, id
          )].size() > 0)) begin
        drop_reads(rd_tags[axi_key(port, 1'b0, id)].pop_front());
      end
    end
    r_first[port] = last;
  endfunction

  virtual function void on_reset(int unsigned port);
    rd_tags.delete();
    r_first[port] = 1'b1;
    for (int c = 0; c < NSC; c++) reqs[c].delete();
  endfunction

endclass
