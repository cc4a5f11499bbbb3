// dpath5_wr: one write: its write-buffer line (index, data, stored address, poison, parity),
// the command's line address, its faults and the burst expected on the DFI (from the model's
// encoder, dpath5_encode).
class dpath5_wr;
  int unsigned     id;
  bit [4:0]        idx;
  ddr5_line_addr_t addr;        // the command's line
  ddr5_line_addr_t buf_addr;    // the write buffer's stored address
  bit [511:0]      data;
  bit              poison;      // stored poisoned
  bit              par_fault;   // one byte-parity bit flipped in the write buffer
  bit              apar_fault;  // one address-parity bit flipped
  bit              mismatch;    // stored address of another column
  bit              wrong_subch; // stored address of the other subchannel: not written
  bit              inj;         // the diagnostic injection fires on this write
  longint          c;           // command cycle
  int unsigned     ph;          // command phase
  longint          a;           // first data phase (absolute phase count)
  bit [639:0]      exp_burst;
  bit [639:0]      got_burst;

  function bit exp_par_err();
    return par_fault || apar_fault || mismatch;
  endfunction

  function bit exp_poison();
    return poison || exp_par_err();
  endfunction

  // The expected burst under the round's folding and injection settings.
  function void make_expected(dpath5_round rnd);
    bit [31:0] a0;
    bit [31:0] a1;
    bit [31:0] mask;
    a0   = mismatch ? buf_addr : addr;
    a1   = a0;
    mask = 32'(rnd.inj_pattern) << (8 * (rnd.inj_pin % 4));
    if (inj && rnd.inj_kind == INJ_ADDR) begin
      if (rnd.inj_half) a1 ^= mask;
      else a0 ^= mask;
    end
    dpath5_encode(data, a0, a1, int'(exp_poison()), int'(rnd.fold_en), exp_burst);
    if (inj && (rnd.inj_kind == INJ_PIN || rnd.inj_kind == INJ_DEVICE)) begin
      for (int b = 0; b < 8; b++) begin
        if (!rnd.inj_pattern[b]) continue;
        for (int p = 0; p < 40; p++) begin
          if ((rnd.inj_kind == INJ_PIN && p == int'(rnd.inj_pin)) ||
              (rnd.inj_kind == INJ_DEVICE && p / 4 == int'(rnd.inj_dev))) begin
            exp_burst[(8*rnd.inj_half+b)*40+p] ^= 1'b1;
          end
        end
      end
    end
  endfunction
endclass
