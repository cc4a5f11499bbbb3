// ecc_dec_driver: drives the input side of ard_ecc_dec. Lines are queued with push(); each is
// presented with its syndromes, expected address, marks and a running tag, and held until it is
// accepted (i_valid and o_ready at a clock edge). Between lines it inserts idle cycles with
// probability gap_pct (1..gap_max cycles each) and drives random values on every input while
// i_valid is low, including the marks, so that the decoder must sample the marks with the line.
// sample() runs after the inputs of a cycle have settled (falling edge) and reports the
// accepted line; drive() runs at the rising edge and sets the next cycle's inputs.
class ecc_dec_driver #(
  int unsigned NUM_DQ = 64,
  int unsigned DEV_W  = 4
);
  localparam int unsigned LINE_W = NUM_DQ * 8;
  typedef ecc_dec_vec#(NUM_DQ, DEV_W) vec_t;
  typedef virtual ecc_dec_if #(
    .LINE_W(LINE_W),
    .TAG_W(8)
  ) vif_t;

  vif_t        vif;
  vec_t        q[$];
  vec_t        cur;
  bit [7:0]    tag;
  int unsigned gap_pct;
  int unsigned gap_max;
  int unsigned gap_left;
  longint      last_accept;
  longint      accept_cycle;  // cycle of the last acceptance (valid when accepted is set)
  bit          accepted;
  vec_t        accepted_vec;
  bit [7:0]    accepted_tag;

  function new(vif_t v);
    vif = v;
    cur = null;
    tag = 8'd0;
    gap_pct = 0;
    gap_max = 0;
    gap_left = 0;
    last_accept = -1;
  endfunction

  function void push(vec_t v);
    q.push_back(v);
  endfunction

  function bit idle();
    return (cur == null) && (q.size() == 0);
  endfunction

  function void drive_idle_values();
    bit [LINE_W-1:0] d;
    for (int i = 0; i < int'(LINE_W); i += 32) d[i+:32] = $urandom();
    vif.i_valid    <= 1'b0;
    vif.i_data     <= d;
    vif.i_syndrome <= {$urandom(), $urandom()};
    vif.i_addr     <= $urandom();
    vif.i_mark     <= ard_pkg::dev_mark_t'($urandom());
    vif.i_tag      <= 8'($urandom());
  endfunction

  function void sample (longint cycle);
    accepted = 1'b0;
    if (cur != null && vif.i_valid === 1'b1 && vif.o_ready === 1'b1) begin
      accepted     = 1'b1;
      accepted_vec = cur;
      accepted_tag = tag;
      accept_cycle = cycle;
      last_accept  = cycle;
      cur          = null;
      tag++;
    end
  endfunction

  function void drive();
    ard_pkg::dev_mark_t m;
    if (cur == null && q.size() > 0) begin
      if (gap_left == 0 && gap_pct > 0 && $urandom_range(99) < gap_pct) begin
        gap_left = $urandom_range(gap_max, 1);
      end
      if (gap_left > 0) begin
        gap_left--;
      end else begin
        cur = q.pop_front();
      end
    end
    if (cur == null) begin
      drive_idle_values();
      return;
    end
    // Marks: the vector's marks; an unused mark carries a random device.
    m.valid  = cur.mvalid;
    m.dev[0] = cur.mvalid[0] ? 5'(cur.mdev[0]) : 5'($urandom());
    m.dev[1] = cur.mvalid[1] ? 5'(cur.mdev[1]) : 5'($urandom());
    vif.i_valid    <= 1'b1;
    vif.i_data     <= cur.data;
    vif.i_syndrome <= cur.syn;
    vif.i_addr     <= cur.addr;
    vif.i_mark     <= m;
    vif.i_tag      <= tag;
  endfunction
endclass
