DMA
===

nzc_dma writes the LLRs and frame records of every carrier into a ring of slots in memory through one
AXI4 write master of 128 bits. It is built from four parts, one module each:

========================  ===================================================================
module                    function
========================  ===================================================================
``nzc_dma_order``         one output FIFO per engine, room reporting, per-carrier job order
``nzc_dma_alloc``         frame and slot allocation, drop and halt rules, LLR packing into
                          beats, staging buffer, burst and record formation
``nzc_dma_axi``           address calculation, AW and W channels
``nzc_dma_track``         B responses, write index, halt, outstanding writes per carrier
========================  ===================================================================

Entries of both engines pass the order stage one at a time and reach the allocator in an order that keeps
every carrier's jobs in job order. The allocator keeps every carrier's ring state in flops and handles one
entry a cycle. It packs LLR bytes into 16-byte beats in a per-carrier partial-beat register, writes
complete beats into a staging RAM and issues a burst descriptor for every finished piece of payload and for
every record. The staging RAM (512 x 128 bits) gives every carrier two block buffers of 16 beats, so one
block can be filled while the previous one is sent. The AXI engine registers the stride and base of the
burst's carrier in one stage, computes the address in the next three (slot times stride, plus block, plus
base), and drives AW and then W from the staging RAM or from a small record queue. The response tracker
matches B responses by ID and moves the write index that software sees.

The allocator waits, and the order stage with it, only when the block buffer it must write is still being
sent, when the descriptor or record queue is full, or when the carrier has 16 bursts without a response.
The engines see this only as ``dma_sched_room`` going low.

Ports
-----

===========================  =====  ================================================================
port                         dir    meaning
===========================  =====  ================================================================
``engine_dma_valid[e]``      in     entry from engine e (``nzc_eng_out_t``), no backpressure
``engine_dma_out[e]``        in     kind, carrier, job seq, data
``dma_sched_room[e]``        out    FIFO e can take three whole jobs of output
``regs_dma_ring[c]``         in     base (256-byte aligned), slot count S, stride in 256-byte units
``regs_dma_rd_idx[c]``       in     software read index
``regs_dma_start[c]``        in     pulse, START
``regs_dma_restart[c]``      in     pulse, DMA_RESTART
``regs_dma_axi_cfg``         in     AWCACHE and AWPROT of every burst
``regs_dma_clear``           in     clears the dropped-frame counters of the status
``dma_regs_stat[c]``         out    write index, halted, dropped frames
``dma_regs_error[c]``        out    pulse, carrier c halted on an error response
``dma_regs_frame[c]``        out    pulse, write index of c advanced
``m_axi_aw*``, ``m_axi_w*``  out    AXI4 write address and data
``m_axi_b*``                 in     AXI4 write response
``m_axi_ar*``, ``m_axi_r*``  --     read channel, idle
===========================  =====  ================================================================

Engine output
-------------

Each engine pushes at most one entry a cycle. The DMA relies on the following from the engines and the
scheduler:

* Every job ends with exactly one JOB_END entry, and an engine's entries of one job are contiguous.
* The job seq of a carrier is 0 for its first job after reset and counts up by one, modulo 256, with every
  job granted to it. It is never reset by START or STOP.
* A job of a carrier is granted only after the previous job of that carrier has released its engine, and
  every entry of a job has been pushed by then.
* A frame's first LLR entry has ``frame_start`` set. LLR entries carry 1 to 3 LLRs, ``llr[0]`` first.
* A frame's record is REC_LO followed by REC_HI of the same carrier in the next cycle. Records of a
  carrier come in frame order, after the frame's last LLR entry, and the record of frame F arrives before
  the first LLR entry of frame F+2. A record may also arrive when no frame of the carrier is waiting for
  one. The frame stage sends such a record after a FRAME state word read with a double-bit error, when
  it cannot tell whether a frame was open (Frame stage, Lost FRAME state).
* A job's last output leaves the engine less than 576 cycles after the job's slot at the engine input
  ends.

Output FIFOs and room
---------------------

Each engine has a FIFO of 1,024 entries of ``nzc_eng_out_t`` (126 bits, RAM-backed). ``dma_sched_room[e]``
is a flop that is high when FIFO e held at most 1,024 - 3 x 264 = 232 entries in the previous cycle.

Three jobs cover everything that the scheduler can have granted to engine e and that has not yet reached
the FIFO. The scheduler grants e only when e has no job queued, so at a grant there is the granted job, at
most one job running at the engine input and, because a job's output leaves the engine within one job slot
after its input ends, at most one earlier job still in the pipeline. Each job sends at most
NZC_JOB_OUT_MAX = 264 entries. Between the grant and the next grant to e the FIFO only receives entries of
these three jobs, so it cannot overflow. The one-cycle delay of the room flop is safe, because every entry
pushed in that cycle belongs to a job that was already counted.

Job order
---------

The order stage keeps an expected seq ``exp_seq[c]`` per carrier (reset 0). The head of FIFO e, of
carrier c and seq s, may leave only when s equals ``exp_seq[c]``. When a JOB_END leaves, ``exp_seq[c]``
becomes s + 1 modulo 256. One entry leaves per cycle. When both heads may leave, the FIFO that did not
send the previous entry goes first. After a REC_LO leaves FIFO e, the next entry is taken from FIFO e, so a
record reaches the allocator as two consecutive entries.

This order cannot deadlock. Each FIFO holds its engine's jobs in the order they started, and a carrier's
job k+1 starts only after job k has been pushed completely. Suppose both heads wait. The head of FIFO 0
waits for an older job of its carrier, which must be in FIFO 1 and started before it, so the head of
FIFO 1 started before the head of FIFO 0. The same argument with the FIFOs exchanged gives the opposite
order, which is a contradiction. A head that waits while the other FIFO is empty waits only until the older
job's entries arrive.

Rings and slots
---------------

Every carrier has a ring of S slots at ``base``. Slot i begins at

  A(i) = base + i x stride x 256

and holds the frame record at offset 0 (32 bytes) and the frame's LLRs, one byte each, from offset 32.
An LLR byte is the 6-bit LLR sign-extended to 8 bits. A slot takes at most P = stride x 256 - 32 LLR
bytes. Further bytes of the frame are not written, and the record still carries the engine's LLR count.
The ring configuration of a carrier may change only while its DMA is idle and before START, and it must
satisfy S >= 2, stride >= 1 and ``rd_idx`` < S.

Each carrier has three 16-bit indices, all reset to 0:

===========  ======================================================================================
index        rule
===========  ======================================================================================
alloc        next slot to allocate. At a frame start the frame gets slot alloc unless the ring is
             full, and alloc becomes alloc + 1 modulo S.
wr           write index seen by software (``dma_regs_stat.wr_idx``). Slot wr is committed and wr
             becomes wr + 1 modulo S when the OKAY response to the slot's record arrives while the
             carrier is not halted.
rd           software read index ``regs_dma_rd_idx``. Software moves it forward, never past wr.
===========  ======================================================================================

The ring is full at a frame start when (alloc + 1) modulo S equals rd, so at most S - 1 slots are in use.
A full ring drops the whole frame: none of its LLRs and not its record are written. Because allocation
uses alloc and not wr, a frame whose slot still awaits responses is never overwritten, and wr never passes
alloc.

Frames
------

Entries of one carrier are handled in the order they leave the order stage. The allocator keeps, per
carrier, the current frame (the one receiving LLRs) and the waiting frame (LLRs complete, record not yet
arrived). Each is NONE, SLOT (with its slot index) or DROP.

At an LLR entry with ``frame_start``:

1. A pending START or DMA_RESTART is applied if its condition holds (see below).
2. The current frame ends. If it is SLOT, its payload tail is written (next section). It becomes the
   waiting frame.
3. The new frame is DROP if the carrier is halted or the ring is full, and the dropped-frame counters
   increase by one. Otherwise it is SLOT with slot alloc, and alloc advances.
4. The entry's LLRs are placed as for any LLR entry.

An LLR entry without ``frame_start`` adds its LLRs to the current frame when that frame is SLOT and the
carrier is not halted. It is discarded otherwise.

A record belongs to the waiting frame when there is one, otherwise to the current frame. At REC_LO, when
the record belongs to the current frame and that frame is SLOT, its payload tail is written. At REC_HI the
record is written when its frame is SLOT and the carrier is not halted, and discarded otherwise. The frame
then becomes NONE. A record that finds both frames NONE is discarded and changes neither the indices nor
the record drop counter.

While a carrier is halted every SLOT frame of it is handled as DROP.

Record
------

The record is written as one burst of two full beats at A(i), after every payload burst of the slot
(little-endian):

========  ====  =====================================================================
offset    size  content
========  ====  =====================================================================
0x00      4     ``rec_lo.frame_seq``
0x04      1     carrier
0x05      1     ``rec_hi.modulation``
0x06      2     ``rec_lo.flags``
0x08      4     ``rec_hi.llr_count``
0x0C      4     frames dropped since the previous written record (see below)
0x10      8     ``rec_lo.timestamp``
0x18      2     ``rec_hi.snr``
0x1A      2     ``rec_hi.noise_var``
0x1C      4     zero
========  ====  =====================================================================

Every carrier has a record drop counter (32 bits, saturating). Every dropped frame increments it. A
written record carries its value at the REC_HI entry and clears it, so a frame dropped before the REC_HI of
the waiting frame is counted in the waiting frame's record. START clears it when it takes effect.
DMA_RESTART does not, so the frames dropped while halted show in the first record after the restart.

Payload writes
--------------

The LLR bytes of a SLOT frame are numbered k = 0, 1, ... in entry order and, within an entry, from
``llr[0]``. Byte k goes to A(i) + 32 + k for k < P. Let n be the number of bytes written.

The range A(i) + 32 to A(i) + 32 + n - 1 is cut at every 256-byte-aligned address. Each piece is one INCR
burst from the 16-byte beat holding its first byte to the beat holding its last byte, so the first piece of
a slot has at most 14 beats and the others at most 16. Bursts never cross a 256-byte boundary, and
therefore never a 4 KB boundary. Every beat has all strobes set except the last beat of the frame's last
piece, which has strobes for bytes 0 to ((32 + n - 1) modulo 16) of the beat. Unwritten bytes carry zero
data.

A piece is issued when its last byte is placed and it ends on a 256-byte boundary, or else when the
frame's payload tail is written (the next frame start of the carrier, or the REC_LO of the frame's own
record, whichever comes first). The record burst follows the slot's last payload burst.

For one carrier, bursts appear on AW in the order the allocator issues them, which is the order of the
carrier's entries. The order between carriers depends on timing and is not specified, since rings of
different carriers do not overlap. The W beats of every burst follow in AW order without interleaving.

AXI attributes
--------------

==========================  ============================================================================
signal                      value
==========================  ============================================================================
``m_axi_awid``              carrier index
``m_axi_awsize``            4 (16 bytes)
``m_axi_awburst``           INCR
``m_axi_awlen``             beats - 1, at most 15
``m_axi_awlock``            0
``m_axi_awqos``             0
``m_axi_awcache``           ``regs_dma_axi_cfg.awcache`` in the cycle the allocator issued the burst
``m_axi_awprot``            ``regs_dma_axi_cfg.awprot`` in the cycle the allocator issued the burst
``m_axi_bready``            low in reset, high from the second cycle in which ``s_axis_tready`` is high
``m_axi_arvalid``           0, with every other AR output at 0
``m_axi_rready``            as ``m_axi_bready``, so a stray R beat cannot block the interconnect
==========================  ============================================================================

The W channel of a burst starts at the earliest with its AW handshake. Several bursts may be outstanding.
Every carrier has at most 16 bursts issued by the allocator and not yet answered, and the allocator waits
when a carrier is at that limit.

Responses and write index
-------------------------

Responses of one ID come back in issue order, so the tracker keeps per carrier a queue of one bit per burst
(record or payload). An OKAY response to a record burst commits the next slot when the carrier is not
halted: wr advances and ``dma_regs_frame[c]`` pulses in the cycle ``dma_regs_stat[c].wr_idx`` shows the new
value. Because a record is the last burst of its slot and responses of one ID are in order, every write of
the slot has been answered at that point.

Errors and halt
---------------

A SLVERR or DECERR response to any burst of carrier c sets ``halted`` and pulses ``dma_regs_error[c]``
once, at the transition. While halted:

* wr does not move.
* Entries of c are discarded by the allocator and never stall either FIFO. Frame starts are dropped and
  counted.
* Bursts the allocator issued before the halt was seen are still written, AW and every W beat.

Which entries of c the allocator handled before it saw the halt depends on timing, so memory at and
after slot wr of a halted carrier is not defined.

START and DMA_RESTART
---------------------

``regs_dma_start[c]`` makes a START pending. ``regs_dma_restart[c]`` makes a DMA_RESTART pending when the
carrier is halted and is ignored otherwise, also in the cycle in which a pending command takes effect. A pending command takes effect at the first frame start of
carrier c at which c has no outstanding burst (issued by the allocator, B response not yet received), in
step 1 of the frame start rules, before the full test:

=============  ================================================================================
command        effect
=============  ================================================================================
START          halted = 0, alloc = 0, wr = 0, record drop counter = 0
DMA_RESTART    halted = 0, alloc = wr (slots allocated after the last committed one are reused)
=============  ================================================================================

Both abandon the carrier's current and waiting frames: the current frame's unwritten tail is not written
and their records are discarded. START wins when both are pending. A frame start that finds the carrier
with outstanding bursts keeps the command pending and is handled as usual. Software issues START on a
stopped carrier and DMA_RESTART on a halted one after its responses have drained, which makes the point
of effect the carrier's first frame start after the command.

Before START, software must have read every committed slot and must set ``rd_idx`` to 0, and it must not
move ``rd_idx`` until the command has taken effect (``wr_idx`` reads 0 and a frame has started). The ring
then restarts empty at slot 0. After DMA_RESTART the ring continues from the last committed slot, so
``rd_idx`` stays valid and the first frame after the restart goes to slot wr.

Status
------

=====================================  =================================================================
field                                  meaning
=====================================  =================================================================
``dma_regs_stat[c].wr_idx``            wr
``dma_regs_stat[c].halted``            halted
``dma_regs_stat[c].dropped_frames``    frames dropped (ring full or halted), 32 bits, saturating,
                                       cleared by ``regs_dma_clear``. A drop in the cycle of the clear
                                       is not counted.
=====================================  =================================================================

Reset
-----

``rst_n`` clears every FIFO, queue and index of the DMA. While it is low ``dma_sched_room``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready`` and ``m_axi_rready`` are low and the status reads
zero. Bursts in flight are forgotten, so the interconnect and the memory must be reset with the block. The
first job of every carrier after reset has job seq 0.

Verification
------------

The bound checker modules assert the AXI rules (burst length, 4 KB, W beat count, W only after its
address, stable payload while stalled, idle read channel), that no engine entry meets a full FIFO, that two
waiting FIFO heads never block each other, that only a head whose job is next leaves, that record halves
stay together, and that a halted carrier never stalls the order stage. The ring checker keeps, per carrier,
the number of slots allocated and neither committed nor abandoned (in flight) and asserts:

==================  =====================================================================================
assertion           rule
==================  =====================================================================================
wr behind alloc     (alloc - wr) modulo S equals the number of slots in flight
alloc behind rd     (wr - rd) modulo S plus the slots in flight is at most S - 1
commit allocated    a commit happens only with a slot in flight
record order        a record burst targets slot (wr + record bursts outstanding) modulo S, and fewer
                    records are outstanding than slots are in flight
==================  =====================================================================================

Together the last two mean that each record is written once, in slot order, and only for an allocated
slot. The same checker runs in simulation and in the formal proof. The proof takes the allocator and the
response tracker with two carriers, four slots, a response queue of four and free stimulus: any entries
(with the record of a frame arriving before the frame after next starts), any stalls and buffer releases,
any B responses with any ID and any response code, DMA_RESTART at any time, and a software model that
reads committed slots and issues START only on a drained ring. It is proved by k-induction at depth 4
with helper invariants that tie the frame states, the response queue and the indices together, so it
holds for traces of any length at that size.

The unit testbench compares every burst (address, length, cache, protection, every beat and strobe),
every status value and pulse, and the memory contents of each slot at its commit with a memory-image
model written from this section. The model takes the entries of each carrier in the order the allocator
accepts them, with the value of ``rd_idx`` in that cycle. The entry order of each carrier is checked
against the order in which the testbench generated the jobs.

===============  ==================================================================================
run              stimulus
===============  ==================================================================================
r2_full          two carriers, four slots, short back-to-back frames, B latency 100 to 400 cycles and
                 a slow reader, so frames are dropped while earlier slots wait for responses
r1_order         one fast carrier alternating engines in short jobs, three others sharing the FIFOs,
                 AWREADY low 2,500 of every 5,000 cycles and WREADY low 1,800 of every 3,700, so both
                 FIFOs fill and room is withdrawn
err_payload      SLVERR or DECERR on a payload burst of one carrier, DMA_RESTART after drain
err_record       the same on a record burst
start            START on a running ring after drain, indices back to zero
random           eight carriers, every LLR count, a slot too small for its frames, random ready on
                 AW and W, B latency 0 to 120 with responses reordered across IDs, an error and
                 restart, random status clears and AXI attribute changes
reset            reset in mid-traffic with bursts in flight, outputs and status checked in reset,
                 then new streams from job seq 0
===============  ==================================================================================
