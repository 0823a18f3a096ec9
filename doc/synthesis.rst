Synthesis and timing
====================

The block is synthesized for ASAP7 with Yosys through the synthesis step of the OpenROAD flow,
then timed with OpenSTA at the slow corner (WC) against the one 575 MHz clock. The flow reads the
design through its slang front end from ``rtl/sw_bdm.f`` with the define ``SW_MACROS``, so every
array over 4,096 bits goes to an ASAP7 fake memory macro through ``sw_macro_sp`` or
``sw_macro_1r1w``. The checkers in ``rtl/chk`` are simulation only and are not read.

Running it
----------

.. code-block:: sh

   make synth BUILD=large
   make synth BUILD=large SYN_TOP=sw_demod

``SYN_TOP`` names the module to synthesize, ``sw_bdm_top`` by default. A unit synthesized alone
keeps its interface ports. The interfaces take their channel count from the define
``SW_NUM_CHANNELS``, which the build file lists and ``config.mk`` set to the build's count, so every
unit elaborates alone in both builds. ``make elab`` checks this for each unit. Results go to ``build/<build>/syn`` unless ``SYN_WORK``
says otherwise, and ``NUM_CORES`` (4 by default) and ``FLOW_HOME`` (``/opt/orfs/flow``) can be set
on the command line. The files in ``syn`` are:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``config.mk``
     - Flow settings, macro libraries and LEFs, corners
   * - ``constraints.sdc``
     - Clock and port delays, shared by synthesis and layout
   * - ``timing.tcl``
     - Size and slow-corner timing per unit after synthesis
   * - ``signoff.tcl``
     - Routing, DRC and slack checks after layout
   * - ``models/sw_fake_macros.v``
     - Simulation models of the macros, for netlist simulation

``timing.tcl`` writes ``reports/asap7/<top>_<build>/base/1_timing.txt`` (cells, area, macros and the worst path of each unit) and
``1_timing_paths.txt`` (the ten worst paths in full).

Constraints
-----------

The clock ``core_clock`` on ``clk_i`` has a period of 1,739 ps and 50 ps of uncertainty. Every
input and output port has a maximum delay of 30% and a minimum delay of 5% of the period, because
the far side is assumed to be registered on the same clock. ``pps_i`` is the one exception. It is
asynchronous and passes the two-flop synchronizer, so paths from it are false. The far-side
register also drives every input but the clock (a ``DFFHQNx1`` from its QN pin), and every output
carries 0.52 fF, the D pin of the same flop at the slow corner.

The port delays are measured from the clock's arrival at one of our own flops, the first that
the netlist lists (``-reference_pin``). In the chip the register on the far side of a port hangs on
the same clock tree as ours, so its clock arrives with the tree's insertion delay. After clock tree
synthesis our registers see the propagated clock, but a port delay against the bare clock stays on
the ideal edge, and a unit laid out alone then needs hold buffers for the whole insertion delay on
every input path. That is what stopped the first layout of ``sw_ingest`` (Layout). The reference
flop's arrival follows the tree at each corner, and before clock tree synthesis it is the ideal
edge, so synthesis and placement time the ports as they did before. The same constraints apply to
every layout and to ``make synth``.

A virtual clock with a source latency equal to the insertion delay does not work here, because one
SDC latency serves both corners and the tree is slower at WC than at BC. In the ingest layout the
register clock arrived between 388 and 495 ps at WC (median 435 ps) and between 247 and 333 ps at
BC (median 281 ps). With a latency of 250 ps, hold repair after clock tree synthesis started from
4,510 endpoints under the hold margin (worst -227 ps) and still stopped at the resizer's buffer
limit.
Which flop serves as reference matters little, because clock tree synthesis keeps the register
sinks within about 100 ps of each other. ``signoff.tcl`` prints the insertion delay at both
corners.

Two steps in ``timing.tcl`` stand in for what placement does later. Paths from ``rst_ni`` are not
timed, because the reset net has no buffer tree yet. Nets that break the slew or load limits are
buffered and resized by ``repair_design`` before the report. Without that, a RAM address bit that
fans out to 64 macros (the RS payload slot) shows about 4.5 ns of slew and a violation of almost a
nanosecond that the layout never has. Hold slack is shown with ideal clocks for reference only.

Memories
--------

Arrays over 4,096 bits map to macros as below in the large build of the released RTL. The
wrapper picks the macro by depth and tiles it in rows and columns, so unused bits of a macro word
are wasted. A smaller one-read-one-write array can ask for a macro with ``AlwaysMacro``, which
the FFT delay lines, the peak search banks and the RS fix buffer do.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Macros
   * - Ingest sample rings
     - 8,192 x 24
     - 4 ``fakeram7_2048x39``
   * - Ingest loop context
     - 32 x 1,370
     - 30 ``fakeregfile_32x46``
   * - Acquisition FFT input buffer
     - 2,048 x 56
     - 16 ``fakeregfile_128x64``
   * - Acquisition channel state
     - 32 x 214
     - 5 ``fakeregfile_32x46``
   * - Acquisition FFT delay lines
     - 64 x 32 and 32 x 34
     - 1 ``fakeregfile_64x64`` and 1 ``fakeregfile_32x46``
   * - Acquisition peak search banks
     - 2 x 128 x 30
     - 2 ``fakeregfile_128x64``
   * - UW windows (four phases)
     - 4 x 128 x 192
     - 12 ``fakeram7_128x64``
   * - Viterbi soft ring
     - 1,024 x 64
     - 8 ``fakeregfile_128x64``
   * - Viterbi path metric context
     - 128 x 160
     - 3 ``fakeregfile_128x64``
   * - Viterbi survivor rings and header buffer
     - 33 x 128 x 64
     - 33 ``fakeregfile_128x64``
   * - RS syndromes and staging
     - 256 x 320
     - 10 ``fakeregfile_128x64``
   * - RS fix buffer
     - 32 x 69
     - 2 ``fakeregfile_32x46``
   * - RS payload slots
     - 8,192 x 64
     - 64 ``fakeregfile_128x64``
   * - Window sets
     - 64 x 97
     - 2 ``fakeregfile_64x64``
   * - Event counters
     - 32 x 288
     - 7 ``fakeregfile_32x46``
   * - Report descriptors
     - 64 x 137
     - 3 ``fakeregfile_64x64``

The FFT input buffer keeps two bins per word, which halves its macros. The RS payload slots stay
on 64 register files. Their words are full, and ``fakeregfile_128x64`` has the least area per bit
of the list (0.034 um\ :sup:`2`, against 0.043 um\ :sup:`2` for ``fakeram7_256x256`` and
``fakeram_256x128``). Fewer, larger macros would be single-port, and the correction write-back and
the formatter would then share one access per cycle instead of one read and one write.

Results
-------

On the released RTL (d7b98fc) ``make synth BUILD=large`` gives 675,615 cells, 150,375 um\ :sup:`2`
and 206 macros, with every path meeting 575 MHz at the slow corner, the worst with +140 ps in
frame sync's UW peak fit, and ``make synth BUILD=small`` 534,362 cells, 89,155 um\ :sup:`2` and
94 macros, the worst path +106 ps in the same fit (31 and 26 min with ``NUM_CORES=3``, side by
side). The three macros more in each build are the context store's, whose 1,476 bits per channel
now take 33 ``fakeregfile_32x46`` macros.

The unit tables below come from revision 74febd5, before the preamble moments, the track gear on
constant stretches and the narrow rotation reference, with a loop context of 1,371 bits in 30
macros, and have not been taken again. The layout and netlist runs further down name their own
revisions.

These are the results of ``make synth BUILD=large`` for the whole block, with the units kept as
separate modules and with the ports' driving cell and load. The run took 24 min with
``NUM_CORES=3`` and 3.09 GB, most of it in ABC, beside the small build's run. Area is the sum of cell and macro areas. Slack is
the worst setup slack at the slow corner over the paths that end in the unit, and depth counts the
cells between the launching register or port and the capturing one. The control row adds the
control unit's blocks and the top level's glue.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Slack (ps)
     - Depth
     - Worst path
   * - ``sw_ingest``
     - 66,129
     - 25,822
     - 34
     - 156
     - 16
     - ``s_axis_tvalid_i`` to a 48-bit sample counter
   * - ``sw_acq``
     - 84,909
     - 17,297
     - 25
     - 264
     - 29
     - FFT stage 0 twiddle address to the first stage of the twiddle multiply
   * - ``sw_demod``
     - 153,698
     - 20,607
     - 0
     - 140
     - 33
     - The record FIFO head to an equalized sample of the Es/N0 moments
   * - ``sw_frame_sync``
     - 112,320
     - 19,333
     - 12
     - 140
     - 31
     - The UW peak fit's registered candidate to the first stage of an in-phase product
   * - ``sw_viterbi``
     - 85,649
     - 23,399
     - 44
     - 353
     - 31
     - Channel write pointer to the scheduler's grant register
   * - ``sw_rs_decoder``
     - 68,592
     - 30,309
     - 76
     - 313
     - 5
     - Write-back read address to the payload slot macros
   * - ``sw_control`` and top level
     - 84,173
     - 12,609
     - 12
     - 319
     - 20
     - Acquisition's state write channel to the window-set macro
   * - Whole block
     - 655,470
     - 149,376
     - 203
     - 140
     -
     -

Every path meets 575 MHz at the slow corner. The worst, with 140 ps, are the frame sync's UW peak
fit, from the candidate that the unit now registers itself, and the demodulator's record FIFO head
into the Es/N0 moments, whose seeded taps added six small multipliers. The previous synthesis, on
dd14893, had 646,842 cells with 102 ps, its worst path in the peak fit from the frame sync's
``early`` register. Hold slack with ideal clocks is -52 ps at worst, left to the hold repair after
clock tree synthesis. Before buffering the worst setup slack was -703 ps, on high-fanout nets that
placement will buffer.

The control unit here includes its window registers (23,412 cells, two register-file macros),
counters (26,332 cells, seven macros), channel registers (14,414 cells) and PPS latches (11,936
cells). The largest blocks inside the other units are the FFT (51,459 cells, most of them in the
twenty twiddle multipliers), the Viterbi job scheduler (49,689 cells), the UW correlator (44,453
cells), the demodulator's record FIFO (34,699 cells), the Farrow filter (26,390 cells) and the
Es/N0 moments with their equalizer (21,849 cells). The carrier loop, which carries the follow, has
11,661 cells.

The small build has the same structure with 8 channels and depth 4. Fewer arrays pass 4,096 bits
at 8 channels, so the control unit has no macro and the other units have fewer. ``make synth
BUILD=small``, with the ports' driving cell and load, gives the figures below. The run took
19 min 31 s with ``NUM_CORES=3`` and 2.47 GB.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Slack (ps)
     - Depth
     - Worst path
   * - ``sw_ingest``
     - 20,700
     - 9,673
     - 31
     - 322
     - 13
     - ``s_axis_tuser_i`` to a sample counter
   * - ``sw_acq``
     - 83,293
     - 13,722
     - 8
     - 251
     - 29
     - FFT stage 0 twiddle address to the first stage of the twiddle multiply
   * - ``sw_demod``
     - 153,294
     - 20,660
     - 0
     - 159
     - 33
     - The record FIFO head to the ISI term of the Es/N0 moments
   * - ``sw_frame_sync``
     - 109,126
     - 16,072
     - 20
     - 82
     - 33
     - The UW peak fit's registered candidate to the first stage of a quadrature product
   * - ``sw_viterbi``
     - 33,975
     - 7,967
     - 15
     - 582
     - 21
     - ACS logic to a path metric register
   * - ``sw_rs_decoder``
     - 51,985
     - 10,566
     - 17
     - 752
     - 17
     - Syndrome input FIFO to the syndrome macros
   * - ``sw_control`` and top level
     - 61,500
     - 8,649
     - 0
     - 556
     - 23
     - Acquisition's state write channel to the window-set read data
   * - Whole block
     - 513,873
     - 87,309
     - 91
     - 82
     -
     -

Every path of the small build meets 575 MHz at the slow corner, the worst with 82 ps in the frame
sync's UW peak fit, from the registered candidate into the first stage of a quadrature product. On
dd14893 the same build had 124 ps there, from the ``early`` register, and a layout of the fit alone
misses setup (Layout). The demodulator's worst path has 159 ps. Hold slack with ideal clocks is
-52 ps at worst, as for the large build.

Netlist simulation
------------------

We simulate the netlist that ``make synth`` writes (``results/asap7/<top>_<build>/base/1_2_yosys.v``)
with the platform's cell models from ``$FLOW_HOME/platforms/asap7/verilog/stdcell`` and the macro
models in ``syn/models``. None of it runs in CI. The bound checkers of ``rtl/chk`` bind to RTL
internals and are left out, so the benches' own checks and scoreboards decide.

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator
     - What runs
   * - ``make gls BUILD=small GLS_TEST=clean``
     - Verilator
     - The whole block's netlist under a top-level test, with ``tb_top`` as it is
   * - ``make gls-unit-<unit> BUILD=small``
     - Verilator
     - One unit's modules, cut from the whole block's netlist, under the unit's own bench
   * - ``make gls-reset BUILD=small``
     - Icarus Verilog and Yosys
     - The netlist of ``SYN_TOP`` (the whole block by default) leaving reset from unknown state,
       against the RTL's reset values

Verilator does not read sequential UDPs, so for it the flops come from ``dv/gls/sw_gls_dff.v``
(synthesis uses only ``DFFHQx4``) and the UDP definitions in the combinational cell files are
skipped through their guard macros. Icarus reads the cell models as they are, so the reset test
sees the platform's own X behaviour. Verilator runs start from random values
(``+verilator+rand+reset+2``), like the RTL tests.

For the whole block, Yosys first flattens the cells into the netlist's own modules, and Verilator
reads the result (``build/<build>/gls/netlist.v``). Left to itself, Verilator inlines every cell
instance, and on our netlists the time this takes grows with about the cube of the cell count. It
took 4 s for the 19,469 cells of the event counters and 2 min for the 61,295 cells of
``sw_control``, both on an earlier revision, and on the whole block it had not finished after 39
minutes. Yosys's parser does not take the conditional paths in the cells' specify blocks, which
carry only timing, so it reads copies of the cell files without them. The C++ is compiled at
``-O0`` after Verilator has exited, because ``-O1`` needs about five times the CPU time (218
against 47 s for the model of ``sw_control``). The unit runs hand Verilator the cells as they are.

A unit synthesized inside the block keeps its interface signals as flat ports named after them
(``\soft_ring.valid``). A thin module in ``dv/gls/<unit>`` carries the RTL unit's name and
interface ports and connects them to the netlist module, so the unit bench compiles unchanged. The
Viterbi wrapper also puts the header array back in channel order, because synthesis flattens it
with channel 0 in the top bits, and the Viterbi wrapper hands the bench the engine signals it
measures throughput from.

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``tb_gls_reset`` holds ``rst_ni`` low for 8 cycles (``GLS_RESET_CYCLES``), as the top-level
testbench does, and then runs 64 idle cycles. Every flop and macro output starts at X. Every input
is held low except the ready inputs, which are held high, so the test works on the netlist of any
top. ``netlist_flops.py`` writes the instance and the port checks from the netlist's own port list.
Two things must hold.

* Every output is known at the end of reset and through the idle cycles. A data output named in
  ``GLS_RESET_QUALIFY`` is only checked while its valid is nonzero, because its register is not
  reset and the handshake gives it no meaning without the valid. For the whole block this is
  ``m_axis_tdata_o`` under ``m_axis_tvalid_o``. For ``sw_ingest`` alone it is the payload of the
  sample, issue and event outputs under their valids, and ``acq.rearm_at`` under
  ``acq.rearm_known``. For ``sw_control`` alone it is ``m_axis_tdata_o`` and the channel of the
  report interface's read and release requests under their valids.
* Every flop that the RTL's reset sets leaves reset in the netlist with the value that the RTL
  gives it.

The RTL decides which flops the reset sets. Yosys reads the same sources and defines as synthesis,
flattens them, maps memories to flops so that their words carry names as in the netlist, and
simulates one clock cycle with ``rst_ni`` low from an all-X state, with every other input at X
(``sim -resetn``). It writes every named net to a VCD. A register bit that this leaves known is set
by a reset block of the RTL, because nothing else could make it known. A flop that the RTL leaves
at X is a datapath or pipeline register without reset, and the test lists its register in
``unreset.txt``.

The netlist names each flop after the register it implements (``issue.valid$_SDFF_PN0_``). When
that register is an output of a module that synthesis kept, the script follows the instance's
connection up to the parent, because the flattened RTL names the net only there (an interface
signal such as ``issue.valid`` inside ``u_issue``). Between kept modules synthesis splits such nets
into one net per bit and names each after its bit (``\demod_symbol.symbol[1355]``).

Synthesis renames a few flops, for example when it merges the words of a small array (the FFT
delay lines, the descriptor store's slot flags) or makes a register of its own, and those cannot
be found by name. Such a flop is judged by the RTL register of its name. If the reset sets every
bit of that register to the same value, the flop must leave reset with that value. If the reset
sets no bit of it, the flop may stay unknown. Otherwise, and when the RTL has no register of that
name, the flop must at least be known, although its value then cannot be compared.

Synthesis also re-encodes a state register that it takes for a state machine, after which the
register's bits no longer match the RTL's. In this design that is the report formatter's state,
which the RTL codes in 3 bits and the netlist as 8 one-hot bits with idle in bit 0. The reset test
therefore runs the state machine pass of the flow's first synthesis step again, on the flow's own
checkpoint (``1_1_yosys_canonicalize.rtlil``) after the same preparation, and has it write its
encoding file (``encodings.txt``, one line per old and new code). A re-encoded register passes
only if it leaves reset in exactly the new code of the RTL's reset state, with the bits that the
one-hot decode ignores at 0, because a second hot bit would make two states active at once. The
flow runs the pass again after flattening, and a state machine found only then would not be in
the file, so its flops would be compared bit by bit. In the small build no other register with a
reset has more flops in the netlist than bits in the RTL, apart from merged arrays.

Results
~~~~~~~

The unit runs used the small build's netlist from ``make synth BUILD=small`` on an earlier
revision, with seed 11. The top-level test ran on the whole small build of revision 11fabef, with
seed 11. The reset test ran on the same revision, on the whole small build and on
``sw_ingest``, ``sw_viterbi`` and ``sw_control`` synthesized alone (``make synth BUILD=small
SYN_TOP=<module> NUM_CORES=1`` took 3 to 9 minutes and at most 0.54 GB in Yosys).

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Time
   * - ``make gls-unit-vit BUILD=small``
     - Pass. 48 bursts over 228,247 cycles, every byte and header right, 132.7 Msteps/s
     - 9 min to build, 18 s to run
   * - ``make gls-unit-rs BUILD=small``
     - Pass. 93 reports and 177 codewords (29 beyond t, 730 bytes corrected), every word right
     - 29 min to build, 8 s to run
   * - ``make gls-unit-demod BUILD=small``
     - Pass. Two sets of 8 bursts, one per channel, the second from the bench's edge vectors,
       with every decision error count, timing, frequency and Es/N0 figure within the bench's limits
     - 61 min to build, 22 s to run
   * - ``make gls-unit-fsync BUILD=small``
     - Pass. 264 bursts over 1,298,973 cycles, every TOA, phase and header check within its limit
     - 24 min to build, 4 min to run
   * - ``make gls BUILD=small GLS_TEST=clean``, whole block
     - Pass. Three bursts on channel 2, every report, payload, TOA, frequency and Es/N0 figure
       within the scoreboard's limits, worst report latency 486 cycles, about 500,000 cycles. The
       log and the codewords are identical line for line with those of the RTL under the same
       seed (``make top-clean BUILD=small SEED=11``)
     - 1 h 35 min in all (see below), 6.0 GB at most
   * - ``make gls-reset BUILD=small SYN_TOP=sw_ingest``
     - Pass. Every output known at the end of reset and for 64 idle cycles. Of 4,216 flops, 1,075
       are set by the RTL reset and leave reset with the RTL's value, 3,030 are unknown from X,
       and 3 were renamed by synthesis (the merged words of ``index_tag_q``, which has no reset)
     - 1 min, 0.6 GB
   * - ``make gls-reset BUILD=small SYN_TOP=sw_viterbi``
     - Pass. Every output known at the end of reset and for 64 idle cycles. Of 4,582 flops, 1,482
       are set by the RTL reset and leave reset with the RTL's value, 3,099 are unknown from X,
       and 1 was made by synthesis in the ACS unit and leaves reset known
     - 1 min, 1.1 GB
   * - ``make gls-reset BUILD=small SYN_TOP=sw_control``
     - Pass. Every output known at the end of reset and for 64 idle cycles. Of 11,103 flops, 2,347
       are set by the RTL reset and leave reset with the RTL's value and 7,952 are unknown from X.
       The formatter's state leaves reset as ``00000001``, the one-hot code of its idle state
     - under a minute
   * - ``make gls-reset BUILD=small``, whole block
     - Pass. Every output known at the end of reset and for 64 idle cycles. Of 59,406 flops, 5,627
       are set by the RTL reset and leave reset with the RTL's value, 51,799 are unknown from X
       and 2,359 are named differently from the RTL besides the formatter's state, which leaves
       reset in the code of its idle state. Of those, 109 lie in registers that the reset sets
       alike and match them, 2,238 are merged words of datapath registers without reset, and 12
       are known but cannot be compared (6 merged words of the event counters' kind register,
       whose reset sets only some of it, 3 of ``index_tag_q`` and 3 made by synthesis). The RTL
       has 977 registers without reset
     - 6 to 10 min, 5.4 GB (Icarus compiling the netlist), beside other jobs. The netlist took
       53 min and 1.4 GB in ``make synth BUILD=small``

To see that the test can fail, we applied each fault below to its own copy of the ``sw_control``
netlist and ran the test on the copy (``GLS_NETLIST`` and ``GLS_RESET_DIR`` name the copy and its
folder). Every fault failed the test, two of them only in the flop check.

.. list-table::
   :header-rows: 1

   * - Fault in the copy
     - Output check
     - Flop check
   * - Formatter state bit 0 takes bit 1's next value, so the state leaves reset as ``00000000``
     - Pass
     - Fails on the state, against the idle code ``00000001``
   * - Formatter state bit 1 takes bit 0's next value, so the state leaves reset as ``00000011``
     - Fails, 314 unknown values
     - Fails on the state, against the idle code ``00000001``
   * - ``release_valid_o`` of the formatter holds its own output, so it stays unknown
     - Fails, 130 unknown values
     - Fails on that flop, unknown where the RTL gives 0
   * - ``release_valid_o`` of the formatter takes a constant 1
     - Fails, 65 unknown values
     - Fails on that flop, 1 where the RTL gives 0
   * - A merged word of the descriptor store's slot flags (``used[0][5]``) takes a constant 1
     - Pass
     - Fails on that flop, 1 where the register's reset gives 0 in every bit

Two faults in one copy of the whole block's netlist check the flops behind interface ports. The
demodulator's ``symbol.valid`` took a constant 1 and the issue unit's ``issue.valid`` held its own
output. The flop check reported both under their RTL names (``demod_symbol.valid`` as 1 and
``issue.valid`` as unknown, both 0 in the RTL), and the output check failed with 145 unknown
values in the idle cycles.

The 33 registers without reset in the ingest netlist are the sample, issue and event payloads, the
input and write-back pipeline registers, the acquisition results and the issue unit's collect
registers.

The whole block ran under ``clean`` on a machine shared with several other builds and a layout,
with ``JOBS=3``. The top-level test has no Icarus form, because Icarus does not compile the bench's
classes, constrained randomization and DPI-C. Its four steps took the time and memory below, and only Yosys and Verilator need
more than a gigabyte.

.. list-table::
   :header-rows: 1

   * - Step
     - Time
     - Peak memory
   * - Yosys flattens the cells into the netlist's modules
     - 5 to 8 min
     - 5.9 GB
   * - Verilator writes the model, 629 MB of C++ in 416 files
     - 17 min (10 min of CPU)
     - 6.0 GB
   * - The C++ is compiled at ``-O0``, three files at a time
     - 23 min (17 min of CPU)
     - 1.2 GB
   * - ``clean`` runs, at 175 cycles per second
     - 46 min
     - 0.1 GB

Units not run: acquisition (its bench drives ``sw_acq`` and ``sw_acq_spectrum``, which need
wrappers not yet written), the CORDIC and timing loop benches (synthesis splits their struct ports
by field) and ingest and control, which have no unit bench.


Layout
------

``make pnr BUILD=<build> SYN_TOP=<module>`` runs the flow to its final stage from the same
``config.mk`` and ``constraints.sdc`` and then ``signoff.tcl``. The check loads the routed design
with its extracted parasitics and propagated clocks, and it fails on unrouted nets, any router DRC
violation, negative setup slack at WC or negative hold slack at BC. It also prints the worst and
total negative slack at both corners, the cell count without fill and tap cells, and the
utilization, which is where the figures below come from.

``make pnr BUILD=small`` lays out the whole small build. That is the layout a release runs, but it
needs a machine with much more memory than ours. The router takes about 18 GB for 60,000 ASAP7
cells on a 24 GB machine, and the small build's control unit has 61,522 cells in the synthesis
above. We have therefore laid out blocks alone, each with the block's constraints, port delays,
corners and check. Twenty-one blocks have been tried. Nineteen of them were routed and checked. Every layout
of the UW correlator stopped before the end of detailed routing, and every one of ``sw_acq_step``
stopped before routing.

.. list-table::
   :header-rows: 1

   * - Block
     - Reason
   * - ``sw_uw_correlator``, large build
     - It held the worst setup path of the large build after synthesis when it was chosen (29 ps,
       ``make synth BUILD=large`` on an earlier revision).
   * - ``sw_esn0``
     - It held the demodulator's worst path when it was chosen, from ``flush`` into the first
       stage of the Es/N0 square (40 ps, ``make synth BUILD=large SYN_TOP=sw_demod`` on an earlier
       revision). The demodulator itself has 153,698 cells in the large build of the released RTL.
   * - ``sw_ingest``, small build
     - It is the smallest unit of the small build with RAM macros (20,687 cells in the synthesis
       above, with one ``fakeram7_2048x39`` for the sample rings and 30 ``fakeregfile_32x46`` for
       the loop context), so it exercises macro placement, halos and the macro power grid.
   * - ``sw_esn0_moments``, large build
     - It holds the demodulator's worst path, from the record FIFO head into the Es/N0 moments
       (158 ps when it was chosen, 140 ps in the synthesis above), and it contains the LMS
       equalizer's multipliers.
   * - ``sw_rs_bm`` and ``sw_rs_chien``, large build
     - The Berlekamp-Massey and Chien-Forney units of the RS decoder, built of GF(2^8) multipliers
       that run in parallel. They are the first units of the decoder side laid out, and no later
       change touched them.
   * - ``sw_rs_syndrome``, large build
     - The syndrome unit of the RS decoder, with its syndrome RAM macro, a second unit with a
       macro beside ``sw_ingest``.
   * - ``sw_vit_acs``, large build
     - The 16 ACS lanes with their path metric RAM, the core of the Viterbi decoder, which had
       not been laid out before.
   * - ``sw_farrow``, large build
     - The worst path of the whole-block synthesis before the fix in Results ran into its square.
   * - ``sw_cordic``, large build
     - The demodulator's pipelined derotator. The demodulator has far more than 40,000 cells, so
       it is laid out unit by unit.
   * - ``sw_carrier_loop``, large build
     - A third unit of the demodulator, with the Costas loop, the preamble estimate and the
       carrier follow.
   * - ``sw_acq_step``, large build
     - Acquisition's step pipeline, which decides every step and writes the state RAM, the window
       set and the FFT input buffer (16,925 cells in the synthesis above). It is the first unit of
       acquisition tried alone.
   * - ``sw_uw_peak``, large build
     - The UW peak fit of frame sync, which holds the worst path of the whole-block synthesis.
   * - ``sw_soft_quantizer`` and ``sw_timing_loop``, large build
     - Two small units of the demodulator's back end, the first with the level restart of the
       carrier follow.
   * - ``sw_lock_detector``, ``sw_fsync_header``, ``sw_uw_timing``, ``sw_vit_traceback``,
       ``sw_report_formatter`` and ``sw_rs_writeback``, large build
     - Small units of the demodulator, frame sync, Viterbi decoder, control and RS decoder that had
       not been laid out, each with the block constraints.

``sw_esn0`` takes the Es/N0 moments straight from the issue and registers them itself, so every
path of the unit alone starts at one of its own flops or ends at one, and the ports see only those
registers. ``sw_esn0`` has no parameters, so it is the same in both builds.

A few settings differ per block, and ``config.mk`` sets them from the top module so that ``make
pnr`` stays one flow. The sample ring macro of the ingest unit is 167 um tall, more than the side
of a square core at 40% utilization (143 um), so the core of ``sw_ingest`` alone is twice as tall
as it is wide. That unit is also placed at 25 % utilization with 5 um macro halos (Ingest unit),
and it and ``sw_rs_syndrome`` repair hold to zero margin instead of 20 ps.

Results
~~~~~~~

Each block was run with the command in the table on a copy of the repository. Slack is in
picoseconds with propagated clocks, setup at WC and hold at BC, as ``signoff.tcl`` prints it.
Cells exclude fill and tap cells and include the macros, and area is the placed cell and macro
area. Peak memory and run time were taken with ``/usr/bin/time -v`` around the command, except for
the first and fourth UW correlator runs and the second ingest run, whose figures come from the
flow's own step logs. The machine was shared with other jobs at a load of 30 to 45 on 8 cores,
so the run times are several times what an idle machine needs. Fourteen blocks pass the check with
the port delays against a flop's clock and the ports' driving cell and load: ``sw_esn0``,
``sw_esn0_moments``, ``sw_rs_bm``, ``sw_rs_chien``, ``sw_vit_acs``, ``sw_farrow``, ``sw_cordic``,
``sw_carrier_loop``, ``sw_soft_quantizer``, ``sw_timing_loop``, ``sw_lock_detector``,
``sw_fsync_header``, ``sw_uw_timing`` and ``sw_report_formatter``. ``sw_rs_syndrome`` misses hold
by 2 ps, ``sw_vit_traceback`` and ``sw_rs_writeback`` by 1 ps, and ``sw_uw_peak`` setup by 68 ps.
The three small units of the second group first stopped in clock tree synthesis, when hold repair
to the 20 ps margin reached the resizer's buffer limit (273 to 985 buffers) with 6 to -2 ps left
on paths from their input ports, and their second layouts repair hold to zero. Routing then moved
one register-to-register path of each of the two that fail by a picosecond. The first three UW correlator runs were made before both port changes, and the fourth, with
both, did not finish. A row on an earlier revision holds for the released RTL where it says that
the block has not changed since.

.. list-table::
   :header-rows: 1

   * - Block and command
     - Stage reached
     - Cells
     - Area (um\ :sup:`2`)
     - Utilization
     - Setup WNS / TNS at WC
     - Hold WNS / TNS at BC
     - DRC
     - Peak memory
     - Run time
   * - ``sw_uw_correlator``, RTL before the change below, ``make pnr BUILD=large
       SYN_TOP=sw_uw_correlator NUM_CORES=4``
     - Global routing, setup fails
     - 34,761 (12 macros)
     - 8,630
     - 43%
     - -56 / -1,752
     - 0 / 0
     - not routed
     - 0.95 GB
     - 2 h 35 min to that point
   * - ``sw_uw_correlator``, RTL with the UW frequency estimate's first-half sums, ``make pnr
       BUILD=large SYN_TOP=sw_uw_correlator NUM_CORES=4``
     - Global routing, setup fails. Detailed routing was stopped at 20 % by memory
     - 43,994 (12 macros)
     - 9,408
     - 40%
     - -10.6 / -17.6 after global routing, +2.6 after clock tree synthesis
     - not reported
     - not routed
     - 12.6 GB in detailed routing
     - 2 h 6 min to that point
   * - ``sw_uw_correlator``, sums over two stages, port drive and load, ``make pnr BUILD=large
       SYN_TOP=sw_uw_correlator NUM_CORES=2``
     - Global routing passes. Detailed routing was stopped in its second pass
     - 43,484 after synthesis (12 macros)
     - 10,217
     - 42%
     - 232 / 0 after global routing, 284 / 0 after clock tree synthesis
     - 19 / 0 after global routing
     - not routed
     - 15.5 GB in detailed routing
     - 1 h 16 min to global routing
   * - ``sw_rs_syndrome``, 20 ps hold margin, ``make pnr BUILD=large SYN_TOP=sw_rs_syndrome
       NUM_CORES=2``
     - Clock tree synthesis, hold repair fails
     - not reported (one macro)
     - 4,226, of which 2,816 in the macro
     - 41%
     - not reported
     - -30.9 / -193 at BC after 2,193 hold buffers, on the macro's write data inputs, where the
       repair reached its buffer limit
     - not routed
     - 0.57 GB
     - 18 min
   * - ``sw_rs_syndrome``, hold repaired to zero, revision f83d137 (RS decoder unchanged since),
       ``make pnr BUILD=large SYN_TOP=sw_rs_syndrome NUM_CORES=2``
     - Routed, hold fails
     - 11,572 (10 macros)
     - 4,397
     - 42%
     - 106 / 0
     - -2 / -5
     - 0
     - 5.7 GB (step logs)
     - about 30 min
   * - ``sw_rs_chien``, port drive and load, revision dcf906c (RS decoder unchanged since), ``make
       pnr BUILD=large SYN_TOP=sw_rs_chien NUM_CORES=2``
     - Routed, passes
     - 13,451
     - 1,902
     - 43%
     - 361 / 0
     - 17 / 0
     - 0
     - 4.7 GB (step logs)
     - 40 min
   * - ``sw_rs_bm``, port drive and load, revision dcf906c (RS decoder unchanged since), ``make pnr
       BUILD=large SYN_TOP=sw_rs_bm NUM_CORES=2``
     - Routed, passes
     - 24,328
     - 3,610
     - 44%
     - 381 / 0
     - 16 / 0
     - 0
     - 7.8 GB in detailed routing (step logs)
     - 44 min
   * - ``sw_esn0``, ``make pnr BUILD=large SYN_TOP=sw_esn0 NUM_CORES=2``
     - Routed, passes
     - 6,011
     - 723
     - 47%
     - 20 / 0
     - 16 / 0
     - 0
     - 2.51 GB
     - 42 min from clock tree synthesis
   * - ``sw_esn0``, port delays against a flop's clock, revision 7a70d8a, ``make pnr BUILD=large
       SYN_TOP=sw_esn0 NUM_CORES=2``
     - Routed, setup fails
     - 5,934
     - 719
     - 47%
     - -102 / -777
     - 16 / 0
     - 0
     - 2.2 GB
     - 26 min
   * - ``sw_esn0`` without the hold margin, ``make pnr BUILD=large SYN_TOP=sw_esn0
       NUM_CORES=1``
     - Routed, hold fails
     - 5,647
     - 696
     - 46%
     - 20 / 0
     - -2 / -14
     - 0
     - 1.93 GB
     - 2 h 7 min
   * - ``sw_ingest``, port delays against the ideal edge, ``make pnr BUILD=small
       SYN_TOP=sw_ingest NUM_CORES=2``
     - Clock tree synthesis, hold repair stops
     - 17,969 (21 macros)
     - 8,409
     - 41%
     - 80 / 0 after placement
     - -410 / -769,689
     - not routed
     - 0.80 GB
     - 1 h 16 min
   * - ``sw_ingest``, port delays against a flop's clock, ``make pnr BUILD=small SYN_TOP=sw_ingest
       NUM_CORES=2 JOBS=2``
     - Routed, hold fails. This run went from synthesis to the check in one go. An earlier one
       ran out of memory in detailed routing beside another layout
     - 26,625 (22 macros)
     - 9,220
     - 43%
     - 117 / 0
     - -4 / -19
     - 0
     - 12.4 GB in detailed routing
     - 1 h 40 min with ``NUM_CORES=4``, 1 h 2 min of it in detailed routing
   * - ``sw_esn0``, moments registered in the unit, port drive and load, revision 11fabef, ``make pnr
       BUILD=large SYN_TOP=sw_esn0 NUM_CORES=2``
     - Routed, passes
     - 5,780
     - 730
     - 44%
     - 176 / 0
     - 17 / 0
     - 0
     - 2.2 GB
     - about 1 h, 39 min of it in detailed routing
   * - ``sw_ingest``, port drive and load, revision 11fabef, ``make pnr BUILD=small SYN_TOP=sw_ingest
       NUM_CORES=4 JOBS=2``
     - Global routing, congestion
     - 26,293 (22 macros)
     - 9,198
     - 43%
     - 40.8 / 0 after clock tree synthesis
     - repaired to 0 with 3,103 buffers
     - not routed
     - 1.0 GB in global routing
     - about 1 h 10 min to global routing, 30 to 40 min of it there
   * - ``sw_ingest``, 30 % utilization, revision 11fabef, ``make pnr BUILD=small SYN_TOP=sw_ingest
       NUM_CORES=4 JOBS=2``
     - Global routing, congestion
     - 32,245 (22 macros) after clock tree synthesis
     - 9,398
     - 33%
     - 23.6 / 0 after clock tree synthesis
     - repaired to 0 with 5,294 buffers
     - not routed
     - 1.2 GB
     - 58 min to global routing
   * - ``sw_ingest``, 30 % utilization and 5 um macro halos, revision 11fabef, same command
     - Detailed routing, killed by the kernel for memory at 11.7 GB beside the UW correlator layout
     - 35,887 (22 macros) after global routing
     - 9,512
     - 34%
     - 14.9 / 0 after global routing, no overflow
     - -2.4 after global routing
     - not routed
     - 11.7 GB in detailed routing
     - 1 h 31 min to that point
   * - ``sw_ingest``, 25 % utilization and 5 um macro halos (``config.mk`` now), revision aa1f709
       with 30 context macros, same command
     - Detailed routing, stopped at 20 % of its first pass to free memory for the release runs
     - 36,363 (31 macros) after global routing
     - 10,542
     - 27%
     - 29.7 / 0 after global routing, no overflow
     - 0.12 / 0 after global routing
     - not routed
     - 19.3 GB in detailed routing
     - about 1 h 20 min to that point
   * - ``sw_esn0``, plain and equalized moment sets, port drive and load, revision ecf3108, ``make
       pnr BUILD=large SYN_TOP=sw_esn0 NUM_CORES=2``
     - Routed, passes
     - 10,940
     - 1,415
     - 44%
     - 134 / 0
     - 15 / 0
     - 0
     - 3.7 GB
     - 44 min
   * - ``sw_esn0_moments``, plain and equalized moments, port drive and load, revision ecf3108,
       ``make pnr BUILD=large SYN_TOP=sw_esn0_moments NUM_CORES=2``
     - Routed, passes
     - 23,990
     - 2,973
     - 43%
     - 39 / 0
     - 16 / 0
     - 0
     - 7.0 GB
     - 1 h 46 min
   * - ``sw_vit_acs``, port drive and load, revision df0f3b3 (Viterbi decoder unchanged since),
       ``make pnr BUILD=large SYN_TOP=sw_vit_acs NUM_CORES=2``
     - Routed, passes
     - 13,107 after synthesis (3 macros), 15,761 placed with tap and fill cells
     - 2,859
     - 44%
     - 161 / 0
     - 9 / 0
     - 0
     - 5.7 GB
     - 50 min 23 s
   * - ``sw_farrow``, port drive and load, revision df0f3b3 (Farrow filter unchanged since),
       ``make pnr BUILD=large SYN_TOP=sw_farrow NUM_CORES=2``
     - Routed, passes
     - 26,486 after synthesis
     - 3,379
     - 42%
     - 159 / 0
     - 15 / 0
     - 0
     - 7.7 GB
     - 47 min
   * - ``sw_cordic``, port drive and load, revision df0f3b3 (CORDIC unchanged since), ``make pnr
       BUILD=large SYN_TOP=sw_cordic NUM_CORES=2``
     - Routed, passes
     - 9,112 after synthesis
     - 1,300
     - 43%
     - 401 / 0
     - 15 / 0
     - 0
     - 3.4 GB
     - 15 min
   * - ``sw_carrier_loop``, port drive and load, revision 25baa44, ``make pnr BUILD=large
       SYN_TOP=sw_carrier_loop NUM_CORES=2``
     - Routed, passes
     - 12,567 (11,503 after synthesis)
     - 1,571
     - 44%
     - 28 / 0
     - 17 / 0
     - 0
     - 4.3 GB
     - 21 min
   * - ``sw_uw_peak``, port drive and load, revision 63eceed, ``make pnr BUILD=large
       SYN_TOP=sw_uw_peak NUM_CORES=2``
     - Routed, setup fails
     - 23,365
     - 2,968
     - 44%
     - -68 / -1,401
     - 15 / 0
     - 0
     - 6.7 GB
     - 29 min
   * - ``sw_soft_quantizer``, port drive and load, revision d71a1ef, ``make pnr BUILD=large
       SYN_TOP=sw_soft_quantizer NUM_CORES=2``
     - Routed, passes
     - 4,565
     - 572
     - 42%
     - 352 / 0
     - 16 / 0
     - 0
     - 2.0 GB
     - 7 min
   * - ``sw_timing_loop``, port drive and load, revision d71a1ef, ``make pnr BUILD=large
       SYN_TOP=sw_timing_loop NUM_CORES=2``
     - Routed, passes
     - 1,886
     - 229
     - 46%
     - 293 / 0
     - 19 / 0
     - 0
     - 1.6 GB
     - 4 min
   * - ``sw_lock_detector``, port drive and load, revision 7055b65, ``make pnr BUILD=large
       SYN_TOP=sw_lock_detector NUM_CORES=2``
     - Routed, passes
     - 1,728
     - 211
     - 46%
     - 45 / 0
     - 19 / 0
     - 0
     - 1.4 GB
     - 4 min
   * - ``sw_fsync_header``, port drive and load, revision 7055b65, ``make pnr BUILD=large
       SYN_TOP=sw_fsync_header NUM_CORES=2``
     - Routed, passes
     - 3,242
     - 426
     - 43%
     - 471 / 0
     - 15 / 0
     - 0
     - 1.8 GB
     - 5 min
   * - ``sw_uw_timing``, port drive and load, revision 7055b65, ``make pnr BUILD=large
       SYN_TOP=sw_uw_timing NUM_CORES=2``
     - Routed, passes
     - 3,937
     - 499
     - 44%
     - 153 / 0
     - 16 / 0
     - 0
     - 1.9 GB
     - 6 min
   * - ``sw_vit_traceback``, port drive and load, hold repaired to zero, revision 2aba1cc, ``make pnr BUILD=large
       SYN_TOP=sw_vit_traceback NUM_CORES=2``
     - Routed, hold fails
     - 1,218
     - 168
     - 47%
     - 521 / 0
     - -1 / -1
     - 0
     - 1.3 GB
     - 3 min
   * - ``sw_report_formatter``, port drive and load, hold repaired to zero, revision 2aba1cc, ``make pnr BUILD=large
       SYN_TOP=sw_report_formatter NUM_CORES=2``
     - Routed, passes
     - 4,555
     - 658
     - 42%
     - 418 / 0
     - 0 / 0
     - 0
     - 2.3 GB
     - 10 min
   * - ``sw_rs_writeback``, port drive and load, hold repaired to zero, revision 2aba1cc, ``make pnr BUILD=large
       SYN_TOP=sw_rs_writeback NUM_CORES=2``
     - Routed, hold fails
     - 1,328
     - 217
     - 49%
     - 476 / 0
     - -1 / -1
     - 0
     - 1.4 GB
     - 5 min
   * - ``sw_acq_step``, port drive and load, 25 % utilization, hold repaired to zero, revision
       6bf1ffd, ``make pnr BUILD=large SYN_TOP=sw_acq_step NUM_CORES=2``
     - Clock tree synthesis, stopped when hold repair reached its buffer limit
     - 14,675 after synthesis
     - 3,330 placed
     - 28%
     - no setup violation after placement
     - -41 / -3,617 after 4,525 hold buffers
     - not routed
     - 0.8 GB
     - 6 min

UW correlator
~~~~~~~~~~~~~

The first layout of ``sw_uw_correlator``, on the RTL of an earlier synthesis, failed setup at
WC. The worst slack was -43 ps after placement, -25 ps after clock tree synthesis and -56 ps
after the repair that follows global routing, and every failing endpoint was a partial sum
(``sum_ii``, ``sum_qq``, ``half_i`` or ``half_q``). The path ran from the word index of the window
through the select of the UW pattern bits, a 128-bit vector indexed by slot position, and through
the conditional negation into the 16-term adder tree and the accumulator. We now register the
pattern bits and the skipped slot of the next word along with its index, one cycle ahead of the
sums, so that the select no longer sits in front of the adder trees. The sums and their timing
are unchanged. ``make unit-fsync BUILD=small SEED=11`` (264 bursts), ``make top-clean`` and ``make
top-rotation`` pass with it. The synthesis results above include this change.

The second layout, with the change, had a worst setup slack at WC of +41 ps after placement,
against -43 ps before. Clock tree synthesis left no setup violation, and after the repair that
follows global routing the worst setup slack was +1 ps with hold met. The margin is thin, and the
layout had not finished detailed routing when these figures were taken, so it has no row.

The third layout runs on the RTL that carries the UW frequency estimate, whose first-half sums
add four adder trees per phase. Clock tree synthesis left +2.6 ps of setup slack, and after global
routing the worst setup slack at WC was -10.6 ps (TNS -17.6 ps) on a path from the registered
slot mask (``slot_keep``) through a first-half adder tree into ``first_hi``. Detailed routing
reached 12.6 GB while synthesis of the large build ran beside it, and we stopped it at 20 % to
keep the machine alive.

Every correlation sum now spans two registered stages. The 32 terms that a word adds to a metric
(both rails) are summed in groups of eight into four registered partials, and the next cycle adds
the partials to the running sum, or for the last word into the metric register. The two rails of a
metric share one running sum, which starts from the current symbol's terms. The split adds no cycle
to the metrics' latency, so ``sw_frame_sync`` sees no change at the interface, and ``make
unit-fsync`` in both builds and the top-level tests ``clean``, ``rotation``, ``late_window``,
``toa_rms`` and ``identity`` pass on it. Synthesized alone with ``make synth BUILD=large
SYN_TOP=sw_uw_correlator`` on that revision the unit had 43,484 cells and 9,689 um\ :sup:`2`, and
its worst setup slack at WC was 519 ps, from a group partial into a running sum (depth 21). The
same command on the RTL before the split gives 43,994 cells, 9,614 um\ :sup:`2` and 159 ps, from a
window word through a first-half adder tree into ``first_hi`` (depth 29).

The fourth layout runs on this RTL, with the port delays against a flop's clock and the ports'
driving cell and load. It had 285 ps of setup slack at WC after placement and 284 ps after clock
tree synthesis, where hold repair added 5,044 buffers on 2,599 endpoints, the worst of them at the
window macros' data inputs. Global routing left no overflow, and after it the worst setup slack at
WC was 232 ps with no negative slack, on the quantizer's shift into ``current_i`` rather than an
adder tree. The worst hold slack at BC was 19 ps, from a window word register into a window macro.
Detailed routing reached 15.5 GB, and its first pass left 10,386 violations for the repair passes.
It was stopped by a termination signal in the second pass, at 60 %, while the shared machine was
short of memory. The layout therefore did not finish, and the routed check has not run on it.

Es/N0 path
~~~~~~~~~~

With the port delays against the ideal edge ``sw_esn0`` routed with no DRC violation and met setup
at WC by 20 ps, on the path from the ``abs_i`` port into the first stage of the square. Its first
layout failed hold at BC by 2 ps on short register-to-register paths behind the square, the worst
from its product register into ``signal_power``. The flow repairs hold on estimated parasitics, and
the routed extraction moved those paths past the limit. ``config.mk`` now asks for a 20 ps hold
margin (``HOLD_SLACK_MARGIN``) in every layout except those of ``sw_ingest`` and
``sw_rs_syndrome``, and with it the block passes with 16 ps of hold slack at BC and the same 20 ps
of setup slack at WC. That run started from the placed design of the first one, because synthesis,
floorplan and placement do not read the margin, so its run time covers clock tree synthesis to the
check.

With the port delays against a flop's clock arrival the path from ``abs_i`` through the square's
first stage failed by 102 ps, because the 30 % input budget left too little of the period. The
unit now registers its moments on the issue, one cycle before the demodulator's own context
register has them, so the Es/N0 result still comes 7 cycles after that register. With this and
the ports' driving cell and load the block routed with no DRC violation on revision 11fabef and
passed with 176 ps of setup slack at WC and 17 ps of hold slack at BC, the worst setup path then
from ``mean_held`` into the square's high product. On revision ecf3108, with the plain and
equalized moment sets, it passes with 134 ps of setup slack and 15 ps of hold slack.

Ingest unit
~~~~~~~~~~~

The first run of ``sw_ingest`` stopped in the floorplan, because the sample ring macro did not fit
the square core. The second run, with the tall core, placed the unit with 80 ps of setup slack
and exercised the macro placement, halos and the macro power grid, but it failed in clock tree
synthesis. Hold repair found 3,323 endpoints with violations at BC, the worst -410 ps, and stopped
at the resizer's buffer limit after 4,819 hold buffers. The worst path runs from the write-back
port (``writeback.ctx``) through an input buffer straight into the data input of a loop context
macro. The data arrives at 120 ps, 87 ps of it the minimum input delay, while the macro clock
arrives at 315 ps, the last 119 ps on a leaf wire that serves a cluster of four macros. Most other
failing endpoints are registers fed from ports.

The port delays were then measured from the ideal clock edge, while after clock tree synthesis
the clock reaches our registers 150 to 300 ps later, so every path from a port needed that much
extra delay to meet hold. The UW correlator and ``sw_esn0`` needed 5,185 and 275 hold buffers for
the same reason. In the whole block the far side sits on the same tree and this cancels, so the
port delays now follow a flop's clock arrival (Constraints). We did not put a register between
the write-back port and the context macros. The same layout has register-to-macro paths with the
same hold problem, from the ring write data register into the sample ring macro, so a register
there would move the violation rather than remove it.

Once the port delays followed the tree, most of what remained was skew between the macro clock
and the register clock. With four macros to a leaf within 333 um, the macro clock arrived at the
context macros about 150 ps after the registers at BC (405 ps against 255 ps), and each macro
input also needs 50 ps of macro hold time beside the 50 ps of uncertainty. Clusters of at most two
macros within 60 um (``CTS_ARGS`` in ``config.mk``) moved the worst port-to-macro hold slack at
BC before repair from -137 to -89 ps. Hold repair to the block's 20 ps margin still stopped at the
resizer's buffer limit (5,307 buffers), because about 2,500 endpoints sit between 0 and 5 ps of
hold slack and each takes a buffer before the macro inputs are reached. The ingest layout
therefore repairs hold to zero margin. Its clock tree synthesis then fixed all 1,165 hold
endpoints with 3,453 buffers, with 122 ps of setup slack left at WC, and global routing left no
overflow and needed 3 more hold buffers.

Detailed routing then finished with no DRC violation, and the routed check met setup at WC by
117 ps but failed hold at BC by 4 ps (TNS -19 ps). The worst path is a plain register-to-register
transfer in the input stage (``input_sample_q`` to ``port_wdata_q``), 51 ps of flop and wire
against the 50 ps of uncertainty and 9 ps of hold time, which the repair on estimated parasitics
had left at zero. A hold repair after routing, or a small margin only for register-to-register
paths, would remove it.

With the ports' driving cell and load, on revision 11fabef, the block no longer routed. Clock tree
synthesis left 40.8 ps of setup slack at WC, and hold repair to zero margin fixed 841 endpoints
with 3,103 buffers, but global routing then ended with congestion (65 overflows, 21 % average
usage). A second global routing with ``ROUTING_LAYER_ADJUSTMENT=0.4`` gave the same capacity and
overflow, so the adjustment did not reach the platform's layer settings.

The overflow sits in the corner of the core where the context macros stand. Alone, the unit brings
both context ports to the die edge, and their nets and the hold buffers in front of the macro
inputs must pass through the 4 um channels between the macros. At 30 % utilization the overflow
grew (835), while 5 um halos at 30 % and then at 25 % routed globally with no overflow and no setup
or hold violation after the repair that follows global routing. ``config.mk`` now sets 25 % and
5 um halos for this unit. Detailed routing of the second of those runs, on revision aa1f709 with
30 context macros, took 19.3 GB at 20 % of its first pass, which this 24 GB machine cannot give
beside other work, and we stopped it. The first was killed by the kernel at 11.7 GB beside another
layout. So the block has no routed check yet, and the miss stays among the known issues.

Demodulator, Viterbi and acquisition units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sw_vit_acs``, ``sw_farrow`` and ``sw_cordic`` were laid out on revision df0f3b3, and none of the
three has changed since, so their results hold for the released RTL. All three route with no DRC
violation and pass. The ACS lanes keep 161 ps of setup slack at WC and 9 ps of hold slack at BC
(68 ps at WC). The Farrow filter, whose square held the worst path of the synthesis before the fix
described in Results, passes with 159 ps of setup slack, and the CORDIC with 401 ps.

``sw_carrier_loop`` routes with no DRC violation and passes, with 28 ps of setup slack at WC and
17 ps of hold slack at BC, on revision 25baa44. Its first layout missed setup by 8 ps on the path
from the ``freq_i`` input port, 522 ps after the reference flop's clock (the constraints' 30 %
input delay), through the loop filter's saturating add into the ``freq_o`` register. The add now
takes its overflow from the sum's top bits, where it had compared the sum with both limits.

``sw_uw_peak`` routes with no DRC violation and meets hold at BC by 15 ps, but misses setup at WC
by 68 ps on its second attempt. The first, on d114466, missed by 102 ps (TNS -4,078 ps)
on the path from the ``peak_half`` input port through the operand select into the first stage of
an in-phase product of the fit. The candidate's phase, half and sign are now registered inside
the unit, and the worst path runs from the ``symbol_history`` input port, 522 ps after the
reference flop's clock, through the select into the same multiplier stage, which alone takes
about 720 ps. In the whole block that input is the frame sync's ``early`` register, and the
whole-block synthesis of the released RTL times the UW peak fit with +140 ps (large) and +106 ps
(small) before placement. Registering the selected
operands would take a cycle that the visit's schedule does not have before the decision at
t = 9, and a multiplier split into three partial products would shorten the first stage at the
cost of the second in every multiplier of the design. The miss stays among the known issues.

``sw_acq_step`` alone brings 4,341 port bits to the die edge, which need a perimeter of 416.74 um.
At 40 % utilization the die has 354.81 um and the first layout stopped in I/O placement, so the
unit is now placed at 25 %. It then places with no setup violation, but after clock tree
synthesis 2,689 endpoints miss hold at BC, the worst by 81 ps, nearly all of them the write data
of the state RAM macros. Hold repair, with the 20 ps margin and again with none, stopped at its
buffer limit after 4,525 buffers with -41 ps left on one write data pin, so there is no routed
result. It is the same macro hold problem as in ``sw_ingest`` and ``sw_rs_syndrome``, and larger
here because every state write comes straight from the unit's flops. This is the third attempt,
and the miss stays among the known issues.

Not run
~~~~~~~

The whole small build has not been laid out, and neither have the units not listed above, among
them the whole of acquisition, frame sync, the Viterbi decoder and control.
