// ard_arb_fwd: forward wait slots and forwarding requests of the arbiter.
// Function: a read that hits a write entry k waits in one of WAIT_SLOTS slots until k is whole
// and no write-buffer operation for k is outstanding; ready slots are picked round robin, one
// per cycle while a forwarding credit (FWD_CREDITS) is free. Sent requests are kept in a FIFO
// of entry indices until their done pulse (in request order). o_commit[k] is set while a slot
// holds k or a request from k is outstanding.
// Latency: a slot inserted in cycle t may be picked in t+1; its request is on o_fwd_* in t+2.
// Handshakes: slot insert only while o_full is low; o_fwd_valid is a one-cycle pulse per
// request; i_fwd_done returns one credit per pulse.
module ard_arb_fwd
  import ard_pkg::*;
#(
  parameter cfg_t        CFG        = CFG_SERVER_RDIMM,
  parameter int unsigned WAIT_SLOTS = 8
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  // Slot insert from the decide stage
  input  logic                       i_ins_valid,
  input  logic [   CFG.WQ_IDX_W-1:0] i_ins_idx,
  input  logic [     CFG.PORT_W-1:0] i_ins_port,
  input  logic [     CFG.SLOT_W-1:0] i_ins_slot,
  output logic                       o_full,
  // State of the write entries
  input  logic [  CFG.WRQ_DEPTH-1:0] i_wq_whole,
  input  logic [  CFG.WRQ_DEPTH-1:0] i_op_busy,   // a write-buffer operation is outstanding
  // Committed forwards per write entry (registered, and its next state)
  output logic [  CFG.WRQ_DEPTH-1:0] o_commit,
  output logic [  CFG.WRQ_DEPTH-1:0] o_commit_nxt,
  // Forwarding requests to the write path
  output logic                       o_fwd_valid,
  output logic [   CFG.WQ_IDX_W-1:0] o_fwd_idx,
  output logic [     CFG.PORT_W-1:0] o_fwd_port,
  output logic [     CFG.SLOT_W-1:0] o_fwd_slot,
  input  logic                       i_fwd_done
);

  localparam int unsigned SLOT_IDX_W = $clog2(WAIT_SLOTS);
  localparam int unsigned OUT_PTR_W = $clog2(FWD_CREDITS);
  localparam int unsigned CRED_W = $clog2(FWD_CREDITS + 1);
  localparam logic [CRED_W-1:0] CRED_FULL = CRED_W'(FWD_CREDITS);

  if (!cfg_ok(
          CFG
      ) || (WAIT_SLOTS < 2) || ((WAIT_SLOTS & (WAIT_SLOTS - 1)) != 0) || (FWD_CREDITS < 2) ||
          ((FWD_CREDITS & (FWD_CREDITS - 1)) != 0)) begin : g_cfg_check
    $error("ard_arb_fwd: unsupported configuration or slot count");
  end

  // -----------------------------------------------------------------------------------------
  // Wait slots
  // -----------------------------------------------------------------------------------------
  logic [WAIT_SLOTS-1:0]                   slot_vld_r;
  logic [WAIT_SLOTS-1:0]                   slot_vld_nxt;
  logic [WAIT_SLOTS-1:0][CFG.WQ_IDX_W-1:0] slot_idx_r;
  logic [WAIT_SLOTS-1:0][  CFG.PORT_W-1:0] slot_port_r;
  logic [WAIT_SLOTS-1:0][  CFG.SLOT_W-1:0] slot_rob_r;
  logic [WAIT_SLOTS-1:0]                   slot_ready;
  logic [WAIT_SLOTS-1:0]                   free_onehot;
  logic [SLOT_IDX_W-1:0]                   free_idx;
  logic                                    free_found;
  logic [WAIT_SLOTS-1:0]                   pick_onehot;
  logic [SLOT_IDX_W-1:0]                   pick_idx;
  logic                                    pick_found;
  logic                                    pick;
  logic [CRED_W-1:0]                       cred_r;

  assign o_full = &slot_vld_r;

  ard_ffs #(
    .N(WAIT_SLOTS)
  ) u_free (
    .i_vec    (~slot_vld_r),
    .o_found  (free_found),
    .o_idx    (free_idx),
    .o_onehot (free_onehot)
  );

  always_comb begin : p_slot_ready
    for (int s = 0; s < WAIT_SLOTS; s++) begin
      slot_ready[s] = slot_vld_r[s] && i_wq_whole[slot_idx_r[s]] && !i_op_busy[slot_idx_r[s]];
    end
  end

  ard_rr_arb #(
    .N(WAIT_SLOTS)
  ) u_pick (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_req       (slot_ready),
    .i_advance   (cred_r != '0),
    .o_gnt       (pick_onehot),
    .o_gnt_idx   (pick_idx),
    .o_gnt_valid (pick_found)
  );

  assign pick = pick_found && (cred_r != '0);

  always_comb begin : p_slot_vld_nxt
    slot_vld_nxt = slot_vld_r;
    if (pick) begin
      slot_vld_nxt = slot_vld_nxt & ~pick_onehot;
    end
    if (i_ins_valid) begin
      slot_vld_nxt = slot_vld_nxt | free_onehot;
    end
  end

  always_ff @(posedge i_clk) begin : p_slot_ctrl_regs
    if (!i_rst_n) begin
      slot_vld_r <= '0;
    end else begin
      slot_vld_r <= slot_vld_nxt;
    end
  end

  always_ff @(posedge i_clk) begin : p_slot_data_regs
    if (i_ins_valid) begin
      slot_idx_r[free_idx]  <= i_ins_idx;
      slot_port_r[free_idx] <= i_ins_port;
      slot_rob_r[free_idx]  <= i_ins_slot;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Request output register and credits
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin : p_out_ctrl_regs
    if (!i_rst_n) begin
      o_fwd_valid <= 1'b0;
      cred_r      <= CRED_FULL;
    end else begin
      o_fwd_valid <= pick;
      cred_r      <= cred_r - CRED_W'(pick) + CRED_W'(i_fwd_done);
    end
  end

  always_ff @(posedge i_clk) begin : p_out_data_regs
    if (pick) begin
      o_fwd_idx  <= slot_idx_r[pick_idx];
      o_fwd_port <= slot_port_r[pick_idx];
      o_fwd_slot <= slot_rob_r[pick_idx];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Outstanding requests: entry indices in request order, one popped per done pulse.
  // -----------------------------------------------------------------------------------------
  logic [FWD_CREDITS-1:0]                   out_vld_r;
  logic [FWD_CREDITS-1:0]                   out_vld_nxt;
  logic [FWD_CREDITS-1:0][CFG.WQ_IDX_W-1:0] out_idx_r;
  logic [OUT_PTR_W-1:0]                     out_wr_ptr_r;
  logic [OUT_PTR_W-1:0]                     out_rd_ptr_r;

  always_comb begin : p_out_vld_nxt
    out_vld_nxt = out_vld_r;
    if (i_fwd_done) begin
      out_vld_nxt[out_rd_ptr_r] = 1'b0;
    end
    if (pick) begin
      out_vld_nxt[out_wr_ptr_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin : p_out_fifo_ctrl_regs
    if (!i_rst_n) begin
      out_vld_r    <= '0;
      out_wr_ptr_r <= '0;
      out_rd_ptr_r <= '0;
    end else begin
      out_vld_r    <= out_vld_nxt;
      out_wr_ptr_r <= out_wr_ptr_r + OUT_PTR_W'(pick);
      out_rd_ptr_r <= out_rd_ptr_r + OUT_PTR_W'(i_fwd_done);
    end
  end

  always_ff @(posedge i_clk) begin : p_out_fifo_data_regs
    if (pick) begin
      out_idx_r[out_wr_ptr_r] <= slot_idx_r[pick_idx];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Committed forwards per write entry. The next state decodes the next slot and FIFO state;
  // the data registers written this cycle are taken from their inputs.
  // -----------------------------------------------------------------------------------------
  always_comb begin : p_commit_nxt
    o_commit_nxt = '0;
    for (int s = 0; s < WAIT_SLOTS; s++) begin
      if (slot_vld_nxt[s]) begin
        o_commit_nxt[(i_ins_valid&&free_onehot[s])?i_ins_idx : slot_idx_r[s]] = 1'b1;
      end
    end
    for (int j = 0; j < FWD_CREDITS; j++) begin
      if (out_vld_nxt[j]) begin
        o_commit_nxt[(pick && (out_wr_ptr_r == OUT_PTR_W'(j))) ?
                     slot_idx_r[pick_idx] : out_idx_r[j]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin : p_commit_reg
    if (!i_rst_n) begin
      o_commit <= '0;
    end else begin
      o_commit <= o_commit_nxt;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ins_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_valid |-> free_found);
  a_cred_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cred_r <= CRED_FULL);
  a_done_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd_done |-> out_vld_r[out_rd_ptr_r]);
  a_cred_matches_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) CRED_W'($countones(
      out_vld_r
  )) == CRED_FULL - cred_r);
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick_onehot));
  a_fwd_ready_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fwd_valid |-> (i_wq_whole[o_fwd_idx] && !i_op_busy[o_fwd_idx]));
`endif

endmodule
