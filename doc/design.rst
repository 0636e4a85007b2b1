Balasore-SURF design
====================

This document explains how the block is put together and why. The interface seen by
software and the SoC is in the Balasore-SURF interface. The bit-exact behaviour of each
unit is given in its own unit specification.

Where the cycles go
-------------------

Everything runs on one 425 MHz clock, the same one that delivers pixels, so there is no
clock crossing inside the block. A camera at 1280 x 800 and 90 fps starts a line about
every 5,300 cycles and sends its 1,280 pixels in a burst at one per clock. The
front end takes every pixel when it arrives and never pushes back. Everything after
admission works on points, not pixels, and may fall behind, but only by dropping a
point with a reason.

.. list-table::
   :header-rows: 1

   * - Stage
     - Rate it must keep
     - Where it is set
   * - Ingress and integral
     - one pixel per clock per stream
     - the camera
   * - Detector
     - ``DET_LANES`` columns per clock, shared by the streams
     - the ingress contract
   * - Suppression and admission
     - one candidate per clock
     - the detector's output rate
   * - Engines
     - one descriptor every 640 cycles per engine, one every 214 across three
     - the requirements

Front end
---------

Each stream has its own ``bs_iig``, which turns pixels into an integral image. The
integral at a pixel is the integral to its left plus the column sum above it, and the
column sums live in a private two-port RAM of one row, so the integral recurrence never
competes with the detector for a memory port. The integral rows go into a line buffer
of masked two-port RAMs, three rows to a word, that only the detector reads, and the
same integral values stream on to the stream's multi-scaled store.

One ``bs_det`` serves all streams. It picks the next row whose filter window is
complete, in the order that protects the row whose window would be overwritten first,
and evaluates the box-filter Hessians of the six scales from the integral values. The
responses of each row go to ``bs_nms``, which keeps the two previous rows of every map
per stream and finds maxima over 3x3x3 neighbourhoods at the four middle scales. The
3x3 system of the sub-pixel fit is solved with a table-and-Newton reciprocal, one
candidate per clock.

Frame tokens travel with the data. A start-of-frame token carries the epoch of the
configuration the frame runs under, so a unit that is still working on the previous
frame keeps the old width, height and threshold until the token reaches it.

Multi-scaled store
------------------

The engines do not read pixels. They read each stream's ``bs_msr``, which keeps the
integral image sampled on a coarse grid for each detection scale (cell size 2, 3, 4
or 5 pixels) and, beside it, the side-2 Haar responses of that grid. Orientation reads
the integral ring, where a side-4 Haar response is a difference of interpolated
integrals. The descriptor reads the Haar ring and interpolates the responses
themselves. Both are interpolated bilinearly at the point's sub-pixel position, as in
SRI-SURF: A Better SURF Powered by Scaled-RAM Interpolator on FPGA, section III.

Each ring is split into four banks by row and column parity, so the 2x2 neighbourhood
of one bilinear sample is one read per bank. The integral ring keeps 42 rows and the
Haar ring 50. A slot carries a live flag and the frame tag of its row, and a read of a row that is
not live in its slot returns no data and marks the sample as lost, so a retired row can
never be read.

Admission and dispatch
----------------------

Each stream's ``bs_adm`` caps the points per grid cell and per frame and queues them
in four FIFOs, one per scale. Candidates of one scale arrive in raster order, so each
FIFO is also in deadline order. The threshold of the next frame is moved towards the
stream's ``MIN_PTS`` by an integral controller on the admitted count.

``bs_sched`` hands queued points to the engines. A store has one read port, so one
engine at a time may hold the claim on a (stream, scale), and a point is only
dispatched when its whole window is in the store and can still be read before its top
row is retired. Across streams the share of engine time follows the weights, and a
stream that has nothing ready gives its share to the others without saving credit.

Engines and writer
------------------

An engine is ``bs_ori``, ``bs_desc`` and ``bs_norm`` in a row. The orientation unit
reads 225 interpolated integrals, forms 109 Gaussian-weighted Haar responses and finds
the dominant direction with a sliding pi/3 sector. The descriptor unit reads 576
interpolated Haar pairs on the rotated grid, one per clock, and accumulates the 64
sums. Orientation of one point overlaps the descriptor of the previous one, so an
engine's interval is set by the descriptor's 576 reads. ``bs_norm`` normalizes the
sums to int16 and assembles the record.

``bs_wr`` buffers four records per engine, which covers a point in each engine stage
and one leaving, and writes them by weighted round robin over the streams into their
rings with one 128-bit AXI4 manager. Every burst is checked against the stream's
address window before it is issued.

Memories
--------

Every array over 4,096 bits sits behind ``bs_ram_1rw`` or ``bs_ram_1r1w``. In the
layout flow the wrappers build each array from the PDK's fakeram macros, picking the
macro shape with the smallest total area. The matcher's entry, head and order RAMs use
``bs_ram_1r1w_late``, which has the ports and timing of ``bs_ram_1r1w`` but registers
the enables and write data and lets the inner wrapper register the addresses once per
group of macros.

``bs_ram_1rw`` and ``bs_ram_1r1w`` return read data ``RD_LAT`` cycles (1 or 2) after the
read enable and hold it until the next read. A write cycle of ``bs_ram_1rw`` performs no
read, and a read of ``bs_ram_1r1w`` at the address written in the same cycle returns the
old data. The macro builds behind them (``bs_ram_1rw_macro``, ``bs_ram_1r1w_macro``) read
in one cycle, and the wrapper adds the output register for ``RD_LAT`` = 2.
