// ecc_ddr5_syn_test: test of ard_ecc_syn_ddr5 against the L records. Each received line is
// presented as half 0 and then half 1 (back to back, or with idle cycles between the halves
// and between lines, random values while idle); the line must leave exactly one cycle after
// its half 1 with both codewords' syndromes as galois computed them (each half with its own
// folded address), the per-codeword nonzero flags, and no order fault; no other cycle may
// show o_valid. Then: halves of consecutive lines back to back (a line every two cycles, the
// subchannel's burst rate), and the capture order faults: a half 1 without a half 0 (line
// with o_order_err), and a half 0 followed by another half 0 (o_order_err alone; both are
// dropped, so the second one's half 1 then leaves alone, with o_order_err).
class ecc_ddr5_syn_test;
  typedef virtual ecc_ddr5_if vif_t;
  typedef struct {
    ecc_ddr5_vec v;
    bit          order_err;
    bit          check_syn0;
  } exp_t;

  vif_t          vif;
  ecc_ddr5_vec   vecs[$];
  bit            err_alone_exp; // an order fault without a line expected this cycle
  bit            due;           // a line is due in this cycle
  exp_t          due_e;
  int unsigned   errors;
  int unsigned   n_checked;
  int unsigned   n_order;
  int unsigned   burst_lines;
  int unsigned   burst_cycles;
  bit            in_burst;

  function new(vif_t v);
    vif = v;
    errors = 0;
    n_checked = 0;
    n_order = 0;
    due = 1'b0;
    err_alone_exp = 1'b0;
    in_burst = 1'b0;
    burst_lines = 0;
    burst_cycles = 0;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR: syndromes: %s", msg);
  endfunction

  function void add(ecc_ddr5_vec v);
    vecs.push_back(v);
  endfunction

  // After the falling edge: the outputs of the cycle against what is due.
  function void sample ();
    bit [1:0] nz;
    if (in_burst) burst_cycles++;
    if (due) begin
      if (vif.syn_o_valid !== 1'b1) begin
        fail($sformatf("%s: no line one cycle after its half 1", due_e.v.sprint()));
      end else begin
        nz[0] = due_e.v.syn[0] != '0;
        nz[1] = due_e.v.syn[1] != '0;
        if (vif.syn_order_err !== due_e.order_err) begin
          fail($sformatf(
               "%s: o_order_err %b, expected %b",
               due_e.v.sprint(),
               vif.syn_order_err,
               due_e.order_err
               ));
        end
        if (vif.syn_syndrome[1] !== due_e.v.syn[1] || vif.syn_nonzero[1] !== nz[1] ||
            (due_e.check_syn0 && (vif.syn_syndrome[0] !== due_e.v.syn[0] ||
                                  vif.syn_nonzero[0] !== nz[0]))) begin
          fail($sformatf(
               "%s: syndromes %h %h nonzero %b, expected %h %h %b",
               due_e.v.sprint(),
               vif.syn_syndrome[1],
               vif.syn_syndrome[0],
               vif.syn_nonzero,
               due_e.v.syn[1],
               due_e.v.syn[0],
               nz
               ));
        end
        n_checked++;
        if (in_burst) burst_lines++;
      end
    end else begin
      if (vif.syn_o_valid !== 1'b0) fail("o_valid without a line due");
      if (vif.syn_order_err !== err_alone_exp) begin
        fail($sformatf(
             "o_order_err %b without a line, expected %b", vif.syn_order_err, err_alone_exp));
      end else if (err_alone_exp) begin
        n_order++;
      end
    end
    if (due && due_e.order_err && vif.syn_order_err === 1'b1) n_order++;
    due = 1'b0;
    err_alone_exp = 1'b0;
  endfunction

  task idle(int n);
    for (int i = 0; i < n; i++) begin
      vif.syn_valid <= 1'b0;
      vif.syn_half  <= 1'($urandom());
      vif.syn_data  <= {8{$urandom()}};
      vif.syn_check <= {$urandom(), $urandom()};
      vif.syn_addr  <= $urandom();
      vif.syn_fold  <= 1'($urandom());
      @(negedge vif.clk);
      sample ();
      @(posedge vif.clk);
    end
  endtask

  // One half; a half 1 makes its line due at the next sample.
  task send(ecc_ddr5_vec v, int h, bit order_err = 1'b0, bit check_syn0 = 1'b1,
            bit err_alone = 1'b0);
    exp_t e;
    vif.syn_valid <= 1'b1;
    vif.syn_half  <= 1'(h);
    vif.syn_data  <= v.half_data(h);
    vif.syn_check <= v.check[h];
    vif.syn_addr  <= v.addr;
    vif.syn_fold  <= v.fold;
    @(negedge vif.clk);
    sample ();
    @(posedge vif.clk);
    // The half was registered at this edge: its result is sampled at the next falling edge.
    if (h == 1) begin
      e.v          = v;
      e.order_err  = order_err;
      e.check_syn0 = check_syn0;
      due          = 1'b1;
      due_e        = e;
    end
    err_alone_exp = err_alone;
  endtask

  task run();
    int n_burst;
    idle(2);
    foreach (vecs[i]) begin
      idle($urandom_range(0, 3));
      send(vecs[i], 0);
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 2));
      send(vecs[i], 1);
    end
    idle(3);
    // Throughput: halves of consecutive lines back to back.
    n_burst = (vecs.size() < 64) ? vecs.size() : 64;
    in_burst = 1'b1;
    for (int i = 0; i < n_burst; i++) begin
      send(vecs[i], 0);
      send(vecs[i], 1);
    end
    idle(1);
    in_burst = 1'b0;
    idle(2);
    if (burst_lines != n_burst || burst_cycles != 2 * n_burst + 1) begin
      fail($sformatf(
           "throughput: %0d lines in %0d cycles (expected %0d in %0d)",
           burst_lines,
           burst_cycles,
           n_burst,
           2 * n_burst + 1
           ));
    end
    // Capture order faults.
    send(vecs[0], 1, 1'b1, 1'b0);  // a half 1 alone: the line with o_order_err
    idle(2);
    send(vecs[1], 0);
    send(vecs[2], 0, 1'b0, 1'b1, 1'b1);  // meets the held half 0: o_order_err alone
    send(vecs[2], 1, 1'b1, 1'b0);  // both halves 0 were dropped: a half 1 alone again
    idle(3);
    if (n_order != 3) fail($sformatf("%0d of 3 order faults reported", n_order));
    if (n_checked != vecs.size() + n_burst + 2) begin
      fail($sformatf("%0d of %0d lines checked", n_checked, vecs.size() + n_burst + 2));
    end
    $display("syndromes: %0d lines checked, %0d order faults seen, %0d errors", n_checked, n_order,
             errors);
    $display("syndromes: THROUGHPUT %0d lines in %0d cycles (halves back to back)", burst_lines,
             burst_cycles);
  endtask
endclass
