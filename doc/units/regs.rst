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
   ``cfg_write``: one case over the address, each field merged under the byte strobes); the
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
