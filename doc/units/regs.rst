==============
Register block
==============

``ard_regs`` (``rtl/regs``) is the APB4 completer of the block and its register file. The
register map and the access rules are in ``doc/registers.rst``; this page describes the
implementation.

Structure
=========

=====================  ===========  ===========================================================
module                 domain       function
=====================  ===========  ===========================================================
``ard_apb_slave``      APB          APB4 protocol: access phase to request, PREADY on response
``ard_bundle_cdc`` x2  APB <-> clk  request crossing (50 bits), response crossing (33 bits)
``ard_regfile``        controller   decode, access rules, configuration struct, control,
                                    interrupt status and enable, read data, write stream
``ard_perf_counters``  controller   event input register, nine counters, snapshot
=====================  ===========  ===========================================================

Interfaces
==========

* APB4 (``i_pclk`` domain): PADDR[11:0], PSEL, PENABLE, PWRITE, PWDATA, PSTRB, PPROT, PRDATA,
  PREADY, PSLVERR.
* ``o_cfg`` (``ard_csr_pkg::csr_cfg_t``, registered, ``i_clk`` domain) to every unit; reset
  value ``csr_cfg_default(CFG)``.
* ``o_reg_wr_valid / _addr / _data / _strb``: one registered single-cycle pulse per accepted
  write (any register, no PSLVERR), in the same cycle as the configuration update becomes
  visible on ``o_cfg``. It feeds the command monitor's own parity-protected timing copy.
* ``i_event`` (``csr_event_t``): per-cycle events; ``o_irq`` registered.

Pipeline
========

APB domain:

1. Access phase (PSEL & PENABLE) with the slave idle: the bundle {address, write, data,
   strobes (0 on reads), PPROT[0]} is captured by the request crossing; the slave waits.
2. The response pulse from the response crossing captures {read data, error}; PREADY is high
   for the next cycle (registered state), with PRDATA and PSLVERR. PRDATA is 0 outside it.

Controller domain (``ard_regfile``):

1. Request pulse from the crossing (its data register): the access type is decoded from the
   address (``reg_access``) and the error flag formed (unmapped or unaligned, RO write,
   unprivileged write); decode results and the request are registered.
2. Access: an accepted write updates its register (the configuration struct through
   ``cfg_write``: one case over the address, each field merged under the byte strobes; a
   timing value above its legal maximum stored as the maximum, the read-queue reservations
   within their limits, ``doc/registers.rst``; ``a_cfg_limits`` asserts the stored copy); the
   read data is selected from the registered state (``cfg_read``, constants, interrupt
   registers, counter snapshot, or the unit-owned registers' read bus). The
   response (read data, or 0 for a write or an error, and the error flag), the write stream
   and the command pulses (counter clear and snapshot) are registered.

Latency: request crossing 1 APB plus 3 controller cycles, register file 2 controller cycles,
response crossing 1 controller plus 3 APB cycles, PREADY 1 APB cycle: an access takes about
5 APB plus 6 controller cycles, about 65 ns at 100 / 400 MHz (with synchronizer phase, up to
two cycles more on each side).

Counters (``ard_perf_counters``): the events are registered once at the input, then each of
the nine 32-bit counters adds its increment (1 for cycles, 0..8 for beats, 0 or 1 for the
rest). PERF_CLEAR zeroes the counters and the snapshot; PERF_FREEZE holds the counters;
PERF_SNAP copies all counters into the snapshot in one cycle. An event is counted two cycles
after it occurs. Each counter stage is one 32-bit incrementer (about 1.1 ns at the ASAP7 slow
corner).

Interrupts: the eight error events (registered in ``ard_perf_counters``) set their
IRQ_STATUS bits; a W1C write clears the strobed bits, and an event in the same cycle wins;
IRQ_TEST sets bits. ``o_irq`` is the registered OR of status and enable.

Channels and the server-ddr5 registers
======================================

* Counter events: ``i_event`` is one ``csr_event_t`` per channel; ``ard_perf_counters``
  registers each channel's events and adds the beats and the command counts of a cycle (a
  small add of at most five bits in front of each 32-bit incrementer); the error events are
  ORed. With one channel the counters count as before.
* Channel select: with more than one channel, CTRL[8] (UNIT_CH) is a flop of the register file
  (reset 0; with one channel it reads 0 and has no flop). ``o_ureg_ch`` gives it to the top
  level, which returns the unit registers of that channel's monitor, refresh manager and scrub
  unit (each channel's read data are selected, not ORed) and to the error log, which selects
  its device counters and marks by it. ``o_reg_wr_ch_valid[c]`` is the write pulse as channel
  *c*'s units see it: every accepted write, except that a write of a channel's unit register
  (``is_ch_unit_reg``: an address of ``cim_reg_access``, ``refresh_reg_access`` or the scrub
  unit's 0x940-0x970) reaches the selected channel only. The configuration registers and the
  monitor's timing-copy words reach every channel.
* The server-ddr5 configuration registers (``is_d5_cfg_reg``: D5_TIM 0xE00-0xE6C, D5_AMAP
  0xD00-0xD3C) are decoded by ``cfg_read`` / ``cfg_write`` and accepted by
  ``cfg_reg_access(CFG, addr)`` at ``PROTO_DDR5`` only. In the DDR4 configurations they are
  unmapped and the ``d5_tim`` / ``d5_amap`` fields of ``csr_cfg_t`` are held at their constant
  reset value (zero) in the register's next-state logic, so no flop remains for them.
* HWCFG0[13:12] is the protocol and HWCFG0[15:14] the number of channels minus one (both 0 in
  the DDR4 configurations, whose values are unchanged).
* The elaboration check ``unit_map_ok`` also requires that no unit claims a server-ddr5
  configuration address. The DDR5 timing base moved from 0xC00, which the port's secure-region
  registers use (0xC00-0xCFF), to 0xE00; the check caught the overlap.

Handshakes and hazards
======================

* One access in flight: the APB slave sends a request only when idle and the request crossing
  is ready, and waits for the response; the register file asserts that no request arrives
  while one is processed. The response crossing is always free when a response is ready,
  because its acknowledge returns before the next request can have crossed and been answered
  (asserted in ``ard_regs``).
* The crossings hold their bundles in source-domain registers that are stable while the
  request is outstanding; the destination samples them only after the synchronized toggle
  (see ``doc/units/common.rst``).
* A refused access changes nothing and sends no write pulse (asserted).
* Both domains are reset together (the block is reset as a whole); a reset of one domain alone
  under traffic is not supported by the crossings.

Decisions where the specification was silent
============================================

* PPROT[0] = 0 refuses writes only; PPROT[1] (non-secure) and PPROT[2] (instruction) are
  ignored: there are no secure-only registers.
* The configuration registers are RW with full read-back of every field; bits outside fields
  read 0.
* The counters are read only through the snapshot, so that a read never sees a counter set
  that mixes two cycles; PERF_SNAP must be written before the first read.
* Unit-owned registers are read through the read bus (``o_ureg_addr`` / ``i_ureg_rdata``, the
  OR of the units' read multiplexers) and written by their units from the write stream.
* IRQ_TEST (write only) lets software test the interrupt path.

Limitations
===========

* No parity or ECC on the configuration flops; the command monitor keeps its own
  parity-protected copy from the write stream.

What was run
============

* Lint: Verilator ``-Wall`` and slang on the full design and on a wrapper with
  ``CFG_AUTOMOTIVE_X8``: no warning in ``rtl/regs`` or ``rtl/pkg/ard_regs_map_pkg.sv``.
* Scratch testbench in the build folder (not part of the suite), both configurations, 100 MHz
  APB and 400 MHz controller clocks: ``o_cfg`` equals ``csr_cfg_default`` after reset; reset
  values of ID, VERSION, HWCFG0/1 and sample configuration and not-yet-built registers;
  PSLVERR on unaligned, hole, unmapped, RO and unprivileged writes with no effect; reads at
  PPROT = 0; writes of every configuration register group checked field by field on ``o_cfg``
  (timing, address map selectors and masks, DFI, scheduler, QoS, ECC, refresh, injection),
  partial strobes; the write stream count and last entry; interrupt set, mask, W1C clear and
  test set; counters against a count of random events, freeze, snapshot and clear. All checks
  passed; two deliberately wrong expectations made it fail as intended.
* Not run: the top-level register test (written by the verification team from
  ``doc/registers.rst``).
* Channels and the server-ddr5 registers (tree of the branch that adds them): Verilator
  ``-Wall`` (``make lint-verilator-server_rdimm``, ``-automotive_x8``, ``-server_ddr5``) and
  slang (``make lint-slang-server_rdimm``, ``-automotive_x8``) report nothing in
  ``rtl/regs``, ``rtl/pkg/ard_regs_map_pkg.sv`` or ``rtl/pkg/ard_csr_pkg.sv``; slang at
  server-ddr5 stops on index errors of the DDR4 timing engine and monitor in a DDR5 channel
  (other units), none in these files. A scratch testbench in the build folder (not part of the
  suite) ran ``ard_regs`` at ``CFG_SERVER_DDR5_CTRL`` over APB: HWCFG0/1 as in
  ``doc/registers.rst``, a DDR5 timing and two DDR5 address-map registers written and read
  back and seen on ``o_cfg``, CTRL.UNIT_CH read back and on ``o_ureg_ch``, a scrub-unit write
  reaching channel 1 only with UNIT_CH = 1 and channel 0 only with 0, a configuration write
  reaching both, and the counters adding two channels' beats and ACTs (160 beats and 20 ACTs
  for 10 cycles of 8 + 8 beats and two ACTs): all passed. A package check printed
  ``cfg_read(csr_cfg_default(CFG_SERVER_DDR5_CTRL), a)`` for every configuration address: the
  values are those of the register page's server-ddr5 tables.
* The register test of server-ddr5 (``regs_ddr5``, ``dv/tests/ard_test_regs_ddr5.svh``, written
  from the register page) is listed for both DDR4 configurations in ``dv/tests/top_tests.txt``
  (there it checks the DDR5 offsets unmapped and CTRL.UNIT_CH reading 0); at server-ddr5 it
  needs the server-ddr5 testbench, which this tree does not have. The testbench with the test
  class compiles (Verilator ``--lint-only`` of ``tb_top`` at automotive-x8).
* Not run on this tree: every top-level test (``regs``, ``regs_ddr5``, ``sw_driver``,
  ``perf_cnt`` and the others that touch these registers); no simulation slot of the host
  became free for it in the time of the change.

