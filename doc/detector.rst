=========================
Block Viterbi Detector
=========================

.. sectnum::

Overview
========

The detector turns the equalized samples of each gate into bits with sixteen
engines that each run one 128-step Viterbi window at a time. Block k of a gate
holds samples 64k to 64k + 63 and is decided by window k, which covers samples
64k - 32 to 64k + 95. Window 0 has no warm-up and starts from equal metrics.
Samples past the end of the gate are erasures with zero branch metrics. Every
block leaves DET_LATENCY cycles after it entered, with its header unchanged.

Each gate runs in one of two modes, copied from det_mode of the gate context
with the target. ML mode is the plain Viterbi detector of the target. NP mode
is a noise-predictive detector of predictor order 2 on the same eight-state
trellis, which whitens each window with the predictor taps on i_np_taps and
keeps two older bits per state along its survivor path. Both modes run on
one datapath, and an ML window is an NP window with both taps zero.

The RTL is split into six modules.

================== ==================================================
Module             Content
================== ==================================================
wgx_detector       Engine array, block delay line, output selection
wgx_det_sched      Input quantization, window rotation, buffer writes
wgx_det_levels     Level unit: two context copies, taps, level table
wgx_det_engine     Input buffer, whitening, metric pipeline
wgx_det_acs        Add-compare-select with per-survivor bits
wgx_det_trace      Survivor banks, best final state, traceback
================== ==================================================

The detector has one port beside the block stream and the gate context.

================ ====== ========================================================
Port             Width  Content
================ ====== ========================================================
i_np_taps        2 x 9  Predictor taps p1 (index 0) and p2 (index 1) in force
                        in this cycle, signed, 128 is 1.0
================ ====== ========================================================

Quantization
============

The detector works on 7-bit samples. Each 10-bit sample y is rounded to a
step of 8 with halves going up and clipped to the symmetric range -63 to +63,
so yq = clip((y + 4) >> 3). The eight levels whose newest bit is 1 are
L(p) = g0 + g1 a1 + g2 a2 + g3 a3, with p holding b(k-1), b(k-2) and b(k-3)
in bits 2, 1 and 0. They are quantized in the same way, and the other eight
levels are their negatives, so the pairs stay exactly symmetric. Levels beyond
the sample range are clipped to it, which matches a saturated equalizer
output and bounds the metrics for any custom target.

The branch metric is yhat^2 - 2 yq yhat, with y^2 dropped. One product yq L(p)
serves both branches of a pair, so a step takes eight 7 x 7 products.

The table gives the bit error rates from ber.py beside the unit test, for EPR4
at a gain of 64 with white Gaussian noise added to the ideal samples before
rounding to 10 bits. Each row uses 250 gates of 4,096 random bits. The
floating-point detectors use the unquantized samples and exact levels, in the
same windows and over the whole gate.

======== ======== ============= ================ ================ ==========
Sigma    SNR dB   Quantized     Float, windows   Float, sequence  Ratio
======== ======== ============= ================ ================ ==========
34       11.52    5.03e-4       4.81e-4          4.81e-4          1.05
36       11.02    1.11e-3       1.06e-3          1.06e-3          1.05
38       10.55    2.15e-3       2.16e-3          2.16e-3          1.00
======== ======== ============= ================ ================ ==========

The quantized detector stays within 5 percent of the floating-point rate,
well inside the allowed factor of 1.3. The step of 8 leaves the EPR4 levels of
a gain of 64 exact at 0, 16 and 32, and keeps a usable resolution for lower
target gains.

Metric Widths
=============

The widths below follow from the quantization.

=================== ====== =====================================================
Quantity            Bits   Range
=================== ====== =====================================================
Sample yq           7      -63 to +63
Level L(p)          7      -63 to +63
Level square        12     0 to 3,969, unsigned
Product yq L(p)     13     -3,969 to +3,969
Branch metric       15     -3,969 to +11,907
Metric difference   16     Difference of the two branch metrics of a state
Path metric         17     Modulo 2^17, never normalized
=================== ====== =====================================================

For a given sample the branch metrics of one step differ by at most
R = (63 + 63)^2 = 15,876. Any state is reached from any other in three steps,
so the path metrics of one step lie within 3R, and the two candidates of an
add-compare-select lie within 4R = 63,504, which is below 2^16. The sign of
the 17-bit difference therefore orders any two candidates, and the final
best-state search uses the same rule.

These are the ranges of ML mode. The engine runs an ML window on the NP
datapath of section 5, which works in half steps. There the whitened sample
is 2 yq and every level is 2 L(p), so each branch and path metric is exactly
four times the one above, within the NP widths of section 5.6. Scaling by
four keeps the order of any two candidates and every tie, so an ML window
decides exactly as above.

The first step of a window starts from equal metrics, which makes its result
the smaller branch metric of each pair and its decision the sign of their
difference. The engine forms this result from the registered branch metrics
and selects it after the loop adders, instead of clearing the path metrics
ahead of them, so the window start flag, which loads every metric bit, does
not lengthen the loop. The decisions are registered once more before they
are written to the survivor bank, because each bit fans out to every row of
the flop array. The write therefore lands one cycle after its ACS step.

Tie Rule
========

An add-compare-select takes predecessor {s'[1:0], 1} only when its candidate
is strictly smaller, so a tie keeps the predecessor whose oldest bit is 0.
The final state is the one with the smallest metric, and of equal metrics the
lowest-numbered state. It is found by three rounds of pairwise compares in
which the right-hand state wins only when strictly smaller. The Python model
applies the same rules on exact integers.

Noise-Predictive Mode
=====================

Taps, Mode and Table
--------------------

An engine takes its window's mode, taps, history and level table in the cycle
in which it starts the window, in both modes, and keeps them until the last
step of the window has passed the branch stage. The taps of window k are the
values of i_np_taps in the cycle in which the block that starts the window
enters the detector, which is input block 8k for window k. In a window of ML mode both taps are taken as 0,
whatever i_np_taps holds.

The level unit keeps one copy of the target and the mode per gate tag, loaded
from i_ctx with the first block of the gate, and rebuilds the tables of both
copies from them and from i_np_taps in every cycle through a five-stage
pipeline. Every engine start reads the table of its own gate's copy built
from the taps of the cycle named above. Taps or a mode that change while
engines hold windows of two gates therefore reach only the windows that start
later, and a window is decided with one tap set and one table throughout.

Whitening
---------

Each engine whitens its window's samples with its taps p1 and p2 (signed,
-256 to 255, in units of 1/128),

::

  z(k) = clip((128 yq(k) - p1 yq(k-1) - p2 yq(k-2) + 32) >> 6)

where >> is an arithmetic shift (floor) and clip limits the result to the
symmetric range -254 to +254. The result is in half steps of the sample, a
step of 4 on the 10-bit scale, and rounds halves up. The clip is at 127
whole steps, not at the 9-bit range, so that the ranges of z and of the
metrics are those of whole steps. The two samples before the first step of a
window come from the engine's history registers, which it loads at window
start: samples 64k - 34 and 64k - 33 for window k of 1 or more, and zero for
window 0, whose first step is sample 0 of the gate. Later steps use the
previous samples of the same window. The z of an erased step is never used,
because every later step of the window is erased as well. With p1 = p2 = 0,
z(k) = 2 yq(k).

Whitened Levels
---------------

The whitened target is h = g * (1, -p1, -p2), six taps, so the ideal value
of a sample depends on bits b(k) to b(k-5). The detector quantizes its
levels as the ML level of the first four bits less a prediction part
quantized tap by tap, both in half steps. With g0 to g3 the 10-bit target
taps and g(-1) = g(4) = 0, the five prediction taps are

::

  q(j) = clip((p1 g(j-1) + p2 g(j-2) + 256) >> 9),   j = 1 to 5

clipped to -126 to +126, that is 63 whole steps (a step of 4 on the target
scale and 1/128 on the taps). The 32 levels whose newest bit is 1 are
indexed by m, which holds b(k-1) to b(k-5) in bits 4 to 0, with
a(i) = 2 b(i) - 1:

::

  L(m) = 2 Lml(m >> 2) - sum over j = 1 to 5 of a(k-j) q(j)

where Lml(p) is the quantized, clipped ML level of section 2 with p holding
b(k-1) to b(k-3). The other 32 levels are the negatives, -L(~m) for the
branch whose newest bit is 0 and whose older bits are m, so the table stays
exactly symmetric. The level unit forms the 32 squares L(m)^2. With
p1 = p2 = 0 every q(j) is 0, L(m) = 2 Lml(m >> 2) and z = 2 yq, so every
metric is four times its ML value and the decisions are those of ML mode for
every target.

The prediction taps and z are kept to half a step because the prediction
parts of typical taps are only a few steps in size. Rounded to a whole step,
they put the whitened levels of EPR4 at a gain of 64 with taps (-6, -63)
up to 1.5 steps off, which costs most of the gain of the NP mode. In the
instance test np_ml_ratio, with those taps at the SNR where the
floating-point NPML detector reaches 1e-3, the ratio of the ML to the NP
bit error rate is 1.08 with whole steps and 1.55 with half steps, against
1.71 for the floating-point detectors. The ML part stays on the whole step
of section 2, which keeps the NP mode with zero taps exactly equal to the ML
mode.

Per-Survivor Bits
-----------------

The state s holds b(k-1), b(k-2) and b(k-3) in bits 2, 1 and 0, as in ML
mode. Each state also holds u(s), the bits b(k-4) and b(k-5) of its survivor
path in bits 1 and 0. At the first step of every window, window 0 included,
u is 0 for every state. The add-compare-select of next state s' takes its
two candidates from the predecessors s = {s'[1:0], c} for c = 0 and 1, each
on the branch n = {s'[2], s'[1:0], c, u(s)}, whose newest bit is s'[2] and
whose m is {s'[1:0], c, u(s)}. The survivor's bits shift in from the picked
predecessor:

::

  u(s') = {c, u(s)[1]}   for the picked c and its predecessor s

Branch Metrics
--------------

The metric of branch n with newest bit 1 and older bits m is

::

  M = L(m)^2 - 2 z L(m)

and that of the branch with newest bit 0 and older bits m is L(~m)^2 +
2 z L(~m). Every step forms all 64 metrics. The products z L(m) are exact
sums of the eight products 2 z Lml(p) and the five products z q(j), with the
signs of the bits of m. A step whose sample is erased has all 64 metrics
zero and still runs the add-compare-select and shifts u.

The tie rules are those of section 4. An add-compare-select takes c = 1 only
when its candidate is strictly smaller. The first step of a window starts
from equal metrics and u = 0, so its result is the smaller metric of each
pair, c = 1 only when strictly smaller, and u(s') = {c, 0}. The final state
and the traceback are those of ML mode, and the survivor bank holds the
decisions c alone, since u follows from the path.

Widths
------

The widths below follow from the tap range, magnitudes below 2, the 7-bit
input and the half step of z and q.

=================== ====== =====================================================
Quantity            Bits   Range
=================== ====== =====================================================
Tap p1, p2          9      -256 to +255, 128 is 1.0
Whitened sample z   9      -254 to +254
Prediction tap q    8      -126 to +126
Level L(m)          11     -756 to +756
Level square        20     0 to 571,536, unsigned
Product z L(m)      19     -192,024 to +192,024
Branch metric       21     -64,516 to +955,584
Metric difference   21     Difference of two branch metrics of a step,
                           -1,020,100 to +1,020,100
Path metric         23     Modulo 2^23, never normalized
=================== ====== =====================================================

A branch metric is (z - L)^2 - z^2, so for a given sample the metrics of one
step differ by at most R = (254 + 756)^2 = 1,020,100. A state's path metric is
at most the candidate through each of its predecessors, whichever of its four
metrics the survivor bits select, and at least the smallest metric of the
previous step plus the smallest branch metric. Any state is reached from any
other in three steps, so the path metrics of one step lie within 3R, and the
two candidates of an add-compare-select lie within 4R = 4,080,400, which is
below 2^22. The sign of the 23-bit difference therefore orders any two
candidates, and the final best-state search uses the same rule. Four times
the ML ranges of section 2 lie inside these.

Add-Compare-Select
------------------

The 64 branch metrics are registered ahead of the loop. For each candidate
the survivor bits of its predecessor, written by the previous step, select
one of four metrics. The compare is decided by the sign of
(PM1 - PM0) + (BM1 - BM0), formed from the two path metrics and the two
selected branch metrics in carry-save form and one carry chain, in parallel
with the two candidate sums. The pick then selects the new metric and the new
survivor bits.

Schedule
========

Windows and Engines
-------------------

The input blocks of a gate are numbered from 0 at the block marked first. A
window is 16 rows of eight samples, and input block j = 8k + r lands in row
r + 4 of window k. Blocks with r below 4 also land in row r + 12 of window
k - 1, and blocks with r of 4 or more land in row r - 4 of window k + 1.
Window k starts at input block 8k, the first block of the samples it
decides, on the next engine of the rotation. The rotation runs on across
gates in strict order. A block 8k with count 0, or one that the gate does not
reach, starts no window, so every window decides bits and no engine is held
by a window past the end of its gate.

The four warm-up rows of window k (input blocks 8k - 4 to 8k - 1) arrive
before the window starts. They are written ahead to the engine that the
rotation gives window k. That engine may still run its previous window, which
has fetched those rows long before, and the start keeps their written flags.
If the gate ends before input block 8k, the rows are left unused and the
engine takes the first window of the next gate, which has no warm-up. A last
block with count 0 writes nothing.

Each engine latches its taps, history and level table when its window
starts. The table comes from one of two context copies chosen by the block
tag. A copy is taken from i_ctx when the first block of a gate arrives, and
the copies feed the five-stage pipeline of the level unit, which is ready
when the first window of the gate starts. The scheduler holds the last two
samples of input block 8k - 5 as the history of window k, and zero for
window 0.

Engine Timeline
---------------

The table counts cycles from the cycle t in which the block that starts the
window enters the detector.

================ ================= ============================================
Cycle            Window 0          Later windows
================ ================= ============================================
t + 5            Start             Start
t + 6            First fetch       First fetch
t + 12 onward    ACS, step 32 on   ACS, step 0 on
t + 107          Last ACS          (t + 139) Last ACS
t + 108          Best state        (t + 140) Best state, three cycles
t + 111          Traceback         (t + 143) Traceback, 96 reads
t + 208          Decisions ready   (t + 240) Decisions ready
================ ================= ============================================

The engine fetches one buffer row every eight steps. A step's sample passes
six stages after its fetch.

================ =============================================================
Stage            Work
================ =============================================================
Read             Lane select, prediction p1 yq(k-1) + p2 yq(k-2)
Whiten           z(k), rounded and clipped
Multiply         Eight products 2 z Lml(p) and five products z q(j)
Sum              The 32 sums z L(m)
Branch           The 64 branch metrics
ACS              Add-compare-select and survivor bits
================ =============================================================

The traceback starts from the best state of step 127 and walks back to step
32 through the survivor bank of its window, while the next window of the
engine writes the other bank. The 64 decided bits are kept in the engine
until its next traceback ends.

A window on one engine can start 133 cycles after the previous one started,
when the previous window's last step has reached the branch stage, the last
stage that reads the table. After window 0, which has no warm-up, the engine
is free after 101 cycles. Within a long gate at 3.6 Gb/s plus 0.2 percent,
sixteen windows take at least 136 cycles, which leaves three cycles of
margin.

Short gates start windows more often, because every gate starts a window 0
at its first block. The rotation keeps its engines free for every gate length
when the input holds the read gate rule of the instance, which the gate
qualifier at the instance input enforces:

- a gate rises at least 40 cycles after the previous gate rose, and
- a gate rises at least 8 cycles after the previous gate fell.

The blocks of a gate then follow the gate at the sample rate of the channel,
at most 7.52 samples a cycle. Under these conditions the smallest margin over
all gate lengths of 1 to 300 cycles and all sequences of them is two cycles
at the highest rate, and it grows at lower rates. Gates that are 7 cycles
apart leave no margin, and closer gates can start a window on a busy engine.

Latency
-------

Block k leaves the detector D cycles after its input block 8k entered, and
its decisions must be ready one cycle before. Input block 8k starts the
window, so D must be at least 240 + 1 = 241 cycles in both modes.
DET_LATENCY = 256 keeps 15 cycles of margin and is the same in both modes.

The output takes the 64 decisions of a block from its engine when the first
input block of that block leaves, and the other seven input blocks use this
copy. Lanes from count to 7 are zero.

Limits and Decisions
====================

The interface specification leaves the points below open. The detector
handles them as the table shows.

============================== ================================================
Point                          Handling
============================== ================================================
Input rate                     The samples of each window must arrive at one
                               per cycle or faster, so every row is written
                               before its fetch. The channel gives 4 to 7.5.
                               An assertion checks it.
Window spacing on one engine   At least 133 cycles, or 101 after a window 0,
                               checked by an assertion
Gate spacing                   Gates rise at least 40 cycles apart and at
                               least 8 cycles after the previous gate fell,
                               at the instance input. Closer gates can start
                               a window on a busy engine, which an assertion
                               flags.
Window past the gate end       Not started
Block outside a gate           Passed through with undefined bits and flagged
                               by an assertion on the block stream
Taps outside a gate            Never read, since only a window start reads
                               them
Reset                          The output stays invalid for 253 cycles after
                               reset, until the delay line holds only blocks
                               that entered after reset
============================== ================================================

Verification
============

The unit test detector_stream plays a stream through the detector and
compares every output block with an independent bit-exact Python model,
det_model.py, which runs the same quantization, windows, erasures and tie
rules. The stream holds noiseless PR4, EPR4 and custom gates, which the model
must decide without error past their first eight bits, short gates of 0 to
200 samples at several rates, full-scale random samples with clipped levels,
all-zero and saturated gates, a reset in mid-gate, and twelve full-rate gates
of 4,097 to 4,160 samples, 64 cycles apart, with changing targets and noise.
The gate context moves on right after each first block, so the detector must
use its own copy. Every gate of this test is of ML mode.

The unit test detector_np plays streams of NP gates through the detector and
checks every output block against the NP path of the same model. Its seeds
cover taps at both ends of the range, taps that change in every block so
that each window takes its own, ML and NP gates that alternate 64 cycles
apart with the mode moving on after each first block, gates that end in
mid-block with erased steps, noiseless gates, and NP gates with both taps
zero whose bits must equal those of ML mode.

The unit test detector_spacing plays gates at the spacing limit of the read
gate rule at 3.6 Gb/s plus 0.2 percent, each gate rising as early as the rule
allows, and checks every output block against the same model. It holds a
gate of 125 cycles followed by one of 260, gates of 107 to 129 cycles, twelve
gates of 32 cycles with constant input, runs of equal gates at the lengths
with the least engine margin, and random lengths of 1 to 300 cycles. Full
blocks enter in the cycle that completes them and the last block in the
first cycle after the gate.

The formal run dv/formal/detector/detector.sby checks a detector of four
engines with 16-sample blocks and 8-sample warm-up and tail, at a latency of
72, with bounded model checking to a depth of 120 cycles with the ABC bmc3
engine. Blocks of a gate arrive 5 to 8 cycles apart. A gate starts at least
9 cycles after the last block of the previous gate and at least 16 cycles
after its first block, the small-size image of the channel's rate and of the
read gate rule, at which the rotation has the least margin. The
mode, the taps and the samples are free inputs, so the engines run the
pipeline and the window spacing of the NP mode. The run reads a flop model
of wgx_ram_1r1w, because the formal front end cannot elaborate the
implication properties of the RAM wrapper. It proves that every window
starts on exactly one engine, the next in the rotation, that blocks leave in
order after the fixed latency with their headers unchanged, together with
the assertions of the RTL, including
the readiness of each output block and that no window starts on a busy
engine. The operator checks of the arithmetic library, which has its own
proof, the metric bounds of the ACS and the value check of each window's
table are dropped from the run, because they hold the whole metric datapath
in the model. Two proofs of their own cover them at every depth. The first
runs the ACS alone at the NP widths with free branch metrics within the
range of the Widths table, and the second runs one engine with free starts
and table inputs under the rule that no window starts on a busy engine,
which the detector proof checks to its depth. The two detector benches run
these checks as well.
