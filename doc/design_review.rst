==========================
Design Review Findings
==========================

.. sectnum::

Findings
========

The architecture was reviewed before design by working concrete cases through
it. Every finding below was shown with a failing case, and the architecture
carries the fix. The last column names the tests that cover the case: a
top-level test of dv/tb/tests.txt (prefix tb.), a unit bench under dv/unit,
or a proof under dv/formal. Section 3 gives the state of each of them.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At 3.6 Gb/s with P + D = 0.20 all eight candidates lie below 8.0 and
       the next phase was never formed. At 1.92 Gb/s -0.2 % P + 8T reaches
       18.04 and wrapped in four integer bits, and a small negative D wrapped
       an unsigned phase.
     - High
     - Nine candidates, next phase from the first candidate at or above 8.0,
       signed phase with six integer bits, P + D clamped at zero.
     - timing_loop (T-sample count at both rate ends with 0.2 % offsets,
       negative corrections near zero phase); tb.rate_low_slow,
       rate_low_fast, rate_high_slow, rate_high_fast
   * - R2
     - Gates of 1,024m + 1 to 1,024m + 64 T-samples, 64 cycles apart: the
       last window of gate A and block 0 of gate B went to the same engine,
       and B's decisions were due before they were made.
     - High
     - Engine rotation runs on across gates. Each engine latches its
       window's branch levels at window start.
     - detector_stream (gates of 4,097 to 4,160 samples 64 cycles apart at
       full rate); tb.gate_lengths; detector proof (every window on the next
       engine in the rotation, every block out after the fixed latency with
       its header)
   * - R3
     - EPR4 measure followed by PR4 measure 64 cycles later: the last blocks
       of the first gate were equalized, sliced and detected with PR4 levels.
     - High
     - Gate tag in the block header, two context copies selected by it in
       every unit whose pipeline spans two gates.
     - equalizer_ctx; detector_stream (target changes between gates);
       tb.measure_back_to_back
   * - R4
     - Streaming bits and errors at 3.6 Gb/s behind eight 16-beat capture
       bursts at 60 % acceptance needs about 5,250 bits of buffer against
       4,096 allowed in flops.
     - High
     - Stream FIFO of 128 beats in SRAM.
     - tb.stream_behind_capture (bits and errors at 3.6 Gb/s behind a
       capture drain, port ready on 60 % of cycles, every bit compared);
       dma_random; dma proof, task deep_port (the stream granted first
       while other clients hold bursts)
   * - R5
     - Average of PRBS11 on 4,096-bit gates at 3.6 Gb/s: positions 1,617 to
       1,689 passed before the sync report on the undelayed stream, and the
       pass never ended.
     - High
     - The averager takes the offset stream from the alignment line, aligned
       with the sync decision. SYNC_FAIL and NO_PROGRESS end a useless
       average.
     - tb.average_prbs11 (every position summed exactly, DONE);
       tb.average_no_progress; tb.average_sync_fail; averager_ends
   * - R6
     - Lorentzian with PW50 = 1.5T and the peak T/8 off the sub-phase grid:
       largest sample and linear crossing give PW50/T 4.1 % high.
     - High
     - Parabolic peak through three points and cubic crossings by bisection.
     - tb.pw50_low_15 to tb.pw50_high_30 (densities 1.5 to 3.0 at 1.92 and
       3.6 Gb/s); tb.pw50_off_grid (peak T/8 off the grid); averager_calc
   * - R7
     - Scope on the ADC probe with an error-event trigger: the samples that
       caused the error were outside the captured window by a rate-dependent
       amount.
     - Medium
     - Trigger point moved back by the probe-to-trigger latency, gate edges
       taken from the probe stream's own flags.
     - tb.scope_adc_triggers (sync, error-event and position triggers on
       the ADC probe); tb.scope_path_probes (interpolated probe);
       capture_latency; capture_scope
   * - R8
     - At 3.6 Gb/s +0.2 % with the phase loaded from one zero-phase window
       and a 12-cycle loop, about 10 % of T remained at 300 T.
     - High
     - A least-squares line through every window of the preamble corrects
       the phase after each window and loads its slope into the integrator
       (see R18 to R20, which replaced the second window).
     - tb.timing_low_slow, timing_low_fast, timing_high_slow and
       timing_high_fast at the ports through the timing probe; timing_loop
       (0 of 27 gates above 0.03 T, worst 0.024 T at 3.6 Gb/s);
       timing_phase_sweep (0 of 27, worst 0.023 T at 1.92 Gb/s);
       timing_residual_sweep (0 of 216, worst 0.025 T at 1.92 Gb/s)
   * - R9
     - Lane sum, gain, 32-bit integrator add and clamp in one stage took
       about 3.0 ns against 2.083 ns.
     - Medium
     - Loop filter register holds the proportional term, the integrator
       follows a cycle later. Latency counted on the proportional path.
     - timing_loop (loop latency 12 cycles); make synth (the loop filter
       paths meet 480 MHz in the timing unit, integrator to NCO step
       +35.6 ps; the unit as a whole misses by 142.5 ps on the zero-phase
       start's preload product, see the README)
   * - R10
     - The user pattern locked only at position 0, so after an error burst
       the checker stayed unlocked for the rest of the gate, and an
       unbounded gate never ended.
     - High
     - Relock over the 17 alignments within 8 bits of the running
       reference, and a bit limit without lock ends the command.
     - checker_user; tb.slip_user; tb.lock_fail_bits; checker proof (lock
       within 7 + verify_len bits on clean PRBS7, none on all zeros)
   * - R11
     - Setup committed at every gate rise: ten taps written over several
       words could be taken half old and half new, and a setup written for a
       queued command leaked into the running one.
     - Medium
     - Commit only when the host has set SETUP_COMMIT, cleared by the
       commit.
     - cmdq_csr; tb.setup_commit

Review of the Data Engines
==========================

The plan for the averager, capture, stream, histograms and the four-engine
dispatcher was reviewed in the same way before those units were built. The
table lists its findings. Rows S1 to S6 were found in the first plan of the
interpolator and the command set, and rows R12 to R17 in the plan of the
engines themselves.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - At 3.6 Gb/s cubic Lagrange over four samples has a gain of 0.72 at
       0.34/T for mu = 0.5. The variation the T-spaced equalizer cannot
       remove is about -29 dB of target energy, so a true 30 dB SNR reads
       about 26.4 dB and PW50 widens at density 1.5.
     - High
     - Polynomial kept cubic in mu, sub-filters ahead of the NCO with
       coefficients fitted to the signal band at 3.6 Gb/s (see R13).
     - timing_loop (interpolation error); tb.snr_sweep, snr_sweep_mid and
       snr_sweep_high at 1.92, 2.7 and 3.6 Gb/s
   * - S2
     - Stream commands queued for 4,096-bit gates 64 cycles apart: the stream
       engine was still busy with gate 1 when gate 2 rose, so every second
       gate was never written while both records said DONE.
     - High
     - Stream descriptor carries a gate count (zero until abort) and the
       stream runs across gate boundaries with each gate's length in the
       data.
     - tb.stream_queued (several streams on 4,096-bit gates 64 cycles
       apart, every gate in memory); stream_gates
   * - S3
     - Two queued scope commands drained to the same window base, and the
       second overwrote the first before the host read it.
     - High
     - Each data descriptor carries a region (offset and length) in its
       client's window, checked at dispatch, and the record gives the
       address and length written.
     - tb.stream_regions and tb.scope_queued (two commands of one kind to
       separate regions, nothing overwritten); cmdq_csr; tb.desc_errors;
       dma proof (every burst inside its client's window and open region,
       every written beat the next of its own region)
   * - S4
     - Scope on the ADC probe, error-event trigger, pre = 32,000, post = 768:
       the trigger is known 2,400 samples late, so the oldest 1,632 samples
       drained were post-trigger data.
     - High
     - Ring of nine macros (36,864 samples), pre + post limit kept at
       32,768.
     - tb.scope_near_full (ADC probe, error-event trigger, pre + post =
       32,768, first sample exactly T0 - pre); capture_scope; dma proof,
       task capture (drain only into the open region, at most pre + post
       beats, none after an abort)
   * - S5
     - A stream at 3.6 Gb/s with the port stalled for 1,500 cycles: the
       128-beat FIFO fills, the sample path cannot stall, and the stream
       continued with a hole while the record said DONE.
     - High
     - Stop at the first beat that cannot be stored, write what is buffered,
       end with OVERRUN and the number of valid bits.
     - tb.stream_overrun (port stalled for 1,500 cycles at 3.6 Gb/s, exact
       valid bit count, nothing written after the hole); stream_gates
   * - S6
     - A setup for queued measure B, with SETUP_COMMIT set, was committed at
       the next gate rise of running measure A.
     - High
     - The descriptor's commit_setup flag: the shadow is committed only at
       the first gate of the command that carries it, and setup writes are
       refused while SETUP_COMMIT is set.
     - cmdq_csr; tb.setup_commit
   * - R12
     - Stream of bits and errors at 3.6 Gb/s +0.2 %: a length beat ahead of
       the data can be written only at gate end, so the 128-beat buffer
       filled after about 8,190 bits and every longer gate overran.
     - High
     - One trailer beat after each gate's data with the length and a flag
       for a gate cut short, every beat in address order.
     - tb.stream_long_high_fast (a gate of at least 10^6 bits at 3.6 Gb/s
       +0.2 %, port ready on 60 % of cycles, every bit and trailer
       compared); stream_gates
   * - R13
     - Least-squares interpolators over eight samples at T = 1.0645 input
       samples give about -40 dB of EPR4-weighted error even with one
       optimum filter per mu, 0.37 dB of SNR lost at 30 dB.
     - High
     - Longer sub-filters with one cubic in mu, computed ahead of the NCO,
       loop latency unchanged. Twelve taps were needed once the error that
       folds onto the equalizer's pass band was counted.
     - timing_loop (interpolation error -42.6 dB at 3.6 Gb/s +0.2 %, -33.2 dB
       at 2.7 Gb/s, which misses the -42 dB aim and is a known issue; the
       error there comes from readback between 0.45 and 0.5 of the sample
       rate, and 48 taps still give -40.9 dB at 3.0 Gb/s by
       ``gen_timing_tables.py --study``). tb.snr_sweep, snr_sweep_mid and
       snr_sweep_high pass in every gate from 12 to 30 dB at 1.92 to
       3.6 Gb/s, from -0.209 to +0.106 dB off the model's band-limited
       T-samples. snr_sweep_3000, snr_sweep_3300 and snr_sweep_pw20 pass
       from 12 to 24 dB (-0.155 to +0.077 dB) and fail at 30 dB in both
       simulators, listed as known failures. With the noise low-passed to
       0.3 cycles per sample, the instance reads 30.563 dB against the
       model's 30.028 dB at 3.0 Gb/s (0.660 LSB rms of noise), 30.336 dB
       against 29.946 dB at 3.3 Gb/s (0.677 LSB) and 31.108 dB against
       29.918 dB at 2.7 Gb/s on PW50/T 2.0 (0.558 LSB).
       The model's band-limited T-samples keep the aliased readback near the
       Nyquist frequency, which the sub-filters attenuate, and this lowers
       the model's figure. On white ADC noise the snr_white tests (1.92 to
       3.6 Gb/s, PW50/T 2.0 to 3.0, 12 to 30 dB, floating-point model) read
       -0.133 to +1.903 dB off the model, and eight of the 15 fail at 2.7 to
       3.3 Gb/s, with the instance above the model, as known failures (the
       sub-filters pass 0.52 of the noise power at 0.45 cycles per sample).
       At 1.92 Gb/s every T-instant of a gate falls at one mu, and with
       the T-instants half-way between ADC samples snr_white_1920_half_pw20
       reads up to +0.353 dB and snr_phase_1920_pw20 up to +0.336 dB, both
       known failures.
   * - R14
     - Average with four phases at 1.92 Gb/s -0.2 %: pass 3 is 1.5 input
       samples late, and a single carry left mu above one. A negative
       phase_offset needed a borrow.
     - High
     - Offset candidates formed from the main candidates plus the offset
       outside the loop, over a window of sub-filter outputs from base -2 to
       +10.
     - tb.average_slow_offset and tb.average_offset_slow (four phases at
       1.92 Gb/s -0.2 % with phase_offset -0.3 T, averages against the
       model)
   * - R15
     - Histo H and measure M2 queued with commit_setup behind running
       measure M1: H committed M2's setup into M1's gates, and M1 ended
       SYNC_FAIL.
     - Medium
     - commit_setup only on measure and average (descriptor error cause 8
       elsewhere), histogram mapping and capture level and position in
       their descriptors.
     - tb.histo_beside_measures (M1's counts exact, H with its own mapping,
       commit_setup on H refused); tb.desc_errors; cmdq_csr
   * - R16
     - A stream alone after reset: pattern and target of the gate were
       undefined, so RTL and model chose differently.
     - Medium
     - DEFAULTS register with pattern, target and eq_adapt for gates no
       measure or average owns.
     - tb.stream_defaults (EPR4 and PRBS15 reset defaults, bits and flags
       against the model); cmdq_csr
   * - R17
     - The next pass started when the offset change left the interpolator,
       about 272 cycles before the averager saw it, so 6 % of each pass was
       sampled at the old offset.
     - Medium
     - Each offset-stream block carries its pass, and a pass starts at the
       first period boundary in or after a block with the new pass.
     - tb.average_exact and tb.average_no_stale (bit-exact averages with the
       quarter changing mid-gate); averager_banks; timing_loop (pass tag of
       every offset sample)

Review of the Least-Squares Acquisition
=======================================

The zero-phase start that fits a line over the preamble and corrects the NCO
after every window was reviewed by working cases through its plan before it
was built. The table lists the findings that concern the timing unit.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R18
     - At 3.6 Gb/s with a starting phase error of +0.35 T the third window
       asks for c = -0.35 T while P = 0.15 T. A clamp of P + c at zero applies
       only -0.15 T, and a fit that records the correction it asked for puts
       every later phi(j) 0.20 T low, about 0.12 T of phase error at T-sample
       300. A slope beyond the integrator's limit does the same to the
       frequency.
     - High
     - A correction that would leave P below zero is applied as c + T, which
       skips one preamble T-instant and advances the tone index by one. The
       slope is clipped at the integrator's limit. The correction in force is
       read back from the NCO's phase, block count and T-sample index, so
       every later phi(j) holds what the NCO applied.
     - timing_residual_sweep (216 gates with random starting phases at 1.92,
       2.7 and 3.6 Gb/s and offsets of 0 and +-0.2 %); timing_loop (T-sample
       count less the skipped T-instants); the fit's starting-phase sweep in
       the timing_fit unit tests
   * - R19
     - The plan counted eight cycles from a window's last T-sample to its
       correction, but a correction written into P first moves T-samples
       four cycles later, and the formulas as written took about ten
       dependent stages. At 14 cycles the line's error at T-sample 288 is
       worse than that of the two-window start.
     - High
     - The span is counted to the first moved T-sample and held at ten
       cycles: tone sums at the interpolator output, one arctangent table
       on the normalized phasor, the line's parts from the sums of the
       earlier windows formed while the window's phase is computed, and one
       multiply-add for the window's own phase step.
     - timing_residual_sweep; timing_phase_sweep; the span measured in
       cycles by the timing_fit unit tests
   * - R20
     - At 3.6 Gb/s a window lasts 2.13 cycles and a correction arrives at
       every window, so most windows see two corrections. Adding back either
       whole value is wrong by up to 0.22 T for a window split 10 to 6.
     - Medium
     - The add-back is the mean of the correction in force over the
       window's 16 T-samples, each T-sample's own value read back from the
       NCO, which weights every correction by the count it moved.
     - timing_residual_sweep; the comparison of phi(j) with the model on a
       noise-free preamble in the timing_fit unit tests

Review of the Noise-Predictive Detector
=======================================

The plan for the noise-predictive mode of the detector was reviewed in the
same way before it was built. The table lists its findings.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R21
     - An NP measure with adaptation on: the taps move once per block, while
       a window's 128 samples arrive over 16 blocks. Whitening ahead of the
       engine buffers formed up to 127 of a window's samples with newer taps
       than the level table the engine took at window start.
     - Medium
     - Each engine whitens its own window from its buffer with the taps it
       takes at window start together with the table, and holds the two
       samples before the window in history registers.
     - detector_np (taps drawn anew in every cycle and in every block, each
       window checked bit for bit against the model with the taps of its
       start block); wgx_det_engine: taps, history and table stable while the
       engine is busy
   * - R22
     - With taps up to 2 in magnitude the branch metrics grow about fivefold
       and the path metrics need about 19 bits. An add and a compare of that
       width left about 0.21 ns for the select of metrics by survivor bits,
       the 2:1 select and the flops.
     - Medium
     - The specification derives 19-bit branch metrics and 21-bit modulo
       path metrics. The ACS selects the metrics by survivor bits first and
       decides the compare in carry-save form beside the two candidate sums.
     - wgx_detector synthesis (ACS loop 313 ps inside the period);
       detector_np at taps at both ends of the range with full-scale samples;
       wgx_det_acs: metric spread, candidate gap and branch metric range

State of the Covering Tests
===========================

The table gives the state of every test and proof named above on the
sources of this release, from one run of the CI command, and the make
target that runs each.

.. list-table::
   :header-rows: 1
   :widths: 34 16 30 20

   * - Test or proof
     - Kind
     - State
     - Make target
   * - tb.rate_low_slow
     - top-level test
     - passes in both simulators
     - ``make test-top T=rate_low_slow``
   * - tb.rate_low_fast
     - top-level test
     - passes in both simulators
     - ``make test-top T=rate_low_fast``
   * - tb.rate_high_slow
     - top-level test
     - passes in both simulators
     - ``make test-top T=rate_high_slow``
   * - tb.rate_high_fast
     - top-level test
     - passes in both simulators
     - ``make test-top T=rate_high_fast``
   * - tb.gate_lengths
     - top-level test
     - passes in both simulators
     - ``make test-top T=gate_lengths``
   * - tb.measure_back_to_back
     - top-level test
     - passes in both simulators
     - ``make test-top T=measure_back_to_back``
   * - tb.stream_behind_capture
     - top-level test
     - passes in both simulators
     - ``make test-top T=stream_behind_capture``
   * - tb.average_prbs11
     - top-level test
     - passes in both simulators
     - ``make test-top T=average_prbs11``
   * - tb.average_no_progress
     - top-level test
     - passes in both simulators
     - ``make test-top T=average_no_progress``
   * - tb.average_sync_fail
     - top-level test
     - passes in both simulators
     - ``make test-top T=average_sync_fail``
   * - tb.pw50_low_15
     - top-level test
     - passes in both simulators
     - ``make test-top T=pw50_low_15``
   * - tb.pw50_low_20
     - top-level test
     - passes in both simulators
     - ``make test-top T=pw50_low_20``
   * - tb.pw50_low_25
     - top-level test
     - passes in both simulators
     - ``make test-top T=pw50_low_25``
   * - tb.pw50_low_30
     - top-level test
     - passes in both simulators
     - ``make test-top T=pw50_low_30``
   * - tb.pw50_high_15
     - top-level test
     - passes in both simulators
     - ``make test-top T=pw50_high_15``
   * - tb.pw50_high_20
     - top-level test
     - passes in both simulators
     - ``make test-top T=pw50_high_20``
   * - tb.pw50_high_25
     - top-level test
     - passes in both simulators
     - ``make test-top T=pw50_high_25``
   * - tb.pw50_high_30
     - top-level test
     - passes in both simulators
     - ``make test-top T=pw50_high_30``
   * - tb.pw50_off_grid
     - top-level test
     - passes in both simulators
     - ``make test-top T=pw50_off_grid``
   * - tb.scope_adc_triggers
     - top-level test
     - passes in both simulators
     - ``make test-top T=scope_adc_triggers``
   * - tb.scope_path_probes
     - top-level test
     - passes in both simulators
     - ``make test-top T=scope_path_probes``
   * - tb.timing_low_slow
     - top-level test
     - passes in both simulators
     - ``make test-top T=timing_low_slow``
   * - tb.timing_low_fast
     - top-level test
     - passes in both simulators
     - ``make test-top T=timing_low_fast``
   * - tb.timing_high_slow
     - top-level test
     - passes in both simulators
     - ``make test-top T=timing_high_slow``
   * - tb.timing_high_fast
     - top-level test
     - passes in both simulators
     - ``make test-top T=timing_high_fast``
   * - tb.slip_user
     - top-level test
     - passes in both simulators
     - ``make test-top T=slip_user``
   * - tb.lock_fail_bits
     - top-level test
     - passes in both simulators
     - ``make test-top T=lock_fail_bits``
   * - tb.setup_commit
     - top-level test
     - passes in both simulators
     - ``make test-top T=setup_commit``
   * - tb.snr_sweep
     - top-level test
     - passes in both simulators
     - ``make test-top T=snr_sweep``
   * - tb.snr_sweep_mid
     - top-level test
     - passes in both simulators
     - ``make test-top T=snr_sweep_mid``
   * - tb.snr_sweep_high
     - top-level test
     - passes in both simulators
     - ``make test-top T=snr_sweep_high``
   * - tb.snr_sweep_3000
     - top-level test
     - fails in the 30 dB gate in both simulators, a known failure (R13)
     - ``make test-top T=snr_sweep_3000``
   * - tb.snr_sweep_3300
     - top-level test
     - fails in the 30 dB gate in both simulators, a known failure (R13)
     - ``make test-top T=snr_sweep_3300``
   * - tb.snr_sweep_pw20
     - top-level test
     - fails in the 30 dB gate in both simulators, a known failure (R13)
     - ``make test-top T=snr_sweep_pw20``
   * - tb.snr_white_1920_pw20 to snr_white_3600_pw30 (15 tests)
     - top-level tests
     - seven pass in both simulators, and eight fail in 18 measures at 2.7
       to 3.3 Gb/s in both simulators, known failures (R13)
     - ``make test``
   * - tb.snr_white_1920_half_pw20 to snr_white_1920_half_pw30 (3 tests),
       tb.snr_phase_1920_pw20
     - top-level tests
     - the PW50/T 2.5 and 3.0 tests pass in both simulators, and
       snr_white_1920_half_pw20 (3 measures) and snr_phase_1920_pw20
       (3 measures) fail in both simulators, known failures (R13)
     - ``make test``
   * - tb.stream_queued
     - top-level test
     - passes in both simulators
     - ``make test-top T=stream_queued``
   * - tb.stream_regions
     - top-level test
     - passes in both simulators
     - ``make test-top T=stream_regions``
   * - tb.scope_queued
     - top-level test
     - passes in both simulators
     - ``make test-top T=scope_queued``
   * - tb.desc_errors
     - top-level test
     - passes in both simulators
     - ``make test-top T=desc_errors``
   * - tb.scope_near_full
     - top-level test
     - passes in both simulators
     - ``make test-top T=scope_near_full``
   * - tb.stream_overrun
     - top-level test
     - passes in both simulators
     - ``make test-top T=stream_overrun``
   * - tb.stream_long_high_fast
     - top-level test
     - passes in both simulators
     - ``make test-top T=stream_long_high_fast``
   * - tb.average_slow_offset
     - top-level test
     - passes in both simulators
     - ``make test-top T=average_slow_offset``
   * - tb.average_offset_slow
     - top-level test
     - passes in both simulators
     - ``make test-top T=average_offset_slow``
   * - tb.histo_beside_measures
     - top-level test
     - passes in both simulators
     - ``make test-top T=histo_beside_measures``
   * - tb.stream_defaults
     - top-level test
     - passes in both simulators
     - ``make test-top T=stream_defaults``
   * - tb.average_exact
     - top-level test
     - passes in both simulators
     - ``make test-top T=average_exact``
   * - tb.average_no_stale
     - top-level test
     - passes in both simulators
     - ``make test-top T=average_no_stale``
   * - timing_loop
     - unit bench
     - passes in both simulators
     - ``make test-unit T=timing_loop``
   * - timing_phase_sweep
     - unit bench
     - passes in both simulators
     - ``make test-unit T=timing_phase_sweep``
   * - timing_residual_sweep
     - unit bench
     - passes in both simulators
     - ``make test-unit T=timing_residual_sweep``
   * - timing_fit_phase
     - unit bench
     - passes in both simulators
     - ``make test-unit T=timing_fit_phase``
   * - timing_fit_span
     - unit bench
     - passes in both simulators
     - ``make test-unit T=timing_fit_span``
   * - timing_fit_windows
     - unit bench
     - passes in both simulators
     - ``make test-unit T=timing_fit_windows``
   * - detector_stream
     - unit bench
     - passes in both simulators
     - ``make test-unit T=detector_stream``
   * - detector_np
     - unit bench
     - passes in both simulators
     - ``make test-unit T=detector_np``
   * - equalizer_ctx
     - unit bench
     - passes in both simulators
     - ``make test-unit T=equalizer_ctx``
   * - dma_random
     - unit bench
     - passes in both simulators
     - ``make test-unit T=dma_random``
   * - averager_banks
     - unit bench
     - passes in both simulators
     - ``make test-unit T=averager_banks``
   * - averager_calc
     - unit bench
     - passes in both simulators
     - ``make test-unit T=averager_calc``
   * - averager_ends
     - unit bench
     - passes in both simulators
     - ``make test-unit T=averager_ends``
   * - capture_latency
     - unit bench
     - passes in both simulators
     - ``make test-unit T=capture_latency``
   * - capture_scope
     - unit bench
     - passes in both simulators
     - ``make test-unit T=capture_scope``
   * - checker_user
     - unit bench
     - passes in both simulators
     - ``make test-unit T=checker_user``
   * - cmdq_csr
     - unit bench
     - passes in both simulators
     - ``make test-unit T=cmdq_csr``
   * - stream_gates
     - unit bench
     - passes in both simulators
     - ``make test-unit T=stream_gates``
   * - detector proof
     - proof
     - pass, bounded at 120 cycles
     - ``make formal``
   * - dma proof
     - proof
     - pass, all 14 tasks, bounded at 20 to 40 cycles
     - ``make formal``
   * - checker proof
     - proof
     - pass, clean and zeros tasks bounded at 14 cycles
     - ``make formal``
