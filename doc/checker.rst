=====================================
Sync, Checker and Statistics Details
=====================================

.. sectnum::

This document records the choices the Wigtonix-DSA Instance Interface leaves
to the sync mark detector (wgx_sync), the pattern checker (wgx_checker) and
the statistics unit (wgx_stats). Everything else follows that document.

Modules
=======

The RTL of the checker and the statistics unit is split into the modules
below.

================ ==========================================================
Module           Content
================ ==========================================================
wgx_checker      Checker stages, PRBS slip size, lock failure, output block
wgx_chk_prbs     PRBS predictions and lock candidates
wgx_chk_user     User pattern memory and reference bit fetch
wgx_chk_lock     Lock, loss of lock, PRBS reference, block outcome
wgx_chk_align    User pattern alignments, relock choice among them
wgx_chk_refbuf   User pattern reference buffer
wgx_chk_pkg      Run record and lane functions of the lock stage
wgx_stats        Event sums, counters, measure end and gate summary
wgx_stats_gate   Gate context, alignment, lane masks, exact stop
wgx_stats_event  Counts, squares, error event chains
wgx_stats_cnt    Saturating counter with split carry
wgx_stats_pkg    Widths and stage records
================ ==========================================================

Pipeline
========

The sync unit takes three cycles and the checker five, so a block leaves the
checker CHK_LATENCY = 8 cycles after it leaves the detector. The statistics
unit holds a block's counts in its counters nine cycles after the block
arrives on its checker input. The table lists the stages.

============ ======= =========================================================
Unit         Cycles  Work
============ ======= =========================================================
wgx_sync     1       Bit history and block index
wgx_sync     2       Partial Hamming distances at the eight alignments
wgx_sync     3       Mark decision, data mask, found and miss
wgx_checker  1       Data lanes packed to lane 0
wgx_checker  2       PRBS predictions and lock candidates
wgx_checker  3       Lock, loss of lock and relock
wgx_checker  4       PRBS slip size, lock failure count
wgx_checker  5       Pattern position, output block
wgx_stats    3       Alignment with the equalizer error block
wgx_stats    5       Stop, counts and squares, events, sums
wgx_stats    1       Counter update
============ ======= =========================================================

The checker reads the gate context of a block in stage 2 and passes a copy
along with the block, so stages 3 and 4 start from registers. The constants of the lock stage (verify_len
less 0 to 8 bits, slip_threshold less 0 to 8 errors, slip_window less the bits
after each lane) are formed one cycle ahead from the next block's context and
bit count, and so are the lock mode and buffer fill that the next block starts
from. Every run counter carries the lane at which it would reach verify_len in
the next block. Each candidate next state is formed from registers and data,
and the lock, loss and restart lanes only pick among them at the end of the
cycle. After a restart the run counters keep their runs of at most seven bits,
and the bits they still need are looked up at the start of the next block.

The statistics unit forms the lanes kept by a lock failure, and the checked
bits of the block, in the last cycle of the alignment with the equalizer, so
the bits limit loop only compares and subtracts. A counter takes i_stop at the
last multiplexer before its register.

Sync Mark
=========

A mark is tested at each lane of a block against the 32 bits before that
lane, so the block that shows the found mark is the block that holds
position 0. When the mark ends on the last bit of a gate, the last block
carries sync_found and has no data lanes.

A gate with no mark shows sync_miss on the first block whose end is at or
past sync_start + sync_length + 32, or on its last block if that comes first.
Blocks of a gate whose first block was lost in a reset are passed on with
neither data lanes nor a search.

Checker
=======

Gates
-----

The sync unit and the checker run in every gate, whether a measure, an
average or no command owns it. They use the pattern, mark and checker
fields of the gate context as the dispatcher fills it, so a gate that no
command owns locks, checks and flags errors on the default pattern. Only the
statistics unit looks at the measure and average flags.

Short Settings
--------------

The Instance Interface (Lock and Slips) takes a verification length, loss-of-lock
window or lock failure count below 8 as 8. A block then holds at most one lock,
one loss of lock and one lock failure, which keeps the lock decision within one
cycle.

Lock and Relock
---------------

After a loss of lock the self-synchronization run starts again at zero with
the next bit, and the user pattern run counters of the 17 alignments do the
same. A failed first verification of the user pattern starts the relock at
the bit after the first mismatch, and the lock it finds is reported as a
relock with its slip.

The lock failure count covers the data bits that are not checked. The bit at
which lock is declared is one of them, so the limit can be reached on that
bit, and the count restarts after it. The count carries over from gate to
gate until a gate with cmd_first reloads it. Gates with a sync miss have no
data bits and leave it unchanged. After a failure the count starts again from
zero with the next bit.

User Pattern Read Port
----------------------

The averager reads the user pattern memory through a port of its own, which
is kept apart from the reference fetch of the checker. The table lists its
signals.

================ ===== ========================================================
Port             Bits  Meaning
================ ===== ========================================================
i_user_raddr     7     Word w of the user pattern memory
o_user_rdata     32    Pattern bits 32w to 32w + 31, bit 32w in bit 0, valid
                       in the cycle after i_user_raddr
================ ===== ========================================================

The port reads the memory as written, whatever USER_LEN is. A write and a
read of the same word in one cycle return the old word.

Output Fields
-------------

The fields of cblk_t that the interface does not define bit for bit are
listed below.

================ ===============================================================
Field            Meaning
================ ===============================================================
ref_bits         The reference bit on checked lanes, the detected bit elsewhere
locked           The checker was locked at the start of the block or declared
                 lock in it
position         Pattern position of lane 0. It is 0 before the block holding
                 position 0, minus the lane of position 0 in that block, and
                 then counts data bits less the sum of resolved slips of earlier
                 blocks. It does not wrap at USER_LEN.
slip             Every relock, including one with slip size 0
slip_size        The slip s of the relock, 0 when unresolved
slip_unresolved  A PRBS relock whose new reference matches no offset s
lock_fail        The lock failure count reached lock_fail_bits in the block
lock_fail_lane   The lane of the bit at which the count reached the limit, 0
                 when lock_fail is clear
================ ===============================================================

Statistics
==========

Counters
--------

Only gates of a measure are counted. SLIPS counts the slip pulses with a
nonzero or unresolved slip, and SLIP_NET adds the resolved slip sizes. ENERGY
and MSE take yhat and e from i_err over the checked lanes of the matching
block on i_chk, which must arrive ERR_LATENCY cycles earlier.

In a measured gate, lock_fail ends the count at lock_fail_lane in the same
way as the bits limit. The failing bit is the last one counted by any
counter, an open error event is closed there, and nothing more is counted
until the next clear. The checker places a failure on an unchecked bit at or
before any lock declared in the same block, so the slip of that block is not
counted. A lock failure does not raise o_meas_done. The dispatcher ends the
command with LOCK_FAIL when the gate summary shows the failure.

When a stop falls in a block with a loss of lock, LOCK_LOSS counts the loss
only if it falls at or before the stop bit, as the loss is always on the last
checked bit of its block. o_meas_done and o_gate_summary appear in the cycle
in which the counters first include the block that caused them.

A counter that saturates holds its limit until the next clear, and SLIP_NET
holds whichever limit it reached. i_stop freezes all counters from the cycle
in which it is seen, including blocks still in the pipeline, and suppresses
o_meas_done. The next clear still clears them and ends the freeze. The WIDTH
parameter of wgx_stats sets the counter width for narrower instances and is
48 in the product.

Unresolved Slip Flag
--------------------

o_slip_unresolved is set by a relock with an unresolved slip in a counted
part of a measured gate, which is exactly a relock that SLIPS counts as
unresolved. It stays set until the next clear, at the first block of the
next measure, and it freezes with the counters under i_stop. It changes in
the cycle in which the counters include the block of the relock. The
dispatcher copies it into FLAGS bit 2 of the measure's record.

Gate Summary
------------

o_gate_summary pulses once for every gate of a measure or an average, in the
cycle in which the counters first include the last block of the gate. The
table lists its fields.

============ ==================================================================
Field        Meaning
============ ==================================================================
valid        The summary of one gate is present in this cycle
measured     The gate belongs to a measure, clear for a gate of an average
sync_found   The sync unit found the mark in the gate
locked       The checker was locked at some block of the gate
lock_fail    The lock failure count reached lock_fail_bits in the gate
============ ==================================================================

A gate without a mark has no data bits, so its summary never shows locked or
lock_fail. The run of gates without lock that ends a measure with LOCK_FAIL
counts only gates with sync_found set. A gate without a mark is a sync miss
only, and leaves that run as it was. The dispatcher keeps both runs.
