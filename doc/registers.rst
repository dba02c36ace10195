Registers and job descriptors
=============================

Flatiron-IRX is controlled through one AXI4-Lite slave with a 16-bit byte
address and 32-bit registers. Every register is word aligned, and address
bits [1:0] are ignored. The C header ``sw/fi_irx_regs.h`` carries the same
names with the prefix ``FI_``.

Bus behaviour
-------------

The slave accepts the write address and write data channels in either order
and holds at most one write and one read outstanding. A write is executed in
the cycle after the later of its AW and W handshakes, and its response
follows when the write has completed. A read is answered in the second cycle
after its AR handshake at the earliest. The order of a read and a write that
are outstanding together is free, so firmware must wait for the write
response before it reads a value that the write changes.

Responses are OKAY (2'b00) or SLVERR (2'b10). SLVERR is returned for a read
or a write of an unmapped address (reads then return zero), for a write with
any strobe other than 4'b1111 (the write has no effect), for a refused job
commit, for a refused arm and for a HOLD release of a tag that is not a HOLD
job that holds a tag (QUEUED or ACTIVE). Every SLVERR sets one bit of ``ERR_STATUS``. AWPROT and
ARPROT are ignored.

No address, data or read-address handshake is accepted while ``aresetn`` is
low or while ``flush`` is high. A response that is already owed when a flush
starts is still returned during the flush. Registers keep their values
across a flush and return to their reset values on reset.

Field access types used below:

========  ===================================================================
RW        read and write
RO        read only, writes are ignored (OKAY)
W1C       write one to clear, a set in the same cycle as the clear wins
WO        write only, reads return zero
CMD       writing a one starts an action, reads return zero unless stated
CLR       a write of any value clears the counter
========  ===================================================================

Register map
------------

=======  =================  ====  ==========================================
address  name               type  contents
=======  =================  ====  ==========================================
0x0000   ID                 RO    0x46495258 ("FIRX")
0x0004   VERSION            RO    0x00010000 (major 1, minor 0)
0x0008   CAPS               RO    sizes of this build
0x0010   CTRL               CMD   flush, search start, timeline stop
0x0014   STATE              RO    live state
0x0020   EVT_STATUS         W1C   event status
0x0024   ERR_STATUS         W1C   error status
0x0028   EVT_ENABLE         RW    irq_event enables
0x002C   ERR_ENABLE         RW    irq_error enables
0x0040   CNT_MEAS_DROP      CLR   m_meas records dropped
0x0044   CNT_PAGE_DROP      CLR   symbols dropped for want of a page
0x0048   CNT_REFUSED        CLR   refused commits
0x004C   CNT_LANE_ERR       CLR   lane-alignment errors
0x0050   CNT_RETIRED        CLR   jobs retired before they started
0x0054   SLIP_COUNT         RO    slips and inserts made by fi_ingress
0x0058   NCO_PHASE          RO    NCO phase accumulator
0x0060   MEAS_LIMIT         RW    wait limit of job status records
0x0100   SH_NUMER           RW    shadow numerology
0x0104   SH_BACKOFF         RW    shadow FFT window backoff
0x0108   SH_LOOP_GAIN       RW    shadow AFC and timing loop gains
0x010C   SH_LOOP_EN         RW    shadow loop enables
0x0110   SH_CARRIER_STEP    RW    shadow carrier phase step
0x0114   SH_CPML            RW    shadow CP estimator window and gate
0x0118   SH_INGRESS         RW    shadow clip threshold and power window
0x011C   SH_SSB_MIX         RW    shadow SSB mixer word
0x0120   SH_ARM             CMD   arm or disarm the shadow set
0x0140   ACT_NUMER          RO    active numerology
0x0144   ACT_BACKOFF        RO    active backoff
0x0148   ACT_LOOP_GAIN      RO    active loop gains
0x014C   ACT_LOOP_EN        RO    active loop enables
0x0150   ACT_CARRIER_STEP   RO    active carrier phase step
0x0154   ACT_CPML           RO    active CP estimator window and gate
0x0158   ACT_INGRESS        RO    active clip threshold and power window
0x015C   ACT_SSB_MIX        RO    active SSB mixer word
0x0180   PLACE_INDEX        RW    sample index of the placed symbol's CP
0x0184   PLACE_POS          RW    symbol and slot of the placed symbol
0x0188   PLACE_CMD          CMD   place the timeline
0x018C   RENUM              RW    slot renumbering
0x0190   NCO_LOAD           RW    NCO word loaded by firmware
0x0194   TL_POS             RO    position of the latest announced symbol
0x0198   SV_INDEX           RO    current sample index
0x01C0   SRCH_WINDOW        RW    search window length
0x01C4   SRCH_STATUS        RO    search busy and done
0x0200   PEAK0_LO .. PEAK7  RO    ranked peak list, two words a peak
0x0240   EST_POS            RO    latest CP estimate, position
0x0244   EST_TIMING         RO    latest CP estimate, timing and CFO
0x0248   EST_METRIC         RO    latest CP estimate, metric and flags
0x024C   CPML_SCO           RO    SCO estimate of the drift tracker
0x0250   CPML_ACQ_CFG       RW    CP acquisition accumulator control
0x0254   CPML_ACQ_COUNT     RO    symbols in the latest acquisition
0x0258   CPML_ACQ_RE        RO    acquisition mean, real part
0x025C   CPML_ACQ_IM        RO    acquisition mean, imaginary part
0x0260   CPML_ACQ_ENERGY    RO    acquisition mean, energy
0x0280   PWR0 .. PWR3       RO    mean power per antenna
0x0290   CLIP0 .. CLIP3     RO    clip count per antenna
0x02A0   AFC_WORD           RO    NCO word in use
0x02A4   TIM_ERR            RO    timing loop error
0x02A8   PIL_CFO            RO    residual CFO on pilots
0x02AC   FPT_TIMING         RO    first-path timing
0x0400   DESC0 .. DESC23    RW    job descriptor staging area
0x0480   COMMIT             CMD   commit the staged descriptor
0x0484   QUEUE              RO    queue occupancy and busy tags
0x0488   JOB_STATE          RO    state of every tag
0x048C   HOLD_RELEASE       CMD   release a HOLD job
0x0490   RESOURCES          RO    reserved jobs and used entries
0x0494   PAGE_FREE          RO    free pages
0x4000   COEF[0..4095]      WO    coefficient window
=======  =================  ====  ==========================================

Every address not listed is unmapped. ``PEAKn_LO`` is at 0x0200 + 8n and
``PEAKn_HI`` at 0x0204 + 8n. ``PWRn`` is at 0x0280 + 4n and ``CLIPn`` at
0x0290 + 4n. ``DESCn`` is at 0x0400 + 4n. ``COEF[n]`` is at 0x4000 + 4n.

Identification
--------------

CAPS (0x0008, RO)

=======  =========  =====  =================================
bits     field      value  meaning
=======  =========  =====  =================================
[7:0]    NPAGE      18     pages in the ring
[12:8]   NJOB       16     job queue slots
[15:13]  NENTRY     6      estimate entries
[18:16]  NANT       4      receive antennas
[21:19]  NLAYER     4      layers
[31:24]  DESCWORDS  24     descriptor words
=======  =========  =====  =================================

Control and state
-----------------

CTRL (0x0010)

=====  ==========  ====  =====  ==============================================
bit    field       type  reset  meaning
=====  ==========  ====  =====  ==============================================
0      FLUSH       CMD   0      writing 1 starts a flush, reads as FLUSHING
1      SRCH_START  CMD   0      writing 1 pulses ``srch_start`` for one cycle
2      TL_STOP     CMD   0      writing 1 pulses ``tl_stop`` for one cycle
=====  ==========  ====  =====  ==============================================

STATE (0x0014, RO)

=======  ==========  ===============================================
bits     field       meaning
=======  ==========  ===============================================
0        FLUSHING    ``flush`` is high (seen only by a read accepted
                     in the cycle the flush starts)
1        TL_RUNNING  ``tl_running``
2        SRCH_BUSY   ``srch_busy``
3        ARMED       a shadow set is armed and waits for a boundary
4        SSB_IDLE    ``ssb_idle``
5        EQ_IDLE     ``eq_idle``
[12:8]   QUEUED      tags in use (0 to 16)
[18:16]  ENTRIES     free estimate entries (0 to 6)
[28:24]  PAGES       free pages as seen by fi_fft (0 to 18)
=======  ==========  ===============================================

Status and interrupts
---------------------

Status bits are set by a one-cycle condition inside the block and cleared by
writing one. When a set and a clear of one bit fall in the same cycle the
bit stays set. ``irq_event`` is a register that is high in the cycle after
any bit of ``EVT_STATUS AND EVT_ENABLE`` is high, and ``irq_error`` is the
same for ``ERR_STATUS AND ERR_ENABLE``. Both enables reset to zero.

EVT_STATUS (0x0020, W1C, reset 0)

===  ==============  =========================================================
bit  field           set when
===  ==============  =========================================================
0    SRCH_DONE       ``srch_done`` pulses
1    BOUNDARY        ``tl_boundary`` pulses
2    SHADOW_APPLIED  an armed shadow set becomes active
3    JOB_END         a job status record is sent or dropped (any outcome)
4    FLUSH_DONE      a flush ends
5    TL_STARTED      ``tl_running`` rises
6    TL_STOPPED      ``tl_running`` falls
7    PWR             ``pwr_valid`` pulses
8    EST             ``est_valid`` pulses
9    PILOT           ``pil_cfo_valid`` or ``fpt_valid`` pulses
10   CPML_ACQ        an acquisition record (CPML) is taken by the merge
===  ==============  =========================================================

ERR_STATUS (0x0024, W1C, reset 0)

===  ===============  ========================================================
bit  field            set when
===  ===============  ========================================================
0    COMMIT_BAD       a commit is refused for a malformed descriptor
1    COMMIT_LATE      a commit is refused because a page it needs has started
2    COMMIT_FULL      a commit is refused because the queue is full
3    ARM_BAD          an arm is refused for an inconsistent shadow set
4    PAGE_DROP        ``page_drop_valid`` pulses
5    MEAS_DROP        an m_meas record is dropped
6    LANE             ``lane_err`` pulses
7    JOB_FAILED       a job ends with failed RS or data symbols
8    JOB_RETIRED      a job is retired before it started (late or unfit)
9    BUS              an unmapped address or a partial write is answered
10   CMD              a HOLD release names a tag that is not a HOLD job
                      that holds a tag (QUEUED or ACTIVE)
11   PLACE_PAST       a placement is refused because its index lies 16 N or
                      more samples behind the sample index (`Placement hold`_)
===  ===============  ========================================================

EVT_ENABLE (0x0028) and ERR_ENABLE (0x002C) are RW with one enable per status
bit, at the same positions, reset 0.

Counters
--------

The counters are 32 bits wide and saturate at 0xFFFFFFFF. A write of any
value clears a counter. An event in the same cycle as the clear is counted
after it, so the counter then reads 1.

==============  ============================================================
counter         incremented for
==============  ============================================================
CNT_MEAS_DROP   every record dropped by the measurement merge
CNT_PAGE_DROP   every ``page_drop_valid`` pulse
CNT_REFUSED     every refused commit, whatever the cause
CNT_LANE_ERR    every ``lane_err`` pulse
CNT_RETIRED     every job retired late or unfit (not flushed jobs)
==============  ============================================================

SLIP_COUNT (0x0054, RO) holds ``slip_count`` in [15:0] and ``insert_count``
in [31:16]. NCO_PHASE (0x0058, RO) is ``nco_phase``. Both are sampled every
cycle from fi_ingress.

Shadow configuration
--------------------

The configuration that shapes the timeline is written to shadow registers
and applied as a whole. A write to ``SH_ARM`` with bit 0 set checks the
shadow set. When the set is consistent it is copied into the armed set, the
response is OKAY and ``STATE.ARMED`` is set. When it is inconsistent the
response is SLVERR, ``ERR_STATUS.ARM_BAD`` is set and the armed set is left
as it was. Writes to shadow registers after an arm do not change the armed
set. A write to ``SH_ARM`` with bit 1 set (and bit 0 clear) disarms.

The armed set becomes active in the cycle after the next ``tl_boundary``
pulse, so the announcement of symbol 0 of the next slot already uses it, and
``EVT_STATUS.SHADOW_APPLIED`` is set. An arm executed in the same cycle as a
``tl_boundary`` pulse waits for the following boundary. When ``tl_running``
is low in the cycle the arm is executed, the set becomes active in the next
cycle. The ``ACT_*`` registers read the active set, which drives the
``cfg_*`` ports.

The shadow registers have the same layout as their active copies:

===============  =======  ============  =======  ==============================
register         bits     field         reset    meaning
===============  =======  ============  =======  ==============================
SH_NUMER         0        SCS           1        0: 15 kHz, 1: 30 kHz
SH_NUMER         [7:4]    FFT_LOG2      12       FFT size 2^FFT_LOG2
SH_NUMER         [24:16]  N_PRB         273      carrier width in PRBs
SH_BACKOFF       [7:0]    BACKOFF       0        window backoff in samples
SH_LOOP_GAIN     [15:0]   AFC_GAIN      0        ``cfg_afc_gain``
SH_LOOP_GAIN     [31:16]  TIM_GAIN      0        ``cfg_tim_gain``
SH_LOOP_EN       0        AFC_EN        0        AFC loop enable
SH_LOOP_EN       1        TIM_EN        0        timing loop enable
SH_CARRIER_STEP  [31:0]   STEP          0        ``cfg_carrier_step``
SH_CPML          [5:0]    WINDOW        8        CP search half-window W
SH_CPML          [31:16]  GATE          0xE666   gate threshold, Q0.16 (0.9)
SH_INGRESS       [11:0]   CLIP_THR      0        clips per symbol, 0 disables
SH_INGRESS       [20:16]  PWR_LOG2WIN   10       power window 2^n vectors
SH_SSB_MIX       [31:0]   MIX           0        ``cfg_ssb_mix``
===============  =======  ============  =======  ==============================

The active set, and so the ``ACT_*`` registers, reset to the values of this
table.

The formats of the loop gains, the carrier step and the mixer word are those
of fi_loops and fi_search. An arm refuses the set when any of these rules
fails:

- FFT_LOG2 lies in 8 to 12.
- N_PRB is at least 1 and at most the usable width of the FFT size: 17, 34,
  68, 136 and 273 PRBs for FFT_LOG2 of 8 to 12.
- N_PRB is at most the carrier limit of the spacing: 273 at 30 kHz and 270
  at 15 kHz.
- BACKOFF is less than the normal CP length of the FFT size: 18, 36, 72, 144
  and 288 samples for FFT_LOG2 of 8 to 12.
- WINDOW is at least 1 and at most half that normal CP length.

SH_ARM (0x0120): bit 0 ARM, bit 1 DISARM. A read returns ``STATE.ARMED`` in
bit 0.

Timeline, NCO and search
------------------------

=============  =======  =======  =====  ======================================
register       bits     field    reset  meaning
=============  =======  =======  =====  ======================================
PLACE_INDEX    [31:0]   INDEX    0      sample index of the first CP sample
PLACE_POS      [3:0]    SYMBOL   0      symbol number of that symbol
PLACE_POS      [31:16]  SLOT     0      slot number of that symbol
PLACE_CMD      0        GO       0      writing 1 requests a placement
RENUM          [15:0]   SLOT     0      new number of the next slot
RENUM          31       PENDING  0      RO, set by a write, cleared at the
                                        next ``tl_boundary``
NCO_LOAD       [31:0]   WORD     0      writing pulses ``fw_nco_valid``
SRCH_WINDOW    [23:0]   LENGTH   0      ``srch_window``
=============  =======  =======  =====  ======================================

A write to ``PLACE_CMD`` with bit 0 set requests a placement with the values
that ``PLACE_INDEX`` and ``PLACE_POS`` hold at that write. The request pulses
``place_valid`` for one cycle with these values, in the cycle after the write
is executed when the placement need not wait, and otherwise when the wait
described under `Placement hold`_ ends, unless the placement is refused
there because its index lies 16 N or more samples in the past. fi_loops
then announces the first symbol at its lead point, one symbol length before
``PLACE_INDEX`` (front-end numerics, Timeline). A write to ``RENUM``
pulses ``renum_valid`` for one cycle with the written slot number, and
fi_loops numbers the slot after the next boundary with it. A write to
``NCO_LOAD`` pulses ``fw_nco_valid`` with the written word. The pulses are
driven in the cycle after the write is executed.

TL_POS (0x0194, RO) holds the symbol of the latest ``tl_event`` in [3:0],
``tl_running`` in bit 4, PLACE_PENDING in bit 5 and the slot of that event in
[31:16]. PLACE_PENDING reads 1 while a placement requested through
``PLACE_CMD`` waits in fi_ctrl. It reads 0 once ``place_valid`` is pulsed or
the placement is refused, and so it is 0 while fi_loops waits for the lead
point of the first symbol. In that wait ``tl_running`` (bit 4) reads 1 and
the symbol and slot fields keep the latest announced event, which belongs
to the earlier timeline (0 after reset). A flush keeps them, like every
register, so after a flush they show the last event announced before it
until the placed timeline announces its first event. SV_INDEX
(0x0198, RO) is ``sv_index``, the index of the latest vector that fi_ingress
has produced (the vector output with the highest index so far).

SRCH_STATUS (0x01C4, RO): bit 0 BUSY is ``srch_busy``, bit 1 DONE is set by
``srch_done`` and cleared by the next ``CTRL.SRCH_START``. The peak list is
read from ``srch_peaks``: ``PEAKn_LO`` is bits [31:0] of rank n (the sample
index of the start of the PSS symbol's useful part) and ``PEAKn_HI`` is bits
[63:32] (N_ID2 in [1:0], hypothesis in [5:2] for (h-4) x 10 kHz, valid in
bit 6, normalized metric Q0.16 in [31:16]). Rank 0 is the best peak.
The search takes one decimated sample every 44 cycles at 30 kHz and every 88
cycles at 15 kHz and queues up to four more. When samples come faster for
longer, some are dropped and the SEARCH record of the search sets its overrun
bit (word 0 bit 20).

CP estimator and loop readback
------------------------------

The registers below hold the latest value received from each unit and reset
to zero.

===============  =======  ===============================================
register         bits     contents
===============  =======  ===============================================
EST_POS          [3:0]    symbol of the latest CP estimate
EST_POS          [31:16]  slot of that estimate
EST_TIMING       [7:0]    ML timing offset, signed samples
EST_TIMING       [31:16]  fractional CFO, signed, SCS x 2^-16
EST_METRIC       [15:0]   normalized correlation, unsigned Q0.16
EST_METRIC       16       gate (metric >= GATE)
EST_METRIC       [18:17]  drift correction, signed
CPML_SCO         [15:0]   ``cpml_sco``
CPML_ACQ_COUNT   [15:0]   symbols accumulated (word 0 [31:16] of the
                          latest FI_REC_CPML record)
CPML_ACQ_RE      [31:0]   word 1 of that record
CPML_ACQ_IM      [31:0]   word 2 of that record
CPML_ACQ_ENERGY  [31:0]   word 3 of that record
PWRn             [31:0]   mean power of antenna n (``pwr``)
CLIPn            [15:0]   clip count of antenna n (``clip_count``)
AFC_WORD         [31:0]   ``afc_word``
TIM_ERR          [15:0]   ``tim_err``
PIL_CFO          [15:0]   latest ``pil_cfo``, signed SCS x 2^-16
FPT_TIMING       [15:0]   latest ``fpt_timing``, signed samples Q8.8
===============  =======  ===============================================

CPML_ACQ_CFG (0x0250): [3:0] LOG2N (RW, reset 4) gives the number of symbols
2^LOG2N over which fi_cpml averages the complex correlation at the ML timing,
and bit 31 START (CMD) pulses ``cpml_acq_start`` for one cycle. The result
arrives as one CPML record, whose words 0 to 3 are captured into the
``CPML_ACQ_*`` registers as the record passes the merge, whether or not the
record itself is dropped.

Job queue
---------

Firmware writes a descriptor into ``DESC0`` to ``DESC23`` and writes
``COMMIT``. The staging area keeps its contents after a commit, so firmware
only rewrites the words that change. A commit is checked against the
descriptor rules below, the active configuration and the page state, and is
either accepted into a free tag (the lowest free one) with an OKAY response,
or refused with SLVERR. A refused commit takes no tag, increments
``CNT_REFUSED`` and sets ``ERR_STATUS.COMMIT_BAD``, ``COMMIT_LATE`` or
``COMMIT_FULL``.

COMMIT (0x0480): a write of any value commits. A read returns the tag of the
latest accepted commit in [3:0], bit 8 set once any commit has been
accepted, and the cause of the latest refused commit in [20:16] (0 before
the first refusal).

QUEUE (0x0484, RO): [4:0] tags in use, [31:16] one bit per tag in use.

JOB_STATE (0x0488, RO): two bits per tag, tag t at [2t+1:2t].

=====  ========  ==========================================================
value  state     meaning
=====  ========  ==========================================================
0      FREE      tag unused
1      QUEUED    committed, none of its symbols has started
2      ACTIVE    at least one of its symbols has started or was dropped
3      ENDING    ended, its status record waits for m_meas
=====  ========  ==========================================================

HOLD_RELEASE (0x048C, CMD): a write releases the HOLD job whose tag is in
[3:0]. The job ends with outcome DONE. When the tag is not a HOLD job that
holds a tag (QUEUED or ACTIVE) the response is SLVERR and ``ERR_STATUS.CMD``
is set.

RESOURCES (0x0490, RO): [15:0] one bit per tag holding its estimate entries,
[21:16] one bit per estimate entry in use.

PAGE_FREE (0x0494, RO): [17:0] ``page_free``.

Refusal causes
~~~~~~~~~~~~~~

The checks are made in the order of this table and the first failing one is
reported in ``COMMIT`` [20:16].

=====  ==========  ========================================================
cause  name        refused when
=====  ==========  ========================================================
1      FULL        every tag is in use
2      TYPE        the type is 5, 6 or 7
3      SYMBOLS     a symbol mask breaks the mask rules of its type
4      PATTERN     the pattern word breaks the pattern rules
5      PORTS       rank or layer map breaks the port rules
6      PRB         the PRB range is empty or ends beyond the active N_PRB
7      BUNDLE      the bundle code is 5, 6 or 7
8      MODE        equalizer mode 3, kernel 6 or 7, or time mode 3
9      SCALE       power scale 0
10     SSB         an SSB field is out of range
11     LATE        a symbol it needs has started and is not held for it
=====  ==========  ========================================================

Causes 2 to 10 set ``COMMIT_BAD``, cause 11 sets ``COMMIT_LATE`` and cause 1
sets ``COMMIT_FULL``.

Descriptor layout
-----------------

A descriptor is 24 words. Bits not named are reserved, are written as zero
and are ignored. Words 7 and 20 to 23 are reserved.

======  ========  ==========================================================
word    name      contents
======  ========  ==========================================================
0       HEAD      type [2:0], slot [31:16]
1       SYMS      RS mask [13:0], data mask [29:16]
2       PATTERN   RS pattern (PDSCH, PDCCH, TRS) or SSB fields
3       PORTS     rank and layer map
4       PRB       PRB start, count and bundle code
5       SCALE     power scale and sequence reference offset
6       MODE      equalizer mode, kernel and time weights
8..19   CINIT     c_init of RS symbol i and CDM group g in word 8+3i+g
======  ========  ==========================================================

Job types (HEAD [2:0]): 0 PDSCH, 1 PDCCH, 2 TRS, 3 SSB, 4 HOLD. The slot
number is the timeline's 16-bit running slot number (``TL_POS`` [31:16]).

SYMS (word 1)
~~~~~~~~~~~~~

For PDSCH, PDCCH and TRS, bit l of the RS mask marks symbol l as a reference
symbol and bit l of the data mask marks symbol l as carrying data. For SSB,
[3:0] is the first of the four SSB symbols. For HOLD, the RS mask field is
the set of symbols claimed.

Mask rules (cause SYMBOLS):

- Bits [15:14] and [31:30] are zero.
- PDSCH, PDCCH and TRS have a non-zero RS mask. PDSCH and PDCCH have a
  non-zero data mask, and TRS has a zero data mask.
- With DOUBLE set, the RS symbols form non-overlapping pairs (l, l+1),
  counted upward from the lowest RS symbol.
- The number of RS estimates (a pair counts once) is 1 to 4, and 1 to 2 for
  double-symbol DMRS, because the c_init words cover four RS symbols.
- A symbol in both masks needs data room: the number of groups in NODATA
  times the group width (1 for comb, 2 for pair) is less than SPACING. It
  is a mask rule although it reads the PATTERN word, so a descriptor that
  breaks it is refused with cause SYMBOLS even when its pattern word also
  breaks a pattern rule.
- SSB: first symbol at most 10. HOLD: claimed mask non-zero.

RS estimate i of a job is its i-th RS symbol (or pair) counted from symbol
0, and its symbol number is the first symbol of the pair.

PATTERN (word 2)
~~~~~~~~~~~~~~~~

========  =======  ===========================================================
bits      field    meaning
========  =======  ===========================================================
0         PAT      0: comb, a group has one subcarrier in each period.
                   1: pair, a group has two adjacent subcarriers a period.
[3:1]     SPACING  period in subcarriers: 2, 4 or 6
[6:4]     OFFSET   subcarrier of group 0 within the period
[8:7]     GSTEP    distance from group g to group g+1 in subcarriers
[10:9]    NGROUP   number of CDM groups in the pattern, 1 to 3
11        DOUBLE   double-symbol reference (pairs of symbols)
12        FCC      frequency cover codes in use
[15:13]   NODATA   CDM groups without data, bit g for group g
========  =======  ===========================================================

CDM group g of an RS symbol occupies, in every period of SPACING subcarriers
counted from carrier subcarrier 0, subcarrier OFFSET + g x GSTEP (comb) or
that one and the next (pair). NR DMRS type 1 is comb, SPACING 2, GSTEP 1,
NGROUP 2 with FCC. DMRS type 2 is pair, SPACING 6, GSTEP 2, NGROUP 3 with
FCC. PDCCH DMRS is comb, SPACING 4, OFFSET 1, NGROUP 1. TRS is comb, SPACING
4, NGROUP 1.

In a symbol that is in both masks, data occupies every subcarrier of the PRB
range that belongs to no CDM group in NODATA.

Pattern rules (cause PATTERN), with width 1 for comb and 2 for pair:

- SPACING is 2, 4 or 6 and NGROUP is 1 to 3.
- Comb with FCC has SPACING 2 or 6. Its CDM unit spans 2 x SPACING
  subcarriers, and a unit must span a divisor of 12.
- With NGROUP above 1, GSTEP is at least the width.
- OFFSET + (NGROUP - 1) x GSTEP + width is at most SPACING.
- NODATA names only groups below NGROUP.
- PDCCH and TRS use comb, with FCC and DOUBLE both clear. TRS has NGROUP 1.

PORTS (word 3)
~~~~~~~~~~~~~~

[2:0] is the rank (number of layers). Layer l has a 4-bit field at
[8+4l+3:8+4l]: CDM group in [1:0], frequency cover code in bit 2 and time
cover code in bit 3 (0: +1 +1, 1: +1 -1).

Port rules (cause PORTS):

- Rank is 1 to 4. PDCCH and TRS have rank 1.
- A layer below the rank uses a group below NGROUP, and that group is in
  NODATA.
- Its frequency cover bit is set only with FCC, its time cover bit only with
  DOUBLE.
- No two layers below the rank have the same 4-bit field.
- The fields of layers at or above the rank are zero.

PRB (word 4)
~~~~~~~~~~~~

PRB start in [8:0] and PRB count in [17:9] (carrier PRBs, so page address
12 x start is the first subcarrier). Bundle code in [20:18]: 0 means one
bundle for the whole range, and code b of 1 to 4 means bundles of 2^b PRBs
whose edges lie at multiples of 2^b counted from carrier PRB 0.

Rules: the count is at least 1 and start + count is at most the active N_PRB
(cause PRB). The bundle code is at most 4 (cause BUNDLE).

SCALE (word 5)
~~~~~~~~~~~~~~

Power scale in [7:0], unsigned Q2.6, the amplitude of the reference signal
relative to data (cause SCALE when zero). Sequence reference offset in
[28:16], signed, in PRBs: the reference-signal sequence index 0 lies at
carrier PRB equal to this offset (for PDSCH DMRS the distance from point A
to carrier PRB 0, negated).

MODE (word 6)
~~~~~~~~~~~~~

=======  =======  ============================================================
bits     field    meaning
=======  =======  ============================================================
[1:0]    EQMODE   0 MMSE-IRC, 1 MMSE, 2 ZF
2        PERRE    per-element weights at ranks 3 and 4 (else per pair)
[6:4]    KERNEL   0 linear, 1 second order, 2 cubic, 3 parabolic, 4 set A,
                  5 set B
[9:8]    TMODE    0 hold, 1 linear, 2 Wiener
10       TSET     Wiener weight set
11       EXTRAP   causal weights (extrapolation)
=======  =======  ============================================================

The entries used by each data symbol follow from TMODE and EXTRAP as the
interface specification gives them. With LINEAR and EXTRAP clear, a data
symbol that is itself the symbol of an RS estimate uses that estimate alone.
Rules (cause MODE): EQMODE at most 2, KERNEL at most 5, TMODE at most 2.

CINIT (words 8 to 19)
~~~~~~~~~~~~~~~~~~~~~

Word 8 + 3i + g holds in [30:0] the c_init of RS symbol i and CDM group g,
where RS symbols are counted in symbol order and both symbols of a
double-symbol pair are counted, because the c_init of TS 38.211 clause
7.4.1.1.1 contains the symbol number. Estimate e of a double-symbol job uses
RS symbols 2e and 2e + 1. Words for groups at or above NGROUP and for RS
symbols the job does not have are ignored.

SSB descriptors
~~~~~~~~~~~~~~~

An SSB job uses HEAD, SYMS [3:0] and the PATTERN word laid out as:

=======  ======  ==========================================================
bits     field   meaning
=======  ======  ==========================================================
[11:0]   KSSB    page address of subcarrier 0 of the SS/PBCH block
[13:12]  NID2    N_ID2 from the search
14       LMAX    0: L_max 4, 1: L_max 8
15       NID1V   N_ID1 known
[24:16]  NID1    the known N_ID1
=======  ======  ==========================================================

Rules (cause SSB): KSSB + 240 is at most 12 x active N_PRB, NID2 is at most
2, and NID1 is at most 335 when NID1V is set.

HOLD descriptors
~~~~~~~~~~~~~~~~

A HOLD job uses HEAD and the claimed mask in SYMS [13:0]. It produces no
work. Each claimed symbol's page keeps one reference for the HOLD job until
``HOLD_RELEASE`` names the job.

Job life
--------

A job needs a set of symbols of its slot: its RS and data symbols, the four
SSB symbols, or the claimed symbols of a HOLD. A job is accepted only when
none of those symbols has started, or every symbol that has started is
claimed by an active HOLD job of the same slot. A symbol has started once
fi_fft has announced ``page_start_valid`` or ``page_drop_valid`` for it (or
for a later symbol) since the timeline was last placed.

Page starts and drops carry the placement epoch of their timeline event
(``page_start_epoch``, ``page_drop_epoch``). A page start or drop is current
when its epoch equals the epoch copy of fi_ctrl, which reset and flush clear
and every ``place_valid`` advances (see `Placement hold`_). Only a current
page start or drop starts a symbol, is matched to jobs and retires jobs as
LATE. A page start or drop of an earlier epoch, from an event that fi_fft
still held when the timeline was placed again, does none of these, even where
a job has the same slot and symbol or the new placement has not announced an
event yet. Its page gets no reader, so it is free again once written, and a
commit in its cycle is decided as if it were absent. A drop of an earlier
epoch still counts in ``CNT_PAGE_DROP`` and gives a PAGE_DROP error record.
Epochs are compared as 2-bit values.

When fi_fft starts a current page, every accepted job of that slot adds one
reader to the page for each unit that will read it: fi_ls for an RS symbol,
fi_eq for a data symbol (also when the symbol is an RS symbol too), fi_ssb for an
SSB symbol and one hold reference for a HOLD job. A job accepted under a
HOLD adds its readers to the held pages at commit. A claimed symbol that has
started without a current page start (its only page came from an earlier
epoch) has no held page, and a job accepted under the HOLD counts it as
dropped. Each reader is released when its work item is done, and the HOLD
reference at ``HOLD_RELEASE``.

A job's estimate entries (one per RS estimate) are reserved when its first RS
page is written or dropped. Jobs are reserved in that order, and jobs
triggered by one page in commit order. A job accepted under a HOLD after its
first RS page was written is triggered at commit. Only the oldest triggered
job can be reserved, and it waits until enough entries are free.

Work items:

- fi_ls gets one work item per RS estimate of a reserved job when its page
  (both pages of a pair) is written. The oldest reserved job that has such
  an estimate goes first, its estimates in symbol order. A dropped RS symbol
  gives no work item, and its entry is complete and failed at once.
- fi_eq gets one work item per data symbol, in symbol order within a job,
  for the oldest reserved job whose next data symbol is written or dropped
  and whose entries for that symbol are complete. A dropped data symbol is
  sent with PVALID 0.
- fi_ssb gets one work item per SSB job when its four pages are written.
  When any of the four is dropped the job ends with outcome FAILED.

An entry is freed when the last data symbol that lists it is done, and when
its job ends. A job ends when its last work item is done (all fi_ls and fi_eq
work items, or the fi_ssb work item), at ``HOLD_RELEASE`` for a HOLD, when it
is retired, or in a flush. A job status record is then queued for m_meas and
the tag is freed when the merge takes the record, whether the record enters
the record FIFO or is dropped.

At every ``tl_event``, a job that is still QUEUED and belongs to the
announced slot is checked against the numerology in the event: PRB range
within its N_PRB, SSB fields within it, and unchanged FFT size and spacing
against the active set at commit. A job that no longer fits is retired with
outcome UNFIT. At every current page start or drop, a QUEUED job whose first needed
symbol is earlier than the started symbol is retired with outcome LATE.
Retired jobs output nothing. Placing or stopping the timeline ends no job,
so firmware flushes before it places the timeline again while jobs are in
the queue.

Same-cycle outcomes
-------------------

The commit is decided in the second cycle after the later of its AW and W
handshakes (cycle D). The arm, the HOLD release and the other register
writes are executed in the first cycle after that handshake (cycle E).

==========================================  ===================================
case                                        outcome
==========================================  ===================================
status bit set and cleared in one cycle     stays set
counter cleared and incremented together    reads 1
arm in the cycle of ``tl_boundary``         applied at the following boundary
commit in cycle D of a page start it needs  the start wins, the commit is late
                                            unless the symbol is held
commit with every tag in use                refused, FULL, SLVERR
two reader units on one page                both counted, released separately
release and claim of one page in a cycle    the claim sees the registered
                                            ``page_free``, so the page is free
                                            to fi_fft from the second cycle
                                            after the release
HOLD release in the cycle of a page start   the starting page gets no hold
for the held slot                           reference, earlier held pages lose
                                            theirs
job end and commit in one cycle             the tag freed is usable from the
                                            next cycle
==========================================  ===================================

Page ownership
--------------

``page_free`` is registered. Page p is free when it has no readers and it is
not between its page start and its ``page_written_valid``, which comes once
the page is written and its clip flags are final. It becomes busy in the cycle after fi_fft starts it and
can be free again from the cycle after its ``page_written_valid`` when no
reader counts it. A page started for a symbol no job needs, or started
with an earlier epoch, is therefore free again once written. A reader release reaches the counts one cycle late, so a
page whose last reader is released is free from the second cycle after the
release. Reader counts are 4 bits and saturate. With 16 jobs a count cannot
reach 15 unless many jobs of one slot share a symbol, and an assertion
checks that no count saturates or goes below zero.

Placement hold
--------------

fi_ctrl keeps a copy of the placement epoch. Reset and flush clear it, and
every ``place_valid`` pulse advances it, so it equals the epoch of fi_loops
whenever fi_loops has no ``place_valid`` still to take (at most a few cycles
after the pulse). fi_loops advances its epoch when it takes the placement,
not when the first event leaves at its lead point, so the two also agree
while the first event waits, and a placement that is replaced or stopped
before its first event has used its epoch in both. Advancing at the first
event instead would leave the copy ahead of fi_loops for the whole wait, by
two after a further GO, and a later placement could then reuse an epoch
whose items are still in the block. With the copy at E, the next
placement would reuse epoch E + 1 modulo 4. fi_ctrl keeps one live bit per
epoch value and holds a requested placement while the bit of E + 1 is set.
The bit of an epoch is set while any of the items below is in the block.

=============  ===============================================================
item           tracked from and until
=============  ===============================================================
fi_fft event   the ``tl_event`` of that epoch, until its page start or page
               drop
fi_cpml event  the ``tl_event`` of that epoch, until its ``est_valid``
page           a page start of that epoch, until ``page_free`` of the page is
               high again, which covers writing, readers and HOLD references
loop input     an ``est_valid``, ``pil_cfo_valid`` or ``fpt_valid`` of that
               epoch, then the bit of that epoch in ``loops_held``, until
               fi_loops has applied the input to its loops or dropped it
=============  ===============================================================

The events are counted per epoch, because fi_fft turns every event it queues
into exactly one page start or drop and fi_cpml turns every event it queues
into exactly one estimate, late ones included. No event is dropped, because
fi_loops starts an event only while both units have room for it, and no
estimate ticket of fi_cpml is discarded, because its reader starts only with
room for the ticket (front-end numerics, Event queues). fi_ls pulses
``pil_cfo_valid`` and ``fpt_valid`` of an RS item before it reports the item
done, and the pages of the item keep their fi_ls reader until that report.
An fi_ls RS item is therefore covered by its pages until its outputs have
reached fi_loops.

fi_loops holds up to two inputs of each kind in its queues and serves them one
at a time between events, estimates first. A late estimate never enters its
queue, and any input that finds its queue full is discarded before it, in
the cycle of its pulse (front-end numerics, Errors and updates). An input can therefore wait there
for any number of cycles, for example behind the events of a timeline placed
in the past or, as a first-path timing, behind a stream of estimates. fi_loops
reports the epochs of the inputs it holds on ``loops_held`` (``held_epochs``
of fi_loops, one registered bit per epoch), and fi_ctrl takes the report in
place of a time bound. An input is seen by fi_ctrl in every cycle from its
pulse to the end of its service:

===========  ==================================  ============================
cycle        where the input is                  what sets the live bit
===========  ==================================  ============================
t            on the ports that feed fi_loops     the port pulse and its epoch
t + 1        in its fi_loops queue, or gone: a   ``loops_held``, registered
             late estimate (metric and gate 0)   from the inputs that entered
             was discarded at the fi_loops       a queue in cycle t. A
             input in cycle t, as is any other   discarded input sets nothing
             input that found two of its kind    from t + 1 on, and is counted
             queued. A queue is offered an       in LOOPS word 7 (late
             input only with room.               estimates in [31:24], full
                                                 queue in [7:0], [15:8] or
                                                 [23:16])
t + 2 to c   in its queue, then in the fusion    ``loops_held``
             pipeline, c being the cycle in
             which fi_loops applies or drops it
c + 1        gone                                nothing, unless another
                                                 input of the epoch is held
===========  ==================================  ============================

Every term of the live bit in cycle n sets the registered bit in cycle n + 1,
and the wait decision is registered from that bit, so a placement pulsed in
cycle p has found nothing of the reused epoch in cycle p - 2. No new item of
that epoch can arise in cycles p - 1 and p, because events carry the epoch of
fi_loops, which is never behind the copy of fi_ctrl by more than one
placement, and every item of an earlier epoch is handed from one term to the
next without a gap. The checker of fi_ctrl_epoch asserts that a placement
never finds its epoch in ``loops_held`` or on the ports. The checker of fi_irx
asserts that every input that fi_loops holds, queued or served, has its bit
set in ``loops_held`` and that fi_loops never takes a placement while the bit
of its epoch is set.

A placement also waits until the previous ``place_valid`` is at least 16
cycles old. fi_loops takes every pulse well within that time, so two
placements never merge into one epoch step. The live bits and the wait
decision are registered, so a placement that waited is pulsed three cycles
after the first cycle in which the event counts, the loop-input terms and
``page_free`` show nothing of the reused epoch. While it waits, a further GO
write replaces its index, symbol and slot, and a flush or reset clears it. The
started-symbol record of the job table is cleared by the ``place_valid``
pulse, not by the write.

One cycle before the placement would be pulsed, which is the cycle in which
the GO write is executed when the placement need not wait, fi_ctrl compares
its index with the ``sv_index`` of that cycle. When
``sv_index - PLACE_INDEX``, as a signed 32-bit value, is at least 16 N, the
placement is refused. N is the FFT size of the active set in that cycle or,
while a set is armed for the next boundary, the
smaller of the active and the armed size, because the first event of the
placement can be computed with the armed set (4,096 samples at N = 256 and
65,536 at N = 4096). A refused placement sends
no ``place_valid``, the pending placement is cleared (PLACE_PENDING
reads 0), ``ERR_STATUS.PLACE_PAST`` is set, and neither the epoch copy, nor
the started-symbol record, nor the 16-cycle spacing changes. fi_loops sees
nothing, so a running timeline runs on under its old placement and a stopped
one stays stopped. No ERROR record and no counter is written. A placement
less far in the past, or any placement ahead (difference negative, up to
2^31 samples), is pulsed. fi_ctrl decides this, and not fi_loops, because
fi_ctrl advances its epoch copy with the pulse and would otherwise need a
report back. A placement less than 16 N samples in the past catches up over
at most 20 events at one FFT size (54 across a change from 4096 to 256
points), with page drops and late estimates, within the bound of the
front-end numerics (Lead and queue bounds). A placement far ahead is
pulsed, and fi_loops waits for its lead point with nothing of its epoch in
the block, so it holds no later placement.

fi_ctrl passes the epoch that a placement starts to fi_ls with
``place_valid``. fi_ls drops the RS symbol that it keeps for the Doppler and
pilot CFO correlation when that symbol carries this epoch, because the kept
symbol is state and not an item on its way, and four placements later its
epoch alone would no longer tell it from a symbol of the current placement.

Flush
-----

Writing ``CTRL.FLUSH`` raises ``flush`` in the cycle after the write is
executed. ``flush`` stays high for at least 4 cycles and until ``ssb_idle``
and ``eq_idle`` are both high. During the flush, work items are withdrawn,
page counts, page states, entries, reservations and the started-symbol
record are cleared, a waiting placement is dropped and every job in the
queue ends with outcome FLUSHED. Its status records are queued after the
flush ends. Reports already in the
record FIFO are still sent, the record on m_meas is finished, and report
ports are held off (ready low) while the flush lasts.
``EVT_STATUS.FLUSH_DONE`` is set when ``flush`` falls. Because no read
address is accepted while ``flush`` is high, a read issued during a flush is
answered after it, so firmware sees the end of a flush as the completion of
its next read or as ``FLUSH_DONE``.

Measurement records
-------------------

fi_ctrl merges the report ports of fi_search, fi_loops, fi_ssb, fi_ls and
fi_eq and its own job status and error records, round robin, into a record
FIFO of eight records. A report port's ready is high in the cycle the
arbiter takes its record, and the arbiter takes a record whether or not the
FIFO has room, so m_meas never stalls a unit. A report or error record that
finds the FIFO full is dropped whole.

The merge takes at most one record a cycle, and none while ``flush`` is
high. In every other cycle in which a record is offered it takes the first
port that offers a record it can take, in the order fi_search, fi_loops,
fi_ssb, fi_ls, fi_eq, job status, error, starting after the port it took
last. A job status record that is not taken does not hold the turn, so a
record offered on a report port outside a flush is taken within seven cycles
unless a flush starts first.

Job status records wait for room for a limited time. The merge counts the
wait, the number of consecutive earlier cycles in which at least one job
status record was offered (some tag was ENDING outside a flush). The count
is cleared in every cycle in which no job status record is offered and
saturates at 65535. A job status record that finds the FIFO full is not
taken while the count is below ``MEAS_LIMIT``, and its tag stays ENDING.
Once the count has reached ``MEAS_LIMIT`` every job status record is taken
in its turn, and one that finds the FIFO full is dropped whole like any
other, until no job status record is offered. The job queue therefore keeps
retiring jobs when m_meas is held off or drains slowly, and ``MEAS_LIMIT``
of 0 treats job status records like every other record.

Every dropped record, of any type, adds one to ``CNT_MEAS_DROP`` and sets
``ERR_STATUS.MEAS_DROP``. A job whose status record is dropped has ended all
the same: its tag is freed and ``EVT_STATUS.JOB_END`` is set.

Every RS, EQ and SSB record of a job is taken by the merge before the job's
status record, so it enters the record FIFO ahead of that record or is
dropped. When the job status record is sent, every sent record of the job
therefore leaves m_meas before it. A commit can take the tag once the merge
has taken the job status record, before these records leave m_meas, so a
record that leaves before the job status record of its tag belongs to that
job. A job status record that is dropped frees the tag at once, and a record of
that job still in the FIFO can then leave after its tag has passed to a new
job. fi_ssb and fi_eq pulse the done of a job's last work item only once its
record has been taken, and the job ends after that pulse. fi_ls offers the
RS record of a work item in the cycle of the item's done pulse, and the job
status record is offered at the earliest two cycles after the last done
pulse of the job. In the order of the merge only the fi_eq port lies between
the fi_ls port and the job status port, so while a record waits at the fi_ls
port the job status port is served at most once, and only in the first two
cycles of the wait. The RS record is therefore taken first.

A flush clears every RS, EQ and SSB record that a unit has not yet handed to
the merge, together with the work items that would still produce one, and
their jobs end with outcome FLUSHED. A done pulse in a cycle of flush is
ignored, so a job whose record was taken just before the flush ends with the
flush as well, and that record leaves ahead of the FLUSHED job status
record.

MEAS_LIMIT (0x0060, RW): [15:0] LIMIT, in cycles, reset 4096 (11.4 us at
360 MHz). Bits [31:16] read as zero.

Records leave m_meas one word per beat, word 0 first, with TLAST on the last
word, and are never split or interleaved.

Word 0 of every record:

========  ==========================================
bits      field
========  ==========================================
[7:0]     record type
[11:8]    number of words, 1 to 8
[15:12]   job tag where the record belongs to a job
[31:16]   type-specific
========  ==========================================

A port that offers a word count of 0 or above 8 is sent as 8 words.

==========  ====  =========  ===========================================
type        code  from       when
==========  ====  =========  ===========================================
JOB         0x01  fi_ctrl    a job ends
SEARCH      0x02  fi_search  a search window ends
LOOPS       0x03  fi_loops   once a slot
SSB         0x04  fi_ssb     an SSB job's result
RS          0x05  fi_ls      each RS estimate or TRS symbol measured
EQ          0x06  fi_eq      a job's last element has left m_eq
CPML        0x07  fi_cpml    an acquisition sum is complete (through the
                             fi_loops report port)
ERROR       0x08  fi_ctrl    an error with a record
==========  ====  =========  ===========================================

JOB record, 3 words:

======  =========  ==========================================================
word    bits       field
======  =========  ==========================================================
0       [15:12]    tag
0       [18:16]    job type
0       [23:20]    outcome: 0 DONE, 1 LATE, 2 UNFIT, 3 FLUSHED, 4 FAILED
1       [15:0]     slot
1       [19:16]    RS estimates that failed (dropped RS symbols)
1       [23:20]    data symbols sent with failed elements
2       [13:0]     mask of data symbols sent with failed elements
2       [29:16]    mask of symbols dropped
======  =========  ==========================================================

A data symbol counts as failed when it was dropped or one of its entries
failed. FAILED is used for an SSB job that lost one of its symbols. A DONE
job with failed symbols sets ``ERR_STATUS.JOB_FAILED``.

ERROR record, 2 words:

=====  =============  ========================================================
code   name           word 1
=====  =============  ========================================================
1      PAGE_DROP      slot in [15:0], symbol in [19:16]
2      COMMIT         descriptor slot in [15:0], cause in [20:16], type in
                      [26:24]
3      LANE           zero
4      ARM            zero
5      BUS            byte address as presented on the bus, bits [1:0]
                      included, in [15:0], bit 16 set for a write
=====  =============  ========================================================

The error code is in word 0 [23:16]. Each error code has one register for a
waiting record. An error that arrives while the record of its code still
waits is counted as a dropped record.

The records of the other units are laid out by the units themselves:

======  =====  ===================================================================
type    words  layout
======  =====  ===================================================================
SEARCH  7      numerics of fi_search (number of valid peaks, overrun flag, the three
               best peaks)
LOOPS   7      numerics of fi_loops (slot, NCO word, frequency and timing state,
               slips and inserts)
SSB     8      numerics of fi_ssb (N_ID, SSB index, half-frame, metrics, energies)
RS      6      below
EQ      5      numerics of fi_eq (beats sent, failed, ill-conditioned, mean SINR)
CPML    4      numerics of fi_loops (symbols summed, mean gamma, mean energy)
======  =====  ===================================================================

RS record, produced by fi_ls for each RS estimate and TRS symbol: word 0 tag
and [19:16] symbol, word 1 [15:0] slot and [18:16] entry, word 2 noise
variance in [15:0] and its signed exponent in [21:16], word 3 RSRP, word 4
[15:0] mean delay and [31:16] rms delay spread (signed samples, Q8.8), word 5
[15:0] residual CFO (signed, SCS x 2^-16, TRS only) and [31:16] Doppler
estimate (Hz).

The ``CPML_ACQ_*`` registers capture words 0 to 3 of the latest CPML record
as described above.

Coefficient window
------------------

A write to ``COEF[n]`` (0x4000 + 4n, n from 0 to 4095) pulses ``coef_valid``
for one cycle with ``coef_addr`` = n and ``coef_data`` the written word, in
the cycle after the write is executed. Bit 11 of n selects fi_finterp (0) or
fi_tinterp (1), and the rest is that unit's own coefficient address map.
Reads of the window return zero with OKAY. Coefficients must not be written
while a job that uses them is in flight.

Ports added to fi_ctrl
----------------------

The readback registers need these inputs and outputs besides the fixed list:

=================  ===  =========  ==========================================
port               dir  width      meaning
=================  ===  =========  ==========================================
est_valid          in   1          CP estimate strobe from fi_cpml
est                in   FI_EST_W   CP estimate
pil_cfo_valid      in   1          residual CFO strobe from fi_ls
pil_cfo            in   16         residual CFO
fpt_valid          in   1          first-path timing strobe from fi_ls
fpt_timing         in   16         first-path timing
cpml_acq_start     out  1          start an acquisition sum
cpml_acq_log2n     out  4          log2 of the symbols summed
=================  ===  =========  ==========================================
