=================
Stream Unit Note
=================

.. sectnum::

Design
======

wgx_stream writes the checker output of the gates its command owns into the
stream region, as 16-byte beats through DMA client 0. It registers each
checker block, packs the block into the beat being built, and hands every
finished beat to the DMA in the cycle it is finished. A gate's data is
followed by its trailer beat, in address order. The Stream section of the
Wigtonix-DSA Instance Interface defines the beat and trailer formats. This
note records what that section leaves to the unit.

The unit has the ports below.

============ ===== =============== ================================================
Port         Dir   Type            Description
============ ===== =============== ================================================
i_clk        in    logic           Clock
i_rst_n      in    logic           Synchronous reset, active low
i_ctx        in    gate_ctx_t      Gate context, own and tag of ENG_STREAM
i_chk        in    cblk_t          Checker output blocks
i_cmd        in    eng_cmd_t       Arm, abort, tag and descriptor
i_window     in    dma_window_t    Stream window, read in the cycle after arm
o_rsp        out   eng_rsp_t       Busy, done, status, flags and result
o_dma_req    out   dma_req_t       DMA client 0 request
i_dma_rsp    in    dma_rsp_t       DMA client 0 response
============ ===== =============== ================================================

Operation
=========

Command
-------

The cycle after arm opens the region. Offset bits 7:0 and length bits 3:0 are
dropped, as the DMA drops them. The unit cuts the region at the window end
in the same way as the DMA, so it knows the number of beats the region holds.
busy is high from the cycle after arm through the cycle of done.

Gates
-----

A gate is taken when its first block reaches i_chk with
i_ctx.engine[ENG_STREAM].own set and the tag of the command, while the
command runs and fewer than gates gates have been taken (any number when
gates is zero). Every block of a taken gate is written from lane 0 to lane
count - 1. Lanes at or above count are written as zeros.

A beat is due two cycles after the block that completes it is on i_chk. The
last block of a gate completes a partial beat if one is being built, and its
trailer follows in the next cycle. A trailer is offered until the DMA takes
it. Word 0 of the trailer counts the data bits of the gate in the beats the
DMA has taken, the zero fill of a partial beat excluded.

Ends
====

The stream ends in one of the ways listed below. The first that occurs
decides the status.

=============================================== ============ ===========================
Event                                           Status       Trailer of the current gate
=============================================== ============ ===========================
Trailer of gate gates - 1 queued                DONE         Plain
A beat is due and the region has one place left TRUNCATED    Truncated flag, in that place
A trailer fills the region and gates remain     TRUNCATED    Plain, in the last place
A beat is due and the DMA ready is low          OVERRUN      Overrun flag
A beat is due while a trailer waits or leaves   OVERRUN      Overrun flag
A gate ends while the previous trailer waits    OVERRUN      Overrun flag
Abort in a gate                                 ABORTED      Abort flag
Abort between gates                             ABORTED      None
=============================================== ============ ===========================

A lost beat and every later bit of the command are dropped, and no further
gate is taken. The overrun trailer waits for the DMA like any other, so a
stalled port delays the end but loses nothing that was taken. At most one
trailer can wait behind another, because the second one always ends the
command.

An abort in cycle a drops the block that reached i_chk in cycle a - 1 and
every later block. When a gate is open, the bits packed before that block
are written as a last, zero-filled beat, subject to the rules above, and
then the abort trailer. An abort has no effect once one of the other ends
has occurred, or once the last block of gate gates - 1 has been packed. An
abort in the cycle of arm is not seen, because the unit is not yet busy.

After the last trailer has been taken, the unit closes the region, waits for
the DMA's done and pulses done. A DONE command whose region saw an error
response ends with BUS_ERROR, and flags bit 1 is set for every status.

Results
=======

The result words are listed below, as the record carries them.

====== =================== =================================================
Word   Content             Counted
====== =================== =================================================
59, 60 Bits written        Data bits of every beat the DMA took, 48 bits
61     Gates streamed      Gates taken, a gate cut short included
62     Beats written       Data beats and trailers the DMA took
63     Zero
====== =================== =================================================
