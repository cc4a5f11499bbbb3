// ard_ecc_dec_fo: error values (Forney) and classification of one decoded line.
// Function: combinational, from the registered Chien stage. Values X^-1 Omega(X^-1) /
// Lambda_odd(X^-1) (inverse by a 256-entry table, one general multiply) are computed only where
// a correction can be delivered or an address reconstructed: the positions of the located
// device and of each marked device (selected by device index) and the four address positions,
// 16 dividers at x4 and 20 at x8. Whether a located value is zero needs no division: at a
// simple root Lambda_odd is nonzero, so the value is zero exactly when X^-1 Omega(X^-1) is. Classification of the specification's correction policy:
//   UE:     degree beyond the capacity, roots at positions 0..CODE_N-1 fewer than the degree,
//           or a zero value at a located position outside the erasures;
//   POISON: the located errors are exactly the four address positions, all values 0xFF, and no
//           other correction is nonzero;
//   ADDR:   any located error at an address position;
//   CE:     the located errors lie within one device (an erasure-only correction included;
//           without marks at least one error must be located);
//   UE:     otherwise (errors in two or more devices).
// About 25 levels: table 8, multiply 7, zero test 3, class select 5; the root count (76-bit
// population count against the degree) runs beside the values.
// Latency: none (the caller registers the result). No handshake.
module ard_ecc_dec_fo
  import ard_pkg::*;
  import ard_ecc_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  // Chien stage
  input  logic [CFG.CODE_N-1:0]                i_root,
  input  logic [CFG.CODE_N-1:0][SYM_W-1:0]     i_lam_odd,
  input  logic [CFG.CODE_N-1:0][SYM_W-1:0]     i_xom,
  input  logic [3:0]                           i_deg,
  input  logic                                 i_deg_ok,
  input  logic [DEV_IDX_W-1:0]                 i_loc_dev,     // device of the located roots
  // Marks applied to this line
  input  logic [MAX_MARKS-1:0]                 i_mark_used,
  input  logic [MAX_MARKS-1:0][DEV_IDX_W-1:0]  i_mark_dev,
  // Result
  output err_class_e                           o_class,
  output logic [CFG.LINE_W-1:0]                o_corr,        // XOR onto the data (CE only)
  output logic [LINE_ADDR_W-1:0]               o_addr_delta,  // XOR onto the address (ADDR, POISON)
  output logic [MAX_CODE_LEN-1:0]              o_err_pos,
  output logic [3:0]                           o_err_num,
  output logic [DEV_IDX_W-1:0]                 o_err_dev
);
  localparam int unsigned N = CFG.CODE_N;
  localparam int unsigned NUM_DQ = CFG.NUM_DQ;
  localparam int unsigned NUM_DEV = CFG.NUM_DEV;
  localparam int unsigned ADDR_POS0 = NUM_CHECK_SYM + NUM_DQ;
  localparam inv_table_t INV = gf_inv_table();
  localparam int unsigned DEV_W = CFG.DEV_W;
  localparam int unsigned NUM_SLOTS = (DEV_W == 4) ? 3 : 2;  // located device, marks

  typedef logic [N-1:0] pos_mask_t;
  typedef logic [DEV_IDX_W-1:0] dev_idx_t;
  typedef dev_idx_t [N-1:0] pos_dev_t;
  typedef pos_mask_t [NUM_DEV-1:0] dev_masks_t;

  function automatic pos_dev_t pos_devs();
    pos_dev_t t;
    for (int unsigned p = 0; p < N; p++) begin
      t[p] = DEV_IDX_W'(dev_of_pos(NUM_DQ, CFG.DEV_W, p));
    end
    return t;
  endfunction

  function automatic dev_masks_t dev_masks();
    dev_masks_t m;
    m = '0;
    for (int unsigned p = 0; p < N; p++) begin
      if (dev_of_pos(NUM_DQ, CFG.DEV_W, p) < NUM_DEV) begin
        m[dev_of_pos(NUM_DQ, CFG.DEV_W, p)][p] = 1'b1;
      end
    end
    return m;
  endfunction

  // Position of symbol w of device d.
  typedef logic [CODE_POS_W-1:0] pos_idx_t;
  typedef pos_idx_t [NUM_DEV-1:0][DEV_W-1:0] dev_pos_t;
  function automatic dev_pos_t dev_positions();
    dev_pos_t t;
    for (int unsigned d = 0; d < NUM_DEV; d++) begin
      for (int unsigned w = 0; w < DEV_W; w++) begin
        t[d][w] = CODE_POS_W'(pos_of_pin(NUM_DQ, d * DEV_W + w));
      end
    end
    return t;
  endfunction

  localparam pos_dev_t POS_DEV = pos_devs();
  localparam dev_pos_t DEV_POS = dev_positions();
  localparam dev_masks_t DEV_MASK = dev_masks();
  localparam pos_mask_t ADDR_MASK = pos_mask_t'({NUM_ADDR_SYM{1'b1}}) << ADDR_POS0;

  // ---------------------------------------------------------------------------------------------
  // Values and position sets
  // ---------------------------------------------------------------------------------------------
  pos_mask_t               eras;       // erasure positions (marked devices)
  pos_mask_t               eras0;      // positions of mark 0
  pos_mask_t               val_nz;     // nonzero value where located
  pos_mask_t               located;    // E: roots outside the erasures
  pos_mask_t               corr_mask;  // roots with a nonzero value
  logic [NUM_SLOTS-1:0][DEV_IDX_W-1:0]        slot_dev;
  logic [NUM_SLOTS-1:0]                       slot_on;
  logic [NUM_SLOTS-1:0][DEV_W-1:0][SYM_W-1:0] slot_val;
  logic [NUM_ADDR_SYM-1:0][SYM_W-1:0]         addr_val;

  always_comb begin
    for (int p = 0; p < N; p++) begin
      eras0[p]  = i_mark_used[0] && (POS_DEV[p] == i_mark_dev[0]);
      eras[p]   = eras0[p] || (i_mark_used[1] && (POS_DEV[p] == i_mark_dev[1]));
      val_nz[p] = i_xom[p] != '0;
    end
    located   = i_root & ~eras;
    corr_mask = i_root & val_nz;
  end

  // Values of the device slots (device select, table, multiply) and of the address positions.
  always_comb begin
    sym_t num;
    sym_t den;
    slot_dev[0] = i_loc_dev;
    slot_on[0]  = 1'b1;
    for (int k = 1; k < NUM_SLOTS; k++) begin
      slot_dev[k] = i_mark_dev[k-1];
      slot_on[k]  = i_mark_used[k-1];
    end
    for (int k = 0; k < NUM_SLOTS; k++) begin
      for (int w = 0; w < DEV_W; w++) begin
        num = '0;
        den = '0;
        for (int d = 0; d < NUM_DEV; d++) begin
          if (int'(slot_dev[k]) == d) begin
            num = i_xom[DEV_POS[d][w]];
            den = i_lam_odd[DEV_POS[d][w]];
          end
        end
        slot_val[k][w] = gf_mul(num, INV[den]);
      end
    end
    for (int a = 0; a < NUM_ADDR_SYM; a++) begin
      addr_val[a] = gf_mul(i_xom[ADDR_POS0+a], INV[i_lam_odd[ADDR_POS0+a]]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------------------------
  logic [NUM_DEV-1:0] dev_has;
  logic               addr_has;
  logic               fail;
  logic               poison;
  logic               one_dev;
  logic               addr_ff;

  always_comb begin
    for (int d = 0; d < NUM_DEV; d++) begin
      dev_has[d] = (located & DEV_MASK[d]) != '0;
    end
    addr_has = (located & ADDR_MASK) != '0;
    fail     = !i_deg_ok || ($countones(i_root) != int'(i_deg)) || ((located & ~val_nz) != '0);
    addr_ff  = 1'b1;
    for (int a = 0; a < NUM_ADDR_SYM; a++) begin
      addr_ff &= addr_val[a] == 8'hff;
    end
    poison  = (located == ADDR_MASK) && addr_ff && ((corr_mask & ~ADDR_MASK) == '0);
    one_dev = ((dev_has & (dev_has - 1'b1)) == '0) && ((located != '0) || (i_mark_used != '0));
  end

  always_comb begin
    if (fail) begin
      o_class = ERR_UE;
    end else if (poison) begin
      o_class = ERR_POISON;
    end else if (addr_has) begin
      o_class = ERR_ADDR;
    end else if (one_dev) begin
      o_class = ERR_CE;
    end else begin
      o_class = ERR_UE;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Corrections and report fields
  // ---------------------------------------------------------------------------------------------
  // Data corrections: the value of the slot whose device holds the position (located device
  // first, then the marks), at the roots, for CE only.
  logic [NUM_DQ-1:0][SYM_W-1:0] dq_val;

  always_comb begin
    int unsigned p;
    for (int dq = 0; dq < NUM_DQ; dq++) begin
      p          = pos_data(dq);
      dq_val[dq] = '0;
      for (int k = NUM_SLOTS - 1; k >= 0; k--) begin
        if (slot_on[k] && (POS_DEV[p] == slot_dev[k])) begin
          dq_val[dq] = slot_val[k][dq%DEV_W];
        end
      end
    end
  end

  always_comb begin
    for (int beat = 0; beat < BURST_BEATS; beat++) begin
      for (int dq = 0; dq < NUM_DQ; dq++) begin
        o_corr[beat*NUM_DQ+dq] = (o_class == ERR_CE) && i_root[pos_data(dq)] && dq_val[dq][beat];
      end
    end
    for (int a = 0; a < NUM_ADDR_SYM; a++) begin
      o_addr_delta[a*SYM_W+:SYM_W] = ((o_class == ERR_ADDR) || (o_class == ERR_POISON))
          && i_root[ADDR_POS0+a] ? addr_val[a] : '0;
    end
    o_err_pos = '0;
    if (o_class != ERR_UE) begin
      o_err_pos[N-1:0] = corr_mask;
    end
    o_err_num = 4'($countones(o_err_pos));
  end

  // Device of the located errors; an erasure-only correction names the marked device whose
  // symbols changed (mark 0 first).
  always_comb begin
    o_err_dev = '0;
    if (o_class == ERR_CE) begin
      if (located != '0) begin
        o_err_dev = i_loc_dev;
      end else if (i_mark_used[0] && (((corr_mask & eras0) != '0) || !i_mark_used[1])) begin
        o_err_dev = i_mark_dev[0];
      end else begin
        o_err_dev = i_mark_dev[1];
      end
    end
  end

endmodule
