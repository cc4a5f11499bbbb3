// wrrd5_sb: scoreboard of the read return path. Every decoder report is for the oldest read
// attempt not yet reported (DRAM return order); its class (the worse codeword's, UE for a
// missing valid or a command address-parity fault on a clean or corrected line), kind, port,
// slot, entry, retry count, last flag, expected and received address, syndromes, located
// positions, their number and the device of a CE (of the worse codeword), and the decoded
// line are compared with the model's decode; so are the retry or retire of the entry, the
// credit return, the CE, UE and ADDR events, and in the same cycle the reorder-buffer write of
// a finished port read (corrected data, SLVERR when it failed) or the RMW old line to the
// write path. Reorder-buffer writes in other cycles are forwarded lines, in request order,
// with the write buffer's line. A clean line whose predecessor has left by its last data cycle
// must leave in the cycle after that cycle (a clean line adds no cycle).
class wrrd5_sb;
  vif_t        vif;
  wrrd5_rd     att_q[$];
  wrrd5_wr     fwd_wr_q[$];
  bit [1:0]    fwd_port_q[$];
  bit [5:0]    fwd_slot_q[$];
  int unsigned errors;
  int unsigned n_reports;
  int unsigned n_fwd;
  int unsigned n_by_class[5];
  int unsigned n_retry;
  int unsigned n_fail;
  int unsigned n_split;
  int unsigned n_bypass;
  int unsigned n_rob;
  int unsigned n_rmw;
  longint      last_out;

  function new(vif_t v);
    vif = v;
    errors = 0;
    n_reports = 0;
    n_fwd = 0;
    n_retry = 0;
    n_fail = 0;
    n_split = 0;
    n_bypass = 0;
    n_rob = 0;
    n_rmw = 0;
    last_out = -100;
    foreach (n_by_class[i]) n_by_class[i] = 0;
  endfunction

  function void fail(string s);
    if (errors < 30) $display("ERROR: read return: %s", s);
    errors++;
  endfunction

  function void expect_attempt(wrrd5_rd r);
    att_q.push_back(r);
  endfunction

  function void expect_fwd(wrrd5_wr w, bit [1:0] port, bit [5:0] slot);
    fwd_wr_q.push_back(w);
    fwd_port_q.push_back(port);
    fwd_slot_q.push_back(slot);
  endfunction

  function bit idle();
    return (att_q.size() == 0) && (fwd_wr_q.size() == 0);
  endfunction

  function string check_report(wrrd5_rd r, longint cyc);
    dec_report_t rep;
    wrrd5_req    q;
    string       what;
    int          w;
    q    = r.req;
    rep  = vif.dec_report;
    w    = r.worse;
    what = "";
    if (rep.cls !== err_class_e'(r.rep_cls)) begin
      what = {what, $sformatf(" class %0d (expected %0d)", rep.cls, r.rep_cls)};
    end
    if (rep.kind !== q.kind || rep.qidx !== 6'(q.qidx) || rep.port !== q.port ||
        rep.slot !== q.slot) begin
      what = {what, $sformatf(" tag %0d/%0d/%0d/%0d", rep.kind, rep.qidx, rep.port, rep.slot)};
    end
    if (rep.retry !== RETRY_W'(r.retries) || rep.last !== !r.retry) begin
      what = {
        what,
        $sformatf(" retry %0d last %b (expected %0d %b)", rep.retry, rep.last, r.retries, !r.retry)
      };
    end
    if (rep.addr !== q.addr) what = {what, $sformatf(" addr %h", rep.addr)};
    if (rep.addr_rx !== d5_ctrl_addr(ddr5_line_addr_t'(r.addr_rx[w]))) begin
      what = {
        what,
        $sformatf(
            " addr_rx %h (expected %h)", rep.addr_rx, d5_ctrl_addr(ddr5_line_addr_t'(r.addr_rx[w]))
        )
      };
    end
    if (rep.syndrome !== r.exp_syn[64*w+:64]) what = {what, " syndrome"};
    if (rep.err_pos !== r.pos[w] || rep.err_num !== 4'($countones(r.pos[w]))) begin
      what = {what, $sformatf(" err_pos %h/%0d (expected %h)", rep.err_pos, rep.err_num, r.pos[w])};
    end
    if (r.cw_cls[w] == ERR_CE && r.dev[w] >= 0 && rep.err_dev !== DEV_IDX_W'(r.dev[w])) begin
      what = {what, $sformatf(" err_dev %0d (expected %0d)", rep.err_dev, r.dev[w])};
    end
    if (vif.dec_data !== r.exp_data) what = {what, " data"};
    if (vif.rq_retry_valid !== r.retry || vif.rq_retire_valid !== !r.retry ||
        (r.retry && vif.rq_retry_idx !== q.qidx) ||
        (!r.retry && vif.rq_retire_idx !== q.qidx)) begin
      what = {what, $sformatf(" retry/retire %b/%b", vif.rq_retry_valid, vif.rq_retire_valid)};
    end
    if (vif.rd_credit_return !== 1'b1) what = {what, " no credit return"};
    if (vif.ecc_ce !== (r.ok && r.cls == ERR_CE) || vif.ecc_addr !== (!r.drop && r.cls == ERR_ADDR)
        || vif.ecc_ue !== (r.fail && !r.drop)) begin
      what = {what, $sformatf(" events ce/addr/ue %b%b%b", vif.ecc_ce, vif.ecc_addr, vif.ecc_ue)};
    end
    if (q.kind == RD_KIND_PORT && !r.retry) begin
      n_rob++;
      if (vif.rob_wr_valid !== (4'b1 << q.port) || vif.rob_wr_slot !== q.slot ||
          vif.rob_wr_data !== r.exp_data || vif.rob_wr_err !== r.fail) begin
        what = {
          what,
          $sformatf(
              " reorder write %b slot %0d err %b (expected err %b)",
              vif.rob_wr_valid,
              vif.rob_wr_slot,
              vif.rob_wr_err,
              r.fail
          )
        };
      end
    end
    if (q.kind == RD_KIND_RMW && !r.retry) begin
      n_rmw++;
      if (vif.rmw_valid !== 1'b1 || vif.rmw_ready !== 1'b1 || vif.rmw_idx !== q.wr.row ||
          vif.rmw_data !== r.exp_data || vif.rmw_ue !== r.fail) begin
        what = {
          what,
          $sformatf(
              " RMW line %b/%b row %0d ue %b", vif.rmw_valid, vif.rmw_ready, vif.rmw_idx, vif.rmw_ue
          )
        };
      end
    end else if (vif.rmw_valid === 1'b1) begin
      what = {what, " RMW line without a finished RMW read"};
    end
    if (r.rep_cls == ERR_NONE && r.ok && q.kind != RD_KIND_RMW && last_out <= r.x) begin
      n_bypass++;
      if (cyc != r.x + 1) begin
        what = {what, $sformatf(" clean line out in cycle %0d, last data in %0d", cyc, r.x)};
      end
    end
    return what;
  endfunction

  function void check_fwd(longint cyc);
    wrrd5_wr w;
    bit [1:0] port;
    bit [5:0] slot;
    if (fwd_wr_q.size() == 0) begin
      fail($sformatf("cycle %0d: reorder write %b with no line due", cyc, vif.rob_wr_valid));
      return;
    end
    w    = fwd_wr_q.pop_front();
    port = fwd_port_q.pop_front();
    slot = fwd_slot_q.pop_front();
    n_fwd++;
    if (vif.rob_wr_valid !== (4'b1 << port) || vif.rob_wr_slot !== slot ||
        vif.rob_wr_data !== w.line || vif.rob_wr_err !== 1'b0) begin
      fail($sformatf(
           "cycle %0d: forwarded line of write %0d: reorder write %b slot %0d err %b%s",
           cyc,
           w.id,
           vif.rob_wr_valid,
           vif.rob_wr_slot,
           vif.rob_wr_err,
           (vif.rob_wr_data !== w.line) ? " data differs" : ""
           ));
    end
  endfunction

  // Returns the attempt reported in this cycle, or null.
  function wrrd5_rd sample (longint cyc);
    wrrd5_rd r;
    r = null;
    if (vif.dec_report.valid !== 1'b0 && vif.dec_report.valid !== 1'b1) fail("report unknown");
    if (vif.dec_report.valid === 1'b1) begin
      string what;
      if (att_q.size() == 0) begin
        fail($sformatf("cycle %0d: a report with no read outstanding", cyc));
        return null;
      end
      r = att_q.pop_front();
      what = check_report(r, cyc);
      if (what != "") begin
        fail($sformatf(
             "read %0d (entry %0d, %s, %h, %s, cycle %0d):%s",
             r.id,
             r.req.qidx,
             r.req.kind.name(),
             r.req.addr,
             r.fault,
             cyc,
             what
             ));
      end
      n_reports++;
      if (r.retry) n_retry++;
      if (r.fail) n_fail++;
      if (r.cw_cls[0] != r.cw_cls[1]) n_split++;
      if (r.rep_cls >= 0 && r.rep_cls < 5) n_by_class[r.rep_cls]++;
      last_out = cyc;
      if (r.req.kind != RD_KIND_PORT || r.retry) begin
        if (vif.rob_wr_valid !== 4'b0000) check_fwd(cyc);
      end
    end else begin
      if (vif.rq_retry_valid !== 1'b0 || vif.rq_retire_valid !== 1'b0 ||
          vif.rd_credit_return !== 1'b0 || vif.ecc_ce !== 1'b0 || vif.ecc_ue !== 1'b0 ||
          vif.ecc_addr !== 1'b0) begin
        fail($sformatf("cycle %0d: entry update, credit or event without a report", cyc));
      end
      if (vif.rmw_valid === 1'b1 && vif.rmw_ready === 1'b1) begin
        fail($sformatf("cycle %0d: RMW line taken without a report", cyc));
      end
      if (vif.rob_wr_valid !== 4'b0000) check_fwd(cyc);
    end
    return r;
  endfunction
endclass
