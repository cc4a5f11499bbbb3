// ard_test_ddr5_subch_hold: one subchannel held while the other streams (server-ddr5).
// Hold: a software REF of both ranks of subchannel 0 (REF_CMD with CTRL.UNIT_CH = 0) with tRFC
// (TIM_RFC, D5_TIM_RFC) at HOLD_NCK nCK, HOLD_NCK / 4 controller cycles; periodic refresh is
// off in this test (REF_CTRL.ref_en = 0, tREFI at its largest value for the refresh-overdue
// watchdog), so that the one long refresh is the only hold. The starvation cap is at its
// largest, so the admission throttle lets the queues fill to their depth: port 0 sends
// HELD_READS one-line reads to subchannel 0 (more than its 32-entry read queue) during the
// refresh. Ports 1 to 3 stream one-line reads up through the subchannel-1 lines of their
// regions (preloaded), 64 outstanding per port, in both phases.
// Figure: data phases of subchannel 1 over a WIN-cycle window (ard_perf5_mon), alone (phase
// A: subchannel 0 idle) and while subchannel 0 is held (phase B, the window inside the
// refresh). Bound: the held-phase figure is at least the alone figure less MARGIN (0.05 of
// all cycles). Also checked: no read reaches subchannel 0's devices during the held window and
// none of its reads is answered then; after the refresh every held read is answered OKAY once
// (data checked by the scoreboard).
class ard_test_ddr5_subch_hold extends ard_test_ddr5_base;

  localparam int unsigned HOLD_NCK = 16000;   // tRFC of the hold: 4,000 controller cycles
  localparam int unsigned WIN = 2500;         // measurement window (cycles)
  localparam int unsigned WARMUP = 1000;      // cycles of streaming before window A
  localparam int unsigned FILL = 300;         // cycles from the held reads to window B
  localparam int unsigned HELD_READS = 48;
  localparam int unsigned STREAM_LINES = 2048;  // subchannel-1 lines per streaming port
  localparam real MARGIN = 0.05;
  localparam bit [11:0] A_TIM_RFC = 12'h244;
  localparam bit [11:0] A_TIM_REFI = 12'h248;
  localparam bit [11:0] A_D5_TIM_RFC = 12'hE54;
  localparam bit [11:0] A_D5_TIM_REFI = 12'hE60;
  localparam bit [11:0] A_REF_CTRL = 12'h400;
  localparam bit [11:0] A_SCHED_CTRL = 12'h344;
  localparam bit [11:0] A_REF_CMD = 12'h604;

  bit [39:0] stream_q[NP][$];  // subchannel-1 lines of ports 1 .. NP-1
  bit [39:0] held_q[$];        // subchannel-0 lines of port 0
  bit        stop_stream;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    region_size = 40'h100_0000;  // 16 MiB per port
  endfunction

  task reg_write(bit [11:0] a, bit [31:0] v);
    bit e;
    env.apb.write(a, v, e);
    if (e) fail($sformatf("APB write to %03h refused", a));
  endtask

  task reg_rmw(bit [11:0] a, bit [31:0] mask, bit [31:0] v);
    bit [31:0] d;
    bit        e;
    env.apb.read(a, d, e);
    if (e) fail($sformatf("APB read of %03h refused", a));
    reg_write(a, (d & ~mask) | (v & mask));
  endtask

  virtual task program_extra();
    reg_rmw(A_REF_CTRL, 32'h1, 32'h0);  // ref_en = 0
    reg_write(A_TIM_REFI, 32'hFFFF);
    reg_write(A_D5_TIM_REFI, 32'hFFFF);
    reg_write(A_TIM_RFC, 32'(HOLD_NCK));
    reg_write(A_D5_TIM_RFC, 32'(HOLD_NCK));
    reg_rmw(A_SCHED_CTRL, 32'hFFF, 32'hFFF);  // starve_cap = 4095
  endtask

  // The first n lines of subchannel sc in port p's region, in address order.
  function void collect_lines(int unsigned p, int unsigned sc, int unsigned n);
    bit [39:0] a;
    int unsigned k;
    a = region_base(p);
    k = 0;
    while (k < n) begin
      if (subch_of(a) == sc) begin
        if (p == 0) held_q.push_back(a);
        else stream_q[p].push_back(a);
        k++;
      end
      a += 40'(LINE_BYTES);
    end
  endfunction

  function real window_util1();
    return env.perf5.util_sc[ard_tb_cfg_pkg::TB_NUM_SUBCH-1];
  endfunction

  task measure(output real util);
    env.perf5.start_window();
    wait_cycles(WIN);
    env.perf5.stop_window();
    util = window_util1();
  endtask

  function int unsigned held_answered();
    int unsigned n;
    n = 0;
    foreach (held_q[i]) n += n_okay(line_of(held_q[i])) + n_slverr(line_of(held_q[i]));
    return n;
  endfunction

  virtual task body();
    real         util_alone;
    real         util_held;
    int unsigned rd0_before;
    int unsigned rd0_after;
    int unsigned ref0_before;
    int unsigned answered_in_hold;
    int unsigned n_wait;

    for (int unsigned p = 0; p < NP; p++) begin
      env.drv[p].max_rd = 64;
      env.preload_range(region_base(p), 2 * ((p == 0) ? HELD_READS : STREAM_LINES) + 64);
      if (p == 0) collect_lines(p, 0, HELD_READS);
      else collect_lines(p, ard_tb_cfg_pkg::TB_NUM_SUBCH - 1, STREAM_LINES);
    end
    stop_stream = 1'b0;
    for (int unsigned p = 1; p < NP; p++) begin
      automatic int unsigned pp = p;
      fork
        begin
          int unsigned i;
          i = 0;
          while (!stop_stream) begin
            env.drv[pp].submit(make_txn(1'b0, 16'(i % 16), stream_q[pp][i % STREAM_LINES],
                                        BEATS_PER_LINE - 1));
            i++;
          end
        end
      join_none
    end

    // Phase A: subchannel 1 streams alone.
    while (env.perf5.first_data_cycle < 0) wait_cycles(1);
    wait_cycles(WARMUP);
    measure(util_alone);
    $display("PERF-INFO subch_hold alone: window %0d cycles, subchannel 1 %0.3f",
             env.perf5.win_cycles, util_alone);

    // Phase B: the long refresh of subchannel 0, its read queue filled behind it.
    ref0_before = env.ddr5.sc[0].n_ref;
    reg_write(A_REF_CMD, 32'h3);  // one REF on ranks 0 and 1 of the selected channel (0)
    n_wait = 0;
    while ((env.ddr5.sc[0].n_ref < ref0_before + 2) && (n_wait < 2000)) begin
      wait_cycles(1);
      n_wait++;
    end
    if (env.ddr5.sc[0].n_ref < ref0_before + 2) begin
      fail("the software REFs of subchannel 0 did not issue");
    end
    foreach (held_q[i]) begin
      env.drv[0].submit(make_txn(1'b0, 16'(i % 16), held_q[i], BEATS_PER_LINE - 1));
    end
    wait_cycles(FILL);
    rd0_before = dev_reads(0);
    measure(util_held);
    rd0_after = dev_reads(0);
    answered_in_hold = held_answered();
    $display("PERF-INFO subch_hold held: window %0d cycles, subchannel 1 %0.3f, subchannel 0 %0.3f",
             env.perf5.win_cycles, util_held, env.perf5.util_sc[0]);
    if (rd0_after != rd0_before) begin
      fail($sformatf("%0d reads reached subchannel 0 during its refresh", rd0_after - rd0_before));
    end
    if (answered_in_hold != 0) begin
      fail($sformatf("%0d held reads were answered during the refresh", answered_in_hold));
    end
    if (!ard_perf_mon::print_perf("subch_hold_util_ddr5", 100.0 * util_held, "%", ">=",
                                  100.0 * (util_alone - MARGIN))) begin
      fail($sformatf("subchannel 1 at %0.2f %% while subchannel 0 is held, alone %0.2f %%",
                     100.0 * util_held, 100.0 * util_alone));
    end

    // After the hold: the streams stop, every held read is answered once.
    stop_stream = 1'b1;
    env.drain(drain_cycles);
    foreach (held_q[i]) begin
      if (n_okay(line_of(held_q[i])) != 1) begin
        fail($sformatf("held read of %010h answered OKAY %0d times", held_q[i],
                       n_okay(line_of(held_q[i]))));
      end
    end
  endtask

endclass
