=================
Capture Unit Note
=================

.. sectnum::

Design
======

wgx_capture runs the scope command. It selects one of eight probes, writes
every valid probe cycle into a ring of 4,608 cycles (36,864 samples), finds
the trigger, writes the post part and then drains the ring through DMA client
1 into the scope's region. The unit is split into four modules, listed below.

==================== ==================================================
Module               Work
==================== ==================================================
wgx_capture          Command, state, trigger position, DMA client, record
wgx_capture_probe    Probe select, sample format, gate edges of each tap
wgx_capture_trigger  Trigger events and their ring positions
wgx_capture_ring     Ring of nine macros, drain read and beat buffer
==================== ==================================================

A probe cycle is registered once after the taps. The ring writes it in the
next cycle, and the trigger of that cycle is known two cycles later. The
unit follows the Scope section of the Wigtonix-DSA Instance Interface and
the Engines section for eng_cmd_t and eng_rsp_t.

Ports
=====

The ports are listed below. Every port is synchronous to i_clk.

============== ==== ================ ===========================================
Port           Dir  Type             Use
============== ==== ================ ===========================================
i_ctx          in   gate_ctx_t       setup.event_gap at each checker block
                                     marked first
i_sample_valid in   logic            ADC probe valid
i_sample       in   adc_t x 8        ADC probe
i_read_gate    in   logic            ADC probe gate
i_fe           in   fvec_t           Front-end probe, index for wait_index
i_rblk         in   rblk_t           Interpolated probe
i_align        in   ablk_t           Equalized and offset probes
i_err          in   eblk_t           Error probe
i_chk          in   cblk_t           Bits probe, sync, error and position
                                     events
i_timing       in   timing_probe_t   Timing probe
i_cmd          in   eng_cmd_t        arm, abort, desc
o_rsp          out  eng_rsp_t        busy, done, status, result
o_dma_req      out  dma_req_t        Capture client of wgx_dma
i_dma_rsp      in   dma_rsp_t        ready, full, error, done
============== ==== ================ ===========================================

The parameter CYCLES (4,608) sets the ring size. Only the formal proof uses
another value.

Probes
======

Every probe cycle holds eight signed 16-bit samples, lane 0 first. The
choices below are not fixed by the interface.

- The ADC probe takes the gate as the front end does. A gate that is high
  when reset ends counts only after i_read_gate has been low.
- The interpolated and offset probes read zero at lanes from count on. The
  equalized and error probes pass every lane as it arrives.
- A block probe writes every valid block, including a last block with count
  zero, so that a trigger moved back from the checker counts the same blocks
  as the stream between the tap and the checker.
- The timing probe writes every cycle with i_timing.valid, and lane 7 reads
  zero.
- The gate state of every tap is followed from reset, whatever probe is
  selected. A scope that starts inside a gate sees no rise for that gate.

Ring
====

A macro word of 256 bits holds two probe cycles, so the ring writes one word
every two probe cycles. The first cycle of a pair waits in a register. The
nine macros give 2,304 words through wgx_ram_sp. The RAM port inputs are
registered, and the write data register loads every cycle because a hold
multiplexer in front of its nine macro loads does not meet the clock.

The ring holds 512 cycles more than the largest pre + post of 4,096 cycles.
The margin covers the move back of a trigger (at most 285 cycles, see the
latency table) and the few cycles that are written after the post part is
complete, so the cycles from T0 - pre / 8 are never overwritten.

After the trigger the ring writes until post / 8 cycles from T0 on are
written, then stops. A cycle still waiting for its pair is written with an
empty upper half. The drain reads one word a cycle while its four-word
buffer has room, and hands one 128-bit beat a cycle to the DMA. A drain that
starts on an odd cycle takes only the upper half of its first word.

Triggers
========

Events
------

The first event of the selected trigger that is acceptable in the fill phase
sets T0. The events are found as listed below.

=========== ==============================================================
Trigger     Event, and T0 before any move back
=========== ==============================================================
gate rise   First valid probe cycle of a gate (block probes: the block
            marked first). Lane 0.
gate fall   Last probe cycle that held a sample of the gate. It is found
            when the gate falls (cycle probes) or at the last block, which
            is T0 when its count is not zero. Lane of the last sample.
sync        Checker block with sync_found and at least one data lane. Lane
            of the first data bit.
error event Checker block with a checked error that opens an event. Lane
            of that error.
position    Checker block with a checked lane i where position + i equals
            descriptor word 7. Lane i.
level       Probe cycle with a crossing between a sample and the one before
            it on the probe. Lane of the first crossing.
=========== ==============================================================

Error events follow the Statistics section. event_gap is copied from i_ctx
at each checker block marked first. An event is closed at a loss of lock and
at the last block of a gate, and none is open when a scope starts. A block
can open several events when event_gap is small. Each one counts as a
trigger.

A level crossing needs a sample before it that the ring has recorded, so the
first recorded sample never triggers. Only lanes below count are samples of a
block probe.

Placement
---------

An event of the checker output lies a fixed number of cycles after the probe
cycle that carried its samples. The unit keeps the ring writes of that
number of cycles in a shift register with a running count, and places T0
that many writes back, at the first probe cycle written at or after the
event's cycle less the latency. The placement is therefore independent of
the channel rate. On the equalized, bits and offset probes the latency is
zero. On the error probe the event is delayed by ERR_LATENCY cycles and T0 is
the error block of the same bits. The latencies are listed below.

============= ======= =========================================================
Probe         Cycles  Derivation
============= ======= =========================================================
interpolated  266     Equalizer filter 2, then DET_LATENCY + CHK_LATENCY in the
                      alignment line, which meets the checker output
timing        270     Timing probe to T-samples 2, repacker 2, then 266
front end     279     Front end to T-samples 11, repacker 2, then 266
ADC           285     Front end 6, then 279
============= ======= =========================================================

The repacker holds a T-sample for 1 to 3 cycles (Repacker and Equalizer
note), and the middle value is used. A front-end sample reaches the T-sample
at its own instant 11 cycles later, although the first T-sample of a gate
leaves 9 cycles after the front end's start flag. The timing probe leads the
T-samples of its NCO cycle by 2 cycles. The unit test capture_latency
measures these figures on wgx_frontend, wgx_timing and wgx_repack with
impulses at every lane at two rates, and requires the front-end to block
latency within one cycle of the constants. T0 therefore lies within one or
two probe cycles of the cycle whose samples produced the event.

An event is taken only if its T0 lies in the recorded part of the ring, so a
checker event needs the event's cycle less the latency at or after the first
recorded cycle. An event that fails this is neither taken nor counted. The
record gives the lane of the event within its checker block for the
checker-based triggers on the ADC, front-end and timing probes.

Ignored Triggers
----------------

Every event of the selected trigger after the one taken is counted, from the
cycle of the trigger to the cycle in which the last beat has been handed to
the DMA or an abort ends the scope. Several events in one cycle count
separately. The count saturates at 2^24 - 1.

Control
=======

arm opens the region in the next cycle, with the offset and length of
descriptor words 4 and 5 (offset bits 7:0 and length bits 3:0 cleared). The
ring starts in the cycle after that. With wait_index set, the unit waits for
the first rising edge of i_fe.index and records from that cycle, so the
dispatcher arms a scope at once. The unit does not use the own and tag bits
of the gate context, because a scope records its probe in and out of gates.

After the drain the unit closes the region and reports done in the cycle
after the DMA client's done. A region that the DMA reports full before the
drain is complete ends the drain early. An abort in any state before the
close stops the ring, drops the words already read, closes the region and
ends with ABORTED after the DMA's done. An abort in the cycle in which the
last beat has been handed over, in the close or in the wait for done is
ignored, so the scope keeps DONE. A write response error turns DONE into BUS_ERROR.

The result words are listed below.

===== ===========================================================
Word  Content
===== ===========================================================
59    Samples before T0 handed to the DMA
60    Samples from T0 on handed to the DMA
61    Triggers ignored
62    Lane of the event within T0
63    Zero
===== ===========================================================

Limitations
===========

After an abort the unit ends its region with a discard instead of a close.
The DMA then issues no new burst for the region and drops the beats in the
capture buffer that no issued burst holds, so the bursts already issued
complete and nothing more is written. The proof of dv/formal/dma checks
this with the capture and with free clients that discard. The unit test
capture_scope checks only that the region ends with a discard after an
abort, because its DMA stand-in does not drop beats.

Timing
======

Synthesis of wgx_capture at the slow corner of ASAP7, with the nine macros
through wgx_ram_sp, meets 480 MHz with 348 ps of slack on the netlist (the
write data register to the macro inputs) and 212 ps by the layout estimate.
The pattern position distance is taken in two 16-bit halves, because one
32-bit subtraction in front of the compare missed the clock by 9 ps.

Verification
============

The unit test capture_scope runs 27 scopes on synthetic tap streams with the
path latencies above and compares the region and the record with the model
in cap_model.py. It covers every probe, every trigger kind, a pre part
larger than what was written, pre + post = 32,768, a trigger during a drain
into a DMA that stalls for 1,500 cycles, an abort in the fill and in the
drain, a scope with wait_index after them, and a reset in the middle of a
drain followed by a scope armed in the first cycle after the reset. The
count of ignored triggers is checked within four cycles of the drain's end.
The DMA is a stand-in of the client protocol that stalls on 15 % of the
cycles.

The unit test capture_latency measures the front-end, timing and repacker
latencies that the placement depends on (Placement section).

The proof dv/formal/dma runs wgx_dma with 16-beat client buffers and
wgx_capture with a 16-cycle ring as client 1, on ADC probe scopes with the
rise, fall and level triggers. It checks the AXI burst rules, the windows, at
most eight outstanding bursts and the stream priority. For the capture it
checks that beats go only into its open region, no more than pre + post of
them, none after an abort, and that done follows the DMA's done, and that
every capture burst lies inside the capture region. For every data client it
checks that each written beat is the next beat of that client's region, that
no burst of a discarded region is granted from the cycle of the discard on and
only beats of earlier grants are written, and that done follows the last
response with every beat written or dropped. The tasks are listed below.

======== ===== ================================================================
Task     Depth Setting
======== ===== ================================================================
bmc      20    Five free clients with discard and no capture, free windows
               below 16 MiB, resets
capture  26    The capture alone, free windows, free port, resets
deep     40    4 KiB windows, ready port, 32-beat buffers, streaming clients
cover    40    As deep. Covers eight outstanding bursts, a 16-beat burst, a
               capture burst, the stream chosen over another ready client, a
               completed scope, a discard with bursts outstanding and beats to
               drop, and a capture discard with capture bursts outstanding
======== ===== ================================================================

The capture, deep and cover tasks pass, in 892 s, 3,721 s and 627 s of wall
time on a loaded machine. The covers were reached at steps 34 (eight
outstanding), 21 (16-beat burst), 17 (capture burst), 20 (stream priority),
23 (scope done), 22 (discard with bursts outstanding), 7 (discarded region
done) and 18 (capture discard). The bmc task found no failure in steps 0 to
17 but did not finish step 18 within the time of this build, so it counts
as failed.

Eight outstanding bursts need about 35 cycles, because every burst is
buffered whole before its address is issued. A free setting does not reach
that depth in an hour, so the deep task fixes the windows and lets the
stream, histogram, averager and record clients stream, which leaves the
write responses, the capture and its scopes free.
