// ard_test_ddr5_perf_lat_mon: idle read latency at server-ddr5 for ddr5_perf_idle_lat, as the
// test plan defines it: AR handshake to the first R beat, less the PHY read latency (the DFI
// RD command's first phase to the first dfi_rddata_valid phase of its burst), in controller
// cycles. An AXI listener on the ports (AR and the first R beat of a transaction) and, on both
// subchannels' DFI, a command decoder of the DFI agent (ard_ddr5_decode, written from the DDR5
// standard's truth table) that finds the RD, and the read-valid phases. Meant for one read at
// a time on an idle controller: every AR restarts the measurement; the last RD before the
// first valid phase is the read's command.
class ard_test_ddr5_perf_lat_mon extends ard_axi_listener;

  localparam int unsigned NSC = 2;
  localparam int unsigned PHASES = 4;

  typedef ard_dfi_agent_pkg::ard_ddr5_decode dec_t;
  typedef dec_t::cmd_t dec_cmd_t;

  ard_dfi5_vif_t                   vif[NSC];
  dec_t                            dec[NSC];
  real                             clk_ps;
  longint                          cyc;
  longint                          t_cyc0;     // time of cycle 0 of the DFI count
  bit                              started;    // an all-deselect cycle has been seen
  // Measurement of the current read.
  bit                              ar_seen;
  longint                          ar_t;
  bit                              rd_seen;
  longint                          rd_nck;     // nCK of the RD's first phase
  bit                              valid_seen;
  longint                          valid_nck;  // nCK of the first read-valid phase after it
  int                              rd_subch;
  bit                              r_first[int unsigned];
  // Results of the last measured read (controller cycles; -1: not measured).
  real                             last_lat;
  real                             last_ar_to_rd;
  real                             last_phy_lat;
  real                             last_valid_to_r;
  int                              last_subch;
  int unsigned                     n_rd_cmds;

  function new(ard_dfi5_vif_t vif0, ard_dfi5_vif_t vif1, real clk_period_ps);
    vif[0]  = vif0;
    vif[1]  = vif1;
    clk_ps  = clk_period_ps;
    for (int c = 0; c < NSC; c++) dec[c] = new(ard_tb_cfg_pkg::TB_NUM_RANKS);
    cyc     = 0;
    t_cyc0  = 0;
    started = 1'b0;
    ar_seen = 1'b0;
    rd_seen = 1'b0;
    valid_seen = 1'b0;
    rd_subch = -1;
    n_rd_cmds = 0;
    clear_result();
  endfunction

  function void clear_result();
    last_lat        = -1.0;
    last_ar_to_rd   = -1.0;
    last_phy_lat    = -1.0;
    last_valid_to_r = -1.0;
    last_subch      = -1;
  endfunction

  function longint time_of(longint nck);
    return t_cyc0 + longint'(real'(nck) * clk_ps / 4.0);
  endfunction

  task run();
    @(posedge vif[0].clk);
    t_cyc0 = $time;
    forever begin
      sample ();
      cyc++;
      @(posedge vif[0].clk);
    end
  endtask

  function void sample ();
    bit [3:0] cs_n4;
    bit       idle;
    if (!started) begin
      idle = 1'b1;
      for (int c = 0; c < NSC; c++) idle &= (vif[c].dfi_cs_n === '1);
      if (!idle) return;
      started = 1'b1;
    end
    for (int c = 0; c < NSC; c++) begin
      for (int q = 0; q < PHASES; q++) begin
        cs_n4 = '1;
        for (int r = 0; r < int'(ard_tb_cfg_pkg::TB_NUM_RANKS); r++) begin
          cs_n4[r] = vif[c].dfi_cs_n[q][r];
        end
        dec[c].phase(4 * cyc + q, vif[c].dfi_address[q], cs_n4, vif[c].dfi_parity_in[q]);
        if (ar_seen && rd_seen && !valid_seen && (c == rd_subch) &&
            (vif[c].dfi_rddata_valid[q] === 1'b1)) begin
          valid_seen = 1'b1;
          valid_nck  = 4 * cyc + q;
        end
      end
      while (dec[c].cmd_q.size() > 0) begin
        dec_cmd_t k;
        k = dec[c].cmd_q.pop_front();
        if (k.kind inside {dec_t::D5D_RD, dec_t::D5D_RDA}) begin
          n_rd_cmds++;
          if (ar_seen && !valid_seen) begin
            rd_seen  = 1'b1;
            rd_nck   = k.t;
            rd_subch = c;
          end
        end
      end
    end
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // (a latency monitor reads the AR and the first R beat only)
  virtual function void on_aw(int unsigned port, ard_axi_txn t);
  endfunction

  virtual function void on_w(
      int unsigned port, ard_axi_txn t, int unsigned beat, bit [ard_tb_cfg_pkg::TB_DATA_W-1:0] data,
      bit [ard_tb_cfg_pkg::TB_STRB_W-1:0] strb, bit [ard_tb_cfg_pkg::TB_STRB_W-1:0] par);
  endfunction

  virtual function void on_b(int unsigned port, bit [15:0] id, bit [1:0] resp);
  endfunction

  virtual function void on_ar(int unsigned port, ard_axi_txn t);
    ar_seen    = 1'b1;
    ar_t       = $time;
    rd_seen    = 1'b0;
    valid_seen = 1'b0;
    rd_subch   = -1;
  endfunction

  virtual function void on_r(int unsigned port, bit [15:0] id,
                             bit [ard_tb_cfg_pkg::TB_DATA_W-1:0] data,
                             bit [ard_tb_cfg_pkg::TB_STRB_W-1:0] par, bit [1:0] resp, bit last);
    longint r_t;
    if ((!r_first.exists(port) || r_first[port]) && ar_seen) begin
      r_t = $time;
      ar_seen = 1'b0;
      if (rd_seen && valid_seen) begin
        last_ar_to_rd   = real'(time_of(rd_nck) - ar_t) / clk_ps;
        last_phy_lat    = real'(valid_nck - rd_nck) / 4.0;
        last_valid_to_r = real'(r_t - time_of(valid_nck)) / clk_ps;
        last_lat        = real'(r_t - ar_t) / clk_ps - last_phy_lat;
        last_subch      = rd_subch;
      end else begin
        clear_result();
      end
    end
    r_first[port] = last;
  endfunction

  virtual function void on_reset(int unsigned port);
    ar_seen = 1'b0;
    r_first[port] = 1'b1;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endclass
