Implementation
==============

Wallowa-RX is synthesized and laid out on IHP SG13G2 at 80 MHz (12.5 ns).
The whole design is synthesized and timed at the slow corner.
Because ``wr_top`` synthesizes to 413,351 cells, past the 40,000 cells up to which a block is laid out whole, the release layout runs unit by unit: each of the twelve units is placed and routed on its own, at full size, from the same layout configuration (``syn/config.mk``) and the same constraints (``syn/wr_top.sdc``).
No unit needed a reduced size.
``wr_top`` was also laid out whole, as a check of the paths between units that the unit runs only budget.
The routed netlist of every unit is proved equal to its RTL, and the synthesized netlist of ``wr_top`` runs two top-level tests and a reset check from unknown state.
The routed netlist of ``wr_top`` passes the reset check and ``top_registers``. The ``wr_ingress`` layout passes the kit's LVS and fails only the density rules of its DRC.
The RTL with two-antenna combining synthesizes to 627,959 cells. Every unit has been laid out and proved equal to its RTL, ``wr_trk`` through its synthesized netlist, and ``wr_top`` has been laid out whole with positive setup and hold slack at both corners (next section).
The present RTL, with the register decode, commit handshake and PPS fixes, has been laid out whole with positive setup and hold slack at both corners and proved equal to its RTL through the synthesized netlist, and every unit that it or the frequency memory changed has been laid out and proved equal to its RTL (section Register decode, commit handshake and PPS reset).
The tools behind each make target are listed in ``tools/README.rst``.

Tracker and combining fixes
---------------------------

The fixes that followed release 1.1 changed the RTL of ``wr_trk`` (the slip loop's leak and dead band, the learned transition losses, the combiner's weight scaling and longer magnitude average), ``wr_fft`` (lane shifts without the peak bins, kept hits within one lane set), ``wr_ddc`` (the presence count of antenna B), ``wr_acqbuf`` (lane 0's scale at a change of antenna, B's presence over every slot of a hop) and ``wr_regs`` (the smallest stored POWER_LOG2).
``make synth`` on commit 14b7554 gives 646,137 cells, 102,042 of them registers, against 627,959 on the release 1.1 RTL, and a timing estimate of +0.06 ns at the slow corner, the same as before.
The latest path of the estimate runs inside the AGC of antenna B's front end, which did not change.
The layouts and proofs of these five units under Two-antenna combining belong to the release 1.1 RTL (commit eff7d36). The next two sections give the layouts and proofs of all five on later RTL.

Tracker reorganisation and frequency memory
-------------------------------------------

``wr_trk`` was reorganised and changed again after the fixes above: the combiner's state in six word pairs of one memory, lane 1's late and boundary sums sharing one field, the file split in three, the unread flops of the Es/N0 product removed, the moments weighted about 1 / (count + 1), the carrier loop narrowed in FRAME and the rotated samples rounded to nearest.
On commit 4e9f27e, whose ``wr_trk`` is that of this tree, ``make pnr DESIGN=wr_trk DESIGN_LIST=syn/blocks/wr_trk.f NPROC=2`` passed the layout check in 483 s with synthesis, on a machine shared with test runs.

.. list-table:: ``wr_trk`` after the reorganisation, against the layout of the release 1.1 RTL
   :header-rows: 1
   :widths: 28 24 24

   * - Figure
     - Commit 4e9f27e
     - Release 1.1 (eff7d36)
   * - Cells, registers
     - 220,679, 27,838
     - 190,064, 24,586
   * - SRAM macros
     - 13 (12 of 256 x 32, one of 512 x 32)
     - 27
   * - Die, utilization
     - 11.42 mm^2, 0.42
     - 13.64 mm^2, 0.42
   * - Setup and hold slack of the layout flow
     - +1.92 ns, +0.107 ns
     - +2.01 ns, +0.118 ns
   * - Open timer, slow corner setup and hold
     - +1.46 ns, +0.04 ns
     - (next sections)
   * - Open timer, fast corner setup and hold
     - +6.39 ns, +0.09 ns
     - (next sections)
   * - Route overflow, unrouted nets, router DRC errors, antenna violations
     - 0, 0, 0, 0
     - 0, 0, 0, 0

Synthesis of ``wr_trk`` on commit 255ba97, before the reorganisation, gave 200,171 cells and 32 macros, because the combiner's word had grown to 130 bits and taken five macros of its own.
The reorganisation keeps the 108-bit combiner word in flops, which adds most of the 3,900 registers, and halves the macros.
``make equiv DESIGN=wr_trk DESIGN_LIST=syn/blocks/wr_trk.f NPROC=3 EQUIV_WALL_S=5400 EQUIV_THROUGH_SYNTH=1 EQUIV_NETLIST=build/pnr/wr_trk/results/ihp-sg13g2/wr_trk/base/6_final.v`` proved the routed netlist equal to the RTL through the synthesized netlist, in 78 s for the RTL against the synthesized netlist and 10 s for the synthesized netlist against the routed one.
The slow-corner hold slack of +0.04 ns is the smallest of any unit layout so far.

The frequency memory added ``wr_node`` and changed ``wr_fft``, ``wr_acqbuf``, ``wr_ctx`` and ``wr_regs``.
Synthesis of ``wr_node`` alone gives 3,078 cells, 316 of them registers, and one 256 x 64 macro, with a timing estimate of +0.10 ns on the path from ``now_time`` through the age compare, which the layout of ``wr_node`` in the next section meets with 1.97 ns to spare at the slow corner, and ``wr_regs`` 35,964 cells with +0.28 ns.
The settings RAM of ``wr_ctx`` now holds 4,832 bits, past the wrapper's flop limit, so it becomes a two-port macro.
The layouts and proofs of these six units, and of the whole block, are in the next section, on the RTL that followed.
``make synth`` of the whole block on commit 52f11d7, with the RTL of the frequency memory, gives 677,873 cells, 108,539 of them registers, against 646,137 before the reorganisation and the frequency memory, and a timing estimate of +0.39 ns at the slow corner, on a path in the lane 1 squares of ``wr_tsrch``.

Register decode, commit handshake and PPS reset
-----------------------------------------------

After the frequency memory, the host interface between ``wr_regs`` and ``wr_ctx`` gained ``commit_ready`` (commit 7874466), and both units were then mended.
``wr_regs`` decodes every register from the word address, so ``paddr[1:0]`` are ignored, resets the PPS synchronizer and its previous level high, so that a ``pps`` held high across a reset gives no event, and holds a COMMIT write until ``commit_ready``.
``wr_ctx`` drives ``commit_ready`` low while a commit mailbox is full or an abort waits for its slot for the ABORTED record, so a COMMIT is never merged into an earlier one, and its commit walk serves every full mailbox before an abort whose slot has freed.
The final RTL of these fixes is that of commit 0f23431 (the RTL of commit 19dbd2c), and the figures that count are those of its runs.
Commit b23feb6 held an earlier ``wr_ctx``, whose walk could serve a freed abort between two mailboxes, and was laid out and proved first. Its runs are kept below, each marked with its commit, and the RTL of the other units is the same on both.
Synthesis, layouts and proofs used ``NPROC=3``, and the netlist runs ``NPROC=2``, on four of the eight cores of a machine shared with test runs, at a load average of 5 to 12.
Run times are wall-clock times.

Synthesis and reset check
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``make synth`` on ``wr_top``, slow corner
   :header-rows: 1
   :widths: 22 26 26 26

   * - Figure
     - Commit 7874466
     - Commit b23feb6
     - Commit 0f23431 (final)
   * - Cells
     - 678,071
     - 676,146
     - 675,894
   * - Registers
     - 108,539
     - 108,539
     - 108,540
   * - SRAM macros
     - 80
     - 80
     - 80
   * - Area
     - 25.40 mm^2
     - 25.38 mm^2
     - 25.40 mm^2 (macros 14.82 mm^2, standard cells 10.58 mm^2)
   * - Worst setup slack, by the synthesis estimate of the layout
     - +0.07 ns, from ``u_trk.u_sample.s4_symbol[214]`` to ``u_trk.u_join.u_weigh.prompt_low[1][2][29]``
     - +0.27 ns, from ``u_trk.u_sample.s4_symbol[209]`` to ``u_trk.u_join.u_weigh.edge_low[0][0][28]``
     - +0.30 ns, from ``u_trk.u_sample.u_rotator.u_mult_qs.product[1]`` to ``u_trk.u_join.u_weigh.prompt_high[0][3][28]``
   * - Run time
     - 84 s
     - 134 s
     - 95 s

The reset check now drives antenna B's stream like antenna A's.
Both streams offer one sample in the first cycle after ``rst_n`` rises, and the check fails unless both samples are taken in that cycle.
``s_axis_b_tready`` is one of the control outputs that must stay known, and every port of ``wr_top`` is connected (Verilator's ``-Wall`` finds no missing pin in the testbench).

.. list-table:: Reset check (``make gls-reset``)
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - Netlist of 7874466, check at commit e78910a
     - PASS in 2 s. Both samples were taken in the first cycle after reset, and every control output, ``s_axis_b_tready`` included, was known for the 4,000 cycles that followed.
   * - Netlist of b23feb6
     - PASS in 2 s, with the same outputs.
   * - Netlist of 0f23431
     - PASS in 2 s, with the same outputs.
   * - The RTL of 7874466, the same testbench (``rtl/wr_top.f``)
     - PASS.
   * - Netlist of 7874466 with ``RESET_CYCLES=0``
     - FAIL, as it must: without the reset ``m_axi_awvalid``, ``m_axi_wvalid`` and the interrupts stay unknown.

Units
~~~~~

Every unit that the tracker fixes, the frequency memory or these fixes changed, and that had not been laid out since, was laid out with ``make pnr DESIGN=wr_<unit> DESIGN_LIST=syn/blocks/wr_<unit>.f NPROC=3``, timed at both corners with ``syn/report_corners.tcl`` and proved equal to its RTL with ``make equiv`` on the routed netlist.
``wr_node``, ``wr_acqbuf`` and ``wr_ddc`` were run on commit 9464dbf, ``wr_regs`` on commit 8404961 and ``wr_fft`` on b23feb6. The RTL of these five is that of the final commit.
``wr_ctx`` was run on b23feb6 and again on 0f23431.
The first layout of ``wr_node`` stopped at the floorplan, because its 256 x 64 macro is 784 um wide and the square core of 40 % utilization is 576 um wide.
``syn/config.mk`` therefore gives ``wr_node`` a core aspect ratio of 0.4, and the second layout passed.
Cells and registers are those of the unit's own synthesis, slack is the worst over both corners as ``make pnr`` reports it, and run times include synthesis.

.. list-table:: Unit layouts (``make pnr``)
   :header-rows: 1
   :widths: 13 10 9 8 10 8 10 10 10 12

   * - Unit
     - Cells
     - Registers
     - Macros
     - Die (mm^2)
     - Utilization
     - Setup slack (ns)
     - Hold slack (ns)
     - DRC, antenna, unrouted
     - Run time (s)
   * - ``wr_node``
     - 3,078
     - 316
     - 1
     - 0.38
     - 0.43
     - 2.13
     - 0.183
     - 0, 0, 0
     - 42
   * - ``wr_acqbuf``
     - 20,909
     - 4,709
     - 24
     - 16.71
     - 0.40
     - 1.77
     - 0.184
     - 0, 0, 0
     - 133
   * - ``wr_regs``
     - 36,117
     - 6,453
     - 0
     - 1.55
     - 0.44
     - 1.30
     - 0.198
     - 0, 0, 0
     - 101
   * - ``wr_ddc``
     - 41,927
     - 5,260
     - 6
     - 4.66
     - 0.41
     - 4.01
     - 0.167
     - 0, 0, 0
     - 125
   * - ``wr_ctx``
     - 45,721
     - 9,440
     - 9
     - 3.81
     - 0.43
     - 2.23
     - 0.172
     - 0, 0, 0
     - 156
   * - ``wr_ctx`` (b23feb6)
     - 45,700
     - 9,440
     - 9
     - 3.80
     - 0.43
     - 2.01
     - 0.163
     - 0, 0, 0
     - 195
   * - ``wr_fft``
     - 103,773
     - 16,737
     - 4
     - 6.84
     - 0.42
     - 2.10
     - 0.115
     - 0, 0, 0
     - 142

``wr_ctx`` has fewer cells and registers than on the combining RTL (56,484 and 11,588), because its settings RAM is now a two-port macro.
``wr_regs`` has grown from 24,574 cells to 36,117 with the registers of the frequency memory, and ``wr_fft`` from 90,420 to 103,773.

.. list-table:: Slack by corner (``syn/report_corners.tcl``), in ns
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Unit
     - Slow setup
     - Slow hold
     - Fast setup
     - Fast hold
     - Latest endpoint, slow corner
   * - ``wr_node``
     - 1.97
     - 0.18
     - 4.53
     - 0.20
     - ``host.read_fresh`` (output)
   * - ``wr_acqbuf``
     - 1.75
     - 0.43
     - 6.60
     - 0.18
     - ``windows.rd_data_lane1[17]``
   * - ``wr_regs``
     - 0.93
     - 0.28
     - 4.18
     - 0.19
     - ``u_timebase.timebase[63]``
   * - ``wr_ddc``
     - 3.75
     - 0.29
     - 5.41
     - 0.15
     - ``u_gain_b.base_gain[5]``
   * - ``wr_ctx``
     - 1.93
     - 0.31
     - 4.72
     - 0.15
     - ``u_core.u_result.s3_token[118]``
   * - ``wr_ctx`` (b23feb6)
     - 1.87
     - 0.34
     - 4.71
     - 0.14
     - ``late_result`` (output)
   * - ``wr_fft``
     - 1.97
     - 0.03
     - 6.58
     - 0.18
     - ``u_engine.g_lane[1].u_lane.u_butterfly.difference_re[15]``

The slow-corner setup slack of ``wr_regs``, 0.93 ns at the top bit of the timebase increment, is the smallest of any unit layout so far, and the slow-corner hold slack of ``wr_fft`` (0.03 ns) equals that of ``wr_acqbuf`` on the combining RTL, the smallest so far.

.. list-table:: Equivalence of the routed netlists (``make equiv``, single job)
   :header-rows: 1
   :widths: 40 60

   * - Unit
     - Result
   * - ``wr_node``
     - Equal, 1 s
   * - ``wr_acqbuf``
     - Equal, 6 s
   * - ``wr_regs``
     - Equal, 9 s
   * - ``wr_ddc``
     - Equal, 59 s
   * - ``wr_ctx``
     - Equal, 50 s
   * - ``wr_ctx`` (b23feb6)
     - Equal, 56 s
   * - ``wr_fft``
     - Equal, 118 s

Whole block
~~~~~~~~~~~

``make -o synth pnr NPROC=3`` laid out the netlist of each commit in the synthesis table and passed every item of the layout check on its first run, in 1,129 s on 0f23431 and 1,355 s on b23feb6, without synthesis and with the merge of the GDS.
The hold margin is the 0.3 ns that ``syn/config.mk`` gives the whole block.

.. list-table:: Layout of ``wr_top`` (``make pnr``), slack over both corners
   :header-rows: 1
   :widths: 22 26 26 26

   * - Figure
     - Combining (eff7d36)
     - Commit b23feb6
     - Commit 0f23431 (final)
   * - Die
     - 64.01 mm^2, utilization 0.43
     - 63.95 mm^2, utilization 0.43
     - 63.99 mm^2, utilization 0.43
   * - Worst setup slack
     - +0.97 ns
     - +0.67 ns at the slow corner, from ``paddr[9]`` to ``prdata[17]``
     - +0.49 ns at the slow corner, from ``u_trk.s5_ctx[82]`` to ``u_trk.u_normalise.u_gain.u_mult_amp.partial_low[19]``
   * - Worst hold slack
     - +0.187 ns
     - +0.125 ns at the fast corner, into the output RAM of ``wr_chan``
     - +0.146 ns at the fast corner, from ``u_ddc.u_chain.stage_input[20]`` into the line RAM of ``wr_ddc``
   * - Slack by corner (``syn/report_corners.tcl``)
     - Setup 0.68 ns slow and 4.15 ns fast, hold 0.17 ns slow and 0.11 ns fast
     - Setup 0.41 ns slow and 3.92 ns fast, hold 0.04 ns slow and 0.04 ns fast
     - Setup 0.29 ns slow and 3.88 ns fast, hold 0.13 ns slow and 0.08 ns fast
   * - Global route overflow
     - 0
     - 0
     - 0
   * - Router DRC errors, antenna violations, unrouted nets
     - 0, 0, 0
     - 0, 0, 0
     - 0, 0, 0
   * - Standard cells without fill
     - 800,735
     - 865,586
     - 855,411
   * - Buffers and inverters of timing repair
     - 145,046 and 47,321
     - 165,243 and 47,944
     - 154,029 and 48,434
   * - Hold buffers after clock tree synthesis and after global routing
     - 92,141 and 3,284
     - 98,598 and 4,691
     - 97,538 and 4,583
   * - Run time
     - 7,182 s
     - 1,355 s
     - 1,129 s

The clock tree of the final layout reaches 108,260 sinks.
Detailed routing took 168 s, and the final report peaked at 9.8 GB.

The open timer (``DESIGN=wr_top sta -no_init -exit syn/report_corners.tcl``, 432 s and about 7 GB) times the final layout with less slack than the router's own timing.
At the slow corner its latest endpoints are ``u_trk.u_normalise.u_gain.u_mult_amp.partial_low[19]`` (0.29 ns), a shadow register of ``wr_regs`` (``u_regs.shadow_search_word[21][4]``, 0.37 ns) and ``prdata[8]`` (0.44 ns, the combinational APB read).
Its earliest endpoint at both corners is ``A_ADDR[6]`` of a macro of the low bank of ``wr_fsync``, reached from ``u_vit.u_acs.words_requested[6]`` in ``wr_vit``, a path between units that only the whole-block layout times (0.13 ns slow, against a hold time of 0.71 ns, and 0.08 ns fast).
It left out 70 antenna diodes that the parasitics name but the routed netlist does not hold.
On the layout of b23feb6 the open timer found its earliest endpoints at address inputs of two-port SRAM macros: ``A_ADDR[6]`` of the output RAM of ``wr_chan`` at the slow corner (0.04 ns, against a hold time of 0.78 ns) and ``A_ADDR[1]`` and ``B_ADDR[1]`` of the estimates RAM of the combiner in ``wr_trk`` at the fast corner (0.04 ns).

``make equiv NPROC=3 EQUIV_WALL_S=3600 EQUIV_THROUGH_SYNTH=1 EQUIV_NETLIST=build/pnr/wr_top/results/ihp-sg13g2/wr_top/base/6_final.v`` proved the routed ``wr_top`` equal to its RTL through the synthesized netlist, in 530 s on 0f23431 and 574 s on b23feb6, reference included.
These are the first proofs of the whole block.
The single job, which compares the routed netlist with the RTL directly and had no answer on the release layout, was not run on these layouts.

.. list-table:: Proof of the routed ``wr_top`` (``make equiv`` with ``EQUIV_THROUGH_SYNTH=1``)
   :header-rows: 1
   :widths: 28 12 12 12 12 24

   * - Job
     - Result
     - Wall time (s)
     - Processor time (s)
     - Peak memory (GB)
     - Registers (first design, second)
   * - RTL against the synthesized netlist, 0f23431
     - Equal
     - 494
     - 889
     - 9.3
     - 116,239, 108,544
   * - Synthesized against the routed netlist, 0f23431
     - Equal
     - 31
     - 58
     - 2.0
     - 108,544, 108,143
   * - RTL against the synthesized netlist, b23feb6
     - Equal
     - 544
     - 805
     - 9.1
     - 116,239, 108,543
   * - Synthesized against the routed netlist, b23feb6
     - Equal
     - 25
     - 50
     - 2.0
     - 108,543, 108,133

Register counts are the state bits that each job reads, the four clock gates included.
The floorplan step of the final layout removed 1,393 cells that drive nothing, and its routed netlist holds 401 flip-flops fewer than the synthesized one.

Netlist runs
~~~~~~~~~~~~

The first run of ``top_registers`` on the final routed netlist stopped at cycle 1, inside the reset, where the collision check of the two-port SRAM model found both ports of five macros of the lane RAM of ``wr_trk`` writing one word.
The flip-flops that drive those ports start from random values and are set by the reset only after its first edges.
The checker of the RAM wrapper in the RTL skips the first four cycles after power-up for that reason, and the model of ``dv/common/cell_models`` now skips them too (commit ce74510).

.. list-table:: Netlist runs
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``make gls-reset``, 0f23431 and b23feb6
     - PASS in 2 s on each (under Synthesis and reset check).
   * - ``make gls-routed NPROC=2 GLS_ROUTED_TIMEOUT=7200`` on 0f23431, reset check
     - PASS. Both samples were taken in the first cycle after reset, every control output was known for the 4,000 cycles after reset, and the EPOCH read was known, as on the synthesized netlist.
   * - The same, ``top_registers``
     - FAIL at cycle 1, inside the reset, by the collision check of the SRAM model (above). The case stopped at cycle 5.
   * - The same on ce74510, with the model's power-up window, reset check
     - PASS in 23 s, with the same outputs.
   * - The same, ``top_registers``
     - PASS, 5,520,681 cycles in 1,996 s (2,770 cycles/s), after a build of about 55 s. Every register read its reset value after power-up (506 registers), the three commits were adopted, the slowest 7.999 ms after its COMMIT, and the case wrote no record and met no AXI error.
   * - ``top_registers`` on the synthesized netlist of 0f23431, on commit 7ef490f with the same model (command under Commands, ``top_registers_TIMEOUT=4200 NPROC=2``)
     - PASS, 5,520,681 cycles in 1,731 s. Its event, record and coverage lines equal those of the run on the routed netlist line for line.
   * - ``make gls-routed NPROC=2 GLS_ROUTED_CASE=top_axi_error GLS_ROUTED_TIMEOUT=4800 GLS_ROUTED_DIR=build/gls_routed_axi`` on 7ef490f, with the same model
     - The reset check passed in 25 s. ``top_axi_error`` passed, 8,400,440 cycles in 3,017 s (2,780 cycles/s), after a build of about 70 s: 18 AXI bursts with 3 error responses, 15 ABORTED records, a ring halted by the error, and no record missed. Its lines were not compared with a run of the RTL.
   * - ``make gls-routed NPROC=2 GLS_ROUTED_TIMEOUT=9000`` on b23feb6, reset check
     - PASS in 13 s, with the same outputs.
   * - The same, ``top_registers``
     - PASS, 5,520,681 cycles in 2,051 s (2,690 cycles/s), after a build of about 50 s. Every register read its reset value after power-up (506 registers), the three commits were adopted, the slowest 7.999 ms after its COMMIT, and the case wrote no record and met no AXI error.
   * - ``make gls-routed NPROC=2 GLS_ROUTED_CASE=top_axi_error GLS_ROUTED_TIMEOUT=7200 GLS_ROUTED_DIR=build/gls_routed_axi`` on b23feb6
     - The reset check passed in 12 s. ``top_axi_error`` was stopped after 11 minutes, at about 0.8 million of its 8.0 million cycles and with no error by then, to free the cores for the final RTL.
   * - ``top_registers`` on the synthesized netlist of b23feb6 (command under Commands, ``top_registers_TIMEOUT=6000``)
     - Stopped after 10 minutes, at about 0.65 million of its 5.5 million cycles and with no error by then, for the same reason.

Not run on this RTL
~~~~~~~~~~~~~~~~~~~

* The single job of ``make equiv`` on the routed ``wr_top``, which compares it with the RTL directly.
* Layouts of ``wr_ingress``, ``wr_ingress_b``, ``wr_dma``, ``wr_vit``, ``wr_fsync``, ``wr_tsrch`` and ``wr_chan``, whose own files have not changed since their layouts on the combining RTL (commit eff7d36), except two property files of ``wr_chan`` that only the simulation build reads. The shared package that they read has gained the fields of the frequency memory. ``wr_trk`` was laid out on commit 4e9f27e, and of the files of its list only ``wr_host_if.sv``, which it does not use, has changed since.
* Top-level cases other than ``top_registers`` on the synthesized netlist, and top-level cases longer than ``top_axi_error`` on any netlist.
* KLayout DRC and LVS of any layout of this RTL.
* Any netlist run with the layout's delays.

Two-antenna combining
---------------------

The RTL with antenna B and the combining lanes was synthesized whole, laid out unit by unit and then laid out whole, with the same layout configuration, constraints and make targets as the release.
The sections after this one give the figures of the release RTL.
The unit runs were made on commit 7888faf, whose RTL differs from that of commit d0d0e11 only by three unused local parameters of ``wr_trk_combine``, or on d0d0e11 itself.
The exceptions are the layout and proof of ``wr_trk``, which were run again on commit eff7d36 (under Units).
The RTL of ``wr_trk`` at eff7d36 differs from that of 7888faf only by the combiner's unused ``busy`` output and the same unused parameters, and it synthesizes to the same cells and registers.
The unit runs used ``NPROC=3`` on six of the eight cores of a machine shared with other jobs, at a load average of 10 to 22.
The whole-block runs (below, under Whole block) were made on commit eff7d36, the final RTL of combining, at a load average of 8 to 50.
The RTL of eff7d36 differs from that of d0d0e11 in two places. The combiner has lost its unused busy flag, and the frame announcement of ``wr_chan`` leaves its bank and B presence unreset, because every unit reads them only with the frame pulse.
Run times are wall-clock times under these loads.

Synthesis
~~~~~~~~~

``make synth`` of ``wr_top`` took 418 s on 7888faf and 395 s on eff7d36.
The clock is met by the estimate, with less to spare than on the release RTL.
On 7888faf the latest path lies inside the first multiplier of the tracker's combiner, whose operands and partial products are registered.
On eff7d36 it runs from the block size to the window sum of the AGC in ``wr_ingress``, and the multiplier no longer limits the estimate.

.. list-table:: ``make synth`` on ``wr_top``, slow corner
   :header-rows: 1
   :widths: 28 18 27 27

   * - Figure
     - Release (661dea7)
     - Combining (7888faf)
     - Combining (eff7d36)
   * - Cells
     - 413,351
     - 627,071
     - 627,959
   * - Registers
     - 78,464
     - 101,482
     - 101,484
   * - SRAM macros
     - 44
     - 88
     - 88
   * - Area
     - 15.78 mm^2
     - 25.37 mm^2 (macros 15.54 mm^2, standard cells 9.84 mm^2)
     - 25.38 mm^2 (macros 15.54 mm^2, standard cells 9.84 mm^2)
   * - Worst setup slack, by the synthesis estimate of the layout
     - +0.11 ns
     - +0.02 ns, from ``u_trk.u_join.u_combine.u_math.g_mult[0].u_mult.partial_low[13]`` to ``u_trk.u_join.u_combine.u_math.g_mult[0].u_mult.product[76]``
     - +0.06 ns, from ``u_ingress.u_agc.block_log2[3]`` to ``u_ingress.u_agc.window_sum[36]``
   * - Integrated clock gates
     - 3
     - 4 (the fourth is that of ``wr_ingress_b``)
     - 4

The reset check of the synthesized netlist (``make gls-reset``) passed in 9 s on 7888faf and in 12 s on eff7d36.

Units
~~~~~

Each unit was laid out with ``make pnr DESIGN=wr_<unit> DESIGN_LIST=syn/blocks/wr_<unit>.f NPROC=3``.
The front end of antenna B is the module ``wr_ingress_b``, which holds a second ``wr_ingress`` behind its own clock gate.
It has no list of its own, and you lay it out with the list of ``wr_ingress``::

    make pnr DESIGN=wr_ingress_b DESIGN_LIST=syn/blocks/wr_ingress.f

Cells and registers are those of the unit's own synthesis.
Slack is the worst over both corners, as ``make pnr`` reports it, and run times include synthesis.

.. list-table:: Unit layouts on the combining RTL (``make pnr``)
   :header-rows: 1
   :widths: 13 10 9 8 10 8 10 10 10 12

   * - Unit
     - Cells
     - Registers
     - Macros
     - Die (mm^2)
     - Utilization
     - Setup slack (ns)
     - Hold slack (ns)
     - DRC, antenna, unrouted
     - Run time (s)
   * - ``wr_ingress_b``
     - 14,581
     - 1,481
     - 0
     - 0.54
     - 0.42
     - 2.30
     - 0.186
     - 0, 0, 0
     - 227
   * - ``wr_ingress``
     - 16,067
     - 2,052
     - 0
     - 0.64
     - 0.42
     - 2.56
     - 0.194
     - 0, 0, 0
     - 162
   * - ``wr_dma``
     - 20,070
     - 4,319
     - 2
     - 2.32
     - 0.42
     - 2.64
     - 0.172
     - 0, 0, 0
     - 263
   * - ``wr_acqbuf``
     - 20,136
     - 4,344
     - 24
     - 16.64
     - 0.40
     - 1.73
     - 0.115
     - 0, 0, 0
     - 360
   * - ``wr_regs``
     - 24,574
     - 4,477
     - 0
     - 1.07
     - 0.44
     - 1.30
     - 0.150
     - 0, 0, 0
     - 355
   * - ``wr_vit``
     - 35,509
     - 7,677
     - 1
     - 2.93
     - 0.41
     - 3.72
     - 0.176
     - 0, 0, 0
     - 308
   * - ``wr_fsync``
     - 36,160
     - 8,308
     - 5
     - 4.72
     - 0.41
     - 3.04
     - 0.195
     - 0, 0, 0
     - 245
   * - ``wr_ddc``
     - 39,935
     - 4,798
     - 6
     - 4.56
     - 0.41
     - 3.99
     - 0.148
     - 0, 0, 0
     - 326
   * - ``wr_tsrch``
     - 44,493
     - 8,926
     - 8
     - 6.22
     - 0.41
     - 3.83
     - 0.127
     - 0, 0, 0
     - 366
   * - ``wr_chan``
     - 50,389
     - 8,131
     - 7
     - 3.24
     - 0.42
     - 3.10
     - 0.158
     - 0, 0, 0
     - 336
   * - ``wr_ctx``
     - 56,484
     - 11,588
     - 4
     - 3.04
     - 0.43
     - 2.43
     - 0.157
     - 0, 0, 0
     - 578
   * - ``wr_fft``
     - 90,420
     - 13,894
     - 4
     - 6.30
     - 0.41
     - 1.93
     - 0.172
     - 0, 0, 0
     - 437
   * - ``wr_trk``
     - 190,064
     - 24,586
     - 27
     - 13.64
     - 0.42
     - 2.01
     - 0.118
     - 0, 0, 0
     - 2,271

The layouts of ``wr_trk`` and ``wr_acqbuf`` routed without a fault, but their final reports stopped when the disk of the machine filled, while they wrote the parasitics and the DEF.
Only the final report step of the layout flow was then run again, on the same routed database, and the layout check passed on it.
The time of ``wr_acqbuf`` in the table is that of the first run up to the failure plus the final report (53 s).
``wr_trk`` was then laid out again in full on commit eff7d36 with the same command, which passed the layout check and merged the GDS in 2,271 s at a load average of 12 to 57.
It gave the same cells, die, utilization and slack as the first layout, which had taken 1,141 s up to the final report, and the row gives that second run.
The open timer (``syn/report_corners.tcl``) gave the same slack by corner on it as below.
Its floorplan step removed 16 flip-flops of ``u_esn0.u_esn0_mult`` (the low eight bits of ``partial_low`` and ``product``) that synthesis had kept although their outputs reach nothing, so the routed netlist holds 24,570 registers.

``wr_chan`` was laid out again on commit eff7d36, whose ``wr_chan`` leaves the bank and B presence of its frame announcement unreset, with ``make pnr DESIGN=wr_chan DESIGN_LIST=syn/blocks/wr_chan.f NPROC=2``.
It passed the layout check in about 330 s with synthesis, with 50,457 cells and 8,132 registers, setup slack +3.04 ns and hold slack +0.167 ns, and no route overflow, unrouted net, router DRC error or antenna violation.
``make equiv DESIGN=wr_chan DESIGN_LIST=syn/blocks/wr_chan.f NPROC=2`` with that routed netlist proved it equal to the RTL of eff7d36 in about 110 s.
The row in the table gives the first layout, on 7888faf.

``wr_trk`` has grown from 64,272 to 190,064 cells and from 7 to 27 SRAM macros with the second lane and the combiner, and its die from 4.58 to 13.64 mm^2.
``wr_ingress_b`` has fewer registers than ``wr_ingress`` because it ties the timebase of its instance to zero, so synthesis removes antenna B's frame stamps.
``wr_vit`` and ``wr_fsync`` changed only a little (a renamed parameter, and the B share carried to the frame event), and their figures are close to those of the release.
``wr_dma`` has not changed, and it was laid out again because the shared package has changed. It gave the figures of the release.

The open timer, run on each routed netlist with its parasitics, gives the slack by corner below.
Every slack is positive at both corners.
The hold slack of ``wr_acqbuf`` (0.03 ns slow, 0.05 ns fast) and of ``wr_trk`` (0.09 ns slow, 0.07 ns fast) is the smallest of the units, against 0.35 and 0.15 ns, and 0.21 and 0.14 ns, on the release RTL.
The latest endpoints at the slow corner are ``prdata[1]`` of ``wr_regs`` (1.20 ns, the combinational APB read), the read data of the window port of ``wr_acqbuf`` after its ring macros (1.61 ns), and the mantissa of the second reciprocal in the combiner of ``wr_trk`` (1.64 ns, ``u_join.u_combine.u_math.g_recip[1].u_recip.mantissa``).

.. list-table:: Slack by corner on the combining RTL (``syn/report_corners.tcl``), in ns
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Slow setup
     - Slow hold
     - Fast setup
     - Fast hold
   * - ``wr_ingress_b``
     - 1.87
     - 0.46
     - 6.08
     - 0.18
   * - ``wr_ingress``
     - 2.16
     - 0.37
     - 5.71
     - 0.16
   * - ``wr_dma``
     - 2.31
     - 0.30
     - 5.42
     - 0.14
   * - ``wr_acqbuf``
     - 1.61
     - 0.03
     - 6.63
     - 0.05
   * - ``wr_regs``
     - 1.20
     - 0.41
     - 4.25
     - 0.11
   * - ``wr_vit``
     - 3.71
     - 0.32
     - 5.77
     - 0.15
   * - ``wr_fsync``
     - 3.04
     - 0.41
     - 7.15
     - 0.18
   * - ``wr_ddc``
     - 3.54
     - 0.22
     - 5.37
     - 0.12
   * - ``wr_tsrch``
     - 3.46
     - 0.21
     - 7.16
     - 0.10
   * - ``wr_chan``
     - 2.79
     - 0.34
     - 5.51
     - 0.14
   * - ``wr_ctx``
     - 2.23
     - 0.25
     - 4.78
     - 0.13
   * - ``wr_fft``
     - 1.70
     - 0.18
     - 7.07
     - 0.15
   * - ``wr_trk``
     - 1.64
     - 0.09
     - 6.47
     - 0.07

Each routed unit was compared with its RTL by ``make equiv`` with ``EQUIV_NETLIST`` set to its routed netlist, holding ``rst_n`` low for the first 16 cycles.
``wr_trk`` was proved through its synthesized netlist, in the two jobs that ``EQUIV_THROUGH_SYNTH=1`` runs::

    make equiv DESIGN=wr_trk DESIGN_LIST=syn/blocks/wr_trk.f NPROC=3 EQUIV_WALL_S=5400 \
        EQUIV_THROUGH_SYNTH=1 EQUIV_NETLIST=build/pnr/wr_trk/results/ihp-sg13g2/wr_trk/base/6_final.v

Times are wall-clock times, reference included.

.. list-table:: Equivalence of the routed netlists on the combining RTL (``make equiv``)
   :header-rows: 1
   :widths: 25 25 25 25

   * - Design
     - Result
     - Design
     - Result
   * - ``wr_ingress``
     - Equal, 46 s
     - ``wr_chan``
     - Equal, 130 s
   * - ``wr_ingress_b``
     - Equal, 51 s
     - ``wr_fsync``
     - Equal, 19 s
   * - ``wr_acqbuf``
     - Equal, 13 s
     - ``wr_vit``
     - Equal, 43 s
   * - ``wr_regs``
     - Equal, 32 s
     - ``wr_ctx``
     - Equal, 202 s
   * - ``wr_ddc``
     - Equal, 340 s
     - ``wr_fft``
     - Equal, 225 s
   * - ``wr_tsrch``
     - Equal, 69 s
     - ``wr_trk``
     - Equal, 596 s, through the synthesized netlist
   * - ``wr_dma``
     - Equal, 17 s
     -
     -

Every unit was proved equal to its RTL.
The proof of ``wr_trk`` is in two steps, both run by the command above on the layout of eff7d36, and both must pass.
The first proves the synthesized netlist equal to the RTL, with the stages of synthesis as hints.
The second proves the routed netlist equal to the synthesized netlist, gate against gate, with the same reset and SRAM macros.
Each job claims that, from the reset on, every power-up of its netlist acts as some power-up of the design it is compared with, so the claim carries from one step to the next.
The run took 596 s at a load average of 25 to 40, within a budget of 5,400 s for each job.

.. list-table:: Proof of the routed ``wr_trk`` on the combining RTL (``make equiv`` with ``EQUIV_THROUGH_SYNTH=1``)
   :header-rows: 1
   :widths: 28 12 12 12 12 24

   * - Job
     - Result
     - Wall time (s)
     - Processor time (s)
     - Peak memory (GB)
     - Registers (first design, second)
   * - RTL against the synthesized netlist
     - Equal
     - 537
     - 354
     - 4.1
     - 25,829, 24,586
   * - Synthesized against the routed netlist
     - Equal
     - 56
     - 31
     - 0.7
     - 24,586, 24,570

The single job of ``make equiv``, which compares the routed netlist with the RTL directly, has no answer.
On the first layout it ran out its 1,800 s budget with 1,601 compare points undecided, after its first run had ended after 775 s for want of disk room for the certificate.
The 1,259 registers of the RTL that it reported without a partner are not the cause.
They are the 1,243 register bits that synthesis removed as constant, merged or unread, which the register ladder of the stages (``ladder.txt``) accounts for, and the 16 flip-flops that the floorplan step removed.
The synthesized netlist lacks the same 1,243 bits, and its proof passes.
Apart from those 16 flip-flops and 9 gates that fed them, the layout changed only buffers, inverters, tie cells and delay cells.
Global placement removed the 14,768 buffers of synthesis, and the layout added 20,780 buffers, 10,750 inverters, 10,865 tie cells and 4,197 hold delay cells.
The stages name the nets of the synthesized netlist, and these changes remove or rename many of them, so the job finds too few nets that match and cannot cut the multipliers of the combiner and the estimators into small proofs.
The single job was not run again on the routed netlist of the second layout.
On that layout's netlist after clock tree synthesis, which holds the same registers, it ran out a budget of 2,400 s (``NPROC=2``) with the ladder of the stages open on 3,268 compare points and 15,843 compare points undecided.
Two single jobs with changed hints on the routed netlist were stopped without an answer to free the cores, one with the 16 flip-flops marked as unread in the ladder (after 1,403 s) and one with the synthesized netlist added as the last stage of the hints (after 1,618 s).

Whole block
~~~~~~~~~~~

``wr_top`` was laid out whole with ``make -o synth pnr NPROC=3`` on commit eff7d36, from the netlist of ``make synth`` in the table above.
The layout configuration and constraints are those of the release, with the hold margin of 0.3 ns that ``syn/config.mk`` gives the whole block.
The layout passed every item of the layout check on its first run, in 7,182 s without synthesis, against 1,909 s for the release layout.
The merge of the GDS (1.94 GB) took 1,706 s of that time, and detailed routing 988 s.
Every path of the block, those between units included, meets setup and hold at both corners, by the router's timing and by the open timer.

.. list-table:: Layout of ``wr_top`` (``make pnr``), slack over both corners
   :header-rows: 1
   :widths: 30 35 35

   * - Figure
     - Release (75e1fb7)
     - Combining (eff7d36)
   * - Die
     - 39.90 mm^2, utilization 0.44
     - 64.01 mm^2, utilization 0.43
   * - Worst setup slack
     - +1.32 ns
     - +0.97 ns at the slow corner, from ``u_trk.u_join.u_combine.u_math.g_mult[0].u_mult.product[46]`` to ``u_trk.u_join.u_combine.h[1][0][16]``
   * - Worst hold slack
     - +0.164 ns
     - +0.187 ns at the fast corner, from ``u_trk.s8_tag[45]`` to ``u_trk.s9_tag[45]``
   * - Slack by corner (``syn/report_corners.tcl``)
     - Setup 1.22 ns slow and 4.20 ns fast, hold 0.13 ns slow and 0.12 ns fast
     - Setup 0.68 ns slow and 4.15 ns fast, hold 0.17 ns slow and 0.11 ns fast
   * - Global route overflow
     - 0
     - 0
   * - Router DRC errors, antenna violations, unrouted nets
     - 0, 0, 0
     - 0, 0, 0 (804,850 signal nets and 2 supply nets routed)

The layout holds 800,735 standard cells without fill, of which 145,046 buffers and 47,321 inverters come from timing repair.
Hold repair inserted 92,141 buffers after clock tree synthesis and 3,284 after global routing.
The clock tree reaches 101,571 sinks with a latency of 2.77 to 3.68 ns.
At the slow corner the open timer lists as latest endpoints the combiner's channel estimate ``u_trk.u_join.u_combine.h[1][0][16]`` (0.68 ns), a weighted prompt of ``u_trk.u_join.u_weigh`` (0.78 ns), a product of the FFT's finish stage (0.85 ns) and the channel word of stage 6 in ``wr_tsrch`` (0.86 ns).
The open timer left out 21 antenna diodes that the parasitics name but the routed netlist does not hold.

.. list-table:: Netlist runs on commit eff7d36
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``make gls-reset``
     - PASS in 12 s.
   * - ``make gls-routed NPROC=2``, reset check
     - PASS in 139 s. Every handshake and interrupt output is known for the 4,000 cycles after reset, and the EPOCH read is known, as on the synthesized netlist.
   * - ``make gls-routed NPROC=2``, ``top_registers``
     - Not finished. The run was stopped at 2,686,976 of its 4,799,994 cycles after 2,400 s, because at 1,000 to 1,500 cycles/s under a load average of 12 to 21 it could not reach the end within the 3,600 s limit of ``make gls-routed``. It had found no error by then.
   * - ``make gls-routed NPROC=2 GLS_ROUTED_TIMEOUT=12000 GLS_ROUTED_DIR=build/gls_routed_long``, reset check
     - PASS in 95 s, with the same outputs.
   * - The same, ``top_registers``
     - PASS, 4,799,994 cycles in 2,632 s (1,820 cycles/s), after a build of 2.5 minutes. Every register read its reset value after power-up (370 registers), the three commits were adopted, the slowest 7.996 ms after its COMMIT, and the case wrote no record and met no AXI error. Its lines were not compared with a run of the RTL.

The equivalence of ``wr_top`` as a whole was not run on this layout.
It failed twice on the release layout, with no answer at the end of budgets of 3,000 s and 5,400 s. On the layout of commit b23feb6 it passed through the synthesized netlist (section Register decode, commit handshake and PPS reset).

Not run on this RTL
~~~~~~~~~~~~~~~~~~~

* Equivalence of ``wr_top`` as a whole (see Whole block).
* Top-level cases on the synthesized netlist (``top_registers`` and ``top_axi_error`` on the release RTL).
* ``top_axi_error`` and longer top-level cases on the routed netlist of ``wr_top``, and any netlist run with the layout's delays.
* KLayout DRC and LVS of any layout of this RTL.
* The merged GDS of ``wr_acqbuf``, whose final report was run again after the disk had filled (see Units). The layout check does not read the GDS. The second layout of ``wr_trk`` merged its GDS.

Release RTL
-----------

The release RTL is commit 661dea7.
It differs from commit f2bdf97, on which most figures below were measured, only in the AGC of ``wr_ingress`` (the attack, in ``wr_ingress_agc.sv``, its constant table and its checker).
Every run that this change can affect was repeated on 661dea7, in the runs below.
The other units' RTL is the same on both commits, so their rows in the unit tables stand for the release.

.. list-table:: Runs on commit 661dea7
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``make pnr DESIGN=wr_ingress DESIGN_LIST=syn/blocks/wr_ingress.f NPROC=2``
     - Layout check passed in about 2 minutes. 16,203 cells, 2,052 registers, die 0.64 mm^2, utilization 0.42, setup slack 2.19 ns, hold slack 0.186 ns, no router DRC error, antenna violation or unrouted net.
   * - ``DESIGN=wr_ingress sta -no_init -exit syn/report_corners.tcl``
     - Setup 1.75 ns slow and 6.10 ns fast, hold 0.37 ns slow and 0.16 ns fast. The latest endpoints are the DC estimates (1.75 ns) and the attack thresholds of the AGC (1.87 ns).
   * - ``make equiv`` of the routed ``wr_ingress``
     - Equal, about 1 minute.
   * - ``make synth``
     - 413,351 cells, 78,464 registers, 15.78 mm^2, estimate +0.11 ns (latest path ``u_ctx.s2_channel[2]`` to ``u_ctx.u_core.u_result.s3_token[11]``), 201 s with ``NPROC=3``.
   * - ``make -o synth pnr NPROC=3`` (``wr_top`` whole, on that netlist)
     - Layout check passed in 1,287 s. Die 39.90 mm^2, utilization 0.41, setup slack 0.58 ns, hold slack 0.046 ns, no violation, global route overflow, router DRC error, antenna violation or unrouted net.
   * - ``DESIGN=wr_top sta -no_init -exit syn/report_corners.tcl`` on that layout
     - Setup 0.48 ns slow and 3.93 ns fast, hold -0.02 ns slow and 0.01 ns fast. The hold slack at the slow corner is negative, which fails the slack rule: two data inputs of an SRAM macro of the burst RAM in ``wr_ctx``, reached from ``u_ctx.s2_event`` through one gate, meet the macro's hold time of 0.99 ns with 0.02 ns to spare too little. The router's own timing of the same layout reports at least +0.046 ns.
   * - ``make -o synth pnr NPROC=5 HOLD_SLACK_MARGIN=0.3`` (a second layout of the same netlist, with the hold margin of ``syn/config.mk`` raised from 0.2 to 0.3 ns on the command line)
     - Layout check passed in 766 s. Setup slack 1.32 ns, hold slack 0.164 ns, no violation, global route overflow, router DRC error, antenna violation or unrouted net.
   * - ``DESIGN=wr_top sta -no_init -exit syn/report_corners.tcl`` on the second layout
     - Setup 1.22 ns slow and 4.20 ns fast, hold 0.13 ns slow and 0.12 ns fast.
   * - ``make equiv`` of the routed ``wr_top`` whole
     - Failed: it ended without an answer after 2,418 s of its 3,300 s budget (``EQUIV_WALL_S=3300``), on the first layout. The proof found no correspondence between the registers of the two netlists and asks for the reset to be constrained, which the job of ``make equiv`` does not do.
   * - ``make gls-reset``
     - PASS.
   * - ``top_registers`` on the netlist of ``make synth`` (command under Commands)
     - PASS, 4,799,994 cycles.
   * - ``top_axi_error`` on the same netlist
     - PASS, 7,999,993 cycles.

Release layout and proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

Commit 75e1fb7 has the RTL of 661dea7.
It holds the reset for 16 cycles in the job of ``make equiv`` and lays out ``wr_top`` with a hold margin of 0.3 ns in ``syn/config.mk``, keeping 0.2 ns for the units.
The runs below were made on it, except the last, which ran on commit c5a4a54 after it had widened the macro halo of ``wr_acqbuf``. The whole-block runs used cores 4 to 7 of the eight, and the unit runs ran beside them on the same cores (``NPROC=2``).
The load average of the machine was 16 to 18 throughout.

.. list-table:: Runs on commit 75e1fb7
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``make equiv NPROC=3 EQUIV_WALL_S=3000 EQUIV_NETLIST=<routed netlist>`` of ``wr_top`` whole, on the second layout above
     - Failed: no answer at the end of its 3,000 s budget (exit status 2). With the reset held, the proof no longer stops for want of a relation between the registers, but 28,642 compare points were still undecided when the budget ran out. The proof got 1,786 s of processor time on its 3 threads in the 3,000 s, at a peak of 8.9 GB.
   * - ``make equiv NPROC=3 EQUIV_WALL_S=5400 EQUIV_NETLIST=<routed netlist>`` of ``wr_top`` whole, on the same layout, a second attempt with a longer budget
     - Failed: no answer at the end of its 5,400 s budget (exit status 2), after 9,437 s of processor time on its 3 threads at a peak of 9.9 GB, at a load average of about 6 to 10. The same 28,642 compare points were undecided as in the first attempt, so the longer budget gave no progress on them.
   * - ``make -o synth pnr NPROC=3`` (``wr_top`` whole, hold margin 0.3 ns from ``syn/config.mk``)
     - Layout check passed in 1,909 s. Die 39.90 mm^2, utilization 0.44, setup slack 1.32 ns, hold slack 0.164 ns, no violation, global route overflow, router DRC error, antenna violation or unrouted net. This is the release layout of the whole block (under Whole block).
   * - ``DESIGN=wr_top sta -no_init -exit syn/report_corners.tcl`` on that layout
     - Setup 1.22 ns slow and 4.20 ns fast, hold 0.13 ns slow and 0.12 ns fast, in 296 s. The same figures as on the second layout above.
   * - ``make pnr``, ``syn/report_corners.tcl`` and ``make equiv`` for ``wr_trk``, ``wr_ddc``, ``wr_chan``, ``wr_vit``, ``wr_fsync`` and ``wr_tsrch`` (``NPROC=2``)
     - Every layout check passed, and every routed netlist was proved equal to its RTL. The figures are in the unit tables.
   * - ``make pnr DESIGN=wr_acqbuf DESIGN_LIST=syn/blocks/wr_acqbuf.f NPROC=2``
     - Failed after 1,562 s: 804 router DRC errors and 70 nets in antenna violation, in the gap where the corners of two ring macros meet (under Units). ``make equiv`` of its routed netlist passed.
   * - ``make -o synth pnr DESIGN=wr_acqbuf DESIGN_LIST=syn/blocks/wr_acqbuf.f NPROC=2 MACRO_PLACE_HALO='40 40'``
     - Layout check passed in 176 s, setup slack 2.23 ns, hold slack 0.178 ns. The macro halo of 40 um then went into ``syn/config.mk`` for ``wr_acqbuf`` alone, at commit c5a4a54, and the run below repeated it from there.
   * - ``make -o synth pnr DESIGN=wr_acqbuf DESIGN_LIST=syn/blocks/wr_acqbuf.f NPROC=2`` on c5a4a54, with the halo of 40 um from ``syn/config.mk``
     - Layout check passed in 187 s, with the same figures as the run before. ``syn/report_corners.tcl`` and ``make equiv`` of the routed netlist passed (unit tables).

Commands
--------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Command
     - Effect
   * - ``make synth``
     - Synthesizes ``wr_top`` at the slow corner into ``build/synth/wr_top``.
   * - ``make pnr DESIGN=wr_fft DESIGN_LIST=syn/blocks/wr_fft.f``
     - Synthesizes one unit, places and routes it at the slow and fast corners in ``build/pnr/wr_fft``, then runs ``syn/check_layout.py``.
   * - ``make pnr``
     - The same for ``wr_top`` whole.
   * - ``make equiv DESIGN=wr_fft DESIGN_LIST=syn/blocks/wr_fft.f EQUIV_NETLIST=build/pnr/wr_fft/results/ihp-sg13g2/wr_fft/base/6_final.v``
     - Proves the routed netlist of the unit equal to its RTL, from a reset that holds ``rst_n`` low for 16 cycles. Only exit status 0 passes.
   * - The same with ``EQUIV_THROUGH_SYNTH=1``
     - Proves the synthesized netlist equal to the RTL, then the routed netlist equal to the synthesized one, in two jobs that must both pass. It refuses a synthesized netlist other than the one the layout started from.
   * - ``DESIGN=wr_fft sta -no_init -exit syn/report_corners.tcl``
     - Reports the worst setup and hold slack of a routed unit at each corner, and its ten latest endpoints at the slow corner, with OpenSTA on the routed netlist and its parasitics. Run it from the top of the repository.
   * - ``make run-top_axi_error top_axi_error_F=syn/gls/wr_top_gls.f top_axi_error_SIM= SIM_ROOT=build/gls/sim RUN_ROOT=build/gls/run top_axi_error_TIMEOUT=3600``
     - Runs the top-level case ``axi_error`` on the netlist of ``make synth``, with the kit's cell models and the SRAM models of ``dv/common/cell_models``, in the default simulator.
   * - ``make drc DESIGN=wr_fft``
     - Runs the kit's KLayout DRC (``run_drc.py`` of the PDK, where it lies) on the routed GDS in ``build/pnr/wr_fft``, in ``DRC_JOBS`` parts (``NPROC`` unless given), and lists the violations by rule with ``syn/drc_summary.py``. Results are in ``build/signoff/wr_fft``. Every rule table, the density rules and the extra rules run unless ``DRC_OPTIONS`` says otherwise (for example ``--disable_extra_rules``). A violation, or a table that did not run, fails.
   * - ``make lvs DESIGN=wr_fft``
     - Writes the netlist of the routed DEF with OpenROAD (``syn/write_cdl.tcl``), adds the kit's cell and SRAM netlists, and compares it with the routed GDS by the kit's KLayout LVS (``run_lvs.py``, deep mode). Only the deck's report that the netlists match passes.
   * - ``make gls-routed``
     - Runs the reset check and ``top_registers`` on the routed netlist of ``wr_top`` (``6_final.v`` in ``build/pnr/wr_top``), with the file lists of the synthesized netlist runs. ``GLS_ROUTED_CASE`` names another top-level case, and ``GLS_ROUTED_NETLIST`` another netlist.

The file lists in ``syn/blocks`` name ``rtl/common.f`` and the unit's own files, one list per unit.
``wr_dma`` and ``wr_regs`` have no list of their own, so their lists name their files.
The top-level tests name Verilator, but the netlist runs must use the default simulator: Verilator drives no clock into the kit's flip-flop models, whose clock reaches the state table only through the timing checks.

``syn/check_layout.py`` passes a layout only if every item below holds.
Slack and violation counts are the worst over both corners.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Requirement
   * - Setup and hold slack
     - At least 0 at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners, with no violating endpoint.
   * - Global route overflow
     - None.
   * - Unrouted nets
     - Every net of the global route is routed in detail (signal nets plus supply nets).
   * - Router DRC errors and antenna violations
     - None.

Constraints
-----------

The units are laid out with the constraints of ``wr_top`` unchanged.
Every command in ``syn/wr_top.sdc`` names the clock port or all inputs and outputs, so each unit gets the same clock and the same board budget on every one of its ports.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Setting
     - Value
   * - Clock ``clk``
     - 12.5 ns, setup uncertainty 0.25 ns
   * - Input delay (every input but ``clk``)
     - 3.0 ns maximum, 1.0 ns minimum
   * - Output delay (every output)
     - 3.0 ns maximum, -0.5 ns minimum
   * - Input drive and output load
     - ``sg13g2_buf_4``, 0.02 pF
   * - Exception
     - ``rst_n`` is untimed until placement has buffered its tree. ``syn/pre_cts.tcl`` removes the exception before clock tree synthesis, so every layout result times the reset.

At a unit port the budget stands for the neighbouring unit.
A path that leaves one unit without a register and enters another is therefore budgeted, not timed, by the unit runs.
The whole-block layout times these paths.

Synthesis
---------

The figures below come from ``make synth`` on commit f2bdf97, which took 322 s with ``NPROC=2``.

.. list-table:: ``make synth`` on ``wr_top``, slow corner
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Cells
     - 411,239
   * - Registers
     - 78,205
   * - SRAM macros
     - 44
   * - Area
     - 15.76 mm^2 (macros 8.87 mm^2, standard cells 6.89 mm^2)
   * - Worst setup slack, by the synthesis estimate of the layout
     - +0.29 ns
   * - Latches
     - None. The only latch-based cells are the three integrated clock gates (``sg13g2_lgcp_1``) of the ``wr_clkgate`` instances in ``wr_ddc``, ``wr_fft`` and ``wr_vit``.

The estimate includes wires, the clock tree and the buffers that layout adds at the ports.
``make synth`` prints only the worst path, so the paths below were listed by the estimate report of a synthesis run with the same inputs and settings, which gave the same cells, registers, area and slack.
The table lists the four latest paths from port to port and from register to register, and the latest path from port to register and from register to port.

.. list-table:: Latest paths of ``wr_top`` by the synthesis estimate
   :header-rows: 1
   :widths: 34 40 10 16

   * - Start
     - End
     - Slack (ns)
     - Logic
   * - ``paddr[5]``
     - ``prdata[2]``
     - 0.29
     - APB read decode and data select
   * - ``paddr[5]``
     - ``prdata[1]``
     - 0.32
     - The same
   * - ``paddr[5]``
     - ``prdata[3]``
     - 0.36
     - The same
   * - ``paddr[2]``
     - ``prdata[13]``
     - 0.51
     - The same
   * - ``u_ingress.u_dc_i.estimate[0]``
     - ``u_ingress.u_dc_i.estimate[29]``
     - 0.29
     - DC error, shift and estimate add
   * - ``u_trk.u_rotator.u_mult_qc.product[8]``
     - ``u_trk.s5_amp_use[16]``
     - 0.31
     - Rotator sum, prompt sum, absolute values, compare and magnitude add
   * - ``u_ingress.u_agc.power_level[8]``
     - ``u_ingress.u_agc.window_sum[37]``
     - 0.33
     - Fast-band compare, window clear and window sum add
   * - ``u_fft.u_finish.spread_smaller[2]``
     - ``u_fft.u_finish.spread_left[0][33]``
     - 0.39
     - Spread product in the finish stage
   * - ``paddr[2]``
     - ``u_regs.shadow_search_word[7][16]``
     - 1.38
     - APB write decode into a shadow word
   * - ``u_dma.u_writer.u_w_fifo.read_ptr[1]``
     - ``m_axi_wdata[21]``
     - 4.28
     - Write data FIFO read

Memories
~~~~~~~~

Every array behind ``wr_ram_1p`` or ``wr_ram_2p`` maps as the design notes of the units say.
The macro counts by type and the flop counts of the arrays below were checked in the netlist of ``make synth`` at commit f2bdf97.
Arrays over 4,096 bits are built from SRAM macros, and smaller ones stay in flops.

.. list-table:: Memories of ``wr_top`` after ``make synth``
   :header-rows: 1
   :widths: 12 20 14 12 42

   * - Unit
     - Array
     - Depth x width
     - Port type
     - Built as
   * - ``wr_acqbuf``
     - Ring
     - 24,576 x 32
     - Single
     - 12 macros ``1P_4096x16``
   * - ``wr_chan``
     - Sample history
     - 384 x 32
     - Single
     - 1 macro ``1P_512x32``
   * - ``wr_chan``
     - Output buffer
     - 64 x 36
     - Dual
     - 2,304 flops
   * - ``wr_ctx``
     - Burst information
     - 32 x 226
     - Single
     - 4 macros ``1P_64x64``
   * - ``wr_ctx``
     - Active settings
     - 32 x 91
     - Dual
     - 2,912 flops
   * - ``wr_ddc``
     - Delay lines
     - 2,048 x 32
     - Dual
     - 2 macros ``2P_1024x32``
   * - ``wr_ddc``
     - Partial sums
     - 256 x 48
     - Single
     - 1 macro ``1P_256x48``
   * - ``wr_ddc``
     - Control
     - 32 x 42
     - Single
     - 1,344 flops
   * - ``wr_dma``
     - Staging
     - 1,024 x 64
     - Dual
     - 2 macros ``2P_1024x32``
   * - ``wr_fft``
     - Bank 0 and bank 1
     - 1,024 x 32 each
     - Dual
     - 1 macro ``2P_1024x32`` each
   * - ``wr_fft``
     - Request fields
     - 32 x 126
     - Dual
     - 1,984 flops. The window stamp (bits 89:26) has no reader in ``wr_top`` and is removed.
   * - ``wr_fft``
     - Kept hits
     - 32 x 118
     - Dual
     - Flops (3,776 bits)
   * - ``wr_fsync``
     - Low bank
     - 8,192 x 32
     - Single
     - 4 macros ``1P_4096x16``
   * - ``wr_fsync``
     - High bank
     - 1,024 x 32
     - Single
     - 1 macro ``1P_1024x32``
   * - ``wr_trk``
     - Oscillator
     - 32 x 64
     - Dual
     - 2,048 flops
   * - ``wr_trk``
     - Symbol state
     - 32 x 221
     - Dual
     - 7 macros ``2P_256x32``, 32 of the 256 words used
   * - ``wr_trk``
     - Moments
     - 32 x 89
     - Dual
     - 2,848 flops
   * - ``wr_tsrch``
     - Channel words
     - 32 x 110
     - Dual
     - 3,520 flops
   * - ``wr_tsrch``
     - Offset words
     - 512 x 91
     - Dual
     - 3 macros ``2P_512x32``
   * - ``wr_tsrch``
     - Block sums
     - 4,096 x 28
     - Dual
     - 4 macros ``2P_1024x32``
   * - ``wr_vit``
     - Survivor memory
     - 2,048 x 64
     - Single
     - 1 macro ``1P_2048x64``
   * - ``wr_vit``
     - Bit buffer
     - 32 x 64
     - Single
     - 2,048 flops

Macro names are shortened from ``RM_IHPSG13_1P_4096x16_c3_bm_bist`` and the like.
The FIFOs, the channel tables of ``wr_fsync`` (32 x 66 and 32 x 47) and the register file of ``wr_regs`` are flops by design.
Note that the SRAM macros take 7.4 ns from clock to data at the slow corner, so a path that starts at a macro has under 5 ns for its logic.

Layout
------

Units
~~~~~

Every unit was laid out at full size with ``make pnr DESIGN=wr_<unit> DESIGN_LIST=syn/blocks/wr_<unit>.f`` and passed every item of the layout check.

``wr_chan``, ``wr_ddc``, ``wr_trk``, ``wr_acqbuf``, ``wr_vit``, ``wr_fsync`` and ``wr_tsrch`` were laid out again on commit 75e1fb7, whose RTL is that of the release, and their rows give those runs.
``wr_chan``, ``wr_ddc`` and ``wr_trk`` gave the same figures as on f2bdf97, so only their run times changed.
``wr_vit``, ``wr_fsync`` and ``wr_tsrch`` take the tap interface but leave its gain unread. Their earlier rows were measured before the interface gained the gain field. The new runs differ from them by up to 117 cells, and their setup slack is up to 0.29 ns less (``wr_fsync``), with every slack still positive at both corners.
``wr_acqbuf`` takes the tap interface too. It failed the layout check on 75e1fb7 and passed on commit c5a4a54, which widens its macro halo (see below). Its row is the run on c5a4a54, whose time excludes synthesis (``make -o synth pnr``).

``wr_ingress`` was laid out on f2bdf97, after its AGC moved to windows of 16 blocks and its samples gained the AGC gain. Its layout on the release RTL is in the table of runs on commit 661dea7.
``wr_ctx`` and ``wr_regs`` were laid out after the channel control core was split and the shadow reset values moved into the shared package, and their RTL has not changed since.
The RTL of ``wr_fft`` and ``wr_dma`` has not changed since their rows were measured (``wr_fft`` at commit e7739a3, ``wr_dma`` in an earlier run), apart from the shared interfaces' gain field, which neither drives nor reads, and the shared package's shadow reset values, which neither uses.

Cells and registers are those of the unit's own synthesis, which ``make pnr`` runs first.
Slack is the worst over both corners, as ``make pnr`` reports it.
Run times are wall-clock times on eight cores shared with other jobs, synthesis included.
The runs on 75e1fb7 and ``wr_ingress`` used ``NPROC=2``, and ``wr_fft`` and ``wr_ctx`` used ``NPROC=3``.

.. list-table:: Unit layouts (``make pnr``)
   :header-rows: 1
   :widths: 13 10 9 8 10 8 10 10 10 12

   * - Unit
     - Cells
     - Registers
     - Macros
     - Die (mm^2)
     - Utilization
     - Setup slack (ns)
     - Hold slack (ns)
     - DRC, antenna, unrouted
     - Run time (s)
   * - ``wr_ingress``
     - 13,478
     - 1,807
     - 0
     - 0.55
     - 0.43
     - 2.72
     - 0.186
     - 0, 0, 0
     - 300
   * - ``wr_acqbuf``
     - 14,424
     - 3,213
     - 12
     - 8.59
     - 0.40
     - 2.23
     - 0.178
     - 0, 0, 0
     - 187
   * - ``wr_dma``
     - 20,070
     - 4,319
     - 2
     - 2.32
     - 0.42
     - 2.64
     - 0.172
     - 0, 0, 0
     - 123
   * - ``wr_regs``
     - 22,681
     - 4,233
     - 0
     - 1.01
     - 0.45
     - 1.66
     - 0.193
     - 0, 0, 0
     - 295
   * - ``wr_ddc``
     - 24,770
     - 3,382
     - 3
     - 2.52
     - 0.41
     - 4.26
     - 0.161
     - 0, 0, 0
     - 486
   * - ``wr_tsrch``
     - 33,660
     - 7,089
     - 7
     - 5.40
     - 0.41
     - 3.74
     - 0.141
     - 0, 0, 0
     - 261
   * - ``wr_chan``
     - 35,073
     - 5,661
     - 1
     - 1.68
     - 0.42
     - 4.04
     - 0.172
     - 0, 0, 0
     - 333
   * - ``wr_vit``
     - 35,563
     - 7,677
     - 1
     - 2.93
     - 0.41
     - 3.72
     - 0.176
     - 0, 0, 0
     - 348
   * - ``wr_fsync``
     - 36,069
     - 8,292
     - 5
     - 4.71
     - 0.41
     - 2.91
     - 0.181
     - 0, 0, 0
     - 323
   * - ``wr_fft``
     - 66,412
     - 11,784
     - 2
     - 4.16
     - 0.42
     - 2.36
     - 0.175
     - 0, 0, 0
     - 147
   * - ``wr_trk``
     - 64,272
     - 12,682
     - 7
     - 4.58
     - 0.43
     - 3.48
     - 0.163
     - 0, 0, 0
     - 719
   * - ``wr_ctx``
     - 54,703
     - 11,189
     - 4
     - 2.96
     - 0.43
     - 2.27
     - 0.188
     - 0, 0, 0
     - 601

The units sum to 421,175 cells, about 9,900 more than ``wr_top`` in the synthesis above, mostly because each unit keeps outputs that ``wr_top`` leaves unread (such as the window stamp of ``wr_fft``).

On 75e1fb7 the detailed route of ``wr_acqbuf`` ended with 804 faults (641 shorts, 162 spacing faults and one cut short, with 70 nets in antenna violation), after 1,562 s, and the final report stopped because the extraction keeps no parasitics of a layout with shorts.
The faults lie in one area of about 40 um by 40 um near (880, 2280) um, in the gap of about 25 um where the corners of two SRAM macros of the ring meet, and the global route had already left 29 gcell edges over capacity there.
The earlier layout of ``wr_acqbuf`` passed on RTL whose tap interface had no gain field.
``syn/config.mk`` therefore widens the macro halo of ``wr_acqbuf`` from 20 to 40 um, which moves the macros apart, and the layout then passed.

``syn/report_corners.tcl`` splits the slack by corner.
The open timer reads the routed netlist with the layout's parasitics.
Its setup figures are below those of ``make pnr``, by up to 0.43 ns (``wr_chan`` and ``wr_ingress``), so it is the more cautious of the two.
Every row comes from the layout in the unit table.

.. list-table:: Slack by corner (``syn/report_corners.tcl``), in ns
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Slow setup
     - Slow hold
     - Fast setup
     - Fast hold
   * - ``wr_ingress``
     - 2.29
     - 0.39
     - 5.74
     - 0.16
   * - ``wr_acqbuf``
     - 2.16
     - 0.35
     - 6.80
     - 0.15
   * - ``wr_dma``
     - 2.31
     - 0.30
     - 5.42
     - 0.14
   * - ``wr_regs``
     - 1.56
     - 0.45
     - 4.38
     - 0.16
   * - ``wr_ddc``
     - 4.00
     - 0.28
     - 5.58
     - 0.14
   * - ``wr_tsrch``
     - 3.58
     - 0.22
     - 7.24
     - 0.12
   * - ``wr_chan``
     - 3.61
     - 0.34
     - 5.65
     - 0.15
   * - ``wr_vit``
     - 3.71
     - 0.33
     - 5.56
     - 0.16
   * - ``wr_fsync``
     - 2.88
     - 0.36
     - 7.05
     - 0.15
   * - ``wr_fft``
     - 2.23
     - 0.18
     - 6.72
     - 0.16
   * - ``wr_trk``
     - 3.09
     - 0.21
     - 7.12
     - 0.14
   * - ``wr_ctx``
     - 2.09
     - 0.35
     - 4.73
     - 0.17

The latest endpoints over all routed units, at the slow corner, are eight bits of ``prdata`` in ``wr_regs`` (1.56 to 1.68 ns, the combinational APB read from ``paddr``).
The latest endpoints of ``wr_ctx`` are at 2.09 ns, those of ``wr_fft`` at 2.23 ns (the floor sum, the butterfly difference and the two products of the finish stage), and those of ``wr_ingress`` at 2.29 ns (the AGC band limits and the DC estimates).

Whole block
~~~~~~~~~~~

The release layout of ``wr_top`` whole is ``make -o synth pnr NPROC=3`` on commit 75e1fb7, which laid out the netlist of ``make synth`` on the release RTL (the table of runs on commit 661dea7) and passed every item of the layout check in 1,909 s.
``make -o synth pnr`` keeps that netlist instead of synthesizing again, so the time excludes synthesis.
``syn/config.mk`` repairs hold to a margin of 0.3 ns for ``wr_top`` and 0.2 ns for a unit.
With 0.2 ns two data inputs of an SRAM macro of the burst RAM in ``wr_ctx`` missed hold at the slow corner by 0.02 ns in the open timer, on the first layout of the release RTL.
The routed netlist of this layout is the same, byte for byte, as that of the second layout of that table, which took the 0.3 ns margin from the command line.

.. list-table:: Layout of ``wr_top`` (``make pnr``)
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Die
     - 39.90 mm^2, utilization 0.44
   * - Worst setup slack
     - +1.32 ns at the slow corner, from ``paddr[5]`` to ``prdata[1]`` (the combinational APB read). The latest path between registers, from a bank macro of ``wr_fft`` to ``u_fft.u_engine.u_butterfly.sum_re[15]``, has the same slack.
   * - Worst hold slack
     - +0.16 ns at the fast corner, from ``u_dma.u_writer.current_ring[1]`` to a macro of the staging RAM of ``wr_dma``
   * - Slack by corner (``syn/report_corners.tcl``)
     - Setup 1.22 ns slow and 4.20 ns fast, hold 0.13 ns slow and 0.12 ns fast
   * - Router DRC errors, antenna violations, unrouted nets
     - 0, 0, 0

At the slow corner the open timer lists as latest endpoints ``prdata[1]``, ``prdata[3]`` and ``prdata[2]`` (1.22 to 1.29 ns, the combinational APB read), then the window sums of the AGC and a DC estimate in ``wr_ingress`` (1.46 to 1.60 ns) and ``u_fft.u_engine.u_butterfly.sum_re[15]`` (1.60 ns).
The open timer left out 45 antenna diodes that the parasitics name but the routed netlist does not hold.

Equivalence
-----------

Each routed unit was proved equal to its RTL with ``make equiv`` and ``EQUIV_NETLIST`` set to the routed netlist.
The proof of the routed ``wr_top`` as a whole ended without an answer, which counts as a failure (see the last section).
Each proof ran on the layout of the same row in the unit table.
The proofs of the units laid out on 75e1fb7 hold ``rst_n`` low for the first 16 cycles, as the job of ``make equiv`` now does, and so claim equality from the reset on.
The other units were proved by the earlier job, which held no reset and claims equality from every power-up.
The SRAM macros are compared at their pins.
Times are wall-clock times under the load of other jobs. The proof of ``wr_ctx`` took 1,645 s of its 1,800 s budget at a load average above 30, where it had taken 208 s on an earlier layout.

.. list-table:: Equivalence of the routed netlists (``make equiv``)
   :header-rows: 1
   :widths: 25 25 25 25

   * - Design
     - Result
     - Design
     - Result
   * - ``wr_ingress``
     - Equal, 87 s
     - ``wr_chan``
     - Equal, 46 s
   * - ``wr_acqbuf``
     - Equal, 7 s
     - ``wr_vit``
     - Equal, 62 s
   * - ``wr_dma``
     - Equal, 9 s
     - ``wr_fsync``
     - Equal, 33 s
   * - ``wr_regs``
     - Equal, 70 s
     - ``wr_fft``
     - Equal, 76 s
   * - ``wr_ddc``
     - Equal, 137 s
     - ``wr_trk``
     - Equal, 402 s
   * - ``wr_tsrch``
     - Equal, 26 s
     - ``wr_ctx``
     - Equal, 1,645 s

Gate-level simulation
---------------------

The netlist of ``make synth`` at commit f2bdf97 was run in the default simulator with the kit's standard-cell models (``libs.ref/sg13g2_stdcell/verilog`` of the PDK) and the project's SRAM models.
The RTL transcripts compared below come from Verilator runs of the same commit (``make run-top_axi_error`` and ``make run-top_registers``).
The netlist ran at 1,500 to 5,000 cycles/s, depending on the load of other jobs, so the time limit was raised to 9,000 s (``top_axi_error_TIMEOUT=9000``). A first run under the 3,600 s limit of the command above was stopped at 0.5 million cycles, when its speed showed that it could not finish in time.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``top_axi_error`` (command above)
     - PASS, 7,999,993 cycles in 1,672 s (4,800 cycles/s). Its event, record and coverage lines equal those of the RTL line for line. The progress lines, which are printed by wall time, and the speed figures differ.
   * - ``top_registers``, the same way
     - PASS, 4,799,994 cycles in 1,059 s. Its event, record and coverage lines equal those of the RTL line for line.
   * - Reset check, ``syn/gls/reset_check.f`` with top ``tb_reset_check``
     - PASS (``make gls-reset``, 9 s). Started from unknown state in four-state mode with timing checks off, 16 cycles of reset leave every handshake and interrupt output (``s_axis_tready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``pready``, ``pslverr``, ``irq_records``, ``irq_events``) known for the 4,000 idle cycles that follow, and a read of EPOCH returns a known value. ``m_axi_wdata`` and ``m_axi_wlast`` stay unknown while ``m_axi_wvalid`` is low. Without the reset the check fails (shown on the netlist of the earlier RTL).

``make gls-reset`` runs the reset check after ``make synth``.

Sign-off checks
---------------

The kit's KLayout decks check the merged GDS of a routed design, and the routed netlist of ``wr_top`` runs the reset check and top-level cases in the default simulator.
Every check below ran on a layout of the release RTL (commit 661dea7) from the runs at the top of this document: the unit layout of ``wr_ingress`` and the second layout of ``wr_top`` whole, with a hold margin of 0.3 ns.
Run times are wall-clock times on a machine loaded to a load average near 20 by other jobs, with the runs confined to three cores.

.. list-table:: Sign-off runs on commit 661dea7
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``make drc DESIGN=wr_ingress DRC_JOBS=3``
     - Failed, 15 violations of 9 density rules (table below), in 5,965 s. Every other rule table, the extra rules and the pin, off-grid, angle and forbidden-layer checks found nothing. The 37 rule tables and the density rules ended within 48 minutes, and the extra rules, which run on one core, took the rest.
   * - ``make lvs DESIGN=wr_ingress``
     - PASS in 3,791 s: the netlists match, with no warning or error and every top-level port labelled. The deck took 14 minutes to extract the devices and 49 minutes to map its RF MOS models, and compared in seconds.
   * - ``make gls-routed NPROC=1``, reset check
     - PASS in 27 s. The same outputs as on the netlist of ``make synth``: every handshake and interrupt output known for the 4,000 cycles after reset, and a known EPOCH read.
   * - ``make gls-routed NPROC=1``, ``top_registers``
     - PASS, 4,799,994 cycles in 1,977 s (2,430 cycles/s), after a build of 2 minutes. Its event, record and coverage lines equal those of the run on the netlist of ``make synth`` at the same commit line for line. The progress lines, which are printed by wall time, and the speed figures differ.

Every rule table of the DRC deck passed on ``wr_ingress`` but the density rules, which fail on every metal layer up to Metal5 and on Activ.
The flow's fill (``USE_FILL``) adds metal fill on Metal2 to TopMetal2 only (60,620 shapes on datatype 22), none on Metal1 and no Activ or GatPoly fill, and it leaves the densities below.

.. list-table:: DRC violations of ``wr_ingress`` (``make drc DESIGN=wr_ingress``)
   :header-rows: 1
   :widths: 15 45 15 25

   * - Rule
     - Requirement
     - Violations
     - Found
   * - ``AFil.g``
     - Global Activ density at least 35 %
     - 1
     - 27.4 %
   * - ``M1.j``
     - Global Metal1 density at least 35 %
     - 1
     - 22.4 %
   * - ``M2.j``
     - Global Metal2 density at least 35 %
     - 1
     - 19.1 %
   * - ``M3.j``
     - Global Metal3 density at least 35 %
     - 1
     - 22.5 %
   * - ``M4.j``
     - Global Metal4 density at least 35 %
     - 1
     - 26.2 %
   * - ``M5.j``
     - Global Metal5 density at least 35 %
     - 1
     - 34.2 %
   * - ``M1Fil.h``
     - Metal1 with its fill at least 25 % in every 800 x 800 um window
     - 3
     - 22.4 % lowest
   * - ``M2Fil.h``
     - The same for Metal2
     - 3
     - 19.1 % lowest
   * - ``M3Fil.h``
     - The same for Metal3
     - 3
     - 22.5 % lowest

The whole block's GDS (1.26 GB, 39.9 mm^2) had no DRC.
The rule tables of ``wr_ingress`` took 48 minutes on three cores for 0.64 mm^2, so the whole block, about 60 times the area, could not finish in the time the release had, even with ``--disable_extra_rules``.

Not run or not finished
------------------------

* Longer top-level cases on the netlist. At the 4,800 cycles/s of these runs, ``top_one_burst`` (39 million cycles) would take over two hours.
* ``top_axi_error`` on the routed netlist of ``wr_top``. At the 2,430 cycles/s of ``top_registers`` its 8.0 million cycles would take about 55 minutes, which did not fit in the time left for the release. No routed unit netlist ran on its own, and no netlist run used the layout's delays.
* KLayout DRC of the whole block's GDS and of the eleven other unit layouts. The router's own DRC is the only rule check of these layouts.
* LVS of the whole block and of the eleven other unit layouts.
* Equivalence of the routed ``wr_top`` as a whole failed. On the release layout, ``make equiv NPROC=3 EQUIV_WALL_S=3000`` with the reset held for 16 cycles ended without an answer at the end of its budget (exit status 2), with 28,642 compare points undecided. On the layout of commit f2bdf97 the job without a reset ran out its 1,800 s budget, and on the first layout of the release RTL it stopped after 2,418 s of 3,300 s, having found no relation between the registers. A second attempt with a budget of 5,400 s, on a less loaded machine, ended the same way with the same 28,642 compare points undecided. Each of the twelve units was proved equal to its RTL on its own layout, but those proofs do not take the place of a proof of the whole block.
