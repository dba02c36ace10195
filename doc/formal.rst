Formal proofs
=============

The properties that simulation misses most easily are proved with SymbiYosys on small configurations of the blocks that carry them: the FIFO and register slice of rtl/lib, the read ports of the fi_fft page ring, the timeline event queues of fi_fft and fi_cpml, the wait of an event at the head of the fi_fft queue, and the job table and dispatcher of fi_ctrl. Each harness in dv/formal instantiates the RTL, read with the Yosys ``read_slang`` frontend, and states its properties as immediate assertions. The same properties are written as concurrent assertions in dv/sva/\*_formal_sva.sv or in the bound checker of the module in dv/sva, bound to the same modules, so every simulation that compiles dv/sva runs them as well.

``make formal`` runs every task four at a time (``FORMAL_JOBS`` sets another number) and closes with ``formal: N passed, M failed``. ``FORMAL_ONLY`` names the harnesses to run, for example ``FORMAL_ONLY=fi_ctrl_jobs``, with their checker builds, and a name that matches no task fails the run. ``.ci/run`` runs it after the mutants. A proof that ends undecided, runs into its time limit or cannot start counts as failed. The run also builds every formal checker of dv/sva with Verilator, and each build counts as one check. The work folders are in build/formal, one per task, with the counterexample traces of failed tasks.

Method
------

Prove tasks use the property-directed reachability engine of ABC and hold for every reachable state. The fi_fft_capture head task is proved by k-induction instead, with yosys-smtbmc and Bitwuzla at depth 1, which holds for every reachable state as well. Its harness states, next to the property, the invariants that make it inductive in one step. PDR does not close on it within the time limit, and Yices does not finish the induction step within it either, so its cover task also uses Bitwuzla. Bounded tasks use ABC's BMC and hold for every trace of the stated depth from reset, counted in clock cycles. Cover tasks show that the interesting cases of a harness are reachable, so that the assertions of the matching proof are not vacuous.

Each harness resets the design in its first cycle and then leaves aresetn free, so resets in mid-traffic are part of every proof. Data words are tracked by the usual method of one chosen word: the harness picks any one word as it enters, counts the words ahead of it, and checks it when it leaves. Together with the word count this shows order, and that nothing is lost or duplicated.

Configurations that are too large for the engines are cut down by a small include file that redefines shared constants after rtl/include/fi_defs.vh is read (``read_slang --single-unit``). Undefined values from out-of-range selects are taken as zero in the fi_ctrl harnesses, as in simulation.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 18 26 12 44

   * - Task
     - Configuration
     - Mode
     - Properties
   * - fi_fifo flop
     - WIDTH 4, DEPTH_LOG2 3 (flops)
     - prove
     - count equals the words held, s_ready low exactly when full, m_valid high whenever a word is held, order with nothing lost or duplicated, ports closed in the cycle after reset
   * - fi_fifo ram
     - WIDTH 1100, DEPTH_LOG2 2 (fi_ram_1r1w on fakeregfile_32x46), data checked on bits 7:0
     - prove
     - as above, except that m_valid may be low for one cycle while a word is held and its read is in flight
   * - fi_reg_slice
     - WIDTH 4
     - prove
     - at most two words held, m_valid high exactly when a word is held, s_ready high exactly when there is room, order, ports closed after reset
   * - fi_fft_ring
     - 18 pages of 4 words of 4 bits, three readers
     - prove
     - a reader is served only on a real page that the writer does not hold, a reader alone on its page is served at once, a waiting reader is served within two cycles (round robin), each word returns exactly two cycles after its request and equals the word last written at that address
   * - fi_fft_capture
     - fi_fft_capture whole, four events, free vectors, indexes, event fields and pages, events from the fi_loops rule
     - prove
     - an event never finds the queue full, and events_room is high only with at most three events held
   * - fi_fft_capture head
     - fi_fft_capture whole, four events, FFT sizes 4 to 32 at both spacings, 8-bit sample index, events from the fi_loops rule under the lead rule
     - prove (k-induction, depth 1)
     - the event at the head of the queue leaves within Hv = 2 N + 2 cpx + 4 vectors of the cycle in which it was pushed, with N and cpx those of the longer symbol of the event and the one announced before it, raised to the Hv of any event ahead of it or in capture at its push
   * - fi_cpml
     - fi_cpml whole with its register-file macros as black boxes and the outputs of its candidate search free, free vectors, indexes, windows and event fields, events from the fi_loops rule
     - prove
     - the same for the fi_cpml queue, where an event also never comes in the first cycle after a reset or flush, in which the FIFO is still closed, and no ticket finds the ticket FIFO full
   * - fi_ctrl_jobs invariants
     - 2 jobs, 6 symbols, 6 pages, 3 entries of up to 2 RS estimates, 4-bit slot numbers, 2-bit epochs
     - prove
     - a page is claimed only with a reader count of zero, page_free implies a count of zero, a job enters a free tag, the tags in use are exactly the committed jobs without a record, every record belongs to a job in the table
   * - fi_ctrl_jobs bounded
     - as above
     - BMC, 10
     - reader counts never wrap either way, a page is not claimed while a unit still reads it, every work item names written pages of the current epoch that hold its own slot and symbol, data symbols of a job in order and each once, the last flag, RS estimates and SSB jobs once each, a job that ends as done has sent all its data symbols, and a page start or drop of an earlier epoch matches no job, retires none and gets no reader, so that its page is free once written
   * - fi_ctrl_jobs order
     - as above
     - BMC, 12
     - entries are reserved in the order in which jobs were triggered
   * - fi_ctrl_jobs progress
     - as above
     - BMC, 10
     - the head of the reservation queue is granted within four cycles once enough entries are free, an ended job has its record within one ready cycle per job
   * - fi_ctrl_dispatch order
     - fi_ctrl_dispatch alone, 2 jobs, 6 symbols, job table modeled
     - BMC, 20
     - data symbols of a job in symbol order, each once, only once written or dropped, only for reserved jobs, the last flag, RS estimates once each
   * - fi_ctrl_dispatch progress
     - as above
     - prove
     - with units that take and finish work at least every other cycle, a ready data symbol is sent within six cycles and a ready RS estimate within three

The cover tasks reach: a full FIFO or slice passing the tracked word (depth 14 and 10), every reader of the ring served after the longest wait and a tracked word returned (depth 12), a page start and a page drop of an earlier epoch, one after the first event of the new placement and one with the slot and symbol of a queued job, and a placement that wraps the epoch (depth 12), a full event queue of fi_fft with room withdrawn and an event announced into its last free entry (depth 16), a head event of fi_fft that leaves with vector Hv - 2 after a capture and two missed windows (depth 26), a full event queue of fi_cpml (depth 24), and two data symbols of one job and data symbols of both jobs dispatched (depth 24).

Environment of the fi_ctrl harnesses
------------------------------------

fi_ctrl_jobs is driven as fi_ctrl drives it, with its page table and the event, release and record blocks inside it. Descriptors arrive as fi_ctrl_check passes them (RS symbols ascending inside the slot, single-port jobs without symbol pairs, four SSB symbols, a nonzero HOLD mask), with one commit outstanding at a time. fi_fft announces the symbols of the timeline one after another, claims the lowest free page, or drops the symbol when none is free or its window has passed, and writes at most two pages at a time in the order it claimed them. The timeline is placed again only with no job active and no commit outstanding.

The placement epoch is free within the placement rule. Every placement advances the epoch, and every timeline event carries the current one. A page start or drop carries the epoch of its event, which is either the current epoch, once an event of the current placement has been seen, or an earlier epoch that is still live. An earlier epoch becomes live when a placement leaves it and stays live until the harness settles it or fi_fft starts or drops a page of a later epoch, because fi_fft serves its events in order. A placement is taken only when the epoch it would reuse is not live, no page that is not free carries it and the fi_loops report of its loop inputs does not carry it, which is the hold of fi_ctrl seen from fi_ctrl_jobs. That report is a free input of the harness. Pages of an earlier epoch therefore arrive with any slot and symbol, before and after the first event of the new placement. fi_ls, fi_eq and fi_ssb take work items and finish them in order, two at most at a time (one for fi_ssb). HOLD releases come only for active HOLD jobs. Flush, reset, ready signals and completion times are free.

Environment of the event-queue harnesses
----------------------------------------

The fi_fft_capture and fi_cpml harnesses drive tl_valid as fi_loops does, from one shared include file (dv/formal/fi_event_env.svh) that also holds the reset in the first cycle. One event is computed at a time. It starts in a cycle in which events_room is high, and it is announced two or more cycles later or dropped, as a placement or stop drops it. Everything else is free: the sample vectors and their indexes, the fields of every event, page_free and the page writes, the slip commands and the CP window, flush and reset. Capture starts, missed windows, late estimates and placements therefore fall at any time, and the proofs hold for every event spacing, not only for the spacing of a running timeline. The fi_cpml task also takes the results of the candidate search as free inputs, so estimates come back at any time and the ticket FIFO drains at any rate. That a running timeline never has to wait for room is shown in the front-end numerics (Event queues) and checked in simulation by the unit tests.

The fi_fft_capture head task drives the same environment with a different harness (dv/formal/fi_fft_head_formal.sv), under the lead rule of the front-end numerics (Lead and queue bounds). The sample index counts one a vector from any value and holds between vectors. Every event has an FFT size from 4 to 32 and either spacing, a cyclic prefix of at most ``cpx = c_max N / 128`` and a backoff of at most its cyclic prefix, and it starts at most Lx after the sample index of its announcement, where Lx is that of the event or of the one announced before it, whichever is longer. A start up to 32 samples in the past is allowed as well, so missed windows are part of the proof. The 8-bit index of the cut-down configuration cannot wrap within these distances. Vectors, pages, placements, stops, flushes and resets are free as in the other tasks.

fi_ctrl_dispatch is checked against a model of the job table that keeps the bookkeeping of fi_ctrl_jobs: jobs are committed to free tags, their symbols start, drop and are written in any order, the trigger follows the first RS page, the age matrix is kept as fi_ctrl_jobs keeps it, and a triggered job ends only once its work is back.

Results
-------

Every task passes, and every formal checker of dv/sva builds in Verilator. The table gives the time of each task in one run of ``make formal`` with two tasks at a time on a loaded machine, 249 s in all, except the fi_ctrl_jobs rows, which come from a run of those tasks alone (``FORMAL_ONLY=fi_ctrl_jobs``, two at a time, 176 s) after the harness took the fi_loops report of loop inputs, the four event-queue tasks, which come from a run of those alone (``FORMAL_ONLY="fi_fft_capture fi_cpml"``, one at a time, 10 s with their two checker builds), and the two head tasks, which come from ``FORMAL_ONLY=fi_fft_capture`` with two tasks at a time (85 s with the checker build). ``make formal`` as a whole has not been run since the event-queue tasks were added. The times depend on the load of the machine.

.. list-table::
   :header-rows: 1
   :widths: 40 20 15 25

   * - Task
     - Mode
     - Result
     - Time
   * - fi_fifo flop
     - prove
     - pass
     - 32 s
   * - fi_fifo ram
     - prove
     - pass
     - 49 s
   * - fi_fifo flop cover
     - cover, 14
     - pass
     - 0 s
   * - fi_fifo ram cover
     - cover, 14
     - pass
     - 4 s
   * - fi_reg_slice
     - prove
     - pass
     - 0 s
   * - fi_reg_slice cover
     - cover, 10
     - pass
     - 1 s
   * - fi_fft_ring
     - prove
     - pass
     - 19 s
   * - fi_fft_ring cover
     - cover, 12
     - pass
     - 4 s
   * - fi_fft_capture
     - prove
     - pass
     - 1 s
   * - fi_fft_capture cover
     - cover, 16
     - pass
     - 2 s
   * - fi_fft_capture head
     - prove (k-induction, 1)
     - pass
     - 13 s
   * - fi_fft_capture head cover
     - cover, 26
     - pass
     - 83 s
   * - fi_cpml
     - prove
     - pass
     - 2 s
   * - fi_cpml cover
     - cover, 24
     - pass
     - 2 s
   * - fi_ctrl_jobs invariants
     - prove
     - pass
     - 52 s
   * - fi_ctrl_jobs bounded
     - BMC, 10
     - pass
     - 149 s
   * - fi_ctrl_jobs order
     - BMC, 12
     - pass
     - 42 s
   * - fi_ctrl_jobs progress
     - BMC, 10
     - pass
     - 41 s
   * - fi_ctrl_jobs cover
     - cover, 12
     - pass
     - 32 s
   * - fi_ctrl_dispatch order
     - BMC, 20
     - pass
     - 102 s
   * - fi_ctrl_dispatch progress
     - prove
     - pass
     - 13 s
   * - fi_ctrl_dispatch cover
     - cover, 24
     - pass
     - 10 s

The concurrent forms of the properties run in every simulation that compiles them. test_ctrl compiles the fi_ctrl checkers, and the top-level testbench compiles every file of dv/sva.

Limits
------

The fi_ctrl proofs are bounded except for the invariants and the dispatch progress, and the job table is cut down to two jobs. The bounded depth of fi_ctrl_jobs reaches reservations, fi_ls and fi_ssb work items, claims, releases, drops and flushes, but no fi_eq work item, so data-symbol order is proved on fi_ctrl_dispatch against the model of the job table instead. Slot renumbering that repeats a slot number while its jobs are active, timeline placement with jobs in the queue, and the register path of fi_ctrl are outside the harnesses. The placement hold (fi_ctrl_epoch and the placement path of fi_ctrl_regs) is not proved. Its decision and the fi_loops report of the loop inputs it holds are asserted in simulation by the bound checkers of fi_ctrl_epoch, fi_loops_fuse and fi_irx, and the fi_ctrl_jobs harness assumes the hold, with the report as a free input. fi_ctrl_dispatch takes no epoch, so its harness has none. The page ring is proved with 4-word pages, and the memory-backed FIFO with its data checked on eight bits, because every bit takes the same path. The head bound is proved at FFT sizes up to 32 with an 8-bit sample index, and the lead rule it rests on is assumed there, not proved for fi_loops. The bound checker of fi_fft_capture reports an event announced outside the lead rule and checks the bound neither for it nor for the events queued behind it. The remaining fi_fft paths, the arithmetic units and the fi_eq and fi_tinterp queues are covered by simulation only. The check that every page release belongs to a reader that was counted on that page (dv/sva/fi_ctrl_reader_sva.sv) runs in simulation only.
