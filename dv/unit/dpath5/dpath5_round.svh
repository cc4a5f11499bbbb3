// dpath5_round: the settings of one round of traffic: DFI latencies, folding and ECC enables,
// the marked devices, the numbers of writes and reads, the command spacing, the decoded-line
// backpressure, the fault rates and the diagnostic injection. Round 0 takes the smallest
// latencies, round 1 the largest; the others are drawn with $urandom.
class dpath5_round;
  int unsigned idx;
  int unsigned wrlat;
  int unsigned trddata_en;
  int unsigned tphy_rdlat;
  bit          fold_en;
  bit          ecc_en;
  dev_mark_t   mark;
  int unsigned n_wr;
  int unsigned n_rd;
  int unsigned gap_pct;       // a possible command is left out (idle cycle)
  int unsigned dense_pct;     // a command takes its earliest phase (back to back on the bus)
  int unsigned rd_pct;        // a RD rather than a WR when both are possible
  int unsigned ready_pct;     // the decoded-line output is ready
  int unsigned rd_fault_pct;  // a read returns with a fault
  int unsigned wr_fault_pct;  // a write-buffer line carries a fault
  int unsigned poison_pct;    // a write-buffer line is stored poisoned
  bit          inj_en;
  logic [3:0]  inj_kind;
  int unsigned inj_pin;
  int unsigned inj_dev;
  bit [7:0]    inj_pattern;
  int unsigned inj_skip;
  bit          inj_half;
  bit          inj_addr_match;

  function new(int unsigned i);
    int unsigned rdsum;
    int unsigned r;
    idx = i;
    if (i == 0) begin
      wrlat = 12;
      rdsum = 3;
    end else if (i == 1) begin
      wrlat = 72;
      rdsum = 120;
    end else begin
      wrlat = $urandom_range(72, 12);
      rdsum = $urandom_range(120, 3);
    end
    trddata_en = $urandom_range(rdsum, 0);
    tphy_rdlat = rdsum - trddata_en;
    fold_en    = ($urandom_range(99) < 85);
    ecc_en     = (i < 2) || ($urandom_range(99) < 92);
    mark       = '0;
    mark.dev[0] = 5'($urandom_range(NUM_DEV - 1));
    mark.dev[1] = 5'($urandom_range(NUM_DEV - 1));
    r = $urandom_range(99);
    if (i >= 2 && r < 20) begin
      mark.valid = 2'b01;
    end else if (i >= 2 && r < 25) begin
      mark.valid = 2'b11;
    end
    n_wr         = $urandom_range(60, 20);
    n_rd         = $urandom_range(80, 30);
    gap_pct      = (i < 2) ? 0 : $urandom_range(2) * 30;
    dense_pct    = (i < 2) ? 100 : $urandom_range(100);
    rd_pct       = $urandom_range(80, 30);
    ready_pct    = (i < 2 || $urandom_range(99) < 50) ? 100 : $urandom_range(95, 30);
    rd_fault_pct = (i < 2) ? 30 : $urandom_range(70);
    wr_fault_pct = (i < 2) ? 0 : $urandom_range(10);
    poison_pct   = (i < 2) ? 5 : $urandom_range(8);
    inj_en       = (i >= 2) && ($urandom_range(99) < 40);
    r            = $urandom_range(3);
    // Round 2 always injects a capture order fault (the generator points it at its subchannel).
    if (i == 2) begin
      inj_en = 1'b1;
      r      = 3;
    end
    inj_kind = (r == 0) ? INJ_PIN : ((r == 1) ? INJ_DEVICE : INJ_ADDR);
    if (r == 3) inj_kind = INJ_RD_ORDER;
    inj_pin      = $urandom_range(39);
    // INJ_RD_ORDER: `device` selects the subchannel (the other one's setting hits nothing).
    inj_dev      = (r == 3) ? $urandom_range(1) : $urandom_range(NUM_DEV - 1);
    inj_pattern  = 8'($urandom_range(255, 1));
    inj_skip     = $urandom_range(5);
    inj_half     = 1'($urandom());
    inj_addr_match = ($urandom_range(99) < 30);
  endfunction

  function string sprint();
    return $sformatf(
        {
          "round %0d: tphy_wrlat %0d, trddata_en %0d, tphy_rdlat %0d, fold %0d, ecc %0d, ",
          "marks %b (%0d, %0d), %0d WR, %0d RD, gap %0d%%, dense %0d%%, ready %0d%%, ",
          "read faults %0d%%, write faults %0d%%, injection %0d (kind %0d, half %0d)"
        },
        idx,
        wrlat,
        trddata_en,
        tphy_rdlat,
        fold_en,
        ecc_en,
        mark.valid,
        mark.dev[0],
        mark.dev[1],
        n_wr,
        n_rd,
        gap_pct,
        dense_pct,
        ready_pct,
        rd_fault_pct,
        wr_fault_pct,
        inj_en,
        inj_kind,
        inj_half
    );
  endfunction
endclass
