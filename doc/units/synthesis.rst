=======================
Synthesis and timing
=======================

The design is synthesized with the stock OpenROAD flow (Yosys with the slang front end, ABC,
OpenROAD) on ASAP7 and timed with OpenSTA at the slow corner. ``syn/`` holds the constraints
and the flow settings; nothing of the flow itself is copied into the repository.

Files
=====

===================  ========================================================================
file                 content
===================  ========================================================================
``syn/ard.sdc``      clocks, clock relations, crossing bounds, input and output delays; one
                     file for the top level and for every unit synthesized alone
``syn/config.mk``    flow design configuration: top level of automotive-x8 by default,
                     server-rdimm with ``ARD_CONFIG``, one unit with ``ARD_UNIT``
``syn/run_unit.sh``  synthesizes one unit (or ``top``) of a commit snapshot through the flow's
                     synthesis step and reports setup and hold timing with OpenSTA
``syn/sta.tcl``      the OpenSTA report run by ``syn/run_unit.sh``
``syn/elab.tcl``     Yosys elaboration check (``make elab``)
===================  ========================================================================

How to run
==========

``FLOW_HOME`` points to the flow directory of OpenROAD-flow-scripts. One unit, the main
configuration, the last commit::

    syn/run_unit.sh ard_sched server_rdimm HEAD

The script exports the commit's ``rtl/`` into ``build/synth/snap_<commit>`` (so that edits in
the working tree do not disturb a run), runs the flow's ``synth`` target with
``DESIGN_CONFIG=syn/config.mk ARD_UNIT=ard_sched ARD_CONFIG=server_rdimm`` and then
``sta syn/sta.tcl`` on the netlist ``1_2_yosys.v``. The unit is the synthesis top; its ``CFG``
parameter is overridden from the command line (``VERILOG_TOP_PARAMS``), so no wrapper is
needed. Results are in ``build/synth/<commit>/<configuration>/<unit>/`` (``synth.log``,
``sta.log``). It prints the cell and register counts, the worst setup and hold slack and, for
each report group (register to register, input to register, register to output, input to
output), the worst path with its logic levels. It exits nonzero when synthesis fails (or
exceeds ``ARD_TIMEOUT``) or the worst setup or hold slack is negative, and writes one line
``<unit> <cells> <setup slack> <hold slack> <status>`` into ``summary.txt`` there (status
``ok``, ``negative-slack`` or ``not-complete``). ``top`` in place of a unit synthesizes the
configuration's top wrapper. ``ARD_SNAPSHOT=<dir>`` times a prepared tree instead of a commit.

``make synth``
--------------

``make synth`` synthesizes and times the main configuration, server-rdimm, unit by unit (the
whole configuration is past 700,000 cells): every unit instantiated in ``rtl/top/ard_ddrc.sv``
and in its channel module ``rtl/top/ard_channel.sv``, a repeated unit (the four ports) once, from the working tree (``ARD_SNAPSHOT=.``), with the RAM
macros in place (``ARD_MAKE_ARGS`` is cleared, so no memory mock can be passed in) and a time
limit of ``SYNTH_TIMEOUT`` seconds per unit (3,600 by default). The units, in
``SYNTH_UNITS``: ard_regs, ard_port, ard_arb, ard_rdq, ard_wrq, ard_refresh, ard_sched,
ard_timing, ard_cim, ard_dfi_cmd, ard_wrpath, ard_rdret, ard_errlog, ard_scrub, ard_dfi_seq,
ard_safety. Units inside another are synthesized as part of it: ard_port_wdog in ard_port,
ard_ecc_syn and ard_ecc_dec in ard_rdret, ard_ecc_enc in ard_wrpath. The reset synchronizers
(``ard_rst_sync``, common cells at the top level) are timed only in a top-level run. The target
fails if any unit does not complete or has a negative setup or hold slack, and ends with a
table of unit, cells, worst setup and hold slack and status, read from the units'
``summary.txt`` in ``build/synth/worktree/server_rdimm/``. It takes hours (ard_rdret alone
about an hour on a loaded machine) and runs outside the per-landing CI. The recipe was run
with one unit, ``make synth SYNTH_UNITS=ard_refresh`` (working tree, ``rtl/`` as in commit
``57a240b``): ard_refresh 6,943 cells, worst setup 1075.3 ps, hold 96.0 ps, status ok, and the
table printed as described.

Run whole, tree ``099f9a2`` (a clone of that commit, ``make synth`` started 2026-12-20 at 03:56
UTC in a flow slot of the shared host, the units one after the other, ``SYNTH_TIMEOUT`` 3,600
s). Figures of the units that had finished when this page was written, from each unit's
``summary.txt`` and the per-group lines that ``syn/run_unit.sh`` prints (slack in ps, setup at
the slow corner, before placement; *levels* as in the tables below):

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - regs
     - worst setup
     - worst path (group, levels, start -> end)
     - r2r slack (levels)
     - hold
     - status
   * - ard_regs
     - 15,532
     - 2,449
     - 1706.1
     - i2r, 6, ``i_rst_n`` -> ``u_regfile.irq_status_r[28]``
     - 1810.1 (12)
     - 96.6
     - ok
   * - ard_port
     - 145,253
     - 23,172
     - 730.6
     - i2r, 25, ``i_fs`` -> ``u_rd.u_tr_ram.o_rdata[20]``
     - 1031.5 (27)
     - 75.0
     - ok
   * - ard_arb
     - 38,011
     - 5,264
     - 553.0
     - i2o, 20, ``i_wq_retire_idx[0]`` -> ``o_wr_ready[2]``
     - 1154.4 (25)
     - 103.2
     - ok
   * - ard_rdq
     - 99,591
     - 13,973
     - 817.6
     - i2o, 15, ``i_ins_addr[25]`` -> ``o_ins_hit``
     - 1557.8 (19)
     - 102.1
     - ok
   * - ard_wrq
     - 120,646
     - 22,158
     - 940.9
     - i2o, 14, ``i_retire_hold`` -> ``o_retire_idx[0]``
     - 1661.5 (17)
     - 94.5
     - ok
   * - ard_refresh
     - 13,755
     - 944
     - 607.7
     - i2r, 28, ``i_cfg[161]`` -> ``zq_cnt_r[22]``
     - 877.6 (31)
     - 75.0
     - ok
   * - ard_sched
     - 123,009
     - 2,895
     - 159.2
     - i2r, 37, ``i_rq_addr[1086]`` -> ``o_row_close_bank[5]``
     - 476.3 (39)
     - 93.7
     - ok
   * - ard_timing
     - 53,954
     - 4,205
     - 789.0
     - i2r, 27, ``i_row_cmd[28]`` -> ``g_bank[6].u_act.cnt_r[5]``
     - 1206.1 (26)
     - 100.6
     - ok
   * - ard_cim
     - 85,000
     - 12,342
     - 324.9
     - i2o, 24, ``i_row_cmd[29]`` -> ``o_irq_cim``
     - 792.8 (32)
     - 97.6
     - ok
   * - ard_dfi_cmd
     - 4,787
     - 809
     - 1136.7
     - i2r, 17, ``i_tim[503]`` -> ``o_dfi_odt[10]``
     - 1809.8 (14)
     - 101.0
     - ok
   * - ard_wrpath
     - 69,319
     - 10,952
     - 975.3
     - i2o, 14, ``i_col_cmd[38]`` -> ``o_rmw_done_valid``
     - 1285.3 (17)
     - 48.9
     - ok

No unit that finished has a negative setup or hold slack. Still running or not yet started when
this page was written, so without a figure of this tree: ard_rdret, ard_errlog, ard_scrub, ard_dfi_seq, ard_safety. The
target's verdict and its closing table are therefore not yet known for ``099f9a2``. ard_port
there has the watchdog before its rebuild (``ard_port_wdog`` alone: 21,075 cells then, 7,551
after, below). ard_regs' worst path starts at ``i_rst_n``, the synchronized reset, which a
unit run times as an ordinary input.

Run whole, tree ``9c973c3`` (a clone of that commit), ``make synth SYNTH_JOBS=2
SYNTH_TIMEOUT=7200`` started 2026-12-20 at 08:08 UTC, two units side by side, on the shared
host (load 9 to 16 on 8 cores). Figures from each unit's ``summary.txt`` and the per-group
lines of ``syn/run_unit.sh``
(columns as in the table above):

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - regs
     - worst setup
     - worst path (group, levels, start -> end)
     - r2r slack (levels)
     - hold
     - status
   * - ard_regs
     - 15,532
     - 2,449
     - 1706.1
     - i2r, 6, ``i_rst_n`` -> ``u_regfile.irq_status_r[28]``
     - 1810.1 (12)
     - 96.6
     - ok
   * - ard_port
     - 132,711
     - 21,954
     - 482.6
     - i2r, 28, ``i_fs`` -> ``u_rd.u_tr_ram.o_rdata[13]``
     - 1097.1 (28)
     - 76.1
     - ok
   * - ard_arb
     - 37,738
     - 5,264
     - 516.9
     - i2o, 19, ``i_wq_retire_idx[0]`` -> ``o_wr_ready[3]``
     - 1102.7 (28)
     - 103.2
     - ok
   * - ard_rdq
     - 99,591
     - 13,973
     - 817.6
     - i2o, 15, ``i_ins_addr[25]`` -> ``o_ins_hit``
     - 1557.8 (19)
     - 102.1
     - ok
   * - ard_wrq
     - 120,646
     - 22,158
     - 940.9
     - i2o, 14, ``i_retire_hold`` -> ``o_retire_idx[0]``
     - 1661.5 (17)
     - 94.5
     - ok
   * - ard_refresh
     - 13,755
     - 944
     - 607.7
     - i2r, 28, ``i_cfg[161]`` -> ``zq_cnt_r[22]``
     - 877.6 (31)
     - 75.0
     - ok
   * - ard_sched
     - 123,009
     - 2,895
     - 159.2
     - i2r, 37, ``i_rq_addr[1086]`` -> ``o_row_close_bank[5]``
     - 476.3 (39)
     - 93.7
     - ok
   * - ard_timing
     - 53,954
     - 4,205
     - 789.0
     - i2r, 27, ``i_row_cmd[28]`` -> ``g_bank[6].u_act.cnt_r[5]``
     - 1206.1 (26)
     - 100.6
     - ok
   * - ard_cim
     - 85,000
     - 12,342
     - 324.9
     - i2o, 24, ``i_row_cmd[29]`` -> ``o_irq_cim``
     - 792.8 (32)
     - 97.6
     - ok
   * - ard_dfi_cmd
     - 4,787
     - 809
     - 1136.7
     - i2r, 17, ``i_tim[503]`` -> ``o_dfi_odt[10]``
     - 1809.8 (14)
     - 101.0
     - ok
   * - ard_wrpath
     - 69,319
     - 10,952
     - 975.3
     - i2o, 14, ``i_col_cmd[38]`` -> ``o_rmw_done_valid``
     - 1285.3 (17)
     - 48.9
     - ok
   * - ard_rdret
     - 134,305
     - 10,986
     - 691.3
     - i2o, 17, ``i_ecc[14]`` -> ``o_rob_wr_data[162]``
     - 1002.8 (30)
     - 48.4
     - ok
   * - ard_errlog
     - 13,092
     - 1,607
     - 1058.9
     - i2o, 11, ``i_ureg_addr[0]`` -> ``o_reg_rdata[2]``
     - 1504.5 (18)
     - 102.7
     - ok
   * - ard_scrub
     - 21,088
     - 3,297
     - 1144.8
     - i2o, 9, ``i_ureg_addr[1]`` -> ``o_reg_rdata[21]``
     - 1321.3 (23)
     - 98.9
     - ok
   * - ard_dfi_seq
     - 9,294
     - 902
     - 1036.6
     - i2o, 11, ``i_ureg_addr[4]`` -> ``o_reg_rdata[0]``
     - 1572.5 (17)
     - 101.9
     - ok
   * - ard_safety
     - 5,721
     - 933
     - 1064.4
     - i2o, 10, ``i_ureg_addr[6]`` -> ``o_reg_rdata[1]``
     - 1657.9 (13)
     - 97.0
     - ok

All 16 units finished with status ok (no negative setup or hold slack; worst setup +159.2 ps,
ard_sched; worst hold +48.4 ps, ard_rdret): the run ended at 10:24 UTC with the target's closing
table, which matches the rows above, and no failure line. ard_cim, ard_dfi_cmd and ard_wrpath
give the figures of ``099f9a2`` again: their files are the same in both trees (``git diff
--stat 099f9a2 9c973c3`` lists only new DDR5 files and ``ard_pkg`` there).

Run whole under the minimum port delays, tree ``d39cf61`` (a clone of that commit), ``make synth
SYNTH_JOBS=4 SYNTH_TIMEOUT=7200`` started 2026-12-21 at 16:36 UTC with no layout running, ended
17:17 UTC (41 minutes; host load 7 to 9 on 8 cores). Figures from each unit's ``summary.txt`` and
the per-group lines of ``syn/run_unit.sh`` (columns as in the tables above):

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - regs
     - worst setup
     - worst path (group, levels, start -> end)
     - r2r slack (levels)
     - hold
     - status
   * - ard_regs
     - 15,401
     - 2,461
     - 1659.2
     - r2r, 18, ``u_regfile.o_ureg_addr[5]`` -> ``u_regfile.o_cfg[1694]``
     - 1659.2 (18)
     - 8.2
     - ok
   * - ard_port
     - 133,285
     - 21,955
     - 849.9
     - i2r, 24, ``i_fs`` -> ``u_rd.u_tr_ram.o_rdata[10]``
     - 1143.5 (27)
     - -50.0
     - negative-slack
   * - ard_arb
     - 38,043
     - 5,264
     - 485.1
     - i2o, 20, ``i_wq_retire_idx[1]`` -> ``o_wr_ready[3]``
     - 1123.8 (28)
     - 1.2
     - ok
   * - ard_rdq
     - 98,221
     - 13,973
     - 866.5
     - i2o, 15, ``i_ins_addr[25]`` -> ``o_ins_hit``
     - 1650.6 (16)
     - 34.7
     - ok
   * - ard_wrq
     - 120,125
     - 22,158
     - 847.8
     - i2o, 15, ``i_retire_hold`` -> ``o_retire_idx[0]``
     - 1649.3 (17)
     - 16.5
     - ok
   * - ard_refresh
     - 13,441
     - 948
     - 645.2
     - i2r, 28, ``i_cfg[162]`` -> ``zq_cnt_r[18]``
     - 853.8 (32)
     - 1.2
     - ok
   * - ard_sched
     - 123,934
     - 2,895
     - 208.9
     - i2r, 38, ``i_rq_addr[1148]`` -> ``credit_r[2]``
     - 566.0 (39)
     - -17.4
     - negative-slack
   * - ard_timing
     - 54,036
     - 4,205
     - 780.1
     - i2r, 27, ``i_row_cmd[24]`` -> ``g_bank[57].u_pre.cnt_r[7]``
     - 1176.4 (26)
     - 1.2
     - ok
   * - ard_cim
     - 82,698
     - 12,380
     - 261.9
     - i2o, 30, ``i_col_cmd[43]`` -> ``o_irq_cim``
     - 451.5 (42)
     - -17.4
     - negative-slack
   * - ard_dfi_cmd
     - 4,731
     - 808
     - 1198.1
     - i2r, 16, ``i_tim[501]`` -> ``o_dfi_odt[3]``
     - 1831.3 (12)
     - -7.5
     - negative-slack
   * - ard_wrpath
     - 69,668
     - 10,952
     - 926.1
     - i2o, 13, ``i_col_cmd[38]`` -> ``o_rmw_done_valid``
     - 1331.6 (15)
     - 2.3
     - ok
   * - ard_rdret
     - 134,250
     - 10,986
     - 763.3
     - i2o, 17, ``i_ecc[14]`` -> ``o_rob_wr_data[152]``
     - 1098.4 (31)
     - 17.2
     - ok
   * - ard_errlog
     - 13,059
     - 1,607
     - 1056.0
     - i2o, 12, ``i_ureg_addr[11]`` -> ``o_reg_rdata[17]``
     - 1565.8 (15)
     - 8.2
     - ok
   * - ard_scrub
     - 21,359
     - 3,297
     - 1146.6
     - i2o, 8, ``i_ureg_addr[8]`` -> ``o_reg_rdata[0]``
     - 1204.0 (24)
     - 11.6
     - ok
   * - ard_dfi_seq
     - 9,251
     - 882
     - 1047.9
     - i2o, 11, ``i_ureg_addr[3]`` -> ``o_reg_rdata[18]``
     - 1644.4 (14)
     - 8.2
     - ok
   * - ard_safety
     - 5,840
     - 938
     - 1035.2
     - i2o, 11, ``i_ureg_addr[2]`` -> ``o_reg_rdata[10]``
     - 1722.2 (13)
     - 8.2
     - ok

Setup is met in every unit (worst +208.9 ps, ard_sched, which had +159.2 ps before the read
batch ends of the 2:1 mix were added). The target fails: four units have a negative hold slack
before placement, each on a path from an input port, which now may change right after the
clock edge, through at most one gate into a capture pin, with ideal clocks and no wire: ard_port
-50.0 ps (``i_rob_wr_slot[0]`` into the address pin of a reorder-buffer ``fakeregfile_64x64``,
50.0 ps hold time), ard_sched -17.4 ps (``i_dfi[5]`` into ``gd_r``), ard_cim -17.4 ps
(``i_rst_n`` into ``u_rules.g_ddr4.u_tcopy.o_dly[197]``, a synchronous reset) and ard_dfi_cmd
-7.5 ps (``i_dfi[73]`` through one AOI21 into ``o_wrdata_mask[0]``) (the worst hold path of
each unit's ``sta.log``; the number of violating endpoints is not reported); the flops' library
hold time on these paths is 15.7 to 17.4 ps at the slow corner. With the earlier constraints the same paths had 500 ps of minimum input delay. The
flow's hold repair after the clock tree and after global routing is what adds the delay
(section "Layout (make pnr)"); the hold check of ``make synth`` is kept as it is. ard_cim's
row is of the monitor as in that tree. The monitor then changed (tCCD counted by direction, a
precharge after a same-cycle auto-precharge, the timing copies saturated from the packages'
maxima); ``make synth SYNTH_UNITS=ard_cim SYNTH_TIMEOUT=7200`` on tree ``4eaf00e`` (a clone of
that commit, 18:27 to 18:47 UTC, no layout running): 85,219 cells, 12,620 registers, worst
setup +93.6 ps (i2o, 30 levels, ``i_row_cmd[27]`` -> ``o_irq_cim``), r2r +475.8 ps (38), hold
-17.4 ps (the same ``i_rst_n`` path), status negative-slack, the hold as above. The setup margin
of the monitor fell from +261.9 to +93.6 ps on the same kind of path (the command input through
the checks into the violation interrupt); which of the changed blocks lengthens it was not
traced (the netlist's gate names do not show it).

After the mends of 2026-12-22 (the monitor's timing copy saturated at the write, the injection
kinds registered; the refresh manager's DRAM power state from the commands after the monitor,
the quiesce close with it, the REF-count restart before a mode change), no layout running:
``make synth SYNTH_UNITS=ard_refresh`` on tree ``530d270`` (a clone of that commit, 01:38 to
01:45 UTC): 13,656 cells, 956 registers, worst setup +654.0 ps (i2r, 27 levels, ``i_cfg[161]``
-> ``zq_cnt_r[30]``), r2r +936.4 ps (30), hold +1.2 ps, status ok. ``make synth
SYNTH_UNITS=ard_cim SYNTH_TIMEOUT=7200``: on tree ``a3e5a76`` (the copy's change alone) 83,796
cells, worst setup -2.1 ps (in2out, 29 levels, ``i_inject[70]`` -> ``o_row_cmd[30]``: INJ_CTRL
from the register file, with its 500 ps input delay, through the injection's decode, the
rules and the block decision), status negative-slack; with INJ_CTRL's kinds and the restart
registered in ``ard_cim_inj`` (tree ``f398140``, 02:05 to 02:25 UTC): 85,415 cells, 12,625
registers, worst setup +89.5 ps (in2out, 30 levels, ``i_row_cmd[28]`` -> ``o_row_cmd[30]``), r2r
+392.9 ps (46), hold -17.4 ps as before, status negative-slack on that hold only. The other
14 units' RTL is that of the whole run above.

After the refresh manager's mode-change mend (the hold waits for the monitor's recovery to be
idle and for more than the longest alert window after each rank's last REF; a pending software
REF is issued during a change), ``make synth SYNTH_UNITS=ard_refresh SYNTH_JOBS=1`` on tree
``5346506`` (a clone of that commit, 06:21 UTC, no layout running): 13,887 cells, 992
registers, worst setup +679.4 ps (in2reg, 26 levels, ``i_cfg[161]`` -> ``zq_cnt_r[15]``), r2r
+898.3 ps (28), hold +1.2 ps, status ok.

The whole flow (floorplan to route) runs from the same configuration and SDC, one
automotive-x8 unit at a time, with ``make pnr UNIT=<module>`` (section "Layout (make pnr)").

Area by unit
============

Where the cells of the two shipped configurations go, from synthesis reports that exist: no
figure below is estimated.

automotive-x8, the whole top level, hierarchical, ``rtl/`` of ``a797038`` (the working tree
at that commit), 2026-12-20, in a synthesis window (Yosys 50.7 minutes, 1,941 CPU s, 1.5 GB
peak; most of it in ABC)::

    ARD_SNAPSHOT=. ARD_MAKE_ARGS=SYNTH_HIERARCHICAL=1 ARD_TIMEOUT=6600 syn/run_unit.sh top automotive_x8

The flow keeps every module of more than 1,000 NAND2 equivalents (the platform's
``SYNTH_MINIMUM_KEEP_SIZE``) as a module and flattens the smaller ones into their parent;
slang names each kept module by its instance path, so the flow's ``synth_stat.txt`` gives the
cells of every unit directly (summed over its kept modules; a unit whose own logic is below the
threshold, ``ard_dfi_seq``, has that logic counted in ``ard_ddrc``). 480,290 cells, of them
66,246 flops (``DFFHQx4``) and 6 ``fakeregfile_64x64`` (the read return path's holding FIFO),
66,422 um^2 of cell area (36 % in flops). *logic*: cells that are neither flops nor macros;
*area*: the flow's cell area of the unit in um^2 (macros included); *%*: share of the top
level's cells.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - flops
     - logic
     - macros
     - area
     - %
   * - ard_port (x2)
     - 170,440
     - 29,034
     - 141,406
     - -
     - 23,229
     - 35.5
   * - ard_rdret
     - 96,124
     - 7,164
     - 88,954
     - 6
     - 13,796
     - 20.0
   * - ard_wrpath
     - 53,232
     - 9,151
     - 44,081
     - -
     - 7,952
     - 11.1
   * - ard_cim
     - 37,677
     - 5,158
     - 32,519
     - -
     - 5,098
     - 7.8
   * - ard_timing
     - 16,830
     - 1,265
     - 15,565
     - -
     - 2,008
     - 3.5
   * - ard_sched
     - 15,091
     - 985
     - 14,106
     - -
     - 1,795
     - 3.1
   * - ard_regs
     - 15,051
     - 2,243
     - 12,808
     - -
     - 1,989
     - 3.1
   * - ard_scrub
     - 14,238
     - 2,017
     - 12,221
     - -
     - 2,053
     - 3.0
   * - ard_arb
     - 13,983
     - 2,434
     - 11,549
     - -
     - 2,119
     - 2.9
   * - ard_dfi_seq
     - 8,399
     - 857
     - 7,542
     - -
     - 1,015
     - 1.7
   * - ard_rdq
     - 8,197
     - 1,028
     - 7,169
     - -
     - 1,055
     - 1.7
   * - ard_wrq
     - 7,066
     - 1,200
     - 5,866
     - -
     - 994
     - 1.5
   * - ard_errlog
     - 5,646
     - 1,048
     - 4,598
     - -
     - 814
     - 1.2
   * - ard_safety
     - 5,541
     - 847
     - 4,694
     - -
     - 767
     - 1.2
   * - ard_refresh
     - 4,981
     - 472
     - 4,509
     - -
     - 639
     - 1.0
   * - ard_port_regs
     - 4,506
     - 748
     - 3,758
     - -
     - 632
     - 0.9
   * - ard_dfi_cmd
     - 1,990
     - 331
     - 1,659
     - -
     - 276
     - 0.4
   * - ard_ddrc itself
     - 1,298
     - 264
     - 1,034
     - -
     - 189
     - 0.3

server-rdimm: the units of ``make synth`` on ``9c973c3`` (section "make synth"; *regs* as the
unit's timing report counts them, *logic* = cells - regs - macros). The port is instantiated
four times: its row is one port, the shares (*% cells*, *% regs*, of the sum over the
configuration, 1,337,675 cells and 181,532 registers) count all four.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - regs
     - logic
     - macros
     - % cells
     - % regs
   * - ard_port (x4)
     - 132,711
     - 21,954
     - 110,749
     - 8
     - 39.7
     - 48.4
   * - ard_rdret
     - 134,305
     - 10,986
     - 123,309
     - 10
     - 10.0
     - 6.1
   * - ard_sched
     - 123,009
     - 2,895
     - 120,114
     - -
     - 9.2
     - 1.6
   * - ard_wrq
     - 120,646
     - 22,158
     - 98,488
     - -
     - 9.0
     - 12.2
   * - ard_rdq
     - 99,591
     - 13,973
     - 85,618
     - -
     - 7.4
     - 7.7
   * - ard_cim
     - 85,000
     - 12,342
     - 72,658
     - -
     - 6.4
     - 6.8
   * - ard_wrpath
     - 69,319
     - 10,952
     - 58,355
     - 12
     - 5.2
     - 6.0
   * - ard_timing
     - 53,954
     - 4,205
     - 49,749
     - -
     - 4.0
     - 2.3
   * - ard_arb
     - 37,738
     - 5,264
     - 32,474
     - -
     - 2.8
     - 2.9
   * - ard_scrub
     - 21,088
     - 3,297
     - 17,791
     - -
     - 1.6
     - 1.8
   * - ard_regs
     - 15,532
     - 2,449
     - 13,083
     - -
     - 1.2
     - 1.3
   * - ard_refresh
     - 13,755
     - 944
     - 12,811
     - -
     - 1.0
     - 0.5
   * - ard_errlog
     - 13,092
     - 1,607
     - 11,485
     - -
     - 1.0
     - 0.9
   * - ard_dfi_seq
     - 9,294
     - 902
     - 8,392
     - -
     - 0.7
     - 0.5
   * - ard_safety
     - 5,721
     - 933
     - 4,788
     - -
     - 0.4
     - 0.5
   * - ard_dfi_cmd
     - 4,787
     - 809
     - 3,978
     - -
     - 0.4
     - 0.4

Inside a port. At automotive-x8 (the run above, port 0, cells / flops): the reorder buffer
``u_rob`` 25,719 / 4,841 (its line store, 16 slots of 256 bits, is 4,096 bits and so stays
flops behind ``ard_ram_1r1w``: arrays over 4,096 bits go to the macros), the R and W channel
FIFOs ``u_r_fifo`` and ``u_w_fifo`` 14,524 / 2,647 and 14,350 / 2,615 (storage read through a
16-way multiplexer), the write and read paths ``u_wr`` 7,840 / 1,022 and ``u_rd`` 7,576 / 820,
the AR and AW FIFOs 3,796 / 719 each, the secure-region check 1,767 / 0, the transaction
watchdog ``u_wdog`` 1,719 / 316 and the R and B retire logic 1,577 / 305 and 930 / 174. At
server-rdimm, the flop bits of one port by submodule from Yosys' coarse count (``read_slang``
of ``ard_port`` with ``CFG_SERVER_RDIMM``, ``proc``, ``stat -width``; a scratch script, tree
``a797038``): W FIFO 5,177, R FIFO 4,953, read path 2,715 (and the read table RAM, 64 x 25 bits,
as flops), write path 1,546 (and the B queue 594), reorder buffer control 1,312 (its line store
is 8 macros), watchdog 1,110, AR and AW FIFOs 721 each, the two free lists 419 each, R and B
retire 310 and 178, in all 20,533 flop bits and the 1,600 table bits against the 21,954
registers of the timing report.

The port watchdog. Confirmed: at automotive-x8 it is 1,719 cells (316 flops) per port, 2.0 %
of the port and 0.7 % of the top level for both ports; at server-rdimm it is 7,551 cells per
port (``syn/run_unit.sh ard_port_wdog server_rdimm f3ea78b``, section "Measured results"),
5.7 % of the port's 132,711 cells in ``9c973c3``, and ``rtl/port/ard_port_wdog.sv`` is the
same file in ``f3ea78b``, ``9c973c3`` and ``a797038`` (``git rev-parse <commit>:<file>``). The
remaining storage is what a per-transaction watchdog needs: a valid bit and a 4-bit age per
read table entry and per write position, and the write positions' IDs; it is not out of
proportion, and its RTL is not changed.

Out of proportion, each with its figure and the proposed cut (none of them is made here; the
units belong to other work this session, and no cut is measured):

* The port's channel FIFOs and reorder buffer hold in flops what a macro could. server-rdimm:
  the W and R FIFOs are 10,130 of a port's 21,954 registers (40,520 with four ports, 22 % of
  the configuration's registers), 16 entries of 321 and 307 bits each, past the 4,096-bit
  threshold of the RAM wrappers but built as flops in ``ard_async_fifo``. automotive-x8: the
  R, W FIFOs and the reorder buffer are 54,593 of a port's 85,239 cells. Cut: the storage of
  ``ard_async_fifo`` behind a two-clock RAM wrapper (``fakeregfile_64x64`` has separate read
  and write clocks), 6 and 5 macros at server-rdimm; the reorder buffer's line store in 4
  ``fakeregfile_64x64`` at automotive-x8 (the wrapper's threshold lowered for it). A macro is
  234 um^2 (8.36 x 28.0 um) for 4,096 bits, a flop 0.36 um^2 (``DFFHQx4``, 1.35 x 0.27 um)
  before its read multiplexer; with 16 of a macro's 64 rows used the macro still takes less
  area than the flops. Cost: the macro's registered read adds one cycle of the reading clock
  to the FIFO (the R FIFO's on the port clock: 2 ns against the idle-latency target).
* ``ard_queue_bank`` keeps a one-hot global bank per entry, 64 bits at server-rdimm (4 ranks of
  16 banks): 4,096 flops in each queue (the write queue's 22,158 registers are 12,686 of its own,
  6,112 in the bank block, 2,016 in the age matrix and 1,344 in the row tags; the read queue's
  13,973 are 4,501, 6,112, 2,016 and 1,344, Yosys' coarse count of ``a797038`` as above).
  Cut: a one-hot rank (4) and a one-hot bank of the rank (16), 20 bits per entry: 1,280 flops
  per queue, 2,816 fewer in each; the per-bank match becomes one AND2 per entry and bank, one
  gate level more on the scheduler's input paths (ard_sched has +159.2 ps at server-rdimm).
* ``ard_wrq`` keeps, per entry, the older same-line writes it waits for as a 64-bit vector
  (``wr_wait_r``, 4,096 flops at server-rdimm) and the older same-line reads likewise
  (``rd_wait_r``, 4,096). An entry is offered to the scheduler (``o_pending``) only when its write
  vector is empty, so same-line writes issue and retire in order and the youngest older
  same-line write alone decides: an index and a valid bit, 7 bits per entry (448 flops, 3,648
  fewer). For the read vector no such order was established (whether same-line reads always
  retire in age order was not examined), so it stays.
* ``ard_rdret``'s correcting decoder is 94,803 cells at automotive-x8, 20 % of the top level
  (its control and line FIFO 32,472 cells and 4,198 flops, the error-value and correction stage
  ``u_fo`` 17,754, the Chien search 17,143, Berlekamp-Massey 12,894, the syndrome 5,037). The
  slow path is multi-cycle by the specification (a corrected line may take 8 cycles more): a
  Chien search and correction over half the symbol positions per cycle would halve those two
  stages; not analysed further.
* Not out of proportion by these figures: ard_sched (123,009 cells, 2,895 registers at
  server-rdimm: the selection logic over 128 entries), ard_cim (its per-bank counters are the
  monitor's shadow state).

Flow settings
=============

* ``SYNTH_HDL_FRONTEND = slang`` (``SYNTHESIS`` defined, assertions ignored),
  ``SYNTH_ARGS = -noabc`` (the flow's own ABC pass maps the logic),
  ``SYNTH_SLANG_ARGS = --unroll-limit=100000`` (the 64-entry age matrices unroll 4,096 loop
  iterations, past slang's default limit of 4,000), ``ADDER_MAP_FILE`` empty.
* ``ABC_CLOCK_PERIOD_IN_PS = 2500``: ABC maps for the controller clock, which clocks nearly all
  of the logic.
* ``CORNER = WC``, ``CORNERS = WC BC``, ``WC_LIB_FILES`` and ``BC_LIB_FILES`` are the
  platform's NLDM libraries plus the RAM macro libraries.
* ``ADDITIONAL_LEFS`` / ``ADDITIONAL_LIBS``: fakeram7_64x256, fakeram7_256x256,
  fakeram7_128x64, fakeram7_2048x39 (one-port), fakeregfile_64x64, fakeregfile_128x64 (1R1W).
* ``MACRO_PLACE_HALO = 2 2``, ``CORE_UTILIZATION = 40``, ``PLACE_DENSITY = 0.60``.

Constraints
===========

Times are in ps.

==========  ======  ==========================  ============================================
clock       period  port                        domain
==========  ======  ==========================  ============================================
clk         2500    ``i_clk``                   controller and DFI (400 MHz)
aclk_<p>    2000    ``i_aclk[p]`` (a unit:      AXI port *p* (500 MHz): the channel FIFOs'
                    ``i_aclk``)                 port side
pclk        10000   ``i_pclk``                  APB slave (100 MHz)
==========  ======  ==========================  ============================================

* Clock relation. The clocks are declared asynchronous (``set_clock_groups -asynchronous``)
  because every crossing goes through the common cells (two-flop synchronizers, gray-pointer
  asynchronous FIFOs, the request/acknowledge bundle crossing), none of which needs a fixed
  phase between the clocks. ``-allow_paths`` keeps the crossing paths timed: without it OpenSTA
  lets the clock group take precedence over a maximum delay on the same path, and the crossing
  would be unconstrained.
* Crossing bounds, a maximum delay rather than a false path, with clock latency ignored:

  - every path from one domain to another: one period of the destination clock. FIFO storage is
    read through a multiplexer in the destination domain only after the write pointer has
    passed two synchronizer flops, and bundle data is taken two destination edges after the
    request toggle, so data that settles within one destination period is stable when taken;
  - gray pointer register to the first flop of its synchronizer: the smallest period of the
    design's clocks (2000, every FIFO sits between a port clock and clk), so the skew between
    the pointer bits stays below one period of either clock and the synchronized pointer is
    always a value the pointer held;
  - no hold check between domains (``set_false_path -hold``): a capture edge has no defined
    relation to the launch edge, and the synchronizers absorb metastability.

* Input and output delays: 20% of the period of the port's clock on every port but the
  clocks. AXI channel signals belong to their port's clock (a top-level bus packs the ports
  side by side, bit *b* of a bus of *W* bits belongs to port ``b / (W / NUM_PORTS)``), APB
  signals to pclk, everything else to clk.
* Raw reset inputs of the top level (``i_aresetn[p]``, ``i_rst_n``, ``i_presetn``): false
  path. Each enters only the first flop of its domain's reset synchronizer; the synchronized
  reset is timed as an ordinary synchronous path. At unit level ``i_rst_n`` is the synchronized
  reset and gets an input delay like any input.

Reading the unit results
========================

A unit synthesized alone sees 20% of the period at each port, so a path from a unit input
to a register, or from a register to a unit output, is timed with 80% of the period left for
the unit's logic. At the top level the neighbouring unit's logic adds to it: input-to-output
paths through a unit (combinational feed-through) are the ones to watch. Timing is before
placement: ideal clocks, no wire load; ABC sizes and buffers the logic for the clock period.
Placement adds wire delay and buffering of high-fanout nets.

Measured results
================

Unit by unit, server-rdimm, 2026-12-18, setup at the slow corner (WC) and 2500 ps for clk,
hold with ideal clocks, before placement. Command, per unit::

    ARD_SNAPSHOT=<tree> syn/run_unit.sh <unit> server_rdimm

with ``ARD_MAKE_ARGS=SYNTH_MOCK_LARGE_MEMORIES=1`` where marked *mock* (the RAM wrapper does
not map to the macros yet, see below: the RAM is cut to one row, so the cell count leaves out
its storage and only the logic around it is timed). Trees: commit ``a2613db``; ``100a765``
for ard_regs and ard_wrpath. Slack in ps; *levels* counts the
cells between start and end point; the groups are register to register (r2r), input to
register (i2r), register to output (r2o) and input to output (i2o).

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - regs
     - worst setup
     - worst path (group, levels, start -> end)
     - r2r slack (levels)
     - hold
   * - ard_arb
     - 24,967
     - 3,122
     - 579.5
     - i2o, 19, ``i_wr_qos[0]`` -> ``o_wr_ready[2]``
     - 1192.0 (25)
     - 102.5
   * - ard_timing
     - 47,357
     - 3,620
     - 836.3
     - i2r, 26, ``i_row_cmd[30]`` -> ``g_bank[13].u_act.cnt_r[2]``
     - 1241.9 (25)
     - 103.1
   * - ard_wrq
     - 87,366
     - 15,918
     - 952.5
     - i2o, 12, ``i_sched[28]`` -> ``o_starved[0]``
     - 1706.0 (15)
     - 94.5
   * - ard_rdq
     - 52,101
     - 9,813
     - 923.6
     - i2o, 12, ``i_sched[14]`` -> ``o_mnt_scrub_ok``
     - 1703.9 (16)
     - 99.9
   * - ard_port (mock)
     - 115,936
     - 20,642
     - 931.8
     - i2r, 22, ``i_rob_wr_slot[2]`` -> ``u_rob.eng_slot_ok_r``
     - 1021.9 (26)
     - 99.5
   * - ard_dfi_cmd
     - 4,180
     - 733
     - 1200.2
     - i2r, 17, ``i_tim[503]`` -> ``o_dfi_odt[6]``
     - 1847.0 (13)
     - 100.0
   * - ard_ecc_enc
     - 8,311
     - 65
     - 1451.9
     - i2r, 12, ``i_data[396]`` -> ``o_check[22]``
     - 2332.4 (2)
     - 99.0
   * - ard_ecc_syn
     - 8,214
     - 66
     - 1257.6
     - i2r, 15, ``i_data[315]`` -> ``o_nonzero``
     - 2320.5 (2)
     - 99.0
   * - ard_regs
     - 13,157
     - 2,166
     - 1728.5
     - i2r, 5, ``i_rst_n`` -> ``u_perf_counters.cnt_r[240]``
     - 1802.2 (15)
     - 96.6
   * - ard_wrpath (mock)
     - 73,628
     - 12,347
     - 1216.9
     - i2r, 18, ``i_col_cmd[38]`` -> ``u_wdata.b_poison_r``
     - 1569.1 (16)
     - 95.6

ard_refresh at server-rdimm, commit ``ef41d6d``, 2026-12-19
(``syn/run_unit.sh ard_refresh server_rdimm ef41d6d``): 6,679 cells, 685 registers, worst
setup slack 1089.6 ps (input to output, 9 levels, ``i_ureg_addr[5]`` -> ``o_reg_rdata[11]``,
the register read multiplexer), register to register 1645.3 ps (15 levels,
``g_rank[1].u_rank.o_busy_cnt[1]`` -> ``g_rank[1].u_rank.o_cmd[2]``), input to register
1215.2 ps (16 levels, ``i_cfg`` -> ``zq_cnt_r[17]``), register to output 1446.7 ps, hold
95.7 ps.

ard_sched at automotive-x8, tree ``431bebe``: 18,257 cells, 702 registers, worst setup slack
601.5 ps (input to register, 29 levels, ``i_rq_addr[221]`` -> ``u_bank.rem_r[8]``), register to
register 989.9 ps (30 levels, ``o_col_cmd[30]`` -> ``u_bank.rem_r[8]``), hold 97.7 ps.

Top level, automotive-x8, tree ``431bebe`` (``syn/run_unit.sh top automotive_x8``): 180,174
cells, 26,783 registers, worst setup slack 1017.2 ps (register to register, 27 levels,
``u_ddrc.u_sched.o_col_cmd[29]`` -> ``u_ddrc.u_sched.u_bank.rem_r[0]``), worst input to register
1236.4 ps, worst register to output 1162.4 ps, worst hold slack 73.8 ps. ard_rdret has no logic
in that tree, so the read return path is missing from these figures. The port domains of the
top-level buses were checked there: bits of port 1 of ``i_awaddr``, ``i_wdata``, ``o_rlast``
time against aclk_1, those of port 0 against aclk_0, APB against pclk, DFI against clk.

Top level, automotive-x8, flat, tree ``f3ea78b`` (the rebuilt port watchdog), 2026-12-20::

    ARD_TIMEOUT=6600 syn/run_unit.sh top automotive_x8 f3ea78b

The flow's Yosys step took 67 minutes (2,913 CPU s, most of it in ABC, 2.2 GB peak) on the
shared host. 455,022 cells, 64,622 registers, 6 ``fakeregfile_64x64`` (the read return path's
holding FIFO, 16 lines of 360 bits, past the 4,096-bit macro threshold), worst setup slack
+676.1 ps (register to register, 34 levels, from a holding-FIFO macro's read data through the
read return path into ``u_safety.u_failsafe.count_r[10]``), input to register +1132.8 ps (21
levels, ``i_dfi_rddata_valid[0]`` -> ``u_dfi_seq.u_mpr.state_r[2]``), register to output
+1099.6 ps (10 levels, the R FIFO's read multiplexer into ``o_rdata[100]``), no input-to-output
path, worst hold slack +48.4 ps, status ok. ``431bebe`` gave 180,174 cells, with no logic in
the read return path; the units' shares of the 455,022 were not counted (a flat netlist). The
most used cells: AO21 (73,704), the flops (64,616 ``DFFHQx4``), AND2 (61,126), buffers (40,987)
and XNOR2 (38,535). This is the netlist of ``make xcheck`` and ``make gls`` below.

Top level, automotive-x8, hierarchical, ``rtl/`` of ``a797038`` (the working tree at that
commit), 2026-12-20, started 14:48 UTC in a synthesis window (no layout running)::

    ARD_SNAPSHOT=. ARD_MAKE_ARGS=SYNTH_HIERARCHICAL=1 ARD_TIMEOUT=6600 syn/run_unit.sh top automotive_x8

Yosys 50.7 minutes (1,941 CPU s, 1,431 s of it in ABC over 104 kept modules, 1.5 GB peak; the
first 35 minutes at the script's ``nice`` level on a host with a load of about 12, the rest at
the normal level), the flow's database step 49 s, the static timing 6 minutes. 480,290 cells
(the leaf cells at every level, ``syn/sta.tcl``), 66,252 registers, 6 ``fakeregfile_64x64``,
worst setup slack +170.7 ps, worst hold slack +48.4 ps, status ok. Worst path per group:
register to register +170.7 ps (53 levels, the scheduler's output register
``u_sched/u_out/o_row_cmd[28]`` through the monitor's checks into a bank's WR-to-RDA counter
``u_cim/.../g_bank[1].u_wr_rda.o_busy[0]``: the command path of section "Not yet done" at
automotive-x8, here across the kept module boundaries, which ABC does not optimize across),
input to register +1221.5 ps (18 levels, ``i_dfi_rddata[135]`` -> the decoder's syndrome flag
``u_syn/o_nonzero``), register to output +1148.9 ps (10 levels, the R FIFO's read pointer into
``o_rlast[1]``), no input-to-output path. The flat run of ``f3ea78b`` (455,022 cells, +676.1
ps) has 25,268 cells fewer: logic optimized across the unit boundaries there. This is the
netlist of the ``make xcheck`` and ``make gls`` runs of ``a797038`` below, and of the area
table above.

ard_sched at server-rdimm, rebuilt scheduler (stage-1 candidates per bank, stage-2 picks
across them, the address read by index after the output register), flat, ``rtl/`` of commit
``11afe76`` (the scheduler's files are the same in ``e6aa073``, where the packages differ only
by configuration fields of the exclusive monitor and the secure regions, which the scheduler
does not read), 2026-12-19 (the synthesis step 47 minutes, 2,641 CPU s, most of it in ABC, on the
shared host at a load of about 15)::

    ARD_TIMEOUT=7200 syn/run_unit.sh ard_sched server_rdimm 11afe76

123,009 cells, 2,895 registers, worst setup slack +159.2 ps, worst hold slack +93.7 ps, status
ok: the target (no negative slack at 2500 ps at the slow corner, at most 130,000 cells) is met.
Worst path per group: input to register +159.2 ps (37 levels, ``i_rq_addr[1086]`` ->
``o_row_close_bank[5]``: an entry's own bank fields against the previous command, the age pick,
the row/column selection into the broadcast register), register to register +476.3 ps (39
levels, ``u_out.o_col_cmd[27]`` -> ``o_row_close_valid``), register to output +1266.4 ps (13
levels, the address read by index into ``o_col_cmd``), input to output +1159.3 ps (10 levels,
``i_wq_addr[2040]`` -> ``o_row_open_row[17]``, the same read for the ACT's row). The input
delay of 20 % of the period applies to the queue views, which are registers in the queues.

ard_sched at server-rdimm, hierarchical, commit ``bfb231c``, 2026-12-19 (about 42 minutes on a
machine with a load of about 25)::

    ARD_MAKE_ARGS=SYNTH_HIERARCHICAL=1 ARD_TIMEOUT=7200 syn/run_unit.sh ard_sched server_rdimm bfb231c

257,929 cells with the submodules (each stage-2 module ``ard_sched_pick`` 83,500 of them),
2,746 registers, worst setup slack -153.7 ps (total -16,268 ps; input to register, 49 levels,
``i_halt`` -> ``o_row_close_all_rank[0]``: the halt into the column enable, the bank's
eligibility, the entry lookup, the age picker, the winner's AND-OR multiplexer, then the
row/column conflict logic), register to register -113.7 ps (56 levels,
``u_bank.rem_r[110]`` -> ``o_row_close_bank[0]``: the forwarded four-activate window into the
row eligibility, the same pick and the conflict logic), register to output 1851.5 ps, hold
95.8 ps. In both paths the winner's AND-OR multiplexer over the 64 entries took about 550 ps
in 9 levels of OR gates (the ``|=`` chain was not balanced). The tree before these changes was
reported at -1101.8 ps with about 153,000 cells (same command): there the bank state was
updated from the pick of the same cycle. The later changes (see "Not yet done")
address the three parts of these paths; they are not measured.

DFI sequencer and safety supervisor, server-rdimm, commit ``3ee07b7``
(``syn/run_unit.sh ard_safety server_rdimm 3ee07b7``): ard_safety 4,680 cells, 770 registers,
worst setup slack 1120.1 ps (input to output, 11 levels, ``i_ureg_addr[11]`` ->
``o_reg_rdata[22]``, the register read multiplexer), register to register 1813.2 ps (13 levels,
``u_tmo.tick_cnt_r``), input to register 1472.6 ps (11 levels, ``i_tim[212]`` ->
``u_tmo.refi_x225_r[14]``), register to output 1683.9 ps, hold 97.8 ps. ard_dfi_seq
(``syn/run_unit.sh ard_dfi_seq server_rdimm 3ee07b7``): 8,096 cells, 835 registers, worst setup
slack 1070.1 ps (input to output, 9 levels, ``i_ureg_addr[3]`` -> ``o_reg_rdata[22]``),
register to register 1587.5 ps (15 levels, ``ctrlupd_intv_r[5]`` -> ``u_upd.intv_cnt_r[22]``),
input to register 1273.1 ps (15 levels, ``i_dfi[59]`` -> ``u_upd.drain_ph_r[10]``), register to
output 1458.1 ps, hold 96.7 ps. Later commits changed only assertions and one reset constant of
these units. The port transaction watchdog (``syn/run_unit.sh ard_port_wdog server_rdimm
5884e77``), one per port: 17,738 cells, 2,118 registers, worst setup slack 1079.2 ps (input to
register, 23 levels, ``i_tick`` -> ``fire_dir_id[4]``), register to register 1187.6 ps (24
levels, ``g_dir[0].end_id_r[12]`` -> ``g_dir[0].valid_r[27]``, the ID match and oldest-entry
pick), register to output 1776.6 ps, hold 102.8 ps; four ports add about 71,000 cells, most of
it the 96 ID compares per port and the entry storage.

Scrub unit, error log and arbiter, server-rdimm (``syn/run_unit.sh <unit> server_rdimm
<commit>``):

.. list-table::
   :header-rows: 1

   * - unit (commit)
     - cells
     - regs
     - worst setup
     - worst path (group, levels, start -> end)
     - r2r slack (levels)
     - hold
   * - ard_errlog (``ff7cdac``)
     - 12,914
     - 1,581
     - 1040.4
     - i2o, 12, ``i_ureg_addr[11]`` -> ``o_reg_rdata[8]``
     - 1487.2 (17)
     - 100.1
   * - ard_scrub (``e87b973``)
     - 21,110
     - 3,287
     - 1123.5
     - i2o, 8, ``i_ureg_addr[8]`` -> ``o_reg_rdata[0]``
     - 1263.2 (23)
     - 99.3

   * - ard_arb (``e85880e``)
     - 23,606
     - 3,129
     - 559.1
     - i2o, 21, ``i_rd_qos[8]`` -> ``o_wr_ready[2]``
     - 1163.8 (26)
     - 98.7

ard_arb with the maintenance-write port: the worst path is the port grant as before (579.5 ps
without the port, tree ``a2613db``); input to register 764.6 ps (26 levels, into the credit
counters), register to output 963.0 ps. The write-path and port injection changes of
``b27000a`` (an address compare and 16-bit skip counters) were not synthesized.

Other groups: ard_errlog input to register 1209.0 ps (15 levels, ``i_ce_threshold[2]`` ->
``u_dev.mark_req_dev_r[0]``), register to output 1394.3 ps; ard_scrub input to register
1310.8 ps (17 levels, ``i_snoop_addr[3]`` -> ``wb_drop_r[14]``), register to output 1349.4 ps
(14 levels, ``u_wb.rdy_r[0]`` -> ``o_mw_par[56]``, the write-back line multiplexer and its byte
parity). ard_scrub's register-to-register worst is the interval compare into the read
credits (``interval_r`` -> ``u_rate.cred_r``).
ard_ecc_dec (correcting decoder) at server-rdimm, commit ``84e881c`` (logic identical to the
committed decoder; a later commit only moves two declarations). Command::

    ARD_TIMEOUT=3600 syn/run_unit.sh ard_ecc_dec server_rdimm 84e881c

(the default time limit of 1200 s stopped an earlier run in Yosys' optimization passes; this
run took about 50 minutes on a loaded machine, most of it in ABC). 106,132 cells, 7,883
registers (the 8-entry line FIFO is about 6,000 of them), worst setup slack 1117.4 ps (input to
register, 18 levels, ``i_mark[1]`` -> ``e0_gamma_r[48]``: the erasure locator of stage E0),
register to register 1144.7 ps (27 levels, ``u_chien.o_root[2]`` -> ``lf_r[1226]``: root,
device select, inverse table, multiply and correction into a line-FIFO entry, stage FO),
register to output 1410.6 ps (11 levels, ``rptr_r[1]`` -> ``o_data[453]``), input to output
1174.1 ps (6 levels, ``i_syndrome[5]`` -> ``o_valid``: the clean bypass), hold 100.1 ps.
Before mapping, Yosys reports about 11,300 word-level cells (``proc; flatten; opt -fast; stat``
on the committed tree), among them 16 inverse tables (an earlier version with one table per
data position had 68).

Port front-end at server-rdimm with the RAM macros (no mock), commit ``57a240b``, 2026-12-19.
Command::

    ARD_TIMEOUT=5400 syn/run_unit.sh ard_port server_rdimm 57a240b

135,670 cells (the transaction watchdog ``ard_port_wdog`` inside, about 17,700 of them), 21,862
registers, 8 ``fakeregfile_64x64`` (the reorder buffer; the read table RAM, 64 x 25 bits, is
flops inside the wrapper), worst setup slack 1046.7 ps (register to register, 24 levels,
``u_wdog.g_dir[0].end_id_r[2]`` -> ``u_wdog.g_dir[0].valid_r[42]``, the watchdog's ID match),
input to register 1054.9 ps (20 levels, ``i_rob_wr_slot[0]`` -> ``u_rd.u_tr_ram.o_rdata[13]``:
the fill compare that marks a first line arrived, the offer pick and the table RAM's read
multiplexer), register to output 1141.4 ps (9 levels, ``u_r_fifo.rptr_bin_r[0]`` ->
``o_rid[10]``, the R FIFO's read multiplexer, aclk_0), no input-to-output path, worst hold
82.9 ps. About 25 minutes on a machine with a load of about 25.

With the watchdog timing each transaction to its AXI B or RLAST handshake (``ard_port_retire``,
86 read and 46 write watchdog entries), ``ARD_TIMEOUT=4200 syn/run_unit.sh ard_port
server_rdimm 58f1ce0``: 144,075 cells, 23,174 registers, worst setup slack +916.4 ps (input to
register, 24 levels, ``i_wdog_tick`` -> ``u_wdog.fire_dir_id[10]``), register to register
+1073.6 ps (29 levels, ``u_wdog.g_dir[0].end_id_r[12]`` -> ``u_wdog.g_dir[0].valid_r[28]``),
register to output +1098.9 ps (``u_r_fifo.rptr_bin_r[0]`` -> ``o_rdata[100]``), worst hold
75.0 ps.

With the watchdog's entries ending when the response enters the R or B FIFO and one head timer
per response FIFO (68 read and 36 write entries at server-rdimm), ``ARD_TIMEOUT=2400
syn/run_unit.sh ard_port_wdog server_rdimm c4c7628``: Yosys finished the netlist (21 minutes
on a host with a load of about 30 and no free memory), the flow's following database step was
stopped by the time limit, and the timing was read from the netlist with the script's own
OpenSTA step run by hand (``syn/sta.tcl`` with the flow's WC libraries,
``ARD_NETLIST=.../1_2_yosys.v``): 21,075 cells, 2,328 registers, worst setup slack +978.9 ps,
worst hold +101.8 ps (from 30,103 cells and +965.2 ps). ``ard_port`` was not synthesized again.

With a read's age kept by its read transaction table index (the report's ID read from the
table) and a write's in a ring in AW order, so that no ID is compared (``doc/units/port.rst``,
"Response FIFO heads"), ``ARD_TIMEOUT=2400 syn/run_unit.sh ard_port_wdog server_rdimm
f3ea78b`` (the synthesis step 11 s): 7,551 cells, 1,110 registers (64 read entries of valid and
age, 32 write positions of valid, age and ID, the event and report registers), worst setup
slack +1173.2 ps (input to register, 15 levels, ``i_tick`` -> ``fire_src_id[5]``: the tick
into the read entries' step into age 9, the lowest such entry and the multiplexer of the
table's IDs), register to register +1535.7 ps (16 levels, ``rd_end_idx_r[1]`` -> the same
register, through the end's entry decode), register to output +1619.0 ps, no input-to-output
path, worst hold +98.9 ps, status ok. Against 21,075 cells and +978.9 ps before: four ports
save about 54,000 cells. ``ard_port`` was not synthesized with it.

Write path at server-rdimm with the RAM macros (no mock), commit ``f12380b`` (``rtl/`` as in
``57a240b``), 2026-12-19 (``ARD_TIMEOUT=3000 syn/run_unit.sh ard_wrpath server_rdimm
f12380b``): 69,319 cells, 10,952 registers, 12 ``fakeregfile_64x64`` (the write buffer, 64 x
720 bits), worst setup slack 975.3 ps (input to output, 14 levels, ``i_col_cmd[38]`` ->
``o_rmw_done_valid``), input to register 992.9 ps (15 levels, ``i_col_cmd[38]`` ->
``rd_valid_r``), register to register 1285.3 ps (17 levels, ``u_wdata.u_dly_fifo.rptr_r[2]`` ->
``rd_valid_r``), register to output 1267.7 ps, worst hold 48.9 ps (a register into a
write-buffer macro's write data, against the macro's 50 ps hold time). About 10 minutes.

Read return path with the correcting decoder inside, server-rdimm, commit ``fd9fe01``, with the
RAM macros (the holding FIFO, 16 lines, is 10 ``fakeregfile_64x64``), 2026-12-19. Command::

    ARD_TIMEOUT=5400 syn/run_unit.sh ard_rdret server_rdimm fd9fe01

It took about 45 minutes on a machine with a load of 20 to 28, most of it in ABC. 137,137
cells, 10,986 registers, worst setup slack 629.3 ps (register to output, 30 levels, holding
FIFO macro ``u_hold...g_col[9]`` -> ``o_rob_wr_data[167]``: the macro's read data (218 ps), the
holding FIFO's bypass multiplexer, the decoder's clean bypass, the retry-count compare of the
output actions and the DRAM or forwarded line multiplexer into the reorder-buffer write),
register to register 1046.2 ps (29 levels, holding FIFO macro -> ``u_dec.lf_r[1309]``, the
decoder's line FIFO), input to register 1055.9 ps (21 levels, ``i_dev_mark[3]`` ->
``u_dec.e0_gamma_r[45]``, the erasure locator), input to output 661.9 ps (19 levels,
``i_ecc[14]`` -> ``o_rob_wr_data[167]``, the retry limit into the same output multiplexer),
worst hold slack 48.4 ps (``cap_data_r[0]`` -> the holding FIFO macro's write data, against
the macro's 50 ps hold time). At the top level the register-to-output path continues into the
reorder buffer's write port in ``ard_port`` (a macro data input, 50 ps setup) and into the
write path's RMW merge; the 629 ps here are with 20% of the period (500 ps) reserved for that.

ard_cim with the MPR mode, the sequencer's column input and the recovery's MPR hold, flat,
``ARD_TIMEOUT=3600 syn/run_unit.sh ard_cim server_rdimm 58f1ce0`` (with the injection-count
fix of the restart cycle): 74,158 cells, 11,294 registers, worst setup slack
+325.5 ps (input to output, 24 levels, ``i_row_cmd[29]`` -> ``o_row_cmd[30]``), input to
register +580.7 ps (29 levels, into ``u_state.g_rank[3].u_bus_wr.o_busy[0]``), register to
register +994.7 ps, register to output +743.7 ps, worst hold slack 99.3 ps.

ard_cim with the self-refresh rules, the WR-to-RDA counter per bank, tXSDLL and the PRE
semantics (tree ``d02ff07``): no figure. ``ARD_TIMEOUT=3600 syn/run_unit.sh ard_cim
server_rdimm d02ff07`` was stopped by its time limit in ABC on a host with a load of about 30;
a second run with ``ARD_TIMEOUT=6600`` was stopped unfinished (in ABC) after 80 minutes.

ard_cim at server-rdimm, flat, tree ``9020b6f`` (the monitor of ``d02ff07`` with everything
since: the refresh rules of the 2x / 4x modes, the RDA inside a write recovery; ``rtl/cim`` and
the packages it reads are the same in the tree with the timing engine's write-recovery hold of
reads). 36 minutes of synthesis on a host with a load of about 13 (Yosys 36 min 15 s, most of
it in ABC, 0.95 GB peak memory), then the static timing. Command::

    ARD_TIMEOUT=9000 syn/run_unit.sh ard_cim server_rdimm 9020b6f

83,562 cells, 12,342 registers, worst setup slack +311.3 ps (input to output, 26 levels,
``i_row_cmd[29]`` -> ``o_irq_cim``: the row command's block decision into the violation
interrupt; next ``o_fault_cim_viol`` +344.7, ``o_col_cmd[44]`` +390.5, ``o_row_cmd[30]``
+452.0), input to register +447.1 ps (35 levels, ``i_row_cmd[29]`` ->
``u_state.g_bank[30].u_wr_rda.o_busy[0]``: the block decision as the load enable of a bank's
WR-to-RDA counter), register to register +846.6 ps (34 levels, ``inj_restart`` -> the WR-to-RDA
counter of bank 55), register to output +701.0 ps (26 levels, ``inj_restart`` ->
``o_irq_cim``), worst hold slack +96.9 ps (``i_col_cmd[31]`` -> ``o_col_cmd[31]``, a buffer).
No negative setup or hold slack at 2500 ps at the slow corner. Against ``58f1ce0`` the unit
grew by 9,404 cells and 1,048 registers (the per-bank WR-to-RDA counters and the refresh
rules) and the worst input to output slack fell from +325.5 to +311.3 ps.

ard_cim (command integrity monitor) at server-rdimm, flat, 2026-12-19. Commit ``615e0e4`` (the
column check formed beside the row check, the data-bus counters' load value selected by the
column code; doc/units/cim.rst, "Pipeline and latency"), about 29 minutes on a machine with a
load of about 17, most of it in ABC, 0.8 GB peak memory in Yosys. Command::

    ARD_TIMEOUT=3600 syn/run_unit.sh ard_cim server_rdimm 615e0e4

73,151 cells, 11,286 registers, worst setup slack 302.2 ps (input to output, 23 levels,
``i_row_cmd[30]`` -> ``o_row_cmd[30]``: the row command's valid through the injection's command
match, the bank and phase selects and the row rule list into the row command's block, then the
buffer tree of the final valid, which also drives the shadow state), input to register 599.2 ps
(25 levels, ``i_row_cmd[30]`` -> ``u_state.g_bank[61].u_rp.o_busy[0]``: the same block decision
as the load enable of a bank's tRP counter), register to register 993.9 ps (28 levels,
``inj_sel_r[2]`` -> the same counter: the injection's command selection), register to output
696.9 ps (26 levels, ``inj_sel_r[2]`` -> ``o_row_cmd[30]``), worst hold slack 100.3 ps. The tree
of ``0ff0115``, with the checks in series
(``ARD_TIMEOUT=5400 syn/run_unit.sh ard_cim server_rdimm 0ff0115``, about 20 minutes on an idle
machine): 71,857 cells, 11,286 registers, worst setup slack 215.2 ps (input to output, 27
levels, ``i_row_cmd[29]`` -> ``o_row_cmd[30]``, with the row check, the column check that waited
for the row verdict and the row pair rule that waited for the column verdict in series), input
to register 395.2 ps (33 levels, ``i_row_cmd[29]`` -> ``u_state.g_rank[2].u_bus_wr.o_busy[1]``:
the block decision into the column valid, the data-bus counter's load value selected by the
valid read, its keep-the-larger compare), register to register 786.4 ps, register to output
606.5 ps, hold 94.7 ps. The unit times the monitor with 500 ps of the period reserved on each
side (20% input and output delay); at the top level the path continues from the scheduler's
output register through the monitor into ``ard_dfi_cmd``'s CA parity and deselect select, which
is not measured at server-rdimm (see "Not yet done").

Where the cells go: Yosys' coarse count of the unit (``read_slang --keep-hierarchy``,
``synth -run begin:fine``, ``stat`` per module, a scratch script; tree ``0ff0115``) is 19,103
word-level cells, 13,728 of them in the 568 ``ard_cim_cnt`` instances (448 of them per bank: 7
counters for each of the 64 banks), 2,134 in the rest of ``ard_cim_state``, 1,292 in
``ard_cim_check`` (mostly the 64:1 bank multiplexers of the per-phase verdicts), 1,154 in the
timing copy, 278 in the history, 261 in the recovery and 94 in the injection. The flops are the
counters (about 7,400 bits), the open rows (64 x 18), the timing copy (its register words and
parity) and the history. Before the restructuring of the counters
``syn/run_unit.sh ard_cim server_rdimm`` did not finish within 1200 s (1,813 12-bit ``$alu``
cells: every counter formed its own delay-plus-phase sum and compares); two runs of the
restructured tree on a machine with a load of about 28 and no free memory did not finish either
(flat: stopped by a 2,400 s limit after 40 minutes of Yosys passes; hierarchical with
``SYNTH_MINIMUM_KEEP_SIZE=50``: ended by the flow's make while memory was exhausted). The four
per-bank counters that an ACT loads (tRC, tRAS + tRP, tRAS, tRCD) cannot share one counter
without a compare per bank between the counter and the delay differences, which the per-phase
verdicts avoid; a pool of counters per rule tagged with the bank would need a tag compare on the
check path, and with the test plan's fixed timing set (tRC 74 nCK, tFAW 16 nCK at x4, an ACT
every 4 nCK) all 16 banks of a rank can be inside tRC at once, so the pool would save nothing
for tRC.

No unit has a negative setup or hold slack at this stage. The crossing bounds were checked on
ard_port (AXI FIFO storage to the read table: 1281.7 ps against 2500; gray pointer to its
synchronizer: 179.6 ps against 2000) and ard_regs (bundle toggles: 132.8 ps against 2500).

RAM macros
==========

``ard_ram_1r1w`` and ``ard_ram_1rw`` build arrays over 4,096 bits from the platform's macros
(doc/units/common.rst): the reorder buffer of a server-rdimm port (64 x 512 bits) is 8
``fakeregfile_64x64``, the write buffer (64 x 720 bits) 12. The macros' simulation models in
``rtl/common/macros`` are read with the RTL; the flow blackboxes every cell of
``ADDITIONAL_LIBS`` (``syn/config.mk``: the six macros' LEF and NLDM Liberty files from the
platform), so the Liberty views replace them and no memory is inferred. No unit needs
``SYNTH_MOCK_LARGE_MEMORIES`` any more; ``make synth`` runs without it. The macros' Liberty
timing: clock to ``rdata_out`` 218 ps, input setup 50 ps. At automotive-x8 both arrays are at
most 4,096 bits (16 x 256 and 8 x 360) and stay flops.

Recorded figures per unit of ``make synth``
===========================================

Which of the units of ``make synth`` have a recorded server-rdimm figure on this page, from
which tree, and which have none yet. ``make synth`` was run whole on ``099f9a2`` (section
"make synth"); the units it had not finished when this page was written keep the figure of
``syn/run_unit.sh`` on the commit named, so later changes to such a unit are not in it.

.. list-table::
   :header-rows: 1

   * - unit
     - server-rdimm figure
   * - ard_regs
     - ``099f9a2`` (``make synth``); earlier ``100a765``
   * - ard_port
     - ``099f9a2`` (``make synth``, the watchdog before its rebuild); earlier ``57a240b``, RAM
       macros (table RAM and reorder buffer), and ``a2613db`` with the mock
   * - ard_arb
     - ``099f9a2`` (``make synth``); earlier ``e85880e``
   * - ard_rdq, ard_wrq
     - ``099f9a2`` (``make synth``, with the bank decode at insertion); earlier ``a2613db``
   * - ard_refresh
     - ``099f9a2`` (``make synth``); earlier ``1d9245d``, ``ef41d6d``
   * - ard_sched
     - ``11afe76``, flat, the rebuilt scheduler (same scheduler files as ``e6aa073``);
       automotive-x8 only before the rebuild (``431bebe``)
   * - ard_timing
     - ``a2613db``
   * - ard_cim
     - ``9020b6f``; earlier ``58f1ce0``, ``615e0e4``, ``0ff0115``
   * - ard_dfi_cmd
     - ``a2613db``
   * - ard_wrpath
     - ``f12380b``, with the write buffer in the macros; earlier ``100a765`` with the mock
   * - ard_rdret
     - ``fd9fe01``, with the decoder and the holding FIFO in the macros
   * - ard_errlog, ard_scrub
     - ``ff7cdac``, ``e87b973``
   * - ard_dfi_seq, ard_safety
     - ``3ee07b7``

Layout (make pnr)
=================

The release check lays out the smallest shipped configuration, automotive-x8, with the stock
OpenROAD flow. Its top level is past 40,000 cells (180,174 cells after synthesis, tree
``431bebe``), so it goes unit by unit: every unit of ``SYNTH_UNITS`` (the units instantiated in
the top level, a repeated unit once) is the flow's top with ``CFG`` set to automotive-x8, all
from the one ``syn/config.mk`` and the one ``syn/ard.sdc`` (the stated clocks; on every port but
the clocks and the raw resets a maximum input and output delay of 20 % of the period and a minimum
of 0, so the hold checks take an input that changes right after its clock edge). Command, one
unit::

    make pnr UNIT=<module> [ARD_UTIL=<percent>] [PNR_CORES=<threads>]

It runs the flow's default target (synthesis, floorplan, placement, clock tree, global and
detailed routing, finish) under ``nice`` with ``NUM_CORES=$(PNR_CORES)`` OpenROAD threads (2 by
default; the flow's own default is every core) in ``build/pnr/<unit>``, and then
``syn/pnr_check.sh``, which

* runs ``syn/pnr_report.tcl`` in OpenROAD inside the flow's environment (the flow's ``run``
  target): it loads the finish step's database ``6_final.odb`` with its SDC and the parasitics
  extracted by the finish step (``6_final.spef``; without it no slack is printed), propagates
  the routed clocks and prints the cell count (logic cells and macros, no tap or fill cells),
  the flow's design area and utilization, the number of signal and clock nets with two or
  more terminals and no routed wire, and the worst setup and hold slack over the path groups at
  each corner of ``CORNERS`` (WC, the slow corner, and BC, the fast corner), each with its
  worst path in full in ``build/pnr/<unit>/pnr_report.log``;
* reads the DRC count of the detailed router's last iteration ("Number of violations") from the
  route log ``5_2_route.log``;
* writes ``build/pnr/<unit>/summary.txt`` and prints one table line: unit, cells, area,
  utilization, DRC violations, unrouted nets, setup and hold slack at WC and at BC, status.

The target fails unless every figure was read, no net is unrouted, no DRC violation is left and
all four slacks are non-negative (status ``ok``); a figure that cannot be read is ``-`` and
the status ``not-complete``. ``ARD_UTIL`` (default 40) lowers the core utilization for a unit
whose ports do not fit on the die edge at 40 % (the pin placer fails): each port bit is a pin
on the edge of a unit laid out alone. It changes only the die size; clocks, constraints and
placement density stay as they are. The flow's detailed router runs until no violation is left
or its iteration limit is reached; a unit with violations left fails the check.

Hold repair. A unit laid out alone takes each input with a minimum input delay of 0, so every
input bit that a flop or RAM pin captures directly needs a delay of about the clock tree's
latency in front of it (about 100 ps at the capturing flop of these units). The flow's timing
repair after the clock tree and after global routing inserts those hold buffers, but stops at 20 %
of the unit's instances (``RSZ-0060 Max buffer count reached``), which units that register wide
input buses exceed. ``syn/config.mk`` therefore names ``syn/hold_repair.tcl`` as the flow's
``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL`` hook: it passes ``-max_buffer_percent 100`` to both
repairs. The constraints, the corners and the hold check of ``syn/pnr_check.sh`` are unchanged;
the hold buffers are counted in the cell and area figures.

Results
-------

automotive-x8, 2026-12-19, the flow's default target with ``syn/config.mk`` and
``syn/ard.sdc``, slack in ps, area in um^2 (the flow's design area) and utilization in % of the
core. *cells* are the logic cells after routing (buffers and clock tree included); *synth* is
the cell count of the flow's synthesis report. One layout ran at a time, on a host shared with
other builds (load 14 to 16 on 8 cores).

.. list-table::
   :header-rows: 1

   * - unit
     - tree, command
     - synth
     - cells
     - area, util
     - DRC
     - unrouted
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - status
   * - ard_timing
     - ``82798be``, ``make pnr UNIT=ard_timing ARD_UTIL=30``
     - n/r
     - n/r
     - 1,770, 31
     - 0
     - 0
     - +571.1
     - n/r
     - n/r
     - +51.3
     - routed; read from the flow's reports before ``syn/pnr_check.sh`` existed
   * - ard_safety
     - ``0ff0115``, ``make pnr UNIT=ard_safety``
     - 3,963
     - 4,060
     - 597, 42
     - 0
     - 0
     - +873.6
     - +98.0
     - +1223.0
     - +49.0
     - ok
   * - ard_dfi_cmd
     - ``41a1895``, ``make pnr UNIT=ard_dfi_cmd ARD_UTIL=40``
     - 2,098
     - 2,216
     - 314, 43
     - 0
     - 0
     - +1177.5
     - +90.8
     - +1634.8
     - +44.8
     - ok
   * - ard_scrub
     - ``099f9a2``, ``make pnr UNIT=ard_scrub PNR_CORES=2``
     - 13,034
     - 13,485
     - 1,979, 43
     - 0
     - 0
     - +845.3
     - +87.8
     - +1227.0
     - +43.3
     - ok


*n/r*: not recorded. ard_timing was laid out before ``syn/pnr_check.sh`` existed: its setup
slack at WC (register to register, ``u_cfg.o_dly[258]`` -> ``g_bank[3].u_act.cnt_r[5]``) and
hold slack at BC were read from the flow's finish report, which gives no setup figure at BC
and no hold figure at WC, and its cell counts were not noted; the run is not repeated here.
ard_safety: the flow was started with the arguments of ``make pnr UNIT=ard_safety`` (the same
``syn/config.mk``, ``WORK_HOME=build/pnr/ard_safety``, ``NUM_CORES=2``, under ``nice``) and then
checked with ``syn/pnr_check.sh`` (as committed in the tree that adds it) on its products, as
the target does. Die 39.7 x 39.7 um at the default 40 % (814 port bits fit on the edge); the detailed router needed four iterations
(993, 123, 111, then 0 violations), 80 of the run's 99 minutes. Worst setup path at WC: input
to output, ``i_ureg_addr[11]`` -> ``o_reg_rdata[8]`` (the register read multiplexer), arrival
1126.4 ps against a required time of 2000 ps (500 ps input and output delays); worst hold path at both corners: the fault status
register ``src_status_r`` into itself. The flow's own finish report agrees (worst setup
873.59 ps, worst hold 48.97 ps over both corners, total negative slack 0; the detailed router's
metric ``drc_errors`` 0).
ard_dfi_cmd: ``make pnr UNIT=ard_dfi_cmd ARD_UTIL=40`` (the default utilization, given
explicitly), ``rtl/`` and the flow settings as in ``0ff0115``. Die 29.0 x 29.0 um, 825 port
bits; the detailed router needed four iterations (622, 57, 38, then 0 violations); the whole
flow took 29 minutes, 15 of them in detailed routing. Worst setup path at both corners: input
to register, ``i_tim[509]`` -> ``o_dfi_odt[3]`` (the ODT timing value into the ODT output
register); worst hold path at both corners: ``u_rd_odt_dly.by_age[40]`` ->
``u_rd_odt_dly.by_age[44]`` (the read-ODT delay line). The flow's finish report agrees (worst
setup 1177.5 ps, worst hold 44.76 ps, ``drc_errors`` 0).

ard_scrub, tree ``099f9a2`` (a clone of that commit), ``make pnr UNIT=ard_scrub PNR_CORES=2``,
started 2026-12-20 at 05:30 UTC, ended 07:02 (5,250 s in the flow's steps: global routing 672 s,
detailed routing 3,772 s at a peak of 4.9 GB): die 70.3 x 70.3 um at the default 40 %; the
line above is ``syn/pnr_check.sh``'s (status ok). ``make xcheck UNIT=ard_scrub
XCHECK_NETLIST=<its 6_final.v>`` on main's bench (whose write-completion input now has the
unit's name, ``i_wr_done``; the bench still named the port it replaced, so it could not be
compiled against this tree's unit): the 7 control outputs known for 2,000 cycles after reset,
and the run without reset found 6 of 7 unknown: passed.

ard_errlog, ``make pnr UNIT=ard_errlog PNR_CORES=2``, tree ``9020b6f``, two attempts, both
stopped in detailed routing because the host's available memory fell below 3 GB (the router
itself held about 2.1 GB; the rest belonged to other builds), so the unit has no routed figure.
5,562 cells after synthesis, die 47.0 x 47.0 um at the default 40 % (812 um^2 of a 2,016 um^2
core, 370 port bits on the edge); floorplan, placement, clock tree and global routing completed
in the first attempt. First attempt: stopped in the detailed router's first iteration (70 %
done, 657 violations, after 10.7 minutes; 2,968 MB available). Second attempt (the same
command, which resumed from the global route of the first): the first iteration ended with
1,695 violations after 12.2 minutes (peak 2.4 GB), and the run was stopped in the second
iteration (30 % done, 1,309 violations; 782 MB available while other builds' compilers held
about 3.7 GB each). Best figure: 1,309 violations left, no slack figure after routing.

ard_scrub, ``make pnr UNIT=ard_scrub PNR_CORES=2``, tree ``9020b6f``, one attempt, not
finished: 13,096 cells after synthesis, die 70.4 x 70.4 um at the default 40 % (1,871 um^2 of a
4,670 um^2 core, 1,268 port bits on the edge); floorplan, placement, clock tree and global
routing completed (global routing alone took 15.4 minutes; the flow's minimum-period report
after it, with global-route parasitics, gives clk 1,743 ps, a slack of +665.2 ps; design area
1,981 um^2 at 42 % with the clock tree and buffers). The run was stopped in the detailed router's first
iteration (30 % done, 743 violations, 4.2 minutes in, 3.5 GB) because the time available for
layouts ended, so the unit has no routed figure.

2026-12-20, tree ``099f9a2``, one layout at a time on a clone of that tree, on the shared host
while other builds held most of its memory (their compilers and Verilator runs 1.5 to 2.1 GB
each). A layout was stopped by hand (its process group) once the host's available memory
stayed below 3 GB, so that the host's other work was not ended by the kernel; a stopped unit
was started again, from the last finished step, once 6 GB were available, and a unit left after
two attempts in this run. None of these units has a routed figure:

* ard_refresh, ``make pnr UNIT=ard_refresh ARD_UTIL=30 PNR_CORES=2``: 4,674 cells after
  synthesis (604 um^2), die 46.9 x 46.9 um, core 1,997 um^2, 31 % after placement; floorplan,
  placement, clock tree (646 um^2, 32 %) and global routing (190 s) completed; the detailed
  router's first pass ended with 1,373 violations, and its first optimization iteration had
  reached 80 % with 418 violations when the kernel's out-of-memory killer ended the router
  (``openroad.bin``, 2.3 GB resident; the host's memory was exhausted by other builds), 18
  minutes into detailed routing. Best figure: 418 violations.
* ard_errlog, ``make pnr UNIT=ard_errlog PNR_CORES=2``: stopped at the start of global placement
  (floorplan done, 824 um^2 at 41 %), with 2.3 GB available on the host. Not started again: the
  unit had two earlier attempts (above).
* ard_dfi_seq, ``make pnr UNIT=ard_dfi_seq PNR_CORES=2``, two attempts: 8,808 cells after
  synthesis (1,052 um^2), core 2,615 um^2, 39 % after placement. The first was stopped in the
  clock tree step (2.4 GB available); the second resumed there, completed the clock tree and
  global routing (423 s), and was stopped in the detailed router's first pass (80 % done, 1,200
  violations, the router at 2.7 GB resident, 2.7 GB available on the host). Best figure: 1,200
  violations in the first pass, no slack after routing.
* ard_scrub, ``make pnr UNIT=ard_scrub PNR_CORES=2``, started at 05:30 UTC: 13,034 cells after
  synthesis (1,866 um^2); floorplan, placement, clock tree and global routing (672 s) completed,
  and it was in detailed routing when this page was written: no figure yet.

2026-12-20, ard_errlog again, ``make pnr UNIT=ard_errlog PNR_CORES=2`` on tree ``9c973c3`` (a
clone of that commit), started at 08:10 UTC: 5,562 cells after synthesis (811 um^2), 807 um^2
at 40 % after detailed placement, 841 um^2 at 42 % after the clock tree; floorplan,
placement, clock tree and global routing completed. The detailed router's first pass ended
with 1,695 violations (6.5 minutes), its first optimization iteration with 245 (25.4 minutes,
peak 2.6 GB), and in the second iteration, at 30 % with 245 violations, the kernel's
out-of-memory killer ended the router (``openroad.bin``, 2.5 GB resident, about 09:00 UTC; the
host's memory was held by other builds' compilers, 1.5 to 2.4 GB each). Best figure: 245
violations left, no slack after routing. ard_dfi_seq was started next (``make pnr
UNIT=ard_dfi_seq PNR_CORES=2``, tree ``5f905e8``, 09:21 UTC): 8,808 cells after synthesis,
1,060 um^2 at 41 % after the clock tree, floorplan to global routing in 25 minutes (no antenna
violation); it was stopped by hand at 09:48 UTC in the detailed router's first pass (10 %
done, 0 violations) to free the host's layout slot for the top-level ``make xcheck`` of the
fixed tree (section "Start from X"), so it has no routed figure. It was started again at
10:53 UTC (the same command, resuming from the global route) and was running when this page
was written.

2026-12-20, tree ``45af7dc`` (a copy of that commit, read with ``git log -1`` in the layout
tree), one unit at a time from a queue, ``make pnr UNIT=<unit> ARD_UTIL=<percent>
PNR_CORES=4``, on the shared host (load 5 to 13 on 8 cores); the queue waits while a synthesis
runs. Figures from each unit's ``summary.txt`` (columns as in the table above):

.. list-table::
   :header-rows: 1

   * - unit
     - tree, command
     - synth
     - cells
     - area, util
     - DRC
     - unrouted
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - status
   * - ard_refresh
     - ``45af7dc``, ``make pnr UNIT=ard_refresh ARD_UTIL=30 PNR_CORES=4``
     - 4,895
     - 5,073
     - 662, 32
     - 0
     - 0
     - +714.6
     - +75.3
     - +1174.8
     - +34.4
     - ok
   * - ard_errlog
     - ``45af7dc``, ``make pnr UNIT=ard_errlog ARD_UTIL=40 PNR_CORES=4``
     - n/r
     - 5,733
     - 861, 43
     - 0
     - 0
     - +713.1
     - +94.7
     - +1102.1
     - +47.0
     - ok

ard_errlog: started 15:41 UTC, ended 16:49 (in the queue after ard_refresh, after a synthesis
window; detailed routing at a peak of 3.9 GB resident, with the host's memory at its limit for
part of the run; the earlier attempts ended by the out-of-memory killer are above). *n/r*: the
cell count after the flow's synthesis step was not read into this page.

ard_refresh: started 14:19 UTC, ended 14:48 (the flow's steps 1,653 s; detailed routing 1,283 s
at a peak of 3.8 GB, six iterations with 1,390, 160, 74, 1, 1 and 0 violations); die 47.6 x
47.6 um at 30 % (core 2,065 um^2; 1,418 port bits, the unit failed pin placement at 40 % in
an earlier run). Worst setup path at WC: input to register, ``i_cfg[164]`` -> ``zq_cnt_r[5]``
(the ZQ interval setting into its counter); at BC: input to output, ``i_cfg[220]`` ->
``o_reg_rdata[20]`` (the register read multiplexer); worst hold path at both corners:
``new1_r[4]`` -> ``new2_r[5]`` (a register-to-register shift). ``make xcheck UNIT=ard_refresh
XCHECK_NETLIST=<its 6_final.v>`` (tree of this page, the benches with the shared loop of
section "Start from X"): all 11 control outputs known for 2,000 cycles after reset, the run
without reset 8 of 11 unknown: passed.

2026-12-21, tree ``35a69b1`` (a clone of that commit: the first tree whose ``syn/ard.sdc`` sets
the minimum port delays of 0; every row above was laid out with the earlier constraints, whose hold
checks took 20 % of the period as an input's earliest change), ``make pnr UNIT=<unit> ARD_UTIL=40
PNR_CORES=4``, one unit at a time from a queue on the host shared with test builds (load 12 to
18 on 8 cores):

.. list-table::
   :header-rows: 1

   * - unit
     - synth
     - cells
     - area, util
     - DRC
     - unrouted
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - status
   * - ard_dfi_cmd
     - 2,098
     - 2,561
     - 339, 47
     - 0
     - 0
     - +1168.2
     - +21.1
     - +1627.1
     - +3.7
     - ok
   * - ard_safety
     - 5,111
     - 5,947
     - 818, 45
     - 0
     - 0
     - +617.3
     - +43.2
     - +1107.2
     - +7.8
     - ok
   * - ard_errlog
     - 5,675
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - stopped in the clock-tree step
   * - ard_scrub
     - 12,984
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - stopped in the clock-tree step
   * - ard_arb
     - 13,743
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - stopped in the clock-tree step
   * - ard_rdq
     - 7,756
     - 8,691
     - 1,130, 45
     - 0
     - 0
     - +643.0
     - +54.9
     - +1077.7
     - +12.6
     - ok
   * - ard_wrq
     - 7,107
     - 8,339
     - 1,132, 46
     - 0
     - 0
     - +1027.6
     - +60.3
     - +1284.9
     - +15.4
     - ok

ard_rdq (64 minutes) and ard_wrq (39 minutes), laid out for the first time: worst setup path at WC
input to output (ard_rdq ``i_ins_addr[26]`` -> ``o_ins_hit``, the insertion CAM compare; ard_wrq
``i_sched[49]`` -> ``o_starved[4]``), worst hold path at BC from an input port (ard_rdq
``i_row_close_bank[3]`` -> ``u_rowtag.open_r[12]``, ard_wrq ``i_rst_n`` -> ``wr_wait_r[29]``).
ard_dfi_cmd (8 minutes) and ard_safety (44 minutes): the worst hold path at both corners now starts
at an input port (ard_dfi_cmd ``i_row_cmd[24]`` -> ``o_dfi_address[28]``, ard_safety ``i_rst_n`` ->
``u_tmo.init_lost_r`` at WC and ``wdog_prog_r[18]`` at BC); the hold slack at BC fell from +44.8 and
+49.0 ps to +3.7 and +7.8 ps, the flow's hold repair covering the rest. ard_errlog and ard_scrub:
the flow's hold repair after the clock tree (``4_1_cts.log``) stopped at the resizer's buffer limit
(``RSZ-0060 Max buffer count reached``), so the flow ended there: ard_errlog after 1,232 hold
buffers with a worst hold slack of -55.5 ps (``ev_ch_r[7]``) and -7,035 ps in total, ard_scrub after
2,843 buffers with -102.6 ps (``rep_data_r[192]``) and -9,494 ps in total; ard_arb (``PNR_CORES=2``)
likewise after 3,266 buffers with -61.6 ps (``cmp_wdat_r[110]``, the CAM's registered write data)
and -18,721 ps in total. The three units capture wide buses from their inputs straight into
registers (``rep_r``, ``rep_addr_r``, ``rep_data_r``, ``cmp_wdat_r``); with an input that may change
at the clock edge and about 100 ps of clock-tree latency at the capturing flop, each such bit needs
about 100 ps of added delay. The minimum of 0 is the strictest budget (a unit's inputs at the top
level come from flops on the same clock tree, whose latency and clock-to-output delay are not
counted); a budget that counts the driving flop's clock latency is not in this tree. None of the
three has a routed figure under the present constraints.


2026-12-21, the present constraints with the hold repair of ``syn/hold_repair.tcl`` (section
"Layout (make pnr)"), ``make pnr UNIT=<unit> ARD_UTIL=<util> PNR_CORES=4`` on a clone of the
tree named in the row, one unit at a time from a queue, on the host shared with a 3-job test run
(load 7 to 9 on 8 cores); *util* is ``ARD_UTIL``, the other columns as in the tables above:

.. list-table::
   :header-rows: 1

   * - unit
     - tree
     - util
     - synth
     - cells
     - area, util
     - DRC
     - unrouted
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - status
   * - ard_errlog
     - ``2b33204``
     - 40
     - 5,675
     - 7,767
     - 1,009, 50
     - 0
     - 0
     - +699.7
     - +57.8
     - +1114.3
     - +13.9
     - ok
   * - ard_scrub
     - ``d39cf61``
     - 40
     - 12,984
     - 17,248
     - 2,256, 49
     - 0
     - 0
     - +748.3
     - +85.0
     - +1233.5
     - +29.3
     - ok
   * - ard_refresh
     - ``d39cf61``
     - 30
     - 4,715
     - 5,771
     - 710, 35
     - 0
     - 0
     - +676.2
     - +35.3
     - +1166.2
     - +9.0
     - ok
   * - ard_timing
     - ``d39cf61``
     - 30
     - 16,981
     - 19,559
     - 2,284, 34
     - 0
     - 0
     - +479.5
     - +94.7
     - +1308.3
     - +30.6
     - ok

Each unit's RTL is the same in its row's tree and in the tree that adds this run to the page
(``git diff --stat`` from the row's tree over ``rtl/``: from ``d39cf61`` only ``rtl/cim`` changed;
from ``2b33204`` the timing engine, the register file and the packages' timing maxima and
reservation limits, none of them read by ard_errlog's logic). Hold buffers inserted by the
repair after the clock tree (``4_1_cts.log``; the repair after global routing found no hold
violation in any of them):
ard_errlog 2,034 for 353 endpoints, ard_scrub 3,801 for 829, ard_refresh 840 for 194,
ard_timing 2,880 for 882. Wall time from the queue's log: ard_errlog 13 minutes, ard_scrub 27,
ard_refresh 10, ard_timing 32 (detailed routing 1,157 s, seven iterations down to 0
violations). Worst paths: ard_errlog setup at both corners ``i_ureg_addr[3]`` ->
``o_reg_rdata[24]`` (the register read multiplexer), hold at both ``i_ce_threshold[6]`` ->
``g_dev[0].u_dev.mark_req_dev_r[2]``; ard_scrub setup at WC ``u_wb.hit_r[0]`` -> ``o_mw_par[13]``,
hold at WC ``rep_data_r[168]`` -> ``u_wb.data_r[424]`` and at BC ``i_rd_ready`` ->
``u_wb.addr_r[105]``; ard_refresh setup at WC ``i_cfg[160]`` -> ``zq_cnt_r[8]``, hold at both
``i_cfg[192]`` -> ``g_rank[0].u_rank.o_cmd[0]``; ard_timing setup at WC ``i_row_cmd[29]`` ->
``g_bank[15].u_act.cnt_r[1]``, hold at WC ``i_col_cmd[43]`` -> ``g_rank[0].u_rank.u_rd.cnt_r[0]``
and at BC ``i_col_cmd[26]`` -> ``g_bank[11].u_pre.cnt_r[7]``. ``make xcheck UNIT=<unit>`` on the
routed netlists (the benches of section "Start from X"): ard_errlog 8 of 8 control outputs
known for 2,000 cycles after reset and 3 of 8 unknown without reset, ard_scrub 7 of 7 and 6 of
7, ard_refresh 12 of 12 and 9 of 12: passed; ard_timing has no such bench.
ard_cim, tree ``4eaf00e``, ``make pnr UNIT=ard_cim ARD_UTIL=40 PNR_CORES=4``, started 18:47 UTC
after its synthesis above: 35,015 cells after the flow's synthesis, a design area of 4,800 um^2
at 40 %; the hold repair after the clock tree found 3,721 endpoints with hold violations and
inserted 213 hold buffers (the resizer closed the rest), the repair after global routing found
none; the flow's metrics after global routing: worst setup slack -1.0 ps at WC, worst hold +0.2
ps. The detailed router's first pass ended with 8,907 violations; the run was stopped by hand at
19:42 UTC in its second iteration (40 % done, 6,728 violations, 10.7 GB resident) to free the
layout slot for ard_arb, so the unit has no routed figure. Its setup margin after global routing
is at zero; which path holds the -1.0 ps was not read.

ard_arb, tree ``4eaf00e``, ``make pnr UNIT=ard_arb ARD_UTIL=40 PNR_CORES=4``, 19:42 to 20:15 UTC:
13,743 cells after synthesis, 21,260 after routing, 2,696 um^2 at 53 % (die 73.7 x 73.7 um); the
hold repair after the clock tree inserted 5,765 hold buffers for 683 endpoints (the earlier run
stopped at the limit after 3,266), the flow's metrics after global routing +7.9 ps setup and +18.9
ps hold; detailed routing in seven iterations to 0 violations; ``syn/pnr_check.sh``: 0 DRC, 0
unrouted, setup -11.4 ps at WC, hold +89.4 ps at WC, setup +910.5 and hold +27.3 ps at BC, status
negative-slack. The worst setup path at WC, ``i_wq_retire_idx[0]`` -> ``cmp_wdat_r[119]`` (the
retire index into the CAM's registered write data), runs through 23 of the hold buffers
(``hold*`` instances) that the repair inserted on that input's nets for its short paths: the hold
repair costs the long path its setup margin. One attempt; not fixed (known issues).

ard_dfi_cmd again, tree ``4eaf00e`` (its RTL changed after ``35a69b1``: a column command that loses
its phase is dropped whole), ``make pnr UNIT=ard_dfi_cmd ARD_UTIL=40 PNR_CORES=4``, 20:15 to 20:20
UTC: 2,125 cells after synthesis, 2,594 after routing, 343 um^2 at 47 % (die 29.2 x 29.2 um);
342 hold buffers for 186 endpoints after the clock tree; detailed routing 643, 78, 48, then 0
violations; 0 DRC, 0 unrouted, setup +1239.4 ps and hold +18.2 ps at WC, setup +1663.0 ps and
hold +3.0 ps at BC, status ok. Worst setup path at both corners ``i_tim[483]`` ->
``o_dfi_odt[0]``, worst hold path at both ``i_col_cmd[39]`` -> ``u_rden.rem_r[1]``. The unit has
no ``make xcheck`` bench.

2026-12-22, tree ``ae5ee13`` (a clone of that commit), one unit at a time, ``make pnr UNIT=<unit> ARD_UTIL=<percent> PNR_CORES=4``, on
the shared host (load 9 to 18 on 8 cores, six other builds beside): ard_dfi_seq (22:56 to 23:17
UTC, ``ARD_UTIL=40``): 8,737 cells after routing, 1,084 um^2 at 42 %, 540 hold buffers after the
clock tree; 0 DRC, 0 unrouted, setup +731.7 and hold +56.3 ps at WC, setup +1150.4 and hold
+16.1 ps at BC, status ok. ard_regs (23:17 to 00:32 UTC, ``ARD_UTIL=40``): 16,586 cells,
2,284 um^2 at 44 %, 858 hold buffers; 0 DRC, 0 unrouted, setup +864.9 and hold +58.3 ps at WC,
setup +1633.2 and hold +16.4 ps at BC, status ok (``syn/config.mk`` held the setup-margin
setting below from 23:33 on, 0 for this unit, the flow's default). ard_arb, second attempt
(00:32 to 01:06 UTC, ``ARD_UTIL=40``), with the timing repair keeping 50 ps of setup slack at
this unit (``ARD_SETUP_MARGIN``, the flow's ``SETUP_SLACK_MARGIN``, set for ard_arb in
``syn/config.mk``, committed after this run with the same value): the repair places no hold
buffer that leaves less setup slack than the margin, so the buffers of the input nets' short
paths stay off the long path into ``cmp_wdat_r``; 21,260 cells, 2,696 um^2 at 53 %, 5,765 hold
buffers; 0 DRC, 0 unrouted, setup +18.5 and hold +89.8 ps at WC, setup +907.8 and hold +28.0 ps
at BC, status ok. The SDC and both slack checks are unchanged.

ard_refresh again (its RTL changed: the DRAM's power state from the commands after the monitor
for the low-power handshake, the clock stop and the quiesce close, and the REF-count restart
before a mode change), tree ``5021fa9`` (a clone of the integration commit that holds those
changes, the RTL of the present tree), ``make pnr UNIT=ard_refresh ARD_UTIL=30 PNR_CORES=4``,
01:50 to 02:04 UTC: 5,804 cells after routing, 715 um^2 at 35 %, 833 hold buffers; 0 DRC, 0
unrouted, setup +707.4 and hold +37.3 ps at WC, setup +1161.6 and hold +9.1 ps at BC, status
ok. ``make xcheck UNIT=<unit>`` on the routed netlists: ard_dfi_seq 13 of 13 control outputs
known for 2,000 cycles after reset and 13 of 13 unknown without reset, ard_arb 19 of 19 and 12
of 19, ard_refresh 12 of 12 and 9 of 12: passed; ard_regs has no such bench. ard_cim was not
laid out again (its earlier attempt took over 55 minutes before detailed routing's second
iteration and 10.7 GB).

ard_refresh again after the mode-change mend (tree ``5346506``, a clone of that commit), ``make
pnr UNIT=ard_refresh ARD_UTIL=30 PNR_CORES=4``, 07:23 to 07:46 UTC, the only layout, other
builds of the host at 4 jobs: 6,113 cells after routing, 746 um^2 at 35 %, 957 hold buffers; 0
DRC, 0 unrouted, setup +655.8 and hold +30.5 ps at WC, setup +1142.8 and hold +8.8 ps at BC,
status ok. ``make xcheck UNIT=ard_refresh`` on that netlist: 12 of 12 control outputs known
for 2,000 cycles after reset, 9 of 12 unknown without reset: passed.

Status of the release layout (the rows of this section): laid out with status ``ok`` under the
present constraints, each from the tree named in its row, with the RTL of the present tree:
ard_safety, ard_rdq and ard_wrq (``35a69b1``, without the hold repair setting, which they did not
need), ard_errlog (``2b33204``), ard_scrub and ard_timing (``d39cf61``), ard_dfi_cmd
(``4eaf00e``), ard_dfi_seq, ard_regs and ard_arb (``ae5ee13``, ard_arb with its setup margin)
and ard_refresh (``5346506``): 11 of the 16 units. Not laid out under the present constraints:
ard_cim (its RTL changed since the attempt stopped in detailed routing, above; not run again),
ard_sched, and ard_wrpath (53,232 cells in the automotive-x8 top level of ``a797038``),
ard_rdret and ard_port, which are past 50,000 cells and are to be laid out as their sub-units
(no sub-unit split is defined yet).
``make pnr`` therefore does not pass yet: a release needs every unit of ``SYNTH_UNITS`` with
status ``ok`` under the present constraints.


Start from X (make xcheck)
==========================

The release list asks that the synthesized netlist of the smallest configuration, started from
X, leaves reset with every control output known. Command::

    make xcheck [UNIT=<module>] [XCHECK_NETLIST=<file>] [XCHECK_CYCLES=<n>]

Without ``UNIT``, ``make xcheck``:

* synthesizes the automotive-x8 top level from the working tree
  (``ARD_SNAPSHOT=. syn/run_unit.sh top automotive_x8``; the netlist
  ``build/synth/worktree/automotive_x8/top/results/asap7/ard_automotive_x8/base/1_2_yosys.v``
  is deleted first, so a failed synthesis cannot leave an old netlist behind; the timing verdict
  of that script is not part of this check). ``XCHECK_NETLIST=<file>`` checks a netlist that
  exists instead;
* compiles it with Icarus Verilog together with the platform's ASAP7 cell models, read where the
  flow installs them (``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the five RVT libraries;
  the flops and latches are the library's user-defined primitives, which start at X), and the
  bench ``dv/xcheck/tb_xcheck.sv``; a port width warning or an error in the compile log fails
  the target;
* runs the bench: all clocks at their stated frequencies, every input at its idle value (no
  valid, every ready and ALERT_n high, test enable low), every reset low for 80 controller cycles
  (200 ns, 20 APB cycles), then released at a falling edge of ``i_clk``; from 20 controller
  cycles (50 ns) after the release, at every falling edge of
  ``i_clk`` for ``XCHECK_CYCLES`` controller cycles (2,000 by default), each of the 31 control
  outputs must be 0 or 1: the AXI valid, ready and last outputs, PREADY, the DFI command strobes
  (ACT_n, RAS_n, CAS_n, WE_n, CS_n, CKE, ODT, RESET_n), the DFI data enables and chip selects,
  the DFI initialization, update and low-power handshake outputs, the DRAM clock disable, the
  quiesce acknowledge, the interrupt and the three fault outputs. A PHY stub answers the
  initialization start after 16 cycles and the controller update at once (an X request gets an
  X answer), so the initialization list runs in the window. Data outputs (DFI address, bank,
  bank group, CA parity, write data; AXI IDs, responses, read data and parity; PRDATA, PSLVERR)
  are meaningful only with their qualifiers: their unknown bits are counted and printed, not
  checked;
* runs the bench again with ``+XCHECK_NO_RESET`` (no reset ever applied): that run must report
  unknown control outputs, which shows that the check can fail. The target passes only if the
  first run ends ``TEST PASSED`` and the second ``TEST FAILED``.

With ``UNIT=<module>`` it checks the routed netlist of ``make pnr UNIT=<module>``
(``build/pnr/<module>/results/asap7/ard_automotive_x8_<module>/base/6_final.v``, clock tree and
buffers included) with the unit's bench ``dv/xcheck/tb_xcheck_<module>.sv``, the same two runs
and verdict; a unit without a bench fails. Each unit bench holds ``i_rst_n`` low for 16
cycles with every input at its idle value, releases it at a falling clock edge, then checks the
unit's control outputs at every falling clock edge for ``XCHECK_CYCLES`` cycles; the register
read data and the fields that are meaningful only with a valid (addresses, commands, write
data) are counted, not checked. A handshake stub answers an X request with an X, so a stub
cannot hide an unknown. The top-level bench and the unit benches share one reset sequence,
check loop and verdict, ``dv/xcheck/tb_xcheck_loop.svh`` (included after the bench's
parameters; each bench gives its resets, its entries' names, its samples and its stubs as
tasks), so every bench reports in the same lines: per control entry "known" or the number of
unknown bits and the time of its first X, per data entry the most unknown bits at one sample. Benches:

* ard_safety: every input 0; its twelve one-bit outputs (port tick, timeout and watchdog
  events, the three fault outputs, the fault interrupt, halt).
* ard_errlog: every input 0; 8 outputs: the two device-mark valid bits, the device-mark and
  degraded fault events, the four interrupt pulses (the marked device indices are counted).
* ard_scrub: every input 0 but rank 0 enabled and the read-queue and arbiter readies high; 7
  outputs: busy, the patrol read and maintenance write valids, the port hold, the scrub-done
  and ECC-initialization-done interrupts, the scrub UE fault.
* ard_dfi_seq: configuration and timing 0; a PHY stub raises ``init_complete`` 16 cycles after
  ``init_start`` and acknowledges a controller update one cycle after its request, and the
  maintenance and MPR read requests are acknowledged one cycle after their valids (with
  configuration 0 the list does not start within 2,000 cycles, see the results); 13 outputs: the DFI initialization and update
  handshakes, the maintenance and MPR read valids and urgency, the refresh hold, the MPR read
  window, RESET_n, CKE, halt, init done and its interrupt.
* ard_refresh: settings and timing 0, rank 0 enabled, queues empty, ports idle, DRAM ready 32
  cycles after the release; stubs acknowledge a maintenance request and a DFI low-power request
  one cycle after it and report the ports quiet one cycle after the gate; 11 outputs: port gate,
  maintenance valid and urgency, CKE, rank block, the two DFI low-power requests and the DRAM
  clock disable, the quiesce acknowledge, the two timeout faults (it also prints how many
  maintenance requests were acknowledged).
* ard_arb: every valid, done and retire input 0 (no port request, empty queues, no maintenance
  write), both queues able to allocate, and every data input (addresses, parity, slots, QoS,
  exclusive fields, write data, retire indices) at X, as the unreset storage behind them is at
  the top level (``+XCHECK_DATA_ZERO``: at 0); 19 outputs: the read and write request readies,
  the exclusive monitor's answer valids and its pass and fail events, the maintenance-write
  ready and drop, write done, the snoop valid, the read- and write-queue insert valids, the
  supersede and merge valids, the write-queue hold and forward-pending vectors, the
  write-buffer operation and forwarding valids and the forwarding event (the exclusive answer
  and the insert, operation and forwarding fields are counted).

Logs: ``build/xcheck[_<module>]/compile.log``, ``reset.log``, ``no_reset.log``. Icarus prints
"sorry: ifnone with an edge-sensitive path is not supported" for the cell models' timing
blocks (ignored: the check is zero-delay and functional).

Results
-------

2026-12-19, tree of this page: ``make xcheck UNIT=ard_safety`` on the routed ard_safety netlist
of the layout above: all 12 control outputs known for 2,000 cycles after reset (``TEST
PASSED``), ``o_reg_rdata`` without unknown bits; the run without reset reported 5 of 12
control outputs unknown (``o_fault_ce``, ``o_fault_ue``, ``o_fault_fatal``, ``o_halt``,
``o_port_tick``), so the target passed. Before 2026-12-20 the top level (``make xcheck``
without ``UNIT``) had not been run: two
syntheses of the automotive-x8 top level on the loaded host did not produce a netlist in time
(the first was ended in ABC with "wait: No child processes" while the host's memory was nearly
exhausted, the second, ``ARD_TIMEOUT=4800 syn/run_unit.sh top automotive_x8 41a1895``, was
stopped in ABC by its time limit of 4,800 s). The runs of 2026-12-20 on ``f3ea78b``,
``ca71ea3`` and ``5f905e8`` (below) fail; on ``c343cfa`` the top-level check passes.

2026-12-20, the top level: ``make xcheck XCHECK_NETLIST=<netlist>`` with the flat
automotive-x8 netlist of ``f3ea78b`` (section "Measured results", 455,022 cells; the target now
also reads the RAM macro models of ``rtl/common/macros``, as the netlist holds 6
``fakeregfile_64x64``). The target fails: after reset 30 of the 31 control outputs were known
for 2,000 cycles, but ``o_rlast`` of both ports was unknown from the first sample (250 ns)
("TEST FAILED: 1 of 31 control outputs unknown after reset"); the run without reset reported
31 of 31 unknown. ``o_rvalid`` was 0 throughout (no read is made), so the unknown RLAST is the
head entry of the empty R FIFO, whose storage (flops written in the controller domain, no
reset: a datapath register) is read through the multiplexer in the port domain. The bench
counts RLAST as a control output, the AXI protocol qualifies it with RVALID; which of the two
changes (the bench, or an RLAST held at 0 while the FIFO is empty) is not decided, so the
failure stands. The data outputs had at most 360 unknown bits at one sample; DFI
``init_start``, RESET_n and CKE were 0 at the end (the list does not start with configuration
0). Icarus compiled the netlist in about 2 minutes; the two runs took about 10 minutes.

Since then RLAST is held at 0 while the R FIFO offers no beat (``ard_port``). ``make xcheck`` on
tree ``ca71ea3`` (which adds that, the arbiter's per-channel interfaces and the DDR5 units,
which the top level does not instantiate; the target synthesized the top flat with
``ARD_TIMEOUT=6600``: 455,647 cells, +747.7 ps setup, +48.4 ps hold, 48 minutes) fails
otherwise: ``o_rlast`` is known, but 10 of the 31 control outputs become unknown 75 to 88 ns
after the resets are released (``o_dfi_cke`` and ``o_dfi_reset_n`` at 275 ns, the DFI command
bits and ``o_dfi_init_start`` at 275 to 282.5 ns, ``o_fault_ue`` and ``o_fault_fatal`` at 285 and
287.5 ns; ``o_dfi_init_start``, RESET_n and CKE are X at the end), where on ``f3ea78b`` they were
known. The RTL between the two trees differs in the arbiter (``ard_arb``, ``ard_arb_cam``, the
new ``ard_arb_opcred``), the top level's arbiter wiring and the RLAST gate; which register or
gate brings the unknown value, and whether it is a register without reset or the cell models'
pessimism, was not analysed (no second synthesis fitted the time). The top-level simulations
(Verilator, random initial values) pass on the same tree.

Cause, found on tree ``5f905e8`` (main after ``ca71ea3``; ``ARD_TIMEOUT=7200
syn/run_unit.sh top automotive_x8`` on an export of its ``rtl/``: 455,912 cells, 64,592
registers, +679.1 ps setup, +48.4 ps hold, about 60 minutes on the loaded host). On that
netlist the bench (``make xcheck``'s first run) fails as on ``ca71ea3``, with the same 10
outputs at the same times (``o_dfi_cke``, ``o_dfi_reset_n`` and ``o_dfi_init_start`` at 275 ns,
the command strobes at 282.5 ns, ``o_fault_ue`` at 285 ns, ``o_fault_fatal`` at 287.5 ns). It was
run with a VCD dump of the whole netlist from the release of the resets (200 ns) to
295 ns, and the first change from a known value to X of every net was listed (a scratch run:
the bench, the cell models and a dump module, nothing of it in the repository). The first
control net to become unknown is the DFI sequencer's initialization-list wait counter
(``u_dfi_seq.u_list.wait_r``, a register without reset in ``ard_dfi_seq_list``): after the
PHY stub's ``init_complete`` the list engine fetches step 0 at 246 ns and loads the counter
from the step's argument (0), but bit 0 stays X. Its next-state cone in the netlist at the fetch
is ``AO32(A1=0, A2=1, A3=1, B1=OR3(wait_r[0], 0, 0), B2=NAND2(wait_r[0], 1))``, that is
``wait_r[0] & ~wait_r[0]``, 0 in hardware but X in the cell models when the old value is X. The
step's wait then decrements an unknown LSB, the borrow spreads X into ``wait_r[1]`` (256 ns)
and up to bit 23 (268 ns), the step-end comparison becomes unknown, and with it the list's
state register (268.75 ns), its status, ``init_start``, RESET_n, CKE, the initialization
interrupt and, through the supervisor, the fault outputs. The arbiter is not involved: its own
bench (``make xcheck UNIT=ard_arb XCHECK_NETLIST=<netlist>`` on the synthesized automotive-x8
ard_arb of ``5f905e8``, 13,743 cells, 2,398 registers) passed, all 19 control outputs known for
2,000 cycles with the data inputs at X and with them at 0, and the run without reset found 12
of 19 unknown. Why the netlist of ``f3ea78b`` kept these outputs known was not examined (its
mapping of the same logic was not looked at; the list engine is the same in both trees).
The fix is in the RTL: the step's operation, wait flag, argument and wait counter are control
state (they decide the step end, the maintenance request and the next state) and are now
reset in ``ard_dfi_seq_list``; the mode-register number stays a datapath register.
``make xcheck`` on the fixed tree (``c343cfa``, an export of the commit, ``ARD_TIMEOUT=6600
make xcheck`` in the host's layout slot, started 09:49 UTC) passed: the flat netlist has
456,082 cells (the list's wait counter is now a flop with reset), synthesis about 54 minutes
(its timing report was stopped: the timing verdict is not part of the check); after reset all
31 control outputs were known for 2,000 cycles (``TEST PASSED``; data outputs at most 360
unknown bits at one sample; ``o_dfi_init_start``, RESET_n and CKE 0 at the end), and the run
without reset found 31 of 31 unknown, so the target ended "xcheck: passed" at 10:52 UTC.
Other registers without reset of the same kind (a counter loaded before use, e.g. the MPR
read engine's ``u_dfi_seq.u_mpr.wait_r``) were not examined; this window does not run them.

The error log has no routed netlist (section "Layout (make pnr)"); its bench was run on the
synthesized netlist of its layout run instead, ``make xcheck UNIT=ard_errlog
XCHECK_NETLIST=<netlist>`` with ``1_2_yosys.v`` of
``build/pnr/ard_errlog/results/asap7/ard_automotive_x8_ard_errlog/base``
(tree ``9020b6f``, the flow's synthesis step: no clock tree or placement buffers): all 8 control
outputs known for 2,000 cycles after reset (``TEST PASSED``), ``o_reg_rdata`` and the marked
device indices without unknown bits; the run without reset reported 3 of 8 control outputs
unknown (``o_dev_mark`` valid bit 0, ``o_fault_degraded``, ``o_irq_degraded``), so the target
passed. The step the release asks for, the routed netlist, is not done
for it. The scrub unit likewise, on the synthesized netlist of its layout run (``make xcheck
UNIT=ard_scrub XCHECK_NETLIST=<netlist>`` with ``1_2_yosys.v`` of
``build/pnr/ard_scrub/results/asap7/ard_automotive_x8_ard_scrub/base``,
tree ``9020b6f``): all 7 control outputs known for 2,000 cycles after reset (``TEST PASSED``);
of the data outputs the maintenance write's address, address parity, data, data parity and
poison flag stay unknown while ``o_mw_valid`` is low (no maintenance write is made in the idle
window, so they are never loaded), the read data and the patrol read address are known; the run without
reset reported 6 of 7 control outputs unknown (all but ``o_fault_scrub_ue``), so the target
passed. Its routed netlist is not checked.

ard_dfi_seq and ard_refresh, not laid out, on the netlists of the flow's synthesis step with the
layout's arguments (``make -C $FLOW_HOME <the arguments of make pnr UNIT=<unit>> synth``, tree
``9020b6f``; ard_dfi_seq 8,808 cells, ard_refresh 3,592 cells), each ``make xcheck UNIT=<unit>
XCHECK_NETLIST=<netlist>``: ard_dfi_seq all 13 control outputs known for 2,000 cycles after
reset, the run without reset 13 of 13 unknown; ard_refresh all 11 known, the run without reset 8
of 11 unknown (all but ``o_mnt_urgent`` and the two timeout faults); both targets passed. Their
windows are idle: with configuration and timing 0 the DFI sequencer does not reach
``init_start`` within 2,000 cycles (``init_start``, RESET_n, CKE and init done all 0 at the
end), and the refresh manager makes no maintenance request, so the benches' handshake stubs are
not exercised. ``o_mnt_cmd`` of ard_dfi_seq keeps up to 25 unknown bits while its valid is low
(not checked).

2026-12-20, the top level of ``a797038`` (the hierarchical netlist of section "Measured
results", ``make xcheck XCHECK_NETLIST=<netlist>``): not run to its end. The first attempt's
Icarus compile (``ivl``, 3.5 GB) was ended by the kernel's out-of-memory killer while the shared
host's memory was exhausted; the second was stopped at 4.1 GB in the compile, with 1.5 GB left
on the host, so that the gate-level build running beside it (5.5 GB) was not the next to be
ended. The top-level check therefore passes only on ``c343cfa`` (flat netlist, above); whether
it passes on the hierarchical netlist of ``a797038`` is not known.

2026-12-20, tree ``a797038`` with the benches on the shared loop: the unit benches on the units'
modules of the hierarchical top-level netlist (section "Measured results"; each unit's kept
module and the modules under it taken out of the netlist and named as the unit, by a scratch
script, then ``make xcheck UNIT=<unit> XCHECK_NETLIST=<that file>``): ard_arb all 19 control
outputs known for 2,000 cycles after reset, 12 of 19 unknown without reset (data inputs at X,
at most 372 unknown data bits at one sample); ard_errlog 8 known, 3 of 8 unknown without reset;
ard_safety 12 known, 5 of 12 unknown without reset; ard_scrub 7 known, 6 of 7 unknown without
reset (the maintenance write's fields unknown while ``o_mw_valid`` is low, as before);
ard_refresh 11 known, 8 of 11 unknown without reset. All five passed. ard_dfi_seq has no module
of its own in that netlist (its own logic is below the flow's keep size and is flattened into
``ard_ddrc``), so its bench was not run; its port widths were compared with the RTL's
(``read_slang`` of ``ard_dfi_seq`` at automotive-x8, ``write_json``) and match. Two benches had
port widths of older trees, which the target's compile-log check reported as a failure: the
refresh bench's settings port (210 bits, now 232) and the supervisor bench's fault sources
(26, now 28); both are corrected. ard_refresh also passed on its routed netlist (section
"Layout (make pnr)").

Gate-level test (make gls)
==========================

The release list asks that the smallest configuration's synthesized netlist passes a top-level
test. Command::

    make gls [GLS_NETLIST=<file>] [GLS_TESTS="smoke rd_fault"] [GLS_TIMEOUT=<s>] [GLS_JOBS=<n>]

It builds the top-level testbench (``dv/tb/tb_top.sv``, its agents, the DDR4 device model, the
scoreboard and the C++ reference model over DPI-C) around the synthesized automotive-x8 top
level instead of the RTL, with the platform's ASAP7 Verilog cell models (the five RVT
libraries, read where the flow installs them, as ``make xcheck`` does) and the RAM macro models
of ``rtl/common/macros``, in Verilator (``+define+ARD_GLS``: the testbench then leaves out its
only probes of internal nets, the queue inserts that the performance monitor uses for request
waits, so no wait is measured). The netlist defaults to the one that ``make xcheck``
synthesizes from the working tree; a missing netlist fails the target. It then runs each test of
``GLS_TESTS`` with seed 1 (default ``smoke``, directed traffic, and ``rd_fault``, the ECC test:
one pin, two pins of one device and a whole device in error on reads, corrected or answered as
an error, never OKAY with wrong data) within ``GLS_TIMEOUT`` seconds; a test passes as in
``dv/run_tests.py`` (a ``TEST PASSED`` line, no ``TEST FAILED`` or ``%Error`` line, exit status
0), and the target fails unless all pass. Logs in ``build/gls/`` (``build.log``,
``<test>.log``). The build is as large as a top-level test build or larger: run it in a sim
slot of a shared host.

Which simulator. Icarus Verilog 13, which runs the start-from-X benches, cannot compile this
testbench: with the RTL's packages and the testbench files (``SYNTHESIS`` defined, so that the
RTL's concurrent assertions, which it does not support either, are left out) its parser stops
at the first DPI-C import of the reference model (``dv/model/ard_model_pkg.sv``: "syntax
error", "I give up"); the scoreboard needs that model. Verilator 5.052 reads the ASAP7 models:
it simulates their user-defined primitive tables (the flops, and the latch of the clock-gate
cell) and connects the delayed signals of their timing checks to the undelayed ones, the rest
of the specify blocks being ignored, so the run is zero-delay and functional. This was checked
first on a scratch netlist of one ``AND2x2``, one ``DFFHQNx1`` and one ``ICGx1`` with the five
model files: the flop took its inverted input at each rising edge and the clock gate passed
exactly the four edges of its enable window. The flow's own replacement flop models
(``dff.v``, written for Verilator) are not used.

2026-12-20: ``make gls GLS_NETLIST=<netlist> GLS_JOBS=2`` with the flat automotive-x8 netlist
of ``5f905e8`` (section "Start from X"; 455,912 cells; the tree before the DFI sequencer fix,
whose extra resets do not change a run from random initial values) was started at 09:49 UTC
in a sim slot; its Verilator build (one process, 4.7 GB resident, still verilating after 60
minutes) had not finished when this page was written, so no gate-level test result exists.

Why the build took so long, measured on tree ``a797038`` (2026-12-20):

* Scratch netlists (nothing of them in the repository): 1 and 8 copies of the synthesized
  ard_refresh netlist of the layout of ``45af7dc`` (4,895 cells each) flattened into one module
  by Yosys, with the five ASAP7 model files and a clock-and-reset bench, built with the
  target's Verilator options and 2 jobs in a sim slot. Verilator writes about 1 kB of C++ per
  cell (5.1 MB for 1 copy, 40 MB for 8): each flop is two user-defined primitives, each net has
  its own random start value and each flop's timing-check notifier its own trigger. 1 copy:
  Verilator's own step 4.3 s, C++ compile 46 s; 8 copies (39,160 cells): 50 s and 334 s at
  -O1, 58 s and 100 s at -O0, where the 20,000-cycle run took 28.5 s instead of 10.1 s. With
  ``-fno-inline`` Verilator's own step of 8 copies took 112 s and wrote as much C++ (41 MB).
* The top level: the build of the hierarchical netlist of ``a797038`` (480,290 cells) as the
  target stood (``make gls GLS_NETLIST=<netlist>``, slot started 15:42 UTC, module inlining on)
  reached 4.9 GB in Verilator's own step within 3 minutes and then stayed in one loop: sampled
  with gdb, the main thread walked a linked list of 1,400 to 28,000 nodes per sample, a new
  list at every sample, in the code of the inlining decision (the string ``inlinedSize <
  inlineMult`` beside it; the multiplier in the compare is 2,000, ``--inline-mult``'s default,
  the other factor 12, a cell model's size). The decision for each cell instance counts the
  instances of its cell type, which for this netlist's 77 cell types is about 19.5 G list steps
  (the sum of the squares of their counts; 66,246 flops of one type). The build of ``5f905e8``
  that ran over 60 minutes sat at the same 4.7 to 4.9 GB. This build was stopped after 9
  minutes.

So the target now builds with ``-fno-inline`` (the cells stay modules; Verilator's later steps
are linear in the cells) and ``GLS_OPT=-O0`` (the tests are short: ``smoke`` and ``rd_fault``
run 10 us and 16 us of simulated time at the RTL, 4,000 and 6,400 controller cycles; ``python
dv/run_tests.py --build build/rtl --jobs 2 --build-jobs 2 --tier full --only
top.automotive_x8.smoke`` and ``--only top.automotive_x8.rd_fault`` on ``a797038``, both
passed).

``make gls GLS_NETLIST=<netlist>`` with these settings and the same netlist (480,290 cells, tree
``a797038``) was started at 15:52 UTC in a sim slot (``GLS_JOBS=2``, the host at a load of
about 12): Verilator's own step passed the inlining stage (sampled with gdb: a tree walk, its
state changing between samples) and grew from 4.9 to 5.9 GB in 26 minutes without writing C++.
At 16:18 UTC the host's available memory stayed below 300 MB (other builds' compilers held 1.5
to 2.6 GB each), and the build was stopped by a watch of this run, so that the kernel's
out-of-memory killer would not end the running layout or other work; the target then reported
"gls: build failed". So the gate-level test still has no result, and ``make gls`` is not
demonstrated for the release. The build needs a host with more than 6 GB free for Verilator's
own step (more than the 4.9 GB of the inlined build) and about an hour; the command, in a sim
slot of a quiet host::

    make gls GLS_NETLIST=<the netlist of make xcheck or syn/run_unit.sh top automotive_x8>

Earlier: not run. The target was checked only for its failure without a netlist (``make gls``
in a clone without a synthesized top level: "gls: no netlist ...", exit status 2). With the
netlist of ``f3ea78b`` above (455,022 cells) it waited for a sim slot of the shared host from
05:40 UTC and was withdrawn unstarted at 05:51 UTC: the four slots stayed busy, and a build of
the testbench around that netlist (the RTL build of the same testbench took 23 minutes on the
loaded host) could not have finished in the time left. So the release's netlist test is not
demonstrated, and whether the testbench builds and passes around the netlist is not known.

Not yet done
============

* ``make synth`` runs ``syn/run_unit.sh <unit> server_rdimm`` on the working tree for every
  unit in ``SYNTH_UNITS`` (the units sum to more than 700,000 cells with four ports, too many
  for one run) and fails if any run does not complete within ``SYNTH_TIMEOUT`` or has a
  negative setup or hold slack. Its whole run on ``099f9a2`` had not ended when this page was
  written (section "make synth": the units without a figure there).
* The command path from the scheduler's output register through ``ard_cim`` into the output
  register of ``ard_dfi_cmd`` at server-rdimm: each unit alone is timed with 500 ps reserved on
  either side (ard_cim 311.3 ps, ``9020b6f``; ard_dfi_cmd 1200.2 ps, ``a2613db``). The rebuilt
  scheduler reads the command's row and column address by entry index after its output
  register (``ard_sched_out``), on this path; ``rtl/sched/ard_cmd_path_syn.sv`` joins
  ``ard_sched_out``, ``ard_cim`` and ``ard_dfi_cmd`` as in ``ard_ddrc`` for one run
  (``syn/run_unit.sh ard_cmd_path_syn server_rdimm``). Run on ``43a1f58``
  (``ARD_TIMEOUT=5400 syn/run_unit.sh ard_cmd_path_syn server_rdimm 43a1f58``, synthesis step
  41 minutes, 1,899 CPU s): 101,118 cells, 13,232 registers, worst setup slack +349.6 ps, hold
  +97.4 ps, status ok. Worst paths: register to register +817.0 ps (33 levels,
  ``u_out.o_row_cmd[30]`` -> ``u_cim.u_state.g_rank[2].u_pden_wr.o_busy[0]``: the scheduler's
  output register, the address read, the monitor's checks), input to register +425.7 ps,
  register to output +717.3 ps, input to output +349.6 ps (25 levels, ``i_seq_mpr_rd_valid`` ->
  ``o_irq_cim``). The joined path therefore meets 2500 ps without the 500 ps reserved on either
  side; the wrapper's ports still carry the SDC's 20 % input and output delays.
* ard_rdq and ard_wrq with the bank decode at insertion (one-hot bank, same-bank relation,
  bank-open tag, wait-counter pause): synthesized only inside ``make synth`` of ``099f9a2``
  (section "make synth"); the tables of ``a2613db`` above are before that change.
* The synthesis figures above have no wire delay and ideal clocks. Of the automotive-x8 units
  only ard_timing, ard_safety, ard_dfi_cmd, ard_scrub and ard_refresh are placed and routed
  (section "Layout (make pnr)").
* Before the rebuild: ard_sched at server-rdimm, flat, did not finish (tree ``a2613db``,
  stopped after 20 minutes); ``019de52``, ``ARD_MAKE_ARGS=SYNTH_HIERARCHICAL=1
  syn/run_unit.sh ard_sched server_rdimm 019de52``: 257,929 cells, worst setup slack -103.1 ps
  (total -6,540.7 ps; input to register, 51 levels, ``i_rq_addr[889]`` ->
  ``o_row_open_row[12]``), register to register -94.2 ps (58 levels, ``o_row_cmd[26]`` ->
  ``o_row_open_row[12]``: the distance-1 answers, the entry lookup, the pick, the row
  winner's row address and the row/column selection into the broadcast register), hold
  95.8 ps.
* automotive-x8 units other than ard_sched were not synthesized one by one (only inside the
  top level).

DFI sequencer with the MPR read, server-rdimm, ``syn/run_unit.sh ard_dfi_seq server_rdimm
1e7ffec``: 9,212 cells, 901 registers, worst setup slack +1084.7 ps (input to output,
``i_ureg_addr[3]`` -> ``o_reg_rdata[23]``, 9 levels), register to register +1668.1 ps, worst
hold slack 98.3 ps. The split sequencer (``ard_dfi_seq_regs``, ``_list``, ``_mnt`` under
``ard_dfi_seq``), ``syn/run_unit.sh ard_dfi_seq server_rdimm 896cbd0``: 9,343 cells, 901
registers, worst setup slack +1028.2 ps (input to output, ``i_ureg_addr[3]`` ->
``o_reg_rdata[7]``, 10 levels), register to register +1623.9 ps (``u_regs.o_ctrlupd_intv[4]``
-> ``u_upd.intv_cnt_r[24]``), worst hold slack 102.8 ps. Safety supervisor, ``syn/run_unit.sh
ard_safety server_rdimm 1e7ffec``:
4,601 cells, 746 registers, worst setup slack +1133.8 ps (input to output, ``i_ureg_addr[11]``
-> ``o_reg_rdata[2]``), register to register +1799.4 ps, worst hold slack 96.2 ps. With the
loss of ``dfi_init_complete`` as ``tmo_init``, ``ARD_TIMEOUT=3600 syn/run_unit.sh ard_safety
server_rdimm 58f1ce0``: 4,616 cells, 748 registers, worst setup slack +1119.0 ps (input to
output, ``i_ureg_addr[11]`` -> ``o_reg_rdata[11]``, 10 levels), input to register +1479.2 ps,
register to register +1819.3 ps, worst hold slack 97.0 ps.

Refresh and power manager with the per-rank interval counters and the rank block,
``ARD_TIMEOUT=3000 syn/run_unit.sh ard_refresh server_rdimm 1e7ffec`` (a first run with the
default 1200 s limit was stopped while the host had a load of about 17): 8,224 cells, 735
registers, worst setup slack +1102.3 ps (input to output, ``i_ureg_addr[4]`` ->
``o_reg_rdata[25]``), input to register +1153.5 ps, register to register +1600.2 ps, worst
hold slack 96.0 ps.
With the tXSDLL counter, the extra REFs after a self-refresh exit in 2x / 4x, the run-time
mode change and the acknowledge-drop timeout, ``ARD_TIMEOUT=3600 syn/run_unit.sh ard_refresh
server_rdimm 58f1ce0``: 10,261 cells, 861 registers, worst setup slack +1089.0 ps (input to
register, ``i_cfg[162]`` -> ``zq_cnt_r[22]``, 15 levels), input to output +1100.7 ps, register to
register +1648.3 ps, worst hold slack 96.0 ps.
With the limits of the 2x / 4x modes and the mode-change conversion (the counters' apply path),
``ARD_TIMEOUT=2400 syn/run_unit.sh ard_refresh server_rdimm 1d9245d``: 13,755 cells, 944
registers, worst setup slack +607.7 ps (input to register, 28 levels, ``i_cfg[161]`` ->
``zq_cnt_r[22]``), register to register +877.6 ps (31 levels, ``period_r[4]`` ->
``tick_cnt_r[44]``, the apply path), register to output +1019.8 ps, input to output +731.7 ps,
worst hold slack 75.0 ps (status ok).

Summary moved from the README
=============================

The synthesis, layout and release-check summary that the README held until it was shortened, as it
stood there (each figure names its command and tree).

Timing, unit synthesis on ASAP7 at the slow corner and 2500 ps before placement (``syn/run_unit.sh
<unit> server_rdimm [commit]``; figures, commits and paths in ``doc/units/synthesis.rst``): positive
setup and hold slack for ``ard_port`` (144,075 cells, +916.4 ps, the reorder buffer in macros,
``58f1ce0``), ``ard_rdret`` with the decoder (137,137 cells, +629.3 ps), ``ard_wrpath`` (69,319
cells, +975.3 ps), ``ard_ecc_dec`` (+1117 ps), ``ard_dfi_seq`` split, with the MPR read (9,343
cells, +1028.2 ps), ``ard_safety`` (4,616 cells, +1119.0 ps, ``58f1ce0``), ``ard_refresh`` with
tXSDLL, the 2x / 4x self-refresh rules, the mode change and the 2x / 4x limits (13,755 cells, +607.7
ps setup, +75.0 ps hold, ``1d9245d``), ``ard_scrub``, ``ard_errlog``, ``ard_arb`` and the units
measured before. ``ard_sched``, rebuilt, flat (``ARD_TIMEOUT=7200 syn/run_unit.sh ard_sched
server_rdimm 11afe76``, the same scheduler files as ``e6aa073``): 123,009 cells, worst setup slack
+159.2 ps, hold +93.7 ps, so its target (no negative slack, at most 130,000 cells) is met; before
the rebuild -103.1 ps and 257,929 cells (hierarchical, ``019de52``). The joined command path
(``ard_cmd_path_syn``: the scheduler's output register with its address read, ``ard_cim``,
``ard_dfi_cmd``; ``ARD_TIMEOUT=5400 syn/run_unit.sh ard_cmd_path_syn server_rdimm 43a1f58``):
101,118 cells, worst setup slack +349.6 ps, hold +97.4 ps. The command monitor ``ard_cim``: 83,562
cells, worst setup slack +311.3 ps, hold +96.9 ps with the self-refresh and 2x / 4x refresh rules
and the WR-to-RDA counters (tree ``9020b6f``, flat, ``ARD_TIMEOUT=9000 syn/run_unit.sh ard_cim
server_rdimm 9020b6f``, 36 minutes; the block decision into the violation interrupt is its worst
path; ``doc/units/synthesis.rst``). ``make synth`` (every unit of the top level, server-rdimm,
``SYNTH_JOBS=2 SYNTH_TIMEOUT=7200``) was run whole on tree ``9c973c3``: all 16 units finished with
status ok, no negative setup or hold slack at 2500 ps before placement: ard_regs 15,532 cells
(+1706.1 ps setup, +96.6 ps hold), ard_port 132,711 (+482.6, +76.1), ard_arb 37,738 (+516.9,
+103.2), ard_rdq 99,591 (+817.6, +102.1), ard_wrq 120,646 (+940.9, +94.5), ard_refresh 13,755
(+607.7, +75.0), ard_sched 123,009 (+159.2, +93.7), ard_timing 53,954 (+789.0, +100.6), ard_cim
85,000 (+324.9, +97.6), ard_dfi_cmd 4,787 (+1136.7, +101.0), ard_wrpath 69,319 (+975.3, +48.9),
ard_rdret 134,305 (+691.3, +48.4), ard_errlog 13,092 (+1058.9, +102.7), ard_scrub 21,088 (+1144.8,
+98.9), ard_dfi_seq 9,294 (+1036.6, +101.9), ard_safety 5,721 (+1064.4, +97.0)
(``doc/units/synthesis.rst``, "make synth"; its area table by unit beside it). Later trees (the
two-channel top level and the DDR5 channel) have not been synthesized whole. The automotive-x8 top
level synthesized flat (``ARD_TIMEOUT=6600 syn/run_unit.sh top automotive_x8 f3ea78b``, 67 minutes):
455,022 cells, +676.1 ps setup, +48.4 ps hold before placement.

Layout (``make pnr UNIT=<unit>``, automotive-x8, unit by unit from ``syn/config.mk`` and
``syn/ard.sdc``; table and paths in ``doc/units/synthesis.rst``, "Layout (make pnr)"): four of the
16 units are laid out. ``ard_scrub`` (tree ``099f9a2``, default 40 %): every net routed, 0 DRC
violations, worst setup slack +845.3 ps at WC and +1227.0 ps at BC, worst hold slack +87.8 ps at WC
and +43.3 ps at BC, 13,485 cells, 1,979 um^2 at 43 %, 88 minutes; ``make xcheck UNIT=ard_scrub`` on
its routed netlist passed (7 control outputs known after reset, 6 unknown without it).
``ard_dfi_cmd`` (tree ``41a1895``, default 40 %): every net routed, 0 DRC violations, worst setup
slack +1177.5 ps at WC and +1634.8 ps at BC, worst hold slack +90.8 ps at WC and +44.8 ps at BC,
2,216 cells, 314 um^2 at 43 %. ``ard_safety`` (tree ``0ff0115``, default 40 % utilization): every
net routed, 0 DRC violations, worst setup slack +873.6 ps at WC and +1223.0 ps at BC, worst hold
slack +98.0 ps at WC and +49.0 ps at BC, 4,060 cells, 597 um^2 at 42 %. ``ard_timing`` (tree
``82798be``, ``ARD_UTIL=30``): routed, 0 DRC violations, +571.1 ps setup at WC, +51.3 ps hold at BC
(its setup at BC and hold at WC were not recorded), 31 %. ``ard_errlog`` (tree ``9020b6f``, default
40 %, 5,562 cells after synthesis): two attempts, both stopped in detailed routing when the shared
host's available memory fell below 3 GB; best figure 1,309 violations left in the router's second
iteration, no routed slack. ``ard_scrub`` (13,096 cells after synthesis, default 40 %): stopped in
the detailed router's first iteration when the time for layouts ended, no routed figure. On tree
``099f9a2`` (one layout at a time on the shared host, a layout stopped when the host's available
memory stayed below 3 GB): ``ard_refresh`` (``ARD_UTIL=30``) was ended by the kernel's out-of-memory
killer in detailed routing (418 violations at 80 % of the first optimization iteration),
``ard_errlog`` was stopped in placement, ``ard_dfi_seq`` twice (the second time in the detailed
router's first pass, 1,200 violations at 80 %), and ``ard_scrub`` was started after them; none has a
routed figure (``doc/units/synthesis.rst``, "Layout (make pnr)"). Not laid out: ard_dfi_seq,
ard_refresh, ard_regs, ard_rdq, ard_wrq, ard_arb, ard_sched, ard_cim, ard_wrpath, ard_rdret,
ard_port, so ``make pnr`` does not pass for the release yet. The netlist top-level test of the
release list (``make gls``: the top-level testbench in Verilator around the synthesized
automotive-x8 netlist with the ASAP7 cell models; Icarus cannot compile the testbench, whose
reference model is called over DPI-C) has no result: its Verilator build of the 455,912-cell netlist
of ``5f905e8`` ran over 60 minutes in a sim slot and did not finish. ``make xcheck`` (the Icarus
start-from-X check of the top level) passes on tree ``c343cfa`` (456,082 cells, ``ARD_TIMEOUT=6600
make xcheck``): all 31 control outputs known for 2,000 cycles after reset, 31 of 31 unknown in the
run without reset. The failure of the trees before it (10 of 31 outputs unknown from 75 ns after
reset on ``ca71ea3`` and ``5f905e8``) was the DFI sequencer's initialization list: its step
operation, wait flag, argument and wait counter had no reset, and the wait counter's load logic
combined its unknown old value with its inverse; they are now reset (``doc/units/synthesis.rst``,
"Start from X"). A start-from-X bench of the arbiter (``make xcheck UNIT=ard_arb`` on its
synthesized netlist) passes. Its unit step ``make xcheck UNIT=ard_safety`` passed on the routed
``ard_safety`` netlist (all 12 control outputs known for 2,000 cycles after reset, and the run
without reset found 5 unknown); the benches of ``ard_errlog``, ``ard_scrub``, ``ard_dfi_seq`` and
``ard_refresh`` passed on the units' synthesized netlists (``XCHECK_NETLIST=``, not routed).

* Release sign-off: ``make pnr`` has laid out 4 of the 16 automotive-x8 units (``ard_timing``,
  ``ard_safety``, ``ard_dfi_cmd``, ``ard_scrub``); the other 12 have no routed figure, so routing,
  DRC and post-route slack of the configuration are not demonstrated. ``ard_errlog`` was ended by
  the kernel's out-of-memory killer in detailed routing again on tree ``9c973c3`` (245 violations
  after the router's first optimization iteration) while the shared host ran eight other builds;
  ``ard_dfi_seq`` (tree ``5f905e8``) reached detailed routing with 0 violations at 10 % and was
  stopped for the top-level synthesis, then started again (no result in this tree). On the shared
  host a unit of about 4,000 cells took 99 minutes, 80 of them in detailed routing. The
  synthesized-netlist top-level test (``make gls``) has no result (its build did not finish in over
  60 minutes). ``make xcheck`` of the top level passes on ``c343cfa`` ("Measured results"); other
  counters without reset that are loaded before use (for example the MPR read engine's wait counter)
  were not examined, and the check covers an idle window only.
