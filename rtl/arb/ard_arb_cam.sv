// ard_arb_cam: line-address compare of one request against every read- and write-queue entry
// of every channel.
// Function: rd_hits[c * RDQ_DEPTH + i] = read entry i of channel c is valid, holds the same
// line and does not retire in this cycle; wr_hits likewise for the write entries; wr_cand =
// the hit write entries that are the youngest of their line (one-hot or zero while each write
// queue keeps one youngest per line). With two channels the channel-select bit (CH_SEL_BIT,
// bit 31 of the controller line address) names the channel and every entry of channel c holds
// it equal to c: the entries are compared on the other 31 bits and qualified by one channel
// match per channel, so a line never hits an entry of the other channel.
// Latency: combinational; ard_arb registers the results (compare stage of its pipeline).
// Timing: a 31- or 32-bit equality per entry (XOR and an AND tree) in parallel for all
// entries (2 x 32 entries at server-ddr5, as many as the 64 of server-rdimm's queues).
// Handshakes: none.
module ard_arb_cam
  import ard_pkg::*;
  import ard_ecc_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  // Request line address
  input  line_addr_t                                    i_addr,
  // Read queue views and this cycle's retires (one-hot or zero per channel)
  input  logic       [CFG.NUM_CH-1:0][CFG.RDQ_DEPTH-1:0] i_rq_valid,
  input  line_addr_t [CFG.NUM_CH-1:0][CFG.RDQ_DEPTH-1:0] i_rq_addr,
  input  logic       [CFG.NUM_CH-1:0][CFG.RDQ_DEPTH-1:0] i_rq_retire,
  // Write queue views and this cycle's retires (one-hot or zero per channel)
  input  logic       [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0] i_wq_valid,
  input  line_addr_t [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0] i_wq_addr,
  input  logic       [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0] i_wq_youngest,
  input  logic       [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0] i_wq_retire,
  // Results
  output logic       [CFG.NUM_CH-1:0][CFG.RDQ_DEPTH-1:0] o_rd_hits,
  output logic       [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0] o_wr_hits,
  output logic       [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0] o_wr_cand
);

  localparam int unsigned NCH = CFG.NUM_CH;
  // Bits compared per entry: all 32 with one channel (bit 31 is then the reserved bit), all but
  // the channel-select bit with two.
  localparam logic [LINE_ADDR_W-1:0] CMP_MASK = (NCH > 1) ? ~(LINE_ADDR_W'(1) << CH_SEL_BIT) : '1;

  if (!cfg_ok(CFG) || (NCH > 2)) begin : g_cfg_check
    $error("ard_arb_cam: unsupported configuration");
  end

  logic [LINE_ADDR_W-1:0] req_bits;
  logic [NCH-1:0]         ch_match;  // the request's line belongs to channel c

  assign req_bits = i_addr;

  always_comb begin : p_ch_match
    for (int c = 0; c < NCH; c++) begin
      ch_match[c] = (NCH == 1) || (req_bits[CH_SEL_BIT] == c[0]);
    end
  end

  always_comb begin : p_rd_compare
    for (int c = 0; c < NCH; c++) begin
      for (int i = 0; i < CFG.RDQ_DEPTH; i++) begin
        o_rd_hits[c][i] = ch_match[c] && i_rq_valid[c][i] && !i_rq_retire[c][i]
                       && (((i_rq_addr[c][i] ^ req_bits) & CMP_MASK) == '0);
      end
    end
  end

  always_comb begin : p_wr_compare
    for (int c = 0; c < NCH; c++) begin
      for (int i = 0; i < CFG.WRQ_DEPTH; i++) begin
        o_wr_hits[c][i] = ch_match[c] && i_wq_valid[c][i] && !i_wq_retire[c][i]
                       && (((i_wq_addr[c][i] ^ req_bits) & CMP_MASK) == '0);
      end
    end
  end

  assign o_wr_cand = o_wr_hits & i_wq_youngest;

endmodule
