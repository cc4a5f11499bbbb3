==========================
Arbor-DDRC architecture
==========================

Arbor-DDRC is a DDR4-3200 memory controller with N AXI4 ports, an APB4 register interface and a
DFI 1:4 PHY interface, for 72-bit (or 40-bit) ECC channels of up to four ranks. Its data code is
a shortened Reed-Solomon code over GF(2^8) into which the line address is folded, so that a
read or write of the wrong line is detected without extra storage or pins (the eDECC mechanism of
"All-Inclusive ECC: Thorough End-to-End Protection for Reliable Computer Memory", ISCA 2016,
Section IV-A). This page is the block-level specification; each unit has a page in
``doc/units/``.

Configurations
==============

Every module takes one parameter ``CFG`` of type ``ard_pkg::cfg_t``. Two parameter sets ship:

================================  ==================  ==================
parameter                         server-rdimm        automotive-x8
================================  ==================  ==================
AXI ports x data width            4 x 256             2 x 128
channel pins (data + check)       72 (64 + 8), x4     40 (32 + 8), x8
ranks, banks, bank groups         4, 16, 4            1, 16, 4
line (one BL8 burst of DQ pins)   64 B                32 B
RS code length, data symbols      76, 64              44, 32
read / write queue entries        64 / 64             8 / 8
reads / writes outstanding/port   64 / 32             8 / 8
reorder-buffer slots per port     64                  16
================================  ==================  ==================

The top wrappers ``ard_ddrc_server_rdimm`` and ``ard_ddrc_automotive_x8`` fix ``CFG``.
``ard_pkg::cfg_ok`` is checked at elaboration in every module.

Clocks and resets
=================

* ``i_aclk[p]`` per AXI port (500 MHz), ``i_clk`` for the controller and the DFI (400 MHz),
  ``i_pclk`` for APB (100 MHz); all asynchronous to each other.
* Only the AXI channel FIFOs are in the port domains and only the APB slave is in the APB
  domain. Address decode, the register file and everything else run on ``i_clk``.
* Crossings use the common cells only: ``ard_async_fifo`` (gray pointers) for the AXI channels,
  ``ard_bundle_cdc`` for APB accesses and their responses, ``ard_sync`` for levels.
* Each domain has an active-low reset input synchronized by ``ard_rst_sync``; every flop uses a
  synchronous active-low reset. Control state is reset; datapath registers have enables and are
  not reset.

Units
=====

============  ===================  ===========================================================
folder        module               role
============  ===================  ===========================================================
rtl/pkg       ard_*_pkg            types, widths, configurations, GF(2^8), register types
rtl/common    ard_* cells          FIFOs, synchronizers, CDC, RAM wrappers, arbiters, SEC-DED
rtl/port      ard_port             AXI4 slave, address map, burst split, reorder buffer, R/B
rtl/arb       ard_arb              one grant per cycle, QoS, CAM, forwarding, merging, hazards
rtl/queue     ard_rdq, ard_wrq     queue entries, row-hit tags, age, starvation, reservations
rtl/sched     ard_sched            FR-FCFS pick of one row and one column command per cycle
rtl/sched     ard_dfi_cmd          DFI command phases, CA parity, CKE, ODT, rddata_en
rtl/timing    ard_timing           DDR4 timing counters in nCK
rtl/ecc       ard_ecc_enc/_syn     RS encoder, syndrome fast path
rtl/wrpath    ard_wrpath           write buffer, merges, RMW merge, encoder, CRC, DFI packing
rtl/rdret     ard_rdret            read capture, syndromes, reorder fill, retry, credits
rtl/regs      ard_regs             APB4 slave, register file, counters, interrupt
rtl/top       ard_channel          back end of one channel: queues to DFI, read return, scrub
rtl/top       ard_ddrc             top level and the configuration wrappers
============  ===================  ===========================================================

Every unit of the DDR4 configurations is built; what is not built or weak stands in README.md,
"Known issues", and in the unit pages. Of server-ddr5, the DDR5 codeword cells (``rtl/ecc``,
``*_ddr5``) and the DDR5 DFI command stage (``ard_dfi_cmd_ddr5``) are built and unit-tested;
no top level instantiates them yet.

The line and the codeword
=========================

Line address (32 bits, the DRAM coordinates of one BL8 burst, ``ard_pkg::line_addr_t``):
``[6:0]`` column C9..C3, ``[24:7]`` row, ``[26:25]`` BA, ``[28:27]`` BG, ``[30:29]`` rank,
``[31]`` reserved (0).

Line data layout: line bit ``beat * NUM_DQ + dq`` is pin DQ\ *dq* on beat *beat* of the burst.
AXI byte *k* of a line is line bits ``8k+7..8k``.

Code: GF(2^8) with primitive polynomial x^8+x^4+x^3+x^2+1 (0x11D), primitive element alpha = x,
generator g(x) = (x - alpha^1)(x - alpha^2)...(x - alpha^8). Shortened systematic RS(255,247),
length ``CODE_N`` = NUM_DQ + 12. The symbol of a pin is its 8 beats, bit *b* = beat *b*.
Positions (powers of x): check symbols CB7..CB0 at 7..0, DQ\ *i* at 8+i, address bytes A0..A3
(A0 = line address bits 7:0) at NUM_DQ+8 .. NUM_DQ+11. Address symbols are never transmitted.
Highest position first, this is the message order of a standard systematic RS(n, n-8) encoder
(the galois package's ``ReedSolomon(255, 247, field=GF(2**8, irreducible_poly=0x11D), c=1)``
applied to messages of n - 8 symbols, which is the shortened code), with the check symbols the
remainder of m(x) x^8 mod g(x). Device *d* covers pins
``DEV_W*d .. DEV_W*d+DEV_W-1`` of the pin order DQ0..DQn-1, CB0..CB7.

Poison: a line known to be bad is written with the bitwise complement of its address folded
in; a read that reconstructs exactly the complemented address reports POISON.

Decode tiers: (1) syndromes with the expected address folded in, in the capture stage beside
the data move (a clean line adds no cycle); (2) erasure path for a marked device; (3) slow path
(key equation, Chien search, Forney), both in ``ard_ecc_dec`` (doc/units/ecc.rst).

DDR5 line and codewords (server-ddr5)
-------------------------------------

At server-ddr5 a line is one BL16 burst of one 40-bit subchannel (32 DQ + 8 CB pins, x4
devices): 64 bytes, line bit ``beat * 32 + dq`` for beats 0..15. It carries two codewords of
the 32-data-pin code shape (RS(44, 36), positions as above with NUM_DQ = 32): codeword 0 is
beats 0-7 (line bits 255:0 and the check pins' beats 0-7), codeword 1 is beats 8-15 (line
bits 511:256 and the check pins' beats 8-15). Device *d* is pins 4d..4d+3 in both.

DDR5 line address (32 bits, ``ard_ddr5_pkg::ddr5_line_addr_t``; the fold layout constants
``DDR5_CW_*`` are in ``ard_ecc_pkg``): ``[6:0]`` column C10..C4 (C3..C0 are zero for BL16),
``[23:7]`` row R16..R0, ``[25:24]`` BA, ``[28:26]`` BG, ``[29]`` rank, ``[30]`` subchannel,
``[31]`` half index, 0 in a line address. Codeword *h* folds the line address with *h* in bit
31 (complemented for a poisoned line), so the subchannel bit and the half index sit in the
address symbol A3 of both codewords: a line read from the other subchannel (bit 30) and a half
read in the place of the other (bit 31) are address errors (ADDR) with the received address
reconstructed. Decision: the architecture fixes the field list (rank, bank group, bank, row,
column, subchannel, half index in the top bit) but not the widths; with one rank bit (two
ranks), 3 bank-group and 2 bank bits and the 7 column bits of a BL16 burst, 17 row bits are
left, which addresses devices up to 32 Gb (x4: R0-R16). A device with R17 (64 Gb) needs another
layout and is not supported by this configuration. The subchannel bit folded is the one of the
line address as the address map produced it, so a line that the arbiter sends to the wrong
subchannel is detected on its read as well as a data path that crosses the subchannels.

Line class: the worse of its two codewords' in the order CLEAN < CE < POISON < ADDR < UE
(``ard_ecc_pkg::err_class_rank``): ADDR and UE rank above POISON because they are retried, so
a line whose codewords disagree is read again before it is answered. The codec cells are those
of the DDR4 configurations, one codeword each (doc/units/ecc.rst, "DDR5 codeword").

Request flow and ordering
=========================

Ports
-----
``ard_port`` accepts AR/AW only while its transaction table has room, maps the address (bit
selection per line-address bit, BG and rank XOR hashing with row-bit masks, mapped window
with DECERR outside it), splits INCR, WRAP and FIXED bursts into lines in transaction order and
assembles W beats into lines with a byte mask and byte parity. AXI address parity (one even
parity bit per byte of AxADDR) is checked at decode: a read with an address parity error is
answered SLVERR without a DRAM access; a write is written poisoned and answered SLVERR. A W
data parity error poisons its line and answers SLVERR. Exclusive accesses (AxLOCK) are
checked against the AXI exclusive rules at decode (a break: SLVERR, no DRAM access) and served
by the arbiter's exclusive monitor: EXOKAY for the clean beats of an exclusive read and for a
passing exclusive write, OKAY with nothing written for a failing one (``doc/units/port.rst``,
"Exclusive accesses"; ``doc/units/arb.rst``, "Exclusive monitor"). Each line request carries
even parity over each byte of its line address, generated after the map and checked where the
address is folded.

Reorder buffer: per port, ``ROB_SLOTS`` line slots in the controller domain, allocated from a
free list before a line request leaves the port. Deadlock freedom rests on three rules:
(1) slot allocation finishes one transaction before it starts the next; (2) a transaction may
start its R stream only when it is its port's oldest, or when all its lines hold slots;
(3) once started it runs to RLAST without interleaving. Same-ID transactions return in order;
different IDs may return out of order.

B responses are posted: B is sent when every line of the write has been accepted by the
arbiter (accepted = inserted into or merged in the write queue and visible to the CAM).

Arbiter and CAM
---------------
``ard_arb`` grants one line request per cycle over all ports. Its grant order is the memory
order for overlapping lines. Priority: effective QoS (AxQOS plus the port priority plus one
step per ``aging_step`` cycles waited) with per-port credits (a port without credit drops to
the lowest priority but is still served when nothing else waits), round robin among equals.

Every granted line is compared with all valid read- and write-queue entries and with the
requests still in the arbiter's own pipeline (bypass), then:

* read, a same-line write entry exists: forwarded from the write buffer of the youngest such
  entry (no DRAM access), once that entry is whole; until then the forward waits in the
  arbiter;
* read, otherwise: inserted into the read queue;
* write, the youngest same-line write entry is unissued and has no pending forward: merged into
  it (newer bytes win);
* write, otherwise: a new write entry. Its ``rd_wait`` vector holds every valid same-line read
  entry and its ``wr_wait`` vector every older same-line write entry; it may not issue until
  both are clear (bits clear on the older entry's retire). It supersedes the previous youngest
  entry of its line.

Merge safety (hold protocol): the scheduler could pick an entry in the two cycles between the
arbiter's CAM compare and its merge decision. The arbiter therefore raises ``o_wq_hold[k]``
(registered) as soon as its compare stage finds a same-line candidate *k*, takes the merge
decision at least one cycle later using ``i_wq_issued`` (which already includes the issue in
the scheduler's output register), and keeps the hold until the write buffer has completed the
merge operation. The write queue masks held entries from the scheduler. A forward request for
entry *k* is sent only after every write-buffer operation for *k* has completed.

Credits: the arbiter holds ``WBUF_OP_CREDITS`` credits for write-buffer operations and
``FWD_CREDITS`` for forwarding requests; ``ard_wrpath`` returns one per done pulse.

Queues
------
``ard_rdq`` and ``ard_wrq`` hold entries in flops. A read entry stays until its data is decoded
(pending, issued, retry); a write entry until its replay window has passed (pending, issued,
retiring: ``wr_retire_dly`` cycles after issue, and never while a forward from it is pending).
Write entry *i* owns write-buffer line *i*. Row-hit tags: on every ACT, PRE, PREA or
auto-precharge broadcast the queues update the hit bit of every entry of that bank in one cycle,
so the scheduler never compares row addresses. Read-queue entries reserved for RMW and scrub
reads (``rsv_rmw``, ``rsv_scrub``, at least one each) are enforced at insertion, so partial
writes cannot deadlock against a full read queue. A partial write entry (not whole) requests
its RMW read once its ``wr_wait`` vector is clear; the corrected old line is merged by the write
path under the inverse of the byte mask and the entry becomes whole.

Command path
============

The scheduler is a two-stage pipeline. Stage 1 (cycle *c*) forms per-bank eligibility from the
bank state, per-bank summaries of the queues (pending hits, starved entries) and the timing
engine's answers; stage 2 (cycle *c+1*) applies the previous pick per bank, combines each
entry's own state (pending, row-hit tag) with one lookup of its bank's bits, picks with the
queues' age matrices and registers one row command and one column command into ``o_row_cmd`` /
``o_col_cmd`` (cycle *c+2*), each with its DFI phase, never the same phase. ``ard_dfi_cmd``
registers them onto the DFI in cycle *c+3*. A queued entry visible in *c+1* is picked in that
cycle; an idle read row hit is taken straight from its queue insert into the output register
(idle fast path, see doc/units/sched.rst).

Timing contract: ``ard_timing`` absorbs ``o_row_cmd`` / ``o_col_cmd`` every cycle. Its answer in
cycle *c* (earliest legal phase, or blocked, per bank and command class, and per rank for the
rank-level commands) is valid for a command that will appear in ``o_row_cmd`` / ``o_col_cmd``
in cycle *c+2*, and reflects every command that appeared there up to cycle *c-1*. The scheduler
itself accounts for the two commands still in flight (the one in its output register and the
one it is picking). Counters are in nCK and advance by four per cycle, so a constraint resolves
to a phase.

Priority: starved (waiting more than ``starve_cap`` cycles) oldest first, then QoS urgency, then
row hits, then age. Reads and writes are batched: a write batch starts when the write queue
reaches ``wr_hi_wm`` (or no read waits) and ends at ``wr_lo_wm`` (or when no write waits), with
minimum batch sizes. Adaptive page policy: per bank, a column command is issued with
auto-precharge (or the row is closed early) when no hit for the row is pending and the bank's
recent hit history predicts a miss; open-page and closed-page are selectable. Gear-down mode
puts commands on even nCK only (phases 0 and 2).

Maintenance commands (refresh, ZQ, mode registers, power-down, self-refresh, recovery PREA)
arrive on ``NUM_MNT`` request ports, share the row-command slot and are acknowledged when they
are in ``o_row_cmd``.

Read credits: the scheduler holds ``RD_RET_CREDITS`` credits and spends one per read issued;
``ard_rdret`` returns one per line it has passed on, so DFI read data is never backpressured.

Data paths
==========

Write path: write-buffer line *i* belongs to write entry *i*; rows hold data, byte mask, byte
parity and SEC-DED (72,64) check bits per 64-bit word, in a 1R1W RAM. For every WR or WRA in
the scheduler's output register, the line is read, corrected, checked against its byte parity,
encoded with the folded line address (complemented if the line is poisoned or its parity
failed) and, with write CRC on, extended by the two DDR4 CRC beats; the packer puts the 8 (10)
beats on the DFI from the WR's phase plus ``tphy_wrlat``, across cycle boundaries. The RAM read
port serves DFI write data first, then merges, then forwards.

Read return path: for every RD or RDA, a tag enters the capture FIFO; the 8 beats are taken
``trddata_en + tphy_rdlat`` phases after the RD's phase and checked against
``dfi_rddata_valid`` (a missing or extra valid is a fault). Syndromes are computed beside the
data move. Clean lines go to their reorder slot (port reads) or to the RMW merge; others are
retried (ADDR, UE) up to ``retry_max`` times with a forced row reopen, then answered SLVERR.

DFI conventions
===============

* Four phases per controller cycle, phase 0 first; one nCK per phase.
* Commands: per phase ``dfi_address[17:0]`` (A16..A14 double as RAS_n, CAS_n, WE_n and are
  also given on ``dfi_ras_n``, ``dfi_cas_n``, ``dfi_we_n``), ``dfi_bank``, ``dfi_bg``,
  ``dfi_act_n``, ``dfi_cs_n`` per rank, ``dfi_cke`` and ``dfi_odt`` per rank, ``dfi_reset_n``,
  ``dfi_parity_in`` (even CA parity).
* Data: ``dfi_wrdata`` / ``dfi_rddata`` bit ``(2p + b) * NUM_PINS + pin`` is beat 2p+b of pin
  *pin* on phase *p*; pins DQ0..DQn-1 then CB0..CB7. ``dfi_wrdata_en[p]``,
  ``dfi_rddata_en[p]`` and ``dfi_rddata_valid[p]`` are per phase.
* Latencies in phases: ``dfi_wrdata_en`` and its data are ``tphy_wrlat`` phases after the WR
  phase (tphy_wrdata = 0); ``dfi_rddata_en`` is ``trddata_en`` phases after the RD phase;
  ``dfi_rddata_valid`` with the data ``tphy_rdlat`` phases after ``dfi_rddata_en``. The test plan's
  PHY adds 2 nCK in each direction: tphy_wrlat = WL - 2, trddata_en = RL - 2.

Latency budget
==============

Idle row-hit read of a clean line, AR handshake to the first R beat, less the PHY read latency
(DFI RD command to the first ``dfi_rddata_valid`` phase), in controller cycles (2.5 ns); target
at most 12. Per unit, as built (the AXI port clock at 2 ns makes the crossings fractional):

==============================================  ======  ============================================
step                                            cycles  unit
==============================================  ======  ============================================
AR channel crossing (write pointer register,    2-2.5   ``ard_async_fifo`` in ``ard_port``
2-flop synchronizer; the empty flag is the
compare of two registers, not a register)
burst decode, address map, line request         1       ``ard_port_rd`` (registered request)
register
grant, idle bypass of the CAM, read-queue       1       ``ard_arb`` (compare stage register)
insert
idle fast path into the command register        1       ``ard_sched`` (``o_col_cmd``)
DFI command output register                     1       ``ard_dfi_cmd``
*PHY read latency (not counted)*                --      trddata_en + tphy_rdlat phases
capture and syndromes                           1       ``ard_rdret`` (capture register)
reorder-buffer bypass to the R FIFO             1       ``ard_port_rob`` (output register)
R channel crossing and output                   1.5-2   ``ard_async_fifo`` in ``ard_port``
==============================================  ======  ============================================

Measured by ``perf_idle_lat`` (server-rdimm, the test plan's timing set, refresh on with none
due, open-page policy, 2 ns port clock and 2.5 ns controller clock; tree ``35a69b1``,
``dv/run_tests.py --tier ci --only top.server_rdimm.perf_idle_lat``, seed 1): AR handshake to
the DFI RD command 6.18 cycles, first read-valid phase to the first R beat 3.62 cycles; in total
9.80 cycles beyond the PHY read latency on each of the four reads (10 rounded up, target 12) at
the test's port-clock phase. Each crossing takes the write-pointer register and the two
synchronizer stages; the empty flag is the compare of the read-pointer register with the
synchronizer's last stage, so it adds no cycle. A corrected line (one pin fault on the read,
slow path) is answered OKAY with the corrected data 18 cycles (rounded up, target 20) beyond
the PHY read latency.

Errors and reactions
====================

Fault sources are fields of ``fault_src_t`` with a reset severity (``doc/registers.rst``,
"Fault collector"); a fatal one enters the fail-safe state (``doc/units/safety.rst``,
"Fail-safe"). Read reactions are the read return path's (``doc/units/rdret.rst``, "Output
actions"); a retry sends the read back to its queue, which reissues it with a row reopen.

==========================================  ======================================================
event                                       reaction (fault source, reset severity)
==========================================  ======================================================
CE: corrected line (erasures or slow path)  OKAY with the corrected data (RMW: merged; scrub
                                            write-back: ``doc/units/scrub.rst``); the device's
                                            CE counter; ``ecc_ce`` (CE)
ADDR: error in the address positions        retried ``retry_max`` times, then SLVERR (RMW: line
                                            written poisoned); ``ecc_addr`` (UE) on every ADDR
                                            decode, ``ecc_ue`` (UE) with the SLVERR
UE: uncorrectable line                      retried ``retry_max`` times, then SLVERR (RMW: line
                                            written poisoned); ``ecc_ue`` (UE) with the SLVERR
POISON: a line written poisoned             SLVERR at once, no retry; ``ecc_poison`` and
                                            ``ecc_ue`` (UE)
missing ``dfi_rddata_valid``                ``rd_valid`` (UE); the read retried ``retry_max``
                                            times (its own count), then SLVERR (RMW: line
                                            written poisoned)
extra ``dfi_rddata_valid``                  ``rd_valid`` (UE) only
AXI address parity error                    read: SLVERR, no DRAM access; write: poisoned,
                                            SLVERR; ``port_par`` (UE)
W data parity error                         line written poisoned, B = SLVERR; ``port_par`` (UE)
write-buffer SEC-DED single / double        corrected, ``wbuf_ce`` (CE) / line written poisoned,
                                            ``wbuf_ue`` (UE)
parity mismatch at the encoder              line written poisoned, ``enc_par`` (UE)
CA parity or write-CRC ALERT_n              recovery (``doc/units/cim.rst``, "Recovery"): halt,
                                            PREA of every rank, the window's writes re-pended
                                            and its REF, MRS and ZQ re-issued (a read that
                                            the DRAM ignored: a missing valid); ``ca_alert``
                                            / ``crc_alert`` (CE)
monitor rule violation                      flagged; with blocking on, a deselect in its place
                                            and the recovery; ``cim_viol`` (UE)
unmapped address                            DECERR, no DRAM access
==========================================  ======================================================
