// ard_mr3_obs: observer of the refresh mode changes on the DFI for the refresh tests. It records
// every MRS to MR3 per rank (BG0 = 0, BA1:BA0 = 3) with its controller cycle, the refresh mode
// of its A8:A6 (JEDEC DDR4 SDRAM standard, MR3: 000 1x, 001 and 101 2x, 010 and 110 4x, the
// rest taken as 1x, as the command monitor does) and whether its CA parity holds (even parity
// over PAR, ACT_n, BG, BA and A17..A0, the standard's "Command/Address Parity"; a command that
// fails it is not executed), and the cycle of every falling edge of ALERT_n (any phase low
// after a cycle with every phase high). Its cycle count starts with run() and advances on every
// controller clock, as ard_ref_obs does, so the two agree when started in the same time step.
class ard_mr3_obs;

  localparam int unsigned NR = ard_tb_cfg_pkg::TB_NUM_RANKS;

  typedef struct {
    longint      cyc;
    int unsigned fgr;     // refresh mode of A8:A6 (1, 2 or 4)
    bit          par_ok;  // CA parity holds: the device executes it
  } mr3_t;

  ard_dfi_vif_t vif;
  longint       cyc;
  mr3_t         mr3s[NR][$];
  longint       alerts[$];
  local bit     alert_prev;

  function new(ard_dfi_vif_t vif);
    this.vif   = vif;
    alert_prev = 1'b0;
  endfunction

  static function int unsigned fgr_of(bit [2:0] a8_6);
    unique case (a8_6)
      3'b001, 3'b101: return 2;
      3'b010, 3'b110: return 4;
      default:        return 1;
    endcase
  endfunction

  task run();
    cyc = 0;
    forever begin
      bit low;
      @(posedge vif.clk);
      cyc++;
      low = 1'b0;
      for (int p = 0; p < 4; p++) begin
        bit [23:0] ca;
        low |= (vif.dfi_alert_n[p] === 1'b0);
        ca = {
          vif.dfi_parity_in[p], vif.dfi_act_n[p], vif.dfi_bg[p], vif.dfi_bank[p], vif.dfi_address[p]
        };
        // MRS: ACT_n high, RAS_n/CAS_n/WE_n (A16..A14) low; MR3: BG0 low, BA1:BA0 = 3.
        if (vif.dfi_act_n[p] !== 1'b1 || vif.dfi_address[p][16:14] !== 3'b000) continue;
        if (vif.dfi_bg[p][0] !== 1'b0 || vif.dfi_bank[p] !== 2'd3) continue;
        for (int r = 0; r < NR; r++) begin
          mr3_t m;
          if (vif.dfi_cs_n[p][r] !== 1'b0 || vif.dfi_cke[p][r] !== 1'b1) continue;
          m.cyc    = cyc;
          m.fgr    = fgr_of(vif.dfi_address[p][8:6]);
          m.par_ok = ((^ca) == 1'b0);
          mr3s[r].push_back(m);
        end
      end
      if (low && !alert_prev) alerts.push_back(cyc);
      alert_prev = low;
    end
  endtask

endclass
