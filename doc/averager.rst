=====================
Averager Unit Note
=====================

.. sectnum::

Design
======

wgx_averager runs the average command. It adds the offset stream of the
alignment line into one accumulator per pattern position and phase, steers
the offset quarter of the timing unit pass by pass, correlates the averages
with the pattern, forms the transition response and finds its peak and PW50.
The averages and the response are written through DMA client 3, and the
record words come back to the dispatcher in eng_rsp_t. This note records the
choices that the Wigtonix-DSA Instance Interface leaves to the unit.

The RTL is split into the modules below.

================== ==========================================================
Module             Content
================== ==========================================================
wgx_averager       Input stage, command state, transition response memory,
                   response
wgx_avg_pass       Pass control, bank entries, sync and progress runs of the
                   gate outcome
wgx_avg_banks      Entry FIFO, 16 accumulator banks with read-modify-write,
                   clear, readout
wgx_avg_xbar       Lanes of an entry onto the banks, split of a wrapping
                   entry
wgx_avg_pattern    PRBS7, PRBS9 and PRBS11 generator and user pattern reader
wgx_avg_corr       65 lag sums, running sum, saturation, sharpening and
                   peak search
wgx_avg_calc       Parabola peak, calculation sequence, shared adder and
                   multiplier
wgx_avg_pw50       Half-peak crossings by bisection, PW50
wgx_avg_mul        Sequential carry-save multiplier
wgx_avg_wadd       Wide adder that adds one 16- or 21-bit chunk a cycle
wgx_avg_out        Readout into 16-byte beats for the DMA client
wgx_avg_pkg        Widths, calculation steps, entry and bank records
wgx_avg_gain_pkg   Sharpening gains per bin of nco_step (generated)
================== ==========================================================

Ports
=====

The ports are listed below. Every port is synchronous to i_clk.

============= ===== ============ =============================================
Port          Dir   Type         Use
============= ===== ============ =============================================
i_ctx         in    gate_ctx_t   average, cmd_first, setup.user_len,
                                 setup.sync_fail_gates,
                                 setup.no_progress_gates, setup.nco_step
i_align       in    ablk_t       hdr, pass and offs of the alignment line
i_chk         in    cblk_t       data mask and sync_found of the same block
i_cmd         in    eng_cmd_t    arm, abort, descriptor words 1, 2, 4 and 5
o_rsp         out   eng_rsp_t    busy, done, status, flags and result words
o_quarter     out   2 bits       Offset quarter for the timing unit
o_user_raddr  out   7 bits       User pattern word address (a register)
i_user_rdata  in    32 bits      User pattern word, one cycle after the address
o_dma_req     out   dma_req_t    Averager DMA client request
i_dma_rsp     in    dma_rsp_t    ready, full and done of the client
============= ===== ============ =============================================

Accumulation
============

Gates and Positions
-------------------

The unit is armed by i_cmd.arm and takes a gate when the block marked first
reaches it with ctx.average set, provided the gate is the command's first
(ctx.cmd_first) or a later one. A gate that was open at arm time or belongs to
an aborted command is therefore never taken. The context of the command's
first gate gives the period of a user pattern and the two limits.

The data lanes of a block form one run up to its end. The position of the
first data lane of a gate is 0, and every data lane after it counts one. The
checker's slip-corrected position is not used, as the interface counts
positions from the first data bit.

Passes
------

Pass j uses quarter q = 4j / phases. A pass starts at the first data lane
whose position mod P is the one due (0 for a new pass) in a block whose pass
tag equals q. From there every data lane is added, in order, until the pass
has periods x P samples or the gate ends. A gate that ends in mid-pass leaves
the position due, and a block whose tag differs from q while a pass runs stops
it in the same way. The lanes of a block after the end of a pass are not
added, because a new pass waits for a block with the new tag.

o_quarter is set to 0 by arm and to the next quarter in the cycle after the
block that ends a pass reaches i_align. It keeps its value after the last
pass.

Banks
-----

The 8,188 accumulators sit in 16 banks selected by position mod 16. A bank is
a 256 x 64 wgx_ram_1r1w (two macros). Word {phase bit 1, position bits 10:4}
holds phase 2k in bits 31:0 and phase 2k + 1 in bits 63:32. Only one phase is
added at a time, so the half that an update does not touch is never in
flight, and whole words are written with a constant mask. An update reads in
one cycle, takes the word in the next, adds in the third and writes from
registers in the fourth. An accumulator returns only after P >= 127 samples,
at least 15 cycles later, so no forwarding is needed, and an assertion
checks it.

A block that wraps at the period end is one entry with the lanes before the
end and those after it, the latter on banks 0 up. The two parts can meet on
one bank only when P mod 16 is 1 to 7 and the block holds more than P mod 16
lanes, and such an entry is issued in two cycles. The entry FIFO is eight
deep. A wrap comes at most once in P / 8 >= 15.9 blocks, and the stream is
valid on at most 94 % of cycles, so the FIFO drains between wraps.

Clear
-----

Arm starts a clear of all 256 words of every bank, one word a cycle, which
takes 256 cycles. The command's first gate starts at the next gate rise after
arm, and its first block reaches the unit about 300 cycles later, with the
first data lanes another preamble and mark behind. An assertion checks that no
sample is added during the clear.

Ends
----

A gate taken by the command counts in the gates owned (result word 63) up to
and including the gate in which the last pass ends. When the last block of a
gate arrives, a gate without sync_found on any block adds one to the run of
gates without a mark, and a gate that added no sample adds one to the run of
gates without progress. A gate resets the run it does not add to. The command
ends with SYNC_FAIL when the first run reaches ctx.setup.sync_fail_gates, and
otherwise with NO_PROGRESS when the second reaches
ctx.setup.no_progress_gates. A limit of zero disables its end. A command that
ends in this way writes nothing to its region.

Correlation and Transition Response
===================================

After the last pass and once the banks are idle, each phase is correlated in
turn. The pattern source starts at position P - 32, and 65 bits a(P - 32) to
a(32) fill a window. The P averages of the phase are then read in order, one
a cycle when a pattern bit is ready, and each is added to or subtracted from
the 65 lag sums by the window bit of its lag before the next bit enters. The
PRBS generator starts all ones at position 0 and is stepped back 32 times,
which takes 32 cycles. The user pattern reader asks for a word when the
position enters it, so each word costs three cycles of wait.

An average is below 2^25 in magnitude, so a lag sum stays below 2^36. The lag
sums are kept in 40 bits, which gives the same values as 48. Each is held in
parts of 14, 13 and 13 bits. A step adds the low part and the carries of the
step before into the parts above, and two cycles after the final read add the
carries still held, so each add stays short.
The running sum
h_j(l) is kept in 48 bits, saturated to 32 bits and written to word
(l + 32) x phases + j of a 260 x 32 memory (three macros).

Sharpening
----------

Once every phase is written, the memory is read back in order as h[0],
h[0], h[1], ..., h[N-1], h[N-1], one word a cycle, so the repeated end
samples of the interface's rule need no logic of their own. Each word is
written over in place by h[n] + floor(G (2 h[n] - h[n-1] - h[n+1]) / 2^s),
with s = 6, 8 and 10 for four, two and one phases. The second difference,
its product with G and the saturated sum take one register stage each. The
product is a sum of up to four shifted copies of the difference, one for
each bit of G. A word is written at least six cycles after the last read
request for it, so the reads always see the unsharpened sequence. The
largest sharpened word and its index, the first of equal values, are kept
as the words are written, and the pass takes N + 8 cycles.

G is looked up in the input stage from the nco_step of the gate context
and held from the command's first gate, with the pattern period and the
limits. The table is generated with the timing unit's tables from the same
quantized Farrow coefficients (wgx_avg_gain_pkg).

Peak and PW50
=============

The calculation uses integers only, with one sequential multiplier and a
shift-subtract division on the same adder. The steps are listed below, with m the peak index,
y-, y0 and y+ the samples h[m-1], h[m] and h[m+1], and N = 65 x phases.

==== ======================================================================
Step Calculation
==== ======================================================================
1    m = 0 or m = N - 1: results 0 and FLAGS bit 3 (no peak)
2    d = floor(2^24 abs(y+ - y-) / (2 (2 y0 - y+ - y-))), 24 quotient bits,
     d = 0 when the divisor is 0
3    H17 = 2^17 y0 + floor(2^15 abs(y+ - y-) d / 2^24), the peak value with
     17 fraction bits, and H = floor((H17 + 2^16) / 2^17), limited to
     2^31 - 1
4    tp = floor((2^24 m + s d + 2^(7 + k)) / 2^(8 + k)) - 32 x 2^16, with s
     the sign of y+ - y- and phases = 2^k
5    Left crossing: the largest n < m with 2^18 h[n] < H17. Right crossing:
     the smallest i > m with 2^18 h[i] < H17, and n = i - 1
6    On each crossing, 6 c(x) = 6 y0 + b1 x + b2 x^2 + b3 x^3 is the
     Lagrange cubic through h[n-1] to h[n+2] times 6, and 16 bisection steps
     keep the largest x in 1/65,536 steps on the side of the crossing where
     it starts. 6 c(x) is evaluated by Horner with floor((u x) / 2^16)
     after each product, against 3 H17 / 2^17
7    PW50 = floor((x_right - x_left) / 2^k), in 16 fraction bits of T
==== ======================================================================

A side without a crossing takes the end of h (index 0 or N - 1) as its
crossing, and a cubic point beyond an end repeats the end sample. The model
beside the unit test computes the same integers and checks each result
against a floating-point calculation on the same h, within 2^-12 T in time
and the larger of 2^-16 of H and one half in value.

Accuracy
========

The PW50 tests average 64 periods of PRBS9 at four phases and 30 dB readback
SNR, and the instance must read within 2 % of the model's PW50/T, which takes
ideal T-samples. Before the sharpening, pw50_high_15 (3.6 Gb/s, density 1.5)
read 2.5 % wide. Its error is split below by running the model's own
floating-point calculation, without sharpening, on three sets of averages.

=== ====================================================== ======= =======
Set Averages                                               PW50/T  Error
=== ====================================================== ======= =======
a   Written by the instance                                1.81276 +2.49 %
b   Model, T-samples by the instance's Farrow coefficients 1.81334 +2.52 %
c   Model, ideal interpolation                             1.76871 0
=== ====================================================== ======= =======

Sets a and b agree, so the accumulation and correlation lose nothing and the
error is the offset interpolator's. Averaged over the sweep of mu that a bit
period off the sample grid gives, its response is within 1.3 % of unity up
to 0.35 of the sample rate and falls to 0.97 at 0.4, 0.72 at 0.45 and 0.34
at 0.5. Narrow pulses at the top rate carry enough content there to widen.

The sharpening has the response 1 + (G phases^2 / 512) (1 - cos(2 pi f T /
phases)), with f in cycles per sample and T in samples, which is the same
at low frequencies for every number of phases. G comes from the fit to the
inverse of that mean response given in the interface's Average section, so
it follows the rate and is not tuned to the tests. At 3.6 Gb/s (T = 1.0667
samples, nco_step 11111111h) the fit over bin 4 gives 10.85 and G = 11. At
1.92 Gb/s the band of the pulse ends at 0.25 of the sample rate, where the
mean response is flat, and G = 0. The fit over the bins and the table are
printed by the generator.

The readings of the instance are listed below, each against the model's
PW50/T, without sharpening, with one gain of 5/64 for every rate (the gain
with the smallest largest error over these tests) and with the gain of the
table.

============= ========= ======= ======== ======== ======== ========
Test          Rate Gb/s Density Model    Plain    G = 5    G(T)
============= ========= ======= ======== ======== ======== ========
pw50_low_15   1.92      1.5     1.47405  +1.06 %  -1.16 %  +1.06 %
pw50_low_20   1.92      2.0     2.00239  -0.00 %  -1.37 %  -0.00 %
pw50_low_25   1.92      2.5     2.49392  +0.38 %  -0.46 %  +0.38 %
pw50_low_30   1.92      3.0     2.98965  +0.07 %  -0.57 %  +0.07 %
pw50_high_15  3.6       1.5     1.76871  +2.49 %  +1.63 %  +0.63 %
pw50_high_20  3.6       2.0     2.10633  +1.78 %  +0.94 %  -0.04 %
pw50_high_25  3.6       2.5     2.51799  +0.98 %  +0.25 %  -0.61 %
pw50_high_30  3.6       3.0     2.99003  +0.30 %  -0.30 %  -1.00 %
pw50_off_grid 1.92      1.5     1.48627  +0.64 %  -1.66 %  +0.64 %
============= ========= ======= ======== ======== ======== ========

The largest error is now the +1.06 % of pw50_low_15, which the sharpening
leaves as it is. At 3.6 Gb/s one gain serves every density, so density 1.5
still reads wide and density 3.0 reads narrow.

Output
======

The region is opened with the descriptor's offset and length (length bits 3:0
cleared) after the correlation. The averages follow in order of phase and
position, word j x P + p at byte 4 (j x P + p), then zero words up to a
16-byte boundary, then the 65 x phases words of h and zero words up to the
next boundary. Words are read three cycles ahead into an eight-word FIFO and
packed four to a beat. The region is closed after the last beat, and the
calculation runs while the last bursts are written. o_rsp.done comes after
the client's done and the end of the calculation.

Status and Results
==================

The record words the unit returns are listed below.

============ ============ ============================================
Status       Words 59-61  Word 62, word 63
============ ============ ============================================
DONE         H, tp, PW50  periods, gates owned
DONE, peak   0, 0, 0      periods, gates owned, FLAGS bit 3 set
at an end
SYNC_FAIL    0, 0, 0      0, gates owned
NO_PROGRESS  0, 0, 0      0, gates owned
ABORTED      0, 0, 0      0, gates owned before the abort
============ ============ ============================================

An abort ends the command in any state. Before the region is opened, done
follows in the next cycle. Once it is open, no further beat is offered, the
region is closed and done follows the client's done. Beats already taken by
the client are written, because the client has no way to drop them. A bus
error is left to the dispatcher, which sees it on the client.

Timing
======

A stage of the accumulation and output path holds at most one 32-bit add
(the bank update), one 14-bit part of a lag sum or the 48-bit running sum. The
calculation sends every add and compare through one adder that takes a
16-bit chunk a cycle, and every product through the multiplier, which takes
one carry-save step a cycle and resolves its 84-bit sum in 21-bit chunks.
Memory requests are registered before the macros, the write ports are driven
from registers, and the next room and position of the pass control are
formed for every lane count from registers and selected late. The table gives
the cycles of each step after the last pass.

=================== =====================================================
Step                Cycles
=================== =====================================================
Correlation         phases x (P + about 200), user pattern 10 % more
Sharpening          65 x phases + 8
Output              about 5 a beat without backpressure
Calculation         about 4,000, mostly the 2 x 16 bisection steps
=================== =====================================================

Verification
============

The unit tests use one testbench, dv/unit/averager_banks/tb_averager.sv, and
a Python model beside it (avg_model.py, avg_stim.py). The testbench applies
the pass tag from o_quarter delayed by a per-case number of cycles, as the
timing unit and the alignment line would, and the model builds the stream
with the same rule. Averages, transition response, status, flags and result
words are compared bit for bit. The tests are listed below.

================ ==========================================================
Test             Cases
================ ==========================================================
averager_banks   P mod 16 of 0, 1, 7, 3 and 15 (PRBS7, PRBS9, PRBS11, user
                 patterns of 129, 135, 256 and 1,011 bits), one, two and four
                 phases, gates that end in mid-block and mid-pass, sparse
                 and dense streams, DMA backpressure, nco_step in the bins
                 of gains 15, 14 and 11 and outside the table
averager_ends    Sync misses below the limit, SYNC_FAIL, NO_PROGRESS, a gate
                 of an earlier command, abort in mid-pass, in the
                 correlation, in the output and in the calculation, a reset
                 in mid-pass followed by an arm in the first cycle after it
averager_calc    PW50 of 1.5 to 3 T with the peak on and off the sub-phase
                 grid (T/8 among others), a small response, the peak at
                 either end of h, and a saturated h
================ ==========================================================

A proof (dv/formal/averager) shows for every legal entry that each lane
reaches the bank and row of its position exactly once, over one cycle or the
two of a split, and that a split happens only for P mod 16 of 1 to 7.

averager_calc also holds an all-ones user pattern at a level of 511 over 600
periods, which saturates h, puts the peak on the saturated plateau and leaves
the right side without a crossing.
