// ard_test_regs_ddr5: the server-ddr5 registers of doc/registers.rst ("server-ddr5 registers"),
// typed here from that page (names, offsets, reset values, field bits), nothing from the RTL.
// In a DDR5 configuration (TB_CFG.PROTO): the reset value of every DDR5 timing and DDR5
// address-map register and of every shared register whose server-ddr5 reset the page lists;
// for every DDR5 register three writes of random values (full, then random byte strobes, the
// third at PPROT 7) read back as the page's field bits give them (a DDR5 timing value above
// its legal maximum as the maximum), an unprivileged write
// refused with no effect, and the reset value written back; the channel select CTRL.UNIT_CH
// (field [8]): a per-channel unit register (SCRUB_INTERVAL of the scrub unit) written through
// channel 1 leaves channel 0's value, and back. In a DDR4 configuration: every DDR5 offset is
// unmapped (PSLVERR on read and on write, read data 0), and CTRL.UNIT_CH reads 0 after a write.
// Refresh is off while random timing values are in the registers.
class ard_test_regs_ddr5 extends ard_test_base;

  typedef struct {
    string     name;
    bit [11:0] addr;
    bit [31:0] reset;
    bit [31:0] wmask;  // field bits (RW); the others read 0
    bit [31:0] max;    // timing value: a larger one is stored as this maximum
  } reg_t;

  // Offsets and fields of the page
  localparam bit [11:0] A_HWCFG0 = 12'h008;
  localparam bit [11:0] A_CTRL = 12'h010;
  localparam bit [31:0] CTRL_UNIT_CH = 32'h100;
  localparam bit [11:0] A_REF_CTRL = 12'h400;
  localparam bit [11:0] A_SCRUB_INTERVAL = 12'h944;
  localparam bit [31:0] SCRUB_INTERVAL_RESET = 32'h0001_0000;
  localparam bit [11:0] A_D5_TIM = 12'hE00;
  localparam bit [11:0] A_D5_AMAP = 12'hD00;

  reg_t d5_regs[$];     // the DDR5 timing and address-map registers
  reg_t shared_regs[$]; // registers of the DDR4 map with a server-ddr5 reset value
  bit   ok_bit;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    program_regs = 1'b0;
  endfunction

  function void add(ref reg_t q[$], input string name, input bit [11:0] addr,
                    input bit [31:0] reset, input bit [31:0] wmask,
                    input bit [31:0] max = 32'hffff_ffff);
    reg_t r;
    r.name  = name;
    r.addr  = addr;
    r.reset = reset;
    r.wmask = wmask;
    r.max   = max;
    q.push_back(r);
  endfunction

  function void build_table();
    string       tn[27];
    int unsigned tr[27];
    int unsigned tm[27];
    bit [31:0]   sel_reset[6];
    tn = '{"CL", "CWL", "RCD", "RP", "RAS", "RC", "RTP", "WR", "CCD_S", "CCD_L", "CCD_L_WR",
           "CCD_S_WR", "WTR_S", "WTR_L", "RTW_EXTRA", "RRD_S", "RRD_L", "FAW", "PPD", "RTR_RD",
           "RTR_WR", "RFC", "RFCSB", "REFSBRD", "REFI", "MRD", "MRW"};
    tr = '{26, 24, 26, 26, 52, 78, 12, 48, 8, 8, 32, 8, 4, 16, 2, 8, 8, 32, 2, 2, 2, 472, 208, 48,
           6240, 23, 8};
    // Legal maxima (the DDR5 timing engine's page, "Legal ranges"); tRFCsb, tREFSBRD and tREFI
    // keep the whole field.
    tm = '{127, 127, 127, 127, 255, 255, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127,
           255, 127, 127, 127, 2047, 16'hffff, 16'hffff, 16'hffff, 127, 127};
    for (int i = 0; i < 27; i++) begin
      add(d5_regs, {"D5_TIM_", tn[i]}, A_D5_TIM + 12'(4 * i), 32'(tr[i]), 32'h0000_ffff,
          32'(tm[i]));
    end
    add(d5_regs, "D5_TIM_PREAMBLE", 12'hE6C, 32'h3, 32'h3);
    sel_reset = '{
        32'h0E34_C2CA,
        32'h1655_440F,
        32'h1B69_9617,
        32'h207D_E75C,
        32'h1192_38A1,
        32'h1324_81D2
    };
    for (int k = 0; k < 6; k++) begin
      add(d5_regs, $sformatf("D5_AMAP_SEL%0d", k), A_D5_AMAP + 12'(4 * k), sel_reset[k],
          32'h3fff_ffff);
    end
    add(d5_regs, "D5_AMAP_SUBCH_SEL", 12'hD18, 32'h6, 32'h3f);
    add(d5_regs, "D5_AMAP_SUBCH_XOR", 12'hD1C, 32'h0, 32'hffff_ffff);
    add(d5_regs, "D5_AMAP_BG_XOR0", 12'hD20, 32'h0_aaaa, 32'h1_ffff);
    add(d5_regs, "D5_AMAP_BG_XOR1", 12'hD24, 32'h1_5555, 32'h1_ffff);
    add(d5_regs, "D5_AMAP_BG_XOR2", 12'hD28, 32'h1_3333, 32'h1_ffff);
    add(d5_regs, "D5_AMAP_BA_XOR0", 12'hD2C, 32'h1_5555, 32'h1_ffff);
    add(d5_regs, "D5_AMAP_BA_XOR1", 12'hD30, 32'h0_aaaa, 32'h1_ffff);
    add(d5_regs, "D5_AMAP_RANK_XOR", 12'hD34, 32'h0, 32'h1_ffff);
    add(d5_regs, "D5_AMAP_WIN_BASE", 12'hD38, 32'h0, 32'hf_ffff);
    add(d5_regs, "D5_AMAP_WIN_LIMIT", 12'hD3C, 32'h1_ffff, 32'hf_ffff);
    // Shared registers with a server-ddr5 reset value (the page's table)
    add(shared_regs, "HWCFG0", A_HWCFG0, 32'h2020_5424, 32'h0);
    add(shared_regs, "HWCFG1", 12'h00C, 32'h4040_2020, 32'h0);
    add(shared_regs, "AMAP_SEL6", 12'h118, 32'h0000_003F, 32'h0);
    add(shared_regs, "AMAP_WIN_LIMIT", 12'h134, 32'h0000_7FFF, 32'h0);
    add(shared_regs, "TIM_RFC", 12'h244, 32'd472, 32'h0);
    add(shared_regs, "TIM_REFI", 12'h248, 32'd6240, 32'h0);
    add(shared_regs, "DFI_TPHY_WRLAT", 12'h300, 32'd22, 32'h0);
    add(shared_regs, "DFI_TRDDATA_EN", 12'h304, 32'd24, 32'h0);
    add(shared_regs, "DFI_TPHY_RDLAT", 12'h308, 32'd8, 32'h0);
    add(shared_regs, "DFI_CTRL", 12'h310, 32'h0000_0300, 32'h0);
    add(shared_regs, "SCHED_WM", 12'h340, 32'h1020_0418, 32'h0);
    add(shared_regs, "REF_CTRL", A_REF_CTRL, 32'h0003_0441, 32'h0);
    add(shared_regs, "REF_LIMIT", 12'h424, 32'h2020_0808, 32'h0);
  endfunction

  // DDR4: every DDR5 offset is unmapped.
  task check_unmapped();
    bit [31:0] d;
    bit        e;
    foreach (d5_regs[i]) begin
      env.apb.read(d5_regs[i].addr, d, e);
      if (!e || (d != 32'h0)) begin
        fail($sformatf(
             "%s (%03h) at a DDR4 configuration: read %08h slverr=%0b, expected 0 1",
             d5_regs[i].name,
             d5_regs[i].addr,
             d,
             e
             ));
      end
      env.apb.write(d5_regs[i].addr, 32'hffff_ffff, e);
      if (!e)
        fail($sformatf("no PSLVERR on a write of %s at a DDR4 configuration", d5_regs[i].name));
    end
    env.apb.write(A_CTRL, CTRL_UNIT_CH, e);
    if (e) fail("PSLVERR on a write of CTRL");
    env.apb.check(A_CTRL, 32'h0, CTRL_UNIT_CH, ok_bit, "CTRL.UNIT_CH with one channel");
    env.apb.write(A_CTRL, 32'h0, e);
  endtask

  // DDR5: reset values, write and read back, unprivileged writes, the channel select.
  task check_ddr5();
    bit [31:0] v;
    bit [31:0] exp;
    bit [31:0] bm;
    bit [3:0]  strb;
    bit        e;
    foreach (shared_regs[i]) begin
      env.apb.check(shared_regs[i].addr, shared_regs[i].reset, 32'hffff_ffff, ok_bit, {
                    shared_regs[i].name, " server-ddr5 reset value"});
    end
    foreach (d5_regs[i]) begin
      env.apb.check(d5_regs[i].addr, d5_regs[i].reset, 32'hffff_ffff, ok_bit, {
                    d5_regs[i].name, " reset value"});
    end
    // Refresh off while random timing values are in the registers; REF_CTRL's reset value is
    // written back at the end.
    env.apb.write(A_REF_CTRL, 32'h0003_0440, e);
    foreach (d5_regs[i]) begin
      exp = d5_regs[i].reset;
      for (int k = 0; k < 3; k++) begin
        v    = $urandom();
        strb = (k == 0) ? 4'hf : 4'($urandom_range(1, 15));
        env.apb.write(d5_regs[i].addr, v, e, strb, (k == 2) ? 7 : 1);
        if (e) fail($sformatf("PSLVERR on a write of %s", d5_regs[i].name));
        for (int b = 0; b < 4; b++) bm[b*8+:8] = {8{strb[b]}};
        exp = (exp & ~(bm & d5_regs[i].wmask)) | (v & bm & d5_regs[i].wmask);
        if (exp > d5_regs[i].max) exp = d5_regs[i].max;
        env.apb.check(d5_regs[i].addr, exp, 32'hffff_ffff, ok_bit, {d5_regs[i].name, " read back"});
      end
      env.apb.write(d5_regs[i].addr, ~exp, e, 4'hf, 0);
      if (!e) fail($sformatf("no PSLVERR on an unprivileged write of %s", d5_regs[i].name));
      env.apb.check(d5_regs[i].addr, exp, 32'hffff_ffff, ok_bit, {
                    d5_regs[i].name, " after a refused unprivileged write"});
      env.apb.write(d5_regs[i].addr, d5_regs[i].reset, e);
      env.apb.check(d5_regs[i].addr, d5_regs[i].reset, 32'hffff_ffff, ok_bit, {
                    d5_regs[i].name, " reset value written back"});
    end
    env.apb.write(A_REF_CTRL, 32'h0003_0441, e);
    // Channel select: SCRUB_INTERVAL of channel 1, then channel 0's unchanged.
    env.apb.check(A_CTRL, 32'h0, CTRL_UNIT_CH, ok_bit, "CTRL.UNIT_CH reset");
    env.apb.write(A_CTRL, CTRL_UNIT_CH, e);
    env.apb.check(A_CTRL, CTRL_UNIT_CH, CTRL_UNIT_CH, ok_bit, "CTRL.UNIT_CH = 1");
    env.apb.check(A_SCRUB_INTERVAL, SCRUB_INTERVAL_RESET, 32'hffff_ffff, ok_bit,
                  "SCRUB_INTERVAL reset, channel 1");
    env.apb.write(A_SCRUB_INTERVAL, 32'h0000_1234, e);
    env.apb.check(A_SCRUB_INTERVAL, 32'h0000_1234, 32'hffff_ffff, ok_bit,
                  "SCRUB_INTERVAL written, channel 1");
    env.apb.write(A_CTRL, 32'h0, e);
    env.apb.check(A_SCRUB_INTERVAL, SCRUB_INTERVAL_RESET, 32'hffff_ffff, ok_bit,
                  "SCRUB_INTERVAL of channel 0 after a write to channel 1");
    env.apb.write(A_CTRL, CTRL_UNIT_CH, e);
    env.apb.write(A_SCRUB_INTERVAL, SCRUB_INTERVAL_RESET, e);
    env.apb.write(A_CTRL, 32'h0, e);
  endtask

  virtual task body();
    build_table();
    if (ard_tb_cfg_pkg::TB_CFG.PROTO == ard_pkg::PROTO_DDR5) begin
      check_ddr5();
    end else begin
      check_unmapped();
    end
    $display("regs_ddr5: %0d DDR5 registers, %0d shared registers (%s)", d5_regs.size(),
             shared_regs.size(), ard_tb_cfg_pkg::TB_CFG_NAME);
  endtask

endclass
