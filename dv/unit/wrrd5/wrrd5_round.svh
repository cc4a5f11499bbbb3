// wrrd5_round: the settings of one round of traffic: DFI latencies, folding, retry count, the
// marked device, the number of activities and their mix, the read-fault rates and the
// diagnostic address injection. Round 0 takes the smallest latencies, round 1 the largest;
// round 2 runs with folding off; the others are drawn with $urandom (trddata_en at most 63,
// the read data enable's delay line).
class wrrd5_round;
  int unsigned idx;
  int unsigned wrlat;
  int unsigned trddata_en;
  int unsigned tphy_rdlat;
  int unsigned retry_max;
  bit          fold_en;
  dev_mark_t   mark;
  int unsigned n_act;          // activities (line writes, reads, RMW writes, forwards)
  int unsigned rd_pct;         // an activity is a read
  int unsigned rmw_pct;        // a write to a stored line is partial (RMW)
  int unsigned fwd_pct;        // a forward of a held row is requested in a cycle
  int unsigned scrub_pct;      // a read is a scrub read
  int unsigned rd_fault_pct;   // a read attempt returns with a fault
  int unsigned persist_pct;    // a faulty read keeps its fault kind on every retry
  int unsigned par_fault_pct;  // a written line carries a byte-parity fault
  int unsigned dense_pct;      // a command takes its earliest phase
  bit          inj_en;         // one line of the round gets an address injection
  bit          inj_half;
  int unsigned inj_byte;
  bit [7:0]    inj_pattern;

  function new(int unsigned i);
    int unsigned rdsum;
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
    trddata_en    = $urandom_range((rdsum > 63) ? 63 : rdsum, 0);
    tphy_rdlat    = rdsum - trddata_en;
    retry_max     = $urandom_range(3, 1);
    fold_en       = (i != 2);
    mark          = '0;
    if (i >= 3 && $urandom_range(99) < 40) begin
      mark.valid  = 2'b01;
      mark.dev[0] = 5'($urandom_range(NUM_DEV - 1));
    end
    n_act         = $urandom_range(160, 100);
    rd_pct        = 55;
    rmw_pct       = 30;
    fwd_pct       = 10;
    scrub_pct     = 10;
    rd_fault_pct  = (i == 0) ? 0 : 35;
    persist_pct   = 30;
    par_fault_pct = 4;
    dense_pct     = (i < 2) ? 100 : 70;
    inj_en        = fold_en;
    inj_half      = 1'($urandom_range(1));
    inj_byte      = $urandom_range(2);
    inj_pattern   = 8'($urandom_range(255, 1));
  endfunction

  function string str();
    return $sformatf(
        {
          "round %0d: tphy_wrlat %0d, trddata_en %0d, tphy_rdlat %0d, ",
          "retry_max %0d, fold %0d, mark %b/%0d, %0d activities"
        },
        idx,
        wrlat,
        trddata_en,
        tphy_rdlat,
        retry_max,
        fold_en,
        mark.valid,
        mark.dev[0],
        n_act
    );
  endfunction
endclass
