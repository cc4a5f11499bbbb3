==========================================================
Command integrity monitor: DDR5 rules of one subchannel
==========================================================

``ard_cim_ddr5`` (``rtl/cim/ard_cim_ddr5*.sv``) checks the command stream of one DDR5
subchannel of server-ddr5 (one instance per subchannel). It mirrors the DDR4 monitor
(``doc/units/cim.rst``): it is independent of the scheduler and of the DDR5 timing engine, its
shadow state is fed only from the commands it lets pass, and its timing values come from its
own parity-protected copy of the timing registers (the reference paper, "All-Inclusive ECC",
section IV, the command state and timing checker). It flags every violation of the rules
below and, with blocking on, turns the command into a deselect (valid low). The counter cell
``ard_cim_cnt`` of the DDR4 monitor is reused unchanged.

Interface
=========

All signals are in the controller clock domain; reset is synchronous, active low. Types:
``ard_ddr5_cmd_pkg`` (commands), ``ard_ddr5_tim_pkg`` (timing set), ``ard_cim_ddr5_pkg``
(rule codes ``cim5_rule_e``, report ``cim5_viol_t``).

==========================  ===  =============================================================
port                        dir  meaning
==========================  ===  =============================================================
``i_check_en``              in   flag violations (level)
``i_block_en``              in   with ``i_check_en``: a violating command leaves as a deselect
``i_rank_en``               in   populated ranks; a command to another rank violates RANK
``i_tim_wr_valid/_wr``      in   timing register set (``d5_tim_cfg_t``), taken into the copy
                                 on the pulse; used by the checks two cycles later
``i_inj_flip_valid/_idx``   in   diagnostic injection: invert parity bit ``idx`` of the copy
``i_row_cmd``, ``i_col_cmd`` in  the subchannel's row-slot and column-slot commands
``o_row_cmd``, ``o_col_cmd`` out the final commands for ``ard_dfi_cmd_ddr5``; combinational
``o_row_viol/_rule``        out  verdict of the row-slot command of this cycle
``o_col_viol/_rule``        out  verdict of the column-slot command
``o_viol``                  out  report of the cycle: valid, slot, blocked, command, rule,
                                 rank, bank group, bank, phase of the violation on the earlier
                                 phase of the two (the row command when both share a phase)
``o_dly``                   out  the derived delays of the copy (registered); ``ard_cim``
                                 reads tRP for the recovery's wait after PREab
``o_par_err``               out  a word of the copy fails its parity (level, until the word is
                                 written again)
``i_st_clr``                in   clears the status bits and re-arms the record (a new event
                                 in the same cycle wins)
``o_st_viol``, ``o_st_blocked``, out sticky status: a violation, a blocked command, a violation
``o_st_viol_ovf``,               after the first, a timing-copy parity error
``o_st_tim_par``
``o_first``                 out  the first violation after the violation status was clear
``o_viol_count``            out  cycles with a violation (32 bits, saturating)
``o_block_count``           out  cycles with a blocked command (32 bits, saturating)
``o_fault_viol``            out  pulse per cycle with a violation (UE class)
``o_fault_tim_par``         out  pulse when a word of the copy turns bad (fatal class)
==========================  ===  =============================================================

The status, record and counters are the values that the DDR4 monitor keeps in CIM_STATUS,
CIM_VIOL_INFO, CIM_VIOL_COUNT and CIM_BLOCK_COUNT. In the controller ``ard_cim`` instantiates
this unit at server-ddr5 (through ``ard_cim_ddr5_wrap``) and keeps the status, record and
counters in its own registers from the verdicts, so these ports are left open there
(``doc/units/cim.rst``, "DDR5"). A command on phase *q* of cycle *c* is at nCK 4 *c* + *q*;
every time counts from the nCK of a command's first cycle.

Structure
=========

======================  =========================================================================
module                  function
======================  =========================================================================
``ard_cim_ddr5``        top: timing copy, checks, shadow state, report, status, record, counters
``ard_cim_ddr5_tcopy``  copy of ``d5_tim_cfg_t``, one word per field (both preamble flags in one),
                        one even-parity bit per word, reset to ``D5_TIM_3200``; derived delays,
                        registered
``ard_cim_ddr5_check``  the rules of both slots, the pair rules, the blocking
``ard_cim_ddr5_state``  per bank (64: {rank, bank group, bank}) open, closed by RDA/WRA and one
                        counter per rule; per bank group and per rank counters; phase 0 held
``ard_cim_cnt``         one counter (from the DDR4 monitor, unchanged)
======================  =========================================================================

Pipeline: as in the DDR4 monitor, every counter registers its verdict for each of the four
phases, so a check is a phase select, a multiplexer over the banks and a priority encoder; the
blocking is the last multiplexer in front of the DFI command stage's output register. Each
command's rule list is formed twice in parallel, against the shadow state alone and as seen
after an issued command of the other slot on an earlier phase of the cycle; the other
command's shadow-state verdict selects between them as the last step (the first command of a
pair sees only the shadow state, so its own verdict is final), so the two checks are side by
side, not in series.

Derived delays
==============

From the copy, in nCK (BL16 holds the data bus 8 nCK). Each register value is taken at most at
its maximum of the DDR5 timing engine's page ("Legal ranges": 127, 255 for tRAS, tRC and tFAW,
2047 for tRFC), once, where the copy is unpacked: a value above its maximum is the maximum,
never wrapped, as for every other reader of the DDR5 timing registers; the parity covers the
words as written. The maxima are the register package's table (``D5_TIM_CFG_MAX`` in
``ard_ddr5_tim_pkg``) with which the register file saturates every value at write time; the
monitor saturates its copy itself with ``tim_lim`` of ``ard_cim_pkg``, as the DDR4 monitor does,
so that its checks do not rest on the register file. With the maxima every delay fits its
counter (checked at elaboration), so no delay is clipped: 9 bits per bank counter (the longest
delay CWL + 8 + tWR + tRP, 389 nCK) and per bank group and rank counter (``D5_GCW``, one bit
more than the DDR4 monitor's: the longest delays are RD to WR and WR to RD across ranks, 263
nCK, and tWTR_L, 262 nCK).

===============  ==============================================================================
delay            value
===============  ==============================================================================
rcd, rp, ras,    tRCD, tRP, tRAS, tRC, tRTP
rc, rtp
wr               WR to precharge: CWL + 8 + tWR
rtp_rp, wr_rp    RDA to ACT: tRTP + tRP; WRA to ACT: CWL + 8 + tWR + tRP
ras_rp           tRAS + tRP (auto-precharge that tRAS delays)
wr_rda           WR to RDA: CWL + 8 + tWR - tRTP, at least 0
ccd_s, ccd_l     RD to RD: tCCD_S, tCCD_L, at least 8
ccd_s_wr/l_wr    WR to WR: tCCD_S_WR, tCCD_L_WR, at least 8
wtr_s, wtr_l     WR to RD: CWL + 8 + tWTR_S / tWTR_L
rd2wr            RD to WR, any rank: CL + 8 + rtw_extra (+1 with rd_pre2) - CWL, at least 1
rd2rd_r          RD to RD of another rank: 8 + rtr_rd (+1 with rd_pre2)
wr2wr_r          WR to WR of another rank: 8 + rtr_wr (+1 with wr_pre2)
wr2rd_r          WR to RD of another rank: CWL + 8 + rtr_rd (+1 with wr_pre2) - CL, at least 1
rrd_s/l, faw,    tRRD_S, tRRD_L, tFAW, tPPD, tMRD, tMRW
ppd, mrd, mrw
===============  ==============================================================================

The preamble flags add where the timing set's package puts them (``rd_pre2`` to the
read-to-write gap, ``wr_pre2`` to the write-to-read gap, each also to the rank switch of its
own burst kind). The _S values are applied to every pair of the rank and the _L values to the
pairs of one bank group; this is the standard's rule when each _L value is at least its _S
value, as the DDR5 speed bins give.

Rules
=====

Sources: the DDR5 standard, sections on the ACTIVATE, READ, WRITE, PRECHARGE and MODE REGISTER
WRITE commands, the bank-group timing table (tCCD_S/L, tCCD_S/L_WR, tRRD_S/L, tWTR_S/L, tFAW),
tPPD, the auto-precharge timing and the command truth table (two-cycle commands).

==================  ==========================================================================
rule (code)         check
==================  ==========================================================================
ACT_OPEN (1)        ACT to an open bank (an ACT of a rank with other banks open is legal)
COL_CLOSED (2)      RD/RDA/WR/WRA to a closed bank
SAME_PHASE (8)      the column command on the row command's phase (flagged on the column slot)
CMD_CODE (10)       a column code in the row slot or a row code in the column slot
RANK (11)           a rank outside the configuration or not in ``i_rank_en``
PH_HELD (12)        a command on the second phase of an issued two-cycle command of this cycle
PH_SPILL (13)       a command on phase 0 held by the last cycle's issued phase-3 two-cycle
                    command
TRCD (16)           ACT to RD/WR of the bank (also ACT and column command in one cycle)
TRP (17)            precharge (PREpb, PREab, PREsb; of an open or a closed bank: the period
                    restarts) or auto-precharge to ACT; the auto-precharge of an RDA starts at
                    the later of RDA + tRTP and ACT + tRAS, that of a WRA at the later of its
                    write recovery end and ACT + tRAS
TRAS (18)           ACT to a precharge that covers the bank (PREab: any bank of the rank; PREsb:
                    bank BA of every group), also while an RDA/WRA's auto-precharge has not
                    started
TRC (19)            ACT to ACT of the bank
TRTP (20)           RD to a precharge of the bank (also RD and precharge in one cycle)
TWR (21)            WR to a precharge of the bank: CWL + 8 + tWR; and an RDA whose
                    auto-precharge would start inside the write recovery of a WR of the
                    bank's current activation
TCCD_L / TCCD_S     RD to RD, same / other bank group of the rank
TCCD_L_WR / _S_WR   WR to WR, same / other bank group of the rank
TRRD_L / TRRD_S     ACT to ACT, same / other bank group of the rank
TWTR_L / TWTR_S     WR to RD, same / other bank group: CWL + 8 + tWTR
TFAW (28)           a fifth ACT inside the window of the fourth-last ACT of the rank
TPPD (31)           precharge to precharge of the rank (any of PREpb, PREab, PREsb)
TMRD (32)           MRW to any command of the rank but MRW and NOP (the column command of the
                    same cycle too)
TMRW (33)           MRW to MRW of the rank
RTW (34)            RD of any rank to WR: rd2wr
RANK_SW (35)        RD after a RD (rd2rd_r) or a WR (wr2rd_r) of another rank; WR after a WR
                    of another rank (wr2wr_r)
==================  ==========================================================================

Two-cycle commands: ACT, RD, RDA, WR, WRA, MRW, MRR take their phase and the next one; REFab,
REFsb, PREpb, PREab, PREsb and NOP take one phase.

A precharge of a bank closed by RDA or WRA follows the DDR4 monitor's decision
(``doc/units/cim.rst``, "Auto-precharge, write recovery and PRE to a closed bank"): before the
auto-precharge has started it is early by tRAS, and by tRTP from the RDA (tWR from the WRA);
the write recovery of an earlier WR does not delay an RDA's auto-precharge (an RDA inside it is
a TWR violation of the RDA), so a bank closed by an RDA takes no tWR check and one closed by a
WRA no tRTP check. A precharge after an issued RDA/WRA of the same cycle to a bank it covers
sees that bank closed by it, as a later cycle does: a PREpb on phase 3 after an RDA of its bank
on phase 0, inside the write recovery of an earlier WR of the bank, is reported as TRTP, in the
same cycle as in a later one.

Rule priority
-------------

Each command reports the first rule it violates in this order (the shadow state of a blocked
command is not changed; a command let through with checking only updates the state as if legal).

* Row slot: CMD_CODE, RANK, PH_SPILL, PH_HELD, ACT_OPEN, TMRD, TMRW, TRC, TRP, TRRD_L, TRRD_S,
  TFAW, TPPD, TRAS, TWR, TRTP.
* Column slot: CMD_CODE, RANK, PH_SPILL, SAME_PHASE, PH_HELD, COL_CLOSED, TRCD, TMRD, TWR
  (RDA), TWTR_L, TWTR_S, TCCD_L, TCCD_S, TCCD_L_WR, TCCD_S_WR, RTW, RANK_SW.

Slot rules in checking-only mode: a command on a phase that is not free is let through, the
bus content of that phase is undefined (the DFI command stage assumes free phases), and the
shadow state takes both commands as issued.

Not built
=========

* The rules of REFab, REFsb and RFM (tRFC, tRFCsb, tREFSBRD, all banks idle before REFab,
  the refreshed banks idle before REFsb), of power-down and self-refresh (DDR5 enters them by
  command), of MRR (tMRR, MRR to data), of MPC and ZQ calibration, and whether an MRW needs the
  banks idle. REFab, REFsb, MRR and NOP are recognised: they pass the slot rules and tMRD and
  change no shadow state. The refresh fields of the timing set are copied and parity-checked
  only.
* CA parity toward the registering clock driver is formed by the DFI command stage
  (``ard_dfi_cmd_ddr5``). The ALERT_n recovery, the command history, the replay, the
  command-field injection, the CA parity inversion and the registers are those of ``ard_cim``,
  which uses this unit at server-ddr5 (``doc/units/cim.rst``, "DDR5"); the timing copy takes
  the whole set on one pulse, at every write to a DDR5 timing register.
* The priority among several rules violated by one command is the RTL's; the unit bench plants
  single violations only, so it checks the priority only where one rule is violated.

Verification
============

Unit bench ``dv/unit/cim5`` (``unit.cim5.s<seed>``, seeds 1, 2, 3; top ``tb_cim5``; classes
``cim5_tb_cmd``, ``cim5_tb_ref``, ``cim5_tb_gen``), one ``ard_cim_ddr5`` of server-ddr5 (two
ranks of 32 banks):

* Reference (``cim5_tb_ref``): written from the DDR5 rules of this page, not from the RTL. It
  keeps the absolute nCK of every command on the bus (per bank ACT, last precharge, last RD
  and WR, the WRs of the current activation, the auto-precharge start; per bank group and rank
  the last ACT, RD, WR; the rank's last four ACTs, last precharge and last MRW; the nCK held by
  a two-cycle command's second cycle), tests every rule of a command on its own, and gives the
  set of violated rules; the expected report is the first of the set in the priority above.
  A cycle's two commands are taken in phase order with the blocking semantics.
* Generator (``cim5_tb_gen``, ``$urandom``): legal traffic of random ranks, banks, commands
  (ACT, PREpb, PREab, PREsb, MRW, REFab, REFsb, MRR, NOP; RD, RDA, WR, WRA) and phases, a pair
  accepted only if the reference finds no rule violated; planted single violations: every
  candidate command of a slot (every kind, bank and phase) is judged against the current state
  and one whose violated set is exactly the chosen rule is sent (for the same-phase and
  held-phase rules beside a legal command of the other slot); about a third of the plants are
  pair plants: a legal command of the other slot on an earlier phase, then a command to its
  bank on a later phase that violates exactly the rule as seen after it (the same-cycle pair
  rules: tRCD after an ACT, a closed bank after a precharge, tMRD after an MRW, tRTP or tWR of
  a precharge after a RD or WR, tRP of an ACT after an RDA or WRA). The rule to plant next is
  the one with the fewest plants in the mode. With blocking, a planted ACT may get a column
  command to its bank on a later phase of the same cycle, which must be refused as to a closed
  bank (the shadow state is that of the commands let through).
* Per seed: two timing sets (seed 1: ``D5_TIM_3200``, then a random set; other seeds: two
  random sets of a few nCK per value with the standard's relations), each with blocking on and
  with checking only (8,000 cycles each), then 2,000 cycles with checking off (nothing may be
  flagged or blocked), then six parity flips of random words of the timing copy (one fault
  pulse each, the status bit, cleared by a rewrite of the set and a status clear). Checked in
  every cycle: both slots' verdicts and rules, both final commands (fields and valid), the
  report of the cycle, the violation fault pulse; from the registers: the status bits, the
  first-violation record across random status clears (2 % of the cycles) and both counters.
  The run fails if any rule is planted fewer than 3 times in either mode, if no column
  command behind a blocked ACT was sent, or if fewer than 20 pair plants were sent.

With D5_TIM_3200, tRC equals tRAS + tRP and tFAW equals four tRRD_S, so tRC and tFAW can be
violated only together with another rule; the random sets (tRC above tRAS + tRP, tFAW above
four tRRD_S) plant them alone.

Runs (``python3 dv/run_tests.py --build build --jobs 2 --build-jobs 2 --only unit.cim5``,
through the machine's slot tool):

* Tree of commit ``aca47fb`` (single plants only, 4,000 cycles per section): seeds 1, 2 and 3
  pass (63 to 81 CPU s each; about 154,000 checks and 18,400 to 19,000 legal commands per
  seed; seed 1 planted every rule 3 to 6 times per mode, seeds 2 and 3 about 10 times).
* With pair plants and 4,000 cycles per section: seeds 2 and 3 pass (39 pair plants in one of
  them); seed 1 failed its plant minimums (15 rules planted only once or twice with blocking,
  17 pair plants, no column command behind a blocked ACT; no check failed), hence 8,000 cycles
  per section.
* With pair plants and 8,000 cycles per section (the bench of this page): seeds 1, 2 and 3
  pass (121 to 172 CPU s each; about 307,000 checks and 37,000 to 38,300 legal commands per
  seed; every rule planted 3 to 11 times per mode at seed 1, 16 to 26 at seeds 2 and 3; 27,
  76 and 117 pair plants; 3, 18 and 24 column commands behind a blocked ACT).

Planted faults, each applied to a copy of the RTL of ``aca47fb`` and run with seed 2 of the
bench with pair plants (4,000 cycles per section):

==========================================  =======================================================
fault (file: change)                        result
==========================================  =======================================================
``ard_cim_ddr5_state``: the bank group's    fails: a planted tCCD_L_WR (a WRA
tCCD_L_WR counter loaded with tCCD_L        inside tCCD_L_WR of a WR of its group) leaves
                                            unflagged
``ard_cim_ddr5_check``: a RD after another  fails: a planted rank switch (RD of rank 1) leaves
rank's burst reads the write counter        unflagged
``ard_cim_ddr5_check``: tRCD of an ACT and  fails with pair plants (ACT phase 0, RDA phase 2 of
a column command in one cycle not checked   its bank); passes with the bench of ``aca47fb``,
                                            which planted single commands only
==========================================  =======================================================

Synthesis
=========

Unit alone, server-ddr5 (the module's default ``CFG``), ASAP7 slow corner, 2500 ps, before
placement, OpenROAD flow: 63,228 cells, 8,850 registers, worst setup slack +512.6 ps (input
``i_row_cmd`` to output ``o_row_cmd``, 21 levels: the check and the block select), register to
register +1,274.8 ps (24 levels), input to register +803.0 ps, register to output +970.8 ps,
worst hold slack +104.4 ps. Command: ``ARD_MAKE_ARGS="VERILOG_TOP_PARAMS=" syn/run_unit.sh
ard_cim_ddr5 server_rdimm aca47fb`` (the empty parameter list keeps the module's default
instead of the DDR4 configuration that the script passes; the configuration argument only
selects the file list), on the tree of commit ``aca47fb``. A first attempt stopped in ABC
while the machine was out of memory; the second completed. Not run: placement and routing.
