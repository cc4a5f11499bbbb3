# Arbor-DDRC

Arbor-DDRC is a DDR4-3200 memory controller IP in SystemVerilog for safety-rated SoCs: N AXI4
ports, 72-bit (or 40-bit) ECC channels of up to four ranks, a shortened Reed-Solomon code over
GF(2^8) with the line address folded into it (a read or write of the wrong line is detected
without extra storage or pins), an independent command integrity monitor with CA parity and
ALERT_n recovery, DDR4 write CRC, and a DFI 1:4 PHY interface.

```
 AXI p0..pN-1 --[async FIFOs]--> ard_port (x N) --> ard_arb (QoS, CAM) --> ard_rdq / ard_wrq
   ^  R/B                            | ROB, R/B       | forward / merge          |
   |                                 v                v                          v
   +--------------------------- ard_rdret <----- ard_wrpath (write buffer,  ard_sched <-- ard_timing
                                (capture,          RMW merge, RS encoder,    ^   |   <-- ard_refresh
                                 syndromes,        write CRC, DFI packing)   |   v       (REF, ZQ,
                                 ard_ecc_dec)            |         ard_dfi_seq  ard_cim   power, lp,
                                     |                   |         (init, upd)  (monitor,  quiesce)
 APB --> ard_regs --(configuration)--+--> all units      |                      parity,
                                     v                   |                      replay)
                        ard_scrub / ard_errlog           v                       v
                        ard_safety --> o_irq, o_fault_ce/ue/fatal    DFI 1:4 commands, data
```

## Features as built

- **AXI4 ports** (`ard_port`): gray-pointer asynchronous FIFOs from each port clock; INCR, WRAP
  and FIXED bursts, AxLEN up to 255, narrow and unaligned transfers, 16-bit IDs, AxQOS;
  transaction tables (64 reads / 32 writes server-rdimm, 8 / 8 automotive-x8); programmable
  address map (bit selection per line-address bit, bank-group, bank and rank XOR hashing with
  row-bit masks, mapped window, DECERR outside it in same-ID order); even byte parity on
  AxADDR, WDATA and RDATA carried end to end to the encoder; reorder buffer with a free list and
  the three deadlock-free return rules; posted B responses; per-transaction watchdogs; quiesce
  gating at transaction boundaries. Exclusive accesses are answered OKAY (no exclusive
  support); 4 KB-crossing and illegal WRAP bursts are answered SLVERR without DRAM access.
- **Collision and QoS arbiter** (`ard_arb`): one grant per cycle, AxQOS plus port priority,
  aging, per-port credits; four-stage CAM over both queues; read-after-write forwarding,
  same-line write merging, wait vectors, a maintenance-write port for scrub write-backs and the
  ECC initialization fill (oldest-is-weakest: a newer port write always wins).
- **Queues** (`ard_rdq`, `ard_wrq`): row-hit tags, age matrices, starvation counters, reserved
  read entries for RMW and scrub reads, RMW requests for partial lines, re-pend of writes of an
  alert window and retirement after it.
- **Scheduler** (`ard_sched`): two-stage FR-FCFS over bank groups and ranks with per-bank
  summaries, one row and one column command per cycle on their earliest legal DFI phases, idle
  fast path from the read-queue insert, read/write batching with watermarks and minimum batch
  sizes, starvation cap with an admission throttle, open / closed / adaptive page policy,
  gear-down, read credits, maintenance requests with drain (refresh, DFI sequencer, recovery).
- **Timing engine** (`ard_timing`): nCK counters advanced by four per cycle for every DDR4
  constraint, all values from registers, tRFC of the programmed refresh mode.
- **Refresh and power manager** (`ard_refresh`): per-rank refresh with staggering,
  postponement and pull-in up to 8, refresh debt, urgent refresh, fine-granularity 1x/2x/4x and
  the temperature double rate; periodic ZQCS; precharge power-down and self-refresh on idle
  timers or a software request (optional DRAM clock stop, ZQ after exit, debt kept across
  self-refresh); DFI low-power handshake; quiesce handshake.
- **Command integrity monitor** (`ard_cim`): shadow bank and rank state machines and its own
  nCK timing counters fed only from the outgoing command stream and its own parity-protected
  copy of the timing registers; flags every checked rule with rule, rank, bank, phase and
  command, and optionally blocks (a command dependent on a blocked ACT is blocked too); CA
  parity on the final command; ALERT_n recovery (halt, wait for ALERT_n with a timeout, PREA,
  re-pend of the writes of the window from a 16-entry history, REF/MRS replay, release),
  write-CRC re-issue, alert and replay counters, consecutive-alert limit; diagnostic injection.
- **ECC** (`ard_ecc_enc`, `ard_ecc_syn`, `ard_ecc_dec`): shortened RS over GF(2^8) with the
  32-bit line address folded into four symbols; syndromes in the capture stage (a clean line
  adds no cycle); erasure path for marked devices at one line per cycle; errors-and-erasures
  slow path (Berlekamp-Massey from the erasure locator, parallel Chien search over the
  shortened code, Forney with inverse tables) accepting a line every 4 cycles; classes CLEAN,
  CE, ADDR (received address reconstructed), POISON, UE, in DRAM return order.
- **Write path** (`ard_wrpath`): write buffer in a 1R1W RAM with SEC-DED per 64-bit word,
  merges and RMW merge, forwarding reads, parity checks at the encoder, DDR4 write CRC, DFI
  write-data packing, diagnostic injection (pin, device, folded address, CRC, write-buffer bits,
  address match and skip count).
- **Read return path** (`ard_rdret`): capture at the programmed DFI read latency checked
  against dfi_rddata_valid, holding FIFO with read credits, decoder, retries of ADDR, UE and
  missing-valid lines up to the programmed count, then SLVERR; POISON answered at once; a report
  of every decoded line to the error log, the scrub unit and the fault collector.
- **Scrub and error log** (`ard_scrub`, `ard_errlog`): patrol scrub over a programmed range
  and rate, demand-scrub write-back, ECC initialization fill; first and latest error record
  (class, source, expected and reconstructed address, syndromes, device, positions, retry,
  time), overflow, per-class interrupts; per-rank device CE counters with threshold and leak,
  device marking (two at x4, one at x8) to the decoder's erasure path, software marks.
- **DFI sequencer and safety supervisor** (`ard_dfi_seq`, `ard_safety`): 16-step
  initialization list in registers with the DDR4 power-up sequence as reset value (or skipped
  with init_skip), DFI training handoff, run-time MRS, PHY and controller updates; timeouts on
  the handshakes, port transaction watchdogs, refresh-overdue and forward-progress watchdogs;
  fault collector with status, enable and severity per source driving `o_fault_ce`,
  `o_fault_ue`, `o_fault_fatal` and the fault interrupt, optional halt on fatal, self-test.
- **Registers** (`ard_regs`): APB4 slave with PSTRB, PPROT and PSLVERR, request/acknowledge
  crossing, configuration registers, unit-owned registers read through one read bus, 16
  interrupt status bits, performance counters (`doc/registers.rst`, `sw/ard_regs.h`,
  `sw/ard_driver.c`).

## Configurations

| parameter | server-rdimm | automotive-x8 |
|---|---|---|
| AXI ports x data width | 4 x 256 | 2 x 128 |
| channel (data + check pins), device width | 72 (64+8), x4 | 40 (32+8), x8 |
| ranks, banks, bank groups | 4, 16, 4 | 1, 16, 4 |
| line, RS code length | 64 B, 76 | 32 B, 44 |
| read / write queue entries | 64 / 64 | 8 / 8 |
| reads / writes outstanding per port | 64 / 32 | 8 / 8 |

Top modules: `ard_ddrc_server_rdimm`, `ard_ddrc_automotive_x8` (file lists
`rtl/ard_server_rdimm.f`, `rtl/ard_automotive_x8.f`).

## Layout

- `rtl/`: one folder per unit, `rtl/pkg` shared definitions, `rtl/common` common cells (with
  simulation models of the ASAP7 RAM macros in `rtl/common/macros`), `.f` file lists.
- `dv/`: agents (AXI, APB, DFI with a DDR4 device model), C++ reference model over DPI with its
  own RS codec and errors-and-erasures decoder, scoreboards (data, error log), coverage, unit
  tests (codec, decoder, arbiter CAM, command monitor, device-model self-check) and top-level
  tests; `dv/tests/cases` holds the codec and decoder vectors that `dv/model/gen_rs_vectors.py`
  and `dv/model/gen_dec_vectors.py` generate with the galois package (generated files,
  committed with their generators).
- `doc/`: architecture, unit microarchitecture (`doc/units/`), registers, integration, test
  plan (reStructuredText).
- `syn/` (SDC, flow settings, unit synthesis script), `lint/` (waivers with reasons, Verible
  settings), `sw/` (register header and driver).

## Build and test

Requirements: Verilator 5.052, slang, Verible, Yosys with read_slang, Python 3.11 with the
galois package (installed by `.ci/run` into `build/venv`), g++.

```
bash .ci/run          # what CI runs: creates the Python venv, then make lint test elab
make lint             # Verilator -Wall and slang on each configuration, Verible format check
make test             # codec and decoder vectors regenerated and compared, then all unit and
                      # top-level tests; ends with 'N passed, N failed'
make elab             # Yosys: no latch, combinational loop, undriven or multiply driven net
make synth            # release check: unit-by-unit synthesis and timing on ASAP7 (see below)
```

The test command is `make lint test elab` (with `PYTHON` pointing at a Python that has
galois; `.ci/run` sets it). Tests listed in `dv/tests/known_issues.txt` run and are reported;
only an unexpected result fails the run. On an 8-core machine `bash .ci/run` took 33 minutes
from a clean clone (109 tests: 92 passed, 17 known failures), of which 15 minutes are the
server-rdimm `alert_crc_retry` run that hangs until the runner's wall-clock limit.

## Measured results

Performance, server-rdimm, the test plan's DDR4-3200 timing set, refresh on, measured by
`make test` (tests `perf_*` in `dv/tests/top_tests.txt`, printed as `PERF` lines):

| figure | target | measured | test |
|---|---|---|---|
| sequential reads from four ports, data-bus use | >= 90 % | 99.62 % (met) | perf_seq |
| 2:1 read/write with write CRC, data-bus use | >= 75 % | 75.56 % (met) | perf_rw_crc |
| random reads over two ranks, < 10 % row hits, data-bus use | >= 50 % | 86.36 % (met) | perf_rand2r |
| idle row-hit clean read beyond the PHY read latency | <= 12 cycles | 10 cycles (met) | perf_idle_lat |
| corrected line (one symbol error) beyond the PHY read latency | <= 20 cycles | 18 cycles (met) | perf_idle_lat |
| largest request wait (queue insertion to column command), cap 128, full load | <= 160 cycles | 200 cycles (missed) | perf_starve |

Decoder (unit test `unit.ecc_dec`, one line into an empty decoder): clean line 0 added cycles,
erasures only 6, slow path 7 to 8; erasure-only lines one per cycle, slow-path lines at most 4
cycles apart.

Timing: unit synthesis on ASAP7 at the slow corner and 2500 ps before placement
(`syn/run_unit.sh <unit> <config>`, figures and commits in `doc/units/synthesis.rst`): the
decoder `ard_ecc_dec` (106,132 cells, +1117 ps), `ard_refresh`, `ard_safety`, `ard_dfi_seq`,
`ard_port_wdog`, `ard_scrub`, `ard_errlog`, `ard_arb` and the units measured before have
positive setup slack. `ard_sched` at server-rdimm now completes (hierarchical flow, 153,292
cells) with a worst setup slack of -1101.8 ps (missed). `ard_cim` did not finish synthesis
within the time limit. No placement or routing was run.

## Known issues

Targets missed:

- Largest request wait 200 cycles with refresh on (target 160, perf_starve): the admission
  throttle bounds the queues, but read and write batches still hold starved entries of the
  other direction.
- `ard_sched` at server-rdimm: worst setup slack -1101.8 ps at 2500 ps (`syn/run_unit.sh
  ard_sched server_rdimm`, hierarchical): the bank-state update takes the same cycle's pick, so
  stage 2, the selection and the bank update fall in one cycle; the fix (update from the
  registered command) is not done.
- `ard_cim` synthesis did not finish within the flow's time limit, so the monitor's 2500 ps is
  not demonstrated; `ard_rdret` with the decoder inside was not synthesized; the port tables are
  still flops (about 20,000 per port at server-rdimm); `make pnr` has not been run.

Open defects and failing tests (each listed in `dv/tests/known_issues.txt`):

- Command monitor unit test (`unit.cim`): in legal traffic the monitor flags PRE as tWR or tRAS
  and ACT as tRRD_S where the bench's reference holds them legal, and reports some planted
  violations under a neighbouring rule; with flagging only (the reset setting) these raise the
  monitor's UE fault on legal traffic. Not yet decided which side is wrong.
- `ca_err` (all pin counts, both configurations): the CA errors planned for PREA, REF, MRS and
  ZQCS are never applied because the test's windows see no such command; the applied kinds are
  caught and recovered.
- `cim_block_dep` at automotive-x8: one injected case stays legal, so nothing is blocked.
- `alert_crc_retry` (the corner case "ALERT_n during the write-CRC beats of the next write while
  a read retry is queued", both configurations): after about 16 rounds a write is not re-issued
  and traffic stops draining: a hang in the alert recovery, not yet analysed.
- A REF can be issued during an acknowledged DFI PHY update (`init` at server-rdimm): the
  sequencer's halt stops queue commands, not the maintenance requesters.
- `refresh` (both configurations): the device model flags more than 8 pulled-in refreshes in
  the pull-in phase; undecided between the refresh manager and the model's debt count.
- `cim_recovery` passes but accepts error responses in its fault phases, and most reads there
  end in SLVERR although only a few commands fall inside the alert windows; not yet explained.
- With 8 erasures (two marked x4 devices, or the marked x8 device) any error outside the marks,
  a wrong-line read or a poisoned line decodes as a correctable error into the marked positions
  and is answered OKAY with wrong data: the code has no redundancy left to detect it. The
  decoder unit test counts these cases on every run; with the default threshold marking
  automotive-x8 reaches this state after 16 corrected errors on one device.
- The command monitor checks tRFC of 1x refresh only (its timing copy has no fine-granularity
  mode), so 2x/4x refresh would be flagged.

Not tested or weak:

- Quiesce, the 2x/4x refresh modes, the low-power handshake timeouts, software self-refresh,
  and the corner case "self-refresh requested with refresh postponed to its limit and a
  read-modify-write half done" are built but not tested at the top level; so are run-time MRS,
  RDIMM control words, most handshake timeouts and the refresh watchdog.
- In the device model a read that the DRAM ignores still returns data with
  `dfi_rddata_valid`, so the read return path's missing-valid retry is not exercised at the top
  level.
- TMO_LP is stored but unused (the refresh manager times `dfi_lp_ack` with REF_LP).
- The AR and AW FIFOs in the port clock domain accept up to 8 transactions more than the
  transaction tables hold; the table limit is enforced on the controller side.
- A partial write to a line that was never written (and not ECC-initialized) is merged with an
  uncorrectable old line and is therefore written poisoned, as the specification requires.
- `verilator -Wall` is run on the RTL only; the testbench classes still have lint warnings.
- Coverage, formal proofs and mutation testing are not yet set up.
