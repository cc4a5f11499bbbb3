==============
Timing engine
==============

``ard_timing`` (``rtl/timing``) holds every DDR4 timing constraint of the channel as counters
in DRAM clocks (nCK) and answers, per bank and command class and per rank for the rank-level
commands, the earliest legal DFI phase of a coming cycle, or *blocked*.

Files: ``ard_timing_pkg`` (counter widths, delay set, answer code), ``ard_timing_cfg``
(derived delays), ``ard_timing_cnt`` (one constraint counter), ``ard_timing_rank`` (rank and
bank-group counters of one rank), ``ard_timing`` (decode, bank counters, answers).

Interfaces
==========

=================  ====  ====================================================================
port               dir   meaning
=================  ====  ====================================================================
``i_tim``          in    timing registers (nCK), see the legal ranges below
``i_dfi``          in    ``wr_crc_en`` (write CRC on) and ``rank_en`` (populated ranks)
``i_row_cmd``      in    the scheduler's registered row command (ACT, PRE, PREA, REF, MRS,
                         ZQCS, ZQCL, PDE, PDX, SRE, SRX) with its phase
``i_col_cmd``      in    the scheduler's registered column command (RD, RDA, WR, WRA)
``o_act_ok``       out   per bank: ACT
``o_pre_ok``       out   per bank: PRE
``o_rd_ok``        out   per bank: RD and RDA
``o_wr_ok``        out   per bank: WR and WRA
``o_rank_ok``      out   per rank and ``ard_pkg::rank_cmd_e``: REF, MRS, ZQ (ZQCS and ZQCL),
                         PREA, SRE, SRX, PDE, PDX
=================  ====  ====================================================================

Every answer is a ``phase_ok_t``: ``blocked`` = not legal on any phase of that cycle, else
``phase`` = the earliest legal phase (any later phase of the cycle is legal as well).

Timing contract
===============

Time is counted in nCK with phase *p* of cycle *c* at nCK 4c + p; the DFI adds the same one
cycle to every command, so the counting can use the cycle in which a command is in
``i_row_cmd`` / ``i_col_cmd``. The answers are registered. The answer in cycle *c* is for a
command that will be in ``i_row_cmd`` / ``i_col_cmd`` in cycle *c+2* and includes every command
that was there up to cycle *c-1*; the two commands still in flight (the scheduler's output
register and its pick of cycle *c+1*) are the scheduler's to account for. The module asserts
that every command it receives (per bank ACT, PRE, RD, WR; per rank the rank commands)
respects the answer given two cycles before.

An answer only ever tightens with the commands it does not yet reflect, except for the power
state: an answer that is blocked because the rank is in power-down or self-refresh (or, for
PDX / SRX, because it is not) stays blocked until the answers reflect the PDE, PDX, SRE or SRX,
two cycles after it was issued. A scheduler that follows the answers therefore leaves at least
three cycles between a CKE command and the next command to that rank; tXP, tCKE and tXS are
of that order or longer at DDR4-3200.

Counters
========

A counter holds *V*, the nCK from the start of the current cycle until its constraint is met.
Each cycle it falls by four (floored at 0); a command on phase *p* with delay *t* raises it to
at least t + p - 4 (counted from the start of the next cycle). A command two cycles after the
next is legal on phase q >= V - 8: the answer code is clamp(V - 8, 0, 4), 4 = blocked. The code
is monotonic in *V*, so the answer of several constraints is the maximum of their codes, and
the code of the next value is the maximum of the code of the decayed current value
(clamp(V - 12, 0, 4)) and the codes of the loads (clamp(t + p - 12, 0, 4), computed once per
load class and shared by all counters). No answer path goes through a counter's adder.

============  =========================  ==================================================
scope         counter                    loaded by (delay)
============  =========================  ==================================================
bank          ACT                        ACT (tRC), PRE and PREA (tRP), RDA (AL + tRTP +
                                         tRP), WRA (write recovery + tRP)
bank          PRE                        ACT (tRAS), RD (AL + tRTP), WR (AL + CWL + 4 +
                                         tWR, with CRC + 1 + wr_crc_dm)
bank          RD/WR                      ACT (tRCD - AL, at least 1)
bank          RD (write recovery)        WR (CWL + 4 + tWR - tRTP, with CRC + 1 + wr_crc_dm;
                                         at least 0)
bank group    ACT                        ACT (tRRD_L)
bank group    RD                         RD (tCCD_L), WR (CWL + 4 + tWTR_L, CRC: + 1 + crc_dm)
bank group    WR                         WR (tCCD_L, at least 5 with CRC), RD (read to
                                         write)
rank          ACT                        ACT (tRRD_S); four-activate history (tFAW)
rank          RD                         RD same rank (tCCD_S), WR same rank (CWL + 4 +
                                         tWTR_S, CRC: + 1 + crc_dm), RD other rank (4 + rtr_rd +
                                         rd_pre2), WR other rank (CWL + 4 (+1) + rtr_rd +
                                         rd_pre2 - CL; floor 4, not binding: below)
rank          WR                         WR same rank (tCCD_S, at least 5 with CRC), WR
                                         other rank (4 (+1) + rtr_wr + wr_pre2), RD any rank
                                         (CL + 4 + 2 - CWL + rtw_extra + rd_pre2 + wr_pre2;
                                         floor 4, not binding)
rank          busy                       REF (tRFC of the refresh mode: tRFC1, tRFC2 or
                                         tRFC4), MRS (tMOD), ZQCS (tZQCS), ZQCL (tZQCL),
                                         PDX (tXP), SRX (tXS)
rank          MRS                        as busy, but MRS (tMRD)
rank          CKE entry                  PDX, SRX (tCKE: minimum CKE high)
rank          CKE exit                   PDE (tCKE), SRE (max(tCKE + 1, tCKSRE + tCKSRX))
============  =========================  ==================================================

The busy time of a REF is ``i_tim.rfc``, which ``ard_ddrc`` takes from the refresh manager's
``o_rfc``: TIM_RFC in 1x, REF_RFC[15:0] (tRFC2) in 2x and REF_RFC[31:16] (tRFC4) in 4x
fine-granularity refresh, registered in the refresh manager and then in the timing engine's
configuration stage like every other value (no path is added). tXSDLL after SRX is not a
timing-engine answer: the refresh manager's rank block holds ACT and column commands of the
rank until it has passed (``doc/units/refresh.rst``).

The four-activate window keeps the counters of the last four ACTs of the rank; the next ACT
waits until the oldest has run out (tFAW after it). Power state per rank: power-down (PDE to
PDX) and self-refresh (SRE to SRX); in either, every answer of the rank except the exit is
blocked, and the exits are blocked outside it. Answers of a rank not set in ``rank_en`` are
blocked.

Answers: ACT = max(bank ACT, bank-group ACT, rank ACT and tFAW, busy); PRE = max(bank PRE,
busy); RD = max(bank RD/WR, bank write recovery, bank-group RD, rank RD, busy); WR = max(bank
RD/WR, bank-group WR, rank WR, busy). REF, ZQ = max(the ACT
bank counters of all 16 banks of the rank (every bank precharged for tRP), busy); MRS the same
with the MRS counter; PREA = max(the PRE bank counters of the rank, busy); SRE, PDE = max(the
ACT bank counters, busy, CKE entry); SRX, PDX = CKE exit.

Delay conventions and decisions
===============================

* Posted CAS: RD/WR may follow ACT by tRCD - AL; read to PRE is AL + tRTP; write recovery is
  counted from the end of the write burst at AL + CWL + 4 (+1 nCK with CRC).
* Auto-precharge: the bank's ACT waits tRP from the time the equivalent PRE would be legal; the
  tRAS part of the auto-precharge start is covered by the tRC counter of the ACT.
* Read with auto-precharge inside a write recovery. The DDR4 standard ("Read with Auto
  Precharge") starts the internal precharge of an RDA at the later of RDA + AL + tRTP and
  ACT + tRAS; it does not wait for the write recovery of an earlier WR to the bank, which must
  have ended by then (WR to precharge: AL + CWL + BL/2 + tWR). The controller therefore must not
  issue an RDA before WR + (AL + CWL + 4 + tWR) - (AL + tRTP) = WR + CWL + 4 + tWR - tRTP: AL
  cancels. With write CRC on, the write recovery is the PRE rule's (one more nCK of burst and
  the CRC-with-DM adder wr_crc_dm, tWR_CRC_DM), and so is this hold. Gear-down mode changes no
  delay in nCK (the scheduler puts every command on an even nCK, which can only be later); the
  CA parity latency cancels as everywhere. RD and RDA share one answer (``o_rd_ok``), so the
  bank's write-recovery counter holds every read of the bank, not only the RDA; the scheduler
  is not involved. The ACT + tRAS term, which could allow an earlier RDA, is not used
  (conservative).
* Cost of that hold: an RD or RDA to the bank of an earlier WR waits CWL + 4 + tWR - tRTP
  (plus the CRC terms) instead of the bank group's CWL + 4 + tWTR_L (same CRC terms), that is
  tWR - tWTR_L - tRTP nCK longer when that is positive; reads of other banks are not affected.
  The cost is zero when tWTR_L + tRTP >= tWR, as in the test plan's fixed DDR4-3200 set (tWR 24,
  tWTR_L 12, tRTP 12); in the test plan's random legal ranges (tWR 24..30, tWTR_L 12..14, tRTP
  12..16) it is at most 6 nCK (1.5 controller cycles) per read that follows a write of its own
  bank within the write recovery. In flight (the two commands that the answers do not yet
  include) the scheduler's bank-group WR-to-RD mask already blocks the read, since every
  WR-to-RD delay is longer than two cycles.
* The CA parity latency PL delays every command inside the device by the same amount and cancels
  in every command-to-command delay; it is not used. Read to write is RL - WL + 6 = CL - CWL + 6
  (AL and PL cancel).
* A 2 nCK preamble adds one nCK where a new preamble must fit between two bursts: read to write
  (each preamble), rank switches (the preamble of the second burst), write to read across ranks.
* Write to read across ranks: the read burst (with its preamble) may start rtr_rd nCK after the
  end of the write burst.
* Column spacing. Column commands of one rank are at least tCCD_S (4 nCK) apart. A column
  command to another rank is spaced only by the data-bus rules (rank switch, read to write,
  write to read; test plan, "Data-bus rules"); of these only a RD after a WR of another rank
  can come less than 4 nCK later. The counters load the rules above; their floor of 4 nCK never
  binds, because a counter answers for commands at least three cycles (9 nCK) after the one
  that loaded it. Within the two cycles that the scheduler has in flight, its floor
  (``ard_sched_pkg``, ``kp_table``, ``wr_dr``) puts a RD at least CWL - CL + 4 (+1 with CRC) +
  max(rtr_rd, rtr_wr) + rd_pre2 + 2 nCK after a WR of another rank, and at least 1 nCK (one
  column command per cycle). At the test plan's set (CWL 16, CL 22, rtr_rd = rtr_wr = 2, 1 nCK
  preambles, write CRC off) that minimum is 2 nCK, the read burst starting 4 nCK after the
  write burst; with CWL 20 and rtr_rd 4 it is 8 nCK.
* REF, MRS, ZQ, SRE and PDE wait until every bank of the rank is tRP past its last precharge
  (also for PDE, where DDR4 allows an earlier entry: conservative). Bank open/closed state
  is not tracked here: the scheduler sends rank commands only with all banks closed.
* The derived delays are registered (one cycle after a register write); the registers are
  expected to change only while no command is issued.

Legal ranges
============

Values above the maximum are saturated to the maximum, never wrapped (nCK). The register file
saturates them once, when a register is written (``doc/registers.rst``, "DRAM timing"; REF_RFC's
tRFC2 and tRFC4 at rfc's maximum), so the engine, the scheduler and the refresh manager read the
same values; the engine asserts that every value it receives is within its maximum
(``ard_timing_cfg``, ``a_tim_in_range``). pl and refi have no maximum below the 16-bit field.

==========================================================================  =========
register                                                                    maximum
==========================================================================  =========
cl, cwl, al, rcd, rp, rtp, wr, ccd_s, ccd_l, rrd_s, rrd_l, wtr_s, wtr_l,    63
xp, mrd, cke, cksre, cksrx, rtr_rd, rtr_wr, rtw_extra, wr_crc_dm
faw                                                                         127
ras, rc, mod, zqcs                                                          255
rfc, xs, zqcl                                                               2047
==========================================================================  =========

Counter widths: 9 bits per bank counter (largest delay: AL + CWL + 5 + tWR + wr_crc_dm + tRP
= 320 nCK; the write-recovery hold of reads is at most CWL + 5 + tWR + wr_crc_dm = 194 nCK),
8 bits per bank-group and rank column/ACT counter, 12 bits for the rank busy and
MRS counters.

Pipeline and timing
===================

One register stage: command decode, load selection and the code compares feed the answer
registers directly. Deepest path: the bank decode of the command (6-bit compare), the load code
of the class (a small add of the phase and a compare), a max of three codes per counter, the
max over a handful of counters per answer and, for the rank answers, a balanced 16-input max
tree of 3-bit codes. Counter updates (a 9- or 12-bit decrement and a max with the loads) are
off the answer path.

Verification
============

The write-recovery hold of reads is tested at the top level by ``wr_recovery`` (both
configurations, seed 1 without and seed 2 with write CRC, test plan), which sets tWR 30,
tWTR_L 12, tRTP 12 and the closed-page policy and checks every RDA on the DFI against the
standard's rule, beside the device model and the command monitor, and by ``rand_timing``
(random legal timing sets). The engine's contract assertions (every command respects the
answer given two cycles before) cover the new answer term like the others.

No committed unit testbench (the block's unit testbenches are the codec's, the CAM's and the
monitor's). Run during development, with a scratch bench outside the repository: random
command streams in both configurations (every command kind, each slot on a random phase,
about half of the commands on their earliest legal nCK) against an independent reference
that keeps the absolute nCK of the last command of each kind per bank, bank group and rank and
derives every earliest time from the rules above; every answer of every bank and rank is
compared each cycle, 20,000 cycles per run, with the default DDR4-3200 set, random timing sets
(values past the legal maxima included), short rank busy times, one rank not populated and a
dominant tFAW. All runs pass with the contract assertions on; four injected one-line faults
(read-to-write gap, the decay offset of the answer code, the tFAW history entry, PREA's bank
reload) were each caught.

Synthesis (unit alone, ASAP7 slow corner, 2.5 ns, before placement, OpenROAD flow): at
automotive-x8, 14,902 cells, 1,112 registers, worst setup slack +943 ps (command input to a bank
counter's update, 24 levels), register to register +1,345 ps. With the write-recovery counter
of every bank (tree ``be07075``, ``syn/run_unit.sh ard_timing automotive_x8 be07075``): 16,139
cells, 1,265 registers, worst setup slack +875.7 ps (input to register, 24 levels,
``i_col_cmd[43]`` -> the rank's WR counter), register to register +1,278.4 ps (26 levels, a
derived delay -> a bank's PRE counter), worst hold slack +103.2 ps; no negative slack. The server-rdimm run (four times
the banks) did not finish within 25 minutes on a shared machine and was not measured.

Not in this unit or not built
=============================

* tXSDLL (reads after self-refresh exit wait for DLL lock) is kept by the refresh manager's rank
  block (REF_XSDLL, doc/units/refresh.rst), not by this engine; tRDPDEN / tWRPDEN are not
  separate constraints (the bank idle condition of PDE and SRE covers them).
* Gear-down mode (even nCK only) is left to the scheduler's phase choice.
* Per-bank refresh and DDR5 constraints.
