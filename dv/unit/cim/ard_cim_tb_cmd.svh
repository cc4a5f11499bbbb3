// ard_cim_tb_cmd: one command of the monitor's unit testbench, as the scheduler would send it
// in the row or column slot of one controller cycle, with what the generator planted in it.
// Function: the fields of row_cmd_t / col_cmd_t in plain form, conversion to those structs,
// and the nCK of the command (4 x cycle + phase).
class ard_cim_tb_cmd;

  bit          col_slot;      // 1: column slot (col_cmd_t), 0: row slot (row_cmd_t)
  cmd_e        cmd;
  int unsigned phase;
  int unsigned rank;
  int unsigned bg;
  int unsigned ba;
  int unsigned row;           // ACT row, MRS op code, row of a column command's line
  int unsigned col;           // column C9..C3 of a column command
  int unsigned qidx;
  longint      cyc;
  // Planted violation (0: none intended) and the shortfall in nCK of a timing rule
  int unsigned plant_rule;
  int unsigned plant_short;
  bit          dep;           // column command that depends on a planted (blocked) ACT

  function new(bit col_slot, cmd_e cmd, int unsigned rank, int unsigned bg, int unsigned ba,
               int unsigned row, int unsigned col = 0);
    this.col_slot = col_slot;
    this.cmd      = cmd;
    this.rank     = rank;
    this.bg       = bg;
    this.ba       = ba;
    this.row      = row;
    this.col      = col;
    this.qidx     = 0;
    this.phase    = 0;
    this.plant_rule  = 0;
    this.plant_short = 0;
    this.dep         = 1'b0;
  endfunction

  function ard_cim_tb_cmd copy();
    ard_cim_tb_cmd c = new(col_slot, cmd, rank, bg, ba, row, col);
    c.phase       = phase;
    c.qidx        = qidx;
    c.cyc         = cyc;
    c.plant_rule  = plant_rule;
    c.plant_short = plant_short;
    c.dep         = dep;
    return c;
  endfunction

  function longint nck();
    return cyc * 4 + longint'(phase);
  endfunction

  function int unsigned bank();
    return bg * 4 + ba;
  endfunction

  function row_cmd_t to_row();
    row_cmd_t r;
    r       = '0;
    r.valid = 1'b1;
    r.cmd   = cmd;
    r.phase = PHASE_W'(phase);
    r.rank  = RANK_W'(rank);
    r.bg    = BG_W'(bg);
    r.ba    = BA_W'(ba);
    r.row   = ROW_W'(row);
    return r;
  endfunction

  function col_cmd_t to_col();
    col_cmd_t c;
    c          = '0;
    c.valid    = 1'b1;
    c.cmd      = cmd;
    c.phase    = PHASE_W'(phase);
    c.qidx     = 6'(qidx);
    c.addr.rank = RANK_W'(rank);
    c.addr.bg  = BG_W'(bg);
    c.addr.ba  = BA_W'(ba);
    c.addr.row = ROW_W'(row);
    c.addr.col = COL_W'(col);
    return c;
  endfunction

  function string sprint();
    return $sformatf(
        "%s %s r%0d bg%0d ba%0d row %0h col %0h at cycle %0d phase %0d (nCK %0d)",
        col_slot ? "col" : "row",
        cmd.name(),
        rank,
        bg,
        ba,
        row,
        col,
        cyc,
        phase,
        nck()
    );
  endfunction

endclass
