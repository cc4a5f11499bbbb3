// tb_amap5: unit testbench of the server-ddr5 address map (ard_port_amap_ddr5) against the
// reference amap5_ref, written from the specification. Checks: the reset value of the map
// registers (ard_ddr5_pkg::ddr5_amap_default) gives the default layout of the text for random
// addresses, with and without a subchannel hash mask; runs of sequential lines alternate the
// subchannels under the default; a run of 16 lines reaches every bank group of both
// subchannels and four streams 16 MiB apart reach four banks and bank groups; random register
// settings (any selector, masks and window) against the reference's selector model; addresses
// at and next to both window bounds. Line address, byte parity and the unmapped flag are
// compared on every address.
// Plusarg +SEED=<n>. Prints TEST PASSED or TEST FAILED.
`timescale 1ns / 1ps
module tb_amap5;
  import ard_pkg::*;
  import ard_ddr5_pkg::*;
  import amap5_tb_pkg::*;

  localparam ddr5_cfg_t CFG = CFG_SERVER_DDR5;
  localparam int RandomAddrs = 4000;
  localparam int RandomSettings = 200;
  localparam int SeqRuns = 50;
  localparam int SeqLines = 256;

  ddr5_amap_cfg_t             amap;
  logic [AXI_ADDR_W-1:0]      addr;
  ddr5_line_addr_t            line;
  logic [LINE_ADDR_PAR_W-1:0] line_par;
  logic                       unmapped;

  int                         seed;
  int                         errors;
  int                         checks;
  amap5_ref                   ref_map;

  ard_port_amap_ddr5 #(
    .CFG(CFG)
  ) u_dut (
    .i_amap    (amap),
    .i_addr    (addr),
    .o_line    (line),
    .o_line_par(line_par),
    .o_unmapped(unmapped)
  );

  // The reference's setting as the map registers.
  function automatic ddr5_amap_cfg_t to_regs(input amap5_ref r);
    ddr5_amap_cfg_t c;
    c = '0;
    for (int i = 0; i < 30; i++) c.sel[i] = 6'(r.sel[i]);
    c.subch_sel      = 6'(r.subch_sel);
    c.subch_xor_mask = r.subch_mask;
    for (int b = 0; b < 3; b++) c.bg_xor_mask[b] = r.bg_mask[b];
    for (int b = 0; b < 2; b++) c.ba_xor_mask[b] = r.ba_mask[b];
    c.rank_xor_mask[0] = r.rank_mask;
    c.win_base         = r.win_base;
    c.win_limit        = r.win_limit;
    return c;
  endfunction

  function automatic bit [AXI_ADDR_W-1:0] rand_addr(input bit mapped_only);
    bit [AXI_ADDR_W-1:0] a;
    a = {$urandom(), $urandom()};
    if (mapped_only) a[39:37] = '0;
    else if ($urandom_range(3) != 0) a[39:37] = '0;
    return a;
  endfunction

  task automatic apply(input bit [AXI_ADDR_W-1:0] a);
    addr = a;
    #1;
  endtask

  // Compares the design's outputs with the reference's selector model.
  task automatic check_ref(input string what);
    bit [31:0] exp_line;
    bit [ 3:0] exp_par;
    bit        exp_unmapped;
    ref_map.map(addr, exp_line, exp_par, exp_unmapped);
    checks++;
    if ((32'(line) !== exp_line) || (line_par !== exp_par) || (unmapped !== exp_unmapped)) begin
      errors++;
      if (errors <= 10) begin
        $display("tb_amap5: %s: addr %h: line %h par %h unmapped %b, expected %h %h %b", what,
                 addr, 32'(line), line_par, unmapped, exp_line, exp_par, exp_unmapped);
      end
    end
  endtask

  // Compares the design's line address with the default layout of the text.
  task automatic check_default(input bit [31:0] mask);
    bit [31:0] exp_line;
    bit        exp_unmapped;
    exp_line     = amap5_ref::default_line(addr, mask);
    exp_unmapped = addr[39:37] != '0;
    checks++;
    if ((32'(line) !== exp_line) || (unmapped !== exp_unmapped)
        || (line_par !== amap5_ref::byte_par(
            exp_line
        ))) begin
      errors++;
      if (errors <= 10) begin
        $display("tb_amap5: default layout: addr %h mask %h: line %h unmapped %b, expected %h %b",
                 addr, mask, 32'(line), unmapped, exp_line, exp_unmapped);
      end
    end
  endtask

  // The package's reset value of the map against the text's default, field by field.
  task automatic test_default_regs();
    ref_map.set_default();
    amap = ddr5_amap_default(CFG);
    checks++;
    if (amap !== to_regs(ref_map)) begin
      errors++;
      $display("tb_amap5: reset value of the map differs from the default of the specification");
    end
    for (int n = 0; n < RandomAddrs; n++) begin
      apply(rand_addr(1'b0));
      check_default('0);
      check_ref("default");
    end
  endtask

  // The default selectors with a random subchannel hash mask.
  task automatic test_default_hash();
    bit [31:0] mask;
    for (int m = 0; m < 20; m++) begin
      ref_map.set_default();
      mask               = $urandom();
      ref_map.subch_mask = mask;
      amap               = ddr5_amap_default(CFG);
      amap.subch_xor_mask = mask;
      for (int n = 0; n < RandomAddrs / 20; n++) begin
        apply(rand_addr(1'b0));
        check_default(mask);
        check_ref("default with hash");
      end
    end
  endtask

  // Sequential lines alternate the subchannels; every other field steps once per pair.
  task automatic test_sequential();
    bit [AXI_ADDR_W-1:0] base;
    ddr5_line_addr_t     prev;
    amap = ddr5_amap_default(CFG);
    for (int r = 0; r < SeqRuns; r++) begin
      base       = rand_addr(1'b1);
      base[37:0] = base[37:0] & ~38'h7F;  // start at an even line
      base[36]   = 1'b0;  // keep the run inside the window
      for (int k = 0; k < SeqLines; k++) begin
        apply(base + AXI_ADDR_W'(k * 64) + AXI_ADDR_W'($urandom_range(63)));
        checks++;
        if (line.subch !== 1'(k % 2)) begin
          errors++;
          if (errors <= 10)
            $display("tb_amap5: line %0d of a run at %h on subchannel %b", k, base, line.subch);
        end
        if ((k % 2) == 1) begin
          checks++;
          if ((line.col !== prev.col) || (line.bg !== prev.bg) || (line.row !== prev.row)) begin
            errors++;
            if (errors <= 10)
              $display("tb_amap5: lines %0d and %0d of a run at %h differ", k - 1, k, base);
          end
        end
        prev = line;
      end
    end
  endtask

  // Addresses at and next to both window bounds (random offsets below 1 MiB), for the default
  // window and for random settings.
  task automatic test_window_edges();
    bit [19:0] edge_mb[4];
    bit [AXI_ADDR_W-1:0] a;
    for (int s = 0; s < RandomSettings; s++) begin
      if (s == 0) ref_map.set_default();
      else ref_map.set_random();
      amap = to_regs(ref_map);
      edge_mb[0] = ref_map.win_base;
      edge_mb[1] = ref_map.win_base - 20'd1;
      edge_mb[2] = ref_map.win_limit;
      edge_mb[3] = ref_map.win_limit + 20'd1;
      for (int e = 0; e < 4; e++) begin
        a = {edge_mb[e], 20'($urandom())};
        apply(a);
        check_ref("window edge");
        if (s == 0) check_default('0);
      end
    end
  endtask

  // Random register settings against the selector model.
  task automatic test_random_settings();
    for (int s = 0; s < RandomSettings; s++) begin
      ref_map.set_random();
      amap = to_regs(ref_map);
      for (int n = 0; n < RandomAddrs / 20; n++) begin
        apply(rand_addr(1'b0));
        check_ref("random setting");
      end
    end
  endtask

  // The properties the specification gives the default layout for streams: from an even line,
  // the 16 lines of one run put their 8 lines of each subchannel into 8 different bank groups;
  // four streams 16 MiB apart (row bits R4 and R5) at the same offset use four different banks
  // and four different bank groups, on the same subchannel.
  task automatic test_streams();
    bit [AXI_ADDR_W-1:0] base;
    bit [7:0]            bg_seen[2];
    bit [3:0]            ba_seen;
    bit [7:0]            bg4_seen;
    amap = ddr5_amap_default(CFG);
    for (int r = 0; r < SeqRuns; r++) begin
      base        = rand_addr(1'b1);
      base[9:0]   = '0;  // a run of 16 lines from line-index bits 3:0 = 0
      base[36:26] = $urandom_range(1) ? base[36:26] : '0;  // low and high row offsets
      base[25:24] = '0;  // the region of port 0
      bg_seen     = '{default: '0};
      for (int k = 0; k < 16; k++) begin
        apply(base + AXI_ADDR_W'(k * 64));
        bg_seen[line.subch][line.bg] = 1'b1;
      end
      checks++;
      if ((bg_seen[0] !== 8'hFF) || (bg_seen[1] !== 8'hFF)) begin
        errors++;
        if (errors <= 10)
          $display(
              "tb_amap5: a run of 16 lines at %h reaches bank groups %b / %b",
              base,
              bg_seen[0],
              bg_seen[1]
          );
      end
      ba_seen  = '0;
      bg4_seen = '0;
      for (int p = 0; p < 4; p++) begin
        apply(base + AXI_ADDR_W'(p) * AXI_ADDR_W'(40'h100_0000));
        ba_seen[line.ba]  = 1'b1;
        bg4_seen[line.bg] = 1'b1;
      end
      checks++;
      if ((ba_seen !== 4'hF) || ($countones(bg4_seen) != 4)) begin
        errors++;
        if (errors <= 10)
          $display(
              "tb_amap5: four streams at %h reach banks %b, bank groups %b", base, ba_seen, bg4_seen
          );
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("tb_amap5: seed %0d", seed);
    process::self().srandom(seed);
    void'($urandom(seed));
    errors  = 0;
    checks  = 0;
    ref_map = new();
    addr    = '0;
    amap    = '0;
    #1;
    test_default_regs();
    test_default_hash();
    test_sequential();
    test_streams();
    test_window_edges();
    test_random_settings();
    $display("tb_amap5: %0d checks, %0d errors", checks, errors);
    if ((errors == 0) && (checks > 0)) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
