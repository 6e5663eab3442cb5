=========================
Sample Path Arithmetic
=========================

.. sectnum::

Scope
=====

This document gives the fixed-point formats and loop arithmetic of the front
end (wgx_frontend) and the timing unit (wgx_timing), and the register values
the design was tuned with. Rounding is to nearest with halves rounded up,
written round(). Saturation clips to the range of the destination.

Front End
=========

Pipeline
--------

The front end has a latency of six cycles from i_sample to o_fe. The gate,
start, index and valid flags travel with their samples. The gate context of a
gate that rises in cycle g is first used in cycle g + 3, one cycle after it is
presented, because the setup fields pass through a register before any
multiply or adder reads them. A gate that is high when reset ends is ignored
until i_read_gate has been seen low.

========= ================================ ===================================
Stage     Operation                        Format of the result
========= ================================ ===================================
1         Register input and gate          ADC, signed 8 bits
2         x = sat(4 * adc - dc)            Q8.2, 10 bits
3         x * x                            Q16.4, 20 bits
4         asym * x^2                       Signed, 31 bits
5         y = sat(x + a * x^2)             Q9.2, 11 bits
6         out = sat(round(y * g / 256))    10 bits, fe_t
========= ================================ ===================================

The multiplies of stages 4 and 6 are radix-4 Booth multiply-adds of the
common arithmetic library (wgx_booth_mul) that end in a prefix adder
(wgx_add_fast), because synthesis builds a plain multiply as a ripple array
that misses the 480 MHz clock. The asymmetry and y are held as plain values,
and the multiplier recodes them. The results equal those of the formulas in
the table bit for bit.

DC Offset Loop
--------------

The estimate dc is held in Q8.22. Every valid cycle it takes the sum of the
eight corrected samples of stage 2 from two cycles earlier, so each sample
moves the estimate by 2^-dc_shift of its value. The time constant is
2^dc_shift / 8 cycles, 512 cycles at the reset value dc_shift = 12. The loop
runs in and out of gates. With dc_enable clear the estimate is held at zero.

Asymmetry
---------

With x in quarter ADC steps, the asymmetry term is round(asym * x^2 / 2^18).
In ADC units this is asym * adc^2 / 2^16, so asym = 512 adds adc^2 / 128,
which is 1.0 of full scale at full scale.

Gain Loop
---------

The gain g is held as an unsigned Q12.12 value whose integer part multiplies
the samples, 256 being 1.0. The first block of a gate uses fe_gain and loads
it into the loop. For the blocks of the first agc_cycles cycles of the gate,
with agc_enable set, the loop adds (8 * agc_target - the sum of the absolute outputs) * 2^-agc_shift
gain steps, one cycle after the block leaves the front end. The gain then
holds until the next gate start. At a gain of 1.0 and an output level of 200
the loop settles with a time constant of about 2^agc_shift / 6 cycles, which
is 41 cycles at the reset value 8, well inside the 256 reset cycles of
agc_cycles.

Timing Unit
===========

Formats
-------

================= ======================= ================================
Quantity          Format                  Notes
================= ======================= ================================
Step T            Q4.28 unsigned          Clamped to 1.0 .. 3.0 samples
Phase P, D        Q6.28 signed            Samples from the block start
Integrator        Q4.28 signed            Added to nco_step
mu                Q0.10                   Truncated candidate fraction
Coefficient h_j   Q2.10, 13 bits          Generated table
Sub-filter v_j    Q13.2, 16 bits          Rounded, saturated
Sub-filter v_3    Q11.2, 14 bits          Saturated, as read by Horner
Horner, stage 1   Q13.1, 15 bits          Truncated
Horner, stage 2   Q13.2, 16 bits          Truncated
Horner, stage 3   Integer, tsamp_t        Rounded, saturated
MM lane product   23 bits                 y * yhat, two a lane
Phase error probe lane sum / 256          Saturated to 16 bits
Fit tone sums     15 bits signed          Exact
Fit phase e, d    Q0.16 of T              Wrap to -0.5 .. 0.5 T
Fit phase phi     Q4.16 of T              Unwrapped
Fit sums S0, S1   Q9.16, Q14.16 of T      Exact
Fit correction    Q6.28 samples           Added to P once
Fit slope b       Q0.32 of T per T-sample Clipped to 0.22 %
================= ======================= ================================

NCO
---

Each cycle the NCO forms nine candidates C_i = P + D + i * T, with the
multiples i * T taken from registers that follow the integrator one cycle
later. C_0 is clamped at zero, so a correction that would place an instant
before the block start places it on sample zero and the later candidates
keep the full correction. The candidates below 8.0 are the T-instants of the
block, at most eight, and the next phase is the first candidate at or above
8.0, less 8.0. The step is clamped to 1.0 .. 3.0 samples, so nine candidates
always reach 8.0 while the magnitude of D stays below T / 2. A gate starts with P = 0, so the
first T-instant is the gate's first sample.

A correction of the zero-phase start that lands on the fit's windows and
would leave P + D below zero is applied as D plus the step, so the
candidate before the block start is dropped instead of clamped (see
Zero-Phase Start). The fit's later corrections and the loop's own
corrections keep the clamp.

In a cycle without samples the NCO adds D to the held phase P instead of
dropping it, so every correction reaches the next block. P may then be
negative, which the clamp of C_0 handles as above. The integrator is cleared
whenever no gate is open, so a new gate starts from nco_step alone.

Interpolator
------------

Each base sample b has four sub-filters v_j(b) = sum h_j[m] x[b - 5 + m]
over twelve samples, and the sample at b + mu is ((v_3 mu + v_2) mu + v_1)
mu + v_0. The sub-filters depend on the input samples only. They run in four
stages (a register of the samples, the partial tap products, sums of four
taps, the total with rounding) and reach the NCO's block ahead of it, so
only the sample select and the three Horner stages follow mu, and these take
three cycles after the NCO.

Each tap is split as h = 64 h_high + h_low with h_low in -32 .. 31, and the
sample's products with the two parts are registered apart, so that each
product ends in an adder of about half the length of a whole tap product.
The third stage sums the low and the high products of four taps separately,
and the last stage adds the six sums in a carry-save tree that ends in a
prefix adder. The total is 24 bits wide, enough for 512 times the
largest sum of tap magnitudes (5,712, of h_2). A saturation is built only
where the taps can reach its limit, which the present taps never do. The
sub-filter outputs and their latency are those of one product per tap.

Each Horner step is a Booth multiply-add of the common library whose rows
keep their own width with the sign bit inverted and a constant row for the
sign extensions. The first step forms its product two bits narrower,
because mu enters at eight bits, and shifts it back. The rounding constant
of the last step is added to v_0 a step ahead.

The main bank picks v_3 and v_2 of each lane in the NCO's own cycle, from
the block the NCO works on (v_next_r, which moves to v_this_r at the same
edge), with the unregistered one-hot select of the NCO. Its first Horner
stage then starts from registers. The NCO's select had 250 ps of slack at
480 MHz, and the pick fits in it. The offset bank picks in its first
Horner stage as before, because its select is 14 wide and the NCO forms it
later.

The first Horner stage takes v_3 at 14 bits and the top eight bits of mu.
The twelve taps of h_3 sum to 2.54 in magnitude, so a 10-bit sample cannot
drive v_3 beyond 14 bits, and the shorter mu costs less than 0.1 dB of
interpolation error at 3.6 Gb/s. The results of the first and second stages
are truncated to one and two fraction bits, which shortens the second and
third multiplies. This costs 0.2 dB at 3.6 Gb/s + 0.2 % and 0.3 dB at
1.92 Gb/s in the unit test. A constant input still gives exactly zero in
both, so the interpolator stays exact at DC.

Every Horner stage sums the radix-4 Booth rows of its multiply and its
sub-filter in a carry-save tree and ends in a prefix adder. Each stage
recodes mu from its own register. The third stage ends in the saturating
pair adder (wgx_add_clip), which checks both high halves for the range of
tsamp_t before the low carry picks one, so only a select follows the low
adder. The results of the first and second stages are
held at 15 and 16 bits, the range that the sub-filters of a 10-bit sample
can reach (at most 8,312 and 25,058 in their last bits), and the widths are
derived from the taps. For sub-filter words in that range the samples are
those of the plain multiply-add. Words beyond it only occur in registers
that no sample has reached yet.

The coefficients come from a weighted least-squares fit that the script
gen_timing_tables.py in scripts performs, with the channel at PW50/T = 2. The
error is weighted the way the EPR4 equalizer sees it. The T-instants sweep
mu, so the error of a readback tone at f is a periodic function of mu, and
its harmonic n lands at the T-frequency (f + n) T. There the equalizer
weights it with the EPR4 response over the T-sampled readback, every image of
the sample band folded in. The fit weights 3.6 Gb/s + 0.2 % ten times as much
as 2.7 and 1.92 Gb/s. The fit is held exact at DC, and the rounding of the
taps keeps it so: the taps of h_0 sum to one and those of h_1 to h_3 to
zero, so a constant input leaves the interpolator unchanged at every mu and
quarter.

A fit that takes only the harmonic n = 0 and only the bit band, as the
previous design did, puts the error of eight taps at -40 dB and of ten taps
at -45 dB at 3.6 Gb/s + 0.2 %. Counted with every harmonic, they reach
-36.5 dB and -40.1 dB, and twelve taps are needed for -42 dB. A model of the
unit test's measurement agreed with the script within 0.5 dB, and the unit
test measured -35.6 dB for the previous eight taps at 3.6 Gb/s.

The table gives the EPR4-weighted interpolation error as a fraction of the
equalized signal power. The unit test measures it against a band-limited
reconstruction of the same noise-free samples, after the stand-in EPR4
equalizer. The script's figures are those of its fit.

============== =========== ========== ===============
Rate           Unit test   Script     Cubic Lagrange
============== =========== ========== ===============
3.6 Gb/s +0.2% -42.6 dB    -42.6 dB   -21.2 dB
3.6 Gb/s       -43.2 dB    -42.6 dB   -21.1 dB
3.3 Gb/s       -37.7 dB    -36.7 dB   -22.5 dB
3.0 Gb/s       -35.3 dB    -33.3 dB   -24.6 dB
2.7 Gb/s       -33.2 dB    -33.7 dB   -26.1 dB
2.3 Gb/s       -39.0 dB    -40.6 dB   -30.3 dB
1.92 Gb/s      -47.1 dB    -49.6 dB   -36.4 dB
============== =========== ========== ===============

The requirement of -42 dB is met at 3.6 Gb/s + 0.2 %, 3.6 Gb/s and
1.92 Gb/s, and missed from 2.3 to 3.3 Gb/s, by up to 9 dB at 2.7 Gb/s.
The error there comes from readback between 0.45 and 0.5 cycles per sample,
close to the ADC Nyquist frequency, which a short FIR does not interpolate.
The mu harmonics of its error land at T-frequencies where the EPR4
equalizer has gain. The channel of the top-level tests, PW50/T = 2.5, has
less power there, and the script puts the error at 2.7 Gb/s at -39 dB for
it. The unit test reports the four mid rates without failing on them.

The script prints the figures of the two tables below when it is run as
follows.

.. code-block:: sh

   python3 scripts/gen_timing_tables.py --study

The first table splits the error of the unit's taps by the band of the
readback tone, in cycles per sample. Below 0.4 cycles per sample the error
stays near -51 dB at every rate, which is the floor that the fit and the
13-bit taps leave.

============== ======== ========= ========== =========== ===========
Rate           Total    0 - 0.3   0.3 - 0.4  0.4 - 0.45  0.45 - 0.5
============== ======== ========= ========== =========== ===========
3.6 Gb/s +0.2% -42.6 dB -50.5 dB  -50.2 dB   -48.8 dB    -46.3 dB
3.3 Gb/s       -36.7 dB -50.7 dB  -51.4 dB   -51.1 dB    -37.3 dB
3.0 Gb/s       -33.3 dB -50.8 dB  -54.4 dB   -47.6 dB    -33.5 dB
2.7 Gb/s       -33.7 dB -50.8 dB  -57.7 dB   -43.7 dB    -34.3 dB
2.4 Gb/s       -38.1 dB -50.6 dB  -60.1 dB   -44.9 dB    -39.5 dB
2.3 Gb/s       -40.6 dB -50.5 dB  -60.8 dB   -46.5 dB    -42.6 dB
1.92 Gb/s      -49.6 dB -50.2 dB  -64.5 dB   -60.4 dB    -65.1 dB
============== ======== ========= ========== =========== ===========

The second table gives the error of other structures, each fitted with the
nine rates of the script weighted alike, next to the unit's taps. A
sixth-order polynomial or a separate cubic for each half of the mu range
gains 0.1 dB at most, because the error is set by the response of the taps
near the Nyquist frequency and not by the polynomial in mu. Each doubling of
the taps gains about 3.5 dB at 3.0 Gb/s, and 48 taps, four times the present
bank, still reach only -40.9 dB there. No sub-filter bank of a size that
fits the unit meets -42 dB at every rate, so the twelve taps were kept.

============ ===== ======== ============== ======== ======== ======== ========
Taps         Order mu parts 3.6 Gb/s +0.2% 3.3 Gb/s 3.0 Gb/s 2.7 Gb/s 2.3 Gb/s
============ ===== ======== ============== ======== ======== ======== ========
12, the unit 3     1        -42.6 dB       -36.7 dB -33.3 dB -33.7 dB -40.6 dB
12           3     1        -41.0 dB       -36.3 dB -33.6 dB -34.5 dB -42.1 dB
12           3     2        -41.1 dB       -36.4 dB -33.6 dB -34.5 dB -42.1 dB
12           6     1        -41.1 dB       -36.4 dB -33.6 dB -34.5 dB -42.1 dB
16           3     1        -43.2 dB       -37.8 dB -35.2 dB -36.5 dB -44.8 dB
24           3     1        -46.7 dB       -40.0 dB -37.4 dB -38.9 dB -47.7 dB
48           3     1        -51.1 dB       -43.4 dB -40.9 dB -42.7 dB -52.2 dB
============ ===== ======== ============== ======== ======== ======== ========

A table per rate band, chosen from nco_step at the gate start, was weighed
with the script by fitting the taps at one rate alone. The table lists the
errors such a fit reaches. Only 2.3 Gb/s would meet the requirement, and the
other rates gain 2 to 3 dB at most. A second table would also turn the
constant tap products of the sub-filters into general multiplies or a second
bank of them, about doubling the largest part of the unit, so no band table
was built.

============ ==================== ====================
Rate         Fit at this rate,    Fit at this rate,
             12 taps              16 taps
============ ==================== ====================
3.3 Gb/s     -37.2 dB             -38.2 dB
3.0 Gb/s     -34.1 dB             -35.8 dB
2.7 Gb/s     -35.6 dB             -37.2 dB
2.3 Gb/s     -43.6 dB             -45.7 dB
============ ==================== ====================

The sub-filters also decide how much white noise near the Nyquist frequency
reaches the T-samples. A real filter has a real response at 0.5 cycles per
sample, where a delay of half a sample needs a quarter turn, so every bank
loses that band at mu near 0.5. The script's study run also prints the
power gain of the unit's taps on white noise at fixed values of mu and
averaged over mu, as in the table below. The last column is the gain over
the whole band, the sum of the squared taps. The gains at 1 - mu are within
0.003 of those at mu.

====== ==== ==== ==== ==== ==== ==== ====
mu     0.30 0.35 0.40 0.45 0.48 0.50 Band
====== ==== ==== ==== ==== ==== ==== ====
0      0.99 1.02 0.91 0.63 0.51 0.49 0.93
1/8    1.00 1.03 0.93 0.59 0.43 0.39 0.92
1/4    1.00 1.03 0.94 0.52 0.27 0.21 0.91
3/8    0.99 1.02 0.94 0.45 0.13 0.06 0.89
1/2    0.98 1.02 0.94 0.42 0.08 0.00 0.89
Mean   0.99 1.03 0.93 0.52 0.28 0.23 0.91
====== ==== ==== ==== ==== ==== ==== ====

From about 2.7 to 3.3 Gb/s this band folds to T-frequencies where the EPR4
equalizer has gain, so on white ADC noise the equalized error of the
instance holds less noise than that of band-limited T-samples, and the SNR
that it measures reads high (section SNR Floor). Across a gate at these
rates mu runs through many values, and the mean over mu applies. At 1.92 Gb/s
without frequency offset a T is exactly two samples, so every T-instant of a
gate falls at the same mu, and the band near 0.5 cycles per sample folds to
T-frequencies near zero. The loss is then that of one row of the table, the
largest with the T-instants half-way between samples. The sub-filter taps at
mu = 0 are a least-squares fit over the whole mu range rather than a plain
pass-through, so they also lose part of that band. A gain near one up to the
Nyquist frequency would need taps that give up the interpolation error of
the 3.6 Gb/s readback, which lies in the same band. A least-squares search
of tables of the present structure, run outside the make targets, found none
that kept the errors at 1.92 and 3.6 Gb/s and brought the white-noise tests
of section SNR Floor within 0.3 dB.

Offset Stream
-------------

The offset stream uses a second Horner bank at C_i + off, where off = (q / 4
+ phase_offset / 65536) * T is recomputed every cycle from the step of two
cycles before, in three multiplies on six-bit parts of the fraction. Its base
may lie two samples before and eleven after the block start, which the
sub-filter outputs of the neighbouring blocks cover.

In a gate whose context has average set, q is i_avg_quarter, registered in
every cycle. Otherwise it is offset_quarter of the gate's setup, taken at the
gate start. The quarter travels beside the offset through the multiplies, the
NCO and the Horner bank, and leaves as pass in the tvec_t of the T-samples it
was applied to, nine cycles after it is presented at i_avg_quarter. The quarter
may change in any cycle, also within a gate, and the offset samples of one
tvec_t always share one quarter.

Timing Error and Loop Filter
----------------------------

The slicer takes the nearest of the sixteen levels +-g0 +-g1 +-g2 +-g3 of the
gate's target, each clipped to the range of the equalizer output (-512 to
511) as the equalizer's ideal samples are. The levels are sorted by odd-even
transposition, two passes a cycle for eight cycles after the gate start, and
the fifteen mid-points of the clipped levels are the thresholds. The slicer
therefore decides among levels that the samples can reach at every
TARGET_GAIN. The error of lane k is
y(k-1) yhat(k) - y(k) yhat(k-1), with
the previous block's last lane for lane 0 and no term for the first lane of a
gate. The slicer stage negates the lane errors and hands over the two
products of each lane, so the loop filter sums the sixteen products
into -S and in the same cycle sets

  D = (-S * 2^(12 + r)) * 2^-kp

with the shift rounding towards minus infinity. Two cycles later the
integrator adds (-S * 2^(12 + 2r)) * 2^-ki. The rate
shift r is 0 for T below sqrt(2) samples and 1 from there on. It holds the
loop bandwidth per T-sample, which sets the phase jitter, within a factor 1.4
across the rates, and keeps the correction per cycle, which decides
stability against the fixed loop latency, at or below its value at
3.6 Gb/s. An earlier scaling by about T^2 held the correction per cycle
constant instead, and its wider loop at 1.92 to 2.3 Gb/s let the jitter
alone pass 0.03 T. D is clipped to a quarter sample and the integrator to 2^-9 + 2^-12
(0.22 %) of nco_step. Acquisition gains apply while the T-sample index is
below acq_len, tracking gains after. The switch is registered, so it follows
the index one cycle late. At low SNR both gains are doubled up to T-sample
gear_end of TR_GEAR, 1024 at reset (see Loop Slips).

================================ ======
Loop latency part                Cycles
================================ ======
NCO                              1
Interpolator                     3
Repacker (at most)               3
Equalizer                        2
Slicer and MM error              2
Loop filter                      1
Total                            12
================================ ======

The unit test measures seven of these cycles inside the unit, four from D
to the T-samples and three from the slicer input back to D, and adds the
bounds of the repacker and the equalizer. The test fails
above twelve cycles.

Zero-Phase Start
----------------

The zero-phase start fits a line of the free-running phase against the
T-sample index over the preamble and corrects the NCO after every window, so
that the phase in force at each T-sample comes from every window that ended
at least ten cycles before it. It runs in every gate with zps_enable set,
from the gate start, while the loop filter is held off.

Windows and Tone Sums
~~~~~~~~~~~~~~~~~~~~~

The T-samples from T-sample fit_start of the gate on are cut into
consecutive windows of 16, and the fit takes N = min(fit_len / 16, 32) of
them, fit_len / 16 rounded down. Window w holds T-samples fit_start + 16 w to
fit_start + 16 w + 15 (the T-sample index counts the T-samples that the unit
has emitted in the gate, from 0). Each window sums its T-samples y(x) at the
interpolator output into the 1/(4T) tone sums

.. code-block:: text

   q(x) = (x - fit_start + k(x)) mod 4
   I    = sum of y(x) with q(x) = 0   less the sum of y(x) with q(x) = 2
   Q    = sum of y(x) with q(x) = 1   less the sum of y(x) with q(x) = 3

where k(x) is the number of T-instants that the fit has skipped up to and
including the block of T-sample x (see Corrections). The sums are exact, 15
bits signed. They cancel a DC offset, and a gain change only scales them, so
the fit can start with the first T-samples of the gate.

Phase of a Window
~~~~~~~~~~~~~~~~~

The phasor (I, Q) is rotated by a multiple of 90 degrees into the first
quadrant as (x, y): (I, Q), (Q, -I), (-I, -Q) or (-Q, I) for the quadrants
of I >= 0 and Q >= 0, I < 0 and Q >= 0, both negative, and I >= 0 and Q < 0.
The negations are taken as one's complements (-v is written ~v = -v - 1).
With a = max(x, y) and b = min(x, y), a window is usable when a >= 128. A
window with a below 128 (an erased or missing preamble) enters no sum and is
followed by no correction.

a and b are shifted left together until a has its top bit at bit 14. The
arctangent table is indexed by bits 13 to 9 of the shifted a (ia, 5 bits)
and bits 14 to 8 of the shifted b (ib, 7 bits), 4,096 entries. An entry
holds, for the cell centre a_c = (2^14 + (ia + 0.5) 2^9) / 2^15 and
b_c = min((ib + 0.5) 2^8 / 2^15, a_c),

.. code-block:: text

   m    = round(2^16 (0.5 - atan(b_c / a_c) / (pi / 2)))     magnitude, Q0.16 of T
   bias = round(2^16 h(m / 2^16))                            harmonic bias, Q0.16

where h is the bias of the preamble's third harmonic against the magnitude
of the measured phase, the corrected less the plain phase of the harmonic
bias table of the previous sections. With s the quarters of bias removed
for the gate's nco_step (the table of shares above), the sampling error of
the window, positive for late T-instants, is

.. code-block:: text

   e(w) = (x < y ? -1 : 1) (m + floor(bias s / 4))  xor  goal,   Q0.16 of T

where the goal of 0.5 T inverts bit 15, as before. The result wraps to
-0.5 .. 0.5 T.

Free-Running Phase
~~~~~~~~~~~~~~~~~~

The correction in force at T-sample x is c(x) = x + k(x) - t(x) / nco_step
in T, where t(x) is the T-instant of x in input samples from the gate's
first sample, as the NCO placed it after every clamp and skip, and k(x)
counts the skipped T-instants as above. Counting them keeps c(x) on the
same turn across a skip, so a window that a skip splits is added back
whole. It holds every
phase correction and skip that the NCO applied before x and the phase that
the integrator's step has added since the fit loaded it. It is zero until
the first correction. The unit forms it from the NCO's phase, the count of
blocks and the T-sample index, so it records what the NCO applied and not
what the fit asked for. Within a block the instants advance by the step of
the NCO's multiples, so c(x) falls by (step - nco_step) / nco_step per
T-sample across the block.

The usable windows are numbered j = 0, 1, 2 and so on in their order. The
add-back of window j is the mean of c(x) over its 16 T-samples, which weights
each correction by the number of the window's T-samples it moved. The
free-running phase is

.. code-block:: text

   cbar(j) = (1/16) sum of c(x) over the window's T-samples
   d(j)    = wrap(e(j) + cbar(j) - phi(j-1))        wrap to -0.5 .. 0.5 T
   phi(j)  = phi(j-1) + d(j),   phi(-1) = 0

so phi(j) is unwrapped against the previous usable window. phi(j) is the
phase of the centre of the window, between its T-samples 7 and 8, and the
line takes the usable windows as 16 T-samples apart. c(x) is formed with
1/nco_step from the 256-entry reciprocal table and one Newton step at the
gate start (relative error below 2^-17), so phi(j) differs from an exact
model by less than 0.0001 T.

Line
~~~~

After usable window j, with n = j + 1 usable windows, the sums are

.. code-block:: text

   S0 = sum of phi(i),        i = 0 .. j
   S1 = sum of i * phi(i),    i = 0 .. j

and the least-squares line through (i, phi(i)) gives its value at a
distance r T-samples past the centre of window j and its slope per T-sample
as combinations of S0 and S1 with per-n constants:

.. code-block:: text

   Sj  = n (n - 1) / 2,  D = n^2 (n^2 - 1) / 12,  u = (n - 1) / 2 + r / 16
   v   = A S0 + B S1,    A = 1/n - u Sj / D,     B = u n / D
   b   = C S0 + E S1,    C = -Sj / (16 D),       E = n / (16 D)

The table holds A and B split as A0 + A1 r and B0 + B1 r for n = 3 to 32,
with C and E, as generated constants. v is in T and b in T per T-sample.

The value is taken at the first T-sample of the block that the correction
will move. That T-sample is predicted as x_r + 48 / nco_step, where x_r is
the first T-sample of the NCO's block in the cycle that holds window j's
last T-sample (cycle 0 below) and 48 / nco_step is the number of T-samples
of the six blocks from that cycle up to the correction's cycle. The
distance is r = x_r + 48 / nco_step - (fit_start + 16 w + 7.5), with w the
window's own position, and 48 / nco_step is taken as 48 times the
reciprocal of the table.

Corrections
~~~~~~~~~~~

After every usable window from the third (n >= 3), the correction and the
step are

.. code-block:: text

   c_f  = c(x_r) - (8 / nco_step^2) * sum of (T_m(i) - nco_step), i = 0 .. 5
          + corrections issued and not in the NCO by cycle 0
   dc   = wrap(v - c_f)                             T, -0.5 .. 0.5
   Dp   = -dc * nco_step                            move of P, samples
   b_f' = clip(b, +-(2^-9 + 2^-12))                 slope in force
   integrator = -b_f' * nco_step

c_f is the correction in force at the predicted T-sample: c(x_r) as
recorded, carried over the six cycles 0 to 5 by the step T_m(i) of the
NCO's multiples in each of them, 8 / nco_step T-samples a cycle, and
increased by the corrections of earlier windows that were computed but had
not reached the NCO's block of cycle 0. T_m(i) follows the integrator of
cycle i - 2, and the unit takes that of cycle 2 also for cycle 3, where a
slope of the fit never lands at the spacing of two windows. The carry uses
the step actually in force, because a new slope reaches the multiples three
cycles after its phase correction, and a carry by the newest slope put the
first corrections up to 0.08 T off. Dp is
added to P in the first cycle with samples from cycle 6 on. P is never left
negative by a move that lands on the windows: when P + Dp < 0 in that
cycle, the NCO applies Dp + T (T the step of its multiples), which skips one
preamble T-instant. A move is taken to land on the windows when the NCO's
T-sample index in cycle 5, plus eight, lies below fit_start + 16 N, the
index being the count of T-samples emitted before that cycle's block. A later
move, small once the line has settled, keeps the NCO's clamp of its first
candidate at zero, as the loop's corrections do, so no T-instant of the
sync mark is skipped. With skips allowed to the end of the fit, the
top-level test gate_lengths lost the marks of two of its 16 gates at
3.6 Gb/s, whose moves skipped T-samples 270 and 285. The skipped instant
is not emitted, the T-sample index counts only emitted T-samples, and the
tone index q of the later T-samples advances by one (k(x) above). The slope
is clipped at the integrator's own limit, 2^-9 + 2^-12 of nco_step
(0.22 %), and replaces the integrator. Because c(x) is read back from the
NCO, a correction that the NCO applied in another form, or a clipped slope,
enters every later phi(j) as applied, and the line is not bent by it.

A correction takes effect at a cycle boundary, which splits most windows
at 3.6 Gb/s, and the count weighting of cbar(j) holds the phase of the
split window exact. Corrections of two windows can be in flight at once at
3.6 Gb/s, and a correction whose cycle has no samples waits for the next
cycle with samples, adding to a correction that reaches the same cycle.

With fewer than three usable windows no correction is made, and the
T-instants keep the free-running phase. A gate that ends inside the fit ends
it, and nothing of the fit carries into the next gate.

Start of the Loop
~~~~~~~~~~~~~~~~~

The fit ends with the correction of its last usable window, or after its
last window when it made none. The loop filter's proportional and integral
paths run from twelve cycles later, one loop latency, with the integrator
holding the last slope, acquisition gains up to T-sample acq_len and
tracking gains after it. The errors in flight at the end of the fit were
taken before its last corrections. Run from the next cycle, the loop put
the phase of single gates up to 0.034 T off about 100 T-samples after the
fit (timing_loop and timing_phase_sweep failed), and with the twelve cycles
no gate of the unit tests passed 0.026 T.

Span
~~~~

The span is counted from the cycle in which a window's last T-sample leaves
the unit (cycle 0) to the cycle in which the first T-sample that its
correction moves leaves the unit. It is 10 cycles, plus the cycles without
samples that delay the first block after cycle 6. The table gives the
stages.

===== ==========================================================
Cycle Step
===== ==========================================================
0     Last T-sample of the window, tone sums complete
1     Quadrant fold, ordering, normalization, table index
2     Arctangent table: magnitude and bias
3     e(j) and d(j), products of the sums through window j - 1
4     Correction dc and slope b with the products of d(j)
5     Move Dp in samples, slope clip
6     Dp in the NCO's correction register, candidates
7     Horner stage 1
8     Horner stage 2
9     Horner stage 3
10    First moved T-sample leaves the unit
===== ==========================================================

The step follows the correction by three cycles: the integrator is loaded
in cycle 7, the period in cycle 8 and the NCO's multiples in cycle 9. The
line's value and slope do not wait for phi(j). v and b are linear in the
sums, so the unit forms their parts from S0, S1 and phi(j - 1) in cycle 3
and adds the products of d(j) in cycle 4, which gives the same line as
the sums through window j.

Register Values
===============

The design was tuned with the reset values, which the unit tests use. The
table lists them.

============ ============ ==============================================
Register     Value        Fields
============ ============ ==============================================
TR_GAIN      0x10060E06   kp_acq 6, ki_acq 14, kp_trk 6, ki_trk 16
TR_ACQ       0x00010100   acq_len 256, zps_enable 1
TR_FIT       0x00F00008   fit_start 8, fit_len 240
TR_GEAR      0x00000400   gear_end 1024
============ ============ ==============================================

A window must lie on the preamble tone. The readback of a T-sample depends
on bits up to three cells away, so the last window should end at least
eight T-samples before the sync mark. The reset values end the fit at
T-sample 248, which serves every preamble of 256 bits or more after the gate
start, the layout of the top-level tests. For a preamble of 300 bits from
the gate start the fit can run to T-sample 280, and the table gives the
values. They are the same at every rate, because the windows are counted in
T-samples. The span of ten cycles is 40 T-samples at 1.92 Gb/s and 75 at
3.6 Gb/s, so the last correction lands near T-sample 320 and 355.

============ ========== ======== ===================
Rate         fit_start  fit_len  TR_FIT
============ ========== ======== ===================
1.92 Gb/s    8          272      0x01100008
2.7 Gb/s     8          272      0x01100008
3.6 Gb/s     8          272      0x01100008
============ ========== ======== ===================

Measured Figures
================

Residual Phase
--------------

The residual phase is measured against the written media. For T-sample k
the position p_k is the distance of its T-instant from the target's sampling
instant of the first preamble bit, in written bit cells, and its phase error
is e_k = p_k - round(p_k). The sampling instant of a bit is its centre for
PR4 and its leading transition for EPR4. The test generator places it by the
transition centre rule of the zero-phase start section, independently of the
rule in the design. The T-samples are cut into consecutive groups of 16,
starting with the first T-sample whose nearest bit is 300 or more bits after
the first preamble bit and ending with the last whole group of the gate. The
residual of a group is the mean of its 16 errors. A gate passes when no
group has a residual above 0.03 T in magnitude, and the residual max of a
gate is the largest magnitude over its groups.

The unit test timing_loop runs the sweep below with noise of 6 LSB rms on a
240 LSB transition amplitude, PW50/T = 2, a 300-bit preamble whose gate
opens 24 bits in, and gates of about 1,550 T. The target is EPR4 except
where stated, with a stand-in equalizer fitted to it at its sampling phase.
Each of two stimulus seeds runs 1.92 and 3.6 Gb/s at -0.2 %, 0 and +0.2 %,
and 2.56 and 3.0 Gb/s at opposite offsets of 0.2 %. One of the seeds leaves
about 8 % of the cycles without samples. The test also requires the number
of T-samples and of the T-instants that the fit skipped to match, within
one, the number of the target's sampling instants inside the gate, and no
T-sample to be dropped or repeated after the zero-phase start. The table includes the six gates that come before the
sweep, one of them on PR4, four gates with a 600-bit preamble after it, and
a noise-free average gate on PR4.

The four long-preamble gates check the phase of the preamble T-samples from
the end of the zero-phase start to six bits before the end of the preamble.
Their 1/(4T) phasor must lie within 0.05 T of the phasor of the noise-free
readback at the target's sampling instants.

============ ======= =============== ===============
Rate         Gates   Residual max    Gates failed
============ ======= =============== ===============
1.92 Gb/s    12      0.022 T         0
2.56 Gb/s    2       0.019 T         0
3.0 Gb/s     3       0.013 T         0
3.6 Gb/s     10      0.024 T         0
============ ======= =============== ===============

================= ========= ================================
Preamble gate     Target    Phase off the target's pattern
================= ========= ================================
3.6 Gb/s          EPR4      0.002 T
3.0 Gb/s          EPR4      0.002 T
1.92 Gb/s         PR4       0.001 T
3.6 Gb/s          PR4       0.012 T
================= ========= ================================

The figures are those of the Verilator run of make test-unit with the
reset values of the register table. The R1 gate at 1.92 Gb/s runs on PR4,
whose T-instants lie at the bit centres and so on the block boundaries at
T = 2.0, and its loop met the clamp of C_0 in three corrections. The
two-window start had met it in the loads on EPR4, which the fit no longer
makes there.

The unit test timing_phase_sweep runs the same stimulus on two further
seeds. The two-window start failed it on the 2.56 Gb/s + 0.2 % gate of seed
3 at 0.033 T and stopped there. The table gives the figures of the fit,
which runs all 27 gates.

============ ================= ===================
Rate         Worst residual    Gates above 0.03 T
============ ================= ===================
1.92 Gb/s    0.023 T           0 of 12
2.56 Gb/s    0.015 T           0 of 2
3.0 Gb/s     0.015 T           0 of 3
3.6 Gb/s     0.019 T           0 of 10
============ ================= ===================

The unit test prints the group means around the end of the fit of every
gate with the plusarg +trace, and every window of the fit with +fit_trace:
its sampling error against the mean error of its T-samples, phi(j), the
correction and slope of the line and each move that enters the NCO.

Residual Phase Sweep
--------------------

The unit test timing_residual_sweep runs the measure of timing_loop, at the
same noise, on seeds 101 to 124. Each seed gives one gate of 1,250 data bits
at 1.92, 2.7 and 3.6 Gb/s and -0.2 %, 0 and +0.2 %, and odd seeds leave
about 8 % of the cycles without samples. The test fails when any gate has a
group above 0.03 T. The table gives the Verilator run of make test-unit,
with the rms over the gates of each row of the gate's residual max.

============ ======== ====== =============== =============== ===================
Rate         Offset   Gates  Worst residual  Rms of the max  Gates above 0.03 T
============ ======== ====== =============== =============== ===================
1.92 Gb/s    -0.2 %   24     0.020 T         0.013 T         0
1.92 Gb/s    0        24     0.025 T         0.015 T         0
1.92 Gb/s    +0.2 %   24     0.022 T         0.013 T         0
2.7 Gb/s     -0.2 %   24     0.023 T         0.014 T         0
2.7 Gb/s     0        24     0.022 T         0.015 T         0
2.7 Gb/s     +0.2 %   24     0.020 T         0.015 T         0
3.6 Gb/s     -0.2 %   24     0.022 T         0.014 T         0
3.6 Gb/s     0        24     0.020 T         0.013 T         0
3.6 Gb/s     +0.2 %   24     0.022 T         0.015 T         0
============ ======== ====== =============== =============== ===================

No gate of the 216 passes 0.03 T, and no gate slips. The simulator gave
the same worst residual, 0.0251 T. The two-window start
failed 15 of them, up to 0.074 T. The table gives the steps of the fit as
they were built, on the same stimulus, each with the figures it gave.

============================================== ===================== ===============
Version                                        Gates above 0.03 T    Worst residual
============================================== ===================== ===============
Skipped T-instants not counted in c(x)         48 of 216             0.47 T
Correction in force carried by the newest      7 of 216              0.039 T
slope over the six cycles
Phase step weights of the next window's cycle  6 of 216              0.038 T
Weights held for cycle 4, loop from the next   1 of 216              0.030 T
cycle after the fit
Loop from twelve cycles after the fit          0 of 216              0.025 T
============================================== ===================== ===============

Without the twelve cycles the failing gates of timing_loop (2.56 Gb/s,
0.034 T) and timing_phase_sweep (3.6 Gb/s, 0.033 T) ended the fit within
0.01 T and then moved about 0.05 T in 100 T-samples. The proportional path
acted on the errors in flight from the T-samples before the last
corrections. Noise-free runs of the sweep stimulus on one seed, which the
test suite does not make, left every gate within 0.007 T.


Offset Stream and Pass
----------------------

In the average gate the testbench moves i_avg_quarter at random, every 8 to
60 cycles, also outside average gates. Each offset T-sample is compared with
the noise-free readback at its T-instant plus pass * T / 4 + phase_offset.
The worst error must stay below 8 LSB, where a T-sample taken at a quarter
other than its pass would be tens of LSB off, and the gate must show all
four quarters. Outside average gates pass must equal offset_quarter. The
table lists the result.

================== ============== ============== =======================
Gate               Quarters seen  RMS error      Worst error
================== ============== ============== =======================
Average, PR4       0 to 3         0.61 LSB       2.13 LSB
================== ============== ============== =======================

Loop Slips
----------

The previous design slipped in two top-level tests. ber_long (10^6 bits at
2.7 Gb/s, PW50/T = 2.5, EPR4, about 13 dB) made one one-bit slip about 800
bits into its 37th gate, and snr_sweep_high slipped once in its 12 dB gate
at 3.6 Gb/s. The zero-phase start of the ber_long gate had read a drift of
7.5e-4 T per T-sample on a channel without frequency offset, about 2.5 times
the rms noise of the drift at this SNR.

The MM error is formed from the slicer decisions. A wrong decision takes up
part of the timing error, so the detector gain falls with the SNR and with
the phase error. The table gives the mean and rms of one lane error against
a fixed sampling offset, in the floating-point model of the unit test's
channel, stand-in equalizer and slicer at 2.7 Gb/s and PW50/T = 2.5 (gen.py
--scurve, 20,000 bits). The sign is that of o_mm, negative for late
T-instants.

=========== ====================== ======================================
Offset      Without noise          13 dB
=========== ====================== ======================================
0.05 T      -1,732                 -1,123, rms 5,292, 2.9 % wrong
0.10 T      -3,461                 -1,885, rms 5,771, 4.8 % wrong
0.15 T      -5,178                 -2,180, rms 6,407, 8.4 % wrong
0.20 T      -4,427, 4.1 % wrong    -1,820, rms 7,034, 13.5 % wrong
0.25 T      -3,227, 10.4 % wrong   -1,093, rms 7,256, 19.9 % wrong
0.30 T      -233, 23.0 % wrong     -392, rms 7,158, 27.1 % wrong
0.35 T      172                    75
0.40 T      277                    366
0.50 T      31                     80
=========== ====================== ======================================

At 13 dB the gain near lock is about 0.6 of its value without noise, and the
largest restoring error is 2,180 against 5,178. Beyond 0.3 T the decisions
break down even without noise and the error pushes towards 0.5 T, so a phase
error that passes about 0.3 T ends in a slip. The proportional path holds a
drift only up to its largest correction. At 2.7 Gb/s with kp_trk 6 that is
7.3e-4 T per T-sample at 13 dB, against 1.7e-3 without noise. The drift that
ber_long's gate started with lies just beyond it, so the phase slid past the
peak before the integrator had taken the drift up. The unit test's phase
trace shows the same in the slipping gates whose traces were read, five at
10 dB and one at 12 dB. The phase left the load with a drift and followed
it away from lock, and in three of them the loop never locked again.

Slip Runs
~~~~~~~~~

The unit test timing_loop has options for slip runs, which the test suite
does not use. gen.py --slips=SNR,GATES[,SEED[,RATE]] writes gates of 16,000
data bits at PW50/T = 2.5 and 2.7 Gb/s unless RATE is given, with the noise
set for the SNR of the stand-in equalizer at the ideal T-instants. The
testbench option +drift_error=E adds E T per T-sample to every slope that
the fit loads into the integrator, with the sign alternating from gate to
gate, which stands for a final drift estimate that noise has put E off. +phase prints the phase of
each gate in groups of 64 T. Such a run fails the checks of the test that
its stimulus leaves out, and only its loop lines count.

The changes below were measured and not kept. At 10 dB on 30 gates, where
the previous design slipped in 5, they gave the counts of the table.

========================================== =================================
Change                                     Gates with slips of 30, 10 dB
========================================== =================================
No error from lanes within 1/16 of the     5, 6 and 12
level spacing of a threshold, 1/8 and 1/4
Lane error clipped to 8,192 or 16,384      5 and 5
ki_trk 14, 15 or 17                        30, 8 and 6
kp_trk 5 with ki_trk 15, 16 or 17          10, 7 and 7
========================================== =================================

The lanes near a threshold are those on transitions, which carry most of the
timing information, so gating them lowers the gain as much as the noise.

With a drift error of 7.5e-4 T per T-sample at 13 dB, on 60 gates, the
previous design slipped in 8. kp_trk 5 for the whole gate slipped in 1, but
raised the rms of the 16 T group means in the other gates from 0.030 T to
0.054 T, and ki_trk 15 slipped in 3. kp 5 and ki 15 up to T-sample 1024,
set through the acquisition gains, slipped in 1 with an rms of 0.029 T. The
wider gains are needed only while the drift left by the zero-phase start is
taken up. At high SNR they would ring, because the detector has its full
gain there (kp_acq 5 up to T-sample 512 put 12 of 43 gates above 0.03 T in
the residual phase runs).

Low-SNR Gear
~~~~~~~~~~~~

The design therefore doubles both loop gains at low SNR in the first part of
the gate. The slicer stage marks a lane as wide when its slicer error
exceeds half the smallest nonzero tap magnitude of the target, which is a
quarter of the level spacing for PR4, EPR4 and the custom target 32, 96,
-96, -32. Only the first four lanes of each block are looked at. A score of
8 bits climbs by 32 for each wide lane and falls by 4 for every lane, so it
fills while more than one lane in eight is wide. For EPR4 at the default
target gain that is below about 15.5 dB. The score is held at zero while
the loop does not track, during the zero-phase start and its twelve blank
cycles. While the score is at 128 or more and the T-sample
index is below gear_end, the loop filter lowers kp and ki by one, and the gain
switch follows a cycle late. An all-zero target never turns the gear on,
and kp or ki of 0 is not lowered. The end of the gear is gear_end of the
TR_GEAR register, taken with the other setup fields at the gate start, and a
gear_end of 0 keeps the gear off.

At 13 dB and 2.7 Gb/s the gear is on for 89 to 125 cycles per gate. It
stays off in every gate of timing_loop, which prints the count for each
gate.

The table compares the slip runs of the previous design and this one. The
10 dB row sums three seeds.

=================================== ======= ============== ================
Run                                 Gates   Previous       Low-SNR gear
=================================== ======= ============== ================
2.7 Gb/s, 10 dB                     90      13             9
2.7 Gb/s, 10.5 dB                   40      1              1
2.7 Gb/s, 11 dB                     60      0              1
2.7 Gb/s, 12 dB                     60      1              0
2.7 Gb/s, 13 dB                     60      0              0
2.7 Gb/s, 12 dB, drift 7.5e-4       60      16             4
2.7 Gb/s, 13 dB, drift 7.5e-4       60      8              2
2.7 Gb/s, 13 dB, drift 1e-3         60      18             3
2.7 Gb/s, 15 dB                     40      0              0
3.6 Gb/s, 12 dB                     40      2              0
3.6 Gb/s, 12 dB, drift 7.5e-4       40      28             15
3.6 Gb/s, 15 dB                     40      1              0
=================================== ======= ============== ================

In gates without a slip, the rms of the group means rose from 0.026 T to
0.028 T at 2.7 Gb/s and 13 dB, and from 0.021 T to 0.022 T at 15 dB, where
the score wanders and the gear is on for a median of 63 cycles. At 3.6 Gb/s
it fell from 0.030 T to 0.028 T at 12 dB and rose from 0.019 T to 0.020 T
at 15 dB. The one new slip at 11 dB came in a gate that the zero-phase
start had left 0.1 T off. The doubled gains overshot to -0.09 T, and the
integrator came out of the swing with a drift of about 9e-4 T per T-sample,
which carried the phase over the slip point near T-sample 1060. Ending the
doubled integral gain at T-sample 512 or 768 kept that slip and slipped in
23 or 16 gates of the 3.6 Gb/s run with a drift error, so both gains end
at T-sample 1024.

With the gear the top-level tests make no slip. The table gives the figures
of the final sources in the Verilator run of make test, after the model
moved its decision delay to main_tap - 1.

================= ================================ ================================
Test              This design                      Model
================= ================================ ================================
ber_long          629 errors, 13.32 dB, no slip    1,097 errors, 13.03 dB
ber_short         52 errors, 13.30 dB              94 errors, 13.03 dB
snr_sweep_high    12.04 dB in the 12 dB gate       12.10 dB
================= ================================ ================================

ber_long counts 0.57 times the model's errors against the limit of 1.3, and
snr_sweep_high reads 0.07 dB below the model against the limit of 0.3 dB at
7.44 LSB of noise, where the previous design read 11.26 dB after its slip.

The MM stage holds each lane's sample and decision twice, once for the
lane's own product and once for the next lane's, so that no operand drives
both multiplies. The second copy of the sample is negated and the second
copy of the decision is cleared between blocks, which keeps synthesis from
merging them. The two products of a lane leave the stage separately, and
the loop filter adds all sixteen in its lane sum, so the carry of their sum
moves into a stage that had slack to spare. The arithmetic is unchanged,
and the loop latency stays at twelve cycles. In the whole instance the path
from the sample registers to o_mm had missed 480 MHz by 7.5 ps. In a
synthesis of the whole instance with this design, no endpoint of the TED
had less than +123.7 ps and D had +135.4 ps. The unit alone met the clock
with +36.3 ps, and its MM paths with +144.9 ps.

Slips remain at 10 dB, in about one gate in ten, and with drift errors of
1e-3 T per T-sample at 13 dB or 7.5e-4 at 3.6 Gb/s and 12 dB. Near the
threshold of about 15.5 dB the score wanders, and the gear may switch on and
off within the first 1024 T-samples.

Slip Sweeps
~~~~~~~~~~~

Three unit tests count slips at low SNR with gen.py --slip-sweep, in gates
of 4,000 data bits at PW50/T = 2.5 on EPR4, and fail on any slip. The
offset changes sign from gate to gate. timing_slips_drift adds a drift error
of 7.5e-4 T per T-sample to every slope that the fit loads, with its sign
alternating, the case that slipped in 2 of 60 gates of 16,000 bits with the
gear (see the table above). The table gives the Verilator run of make
test-unit, with the largest residual max of a gate.

================================== ===== ======== ===== ==============
Test                               Gates Offset   Slips Worst residual
================================== ===== ======== ===== ==============
timing_slips_low, 1.92 Gb/s, 12 dB 50    +-0.2 %  0     0.13 T
timing_slips_high, 3.6 Gb/s, 12 dB 50    +-0.2 %  0     0.14 T
timing_slips_drift, 2.7 Gb/s,      60    0        0     0.20 T
13 dB, drift error 7.5e-4
================================== ===== ======== ===== ==============

With the two-window start, gate 32 of timing_slips_high (-0.2 %) slipped
three times. Its preload had left a drift error of 6.3e-4 T a T-sample, 2.6
times the rms of that start at 12 dB, and the loop at 3.6 Gb/s, bound by
its latency of 90 T, could not take it up with the gear. Larger gear factors
and a third window were tried then and did not remove the slip. The fit
measures the drift over every window of the preamble, and the gate no
longer slips.

SNR Floor
---------

The snr_sweep tests compare the SNR that the instance forms from ENERGY and
MSE with a model of the same ADC samples, and a gate passes when the two lie
within 0.3 dB. The readback is a sum of Lorentzian transitions, an isolated
one peaking at 80 LSB, and the target is EPR4 with a decision delay of 3.
No filter is placed ahead of the ADC except in snr_sweep_pw15_ctf. The
Gaussian noise is low-passed to 0.3 cycles per sample by a 129-tap FIR with
a Kaiser window (beta 8) and scaled to the gate's rms. The ADC then rounds
the sum to 8 bits, which adds white quantization noise of its own. Each gate
holds 16,000 PRBS15 T-samples, and the gain loop and equalizer adaptation
are off.

The model forms the figure of each gate in four steps:

1. The front end of section Front End is computed in integers at unity gain,
   with dc and asym at zero. Band-limited T-samples of its output are taken
   at the true T-instants. The samples are mirrored, upsampled 64 times with
   a zero-padded FFT and read off the fine grid by cubic Lagrange
   interpolation.
2. Ten taps are fitted by least squares on those T-samples, which are not
   rounded, to the EPR4 output of the written bits, with 200 bits left out
   at each end. With g the main tap, FE_GAIN is round(256 g) and each tap
   code is round(256 tap / g) clipped to -512 .. 511, so the main tap code
   is 256. The instance is programmed with these values.
3. The front end is computed again at that FE_GAIN. Its T-samples and the
   equalizer output y are rounded to integers and clipped to -512 .. 511,
   the words of the instance. No gate of these tests reaches a clip.
4. yhat is the EPR4 output of the written bits, and the SNR is
   10 log10(sum yhat^2 / sum (y - yhat)^2) over the data bits from 200 to
   the eighth last. The instance sums over the bits it checks, which is a
   different window.

The noise rms of each gate is found by a 14-step bisection on a separate
track of 16,000 bits, on which the four steps give the target. The model's
figure for the test gate therefore lies near the target rather than on it
(11.875 to 12.197 dB at 12 dB). On PW50/T 1.5 at 2.7 and 3.6 Gb/s that
track stays below 30 dB even without noise, so the bisection ends at its
lower bound of 0.0012 LSB and the second gate runs at the model's noise-free
floor.

The tables give the noise as its rms in ADC LSB ahead of the ADC's rounding.
Verilator and the simulator give the same figures to 1 mdB. snr_sweep,
snr_sweep_mid and snr_sweep_high (1.92, 2.7 and 3.6 Gb/s) pass in every gate
from 12 to 30 dB, with the instance from -0.209 to +0.106 dB off the model.
The table lists the other tests with four gates.

================ ==== ====== ====== ========== ============ ========= ==============
Test             Gb/s PW50/T Target Noise, LSB Instance, dB Model, dB Difference, dB
================ ==== ====== ====== ========== ============ ========= ==============
snr_sweep_pw20   2.7  2.0    12 dB  8.751      11.832       11.987    -0.155
snr_sweep_pw20   2.7  2.0    18 dB  4.196      17.974       18.091    -0.117
snr_sweep_pw20   2.7  2.0    24 dB  1.940      24.164       24.087    +0.077
snr_sweep_pw20   2.7  2.0    30 dB  0.558      31.108       29.918    +1.190
snr_sweep_3000   3.0  2.5    12 dB  7.286      11.941       11.993    -0.052
snr_sweep_3000   3.0  2.5    18 dB  3.500      17.959       18.010    -0.051
snr_sweep_3000   3.0  2.5    24 dB  1.659      24.133       24.092    +0.041
snr_sweep_3000   3.0  2.5    30 dB  0.660      30.563       30.028    +0.535
snr_sweep_3300   3.3  2.5    12 dB  7.250      11.823       11.875    -0.052
snr_sweep_3300   3.3  2.5    18 dB  3.495      18.037       18.071    -0.034
snr_sweep_3300   3.3  2.5    24 dB  1.671      24.074       24.027    +0.047
snr_sweep_3300   3.3  2.5    30 dB  0.677      30.336       29.946    +0.390
================ ==== ====== ====== ========== ============ ========= ==============

The three tests miss the limit in their 30 dB gate and are listed as known
failures. In each the instance reads above the model. Without a filter ahead
of the ADC, the readback above the ADC's Nyquist frequency folds to just
below it, where the T-spaced equalizer cannot remove it. The model's
band-limited T-samples keep that part, while the interpolator's sub-filters
roll off there and pass less of it, so the instance reads high once the
noise is low. A side calculation that no test runs supports this. It takes
the same ADC samples, FE_GAIN and taps through the sub-filters of section
Interpolator in place of the band-limited interpolation, and the instance
reads 0.035 to 0.134 dB below that figure in all 40 gates of the 14 tests.
In the three 30 dB gates above and in the floor gate of snr_sweep_pw15_mid
it reads 0.04 to 0.12 dB below it.

The same side calculation gives the noise-free floors of the bisection's
track in the table below, each path with taps fitted on its own T-samples.

=================== ==== ====== ================= ================
Test                Gb/s PW50/T Band-limited, dB  Sub-filters, dB
=================== ==== ====== ================= ================
snr_sweep_pw20      2.7  2.0    31.35             34.92
snr_sweep_3000      3.0  2.5    33.63             35.90
snr_sweep_3300      3.3  2.5    33.86             35.30
snr_sweep_pw15_mid  2.7  1.5    26.56             30.49
snr_sweep_pw15_high 3.6  1.5    23.63             23.63
snr_sweep_pw15_ctf  3.6  1.5    39.20             38.60
=================== ==== ====== ================= ================

At 3.6 Gb/s on PW50/T 1.5 both paths reach 23.63 dB, so there the
sub-filters do not raise the floor, and snr_sweep_pw15_high reads within
0.05 dB of the model at its floor. snr_sweep_pw15_ctf passes the readback
through a zero-phase Kaiser-windowed sinc low-pass at 0.45 cycles per sample
ahead of the ADC, in place of the continuous-time filter of a read channel.

The table lists the tests with two gates, at 12 dB and at 30 dB or the
model's floor.

=================== ==== ====== ====== ========== ============ ========= ==============
Test                Gb/s PW50/T Target Noise, LSB Instance, dB Model, dB Difference, dB
=================== ==== ====== ====== ========== ============ ========= ==============
snr_sweep_pw15_low  1.92 1.5    12 dB  11.403     12.025       12.119    -0.094
snr_sweep_pw15_low  1.92 1.5    30 dB  1.285      29.898       30.065    -0.167
snr_sweep_pw15_mid  2.7  1.5    12 dB  8.998      12.136       12.197    -0.061
snr_sweep_pw15_mid  2.7  1.5    floor  0.001      28.202       26.430    +1.772
snr_sweep_pw15_high 3.6  1.5    12 dB  8.019      11.822       11.897    -0.075
snr_sweep_pw15_high 3.6  1.5    floor  0.001      23.630       23.678    -0.048
snr_sweep_pw15_ctf  3.6  1.5    12 dB  8.344      11.922       12.015    -0.093
snr_sweep_pw15_ctf  3.6  1.5    30 dB  0.941      29.886       30.082    -0.196
snr_sweep_pw30_low  1.92 3.0    12 dB  7.303      11.914       11.953    -0.039
snr_sweep_pw30_low  1.92 3.0    30 dB  0.731      29.743       29.863    -0.120
snr_sweep_pw30_mid  2.7  3.0    12 dB  6.185      11.891       12.019    -0.128
snr_sweep_pw30_mid  2.7  3.0    30 dB  0.602      29.868       30.041    -0.173
snr_sweep_pw30_3000 3.0  3.0    12 dB  6.061      11.884       11.958    -0.074
snr_sweep_pw30_3000 3.0  3.0    30 dB  0.582      29.751       29.885    -0.134
snr_sweep_pw30_high 3.6  3.0    12 dB  6.349      11.959       12.058    -0.099
snr_sweep_pw30_high 3.6  3.0    30 dB  0.475      30.190       29.946    +0.244
=================== ==== ====== ====== ========== ============ ========= ==============

snr_sweep_pw15_mid misses the limit at its floor, by the same aliasing as
above, and is listed as a known failure. Every other gate of the table is
within the limit.

The snr_white tests measure the same target on white noise, against a model
in floating point. The readback is a sum of Lorentzian transitions, an
isolated one peaking at 50 LSB, with no filter ahead of the ADC. White
Gaussian noise is added to every sample before the ADC rounds it. The taps
are fitted by least squares on band-limited T-samples of a noise-free copy
of the first gate and programmed with the gain loop and adaptation off.
Each measure covers two gates of a 320-bit preamble, the sync mark and
30,000 PRBS15 data bits. The model takes band-limited T-samples of the ADC
samples that the test plays, applies FE_GAIN and the taps without rounding,
and sums yhat^2 and e^2 over the bits that the checker counts. The noise of
each measure is found by bisection on those samples, so the model reads the
target within 0.007 dB. At 3.6 Gb/s on PW50/T 2.0 the noise-free channel
reads 28.32 dB, and that test's last measure runs without noise. The log of
each test also gives the model's figure through the sub-filters of section
Interpolator in place of the band-limited interpolation. Each gate ends half
a T after its last T-instant, which puts every T-instant of a 1.92 Gb/s
gate on an ADC sample. The snr_white_1920_half tests put them half-way
between samples instead.

The table gives the instance's SNR minus the model's for each measure, and
the range of the instance's SNR minus the sub-filter figure over the four
measures. Verilator and the simulator give the same figures to 1 mdB. The
noise rms ahead of the ADC's rounding runs from 3.88 to 6.22 LSB at 12 dB,
1.93 to 3.06 LSB at 18 dB, 0.89 to 1.45 LSB at 24 dB and 0.19 to 0.67 LSB
at 30 dB, and the log gives it for each measure.

======================== ==== ====== ====== ====== ====== ====== ================
Test                     Gb/s PW50/T 12 dB  18 dB  24 dB  30 dB  Less sub-filters
======================== ==== ====== ====== ====== ====== ====== ================
snr_white_1920_pw20      1.92 2.0    +0.227 +0.220 +0.168 -0.012 -0.146 to -0.066
snr_white_1920_pw25      1.92 2.5    +0.115 +0.122 +0.079 -0.025 -0.188 to -0.071
snr_white_1920_pw30      1.92 3.0    +0.024 +0.050 +0.004 -0.116 -0.200 to -0.070
snr_white_1920_half_pw20 1.92 2.0    +0.346 +0.353 +0.339 +0.229 -0.129 to -0.053
snr_white_1920_half_pw25 1.92 2.5    +0.176 +0.189 +0.171 +0.086 -0.141 to -0.061
snr_white_1920_half_pw30 1.92 3.0    +0.067 +0.084 +0.057 -0.037 -0.117 to -0.059
snr_white_2700_pw20      2.7  2.0    +0.415 +0.434 +0.621 +1.223 -0.121 to -0.059
snr_white_2700_pw25      2.7  2.5    +0.584 +0.592 +0.591 +0.599 -0.166 to -0.096
snr_white_2700_pw30      2.7  3.0    +0.758 +0.688 +0.596 +0.286 -0.180 to -0.099
snr_white_3000_pw20      3.0  2.0    +0.116 +0.209 +0.515 +1.903 -0.128 to -0.054
snr_white_3000_pw25      3.0  2.5    +0.195 +0.222 +0.292 +0.526 -0.101 to -0.055
snr_white_3000_pw30      3.0  3.0    +0.348 +0.324 +0.283 +0.021 -0.123 to -0.046
snr_white_3300_pw20      3.3  2.0    -0.050 -0.015 +0.102 +0.533 -0.136 to -0.070
snr_white_3300_pw25      3.3  2.5    -0.038 -0.006 +0.048 +0.375 -0.125 to -0.057
snr_white_3300_pw30      3.3  3.0    -0.001 +0.009 +0.069 +0.275 -0.136 to -0.061
snr_white_3600_pw20      3.6  2.0    -0.076 -0.076 -0.112 -0.133 -0.114 to -0.074
snr_white_3600_pw25      3.6  2.5    -0.073 -0.066 -0.045 +0.034 -0.111 to -0.078
snr_white_3600_pw30      3.6  3.0    -0.061 -0.060 +0.004 +0.186 -0.115 to -0.076
======================== ==== ====== ====== ====== ====== ====== ================

Twenty-one measures in nine tests miss the limit, each with the instance
above the model, and the nine tests are listed as known failures. The
instance reads 0.046 to 0.200 dB below the sub-filter figure in all 72
measures, which leaves the sub-filters' loss of the band near the Nyquist
frequency as the cause of the excess. At 12 to 24 dB that loss is of white
noise, at 2.7 and 3.0 Gb/s and at 1.92 Gb/s with the T-instants half-way
between samples. At 30 dB it is also of aliased readback, which puts the
model's noise-free floor near 30 dB on PW50/T 2.0 (30.97 dB at 2.7 Gb/s,
30.26 dB at 3.0 Gb/s and 31.93 dB at 3.3 Gb/s). The model then reaches
30 dB with little noise, while the sub-filters pass less of the aliased
part.

At 1.92 Gb/s the loss is that of the single mu at which the T-instants fall
(section Interpolator). snr_phase_1920_pw20 takes one 12 dB measure at each
of eight positions of the T-instants between ADC samples, on PW50/T 2.0 with
the taps fitted at the first. The table gives its figures, the same in both
simulators.

============ ========== ========= ============ ==============
T-instant    Noise, LSB Model, dB Instance, dB Less model, dB
============ ========== ========= ============ ==============
0            5.947      12.001    12.224       +0.223
1/8 sample   5.904      11.999    12.231       +0.232
1/4 sample   5.976      11.999    12.274       +0.275
3/8 sample   5.917      12.000    12.323       +0.323
1/2 sample   5.946      12.000    12.336       +0.336
5/8 sample   5.912      12.000    12.325       +0.325
3/4 sample   5.938      12.001    12.281       +0.280
7/8 sample   5.935      12.001    12.222       +0.221
============ ========== ========= ============ ==============

The measures from 3/8 to 5/8 of a sample miss the limit, and the test is
listed as a known failure. The instance reads 0.056 to 0.076 dB below the
sub-filter figure in every measure.

Synthesis
---------

The unit was synthesized alone at the slow corner of ASAP7 with the port
budgets on a virtual clock, at the default aim of 0.97 of the 480 MHz
period, with the command below. The netlist meets the clock, as the table
shows.

.. code-block:: sh

   SYNTH_THREADS=3 tools/synth.sh wgx_timing rtl/timing/timing.f build/synth/wgx_timing

============================= ==========================================
Figure                        Value
============================= ==========================================
Worst slack                   +40.4 ps
Worst path                    rel_r of the tone sums through the lane
                              masks into the count product of the
                              record's window sums (part_g_r)
Next paths                    +51.8 ps drift_r, +52.2 ps window_r of the
                              record
Cells                         125,530, of them 15,288 registers
============================= ==========================================

The table is of the sources with the least-squares fit, from the make
target synth with SYNTH_TOPS set to the timing unit. The first run of the
fit met the clock by +12.4 ps on the window sums, and its corrections in
the next runs missed it on three multiply-adds: the table row of the line
constants read in the cycle of their multiply (-58.7 ps), the square of the
reciprocal (-86.1 ps) and the reference and window mean products of the
record (-53.4 ps and -78.6 ps). The row is now read a cycle ahead, and the
three products take a second cycle, which they have to spare. The window
sums then missed by -7.8 ps, and their width of 15 bits, the range of 16
T-samples, closed it at +17.4 ps. The limit of skips to the windows then
left the line's cycle 4 at -57.0 ps and the record's g at -23.1 ps, paths
it does not touch. Cycle 4 now adds only the top 22 bits of its sum, and g
is summed in a carry-save tree from a skip step registered a cycle ahead.

The two-window start that the fit replaces had met the clock by +69.6 ps
with 100,491 cells, on its own drift sum. The fit adds about 26,000 cells,
most of them in the eight multiplies of the line and the arctangent table.

Before these changes the netlist missed by -21.6 ps at 0.97, on the path
from u_nco.o_base_hot through the select into the first Horner stage, and met
only at an aim of 0.95. Three changes close it without a cycle in the loop:

* the main bank picks its cubic and square words in the NCO's cycle,
* the first and second Horner results are truncated to one and two fraction
  bits,
* the drift product of the zero-phase start multiplies the 16-bit
  difference and leaves the shift by the spacing's leading zeros to the next
  stage, and the preload product takes the step to 2^-10 samples.

The slack of the multiply-add stages is not stable from one change of the
RTL to the next, because synthesis aims with a layout estimate that differs
from the netlist timing. With the early pick alone the netlist missed by
-8.3 ps. Rounding the two Horner results instead of truncating them, which
gives back the 0.2 to 0.3 dB of interpolation error, made synthesis miss by
-73.3 ps on the zero-phase start's load product, a path the change does not
touch, so the truncated form was kept.

In the synthesis of the whole instance, with the port delays on the real
clock, three tap products of the sub-filters missed by -67.0 ps, on 27
levels from a sample register. Synthesis merges the sample copies of the
four orders into one register, whose bits drive up to 32 constant
multipliers, and each tap product ended in a ripple adder of about 20 bits.
The sub-filters now hold the samples once, split the taps and end the total
in a carry-save tree, and the Horner stages use Booth rows, carry-save trees
and carry-select adders on the narrower results (see Interpolator). The
table gives the worst endpoint of each stage in the last run of the whole
instance and of the unit alone. In the whole instance the sub-filter sums
had +248.5 ps and the totals were not among the 4,000 worst endpoints, which
end at +256.5 ps. The tap products had at least +195 ps in every run with
the split taps.

============================== ============== ==========
Stage                          Whole instance Unit alone
============================== ============== ==========
Sub-filter tap products        +198.4 ps      +324.5 ps
Sub-filter sums of four taps   +248.5 ps      +277.7 ps
Sub-filter total               over +256 ps   +237.5 ps
Horner stage 1, main bank      +5.0 ps        +107.2 ps
Horner stage 1, offset bank    -40.3 ps       +106.5 ps
Horner stage 2                 +165.6 ps      +191.1 ps
Horner stage 3                 +61.5 ps       +20.0 ps
============================== ============== ==========

Before the change the second and third Horner stages had +1.0 ps and
+9.4 ps in the whole instance, and -15.7 ps and -66.7 ps in the next run
with the same Horner sources. The first stage of the offset bank, which
starts from the NCO's select with a fan-out of 31, missed by -40 ps to
-18 ps in the whole instance until the Horner steps took prefix adders and
rows of their own width, after which it had +86.7 ps.

Earlier changes for 480 MHz are these:

* a fourth sub-filter stage, with one tap product per register,
* the first Horner stage on a 14-bit cubic word and eight bits of mu,
* the offset delay in three multiplies on six-bit parts of the fraction and
  the period at 2^-14 samples,
* the gain switch registered,
* the zero-phase start products on the widths its estimates need.

Other Figures
-------------

A step forced into D reaches the T-samples after four cycles and returns
to D three cycles after its block enters the slicer. With the repacker at
its bound of three cycles and the equalizer at two, the loop latency is
twelve cycles.

The span of the fit was read from the trace of timing_loop at 3.6 Gb/s
without cycles without samples. The last T-sample of a window left the unit
in cycle 0 (o_window_last of the tone sums), the move entered D in cycle 6,
and with the four cycles from D to the T-samples the first moved T-sample
left in cycle 10, the first T-sample of the predicted position x_r + 48 /
nco_step.

The unit test reads signals inside the unit, because the ports do not show
them: the NCO's valid, start, count, selects, mu, active, clamp and skip
flags for the T-instants, the fit's busy flag, windows, line and moves, the
loop filter's lane sum, and D of a second copy of the unit, which it forces
for the latency check.
The residual phase at the ports will come from the capture unit's timing
probe.
