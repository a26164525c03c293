# Alenquer-L2

Alenquer-L2 is an inclusive 2 MiB, 16-way L2 cache shared by eight RV64
cores. Four address-sliced banks each order their own lines and hold the MESI
directory in their tag entries, so a snoop goes only to the L1s that the
directory names. Each bank has two lookup pipes and 48 transaction trackers.
Eight credit-controlled coherent ports face the L1s, two 256-bit AXI4 masters
face memory, and an APB4 port controls the block, all on one 480 MHz clock.
The RTL is SystemVerilog and the testbench is cocotb on Verilator.

```
        L1 0 .. L1 7   (req, rsp, dat, snp, srsp; credit-controlled)
           |                            ^
   +-------v--------+          +--------+-------+
   | port ingress x8|          | port egress x8 |
   +-------+--------+          +--------^-------+
           | queues per bank and pipe   | rsp, dat lanes, snoops
   +-------v----------------------------+----------------+
   | bank 0..3                                            |
   |  arbiter and replay buffer, two lookup pipes P0..P3, |      APB4
   |  tag and state arrays with the directory,            |<--> alq_ctrl --> irq
   |  tracker (48), snoop engine,                         |     masks, error log,
   |  data array (8 sub-banks, SECDED), tracker slots,    |     counters, ECC
   |  victim buffer (16)                                  |     injection
   +-------+----------------------------+-----------------+
           | banks 0, 1                 | banks 2, 3
     +-----v------+               +-----v------+      AXI4 I/O slave
     | alq_mem_if |               | alq_mem_if |      (answers DECERR until
     +-----+------+               +-----+------+       the I/O port is built)
           | m0_axi                     | m1_axi
           v                            v
```

## Features that work

- Eight coherent ports with req, rsp, dat, snp and srsp channels under credits,
  with the reset and initial-credit rules of the specification.
- MESI with exclusive-on-first-read, cache-to-cache supply by SnpFwd, upgrades
  that turn into read-exclusives when they lose a race, WriteBack with the
  WriteBackGo pull, Evict, and completion acknowledgments.
- Per bank: oldest-first arbitration with replay, two lookup pipes, one active
  transaction per line with chaining, back-invalidation on inclusive eviction,
  tree pseudo-LRU under per-port way masks, victim refill from the victim buffer.
- SECDED per 64-bit word with corrected write-back, poison carried per word
  through the L1s, the tracker slots, the victim buffer and AXI user bits.
- Two AXI4 masters with 96 reads outstanding each, out-of-order return by ID,
  a write hazard table, and error mapping.
- APB registers: identification, way masks, error log, interrupt, ECC
  injection and event counters, with the C header `sw/alq_regs.h`.

Not built yet: the I/O-coherent port, the atomic unit, the prefetcher and the
maintenance operations (see known issues).

## Build and test

The test command is `make ci`, which `.ci/run` calls after installing its
packages (Debian's build tools, and the pinned Python packages of
`dv/requirements.txt` in a virtual environment). It runs these targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every common unit, the bank at full and at reduced size, and the top |
| `make elab` | Yosys reads each common unit and the whole top from the synthesis file list and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | pytest over `dv/tests`: unit tests, the bank testbench and the top-level testbench, fixed seeds, assertions on, random initial state |
| `make mutants-ci` | the mutants of `dv/mutants/mutants.tsv` marked for CI, each on a copy of the repository |

Outside CI: `make model` runs the two rumur models of the protocol and
`make mutants` runs every mutant. `make synth` synthesizes and times the units
one by one on ASAP7 with the OpenROAD flow (port ingress, port egress, I/O
slave, memory interface, control and bank, each at full size), because the
whole top, estimated from the units at over a million cells, is too large
for the machines here. `make pnr` places and routes `alq_ctrl`
whole, `alq_mem_if` at 16 trackers and 32 reads and writes outstanding, and
`alq_bank` at 64 sets, 4 ways, 8 trackers and 4 victims, from one config and
SDC in `syn/`. File lists are `rtl/alq.f` for simulation and `rtl/alq_syn.f`
for synthesis.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible,
rumur, and cocotb 2.1.0, pyuvm 5.0.0, cocotb-coverage 2.0,
cocotbext-axi 0.1.28 and cocotbext-apb 1.1.0, each as named in the
requirements.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Use case 1, line transfers per cycle, 8 ports, 80% reads | at least 3.2 | 3.242 | `make test` (`dv/tests/top`, `use_case1_bandwidth`); breakdown by `make profile` |
| Use case 1, first data beat of an uncontended hit | at most 14 cycles | 11 cycles | `make test` (`use_case1_hit_latency`) |
| Use case 2, memory read data in lines per cycle | at least 0.85 | 0.839 (missed) | `make test` (`use_case2_streaming`) |
| One bank, use case 1 traffic, grants per cycle | 0.8 | 0.87 | `make test` (`dv/tests/bank_unit`, `test_bank_throughput`) |
| Worst setup slack after synthesis at 480 MHz, slow corner: ctrl, ingress, egress, I/O slave, memory interface | 0 ps or more | +846, +834, +532, +976, +872 ps | `make synth` |
| Worst setup slack after synthesis, bank at 64 sets, 4 ways, 8 trackers | 0 ps or more | +22 ps | `make synth` |
| Message model, two L1s, two lines | completes | 4,093,881 states, no error | `make model` |
| Pipeline model, one pipe, three lines in one set | completes | 946,383 states, no error | `make model` |

## Known issues

| Issue | Reason |
|---|---|
| Use case 2 reaches 0.839 memory lines per cycle against 0.85 | Measured three times (0.831, 0.840, then 0.839 with sixteen req credits and one rsp output per pipe). Each bank's 48 trackers are nearly all busy for the round trip of a miss. The test is an expected failure. |
| The I/O-coherent port is not built | The I/O slave answers every transaction with DECERR. The rules it must follow are in the interface specification. |
| The atomic unit is not built | An Atomic request is answered with `StatusUnsupported` and has no effect. |
| The prefetcher and the maintenance operations are not built | Use case 2 is measured without prefetch, and there are no clean, invalidate or flush operations yet. |
| A request to a victim-locked line is replayed until the lock is released rather than chained | This waits correctly, but the I/O write bypass rule of the specification assumes a chained request. It must be revisited with the I/O port. |
| Bank requests carry no I/O class | The bank applies the mask of I/O class 0 to every source other than a port. Only the I/O port and prefetcher will use it. |
| Two pipes replaying for the same cause in one cycle count once | The replay event counters can read low under heavy replay. |
| The protocol-error log of a port holds 15 reports | Further reports are lost and the count reads low, as the specification states. |
| A second single-bit error in a sub-bank while a corrected write-back is pending there is not written back | The word is still corrected on every read. |
| The message model has two L1s, not three, and no liveness run | Three L1s passed six million states without finishing within the model's time limit. The architecture chapter lists what each model leaves out. |
| Mutants: 17 of the 30 drawn lines are control lines | The draw takes half of each unit's share from control lines, rounding up, so the odd shares tip the total. |
| The full-size bank has not been synthesized and no block has been routed | The full-size bank synthesis and the first two routing runs did not finish within the time they were given, so design review finding R14 is measured only on the reduced bank. `make pnr` has not yet passed. |
| The bank's age arbitration has almost no timing margin | At the reduced size the path from a queue head's age through the all-pairs compare to the pop has +22 ps before wires. An age matrix updated when a head changes would remove it. |
| Coverage, formal proofs and `make pnr` are not part of CI yet | They join CI once every unit runs at the top level. |
| The top build relies on a private method of cocotb's Verilator runner to build with only the top's ports visible | A cocotb upgrade can break it. It makes the model several times faster. |
| CI takes longer than ten minutes | `.ci/run` took 21 minutes on 8 cores from a fresh clone. The top-level model takes about five minutes to build and the top's elaboration about five more. |
