// ard_apb_slave: APB4 completer protocol in the APB domain.
// Function: at the access phase (PSEL & PENABLE) of an idle slave the access (address, write,
// data, strobes, privilege) is handed to the request crossing; PREADY stays low until the
// response (read data, error) has come back through the response crossing, then PREADY is
// high for one cycle with PRDATA and PSLVERR. The register decode and every access rule are
// applied in the controller domain (ard_regfile).
// Latency: 1 cycle to the request crossing, then the two crossings and the register file.
// Handshakes: APB4; request valid/ready into ard_bundle_cdc; response as a one-cycle pulse.
module ard_apb_slave
  import ard_pkg::*;
  import ard_csr_pkg::*;
(
  input  logic                    i_pclk,
  input  logic                    i_prst_n,
  // APB4
  input  logic [  APB_ADDR_W-1:0] i_paddr,
  input  logic                    i_psel,
  input  logic                    i_penable,
  input  logic                    i_pwrite,
  input  logic [  APB_DATA_W-1:0] i_pwdata,
  input  logic [APB_DATA_W/8-1:0] i_pstrb,
  input  logic [             2:0] i_pprot,
  output logic [  APB_DATA_W-1:0] o_prdata,
  output logic                    o_pready,
  output logic                    o_pslverr,
  // Request to the controller domain
  output logic                    o_req_valid,
  input  logic                    i_req_ready,
  output reg_addr_t               o_req_addr,
  output logic                    o_req_write,
  output reg_data_t               o_req_wdata,
  output reg_strb_t               o_req_strb,
  output logic                    o_req_priv,   // PPROT[0]: privileged access
  // Response from the controller domain
  input  logic                    i_rsp_valid,
  input  reg_data_t               i_rsp_rdata,
  input  logic                    i_rsp_slverr
);

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,  // waiting for an access phase
    ST_WAIT = 2'd1,  // request sent, response outstanding
    ST_DONE = 2'd2   // PREADY high for this cycle
  } state_e;

  state_e    state_r;
  state_e    state_nxt;
  reg_data_t prdata_r;
  logic      pslverr_r;
  logic      access;

  assign access      = i_psel && i_penable;
  assign o_req_valid = (state_r == ST_IDLE) && access;
  assign o_req_addr  = i_paddr;
  assign o_req_write = i_pwrite;
  assign o_req_wdata = i_pwdata;
  assign o_req_strb  = i_pwrite ? i_pstrb : '0;
  assign o_req_priv  = i_pprot[0];

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: if (o_req_valid && i_req_ready) state_nxt = ST_WAIT;
      ST_WAIT: if (i_rsp_valid) state_nxt = ST_DONE;
      ST_DONE: state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_pclk) begin
    if (!i_prst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Response data: captured on the response pulse, presented with PREADY.
  always_ff @(posedge i_pclk) begin
    if (i_rsp_valid) begin
      prdata_r  <= i_rsp_rdata;
      pslverr_r <= i_rsp_slverr;
    end
  end

  assign o_pready  = state_r == ST_DONE;
  assign o_prdata  = o_pready ? prdata_r : '0;
  assign o_pslverr = o_pready && pslverr_r;

`ifndef SYNTHESIS
  // APB4: the completer sees PENABLE only with PSEL, and the requester holds the access
  // signals while PREADY is low.
  a_access_stable :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n)
    access && !o_pready |=> access && $stable(
      {i_paddr, i_pwrite, i_pwdata, i_pstrb, i_pprot}
  ))
  else $error("ard_apb_slave: APB access changed before PREADY");
  // A response comes only while one is outstanding.
  a_rsp_expected :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n) i_rsp_valid |-> state_r == ST_WAIT)
  else $error("ard_apb_slave: response without a request");
  a_pready_in_access :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n) o_pready |-> access)
  else $error("ard_apb_slave: PREADY outside an access phase");
`endif

endmodule
