// ard_port_rob: reorder buffer and R beat sequencer of the port front-end.
// Function: CFG.ROB_SLOTS line slots, filled by the read return path of each channel (one fill
// per channel per cycle, never held); one ard_ram_1r1w line bank per channel, written only by
// its channel, and per slot the bank that holds its line, a full and an error flag and a link
// to the slot of the next visit of the same transaction.
// The sequencer holds one transaction at a time, taken from the registered offer of
// ard_port_rd when empty or with its last beat; before its first beat it may move to an offer
// whose line has arrived; from the first beat on it runs to RLAST without interleaving. Each
// beat reads the whole line of its visit from the slot's bank (or takes it from the fill input
// when the line arrives in that cycle: reorder bypass) and sends the beat's bus-width part
// with fresh even byte parity. A slot is released with the last beat of its visit.
// Fail-safe (i_fs): every slot that is allocated and still waits for its line is marked full
// with an error (a fail-safe line): its beats are answered SLVERR with zero data. A read whose
// stream carried a fail-safe line, or that was decoded in the fail-safe, pulses o_fs_txn with
// its last beat.
// Latency: fill of the slot the sequencer waits for in cycle c -> R FIFO write in c+1.
// Handshakes: the fill is always accepted; the R FIFO write side is valid/ready, the output
// register holds its beat while not ready.
module ard_port_rob
  import ard_pkg::*;
  import ard_port_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  // Fail-safe: answer the slots still waiting for their line
  input  logic                          i_fs,
  // Reorder-buffer fills from the read return path of each channel
  input  logic [CFG.NUM_CH-1:0]                 i_rob_wr_valid,
  input  logic [CFG.NUM_CH-1:0][CFG.SLOT_W-1:0] i_rob_wr_slot,
  input  logic [CFG.NUM_CH-1:0][CFG.LINE_W-1:0] i_rob_wr_data,
  input  logic [CFG.NUM_CH-1:0]                 i_rob_wr_err,
  // Slot allocation events from ard_port_rd
  input  logic                          i_alloc_valid,
  input  logic                          i_alloc_first,
  input  logic [CFG.RD_TXN_W-1:0]       i_alloc_txn,
  input  logic [CFG.SLOT_W-1:0]         i_alloc_slot,
  input  logic [CFG.SLOT_W-1:0]         i_alloc_prev,
  // Next transaction offered by ard_port_rd
  output logic                          o_eng_valid,
  output logic [CFG.RD_TXN_W-1:0]       o_eng_txn,
  output logic                          o_take,          // load the offer now
  output logic                          o_take_switch,   // ... in place of an unstarted one
  input  logic                          i_pick_valid,
  input  logic                          i_pick_ready,    // the offer's first line is in its slot
  input  logic                          i_pick_succ,     // the offer is the same-ID successor
  input  logic [CFG.RD_TXN_W-1:0]       i_pick_txn,
  input  logic [AXI_ID_W-1:0]           i_pick_id,
  input  logic [PAGE_W-1:0]             i_pick_addr,
  input  logic [AXI_LEN_W-1:0]          i_pick_len,
  input  logic [AXI_SIZE_W-1:0]         i_pick_size,
  input  logic [AXI_BURST_W-1:0]        i_pick_burst,
  input  txn_kind_e                     i_pick_kind,
  input  logic                          i_pick_excl,     // exclusive read: beats EXOKAY
  input  logic [CFG.SLOT_W-1:0]         i_pick_slot,
  input  logic                          i_pick_fs,       // decoded in the fail-safe
  // Sequencer events to ard_port_rd
  output logic                          o_commit_valid,
  output logic [CFG.RD_TXN_W-1:0]       o_commit_txn,
  output logic                          o_done_valid,
  output logic [CFG.RD_TXN_W-1:0]       o_done_txn,
  output logic                          o_free_valid,
  output logic [CFG.SLOT_W-1:0]         o_free_slot,
  // R FIFO write side
  output logic                          o_r_valid,
  input  logic                          i_r_ready,
  output logic [AXI_ID_W-1:0]           o_r_id,
  output logic [CFG.AXI_DATA_W-1:0]     o_r_data,
  output logic [CFG.AXI_STRB_W-1:0]     o_r_par,
  output logic [AXI_RESP_W-1:0]         o_r_resp,
  output logic                          o_r_last,
  // Fail-safe: a read answered (in part) by the fail-safe, with its last beat
  output logic                          o_fs_txn,
  // Status
  output logic                          o_busy
);

  localparam int unsigned S = CFG.ROB_SLOTS;
  localparam int unsigned SW = CFG.SLOT_W;
  localparam int unsigned TW = CFG.RD_TXN_W;
  localparam int unsigned OFFS = CFG.OFFS_W;
  localparam int unsigned BUS = CFG.AXI_DATA_W;
  localparam int unsigned BUS_W = $clog2(CFG.AXI_STRB_W);
  localparam int unsigned CHUNKS = CFG.BEATS_PER_LINE;
  localparam int unsigned CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int unsigned NCH = CFG.NUM_CH;
  localparam int unsigned CH_W = clog2_min1(NCH);

  // ---------------------------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------------------------
  logic [S-1:0]         full_r;     // line written, not yet released
  logic [S-1:0]         full_nxt;
  logic [S-1:0]         err_r;      // line returned with an error
  logic [S-1:0]         err_nxt;
  logic [S-1:0]         link_ok_r;  // link_r holds the slot of the next visit
  logic [S-1:0]         link_ok_nxt;
  logic [S-1:0][SW-1:0] link_r;
  logic [S-1:0]         held_r;     // allocated to a visit, not yet released
  logic [S-1:0]         held_nxt;
  logic [S-1:0]         fsl_r;      // answered by the fail-safe (no line)
  logic [S-1:0]         fsl_nxt;
  logic [S-1:0]         fs_fill;
  logic [S-1:0][CH_W-1:0] bank_r;   // channel whose bank holds the slot's line
  logic [CH_W-1:0]      slot_bank;  // bank of the current visit's slot

  // ---------------------------------------------------------------------------------------------
  // Sequencer state
  // ---------------------------------------------------------------------------------------------
  logic                   eng_valid_r;    // holds a transaction
  logic                   eng_valid_nxt;
  logic                   eng_commit_r;   // first beat sent: runs to RLAST
  logic                   eng_commit_nxt;
  logic                   eng_slot_ok_r;  // eng_slot_r is the slot of the current visit
  logic                   eng_slot_ok_nxt;
  logic [TW-1:0]          eng_txn_r;
  logic [TW-1:0]          eng_txn_nxt;
  logic [AXI_ID_W-1:0]    eng_id_r;
  logic [AXI_ID_W-1:0]    eng_id_nxt;
  logic [PAGE_W-1:0]      eng_addr_r;     // address of the next beat
  logic [PAGE_W-1:0]      eng_addr_nxt;
  logic [AXI_LEN_W-1:0]   eng_left_r;     // beats after the next one
  logic [AXI_LEN_W-1:0]   eng_left_nxt;
  logic [AXI_SIZE_W-1:0]  eng_size_r;
  logic [AXI_SIZE_W-1:0]  eng_size_nxt;
  logic [AXI_BURST_W-1:0] eng_burst_r;
  logic [AXI_BURST_W-1:0] eng_burst_nxt;
  logic [PAGE_W-1:0]      eng_wmask_r;
  logic [PAGE_W-1:0]      eng_wmask_nxt;
  txn_kind_e              eng_kind_r;
  txn_kind_e              eng_kind_nxt;
  logic                   eng_excl_r;
  logic                   eng_excl_nxt;
  logic [SW-1:0]          eng_slot_r;
  logic [SW-1:0]          eng_slot_nxt;
  logic                   eng_fs_r;       // a beat of the stream was a fail-safe answer
  logic                   eng_fs_nxt;

  logic              nodata;
  logic              byp_hit;
  logic              slot_full;
  logic              data_ok;
  logic              s1_stall;
  logic              fire;
  logic              beat_last;
  logic [PAGE_W-1:0] addr_nx;
  logic              visit_end;
  logic              src_byp;
  logic              beat_err;
  logic              load;
  logic              switch_ok;
  logic              alloc_next;
  logic              alloc_for_eng;
  logic [NCH-1:0]    byp_ch;     // channel c fills the current visit's slot in this cycle
  logic              byp_err;
  logic [CFG.LINE_W-1:0] byp_data;

  // Bypass of a fill into the slot of the current visit. The channels fill different slots
  // (a slot holds one line of one channel; assertion), so at most one channel matches.
  always_comb begin : c_byp
    byp_err  = 1'b0;
    byp_data = '0;
    for (int c = 0; c < NCH; c++) begin
      byp_ch[c] = i_rob_wr_valid[c] && (i_rob_wr_slot[c] == eng_slot_r);
      byp_err   = byp_err | (byp_ch[c] && i_rob_wr_err[c]);
      byp_data  = byp_data | ({CFG.LINE_W{byp_ch[c]}} & i_rob_wr_data[c]);
    end
  end

  assign nodata    = (eng_kind_r != TXN_OK);
  assign byp_hit   = eng_slot_ok_r && (|byp_ch);
  assign slot_full = full_r[eng_slot_r];
  assign data_ok   = nodata || (eng_slot_ok_r && (slot_full || byp_hit));
  assign fire      = eng_valid_r && !s1_stall && data_ok;
  assign beat_last = (eng_left_r == '0);
  assign addr_nx   = beat_next(eng_addr_r, eng_size_r, eng_burst_r, eng_wmask_r);
  assign visit_end = beat_last || (addr_nx[PAGE_W-1:OFFS] != eng_addr_r[PAGE_W-1:OFFS]);
  assign src_byp   = !slot_full;
  assign beat_err  = src_byp ? byp_err : err_r[eng_slot_r];
  // Take the offer when empty or with the last beat; before the first beat, move to an offer
  // whose line has arrived when the own line has not (never to the own same-ID successor).
  assign switch_ok = eng_valid_r && !eng_commit_r && !fire && !nodata && !slot_full &&
      i_pick_valid && i_pick_ready && !i_pick_succ;
  assign load      = !eng_valid_r || (fire && beat_last) || switch_ok;
  // The visit after the current one gets its slot in this very cycle.
  assign alloc_next = i_alloc_valid && !i_alloc_first && (i_alloc_txn == eng_txn_r) &&
      (i_alloc_prev == eng_slot_r);
  assign alloc_for_eng = i_alloc_valid && !i_alloc_first && (i_alloc_txn == eng_txn_r);

  assign o_eng_valid    = eng_valid_r;
  assign o_eng_txn      = eng_txn_r;
  assign o_take         = load && i_pick_valid;
  assign o_take_switch  = switch_ok;
  assign o_commit_valid = fire && !eng_commit_r;
  assign o_commit_txn   = eng_txn_r;
  assign o_done_valid   = fire && beat_last;
  assign o_done_txn     = eng_txn_r;
  assign o_free_valid   = fire && !nodata && visit_end;
  assign o_free_slot    = eng_slot_r;

  always_comb begin : c_eng
    eng_valid_nxt   = eng_valid_r;
    eng_commit_nxt  = eng_commit_r;
    eng_slot_ok_nxt = eng_slot_ok_r;
    eng_txn_nxt     = eng_txn_r;
    eng_id_nxt      = eng_id_r;
    eng_addr_nxt    = eng_addr_r;
    eng_left_nxt    = eng_left_r;
    eng_size_nxt    = eng_size_r;
    eng_burst_nxt   = eng_burst_r;
    eng_wmask_nxt   = eng_wmask_r;
    eng_kind_nxt    = eng_kind_r;
    eng_excl_nxt    = eng_excl_r;
    eng_slot_nxt    = eng_slot_r;
    eng_fs_nxt      = eng_fs_r || (fire && !nodata && fsl_r[eng_slot_r]);
    if (load) begin
      eng_fs_nxt      = i_pick_fs;
      eng_valid_nxt   = i_pick_valid;
      eng_commit_nxt  = 1'b0;
      eng_slot_ok_nxt = (i_pick_kind == TXN_OK);
      eng_txn_nxt     = i_pick_txn;
      eng_id_nxt      = i_pick_id;
      eng_addr_nxt    = i_pick_addr;
      eng_left_nxt    = i_pick_len;
      eng_size_nxt    = i_pick_size;
      eng_burst_nxt   = i_pick_burst;
      eng_wmask_nxt   = (i_pick_burst == BURST_WRAP) ? wrap_mask(i_pick_len, i_pick_size) : '0;
      eng_kind_nxt    = i_pick_kind;
      eng_excl_nxt    = i_pick_excl;
      eng_slot_nxt    = i_pick_slot;
    end else if (fire) begin
      eng_commit_nxt = 1'b1;
      eng_addr_nxt   = addr_nx;
      eng_left_nxt   = eng_left_r - 1'b1;
      if (!nodata && visit_end) begin
        if (link_ok_r[eng_slot_r]) begin
          eng_slot_nxt    = link_r[eng_slot_r];
          eng_slot_ok_nxt = 1'b1;
        end else if (alloc_next) begin
          eng_slot_nxt    = i_alloc_slot;
          eng_slot_ok_nxt = 1'b1;
        end else begin
          eng_slot_ok_nxt = 1'b0;
        end
      end
    end else if (eng_valid_r && !nodata && !eng_slot_ok_r && alloc_for_eng) begin
      // The stream released its last slot before the next visit had one: the next
      // allocation of this transaction is that visit.
      eng_slot_nxt    = i_alloc_slot;
      eng_slot_ok_nxt = 1'b1;
    end
  end

  // Fail-safe answer of every held slot that has no line yet (fills are not taken then).
  assign fs_fill = {S{i_fs}} & held_r & ~full_r;

  always_comb begin : c_slots
    full_nxt    = full_r | fs_fill;
    err_nxt     = err_r | fs_fill;
    fsl_nxt     = fsl_r | fs_fill;
    held_nxt    = held_r;
    link_ok_nxt = link_ok_r;
    for (int c = 0; c < NCH; c++) begin
      if (i_rob_wr_valid[c]) begin
        full_nxt[i_rob_wr_slot[c]] = 1'b1;
        err_nxt[i_rob_wr_slot[c]]  = i_rob_wr_err[c];
        fsl_nxt[i_rob_wr_slot[c]]  = 1'b0;
      end
    end
    if (o_free_valid) begin
      full_nxt[eng_slot_r] = 1'b0;
      held_nxt[eng_slot_r] = 1'b0;
      fsl_nxt[eng_slot_r]  = 1'b0;
    end
    if (i_alloc_valid) held_nxt[i_alloc_slot] = 1'b1;
    if (i_alloc_valid && !i_alloc_first) link_ok_nxt[i_alloc_prev] = 1'b1;
    if (i_alloc_valid) link_ok_nxt[i_alloc_slot] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_valid_r   <= 1'b0;
      eng_commit_r  <= 1'b0;
      eng_slot_ok_r <= 1'b0;
      full_r        <= '0;
      err_r         <= '0;
      link_ok_r     <= '0;
      held_r        <= '0;
      fsl_r         <= '0;
      eng_fs_r      <= 1'b0;
    end else begin
      eng_valid_r   <= eng_valid_nxt;
      eng_commit_r  <= eng_commit_nxt;
      eng_slot_ok_r <= eng_slot_ok_nxt;
      full_r        <= full_nxt;
      err_r         <= err_nxt;
      link_ok_r     <= link_ok_nxt;
      held_r        <= held_nxt;
      fsl_r         <= fsl_nxt;
      eng_fs_r      <= eng_fs_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    eng_txn_r   <= eng_txn_nxt;
    eng_id_r    <= eng_id_nxt;
    eng_addr_r  <= eng_addr_nxt;
    eng_left_r  <= eng_left_nxt;
    eng_size_r  <= eng_size_nxt;
    eng_burst_r <= eng_burst_nxt;
    eng_wmask_r <= eng_wmask_nxt;
    eng_kind_r  <= eng_kind_nxt;
    eng_excl_r  <= eng_excl_nxt;
    eng_slot_r  <= eng_slot_nxt;
    if (i_alloc_valid && !i_alloc_first) link_r[i_alloc_prev] <= i_alloc_slot;
  end

  // ---------------------------------------------------------------------------------------------
  // Line RAM and output stage
  // ---------------------------------------------------------------------------------------------
  logic [NCH-1:0][CFG.LINE_W-1:0] ram_rdata;
  logic [CH_W-1:0]       s1_bank_r;  // bank read for the beat in the output stage
  logic                  s1_valid_r;
  logic                  s1_valid_nxt;
  logic [AXI_ID_W-1:0]   s1_id_r;
  logic [CHUNK_W-1:0]    s1_chunk_r;
  logic                  s1_last_r;
  logic [AXI_RESP_W-1:0] s1_resp_r;
  logic [AXI_RESP_W-1:0] beat_resp;
  logic                  s1_byp_r;
  logic                  s1_zero_r;   // fail-safe line: no data (the slot was never written)
  logic [CFG.LINE_W-1:0] s1_line_r;  // line taken from the fill input (bypass)
  logic [CFG.LINE_W-1:0] s1_line;
  logic [BUS-1:0]        s1_data;

  // One line bank per channel: each takes its channel's fills in the cycle they arrive, so
  // fills are never held or merged and no staging is needed, whatever the channels' rates.
  for (genvar c = 0; c < NCH; c++) begin : g_bank
    ard_ram_1r1w #(
      .WIDTH (CFG.LINE_W),
      .DEPTH (S)
    ) u_ram (
      .i_clk   (i_clk),
      .i_wen   (i_rob_wr_valid[c]),
      .i_waddr (i_rob_wr_slot[c]),
      .i_wdata (i_rob_wr_data[c]),
      .i_ren   (fire && !nodata && !src_byp && (slot_bank == CH_W'(c))),
      .i_raddr (eng_slot_r),
      .o_rdata (ram_rdata[c])
    );
  end

  // Bank of each slot's line, written with the fill (one channel: always bank 0).
  if (NCH > 1) begin : g_bank_sel
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_r <= '0;
      end else begin
        for (int c = 0; c < NCH; c++) begin
          if (i_rob_wr_valid[c]) bank_r[i_rob_wr_slot[c]] <= CH_W'(c);
        end
      end
    end
  end else begin : g_bank_one
    assign bank_r = '0;
  end
  assign slot_bank = bank_r[eng_slot_r];

  assign s1_stall     = s1_valid_r && !i_r_ready;
  assign s1_valid_nxt = fire || s1_stall;

  always_comb begin : c_beat_resp
    case (eng_kind_r)
      TXN_SLVERR: beat_resp = RESP_SLVERR;
      TXN_DECERR: beat_resp = RESP_DECERR;
      // An exclusive read is monitored from its grant on: its clean beats are EXOKAY.
      default:    beat_resp = beat_err ? RESP_SLVERR : (eng_excl_r ? RESP_EXOKAY : RESP_OKAY);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= s1_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      s1_id_r     <= eng_id_r;
      s1_chunk_r  <= CHUNK_W'(eng_addr_r[OFFS-1:BUS_W]);
      s1_last_r   <= beat_last;
      s1_resp_r   <= beat_resp;
      s1_byp_r    <= src_byp;
      s1_bank_r   <= slot_bank;
      s1_zero_r   <= nodata || (!src_byp && fsl_r[eng_slot_r]);
    end
    if (fire && !nodata && src_byp) s1_line_r <= byp_data;
  end

  assign s1_line = s1_byp_r ? s1_line_r : ram_rdata[s1_bank_r];

  always_comb begin : c_r_data
    s1_data = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      if (s1_chunk_r == CHUNK_W'(c)) s1_data = s1_line[c*BUS+:BUS];
    end
    if (s1_zero_r) s1_data = '0;
    for (int k = 0; k < CFG.AXI_STRB_W; k++) begin
      o_r_par[k] = ^s1_data[k*8+:8];
    end
  end

  assign o_r_valid = s1_valid_r;
  assign o_r_id    = s1_id_r;
  assign o_r_data  = s1_data;
  assign o_r_resp  = s1_resp_r;
  assign o_r_last  = s1_last_r;
  assign o_fs_txn  = fire && beat_last && (eng_fs_r || (!nodata && fsl_r[eng_slot_r]));
  assign o_busy    = eng_commit_r || s1_valid_r || (|full_r);

  if (!cfg_ok(CFG) || (CHUNKS < 2)) begin : g_cfg_check
    $error("ard_port_rob: unsupported configuration");
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < NCH; c++) begin : g_fill_sva
    a_fill_free_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rob_wr_valid[c] |-> !full_r[i_rob_wr_slot[c]]);
    // Slots are held from their allocation to their release; a fill only into a held slot.
    a_fill_held_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rob_wr_valid[c] |-> held_r[i_rob_wr_slot[c]]);
    // Two channels never fill one slot in the same cycle (a slot holds one line).
    for (genvar d = c + 1; d < NCH; d++) begin : g_pair
      a_fill_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_rob_wr_valid[c] && i_rob_wr_valid[d]) |-> (i_rob_wr_slot[c] != i_rob_wr_slot[d]));
    end
  end
  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !held_r[i_alloc_slot]);
  a_fs_no_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fs |-> (i_rob_wr_valid == '0));
  a_byp_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(byp_ch));
  a_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid |-> (slot_full || byp_hit));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_r_valid && !i_r_ready) |=>
      (o_r_valid && $stable(
      o_r_id
  ) && $stable(
      o_r_data
  ) && $stable(
      o_r_resp
  ) && $stable(
      o_r_last
  )));
  a_commit_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (eng_commit_r && !(fire && beat_last)) |=> (eng_commit_r && $stable(
      eng_txn_r
  )));
  a_offer_not_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (eng_valid_r && i_pick_valid) |-> (i_pick_txn != eng_txn_r));
`endif

endmodule
