===========================================
ECC codec (rtl/ecc)
===========================================

Function
========

``ard_ecc_enc`` computes the eight check symbols CB0..CB7 of a line; ``ard_ecc_syn`` computes the
eight syndromes S1..S8 of a received line with the expected line address folded in;
``ard_ecc_dec`` (with ``ard_ecc_dec_bm``, ``ard_ecc_dec_chien`` and ``ard_ecc_dec_fo``) corrects
and classifies the lines, after the syndromes, in DRAM return order (section "Correcting
decoder" below). Both
implement the code of the architecture specification, section "The line and the codeword":
GF(2^8) with primitive polynomial x^8+x^4+x^3+x^2+1, alpha = x, generator roots
alpha^1..alpha^8, shortened systematic RS(CODE_N, CODE_N-8) with CODE_N = 76 (server-rdimm) or
44 (automotive-x8).

Positions (powers of x): CBk at k, DQ pin i at 8+i, address byte Aa (A0 = line-address bits
7:0) at NUM_DQ+8+a. The symbol of a pin is its 8 beats, bit b = beat b, which is line bit
``b*NUM_DQ + pin``. Address symbols are never transmitted; with ``i_fold_en`` low they are zero.

Constant functions (``ard_ecc_pkg``)
====================================

All field constants are computed at elaboration; no table is typed in.

* ``gf_mul``, ``gf_pow``, ``gf_alpha_pow``, ``gf_xtime``, ``gf_exp_table``: field arithmetic.
* ``gen_poly``: coefficients of g(x) = (x - alpha^1)...(x - alpha^8) (monic).
* ``gf_mul_matrix(c)``: the 8x8 binary matrix of multiplication by the constant c.
* ``enc_col_table``: for every message position p and symbol bit b, the 64 check bits flipped by
  that bit: alpha^b * (x^p mod g(x)), with x^p mod g(x) stepped from p = 0.
* ``syn_col_table``: for every position p and bit b, the 64 syndrome bits flipped:
  alpha^(j*p + b) for j = 1..8.
* ``row_data``, ``row_addr``, ``row_check``: the transposed masks, one per output bit.
* ``enc_addr_complement``: the check-bit change caused by complementing all 32 folded address
  bits; the write path XORs it onto the check symbols of a poisoned line.

Interfaces
==========

Both modules take ``i_valid`` with the line (``i_data`` in line layout), the address
(``line_addr_t``) and ``i_fold_en``; the syndrome unit also takes the received check symbols
(``i_check[k]`` = CBk). Outputs: ``o_valid`` and ``o_check[k]`` = CBk, or ``o_syndrome[j-1]`` =
S_j and ``o_nonzero``. No backpressure.

Pipeline and latency
====================

One registered stage each. Every output bit is one XOR tree over the inputs its mask selects:
about 270 inputs for a check bit and about 300 for a syndrome bit at server-rdimm, 9 levels of
2-input XOR; ``o_nonzero`` adds a 64-input OR (3 levels). Output data registers have an enable
(``i_valid``) and no reset; ``o_valid`` is reset.

The write path calls the encoder with the address to fold (complemented for a poisoned line);
the read return path calls the syndrome unit in its capture stage beside the data move.

Decisions where the specification was silent
=============================================

* The masks are held in a column table (position x bit -> 64 outputs) and transposed per output
  bit; this keeps the elaboration-time evaluation within the default step limits of the lint
  tools.
* With ``i_fold_en`` low the syndrome unit treats the address symbols as zero, so the encoder and
  syndrome unit must agree on ``addr_fold_en``.

Verification
============

A scratch bench (not committed) compares both modules, in both configurations, with a
bit-serial reference written independently of the package: LFSR division by g(x) fed highest
position first, and Horner evaluation of r(alpha^j); field multiplication there is MSB-first
shift-and-add. 3,000 random lines with random addresses and fold settings, with single-bit data,
check-bit and address errors and random single-symbol errors: all outputs match, codewords give
zero syndromes and every injected error gives nonzero syndromes. The committed unit testbench
and the galois package vectors are written separately from the specification.

Correcting decoder (ard_ecc_dec)
================================

Modules
-------

=========================  ==================================================================
module                     role
=========================  ==================================================================
``ard_ecc_dec``            line FIFO, bypass, marks and erasure locator (stage E0), modified
                           syndromes and residual check (ET), stage control, output
``ard_ecc_dec_bm``         key equation: reformulated inversionless Berlekamp-Massey, two
                           iterations per cycle, multi-cycle
``ard_ecc_dec_chien``      errata evaluator and degree check (C1), parallel Chien search (C2)
``ard_ecc_dec_fo``         error values (Forney) and classification, combinational
=========================  ==================================================================

Interface
---------

The port list is fixed (``i_valid``/``o_ready``, ``i_data``, ``i_syndrome``, ``i_addr``,
``i_mark``, ``i_tag``; ``o_valid``/``i_ready``, ``o_data``, ``o_class``, ``o_addr_rx``,
``o_err_pos``, ``o_err_num``, ``o_err_dev``, ``o_mark_used``, ``o_syndrome``, ``o_tag``).
``o_ready`` depends on registered state only (line-FIFO room and stage E0 free), never on
``i_ready`` or on the input line, so a caller may make ``i_valid`` depend on ``o_ready`` and
``i_ready`` depend on ``o_class``/``o_tag``. The output holds while ``i_ready`` is low.

Structure
---------

Every accepted line gets an entry of the line FIFO (8 entries of flops: data, address,
syndromes, tag, result fields). A line with nonzero syndromes also enters the decode pipeline,
which carries only the syndromes, the marks and the entry index; the data never moves through
the pipeline. The pipeline's last stage writes its result into the line's entry (corrections
XORed onto the stored data and address, class and report fields). The FIFO head leaves when it
is clean or decoded. A clean line that finds the decoder empty goes from input to output in the
same cycle (bypass); when it is not taken it is kept in the FIFO and offered again.

The decode pipeline is in order and never stalls behind the output (its results land in their
entries), so only the key-equation stage holds lines behind it.

====  ========================================================================================
E0    marks: mark *k* is applied when valid and its device index is below ``NUM_DEV``; at x8
      only mark 0; a second mark naming the first one's device is ignored. Erasure locator
      Gamma = Gamma_a x Gamma_b, each the constant locator of one marked device (product of
      (1 + alpha^p x) over its positions, a table indexed by the device), 1 when unused: 25
      general multiplies at x4, none at x8. f = 4 per x4 mark, 8 for the x8 mark.
ET    modified syndromes T = Gamma S mod x^8 (36 general multiplies); residual = any of
      T_f..T_7 nonzero (none at f = 8).
BM    loaded from ET with d = theta = (T_f, .., T_7, 0..), lambda = b = Gamma, gamma = 1, k = 0,
      and 8 - f iterations when f = 0 or the residual is nonzero (slow path), none for erasures
      only (the stage then holds Gamma for one cycle). A line without marks loads straight
      from E0 (d = S, lambda = 1) when ET is empty. Two iterations per cycle, the first two in
      the load cycle. Result: the errata locator Lambda = sigma x Gamma (not monic).
C1    Omega = Lambda S mod x^8 (36 general multiplies), degree of Lambda (highest nonzero
      coefficient) and the capacity check deg <= 4 + f/2 (2e + f <= 8).
C2    at every position p = 0..CODE_N-1 (76 or 44, all in parallel): Lambda_odd(alpha^-p),
      the root test Lambda_even = Lambda_odd, and alpha^-p Omega(alpha^-p); each term a
      constant multiplier, one XOR tree per output bit. Beside it, the located device: the
      highest device with a root outside the marked devices.
FO    values e_p = alpha^-p Omega(alpha^-p) / Lambda_odd(alpha^-p) (Forney with first root
      alpha^1, since Lambda'(X^-1) = X Lambda_odd(X^-1)), computed only where they are
      delivered: the positions of the located device and of each marked device (selected by
      device index) and the four address positions, each by a 256-entry inverse table and one
      general multiply (16 dividers at x4, 20 at x8). A located value is zero exactly when
      alpha^-p Omega(alpha^-p) is (Lambda_odd is nonzero at a simple root), so the zero test
      needs no division. Root count, position sets, class, corrections; written into the entry
      at the end of the cycle.
====  ========================================================================================

The key equation uses the reformulated inversionless Berlekamp-Massey recursion, where the
discrepancy is the constant term of a discrepancy polynomial updated beside the locator:
with delta = d[0],
d'[i] = gamma d[i+1] + delta theta[i], lambda' = gamma lambda + delta x b; when delta is nonzero
and k >= 0: theta' = d/x, b' = lambda, gamma' = delta, k' = -k-1; otherwise theta' = theta,
b' = x b, k' = k+1. Loading lambda = b = Gamma and d = theta = T shifted down by f makes it an
errors-and-erasures decoder (every lambda stays a multiple of Gamma, so the erasure positions
are always roots). No division is needed before the Forney stage, and no divide operator is
used anywhere: the only inverse is the table of C2/FO.

Per-cycle budget
----------------

Estimated logic levels (2-input gates) per stage, for 2500 ps at the ASAP7 slow corner
(about 40 to 48 such levels fit a cycle, from the syndrome unit's measured paths). A general
GF(2^8) multiply is one AND level and a 3-level XOR tree after a 3-level linear pre-map of one
operand (about 7 levels); a constant multiply is one XOR tree per bit.

=====  ===========================================================================  ========
stage  critical path                                                                levels
=====  ===========================================================================  ========
E0     input, device table select (5), Gamma_a x Gamma_b (7 + 3), E0 registers        ~15
ET     T = Gamma S: multiply (7) + XOR tree of up to 8 products (3)                   ~10
BM     load select (2) + two iterations, each multiply (7) + add (1) + select (1),
       plus buffering of delta's fanout (2 x 3)                                       ~26
C1     Omega: multiply (7) + tree (3); degree priority and compare in parallel        ~10
C2     buffering of the coefficients to 76 positions (4) + constant-multiply trees
       over 72 or 64 bits (6) + root comparison (4)                                   ~14
FO     device select (5) + inverse table (~8) + multiply (7) + per-position slot
       select (3) + entry write (2); class: address values (15) + 0xFF test (3) +
       class (5); the 76-bit root count beside it (~18)                               ~25
out    FIFO head select (3:1 of 8 entries) or bypass; clean test of the syndromes
       (3)                                                                          ~8
=====  ===========================================================================  ========

These are estimates. Measured (doc/units/synthesis.rst, server-rdimm, before placement): no
negative slack at 2500 ps; worst register-to-register path 1144.7 ps of slack (27 levels, C2 to
the line FIFO through FO), worst input path 1117.4 ps (E0); 106,132 cells, 7,883 registers.

Latency and throughput
----------------------

Cycles added to a line compared with a clean line at the same place, no older line in the
decoder (measured in the scratch bench, below):

=========================================  =========  ==========================================
line                                       added      throughput
=========================================  =========  ==========================================
clean (all syndromes zero)                 0          one per cycle
erasures only (marks, residual zero)       6          one per cycle (E0, ET, BM, C1, C2, FO)
slow path with one x4 mark (f = 4)         7          one per 2 cycles (4 iterations)
slow path without marks (f = 0)            8          one per 4 cycles (8 iterations)
=========================================  =========  ==========================================

A line in the slow path holds the lines behind it (they wait in the line FIFO, clean ones
included, because lines leave in the order they entered). Once it has left, the clean lines
behind it leave one per cycle from the FIFO; decoded lines behind it follow at the rate of
their own path. Several lines are in flight: up to one in each of E0, ET, BM, C1, C2, and up to
8 in the FIFO. ``o_ready`` falls when the FIFO is full or when E0 holds a line that cannot
move on (ET full and the BM stage busy); the caller keeps the lines meanwhile (in the read
return path, the holding FIFO).

Correction policy as implemented
--------------------------------

With E = the roots of Lambda outside the erasure positions and f the erasure positions of the
applied marks:

=====  ============================================================================  ==========
order  condition                                                                     class
=====  ============================================================================  ==========
1      all syndromes zero                                                            ERR_NONE
2      deg Lambda > 4 + f/2, or roots at positions 0..CODE_N-1 not equal to          ERR_UE
       deg Lambda, or a located position of E with a zero value
3      E is exactly the four address positions, all four values 0xFF, and no other   ERR_POISON
       position (erasures included) has a nonzero value
4      any position of E is an address position                                      ERR_ADDR
5      E within one device (check-symbol positions count for the device holding the  ERR_CE
       check pins), or E empty with marks applied (erasure-only correction)
6      otherwise (E in two or more devices, or E empty without marks)                ERR_UE
=====  ============================================================================  ==========

* ``o_data``: corrected for ERR_CE (values XORed at the located data positions and the erasure
  positions; check-symbol positions need no change); received otherwise.
* ``o_addr_rx``: ``i_addr`` XOR the values at A0..A3 for ERR_ADDR and ERR_POISON; ``i_addr``
  otherwise.
* ``o_err_pos``: for ERR_CE, ERR_ADDR and ERR_POISON the positions with a nonzero value (located
  errors and erasure positions whose symbols changed); zero for ERR_NONE and ERR_UE.
  ``o_err_num`` counts its bits (at most 8).
* ``o_err_dev``: for ERR_CE the device of E; for an erasure-only correction the marked device
  whose symbols changed (mark 0 when both did); zero otherwise.
* ``o_mark_used``: the marks applied to a decoded line; zero for a clean line (no decode).
* With f = 8 there is no residual check: any nonzero syndrome pattern is solved into the
  marked positions (a pattern outside them is miscorrected: outside the policy).

Mark sampling
-------------

The decoder samples ``i_mark`` in the cycle it accepts a line (``i_valid`` and ``o_ready``) and
computes the erasure locator from that value in the same cycle (stage E0). The sampled marks
travel with the line to the last stage, where the erasure positions and ``o_mark_used`` are
decoded from the same copy, so a change of the marks never splits a line: a line uses either
the old or the new marks in every stage. A device marked between a read's issue and its decode
is therefore applied to that read if the mark is set no later than the cycle the line enters the
decoder; a mark set later applies from the next line on. Clean lines do not use marks.

Decisions where the specification was silent
---------------------------------------------

* The line FIFO holds 8 lines (flops, about 6,000 bits with the read return path's tag), the
  depth that lets the erasure path run at one line per cycle with its 6-cycle latency.
* Values are computed only at the positions whose correction can be delivered (a CE line has
  its located errors in one device besides the marked ones) and at the address positions;
  every other position needs only the zero test of the evaluator. This cuts the inverse tables
  from one per data position (68 at server-rdimm) to 16.
* The root count is compared with the actual degree of Lambda (highest nonzero coefficient).
* Without marks, a line with nonzero syndromes and no located error is ERR_UE.

Verification of the decoder
---------------------------

Scratch bench (not committed, in the build folder): a Python script draws random lines of both
configurations, encodes them with the galois package's systematic RS(255, 247) encoder
(shortened, address folded), injects errors per scenario (clean; 1..(8-f)/2 symbol errors in
one unmarked device; erasure-only with 1 or 2 marks; address errors; poison; one error in each
of two devices; 3 to 9 random symbol errors) and writes the received line, syndromes, marks,
the expected class and the expected line and address. In-policy scenarios take their expected
class and data from the injected pattern (galois codeword); beyond-policy ones from a
throwaway Python model of the same algorithm. A SystemVerilog bench drives ``ard_ecc_dec`` of
both configurations with random input gaps and random ``i_ready`` and checks class, data,
received address, syndromes, order and ``o_err_num``. Runs: 1,500 random lines per configuration
with backpressure, 0 mismatches; 300 erasure-only lines per configuration back to back, 0
input stall cycles (one line per cycle); 200 slow-path lines without marks back to back, one
line per 4 cycles; isolated lines: latencies 0 / 6 / 7 / 8 as in the table above. The committed
unit testbench of the decoder is written separately from the specification.

Committed unit test, run with ``python3 dv/run_tests.py --build build --jobs 3 --only
unit.ecc_dec`` (seeds 1, 5, 29; 1,020 vectors at server-rdimm, 720 at automotive-x8, every one
checked in the random phase and some again in the latency and throughput phases): all pass,
0 mismatches in class, data, received address, positions, count, device, marks used,
syndromes and order. Added cycles measured there (output transfer minus acceptance, one line in
an empty decoder, ``i_ready`` high):

===========================  ====================  ====================
line                         server-rdimm          automotive-x8
===========================  ====================  ====================
clean                        0                     0
erasures only                6                     6
slow path, corrected         7 to 8 (mean 7.5)     8
slow path, UE                7 to 8                8
===========================  ====================  ====================

Acceptance: erasure-only lines back to back one per cycle; slow-path lines back to back at most
4 cycles apart (mean 3.2 at server-rdimm, where lines with one mark take 2, and 3.9 at
automotive-x8). Up to 8 lines in flight.

Decisions reconciled with the verification
------------------------------------------

The decoder and its testbench, galois generator and C++ model were written apart from the
policy text. Where the text leaves a choice, the following holds in all four (the unit
testbench checks each):

* ``o_err_pos`` / ``o_err_num``: the positions with a nonzero correction (located errors and
  erasure positions whose symbols changed); the interface's "corrected or located" is read as
  "corrected with a nonzero value", since a located position with a zero value is UE.
* ``o_err_dev`` for an erasure-only CE: the first applied mark whose device's symbols changed
  (the error log counts no CE of a marked device, so this only names the device in the log).
* ``o_mark_used`` is zero for a clean line: no erasure is applied when nothing is decoded.
* A mark is applied when valid and naming a device of the channel (a larger index is ignored);
  a second mark naming the first one's device is ignored; at automotive-x8 mark 1 is ignored
  (one x8 mark is the 8 erasures the code has). The error log never produces these inputs.
* The capacity and root-count checks use the locator's degree (highest nonzero coefficient),
  the policy's wording; the C++ model compared the root count with the Berlekamp-Massey
  register length before and now uses the degree as well. The two differ only beyond capacity.
* Without marks, nonzero syndromes with nothing located are UE (the policy's CE needs a located
  error or a mark).
* At automotive-x8 a whole unmarked device (8 symbol errors) is beyond the capacity (e = 8 > 4),
  so it is not corrected; ``rd_fault`` uses four pins of one x8 device instead.
* Beyond capacity the testbench requires the policy's exact decoding of the received word (the
  galois result classified by the policy), and counts the miscorrections.

Limitation of the code: 8 erasures
----------------------------------

With f = 8 (two x4 marks, or the one x8 mark) there are no check symbols left to test: the
erasure path solves any nonzero syndrome pattern into the marked devices' positions and reports
CE. A read that returns another line (a column or row address error on the RD), a poisoned line,
or any error in an unmarked device on such a channel is therefore answered OKAY with wrong data
(silent data corruption). This is outside the policy's capacity (2e + f <= 8 with e = 0), but it
is a real limitation: once a channel has its full set of marks, address folding no longer
detects wrong-line reads there, and at automotive-x8 one marked device is enough. The unit
testbench counts and prints these cases (``MISCORRECTIONS with 8 erasures``: all of its f = 8
vectors with errors outside the marks and, at x8, all poisoned lines read with the mark, are
miscorrected). The decoder keeps this capability (a dead device in a marked set is still
corrected); what keeps the block out of the state unless software chooses it is the error
log's margin policy (doc/units/scrub.rst, "Margin policy"): a mark set without margin is
applied only with DEV_MARK_CTRL.nomargin_en, threshold marking stops at the last mark that
leaves margin and reports the refusal, and the state is reported while in force
(DEV_MARK_MARGIN, IRQ_DEGRADED, fault source ``dev_degraded``). Before that policy, threshold
marking (ECC_CTRL.ce_threshold, 16 by default) reached the state by itself: in ``rd_fault`` at
automotive-x8 a device was marked after its CEs and a later four-pin fault in another device
was answered OKAY with wrong data. The coverage in each marking state is tabulated in
doc/units/safety.rst, "Diagnostic coverage and device marking"; ``ecc_margin`` tests the
policy at the top level.

DDR5 codeword (server-ddr5)
===========================

Shape and layout
----------------

At server-ddr5 a line is one BL16 burst of one 40-bit subchannel of x4 devices (32 DQ and 8 CB
pins, ten devices): 64 bytes, line bit ``beat * 32 + dq`` for beats 0..15. It carries two
codewords, each of the automotive-x8 code shape (32 data symbols, 8 check symbols, 4 folded
address symbols, CODE_N = 44, positions CBk at k, DQ\ *i* at 8+i, A\ *a* at 40+a):

=========  ========================  ===============================================
codeword   beats                     line bits, check symbols
=========  ========================  ===============================================
0          0-7                       255:0; bit *b* of CB\ *k* is the pin on beat *b*
1          8-15                      511:256; bit *b* of CB\ *k* is the pin on beat 8+b
=========  ========================  ===============================================

Device *d* is pins 4d..4d+3 of DQ0..DQ31, CB0..CB7 in both codewords: an x4 device is four
symbols of each codeword, corrected without marking; one marked device leaves margin for two
more symbol errors per codeword; two marks are the no-margin case ("Limitation of the code: 8
erasures" above applies to each codeword).

Folded address (32 bits, ``ard_ecc_pkg`` ``DDR5_CW_*`` and ``ddr5_fold_addr``; the line
address type is ``ard_ddr5_pkg::ddr5_line_addr_t``):

=========  =======================================================================
bits       field
=========  =======================================================================
6:0        column C10..C4 (C3..C0 are zero for BL16)
23:7       row R16..R0
25:24      bank address BA1..BA0
28:26      bank group BG2..BG0
29         rank
30         subchannel
31         half index: 0 in a line address; *h* in the address folded into codeword *h*
=========  =======================================================================

The address folded into codeword *h* is the line address with *h* in bit 31, complemented for a
poisoned line (so both codewords of a poisoned line reconstruct their complemented address:
POISON). Symbol A3 (bits 31:24) holds the half index and the subchannel bit, so:

* a half read in the place of the other (halves swapped) differs in bit 31 of both codewords'
  address: both are ADDR, the reconstructed address shows bit 31 inverted;
* a line of the other subchannel (same coordinates) differs in bit 30: both ADDR;
* a line of another address is ADDR in both codewords, as in DDR4.

The layout decision (row width, one rank bit) is in the architecture page, section "DDR5 line
and codewords". ``ddr5_fold_layout_ok`` checks at elaboration that the fields tile the 32 bits
and ``ard_ddr5_pkg::ddr5_line_addr_ok`` that the struct agrees with the constants.

Configuration package (``ard_ddr5_pkg``)
----------------------------------------

``ddr5_cfg_t`` holds the server-ddr5 figures (four 256-bit ports, two subchannels of 32 DQ + 8
CB pins, x4 devices, two ranks, 8 bank groups of 4 banks, BL16, 32-entry read and write queues
per subchannel, 64 reads and 32 writes outstanding per port) and the fields derived from them
(pins, devices, banks per rank, codewords per burst, line and codeword widths, the 320-bit DFI
data of a subchannel per controller cycle, index widths); ``make_ddr5_cfg`` fills them,
``CFG_SERVER_DDR5`` is the shipped set, and ``ddr5_cfg_ok`` (called by every DDR5 codec unit at
elaboration) checks every field: the codeword shape (32 data pins, 8 check pins, x4, BL16 =
two codewords), the fields that the line-address layout can hold (ranks, bank groups, banks),
the queue and transaction limits, and that the derived fields are consistent.
``cfg_t`` of ``ard_pkg`` is unchanged. The codec cells take a ``cfg_t``; ``ddr5_cw_cfg`` gives
the one of a codeword (32 data pins, x4; its other fields copy the configuration's figures so
that ``cfg_ok`` accepts it).

Units
-----

=======================  ====================================================================
module                   role
=======================  ====================================================================
``ard_ecc_enc_ddr5``     one ``ard_ecc_enc`` (32-pin shape) time-shared over the two halves:
                         one codeword per cycle with its half index, ``i_poison`` folds the
                         complemented address; check symbols and ``o_half`` one cycle later
``ard_ecc_syn_ddr5``     one ``ard_ecc_syn`` time-shared over the two halves as the read
                         capture delivers them (half 0, then half 1); half 0's syndromes held
                         until half 1's; the line leaves with both, registered at the end of
                         its half-1 cycle; ``o_order_err`` for a half 1 without a held half 0
                         (with the line) or a half 0 meeting a held one (alone; both halves
                         0 are dropped, so neither is paired with the wrong half 1)
``ard_ecc_dec_ddr5``     two ``ard_ecc_dec`` (32-pin x4 shape), one per codeword, accepting
                         and delivering the same lines together; line class the worse of the
                         two; per-codeword report fields; the marks sampled once per line
=======================  ====================================================================

Decision: two decoders rather than one time-shared over two cycles. A clean line would fit a
time-shared decoder (one codeword per cycle is the burst rate), but a failed device corrupts
both codewords of every line it touches: time-shared, such lines would take the slow path one
codeword after the other, a line every 8 cycles and up to 12 added cycles, outside the
architecture's slow path (at most 8 added cycles, a new line at least every 4 cycles). With
two decoders both codewords are decoded in parallel and the line meets both figures. The
encoder and the syndrome unit are time-shared: they have no slow path, and one codeword per
cycle is the subchannel's rate (a BL16 burst fills two controller cycles).

Interfaces
----------

* Encoder: ``i_valid``, ``i_half``, ``i_data`` (256 bits, the half's beats), ``i_addr`` (line
  address, bit 31 ignored), ``i_poison``, ``i_fold_en``; ``o_valid``, ``o_half``, ``o_check``.
  No backpressure.
* Syndrome unit: ``i_valid``, ``i_half``, ``i_data``, ``i_check``, ``i_addr`` (expected line
  address), ``i_fold_en``; ``o_valid`` (one per line), ``o_syndrome[h]``, ``o_nonzero[h]``,
  ``o_order_err``. No backpressure. The data move is the caller's (the capture registers the
  two halves beside it, as in DDR4).
* Decoder: ``i_valid``/``o_ready``, ``i_data`` (512 bits), ``i_syndrome[h]``, ``i_addr``,
  ``i_mark``, ``i_tag``; ``o_valid``/``i_ready``, ``o_data`` (both halves corrected for CE),
  ``o_class`` (the worse), ``o_worse_half``, and per codeword ``o_cw_class``, ``o_addr_rx``
  (the reconstructed folded address, bit 31 the half index seen), ``o_err_pos``,
  ``o_err_num``, ``o_err_dev``, ``o_mark_used``, ``o_syndrome``; ``o_tag``. ``o_ready`` is
  the AND of the two decoders' (registered state only); both take a line only together, and
  the line leaves when both offer it; ``o_valid`` does not depend on ``i_ready``. Codeword 0
  carries the tag and both a sequence bit that toggles per line (asserted equal at the
  output). The two line FIFOs push and pop together (a bypass happens only when both decoders
  are empty and both codewords are clean, otherwise both push), so they hold the same lines.

Latency and throughput
----------------------

================================  ==============================  ===========================
line                              added cycles (decoder)          throughput
================================  ==============================  ===========================
both codewords clean              0 (bypass in both)              one line per cycle
erasures only in one or both      6                               one line per cycle
slow path in one or both          7 (one mark) or 8               a line every 2 or 4 cycles
================================  ==============================  ===========================

A line whose codewords take different paths leaves with the slower; lines behind it wait in
the line FIFOs as in DDR4. The syndromes of a line are registered at the end of the cycle of
its half 1 (the cycle its last data arrives), as a DDR4 line's at the end of its capture
cycle, so a clean line adds no cycle to the read path. The read return path delivers one line
per two cycles per subchannel, so the decoder's one line per cycle leaves margin to drain the
line FIFOs after a slow-path line.

Verification of the DDR5 codeword
---------------------------------

``dv/model/gen_ddr5_vectors.py`` (galois; ``make vectors`` writes and ``make vectors-check``
compares ``dv/tests/cases/ddr5_cw.txt``) draws 104 encoder records and 339 received lines
(kinds in doc/testplan.rst, "Unit test dv/unit/ecc_ddr5"); each half is decoded by the galois
decoder with erasures and classified by the policy, with the assertion that inside the policy
galois returns exactly the injected pattern. The C++ model's ``Ddr5Codec`` (two halves of the
model's own codec, the fold, the class order and the subchannel mapping) is checked against the
same file at the start of the unit test. The unit test ``dv/unit/ecc_ddr5`` runs the three cells
side by side; run with ``python3 dv/run_tests.py --build build --jobs 2 --build-jobs 2 --only
unit.ecc_ddr5`` (seeds 1, 5, 29), tree of commit ``c43fa30``: all pass, 0 errors; the model's
self-check 443 records, 0 failing; per seed 416 encoder codewords, 405 syndrome lines (two
capture order faults seen) and 541 decoder lines checked. Figures (the same in all three seeds
unless given per seed):

=========================================================  ===================================
measure                                                    result
=========================================================  ===================================
encoder, halves back to back                               208 codewords in 209 cycles
syndrome unit, halves back to back                         64 lines in 129 cycles
decoder added cycles, clean line                           0
decoder added cycles, erasure path                         6
decoder added cycles, slow path corrected                  7 to 8 (mean 7.88 / 7.82 / 7.91)
decoder added cycles, slow path UE                         8
decoder acceptance, clean and erasure-path lines           one per cycle
decoder acceptance, slow-path lines                        largest gap 4 (mean 3.26 / 3.38 /
                                                           3.26)
lines in flight                                            at most 8
miscorrections in lines beyond the capacity                0 (both codewords of 62 or 64 checks)
=========================================================  ===================================

No planted fault is in the project's mutant table for these cells. Three one-line faults were
applied to copies of the tree and run against ``unit.ecc_ddr5.s1`` (results in the next
paragraph): the line class by the enum's numeric order instead of the severity order, the
syndrome unit folding half index 0 into both halves, and the second decoder expecting half
index 0. All three fail the test: the first on the lines whose codewords are POISON and ADDR
(line class and worse half), the second on the syndromes of every half 1, the third on the
reconstructed address of codeword 1 (on every line, clean ones included) and on swapped halves.

Time-shared decoder: built, measured, not kept
----------------------------------------------

One ``ard_ecc_dec`` per subchannel taking the two codewords of a line in turn (codeword 0 in
the line's acceptance cycle, codeword 1 from a register in the next free cycle, a pairing
register for codeword 0's result, the line leaving with codeword 1's) was built to halve the
decoder area (commits ``84b8b96`` to ``d4fa14b`` of its branch) and measured with
``python3 dv/run_tests.py --build build --jobs 2 --build-jobs 2 --tier full --only
unit.ecc_ddr5`` (seeds 1, 5, 29). Every data, class and report check passed (541 decoder lines
a seed, no miscorrection), but the unit test failed in every seed on three of the
architecture's decode figures that it checks:

=========================================================  ===================================
measure                                                    time-shared decoder (limit)
=========================================================  ===================================
added cycles, clean line                                   0 (0)
added cycles, erasure path (both codewords)                7 (at most 8)
added cycles, slow path in one codeword, no mark           9 (at most 8: missed)
added cycles, slow path in one codeword, one mark          8
added cycles, slow path in both codewords, no mark         12 (at most 8: missed)
acceptance, erasure-path lines back to back                one per 2 cycles (one per cycle:
                                                           missed)
acceptance, slow-path lines                                largest gap 8 (at most 4: missed)
=========================================================  ===================================

The second codeword waits for the first on the slow path (the key-equation stage takes a
codeword every 4 cycles without a mark), and a failed device that is not yet marked puts both
codewords of every line it touches on the slow path. The figures are the architecture's, and
the unit test passed with the two decoders, so the two decoders per subchannel stay; the area
(152,359 cells per pair before placement, below) stays a listed weakness. A decoder that meets
the figures with less area needs a second slow path only (the syndrome, erasure and
correction stages shared), which was not built.

Synthesis of the DDR5 codeword cells
------------------------------------

Each cell alone at server-ddr5, ``syn/run_unit.sh <cell> server_ddr5`` on a snapshot of the RTL
of commit ``8547479`` (the RTL is unchanged since but for comments), with the configuration
given on the command line (``ARD_MAKE_ARGS=ARD_CFG_server_ddr5=ard_ddr5_pkg::CFG_SERVER_DDR5``)
and an empty placeholder for the server-ddr5 top wrapper, which the flow's file list names and
which is not in this tree; before placement, 2500 ps, slow corner for setup:

====================  ========  =========  ===========  ==========  =====================
cell                  cells     registers  setup slack  hold slack  worst setup path
====================  ========  =========  ===========  ==========  =====================
ard_ecc_enc_ddr5      4,825     66         +1494.1 ps   +99.0 ps    input to check bit,
                                                                    10 levels
ard_ecc_syn_ddr5      5,251     133        +1305.1 ps   +100.0 ps   input to o_nonzero,
                                                                    14 levels
ard_ecc_dec_ddr5      152,359   10,004     +1216.1 ps   +99.1 ps    Chien roots to the line
                                                                    FIFO, 25 levels
====================  ========  =========  ===========  ==========  =====================

The decoder's input-to-output path (the bypass of a clean line: syndromes to ``o_valid``) has
+1227.3 ps. Two decoders of the 44-position code are about 1.4 times the single 76-position
decoder of server-rdimm (106,132 cells, above).
