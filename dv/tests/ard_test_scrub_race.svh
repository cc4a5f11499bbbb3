// ard_test_scrub_race: the corner case "demand-scrub write-back racing a port write to the same
// line" (the port's data must win), from doc/units/scrub.rst ("Write-back ordering"). Each of
// 48 trials stores a correctable fault in a fresh line, reads it on port 0 (demand scrub on),
// and writes the whole line from port 1 after a delay swept over 0..94 port-0 cycles from the
// read's AR handshake, so that the write lands before, inside and after the write-back's
// window. A watcher samples the device model's storage of the line every controller cycle and
// records when the corrected old data (the write-back) and the port's data arrive. Per trial:
// the write-back is dropped (SCRUB_WB_CNT[31:16]), or granted; the race happened when it was
// dropped, or when the port write's AW handshake came before the write-back reached the DRAM.
// The port data must be the final stored value (the old data after the new one is an error),
// and a read after each trial must return it (scoreboard). The test fails when fewer than 4
// races happened (the corner case was not reached) and prints the counts.
class ard_test_scrub_race extends ard_test_scrub_base;

  localparam int unsigned N_TRIALS = 48;

  int unsigned n_race;
  int unsigned n_drop;
  int unsigned n_overlap;
  int unsigned n_wb_first;
  int unsigned n_no_demand;
  int unsigned n_merged;
  int unsigned n_lost;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task body();
    bit [31:0] la;
    bit [31:0] wb0;
    bit [31:0] wb1;
    bit [31:0] dm0;
    bit [31:0] dm1;
    ard_axi_txn rt;
    ard_axi_txn wt;
    logic [8*NUM_PINS-1:0] clean_old;
    logic [8*NUM_PINS-1:0] cur;
    logic [8*NUM_PINS-1:0] prev;
    ard_model_pkg::model_burst_t burst;
    ard_model_pkg::model_line_t line;
    longint t_wb;
    longint t_new;
    longint t_aw;
    bit old_after_new;
    bit done;
    int unsigned delay;
    scrub_setup();
    preload_box();
    ecc_ctrl(1'b1, 0);
    n_race = 0;
    n_drop = 0;
    n_overlap = 0;
    n_wb_first = 0;
    n_no_demand = 0;
    n_merged = 0;
    n_lost = 0;
    for (int unsigned k = 0; k < N_TRIALS; k++) begin
      la = box_line_at(k + 8);
      clean_old = stored(la);
      store_pin_fault(la, $urandom_range(NUM_PINS - 1), 8'($urandom_range(1, 255)));
      rd(SCRUB_WB_CNT, wb0);
      rd(SCRUB_DEMAND_CNT, dm0);
      delay = 2 * k;
      t_wb = -1;
      t_new = -1;
      t_aw = -1;
      old_after_new = 1'b0;
      done = 1'b0;
      rt = make_txn(1'b0, 16'h1, box_axi(la), LINE_BYTES / STRB_W - 1);
      wt = make_txn(1'b1, 16'h2, box_axi(la), LINE_BYTES / STRB_W - 1);
      prev = stored(la);
      fork
        begin
          env.drv[0].submit(rt);
          while (env.axi_vif[0].arvalid !== 1'b1 || env.axi_vif[0].arready !== 1'b1)
          @(posedge env.axi_vif[0].aclk);
          repeat (delay) @(posedge env.axi_vif[0].aclk);
          env.drv[1].submit(wt);
          while (env.axi_vif[1].awvalid !== 1'b1 || env.axi_vif[1].awready !== 1'b1)
          @(posedge env.axi_vif[1].aclk);
          t_aw = longint'($time);
          env.drain(drain_cycles);
          env.wait_dram_idle(300);
          done = 1'b1;
        end
        begin
          // Storage watcher: a clean codeword of the old data is the write-back; anything else
          // that is new is the port write.
          while (!done) begin
            @(posedge env.ctrl.clk);
            cur = stored(la);
            if (cur !== prev) begin
              prev = cur;
              if (cur === clean_old) begin
                if (t_wb < 0) t_wb = longint'($time);
                if (t_new >= 0) old_after_new = 1'b1;
              end else begin
                t_new = longint'($time);
              end
            end
          end
        end
      join
      rd(SCRUB_WB_CNT, wb1);
      rd(SCRUB_DEMAND_CNT, dm1);
      if (dm1[15:0] == dm0[15:0]) begin
        n_no_demand++;  // the read was forwarded from the write, or the write overtook it
      end else if (wb1[31:16] != wb0[31:16]) begin
        n_drop++;
        n_race++;
      end else if (t_wb >= 0) begin
        n_wb_first++;
        if (t_aw >= 0 && t_aw < t_wb) begin
          n_overlap++;
          n_race++;
        end
      end else begin
        // Granted but never stored alone: the port write merged over it in the write queue.
        n_merged++;
        n_race++;
      end
      if (old_after_new) begin
        n_lost++;
        fail($sformatf(
             "trial %0d (delay %0d): line %08h: the write-back's old data was stored %s",
             k,
             delay,
             la,
             "after the port write"
             ));
      end
      // The port's data is the stored value and what a read returns.
      expect_clean_stored(la, $sformatf("trial %0d (delay %0d)", k, delay));
      read_line(0, box_axi(la), 16'h3);
      $display(
          "RACE: trial %0d delay %0d: demand %0d granted %0d dropped %0d wb %0t aw %0t new %0t", k,
          delay, dm1[15:0] - dm0[15:0], wb1[15:0] - wb0[15:0], wb1[31:16] - wb0[31:16], t_wb, t_aw,
          t_new);
    end
    $display("RACE: %0d trials: %0d races (%0d write-backs dropped, %0d write-backs pending %s",
             N_TRIALS, n_race, n_drop, n_overlap, "at the port write's AW, ");
    $display("RACE: %0d merged), %0d write-backs first, %0d reads without demand scrub, %0d lost",
             n_merged, n_wb_first, n_no_demand, n_lost);
    if (n_race < 4)
      fail($sformatf("the race happened in %0d of %0d trials only", n_race, N_TRIALS));
    elog_verdict();
  endtask

endclass
