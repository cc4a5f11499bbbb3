// ard_ddr5_model: one subchannel of a DDR5 RDIMM (its ranks of 32 banks in 8 bank groups, x4
// devices, BL16) behind a DFI 1:4 test PHY: the DFI agent's DDR5 device model.
// Function: run() samples the subchannel's DFI (ard_dfi5_if) every controller cycle and feeds
// each phase (one nCK) to the DDR5 command decoder (ard_ddr5_decode). Every decoded command is
// checked as the controller sent it: bank state and timing per rank (ard_ddr5_rank), data-bus
// turnarounds and rank switches (ard_ddr5_bus), illegal encodings, and the DFI data enables
// (dfi_wrdata_en on the 8 phases from WR + wr_lat, dfi_rddata_en on the 8 phases from
// RD + rd_lat - tphy_rdlat). The device then executes it unless the registering clock driver
// dropped it: with parity_en, a phase with odd CA parity drops its command and every command of
// the subchannel until ALERT_n rises again (ALERT_n low alert_pw nCK from alert_on nCK after
// the error). Data is stored sparsely per rank, bank group, bank, row and column of a BL16
// burst (16 beats x NUM_PINS, bit beat * NUM_PINS + pin), captured from dfi_wrdata over 8
// phases and returned on dfi_rddata with dfi_rddata_valid on the 8 phases from RD + rd_lat.
// Faults on reads (tests): flipped or stuck pins and x4 devices on chosen beats (half 0, half 1
// or both), an address fault (a read returns the burst of another address), swapped halves, a
// read without dfi_rddata_valid, an extra valid phase after a burst.
// Timing: a value sampled at a clock edge is the controller's output of the cycle before; a
// value driven at an edge is seen by the controller at the next edge. DFI cycle c holds nCK
// 4c..4c+3, counted from the first edge of run(). Decoding starts at the first idle bus cycle
// with decode_en set (the test clears it until the controller is out of reset).
// Not modelled (decoded and reported as UNMODELED unless allow_unmodeled): REFsb, RFM, MPC,
// VrefCA, self-refresh and power-down entry, write pattern; MRR returns no data; write CRC.
// DRAM reset: dram_reset() (the test holds RESET_n low) closes every bank and drops bursts.
// Results: errors (each printed with "DDR5 MODEL ERROR"), err_count[rule], counters, report().
class ard_ddr5_model #(
  int unsigned NUM_RANKS = 2,
  int unsigned NUM_PINS  = 40
);

  localparam int unsigned BEATS = 16;
  localparam int unsigned BURST_NCK = 8;
  localparam int unsigned BURST_W = BEATS * NUM_PINS;
  localparam int unsigned PHASE_W = 2 * NUM_PINS;
  localparam int unsigned DEV_W = 4;
  localparam longint NEVER = -(64'sd1 <<< 40);

  typedef logic [BURST_W-1:0] burst_t;
  typedef ard_ddr5_decode::cmd_t cmd_t;

  typedef enum int {
    DF_FLIP,    // XOR the beats of the mask
    DF_STUCK0,  // the beats of the mask read 0
    DF_STUCK1   // the beats of the mask read 1
  } dfault_e;

  typedef struct {
    dfault_e     kind;
    bit          is_device;
    int unsigned index;       // pin (DQ0..DQ31, CB0..CB7 = 32..39) or x4 device
    bit [15:0]   beats;       // beats affected: 16'h00ff half 0, 16'hff00 half 1
    bit          persistent;  // every read (else the next read only)
  } fault_t;

  // A read or write burst on the DFI.
  typedef struct {
    longint      s;         // first data phase
    bit          exec;      // the device executes it
    bit   [63:0] key;       // storage key the device reads or writes
    bit          bad;       // a write data phase was missing
    bit          no_valid;  // read returned without dfi_rddata_valid
    bit          extra;     // read followed by one extra valid phase
    burst_t      data;
  } xfer_t;

  // ---------------------------------------------------------------------------------------------
  // Public state
  // ---------------------------------------------------------------------------------------------
  virtual ard_dfi5_if #(NUM_RANKS, NUM_PINS) vif;
  ard_ddr5_tim_pkg::d5_tim_cfg_t tim;
  string                         name;
  ard_ddr5_decode                dec;
  ard_ddr5_rank                  rk[NUM_RANKS];
  ard_ddr5_bus                   bus;

  // Settings
  int unsigned  wr_lat;               // WR first cycle to its first write data phase (CWL)
  int unsigned  rd_lat;               // RD first cycle to its first valid phase (CL)
  int unsigned  tphy_rdlat;           // dfi_rddata_en to dfi_rddata_valid, phases
  bit           parity_en = 1'b0;     // CA parity checked by the registering clock driver
  bit           par_err_fatal = 1'b1; // a CA parity error is a violation (0: the test injects)
  int unsigned  alert_on = 8;         // nCK from the failing phase to ALERT_n low
  int unsigned  alert_pw = 64;        // nCK of ALERT_n low
  bit           allow_unmodeled = 1'b0;
  bit           active = 1'b1;        // 0: commands are not checked
  bit           decode_en = 1'b1;     // 0: the bus is not decoded (controller before reset)
  bit           trace = 1'b0;         // 1: every decoded command is printed
  bit           soft_errors = 1'b0;   // 1: violations printed with $display, not $error

  // Results
  int unsigned  errors;
  int unsigned  err_count[string];
  string        err_log[$];
  int unsigned  n_cmd;
  int unsigned  n_act;
  int unsigned  n_pre;
  int unsigned  n_rd;
  int unsigned  n_wr;
  int unsigned  n_ref;
  int unsigned  n_mrw;
  int unsigned  n_mrr;
  int unsigned  n_unmodeled;
  int unsigned  n_par_err;            // phases with a CA parity error
  int unsigned  n_alert;              // ALERT_n pulses
  int unsigned  n_ignored;            // commands dropped by the registering clock driver
  int unsigned  n_data_faults;        // data faults applied to read bursts
  int unsigned  n_addr_faults;
  int unsigned  n_swaps;
  int unsigned  n_no_valid;
  int unsigned  n_extra_valid;
  int unsigned  rd_data_phases;
  int unsigned  wr_data_phases;
  longint       cyc;                  // DFI cycles sampled

  // ---------------------------------------------------------------------------------------------
  // Local state
  // ---------------------------------------------------------------------------------------------
  local burst_t      mem[bit [63:0]];
  local bit          dev_open[NUM_RANKS][32];  // bank state as the devices see it
  local int unsigned dev_row[NUM_RANKS][32];
  local xfer_t       rd_q[$];
  local xfer_t       wr_q[$];
  local bit          rden_exp[longint];
  local longint      alert_start;
  local longint      alert_end;
  local longint      block_from;               // first failing phase of the current window
  local bit          par_err_at[longint];
  local fault_t      faults[$];
  local bit   [63:0] addr_xor;
  local int unsigned addr_left;
  local int unsigned swap_left;
  local int unsigned no_valid_left;
  local int unsigned extra_left;
  local int unsigned rng;
  local bit          started;                  // an idle bus cycle has been seen

  function new(virtual ard_dfi5_if #(NUM_RANKS, NUM_PINS) vif, ard_ddr5_tim_pkg::d5_tim_cfg_t tim,
               string name = "subchannel 0");
    this.vif  = vif;
    this.name = name;
    dec       = new(NUM_RANKS);
    bus       = new(tim);
    for (int r = 0; r < NUM_RANKS; r++) rk[r] = new(r, tim);
    set_timing(tim);
    tphy_rdlat  = 8;
    alert_start = NEVER;
    alert_end   = NEVER;
    block_from  = NEVER;
    rng         = 32'h2545_f491;
    cyc         = 0;
    started     = 1'b0;
    clear_errors();
    clear_faults();
    if ((NUM_RANKS < 1) || (NUM_RANKS > 4)) $fatal(1, "DDR5 model: NUM_RANKS must be 1..4");
    if (NUM_PINS % DEV_W != 0) $fatal(1, "DDR5 model: NUM_PINS must be a multiple of 4");
  endfunction

  // New timing values (between tests, with the bus idle); the latencies follow CL and CWL.
  function void set_timing(ard_ddr5_tim_pkg::d5_tim_cfg_t tim);
    this.tim = tim;
    bus.tim  = tim;
    for (int r = 0; r < NUM_RANKS; r++) rk[r].tim = tim;
    wr_lat = tim.cwl;
    rd_lat = tim.cl;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------------------------
  // Records one violation under rule name `rule` (the text starts with "<rule>: ").
  function void viol(string text);
    string rule;
    int    colon;
    colon = text.len();
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == ":") begin
        colon = i;
        break;
      end
    end
    rule = text.substr(0, colon - 1);
    errors++;
    if (err_count.exists(rule)) err_count[rule]++;
    else err_count[rule] = 1;
    if (err_log.size() < 256) err_log.push_back(text);
    if (soft_errors) $display("[%0t] DDR5 MODEL ERROR: %s: %s", $time, name, text);
    else $error("DDR5 MODEL ERROR: %s: %s", name, text);
  endfunction

  function int unsigned count(string rule);
    return err_count.exists(rule) ? err_count[rule] : 0;
  endfunction

  function void clear_errors();
    errors = 0;
    err_count.delete();
    err_log.delete();
  endfunction

  function void report();
    string rule;
    $display("DDR5 model %s: %0d errors; ACT %0d PRE %0d RD %0d WR %0d REFab %0d MRW %0d", name,
             errors, n_act, n_pre, n_rd, n_wr, n_ref, n_mrw);
    $display("DDR5 model %s: data phases rd %0d wr %0d; parity errors %0d, ALERT %0d, dropped %0d",
             name, rd_data_phases, wr_data_phases, n_par_err, n_alert, n_ignored);
    $display("DDR5 model %s: faults: data %0d address %0d swap %0d no-valid %0d extra-valid %0d",
             name, n_data_faults, n_addr_faults, n_swaps, n_no_valid, n_extra_valid);
    if (err_count.first(rule)) begin
      do $display("DDR5 model %s:   %s: %0d", name, rule, err_count[rule]);
          while (err_count.next(rule));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------------------------
  // Storage key: [31:30] rank, [29:27] bank group, [26:25] bank, [24:7] row R17..R0, [6:0]
  // column C10..C4.
  static function bit [63:0] make_key(int unsigned r, int unsigned bg, int unsigned ba,
                                      int unsigned row, int unsigned col4);
    bit [63:0] k;
    k        = '0;
    k[31:30] = 2'(r);
    k[29:27] = 3'(bg);
    k[26:25] = 2'(ba);
    k[24:7]  = 18'(row);
    k[6:0]   = 7'(col4);
    return k;
  endfunction

  // Key of a line address in the layout of ddr5_line_addr_t (the subchannel bit is this
  // model's; the half bit is 0).
  static function bit [63:0] line_key(bit [31:0] a);
    return make_key(a[29], a[28:26], a[25:24], a[23:7], a[6:0]);
  endfunction

  local function int unsigned next_rand();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function void set_seed(int unsigned seed);
    rng = (seed == 0) ? 32'h2545_f491 : seed;
  endfunction

  // Content of a never-written burst: a fixed pseudo-random function of its key.
  function burst_t pattern(bit [63:0] key);
    burst_t      b;
    bit   [31:0] h;
    for (int w = 0; w < (BURST_W + 31) / 32; w++) begin
      h = key[31:0] ^ (32'h9e37_79b9 * (w + 1));
      h = (h ^ (h >> 16)) * 32'h85eb_ca6b;
      h = (h ^ (h >> 13)) * 32'hc2b2_ae35;
      h = h ^ (h >> 16);
      for (int i = 0; i < 32; i++) if (w * 32 + i < BURST_W) b[w*32+i] = h[i];
    end
    return b;
  endfunction

  function bit peek(bit [63:0] key, output burst_t burst);
    if (mem.exists(key)) begin
      burst = mem[key];
      return 1'b1;
    end
    burst = pattern(key);
    return 1'b0;
  endfunction

  function void poke(bit [63:0] key, burst_t burst);
    mem[key] = burst;
  endfunction

  local function burst_t content(bit [63:0] key);
    return mem.exists(key) ? mem[key] : pattern(key);
  endfunction

  // What the bus carries when no device drives it.
  local function burst_t garbage();
    burst_t b;
    for (int i = 0; i < BURST_W; i++) b[i] = next_rand() % 2;
    return b;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fault injection (tests)
  // ---------------------------------------------------------------------------------------------
  // A pin or x4 device (is_device) fault on the beats set in `beats` of read bursts: flipped,
  // or stuck at 0 or 1; on the next executed read only, or on every read (persistent).
  function void inject_data_fault(dfault_e kind, bit is_device, int unsigned index,
                                  bit [15:0] beats, bit persistent);
    fault_t f;
    f.kind       = kind;
    f.is_device  = is_device;
    f.index      = index;
    f.beats      = beats;
    f.persistent = persistent;
    faults.push_back(f);
  endfunction

  // The next `count` executed reads return the burst stored at their key XOR key_xor (the
  // storage key layout of make_key).
  function void inject_addr_fault(bit [63:0] key_xor, int unsigned count = 1);
    addr_xor  = key_xor;
    addr_left = count;
  endfunction

  // The next `count` executed reads return beats 8-15 first, then beats 0-7.
  function void inject_swap_halves(int unsigned count = 1);
    swap_left = count;
  endfunction

  // The next `count` executed reads drive their data without dfi_rddata_valid.
  function void inject_drop_valid(int unsigned count = 1);
    no_valid_left = count;
  endfunction

  // The next `count` executed reads are followed by one valid phase that carries no burst.
  function void inject_extra_valid(int unsigned count = 1);
    extra_left = count;
  endfunction

  function void clear_faults();
    faults.delete();
    addr_left     = 0;
    swap_left     = 0;
    no_valid_left = 0;
    extra_left    = 0;
  endfunction

  // DRAM reset (RESET_n held low by the test, with the controller in reset and decode_en low):
  // every bank closed in the devices and in the checkers, bursts in flight and the ALERT_n
  // window abandoned, a two-cycle command cut; the stored data is kept. Fault knobs stay armed.
  function void dram_reset();
    for (int r = 0; r < NUM_RANKS; r++) begin
      rk[r].reset();
      for (int b = 0; b < 32; b++) dev_open[r][b] = 1'b0;
    end
    bus.reset();
    dec.reset(4 * cyc);
    dec.cmd_q.delete();
    dec.par_err_q.delete();
    rd_q.delete();
    wr_q.delete();
    rden_exp.delete();
    par_err_at.delete();
    alert_start = NEVER;
    alert_end   = NEVER;
    block_from  = NEVER;
    started     = 1'b0;
  endfunction

  function int unsigned faults_pending();
    return faults.size() + addr_left + swap_left + no_valid_left + extra_left;
  endfunction

  local function burst_t apply_faults(burst_t b);
    int unsigned first;
    int unsigned width;
    for (int i = faults.size() - 1; i >= 0; i--) begin
      first = faults[i].is_device ? faults[i].index * DEV_W : faults[i].index;
      width = faults[i].is_device ? DEV_W : 1;
      for (int pin = first; (pin < first + width) && (pin < NUM_PINS); pin++) begin
        for (int beat = 0; beat < BEATS; beat++) begin
          if (!faults[i].beats[beat]) continue;
          case (faults[i].kind)
            DF_FLIP:   b[beat*NUM_PINS+pin] = !b[beat*NUM_PINS+pin];
            DF_STUCK0: b[beat*NUM_PINS+pin] = 1'b0;
            default:   b[beat*NUM_PINS+pin] = 1'b1;
          endcase
        end
      end
      n_data_faults++;
      if (!faults[i].persistent) faults.delete(i);
    end
    if (swap_left > 0) begin
      b = {b[BURST_W/2-1:0], b[BURST_W-1:BURST_W/2]};
      swap_left--;
      n_swaps++;
    end
    return b;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------------------------
  task run();
    if (rd_lat < tphy_rdlat + 5) $fatal(1, "DDR5 model: rd_lat must be tphy_rdlat + 5 or more");
    if (wr_lat < 5) $fatal(1, "DDR5 model: wr_lat must be 5 or more");
    vif.dfi_rddata       <= '0;
    vif.dfi_rddata_valid <= '0;
    vif.dfi_alert_n      <= '1;
    forever begin
      @(posedge vif.clk);
      sample (cyc);
      drive(cyc + 1);
      cyc++;
    end
  endtask

  // Start of the nCK count of the commands in the current cycle (for tests).
  function longint now_nck();
    return 4 * cyc;
  endfunction

  local function void sample (longint c);
    longint      t;
    bit    [3:0] cs_n4;
    // Decoding starts at the first cycle with every chip select high on every phase after
    // decode_en rises, so that outputs before the controller's reset are not decoded.
    if (!decode_en) started = 1'b0;
    if (!started) begin
      if (!decode_en || (vif.dfi_cs_n !== '1)) return;
      started = 1'b1;
    end
    dec.parity_en = parity_en;
    for (int q = 0; q < 4; q++) begin
      t     = 4 * c + q;
      cs_n4 = '1;
      for (int r = 0; r < NUM_RANKS; r++) cs_n4[r] = vif.dfi_cs_n[q][r];
      dec.phase(t, vif.dfi_address[q], cs_n4, vif.dfi_parity_in[q]);
      wr_phase(t, vif.dfi_wrdata_en[q] === 1'b1, vif.dfi_wrdata[q*PHASE_W+:PHASE_W]);
      rden_phase(t, vif.dfi_rddata_en[q] === 1'b1);
    end
    while (dec.par_err_q.size() > 0) parity_error(dec.par_err_q.pop_front());
    while (dec.cmd_q.size() > 0) command(dec.cmd_q.pop_front());
  endfunction

  local function void parity_error(longint t);
    n_par_err++;
    par_err_at[t] = 1'b1;
    if (par_err_fatal) viol($sformatf("CAPAR: nCK %0d: CA parity error", t));
    if (t >= alert_end) begin
      // A new ALERT_n pulse; the registering clock driver drops commands until it ends.
      alert_start = t + longint'(alert_on);
      alert_end   = alert_start + longint'(alert_pw);
      block_from  = t;
      n_alert++;
    end
  endfunction

  local function bit dropped(cmd_t c);
    bit two;
    two = ard_ddr5_decode::two_cycle(c.kind);
    if (par_err_at.exists(c.t) || (two && par_err_at.exists(c.t + 1))) return 1'b1;
    return (block_from != NEVER) && (c.t > block_from) && (c.t < alert_end);
  endfunction

  local function void command(cmd_t c);
    bit          drop;
    bit          is_rd;
    bit          is_wr;
    int unsigned b;
    xfer_t       x;
    ard_ddr5_bus::burst_t bb;
    n_cmd++;
    drop = dropped(c);
    if (drop) n_ignored++;
    if (trace) begin
      $display("[%0t] DDR5 model %s: %s nCK %0d rank %0d bg %0d ba %0d row %05h col %03h%s", $time,
               name, ard_ddr5_decode::kind_name(c.kind), c.t, c.rank, c.bg, c.ba, c.row, c.col,
               drop ? " (dropped)" : "");
    end
    is_rd = c.kind inside {ard_ddr5_decode::D5D_RD, ard_ddr5_decode::D5D_RDA};
    is_wr = c.kind inside {ard_ddr5_decode::D5D_WR, ard_ddr5_decode::D5D_WRA};
    count_cmd(c);
    // Checks on the command as the controller sent it.
    if (active) begin
      case (c.kind)
        ard_ddr5_decode::D5D_ILLEGAL: viol($sformatf("ILLEGAL: nCK %0d: %s", c.t, c.note));
        ard_ddr5_decode::D5D_OTHER, ard_ddr5_decode::D5D_REFSB, ard_ddr5_decode::D5D_MRR: begin
          n_unmodeled++;
          if (!allow_unmodeled) begin
            viol($sformatf("UNMODELED: nCK %0d: %s (CA %04h) is not modelled", c.t,
                           ard_ddr5_decode::kind_name(c.kind), c.ca1));
          end
        end
        default: ;
      endcase
      if (c.kind != ard_ddr5_decode::D5D_ILLEGAL) begin
        rk[c.rank].cmd(c);
        while (rk[c.rank].viol_q.size() > 0) viol(rk[c.rank].viol_q.pop_front());
      end
      if ((is_rd || is_wr) && (c.col % 16 != 0)) begin
        viol($sformatf("BL16: nCK %0d: column %03h is not the start of a BL16 burst", c.t, c.col));
      end
      if (is_rd || is_wr) begin
        bb.s    = c.t + longint'(is_rd ? tim.cl : tim.cwl);
        bb.e    = bb.s + BURST_NCK;
        bb.wr   = is_wr;
        bb.rank = c.rank;
        bus.add(bb, c.t);
        while (bus.viol_q.size() > 0) viol(bus.viol_q.pop_front());
      end
    end
    // Execution by the devices.
    b = c.bg * 4 + c.ba;
    if (!drop) execute(c, b);
    if (is_rd) begin
      x.exec = !drop && dev_open[c.rank][b];
      x.key  = make_key(c.rank, c.bg, c.ba, dev_row[c.rank][b], c.col / 16);
      x.s    = c.t + longint'(rd_lat);
      x.bad  = 1'b0;
      x.no_valid = 1'b0;
      x.extra = 1'b0;
      x.data = '0;
      if (x.exec) begin
        x.data = content(x.key);
        if (addr_left > 0) begin
          x.data = content(x.key ^ addr_xor);
          addr_left--;
          n_addr_faults++;
        end
        x.data = apply_faults(x.data);
        if (no_valid_left > 0) begin
          x.no_valid = 1'b1;
          no_valid_left--;
          n_no_valid++;
        end
        if (extra_left > 0) begin
          x.extra = 1'b1;
          extra_left--;
          n_extra_valid++;
        end
      end
      rd_q.push_back(x);
      for (int i = 0; i < BURST_NCK; i++) begin
        rden_exp[x.s-longint'(tphy_rdlat)+i] = 1'b1;
      end
      if ((c.kind == ard_ddr5_decode::D5D_RDA) && x.exec) dev_open[c.rank][b] = 1'b0;
    end
    if (is_wr) begin
      x.exec = !drop && dev_open[c.rank][b];
      x.key  = make_key(c.rank, c.bg, c.ba, dev_row[c.rank][b], c.col / 16);
      x.s    = c.t + longint'(wr_lat);
      x.bad  = 1'b0;
      x.data = '0;
      wr_q.push_back(x);
      if ((c.kind == ard_ddr5_decode::D5D_WRA) && x.exec) dev_open[c.rank][b] = 1'b0;
    end
  endfunction

  local function void count_cmd(cmd_t c);
    case (c.kind)
      ard_ddr5_decode::D5D_ACT: n_act++;
      ard_ddr5_decode::D5D_PREPB, ard_ddr5_decode::D5D_PREAB, ard_ddr5_decode::D5D_PRESB: n_pre++;
      ard_ddr5_decode::D5D_RD, ard_ddr5_decode::D5D_RDA: n_rd++;
      ard_ddr5_decode::D5D_WR, ard_ddr5_decode::D5D_WRA: n_wr++;
      ard_ddr5_decode::D5D_REFAB: n_ref++;
      ard_ddr5_decode::D5D_MRW: n_mrw++;
      ard_ddr5_decode::D5D_MRR: n_mrr++;
      default: ;
    endcase
  endfunction

  // Bank state of the devices (row and column commands that reach them).
  local function void execute(cmd_t c, int unsigned b);
    case (c.kind)
      ard_ddr5_decode::D5D_ACT: begin
        dev_open[c.rank][b] = 1'b1;
        dev_row[c.rank][b]  = c.row;
      end
      ard_ddr5_decode::D5D_PREPB: dev_open[c.rank][b] = 1'b0;
      ard_ddr5_decode::D5D_PREAB: for (int i = 0; i < 32; i++) dev_open[c.rank][i] = 1'b0;
      ard_ddr5_decode::D5D_PRESB: for (int g = 0; g < 8; g++) dev_open[c.rank][g*4+c.ba] = 1'b0;
      default: ;
    endcase
  endfunction

  // One phase of write data: the burst whose window holds t takes two beats.
  local function void wr_phase(longint t, bit en, logic [PHASE_W-1:0] d);
    int k;
    k = -1;
    foreach (wr_q[i]) begin
      if ((t >= wr_q[i].s) && (t < wr_q[i].s + BURST_NCK)) begin
        k = i;
        break;
      end
    end
    if (k < 0) begin
      if (en && active) viol($sformatf("WRDATA: nCK %0d: dfi_wrdata_en without a write", t));
      return;
    end
    if (!en) begin
      if (active) viol($sformatf("WRDATA: nCK %0d: dfi_wrdata_en low inside a write burst", t));
      wr_q[k].bad = 1'b1;
    end else begin
      wr_q[k].data[(t-wr_q[k].s)*PHASE_W+:PHASE_W] = d;
      wr_data_phases++;
    end
    if (t == wr_q[k].s + BURST_NCK - 1) begin
      if (wr_q[k].exec && !wr_q[k].bad) mem[wr_q[k].key] = wr_q[k].data;
      wr_q.delete(k);
    end
  endfunction

  // One phase of dfi_rddata_en against the phases the reads sent so far expect.
  local function void rden_phase(longint t, bit en);
    bit exp;
    exp = rden_exp.exists(t);
    if (exp) rden_exp.delete(t);
    if (active && (en != exp)) begin
      viol($sformatf("RDDATA_EN: nCK %0d: dfi_rddata_en %0b, expected %0b", t, en, exp));
    end
  endfunction

  // Read data, valid and ALERT_n of DFI cycle c.
  local function void drive(longint c);
    logic [8*NUM_PINS-1:0] d;
    logic [           3:0] valid;
    logic [           3:0] alert_n;
    longint                t;
    burst_t                g;
    d       = '0;
    valid   = '0;
    alert_n = '1;
    for (int q = 0; q < 4; q++) begin
      t = 4 * c + q;
      alert_n[q] = !((t >= alert_start) && (t < alert_end));
      foreach (rd_q[i]) begin
        if ((t >= rd_q[i].s) && (t < rd_q[i].s + BURST_NCK)) begin
          d[q*PHASE_W+:PHASE_W] = rd_q[i].data[(t-rd_q[i].s)*PHASE_W+:PHASE_W];
          valid[q] = rd_q[i].exec && !rd_q[i].no_valid;
          if (valid[q]) rd_data_phases++;
          break;
        end
        if (rd_q[i].extra && (t == rd_q[i].s + BURST_NCK)) begin
          g = garbage();
          d[q*PHASE_W+:PHASE_W] = g[PHASE_W-1:0];
          valid[q] = 1'b1;
          break;
        end
      end
    end
    while ((rd_q.size() > 0) && (rd_q[0].s + BURST_NCK < 4 * c)) void'(rd_q.pop_front());
    vif.dfi_rddata       <= d;
    vif.dfi_rddata_valid <= valid;
    vif.dfi_alert_n      <= alert_n;
  endfunction

endclass
