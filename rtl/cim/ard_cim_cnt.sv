// ard_cim_cnt: one timing counter of the command integrity monitor, with a tag naming the rule
// of the load that set it.
// Function: holds V, the nCK from the start of the current cycle until its constraint is met
// (see ard_cim_pkg). Each cycle V drops by 4 nCK (the four phases of the cycle) to no less
// than 0; a load (delay plus phase of the command, from the start of this cycle) raises it to
// at least the load minus 4. Two load ports (the row and the column command of one cycle);
// the larger load sets the tag, and the tag of a counter that is not raised stays.
// Latency: a load in cycle c is visible in o_val from cycle c+1.
// Handshakes: none.
module ard_cim_cnt
  import ard_pkg::*;
  import ard_cim_pkg::*;
#(
  parameter int unsigned W  = 9,  // counter width (loads saturate at the top of the width)
  parameter int unsigned TW = 1   // tag width
) (
  input  logic          i_clk,
  input  logic          i_rst_n,
  // Loads (nCK from the start of this cycle)
  input  logic          i_ld_a,
  input  nck_t          i_val_a,
  input  logic [TW-1:0] i_tag_a,
  input  logic          i_ld_b,
  input  nck_t          i_val_b,
  input  logic [TW-1:0] i_tag_b,
  // Value and tag (registered)
  output nck_t          o_val,
  output logic [TW-1:0] o_tag
);

  if ((W < 3) || (W > RCW) || (TW < 1)) begin : g_cfg_check
    $error("ard_cim_cnt: W must be 3..RCW and TW at least 1");
  end

  localparam nck_t MAXV = nck_t'((1 << W) - 1);

  logic [W-1:0]  val_r;
  logic [W-1:0]  val_nxt;
  logic [TW-1:0] tag_r;
  logic [TW-1:0] tag_nxt;
  nck_t          dec;
  nck_t          ld_a;
  nck_t          ld_b;

  // A load of d + q from this cycle's start is d + q - 4 from the next cycle's start.
  function automatic nck_t next_of(input nck_t value);
    nck_t v;
    v = (value > nck_t'(CYCLE_NCK)) ? value - nck_t'(CYCLE_NCK) : '0;
    // verilator lint_off CMPCONST
    // (a counter as wide as nck_t needs no saturation)
    return (v > MAXV) ? MAXV : v;
    // verilator lint_on CMPCONST
  endfunction

  // The load enables (the monitor's block decision) arrive late: the compares are formed from
  // the load values alone and the enables only select.
  logic gt_a;
  logic gt_b;
  logic b_over_a;
  logic take_a;
  logic take_b;

  always_comb begin
    dec      = next_of(nck_t'(val_r));
    ld_a     = next_of(i_val_a);
    ld_b     = next_of(i_val_b);
    gt_a     = ld_a > dec;
    gt_b     = ld_b > dec;
    b_over_a = ld_b > ld_a;
    take_b   = i_ld_b && gt_b && (!i_ld_a || b_over_a);
    take_a   = i_ld_a && gt_a && !take_b;
    val_nxt  = dec[W-1:0];
    tag_nxt  = tag_r;
    if (take_a) begin
      val_nxt = ld_a[W-1:0];
      tag_nxt = i_tag_a;
    end
    if (take_b) begin
      val_nxt = ld_b[W-1:0];
      tag_nxt = i_tag_b;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      val_r <= '0;
      tag_r <= '0;
    end else begin
      val_r <= val_nxt;
      tag_r <= tag_nxt;
    end
  end

  assign o_val = nck_t'(val_r);
  assign o_tag = tag_r;

endmodule
