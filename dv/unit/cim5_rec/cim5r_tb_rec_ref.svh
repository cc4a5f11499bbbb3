// cim5r_tb_rec_ref: reference of the monitor's command history and recovery replay, written from
// the monitor's page (doc/units/cim.rst, "Recovery", "Alert window") and the architecture page
// (section 6, "Recovery"), not from the RTL.
// Function: keeps the last 16 commands that a replay may need (WR and WRA of the column slot with
// their write-queue entry, REF and MRS of the row slot), in the order of their phases, with the
// cycle and whether the monitor kept them off the bus; notes the newest entry lost (overwritten,
// or issued while the history is frozen for a replay); and gives for a recovery the expected
// replay, in the original order: every blocked entry and, for an alert, every entry of the alert
// window [alert seen - window, replay] (window by the pulse class), a write as the re-pend of
// its entry and a REF or MRS as its re-issue; whether the window is a replay gap; and the ranks
// whose REF count the recovery leaves uncertain (a REF of the replay that reached the bus, or
// every rank when an entry of the window or a blocked entry was lost).
class cim5r_tb_rec_ref;

  typedef struct {
    bit       col;
    int       qidx;
    row_cmd_t row;
    longint   cyc;
    bit       blocked;
  } ent_t;

  localparam int unsigned DEPTH = 16;

  ent_t        hist[$];
  bit          lost_valid;
  longint      lost_cyc;
  bit          lost_blocked;
  int unsigned par_win;
  int unsigned crc_win;
  int unsigned retire_dly;
  int unsigned gb_rank_lsb;   // lowest bit of the rank in the global bank index
  bit [3:0]    exp_unsure;    // ranks of the last expect_replay whose REF count is uncertain

  function new();
    par_win    = 12;
    crc_win    = 16;
    retire_dly = 16;
    gb_rank_lsb = 5;
    reset();
  endfunction

  function void reset();
    hist.delete();
    lost_valid   = 1'b0;
    lost_cyc     = 0;
    lost_blocked = 1'b0;
  endfunction

  function void lose(longint cyc, bit blocked);
    lost_valid   = 1'b1;
    lost_cyc     = cyc;
    lost_blocked = lost_blocked || blocked;
  endfunction

  function void push(ent_t e, bit frozen);
    if (frozen) begin
      lose(e.cyc, e.blocked);
      return;
    end
    hist.push_back(e);
    if (hist.size() > DEPTH) begin
      ent_t o = hist.pop_front();
      lose(o.cyc, o.blocked);
    end
  endfunction

  // One cycle's commands as the scheduler sent them (after any injection), whether each left
  // the monitor, and whether the history is frozen (a replay's re-issue).
  function void record(row_cmd_t r, bit r_bus, col_cmd_t c, bit c_bus, longint cyc, bit frozen);
    bit   rr;
    bit   cr;
    ent_t er;
    ent_t ec;
    rr         = r.valid && ((r.cmd == CMD_REF) || (r.cmd == CMD_MRS));
    cr         = c.valid && ((c.cmd == CMD_WR) || (c.cmd == CMD_WRA));
    er.col     = 1'b0;
    er.qidx    = 0;
    er.row     = r;
    er.cyc     = cyc;
    er.blocked = !r_bus;
    ec.col     = 1'b1;
    ec.qidx    = int'(c.qidx);
    ec.row     = '0;
    ec.cyc     = cyc;
    ec.blocked = !c_bus;
    if (rr && cr && (c.phase < r.phase)) begin
      push(ec, frozen);
      push(er, frozen);
    end else begin
      if (rr) push(er, frozen);
      if (cr) push(ec, frozen);
    end
  endfunction

  // Expected replay of a recovery (alert: its class and the cycle the alert was seen) and
  // whether a gap is reported. Called once the recovery's PREAs have been requested (the
  // history holds every command sent before).
  function void expect_replay(bit alert, bit cls_par, longint t_seen, ref string ev[$],
                              output bit gap);
    int unsigned win;
    longint      start;
    win   = cls_par ? par_win : crc_win;
    start = t_seen - longint'(win);
    ev.delete();
    exp_unsure = '0;
    foreach (hist[i]) begin
      if (hist[i].blocked || (alert && (hist[i].cyc >= start))) begin
        if (hist[i].col) ev.push_back($sformatf("REPEND q%0d", hist[i].qidx));
        else ev.push_back(cim5r_tb_conv::row_event(hist[i].row));
        if (!hist[i].col && !hist[i].blocked && (hist[i].row.cmd == CMD_REF)) begin
          int unsigned gb;
          gb = int'({hist[i].row.rank, hist[i].row.bg, hist[i].row.ba});
          exp_unsure[gb>>gb_rank_lsb] = 1'b1;
        end
      end
    end
    if (lost_blocked || (alert && lost_valid && (lost_cyc >= start))) exp_unsure = '1;
    gap = lost_blocked || (alert && lost_valid && (lost_cyc >= start)) ||
        (alert && (win > retire_dly));
    lost_blocked = 1'b0;  // taken by the replay
  endfunction

  // End of a recovery: the history is emptied.
  function void done();
    hist.delete();
  endfunction

endclass
