=============================
Repacker and Equalizer
=============================

This document gives the choices made in wgx_repack and wgx_equalizer where
the Wigtonix-DSA Instance Interface leaves them open, and the fixed-point
formats of the equalizer.

Repacker
========

The repacker collects the T-samples of the timing unit into blocks of eight,
main and offset samples side by side. A block leaves as soon as eight samples
of the gate are present. The stop cycle closes the gate with a last block
that holds the 0 to 7 remaining samples, so a gate without samples gives one
block with first, last and count 0. Lanes at or past count read zero.

The first gate after reset has tag 0, and the tag toggles when a gate closes.

The start cycle may carry samples. The stop cycle must carry none, no sample
may arrive outside a gate, and a gate must close before the next starts.
Assertions check these rules.

Latency
-------

A block is on o_blk in the cycle after the o_tv cycle that completes it. A
sample therefore waits 1 + ceil(7 / n) cycles at most, where n is the fewest
samples in any cycle of the gate.

===================================== ==========================
Samples a cycle                       Most cycles from o_tv
===================================== ==========================
Exactly 4                             2
4 or more                             3
4, with single cycles of 3            3
7 or 8                                2
===================================== ==========================

At the lowest rate less 0.2 %, cycles of three samples are single, so a
T-sample reaches o_blk within 3 cycles.

Equalizer
=========

Latencies
---------

============================== ========
Path                           Cycles
============================== ========
i_blk to o_y                   2
o_y to o_align                 264
i_chk to o_err                 3
i_chk to the tap registers     7
o_err to o_eps                 2 (PRED_LATENCY)
o_err to the predictor taps    5
============================== ========

A block's update is therefore in the taps 2 + 264 + 7 = 273 cycles after the
block entered the filter, and at full rate about 270 blocks are filtered with
taps that do not yet include it.

Filter
------

The filter computes y(k) = sum over i of c(i) * x(k - i) for the ten taps.
Samples before the gate's first block read zero, and the history is taken
from the previous blocks of the same gate. Entry x(k - 9) of lane 0 comes
from two blocks back.

============ ======== ==================================================
Value        Bits     Format
============ ======== ==================================================
x            10       Signed T-sample, as tsamp_t
c(i)         10       Signed, 256 is 1.0, range -2.0 to 1.996
Product      20       Signed, registered in the first stage
Sum          24       Sum of ten products plus 128
y            10       Sum shifted right by 8, saturated to -512 to 511
============ ======== ==================================================

Adding 128 before the shift rounds halves upwards. The lanes of y at or past
count read zero.

Error Stage
-----------

The bit a(k) is taken from ref_bits when the block's locked flag is set, and
from bits otherwise. Bits a(k - 1) to a(k - 3) are the choices made for the
previous block of the gate. Before the gate's first bit they read as bit 0,
so a = -1.

============ ======== ==================================================
Value        Bits     Format
============ ======== ==================================================
g(j)         11       Signed target tap of the gate's context copy
yhat         12       Sum of +-g(j), clipped to -512 to 511
e            12       y - yhat, -1,023 to 1,023
============ ======== ==================================================

The taps of PR4 and EPR4 reach +-1,023 at the largest TARGET_GAIN, and the
custom taps are the 10-bit register values sign-extended. The ideal sample is
clipped to the range of y, as the Instance Interface (Equalizer and Detector)
requires of every stage that uses a level of the target. A level beyond that
range is therefore met by a saturated equalizer output with an error of 0.
Because y and yhat share that range, e needs no saturation. The yhat and e
lanes at or past count read zero. The header, checked and locked of o_err are
those of i_chk.

LMS
---

Once per block every tap but main_tap takes a step, with sgn(0) = 0 and the
sum over the block's lanes 0 to count - 1.

::

  D(i)   = sum over k of -sgn(e(k)) * x(k - i)
  acc(i) = sat(acc(i) + floor(D(i) * 2^16 / 2^mu_shift))

D(i) is a 14-bit signed value, at most 4,096 in size. Each tap is kept in a
26-bit accumulator with 16 fraction bits below the tap unit, and the filter
uses its top 10 bits, so a step is 2^-mu_shift of one tap unit (1/256) for
each unit of D. Accumulators saturate at the tap range. Below 2^-16 of a tap
unit the step rounds towards minus infinity.

A load sets the accumulators to the committed taps with a zero fraction. It
happens at the first block of a gate whose context has cmd_first or has
neither measure nor average, and that block is filtered with the loaded taps.
Steps are taken only when the context of the block's own gate has eq_adapt
and no eq_freeze, eq_adapt being default_eq_adapt in a gate that no measure
or average owns. A four-bit load epoch counts the loads
at the filter, and every gate carries the epoch after its own load. A step
whose gate carries an older epoch than the filter belongs to a gate before
the last load and is dropped. Without a load the gate shares the epoch of
the gate before it, so the taps and the late steps of that gate carry over.

The loop delay of about 270 blocks limits the step. On a three-tap channel at
full rate in the unit test, mu_shift 13 converges in ten sectors, mu_shift 11
settles with ten times the error power, and mu_shift 9 diverges. The reset
value is 13.

Gate Contexts
-------------

Gates that rise 40 cycles apart put up to eight gates between the filter and
the error stage, so the unit keeps the context of each gate in an in-order
queue of eight entries. One cycle after the first block of a gate passes the
filter, the target, the adapt condition, mu_shift, main_tap and the load
epoch are pushed. The entry is taken when that gate's first block reaches the
error stage (the first block of i_chk) and is in force until the next gate's
first block arrives there. The error stage carries the adapt condition,
mu_shift, main_tap and epoch of each block down its pipeline to the LMS.
Assertions check that a push never meets a full queue and that a first block
at the error stage never meets an empty one.

The load decision and the loaded taps are taken from registers of the
context, one cycle ahead of the first block. The context is steady for many
cycles before a gate's first block reaches the filter, and assertions check
that it does not change in the cycle before.

Noise Predictor
---------------

wgx_eq_pred holds the two predictor taps p1 and p2, forms the prediction
error eps(k) of every lane of o_err and adapts the taps with the block
sign-LMS rule of the Noise-Predictive Detection section. Its taps leave on
o_np_taps to the detector, and eps leaves on o_eps, a pblk_t with the header
and checked mask of its error block, to statistics.

The unit is a five-stage pipeline from o_err, as listed below.

======= ====================================================================
Stage   Work
======= ====================================================================
0       Error window e(k - 2) to e(k + 7), taps of the block's gate, two
        Booth products a lane
1       Carry-save sum of five rows and one carry-propagate add, eps
        registered and sent on o_eps
2       Terms sgn(eps(k)) * e(k - i), carry-save tree and add, D(1) and D(2)
3       Step D(i) * 2^16 / 2^mu_shift, clamped to 26 bits
4       Accumulator add and saturation
======= ====================================================================

The products use the identity -p e = (~p) e + e, so that the row sum

  u(k) = 128 e(k) + 127 + (~p1) e(k-1) + e(k-1) + (~p2) e(k-2) + e(k-2)

equals 128 e(k) + 127 - p1 e(k-1) - p2 e(k-2), and eps(k) = floor(u(k) / 128)
is bits 21:7 of u(k). No tap is negated in the loop. In a gate of ML mode
the taps enter the products as zero, so eps(k) = e(k).

============ ======== ==================================================
Value        Bits     Format
============ ======== ==================================================
p(i)         9        Signed, 128 is 1.0, range -2.0 to 1.992
e            12       Error of o_err
u            22       Row sum, at most 1,310,847 in size
eps          15       Signed, at most 10,240 in size
D(i)         16       Signed, at most 16,384 in size
Step         26       Clamped like the equalizer steps
acc(i)       25       Signed, 16 fraction bits below the tap unit
============ ======== ==================================================

Lanes of eps at or past count read zero and add nothing to D. A block in
cycle c reads the taps in force in that cycle, and its step is in the
accumulators for blocks from cycle c + 5 on. Blocks closer than five cycles
therefore see up to four steps fewer than the rule would give them one at a
time. The unit test follows this timing exactly.

The predictor keeps its own queue of eight gate contexts, pushed one cycle
after a gate's first block passes the filter: det_mode, the adapt condition
(NP mode, np_adapt and no np_freeze), np_mu_shift, whether the gate loads,
NP_TAPS and the load epoch, counted as in the LMS. The head of the queue is
held in a register and taken when the gate's first block reaches the error
stage. One tap set serves the error stage. A loading gate loads NP_TAPS into
it with a zero fraction when its first error block arrives, and that block
and its gate use the loaded taps. Steps still in flight from the gates before
it carry an older epoch and are dropped, and a load wins over a step in the
same cycle. A gate that does not load shares the taps and the epoch of the
gate before it, so adapted taps carry over and the last steps of the gate
before land in them.

o_np_taps shows the taps of the gate whose blocks enter the detector. From
two cycles after a loading gate's first block reaches the filter (the cycle
in which that block leaves on o_y) until that block reaches the error stage, it shows the loaded NP_TAPS, held aside for
this, while the error stage still adapts the taps of the gates before it.
Otherwise it shows the tap set and follows every step from the cycle after
the step. An engine that takes the taps at a later point of its own pipeline
must delay them by the same cycles as the block, or the last window of a gate
can take the loaded taps of the next.

Alignment Line
--------------

The line delays the entry {header, x, y, offs}, an ablk_t of 248 bits, from
o_y to o_align by DET_LATENCY + CHK_LATENCY cycles. It is one single-port
RAM of 496-bit words, which holds two entries a word.

============ =====================================================
Item         Layout
============ =====================================================
Word         Bits 247:0 the entry of the even cycle, bits 495:248
             the entry of the odd cycle that follows
Depth        (DELAY - 2) / 2 = 131 words, two 256 x 256 macros
             side by side
Write        In odd cycles, the held even entry with the new one
Read         In even cycles, the word that the next cycle overwrites
Output       Even entry and odd entry registered, three cycles in all
============ =====================================================

The delay must be even and at least 6. Until the write address has wrapped
once after reset, words read from the RAM hold no entry and leave as empty
blocks.
