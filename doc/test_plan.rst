=========
Test Plan
=========

.. sectnum::

Approach
========

Every test is self-checking and runs on fixed seeds in both simulators with
assertions enabled. Expected values come from a model written from the
Wigtonix-DSA Instance Interface, never from the design. Unit tests exercise
one unit or a small group of units against a model in the testbench or in a
Python generator beside it. Top-level tests drive wgx_dsa through its ports
only, with the Python reference model of dv/model generating readback,
expected counts and expected records at test time. Proofs with SymbiYosys
cover ordering and loss properties at small sizes, and the same properties
run as concurrent assertions in simulation. ``make test`` runs all tests, and
dv/known_failures.txt lists those that fail on this build.

Unit Tests
==========

The unit tests are listed below.

====================== ===================================================================
Test                   Cases
====================== ===================================================================
common_fifo            Random traffic through four FIFO sizes, full and empty, reset
common_ram             Flop and macro versions of both RAM wrappers, same-address access
common_arith           Carry-save tree, prefix adder, Booth multiply-add and saturating
                       pair adder against the plain operators at several widths
cmdq_csr               Every register, queue full with a pop in the same cycle, abort in
                       every state and in the cycle a command completes, descriptor
                       errors, setup commit rules, counter snapshot reads, W1C against
                       a set, reset in mid-traffic and an access right after reset,
                       NP_TAPS and NP_CTRL, det_mode in the gate context, counter 26
                       and the measure's result words. Behind a record that waits for ring
                       space five aborts are taken and the sixth is refused with SLVERR
                       and QUEUE_OVERFLOW, while a RING_RD write is still taken at once,
                       and an abort written in the cycle in which a counted abort's record
                       is handed over is refused, one written a cycle later taken. A
                       measure whose lock fails by bits ends LOCK_FAIL against an abort in
                       the end cycle or 250 cycles later and ABORTED against one a cycle
                       before the end, and failures in a gate of an earlier measure or of
                       no measure leave it running
cmdq_ctx_queue         Gate contexts held from the front end's start to the detector
                       output for 400 gates 40 to 700 cycles apart, against a
                       dispatcher context that changes in every cycle
dma_random             Five clients at random, AXI port ready on 60 % of cycles, error
                       responses, burst, boundary and window rules, ring indices,
                       reset in mid-burst
frontend_loops         DC loop, gain loop freeze, asymmetry against a model
timing_loop            T-sample count at both rate ends with offsets of 0.2 %, negative
                       corrections near zero phase, residual phase error, loop latency,
                       interpolation error, gaps in the sample stream, reset in a gate
timing_phase_sweep     Residual phase error over further seeds and mid rates
timing_residual_sweep  Residual phase error of 216 gates, seeds 101 to 124, at 1.92, 2.7
                       and 3.6 Gb/s and -0.2 %, 0 and +0.2 %
timing_slips_low,      Loop slips in 50 gates at 12 dB and 1.92 or 3.6 Gb/s with offsets
timing_slips_high      of -0.2 % and +0.2 %
timing_slips_drift     Loop slips in 60 gates at 13 dB and 2.7 Gb/s with a drift error of
                       7.5e-4 T per T-sample from the zero-phase start
timing_slips_high_27   Loop slips in 50 gates at 12 dB and 2.7 Gb/s with offsets of
                       -0.2 % and +0.2 %
timing_fit_phase       Starting phase in 16 steps over one T at 1.92 and 3.6 Gb/s and
                       -0.2 % and +0.2 %, residual phase error from bit 300, no move
                       landing on the windows that leaves P negative, no later move
                       that skips, no slip after the fit
timing_fit_span        Cycles from each fit window's last T-sample to the first T-sample
                       its correction moves, every window at 1.92 and 3.6 Gb/s
timing_fit_windows     phi(j) of every fit window against the fit model within 0.0115 T,
                       the quantization of the arctangent, bias and reciprocal tables, on
                       noise-free preambles whose corrections split windows
timing_ted             Slicer levels and MM products of the timing error detector against
                       a model for 120 targets, PR4 and EPR4 at gains up to 1,023 and
                       random custom targets, clipped levels included, with partial blocks
                       and a zero product for a lane without a predecessor in its gate
repack_stream          Random counts, flush at every fill level, reset in a gate
equalizer_fir          Filter against a model, history reset at gate start
equalizer_lms          LMS convergence on a known channel
equalizer_align        Alignment line latency against the checker output
equalizer_ctx          Two gates in flight with different targets
equalizer_pred         Predictor taps and eps cycle by cycle against a Python model of
                       the tap rule: steps that saturate both taps at both ends, ML and
                       NP gates alternating in one command, np_adapt clear, np_freeze,
                       loads against steps still in flight, dense and sparse blocks,
                       and gates close enough to put several in flight
equalizer_close        Gates 37 cycles apart, so that eight lie between the filter and
                       the error stage, with loads, targets and adaptation per gate
equalizer_edges        Gates whose first blocks are 40 cycles apart with a decoy context
                       around each first block, single count-0 blocks, 20 loads in a
                       row that wrap the load epoch, ML and NP gates with taps at both
                       ends, a reset in mid-gate, o_np_taps every cycle and eps every
                       block against the rule
equalizer_gain         Error stage against the model over 60 gates, PR4 and EPR4 at
                       TARGET_GAIN up to 1,023 (mostly 512 or more, 512 and 1,023
                       included) and random custom targets, with y, the aligned stream,
                       yhat and e of every lane exact, clipped yhat included, and
                       adaptation on or off at random
detector_stream        Bit-exact decisions against a Python Viterbi model, every target,
                       gates of 4,097 to 4,160 samples 64 cycles apart at full rate,
                       partial last blocks, gates ending mid-block, target changes
detector_levels        Level tables of both context copies after each load against the
                       detector model: taps in force, ML levels, prediction taps and the
                       32 squares of the whitened levels, for PR4 and EPR4 at gains of 64
                       to 1,023 and random custom targets, in ML and NP modes, with tap
                       pairs at the corners of their range and at random
detector_np            Bit-exact NP decisions against the Python model: noiseless gates of
                       every target, zero taps against ML, corner taps with full-scale
                       samples and large targets, taps that change in every cycle or every
                       block with each window taking those of its start block, short gates
                       ending mid-block at lower rates, reset in mid-gate, and ML and NP
                       gates alternating 64 cycles apart
detector_spacing       Bit-exact decisions of gates that keep the read gate rule at 7.52
                       samples a cycle: a gate of 125 cycles before a long one, gates of
                       107 to 129 cycles, twelve gates of 32 cycles rising every 40 cycles
                       on constant input, periodic gates at the lengths with the least
                       engine margin, and random gates of 1 to 300 cycles
sync_mark              Mark within and beyond tolerance, outside the window, misses
checker_prbs           Every PRBS, lock bound, constant streams never lock, erased
                       region, loss and relock, slips of 1 to 8 bits and beyond
checker_user           User pattern lock, relock over 17 alignments, one-bit slip
stats_count            Counters, events by length, exact stop at the bit limit,
                       saturation at a reduced width, PRED_ERR and its saturation
averager_banks         Accumulator banks against a Python model: every class of period
                       mod 16, one to four phases, pass resume, new pass tags in
                       mid-period, DMA backpressure
averager_ends          SYNC_FAIL, NO_PROGRESS, aborts in every state, reset in a pass
averager_calc          Peak and PW50 for PW50/T 1.5 to 3 off the grid, saturated and
                       edge peaks
capture_scope          Every probe and trigger, pre beyond what was written, pre + post
                       = 32,768, trigger during a stalled drain, aborts, reset
capture_latency        Front-end, timing and repacker latencies behind trigger placement
stream_gates           Both sources, trailers, gates 64 cycles apart, OVERRUN with the
                       exact bit count, TRUNCATED, aborts, reset, 65,535 gates in one
                       stream
histo_bins             Every source bin by bin, clamping, saturation at 4-bit bins,
                       several gates, readout backpressure, aborts, reset
gate_qual              The qualified read gate cycle by cycle against a Python model of
                       the rule over 60,000 cycles of random high and low runs of 1 to 300
                       cycles, with resets in gates, in gaps and back to back
gate_instance          Random read gates through wgx_dsa at 3.6 Gb/s +0.2 % under one
                       unbounded measure, first the limit cases of detector_spacing at the
                       pins (gates 1 and 4 cycles apart, twelve gates rising every 40
                       cycles), with every assertion of the instance holding, the engine
                       start rule of the detector included
====================== ===================================================================

Top-Level Tests
===============

The top-level tests are listed in dv/tb/tests.txt and cover the cases below.

============================ ===================================================================
Test                         Cases
============================ ===================================================================
regs_reset                   Reset values and access rules of every register
regs_random                  Random register traffic against a register model
measure_basic                EPR4 and PRBS7 over three gates, DONE
measure_patterns             Every PRBS and a user pattern, equalizer adapting and fixed
measure_targets              PR4, EPR4 and a custom target
target_gain_high,            Measures at 1.92 Gb/s on PR4 with TARGET_GAIN 593 and on EPR4 with
target_gain_epr4             700, beyond the sample range, with fixed taps aimed at the
                             detector's clipped levels, which the model's bit-exact detector
                             decides as written: counters exact, ENERGY from the clipped yhat
                             and MSE within 25 % of the model's sum, with every loop gain
                             lowered by 2^-3
target_gain_track_*          The same at 1.92 and 3.6 Gb/s on gates of 40,000 data bits with
                             the readback 0.2 % off the rate, so that a timing loop without an
                             error slips or loses lock: no error, slip or lock loss, BITS,
                             CHECKED and ENERGY exact
measure_back_to_back         Measures with different targets and patterns on gates 64 cycles
                             apart
measure_frontend             DC offset, asymmetry and gain loop in the readback
measure_index                Start at the first gate after an index pulse
gate_lengths                 Gates of 4,097 to 4,160 T-samples 64 cycles apart at 3.6 Gb/s
rate_low_slow and            Both rate ends with offsets of -0.2 % and +0.2 %, with the AXI
three more                   port ready on a random 60 % of cycles
setup_commit                 Setup writes around the commit, a write in the commit cycle, a
                             setup for a queued command
abort_states                 Abort idle, armed, active, with records waiting and with queued
                             commands
queue_full                   Push to a full queue, abort of a full queue
abort_refused                With a one-record ring full, five aborts answered behind the
                             waiting record and the sixth refused with SLVERR, QUEUE_OVERFLOW
                             and its interrupt, then the records released one RING_RD step at a
                             time, in order, with a released place taking another abort
desc_errors                  Every descriptor error cause
ring_full                    Records waiting for ring space
sync_fail, lock_fail,        The failure endings of a measure
lock_fail_bits
lock_fail_abort              A measure on data that never lock, ending LOCK_FAIL at its
                             lock_fail_bits limit of 291, and an abort written about 250 cycles
                             later in the same gate that leaves the record LOCK_FAIL with BITS
                             at 291
relock_slip_prbs             Error burst forcing relock, slip sizes
prbs23_long                  One unbounded measure gate over a whole PRBS-23 period, with
                             erased regions, error bursts that force relock and slips, every
                             counter but MSE exact (make longrun)
slip_user                    User pattern relock after a burst and a one-bit slip
erased_region                Erased region in a gate
reset_traffic                Reset in mid-traffic and accesses in the first cycle after it
snr_sweep                    SNR from the energy and MSE sums from 12 to 30 dB at 1.92 Gb/s
                             against the model's band-limited T-samples of the same ADC
                             samples, equalized with the taps the instance runs with
ber_short, ber_long          BER against the floating-point model on EPR4
measure_custom_edge,         Custom target at its limits, random measures, records waiting
measure_random,              for ring space during a measure and an abort, sync window
ring_full_measure,           edges, short gates, and lock failure on the user pattern
abort_ring_full,
sync_window,
short_gates,
lock_fail_user
short_gate_first             Measures whose first gate has no mark and ends after 150 or 600
                             T-samples, 64 cycles before a whole gate, at 1.92 Gb/s, and a
                             histogram of the error source over the first short gate
short_commit_sync,           A short gate of a measure, 150 or 600 T-samples, followed 64
short_commit_sync_600,       cycles later by a gate whose measure commits another sync mark,
short_commit_stats,          window and verify length, or another event gap, slip window and
short_commit_stats_600       lock limit, with a stream over both gates: the short gate's error
                             flags are those of its own setup, and both records exact
short_commit_close           The same with gaps of 64 cycles between a long, a short and a
                             whole gate, so that three gates are in the equalizer at once
close_gates_targets*         A long gate with an adapting EPR4 measure, a short unowned gate of
                             150, 600 or 3,000 T-samples and a gate whose measure commits
                             another target and taps, 64 cycles apart at 1.92 and 3.6 Gb/s:
                             counters exact, MSE bounded, and the error histogram of the long
                             gate bounded by the model
close_gates_np*              The same shape with NP measures that adapt their predictor, the
                             second loading other NP_TAPS, with its record's taps held to
                             the model's trajectory
close_tiny_gates_slow,       One measure over ten gates of 20 cycles rising 40 cycles apart
close_tiny_gates_fast        and a whole gate, at 1.92 and 3.6 Gb/s, every counter exact
gap_short_1,                 A stream of two gates whose read gates are 1, 4, 7 or 8 cycles
gap_short_4,                 apart at 3.6 Gb/s +0.2 % and 1 cycle apart at 1.92 Gb/s -0.2 %,
gap_short_7,                 after a first gate of 107 to 129 cycles. The second gate opens once
gap_short_8,                 the read gate has been low 8 cycles, STATUS.GATE stays low until
gap_short_slow               then, and every streamed bit and flag equals the model's for the
                             gates as the instance forms them
gap_rises_36,                Twelve read gates 36 or 32 cycles high rising every 40 cycles on
gap_rises_32                 zero input at 3.6 Gb/s, streamed as the instance forms them: each
                             trailer counts the gate's free-running T-instants within one, no
                             error flag is set, and nothing is written after the last trailer
gap_limit                    A stream of 14 gates of 20 to 159 cycles at 3.6 Gb/s +0.2 %, each
                             rising 8 cycles after the previous one falls or 40 cycles after it
                             rises, whichever is later: every gate formed as drawn, every
                             streamed bit and flag equal to the model's, and gates too short for
                             the preamble judged by their count and trailer
lock_fail_sync_gap           A gate without a mark inside a run of gates without lock
slip_unresolved              FLAGS bit 2 after a slip beyond 8 bits, clear after a small one
snr_sweep_mid,               SNR from 12 to 30 dB at 2.7 and 3.6 Gb/s, as snr_sweep
snr_sweep_high
snr_sweep_3000               SNR from 12 to 30 dB at 3.0 Gb/s and PW50/T 2.5, where the
                             interpolation error is near its largest
snr_sweep_3300               SNR from 12 to 30 dB at 3.3 Gb/s and PW50/T 2.5
snr_sweep_pw20               SNR from 12 to 30 dB at 2.7 Gb/s and PW50/T 2.0, with more
                             readback power near the ADC Nyquist frequency
snr_sweep_pw15_low,          SNR at 12 and 30 dB on PW50/T 1.5 and 3.0 channels at 1.92,
snr_sweep_pw15_mid,          2.7, 3.0 and 3.6 Gb/s. On PW50/T 1.5 the model's floor is
snr_sweep_pw15_high,         26.4 dB at 2.7 Gb/s and 23.7 dB at 3.6 Gb/s, and the second gate
snr_sweep_pw15_ctf,          is taken there (snr_sweep_pw15_mid, snr_sweep_pw15_high) or on
snr_sweep_pw30_low,          readback through a low-pass at 0.45 cycles per sample ahead of
snr_sweep_pw30_mid,          the ADC (snr_sweep_pw15_ctf)
snr_sweep_pw30_high,
snr_sweep_pw30_3000
snr_white_1920_pw20 to       SNR at 12, 18, 24 and 30 dB on white ADC noise, at 1.92, 2.7, 3.0,
snr_white_3600_pw30          3.3 and 3.6 Gb/s on PW50/T 2.0, 2.5 and 3.0, each measure over two
                             gates of 30,000 PRBS15 data bits with fixed taps fitted to the
                             noise-free channel. The noise is set so that the model, which
                             applies the programmed gain and taps in floating point to
                             band-limited T-samples, reads the target. Where the noise-free
                             channel reads below 30 dB, that measure runs without noise
snr_white_1920_half_pw20,    The snr_white measures at 1.92 Gb/s on PW50/T 2.0, 2.5 and 3.0 with
snr_white_1920_half_pw25,    the T-instants half-way between ADC samples. At 1.92 Gb/s a T is
snr_white_1920_half_pw30     exactly two ADC samples, so every T-instant of a gate falls at the
                             same phase, and snr_white_1920_pw20 to snr_white_1920_pw30 place
                             them on the ADC samples
snr_phase_1920_pw20          Eight snr_white measures at 12 dB at 1.92 Gb/s on PW50/T 2.0, with
                             the T-instants 0, 1/8, 2/8 and so on to 7/8 of an ADC sample after
                             an ADC sample, one phase a measure
pw50_low_15 to               PW50/T at densities 1.5 to 3.0, 30 dB, 64 periods of PRBS9, four
pw50_high_30,                phases, at 1.92 and 3.6 Gb/s, and with the peak T/8 off the grid
pw50_off_grid
average_exact                PRBS7, two periods, four phases, every word of memory bit-exact
average_prbs11               PRBS11 on 4,096-bit gates at 3.6 Gb/s, every position reached
average_slow_offset,         Four phases at 1.92 Gb/s -0.2 % with a negative phase_offset
average_offset_slow
average_user_split           User pattern whose period mod 16 is 7, blocks split at the wrap
average_gate_drop            Gates ending mid-block and mid-pass
average_sync_fail,           The failure endings of an average
average_no_progress
average_no_stale             Quarter changes in mid-gate, no sample at the previous offset
average_abort                Abort mid-pass and mid-calculation, then an average that completes
average_desc_errors,         Period and region refusals, an average queued behind a measure
average_after_measure
stream_defaults              A stream alone with the DEFAULTS pattern and target
stream_bits_only             Bits without error flags
stream_gates_*               No-drop target: 4,096-bit gates 64 cycles apart at both rate ends
                             and both ends of the offset range, port ready on 60 % of cycles
stream_long_*                No-drop target: a gate of at least 10^6 bits at the same points
stream_queued,               Queued streams on gates 64 cycles apart, two streams to separate
stream_regions               regions
stream_truncated,            Region end and a port stalled for 1,500 cycles
stream_overrun
stream_behind_capture        Stream priority behind a capture drain at 60 % acceptance
histo_adc,                   Histograms of the ADC and front-end sources against the model,
histo_frontend               clamping, several gates
histo_path                   The path histograms on 4,300-T gates, with the model's T-samples
                             of the zero-phase start's fit where its corrections place them
histo_path_settled           The path histograms on 16,000-T gates, judged from bit 300 of the
                             preamble on
histo_beside_measures        A histogram beside running and queued measures with a new setup
scope_adc_triggers,          Trigger kinds and placement on the ADC, bits and path probes
scope_bits,
scope_path_probes
scope_near_full              ADC probe, error-event trigger, pre + post = 32,768
scope_stalled_drain          A new trigger while a drain meets a stalled port, then a scope
scope_abort,                 Aborts mid-fill and mid-drain, two scopes to separate regions
scope_queued
timing_low_slow and          Residual phase error at the ports through the timing probe at both
three more                   rate ends and both ends of the offset range
fit_short_gate               A gate that ends inside the zero-phase start's fit and a whole gate
                             at 3.6 Gb/s: T-sample counts of both exactly as the model's fit
                             gives them, and on the timing probe the whole gate's NCO phase on
                             nco_step from P = 0 with the integrator at zero up to its third
                             window, then its first correction within 10 cycles at the
                             model's phase
fit_erased_preamble          An erased preamble at 2.7 Gb/s loads no phase: on the timing
                             probe the NCO phase stays on nco_step and the integrator at zero
                             through the fit's last T-sample, while a whole gate after it
                             shows the model's first correction
fit_drop_then_measure        A gate dropping inside the fit and a whole gate 64 cycles later at
                             1.92 Gb/s, one measure over both exact (the first a sync miss)
                             and a histogram counting the T-samples of both exactly
engines_together,            All four engines in the same gates, an abort with all four active,
engines_abort,               and a reset with all four active followed by an access in the
engines_reset                first cycle after reset
memory_images                Memory compare, dump and unwritten-word commands of the testbench
cover_scope_matrix           Every probe with every trigger, each scope DONE with post samples
                             from T0
cover_pattern_targets        A measure with every pattern and every target, each DONE in its
                             own gate
cover_abort_armed            Every data command aborted while armed, one of each flushed behind
                             them, and gates ending on the 15th detector engine
cover_histo_aborts           A histo aborted between its gates and in its readout
cover_bus_errors             An error response on the first data burst of a scope, a histo and
                             a stream, each ending BUS_ERROR
cover_average_bus_error,     A one-phase average ending BUS_ERROR, and one aborted while its
cover_average_abort_output   output waits for a port that takes nothing
cover_stream_abort_between   A stream aborted between its gates
reset_timing                 Two-cycle resets with a write and a read unanswered, in a measured
                             gate, in a record burst, at a gate rise and in cycle w + 1 of a
                             push. Ports low in every reset cycle, the listed state at its
                             reset values afterwards (the committed USER_LEN seen through
                             validation), a transfer taken in the first cycle after i_rst_n is
                             sampled high, the user pattern kept (a word written in the cycle
                             before reset included), and a gate open across a reset ignored by
                             a gate-fall scope
push_abort_timing            QUEUE_STATUS, STATUS and QUEUE_OVERFLOW read at w to w + 3 of a
                             push or abort, pushes and staging writes back to back from w + 2,
                             the push that fills the queue refusing the next, a push right
                             after an abort, and aborts swept cycle by cycle across the end of
                             a measure (ABORTED up to some cycle, DONE with exact counters from
                             the next, never mixed)
push_pop_timing              Aborts and pushes swept over cycles w' + 2 to w' + 48 of a RING_RD
                             write that lets a waiting record go, so that the head of the queue
                             is popped from before cycle w - 1 to after w + 2. A read of
                             QUEUE_STATUS in cycle w + 1 of each point places the pop. The
                             popped head keeps its validation result (DESC_ERROR) or ABORTED
                             for a pop up to w + 1 and is FLUSHED after it, a push to a full
                             queue is accepted only if the pop came before cycle w, and
                             QUEUE_STATUS in cycle w and STATUS in cycle w + 1 show the state
                             before the request
abort_end_timing             Aborts swept cycle by cycle across the end of a scope on the ADC
                             probe (two beats in one burst that waits for the close) and of an
                             ADC histogram over one gate (four bursts), with the AXI4
                             handshakes logged. The end cycle E of every point follows from the
                             AW of the last burst. An abort that reaches the unit in cycle
                             E - 1 or earlier must give ABORTED and a later one DONE, and the
                             sweep holds both of these cycles. An aborted histogram issues no
                             AW after cycle w + 1, and an aborted scope none after the abort.
                             Each record gives LENGTH and ADDRESS of what reached memory, and a
                             scope record gives its drain window (8 + 8 samples), which is zero
                             in an aborted scope only while the ring has not frozen
abort_measure_end            Aborts swept across the cycle in which a measure reaches its bits,
                             each with a read of CHECKED in cycle w + 2 (28 points) or w + 1 (13
                             points near the end). A read that holds the bits asks for DONE with
                             the model's counters, and one in cycle w + 2 that does not asks for
                             ABORTED with CHECKED between the value read and the bits
gear_end                     TR_GEAR reset value and mask, measures with gear_end 64, 4,000
                             and 0 exact against the model
np_ber_short, np_ber_long    NP measure on EPR4 at 2.7 Gb/s and PW50/T 2.5, where the
                             equalizer colours the noise, at the noise for which the model's
                             floating-point NPML detector gives 1e-3, with NP_TAPS at the
                             least-squares predictor. ERRORS at most 1.3 times the model's over
                             10^5 and 10^6 bits
np_ml_ratio                  The same media with an NP measure of 3 * 10^5 bits and an ML
                             measure of 10^5 bits on the following gates. The ratio of the two
                             records' BER is at least the model's ratio over 1.3
np_taps_adapt                NP measure of 2 * 10^5 bits with the predictor adapting from zero
                             (np_mu_shift 10). Record word 60 within 0.05 of the least-squares
                             predictor of the model's error sequence in the instance's
                             arithmetic
np_pred_gain                 NP measure of 10^5 bits with fixed taps. MSE over PRED_ERR from the
                             record within 0.3 dB of the model's prediction gain for the same
                             taps and rule
np_measure_basic             A measure over three NP gates with fixed taps, DONE in the third,
                             with the mode and taps of the record exact and PRED_ERR held to a
                             bound from MSE (the short NP case of the gate-level run)
np_stream_gates_*,           The streams of stream_gates_* and stream_long_* with every gate
np_stream_long_*             in NP mode through DEFAULTS, at 3.6 Gb/s +0.2 % and 1.92 Gb/s
                             -0.2 %, and the model's decisions confirmed on its own y
np_mode_alternate_ml,        ML and NP gates alternating 64 cycles apart, with measures of one
np_mode_alternate_np,        mode on every other gate and DEFAULTS of the other mode between
np_mode_mixed                them (or measures of both modes), a stream across every gate
np_mode_exact                The same with noise, every streamed bit equal to the model's
                             decisions in the gate's own mode on the gate's captured y
np_exact_mild,               Noisy NP gates with taps (0.31, -0.19) and with both taps at
np_exact_ends_*              either end of their range, every streamed bit equal to the
                             model's decisions on the gate's captured y, after a quiet
                             measure that commits the setup without error (in ML mode with
                             both taps at -2.0, whose NP bits of a quiet gate are not certain)
np_noise_gates_*,            Streams of noisy NP gates at 3.6 Gb/s +0.2 % and 1.92 Gb/s
np_noise_long_*,             -0.2 % into a port ready on 60 % of cycles, with DEFAULTS taps or
np_noise_taps_*              a committed tap pair per gate, every bit and error flag equal to
                             the model's exact decisions on the captured y, where ML decisions
                             and those of the neighbouring gates' taps differ in every gate
np_taps_ends                 Quiet NP measures with taps at the ends of their range, exact
                             counters, mode and taps in the record
np_gate_drop                 NP gates that end with 1 to 7 samples in the last block and at
                             other places in the last window, every bit streamed
np_erased_region,            An erased region and a burst that forces relock in NP gates,
np_relock_burst              with counters bounded over the erasure and exact otherwise
np_adapt_measure             An NP measure with adapting taps over three gates 64 cycles apart,
                             exact counters and stream, because every tap pair in a box around
                             the model's trajectory decides the gates as written, with the
                             taps of the record held to that box and PRED_ERR to the bound
                             from MSE
np_adapt_fast                The same at np_mu_shift 4, where the taps reach pairs that decide
                             some bits wrongly: ERRORS, events, CHECKED and lock losses
                             bounded from the model's own trajectory
============================ ===================================================================

Proofs
======

The proofs are listed below. Each runs with ``make formal`` and states its depth
in its .sby file.

============ ========================================================================
Proof        Property
============ ========================================================================
arith        The carry-save tree, prefix adder, Booth multiply-add and saturating
             pair adder equal the plain operators
cmd_queue    Every accepted push leaves once, by pop, in order
dma          Bursts keep the AXI rules, their window and their region, at most eight
             outstanding, stream first; every written beat is the next beat of its
             client's region; a discarded region writes only bursts granted before
             the discard and drops the rest; the capture drains only into its
             region, at most pre + post beats, none after an abort
averager     Every lane of a block reaches its bank once, and a block that wraps is
             split
repack       Samples are conserved and kept in order through flushes
detector     Each window starts on exactly one engine, the next in the rotation, and
             every block returns after the fixed latency, in order
det_acs      Path metrics within 3R of state 0 and the two candidates of each compare
             within 4R, R being the spread of the branch metrics
det_table    The taps, history and level table of an engine hold while it is busy
checker      Lock within the bound on clean PRBS7 input, never on all zeros
============ ========================================================================

Coverage
========

Code Coverage
-------------

The Verilator runs of both test lists collect line and branch coverage of
the RTL under rtl/. The testbenches and the macro models are not measured.
``make coverage`` merges the runs and reports lines and branches for each
unit (each folder of rtl/) and in total. It fails when a run has left no
coverage data or when a figure misses its target. The targets are given
below.

============ ============ ==============
Scope        Lines        Branches
============ ============ ==============
Total        95 %         90 %
Each unit    85 %         85 %
============ ============ ==============

A line that no test can reach is excluded in the RTL between
``// verilator coverage_off`` and ``// verilator coverage_on``. The reason
is given in a comment on the line before the first marker, because the
simulator refuses other text in the marker. The report counts the excluded
regions and lines. Tests are added for a hole before any exclusion is
considered.

Functional Coverage
-------------------

The covergroups of the top-level testbench sample the interconnect of
wgx_dsa through a bind. The records are decoded from the AXI4 write port,
and refused pushes from the AXI4-Lite port. An engine is armed when its
STATUS busy bit rises, and it starts at the next gate rise (a scope at once),
after an index pulse where wait_index is set. At an abort an engine is
armed, in a gate, between gates, or writing its output once it has sent
data to the DMA since its arm. A stream writes while its gates run, so it
has no output state, and an average that correlates counts as between gates
or in a gate. A measure writes no data, so it never ends with BUS_ERROR. The
covergroups are listed below.

================= ===========================================================
Covergroup        Bins
================= ===========================================================
command_end_cg    Every command against every ending it can have: DONE,
                  ABORTED while armed, in a gate, between gates and while
                  writing its output, FLUSHED, DESC_ERROR, SYNC_FAIL,
                  LOCK_FAIL, NO_PROGRESS, TRUNCATED, OVERRUN and BUS_ERROR
desc_error_cg     Every descriptor error cause, 1 to 8
primary_cg        Every pattern against every target, taken from the gate
                  context of each gate that a measure or average owns
average_cg        Phases 1, 2 and 4 of an average that completed
scope_cg          Every probe against every trigger of a scope that completed
histo_cg          Every source of a histogram that completed
stream_cg         Both sources of a stream that owned at least one gate
gate_end_cg       Gate ends at each repacker fill, 0 to 7 samples
detector_end_cg   Gate ends at each block of the 64-bit detector window and
                  on each of the 16 detector engines
full_cg           Queue full, a push refused by a full queue, record ring
                  full and a record waiting for ring space
================= ===========================================================

Verilator returns zero from get_coverage(), so the report of
``make coverage`` lists every bin with its count from the merged coverage
data, and a bin that no run has hit is listed as a hole by name. Holes do
not fail the target.
