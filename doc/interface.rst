Interface specification
=======================

Mizzen-LDPC is one synchronous block with one clock (``clk``) and one active-low
asynchronous reset (``rst_n``), deasserted synchronously outside the block.
Software posts jobs on descriptor rings in memory, uplink LLRs arrive on an
AXI4-Stream port, and every other transfer uses one 512-bit AXI4 master. This
document gives what is seen at the ports, in the registers and in memory. The
field positions and codes are also in ``rtl/include/mz_defs.vh`` and
``sw/mz_ldpc_regs.h``, which must agree with this text.

Numbers are decimal unless written with ``0x``. Bit 0 is the least significant
bit. Memory is little-endian: byte ``b`` of a 64-byte beat is ``DATA[8b+7:8b]``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``NUM_ENGINES``
     - 1 to 4
     - 2
     - decoder engines
   * - ``LANES``
     - 96, 192, 384
     - 384
     - lanes of each engine
   * - ``LLR_W``
     - 6 to 8
     - 8
     - width an ingress LLR is saturated to
   * - ``HARQ_W``
     - 6 to 8
     - 8
     - width of stored and combined LLRs
   * - ``JOBS_PER_QUEUE``
     - 2 to 8
     - 4
     - job-table slots of each queue

The APP width is ``HARQ_W + 2``. A check message has a sign and a magnitude
of ``HARQ_W - 1`` bits.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock, 384 MHz in the reference flow
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_llr_tvalid``, ``_tready``
     - in, out
     - 1
     - LLR ingress handshake
   * - ``s_axis_llr_tdata``
     - in
     - 512
     - 64 LLRs of 8 bits, two's complement
   * - ``s_axis_llr_tuser``
     - in
     - 8
     - job tag, the same on every beat of a packet
   * - ``s_axis_llr_tlast``
     - in
     - 1
     - last beat of a code block
   * - ``m_axi_aw*``
     - out/in
     - 
     - ``awvalid``, ``awready``, ``awid[3:0]``, ``awaddr[63:0]``,
       ``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``, ``awcache[3:0]``,
       ``awprot[2:0]``
   * - ``m_axi_w*``
     - out/in
     - 
     - ``wvalid``, ``wready``, ``wdata[511:0]``, ``wstrb[63:0]``, ``wlast``
   * - ``m_axi_b*``
     - in/out
     - 
     - ``bvalid``, ``bready``, ``bid[3:0]``, ``bresp[1:0]``
   * - ``m_axi_ar*``
     - out/in
     - 
     - ``arvalid``, ``arready``, ``arid[3:0]``, ``araddr[63:0]``,
       ``arlen[7:0]``, ``arsize[2:0]``, ``arburst[1:0]``, ``arcache[3:0]``,
       ``arprot[2:0]``
   * - ``m_axi_r*``
     - in/out
     - 
     - ``rvalid``, ``rready``, ``rid[3:0]``, ``rdata[511:0]``, ``rresp[1:0]``,
       ``rlast``
   * - ``s_axil_aw*``, ``_w*``, ``_b*``
     - 
     - 
     - ``awvalid``, ``awready``, ``awaddr[11:0]``, ``awprot[2:0]``,
       ``wvalid``, ``wready``, ``wdata[31:0]``, ``wstrb[3:0]``, ``bvalid``,
       ``bready``, ``bresp[1:0]``
   * - ``s_axil_ar*``, ``_r*``
     - 
     - 
     - ``arvalid``, ``arready``, ``araddr[11:0]``, ``arprot[2:0]``,
       ``rvalid``, ``rready``, ``rdata[31:0]``, ``rresp[1:0]``
   * - ``irq``
     - out
     - 8
     - level interrupt of each completion ring

AXI4 master
~~~~~~~~~~~

Every burst is INCR with ``AxSIZE`` = 6 (64-byte beats), starts on a 64-byte
boundary, has at most 64 beats and never crosses a 4 KB boundary.
``AxCACHE`` is 0b0011 and ``AxPROT`` is 0. At most 32 read bursts and 16 write
bursts are outstanding. Read data of different IDs may be interleaved by the
slave, and the block accepts any interleaving. Read IDs and write IDs are:

.. list-table::
   :header-rows: 1

   * - ID
     - Reads
     - Writes
   * - 0 to 7
     - 0 descriptor fetch, 1 HARQ prefetch, 2 encoder input
     - queue ``q`` uses ID ``q`` for its decoded data, soft output, CB
       status, CBG context, encoder output and completion records
   * - 8
     - 
     - HARQ write-back

Each read client is held below the limit of 32 by its own buffers, so the
block never has more than 27 read bursts outstanding. Software and the SoC
can rely on these caps, whatever the parameters:

.. list-table::
   :header-rows: 1

   * - ID
     - Client
     - Read bursts outstanding
     - Held by
   * - 0
     - descriptor fetch and CBG context reads
     - at most 4
     - four fetches of one beat in flight
   * - 1
     - HARQ prefetch
     - at most 13
     - a 256-beat prefetch buffer, filled one block at a time in requests of
       32 beats (the last one shorter). The beats in flight span at most
       nine requests and four 4 KB boundaries
   * - 2
     - encoder input
     - at most 10
     - one read per code block, for at most five blocks (four queued in the
       loader and one loading), each split at most once at 4 KB

A response of SLVERR or DECERR is an error. What an error does is given under
Errors.

AXI4-Lite slave
~~~~~~~~~~~~~~~

Registers are 32 bits wide at 4-byte aligned offsets. Writes honour ``WSTRB``
per byte. A read of an unmapped offset returns 0, and a write to one is
ignored, both with OKAY. Every response is OKAY except that of a refused ring
base, ``CQ_TAIL`` or ``CQ_SIZE`` write (see Queue registers), which is SLVERR.
The slave serves one transaction at a time. When a read and a write arrive in
the same cycle the write is served first.

Register map
------------

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D5A4C44
   * - 0x004
     - ``CAPS``
     - RO
     - [3:0] ``NUM_ENGINES``, [7:4] ``LANES``/96, [11:8] ``LLR_W``,
       [15:12] ``HARQ_W``, [19:16] ``JOBS_PER_QUEUE``, [20] encoder present
       (1 in every build)
   * - 0x008
     - ``CTRL``
     - RW
     - [0] ``STOP``
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] ``IDLE``, [1] ``HELD`` (an ingress packet is held), [2] ``CLOSED``
       (the ingress is closed by ``STOP``), [15:8] ``HELD_TAG``
   * - 0x010
     - ``CMD``
     - WO
     - [0] ``DISCARD`` the held packet, [1] ``DRAIN_CLEAR`` the drain entry
       given in [10:8]
   * - 0x014
     - ``ERR``
     - W1C
     - [7:0] queue halted (read only copy), [8] HARQ read error seen,
       [9] HARQ write error seen, [10] data, status or encoder output write
       error seen (soft output writes included), [11] encoder input read
       error seen
   * - 0x018
     - ``DRAIN``
     - RO
     - [7:0] valid bit of each drain entry
   * - 0x020
     - ``CNT_JOBS``
     - RW
     - completion records whose OKAY response moved ``CQ_TAIL``
   * - 0x024
     - ``CNT_CBS``
     - RW
     - code blocks that issued a CB status record
   * - 0x028
     - ``CNT_CB_FAIL``
     - RW
     - of those, the ones that did not pass
   * - 0x02C
     - ``CNT_AXI_ERR``
     - RW
     - error responses on the AXI4 master, one per R beat and one per B
       response with SLVERR or DECERR
   * - 0x040 + 4i
     - ``DRAIN_TAG[i]``
     - RO
     - [7:0] tag, [31:16] packets still due (0xFFFF: until cleared)

Counters wrap at 2^32, reset to zero and are cleared by any write.

Queue registers
~~~~~~~~~~~~~~~

Queue ``q`` (0 to 7) has its registers at 0x100 + 0x40q.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00, 0x04
     - ``SQ_BASE_LO``, ``_HI``
     - RW
     - submission ring address, 64-byte aligned
   * - 0x08
     - ``SQ_SIZE``
     - RW
     - entries in the ring, 2 to 65535
   * - 0x0C
     - ``SQ_HEAD``
     - RW
     - oldest entry whose descriptor beat is not yet taken (hardware
       advances it)
   * - 0x10
     - ``SQ_TAIL``
     - RW
     - one past the last posted entry (software advances it)
   * - 0x14, 0x18
     - ``CQ_BASE_LO``, ``_HI``
     - RW
     - completion ring address, 64-byte aligned
   * - 0x1C
     - ``CQ_SIZE``
     - RW
     - entries in the ring, 2 to 65535
   * - 0x20
     - ``CQ_HEAD``
     - RW
     - next record software will read (software advances it)
   * - 0x24
     - ``CQ_TAIL``
     - RW
     - next record position (hardware advances it)
   * - 0x28
     - ``Q_CTRL``
     - RW
     - [0] ``ENABLE``, [1] ``ABORT``
   * - 0x2C
     - ``Q_STATUS``
     - RO
     - [0] ``HALTED``, [1] ``ABORT_DONE``, [2] ``BUSY`` (a job of the queue
       is in the job table), [3] ``RECORD_OUT`` (a completion record of the
       queue is out), [15:8] error code
   * - 0x30
     - ``IRQ_EN``
     - RW
     - [0] interrupt enable

A write to ``SQ_BASE_LO``, ``SQ_BASE_HI``, ``CQ_BASE_LO`` or ``CQ_BASE_HI``
is taken only while ``ENABLE`` is 0 and ``BUSY`` is 0, halted or not.
Otherwise it is refused with SLVERR and the register keeps its value. Both
bits are those of the cycle in which the write is taken, so a write in the
cycle that the queue's last job leaves the table is refused. A ring whose base
was written is therefore never used at its old address again. Size,
``SQ_HEAD`` and ``CQ_TAIL`` can be written only while ``ENABLE`` is 0 and
either ``BUSY`` is 0 or the queue is halted. Other writes to them are ignored
with OKAY. Setting ``ENABLE`` clears ``HALTED`` and the error code, and the jobs
a halted queue still holds are then completed from the new ``CQ_TAIL``. ``SQ_TAIL`` and
``CQ_HEAD`` can be written at any time, and the hardware sees a new value from
the next cycle. A ring is empty when head equals tail and holds at most
size - 1 entries. Software must keep every index below the size, and the
block does not check it.

The block fetches ahead of ``SQ_HEAD`` on an internal fetch index, which
moves when a descriptor read is requested. ``SQ_HEAD`` passes an entry in the
cycle after that entry's descriptor beat is taken, with an OKAY or an error
response, so every entry before ``SQ_HEAD`` is free for software. A fetch is
in flight from its request until its beat is taken. An ``SQ_HEAD`` or
``SQ_SIZE`` write that the rules above would take is refused with SLVERR
while a fetch of the queue is in flight, and the register keeps its value. A
fetch holds a job-table slot, so this can only happen to a halted queue with
``BUSY`` at 1. A taken ``SQ_HEAD`` write sets the fetch index to the same
value. A halt, ``ABORT`` and ``STOP`` stop new fetches of the queue, and
fetches already in flight run on. Each of their beats is taken, passes
``SQ_HEAD`` and gives a job with its own record, as for any fetched job.
``SQ_HEAD`` therefore ends one past the last entry fetched, which it has
reached once ``BUSY`` is 0, and so once ``ABORT_DONE`` or ``IDLE`` is set.

A ``CQ_TAIL`` or ``CQ_SIZE`` write that these rules would take is refused with
SLVERR while a completion record of the queue is out, and the register keeps
its value. A record is out from the cycle after the block chooses it until
``CQ_TAIL`` moves on its OKAY response or the queue halts with code 2, so the
window closes within 16 cycles of the record's response. The choice comes
before the record's address is offered on the AXI write address channel, and
the record can wait there behind data writes. A ``CQ_TAIL`` or ``CQ_SIZE``
write taken in the cycle in which a record of the queue would be chosen delays
that choice by one cycle, so the room and the record's slot are those of the
written value. The rule is needed because the response advances ``CQ_TAIL`` from
wherever it stands, and a tail written in the window would be moved past a
slot that holds no record. A refused write is retried after ``CQ_TAIL`` is
read again, since a record may have landed at the old position. A queue halted
with code 1 chooses its next record in the cycle after a response.
``RECORD_OUT`` reads 1 in exactly the window in which these writes are
refused, and bits [7:4] of ``Q_STATUS`` read 0.

To place the later records of a queue at a new ``CQ_TAIL``, software clears
``ENABLE`` and then:

1. reads ``CQ_TAIL`` as t and takes in every record before slot t,
2. writes ``CQ_HEAD`` = (t + 1) mod ``CQ_SIZE``, which leaves the ring no
   room while ``CQ_TAIL`` is t, so that no record can be chosen,
3. reads ``Q_STATUS`` until ``RECORD_OUT`` is 0 and then reads ``CQ_TAIL``.

If ``CQ_TAIL`` is still t, no record is out and none can be chosen.
Software writes the new ``CQ_TAIL``, which is taken, then ``CQ_HEAD`` equal
to it, and sets ``ENABLE``. If ``CQ_TAIL`` has moved, records have landed
from slot t on, and software takes them in and starts again at step 1. If
the queue has halted with code 2, the record's write failed and the recovery
of a completion write error below applies. Every pass either ends or takes in
a record, so the procedure ends once the queue's jobs are done. A queue whose
records have all landed reads ``RECORD_OUT`` as 0 at once.

A queue takes no new job while ``ENABLE`` is 0, so once software reads
``ENABLE`` and ``BUSY`` as 0 its base writes are taken until it sets
``ENABLE`` again. A queue halted by a descriptor fetch error still writes the
records of its jobs, and ``BUSY`` falls to 0 when the last one is written.

A queue halted by a completion write error keeps ``CQ_TAIL`` at the entry
that failed. The job of the failed record has left the table, and the records
of the jobs behind it are held. If none is left, ``BUSY`` is 0 and the bases
can be written once ``ENABLE`` is cleared. Otherwise ``BUSY`` stays 1, neither
base can be moved, and software recovers at the same ring. It clears
``ENABLE``, can rewrite ``CQ_TAIL`` and ``CQ_SIZE``, and sets ``ENABLE``
again, which writes the held records from ``CQ_TAIL`` on and resumes
fetching. Setting ``ENABLE`` and ``ABORT`` together writes them with status 3
instead. When ``BUSY`` reads 0 with ``ENABLE`` cleared, the bases can be
written. A reset of the block is the only other way to free the queue.

Queue error codes: 1 descriptor fetch error, 2 completion write error,
3 ring size below 2 at enable.

``irq[q]`` is high while ``IRQ_EN[q]`` is set and either ``CQ_TAIL`` differs
from ``CQ_HEAD`` or the queue is halted.

Descriptor
----------

A descriptor is 64 bytes, fetched from ``SQ_BASE + 64 * index``. Bit positions
below are within the 512-bit beat (byte ``b`` holds bits ``8b+7:8b``).

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 63:0
     - ``HARQ_ADDR``
     - HARQ area of code block 0 (decode)
   * - 127:64
     - ``IN_ADDR``
     - transport block input (encode), soft output (decode with
       ``SOFT_EN``)
   * - 191:128
     - ``OUT_ADDR``
     - decoded transport block (decode) or rate-matched bits (encode)
   * - 255:192
     - ``CBS_ADDR``
     - CB status records (decode)
   * - 257:256
     - ``OP``
     - 0 decode, 1 encode
   * - 258
     - ``BG``
     - 0 base graph 1, 1 base graph 2
   * - 259
     - ``NEW_DATA``
     - ignore the stored HARQ buffer, which is not read
   * - 260
     - ``HARQ_EN``
     - combine with and write back the HARQ buffer
   * - 261
     - ``TERM_EN``
     - early termination by syndrome and CRC
   * - 262
     - ``ED_EN``
     - early-decision mode
   * - 263
     - ``SOFT_EN``
     - write the soft output of every code block at ``IN_ADDR`` (decode)
   * - 271:264
     - ``TAG``
     - ingress job tag (decode)
   * - 279:272
     - ``MAX_ITER``
     - iteration cap, 1 to 255
   * - 287:280
     - ``ED_LIMIT``
     - iterations of the early-decision pass
   * - 296:288
     - ``ZC``
     - lifting size
   * - 297
     - ``HARQ_KEEP``
     - combine with the HARQ buffer but write nothing back (decode, with
       ``HARQ_EN``)
   * - 298
     - ``CBG_EN``
     - code-block-group job (see Code-block groups)
   * - 303:300
     - ``CBG_MAX``
     - N, the most code-block groups of the transport block: 2, 4, 6 or 8
   * - 310:304
     - ``COVER_COLS``
     - leading codeword columns covered by this transmission or the stored
       buffer (decides the decoded rows)
   * - 319:312
     - ``C``
     - code blocks in the transport block, 1 to 255
   * - 335:320
     - ``KP``
     - K', bits of a code block without filler
   * - 351:336
     - ``K``
     - K, bits of a code block with filler
   * - 367:352
     - ``F``
     - filler bits, K - K'
   * - 383:368
     - ``NCB``
     - circular buffer length
   * - 407:384
     - ``TBS``
     - transport block size in bits, a multiple of 8
   * - 415:408
     - ``EA_COUNT``
     - code blocks 0 to ``EA_COUNT`` - 1 use ``EA``, the rest ``EB``
   * - 431:416
     - ``EA``
     - rate-matched length of the first code blocks
   * - 447:432
     - ``EB``
     - rate-matched length of the other code blocks
   * - 451:448
     - ``QM``
     - modulation order, 1, 2, 4, 6 or 8
   * - 453:452
     - ``RV``
     - redundancy version
   * - 458:456
     - ``OFFSET``
     - min-sum offset
   * - 473:464
     - ``T0``
     - early-decision base threshold (APP magnitude)
   * - 487:480
     - ``TD``
     - early-decision threshold step per iteration
   * - 495:488
     - ``CBGTI``
     - groups carried by this transmission, bit m for group m
   * - 511:496
     - ``COOKIE``
     - copied into the completion record

Bits not listed are reserved and must be zero. The block does not check them.

The block checks a descriptor before it touches any data. The first failing
check in the order of the table gives the error code, and the job completes
with status ``DESC_ERR``. Codes 13 to 16 apply only with ``CBG_EN`` set and
are placed between codes 5 and 6, so that check 6 sees a valid group mask.
Let N = 66 ``ZC`` for BG1 and 50 ``ZC`` for BG2, L = 24 when ``C`` > 1 and 0
otherwise, and L_TB = 24 when ``TBS`` > 3824 and 16 otherwise. With
``CBG_EN``, M = min(``CBG_MAX``, ``C``) is the number of code-block groups and
C' the number of code blocks in the groups that ``CBGTI`` carries. Without
``CBG_EN``, C' = ``C``.

.. list-table::
   :header-rows: 1

   * - Code
     - Check
   * - 1
     - ``OP`` is 0 or 1
   * - 2
     - ``ZC`` is one of the 51 lifting sizes
   * - 3
     - ``K`` is 22 ``ZC`` (BG1) or 10 ``ZC`` (BG2)
   * - 4
     - ``KP`` <= ``K`` and ``F`` = ``K`` - ``KP``
   * - 5
     - ``C`` >= 1, ``TBS`` > 0 and a multiple of 8, ``KP`` - L a multiple
       of 8, ``C`` (``KP`` - L) = ``TBS`` + L_TB, and ``KP`` - L >= L_TB
       when ``C`` > 1, so that the transport-block CRC lies in the last
       block alone
   * - 13
     - ``CBG_MAX`` is 2, 4, 6 or 8
   * - 14
     - ``CBGTI`` is not zero
   * - 15
     - ``CBGTI`` has no bit set at M or above
   * - 16
     - ``EA_COUNT`` <= C'
   * - 6
     - ``EA`` and ``EB`` are at least ``QM``, at most 32,768 and multiples
       of ``QM``, and ``EA_COUNT`` <= C'
   * - 7
     - ``QM`` is 1, 2, 4, 6 or 8
   * - 8
     - the four addresses are 64-byte aligned (unused ones included)
   * - 9
     - decode only: no live uplink job and no drain entry has this ``TAG``
       (a decode job is live from its descriptor fetch until the response to
       its completion record, descriptor-error jobs included)
   * - 10
     - ``K`` - 2 ``ZC`` <= ``NCB`` <= N, and ``NCB`` > ``K`` - 2 ``ZC`` when
       ``KP`` <= 2 ``ZC``, so that the circular buffer holds a bit outside
       the filler range
   * - 11
     - decode only: 1 <= ``MAX_ITER``, and ``ED_LIMIT`` >= 1 when ``ED_EN``
       is set
   * - 12
     - decode only: ``HARQ_KEEP`` is set only with ``HARQ_EN``

Completion record
-----------------

Every fetched descriptor gives exactly one 64-byte record, written at
``CQ_BASE + 64 * CQ_TAIL``. Reserved bits are written as zero.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``STATUS``
     - 0 OK, 1 decode failed, 2 descriptor error, 3 aborted, 4 data, soft
       output or status write error, 5 descriptor fetch error, 6 encoder input read error
   * - 15:8
     - ``TAG``
     - from the descriptor
   * - 31:16
     - ``COOKIE``
     - from the descriptor
   * - 47:32
     - ``SQ_INDEX``
     - ring index the descriptor was fetched from
   * - 50:48
     - ``QUEUE``
     - queue number
   * - 63:56
     - ``DESC_ERR``
     - descriptor error code, 0 if none, kept when the job is aborted
   * - 71:64
     - ``NUM_CB``
     - ``C``
   * - 79:72
     - ``CB_PASSED``
     - code blocks that passed
   * - 87:80
     - ``MAX_ITER``
     - largest iteration count of any code block
   * - 88
     - ``TB_CRC_OK``
     - transport block CRC matched
   * - 89
     - ``HARQ_RD_ERR``
     - a HARQ read of the job had an error
   * - 90
     - ``HARQ_WR_ERR``
     - a HARQ write of the job had an error
   * - 91
     - ``FALLBACK``
     - a code block fell back from early decision
   * - 92
     - ``DATA_WR_ERR``
     - a data, soft output, CB status or encoder output write had an error
   * - 93
     - ``IN_RD_ERR``
     - an encoder input read had an error
   * - 94
     - ``CBG_CTX_ERR``
     - the CBG context read had an error or did not match the job
   * - 119:96
     - ``TB_CRC``
     - remainder of the transport block CRC (16 bits for CRC16), the CRC
       register after the payload and CRC bits, started from zero (their
       polynomial times x^L_TB mod g)
   * - 127:120
     - ``CBG_ACK``
     - bit m set when code-block group m has passed after this job (decode
       with ``CBG_EN``)
   * - 159:128
     - ``ITER_SUM``
     - iterations summed over the code blocks

A decode job is OK when every code block passed and the transport block CRC
matched. A decode job with ``CBG_EN`` reports on the whole transport block
after this transmission (see Code-block groups): ``CB_PASSED`` counts the
passed code blocks of every group, and the job is OK when every group has
passed and the combined remainder is zero. ``MAX_ITER``, ``ITER_SUM``,
``FALLBACK`` and the HARQ error flags cover the code blocks of this job. ``DATA_WR_ERR`` turns the status into 4. With status 2, 3 or 5 only
``STATUS``, ``TAG``, ``COOKIE``, ``SQ_INDEX``, ``QUEUE`` and ``DESC_ERR`` are
defined (``TAG`` and ``COOKIE`` are zero for status 5), and the other fields
are zero.

An encode job is OK unless one of its reads or writes had an error. Its record
has ``NUM_CB`` = ``C``, ``CB_PASSED`` = the code blocks whose output was
issued, ``TB_CRC`` = the transport block CRC attached (p_0 in the most
significant of its L_TB bits), ``IN_RD_ERR`` and ``DATA_WR_ERR``, and zero in
``MAX_ITER``, ``TB_CRC_OK``, ``HARQ_RD_ERR``, ``HARQ_WR_ERR``, ``FALLBACK``,
``ITER_SUM``, ``CBG_CTX_ERR`` and ``CBG_ACK``. With ``CBG_EN`` only the
scheduled blocks are written, and ``CB_PASSED`` counts them. ``DATA_WR_ERR`` gives status 4, otherwise ``IN_RD_ERR``
gives status 6. An aborted encode job has status 3 and the fields of a
status-3 record.

CB status record
----------------

A decode job writes one 16-byte record per code block at
``CBS_ADDR + 16 r``. A code block stopped by an abort, inside an engine or
before it entered one, writes no CB status record and no hard bits, and its
16 bytes keep what they held.
The records of blocks that finished before the abort are written as usual.
With ``SOFT_EN`` a code block writes its soft output exactly when it writes
its CB status record, and the record is issued after the last soft output
write of the block.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``PASS``
     - zero syndrome and matching CRC
   * - 1
     - ``CRC_OK``
     - CRC remainder is zero
   * - 2
     - ``SYN_ZERO``
     - the decision found a zero syndrome
   * - 3
     - ``FALLBACK``
     - the block fell back from early decision
   * - 4
     - ``HARQ_RD_ERR``
     - the stored buffer read had an error and zeros were used
   * - 5
     - ``HARQ_WR_ERR``
     - a HARQ write-back burst had an error
   * - 7:6
     - 
     - reserved, zero
   * - 15:8
     - ``ITER``
     - iterations run, both passes
   * - 31:16
     - ``CB_INDEX``
     - r
   * - 63:32
     - ``DECIDED_SUM``
     - decided bits summed over iterations (numerator of the E measure)
   * - 95:64
     - ``APP_WRITES``
     - APP lane write enables during iterations
   * - 119:96
     - ``CB_CRC``
     - remainder of the code block CRC (CRC24B, or the TB CRC when C = 1),
       the CRC register after the payload and CRC bits, started from zero
       (their polynomial times x^24 mod g, or x^L_TB when C = 1)
   * - 127:120
     - ``ED_ITER``
     - iterations of the early-decision pass

Buffers in memory
-----------------

Transport block
  Bit j of the transport block (a_j in TS 38.212 section 5.1) is bit
  (j mod 8) of byte (j div 8) from ``OUT_ADDR`` (decode) or ``IN_ADDR``
  (encode). The CRC bits are not written on decode. A decode job writes bytes
  0 to ``TBS``/8 - 1 and no other byte.

Code block payload
  Code block r carries transport block bits r (``KP`` - L) onward, so every
  code block starts on a byte boundary. The last code block carries the
  transport block CRC after its payload.

HARQ buffer
  Code block r uses the area at ``HARQ_ADDR`` + r S, where the stride S is
  ``NCB`` rounded up to a multiple of 64 bytes. Byte k (k < ``NCB``) holds the
  stored LLR of circular-buffer position k as an 8-bit two's complement value.
  The block writes the filler positions and bytes ``NCB`` to S - 1 as zero,
  and reads a stored byte by saturating it symmetrically to ``HARQ_W`` bits.
  After an abort the HARQ area of an aborted code block is undefined,
  except that a block with ``HARQ_KEEP`` never writes it.

Soft output
  With ``SOFT_EN``, code block r writes E_r bytes at ``IN_ADDR`` + O_r, where
  E_r is its rate-matched length and O_r the sum of E over code blocks 0 to
  r - 1. Byte j of the block is the soft value of its LLR f_j, in the order of
  the block's ingress packet, so the buffer holds G bytes that line up with
  the transport block's LLR stream (see Soft output below). Blocks start at
  any byte, and the first and last beat of a block are written with partial
  ``WSTRB``, so neighbouring blocks never write the same byte. A decode job
  writes no byte outside its G bytes. The soft output of a block stopped by
  an abort before its readout keeps what it held.
  With ``CBG_EN`` the buffer holds the scheduled blocks alone, in j order:
  block j starts at the sum of E over scheduled blocks 0 to j - 1, and G sums
  E over the scheduled blocks.

CBG context record
  64 bytes at ``CBS_ADDR`` + 64 ceil(``C``/4), the first beat after the CB
  status records, read and written by decode jobs with ``CBG_EN`` (see
  Code-block groups).

Encoder input
  The transport block, ``TBS``/8 bytes from ``IN_ADDR``. The block reads
  whole 64-byte beats, up to the beat that holds the last byte, and may read
  a beat more than once.

Encoder output
  The rate-matched bits f of all code blocks, in code block order with no
  padding between them, bit j at bit (j mod 8) of byte (j div 8) from
  ``OUT_ADDR``, G bits in all, where G sums E over the code blocks (over the
  scheduled blocks with ``CBG_EN``). The last byte is padded with zero bits. An encode job writes bytes 0 to
  ceil(G/8) - 1 and no other byte (``WSTRB`` clears the rest of the last
  beat).

Ingress packets
---------------

One packet carries the LLRs of one scheduled code block (every code block
without ``CBG_EN``), in index order: ceil(E/64) beats, ``TLAST`` on
the last, and the job's tag in ``TUSER`` on every beat. LLR j of beat b
(``TDATA[8j+7:8j]``) is the LLR of transmitted bit f_(64b+j). LLRs beyond E
in the last beat are ignored. A positive LLR favours bit 0. Each LLR is
saturated symmetrically to ``LLR_W`` bits on entry, so -128 becomes -127 at
8 bits and any value beyond +-31 becomes +-31 at 6 bits.

Within a queue the demapper sends jobs in descriptor order and the code blocks
of a job in index order. It may change jobs only at ``TLAST``. A packet of a
job is accepted only when the job is the oldest uplink job of its queue that
has not received all its packets. A packet whose tag matches no such job and
no drain entry is held with ``TREADY`` low, and ``STATUS.HELD`` and
``HELD_TAG`` show it. ``CMD.DISCARD`` accepts and drops the held packet
through its ``TLAST``. A packet of a queue other than 0 is accepted only when
a code block buffer other than the one reserved for queue 0 is free for it, so
a lower-priority block never waits inside the block for a buffer.

Drain table
~~~~~~~~~~~

An uplink job that completes before all its packets have arrived (descriptor
error, abort, stop) leaves a drain entry with its tag and the
count of packets still due, out of C'. A job whose C' was not checked or
failed its check (descriptor error codes 2 to 5 and 13 to 16) leaves the count
0xFFFF, which never decrements. A descriptor refused with code 1 is not a
decode job and leaves no entry, so packets sent with its tag are held until
software discards them. A packet whose tag
matches an entry is accepted and dropped, and the count decrements at its
``TLAST``. An entry frees when its count reaches zero, or when software
writes ``CMD.DRAIN_CLEAR`` with its index after the demapper has stopped
sending that tag. A descriptor with the tag of a drain entry is a descriptor
error (code 9). A descriptor refused with code 9 also leaves an entry, so its
tag can stand in the table and in a live job at once. A packet that matches
both goes to the live job. A packet that matches several entries counts
against the lowest-numbered. With all eight entries in use a further job leaves no entry,
and its packets are held until software discards them. No completion waits
on a drain.

Rate recovery and combining
---------------------------

For the j-th scheduled code block of a job (j = r without ``CBG_EN``), E is
``EA`` when j < ``EA_COUNT`` and ``EB`` otherwise. Let N be as above, Zc = ``ZC``, and

* k0 = 0 for rv 0, and floor(a ``NCB`` / N) Zc for rv 1, 2, 3, with
  a = 17, 33, 56 for BG1 and a = 13, 25, 43 for BG2;
* the filler range is positions ``KP`` - 2Zc to ``K`` - 2Zc - 1 of the
  circular buffer. When ``KP`` < 2Zc the range starts at position 0, and the
  filler bits below 2Zc lie in the punctured columns.

The received LLRs f_0 to f_(E-1), each saturated to ``LLR_W``, are
de-interleaved by e_(i E/Qm + j) = f_(i + j Qm) for i < Qm and j < E/Qm.
Bit selection maps e_t to circular-buffer position k_t, the t-th position met
when k runs k0, k0 + 1, ... modulo ``NCB`` and skips the filler range. When E
exceeds ``NCB`` minus the filler positions inside it, later laps map more
than one t to one k.

For each position k, new(k) is the running sum of the e_t with k_t = k, taken
in increasing t and saturated symmetrically to ``HARQ_W`` after every add,
starting from 0. Position k is covered when at least one t maps to it. The
combined value is:

* new(k) when ``HARQ_EN`` is 0 or ``NEW_DATA`` is 1 (0 where not covered);
* otherwise sat(stored(k) + new(k)) where covered and stored(k) where not,
  with stored(k) taken as 0 for the whole code block after a HARQ read error.

With ``HARQ_EN`` set the combined values are written back to the HARQ area
(filler positions and the tail as zero), unless ``HARQ_KEEP`` is set. A job
with ``HARQ_KEEP`` combines in the same way, writes nothing to the HARQ area
and makes no hazard entry, so a later job's read never waits for it. Its own
reads still wait for earlier write-backs to an overlapping area. Software runs
the detector passes over one transmission with ``HARQ_KEEP``, so each combines
with the stored buffer as it was before that transmission, and the last pass
without it. The decoder input of codeword bit n
(0 <= n < N + 2Zc) is 0 for n < 2Zc, filler bits there
included, +(2^(HARQ_W-1) - 1) for a filler
position, combined(n - 2Zc) for n - 2Zc < ``NCB``, and 0 beyond ``NCB``.

Decoding
--------

The decoder runs layered offset min-sum over the base graph of ``BG``
(TS 38.212 section 5.3.2) lifted by Zc, with shift V mod Zc for each entry.
Let A = 2^(HARQ_W+1) - 1, the largest APP magnitude, and sat_A saturate
symmetrically to +-A, and B = 2^(HARQ_W-1) - 1, the largest check message
magnitude. The APP of every codeword bit starts at its decoder input. The check message R of every edge and check starts at 0.

Decoded rows
  Let Kb be 22 (BG1) or 10 (BG2) and M the rows of the base graph. Rows 0 to
  L - 1 are decoded, where L = 4 + min(M - 4, max(0, ``COVER_COLS`` - Kb - 4)).
  The four core rows are always decoded, because the punctured columns need
  them even when the core parity is only partly sent.

Layer update
  An iteration takes the decoded rows in increasing order. For row r and each
  check z of its Zc checks, let the edges be e with column c_e and shift s_e,
  and v_e = c_e Zc + ((z + s_e) mod Zc).

  * Q_e = sat_A(APP(v_e) - R_old(e)).
  * With m_e = min(\|Q_e\|, B), min1 is the smallest m_e at edge i1 (the
    first such edge), and min2 the smallest m_e over the other edges.
  * The new message is R_new(e) = sign_e max(m - ``OFFSET``, 0), with
    m = min2 at i1 and min1 elsewhere, and sign_e negative when an odd number
    of the other edges have Q < 0.
  * APP(v_e) = sat_A(Q_e + R_new(e)).

  The check is satisfied when evaluated if the hard decisions of the APP
  values it read have even parity. A hard decision is 1 when the APP value is
  negative. A hard decision changes when the written APP value has a
  different hard decision from the value read.

Iteration rule
  An iteration passes when every check was satisfied when evaluated and no
  hard decision changed during it.

Decision
  With ``TERM_EN`` set, the decode stops after the first iteration that
  passes. Otherwise it runs ``MAX_ITER`` iterations. At the end, when the last
  iteration passed, the syndrome is taken as zero. When it did not, the
  syndrome of the decoded rows is computed once over the final hard
  decisions. The CRC is then taken over hard decisions 0 to ``KP`` - 1 (CRC24B
  when ``C`` > 1, otherwise the transport block CRC). The block passes when
  the syndrome is zero and the remainder is zero. The iteration count is the
  number of iterations run.

Counters
  ``APP_WRITES`` counts the lane write enables that the engine gives its APP
  memory during the iterations of a code block, which is Zc times the sum of
  the decoded row degrees per iteration without early decision. The load
  does not count, and neither fallback clears the count.
  ``DECIDED_SUM`` is zero without early decision.

Early decision
~~~~~~~~~~~~~~

Early decision follows the dynamic threshold t = t0 + td i of "An Early
Decision Decoding Algorithm for LDPC Codes Using Dynamic Thresholds"
(section "Early decision decoder"), with the fallback and counters below. It
is selected by ``ED_EN``.

* In iteration i (counted from 0) an APP value written with magnitude above
  ``T0`` + ``TD`` i decides its bit. Its APP value becomes +-A with its hard
  decision, and while decided it is read as +-A by every row and keeps +-A.
* A check that is unsatisfied when evaluated re-enables every decided bit it
  touches. The re-enabled bit is written as sat_A(s ``T0`` + R_new), with s
  the sign of its decided value, and that write does not test for a decision,
  so the same write cannot decide it again.
* The early-decision pass checks after every iteration, whatever
  ``TERM_EN``. A passing iteration with a matching CRC ends the decode as
  passed. A passing iteration with a CRC mismatch, or ``ED_LIMIT`` iterations
  without a pass, ends the pass. While iterations remain under ``MAX_ITER``,
  the decode then falls back and runs without early decision for the
  iterations left, under the rules of the decode without early decision.
* A fallback after ``ED_LIMIT`` iterations without a pass continues from the
  current APP values and messages. No bit is decided again. A bit still
  decided is read as +-A until its first APP write of the fallback, and that
  write re-enables it as sat_A(s ``T0`` + R_new), whether or not its check is
  satisfied. Later writes follow the layer update. Bits are kept in the pass
  only, so every iteration of the fallback writes every lane of every
  decoded edge.
* A fallback after a passing iteration with a CRC mismatch restarts from the
  decoder input with cleared messages and no decided bits, because the
  decoder sits on a code word that further iterations cannot leave.
* ``DECIDED_SUM`` adds the number of decided bits at the end of every
  iteration of the early-decision pass.
* A write of the pass keeps a bit that was decided when its row read it and
  whose check in that row was satisfied. ``APP_WRITES`` leaves out a kept
  bit only when its APP word keeps its rotation. With P = 1 for
  Zc <= ``LANES``, P = 2 for Zc <= 2 ``LANES`` and P = 4 above, and
  Zp = Zc / P, column c is held as P words, word w holding its Zp bits b
  with b mod P = w. Edge (r, c) with shift s writes each word of column c
  once: for k = 0 to P - 1 and t = (s + k) mod Zc, word t mod P in rotation
  floor(t / P). Every word is in rotation 0 after a load of the decoder input
  and stays in the rotation of its last write. A word write therefore counts
  Zp lanes, less its kept bits when the word was already in that rotation.
* An abort seen before the hard-bit stream starts ends the block as aborted,
  also during the readout into the CRC alone that follows a passing iteration
  of the pass. Such a block writes no CB status record.

Soft output
~~~~~~~~~~~

A decode job with ``SOFT_EN`` returns the extrinsic LLR of every transmitted
bit, so that a detector can iterate with the decoder. With W = ``LLR_W`` and
sat_W saturating symmetrically to +-(2^(W-1) - 1), the soft value of
circular-buffer position k (0 <= k < ``NCB``, outside the filler range) is

  soft(k) = sat_W(APP(2Zc + k) - D(2Zc + k)),

where APP is the final APP value of the decode, +-A for a bit still decided
at its end, and D is the decoder input, that is the combined value
(Rate recovery and combining). With combining on it therefore leaves out the
stored buffer's contribution too. Byte j of code block r's soft output is
soft(k_t) for the e_t that carries f_j (f_(i + j Qm) = e_(i E/Qm + j) and
bit selection as under Rate recovery), sign-extended to 8 bits. A position
sent twice by a repetition lap gives the same value at both places.

Blocks that pass and blocks that fail both write their soft output. The
final APP values are those the hard bits are read from, after any syndrome
sweep. The readout into the CRC alone that follows a passing iteration of
the early-decision pass writes nothing, and only the final readout does.

An abort acts on a block only until its final readout starts (see Early
decision and Errors). A block whose hard bits have started writes its soft
output in full, its CB status record and its counts as usual. A block stopped
before its readout writes no soft output.

Encoding
--------

An encode job (``OP`` = 1) reads a transport block and writes its
rate-matched code blocks. ``TAG``, ``HARQ_ADDR``, ``CBS_ADDR``,
``NEW_DATA``, ``HARQ_EN``, ``HARQ_KEEP``, ``SOFT_EN``, ``TERM_EN``,
``ED_EN``, ``MAX_ITER``, ``ED_LIMIT``, ``COVER_COLS``, ``OFFSET``, ``T0`` and
``TD`` are not used.
With L and L_TB as under Descriptor:

* The transport block CRC (CRC24A when ``TBS`` > 3824, otherwise CRC16, of
  TS 38.212 section 5.1) is computed over bits a_0 to a_(TBS-1).
* Code block r takes ``KP`` - L bits from the sequence of transport block
  bits followed by the transport block CRC, starting at r (``KP`` - L)
  (TS 38.212 section 5.2.2). When ``C`` > 1 each code block then gets its
  CRC24B. Bits ``KP`` to ``K`` - 1 are filler bits, which are encoded as 0.
* Each code block is encoded by the parity-check matrix of ``BG`` lifted by
  ``ZC`` (TS 38.212 section 5.3.2), which gives d_0 to d_(N-1) with
  d_n = c_(n+2Zc) for the systematic part and the parity bits after it. The
  filler positions of d are not transmitted.
* Bit selection and interleaving follow the Rate recovery section in the
  other direction: e_t is the bit at circular-buffer position k_t, with the
  same k0, ``NCB``, filler range and laps, and f_(i + j Qm) = e_(i E/Qm + j).

Every code word the block produces has a zero syndrome. Code blocks are
written in index order, one job at a time, except that a queue-0 encode job
preempts a running encode job of another queue at its next code-block
boundary. After the queue-0 job's descriptor is read, at most 25 further code
blocks of encode jobs of other queues are written before the queue-0 job's
output starts. A beat of the output counts with the code block that holds its
last bit. The preempted job
continues after it, from where it stopped, once no queue-0 encode job is
waiting. Its output is the same as without the
preemption. A normal encode job runs all its code blocks once started, and
the encoder picks the next job by strict priority, then age. Encode and
decode jobs run on separate units, so neither waits for the other, and their
records of one queue still follow descriptor order.

Code-block groups
-----------------

A transport block can be retransmitted one code-block group at a time, in
both directions. With ``CBG_EN`` set, the C code blocks form M = min(N, C)
groups, where N is ``CBG_MAX``, as in TS 38.214 section 6.1.5.1 (uplink) and
section 5.1.7.1 (downlink). With K1 = ceil(C/M), K2 = floor(C/M) and
M1 = C mod M, group m holds K1 consecutive code blocks from m K1 when m < M1,
and K2 code blocks from M1 K1 + (m - M1) K2 otherwise. For example C = 10 and
N = 4 give groups of 3, 3, 2 and 2 blocks.

The scheduled code blocks are the C' blocks of the groups set in ``CBGTI``.
The j-th scheduled block in index order uses ``EA`` when j < ``EA_COUNT``
and ``EB`` otherwise (TS 38.212 section 5.4.2.1 with C' in place of C), so
software gives ``EA``, ``EB`` and ``EA_COUNT`` for C'. A block that is not
scheduled has no ingress packet and is not decoded, and its hard bits, HARQ
area, CB status record and soft output are not touched. A scheduled block r
keeps the HARQ area, output position and CB status record of r.
``NEW_DATA`` on a CBG job is the flush indication and discards the stored
buffers of the scheduled blocks only.

Decode jobs keep the state of the transport block between transmissions in a
CBG context record.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``C``
     - code blocks of the transport block
   * - 11:8
     - ``M``
     - groups
   * - 55:32
     - ``TBS``
     - transport block size
   * - 64 + 32m + 23 : 64 + 32m
     - ``TERM`` of group m
     - XOR of the terms p_r x^(S(C-1-r)) mod g of its blocks, passed or not,
       where p_r is the remainder of the transport block CRC over the
       S = ``KP`` - L payload bits of block r, taken as for ``TB_CRC``
       (16 bits for CRC16)
   * - 64 + 32m + 31 : 64 + 32m + 24
     - ``PASSED`` of group m
     - code blocks of group m that passed

Other bits, and the groups at M and above, are zero. The XOR of the terms of
all C blocks is the remainder of the transport block CRC. The block writes
its job's own C, M and ``TBS`` in the header. It ignores a read context's
groups at M and above, and a group whose ``PASSED`` differs from its size
counts as failed. ``CB_PASSED`` is the sum of the new context's ``PASSED``
fields modulo 256, so a stored count above its group's size, which the block
never writes, counts in it as read.

A decode job with ``CBG_EN`` that passes its checks and whose ``CBGTI``
leaves out a group below M reads the context with one beat on read ID 0, issued
right after its checks whatever aborts follow. A context that got a read
error, or whose C, M or ``TBS`` differ from the job's, is not used. Every
group that the job does not carry then counts with zero term and zero passed
blocks, is written back that way, and the record has ``CBG_CTX_ERR``. A
context read error is counted in ``CNT_AXI_ERR``, sets no ``ERR`` bit and
never halts the queue. At the end of the job the carried groups take the
terms and passed counts of this job's blocks, and the other groups those
read. Group m has passed when its count equals its size,
and the combined remainder is the XOR of the eight terms. The job writes the
new context on its queue's write ID ahead of its completion record, so the
context's response returns before the record's and before the interrupt. A
job whose ``CBGTI`` holds every group reads no context but writes one. A
descriptor error reads and writes no context, and a job without ``CBG_EN``
neither reads nor writes one.

A context write error is a data write error (status 4, record rewritten). A
data write error of any kind in a CBG job also rewrites the context, ahead of
the rewritten record, with the carried groups emptied (zero term and count).
The rewritten record has the carried groups cleared in ``CBG_ACK``, so that
no later retransmission can report OK over bytes that did not land. Its other
fields keep the values of the first record, apart from ``STATUS`` and
``DATA_WR_ERR``. The context and the record are rewritten once, and an error
on the rewritten context is not acted on again, because the record already
reports status 4. An aborted CBG job waits for its context read, then writes
its context with the carried groups emptied and the other groups as read (or
zero when the context was not used). A job that failed its descriptor checks
reads and writes no context, also when its queue is aborted. A job whose
blocks had all completed when ``ABORT`` was set gets a record with status 3
and writes the context of a completed job.

Software must follow three rules:

* Set ``CBG_EN`` on every transmission of a transport block that may later be
  retransmitted by group, with every group in ``CBGTI`` for a first
  transmission or a retransmission of the whole block. A job without
  ``CBG_EN`` writes no context, so a later CBG retransmission would combine
  its groups with a context that lacks that job's results.
* Post a CBG retransmission only after the completion record of the
  transmission before it, which software needs anyway to form ``CBGTI``. The
  block does not order one job's context read behind an earlier job's context
  write, so a job posted earlier may read either context.
* Give each transmission with ``SOFT_EN`` a soft-output buffer of its own,
  because a retransmission writes its scheduled blocks from the start of the
  buffer.
* Reserve 16 C bytes rounded up to 64, plus 64, at ``CBS_ADDR`` for a decode
  job with ``CBG_EN``. After a record with status 4 or ``CBG_CTX_ERR``, or a
  reset of the block, retransmit the affected transport block with every
  group, because its stored groups may no longer be trusted.

An encode job with ``CBG_EN`` reads the whole transport block and forms every
CRC, but encodes and writes the scheduled blocks alone, and has no context. A
block that is not scheduled is a code-block boundary for preemption and abort,
and a job whose last blocks are not scheduled ends normally.

Jobs and order
--------------

Descriptor fetch takes queues in strict priority (queue 0 highest) into a job
table of ``JOBS_PER_QUEUE`` slots per queue. Records of a queue are written
in descriptor order. A full completion ring holds the queue's records back and,
once its job-table slots are full, its fetching. Nothing is lost.

Queue 0 preempts the other queues at code-block boundaries. The dispatcher
starts the highest-priority ready code block (queue order, then age) on a free
engine, one input buffer is reserved for queue 0, and from the first beat of a
queue-0 packet the next free engine is kept for that code block.

Ordering where requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - HARQ read of a code block and an earlier code block's HARQ write-back
       to an overlapping area (back-to-back retransmissions)
     - the read waits until every response of the write-back has returned, so
       it reads the written data
   * - two HARQ write-backs to one area
     - they land in issue order (one ID)
   * - HARQ read of a ``HARQ_KEEP`` code block and an earlier write-back to
       an overlapping area
     - the read waits for every response of the write-back, as for any
       block
   * - HARQ read of a code block and an earlier ``HARQ_KEEP`` code block of
       the same area
     - order free, because the ``HARQ_KEEP`` block writes nothing there
   * - soft output and CB status record of one code block
     - one ID, and the record is issued after the block's last soft output
       write, so its response follows every soft output response of the
       block
   * - soft output of two code blocks of one job, on one engine or two
     - order free; their bytes never meet, because each block writes only
       its own E_r bytes with exact ``WSTRB``
   * - data, CB status and completion record of one job
     - one ID, so responses return in issue order; the record is issued after
       the job's last data and status burst and the ``CQ_TAIL`` moves on its
       OKAY response
   * - CBG context and completion record of one job
     - one ID; the context is issued immediately ahead of the record, and
       again ahead of a rewritten record, so its response returns first
   * - output, soft output or CB status areas of two live jobs, or of one
       job, that overlap
     - order free, the content is undefined
   * - a register read and write in the same cycle
     - the write is served first
   * - a record's OKAY response and ``CQ_TAIL``
     - ``CQ_TAIL`` and ``irq`` move within 16 cycles of the response
   * - software writes ``SQ_TAIL`` or ``CQ_HEAD`` while the block fetches or
       writes a record
     - the new value is used from the next cycle, and a record is issued only
       when the ring has room at issue
   * - ``ABORT`` set while a job's record is in flight
     - that record completes as issued, later jobs complete as aborted
   * - ``DISCARD`` with no held packet
     - no effect
   * - ``DRAIN_CLEAR`` while a packet of that entry is being dropped
     - the packet is dropped to its ``TLAST``, then the entry frees
   * - packets of two queues
     - served in arrival order, one packet at a time
   * - encoder output and completion record of one encode job
     - one ID, so responses return in issue order; the record is issued
       after the job's last output burst and ``CQ_TAIL`` moves on its OKAY
       response
   * - encode and decode jobs of one queue
     - records in descriptor order, whichever finishes first
   * - CBG context write and completion record of one job
     - one ID, the context is issued first, so its response returns first; a
       rewrite also writes the context first
   * - CBG context read of a job and the context write of an earlier job of
       the same transport block
     - order free; software posts a retransmission only after the earlier
       job's completion record
   * - a queue-0 encode job posted while another queue's encode job runs
     - the queue-0 job starts at the next code-block boundary of the running
       job

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - descriptor check fails
     - record with status 2 and the error code, no data touched, drain entry
       for a decode job
   * - HARQ read error
     - zeros used as stored values, ``HARQ_RD_ERR`` in the CB status and the
       record, ``ERR[8]``
   * - HARQ write error
     - ``HARQ_WR_ERR`` in the CB status and the record, ``ERR[9]``
   * - data, soft output, CB status or CBG context write error
     - status 4 and ``DATA_WR_ERR`` in the record, which is rewritten before
       ``CQ_TAIL`` moves, ``ERR[10]``. The bytes of a failed soft output burst
       are undefined. A CBG job also rewrites its context with the carried
       groups emptied
   * - CBG context read error or header mismatch
     - groups not carried count as failed with zero term and count,
       ``CBG_CTX_ERR`` in the record
   * - CBG context write error
     - as a data write error
   * - encoder input read error
     - the job runs to its end, its output bytes are undefined, status 6
       and ``IN_RD_ERR`` in the record, ``ERR[11]``
   * - encoder output write error
     - ``DATA_WR_ERR`` and status 4 in the record, ``ERR[10]``; the bytes of
       the failed burst are undefined
   * - descriptor fetch error
     - record with status 5 written, queue halted with code 1, no fetch
       requested after the halt
   * - completion write error
     - ``CQ_TAIL`` not advanced, queue halted with code 2, its later records
       held, no rewrite
   * - full completion ring
     - records held, fetch stops when the queue's slots are full
   * - ``ABORT``
     - fetching of the queue stops. Every fetched job of the queue whose
       record is not yet issued completes with status 3, descriptor-error
       jobs included, in order, after its in-flight work stops.
       ``ABORT_DONE`` is set when no job of the queue remains

A decode job with ``CBG_EN`` writes its CBG context record with one beat,
ahead of its completion record and on the same ID. The context is issued
before the responses of the job's other writes have returned. After a data
write error of any kind (hard bits, CB status, soft output or the context
itself) the block therefore writes the context again before the rewritten
record, with ``TERM`` and ``PASSED`` zero in every group that the job
carried (``CBGTI``) and the header and the other groups unchanged. The
rewritten record has status 4, ``DATA_WR_ERR`` and ``CBG_ACK`` with the
carried groups cleared, so that no later retransmission of the other groups
can report OK over bytes that did not land. When the second context write
also fails, its bytes are undefined and the record still has status 4.

An encode job of an aborted queue that has not started completes with
status 3 and writes nothing. A running one stops at its next code-block
boundary and completes with status 3. Its output bytes are then undefined,
and writes already issued run to their responses.

An aborted queue acts at packet boundaries on the ingress: a code block whose
first beat was accepted is received, combined and written back in full, and
then released without decoding. An engine decoding a block of the queue stops
at its next layer boundary. A block whose final readout has started is not
stopped: it writes its hard bits, its soft output with ``SOFT_EN`` and its CB
status record in full, even while its soft output waits behind another
block's. Writes already issued run to their responses. To
restart, software waits for ``ABORT_DONE``, clears ``ENABLE`` and ``ABORT``,
rewrites the ring pointers and sets ``ENABLE``.

Reset, stop and idle
--------------------

Reset clears every register and all control state. While ``rst_n`` is low
every valid and ready output is low and ``irq`` is zero. From the first cycle
after reset ends every port accepts transfers by the rules above.

AXI resets an interface as a whole, so a reset of the block in mid-traffic
must be applied together with its AXI interconnect, its memory port and the
stream source. To reset the block alone, software first sets ``STOP``. Fetching
stops, and the ingress closes at the next ``TLAST``, or at once when no
packet is in progress (``CLOSED`` is set). When
it closes, every fetched decode job that still needs packets completes with
status 3 through the abort path and leaves a drain entry. Encode jobs and
decode jobs with all their packets run to completion. ``IDLE`` is set when no
job is in the job table and no burst, beat or response is outstanding on any
port. Software then resets the block. Clearing ``STOP`` reopens the ingress
and fetching.
