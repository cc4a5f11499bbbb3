DDR5 RDIMM device model of the DFI agent (server-ddr5)
======================================================

The DFI agent's DDR5 device model is the reference that the DDR5 back end of server-ddr5 runs
against (architecture page, "Next release: DDR5 with two subchannels and same-bank refresh",
and "Verification architecture"). It is written from the DDR5 standard (command truth table,
bank state and timing rules) and from the specification's pages, independent of the
controller's RTL; its timing values come from a ``d5_tim_cfg_t`` (``ard_ddr5_tim_pkg``) that the
test gives it. This page describes what it models, how a test drives it, what its unit bench
checks and what it does not model.

Classes and interface
---------------------

All in ``dv/agents/dfi/``, in the package ``ard_dfi_agent_pkg`` beside the DDR4 model:

=======================  ==========================================================================
file                     content
=======================  ==========================================================================
``ard_dfi5_if.sv``       DFI 1:4 signals of one subchannel: per phase the 14-bit CA word
                         (``dfi_address``), CS_n per rank, ``dfi_parity_in``, ``dfi_reset_n``,
                         ``dfi_wrdata_en``, ``dfi_rddata_en``, ``dfi_rddata_valid`` and
                         ``dfi_alert_n``; 320-bit ``dfi_wrdata`` and ``dfi_rddata`` (8 beats x 40
                         pins per controller cycle, bit (2p + b) x 40 + pin is beat 2p + b on
                         phase p). Parameters ``NUM_RANKS`` and ``NUM_PINS`` (``ddr5_cfg_t``'s
                         ``NUM_RANKS`` and ``SUBCH_PINS``). server-ddr5 has two instances.
``ard_ddr5_decode.svh``  the command decoder (the model's front end): one phase at a time, CS_n,
                         CA and parity in, decoded commands (with the nCK of their first cycle)
                         and CA parity errors out.
``ard_ddr5_rank.svh``    bank state and timing rules of one rank (32 banks in 8 bank groups).
``ard_ddr5_bus.svh``     data-bus rules between bursts: turnarounds and rank switches.
``ard_ddr5_model.svh``   one subchannel: sampling, checks, registering clock driver (CA parity,
                         ALERT_n, dropped commands), storage, read and write data, fault knobs.
``ard_ddr5_rdimm.svh``   the RDIMM: two ``ard_ddr5_model`` (``sc[0]``, ``sc[1]``) on two
                         interfaces with one timing set; ``run()``, ``errors()``, ``report()``.
=======================  ==========================================================================

Timing of the DFI
-----------------

``run()`` counts controller cycles from its first clock edge: DFI cycle c holds nCK 4c..4c+3,
phase 0 first. A value sampled at an edge is the controller's output of the cycle before; the
model drives read data, valid and ALERT_n at an edge for the cycle that follows. Settings
(public fields):

=================  ===========================  =================================================
field              default                      meaning
=================  ===========================  =================================================
``wr_lat``         CWL of the timing set        WR (first cycle) to its first write data phase
``rd_lat``         CL of the timing set         RD (first cycle) to its first valid phase
``tphy_rdlat``     8                            ``dfi_rddata_en`` phase to its valid phase
``parity_en``      0                            CA parity checked by the registering clock driver
``par_err_fatal``  1                            a parity error is a violation (0: the test injects)
``alert_on``       8                            nCK from the failing phase to ALERT_n low
``alert_pw``       64                           nCK of ALERT_n low
=================  ===========================  =================================================

A write's 16 beats are taken from ``dfi_wrdata`` on the 8 phases from WR + ``wr_lat`` (two
beats a phase), each with ``dfi_wrdata_en`` high; a read's burst is driven on the 8 phases from
RD + ``rd_lat`` with ``dfi_rddata_valid``, and ``dfi_rddata_en`` must be high on the 8 phases
``tphy_rdlat`` before them. An enable where no burst belongs, or missing inside one, is a
violation (``WRDATA``, ``RDDATA_EN``); a write burst with a missing phase is not stored.
``rd_lat`` must exceed ``tphy_rdlat`` by 5 and ``wr_lat`` must be at least 5 phases, so that a
command decoded at the end of a cycle (a two-cycle command whose second cycle spills into the
next cycle) is known before its first data phase.

Rules checked
-------------

Every decoded command is checked as the controller sent it (also a command that the
registering clock driver then drops), with its first cycle's nCK. The rule name starts every
report (``err_count[rule]``, ``count(rule)``); a test reads the counts.

============================  ====================================================================
rule                          check
============================  ====================================================================
``BANK``                      ACT to an open bank; RD or WR to a closed bank; REFab with a bank
                              open
``tRCD``                      ACT to RD or WR of the bank
``tRP``                       precharge (PREpb, PREab, PREsb) to ACT or REFab of the bank
``tRAS``                      ACT to a precharge of the bank; also an ACT before the auto-
                              precharge of an RDA or WRA that tRAS delays
``tRC``                       ACT to ACT of the bank
``tRTP``                      RD to a precharge of the bank; an ACT before RDA's auto-precharge +
                              tRP
``tWR``                       end of the write burst (WR + CWL + 8) to a precharge of the bank; an
                              ACT before WRA's auto-precharge (end of burst + tWR) + tRP
``tCCD_L``/``tCCD_S``         RD to RD of the rank, same / other bank group
``tCCD_L_WR``/``tCCD_S_WR``   WR to WR of the rank, same / other bank group
``tRRD_L``/``tRRD_S``         ACT to ACT of the rank, same / other bank group
``tFAW``                      a fifth ACT of the rank inside the four-activate window
``tWTR_L``/``tWTR_S``         end of a write burst to RD of the rank, same / other bank group
``tPPD``                      precharge command to precharge command of the rank
``RTW``                       read burst to write burst, any rank: ``rtw_extra + rd_pre2`` idle
                              nCK
``RTR_RD``                    read bursts of two ranks: ``rtr_rd`` idle nCK
``RTR_WR``                    write bursts of two ranks: ``rtr_wr`` idle nCK
``WTR_RANK``                  write burst to read burst of another rank: ``rtr_rd + wr_pre2`` idle
                              nCK
``tMRD``                      MRW to any other command of the rank
``tMRW``                      MRW to MRW of the rank
``tRFC``                      REFab to any command of the rank (a busy window of tRFC)
``ILLEGAL``                   an encoding the decoder rejects (reserved op code, two ranks
                              selected, a chip select of the target rank low in the second cycle,
                              a cut two-cycle command)
``UNMODELED``                 a command the model does not model (below), unless
                              ``allow_unmodeled``
``BL16``                      RD or WR whose column bits C3..C0 are not zero
``CAPAR``                     a CA parity error with ``par_err_fatal`` set
``WRDATA``                    ``dfi_wrdata_en`` outside or missing inside a write burst
``RDDATA_EN``                 ``dfi_rddata_en`` outside or missing before a read burst
============================  ====================================================================

The gaps between bursts are the model's reading of the comments of ``d5_tim_cfg_t``
(``rtw_extra``: the read-to-write gap beyond RL + BL/2 - WL; ``rd_pre2`` adds to it;
``wr_pre2`` adds to the write-to-read gap); the timing engine's page is the reference where the
two differ. Write recovery and write-to-read are counted from the end of the burst, WR + CWL +
8 nCK for BL16.

Registering clock driver and devices
------------------------------------

With ``parity_en`` the registering clock driver checks the even CA parity of every phase (the
parity of the 14 CA bits and the parity bit, as the decoder defines it). A failing phase drops
the command whose first or second cycle it is, pulls ALERT_n low ``alert_on`` nCK later for
``alert_pw`` nCK, and drops every later command of the subchannel until ALERT_n rises; a
further error inside that window starts no new pulse. The devices keep their bank state (the
commands never reached them): a dropped WR stores nothing, a dropped RD returns nothing (no
valid), and a dropped ACT leaves the bank closed in the devices while the rank checker, which
follows the commands as sent, has it open.

Storage is sparse, one 640-bit burst (16 beats x 40 pins, bit beat x 40 + pin, DQ0..DQ31 then
CB0..CB7) per rank, bank group, bank, row (R17..R0) and column C10..C4 (storage key:
``make_key``; ``line_key`` takes a ``ddr5_line_addr_t``). A burst never written reads as a
fixed pseudo-random pattern of its key (``pattern``); ``peek`` and ``poke`` give the tests a
back door. A read takes its data when the model decodes it.

Faults on reads
---------------

Each knob applies to the next read the devices execute (a one-shot knob is then spent), in the
style of the DDR4 model's fault API:

* ``inject_data_fault(kind, is_device, index, beats, persistent)``: pin ``index`` (DQ0..DQ31
  = 0..31, CB0..CB7 = 32..39) or x4 device ``index`` (pins 4 x index .. + 3), flipped
  (``DF_FLIP``) or stuck at 0 or 1 (``DF_STUCK0``, ``DF_STUCK1``) on the beats set in
  ``beats`` (``16'h00ff``: codeword 0, ``16'hff00``: codeword 1, ``16'hffff``: both); with
  ``persistent`` on every read until ``clear_faults()``.
* ``inject_addr_fault(key_xor, count)``: the next ``count`` reads return the burst stored at
  their key XOR ``key_xor`` (another address's burst).
* ``inject_swap_halves(count)``: beats 8-15 come first, then beats 0-7.
* ``inject_drop_valid(count)``: the burst is driven without ``dfi_rddata_valid``.
* ``inject_extra_valid(count)``: one valid phase (random data) follows the burst.

``faults_pending()`` tells how many knobs are still armed. Counters: ``n_data_faults``,
``n_addr_faults``, ``n_swaps``, ``n_no_valid``, ``n_extra_valid``.

DRAM reset
----------

``dram_reset()`` is the devices' RESET_n: the top-level environment calls it when a test holds
the DRAM's reset low with the controller's (the server-ddr5 ``reset`` test, as the DDR4 model
sees RESET_n). Every bank closes in the devices and in the rank checkers, the data-bus history,
bursts in flight, expected ``dfi_rddata_en`` phases, the ALERT_n window and a two-cycle command
cut by the reset are dropped without a report, and decoding starts again at the next idle bus
cycle; the stored data and the armed fault knobs are kept. The model
does not sample ``dfi_reset_n`` itself.

Not modelled
------------

Decoded but not modelled (reported as ``UNMODELED`` unless ``allow_unmodeled`` is set, so
that a test never passes over them silently): same-bank refresh (REFsb, with tRFCsb and
tREFSBRD), refresh management (RFMab, RFMsb), MPC (ZQ calibration, among others), VrefCA,
self-refresh and power-down entry and exit, write pattern, and MRR (no mode-register data is
returned). Not checked: tREFI and refresh postponement, the mode registers' contents (MRW is
only timed), DDR5 write CRC, ODT and the non-target ODT chip select, write leveling and
training, the DRAM reset and initialization sequence, CA errors other than parity (no CA pin
fault knob yet), write-side data faults, and timing across a change of the timing set while
traffic runs (``set_timing`` is for an idle bus).

Unit bench (``unit.ddr5_model``)
--------------------------------

``dv/unit/ddr5_model/`` drives the DDR5 DFI command stage (``ard_dfi_cmd_ddr5``, two ranks, CA
parity on) from a generator (``ddr5m_gen``) that places commands at nCK times the stage can
carry (one row and one column command per cycle, no two CA words on a phase) and keeps the DDR5
rules with its own conservative timing: one spacing for every ACT (the largest of tRRD_S,
tRRD_L and tFAW / 4), one for column commands of one kind and rank (the largest tCCD), a long
turnaround between kinds or ranks. The bench itself drives the write data and
``dfi_rddata_en``. Its program, on each seed:

#. legal traffic (400 operations: reads of written lines, writes with random data, 10 % with
   auto-precharge, MRW and REFab now and then): no model error, every read returns the data
   written;
#. every rule of the table above from ``BANK`` to ``tRFC`` planted once, in random order, each
   from an idle subchannel by a short directed sequence that misses its rule by 1 nCK and keeps
   every other, with 30 legal operations after each: exactly one model error, under the rule's
   name (26 plants: ``BANK`` for ACT to an open bank and for RD to a closed bank, ``tWR`` for a
   precharge and for the ACT after WRA). Two rules cannot be missed alone when the set has
   tFAW <= 4 x tRRD_S or tRC <= tRAS + tRP (the test plan's DDR5-3200 set has both): their
   plants widen that one value, in the generator and in the model, for their own sequence;
#. a CA parity error on the first cycle of a RD and, separately, of a WR, each followed by a RD
   inside the ALERT_n window: one parity error, two dropped commands, ALERT_n low for exactly
   ``alert_pw`` nCK, no data for the dropped reads, the dropped write's line keeps its old data,
   and reads after the window return data;
#. every data-fault knob once on a read of a written line (pin flip, pin stuck at 0, pin stuck
   at 1, device flip, device stuck at 1 on a random half or both, address fault to the
   neighbouring column, swapped halves, missing valid, extra valid), followed by a clean read:
   the read returns exactly the burst the bench derives from the written one (so only the
   named pins and beats change), and the knob is spent; then a persistent x4 device flip on
   random beats over reads of two lines, cleared (``clear_faults``) before a third read, which
   is clean;
#. legal traffic again.

The model under test is subchannel 0 of an ``ard_ddr5_rdimm``; its subchannel 1 sees an idle
bus (every chip select high) and must decode no command and report nothing, in as many cycles.
Two subchannels with traffic at once are not run here (the DFI command stage's bench runs two
stages with their decoders; the model instances share no state).

Seed 1 runs the test plan's DDR5-3200 set (``D5_TIM_3200``), seeds 2 to 4 a random set around
it (each value plus 0 to 3 or 4 nCK). Before the traffic, ``ddr5m_cpp_check`` runs the C++
model's DDR5 self-test and checks the C++ address map and two-codeword line through DPI
(section below).

Results (tree ``0692fe8``, ``python3 dv/run_tests.py --only unit.ddr5_model``): seeds 1 to 4
pass; each runs 51,413 to 55,988 controller cycles (1,580 traffic operations, 26 plants, 69
checks, 756 to 807 reads compared, 10 faulted reads) in about a second; the build takes 50 to
80 CPU s.

The bench fails on a faulty model: in a copy of tree ``d1c879d`` (the bench before the
persistent-fault step) with two faults planted in the model
(the tWTR_L check taking tWTR_S; a pin fault applied to the next pin), seed 1 fails with 13
errors: the tWTR_L plant is reported as "model errors 0 (tWTR_L: 0), expected 1", and the reads
under the three pin-fault knobs return other data than the bench derives.

C++ model: subchannel mapping and two-codeword line
---------------------------------------------------

``dv/model/ard_model.h`` / ``.cpp``: ``Ddr5Map`` maps an AXI address to subchannel, rank, bank
group, bank, row and column by the units page's address map (``doc/units/ddr5.rst``, "Address
map"); ``Ddr5Codec`` encodes both codewords of a line with the folded address and half index,
decodes both and classes the line by the worse. DPI (``ard_model_pkg``):
``ard_model_ddr5_map`` (line address in the ``ddr5_line_addr_t`` layout, -1 outside the map),
``ard_model_ddr5_encode`` (check symbols of both halves), ``ard_model_ddr5_decode`` (class of
each half and of the line, with up to two marked devices), ``ard_model_ddr5_line_selftest``.
The self-test and the checks of ``ddr5m_cpp_check`` run in ``unit.ddr5_model``: the map against
the bench's own reading of the units page on random addresses, select bits and hash masks; the
line code on bursts in the device model's pin layout (clean: no error; one x4 device flipped in
one half: CE of that half only; swapped halves: ADDR). The DDR4 parts of the C++ model are
unchanged.

