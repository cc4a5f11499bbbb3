========================================================
DDR5 data path of one subchannel (rtl/wrpath, rtl/rdret)
========================================================

Function
========

At server-ddr5 (architecture page, "Next release: DDR5 with two subchannels and same-bank
refresh", and sections "Data paths" and "Errors and faults") a line is one BL16 burst of one
40-bit subchannel: 64 bytes, two codewords (beats 0-7 and beats 8-15), carried over two
consecutive controller cycles of 8 beats x 40 pins (320 bits) on the subchannel's DFI write
and read data (doc/units/ddr5.rst, "Data"). These stages sit between the codec cells
(``ard_ecc_enc_ddr5``, ``ard_ecc_syn_ddr5``, ``ard_ecc_dec_ddr5``, doc/units/ecc.rst) and the
DFI; the DDR5 channel module instantiates one set per subchannel.

===========================  ===================================================================
module                       role
===========================  ===================================================================
``ard_wrpath_wdata_ddr5``    every WR/WRA to DFI write data: command delay FIFO, write-buffer
                             read, parity and address checks, one encoder for both halves,
                             poison, diagnostic injection, placement on the DFI phases
``ard_rdret_cap_ddr5``       tag FIFO of issued RDs/RDAs, capture of both halves at the read
                             latency with the ``dfi_rddata_valid`` check, syndromes of both
                             halves (``ard_ecc_syn_ddr5``), line register
``ard_rdret_dec_ddr5``       the capture stage, the in-order holding FIFO (``ard_rdret_hold``)
                             and the decoder (``ard_ecc_dec_ddr5``): decoded lines in DRAM return
                             order with their tag, and the read-return credit
===========================  ===================================================================

Every module takes one parameter ``CFG`` of type ``ddr5_cfg_t`` (default ``CFG_SERVER_DDR5``),
checked by ``ddr5_cfg_ok`` at elaboration together with the shape the stages rely on: the DFI
data is 4 phases of 2 beats of the subchannel's pins, a burst holds exactly two codewords and a
codeword fills the four phases of one cycle.

Data layout
===========

Beat *j* of the burst (0..15) is on phase ``sp + j/2`` counted from the first data cycle
(wrapping into the next cycles); ``dfi_wrdata`` / ``dfi_rddata`` bit ``(2*phase + j%2)*40 +
pin``, pins DQ0..DQ31 then CB0..CB7, where CB *k* on beat 8h+b is bit *b* of check symbol *k*
of codeword *h*. The line (512 bits) has half 0 in bits 255:0 and half 1 in bits 511:256, each
beat-major (bit ``256h + b*32 + pin``), as the codec cells take it.

Write data (``ard_wrpath_wdata_ddr5``)
======================================

Interfaces
----------

* ``i_col_cmd`` (``d5_col_cmd_t``) with ``i_col_wq_idx``, the write-buffer line of a WR/WRA;
  other commands are ignored.
* Write-buffer read port: ``o_rd_req`` / ``o_rd_idx`` in cycle R, never refused (the highest
  priority of the write buffer's read port, as in the DDR4 write path); the buffer answers in
  cycle R+1 with ``i_rd_data`` (512 bits), ``i_rd_par`` (even parity per byte),
  ``i_rd_addr`` (the stored line address, ``ddr5_line_addr_t``), ``i_rd_addr_par`` (even parity
  per address byte) and ``i_rd_poison``. ``ard_wrpath`` meets it at server-ddr5 with its
  SEC-DED write buffer (the corrected row in R+1; doc/units/wrpath.rst, "DDR5 (server-ddr5)").
* ``o_poison_set_valid`` / ``o_poison_set_idx``: the line is written poisoned (stored poison,
  byte-parity, address-parity or address mismatch), so that the buffer can mark the row as the
  DDR4 path does; ``o_enc_par_err``: one pulse per line with a parity or address mismatch;
  ``o_subch_err``: one pulse per line whose stored address names the other subchannel (the
  line is not written, see below; fault source 28 ``wr_subch`` in the channel).
* DFI: ``o_dfi_wrdata`` (320 bits), ``o_dfi_wrdata_en`` per phase, ``o_dfi_wrdata_cs_n`` per
  phase and rank (the target rank low on the burst's phases); ``o_wr_beats`` = 2 x enabled
  phases (registered with the data).
* Settings, static during traffic: ``i_tphy_wrlat`` (phases, 12..72), ``i_fold_en``,
  ``i_inject`` (``inject_cfg_t``) and ``i_inject_half``; ``i_subch``, the stage's subchannel
  index (a constant of the channel).

Pipeline
--------

A WR/WRA in cycle *c* is on the DFI in *c+1* at phase *ph*; its first data phase is
``lat = ph + tphy_wrlat`` phases after the start of *c+1*: cycle ``T = c+1+lat/4``, phase
``sp = lat%4`` (per-phase values registered from the setting; shifts only). The 8 data phases run
to phase ``sp-1`` of T+2 (``sp > 0``) or to the end of T+1. The write buffer is read in
``R = T-4``; a command with ``R > c`` waits in an 8-entry delay FIFO stamped with R (one WR per two
cycles over at most 15 cycles of delay).

========  ==================================================================================
cycle     what happens
========  ==================================================================================
R         write-buffer read request; injection arming for this write
R+1       the buffer's answer registered (data, parity, address, address parity, poison)
R+2       byte parity of the data, parity of the stored address, the stored rank, bank group,
          bank and column against the command's, the stored subchannel bit against
          ``i_subch``; half 0 into ``ard_ecc_enc_ddr5`` (one
          registered stage) with the stored address folded (an address injection XORs into
          the injected half's address)
R+3       half 1 into the encoder from the same registers; half 0 placed: check symbols XOR
          the code of the all-ones address when the line is poisoned, pin or device injection,
          phases ``sp..3`` into the output register, phases ``0..sp-1`` into the spill register
R+4       half 1 placed the same way
T..T+2    the output register drives the DFI: a codeword's first phases OR the previous
          codeword's spill
========  ==================================================================================

Each codeword is placed like a DDR4 BL8 burst without CRC, one per cycle, so two WRs every two
cycles (tCCD 8 nCK) abut on the bus without a gap; a codeword landing on a phase that the spill
still holds is asserted (DFI overrun), as are two write-buffer reads in consecutive cycles.

Subchannel check: the column command carries no subchannel, so a line that reached the wrong
subchannel's write queue with its address parity intact (a routing fault between the arbiter
and the queues) would be written over the line of the same rank, bank, row and column of this
subchannel, with a valid codeword of its own address, and its own line would keep its older
data. The stage compares bit 30 of the stored fold-layout address (bit 31 of the controller
line address) with ``i_subch``; on a mismatch the line is not written: its burst enables no
phase, drives no chip select and no data (the placement stage gates both halves), and
``o_subch_err`` pulses with the line's half 0 placement (as ``o_enc_par_err``). The WR command
itself has left in cycle c, before the write-buffer read (R >= c): the devices receive a WR
without its data burst. What a DDR5 device stores then is not defined by the DFI; the device
model stores nothing and reports a ``WRDATA`` violation (doc/units/ddr5_model.rst), so no
top-level test plants this fault (no legal traffic and no diagnostic injection produces it);
``unit.dpath5`` does, through its write-buffer model. The write was answered when it was
posted (B is posted, architecture page, "Request flow and ordering"), so the loss is reported
by the fault source only: the error log keeps no record of the line's address, and the line's
own location (in the other subchannel) keeps its older data, which a later read returns as a
valid codeword.

Poison is applied in the placement stage as the check-symbol difference of the complemented
address (the code is linear), not through the encoder's ``i_poison``: a parity or address
mismatch found beside the encoding of half 0 then still poisons both halves. With folding off a
poisoned line carries the same difference (the all-ones address folded against an expected
zero), as in the DDR4 write path.

Diagnostic injection
--------------------

The DDR4 write path's hook (doc/units/wrpath.rst, "Diagnostic injection") with its arming rules
(``en``, ``skip``, ``once``) on the write-buffer read, kinds 0 (pin: ``pattern[b]`` onto beat *b*
of pin ``pin[5:0]`` of the injected codeword, pins 0..31 data, 32..39 CB0..CB7), 1 (device:
every pin of x4 device ``device``, 0..9) and 2 (folded address byte ``pin[1:0]`` of the injected
codeword; bit 31, the half index, cannot be hit; no effect with folding off). The 8-bit pattern
is one codeword's 8 beats; ``i_inject_half`` selects the codeword (``INJ_CTRL.pin[6]``, from
``ard_wrpath``), which is why the pin compare takes only the index bits ``pin[5:0]``. With
``addr_match`` the rank, bank group, bank and column of the command must match ``addr`` (the
DDR5 column command carries no row). Kind 4 (write CRC) has no effect: DDR5 write CRC is not
built.

Read capture (``ard_rdret_cap_ddr5``)
=====================================

Interfaces
----------

* ``i_col_cmd`` with the read's tag: ``i_col_rq_idx`` (read-queue entry), ``i_col_kind`` and
  ``i_col_addr`` (the expected line address, folded into the syndromes); pushed into the tag
  FIFO (``RD_RET_CREDITS`` = 16 entries) with the first data cycle and phase.
* DFI: ``i_dfi_rddata`` (320 bits), ``i_dfi_rddata_valid`` per phase; never backpressured.
* Line output, one cycle per line, no ready: ``o_valid``, ``o_data``, ``o_syndrome`` and
  ``o_nonzero`` of both codewords, ``o_verr`` (a read-data valid fault), the tag.
* Events (registered): ``o_rd_valid_err`` in the cycle after a cycle whose valids differ from
  the expectation, ``o_rd_beats`` = 2 x valid phases.
* Settings: ``i_trddata_en``, ``i_tphy_rdlat`` (phases; their sum up to 120) and ``i_fold_en``.

Pipeline
--------

A RD/RDA in cycle *c* at phase *ph* has its first data phase ``lat = ph + trddata_en +
tphy_rdlat`` phases after the start of *c+1*: cycle ``T = c+1+lat/4``, phase ``sp = lat%4``. The
tag at the FIFO head starts half 0 in T (phases ``sp..3``) and half 1 in T+1, when the tag leaves
the FIFO. A half with ``sp > 0`` keeps its cycle's data in the previous-cycle register and
completes in the next cycle (phases ``0..sp-1``); so in every cycle at most one half starts and
one completes (asserted). A completing half is assembled (pair *j* from phase ``j+sp`` of the
previous cycle or ``j+sp-4`` of this one) and enters ``ard_ecc_syn_ddr5`` with the expected
address; half 0's data and mark wait in a register, and in the cycle the last beat of half 1
arrives (X) the line, both codewords' syndromes (registered by the syndrome unit), the mark and
the tag are registered: ``o_valid`` in X+1, as a DDR4 line. Reads every two cycles run back to
back.

Valid check: each cycle the expected mask is the starting half's phases ``sp..3`` OR the
completing half's phases ``0..sp-1``. A missing valid on an expected phase marks the read's line
(``o_verr``), never the next read's and never shifting any data; a valid on a phase that no read
expects raises only ``o_rd_valid_err``, as in the DDR4 read return path.

Capture order fault: the syndrome unit pairs the halves it receives by their half index, on its
own state, and reports a half 1 without a held half 0 (``o_order_err`` with the line) or a half
0 that meets a held one (``o_order_err`` alone, the cycle after that half 0; it then drops both
halves 0, since neither can be paired with certainty). The capture handles both like a missing
valid, so that the read return path retries the read and answers SLVERR when the retries run
out (doc/units/rdret.rst, "Output actions"): a lone half 1's line leaves marked (``o_verr``);
for a half 0 that met a held one, the held half's line leaves marked in that cycle, with the
tag of the older half 0 (the capture keeps the tags of the last two halves 0; a lost line
follows a half 0's completion and a captured line a half 1's, so the two never meet); and
``o_rd_valid_err`` pulses in the cycle of the order fault (fault source 8 ``rd_valid``). The
capture's half sequencing never produces an order fault by itself (asserted, except for the
injection below); a fault in its sequencing flops is what the check covers.

Diagnostic injection of a capture order fault (INJ_CTRL kind 9, ``INJ_RD_ORDER``, with
``device`` = the subchannel, ``i_subch``): the arming rules of the write path (``en``,
``skip``, ``once``) on the RDs/RDAs of the subchannel; an armed read carries a mark in its tag,
and its half 0 does not enter the syndrome unit, which then sees its half 1 alone. The data
move and the line register are unchanged. ``addr_match`` does not apply to this kind.

Decoder hookup (``ard_rdret_dec_ddr5``)
=======================================

The captured line, with its syndromes forced to zero when ECC is off (``i_ecc_en``) or the line
is marked (it then passes the decoder as clean and its data is not to be used, as in the DDR4
read return path), goes through ``ard_rdret_hold`` (``RD_RET_CREDITS`` lines, a bypass when
empty) into ``ard_ecc_dec_ddr5`` (two decoders, one per codeword; marks ``i_dev_mark``
sampled once per line when it enters). Output:
valid/ready, the corrected line, the line's class (the worse of its two codewords), the worse
half and each codeword's class, received address, corrected positions and their number, device
and marks used, the syndromes, the mark ``o_verr`` and the tag; ``o_credit_return`` once per line
taken. A clean line with nothing queued ahead leaves in X+1 (no added cycle); a line with
nonzero syndromes 6 (erasures only) to 8 (slow path) cycles later (doc/units/ecc.rst,
"Latency and throughput" of the DDR5 codeword).

Credits: the scheduler issues a read only with one of the ``RD_RET_CREDITS`` read-return credits
of the DDR4 read path, returned here; they cover the tag FIFO, the capture stage, the holding
FIFO and the decoder. Asserted: reads between issue and hand-off never exceed the credits, the
tag FIFO never overflows, the holding FIFO never overflows (its own assertion). The retry,
reorder-buffer, RMW and scrub actions of the DDR4 read return path (doc/units/rdret.rst,
"Output actions") act on these outputs in the channel module; they are not part of these
stages.

Decisions where the specification was silent
=============================================

* The write buffer returns the line's address; the stage checks its parity and compares its
  rank, bank group, bank and column with the command's (the column command carries no row), and
  folds the stored address. A mismatch writes the line poisoned, as an address-parity mismatch
  does in the DDR4 write path.
* The injected codeword is a separate setting (``i_inject_half``) rather than a reuse of a
  pin or device bit.
* A line whose stored address names the other subchannel is not written (no data burst for its
  WR) rather than written poisoned: a poisoned burst would overwrite the line of this
  subchannel that the command addresses. The WR itself cannot be withdrawn at this stage.
* A capture order fault is a read-data valid fault (retry, SLVERR, ``rd_valid``) rather than a
  fault source of its own: the architecture page's missing-valid rule covers a line without
  complete data, and the half sequencing is part of the capture's data move.
* An extra read-data valid marks no line (the DDR4 rule): the capture takes the data by latency,
  so the line on its expected phases is the read's; a shifted burst also drops an expected
  valid at its other end, which marks it.
* ``o_rd_beats`` and ``o_wr_beats`` count data beats (2 per phase), as the DDR4 events.

Timing
======

Write: the stored line through the byte-parity trees and the encoder's XOR trees (one
codeword, 256 data bits and the 32 address bits) into the encoder register; placement: the
check-symbol XOR with the poison constant, the injection XOR and a 4:1 phase multiplexer into
the output and spill registers. Capture: DFI input through the 4:1 phase multiplexer into the
syndrome XOR trees of one codeword and the line registers. No stage holds more than one
codeword's trees.

Measured (``ARD_TIMEOUT=900 ARD_MAKE_ARGS="ARD_CFG_automotive_x8=ard_ddr5_pkg::CFG_SERVER_DDR5"
syn/run_unit.sh <unit> automotive_x8 cd4b01d``: the server-ddr5 configuration constant passed
through the automotive-x8 entry of syn/config.mk, which has no server-ddr5 entry in this tree;
ASAP7 slow corner, 2500 ps, before placement):

=========================  ======  =========  ============  ==========  ===========================
unit                       cells   registers  worst setup   worst hold  worst path
=========================  ======  =========  ============  ==========  ===========================
``ard_rdret_cap_ddr5``     15,417  1,775      +1094.1 ps    +102.9 ps   DFI read data into the
                                                                        syndrome register (19
                                                                        levels); register to
                                                                        register +1444.0 ps
``ard_wrpath_wdata_ddr5``  15,027  2,189      +1094.4 ps    +101.8 ps   column command to the
                                                                        write-buffer read index
                                                                        (10 levels); register to
                                                                        register +1707.8 ps (into
                                                                        the encoder register)
=========================  ======  =========  ============  ==========  ===========================

``ard_rdret_dec_ddr5`` (with the holding FIFO and the decoder) has not been synthesized. The
capture stage's figures above are of the tree before the capture order handling and the
injection kind (a few flops and a 16-bit counter more).

Verification
============

Unit bench ``dv/unit/dpath5`` (doc/testplan.rst, "Unit test dv/unit/dpath5"): a loop-back of
random lines through a write-buffer model, ``ard_wrpath_wdata_ddr5``, a DFI data model and
``ard_rdret_dec_ddr5``, with the expected bursts and decoded lines from the C++ model's DDR5
codec (``dpath5_model.cpp``), never from the RTL. Run with ``python3 dv/run_tests.py --build
build --jobs 2 --build-jobs 2 --tier full --only unit.dpath5`` on the tree of commit
``dd14e92`` (the subchannel check, the capture order handling; with the time-shared decoder
that was not kept, doc/units/ecc.rst):
seeds 1, 2 and 3 pass (12 rounds each, 0 errors):

======  =======  ===================  ===================  ==============================
seed    cycles   writes (back to      reads (back to       decoded classes: clean, CE,
                 back), all bursts    back), all lines     ADDR, POISON, UE
                 checked on the DFI   checked
======  =======  ===================  ===================  ==============================
1       3,090    513 (335)            645 (330)            377, 44, 129, 10, 85
2       2,529    494 (310)            664 (386)            453, 88, 45, 22, 56
3       2,523    479 (288)            564 (323)            404, 63, 44, 14, 39
======  =======  ===================  ===================  ==============================

Per seed: 30, 15 and 28 write-buffer faults (parity, address parity, address mismatch, other
subchannel), of which 12, 6 and 8 lines of the other subchannel (none written: no enable on
their phases, one ``o_subch_err`` each, in order; 501, 488 and 471 bursts written); 1, 4 and 1
injected writes; 1, 1 and 2 injected capture order faults (each line marked, its
``o_rd_valid_err`` in the cycle the line left the capture); 29, 27 and 18 marked lines
(dropped valids and capture order faults); 75, 79 and 51 lines whose codewords differ in class;
62, 9 and 151 clean lines were checked to leave in the cycle after their last data phase
(rounds without backpressure, nothing queued ahead), and every line left the capture stage in
that cycle. No planted fault was run against this version of the bench; on the earlier tree a
planted fault in a copy of the capture stage (the completing half's phases no longer checked
against ``dfi_rddata_valid``) failed seed 1 with 5 lines whose dropped valid was not marked.

Top level: ``python3 dv/run_tests.py --build build --jobs 2 --build-jobs 2 --tier full --only
top.server_ddr5`` on the tree of commit ``d4fa14b`` (with the time-shared decoder): 20 of 21 runs pass (smoke, ddr5_rand_mix,
decerr, backpressure, reset, ddr5_dev_fault, ddr5_addr_half, ddr5_swap with their seeds,
regs_ddr5, ddr5_rd_order seeds 1 and 2); ``ddr5_perf_seq.s1`` fails as listed in
dv/tests/known_issues.txt (53.79 %, the same figure as before this change). ``ddr5_rd_order``
(doc/testplan.rst, server-ddr5) plants the capture order fault with INJ_CTRL kind 9 on each
subchannel: once, 2 device reads and OKAY with the line's data; the other subchannel
selected, 1 device read and no fault source; every read, 3 device reads (1 + ``retry_max``)
and SLVERR; FAULT_SRC_STATUS rd_valid only and o_fault_ue where the injection hit.

Not run or not covered: reset under traffic and a
settings change with traffic in flight are not tested (the settings are static during traffic);
``addr_match`` of the injection is exercised only with the address of one of the round's writes
and ``skip`` 0; the decoded lines' ``o_mark_used`` is not compared (the model gives no marks
used); no formal proof covers these stages; the half 0 that meets a held one (the syndrome
unit's second kind of capture order fault, with the lost line it makes the capture emit) is
reached only in ``unit.ecc_ddr5`` (the syndrome unit alone), since neither the capture nor the
injection produces it; the subchannel check is not reached at the top level (see "Write
data").

Not built
=========

* DDR5 write CRC (beats, the CRC burst length in the timing engine, ALERT_n re-issue).
* The register fields of server-ddr5 (a field of its own for ``i_inject_half``; ``ard_wrpath``
  takes ``i_inject.pin[6]`` meanwhile) and the per-subchannel DFI settings.

The write buffer, RMW merge, forwarding, retry and reorder-buffer writes of server-ddr5 are those
of ``ard_wrpath`` and ``ard_rdret``, which instantiate these stages at ``PROTO_DDR5``
(doc/units/wrpath.rst and doc/units/rdret.rst, sections "DDR5 (server-ddr5)").
