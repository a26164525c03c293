Alenquer-L2 interface specification
===================================

Alenquer-L2 is an inclusive, 16-way, 2 MiB second-level cache shared by eight
cores. Each core's first-level cache (L1) connects through a coherent port of
five credit-controlled channels. Memory is reached through two 256-bit AXI4
masters, DMA engines reach the cache through one 128-bit AXI4 slave, and
software controls the block through an APB4 port. The cache is split into four
banks by an address hash. Each bank is the ordering point for its lines and
holds the MESI directory in its tag entries, so a snoop goes only to the L1s
that the directory names.

This chapter specifies what is seen at the ports and registers. It is the
reference for the testbench and its reference model.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock
     - one clock, ``clk_i``, 480 MHz
   * - Reset
     - ``rst_ni``, asynchronous assertion, active low
   * - Physical address
     - 48 bits
   * - Line
     - 64 bytes, two 256-bit beats
   * - Capacity
     - 2 MiB in four banks of 512 sets and 16 ways
   * - Coherent ports
     - 8
   * - Outstanding misses
     - 48 per bank, 192 in all
   * - Memory masters
     - 2, AXI4, 256-bit data, 7-bit ID
   * - I/O slave
     - 1, AXI4, 128-bit data, 6-bit ID, I/O class in AxUSER
   * - Control
     - APB4, 16-bit address, 32-bit data, one interrupt

The package ``alq_pkg`` defines every encoding named below.

Clock and reset
---------------

The block has one clock and one reset domain. ``rst_ni`` may be asserted at
any time. Deassertion is synchronized inside the block, and the bank state
arrays are then cleared by an initialisation walk of 256 cycles. Until that walk
has finished in every bank, the block returns no credit on any coherent port,
holds ``AWREADY``, ``WREADY`` and ``ARREADY`` of the I/O slave low, and accepts
nothing from the memory masters' response channels because it has issued
nothing. APB transfers complete normally during initialisation.

A reset under traffic discards every transaction in flight and the whole cache
contents, dirty lines included. The L1s, the DMA engines and the memory behind
the AXI masters must be reset with the block. After reset the first transfer
the block accepts on each coherent port is any request sent with the first
credit it returns.

Ports
-----

Coherent port fields are packed arrays over the eight ports, so a field of
width ``W`` is a vector of ``8*W`` bits and port ``p`` occupies bits
``[p*W +: W]``.

.. list-table:: Global signals
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, active high

.. list-table:: Coherent port, per port
   :header-rows: 1

   * - Channel
     - Signal
     - Dir
     - Width
   * - req
     - ``l1_l2_req_valid_i``
     - in
     - 1
   * -
     - ``l1_l2_req_opcode_i``
     - in
     - 3
   * -
     - ``l1_l2_req_addr_i``
     - in
     - 48
   * -
     - ``l1_l2_req_txn_i``
     - in
     - 5
   * -
     - ``l1_l2_req_amo_op_i``
     - in
     - 4
   * -
     - ``l1_l2_req_amo_size64_i``
     - in
     - 1
   * -
     - ``l1_l2_req_operand_i``
     - in
     - 64
   * -
     - ``l1_l2_req_compare_i``
     - in
     - 64
   * -
     - ``l2_l1_req_credit_o``
     - out
     - 1
   * - rsp
     - ``l2_l1_rsp_valid_o``
     - out
     - 1
   * -
     - ``l2_l1_rsp_opcode_o``
     - out
     - 3
   * -
     - ``l2_l1_rsp_txn_o``
     - out
     - 5
   * -
     - ``l2_l1_rsp_id_o``
     - out
     - 8
   * -
     - ``l2_l1_rsp_status_o``
     - out
     - 2
   * -
     - ``l2_l1_rsp_data_o``
     - out
     - 64
   * -
     - ``l1_l2_rsp_credit_i``
     - in
     - 1
   * - dat
     - ``l2_l1_dat_valid_o``
     - out
     - 1
   * -
     - ``l2_l1_dat_opcode_o``
     - out
     - 2
   * -
     - ``l2_l1_dat_txn_o``
     - out
     - 5
   * -
     - ``l2_l1_dat_id_o``
     - out
     - 8
   * -
     - ``l2_l1_dat_beat_o``
     - out
     - 1
   * -
     - ``l2_l1_dat_status_o``
     - out
     - 2
   * -
     - ``l2_l1_dat_poison_o``
     - out
     - 4
   * -
     - ``l2_l1_dat_data_o``
     - out
     - 256
   * -
     - ``l1_l2_dat_credit_i``
     - in
     - 1
   * - snp
     - ``l2_l1_snp_valid_o``
     - out
     - 1
   * -
     - ``l2_l1_snp_opcode_o``
     - out
     - 2
   * -
     - ``l2_l1_snp_addr_o``
     - out
     - 48
   * -
     - ``l2_l1_snp_id_o``
     - out
     - 8
   * -
     - ``l1_l2_snp_credit_i``
     - in
     - 1
   * - srsp
     - ``l1_l2_srsp_valid_i``
     - in
     - 1
   * -
     - ``l1_l2_srsp_opcode_i``
     - in
     - 2
   * -
     - ``l1_l2_srsp_id_i``
     - in
     - 8
   * -
     - ``l1_l2_srsp_beat_i``
     - in
     - 1
   * -
     - ``l1_l2_srsp_dirty_i``
     - in
     - 1
   * -
     - ``l1_l2_srsp_keep_shared_i``
     - in
     - 1
   * -
     - ``l1_l2_srsp_poison_i``
     - in
     - 4
   * -
     - ``l1_l2_srsp_data_i``
     - in
     - 256
   * -
     - ``l2_l1_srsp_credit_o``
     - out
     - 1

The memory masters use the AMBA AXI4 signal names behind the prefixes
``m0_axi_`` and ``m1_axi_``. Master 0 serves banks 0 and 1, master 1 banks 2 and
3.

.. list-table:: Memory master (each)
   :header-rows: 1

   * - Channel
     - Signals and widths
   * - AW
     - ``awid`` 7, ``awaddr`` 48, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2,
       ``awlock`` 1, ``awcache`` 4, ``awprot`` 3, ``awqos`` 4, ``awvalid``,
       ``awready``
   * - W
     - ``wdata`` 256, ``wstrb`` 32, ``wlast``, ``wuser`` 4, ``wvalid``, ``wready``
   * - B
     - ``bid`` 7, ``bresp`` 2, ``bvalid``, ``bready``
   * - AR
     - ``arid`` 7, ``araddr`` 48, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2,
       ``arlock`` 1, ``arcache`` 4, ``arprot`` 3, ``arqos`` 4, ``arvalid``,
       ``arready``
   * - R
     - ``rid`` 7, ``rdata`` 256, ``rresp`` 2, ``rlast``, ``ruser`` 4, ``rvalid``,
       ``rready``

.. list-table:: I/O slave, prefix ``s_io_axi_``
   :header-rows: 1

   * - Channel
     - Signals and widths
   * - AW
     - ``awid`` 6, ``awaddr`` 48, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2,
       ``awlock`` 1, ``awcache`` 4, ``awprot`` 3, ``awqos`` 4, ``awuser`` 2,
       ``awvalid``, ``awready``
   * - W
     - ``wdata`` 128, ``wstrb`` 16, ``wlast``, ``wvalid``, ``wready``
   * - B
     - ``bid`` 6, ``bresp`` 2, ``bvalid``, ``bready``
   * - AR
     - ``arid`` 6, ``araddr`` 48, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2,
       ``arlock`` 1, ``arcache`` 4, ``arprot`` 3, ``arqos`` 4, ``aruser`` 2,
       ``arvalid``, ``arready``
   * - R
     - ``rid`` 6, ``rdata`` 128, ``rresp`` 2, ``rlast``, ``rvalid``, ``rready``

.. list-table:: Control port, prefix ``s_apb_``
   :header-rows: 1

   * - Signal
     - Dir
     - Width
   * - ``paddr``
     - in
     - 16
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
   * - ``pwdata``
     - in
     - 32
   * - ``pstrb``
     - in
     - 4
   * - ``pprot``
     - in
     - 3
   * - ``prdata``
     - out
     - 32
   * - ``pready``, ``pslverr``
     - out
     - 1 each

Addresses and banks
-------------------

A line address is byte address bits 47:6. The bank of a line is the XOR of
the six two-bit fields of line-address bits 11:0 (``alq_pkg::bank_of``). Within a
bank, line-address bits 10:2 select the set and bits 41:11 form the tag. Set
bit 0 selects one of the bank's two lookup pipes. The mapping is fixed and is
not visible to software except through performance.

Coherent port
-------------

Channels and flow control
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Direction
     - Unit of transfer
     - Carries
   * - req
     - L1 to L2
     - one message
     - ReadShared, ReadUnique, Upgrade, WriteBack, Evict, Atomic
   * - rsp
     - L2 to L1
     - one message
     - GrantM without data, WriteBackGo, WriteBackAck, EvictAck, atomic result
   * - dat
     - L2 to L1
     - one beat
     - GrantS, GrantE, GrantM, two beats each
   * - snp
     - L2 to L1
     - one message
     - SnpInv, SnpDown, SnpFwd
   * - srsp
     - L1 to L2
     - one flit
     - snoop responses, completion acknowledgments, writeback data

A transfer happens in every cycle in which ``valid`` is high. There is no
ready signal. The sender holds a credit counter for the channel, which starts
at zero, and may send only while it holds a credit. Each transfer costs one
credit. The receiver returns a credit by a one-cycle pulse on the channel's
credit signal, at most one per cycle.

The L2 grants each L1 16 req credits and 8 srsp credits (``L2ReqCredits``,
``L2SrspCredits``). It returns them one per cycle once its reset and
initialisation have finished. An L1 may grant the L2 between 1 and 15 credits
on each of rsp, dat and snp (``MaxL1Credits``). It must return those initial
credits only after it has received its first req credit from the L2, because
credits returned while the L2 is still in reset are lost.

Each channel delivers its transfers in the order they were sent. Nothing
orders one channel against another, so for example an rsp message sent after a
snp message may arrive first. The two beats of a grant are sent beat 0 first,
but beats of different grants may interleave on dat. The two flits of a data
response on srsp are sent beat 0 first, with no other srsp flit of that port
between them.

Messages
~~~~~~~~

.. list-table:: req
   :header-rows: 1

   * - Field
     - Meaning
   * - ``opcode``
     - ``ReqReadShared`` 0, ``ReqReadUnique`` 1, ``ReqUpgrade`` 2,
       ``ReqWriteBack`` 3, ``ReqEvict`` 4, ``ReqAtomic`` 5; other values are
       protocol errors
   * - ``addr``
     - byte address; bits 5:0 are ignored except by Atomic, whose address is
       aligned to its size
   * - ``txn``
     - the L1's tag, returned in every rsp and dat message that answers the
       request
   * - ``amo_op``
     - ``AmoSwap`` 0, ``AmoAdd`` 1, ``AmoAnd`` 2, ``AmoOr`` 3, ``AmoXor`` 4,
       ``AmoMin`` 5, ``AmoMax`` 6, ``AmoMinu`` 7, ``AmoMaxu`` 8, ``AmoCas`` 9
   * - ``amo_size64``
     - 1 for a 64-bit operation, 0 for 32-bit
   * - ``operand``, ``compare``
     - operand and compare value of an Atomic, in bits 31:0 for 32-bit

``amo_op``, ``amo_size64``, ``operand`` and ``compare`` are ignored except by
Atomic.

.. list-table:: rsp
   :header-rows: 1

   * - Field
     - Meaning
   * - ``opcode``
     - ``RspGrantMNoData`` 0, ``RspWriteBackGo`` 1, ``RspWriteBackAck`` 2,
       ``RspEvictAck`` 3, ``RspAtomicResult`` 4
   * - ``txn``
     - tag of the request answered
   * - ``id``
     - grant id for ``RspGrantMNoData``, writeback id for ``RspWriteBackGo``,
       zero otherwise
   * - ``status``
     - ``StatusOk`` 0, ``StatusBusError`` 1, ``StatusPoisoned`` 2,
       ``StatusUnsupported`` 3
   * - ``data``
     - old value of the word for ``RspAtomicResult`` (see Atomics), zero
       otherwise

.. list-table:: dat
   :header-rows: 1

   * - Field
     - Meaning
   * - ``opcode``
     - ``DatGrantS`` 0, ``DatGrantE`` 1, ``DatGrantM`` 2
   * - ``txn``
     - tag of the request answered
   * - ``id``
     - grant id, bank in bits 7:6
   * - ``beat``
     - 0 for bytes 31:0 of the line, 1 for bytes 63:32
   * - ``status``
     - ``StatusOk``, or ``StatusBusError`` on both beats of the grant when
       either beat of the memory read failed; the L1 must not install the line
   * - ``poison``
     - bit w marks 64-bit word w of the beat as poisoned
   * - ``data``
     - line data, little-endian

.. list-table:: snp
   :header-rows: 1

   * - Field
     - Meaning
   * - ``opcode``
     - ``SnpInv`` 0, ``SnpDown`` 1, ``SnpFwd`` 2
   * - ``addr``
     - line-aligned byte address
   * - ``id``
     - snoop id, returned in the response; bank in bits 7:6

.. list-table:: srsp
   :header-rows: 1

   * - Field
     - Meaning
   * - ``opcode``
     - ``SrspSnpAck`` 0 (snoop response without data, one flit),
       ``SrspSnpData`` 1 (snoop response with data, two flits),
       ``SrspCompAck`` 2 (completion acknowledgment, one flit),
       ``SrspWbData`` 3 (writeback data, two flits)
   * - ``id``
     - snoop id, grant id or writeback id
   * - ``beat``
     - beat of a two-flit message
   * - ``dirty``
     - the data differs from what the L2 supplied (the L1 held the line in M)
   * - ``keep_shared``
     - the L1 keeps the line in S after this snoop
   * - ``poison``, ``data``
     - as on dat; an L1 returns the poison it received for every word it did
       not overwrite

Requests and grants
~~~~~~~~~~~~~~~~~~~

ReadShared asks for a readable copy and is granted S or E. ReadUnique asks for
a writable copy and is granted M with data. Upgrade asks an S holder's copy to
become M. It is granted M without data on rsp when the requester is still a
sharer when the request is ordered, and M with data on dat otherwise (the
upgrade lost a race and has become a read-exclusive). An L1 may change E to M
on a store without telling the L2.

Every grant, on dat or as ``RspGrantMNoData``, carries a grant id. The L1
returns it in ``SrspCompAck`` as soon as the whole grant has arrived, whatever
its eviction or credit state. The bank keeps the line's transaction open until
that acknowledgment, so no later snoop of that L1 for that line can overtake
the grant. A grant with ``StatusBusError`` is acknowledged like any other.

WriteBack returns an M line. The L2 answers ``RspWriteBackGo`` when it takes
the data, and the L1 then sends two ``SrspWbData`` flits with the writeback id
and ``dirty`` set. The L2 answers ``RspWriteBackAck`` when the WriteBack is
stale, and the L1 drops the data. Evict returns an S or E line and is answered
with ``RspEvictAck``.

Atomics
~~~~~~~

Atomic asks the L2 to perform a read-modify-write of one naturally aligned
word on its own copy of the line. The bank first invalidates every L1 copy,
the requester's included, and uses the dirty data that an owner returns. The
line then stays in the L2, dirty and with no L1 holder, and the next request
for it is served from the result. The answer is one ``RspAtomicResult`` with
the request's ``txn``, ``id`` zero, a status and the old value of the word.
``amo_size64`` selects a 64-bit word, whose address has bits 2:0 clear, or a
32-bit word, whose address has bits 1:0 clear. A 32-bit operation uses bits
31:0 of ``operand`` and ``compare``, and its old value is returned in bits
31:0 of ``data`` with bits 63:32 zero. Data is little-endian, so the 32-bit
word at an address with bit 2 set is bits 63:32 of its 64-bit word.

.. list-table:: Atomic operations, with old value ``m``, operand ``v`` and compare value ``c``
   :header-rows: 1

   * - ``amo_op``
     - New value of the word
   * - ``AmoSwap``
     - ``v``
   * - ``AmoAdd``
     - ``m + v``, modulo the word size
   * - ``AmoAnd``, ``AmoOr``, ``AmoXor``
     - ``m & v``, ``m | v``, ``m ^ v``
   * - ``AmoMin``, ``AmoMax``
     - the smaller or larger of ``m`` and ``v`` as two's complement numbers
   * - ``AmoMinu``, ``AmoMaxu``
     - the smaller or larger of ``m`` and ``v`` as unsigned numbers
   * - ``AmoCas``
     - ``v`` when ``m`` equals ``c``, otherwise ``m``

Every operation returns ``m``, so a compare-and-swap succeeded when the
returned value equals ``c``. The atomic is ordered in its line's serial order
like any request and always works on the value left by the last write before
it in that order, whether that write was a store returned by an L1, a
WriteBack, a fill from memory or an earlier atomic. Bytes outside the word
keep their value. A miss allocates a way under the requester's way mask like
a ReadUnique. Atomics to one half of a line that follow each other closely are
served from a copy kept beside the data array, and any other write to the line
removes that copy first, so the outcome is always that of the array.

.. list-table:: Atomic status
   :header-rows: 1

   * - Status
     - Cause
     - Effect
   * - ``StatusOk``
     - performed
     - word written, old value in ``data``
   * - ``StatusPoisoned``
     - the word is poisoned or has an uncorrectable error
     - not performed, ``data`` zero, logged
   * - ``StatusBusError``
     - the line missed and memory returned a read error
     - not performed, line not allocated, ``data`` zero, logged
   * - ``StatusUnsupported``
     - address not aligned to the size, or ``amo_op`` above 9
     - not performed, no snoop, ``data`` zero, logged as a protocol error

An atomic that is not performed leaves the line clean or dirty as it found
it, so the eviction of a clean line writes nothing to memory. The L1 copies
that a ``StatusPoisoned`` atomic invalidated stay invalid. When other
requests to the line, or another atomic to a clean line of the same bank,
reach the bank before the poison is found, the line can be left dirty and is
then written to memory once on eviction.

.. list-table:: Atomic rates of one bank, measured by ``make test`` in
   ``dv/tests/bank_unit/test_bank_atomic.py`` (``atomic_rates``), 2,000 cycles each
   :header-rows: 1

   * - Traffic, fetch-and-add from eight ports
     - Atomics a cycle
   * - to one word
     - 0.249
   * - to one line, alternating between its two halves
     - 0.171
   * - to 64 lines, one atomic a line in flight
     - 0.981

Snoops
~~~~~~

.. list-table::
   :header-rows: 1

   * - Snoop
     - Final state of the holder
     - Data returned
   * - SnpInv
     - I
     - when the line was M
   * - SnpDown
     - S
     - when the line was M
   * - SnpFwd
     - I
     - when the line was M or E, or a WriteBack of it is outstanding

The L2 sends SnpDown and SnpFwd only to the recorded owner, and SnpInv to
owners and sharers. A holder with a WriteBack of the line outstanding answers every snoop with the
data it is writing back, ``dirty`` set and final state I. A holder with an
Upgrade outstanding answers as an S holder. An L1 that does not hold the line
answers ``SrspSnpAck`` with final state I. Dirty data returned by a snoop is
always installed in the L2, marked dirty, before the transaction that sent the
snoop completes.

L1 obligations
~~~~~~~~~~~~~~

An L1 connected to a coherent port must behave as follows. The testbench's L1
models implement exactly these rules.

* It has at most one request outstanding per line, and sends no request for a
  line while its WriteBack or Evict of that line is unanswered. A request is
  outstanding until its answer has fully arrived, so the next request for the
  line may be sent before the ``SrspCompAck`` of the line's last grant.
* It sends ReadShared, ReadUnique and Upgrade only for a line that it holds
  in I or S (Upgrade in S only).
* It sends an srsp message only after it has received the grant,
  ``RspWriteBackGo`` or snoop that the message answers, and sends each such
  message once.
* It never drops a line silently. S and E lines leave with Evict and M lines
  with WriteBack.
* It answers every snoop from its current state, without waiting for any of
  its own requests, as the snoop table gives.
* It acknowledges every grant as soon as the grant has fully arrived.
* It always sinks rsp, dat and snp, and returns their credits.
* It returns on srsp the poison it received.
* It returns its initial rsp, dat and snp credits only after its first req
  credit has arrived.

Directory and transactions
--------------------------

Each bank keeps, per way, a valid bit, a dirty bit (the L2 copy differs from
memory), an 8-bit sharer vector, and an owner. An owner is an L1 that may hold
the line in E or M, and is then the only sharer. A line's serial order is the
order in which its operations are decided at the bank. One transaction per line
is active at a time. Later requests to that line wait in arrival order and are
decided when the earlier transaction completes. A grant is sent only after every
snoop of its transaction has been answered.

.. list-table:: Requests from port p and from the I/O port
   :header-rows: 1

   * - Request
     - Directory state
     - Snoops
     - Answer
     - Data from
     - New state
   * - ReadShared
     - no holder
     - none
     - GrantE
     - L2, or memory on a miss
     - owner p
   * - ReadShared
     - sharers only
     - none
     - GrantS
     - L2
     - sharers plus p
   * - ReadShared
     - owner q
     - SnpDown to q
     - GrantS
     - q when it returned data, else L2
     - sharers p, and q if it kept the line
   * - ReadUnique
     - no holder
     - none
     - GrantM
     - L2, or memory on a miss
     - owner p
   * - ReadUnique
     - sharers
     - SnpInv to every sharer but p
     - GrantM
     - L2
     - owner p
   * - ReadUnique
     - owner q
     - SnpFwd to q
     - GrantM
     - q when it returned data, else L2
     - owner p
   * - Upgrade
     - p is a sharer
     - SnpInv to every other sharer
     - RspGrantMNoData
     - none
     - owner p
   * - Upgrade
     - p is not a sharer
     - as ReadUnique
     - GrantM
     - as ReadUnique
     - owner p
   * - Atomic
     - no holder
     - none
     - RspAtomicResult
     - L2, or memory or a victim entry on a miss
     - no holder, dirty
   * - Atomic
     - sharers or owner, p among them or not
     - SnpInv to every holder, p included
     - RspAtomicResult
     - the owner when it returned dirty data, else L2
     - no holder, dirty
   * - Evict
     - any
     - none
     - EvictAck
     - none
     - p removed
   * - WriteBack
     - see below
     - none
     - WriteBackGo or WriteBackAck
     - none
     - see below
   * - I/O read
     - no holder, or sharers only
     - none
     - line to the I/O port
     - L2, or memory on a miss
     - unchanged
   * - I/O read
     - owner q
     - SnpDown to q
     - line to the I/O port
     - q when it returned data, else L2
     - sharer q if it kept the line, else no holder
   * - I/O write
     - no holder
     - none
     - write ready, then commit
     - L2, or memory on a miss; none for a full-line write
     - no holder, dirty
   * - I/O write
     - sharers or owner q
     - SnpInv to every holder
     - write ready, then commit
     - q when it returned data, else L2; none for a full-line write
     - no holder, dirty

I/O requests come from the I/O port and are never recorded as holders, so
they need no acknowledgment. An I/O request carries the port's read or write
tag in ``txn``, the I/O class in ``mask_index``, and ``io_full`` for a write
whose 64 strobes are all set (zero for a read). Its ``offset`` and its atomic
fields (``amo_op``, ``amo_size64`` and ``amo_slot``) are zero. An I/O read returns the line on the I/O port's
read data, two beats with the read tag and the grant id, ``StatusBusError`` when memory
returned an error, and per-word poison for an uncorrectable error or poisoned
data. A read that misses installs the line clean with no holder, and dirty
data returned by SnpDown is installed dirty. A read tag is unique only among
the I/O reads in flight in one bank, so the port tells its lines apart by the
tag together with the bank in bits 7:6 of the grant id.

An I/O write is accepted by the bank when it takes its tracker entry, either
as the line's active transaction or chained behind the line's last one. The
bank reports the acceptance in the next cycle (``bank_io_accept_valid_o`` with
the write tag). A write that finds no free entry is retried and stays
unaccepted until it takes one.

An I/O write holds its line from its decision until its commit. The bank
sends the write ready (``bank_io_ready_o`` with the write tag and the tracker
entry) once every holder has answered its SnpInv and the merge source is in the
write's tracker slot. The merge source is, in this order of preference, the
data returned by the owner, the L2 copy, a matchable victim entry of the line,
or a memory read. A write whose strobes cover all 64 bytes (``io_full``) needs
none and is ready as soon as every holder has answered. The commit then
writes its strobed bytes over the slot and installs the line dirty with no
holder. A word whose eight bytes are all strobed loses its poison, and every
other word keeps the poison of the merge source. A request decided after the
second commit beat has been accepted sees the written data. When memory
returns an error for the merge source, the ready carries ``StatusBusError``,
the commit data is discarded, and the line is released without being
allocated.

An I/O write that misses and finds no allowed way free, or no victim entry
for a victim that needs one, does not allocate. It keeps the merged line in
its slot and writes it to memory after its commit, behind every older write
of the line still in the victim buffer. It holds the line until the memory
interface has accepted that write, and from then on the memory interface holds
every read of the line until the write's B response.

A request from port p allocates under ``PORT_MASK(p)``. I/O requests
allocate under the way mask of the I/O class in the request's
``mask_index``, and prefetches under the mask of the port in ``mask_index``.

A miss allocates a way in the set under the requester's way mask, choosing an
invalid way first and otherwise the pseudo-LRU way among the allowed ways that
no transaction holds. A way taken by a miss whose fill is in flight counts as
held, so misses of one set that meet in the pipes fill every allowed invalid
way before any of them evicts a line. When the victim line has L1 holders,
every holder is sent SnpInv (back-invalidation) and the victim line stays
locked until the last response. Dirty victim data, from the L2 copy or from a
snoop response, is written to memory. A request to the victim line waits until
the lock is released and then misses, refilling from the victim entry while
that entry holds the line, also after the entry's memory write has been sent.

WriteBack and Evict never wait behind another transaction. Evict removes p from
the directory when it is decided, whatever else is in progress on the line. A
WriteBack from p is decided as follows.

.. list-table::
   :header-rows: 1

   * - Line state when the WriteBack is decided
     - Outcome
   * - no transaction active, p is the recorded owner
     - taken: WriteBackGo, data installed dirty, p removed; the line is held
       until the data has been installed
   * - p is not recorded as the owner
     - stale: WriteBackAck
   * - held by p's own grant awaiting p's acknowledgment
     - decided again after the acknowledgment
   * - held by another transaction, or locked as a victim, that has sent or
       has yet to send a snoop to p
     - decided again after p's response to that snoop, and is then stale

The last row ensures that WriteBackAck never reaches p before the snoop that
needs p's data has been answered, because rsp and snp are not ordered.

Meeting on one address or resource
----------------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - requests from two ports to one line
     - decided in the bank's serial order; which comes first is free
   * - requests from one port to different lines
     - completion order is free
   * - requests to different banks
     - no order between them
   * - an Upgrade ordered after another port's ReadUnique of the line
     - becomes a read-exclusive, GrantM with data
   * - a snoop that meets the holder's WriteBack in flight
     - the holder answers with the data, the WriteBack is then stale
   * - a SnpFwd that meets the holder's Evict
     - the holder answers without data and the grant carries the L2 copy
   * - a request to a line being back-invalidated
     - waits for the last back-invalidation response, then misses
   * - an Evict decided before the same L1's SnpDown response
     - the L1 is removed and is not recorded again as a sharer by the late
       response
   * - an Upgrade whose requester lost its copy while the Upgrade waited
     - checked when decided, so it becomes a read-exclusive with data
   * - memory accesses to one line
     - issued in the line's serial order; a read or write of a line with a
       memory write outstanding is held until that write's B response,
       including a write still waiting in the victim buffer
   * - a miss on a line whose dirty copy is in a victim entry, whether the
       entry's memory write is waiting, has been sent or is awaiting its B
       response
     - refills from the entry without a memory read and makes the entry
       drain-only; if the line is evicted dirty again before that B
       response, the new entry's write is issued after it. An entry whose
       write has been sent is given up before its B response when fewer than
       two entries of the bank are free (none with two entries), and a
       miss then reads memory behind the write
   * - requests that find no free tracker, victim entry or allowed way
     - retried in age order once a resource is freed; never dropped
   * - requests competing for a lookup pipe
     - the oldest first by arrival cycle, a replayed request keeping its age;
       same-cycle arrivals in a free order. A request at the head of its
       queue is therefore issued after at most the requests older than it at
       that pipe. Each of the ten sources holds at most 18 of them (the
       sixteen request entries of a port and the two entries of its intake
       FIFO), and 8 more can be replayed, which gives 188 at full size. An
       atomic enters the intake only with an operand slot, and at most seven
       atomics of other ports are taken before it. Younger requests of other
       sources can be issued while it waits for the slot, and the bound holds
       from its entry on. A port offers one atomic at a time, in arrival
       order, so an atomic also waits until every older atomic of its port
       has been issued
   * - a way-mask write while requests are in flight
     - applies to allocations decided after the write; a line is never moved
   * - atomics from several ports to one line
     - performed one at a time in the line's serial order, each on the
       result of the one before; which comes first is free
   * - an atomic and a store to one word
     - the store's data reaches the bank through the snoop of the atomic,
       so the atomic sees it when it is ordered after the store's grant
   * - a read of a line after an atomic to it
     - granted the atomic's result, from the L2
   * - an ECC injection while traffic runs
     - applies to the bank's next data-array write, whichever line that is
   * - an I/O write that meets the owner's WriteBack in flight
     - the owner answers the SnpInv with its WriteBack data, which becomes the
       merge source, and the WriteBack is then stale; a WriteBack taken before
       the write is installed first, and the write merges over it
   * - an I/O read that meets the owner's Evict
     - the owner answers the SnpDown without data, the read returns the L2
       copy, and the Evict removes the owner for good
   * - an I/O write to a line held only in the victim buffer
     - a partial write refills from a matchable entry, a full write takes no
       data from it, and either makes the entry drain-only; with only a
       drain-only entry, a partial write waits until that entry is freed and
       then reads memory
   * - an I/O write chained behind a woken request that finds no allowed way
     - the write goes ahead and becomes the line's active transaction; the
       request is woken again when the write has completed
   * - an I/O request to a line locked as a back-invalidation victim
     - retried until the lock is released, then misses; a retried request
       holds no line, so nothing waits behind it
   * - a memory read error for an I/O read or a partial I/O write
     - the read returns ``StatusBusError``; the write's ready carries
       ``StatusBusError`` and its commit leaves the line unchanged; neither
       allocates the line
   * - an Atomic from an L1 that holds the line
     - the requester is sent SnpInv like every other holder and answers from
       the state it holds then; when that is M, the atomic works on the data
       it returns, stores made before the snoop included
   * - an Atomic that meets another L1's WriteBack in flight
     - the owner answers the SnpInv with its WriteBack data, the atomic works
       on that data, and the WriteBack is then stale
   * - an Atomic and an I/O write to one line
     - decided in the bank's serial order, the later working on the line that
       the earlier left; which comes first is free

Every accepted request completes exactly once. With every L1 returning credits
within 100 cycles and memory answering within 1,000 cycles, a request completes
within 20,000 cycles of its acceptance, which is the testbench's watchdog bound.

A lock that orders its waiters with one fetch-and-add, such as a ticket lock
or an array lock, is fair on this block. The fetch-and-add takes an operand
slot after at most seven atomics of other ports, is then issued after at most
the 188 older requests at its pipe, is decided in its line's serial order and
returns a distinct value, and each port holds at most one place. A port
whose fetch-and-add has been answered therefore acquires the lock after at
most seven acquisitions by other ports. Test&set, test-and-test&set and LR/SC
locks do not order their waiters, so for them only the completion bound of
each attempt applies. The use case 3 tests of ``make test``
(``use_case3_ticket_lock`` and ``use_case3_array_lock``) check the bound of
seven, and every use case 3 test reports the longest wait of each port.

Maintenance operations
----------------------

Software starts maintenance operations through the control registers. An
operation is clean, invalidate or clean-and-invalidate, and it names one line
by address, one way by bank, set and way, or the whole cache. One operation is
busy at a time. A whole-cache operation visits every set and way of every bank,
and a flush is a whole-cache clean-and-invalidate.

.. list-table:: Operations on a line present in the L2
   :header-rows: 1

   * - Operation
     - Snoops
     - Memory write
     - New state
   * - clean
     - SnpDown to the owner, if any
     - the line, when the owner returned dirty data or the L2 copy is dirty
     - valid and clean, the owner kept as a sharer if it kept the line,
       other sharers unchanged
   * - invalidate
     - SnpInv to every holder
     - none
     - invalid
   * - clean-and-invalidate
     - SnpInv to every holder
     - the line, when a holder returned dirty data or the L2 copy is dirty
     - invalid

Invalidate discards dirty data, both the L2 copy and the data an owner
returns with its SnpInv response, so memory keeps its older value of the line.
A poisoned word is written to memory with ``WUSER`` poison, as in a victim
write. An
operation by address on a line that is not in the L2 has no effect on the
directory. An operation by set and way applies to the line that the way holds
when the operation is decided, and it has no effect on an invalid way, which
includes a way taken by a miss whose fill has not arrived.

An operation is complete when every line it visited has been decided, every
snoop it sent has been answered, and every memory write it caused or found
has been answered with B, whatever the response. ``MAINT_STATUS`` then clears
its busy bit and ``IRQ_STATUS`` bit 8 is set. A write error during an operation
is logged as error kind 3 like any memory write error, sets the write-error bit
of ``MAINT_STATUS``, and the operation still completes. A command written while
an operation is busy is refused, has no effect, and is logged as error kind 6
with the offset of ``MAINT_CMD`` as the captured address. A command written
during reset or state-array initialisation is held and starts when the banks
are ready.

A whole-cache operation issues up to one line operation per lookup pipe and
cycle, eight a cycle in the block. Completions in the banks go first. A pipe
that has both a line operation and a new request to issue takes them in turn,
so an operation proceeds under traffic and requests keep half of the pipe.
Lines allocated after the operation has visited their way are not affected.
After a flush during which no request is sent, no line is valid and memory
holds the latest data of every line. When no line is dirty and no request is
sent, a whole-cache operation completes within 5,120 cycles of its starting
write.

.. list-table:: Maintenance meeting other operations on one line
   :header-rows: 1

   * - Case
     - Outcome
   * - an operation on a line with an active transaction (a request, a
       WriteBack, an I/O write, an atomic or another line's back-invalidation
       of it)
     - the operation waits behind that transaction and is decided after it,
       in the line's serial order
   * - a request, WriteBack or I/O write to a line held by an operation that
       snoops
     - decided after the operation; after an invalidate or a
       clean-and-invalidate it misses
   * - a clean's SnpDown that meets the owner's WriteBack in flight
     - the owner answers with the data, which is written to memory and kept
       in the L2; the WriteBack is then stale and gets ``RspWriteBackAck``
   * - an operation on a line whose dirty copy is in the victim buffer, also
       while it is back-invalidated
     - the victim entry's memory write is neither cancelled nor repeated, and
       the operation completes after that write has been answered; this holds
       for invalidate too
   * - a request that misses on a line whose dirty copy a clean-and-invalidate
       has moved to a victim entry, from the cycle after the operation is
       decided
     - the request is decided after the operation and refills from the victim
       entry, also after the entry's memory write has been sent, so memory
       never sees a read of the line ahead of the entry's write
   * - an operation by set and way on a way whose line has an active
       transaction
     - waits behind that transaction and is then applied to the same line by
       address
   * - a request that allocates a line of a set being flushed
     - the new line stays valid when its way was visited first; the order of
       the two is free
   * - a way-mask write during an operation
     - no effect on the operation, which never allocates
   * - two commands in a row
     - the second is refused while the first is busy
   * - new requests and line operations competing for a lookup pipe
     - issued in turn, so at most one line operation is issued ahead of each
       request; the count of older requests in the arbitration row still
       bounds the wait of a request at the head of its queue

Memory masters
--------------

Every memory access is a line-aligned INCR burst of two 32-byte beats
(``AxLEN`` 1, ``AxSIZE`` 5), with ``AxCACHE`` 3, ``AxPROT`` 0, ``AxLOCK`` 0
and ``AxQOS`` 0. ``ARID`` is the bank's low bit above the 6-bit tracker entry,
and ``AWID`` the bank's low bit above a write slot from 0 to 47. ``WSTRB`` is
all ones. Up to 96 reads and 96 writes are outstanding per master, 48 of each
per bank. ``RREADY`` and ``BREADY`` are always high.
Read data may return in any order between IDs.

``WUSER`` and ``RUSER`` bit w marks 64-bit word w of the beat as poisoned. The
memory must return on ``RUSER`` the poison it was written with.

I/O slave
---------

The I/O slave is an AXI4 slave through which DMA engines read and write memory
coherently with the L1s. It splits every burst into line requests, one per
64-byte line that the burst touches, and sends each to the line's bank. A write
request carries the line's assembled data and byte strobes. The bank invalidates
every L1 copy, merges partial data over the latest copy of the line (from an
owner's dirty data, the L2 or a memory fill) and holds the line until the port
commits the write. A read request returns the latest copy of the line, from the
owner's dirty data when an L1 holds it modified. Every access is treated as
coherent and cacheable.

Bursts
~~~~~~

Every legal AXI4 burst is accepted: ``INCR`` of 1 to 256 beats, ``WRAP`` of 2,
4, 8 or 16 beats and ``FIXED`` of 1 to 16 beats, with ``AxSIZE`` from 1 to 16
bytes, aligned or, for ``INCR`` and ``FIXED``, unaligned start addresses, and
any ``WSTRB`` pattern, all-zero beats included. A burst must not cross a 4 KB
boundary. The port computes beat addresses within the burst's 4 KB page.

A write beat updates exactly the bytes whose strobes are set. Strobes outside
the beat's byte lanes must be zero, as AXI requires. A ``FIXED`` write burst
writes its beats in order, so the last beat's strobed bytes win. A read beat
carries in ``RDATA`` the whole 16-byte quarter of the line that holds its
address, so bytes outside the beat's lanes carry line data as well.

The line requests of one burst are made in beat order. A burst that leaves a
line and comes back to it (a ``WRAP`` burst over several lines) makes a second
request for that line. The two requests are separate reads of the line, so
when another agent writes the line between them, the beats of the first
request can return the older value and those of the second the newer one. A line written with all 64 strobes set is installed
without reading its old contents.

.. list-table:: Request fields
   :header-rows: 1

   * - Field
     - Treatment
   * - ``AxUSER``
     - I/O class, selects the way mask (``IO_MASK`` register of that class)
       under which a miss allocates
   * - ``AxCACHE``, ``AxPROT``, ``AxQOS``
     - ignored
   * - ``AxLOCK``
     - an exclusive access is performed as a normal access and answered
       ``OKAY``, never ``EXOKAY``, so the master learns that exclusive
       accesses are not supported
   * - ``AxID``
     - orders the bursts of one ID, see below

Flow control and limits
~~~~~~~~~~~~~~~~~~~~~~~

``WREADY`` is asserted only for the data of a burst whose address has been
accepted, so a master must not hold ``AWVALID`` back until its first W beat
is taken.

.. list-table::
   :header-rows: 1

   * - Resource
     - Limit
   * - write bursts accepted on AW whose last W beat has not arrived
     - 4
   * - write lines between their first W beat and their commit
     - 32
   * - B responses waiting for ``BREADY``
     - 16
   * - read bursts accepted on AR and not yet split into line requests
     - 4
   * - read lines between their request and their last R beat
     - 64, of which at most 32 in one bank

A beat that starts a new write line waits for a free write line, and a read
line request waits for a free read line. Neither waits for ``BREADY`` or
``RREADY`` beyond these limits, and the port never stops taking read data from
the banks, because every read line owns its buffer from its request on.

Ordering and visibility
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - writes of one ID
     - committed in ``AW`` order, line by line in beat order; B of a burst is
       sent after the commit of its last line, so B responses of one ID
       return in ``AW`` order
   * - reads of one ID
     - R beats returned in ``AR`` order, and no beat of another burst of the
       same ID comes between the beats of one burst
   * - writes of different IDs
     - no order; B responses return in the order in which the bursts' last
       lines commit
   * - reads of different IDs
     - no order; R beats of bursts of different IDs interleave, but only
       between line runs (below)
   * - reads against writes
     - no order; a master that needs one waits for B or the last R beat
   * - a committed write
     - visible to every later request from any core or from the I/O slave,
       and no L1 holds an older copy of the line; B follows the commit
   * - a read of a line held modified in an L1
     - returns the L1's latest data
   * - two I/O writes to one line, from any IDs
     - the younger is sent to the bank only after the older has committed,
       so they commit in the order of their last W beats of that line
   * - an I/O write and a core request to one line
     - decided in the bank's serial order; which comes first is free
   * - an I/O read and an I/O write to one line in flight together
     - the read returns the line either before or after the write; which is
       free

A DMA engine that writes a buffer and then a flag with one ID therefore never
lets a core see the flag before the buffer, whatever banks they fall in.

A read burst is returned in line runs, one run for each line request of the
burst, that is, the consecutive beats of the burst that fall in one 64-byte
line. The beats of a run are sent together, so R switches from one ID to
another only after the last beat of a run. The responses of one ID wait for
the lines of other IDs only where those share a resource: a write waiting to
be sent (see the rules below) holds back the sending of every later write,
and all IDs share the 32 write lines, the 64 read lines and the B and R
queues.

The following rules between the port and the banks avoid deadlock and are fixed.
Writes are sent to the banks one at a time in the order of their last W beats,
and a write is sent to a bank only when every earlier write sent to that bank
has been accepted there. A write to a line with an older I/O write in flight waits in the
port. An I/O write never waits for a way or a victim entry. A non-allocating I/O
write that commits makes every older victim entry of its line drain-only, so
that a later miss cannot refill the older data. When a woken request is retried
for lack of a way, the first I/O write waiting behind it on that line proceeds,
to avoid a deadlock between the per-ID commit order and the way allocation.

Errors and poison
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Response
   * - memory read error while reading a line for an I/O read
     - ``SLVERR`` on every R beat of that line, line not allocated
   * - uncorrectable data error, or poisoned data, in a 64-bit word
     - ``SLVERR`` on every R beat whose bytes fall in that word; other beats
       of the burst are ``OKAY``
   * - memory fill failure for a partial line write
     - the line is left unchanged, and B of the burst is ``SLVERR``; the
       burst's other lines are written
   * - anything else
     - ``OKAY``

``RDATA`` of an ``SLVERR`` beat is undefined. A partial write to a line with
poisoned words clears the poison of every word whose eight bytes it writes,
and leaves the poison of every other word in place, so a later read of such a
word still gets ``SLVERR``. A full-line write clears all poison of the line.

Reset
~~~~~

``AWREADY``, ``WREADY`` and ``ARREADY`` are low during reset and until the
initialisation walk has finished. A reset discards every burst in flight without
a response, so the DMA engines must be reset with the block. The first
transfer after initialisation may be presented in any cycle, including the first
cycle in which the ready signals rise.

Throughput
~~~~~~~~~~

Full-line bursts (``INCR``, 16-byte beats, line-aligned) move one 128-bit beat
a cycle in each direction at once, from one ID or from several. At that rate
the 32 write lines in flight cover 128 cycles from a line's first beat to its
commit, and the 64 read lines cover 256 cycles from a line's request to its
last R beat, which includes a read miss with its memory round trip.

.. list-table:: Throughput of the port with the banks accepting a write 4 to 8 cycles after its pop and answering in a fixed 20 cycles, 256 lines per case, measured by ``make test`` (``dv/tests/io_port``, case ``throughput``)
   :header-rows: 1

   * - Traffic
     - W beats a cycle
     - R beats a cycle
   * - writes alone, one ID
     - 1.000
     -
   * - reads alone, one ID
     -
     - 1.000
   * - writes and reads at once, one ID each
     - 1.000
     - 1.000
   * - writes and reads at once, four IDs each
     - 1.000
     - 1.000

.. list-table:: Read throughput of the port with the banks answering every read in a fixed 165 cycles, as a miss does, 256 lines per case, measured by ``make test`` (``dv/tests/io_port``, case ``read_miss_throughput``)
   :header-rows: 1

   * - Traffic
     - R beats a cycle
   * - reads alone, one ID
     - 1.000
   * - reads alone, four IDs
     - 1.000

At the top level, through the banks and with the reads hitting in the L2, the
same full-line bursts move 1.000 W beat and 1.000 R beat a cycle at once, from
one ID and from eight (``dv/tests/top``, case ``io_throughput``).

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - single-bit data error
     - corrected data used, the line rewritten corrected, counted, logged
   * - double-bit error on a read for an L1
     - poison set on the affected words, logged, interrupt
   * - double-bit error on a dirty victim
     - written to memory with ``WUSER`` poison, logged, interrupt
   * - poisoned data from an L1 or from memory
     - installed and passed on poisoned, never given fresh check bits
   * - memory read error (``RRESP`` SLVERR or DECERR)
     - grant with ``StatusBusError``, line not allocated, logged, interrupt
   * - memory write error (``BRESP`` not OKAY)
     - logged, interrupt
   * - Atomic whose word is poisoned, or has an uncorrectable error when the
       array is read
     - not performed, ``StatusPoisoned``, one report of kind 1 (ECC
       uncorrected) with the line and word; only an error found in the array
       read is also counted as uncorrectable. The array keeps a double-bit
       error until the word is written, so every read that finds it, an
       atomic's included, counts and reports it again.
   * - Atomic with a misaligned address or an ``amo_op`` above 9
     - not performed, ``StatusUnsupported``, logged as a protocol error with
       its line and port
   * - Atomic miss with a memory read error
     - not performed, ``StatusBusError``, line not allocated, logged
   * - undefined request opcode
     - dropped, its req credit returned, logged as a protocol error
   * - srsp message that no transaction waits for from its port (an idle
       or unknown id, a wrong opcode or beat, or a repeat)
     - dropped with its data, its credit returned, logged as a protocol error
       with the port
   * - all-zero way-mask write
     - refused, mask unchanged, logged, interrupt
   * - maintenance command while an operation is busy
     - refused, logged as kind 6, interrupt
   * - memory write error during a maintenance operation
     - logged, write-error bit set, the operation completes

Each port queues up to 15 protocol-error reports of its req channel toward
the error log. A report that arrives while 15 are waiting is lost, so the
protocol-error count can then read low. Reports queued behind the first carry
its line address. Each lookup pipe of a bank queues up to 15 reports of the
requests that it refuses, with the same loss beyond that, and every report
queued behind the first of a pipe repeats its line address and port. A
capture freed while such a queue drains can therefore show a refusal that was
captured before. Dropped srsp messages are counted in the bank that their
id names, up to 15 waiting reports per port and bank, with the same loss
beyond that, and each of their reports carries address zero.

An srsp message is taken only while its transaction waits for that message
from that port, which starts when the grant, ``RspWriteBackGo`` or snoop that
it answers has left the bank. A repeat of a message that the bank has taken
is dropped. Once the answer could have reached the L1, a message with the
same id from the same port cannot be told from the real one (see L1
obligations).

Registers
---------

.. include:: registers.rst
