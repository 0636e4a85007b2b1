Balasore-SURF interface
=======================

Balasore-SURF takes four monochrome camera streams on AXI4-Stream ports, finds SURF
keypoints in each, and writes one 144-byte record per keypoint into a ring in memory
owned by that stream. Where software enables it, the block also matches every record
against the keypoints of the stream's previous frame and writes a 16-byte match entry
into a second ring of the stream. Software configures it over APB4 and is told of progress by one
interrupt per stream. Everything runs on one clock, ``clk``, which the image signal
processor also uses to deliver pixels.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 425 MHz target
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes, honoured on read-write registers
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response
   * - ``s_axis_tvalid[k]``, ``s_axis_tready[k]``
     - in, out
     - 1 per stream
     - Pixel handshake of stream k
   * - ``s_axis_tdata``
     - in
     - 8 per stream
     - Pixel of stream k in bits ``8k+7:8k``
   * - ``s_axis_tuser[k]``
     - in
     - 1 per stream
     - Start of frame, on the first pixel of a frame
   * - ``s_axis_tlast[k]``
     - in
     - 1 per stream
     - End of line, on the last pixel of each line
   * - ``m_axi_aw*``
     - out/in
     - AXI4
     - Write address: ``awid`` (``AXI_ID_W``), ``awaddr`` (``AXI_ADDR_W``), ``awlen``,
       ``awsize`` (always 4), ``awburst`` (always INCR), ``awlock`` (0), ``awcache``
       (``0011``), ``awprot`` (``000``), ``awqos`` (0)
   * - ``m_axi_w*``
     - out/in
     - AXI4
     - Write data, 128 bits, ``wstrb`` all ones
   * - ``m_axi_b*``
     - in/out
     - AXI4
     - Write response
   * - ``irq[k]``
     - out
     - 1 per stream
     - Level interrupt of stream k

Port timing
~~~~~~~~~~~

Every port is timed against ``clk`` as it reaches the flops on both sides of the port,
which the integrator places on the same balanced clock tree as the block. The block is
signed off with these budgets outside its ports, and the integrator must meet them:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Budget
   * - Data inputs, maximum delay
     - 30 % of the period (706 ps at 425 MHz) from the clock edge to the port
   * - Data outputs, maximum delay
     - 30 % of the period from the port to the capturing flop, setup included
   * - ``rst_n``, maximum delay
     - 10 % of the period (235 ps)
   * - Every input and output, minimum delay
     - 20 ps
   * - Drive of every input but ``clk``
     - No weaker than a ``BUFx2_ASAP7_75t_R`` output
   * - Load on every output
     - At most 10 fF (one ``BUFx2_ASAP7_75t_R`` input and about 55 um of signal wire)

A longer wire at a port must be repeated within the budget.

Pixel ingress
-------------

Each stream takes one pixel per beat. ``s_axis_tready`` is high whenever the block is
out of reset, so the camera never waits. ``tuser`` marks the first pixel of a frame and
``tlast`` the last pixel of every line. A stream that is not enabled, or whose frame has
been ended by an error, accepts and discards its pixels until the next ``tuser``.

Software must keep each enabled stream inside the ingress contract:

- consecutive line starts of stream k are at least ``LINE_PERIOD`` cycles apart, and
  ``LINE_PERIOD`` is at least the width,
- the first line of a frame starts at least ``2 * LINE_PERIOD`` cycles after the last
  line of the previous frame started, so the vertical blanking is at least one line,
- a frame has at least 32 lines,
- the enabled streams stay within the detector's capacity.

The detector's capacity is met when

``sum over enabled streams of ROW_CYCLES(WIDTH) / LINE_PERIOD <= 1``

``6 * LINE_PERIOD >= WIDTH + ROW_CYCLES(widest enabled WIDTH) + ROW_CYCLES(WIDTH) + 24``
for every enabled stream

with ``ROW_CYCLES(W) = ceil(W / DET_LANES) + 16`` at ``DET_LANES`` = 2 and
``ceil(W / DET_LANES) + 29`` at ``DET_LANES`` = 1. For example, four 1280-pixel streams at
two lanes reach the capacity at ``LINE_PERIOD`` = 2,624 cycles (4 x 656 / 2,624 = 1). At
1280x800 and 90 fps the line period is about 5,300 cycles, half of that.

Within this contract no admitted point is lost to a retired store row (``ROW_LOST``):
the dispatch deadline check holds down to the capacity, the one-line blanking and the
32-line frame. A point that the engines cannot serve in time is dropped before dispatch
as ``DEADLINE``.

A line that starts early is still accepted and counted as a timing error. Lines and
frames are checked against the active ``WIDTH`` and ``HEIGHT``:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Line longer than ``WIDTH``
     - Extra pixels are discarded, ingress error counted
   * - Line shorter than ``WIDTH``
     - The frame ends after the previous line, ingress error counted
   * - ``tuser`` before ``HEIGHT`` lines
     - The frame ends, ingress error counted, and the new frame starts
   * - More than ``HEIGHT`` lines
     - Extra lines are discarded until ``tuser``, ingress error counted

A frame that ends early is processed as a frame of the lines received. At each scale the
store keeps the lines up to the last complete line y for which y + 1 is a multiple of
the cell size (2 to 5). A point whose window reaches below that line is dropped as
``ROW_LOST``, and so can be a point that went out less than three row periods (three
times the cell size in line periods) ahead of its deadline when the frame ended. When a
narrow next frame starts while the cut frame's last row is replayed, its first Haar rows
are held and then written in a burst, and the bound is five row periods instead of
three.

Frames that end early can follow each other faster than the store finishes them. At each
cell size the store replays the last kept row of a cut frame, which takes about
``WIDTH`` / cell size cycles, and up to four frame ends can wait for it. When four wait,
or the rows held for the replay fill the store's queue (frames of fewer than 32 lines can
do that), the running replay stops and no replay starts while that lasts. The points of
a frame that is not replayed are dropped as ``ROW_LOST`` where their window reaches its
last kept row. A frame end that comes while four wait makes the newest waiting frame
close at once in the same way. A frame that starts while four frame ends wait at a cell
size is refused at that cell size (the store specification gives the exact count, Full
queue, Refused frames). Nothing of it is stored there, and its points of that cell size
are dropped as ``ROW_LOST``. Other cell sizes store it as usual, and so does every cell
size for a frame that starts once fewer than four ends wait. Every frame is still done once its points are emitted or
dropped, and it raises ``FRAME_DONE`` and counts in ``STAT_FRAMES`` and the drop counters
like any frame that ends early. For example, when three frames of a few pixels and a
64-pixel frame cut at its line 6 all end while a 1280-pixel frame is replayed, and one
more frame of a few pixels ends right after them, every frame is closed and the 64-pixel
frame's points are dropped as ``ROW_LOST``.

Frames that end early also fill the detector's token queue, which has four places per
stream, because a frame's end token waits there until the detector has started the last
of the frame's rows. A frame is therefore refused when its ``tuser`` beat comes while
three or more of the stream's frame tokens wait for the detector or are on their way to
it (a disabled frame that sends an epoch-only token needs only one free place). The
front-end specification gives the exact count (Ingress, Detector token places). A refused frame is discarded like a ``tuser``
beat that is followed at once by another. It counts one ingress error in
``STAT_INGRESS_ERR``, gets no frame number, raises no ``FRAME_DONE`` and does not count in
``STAT_FRAMES``, and its beats up to the next ``tuser`` are discarded without further
errors. An arm pending at its ``tuser`` beat is still taken, so the epoch moves there.
Every frame that is not refused is closed like any other.

Inside the ingress contract no frame is refused, since every frame start then finds at
most the previous frame's end token in the queue. For example, a 1280-pixel frame cut at
line 60 leaves the detector 15 rows, about 10,000 cycles at two lanes. The first frame of
a few beats that starts during those rows is taken, and every further one that starts
before they are done is refused. The end places of the store can still fill, with frames
cut before their 21st line, which leave the detector no rows to wait for.

Configuration and epochs
------------------------

Stream settings are written into a shadow set and take effect when software writes
``ARM`` and the stream then starts a frame. The active set changes at that start of
frame for ingress, detection and admission, whose later stages follow the frame in
order. The output settings (ring, window, weight and the match settings and match ring)
change only once every point of the older settings has been written or dropped and every
match entry of the older settings has been written or dropped. An ``ARM`` written while the previous
change is still draining is taken at a later start of frame. Each change starts a new
epoch, which ``EPOCH`` reports. The record ring and the match ring each have a ring epoch
of their own, which advances only at a change of the output settings that moves that ring
or changes its size (Register map).

Every candidate of a frame is compared with one detection threshold. It is ``TH_INIT`` of
the active set when the frame starts a new epoch, and otherwise the threshold loop's
result at the end of the frame before it (admission unit specification, section
Threshold loop).

To stop a stream, software arms a set with ``ENABLE`` = 0. The frame that takes the arm and
the frames after it are discarded, and the output epoch follows once the points of the
older settings have been written or dropped. To start the stream again, software arms a
set with ``ENABLE`` = 1, and the next start of frame after that drain takes it.

Record output
-------------

Each record is written with one AXI4 burst of nine beats, or two bursts when its 144
bytes cross a 4 KB boundary. The AXI ID is the stream number. Slot i of a ring is at
``RING_BASE + 144 * i``. The producer index advances, in ring order, when every
response of the record has returned OKAY. A record whose bursts would leave the
stream's window ``[WIN_BASE, WIN_LIMIT)`` is not written and is dropped as
``WINDOW``. Both bounds are full byte addresses and are compared as written. Every
burst starts and ends on a 16-byte boundary, so a ``WIN_BASE`` of ``0x1008`` admits
records from ``0x1010`` on, and a ``WIN_LIMIT`` of ``0x20A8`` admits records that end by
``0x20A0``. An error response stops the stream's output until the stream is armed
again, and the stream's later records are dropped as ``BUS_ERROR``. While no burst waits
to be sent, ``m_axi_awid``, ``m_axi_awaddr`` and ``m_axi_awlen`` are 0, and while no
beat waits, ``m_axi_wlast`` is 0, so these outputs are known from the first cycle after
reset on. ``m_axi_wdata`` is not defined while ``m_axi_wvalid`` is low.

Ring indices count records modulo 2N, where N is ``RING_SIZE``, not modulo 65536
(unless N is 32768). The ring is full when its fill level, the producer index minus the
consumer index modulo 2N, equals N. For example, with N = 100, a producer index of 30
and a consumer index of 130 give a fill level of 100, and the ring is full. A stream
whose ring is full keeps its points queued until they can no longer meet their
deadline, and then drops them as ``RING_FULL``. Other streams are not affected.

Reset and HALT
--------------

``rst_n`` is synchronous and resets the whole block. While it is low, ``pready``,
``s_axis_tready``, ``m_axi_awvalid`` and ``m_axi_wvalid`` are low and ``m_axi_bready``
is low. A frame in progress is lost, and ingress waits for the next ``tuser``. AXI4 has
no way to abandon a burst, so a reset while bursts are outstanding is legal only
together with a reset of the interconnect. To reset the block alone, software sets
``CTRL.HALT``: dispatch stops, the points in the engines finish, every accepted burst
completes with all its beats and responses, the running match query finishes and its
entry is written, and ``STATUS.IDLE`` reads 1. Records that wait for room in their ring
or for the matcher are dropped as ``RING_FULL``. The block may then be reset alone.
Match queries that ``HALT`` held, or that wait for their previous frame, do not keep
``IDLE`` low, and the reset loses them. The first cycle after reset ends accepts APB accesses and pixels.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_STREAMS``
     - 4
     - Camera streams, 1 to 4
   * - ``NUM_ENGINES``
     - 3
     - Orientation and descriptor engines, 1 to 4
   * - ``MAX_WIDTH``, ``MAX_HEIGHT``
     - 1280, 800
     - Largest frame
   * - ``ORIENT_EN``
     - 1
     - 0 builds upright-only engines without orientation units
   * - ``OCTAVE2_EN``
     - 1
     - 0 leaves out the second octave: only scale indices 0 and 1 are detected, and
       the stores of cell sizes 4 and 5 are not built
   * - ``DET_LANES``
     - 2
     - Detector output columns per clock, 1 or 2
   * - ``QUEUE_DEPTH``
     - 64
     - Admission queue entries per stream and scale. A point waits in its queue until
       the lower edge of its descriptor window is stored, about 38 lines after detection
       at cell size 2, so the queue must hold that many lines of one scale's points.
   * - ``AXI_ADDR_W``, ``AXI_ID_W``
     - 40, 2
     - AXI address and ID widths
   * - ``MATCH_PTS``
     - 2560
     - Keypoints of one frame that the matcher stores per stream, 16 to 4096. The layout
       build uses 256.

Register map
------------

The register file is 32 bits wide. Global registers sit at offset ``0x000`` and the
registers of stream k at ``0x100 * (k + 1)``. An access to an address that maps no
register completes with ``pslverr`` asserted and reads zero. A write to a read-only
register is ignored and completes with ``pslverr`` asserted. Every register resets to zero
except the identity and parameter registers, ``WEIGHT`` (1) and ``GRID`` (``0x0101``).

Global registers:

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 58

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x42535246``
   * - ``0x004``
     - ``VERSION``
     - RO
     - [31:16] major version, [15:0] minor version. Reads ``0x00010001`` (release 1.1).
   * - ``0x008``
     - ``PARAM0``
     - RO
     - [3:0] ``NUM_STREAMS``, [7:4] ``NUM_ENGINES``, [8] ``ORIENT_EN``, [9]
       ``OCTAVE2_EN``, [11:10] ``DET_LANES``, [23:16] ``QUEUE_DEPTH``
   * - ``0x00C``
     - ``PARAM1``
     - RO
     - [15:0] ``MAX_WIDTH``, [31:16] ``MAX_HEIGHT``
   * - ``0x01C``
     - ``PARAM2``
     - RO
     - [15:0] ``MATCH_PTS``
   * - ``0x010``
     - ``CTRL``
     - RW
     - [0] ``HALT``
   * - ``0x014``
     - ``STATUS``
     - RO
     - [0] ``IDLE``
   * - ``0x018``
     - ``CYCLES``
     - RO
     - Free-running cycle count. Reading it takes a snapshot of ``ENG_BUSY``.
   * - ``0x020 + 4e``
     - ``ENG_BUSY[e]``
     - RO
     - Busy cycles of engine e at the last ``CYCLES`` read

Stream registers, at offset ``0x100 * (k + 1)`` plus:

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 58

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x00``
     - ``CFG``
     - RW shadow
     - [0] ``ENABLE``, [1] ``UPRIGHT``
   * - ``0x04``
     - ``SIZE``
     - RW shadow
     - [11:0] ``WIDTH``, [27:16] ``HEIGHT``
   * - ``0x08``
     - ``LINE_PERIOD``
     - RW shadow
     - [15:0] smallest number of cycles between two line starts
   * - ``0x0C``
     - ``WEIGHT``
     - RW shadow
     - [7:0] dispatch weight, 1 to 255
   * - ``0x10``
     - ``PTS``
     - RW shadow
     - [15:0] ``MIN_PTS``, [31:16] ``MAX_PTS``
   * - ``0x14``
     - ``GRID``
     - RW shadow
     - [4:0] ``GRID_X``, [12:8] ``GRID_Y``, each 1 to 16
   * - ``0x18``
     - ``TH_INIT``
     - RW shadow
     - Threshold of the first frame after the settings take effect
   * - ``0x1C``
     - ``TH_MIN``
     - RW shadow
     - Lower bound of the threshold loop
   * - ``0x20``
     - ``TH_MAX``
     - RW shadow
     - Upper bound of the threshold loop
   * - ``0x24``
     - ``TH_GAIN``
     - RW shadow
     - [4:0] right shift of the threshold loop
   * - ``0x28``, ``0x2C``
     - ``RING_BASE_LO``, ``_HI``
     - RW shadow
     - Ring base address, bits 31:4 and 39:32 (bits 3:0 read zero)
   * - ``0x30``
     - ``RING_SIZE``
     - RW shadow
     - [15:0] ring size N in records, 2 to 32768
   * - ``0x34``
     - ``RING_THRESH``
     - RW shadow
     - [15:0] fill level that raises the ring threshold interrupt, 0 for never
   * - ``0x38``, ``0x3C``
     - ``WIN_BASE_LO``, ``_HI``
     - RW shadow
     - First byte address the stream may write, bits 31:0 and 39:32 (every bit of
       ``_LO`` is writable, bits 31:8 of ``_HI`` read zero)
   * - ``0x40``, ``0x44``
     - ``WIN_LIMIT_LO``, ``_HI``
     - RW shadow
     - First byte address past the stream's window, laid out as ``WIN_BASE``
   * - ``0x48``
     - ``ARM``
     - RW
     - Write [0] = 1 to arm the shadow set. Reads [0] armed and not yet taken.
   * - ``0x4C``
     - ``EPOCH``
     - RO
     - [1:0] epoch of the frame being ingested, [9:8] epoch of the output settings
   * - ``0x50``
     - ``RING_PROD``
     - RO
     - [15:0] producer index, [17:16] ring epoch
   * - ``0x54``
     - ``RING_CONS``
     - RW
     - [15:0] consumer index, [17:16] ring epoch the write is meant for. Reads the
       consumer index in use and the ring epoch.
   * - ``0x58``
     - ``RING_STATUS``
     - RO
     - [16:0] fill level, [24] full, [25] output halted by a bus error
   * - ``0x5C``
     - ``RING_FINAL``
     - RO
     - [15:0] last producer index of the previous ring, [17:16] that ring's epoch
   * - ``0x60``
     - ``IRQ_STATUS``
     - W1C
     - [0] ``FRAME_DONE``, [1] ``RING_THRESH``, [2] ``ERROR``, [3] ``MATCH_DONE``
   * - ``0x64``
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS``
   * - ``0x68``
     - ``ERR_STATUS``
     - W1C
     - [0] ingress line or frame error, [1] line period violated, [2] detector
       overrun, [3] address window violated by a record or a match entry, [4] bus error
       response to a record or a match entry
   * - ``0x6C``
     - ``THRESHOLD``
     - RO
     - Current value of the threshold loop. It is the threshold of the frame being
       admitted and, from the end of a frame, the loop's result for the next frame. A
       frame that starts a new epoch replaces it with ``TH_INIT`` when it reaches
       admission.
   * - ``0x7C``
     - ``STAT_CLEAR``
     - WO
     - Write [0] = 1 to clear the statistics of the stream, the match statistics
       included. A read returns zero and completes without ``pslverr``.
   * - ``0x80``
     - ``STAT_CANDIDATES``
     - RO
     - Candidates from suppression. Reading it snapshots ``0x84`` to ``0xC0`` and
       ``0xE4`` to ``0xF8``.
   * - ``0x84``
     - ``STAT_ADMITTED``
     - RO
     - Points admitted to the queues
   * - ``0x88``, ``0x8C``, ``0x90``
     - ``STAT_REJ_CELL``, ``_FRAME``, ``_QUEUE``
     - RO
     - Candidates rejected by the cell cap, the frame cap and a full queue
   * - ``0x94``
     - ``STAT_EMITTED``
     - RO
     - Records written and acknowledged
   * - ``0x98`` to ``0xAC``
     - ``STAT_DROP_*``
     - RO
     - Admitted points dropped for ``DEADLINE``, ``RING_FULL``, ``ROW_LOST``,
       ``STALE``, ``WINDOW`` and ``BUS_ERROR``, in that order
   * - ``0xB0``
     - ``STAT_RING_FULL``
     - RO
     - Times the ring became full
   * - ``0xB4``, ``0xB8``, ``0xBC``
     - ``STAT_INGRESS_ERR``, ``_TIMING_ERR``, ``_OVERRUN_ERR``
     - RO
     - Ingress errors, line period violations, detector overruns
   * - ``0xC0``
     - ``STAT_FRAMES``
     - RO
     - Frames done
   * - ``0xC4``
     - ``MATCH_CFG``
     - RW shadow
     - [0] ``MATCH_EN``, [1] ``SIGN``, [6:4] ``BUCKET_SHIFT`` k, 5 to 7, [15:8] ``RADIUS``
       R in pixels, 1 to 2\ :sup:`k`, [23:16] ``VISIT_MAX``, 1 to 128, [31:24] ``RATIO``.
       A field written outside its range is stored as the nearest value in range, and
       ``RADIUS`` above 2\ :sup:`k` is taken as 2\ :sup:`k` when the settings take effect.
   * - ``0xC8``, ``0xCC``
     - ``MATCH_BASE_LO``, ``_HI``
     - RW shadow
     - Match ring base address, bits 31:4 and 39:32 (bits 3:0 read zero)
   * - ``0xD0``
     - ``MATCH_SIZE``
     - RW shadow
     - [15:0] match ring size M in entries, 2 to 32768
   * - ``0xD4``
     - ``MATCH_PROD``
     - RO
     - [15:0] match producer index, [17:16] match ring epoch
   * - ``0xD8``
     - ``MATCH_CONS``
     - RW
     - [15:0] match consumer index, [17:16] match ring epoch the write is meant for.
       Reads the consumer index in use and the match ring epoch.
   * - ``0xDC``
     - ``MATCH_STATUS``
     - RO
     - [16:0] fill level, [24] full
   * - ``0xE4``
     - ``STAT_MATCH_ENTRIES``
     - RO
     - Match entries written and acknowledged
   * - ``0xE8``
     - ``STAT_MATCH_FOUND``
     - RO
     - Match entries written with ``FOUND`` set
   * - ``0xEC``
     - ``STAT_MATCH_NOT_STORED``
     - RO
     - Committed records that the matcher did not store and that got no entry
   * - ``0xF0``, ``0xF4``, ``0xF8``
     - ``STAT_MATCH_DROP_FULL``, ``_WINDOW``, ``_BUS``
     - RO
     - Match entries dropped because the match ring was full, because the entry was
       outside the window, and because the stream's output was halted by a bus error
       (the entry that got the error response included)

Ring indices count records modulo 2N, and index i is stored at ``RING_BASE + (i mod N) *
144``. The fill level is the producer index minus the consumer index, modulo 2N, and the
ring is full at N. The producer index advances when a record's write responses are all
OKAY, and frame done of a frame is raised only after its last record is counted. When a
re-arm takes new output settings with the same ring base and size, the indices keep
running. When the ring moves or changes size, both indices restart at 0, the ring epoch
advances by one (modulo 4), and ``RING_FINAL`` keeps the old ring's last producer index and
epoch. A ``RING_CONS`` write whose epoch is not the current ring epoch is ignored.

The ring epoch counts ring changes, not arms. It is 0 after reset, so the first ring gets
epoch 1, and an arm that keeps the ring keeps its epoch. Two successive rings of a stream
therefore never share an epoch, whatever the output epoch does. For example, arm 1 places
ring A with ring epoch 1, arms 2 to 4 keep A, and arm 5 moves the ring to B. The output
epoch is back at 1, but B gets ring epoch 2, and a ``RING_CONS`` write of A's epoch made
after the move is ignored. Because the field has two bits, a consumer write must not be
held back across four ring changes.

Requests that meet
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same cycle
     - Outcome
   * - ``RING_CONS`` write and producer advance
     - Both are kept, and the order is free. The fill level uses both two cycles later.
   * - ``RING_CONS`` write and a ring switch
     - The write is taken only if its epoch equals the ring epoch after the switch. A
       write of the old epoch is dropped when the ring changes, because the new ring's
       epoch differs from the old one, and kept when it does not.
   * - ``ARM`` write and a start of frame taking an earlier arm
     - The earlier arm is taken, and the new write leaves the stream armed for the next
       start of frame.
   * - ``ARM`` write and a start of frame with the stream not armed
     - The start of frame does not see the arm, which is taken at the next start of frame.
   * - Shadow register write and the copy into the active bank
     - The bank gets the value from before the write, and the shadow keeps the new value.
   * - W1C write and a new event on the same bit
     - The bit stays set.
   * - ``MATCH_CONS`` write and a match producer advance
     - Both are kept, and the order is free. The fill level uses both two cycles later.
   * - ``MATCH_CONS`` write and a match ring switch
     - As for ``RING_CONS``: the write is taken only if its epoch equals the match ring
       epoch after the switch.
   * - A match entry and a record of one stream both ready to issue
     - Records and entries take turns, so neither waits for more than one burst of the
       other. Their order on AW, W and B is free, and each ring's producer index follows
       its own ring order.
   * - ``STAT_CLEAR`` and match entry events
     - As for the other counters: events up to the cycle before the access phase are
       cleared, events from the access phase on are counted.
   * - The last insert of frame n - 1 and a query of frame n on the same bucket
     - The query sees the insert. A query of frame n starts only after frame n - 1 is
       complete for matching, which comes after its last insert has landed.
   * - ``STAT_CANDIDATES`` read and counter events
     - A read with its setup phase in cycle s returns, and snapshots, every event up to
       cycle s - 2. Every later event is counted and shows in the next snapshot.
   * - ``STAT_CLEAR`` and counter events
     - Events up to the cycle before the access phase are cleared. Events from the access
       phase on are counted.
   * - ``HALT`` write and a dispatch or query start in the same cycle
     - The point or query starts, because ``HALT`` stops dispatch and queries from the
       cycle after the access phase. It counts as running from its start, so a
       ``STATUS`` read with its setup phase in the next cycle returns ``IDLE`` = 0, and
       ``IDLE`` reads 1 only after its record or entry has been written or dropped. Once
       ``IDLE`` reads 1 with ``HALT`` set, it stays 1 and nothing starts on AXI until
       ``HALT`` is cleared.
   * - Register access during reset exit
     - ``pready`` is low in the first cycle after ``rst_n`` rises, so a transfer whose
       access phase falls there waits one cycle. No register changes while ``rst_n`` is
       low.

Record layout
-------------

Every record is 144 bytes, nine 128-bit beats, little endian. Beat 0 is the header.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Format
   * - 0 to 1
     - x
     - unsigned 12.4 pixels, pixel centres at integers
   * - 2 to 3
     - y
     - unsigned 12.4 pixels
   * - 4
     - scale code
     - [1:0] scale index: 0 to 3 for the detection scales 2.0, 2.8, 3.6 and 5.2
       (stores with cell size 2, 3, 4 and 5)
   * - 5
     - flags
     - [0] sign of the Laplacian, [1] upright
   * - 6 to 7
     - angle
     - unsigned, units of 2 pi / 65536, from +x turning towards +y (down the rows)
   * - 8 to 11
     - response
     - Hessian response
   * - 12 to 13
     - frame number
     - frames of the stream counted from reset, modulo 65536
   * - 14 to 15
     - sigma
     - refined scale, unsigned 8.8
   * - 16 to 143
     - descriptor
     - 64 x int16. Subregion (i, j), i the row and j the column of the 4x4 grid, holds
       sum dx, sum dy, sum abs(dx), sum abs(dy) at index 16i + 4j + 0 to 3

Previous-frame matching
-----------------------

For every record of frame n of a stream whose output settings have ``MATCH_EN`` set, the
block looks up the keypoints of frame n - 1 of the same stream within ``RADIUS`` pixels
of the record's position and writes one 16-byte entry into the stream's match ring. The
entry names the record by its ring index and the best match by the ring index of its
record in frame n - 1, so software finds both keypoints in the record ring. The record
ring's contents and order follow the same rules as with matching off. Records wait for
the matcher only after a write stall that lets the records of several frames commit back
to back, while a frame's keypoints wait for the region of an older frame to be released
and cleared (matcher unit specification, Load contract). No committed keypoint is lost in
that wait, and the points behind the held records wait, or miss their deadline, as they
would behind a slow interconnect.

Descriptors are compared in int8: each int16 component is shifted right by 7 with
rounding half up and saturated to [-128, 127]. The distance of two keypoints is the sum
of the 64 squared differences, and a candidate lies within the radius when
``dx^2 + dy^2 <= (16 * R)^2`` on the 12.4 positions and, with ``SIGN`` set, has the same
Laplacian sign. The keypoints of frame n - 1 are kept in square buckets of
2\ :sup:`k` pixels, and a query visits the buckets near its own in a fixed order, at most
``VISIT_MAX`` stored keypoints. The matcher unit specification gives the exact rules
(Previous-frame matching, Matching rules), which decide every field of every entry.

Each stream stores the first ``MATCH_PTS`` records of a frame. Later records of that
frame get no entry and count in ``STAT_MATCH_NOT_STORED``, and the entries of the next
frame have ``PREV_CUT`` set. A frame has no previous frame, and its entries have
``NO_PREV`` set, when it is the first frame after reset, the first frame of new output
settings, or when the frame before it had no records.

Entries of a stream are written in the ring order of their records, after the frame
before theirs is done. They are written as single-beat bursts with the stream's AXI ID.
Entry i of the match ring is at ``MATCH_BASE + 16 * (i mod M)``. Indices count modulo 2M,
the ring is full when the fill level equals M, and an entry that finds the ring full is
dropped and counted, so the matcher never waits for software. An entry outside the
stream's window ``[WIN_BASE, WIN_LIMIT)`` is dropped, counted, and sets the stream's
window error as a record does. An error response to an entry halts the stream's output as
for a record: later records and entries are dropped until the stream is armed again.
``MATCH_PROD`` advances, in ring order, when an entry's response returns OKAY. The match
ring's indices restart at 0 and its ring epoch advances by one when new output settings
move the match ring or change its size, as for the record ring, and ``MATCH_CONS`` writes
carry the match ring epoch.

``MATCH_DONE`` is set when the newest frame done that the matcher has taken for the
stream has every entry of a record committed before it written or dropped. The matcher
takes the done of frame n from the ledger's ``FRAME_DONE``, or earlier, once a record of
frame n + 2 or later has committed, because every record of frame n has committed by
then. This holds for
a frame without records too, and for every frame of a stream whose matching is off,
which has no entries, so that there ``MATCH_DONE`` follows ``FRAME_DONE``. A handler that reads ``MATCH_PROD`` after ``MATCH_DONE``
finds every entry of the frames done so far.

The switch to new output settings waits for the matcher: it happens only once every
record of the older settings that the matcher took has its entry written or dropped. That
wait has no bound in cycles, because every entry is a write that the interconnect may
stall for as long as it likes, and a stalled entry holds back the entries behind it. The
block bounds only its own part. The compare engine needs at most ``VISIT_MAX`` + 16
cycles per query, so once the last record of the older settings has committed and the
frame done of the frame before it has arrived, and while entries are accepted as soon as
they are offered, the last entry of the older settings is handed to the writer within that
many cycles for each query then waiting in the block, plus one region clear (2,049 cycles
at full size) for each frame whose records wait for a region, as they can after a write
stall. The switch follows the response or the drop of that entry.

Match entry layout
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Format
   * - 0 to 1
     - record index
     - ring index of the record this entry belongs to
   * - 2 to 3
     - frame number
     - the record's frame number
   * - 4 to 5
     - best index
     - ring index of the best match's record in frame n - 1, 0 without a match
   * - 6
     - flags
     - [0] ``FOUND``, [1] ``RATIO`` passed, [2] ``NO_PREV``, [3] ``PREV_CUT``, [4]
       ``CAPPED`` (the walked buckets held more than ``VISIT_MAX`` keypoints)
   * - 7
     - candidates
     - visited keypoints within the radius and of the required sign, saturating at 255
   * - 8 to 11
     - best distance
     - sum of squared int8 differences, ``0xFFFFFFFF`` without a match
   * - 12 to 15
     - second distance
     - the second smallest distance, ``0xFFFFFFFF`` without a second candidate

``RATIO`` is set when there is a best match and either no second candidate or
``256 * best < RATIO * second``. The test is on squared distances, so a ratio of 0.8
between Euclidean distances is ``RATIO`` = 164.

