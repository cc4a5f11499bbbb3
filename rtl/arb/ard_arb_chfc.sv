// ard_arb_chfc: flow control of one channel in the arbiter's grant stage.
// Function: decides whether the channel can take one more granted line, so that the decide
// stage never waits for it. Write-queue entries: a credit counter (WRQ_DEPTH), taken at the
// grant of a write to the channel, returned when the write merges or is dropped in stage D, and
// when an entry retires (entries are inserted only by the arbiter). Forward wait slots: a
// credit counter (FWD_WAIT_SLOTS), taken at the grant of every read to the channel, returned
// when the read is inserted into the read queue instead, and when a slot sends its forward.
// Read-queue entries: the queue also takes RMW and scrub reads, so the room for port reads is
// derived from its valid-entry count: a read is granted while valid entries + programmed
// reservations (rsv_rmw + rsv_scrub) + the channel's reads in stages C, R and D stay below
// RDQ_DEPTH (the read queue keeps the unused reservations free of port reads). Writes also need
// a write-buffer operation credit (ard_arb_opcred); the scheduler's admission throttle holds
// both kinds at the grant.
// Latency: o_rd_ok / o_wr_ok combinational from registered state and the stage valids.
// Handshakes: a read or write of the channel is granted only with o_rd_ok / o_wr_ok.
module ard_arb_chfc
  import ard_pkg::*;
#(
  parameter cfg_t        CFG        = CFG_SERVER_RDIMM,
  parameter int unsigned WAIT_SLOTS = 8
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  // Channel state
  input  logic                              i_admit_hold,  // scheduler's admission throttle
  input  logic [CFG.RQ_IDX_W:0]             i_rq_count,    // valid read-queue entries
  input  logic [4:0]                        i_rq_rsv,      // reserved read-queue entries
  input  logic                              i_op_cred_ok,  // write-buffer operation credit
  // Grants to the channel (takes)
  input  logic                              i_rd_gnt,
  input  logic                              i_wr_gnt,
  // The channel's reads in the compare, reduce and decide stages
  input  logic [2:0]                        i_rd_in_stage,
  // Returns
  input  logic                              i_rd_ins,      // read inserted into the read queue
  input  logic                              i_fwd_sent,    // a wait slot sent its forward
  input  logic                              i_wr_no_entry, // write merged or dropped in stage D
  input  logic                              i_wq_retire,   // write-queue entry freed
  // Grant conditions
  output logic                              o_rd_ok,
  output logic                              o_wr_ok,
  // Free credits (assertions)
  output logic [$clog2(CFG.WRQ_DEPTH+1)-1:0] o_wq_cred,
  output logic [$clog2(WAIT_SLOTS+1)-1:0]   o_fwd_cred
);

  localparam int unsigned RQ_SUM_W = CFG.RQ_IDX_W + 3;  // count + reservations + stages

  if (!cfg_ok(CFG) || (WAIT_SLOTS < 2)) begin : g_cfg_check
    $error("ard_arb_chfc: unsupported configuration or slot count");
  end

  logic wq_avail;
  logic fwd_avail;
  logic rq_room;

  ard_arb_credit #(
    .DEPTH(CFG.WRQ_DEPTH)
  ) u_wq_cred (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_take  (i_wr_gnt),
    .i_ret_a (i_wr_no_entry),
    .i_ret_b (i_wq_retire),
    .o_avail (wq_avail),
    .o_cred  (o_wq_cred)
  );

  ard_arb_credit #(
    .DEPTH(WAIT_SLOTS)
  ) u_fwd_cred (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_take  (i_rd_gnt),
    .i_ret_a (i_rd_ins),
    .i_ret_b (i_fwd_sent),
    .o_avail (fwd_avail),
    .o_cred  (o_fwd_cred)
  );

  // Read-queue room: the entries a port read may take, less the reads already on their way.
  // The count includes the RMW and scrub reads, so the reservations they already use are
  // counted twice: the check is conservative by those entries.
  always_comb begin : p_rq_room
    logic [RQ_SUM_W-1:0] used;
    used = RQ_SUM_W'(i_rq_count) + RQ_SUM_W'(i_rq_rsv) + RQ_SUM_W'($countones(i_rd_in_stage));
    rq_room = used < RQ_SUM_W'(CFG.RDQ_DEPTH);
  end

  assign o_rd_ok = !i_admit_hold && rq_room && fwd_avail;
  assign o_wr_ok = !i_admit_hold && wq_avail && i_op_cred_ok;

`ifndef SYNTHESIS
  a_rd_gnt_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_gnt |-> o_rd_ok);
  a_wr_gnt_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_gnt |-> o_wr_ok);
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rd_gnt && i_wr_gnt));
`endif

endmodule
