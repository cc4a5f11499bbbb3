// wrrd5_rd: one read attempt: its request, command cycle and phase, the burst the DFI data model
// returns (the stored burst with the attempt's fault), and the expected decode (the model's
// decoder, dpath5_decode) and output action of the read return path: retry, deliver, or fail
// (SLVERR for a port read, a poisoned merge for an RMW read), as specified for the read return
// path (retry of ADDR, UE, command address-parity and missing-valid lines up to retry_max each,
// POISON at once).
class wrrd5_rd;
  int unsigned id;
  wrrd5_req    req;
  longint      c;
  int unsigned ph;
  longint      a;            // first data phase
  longint      en_a;         // first read data enable phase
  longint      x;            // cycle of the last data phase
  string       fault;
  int          fault_kind;
  bit [639:0]  burst;
  bit          drop;         // one expected valid left low
  int unsigned drop_phase;
  bit          apar;         // the lookup's address parity differs from the command's
  // expectation
  int          cls;
  int          cw_cls[2];
  int          worse;
  int          addr_rx[2];
  int          dev[2];
  bit [75:0]   pos[2];
  bit [511:0]  exp_data;
  bit [127:0]  exp_syn;
  bit          retry;
  bit          fail;
  bit          ok;
  int          rep_cls;
  int unsigned retries;

  function bit [511:0] raw_line();
    bit [511:0] d;
    for (int beat = 0; beat < 16; beat++) begin
      for (int p = 0; p < 32; p++) d[(beat/8)*256+(beat%8)*32+p] = burst[beat*40+p];
    end
    return d;
  endfunction

  function void flip(int h, int b, int p);
    burst[(8*h+b)*40+p] ^= 1'b1;
  endfunction

  function void hit_device(int h, int d);
    bit any;
    any = 1'b0;
    while (!any) begin
      for (int b = 0; b < 8; b++) begin
        for (int k = 0; k < 4; k++) begin
          if ($urandom_range(1)) begin
            flip(h, b, 4 * d + k);
            any = 1'b1;
          end
        end
      end
    end
  endfunction

  // The stored burst with fault kind k; other_burst: a stored line of another address.
  function void apply_fault(int k, bit [639:0] other_burst, dev_mark_t mark);
    int h;
    int d;
    int d2;
    int p;
    bit [7:0] pat;
    fault_kind = k;
    drop = 1'b0;
    apar = 1'b0;
    h = $urandom_range(1);
    case (k)
      0: begin
        p   = $urandom_range(39);
        pat = 8'($urandom_range(255, 1));
        for (int b = 0; b < 8; b++) if (pat[b]) flip(h, b, p);
        fault = $sformatf("pin %0d half %0d", p, h);
      end
      1: begin
        d = $urandom_range(NUM_DEV - 1);
        hit_device(0, d);
        hit_device(1, d);
        fault = $sformatf("device %0d both halves", d);
      end
      2: begin
        d  = $urandom_range(NUM_DEV - 1);
        d2 = (d + $urandom_range(NUM_DEV - 1, 1)) % NUM_DEV;
        hit_device(h, d);
        hit_device(h, d2);
        fault = $sformatf("devices %0d and %0d half %0d", d, d2, h);
      end
      3: begin
        burst = {burst[319:0], burst[639:320]};
        fault = "halves swapped";
      end
      4: begin
        burst[320*h+:320] = other_burst[320*h+:320];
        fault = $sformatf("half %0d of another line", h);
      end
      5: begin
        drop       = 1'b1;
        drop_phase = $urandom_range(BURST_PHASES - 1);
        fault      = $sformatf("valid dropped on data phase %0d", drop_phase);
      end
      6: begin
        apar  = 1'b1;
        fault = "command address parity";
      end
      default: begin
        d = mark.valid[0] ? int'(mark.dev[0]) : $urandom_range(NUM_DEV - 1);
        hit_device(0, d);
        hit_device(1, d);
        p = (4 * d + 4 + $urandom_range(35)) % 40;
        flip(h, $urandom_range(7), p);
        fault = $sformatf("device %0d both halves, pin %0d half %0d", d, p, h);
      end
    endcase
  endfunction

  function void make_expected(wrrd5_round rnd);
    bit poison;
    bit bad;
    if (drop) begin
      cls      = ERR_NONE;
      cw_cls   = '{ERR_NONE, ERR_NONE};
      worse    = 0;
      exp_data = raw_line();
      exp_syn  = '0;
      pos      = '{76'(0), 76'(0)};
      addr_rx  = '{fold0(req.addr), fold0(req.addr)};
      dev      = '{-1, -1};
    end else begin
      cls = dpath5_decode(
          burst,
          fold0(
              req.addr
          ),
          int'(rnd.fold_en),
          int'(rnd.mark.valid),
          int'(rnd.mark.dev[0]),
          int'(rnd.mark.dev[1]),
          exp_data,
          exp_syn,
          cw_cls[0],
          cw_cls[1],
          worse,
          addr_rx[0],
          addr_rx[1],
          dev[0],
          dev[1],
          pos[0],
          pos[1]
      );
    end
    poison  = !drop && (cls == ERR_POISON);
    bad     = !drop && !poison && (apar || (cls == ERR_ADDR) || (cls == ERR_UE));
    ok      = !drop && !poison && !bad;
    retry   = drop ? (req.verr_cnt < rnd.retry_max) : (bad && (req.ecc_cnt < rnd.retry_max));
    fail    = !ok && !retry;
    rep_cls = (drop || (apar && (cls == ERR_NONE || cls == ERR_CE))) ? ERR_UE : cls;
    retries = req.ecc_cnt + req.verr_cnt;
  endfunction
endclass
