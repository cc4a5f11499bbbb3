// ard_dfi_seq_mpr: software MPR read of the DFI sequencer (JEDEC DDR4 MPR read, serial format).
// Function: INIT_CTRL.mpr starts one read of MPR_CMD's rank and location once the list is done
// and no update or software MRS is in progress. Queue issue is held (o_hold) from the start;
// at the safe point (no column command for the drain time, so no data-path burst is in flight)
// MR3 with A2 = 1 (MPR mode, MPR_CMD's page and format) goes through the maintenance port,
// where the scheduler first closes the rank's banks (drain PREA). After tMOD (tRFC again after
// any REF of the rank) one RD with BA = the MPR location joins the column slot in front of the
// command integrity monitor (o_rd_*), which checks it against its own MPR mode; its four
// read-data phases are captured here, and MR3 with A2 = 0 ends the mode. While the read is in
// flight (o_rd_window) the read return path does not see dfi_rddata_valid: no data-path read
// can be in flight then, and the MPR data is not a codeword. MPR_DATA holds the value of DQ0
// (bit 7 = UI0), a flag for any pin whose UIs differ from DQ0's, a flag for a read without data
// valid in CAP_LIMIT cycles (also a RD that the monitor blocked), and a done bit.
// Latency: start to done is the drain, PREA, MRS, tMOD, read latency and MRS; the RD waits for a
// cycle with no scheduler command in the row and column slots.
// Handshakes: maintenance valid/ack through the sequencer's port (request held until the ack);
// RD request held until i_rd_ack.
module ard_dfi_seq_mpr
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_safety_regs_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  // Configuration
  // verilator lint_off UNUSEDSIGNAL
  // (tMOD and tRFC are used; the command's unused register bits are reserved)
  input  tim_cfg_t                  i_tim,
  input  logic [25:0]               i_mpr_cmd,     // MPR_CMD register
  // verilator lint_on UNUSEDSIGNAL
  // Control from the sequencer
  input  logic                      i_start,       // INIT_CTRL.mpr written
  input  logic                      i_enable,      // list done, no software MRS pending
  input  logic                      i_upd_busy,    // a PHY or controller update in progress
  input  logic                      i_safe,        // no column command for the drain time
  input  logic                      i_row_ref,     // REF in the scheduler's row slot
  input  logic [RANK_W-1:0]         i_row_rank,    // its rank
  // Maintenance request (MRS to MR3), arbitrated in the sequencer
  output logic                      o_mnt_req,
  output logic [17:0]               o_mnt_op,
  output logic [RANK_W-1:0]         o_mnt_rank,
  input  logic                      i_mnt_ack,
  // MPR read command to the DFI command stage
  output logic                      o_rd_valid,
  output col_cmd_t                  o_rd_cmd,
  input  logic                      i_rd_ack,
  // DFI read data
  input  logic [CFG.DFI_DATA_W-1:0] i_dfi_rddata,
  input  logic [DFI_PHASES-1:0]     i_dfi_rddata_valid,
  // Status
  output logic                      o_busy,        // start accepted, not yet done
  output logic                      o_hold,        // hold queue issue
  output logic                      o_mode,        // MPR mode on in the DRAM: hold refresh
  output logic                      o_rd_window,   // dfi_rddata_valid belongs to the MPR read
  output reg_data_t                 o_data         // MPR_DATA register
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_dfi_seq_mpr: unsupported configuration");
  end

  localparam int unsigned NP = CFG.NUM_PINS;
  localparam int unsigned PAIR_W = 2 * NP;  // two beats of every pin per DFI phase
  localparam int unsigned WAIT_W = 14;
  localparam int unsigned CAP_W = 7;
  // Read data valid must arrive within this many cycles of the RD (trddata_en + tphy_rdlat is
  // at most 2 x 63 phases, 32 cycles).
  localparam logic [CAP_W-1:0] CAP_LIMIT = CAP_W'(96);
  localparam int unsigned WAIT_EXTRA = 4;
  localparam int unsigned MR3_MPR_BIT = 2;  // MR3 A2: data flow from the MPR
  localparam int unsigned CMD_LOC_LSB = 20;  // MPR_CMD [21:20]: MPR location (BA1:BA0)
  localparam int unsigned CMD_RANK_LSB = 24;  // MPR_CMD [25:24]: rank

  typedef enum logic [2:0] {
    P_IDLE = 3'd0,  // no read
    P_WAIT_UPD = 3'd1,  // start accepted: waiting for updates to end and the safe point
    P_MRS_ON = 3'd2,  // MR3 A2 = 1 through the maintenance port (drain PREA first)
    P_TMOD = 3'd3,  // tMOD (or tRFC after a REF) before the RD
    P_RD = 3'd4,  // RD requested until taken
    P_CAPTURE = 3'd5,  // four data phases
    P_MRS_OFF = 3'd6  // MR3 A2 = 0
  } mpr_state_e;

  mpr_state_e        state_r;
  mpr_state_e        state_nxt;
  logic [WAIT_W-1:0] wait_r;
  logic [WAIT_W-1:0] wait_nxt;
  logic [CAP_W-1:0]  cap_cnt_r;
  logic [2:0]        pairs_r;  // data phases captured
  logic [7:0]        ui_r;  // DQ0 value, bit 7 = UI0
  logic              diff_r;
  logic              tmo_r;
  logic              valid_r;
  logic [RANK_W-1:0] rank;
  logic              ref_here;
  logic              cap_done;
  logic [WAIT_W-1:0] mod_cyc;
  logic [WAIT_W-1:0] rfc_cyc;

  assign rank     = i_mpr_cmd[CMD_RANK_LSB+:RANK_W];
  assign ref_here = i_row_ref && (i_row_rank == rank);
  // nCK to controller cycles, rounded up, plus the phase of the MRS and the cycles from the
  // maintenance acknowledge to the command on the DFI.
  assign mod_cyc  = WAIT_W'(i_tim.mod[TIM_W-1:2]) + WAIT_W'(WAIT_EXTRA);
  assign rfc_cyc  = WAIT_W'(i_tim.rfc[TIM_W-1:2]) + WAIT_W'(WAIT_EXTRA);

  // Data capture: the valid phases of this cycle in phase order; beat 2k and 2k+1 of the burst
  // come with the k-th valid phase.
  logic [2:0] pairs_nxt;
  logic [7:0] ui_nxt;
  logic       diff_nxt;
  always_comb begin
    logic [PAIR_W-1:0] pair;
    logic [2:0]        k;
    k        = pairs_r;
    ui_nxt   = ui_r;
    diff_nxt = diff_r;
    for (int p = 0; p < DFI_PHASES; p++) begin
      pair = i_dfi_rddata[p*PAIR_W+:PAIR_W];
      if ((state_r == P_CAPTURE) && i_dfi_rddata_valid[p] && (k < 3'd4)) begin
        ui_nxt[3'd7-{k[1:0], 1'b0}] = pair[0];
        ui_nxt[3'd6-{k[1:0], 1'b0}] = pair[NP];
        if ((pair[NP-1:0] != {NP{pair[0]}}) || (pair[PAIR_W-1:NP] != {NP{pair[NP]}})) begin
          diff_nxt = 1'b1;
        end
        k = k + 1'b1;
      end
    end
    pairs_nxt = k;
  end
  assign cap_done = (pairs_nxt == 3'd4);

  // Sequence
  always_comb begin
    state_nxt = state_r;
    wait_nxt  = wait_r;
    unique case (state_r)
      P_IDLE: begin
        if (i_start) begin
          state_nxt = P_WAIT_UPD;
        end
      end
      P_WAIT_UPD: begin
        if (i_enable && !i_upd_busy && i_safe) begin
          state_nxt = P_MRS_ON;
        end
      end
      P_MRS_ON: begin
        if (i_mnt_ack) begin
          state_nxt = P_TMOD;
          wait_nxt  = mod_cyc;
        end
      end
      P_TMOD: begin
        if (ref_here) begin
          wait_nxt = rfc_cyc;
        end else if (wait_r <= WAIT_W'(1)) begin
          state_nxt = P_RD;
        end else begin
          wait_nxt = wait_r - 1'b1;
        end
      end
      P_RD: begin
        if (ref_here) begin
          // A REF taken in the same cycle as the check: wait tRFC from it.
          state_nxt = P_TMOD;
          wait_nxt  = rfc_cyc;
        end else if (i_rd_ack) begin
          state_nxt = P_CAPTURE;
        end
      end
      P_CAPTURE: begin
        if (cap_done || (cap_cnt_r == CAP_LIMIT)) begin
          state_nxt = P_MRS_OFF;
        end
      end
      P_MRS_OFF: begin
        if (i_mnt_ack) begin
          state_nxt = P_IDLE;
        end
      end
      default: state_nxt = P_IDLE;
    endcase
  end

  // The captured UIs are MPR_DATA[7:0], which software reads: reset like the other fields.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= P_IDLE;
      cap_cnt_r <= '0;
      pairs_r   <= '0;
      valid_r   <= 1'b0;
      tmo_r     <= 1'b0;
      diff_r    <= 1'b0;
      ui_r      <= '0;
    end else begin
      state_r <= state_nxt;
      if ((state_r == P_IDLE) && i_start) begin
        valid_r <= 1'b0;
        tmo_r   <= 1'b0;
        diff_r  <= 1'b0;
        ui_r    <= '0;
      end else if (state_r == P_CAPTURE) begin
        ui_r <= ui_nxt;
      end
      if (state_r == P_CAPTURE) begin
        cap_cnt_r <= cap_cnt_r + 1'b1;
        pairs_r   <= pairs_nxt;
        diff_r    <= diff_nxt;
        if (!cap_done && (cap_cnt_r == CAP_LIMIT)) begin
          tmo_r <= 1'b1;
        end
      end else begin
        cap_cnt_r <= '0;
        pairs_r   <= '0;
      end
      if ((state_r == P_MRS_OFF) && i_mnt_ack) begin
        valid_r <= 1'b1;
      end
    end
  end

  // Wait counter (datapath, enabled in its states, loaded before use).
  always_ff @(posedge i_clk) begin
    if ((state_r == P_MRS_ON) || (state_r == P_TMOD) || (state_r == P_RD)) begin
      wait_r <= wait_nxt;
    end
  end

  // MRS op codes: MPR_CMD's MR3 value with A2 set (mode on) or clear (mode off).
  always_comb begin
    o_mnt_op              = i_mpr_cmd[17:0];
    o_mnt_op[MR3_MPR_BIT] = (state_r == P_MRS_ON);
  end
  assign o_mnt_req  = (state_r == P_MRS_ON) || (state_r == P_MRS_OFF);
  assign o_mnt_rank = rank;

  // The RD: BG 0, BA = the MPR location, column 0 (BL8, burst order 0..7).
  always_comb begin
    o_rd_cmd                   = '0;
    o_rd_cmd.valid             = (state_r == P_RD) && !ref_here;
    o_rd_cmd.cmd               = CMD_RD;
    o_rd_cmd.addr.rank         = rank;
    o_rd_cmd.addr.ba           = i_mpr_cmd[CMD_LOC_LSB+:BA_W];
  end
  assign o_rd_valid = o_rd_cmd.valid;

  assign o_busy      = (state_r != P_IDLE);
  // Issue is held from the start: the safe point needs a column slot without queue commands.
  assign o_hold      = (state_r != P_IDLE);
  assign o_mode      = (state_r == P_TMOD) || (state_r == P_RD) || (state_r == P_CAPTURE) ||
                       (state_r == P_MRS_OFF);
  assign o_rd_window = (state_r == P_RD) || (state_r == P_CAPTURE);

  always_comb begin
    o_data                 = '0;
    o_data[7:0]            = ui_r;
    o_data[MPR_DATA_DIFF_BIT]  = diff_r;
    o_data[MPR_DATA_TMO_BIT]   = tmo_r;
    o_data[MPR_DATA_VALID_BIT] = valid_r;
  end

`ifndef SYNTHESIS
  // The RD is held until taken, and only in MPR mode.
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_valid && !i_rd_ack && !ref_here) |=> o_rd_valid);
  a_rd_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_ack |-> o_rd_valid);
  a_rd_in_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> (o_mode && o_hold));
  // At most four data phases are captured.
  a_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pairs_r <= 3'd4);
`endif

endmodule
