// wrrd5_wr: one line written through the write buffer: its row, line address, new data and
// byte mask (a partial line is completed by an RMW read of the stored line), its faults
// (a byte-parity fault, the diagnostic address injection into one codeword), the merged line
// and its poison, and the burst expected on the DFI (the model's encoder, dpath5_encode).
class wrrd5_wr;
  int unsigned id;
  bit [4:0]    row;
  line_addr_t  addr;
  bit [511:0]  data;        // new bytes (under mask)
  bit [63:0]   mask;
  bit          partial;
  bit          par_fault;   // one byte-parity bit of the operation flipped
  bit          inj;         // the address injection fires on this write
  bit [511:0]  line;        // the line the WR writes (merged for a partial write)
  bit          poison;      // written poisoned (parity fault, or the RMW old line failed)
  // progress
  bit          op_sent;
  bit          op_done;
  bit          rmw_sent;    // the RMW merge took the old line
  bit          whole;       // eligible for its WR
  bit          wr_sent;
  bit          burst_done;
  longint      done_cyc;
  int unsigned fwd_pending;
  longint      a;           // first data phase of the burst
  bit [639:0]  exp_burst;

  function bit [63:0] op_par();
    bit [63:0] p;
    p = byte_par(data);
    if (par_fault) p[id%64] = !p[id%64];
    return p;
  endfunction

  // The RMW merge: new bytes under the mask, the old line's bytes elsewhere.
  function void merge(bit [511:0] old, bit old_fail);
    for (int k = 0; k < 64; k++) line[8*k+:8] = mask[k] ? data[8*k+:8] : old[8*k+:8];
    poison = old_fail;
  endfunction

  function void make_expected(wrrd5_round rnd);
    bit [31:0] a0;
    bit [31:0] a1;
    bit [31:0] m;
    a0 = fold0(addr);
    a1 = a0;
    m  = 32'(rnd.inj_pattern) << (8 * rnd.inj_byte);
    if (inj) begin
      if (rnd.inj_half) a1 ^= m;
      else a0 ^= m;
    end
    dpath5_encode(line, a0, a1, int'(poison), int'(rnd.fold_en), exp_burst);
  endfunction
endclass
