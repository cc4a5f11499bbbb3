// ard_dfi_cmd_ddr5: DFI 1:4 command output stage of one DDR5 subchannel.
// Function: places the row-slot command (ACT, PREpb, PREab, PREsb, REFab, REFsb, MRW, MRR, NOP)
// and the column-slot command (RD, RDA, WR, WRA) of each cycle, the final commands after the
// command integrity monitor's blocking, on their DFI phases as 14-bit CA words (the DDR5
// command truth table, ard_ddr5_cmd_pkg) with CS_n low on the target rank in the first cycle
// and high on every rank in the second cycle of a two-cycle command; idle phases are
// deselects (CS_n high, CA low). A two-cycle command may start on any phase: one that starts
// on phase 3 puts its second CA word on phase 0 of the next DFI cycle through a one-word hold
// register, and o_ph0_busy tells the scheduler that phase 0 of the commands it presents in the
// next cycle is taken. CA parity (with i_ca_parity_en): the even parity of each phase's CA
// word, toward the registering clock driver; i_par_inv inverts it on a phase (the monitor's
// diagnostic injection).
// Latency: a command in the inputs in cycle c is on the DFI in cycle c+1; the second CA word
// of a command that starts on phase 3 is on phase 0 of cycle c+2. Every output is a register.
// Handshakes: none (the DFI has no backpressure). The scheduler keeps the phases of the two
// slots apart and leaves phase 0 free while o_ph0_busy is high (asserted on its commands, in
// ard_sched and ard_channel).
module ard_dfi_cmd_ddr5
  import ard_ddr5_cmd_pkg::*;
#(
  parameter int unsigned NUM_RANKS = 2  // ranks (chip selects) of the subchannel
) (
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,
  // Register: CA parity toward the registering clock driver enabled
  input  logic                                         i_ca_parity_en,
  // Commands of this cycle (the final commands of the command integrity monitor)
  input  d5_row_cmd_t                                  i_row_cmd,
  input  d5_col_cmd_t                                  i_col_cmd,
  input  logic        [D5_PHASES-1:0]                  i_par_inv,  // invert the CA parity
  // Phase 0 is taken by the second CA word of the previous cycle's phase-3 command
  output logic                                         o_ph0_busy,
  // DFI command interface, per phase
  output logic        [D5_PHASES-1:0][  D5_CA_W-1:0]   o_dfi_address,
  output logic        [D5_PHASES-1:0][NUM_RANKS-1:0]   o_dfi_cs_n,
  output logic        [D5_PHASES-1:0]                  o_dfi_parity_in
);

  if ((NUM_RANKS < 1) || (NUM_RANKS > D5_MAX_RANKS)) begin : g_cfg_check
    $error("ard_dfi_cmd_ddr5: NUM_RANKS must be 1..%0d", D5_MAX_RANKS);
  end

  localparam logic [D5_PHASE_W-1:0] LAST_PHASE = D5_PHASE_W'(D5_PHASES - 1);
  localparam logic [NUM_RANKS-1:0] CS_NONE = '1;

  // ---------------------------------------------------------------------------------------------
  // Command encoding of both slots: the CA words of the two cycles, their parity, and the chip
  // selects of the first cycle. The parity is formed from the command fields in parallel with
  // the phase decode, so that the phase selection drives only the last multiplexer.
  // ---------------------------------------------------------------------------------------------
  logic [  D5_CA_W-1:0] row_ca1;
  logic [  D5_CA_W-1:0] row_ca2;
  logic [  D5_CA_W-1:0] col_ca1;
  logic [  D5_CA_W-1:0] col_ca2;
  logic                 row_par1;
  logic                 row_par2;
  logic                 col_par1;
  logic                 col_par2;
  logic                 row_two;  // the row command takes two cycles
  logic [NUM_RANKS-1:0] row_cs_n;
  logic [NUM_RANKS-1:0] col_cs_n;

  always_comb begin
    row_ca1  = d5_row_ca1(i_row_cmd);
    row_ca2  = d5_row_ca2(i_row_cmd);
    col_ca1  = d5_col_ca1(i_col_cmd);
    col_ca2  = d5_col_ca2(i_col_cmd);
    row_par1 = d5_ca_parity(row_ca1);
    row_par2 = d5_ca_parity(row_ca2);
    col_par1 = d5_ca_parity(col_ca1);
    col_par2 = d5_ca_parity(col_ca2);
    row_two  = d5_is_two_cycle(i_row_cmd.cmd);
    for (int r = 0; r < NUM_RANKS; r++) begin
      row_cs_n[r] = (i_row_cmd.rank != D5_RANK_W'(r));
      col_cs_n[r] = (i_col_cmd.rank != D5_RANK_W'(r));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Phase occupancy: first and second cycle of each slot, and the held second word on phase 0
  // ---------------------------------------------------------------------------------------------
  logic [D5_PHASES-1:0] row_first;
  logic [D5_PHASES-1:0] row_second;
  logic [D5_PHASES-1:0] col_first;
  logic [D5_PHASES-1:0] col_second;
  logic [D5_PHASES-1:0] held;
  logic                 row_spill;  // two-cycle row command on the last phase
  logic                 col_spill;
  logic                 hold_valid_r;

  always_comb begin
    for (int q = 0; q < D5_PHASES; q++) begin
      row_first[q] = i_row_cmd.valid && (i_row_cmd.phase == D5_PHASE_W'(q));
      col_first[q] = i_col_cmd.valid && (i_col_cmd.phase == D5_PHASE_W'(q));
      held[q]      = (q == 0) && hold_valid_r;
      if (q == 0) begin
        row_second[q] = 1'b0;
        col_second[q] = 1'b0;
      end else begin
        row_second[q] = i_row_cmd.valid && row_two && (i_row_cmd.phase == D5_PHASE_W'(q - 1));
        col_second[q] = i_col_cmd.valid && (i_col_cmd.phase == D5_PHASE_W'(q - 1));
      end
    end
    row_spill = i_row_cmd.valid && row_two && (i_row_cmd.phase == LAST_PHASE);
    col_spill = i_col_cmd.valid && (i_col_cmd.phase == LAST_PHASE);
  end

  // ---------------------------------------------------------------------------------------------
  // Hold register: the second CA word of a command that starts on the last phase, for phase 0
  // of the next DFI cycle. Valid is control state (reset); the word and its parity are loaded
  // only with a spill.
  // ---------------------------------------------------------------------------------------------
  logic               hold_valid_nxt;
  logic [D5_CA_W-1:0] hold_ca_nxt;
  logic               hold_par_nxt;
  logic [D5_CA_W-1:0] hold_ca_r;
  logic               hold_par_r;

  always_comb begin
    hold_valid_nxt = row_spill || col_spill;
    hold_ca_nxt    = row_spill ? row_ca2 : col_ca2;
    hold_par_nxt   = row_spill ? row_par2 : col_par2;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_valid_nxt) begin
      hold_ca_r  <= hold_ca_nxt;
      hold_par_r <= hold_par_nxt;
    end
  end

  assign o_ph0_busy = hold_valid_r;

  // ---------------------------------------------------------------------------------------------
  // Phase multiplexer: one source per phase (the assertions below check it), else a deselect
  // ---------------------------------------------------------------------------------------------
  logic [D5_PHASES-1:0][  D5_CA_W-1:0] ca_nxt;
  logic [D5_PHASES-1:0][NUM_RANKS-1:0] cs_n_nxt;
  logic [D5_PHASES-1:0]                par_nxt;

  always_comb begin
    for (int q = 0; q < D5_PHASES; q++) begin
      if (row_first[q]) begin
        ca_nxt[q]   = row_ca1;
        cs_n_nxt[q] = row_cs_n;
        par_nxt[q]  = row_par1;
      end else if (row_second[q]) begin
        ca_nxt[q]   = row_ca2;
        cs_n_nxt[q] = CS_NONE;
        par_nxt[q]  = row_par2;
      end else if (col_first[q]) begin
        ca_nxt[q]   = col_ca1;
        cs_n_nxt[q] = col_cs_n;
        par_nxt[q]  = col_par1;
      end else if (col_second[q]) begin
        ca_nxt[q]   = col_ca2;
        cs_n_nxt[q] = CS_NONE;
        par_nxt[q]  = col_par2;
      end else if (held[q]) begin
        ca_nxt[q]   = hold_ca_r;
        cs_n_nxt[q] = CS_NONE;
        par_nxt[q]  = hold_par_r;
      end else begin
        ca_nxt[q]   = CA_IDLE;
        cs_n_nxt[q] = CS_NONE;
        par_nxt[q]  = 1'b0;  // parity of CA_IDLE
      end
      par_nxt[q] = i_ca_parity_en && (par_nxt[q] ^ i_par_inv[q]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output registers: the command bus idles in deselect after reset.
  // ---------------------------------------------------------------------------------------------
  logic [D5_PHASES-1:0][  D5_CA_W-1:0] ca_r;
  logic [D5_PHASES-1:0][NUM_RANKS-1:0] cs_n_r;
  logic [D5_PHASES-1:0]                par_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ca_r   <= {D5_PHASES{CA_IDLE}};
      cs_n_r <= {D5_PHASES{CS_NONE}};
      par_r  <= '0;
    end else begin
      ca_r   <= ca_nxt;
      cs_n_r <= cs_n_nxt;
      par_r  <= par_nxt;
    end
  end

  assign o_dfi_address   = ca_r;
  assign o_dfi_cs_n      = cs_n_r;
  assign o_dfi_parity_in = par_r;

`ifndef SYNTHESIS
  // Each slot carries a command of its kind, to an existing rank.
  a_row_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_cmd.valid |-> d5_is_row_cmd(
      i_row_cmd.cmd
  ));
  a_col_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_cmd.valid |-> d5_is_col_cmd(
      i_col_cmd.cmd
  ));
  a_row_rank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_row_cmd.valid |-> (int'(i_row_cmd.rank) < NUM_RANKS));
  a_col_rank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_col_cmd.valid |-> (int'(i_col_cmd.rank) < NUM_RANKS));
  // No check that the slots and the held word use different phases: the scheduler keeps them
  // apart (checked on its commands, before the monitor's injection, by ard_sched and
  // ard_channel), but the injection may move a command onto a taken phase, which the monitor
  // flags and, with checking only, lets through (the phase multiplexer's order then decides).
  for (genvar q = 0; q < D5_PHASES; q++) begin : g_phase
    // At most one rank selected on any phase.
    a_cs_onehot0 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(~o_dfi_cs_n[q]));
  end
  // The phase after the first cycle of a two-cycle command (CA1 low) deselects every rank.
  for (genvar q = 0; q < D5_PHASES - 1; q++) begin : g_second
    a_second_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ((~o_dfi_cs_n[q] != '0) && !o_dfi_address[q][CA_CYCLES])
                     |-> (o_dfi_cs_n[q+1] == CS_NONE));
  end
  a_second_cycle_spill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((~o_dfi_cs_n[D5_PHASES-1] != '0) && !o_dfi_address[D5_PHASES-1][CA_CYCLES])
                   |=> (o_dfi_cs_n[0] == CS_NONE));
`endif

endmodule
