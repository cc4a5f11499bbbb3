// ard_sched_prio: priority picker of the scheduler over N queue entries (combinational).
// Function: grants the oldest starved requester; without one, the oldest urgent (high QoS)
// requester; without one, the oldest requester. The request vector is first narrowed to the
// highest class present (two OR reductions and a 3:1 select), then one age picker grants, so
// the depth is an OR tree, a select and one age picker.
// Latency: combinational. Handshakes: none; o_gnt is one-hot or zero, and one-hot whenever a
// request is present and i_older is a total order.
module ard_sched_prio #(
  parameter int unsigned N = 8
) (
  input  logic [N-1:0]         i_req,
  input  logic [N-1:0]         i_starved,
  input  logic [N-1:0]         i_urgent,
  input  logic [N-1:0][N-1:0]  i_older,
  output logic [N-1:0]         o_gnt,
  output logic [$clog2(N)-1:0] o_gnt_idx,
  output logic                 o_gnt_valid
);

  logic [N-1:0] req_starved;
  logic [N-1:0] req_urgent;
  logic [N-1:0] req_class;

  always_comb begin
    req_starved = i_req & i_starved;
    req_urgent  = i_req & i_urgent;
    if (req_starved != '0) begin
      req_class = req_starved;
    end else if (req_urgent != '0) begin
      req_class = req_urgent;
    end else begin
      req_class = i_req;
    end
  end

  ard_age_pick #(
    .N(N)
  ) u_pick (
    .i_req       (req_class),
    .i_older     (i_older),
    .o_gnt       (o_gnt),
    .o_gnt_idx   (o_gnt_idx),
    .o_gnt_valid (o_gnt_valid)
  );

endmodule
