=============
Register map
=============

The register file (``ard_regs``) is an APB4 completer with a 12-bit byte address (4 KiB) and
32-bit registers on word addresses. The map is defined in ``rtl/pkg/ard_regs_map_pkg.sv``
(addresses, access types, packing of the configuration struct) and listed here; the software
header ``sw/ard_regs.h`` is written from this page.

Access rules
============

* Only word-aligned addresses are mapped: ``PADDR[1:0] != 0`` is an unmapped address.
* ``PSLVERR`` is returned, and the access has no effect, on an unmapped address, on a write to a
  read-only (RO) register and on any write with ``PPROT[0] = 0`` (unprivileged). Reads are
  allowed at every ``PPROT`` value; ``PPROT[1]`` and ``PPROT[2]`` are ignored.
* ``PSTRB`` selects the byte lanes written; lanes with a strobe of 0 keep their value. For a W1C
  register only the strobed lanes clear bits; for a WO command register only strobed lanes act.
* Access types: RO read only; RW read and write; W1C read, write 1 to clear (an event in the
  same cycle as the clear sets the bit again); WO write only (command bits, reads return 0).
  Bits without a field read 0 and ignore writes.
* Every access crosses into the controller domain and back: ``PREADY`` is low for about 5 APB
  cycles plus 6 controller cycles (about 65 ns at 100 / 400 MHz). One access is in flight at a
  time.
* Every accepted write (no ``PSLVERR``) is also sent to the controller units as a single-cycle
  write pulse with address, data and strobes (for the command monitor's timing copy and for the
  registers that a unit owns).
* Unit-owned registers (status, commands, logs and tables of the command monitor, the refresh
  and power manager, the scrub unit and error log, the DFI sequencer and the safety
  supervisor) are defined in the unit's register package (``ard_cim_regs_pkg``,
  ``ard_refresh_regs_pkg``, ``ard_scrub_regs_pkg``, ``ard_safety_regs_pkg``). The register file
  takes their access type from there (the rules above apply unchanged), reads them from the
  unit's read multiplexer (the units' read data are ORed; each returns zero outside its own
  addresses) and leaves their writes to the unit, which decodes the write pulse. The register
  file checks at elaboration that no address is claimed twice.

Reset values that differ between the configurations are given as *server-rdimm /
automotive-x8*. The configuration registers reset to the project's default setting (the test
plan's DDR4-3200 22-22-22 timing for 8 Gb devices and the default address map of the
configuration).

server-ddr5 (section "server-ddr5 registers" below) has every register of this page at the
same offset with the server-rdimm reset value, except where that section gives a server-ddr5
value, and adds the DDR5 timing and DDR5 address-map registers. In the DDR4 configurations
those added offsets are unmapped (``PSLVERR``, reads return 0, writes have no effect, and
there is no storage behind them).

Identification, control, interrupts
===================================

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x41524443
     - [31:0] ``0x41524443`` ("ARDC")
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor: 1.0
   * - 0x008
     - HWCFG0
     - RO
     - 0x20400444 / 0x10200812
     - [3:0] ports, [7:4] ranks, [11:8] device width, [13:12] protocol (0 DDR4, 1 DDR5),
       [15:14] channels - 1, [23:16] data pins (of one channel), [31:24] AXI bytes
   * - 0x00C
     - HWCFG1
     - RO
     - 0x40404040 / 0x08100808
     - [7:0] read-queue entries, [15:8] write-queue entries, [23:16] reorder slots per port, [31:24]
       reads outstanding per port
   * - 0x010
     - CTRL
     - RW
     - 0x00000000
     - [0] PERF_FREEZE (RW): counters hold; [1] PERF_CLEAR (WO): counters and snapshot to 0; [2]
       PERF_SNAP (WO): copy all counters to the snapshot (a write with both 1 clears); [8]
       UNIT_CH (RW with two channels, reads 0 with one): channel of the per-channel unit
       registers (section "Per-channel unit registers")
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - [0] ECC_CE, [1] ECC_UE, [2] ECC_ADDR, [3] WBUF_CE, [4] WBUF_UE, [5] ENC_PAR, [6] PORT_PAR,
       [7] RD_VALID, [8] FAULT, [9] ELOG, [10] DEV_MARK, [11] SCRUB_DONE, [12] ECC_INIT_DONE,
       [13] INIT_DONE, [14] ALERT, [15] CIM, [16] SEC_DENY, [17] MARK_REFUSED, [18] DEGRADED,
       [19] FAILSAFE (W1C); [31:20] reserved (set only through IRQ_TEST)
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - [31:0] one enable per IRQ_STATUS bit
   * - 0x028
     - IRQ_TEST
     - WO
     - 0x00000000
     - [31:0] write 1 sets the IRQ_STATUS bit (test of the interrupt path)

``o_irq`` is registered: ``o_irq = |(IRQ_STATUS & IRQ_ENABLE)`` one cycle later. Status events:
ECC_CE corrected read line, ECC_UE uncorrectable read line, ECC_ADDR address error on a read,
WBUF_CE / WBUF_UE write-buffer SEC-DED single / double error, ENC_PAR parity mismatch at the
encoder, PORT_PAR AXI address or data parity error at a port, RD_VALID missing or extra
``dfi_rddata_valid``. Bits 8 to 19 are set by unit pulses: FAULT an enabled fault-collector
status bit was set, ELOG a new error-log record, DEV_MARK a device marked failed, SCRUB_DONE a
patrol-scrub pass completed, ECC_INIT_DONE the ECC initialization fill completed, INIT_DONE the
DFI initialization list completed, ALERT an ALERT_n recovery completed, CIM a command-monitor
violation, MARK_REFUSED threshold marking refused a mark that would leave no margin for
detection, DEGRADED a mark set without margin came into force (DEV_MARK_MARGIN).

Performance counters
====================

Nine 32-bit wrapping counters in the controller domain, counting from reset (or the last
PERF_CLEAR) unless PERF_FREEZE is set. The registers below read the *snapshot*: a write of
PERF_SNAP copies all counters in the same cycle, so the values read afterwards are one
consistent set. An event is counted two cycles after it occurs.

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x040
     - PERF_CYCLES
     - RO
     - 0x00000000
     - controller cycles
   * - 0x044
     - PERF_RD_BEATS
     - RO
     - 0x00000000
     - DFI read data beats (0..8 per cycle)
   * - 0x048
     - PERF_WR_BEATS
     - RO
     - 0x00000000
     - DFI write data beats, CRC beats excluded (0..8 per cycle)
   * - 0x04C
     - PERF_ACT
     - RO
     - 0x00000000
     - ACT commands
   * - 0x050
     - PERF_PRE
     - RO
     - 0x00000000
     - PRE, PREA and auto-precharges
   * - 0x054
     - PERF_RD
     - RO
     - 0x00000000
     - RD and RDA commands
   * - 0x058
     - PERF_WR
     - RO
     - 0x00000000
     - WR and WRA commands
   * - 0x05C
     - PERF_ROW_HIT
     - RO
     - 0x00000000
     - column commands without an ACT of their own
   * - 0x060
     - PERF_FWD
     - RO
     - 0x00000000
     - reads served by forwarding from the write buffer

Data-bus utilization = (PERF_RD_BEATS + PERF_WR_BEATS) / (8 x PERF_CYCLES), with one channel.
With two channels (server-ddr5) every counter counts the events of both: the beats and the
commands of one cycle add (up to 16 beats a cycle), and the utilization over both subchannels is
(PERF_RD_BEATS + PERF_WR_BEATS) / (16 x PERF_CYCLES).

Address map (amap)
==================

Line-address bit *i* (0..30) takes AXI address bit ``sel[i]``; a selector of 63 gives 0. Bit
31 of the line address is always 0. Line bits: [6:0] column C9..C3, [24:7] row, [26:25] BA,
[28:27] BG, [30:29] rank.

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x100
     - AMAP_SEL0
     - RW
     - 0x0C2CA248 / 0x0B289207
     - line bits 0..4: bit 0 in [5:0], bit 1 in [11:6], .. bit 4 in [29:24]
   * - 0x104
     - AMAP_SEL1
     - RW
     - 0x1349138D / 0x1245034C
     - line bits 5..9, same layout
   * - 0x108
     - AMAP_SEL2
     - RW
     - 0x185D6554 / 0x17595513
     - line bits 10..14
   * - 0x10C
     - AMAP_SEL3
     - RW
     - 0x1D71B699 / 0x1C6DA658
     - line bits 15..19
   * - 0x110
     - AMAP_SEL4
     - RW
     - 0x3F8607DE / 0x3FFDF79D
     - line bits 20..24
   * - 0x114
     - AMAP_SEL5
     - RW
     - 0x221C640F / 0x3F1853CE
     - line bits 25..29
   * - 0x118
     - AMAP_SEL6
     - RW
     - 0x00000023 / 0x0000003F
     - line bit 30 in [5:0]
   * - 0x120
     - AMAP_BG_XOR0
     - RW
     - 0x0002AAAA
     - [17:0] bg[0] ^= ^(row & mask)
   * - 0x124
     - AMAP_BG_XOR1
     - RW
     - 0x00015555
     - [17:0] bg[1] ^= ^(row & mask)
   * - 0x128
     - AMAP_RANK_XOR0
     - RW
     - 0x00000000
     - [17:0] rank[0] ^= ^(row & mask)
   * - 0x12C
     - AMAP_RANK_XOR1
     - RW
     - 0x00000000
     - [17:0] rank[1] ^= ^(row & mask)
   * - 0x130
     - AMAP_WIN_BASE
     - RW
     - 0x00000000
     - [19:0] lowest mapped AXI address [39:20] (1 MiB units)
   * - 0x134
     - AMAP_WIN_LIMIT
     - RW
     - 0x0000FFFF / 0x00000FFF
     - [19:0] highest mapped AXI address [39:20]; outside the window: DECERR
   * - 0x138
     - AMAP_BA_XOR0
     - RW
     - 0x00015555
     - [17:0] ba[0] ^= ^(row & mask)
   * - 0x13C
     - AMAP_BA_XOR1
     - RW
     - 0x0002AAAA
     - [17:0] ba[1] ^= ^(row & mask)

Default map (both configurations): BG right above the line offset, then the column, BA, row
(17 bits for x4, 16 for x8) and rank bits; line offset 6 bits (64 B) for server-rdimm and 5
bits (32 B) for automotive-x8. Window: 64 GiB (server-rdimm, four ranks) / 4 GiB
(automotive-x8, one rank). Hashing: BA[0] and BG[1] are flipped by the parity of the even
row bits, BA[1] and BG[0] by that of the odd row bits; the rank is not hashed (a stream that
changed rank every few rows would pay the rank-switch gap). Streams whose addresses differ only
in row bits (regions a power of two apart) then use different banks at the same offset, and
consecutive rows of one stream rotate over the banks, so one bank's next row can be opened while
columns stream to the others. The map stays a bijection for every row.

DRAM timing (tim)
=================

One value in nCK per register, field [15:0]. A value above the register's legal maximum (the
timing engine's page, "Legal ranges": 63; TIM_FAW 127; TIM_RAS, TIM_RC, TIM_MOD and TIM_ZQCS
255; TIM_RFC, TIM_XS and TIM_ZQCL 2047) is stored as that maximum, never wrapped: a read
returns the stored value, and the scheduler, the timing engine, the refresh manager and every
other unit that reads the register file's configuration use it. TIM_PL and TIM_REFI have no
maximum below the field's. Byte strobes merge first: the merged value is the one saturated.

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x200
     - TIM_CL
     - RW
     - 0x00000016
     - CAS latency
   * - 0x204
     - TIM_CWL
     - RW
     - 0x00000010
     - CAS write latency
   * - 0x208
     - TIM_AL
     - RW
     - 0x00000000
     - additive latency
   * - 0x20C
     - TIM_PL
     - RW
     - 0x00000006
     - CA parity latency (added to RL and WL with parity on)
   * - 0x210
     - TIM_RCD
     - RW
     - 0x00000016
     - tRCD
   * - 0x214
     - TIM_RP
     - RW
     - 0x00000016
     - tRP
   * - 0x218
     - TIM_RAS
     - RW
     - 0x00000034
     - tRAS
   * - 0x21C
     - TIM_RC
     - RW
     - 0x0000004A
     - tRC
   * - 0x220
     - TIM_RTP
     - RW
     - 0x0000000C
     - tRTP
   * - 0x224
     - TIM_WR
     - RW
     - 0x00000018
     - tWR
   * - 0x228
     - TIM_CCD_S
     - RW
     - 0x00000004
     - tCCD_S
   * - 0x22C
     - TIM_CCD_L
     - RW
     - 0x00000008
     - tCCD_L
   * - 0x230
     - TIM_RRD_S
     - RW
     - 0x00000004
     - tRRD_S
   * - 0x234
     - TIM_RRD_L
     - RW
     - 0x00000008
     - tRRD_L
   * - 0x238
     - TIM_WTR_S
     - RW
     - 0x00000004
     - tWTR_S
   * - 0x23C
     - TIM_WTR_L
     - RW
     - 0x0000000C
     - tWTR_L
   * - 0x240
     - TIM_FAW
     - RW
     - 0x00000010 / 0x00000022
     - tFAW
   * - 0x244
     - TIM_RFC
     - RW
     - 0x00000230
     - tRFC
   * - 0x248
     - TIM_REFI
     - RW
     - 0x000030C0
     - tREFI
   * - 0x24C
     - TIM_XP
     - RW
     - 0x0000000A
     - tXP
   * - 0x250
     - TIM_XS
     - RW
     - 0x00000240
     - tXS
   * - 0x254
     - TIM_MRD
     - RW
     - 0x0000000A
     - tMRD
   * - 0x258
     - TIM_MOD
     - RW
     - 0x00000018
     - tMOD
   * - 0x25C
     - TIM_ZQCS
     - RW
     - 0x00000080
     - tZQCS
   * - 0x260
     - TIM_ZQCL
     - RW
     - 0x00000200
     - tZQCL (also tZQinit)
   * - 0x264
     - TIM_CKE
     - RW
     - 0x00000008
     - tCKE
   * - 0x268
     - TIM_CKSRE
     - RW
     - 0x00000010
     - tCKSRE
   * - 0x26C
     - TIM_CKSRX
     - RW
     - 0x00000010
     - tCKSRX
   * - 0x270
     - TIM_RTR_RD
     - RW
     - 0x00000002
     - extra gap between reads to different ranks
   * - 0x274
     - TIM_RTR_WR
     - RW
     - 0x00000002
     - extra gap between writes to different ranks
   * - 0x278
     - TIM_RTW_EXTRA
     - RW
     - 0x00000000
     - extra read-to-write gap beyond RL + 4 + 2 - WL
   * - 0x27C
     - TIM_WR_CRC_DM
     - RW
     - 0x00000006
     - extra write recovery with write CRC on
   * - 0x280
     - TIM_PREAMBLE
     - RW
     - 0x00000000
     - [0] 2 nCK read preamble, [1] 2 nCK write preamble

DFI and DRAM mode (dfi)
=======================

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x300
     - DFI_TPHY_WRLAT
     - RW
     - 0x0000000E
     - [15:0] WR command phase to dfi_wrdata_en, in phases
   * - 0x304
     - DFI_TRDDATA_EN
     - RW
     - 0x00000014
     - [15:0] RD command phase to dfi_rddata_en, in phases
   * - 0x308
     - DFI_TPHY_RDLAT
     - RW
     - 0x00000008
     - [15:0] dfi_rddata_en to dfi_rddata_valid, in phases
   * - 0x30C
     - DFI_ODT
     - RW
     - 0x00008421
     - [4r+3:4r] ODT ranks on a write to rank r (r = 0..3); [16+4r+3:16+4r] on a read
   * - 0x310
     - DFI_CTRL
     - RW
     - 0x00000F00 / 0x00000100
     - [0] CA parity, [1] write CRC, [2] gear-down, [3] DRAM initialized outside the controller,
       [11:8] populated ranks

Scheduler (sched)
=================

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x340
     - SCHED_WM
     - RW
     - 0x20400830 / 0x04080106
     - [6:0] write high watermark, [14:8] low watermark, [22:16] minimum read batch, [30:24] minimum
       write batch
   * - 0x344
     - SCHED_CTRL
     - RW
     - 0x01222080 / 0x01122080
     - [11:0] starvation cap (cycles), [13:12] page policy (0 open, 1 closed, 2 adaptive), [19:16]
       adaptive hit threshold, [23:20] RMW reserved read entries, [27:24] scrub reserved read
       entries (limits below)
   * - 0x348
     - SCHED_RETIRE
     - RW
     - 0x00600010
     - [11:0] cycles after a write's data left before the entry retires, [27:16] early
       preparation age (cycles), read by no unit in this release (``doc/known_issues.rst``)

The read-queue reservations of SCHED_CTRL are stored within these limits, and a read returns
the stored values: each field is at least 1 (a write of 0 stores 1), and the two together are
at most the read queue's entries less one, so that a port read can always be inserted into an
empty queue (server-rdimm 63, automotive-x8 7, server-ddr5 31 per subchannel). A write whose
fields exceed that stores the RMW field up to the limit less one and the scrub field up to the
limit less the stored RMW field: at automotive-x8 a write of 15 and 15 stores 6 and 1, a write
of 3 and 15 stores 3 and 4. With 4-bit fields the sum limit binds at automotive-x8 only.

QoS and bandwidth credits (qos)
===============================

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x380
     - QOS_CTRL
     - RW
     - 0x00100000
     - [4p+3:4p] priority added to AxQOS of port p (p = 0..3), [23:16] aging step (cycles per
       priority step), [24] credits enabled
   * - 0x390
     - QOS_CREDIT0
     - RW
     - 0x01000010
     - port 0: [7:0] credits added every 16 cycles, [27:16] credit ceiling (lines)
   * - 0x394
     - QOS_CREDIT1
     - RW
     - 0x01000010
     - port 1, same layout
   * - 0x398
     - QOS_CREDIT2
     - RW
     - 0x01000010
     - port 2
   * - 0x39C
     - QOS_CREDIT3
     - RW
     - 0x01000010
     - port 3

ECC, refresh, injection (ecc, refr, inject)
===========================================

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x3C0
     - ECC_CTRL
     - RW
     - 0x00001023
     - [0] check and correct on reads, [1] fold the line address, [2] demand scrub, [7:4] retries of
       an ADDR or UE read, [15:8] device CE threshold
   * - 0x400
     - REF_CTRL
     - RW
     - 0x00030881
     - [0] refresh enabled (0: no REF is requested; the refresh intervals and the debt keep
       counting), [7:4] postponed refreshes (max 8), [11:8] pulled-in refreshes (max
       8), [13:12] fine-granularity refresh mode (0: 1x, 1: 2x, 2: 4x; 3 acts as 1x; must match
       the devices' MR3: a change at run time is applied by the procedure of REF_STATUS[14]), [14] high temperature (twice the refresh rate), [16] periodic ZQCS,
       [17] ZQCL after a self-refresh exit (0: ZQCS), [18] DRAM clock disable in self-refresh,
       [20] DFI low-power handshake in power-down, [21] in self-refresh, [24] quiesce ends in
       self-refresh
   * - 0x404
     - REF_ZQ_INTERVAL
     - RW
     - 0x030D4000
     - [31:0] cycles between ZQCS
   * - 0x408
     - REF_PD_IDLE
     - RW
     - 0x00000000
     - [15:0] idle cycles before precharge power-down (0: off)
   * - 0x40C
     - REF_SR_IDLE
     - RW
     - 0x00000000
     - [23:0] idle cycles before self-refresh (0: off)
   * - 0x410
     - REF_RFC
     - RW
     - 0x010001A0
     - [15:0] tRFC2 (nCK, 2x mode), [31:16] tRFC4 (nCK, 4x mode); 1x uses TIM_RFC; each at
       most TIM_RFC's maximum, 2047 (a larger value is stored as 2047)
   * - 0x414
     - REF_LP
     - RW
     - 0x01000082
     - [3:0] dfi_lp_wakeup in power-down, [7:4] in self-refresh, [31:16] cycles allowed from
       dfi_lp_ctrl_req to dfi_lp_ack (0: no check; past it: fault source 21 tmo_lp and
       REF_FAULT[0], request withdrawn until the ranks wake); the only low-power timeout
   * - 0x418
     - REF_QUIESCE_TMO
     - RW
     - 0x00061A80
     - [31:0] cycles allowed from quiesce request to acknowledge (0: no check; past it: fault
       source 22 tmo_quiesce and REF_FAULT[1], once per request; the quiesce keeps waiting)
   * - 0x41C
     - REF_IDLE
     - RW
     - 0x00000100
     - [15:0] cycles without queue entries before a rank pays postponed REFs or pulls REFs in
       (urgent REFs do not wait)
   * - 0x420
     - REF_XSDLL
     - RW
     - 0x00000400
     - [15:0] tXSDLL in nCK (reset: tDLLK of DDR4-3200, 1024 nCK): after a rank's SRX no ACT
       and no column command reaches it before this time and its post-exit REFs and ZQ, so no
       RD or WR comes before the DLL has locked
   * - 0x424
     - REF_LIMIT
     - RW
     - 0x20201010
     - limits of the 2x and 4x fine-granularity refresh modes, in REF commands of the mode:
       [4:0] postponed REFs in 2x, [12:8] pulled-in REFs in 2x (each at most 16, larger values
       act as 16), [21:16] postponed REFs in 4x, [29:24] pulled-in REFs in 4x (each at most 32,
       larger values act as 32); the 1x limits are REF_CTRL[7:4] and [11:8]
   * - 0x440
     - INJ_CTRL
     - RW
     - 0x00000000
     - [0] enable, [1] once, [2] address match, [7:4] kind, [14:8] pin, [20:16] device,
       [31:24] pattern
   * - 0x444
     - INJ_ADDR
     - RW
     - 0x00000000
     - [30:0] line address of the address match (write-path kinds 0, 1, 2, 4); at server-ddr5
       the controller line address of the DDR5 page (``doc/units/ddr5.rst``, "Controller line
       address and commands at server-ddr5"; its [31], the subchannel, is not stored), of
       which the match compares the global bank index [30:25] and the column [6:0], not the
       row, on the writes of either subchannel (kinds 0, 1, 2)
   * - 0x448
     - INJ_SKIP
     - RW
     - 0x00000000
     - [15:0] eligible writes (write buffer: rows; port parity: W beats) passed over after
       a rising edge of enable before the first injection

Injection kinds (INJ_CTRL[7:4]) are defined by the units that inject: write data symbol of a
pin (0: pattern bit *b* flips beat *b* of pin ``pin``), of a device (1: every pin of device
``device``), folded address (2: pattern XORed onto address byte ``pin[1:0]`` before the encoder; at
server-ddr5 ``pin[6]`` names the codeword that kinds 0, 1 and 2 hit, 0 beats 0-7 and 1 beats 8-15,
and ``pin[5:0]`` the pin of kind 0, 0..31 DQ and 32..39 CB0..CB7), CA parity (3, command monitor),
write CRC (4: pattern XORed onto the CRC of device ``device``), write-buffer bits (5: pattern XORed
onto data byte ``pin`` of the row written, after its SEC-DED check bits: one bit set gives a
corrected error, two a double error), W-channel parity at a port (6: the W beat is taken as having a
parity error at port ``device``), monitor rule (7, command monitor), timing-copy parity (8, command
monitor), DDR5 read capture order (9, server-ddr5 only: the read capture of subchannel ``device``
keeps half 0 of an eligible read from the syndrome unit, whose half 1 then arrives alone, a capture
order fault; the read is
handled like one with a missing read-data valid: retried, SLVERR after ``retry_max`` retries,
fault source 8 rd_valid; every read of that subchannel is eligible, ``addr_match`` does not
apply; see ``doc/units/dpath_ddr5.rst``, "Read capture"). For kinds 0, 1, 2, 4, 5, 6 and 9,
after a rising edge of enable, ``INJ_SKIP`` eligible writes (kind 9: reads) pass, then the next
one is corrupted (with once) or every following one; with address match only writes to ``INJ_ADDR`` are
eligible (kinds 0, 1, 2, 4). Kinds 3, 7 and 8 are the command monitor's: it selects the command
with ``CIM_INJ_SEL`` and the pattern with ``CIM_INJ_XOR``, and a write to ``INJ_CTRL`` or
``CIM_INJ_SEL`` restarts its count (see "Command monitor, ALERT_n and replay").

server-ddr5 registers
=====================

These registers exist in the server-ddr5 configuration only (``PROTO_DDR5``; in the DDR4
configurations their offsets are unmapped). Both subchannels take the same settings.

Identification and reset values of the shared registers
--------------------------------------------------------

Registers of the pages above whose server-ddr5 reset value differs from server-rdimm's:

============  =================  ================================================================
offset        name               server-ddr5 reset and reason
============  =================  ================================================================
0x008         HWCFG0             0x20205424: 4 ports, 2 ranks, x4, DDR5, 2 channels, 32 data pins
                                 per channel, 32 AXI bytes
0x00C         HWCFG1             0x40402020: 32 read-queue and 32 write-queue entries per channel,
                                 64 reorder slots and 64 reads outstanding per port
0x118         AMAP_SEL6          0x0000003F: two ranks, line bit 30 unused (the DDR4 map is not
                                 used by server-ddr5)
0x134         AMAP_WIN_LIMIT     0x00007FFF: the DDR4 map's window of two ranks (not used)
0x244         TIM_RFC            0x000001D8 (472): tRFC1 of the DDR5 timing set
0x248         TIM_REFI           0x00001860 (6240): tREFI 3.9 us
0x300         DFI_TPHY_WRLAT     0x00000016 (22): WL - 2 with WL = CWL = 24
0x304         DFI_TRDDATA_EN     0x00000018 (24): RL - 2 with RL = CL = 26
0x308         DFI_TPHY_RDLAT     0x00000008
0x310         DFI_CTRL           0x00000300: two populated ranks
0x340         SCHED_WM           0x10200418: the watermarks and batches of 32-entry queues (high
                                 24, low 4, reads 32, writes 16)
0x400         REF_CTRL           0x00030441: postponement and pull-in limits 4 and 4 (the DDR5
                                 standard's at the normal refresh rate)
0x424         REF_LIMIT          0x20200808: 2x limits 8 and 8 (fine-granularity refresh)
============  =================  ================================================================

The address map of the DDR4 page (``AMAP_*``, 0x100-0x13C) is not used by server-ddr5, whose
ports map with the registers below; its registers keep their server-rdimm layout and reset.
The DDR4 timing registers (``TIM_*``) that a DDR5 channel does not read keep their server-rdimm
values; a DDR5 unit that reads a DDR4 field names it on its page.

DDR5 timing (d5_tim)
--------------------

``d5_tim_cfg_t`` of ``ard_ddr5_tim_pkg``: one 16-bit value in nCK per register, in field order
from 0xE00, then the preamble register. Reset: the test plan's DDR5-3200 timing set
(``doc/units/timing_ddr5.rst`` lists each value's source in the DDR5 standard). A value above
the register's legal maximum (the DDR5 timing engine's page, "Legal ranges": 127; D5_TIM_RAS,
D5_TIM_RC and D5_TIM_FAW 255; D5_TIM_RFC 2047; D5_TIM_RFCSB, D5_TIM_REFSBRD and D5_TIM_REFI have
no maximum below the field's) is stored as that maximum, never wrapped: a read returns the
stored value, and every unit that reads the register file's configuration uses it. The command
integrity monitor's DDR5 timing copy takes a write to any of these offsets (``d5_tim_hit``).

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0xE00
     - D5_TIM_CL
     - RW
     - 0x0000001A
     - [15:0] CAS latency (RL = CL)
   * - 0xE04
     - D5_TIM_CWL
     - RW
     - 0x00000018
     - [15:0] CAS write latency (WL)
   * - 0xE08
     - D5_TIM_RCD
     - RW
     - 0x0000001A
     - [15:0] ACT to RD / WR, same bank
   * - 0xE0C
     - D5_TIM_RP
     - RW
     - 0x0000001A
     - [15:0] PREpb / PREab / PREsb to ACT, same bank
   * - 0xE10
     - D5_TIM_RAS
     - RW
     - 0x00000034
     - [15:0] ACT to PRE, same bank
   * - 0xE14
     - D5_TIM_RC
     - RW
     - 0x0000004E
     - [15:0] ACT to ACT, same bank
   * - 0xE18
     - D5_TIM_RTP
     - RW
     - 0x0000000C
     - [15:0] RD to PRE, same bank
   * - 0xE1C
     - D5_TIM_WR
     - RW
     - 0x00000030
     - [15:0] end of the write burst to PRE, same bank
   * - 0xE20
     - D5_TIM_CCD_S
     - RW
     - 0x00000008
     - [15:0] RD to RD, WR to WR, other bank group
   * - 0xE24
     - D5_TIM_CCD_L
     - RW
     - 0x00000008
     - [15:0] RD to RD, same bank group
   * - 0xE28
     - D5_TIM_CCD_L_WR
     - RW
     - 0x00000020
     - [15:0] WR to WR, same bank group
   * - 0xE2C
     - D5_TIM_CCD_S_WR
     - RW
     - 0x00000008
     - [15:0] WR to WR, other bank group
   * - 0xE30
     - D5_TIM_WTR_S
     - RW
     - 0x00000004
     - [15:0] end of the write burst to RD, other bank group
   * - 0xE34
     - D5_TIM_WTR_L
     - RW
     - 0x00000010
     - [15:0] end of the write burst to RD, same bank group
   * - 0xE38
     - D5_TIM_RTW_EXTRA
     - RW
     - 0x00000002
     - [15:0] RD to WR: gap beyond RL + BL/2 - WL
   * - 0xE3C
     - D5_TIM_RRD_S
     - RW
     - 0x00000008
     - [15:0] ACT to ACT, other bank group
   * - 0xE40
     - D5_TIM_RRD_L
     - RW
     - 0x00000008
     - [15:0] ACT to ACT, same bank group
   * - 0xE44
     - D5_TIM_FAW
     - RW
     - 0x00000020
     - [15:0] four-activate window of a rank
   * - 0xE48
     - D5_TIM_PPD
     - RW
     - 0x00000002
     - [15:0] precharge to precharge of a rank
   * - 0xE4C
     - D5_TIM_RTR_RD
     - RW
     - 0x00000002
     - [15:0] RD to RD, other rank: gap beyond BL/2
   * - 0xE50
     - D5_TIM_RTR_WR
     - RW
     - 0x00000002
     - [15:0] WR to WR, other rank: gap beyond BL/2
   * - 0xE54
     - D5_TIM_RFC
     - RW
     - 0x000001D8
     - [15:0] REFab to any command of the rank (tRFC1)
   * - 0xE58
     - D5_TIM_RFCSB
     - RW
     - 0x000000D0
     - [15:0] REFsb to ACT of the refreshed banks
   * - 0xE5C
     - D5_TIM_REFSBRD
     - RW
     - 0x00000030
     - [15:0] REFsb to ACT of another bank of the rank
   * - 0xE60
     - D5_TIM_REFI
     - RW
     - 0x00001860
     - [15:0] average refresh interval
   * - 0xE64
     - D5_TIM_MRD
     - RW
     - 0x00000017
     - [15:0] MRW to any other command of the rank
   * - 0xE68
     - D5_TIM_MRW
     - RW
     - 0x00000008
     - [15:0] MRW to MRW
   * - 0xE6C
     - D5_TIM_PREAMBLE
     - RW
     - 0x00000003
     - [0] 2 nCK read preamble, [1] 2 nCK write preamble

DDR5 address map (d5_amap)
--------------------------

``ddr5_amap_cfg_t`` of ``ard_ddr5_pkg``, fields as in ``doc/units/ddr5.rst``, "Address map".
The selector registers hold five 6-bit selectors each (line-address bit *i* = 5k + j in
D5_AMAP_SEL\ *k* bits [6j+5:6j]); a selector of 40 or more gives 0. Reset: the default layout
(subchannel = AXI bit 6, then bank group = AXI bits 9:7, column C10..C4 16:10, bank 18:17,
rank 19, row R16..R0 36:20), bank-group and bank hashing with the row (the masks below), no
subchannel or rank hashing, the 128 GiB window from address 0.

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0xD00
     - D5_AMAP_SEL0
     - RW
     - 0x0E34C2CA
     - line bits 0..4: bit 0 in [5:0], .. bit 4 in [29:24]
   * - 0xD04
     - D5_AMAP_SEL1
     - RW
     - 0x1655440F
     - line bits 5..9: bit 5 in [5:0], .. bit 9 in [29:24]
   * - 0xD08
     - D5_AMAP_SEL2
     - RW
     - 0x1B699617
     - line bits 10..14: bit 10 in [5:0], .. bit 14 in [29:24]
   * - 0xD0C
     - D5_AMAP_SEL3
     - RW
     - 0x207DE75C
     - line bits 15..19: bit 15 in [5:0], .. bit 19 in [29:24]
   * - 0xD10
     - D5_AMAP_SEL4
     - RW
     - 0x119238A1
     - line bits 20..24: bit 20 in [5:0], .. bit 24 in [29:24]
   * - 0xD14
     - D5_AMAP_SEL5
     - RW
     - 0x132481D2
     - line bits 25..29: bit 25 in [5:0], .. bit 29 in [29:24]
   * - 0xD18
     - D5_AMAP_SUBCH_SEL
     - RW
     - 0x00000006
     - [5:0] AXI address bit of the subchannel before hashing
   * - 0xD1C
     - D5_AMAP_SUBCH_XOR
     - RW
     - 0x00000000
     - [31:0] subchannel ^= ^(line index & mask)
   * - 0xD20
     - D5_AMAP_BG_XOR0
     - RW
     - 0x0000AAAA
     - [16:0] bg[0] ^= ^(row & mask)
   * - 0xD24
     - D5_AMAP_BG_XOR1
     - RW
     - 0x00015555
     - [16:0] bg[1] ^= ^(row & mask)
   * - 0xD28
     - D5_AMAP_BG_XOR2
     - RW
     - 0x00013333
     - [16:0] bg[2] ^= ^(row & mask)
   * - 0xD2C
     - D5_AMAP_BA_XOR0
     - RW
     - 0x00015555
     - [16:0] ba[0] ^= ^(row & mask)
   * - 0xD30
     - D5_AMAP_BA_XOR1
     - RW
     - 0x0000AAAA
     - [16:0] ba[1] ^= ^(row & mask)
   * - 0xD34
     - D5_AMAP_RANK_XOR
     - RW
     - 0x00000000
     - [16:0] rank ^= ^(row & mask)
   * - 0xD38
     - D5_AMAP_WIN_BASE
     - RW
     - 0x00000000
     - [19:0] lowest mapped AXI address [39:20] (1 MiB units)
   * - 0xD3C
     - D5_AMAP_WIN_LIMIT
     - RW
     - 0x0001FFFF
     - [19:0] highest mapped AXI address [39:20]; outside the window: DECERR

Per-channel unit registers
--------------------------

Each subchannel has its own command monitor, refresh and power manager and scrub unit
(``doc/units/channel.rst``), and the error log keeps device CE counters and marks per channel.
Their registers stay at one offset each; ``CTRL.UNIT_CH`` selects the channel that an access
reaches:

* command monitor (``ard_cim_regs_pkg``), refresh and power manager (``ard_refresh_regs_pkg``),
  scrub unit (``SCRUB_*``, ``ECC_INIT_CTRL``, 0x940-0x970): a read returns the selected
  channel's register, a write reaches the selected channel's unit only;
* device CE counters and marks (``DEV_CE_*``, ``DEV_MARK*``, 0x880-0x8AC): likewise (a mark
  names a device of the selected subchannel);
* every other register (configuration, error-log records, fault collector, sequencer,
  watchdogs, ports) is shared: its writes reach both channels' units, as the configuration and
  the command monitor's timing copies need.

With one channel ``CTRL.UNIT_CH`` reads 0 and ignores writes, and every access behaves as
before. The register file gives the selected channel to the top level (``o_ureg_ch``) with a
write pulse per channel (``o_reg_wr_ch_valid``).

Refresh and power manager (ard_refresh)
=======================================

Registers owned by ``ard_refresh`` (``rtl/refresh/ard_refresh_regs_pkg.sv``, see
``doc/units/refresh.rst``). Counters and states change on their own; every one resets to 0.
Ranks beyond the configuration read 0.

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x600
     - REF_STATUS
     - RO
     - 0x00000000
     - [2:0] quiesce state (0 idle, 1 gate, 2 drain, 3 close, 4 done, 5 release), [3]
       quiesce ack, [6:4] low-power state (0 idle, 1 entry, 2 request, 3 acknowledged, 4
       withdrawn, 5 hold, 6 clock on), [8] dfi_lp_*_req, [9] dfi_lp_ack, [10]
       dfi_dram_clk_disable, [11] ports told to stop, [12] every port stopped, [13] refresh
       mode change pending (REF_CTRL.fgr_mode not yet applied), [14] every rank aligned and
       holding its REFs: write the devices' MR3, then REF_CMD[16], [19:16] rank in
       power-down, [23:20] rank in self-refresh, [27:24] CKE held low by the unit, [31:28] rank
       has queue entries
   * - 0x604
     - REF_CMD
     - WO
     - 0x00000000
     - write 1: [3:0] one REF on rank r (waits while the pull-in limit is reached), [11:8]
       one ZQCS on rank r, [16] the devices' MR3 holds the REF_CTRL refresh mode: apply it
       (acts only while REF_STATUS[14] is set)
   * - 0x608
     - REF_PWR_CTRL
     - RW
     - 0x00000000
     - [0] self-refresh request: every rank enters self-refresh once it has no queue entries
       and stays there until the bit is cleared (requests to it wait)
   * - 0x60C
     - REF_FAULT
     - W1C
     - 0x00000000
     - [0] no dfi_lp_ack within REF_LP[31:16], [1] quiesce not reached within
       REF_QUIESCE_TMO, [2] dfi_lp_ack still high REF_LP[31:16] cycles after the request fell
       (sticky; [0] and [2] are both fault source 21 tmo_lp)
   * - 0x610
     - REF_TICK
     - RO
     - 0x00000000
     - [15:0] nCK to rank 0's next refresh tick (its interval counter; every rank has its
       own, standing still in self-refresh)
   * - 0x614
     - REF_ZQ_TIMER
     - RO
     - 0x00000000
     - [31:0] cycles since the last periodic ZQCS tick
   * - 0x618
     - REF_LP_TIMER
     - RO
     - 0x00000000
     - [15:0] cycles waiting for dfi_lp_ack, [23:16] tCKSRE / tCKSRX cycles left
   * - 0x61C
     - REF_Q_TIMER
     - RO
     - 0x00000000
     - [31:0] cycles since the quiesce request
   * - 0x620 + 16r
     - REF_RANKr_STATE
     - RO
     - 0x00000000
     - [1:0] power state (0 active, 1 power-down, 2 self-refresh), [3] command requested,
       [7:4] requested command (ard_pkg::cmd_e), [14:8] refresh debt in REFs of the mode
       (two's complement: positive = postponed, negative = pulled in; the stagger lead of the
       rank's intervals left out, ``doc/units/refresh.rst``), [19:16] refresh intervals of the
       mode since the last REF (up to 32 in 4x; reads 15 from 15 on), [20] urgent, [21] ZQCS pending, [22] ZQ after
       self-refresh exit pending, [23] software REF pending, [24] closed for the quiesce,
       [26:25] REFs since the last SRX or mode change (modulo 4), [29:27] extra REFs of the
       2x / 4x mode still owed after SRX, [30] no REF since the last SRX (an SRE waits for
       one), [31] tXSDLL after SRX running
   * - 0x624 + 16r
     - REF_RANKr_IDLE
     - RO
     - 0x00000000
     - [23:0] cycles without queue entries (saturating)
   * - 0x628 + 16r
     - REF_RANKr_REF_CNT
     - RO
     - 0x00000000
     - [31:0] REF commands of the refresh manager that the scheduler issued, counted at the
       clock edge that puts the REF on the DFI (the scheduler's acknowledge); a REF that the
       command monitor blocks counts, one that an ALERT_n recovery re-issues does not
   * - 0x62C + 16r
     - REF_RANKr_BUSY
     - RO
     - 0x00000000
     - [15:0] cycles of tRFC / tZQ left (non-urgent requests wait for 0), [31:16] self-refresh
       entries

Fault collector, DFI sequencer and watchdogs
=============================================

Owned by ``ard_safety`` (0x800-0x81C, 0xA10-0xA2C, 0xB00-0xB0C, the fail-safe 0xB40-0xB54;
0xB58-0xB7C reserved for it) and ``ard_dfi_seq``
(0xA00-0xA0C, 0xA30-0xA38, 0xA80-0xAFC); addresses in ``rtl/safety/ard_safety_regs_pkg.sv``,
behaviour in ``doc/units/safety.rst``. Limits use bits [23:0] (bits [31:24] read 0).

Fault collector
---------------

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x800
     - FAULT_STATUS
     - W1C
     - 0x00000000
     - [0] CE, [1] UE, [2] fatal: sticky, set by an enabled source of that severity or by FAULT_TEST
   * - 0x804
     - FAULT_ENABLE
     - RW
     - 0x00000007
     - [0] CE, [1] UE, [2] fatal output enables (o_fault_* = FAULT_STATUS and FAULT_ENABLE)
   * - 0x808
     - FAULT_SRC_STATUS
     - W1C
     - 0x00000000
     - [28:0] one sticky bit per fault source (table below)
   * - 0x80C
     - FAULT_SRC_ENABLE
     - RW
     - 0x1FFFFFFF
     - [28:0] source enables; a disabled source sets nothing
   * - 0x810
     - FAULT_SEV0
     - RW
     - 0x94115454
     - [2n+1:2n] severity of source n (0..15): 0 CE, 1 UE, 2 and 3 fatal
   * - 0x814
     - FAULT_SEV1
     - RW
     - 0x011AAAAA
     - [2n-31:2n-32] severity of source n (16..28)
   * - 0x818
     - FAULT_TEST
     - WO
     - 0x00000000
     - [0] CE, [1] UE, [2] fatal: sets the FAULT_STATUS bit (output self-test), raises IRQ_FAULT
   * - 0x81C
     - FAULT_CTRL
     - RW
     - 0x00000000
     - [0] a fatal FAULT_STATUS holds queue issue (scheduler halt)

Fault sources (bit *n* of FAULT_SRC_STATUS / FAULT_SRC_ENABLE, field *n* of ``fault_src_t``,
reset severity): 0 ecc_ce (CE), 1 ecc_ue (UE), 2 ecc_addr (UE), 3 ecc_poison (UE), 4 wbuf_ce
(CE), 5 wbuf_ue (UE), 6 enc_par (UE), 7 port_par (UE), 8 rd_valid (UE), 9 dev_mark (CE), 10
scrub_ue (UE), 11 ca_alert (CE), 12 crc_alert (CE), 13 cim_viol (UE), 14 replay_gap (UE), 15
alert_limit (fatal), 16 alert_tmo (fatal), 17 tim_copy_par (fatal), 18 tmo_init (fatal), 19
tmo_ctrlupd (fatal), 20 tmo_phyupd (fatal), 21 tmo_lp (fatal), 22 tmo_quiesce (fatal), 23
wdog_port (fatal), 24 wdog_refresh (fatal), 25 wdog_progress (fatal), 26 dev_degraded (UE),
27 sec_deny (CE), 28 wr_subch (UE). Sources 0 to 3 and 8 come
from the read return path, 4 to 6 from the write path, 7 from the ports, 9 from the error log,
10 from the scrub unit, 11 to 17 from the command monitor, 21 and 22 from the refresh and power
manager, 26 from the device-marking policy of the error log (one pulse each time a mark set
without margin comes into force, see ``doc/units/scrub.rst``, "Margin policy"), 27 from the
ports' secure-region filters, 28 from the DDR5 write data stage of a subchannel (server-ddr5:
the stored address of a line to be written names the other subchannel; the line is not
written, see ``doc/units/dpath_ddr5.rst``, "Write data"; never at DDR4), the others from the
safety supervisor.

DFI sequencer, handshake timeouts and watchdogs
-----------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0xA00
     - INIT_CTRL
     - WO
     - 0x00000000
     - [0] start: run the list from step 0 (a running list restarts at its next step boundary; a
       WAIT ends at once); [1] issue MRS_CMD; [2] MPR read of MPR_CMD (after done; waits for an
       update in progress)
   * - 0xA04
     - INIT_STATUS
     - RO
     - 0x00000002
     - [0] done, [1] busy, [2] skipped (ended by init_skip), [3] PHY handshake done, [7:4] step, [8]
       MRS busy, [9] MRS acknowledged, [10] PHY update acknowledged, [11] controller update, [12]
       RESET_n level, [13] MPR read busy, [14] MPR read done (MPR_DATA valid), [15] MRS refused
       (the last INIT_CTRL.mrs asked for an MRS to MR3 with A2 = 1, MPR mode: no command was
       sent; MPR_CMD is the MPR read), [19:16] CKE per rank, [20] MPR read refused (server-ddr5:
       INIT_CTRL.mpr starts nothing there); with two channels [8] and [10], [11] are any
       channel's, [9] is set when every channel of the last MRS has acknowledged it
   * - 0xA08
     - MRS_CMD
     - RW
     - 0x00000000
     - [17:0] op code (A17..A0; MR7: RDIMM control word DA12..DA0 in [12:0]), [20:18] mode register
       0..7, [25:24] rank; MR3 with A2 = 1 is refused (INIT_STATUS[15]); with two channels
       [29:28] channel mask (0: both). server-ddr5: [7:0] OP, [15:8] MRA, [16] CW of the MRW,
       [20:18] unused, no refusal
   * - 0xA0C
     - UPD_CTRL
     - RW
     - 0x00000010
     - [3:0] per PHY update type: precharge every rank before dfi_phyupd_ack (a rank in
       power-down or self-refresh is closed and gets no PREA); [4] controller update after each
       self-refresh exit
   * - 0xA10
     - TMO_INIT
     - RW
     - 0x00100000
     - [23:0] cycles from dfi_init_start to dfi_init_complete (0: no check); a fall of
       dfi_init_complete while dfi_init_start is low reports tmo_init at once, whatever the
       value
   * - 0xA14
     - TMO_CTRLUPD
     - RW
     - 0x00001000
     - [23:0] cycles from dfi_ctrlupd_req to dfi_ctrlupd_ack; the request is withdrawn at the
       timeout
   * - 0xA18
     - TMO_PHYUPD
     - RW
     - 0x00001000
     - [23:0] cycles a PHY update of type 0 may hold the bus (acknowledge to request low)
   * - 0xA1C
     - (reserved)
     - \-
     - \-
     - Reserved, access refused. The low-power acknowledge timeout is REF_LP[31:16], in the
       refresh and power manager, which must withdraw the request when it expires
   * - 0xA20
     - TMO_PHYUPD1
     - RW
     - 0x00001000
     - [23:0] as TMO_PHYUPD, type 1
   * - 0xA24
     - TMO_PHYUPD2
     - RW
     - 0x00001000
     - [23:0] as TMO_PHYUPD, type 2
   * - 0xA28
     - TMO_PHYUPD3
     - RW
     - 0x00001000
     - [23:0] as TMO_PHYUPD, type 3
   * - 0xA2C
     - TMO_PHYUPD_RESP
     - RW
     - 0x00000200
     - [23:0] cycles from dfi_phyupd_req to dfi_phyupd_ack
   * - 0xA30
     - CTRLUPD_INTERVAL
     - RW
     - 0x00000000
     - [31:0] cycles between controller updates (0: none periodic)
   * - 0xA34
     - MPR_CMD
     - RW
     - 0x00000000
     - [17:0] MR3 op code of the rank (A1:A0 MPR page, A12:A11 read format; A2 is set for the read
       and cleared after it, the other bits are written back as given), [21:20] MPR location
       (BA1:BA0 of the RD), [25:24] rank
   * - 0xA38
     - MPR_DATA
     - RO
     - 0x00000000
     - last MPR read: [7:0] value on DQ0 (bit 7 = UI0, serial format), [8] a pin's UIs differ
       from DQ0's, [9] no read data valid within 96 cycles of the RD, [31] valid (cleared by the
       next INIT_CTRL.mpr)
   * - 0xB00
     - WDOG_PORT
     - RW
     - 0x00100000
     - [23:0] cycles an AXI transaction may be outstanding (0: off); reported between 1 and 1.125
       times the limit after the transaction's start (its AR or AW out of the port's FIFO) or,
       for a response waiting for its AXI handshake, after the cycle in which it reached the
       head of its R or B FIFO (``doc/units/safety.rst``, "Port watchdogs")
   * - 0xB04
     - WDOG_REFRESH
     - RW
     - 0x00008000
     - [23:0] cycles beyond 9 x tREFI without a REF to a populated rank (0: off), with or without
       REF_CTRL.ref_en
   * - 0xB08
     - WDOG_PROGRESS
     - RW
     - 0x00100000
     - [23:0] cycles without a command while requests are queued or a port is busy (0: off)
   * - 0xB0C
     - WDOG_PORT_INFO
     - RO
     - 0x00000000
     - first port watchdog report since FAULT_SRC_STATUS bit 23 was cleared: [15:0] AXI ID, [17:16]
       port, [18] write, [31] valid
   * - 0xB40
     - FAILSAFE_CTRL
     - RW
     - 0x00000001
     - [0] en: an enabled fault source of fatal severity enters the fail-safe state
       (doc/units/safety.rst, "Fail-safe")
   * - 0xB44
     - FAILSAFE_DRAIN
     - RW
     - 0x00000400
     - [23:0] drain time in controller cycles from the fatal fault to the fail-safe answers
   * - 0xB48
     - FAILSAFE_CMD
     - WO
     - 0x00000000
     - [0] soft_reset: hold the back end in reset for 512 cycles (taken in the active state);
       [1] release: leave the fail-safe (taken with a soft reset done since the entry, none in
       progress, every port idle and INIT_STATUS.done; else FAILSAFE.refused)
   * - 0xB4C
     - FAILSAFE
     - RO
     - 0x00000010
     - [1:0] state (0 off, 1 drain, 2 active), [2] soft reset in progress, [3] soft reset done
       since the entry, [4] no AXI transaction outstanding on any port, [5] the last release
       (in the active state) was refused, [12:8] fault source that caused the entry, [15] a
       cause is held, [23:16] entries since reset (saturating)
   * - 0xB50
     - FAILSAFE_TIME
     - RO
     - 0x00000000
     - controller cycle count (from reset, 32 bits, wrapping) at the fatal fault of the entry
   * - 0xB54
     - FAILSAFE_COUNT
     - RO
     - 0x00000000
     - transactions answered by the fail-safe since the entry (saturating)

INIT_STATUS reads 0x00000002 after reset (busy, PHY initialization handshake not yet done) and
0x0000001A while the default list waits in step 1 (busy, PHY handshake done, step 1, RESET_n and
CKE low).

Initialization list
-------------------

16 steps, step *n* at ``0xA80 + 8n`` (INIT_STEP_OP\ *n*: [3:0] operation,
[6:4] mode register (MRS), [11:8] rank mask (MRS, RCW, ZQCL, CKE; 0 = every populated rank),
[12] WAIT counts nCK; bit 7 and [31:13] read 0) and ``0xA84 + 8n`` (INIT_STEP_ARG\ *n*: [17:0]
MRS op code, [12:0] RCW word, [23:0] wait, [0] of DFI_HS: wait for dfi_init_complete low first;
reads bits [23:0]). Operations: 0 END, 1 RESET_LOW (RESET_n and CKE low), 2 RESET_HIGH, 3 CKE_LOW,
4 CKE_HIGH, 5 MRS (tMRD and tMOD by the timing engine), 6 ZQCL, 7 WAIT, 8 RCW (RDIMM control
word: MRS to MR7), 9 DFI_HS. At server-ddr5 an MRS step is an MRW with INIT_STEP_ARG[7:0] OP,
[15:8] MRA, [16] CW (the MR field is unused), an RCW step an MRW with [7:0] OP, [15:8] MRA and CW
set, the step going to both subchannels; ZQCL, CKE_LOW and CKE_HIGH end at once with no effect,
and CKE stays low (DDR5 has no CKE). Default list (DDR4 power-up, DDR4-3200 mode registers of
the test plan; it is the default at server-ddr5 too, whose software writes a DDR5 list or sets
DFI_CTRL.init_skip):

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0xA80
     - INIT_STEP_OP0
     - RW
     - 0x00000001
     - RESET_LOW
   * - 0xA84
     - INIT_STEP_ARG0
     - RW
     - 0x00000000
     - RESET_n and CKE low
   * - 0xA88
     - INIT_STEP_OP1
     - RW
     - 0x00000007
     - WAIT
   * - 0xA8C
     - INIT_STEP_ARG1
     - RW
     - 0x00013880
     - 80,000 cycles (200 us)
   * - 0xA90
     - INIT_STEP_OP2
     - RW
     - 0x00000002
     - RESET_HIGH
   * - 0xA94
     - INIT_STEP_ARG2
     - RW
     - 0x00000000
     - RESET_n high
   * - 0xA98
     - INIT_STEP_OP3
     - RW
     - 0x00000007
     - WAIT
   * - 0xA9C
     - INIT_STEP_ARG3
     - RW
     - 0x00030D40
     - 200,000 cycles (500 us)
   * - 0xAA0
     - INIT_STEP_OP4
     - RW
     - 0x00000004
     - CKE_HIGH
   * - 0xAA4
     - INIT_STEP_ARG4
     - RW
     - 0x00000000
     - CKE high, every populated rank
   * - 0xAA8
     - INIT_STEP_OP5
     - RW
     - 0x00001007
     - WAIT nCK
   * - 0xAAC
     - INIT_STEP_ARG5
     - RW
     - 0x00000240
     - 576 nCK (tXPR = tRFC + 10 ns)
   * - 0xAB0
     - INIT_STEP_OP6
     - RW
     - 0x00000035
     - MRS MR3
   * - 0xAB4
     - INIT_STEP_ARG6
     - RW
     - 0x00000000
     - MPR off
   * - 0xAB8
     - INIT_STEP_OP7
     - RW
     - 0x00000065
     - MRS MR6
   * - 0xABC
     - INIT_STEP_ARG7
     - RW
     - 0x00001000
     - tCCD_L = 8
   * - 0xAC0
     - INIT_STEP_OP8
     - RW
     - 0x00000055
     - MRS MR5
   * - 0xAC4
     - INIT_STEP_ARG8
     - RW
     - 0x00000000
     - CA parity off
   * - 0xAC8
     - INIT_STEP_OP9
     - RW
     - 0x00000045
     - MRS MR4
   * - 0xACC
     - INIT_STEP_ARG9
     - RW
     - 0x00000000
     - -
   * - 0xAD0
     - INIT_STEP_OP10
     - RW
     - 0x00000025
     - MRS MR2
   * - 0xAD4
     - INIT_STEP_ARG10
     - RW
     - 0x00000028
     - CWL 16
   * - 0xAD8
     - INIT_STEP_OP11
     - RW
     - 0x00000015
     - MRS MR1
   * - 0xADC
     - INIT_STEP_ARG11
     - RW
     - 0x00000001
     - DLL on
   * - 0xAE0
     - INIT_STEP_OP12
     - RW
     - 0x00000005
     - MRS MR0
   * - 0xAE4
     - INIT_STEP_ARG12
     - RW
     - 0x00000D50
     - CL 22, WR 24, DLL reset, BL8
   * - 0xAE8
     - INIT_STEP_OP13
     - RW
     - 0x00000006
     - ZQCL
   * - 0xAEC
     - INIT_STEP_ARG13
     - RW
     - 0x00000000
     - tZQinit (TIM_ZQCL) by the timing engine
   * - 0xAF0
     - INIT_STEP_OP14
     - RW
     - 0x00001007
     - WAIT nCK
   * - 0xAF4
     - INIT_STEP_ARG14
     - RW
     - 0x00000400
     - 1,024 nCK (tZQinit, tDLLK)
   * - 0xAF8
     - INIT_STEP_OP15
     - RW
     - 0x00000009
     - DFI_HS
   * - 0xAFC
     - INIT_STEP_ARG15
     - RW
     - 0x00000001
     - training handoff: dfi_init_start until dfi_init_complete, which is first seen low (the
       PHY drops it for the training that dfi_init_start requests; its level from the PHY's
       own initialization does not end the step)

Error log, device marks and scrub
=================================

Owned by ``ard_errlog`` and ``ard_scrub`` (``rtl/scrub/ard_scrub_regs_pkg.sv``, see
``doc/units/scrub.rst``). Record classes (ELOG_*_INFO[3:0], and the bit of ELOG_IRQ_STATUS /
ELOG_IRQ_ENABLE): 1 CE, 2 ADDR, 3 POISON, 4 UE (decoder), 5 write-buffer SEC-DED single, 6
write-buffer SEC-DED double, 7 parity at the encoder, 8 AXI parity at a port, 9 CA-parity
ALERT_n, 10 write-CRC ALERT_n, 11 command-monitor violation, 12 device marked by its CE counter,
13 missing or extra read-data valid, 14 a device's CE counter crossed the threshold and its mark
was refused because it would leave no margin for detection. Sources (ELOG_*_INFO[5:4]): 0 port read (port and reorder
slot; the AXI ID is not carried to the decoder), 1 RMW read, 2 patrol-scrub read, 3 not a
decoded line. Only classes 1..4 carry an address, syndromes and positions; classes 12 and 14
carry the device; class 8 the port. Records read as 0 until written.

Error log
---------

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x820
     - ELOG_FIRST_ADDR
     - RO
     - 0x00000000
     - expected line address of the first record (the line bits of the address map; at
       server-ddr5 the controller line address of the DDR5 page, [31] subchannel:
       ``doc/units/ddr5.rst``, "Controller line address and commands at server-ddr5")
   * - 0x824
     - ELOG_FIRST_SYN0
     - RO
     - 0x00000000
     - syndromes S1..S4 ([7:0] S1), expected address folded
   * - 0x828
     - ELOG_FIRST_SYN1
     - RO
     - 0x00000000
     - syndromes S5..S8
   * - 0x82C
     - ELOG_FIRST_INFO
     - RO
     - 0x00000000
     - [3:0] class, [5:4] source, [7:6] port, [12:8] device, [13] device valid, [14] last decode of
       the read, [15] a mark was used, [22:16] lowest error code position, [27:24] retry, [28]
       channel (the subchannel at server-ddr5, 0 with one channel), [31] valid
   * - 0x830
     - ELOG_LAST_ADDR
     - RO
     - 0x00000000
     - as ELOG_FIRST_ADDR, latest record
   * - 0x834
     - ELOG_LAST_SYN0
     - RO
     - 0x00000000
     - as ELOG_FIRST_SYN0, latest record
   * - 0x838
     - ELOG_LAST_SYN1
     - RO
     - 0x00000000
     - as ELOG_FIRST_SYN1, latest record
   * - 0x83C
     - ELOG_LAST_INFO
     - RO
     - 0x00000000
     - as ELOG_FIRST_INFO, latest record
   * - 0x840
     - ELOG_OVERFLOW
     - RO
     - 0x00000000
     - [31:0] errors not kept in a record since the clear (saturating)
   * - 0x844
     - ELOG_CTRL
     - WO
     - 0x00000000
     - [0] clear both records and the overflow count
   * - 0x848
     - ELOG_FIRST_ADDR_RX
     - RO
     - 0x00000000
     - reconstructed received line address (ADDR, POISON; else the expected one), in the
       layout of ELOG_FIRST_ADDR
   * - 0x84C
     - ELOG_FIRST_POS0
     - RO
     - 0x00000000
     - error code positions 31..0 (bit p: position p; CB0..CB7 at 0..7, DQi at 8+i, address symbols
       above the data)
   * - 0x850
     - ELOG_FIRST_POS1
     - RO
     - 0x00000000
     - error code positions 63..32
   * - 0x854
     - ELOG_FIRST_POS2
     - RO
     - 0x00000000
     - [11:0] error code positions 75..64
   * - 0x858
     - ELOG_FIRST_TIME
     - RO
     - 0x00000000
     - controller cycle of the record (32-bit, wrapping, from reset)
   * - 0x85C
     - ELOG_FIRST_SRC
     - RO
     - 0x00000000
     - [5:0] reorder slot of a port read, [13:8] read-queue entry
   * - 0x860
     - ELOG_LAST_ADDR_RX
     - RO
     - 0x00000000
     - as ELOG_FIRST_ADDR_RX, latest record
   * - 0x864
     - ELOG_LAST_POS0
     - RO
     - 0x00000000
     - as ELOG_FIRST_POS0, latest record
   * - 0x868
     - ELOG_LAST_POS1
     - RO
     - 0x00000000
     - as ELOG_FIRST_POS1, latest record
   * - 0x86C
     - ELOG_LAST_POS2
     - RO
     - 0x00000000
     - as ELOG_FIRST_POS2, latest record
   * - 0x870
     - ELOG_LAST_TIME
     - RO
     - 0x00000000
     - as ELOG_FIRST_TIME, latest record
   * - 0x874
     - ELOG_LAST_SRC
     - RO
     - 0x00000000
     - as ELOG_FIRST_SRC, latest record
   * - 0x878
     - ELOG_IRQ_STATUS
     - W1C
     - 0x00000000
     - [14:1] one bit per class, set by every error of the class (logged or not)
   * - 0x87C
     - ELOG_IRQ_ENABLE
     - RW
     - 0x00007FFE
     - [14:1] classes whose errors pulse IRQ_ELOG

Device CE counters and marks
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x880
     - DEV_CE_CNT0
     - RO
     - 0x00000000
     - CE counters of devices 0..3 of rank DEV_CE_SEL, 8 bits each ([7:0] device 0), saturating
   * - 0x884
     - DEV_CE_CNT1
     - RO
     - 0x00000000
     - devices 4..7
   * - 0x888
     - DEV_CE_CNT2
     - RO
     - 0x00000000
     - devices 8..11
   * - 0x88C
     - DEV_CE_CNT3
     - RO
     - 0x00000000
     - devices 12..15
   * - 0x890
     - DEV_CE_CNT4
     - RO
     - 0x00000000
     - devices 16..17 (server-rdimm has 18 x4 devices, automotive-x8 5 x8 devices)
   * - 0x894
     - DEV_CE_SEL
     - RW
     - 0x00000000
     - [1:0] rank whose counters DEV_CE_CNT0..4 show
   * - 0x898
     - DEV_CE_LEAK
     - RW
     - 0x00000000
     - [31:0] every counter above 0 loses one every DEV_CE_LEAK x 1024 cycles (0: never)
   * - 0x89C
     - DEV_CE_CTRL
     - WO
     - 0x00000000
     - [0] clear the counters of every rank
   * - 0x8A0
     - DEV_MARK
     - RW
     - 0x00000000
     - [17:0] marked (failed) devices, bit d: device d; software may set or clear marks; a write
       that would leave more marks than the configuration's (two at x4, one at x8) is refused and
       sets DEV_MARK_STATUS[16]; so is a write that adds a device to a set without margin (two
       x4 marks, the x8 mark) while DEV_MARK_CTRL[0] is clear (DEV_MARK_MARGIN[2] too)
   * - 0x8A4
     - DEV_MARK_STATUS
     - RO
     - 0x02000000 / 0x01000000
     - [4:0] device of mark 0, [7] mark 0 valid, [12:8] device of mark 1, [15] mark 1 valid (x4
       only), [16] last DEV_MARK write refused, [17] a threshold crossing found no free mark (both
       cleared by an accepted DEV_MARK write), [27:24] marks of the configuration
   * - 0x8A8
     - DEV_MARK_CTRL
     - RW
     - 0x00000000
     - [0] nomargin_en: a mark set that erases all 8 check symbols (two x4 marks, the x8 mark)
       may be applied, by threshold marking or by DEV_MARK; with 0 it is refused. Clearing the
       bit removes no mark in force
   * - 0x8AC
     - DEV_MARK_MARGIN
     - W1C
     - 0x00000080
     - [0] degraded: a mark set without margin is in force (level, as the decoder applies the
       marks; read-only), [1] refused: threshold marking refused a mark for its margin since
       the last clear (W1C), [2] the last DEV_MARK write was refused for its margin (read-only),
       [7:4] check symbols left for detection, 8 minus the erasures of the applied marks (8, 4
       or 0; read-only), [12:8] device and [17:16] rank of the latest refused crossing,
       [31:24] refused crossings since the last clear, saturating at 255 (cleared with [1])

Scrub and ECC initialization
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x940
     - SCRUB_CTRL
     - RW
     - 0x00000000
     - [0] patrol scrub on, [1] one pass only (the unit clears [0] at the end of the pass), [2]
       write UE lines back poisoned (else left as they are), [3] rate from SCRUB_PASS_TIME (else
       SCRUB_INTERVAL)
   * - 0x944
     - SCRUB_INTERVAL
     - RW
     - 0x00010000
     - [31:0] cycles between patrol-scrub reads
   * - 0x948
     - SCRUB_STATUS
     - RO
     - 0x00000000
     - [31:0] completed patrol passes
   * - 0x94C
     - SCRUB_START
     - RW
     - 0x00000000
     - line address of the first corner of the range ([6:0] column, [24:7] row, [28:25] bank {BG,
       BA}; rank bits ignored)
   * - 0x950
     - SCRUB_END
     - RW
     - 0x1FFFFFFF
     - line address of the last corner of the range (same fields)
   * - 0x954
     - SCRUB_RANKS
     - RW
     - 0x0000000F
     - [3:0] ranks walked (populated ranks only)
   * - 0x958
     - SCRUB_INFO
     - RO
     - 0x00000000
     - [0] patrol running, [1] pass end pending, [2] ECC initialization busy, [3] ECC initialization
       done (cleared by the next start), [4] patrol lines in flight, [5] write-back entries full
   * - 0x95C
     - SCRUB_CUR
     - RO
     - 0x00000000
     - line address at the walker (next patrol read or fill line)
   * - 0x960
     - SCRUB_WB_CNT
     - RO
     - 0x00000000
     - [15:0] write-backs granted, [31:16] write-backs dropped for a newer write (saturating)
   * - 0x964
     - SCRUB_ERR_CNT
     - RO
     - 0x00000000
     - [15:0] CE lines, [31:16] UE lines found by the patrol (saturating)
   * - 0x968
     - ECC_INIT_CTRL
     - WO
     - 0x00000000
     - [0] start the ECC initialization fill of the range SCRUB_START .. SCRUB_END, SCRUB_RANKS
   * - 0x96C
     - SCRUB_PASS_TIME
     - RW
     - 0x00000000
     - [31:0] time of one pass in units of 65,536 cycles (with SCRUB_CTRL[3]; 0: no read); the unit
       spreads the lines of the range evenly over it, at most one read per two cycles
   * - 0x970
     - SCRUB_DEMAND_CNT
     - RO
     - 0x00000000
     - [15:0] demand-scrub write-backs scheduled, [31:16] skipped for want of a free entry
       (saturating)

Command monitor, ALERT_n and replay
===================================

Owned by ``ard_cim`` (``rtl/cim/ard_cim_regs_pkg.sv``; doc/units/cim.rst). Injection kinds
of ``INJ_CTRL`` used by the monitor: CA parity (3), monitor rule (7), timing-copy parity (8).

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x8C0
     - CIM_CTRL
     - RW
     - 0x00000001
     - [0] checking on, [1] blocking on, [2] no recovery on ALERT_n (pulses counted only), [3] flag
       a PRE to an idle bank
   * - 0x8C4
     - CIM_STATUS
     - W1C
     - 0x00000000
     - [0] violation, [1] command blocked, [2] timing-copy parity error, [3] CA parity alert, [4]
       write-CRC alert, [5] replay gap, [6] alert limit reached, [7] ALERT_n timeout, [8] violation
       after the first (record kept), [9] injection applied
   * - 0x8C8
     - CIM_VIOL_INFO
     - RO
     - 0x00000000
     - first violation while [0] of CIM_STATUS was clear: [3:0] command, [11:4] violated rule
       (doc/units/cim.rst), [13:12] rank, [19:16] bank {BG, BA}, [21:20] phase, [22] column slot,
       [23] blocked, [31] valid
   * - 0x8CC
     - CIM_VIOL_ADDR
     - RO
     - 0x00000000
     - its address in line-address layout: the line of a column command, or rank, BG, BA and row of
       a row command
   * - 0x8D0
     - CIM_VIOL_COUNT
     - RO
     - 0x00000000
     - [31:0] cycles with a violation (saturating)
   * - 0x8D4
     - CIM_BLOCK_COUNT
     - RO
     - 0x00000000
     - [31:0] cycles with a blocked command (saturating)
   * - 0x8D8
     - CIM_STATE
     - RO
     - 0x00000000
     - [2:0] recovery state (0 idle, 1 drain, 2 wait for ALERT_n, 3 PREA, 4 replay, 5 done, 6
       fatal), [12:8] history entries, [23:16] consecutive recoveries
   * - 0x8DC
     - CIM_ALERT_WIN
     - RW
     - 0x000C100C
     - [7:0] CA parity window, [15:8] write-CRC window (cycles before ALERT_n was seen), [23:16]
       ALERT_n pulse length (cycles) from which a pulse is CA parity
   * - 0x8E0
     - CIM_INJ_SEL
     - RW
     - 0x00000000
     - [3:0] command code injected, [11:4] n - 1 (the n-th command of that code), [14:12] field (0
       BA, 1 BG, 2 rank, 3 row, 4 column, 5 command), [15] move the command earlier instead
   * - 0x8E4
     - CIM_INJ_XOR
     - RW
     - 0x00000000
     - [17:0] pattern XORed into the field; [1:0] phases earlier; [5:0] timing-copy parity bit
   * - 0x900
     - ALERT_COUNT
     - RO
     - 0x00000000
     - [31:0] ALERT_n pulses (saturating)
   * - 0x904
     - REPLAY_COUNT
     - RO
     - 0x00000000
     - [31:0] recoveries completed (saturating)
   * - 0x908
     - ALERT_LIMIT
     - RW
     - 0x00000010
     - [7:0] consecutive recoveries before a fatal fault (0: no limit)
   * - 0x90C
     - ALERT_TIMEOUT
     - RW
     - 0x00000400
     - [15:0] cycles of ALERT_n low before a fatal fault
   * - 0x910
     - ALERT_CRC_COUNT
     - RO
     - 0x00000000
     - [31:0] ALERT_n pulses taken as write CRC (saturating)
   * - 0x914
     - REPLAY_WR_COUNT
     - RO
     - 0x00000000
     - [31:0] writes re-pended by recoveries (saturating)
   * - 0x918
     - REPLAY_MNT_COUNT
     - RO
     - 0x00000000
     - [31:0] REF, MRS, ZQ re-issued by recoveries (saturating)
   * - 0x91C
     - REPLAY_GAP_COUNT
     - RO
     - 0x00000000
     - [31:0] recoveries whose window the history did not cover (saturating)
   * - 0x920
     - ALERT_QUIET
     - RW
     - 0x00001000
     - [15:0] cycles without recovery after which recoveries are no longer consecutive

Secure regions and exclusive monitor
====================================

Owned by ``ard_port_regs`` (0xC00-0xCFC; addresses in ``rtl/port/ard_port_regs_pkg.sv``,
behaviour in ``doc/units/port.rst``, "Secure regions", and ``doc/units/arb.rst``, "Exclusive
monitor"). Every port's filter reads the same settings. Permission bits (SEC_CTRL[7:4], region
ATTR[4:1]): [0] secure read, [1] secure write, [2] non-secure read, [3] non-secure write
(AxPROT[1] = 1 is non-secure).

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 22 43

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0xC00
     - SEC_CTRL
     - RW
     - 0x000000F0
     - [0] EN: the filters check requests (0: every request allowed); [1] DECERR: a denied
       request is answered DECERR (0: SLVERR); [7:4] background permissions of an address in no
       region. Writes are ignored once locked.
   * - 0xC04
     - SEC_LOCK
     - WO
     - 0x00000000
     - [0] write 1: SEC_CTRL and every region register ignore writes until reset
   * - 0xC08
     - SEC_STATUS
     - RO
     - 0x00000000
     - [0] locked, [1] a first denial is logged, [2] a latest denial is logged
   * - 0xC0C
     - SEC_DENY_COUNT
     - RO
     - 0x00000000
     - denied requests since reset or the last log clear (saturating)
   * - 0xC10
     - SEC_FIRST_INFO
     - RO
     - 0x00000000
     - first denial since reset or the last log clear: [15:0] AxID, [17:16] port, [18] write,
       [22:20] AxPROT, [31] valid
   * - 0xC14
     - SEC_FIRST_ADDR_LO
     - RO
     - 0x00000000
     - its AxADDR[31:0]
   * - 0xC18
     - SEC_FIRST_ADDR_HI
     - RO
     - 0x00000000
     - [7:0] its AxADDR[39:32]
   * - 0xC1C
     - SEC_LOG_CTRL
     - WO
     - 0x00000000
     - [0] write 1: log records and SEC_DENY_COUNT to 0; [1] write 1: EXCL_PASS_COUNT and
       EXCL_FAIL_COUNT to 0 (an event in the same cycle counts after the clear)
   * - 0xC20
     - SEC_LAST_INFO
     - RO
     - 0x00000000
     - latest denial, fields as SEC_FIRST_INFO
   * - 0xC24
     - SEC_LAST_ADDR_LO
     - RO
     - 0x00000000
     - its AxADDR[31:0]
   * - 0xC28
     - SEC_LAST_ADDR_HI
     - RO
     - 0x00000000
     - [7:0] its AxADDR[39:32]
   * - 0xC30
     - EXCL_PASS_COUNT
     - RO
     - 0x00000000
     - exclusive writes answered EXOKAY (written), saturating
   * - 0xC34
     - EXCL_FAIL_COUNT
     - RO
     - 0x00000000
     - exclusive writes answered OKAY (not written), saturating
   * - 0xC80 + 16 r
     - SEC_RGN<r>_BASE
     - RW
     - 0x00000000
     - [27:0] first 4 KB page of region r (AxADDR[39:12]), r = 0 to 7
   * - 0xC84 + 16 r
     - SEC_RGN<r>_LIMIT
     - RW
     - 0x00000000
     - [27:0] last 4 KB page of region r (inclusive; below BASE: the region is empty)
   * - 0xC88 + 16 r
     - SEC_RGN<r>_ATTR
     - RW
     - 0x00000000
     - [0] enable, [4:1] permissions, [11:8] port mask (bit p: the region applies to port p;
       bits of ports the configuration does not have read 0)

Regions: 8 at server-rdimm, 4 at automotive-x8; the registers of regions 4 to 7 read 0 and ignore
writes at automotive-x8. For a request of port *p*, the lowest-numbered enabled region whose
port mask has bit *p* and which holds the request's 4 KB page gives the permission; with none,
SEC_CTRL's background does. A denied request has no DRAM access; reads return zero data. Every
denial counts, updates the latest record (and the first, when none is held), pulses
IRQ_STATUS[16] (SEC_DENY) and fault source 27 (sec_deny). When several ports are denied in the
same cycle, reads come before writes and lower ports before higher ones in the log.

What was run
============

The reset values on this page are printed from the register-map package by a scratch program
(both configurations) and checked through APB reads by the scratch register testbench described
in ``doc/units/regs.rst``.

The offsets, access types and reset values of every mapped address from 0x040 on were compared
with the register packages (``reg_access``, ``cfg_read`` of ``csr_cfg_default`` for the
configuration registers, ``<unit>_reg_reset`` for the unit registers) by a scratch Verilator
program, for both configurations: they agree, except for two status registers whose reset value
comes from the unit's read multiplexer while the package's reset function gives 0: INIT_STATUS
(busy until the list is done) and DEV_MARK_STATUS (the number of marks of the configuration in
[27:24]). Those two values are read from the RTL, not simulated. The page builds with docutils
without warnings.

The secure-region and exclusive-monitor registers (0xC00-0xCFC) were added after that scratch
comparison and are not part of it; their offsets are compared with the header by the
``sw_driver`` test, and their access types and reset values are checked by the ``regs`` test
(see ``doc/testplan.rst`` for which runs were made).
