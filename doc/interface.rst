===========================================
Duddon-BSC Block-Sorting Compression Engine
===========================================

Interface Specification
=======================

1. Overview
===========

The engine dbs_top is seen by the system through three port groups: an
AXI4-Lite slave for its registers, an AXI4 master for every memory access, and
a level interrupt. Software places descriptors in a ring in memory, advances the
producer index, and receives one completion entry per job in a second ring. The
format of the output streams and the scratch layout are given in the functional
specification (specification.rst).

2. Ports
========

2.1 Parameters
--------------

The top has the parameters of the following table.

.. table:: Parameters

   =========  =======  ==============================================
   Name       Default  Meaning
   =========  =======  ==============================================
   ADDR_W     48       AXI4 address width, 32 to 48
   ID_W       4        AXI4 ID width, at least 4
   =========  =======  ==============================================

The engine computes addresses with 48 bits and issues none at or above
2^ADDR_W. The base registers hold no bit at or above ADDR_W (section 3.2), and
a job whose source, destination or scratch range reaches 2^ADDR_W completes
INVALID without running (functional specification, section 8).

2.2 Port list
-------------

The ports are listed in the following table. Every port is sampled or driven on
the rising edge of i_clk.

.. table:: Ports

   ======================  =====  ======  ==========================================
   Port                    Dir    Width   Use
   ======================  =====  ======  ==========================================
   i_clk                   in     1       Clock
   i_rst_n                 in     1       Synchronous reset, active low
   i_s_axil_awvalid        in     1       Register write address valid
   o_s_axil_awready        out    1       Register write address ready
   i_s_axil_awaddr         in     12      Register write byte address
   i_s_axil_awprot         in     3       Ignored
   i_s_axil_wvalid         in     1       Register write data valid
   o_s_axil_wready         out    1       Register write data ready
   i_s_axil_wdata          in     32      Register write data
   i_s_axil_wstrb          in     4       Register write byte strobes
   o_s_axil_bvalid         out    1       Register write response valid
   i_s_axil_bready         in     1       Register write response ready
   o_s_axil_bresp          out    2       Register write response
   i_s_axil_arvalid        in     1       Register read address valid
   o_s_axil_arready        out    1       Register read address ready
   i_s_axil_araddr         in     12      Register read byte address
   i_s_axil_arprot         in     3       Ignored
   o_s_axil_rvalid         out    1       Register read data valid
   i_s_axil_rready         in     1       Register read data ready
   o_s_axil_rdata          out    32      Register read data
   o_s_axil_rresp          out    2       Register read response
   o_m_axi_awvalid         out    1       Write address valid
   i_m_axi_awready         in     1       Write address ready
   o_m_axi_awid            out    ID_W    Write ID
   o_m_axi_awaddr          out    ADDR_W  Write address, 32-byte aligned
   o_m_axi_awlen           out    8       Beats minus one, 0 to 3
   o_m_axi_awsize          out    3       Always 5 (32 bytes)
   o_m_axi_awburst         out    2       Always 1 (INCR)
   o_m_axi_awlock          out    1       Always 0
   o_m_axi_awcache         out    4       Always 4'b0011
   o_m_axi_awprot          out    3       Always 0
   o_m_axi_awqos           out    4       Always 0
   o_m_axi_wvalid          out    1       Write data valid
   i_m_axi_wready          in     1       Write data ready
   o_m_axi_wdata           out    256     Write data
   o_m_axi_wstrb           out    32      Write strobes
   o_m_axi_wlast           out    1       Last beat of the burst
   i_m_axi_bvalid          in     1       Write response valid
   o_m_axi_bready          out    1       Write response ready
   i_m_axi_bid             in     ID_W    Write response ID
   i_m_axi_bresp           in     2       Write response
   o_m_axi_arvalid         out    1       Read address valid
   i_m_axi_arready         in     1       Read address ready
   o_m_axi_arid            out    ID_W    Read ID
   o_m_axi_araddr          out    ADDR_W  Read address, 32-byte aligned
   o_m_axi_arlen           out    8       Beats minus one, 0 to 15
   o_m_axi_arsize          out    3       Always 5 (32 bytes)
   o_m_axi_arburst         out    2       Always 1 (INCR)
   o_m_axi_arlock          out    1       Always 0
   o_m_axi_arcache         out    4       Always 4'b0011
   o_m_axi_arprot          out    3       Always 0
   o_m_axi_arqos           out    4       Always 0
   i_m_axi_rvalid          in     1       Read data valid
   o_m_axi_rready          out    1       Read data ready
   i_m_axi_rid             in     ID_W    Read ID
   i_m_axi_rdata           in     256     Read data
   i_m_axi_rresp           in     2       Read response
   i_m_axi_rlast           in     1       Last beat of the burst
   o_irq                   out    1       Interrupt, active high level
   ======================  =====  ======  ==========================================

2.3 Memory traffic
------------------

Every burst is INCR with 32-byte beats. A read burst never crosses a 512-byte
address boundary, so it has at most 16 beats. Reads of a source cover only the
32-byte beats that hold bytes of [src, src + length). A write burst lies inside
one 128-byte aligned line, so it has at most 4 beats, and its strobes mark the
bytes written. Reads use IDs 0 to 9 and writes use IDs 0 to 9, one ID per
internal stream, so the responses of one stream return in order. At most 16
read bursts and 64 write bursts are outstanding. o_m_axi_rready and
o_m_axi_bready are 1 outside reset and 0 in it (section 6).

The memory may interleave the beats of read bursts with different IDs and may
return the responses of different IDs in any order. The engine raises AWVALID
and WVALID without waiting for AWREADY or WREADY, so the memory can take write
data before or after its address.

The read IDs and write IDs are assigned as given in the following table.

.. table:: AXI IDs

   ====  =================================  ======================================
   ID    Read stream                        Write stream
   ====  =================================  ======================================
   0-3   Sort lanes 0 to 3                  Sort lanes 0 to 3
   4-7   Coding lanes 0 to 3 (L buffer)     Coding lanes 0 to 3 (substreams)
   8     Substream copy                     Stream writer (headers, copies)
   9     Descriptor fetch                   Completion entries
   ====  =================================  ======================================

Two write bursts can address one 128-byte line with disjoint strobes, for
example where two sub-buckets of a pass meet. Their order is free, and the
memory must merge them by their strobes.

3. Registers
============

3.1 Access
----------

Registers are 32 bits wide at 32-bit aligned addresses, and address bits 1:0
are ignored. Write and read channels are independent. A write is performed
when both its address and its data have been received, in either order, and
the strobes select the bytes written. The port can take the data of a write
before its address. A read and a write that are accepted in the same cycle are ordered
with the read first. The read returns every register as it was before the
write, including a side effect of the write on another register (for example
IRQ_STATUS.INDEX_ERR set by a rejected CQ_CONS write). A read of an unmapped
address returns zero with SLVERR, and a write to one is dropped with SLVERR.
Writes to read-only registers are dropped with OKAY. A read of the write-only
ABORT register returns zero with OKAY.

3.2 Register map
----------------

The registers are listed in the following table. Reset values are given in
hexadecimal, and fields not listed read as zero.

.. table:: Register map

   ======  ===============  ======  ==========  ============================================
   Offset  Name             Access  Reset       Fields
   ======  ===============  ======  ==========  ============================================
   0x000   ID               RO      0x44425343  Block identifier
   0x004   VERSION          RO      0x00010000  Major version in bits 31:16
   0x008   CTRL             RW      0x00000000  0 ENABLE, 1 HALT, 2 HALT_ABORT
   0x00C   STATUS           RO      0x00000001  0 IDLE, 1 HALTED, 2 FATAL, 3 BUSY
   0x010   IRQ_ENABLE       RW      0x00000000  One enable per IRQ_STATUS bit
   0x014   IRQ_STATUS       W1C     0x00000000  0 DONE, 1 ERROR, 2 FATAL, 3 INDEX_ERR, 4 IDLE
   0x018   DQ_BASE_LO       RW      0x00000000  Descriptor ring base, bits 31:11
   0x01C   DQ_BASE_HI       RW      0x00000000  Descriptor ring base, bits ADDR_W-1:32
   0x020   CQ_BASE_LO       RW      0x00000000  Completion ring base, bits 31:10
   0x024   CQ_BASE_HI       RW      0x00000000  Completion ring base, bits ADDR_W-1:32
   0x028   DQ_PROD          RW      0x00000000  Descriptor producer index, bits 15:0
   0x02C   DQ_CONS          RO      0x00000000  Descriptor consumer index, bits 15:0
   0x030   CQ_PROD          RO      0x00000000  Completion producer index, bits 15:0
   0x034   CQ_CONS          RW      0x00000000  Completion consumer index, bits 15:0
   0x038   SCRATCH_BASE_LO  RW      0x00000000  Scratch base, bits 31:12
   0x03C   SCRATCH_BASE_HI  RW      0x00000000  Scratch base, bits ADDR_W-1:32
   0x040   SCRATCH_SIZE     RW      0x00000000  Scratch size in bytes, bits 31:12
   0x044   SCRATCH_BLOCK    RW      0x00000000  Largest block size code, bits 3:0
   0x048   ABORT            WO      0x00000000  Ring index of the job to abort, bits 15:0
   0x04C   ERR_INDEX        RO      0x00000000  Ring index of the last failed job, bits 15:0
   0x050   ERR_ADDR_LO      RO      0x00000000  Address of the last error response, bits 31:0
   0x054   ERR_ADDR_HI      RO      0x00000000  Address of the last error response, bits 47:32
   0x058   ERR_INFO         RO      0x00000000  1:0 response, 2 write, 3 ring access, 31 valid
   0x05C   SORT_CYCLES      RO      0x00000000  Transform cycles of the last sorted block
   0x060   CODE_CYCLES      RO      0x00000000  Coding cycles of the last coded block
   ======  ===============  ======  ==========  ============================================

Address bits outside the stated field of a base register are ignored on write
and read as zero. The descriptor ring is therefore 2 KiB aligned, the completion
ring 1 KiB aligned and the scratch area 4 KiB aligned, and every base lies below
2^ADDR_W. With ADDR_W = 32 the three HI registers always read as zero.

3.3 Control and status
----------------------

The engine fetches descriptors and starts jobs only while ENABLE is 1 and HALT
is 0. Setting HALT stops the engine from starting new jobs, and jobs already in
the engine run to their completion. Clearing HALT resumes the queue. Clearing
ENABLE acts as HALT without abort.

HALT_ABORT acts as a level. In every cycle in which HALT and HALT_ABORT are both
1, every job in the engine whose completion is not yet due is aborted as by the
ABORT register. Setting HALT_ABORT after HALT therefore aborts the jobs that are
still running at that time. HALT_ABORT has no effect while HALT is 0.

The bits of STATUS are defined by the following table.

.. table:: STATUS bits

   ===  ========  ================================================================
   Bit  Name      Meaning
   ===  ========  ================================================================
   0    IDLE      No job in the engine, no ring access and no AXI transaction in
                  flight
   1    HALTED    HALT is 1 and IDLE is 1
   2    FATAL     A descriptor fetch or completion write failed. The queue has
                  stopped and only a reset restarts it.
   3    BUSY      The complement of IDLE
   ===  ========  ================================================================

While ENABLE is 1 and HALT and FATAL are 0, IDLE also reads 0 when descriptors
have been posted that are not yet fetched or handed over. A read accepted in the
cycle after the write of DQ_PROD or CTRL that posts them or lets them run
returns IDLE 0. HALTED and the IDLE interrupt event follow the HALT bit only,
and the event needs IDLE to rise, so setting HALT on an engine that is already
idle raises no event.

The queue fetches up to four descriptors beyond the jobs in the engine, so
(DQ_CONS - CQ_PROD) mod 2^16 never exceeds 8. While HALT is 1, descriptors
already fetched (DQ_CONS has passed them) wait in the queue. They do not hold
IDLE low, HALT_ABORT does not abort them, they run when HALT is cleared, and a
reset loses them without a completion. A job that the queue had already offered
to the scheduler when HALT was set is still taken.

Once FATAL is set, the queue fetches no further descriptor and hands no further
job to the scheduler. Descriptors already fetched are dropped without a
completion, and so is a job that the queue had offered to the scheduler and that
was not yet taken. Read bursts of a fetch that was under way can still be
issued, and their data is dropped. DQ_CONS keeps the value that it has when
FATAL is set. It counts only descriptors read without error before FATAL, and
therefore stops at or before the first descriptor of a read burst that failed.

Jobs already in the engine (at most four) run to their end, but their
completions are dropped. No completion entry is written for them, CQ_PROD keeps
the value that it has when FATAL is set, and no DONE or ERROR event follows the
FATAL event. Error responses to the accesses of these jobs still write the ERR
registers. Completion writes that had already started when FATAL was set still
finish, so up to four ring entries from CQ_PROD onward can change, but CQ_PROD
does not count them. ABORT and HALT_ABORT still stop the jobs in the engine. An
abort of any other job has no effect.

IDLE rises again once the jobs in the engine have ended and every AXI
transaction has its response. The wait is therefore at most the time that those
jobs need to finish, and posted or fetched descriptors do not extend it. Once
IDLE is 1, the reset that restarts the queue can be applied to the engine alone
(section 6).

SCRATCH_BASE_LO, SCRATCH_BASE_HI, SCRATCH_SIZE, SCRATCH_BLOCK, DQ_BASE_LO,
DQ_BASE_HI, CQ_BASE_LO and CQ_BASE_HI can be written only while IDLE is 1.
Writes at other times are dropped with OKAY, so the layout never changes under
a running job.

ERR_INDEX, ERR_ADDR and ERR_INFO are written on every error response. ERR_ADDR
holds the address of the first beat of the failed burst as issued on AR or AW,
and its bits 4:0 read 0. A read burst with one or more error beats gives one
report, after its last beat, and the response field of ERR_INFO is taken from
its first error beat. ERR_INDEX is not defined when ERR_INFO bit 3 is set,
because a ring access belongs to no job.

An error response reaches the ERR registers, and an error response on a ring
stream reaches FATAL, no later than the cycle in which IDLE rises. A read
accepted in a cycle in which IDLE is 1 therefore finds the ERR registers and
FATAL written for every error response that the engine has taken.

SORT_CYCLES is written when a block's sort ends with its result, and
CODE_CYCLES when all four coding lanes of a block have returned their
substreams and the coded block fits its space (its header and all four
substreams end within the capacity), each as one 32-bit value. A sort or a
coding that is stopped (by an error, an abort or an overflow of any lane or of
the stream) leaves its register unchanged. A read in the same cycle as an
update returns either the whole old or the whole new value.

SORT_CYCLES holds the transform time of the block as defined in specification
section 2.7. CODE_CYCLES counts the cycles from the one in which the four coding
lanes are given the block up to and including the one in which the last of
their four results is taken. Neither count includes the copy of substreams 1 to
3 or the block header write. The lanes issue their first read on IDs 4 to 7 a
few cycles after they are given the block, and a lane's result is taken at the
earliest in the cycle after its last write response. While no other stream
reads and the memory accepts every request at once, CODE_CYCLES therefore
exceeds the span from the block's first AR handshake on IDs 4 to 7 to its last
B handshake on those IDs, both counted, by 2 to 16 cycles.

An error response to a read or write of a block's sort or coding always stops
that sort or coding, whatever the response's timing. So does an error response
to any other access of the same job that arrives no later than the last write
response of the sort (IDs 0 to 3) or of the coding (IDs 4 to 7). An error
therefore leaves SORT_CYCLES and CODE_CYCLES unchanged for every sort and
coding that it stops. A sort or coding that ended before the error keeps the
value it wrote. Note that this can be the sort of the next block of the same
job, which runs beside the coding of the block whose access failed. For an
error response that arrives after that last write response, and for an abort,
the order is free, and the register is either unchanged or written. An error
response on the ring streams (ID 9) sets FATAL and the ERR registers and never
changes the status of a job.

The ERR registers are written in the order in which the engine reports its
error responses. For a read and a write error response in the same cycle, or
close together, that order is free, and the ERR registers end with either.

The end marker is checked only after the last block of the job has been coded.
After a job whose last block fits its space and whose end marker does not, the
job completes with OVERFLOW and CODE_CYCLES holds the coding cycles of that
last block.

3.4 Interrupt
-------------

o_irq is 1 while any bit of IRQ_STATUS is 1 with its IRQ_ENABLE bit set. The
status bits are set by the events of the following table, whether or not they
are enabled, and are cleared by writing 1.

.. table:: Interrupt events

   ===  =========  ==============================================================
   Bit  Name       Set when
   ===  =========  ==============================================================
   0    DONE       A completion entry with the descriptor's interrupt flag is
                   written and its write response has returned
   1    ERROR      A completion entry with a status other than OK is written
                   and its write response has returned, whatever the
                   descriptor's interrupt flag
   2    FATAL      A descriptor fetch or completion write returned an error
   3    INDEX_ERR  A write to DQ_PROD or CQ_CONS was rejected
   4    IDLE       The engine became idle while HALT was 1
   ===  =========  ==============================================================

An event in cycle t, and a write to IRQ_STATUS or IRQ_ENABLE that is performed
in cycle t (the cycle in which the later of its address and data is accepted),
take effect at the end of that cycle. A read accepted in cycle t + 1 returns the
new value. o_irq is driven by a register and shows the new value in cycle t + 1
as well. In every cycle, o_irq is therefore 1 exactly when a read accepted in
that cycle would return IRQ_STATUS and IRQ_ENABLE with a bit set in both, and it
has the same delay for setting and for clearing.

When a write of 1 to a bit and a new event for that bit fall in the same cycle,
the event wins and the bit stays 1.

4. Rings
========

4.1 Indices
-----------

The ring indices are 16-bit counters that wrap from 65,535 to 0. An index i
refers to entry i mod 64 of its ring. The descriptor ring holds the descriptors
from DQ_CONS up to DQ_PROD - 1, and the completion ring holds the unread
completions from CQ_CONS up to CQ_PROD - 1, all taken modulo 2^16.

Software writes DQ_PROD after it has written the descriptors. A write of a
value v to DQ_PROD is accepted when (v - DQ_CONS) mod 2^16 is at most 64 and
not less than (DQ_PROD - DQ_CONS) mod 2^16. Any other value, such as one that
laps the consumer, is rejected. The write is answered with OKAY, the register
keeps its value and INDEX_ERR is set. DQ_CONS advances when a descriptor has
been read into the engine, and the host can then reuse its entry.

Software writes CQ_CONS after it has read completions. A write of v is accepted
when (CQ_PROD - v) mod 2^16 is at most (CQ_PROD - CQ_CONS) mod 2^16, and is
otherwise rejected as above. The completion ring is full when
(CQ_PROD - CQ_CONS) mod 2^16 is 64. While it is full the engine holds the next
completion and does not write it. Jobs behind it can keep running until their
own completions are due. A job whose completion is held is still in the engine,
so IDLE and HALTED stay 0 until a write of CQ_CONS frees an entry.

A write to DQ_PROD while a descriptor fetch is in flight takes effect at once.
The fetch in flight finishes, and the new descriptors are fetched after it in
ring order. No descriptor is fetched twice or skipped.

4.2 Descriptor
--------------

A descriptor is 32 bytes, laid out as given in the following table.

.. table:: Descriptor

   ======  =====  ==============================================================
   Offset  Bytes  Field
   ======  =====  ==============================================================
   0       8      Source address
   8       8      Destination address
   16      4      Length in bytes
   20      4      Destination capacity in bytes
   24      1      Order k, 1 to 8
   25      1      Block size code, block size 1024 << code, 0 to 14
   26      1      Flags: bit 0 second-chance move-to-front, bit 1 interrupt
   27      1      Zero
   28      4      Tag, returned in the completion
   ======  =====  ==============================================================

The source and destination can have any byte alignment. Flag bits 7 to 2 and
byte 27 are ignored, so a descriptor with any of them set runs as if they were
zero.

4.3 Completion
--------------

A completion entry is 16 bytes, laid out as given in the following table.
Completions are written in ring order, and the completion of descriptor i is
written to entry i mod 64 of the completion ring.

.. table:: Completion entry

   ======  =====  ==============================================================
   Offset  Bytes  Field
   ======  =====  ==============================================================
   0       4      Tag of the descriptor
   4       1      Status code (specification section 8)
   5       3      Zero
   8       4      Output length in bytes, zero unless the status is OK
   12      4      Zero
   ======  =====  ==============================================================

A completion is written only after every memory write of its job has its
response, and CQ_PROD advances after the completion's own write response.

5. Abort
========

A write of index i to ABORT acts on the job of descriptor i, as given in the
following table.

.. table:: Abort outcomes

   ===========================================  ==========================================
   State of job i                               Outcome
   ===========================================  ==========================================
   Posted or fetched, not yet in the engine     Completes ABORTED without running, also
                                                when its descriptor is invalid
   In the engine, completion not yet due        Stops and drains, completes ABORTED
   Completion due or written                    Ignored, the completion keeps its status
   Outside DQ_CONS to DQ_PROD and not in use    Ignored
   ===========================================  ==========================================

The first cause that stops a job sets its status. An error response counts from
the cycle in which it reaches the ERR registers, so an abort written after they
show it leaves MEM_ERROR.

A fetched descriptor waits in the queue until its job enters the engine. Job i
enters the engine once the jobs before it have entered, its descriptor has been
fetched, (i - CQ_PROD) mod 2^16 is less than 4, ENABLE is 1 and HALT and FATAL
are 0. The engine therefore holds at most four jobs. A job aborted before it
enters the engine reads nothing of its source and writes nothing to its
destination.

A job's completion is due once every write of the job has its response and the
engine has taken the results of the units that worked on it, a few cycles after
the last write response. An abort that arrives before that gives ABORTED,
unless another cause has already stopped the job, and one that arrives later is
ignored, so the host reads either ABORTED or the job's own status, never a mix.
An error response that arrives for an aborted job does not change its status.
The bytes of ABORT without a write strobe keep the index of the previous ABORT
write, and a write without any strobe aborts nothing.

6. Reset
========

i_rst_n resets the whole engine. While it is 0, the outputs of the following
table are held at 0 from the cycle that the table gives, so no port accepts or
starts a transfer. The first cycle of reset is the one that ends with the first
clock edge at which i_rst_n is 0. The other outputs have no meaning in reset.

.. table:: Outputs held at 0 in reset

   ==================  =================  ======================
   Output              Port               Held at 0 from
   ==================  =================  ======================
   o_s_axil_awready    AXI4-Lite slave    First cycle of reset
   o_s_axil_wready     AXI4-Lite slave    First cycle of reset
   o_s_axil_arready    AXI4-Lite slave    First cycle of reset
   o_s_axil_bvalid     AXI4-Lite slave    First cycle of reset
   o_s_axil_rvalid     AXI4-Lite slave    First cycle of reset
   o_m_axi_awvalid     AXI4 master        First cycle of reset
   o_m_axi_wvalid      AXI4 master        First cycle of reset
   o_m_axi_arvalid     AXI4 master        First cycle of reset
   o_m_axi_rready      AXI4 master        First cycle of reset
   o_m_axi_bready      AXI4 master        First cycle of reset
   o_irq               Interrupt          Second cycle of reset
   ==================  =================  ======================

In the first cycle after reset, the one that follows the first clock edge at
which i_rst_n is 1, the slave accepts a register access. Every register
returns to its reset value, the rings restart at index zero and any job in the
engine is lost without a completion.

AXI4 has no way to abandon a write burst halfway, and a read issued before a
reset can still return after it. A reset of the engine alone is therefore
allowed only while STATUS.IDLE is 1, for example after a halt, and while no
register access is open on the AXI4-Lite port. A write response or read data
that the slave owes when i_rst_n falls is not given after the reset. A reset in
mid-traffic must be applied to the engine and to its port of the memory fabric
together, so that the fabric drops the engine's outstanding transactions, and
a reset during a register access must be applied to the AXI4-Lite peer as
well.

After reset the engine clears its histogram RAMs in 256 cycles before it accepts
a block. Register accesses are served during that time.

7. Clock and Port Timing
========================

The engine has one clock, i_clk, and runs at 360 MHz (2,780 ps). Both AXI
peers and the source of i_rst_n must be registers clocked from the same clock
tree as the engine, with a clock skew to the engine's registers below 100 ps.
The budget of every port is given in the following table, in picoseconds from
the clock edge at the engine's registers.

.. table:: Port timing at 2,780 ps

   ======================  =====================  ==============================
   Figure                  Value                  Meaning
   ======================  =====================  ==============================
   Input, latest           834 (30 % of period)   peer's clock-to-output and route
   Input, earliest         -80                    peer's clock-to-output less skew
   Output, setup           834 (30 % of period)   route and peer's setup time
   Output, hold            120                    peer's hold time and skew
   Input drive             BUFx2 of ASAP7         peer's output stage
   Output load             4 fF                   one register input and a route
   ======================  =====================  ==============================

The earliest input time is that of a flip-flop or latch peer of the ASAP7 RVT
library with no route at the BC corner (21 ps clock-to-output at the least)
whose clock leads by the whole skew. The output hold covers a peer hold time of
up to 20 ps, which holds for a clock transition of up to 55 ps at the peer,
plus that skew. These figures are the port delays of syn/constraint.sdc,
which times each unit against the clock at one of its own registers.

The ten handshake outputs that are held at 0 from the first cycle of reset
(section 6) are gated by i_rst_n, so a change of i_rst_n reaches them through
one gate. That path cannot meet the earliest input time and the output hold
together, because it must take the 200 ps between them and one gate takes
about 20 ps at BC, so the integrator must add its hold delay at the top level.
