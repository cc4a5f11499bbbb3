=====================================
Channel module (rtl/top/ard_channel)
=====================================

Function
========

``ard_channel`` is the back end of one DRAM channel: everything between the arbiter's queue
inserts and the channel's DFI, and the read data on its way back to the reorder buffers. The
top level ``ard_ddrc`` instantiates it once per channel of the configuration
(``cfg_t.NUM_CH``, set to 1 by ``make_cfg``: both DDR4 configurations have one channel) in the
generate block ``g_ch``; the instance of channel *c* is ``u_ddrc.g_ch[c].u_channel``. At
server-ddr5 (architecture page, "Next release: DDR5 with two subchannels and same-bank
refresh") each subchannel is one channel module.

The module is structural. It holds no register; its only logic is what the top level held
between these units before: the maintenance request vector and its enables, the selection of
the DFI sequencer's MPR read into the column slot in front of the monitor, the RMW-read and
patrol-read selection in front of the read queue, the write-data mask of a WR that the monitor
blocked, CKE and tRFC selection, and the collection of its events and fault sources. It adds no
cycle to any path: each unit's latency and handshakes are those of its own page.

=====================  ======================================================================
instance               unit (its page)
=====================  ======================================================================
``u_rdq``, ``u_wrq``   read and write queues (``doc/units/queues.rst``)
``u_sched``            scheduler (``doc/units/sched.rst``)
``u_timing``           timing engine (``doc/units/timing.rst``)
``u_refresh``          refresh and power manager, quiesce (``doc/units/refresh.rst``)
``u_cim``              command integrity monitor, CA parity, alert recovery
                       (``doc/units/cim.rst``)
``u_dfi_cmd``          DFI command stage (``doc/units/dfi_cmd.rst``)
``u_wrpath``           write path: write buffer, RMW merge, encoder, CRC, DFI packing
                       (``doc/units/wrpath.rst``)
``u_rdret``            read return path with the codec (``doc/units/rdret.rst``,
                       ``doc/units/ecc.rst``)
``u_scrub``            patrol and demand scrub, ECC initialization (``doc/units/scrub.rst``)
=====================  ======================================================================

Shared by all channels, at the top level: the port front-ends and the secure-region registers
(``u_port``, ``u_port_regs``), the arbiter with its CAM and exclusive monitor (``u_arb``), the
registers (``u_regs``), the error log with the device marks (``u_errlog``), the DFI sequencer
(``u_dfi_seq``) and the safety supervisor (``u_safety``), and the reset synchronizers.

Reset
=====

``i_rst_n`` is the back-end reset of the top level: the synchronized controller reset, or the
supervisor's soft reset of the fail-safe re-initialization (``doc/units/safety.rst``,
"Fail-safe"). Every unit of the channel is in that reset; the ports, the registers, the error
log and the supervisor are not (the arbiter and the DFI sequencer are, as before).

Interfaces
==========

The port list is grouped by the unit on the other side. Inside the module each port is
connected to a net under the name that the units' connections used at the top level, so that
the instantiations of the units are those of the former top level, line for line.

=====================================  =======================================================
group                                  ports (direction seen from the channel)
=====================================  =======================================================
registers                              in: ``i_cfg`` (all settings), the unit register bus
                                       (``i_reg_wr_*``, ``i_ureg_addr``); out:
                                       ``o_reg_rdata`` (monitor, refresh manager and scrub
                                       unit registers, zero outside their addresses),
                                       ``o_event`` (the channel's counter events: beats, ACT,
                                       PRE, RD, WR, row hits, codec and write-buffer errors;
                                       ``fwd`` and ``port_par_err`` are zero), four interrupt
                                       pulses (``o_irq_alert``, ``o_irq_cim``,
                                       ``o_irq_scrub_done``, ``o_irq_ecc_init_done``)
arbiter to read queue                  out: CAM view (``o_rq_valid``, ``o_rq_addr``), free
                                       entry (``o_rq_alloc_ok``, ``o_rq_alloc_idx``), the
                                       scheduler's admission hold ``o_admit_hold``, retire;
                                       in: insert (``i_rq_ins_*``)
arbiter to write queue                 out: CAM view (valid, address, issued, youngest,
                                       whole), free entry, retire; in: insert with its
                                       hazard masks, supersede, merge, hold, forwarding
                                       pending (``i_wq_*``)
arbiter to write buffer                in: line writes and merges (``i_wb_op_*``), forwarding
                                       copies (``i_fwd_*``); out: their done pulses
scrub unit to arbiter                  out: maintenance writes (``o_mw_*``, valid/ready with
                                       ``i_mw_drop``), the ECC initialization's port hold;
                                       in: ``i_wr_done``, ``i_port_wr_grant``, the write
                                       snoop (``i_wr_snoop_*``)
channel to ports                       out: reorder-buffer writes (``o_rob_wr_*``), the
                                       quiesce gate ``o_port_gate``; in: ``i_port_busy``,
                                       ``i_port_quiet``
error log                              out: ``o_dec_report`` (one report per decoded line);
                                       in: ``i_dev_mark``
fault reports                          out: ``o_fault_src``, a ``fault_src_t`` with the
                                       channel's sources set (codec, write buffer, encoder
                                       parity, read valid, scrub UE, monitor and recovery,
                                       low-power and quiesce timeouts) and the others zero
supervisor                             in: ``i_halt_fault``, ``i_fs_stop``,
                                       ``i_fault_fatal``; out: the scheduler's commands
                                       (``o_row_cmd``, ``o_col_cmd``) and ``o_queued`` (a
                                       queue entry is pending)
DFI sequencer                          in: its halt, refresh hold, init done, RESET_n and CKE
                                       levels, its maintenance request (``i_seq_mnt_*``) and
                                       MPR read (``i_seq_mpr_rd_*``, ``i_seq_mpr_rd_window``);
                                       out: their acknowledges
DFI of the channel                     command bus per phase, ALERT_n, write data with enables
                                       and CS, read data enables and CS, read data and valid,
                                       low-power handshake, DRAM clock disable
quiesce                                ``i_quiesce_req``, ``o_quiesce_ack`` (refresh manager)
=====================================  =======================================================

One channel per shared unit: what becomes an array
==================================================

At the top level every net between the shared units and the channels has a channel dimension
``[NUM_CH-1:0]`` (for example ``rq_ins_valid[c]``, ``rob_wr_valid[c][p]``, ``row_cmd[c]``,
``ch_dfi_address[c]``), and the channel of index *c* connects to element *c*. What the shared
units do with the elements:

* Built, for any number of channels: the fault sources are the OR of the channels' and the
  shared units' sources; the unit register read data is the OR of the channels' and the shared
  units' (each returns zero outside its own addresses); the interrupt pulses of the channels'
  units are ORed; the forward-progress watchdog's "queued" is the OR of the channels' and the
  ports' states; the ports stop while any channel's quiesce gate is up, and the quiesce is
  acknowledged when every channel has acknowledged it. The settings, the unit register bus, the
  supervisor's halt, fail-safe stop and fatal state, the DFI sequencer's levels and requests and
  the device marks go to every channel.
* One interface per channel in the arbiter (``doc/units/arb.rst``, "Channels (server-ddr5)"):
  its queue, write-buffer, forwarding and maintenance-write interfaces, the port hold, the
  write completions and the write snoop take the whole arrays; each line goes to the channel of
  its channel-select bit (bit 31 of the controller line address, ``CH_SEL_BIT``).
* Scrub write counting: the scrub unit of channel *c* takes ``port_wr_grant[c]``, the port
  writes granted in that cycle whose line has channel-select bit *c*, so that it counts the
  writes in flight to its own channel's queues (one channel: every port write, as before).
* Reorder-buffer writes: every channel fills the ports' reorder buffers in parallel, one line
  per channel per cycle, each channel into its own RAM bank of the port's reorder buffer
  (``doc/units/port.rst``, "Reorder buffer: one fill per channel per cycle").
* DFI: one channel interface per channel at the ports of ``ard_ddrc`` (outermost index
  ``[c]``); the DDR5 wrapper has one per subchannel and the DDR4 wrappers connect element 0
  (``doc/integration.rst``). RESET_n is one for the DRAM: every channel drives the DFI
  sequencer's level and channel 0's is the output (asserted equal).
* Temporary, until the shared units below take one interface per channel: the counter events
  of the channels are ORed into one (at two channels a beat count is then that of one channel
  when both transfer in one cycle).
* Taken from channel 0 only (one channel's interface): the error log's reports (decoder report,
  write-buffer, encoder, read-valid, alert and monitor pulses); the DFI sequencer's
  acknowledges, its MPR read data and its update handshakes (at two channels channel 1 gets no
  controller update request and no PHY update acknowledge); the scheduler commands that the
  sequencer and the supervisor watch.

For server-ddr5 (two subchannels) these become one interface per channel in the shared units;
the top level, the ports and the arbiter are built for two channels, the rest is not:

* Error log: one report input per channel, the channel index in each record.
* DFI sequencer: one maintenance request and acknowledge, MPR read, update handshake and
  command watch per channel; one initialization handshake for the whole block.
* Supervisor: the refresh-overdue and forward-progress watchdogs over every channel's
  commands.
* Registers: counter events per channel (the beat counts add), and an address window per
  channel for the unit registers of the monitor, the refresh manager and the scrub unit, which
  today sit at one address each.
* Channel module at DDR5: the DDR5 command stage and its CA word (until then the top level
  sends the CA word of a deselected phase), timing engine and data path.

Elaboration checks
==================

``cfg_ok`` (``rtl/pkg/ard_pkg.sv``) accepts 1 to ``MAX_CH`` (2) channels; ``make_cfg`` sets 1
and ``ddr5_shared_cfg`` 2 (``CFG_SERVER_DDR5_CTRL``). ``ard_channel`` checks ``cfg_ok`` and that
``CH_IDX`` is below ``NUM_CH``; ``ard_ddrc`` checks ``cfg_ok`` and that ``NUM_CH`` is 1 at DDR4
and 2 at DDR5; each wrapper checks that its ``CFG`` is its configuration's.

Assertions
==========

The units carry their own assertions. The channel module adds one on the joint of two units: a
maintenance acknowledge of the scheduler comes with its command in the scheduler's row slot.

Verification
============

The channel module has no bench of its own: every top-level test of both DDR4 configurations
runs through it (``doc/testplan.rst``). The testbench's queue-insert probes for the request
waits read the arbiter's insert nets at ``u_ddrc`` (``rq_ins_valid[0]``, ``wq_ins_valid[0]``)
and the read queue's maintenance insert at ``u_ddrc.g_ch[0].u_channel.u_rdq``.

Runs with the channel module in place (tree ``9c24705``, ``python3 dv/run_tests.py --jobs 2
--only top.automotive_x8`` and ``--only top.server_rdimm``): automotive-x8, 81 of 83 passed,
the two failures those of the known-issues list, and every log is the same, line for line
apart from the simulator's run-time lines, as that of the tree before the channel module
(``9020b6f``, run the same way); server-rdimm, 86 of 88 passed, the two failures those of the
known-issues list, and the logs of the five ``perf_*`` runs are the same as those of
``9020b6f`` (the other server-rdimm runs were not compared with ``9020b6f``). No test drives
more than one channel.

Synthesis
=========

The units stay the synthesis granularity (``make synth``, ``SYNTH_UNITS`` in the Makefile):
``ard_channel`` is wiring only and too large to synthesize flat at server-rdimm.
