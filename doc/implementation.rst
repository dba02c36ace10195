Implementation
==============

Flatiron-IRX is implemented in the ASAP7 predictive PDK with RVT standard cells and one clock, aclk, at a period of 2,778 ps (360 MHz). Setup is signed off at the slow corner (SS, 0.63 V, 100 C) and hold at both the slow and the fast corner (FF, 0.77 V, 25 C). Every writable array over 4,096 bits is a fakeram or fakeregfile macro behind fi_ram_sp or fi_ram_1r1w, and the macros enter synthesis and timing as blackboxes from their Liberty files.

Constraints
-----------

syn/constraint.sdc is the one constraint file for synthesis, timing and layout of every unit. The units register their outputs and take their inputs into a short decision at most, so a fifth of the period is left for the wiring on each side of a unit boundary.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - Clock period
     - 2,778 ps
     - aclk
   * - Input delay, maximum
     - 555.6 ps
     - every input except aclk
   * - Input delay, minimum
     - 20 ps
     - every input except aclk
   * - Output delay, maximum
     - 555.6 ps
     - every output
   * - Output delay, minimum
     - 20 ps
     - every output

The layout run has no timing exception. The synthesis timing run sets one false path from aresetn, because the reset net has no buffer tree before placement and would otherwise hide every other path. The layout flow buffers that net and times it.

Synthesis
---------

``make synth`` synthesizes each unit on its own and then links them under the top-level wiring. Each unit is read by Yosys with read_slang from its own file list (rtl/lib/lib.f and rtl/<unit>/<unit>.f) with SYNTHESIS defined and assertions ignored, flattened and mapped onto the slow-corner libraries. Adders use Kogge-Stone carry logic, flops are mapped with dfflibmap and the rest with ABC at a delay target of one clock period.

A synchronous reset or set is kept as one AND2 or OR2 gate directly in front of its flop, outside the logic that ABC restructures. Folded into the next-state logic, a reset can come out as ``q & ~q`` on the flop's own output, which a gate-level simulation started from X never resolves although the silicon would. The gates cost about one cell per reset flop.

The netlist is then timed by OpenROAD at the slow corner. Before the timing report, repair_design buffers high-fanout nets and resizes gates without placement, as the layout flow does before placement, because the mapper sees neither the macro pins nor the flops behind the reset gates as loads. Without placement there are no wire lengths, so wire delay is not part of these figures. Every unit run also writes a boundary timing model of its buffered netlist (OpenSTA write_timing_model). The model holds the setup and hold constraint of every input and the delay to every output, measured from the unit's own pins, so the input and output delays of the constraint file are not part of it.

The whole-design run maps the top-level wiring of fi_irx, in which every unit is a box with the ports of its own RTL, fills each box with the model of that unit, and times the paths between units with OpenSTA, without further repair. A unit netlist without a model (from an earlier run) gets one first. The paths inside each unit are those of its own run, so the worst slack, total negative slack and violating endpoints of the whole design include the figures of every unit. Linking models instead of the unit netlists keeps the timing run near 200 MB. The unit netlists together have about four million instances and would take about 12 GB, going by the 1.4 GB that OpenSTA takes for the 430,000 instances of fi_fft. The models are scalar, taken at an ideal input slew and no output load, because the units are timed without wire load or placement. A unit with neither a netlist nor a model fails the run.

fi_eq is synthesized in parts, because flattened it does not map within the memory cap of a run. Every instance directly under fi_eq (u_ctl, u_front, u_gram, u_load, u_fac, u_wgt, u_apply, u_out and the two FIFOs u_side and u_fac_fifo) is synthesized, buffered and timed alone as a unit named fi_eq_<instance> (fi_eq_u_gram, for example), with the same constraint file. The fi_eq run then maps the logic of fi_eq itself with the parts as boxes and links their models as the whole-design run does for the units. Its cells, area and slack include every part. Constants and unused outputs are not propagated across a part boundary, so the cell count can be slightly higher than that of a flattened run.

The default effort skips SAT-based resource sharing and maps in one ABC round, so that most units finish within half an hour. fi_eq takes about 1 h 45 min with two parts at a time (``SYNTH_JOBS=2``), most of it in ABC and repair_design for u_gram and u_wgt. ``EFFORT=full`` adds resource sharing and the five-round speed script of the layout flow.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Command
     - Function
   * - ``make synth``
     - Every unit, then the whole design linked from them
   * - ``make synth UNIT=fi_eq``
     - One unit, fi_eq with all its parts
   * - ``make synth UNIT=fi_eq.u_gram``
     - One part of fi_eq alone
   * - ``make synth UNIT=link``
     - Only the whole-design link, from the unit netlists already in build/synth
   * - ``make synth UNIT=lib``
     - The leaf modules of rtl/lib at the parameters the units use most
   * - ``make synth UNIT=fi_cmul_16``
     - One of those leaf configurations, named as in the summary
   * - ``make gate_check``
     - Gate-level reset check of fi_ingress and fi_ctrl in Icarus
   * - ``make pnr``
     - Layout unit by unit, ``PNR_UNITS`` selects the units

``SYNTH_JOBS`` (default 3) sets how many units or parts are synthesized at once, ``SYNTH_MEM_GB`` (default 8) caps the memory of each run and ``SYNTH_TIMEOUT`` (default 10,800 s) its time. Every run writes into build/synth/<run>/.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - netlist.v
     - Mapped netlist from Yosys
   * - netlist_timed.v
     - Netlist after buffering and resizing (not written for fi_eq and fi_irx, which are not repaired)
   * - model.lib
     - Boundary timing model of that netlist, used by the run that links it
   * - stat.txt
     - Cells and area by type (for fi_eq, its own logic followed by the totals with its parts)
   * - timing.txt
     - Worst setup slack before and after buffering, total negative slack, violating endpoints, the 40 worst endpoints and the worst path of each class (register, input, output). For fi_eq and fi_irx also the worst slack between the linked pieces and, for each piece, its own worst slack, its violating endpoints and the worst path into it
   * - setup_paths.txt, hold_paths.txt
     - Full reports of the five worst setup and hold paths
   * - drv.txt
     - Slew, capacitance and fanout violations left after buffering
   * - memories.txt
     - Arrays that Yosys inferred, with their size and write ports

build/synth/summary_<target>.txt holds one line per run. A writable array over 4,096 bits that is left as flops is reported as ``SYNTH_BIG_MEMORY``.

Layout
------

``make pnr`` runs the stock OpenROAD flow on each unit from syn/config.mk and syn/constraint.sdc. The whole block is far above 40,000 cells, so the layout is run unit by unit. ``NUM_CORES`` (default 3) sets the threads of the flow. After the flow, syn/pnr_check.tcl reads the final database with its extracted parasitics and writes build/pnr/<unit>/summary.txt, and the unit passes when both corners have no negative setup or hold slack, every signal net is routed and the detailed router left no violation.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - SYNTH_HDL_FRONTEND, SYNTH_ARGS
     - slang, ``-noabc``
   * - CORNER, CORNERS
     - WC, ``WC BC``
   * - WC_LIB_FILES, BC_LIB_FILES
     - the platform's NLDM libraries of the corner and the macro libraries
   * - ADDITIONAL_LEFS, ADDITIONAL_LIBS
     - the nine fakeram and three fakeregfile macros
   * - MACRO_PLACE_HALO
     - 2 2
   * - GDS_ALLOW_EMPTY
     - ``fake.*``
   * - ADDER_MAP_FILE
     - empty
   * - SYNTH_MEMORY_MAX_BITS
     - 65536
   * - CORE_UTILIZATION, PLACE_DENSITY
     - 40, 0.55

SYNTH_MEMORY_MAX_BITS is raised because the flow counts constant tables as memories. The tables are inferred as ROMs and end up as gates, and make synth fails on any writable array over 4,096 bits, which the RAM wrappers never leave.

Gate-level check
----------------

``make gate_check`` simulates the fi_ingress and fi_ctrl netlists of make synth with the ASAP7 standard-cell models and the project's macro models in Icarus (``GATE_UNITS`` selects the units). Every flop starts at X, the data inputs stay X throughout and the valid inputs are low. Each testbench applies reset for 16 cycles, checks the ports that must be idle in reset, and then requires every control output to be 0 or 1 in the reset cycle and for 64 cycles after it. Data words are qualified by their valid and are not checked. The target is outside CI.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Unit
     - Low in reset
     - Known in and after reset
   * - fi_ingress
     - s_rx0_tready to s_rx3_tready
     - s_rx*_tready, sv_valid, clip_valid, lane_err, pwr_valid, slip_count, insert_count, nco_phase, clip_count
   * - fi_ctrl
     - s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, m_meas_tvalid, irq_event, irq_error
     - those, flush, the five report readies (srch_rep_ready to eq_rep_ready), the request valids (place_valid, renum_valid, fw_nco_valid, tl_stop, srch_start, cpml_acq_start, ssb_wi_valid, ls_wi_valid, eq_wi_valid, coef_valid), page_free and every cfg_* field

The fi_ctrl testbench holds the AXI4-Lite response readies, m_meas_tready and the work-item readies high and ssb_idle and eq_idle high, as the units behind them are idle after reset.

Gate-level top-level test
-------------------------

``make gate_top GATE_UNIT=<unit>`` runs one top-level test on fi_irx with the synthesized netlist of one unit in place of its RTL, under the same scoreboard as the RTL runs, so every output must equal the bit-true model. The file list is rtl/fi_irx.f without the unit's own file list, followed by the unit's netlist.v from make synth, the ASAP7 RVT standard-cell models and empty.v of the platform, and the project's macro models. A unit synthesized in parts (fi_eq) also brings the netlist of every part (build/synth/fi_eq.u_*), whose modules its own netlist instantiates. Every other unit stays RTL. The target is outside CI.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Variable
     - Default
     - Meaning
   * - ``GATE_UNIT``
     - none
     - the unit whose netlist replaces its RTL
   * - ``GATE_NETLISTS``
     - build/synth
     - the folder that holds build/synth/<unit>/netlist.v of a make synth run
   * - ``GATE_TEST``
     - gate_smoke
     - the top-level test, run with the seed and arguments of its line in dv/tb/TESTS
   * - ``GATE_TIMEOUT``
     - 14400
     - wall-clock limit of the run in seconds

The testbench is built with the flags of the RTL build. The checkers of dv/sva that are bound inside the unit are left out, because the netlist is flattened and has none of their signals. The leaf checkers (fi_fifo, fi_ram_sp and the others) stay bound to the leaf instances of the other units. The cells are simulated without delay, because Verilator ignores specify blocks, so the run checks function and not timing. Verilator is two-state, and the flops start from random values (``+verilator+rand+reset+2``) as in the RTL runs, so the test also requires that reset brings the netlist into a known state. Unknown values are checked by make gate_check in Icarus.

The test is ``gate_smoke``, the acquisition of acq_pdsch at 512 points and 24 PRBs with both loops closed. It searches the first SSB burst, loads the coarse NCO and places the timeline from the best peak, runs the SSB job of the second burst and schedules a rank-1 MMSE PDSCH job of 12 PRBs in slot 4 from the cell identity of the SSB record. Every unit takes part. The peak list, the SEARCH, SSB, RS, JOB, EQ and LOOPS records, m_pbch, m_eq and the front-end registers are compared with the model. The test takes about 170,000 cycles and 40 s of CPU time on the RTL.

The build time is the wall time of Verilator and the C++ compile with two jobs (``JOBS=2``). The peak memory is the largest resident set of one process of the build or the run, as /usr/bin/time -v reports it. The figures of each unit are written to build/gate_top/<unit>/summary.txt.

Results
-------

The figures below are from the revision of the RTL present when they were measured. Synthesis figures are at the slow corner with the default effort. Cells are the mapped cells from Yosys before buffering, and areas include the macros.

Units
~~~~~

Each line was measured with ``make synth UNIT=<unit>``. Slack is the worst setup slack after buffering. Cells include the macros, and flops are flop cells.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 12 12 14

   * - Unit
     - Cells
     - Area (um2)
     - Flops
     - Macros
     - Slack (ps)
   * - fi_ingress
     - 62,094
     - 8,245
     - 4,919
     - 0
     - +1,292.2
   * - fi_search
     - 154,943
     - 29,903
     - 14,496
     - 29
     - +837.3
   * - fi_cpml
     - 91,116
     - 17,349
     - 8,168
     - 40
     - +1,266.2
   * - fi_loops
     - 38,128
     - 5,191
     - 5,469
     - 0
     - +1,111.7
   * - fi_fft
     - 408,351
     - 421,717
     - 31,845
     - 1,045
     - +1,116.2
   * - fi_ssb
     - 118,397
     - 16,160
     - 11,249
     - 0
     - +1,255.2
   * - fi_pilot
     - 17,650
     - 2,304
     - 1,017
     - 0
     - +1,321.8
   * - fi_ls
     - 420,228
     - 65,269
     - 32,683
     - 76
     - +790.7
   * - fi_finterp
     - 398,090
     - 52,955
     - 20,220
     - 12
     - +951.8
   * - fi_tinterp
     - 410,374
     - 496,585
     - 16,311
     - 396
     - +994.0
   * - fi_ctrl
     - 124,566
     - 16,495
     - 12,567
     - 12
     - +248.1
   * - fi_eq
     - 1,568,986
     - 232,805
     - 143,881
     - 217
     - +434.0

Every unit meets 2,778 ps at the slow corner, fi_ctrl with the least margin (248.1 ps). fi_search had 501,338 cells before its redesign. The lines of fi_search, fi_cpml, fi_loops, fi_fft, fi_ls and fi_ctrl were measured on the current RTL. The lines of fi_ingress, fi_ssb, fi_pilot, fi_finterp and fi_tinterp come from an earlier revision whose RTL for these units differs only in the two epoch bits added to the timeline event and the page header, which reach fi_ingress and fi_ssb. The line of fi_eq comes from the revision before its last change, the lower triangle of the MSE stage, which moves a constant into a few registers whose keep flag drops them. It has not been measured since.

fi_eq
~~~~~

Measured with ``make synth UNIT=fi_eq``. Flattened, fi_eq stopped twice in the fine mapping step at the 8 GB memory cap after about an hour. Synthesized in parts, no run needed more than 2.2 GB. The fi_eq line above includes every part, and its 217 macros are the 207 fakeregfile_32x46 and 10 fakeregfile_128x64 of the elaborated design. Slack is the worst setup slack of each part alone after buffering.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 12 12 14

   * - Part
     - Cells
     - Area (um2)
     - Flops
     - Macros
     - Slack (ps)
   * - u_gram
     - 437,316
     - 59,097
     - 29,387
     - 0
     - +1,012.8
   * - u_wgt
     - 446,514
     - 58,649
     - 33,220
     - 0
     - +862.5
   * - u_apply
     - 220,397
     - 28,910
     - 13,368
     - 0
     - +1,031.0
   * - u_load
     - 169,468
     - 26,635
     - 24,985
     - 24
     - +434.0
   * - u_fac
     - 167,838
     - 24,799
     - 25,944
     - 0
     - +929.4
   * - u_ctl
     - 44,156
     - 10,477
     - 7,367
     - 55
     - +1,003.2
   * - u_front
     - 38,821
     - 5,156
     - 3,714
     - 0
     - +935.6
   * - u_out
     - 24,439
     - 6,088
     - 3,770
     - 10
     - +1,166.6
   * - u_side
     - 16,068
     - 11,756
     - 1,401
     - 120
     - +1,674.2
   * - u_fac_fifo
     - 3,921
     - 1,229
     - 718
     - 8
     - +1,752.7

The worst slack of fi_eq (+434.0 ps) is the input path of u_load from in_q[107] to u_qnorm.lrs_1_reg[2], timed in the run of u_load with the input delay of the constraint file. In the link the same path starts at u_gram/out_q[107] and has +866.1 ps. The worst register-to-register path inside a part has +576.6 ps (u_load, g_arow[0].g_acol[0].u_re.shift[2] to al_re_4_reg[3][78]), and the worst path between parts +861.0 ps (the fi_eq input flush to fac_inflight_reg[0]). No endpoint of fi_eq violates.

Whole design
~~~~~~~~~~~~

Measured with ``make synth UNIT=link`` from the unit runs above.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - fi_irx
   * - Cells
     - 3,812,923
   * - Area
     - 1,364,980 um2
   * - Flops
     - 302,825
   * - Macros
     - 1,827
   * - Worst setup slack
     - +248.1 ps (inside fi_ctrl)
   * - Worst setup slack between units
     - +656.0 ps
   * - Violating endpoints
     - 0

The macros are 954 fakeram7_256x32, 164 fakeram7_256x256, 264 fakeram7_64x28, 41 fakeram7_256x34, 13 fakeram7_64x25, 5 fakeram7_128x64, 4 fakeram7_64x256, 342 fakeregfile_32x46, 34 fakeregfile_128x64 and 6 fakeregfile_64x64. The worst path inside a unit is that of fi_ctrl, from page_drop_slot[11] to u_jobs.commit_amount_reg[27]. The paths between units with the least slack run from the page_start_slot outputs of fi_fft into fi_ctrl. The link was run with ``make synth UNIT=link`` on the unit results of the table above.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Unit
     - Slack in (ps)
     - Worst path into the unit
   * - fi_ctrl
     - +656.0
     - u_fft/page_start_slot[11] to u_ctrl/page_start_slot[11]
   * - fi_ls
     - +1,118.0
     - u_finterp/comb_ready to u_ls/comb_ready
   * - fi_loops
     - +1,174.9
     - u_ctrl/lp_rep_ready to u_loops/rep_ready
   * - fi_finterp
     - +1,185.2
     - u_ls/row_ready to u_finterp/row_ready
   * - fi_eq
     - +1,219.9
     - u_ctrl/eq_rep_ready to u_eq/rep_ready
   * - fi_search
     - +1,238.4
     - u_ctrl/cfg_fft_log2[1] to u_search/cfg_fft_log2[1]
   * - fi_tinterp
     - +1,277.1
     - u_ls/row_ready to u_tinterp/row_ready
   * - fi_ssb
     - +1,458.7
     - u_ctrl/ssb_rep_ready to u_ssb/rep_ready
   * - fi_fft
     - +1,532.5
     - u_ls/rd_page[1] to u_fft/ls_rd_page[1]
   * - fi_pilot
     - +1,641.1
     - u_ls/pil_ready to u_pilot/pil_ready
   * - fi_cpml
     - +1,701.4
     - u_ctrl/cfg_gate[1] to u_cpml/cfg_gate[1]
   * - fi_ingress
     - +1,729.0
     - u_ctrl/cfg_pwr_log2win[2] to u_ingress/cfg_pwr_log2win[2]

Leaf modules
~~~~~~~~~~~~

Measured with ``make synth UNIT=lib``.

.. list-table::
   :header-rows: 1
   :widths: 22 33 10 10 10 15

   * - Run
     - Parameters
     - Cells
     - Macros
     - Area (um2)
     - Slack (ps)
   * - fi_fifo_64x16
     - WIDTH 64, DEPTH_LOG2 4
     - 5,234
     - 0
     - 760
     - 1,792.8
   * - fi_fifo_128x64
     - WIDTH 128, DEPTH_LOG2 6
     - 1,490
     - 2
     - 673
     - 1,719.0
   * - fi_reg_slice_128
     - WIDTH 128
     - 1,038
     - 0
     - 176
     - 1,965.7
   * - fi_ram_sp_128x3276
     - WIDTH 128, DEPTH 3276
     - 2,735
     - 52
     - 18,148
     - 1,766.9
   * - fi_ram_1r1w_64x128
     - WIDTH 64, DEPTH 128
     - 2
     - 1
     - 275
     - 2,004.4
   * - fi_cmul_16
     - 16 x 16, OUT_W 16, SHIFT 15
     - 7,387
     - 0
     - 905
     - 940.6
   * - fi_cordic_rot
     - W 18, ITER 16, rotation
     - 11,970
     - 0
     - 1,772
     - 1,444.2
   * - fi_cordic_vec
     - W 18, ITER 16, vectoring
     - 11,727
     - 0
     - 1,705
     - 1,574.1
   * - fi_recip_16
     - W 16
     - 2,237
     - 0
     - 287
     - 1,669.7
   * - fi_norm_32
     - W 32, SHIFT_W 5
     - 576
     - 0
     - 90
     - 1,919.7
   * - fi_gold
     - 
     - 2,827
     - 0
     - 377
     - 1,795.8

Every leaf module meets timing, so none of them needed a further pipeline stage.

Layout
~~~~~~

fi_loops was laid out with ``make pnr`` (``PNR_UNITS=fi_loops``) on a copy of an earlier revision of the tree, before the numerology conversion states were added to fi_loops.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - fi_loops
   * - Standard cells after layout (without fill and tap cells)
     - 20,845
   * - Cell area, utilization
     - 2,678.5 um2, 45.5 %
   * - Setup slack, WC
     - 770.2 ps
   * - Hold slack, WC
     - 62.9 ps
   * - Setup slack, BC
     - 1,587.3 ps
   * - Hold slack, BC
     - 24.2 ps
   * - Signal nets, unrouted
     - 21,138, 0
   * - Detailed router violations
     - 0
   * - Run time, peak memory
     - 2 h 8 min on 3 threads, 6.4 GB (detailed routing)

The timing is from the extracted parasitics of the final layout with propagated clocks.

Gate-level check
~~~~~~~~~~~~~~~~

``make gate_check`` passed on the fi_ingress and fi_ctrl netlists: every checked output was known in all 65 checked cycles of each, and every port that must be idle in reset was low. With aresetn held high from the start instead, the fi_ctrl testbench reports an unknown output in every cycle.

Gate-level top-level test
~~~~~~~~~~~~~~~~~~~~~~~~~

Measured with ``make gate_top GATE_UNIT=<unit> JOBS=2`` on the netlists of a make synth run of this revision. The machine was shared with other builds and layout runs at a load average of 20 to 30 on eight cores, so the wall times depend on that load, and the CPU times are listed as well. The RTL build of the same testbench took 404 s on a less loaded machine, and gate_smoke takes 40 to 60 s of CPU time on the RTL. Every run needed less than 0.03 GB.

.. list-table::
   :header-rows: 1
   :widths: 12 11 17 12 17 31

   * - Unit
     - Netlist cells
     - Build, wall (CPU)
     - Build peak memory
     - Run, wall (CPU)
     - Result
   * - fi_pilot
     - 17,650
     - 1,443 s (947 s)
     - 1.62 GB
     - 315 s (243 s)
     - passes, 206 checks

The netlist of fi_pilot passes, with every output equal to the model.

Not run
~~~~~~~

The whole design was timed from the boundary models of its units, not as one netlist, and without wire load or placement. Only fi_loops has been laid out, on an earlier revision, so the layout, the hold slack and the routed timing of every other unit are not known. No unit was synthesized with ``EFFORT=full``. The gate-level check from X has been run on fi_ingress and fi_ctrl only. The top-level test on unit netlists has run on fi_pilot only.
