// ard_ddr4_bus: data-bus rules of the test plan ("Data-bus rules") between the bursts of every
// rank of one channel, on the command stream as sent.
// Function: add() checks a new burst [s, e) in nCK of a rank and direction against the recent
// bursts (no overlap, the idle nCK between ranks and directions) and keeps it; each violation is
// returned in viol_q as "BUS: <text>". Bursts older than 64 nCK before the new one are dropped.
class ard_ddr4_bus;

  typedef struct {
    longint      s;
    longint      e;
    bit          wr;
    int unsigned rank;
  } burst_t;

  ard_ddr4_cfg cfg;
  burst_t      hist[$];
  string       viol_q[$];

  function new(ard_ddr4_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void reset();
    hist.delete();
  endfunction

  // Idle nCK required between burst a (earlier) and burst b.
  function int unsigned gap(burst_t a, burst_t b);
    if (!a.wr && !b.wr) return (a.rank == b.rank) ? 0 : cfg.rtr_rd + cfg.rd_pre2;
    if (a.wr && b.wr) return (a.rank == b.rank) ? 0 : cfg.rtr_wr + cfg.wr_pre2;
    if (!a.wr && b.wr) return 2 + cfg.rtw_extra + cfg.wr_pre2;
    return (a.rank == b.rank) ? 0 : cfg.rtr_rd + cfg.rd_pre2;
  endfunction

  // Checks burst n (command at nCK t); with commit = 0 the burst is not kept.
  function void add(burst_t n, longint t, bit commit = 1'b1);
    burst_t      a;
    burst_t      b;
    int unsigned g;
    foreach (hist[i]) begin
      if (hist[i].s <= n.s) begin
        a = hist[i];
        b = n;
      end else begin
        a = n;
        b = hist[i];
      end
      g = gap(a, b);
      if (b.s < a.e + g) begin
        viol_q.push_back($sformatf(
                         {
                           "BUS: nCK %0d: %s burst of rank %0d at [%0d,%0d) and %s burst of ",
                           "rank %0d at [%0d,%0d) need %0d idle nCK"
                         },
                         t,
                         a.wr ? "write" : "read",
                         a.rank,
                         a.s,
                         a.e,
                         b.wr ? "write" : "read",
                         b.rank,
                         b.s,
                         b.e,
                         g
                         ));
      end
    end
    if (!commit) return;
    while (hist.size() > 0 && hist[0].e + 64 < n.s) void'(hist.pop_front());
    hist.push_back(n);
  endfunction

endclass
