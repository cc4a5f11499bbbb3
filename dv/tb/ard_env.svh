// ard_env: the top-level verification environment, wired explicitly: one AXI driver and
// monitor per port, the APB driver and monitor, the device model of the DFI agent (DDR4, or at
// server-ddr5 the DDR5 RDIMM of two subchannels on their two DFI channel interfaces), the
// scoreboard against the C++ model, the performance monitor and the coverage collector.
// Services for the tests: reset of every domain, register programming (address map into the
// C++ model as well), backdoor preload of lines (encoded by the C++ codec, poked into the
// device model), drain, the end-of-test storage check and the pass/fail summary.
class ard_env;

  localparam int unsigned NP = ard_tb_cfg_pkg::TB_NUM_PORTS;
  localparam int unsigned LINE_BYTES = ard_tb_cfg_pkg::TB_LINE_BYTES;
  localparam int unsigned NUM_PINS = ard_tb_cfg_pkg::TB_NUM_PINS;

  ard_axi_vif_t    axi_vif[NP];
  ard_apb_vif_t    apb_vif;
  ard_dfi_vif_t    dfi_vif;
  ard_ctrl_vif_t   ctrl;

  ard_axi_driver   drv[NP];
  ard_axi_monitor  mon[NP];
  ard_apb_driver   apb;
  ard_apb_monitor  apb_mon;
  ard_dfi_agent_pkg::ard_ddr4_cfg dcfg;
  ard_ddr4_model_t ddr;
  // server-ddr5 (TB_IS_DDR5): the subchannels' DFI, the RDIMM model, its timing set (the test
  // plan's DDR5-3200 set unless the test changes it before build()) and the data-bus monitor.
  ard_dfi5_vif_t   dfi5_vif[ard_tb_cfg_pkg::TB_NUM_SUBCH];
  ard_ddr5_rdimm_t ddr5;
  ard_ddr5_tim_pkg::d5_tim_cfg_t d5_tim;
  ard_perf5_mon    perf5;
  ard_scoreboard   sb;
  ard_perf_mon     perf;
  ard_cov          cov;
  ard_reg_model    regs;

  int unsigned     errors;          // environment errors (storage check, setup)
  int unsigned     write_escapes;   // stored valid codewords of wrong data
  bit              expect_write_faults;
  int unsigned     n_lines_checked;
  int unsigned     n_write_faults_detected;  // stored lines that do not decode cleanly

  function new(ard_axi_vif_t axi_vifs[NP], ard_apb_vif_t apb_if, ard_dfi_vif_t dfi_if,
               ard_ctrl_vif_t ctrl_if);
    axi_vif = axi_vifs;
    apb_vif = apb_if;
    dfi_vif = dfi_if;
    ctrl    = ctrl_if;
    errors = 0;
    write_escapes = 0;
    expect_write_faults = 1'b0;
    n_lines_checked = 0;
    n_write_faults_detected = 0;
    dcfg = new(ard_tb_cfg_pkg::TB_NUM_RANKS, ard_tb_cfg_pkg::TB_NUM_DQ,
               ard_tb_cfg_pkg::TB_DEV_W);
    d5_tim = ard_ddr5_tim_pkg::D5_TIM_3200;
    if (ard_tb_cfg_pkg::TB_IS_DDR5) begin
      ard_model_pkg::ard_model_init_ddr5(int'(ard_tb_cfg_pkg::TB_NUM_RANKS));
    end else begin
      ard_model_pkg::ard_model_init(int'(ard_tb_cfg_pkg::TB_NUM_DQ), int'(ard_tb_cfg_pkg::TB_DEV_W),
                                    int'(ard_tb_cfg_pkg::TB_NUM_RANKS));
    end
    sb   = new();
    cov  = new();
    apb  = new(apb_vif);
    apb_mon = new(apb_vif);
    regs = new(apb);
    for (int p = 0; p < NP; p++) begin
      drv[p] = new(axi_vif[p], p, ard_tb_cfg_pkg::TB_MAX_RD, ard_tb_cfg_pkg::TB_MAX_WR);
      mon[p] = new(axi_vif[p], p);
      mon[p].add_listener(sb);
      mon[p].add_listener(cov);
    end
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR: ENV: %s", msg);
  endfunction

  // server-ddr5: the DFI channel interfaces of both subchannels (tb_top, before the test).
  function void set_dfi5(ard_dfi5_vif_t vif0, ard_dfi5_vif_t vif1);
    dfi5_vif[0] = vif0;
    dfi5_vif[ard_tb_cfg_pkg::TB_NUM_SUBCH-1] = vif1;
  endfunction

  // Errors of the device model of the configuration.
  function int unsigned dev_errors();
    if (ard_tb_cfg_pkg::TB_IS_DDR5) return (ddr5 == null) ? 0 : ddr5.errors();
    return (ddr == null) ? 0 : ddr.errors;
  endfunction

  // The device model and the performance monitor are built once the DRAM timing of the test is
  // known (build() after the test has changed dcfg).
  function void build();
    if (ard_tb_cfg_pkg::TB_IS_DDR5) begin
      build_ddr5();
      return;
    end
    ddr  = new(dfi_vif, dcfg);
    perf = new(dfi_vif, cov, real'(ctrl.clk_ps), dcfg.rfc);
    perf.ctrl = ctrl;
    perf.wr_crc_en = dcfg.wr_crc_en;
    for (int p = 0; p < NP; p++) mon[p].add_listener(perf);
  endfunction

  // server-ddr5: the RDIMM model with the test's timing set, both subchannels' models not
  // decoding until the controller is out of reset (reset_all), the DFI read latency split as the
  // register model programs it, and the data-bus monitor.
  function void build_ddr5();
    ddr5 = new(dfi5_vif[0], dfi5_vif[ard_tb_cfg_pkg::TB_NUM_SUBCH-1], d5_tim);
    for (int c = 0; c < int'(ard_tb_cfg_pkg::TB_NUM_SUBCH); c++) begin
      ddr5.sc[c].decode_en = 1'b0;
      ddr5.sc[c].set_seed($urandom());
    end
    perf5 = new(dfi5_vif[0], dfi5_vif[ard_tb_cfg_pkg::TB_NUM_SUBCH-1]);
    sb.ddr5 = ddr5;
    regs.d5_tim = d5_tim;
    regs.d5_tphy_rdlat = ddr5.sc[0].tphy_rdlat;
  endfunction

  task start();
    apb.drive_idle();
    for (int p = 0; p < NP; p++) begin
      drv[p].run();
    end
    fork
      apb_mon.run();
    join_none
    if (ard_tb_cfg_pkg::TB_IS_DDR5) begin
      ddr5.run();
      fork
        perf5.run();
      join_none
    end else begin
      fork
        ddr.run();
        perf.run();
      join_none
    end
    for (int p = 0; p < NP; p++) begin
      automatic int pp = p;
      fork
        mon[pp].run();
      join_none
    end
  endtask

  // Asserts every reset for `cycles` controller cycles (at least 8 cycles of each clock), then
  // releases them in a random order and waits for the synchronizers.
  task reset_all(int unsigned cycles = 16);
    for (int p = 0; p < NP; p++) drv[p].abort();
    regs.shadow.delete();
    ctrl.aresetn <= '0;
    ctrl.rst_n   <= 1'b0;
    ctrl.presetn <= 1'b0;
    if (ddr5 != null) begin
      for (int c = 0; c < int'(ard_tb_cfg_pkg::TB_NUM_SUBCH); c++) ddr5.sc[c].decode_en = 1'b0;
    end
    repeat (cycles) @(posedge ctrl.clk);
    repeat (8) @(posedge ctrl.pclk);
    // The DDR5 devices see the DRAM reset that the test holds (ctrl.dram_rst_n low) and decode
    // again from the first idle bus cycle after the controller's reset.
    if (ddr5 != null) begin
      for (int c = 0; c < int'(ard_tb_cfg_pkg::TB_NUM_SUBCH); c++) begin
        if (ctrl.dram_rst_n !== 1'b1) ddr5.sc[c].dram_reset();
        ddr5.sc[c].decode_en = 1'b1;
      end
    end
    for (int p = 0; p < NP; p++) begin
      repeat ($urandom_range(3)) @(posedge ctrl.clk);
      ctrl.aresetn[p] <= 1'b1;
    end
    repeat ($urandom_range(3)) @(posedge ctrl.clk);
    ctrl.rst_n <= 1'b1;
    repeat ($urandom_range(3)) @(posedge ctrl.clk);
    ctrl.presetn <= 1'b1;
    repeat (8) @(posedge ctrl.pclk);
    repeat (16) @(posedge ctrl.clk);
    for (int p = 0; p < NP; p++) drv[p].resume();
  endtask

  // Default address map as described in doc/registers.rst: BG bits right above the line
  // offset, then the column, BA, row and rank bits, BG and BA hashed with the parity of the odd
  // and even row bits; the window covers the populated capacity.
  function void model_default_map();
    int unsigned pos;
    int unsigned row_bits;
    int unsigned rank_bits;
    // server-ddr5: the reset map of the DDR5 page (subchannel = line-index bit 0, not hashed).
    if (ard_tb_cfg_pkg::TB_IS_DDR5) begin
      ard_model_pkg::ard_model_ddr5_set_map(0, 0);
      return;
    end
    row_bits = (ard_tb_cfg_pkg::TB_DEV_W == 4) ? 17 : 16;
    rank_bits = $clog2(ard_tb_cfg_pkg::TB_NUM_RANKS);
    pos = $clog2(LINE_BYTES);
    for (int i = 0; i < 31; i++) ard_model_pkg::ard_model_set_sel(i, 63);
    for (int i = 0; i < 2; i++) ard_model_pkg::ard_model_set_sel(27 + i, int'(pos++));
    for (int i = 0; i < 7; i++) ard_model_pkg::ard_model_set_sel(i, int'(pos++));
    for (int i = 0; i < 2; i++) ard_model_pkg::ard_model_set_sel(25 + i, int'(pos++));
    for (int i = 0; i < row_bits; i++) ard_model_pkg::ard_model_set_sel(7 + i, int'(pos++));
    for (int i = 0; i < rank_bits; i++) ard_model_pkg::ard_model_set_sel(29 + i, int'(pos++));
    ard_model_pkg::ard_model_set_xor(0, 'h2AAAA);  // bg[0]: odd row bits
    ard_model_pkg::ard_model_set_xor(1, 'h15555);  // bg[1]: even row bits
    ard_model_pkg::ard_model_set_xor(2, 0);  // rank: not hashed
    ard_model_pkg::ard_model_set_xor(3, 0);
    ard_model_pkg::ard_model_set_xor(4, 'h15555);  // ba[0]: even row bits
    ard_model_pkg::ard_model_set_xor(5, 'h2AAAA);  // ba[1]: odd row bits
    ard_model_pkg::ard_model_set_window(0, int'((64'd1 << (pos - 20)) - 1));
  endfunction

  // Writes one 40-bit AXI line address's data through the backdoor: C++ encoder, device model
  // storage, and the model's memory as the line's initial value.
  function void preload_line(bit [39:0] axi_addr, ard_model_pkg::model_line_t data);
    int la;
    ard_model_pkg::model_burst_t burst;
    if (ard_model_pkg::ard_model_map(longint'(axi_addr), la) == 0) return;
    if (ard_tb_cfg_pkg::TB_IS_DDR5) begin
      poke_line5(la, data, 1'b0);
      ard_model_pkg::ard_model_preload(la, data);
      return;
    end
    ard_model_pkg::ard_model_encode(data, la, 0, burst);
    ddr.poke(la, burst[8*NUM_PINS-1:0]);
    ard_model_pkg::ard_model_preload(la, data);
  endfunction

  // server-ddr5: line la (ddr5_line_addr_t layout) encoded with both codewords (poisoned:
  // complemented address) into its subchannel's device storage, through the backdoor.
  function void poke_line5(int la, ard_model_pkg::model_line_t data, bit poison);
    ard_model_pkg::model_ddr5_check_t chk;
    int unsigned c;
    ard_model_pkg::ard_model_ddr5_encode(data, la, int'(poison), chk);
    c = ard_scoreboard::subch_of(la);
    ddr5.sc[c].poke(ddr5.sc[c].line_key(la), ard_scoreboard::d5_pack(data, chk));
  endfunction

  function void preload_range(bit [39:0] lo, int unsigned n_lines);
    ard_model_pkg::model_line_t d;
    for (int unsigned i = 0; i < n_lines; i++) begin
      for (int w = 0; w < 16; w++) d[w*32+:32] = $urandom();
      preload_line(lo + 40'(i) * LINE_BYTES, d);
    end
  endfunction

  // Waits until every driver is idle and every response is in, or the cycle budget runs out.
  task drain(longint unsigned max_cycles = 200000);
    longint unsigned n;
    bit busy;
    n = 0;
    forever begin
      busy = (sb.outstanding() != 0);
      for (int p = 0; p < NP; p++) busy |= !drv[p].idle();
      if (!busy || n >= max_cycles) break;
      @(posedge ctrl.clk);
      n++;
    end
    if (busy) begin
      fail($sformatf(
           "traffic did not drain in %0d cycles (%0d responses outstanding)",
           max_cycles,
           sb.outstanding()
           ));
      // Where each port stands: queued in the driver, or waiting on a READY of the DUT.
      for (int p = 0; p < NP; p++) begin
        $display("  port %0d: queued AW %0d W %0d AR %0d, outstanding rd %0d wr %0d", p,
                 drv[p].aw_q.size(), drv[p].w_q.size(), drv[p].ar_q.size(), drv[p].rd_out,
                 drv[p].wr_out);
        $display("  port %0d: AWVALID/READY %0b%0b WVALID/READY %0b%0b ARVALID/READY %0b%0b", p,
                 axi_vif[p].awvalid, axi_vif[p].awready, axi_vif[p].wvalid, axi_vif[p].wready,
                 axi_vif[p].arvalid, axi_vif[p].arready);
      end
    end
    $display("[%0t] drain: done after %0d cycles", $time, n);
    repeat (20) @(posedge ctrl.clk);
  endtask

  // Column commands (DDR4) or data phases (server-ddr5) carried so far.
  function longint bus_activity();
    if (ard_tb_cfg_pkg::TB_IS_DDR5) return perf5.data_phases();
    return perf.wr_cmds + perf.n_rd_cmd;
  endfunction

  // Posted writes may still sit in the controller's write queue after their B: waits until the
  // DFI has carried no column command for quiet_cycles cycles (or max_cycles passed).
  task wait_dram_idle(int unsigned quiet_cycles = 2000, int unsigned max_cycles = 200000);
    longint last;
    int unsigned quiet;
    last = bus_activity();
    quiet = 0;
    for (int unsigned n = 0; n < max_cycles && quiet < quiet_cycles; n++) begin
      @(posedge ctrl.clk);
      if (bus_activity() != last) begin
        last = bus_activity();
        quiet = 0;
      end else begin
        quiet++;
      end
    end
    if (quiet < quiet_cycles) fail("the DFI did not go idle before the storage check");
  endtask

  // Every line the model knows is read back from the device model's storage and decoded with
  // the C++ codec at its expected line address: a clean codeword must hold one of the byte
  // candidates; a poisoned one is legal only where poison is a candidate. A valid codeword of
  // wrong data is a write escape (counted; an error unless the test injects write faults).
  function void check_storage();
    int n;
    int la;
    bit written;
    logic [8*NUM_PINS-1:0] raw;
    ard_model_pkg::model_burst_t burst;
    ard_model_pkg::model_line_t line;
    int cls;
    int flags;
    int bad;
    bit err_ok;
    longint now;
    now = longint'($time) + 1;
    if (ard_tb_cfg_pkg::TB_IS_DDR5) begin
      check_storage5();
      return;
    end
    n = ard_model_pkg::ard_model_num_lines();
    for (int i = 0; i < n; i++) begin
      la = ard_model_pkg::ard_model_line_at(i);
      written = ddr.peek(la, raw);
      burst = '0;
      burst[8*NUM_PINS-1:0] = raw;
      bad = -1;
      err_ok = 1'b0;
      for (int b = 0; b < int'(LINE_BYTES); b++) begin
        void'(ard_model_pkg::ard_model_check_byte(la, b, 0, now, now, flags));
        if ((flags & ard_model_pkg::FLAG_ERR_OK) != 0) err_ok = 1'b1;
      end
      if (!written) begin
        if (!err_ok) fail($sformatf("line %08h was written but is not in the device", la));
        continue;
      end
      n_lines_checked++;
      cls = ard_model_pkg::ard_model_classify(burst, la);
      if (cls == ard_model_pkg::MODEL_ERR_NONE) begin
        ard_model_pkg::ard_model_extract(burst, line);
        for (int b = 0; b < int'(LINE_BYTES); b++) begin
          if (ard_model_pkg::ard_model_check_byte(
                  la, b, int'(line[b*8+:8]), now, now, flags
              ) == 0) begin
            bad = b;
            break;
          end
        end
        if (bad >= 0) begin
          write_escapes++;
          if (!expect_write_faults) begin
            fail($sformatf(
                 "line %08h: stored codeword holds wrong data at byte %0d (%02h)",
                 la,
                 bad,
                 line[bad*8+:8]
                 ));
            if (errors <= 5) ard_model_pkg::ard_model_dump_byte(la, bad);
          end
        end
      end else if (expect_write_faults) begin
        n_write_faults_detected++;
      end else if (!err_ok) begin
        fail($sformatf("line %08h: stored burst decodes as class %0d", la, cls));
      end
    end
  endfunction

  // server-ddr5: check_storage on the RDIMM model: each line known to the C++ model is read
  // from its subchannel's storage and both codewords are decoded at its line address.
  function void check_storage5();
    int n;
    int la;
    int unsigned c;
    bit written;
    ard_scoreboard::burst5_t raw;
    ard_model_pkg::model_line_t line;
    ard_model_pkg::model_ddr5_check_t chk;
    int cls;
    int cls0;
    int cls1;
    int flags;
    int bad;
    bit err_ok;
    longint now;
    now = longint'($time) + 1;
    n = ard_model_pkg::ard_model_num_lines();
    for (int i = 0; i < n; i++) begin
      la = ard_model_pkg::ard_model_line_at(i);
      c = ard_scoreboard::subch_of(la);
      written = ddr5.sc[c].peek(ddr5.sc[c].line_key(la), raw);
      bad = -1;
      err_ok = 1'b0;
      for (int b = 0; b < int'(LINE_BYTES); b++) begin
        void'(ard_model_pkg::ard_model_check_byte(la, b, 0, now, now, flags));
        if ((flags & ard_model_pkg::FLAG_ERR_OK) != 0) err_ok = 1'b1;
      end
      if (!written) begin
        if (!err_ok) fail($sformatf("line %08h was written but is not in the device", la));
        continue;
      end
      n_lines_checked++;
      ard_scoreboard::d5_unpack(raw, line, chk);
      cls = ard_model_pkg::ard_model_ddr5_decode(line, chk, la, 0, 0, 0, cls0, cls1);
      if (cls == ard_model_pkg::MODEL_ERR_NONE) begin
        for (int b = 0; b < int'(LINE_BYTES); b++) begin
          if (ard_model_pkg::ard_model_check_byte(
                  la, b, int'(line[b*8+:8]), now, now, flags
              ) == 0) begin
            bad = b;
            break;
          end
        end
        if (bad >= 0) begin
          write_escapes++;
          if (!expect_write_faults) begin
            fail($sformatf(
                 "line %08h: stored codewords hold wrong data at byte %0d (%02h)",
                 la,
                 bad,
                 line[bad*8+:8]
                 ));
            if (errors <= 5) ard_model_pkg::ard_model_dump_byte(la, bad);
          end
        end
      end else if (expect_write_faults) begin
        n_write_faults_detected++;
      end else if (!err_ok) begin
        fail($sformatf(
             "line %08h: stored burst decodes as class %0d (halves %0d, %0d)", la, cls, cls0, cls1
             ));
      end
    end
  endfunction

  function int unsigned total_errors();
    int unsigned n;
    n = errors + sb.errors + apb.errors + dev_errors();
    for (int p = 0; p < NP; p++) n += mon[p].errors;
    return n;
  endfunction

  function void report();
    sb.report();
    if (ddr5 != null) begin
      perf5.report();
      ddr5.report();
      $display("DDR5 model error count: %0d", ddr5.errors());
      $display("STORAGE: %0d lines checked, write escapes %0d, detectable faulty lines %0d",
               n_lines_checked, write_escapes, n_write_faults_detected);
      return;
    end
    if (ddr == null) return;
    perf.report();
    ddr.report();
    $display("DDR4 model error count: %0d", ddr.errors);
    $display("STORAGE: %0d lines checked, write escapes %0d, detectable faulty lines %0d",
             n_lines_checked, write_escapes, n_write_faults_detected);
  endfunction

endclass
