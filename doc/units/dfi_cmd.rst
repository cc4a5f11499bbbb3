=====================
DFI command stage
=====================

``ard_dfi_cmd`` (``rtl/sched``) turns the scheduler's registered row and column commands into
the DFI 1:4 command interface: the DDR4 command truth table on the four phases, CA parity,
CKE, ODT and the read data enable. Submodules: ``ard_dfi_cmd_win`` (per-rank phase windows
started by a command) and ``ard_dfi_cmd_dly`` (a programmable delay of a per-phase stream).

Interfaces
==========

Inputs: ``i_row_cmd``, ``i_col_cmd`` (each with its phase), the final commands of the command
integrity monitor ``ard_cim`` (the scheduler's registered commands after the monitor's injection
and blocking: a blocked command has ``valid`` low and leaves a deselect on its phase). The
scheduler never puts its two commands on one phase (``ard_sched`` and ``ard_timing`` assert
it on its commands, before the monitor's injection); the monitor's early-phase injection can,
and with
checking only the monitor flags the column command and lets it pass: the row command then takes
the phase and the column command is dropped whole (no read data enable, no ODT, its write data
masked as for a blocked WR). Further inputs: ``i_par_inv`` (per phase, invert the CA parity: the
monitor's diagnostic injection), ``i_wr_drop`` / ``i_wr_drop_phase`` (a WR of the scheduler that
the monitor blocked, and the scheduler's phase of its column command), ``i_cke`` (per rank, a
level that holds CKE low: the initialization sequencer's),
``i_reset_n``, and the registers ``i_dfi`` (ODT maps, ``trddata_en``, ``tphy_wrlat``,
``ca_parity_en``, ``wr_crc_en``) and ``i_tim`` (CL, CWL, preambles). Outputs: the DFI command
signals per phase (see the block specification, "DFI conventions"), ``dfi_rddata_en`` /
``dfi_rddata_cs_n`` per phase, and ``o_wrdata_mask``: per phase, the data phases of a blocked
or dropped WR (``tphy_wrlat`` phases after the scheduler's phase of it, 4 phases, 5 with write
CRC), with which ``ard_channel``
clears ``dfi_wrdata_en`` (and sets ``dfi_wrdata_cs_n``) of the write path, since the write path
sends the data of every WR of the scheduler.

Latency: a command in the inputs in cycle *c* is on the DFI in cycle *c+1*. Every output is a
register.

Truth table
===========

================  ======  ===================  ======================================  ======
command           ACT_n   RAS_n CAS_n WE_n     address                                 CS_n
================  ======  ===================  ======================================  ======
ACT               0       row A16 A15 A14      A17..A0 = row                           rank
PRE / PREA        1       0 1 0                A10 = 0 / 1                             rank
RD / RDA          1       1 0 1                A10 = AP, A12 = 1, A9..A3 = C9..C3      rank
WR / WRA          1       1 0 0                as RD                                   rank
REF               1       0 0 1                0                                       rank
SRE               1       0 0 1                0, CKE low from this phase              rank
MRS               1       0 0 0                A17, A13..A0 = op code; BG/BA = MR      rank
ZQCS / ZQCL       1       1 1 0                A10 = 0 / 1                             rank
PDE / PDX / SRX   x       deselect             CKE low (PDE) / high from this phase    all 1
idle phase        1       1 1 1                0, BG = BA = 0                          all 1
================  ======  ===================  ======================================  ======

Address bits not named are 0 (A2..A0 of a column command, A17, A13 and A11). ``dfi_ras_n``,
``dfi_cas_n`` and ``dfi_we_n`` always equal A16, A15 and A14 (the same DDR4 pins), so on an ACT
they carry row bits. BG/BA of PRE, RD, WR, REF carry the command's bank fields (don't-care for
PREA and REF).

CA parity: with ``ca_parity_en`` set, every phase carries the even parity over ACT_n, A17..A0
(RAS_n, CAS_n and WE_n included as A16..A14), BG and BA of that phase, idle phases included
(their parity is 0); with it clear ``dfi_parity_in`` is 0. The parity is that of the final
command, after the monitor's blocking: the parity of each slot's command is formed from its
fields in parallel with the monitor's checks, and the phase multiplexer (row command, column
command or deselect, by the final ``valid``) selects it, so the block decision only drives the
last multiplexer before the output register. ``i_par_inv`` inverts the parity of its phase (with
``ca_parity_en`` set). DDR4 samples PAR with the command on the same clock; the parity latency
PL (``tim.pl``) delays the command's execution inside the device, which the read and write
latencies of the DFI settings include (``trddata_en``, ``tphy_wrlat``), and needs no change of
the parity timing here.

CKE
===

Per rank, a command state (reset high) goes low from the phase of a PDE or SRE and high from
the phase of a PDX or SRX, across cycle boundaries; ``dfi_cke`` is that state AND ``i_cke``, so
the initialization sequencer can hold CKE low on its own. ``ard_channel`` does not apply the
refresh manager's level: CKE changes only with the final commands, so a PDE, PDX, SRE or SRX
that the monitor blocked does not reach the DRAM (the monitor's recovery re-issues it).

ODT
===

Chosen windows (nCK, in command time: the DRAM applies the write latency minus 2 to its ODT
pin, so a window given with the command lines up with the data burst):

* write to rank *t*: every rank of ``wr_odt_map[t]`` from the WR's nCK for 6 nCK (BL8), one more
  with a 2 nCK write preamble and one more with write CRC (10 beats);
* read from rank *t*: every rank of ``rd_odt_map[t]`` from the RD's nCK + CL - CWL for 6 nCK,
  one more with a 2 nCK read preamble (the read burst arrives RL - WL = CL - CWL nCK later than
  a write burst of the same command time).

Windows of several commands merge per rank. CL - CWL is saturated to 63 nCK.

Read data enable
================

For each RD or RDA on phase *p*, ``dfi_rddata_en`` is high on the four phases from nCK
p + ``trddata_en``, crossing cycle boundaries, and ``dfi_rddata_cs_n`` is low for the target
rank on the same phases. ``trddata_en`` is saturated to 63 phases. Reads are at least 4 nCK
apart, so the bursts never overlap.

Pipeline
========

Stage 0 (combinational, cycle *c*): command encoding of both slots, per-phase selection,
parity, CKE, window starts; the windows' remaining-phase counters and the delay lines
(``ard_dfi_cmd_dly``: 16 cycles of per-phase history, a select of two history cycles and a
phase shift) are registers. Stage 1: the output registers.

Verification
============

No committed unit testbench. Run during development with a scratch bench outside the
repository, in both configurations: random row and column commands on random phases, random
i_cke and i_reset_n, the default and random registers (CL, CWL, preambles, trddata_en up to
past its maximum, CRC, CA parity, random ODT maps); every output phase is compared with an
expectation built from the list of commands at absolute DFI nCK (truth table, parity by
count of ones, CKE, ODT and read-enable windows), 20,000 cycles per run; all pass. The bench
found that reads carried WE_n low (fixed). Four injected one-line faults (delay-line phase
select, window length carry, CKE phase compare, PREA's A10) were each caught.

Synthesis (unit alone, server-rdimm, ASAP7 slow corner, 2.5 ns, before placement, OpenROAD
flow): 4,444 cells, 734 registers, worst setup slack +1,193 ps (register input to ODT, 16
levels), register to register +1,849 ps.

Not in this unit
================

* 2T command timing is not built; gear-down is the scheduler's phase choice (doc/units/sched.rst).
* Output inversion of the RDIMM B side and the register's parity handling are the PHY's and
  the RCD's.
