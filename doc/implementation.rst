Implementation
==============

The block is implemented with the stock OpenROAD flow on ASAP7 at one 450 MHz clock (2,222 ps). One flow
configuration (syn/config.mk) and one constraint file (syn/constraint.sdc) serve the whole block and every
unit. The make variable ``NZC_UNIT`` selects the design (``top`` by default, or a unit name such as
``tuner``), its file list and its top-level parameters, and ``NZC_CARRIERS`` sets the carrier count (16 by
default). The parameters in syn/config.mk are those of the default build (``NZC_HAS_EQ=1``). A unit's
parameter list ``NZC_PARAMS_<unit>`` can be set on the command line, for example to leave out the
equalizer. Runs are written to build/syn/.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - command
     - function
   * - ``make synth``
     - synthesizes the full-size block (16 carriers) one unit at a time (``NZC_SYNTH_UNITS``) and the
       engine stage by stage (``make -C syn engine``), times each unit and stage at the slow corner, then
       links and times the block as one netlist (``make -C syn block``)
   * - ``make -C syn engine``
     - synthesizes each engine stage of ``NZC_ENGINE_STAGES`` and the engine's own logic with the stages as
       black boxes, links them into one engine netlist and times it at the slow corner
   * - ``make -C syn block``
     - synthesizes the top level's own logic with the units as black boxes, links it with the unit
       netlists of the last ``make -C syn units`` and times the linked netlist at both corners
   * - ``make -C syn synth``
     - synthesizes the flat top level at full size (``NZC_UNIT=top``)
   * - ``make -C syn synth NZC_UNIT=<unit>``
     - synthesizes and times one unit at the slow corner, or one stage of it with ``NZC_MODULE=<module>``
   * - ``make pnr``
     - takes each entry of ``NZC_PNR_RUNS`` through placement, clock tree, routing and the final report,
       times the routed design at both corners and writes the table of Layout results
   * - ``make -C syn route NZC_UNIT=<unit>``
     - the same for one unit, or for one stage of it with ``NZC_MODULE=<module>``
   * - ``make gate``
     - runs every unit's netlist, and each engine stage's, from X in Icarus, then a top-level run with
       functional copies of the units in ``NZC_GATE_COPIES`` in place of their RTL (Gate level)

Constraints
-----------

Every input and output carries a maximum delay of half the period, so a combinational path from an input
to an output of one unit has no budget. A unit's ``rst_n`` comes from the reset synchronizer flop at the
top, so its maximum input delay is a quarter period. At the top level ``rst_n`` reaches only that
synchronizer and is a false path. Clock uncertainty is 50 ps for both setup and hold. A unit's synthesis is
timed at the slow corner (``WC``, SS libraries). The linked block and every routed design are timed at both
``WC`` and ``BC`` (FF libraries).

A unit's inputs have a minimum delay of 50 ps and its outputs a minimum delay of 0 ps, which is the hold
uncertainty less 50 ps. The unit that captures a signal takes it as arriving 50 ps after the clock and
charges the hold uncertainty to its own register, so the unit that drives the signal must hold its output
for those 50 ps. The hold budgets of the two units then add up to the requirement of the path between
their registers, and a layout that meets hold in each of the two units meets it on the path. The ports of
the top level keep a minimum delay of 50 ps on inputs and outputs.

The register that launches an input of a unit, or captures an output, sits in a neighbouring unit on
the same clock tree and sees the clock about as late as the unit's own registers. The port delays of a unit
are therefore taken against the clock at one of its own registers (``-reference_pin``, the first register
of the netlist). Before clock tree synthesis this is the ideal edge, and after it the propagated clock at
that register, at each corner. The ports of the top level model drivers and receivers outside the block and
keep the ideal edge. Tree depths differ from unit to unit. In the clock tree synthesis of ``make pnr`` the
register tree of nzc_ctx is seven to eight buffers deep among its RAM macros, against three to four in
nzc_sched, so no single insertion delay fits both.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - ports
     - reference
     - minimum delay
     - maximum delay
   * - a unit or stage, inputs
     - a register of the unit
     - 50 ps
     - 1,111 ps
   * - a unit or stage, outputs
     - a register of the unit
     - 0 ps
     - 1,111 ps
   * - a unit or stage, ``rst_n``
     - a register of the unit
     - 50 ps
     - 555.5 ps
   * - the top level
     - ideal clock
     - 50 ps
     - 1,111 ps (``rst_n`` is a false path)
   * - a module of an engine stage laid out alone, inputs and outputs
     - a register of the module
     - from the stage at ``BC``
     - from the stage at ``WC``

A module of nzc_mf, nzc_eq, nzc_carrier or nzc_frame that is laid out alone takes the delays of its ports
in its stage instead of half a period, because most of its ports are driven by a register of a
neighbouring module, or drive one, and that neighbour's share of the period is rarely half. Before the
module's flow, ``make -C syn route`` times the stage's synthesized netlist in OpenSTA with the constraints
of a stage, and syn/module_budget.tcl writes the delays to build/syn/budget/<module>_16c.sdc, which
syn/constraint.sdc sources (``NZC_BUDGET``). The stage is synthesized first if its netlist is missing.

For each port bit of an instance, the arrival is that of the net's driver and the requirement that of the
loads on the far side of the port. The maximum delay comes from the latest arrival and the earliest
requirement at ``WC``. Half the slack of the worst path through the bit is split evenly between the two
sides of the port, and the other half in proportion to their delays, which is where the bit lies when the
path is stretched to the period less the clock uncertainty. A module that the path only passes through
then keeps a share of the slack, which an even split leaves at zero, and the short side of a port keeps
at least a quarter of it, which a split by delay alone does not. A bit whose far side holds no cell of the
stage, only a port of the stage, keeps the stage's arrival or requirement as its maximum delay instead.
That side is the stage's own port delay of half a period, which is the neighbour's share already, and a
split would count it as delay, so a module that passes such an input on to another module would keep only
a small part of the slack. The minimum delay is placed
halfway between the earliest arrival and the latest hold requirement at ``BC``. Either way, the two
modules that share a net are given budgets that add up to no more than the period. Where the stage misses
setup or hold on the path, the stage's own arrival or requirement is kept, so no budget is looser than the
stage. Each port bit has its own delays, the worst over every instance of the module. An output's maximum
delay is the period less the clock uncertainty and its required time, and its minimum delay is the
uncertainty less its hold requirement. ``rst_n`` keeps the delays of a unit. A bit that no path of the
stage times, such as an input tied to a constant or an output that nothing reads, is taken to meet a
register at the port and has 50 ps as both its minimum and maximum delay. A module without a clock
(nzc_carrier_sincos) is timed against a virtual clock.

The stage netlist must contain every module laid out alone. nzc_frame_align, nzc_frame_feedback,
nzc_frame_tail, nzc_carrier_drop, nzc_carrier_known and nzc_carrier_job are below the flow's minimum
keep size, so their stages keep them by name (``SYNTH_KEEP_MODULES``). A flow that has already passed
synthesis keeps the budget it read, so a module's results must be removed before it is laid out against a
new stage netlist.

Synthesis times the netlist with an ideal clock before placement, when the resets are not yet buffered. The
report (synth_timing_wc.rpt in the run's report folder) therefore covers data pins only: flop data inputs,
macro inputs and outputs. It gives the worst path, the worst path between registers and every failing
endpoint.

Unit synthesis
--------------

Measured with ``make -C syn synth NZC_UNIT=<unit>`` at 16 carriers and the slow corner, with the
parameters of the default build in syn/config.mk (``NZC_HAS_EQ=1`` for nzc_ctx and nzc_regs). Cell counts
include macros. Area is in square micrometres and includes the macros listed. Slack is in picoseconds.
No unit has a failing endpoint.

.. list-table::
   :header-rows: 1
   :widths: 12 10 11 17 10 12 28

   * - unit
     - cells
     - area
     - macros
     - worst slack
     - worst slack between registers
     - worst path
   * - nzc_ingest
     - 15,142
     - 2,009
     - none
     - +226.5
     - +870.9
     - ``regs_ingest_clear`` to ``ovr_count_q`` (counter clear)
   * - nzc_tuner (one)
     - 81,701
     - 11,342
     - 7 fakeregfile_32x46
     - +453.2
     - +453.2
     - ``angle_mid_s1`` of a sine and cosine stage through the sum of the Taylor angle and its product
       to ``sin_step_s2``
   * - nzc_ctx
     - 28,691
     - 37,651
     - 10 fakeram7_2048x39
     - +436.3
     - +1,234.8
     - ``engine_ctx_req_valid`` through the slot select and the SECDED encoder to ``ram_code_s1``
   * - nzc_regs
     - 71,132
     - 10,162
     - none
     - +272.4
     - +978.0
     - ``tuner_regs_sat`` to ``sat_sum_s1`` (saturation sum)
   * - nzc_sched
     - 15,189
     - 2,176
     - none
     - +244.3
     - +1,149.4
     - ``engine_sched_start`` to ``long_q``
   * - nzc_buf
     - 181,461
     - 112,424
     - 32 fakeram7_256x256
     - +26.7
     - +659.0
     - ``ctx_buf_reset_seq`` through the context flag of a lane and the descriptor select to
       ``buf_engine_job``
   * - nzc_dma
     - 61,757
     - 19,099
     - 40 fakeregfile_128x64
     - +15.2
     - +379.8
     - ``regs_dma_ring`` through ``u_alloc`` to the staging RAM write data

The worst path between registers of nzc_regs runs from ``access_index_q`` through the register decode to
the clear ``regs_all_clear``, and that of nzc_buf from the registered done report ``done_s1`` to the
occupancy ``occ_q`` of a lane.

Units of the default build
--------------------------

The default build has the equalizer (``NZC_HAS_EQ=1``), which adds the tap storage to the context and the
equalizer registers to nzc_regs, so the table above is of that build. A unit can be synthesized without
the equalizer by setting its parameter list on the command line, for example

.. code-block:: none

   make -C syn synth NZC_UNIT=ctx "NZC_PARAMS_ctx=NZC_NUM_CARRIERS 16 NZC_HAS_EQ 0"

This build was not synthesized on the present RTL.

Full-size block
---------------

``make synth`` synthesizes the units of ``NZC_SYNTH_UNITS`` one at a time and then runs ``make -C syn
block``, which puts the block together again as one netlist of the default build at 16 carriers
(``NZC_HAS_EQ=1``, ``NZC_HAS_OQPSK=1``). The top level is synthesized with every unit left as a black box,
which leaves its own logic: the reset synchronizer and the wiring between the units. The unit netlists are
then linked under it. The RAM wrappers, the common modules and the parameterized copies that yosys names
are found in several units under one name, so every module below a unit's top is renamed with the unit's
name as a prefix and each name keeps exactly one definition. The link stops if a unit's ports differ in
width from the instance in the top, which is how a unit synthesized with other parameters shows up.
Reports are written to build/syn/block/reports (block_stat.txt, block_timing_wc.rpt and
block_timing_bc.rpt).

The engine is too large to synthesize as one design in reasonable time, so ``make -C syn engine`` builds
it in the same way one level down. Each of the five stages is synthesized as its own design
(``NZC_MODULE``) with the parameter values that nzc_engine gives its instance in the default build
(``NZC_PARAMS_<module>`` in syn/config.mk). The engine's own logic (the job queue, the slot counter and
the release of saved carriers) is synthesized with the stages as black boxes, and the stage netlists are
linked under it by syn/block_link.tcl with the same renaming and port-width check. The linked engine
netlist (build/syn/engine/results) is timed at the slow corner with the constraints of a unit, and it is
the engine netlist that the block links, twice.

The linked netlist is timed in OpenSTA with syn/constraint.sdc, which takes its top-level branch because
the netlist contains the reset synchronizer. Before layout the clock is ideal and resets are not buffered,
so setup is checked at the slow corner and hold at the fast corner, on flop data pins, macro inputs and the
block's outputs. The reset synchronizer drives the reset of every unit through one net, which is buffered
only in layout, so its paths are listed on their own and left out of the figures. A path between units
starts at a flop or macro of one top-level instance and ends in another, and its delay is the full path,
with no port budget.

``make -C syn block`` links the unit netlists of Unit synthesis and the engine netlist of Engine synthesis
into one netlist of the default build with both engines inside (``NZC_BLOCK_OPEN`` empty). It has
3,046,631 cells and 535,991 square micrometres, macros included, and every unit netlist in it was
synthesized from the present RTL. The top level's own logic is the reset synchronizer (two flops, two
inverters and a tie cell), and the rest of the top is wiring.

No endpoint fails setup at the slow corner (0 of 474,566). Slack is in picoseconds. A path inside an
instance starts and ends in it, and a path to other instances starts in it and ends in another one. For
the tuners the figure is the worst of the sixteen.

.. list-table::
   :header-rows: 1
   :widths: 24 10 16 50

   * - instance
     - count
     - setup inside
     - setup to other instances
   * - nzc_tuner
     - 16
     - +453.2
     - +1,201.5, ``epoch_pending_q`` into the occupancy ``occ_q`` of its buffer lane
   * - nzc_engine
     - 2
     - +305.0
     - +1,062.1, the tail counter of nzc_frame into ``ram_code_s1`` of a context bank
   * - nzc_ingest
     - 1
     - +791.1
     - +898.6, the timestamp ``ts_low_q`` into the scheduler's leaf register
   * - nzc_buf
     - 1
     - +659.0
     - +1,343.5, a lane's data age into the scheduler's leaf register
   * - nzc_sched
     - 1
     - +1,129.0
     - +941.3, the grant valid into the occupancy ``occ_q`` of a buffer lane
   * - nzc_ctx
     - 1
     - +1,234.8
     - +902.7, ``grants_q`` into the job register of nzc_buf
   * - nzc_regs
     - 1
     - +977.1
     - +816.4, the clear ``regs_all_clear`` into the overrange counter of nzc_ingest
   * - nzc_dma
     - 1
     - +379.8
     - +1,544.2, the dropped-frame count into the read data of nzc_regs

The paths inside the engines and the tuners have the slack of their own runs. The worst path inside the
block is that of the engines, from a product register of the AGC of nzc_mf into its square register, and
the worst path between instances (+816.4) runs from the clear of nzc_regs into nzc_ingest. The units
outside the engines and tuners have more slack in the block than alone, because their ports no longer
carry the budget of half a period.

Hold was checked at the fast corner on the same netlist (block_timing_bc.rpt), with an ideal clock and the
50 ps uncertainty, before any hold repair. 54,089 of the 474,566 endpoints fail. The worst path inside an
instance (-52.0) runs from a register of a context bank into the write data of its RAM macro, and the worst
inside nzc_buf (-48.6), a tuner (-30.7) and an engine (-19.2) are of the same kind or between neighbouring
flops. The worst path between instances has -17.4, from the tuner configuration register of nzc_regs into
the configuration register of its tuner, followed by -10.9 from nzc_buf into nzc_sched and -10.7 from
``ctx_regs_flip_done`` of nzc_ctx into nzc_regs, and the worst from an input -10.0 (``s_axis_tvalid``). These are the paths that the flow's hold repair buffers after clock tree
synthesis in each unit's layout. A path between units is repaired in two layouts, each against the port
budget of Constraints. The block as one netlist is not laid out, so its hold after repair is not measured.

The reset synchronizer drives the reset of the whole block through one inverter before layout, so its
paths come out at -160,529.2 at the slow corner (to ``s_axis_tready``, which is held low in reset) and
carry no information. In the unit runs every unit's ``rst_n`` is timed as an input with a quarter period.

Tuner area
----------

The table gives one tuner at 16 carriers and the slow corner, measured with ``make -C syn synth
NZC_UNIT=tuner``. Cells and area (square micrometres, macros included at their library area) are those of
the flow's hierarchical statistics (synth_stat.txt). Slack (picoseconds) is the worst setup slack of the
endpoints inside each instance, as listed at the end of synth_timing_wc.rpt, and the register file
``u_hb.u_line`` is counted in ``u_hb``. No instance has a negative slack.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - instance
     - cells
     - area
     - worst slack
   * - nzc_tuner (own logic)
     - 2,689
     - 426.9
     - +913.0
   * - u_sincos0
     - 6,036
     - 703.6
     - +453.2
   * - u_sincos1
     - 5,831
     - 686.3
     - +475.5
   * - u_mixer0, u_mixer1
     - 8,079 each
     - 989.6 each
     - +720.7
   * - u_fir
     - 16,839
     - 2,360.7
     - +920.3
   * - u_hb
     - 12,359
     - 1,690.9
     - +611.8
   * - u_hb.u_line
     - 9
     - 577.0
     -
   * - u_out_gain
     - 818
     - 107.9
     - +1,370.6
   * - u_los_fir
     - 15,976
     - 2,199.1
     - +494.5
   * - u_los
     - 4,986
     - 610.8
     - +755.8
   * - whole tuner
     - 81,701
     - 11,342.4
     - +453.2

The halfband cascade keeps the older entries of its delay lines in seven fakeregfile_32x46 macros
(``u_line``, 16 words of 320 bits), and only the newest input pair of each stage and the Q half of the
pair in flight in flops. The decimating FIR has one set of shift-and-add products and one adder tree for
both rails. Sixteen tuners take about 1.31 million cells and 181,500 square micrometres.

The two-port RAM wrapper chooses the macro with the least total area and, among equal areas, the fewest
macros. For the 16 by 320 array of the halfband this is seven fakeregfile_32x46 (577 square micrometres)
instead of five fakeregfile_64x64. The staging RAM of nzc_dma keeps its fakeregfile_128x64 macros.

Equalizer update area
---------------------

The tap update of nzc_eq shares 22 multipliers over two cycles (Equalizer stage, Pipeline), where it
had 44. The table gives nzc_eq_update synthesized alone as the top, with the flow settings of
syn/config.mk and its file list on the command line, once on the RTL before that change and once after
it:

.. code-block:: text

   make -C syn synth NZC_UNIT=eq_update NUM_CORES=2 "NZC_UNIT_FILES_eq_update=$(realpath rtl/nzc_pkg.sv \
       rtl/nzc_ctx_word_pkg.sv rtl/engine/nzc_eq_filter.sv rtl/engine/nzc_eq_update.sv \
       rtl/engine/nzc_eq_ctx.sv rtl/engine/nzc_eq.sv)"

The close-job counter of nzc_eq_ctx has since moved into rtl/engine/nzc_engine_close.sv, which must be
added to the list to run the command on the present RTL. Cells and area (square micrometres) are those of
synth_stat.txt. Slack (picoseconds) is the worst register-to-register slack of synth_timing_wc.rpt.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - nzc_eq_update
     - before
     - after
     - change
   * - cells
     - 105,660
     - 60,900
     - -42.4%
   * - area
     - 12,892.2
     - 7,397.2
     - -42.6%
   * - flops (DFFHQx4 and DFFASRHQNx1)
     - 4,147
     - 2,552
     - -38.5%
   * - worst register-to-register slack
     - +492.5
     - +485.5
     -

The worst path of either run starts at the ``leak_shift`` input, which the unit run gives half a period
like every input, and ends at the leak add of the centre tap (-223.5 before, -151.0 after). Inside
nzc_eq that input comes straight from the configuration register. The change also adds 45 flops of the
late-slot register and one 32-bit entry of the delay line to nzc_eq, outside nzc_eq_update. Neither nzc_eq
nor the engine was synthesized again, so the engine row of the table above is from before the change.

Failing paths
-------------

A failing path is fixed in the RTL of its unit; the clock and the port budgets stay as they are. The first
runs found the paths below, and every one of them was fixed and re-timed with the same command (the cell
count of nzc_dma above is from its first run). nzc_buf showed its paths from ``regs_buf_cfg`` only after the
first fix, because the first report had hidden them behind the larger failure.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 9 35

   * - unit
     - start point
     - end point
     - slack
     - logic on the path, and status
   * - nzc_tuner
     - ``regs_tuner_epoch`` (input)
     - ``tuner_buf_valid`` (output)
     - -469.0
     - OR with ``init_flush_q`` into ``flush``, fan-out buffers, AND into the output. Fixed: every tuner
       input is registered and the valid output comes from flops; worst slack then +709.1 (now +453.2,
       see Tuner area).
   * - nzc_ctx
     - ``engine_ctx_req_valid`` (input)
     - ``ctx_engine_req_ready`` (output)
     - -292.5
     - bank grant (``engine0_win``, ``engine1_win``) and its fan-out to every bank's ready. Fixed: every
       engine port has a one-entry hold register and its ready is the hold register's empty flag; worst
       slack now +433.0.
   * - nzc_regs
     - ``penable`` (input)
     - ``prdata``, ``pready``, ``pslverr`` (outputs)
     - -295.3
     - APB access decode into ``access_done``, buffer tree, AND into each ``prdata`` bit. Fixed: PREADY,
       PRDATA and PSLVERR come from flops, with one wait state on every transfer; worst slack now +272.4.
   * - nzc_buf
     - ``engine_buf_done`` (input)
     - ``g_lane[*].u_lane/seg_q``, ``base_q``, ``occ_q`` (flops)
     - -410.3
     - done decode and select, then the 32-bit add ``base_q + done_delta`` and the segment update in the
       same cycle. Fixed: the resume reports are registered at the input; that path now has +588.2.
   * - nzc_buf
     - ``regs_buf_cfg`` (input)
     - ``occ_q``, ``product_s1`` (flops)
     - -64.6
     - write enable and occupancy update, and the step times 520 shift-add. Fixed: the step is registered
       before the multiply (the threshold keeps its two-cycle latency) and the occupancy outcomes are formed
       before the write enable selects one; worst slack of the unit now +26.7.
   * - nzc_dma
     - ``regs_dma_ring`` (input, ring stride)
     - ``u_axi/mul_product_q`` (flops)
     - -53.9
     - selection of the stride among 16 carriers, then the multiply in the same cycle. Fixed: the selected
       stride and base are registered first; the unit now meets timing with +15.2.

Engine synthesis
----------------

The engine is synthesized stage by stage. Each stage was run with ``make -C syn synth NZC_UNIT=engine
NZC_MODULE=<stage>`` on the present RTL, with the parameter values of its instance in the default build,
and timed alone with the constraints of a unit. Cells and area (square micrometres) are those of
synth_stat.txt. Slack (picoseconds, slow corner) is that of synth_timing_wc.rpt: the worst endpoint, the
worst path between registers and the worst endpoint inside each instance of the stage, whose cells
include its submodules.

.. list-table::
   :header-rows: 1
   :widths: 14 11 10 11 11 43

   * - stage
     - cells
     - area
     - worst slack
     - between registers
     - instances (cells, worst slack)
   * - nzc_mf
     - 230,376
     - 29,091
     - -462.3
     - +305.0
     - u_fir 194,732, +425.8; u_agc 17,304, +305.0
   * - nzc_timing
     - 34,955
     - 4,618
     - +244.7
     - +365.3
     - u_interp 16,402, +244.7; u_loop 10,507, +365.3; u_magnitude 946, +1,610.9
   * - nzc_eq
     - 229,059
     - 28,328
     - +205.0
     - +477.2
     - u_filter 144,542, +499.3; u_update 61,021, +477.2; u_ctx 5,231, +651.4
   * - nzc_carrier
     - 90,018
     - 11,215
     - +484.8
     - +639.1
     - u_oqpsk 36,505, +600.5; u_freq 14,094, +749.2; u_dd 12,361, +700.1; u_rotate 11,597, +853.0;
       u_loop 4,651, +484.8
   * - nzc_frame
     - 97,715
     - 12,098
     - -429.2
     - +451.8
     - u_corr 31,311, -429.2; u_llr 20,308, +451.8; u_pilot 12,773, -350.6; u_scale 10,839, +682.0;
       u_stamp 7,049, +646.0

Two stages fail their own timing, both on paths that start at a stage input and therefore carry half a
period of port budget. In nzc_mf every failing endpoint is an output of the filter window
(``mf_timing_window``). The window is read from the lead FIFO through ``timing_mf_index``, so the path
runs from an input to an output of the stage and gets the budget twice (-462.3). In the engine the index
comes from ``base_q`` of nzc_timing and the window goes into its interpolator, so the path is timed whole
in the linked engine.

In nzc_frame the 50 failing endpoints listed are the block sums of the unique word (``u_corr/u_uw_sum``)
and of the pilot blocks (``u_pilot``), ``total_re_q`` and ``total_im_q``. The sample from
``carrier_frame_sample`` is rotated by the known symbol and added into the 24-bit sum in the cycle in which
it arrives, about 1,470 ps of logic (-429.2). In the engine that input comes from the output register of
nzc_carrier, so the path has the whole period.

``make -C syn engine`` links the stages and the engine's own logic (901 cells, 144 square micrometres) into
one netlist (683,019 cells, 85,495 square micrometres) and times it at the slow corner with the
constraints of a unit (engine_timing_wc.rpt in build/syn/engine/reports). No endpoint of the 50,381 fails
setup. The worst path (+305.0) stays inside nzc_mf, from a product register of the AGC into its square
register. The path from nzc_carrier into the unique-word sum of nzc_frame has +528.4, and the window
path of nzc_mf that fails alone has +1,021.0 in the engine, from ``lead_q`` through the window select into
``u_interp``. A path inside an instance starts and ends in it, and a path leaving it ends in another
instance of the engine. The engine's own ports keep the unit budget of half a period: the worst path from
an input has +394.7 (``ctx_engine_rsp`` into nzc_timing) and the worst to an output +513.4 (nzc_frame to
``engine_ctx_req``).

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 42

   * - instance
     - setup inside
     - setup leaving
     - worst path leaving
   * - own logic
     - +1,682.3
     - +1,516.4
     - ``queue_valid_q`` into the input register of the filter of nzc_mf
   * - u_mf
     - +305.0
     - +1,021.0
     - the lead FIFO (``lead_q``) through the window select into the interpolator of nzc_timing
   * - u_timing
     - +365.3
     - +1,500.5
     - the state register into the input register of the filter of nzc_mf
   * - g_eq.u_eq
     - +477.2
     - +1,604.4
     - the output register ``eq_carrier_sample`` into the phase register of the carrier loop
   * - u_carrier
     - +639.1
     - +528.4
     - the output register ``carrier_frame_sample`` into the unique-word block sum of nzc_frame
   * - u_frame
     - +451.8
     - +1,567.9
     - the frame feedback register into the pilot term of the carrier loop

The earlier run below synthesized the whole engine as one design.

``make -C syn synth NZC_UNIT=engine "NZC_PARAMS_engine=NZC_HAS_EQ 1"`` synthesized one symbol engine of the
default build, with the equalizer and OQPSK. The RTL was that of the five-stage engine before the timing
loop's tracking gains and the context word structs were added; both change only a few flops and adds. The
run took 98 minutes on a loaded machine, most of it in the technology mapping of the two filters. Area is in
square micrometres and slack in picoseconds at the slow corner, taken from synth_stat.txt and from the
per-instance list at the end of synth_timing_wc.rpt. No endpoint has a negative slack.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 28

   * - module
     - cells
     - area
     - worst slack
     - largest part
   * - nzc_engine
     - 666,042
     - 83,325
     - +205.2
     -
   * - nzc_mf
     - 231,304
     - 29,153
     - +296.3
     - u_fir, 195,042 cells
   * - nzc_eq
     - 270,499
     - 33,412
     - +492.8
     - u_filter, 144,517 cells; u_update, 108,373 cells
   * - nzc_timing
     - 33,895
     - 4,471
     - +287.7
     - u_interp, 16,494 cells
   * - nzc_carrier
     - 52,056
     - 6,518
     - +629.9
     - u_dd, 11,715 cells
   * - nzc_frame
     - 77,392
     - 9,628
     - +205.2
     - u_llr, 20,284 cells

The first run of the engine, on the RTL before the equalizer was inserted, had 357,519 cells and a worst
slack of -381.6 in the unique-word correlator (``u_frame/u_corr``), from ``pilot_metric_s6`` and
``uw_metric_s6`` through the best-of-eight rotation choice and the threshold compares into stage 7. The
choice is now made with the 28 pairwise compares in parallel and the thresholds are tested on every allowed
metric, so stage 7 is one comparator deep with the same latency and outputs, and the correlator now has
+205.2. The equalizer's update forms all eleven complex tap products every cycle although taps change once
a symbol, so sharing its multipliers over the two cycles of a symbol could remove a large part of its 108,373
cells; this was not tried.

The rotation of a pilot or unique-word check now comes from the angle register of its block-sum CORDIC,
through a 3-bit increment and a select, into the synchronizer in the cycle of the check, in place of the
registered sign-correlation choice. The unique word has its own block sum (24 bits a rail) and CORDIC
(26-bit axes). Neither the path nor the area has been synthesized.

A detection in SEARCH takes its rotation from the angle of a window sum over the last eight symbols. The
sum is kept in transposed form (seven 20-bit partial sums a rail, one add each per symbol) and has its own
CORDIC (22-bit axes). The sign correlations now feed only the stronger-rail threshold compares and the
3-bit sign rotation of an OQPSK word found one symbol away, so the rotation metrics and the best-of-eight
choice have left stages 6 and 7. This change has not been synthesized either.

nzc_buf area
------------

The hierarchical statistics (synth_stat.txt) of ``make -C syn synth NZC_UNIT=buf`` on the RTL before the
changes below split the unit as follows. Area is in square micrometres.

.. list-table::
   :header-rows: 1
   :widths: 16 8 11 10 55

   * - module
     - count
     - cells each
     - area each
     - contents
   * - nzc_buf
     - 1
     - 21,401
     - 2,210
     - 850 flops (the read data of both engines, 512, the two job descriptors, 262, and the registered read
       and done reports), 2,229 buffers, and the logic of the two 256-bit read-data multiplexers over 16
       lanes and of the descriptor multiplexer
   * - nzc_buf_lane
     - 16
     - 9,751 to 9,969
     - 1,385 to 1,405
     - 1,636 flops (886 with reset), 767 buffers, 639 inverters and about 6,800 other cells
   * - nzc_ram_1p
     - 16
     - 579
     - 5,554
     - two fakeram7_256x256 and the 256-bit multiplexer between their outputs
   * - total
     - 
     - 187,868
     - 113,334
     - 

By the RTL, the flops of a lane hold the four segment records (432 bits, of which 256 are the 64-bit
``base_ts`` of each record), the ovr and los flag maps (288), the word and pending registers of the writer
(521), the threshold, data age and descriptor pipeline (about 220) and the counters, indices and chain
state. These follow from the specification. Three parts served no purpose and were removed:

* the record length update was built once per record (an add and a subtract for each of the four
  records); it is now built once for the last record and once for the head;
* lane 7 of the word register was written but only read by a snapshot, which places it on a free position;
  the sample that completes a word goes straight to the pending register, so lane 7 is no longer held;
* each engine had its own 131-bit descriptor register, although a grant goes to one engine a cycle; one
  register now serves both, and each engine's valid says when it holds that engine's descriptor.

With these changes every run of ``dv/unit/buf`` still passes, comparing every job, descriptor, read word and
statistic with the unit's model. The same command on the final RTL, which also carries the timing fix and
the context-loss report of the job sequence, gives:

.. list-table::
   :header-rows: 1
   :widths: 16 8 11 10 55

   * - module
     - count
     - cells each
     - area each
     - contents
   * - nzc_buf
     - 1
     - 20,313
     - 2,071
     - 719 flops, one descriptor register fewer
   * - nzc_buf_lane
     - 16
     - 9,426 to 9,633
     - 1,345 to 1,354
     - 1,605 flops (894 with reset)
   * - nzc_ram_1p
     - 16
     - 579
     - 5,554
     - unchanged
   * - total
     - 
     - 182,336
     - 112,596
     - 5,532 cells (2.9%) and 738 square micrometres fewer

The remaining cells implement the specified function. The largest shares are the read-data multiplexers
of the top, which two engines reading two different carriers in one cycle require, and in each lane the
record bookkeeping, the flag maps and the data age pipeline.

Layout
------

``make pnr`` lays out each entry of ``NZC_PNR_RUNS`` in turn with ``make -C syn route``, from the same
configuration and constraints as synthesis. A unit with fewer than 40,000 cells after synthesis is laid out
whole at 16 carriers. nzc_regs, nzc_dma and nzc_buf are laid out with fewer carriers through
``NZC_NUM_CARRIERS``, which repeats their per-carrier logic and RAMs without changing it. nzc_tuner is
laid out stage by stage (``NZC_MODULE``) with the stages' own defaults. nzc_timing is laid out whole, and
the other stages of nzc_engine module by module with the port budgets of Constraints. A module takes the
parameters of its instance in the default build, apart from the reduced counts of nzc_mf_fir,
nzc_eq_filter and nzc_eq_update. After the flow's final report, syn/pnr_timing.tcl reads the extracted
parasitics and times each corner alone, and scripts/nzc_pnr_report.py writes the table of Layout results
from the reports of every entry. Cell counts include macros and are those of the design's synthesis in the
flow (synth_stat.txt), of Engine synthesis for the engine stages, and of the module's instance in its
synthesized stage for an engine stage module that was not run.

The layouts in the first table of Layout results were made under the present constraints. Every other
layout in the table below was made under the earlier constraints, in which the outputs of a unit had a
minimum delay of 50 ps like its inputs. That budget credited the hold uncertainty on both sides of a
port, so a layout that meets hold at ``BC`` under it meets its own share of a path between units and
leaves the path as a whole short of up to 50 ps.

.. list-table::
   :header-rows: 1
   :widths: 24 16 16 44

   * - design
     - size
     - cells
     - status
   * - nzc_sched
     - 16 carriers
     - 15,189
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints
       (Layout results).
   * - nzc_ingest
     - 16 carriers
     - 15,142
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints
       (Layout results), with a hold margin of 15 ps (Clock tree and hold repair).
   * - nzc_ctx
     - 16 carriers
     - 28,691
     - Not run. Clock tree synthesis meets hold with 4,822 hold buffers and the repair after global
       routing adds 2,558, but detailed routing needs more than 14 GB and must have the machine to
       itself.
   * - nzc_regs
     - 4 carriers
     - 20,316
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results). Clock tree synthesis inserted 3,827 hold buffers, one for every 5.3 cells, close to the
       resizer's limit of one for every five.
   * - nzc_dma
     - 4 carriers
     - 34,683
     - Laid out under the earlier constraints only (Layout results). Under the present constraints clock
       tree synthesis inserted 5,588 hold buffers, and the layout was stopped in detailed routing at
       15.7 GB, 80% through its first pass, because the machine could not give it more beside the other
       layouts and test runs.
   * - nzc_buf
     - 2 carriers
     - 24,557
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results). Clock tree synthesis inserted 5,195 hold buffers and the repair after global routing 41.
   * - nzc_tuner_nco
     - whole stage
     - 1,233
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints
       (Layout results).
   * - nzc_tuner_sincos
     - whole stage
     - 6,012
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints
       (Layout results).
   * - nzc_tuner_mixer
     - whole stage
     - 8,079
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints
       (Layout results).
   * - nzc_tuner_fir
     - whole stage
     - 16,839
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints
       (Layout results).
   * - nzc_tuner_hb
     - whole stage
     - 12,494
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints
       (Layout results).
   * - nzc_tuner_gain
     - whole stage
     - 818
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints
       (Layout results).
   * - nzc_tuner_los_fir
     - whole stage
     - 16,217
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_tuner_los
     - whole stage
     - 4,986
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints
       (Layout results).
   * - nzc_timing
     - whole stage
     - 34,955
     - Under the present constraints, routed with no DRC violation, setup and hold met at both corners
       (Layout results). Clock tree synthesis inserted 2,780 hold buffers.
   * - nzc_mf_fir
     - 2 of 21 coefficients
     - 18,373
     - Routed with no DRC violation, setup and hold met at both corners (Layout results).
   * - nzc_mf_agc
     - whole module
     - 17,304
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_eq_filter
     - 2 of 11 taps
     - 32,155
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_eq_update
     - 5 of 11 taps
     - 30,464
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_eq_ctx
     - whole module
     - 5,231
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_carrier_sincos
     - whole module
     - 2,578
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_carrier_cordic
     - whole module
     - 6,179
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_carrier_freq
     - whole module
     - 14,487
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_carrier_dd
     - whole module
     - 12,361
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_carrier_quad
     - whole module
     - 20,960
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_carrier_oqpsk
     - whole module
     - 36,505
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results). Its fourth-power estimate nzc_carrier_quad is an entry of its own as well.
   * - nzc_carrier_drop
     - whole module
     - 153
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_carrier_known
     - whole module
     - 373
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_carrier_rotate
     - whole module
     - 11,669
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_carrier_loop
     - whole module
     - 4,651
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_carrier_slip
     - whole module
     - 1,983
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_carrier_job
     - whole module
     - 1,297
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_frame_head
     - whole module
     - 2,726
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints, with
       a hold margin of 5 ps (Layout results).
   * - nzc_frame_corr
     - whole module
     - 31,407
     - not run (its unique-word sum inherits the failing path of the stage)
   * - nzc_frame_sync
     - whole module
     - 1,398
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_frame_pilot
     - whole module
     - 12,773
     - not run (its block sums inherit the failing path of the stage)
   * - nzc_frame_feedback
     - whole module
     - 421
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_frame_llr
     - whole module
     - 20,308
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_frame_scale
     - whole module
     - 10,849
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_frame_stamp
     - whole module
     - 7,049
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_frame_record
     - whole module
     - 3,778
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_frame_estimate
     - whole module
     - 2,497
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_frame_tail
     - whole module
     - 331
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_frame_ctx
     - whole module
     - 3,654
     - Routed with no DRC violation, setup and hold met at both corners under the present constraints (Layout
       results).
   * - nzc_frame_align
     - whole module
     - 566
     - Clock tree synthesis stops at the resizer's limit of hold buffers (RSZ-0060) after 180, with 407
       endpoints of its delay line failing hold (Engine stage modules).

Clock tree and hold repair
~~~~~~~~~~~~~~~~~~~~~~~~~~

Hold is repaired by the flow after clock tree synthesis and again after global routing, both times on
estimated parasitics, with a margin (``HOLD_SLACK_MARGIN``) of 10 ps, or 15 ps for nzc_ingest. The 50 ps
clock uncertainty also applies to hold, so most paths between registers with little logic lie within
20 ps of their limit, and the number of hold buffers grows quickly with the margin. The resizer stops at
one hold buffer for every five cells (RSZ-0060). On nzc_sched, with the port delays of an earlier model,
repair inserted 520 hold buffers with no margin, 1,867 with 5 ps (the routed layout then missed hold at BC
by 1.2 ps), 2,669 with 10 ps and stopped at that limit with 20 ps. A larger margin is therefore given only
to the unit that needs it.

The routed clock tree can differ from the estimate by several picoseconds between two registers. In
nzc_ingest with 10 ps, the bypass of the DC correction from the sample delay line (``smp_dly_q``) into
the beat register (``ingest_tuner_beat``, one AO21 between them) had +10.1 ps at BC on the wires
estimated after global routing, and -0.6 ps after extraction. On the estimate the launching register saw
the clock 3.6 ps after the capturing one, and after routing 5.2 ps before it, while the data path changed
by less than 2 ps. Twelve paths of the same kind came out below 5 ps. The path is a register and one gate
because the correction can be switched off, and the shortfall comes from the clock tree, so no change in
the RTL would remove it. With 15 ps, clock tree synthesis of nzc_ingest inserted 1,845 hold buffers instead
of 1,427 under the earlier constraints, and it inserts 1,887 under the present ones, about 60% of the
limit. The routed layout meets hold at BC with +2.5 ps on that path.

The port delays of a unit are taken against the clock at one of its own registers (Constraints), because
the register tree of nzc_ctx is seven to eight buffers deep among its RAM macros. With a fixed insertion
delay of 120 ps in the minimum delays instead, its input registers were 585 ps short of hold before
repair, and clock tree synthesis stopped at RSZ-0060 after 7,760 hold buffers.

Layout results
~~~~~~~~~~~~~~

Written by ``python3 scripts/nzc_pnr_report.py`` from pnr_timing.rpt and 5_route_drc.rpt of each layout. The
script stops if a report or one of its figures is missing, or if a report is older than the netlist or the
routed database of its layout. Nets routed counts the signal nets with at least two pins. Slack is the worst
of every path group in picoseconds, recovery and removal included. Area is the standard cell and macro area
in square micrometres, and utilization is that of the core. The first table holds the entries laid out with
the present RTL, configuration and constraints, each with ``make -C syn route`` and ``NUM_CORES=2`` beside
another layout and test builds on the 8-core machine. The script writes this table, and with ``--update`` it
replaces the rows of the entries it is given and keeps the others. Every row routes every net with no DRC
violation and meets setup and hold at both corners. Twelve engine stage modules were laid out with the
present rule for a bit that faces a stage port only (Constraints): nzc_mf_agc, nzc_eq_filter, nzc_eq_ctx,
nzc_carrier_freq, nzc_carrier_quad, nzc_carrier_oqpsk, nzc_carrier_loop, nzc_frame_head,
nzc_frame_feedback, nzc_frame_llr, nzc_frame_record and nzc_frame_ctx. The others had tighter maximum
delays on such bits, and the same minimum delays. nzc_regs at 4 carriers inserts 3,827 hold buffers in clock tree synthesis, one for every 5.3
cells. The worst setup path of nzc_ingest at WC (+96.0) runs
from the input ``regs_ingest_clear`` to the overrange counter ``ovr_count_q``, and its worst hold path at BC
(+2.5) is the bypass into the beat register of Clock tree and hold repair.

.. list-table::
   :header-rows: 1
   :widths: 20 8 12 6 9 9 9 9 9 9

   * - design
     - carriers
     - nets routed
     - DRC
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - area
     - utilization
   * - nzc_sched
     - 16
     - 20,628 of 20,628
     - 0
     - +104.0
     - +611.4
     - +25.4
     - +3.4
     - 2,575
     - 48%
   * - nzc_tuner_nco
     - 16
     - 1,332 of 1,332
     - 0
     - +310.2
     - +694.2
     - +26.0
     - +8.0
     - 158
     - 43%
   * - nzc_tuner_gain
     - 16
     - 1,092 of 1,092
     - 0
     - +465.0
     - +799.5
     - +22.3
     - +6.0
     - 127
     - 48%
   * - nzc_ingest
     - 16
     - 17,464 of 17,464
     - 0
     - +96.0
     - +454.3
     - +33.5
     - +2.5
     - 2,228
     - 44%
   * - nzc_tuner_sincos
     - 16
     - 5,865 of 5,865
     - 0
     - +210.1
     - +670.5
     - +54.9
     - +9.1
     - 712
     - 41%
   * - nzc_tuner_los
     - 16
     - 5,302 of 5,302
     - 0
     - +113.1
     - +622.5
     - +32.5
     - +4.8
     - 639
     - 42%
   * - nzc_tuner_mixer
     - 16
     - 8,047 of 8,047
     - 0
     - +492.6
     - +804.9
     - +41.5
     - +12.0
     - 1,001
     - 41%
   * - nzc_tuner_hb
     - 16
     - 15,282 of 15,282
     - 0
     - +265.2
     - +670.7
     - +33.4
     - +4.5
     - 2,635
     - 44%
   * - nzc_tuner_fir
     - 16
     - 16,905 of 16,905
     - 0
     - +291.6
     - +684.8
     - +40.9
     - +8.3
     - 2,461
     - 41%
   * - nzc_timing
     - 16
     - 37,946 of 37,946
     - 0
     - +128.2
     - +627.4
     - +32.1
     - +5.7
     - 4,939
     - 43%
   * - nzc_eq_ctx
     - 16
     - 9,110 of 9,110
     - 0
     - +97.7
     - +250.2
     - +38.7
     - +8.3
     - 1,020
     - 34%
   * - nzc_regs
     - 4
     - 31,693 of 31,693
     - 0
     - +58.0
     - +402.4
     - +22.3
     - +4.1
     - 3,655
     - 51%
   * - nzc_carrier_sincos
     - 16
     - 2,311 of 2,311
     - 0
     - +72.4
     - +521.4
     - +96.1
     - +9.5
     - 247
     - 40%
   * - nzc_carrier_drop
     - 16
     - 211 of 211
     - 0
     - +194.3
     - +288.7
     - +19.1
     - +9.8
     - 22
     - 51%
   * - nzc_carrier_known
     - 16
     - 712 of 712
     - 0
     - +112.0
     - +172.7
     - +13.9
     - +2.2
     - 78
     - 57%
   * - nzc_carrier_loop
     - 16
     - 5,737 of 5,737
     - 0
     - +14.9
     - +199.6
     - +25.8
     - +6.6
     - 697
     - 45%
   * - nzc_carrier_slip
     - 16
     - 2,383 of 2,383
     - 0
     - +122.5
     - +202.8
     - +24.7
     - +8.6
     - 284
     - 45%
   * - nzc_carrier_job
     - 16
     - 2,053 of 2,053
     - 0
     - +36.3
     - +126.8
     - +22.5
     - +7.8
     - 234
     - 51%
   * - nzc_frame_head
     - 16
     - 5,150 of 5,150
     - 0
     - +26.6
     - +103.7
     - +14.8
     - +2.1
     - 571
     - 56%
   * - nzc_frame_sync
     - 16
     - 1,849 of 1,849
     - 0
     - +50.5
     - +268.6
     - +26.8
     - +6.1
     - 199
     - 47%
   * - nzc_frame_feedback
     - 16
     - 849 of 849
     - 0
     - +30.5
     - +194.9
     - +15.1
     - +7.3
     - 86
     - 58%
   * - nzc_frame_record
     - 16
     - 5,177 of 5,177
     - 0
     - +102.6
     - +382.1
     - +19.1
     - +4.7
     - 580
     - 47%
   * - nzc_frame_estimate
     - 16
     - 2,681 of 2,681
     - 0
     - +90.6
     - +254.7
     - +16.1
     - +4.4
     - 311
     - 43%
   * - nzc_frame_tail
     - 16
     - 670 of 670
     - 0
     - +132.0
     - +233.8
     - +19.0
     - +7.9
     - 70
     - 59%
   * - nzc_buf
     - 2
     - 35,341 of 35,341
     - 0
     - +1.9
     - +525.4
     - +24.7
     - +5.8
     - 15,400
     - 42%
   * - nzc_frame_stamp
     - 16
     - 7,435 of 7,435
     - 0
     - +239.1
     - +471.0
     - +34.9
     - +6.8
     - 911
     - 42%
   * - nzc_carrier_cordic
     - 16
     - 6,131 of 6,131
     - 0
     - +317.0
     - +388.8
     - +24.0
     - +8.4
     - 810
     - 41%
   * - nzc_frame_scale
     - 16
     - 10,198 of 10,198
     - 0
     - +155.8
     - +229.4
     - +42.2
     - +8.4
     - 1,223
     - 41%
   * - nzc_carrier_rotate
     - 16
     - 11,531 of 11,531
     - 0
     - +81.3
     - +231.3
     - +17.8
     - +6.7
     - 1,395
     - 41%
   * - nzc_carrier_dd
     - 16
     - 12,378 of 12,378
     - 0
     - +226.8
     - +308.5
     - +27.0
     - +6.3
     - 1,556
     - 41%
   * - nzc_tuner_los_fir
     - 16
     - 19,076 of 19,076
     - 0
     - +143.6
     - +657.8
     - +17.7
     - +0.3
     - 2,466
     - 45%
   * - nzc_frame_ctx
     - 16
     - 5,615 of 5,615
     - 0
     - +130.3
     - +286.9
     - +18.9
     - +7.3
     - 620
     - 50%
   * - nzc_frame_llr
     - 16
     - 20,101 of 20,101
     - 0
     - +51.4
     - +258.7
     - +28.7
     - +1.3
     - 2,493
     - 41%
   * - nzc_eq_filter
     - 16
     - 33,187 of 33,187
     - 0
     - +61.4
     - +219.9
     - +36.9
     - +5.5
     - 4,206
     - 42%
   * - nzc_mf_agc
     - 16
     - 17,587 of 17,587
     - 0
     - +60.7
     - +154.9
     - +32.9
     - +8.0
     - 2,179
     - 41%
   * - nzc_carrier_quad
     - 16
     - 21,251 of 21,251
     - 0
     - +243.6
     - +426.0
     - +34.0
     - +6.5
     - 2,714
     - 41%
   * - nzc_carrier_freq
     - 16
     - 13,925 of 13,925
     - 0
     - +427.3
     - +655.8
     - +12.0
     - +7.6
     - 1,750
     - 41%
   * - nzc_carrier_oqpsk
     - 16
     - 36,321 of 36,321
     - 0
     - +22.5
     - +134.7
     - +25.0
     - +5.9
     - 4,685
     - 41%
   * - nzc_eq_update
     - 16
     - 31,035 of 31,035
     - 0
     - +118.8
     - +245.2
     - +24.3
     - +6.8
     - 3,789
     - 41%

The second table holds the entries laid out under the earlier constraints (Layout), with ``NUM_CORES=2``
or 3, and written by the same script, the rows of the engine stage modules with ``--update``. They are of
the present RTL and are to be laid out again under the present constraints. Every row routes every net
with no DRC violation and meets setup and hold at both corners but one. nzc_dma at 4 carriers misses
setup at WC by 19.1 ps on the path from the input ``regs_dma_ring`` through the frame allocation of
``u_alloc`` into the write data of the staging RAM. The input carries half a period, the allocation takes
about 900 ps, and the clock reaches the RAM macro 100 ps earlier than the register the port delays refer
to. A register on the ring configuration inside nzc_dma is the candidate fix.

.. list-table::
   :header-rows: 1
   :widths: 20 8 12 6 9 9 9 9 9 9

   * - design
     - carriers
     - nets routed
     - DRC
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - area
     - utilization
   * - nzc_mf_fir
     - 16
     - 18,646 of 18,646
     - 0
     - +76.4
     - +153.4
     - +25.6
     - +6.8
     - 2,402
     - 41%
   * - nzc_dma
     - 4
     - 46,502 of 46,502
     - 0
     - -19.1
     - +510.0
     - +18.2
     - +0.5
     - 14,963
     - 42%

Engine stage modules
^^^^^^^^^^^^^^^^^^^^

The modules of nzc_mf, nzc_eq, nzc_carrier and nzc_frame are laid out with the port budgets of their
stages (Constraints), nzc_mf_fir with 2 of its 21 coefficients. With half a period on every port, the
earlier layouts of nzc_mf_fir (3 coefficients), nzc_eq_ctx, nzc_frame_sync, nzc_frame_feedback and
nzc_frame_tail routed with no DRC violation but missed setup at WC on paths from an input, by -352.7,
-335.1, -867.6, -339.1 and -212.6 ps. With the budgets every laid-out module meets setup and hold at both
corners (Layout results).

Some paths only pass through a module, from a stage input or to a stage output with no register in the
module. nzc_eq_ctx passes the input ``save_words`` through its word select to the output ``eq_ctx_req``,
nzc_frame_ctx passes ``ctx_frame_rsp_valid`` through one AND gate to ``rsp_fire``, nzc_frame_head passes
``rsp_rdata`` to ``block_load_re`` with no cell of the stage on the far side, nzc_frame_record passes
``tail_free`` and ``job_carrier`` to ``frame_dma_out``, and nzc_carrier_loop passes ``fb``, which comes
from the stage input ``frame_carrier_fb``, through the carrier compare and three AND gates to ``swap_fb``,
which nzc_carrier_oqpsk registers. A bit whose far side is a port of the stage keeps the stage's half
period, so the module keeps the slack that the stage leaves the path, and the input and output buffers
that the flow adds to a module laid out alone (40 to 55 ps on these paths) fit in it. The path from
``fb`` to ``swap_fb`` has +463.4 ps at WC in the layout of nzc_carrier_loop, whose worst setup path
(+14.9) runs from the input ``modulation`` to the output ``loop_angle`` through the selection of the
detector angle, a path with both ends at ports of the module.

The minimum delays come from the earliest arrival at ``BC`` in the stage, where the clock is still
ideal. A register of a neighbouring module launches within the 50 ps hold uncertainty, so an input that
reaches a register directly needs a hold buffer in the module's own layout, as it would in the stage.
nzc_carrier_known and nzc_frame_head register most of their inputs. With a hold margin of 10 ps, clock
tree synthesis stopped at the resizer's limit (RSZ-0060) after 126 hold buffers in the 368 cells of
nzc_carrier_known, and after 883 in the 2,726 cells of nzc_frame_head, where 658 endpoints missed by at
most 9.3 ps. Both are laid out with a margin of 5 ps (``NZC_HOLD_MARGIN_<module>`` in syn/config.mk), and
nzc_carrier_known and nzc_frame_head then meet hold at ``BC`` with +2.2 ps each.

nzc_frame_align delays the symbol by eight registers with no logic between them (``align_data_q``), the
first fed from the input port. Every bit of every stage misses hold by up to 26.7 ps before repair,
margin included, so clock tree synthesis finds 407 failing endpoints in a design of 566 cells and stops at the resizer's
limit after 180 hold buffers, with the budgets as with half a period. In the stage the same buffers are a
small share of the cells. A hold margin does not reduce the count, since every endpoint needs a buffer,
so nzc_frame_align needs a change in the RTL, such as a delay line that keeps its entries in place and
selects the outputs, to be laid out alone. The change was not made.

The synthesized nzc_frame misses setup in the block sums of nzc_frame_pilot (-350.6 ps) and of the
unique-word sum in nzc_frame_corr (-429.2 ps). The paths start at the stage input
``carrier_frame_sample``, which carries half a period, and reach the sums through nzc_frame_align
without a register. nzc_carrier drives that input from a register, so in the engine the paths have most
of the period. Since no budget is looser than the stage, the ports of nzc_frame_align, nzc_frame_pilot
and nzc_frame_corr on these paths keep the stage's failing arrival and requirement.

Input paths of tuner stages
^^^^^^^^^^^^^^^^^^^^^^^^^^^

nzc_tuner_mixer registers the sample, cosine and sine at its inputs and forms the products in the next
cycle, because the inputs arrive with the port budget of half a period and a 16 by 16 product does not
fit in the other half. nzc_tuner_sincos has no output register, so the Taylor correction (a 16-bit add
behind the product registers) drives its outputs and the tuner keeps its latency. For the same reason
nzc_tuner_sincos splits the constant of the Taylor angle into three groups of bits, registers the product
of each group (at most two terms) at its input and adds the three in the next cycle ahead of the Taylor
products.

nzc_tuner_hb takes the decode of the stages in use and its last stage from registers, so the input
``hb_count`` reaches only these registers and no output follows it in the same cycle. The count changes
only together with a flush. No pair waits for a slot and no result leaves the datapath in the cycle after
the flush, so none reads the decode of the previous count (asserted in the stage's checker), and the gain
stage drops the output of the flush cycle. The worst path at WC runs from the input ``run`` to the
enables of the newest input pairs.

nzc_tuner_los registers its input sample and squares it in the next cycle, because the sample arrives
with the port budget of half a period and a 16 by 16 square does not fit in the other half.
nzc_tuner_los_fir drives its rounded and saturated sum from the accumulator without a register, so the
path keeps one register between the two stages and the latency given in the tuner specification. The
worst path of nzc_tuner_los at WC runs from the input ``regs_los_window_log2`` through the window-close
compare to the window sum ``acc_q``.

nzc_tuner_los_fir copies its coefficients into a register in every run cycle and its products read the
copy, because a product behind the input ports does not fit in half a period either. The coefficients
change only with a flush, and the first product of an epoch follows many cycles later, so every product
reads the current set (asserted in the stage's checker). Its worst path at WC runs from the phase
counter through the coefficient and operand select to the product registers.

Not laid out
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - design
     - cells
     - reason
   * - nzc_top
     - about 3 million
     - The flat block is about fifty times the largest layout this machine can hold (about 60,000 cells,
       which take 18 GB).
   * - nzc_ctx
     - 28,691
     - Under the limit in cells, but its ten fakeram7_2048x39 macros widen the die. Its last layout
       reached detailed routing after a repair before routing whose last report gave a worst setup slack
       of -116.4 ps, and was stopped after the first routing iteration (30 minutes, 5,625 violations left, 17 GB) to
       keep memory for the test runs beside it. nzc_dma at 4 carriers (34,683 cells) peaked at 16.3 GB.
   * - nzc_mf
     - 230,376
     - Nearly four times that limit as one design. Its modules are entries of their own, nzc_mf_fir with
       2 of its 21 coefficients (``COEFS``, 18,373 cells against 194,732) and nzc_mf_agc at full size
       (17,304 cells). The own logic of the stage (18,340 cells) is not a module.
   * - nzc_eq
     - 229,059
     - Nearly four times that limit. Its modules are entries of their own, nzc_eq_filter with 2 of its 11
       taps and nzc_eq_update with 5 (``TAPS``), and nzc_eq_ctx at full size. The own logic of the stage
       (18,265 cells) is not a module.
   * - nzc_carrier
     - 90,018
     - Above that limit as one design. Every module is an entry of its own at full size, with the
       parameters of its instance. The own logic of the stage (821 cells), which holds the token and
       output registers, the feedback match and the saturation count, is not a module. It is covered by
       the timing of the stage's synthesis (Engine synthesis) and by the stage's run from X (Gate level).
   * - nzc_frame
     - 97,715
     - Above that limit as one design. Every module is an entry of its own at full size, nzc_frame_corr
       with its CORDIC and unique-word sum and nzc_frame_scale with its tables. nzc_frame_save has no
       clock, and the own logic of the stage (64 cells) is not a module.

The own logic of nzc_tuner (2,689 cells) and of nzc_engine, outside their stages, is not a module of its
own and is not laid out apart from its unit.

The entries of the engine stage modules in the table below were not laid out with the present budgets.
The layouts ran one or two at a time beside other layouts on the machine, and the modules that the
present RTL changed went first. Their cells are those of their instances in the synthesized stage, submodules
included, or for the equalizer modules those of their own synthesis with the reduced tap counts.
nzc_frame_align is laid out but stops in clock tree synthesis (Engine stage modules).

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - entry
     - cells
     - reason
   * - nzc_frame_corr
     - 31,407
     - not reached, and its unique-word sum inherits the failing path of the stage
   * - nzc_frame_pilot
     - 12,773
     - not reached, and its block sums inherit the failing path of the stage
   * - nzc_frame_align
     - 566
     - clock tree synthesis stops at the resizer's limit of hold buffers (RSZ-0060)

Gate level
----------

``make gate`` checks the synthesized netlist (``1_2_yosys.v``, 16 carriers, default build parameters) of
every unit, and of the engine stage by stage, since the whole engine (666,042 cells) is too large for
Icarus. A netlist that is missing is synthesized first (``make -C syn synth NZC_UNIT=engine
NZC_MODULE=nzc_mf`` for a stage). The target has two parts, both of which always run, and it fails if
either fails or cannot run.

- ``make -C syn gates`` runs each netlist from X in Icarus Verilog with the cell models of the PDK and the
  macro models of rtl/macros, under its testbench dv/gate/nzc_gate_<unit>_tb.sv, and writes one verdict
  line a netlist to build/results/gate_x.txt. Reset is held for four cycles. An access or a job starts in
  the first cycle after reset, and the testbench checks that it completes as specified, with small models
  of a context bank, of the sample buffer's read port and of the stage stream (dv/gate/nzc_gate_*_model.sv)
  in place of the neighbours. The control outputs of the table must be known in reset and in every
  cycle of the check. A data output is checked only while its valid is asserted, and sample values are
  not checked.
- Yosys writes a flat functional copy of each netlist in ``NZC_GATE_COPIES``, with each cell's function
  read from the liberty files, and the top-level run ``dv/top/gate:review`` uses the copies in place of the
  RTL (Verification, Gate level).

.. list-table::
   :header-rows: 1
   :widths: 12 26 44 18

   * - netlist
     - started in the first cycle after reset
     - control outputs
     - checked until
   * - nzc_ingest
     - a beat every cycle, one gap; every beat must be taken
     - ``s_axis_tready``, gap and overrange flags of the beat, timestamp, statistics, gap pulse,
       saturation count
     - cycle 64
   * - nzc_tuner
     - START (epoch with enable); samples must follow, only the first with the epoch flag
     - output valid, flags of a valid sample, loss of signal, statistics, saturation count
     - cycle 600
   * - nzc_buf
     - START of carrier 2, one sample every four cycles; the job must be offered when the threshold of
       571 samples has been written, and carry the epoch flag and resume index 48 when granted, and one
       read must be answered
     - ready (age with it), descriptor valid (descriptor with it), read valid, statistics, overflow
     - cycle 2,600
   * - nzc_sched
     - a ready job of carrier 3; exactly one grant, to carrier 3
     - grant valid (grant with it), statistics, job counts, overrun
     - cycle 64
   * - nzc_ctx
     - a register-port write, held through the initialization sweep, then its read back and an engine
       read that must report no code error
     - request readies, response valids (responses with them), register port ready and response,
       flip done, buffer resets and their sequence numbers, configuration errors, statistics,
       ``ctx_all_ready``
     - cycle 1,600
   * - nzc_regs
     - an APB read of ID; then BUILD, and IRQ_ENABLE written and read back, against the reset values of
       the register map
     - ``pready``, ``pslverr``, ``irq``, read data while ``pready`` completes an access, clear, every
       configuration output, context request valid (request with it), flips, DMA starts and restarts
     - 64 cycles after the accesses
   * - nzc_dma
     - START of carrier 0; a job of one frame of 12 LLRs follows from the second cycle; every burst
       must lie in the ring and the frame must be committed (write index 1)
     - ``dma_sched_room``, statistics, error and frame pulses, AWVALID (address with it), WVALID (WLAST
       and WSTRB with it), BREADY, ARVALID, RREADY
     - cycle 400
   * - nzc_mf
     - a fresh job queued; the slot starts when the prefetch is done, buffer words must be read and the
       carrier saved once
     - fetch done, ``ctx_lost``, buffer read valid (read with it), context request valid (request with
       it), lead count, saved valid (carrier with it), saturation count
     - cycle 1,400
   * - nzc_timing
     - a fresh job queued; one token of the job, 512 samples with ``last`` on the 512th, one resume
       report and one save
     - fetch done, lead index, context request, stream valid (flags with it, token with a token), resume
       report, saved valid, saturation count
     - cycle 1,400
   * - nzc_eq
     - the token of a fresh QPSK job, then 512 samples; one token and 512 samples out, one save
     - stream valid (flags and token with it), context request, saved valid, saturation count
     - cycle 1,400
   * - nzc_carrier
     - as nzc_eq; one token, one last sample and one save
     - stream valid (flags and token with it), equalizer error valid and timing feedback valid (their
       carrier and mode bits with them), context request, saved valid, saturation count
     - cycle 1,400
   * - nzc_frame
     - as nzc_eq; one job end to the DMA, one status and one save
     - carrier feedback valid (carrier, rotate and pilot bits with it), context request, DMA valid (kind,
       carrier and sequence with it), saved valid, status valid (carrier, locks and events with it),
       saturation count
     - cycle 1,400

The output FIFOs of nzc_dma take no entry in the first cycle after reset, because their push ready is a
flop that resets low. An engine cannot send one then, since no job is granted before the context store has
been swept, so the job of the DMA testbench starts in the second cycle.

The table gives the runs from X on the present RTL, made with ``make -C syn gates`` on the netlists of
Unit synthesis and Engine synthesis, with the functional copies of ``NZC_GATE_COPIES`` written in the same
run. nzc_mf, nzc_eq, nzc_carrier and nzc_frame were run again on their present netlists with
``NZC_GATE_RUNS`` set to the stages and no copies, nzc_carrier and nzc_frame last after the quarter turn
and the word fixes. The top-level run of ``make gate`` was not repeated on these copies. Cells are those of the
synthesized netlist, macros included. The rows of the engine stages are from the stage netlists of Engine
synthesis. Their testbenches share the clock and reset sequence (dv/gate/nzc_gate_reset.sv) and the
descriptor of the fresh job (``fresh_job`` in dv/gate/nzc_gate_pkg.sv).

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - netlist
     - cells
     - from X
   * - nzc_ingest
     - 15,142
     - pass
   * - nzc_tuner
     - 81,701
     - pass
   * - nzc_buf
     - 181,461
     - pass
   * - nzc_sched
     - 15,189
     - pass
   * - nzc_ctx
     - 28,691
     - pass
   * - nzc_regs
     - 71,132
     - pass
   * - nzc_dma
     - 61,757
     - pass
   * - nzc_mf
     - 230,376
     - pass
   * - nzc_timing
     - 34,955
     - pass
   * - nzc_eq
     - 229,059
     - pass
   * - nzc_carrier
     - 90,018
     - pass
   * - nzc_frame
     - 97,715
     - pass

nzc_tuner failed at first. Its control outputs were known out of reset, but the saturation count turned
unknown at the first result of the loss-of-signal filter (cycle 44), and ``los`` and ``power`` when the
first window closed (cycle 72). Bit 35 of ``acc_im_q`` in nzc_tuner_los_fir, which had no reset, was
formed by gates that read the bit itself even in the cycle in which ``pair_first_q`` replaces the sum,
so its unknown start value never cleared. With the accumulator under reset the next netlist failed
elsewhere, from cycle 27: the halfband's fill mask, which zeroes the entries of a register-file word
that were not written since the flush, had been merged into the pre-add adders, so a word never written
since reset read as X into a valid sum. The halfband netlist of that run differed from the one before,
although its RTL had not changed. Both are X pessimism of the gates, because the RTL never uses those
values, but they can only be removed at their sources. The halfband now writes zeros to its register
file once after reset (the document Tuner, section Halfband cascade), and every data register
that a valid, stage or rail select chooses in a cycle in which it could still hold its start value is
reset: the halfband's newest pairs, held Q half, pre-add and centre registers and ``sat_re_q``, the gain
stage's shifted sample, the loss-of-signal filter's accumulator, and the squares, energy, window sum and
level of the detector. This adds 1,259 cells, and the synthesized netlist passes, and so do the unit
tests of dv/unit/tuner and the top-level runs ``dv/top/system:qpsk_single_bus`` and
``dv/top/load:events``.

nzc_buf failed at first. ``buf_sched_ready`` of the started carrier turned unknown at cycle 2,052, when
bit 10 of the segment length did. The registered done reports (``done_s1``) have no reset and hold X
until the first report, the resume index of carrier c defaulted to that of engine 0 when no report
matched, and the netlist of the length update, which subtracts the resume distance only under
``done_en``, let the unknown distance through. The resume index now defaults to zero, which changes no
RTL value, since it is used only with a matching report. With that change the netlist passes, and so do
the unit tests of dv/unit/buf.

Top-level run
~~~~~~~~~~~~~

The top-level run ``dv/top/gate:review`` with functional copies in place of the RTL, the units it copies
and its figures are described in the document Verification, section Gate level.

Not run
-------

The following were not run:

- Synthesis of the flat top level at full size (``make -C syn synth``), because the engine alone took over
  two hours as one design.
- Hold of the linked block after repair, because the block as one netlist is not laid out.
- The layouts listed under Layout as not run, and those of the designs in Not laid out.
- The top-level gate run with copies of nzc_tuner or the engine stages (Verification, Gate level).
