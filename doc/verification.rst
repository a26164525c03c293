Verification
============

Alenquer-L2 is verified in two cocotb testbenches on Verilator. The top-level
testbench drives the whole block through its ports: eight L1 models on the
coherent ports, two AXI memory models on the memory masters, and an APB
master on the control port, and the I/O tests add a DMA master on the I/O
slave. The bank, as the hardest unit, also has a testbench of its own
that drives one ``alq_bank`` at its boundary. Both testbenches are written
from the interface specification, and their expected values come from the
transaction-level reference model or from the specification's tables, never
from the design. Where the design and the specification disagree, the
specification decides.

Every test is built with assertions enabled and random initial state
(``--x-initial unique``, ``--x-assign unique`` and
``+verilator+rand+reset+2``), runs on a fixed seed and is self-checking.
``make test`` runs all of them under pytest.

Shared components
-----------------

The shared components sit in ``dv/tb`` and are used by both testbenches.

.. list-table::
   :header-rows: 1

   * - Component
     - Job
   * - L1 model
     - An MESI cache per coherent port that follows the L1 obligations of the
       specification. It talks to a port object of five channel queues with
       credit counters, runs port programs of loads, stores, LR/SC, atomics
       and fences, and has a configurable size, number of outstanding misses
       and writeback entries, and credit return delay.
   * - Reference model
     - Keeps the expected value of every word in each line's serial order
       (the order in which stores are performed), the holders of every line,
       and every outstanding request. It checks each load and each grant
       against the expected value, single writer or many readers on every
       state change, and completion within the watchdog bound. It also
       places every atomic in its line's serial order, as described below.
   * - Port programs
     - Generators of L1 operations for the synchronization of use case 3:
       test&set with exponential backoff, test-and-test&set, an LR/SC lock,
       ticket and array locks on far fetch-and-add, each guarding a counter
       updated with plain loads and stores, a far fetch-and-add counter, an
       LR/SC counter and a sense-reversing barrier. A lock log records when
       each acquisition was asked for, ordered, taken and released.
   * - AXI memory model
     - A sparse word store with per-word poison behind each memory master,
       with latency, reordering between IDs, protocol checks and injected
       error responses.

Atomics in the reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An atomic is performed at the bank while no L1 holds its line, so the
reference model places it in a gap, which runs from the cycle the last L1
holder of the line leaves to the next grant of the line. The old value that
the atomic returns and the line data of the grant that closes the gap are
the only observations. When every atomic of a line has been answered, the
model searches, word by word and gap by gap, for an order of the atomics
that takes the word from its value when the gap opened to the value of the
closing grant, returning each atomic's old value on the way. An atomic may
fall in any gap that overlaps the interval from its request to its result.
No such order, or an atomic that overlaps no gap, is an error (the second
means it was performed while an L1 held the line). Until the atomics settle,
the words they touch are taken from the closing grant as seen.

The model also checks the status rules of the specification: a misaligned
atomic or one with an unknown operation must get ``StatusUnsupported``, an
atomic on a word known to be poisoned ``StatusPoisoned``, a failed atomic
returns zero data, and a 32-bit result has bits 63:32 zero.

Bank testbench
--------------

The bank testbench replaces the port ingress, the port egress and the memory
interface around one bank.

.. list-table::
   :header-rows: 1

   * - Part
     - Behaviour
   * - Request queues
     - One queue per source and lookup pipe, presented on
       ``ing_bank_req_valid_i`` and ``ing_bank_req_i``. A request is queued
       with its age stamp when the L1 sends it against a req credit, leaves
       the queue when ``bank_ing_req_pop_o`` is asserted, and returns its
       credit then.
   * - srsp
     - One queue per port with a random valid pattern, each flit costing an
       srsp credit that is returned when the bank accepts it.
   * - Egress sinks
     - Random ready on the rsp lane, on both dat lanes and per snoop target.
       Each accepted message reaches its L1 after a random transit delay,
       in order per channel and against the L1's credits, with nothing
       ordering one channel against another.
   * - Memory model
     - Reads return after a random latency, in any order between entries,
       with the beats of different reads interleaved. Write data is paired
       with write requests in order. A read or write of a line that has a
       write outstanding is held from the write's acceptance until its
       completion, as the memory interface does. Reads and writes can be
       given error responses, and write ready or write data ready can be held
       low.
   * - Control inputs
     - All-ones way masks unless a test confines a port, and a one-cycle ECC
       injection pulse.

The adapter checks the bank's own handshake rules on every cycle. A valid
that has not been accepted must stay asserted with the same payload, a snoop
must stay unchanged until every target has taken it, and no request is popped
and no message is sent before ``bank_init_done_o``. A pipe must pop the oldest
of the heads presented to it (ages compared modulo 2^16). Every grant,
writeback and snoop id must carry the bank's number in bits 7:6 and name a
tracker or victim entry, and a read entry must not be reused while its read is
open. A write tag may be reused before its
completion, because a victim entry is freed when its write data is accepted.

Directed tests use a scripted port in place of the L1 model. It issues single
requests, answers snoops from its current state after a chosen delay, and can
hold its acknowledgments or its snoop answers to build crossings. A line
checker shared by the scripted ports checks single writer or many readers at
every grant and snoop, compares the data of every grant with the last value
written to the line, and checks that the memory writes of a line never go back
to an older value. The scripted port also fails a test when a WriteBackAck
arrives before the port has given the WriteBack's data to a snoop, and when a
WriteBackGo arrives after it has.

Constrained random tests connect one L1 model per port to the adapter and
check every value with the reference model. Each port runs 80% loads and 20%
stores over a few sets with more lines per set than the bank has ways, half of
them on three hot lines, with random evictions from small L1s and one or two
writeback entries per L1. Every interface has random backpressure, and one
interface at a time is also held for 10 to 120 cycles so that messages cross
inside the bank. The L1s grant random credits between 1 and 15, and the test
ends with every port reading back every line. A request still open after
20,000 cycles fails the test.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Ports
     - Sets
     - Ways
     - Trackers
     - Victims
     - Bank
   * - small
     - 2
     - 4
     - 2
     - 4
     - 2
     - 1
   * - small4
     - 4
     - 4
     - 2
     - 4
     - 2
     - 1
   * - io
     - 4
     - 4
     - 2
     - 8
     - 2
     - 1
   * - full
     - 8
     - 512
     - 16
     - 48
     - 16
     - 2

The directed tests run at size small4, which gives the three ports and a helper
port that several cases need, except ``subbank_full``, which needs the sets
that share a sub-bank at full size. The random test runs at all three sizes.

Bank tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Covers
   * - ``directory_table``
     - Every row of the specification's request table for ReadShared,
       ReadUnique, Upgrade, Evict and WriteBack, on a miss and on an L2 hit.
       The snoops sent, the answer, whether memory is read and the final
       holders are compared with the table, and a later read checks the
       directory and the data.
   * - ``atomic_unsupported``
     - An Atomic is answered ``RspAtomicResult`` with ``StatusUnsupported``
       and sends no snoop. This checks the interim answer and is removed when
       the atomic unit is built.
   * - ``same_line_pairs``
     - Requests to one line from two ports in every feasible ordered pair of
       ReadShared, ReadUnique, Upgrade, WriteBack and Evict, presented in the
       same cycle and one and two cycles apart, and three and four cycles
       apart for the pairs of reads and Upgrades.
   * - ``ack_cycle``
     - A same-line ReadShared or ReadUnique presented from six cycles before
       to eight cycles after the release of the holder's acknowledgment.
   * - ``same_set_distance``
     - Two lines of one set, each taken by a different port, at distances of
       0 to 4 cycles. Both owners must then be snooped by a later reader.
   * - ``back_invalidation_waits``
     - A miss whose victim is modified in an L1 while a ReadShared or
       ReadUnique to the victim line waits. The back-invalidation answer is
       held for 60 cycles, and the waiting request must get the L1's data.
   * - ``back_invalidation_sharers``
     - The same with a victim that is dirty in the L2 and shared by two
       ports, one of which sends an Upgrade that must become GrantM with
       data.
   * - ``upgrade_race``
     - An Upgrade against another port's ReadUnique or Upgrade at distances of
       -2 to 3 cycles. At least one Upgrade must lose and get GrantM with
       data. An Upgrade held in its queue until the rival owns the line must
       send SnpFwd to the owner and get GrantM with data.
   * - ``snoop_meets_writeback``
     - A ReadShared or ReadUnique whose snoop meets the holder's WriteBack,
       at distances of -3 to 3 cycles.
   * - ``writeback_ack_after_snoop``
     - A WriteBack sent while its holder's snoop is stalled in the egress, for
       SnpFwd, SnpDown and back-invalidation. The WriteBack must stay
       unanswered until the snoop has been answered, and must then be stale.
   * - ``forward_meets_evict``
     - A SnpFwd crossing the holder's Evict of an E line. The grant carries
       the L2 copy.
   * - ``writeback_crossing``
     - Two ports, each with a modified line and one WriteBack, sending
       crossing ReadUniques.
   * - ``victim_refill_and_evict``
     - A dirty victim waits for write data, is refilled by a miss, is written
       and evicted again, and is then read. W is held low throughout.
   * - ``memory_order_behind_victim``
     - A miss on a line whose victim write is held at the write request or
       at the write data. The read must return the victim data.
   * - ``double_bit_dirty_victim``
     - A double-bit error injected into a dirty line, which is then evicted.
       The memory write carries ``WUSER`` poison on that word, an
       uncorrectable error is logged, a later reader gets the word poisoned,
       and the poison survives a store and a WriteBack of the line.
   * - ``single_bit_corrected``
     - A single-bit error injected into a dirty line. The next read returns
       correct data and counts one correction, and a second read counts none
       because the line was rewritten corrected.
   * - ``memory_read_error``
     - A read error gives a grant with ``StatusBusError``, the line is not
       allocated and the error is logged with its line.
   * - ``memory_write_error``
     - A write error on a dirty victim is logged with its line.
   * - ``resource_limits``
     - More misses than trackers, and more misses to one set than it has
       ways. Every request must complete, and the tracker-full and
       ways-busy replay events must be seen.
   * - ``subbank_full``
     - Hits from eight ports to sixteen lines of one data sub-bank with both
       dat lanes stalled for 300 cycles, at full size. The sub-bank-full
       replay event must be seen and every request must complete.
   * - ``way_partition``
     - Ports confined to one way each. Misses of one port never evict the
       other port's line, which must still hit afterwards. Misses continue
       normally after the mask is widened.
   * - ``response_ids``
     - Only ``RspGrantMNoData`` and ``RspWriteBackGo`` carry an id on rsp,
       and every other response carries zero.
   * - ``protocol_error_dropped``
     - A completion acknowledgment for an idle transaction is logged as a
       protocol error and dropped, and the bank keeps working.
   * - ``reset_under_traffic``
     - Reset in the middle of traffic, with the ports and memory reset
       alongside, and new requests presented from the first cycle after
       reset. Nothing may be popped before ``bank_init_done_o``.
   * - ``random_traffic``
     - Constrained random traffic from L1 models as described above, on seeds
       11 and 12 at size small, 13 at small4 and 14 at full size.

Bank I/O tests
~~~~~~~~~~~~~~

The I/O tests drive the bank's I/O source queue, sink the write ready and the
read beats marked ``to_io`` on the response lanes, and send the commit beats.
Expected values come from the line checker, updated with the strobed merge
when the second commit beat is accepted. Like the I/O port, the testbench
shows no I/O write while the last one popped has not been accepted, and it
checks that every acceptance names that write and comes before its ready. They run at size io, whose eight
trackers let ``io_write_passes_way_wait`` hold four entries open and still
allocate.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Covers
   * - ``io_read_modified``
     - An I/O read of a line modified in an L1 sends SnpDown, returns the L1's
       data and leaves the L1 in S. Later reads find the data in the L2, and
       a read miss allocates.
   * - ``io_partial_write_modified``
     - A partial write to a line modified in an L1 sends SnpInv, merges over
       the L1's data without a memory read, and a later port read gets the
       merged line.
   * - ``io_full_write``
     - A full write invalidates two sharers, and a full write miss reads no
       memory and allocates.
   * - ``io_write_miss``
     - A partial write miss fills and allocates when a way is free. With the
       only way of its class held by a port's open transaction, it writes
       the merged line to memory with its tracker tag and does not allocate.
   * - ``io_write_poisoned_word``
     - A partial write over a line with three poisoned words clears the
       poison of the fully written word only, as a later I/O read shows.
   * - ``io_memory_read_error``
     - A memory read error on a partial write gives a ready with
       ``StatusBusError`` and leaves the line unallocated, and an I/O read of
       the failing line returns ``StatusBusError``.
   * - ``io_write_passes_way_wait``
     - The per-ID commit case C3: a one-way class mask, a port read woken
       without a way behind a failed fill, the first write chained behind it
       and the second write holding the way. The first write must become
       ready and be written to memory before the second commits. It also
       runs at size small4, where the second write finds only the last free
       tracker entry, offered to the pipes in turn.
   * - ``io_write_meets_writeback``
     - A partial write and the owner's WriteBack at distances of -4 to 4
       cycles. Both a taken and a stale WriteBack must be seen.
   * - ``io_read_meets_evict``
     - An I/O read that meets the owner's Evict. The owner must not be
       recorded afterwards.
   * - ``io_write_over_victim``
     - A partial write to a dirty line held only in the victim buffer refills
       from it, and a full write takes no data from it, with W held low.
   * - ``io_full_write_over_victim_no_way``
     - The case N1: a full write to a dirty line held only in the victim
       buffer, with W held low and every way of the set held open, goes to
       memory with its tracker tag. A later miss, with the ways free again,
       must wait for the old entry to drain and read the written data instead
       of refilling the old copy.
   * - ``io_way_masks``
     - I/O reads of two classes with different one-way masks, and prefetches
       for two ports with different one-way masks, each keep to their own way.
   * - ``io_write_accepted_with_entry``
     - The case C6: with all eight entries held by grants awaiting their
       acknowledgment, an I/O write must be retried for lack of a tracker and
       stay unaccepted for 200 cycles, then be accepted after an entry is
       freed and before its ready. A write chained behind an open transaction
       must be accepted at once and not be ready before that transaction
       ends.
   * - ``io_random_traffic``
     - I/O reads and partial and full writes, one at a time per line, under
       the random L1 traffic of ``random_traffic`` with random class masks,
       on seeds 15 and 16. Each word of an I/O read must hold a value that the
       word had during the read, and the L1 loads check every I/O write.

Atomic tests
~~~~~~~~~~~~

The atomic tests run at sizes small4 and full, on seed 4. Expected values
come from the reference model's arithmetic (``amo_word`` and ``amo_result``),
and every later grant of the line is compared with them by the line checker.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Covers
   * - ``atomic_arithmetic``
     - Every operation as a 64-bit word and as the lower and upper 32-bit
       halves of a word, on old values and operands drawn from the sign and
       carry boundaries of each size and at random. A swap sets the old value
       before each case, and a read of the line every 16 cases checks the
       bytes outside the word.
   * - ``atomic_compare_and_swap``
     - Compare-and-swap that succeeds and that fails, at both sizes, in both
       halves of a word and in the last word of the line.
   * - ``atomic_meets_holders``
     - An atomic on a miss, on an L2 hit with no holder, and meeting M, E,
       the requester's own M, S in two L1s, and S held by the requester and
       another L1. The snoops must be SnpInv to exactly the holders, memory
       is read only on the miss, no L1 holds the line afterwards, and a later
       ReadShared gets GrantE with the result and no snoop.
   * - ``atomic_dirty_line_written``
     - The line left dirty by an atomic is evicted, and the memory write
       carries the result.
   * - ``atomic_victim_hit``
     - An atomic missing on a dirty line held in the victim buffer, with W
       held low. The victim-hit event must be seen and memory must not be
       read.
   * - ``atomic_meets_writeback``
     - An atomic and the holder's WriteBack at distances of -3 to 3 cycles,
       and an atomic whose snoop is held in the egress while the WriteBack is
       sent. The held case must make the WriteBack stale and hand its data to
       the snoop.
   * - ``atomic_poisoned_word``
     - An atomic on a word with an injected double-bit error gets
       ``StatusPoisoned`` with zero data and an uncorrectable-error report,
       and an atomic on a clean word of the same line is performed. A later
       read finds the word still poisoned.
   * - ``atomic_errors``
     - Misaligned 64-bit and 32-bit atomics and the operations 10 and 15
       against a line held in M. Each gets ``StatusUnsupported`` with zero
       data, sends no snoop, leaves the holder in M and is reported as a
       protocol error.
   * - ``atomic_memory_read_error``
     - An atomic that misses and gets a memory read error gets
       ``StatusBusError`` with zero data, and the next atomic reads memory
       again.
   * - ``atomic_chains``
     - Three rounds of atomics of mixed operations from every port to one
       word, presented in the same cycle or one cycle apart, some rounds with
       a read and a store of the line between chains. A serial order must
       explain every old value, and at least ten same-line atomics must be
       popped within two cycles of the one before.
   * - ``atomic_release_by_store``
     - Design review finding R5. A test&set lock released by a store, with
       the next swap at 0 to 5 cycles after the store, with and without a
       WriteBack of the line between. Fetch-and-add before and after another
       port's store and WriteBack of the same word. The swap must find the
       lock free and the fetch-and-add must find the stored value.

Atomic unit tests
-----------------

The atomic unit has a test of its own, and a bank-level test drives atomics
through one full-size ``alq_bank`` with the bank testbench's L1 and memory
models. Expected values come from ``amo_apply`` of the shared protocol
package, an independent implementation of the operations.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Covers
   * - ``alu_against_reference``
     - ``alq_atomic`` alone: 4,000 random operations of both sizes and every
       kind, with operands, stored words and compare values drawn from sign
       and carry boundaries, garbage in the upper half of 32-bit operands,
       poisoned words, clears of the held row and result backpressure. The
       written row, its check bits, the old value, the status and the held
       row are checked, and each kind, forwarded and array operations,
       refusals and clears must each occur a minimum number of times.
   * - ``back_to_back_forwarding``
     - One row hammered with fetch-and-add every fourth cycle, each operation
       after the first forwarded.
   * - ``atomic_hit``, ``atomic_miss``, ``atomic_owner``
     - The directory rows of the specification for Atomic: no holder, a miss,
       an owner with dirty data, sharers with the requester among them, and
       the requester as owner. No snoop may be sent with no holder, and a
       miss reads memory once.
   * - ``release_by_store``
     - A swap lock released by a plain store, and a WriteBack between two
       fetch-and-adds. The forwarding count must not grow for the atomic
       after the plain write.
   * - ``same_line_chain``
     - Every port hammers one counter. The old values must be exactly the
       counts, and at least three quarters of the atomics must be forwarded.
   * - ``atomic_rates``
     - The atomic rates of the specification.
   * - ``forward_beside_array_reads``
     - A forwarded chain on one line beside atomics that read the array on
       another line of the same pipe. A forwarded start must have been held
       back for a row read three cycles earlier at least once.
   * - ``random_few_lines``, ``random_one_set``
     - Random requests and fetch-and-adds from eight ports to six lines, and
       to twenty lines of one set with evictions, back-invalidations and
       victim refills. Stores leave the counter word alone, every grant must
       show a count between the atomics answered and sent, and the old values
       must be exactly the counts.
   * - ``atomic_errors``
     - Misaligned and unknown atomics, a double-bit error injected into the
       atomic's word, an atomic to another word of that row, and a memory
       read error on an atomic miss.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Covers
   * - ``smoke``
     - Requests from the L1 models reach memory through the whole block and
       return checked data.
   * - ``three_processor_sequence``
     - The three-processor read and write sequence of the reference chapter
       on shared-memory multiprocessors, as its section "A 4-state (MESI)
       Write-Back Invalidation Protocol" runs it. Each step must give the
       chapter's states and data source.
   * - ``atomic_result``
     - A far fetch-and-add takes the owner's dirty data, returns the old
       value and leaves no L1 holder, and a later read gets GrantE with the
       result. A 32-bit compare-and-swap on the upper half of the word fails
       and then succeeds, and a misaligned atomic gets ``StatusUnsupported``
       and has no effect.
   * - ``use_case3_test_and_set``, ``use_case3_test_and_test_and_set``,
       ``use_case3_lr_sc_lock``, ``use_case3_ticket_lock``,
       ``use_case3_array_lock``
     - Use case 3. Eight ports each acquire the lock eight times, and each
       critical section increments a shared counter with a plain load and
       store. The counter must be exact, every port must complete its eight
       acquisitions, and no two critical sections may overlap. Each port's
       longest wait for the lock is reported. For the ticket and array locks
       no port may wait for more than seven acquisitions by other ports once
       its fetch-and-add has been answered, as the interface specification
       states.
   * - ``use_case3_fetch_add``
     - Eight ports each perform 24 far fetch-and-adds on one counter, which
       must be exact.
   * - ``use_case3_barrier``
     - Eight ports pass a sense-reversing barrier built on far fetch-and-add
       eight times. Every port must see every other port's arrival store
       after each round, and the barrier must end with its count at zero.
       The longest wait at the barrier is reported.

I/O slave and use case 4
~~~~~~~~~~~~~~~~~~~~~~~~

A DMA master drives the I/O slave in the tests of the ``dma`` group. It is
switched on by ``TopEnv.enable_dma`` and is absent from every other group. It
uses the AXI channel drivers of cocotbext-axi, one per channel, and lays out
its bursts by the AXI4 addressing rules: ``INCR``, ``WRAP`` and ``FIXED``,
every ``AxSIZE``, aligned and unaligned starts, and any strobe pattern,
all-zero beats included. The packaged ``AxiMaster`` is not used, because it
cannot send sparse strobes, splits a ``WRAP`` burst at a 4 KB boundary and
moves the lanes of a narrow ``FIXED`` burst. Each B and R beat is matched to
the oldest open burst of its ID, and ``RLAST``, every response code and the
completion of every burst within the watchdog bound are checked. A test can
give every channel random backpressure, as valid gaps on AW, W and AR and as
ready gaps on B and R, and hold one channel for 10 to 120 cycles at a time.

The reference model orders a DMA write at its commit, which the testbench
cannot see directly. A write burst is split into line requests in beat order,
with a new request each time the burst changes line, as the specification's
I/O slave section describes. Each request is pending from its submission until
its data is seen or its B response arrives. Data read back by a core or by the
DMA that contains a pending write places that write, every older write of its
line and every older write of its ID at that point in the line's serial order.
Writes to one line commit in the order of their data, so only a prefix of a
line's pending writes is tried. A DMA read is compared, line by line and over
the whole 16-byte quarter of every beat, with each value the line held between
its AR and its last beat and with the line's pending writes. A beat is expected
to be ``SLVERR`` when its byte lanes fall in a poisoned word and on every beat
of a line whose memory read failed, and its data is then not compared.

The checker ``alq_io_axi_chk`` is bound into ``alq_top`` and runs in every
top-level test. Its properties use no ``or``, ``within`` or ``[->N]``.

.. list-table:: I/O slave assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``a_aw_held``, ``a_w_held``, ``a_ar_held``, ``a_b_held``, ``a_r_held``
     - a valid stays high until ready, with the payload unchanged
   * - ``a_wlast_on_last_beat``, ``a_early_data_length``
     - ``WLAST`` comes with beat ``AWLEN``, also for data that arrives before
       its address
   * - ``a_rlast_on_last_beat``
     - ``RLAST`` comes with beat ``ARLEN`` of the oldest read of the ID
   * - ``a_b_outstanding``
     - B only for an ID with a burst whose address and last data beat have
       both been accepted, one per burst
   * - ``a_r_outstanding``
     - R only for an ID with a read outstanding
   * - ``a_closed_in_reset``, ``a_quiet_in_reset``
     - no AW, W or AR transfer during reset or before initialisation ends,
       and no B or R valid during reset
   * - ``a_write_tracking_depth``, ``a_early_tracking_depth``,
       ``a_read_tracking_depth``
     - the checker's own tracking of 32 bursts is not exceeded

.. list-table:: I/O slave and use case 4 tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Covers
   * - ``use_case4_flag_after_buffer``
     - Six rounds in which the DMA writes a 16-line buffer over all four banks
       and then a flag word on one ID, without waiting for B in between,
       while four cores poll the flag and other cores keep shared copies of
       the buffer. On every poll that shows a new flag, the poller reads the
       whole buffer and must find the new data. The DMA reads the pollers'
       acknowledgments from lines modified in their L1s. Polls must have
       fallen inside the DMA writes, and at least one write must have been
       seen before its B response.
   * - ``use_case4_read_modified_lines``
     - DMA reads of sixteen lines each modified in an L1, which must return
       the stored data after a SnpDown of the owner in M, and then DMA reads
       while the owners keep storing to their lines.
   * - ``io_partial_write_to_modified_line``
     - A partial write with strobes covering parts of three words and all of
       a fourth, to a line that an L1 holds in M when the write's SnpInv
       arrives. Every word read back by cores and by the DMA must equal the
       merge computed in the test.
   * - ``io_partial_write_poison``
     - A partial write to a line whose poisoned word comes back from an L1
       keeps that word poisoned (design review R8).
   * - ``dma_random_bursts``
     - 400 random bursts of every type, size and strobe pattern on five IDs,
       half reads, a fifth of them exclusive or with other ``AxCACHE``,
       ``AxPROT`` and ``AxQOS`` values, against core loads and stores to the
       same lines and to a set with more lines than ways, with backpressure on
       every AXI channel and on memory. Every one of the 30 combinations of
       burst type, size and direction must occur. Every line is then read back
       by the DMA and by cores.
   * - ``dma_random_hot_lines``
     - 300 random bursts of nine IDs on eight lines, 60% writes, against core
       loads and stores to the same lines from small L1s with random
       evictions, with backpressure on every AXI channel, so that writes of
       different IDs, reads and core stores meet on one line. At least one
       write must be seen before its B response.
   * - ``io_write_one_way_read_error``
     - Design review R6: an I/O class confined to one way, a core miss kept
       off that way whose memory read fails, and three writes of one ID, the
       first to the missing line and two to other lines of its set. Every
       request must complete, the first write must have been accepted while
       the miss was open, and it must reach memory without allocating,
       because the second write holds the class's way.
   * - ``io_write_passes_way_wait``
     - Design review C3 and the specification's rule that the first I/O write
       behind a woken request retried for a way proceeds. A core miss whose
       memory read fails, a store from a port confined to the I/O class's
       only way chained behind it, and two writes of one ID, the first behind
       the store and the second holding that way. The first write must
       complete before the store and reach memory without allocating.
   * - ``io_write_over_victim``
     - Design review N1: a full write, under an I/O class whose only way is
       held by a miss, to a line whose dirty victim waits in the victim
       buffer with memory write data held. A core read of the line must get
       the written data, and memory must end with it after both writes.
   * - ``io_write_then_miss``
     - Design review C2: a full write that goes to memory without allocating,
       because its class's only way is held by a miss, and a core miss of the
       line issued once the write data has reached memory. The miss must wait
       for the write's B response, 400 cycles later, and get the written
       data.
   * - ``io_read_poison_and_errors``
     - ``OKAY``, never ``EXOKAY``, for an exclusive write and read,
       ``SLVERR`` exactly on the full and narrow beats that touch a poisoned
       word, poison cleared by a write of all eight bytes and kept by a
       partial one, ``SLVERR`` on every beat of a line whose memory read
       fails with the line not allocated, and ``SLVERR`` for a partial write
       whose fill fails, with that line unchanged and the burst's other line
       written.
   * - ``io_throughput``
     - 256 line-aligned lines written and 256 read at once in 16-beat bursts,
       the reads hitting in the L2, from one ID and then from eight. The rate
       is measured over the middle 80% of the beats of each direction.
   * - ``io_reset_under_traffic``
     - Reset with DMA bursts and core traffic open, then a write and a read
       presented in the first cycle after reset. Neither may be accepted
       before initialisation ends, no response may arrive for a burst
       discarded by the reset, and the data must read back.

.. list-table:: I/O slave figures
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Measured by
   * - Write beats per cycle with reads at once, one ID and eight IDs
     - 1.0, the specification's I/O slave throughput
     - 1.000 and 1.000
     - ``make test`` (``io_throughput``)
   * - Read beats per cycle with writes at once, one ID and eight IDs
     - 1.0, the specification's I/O slave throughput
     - 1.000 and 1.000
     - ``make test`` (``io_throughput``)

Every test above passes, and no assertion of the checker fails in any
top-level group. The checker was also run with a ``WLAST`` on the wrong beat
and with an ``AWVALID`` withdrawn before ``AWREADY`` from the DMA master, and,
driven alone, with a B before the last W beat, a B for an ID with no burst, a
second B for one burst, an early ``RLAST``, an R payload changed while
stalled, an R beat with no read outstanding and an AR transfer before
initialisation ended. It stopped the simulation each time, and passed the same
sequence without the faults. These fault runs are not part of ``make test``.

Cover points
------------

The bank cover points are written with cocotb-coverage and sampled at the
bank boundary in every bank test, directed and random. Each test writes its
database to ``coverage_bank_<test>.yml`` in its build folder.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Bins
   * - ``bank.request.op``
     - ReadShared, ReadUnique, Upgrade, WriteBack, Evict, Atomic, sampled
       when the bank pops the request
   * - ``bank.request.directory``
     - no holder, sharers only, owner, from the holders that the testbench
       records
   * - ``bank.request.op_x_directory``
     - the cross of the two above for ReadShared, ReadUnique and Upgrade
   * - ``bank.replay``
     - the six replay causes of ``bank_ctrl_events_o``
   * - ``bank.snoop``
     - SnpInv, SnpDown, SnpFwd
   * - ``bank.snoop.back_invalidation``
     - a snoop whose id names a victim entry
   * - ``bank.same_line_distance``
     - requests to one line from different sources popped 1, 2, 3 and 4
       cycles apart
   * - ``bank.same_set_distance``
     - requests to different lines of one set popped 1, 2, 3 and 4 cycles
       apart
   * - ``bank.writeback``
     - WriteBackGo, WriteBackAck
   * - ``bank.resource``
     - tracker full, every way busy, sub-bank queue full (from their replay
       events), victim hit
   * - ``bank.error``
     - corrected and uncorrectable ECC errors, memory read and write errors,
       protocol errors
   * - ``bank.atomic.op``, ``bank.atomic.size`` and their cross
     - the ten operations at 32 and 64 bits, sampled when the bank pops an
       Atomic
   * - ``bank.atomic.directory``
     - no holder, sharers, owner when an Atomic is popped
   * - ``bank.atomic.status``
     - ``StatusOk``, ``StatusBusError``, ``StatusPoisoned``,
       ``StatusUnsupported`` of each ``RspAtomicResult``
   * - ``bank.atomic.same_line_distance``
     - Atomics to one line popped 1, 2, 3 and 4 cycles apart

The atomic cover points are sampled only in the atomic tests, the only bank
tests that send atomics.

``make coverage`` merges the databases of every bank test with
cocotb-coverage's ``merge_coverage`` and fails unless every bin of every cover
point above has been hit. A bin that the bank testbench cannot reach is listed
as a known gap in ``dv/coverage/cover_point_gaps.txt`` with its reason, and
the check also fails when a listed gap is hit, so that the list stays short.
The memory read and write errors of ``bank.error`` are the two gaps listed,
because the memory interface logs them and the bank testbench replaces it.
The top-level ``memory_error_counts`` checks their counts instead.

The directed test ``atomic_spaced_chains`` (in
``dv/tests/bank/tb_bank_coverage_gaps.py``, at sizes small4 and full) presents
same-line atomics of mixed operations from every port 2, 3, 4 and 5 cycles
apart. A serial order must explain every old value, and at least two pairs
must be popped exactly 3 and exactly 4 cycles apart, the two distances of
``bank.atomic.same_line_distance`` that no other test reached.

Code coverage
-------------

Line and branch coverage is measured on the simulations of the test suite
itself. With ``ALQ_COVERAGE=1`` in the environment, every model is built with
``--coverage-line`` and ``--coverage-user`` and every simulation writes its
own data file to ``build/coverage/data``, because tests share build folders.
Verilator's line coverage counts each statement block and each arm of every
``if``, ``case`` item and conditional operator, and these arms are the
branches reported below. Toggle coverage is not collected. The RTL has no
``cover property`` yet, so user coverage adds no points.

``make coverage`` runs the whole suite once in this way, merges the data files
with ``verilator_coverage --write`` and ``--write-info``, and
``dv/coverage/report.py`` sums the lcov records per source file, which is
the unit of the table below. The report fails when the lines or the branches
of all units together are below 90%, when an RTL file with procedural code has
no record, or when a record cannot be parsed. It names every unit below 90%
and lists the uncovered lines and branch arms in
``build/coverage/uncovered.txt``. ``make coverage COVERAGE_RUN=0`` reports on
the data of an earlier run with ``ALQ_COVERAGE=1``. The coverage builds use
the build folders of ``make test``, so every model is rebuilt when one target
follows the other. Note that the unit tests
name their sources by absolute path and the other builds by relative path, so
the report merges the two records of a file.

Exclusions are kept in ``dv/coverage/exclusions.vlt``, a Verilator control
file that only coverage builds read. Each entry must sit under a comment that
gives its reason, or the report fails. A line range is given by number and
must be moved with any edit of its file.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Excluded
     - Reason
   * - every checker module (``*_chk.sv``)
     - bound assertions and their own bookkeeping, not design logic
   * - ``pick_shape`` in the synthesis views of ``alq_sram_sp`` and
       ``alq_rf_1r1w``
     - a constant function, evaluated when the model is elaborated and never
       at run time
   * - ``next_beat_addr`` of ``alq_io_pkg`` and ``last_phase`` of
       ``alq_subbank``
     - functions called only from continuous assignments, which Verilator
       counts once per call site at start-up and whose case arms it never
       counts. ``dma_random_bursts`` checks the first on every burst type,
       and the bank data tests check the second through the sub-bank queue
       timing.

The figures below come from one run of the whole suite with coverage (213
tests passed and 4 expected failures, at two pytest workers), on the RTL as
it stood before the maintenance operations were added, so they do not cover
``alq_maint`` or the maintenance paths of the bank and of ``alq_ctrl``. The
package rows are not shown, because two versions of ``alq_pkg`` were built
during that run, but the total includes them. The two functions called from continuous assignments were
excluded after the run. Every unit not listed reached 100% of its lines and
branches.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - Unit
     - Lines
     - Branch arms
     - Not reached
   * - ``alq_bank_decide``
     - 596 of 596
     - 657 of 659
     - an Upgrade that takes over a prefetch
   * - ``alq_bank_pipe``
     - 179 of 179
     - 221 of 222
     - one arm of a conditional operator
   * - ``alq_subbank``
     - 112 of 115
     - 132 of 135
     - the arms of ``last_phase``, excluded since
   * - ``alq_tracker``
     - 257 of 260
     - 303 of 307
     - a same-cycle bypass that unlinks an entry
   * - ``alq_ctrl``
     - 235 of 241
     - 83 of 86
     - the prefetcher distance and threshold registers, written and read
       by ``prefetch_settings`` since
   * - ``alq_mem_if``
     - 156 of 156
     - 95 of 96
     - one ``else`` arm
   * - ``alq_port_ingress``
     - 64 of 65
     - 74 of 76
     - saturation of the protocol-error report count
   * - all units
     - 3,151 of 3,174 (99.3%)
     - 3,115 of 3,131 (99.5%)
     -

``prefetch_settings`` (in ``dv/tests/ctrl/tb_ctrl_coverage_gaps.py``) checks
the reset values of ``PF_CTRL``, ``PF_DISTANCE`` and ``PF_THRESHOLD``, the
read-back of written values under the field masks, the outputs they drive and
a write whose strobe for the field is low, against the register header. At
least ten writes must change an output.

Instrumentation costs about a third more processor time. On a loaded machine
the top-level model took 789 s to build with coverage against 613 s without,
the ``directed`` group took 156 s against 114 s to simulate, and the
full-size bank random test 28.3 s against 21.4 s. The whole run with coverage
took 112 minutes at two workers on a machine shared with other jobs, so it
gives no figure for CI.

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Finding
     - Case
     - Test or run
   * - R1
     - A same-line operation in P2 misses the allocation of the one in P3
     - ``same_line_pairs``, ``random_traffic``
   * - R2
     - A request chains onto an entry that completes in the same cycle
     - ``ack_cycle``
   * - R3
     - A state row written at P3 is lost by a younger same-set operation
     - ``same_set_distance``
   * - R4
     - A victim line is unlocked while its back-invalidation is in flight
     - ``back_invalidation_waits``, ``back_invalidation_sharers``
   * - R5
     - The atomic unit reuses its held line after another write
     - ``atomic_release_by_store`` and ``atomic_chains`` of the bank tests,
       ``release_by_store`` of the atomic unit tests, and the top-level
       ``use_case3_test_and_set`` and ``use_case3_test_and_test_and_set``,
       whose locks are released by stores
   * - R6
     - An I/O write that wakes into a miss deadlocks its AXI ID
     - ``io_write_miss``, ``io_write_passes_way_wait``, and top-level
       ``io_write_one_way_read_error``
   * - R7
     - Chained WriteBacks hold the buffers that an acknowledgment needs
     - ``writeback_crossing``, and ``random_traffic`` with one writeback
       entry per L1
   * - R8
     - Poison is lost when an L1 returns dirty data
     - ``double_bit_dirty_victim``, ``io_write_poisoned_word``, and top-level
       ``io_partial_write_poison``
   * - R9
     - Two victim entries hold one line
     - ``victim_refill_and_evict``
   * - R10
     - A zero way mask hangs requests
     - top-level ``way_mask_zero``
   * - R11
     - One lookup pipe per bank cannot carry use case 1
     - use case 1 measurement at the top level
   * - R12
     - Acknowledgments overload the response channel
     - use case 1 measurement with per-channel utilisation
   * - R13
     - Streaming misses use up the issue slots
     - use case 2 measurement with the prefetcher on and off
   * - R14
     - Forwarding from P3 into P2 is too long a path
     - synthesis timing of the bank at 480 MHz (``make synth``)
   * - R15
     - The victim buffer ports are too busy when streaming dirty lines
     - use case 2 measurement with every victim dirty

.. list-table:: Second review and protocol model findings
   :header-rows: 1
   :widths: 10 45 45

   * - Case
     - Failing case
     - Test
   * - C1
     - WriteBackAck overtakes the SnpFwd or SnpInv that needs the data
     - ``writeback_ack_after_snoop``
   * - C2
     - A memory access of a line overtakes its victim write
     - ``memory_order_behind_victim``, ``victim_refill_and_evict``, and
       top-level ``io_write_then_miss``
   * - C3
     - A woken read waits for a way held by an I/O write that waits behind it
     - ``io_write_passes_way_wait``, at the bank and at the top level
   * - C4
     - SnpFwd crosses an Evict
     - ``forward_meets_evict``
   * - C5
     - Initial credits returned while the L2 is in reset are lost
     - ``reset_under_traffic`` checks that the bank accepts nothing before
       ``bank_init_done_o`` and resumes after reset. The credits themselves
       are kept by the port ingress and egress, so the credit-loss case needs
       a reset test at the top level.
   * - N1
     - A non-allocating I/O write is followed by a refill from an older
       victim entry of its line
     - ``io_full_write_over_victim_no_way``, and top-level
       ``io_write_over_victim``
   * - N2
     - A predecessor found at P2 completes in that same cycle
     - ``ack_cycle``

Protocol model counterexamples
------------------------------

Each fix that the protocol models check can be removed by its ``FIX_``
switch, and the model must then fail with a counterexample. Each
counterexample is also a directed test.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Switch
     - Finding
     - Test
   * - ``FIX_AHEAD_MATCH``
     - R1
     - ``same_line_pairs``
   * - ``FIX_SAME_CYCLE_HEAD``
     - R2, N2
     - ``ack_cycle``
   * - ``FIX_ROW_MERGE``
     - R3
     - ``same_set_distance``
   * - ``FIX_VICTIM_LOCK``
     - R4
     - ``back_invalidation_waits``, ``back_invalidation_sharers``
   * - ``FIX_WRITEBACK_HOLDER``
     - C1
     - ``writeback_ack_after_snoop``
   * - ``FIX_WRITE_HAZARD``
     - C2
     - ``memory_order_behind_victim``
   * - ``FIX_IO_BYPASS``
     - C3
     - ``io_write_passes_way_wait``
   * - ``FIX_IO_WRITE_UNMATCH``
     - N1
     - ``io_full_write_over_victim_no_way``

Expected failures
-----------------

The known-issues list is kept in the README, one line and a reason per entry.
A test that fails because of a design fault or a feature not yet built stays
in the suite and is marked ``pytest.mark.xfail(strict=False, reason=...)``,
with the reason naming the stimulus, the expected outcome and what was seen.
An expected failure does not fail ``make test``, and it passes again without
a change to the test once the design is fixed. Every expected failure appears
in the known-issues list.

Running
-------

``make test`` runs every test, in parallel under pytest-xdist. A single bank
test runs with, for example::

   .venv/bin/python -m pytest dv/tests/bank -k ack_cycle

The bank tests of one size share up to three build folders
(``build/bank/small4_0`` and so on), because rebuilding an unchanged model
costs only the Verilator step. A lock file beside each folder keeps two runs
out of one folder. The C++ model is compiled without optimisation, because
the Python testbench, not the model, sets the simulation speed. Each run
leaves ``results.xml`` and one coverage database per test
(``coverage_bank_<test>.yml``) in its folder.

The bank suite takes about three and a half minutes from a clean tree on eight
cores, and about two and a quarter minutes when the models are already built.
The top-level tests named above for R5, R10 to R13 and R15 do not
exist yet.
