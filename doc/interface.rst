Interface
=========

This section specifies everything that can be seen at the ports of ``nzc_top``: the signals, the reset, the
memory image the DMA writes, the registers and commands, and the outcome wherever two requests meet on one
address or resource.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - port
     - dir
     - width
     - function
   * - clk
     - in
     - 1
     - the only clock, 450 MHz
   * - rst_n
     - in
     - 1
     - asynchronous active-low reset, deassertion synchronized inside the block
   * - s_axis_tdata
     - in
     - 64
     - I0 [15:0], Q0 [31:16], I1 [47:32], Q1 [63:48], two's complement, sample 0 first in time
   * - s_axis_tvalid
     - in
     - 1
     - a beat is present; a cycle without it is a stream gap
   * - s_axis_tready
     - out
     - 1
     - high whenever the block is out of reset, low in reset
   * - m_axi_aw*
     - out
     - 
     - write address: AWID 4 bits (carrier index), AWADDR 40 bits, AWLEN 8 (at most 15), AWSIZE 3 (always
       4, 16 bytes), AWBURST 2 (always INCR), AWLOCK 0, AWCACHE and AWPROT from the AXI attribute
       register, AWQOS 0
   * - m_axi_awready
     - in
     - 1
     - 
   * - m_axi_w*
     - out
     - 
     - WDATA 128, WSTRB 16, WLAST, WVALID
   * - m_axi_wready
     - in
     - 1
     - 
   * - m_axi_b*
     - in
     - 
     - BID 4, BRESP 2, BVALID; BREADY is an output
   * - m_axi_ar*, m_axi_r*
     - 
     - 
     - read channels, present for protocol completeness; ARVALID is always 0, and RREADY is low in reset
       and high from the second cycle in which s_axis_tready is high
   * - psel, penable, pwrite
     - in
     - 1
     - APB4 control
   * - paddr
     - in
     - 16
     - byte address; bits [1:0] are ignored
   * - pwdata, pstrb, pprot
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes, protection (ignored)
   * - pready, prdata, pslverr
     - out
     - 1, 32, 1
     - APB4 response, driven from flops; every transfer has at least one wait state and accesses to the
       context store insert more
   * - irq
     - out
     - 1
     - level interrupt, the OR of the enabled causes

Reset
-----

``rst_n`` resets the whole block. While it is low, ``s_axis_tready`` is low, ``m_axi_awvalid`` and
``m_axi_wvalid`` are low, and ``pready`` is low, so no port accepts a transfer while the logic behind it is in
reset. The synchronized reset is released two cycles after ``rst_n`` rises. Cycle 0 after reset is the first
cycle in which ``s_axis_tready`` is high, and every cycle count seen at the ports starts there. From that
cycle on, every beat is taken. From the first cycle in which ``pready`` can be high, an APB
access completes normally; registers of the context store answer only after its initialization sweep, by
holding ``pready`` low. Every register then holds its reset value and every carrier is stopped.

Shipped builds
--------------

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - file list
     - parameters
     - status
   * - rtl/nzc_no_eq.f
     - NZC_HAS_EQ=0
     - linted, elaborated and tested
   * - rtl/nzc_lean.f
     - NZC_HAS_EQ=0, NZC_HAS_OQPSK=0
     - linted, elaborated and tested
   * - rtl/nzc.f
     - defaults
     - linted and elaborated, the engine tested with the equalizer
   * - rtl/nzc_no_oqpsk.f
     - NZC_HAS_OQPSK=0
     - linted and elaborated

Memory image
------------

Each carrier writes into a ring of S slots. Slot i starts at base + i x stride x 256. A slot holds a 32-byte
frame record at offset 0 and the frame's LLRs, one signed byte each (the 6-bit LLR sign-extended), from
offset 32, in symbol order and, within a symbol, in bit order (bit 0 first). The record is written after the
slot's LLRs. The write index visible to software advances in slot order, and only after every write of the
slot has an OKAY response. Software owns the read index and advances it when it has consumed a slot. The
ring is full when the allocation index plus one equals the read index modulo S.

A frame that finds the ring full, or the carrier's DMA halted, is dropped whole and counted in the next
record that is written for the carrier. A frame's record reaches the DMA when the frame is closed, normally
at the phase check of the next unique word, so a frame dropped right after frame F is counted in F's record
when that record had not yet arrived. The drop count therefore gives how many frames were lost and not
where. The frame sequence numbers give the position, because they count dropped frames too.

.. list-table:: Frame record (little-endian)
   :header-rows: 1
   :widths: 10 8 82

   * - offset
     - bytes
     - field
   * - 0x00
     - 4
     - frame sequence number, counted per carrier from 0 after START
   * - 0x04
     - 1
     - carrier index
   * - 0x05
     - 1
     - modulation (0 BPSK, 1 QPSK, 2 OQPSK, 3 8PSK)
   * - 0x06
     - 2
     - flags (table below)
   * - 0x08
     - 4
     - the engine's LLR count of the frame; the slot holds the first stride x 256 - 32 of them
   * - 0x0C
     - 4
     - frames dropped between the previous written record of this carrier and this record's arrival
       at the DMA (ring full or DMA halted)
   * - 0x10
     - 8
     - timestamp of the first unique-word symbol, in input sample periods
   * - 0x18
     - 2
     - SNR estimate, signed, dB in Q8.8
   * - 0x1A
     - 2
     - noise variance estimate (format in :doc:`spec/engine_frame`)
   * - 0x1C
     - 4
     - zero

.. list-table:: Record flags
   :header-rows: 1
   :widths: 8 22 70

   * - bit
     - name
     - meaning
   * - 0
     - DISC
     - the frame was closed by a discontinuity (stream gap, overflow, START or RETUNE) before its last
       payload symbol or before the phase check at its closing unique word, or was opened in the first
       job after one
   * - 1
     - OVR
     - an overranged input sample reached the frame's symbols
   * - 2
     - SLIP
     - a phase rotation was found at the unique word or pilot that checked this frame and was corrected,
       or the carrier loop of an OQPSK carrier turned by a quarter turn on its own during the frame
   * - 3
     - UNCHECKED
     - the frame was closed without the next unique word's phase check (STOP, RETUNE, flywheel miss)
   * - 4
     - TRUNCATED
     - the frame was closed before its last payload symbol
   * - 5
     - CTX_ERROR
     - a double-bit context error hit the carrier during the frame and its remaining LLRs were
       suppressed. Record fields held in a damaged word of the frame stage read as zero, and the LLR
       count reads 0 when the frame's position was in that word
   * - 6
     - LOS
     - loss of signal was reported during the frame
   * - 7
     - TIMING_UNLOCK
     - the timing loop was out of lock during the frame
   * - 8
     - EQ_RESET
     - the equalizer detected a divergence over a window that overlaps the frame, or ran CMA on one of
       its symbols
   * - 9
     - FLYWHEEL
     - the frame's unique word was not found and its position was taken from the flywheel
   * - 10
     - OVERFLOW
     - the frame was closed before its last payload symbol or before the phase check at its closing unique
       word by the first job after jobs of the carrier were dropped by a buffer overflow, or was opened in
       that job
   * - 11
     - SATURATION
     - a rotation of the frame's symbols by the frame stage saturated
   * - 12
     - CARRIER_DROP
     - the carrier's short-window lock metric dropped over a window that overlaps the frame
   * - 13
     - ACQUIRE
     - the frame was not wholly covered by carrier and frame lock: it was opened by a detection in SEARCH,
       or a job during it had an SNR below LOCK_SNR (timing lock is reported by TIMING_UNLOCK)

Registers and commands
----------------------

.. include:: spec/registers.rst
   :start-after: .. map-start

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - requests
     - outcome
   * - shadow write and a command on the same carrier
     - a shadow write that completes before the command's write is taken by the command; while the
       command is pending, shadow writes and a second command get PSLVERR and change nothing
   * - a command during the carrier's own job
     - the running job and every stage of it keep the old settings; the copy select flips at the carrier's
       next grant, so the next job uses the new set whole
   * - a command on a carrier with no job queued or running
     - takes effect at once and completes once the new active set is copied into the shadow
   * - software's read index and a frame start
     - the full test at a frame's first LLR uses the read index register as it stands in that cycle; a write
       in the same cycle counts from the next frame
   * - two engines and the register port on a context bank
     - engine 0, then engine 1, then the register port; the register port is served within the bound given
       in :doc:`spec/context`, so its APB access always completes
   * - the writer and an engine on a buffer
     - the engine read goes first unless the writer's holding buffer is full, which the rates exclude
   * - STOP while a frame is open or a record is held
     - the engine closes the frame (TRUNCATED) and sends the held record (UNCHECKED) before the carrier
       stops, so the ring never waits for a record that cannot come
   * - a double-bit error in the frame stage's own state and an open or held frame
     - the engine closes every frame of the carrier that holds a ring slot (CTX_ERROR, and TRUNCATED when
       its position was lost), so the ring never waits for a record that cannot come. A record sent for a
       frame that did not exist is discarded by the DMA
   * - a bus error and later writes of the same carrier
     - W beats of addresses already issued are still sent; the carrier's further output is discarded
       until DMA_RESTART, which takes effect at its next frame start once its responses have drained
   * - reset and a transfer
     - no transfer is accepted while reset is asserted; an access in the first cycle after the reset ends
       behaves as any later access
