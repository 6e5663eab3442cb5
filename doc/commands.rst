=====================================
Wigtonix-DSA Registers and Commands
=====================================

.. sectnum::

This note records the choices the interface specification leaves open for
the register block, the command queue and the dispatcher.

Register Access
===============

Address bits 1:0 are ignored, so every access addresses a whole word. The
staging words QUEUE_WORD0 to QUEUE_WORD7 read as zero with OKAY, as the user
pattern does. A read response follows two cycles after the AR handshake,
because the read multiplexer is registered once per page and once at the
output. A write of one to CONTROL bit 0 in the cycle of a commit leaves
SETUP_COMMIT clear, since the shadow cannot have changed while the bit was
set. DEFAULTS stores the pattern and target fields as written, values that
no command accepts included.

The push and the abort leave the register block through a register, so the
queue and the dispatcher see them one cycle after the write to QUEUE_WORD7 is
decided, and the AXI4-Lite write ports end at registers of the register
block. Word 7 of the descriptor is held in that register. Words 0 to 6 are
read from the staging words, which cannot change in that cycle because the
B response holds off the next write.

Counter Snapshot
================

A read of a counter's low word holds bits 47:32 of that counter. The next read
of the same counter's high word returns the held bits and releases them. Any
other high-word read returns the live bits. Reads of other registers leave
the held bits in place. PRED_ERR is counter 26 at 0x3D0 and 0x3D4 and
follows the same rule. Reads from 0x3D8 to 0x3FC are unmapped.

Dispatch
========

The dispatcher holds one slot for each engine. A slot is busy from the pop
of its command until the command's record has been handed to the record
writer, and the STATUS busy bits show these slots. The head of the queue is
popped when its engine's slot is free, no record is pending or being written
and no abort is waiting. A descriptor whose opcode names no engine is popped
under the same conditions and fails validation. Validation takes three
cycles, and a command that passes is armed as soon as no record is pending.

The arm pulse of eng_cmd_t reaches the unit one cycle after the slot is
armed, with the descriptor and the tag that the slot holds until the next
arm. The table lists when each engine's unit is armed and which gates its
command owns.

========== ===================================== ==========================================
Engine     Unit armed                            Gates owned
========== ===================================== ==========================================
Primary    Average at once, measure never        From the start gate until the end
Capture    At once, also with wait_index         Every gate that rises while the unit is
                                                 armed and has not reported done
Stream     At once                               gates gates from the start gate, every gate
                                                 for gates = 0
Histogram  At once                               gates gates from the start gate
========== ===================================== ==========================================

The start gate of a measure, average, stream or histo is the first gate that
rises after arming, or after the first index pulse that follows arming when
wait_index is set. A gate that rises after an abort or after the unit's done
is not owned. ctx.engine[ENG_PRIMARY] carries the own bit of measure and
average gates with the primary tag.

The capture unit waits for the index pulse of a scope with wait_index
itself, so the dispatcher arms it at once. An abort pulse goes to a unit only
while it is armed and has not reported done, never in the cycle of its arm
pulse or of its done. The averager and the other three units share one abort
handshake and one capture of the unit's status, flags, result and byte count
at done, so these rules and the record fields below are the same for all four.

Gate Context
============

The dispatcher samples i_read_gate and i_index in a register. The commit
pulse comes in cycle g + 1, and the context registers change at the end of
that cycle, so both the context and the committed setup change in cycle
g + 2. The resolved target taps follow the committed TARGET_GAIN and
TARGET_TAP registers directly. A gate that no measure or average owns takes
pattern, target, eq_adapt and det_mode from DEFAULTS, with the measure,
average and cmd_first flags clear and a zero bits limit. A measure or
average gate takes det_mode from word 1 of its descriptor. An index pulse counts for
wait_index only when it is sampled after the command is armed and before the
cycle in which the gate is first sampled high.

The context queue (wgx_cmd_ctx_queue, eight entries) takes the command fields
of the context, and the setup fields that the units behind the detector read,
with the front end's start pulse, the pulse at which the
timing unit copies the context, and releases them when the first block of the
gate leaves the detector. Its output carries the new fields in that cycle
already, because the sync unit copies its context there. The statistics,
averager and stream unit copy theirs CHK_LATENCY cycles later, at the checker
output, and a histogram of the error source ERR_LATENCY cycles after that,
so the next first block must not leave the detector within those cycles. Assertions check that the queue never overflows or runs empty and
that each first block has the tag that the count of released gates gives.

Measure Endings
===============

The limits sync_fail and lock_fail are taken from the committed setup one
cycle after the first gate of the measure. The run counters advance on gate
summaries only. A summary that belongs to a gate of an earlier command is
recognized by counting the measure and average gates in flight, because
statistics gives a summary for each of them, and is skipped. A summary
without a mark advances the run of gates without a mark and leaves the run of
gates without lock unchanged. A measure that ends with SYNC_FAIL, LOCK_FAIL
or ABORTED raises the stop pulse. Its record is ready six cycles after the
end, when statistics has settled.

A measure aborted while armed never cleared the counters, so its record
carries zero counters and zero saturation flags.

The measure fills its result words itself, as listed below. The predictor
taps are taken from the equalizer's o_np_taps in the cycle the measure ends
(its end, sync or lock failure, or the abort), because later gates can load
or adapt them before the record is written. PRED_ERR is read live while the
record's beats go out, as the counters are.

======= ====================================================================
Word    Source
======= ====================================================================
59      det_mode of the descriptor, also for a measure aborted while armed
60      o_np_taps in the end cycle, p1 in bits 8:0 and p2 in bits 24:16
61, 62  PRED_ERR of statistics, zero when the record carries no counters
63      Zero
======= ====================================================================

SATURATED bit 26 is the saturation flag of PRED_ERR, and FLAGS bit 0 is set
when any of the 27 flags is set.

A lock failure by lock_fail_bits is taken from the checker output, not from
the gate summary, whose lock_fail flag the dispatcher does not use. For each
of the two block tags the dispatcher keeps whether the gate is a measure gate
and its primary tag, both taken from the gate context at the first block of
the gate. A block with lock_fail ends the running measure only when its gate
is a measure gate with the measure's own tag and no summary of an earlier
command's gate is still owed, so failures in gates of an earlier command or
in gates that no measure owns are ignored.

The measure meets this end ERR_LATENCY + 5 cycles after the failing block
leaves the checker. That is the cycle in which statistics counts the block,
the same cycle in which it gives the exact stop of the bits limit, so a read
of BITS with its AR handshake in the next cycle holds the final count.
Statistics stops counting at the lane of the limit bit by itself, and the
stop pulse follows one cycle later, so the record counts every bit up to and
including the limit bit and none after it. Where a block both reaches the
bits limit and fails, DONE is taken, because statistics keeps only the
lanes up to the failing bit, so the bit that brings CHECKED to bits comes
first.

Validation
==========

A region's length is compared in whole 16-byte beats, because the DMA
ignores length bits 3:0. The sizes that rule 7 requires are listed below, in
bytes, with P the pattern period (127, 511, 2,047 or USER_LEN).

========== ==========================================================
Command    Region must hold
========== ==========================================================
average    16 * ceil(phases * P / 4) + 16 * ceil(65 * phases / 4)
scope      2 * (pre + post)
stream     32
histo      1,024
========== ==========================================================

A length of zero gives the rest of the window from the offset, and an offset
at or past the window end fails rule 7.

Rules 3 and 5 read the USER_LEN that the command will run with. That is the
shadow copy for a command with commit_setup popped while SETUP_COMMIT is set,
because its first gate commits it and no other command can commit before,
and the committed copy otherwise.

Records
=======

Records are written in the order in which their commands end, and commands
that end in one cycle are written in engine order, with a retirement by the
dispatcher last. A command ends when its unit reports done, when a measure
meets its end, or when an abort reaches it. The record of an aborted command
keeps that place in the order while it waits for its unit's done, so the
ABORTED records of one abort come out in engine order even when the units
take different times to finish.

The table gives the source of each record field that the interface
specification leaves to the dispatcher.

============ =================================================================
Field        Source
============ =================================================================
STATUS       The unit's status, BUS_ERROR in place of DONE if the DMA client
             saw an error response since the unit opened its region
FLAGS 1      Error response on the command's region, as for STATUS
FLAGS 2      o_slip_unresolved of statistics, measure records only
FLAGS 3:0    The unit's eng_rsp_t flags, ORed in
ADDRESS      Window base plus region offset, taken when the command is armed
LENGTH       Bytes counted by the DMA client, zero if the unit never opened
             its region
RESULT       The unit's result words in its done cycle, the primary
             engine's own words for a measure (Measure Endings section)
============ =================================================================

SEQUENCE counts every record issued since reset in 32 bits. Its bits 15:0
equal RING_WR when the record lands. A measure writes no data bursts, and a
record cannot flag an error on its own burst, so FLAGS bit 1 is never set in
a measure or abort record.

Interrupts
==========

TRUNCATED and OVERRUN are set in the cycle the stream unit reports done with
that status. DESC_ERROR is set when the record writer takes a record with
that status.

Abort
=====

An abort ends every armed or active command in the cycle it reaches the
dispatcher, one cycle after its write is decided. The dispatcher then
waits until every slot is free, flushes the descriptors that were queued when
the abort arrived and writes the abort's own record. The aborts that wait for
their records are kept in a queue of four entries, each with its cookie and
the number of queued descriptors it flushes.

An abort is counted from the cycle in which its write is decided until the
cycle in which its record is handed to the record writer, both included. Its
entry is made one cycle after the write is decided, which is safe because no
other write can be decided in those two cycles. An abort write decided while
four are counted is refused like a push to a full queue. It is answered with
SLVERR, changes nothing and sets QUEUE_OVERFLOW. No write is held, so the
host can always write RING_RD to free a full record ring.
