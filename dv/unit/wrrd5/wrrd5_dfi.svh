// wrrd5_dfi: the DFI data model of the subchannel. Write side: the WR bursts come in command
// order; every data phase of a burst must carry dfi_wrdata_en, the rank's chip select and the
// two beats of the expected burst, starting on the phase the write latency gives, and no other
// phase may carry an enable or a chip select; a completed burst is stored by its line address
// as driven. Read side: each attempt's burst is played back on its 8 phases from the read
// latency with dfi_rddata_valid (one left low for a dropped-valid fault); idle phases carry
// random data. The read data enable and its chip select must be on the 8 phases that start
// trddata_en phases after each RD's phase, and nowhere else. It also checks the per-cycle
// events o_wr_beats, o_rd_beats and o_rd_valid_err.
class wrrd5_dfi;
  vif_t            vif;
  wrrd5_wr         wr_q[$];
  int unsigned     wr_k;                  // phases of wr_q[0] seen
  bit [639:0]      got;
  bit [639:0]      mem[line_addr_t];
  bit [PAIR_W-1:0] rd_pair[longint];
  bit              rd_valid[longint];
  bit              rd_err_cycle[longint];
  bit              rden_rank[longint];     // phase -> rank of the read data enable
  bit [3:0]        last_valid;
  int unsigned     errors;
  int unsigned     n_wr_bursts;
  int unsigned     n_rd_bursts;

  function new(vif_t v);
    vif = v;
    errors = 0;
    n_wr_bursts = 0;
    n_rd_bursts = 0;
    wr_k = 0;
    last_valid = '0;
  endfunction

  function void fail(string s);
    if (errors < 20) $display("ERROR: DFI: %s", s);
    errors++;
  endfunction

  function void expect_write(wrrd5_wr w);
    wr_q.push_back(w);
  endfunction

  function void expect_read(wrrd5_rd r);
    for (int i = 0; i < BURST_PHASES; i++) begin
      if (rd_pair.exists(r.a + i)) fail($sformatf("read %0d overlaps another burst", r.id));
      rd_pair[r.a+i]  = r.burst[i*PAIR_W+:PAIR_W];
      rd_valid[r.a+i] = !(r.drop && (i == int'(r.drop_phase)));
    end
    if (r.drop) rd_err_cycle[(r.a+r.drop_phase)/4] = 1'b1;
    for (int i = 0; i < BURST_PHASES; i++) begin
      rden_rank[r.en_a+i] = r.req.addr[30];
    end
    r.x = (r.a + BURST_PHASES - 1) / 4;
    n_rd_bursts++;
  endfunction

  function bit idle();
    return (wr_q.size() == 0) && (rd_pair.size() == 0) && (rden_rank.size() == 0);
  endfunction

  function void drive(longint cyc);
    for (int q = 0; q < 4; q++) begin
      longint p;
      p = 4 * cyc + q;
      if (rd_pair.exists(p)) begin
        vif.dfi_rddata[q*PAIR_W+:PAIR_W] = rd_pair[p];
        vif.dfi_rddata_valid[q] = rd_valid[p];
        rd_pair.delete(p);
        rd_valid.delete(p);
      end else begin
        vif.dfi_rddata[q*PAIR_W+:PAIR_W] = {$urandom(), $urandom(), 16'($urandom())};
        vif.dfi_rddata_valid[q] = 1'b0;
      end
    end
  endfunction

  function void sample (longint cyc);
    int unsigned n_en;
    n_en = 0;
    for (int q = 0; q < 4; q++) begin
      longint p;
      bit en;
      bit due;
      p   = 4 * cyc + q;
      en  = (vif.dfi_wrdata_en[q] === 1'b1);
      due = (wr_q.size() != 0) && (p == wr_q[0].a + longint'(wr_k));
      n_en += en;
      if (vif.dfi_wrdata_en[q] !== 1'b0 && vif.dfi_wrdata_en[q] !== 1'b1) begin
        fail($sformatf("cycle %0d phase %0d: write data enable unknown", cyc, q));
      end
      if (due) begin
        wrrd5_wr w;
        w = wr_q[0];
        if (!en) begin
          fail($sformatf(
               "cycle %0d phase %0d: write %0d data phase %0d without enable", cyc, q, w.id, wr_k));
        end
        if (vif.dfi_wrdata[q*PAIR_W+:PAIR_W] !== w.exp_burst[wr_k*PAIR_W+:PAIR_W]) begin
          fail($sformatf(
               "cycle %0d phase %0d: write %0d (%h) beats %0d-%0d: %h, expected %h",
               cyc,
               q,
               w.id,
               w.addr,
               2 * wr_k,
               2 * wr_k + 1,
               vif.dfi_wrdata[q*PAIR_W+:PAIR_W],
               w.exp_burst[wr_k*PAIR_W+:PAIR_W]
               ));
        end
        if (vif.dfi_wrdata_cs_n[q] !== ~(2'b01 << w.addr[30])) begin
          fail($sformatf(
               "cycle %0d phase %0d: write %0d cs_n %b", cyc, q, w.id, vif.dfi_wrdata_cs_n[q]));
        end
        got[wr_k*PAIR_W+:PAIR_W] = vif.dfi_wrdata[q*PAIR_W+:PAIR_W];
        wr_k++;
        if (wr_k == BURST_PHASES) begin
          mem[w.addr]  = got;
          w.burst_done = 1'b1;
          w.done_cyc   = cyc;
          n_wr_bursts++;
          wr_k = 0;
          void'(wr_q.pop_front());
        end
      end else if (en) begin
        fail($sformatf("cycle %0d phase %0d: write data enable where no burst is due", cyc, q));
      end else if (vif.dfi_wrdata_cs_n[q] !== 2'b11) begin
        fail($sformatf(
             "cycle %0d phase %0d: chip select %b without data", cyc, q, vif.dfi_wrdata_cs_n[q]));
      end
    end
    if (vif.wr_beats !== 4'(2 * n_en)) begin
      fail($sformatf("cycle %0d: o_wr_beats %0d with %0d enabled phases", cyc, vif.wr_beats, n_en));
    end
    for (int q = 0; q < 4; q++) begin
      longint p;
      bit [1:0] cs_n;
      p = 4 * cyc + q;
      cs_n = rden_rank.exists(p) ? ~(2'b01 << rden_rank[p]) : 2'b11;
      if (vif.dfi_rddata_en[q] !== rden_rank.exists(p) || vif.dfi_rddata_cs_n[q] !== cs_n) begin
        fail($sformatf(
             "cycle %0d phase %0d: read data enable %b cs_n %b, expected %b %b",
             cyc,
             q,
             vif.dfi_rddata_en[q],
             vif.dfi_rddata_cs_n[q],
             rden_rank.exists(
                 p
             ),
             cs_n
             ));
      end
      rden_rank.delete(p);
    end
    // Read events are registered: they describe the previous cycle.
    if (vif.rd_valid_err !== rd_err_cycle.exists(cyc - 1)) begin
      fail($sformatf(
           "cycle %0d: o_rd_valid_err %b, expected %b",
           cyc,
           vif.rd_valid_err,
           rd_err_cycle.exists(
               cyc - 1
           )
           ));
    end
    rd_err_cycle.delete(cyc - 1);
    if (vif.rd_beats !== 4'(2 * $countones(last_valid))) begin
      fail($sformatf(
           "cycle %0d: o_rd_beats %0d, expected %0d", cyc, vif.rd_beats, 2 * $countones(last_valid)
           ));
    end
    last_valid = vif.dfi_rddata_valid;
  endfunction
endclass
