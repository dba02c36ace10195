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

Neither the layout run nor the synthesis timing run has a timing exception. The reset aresetn is synchronous and reaches the reset gate of every flop of every unit directly, so it is timed like any other input, within one cycle less the input delay. repair_design builds its buffer tree in every unit run before the report, and every run writes its worst reset path and slack into timing.txt (``reset path`` and ``reset worst_slack``). A run whose design has aresetn but no timed path from it fails, and so does a run without a worst setup slack or with a negative setup or reset slack (figures are rounded to 0.1 ps, so -0.0 fails). In the whole-design run the path goes from the top-level port through the top-level wiring into the boundary model of each unit, whose setup constraint at its aresetn pin includes the unit's own buffer tree.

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
     - Gate-level reset check of every unit netlist in Icarus
   * - ``make pnr``
     - Layout of the blocks in syn/pnr_blocks.txt, ``PNR_BLOCKS`` selects some of them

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

``make pnr`` runs the stock OpenROAD flow on the blocks listed in syn/pnr_blocks.txt, every block from syn/config.mk and syn/constraint.sdc. The whole design is far above the 40,000 cells that the flow lays out in reasonable time. The list therefore holds every unit that the flow synthesizes to fewer than 40,000 cells, and for each larger unit the sub-module that holds its worst setup paths in ``make synth``, at its size in the design or at a size reduced by its parameters. Two blocks (fi_fft_bank and fi_tinterp_bank) hold RAM macros, so that macro placement, halos and the timing arcs of the macros are exercised.

A line of the list gives the block name, the unit whose file list is read, the top module and any top-level parameters (``NAME=VALUE``), defines (``-DNAME``) or flow settings of that block alone (``@NAME=VALUE``). The parameters reach the flow through VERILOG_TOP_PARAMS. The block name becomes DESIGN_NICKNAME, so every block has its own work folder build/pnr/<block>/. A whole unit is listed with its own name as block and top module and runs with exactly the settings below.

Five blocks carry flow settings of their own, and none of them touches the constraint file. fi_fft_bank is placed at 15% utilization, because its eight macros with their halos do not tile in the floorplan of 40%. fi_ctrl_commit is placed at 25%, because its 2,400 port pins need a die perimeter of 230 um. fi_loops is placed at 30%, because global routing congested at 40%. fi_fft_bank, fi_tinterp_bank and fi_eq_qnorm source syn/pnr_hold.tcl before clock-tree synthesis and global routing. Their ports reach macro pins (fi_fft_bank) or flops (fi_tinterp_bank and fi_eq_qnorm) with no logic between, so every input bit needs its own hold padding once the clock tree adds its insertion delay, and the flow's repair stops at a buffer count of 20% of the instances, far short of that in a block made mostly of macros or of one register row. The script lets the repair add up to as many buffers as there are instances.

fi_tinterp_bank has a floorplan of its own, because the insertion delay of its register clock tree decides how much hold padding its 526 input flops need. syn/pnr_bank_macros.tcl (``@MACRO_PLACEMENT_TCL``) places the four macros in two facing pairs. The row 0 and row 1 tiles of column 0 stand at the bottom and those of column 1 at the top, each pair across one vertical channel with its pins on the channel edges. The upper pair is flipped so that the clock and address pins of all four meet in the middle. Every write-data flop drives two pins at the same height on the two sides of the channel, so the flops sit in the channel and the register clock tree spans it rather than the die. syn/pnr_bank_io.tcl (``@IO_CONSTRAINTS``) puts the data pins of column 0 on the bottom edge, those of column 1 on the top edge, and address, enables, reset and clock on the left edge between the pairs. The core is set to the two pairs and the channel (``@CORE_UTILIZATION=73``, ``@CORE_ASPECT_RATIO=2.08``). The clock tree is built from BUFx12f with up to 30 sinks a cluster (``@CTS_BUF_LIST``, ``@CTS_CLUSTER_SIZE``, ``@CTS_CLUSTER_DIAMETER``), and the hold repair aims at 15 ps of slack (``@HOLD_SLACK_MARGIN=15``) because the extracted parasitics after routing left a few picoseconds less than the estimate it repairs against. The sign-off check still passes at zero slack.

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

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Variable
     - Function
   * - ``PNR_BLOCKS``
     - Blocks to run, by name (default every line of the list)
   * - ``PNR_PARALLEL``
     - Blocks laid out at once, 1 (default) or 2. In list order, 2 puts fi_pilot beside fi_loops, which together peak at about 25 GB, so two-at-a-time runs on a machine of 23 GB name their blocks in ``PNR_BLOCKS``
   * - ``NUM_CORES``
     - Threads of each flow run (default 3)
   * - ``BLOCK``
     - The line of the list that syn/config.mk uses, set by make pnr for each block

make pnr first checks every line it runs. Each parameter must be declared in the header of the top module and each flow setting must be a variable of the flow, because the front end and the flow ignore an unknown name. Every block starts from an empty folder, because the flow keeps a stage whose inputs look older than its results and would report an earlier layout again.

After the flow, syn/pnr_check.tcl loads the final database, reads the extracted parasitics (6_final.spef) and propagates the clock. It writes build/pnr/<block>/summary.txt, to which make pnr adds the run time and peak memory of the flow from /usr/bin/time. A block passes when the WC and BC corners have no negative setup or hold slack, every signal net is routed and the detailed router left no violation. It fails when the clock aclk is missing or its period differs from that of the constraint file, when check_setup reports a port without input or output delay, an unconstrained endpoint, an unclocked register, a loop or a generated clock (or ends in an error), and when the final SDC of the flow holds a timing exception, a clock group or a clock latency or uncertainty. A missing parasitics file, router report or corner, or a corner without a constrained path, fails the block.

A sub-module keeps the input and output delays of the constraint file on its own ports. Where those ports are not registered, the 555.6 ps of the budget stand in for logic of the unit outside the block, so a path through such a port is not the path of the unit. The results below name these paths for each block.

Gate-level check
----------------

``make gate_check`` simulates the netlist of each unit from make synth with the ASAP7 standard-cell models and the project's macro models in Icarus. Every flop starts at X and the data inputs stay X throughout. Valid inputs are low, ready inputs are high, and the configuration inputs (cfg_*) hold the reset values of their registers. Each testbench (dv/gate/tb_gate_<unit>.v) applies reset for 16 cycles and checks that the top-level ports the unit drives are idle. It then requires every watched output to be 0 or 1 in that reset cycle and in the 64 cycles after reset. The watched outputs are the valid and ready of every port, the interrupts and flags, and the state that fi_ctrl reads back through a register at any time or that another unit uses as control (cfg_*, page_free, events_room, idle and busy). Data words and fields qualified by a valid are not watched. The target is outside CI.

Icarus takes about 10 KB for each cell instance, so the whole fi_fft netlist (409,606 cells) does not build within 4 GB. Each netlist is therefore cut in Yosys (dv/gate/gate_cone.tcl) to the fan-in cone of the watched outputs. Yosys reads the slow-corner Liberty files of the cells and macros as boxes, for their pin directions, and for the own netlist of fi_eq also the part wrappers of dv/gate/fi_eq_parts.v. It then reads the unit netlist, selects the watched output ports, expands that selection with ``%ci*`` through cells, flops, macros and parts back to the unit's inputs, deletes every other cell and writes the netlist again with all its declarations. Yosys selects whole wires, so the cone is found on a copy with every port split into bits (splitnets -ports). Otherwise an output bus that the unit also reads would pull the drivers of all its bits into the cone. The cells in the cone are unchanged, and a cell outside it cannot reach a watched output, so the check gives the result of the whole netlist. The watched ports are listed once, in dv/gate/<testbench>.ports (tb_gate_cpml.ports for fi_cpml), one unit port a line and separated by commas. The testbench includes that file as the body of its ``watched`` concatenation, the cut reads the same file, and the ports of ``low_in_reset`` are among them. Reading a netlist of 400,000 cells takes Yosys about 3.5 GB, so the cut runs under a memory cap of its own.

The cut was compared cell by cell with the netlist walk that it replaced, which in addition stopped at flops more than 82 stages from the watched outputs (the cut has no such limit). On the netlists of ``make synth UNIT=<unit>`` both keep the same watched ports and the same cells of fi_pilot (799 of 17,650), fi_ingress (9,583 of 62,094), fi_ctrl (91,226 of 125,016) and fi_fft (4,016 of 407,638, the netlist and testbench from before the event queues). Yosys took 6 s, 20 s, 59 s and 220 s for them and at most 4.0 GB. On fi_ssb the cut keeps 85,311 of 118,397 cells and the walk kept 84,960. The 351 cells more are all more than 82 flop stages from the watched outputs, so they cannot change the result of a run, and without its stage limit the walk keeps the same 85,311 cells.

fi_eq is checked part by part. Linked with its ten parts, the cone of its watched outputs holds about a million cells (most of u_gram, u_wgt and u_load), and Icarus does not build it within 4 GB. Each part netlist (build/synth/fi_eq.<part>/netlist.v) therefore has its own testbench (dv/gate/tb_gate_eq_<part>.v) under the same rules, in which the inputs from the other parts are treated as ports (valids low, readies high, data X). The netlist of fi_eq's own logic runs the fi_eq testbench with the RTL of its parts, which dv/gate/fi_eq_parts.v wraps under the module names of the part netlists. A part is thus never checked against the gate-level outputs of its neighbours.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Variable
     - Effect
   * - ``GATE_UNITS``
     - Units to check, all twelve by default
   * - ``GATE_NETLISTS``
     - Folder that holds <unit>/netlist.v, used as it is. Without it, build/synth is used and a missing or stale netlist is synthesized first
   * - ``GATE_RTL=1``
     - The same testbenches on the unit RTL
   * - ``GATE_NO_RESET=1``
     - aresetn high from the start. A unit then passes only when its testbench reports an unknown output
   * - ``GATE_CONE=0``
     - The whole netlist, without the cut
   * - ``GATE_MEM_GB``, ``GATE_TIMEOUT``
     - Memory cap of the Icarus build and run (default 4) and time limit of a simulation (default 1,800 s)
   * - ``GATE_CONE_MEM_GB``
     - Memory cap of the cut (default 6)

Every run writes build/gate/<unit>/ (build/gate/fi_eq.<part>/ for a part, with .rtl or .no_reset appended for those runs), and prints the cells kept, the build and run times and the peak memory of each step.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Unit
     - Low in reset
     - Watched
   * - fi_ingress
     - s_rx0_tready to s_rx3_tready
     - s_rx*_tready, sv_valid, clip_valid, lane_err, pwr_valid, sv_index, slip_count, insert_count, nco_phase, clip_count
   * - fi_search
     - none
     - srch_busy, srch_done, rep_valid, srch_peaks
   * - fi_cpml
     - none
     - est_valid, events_room, acq_valid, sco
   * - fi_loops
     - none
     - tl_valid, tl_boundary, tl_running, nco_valid, slip_valid, rep_valid, held_epochs, afc_word, tim_err
   * - fi_fft
     - none
     - page_start_valid, page_written_valid, page_drop_valid, events_room, ssb_rd_ready, ssb_rd_rvalid, ls_rd_ready, ls_rd_rvalid, eq_rd_ready, eq_rd_rvalid
   * - fi_ssb
     - m_pbch_tvalid
     - idle, wi_ready, done_valid, rd_valid, m_pbch_tvalid, rep_valid
   * - fi_pilot
     - none
     - setup_ready, pil_valid
   * - fi_ls
     - none
     - wi_ready, done_valid, rd_valid, pil_setup_valid, pil_ready, comb_valid, row_ready, cov_valid, pil_cfo_valid, fpt_valid, rep_valid
   * - fi_finterp
     - none
     - comb_ready, row_valid
   * - fi_tinterp
     - none
     - ti_set_ready, ti_rd_ready, ti_rsp_valid
   * - fi_eq
     - m_eq_tvalid
     - idle, wi_ready, done_valid, rd_valid, ti_set_valid, ti_rd_valid, m_eq_tvalid, rep_valid
   * - fi_eq.u_ctl
     - none
     - wi_ready, rd_valid, ti_set_valid, ti_rd_valid, fac_in_valid, el_valid, busy
   * - fi_eq.u_fac
     - none
     - out_valid
   * - fi_eq.u_fac_fifo
     - none
     - s_ready, m_valid, count
   * - fi_eq.u_front
     - none
     - in_ready, tok_valid, side_valid
   * - fi_eq.u_side
     - none
     - s_ready, m_valid, count
   * - fi_eq.u_gram
     - none
     - out_valid, fac_pop
   * - fi_eq.u_load
     - none
     - out_valid
   * - fi_eq.u_wgt
     - none
     - out_valid
   * - fi_eq.u_apply
     - none
     - side_ready, out_valid
   * - fi_eq.u_out
     - m_eq_tvalid
     - elem_release, m_eq_tvalid, done_valid, rep_valid, busy
   * - fi_ctrl
     - s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, m_meas_tvalid, irq_event, irq_error
     - those, flush, the five report readies (srch_rep_ready to eq_rep_ready), the request valids (place_valid, renum_valid, fw_nco_valid, tl_stop, srch_start, cpml_acq_start, ssb_wi_valid, ls_wi_valid, eq_wi_valid, coef_valid), page_free, every cfg_* field, srch_window and cpml_acq_log2n

The fi_ctrl testbench holds ssb_idle and eq_idle high, as the units behind them are idle after reset. The fi_eq.u_ctl testbench holds fac_made, fac_used and elem_release low, as they are pulses. The fi_fft testbench holds every bit of page_free high, as every page is free after reset. The page headers of fi_fft (page_hdr) are not watched, because fi_ssb, fi_ls and fi_eq register the header of a page only while they set up a work item on that page.

Gate-level top-level test
-------------------------

``make gate_top GATE_UNIT=<unit>`` runs one top-level test on fi_irx with the synthesized netlist of one unit in place of its RTL, under the same scoreboard as the RTL runs, so every output must equal the bit-true model. The file list is rtl/fi_irx.f without the unit's own file list, followed by the unit's netlist.v from make synth and the project's macro models. The cells are modelled from the Liberty functions of the synthesis libraries, which syn/gate_cells.tcl writes as Verilog with Yosys (cells.v in the run's folder under build/gate_top). The platform's Verilog cell models are not used, because under Verilator they put the sample index of the fi_ingress netlist one sample ahead of the RTL (see the results below). Yosys then flattens each netlist with these cell models into one module (flatten, then ``opt_clean -purge``, which merges the wires that only join ports and drops cells that drive nothing), and Verilator reads the flattened netlists (flat/<module>.v in the run's folder) in place of netlist.v. Macros stay instances, and so do the parts in the netlist of fi_eq's own logic. Left to Verilator, the inlining of the cell instances takes time that grows faster than the square of their number, and the builds of the units of about 400,000 cells were stopped in the Verilator front end after 31 to 54 minutes. A unit synthesized in parts (fi_eq) also brings the netlist of every part (build/synth/fi_eq.u_*), whose modules its own netlist instantiates. ``GATE_PARTS`` limits this to some of the parts, and every other part is then simulated as RTL through its wrapper in dv/gate/fi_eq_parts.v together with the files of rtl/eq/eq.f except fi_eq.v. Each wrapper is guarded by a define (FI_GATE_NETLIST_U_FAC for u_fac), which the script sets for every part that comes as a netlist, so a wrapper and a netlist of the same module never meet. A listed part without a netlist, or a name that is not a part of the unit, fails the run. Every other unit stays RTL. The target is outside CI.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Variable
     - Default
     - Meaning
   * - ``GATE_UNIT``
     - empty
     - the unit whose netlist replaces its RTL
   * - ``GATE_NETLISTS``
     - build/synth
     - the folder of a make synth run, which holds <unit>/netlist.v and, for fi_eq, <unit>.<part>/netlist.v
   * - ``GATE_PARTS``
     - all
     - the parts of a unit synthesized in parts that come as netlists, either all, none or a list (``GATE_PARTS="u_fac u_gram"``)
   * - ``GATE_TEST``
     - gate_smoke
     - the top-level test, run with the seed and arguments of its line in dv/tb/TESTS, except its timeout, for which ``GATE_TIMEOUT`` stands
   * - ``GATE_TIMEOUT``
     - 14400
     - wall-clock limit of the run in seconds
   * - ``GATE_REUSE``
     - 0
     - 1 runs ``GATE_TEST`` on the build of an earlier run of the same unit and parts, and fails if the netlists (by checksum), the flags or the source list differ from those of the build, or if a file that the build read is newer than the build

The testbench is built with the flags of the RTL build. The checkers of dv/sva that are bound inside the unit are left out, because the netlist is flattened and has none of their signals, and so is the epoch checker of fi_irx when the netlist is that of fi_ctrl, fi_loops or fi_ls, whose registers it reads. They are also left out when some parts of fi_eq come as RTL. The leaf checkers (fi_fifo, fi_ram_sp and the others) stay bound to the leaf instances of the other units. The cells are simulated without delay, because Verilator ignores specify blocks, so the run checks function and not timing. Verilator is two-state, and the flops start from random values (``+verilator+rand+reset+2``) as in the RTL runs, so the test also requires that reset brings the netlist into a known state. Unknown values are checked by make gate_check in Icarus.

The test is ``gate_smoke``, the acquisition of acq_pdsch at 512 points and 24 PRBs with both loops closed. It searches the first SSB burst, loads the coarse NCO and places the timeline from the best peak, runs the SSB job of the second burst and schedules a rank-1 MMSE PDSCH job of 12 PRBs in slot 4 from the cell identity of the SSB record. Every unit takes part. The peak list, the SEARCH, SSB, RS, JOB, EQ and LOOPS records, m_pbch, m_eq and the front-end registers are compared with the model. The test takes about 170,000 cycles and 40 s of CPU time on the RTL.

The flattening is timed on its own. The build time is the wall time of Verilator and of the C++ compile that follows it with two jobs (``JOBS=2``). Verilator runs without its own build step, so that the memory of its front end is released before the compile starts. The peak memory is the largest resident set of one process of the build or the run, as /usr/bin/time -v reports it. The figures of each unit are written to build/gate_top/<unit>/summary.txt, and those of a test run on an earlier build to summary_<test>.txt beside it. A run with RTL parts is written to a folder named after the parts that were netlists (build/gate_top/fi_eq+u_fac, build/gate_top/fi_eq+none), and its summary line lists those parts and counts the cells of the netlists that were used.

Equivalence check
-----------------

syn/equiv.tcl checks a unit netlist against its RTL formally, without a simulator. The RTL is read as synthesis reads it (read_slang), flattened and its memories mapped to flops. The netlist is read with the combinational and flop functions of the ASAP7 Liberty files. A macro is a blackbox on both sides and is turned into ports of its instance name, so that its outputs are common inputs of the two designs and its inputs are compared like outputs. Yosys builds a miter of the two, with every flop of both sides starting at zero, and writes it as AIGER. ABC then proves the miter output constant by signal correspondence (scorr) followed by dprove. The check passes only when ABC reports the networks equivalent, so an undecided proof fails. OUTPUTS restricts the miter to the cones of the named outputs, which keeps the proof small where the whole unit holds many multipliers.

.. code-block:: sh

   UNIT=fi_ingress OUTPUTS="sv_index sv_valid" yosys -c syn/equiv.tcl

The ABC log is written to equiv.txt beside the netlist (``NETLIST`` names another one).

Results
-------

The figures below are from the revision of the RTL present when they were measured. Synthesis figures are at the slow corner with the default effort. Cells are the mapped cells from Yosys before buffering, and areas include the macros.

Units
~~~~~

Each line was measured with ``make synth UNIT=<unit>``. Slack is the worst setup slack after buffering, and reset slack that of the worst path from aresetn. Cells include the macros, and flops are flop cells.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 12 10 14 14

   * - Unit
     - Cells
     - Area (um2)
     - Flops
     - Macros
     - Slack (ps)
     - Reset slack (ps)
   * - fi_ingress
     - 62,094
     - 8,245
     - 4,919
     - 0
     - +1,292.2
     - +1,478.8
   * - fi_search
     - 154,943
     - 29,903
     - 14,496
     - 29
     - +837.3
     - +1,659.0
   * - fi_cpml
     - 90,778
     - 17,384
     - 8,315
     - 40
     - +1,263.3
     - +1,856.9
   * - fi_loops
     - 38,804
     - 5,273
     - 5,521
     - 0
     - +1,116.8
     - +1,780.7
   * - fi_fft
     - 409,606
     - 421,854
     - 32,212
     - 1,045
     - +1,098.0
     - +1,226.8
   * - fi_ssb
     - 119,084
     - 16,231
     - 11,249
     - 0
     - +1,269.2
     - +1,641.8
   * - fi_pilot
     - 17,650
     - 2,304
     - 1,017
     - 0
     - +1,321.8
     - +1,477.9
   * - fi_ls
     - 420,024
     - 65,387
     - 32,967
     - 76
     - +785.5
     - +1,325.1
   * - fi_finterp
     - 398,090
     - 52,955
     - 20,220
     - 12
     - +951.8
     - +1,389.4
   * - fi_tinterp
     - 417,943
     - 497,558
     - 17,248
     - 396
     - +1,052.5
     - +1,458.0
   * - fi_ctrl
     - 125,405
     - 16,609
     - 12,702
     - 12
     - +367.3
     - +1,141.7
   * - fi_eq
     - 1,492,436
     - 222,931
     - 134,786
     - 217
     - +711.1
     - +809.7

Every unit meets 2,778 ps at the slow corner, fi_ctrl with the least margin (+367.3 ps, from the input page_start_slot[1] to the trigger register of u_jobs, within the input delay of the constraint file). Every line is from one run of the current RTL with ``SYNTH_JOBS=1``, fi_eq with its ten parts one at a time. The runs took 1 to 13 minutes per unit (fi_finterp, fi_tinterp and fi_ls the longest) and 49 minutes for fi_eq with its parts, on a machine shared with other builds and tests. The ten units whose RTL did not change since their previous runs gave the same cells, area, flops and slacks again. The worst reset path of most units ends at an output port or a flop whose reset gate is fed by the reset tree that repair_design builds, and in fi_eq at fac_inflight_reg of its own logic, whose reset net is not repaired in the run that links the parts.

The ABC mapping is not exactly repeatable under a shared load, so a unit whose RTL has not changed can come out a few hundred cells apart between runs (fi_eq.u_gram had 425,433 cells in one run and 424,381 in the run above).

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
     - 424,381
     - 57,416
     - 27,563
     - 0
     - +1,036.7
   * - u_wgt
     - 398,442
     - 52,456
     - 28,399
     - 0
     - +805.0
   * - u_apply
     - 220,353
     - 28,913
     - 13,368
     - 0
     - +1,033.2
   * - u_fac
     - 167,948
     - 24,795
     - 25,944
     - 0
     - +953.4
   * - u_load
     - 157,920
     - 25,021
     - 22,868
     - 24
     - +711.1
   * - u_ctl
     - 42,984
     - 10,419
     - 7,367
     - 55
     - +1,039.9
   * - u_front
     - 37,453
     - 5,052
     - 3,714
     - 0
     - +987.2
   * - u_out
     - 22,881
     - 5,865
     - 3,437
     - 10
     - +1,185.3
   * - u_side
     - 16,071
     - 11,756
     - 1,401
     - 120
     - +1,677.3
   * - u_fac_fifo
     - 3,955
     - 1,232
     - 718
     - 8
     - +1,740.2

The worst slack of fi_eq (+711.1 ps) is the input path of u_load from in_q[143] to u_qnorm.lrs_1_reg[2], timed in the run of u_load with the input delay of the constraint file. The worst register-to-register path inside a part has +805.0 ps (u_wgt, second_vn to g_vnorm[0].u_norm.lrs_1_reg[2]), and the worst path between parts +809.7 ps, from the fi_eq input aresetn to fac_inflight_reg[0]. No endpoint of fi_eq violates.

Whole design
~~~~~~~~~~~~

Measured with ``make synth UNIT=link`` from the unit runs of the Units table.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - fi_irx
   * - Cells
     - 3,746,858
   * - Area
     - 1,356,635 um2
   * - Flops
     - 295,652
   * - Macros
     - 1,827
   * - Worst setup slack
     - +367.3 ps (inside fi_ctrl)
   * - Worst setup slack between units
     - +765.2 ps
   * - Worst reset slack
     - +809.7 ps (aresetn into fi_eq)
   * - Violating endpoints
     - 0

The macros are 954 fakeram7_256x32, 164 fakeram7_256x256, 264 fakeram7_64x28, 41 fakeram7_256x34, 13 fakeram7_64x25, 5 fakeram7_128x64, 4 fakeram7_64x256, 342 fakeregfile_32x46, 34 fakeregfile_128x64 and 6 fakeregfile_64x64. The paths between units with the least slack run from the page_start_slot outputs of fi_fft into fi_ctrl. The reset reaches every unit from the aresetn port through the top-level wiring, and the table below gives its slack where it is the worst path into a unit.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Unit
     - Slack in (ps)
     - Worst path into the unit
   * - fi_ctrl
     - +765.2
     - u_fft/page_start_slot[1] to u_ctrl/page_start_slot[1]
   * - fi_eq
     - +809.7
     - aresetn to u_eq/aresetn
   * - fi_loops
     - +923.7
     - aresetn to u_loops/rep_ready
   * - fi_ls
     - +972.1
     - aresetn to u_ls/comb_ready
   * - fi_ssb
     - +1,140.5
     - aresetn to u_ssb/rd_ready
   * - fi_finterp
     - +1,194.5
     - u_finterp/row_sc[2] to u_finterp/row_ready
   * - fi_search
     - +1,227.0
     - u_ctrl/cfg_fft_log2[1] to u_search/cfg_fft_log2[1]
   * - fi_fft
     - +1,285.0
     - aresetn to u_fft/ls_rd_valid
   * - fi_pilot
     - +1,338.6
     - aresetn to u_pilot/pil_ready
   * - fi_tinterp
     - +1,428.7
     - u_finterp/row_sc[2] to u_tinterp/row_ready
   * - fi_cpml
     - +1,706.9
     - u_ingress/sv_index[2] to u_cpml/sv_index[2]
   * - fi_ingress
     - +1,729.1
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

The blocks of syn/pnr_blocks.txt are listed below with the cells of the flow's own synthesis step (``make ... synth`` with the block's line), which includes the macros. fi_ingress synthesizes to 67,387 cells in the flow, so it is laid out by sub-module like the larger units. The worst paths are those of ``make synth`` for fi_ingress, fi_search, fi_cpml, fi_ssb, fi_eq and fi_ctrl. No timing report of fi_fft, fi_ls, fi_finterp or fi_tinterp was at hand, so the block of each of these units was chosen from the RTL structure as its deepest arithmetic pipeline, and not from make synth.

.. list-table::
   :header-rows: 1
   :widths: 16 12 26 10 36

   * - Block
     - Unit
     - Top module, parameters
     - Cells
     - Reason
   * - fi_pilot
     - fi_pilot
     - fi_pilot
     - 17,959
     - Whole unit
   * - fi_loops
     - fi_loops
     - fi_loops
     - 37,402
     - Whole unit
   * - fi_ingress_meas
     - fi_ingress
     - fi_ingress_meas
     - 22,681
     - Worst paths, cfg_pwr_log2win to u_meas.window_count_reg
   * - fi_search_peak
     - fi_search
     - fi_search_peak
     - 4,342
     - Worst paths, cfg_fft_log2 to u_peak.hist_reg
   * - fi_cpml_final
     - fi_cpml
     - fi_cpml_final
     - 5,964
     - Worst paths into a sub-module, cfg_gate to u_final.pos_reg
   * - fi_fft_twmul
     - fi_fft
     - fi_fft_twmul, IN_W 18, OUT_W 18
     - 8,497
     - Twiddle multiplier of the second SDF stage, from the RTL structure
   * - fi_fft_bank
     - fi_fft
     - fi_ram_sp, WIDTH 128, DEPTH 512, ADDR_W 12
     - 300
     - One bank of the page ring at 512 of its 3,276 words, 8 fakeram7_256x32 in two rows
   * - fi_ssb_sss
     - fi_ssb
     - fi_ssb_sss
     - 21,630
     - Worst paths, u_sss.cs_im_reg to u_sss.sq_im_reg
   * - fi_ls_cordic
     - fi_ls
     - fi_cordic, W 18, ITER 16, ANGLE_W 16, VECTORING 1
     - 12,954
     - CORDIC of u_tail.u_meas, from the RTL structure
   * - fi_finterp_plan
     - fi_finterp
     - fi_finterp_plan
     - 6,191
     - Phase plan with its phasor, from the RTL structure
   * - fi_tinterp_bank
     - fi_tinterp
     - fi_tinterp_bank, WIDTH 512, DEPTH 512, ADDR_W 12
     - 1,677
     - One row-store bank (g_entry[e].u_rows) with the 526 registers of its macro pins, at 512 of its 3,276 words and the real row width of 512 bits, 4 fakeram7_256x256, from the RTL structure
   * - fi_eq_qnorm
     - fi_eq
     - fi_eq_bnorm, N 16, W 36, TRUNC 0
     - 8,363
     - Worst paths, in_q to u_load.u_qnorm.lrs_1_reg, at half of its 32 entries
   * - fi_ctrl_commit
     - fi_ctrl
     - fi_ctrl_commit
     - 8,072
     - Worst paths, page_drop_slot through u_jobs.u_commit to u_jobs.commit_amount_reg

Some sub-modules that hold the worst paths could not be laid out as they are. fi_eq_load (u_load) has 169,468 cells in make synth and no size parameter, so the block is its normalizer u_qnorm at 16 entries instead of 32 (16,247 cells at 32). Its leading-sign tree is one level shallower than in the unit. fi_ctrl_jobs (u_jobs) synthesizes to 103,339 cells in the flow and has no size parameter, so the block is its combinational commit decision u_commit, which has no clock port. fi_finterp_filter multiplies 128 pairs of 16-bit coefficient and sample words in one cycle, which at the size of fi_cmul_16 (four such products in 7,387 cells) comes to about 236,000 cells. Its flow synthesis was stopped, and fi_finterp is represented by its phase plan. The arithmetic of fi_tinterp is in fi_tinterp itself and its only sub-modules are the store banks (fi_tinterp_bank). fi_fft_twiddle at the second stage has 36,485 cells, so only one of its four multipliers is laid out.

The table below names for each block the paths that leave it. The input or output delay of the constraint file stands in for the unit's logic on the other side of these ports, so their slack is not that of the unit.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Block
     - Paths that leave the block
   * - fi_ingress_meas
     - Inputs through logic to registers. The worst path of the unit starts at the unit input cfg_pwr_log2win and is the same in the block.
   * - fi_search_peak
     - Inputs through logic to registers, peak_count from registers through logic. In the unit the worst path starts at cfg_fft_log2 and passes through fi_search before it enters u_peak.
   * - fi_cpml_final
     - Inputs through logic to registers. The worst path into u_final starts at the unit input cfg_gate and is the same in the block.
   * - fi_fft_twmul
     - Inputs through the first multiplier stage to its registers. In the unit in_re and in_im come from registers of fi_fft_twiddle, so the block adds 555.6 ps in front of them, and cos and sin come from the table of fi_fft_sincos.
   * - fi_fft_bank
     - Address, enable and write data to the macro pins, and read data from the macros through the column multiplexer to rdata
   * - fi_tinterp_bank
     - Address, enable, write enable and write data to the bank registers, and read data from the macros through the column multiplexer to rdata. In the unit the inputs come from the request multiplexers of fi_tinterp, and rdata goes through the entry select of the four list positions to r1_data_reg.
   * - fi_ssb_sss
     - Inputs through logic to the accumulators. The worst path of the unit is between registers inside the block.
   * - fi_ls_cordic
     - Inputs through the pre-rotation to the registers of the first iteration
   * - fi_finterp_plan
     - Inputs through logic to registers, and unit_space from inputs and registers through logic
   * - fi_eq_qnorm
     - in_data through the leading-sign count to lrs_1_reg. In the unit the sum logic of fi_eq_load precedes it.
   * - fi_ctrl_commit
     - Every path, from input to output. The constraint file leaves 1,666.8 ps for its logic, while the path of the unit, from the input page_drop_slot to commit_amount_reg, has 2,222.4 ps less the setup time of the flop.

Results of ``make pnr`` follow, two blocks at a time. Cells are those of the final layout without fill and tap cells, area is that of the standard cells and macros, and slack is from the extracted parasitics with propagated clocks. Every block passes on the current RTL.

.. list-table::
   :header-rows: 1
   :widths: 12 9 7 7 6 7 7 7 7 7 8 8 8

   * - Block
     - Unit
     - Cells
     - Area (um2)
     - Util. (%)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Unrouted nets
     - Router violations
     - Run time
     - Peak memory
   * - fi_pilot
     - fi_pilot
     - 17,730
     - 2,352
     - 41.0
     - +1,156.6
     - +67.9
     - +1,468.6
     - +27.7
     - 0
     - 0
     - 1 h 16 min
     - 11.1 GB
   * - fi_loops
     - fi_loops
     - 44,244
     - 5,901.0
     - 34.0
     - +258.7
     - +54.7
     - +1,317.2
     - +21.3
     - 0
     - 0
     - 1 h 39 min
     - 13.3 GB
   * - fi_ingress_meas
     - fi_ingress
     - 23,180
     - 2,943
     - 41.7
     - +636.9
     - +56.7
     - +1,511.2
     - +20.3
     - 0
     - 0
     - 44 min
     - 6.8 GB
   * - fi_search_peak
     - fi_search
     - 4,664
     - 702
     - 43.1
     - +1,519.6
     - +10.3
     - +1,894.0
     - +11.3
     - 0
     - 0
     - 15 min
     - 2.5 GB
   * - fi_cpml_final
     - fi_cpml
     - 7,157
     - 916.5
     - 45.9
     - +1,540.9
     - +30.1
     - +1,616.1
     - +13.6
     - 0
     - 0
     - 18 min
     - 2.8 GB
   * - fi_fft_twmul
     - fi_fft
     - 8,373
     - 1,096
     - 41.1
     - +703.7
     - +41.2
     - +1,533.9
     - +16.5
     - 0
     - 0
     - 16 min
     - 3.3 GB
   * - fi_fft_bank
     - fi_fft
     - 2,651
     - 3,068
     - 16.2
     - +1,525.3
     - +67.5
     - +1,778.1
     - +25.5
     - 0
     - 0
     - 14 min
     - 3.0 GB
   * - fi_ssb_sss
     - fi_ssb
     - 21,025
     - 2,786
     - 41.0
     - +519.6
     - +67.6
     - +1,456.7
     - +32.9
     - 0
     - 0
     - 53 min
     - 6.7 GB
   * - fi_ls_cordic
     - fi_ls
     - 13,110
     - 1,858
     - 41.6
     - +1,182.7
     - +63.0
     - +1,875.1
     - +31.5
     - 0
     - 0
     - 26 min
     - 4.5 GB
   * - fi_finterp_plan
     - fi_finterp
     - 6,103
     - 754
     - 41.2
     - +1,049.6
     - +20.4
     - +1,518.3
     - +13.2
     - 0
     - 0
     - 36 min
     - 3.2 GB
   * - fi_tinterp_bank
     - fi_tinterp
     - 6,393
     - 11,856
     - 75.5
     - +1,195.7
     - +27.2
     - +1,664.8
     - +11.4
     - 0
     - 0
     - 22 min
     - 3.6 GB
   * - fi_eq_qnorm
     - fi_eq
     - 12,707
     - 1,452
     - 53.3
     - +1,408.8
     - +41.9
     - +1,885.8
     - +7.3
     - 0
     - 0
     - 1 h 7 min
     - 5.1 GB
   * - fi_ctrl_commit
     - fi_ctrl
     - 10,372
     - 1,022
     - 30.0
     - +158.6
     - +105.3
     - +976.5
     - +72.0
     - 0
     - 0
     - 22 min
     - 2.4 GB

Each block was run from the syn/ files of main at the time it started, with ``make pnr PNR_BLOCKS=<block>`` and at most two blocks at a time. fi_loops, fi_ingress_meas, fi_search_peak, fi_cpml_final, fi_fft_twmul, fi_fft_bank, fi_ssb_sss, fi_ls_cordic, fi_tinterp_bank, fi_eq_qnorm and fi_ctrl_commit were laid out again on a clean clone of revision d350fbe, whose layout scripts are those of the current revision, with ``NUM_CORES=3``, two at a time, and the run time and memory in the table are those of that run. They pass the sign-off check of that revision and gave the same cells, area and slack as their earlier runs. fi_pilot and fi_finterp_plan were not laid out again, for lack of time. They were laid out on revisions 00a0838 and 751138a with ``NUM_CORES=2``. No file of these two blocks has changed since their runs apart from one added define, and syn/config.mk and syn/constraint.sdc are those of the runs, so the results stand for the current RTL. They were checked with the sign-off script of their time, which had the same pass rule but not the checks of the clock period, check_setup and the final SDC. On netlists from the flow's synthesis step of the current files of every block, check_setup reports nothing and the clock has the period of the constraint file. The later RTL changes (fi_ctrl_axil, fi_ctrl_meas, fi_ctrl_regs, fi_eq_ctl, fi_eq_out, fi_ls, fi_ls_corr, fi_ls_meas, fi_ls_tail and fi_ssb_out) lie outside every block. fi_pilot peaks at 11.1 GB, so two layouts of its size cannot run at once on a machine of 23 GB with other work.

The RAM bank blocks were first laid out at the size of the design. The fi_fft page-ring bank at 3,276 words (52 fakeram7_256x32) failed in clock-tree synthesis. Its input ports reach the macro pins with no register, and after the clock tree the hold repair stopped at the flow's buffer limit with -506.8 ps at a macro write-data pin (2,084 endpoints, 1,531 buffers, an average clock sink wire of 334 um). Both banks were then reduced to 512 words. At 40% utilization the eight macros of fi_fft_bank did not tile (MPL-0003), so it is placed at 15%. With the flow's buffer limit it failed hold by -152.5 ps, and with syn/pnr_hold.tcl it passes with 2,002 hold buffers. fi_tinterp_bank, then a bare fi_ram_sp with 4 fakeram7_256x256, failed hold by -370.1 ps at a macro write-enable pin with the flow's limit and by -275.6 ps with syn/pnr_hold.tcl (5,275 buffers), both in clock-tree synthesis. In the unit, both banks are fed from flops on the same clock tree, so these hold paths are those of the block's ports against the 20 ps minimum input delay of the constraint file.

fi_tinterp's stores were then split into banks that register their own macro inputs, and the block became one of them. In the fi_tinterp of that time every store was a fi_ram_sp whose enable, write enable, address and write data were multiplexers of fi_tinterp state and ports, so the block could only be the bare RAM, with its ports on the macro pins. Every row store (g_entry[e].u_rows) and covariance store (g_entry[e].u_cov) is now a fi_tinterp_bank: one fi_ram_sp behind one register for each of en, we, addr and wdata, shared by reads and writes, with only the enable reset. Read data leave the macros through the column multiplexer without a register, as in the fi_ram_sp before, and in the unit they go through the entry select to r1_data_reg as before. A request is done one cycle after fi_tinterp makes it, so its read data arrive two cycles after it, and fi_tinterp takes one more pipeline stage for the rows (response six cycles after the read instead of five) and keeps its current and next bundle covariance one cycle behind the reads. Every output of fi_tinterp keeps its value and order. The block is a part of the unit as it is. Every macro pin is driven from a flop of the block, and its ports reach flops with no logic between (the enable through its reset gate), as those of fi_eq_qnorm do, so it keeps syn/pnr_hold.tcl. The registers are 526 flops in a row bank and 288 in a covariance bank, and the longer pipeline adds two more. fi_tinterp_bank at 512 words has 1,677 cells in the flow's synthesis against 1,150 for the bare RAM. In the flattened unit the write-data registers of the six row banks, which all take the same row every cycle, are merged into one by Yosys, as are those of the six covariance banks, so ``make synth UNIT=fi_tinterp`` gains 937 flops (Synthesis).

In this form the block failed hold in clock-tree synthesis in two attempts with the flow's floorplan at 40% utilization, both with ``NUM_CORES=3``. In both runs the hold repair stopped at its maximum buffer count.

.. list-table::
   :header-rows: 1
   :widths: 14 30 14 14 14 14

   * - Revision
     - Floorplan
     - Worst hold before repair (ps)
     - Worst hold after repair (ps)
     - Hold buffers
     - Violating endpoints
   * - 9430fd8
     - pins placed by the flow around the die
     - -387.8 (WC)
     - -371.1 (WC)
     - 5,645
     - 1,164
   * - dad4e9c
     - inputs on the bottom edge, read data on the left
     - -405.6
     - -197.6
     - 5,442
     - 538

The cause was the insertion delay of the register clock tree. With the flow's floorplan the four macros stood in a row along the bottom of a die of 171 um with their pins in channels of 4 um, so the 526 flops spread over 96 by 152 um between the port pins and the macro pins. The clock reached them about 425 ps (WC) after the clock port before repair, 140 ps of it in the wire from the port at the corner of the die to the root buffer and 157 ps in a leaf stage, against the 20 ps minimum input delay of the constraint file. The floorplan of syn/pnr_bank_macros.tcl and syn/pnr_bank_io.tcl (see Layout flow) gathers the flops in one channel of 16 um between facing macro pins, and the worst hold slack before repair went from -405.6 ps to -183.8 ps, with the clock reaching the flops 209 ps after the port. These trials ran the flow to clock-tree synthesis without repair, on the same placement:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Clock tree settings
     - Worst hold before repair (ps)
     - Total negative hold slack (ps)
   * - flow defaults (BUFx24, clusters of 10)
     - -183.8
     - -76,318
   * - clusters of up to 12 sinks within 20 um
     - -239.1
     - -97,213
   * - BUFx24, clusters of up to 30 sinks within 100 um
     - -172.6
     - -70,985
   * - buffers every 30 um (CTS_BUF_DISTANCE)
     - -202.4
     - -83,418
   * - BUFx12f
     - -159.0
     - -64,834
   * - BUFx12f, clusters of up to 30 sinks
     - -151.2
     - -60,111
   * - BUFx16f, clusters of up to 30 sinks
     - -153.8
     - -62,829
   * - BUFx8, clusters of up to 30 sinks
     - -198.6
     - -81,680
   * - BUFx12f, clusters of up to 30 sinks, data pins on the left and right edges at the heights of the macro pins
     - -155.5
     - -72,337

A fence region that held the flops in a box of 12 by 40 um at the centre of the channel stopped in detailed placement (DPL-0017), because global placement does not keep instances in a region. Complete runs of the new floorplan, each with ``PNR_BLOCKS=fi_tinterp_bank NUM_CORES=2`` on the RTL of the current revision, follow. The last setting was then run again within the full run on revision d350fbe with ``NUM_CORES=3`` and gave the same figures (Results table).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Settings
     - Result
     - Hold buffers
   * - flow clock tree, no hold margin, macros placed on the site grid by the database
     - met hold after repair (+0.017 ps), stopped in detailed routing (DRT-0255) at read-data pins of one macro, which place_macro would have aligned with the routing tracks
     - 3,592
   * - as above with place_macro, which aligns the pins with the tracks
     - hold repair stopped at its buffer limit with -19.0 ps
     - 4,057
   * - BUFx12f, clusters of up to 30 sinks, no hold margin
     - routed, but hold -6.4 ps at BC from the extracted parasitics (+2.0 ps at WC)
     - 2,617
   * - BUFx12f, clusters of up to 30 sinks, 15 ps hold margin (the line of syn/pnr_blocks.txt)
     - passes, hold +27.2 ps (WC) and +11.4 ps (BC)
     - 3,574

fi_eq_qnorm failed hold in clock-tree synthesis by -84.4 ps with the flow's buffer limit, because its 576 data inputs reach flops directly, and it is run with syn/pnr_hold.tcl. Its first run with that script met setup and hold after global routing and was stopped in detailed routing with 3,499 violations, and its second run passes. fi_ctrl_commit failed pin placement at 40% (2,400 pins on a 193 um perimeter) and is placed at 25%. Its first run at 25% was stopped in detailed routing with 4,063 violations, and its second run passes with the least setup margin of all blocks (+158.6 ps at WC).

fi_loops is laid out whole at 30% utilization (``@CORE_UTILIZATION=30`` in its line of syn/pnr_blocks.txt), because global routing congested at 40% in an earlier attempt. The line above is from revision d350fbe with ``NUM_CORES=3`` beside one other layout, and revision dad4e9c gave the same cells and slack with ``NUM_CORES=4`` in 46 min and 14.0 GB. It has 44,422 nets, none unrouted. On revision c6607f1, before the lead rule for the first event of a placement and the discard of late estimates, the same setting had passed with 44,477 cells, +425.4 ps setup and +44.6 ps hold slack at WC, in 1 h 11 min and 13.8 GB beside one other layout.

Two earlier layouts of fi_loops ran on older revisions. One passed with 20,845 cells, +770.2 ps setup and +24.2 ps hold slack at the worst corner, in 2 h 8 min on 3 threads and 6.4 GB, before the numerology conversion states were added. The other was stopped in global routing after 3 h 7 min, with +429.7 ps setup slack at WC and +0.07 ps hold slack at BC after clock-tree synthesis.

Which parts of each unit are not laid out:

- fi_ingress: the four NCO lanes (u_nco), the slip and insert logic (u_align) and the logic of fi_ingress itself. The measurement u_meas passes.
- fi_search: u_mix, the half-band filters (u_hb), u_sat, u_corr, u_norm and the logic of fi_search itself. The peak list u_peak passes.
- fi_cpml: u_corr, u_search and the logic of fi_cpml itself. The final stage u_final passes.
- fi_loops: nothing, the whole unit passes.
- fi_fft: u_capture, u_inbuf, u_output, u_hdr, the SDF stages apart from one twiddle multiplier of the second stage, and the page ring apart from one bank, which passes at 512 of its 3,276 words.
- fi_ssb: u_rd, u_ls, u_cmac, u_eq, u_out, u_gold and the logic of fi_ssb itself. The SSS detector u_sss passes.
- fi_pilot: nothing, the whole unit passes.
- fi_ls: everything but one CORDIC of u_tail.u_meas, which passes.
- fi_finterp: u_filter and the logic of fi_finterp itself. The phase plan u_plan passes.
- fi_tinterp: everything but one row-store bank (g_entry[e].u_rows), which passes at 512 of its 3,276 words.
- fi_eq: everything but the normalizer u_load.u_qnorm, which passes at half of its 32 entries.
- fi_ctrl: everything but the commit decision u_jobs.u_commit, which passes.

Gate-level check
~~~~~~~~~~~~~~~~

Every line was run on the netlists of ``make synth UNIT=<unit>`` of the current RTL. fi_cpml, fi_ctrl, fi_loops and fi_tinterp were checked on the netlists of their runs in the Units table, in one run of ``make gate_check`` with ``GATE_UNITS`` set to them and a second with ``GATE_NO_RESET=1``. fi_fft and fi_ls were checked in the same way on the netlists of their runs in the Units table, after the change of the page hand-over and of the Doppler. The other units were checked in one earlier run of ``make gate_check GATE_NETLISTS=<folder>``, the runs without reset in a second one with ``GATE_NO_RESET=1`` beside it, and their netlists have not changed since. When the idle set-up shared by the testbenches moved into dv/gate/fi_gate_idle.vh, every unit was run with the testbenches from before and after that change, one unit at a time, with and without reset, on the netlists of a second make synth run of the same RTL (same cell counts). The results are those of the table and the paragraph below it in both, and the logs are identical apart from times and memory. A unit passes when every watched output was known in all 65 checked cycles and every port that must be idle in reset was low. Build is the cut and the Icarus build together, and memory is the largest of the three steps. The log of the fi_tinterp run keeps the time of the cut (92 s in Yosys) and the peak memory of each step, but not the Icarus build and run times, and the cone of the fi_loops run was not recorded. The cut of fi_ctrl keeps 40 watched ports. The Icarus builds of fi_cpml, fi_ctrl and fi_tinterp peaked at 849 MB, 889 MB and 452 MB. The earlier netlists of these four units passed as well, fi_cpml with 80,547 of 91,628 cells in the cone, fi_loops with 29,947 of 38,255, fi_ctrl with 91,226 of 125,016 and fi_tinterp with 46 of 410,374.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 14 14 24

   * - Unit
     - Cells
     - In the cone
     - Result
     - Without reset
     - Build, run, memory
   * - fi_ingress
     - 62,094
     - 9,583
     - passed
     - failed
     - 18 s, 1 s, 611 MB
   * - fi_search
     - 154,943
     - 154,830
     - passed
     - failed
     - 89 s, 18 s, 1,583 MB
   * - fi_cpml
     - 90,778
     - 79,779
     - passed
     - failed
     - 27 s, 7 s, 889 MB
   * - fi_loops
     - 38,804
     - not recorded
     - passed
     - failed
     - 9 s, 2 s, 406 MB (cut)
   * - fi_fft
     - 409,606
     - 5,221
     - passed
     - failed
     - 101 s, 0 s, 3,970 MB
   * - fi_ssb
     - 118,397
     - 85,311
     - passed
     - failed
     - 143 s, 9 s, 1,147 MB
   * - fi_pilot
     - 17,650
     - 799
     - passed
     - failed
     - 4 s, 0 s, 192 MB
   * - fi_ls
     - 420,024
     - 241,089
     - passed
     - failed
     - 157 s, 14 s, 3,899 MB
   * - fi_finterp
     - 398,090
     - 3,852
     - passed
     - failed
     - 93 s, 0 s, 3,704 MB
   * - fi_tinterp
     - 417,943
     - 47
     - passed
     - failed
     - cut 92 s, 4,088 MB
   * - fi_ctrl
     - 123,889
     - 90,183
     - passed
     - failed
     - 38 s, 6 s, 1,251 MB
   * - fi_eq, own logic
     - 58
     - 58
     - passed
     - failed
     - 3 s, 1 s, 103 MB
   * - fi_eq.u_apply
     - 217,817
     - 36
     - passed
     - passed
     - 52 s, 0 s, 2,020 MB
   * - fi_eq.u_ctl
     - 44,156
     - 5,463
     - passed
     - failed
     - 14 s, 0 s, 468 MB
   * - fi_eq.u_fac
     - 169,853
     - 122
     - passed
     - failed
     - 58 s, 0 s, 1,626 MB
   * - fi_eq.u_fac_fifo
     - 3,921
     - 108
     - passed
     - failed
     - 1 s, 0 s, 89 MB
   * - fi_eq.u_front
     - 38,008
     - 65
     - passed
     - failed
     - 9 s, 0 s, 409 MB
   * - fi_eq.u_gram
     - 425,433
     - 44
     - passed
     - failed
     - 108 s, 0 s, 3,932 MB
   * - fi_eq.u_load
     - 157,156
     - 108
     - passed
     - failed
     - 52 s, 0 s, 1,507 MB
   * - fi_eq.u_out
     - 24,439
     - 765
     - passed
     - failed
     - 6 s, 0 s, 270 MB
   * - fi_eq.u_side
     - 16,068
     - 183
     - passed
     - failed
     - 6 s, 0 s, 217 MB
   * - fi_eq.u_wgt
     - 403,131
     - 50
     - passed
     - failed
     - 104 s, 0 s, 3,762 MB

Without reset (``GATE_NO_RESET=1``), the testbench of every unit reports an unknown watched output in all 65 checked cycles, and so do those of fi_eq's own logic and of u_ctl, u_fac_fifo, u_front, u_out and u_side. The watched outputs of u_fac, u_load, u_wgt and u_gram come from valid pipelines that the low input valid fills within a few dozen cycles, so without reset they are unknown in 45, 38, 9 and 3 of the 65 cycles, and those runs fail as they must. The watched outputs of u_apply (side_ready and out_valid) are filled the same way within the 16 reset cycles, so its check does not depend on reset and the run without reset reports no unknown output, which ``make gate_check`` counts as a failure of that run. The fi_loops check watches afc_word, which read X after reset until the first timeline event, because the FFT-size shift register that rounds the frequency was not reset. That register is now reset, and the check passes on the netlist of the current RTL. On earlier netlists the whole netlists of fi_ingress (11 s, 9 s, 650 MB), fi_cpml (14 s, 12 s, 952 MB), fi_ssb (21 s, 19 s, 1,224 MB) and fi_pilot (3 s, 3 s, 191 MB) passed as well with ``GATE_CONE=0``.

Gate-level top-level test
~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate_top GATE_UNIT=<unit> JOBS=2`` passes on the netlists of all twelve units of the current RTL, every output of gate_smoke equal to the model (209 checks, 212 for fi_loops, whose run used the testbench and model of revision 3b6c401, which also compare the TL_POS reads of the lead rule). fi_eq ran in four builds chosen with ``GATE_PARTS``, each with the netlist of fi_eq's own logic and some of its ten parts, and with the other parts as RTL, so that every part was a netlist in one build. The netlists are those of the synthesis table. fi_cpml, fi_ctrl and fi_tinterp ran on their netlists of the current RTL, with the other units as the RTL of revision 9430fd8, before the lead rule of fi_loops, and fi_loops on its netlist with the other units as the RTL of revision 3b6c401. The other units ran earlier, with the RTL of that time around them, before the changes to fi_cpml, fi_ctrl, fi_loops and fi_tinterp. Their netlists have not changed since. Up to three builds ran at a time, beside make gate_check and the further tests below, so the wall times depend on that load.

.. list-table::
   :header-rows: 1
   :widths: 24 10 10 10 10 10 10 16

   * - Unit (fi_eq parts as netlists)
     - Netlist cells
     - Flatten, wall
     - Flatten peak memory
     - Build, wall
     - Build peak memory
     - Run, wall
     - Result
   * - fi_ingress
     - 62,094
     - 28 s
     - 1.13 GB
     - 463 s
     - 1.38 GB
     - 55 s
     - passes, 209 checks
   * - fi_search
     - 154,943
     - 62 s
     - 2.75 GB
     - 844 s
     - 2.68 GB
     - 67 s
     - passes, 209 checks
   * - fi_cpml
     - 90,778
     - 36 s
     - 1.64 GB
     - 452 s
     - 1.78 GB
     - 33 s
     - passes, 209 checks
   * - fi_loops
     - 38,804
     - 10 s
     - 0.64 GB
     - 201 s
     - 1.29 GB
     - 24 s
     - passes, 212 checks
   * - fi_fft
     - 409,606
     - 180 s
     - 7.18 GB
     - 1,562 s
     - 6.70 GB
     - 127 s
     - passes, 214 checks
   * - fi_ssb
     - 119,084
     - 33 s
     - 2.12 GB
     - 466 s
     - 2.18 GB
     - 44 s
     - passes, 214 checks
   * - fi_pilot
     - 17,650
     - 8 s
     - 0.32 GB
     - 264 s
     - 1.14 GB
     - 35 s
     - passes, 209 checks
   * - fi_ls
     - 420,024
     - 176 s
     - 7.44 GB
     - 1,990 s
     - 7.11 GB
     - 141 s
     - passes, 214 checks
   * - fi_finterp
     - 398,090
     - 204 s
     - 7.20 GB
     - 2,348 s
     - 7.04 GB
     - 151 s
     - passes, 209 checks
   * - fi_tinterp
     - 417,943
     - 207 s
     - 7.53 GB
     - 1,555 s
     - 7.43 GB
     - 85 s
     - passes, 209 checks
   * - fi_eq, u_gram
     - 425,481
     - 217 s
     - 7.85 GB
     - 2,458 s
     - 7.82 GB
     - 295 s
     - passes, 209 checks
   * - fi_eq, u_wgt
     - 403,179
     - 208 s
     - 7.20 GB
     - 2,346 s
     - 6.91 GB
     - 151 s
     - passes, 209 checks
   * - fi_eq, u_fac, u_apply
     - 387,718
     - 231 s
     - 4.65 GB
     - 2,028 s
     - 6.58 GB
     - 201 s
     - passes, 209 checks
   * - fi_eq, u_ctl, u_fac_fifo, u_front, u_side, u_load, u_out
     - 281,312
     - 70 s
     - 2.86 GB
     - 823 s
     - 4.02 GB
     - 64 s
     - passes, 214 checks
   * - fi_ctrl
     - 125,405
     - 34 s
     - 1.99 GB
     - 340 s
     - 1.70 GB
     - 35 s
     - passes, 214 checks

The lines of fi_fft and fi_ls are from the netlists of the Units table and the testbench of the current revision, whose gate_smoke makes 214 checks, built two at a time beside the synthesis of the other units. On the same builds with ``GATE_REUSE=1``, fi_fft passes ``clip_ready_a`` and ``clip_stall_a`` (241 s and 242 s), the clip bursts after the FFT window at the real sample rate of N = 256, and fi_ls passes ``doppler_exp_a``, ``doppler_exp_d``, ``spread_flat_a`` and ``spread_flat_d`` (34 s, 35 s, 13 s and 27 s), the Doppler of RS pages with different exponents and the flat-channel spread. The lines of fi_ctrl, fi_ssb and the fi_eq build with u_ctl and u_out are from the netlists of the Units table and the testbench of an earlier revision with the same gate_smoke. On the same builds, fi_ctrl and fi_ssb pass ``reset_edge_ports`` and ``reset_edge_one`` with ``GATE_REUSE=1``, so their gated port valids and interrupts are idle at every edge in reset in the netlists too. The other lines are from netlists of an earlier synthesis of the same RTL. On their earlier netlists fi_cpml (91,628 cells), fi_loops (38,255), fi_tinterp (410,374) and fi_ctrl (125,016) passed gate_smoke as well.

The whole of fi_eq (1,500,030 cells) was not built in one piece. The Verilator front end needed about 7 GB for each 400,000 flattened cells (the build peaks above), so the whole unit would need an estimated 25 GB, more than the machine's 23 GB, and it was not tried.

gate_smoke runs one rank-1 MMSE job. Twenty more tests of dv/tb/TESTS then ran on every build above with ``GATE_REUSE=1`` and ``GATE_TIMEOUT=2400``: port_idle, reg_first_access, reset_traffic, reset_jobs, reset_queued, flush_front, flush_page, slip_dmrs, clip_burst, numerology_change, pdsch_r1, pdsch_r2_irc, pdsch_r3_zf, pdsch_r4_pair, pdsch_15k, pdcch, ssb_lmax8_hf1, loops_cfo, acq_ssb, random_1. They cover reset under traffic and with queued jobs, the first register access after reset, flushes, a sample slip in a DMRS symbol, clipping, a numerology change, ranks 1 to 4 with IRC, ZF and per-pair weights, PDCCH, 15 kHz, SSB detection and acquisition, the frequency loop and one random plan. The four fi_eq builds also ran pdsch_r4_perre, rank_deficient_mmse and rank_deficient_zf. All 312 runs pass, every output equal to the model, the longest in 480 s. For fi_cpml, fi_ctrl, fi_loops and fi_tinterp these runs used their earlier netlists, and the further tests have not run on their netlists of the current RTL. The builds and these runs were made with the script as it was before the reuse check compared the checksums of the netlists, the flags and a stamp of the build, and no netlist or source changed between a build and its runs. With the final script, the fi_pilot build and a reuse run of reg_first_access passed again, and the reuse was refused after an RTL file, a model source, the script or the netlist had changed.

Before the netlists were flattened by Yosys, Verilator inlined the cell instances itself. fi_search then took 1,207 s to build, the builds of fi_fft, fi_ls, fi_finterp and fi_tinterp had not left the front end after 31 to 54 minutes at about 4.2 GB, and the whole of fi_eq reached 14.6 GB within 5 minutes.

The runs below used the platform's UDP-based cell models and are kept for the record. Measured with ``make gate_top GATE_UNIT=<unit> JOBS=2`` on the netlists of a make synth run of an earlier revision. The machine was shared with other builds and layout runs at a load average of 20 to 30 on eight cores, so the wall times depend on that load, and the CPU times are listed as well. The RTL build of the same testbench took 404 s on a less loaded machine. Every run needed less than 0.03 GB.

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
   * - fi_ingress
     - 62,094
     - 2,748 s
     - 2.35 GB
     - 1,083 s
     - fails, 120 of 206 checks wrong (search peak indices 7 to 9 samples late)
   * - fi_cpml
     - 91,116
     - 3,038 s
     - 2.42 GB
     - 922 s
     - fails, 102 of 206 checks wrong
   * - fi_ssb
     - 118,397
     - 2,205 s
     - 3.04 GB
     - not run
     - the build failed

The netlist of fi_pilot passes, with every output equal to the model. The netlists of fi_ingress and fi_cpml fail, because of the platform's cell models under Verilator, as the equivalence check and the side-by-side run below show. The fi_ssb build failed, and the other units were not run. The CPU times of these three builds were not recorded.

Equivalence check
~~~~~~~~~~~~~~~~~

Run on the fi_ingress netlist of ``make synth UNIT=fi_ingress`` of this revision (62,094 cells), the equivalence check with ``OUTPUTS="sv_index sv_valid"`` proves both outputs equal to the RTL in every cycle from the zero state, for any input sequence. The miter of these two cones holds 774 flops and 2,285 AND nodes, which scorr reduces to a constant in about 4 s. The same check on a copy of that netlist in which one reset gate of hold_reg was turned from AND2 into OR2 fails with a counterexample in frame 10. The sample index and its valid are therefore the same in the netlist and the RTL. The samples themselves (sv_data) were not proved, so a difference in them, which can move a correlation peak, is not excluded, and neither the RTL nor the flow has been shown to cause the failure. The gate-level run differs from this check in the cell models (the Verilog models of the platform in Verilator instead of the Liberty functions) and in the start values of the flops, which are random in both runs and independent between the netlist and the RTL. The RTL of fi_ingress, as read by read_slang, also matched the RTL in Verilator on every output port (sv_valid, sv_index, sv_data included) in three runs of 20,000 cycles each with random samples, NCO, slip and flush commands from random start values. Ports that carry data qualified by a valid (clip fields, pwr) differed there before they were first written. The whole-unit miter of fi_ingress (9,836 flops), and with it sv_data, was not proved within 20 minutes. On fi_cpml, whose netlist came from the revision before the four-entry event queues, the cones of est_valid, acq_valid and event_lost_valid (10,980 flops) were not proved within 30 minutes, so the check is undecided there.

The fi_ingress netlist was then simulated beside its RTL in Verilator, unit alone, with the stimulus above for 20,000 cycles. With the platform's cell models (the UDP-based models of asap7sc7p5t_*_RVT_TT), sv_index of the netlist is one sample ahead of the RTL from the first output vector on, and sv_data differs with it, in 19,986 of the 20,000 cycles from a zero start. With cell models written by Yosys from the Liberty functions, the same netlist gives the RTL's outputs in every cycle from a zero start, and from random start values it differs only in the clip and pwr fields before they are first written, as the RTL does against itself. The failure of make gate_top on fi_ingress is therefore explained by the platform's cell models under Verilator and not by the RTL or the flow. DFFHQx4 is the only sequential cell of the netlist, and the combinational cell models had been found to match their Liberty functions, so the flop model is the likely one. make gate_top now takes the Liberty-derived models (Gate-level top-level test above). The same cause is expected on fi_cpml and on every other unit, because every netlist uses the same flop, but it has not been shown there.

Not run
~~~~~~~

The whole design was timed from the boundary models of its units, not as one netlist, and without wire load or placement, so the reset net, which spans the die, is timed without its wire. Every layout block passes make pnr on the current RTL (see Layout), and the layout covers only fi_pilot, fi_loops and the sub-modules of the other units named there, so the routed timing and the hold slack of most of the design are not known. No unit was synthesized with ``EFFORT=full``. The gate-level check from X passes on all twelve unit netlists of the current RTL. The top-level test on unit netlists (Gate-level top-level test) was run on the netlists of this synthesis for fi_ctrl, fi_ssb, fi_ls and fi_eq, whose RTL changed, fi_eq in one build with the parts u_ctl, u_fac_fifo, u_front, u_side, u_load and u_out as netlists. The other units and the fi_eq builds with u_gram, u_wgt, u_fac and u_apply ran on the netlists of an earlier synthesis of the same RTL. No build holds the whole fi_eq netlist.
