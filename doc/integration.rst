Integration
===========

Alenquer-L2 is placed on a chip as one module, ``alq_top``. It runs on one
clock with one active-low reset and connects to eight L1 caches through
coherent ports, to memory through two AXI4 masters, to DMA engines through
an AXI4 I/O-coherent slave, and to a control processor through an APB4 port
and an interrupt. The interface specification is the reference for every
port, message and register.

Ports
-----

.. list-table:: Port groups of ``alq_top``
   :header-rows: 1
   :widths: 18 20 40 22

   * - Group
     - Signals
     - Protocol
     - Interface specification
   * - Clock and reset
     - ``clk_i``, ``rst_ni``
     - one clock, reset asserted asynchronously and active low
     - Clock and reset
   * - Interrupt
     - ``irq_o``
     - level, active high
     - Registers, Error log
   * - Coherent ports, eight
     - ``l1_l2_*``, ``l2_l1_*``
     - five channels (req, rsp, dat, snp, srsp), each a valid with a credit
       return and no ready; every field is packed over the ports
     - Coherent port
   * - Memory masters, two
     - ``m0_axi_*``, ``m1_axi_*``
     - AXI4 master, 256-bit data, 7-bit ID, poison per 64-bit word on
       ``WUSER`` and ``RUSER``
     - Memory masters
   * - I/O slave
     - ``s_io_axi_*``
     - AXI4 slave, 128-bit data, 6-bit ID, I/O class on ``AWUSER`` and
       ``ARUSER``
     - I/O slave
   * - Control
     - ``s_apb_*``
     - APB4 slave, 16-bit address, 32-bit data
     - Registers, Transfers

Port p of a coherent field of width W occupies bits ``[p*W +: W]``. An L1
must keep the L1 obligations of the interface specification. Because the
channels have no ready, an L1 must sink every rsp, dat and snp transfer for
which it has granted a credit, and the credits it grants (1 to 15 per
channel) set how many transfers the block may send ahead. Reports of
protocol errors from a port are queued up to 15 deep and further ones are
lost.

Master 0 carries the lines of banks 0 and 1, master 1 those of banks 2 and
3, so the two masters carry disjoint sets of lines and each must reach all
of memory. Every access is a line-aligned two-beat ``INCR`` burst. A master
keeps up to 96 reads and 96 writes open, takes read data back in any order
between IDs, and holds ``RREADY`` and ``BREADY`` high, so the interconnect
must accept that many transactions per master and must never depend on
backpressure from the block on R or B. The memory must store the four
``WUSER`` poison bits of every beat and return them on ``RUSER``. A memory
that cannot keep them loses the poison of a line written back with an
uncorrectable error.

The I/O slave treats every burst as coherent and cacheable and answers an
exclusive access ``OKAY``. ``WREADY`` rises only for a burst whose address
has been accepted, so a DMA engine must not hold ``AWVALID`` back until its
first W beat has been taken. ``AWUSER`` and ``ARUSER`` select the way mask
(``IO_MASK``) under which a miss of the burst allocates. The port's limits on
open bursts and lines are given in the interface specification, I/O slave,
Flow control and limits.

The control port decodes a 64 KiB space and ignores ``pprot``. An access to
an unmapped or misaligned offset completes with ``pslverr`` and has no
effect. The register offsets and fields are in the C header
``sw/alq_regs.h``.

Parameters
----------

.. list-table:: Parameters of ``alq_top``
   :header-rows: 1
   :widths: 16 10 34 40

   * - Parameter
     - Default
     - Meaning
     - Other values used in the tests
   * - ``Ports``
     - 8
     - coherent ports
     - 2 and 4 in the bank tests and proofs
   * - ``Sets``
     - 512
     - sets per bank
     - 4, 8, 16 and 32 in the bank tests and proofs
   * - ``Ways``
     - 16
     - ways per set
     - 2 and 8 in the bank tests and proofs
   * - ``Trackers``
     - 48
     - transaction trackers per bank
     - 4, 8 and 16 in the bank tests and proofs
   * - ``Victims``
     - 16
     - victim entries per bank
     - 2, 4 and 8 in the bank tests and proofs

Only the defaults are supported on a chip. ``alq_top`` is linted,
elaborated and tested at the defaults alone (``make lint``, ``make elab``
and ``make test``). The reduced values size the bank for its own testbench
and for the proofs (verification chapter, Bank testbench, Sizes). Message
fields keep their full widths in every build, so no value may exceed its
default. The bank count (4), the I/O classes (4) and
the lookup pipes per bank (2) are constants of ``alq_pkg``. ``PARAM0`` and
``PARAM1`` report the values the block was built with.

Clock and reset
---------------

Everything runs on ``clk_i`` at 480 MHz. There is no other clock, so the
block has no clock-domain crossing of its own. ``rst_ni`` may be asserted at
any time without regard to the clock. Its release passes through a two-flop
synchronizer inside ``alq_top``, so it may also be released asynchronously.
The specification sets no minimum reset length. The top-level tests hold the
reset for 3 to 12 cycles, the shortest asserted between two clock edges
(``reset_in_traffic`` of the bring-up tests).

A reset discards every transaction in flight and the whole cache contents,
dirty lines included. The L1s, the DMA engines and the memory behind the
masters must be reset with the block, because none of their open
transactions will be answered. Where memory must keep its data across a
reset of the block, software flushes the cache first by writing 0x23 to
``MAINT_CMD`` and waiting for the maintenance-done bit (Registers,
Maintenance).

After the release each lookup pipe clears its 256 state rows, one a cycle.
A bank reports completion a cycle after both of its pipes, and the top a
cycle after all four banks. ``STATUS`` bit 0 is set once every bank has
finished, which ``make test`` reads 262 cycles after ``rst_ni`` rises, polling
every other cycle (``registers_reset_values``). The ports open as the table
below gives.

.. list-table:: Start of each port after reset
   :header-rows: 1
   :widths: 20 80

   * - Port
     - First transfer
   * - Control
     - A transfer may start in any cycle after ``rst_ni`` rises and
       completes during initialisation. One started before the block's reset
       ends is held with wait states, so the APB bridge must honour
       ``pready`` from the start (Registers, Transfers).
   * - Coherent ports
     - After initialisation the block returns 16 req credits and 8 srsp
       credits to each L1, one a cycle. An L1 may send its first request with
       its first req credit. It must return its own initial rsp, dat and snp
       credits only after that credit has arrived, because credits returned
       while the block is in reset are lost.
   * - I/O slave
     - ``AWREADY``, ``WREADY`` and ``ARREADY`` stay low until initialisation
       has finished. A burst may be presented in any cycle and is taken once
       they rise.
   * - Memory masters
     - ``RREADY`` and ``BREADY`` rise in the same cycle as ``pready``. No
       request is issued before a miss needs memory.

Software then brings the block up in this order.

#. Read ``ID``, ``VERSION``, ``PARAM0`` and ``PARAM1`` to identify the
   build.
#. Write the way masks (``PORT_MASK``, ``IO_MASK``) before traffic starts,
   because a mask applies only to allocations decided after its write.
#. Write ``IRQ_ENABLE``. At reset it enables every error kind except ECC
   corrected, and not the maintenance-done interrupt.
#. Set ``PF_DISTANCE`` and ``PF_THRESHOLD`` and enable the prefetcher in
   ``PF_CTRL`` where it is wanted, since it is off at reset.
#. Poll ``STATUS`` bit 0, or let the L1s and DMA engines wait for their
   credits and ready signals.

A maintenance command written during reset or initialisation is held and
starts when the banks are ready.

Synthesis file list
-------------------

``rtl/alq_syn.f`` lists the synthesis sources, one path a line relative to
the repository root, in compile order: the package ``alq_pkg`` first, then the
common units, the bank and the top, with ``alq_top`` last. It differs from the
simulation list ``rtl/alq.f`` in two ways. The RAM wrappers ``alq_sram_sp``
and ``alq_rf_1r1w`` come from ``rtl/common/syn/``, whose views tile the ASAP7
macros, in place of the behavioural models. The checker modules under
``check/``, which simulation binds into the units, are left out.

``syn/config.mk`` holds the OpenROAD flow settings used by ``make synth``
and ``make pnr``: the slang front end, the macro LEF and Liberty files of the
platform as additional files, the slow (WC) and fast (BC) corners, and empty
GDS allowed for the fake macros. The whole top has never been synthesized or
placed. ``make synth`` runs the units one by one, because they add up to
about 2.48 million cells by instance count (architecture chapter, Synthesis,
Unit figures).
``make elab`` reads the whole top from ``rtl/alq_syn.f`` into Yosys and
checks it for latches, logic loops and undriven or multiply driven nets.

Memory macros
-------------

Every array above 4,096 bits sits behind one of the two RAM wrappers, and
their synthesis views map it onto the ASAP7 ``fakeram7`` single-port SRAMs
and ``fakeregfile`` one-read one-write register files. The shapes and the
tiling of each array are given in the architecture chapter, Arrays and
macros. The block at its defaults uses the macros below, as counted by
``make elab`` in its step for ``alq_top``.

.. list-table:: Macros of the block
   :header-rows: 1
   :widths: 26 52 22

   * - Macro
     - Arrays
     - Count
   * - ``fakeram7_256x256``
     - tag arrays
     - 16
   * - ``fakeram7_2048x39``
     - data sub-banks
     - 256
   * - ``fakeregfile_128x64``
     - state arrays, tracker slots, read error lines of the memory masters,
       I/O port
     - 91
   * - ``fakeregfile_32x46``
     - victim lines
     - 24
   * - ``fakeregfile_64x64``
     - atomic operands, I/O port
     - 29
   * - Total
     -
     - 416

The architecture chapter's table leaves out the I/O port, whose register
files take five macros of each of the two shapes so marked, and so totals
406. Per unit, ``make synth`` counted 101 macros in a bank
(``alq_bank:alq_bank:``), one in a memory interface
(``alq_mem_if:alq_mem_if:``) and 10 in the I/O port
(``alq_io_port:alq_io_port:``), and none in any other unit, which for four
banks and two memory interfaces also gives 416.

The fake macros have no GDS. Simulation of a netlist uses the macro models in
``dv/tests/common/asap7_macro_models.sv``. A chip that uses production
memories replaces the two wrappers' synthesis views, which keep the same
cycle timing: the request is registered at the inputs and the data at the
outputs, so a read driven in cycle t is held on the output from t+3
(architecture chapter, Units).

Timing constraints
------------------

``syn/constraints.sdc`` defines the clock ``clk`` on ``clk_i`` with a period
of 2,083 ps and 20 ps of uncertainty, and sets every port's delays from the
table of budgets in ``syn/budgets.tcl``. The budget scheme is described in
the architecture chapter, Synthesis, Budgets between units. Each signal
between two units has one row, keyed by its port name without the ``_i`` or
``_o`` suffix, which gives the sending unit's share of the cycle. The wire
between units takes 150 ps and the receiving unit the rest. No port may
change, or is expected to change, earlier than 25 ps after the clock edge,
which is the minimum delay in both directions. Inputs are driven by a
``BUFx2_ASAP7_75t_R`` cell and outputs carry 2 fF. Port delays are taken from
the clock pin of the unit's first flop, so that the clock insertion delay of
a unit is not charged to its ports.

The ports of ``alq_top`` are wired to ports of its units, which were timed
with the delays below. A chip that meets these at the block's pins meets the
paths that the unit runs checked.

.. list-table:: Budgets at the block's ports
   :header-rows: 1
   :widths: 34 22 16 28

   * - Ports of ``alq_top``
     - Unit ports in the budget table
     - Class
     - Delay in the unit runs (ps)
   * - every input except ``rst_ni`` and ``clk_i``
     - ``l1_*``, ``m_axi_*``, ``s_axi_*``, ``s_apb_*``
     - block input
     - input 450
   * - ``l2_l1_*``
     - ``egr_l1_*``, ``ing_l1_*``
     - registered
     - output 1,583
   * - ``m0_axi_*`` and ``m1_axi_*`` outputs
     - ``m_axi_*``
     - registered
     - output 1,583
   * - ``s_io_axi_awready``, ``wready``, ``arready``
     - ``s_axi_*ready``
     - decoded
     - output 1,283
   * - other ``s_io_axi_*`` outputs
     - ``s_axi_*``
     - registered
     - output 1,583
   * - ``s_apb_pslverr``
     - ``s_apb_pslverr``
     - state
     - output 1,183
   * - ``s_apb_prdata``, ``s_apb_pready``, ``irq_o``
     - ``s_apb_*``, ``irq``
     - registered
     - output 1,583

An input delay of 450 ps stands for a flop outside the block with 300 ps to
its output, plus the wire. An output delay leaves the chip the cycle less
the block's share, so an output of the registered class is stable 500 ps
after the edge.

The patterns of ``syn/budgets.tcl`` name the units' ports, not those of
``alq_top``. Applied to ``alq_top`` as it stands, the SDC would give the
ports of the memory masters and of the I/O slave and the ``l2_l1_*``
outputs a quarter of the cycle instead, because no row matches their names,
so a chip SDC must set the delays of the table above itself. The unit runs
do not cover clock skew between units, so the chip's clock tree must be
timed over the whole block. Every unit meets 480 MHz after synthesis
(``make synth``), and ``make pnr`` has not passed for every build (README,
Known issues).

Interrupt and errors
--------------------

``irq_o`` is a level, high while any bit of ``IRQ_STATUS`` is set whose bit
in ``IRQ_ENABLE`` is set, one cycle after the status register. It leaves a
flop, so it can go straight to an interrupt controller on the same clock.
Status bits 0 to 6 are the seven error kinds and bit 8 is the completion of
a maintenance operation (Registers, Error log). Each status bit stays set
until software writes one to it.

.. list-table:: Interrupt sources
   :header-rows: 1
   :widths: 10 60 30

   * - Bit
     - Source
     - Enabled at reset
   * - 0
     - a corrected single-bit data error
     - no
   * - 1
     - an uncorrectable data error
     - yes
   * - 2
     - a memory read answered ``SLVERR`` or ``DECERR``
     - yes
   * - 3
     - a memory write answered with an error
     - yes
   * - 4
     - a protocol error on a coherent port
     - yes
   * - 5
     - a refused all-zero way-mask write
     - yes
   * - 6
     - a maintenance command refused while one is busy
     - yes
   * - 8
     - a maintenance operation complete
     - no

The first error after the capture has been freed is held in ``ERR_INFO``,
``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` until software writes one to bit 0 of
``ERR_INFO``, while the error counters go on counting. A handler therefore
reads the capture, frees it, clears the status bits it has handled and reads
the counts for anything it missed.

Errors are also carried in band, so a chip needs no side channel for them.

.. list-table:: Errors at the ports
   :header-rows: 1
   :widths: 24 76

   * - Port
     - Error seen there
   * - Coherent ports
     - a grant with ``StatusBusError`` for a failed memory read (the L1 must
       not install the line), poison bits per 64-bit word on dat, and
       ``StatusPoisoned``, ``StatusUnsupported`` or ``StatusBusError`` on an
       atomic's result
   * - Memory masters
     - ``WUSER`` poison on a line written back with an uncorrectable error,
       and ``RRESP``, ``BRESP`` and ``RUSER`` taken in as errors and poison
   * - I/O slave
     - ``SLVERR`` on every R beat whose bytes fall in a poisoned word or in a
       line whose memory read failed, and on B of a burst whose partial line
       could not be filled
   * - Control
     - ``pslverr`` for an unmapped or misaligned offset

The interface specification's Errors section gives the outcome of each
event.

Checks
------

The register test of ``make test`` (``dv/tests/top``, group ``registers``)
reads and writes every register of ``sw/alq_regs.h`` through the control port
of ``alq_top``, with expected values from the register chapter and the
header, never from the design.

.. list-table:: Register test on ``alq_top``
   :header-rows: 1
   :widths: 34 48 18

   * - Case
     - Checks
     - Result
   * - ``registers_reset_values``
     - reset value of all 114 registers, read during initialisation, the
       reset values of the header against the chapter, the parameter fields
       against the block's sizes, and ``STATUS`` bit 0 after initialisation
     - passed
   * - ``registers_read_only``
     - writes to the read-only registers and to the read-only fields of
       ``ERR_INFO`` complete without ``pslverr`` and change nothing
     - passed
   * - ``registers_read_write``
     - every writable field of the 24 read-write registers holds what was
       written, one byte lane at a time, reserved bits read zero, all-zero
       way masks are refused
     - passed
   * - ``registers_write_one_to_clear``
     - ``IRQ_STATUS`` and the valid bit of ``ERR_INFO`` against writes of one,
       of zero and without their lane's strobe, the capture of a way-mask
       refusal and of a memory read error above 4 GiB, a command refused
       during a flush, ``MAINT_STATUS``, and ``irq_o`` against the enables
     - passed
   * - ``registers_write_clears_counters``
     - each of the 80 counters reads zero after one write of any data and
       strobes, after a miss from every port in every bank
     - passed
   * - ``registers_address_errors``
     - ``pslverr`` and no effect for every unmapped offset below 0x0800, six
       above it and three misaligned offsets of each register, and ``pprot``
       ignored
     - passed
   * - ``registers_inject_trigger``
     - the trigger bit of ``INJECT`` reads zero and the fields written with it
       read back
     - passed
   * - ``registers_first_cycle_after_block_reset``
     - reads of ``ID`` and ``VERSION`` timed from ``rst_ni`` over eleven
       resets, three of them under port and control traffic: no wait states
       from cycle 3, two and one wait states from cycles 1 and 2, the reset
       values, and ``pready`` against the Transfers section
     - passed
   * - ``registers_first_cycle_after_reset``
     - a read whose setup phase falls in the first cycle after each of three
       resets completes without wait states, as the register chapter stated
       before it gave the timing at the pins
     - expected failure, two wait states each time
   * - ``registers_flush_after_reset``
     - a flush written to ``MAINT_CMD`` completes without ``pslverr``,
       ``MAINT_STATUS`` reads busy until bit 8 of ``IRQ_STATUS`` is set,
       between 4,096 cycles (every way of every bank at eight line operations
       a cycle) and 20,000 cycles after the command, and then reads zero
     - passed
   * - ``registers_misaligned_write_after_reset``
     - a write of 0x5 to the offset of ``PORT_MASK(1)`` plus one completes
       with ``pslverr``, and every register but ``STATUS`` then reads its
       reset value
     - passed
   * - ``registers_unmapped_write_after_reset``
     - a write of 0x5 to the unmapped offset 0x0FF0 completes with
       ``pslverr``, and every register but ``STATUS`` then reads its reset
       value
     - passed
   * - ``registers_read_after_reset``
     - a read of ``IRQ_ENABLE`` returns its reset value without ``pslverr``
     - passed

The last four cases release ``rst_ni`` in a low phase of ``clk_i`` and set up
their transfer in cycle 1, 2 or 3 after it, one run per cycle (``/setup=1`` to
``/setup=3``). Each run checks at the pins that the transfer was set up in the
planned cycle and took the wait states of the register chapter, section
Transfers.

The SDC at the block's pins, a synthesis or layout of the whole block, and
any build at other than the default parameters have not been run.
