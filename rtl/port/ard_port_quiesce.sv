// ard_port_quiesce: quiesce gating of one AXI port, in the port clock domain.
// Function: the controller's quiesce level crosses into the port domain (ard_sync). While it
// is high, AWREADY and ARREADY are low (each address handshake is a transaction boundary),
// and WREADY goes low at the next write-burst boundary at which every accepted AW has its
// WLAST (W beats of accepted writes still flow, so no write is left half taken). When every
// channel is closed, o_quiet rises (crossed back into the controller domain). Release opens
// every channel at once and drops o_quiet.
// Latency: gating 2 port cycles after i_quiesce; o_quiet 3 port cycles + 2 controller cycles
// after the channels are closed.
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
  output logic o_gate_ax,       // AWREADY and ARREADY low
  output logic o_gate_w         // WREADY low
);

  localparam int unsigned OWED_W = 8;  // AWs without WLAST, or WLASTs ahead of their AW

  logic                     q_a;
  logic signed [OWED_W-1:0] owed_r;
  logic                     in_burst_r;
  logic                     quiet_a_r;

  ard_sync #(
    .WIDTH (1),
    .STAGES(2)
  ) u_sync_req (
    .i_clk   (i_aclk),
    .i_rst_n (i_arst_n),
    .i_d     (i_quiesce),
    .o_q     (q_a)
  );

  // W channel bookkeeping: +1 per AW, -1 per WLAST; a burst is open between its first beat
  // and its WLAST.
  always_ff @(posedge i_aclk) begin
    if (!i_arst_n) begin
      owed_r     <= '0;
      in_burst_r <= 1'b0;
      quiet_a_r  <= 1'b0;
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
      quiet_a_r <= q_a && o_gate_w;
    end
  end

  assign o_gate_ax = q_a;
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
  assert property (@(posedge i_aclk) disable iff (!i_arst_n) o_gate_ax |-> !i_aw_hs);
  a_no_w_gated :
  assert property (@(posedge i_aclk) disable iff (!i_arst_n) o_gate_w |-> !i_w_hs);
  // Outstanding write data stays within the counter.
  a_owed_range :
  assert property (@(posedge i_aclk) disable iff (!i_arst_n)
                   (owed_r != 8'sd127) && (owed_r != -8'sd128));
`endif

endmodule
