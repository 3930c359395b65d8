Primitives
==========

Every unit builds its memories, FIFOs, error-correcting codes and reset synchronization from the shared
wrappers in ``rtl/common``. The wrappers hide the ASAP7 macros, so a unit sees the same ports and timing
whether an array becomes flops or SRAM.

Reset synchronizer
------------------

``nzc_rst_sync`` asserts ``rst_sync_n`` asynchronously with ``rst_n`` and deasserts it on the STAGES-th
rising edge of ``clk`` after ``rst_n`` rises (STAGES is 2 by default and must be at least 2).

One-port RAM
------------

``nzc_ram_1p`` has one port shared by reads and writes.

.. list-table::
   :header-rows: 1
   :widths: 20 8 72

   * - port
     - dir
     - meaning
   * - ``ram_req``
     - in
     - access this cycle
   * - ``ram_we``
     - in
     - the access is a write of ``ram_wdata`` to ``ram_addr``
   * - ``ram_addr``
     - in
     - word address, $clog2(DEPTH) bits, below DEPTH
   * - ``ram_wdata``
     - in
     - WIDTH bits, no write mask
   * - ``ram_rdata``
     - out
     - data of the last read

A read request in cycle t (``ram_req`` high, ``ram_we`` low) returns the word in ``ram_rdata`` in cycle
t+1. The output then holds that word through idle cycles and writes, including a write to the same
address, until the cycle after the next read request. A read returns the word written by the last write
to that address in an earlier cycle. The contents after reset are undefined, and so is ``ram_rdata``
before the first read.

Two-port RAM
------------

``nzc_ram_2p`` has a write port (``wr_req``, ``wr_addr``, ``wr_data``) and a read port (``rd_req``,
``rd_addr``, ``rd_data``) that can both be used in one cycle. Read timing and holding are those of
``nzc_ram_1p``, with a write on the write port never disturbing ``rd_data``. A read and a write of the
same address in the same cycle are not allowed (the macro returns undefined data), and a bound assertion
checks it.

Mapping
-------

An array of DEPTH x WIDTH bits at most 4,096 becomes a flop array inside the wrapper. A larger array is
tiled over one macro type, ceil(DEPTH / d) rows by ceil(WIDTH / w) columns of d x w macros. Address bits
above the macro's own select the row, the unused high columns are written with zeros and never read, and a
register of the row of the last read selects the output. ``nzc_ram_1p`` uses the macro type with the
fewest tiles, and among those the least total area. ``nzc_ram_2p`` uses the type with the least total area,
and among those the fewest tiles. For a shallow array the fewest tiles can cost much more area: a 16 x 320
array takes seven 32 x 46 macros (715 um2) rather than five 64 x 64 (1,170 um2). More than 64 tiles, a
DEPTH below 2 or a WIDTH of 0 stops elaboration with ``$error``.

.. list-table:: Macros
   :header-rows: 1

   * - wrapper
     - macro
     - words x bits
     - area, um2
   * - ``nzc_ram_1p``
     - ``fakeram7_256x256``
     - 256 x 256
     - 2,793.0
   * - ``nzc_ram_1p``
     - ``fakeram7_64x256``
     - 64 x 256
     - 1,556.1
   * - ``nzc_ram_1p``
     - ``fakeram7_2048x39``
     - 2,048 x 39
     - 3,387.0
   * - ``nzc_ram_1p``
     - ``fakeram7_256x32``
     - 256 x 32
     - 351.1
   * - ``nzc_ram_1p``
     - ``fakeram7_256x34``
     - 256 x 34
     - 375.1
   * - ``nzc_ram_1p``
     - ``fakeram7_128x64``
     - 128 x 64
     - 361.2
   * - ``nzc_ram_1p``
     - ``fakeram_256x128``
     - 256 x 128
     - 1,404.5
   * - ``nzc_ram_1p``
     - ``fakeram_256x64``
     - 256 x 64
     - 702.2
   * - ``nzc_ram_1p``
     - ``fakeram_512x8``
     - 512 x 8
     - 175.6
   * - ``nzc_ram_2p``
     - ``fakeregfile_128x64``
     - 128 x 64
     - 280.9
   * - ``nzc_ram_2p``
     - ``fakeregfile_64x64``
     - 64 x 64
     - 234.1
   * - ``nzc_ram_2p``
     - ``fakeregfile_32x46``
     - 32 x 46
     - 102.1

.. list-table:: Examples of the mapping
   :header-rows: 1

   * - wrapper
     - DEPTH x WIDTH
     - tiles
   * - ``nzc_ram_1p``
     - 512 x 256 (sample buffer)
     - 2 x 1 ``fakeram7_256x256``
   * - ``nzc_ram_1p``
     - 1,024 x 72 (context bank)
     - 1 x 2 ``fakeram7_2048x39``
   * - ``nzc_ram_1p``
     - 300 x 100
     - 2 x 1 ``fakeram_256x128``
   * - ``nzc_ram_1p``
     - 64 x 48
     - flops
   * - ``nzc_ram_2p``
     - 256 x 72
     - 2 x 2 ``fakeregfile_128x64``
   * - ``nzc_ram_2p``
     - 100 x 64
     - 1 x 1 ``fakeregfile_128x64``

The macros are one-port without a write mask (``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``,
``rd_out``) or one read and one write port (``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``,
``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``, with the mask tied high). The simulation models in
``rtl/macros`` (listed in ``rtl/nzc_macros.f``, not used for synthesis) keep their words in an unpacked
array ``mem`` that a testbench can deposit into, start without initial values, update ``rd_out`` only on a
read, and return undefined data for a same-address read and write on the register file.

FIFO
----

``nzc_fifo`` is a first-word-fall-through FIFO of DEPTH words of WIDTH bits. A word moves on ``push_valid``
and ``push_ready`` high in the same cycle, and leaves on ``pop_valid`` and ``pop_ready``. ``pop_data`` is
the oldest word whenever ``pop_valid`` is high. ``fifo_count`` is the number of words accepted and not yet
popped.

Both ``push_ready`` and ``pop_valid`` are registered state and never depend on ``push_valid`` or
``pop_ready`` in the same cycle. ``push_ready`` is high exactly when the FIFO is out of reset, was out of
reset in the previous cycle, and ``fifo_count`` is below DEPTH, so a FIFO that is full accepts a word in the
cycle after a pop. A push and a pop can happen in the same cycle whenever both are allowed, so a FIFO of
DEPTH 2 or more moves one word a cycle when neither side stalls. In reset both are low and
``fifo_count`` is zero.

With DEPTH x WIDTH at most 4,096 bits the words sit in flops and a pushed word can be popped in the next
cycle. A larger FIFO keeps its words in ``nzc_ram_2p`` and presents them from a three-word prefetch buffer
in flops. A word pushed while the RAM and the read in flight are empty goes straight to the prefetch buffer
and can be popped in the next cycle. Otherwise it passes through the RAM, and ``pop_valid`` is high no later
than two cycles after any cycle in which ``fifo_count`` is non-zero. The bound checker
``nzc_fifo_sva`` checks the bounds, the count, the order of the words against a scoreboard and this delay.

SECDED
------

``nzc_secded_enc`` and ``nzc_secded_dec`` implement a (72,64) Hsiao code and are purely combinational. The
code word holds the data in bits [63:0] and the check bits in bits [71:64]. Each data bit j has an 8-bit
column h_j:

* for j = 0 to 55, h_j is the j-th 8-bit value of Hamming weight 3 in ascending numeric order (h_0 = 0x07,
  h_1 = 0x0b, h_55 = 0xe0);
* for j = 56 to 63, h_j is 0x1f rotated left by j - 56 bits (0x1f, 0x3e, 0x7c, 0xf8, 0xf1, 0xe3, 0xc7,
  0x8f).

Check bit r is the XOR of the data bits j whose h_j has bit r set, so every check bit covers 26 data bits.
The column of check bit r is the unit vector 2^r.

The decoder recomputes the check bits from the received data and XORs them with the received check bits
to form ``dec_syndrome``. A zero syndrome is a clean word. A syndrome equal to h_j flips data bit j and sets
``dec_sbe``. A syndrome of weight 1 is an error in a check bit, which sets ``dec_sbe`` and leaves the data
unchanged. Any other non-zero syndrome sets ``dec_dbe`` with the data passed uncorrected. Every double-bit
error gives a non-zero syndrome of even weight, so it sets ``dec_dbe`` and never ``dec_sbe``.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - test
     - checks
   * - ``secded``
     - For the all-zero word, the all-one word and 64 random words per seed: the encoder against a C
       reference written from the column definition above, then every one of the 72 single-bit and 2,556
       double-bit error patterns applied to the reference code word (data, ``dec_sbe``, ``dec_dbe`` and
       the syndrome against the reference). Seeds 1 and 7.
   * - ``ram``
     - Fill, reverse read-back and 20,000 cycles of random reads, writes and idle cycles against an
       associative-array model, checking ``ram_rdata`` in every cycle after a read until the next one, at
       64 x 48 (flops), 512 x 256, 1,024 x 72 and 300 x 100, and for ``nzc_ram_2p`` at 32 x 64 and
       256 x 72. Bits deposited into a macro model's ``mem`` appear on the next read.
   * - ``fifo``
     - Random push and pop against a queue model at 32 x 4 and 8 x 5 (flops) and 72 x 256 and 64 x 100
       (RAM), through random, filling, streaming and draining phases and a reset in mid-traffic. Checks
       data order, ``fifo_count``, ``push_ready``, that full and empty were both reached, and one pop a
       cycle while streaming.
