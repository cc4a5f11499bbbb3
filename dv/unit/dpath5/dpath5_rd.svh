// dpath5_rd: one read: its tag, the burst the DFI data model returns (with its fault), the
// valid faults, and the expected decoded line (from the model's decoder, dpath5_decode).
class dpath5_rd;
  int unsigned     id;
  bit [4:0]        rq_idx;
  rd_kind_e        kind;
  ddr5_line_addr_t addr;
  longint          c;
  int unsigned     ph;
  longint          a;           // first data phase
  longint          x;           // cycle of the last data phase
  string           fault;
  bit [639:0]      burst;
  bit              drop;        // one expected valid left low
  int unsigned     drop_phase;
  bit              extra;       // a valid on the phase before the burst
  bit              order_inj;   // the capture's injection keeps half 0 from the syndromes
  // expectation
  bit              exp_verr;
  int              cls;
  int              cw_cls[2];
  int              worse;
  int              addr_rx[2];
  int              dev[2];
  bit [75:0]       pos[2];
  bit [511:0]      exp_data;
  bit [127:0]      exp_syn;
  bit              full_check;  // the decoder's report fields are compared too

  // The received line without any decoding (beat-major, half 0 low).
  function bit [511:0] raw_line();
    bit [511:0] d;
    for (int beat = 0; beat < 16; beat++) begin
      for (int p = 0; p < 32; p++) d[(beat/8)*256+(beat%8)*32+p] = burst[beat*40+p];
    end
    return d;
  endfunction

  function void make_expected(dpath5_round rnd);
    exp_verr = drop || order_inj;
    full_check = 1'b0;
    if (exp_verr || !rnd.ecc_en) begin
      cls      = ERR_NONE;
      cw_cls   = '{ERR_NONE, ERR_NONE};
      worse    = 0;
      exp_data = raw_line();
      exp_syn  = '0;
    end else begin
      cls = dpath5_decode(burst, addr, int'(rnd.fold_en), int'(rnd.mark.valid),
                          int'(rnd.mark.dev[0]), int'(rnd.mark.dev[1]), exp_data, exp_syn,
                          cw_cls[0], cw_cls[1], worse, addr_rx[0], addr_rx[1], dev[0], dev[1],
                          pos[0], pos[1]);
      full_check = 1'b1;
    end
  endfunction
endclass
