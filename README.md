# Quakertown-DDRC

Quakertown-DDRC is a DDR5 RDIMM subchannel controller in SystemVerilog. One instance drives one 40-bit subchannel
(32 data bits and 8 check bits from ten x4 devices per rank) with two ranks of 32 banks. It takes 64-byte lines from
a 512-bit AXI4 port, one per cycle, and drives the PHY's digital command interface through a four-lane slot
interface. The core clock runs at 325 MHz, exactly 1:8 to the 2,600 MHz DDR5-5200 command clock, so one BL16 burst
fills one core cycle.

```
            AXI4 (512 b)                                  APB4 (pclk)
                 |                                             |
   +-------------v-------------+                      +--------v--------+
   | host front end            |                      | APB slave       |
   |  checks, address map,     |<-------- cfg --------| + crossing      |
   |  B FIFO, partition ready, |                      | register file   |
   |  return buffer (64 x 512) |                      +-----------------+
   +---+-----------------^-----+
       | install          | data / forward
   +---v------+   +-------+------+        +-----------+    +---------------+
   | read     |<->| write queue  |------->| ECC enc   |--->|               |
   | queue 64 |   | 64 + data buf|        +-----------+    |  PHY slot     |
   +---+------+   +------+-------+        +-----------+    |  interface    |<--> PHY
       |  entries        | entries   +--->| ECC dec   |<---|  4 lanes,     |
   +---v-----------------v------+    |    +-----------+    |  write launch,|
   | scheduler (S1a, S1b)       |    |                     |  read capture |
   +-------------+--------------+    |                     +-------^-------+
                 | picks             |                             |
   +-------------v--------------+    |    +-----------+            |
   | timing checker (S2, S3)    |----+----| refresh   |            |
   | 64 bank machines, ranks,   |--------------------------------->+
   | data bus                   |  commands
   +----------------------------+
```

## Features

- AXI4 slave with 512-bit data and single-line bursts, AWREADY and WREADY raised together, posted writes with B
  responses in acceptance order, partial writes merged and completed by read-modify-write, and the AXI error cases
  with the right beat counts.
- Address map to rank, bank group, bank, row and column with programmable row-bit XOR hashing.
- 64-entry read queue and 64-entry write queue with read-after-write forwarding, same-line merging, predecessor
  ordering and a 64 x 512 write data buffer.
- Return buffer of 64 lines with per-ID read order at one beat per cycle.
- Per-partition reserves with a signed shared pool, and registered per-partition ready bits.
- Scheduler with one column and two row picks per cycle, first-ready oldest-first within the partition order, read
  and write batching with watermarks, open page with idle timeout or auto-precharge, and a row-hit streak cap.
- Timing checker with 64 bank machines enforcing every programmed constraint in DRAM clocks at slot resolution.
- All-bank refresh every tREFI on each rank.
- RS(10,8) chipkill ECC over GF(2^8), correcting any single-device failure, with poisoning of uncorrectable fills.
- Sticky fatal PHY error handling.
- APB4 register file across a four-phase clock crossing, and a C header in `sw/qdc_regs.h`.

The specification is `doc/interface.rst`. The microarchitecture is described in `doc/architecture.rst`, the
review findings in `doc/design_review.rst` and the ordering model in `doc/order_model.rst`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, file lists `qdc_ddrc.f` (simulation and lint) and `qdc_ddrc_asap7.f` (synthesis build) |
| `rtl/checkers/` | bound assertion modules |
| `dv/` | Python device model, transaction-level model, cocotb top-level tests, unit testbenches |
| `model/` | Murphi models of the queue ordering protocol |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | register header |
| `scripts/` | lint, elaboration and mutant scripts |

## Running the checks

The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the simulation and the synthesis build), `make elab` (Yosys
checks for latches, loops, undriven and multiply driven nets), `make test` (unit and top-level tests with
assertions on) and `make mutants`. `.ci/run` installs the Python packages listed in `dv/requirements.txt` first.
`make model` runs the ordering models with rumur and `make synth` runs synthesis on ASAP7. Neither is part of CI.

## Measured results

Every figure below was measured by `make test-top` (tests `test_throughput_*`, seed 1), from the command trace at
the slot interface by the device model, over a 3,000-cycle window after 600 cycles of warm-up, with all-bank refresh
at the reference tREFI. A test fails when its figure misses the target.

| traffic | target | measured |
|---|---|---|
| uniformly random 64-byte reads over both ranks, refresh included | 70% of peak data-bus beats | 81.2% |
| sequential reads on one ID | 90% | 92.3% |
| random 2:1 read-to-write | 60% | 73.6% |

The fairness and isolation targets are not measured, because the partition accounting unit is not built.

`make mutants` applies each one-line fault of `mutants/table.tsv` (deliberate test bugs, drawn with `shuf` by
`scripts/mutants.py`) to a copy of `rtl/` and runs its unit's tests against it. All 15 rows of the queue, ECC and
PHY, and register units are killed. One row was removed when its line was rewritten, and one row was drawn in its
place. The draw took three control lines and two data lines in each unit, so 19 of the 30 rows are in control
logic.

Synthesis runs outside CI. `make synth TOP=<unit>` synthesizes one unit from the whole design's file list with the
stock OpenROAD flow (settings in `syn/`) and times it at the ASAP7 slow corner against the 3,077 ps clock, data pins
only, before placement, with ideal clocks and no wire load. It needs `FLOW_HOME`. These units were run on the RTL
as landed:

| unit | cells | macros | worst setup slack (ps) | logic depth |
|---|---|---|---|---|
| `qdc_ecc_enc` | 6,729 | 0 | +2,030 | 10 |
| `qdc_ecc_dec` | 10,454 | 0 | +1,963 | 10 |
| `qdc_phy_if` | 5,920 | 0 | +1,825 | 1 |
| `qdc_refresh` | 658 | 0 | +2,025 | 8 |
| `qdc_regs` | 7,811 | 0 | +2,129 | 8 |
| `qdc_axi_frontend` | 45,820 | 8 | +1,354 | 13 |

The queues, the scheduler and the timing checker were synthesized only on earlier RTL, and the whole design
(`make synth`) did not finish within the session, so the 325 MHz target is not yet shown for them.

## Known issues

- The partition accounting unit is not built. Partitions are served in a rotating order, and weights, floors,
  ceilings and ACT limits have no effect. The fairness and isolation targets are not measured.
- Refresh is all-bank only, one REFab per rank every tREFI, with no postponement or pull-in. Same-bank refresh,
  row-hammer tracking and RFM are not built.
- Patrol scrub, the error log, the CE-threshold interrupt and the per-partition counters are not built.
- Queue unit test `test_forward_waits_for_older_pending_reads` fails: a read that matches an entry on which an
  older DRAM read still waits is forwarded at once. The ordering models show this does not break ordering, but it
  differs from the microarchitecture as written.
- Queue unit test `test_install_ready_from_registered_state` fails: `wq_fe_install_ready` is combinational from the
  decoder's output register instead of coming from a register of the write queue.
- The timing checker has no testbench of its own yet. It is covered by its bound checker, which recomputes every
  timing rule, and by the device model in every top-level test.
- The 15 mutants of the front end, the scheduler and the timing checker are drawn but not run, because their
  tests are the top-level tests and each mutant needs a full top-level build. The 15 mutants of the queues, the
  ECC and PHY unit and the registers run in CI.
- The scheduler is larger than planned (about 300,000 generic gates before mapping) and its S1b stage is estimated
  at about 30 gate levels. The timing checker's S2 path maps to 27 ASAP7 cells against a budget of about 18 levels.
  Neither has been timed in the full design.
- The scheduler's precharge rule is stricter than planned: any pending hit of the current direction blocks a PRE
  until the hit-streak cap, not only hits of earlier partitions.
- ARREADY, AWREADY and WREADY depend combinationally on the request's fields and on the partition ready bits.
- After a fatal PHY error no WR is issued, so write entries are never freed and the write side eventually stops
  accepting. Reads keep completing with SLVERR.
- A fill request is not withdrawn when later writes fill the entry's mask first, so one DRAM read is wasted.
- WM_HIGH above 63 never starts a write batch by itself.
- The bound checkers start checking after the first reset they see, so a test that never resets is not checked.
- The directed tests for a read waiting on an entry whose predecessor has not sent its WR (forced write mode) and
  for the hit-streak cap under a looping row-hit stream are planned in the test plan, not written.
- The coverage, formal and pnr targets are not built yet.
