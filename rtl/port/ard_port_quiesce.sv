// ard_port_quiesce: quiesce gating of one AXI port, in the port clock domain.
// Function: the controller's quiesce level is registered in the controller domain and that
// flop crosses into the port domain (ard_sync): a decode of several state bits can pass
// through another code while they change, and the port clock could capture it. While it is
// high, ARREADY is low, AWREADY is low except for the address of a write whose W beats
// were already taken (AXI lets W lead AW; that AW completes a transaction that has started),
// and WREADY goes low at the next write-burst boundary at which every accepted AW has its
// WLAST (W beats of accepted writes still flow, so no write is left half taken). Every gate
// therefore falls at a transaction boundary. When every channel is closed and every accepted
// transaction is answered (a B for each AW, an RLAST for each AR, counted at the AXI
// handshakes, so no response is left in a port FIFO), o_quiet rises (crossed back into the
// controller domain). Release opens every channel at once and drops o_quiet.
// Latency: gating 1 controller cycle + 2 port cycles after i_quiesce; o_quiet 3 port cycles
// + 2 controller cycles after the channels are closed and the last response handshake.
// Handshakes: gates AXI ready only (valid is never blocked; AXI allows ready low at any time).
module ard_port_quiesce (
  // Controller clock domain
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_quiesce,       // level: stop taking requests
  output logic o_quiet,         // level: every channel closed (synchronized)
  // Port clock domain
  input  logic i_aclk,
  input  logic i_arst_n,
  input  logic i_aw_hs,         // AW handshake
  input  logic i_w_hs,          // W handshake
  input  logic i_wlast,
  input  logic i_ar_hs,         // AR handshake
  input  logic i_b_hs,          // B handshake
  input  logic i_rlast_hs,      // R handshake of a last beat
  output logic o_gate_ar,       // ARREADY low
  output logic o_gate_aw,       // AWREADY low
  output logic o_gate_w         // WREADY low
);

  localparam int unsigned OWED_W = 8;  // AWs without WLAST, or WLASTs ahead of their AW
  localparam int unsigned OUT_W = 8;  // accepted transactions without their response (<= 64)

  logic                     q_src_r;      // i_quiesce registered: the crossing's source flop
  logic                     q_a;
  logic signed [OWED_W-1:0] owed_r;
  logic                     in_burst_r;
  logic                     quiet_a_r;
  logic                     data_leads;   // W data taken for a write whose AW is not taken
  logic [OUT_W-1:0]         wr_out_r;     // AWs without B
  logic [OUT_W-1:0]         rd_out_r;     // ARs without RLAST

  // The synchronizer takes a flop of the controller domain, never a decode: the first port
  // flop samples at any time of the controller cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_src_r <= 1'b0;
    end else begin
      q_src_r <= i_quiesce;
    end
  end

  ard_sync #(
    .WIDTH (1),
    .STAGES(2)
  ) u_sync_req (
    .i_clk   (i_aclk),
    .i_rst_n (i_arst_n),
    .i_d     (q_src_r),
    .o_q     (q_a)
  );

  // W channel bookkeeping: +1 per AW, -1 per WLAST; a burst is open between its first beat
  // and its WLAST.
  always_ff @(posedge i_aclk) begin
    if (!i_arst_n) begin
      owed_r     <= '0;
      in_burst_r <= 1'b0;
      quiet_a_r  <= 1'b0;
      wr_out_r   <= '0;
      rd_out_r   <= '0;
    end else begin
      unique case ({
        i_aw_hs, i_w_hs && i_wlast
      })
        2'b10:   owed_r <= owed_r + 1'b1;
        2'b01:   owed_r <= owed_r - 1'b1;
        default: ;
      endcase
      if (i_w_hs) begin
        in_burst_r <= !i_wlast;
      end
      unique case ({
        i_aw_hs, i_b_hs
      })
        2'b10:   wr_out_r <= wr_out_r + 1'b1;
        2'b01:   wr_out_r <= wr_out_r - 1'b1;
        default: ;
      endcase
      unique case ({
        i_ar_hs, i_rlast_hs
      })
        2'b10:   rd_out_r <= rd_out_r + 1'b1;
        2'b01:   rd_out_r <= rd_out_r - 1'b1;
        default: ;
      endcase
      quiet_a_r <= q_a && o_gate_w && o_gate_aw && (wr_out_r == '0) && (rd_out_r == '0);
    end
  end

  // W beats go out in AW order, so the next AW belongs to the leading data: with more WLASTs
  // than AWs, or as many and a burst open.
  assign data_leads = (owed_r < 0) || ((owed_r == '0) && in_burst_r);

  assign o_gate_ar = q_a;
  assign o_gate_aw = q_a && !data_leads;
  assign o_gate_w  = q_a && (owed_r <= '0) && !in_burst_r;

  ard_sync #(
    .WIDTH (1),
    .STAGES(2)
  ) u_sync_ack (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_d     (quiet_a_r),
    .o_q     (o_quiet)
  );

`ifndef SYNTHESIS
  // No address handshake while gated; no W beat once the W channel is closed.
  a_no_aw_gated :
  assert property (@(posedge i_aclk) disable iff (!i_arst_n) o_gate_aw |-> !i_aw_hs);
  a_no_w_gated :
  assert property (@(posedge i_aclk) disable iff (!i_arst_n) o_gate_w |-> !i_w_hs);
  // Once closed, the channels stay closed until the release: no write is taken in part.
  a_closed_stays :
  assert property (@(posedge i_aclk) disable iff (!i_arst_n)
                   (q_a && o_gate_w && o_gate_aw) |=> (!q_a || (o_gate_w && o_gate_aw)));
  // A response belongs to an accepted transaction.
  a_b_owed :
  assert property (@(posedge i_aclk) disable iff (!i_arst_n)
                   i_b_hs |-> (wr_out_r != '0) || i_aw_hs);
  a_r_owed :
  assert property (@(posedge i_aclk) disable iff (!i_arst_n)
                   i_rlast_hs |-> (rd_out_r != '0) || i_ar_hs);
  a_out_range :
  assert property (@(posedge i_aclk) disable iff (!i_arst_n) (wr_out_r != '1) && (rd_out_r != '1));
  // Outstanding write data stays within the counter.
  a_owed_range :
  assert property (@(posedge i_aclk) disable iff (!i_arst_n)
                   (owed_r != 8'sd127) && (owed_r != -8'sd128));
`endif

endmodule
