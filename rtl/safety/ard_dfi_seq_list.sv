// ard_dfi_seq_list: initialization-list step engine of the DFI sequencer.
// Function: after reset, dfi_init_start until dfi_init_complete (registered once); then the
// 16 steps from step 0: RESET_n and CKE levels, waits in cycles or nCK, per-rank command steps
// (MRS, RCW, ZQCL: one maintenance request per rank of the step's mask, lowest rank first),
// DFI handshakes (training handoff) and END. A WAIT ends at once on init_skip or a start;
// between steps init_skip ends the list (RESET_n and CKE high on the populated ranks, a settle
// time for tXP, then done and skipped) and a start restarts it from step 0. After done, a
// start runs the list again. With DDR5 set (server-ddr5) the ZQCL, CKE_LOW and CKE_HIGH steps
// end at once without an effect: DDR5 has no CKE pin, and its ZQ calibration is the ZQCal
// command pair, which this release does not issue.
// Latency: a step takes one fetch cycle plus its own time; its maintenance request is asked
// for in the cycle after the fetch; done rises in the cycle after the last step.
// Handshakes: o_mnt_req is a level until every rank of the step is acknowledged (i_mnt_ack,
// one pulse per rank, for o_mnt_rank); DFI init_start/init_complete.
module ard_dfi_seq_list
  import ard_pkg::*;
  import ard_safety_regs_pkg::*;
#(
  parameter bit          DDR5   = 1'b0,  // DDR5 protocol: no ZQCL and no CKE steps
  parameter int unsigned NR     = 4,   // ranks
  parameter int unsigned STEP_W = 4,   // step index width
  parameter int unsigned OP_W   = 13,  // stored INIT_STEP_OP bits
  parameter int unsigned ARG_W  = 24   // stored INIT_STEP_ARG bits
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  // Configuration and control
  input  logic [NR-1:0]                    i_populated,     // DFI_CTRL.rank_en
  input  logic                             i_skip,          // DFI_CTRL.init_skip
  input  logic                             i_start,         // INIT_CTRL.start written
  input  logic [INIT_STEPS-1:0][OP_W-1:0]  i_step_op,
  input  logic [INIT_STEPS-1:0][ARG_W-1:0] i_step_arg,
  // DFI initialization interface
  output logic                             o_init_start,    // dfi_init_start
  input  logic                             i_init_complete, // dfi_init_complete
  // Maintenance request of a command step
  output logic                             o_mnt_req,
  output logic [RANK_W-1:0]                o_mnt_rank,
  output init_op_e                         o_op,            // MRS, RCW or ZQCL
  output logic [2:0]                       o_op_mr,         // mode register of an MRS step
  output logic [17:0]                      o_arg,           // MRS op code or RCW word
  input  logic                             i_mnt_ack,
  // Levels to the DFI command stage
  output logic                             o_reset_n,
  output logic [NR-1:0]                    o_cke,
  // Status
  output logic                             o_done,          // list done or skipped
  output logic                             o_done_pulse,    // the cycle in which done is set
  output logic                             o_skipped,
  output logic                             o_phy_done,      // first dfi_init_complete seen
  output logic [STEP_W-1:0]                o_step
);

  if ((1 << STEP_W) != INIT_STEPS) begin : g_par_check
    $error("ard_dfi_seq_list: STEP_W must index the INIT_STEPS steps");
  end

  localparam int unsigned WAIT_W = 24;

  typedef enum logic [2:0] {
    S_PHY_INIT = 3'd0,  // dfi_init_start until dfi_init_complete
    S_FETCH = 3'd1,  // read the step registers
    S_EXEC = 3'd2,  // execute the step
    S_DONE = 3'd3,  // traffic released
    S_SKIP_SETTLE = 3'd4  // skip: CKE raised, wait SKIP_SETTLE_CYCLES before traffic
  } seq_state_e;

  // With the list skipped the controller raises CKE itself (it is low from reset); the DRAM
  // sees a power-down exit, so no command may follow within tXP. 16 controller cycles (64 nCK)
  // cover tXP of every DDR4 speed grade (max(4 nCK, 6 ns), 10 nCK at DDR4-3200).
  localparam int unsigned SKIP_SETTLE_CYCLES = 16;

  seq_state_e          state_r;
  seq_state_e          state_nxt;
  logic [STEP_W-1:0]   step_r;
  logic [STEP_W-1:0]   step_nxt;
  init_op_e            op_r;
  logic [2:0]          op_mr_r;
  logic                op_nck_r;
  logic [17:0]         arg_r;  // MRS op code, RCW word, DFI_HS flag
  logic [NR-1:0]       rank_todo_r;
  logic [NR-1:0]       rank_todo_nxt;
  logic [WAIT_W-1:0]   wait_r;
  logic [WAIT_W-1:0]   wait_nxt;
  logic                restart_r;
  logic                restart_nxt;
  logic                skipped_r;
  logic                skipped_nxt;
  logic                phy_done_r;
  logic                reset_n_r;
  logic                reset_n_nxt;
  logic [NR-1:0]       cke_r;
  logic [NR-1:0]       cke_nxt;
  logic                hs_start_r;
  logic                hs_start_nxt;
  logic                hs_low_seen_r;
  logic                hs_low_seen_nxt;
  logic                init_cpl_r;
  logic                step_end;
  logic [RANK_W-1:0]   list_rank;
  logic [NR-1:0]       fetch_mask;
  logic                done_pulse;

  // Ranks of a step's mask (0 = every populated rank) at the fetch.
  always_comb begin
    logic [NR-1:0] m;
    m = i_step_op[step_r][INIT_OP_RANK_LSB+:NR];
    fetch_mask = ((m == '0) ? i_populated : m) & i_populated;
  end

  // Lowest rank still to be served by a per-rank command step.
  always_comb begin
    list_rank = '0;
    for (int r = NR - 1; r >= 0; r--) begin
      if (rank_todo_r[r]) begin
        list_rank = RANK_W'(r);
      end
    end
  end

  assign o_mnt_req = (state_r == S_EXEC) && (rank_todo_r != '0) &&
      ((op_r == INIT_OP_MRS) || (op_r == INIT_OP_RCW) || ((op_r == INIT_OP_ZQCL) && !DDR5));

  // Step completion
  always_comb begin
    step_end = 1'b0;
    if (state_r == S_EXEC) begin
      unique case (op_r)
        INIT_OP_MRS, INIT_OP_RCW: step_end = (rank_todo_r == '0);
        INIT_OP_ZQCL: step_end = DDR5 || (rank_todo_r == '0);
        INIT_OP_WAIT: begin
          step_end = i_skip || restart_r || (op_nck_r ? (wait_r <= WAIT_W'(4)) : (wait_r <= 1));
        end
        INIT_OP_DFI_HS: step_end = hs_start_r && init_cpl_r && (hs_low_seen_r || !arg_r[0]);
        default: step_end = 1'b1;
      endcase
    end
  end

  // State, step index and the restart request
  always_comb begin
    state_nxt   = state_r;
    step_nxt    = step_r;
    restart_nxt = restart_r || i_start;
    skipped_nxt = skipped_r;
    done_pulse  = 1'b0;
    unique case (state_r)
      S_PHY_INIT: begin
        if (init_cpl_r) begin
          state_nxt   = S_FETCH;
          step_nxt    = '0;
          restart_nxt = 1'b0;
        end
      end
      S_FETCH: begin
        if (restart_r) begin
          step_nxt    = '0;
          restart_nxt = i_start;
        end else if (i_skip) begin
          state_nxt   = S_SKIP_SETTLE;
          skipped_nxt = 1'b1;
        end else if (init_op_e'(i_step_op[step_r][3:0]) == INIT_OP_END) begin
          state_nxt  = S_DONE;
          done_pulse = 1'b1;
        end else begin
          state_nxt = S_EXEC;
        end
      end
      S_EXEC: begin
        if (step_end) begin
          if (step_r == STEP_W'(INIT_STEPS - 1)) begin
            // Past the last step: END, unless a restart or a skip is pending.
            state_nxt = (restart_r || i_skip) ? S_FETCH : S_DONE;
            done_pulse = !(restart_r || i_skip);
          end else begin
            state_nxt = S_FETCH;
            step_nxt  = step_r + 1'b1;
          end
        end
      end
      S_SKIP_SETTLE: begin
        if (wait_r <= 1) begin
          state_nxt  = S_DONE;
          done_pulse = 1'b1;
        end
      end
      S_DONE: begin
        if (i_start) begin
          state_nxt   = S_FETCH;
          step_nxt    = '0;
          skipped_nxt = 1'b0;
          restart_nxt = 1'b0;
        end
      end
      default: state_nxt = S_DONE;
    endcase
    if ((state_r == S_FETCH) && restart_r) begin
      skipped_nxt = 1'b0;
    end
  end

  // Levels, wait counter, per-rank work and the DFI handshake step
  always_comb begin
    reset_n_nxt     = reset_n_r;
    cke_nxt         = cke_r;
    wait_nxt        = wait_r;
    rank_todo_nxt   = rank_todo_r;
    hs_start_nxt    = 1'b0;
    hs_low_seen_nxt = hs_low_seen_r;
    if ((state_r == S_FETCH) && !restart_r && i_skip) begin
      reset_n_nxt = 1'b1;
      cke_nxt     = i_populated;
      wait_nxt    = WAIT_W'(SKIP_SETTLE_CYCLES);
    end
    if (state_r == S_SKIP_SETTLE) begin
      wait_nxt = wait_r - 1'b1;
    end
    if ((state_r == S_FETCH) && !restart_r && !i_skip) begin
      wait_nxt        = WAIT_W'(i_step_arg[step_r]);
      rank_todo_nxt   = fetch_mask;
      hs_low_seen_nxt = 1'b0;
      unique case (init_op_e'(i_step_op[step_r][3:0]))
        INIT_OP_RESET_LOW: begin
          reset_n_nxt = 1'b0;
          cke_nxt     = '0;
        end
        INIT_OP_RESET_HIGH: reset_n_nxt = 1'b1;
        INIT_OP_CKE_LOW:    cke_nxt = DDR5 ? cke_r : (cke_r & ~fetch_mask);
        INIT_OP_CKE_HIGH:   cke_nxt = DDR5 ? cke_r : (cke_r | fetch_mask);
        default:            ;
      endcase
    end
    if ((state_r == S_EXEC) && (op_r == INIT_OP_WAIT)) begin
      wait_nxt = op_nck_r ? (wait_r - WAIT_W'(4)) : (wait_r - 1'b1);
    end
    for (int r = 0; r < NR; r++) begin
      if (i_mnt_ack && (list_rank == RANK_W'(r))) begin
        rank_todo_nxt[r] = 1'b0;
      end
    end
    if ((state_r == S_EXEC) && (op_r == INIT_OP_DFI_HS)) begin
      hs_start_nxt = !(hs_start_r && init_cpl_r && (hs_low_seen_r || !arg_r[0]));
      if (hs_start_r && !init_cpl_r) begin
        hs_low_seen_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= S_PHY_INIT;
      step_r        <= '0;
      restart_r     <= 1'b0;
      skipped_r     <= 1'b0;
      phy_done_r    <= 1'b0;
      reset_n_r     <= 1'b0;
      cke_r         <= '0;
      rank_todo_r   <= '0;
      hs_start_r    <= 1'b0;
      hs_low_seen_r <= 1'b0;
      init_cpl_r    <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      step_r        <= step_nxt;
      restart_r     <= restart_nxt;
      skipped_r     <= skipped_nxt;
      reset_n_r     <= reset_n_nxt;
      cke_r         <= cke_nxt;
      rank_todo_r   <= rank_todo_nxt;
      hs_start_r    <= hs_start_nxt;
      hs_low_seen_r <= hs_low_seen_nxt;
      init_cpl_r    <= i_init_complete;
      if ((state_r == S_PHY_INIT) && init_cpl_r) begin
        phy_done_r <= 1'b1;
      end
    end
  end

  // Operation, wait flag, argument and wait counter of the step in execution: control state
  // (the step end, the maintenance request and the next state depend on them), reset, loaded
  // at the fetch; the counter also counts while waiting and while a skip settles. Without the
  // reset the counter's load logic at the fetch may combine the counter's old value with its
  // inverse, which a gate-level start from X evaluates as unknown.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r   <= '0;
      op_r     <= INIT_OP_END;
      op_nck_r <= 1'b0;
      arg_r    <= '0;
    end else begin
      if ((state_r == S_FETCH) || (state_r == S_EXEC) || (state_r == S_SKIP_SETTLE)) begin
        wait_r <= wait_nxt;
      end
      if (state_r == S_FETCH) begin
        op_r     <= init_op_e'(i_step_op[step_r][3:0]);
        op_nck_r <= i_step_op[step_r][INIT_OP_NCK_BIT];
        arg_r    <= i_step_arg[step_r][17:0];
      end
    end
  end

  // Mode register of an MRS step (datapath, meaningful with o_mnt_req; enabled at the fetch).
  always_ff @(posedge i_clk) begin
    if (state_r == S_FETCH) begin
      op_mr_r <= i_step_op[step_r][INIT_OP_MR_LSB+:3];
    end
  end

  assign o_mnt_rank   = list_rank;
  assign o_op         = op_r;
  assign o_op_mr      = op_mr_r;
  assign o_arg        = arg_r;
  assign o_init_start = (state_r == S_PHY_INIT) || hs_start_r;
  assign o_reset_n    = reset_n_r;
  assign o_cke        = cke_r;
  assign o_done       = (state_r == S_DONE);
  assign o_done_pulse = done_pulse;
  assign o_skipped    = skipped_r;
  assign o_phy_done   = phy_done_r;
  assign o_step       = step_r;

`ifndef SYNTHESIS
  // A rank's acknowledge comes only while the step asks for it.
  a_ack_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mnt_ack |-> o_mnt_req);
  // Done is a state of its own: no handshake is open and the levels are settled.
  a_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !hs_start_r);
`endif

endmodule
