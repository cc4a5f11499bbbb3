==========================
DDR5 DFI command stage
==========================

``ard_dfi_cmd_ddr5`` (``rtl/sched``) is the DFI command stage of one DDR5 subchannel: it turns
the row-slot and the column-slot command of each controller cycle into 14-bit CA words with
chip selects on the four phases of the DFI 1:4 command interface, handles the two-cycle DDR5
commands, and generates the CA parity toward the registering clock driver. At server-ddr5 the
channel module holds one instance per subchannel; each instance sees only its own
subchannel's commands. The encoding itself (command kinds, slot command types, the CA pin of
every field, the functions that form the two CA words) is in the package
``ard_ddr5_cmd_pkg`` (``rtl/pkg``), so that the command integrity monitor and the DFI agent's
model can name the same fields.

Interface
=========

All signals are in the controller clock domain; reset is synchronous, active low. Parameter
``NUM_RANKS`` (1 to 4, checked at elaboration): the chip selects of the subchannel (2 at
server-ddr5).

=====================  ===  ==============================================================
port                   dir  meaning
=====================  ===  ==============================================================
``i_ca_parity_en``     in   register: CA parity toward the registering clock driver on
``i_row_cmd``          in   ``d5_row_cmd_t``: valid, kind, first phase, rank, BG, BA, row
                            (ACT) or CW, MRA and OP (MRW, MRR); kinds ACT, PREpb, PREab,
                            PREsb, REFab, REFsb, MRW, MRR, NOP
``i_col_cmd``          in   ``d5_col_cmd_t``: valid, kind, first phase, rank, BG, BA,
                            column C10..C4; kinds RD, RDA, WR, WRA
``i_par_inv``          in   per phase: invert the CA parity (the monitor's diagnostic
                            injection), with ``i_ca_parity_en`` set
``o_ph0_busy``         out  phase 0 of the commands presented in this cycle is taken by
                            the second CA word of the previous cycle's phase-3 command
``o_dfi_address``      out  per phase: CA[13:0]
``o_dfi_cs_n``         out  per phase and rank: CS_n
``o_dfi_parity_in``    out  per phase: the CA parity bit
=====================  ===  ==============================================================

The inputs are the final commands after the command integrity monitor (a blocked command has
``valid`` low and leaves deselects on its phases). MRW and MRR carry their arguments in the row
field: OP[7:0] in row[7:0], MRA[7:0] in row[15:8], CW in row[16] (``D5_MR_*`` in the package).

Latency and pipeline
====================

A command presented in cycle *c* is on the DFI in cycle *c+1*; every output is a register.
Stage 0 (combinational, cycle *c*): the encoding of both slots (two CA words each, formed from
the command fields by the package functions), the even parity of each of the four words, the
phase decode of each slot, and the phase multiplexer (row first word, row second word, column
first word, column second word, the held word on phase 0, else deselect). The parity of each
word is computed in parallel with the phase decode, so the phase select drives only the last
multiplexer before the output register. Stage 1: the output registers and the hold register.

Phases and two-cycle commands
=============================

* A one-cycle command (PREpb, PREab, PREsb, REFab, REFsb, NOP) takes its phase: CA word with
  CS_n low on the target rank.
* A two-cycle command (ACT, MRW, MRR, RD, RDA, WR, WRA) takes its phase *p* and the next one:
  the first CA word with CS_n low on the target rank on phase *p*, the second CA word with CS_n
  high on every rank on phase *p+1*. The second cycle's CS_n is high on every rank: the stage
  uses no non-target ODT control through CS_n in the second cycle.
* The two-cycle rule: a two-cycle command may start on any phase. One that starts on phase 3
  puts its second CA word on phase 0 of the next DFI cycle through a one-word hold register
  (the word and its parity; the valid bit is reset). ``o_ph0_busy`` (the hold register's valid)
  is high in the cycle after such a command: the scheduler must then leave phase 0 of both
  slots free. The rule costs no bandwidth (a cycle with a spill still has phases 1 to 3) and no
  latency; restricting the start phase instead would leave phase 3 of every cycle unusable for
  two-cycle commands, a quarter of the column slot's phases.
* No two CA words on one phase: the scheduler keeps the phases of the two slots and of the held
  word apart (asserted on its commands, before the monitor's injection, by ``ard_sched`` and, for
  phase 0, by ``ard_channel``). The stage does not arbitrate: a command that the monitor's
  injection moved onto a taken phase is flagged by the monitor and, with checking only, passes;
  the phase multiplexer then takes the first of row command, its second word, column command,
  its second word and the held word.
* Idle phases are deselects: CS_n high on every rank, CA[13:0] low.

Both slots together fit in one cycle: for example an ACT on phases 0-1 and a RD on phases 2-3,
or a PREpb on phase 1 and a WR on phases 2-3.

Encoding
========

From the DDR5 standard's command truth table; H = 1, L = 0. Pins the table marks valid (V, either
level) or don't care are driven low, as are the chip-ID pins CID3..CID0 (no stacked dies): a
deterministic word whose parity does not depend on unused fields. CA1 tells the device the
cycle count (L: two cycles).

First cycle (CS_n low on the target rank):

==========  ======================  ==========================================================
command     CA0..CA4 (op code)      other pins
==========  ======================  ==========================================================
ACT         CA1..CA0 = L L          CA5..CA2 = R3..R0, CA7..CA6 = BA1..BA0,
                                    CA10..CA8 = BG2..BG0, CA13..CA11 = CID2..CID0 (L)
MRW         H L H L L               CA12..CA5 = MRA7..MRA0, CA13 = V
MRR         H L H L H               CA12..CA5 = MRA7..MRA0, CA13 = V
WR / WRA    H L H H L               CA5 = BL* (H: the burst length of the mode register,
                                    BL16), BA on CA7..CA6, BG on CA10..CA8, CID2..CID0
RD / RDA    H L H H H               as WR
REFab       H H L L H               CA5 = CID3, CA9 = H (refresh, L: RFM), CA10 = L (all)
REFsb       H H L L H               CA7..CA6 = BA1..BA0, CA9 = H, CA10 = H (same bank)
PREab       H H L H L               CA5 = CID3, CA10 = L (all banks)
PREsb       H H L H L               CA7..CA6 = BA1..BA0, CA10 = H (same bank)
PREpb       H H L H H               CA7..CA6 = BA1..BA0, CA10..CA8 = BG2..BG0
NOP         H H H H H               V
==========  ======================  ==========================================================

Second cycle (CS_n high on every rank):

==========  ==========================================================================
command     pins
==========  ==========================================================================
ACT         CA13..CA0 = R17..R4 (CA13 is CID3 on stacked devices)
MRW         CA7..CA0 = OP7..OP0, CA10 = CW, the others V
MRR         CA10 = CW, the others low
WR / WRA    CA8..CA1 = C10..C3 (C3 = L for BL16), CA10 = AP (L: auto-precharge),
            CA11 = WR_Partial (H: the whole burst is written), CA13 = CID3, CA0, CA9, CA12 V
RD / RDA    CA0 = C2 (L), CA8..CA1 = C10..C3, CA10 = AP (L: auto-precharge), CA13 = CID3
==========  ==========================================================================

The controller always writes whole bursts (partial writes are merged into a whole line by the
write path's read-modify-write), so WR_Partial is always high.

CA parity
=========

On a DDR5 RDIMM the host's CA bus ends at the registering clock driver, which takes a parity
input beside the CA pins. The DFI carries one CA word per phase, the 14 bits that the PHY sends
on the registering clock driver's double-data-rate CA inputs within one DRAM clock. The
registering clock driver's own parity definition was not at hand for this stage; the stage's
choice, which a PHY or a registering clock driver with another definition would have to match:
with ``i_ca_parity_en`` set, every phase carries PAR = XOR of
CA[13:0] of that phase (the number of ones of CA and PAR together is even), the second cycle of
a two-cycle command and deselected phases included (a deselect's CA is low, so its PAR is 0);
CS_n is not covered, as DDR4 CA parity does not cover CS_n. With ``i_ca_parity_en`` clear PAR
is low. The parity bit is on the same phase as its CA word (a DFI parity-in latency of 0
phases). ``i_par_inv`` inverts the parity of its phase (with parity enabled), including the
held word on phase 0. The registering clock driver's parity latency, its ALERT_n and the
recovery are outside this stage (the command integrity monitor and the alert recovery).

Assertions
==========

At the end of the module (``ifndef SYNTHESIS``): each slot carries a command of its kind, to an
existing rank; at most one rank selected per phase; after the first cycle of a two-cycle command (CA1 low with a chip
select low) the next phase, across a cycle boundary too, deselects every rank.

Verification
============

Unit bench ``dv/unit/dfi5`` (``unit.dfi5.s<seed>``, seeds 1, 2, 3): three stages side by side,
the two subchannels of server-ddr5 (two ranks each, independent streams) and one with four
ranks; 20,000 cycles each. ``dfi5_gen`` draws random legal streams with ``$urandom``: per cycle
an optional row-slot command of every kind and an optional column-slot command on random
non-overlapping phases (in segments of dense, sparse and one-slot traffic, packed to the
earliest free phase or not), every field random whether the command uses it or not, the CA
parity enable changed every 500 cycles and the parity inverted on about 3 % of the phases, and
one reset of the stage in the middle of the run. The DFI agent's DDR5 command decoder
(``dv/agents/dfi/ard_ddr5_decode.svh``, class ``ard_ddr5_decode``, written from the DDR5
standard's truth table, not from the package) turns each stage's DFI phases back into commands
with rank, bank group, bank, row, column, auto-precharge, BL*, WR_Partial, MRA, OP and CW, and
flags reserved op codes, several ranks selected, a chip select low in a second cycle and
commands cut off by a reset or the end of the stream. Before the streams run, the decoder
itself is checked (``dfi5_dec_test``) on CA words typed as hexadecimal literals from the truth
table, one per command kind with its fields, on illegal streams (a reserved op code, two ranks
selected, a chip select low in the second cycle of an ACT and of a RD, a first cycle at the end
of the stream) and on a parity error, so that the checker is shown to tell them apart. The
scoreboard ``dfi5_sb`` compares every
decoded command, in order and with the nCK of its first cycle, with what was sent (the
reference is the sent stream), and the phases with a parity error with the phases where the
bench inverted it. Checked every cycle beside that: ``o_ph0_busy`` against the generator's own
record of a spill, CS_n high and CA low on every phase without a command word, PAR low with
parity disabled. The run fails unless its stimulus reached every command kind, every two-cycle
kind on each of the four start phases, every rank, back-to-back commands inside a cycle and
across the cycle boundary, a cycle with all four phases used, a command on phase 1 after a
held second word, and at least one parity injection.

Synthesis (unit alone, ``NUM_RANKS`` = 2 as at server-ddr5, ASAP7 slow corner, 2.5 ns,
before placement, OpenROAD flow): 631 cells, 84 registers, worst setup slack +1,494.3 ps (input
to the parity output register, 12 levels), register to register +2,173.1 ps, worst hold slack
+106.0 ps. Command: ``ARD_MAKE_ARGS="VERILOG_TOP_PARAMS=" syn/run_unit.sh ard_dfi_cmd_ddr5
server_rdimm b73e611`` (the empty parameter list keeps the stage's own default instead of the
DDR4 configuration that the script passes; the configuration argument only selects the file
list), on the tree of commit ``b73e611``.

Not in this unit
================

* The read data enable (``dfi_rddata_en`` over the eight phases of a BL16 burst), ODT control
  (DDR5 sets ODT by mode register and by the non-target CS_n of a second cycle), DDR5 write CRC,
  and the DFI RESET_n are not built here; the server-ddr5 top-level wiring comes later.
* The scheduler side of REFab, REFsb, PREsb, MRR and NOP, RFM, self refresh, power-down, MPC
  and ZQ calibration commands is not built; the encodings of REFab, REFsb, PREsb, MRR and NOP
  are here, those of RFM, SRE, PDE, MPC and VrefCA are not.
* Stacked-die (3DS) chip IDs are driven low.
