.. ============================================================================
.. interface.rst : Moab-ME ports, registers and behaviour
.. ============================================================================

===============================
Moab-ME Interface Specification
===============================

1 Overview
==========

Moab-ME is a luma motion-estimation engine for VP9 encoding that serves 32
sessions. Software places jobs in a session's descriptor ring in memory. One
job searches one source frame against one reference frame. The engine cuts
the frame into 64×64 superblocks (SB), searches each SB over up to ±64 × ±32
full pel with a hierarchical integer search and an eighth-pel refinement, and
writes one record per SB with a motion vector and a SAD for each of the 85
square partitions, and for the 84 rectangular partitions that halve a square
of 16×16 or more when the job asks for them. It then writes one completion
record for the job. A job can also write the 4×4-averaged plane of its source frame, which later jobs read
as the coarse-search reference.

The block has one clock, one reset, an APB4 slave for its registers, one AXI4
master with 256-bit data for every memory access, and one level interrupt per
session. Sessions share the engine in quanta of up to 8 SBs. A session's load,
faults, commands and reset never change another session's records.

This document gives everything seen at the ports. The reference model and the
top-level tests are written from it.

1.1 Conventions
---------------

The following conventions hold throughout.

* Numbers prefixed ``0x`` are hexadecimal. Addresses are byte addresses.
  Multi-byte fields in memory are little-endian.
* ``[m:n]`` is a bit range, both ends included.
* ``bps`` is the number of bytes per sample of a job: 1 for 8-bit jobs and 2
  for 10-bit jobs.
* ``>>`` applied to a signed value is an arithmetic shift, so it rounds
  toward minus infinity. ``floor``, ``ceil`` and ``clamp(v, lo, hi)`` have
  their usual meaning, and ``a mod b`` is never negative.
* Free-running counters are 16 bits wide, wrap at 2^16 and are compared
  modulo 2^16.
* An SB search is one SB of one job passed through the engine in a quantum,
  whether the job searches or only writes its averaged plane.
* Cycle counts are in periods of ``clk_i``.

2 Ports
=======

The following table lists the ports of ``mme_top``. Every port is
synchronous to ``clk_i`` except ``rst_ni``.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 533 MHz (1.876 ns)
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low. Asserted asynchronously, released through a
       synchronizer. It is also the reset of the AXI interface.
   * - ``apb_psel_i``
     - in
     - 1
     - APB4 select
   * - ``apb_penable_i``
     - in
     - 1
     - APB4 enable
   * - ``apb_pwrite_i``
     - in
     - 1
     - APB4 direction, 1 for a write
   * - ``apb_paddr_i``
     - in
     - 16
     - Byte address. Bits [1:0] are ignored.
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data
   * - ``apb_pstrb_i``
     - in
     - 4
     - Write strobes. A write with ``apb_pstrb_i`` other than 0xF is refused.
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data
   * - ``apb_pready_o``
     - out
     - 1
     - Ready. Low during reset.
   * - ``apb_pslverr_o``
     - out
     - 1
     - Error response
   * - ``m_axi_awid_o``
     - out
     - 8
     - Write ID (section 7.2)
   * - ``m_axi_awaddr_o``
     - out
     - 40
     - Write address, 32-byte aligned
   * - ``m_axi_awlen_o``
     - out
     - 8
     - Beats minus one, 0 to 15
   * - ``m_axi_awsize_o``
     - out
     - 3
     - Always 5 (32 bytes)
   * - ``m_axi_awburst_o``
     - out
     - 2
     - Always 1 (INCR)
   * - ``m_axi_awlock_o``
     - out
     - 1
     - Always 0
   * - ``m_axi_awcache_o``
     - out
     - 4
     - Always 0x3
   * - ``m_axi_awprot_o``
     - out
     - 3
     - Always 0
   * - ``m_axi_awqos_o``
     - out
     - 4
     - Always 0
   * - ``m_axi_awvalid_o``
     - out
     - 1
     - Write address valid
   * - ``m_axi_awready_i``
     - in
     - 1
     - Write address ready
   * - ``m_axi_wdata_o``
     - out
     - 256
     - Write data
   * - ``m_axi_wstrb_o``
     - out
     - 32
     - Write strobes
   * - ``m_axi_wlast_o``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_wvalid_o``
     - out
     - 1
     - Write data valid
   * - ``m_axi_wready_i``
     - in
     - 1
     - Write data ready
   * - ``m_axi_bid_i``
     - in
     - 8
     - Response ID
   * - ``m_axi_bresp_i``
     - in
     - 2
     - Write response
   * - ``m_axi_bvalid_i``
     - in
     - 1
     - Write response valid
   * - ``m_axi_bready_o``
     - out
     - 1
     - Write response ready, high outside reset
   * - ``m_axi_arid_o``
     - out
     - 8
     - Read ID (section 7.2)
   * - ``m_axi_araddr_o``
     - out
     - 40
     - Read address, 32-byte aligned
   * - ``m_axi_arlen_o``
     - out
     - 8
     - Beats minus one, 0 to 15
   * - ``m_axi_arsize_o``
     - out
     - 3
     - Always 5 (32 bytes)
   * - ``m_axi_arburst_o``
     - out
     - 2
     - Always 1 (INCR)
   * - ``m_axi_arlock_o``
     - out
     - 1
     - Always 0
   * - ``m_axi_arcache_o``
     - out
     - 4
     - Always 0x3
   * - ``m_axi_arprot_o``
     - out
     - 3
     - Always 0
   * - ``m_axi_arqos_o``
     - out
     - 4
     - Always 0
   * - ``m_axi_arvalid_o``
     - out
     - 1
     - Read address valid
   * - ``m_axi_arready_i``
     - in
     - 1
     - Read address ready
   * - ``m_axi_rid_i``
     - in
     - 8
     - Read data ID
   * - ``m_axi_rdata_i``
     - in
     - 256
     - Read data
   * - ``m_axi_rresp_i``
     - in
     - 2
     - Read response
   * - ``m_axi_rlast_i``
     - in
     - 1
     - Last beat of a burst
   * - ``m_axi_rvalid_i``
     - in
     - 1
     - Read data valid
   * - ``m_axi_rready_o``
     - out
     - 1
     - Read data ready, high outside reset
   * - ``irq_o``
     - out
     - 32
     - Level interrupt, bit s for session s

3 Registers
===========

3.1 APB access
--------------

The register file is an APB4 slave with 32-bit data. Every access completes
with at most 4 wait states, so ``apb_pready_o`` is low for no more than 4
cycles of an access phase once the block is out of reset. Reads have no side
effects. Bits of a register that no field occupies read as 0 and are ignored
on write.

The access types used in the register tables are given below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RO
     - Read only. A write is refused.
   * - RW
     - Read and write at any time.
   * - RW-idle
     - Read at any time. A write is accepted only while the session's STATE
       is IDLE and is refused otherwise.
   * - WO
     - Write only. A read returns 0 without error.
   * - RW1C
     - Read, and write 1 to clear a bit. Writing 0 leaves a bit unchanged.

A refused access completes with ``apb_pslverr_o`` high and changes nothing.
The following table lists every case in which ``apb_pslverr_o`` is asserted.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Access
     - Result
   * - Read or write of an address that no register occupies
     - PSLVERR, read data 0
   * - Write with ``apb_pstrb_i`` other than 0xF
     - PSLVERR, write ignored
   * - Write to an RO register
     - PSLVERR, write ignored
   * - Write to an RW-idle register while the session's STATE is not IDLE
     - PSLVERR, write ignored
   * - DOORBELL write that fails the ring check (section 4.1) or arrives
       while STATE is RESETTING
     - PSLVERR, write ignored
   * - CMD write with more than one of bits [2:0] set
     - PSLVERR, write ignored

3.2 Address map
---------------

The 64 KiB APB space holds one global block and 32 session blocks, as the
following table shows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Address
     - Content
   * - 0x0000 to 0x001F
     - Global registers
   * - 0x1000 + 0x100 × s
     - Session s register block (s = 0 to 31), 0x1000 to 0x2FFF in all
   * - Any other address
     - No register

3.3 Global registers
--------------------

The global registers are listed below. Reset values are those read after a
global reset.

.. list-table::
   :header-rows: 1
   :widths: 8 14 8 12 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ID
     - RO
     - 0x4D4D4531
     - [31:0] block identifier
   * - 0x04
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major release, [15:0] minor release (release 1.0). Minor
       release 1 and later support the RECT flag of section 5.2.
   * - 0x08
     - CTRL
     - RW
     - 0x00000000
     - [0] ENABLE. The scheduler grants quanta only while ENABLE is 1.
       [1] QUIESCE. While QUIESCE is 1 no descriptor fetch and no quantum
       is started.
   * - 0x0C
     - STATUS
     - RO
     - 0x00000001
     - [0] IDLE. No AXI transaction is outstanding, no SB or job token is in
       the pipeline and no descriptor fetch is in flight.
   * - 0x10
     - OUT_MIN
     - RW
     - 0x00000020
     - [6:0] minimum outstanding read bursts per session (section 7.6)
   * - 0x14
     - IRQ_STATUS
     - RO
     - 0x00000000
     - [31:0] bit s reads ``irq_o[s]``
   * - 0x18
     - PERF_SB
     - RO
     - 0x00000000
     - [31:0] SB records whose bursts have all received their write
       responses, OKAY or not, since reset, wrapping at 2^32
   * - 0x1C
     - PERF_CYCLES
     - RO
     - 0x00000000
     - [31:0] cycles with ENABLE set since reset, wrapping at 2^32

3.4 Session registers
---------------------

Each session has the register block below, at the offset given from the base
of its block. A session's registers never affect another session.

.. list-table::
   :header-rows: 1
   :widths: 11 14 9 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - SCHED
     - RW
     - 0x00000100
     - [0] CLASS, 0 video-on-demand (VoD), 1 live.
       [7:4] PRIORITY of a live session, larger is served first.
       [15:8] WEIGHT of a VoD session in SB searches per visit, 0 acts as 1.
   * - 0x04
     - LIVE_CAP
     - RW
     - 0x00000840
     - [7:0] CAP, the live share in 1/256 of all SB searches.
       [11:8] DEPTH, the cap bucket depth in SBs. 0 acts as 1 and values
       above 8 act as 8.
   * - 0x08
     - BW_RATE
     - RW
     - 0x00000000
     - [15:0] RATE in beats per cycle, unsigned 4.12 fixed point. 0 leaves the
       session unregulated.
   * - 0x0C
     - BW_DEPTH
     - RW
     - 0x000FFFFF
     - [19:0] bandwidth bucket depth in beats
   * - 0x10
     - OUT_LIMIT
     - RW
     - 0x00000040
     - [6:0] outstanding read bursts of the session (section 7.6)
   * - 0x20
     - DESC_BASE_LO
     - RW-idle
     - 0x00000000
     - [31:6] descriptor ring base, address bits [31:6]
   * - 0x24
     - DESC_BASE_HI
     - RW-idle
     - 0x00000000
     - [7:0] descriptor ring base, address bits [39:32]
   * - 0x28
     - CPL_BASE_LO
     - RW-idle
     - 0x00000000
     - [31:5] completion ring base, address bits [31:5]
   * - 0x2C
     - CPL_BASE_HI
     - RW-idle
     - 0x00000000
     - [7:0] completion ring base, address bits [39:32]
   * - 0x30
     - RING_LOG2
     - RW-idle
     - 0x00000001
     - [3:0] N. Both rings have 2^N entries. N is taken as 1 when it lies
       outside 1 to 10. The register reads back the value written.
   * - 0x34
     - DOORBELL
     - RW
     - 0x00000000
     - [15:0] TAIL, free-running count of descriptors written by software
   * - 0x38
     - HEAD
     - RO
     - 0x00000000
     - [15:0] free-running count of descriptors admitted
   * - 0x3C
     - CPL_COUNT
     - RO
     - 0x00000000
     - [15:0] free-running count of completion records written
   * - 0x40 + 0x10 × n
     - WINn_BASE_LO
     - RW-idle
     - 0x00000000
     - [31:6] first 64-byte block of window n, address bits [31:6]
       (n = 0 to 3)
   * - 0x44 + 0x10 × n
     - WINn_BASE_HI
     - RW-idle
     - 0x00000000
     - [7:0] address bits [39:32]. [8] READ_EN. [9] WRITE_EN.
   * - 0x48 + 0x10 × n
     - WINn_LIMIT_LO
     - RW-idle
     - 0x00000000
     - [31:6] last 64-byte block of window n (included), address bits [31:6]
   * - 0x4C + 0x10 × n
     - WINn_LIMIT_HI
     - RW-idle
     - 0x00000000
     - [7:0] address bits [39:32]
   * - 0x80 + 4 × m
     - COSTm
     - RW
     - 0x00000000
     - Cost table entries 4m to 4m + 3 (m = 0 to 3). Entry i is held in
       COST(i / 4), bits [8 × (i mod 4) + 7 : 8 × (i mod 4)].
   * - 0xC0
     - CMD
     - WO
     - 0x00000000
     - [0] ABORT. [1] RESET. [2] RESUME. At most one bit may be set. A write
       with none set has no effect.
   * - 0xC4
     - STATUS
     - RO
     - 0x00000000
     - [1:0] STATE, 0 IDLE, 1 RUNNING, 2 HALTED, 3 RESETTING.
       [11:8] ERROR, the code of the event that last halted the session, 0
       if none. Events that arrive while the session is HALTED leave it
       unchanged.
   * - 0xC8
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - [0] COMPLETION. [1] ERROR.
   * - 0xCC
     - IRQ_PENDING
     - RW1C
     - 0x00000000
     - [0] COMPLETION, set whenever CPL_COUNT advances.
       [1] ERROR, set whenever the session enters HALTED.

Offsets of a session block that the table does not list hold no register.

3.5 When register writes take effect
------------------------------------

SCHED, LIVE_CAP, BW_RATE and BW_DEPTH take effect for every grant offered
16 cycles or more after the write completes. A grant offered sooner may have
been sized from the values before the write, and the visit it starts and its
charges then follow those values too. The cap and bandwidth buckets may go
on refilling and be capped with the values before the write until 2 cycles
after the next grant of any session. OUT_LIMIT and OUT_MIN take effect no
later than the next grant of any session. The cost table is copied into a job
when the job is admitted, so a write to COSTm affects only jobs admitted after
the write has completed. Each COSTm write is atomic, and a job admitted
between two COSTm writes sees the first and not the second. CTRL takes effect
at once, but a quantum that has been granted runs to its end.

The RW-idle registers describe the rings and the memory windows. They can
change only in IDLE, so a job never runs under two sets of windows.

3.6 Interrupts
--------------

Each session drives one level interrupt, as given below.

.. code-block:: text

   irq_o[s] = (IRQ_PENDING[0] & IRQ_ENABLE[0]) | (IRQ_PENDING[1] & IRQ_ENABLE[1])

``irq_o[s]`` follows a change of IRQ_PENDING or IRQ_ENABLE within 2 cycles.
When a write that clears a pending bit meets an event that sets it in the
same cycle, the bit is set.

4 Sessions
==========

4.1 Rings and doorbell
----------------------

Each session has a descriptor ring and a completion ring in memory, both with
E = 2^N entries (RING_LOG2). The descriptor with free-running index i is read
from ``DESC_BASE + 64 × (i mod E)`` and its completion is written to
``CPL_BASE + 32 × (i mod E)``. Software writes descriptors into the ring and
then writes the new TAIL to DOORBELL. Three counters describe the ring.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Counter
     - Meaning
   * - TAIL
     - Descriptors written by software (DOORBELL)
   * - HEAD
     - Descriptors admitted. A descriptor is admitted when its fetch has
       completed without fault. Its cost table is copied then.
   * - CPL_COUNT
     - Completions written. It advances, and IRQ_PENDING.COMPLETION is set,
       within 4 cycles of the write response of a completion record.

The counters always satisfy ``(HEAD − CPL_COUNT) mod 2^16 ≤
(TAIL − CPL_COUNT) mod 2^16 ≤ E``. A DOORBELL write with value T is accepted
only when the following ring check holds, using the values of HEAD and
CPL_COUNT in the cycle of the write, and when STATE is not RESETTING.

.. code-block:: text

   (HEAD − CPL_COUNT) mod 2^16  ≤  (T − CPL_COUNT) mod 2^16  ≤  E

A write of the current TAIL is accepted and has no effect. The check keeps
TAIL from moving behind HEAD and keeps a completion slot from being written
before software has rung the descriptor that reuses it. A descriptor must be
in memory before the DOORBELL write that covers it, and must not change while
its index lies between HEAD and TAIL.

Descriptors are admitted in index order. The engine may fetch and admit a
descriptor while earlier jobs of the session are still in flight. How far it
fetches ahead is not specified, and HEAD shows it.

4.2 Session states
------------------

STATE in the session's STATUS register takes one of four values. The
transitions are listed below. An event that the table does not list for a
state leaves the state unchanged.

.. list-table::
   :header-rows: 1
   :widths: 13 45 13 29

   * - From
     - Event
     - To
     - Effect
   * - IDLE
     - TAIL ≠ HEAD after a DOORBELL write
     - RUNNING
     - Fetching starts at HEAD.
   * - RUNNING
     - HEAD = TAIL, CPL_COUNT = HEAD, no descriptor fetch in flight, no
       fault of the session waiting to be taken and no ABORT waiting
       (section 10.1, R8)
     - IDLE
     -
   * - RUNNING
     - Fault, invalid descriptor or ABORT (section 9)
     - HALTED
     - ERROR takes the code, IRQ_PENDING.ERROR is set.
   * - HALTED
     - RESUME
     - RUNNING
     - Fetching continues at HEAD. The state then moves to IDLE by the
       RUNNING rule when nothing is left.
   * - IDLE, RUNNING, HALTED
     - RESET
     - RESETTING
     - Every admitted job is killed (section 9.4).
   * - RESETTING
     - No token and no AXI transaction of the session remains
     - IDLE
     - HEAD, TAIL, CPL_COUNT, ERROR and IRQ_PENDING become 0.

Nothing is fetched while the session is HALTED or RESETTING. A DOORBELL
write in HALTED is accepted under the ring check, and the descriptors it
covers are fetched after RESUME. The jobs admitted before a descriptor fetch
fault are still granted in HALTED (section 8.1).

A fault of the session's last job can be taken after its completion has
been counted, for example a completion write fault (section 7.5). The session
then stays RUNNING until the fault is taken, with CPL_COUNT = HEAD,
IRQ_PENDING.COMPLETION set for the last completion and IRQ_PENDING.ERROR not
yet set. When the fault is taken, STATE becomes HALTED, ERROR takes the
fault's code and IRQ_PENDING.ERROR is set. A fault that changes nothing
(section 9.2) only delays the change to IDLE. ERROR keeps its value through RESUME and is
cleared only by a session or global reset.

4.3 Commands
------------

A write to CMD gives one command. Commands take effect in the order of their
APB writes. The following table gives the effect of each command in each
state.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - Command
     - IDLE
     - RUNNING
     - HALTED
     - RESETTING
   * - ABORT
     - Ignored
     - Halts the session (section 9.3)
     - Ignored
     - Ignored
   * - RESET
     - Session reset
     - Session reset
     - Session reset
     - Ignored
   * - RESUME
     - Ignored
     - Ignored
     - Resumes fetching
     - Ignored

A command takes effect no later than the cycle after its write completes,
unless it waits. An ABORT given in RUNNING or a RESUME given in HALTED waits
while the AXI port still holds a fault of its session raised before the
command's write (R8, R18). A later ABORT or RESUME of the same session waits
behind it, so the commands take effect in the order of their writes. A RESET
never waits, and the commands that wait when it is given have no effect. A
descriptor fetch that a command discards can still issue its read up to 6
cycles after the write completes.

A RESET given in IDLE passes through RESETTING and returns to IDLE as soon as
nothing of the session is outstanding, which is at once unless reads of
killed jobs are still in flight. Software polls STATE after RESET in every
state.

5 Memory formats
================

5.1 Samples and planes
----------------------

A plane is a W × H array of luma samples. Row y starts at
``ADDR + y × STRIDE``, and sample x of the row is at byte offset ``x × bps``.
An 8-bit sample is one byte. A 10-bit sample is a little-endian 16-bit word
with the value in bits [9:0]. Bits [15:10] are ignored on read and written as
0.

The averaged plane of a W × H frame has AW × AH samples in the sample format
of the job, where ``AW = ceil(W / 4)`` and ``AH = ceil(H / 4)``. Both the
averaged source plane written by a job and the averaged reference plane read
by a job use AVG_STRIDE.

5.2 Descriptor
--------------

A descriptor is 64 bytes, read as sixteen 32-bit words. Its fields are listed
below. Addresses are 40 bits wide and are split between a low word and a
byte of word 5 or word 11.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Word
     - Fields
   * - 0
     - [0] SEARCH_EN. [1] AVG_WRITEBACK. [2] QUARTER_STOP. [4:3] FAMILY
       (0 regular, 1 sharp, 2 smooth, 3 bilinear). [5] BD10, 1 for 10-bit
       samples. [6] RECT. [23:7] reserved, 0. [31:24] MAGIC, 0x4D.
   * - 1
     - [15:0] WIDTH. [31:16] HEIGHT. Both in luma samples.
   * - 2
     - [7:0] RANGE_X. [15:8] RANGE_Y. Both in full pel. [31:16] LAMBDA.
   * - 3
     - [15:0] SRC_STRIDE. [31:16] REF_STRIDE. Both in bytes.
   * - 4
     - [15:0] AVG_STRIDE in bytes. [31:16] reserved, 0.
   * - 5
     - [7:0] SRC_ADDR[39:32]. [15:8] REF_ADDR[39:32]. [23:16]
       SRC_AVG_ADDR[39:32]. [31:24] REF_AVG_ADDR[39:32].
   * - 6
     - SRC_ADDR[31:0], the source plane
   * - 7
     - REF_ADDR[31:0], the reference plane
   * - 8
     - SRC_AVG_ADDR[31:0], where the averaged source plane is written
   * - 9
     - REF_AVG_ADDR[31:0], the averaged reference plane read by coarse
       search
   * - 10
     - RECORD_ADDR[31:0], the first SB record
   * - 11
     - [7:0] RECORD_ADDR[39:32]. [31:8] reserved, 0.
   * - 12 to 14
     - Reserved, 0
   * - 15
     - TAG, copied into every SB record and the completion of the job

The flags select the work of a job. SEARCH_EN searches every SB and writes
its record. AVG_WRITEBACK writes the averaged source plane. A job may set
both. QUARTER_STOP ends the fractional search after the quarter-pel step.
RECT adds the rectangular partitions to the search and to every record of the
job. RECT has no effect without SEARCH_EN, and a job with RECT clear runs as
in release 1.0.

5.3 Descriptor validation
-------------------------

A descriptor is checked when it is admitted. It is valid when every rule
below holds. Fields that the job does not use are checked as well, except
that rule 8 applies only when SEARCH_EN is set.

#. MAGIC is 0x4D.
#. Every reserved bit is 0.
#. 16 ≤ WIDTH ≤ 4096 and 16 ≤ HEIGHT ≤ 2304.
#. RANGE_X ≤ 64 and RANGE_Y ≤ 32.
#. SEARCH_EN or AVG_WRITEBACK is set.
#. Bits [4:0] of SRC_ADDR, REF_ADDR, SRC_AVG_ADDR, REF_AVG_ADDR, RECORD_ADDR,
   SRC_STRIDE, REF_STRIDE and AVG_STRIDE are 0.
#. SRC_STRIDE ≥ WIDTH × bps.
#. REF_STRIDE ≥ WIDTH × bps when SEARCH_EN is set.
#. AVG_STRIDE ≥ ceil(WIDTH / 4) × bps.

An invalid descriptor is admitted as a job without SBs. It completes with
BAD_DESCRIPTOR and RECORDS = 0. It halts the session only after every SB of
the jobs admitted before it has been granted. No descriptor after it is
admitted before RESUME.

5.4 SB record
-------------

A job with SEARCH_EN writes one record for each SB at
``RECORD_ADDR + RB × sb_index`` with ``sb_index = sb_y × sb_cols + sb_x`` and
``sb_cols = ceil(W / 64)``. The record size RB is 768 bytes (24 beats) with
RECT clear and 1,408 bytes (44 beats) with RECT set. The record layout is
given below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Content
   * - 0 to 1
     - SB_X, the SB column
   * - 2 to 3
     - SB_Y, the SB row
   * - 4 to 7
     - TAG of the job
   * - 8 to 31
     - 0
   * - 32 + 8p to 39 + 8p
     - Partition entry p, for p = 0 to 84
   * - 712 to 767
     - 0, RECT clear
   * - 712 + 8 (p − 85) to 719 + 8 (p − 85)
     - Partition entry p, for p = 85 to 168, RECT set
   * - 1,384 to 1,407
     - 0, RECT set

A partition entry is one little-endian 64-bit word with the fields below.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - MV_X
     - Horizontal vector, signed, in eighth pel
   * - [31:16]
     - MV_Y
     - Vertical vector, signed, in eighth pel
   * - [53:32]
     - SAD
     - SAD of the reported vector
   * - [62:54]
     -
     - 0
   * - [63]
     - VALID
     - 1 when the partition holds at least one source sample inside the frame

A partition with VALID = 0 reports MV_X = 0, MV_Y = 0 and SAD = 0. The
partitions are numbered as follows, with each group in raster order within
the SB. Offsets are in samples from the top-left corner of the SB.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - p
     - Size
     - Position of partition p
   * - 0
     - 64×64
     - (0, 0)
   * - 1 to 4
     - 32×32
     - q = p − 1 at (32 × (q mod 2), 32 × floor(q / 2))
   * - 5 to 20
     - 16×16
     - q = p − 5 at (16 × (q mod 4), 16 × floor(q / 4))
   * - 21 to 84
     - 8×8
     - q = p − 21 at (8 × (q mod 8), 8 × floor(q / 8))
   * - 85 to 86
     - 64×32
     - q = p − 85 at (0, 32 × q)
   * - 87 to 88
     - 32×64
     - q = p − 87 at (32 × q, 0)
   * - 89 to 96
     - 32×16
     - q = p − 89 at (32 × (q mod 2), 16 × floor(q / 2))
   * - 97 to 104
     - 16×32
     - q = p − 97 at (16 × (q mod 4), 32 × floor(q / 4))
   * - 105 to 136
     - 16×8
     - q = p − 105 at (16 × (q mod 4), 8 × floor(q / 4))
   * - 137 to 168
     - 8×16
     - q = p − 137 at (8 × (q mod 8), 16 × floor(q / 8))

Partitions 85 to 168 are the rectangles and are present only in a record of a
RECT job. Each rectangle halves one square, its parent. The parent of a
64×32 or 32×64 rectangle is the 64×64 partition, that of a 32×16 or 16×32
rectangle the 32×32 partition that contains it, and that of a 16×8 or 8×16
rectangle the 16×16 partition that contains it. The two squares of the next
size down that tile a rectangle are its children. A 16×8 or 8×16 rectangle
has two 8×8 children.

5.5 Completion record
---------------------

Every admitted job gets one completion record of 32 bytes (one beat) in the
completion ring, except the jobs of a session reset (section 9.4). The layout
is given below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Content
   * - 0
     - STATUS, the error code of the job (section 5.6)
   * - 1 to 3
     - 0
   * - 4 to 7
     - RECORDS, the number of SB record writes the job started
   * - 8 to 11
     - TAG of the job
   * - 12 to 13
     - INDEX, the free-running descriptor index of the job
   * - 14 to 31
     - 0

Records are written in SB order within a job, so the SBs with
``sb_index < RECORDS`` are those whose records were started. A job that
completes with OK has RECORDS = sb_cols × sb_rows when SEARCH_EN is set and 0
otherwise, with ``sb_rows = ceil(H / 64)``, and every one of its records is
in memory. When the job completes with any other code, every started record
is in memory except the one whose write took a WINDOW_FAULT or WRITE_ERROR,
which may be missing or partly written.

5.6 Error codes
---------------

A job's completion STATUS and a session's ERROR field take the codes below.
Section 9 gives the rules that assign them.

.. list-table::
   :header-rows: 1
   :widths: 6 18 56 20

   * - Code
     - Name
     - Given when
     - Seen in
   * - 0
     - OK
     - The job ran to its end.
     - Completion
   * - 1
     - BAD_DESCRIPTOR
     - The descriptor fails validation.
     - Completion, ERROR
   * - 2
     - WINDOW_FAULT
     - A burst of the job, the descriptor fetch or the completion write lies
       outside the session's windows.
     - Completion, ERROR
   * - 3
     - READ_ERROR
     - A read beat of the job or of the descriptor fetch returns SLVERR or
       DECERR.
     - Completion, ERROR
   * - 4
     - WRITE_ERROR
     - A write of the job, including its completion, returns SLVERR or
       DECERR.
     - Completion, ERROR
   * - 5
     - ABORTED
     - The job is the oldest job without an issued completion when ABORT is
       given.
     - Completion, ERROR
   * - 6
     - FLUSHED
     - The job was admitted after the job that took the halting code.
     - Completion
   * - 7
     - SESSION_RESET
     - Internal only. It is never written to memory or to ERROR.
     -

6 Search definition
===================

This section defines every value that a job writes, bit for bit. The
reference model follows it exactly. Timing never changes a result.

6.1 Frames and superblocks
--------------------------

A frame has W × H samples (WIDTH, HEIGHT) with coordinates (x, y),
0 ≤ x < W and 0 ≤ y < H. S(x, y) is a source sample and ref(x, y) a
reference sample. The frame holds ``sb_cols × sb_rows`` SBs, and SB
(sx, sy) covers x from 64 sx to 64 sx + 63 and y from 64 sy to 64 sy + 63.
SBs at the right and bottom edges may extend past the frame. SBs are
processed in raster order.

Vectors (vx, vy) are in eighth pel. The integer part of a component is
``c >> 3`` and its phase is ``c & 7``. A full-pel vector (ix, iy) has the
eighth-pel value (8 ix, 8 iy).

Reference samples are defined for every x and y by edge replication.

.. code-block:: text

   R(x, y) = ref(clamp(x, 0, W − 1), clamp(y, 0, H − 1))

Source samples outside the frame are masked, not replicated. They contribute
nothing to any SAD. The SAD of a partition sums ``|S − P|`` over the source
samples of the partition that lie inside the frame, where P is the
prediction.

6.2 Averaged planes
-------------------

The averaged plane AS of the source is computed with replication at the
frame edges, unlike the SAD.

.. code-block:: text

   AS(ax, ay) = ( sum over i, j in 0..3 of
                  S(clamp(4 ax + i, 0, W − 1), clamp(4 ay + j, 0, H − 1)) + 8 ) >> 4

   for 0 ≤ ax < AW and 0 ≤ ay < AH

A job with AVG_WRITEBACK writes AS to SRC_AVG_ADDR. Coarse search reads the
averaged reference plane refavg from REF_AVG_ADDR and replicates its edges in
the same way.

.. code-block:: text

   AR(ax, ay) = refavg(clamp(ax, 0, AW − 1), clamp(ay, 0, AH − 1))

6.3 Coarse search
-----------------

Coarse search scans the averaged plane with ``CX = RANGE_X >> 2`` and
``CY = RANGE_Y >> 2``. For every offset (dx, dy) with ``|dx| ≤ CX`` and
``|dy| ≤ CY`` it computes one sum for each quadrant q of the SB (0 top left,
1 top right, 2 bottom left, 3 bottom right), over the averaged positions of
the quadrant that lie inside the averaged frame. The quadrant covers i from
``8 (q & 1)`` to ``8 (q & 1) + 7`` and j from ``8 (q >> 1)`` to
``8 (q >> 1) + 7``. The sum of the SB is the sum of its four quadrants.

.. code-block:: text

   QSAD(q, dx, dy) = sum over i, j of the quadrant with 16 sx + i < AW and 16 sy + j < AH of
                     | AS(16 sx + i, 16 sy + j) − AR(16 sx + i + dx, 16 sy + j + dy) |

   CSAD(dx, dy)    = QSAD(0, dx, dy) + QSAD(1, dx, dy) + QSAD(2, dx, dy) + QSAD(3, dx, dy)

Both sums are exact. A quadrant sum is below 2^16 and an SB sum below 2^18
at 10 bits, so no width saturates.

The offsets are ordered by CSAD, ties going to the lower dy and then the
lower dx. The first offset (dx0, dy0) gives candidate ``c0 = (4 dx0, 4 dy0)``
and the second (dx1, dy1) gives ``c1 = (4 dx1, 4 dy1)``, both in full pel.
When CX = CY = 0 only one offset exists and c1 = c0. For each quadrant q the
offset with the lowest QSAD(q), with the same tie rule, gives the quadrant
candidate Qq in the same way.

Each 16×16 block k of the SB also ranks the offsets by a sum of its own.
Block k = 4 by + bx lies in block row by and block column bx, both from 0 to
3, and covers the averaged positions i from 4 bx to 4 bx + 3 and j from 4 by
to 4 by + 3.

.. code-block:: text

   BSAD(k, dx, dy) = sum over i, j of the block with 16 sx + i < AW and 16 sy + j < AH of
                     | AS(16 sx + i, 16 sy + j) − AR(16 sx + i + dx, 16 sy + j + dy) |

A block sum is below 2^14 at 10 bits. For each block the offsets are ordered
by BSAD(k), ties going to the lower dy and then the lower dx. The first offset
(dx, dy) gives the block center ``K0(k) = (4 dx, 4 dy)`` and the second gives
K1(k) in the same way, both in full pel. The second offset is taken even when
it neighbours the first. When CX = CY = 0 only one offset exists and
K1(k) = K0(k). A block that lies wholly outside the averaged frame has every
sum 0, so its centers come from the first two offsets in raster order, and
K0(k) is (−4 CX, −4 CY).

6.4 Predictors
--------------

Three predictors are added, all in full pel.

* LEFT is the final integer vector of the 64×64 partition (section 6.6) of SB
  (sx − 1, sy) of the same job, or (0, 0) when sx = 0.
* ABOVE is the same for SB (sx, sy − 1), or (0, 0) when sy = 0.
* ZERO is (0, 0).

6.5 Vector cost and order
-------------------------

Every comparison between vectors uses the cost J. For an eighth-pel
component c, the cost table index is computed as below. The cost table has 16
entries of 8 bits (COST0 to COST3), copied at admission. Only entries 0 to 6
can be indexed within the search range.

.. code-block:: text

   idx(c)   = 0                      if c = 0
            = 1 + class(|c|)         otherwise
   class(m) = 0                      if m − 1 < 16
            = floor(log2((m − 1) >> 3))  otherwise

   C(v) = cost[idx(vx)] + cost[idx(vy)]
   J(v) = SAD(v) + ((LAMBDA × C(v)) >> 8)

Vector u is better than vector v when it comes first in the following order.

#. Lower J.
#. Lower C.
#. Lower vy.
#. Lower vx.

The order is total, so every choice below has exactly one result.

6.6 Integer refinement
----------------------

Integer refinement searches ±4 full pel around one center A for the whole SB
and around one more center Bq for each quadrant q, and ±1 full pel around the
two block centers of each 16×16 block. Every vector below is in full pel and
every comparison uses the order of section 6.5.

The SB candidates are c0, c1, LEFT, ABOVE and ZERO. Each is checked on the
whole SB, which gives its SAD on all 85 partitions. The quadrant candidate Qq
is checked on the 32×32 partition of quadrant q only. Center A and the
centers Bq are chosen as follows.

* A is the SB candidate that is best on the 64×64 partition.
* Bq is chosen on the 32×32 partition of quadrant q, from the five SB
  candidates and Qq. It is the best of those whose vector differs from A,
  or A when all six equal A.

A candidate that appears more than once in a list is the same vector with
the same J, so duplicates never change a choice. The order of the checks
never changes a result. The reference order is c0, c1, LEFT, ABOVE, ZERO,
then Q0 to Q3.

The square of a center (cx, cy) contains every full-pel vector (ix, iy) that
lies within the range and within ±4 of the center.

.. code-block:: text

   |ix| ≤ RANGE_X  and  |iy| ≤ RANGE_Y  and  |ix − cx| ≤ 4  and  |iy − cy| ≤ 4

Each block k has the block centers K0(k) and K1(k) of section 6.3. The block
square of a block center (cx, cy) contains every full-pel vector (ix, iy) that
lies within the range and within ±1 of the center.

.. code-block:: text

   |ix| ≤ RANGE_X  and  |iy| ≤ RANGE_Y  and  |ix − cx| ≤ 1  and  |iy − cy| ≤ 1

The partitions see the squares given in the table below. The 16×16 partition
of block k is partition 5 + k of the record, and the four 8×8 partitions
inside it are those that cover its samples.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Partitions
     - Evaluated set
   * - 64×64
     - Square of A
   * - 32×32 of quadrant q
     - Square of A and square of Bq
   * - 16×16 of block k in quadrant q, and every 8×8 inside it
     - Square of A, square of Bq, and the block squares of K0(k) and K1(k)

A vector that lies in more than one of these sets is the same vector with the
same J, so overlaps never change a choice. A rectangle of a RECT job has the
evaluated set of its parent.

Each valid partition takes the best vector of its evaluated set by its own
J, using its own SAD and the prediction ``P(x, y) = R(x + ix, y + iy)``. The
result for the 64×64 partition is the final integer vector that LEFT and
ABOVE read.

Every final integer vector therefore lies within ±4 of A, within ±4 of Bq for
a partition of quadrant q, or within ±1 of K0(k) or K1(k) for a 16×16 or 8×8
partition of block k, or of a rectangle inside block k. Fractional refinement moves a vector by at most 7/8 pel
and the filter reaches 3 samples left or above and 4 right or below, so the
reference samples of a partition lie in the region of a center whose square
holds its integer vector. The regions are given below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Center
     - Region
     - First sample
   * - A
     - 80×80
     - (64 sx + Ax − 8, 64 sy + Ay − 8)
   * - Bq
     - 48×48
     - (64 sx + 32 (q & 1) + Bqx − 8, 64 sy + 32 (q >> 1) + Bqy − 8)
   * - K0(k) or K1(k) at (cx, cy)
     - 26×26
     - (64 sx + 16 bx + cx − 5, 64 sy + 16 by + cy − 5)

6.7 Fractional refinement
-------------------------

Each valid partition starts from its integer result v, in eighth pel, and
runs the steps s = 4, 2, 1 in turn, or s = 4, 2 when QUARTER_STOP is set.
At each step the eight neighbours ``v + s × (dx, dy)``, for dx and dy in
{−1, 0, 1} and not both 0, are kept when ``|vx'| ≤ 8 × RANGE_X`` and
``|vy'| ≤ 8 × RANGE_Y``. The kept neighbours and v itself are compared in the
order of section 6.5, and the best becomes v for the next step. The SAD of a
vector with a nonzero phase uses the interpolated prediction of section 6.8,
block by block over the 8×8 blocks of the partition. These steps apply to the
square partitions.

A valid rectangle of a RECT job takes no steps of its own. Its candidates are
given below, and it reports the best of them in the order of section 6.5,
with J computed from the rectangle's own SAD.

#. Its integer result vR of section 6.6, with its SAD.
#. Every neighbour that its parent keeps at any of the parent's steps (the
   first two steps with QUARTER_STOP), with the SAD of the rectangle at that
   vector.
#. For a 64×32, 32×64, 32×16 or 16×32 rectangle, the final vector of each
   valid child whose integer result lies in a region that holds the whole
   rectangle, with the SAD of the rectangle at that vector. The region is
   that of the first center in the order A, Bq, K0(k), K1(k) whose square
   holds the child's integer result (section 6.6). Region A holds every
   rectangle, region Bq holds the rectangles inside quadrant q, and the
   region of a block center holds no rectangle of these sizes.

A vector that is a candidate more than once is the same vector with the same
J, so repeats never change the choice. The parent of a valid rectangle is
always valid. A 16×8 or 8×16 rectangle takes items 1 and 2 only.

6.8 Interpolation
-----------------

The prediction of the 8×8 block whose top-left sample is (bx, by), for the
vector (vx, vy), is computed with a horizontal pass followed by a vertical
pass. Each pass rounds by 7 bits and clips to the sample range, so the
intermediate of a 10-bit job is held as 10 bits.

.. code-block:: text

   ix = vx >> 3    fx = vx & 7
   iy = vy >> 3    fy = vy & 7
   bd = 10 for a 10-bit job, 8 otherwise
   clip(v) = clamp(v, 0, 2^bd − 1)

   Hp(r, c) = clip( ( sum over k in 0..7 of T[fx][k] × R(bx + ix + c − 3 + k, by + iy + r − 3) + 64 ) >> 7 )
              for r in 0..14, c in 0..7

   P(r, c)  = clip( ( sum over k in 0..7 of T[fy][k] × Hp(r + k, c) + 64 ) >> 7 )
              for r in 0..7, c in 0..7

P(r, c) predicts source sample S(bx + c, by + r). The 15×15 window read for a
block covers columns ``bx + ix − 3`` to ``bx + ix + 11`` and rows
``by + iy − 3`` to ``by + iy + 11``. T is the tap table of the job's FAMILY.
Phase 0 is the unit impulse, so an integer vector predicts R exactly.

6.9 Filter taps
---------------

The taps of phases 1 to 4 are those of Table 1 of "Projeto de hardware para o
interpolador da FME do padrão de codificação de vídeo VP9". That table's
sharp 1/8 row is missing a comma, and the row used here is
{−2, 5, −13, 125, 17, −6, 3, −1}. Phases 5 to 7 mirror phases 3 to 1, so
``T[8 − p][k] = T[p][7 − k]``. Every filter sums to 128. Tap k multiplies the
sample at offset k − 3. The four families are written out below.

The regular (Lagrange-based) family has the following taps.

.. list-table::
   :header-rows: 1

   * - Phase
     - k = 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - 0
     - 0
     - 0
     - 0
     - 128
     - 0
     - 0
     - 0
     - 0
   * - 1
     - −1
     - 3
     - −10
     - 122
     - 18
     - −6
     - 2
     - 0
   * - 2
     - −1
     - 4
     - −16
     - 112
     - 37
     - −11
     - 4
     - −1
   * - 3
     - −1
     - 5
     - −19
     - 97
     - 58
     - −16
     - 5
     - −1
   * - 4
     - −1
     - 6
     - −19
     - 78
     - 78
     - −19
     - 6
     - −1
   * - 5
     - −1
     - 5
     - −16
     - 58
     - 97
     - −19
     - 5
     - −1
   * - 6
     - −1
     - 4
     - −11
     - 37
     - 112
     - −16
     - 4
     - −1
   * - 7
     - 0
     - 2
     - −6
     - 18
     - 122
     - −10
     - 3
     - −1

The sharp (DCT-based) family has the following taps.

.. list-table::
   :header-rows: 1

   * - Phase
     - k = 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - 0
     - 0
     - 0
     - 0
     - 128
     - 0
     - 0
     - 0
     - 0
   * - 1
     - −2
     - 5
     - −13
     - 125
     - 17
     - −6
     - 3
     - −1
   * - 2
     - −4
     - 9
     - −20
     - 115
     - 37
     - −13
     - 6
     - −2
   * - 3
     - −4
     - 10
     - −24
     - 100
     - 59
     - −19
     - 9
     - −3
   * - 4
     - −4
     - 11
     - −23
     - 80
     - 80
     - −23
     - 11
     - −4
   * - 5
     - −3
     - 9
     - −19
     - 59
     - 100
     - −24
     - 10
     - −4
   * - 6
     - −2
     - 6
     - −13
     - 37
     - 115
     - −20
     - 9
     - −4
   * - 7
     - −1
     - 3
     - −6
     - 17
     - 125
     - −13
     - 5
     - −2

The smooth (low-pass) family has the following taps.

.. list-table::
   :header-rows: 1

   * - Phase
     - k = 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - 0
     - 0
     - 0
     - 0
     - 128
     - 0
     - 0
     - 0
     - 0
   * - 1
     - −2
     - −2
     - 29
     - 63
     - 41
     - 2
     - −3
     - 0
   * - 2
     - −2
     - −3
     - 24
     - 62
     - 46
     - 5
     - −4
     - 0
   * - 3
     - −1
     - −4
     - 18
     - 59
     - 51
     - 9
     - −4
     - 0
   * - 4
     - −1
     - −4
     - 14
     - 55
     - 55
     - 14
     - −4
     - −1
   * - 5
     - 0
     - −4
     - 9
     - 51
     - 59
     - 18
     - −4
     - −1
   * - 6
     - 0
     - −4
     - 5
     - 46
     - 62
     - 24
     - −3
     - −2
   * - 7
     - 0
     - −3
     - 2
     - 41
     - 63
     - 29
     - −2
     - −2

The bilinear family has the following taps.

.. list-table::
   :header-rows: 1

   * - Phase
     - k = 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - 0
     - 0
     - 0
     - 0
     - 128
     - 0
     - 0
     - 0
     - 0
   * - 1
     - 0
     - 0
     - 0
     - 112
     - 16
     - 0
     - 0
     - 0
   * - 2
     - 0
     - 0
     - 0
     - 96
     - 32
     - 0
     - 0
     - 0
   * - 3
     - 0
     - 0
     - 0
     - 80
     - 48
     - 0
     - 0
     - 0
   * - 4
     - 0
     - 0
     - 0
     - 64
     - 64
     - 0
     - 0
     - 0
   * - 5
     - 0
     - 0
     - 0
     - 48
     - 80
     - 0
     - 0
     - 0
   * - 6
     - 0
     - 0
     - 0
     - 32
     - 96
     - 0
     - 0
     - 0
   * - 7
     - 0
     - 0
     - 0
     - 16
     - 112
     - 0
     - 0
     - 0

6.10 Reported values
--------------------

Each valid partition reports its final vector v and the SAD of v, not J. A
rectangle reports the best of its candidates and the SAD of that vector. The
search never evaluates or reports a vector outside ``|vx| ≤ 8 × RANGE_X`` and
``|vy| ≤ 8 × RANGE_Y``. The following checks hold for every record and are
the basis of the top-level scoreboard.

* Every vector lies within the job's range.
* Every reported SAD equals the SAD of the reported vector computed by
  sections 6.1 and 6.8.
* Every record equals the model's record bit for bit.

7 Memory traffic
================

7.1 Bursts
----------

Every AXI transaction of the block follows the rules below.

* Every burst is INCR with 32-byte beats, 1 to 16 beats long, starts on a
  32-byte boundary and never crosses a 4 KiB boundary.
* Write data beats are sent in the order of their write addresses, without
  interleaving. A write burst's data may be presented before, with or after
  its address, as AXI4 allows.
* Once a write address has been accepted, every beat of the burst follows, up
  to WLAST. A burst is never cut short, even for a job that has been killed.
* ``m_axi_rready_o`` and ``m_axi_bready_o`` are high in every cycle outside
  reset. A read is issued only when room for all its beats is reserved, and a
  write only when room for its response is reserved.
* Read data may return in any order across IDs and interleaved beat by beat
  across IDs. Beats of one ID arrive in order.
* EXOKAY is never expected, because no access is exclusive. It is taken as
  OKAY. SLVERR and DECERR are errors.

7.2 IDs
-------

An ID is ``{client[2:0], tag[4:0]}``. The client names the unit that issued
the transaction, as the table below shows. A client never has two
outstanding transactions with the same tag, so each ID has at most one
transaction outstanding and no ordering between IDs is required of the slave.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Client
     - Channel
     - Unit and traffic
   * - 0
     - Read
     - Descriptor engine, descriptor fetch
   * - 1
     - Read
     - Source unit, source SB
   * - 2
     - Read
     - Reference cache, reference window fill
   * - 3
     - Read
     - Coarse search, averaged reference
   * - 4
     - Write
     - Source unit, averaged plane writeback
   * - 5
     - Write
     - Result writer, SB records and completions

The ID does not carry the session. The block records the session and the job
of every outstanding transaction internally.

7.3 Transfers
-------------

The following table gives every transfer of a job, with the bytes it may
touch and its burst shape. E is the ring size, i the descriptor index, and
(sx, sy) the SB. Where a shape is given as free, the split into bursts
follows only the rules of section 7.1.

.. list-table::
   :header-rows: 1
   :widths: 16 8 46 30

   * - Transfer
     - Client
     - Bytes
     - Bursts
   * - Descriptor fetch
     - 0
     - 64 bytes at ``DESC_BASE + 64 × (i mod E)``
     - One burst of 2 beats
   * - Source SB
     - 1
     - For each row y of the SB inside the frame, the beats holding columns
       64 sx to min(64 sx + 63, W − 1) of ``SRC_ADDR + y × SRC_STRIDE``
     - One burst per row, split at a 4 KiB boundary
   * - Window fill
     - 2
     - For rows y inside the frame, bytes ``REF_ADDR + y × REF_STRIDE`` up
       to the end of the beat holding column W − 1
     - Free
   * - Averaged reference
     - 3
     - For averaged rows 16 sy − 8 to 16 sy + 23 inside the averaged frame,
       the beats holding averaged columns max(16 sx − 16, 0) to
       min(16 sx + 31, AW − 1) of ``REF_AVG_ADDR + ay × AVG_STRIDE``
     - Free
   * - Averaged writeback
     - 4
     - For each averaged row ay of the SB inside the averaged frame, the
       beat holding averaged columns 16 sx to min(16 sx + 15, AW − 1) of
       ``SRC_AVG_ADDR + ay × AVG_STRIDE``
     - One burst of 1 beat per row
   * - SB record
     - 5
     - RB bytes at ``RECORD_ADDR + RB × sb_index`` (section 5.4)
     - 24 beats with RECT clear, 44 with RECT set, free
   * - Completion
     - 5
     - 32 bytes at ``CPL_BASE + 32 × (i mod E)``
     - One burst of 1 beat

The window fill and averaged reference reads never touch a reference sample
outside the frame. Edge replication is done inside the block. Every read of
a plane therefore lies within the first ``ceil(W × bps / 32) × 32`` bytes of
one of its rows, and a window that covers ``ADDR`` to
``ADDR + H × STRIDE − 1`` of each plane, each ring and the record area never
faults.

Write strobes are all ones except in the averaged writeback, where exactly
the bytes of the averaged samples of the SB inside the averaged frame are
strobed. At 8 bits those are 16 bytes or fewer in one half of the beat. At 10
bits bits [15:10] of each sample are written as 0. Bytes past column AW − 1
of a row are never written.

A job without SEARCH_EN makes no window fill, averaged reference or record
transfer. A job without AVG_WRITEBACK makes no averaged writeback.

7.4 Firewall
------------

Every burst is checked against the four windows of its session before it is
issued. Window n covers the 64-byte blocks from WINn_BASE to WINn_LIMIT,
where both are 34-bit block numbers (address bits [39:6]). A burst of L beats
at address a passes when one window n has the enable bit for its direction
(READ_EN for a read, WRITE_EN for a write) and holds every block the burst
touches.

.. code-block:: text

   WINn_BASE ≤ a[39:6]   and   (a + 32 × L − 1)[39:6] ≤ WINn_LIMIT

The whole burst must lie in one window. A burst that spans two adjacent
windows fails. A window whose limit is below its base holds nothing. The
windows of different sessions may overlap, so sessions can share read-only
planes.

A burst that fails is never issued on AXI. Its job is charged with
WINDOW_FAULT as if the slave had returned an error. No beat of any session
ever appears on AXI outside that session's enabled windows.

An isolation test cannot tell the session of a burst from its ID. It gives
every session its own address range and places, inside each window, a guard
area that no job of the session touches. A burst that reaches a guard area or
lies outside every window of every session is a firewall failure.

7.5 Responses and errors
------------------------

An error response is charged to the session and the job that issued the
burst, never to the session whose transaction is current on the bus. A
response of a job that has been killed or reset is accepted and discarded,
and changes nothing, however late it arrives (section 9.2). A response of a
job that has not been killed is always used, even when a later job of the
same session has been admitted.

The block tells jobs apart by an internal sequence number of 8 bits, which
counts the admitted jobs of a session and is not cleared by a session
reset. Every transfer of a job must therefore have its response before 256
later jobs of the same session have been admitted. A response that arrives
after that may be charged to the later job with the same number. At most
four jobs of a session are admitted without an issued completion, so the
limit allows at least 252 later jobs of the session to complete while a
transfer is outstanding.

Faults are taken without backpressure on any AXI channel. A fault is raised
in the cycle in which the AXI port accepts the last beat of the failing read
burst or the failing write response, or in which its window check refuses
the burst. When faults of several jobs of one session are raised close
together, their job codes follow job order, not the order the responses
arrived. A fault of job k gives job k its code and every later job without
an issued completion FLUSHED (section 9.2), also a later job that a fault
taken before it, an invalid descriptor or an ABORT had given its own code.
The faults of the later jobs then change nothing. STATE and ERROR follow the
order in which the faults are taken: the first one taken in RUNNING halts
the session and sets ERROR (R9).

The effect of an error response or a window fault depends on the transfer,
as the following table shows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Transfer
     - Effect of a fault
   * - Descriptor fetch
     - The session halts with READ_ERROR or WINDOW_FAULT. No job is
       admitted, so there is no completion, and HEAD does not advance. The
       descriptor is fetched again after RESUME. Jobs admitted before the
       fetch keep being granted while the session is HALTED and complete
       normally (section 8.1).
   * - Source, window fill or averaged reference read
     - The job completes with READ_ERROR or WINDOW_FAULT (section 9.2).
   * - Averaged writeback or SB record
     - The job completes with WRITE_ERROR or WINDOW_FAULT (section 9.2).
   * - Completion
     - The completion is counted in CPL_COUNT but its memory content is
       undefined. The session halts with WRITE_ERROR or WINDOW_FAULT, and
       every later admitted job completes with FLUSHED, also one that an
       earlier fault, an invalid descriptor or an ABORT had given its own
       code. This holds also when the completion is that of a killed job,
       and when the session has already gone through its last completion
       (section 4.2).

7.6 Outstanding reads and bandwidth
-----------------------------------

A read burst is outstanding from its address handshake to its last data
beat. A session never has more read bursts outstanding than its limit
below, counted over all read clients. Bursts refused by the firewall are not
counted.

.. code-block:: text

   limit = max(OUT_LIMIT, OUT_MIN), and 1 when both are 0

The reset value of OUT_MIN sustains one SB per SB period at the longest read
latency of section 12, so the limit never slows a session left at the reset
values. A request of a session at its limit waits in its client's park
slot, and later requests of other sessions pass it. A second request of that
session holds the client until the session is below its limit.

Bandwidth is regulated at grant time (section 8.5). A granted quantum's reads
are never throttled, so a regulated session never slows the sessions behind
it in the pipeline.

7.7 Quiesce and idle
--------------------

When CTRL.QUIESCE is set, no descriptor fetch and no quantum is started. The
work in flight runs to its end, and STATUS.IDLE is set once every AXI
transaction has its last data beat or its write response, no token is in the
pipeline and no descriptor fetch is in flight. Jobs that still have SBs
waiting stay admitted and continue when QUIESCE is cleared. IDLE can also be
1 for a moment without QUIESCE, so software reads it only after setting
QUIESCE.

8 Scheduling
============

8.1 Quanta
----------

The engine runs one quantum at a time. A quantum is a grant of up to 8
consecutive SBs of one job of one session. The next quantum is granted when
the current one ends. A quantum ends when the source unit has accepted its
last SB, or earlier when its job is killed, its session is reset or its job
has no SB left. Only accepted SBs count as SB searches, and every charge below that is
made per SB is made per accepted SB. An SB that waits for the pipeline when
its job is killed is not accepted. The quantum then ends at the kill without
it, and the SB is handed on killed once the pipeline takes it.

A session is eligible for a grant while all the conditions below hold.

* CTRL.ENABLE is 1 and CTRL.QUIESCE is 0.
* STATE is RUNNING or HALTED, and an admitted job of the session that has
  not been killed has SBs not yet granted.
* The bandwidth bucket covers the charge of at least one SB (section 8.5).

8.2 Order of service
--------------------

At each grant the scheduler picks one eligible session by the first rule that
finds one.

#. Live sessions holding a cap token, that is a cap bucket of at least one
   SB, by PRIORITY, larger first, with ties to the lower session number.
#. VoD sessions by deficit-weighted round robin (section 8.4).
#. Only when no live session holds a token and no VoD session is eligible,
   live sessions without a token, in rotation. The rotation starts after the
   session that last had such a grant, or at session 0 after a global
   reset, and visits sessions in increasing number, wrapping from 31 to 0.

Rule 3 keeps the engine busy with pending live work. It goes in rotation so
that a busy high-priority live session cannot starve a lower-priority one.

The number of SBs granted is the largest n that is at most 8, at most the SBs
left in the job, at most the bound of the rule below, and whose bandwidth
charge the bucket covers.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Bound on n
   * - Live with a token
     - Whole SBs in the cap bucket
   * - VoD
     - Deficit of the session, including the WEIGHT added when the grant
       starts a visit (section 8.4)
   * - Live without a token
     - None

8.3 Live cap
------------

Each live session has a cap bucket counted in 1/256 of an SB. Every SB
search of any session, including its own, adds CAP to the bucket of every
live session, up to 256 × DEPTH. Every SB that the session searches under a
token grant takes 256 from it before the SB's CAP is added. A grant under
rule 3 takes nothing. The bucket is full after a global reset and after a
session reset.

A live session therefore gets at most CAP/256 of the engine's SB searches
over any interval, plus DEPTH SBs, while other sessions have work. When its
demand is below the cap it gets all of it if DEPTH is at least 1 + CAP / 32,
so that the bucket holds the CAP of the quantum of up to 8 SBs that the
session waits behind. With a smaller DEPTH the CAP beyond 256 × DEPTH is
lost, and the session gets less. The division is exact and DEPTH is the value
it acts as, so no DEPTH meets the condition when CAP is above 224.

That condition is for a live session that waits behind one quantum at a time,
like the single live session of the fair-sharing load (section 12). A live
session that can wait behind more quanta, such as one behind live sessions of
higher PRIORITY, is promised the bound above. It gets all of its demand below
the cap if its bucket loses no CAP at 256 × DEPTH while it has SBs
waiting, which takes a DEPTH larger by the CAP of the further SBs it waits
behind.

8.4 VoD deficit round robin
---------------------------

Each VoD session has a deficit counted in SBs. A pointer selects the VoD
session being visited. While a visit lasts, its session is granted again
whenever it is eligible and its deficit is at least 1. Each SB searched takes
1 from the deficit, and a quantum that ends with no SB searched takes
nothing.

A visit ends when a quantum of it leaves the deficit at 0, when a quantum of
it ends with no SB searched, or when its session loses its deficit between
quanta (below). The pointer then moves one session on. A visit also ends when
a VoD grant goes to another session because the visited one is not eligible.
A new visit goes to the first eligible VoD session at or after the pointer,
in increasing number and wrapping from 31 to 0, and the pointer moves to that
session. At the start of a visit the session's deficit is cut to at most
WEIGHT and WEIGHT is then added, so a visit starts with at most 2 × WEIGHT. A
visit therefore holds at most 2 × WEIGHT quanta.

A session that fails the second condition of section 8.1 loses its deficit.
A session that is passed over only for its bandwidth bucket, or whose visit
ends with no SB searched, keeps its deficit for its next visit. The deficit
is 0 after a global reset and after a session reset. After a global reset
the pointer is at session 0.

8.5 Bandwidth regulation
------------------------

Each session with a nonzero RATE has a bandwidth bucket in beats with 12
fraction bits. RATE is added every cycle, up to BW_DEPTH. A grant of n SBs
takes its worst-case charge from the bucket, whatever the bit depth of the
job. No part of a charge is returned when a quantum ends early.

.. code-block:: text

   charge(n) = b × n              session holding a window partition
             = b × n + 2016       session that needs a partition (refill)

   b = 988                          job with SEARCH_EN and RECT set
     = 968                          any other job

The SB charge b is the traffic of one 10-bit SB of the session's current
job, whose record is 24 or 44 beats, and the 2,016 beats are a full refill
of a window partition. A job with RECT set and SEARCH_EN clear writes no
record and is charged 968. The bucket is full after a global reset and after
a session reset. A session whose BW_DEPTH is below 2,984 beats, or below
3,004 beats while its current job has SEARCH_EN and RECT set, may never be
eligible when it needs a partition.

The charge bounds the traffic of an SB in the middle of an SB row. A quantum
that starts a job or an SB row can move more beats than it is charged, so
verification checks the charge, not the beats, against the rate. Over any
interval of T cycles the charges granted to a session are at most
``RATE × T + BW_DEPTH`` beats.

8.6 Bounds
----------

The scheduler keeps the bounds below. Waits are counted in grants to other
sessions. A live session waits while it is eligible, holds a cap token and is
first among live sessions by PRIORITY (ties to the lower session number). A
VoD session waits while it is eligible and no live session is eligible with a
cap token.

* A quantum is granted only when the previous quantum has ended, so a
  quantum waits behind at most one other quantum.
* Every quantum ends exactly once, including on halt, abort and reset.
* A waiting live session gets the next grant but one, so at most one grant
  (the one already offered) goes to another session during its wait.
* A waiting VoD session x gets a grant before more than
  1 + Σ 2 × WEIGHT(y) grants go to other sessions, where the sum runs over
  the other VoD sessions y.
* The first quantum of a live job starts within 40,000 cycles of the
  DOORBELL write that makes the job available, when the session holds a cap
  token at that write and stays eligible apart from the admission of the
  job. The start is the address handshake of the job's first source read
  (client 1). The bound rests on the SB period, because the quantum ahead
  of the live one can move up to 8 SBs. It holds while OUT_MIN is at least
  its reset value and the slave meets the read latency of section 12. With a
  lower OUT_MIN, a session with a small OUT_LIMIT slows every quantum behind
  it and the bound is not kept.
* The shares of section 12 hold for the fair-sharing load.

The scheduler unit testbench checks the first four bounds with 32 sessions.
``make formal`` proves the first four on the scheduler alone with four
sessions by k-induction, the VoD bound for WEIGHT up to 8 and any bandwidth
setting. For every WEIGHT it proves three lemmas of the VoD bound: no offer
passes over a waiting session once a grant has gone to another session during
its wait, the pointer moves toward such a session only when it leaves a visit,
and a visit takes at most 2 × WEIGHT grants. The bound for weights above 8
follows from these lemmas by counting visits, an argument that no tool checks.
It also proves grant progress in cycles: when the grant is taken at once and
every quantum ends within 13 cycles, a waiting session is granted within 26
cycles of the last grant or of the start of its wait, while no eligibility
input changes. The induction of the VoD bound holds because the deficit of every
VoD session stays at most 2 × WEIGHT, and because a waiting session is never
passed over once a grant has gone to another session during its wait. The
grants still due to the sessions between the pointer and the waiting session
therefore never exceed the bound less the grants already counted. The proofs
rest on the assumptions in the following table. The quantum end assumption
is proved on the descriptor engine (section 9.1), under the grant behaviour
that these proofs show.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only.
   * - Session configuration
     - Any value, unchanged after reset. The VoD bound proof takes WEIGHT
       from 0 to 8.
   * - ENABLE, QUIESCE, session resets
     - Any value in any cycle.
   * - SBs left and partition residency
     - Any value in any cycle, SBs left from 0 to 8.
   * - RECT of the current job
     - Any value in any cycle.
   * - Grant handshake
     - Ready in any cycle.
   * - Quantum end
     - At most once for every grant, in any later cycle, with at most the
       granted number of SBs.

9 Jobs, completions and errors
==============================

9.1 Normal operation
--------------------

A job is admitted when its descriptor has been fetched. Its SBs are granted
in raster order in quanta, searched and recorded. When the last SB of the job
has passed the pipeline, its completion is issued, which means that the
result writer starts its write. From then on the completion is written even
if the session is aborted or reset. A completion is issued only after every
SB record and every averaged writeback of the job has its write response, and
after the completion of the previous job of the session has its write
response. Completions of a session are therefore written in
index order, exactly once, and CPL_COUNT counts them in that order.

For a job that completes with OK, every read and write of the job has its
response before the completion is issued. For a killed job, reads may still
be outstanding when its completion is written. Their responses are discarded.

``make formal`` proves the parts of this order that the descriptor engine and
the result writer own, each unit on its own, with four active sessions. The
descriptor engine has no session-count parameter, so its proof runs the
32-session engine with sessions 4 to 31 held idle. On the descriptor engine
it proves by k-induction that:

* every quantum end follows a grant that was taken, once, with the session of
  that grant and at most its number of SBs, which is the quantum end
  assumption of section 8.6
* every SB token and job-end token of a session carries the sequence number
  of the oldest admitted job of the session without a job-end, so the
  job-ends of a session leave in admission order, one for each admitted job,
  through faults, aborts, resumes and resets
* a session leaves RESETTING, or goes from RUNNING to IDLE, only once every
  admitted job has had its job-end
* a read, record or averaged write fault of a job that a kill has covered
  makes no kill, from the kill until the job's sequence number is admitted
  again, for any job of any of the four sessions (section 9.2). An ABORT
  that waits for the session's faults (R8) may take effect in the cycle of
  such a fault, and its kill then has the code ABORTED.
* a descriptor fetch that has seen, since its start, TAIL of its session
  equal to its index, or a DOORBELL write of the session with that value in
  the two cycles before it takes effect, is neither admitted nor faulted

On the result writer, with the record writer replaced by outputs that take
any value in any cycle, it proves by k-induction that a completion is issued
only for the job-end token held in the token stage, at most once and with
the session and sequence number of that token, and that a token is retired
once, with its own session, when it leaves the token stage.

Two progress properties go with them. On the descriptor engine, with the
token stream always ready, a quantum whose grant was taken ends within 13
cycles, and every granted SB is issued unless the job-end is sent or the
session stops issuing. On the result writer, while a job-end is held with the
completion base port ready, no record write pending and no fault of its
session held in the AXI port or in the descriptor engine's fault register,
the job-end leaves within 8 cycles with its completion issued, unless its
session is being reset. The job-end of a job that is killed or reset before its SBs are issued
leaves through the flush path, which is served before grants and in round
robin over the sessions. With the token stream always ready, k-induction
proves on the descriptor engine that no grant is taken while a flush waits,
that a waiting flush sees at most three flushes of other sessions picked
before its own, and that a flush leaves the issue stage within four cycles
of its pick. A waiting job-end therefore leaves within 33 cycles: one
quantum of 13 cycles, then three flushes of other sessions and its own, of
at most five cycles each with the pick. No tool checks this sum, and the
descriptor engine's unit testbench checks the 33 cycles in simulation. The
pipeline between the two units, which passes tokens on in order
and drops none, is not part of the proofs. Two bounded checks go with them.
One checks the token order of the descriptor engine from reset to a depth of
21 cycles, without the invariants of its induction. The other checks on the
result writer, to a depth of 12 cycles, the first rule of section 9.4: a
completion that is not yet issued when RESET is given is never issued, and
SESSION_RESET is never written. The proofs rest on the assumptions in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only.
   * - Session configuration
     - Any value, unchanged after reset.
   * - TAIL, CPL_COUNT, DOORBELL writes in flight, QUIESCE, commands,
       faults, faults held in the AXI port, descriptor reads
     - Any value in any cycle, for sessions 0 to 3.
   * - Grants
     - Offered only when the previous quantum has ended, held until taken,
       with 1 to 8 SBs and at most the SBs the session had in the cycle
       before the offer.
   * - Tokens to the pipeline
     - Ready in any cycle while the pipeline holds fewer than 64 tokens of
       the session.
   * - Retirement and completions
     - The tokens of a session retire in order, each once. A job-end retires
       with its completion issued, or, while its session is RESETTING, with
       or without one.
   * - Result writer inputs
     - Tokens, kills, partition results, session states, the AXI port's
       pending faults and the engine's fault ready take any value in any
       cycle.
   * - Result writer inputs, RESET check
     - Error codes are valid and record writes fail only with WINDOW_FAULT
       or WRITE_ERROR. A session enters RESETTING together with a kill of
       every job without an issued completion, and leaves it only when none
       of its tokens is held.

9.2 Faults
----------

A fault is a window failure or an error response on a transfer of job k
(section 7.5), or an invalid descriptor. A fault on job k that has not been
killed has the effects below, whatever the state of the session.

* Job k completes with the fault's code.
* Every job admitted after job k completes with FLUSHED. This includes a
  later job that a fault taken earlier, an invalid descriptor or an ABORT
  had already given its own code, because its completion has not been
  issued (section 7.5).
* Every job admitted before job k runs to its end and completes normally.
* If the session is RUNNING it enters HALTED, ERROR takes the fault's code
  and IRQ_PENDING.ERROR is set. In any other state STATE and ERROR do not
  change.

A fault on a job that has already been killed changes nothing, whenever it
arrives. This holds before and after RESUME, after later jobs of the session
have been admitted, killed or completed, and after the killed job's own
completion has been issued. A kill is therefore remembered until no
transfer of its jobs can still be answered, within the limit of section 7.5.

A job's completion is issued only after every record and averaged write of
the job has its response (section 9.1), so a write fault of a job whose
completion has been issued is a fault on the completion write. Section 7.5
gives its effect, which is the same for a killed job. A read of such a job
can only belong to a job that was killed, so its fault changes nothing.

When a fault that halts the session or kills its jobs is taken, a descriptor
fetch of the session in flight is discarded and HEAD does not count it. A
fetch that completed before the fault was taken has been admitted, so its job
completes with FLUSHED by the rules above. Which of the two happens depends on
timing, and HEAD shows it. No descriptor is admitted while the session is
HALTED, and after RESUME fetching continues at HEAD, so a descriptor is never
skipped or admitted twice. A discarded fetch changes nothing, even when its
own read fails. A fault that changes nothing, or an ignored command of the
session, can also discard a fetch in flight while the session stays RUNNING,
and the descriptor is then read again. No descriptor after an invalid one is
fetched before RESUME, so no fetch is in flight when an invalid descriptor
halts the session.

9.3 Abort
---------

ABORT in RUNNING halts the session with ERROR = ABORTED and sets
IRQ_PENDING.ERROR. It applies only to jobs whose completion has not been
issued. The oldest such job completes with ABORTED and every later admitted
job with FLUSHED. A completion that has already been issued is written and
counted with its own code. When no admitted job is without an issued
completion, the session halts with ERROR = ABORTED and no completion record
is written. A descriptor fetch in flight at the abort is discarded and HEAD
does not count it.

The oldest job without an issued completion is taken when the ABORT takes
effect (R7, R8). After a RESUME it can be a job that an earlier halt already
killed. That job keeps its code, so no job completes with ABORTED, and every
later admitted job completes with FLUSHED. A job admitted before the earlier
halt that is still running is not killed, so an ABORT whose oldest job is
such a job gives it ABORTED and every later job, the job that halted the
session before included, FLUSHED.

After any halt the completions of the admitted jobs therefore read, in index
order, zero or more with their own codes, at most one with a fault code or
ABORTED, and FLUSHED for the rest. The one code is that of the oldest job
that a fault or the ABORT reached. ERROR holds the code of the event that
halted the session, which differs from it when faults were taken out of job
order (section 7.5), when an older fault was taken after a RESUME (R18), or
when the ABORT's oldest job was already killed. CPL_COUNT reaches HEAD once
the completions are written, whether or not RESUME is given. The job-end of a
killed job passes the pipeline behind every token issued before it, also the
SBs of other sessions (section 9.1), so its completion can be written well
after the halt is seen.

9.4 Session reset
-----------------

RESET kills every admitted job of the session. None of them gets a completion
record, except a completion already issued, which is written. Record and
averaged writes whose address has been issued complete, so memory can hold
records and averaged samples of the killed jobs. The session stays in
RESETTING until none of its tokens is in the pipeline and every read and
write it has issued has its response, so nothing of the old jobs can land in
memory after STATE reads IDLE. It then leaves RESETTING with HEAD, TAIL,
CPL_COUNT, ERROR and IRQ_PENDING at 0, its deficit at 0 and its cap and
bandwidth buckets full. Faults that arrive while it is RESETTING are
ignored. The configuration registers keep their values, and the next
descriptor is read from ring slot 0.

A session reset never delays another session's grants beyond the bounds of
section 8.6 and never changes another session's records.

10 Ordering and concurrency
===========================

This section gives the outcome wherever two requests meet on one address,
register or resource, or states that their order is free. A free order means
that verification must accept every order, and software must not depend on
one. Where a rule of sections 4 to 9 settles a case, the row states the
outcome briefly and names the section.

10.1 Register and command races
-------------------------------

The following table covers requests that meet in the register file or in a
session's state.

.. list-table::
   :header-rows: 1
   :widths: 6 40 54

   * - No.
     - Requests that meet
     - Outcome
   * - R1
     - DOORBELL write while a descriptor fetch of the same session is in
       flight
     - A write that moves TAIL back to the index being fetched discards that
       fetch, and HEAD does not count it. The discarded fetch can still
       issue its read. Otherwise the fetch completes and is
       admitted as usual. TAIL takes the new value at the write, and fetching
       continues up to it. No descriptor is admitted twice or skipped.
   * - R2
     - DOORBELL write in the cycle in which CPL_COUNT or HEAD advances
     - The ring check uses the values before the change. A write that fits
       only with the new value is refused, and software writes it again.
   * - R3
     - DOORBELL write in the first cycle after a session reset ends
     - Accepted under the ring check, with HEAD and CPL_COUNT at 0.
   * - R4
     - Write to an RW-idle register of a session whose STATE is not IDLE
     - Refused with PSLVERR. The register keeps its value.
   * - R5
     - Write to SCHED, LIVE_CAP, BW_RATE, BW_DEPTH, OUT_LIMIT or OUT_MIN of a
       running session
     - Accepted. It takes effect no later than the next grant. A granted
       quantum keeps its grant and its charge.
   * - R6
     - COSTm write while a job of the session runs
     - The running job keeps the table copied at its admission. A job rung
       before the write and admitted after it uses the new register value.
       Which of the two a job rung before the write gets depends on timing,
       so a test writes the table before ringing the job that must use it.
   * - R7
     - ABORT while the completion of the oldest job is being issued
     - If the completion has been issued when the ABORT takes effect, it is
       written and counted with its own code, and ABORT applies to the next
       job, or halts the session without a completion when there is none.
       Otherwise the job completes with ABORTED. A completion that is being
       issued when the ABORT is written can still be issued while the ABORT
       waits for a fault (R8).
   * - R8
     - ABORT and faults of the same session raised close together
     - A fault raised before the cycle in which the APB write of CMD
       completes either has been taken before the ABORT or is ordered
       against it. While the AXI port still holds such a fault, the ABORT
       waits, and every fault taken while it waits is ordered against it as
       well. Ordered events go in this order: the event whose first
       affected job is older goes first, and on the same job the fault goes
       first. A fault of a job whose completion has been issued affects the
       next job first, so it goes first. The first event halts the session
       and sets ERROR. The second is ignored for ERROR, and its job codes
       follow sections 9.2 and 9.3, so it changes no job that the first
       already killed. The ABORT's first job is the oldest job without an
       issued completion when the write completes, except for the race of
       R7. A fault raised in the cycle of the write or later is ordered
       against the ABORT only when the ABORT still waits two cycles after
       the fault is raised. Otherwise it is taken after the ABORT.
   * - R9
     - Fault on job k after the session has halted for a later job
     - Job k completes with its fault code, every later admitted job without
       an issued completion with FLUSHED, the job that halted the session
       included, and ERROR keeps the first code (section 9.2).
   * - R10
     - RESET and a fault of the same session in the same cycle, or a fault
       during RESETTING
     - RESET wins. The fault is ignored and no completion is written.
   * - R11
     - RESUME and a fault of a killed job of the same session, in the same
       cycle or at any time after, also after later jobs have been admitted
       or killed
     - RESUME takes effect and the fault is ignored (section 9.2). A later
       job keeps its own outcome.
   * - R12
     - RESUME while the FLUSHED completions of the halt are still being
       written
     - Allowed. Jobs admitted after RESUME complete after them, in index
       order.
   * - R13
     - IRQ_PENDING write that clears a bit in the cycle an event sets it
     - The bit is set.
   * - R14
     - APB read of HEAD, CPL_COUNT or STATUS while it changes
     - The value before or after the change. No two registers are read
       atomically.
   * - R15
     - CTRL.ENABLE cleared, or CTRL.QUIESCE set, during a quantum or a
       descriptor fetch
     - The quantum runs to its end and the fetch completes. No new grant is
       made, and with QUIESCE no new fetch.
   * - R16
     - Commands of two sessions, or a command of one session and the traffic
       of another
     - Independent. Another session's records, completions and bounds do not
       change.
   * - R17
     - APB access to COSTm, DESC_LO, DESC_HI, CPL_LO or CPL_HI in the cycle in
       which the descriptor engine reads the session context of any session
     - The engine's read is served first and the access takes one more wait
       state, which stays within the limit of section 3.1. The value read or
       written is unchanged.
   * - R18
     - RESUME and a fault of a job of the same session that was not killed
       (a job admitted before the halt that is still running)
     - A fault raised before the cycle in which the APB write of CMD
       completes goes first, and section 9.2 applies to the HALTED session:
       the job takes the fault's code, every later admitted job without an
       issued completion, the halting job included, FLUSHED, and STATE and
       ERROR do not change. RESUME then takes effect and the session is
       RUNNING. While the AXI port still holds such a fault, the RESUME
       waits. A fault raised in the cycle of the write or later finds the
       session RUNNING and halts it again with its own code, unless the
       RESUME still waits two cycles after the fault is raised.

10.2 Memory and pipeline races
------------------------------

The following table covers requests that meet in memory, on the AXI port or
in the pipeline.

.. list-table::
   :header-rows: 1
   :widths: 6 40 54

   * - No.
     - Requests that meet
     - Outcome
   * - M1
     - Writes of two sessions
     - No order between sessions.
   * - M2
     - SB records and averaged writebacks of one job
     - Their order in memory is free. SB records of a job are started in SB
       order, but their writes are not promised to land in SB order. The
       completion is issued only after every record and averaged write of
       the job has its write response.
   * - M3
     - Completions of one session
     - Written in index order. Each is issued after the previous one has its
       write response.
   * - M4
     - CPL_COUNT read by software and the completion records in memory
     - When CPL_COUNT reads n, the completions below n are in memory, and so
       are the records and averaged samples of their jobs.
   * - M5
     - Averaged plane written by job j and read as the averaged reference
       by a later job of the same session
     - The later job sees the written data. The source unit passes an SB on
       only after its averaged write has its response, and coarse search
       reads the averaged reference only for SBs it has received, so every
       averaged write of an earlier job has its response before a later
       job's averaged reference read is issued.
   * - M6
     - Averaged plane written by one session and read by another
     - No order. Software rings the reading job only after the writing job's
       completion.
   * - M7
     - A job's writes and the reads of an earlier job of the same session at
       the same addresses, or any other overlap of one session's areas
       other than case M5
     - Order free and results undefined. Software keeps the planes, the
       record area and the rings of jobs in flight apart.
   * - M8
     - Reads of two sessions at the same address (a shared reference)
     - Independent, in any order.
   * - M9
     - Fault on job k + 1 while job k drains
     - Job k completes normally with exact records. Job k + 1 completes with
       the fault's code and later admitted jobs with FLUSHED.
   * - M10
     - SLVERR on a read of one session while reads of another are
       outstanding
     - Only the session and job that issued the failing burst are charged.
       The other session's reads return and are used, and its records do not
       change.
   * - M11
     - Responses of an earlier job of a session after a later job has been
       admitted
     - Used. Only responses of killed or reset jobs are discarded, and every
       response is counted so that slots and outstanding counts are released.
   * - M12
     - RESET of a session while one of its writes is held by backpressure
     - The burst is completed with all its beats. The session stays
       RESETTING until every issued read and write of it has its response,
       then enters IDLE.
   * - M13
     - ABORT of one session while an SB of another is in the interpolator
     - The other SB is computed and recorded exactly.
   * - M14
     - Window fill, source and averaged reference reads of one SB
     - Order free. The reads of one SB may be interleaved with those of
       neighbouring SBs of the same or other sessions.
   * - M15
     - Fault that halts a session or kills its jobs, taken while a
       descriptor fetch of the same session is in flight
     - A fetch that completed before the fault was taken is admitted and its
       job completes with FLUSHED. Otherwise the fetch is discarded, HEAD
       does not count it, and the descriptor is fetched again after RESUME
       (section 9.2).

11 Reset
========

11.1 Global reset
-----------------

``rst_ni`` resets the whole block. It is asserted asynchronously and
released through a synchronizer, so the block leaves reset on the third
rising edge of ``clk_i`` after ``rst_ni`` rises. While it is in reset
the block drives the outputs below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Output
     - Value during reset
   * - ``apb_pready_o``
     - 0
   * - ``apb_pslverr_o``, ``apb_prdata_o``
     - 0
   * - Every AXI VALID and READY output
     - 0
   * - ``irq_o``
     - 0

No port accepts a transfer while the block is in reset. An APB access that
starts during reset or in the first cycle after ``rst_ni`` rises is stalled
and completes normally after the block leaves reset, within 8 cycles of
``rst_ni`` rising. No AXI VALID is raised before the block leaves reset. After
reset every register holds its reset value, every session is IDLE, and
memory holds what was written before.

``rst_ni`` is also the reset of the AXI interface. The interconnect and the
memory must be reset with the block, as AXI4 requires of an interface reset.
Transactions outstanding at the reset are abandoned, and a write without a
response may or may not have landed.

11.2 Reset of the block alone
-----------------------------

To reset the block while the memory and interconnect keep running, software
sets CTRL.QUIESCE, waits for STATUS.IDLE, makes sure that no APB access to
the block is in progress, and then asserts ``rst_ni``. No transaction is
then outstanding. Asserting ``rst_ni`` while IDLE is 0 without resetting the
memory side as well breaks the AXI protocol and is not supported.

11.3 Session reset
------------------

A session reset (CMD.RESET) is given in section 9.4. It resets no port and
never stalls an APB access.

12 Performance targets
======================

The following targets are those of the requirements. They are checked by the
top-level tests. The AXI memory of those tests returns read data after a
latency drawn uniformly from 100 to 400 cycles and applies random
backpressure.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Target
     - Value
     - Conditions and measure
   * - Clock
     - 533 MHz on ASAP7
     - One clock domain
   * - SB search rate
     - At most 4,387 cycles per SB-reference on average
     - One session, 640×360 sequences at 8 and 10 bits, one and three
       references, every family, with RECT clear and with RECT set. The
       measure is the cycles from the first DOORBELL write to the last
       completion, divided by the SB searches with SEARCH_EN, for each of
       the two sets of jobs.
   * - VoD share
     - Within 3% of the weighted share
     - Eight backlogged VoD sessions weighted 1, 1, 2, 2, 4, 4, 8, 8 and one
       live session capped at 25% (CAP = 0x40), over 2,000 SB searches. For
       session i with n_i of the N VoD SB searches, the check is
       ``|n_i / N − w_i / Σw| ≤ 0.03 × w_i / Σw``.
   * - Live share
     - Its demand up to its cap, no more
     - Same load, with DEPTH at least 1 + CAP / 32 (3 for CAP = 0x40). Over
       the same N_all SB searches the live session gets
       n_live ≤ CAP / 256 × N_all + DEPTH, and all of its demand when that is
       smaller.
   * - Live start
     - Section 8.6
     - Same load, for every live quantum
   * - Isolation
     - Records of the other sessions byte-identical, their throughput within
       5%
     - Against a run without the rogue session, which issues out-of-window
       references and corrupt descriptors, takes SLVERR and is aborted mid
       frame. Throughput is the other sessions' SB searches per cycle from
       the first DOORBELL to their last completion, with the other sessions
       at WEIGHT 8 and the rogue at WEIGHT 1. The rogue halts with the right
       code, and no beat leaves its windows.
   * - Search quality
     - Mean SAD within 4% of an exhaustive search
     - The model's exhaustive search evaluates every full-pel vector within
       ±64 × ±32 for each partition and then the three fractional steps of
       section 6.7 around the partition's own best, rectangles included.
       For a RECT job the target holds for the squares, for the rectangles
       alone and for all 169 partitions. Sequences that miss are listed.
