// ard_test_scrub_base: common services of the scrub and error-log tests, written from
// doc/registers.rst ("ECC, refresh, injection", "Error log, device marks and scrub") and
// doc/units/scrub.rst: register access with PSLVERR checks and polling, ECC_CTRL programming,
// the lines of a scrub box (rank 0, row 0, columns 0..N_COL-1, every bank) with their AXI
// addresses in the default map, stored data faults (bits of the device model's burst flipped
// in place: a latent fault in the DRAM), the class of a stored line by the C++ model, and the
// error-log scoreboard (ard_elog_sb) with its predictions from the stored bursts.
class ard_test_scrub_base extends ard_test_ecc_base;

  localparam int unsigned OFFS_W = $clog2(LINE_BYTES);
  localparam int unsigned NUM_DQ = ard_tb_cfg_pkg::TB_NUM_DQ;
  localparam int unsigned MAXM = (DEV_W == 4) ? 2 : 1;

  // Registers (doc/registers.rst).
  localparam bit [11:0] IRQ_STATUS = 12'h020;
  localparam bit [11:0] ECC_CTRL = 12'h3C0;
  localparam bit [11:0] INJ_CTRL = 12'h440;
  localparam bit [11:0] INJ_ADDR = 12'h444;
  localparam bit [11:0] INJ_SKIP = 12'h448;
  localparam bit [11:0] FAULT_STATUS = 12'h800;
  localparam bit [11:0] FAULT_SRC_STATUS = 12'h808;
  localparam bit [11:0] ELOG_FIRST_INFO = 12'h82C;
  localparam bit [11:0] ELOG_LAST_INFO = 12'h83C;
  localparam bit [11:0] ELOG_OVERFLOW = 12'h840;
  localparam bit [11:0] ELOG_CTRL = 12'h844;
  localparam bit [11:0] ELOG_FIRST_TIME = 12'h858;
  localparam bit [11:0] ELOG_LAST_TIME = 12'h870;
  localparam bit [11:0] ELOG_IRQ_STATUS = 12'h878;
  localparam bit [11:0] ELOG_IRQ_ENABLE = 12'h87C;
  localparam bit [11:0] DEV_CE_CNT0 = 12'h880;
  localparam bit [11:0] DEV_CE_SEL = 12'h894;
  localparam bit [11:0] DEV_CE_CTRL = 12'h89C;
  localparam bit [11:0] DEV_MARK = 12'h8A0;
  localparam bit [11:0] DEV_MARK_STATUS = 12'h8A4;
  localparam bit [11:0] SCRUB_CTRL = 12'h940;
  localparam bit [11:0] SCRUB_INTERVAL = 12'h944;
  localparam bit [11:0] SCRUB_STATUS = 12'h948;
  localparam bit [11:0] SCRUB_START = 12'h94C;
  localparam bit [11:0] SCRUB_END = 12'h950;
  localparam bit [11:0] SCRUB_RANKS = 12'h954;
  localparam bit [11:0] SCRUB_INFO = 12'h958;
  localparam bit [11:0] SCRUB_WB_CNT = 12'h960;
  localparam bit [11:0] SCRUB_ERR_CNT = 12'h964;
  localparam bit [11:0] ECC_INIT_CTRL = 12'h968;
  localparam bit [11:0] SCRUB_DEMAND_CNT = 12'h970;
  // IRQ_STATUS bits of the unit (ard_regs_map_pkg).
  localparam int unsigned IRQ_ELOG = 9;
  localparam int unsigned IRQ_DEV_MARK = 10;
  localparam int unsigned IRQ_SCRUB_DONE = 11;
  localparam int unsigned IRQ_ECC_INIT_DONE = 12;
  // INJ_CTRL kinds.
  localparam int unsigned INJ_PIN = 0;
  localparam int unsigned INJ_DEV = 1;
  localparam int unsigned INJ_ADDR_KIND = 2;
  localparam int unsigned INJ_WBUF = 5;
  localparam int unsigned INJ_PORT_PAR = 6;

  localparam int unsigned N_COL = 8;  // scrub box: columns 0..7 of row 0, every bank, rank 0
  localparam int unsigned N_BOX = 16 * N_COL;

  ard_elog_sb elog;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 1500000;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  task rd(bit [11:0] a, output bit [31:0] d);
    bit e;
    env.apb.read(a, d, e);
    if (e) fail($sformatf("PSLVERR on a read of %03h", a));
  endtask

  task wr(bit [11:0] a, bit [31:0] d);
    bit e;
    env.apb.write(a, d, e);
    if (e) fail($sformatf("PSLVERR on a write of %03h", a));
  endtask

  task expect_reg(bit [11:0] a, bit [31:0] exp, bit [31:0] mask, string what);
    bit [31:0] d;
    rd(a, d);
    if ((d & mask) != (exp & mask))
      fail($sformatf("%s: %03h = %08h, expected %08h (mask %08h)", what, a, d, exp, mask));
  endtask

  // Polls until (value & mask) != 0 or the cycle budget runs out.
  task poll(bit [11:0] a, bit [31:0] mask, int unsigned max_cycles, string what);
    bit [31:0] d;
    int unsigned n;
    n = 0;
    forever begin
      rd(a, d);
      if ((d & mask) != 0) break;
      if (n >= max_cycles) begin
        fail($sformatf("%s: %03h = %08h after %0d cycles", what, a, d, n));
        break;
      end
      wait_cycles(100);
      n += 100;
    end
  endtask

  // ECC_CTRL: check and fold on, 2 retries, demand scrub and the device CE threshold.
  task ecc_ctrl(bit demand, int unsigned threshold);
    wr(ECC_CTRL, 32'h23 | (32'(demand) << 2) | (32'(threshold & 8'hff) << 8));
  endtask

  // Both records, the overflow count and every ELOG_IRQ_STATUS and IRQ_STATUS bit cleared.
  task clear_log();
    wr(ELOG_CTRL, 32'h1);
    wr(ELOG_IRQ_STATUS, 32'hffff_ffff);
    wr(IRQ_STATUS, 32'hffff_ffff);
  endtask

  task scrub_setup();
    ecc_setup();
    elog = new(env.apb);
    env.sb.enable_pred(1'b1);
  endtask

  // -------------------------------------------------------------------------------------------
  // Lines
  // -------------------------------------------------------------------------------------------
  // Line address {rank 0, bg, ba, row 0, col} of bank {BG, BA}.
  function bit [31:0] box_line(int unsigned bank, int unsigned col);
    return (32'(bank) << 25) | 32'(col);
  endfunction

  // Walk index of a box line (column fastest, then bank) to its bank and column.
  function bit [31:0] box_line_at(int unsigned idx);
    return box_line(idx / N_COL, idx % N_COL);
  endfunction

  // AXI address of a box line in the default map (row 0: no hashing): BG above the line
  // offset, then the column, then BA.
  function bit [39:0] box_axi(bit [31:0] la);
    bit [39:0] a;
    a = (40'(la[28:27]) << OFFS_W) | (40'(la[6:0]) << (OFFS_W + 2)) |
        (40'(la[26:25]) << (OFFS_W + 9));
    if (line_of(a) != int'(la)) fail($sformatf("box line %08h: AXI %h maps elsewhere", la, a));
    return a;
  endfunction

  // Code position of bus pin j (DQi at 8 + i, CBk at k).
  static function int unsigned pin_pos(int unsigned j);
    return (j < NUM_DQ) ? 8 + j : j - NUM_DQ;
  endfunction

  function logic [8*NUM_PINS-1:0] stored(bit [31:0] la);
    logic [8*NUM_PINS-1:0] raw;
    if (!env.ddr.peek(la, raw)) fail($sformatf("line %08h is not in the device", la));
    return raw;
  endfunction

  // Pattern (bit b flips beat b) onto pin j of a burst.
  static function logic [8*NUM_PINS-1:0] flip_pin(logic [8*NUM_PINS-1:0] raw, int unsigned j,
                                                  bit [7:0] pattern);
    for (int b = 0; b < 8; b++) raw[b*NUM_PINS+j] ^= pattern[b];
    return raw;
  endfunction

  // Stored data fault: pattern flipped into pin j of the line in the device model's storage.
  function void store_pin_fault(bit [31:0] la, int unsigned j, bit [7:0] pattern);
    env.ddr.poke(la, flip_pin(stored(la), j, pattern));
  endfunction

  // Class of the stored line by the C++ model (with the model's marks).
  function int stored_class(bit [31:0] la);
    ard_model_pkg::model_burst_t burst;
    burst = '0;
    burst[8*NUM_PINS-1:0] = stored(la);
    return ard_model_pkg::ard_model_classify(burst, int'(la));
  endfunction

  // Stored line decodes clean and holds the model's data.
  function void expect_clean_stored(bit [31:0] la, string what);
    ard_model_pkg::model_burst_t burst;
    ard_model_pkg::model_line_t line;
    int flags;
    longint now;
    int cls;
    burst = '0;
    burst[8*NUM_PINS-1:0] = stored(la);
    cls = ard_model_pkg::ard_model_classify(burst, int'(la));
    if (cls != ard_model_pkg::MODEL_ERR_NONE) begin
      fail($sformatf("%s: line %08h stored with class %0d, expected clean", what, la, cls));
      return;
    end
    ard_model_pkg::ard_model_extract(burst, line);
    now = longint'($time) + 1;
    for (int b = 0; b < int'(LINE_BYTES); b++) begin
      if (ard_model_pkg::ard_model_check_byte(
              int'(la), b, int'(line[b*8+:8]), now, now, flags
          ) == 0) begin
        fail($sformatf("%s: line %08h stored clean with wrong data at byte %0d", what, la, b));
        return;
      end
    end
  endfunction

  // A full-line write of port p and the wait for its B and for the DFI to go idle.
  task write_line(int unsigned p, bit [39:0] a, bit [15:0] id = 16'h6);
    env.drv[p].submit(make_txn(1'b1, id, a, LINE_BYTES / STRB_W - 1));
    env.drain(drain_cycles);
    env.wait_dram_idle(500);
  endtask

  task read_line(int unsigned p, bit [39:0] a, bit [15:0] id = 16'h5);
    env.drv[p].submit(make_txn(1'b0, id, a, LINE_BYTES / STRB_W - 1));
    env.drain(drain_cycles);
  endtask

  // Random data into every line of the scrub box (backdoor: C++ encoder into the device model,
  // and the model's memory).
  function void preload_box();
    for (int unsigned i = 0; i < N_BOX; i++) env.preload_range(box_axi(box_line_at(i)), 1);
  endfunction

  task set_box();
    wr(SCRUB_START, box_line(0, 0));
    wr(SCRUB_END, box_line(15, N_COL - 1));
    wr(SCRUB_RANKS, 32'h1);
  endtask

  // One patrol pass over the box at one read every `interval` cycles.
  task patrol_pass(int unsigned interval = 8);
    bit [31:0] n0;
    rd(SCRUB_STATUS, n0);
    wr(SCRUB_INTERVAL, interval);
    wr(SCRUB_CTRL, 32'h3);  // on, one pass
    for (int unsigned n = 0; n < 400000; n += 100) begin
      bit [31:0] d;
      rd(SCRUB_STATUS, d);
      if (d != n0) break;
      wait_cycles(100);
    end
    expect_reg(SCRUB_STATUS, n0 + 1, 32'hffff_ffff, "one more patrol pass");
    expect_reg(SCRUB_CTRL, 32'h2, 32'h1, "patrol off after the one pass");
    env.wait_dram_idle(500);
  endtask

  // The first and the latest records against predictions, and the overflow count.
  task check_log(ard_elog_sb::rec_t first, ard_elog_sb::rec_t last, int overflow, string what);
    bit [31:0] n;
    elog.check(1'b1, first, what);
    elog.check(1'b0, last, what);
    if (overflow >= 0) begin
      elog.read_overflow(n);
      if (n != 32'(overflow))
        fail($sformatf("%s: ELOG_OVERFLOW = %0d, expected %0d", what, n, overflow));
    end
  endtask

  // Fails the test on error-log scoreboard errors.
  function void elog_verdict();
    if (elog != null && elog.errors != 0)
      fail($sformatf(
           "%0d error-log record mismatches (of %0d compared)", elog.errors, elog.n_compared));
    if (elog != null)
      $display(
          "ELOG SCOREBOARD: %0d records compared, %0d mismatches", elog.n_compared, elog.errors
      );
  endfunction

endclass
