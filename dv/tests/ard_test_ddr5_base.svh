// ard_test_ddr5_base: base of the server-ddr5 tests that drive the DDR5 RDIMM model's fault
// knobs (doc/units/ddr5_model.rst, "Faults on reads"): the common flow of ard_test_base, a
// configuration check (these tests run at server-ddr5 only), directed one-line reads and
// writes, the line address and subchannel of an AXI address by the C++ model's DDR5 map, and
// the per-line response counts of the scoreboard. Faults are armed only while the bus is idle
// and one read is outstanding, so that the knob applies to that read.
class ard_test_ddr5_base extends ard_test_base;

  localparam int unsigned BEATS_PER_LINE = LINE_BYTES / STRB_W;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual function void configure();
    if (!ard_tb_cfg_pkg::TB_IS_DDR5) fail("a server-ddr5 test run in another configuration");
  endfunction

  // Line address (ddr5_line_addr_t layout) of a mapped AXI address.
  function int line_of(bit [39:0] a);
    int la;
    if (ard_model_pkg::ard_model_map(longint'(a), la) == 0) begin
      fail($sformatf("address %010h is outside the map", a));
      return 0;
    end
    return la;
  endfunction

  function int unsigned subch_of(bit [39:0] a);
    return ard_scoreboard::subch_of(line_of(a));
  endfunction

  // One full line read (or written) on port p, and the wait for its response.
  task read_line(int unsigned p, bit [39:0] a, bit [15:0] id = 16'h1);
    env.drv[p].submit(make_txn(1'b0, id, a, BEATS_PER_LINE - 1));
    env.drain(drain_cycles);
  endtask

  task write_line(int unsigned p, bit [39:0] a, bit [15:0] id = 16'h2);
    env.drv[p].submit(make_txn(1'b1, id, a, BEATS_PER_LINE - 1));
    env.drain(drain_cycles);
  endtask

  function int unsigned n_okay(int la);
    return env.sb.line_okay.exists(la) ? env.sb.line_okay[la] : 0;
  endfunction

  function int unsigned n_slverr(int la);
    return env.sb.line_slverr.exists(la) ? env.sb.line_slverr[la] : 0;
  endfunction

  // Reads that subchannel c's devices executed so far.
  function int unsigned dev_reads(int unsigned c);
    return env.ddr5.sc[c].n_rd;
  endfunction

  // A line address of the same subchannel, other row and bank, to borrow a codeword from.
  function bit [39:0] other_line(bit [39:0] a);
    return a ^ 40'h0_0150_0080;  // line-index bits 1 (bank group) and 14, 16, 18 (row)
  endfunction

endclass
