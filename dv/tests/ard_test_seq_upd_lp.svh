// ard_test_seq_upd_lp: PHY updates with precharge while ranks are in precharge power-down or
// self-refresh (doc/units/safety.rst, "PHY and controller updates"; doc/registers.rst,
// UPD_CTRL and TMO_PHYUPD_RESP). UPD_CTRL = 0xF (every update type precharges first, no
// controller update after SRX). Phases, each with a request of every type 0..3 held by the
// DFI agent 40 cycles after its acknowledge:
// (1) REF_PD_IDLE random 20..50, a few transactions, idle until every rank is in power-down
//     (device model);
// (2) server-rdimm only: reads on rank 0 while the other ranks are in power-down;
// (3) REF_PWR_CTRL.sr_req: every rank in self-refresh.
// Checks (the specification's, the device model's measurements): every request acknowledged
// within TMO_PHYUPD_RESP (reset 512 cycles) of the request, every bank of every rank closed
// in the device model at the acknowledge, no command and no data enable while it is given,
// FAULT_SRC_STATUS without tmo_phyupd (no fault at all), and the traffic after each phase
// answered (scoreboard).
class ard_test_seq_upd_lp extends ard_test_lp_base;

  localparam bit [11:0] A_UPD_CTRL = 12'ha0c;
  localparam int unsigned RESP = 512;  // TMO_PHYUPD_RESP reset value (doc/registers.rst)
  localparam int unsigned HOLD = 40;  // agent: cycles the request stays after the acknowledge
  localparam int unsigned WAIT_MAX = 2000;  // cycles the test waits for an acknowledge

  int unsigned n_upd;
  int unsigned n_bus_busy;
  int unsigned n_open_at_ack;
  int unsigned max_lat;
  bit          stop_rank0;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 600000;
  endfunction

  // Commands or data enables while dfi_phyupd_ack is high, and open banks in the device model
  // when it rises.
  task watch_ack();
    bit prev;
    prev = 1'b0;
    forever begin
      @(posedge env.ctrl.clk);
      if (env.dfi_vif.dfi_phyupd_ack === 1'b1) begin
        if ((env.dfi_vif.dfi_cs_n !== '1) || (env.dfi_vif.dfi_rddata_en !== '0) ||
            (env.dfi_vif.dfi_wrdata_en !== '0)) begin
          n_bus_busy++;
        end
        if (!prev) begin
          for (int r = 0; r < NR; r++) begin
            for (int b = 0; b < 16; b++) if (env.ddr.rk[r].open[b]) n_open_at_ack++;
          end
        end
      end
      prev = (env.dfi_vif.dfi_phyupd_ack === 1'b1);
    end
  endtask

  // Waits until every rank of `mask` is in power-down (sr = 0) or self-refresh (sr = 1) in the
  // device model.
  task wait_ranks(string what, bit [3:0] mask, bit sr);
    int unsigned k;
    bit          ok;
    k = 0;
    do begin
      @(posedge env.ctrl.clk);
      k++;
      ok = 1'b1;
      for (int r = 0; r < NR; r++) begin
        if (mask[r] && (sr ? !env.ddr.rk[r].in_sr : !env.ddr.rk[r].in_pd)) ok = 1'b0;
      end
    end while (!ok && k < 20000);
    if (!ok)
      fail($sformatf("%s: ranks %b not in %s", what, mask, sr ? "self-refresh" : "power-down"));
  endtask

  // One PHY update of type t: acknowledged within RESP cycles of the request (device model's
  // measurement), then completed. Returns 0 when no acknowledge came in WAIT_MAX cycles.
  task one_update(string what, int unsigned t, output bit ok);
    int unsigned done0;
    int unsigned k;
    done0 = env.ddr.n_phyupd_done;
    env.ddr.max_phyupd_ack_lat = 0;
    env.ddr.request_phyupd(2'(t), HOLD);
    k = 0;
    while (env.ddr.n_phyupd_done == done0 && k < WAIT_MAX + HOLD) begin
      @(posedge env.ctrl.clk);
      k++;
    end
    ok = (env.ddr.n_phyupd_done != done0);
    if (!ok) begin
      fail($sformatf("%s: PHY update of type %0d not acknowledged in %0d cycles", what, t, WAIT_MAX
           ));
      return;
    end
    n_upd++;
    if (env.ddr.max_phyupd_ack_lat > max_lat) max_lat = env.ddr.max_phyupd_ack_lat;
    if (env.ddr.max_phyupd_ack_lat > RESP) begin
      fail($sformatf(
           "%s: PHY update of type %0d acknowledged after %0d cycles (at most %0d)",
           what,
           t,
           env.ddr.max_phyupd_ack_lat,
           RESP
           ));
    end
  endtask

  task updates(string what, output bit ok);
    ok = 1'b1;
    for (int unsigned t = 0; t < 4 && ok; t++) begin
      one_update($sformatf("%s, type %0d", what, t), t, ok);
      wait_cycles($urandom_range(5, 40));
    end
  endtask

  task rank0_reads();
    while (!stop_rank0) begin
      int unsigned p;
      ard_axi_txn  t;
      p = $urandom_range(NP - 1);
      t = rand_txn(p, 1'b1, 0, 7);
      t.addr = rank_addr(0, p, (t.addr - region_base(p)) % PRELOAD_SPAN);
      env.drv[p].submit(t);
      wait_cycles($urandom_range(2, 12));
    end
  endtask

  virtual task body();
    bit          ok;
    int unsigned pd_idle;
    preload_all();
    start_observers();
    fork
      watch_ack();
    join_none
    wr_reg(A_UPD_CTRL, 32'hf);
    // (1) Every rank in precharge power-down.
    pd_idle = $urandom_range(20, 50);
    wr_reg(A_REF_PD_IDLE, pd_idle);
    traffic(4, 50, 10);
    env.drain(drain_cycles);
    wait_ranks("power-down", 4'((1 << NR) - 1), 1'b0);
    $display("seq_upd_lp test: REF_PD_IDLE %0d, every rank in power-down", pd_idle);
    updates("power-down", ok);
    if (!ok) return;
    traffic(6, 50, 10);
    env.drain(drain_cycles);
    // (2) Rank 0 busy, the others in power-down.
    if (NR > 1) begin
      stop_rank0 = 1'b0;
      fork
        rank0_reads();
      join_none
      wait_ranks("power-down beside a busy rank", 4'((1 << NR) - 2), 1'b0);
      while (env.ddr.rk[0].in_pd || env.ddr.rk[0].in_sr) @(posedge env.ctrl.clk);
      updates("rank 0 busy", ok);
      stop_rank0 = 1'b1;
      if (!ok) return;
      env.drain(drain_cycles);
    end
    // (3) Every rank in self-refresh.
    wr_reg(A_REF_PD_IDLE, 0);
    env.regs.set_field("sr_req", 1);
    wait_ranks("self-refresh", 4'((1 << NR) - 1), 1'b1);
    updates("self-refresh", ok);
    env.regs.set_field("sr_req", 0);
    if (!ok) return;
    traffic(6, 50, 10);
    env.drain(drain_cycles);
    if (n_open_at_ack != 0) fail($sformatf("%0d banks open at an acknowledge", n_open_at_ack));
    if (n_bus_busy != 0) begin
      fail($sformatf("%0d cycles with a command or data enable while acknowledged", n_bus_busy));
    end
    expect_no_fault("end");
    $display("seq_upd_lp test: %0d PHY updates acknowledged, largest latency %0d cycles", n_upd,
             max_lat);
  endtask

endclass
