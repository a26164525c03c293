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
           | queues per bank and pipe   | rsp and dat per pipe, snoops
   +-------v----------------------------+----------------+
   | bank 0..3                                            |
   |  arbiter and replay buffer, two lookup pipes P0..P3, |      APB4
   |  tag and state arrays with the directory,            |<--> alq_ctrl --> irq
   |  tracker (48), snoop engine, atomic unit per pipe,   |     masks, error log,
   |  data array (8 sub-banks, SECDED), tracker slots,    |     counters, ECC
   |  victim buffer (16)                                  |     injection
   |                                                      |<--- alq_maint (line
   +---^---+----------------------------+-------------^---+     operations)
       |   | banks 0, 1                 | banks 2, 3  |
       |  +v-----------+          +-----v------+  +---+----------+
       |  | alq_mem_if |          | alq_mem_if |  | alq_io_port  |<-- AXI4 I/O
       |  +-----+------+          +-----+------+  | (128-bit)    |    slave
       |        | m0_axi                | m1_axi  +--------------+
       |        v                       v
   alq_prefetch (16 streams, trained on the ports' reads)
```

## Features that work

- Eight coherent ports with req, rsp, dat, snp and srsp channels under credits,
  with the reset and initial-credit rules of the specification.
- MESI with exclusive-on-first-read, cache-to-cache supply by SnpFwd, upgrades
  that turn into read-exclusives when they lose a race, WriteBack with the
  WriteBackGo pull, Evict, and completion acknowledgments.
- Per bank: oldest-first arbitration with replay, two lookup pipes, one active
  transaction per line with chaining, back-invalidation on inclusive eviction,
  tree pseudo-LRU under per-port and per-I/O-class way masks, victim refill
  from the victim buffer.
- Far atomics in every bank: 32- and 64-bit swap, add, and, or, xor, signed
  and unsigned min and max, and compare-and-swap under exclusive ownership,
  with back-to-back forwarding of the last written row.
- The I/O-coherent AXI4 slave: INCR, WRAP and FIXED bursts of any size and
  strobe, full and partial line writes with snoop-invalidate before commit,
  per-ID write commit order, reads of modified lines from the owning L1, and
  writes that go to memory without allocating when no way is free.
- A stride prefetcher with 16 streams, throttled by tracker occupancy (off at
  reset).
- SECDED per 64-bit word with a corrected write-back for every corrected
  word, poison carried per word through the L1s, the tracker slots, the victim
  buffer, the I/O slave and AXI user bits.
- Two AXI4 masters with 96 reads outstanding each, out-of-order return by ID,
  a write hazard table, and error mapping.
- APB registers: identification, way masks, error log, interrupt, ECC
  injection, prefetcher settings, maintenance commands and event counters,
  with the C header `sw/alq_regs.h`.
- Maintenance: clean, invalidate and clean-and-invalidate by address, by set
  and way and over the whole cache, started over APB and run under traffic.
  A walk issues up to one line operation per lookup pipe and cycle, taking
  turns with new requests, and completes when the last memory write has been
  answered, with a status bit and an interrupt.

## Build and test

The test command is `make ci`, which `.ci/run` calls after installing its
packages (Debian's build tools, and the pinned Python packages of
`dv/requirements.txt` in a virtual environment, both at once). It runs these
targets side by side, each with its own log in `build/ci/`, prints the result
and time of each, and fails if any of them fails:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every common unit, the bank at full and at reduced size, and the top |
| `make elab` | Yosys reads each common unit and the whole top from the synthesis file list and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make coverage` | `make test` (pytest over `dv/tests`: unit tests, the bank testbench and the top-level testbench, fixed seeds, assertions on, random initial state) with every model built for line coverage, then the check of the RTL's lines and branches against 90% and of every bin of the bank cover points, as the verification document's section Code coverage describes |
| `make formal` | the SymbiYosys proofs of the tracker and of the bank at two ports, four sets, two ways and four trackers |
| `make mutants-ci` | the mutants of `dv/mutants/mutants.tsv` marked for CI, each on a copy of the repository |

The suite runs once, with coverage, so `make test` is the same run without
the instrumentation. The tests get one pytest worker per core (`nproc`, or
`CORES=N` on the make command line), lint, elaboration and the mutants a
quarter of the cores each, and the proofs one core. Tests with the same build settings share one Verilator model under
`build/models/`. The first case of each top-level group is handed out first,
one per worker, because it waits for the top build, the longest in the suite.

Outside CI: `make formal-mutants` runs the equivalence proofs of mutants 12
and 31, `make model` runs the rumur models of the protocol (the message
model in four configurations and the pipeline model), `make model-full` the
longer message-model runs, `make profile` the use case 1 latency breakdown on
a build with the internal queues visible, and `make mutants` every mutant.

`make synth` synthesizes and times the units one by one on ASAP7 with the
OpenROAD flow (port ingress, port egress, I/O port, memory interface, control,
prefetcher and bank, each at full size, and the bank's arbiter, lookup pipe,
data path, victim buffer and atomic unit at the bank's parameters), because
the whole top, more than 1.9 million cells by the sum of the units, is too
large for the machines here. `make pnr` places and routes `alq_ctrl` whole,
`alq_mem_if` at 16 trackers and 32 reads and writes outstanding, and
`alq_bank` at 64 sets, 4 ways, 8 trackers and 4 victims, from one config and
SDC in `syn/`. File lists are `rtl/alq.f` for
simulation and `rtl/alq_syn.f` for synthesis.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible,
rumur, and cocotb 2.1.0, pyuvm 5.0.0, cocotb-coverage 2.0,
cocotbext-axi 0.1.28 and cocotbext-apb 1.1.0, each as named in the
requirements.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Use case 1, line transfers per cycle, 8 ports, 80% reads | at least 3.2 | 3.242 | `make test` (`dv/tests/top`, `use_case1_bandwidth`); breakdown by `make profile` |
| Use case 1, first data beat of an uncontended hit | at most 14 cycles | 11 cycles | `make test` (`use_case1_hit_latency`) |
| Use case 2, memory read data in lines per cycle, prefetcher off | at least 0.85 | 0.834 (missed) | `make test` (`use_case2_streaming`) |
| Use case 2, prefetcher on at its reset distance and threshold | at least 0.85 | 0.837 (missed), no prefetch placed in the window | `make test` (`use_case2_streaming_prefetch`) |
| Use case 3, longest lock wait of a port, in acquisitions by other ports (ticket and array locks) | at most 7 | 7 | `make test` (`use_case3_ticket_lock`, `use_case3_array_lock`) |
| I/O slave, full-line writes and reads at once, 128-bit beats per cycle each way, one ID and eight IDs | 1.0 | 1.000 | `make test` (`io_throughput`) |
| Back-to-back atomics in one bank, per cycle: one word, one line alternating halves, 64 lines | none stated | 0.249, 0.173, 0.994 | `make test` (`dv/tests/bank_unit`, `atomic_rates`) |
| Flush after random traffic (a full walk of the 32,768 ways with few lines valid) | 4,096 cycles at one operation per pipe and cycle | 4,244 cycles | `make test` (`flush_after_traffic`) |
| Flush of a full cache, every line dirty, command to completion interrupt | at most 40,960 cycles (32,768 lines at one line a cycle, plus a quarter) | 32,791 cycles | `make test` (`flush_time_full_cache`) |
| Flush of a full cache, every line clean, command to completion interrupt | at most 5,120 cycles (32,768 ways at one operation per pipe and cycle, plus a quarter) | 4,473 cycles | `make test` (`flush_time_full_cache`) |
| Clean by address of a line modified in an L1, command to completion interrupt | none stated | 77 cycles | `make test` (`maint_done_interrupt`) |
| One bank, use case 1 traffic, grants per cycle | 0.8 | 0.87 | `make test` (`dv/tests/bank_unit`, `test_bank_throughput`) |
| Full-size bank after synthesis at 480 MHz, slow corner: worst setup slack, cells, flip-flops, macros | 0 ps or more | -759 ps (missed), 402,341, 57,508, 101 | `make synth` (`alq_bank:alq_bank:`; bank with the atomic unit, the I/O handling and the prefetch source, before the maintenance operations, the operand shrink and the tracker pipelining) |
| Worst setup slack of every other unit after synthesis at full size, slow corner | 0 ps or more | +17 ps or more, except the lookup pipe at -112 ps (missed) | `make synth`, see the table below |
| Message model, two L1s, I/O agent, one request per L1 | completes | 3,185,453 states, no error | `make model` |
| Message model, two L1s, no I/O requests, no atomics | completes | 2,441,252 states, no error | `make model` |
| Message model, two L1s, atomics, one request per L1 | completes | 202,937 states, no error | `make model` |
| Message model, three L1s, atomics, one request per L1, no I/O requests | completes | 863,056 states, no error | `make model-full` |
| Pipeline model, one pipe, three lines in one set | completes | 946,383 states, no error | `make model` |
| Formal, bank decisions: directory rules and grants at two ports and two ways | proved | proved, unbounded | `make formal` (`alq_bank_decide`) |
| Formal, tracker at two ports and four trackers: one head per line, chain order, no entry lost or allocated twice, wake, re-entry and memory read bounds | proved | no failure in 10 cycles from reset with memory holding reads off, nor in 14 cycles for the memory read bound alone or 10 for a request chained onto a write as memory accepts it | `make formal` (`alq_tracker`) |
| Formal, whole bank at two ports, four sets, two ways, four trackers, two victims: answers, directory rules and exclusive ownership at the ports | proved | no failure in 11 cycles from reset, which covers the first decisions and memory reads but not the first fill (cycle 17), grant (cycle 22) or snoop (cycle 32) | `make formal` (`alq_bank`) |
| Use case 3, longest lock wait of a port in cycles: test&set with backoff, test-and-test&set, LR/SC, ticket, array, barrier | none stated | 2,927, 7,847, 3,795, 1,164, 911, 542 | `make test` (`use_case3` group, written to `build/top/use_case3/use_case3_figures.txt`) |
| Line and branch coverage of the RTL, all units together, and the bank cover points | 90%, and every bin hit | 99.9% of lines (3,435 of 3,439) and 99.7% of branch arms (3,379 of 3,389), every bin hit but the two listed gaps | `make coverage` (168 runs) |

### Synthesis of the units

Each row is one `make synth SYNTH_BUILDS="ENTRY" SYN_CORES=1` run of the build
entry named, at full size on ASAP7, timed at the slow corner before
placement. Cells exclude macros. The rows marked "operands in every entry" were
measured on the version in which `bank_req_t` still carried the 128-bit atomic
operand and compare value.

| Unit | Build entry | Cells | Flip-flops | Macros | Worst setup slack |
|---|---|---|---|---|---|
| Port ingress | `alq_port_ingress:alq_port_ingress:` | 49,955 | 6,240 | 0 | +589 ps |
| Port ingress, operands in every entry | `alq_port_ingress:alq_port_ingress:` | 66,829 | 6,163 | 0 | +675 ps |
| Port egress | `alq_port_egress:alq_port_egress:` | 26,277 | 3,536 | 0 | +471 ps |
| I/O port | `alq_io_port:alq_io_port:` | 56,655 | 9,518 | 10 | +528 ps |
| Memory interface | `alq_mem_if:alq_mem_if:` | 49,195 | 7,002 | 1 | +847 ps |
| Control | `alq_ctrl:alq_ctrl:` | 19,448 | 3,194 | 0 | +599 ps |
| Maintenance engine | `alq_maint:alq_maint:` | 10,740 | 1,924 | 0 | +881 ps |
| Prefetcher | `alq_prefetch:alq_prefetch:` | 25,925 | 3,589 | 0 | +528 ps |
| Bank arbiter | `alq_bank_arb:alq_bank_arb:` | 17,413 | 1,794 | 0 | +17 ps |
| Bank arbiter, operands in every entry | `alq_bank_arb:alq_bank_arb:` | 18,108 | 1,762 | 0 | +41 ps |
| Lookup pipe | `alq_bank_pipe:alq_bank_pipe:` | 34,952 | 4,590 | 13 | -112 ps (missed) |
| Lookup pipe, row merge at P3 and one decision | `alq_bank_pipe:alq_bank_pipe:` | 35,711 | 4,791 | 13 | -210 ps (missed) |
| Lookup pipe, before the maintenance operations | `alq_bank_pipe:alq_bank_pipe:` | 33,456 | 4,788 | 13 | +34 ps |
| Lookup pipe, operands in every entry, before the maintenance operations | `alq_bank_pipe:alq_bank_pipe:` | 35,488 | 5,288 | 13 | +47 ps |
| Bank data path (sub-banks, slot store, victim buffer, two atomic units) | `alq_bank_data:alq_bank_data:` | 170,832 | 29,859 | 75 | +181 ps |
| Victim buffer | `alq_victim_buffer:alq_victim_buffer:` | 22,148 | 3,544 | 6 | +202 ps |
| Atomic unit | `alq_atomic:alq_atomic:` | 10,608 | 1,867 | 0 | +1,111 ps |
| Tracker with its I/O logic, free-entry and re-entry choices driving its outputs | `alq_tracker:alq_tracker:` | 85,791 | 7,168 | 0 | -73 ps (missed) |
| Snoop engine | `alq_snoop_engine:alq_snoop_engine:` | 23,614 | 1,957 | 0 | +231 ps |
| Snoop engine, own copy of every line address | `alq_snoop_engine:alq_snoop_engine:` | 33,497 | 4,279 | 0 | +226 ps |

The tracker row was measured before the tracker offered its free entries
from registers. With them it measured +214 ps, 95,853 cells and 7,272
flip-flops with the same build entry, before the I/O bypass search was moved
off the late command. The second snoop engine row was measured before the
snoop engine read the line from the tracker and registered its completions.
The data path,
victim buffer and atomic unit do not carry the operand fields of `bank_req_t`,
so one run of each stands for both versions. In the first lookup pipe row the
state row merge and the set conflict check are made at P2, and a request is
decided both as the head of its line and as chained behind the tail, with the
tail's release picking one at P3. Its paths from registers to outputs have
+160 ps. The pipe still misses 480 MHz by 112 ps on a path from the tracker's
release input to the tracker command output, with a quarter cycle of external
delay at each end, because ABC is given no input delays and folds the pick
back into the decision logic. With both decisions kept as nets (`keep`) the
run gave -114 ps and 36,634 cells. Both runs were made before a prefetch
without a tracker entry was dropped at P3 instead of replayed.

## Known issues

| Issue | Reason |
|---|---|
| Use case 2 reaches 0.834 memory lines per cycle against 0.85, and 0.837 with the prefetcher on | The 48 trackers of each bank are nearly all busy for the round trip of a miss (47.4 on average), so the trackers bound the stream. The streams are twice the capacity, so that they outlast the window that follows the filling of the cache. With streams of 1.5 times the capacity, a cache that filled late put their end inside the window, which read 0.816 with prefetch off after the maintenance operations were merged. Earlier figures were 0.831, 0.840 and 0.839 with prefetch off, and 0.836 (threshold 36) and 0.786 (threshold 48, distance 16) with prefetch on. Both tests are expected failures. |
| A maintenance operation also waits for unrelated victim writes | At the drain that ends an operation, every victim write then in flight is waited for, since the bank does not match lines against victim writes. This adds at most one memory write latency. |
| The full-size bank misses 480 MHz by 759 ps after synthesis | The whole bank with the atomic unit, the I/O handling and the prefetch source, before the maintenance operations and the operand shrink, gave 402,341 cells, 57,508 flip-flops, 101 macros and a worst slack of -759 ps (`make synth`, `alq_bank:alq_bank:`, 1 h 34 min). Its worst paths all run from the tracker's entry phase into its wait and way-valid state. Before the atomic, I/O and arbiter changes the bank had -465 ps, with the worst paths from the tracker's entry phase through its free-entry and wake logic (-465 ps), the snoop engine (-292 ps) and the replay wait history (-277 ps). Registers now cut these paths into the tracker, and the snoop engine reads its lines from the tracker; the tracker alone went from -73 ps to +214 ps. A whole-bank run of the version with these registers (and with the maintenance operations and the operand shrink) was still in Yosys after four hours beside the test runs and gave no figure, so the -759 ps stands. An age matrix for the arbiter was tried and withdrawn, because the next head of a popped queue is known only a cycle later, so an exact oldest-first order needs the next-head age from the ingress. No block has been routed, and `make pnr` has not passed. |
| The block is large for its job | The units add up to more than 1.9 million cells, the bank parts about 57% of them. The atomic operands have left the request queues, which saved about 157,000 cells. A DaAtomic command still carries its 139-bit operation and operands through the 32 sub-bank queue entries of a bank (about 4,400 flip-flops a bank). The snoop engine now reads each entry's line address from the tracker instead of keeping a copy, which saved about 9,900 cells a bank. |
| `alq_tracker.sv` is past the 600-line split guide | It holds the entry phases of every request kind. |
| The I/O slave commits writes and returns reads in arrival order across IDs | The specification promises only per-ID order, so this is legal, but a slow fill for one ID holds back the B and R responses of every other ID. |
| I/O read misses stream at about 0.7 beats a cycle | The 32 read lines of the I/O slave cover a 128-cycle round trip, and a read miss takes about 175 cycles. |
| Test-and-test&set and LR/SC locks are unfair | The releasing port wins the lock again and again, so one port waits about 7,800 cycles in use case 3. Every port still completes its acquisitions. The specification bounds only the ticket and array locks. |
| The prefetcher is off at reset and drops training samples under load | Each port has a two-entry training queue, one sample is trained per cycle, and `PF_USED` counts demand requests that found a prefetch placed ahead, not bank hits. |
| There is no event for a forwarded atomic | Tests can only show that same-line atomics were issued close together at the bank's ports. The atomic unit's own test counts forwarding inside the unit. |
| A refused (poisoned) atomic still marks its line dirty | The line is written back once more than needed. ECC injection applies to slot writes only, never to an atomic's row write. |
| The whole message model did not finish | Every agent with two L1 requests and two lines stopped after 12.35 million states (two L1s) and 8.02 million (three L1s). The architecture chapter lists the configurations that finished and what each leaves out. |
| The protocol-error log of a port holds 15 reports | Further reports are lost and the count reads low, as the specification states. |
| The equivalence proofs of mutants 12 and 31 are outside CI | `make formal-mutants` runs them, and both pass. The eqy proof of row 12 boxes the bank's two rsp queues, which never see srsp data, and took 38 minutes with three jobs on a loaded machine. |
| The lookup pipe alone misses 480 MHz by 112 ps | The path runs from the tracker's release and tail vectors through the pick between the two P3 decisions into the tracker command (`make synth`, `alq_bank_pipe`). ABC maps without the input delays and moves the pick deep into the decision logic, so the two decision instances would have to be kept as separate hierarchy to hold the structure. In the bank both ends are tracker logic, so the whole-bank run decides whether it is real. Both runs came before the drain count of a P3 release took the sub-bank credit returned in the same cycle and before a prefetch was dropped for want of a tracker, so neither late input is in the figure. |
| The prefetcher places no prefetch in the use case 2 window | With 43 to 48 trackers of each bank busy, the throttle at its reset threshold of 36 drops every prefetch chosen in the window (17,238). The eight or nine placed in the first cycles meet lines that the L1s have already requested. The design before the maintenance operations behaves the same. Its test passed the prefetch check only while `PF_USED` counted every confirmation of a stream with a prefetch chosen ahead, placed or not. With the threshold at 48, nearly every prefetch is dropped at P3 for want of a tracker, and the rate is unchanged. A prefetch cannot shorten the time that a line holds a tracker, so a stream bound by the trackers gains nothing from it. |
| The whole-bank answer checker runs only in the bank tests | `alq_bank_answer_chk` is bound in `dv/tests/bank`, not in the bank unit or top-level builds. Its first bound runs failed in `io_random_traffic` and `atomic_random` because its record kept a port as a sharer after the port's Evict or WriteBack crossed a SnpDown; the record now drops such a port, as the bank does. |
| A miss on a line whose victim entry has sent its memory write waits for that write and then reads memory | With a 400-cycle write latency, a load sent four cycles after the AW of a clean-and-invalidate's victim write waited for the B and then read memory. The data was right, but the interface specification's table of maintenance meetings says the miss refills from the victim entry. An ordinary eviction behaves the same, which bears on the hits on victims in flight. |
| The memory interface checker's `read_after_write` compares a read with every open write of its line | `write_after_write` now compares only with older writes. A read issued while a younger write of its line is open would fire `read_after_write` although memory order is kept. No run has shown it. |
| The tracker proof is bounded at 10 cycles | k-induction of the tracker does not close and PDR did not finish in 15 minutes. |
| The whole-bank proof reaches no fill, grant or snoop | `alq_bank:bmc` checks 11 cycles from reset, and each further cycle costs minutes. The first fill is decided at cycle 17, the first grant leaves at cycle 22 and the first snoop at cycle 32 with the stimulus of `alq_bank:cover` (by hand, 13 minutes with bitwuzla), so exclusive ownership at the ports and the answers to grants and snoops are checked in the bank tests only. A run of `alq_bank:bmc` at depth 30 by hand found no failure in 16 cycles from reset, which took 26 minutes, and was stopped during the next cycle after 40 minutes. |
| `make pnr` is not part of CI and has not passed | Coverage and the formal proofs joined `make ci` once every unit ran at the top level. No block has been routed. |
| The top build relies on a private method of cocotb's Verilator runner to build with only the top's ports visible | A cocotb upgrade can break it. It makes the model several times faster. |
| CI takes about twenty minutes | `make ci` runs lint, elaboration, the suite with coverage, the proofs and the CI mutants side by side. On 8 cores with `CORES=8` and nothing else running, `.ci/run` on a fresh clone took 18 minutes, and the parts took: lint 109 s, elaboration 433 s, proofs 473 s, mutants 707 s, and the suite with coverage 1,065 s, most of it behind the top build. Coverage costs about a third more processor time than `make test`. |
