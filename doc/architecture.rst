Architecture
============

Alenquer-L2 is an inclusive, 16-way, 2 MiB cache shared by eight cores. It is
split into four banks by an XOR fold of the line address, and each bank is the
ordering point and the MESI directory for its lines. The directory sits in the
tag entries (a sharer vector and an owner per way), so a snoop goes only to
the L1s that the directory names. A bank looks up two requests a cycle, one
in each of its two lookup pipes, and keeps up to 48 transactions in flight.
Everything runs on one 480 MHz clock with one active-low asynchronous reset.

What is visible at the ports, the message encodings and the outcome of every
meeting of requests on one line are given in the interface specification.
This chapter describes how the block is built.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Banks
     - 4
   * - Sets, ways, lines per bank
     - 512, 16, 8,192
   * - Lookup pipes per bank
     - 2, selected by set bit 0
   * - Trackers per bank
     - 48, shared by both pipes, one 64-byte data slot each
   * - Victim entries per bank
     - 16
   * - Directory per way
     - valid, dirty, sharer vector of 8, owner valid, owner of 3 bits
   * - Replacement
     - tree pseudo-LRU of 15 bits per set, restricted by a way mask
   * - Memory
     - 2 AXI4 masters, master m serving banks 2m and 2m+1

Ports, banks, sets, ways and trackers are parameters of the top level and
reach every unit, so that the bank and tracker can be proved formally at two
ports, four sets, two ways and four trackers.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Unit
     - Instances
     - Job
   * - Port ingress
     - 8
     - req and srsp credits, bank hash, per-bank request queues, routing of
       snoop responses and writeback data
   * - Bank arbiter
     - 4
     - up to one new request per lookup pipe a cycle, oldest first, with a
       starvation bound per source
   * - Port egress
     - 8, and 1 for I/O
     - dat buffer fed by the banks' response lanes, merge of rsp and snp from
       the four banks, credits
   * - Bank pipeline
     - 4
     - two lookup pipes, each issue, array read, compare and decide
   * - Directory and snoop engine
     - 4
     - snoop fan-out, response collection, back-invalidation
   * - Transaction tracker
     - 4
     - 48 entries for both pipes, line lock and chaining, memory reads, data
       slots
   * - Data array
     - 4
     - eight sub-banks with SECDED per 64-bit word, one response lane per pipe
   * - Victim buffer
     - 4
     - 16 dirty victim lines, memory writes, victim hits
   * - Atomic unit
     - 4
     - read-modify-write beside the data array, same-line forwarding
   * - Memory interface
     - 2
     - one AXI4 master each, reads by ID, write hazard table, error mapping
   * - I/O-coherent port
     - 1
     - AXI4 slave, line split, write assembly, per-ID commit order, read
       reorder
   * - Prefetcher
     - 1
     - 16 stride streams trained per port, throttled by tracker occupancy
   * - Control
     - 1
     - APB registers, partition masks, maintenance engine, error log, event
       counters

Every RAM is placed behind one of two wrappers, a single-port SRAM and a
one-read one-write register file. Each has a simulation model and a synthesis
view that tiles the ASAP7 macros.

Bank
----

Lookup pipes
~~~~~~~~~~~~

Each bank has two lookup pipes, one for the even and one for the odd sets.
A pipe owns half of the tag and state arrays, four of the eight data
sub-banks and one response lane. The tracker, the snoop engine, the victim
buffer and the atomic unit are shared by both pipes. A pipe runs one
operation a cycle through four stages.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - P0
     - Picks one operation, in this priority: tracker completions (fill
       install, resume after snoops, wake of a chained request, writeback
       data install), maintenance operations, then new requests and
       prefetches from the bank arbiter. Registers it and drives the array
       addresses.
   * - P1
     - Reads the tag SRAM and the state register file. Both are registered at
       their inputs and outputs.
   * - P2
     - Compares the 16 tags and selects the hit way's directory entry.
       Matches the line against the tracker, the victim buffer and the
       operation in P3 (a registered compare). Builds the set's busy-way mask
       and chooses a victim under the requester's way mask, invalid ways
       first and then pseudo-LRU.
   * - P3
     - Applies the protocol table, writes the state row, allocates or chains
       a tracker entry, and sends snoop, data-array, memory-read and response
       requests, or replays the operation.

No result of P3 feeds P2 in the same cycle. At the slow corner a 32-bit add
takes 1.1 ns of the 2.08 ns cycle, so the tag compare, the protocol decision,
the 48-entry tracker match and ECC correction each have a stage of their own.

Same-line and same-set rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Operations close together on one line or one set follow these rules.

* An operation whose line matches the operation one stage ahead treats that
  operation's allocation or chaining as already visible when it reaches P3.
* An operation becomes the head of its line at P3 when the predecessor it
  matched at P2 has completed since, or completes in the same cycle. It is
  then woken like a chained request instead of waiting for a wake that will
  never come.
* A state row written at P3 lands in the register file one cycle later, so
  the operations in P0, P1 and P2 at the time of the write all read the old
  row. The written row is held in a register and merged into each of them at
  its P3.
* A same-set operation in P2 excludes from its victim choice every way held by
  the operation in P3, using a registered set compare.

The tag array is single-port and is written only when a miss allocates a way.
The write takes the pipe's tag port for one cycle, so P0 leaves an empty slot,
and the same-set operations behind the allocation are replayed. After reset an
initialisation walk clears every state row.

Replay
~~~~~~

A replay returns an operation to its source, the bank arbiter or the tracker,
with its age kept. A replayed request is eligible again only after an event
that can clear its cause.

.. list-table::
   :header-rows: 1

   * - Cause
     - Cleared by
   * - same-set allocation ahead
     - the allocation passing P3
   * - no free tracker
     - a tracker entry freed
   * - no free victim entry for a dirty victim
     - a victim entry freed
   * - every allowed way busy
     - a transaction of that set completing
   * - full sub-bank queue
     - a sub-bank operation started
   * - miss to a line still draining from a victim entry
     - that victim entry freed

Prefetches cannot take the last eight trackers.

Tracker and chaining
~~~~~~~~~~~~~~~~~~~~

The tracker keeps one active transaction per line. A request whose line
matches an active entry takes a new entry linked behind the last entry of that
line, and the entries of a line leave in arrival order. When an entry
completes it wakes the next one, which re-enters at P0. A hit that needs no
snoop still takes an entry, from its grant until the completion
acknowledgment. A demand request that finds a prefetch in flight for its line
takes over that entry instead of chaining.

A miss entry also owns its victim line, which stays locked until the last
back-invalidation response has arrived. P2 matches the victim line like the
entry's own line, so a request to it chains behind the lock and misses when
woken. An entry stays valid until both its acknowledgment and its last
back-invalidation response have arrived.

WriteBack and Evict never chain. They are decided at their own P3 as the
interface specification's WriteBack table gives, and a WriteBack that must
wait is replayed.

Every entry owns one 64-byte data slot with a byte mask and per-word poison.
The slot receives memory data (the AXI read ID names the bank and the entry),
snoop data, writeback data and I/O write data, so data arriving for a
transaction never waits for a buffer.

Snoop engine
~~~~~~~~~~~~

The snoop engine takes a target vector, a snoop type and the tracker entry
from P3, sends the snoops through the port egresses and counts the responses.
When all have arrived it hands the entry back to P0 with the merged result. At
that resume the directory is updated from the row as it stands, so a holder
whose Evict was decided while its snoop was in flight stays removed even when
its response says it kept the line. A back-invalidation is a SnpInv sent for a
victim that has holders, and its dirty data goes to the victim's victim-buffer
entry.

Data array
~~~~~~~~~~

The data array has eight single-port sub-banks selected by set bits 2:0. A row
holds one 256-bit beat and its check bits (288 bits), and a line is two rows
of one sub-bank. Each sub-bank runs its operations in order from a short queue
whose space P0 reserves. Reads are checked and corrected and leave on their
pipe's response lane, toward the port egresses, the I/O port, the victim
buffer or the atomic unit. A corrected write-back rewrites the line unless a
later write to that line is already queued. Every word marked poisoned is
written with a check pattern that decodes as uncorrectable.

Victim buffer
~~~~~~~~~~~~~

The victim buffer holds up to 16 dirty victim lines per bank, from the data
array or from a back-invalidation, and sends them to the memory interface. An
entry is freed when its write data has been accepted on W. A miss may refill
from an entry only while that entry holds the only copy of its line. Once it
has refilled a miss, when it was made by a clean operation, or when a
non-allocating I/O write to its line has committed, the entry only drains to
memory and never matches again.

Atomic unit
~~~~~~~~~~~

The atomic unit executes 32- and 64-bit swap, add, and, or, xor, signed and
unsigned min and max, and compare-and-swap on the L2 copy while no L1 holds the
line. An atomic that finds holders first invalidates them all, and one that
misses first fills. The unit keeps the line it last wrote, so an atomic to the
same line directly behind uses the forwarded value. Any other write to that
line clears the kept copy. The ALU may take two stages.

Memory interface
----------------

Each master serves two banks and allows 96 reads outstanding. The ARID is made
of the bank bit and the tracker entry, so read data of any order goes straight
to its slot. RREADY and BREADY stay high. Writes take IDs from a pool of 96.
Bursts are line-aligned INCR of two beats.

AXI orders neither a read against a write nor writes of different IDs, so the
memory interface keeps the line address of every write until its B response
and holds any later read or write of that line until then. A line enters this
check as soon as its victim entry is created or its non-allocating I/O write is
issued, not when the write reaches AW, so a victim still waiting in the buffer
is never overtaken.

I/O-coherent port
-----------------

The I/O port splits INCR and WRAP bursts into line requests and assembles
writes per line with byte strobes. A write goes to its bank, which invalidates
every L1 holder, merges partial data with the dirty snoop data, the L2 copy or
a memory fill, and reports ready while it holds the line. The I/O port commits
the writes of one AXI ID in order, and the bank makes the line visible at
commit.

An I/O write never waits for a way or a victim entry. When none is free at its
P3 it keeps the merged line in its slot and writes it to memory at commit
without allocating. Three more rules prevent deadlock. A write is sent to its
bank only after the previous write of its ID has been accepted there. A write
to a line with an older I/O write in flight waits in the I/O port. When a
woken request is replayed for lack of a way, the first I/O write chained
behind it on that line goes ahead of it, because that write may be the one
that the holder of the way waits for.

Reads send SnpDown to an owner, allocate on a miss under the I/O class's way
mask and return in order per ID. Exclusive accesses get OKAY.

Prefetcher, control and maintenance
-----------------------------------

The prefetcher trains on each port's requests, keeps 16 streams shared by the
ports and issues line prefetches ahead of a confirmed stride. A bank accepts a
prefetch only while its tracker occupancy is below a programmable threshold. A
prefetch that hits or meets an active line is dropped, and a prefetch fills
with no L1 holder under the port's way mask.

Maintenance operations (clean, invalidate and clean-and-invalidate by address
or by set and way, and the whole-cache flush) enter the banks as P0
operations. Clean sends SnpDown to an owner and writes dirty data to memory.
Invalidate sends SnpInv to every holder and drops the data. The flush walks
every set and way of every bank, up to one operation per pipe a cycle, and
completes when the last memory write has been answered. Way masks apply to
allocation only, so after repartitioning a line stays where it is until it is
evicted.

Ordering and forward progress
-----------------------------

A line's serial order is the order in which its operations pass P3, and a
grant is sent only after every snoop of its transaction has answered. Messages
fall into classes that never wait on a class above them. Snoop responses,
completion acknowledgments, writeback data, AXI R and B are always sunk,
because their buffers were reserved when the snoop, grant, WriteBackGo or read
was sent. Completions in the bank come before new work, and a completion never
needs a new tracker or victim entry, because a miss reserves its victim entry
at P3 and an I/O write needs none. New requests wait in their queues and are
replayed in age order.

Arrays and macros
-----------------

The arrays of one bank and their tiling on the ASAP7 macros are given below.
The wrappers choose the macro shape, and the bank designers document the
tracker slots and victim lines.

.. list-table::
   :header-rows: 1

   * - Array
     - Per bank
     - Words by bits
     - Type
     - Macro
     - Macros per bank
   * - Tag
     - 2, one per pipe
     - 256 by 496
     - single-port SRAM
     - 256x256, 2 wide
     - 4
   * - State
     - 2, one per pipe
     - 256 by 239
     - one-read one-write register file
     - 128x64, 2 deep by 4 wide
     - 16
   * - Data sub-bank
     - 8
     - 2,048 by 288
     - single-port SRAM
     - 2048x39, 8 wide
     - 64

A state row holds the 14-bit directory entry of each of the 16 ways and the
15 pseudo-LRU bits of the set.

Budgets
-------

.. list-table:: First data beat of an uncontended hit
   :header-rows: 1

   * - Step
     - Cycle
   * - request accepted by the port
     - 0
   * - ingress queue and bank arbiter
     - 1
   * - P0 issue
     - 2
   * - P1 arrays
     - 3
   * - P2 compare
     - 4
   * - P3 decide, data operation queued
     - 5
   * - data macro inputs, access, outputs
     - 6 to 8
   * - ECC correction
     - 9
   * - response lane to port egress
     - 10
   * - first beat on dat
     - 11 (limit 14)

.. list-table:: Load per bank
   :header-rows: 1

   * - Load
     - Use case 1 (sharing at full rate)
     - Use case 2 (streaming misses)
   * - line transfers a cycle
     - 0.8
     - 0.21 (0.85 for the block)
   * - pipe slots a cycle, of 2
     - about 1.4 (0.67 grants, 0.53 Evicts, 0.13 WriteBacks, resumes)
     - about 4 per line with prefetch
   * - data-array beat operations a cycle, over 8 sub-banks
     - about 1.6
     -
   * - busy trackers, of 48
     -
     - about 40 (a miss holds its entry about 175 cycles, a WriteBack about
       15)
   * - memory writes outstanding per master
     -
     - about 64 with every victim dirty

Each port's dat channel carries about 0.67 beats a cycle in use case 1, its
rsp channel about 0.33 messages and its req channel about 0.67. The egress must
not block at the head of a lane, so each port's dat buffer accepts two beats a
cycle from different banks.

Protocol models
---------------

The coherence protocol is model-checked with rumur before its RTL is written.
``make model`` generates, compiles and runs both models, and fails unless each
ends with no error. Both check every invariant in every reachable state,
rumur's deadlock check, and a liveness property that a state where every
request has completed can be reached from every reachable state.

Each model carries verification switches (constants named ``FIX_``) that
remove one fix. They exist only to show that each fault is real. A run with a
switch set to false is expected to fail and is not part of ``make model``.

Message model
~~~~~~~~~~~~~

``dv/model/alq_msg.m`` models the L1s, one bank as the ordering point and
directory, the memory behind it and the I/O port. The five channels of each
coherent port are separate in-order queues, with nothing ordering one channel
against another, and each queue is as deep as the credits that the bank
reserves for it, so a send into a full queue is an error. Requests on req are
taken by the bank in any order, because the ingress may replay and reorder a
port's requests. The bank decides each operation in one step (its P3) and
keeps one active transaction per line with later requests chained in arrival
order. It holds one line, so a miss to the other line back-invalidates the
first. Victim data and non-allocating I/O writes go through a queue of memory
writes under the write-hazard rule. The I/O port has one write ID, with full
and partial line writes that invalidate every holder before they commit in
order.

Data is abstracted to a flag per copy that says whether the copy holds the
line's latest write. A store by the M holder and an I/O commit mark every other
copy stale, including those in flight, in memory and in the victim queue. Any
message that a state does not expect ends the run with an error.

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - single writer or many readers
     - invariant over the L1 states of every line
   * - data
     - invariant that every L1 copy is current, and assertions that every
       grant, fill, snoop merge and I/O read carries current data
   * - no dirty data lost
     - invariant that memory is current for every line with no copy elsewhere
   * - directory
     - invariants that the directory records every holder, that an owner
       excludes sharers, and that a victim hit is the only copy
   * - order
     - I/O writes of one ID commit in order, and memory writes and reads of a
       line follow the write-hazard rule
   * - deadlock
     - rumur's deadlock check

Parameters of the ``make model`` run: two L1s, two lines, an L2 of one line,
one victim entry and two memory writes in flight, queues two deep, at most two
L1 requests and two I/O writes open, and at most two requests open in all.
The run explores 4,093,881 states. The three-L1 configuration (``PORTS`` 3)
was run to more than six million states without finishing, so it was cut down.
The counterexamples below were found with three L1s.

The model leaves out atomics, prefetches, maintenance operations, poison and
errors, reset and credit return after reset (C5), the timing of the lookup
pipes, allocation by I/O writes, and races that need three requests open at
once. I/O reads are modelled but switched off (``IO_READS``) in the run. The
liveness property (every request can complete) was dropped, because its proof
takes rumur more than 20 minutes at this size. With the open requests bounded,
a request that can never complete fills the bound and shows as a deadlock.

Pipeline model
~~~~~~~~~~~~~~

``dv/model/alq_pipe.m`` models one lookup pipe cycle by cycle: P0 issue with
tracker completions ahead of new requests, the tag array, the state register
file with its registered write, the P2 match against the tracker and the
operation in P3, the busy-way mask and victim choice, and the P3 decision with
tracker allocation, chaining, wake, the victim line lock, the tag-write bubble
and the replays for a same-set allocation, no tracker, no victim entry and no
free way. One completion event (a snoop result, memory data, an
acknowledgment or the end of a back-invalidation) may arrive in any cycle. The
L1s are kept as the holders of each line, updated by grants and snoop results.

Parameters: two requesters, three lines in one set of two ways, two trackers
and one victim entry. The run explores 946,383 states, and it checks single
writer or many readers on the L1 holders, one active transaction per line
(counting victim locks), that every waiting entry has a live predecessor, that
chains do not fork, rumur's deadlock check, and that every request can
complete.

The model leaves out the second pipe, which differs only in its sets, the data
array and its replay on a full sub-bank queue, Upgrade, WriteBack, Evict, I/O,
atomics, prefetches, maintenance and way masks. L1s give up lines only to
snoops.

Decisions
~~~~~~~~~

Writing the models needed the following decisions. Each is stated in the
interface specification or in this chapter.

* A ReadShared that snooped an owner is granted S, even when the owner
  answered without keeping the line.
* The directory is updated when each snoop response arrives and when the grant
  is sent. The acknowledgment only closes the transaction, so an Evict that
  overtakes the acknowledgment leaves the directory right.
* A snooped owner becomes a sharer only while it is still the recorded owner.
  An Evict decided before its response has removed it for good (N3).
* An Upgrade is checked when it is decided, also after a wake. When the
  requester is no longer a sharer, or the line is not in the L2, it becomes a
  ReadUnique and is granted M with data.
* A line with an active transaction or a victim lock is never chosen as a
  victim.
* A victim with an owner reserves a victim entry even when the L2 copy is
  clean. The entry is released without a memory write if no dirty data comes
  back.
* An L1 answers a snoop that finds it in I, or waiting for its own grant,
  without data. A SnpDown or SnpFwd to an S holder, and a second snoop to a
  line already answered, are errors.
* A WriteBack that is taken removes the owner at WriteBackGo, and the line is
  held until the data has been installed.
* A refill from a victim entry installs the line clean, because the entry
  still drains to memory.
* A non-allocating I/O write clears the match of every older victim entry of
  its line when it commits (N1).
* When an I/O write goes ahead of a woken request that has no way (C3), it
  becomes the line's active transaction and the request is woken again when
  the write commits.
* An operation that becomes the head at P3 because its predecessor has gone
  takes a tracker entry and re-enters at P0 like a woken request (R2, N2).
* A miss entry stays valid after its acknowledgment until the last
  back-invalidation response.

Counterexamples and tests
~~~~~~~~~~~~~~~~~~~~~~~~~

Each run below is a model with one ``FIX_`` constant set to false. The
pipeline runs use the ``make model`` parameters. The message runs use three
L1s and otherwise the ``make model`` parameters, except where noted. The length
is the number of rules fired from the start state to the failure.

.. list-table::
   :header-rows: 1
   :widths: 14 8 48 30

   * - Run
     - Length
     - Counterexample
     - Test
   * - ``alq_pipe``, ``FIX_AHEAD_MATCH``
     - 28
     - Two same-line ReadShared and ReadUnique one cycle apart both become
       active, because the second does not see the entry allocated by the
       first in P3.
     - ``dv/tests/bank`` ``same_line_pairs``
   * - ``alq_pipe``, ``FIX_SAME_CYCLE_HEAD`` and ``FIX_EARLY_COMPLETION``
     - 13
     - A ReadShared chains onto the entry whose acknowledgment frees it in the
       same cycle and is never woken.
     - ``dv/tests/bank`` ``ack_cycle``
   * - ``alq_pipe``, ``FIX_EARLY_COMPLETION``
     - 25
     - The predecessor found at P2 is freed by an acknowledgment in that cycle,
       and the request chains onto the freed entry at P3 (N2).
     - ``dv/tests/bank`` ``ack_at_p2``
   * - ``alq_pipe``, ``FIX_ROW_MERGE``
     - 15
     - A fill install writes the owner into the row while a same-line
       ReadShared is in P0. The owner's acknowledgment frees the entry before
       the ReadShared reaches P2, which then reads the old row and is granted
       E beside the owner.
     - ``dv/tests/bank`` ``same_set_distance``, and
       ``fill_then_same_line_read``
   * - ``alq_pipe``, ``FIX_VICTIM_LOCK``
     - 27
     - A request to a line being back-invalidated misses, allocates the other
       way and becomes active while the victim's sharers still hold it.
     - ``dv/tests/bank`` ``back_invalidation_sharers``
   * - ``alq_msg``, ``FIX_WRITEBACK_HOLDER``
     - 12
     - A partial I/O write sends SnpInv to the M holder, whose WriteBack is
       then judged stale. WriteBackAck overtakes the snoop, the holder drops
       its data and answers from I, and the write merges stale data (C1).
     - ``dv/tests/bank`` ``writeback_ack_after_snoop``, and
       ``dv/tests/top`` ``io_write_meets_writeback``
   * - ``alq_msg``, ``FIX_WRITE_HAZARD``
     - 4
     - A full I/O write to a line not in the L2 commits without allocating
       and waits in the write queue, and a partial I/O write to the same line
       then fills from memory ahead of it and merges old data (C2).
     - ``dv/tests/bank`` ``memory_order_behind_victim``, and
       ``dv/tests/top`` ``io_write_then_miss``
   * - ``alq_msg``, ``FIX_IO_BYPASS``, with three requests open and I/O
       reads on
     - 13
     - A woken ReadShared waits for the way held by the second I/O write of
       the ID, which waits to commit behind the first, which is chained behind
       the ReadShared. The run ends in deadlock (C3).
     - ``dv/tests/top`` ``io_write_passes_way_wait``
   * - ``alq_msg``, ``FIX_IO_WRITE_UNMATCH``
     - 13
     - A full I/O write to a line held only in a victim entry commits to
       memory without allocating, and a later partial I/O write to the line
       still finds the victim entry and merges the old data (N1).
     - ``dv/tests/top`` ``io_write_over_victim``
   * - ``alq_msg``, ``FIX_EVICT_BEFORE_RESPONSE``
     - 16
     - An owner answers SnpDown keeping the line in S and then evicts it. The
       Evict is decided before the response, which records the L1 as a sharer
       again after it has left, and its next ReadUnique finds itself recorded
       (N3).
     - ``dv/tests/bank`` ``evict_overtakes_snoop_response``

Running
~~~~~~~

``make model`` writes the generated C, the verifier and its log of each model
to ``build/model``. The last runs took 200 s for the message model and 115 s for the pipeline
model, on an eight-core machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
   * - ``alq_msg``
     - 4,093,881
     - 17,415,478
     - 200 s
   * - ``alq_pipe``
     - 946,383
     - 4,376,860
     - 115 s
