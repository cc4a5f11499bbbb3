=================================
DDR5 timing engine (server-ddr5)
=================================

``ard_timing_ddr5`` (``rtl/timing``) holds every DDR5 timing constraint of the row and column
commands of one subchannel as counters in DRAM clocks (nCK) and answers, per bank and command
class and per rank for the rank-level commands, the earliest legal DFI phase of a coming cycle,
or *blocked*. At server-ddr5 the channel module holds one instance per subchannel; the
scheduler of server-ddr5 reads its answers. It mirrors the DDR4 engine (``ard_timing``, the
timing engine's unit page): same counter (``ard_timing_cnt``), same answer code, same timing
contract, same pipeline.

Files: ``ard_timing_ddr5_pkg`` (counter widths, derived delay set ``d5_tdly_t``, load
helpers), ``ard_timing_ddr5_cfg`` (registered derived delays), ``ard_timing_ddr5_rank``
(rank and bank-group counters of one rank), ``ard_timing_ddr5`` (decode, bank counters,
answers). The timing registers are ``d5_tim_cfg_t`` of ``ard_ddr5_tim_pkg``; the rank command
classes are ``d5_rank_cmd_e`` of the same package.

Interface
=========

Parameter ``CFG`` (``ddr5_cfg_t``, default ``CFG_SERVER_DDR5``), checked at elaboration by
``ddr5_cfg_ok`` and for the bank organization the engine is built for (8 bank groups of 4
banks, one or two ranks, four phases).

=================  ====  ====================================================================
port               dir   meaning
=================  ====  ====================================================================
``i_tim``          in    ``d5_tim_cfg_t``: the subchannel's timing registers (nCK), see the
                         legal ranges below
``i_rank_en``      in    per rank: populated (every answer of a rank not set is blocked)
``i_row_cmd``      in    ``d5_row_cmd_t``: the scheduler's registered row-slot command (ACT,
                         PREpb, PREab, PREsb, REFab, MRW, NOP) with its first phase
``i_col_cmd``      in    ``d5_col_cmd_t``: the registered column-slot command (RD, RDA, WR,
                         WRA) with its first phase
``o_act_ok``       out   per global bank {rank, bank group, bank}: ACT
``o_pre_ok``       out   per global bank: PREpb
``o_rd_ok``        out   per global bank: RD and RDA
``o_wr_ok``        out   per global bank: WR and WRA
``o_rank_ok``      out   per rank and ``d5_rank_cmd_e``: PREab, REFab, MRW
=================  ====  ====================================================================

Every answer is a ``phase_ok_t`` (``ard_pkg``): ``blocked`` = not legal on any phase of that
cycle, else ``phase`` = the earliest legal phase (any later phase of the cycle is legal as
well).

Timing contract
===============

As in the DDR4 engine: time is counted in nCK with phase *p* of cycle *c* at nCK 4c + p; a
two-cycle command (ACT, RD, RDA, WR, WRA, MRW) counts from its first cycle, the phase in the
command. The answers are registered. The answer in cycle *c* is for a command that will be in
``i_row_cmd`` / ``i_col_cmd`` in cycle *c+2* and includes every command that was there up to
cycle *c-1*; the two commands in flight are the scheduler's to account for. The module asserts
that every command it receives (per bank ACT, PREpb, RD, WR; per rank PREab, REFab, MRW)
respects the answer given two cycles before.

The CA bus itself (a two-cycle command takes phases p and p+1, phase 3 spills to phase 0 of the
next cycle, the row and the column slot never share a phase) is not a timing answer: the DFI
command stage reports the spill (``o_ph0_busy``) and the scheduler places the two slots. The
engine asserts that the slots never overlap and that phase 0 is free after a spill.

Constraints
===========

A counter holds *V*, the nCK from the start of the current cycle until its constraint is met;
it falls by four per cycle, and a command on phase *p* with delay *t* raises it to at least
t + p - 4. The answer code is clamp(V - 8, 0, 4) (4 = blocked), computed from the current
value and the load codes without going through the counter's adder (the DDR4 engine's page,
"Counters").

The table gives each counter, the commands that load it and the DDR5 rule each delay
implements (the DDR5 standard, the timing parameter tables and the command-to-command timing
tables of the core timing section). BL16 is 8 nCK of data.

==========  ===============  ====================================================  ================
scope       counter          loaded by (delay, nCK)                                rule
==========  ===============  ====================================================  ================
bank        ACT              ACT (max(tRC, tRAS + tRP)), PREpb / PREab / PREsb     tRC, tRP,
                             (tRP), RDA (tRTP + tRP), WRA (CWL + 8 + tWR + tRP)    auto-precharge
bank        PRE              ACT (tRAS), RD / RDA (tRTP), WR / WRA (CWL + 8 +      tRAS, tRTP, tWR
                             tWR)
bank        RD/WR            ACT (tRCD)                                            tRCD
bank        RD (write        WR / WRA (CWL + 8 + tWR - tRTP, at least 0)           RDA inside a
            recovery)                                                              write recovery
bank group  ACT              ACT (tRRD_L)                                          tRRD_L
bank group  RD               RD (tCCD_L, at least 8), WR (CWL + 8 + tWTR_L)        tCCD_L, tWTR_L
bank group  WR               WR (tCCD_L_WR, at least 8), RD (read to write)        tCCD_L_WR
rank        ACT              ACT (tRRD_S); the last four ACTs (tFAW)               tRRD_S, tFAW
rank        PRE              PREpb, PREab, PREsb (tPPD)                            tPPD
rank        RD               RD same rank (tCCD_S, at least 8), WR same rank       tCCD_S, tWTR_S,
                             (CWL + 8 + tWTR_S), RD other rank (8 + rtr_rd +       rank switch
                             rd_pre2), WR other rank (CWL + 8 + rtr_rd + rd_pre2
                             - CL, at least 8)
rank        WR               WR same rank (tCCD_S_WR, at least 8), WR other rank   tCCD_S_WR, rank
                             (8 + rtr_wr + wr_pre2), RD any rank (CL + 8 + 2 -     switch, read to
                             CWL + rtw_extra + rd_pre2 + wr_pre2, at least 8)      write
rank        busy             REFab (tRFC), MRW (tMRD)                              tRFC, tMRD
rank        MRW              REFab (tRFC), MRW (tMRW)                              tRFC, tMRW
==========  ===============  ====================================================  ================

Answers: ACT = max(bank ACT, bank-group ACT, rank ACT and tFAW, busy); PREpb = max(bank PRE,
rank PRE, busy); RD = max(bank RD/WR, bank write recovery, bank-group RD, rank RD, busy); WR =
max(bank RD/WR, bank-group WR, rank WR, busy). PREab = max(the PRE counters of the 32 banks of
the rank, rank PRE, busy); REFab = max(the ACT counters of the 32 banks, busy); MRW = max(the
ACT counters of the 32 banks, the MRW counter). The maxima over 32 banks are balanced trees of
3-bit code compares (five levels; the DDR4 engine's 16 banks take four).

Delay conventions and decisions
===============================

* DDR5 has no additive latency: RD/WR follow ACT by tRCD, read to precharge is tRTP, write
  recovery counts from the end of the write burst at CWL + 8.
* ACT to ACT of one bank is max(tRC, tRAS + tRP): the bank is precharged between two ACTs, at
  the earliest tRAS after the first (by PRE or by an auto-precharge, which starts no earlier
  than ACT + tRAS), and the ACT waits tRP after that. With tRC >= tRAS + tRP, as in the
  standard's speed bins, this is tRC.
* Auto-precharge: the bank's next ACT waits tRP from the time the equivalent PRE would be
  legal (RDA + tRTP, WRA + CWL + 8 + tWR); the ACT + tRAS part is in the ACT's own load above.
* Read with auto-precharge inside a write recovery: the internal precharge of an RDA starts at
  RDA + tRTP (or ACT + tRAS) and does not wait for the write recovery of an earlier WR to the
  bank, so an RD or RDA of the bank waits CWL + 8 + tWR - tRTP after the WR. RD and RDA share
  one answer, so the RD waits as well; the ACT + tRAS term, which could allow an earlier RDA,
  is not used (conservative). With the test plan's DDR5-3200 set the hold is 24 + 8 + 48 - 12
  = 68 nCK against the bank group's write-to-read 24 + 8 + 16 = 48 nCK: a read that follows a
  write of its own bank waits 20 nCK (5 controller cycles) more; reads of other banks are not
  affected. The scheduler of server-ddr5 should prefer other banks after a write (not built).
* Every column command is at least 8 nCK (one BL16 burst, two controller cycles) after the
  previous one of the subchannel: every column load is at least 8.
* Read to write: RL + BL/2 + 2 - WL = CL + 10 - CWL, plus ``rtw_extra`` and one nCK for each 2
  nCK preamble (read and write); it applies to writes of every rank. Write to read in the rank:
  CWL + 8 + tWTR_S / tWTR_L. Across ranks only the data bus matters: the read burst (with its
  preamble) may start ``rtr_rd`` nCK after the end of the write burst; a read after a read of
  the other rank waits the burst, ``rtr_rd`` and the preamble nCK, a write after a write of the
  other rank the burst, ``rtr_wr`` and the preamble nCK.
* tPPD is kept between any two precharge commands of a rank (PREpb, PREab, PREsb).
* REFab and MRW wait until every bank of the rank is tRP past its last precharge (bank open or
  closed state is not tracked here: the scheduler sends REFab and MRW with all banks closed).
  MRW to MRW waits tMRW; MRW to any other command tMRD; REFab to any command tRFC.
* PREsb is followed (it loads tRP into the ACT counters of bank BA of every bank group, and
  tPPD) but has no answer of its own: it belongs to the same-bank refresh (not built).
* The derived delays are registered (one cycle after a register write); the registers are
  expected to change only while no command is issued.

Legal ranges
============

Values above the maximum are saturated to the maximum, never wrapped (nCK). The register file
saturates them once, when a register is written (``doc/registers.rst``, "DDR5 timing"), so the
engine and the scheduler read the same values; the engine asserts that every value it receives
is within its maximum (``ard_timing_ddr5_cfg``, ``a_tim_in_range``). rfcsb, refsbrd and refi
have no maximum below the 16-bit field. The counter widths hold every
derived delay of the maxima without saturation (checked at elaboration): 9 bits per bank
counter (largest CWL + 8 + tWR + tRP = 389), 9 bits per bank-group and rank column or ACT
counter (largest read to write, 266), 12 bits for the busy and MRW counters.

=================================================================================  =========
register                                                                           maximum
=================================================================================  =========
cl, cwl, rcd, rp, rtp, wr, ccd_s, ccd_l, ccd_l_wr, ccd_s_wr, wtr_s, wtr_l,         127
rtw_extra, rrd_s, rrd_l, ppd, rtr_rd, rtr_wr, mrd, mrw
ras, rc, faw                                                                       255
rfc                                                                                2047
=================================================================================  =========

The test plan's DDR5-3200 timing set
====================================

``D5_TIM_3200`` (``ard_ddr5_tim_pkg``) is the reset value of the registers at server-ddr5 and
the setting of the DDR5 tests: tCK 0.625 ns, the 26-26-26 speed bin of DDR5-3200, 16 Gb x4
devices (1 KB page). Source: the DDR5 standard (JESD79-5), the DDR5-3200 speed bin table and
the timing parameter tables by speed (core timing, refresh parameters, mode register timing);
each minimum in ns is rounded up to whole nCK (the standard's own rounding with its guard band
can give one less, as for tRC). The values were checked against the standard's figures as
typed below; the stored public material searched for this check held no copy of the
standard's tables, so the figures were also compared with the DDR5-3200 preset of the same bin
in an open-source DRAM simulator's timing table: CL, CWL, tRCD, tRP, tRAS, tWR, tRTP, tPPD,
tCCD_S, tCCD_S_WR, tCCD_L and tWTR_L agree; it gives tRC 77 (the standard's rounding) and
tCCD_L_WR 16 (the smaller of the standard's two values); the refresh and mode register values
were not compared.

==============  =====  ==================================================================
field           nCK    minimum in the standard
==============  =====  ==================================================================
cl / cwl        26/24  CL 26 (tAA 16.25 ns) of the 26-26-26 bin; CWL = CL - 2
rcd / rp        26     16.25 ns
ras             52     32 ns
rc              78     tRAS + tRP = 48.25 ns (77.2 nCK, rounded up)
rtp             12     max(12 nCK, 7.5 ns)
wr              48     30 ns
ccd_s           8      8 nCK (BL16)
ccd_l           8      max(8 nCK, 5 ns)
ccd_l_wr        32     max(32 nCK, 20 ns): the value with an internal read-modify-write; the
                       smaller second value of the standard (16 nCK, 10 ns) is not used
ccd_s_wr        8      8 nCK
wtr_s / wtr_l   4/16   max(4 nCK, 2.5 ns) / max(16 nCK, 10 ns), from the end of the burst
rtw_extra       2      the project's read-to-write margin (bus turnaround and ODT)
rrd_s / rrd_l   8/8    8 nCK / max(8 nCK, 5 ns)
faw             32     1 KB page (x4): max(32 nCK, 20 ns at 3200 rounded in nCK) = 32
ppd             2      2 nCK
rtr_rd/rtr_wr   2/2    the project's rank-switch gap beyond the burst
rfc             472    tRFC1, 16 Gb: 295 ns
rfcsb           208    tRFCsb, 16 Gb: 130 ns (not used by this engine)
refsbrd         48     tREFSBRD: 30 ns (not used by this engine)
refi            6240   tREFI 3.9 us (refresh manager)
mrd / mrw       23/8   max(16 nCK, 14 ns) / max(8 nCK, 5 ns)
rd_pre2/wr_pre2 1/1    2 nCK read and write preambles
==============  =====  ==================================================================

No value of the set was changed by this check; the package's comment named the speed bin
"3200AN", which is not the bin of CL 26, and now names it by its figures.

Pipeline and timing
===================

One register stage, as in the DDR4 engine: the command decode (rank compare, 6-bit bank
compare), the load code of the class (a small add of the phase and a compare), a max of up to
three codes per counter and the max over a handful of counters per answer feed the answer
registers; the rank answers add the 32-input max tree. Counter updates (a 9- or 12-bit
decrement and a max with the loads) are off the answer path. The derived delays are a
registered stage of their own (at most three saturated 12-bit values added, as in the DDR4
configuration stage).

Synthesis (unit alone, server-ddr5: two ranks, 64 banks; ASAP7 slow corner, 2.5 ns, before
placement; ``syn/run_unit.sh ard_timing_ddr5 server_ddr5 1bfc28f``, the engine's RTL as in
this tree): 51,792 cells, 3,957 registers, worst setup slack +830.8 ps (input to register, 27
levels, ``i_row_cmd`` -> a bank's ACT counter), register to register +1,239.9 ps (27 levels, a
derived delay -> a bank's PRE counter), worst hold slack +101.5 ps; no negative slack. Not laid
out.

Not built
=========

* Same-bank refresh: REFsb answers (per rank and bank index), tRFCsb (REFsb to ACT of the
  refreshed banks), tREFSBRD (REFsb to ACT of another bank), the REFsb-to-REFsb spacing, and
  the PREsb answer. The fields ``rfcsb`` and ``refsbrd`` exist in ``d5_tim_cfg_t`` and are not
  read. The engine asserts that no REFsb reaches it.
* Refresh management (RFMab, RFMsb and their tRFM times), MRR (tMRR, and the read data it
  returns on the bus), power-down and self-refresh entry and exit, ZQ calibration: the later
  refresh and power work. The engine asserts that no MRR reaches it.
* Write CRC and the per-burst adders of partial writes; the second same-bank-group
  write-to-write value (tCCD_L_WR2).
* An instance in a server-ddr5 channel module and a scheduler that reads the answers.

Verification
============

Unit bench ``unit.timing5`` (``dv/unit/timing5``, seeds 1 to 4 in ``seeds``): class-based,
without UVM. ``timing5_ref`` is a reference written from the DDR5 rules above as a rule table
over a command history (the absolute nCK of the last ACT, precharge, auto-precharge start, RD
and WR per bank, the last ACT, RD and WR per bank group, the last four ACTs, the last
precharge, RD, WR, REFab and MRW per rank, the last column command), not from the counters.
``timing5_gen`` drives random streams of every command the engine follows (ACT, PREpb, PREab,
PREsb, REFab, MRW, NOP; RD, RDA, WR, WRA) that fit its own bank state, half of them on the
engine's answer (its earliest phase or one later) and half on a random phase; either is issued
only if the reference, which includes the two commands in flight, calls it legal, and only on
CA phases the other slot and the last cycle's spill leave free. Ten segments of 2,500 cycles
per seed, each from reset with its own timing set (the test plan's DDR5-3200 set, small random
sets of 0 to 12 nCK, random sets of half to twice the DDR5-3200 values) and populated ranks
(both, or one). Every cycle, all 256 bank answers and 6 rank answers are compared with the
reference's earliest legal phase of the cycle two ahead (blocked when none of its four phases
is legal). The run fails unless every command kind, both ways of choosing a phase and every
answer code reached a minimum count. The engine's own assertions (contract, one-hot decodes,
CA slots) run as well.

What was run
============

* ``make lint`` (Verilator -Wall and slang on both DDR4 configurations, which read the DDR5
  files without elaborating them, Verible format check) passes with the engine in
  ``rtl/ard_rtl.f``; the engine itself was linted alone (``verilator --lint-only -Wall`` and
  slang with ``--top ard_timing_ddr5``): no warning of its own files. The Yosys elaboration
  check (``syn/elab.tcl`` with ``TOP=ard_timing_ddr5 FLIST=rtl/ard_rtl.f``) passes on the
  engine alone: no latch, combinational loop, undriven or multiply driven net.
* ``unit.timing5`` seed 1 at a first version of the bench (ten segments of 2,500 cycles):
  6,547,380 answers compared, no mismatch; it failed its minimum counts (2 REFab, 5 MRW), so
  the bench drains a rank now and then for a REFab or MRW.
* ``unit.timing5`` seeds 1 to 4 at the committed bench and engine
  (``python3 dv/run_tests.py --only unit.timing5``): all pass,
  9,428,856 answers compared per seed (twelve segments of 3,000 cycles), no mismatch. Per seed
  about 7,800 to 8,700 ACT, 1,900 to 2,200 PREpb, 230 to 250 PREab, 570 to 640 PREsb, 47 to 65
  REFab, 49 to 57 MRW, 1,950 to 2,440 RD, 570 to 810 RDA, 3,100 to 3,660 WR and 970 to 1,100
  WRA; 8,560 to 9,380 commands on the engine's answer and 9,610 to 9,980 on random phases the
  reference called legal; expected codes free / phase 1 / 2 / 3 / blocked all seen (at least
  97,000 of each). Build 94 s, each run about 5 s (shared 8-core host).
* The bench fails on planted faults, each applied to a copy of the tree (never to the product)
  and run with seed 1: tCCD_L taken as tCCD_S (``ard_timing_ddr5_cfg``: ``rd2rd_l`` from
  ``ccd_s``): 774 mismatches, first a read answer of the same bank group that the engine calls
  free and the reference blocked; the four-activate window's code taken from the oldest entry
  of the current history instead of the next one (``ard_timing_ddr5_rank``): 617 mismatches,
  first an ACT answer that the engine calls free while a fifth ACT inside tFAW is illegal.
