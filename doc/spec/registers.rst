Registers
=========

nzc_regs is the APB4 slave of the block. It holds the global configuration, the per-carrier shadow and
active sets, the commands and the status, and it forwards accesses to the symbol-domain configuration to
the context store. The register map below is generated into ``include/nzc_regs.h`` from
``rtl/regs/nzc_regs_map.yaml``, and the RTL decoder is checked against that description.

.. map-start

Address map
~~~~~~~~~~~

``paddr`` is a byte address and bits [1:0] are ignored. Every register is 32 bits wide.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - address
     - contents
   * - 0x0000 to 0x0FFF
     - global registers
   * - 0x1000 + c x 0x800, offsets 0x000 to 0x3FF
     - carrier registers of carrier c (c below the number of carriers)
   * - 0x1000 + c x 0x800, offsets 0x400 to 0x67F
     - symbol-domain configuration of carrier c, held in the context store: word w of bank b at
       0x400 + b x 0x80 + w x 8, bits [31:0] at that offset and bits [63:32] four bytes above
   * - anything else
     - unmapped

Banks are numbered MF 0, TIMING 1, EQ 2, CARRIER 3, FRAME 4, and each has 16 configuration words. The
field layout of each word is given in the specification of its engine stage, and the header names every
field with its word, shift and width. The EQ bank is unmapped when
NZC_HAS_EQ is 0.

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - type
     - behaviour
   * - RO
     - read only; a write gets PSLVERR and changes nothing
   * - RW
     - read and write; reserved bits read as 0
   * - WO
     - write only, with a side effect; a read returns 0
   * - W1C
     - a cause bit is set by its event and cleared by writing 1; an event in the cycle of the clearing
       write leaves the bit set
   * - SH
     - shadow register, read and write; a write while the carrier has a command pending gets PSLVERR
   * - CMD
     - command register; a read returns 0; refusals are listed under Commands
   * - CTX
     - shadow word in the context store, read and write with wait states; refused like SH

PSLVERR is also returned for every unmapped address, read or write. PSTRB selects the bytes written in
every writable register (a W1C write clears only bits in enabled bytes, and the command code is taken
from byte 0, so a command write without PSTRB[0] is command 0 and is refused). PPROT is ignored.

Timing
~~~~~~

PREADY, PRDATA and PSLVERR are driven from flops, so no path runs from an APB input to an APB output.
PREADY and PSLVERR are also gated with ``rst_n``, so they are low whenever reset is asserted. The
response is decided in the first access cycle in which it is known and driven in the next cycle, so every
transfer has at least one wait state. PREADY is high for exactly one cycle per transfer and only in an
access phase. Outside that cycle PRDATA and PSLVERR are 0.

Registers held in flops have exactly one wait state. Their read data is sampled in the setup cycle, and a
write takes effect in the cycle in which PREADY is high, so a transfer that follows it reads the new value.
An access to a context word holds PREADY low until the context store has answered. With the store idle a
read has 8 wait states and a write 9. The store bounds its own answer (see the context store
specification), so a read has at most 72 wait states and a write at most 137. While reset is asserted
PREADY stays low. A transfer whose setup cycle is the first cycle after reset completes normally. A
transfer whose setup cycle fell inside reset gets two wait states and has PREADY high in the third cycle in
which ``s_axis_tready`` is high, and a transfer cut by a reset is dropped. After reset the context words
answer only once the context store has written every word, 1,024 cycles after reset for 16 carriers.

Global registers
~~~~~~~~~~~~~~~~

The BUILD reset value is the one of the default build. The ingest, buffer, scheduler, DMA and context
counters are kept by their units. They saturate at all ones, and a write of 1 to CLEAR clears them all
together with the saturation counters of this block. Each saturation counter adds, every cycle, the number
of values its source units report as saturated (the tuner counter sums all tuners, the stage counters sum
both engines). A write to TIMESTAMP_CAPTURE latches the block timestamp of the cycle in which the write
completes into TIMESTAMP_HI and TIMESTAMP_LO.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - offset
     - name
     - access
     - reset
     - fields and meaning
   * - 0x000
     - ID
     - RO
     - 0x4e5a4344
     - identification, ASCII "NZCD" (VALUE [31:0])
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - major version in bits 31:16, minor version in bits 15:0 (MINOR [15:0], MAJOR [31:16])
   * - 0x008
     - BUILD
     - RO
     - 0x00002310
     - build parameters (CARRIERS [4:0], HAS_EQ [8], HAS_OQPSK [9], ENGINES [13:12])
   * - 0x010
     - IRQ_RAW
     - W1C
     - 0x00000000
     - global interrupt causes, set by the event, cleared by writing 1 (GAP [0], OVERRUN [1])
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - enables of the global causes (GAP [0], OVERRUN [1])
   * - 0x018
     - IRQ_STATUS
     - RO
     - 0x00000000
     - carrier c has an enabled raw cause (bit c), enabled global causes (CARRIER [15:0], GAP [16], OVERRUN [17])
   * - 0x020
     - INGEST_CFG
     - RW
     - 0x7fff1081
     - DC loop enable and shift, power window 2^n samples, overrange level (DC_ENABLE [0], DC_SHIFT [7:4], POWER_WINDOW [12:8], OVR_LEVEL [31:16])
   * - 0x024
     - INGEST_DC
     - RO
     - 0x00000000
     - DC estimate (IM [15:0], RE [31:16])
   * - 0x028
     - INGEST_POWER
     - RO
     - 0x00000000
     - wideband power over the window
   * - 0x02c
     - INGEST_OVR_COUNT
     - RO
     - 0x00000000
     - samples at or beyond the overrange level
   * - 0x030
     - INGEST_GAP_COUNT
     - RO
     - 0x00000000
     - stream gaps
   * - 0x040
     - SCHED_CFG
     - RW
     - 0x00000000
     - occupancy window selection (WINDOW [3:0])
   * - 0x044
     - SCHED_WAIT_BOUND
     - RW
     - 0x00001440
     - grant wait bound in cycles
   * - 0x048
     - SCHED_BUSY0
     - RO
     - 0x00000000
     - busy cycles of engine 0 in the last window
   * - 0x04c
     - SCHED_BUSY1
     - RO
     - 0x00000000
     - busy cycles of engine 1 in the last window
   * - 0x050
     - SCHED_WINDOW_COUNT
     - RO
     - 0x00000000
     - length in cycles of the last complete window, 0 before the first one ends
   * - 0x054
     - SCHED_LONGEST_WAIT
     - RO
     - 0x00000000
     - longest grant wait in cycles
   * - 0x058
     - SCHED_LATE_GRANTS
     - RO
     - 0x00000000
     - ready jobs that waited past the bound
   * - 0x05c
     - SCHED_LONG_JOBS
     - RO
     - 0x00000000
     - jobs that ran past 576 cycles
   * - 0x060
     - TIMESTAMP_CAPTURE
     - WO
     - 0x00000000
     - a write latches the timestamp
   * - 0x064
     - TIMESTAMP_LO
     - RO
     - 0x00000000
     - latched timestamp bits 31:0
   * - 0x068
     - TIMESTAMP_HI
     - RO
     - 0x00000000
     - latched timestamp bits 63:32
   * - 0x070
     - AXI_CFG
     - RW
     - 0x00000003
     - AWCACHE and AWPROT of every burst (AWCACHE [3:0], AWPROT [6:4])
   * - 0x074
     - CLEAR
     - WO
     - 0x00000000
     - writing 1 clears every statistics counter (STATS [0])
   * - 0x080
     - SAT_INGEST
     - RO
     - 0x00000000
     - saturated values, ingest
   * - 0x084
     - SAT_TUNER
     - RO
     - 0x00000000
     - saturated values, all tuners
   * - 0x088
     - SAT_MF
     - RO
     - 0x00000000
     - saturated values, matched filter stages
   * - 0x08c
     - SAT_TIMING
     - RO
     - 0x00000000
     - saturated values, timing stages
   * - 0x090
     - SAT_EQ
     - RO
     - 0x00000000
     - saturated values, equalizer stages
   * - 0x094
     - SAT_CARRIER
     - RO
     - 0x00000000
     - saturated values, carrier stages
   * - 0x098
     - SAT_FRAME
     - RO
     - 0x00000000
     - saturated values, frame stages

Carrier registers
~~~~~~~~~~~~~~~~~

The shadow set (SH) is the tuner, buffer and ring configuration that the next command will make active.
The active set drives the tuner, buffer and DMA of the carrier and is not readable. DMA_RD_IDX is used by
the DMA directly. STATUS, the counters and IRQ_STATUS follow their sources. LOCK bits and SNR are those of
the last engine status report of the carrier.

TUNER_LOS_COEF0 to TUNER_LOS_COEF5 hold the twelve coefficients of the tuner's loss-of-signal filter as
signed Q2.14 numbers, coefficient 2n in bits [15:0] and coefficient 2n + 1 in bits [31:16] of
TUNER_LOS_COEFn. Coefficient 11 is the centre tap. The reset values pass the tuner output unchanged. The
tuner specification gives the rule for choosing them from the carrier's samples per symbol and roll-off.

.. list-table:: Carrier registers
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - offset
     - name
     - access
     - reset
     - fields and meaning
   * - 0x000
     - TUNER_FREQ
     - SH
     - 0x00000000
     - NCO frequency word
   * - 0x004
     - TUNER_CTRL
     - SH
     - 0x00000701
     - halfband count k (1 to 8), output gain shift, LOS window 2^n samples (HB_COUNT [3:0], GAIN_SHIFT [7:4], LOS_WINDOW [11:8])
   * - 0x008
     - TUNER_LOS
     - SH
     - 0x00000000
     - LOS assert and release power levels (ASSERT [15:0], RELEASE [31:16])
   * - 0x00c
     - BUF_STEP
     - SH
     - 0x40000000
     - nominal step s, UQ2.30, 1.0 to 2.0
   * - 0x010
     - DMA_BASE_LO
     - SH
     - 0x00000000
     - ring base address bits 31:8 (ADDR [31:8])
   * - 0x014
     - DMA_BASE_HI
     - SH
     - 0x00000000
     - ring base address bits 39:32 (ADDR [7:0])
   * - 0x018
     - DMA_RING
     - SH
     - 0x00000000
     - slot count S (at least 2) and stride in 256-byte units (at least 1) (SLOTS [15:0], STRIDE [27:16])
   * - 0x01c
     - DMA_RD_IDX
     - RW
     - 0x00000000
     - software read index, used directly (INDEX [15:0])
   * - 0x020
     - CMD
     - CMD
     - 0x00000000
     - command, from byte 0 (CODE [2:0])
   * - 0x024
     - STATUS
     - RO
     - 0x00000000
     - carrier status (RUNNING [0], PENDING [1], LOS [2], TIMING_LOCK [3], CARRIER_LOCK [4], FRAME_LOCK [5], DMA_HALTED [6], CTX_ERROR [7], WR_IDX [31:16])
   * - 0x028
     - SNR
     - RO
     - 0x00000000
     - last SNR estimate, dB in Q8.8
   * - 0x02c
     - TUNER_POWER
     - RO
     - 0x00000000
     - tuner output power
   * - 0x040
     - BUF_DROPPED
     - RO
     - 0x00000000
     - jobs dropped by buffer overflow
   * - 0x044
     - BUF_HIGH_WATER
     - RO
     - 0x00000000
     - buffer high-water mark in samples
   * - 0x048
     - DMA_DROPPED
     - RO
     - 0x00000000
     - frames dropped by a full ring or halt
   * - 0x04c
     - CTX_SBE
     - RO
     - 0x00000000
     - corrected context errors
   * - 0x050
     - CTX_DBE
     - RO
     - 0x00000000
     - uncorrectable context errors
   * - 0x054
     - JOBS
     - RO
     - 0x00000000
     - jobs granted
   * - 0x060
     - IRQ_RAW
     - W1C
     - 0x00000000
     - carrier interrupt causes, set by the event, cleared by writing 1 (FRAME [0], LOS [1], SLIP [2], TIMING_UNLOCK [3], FRAME_LOSS [4], EQ_RESET [5], CTX_ERROR [6], DMA_ERROR [7], OVERFLOW [8])
   * - 0x064
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - enables of the carrier causes (FRAME [0], LOS [1], SLIP [2], TIMING_UNLOCK [3], FRAME_LOSS [4], EQ_RESET [5], CTX_ERROR [6], DMA_ERROR [7], OVERFLOW [8])
   * - 0x068
     - IRQ_STATUS
     - RO
     - 0x00000000
     - enabled raw causes (FRAME [0], LOS [1], SLIP [2], TIMING_UNLOCK [3], FRAME_LOSS [4], EQ_RESET [5], CTX_ERROR [6], DMA_ERROR [7], OVERFLOW [8])
   * - 0x080
     - TUNER_LOS_COEF0
     - SH
     - 0x00000000
     - LOS filter coefficients 0 and 1 (EVEN [15:0], ODD [31:16])
   * - 0x084
     - TUNER_LOS_COEF1
     - SH
     - 0x00000000
     - LOS filter coefficients 2 and 3 (EVEN [15:0], ODD [31:16])
   * - 0x088
     - TUNER_LOS_COEF2
     - SH
     - 0x00000000
     - LOS filter coefficients 4 and 5 (EVEN [15:0], ODD [31:16])
   * - 0x08c
     - TUNER_LOS_COEF3
     - SH
     - 0x00000000
     - LOS filter coefficients 6 and 7 (EVEN [15:0], ODD [31:16])
   * - 0x090
     - TUNER_LOS_COEF4
     - SH
     - 0x00000000
     - LOS filter coefficients 8 and 9 (EVEN [15:0], ODD [31:16])
   * - 0x094
     - TUNER_LOS_COEF5
     - SH
     - 0x40000000
     - LOS filter coefficients 10 and 11 (EVEN [15:0], ODD [31:16])

Commands
~~~~~~~~

A command is written to CMD. It is refused with PSLVERR, and has no effect, when a command of the
carrier is pending, when its code is not one below, or when a setting it would apply is unsupported.
The modulation code checked is the one last written to MODULATION, bits [2:0] of word 0 of the MF
bank (NZC_MOD_WORD in the header).

.. list-table::
   :header-rows: 1
   :widths: 16 8 40 36

   * - command
     - code
     - action at once
     - refused when
   * - START
     - 1
     - the tuner, buffer and ring shadow sets become active, the tuner and buffer are enabled, tuner and
       buffer epochs and a DMA start pulse, CTX_ERROR cleared, the context flip is requested
     - k not 1 to 8, step below 1.0 or above 2.0, fewer than 2 slots, stride 0, modulation above 8PSK or
       OQPSK in a build without it
   * - STOP
     - 2
     - the tuner and buffer are disabled
     - never (except while pending)
   * - RETUNE
     - 3
     - the tuner and buffer shadow sets become active (enable unchanged), tuner and buffer epochs, the
       context flip is requested
     - k, step or modulation as for START
   * - UPDATE
     - 4
     - the context flip is requested
     - modulation as for START
   * - DMA_RESTART
     - 5
     - DMA restart pulse
     - never (except while pending)

START, RETUNE and UPDATE set the pending bit (STATUS.PENDING) and raise the flip request of the carrier
towards the context store. The new active set reaches the tuner and buffer in the cycle after the write,
together with the epoch pulse. The copy select of the symbol-domain configuration flips at the next grant
of the carrier, or at once when the carrier has no job queued or running, and the context store then copies
the new active set back into the shadow copy. The command completes when the store reports the copy-back
done: the pending bit and the flip request clear in the next cycle. STOP and DMA_RESTART complete at once
and never set the pending bit. START on a running carrier restarts it with the shadow set. A frame of the
old segment that starts after the command is written to slot 0 of the new ring and closed TRUNCATED and
DISC with its old sequence number, before frame 0 of the new segment. RETUNE on a stopped carrier makes the
tuner and buffer sets active without enabling them and flips the symbol-domain set.

A double-bit error in an active configuration word of the carrier stops it: the tuner and buffer are
disabled, STATUS.CTX_ERROR and the CTX_ERROR interrupt cause are set, and a pending command is cancelled
(the pending bit and the flip request clear in the next cycle). The shadow copy of the symbol-domain
configuration may then hold a mix of the old and new sets and must be written again before the next
START, which clears STATUS.CTX_ERROR.

Interrupts
~~~~~~~~~~

``irq`` is registered and is high when any enabled cause is set: a global cause with its bit in
IRQ_ENABLE, or a carrier cause with its bit in the carrier's IRQ_ENABLE. The carrier causes are set by a
frame written to the ring (FRAME), a change of the tuner loss-of-signal level in either direction (LOS),
the engine events slip, timing unlock, frame loss and equalizer reset, a context error (a configuration
double-bit error or a context-lost job reported by the engine), an AXI error that halted the carrier's DMA
(DMA_ERROR) and a buffer overflow (OVERFLOW). The global causes are a stream gap (GAP) and a scheduler
overrun (OVERRUN). IRQ_STATUS of the global block has bit c set when carrier c has an enabled cause.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - requests
     - outcome
   * - shadow write, then a command
     - the command takes the shadow set as written by every transfer that completed before it
   * - shadow write or second command while a command is pending
     - PSLVERR, nothing changes; reads are answered
   * - a command during the carrier's own job
     - tuner and buffer act at once (new epoch); the running job keeps its configuration and the flip
       waits for the next grant, so the command stays pending until the job has released the carrier
   * - a command and a configuration error in the same cycle
     - the command is taken and cancelled at once: the carrier ends stopped with CTX_ERROR set and nothing
       pending
   * - DMA_RD_IDX write and a frame start
     - DMA_RD_IDX reaches the DMA in the cycle after the write completes; a frame start in that cycle or
       earlier uses the old value. It can be written while a command is pending
   * - an event and a W1C write of its bit in the same cycle
     - the bit stays set
   * - a context word read during the copy-back after a flip
     - returns each word either before or after its copy-back write
