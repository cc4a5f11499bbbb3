// dpath5_dfi: the DFI data model of one subchannel. Write side: every expected data phase of
// every write (its first phase at the write latency from the command phase) must carry
// dfi_wrdata_en with the expected two beats and the rank's chip select, and no other phase may
// carry an enable; each burst as driven is stored by its line address when its last phase has
// passed. Read side: each read's burst is played back on its 8 phases from the read latency
// with dfi_rddata_valid, with the read's faults (a dropped valid, an extra valid on the phase
// before the burst); idle phases carry random data. It also checks the per-cycle events
// (o_wr_beats, o_rd_beats, o_rd_valid_err) and the cycle in which each line leaves the capture
// stage: the cycle after its last data phase.
class dpath5_dfi;
  vif_t            vif;
  dpath5_wr        wr_at[longint];       // absolute phase -> write whose burst holds it
  bit [639:0]      mem[bit [31:0]];
  bit [31:0]       lines[$];             // line addresses with a stored burst
  bit [PAIR_W-1:0] rd_pair[longint];
  bit              rd_valid[longint];
  bit              rd_err_cycle[longint];  // cycles with a valid fault
  bit              cap_cycle[longint];     // cycles in which a line leaves the capture stage
  bit [3:0]        last_valid;
  int unsigned     errors;
  int unsigned     n_wr_bursts;
  int unsigned     n_rd_bursts;
  int unsigned     n_valid_err;

  function new(vif_t v);
    vif = v;
    errors = 0;
    n_wr_bursts = 0;
    n_rd_bursts = 0;
    n_valid_err = 0;
    last_valid = '0;
  endfunction

  function void fail(string s);
    if (errors < 20) $display("ERROR: DFI: %s", s);
    errors++;
  endfunction

  function void expect_write(dpath5_wr w);
    for (int i = 0; i < BURST_PHASES; i++) begin
      if (wr_at.exists(w.a + i)) fail($sformatf("write %0d overlaps another burst", w.id));
      wr_at[w.a+i] = w;
    end
  endfunction

  function bit rd_phase_busy(longint p);
    return rd_pair.exists(p);
  endfunction

  function void expect_read(dpath5_rd r);
    for (int i = 0; i < BURST_PHASES; i++) begin
      if (rd_pair.exists(r.a + i)) fail($sformatf("read %0d overlaps another burst", r.id));
      rd_pair[r.a+i]  = r.burst[i*PAIR_W+:PAIR_W];
      rd_valid[r.a+i] = !(r.drop && (i == int'(r.drop_phase)));
    end
    if (r.drop) rd_err_cycle[(r.a+r.drop_phase)/4] = 1'b1;
    if (r.extra) begin
      rd_pair[r.a-1]  = {$urandom(), $urandom(), 16'($urandom())};
      rd_valid[r.a-1] = 1'b1;
      rd_err_cycle[(r.a-1)/4] = 1'b1;
    end
    r.x = (r.a + BURST_PHASES - 1) / 4;
    cap_cycle[r.x+1] = 1'b1;
    // A capture order fault is reported with the line, in the cycle it leaves the capture.
    if (r.order_inj) rd_err_cycle[r.x] = 1'b1;
  endfunction

  function bit idle(longint cyc);
    return (wr_at.size() == 0) && (rd_pair.size() == 0) && (cap_cycle.size() == 0);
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
      p  = 4 * cyc + q;
      en = vif.dfi_wrdata_en[q];
      n_en += en;
      if (wr_at.exists(p)) begin
        dpath5_wr w;
        int unsigned i;
        w = wr_at[p];
        i = unsigned'(p - w.a);
        wr_at.delete(p);
        if (!en) begin
          fail($sformatf(
               "cycle %0d phase %0d: write %0d data phase %0d without enable", cyc, q, w.id, i));
        end else begin
          if (vif.dfi_wrdata[q*PAIR_W+:PAIR_W] !== w.exp_burst[i*PAIR_W+:PAIR_W]) begin
            fail($sformatf(
                 "cycle %0d phase %0d: write %0d beats %0d-%0d: %h, expected %h",
                 cyc,
                 q,
                 w.id,
                 2 * i,
                 2 * i + 1,
                 vif.dfi_wrdata[q*PAIR_W+:PAIR_W],
                 w.exp_burst[i*PAIR_W+:PAIR_W]
                 ));
          end
          if (vif.dfi_wrdata_cs_n[q] !== ~(2'b01 << w.addr.rank)) begin
            fail($sformatf(
                 "cycle %0d phase %0d: write %0d cs_n %b", cyc, q, w.id, vif.dfi_wrdata_cs_n[q]));
          end
        end
        w.got_burst[i*PAIR_W+:PAIR_W] = vif.dfi_wrdata[q*PAIR_W+:PAIR_W];
        if (i == BURST_PHASES - 1) begin
          if (!mem.exists(w.addr)) lines.push_back(w.addr);
          mem[w.addr] = w.got_burst;
          n_wr_bursts++;
        end
      end else if (en !== 1'b0) begin
        fail($sformatf("cycle %0d phase %0d: write data enable %b where no burst is due", cyc, q, en
             ));
      end else if (vif.dfi_wrdata_cs_n[q] !== 2'b11) begin
        fail($sformatf(
             "cycle %0d phase %0d: chip select %b without data", cyc, q, vif.dfi_wrdata_cs_n[q]));
      end
    end
    if (vif.wr_beats !== 4'(2 * n_en)) begin
      fail($sformatf("cycle %0d: o_wr_beats %0d with %0d enabled phases", cyc, vif.wr_beats, n_en));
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
    if (vif.rd_valid_err === 1'b1) n_valid_err++;
    rd_err_cycle.delete(cyc - 1);
    if (vif.rd_beats !== 4'(2 * $countones(last_valid))) begin
      fail($sformatf(
           "cycle %0d: o_rd_beats %0d, expected %0d", cyc, vif.rd_beats, 2 * $countones(last_valid)
           ));
    end
    last_valid = vif.dfi_rddata_valid;
    if (vif.cap_valid !== cap_cycle.exists(cyc)) begin
      fail($sformatf(
           "cycle %0d: capture output valid %b, expected %b",
           cyc,
           vif.cap_valid,
           cap_cycle.exists(
               cyc
           )
           ));
    end
    if (cap_cycle.exists(cyc)) n_rd_bursts++;
    cap_cycle.delete(cyc);
  endfunction
endclass
