Store crossbar and interpolators (bs_sri)
=========================================

``bs_sri`` connects every engine to the stores it has claimed. Each engine has two
lanes: the orientation lane reads the scaled integral (SII) ring and the descriptor lane
reads the Haar ring of one store. A lane request names a store and a scaled-grid
position, and ``bs_sri`` sends the top-left grid point of the surrounding 2x2 block to
that store's read port, takes the four values back and interpolates them bilinearly.
Every lane accepts one request per clock and answers each request exactly
``SRI_LAT`` = ``STORE_RD_LAT`` + 7 = 11 cycles later, in request order. Nothing in
``bs_sri`` can stall.

Store selection
---------------

Store ``p = stream * NUM_SCALES + scale`` has one SII read port ``sii_rd[p]`` and one
Haar read port ``haar_rd[p]``. The claim table from ``bs_sched`` names the engine that
owns each store, and only that engine's lanes reach its ports: the request multiplexer
of port ``p`` is steered by ``claim.owner[stream][scale]`` while ``claim.valid`` is set.
The orientation lane of engine e may only use the SII port and the descriptor lane only
the Haar port, so the two lanes of one engine never meet on a port.

A request is *granted* when its store exists in the build (``stream < NUM_STREAMS``, and
``scale < 2`` when ``OCTAVE2_EN`` = 0) and is claimed by the requesting engine in the
cycle after the request. A request that is not granted never reaches a store and,
unless it is a constant read (next section), is answered with ``rsp_ok`` = 0. In legal
operation every other read is granted, and a checker asserts it.

Positions
---------

Lane positions are signed ``SMP_COORD_W`` = 24 bit values with ``SMP_FRAC_W`` = 12
fraction bits, in the scaled-grid coordinates of the store (frame-relative, grid point 0
is the first cell, one unit is 1/4096 cell). Grid point ``u`` holds the integral up to
pixel ``s0 * u + s0 - 1``, so a keypoint coordinate ``c`` in 12.4 maps to

``bs_to_grid(c, scale) = floor(256 * (c + 8) / s0) - 4096``

which is ``4096 * ((c / 16 + 0.5) / s0 - 1)`` floored. For example x = 100.0
(``c`` = 1600) at scale 0 (``s0`` = 2) gives 201728, which is 49.25 cells. ``bs_pkg``
computes it with a reciprocal constant per scale and no divide. Both engine units take a
point's position from this function.

The admission unit works out a point's window rows from ``bs_to_scaled``, the same
position floored to 1/256 cell, which equals ``bs_to_grid(c, scale) >>> 4``. The finer
lane position therefore changes none of the rows a point waits for.

Request fields
--------------

The lane position ``(req_u, req_v)`` is split into integer and fraction parts:

.. list-table::
   :header-rows: 1

   * - Value
     - Definition
   * - ``col``, ``row``
     - ``req_u >>> 12``, ``req_v >>> 12`` (floor)
   * - ``fu``, ``fv``
     - ``req_u[11:0]``, ``req_v[11:0]``, unsigned, 0 to 4095

The store is asked for the block with top-left grid point ``(row, col)`` and the
request's frame tag. Its answer ``rsp_data[r][c]`` holds grid point
``(row + r, col + c)``, and ``rsp_row_ok[r]`` tells whether row ``row + r`` was live.

Constant reads
--------------

Pixels outside the frame count as zero, so some blocks are known to be zero without a
read. These requests are answered with four zero values and ``rsp_ok`` = 1, and the
store port sees no request:

.. list-table::
   :header-rows: 1

   * - Lane
     - Block is zero when
     - Reason
   * - Orientation (SII)
     - ``row <= -2`` or ``col <= -2``
     - Both rows or both columns lie above or left of the frame, where the integral is 0
   * - Descriptor (Haar)
     - ``row <= -3`` or ``col <= -3``
     - The store keeps Haar responses down to margin row and column -1, and responses
       further out cover no pixel

Every other border case (the clamp column and row of the SII ring, the margins of the
Haar ring, rows past the frame's last row) is resolved by the store, so that
``bs_sri`` needs no frame geometry.

Orientation lane interpolation
------------------------------

The SII values are unsigned ``SII_W`` = 28 bit integrals. Let ``I00 = rsp_data[0][0]``,
``I01 = rsp_data[0][1]``, ``I10 = rsp_data[1][0]`` and ``I11 = rsp_data[1][1]``. The
response is the exact weighted sum, with no rounding, modulo 2\ :sup:`44`
(``SII_IW`` = 44):

``rsp_data = ((4096-fu)(4096-fv) I00 + fu (4096-fv) I01 + (4096-fu) fv I10 + fu fv I11) mod 2**44``

It is ``2**24`` times the interpolated integral. The hardware forms it in two steps,
first along the row (``t_r = (4096-fu) I_r0 + fu I_r1``) and then down the column
(``(4096-fv) t_0 + fv t_1``), each modulo 2\ :sup:`44`, which gives the same value.
Because a later linear combination of such values is only kept modulo 2\ :sup:`44`, a
consumer gets an exact result whenever its true value fits in 44 bits signed. The side-4
Haar response of the orientation unit needs at most 41 bits.

Descriptor lane interpolation
-----------------------------

Each Haar word from the store holds HaarX in bits 15:0 and HaarY in bits 31:16, both
signed 16 bit integers. Each component is interpolated on its own, with the weights
above, and the result keeps ``HAARI_FRAC_W = HAARI_W - HAAR_W`` = 8 fraction bits
(``HAARI_W`` = 24 bits signed). The rounding is half up at that position:

``t_r = (4096-fu) H_r0 + fu H_r1``, exact

``H = floor(((4096-fv) t_0 + fv t_1 + 2**15) / 2**16)``

``H`` is 256 times the interpolated Haar value. It lies between 256 times the smallest
and 256 times the largest of the four inputs, so it always fits in 24 bits signed
(-8388608 to 8388352). The response carries HaarX in ``rsp_data[23:0]`` and HaarY in
``rsp_data[47:24]``. For example ``fu = 2048``, ``fv = 0`` and inputs -3 and 0 give
``t_0 = -6144`` and ``H = floor((-6144 * 4096 + 32768) / 65536) = -384``, which is -1.5
exactly. With ``fu = 1365``, ``fv = 51`` and inputs 0 and 1 in the top row and 0 in the
bottom row, ``t_0 = 1365``, ``t_1 = 0`` and
``H = floor((4045 * 1365 + 32768) / 65536) = 84`` (0.328125 for the exact 0.329103).

We keep the fraction bits because rounding every sample to an integer would be the
largest error of the descriptor. In low-contrast windows the Haar values are a few
units, and an error of up to half a unit per sample moves many normalized components by
more than 2 LSB. Positions carry four bits more than ``H`` because a step of 1/256 cell,
or even 1/1024 cell, in the sample position still moves such components by several LSB,
while the rounding of ``H`` at 1/256 does not.

Response
--------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``rsp_valid``
     - ``req_valid`` of exactly ``SRI_LAT`` cycles before
   * - ``rsp_last``
     - ``req_last`` of that request
   * - ``rsp_ok``
     - 1 for a constant read. Otherwise 1 when the request was granted, the store
       answered and both ``rsp_row_ok`` bits are set
   * - ``rsp_data``
     - The interpolated value above. It is still computed when ``rsp_ok`` = 0 and must
       not be used then

Pipeline
--------

With the request in cycle t:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - t + 1
     - Lane request register: store index, ``row``, ``col``, fractions, constant flag
   * - t + 2
     - Port request register, multiplexed by the claim owner
   * - t + 2 + ``STORE_RD_LAT``
     - Store response
   * - t + 6
     - Lane data register, multiplexed by the store index of the request
   * - t + 7
     - Products along the row
   * - t + 8
     - Row sums
   * - t + 9
     - Products down the column, with the rounding half of the Haar lane
   * - t + 10
     - Column sum, and the response

A claim must therefore stay in place for the cycle after the last request to its store.
``bs_sched`` releases a claim only after the last response has returned, which is
later.

Reset
-----

Reset clears every valid bit of the lane and port pipelines, so no response and no store
request leaves ``bs_sri`` while ``rst_n`` is low or in the first ``SRI_LAT`` cycles
after it, except those of requests made after reset. The data registers are not reset.
