=======================
Write path (rtl/wrpath)
=======================

Function
========

``ard_wrpath`` holds the write buffer (row *i* belongs to write-queue entry *i*), applies the
arbiter's write-buffer operations and the RMW merges, serves forwarding reads, and turns every
issued WR/WRA into DFI write data: SEC-DED correction, byte-parity and address-parity checks,
RS encoding with the folded line address, optional DDR4 write CRC and placement on the DFI
phases.

============================  ==============================================================
module                        role
============================  ==============================================================
``ard_wrpath``                RAM, row codec, read-port priority, operation FIFO, RMW buffer,
                              merge pipeline, per-row flops, write-buffer injection, events
``ard_wrpath_fwd``            forwarding request FIFO, forwarding reads, parity check, output
                              FIFO
``ard_wrpath_wdata``          write-command delay FIFO, corrected row, encoder, parity checks,
                              poison, injection, CRC, DFI packer and output register (DDR4)
``ard_wrpath_wdata_ddr5``     the same for a BL16 burst of two codewords over two cycles
                              (DDR5, doc/units/dpath_ddr5.rst)
``ard_wrpath_row_enc/_dec``   SEC-DED (72,64) over every 64-bit word of a row
``ard_wrpath_crc``            DDR4 write CRC of one device
============================  ==============================================================

Storage
=======

One ``ard_ram_1r1w`` of ``WRQ_DEPTH`` rows. A row is the line data, then {byte parity, byte
mask}, then one SEC-DED check byte per 64-bit word: the mask and parity are protected like the
data (server-rdimm: 8 data words + 2 metadata words, 720 bits; automotive-x8: 4 + 1, 360 bits).
Bytes outside the mask of a new line are written as zero. Per row in flops: ``row_valid``
(set by a new line, cleared by ``i_retire_*``), ``row_poison`` and the line-address parity
(both set by the new line; merges, RMW merges and writes can only add poison).

Read-port priority: DFI write data, then merges and RMW merges, then forwards. There is one row
decoder on the RAM output; the pipeline that issued the read takes its result.

Interfaces and handshakes
=========================

* Operations (``i_op_*``): FIFO of ``WBUF_OP_CREDITS`` entries; the arbiter's credits mean it
  never refuses (asserted). ``o_op_done`` pulses once per operation, in order, in the cycle after
  the RAM write.
* RMW lines (``i_rmw_*``, valid/ready): a one-line buffer, ``o_rmw_ready`` = buffer empty. The
  RMW line of an entry arrives after the entry's new-line operation is written (its DRAM read is
  issued after the queue insert); asserted through ``row_valid``.
* ``o_whole_set_*``: pulses in the cycle after the RAM write of a merge or RMW merge that makes
  a partial line's mask all ones.
* Forwarding requests (``i_fwd_*``): FIFO of ``FWD_CREDITS`` entries (never refuses, asserted).
  Forwarded lines leave through a 3-entry FIFO (valid/ready, stable while not taken, asserted);
  ``o_fwd_done`` pulses the cycle after ard_rdret takes the line. ``o_fwd_line_err`` = row
  poisoned, SEC-DED double error, or byte-parity mismatch of the corrected line.
* ``i_col_cmd``: WR/WRA with ``qidx`` = row and ``addr`` = line address.
* Events (registered pulses): ``o_wbuf_ce`` / ``o_wbuf_ue`` per row read with a corrected single
  / a double error (any reader); ``o_enc_par_err`` per write whose byte parity or address parity
  failed; ``o_wr_beats`` = data beats of the output cycle (CRC beats not counted).

Merge pipeline
==============

========  ==================================================================================
stage     what happens
========  ==================================================================================
A (t)     pick the RMW buffer, else the FIFO head; read the row (merge, RMW) unless a write
          read holds the port; a row with an operation in stage B or W waits
B (t+1)   correct the row; merge byte by byte: merge = incoming byte where the incoming mask
          is set (newer bytes win), RMW = DRAM byte where the stored mask is clear (its parity
          recomputed), new line = incoming bytes and zero; register row, poison, whole
W (t+2)   SEC-DED encode, RAM write, per-row flop update; ``o_op_done`` / ``o_whole_set`` t+3
========  ==================================================================================

Same-row ordering: the RAM returns old data for a read in the cycle of the write, so an
operation on a row in stage B or W stalls in stage A until that row is written (no bypass). A
double error in the stored row poisons the line; the RMW flag ``i_rmw_ue`` does too.

Forwarding pipeline
===================

Read when neither the write data nor the merge pipeline uses the port and the output FIFO has
room for every line in flight; correct (t+1); byte-parity check and push (t+2). Up to three
forwards per four cycles when the port is idle.

Write data pipeline
===================

A WR/WRA in ``i_col_cmd`` in cycle *c* is on the DFI in *c+1* at phase *ph*. Its first data
phase is ``lat = ph + tphy_wrlat`` phases after the start of *c+1*: cycle ``T = c+1+lat/4``,
phase ``sp = lat%4`` (shifts on the registered setting; no divider). The pipeline from the RAM
read to the output register is four cycles, so the row is read in cycle ``R = T-4``. Commands
with ``R > c`` wait in a 16-entry delay FIFO stamped with R (5-bit cycle counter); a command
with ``R = c`` reads directly. Distinct bursts have distinct T, so two writes never want the
port in one cycle (asserted).

========  ==================================================================================
stage     what happens
========  ==================================================================================
A (R)     RAM read; line-address parity of the command's address against the stored parity;
          stored poison; injection armed for this write
B (R+1)   corrected row registered (data, parity, mask); SEC-DED double error adds poison
C (R+2)   RS check symbols (``ard_ecc_enc``, one registered stage) over the data with the line
          address (``i_ecc.addr_fold_en``; an address injection XORs into it); byte parity of
          the corrected data against the stored parity
D (R+3)   poison: check symbols XOR the code of the all-ones address (by linearity this is the
          code of the complemented address); pin or device injection; CRC per device; phases
          ``sp..3`` of cycle T into the output register, phases of T+1 into the spill register
T         output register on the DFI: the new burst's phases OR the previous burst's spill
========  ==================================================================================

Poisoning at the encoder (stored poison, SEC-DED double error, byte-parity or address-parity
mismatch) sets the row's poison flop too, so a later forward of the row reports the error and a
replayed write writes the same codeword. With folding off, a poisoned line is written with the
all-ones address folded (the complement of the zero address).

Data layout: beat *j* of the burst (0..7 data, 8..9 CRC) is on phase ``sp + j/2`` (wrapping
into the next cycle), ``dfi_wrdata`` bit ``(2*phase + j%2)*NUM_PINS + pin``; pins DQ0..DQn-1 then
CB0..CB7, where CB *k* beat *b* is bit *b* of check symbol *k*. ``o_dfi_wrdata_en`` and
``o_dfi_wrdata_cs_n`` (target rank low) cover the 4 (5 with CRC) phases. Bursts may abut at the
full rate: a WR every cycle without CRC, every 5 phases with CRC. A new burst landing on a phase
of the previous burst's spill is asserted (DFI overrun).

Latency: the smallest supported ``tphy_wrlat`` is **12** phases (``R = c`` for a WR on phase 0);
the largest is 72 (delay FIFO of 15 cycles). A write issued with ``tphy_wrlat`` outside 12..72
fails an assertion. The test plan's 14 (CWL 16) works, as do all values in between.

Write CRC
=========

The JEDEC DDR4 SDRAM standard, section "Write CRC" (CRC polynomial and logic equation; CRC data
bit mapping for x4 and x8 devices, BL8): CRC-8 with polynomial x^8+x^2+x+1 and initial value
zero over 72 input bits D[71:0] with D[71] the first serial bit. Pin *i* of the device on beat
*t* is D[8i+t]; the other inputs are ones (D[71:32] on x4; the DBI/DM lane D[71:64] on x8, DBI
and DM being off). x4: beat 8 carries CRC0..3 on pins 0..3, beat 9 CRC4..7; x8: beat 8 carries
CRC0..7 and beat 9 all ones. ``ard_wrpath_crc`` computes each CRC bit as one XOR tree from the
columns x^(i+8) mod P(x), computed at elaboration, plus the constant of the inputs held at one.
The CRC covers the beats as sent (after injection). Write CRC is taken per write from
``i_dfi.wr_crc_en`` when the WR is issued.

Diagnostic injection
====================

``i_inject`` fields as stored by the register file; with ``en`` set, each write read from the
buffer is corrupted (kinds 0, 1, 2 and 4) or each row written into the buffer (kind 5);
with ``once``,
only the first one after ``en`` rises. ``kind``:

=====  ======================================================================================
kind   effect on the written codeword
=====  ======================================================================================
0      pin: XOR ``pattern[b]`` onto beat *b* of pin ``pin`` (0..NUM_DQ-1 data, then CB0..CB7),
       after encoding and before the CRC (the device stores the corrupted symbol)
1      device: the same on every pin of device ``device``
2      folded address: XOR ``pattern`` onto address byte ``pin[1:0]`` of the folded address
       (no effect with folding off); a read at the true address sees an address error
4      write CRC: XOR ``pattern`` onto the CRC of device ``device`` (x4: bits 0..3 beat 8,
       4..7 beat 9; x8: beat 8); the device raises ALERT_n
5      write-buffer bits: XOR ``pattern`` onto data byte ``pin`` of the next row written into
       the write buffer, after its SEC-DED check bits are formed (one bit set: a corrected
       error on every read of the row; two bits in one 64-bit word: a double error, the line
       is written poisoned)
=====  ======================================================================================

Other kinds (3, 6, 7, 8 in doc/registers.rst) belong to other units and are ignored here.

Hazards and ordering
====================

* A write's row is read up to 15 cycles after its issue; the write queue must not retire the
  entry (and reuse the row) before that (``wr_retire_dly`` is 16 by default).
* The arbiter's hold keeps merges away from an issued entry and forwards away from rows with
  operations in flight; the write path asserts that merges, RMW merges, forwards and writes
  address valid rows and that a new line goes to a free row.
* ``o_wbuf_ce`` and ``o_wbuf_ue`` count row reads, so one stored error read by a forward and a
  write counts twice.

Timing
======

Every stage is one register-to-register step: the RAM output through the row decoder (a 28-input
XOR tree, an 8-bit compare and a correcting XOR) into a register; the merge multiplexer and the
SEC-DED encoder before the RAM write; the 9-level RS XOR trees alone in stage C; in stage D one
XOR, a CRC tree of at most 36 inputs, a 4:1 phase multiplexer and the spill OR. The write
pipeline's read address comes from a 5-bit compare on the delay FIFO head.

Verification
============

Scratch bench (not committed), both configurations, three seeds each: 10 rounds with
tphy_wrlat 12, 13, 14, 15, 16, 17, 23, 40 and 72, CRC on and off, folding on and off, and each
injection kind (0, 1, 2, 4, 5); every round fills all rows with full lines, partial lines with merges and RMW
merges (some with ``i_rmw_ue``), a bad byte parity, a poisoned operation, one stored single-bit
and one double-bit error, forwards of every row and random forwards during the writes, then
back-to-back writes at random phases (abutting and with gaps) including one with a wrong
address parity. Expected DFI phases, chip selects, beat counts, forwarded lines and error flags
come from a model in the bench: an LFSR RS encoder and a bit-serial CRC-8 written there, the
CRC checked against the standard's logic equations for CRC bits 0..2. All checks pass.

Top level: with the working tree of the whole team at the time of writing, the automotive-x8
top-level tests smoke, regs, clocks, decerr, par_err, rd_fault and wr_fault passed; bursts,
backpressure, rand_mix, reset and wr_crc failed with the end-of-test storage check finding a
few lines whose stored codeword holds an older value of some bytes (write escapes). Those runs
are superseded by the CI run of the integrated tree (README.md, "Build and test"), whose
failures are listed there.

DDR5 (server-ddr5)
==================

At ``CFG.PROTO == PROTO_DDR5`` (``CFG_SERVER_DDR5_CTRL``, one instance per subchannel) the
write buffer, its SEC-DED rows, the operation FIFO, the merges and RMW merges, the forwarding
reads and the read-port priority are those above (a 64-byte line per row, 32 rows of 720 bits,
8 data and 2 metadata words as at server-rdimm); only the write data stage is
``ard_wrpath_wdata_ddr5`` (``#(.CFG(ddr5_cfg_of(CFG)))``, doc/units/dpath_ddr5.rst, "Write
data") instead of ``ard_wrpath_wdata``. ``o_dfi_wrdata`` is ``CFG.DFI_DATA_W`` (320) bits, 8
beats of the 40 pins per cycle; ``o_dfi_wrdata_en`` and ``o_dfi_wrdata_cs_n`` come from the
stage and cover the 8 phases of each BL16 burst over two or three cycles.

Connections of the stage:

* Column command: ``d5_col_of(i_col_cmd)`` of the controller's command and its ``qidx`` as the
  write-buffer row (``i_col_wq_idx``).
* Write-buffer read port: the stage reads the whole line once per WR (``o_rd_req`` /
  ``o_rd_idx``, cycle R), with the highest priority of the RAM read port as at DDR4; the
  corrected row (``i_rd_data``, half 0 in bits 255:0, which is the line's byte order: beat *b*
  of half *h* is bytes ``32h + 4b .. 32h + 4b + 3``) and its byte parity answer in R+1. WRs
  are at least 8 phases apart (tCCD of BL16), so the stage reads the RAM at most every second
  cycle and the merge and forwarding pipelines get the cycles in between (asserted in the stage:
  no two write-buffer reads in consecutive cycles).
* Stored line address: the write buffer keeps a flop copy of each row's controller line address,
  written from ``i_col_cmd.addr`` when the row's WR is issued (the operations from the arbiter
  carry only the address parity, and the port list is that of DDR4). The stage takes it in
  R+1 in the fold layout of half 0 (``d5_fold_addr(addr, 0)``) with the row's stored address
  parity: the controller address and its half-0 fold layout have the same four byte parities
  (bytes 0-2 are the same bits; byte 3 holds the subchannel and the global bank index in both),
  so the port's parity is checked unchanged. Because the copy is the WR's own address, the
  stage's compare of the stored rank, bank group, bank and column with the command's always
  holds at this level; the protection of the address between the port and the DFI is the
  address parity check, as at DDR4.
* Poison: ``i_rd_poison`` in R+1 is the row's poison flop OR the SEC-DED double error of the
  row just read; the stage's ``o_poison_set_*`` sets the row's poison flop as at DDR4.
* Settings: ``i_dfi.tphy_wrlat`` (12..72 phases), ``i_ecc.addr_fold_en``, ``i_inject`` with its
  ``addr`` converted to the fold layout (``addr_match`` compares rank, bank group, bank and
  column). The codeword that a pin, device or address injection hits is ``i_inject.pin[6]``
  (pins are 0..39, so bit 6 is free in every kind): 0 beats 0-7, 1 beats 8-15; the pin of kind
  0 is ``i_inject.pin[5:0]``.

DDR5 write CRC is not in this release: ``i_dfi.wr_crc_en`` is not read at DDR5, no CRC beats are
sent, injection kind 4 has no effect, and the CRC burst length of the timing engine does not
apply.

Verification at DDR5: the unit bench ``dv/unit/wrrd5`` (doc/units/rdret.rst, "DDR5
(server-ddr5)") writes lines through this unit and checks every write burst on the DFI against
the C++ model's DDR5 encoder; the stage alone is covered by ``dv/unit/dpath5``.

DDR4 unchanged: the DDR4 write data stage sits in the ``g_wdata_ddr4`` generate branch with the
same connections. On commit ``5c896fa`` (with the uncommitted bench and documents of the next
commit) ``python3 dv/run_tests.py --build build/d4 --jobs 2 --build-jobs 2 --only <name>``
passed for ``rd_fault``, ``wr_fault``, ``wr_crc`` (wr_crc, wr_crc_err, wr_crc_single),
``top.automotive_x8.smoke`` and ``rmw`` (refresh_sr_rmw) at both configurations where listed,
and ``unit.dpath5`` seeds 1 to 3.

Left to other units
===================

* Re-issue of a write on a CRC ALERT_n is the command monitor's recovery (replay of the WR from
  the command history, doc/units/cim.rst); the write path serves the replayed WR like any other
  while the row lives.
