====================
Histogram Unit Note
====================

.. sectnum::

Design
======

wgx_histo counts the samples of one source into 256 bins over the gates of
its command, then writes the bins through DMA client 2. Each of the eight
lanes has its own bin memory and its own read-modify-write pipeline, so
every lane takes one sample in every cycle. At readout the lanes are summed
bin by bin. The Histogram section of the Wigtonix-DSA Instance Interface
defines the bins and the sources. This note records what that section
leaves to the unit.

The unit has the ports below.

================ ===== =============== ============================================
Port             Dir   Type            Description
================ ===== =============== ============================================
i_clk            in    logic           Clock
i_rst_n          in    logic           Synchronous reset, active low
i_ctx            in    gate_ctx_t      Gate context, own and tag of ENG_HISTO
i_det_ctx        in    gate_ctx_t      Gate context at the detector output, for
                                       the error source
i_sample_valid   in    logic           ADC samples valid
i_sample         in    adc_t x 8       ADC samples
i_read_gate      in    logic           Read gate
i_fe             in    fvec_t          Front-end output
i_rblk           in    rblk_t          Repacked T-samples (main stream)
i_yblk           in    yblk_t          Equalizer output
i_err            in    eblk_t          Equalizer error blocks
i_cmd            in    eng_cmd_t       Arm, abort, tag and descriptor
o_rsp            out   eng_rsp_t       Busy, done, status, flags and result
o_dma_req        out   dma_req_t       DMA client 2 request
i_dma_rsp        in    dma_rsp_t       DMA client 2 response
================ ===== =============== ============================================

The parameter BIN_W (32) sets the width of a lane's bins. A narrower value
serves the unit test of saturation. The bins written to memory are then
min(count, 2^BIN_W - 1) in 32-bit words.

Sources
=======

The unit reads the source of its command only. For each source it finds the
start and the end of a gate and the samples in between, as the table shows.

======= ======================== ======================== ==========================
Source  Gate start               Gate end                 Samples
======= ======================== ======================== ==========================
ADC     i_read_gate rises        i_read_gate falls        Eight lanes of each cycle
                                                          with i_sample_valid
FE      i_fe.start               i_fe.gate falls          Eight lanes of each cycle
                                                          with valid and gate
2, 3, 4 Block marked first       Block marked last        Lanes 0 to count - 1
======= ======================== ======================== ==========================

The ADC inputs are delayed by two cycles before they are used, so the first
sample of a gate meets the gate context that the dispatcher presents two
cycles after the gate rises. A gate that is high when reset ends is ignored
until i_read_gate has been seen low. The other sources reach the unit after
their context is presented.

A gate is taken when it starts with engine[ENG_HISTO].own set and the tag
of the command, and fewer than gates gates have been taken. The context is
read in the cycle the start reaches the unit (for ADC samples, the cycle the
delayed start does). The error source reads i_det_ctx, because its blocks
come after the detector, where i_ctx can already belong to a later gate.

Counting
========

Every lane keeps its 256 bins as 128 rows of two bins in a 1R1W memory
through wgx_ram_1r1w, which maps a lane of 32-bit bins onto one
fakeregfile_128x64 macro. The pipeline below counts one sample a lane and a
cycle.

======= ===========================================================
Cycle   Work
======= ===========================================================
1       Source selected and registered, context own and tag
2       Bin = clamp((s >>> shift) + offset, 0, 255)
3       Row read
4       Row from the memory or from a write in flight, bin + 1
5       Row written back
======= ===========================================================

A row read in cycle 3 does not yet show the writes of the two samples before
it, so the newer of those writes that hits the same row replaces the memory
word. The increment holds
at 2^BIN_W - 1.

Clear
-----

Each lane keeps one flag a row that is cleared at reset and in the cycle
after arm. A row whose flag is clear reads as zero, and every write stores
the whole row and sets its flag. The bins are therefore clear from the first
cycle of every command without a sweep, after an abort or a reset as well.

Readout
=======

Once the end of the last gate has passed the pipeline, four cycles after it
reaches the unit, the unit reads the rows in order,
one row of all eight lanes a cycle. A three-stage adder tree sums the lanes
and saturates at 2^BIN_W - 1. Two rows form a beat, bin 4k + j in bits 32j +
31 to 32j of beat k. The beats wait in a FIFO of four, and a pair of rows is
read only when its beat has a place there, so DMA backpressure stops the
reads without losing a sum.

The region is opened in the cycle after arm and closed after the DMA has
taken the 64th beat. done follows the DMA's done by one cycle. A DONE
command whose region saw an error response ends with BUS_ERROR, and flags
bit 1 is set for every status. busy is high from the cycle after arm through
the cycle of done.

Abort
=====

An abort in cycle a ends counting with the samples that were at the source
inputs up to cycle a - 1, or up to cycle a - 3 for ADC samples. During the
readout it stops the reads and drops the beats still in the FIFO. Beats the
DMA has already taken are written, because the DMA cannot withdraw them.
The region is then closed, and the command ends with ABORTED. An abort after
the DMA has taken the 64th beat has no effect.

Results
=======

The result words are listed below, as the record carries them.

====== =================== =================================================
Word   Content             Counted
====== =================== =================================================
59, 60 Samples counted     Samples of the gates taken, 48 bits
61     Gates counted       Gates taken, a gate cut by an abort included
62, 63 Zero
====== =================== =================================================
