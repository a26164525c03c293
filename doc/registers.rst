Software reaches the registers through the APB4 control port. Every register is
32 bits wide and sits at a word-aligned byte offset in the 64 KiB space of
``paddr``. The C header ``sw/alq_regs.h`` gives the same offsets and fields
under the names used here, with the prefix ``ALQ_``.

Transfers
~~~~~~~~~

``rst_ni`` reaches the control unit through the two-flop reset synchronizer of
the block. Cycle 1 after reset is the cycle that ends at the first rising
edge of ``clk_i`` at which ``rst_ni`` is high, and the block's reset ends
with cycle 2. ``pready`` is low during reset and in cycles 1 to 3, and high
from cycle 4 on. A transfer whose setup phase falls in cycle 3, the first
cycle after the block's reset ends, or in any later cycle completes in its
access phase without wait states. An earlier transfer is held until
``pready`` rises and then completes normally, with two wait states when its
setup phase is in cycle 1 and one when it is in cycle 2. The APB bridge
must honour ``pready`` from the start, because a release of ``rst_ni`` close
to a clock edge may reach the control unit one cycle later.

A read returns the value that the register held at the end of the setup
phase. A transfer to an unmapped offset, or with ``paddr[1:0]`` not zero,
completes with ``pslverr`` and has no effect. Writes to read-only
registers are ignored without an error. ``pstrb`` selects the bytes written in
read-write and write-one-to-clear fields. ``pprot`` is not checked. APB
transfers complete normally while the banks are still initialising.

Register map
~~~~~~~~~~~~

Indexed registers are given by base and stride, with p the port (0 to 7), c
the I/O class (0 to 3), b the bank (0 to 3) and m the memory master (0 or 1).
Unused bits read as zero, and offsets not in the map are unmapped.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x0000
     - ``ID``
     - RO
     - 0x414C5132
     - block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00000100
     - major version in bits 15:8, minor version in bits 7:0
   * - 0x0008
     - ``PARAM0``
     - RO
     - 0x30100408
     - ports, banks, ways and trackers per bank
   * - 0x000C
     - ``PARAM1``
     - RO
     - 0x02040200
     - sets per bank, I/O classes and memory masters
   * - 0x0010
     - ``STATUS``
     - RO
     - 0x00000000
     - bit 0 is set once every bank has finished its initialisation
   * - 0x0040 + 4 × p
     - ``PORT_MASK(p)``
     - RW
     - 0x0000FFFF
     - ways that requests and prefetches of port p may allocate
   * - 0x0060 + 4 × c
     - ``IO_MASK(c)``
     - RW
     - 0x0000FFFF
     - ways that I/O requests of class c may allocate
   * - 0x0080
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - one sticky bit per error kind, maintenance done in bit 8
   * - 0x0084
     - ``IRQ_ENABLE``
     - RW
     - 0x0000007E
     - one enable bit per error kind, maintenance done in bit 8
   * - 0x0088
     - ``ERR_INFO``
     - RO, bit 0 W1C
     - 0x00000000
     - first error capture
   * - 0x008C
     - ``ERR_ADDR_LO``
     - RO
     - 0x00000000
     - captured address bits 31:0
   * - 0x0090
     - ``ERR_ADDR_HI``
     - RO
     - 0x00000000
     - captured address bits 47:32
   * - 0x00A0
     - ``CNT_ECC_CORRECTED``
     - WC
     - 0x00000000
     - corrected single-bit data errors
   * - 0x00A4
     - ``CNT_ECC_UNCORRECTED``
     - WC
     - 0x00000000
     - uncorrectable data errors
   * - 0x00A8
     - ``CNT_MEM_READ_ERR``
     - WC
     - 0x00000000
     - memory read error reports
   * - 0x00AC
     - ``CNT_MEM_WRITE_ERR``
     - WC
     - 0x00000000
     - memory write error reports
   * - 0x00B0
     - ``CNT_PROTOCOL_ERR``
     - WC
     - 0x00000000
     - protocol error reports
   * - 0x00C0 + 4 × b
     - ``INJECT(b)``
     - RW, bit 0 WO
     - 0x00000000
     - ECC error injection for bank b
   * - 0x0200
     - ``PF_CTRL``
     - RW
     - 0x00000000
     - bit 0 enables the prefetcher
   * - 0x0204
     - ``PF_DISTANCE``
     - RW
     - 0x00000008
     - prefetch distance in strides, bits 4:0
   * - 0x0208
     - ``PF_THRESHOLD``
     - RW
     - 0x00000024
     - busy trackers at which a bank stops taking prefetches, bits 5:0
   * - 0x0210
     - ``PF_ISSUED``
     - WC
     - 0x00000000
     - prefetches sent to a bank
   * - 0x0214
     - ``PF_DROPPED``
     - WC
     - 0x00000000
     - prefetches dropped by the throttle or a taken queue head
   * - 0x0218
     - ``PF_USED``
     - WC
     - 0x00000000
     - demand requests to a line whose prefetch was placed
   * - 0x0300
     - ``MAINT_CMD``
     - RW
     - 0x00000000
     - maintenance command, a write starts an operation
   * - 0x0304
     - ``MAINT_ADDR_LO``
     - RW
     - 0x00000000
     - line address bits 31:6 of an operation by address
   * - 0x0308
     - ``MAINT_ADDR_HI``
     - RW
     - 0x00000000
     - line address bits 47:32 of an operation by address
   * - 0x030C
     - ``MAINT_SET_WAY``
     - RW
     - 0x00000000
     - bank, set and way of an operation by set and way
   * - 0x0310
     - ``MAINT_STATUS``
     - RO
     - 0x00000000
     - maintenance busy and write-error bits
   * - 0x0400 + 0x40 × b
     - ``BANK_LOOKUPS(b)``
     - WC
     - 0x00000000
     - operations looked up in either pipe
   * - 0x0404 + 0x40 × b
     - ``BANK_HITS(b)``
     - WC
     - 0x00000000
     - lookups that hit
   * - 0x0408 + 0x40 × b
     - ``BANK_MISSES(b)``
     - WC
     - 0x00000000
     - lookups that missed
   * - 0x040C + 0x40 × b
     - ``BANK_REPLAY_SET_ALLOC(b)``
     - WC
     - 0x00000000
     - replays behind a same-set allocation
   * - 0x0410 + 0x40 × b
     - ``BANK_REPLAY_NO_TRACKER(b)``
     - WC
     - 0x00000000
     - replays for lack of a tracker entry
   * - 0x0414 + 0x40 × b
     - ``BANK_REPLAY_NO_VICTIM(b)``
     - WC
     - 0x00000000
     - replays for lack of a victim entry
   * - 0x0418 + 0x40 × b
     - ``BANK_REPLAY_WAYS_BUSY(b)``
     - WC
     - 0x00000000
     - replays because every allowed way was busy
   * - 0x041C + 0x40 × b
     - ``BANK_REPLAY_SUBBANK_FULL(b)``
     - WC
     - 0x00000000
     - replays on a full sub-bank queue
   * - 0x0420 + 0x40 × b
     - ``BANK_REPLAY_VICTIM_DRAIN(b)``
     - WC
     - 0x00000000
     - replays on a line still draining from the victim buffer
   * - 0x0424 + 0x40 × b
     - ``BANK_SNOOPS(b)``
     - WC
     - 0x00000000
     - lines snooped
   * - 0x0428 + 0x40 × b
     - ``BANK_BACK_INVALIDATES(b)``
     - WC
     - 0x00000000
     - victim lines back-invalidated
   * - 0x042C + 0x40 × b
     - ``BANK_WRITEBACKS(b)``
     - WC
     - 0x00000000
     - writebacks from the L1s taken
   * - 0x0430 + 0x40 × b
     - ``BANK_VICTIM_HITS(b)``
     - WC
     - 0x00000000
     - misses refilled from the victim buffer
   * - 0x0434 + 0x40 × b
     - ``BANK_REPLAY_BEHIND_MAINT(b)``
     - WC
     - 0x00000000
     - replays of a request right behind a line operation on its line
   * - 0x0438 + 0x40 × b
     - ``BANK_ATOMIC_FORWARDS(b)``
     - WC
     - 0x00000000
     - atomics performed on the forwarded row
   * - 0x0500 + 4 × p
     - ``PORT_REQUESTS(p)``
     - WC
     - 0x00000000
     - requests taken from port p
   * - 0x0540 + 8 × m
     - ``MEM_READ_BEATS(m)``
     - WC
     - 0x00000000
     - R beats received by master m
   * - 0x0544 + 8 × m
     - ``MEM_WRITE_BEATS(m)``
     - WC
     - 0x00000000
     - W beats sent by master m

RO is read-only, RW read-write, W1C write one to clear, and WC cleared by any
write whatever its data and strobes.

Identification
~~~~~~~~~~~~~~

``ID`` reads 0x414C5132 (the characters ``ALQ2``) in every build. ``VERSION``
reads 0x00000100 for release 1.0 of the block, and its minor field rises with
a release that keeps the register map, while a release that changes it raises
the major field.

``PARAM0`` and ``PARAM1`` report the parameters the block was built with, one
field a byte except the set count.

.. list-table:: Parameter registers
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - ``PARAM0``
     - 7:0
     - ports
   * - ``PARAM0``
     - 15:8
     - banks
   * - ``PARAM0``
     - 23:16
     - ways
   * - ``PARAM0``
     - 31:24
     - trackers per bank
   * - ``PARAM1``
     - 15:0
     - sets per bank
   * - ``PARAM1``
     - 23:16
     - I/O classes
   * - ``PARAM1``
     - 31:24
     - memory masters

Way masks
~~~~~~~~~

Bit w of a mask allows allocation in way w. The masks reset to all ones and
apply only to allocations decided after the write, so a line stays where it is
until it is evicted. A write that would leave a mask with no way set is
refused. The mask keeps its value, and the refusal is logged as error kind 5
(way mask) in ``IRQ_STATUS`` and, when the capture is free, in ``ERR_INFO``
with the register's offset in the captured address.

Error log
~~~~~~~~~

Every error is of one of seven kinds, which number the bits of ``IRQ_STATUS``
and ``IRQ_ENABLE``. Bit 8 of both registers is the maintenance-done interrupt
described under Maintenance.

.. list-table:: Error kinds
   :header-rows: 1

   * - Kind
     - Name
     - Source
   * - 0
     - ECC corrected
     - a bank corrected a single-bit data error
   * - 1
     - ECC uncorrected
     - a bank found an uncorrectable data error
   * - 2
     - memory read
     - ``RRESP`` was SLVERR or DECERR on either beat of a line read
   * - 3
     - memory write
     - ``BRESP`` was not OKAY
   * - 4
     - protocol
     - an unexpected message from an L1 was dropped
   * - 5
     - way mask
     - an all-zero way-mask write was refused
   * - 6
     - maintenance
     - a maintenance command was refused because an operation was busy

A status bit is set by every error of its kind and stays set until software
writes one to it. When an error arrives in the same cycle as the clearing
write, the bit stays set. ``irq_o`` is high while any status bit is set whose
enable bit is set. It follows the status register with one cycle of delay. The
enables reset to every kind except ECC corrected, and the maintenance-done
enable resets to zero.

The first error capture holds one error until software clears it. While bit 0
of ``ERR_INFO`` is clear, the next error report is captured. When several
reports arrive in one cycle, the lowest-numbered bank is taken first, then
memory master 0, then master 1, then a way-mask refusal, then a refused
maintenance command. A bank reports at most one ECC error a cycle, an
uncorrectable one first, and only counts the others of that cycle. A reported
error is captured whether it was corrected or not. Writing one to bit 0 of
``ERR_INFO`` frees the capture, and a report in the same cycle is captured.

An error shown at the pins, whose report waits behind no other report, is
seen in ``IRQ_STATUS``, in a free capture and in its count within 9 cycles of
the transfer that shows it. That transfer is the req or srsp transfer, the
last R beat of a failed line read, the B beat of a failed write, or the access
phase of a refused mask or command write, and the 9 cycles end at the first
edge after which a read returns the new value (``error_log_latency`` in
``make test``). An ECC error is reported when the data array read finds it, at
a time that is not bounded here.

.. list-table:: ``ERR_INFO`` fields
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - 0
     - valid
     - the capture holds an error
   * - 6:4
     - kind
     - error kind
   * - 9:8
     - bank
     - reporting bank for an ECC error, zero for a way-mask refusal, a refused
       maintenance command and an srsp message, otherwise the bank of the line
       address
   * - 18:16
     - word
     - 64-bit word of the line for an ECC error, the port for a protocol error
   * - 31:24
     - syndrome
     - ECC syndrome for an ECC error

``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` hold the line-aligned physical address of
the captured error. For a way-mask refusal they hold the mask register's
offset, and for a refused maintenance command the offset of ``MAINT_CMD``. An
srsp message has no address, so its report captures address zero.

The ECC counts are taken from the banks' event pulses and can grow by up to two
per bank and cycle, one for each lookup pipe. The memory and protocol counts
count error reports, one per failed line read, per failed write and per dropped
message. All counts wrap at 2^32.

A bank sends one report a cycle, and an ECC report of its data path goes
first. The report queues of its two lookup pipes come next (interface
specification, Errors). When both queues hold reports, they are sent in turn,
starting with pipe 0 after reset, so the n-th report of a queue is sent within
2n cycles in which the data path sends no report. The dropped srsp messages of
a bank wait as long as a report of either pipe waits.

Maintenance
~~~~~~~~~~~

A write to ``MAINT_CMD`` with a non-zero operation field starts an operation
on the target that the address or set-and-way registers hold at that moment.
A write with a zero operation field only updates the register. The operations
are specified in the interface specification's Maintenance operations section.
While an operation is busy, a starting write is refused as described under
Error log, a write with a zero operation field is ignored without an error,
and ``MAINT_CMD`` keeps the command that is busy.

.. list-table:: Maintenance fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Content
   * - ``MAINT_CMD``
     - 1:0
     - operation
     - 0 none, 1 clean, 2 invalidate, 3 clean-and-invalidate
   * - ``MAINT_CMD``
     - 5:4
     - target
     - 0 by address, 1 by set and way, 2 whole cache, 3 reserved and
       treated as whole cache
   * - ``MAINT_ADDR_LO``
     - 31:6
     - address
     - physical address bits 31:6, bits 5:0 read as zero
   * - ``MAINT_ADDR_HI``
     - 15:0
     - address
     - physical address bits 47:32
   * - ``MAINT_SET_WAY``
     - 3:0
     - way
     - way within the set
   * - ``MAINT_SET_WAY``
     - 16:8
     - set
     - set within the bank
   * - ``MAINT_SET_WAY``
     - 25:24
     - bank
     - bank
   * - ``MAINT_STATUS``
     - 0
     - busy
     - set from the cycle after a starting write until the operation is
       complete
   * - ``MAINT_STATUS``
     - 1
     - write error
     - a memory write was answered with an error while the last operation was
       busy, cleared by the next starting write

When an operation completes, busy clears and bit 8 of ``IRQ_STATUS`` is set in
the same cycle. A flush is written as 0x23. Set s of bank b holds the lines
of bank b whose line-address bits 10:2 equal s, as given under Addresses and
banks in the interface specification.

ECC error injection
~~~~~~~~~~~~~~~~~~~

Writing one to bit 0 (trigger) of ``INJECT(b)`` sends bank b a request for one
injected error, which the bank applies to its next data-array write, whichever
line that is. The bank holds the request until that write. Bit 1 selects a
double-bit error instead of a single-bit one, and bits 6:4 select the 64-bit
word of the line that receives it. These fields are read back as written, and
the values in the triggering write are the ones used. The trigger bit always
reads as zero.

Event counters
~~~~~~~~~~~~~~

The counters are 32 bits wide, wrap at 2^32 and are cleared by any write. An
event reaches its counter two cycles after its pulse at the control unit, and
an event that reaches a counter in the cycle of a clearing write is lost. Every
bank count except ``BANK_SNOOPS`` can grow by two in one cycle, one for each
lookup pipe.

A bank counts one lookup for every request that it takes from a port, the I/O
slave or the prefetcher, in the cycle the request is decided against the
state of its line. For most requests that is their first
pass through a lookup pipe that is not replayed. A request chained behind an
earlier transaction of its line is counted at its wake instead. Evict,
WriteBack and a prefetch that the bank drops are lookups. A lookup hits when
the line is valid in the bank and misses otherwise, so ``BANK_HITS`` and
``BANK_MISSES`` add up to ``BANK_LOOKUPS``. The following are not lookups:

* a replay, which is counted in the replay counter of its cause, once for
  every time the request is sent back to the arbiter,
* the later passes of a transaction (a snoop result, a fill, WriteBack data,
  the array pass of an atomic),
* a request refused as a protocol error, such as a misaligned atomic,
* the line operations of a maintenance command, whose own retries are not
  counted as replays either.

A request one stage behind a line operation on the same line is replayed,
because the operation may move the line into a victim entry that the request
could not see. These replays are counted in ``BANK_REPLAY_BEHIND_MAINT`` only.

``BANK_SNOOPS`` counts one snoop for every line that the bank snoops, however
many L1s receive it, in the cycle its last message is sent. It includes the
back-invalidations and the snoops of line operations. ``BANK_BACK_INVALIDATES``
counts the victim lines that a miss back-invalidates, one for each line
however many L1s hold it, when the miss is decided. ``BANK_WRITEBACKS`` counts
the WriteBacks answered with WriteBackGo.

``BANK_ATOMIC_FORWARDS`` counts the atomics that the bank performs on a kept
row instead of a row read from the data array. The atomic unit of each lookup
pipe keeps the row (set, way and half line) of its last atomic, unless that
atomic was refused for poison or the row holds a poisoned word, and drops it
when any other command of the pipe starts on the same set and way. An atomic
of the pipe on the kept row uses it however long after, and an atomic of the
pipe on another row takes its place. Each such atomic is counted once, when it enters the unit,
and is always performed. An atomic refused when it is decided is not counted.

``PORT_REQUESTS`` counts the req transfers that a port takes into its queues.
A request with an undefined opcode is dropped at the port and is not
counted.

Prefetcher
~~~~~~~~~~

The prefetcher watches every ReadShared and ReadUnique that a port accepts and
keeps 16 streams shared by the eight ports. Each port queues up to two
requests for training, a request that finds its queue full is not seen, and
one request a cycle is trained, the ports taking turns. A stream belongs to one port and
holds the last line, a stride and a prefetch pointer. A request is matched
against the streams of its port whose last line lies in the same aligned
region of 4,096 lines and at most 63 lines away. A stream whose stride equals
the distance is preferred, and the lowest-numbered stream wins a tie. A match
with the stride confirms the stream, and any other match takes the distance
as the new stride and clears the confirmation. A request that matches no
stream takes an unused stream, or else one that has seen no request during
the last whole idle period of 1,024 cycles, and is otherwise ignored. Strides are
whole lines from 1 to 63 in either direction.

A confirmed stream keeps ``PF_DISTANCE`` prefetches ahead of the last request.
A confirmation that finds no prefetch of the stream ahead starts the pointer
one stride past the request, and every other confirmation lets the stream
issue one more line. A confirmed stream fewer than ``PF_DISTANCE`` lines ahead
issues without waiting for a confirmation. A stride change restarts the pointer. One prefetch is issued a cycle, the streams taking turns,
and it goes to the queue head of its bank and lookup pipe. A prefetch is
dropped and counted in ``PF_DROPPED`` when its bank has ``PF_THRESHOLD`` or
more trackers busy, when the queue head is still taken, or when the prefetcher
was disabled after the line was chosen. ``PF_ISSUED`` counts the prefetches
placed in a queue head. The bank may still drop a prefetch that hits, meets an
active line or finds eight or fewer trackers free. ``PF_USED`` counts the
confirming requests whose own line the stream had placed in a queue head. A
request whose prefetch was dropped is not counted, and neither is one that
arrives in the cycle its prefetch is being placed. Whether the bank then
filled the line is not recorded.

A prefetch fills the line with no L1 holder under the way mask of the port
that trained its stream. Clearing ``PF_CTRL`` stops the training of new
requests and the issue of prefetches at once. The streams keep their state,
and the queue heads drain. A change of ``PF_DISTANCE`` applies from the next
cycle and one of ``PF_THRESHOLD`` within two cycles. A distance of
zero stops issue, and a threshold of zero drops every prefetch.
