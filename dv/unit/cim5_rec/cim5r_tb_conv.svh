// cim5r_tb_conv: the bench's conversion between a DDR5 command of the rules bench (cim5_tb_cmd)
// and the controller's generic row_cmd_t / col_cmd_t, written from the DDR5 page ("Controller
// line address and commands at server-ddr5"), not from the RTL's conversion functions.
// Function: the global bank index {rank, bg[2:0], ba[1:0]} is held across the generic fields
// {rank, bg, ba} (6 bits, rank in the top bit); a rank command names bank 0 of its rank; ACT,
// PREpb, PREab, REFab and MRW are ACT, PRE, PREA, REF and MRS; a column command's line address
// carries the bank in bits 30:25, 0 in bit 24, the row in 23:7 and the column in 6:0.
class cim5r_tb_conv;

  // Generic kind of a DDR5 kind, or CMD_NOP when it has none
  static function cmd_e kind_of(d5_cmd_e k);
    case (k)
      D5_ACT:   return CMD_ACT;
      D5_PREPB: return CMD_PRE;
      D5_PREAB: return CMD_PREA;
      D5_REFAB: return CMD_REF;
      D5_MRW:   return CMD_MRS;
      D5_RD:    return CMD_RD;
      D5_RDA:   return CMD_RDA;
      D5_WR:    return CMD_WR;
      D5_WRA:   return CMD_WRA;
      default:  return CMD_NOP;
    endcase
  endfunction

  static function bit has_form(cim5_tb_cmd c);
    return (c == null) || (kind_of(c.cmd) != CMD_NOP);
  endfunction

  static function int unsigned gb_of(cim5_tb_cmd c);
    return (c.rank % 2) * 32 + c.bg * 4 + c.ba;
  endfunction

  static function row_cmd_t to_row(cim5_tb_cmd c);
    row_cmd_t    r;
    int unsigned gb;
    r = '0;
    if (c == null) return r;
    gb      = gb_of(c);
    r.valid = 1'b1;
    r.cmd   = kind_of(c.cmd);
    r.phase = 2'(c.phase);
    r.rank  = 2'(gb >> 4);
    r.bg    = 2'(gb >> 2);
    r.ba    = 2'(gb);
    r.row   = 18'(c.row);
    // A rank command names bank 0 of its rank
    if ((c.cmd == D5_PREAB) || (c.cmd == D5_REFAB) || (c.cmd == D5_MRW)) begin
      r.rank = 2'((c.rank % 2) * 2);
      r.bg   = '0;
      r.ba   = '0;
    end
    return r;
  endfunction

  static function col_cmd_t to_col(cim5_tb_cmd c, int unsigned qidx);
    col_cmd_t    k;
    logic [31:0] a;
    k = '0;
    if (c == null) return k;
    a       = {1'b0, 6'(gb_of(c)), 1'b0, 17'(c.row), 7'(c.col)};
    k.valid = 1'b1;
    k.cmd   = kind_of(c.cmd);
    k.phase = 2'(c.phase);
    k.qidx  = 6'(qidx);
    k.addr  = line_addr_t'(a);
    return k;
  endfunction

  // The DDR5 command of a generic row command (the recovery's requests)
  static function cim5_tb_cmd from_row(row_cmd_t r);
    cim5_tb_cmd  c;
    int unsigned gb;
    d5_cmd_e     k;
    gb = {r.rank, r.bg, r.ba};
    case (r.cmd)
      CMD_ACT:  k = D5_ACT;
      CMD_PRE:  k = D5_PREPB;
      CMD_PREA: k = D5_PREAB;
      CMD_REF:  k = D5_REFAB;
      CMD_MRS:  k = D5_MRW;
      default:  k = D5_NOP;
    endcase
    c     = new(1'b0, k, gb / 32, (gb % 32) / 4, gb % 4, int'(r.phase));
    c.row = int'(r.row);
    return c;
  endfunction

  // Event text of a replayed row command: kind, global bank index, row
  static function string row_event(row_cmd_t r);
    return $sformatf("%s gb%0d row %05h", r.cmd.name(), {r.rank, r.bg, r.ba}, r.row);
  endfunction

endclass
