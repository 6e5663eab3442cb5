=============
DMA Unit Note
=============

.. sectnum::

Design
======

wgx_dma serves five clients, each in its own window. A data client (stream,
capture, histogram, averager) opens a region, sends 16-byte beats in address
order and closes the region. The record client sends 16-beat records into the
record ring. Beats wait in a client buffer until a whole burst is present,
then the arbiter issues the burst, stream first and the others round robin.
The buffers are listed below.

============ ========= ===================================================
Client       Beats     Storage
============ ========= ===================================================
Stream       128       1R1W SRAM through wgx_ram_1r1w (two macros)
Capture      32        Flops
Histogram    16        Flops
Averager     16        Flops
Record       16        Flops
============ ========= ===================================================

Client Protocol
===============

The interface specification leaves the behaviour below to the unit.

- After an open, ready is low for one cycle while the region limits are
  computed. A region is cut at its window end, and an offset past the window
  gives an empty region. Offset bits 7:0 and length bits 3:0 are ignored. An
  open and a close in the same cycle form an empty region that is already
  closed.
- A data client's done is high in the cycle after the last B handshake of its
  region. The address stage takes one idle cycle between bursts.
- A data client's bytes and error hold from its done until its next open,
  which clears both. The dispatcher reads them for the command's record.
- A discard closes a data region for a client that was aborted. No burst of
  that region is granted from the cycle of the discard on, so only bursts
  granted earlier are written. The beats that no granted burst holds are
  dropped from the client buffer, one a cycle, after the beats of the granted
  bursts have left it. done follows the last write response and the last
  dropped beat, and bytes counts the beats written.
- The record client's ready waits for ring space only before the first beat
  of a record, because the record's own first beat already counts against the
  ring. o_ring_full follows the fill level two cycles late and is high out of
  reset, so the first record beat is taken from about the third cycle after
  reset.
- For the record client, error is the error of that record's burst and is
  valid with done. bytes counts record bytes since reset, and full equals
  o_ring_full.
- o_axi_bready follows i_rst_n. awvalid, wvalid and every client ready are
  low in reset. A B response with nothing outstanding is ignored.
