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
- Per bank: a two-entry intake queue per source and pipe, oldest-first
  arbitration with replay, two lookup pipes, one active
  transaction per line with chaining, back-invalidation on inclusive eviction,
  tree pseudo-LRU under per-port and per-I/O-class way masks, victim refill
  from the victim buffer, also while the victim's memory write is open.
- Far atomics in every bank: 32- and 64-bit swap, add, and, or, xor, signed
  and unsigned min and max, and compare-and-swap under exclusive ownership,
  with back-to-back forwarding of the last written row, counted per bank.
- The I/O-coherent AXI4 slave: INCR, WRAP and FIXED bursts of any size and
  strobe, full and partial line writes with snoop-invalidate before commit,
  B and R of each AXI ID independent of other IDs (writes of one ID commit in
  AW order, R bursts of different IDs interleave at line boundaries), 64 read
  lines for read misses, reads of modified lines from the owning L1, and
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
model in seven configurations and the pipeline model), `make model-full` the
longer message-model runs, `make profile` the use case 1 latency breakdown and
the use case 2 tracker life on a build with the internal queues visible, and
`make mutants` every mutant. The mutant table has 98 rows: 93 killed, 3
equivalent, 1 waived and 1 retired. `make mutants-ci` runs the 77 killed
rows marked for CI, and `make mutants` also the 16 killed rows left out of
CI.

`make synth` synthesizes and times the units one by one on ASAP7 with the
OpenROAD flow (port ingress, port egress, I/O port, memory interface, control,
prefetcher, maintenance engine and bank, each at full size, and the bank's
arbiter, lookup pipe, data path, victim buffer, atomic unit, tracker and snoop
engine at the bank's parameters), because the whole top, about 2.44 million
cells by the sum of its unit instances, is too large for the machines here. `make pnr` places and routes `alq_ctrl` whole,
`alq_mem_if` at 16 trackers and 32 reads and writes outstanding, and the
bank's parts at the parameters of a bank with 64 sets, 4 ways, 8 trackers and
4 victims, from one config and SDC in `syn/`, checks that each routed netlist
leaves reset with every control output known, runs one case of the unit's own
testbench on it where the build names one, and checks every report with
`syn/check_reports.py`. Every signal
between units has a budget in `syn/budgets.tcl`, from which the SDC sets each
port's input and output delays, so that two unit runs that pass mean the path
between them fits the cycle (architecture chapter, Synthesis, Budgets between
units). File lists are `rtl/alq.f` for
simulation and `rtl/alq_syn.f` for synthesis.

The integration chapter gives the port groups, parameters, reset sequence, file list, macros and port budgets for placing the block on a chip.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible,
rumur, and cocotb 2.1.0, pyuvm 5.0.0, cocotb-coverage 2.0,
cocotbext-axi 0.1.28 and cocotbext-apb 1.1.0, each as named in the
requirements.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Use case 1, line transfers per cycle, 8 ports, 80% reads | at least 3.2 | 3.250 with the bank intake, before the bank's outputs were registered, and passed on the merged design | `make test` (`dv/tests/top`, `use_case1_bandwidth`); breakdown by `make profile` |
| Use case 1, first data beat of an uncontended hit | at most 14 cycles | 12 cycles, one more than before the bank intake | `make test` (`use_case1_hit_latency`) |
| Use case 2, memory read data in lines per cycle, prefetcher off | at least 0.85 | 0.899, in a window where every miss evicts a dirty line (memory writes 0.897 a cycle) | `make test` (`use_case2_streaming`); breakdown by `make profile` |
| Use case 2, prefetcher on at its reset distance and threshold | at least 0.85 | 0.899, but no prefetch placed in the window (expected failure) | `make test` (`use_case2_streaming_prefetch`) |
| Prefetcher gain, four ports with two misses open each, distance 8, stride one: lines per cycle off and on, gain, placed prefetches used | 0.0457 off and 0.2210 on within 15%, gain at least 85% of 4.83, at least 80% used (derived in the architecture chapter, Prefetcher) | 0.0449 and 0.2168, gain 4.82, 468 of 503 used (0.930) | `make test` (`prefetch_gain_stride_one`) |
| Prefetcher gain, as above at stride four | the same | 0.0449 and 0.2168, gain 4.82, 468 of 503 used (0.930) | `make test` (`prefetch_gain_stride_four`) |
| Prefetcher gain on hits, four ports with one miss open each, distance 16, stride four: lines per cycle off and on, gain, placed prefetches used | 0.0229 off and 0.2857 on within 15%, gain at least 85% of 12.50, at least 80% used and 80% of demands answered within 14 cycles | 0.0225 and 0.2857, gain 12.71, 808 of 872 used (0.927), 99% within 14 cycles | `make test` (`prefetch_gain_hits`) |
| Use case 3, longest lock wait of a port, in acquisitions by other ports (ticket and array locks) | at most 7 | 7 | `make test` (`use_case3_ticket_lock`, `use_case3_array_lock`) |
| I/O slave, full-line writes and reads at once, 128-bit beats per cycle each way, one ID and eight IDs | 1.0 | 1.000 | `make test` (`io_throughput`) |
| I/O slave, full-line reads that miss, R beats per cycle, one ID and eight IDs | 1.0 | 1.000 | `make test` (`io_throughput_read_miss`) |
| I/O slave alone, full-line reads that miss with the banks answering after 165 cycles, R beats per cycle, one ID and four IDs | 1.0 | 1.000 | `make test` (`dv/tests/io_port`, `read_miss_throughput`) |
| I/O slave alone, full-line reads that miss with the banks answering after 150 to 190 cycles, R beats per cycle over the middle 80% of the beats, one ID and four IDs | 1.0 | 1.000 | `make test` (`dv/tests/io_port`, `read_miss_jitter_throughput`) |
| Back-to-back atomics in one bank, per cycle: one word, one line alternating halves, 64 lines | none stated | 0.249, 0.171, 0.981 with the bank intake (0.249, 0.173, 0.994 before) | `make test` (`dv/tests/bank_unit`, `atomic_rates`) |
| Flush after random traffic (a full walk of the 32,768 ways with few lines valid) | 4,096 cycles at one operation per pipe and cycle | 4,244 cycles | `make test` (`flush_after_traffic`) |
| Flush of a full cache, every line dirty, command to completion interrupt | at most 40,960 cycles (32,768 lines at one line a cycle, plus a quarter) | 32,769 cycles on an earlier design, and passed on the merged design, with the lines written equal to the lines dirty in the model and no line evicted during the fill | `make test` (`flush_time_full_cache`) |
| Flush of a full cache, every line clean, command to completion interrupt | at most 5,120 cycles (32,768 ways at one operation per pipe and cycle, plus a quarter) | 4,473 cycles | `make test` (`flush_time_full_cache`) |
| Clean by address of a line modified in an L1, command to completion interrupt | none stated | 77 cycles | `make test` (`maint_done_interrupt`) |
| One bank, use case 1 traffic, grants per cycle | 0.8 | 0.87 | `make test` (`dv/tests/bank_unit`, `test_bank_throughput`) |
| `alq_ctrl` placed and routed at 480 MHz: cells, nets unrouted, router DRC errors, worst setup and hold slack at the slow (WC) and fast (BC) corners, routed netlist from X and one testbench case | every net routed, no DRC error, no negative slack | 24,904 cells, 0, 0, setup +77.7 ps and +159.6 ps, hold +33.1 ps and +19.3 ps; leaves reset with every control output known, and `way_masks` passes on the routed netlist | `make pnr` (`alq_ctrl:alq_ctrl::ctrl/tb_alq_ctrl/way_masks`, 2 h 35 min beside the tests) |
| `alq_atomic` placed and routed at 480 MHz: cells, nets unrouted, router DRC errors, worst setup and hold slack at the slow (WC) and fast (BC) corners, routed netlist from X and one testbench case | every net routed, no DRC error, no negative slack | 10,941 cells, 0, 0, setup +832.9 ps and +1,178.8 ps, hold +44.9 ps and +16.5 ps; leaves reset with every control output known, and `back_to_back_forwarding` passes on the routed netlist | `make pnr` (`alq_atomic:alq_atomic::bank_unit/tb_atomic_unit/back_to_back_forwarding`, 1 h 46 min) |
| `alq_mem_if` at 16 trackers and 32 reads and writes outstanding placed and routed at 480 MHz, as above | the same | 23,759 cells, 0, 0, setup +69.0 ps and +275.7 ps, hold +50.4 ps and +17.0 ps; leaves reset with every control output known, and `random_traffic` passes on the routed netlist | `make pnr` (`alq_mem_if_t16`, its detailed routing and the rest 37 min after the run stopped there for want of memory) on the sources of c2775e1, the same at f1e8d7e |
| `alq_bank_arb` (full size, the bank's arbiter with its intake) placed and routed at 480 MHz, as above | the same | 25,998 cells, 0, 0, setup +2.6 ps and +121.2 ps, hold +49.3 ps and +20.2 ps; leaves reset with every control output known, and `random_issue` passes on the routed netlist | `make pnr` (`alq_bank_arb`, 42 min from global routing) on the sources of 4d476bf, the same at f1e8d7e |
| `alq_victim_buffer` at 4 victims placed and routed at 480 MHz, as above | every net routed, no DRC error, no negative slack | 16,763 cells, 0, 0, setup +330.2 ps and +701.7 ps, hold +37.8 ps and +13.9 ps; leaves reset with every control output known, and `random_victims` passes on the routed netlist | `make pnr` (`alq_victim_buffer_v4`, 55 min) on the sources of c2775e1, the same at f1e8d7e; test by `make netlist NETLIST_FROM=final` |
| `alq_snoop_engine` at 8 trackers and 4 victims placed and routed at 480 MHz, as above | the same | 4,762 cells, 0, 0, setup +87.2 ps and +347.0 ps, hold +44.9 ps and +16.9 ps; leaves reset with every control output known, and `random_snoops` passes on the routed netlist | `make pnr` (`alq_snoop_engine_t8_v4`, 12 min) on the sources of c2775e1, the same at f1e8d7e; test by `make netlist NETLIST_FROM=final` |
| `alq_tracker` at 8 trackers placed and routed at 480 MHz, as above | the same | 12,473 cells, 0, 0, setup +266.9 ps and +400.0 ps, hold +27.3 ps and +18.2 ps; leaves reset with every control output known, and `random_transactions` passes on the routed netlist | `make pnr` (`alq_tracker_t8`, 42 min) on the sources of c2775e1, the same at f1e8d7e; test by `make netlist NETLIST_FROM=final` |
| `alq_bank_pipe` at 64 sets, 4 ways, 8 trackers and 4 victims placed and routed at 480 MHz, as above | the same | 16,560 cells, 0, 0, setup +171.2 ps and +610.2 ps, hold +29.9 ps and +13.6 ps; leaves reset with every control output known; the pipe has no testbench of its own, so no case runs on it | `make pnr` (`alq_bank_pipe_s64_w4_t8`, 45 min) on the sources of f1e8d7e |
| Full-size bank after synthesis at 480 MHz, slow corner: worst setup slack, cells, flip-flops, macros | 0 ps or more | +21.8 ps under the budgets between units (worst path from `egr_bank_rsp_ready_i` into an rsp queue), total negative slack 0; 391,003 cells, 56,885 flip-flops, 101 macros | `make synth` (`alq_bank:alq_bank:`, 49 min) on the sources of f1e8d7e |
| Worst setup slack of every other unit after synthesis at full size, slow corner, top-level units under the budgets between units | 0 ps or more | +5 ps or more | `make synth`, see the table below |
| Message model, two L1s, I/O agent, one request per L1 | completes | 3,185,453 states, no error | `make model` |
| Message model, two L1s, no I/O requests, no atomics | completes | 2,441,252 states, no error | `make model` |
| Message model, two L1s, atomics, one request per L1 | completes | 202,937 states, no error | `make model` |
| Message model, three L1s, atomics, one request per L1, no I/O requests | completes | 863,056 states, no error | `make model-full` |
| Message model, one L1, atomics, victim entries matched while their memory write is open, two victim entries | completes | 323,138 states, no error | `make model` |
| Message model, one L1, I/O writes with fill errors, victim entries matched while their memory write is open | completes | 334,285 states, no error | `make model` |
| Message model, one L1 with one request, I/O writes on two AXI IDs, a flag never read ahead of its data | completes | 2,151,383 states, no error | `make model` |
| Pipeline model, one pipe, three lines in one set | completes | 946,383 states, no error | `make model` |
| Formal, bank decisions: directory rules and grants at two ports and two ways | proved | proved, unbounded | `make formal` (`alq_bank_decide`) |
| Formal, tracker at two ports and four trackers: one head per line, chain order, no entry lost or allocated twice, wake, re-entry and memory read bounds | proved | proved, unbounded, by k-induction at depth 2 (12 s), and again with an I/O write allocated with its memory write pending (10 s); a chained request is covered at step 3 and its wake at step 5 | `make formal` (`alq_tracker`) |
| Formal, whole bank at two ports, four sets, two ways, four trackers, two victims, with the L1s, egress and memory answering at once and zero data: answers, directory rules and exclusive ownership at the ports | proved | no failure in 14 cycles from reset with free request timing, which covers the first decisions and memory reads, nor in 40 cycles with both ports requesting only line 0, past the first fill (cycle 19), grant (24), snoop (35) and its answer (36), nor in 36 cycles with both ports requesting three lines of one set, past the first back-invalidation of a line held in an L1 (33), nor in 60 cycles of that run by hand, past the victim's memory write (40), a miss of the evicted line served from its victim entry (44) and a fill of an evicted line read from memory (54) | `make formal` (`alq_bank:bmc`, `alq_bank:one_line`, `alq_bank:evict`); `alq_bank:evict_deep` and the cover cycles by `make formal FORMAL_TASKS=alq_bank:one_line_cover` and `FORMAL_TASKS=alq_bank:evict_cover`, outside CI |
| Use case 3, longest lock wait of a port in cycles: test&set with backoff, test-and-test&set, LR/SC, ticket, array, barrier | none stated | 2,927, 7,847, 3,795, 1,164, 911, 542 | `make test` (`use_case3` group, written to `build/top/use_case3/use_case3_figures.txt`) |
| Line and branch coverage of the RTL, all units together, and the bank cover points | 90%, and every bin hit | 100.0% of lines (3,820 of 3,820) and 99.8% of branch arms (3,804 of 3,810), every bin hit but the two listed gaps | `make coverage` (in `.ci/run` on f1e8d7e) |

### Synthesis of the units

Each row is one `make synth SYNTH_BUILDS="ENTRY"` run of the build entry
named, at full size on ASAP7, timed at the slow corner before placement.
Every row was measured on the synthesized sources of main at f1e8d7e (the
files of `rtl/alq_syn.f` are the same there as in each run). Cells exclude
macros. The top-level units are timed under the budgets between units of
`syn/budgets.tcl`, and the bank's parts keep a quarter of the period at each
port, because their paths between one another are timed in the whole bank.
No row has negative slack, so every total negative slack is 0.

| Unit | Build entry | Cells | Flip-flops | Macros | Worst setup slack |
|---|---|---|---|---|---|
| Port ingress | `alq_port_ingress:alq_port_ingress:` | 49,649 | 7,036 | 0 | +100.2 ps |
| Port egress | `alq_port_egress:alq_port_egress:` | 25,861 | 3,548 | 0 | +78.1 ps |
| I/O port | `alq_io_port:alq_io_port:` | 84,033 | 14,829 | 10 | +60.1 ps |
| Memory interface | `alq_mem_if:alq_mem_if:` | 49,217 | 7,002 | 1 | +108.4 ps |
| Control | `alq_ctrl:alq_ctrl:` | 20,910 | 3,479 | 0 | +157.2 ps |
| Prefetcher | `alq_prefetch:alq_prefetch:` | 25,568 | 3,589 | 0 | +305.1 ps |
| Maintenance engine | `alq_maint:alq_maint:` | 20,124 | 3,589 | 0 | +23.6 ps |
| Whole bank | `alq_bank:alq_bank:` | 391,003 | 56,885 | 101 | +21.8 ps |
| Bank arbiter with its intake | `alq_bank_arb:alq_bank_arb:` | 23,935 | 3,610 | 0 | +45.9 ps |
| Lookup pipe | `alq_bank_pipe:alq_bank_pipe:` | 35,743 | 4,701 | 13 | +249.7 ps |
| Bank data path (sub-banks, slot store, victim buffer, two atomic units) | `alq_bank_data:alq_bank_data:` | 159,798 | 28,589 | 75 | +78.8 ps |
| Victim buffer | `alq_victim_buffer:alq_victim_buffer:` | 21,983 | 3,564 | 6 | +414.3 ps |
| Atomic unit | `alq_atomic:alq_atomic:` | 10,470 | 1,871 | 0 | +1,108.7 ps |
| Tracker with its I/O logic | `alq_tracker:alq_tracker:` | 86,690 | 7,368 | 0 | +179.9 ps |
| Snoop engine | `alq_snoop_engine:alq_snoop_engine:` | 20,782 | 1,999 | 0 | +89.6 ps |

The maintenance take (`bank_maint_take_o`), which missed by 32.1 ps in the
whole bank while it was decided by the pipe's issue choice, now leaves a
two-entry queue at the bank's maintenance port and meets its budget.

## Known issues

| Issue | Reason |
|---|---|
| The prefetcher places no prefetch in the use case 2 window | With about 47 of the 48 trackers of each bank busy, the throttle at its reset threshold of 36 drops every prefetch chosen in the window, so a streaming workload near the tracker limit runs at the same rate with the prefetcher on as off, and `PF_DROPPED` counts every prefetch. `use_case2_streaming_prefetch` meets the rate but fails its check that prefetches were placed and used, and is an expected failure. At the target rate fewer than 36 busy trackers would need less than 169 cycles of tracker time per line, below the memory round trip and the WriteBack together (architecture chapter, Prefetcher). |
| Streaming misses are limited by the trackers and then by the slot store's write port | A line holds tracker entries for 210 cycles (183 for the miss, 27 for the WriteBack), so a bank carries at most 0.229 lines a cycle and the block 0.91, 6% above the use case 2 target. A streaming workload therefore sees requests replayed for want of a tracker (`BANK_REPLAY_NO_TRACKER`) and gains nothing from more misses in flight. Behind the trackers, memory data takes the single slot write port in 45% of cycles and a snoop or WriteBack beat waits for it in 37% (`make profile`). |
| A refused atomic can still leave a clean line dirty under traffic | When another command on the line, or a second atomic to a clean line of the same lookup pipe, comes before the poison is found, the line stays dirty and is written to memory once more than needed (architecture chapter, Refused atomic). The bank tests of `tb_bank_atomic_races` (`dv/tests/bank`) create these races at both sizes. Values, L1 states and memory stay correct, and the extra write is seen when the other request is accepted within 11 cycles of the atomic. ECC injection applies to slot writes only, never to an atomic's row write. |
| A hit on a victim entry whose write is in flight is not certain when the buffer is nearly full | When fewer than two victim entries are free, an entry whose memory write has been sent is given up, so that streaming keeps entries to evict into. A later miss on that line then reads memory behind the write, as the interface specification allows, and takes a memory round trip instead of a hit in the buffer. |
| A maintenance operation also waits for unrelated victim writes | At the drain that ends an operation, every victim entry then valid or with a memory write open is held until its writes are answered, because the bank does not match lines against victim writes. Under write traffic this keeps `MAINT_STATUS` busy for up to one more memory write latency and the write beats of the held entries. The write-error bit of `MAINT_STATUS` is set by any memory write error while the operation is busy, on its own lines or not, so the longer wait also widens that window. |
| `make pnr` has not passed for every build | `alq_ctrl`, `alq_atomic`, `alq_mem_if_t16`, `alq_victim_buffer_v4`, `alq_snoop_engine_t8_v4` and `alq_tracker_t8` pass every check (see the results). The bank arbiter (`alq_bank_arb`) missed setup at WC by 15.0 ps on its first layout, on the pop output through the atomic test of a port's queue head (`ing_bank_req_i` to `bank_ing_req_pop_o`). A port's atomic is now marked by two opcode bits, which the port opcode set allows and the intake's checker asserts (4d476bf), and its second layout passes every check with +2.6 ps, the thinnest margin of the routed builds; its worst path now runs from `init_done_i` to the pop. The lookup pipe (`alq_bank_pipe_s64_w4_t8`) passed every check on its second layout; its first left reset with the maintenance retry flag unknown until the first result, which is now held low without a result. `alq_bank_data_s64_w4_t8` has not been placed: its run was stopped in synthesis to leave memory to the arbiter's layout and the CI run. The detailed router takes 5 to 9 GB a build, and several runs were stopped by the kernel for want of memory and resumed from their last finished stage. The bank part layouts' own netlist test step could not start because the Python environment was missing when they began, and their cases were run on the routed netlists with `make netlist NETLIST_FROM=final`. The reduced bank as a whole (about 18 GB) was not routed. Unit runs do not cover clock skew between units. |
| The block is large for its job | The units add up to about 2.44 million cells, counting each instance once (four whole banks of 391,003 cells and the top-level units of the table above), and the banks hold about 64% of them. The atomic operands have left the request queues and the sub-bank queues, which saved about 157,000 and 17,000 cells. No flip-flop array of the data path or the tracker over 4,096 bits allows one read and one write a cycle, so none moved into a register-file macro (architecture chapter, Flip-flops). The I/O port grew by about 53% from its in-order design with its per-line and per-ID state and its head and output registers. |
| A request can replay at once again and again while a victim entry is held by a maintenance operation | A request that finds the only free victim entry offered to the other pipe replays without waiting, so that it takes the entry on the next turn. Free is judged here from the entries' valid bits, so an empty entry that the drain of a maintenance operation holds counts as free, and the request replays every few cycles until the operation releases it. Each replay takes an issue slot of its lookup pipe and counts in `BANK_REPLAY_NO_VICTIM`. |
| A write of the I/O slave that waits for an older write of its line holds back every later write | Writes are sent to the banks one at a time in the order of their last W beats. The oldest is not sent while an older write of its line lies between its send and its commit, or while its bank has yet to accept the write sent to it before. This keeps the deadlock rules of the interface specification, but a rewrite of a line still in flight delays the commit and B response of every later write, on every AXI ID and line. |
| Test-and-test&set and LR/SC locks are unfair | Neither orders its waiters, and the releasing port wins the lock again and again, so in use case 3 the longest wait of a port is 7,847 cycles under test-and-test&set and 3,795 under LR/SC, against 1,164 and 911 under the ticket and array locks. Every port still completes its acquisitions. The specification bounds the wait only for locks that order their waiters with one fetch-and-add. |
| The prefetcher is off at reset and loses training samples under load | `PF_CTRL` resets to zero, so software must enable the prefetcher. Each port queues two requests for training and one request a cycle is trained, so a request that finds its port's queue full is not seen, which delays the confirmation of its stream. `PF_USED` counts demand requests that found a prefetch placed ahead, not hits in the banks. |
| The whole message model did not finish | Every agent with two L1 requests and two lines was stopped after 12.35 million states (two L1s) and 8.02 million (three L1s), with no error in the states explored. The runs with victim entries in flight and with two I/O write IDs have one L1, because every run with two L1s passed five minutes. The architecture chapter lists the configurations that finished and what each leaves out. |
| A control transfer in the first two cycles after reset waits | The register chapter (Transfers) gives the timing at the pins of `alq_top`. The block's reset ends two cycles after `rst_ni` rises, so a transfer set up in the first or second cycle takes two or one wait states and completes with correct data, as `registers_first_cycle_after_block_reset` checks. `registers_first_cycle_after_reset` keeps the chapter's earlier sentence, that a transfer in the first cycle after `rst_ni` rises has no wait states, and stays an expected failure. |
| The protocol-error log of a port holds 15 reports | A report that arrives while 15 are waiting is lost, so `CNT_PROTOCOL_ERR` reads low after a burst, and a report queued behind the first carries the first one's line address into `ERR_ADDR_LO` and `ERR_ADDR_HI`, as the interface specification states (`protocol_log_overflow`, `dv/tests/top_unit`). |
| Two seeds of the bank's I/O random test fail on their own mix | `io_random_traffic` asks for more than five full-line I/O writes, and seeds 105 and 111 issue five, so they end on that check and not on a check of the bank. Both are expected failures. |
| The equivalence proofs of mutants 12 and 31 are outside CI | `make formal-mutants` runs them. The eqy proof of row 12 boxes the bank's two rsp queues, which never see srsp data, and took 38 minutes with three jobs on a loaded machine. The SymbiYosys proof of row 31 on the I/O send queue passes by k-induction in about a minute. |
| The whole-bank proofs in CI are bounded | `alq_bank:bmc` checks 14 cycles from reset with free request timing, which covers the first decisions and memory reads but no fill. `alq_bank:one_line` (40 cycles, both ports on line 0) passes the first snoop answer but chooses no victim. `alq_bank:evict` (36 cycles, three lines of one set) passes the first back-invalidation, and its victim's memory write and the refills are checked only by `alq_bank:evict_deep` (60 cycles, about 45 minutes) outside CI. `alq_bank:prompt` (every port requesting whenever it has none open, depth 40, outside CI) showed no failure in its first 29 cycles and was stopped there. |
| The tuned Verilator builds rely on a private method of cocotb's runner | `dv/sim_util.py` overrides `_build_command` of cocotb's Verilator runner to build the top with only its ports visible and to set the build's jobs and optimisation. A cocotb upgrade can break it. The ports-only build makes the top-level model several times faster. |
| Some directed checks are looser than their case | The bank testbench's drain can return before a WriteBack's install pass re-enters the pipe, which can move a request timed just after it (`writeback_ahead_keeps_free_way` waits 20 cycles for this reason). `atomic_backlog_fairness` shows at most 112 of the 188 older requests that the bound allows ahead of an atomic, because a request already in the intake returns no credit and the seven ports' ingress entries hold 112. |
