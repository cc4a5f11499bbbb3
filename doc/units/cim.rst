==========================
Command integrity monitor
==========================

``ard_cim`` (``rtl/cim``) sits between the scheduler's registered row and column commands and
the DFI command stage ``ard_dfi_cmd``. It checks every command against its own shadow bank and
rank state and timing counters, flags and optionally blocks illegal commands, drives the CA
parity inversion of the diagnostic injection, and runs the ALERT_n recovery with the command
history. It shares no logic and no registers with ``ard_sched`` and ``ard_timing``: its only
inputs from the command path are the commands themselves, and its timing values come from its
own parity-protected copy of the timing registers, written by the same register writes as the
register file.

Interface
=========

All signals are in the controller clock domain; reset is synchronous, active low.

==========================  ===  =========================================================
port                        dir  meaning
==========================  ===  =========================================================
``i_reg_wr_*``              in   register write stream of ``ard_ddrc`` (one pulse per accepted
                                 APB write: address, data, byte strobes). The monitor decodes
                                 its own registers and the timing (``TIM_*``, ``TIM_PREAMBLE``),
                                 DFI (``DFI_*``) and scheduler (``SCHED_*``) registers into its
                                 copy; ``INJ_CTRL`` and ``CIM_INJ_SEL`` writes restart the
                                 injection count.
``i_ureg_addr``             in   address of the register read in progress
``o_reg_rdata``             out  read data of the monitor's registers, zero for other addresses
                                 (combinational)
``i_inject``                in   ``INJ_CTRL`` of the register file (enable, once, kind)
``i_row_cmd``, ``i_col_cmd`` in  the scheduler's registered commands of this cycle
``o_row_cmd``, ``o_col_cmd`` out the final commands for ``ard_dfi_cmd``: the inputs after the
                                 injection, with ``valid`` cleared for a blocked command
                                 (a deselect on its phase). Combinational, same cycle.
``o_par_inv``               out  per phase: invert the CA parity of that phase (injection)
``i_dfi_alert_n``           in   DFI ALERT_n, per phase, low active
``o_halt``                  out  to the scheduler's ``i_halt``: no queue commands (level)
``o_mnt_*``, ``i_mnt_ack``  out  the ``MNT_RECOVERY`` element of the scheduler's maintenance
                                 port: PREA of a rank, or a REF, MRS, ZQCS, ZQCL being
                                 re-issued; valid and command held until the ack pulse, valid
                                 low in the cycle after it; always urgent
``o_wq_repend_valid/idx``   out  pulse: write-queue entry ``idx`` (issued, not retired) goes
                                 back to pending, at most one per cycle
``o_wq_retire_hold``        out  level: no write-queue entry retires (recovery open)
``o_irq_alert``             out  pulse when a recovery started by ALERT_n finishes
``o_irq_cim``               out  pulse per cycle with a flagged violation
``o_fault_<field>``         out  one pulse per event, fields of ``fault_src_t``: ``ca_alert``,
                                 ``crc_alert``, ``cim_viol``, ``replay_gap``, ``alert_limit``,
                                 ``alert_tmo``, ``tim_copy_par``
==========================  ===  =========================================================

Timing conventions: a command on phase *q* of cycle *c* is at nCK 4 *c* + *q*. The command in
``i_row_cmd``/``i_col_cmd`` in cycle *c* reaches the DFI in cycle *c* + 1 (through the output
register of ``ard_dfi_cmd``); the shadow state it creates is used by the checks from cycle *c* + 1
on, and the two commands of one cycle are checked against each other in phase order.
