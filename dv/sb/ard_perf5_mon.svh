// ard_perf5_mon: data-bus utilization of the two DDR5 subchannels of server-ddr5, sampled on
// their DFI channel interfaces every controller cycle: read data phases (dfi_rddata_valid) and
// write data phases (dfi_wrdata_en), two beats each. Utilization over a window = data phases
// of both subchannels / (2 subchannels x 4 phases x window cycles), the architecture page's
// "data cycles over both subchannels". The window is opened and closed by the test
// (start_window, stop_window); first_data_cycle is the first cycle with any data phase.
class ard_perf5_mon;

  localparam int unsigned NSC = 2;
  localparam int unsigned PHASES = 4;

  ard_dfi5_vif_t   vif[NSC];
  longint          cycle;
  longint          first_data_cycle;
  // Totals since the start, per subchannel.
  longint          rd_phases[NSC];
  longint          wr_phases[NSC];
  // Window.
  bit              win_open;
  longint          win_start_cycle;
  longint          win_cycles;
  longint          win_rd_phases[NSC];
  longint          win_wr_phases[NSC];
  real             util;
  real             util_sc[NSC];

  function new(ard_dfi5_vif_t vif0, ard_dfi5_vif_t vif1);
    vif[0] = vif0;
    vif[1] = vif1;
    cycle = 0;
    first_data_cycle = -1;
    win_open = 1'b0;
    win_start_cycle = 0;
    win_cycles = 0;
    util = 0.0;
    for (int c = 0; c < NSC; c++) begin
      rd_phases[c] = 0;
      wr_phases[c] = 0;
      win_rd_phases[c] = 0;
      win_wr_phases[c] = 0;
      util_sc[c] = 0.0;
    end
  endfunction

  task run();
    forever begin
      @(posedge vif[0].clk);
      sample ();
      cycle++;
    end
  endtask

  function void sample ();
    int unsigned n;
    for (int c = 0; c < NSC; c++) begin
      n = 0;
      for (int q = 0; q < PHASES; q++) n += int'(vif[c].dfi_rddata_valid[q] === 1'b1);
      rd_phases[c] += n;
      if (win_open) win_rd_phases[c] += n;
      if (n != 0 && first_data_cycle < 0) first_data_cycle = cycle;
      n = 0;
      for (int q = 0; q < PHASES; q++) n += int'(vif[c].dfi_wrdata_en[q] === 1'b1);
      wr_phases[c] += n;
      if (win_open) win_wr_phases[c] += n;
      if (n != 0 && first_data_cycle < 0) first_data_cycle = cycle;
    end
  endfunction

  // Data phases of both subchannels since the start (the environment's idle check).
  function longint data_phases();
    longint n;
    n = 0;
    for (int c = 0; c < NSC; c++) n += rd_phases[c] + wr_phases[c];
    return n;
  endfunction

  function void start_window();
    win_open = 1'b1;
    win_start_cycle = cycle;
    for (int c = 0; c < NSC; c++) begin
      win_rd_phases[c] = 0;
      win_wr_phases[c] = 0;
    end
  endfunction

  function void stop_window();
    longint total;
    win_open = 1'b0;
    win_cycles = cycle - win_start_cycle;
    total = 0;
    for (int c = 0; c < NSC; c++) begin
      total += win_rd_phases[c] + win_wr_phases[c];
      util_sc[c] = (win_cycles > 0) ?
          real'(win_rd_phases[c] + win_wr_phases[c]) / real'(PHASES * win_cycles) : 0.0;
    end
    util = (win_cycles > 0) ? real'(total) / real'(NSC * PHASES * win_cycles) : 0.0;
  endfunction

  function void report();
    $display("PERF-INFO cycles=%0d rd_phases=%0d/%0d wr_phases=%0d/%0d (subchannel 0/1)", cycle,
             rd_phases[0], rd_phases[1], wr_phases[0], wr_phases[1]);
    if (win_cycles > 0) begin
      $display("PERF-INFO window %0d cycles: subchannel 0 %0.3f, subchannel 1 %0.3f, both %0.3f",
               win_cycles, util_sc[0], util_sc[1], util);
    end
  endfunction

endclass
