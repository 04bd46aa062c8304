Interface
=========

Allegheny-FEC is one synchronous block on the clock ``clk`` with the active-low asynchronous reset ``rst_n``. Software drives it through an AXI4-Lite register port and memory. It writes descriptors into four rings in memory, rings a doorbell, and reads one completion record per descriptor from four completion rings. The block reads descriptors and writes results and completions through one 512-bit AXI4 master. Soft input arrives on an LLR stream that answers the block's input requests, and encoder input on a bit stream.

All multi-byte fields in memory are little-endian. Bit n of a 512-bit AXI beat is bit n mod 8 of byte n/8 of the beat.

Ports
-----

=====================  =====  =========  =====================================================
Signal                 Width  Direction  Description
=====================  =====  =========  =====================================================
clk                    1      in         clock, 533 MHz
rst_n                  1      in         asynchronous reset, active low
s_axil_aw*             --     slave      AXI4-Lite write address: awaddr (16), awprot (3), awvalid, awready
s_axil_w*              --     slave      AXI4-Lite write data: wdata (32), wstrb (4), wvalid, wready
s_axil_b*              --     slave      AXI4-Lite write response: bresp (2), bvalid, bready
s_axil_ar*             --     slave      AXI4-Lite read address: araddr (16), arprot (3), arvalid, arready
s_axil_r*              --     slave      AXI4-Lite read data: rdata (32), rresp (2), rvalid, rready
m_axi_aw*              --     master     AXI4 write address: awid (4), awaddr (64), awlen (8), awsize (3), awburst (2), awlock, awcache (4), awprot (3), awqos (4), awvalid, awready
m_axi_w*               --     master     AXI4 write data: wdata (512), wstrb (64), wlast, wvalid, wready
m_axi_b*               --     master     AXI4 write response: bid (4), bresp (2), bvalid, bready
m_axi_ar*              --     master     AXI4 read address: arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arvalid, arready
m_axi_r*               --     master     AXI4 read data: rid (4), rdata (512), rresp (2), rlast, rvalid, rready
llr_req_valid          1      out        LLR input request
llr_req_ready          1      in
llr_req_id             8      out        request ID
llr_req_check          16     out        request check word
llr_req_queue          2      out        queue of the job
llr_req_tag            32     out        tag of the descriptor
s_llr_tdata            512    in         64 LLRs, LLR j in bits 8j+7..8j, signed
s_llr_tkeep            64     in         byte valid, used on the TLAST beat only
s_llr_tlast            1      in         last beat of a packet
s_llr_tuser            24     in         request ID in bits 7..0, check word in bits 23..8
s_llr_tvalid           1      in
s_llr_tready           1      out
bit_req_valid          1      out        bit-stream input request (same fields as the LLR request)
bit_req_ready          1      in
bit_req_id             8      out
bit_req_check          16     out
bit_req_queue          2      out
bit_req_tag            32     out
s_bit_tdata            64     in         64 information bits, bit i of the beat is block bit 64b+i
s_bit_tlast            1      in
s_bit_tuser            24     in         request ID and check word as on the LLR stream
s_bit_tvalid           1      in
s_bit_tready           1      out
m_cod_tdata            128    out        coded bits in transmission order, first bit in bit 0
m_cod_tlast            1      out        last beat of a block
m_cod_tuser            40     out        tag in bits 31..0, valid bits of the beat (1 to 128, 0 means 128) in bits 39..32
m_cod_tvalid           1      out
m_cod_tready           1      in
irq                    1      out        level interrupt
=====================  =====  =========  =====================================================

The AXI4 master always uses INCR bursts of 64-byte beats (awsize and arsize 6), awlock and arlock 0, awcache and arcache 0011, awprot and arprot 000, awqos and arqos 0. The bit stream, its request channel and the coded stream belong to the encoder (see Encode jobs).

Reset
-----

The block has one clock domain and one reset. While ``rst_n`` is low, and for at least three clock edges after it rises (two in the reset synchronizer and one in the release stage of every unit, and one more when ``rst_n`` rises too close to an edge for the synchronizer), every valid and ready output is low, so no port accepts or offers a transfer. Every unit leaves reset on the same edge. A ready output that is a register, such as ``s_llr_tready`` and ``s_bit_tready``, rises one cycle after that edge at the earliest. Reset returns every register to its reset value and abandons every job, every queued descriptor and every outstanding bus transaction. A valid output falls with ``rst_n`` whether or not its transfer has been handshaken, so a request that was offered and not taken is withdrawn. The memory model and the coded-stream sink must be reset with the block, because a block abandoned on the coded stream has no TLAST beat.

You should also reset the stream sources with the block. A source that is not reset can still send packets of requests issued before the reset. Software keeps those packets out of every new job by the EPOCH rule below, so each of them is drained and counted in DROP_COUNT (see Input requests), but their beats count as cycles without a beat for the timeout of the new requests (see Input timeout), which can then fail with INPUT_TIMEOUT.

EPOCH rule: every EPOCH that software writes, after a reset and at any later time, must differ from the EPOCH of every request whose packet can still arrive. Reset clears EPOCH to 0, so after every reset software must write, before it enables a queue, an EPOCH that no request has carried since the stream sources were last reset, for example a count of resets kept in software. EPOCH has 256 values, so a source must be reset at least once every 256 such changes. If software breaks the rule, for example by leaving EPOCH at 0 after a reset, a packet of a request issued before the reset that carries the same ID and check word as a new request is taken as that request's input.

Every output port is at a known level from the first clock edge after reset ends, also while its valid is low. The write data channel (``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``), the check word, queue and tag of both input request channels (``llr_req_check``, ``llr_req_queue``, ``llr_req_tag`` and the same fields of ``bit_req``) and the coded stream payload (``m_cod_tdata``, ``m_cod_tlast``, ``m_cod_tuser``) are zero whenever their valid is low. Any other payload may hold an old value while its valid is low, and you must not read meaning into it.

AXI4-Lite register port
-----------------------

The register port accepts one write (address and data, in either order) and one read at a time. A read returns OKAY with the register value, a write returns OKAY. An address outside the register map returns SLVERR, and the write is dropped or the read returns 0. Byte strobes are honored. Reserved bits read as 0 and ignore writes. When a read and a write to the same register are accepted in the same cycle, the read returns the value before the write.

Register map
------------

Global registers
~~~~~~~~~~~~~~~~

==========  ===============  ======  ===========  =================================================================
Offset      Name             Access  Reset        Fields
==========  ===============  ======  ===========  =================================================================
0x000       ID               RO      0x414C4631   block identifier
0x004       CONFIG           RO      per build    7:0 engines, 15:8 lanes per engine, 31:16 largest K
0x010       IRQ_STATUS       W1C     0            3:0 CPL(q): a completion was published on queue q; 11:8 ERR(q): a completion with status 3 or above was published on queue q
0x014       IRQ_ENABLE       RW      0            same bit positions as IRQ_STATUS
0x018       LEAD_TIME        RW      1632         15:0 cycles, see Dispatch, which gives its largest value
0x01C       INPUT_TIMEOUT    RW      2048         23:0 cycles; a write that would leave 23:0 at 0 is ignored
0x020       EPOCH            RW      0            7:0 epoch, part of every request check word
0x024       DROP_COUNT_LO    RW      0            31:0 low word of the drop counter, see Statistics
0x028       DROP_COUNT_HI    RW      0            31:0 high word of the drop counter, see Statistics
==========  ===============  ======  ===========  =================================================================

``irq`` is high when any bit of IRQ_STATUS AND IRQ_ENABLE is set. When hardware sets a bit of IRQ_STATUS in the same cycle as software clears it, the bit stays set.

Queue registers
~~~~~~~~~~~~~~~

Queue q (0 to 3) has its registers at 0x100 + 0x40*q. Queue 0 has the highest priority.

======  ===========  ======  =====  ====================================================================
Offset  Name         Access  Reset  Fields
======  ===========  ======  =====  ====================================================================
0x00    DQ_BASE_LO   RW      0      31:6 descriptor ring base, 64-byte aligned (5:0 read as 0)
0x04    DQ_BASE_HI   RW      0      31:0 upper address bits
0x08    DQ_SIZE      RW      2      3:0 log2 of the ring's entry count, 2 to 12 (other values are clamped)
0x0C    DQ_PROD      RW      0      15:0 producer index, written by software after it fills slots
0x10    DQ_CONS      RO      0      15:0 consumer index, the next slot the block will read
0x14    CQ_BASE_LO   RW      0      31:6 completion ring base, 64-byte aligned
0x18    CQ_BASE_HI   RW      0      31:0
0x1C    CQ_SIZE      RW      2      3:0 log2 of the ring's entry count, 2 to 12
0x20    CQ_PROD      RO      0      15:0 producer index, the next slot the block will write
0x24    CQ_CONS      RW      0      15:0 consumer index, written by software after it reads records
0x28    Q_CTRL       RW      0      0 ENABLE
0x2C    Q_STATUS     RO      0      0 BUSY (a descriptor of the queue is fetched, checked or in flight)
======  ===========  ======  =====  ====================================================================

Offsets 0x30 to 0x3C of a queue are reserved. They read as 0 with an OKAY response and ignore writes.

Indices run from 0 to size-1 and wrap. A ring is empty when producer and consumer are equal and full when the producer is one slot behind the consumer, so a ring of size E holds at most E-1 entries. Software changes base and size only while the queue is disabled and Q_STATUS.BUSY is 0. DQ_CONS and CQ_PROD keep their values across such a change and are taken modulo the new size, so after a smaller size CQ_PROD can read, for example, 10 in a ring of 8 until it next advances.

Statistics
~~~~~~~~~~

Queue q (0 to 3) has its statistics at 0x200 + 0x40*q. Every event counter is 64 bits wide and is read as two 32-bit words.

======  =================  ======  =====  ========================================================================
Offset  Name               Access  Reset  Counts
======  =================  ======  =====  ========================================================================
0x00    ST_BLOCKS_LO       RW      0      decode completions published with status OK, CRC_FAIL or NO_CRC
0x04    ST_BLOCKS_HI       RW      0
0x08    ST_CRC_FAIL_LO     RW      0      decode completions published with status CRC_FAIL
0x0C    ST_CRC_FAIL_HI     RW      0
0x10    ST_CLIPPED_LO      RW      0      sum of CLIP_COUNT over the published completions
0x14    ST_CLIPPED_HI      RW      0
0x18    ST_ENC_BLOCKS_LO   RW      0      encode completions published with status OK
0x1C    ST_ENC_BLOCKS_HI   RW      0
0x20    ST_DEC_ERRORS_LO   RW      0      decode completions published with status 3 or above
0x24    ST_DEC_ERRORS_HI   RW      0
0x28    ST_ENC_ERRORS_LO   RW      0      encode completions published with status 3 or above
0x2C    ST_ENC_ERRORS_HI   RW      0
0x30    ST_LAST_ERROR      RO      0      7:0 status of the last decode completion with status 3 or above, 15:8 the same for encode
======  =================  ======  =====  ========================================================================

Offsets 0x34 to 0x3C of a queue's statistics are reserved, read as 0 with an OKAY response and ignore writes. DROP_COUNT_LO and DROP_COUNT_HI form a counter of the same kind. It counts the packets drained without a job on the LLR stream and on the bit stream (see Input requests and the LLR stream), and it advances by two when both streams drain a packet in the same cycle.

A completion is published when CQ_PROD advances for it, two cycles after the handshake of its record's write response: a register read of CQ_PROD accepted in that cycle returns the advanced value. The statistics and IRQ_STATUS take the completion one cycle later, so a read of a counter or of IRQ_STATUS accepted in the cycle in which CQ_PROD advances still returns the old value. The clear and update rules below refer to that later cycle. A completion whose own record write returned an error is counted with status BUS_ERROR and a CLIP_COUNT of 0. Whether a completion counts as decode or encode follows the OP of its descriptor. A descriptor that failed its checks counts as a decode completion when its OP field is 1 and as an encode completion when it is 2. Every other descriptor that fails its checks, including one whose read returned an error, counts as decode.

Read and clear rules:

- A read of a low word returns the low 32 bits of the counter and copies the high 32 bits of the same counter, as they were in that cycle, into the counter's own shadow register. A read of the high word returns that shadow. So software reads the low word first and then the high word, and gets one consistent 64-bit value even while the counter moves.
- A write to either word, with any data and byte strobes, clears the counter. It leaves the shadow unchanged, as only a read of the low word loads it. ST_LAST_ERROR is read-only in its contents, and any write to it clears both of its fields.
- When a clear and an update of one counter fall in the same cycle, the update is applied to the cleared value. For ST_LAST_ERROR, a clear and a new error status in one cycle leave the new status.
- A read of a low word and a clear of its counter accepted in the same cycle: the read returns the low word before the clear, and the shadow gets the high word before the clear.

Counters wrap at 2^64. A clip count of up to 65,535 is added in the cycle of the completion.

Parameter sets
~~~~~~~~~~~~~~

Parameter set n (0 to 15) has its registers at 0x1000 + 0x80*n.

============  ==========  ======  =====  ============================================================
Offset        Name        Access  Reset  Fields
============  ==========  ======  =====  ============================================================
0x00          PS_CTRL     RW      0      0 VALID, 2:1 CODE, 7:4 extrinsic scale in eighths, 12:8 CRC length (0 to 24)
0x04          PS_P        RW      0      12:0 P
0x08          PS_S0       RW      0      12:0 S(0)
0x0C          PS_S1       RW      0      12:0 S(1)
0x10          PS_S2       RW      0      12:0 S(2)
0x14          PS_S3       RW      0      12:0 S(3)
0x18          PS_CRC      RW      0      23:0 CRC polynomial, bit j the coefficient of x^j
0x40 + 8r     PS_MASK(r)  RW      0      15:0 data mask, 31:16 parity mask of rate entry r (0 to 7)
0x44 + 8r     PS_PER(r)   RW      0      4:0 period of rate entry r (1 to 16), 9:8 REP - 1
============  ==========  ======  =====  ============================================================

A rate entry repeats every value that its masks keep REP times in a row, with REP from 1 to 4 in bits 9:8 of PS_PER(r) as REP - 1 (Code and fixed-point algorithm document, section Repetition). A REP field of 0 gives the behavior of a block without repetition, so software that never writes bits 9:8 sees no change. REP has no check of its own.

CODE selects the constituent code of the set: 0 for the binary code, 1 for the duo-binary code (Code and fixed-point algorithm document, section Duo-binary mode), 2 and 3 are reserved and make the set invalid. Software that never writes bits 2:1 of PS_CTRL keeps the binary code. A duo-binary set has tighter rules on K, P and S, which the descriptor checks below give.

Software clears VALID before it changes any field of a set and sets it again afterwards. The block takes a snapshot of the set (with the chosen rate entry) in one cycle when it starts checking a descriptor, checks that snapshot, and uses only the snapshot for the job. A later write to the set never reaches that job.

Descriptor ring
---------------

A descriptor is 64 bytes at ring base + 64*index. Software fills slots from DQ_PROD on and then writes the new DQ_PROD. The block reads the slots from DQ_CONS to DQ_PROD-1, up to four ahead of dispatch per queue, and advances DQ_CONS as each read returns. A slot at or past DQ_CONS may be reused by software once DQ_CONS has moved past it. A queue is fetched only while its ENABLE bit is set. Clearing ENABLE stops fetch and dispatch for the queue, and descriptors already fetched stay queued.

======  ======  ==========================================================================
Offset  Bits    Field
======  ======  ==========================================================================
0x00    31:0    TAG, returned in the completion, the output header and the input request
0x04    3:0     OP: 1 decode, 2 encode
0x04    7:4     PSET, the parameter set
0x04    10:8    RATE, the rate entry of the set
0x04    16:12   MAX_ITER, the iteration bound, 1 to 16
0x04    17      ET, early termination enable
0x04    18      HARQ_COMBINE, add the source HARQ buffer
0x04    19      HARQ_STORE, write the destination HARQ buffer
0x04    20      HARQ_FMT, format of the destination HARQ buffer: 0 for 8-bit sums, 1 for 4-bit codes
0x08    15:0    K, information bits
0x08    23:16   LLR_SCALE, input scale in sixteenths
0x10    63:0    OUT_ADDR, the output buffer, 64-byte aligned
0x18    63:0    HARQ_SRC, the source HARQ buffer, 64-byte aligned
0x20    63:0    HARQ_DST, the destination HARQ buffer, 64-byte aligned
======  ======  ==========================================================================

Every other bit of the 64 bytes is reserved and must be 0. An encode descriptor (OP = 2) uses TAG, PSET, RATE and K. Its MAX_ITER, ET, LLR_SCALE, OUT_ADDR, HARQ_SRC and HARQ_DST are ignored and not checked, and its HARQ_COMBINE, HARQ_STORE and HARQ_FMT must be 0. A decode descriptor ignores HARQ_SRC when HARQ_COMBINE is 0, and HARQ_DST and HARQ_FMT when HARQ_STORE is 0.

Descriptor checks
~~~~~~~~~~~~~~~~~

The block checks every descriptor before dispatch. The first check that fails, in this order, gives the status, and the descriptor completes with it without using an engine or the input streams.

=================  =========================================================================================
Status             Condition
=================  =========================================================================================
BUS_ERROR          the descriptor read returned an error response (TAG is reported as 0)
DESC_INVALID       OP neither 1 nor 2, or a reserved bit set; for a decode descriptor also MAX_ITER outside 1..16, OUT_ADDR not 64-byte aligned, HARQ_COMBINE set with HARQ_SRC not 64-byte aligned, HARQ_STORE set with HARQ_DST not 64-byte aligned, or both set with HARQ_SRC equal to HARQ_DST; for an encode descriptor also HARQ_COMBINE, HARQ_STORE or HARQ_FMT set
K_INVALID          K not a multiple of 128, below 128, above the largest K, or a multiple of 7; in a set with CODE = 1 also K an odd multiple of 128 above half the largest K when the engines have 32 lanes (Code and fixed-point algorithm document, section Duo-binary mode)
PSET_INVALID       set not VALID, CODE 2 or 3, rate period outside 1..16, phase 0 of the rate keeping no value, more than one phase keeping no value, one phase keeping no value while the period keeps fewer than period + 1 values, CRC length above 24, CRC length above 0 with polynomial bit 0 clear, P or an S(l) not below K (not below K/2 with CODE = 1), or P not coprime with K
ILV_COLLISION      (P*l + S(l)) mod 4 not one to one over l = 0..3; with CODE = 1 also S(0) and S(3) of different parity, or S(1) and S(2) of different parity
=================  =========================================================================================

The K, parameter set and permutation checks are the same for decode and encode descriptors. The K check reads CODE from the snapshot of the set even when the set fails a later check, so a set that is not VALID but holds CODE = 1 can still give K_INVALID. A descriptor that fails with ILV_COLLISION here completes like any other failed descriptor: it uses no engine, issues no input request and no HARQ access, and writes no output. The HARQ addresses are compared as whole 64-bit values. An encode descriptor is checked like a decode descriptor, except that MAX_ITER, ET, LLR_SCALE and OUT_ADDR are ignored.

Completion ring
---------------

The block writes one 64-byte completion record per descriptor at completion base + 64*CQ_PROD, in ring order per queue, and only then advances CQ_PROD and sets IRQ_STATUS.CPL(q). CQ_PROD advances only after the record's own write response has returned, so a record is in memory whenever software sees the index move. A descriptor is dispatched only when its completion slot is reserved, so the block never overwrites a record that software has not consumed.

======  ======  ==============================================================
Offset  Bits    Field
======  ======  ==============================================================
0x00    31:0    TAG
0x04    7:0     STATUS
0x04    12:8    ITERATIONS, iterations used (0 if the job did not decode)
0x04    15:14   QUEUE
0x04    31:16   DESC_INDEX, the ring index of the descriptor
0x08    15:0    CLIP_COUNT
0x08    31:16   NONZERO_COUNT
0x0C    15:0    K
======  ======  ==============================================================

Bytes 0x10 to 0x3F are 0. TAG and K are the descriptor's, or 0 after a descriptor read error. ITERATIONS, CLIP_COUNT and NONZERO_COUNT are reported only with status OK, CRC_FAIL and NO_CRC, and are 0 with every other status. If the write of a record returns an error, CQ_PROD still advances, and the completion is counted in the statistics, ST_LAST_ERROR and IRQ_STATUS.ERR(q) with status BUS_ERROR.

An encode job completes with status OK when its coded block has been sent, or with an INPUT status or a check status (among them ILV_COLLISION). Its record carries the descriptor's TAG and K, and ITERATIONS, CLIP_COUNT and NONZERO_COUNT are 0. Nothing else is written to memory for an encode job.

Status codes
~~~~~~~~~~~~

=====  ===============  ===================================================================
Code   Name             Meaning
=====  ===============  ===================================================================
0      OK               decoded and the CRC passed, or encoded
1      CRC_FAIL         decoded, the CRC failed
2      NO_CRC           decoded, the parameter set has no CRC
3      DESC_INVALID     descriptor field check failed
4      PSET_INVALID     parameter set or rate entry check failed
5      K_INVALID        K check failed
6      INPUT_LABEL      a packet for a later request arrived first
7      INPUT_SHORT      the packet ended before the block was complete or without TLAST
8      INPUT_LONG       the packet carried more LLRs than the block needs
9      INPUT_TIMEOUT    no beat of the packet arrived within INPUT_TIMEOUT
10     HARQ_MISMATCH    the source HARQ header did not match
11     ILV_COLLISION    the permutation is not contention-free
12     BUS_ERROR        a bus transfer of the job returned an error
=====  ===============  ===================================================================

Output buffer
-------------

A job that decodes (status OK, CRC_FAIL or NO_CRC) writes a 64-byte header at OUT_ADDR and its K hard decisions from OUT_ADDR + 64 on, bit i of the block in bit i mod 8 of byte i/8. The header has the layout of the first 16 bytes of the completion record, and bytes 0x10 to 0x3F are 0. The block writes exactly 64 + K/8 bytes and nothing else. A job with any other status writes nothing to its output buffer, with two exceptions. After BUS_ERROR from a write of the output, the buffer may be partly written. After BUS_ERROR from the committing HARQ header write, which follows every write response of the output, the whole output is written, its header with the status that the decode gave. The completion is written only after every write response of the output has returned. A write error on the output gives the job status BUS_ERROR.

HARQ buffers
------------

A HARQ buffer holds the soft values of one code block, summed over its transmissions. It starts at a 64-byte aligned address with one 64-byte header beat, and the 3K values follow from base + 64 on in natural order: value 3i is s(i), value 3i+1 is p1(i) and value 3i+2 is p2(i). A buffer is kept in one of two formats, which its header names.

======  ===================  ======================  ============  ================
FORMAT  Value                Value v                 Data beats    Buffer size
======  ===================  ======================  ============  ================
0       signed byte, a sum   byte v                  3K/64         64 + 3K bytes
1       4-bit code           bits 4(v mod 2) + 3 to  3K/128        64 + 3K/2 bytes
                                 4(v mod 2) of
                                 byte v/2
======  ===================  ======================  ============  ================

In the 8-bit format one 64-byte beat holds 64 values, and 64 positions fill exactly three beats. In the 4-bit format a beat holds 128 values, low nibble first, and 128 positions fill three beats, so a buffer is always whole beats. A 4-bit code is sign and magnitude: bit 3 is set for a negative value and bits 2:0 are an index m into eight levels L(0) to L(7), so the code stands for the value L(m) or -L(m). The code 0b1000 is never written and reads as 0. The Code and fixed-point algorithm document gives the levels and the rounding of a sum to a code, in its section HARQ storage.

A combining job reads as many data beats as the FORMAT of its source header names when the header is read, and a storing job writes as many as its HARQ_FMT names. A buffer that may ever hold the 8-bit format must therefore be given 64 + 3K bytes, also while it holds 4-bit codes, because a job that fails before its commit can leave an older 8-bit header in place (see Writing and commit).

======  ======  =====================================================================
Offset  Bits    Field
======  ======  =====================================================================
0x00    0       VALID, the sums belong to a decoded transmission
0x04    15:0    K of the stored block
0x06    3:0     PSET of the stored block
0x08    7:0     COUNT, transmissions combined (1 to 255)
0x0A    1:0     FORMAT, 0 for 8-bit sums, 1 for 4-bit codes
0x0A    3:2     CODE of the stored block, 0 binary, 1 duo-binary
======  ======  =====================================================================

The block writes every other header bit as 0 and ignores it on read. A header written before CODE existed holds 0 there and reads as a binary buffer.

A descriptor with HARQ_COMBINE set reads the buffer at HARQ_SRC in the format that its header names, and one with HARQ_STORE set writes the buffer at HARQ_DST in the format that its HARQ_FMT names. Either flag may be set alone, and a job may read one format and write the other. The source buffer is only read and never written.

Header check
~~~~~~~~~~~~

A combining job reads its source header right after dispatch, before it issues its input request. If VALID is 0, K or PSET differ from the descriptor's, CODE differs from the CODE of the job's parameter-set snapshot, or FORMAT is 2 or 3, the job completes with HARQ_MISMATCH. The LLRs of the two codes are therefore never added. If the header read returns an error, it completes with BUS_ERROR, and so does a job with both flags whose invalidating header write returns an error, whatever its header holds. In every case the job issues no input request and writes no sums.

Combining
~~~~~~~~~

For every position i and each of its three values (s, p1 and p2) the block forms

  sum = sat8(stored + new)

where new is the 6-bit channel value after scale, clip and de-puncturing (0 for a punctured value), stored is the source value when HARQ_COMBINE is set and 0 otherwise, and sat8 limits to -127..127. The source value is the byte of an 8-bit source, or the level of the code of a 4-bit source. The decoder uses clip6(sum), which limits to -31..31. A storing job writes sum itself in the 8-bit format, and its rounded code in the 4-bit format. A job without HARQ_COMBINE therefore decodes its own channel values unchanged, and a job decodes the same bits whatever format it writes, because only the stored copy is rounded.

CLIP_COUNT and NONZERO_COUNT count the combined values of rate recovery only, with or without HARQ flags. The saturation of a sum to -127..127 and its limit to -31..31 for the decoder are not counted anywhere.

The destination COUNT is the source COUNT + 1, saturating at 255, for a combining job, and 1 for a job that only stores.

Writing and commit
~~~~~~~~~~~~~~~~~~

A storing job first writes the destination header as one beat with VALID = 0, FORMAT = HARQ_FMT and every other bit 0 right after dispatch, and the response to that write has returned before its input request is issued. A job with both flags writes its destination header invalid also when its header check fails. A write error on it completes the job with BUS_ERROR, with no input request. The sums follow from HARQ_DST + 64 on. After the job has decoded (OK, CRC_FAIL or NO_CRC), no sum write of the job has returned an error, and every write response of its output buffer has returned without error, the block writes the destination header with VALID = 1, K, PSET, COUNT, FORMAT = HARQ_FMT and the job's CODE as one beat, and the completion is written after the response of that header write. A CRC failure commits, because the next retransmission combines with it. The committing header write of a job can follow output writes of later jobs on the same engine, and the completions of those jobs can be written before it.

After a job fails after its checks (an input status, HARQ_MISMATCH or BUS_ERROR), or after a reset while a storing job is in flight, you must treat its destination buffer as invalid. Its header is then invalid, or it holds the complete commit of this job (a reset after the commit write), or it keeps its previous contents (an error on the invalidating write or a reset before it). Its data beats may be partly written. A job that fails at the descriptor checks (among them ILV_COLLISION) makes no HARQ access and leaves both buffers as they were. The source buffer is left as it was, so you can combine the next retransmission with it. A job that fails in its input or on a source read error can still issue source reads and sum writes until the failure reaches the HARQ combiner, at most 256 source beats beyond those it has combined and sums only of positions that arrived before the failure. Source beats are counted in the source's own format, and a 4-bit beat of which one half was combined when the job failed counts as combined. From then on it issues none, and it waits only for those already issued.

An input failure decides the status of a HARQ job: its completion carries the input status even when a source read or a destination write of the same job also returned an error. Without an input failure, a read error on the source data or a write error on the destination data completes the job with BUS_ERROR. A write error on the destination data can be found only after the job has decoded, and the job then writes nothing to its output buffer. A write error on the committing header write gives BUS_ERROR. Every read and write of a job's HARQ buffers has been answered before the job's completion record is written, also when the job fails.

Buffer hazards
~~~~~~~~~~~~~~

A job that uses the destination of a storing job in flight waits at dispatch (see Dispatch). Firmware normally alternates two buffers per HARQ process, and with that rule a retransmission always combines with a committed or an invalid header, never with one that is being written.

Input requests and the LLR stream
---------------------------------

Each dispatched decode job issues one request on the LLR request channel, in dispatch order. The request carries an ID, the check word, the queue and the TAG. The block numbers the requests of the stream from 0 after reset with a 16-bit request number N, which wraps to 0 after 65,535. The ID is bits 7:0 of N, so it is unique among outstanding requests. The check word is 16 bits wide: bits 7:0 are bitreverse(ID) xor (bits 15:8 of N) xor 0x5A, and bits 15:8 are EPOCH. The check word takes EPOCH as it was when the job entered the block's request table (in rate recovery, or in the encoder for the bit stream), which can be some requests before the request is offered, so you should change EPOCH only while no request waits to be issued. A job that enters the table in the cycle in which an EPOCH write takes effect may take either value. The source must answer with one packet per request, in request order, with the ID and the check word on TUSER of every beat. A packet carries the job's LLRs in transmission order, 64 per beat. TKEEP is ignored on every beat but the TLAST beat, which carries as many LLRs as it has TKEEP bits set, in bytes 0 upward.

A request is outstanding from the cycle after its handshake on the request channel until its job's input completes or fails, so a beat taken in the handshake cycle is matched without it. The block keeps the outstanding requests in request order. A packet starts with its first beat and ends with TLAST, with a beat whose TUSER differs from the packet's, or with a timeout. When a packet starts:

- if its ID and check word match the oldest outstanding request, the packet is that job's input;
- if they match a later outstanding request, every older outstanding request fails with INPUT_LABEL, and the packet is the input of the matched job;
- otherwise the packet is drained to its end, DROP_COUNT is incremented, and no job is charged.

The job that owns a packet completes its input as follows:

- exactly as many LLRs as the rate entry gives for K, REP times the values that its masks keep, with TLAST on the beat of the last one: the input is good;
- TLAST or a TUSER change before the last LLR: INPUT_SHORT;
- the last LLR on a beat without TLAST, and then a TUSER change or a TLAST beat with no TKEEP bit set: INPUT_SHORT, because the packet did not end on its last LLR;
- the last LLR on a beat without TLAST, and then no further beat: INPUT_TIMEOUT;
- one LLR more than needed: INPUT_LONG at once, and the rest of the packet is drained;
- INPUT_TIMEOUT counted cycles without a beat of the packet (see Input timeout): INPUT_TIMEOUT, and the rest of the packet, if any, is drained.

A beat that carries the ID of a request that has already failed is part of a drained packet. In particular, beats that arrive after a timeout with the same TUSER start a new packet, which is drained and counted in DROP_COUNT. A failed job releases its buffers without decoding.

DROP_COUNT counts packets, not beats. It advances by one for the first beat of every packet that matches no outstanding request, and never for the later beats of that packet, which are drained up to its TLAST or the first beat with another TUSER, also across a timeout of the oldest request. The rest of a packet after INPUT_LONG is drained in the same way but is not counted, because the packet started as the input of the job that completes with INPUT_LONG. Its beats still count as cycles without a beat for the timeout of the next request. The count takes a packet some cycles after the handshake of its first beat, once the beat is classified (later while the beat waits or is matched again), so a read or a clear of DROP_COUNT accepted in those cycles may see the count before or after that packet.

An ID comes back every 256 requests, but with another check word, because bits 15:8 of N have changed. Under one EPOCH, the ID and check word of a request repeat only 65,536 requests later. A request never matches a packet whose check word carries another EPOCH, whatever the request numbers, and reset clears N but not the EPOCH that software writes afterwards. A late packet of a failed request is therefore drained, and never taken as the input of another request, as long as it starts before 65,536 further requests of its stream have been issued under any EPOCH. The packet of a request issued before a reset is never taken by a request issued after it, as long as software keeps the EPOCH rule (see Reset).

Input timeout
~~~~~~~~~~~~~

The timeout runs for the oldest outstanding request, also before its packet starts. A cycle is counted when ``s_llr_tready`` is high and no beat of that request's packet is taken in it. A beat of any other packet (a drained one, for example) does not stop the count, except an excused beat of a late packet (see Late packets), and cycles with ``s_llr_tready`` low are not counted. The count starts with the cycle after the request's handshake, or after the cycle in which the input of the request before it ends if that is later, and starts again with the cycle after each beat of the packet. The job fails with the INPUT_TIMEOUT-th counted cycle. Every beat taken after that cycle is matched against the requests that remain.

The block never lowers ``s_llr_tready`` for the timer, so a beat of the packet offered in what would be the last counted cycle is taken, and the count starts again. With INPUT_TIMEOUT = 1, for example, the first beat must be offered in the cycle after the request's handshake, and every later beat in the cycle after the beat before it. A beat in the last counted cycle that ends the packet short or carries a later request's ID decides the job's status instead of the timeout.

A value written to INPUT_TIMEOUT is in force from the cycle in which the register port offers the write response (``s_axil_bvalid`` rises), also for the request that is being timed. That request keeps the cycles it has already counted, and its job fails with the first counted cycle at which its count, with that cycle, reaches the value in force in that cycle. Raising the value therefore gives the request more time, and lowering it to the count already reached or below fails the job with its next counted cycle, although the request met the value in force before the write. A counted cycle before the cycle of the write response is judged against the old value, except that one followed within two cycles by a cycle with ``s_llr_tready`` low may be judged against either value. Because the job fails once its count reaches the value in force, no count exceeds 2^24 - 1.

``s_llr_tready`` is low during reset and in the first cycle after it (see Reset). It is also low for one cycle after each request that a beat of another TUSER fails (INPUT_SHORT on a TUSER change, or INPUT_LABEL), because that beat is matched again, and while the block cannot take more LLRs: while a second beat waits behind one not yet classified, and after a ready cycle without a beat while a beat is still unclassified. Otherwise the stream takes one beat per cycle. The same holds for ``s_bit_tready``.

An INPUT_TIMEOUT that the source can meet is one above the longest gap that it leaves, in cycles with ``s_llr_tready`` high, between a request's handshake (or the end of the packet before it) and the packet's first beat, and between two beats of one packet. A source slowed by a fade, or one that sends long packets at a fraction of the stream rate, must be covered by that value, because every gap is counted in full.

Late packets
~~~~~~~~~~~~

The block keeps the four requests of each stream that failed last with INPUT_TIMEOUT or INPUT_LABEL, with their ID, check word and planned length. The planned length is the number of beats that the request's packet would have had: ceil(REP*C/64) on the LLR stream, for the C values that the rate entry keeps at K, and K/64 on the bit stream. A fifth failure replaces the oldest of the four, and reset empties the table.

A packet that starts with the ID and check word of a kept request is a late packet. It is drained like any packet without a job and counted once in DROP_COUNT, and the kept request leaves the table, so only one packet is excused per failure. Each of its first planned-length beats starts the timeout count of the oldest outstanding request again, in the same way as a beat of that request's own packet. Its later beats, and the beats of every other drained packet, are counted as cycles without a beat, as under Input timeout. A late packet of the expected length therefore costs the requests behind it no time as long as the source keeps its gaps within INPUT_TIMEOUT, and a source that never stops sending still fails each request with INPUT_TIMEOUT. Like every drained packet, a late packet ends only with TLAST or a beat of another TUSER, never with a timeout of the oldest request, so its beats after a long gap are still excused up to its planned length. Each kept request excuses at most its planned length, so the requests behind it are held for at most four planned lengths of excused beats, each up to INPUT_TIMEOUT - 1 cycles apart.

The packet of an outstanding request is always matched first, and only a packet that matches no outstanding request is compared with the kept ones, so a beat is never taken from a job by the late-packet rule.

The table keeps four failures. A source that falls more than four failed requests behind, for example after a fade during which five or more requests of the stream time out, sends the packet of an evicted request as an ordinary drained packet, whose beats are counted, and the requests behind it can then time out one after another for as long as the source stays behind. You should reset the stream source and the block together, or stop issuing jobs on the stream until the source has sent its backlog, when more than four requests of a stream fail in a row. The rest of a packet after INPUT_LONG is not excused either, so a source must never send more LLRs than its request plans, for example by sending a REP = 4 packet for a REP = 1 rate entry.

Encode jobs
-----------

An encode job (OP = 2) reads K information bits u(0) to u(K-1) from the bit stream and sends the code word of the algorithm specification on the coded stream, binary or duo-binary as the CODE of its parameter set says. Nothing is written to memory except its completion record, which has STATUS OK, ITERATIONS, CLIP_COUNT and NONZERO_COUNT 0, and the TAG and K of the descriptor.

Encode jobs are dispatched in the same priority and ring order as decode jobs, whenever the encoder can take one. It can take one whenever it has a free input buffer and fewer than eight encode jobs are dispatched and not yet completed. Each one issues one request on the bit request channel, in dispatch order. The bit stream numbers its own requests, and the ID and the check word are formed from its request number N as on the LLR stream. The answer is one packet of exactly K/64 beats with TLAST on the last, and bit b of beat n is u(64n + b). The request, matching, drain, DROP_COUNT, timeout and late-packet rules of the LLR stream apply unchanged, counted in beats:

- TLAST or a TUSER change before beat K/64: INPUT_SHORT;
- beat K/64 without TLAST, and then a TUSER change: INPUT_SHORT;
- a beat after beat K/64 of the packet (beat K/64 without TLAST is not yet an error): INPUT_LONG at once, and the rest of the packet is drained;
- INPUT_TIMEOUT counted cycles without a beat of the packet, counted as under Input timeout with ``s_bit_tready`` in place of ``s_llr_tready``: INPUT_TIMEOUT.

A job whose permutation is not contention-free, that is, (P*l + S(l)) mod 4 is not one to one over l = 0..3, or a duo-binary job that breaks the parity rule on S, fails at the descriptor checks with the first failing status of their order, ILV_COLLISION when only these rules fail, and issues no request. A job that fails sends nothing on the coded stream.

A good job sends its coded bits in transmission order: for each position i in turn, s(i) when the data mask keeps phase i mod T, then p1(i) and p2(i) when the parity mask keeps it, each kept bit REP times in a row. The bits are packed 128 per beat, the first bit in bit 0 of the first beat. A block of C kept bits is therefore REP*C bits long, and its last beat carries (REP*C) mod 128 bits, or 128.

=================  ==============================================================
Field              Value
=================  ==============================================================
m_cod_tdata        coded bits, bits beyond the valid count of a beat are 0
m_cod_tuser 31:0   TAG of the descriptor
m_cod_tuser 39:32  valid bits of the beat, 1 to 127, or 0 for 128
m_cod_tlast        the last beat of the block, exactly one per block
=================  ==============================================================

Every beat but the last carries 128 bits. When the block's coded length REP*C is a multiple of 128 bits, its last beat is full, with count 0 and TLAST. The beats of one block are contiguous, and blocks follow the dispatch order of their jobs. The completion of an encode job is reported only after its last coded beat has been accepted, and encode jobs complete in the order in which they were dispatched. Backpressure on the coded stream stalls the encoder without loss, and, through its full input buffers or its table of unreported jobs, the dispatch of further encode jobs.

Dispatch
--------

Dispatch is strict priority, queue 0 first, and in ring order within a queue. A checked descriptor leaves its queue only when its completion slot and a free entry of the queue's 16-entry reorder buffer are reserved for it. A failed descriptor then completes at once. A decode job also needs an engine that has fewer than two jobs assigned and, if it has one, whose remaining time is at most LEAD_TIME. The remaining time of an engine is the time its current block needs to reach its iteration bound, plus the full decode bound of every job assigned to it that has not started decoding. The decode bound of a pair block is T(K, I) = 2*I*(W + 24) + 40 cycles, with W = K/(2M), M = min(L, K/32) windows for L lanes per engine (CONFIG bits 15:8), and I the iteration bound (MAX_ITER). At K = 8,192 with 32 lanes and I = 6, T = 1,864 cycles. The decode bound of a triple block is T(K, I) = 2*I*(S + 20) + 40 cycles, with S = 18 + 2*ceil((N/2 - 16)/3) steps per recursion and N = K/M, which gives 1,408 cycles at K = 8,192 with 32 lanes and I = 6. A binary block is a triple block when 8 divides N, and every other block, among them every duo-binary block, is a pair block (Code and fixed-point algorithm document, section Radix-8 steps). The engines of this release decode every block as a pair block, so every block has the pair bound. A duo-binary job halves M where the algorithm specification says so (section Duo-binary mode, Windows), which with 32 lanes gives M = 16 and W = K/32 for K an odd multiple of 128 from 1,152 to 3,968. At K = 3,968 and I = 16, T = 4,776 cycles for a duo-binary job against 2,792 for a binary one. Which eligible engine takes a job is not visible at the ports.

An encode job (OP = 2) leaves its queue in the same strict priority and ring order. It needs no engine, but it waits until the encoder can take it (see Encode jobs). A queue whose head waits for an engine, for the encoder or for a HARQ buffer (below) holds back only its own later descriptors, and a lower-priority queue may dispatch in the meantime.

A HARQ job is held back while another job uses its buffer. A STORE job is in flight from its dispatch until its own completion is reported inside the block. That report follows the response of its commit write, or every answer to its HARQ accesses when it fails, and comes no later than the publication of its record. A decode job is not dispatched while its HARQ_SRC (with HARQ_COMBINE) or its HARQ_DST (with HARQ_STORE) equals the HARQ_DST of a STORE job in flight. It waits at the head of its queue until that STORE job has left flight, so a combining job always reads a buffer whose write-back has finished or failed. The block tracks at most sixteen STORE jobs in flight, and a further STORE job waits until one of them has left flight. Two jobs that only read the same source buffer are not held back. A descriptor that fails its checks is never held back by its HARQ flags and never counts as a STORE job in flight, because it accesses no buffer.

Largest LEAD_TIME
~~~~~~~~~~~~~~~~~

A larger LEAD_TIME lets an engine take its next job earlier, so that the job is loaded while the engine still decodes. The completion bound (section Completion latency) holds for every LEAD_TIME up to

  L_max = 4,000 - n*W_max - 2*K_max/64 - 2*B - 100

cycles. W_max = K_max/(2L) is the number of window rows of the largest block, n is 2 when the block has more than one engine and 1 when it has one, and B = 200 is the largest write response time, in cycles from the last data beat of a burst to its response, that the rule allows for. In the shipped configuration (four engines of 32 lanes, K_max = 8,192) L_max is 2,988 cycles, and with one engine of four lanes it is 2,220. Every cycle by which write responses exceed B lowers L_max by two. The block does not limit the register, and a larger value can make a job miss its bound by up to the excess.

The rule follows from the worst case, a job J dispatched to an engine whose one assigned job A has not started because A's input has not yet arrived. The remaining time of the engine is then A's full decode bound T_A, which LEAD_TIME limits. J's packet follows A's in request order, so at J's reference point the engine still has to load A, decode it for up to T_A cycles and then start J. T_I covers the decode of J but not that of A, because A can belong to another queue. When A has already started, its remaining time runs down from J's dispatch and no load of A is left, so that case is shorter. The other terms come from the latencies of the block itself:

- The loader copies A's block into the engine at one row per cycle, W rows, and before it at most one block for another engine, which holds the loader's second staging buffer.
- J's hard decisions can wait while the packer reads those of A, and the packer then reads J's, K/64 beats each.
- J's record waits for the responses of its output writes and, for a storing job, of its committing header write.
- 100 cycles cover the short pipelines of rate recovery, the HARQ combiner, the loader, the engine's start and stop, the packer's writes, the report and the record write.

Completion latency
------------------

For every descriptor, the write of its completion record is offered within 4,000 + T_I + H cycles after the descriptor's reference point. The offer is the first cycle in which ``m_axi_awvalid`` is high with ID 1 and the address of the record's slot.

T_I is the largest decode bound T(K, I) among the job itself and the earlier jobs of its queue that are still in flight at the reference point, that is, whose record write is offered after it. A job counts with its own bound only if it decodes: it took its whole input and completes with OK, CRC_FAIL or NO_CRC, or with BUS_ERROR from a write of its output, of its destination sums (ID 9) or of its committing header. A job that fails its checks or its input counts 0, and so does every encode job, whose MAX_ITER is ignored.

H is the number of cycles after the reference point, up to the offer, in which the environment held a transfer that the block offered: ``m_axi_awvalid``, ``m_axi_wvalid`` or ``m_axi_arvalid`` high with its ready low, or ``m_cod_tvalid`` high with ``m_cod_tready`` low. Delays on the read data and write response channels, on the request channels and on the input streams are not counted.

The reference point of a descriptor is the latest of its own event and the end of the input (the last input beat or the input failure) of every earlier descriptor of its queue that is still in flight at its dispatch. Its own event is the end of its input, or its dispatch for a job that issues no input request. Records are published in ring order, so a job cannot complete before an earlier job of its queue, and that one may wait on its input for as long as the stream withholds it. None of these points is visible at the ports as such, so each is taken from a port event that is no later than the real point, which makes the rule stricter, except where the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Job
     - Reference point as seen at the ports
   * - Issues an input request
     - The earliest of the candidates below, because the input ends at whichever comes first
   * - Candidate: packet with TLAST
     - Handshake of the TLAST beat of its own packet (good input or INPUT_SHORT)
   * - Candidate: too many LLRs
     - Handshake of the beat that carries the first LLR beyond the block (INPUT_LONG)
   * - Candidate: another packet starts
     - Handshake of the first beat of a packet that answers a later request (INPUT_LABEL), or of any beat with another TUSER once its own packet has started (a packet cut by a TUSER change)
   * - Candidate: timeout
     - The cycle in which ``s_llr_tready`` has been high for INPUT_TIMEOUT cycles after the latest of its request handshake, the reference point of the request before it, the last beat of its own packet and the last excused beat of a late packet taken while it was the oldest outstanding request
   * - Issues no request
     - The last data beat of its descriptor read
   * - Fails its HARQ header check (HARQ_MISMATCH, or BUS_ERROR on the header read or the invalidating header write)
     - The first offer of its header read (ID 8 at HARQ_SRC) or of its invalidating header write (ID 9 at HARQ_DST), whichever comes first. The job waits for an engine like every decode job, so its descriptor read can lie long before its dispatch, and it issues these accesses right after dispatch. This point is later than the dispatch by the block's own few cycles of dispatch latency
   * - Earlier jobs of its queue
     - The reference point of the descriptor ahead of it in its queue, which already covers every earlier one. An earlier job that completed before the dispatch ended its input before it, so taking every earlier job into account never moves the point later than the real one

An encode job follows the same rules on the bit stream: ``s_bit_tready`` takes the place of ``s_llr_tready``, and the beat after beat K/64 is the candidate for too many beats.

AXI4 master
-----------

The master issues bursts of at most 16 beats, never across a 4 KB boundary. It keeps up to 16 read bursts outstanding for each read requester (descriptor reads and HARQ reads each have their own 16) and 32 write bursts in all, which any one write requester can fill. Each requester has its own ID, so read data of one requester returns in order.

=====  ==============================================================================
ID     Requester
=====  ==============================================================================
0      descriptor reads
1      completion record writes
2+e    output writes of engine e, and the committing HARQ header of its storing jobs
8      HARQ header and source reads
9      HARQ destination header invalidation and sums
=====  ==============================================================================

Where requests meet
-------------------

- Two queues ready in the same cycle: the lower queue number dispatches first. A head with HARQ_COMBINE or HARQ_STORE is not ready in the second cycle after the dispatch of any STORE job, whatever its buffers, so a lower-priority queue can dispatch in that cycle.
- A descriptor slot rewritten by software after DQ_CONS passed it: the block uses the contents it read.
- A parameter set written while a descriptor that names it is checked: the job uses the snapshot taken when its check started.
- Completions of different queues: their order relative to each other is free, their order within a queue is ring order.
- Reads and writes of the block to different buffers: the order is free. No read or write of a job's buffers is issued or outstanding when that job's completion record is written.
- A combining job followed by a storing job whose HARQ_DST is the earlier job's HARQ_SRC: the storing job's invalidating header write is issued only after every earlier header read of that buffer has returned, so the combining job reads the header as it was at its dispatch. Header reads of other buffers do not delay the write.
- A combining job followed by a storing job whose HARQ_DST is the earlier job's HARQ_SRC: every source read of the earlier job has returned before the first sum write of the later job.
- An OUT_ADDR or HARQ buffer that overlaps another buffer of a job in flight, its own job included, or two HARQ buffers with different bases whose ranges overlap: you must not submit these. The block compares HARQ base addresses only, so the final memory contents are then undefined.
- A register read and write in the same cycle: the read returns the old value.
- A write to INPUT_TIMEOUT while a request is timed: the new value applies to that request, with the cycles it has already counted (see Input timeout).
- A hardware set and a software clear of one IRQ_STATUS bit in the same cycle: the bit stays set.
- A statistics update and a clear of the same counter in the same cycle: the update is applied to the cleared value.
- A drained packet on the LLR stream and one on the bit stream in the same cycle: DROP_COUNT advances by two.
- A HARQ job whose source or destination is the destination of a STORE job in flight: it is dispatched only after that STORE job has left flight (see Dispatch), in its queue's order.
- Two STORE jobs with the same destination: the second is dispatched only after the first has left flight, so the last one dispatched writes the buffer last.
